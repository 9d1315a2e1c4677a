set clock_period 2353
set io_max_fraction 0.3
set io_min_fraction 0.05

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# The ports stand for registers of the neighbouring units, whose clock comes
# through a tree like this unit's own, so port delays are given against a
# virtual clock whose source latency stands for that tree. It is 0 while the
# clock is ideal, and the layout sets it to the arrival of the clock at this
# unit's registers from the clock tree step on. Against an ideal port clock a
# register with a late clock fails hold from an input that its neighbour
# launches just as late.
create_clock -name port_clock -period $clock_period
set_clock_latency -source 0 [get_clocks port_clock]

set_clock_uncertainty -setup 50 [all_clocks]

# Hold compares two arrivals of the same clock edge, so cycle jitter does not
# count against it, and after the clock tree its skew is in the propagated
# latencies. A 50 ps hold margin would pad every flop-to-flop connection of
# the delay lines, so hold keeps 20 ps.
set_clock_uncertainty -hold 20 [all_clocks]

# separate bounds for setup and hold on every port, reset included
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -clock port_clock -max [expr {$clock_period * $io_max_fraction}] $inputs
set_input_delay -clock port_clock -min [expr {$clock_period * $io_min_fraction}] $inputs
set_output_delay -clock port_clock -max [expr {$clock_period * $io_max_fraction}] [all_outputs]
set_output_delay -clock port_clock -min [expr {$clock_period * $io_min_fraction}] [all_outputs]

set_load 2.0 [all_outputs]

# The reset net reaches every register and gets no buffer tree until placement
# repairs its fanout, so its unbuffered delay would mask the data paths. Only
# data pins are timed before placement. The layout lifts this exception ahead
# of the clock tree (syn/time_reset.tcl), so the reset is timed as a data input
# with the delays above from the clock tree step to sign-off.
set_false_path -from [get_ports i_rst_n]
