# timing, area and unit reports of a synthesized or linked netlist, into $out

# unit of a pin: its u_ instances, two levels deep, with the level index of a
# generate loop (g_cut[1].u_cut is u_cut[1]); tree and column indexes are dropped
proc unit_of {name} {
  global unit_cache
  set slash [string first / $name]
  if {$slash < 0} {
    return port
  }
  set scope [string range $name 0 [expr {[string last . [string range $name 0 $slash]] - 1}]]
  if {[info exists unit_cache($scope)]} {
    return $unit_cache($scope)
  }
  set parts {}
  set index ""
  foreach part [split $scope .] {
    if {[regexp {^(u_[A-Za-z0-9_]+)} $part -> base]} {
      lappend parts $base$index
    }
    set index ""
    regexp {^g_(cut|split)(\[[0-9]+\])$} $part -> kind index
  }
  set unit [join [lrange $parts 0 1] /]
  if {$unit eq ""} {
    set unit top
  }
  set unit_cache($scope) $unit
  return $unit
}

report_results > $out/results.rpt
report_checks -path_count 20 > $out/timing.rpt
report_checks -path_count 10000000 -format end > $out/endpoints.rpt
report_wns > $out/wns.rpt
report_tns > $out/tns.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt

# the reset, timed from its port like any input
report_checks -from [get_ports i_rst_n] -path_count 10 > $out/reset.rpt
report_checks -from [get_ports i_rst_n] -path_count 1 -format end > $out/reset_end.rpt
set in [open $out/reset_end.rpt r]
set reset_line [read $in]
close $in
if {![regexp {Endpoint (\S+), slack (\S+), from i_rst_n} $reset_line -> reset_end reset_slack]} {
  error "no timed path from i_rst_n in $out/reset_end.rpt"
}

# worst path and failing endpoints for each pair of start and end units
set endpoints 0
set in [open $out/endpoints.rpt r]
while {[gets $in line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
    continue
  }
  incr endpoints
  set pair [list [unit_of $start] [unit_of $end]]
  if {![info exists worst($pair)] || $slack < [lindex $worst($pair) 0]} {
    set worst($pair) [list $slack $start $end]
    if {![info exists failing($pair)]} {
      set failing($pair) 0
    }
  }
  if {$slack < 0} {
    incr failing($pair)
  }
}
close $in
if {$endpoints == 0} {
  error "no timed endpoint in $out/endpoints.rpt"
}

set rows {}
foreach pair [array names worst] {
  lappend rows [concat $pair $worst($pair) $failing($pair)]
}
set rows [lsort -real -index 2 $rows]

set units [open $out/units.rpt w]
puts $units [format "%-26s %-26s %10s %8s  %s" start end slack failing "worst endpoint (from)"]
foreach row $rows {
  lassign $row from to slack start end count
  puts $units [format "%-26s %-26s %10.1f %8d  %s (%s)" $from $to $slack $count $end $start]
}
close $units

# full worst path of every pair, worst first
set pair_ends {}
foreach row $rows {
  set end [lindex $row 4]
  if {[string first / $end] < 0} {
    lappend pair_ends [get_ports $end]
  } else {
    lappend pair_ends [get_pins $end]
  }
}
report_checks -to $pair_ends -path_count [llength $pair_ends] > $out/unit_paths.rpt

# counts
set cells [llength [get_cells *]]
set macro_cells [get_cells -filter "is_macro == true"]
set registers [expr {[llength [all_registers -cells]] - [llength $macro_cells]}]
foreach cell $macro_cells {
  incr macro_count([get_property $cell ref_name])
}
set failing_endpoints 0
foreach pair [array names failing] {
  incr failing_endpoints $failing($pair)
}

set summary [open $out/summary.rpt w]
puts $summary "top                 $::env(SYNTH_TOP) $::env(SYNTH_PARAMS)"
puts $summary "clock period        [get_property [lindex [all_clocks] 0] period] ps"
puts $summary [format "worst slack         %.1f ps" [worst_slack]]
puts $summary [format "total neg. slack    %.1f ps" [total_negative_slack]]
puts $summary "failing endpoints   $failing_endpoints of $endpoints"
puts $summary [format "reset slack         %.1f ps (%s)" $reset_slack $reset_end]
puts $summary "cells               $cells"
puts $summary "registers           $registers"
puts $summary "macros              [llength $macro_cells]"
foreach name [lsort [array names macro_count]] {
  puts $summary [format "  %-18s %d" $name $macro_count($name)]
}
set area_file [open $out/area.rpt r]
puts $summary "area                [lindex [read $area_file] end] um2"
close $area_file
if {[info exists synth_seconds]} {
  puts $summary "synthesis time      $synth_seconds s"
}
puts $summary ""
puts $summary "worst paths by unit pair (all pairs in units.rpt, full paths in unit_paths.rpt)"
puts $summary [format "%-26s %-26s %10s %8s" start end slack failing]
set shown 0
foreach row $rows {
  lassign $row from to slack start end count
  if {$slack >= 0.1 * [get_property [lindex [all_clocks] 0] period] && $shown >= 10} {
    break
  }
  puts $summary [format "%-26s %-26s %10.1f %8d" $from $to $slack $count]
  incr shown
}
close $summary
