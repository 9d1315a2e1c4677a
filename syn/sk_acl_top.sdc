set clock_period 2353
set io_max_fraction 0.3
set io_min_fraction 0.05

create_clock -name core_clock -period $clock_period [get_ports i_clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]

# separate bounds for setup and hold on every port
set_input_delay -clock core_clock -max [expr {$clock_period * $io_max_fraction}] $data_inputs
set_input_delay -clock core_clock -min [expr {$clock_period * $io_min_fraction}] $data_inputs
set_output_delay -clock core_clock -max [expr {$clock_period * $io_max_fraction}] [all_outputs]
set_output_delay -clock core_clock -min [expr {$clock_period * $io_min_fraction}] [all_outputs]

# reset is a synchronous data input with a full cycle from its own flop
set_input_delay -clock core_clock -max [expr {$clock_period * $io_max_fraction}] [get_ports i_rst_n]
set_input_delay -clock core_clock -min [expr {$clock_period * $io_min_fraction}] [get_ports i_rst_n]

set_load 2.0 [all_outputs]
