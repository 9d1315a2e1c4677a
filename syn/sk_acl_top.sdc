set clock_period 2353
set setup_uncertainty 50
set hold_uncertainty 20

# external ports: inputs arrive and outputs are taken 30 % of the period
# from the edge
set port_max_fraction 0.3

# No port changes sooner than 20 ps after the edge, which is below the
# clock-to-output of the fastest register at the fast corner. Inputs assume
# it, and outputs are held to it with the hold uncertainty on top.
set port_earliest 20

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

set_clock_uncertainty -setup $setup_uncertainty [all_clocks]

# Hold compares two arrivals of the same clock edge, so cycle jitter does not
# count against it, and after the clock tree its skew is in the propagated
# latencies. A 50 ps hold margin would pad every flop-to-flop connection of
# the delay lines, so hold keeps 20 ps.
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# every port, the reset included
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set port_max [expr {$clock_period * $port_max_fraction}]
set_input_delay -clock port_clock -max $port_max $inputs
set_input_delay -clock port_clock -min $port_earliest $inputs
set_output_delay -clock port_clock -max $port_max [all_outputs]
set_output_delay -clock port_clock -min [expr {-$port_earliest}] [all_outputs]

set_load 2.0 [all_outputs]

# Ports between two layout runs take the budget of their boundary instead. A
# boundary time is when the driving run's output must have settled and when
# the receiving run takes its input to arrive, so the two runs share exactly
# one period less the setup uncertainty.
# synthesis gives the design as an object and the router as its name
set design [current_design]
catch {set design [get_property $design name]}
source [file join [file dirname [info script]] port_budgets.tcl]
if {[dict exists $port_budgets $design]} {
  set boundary_end [expr {$clock_period - $setup_uncertainty}]
  dict for {port boundary} [dict get $port_budgets $design] {
    set pins [get_ports -quiet [list $port "$port\[*\]"]]
    if {[llength $pins] == 0} {
      error "port budget names $port, which $design does not have"
    }
    if {[string match i_* $port]} {
      set_input_delay -clock port_clock -max $boundary $pins
    } else {
      set_output_delay -clock port_clock -max [expr {$boundary_end - $boundary}] $pins
    }
  }
}
