# worst paths of each corner and the routed and unrouted signal nets
proc append_line { report line } {
  set stream [open $report a]
  puts $stream $line
  close $stream
}

set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
file delete $report

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    append_line $report "corner $corner $delay"
    report_checks -path_delay $delay -corner $corner -group_path_count 1 -digits 1 >> $report
  }
}

# ports without a minimum or maximum delay, unclocked registers, untimed
# endpoints and loops, one warning line for each kind found
set gaps [file join $::env(REPORTS_DIR) 6_constraint_gaps.rpt]
check_setup -no_input_delay -no_output_delay -no_clock -unconstrained_endpoints -loops \
  -multiple_clock -generated_clocks > $gaps
set stream [open $gaps]
set warnings [split [string trim [read $stream]] "\n"]
close $stream
append_line $report "constraint gaps [llength $warnings]"
foreach warning $warnings {
  append_line $report "gap $warning"
}

set routed 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
append_line $report "signal nets routed $routed unrouted $unrouted"
