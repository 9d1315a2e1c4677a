# gatesyn: port timing of one layout run under the present port budgets. The
# run is synthesized as a layout run is, and ports.tsv gets the worst slack in
# ps, per port bus, from a register to an output (out), from an input to a
# register or macro pin (in), and from an input bus to each output bus
# (through).

set out $::env(SYNTH_OUT)
file mkdir $out

source [file join [file dirname [info script]] synth_read.tcl]
synthesize

proc bus_of {name} {
  regsub {\[[0-9]+\]$} $name {} bus
  return $bus
}

# endpoint lines of one report: a list of {endpoint slack start}
proc endpoints {file} {
  set in [open $file r]
  set found {}
  while {[gets $in line] >= 0} {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> endpoint slack start]} {
      lappend found [list $endpoint $slack $start]
    }
  }
  close $in
  return $found
}

set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set buses [dict create]
foreach port [concat $inputs [all_outputs]] {
  dict set buses [bus_of [get_property $port name]] 1
}

set tsv [open $out/ports.tsv w]
set report $out/port.rpt
foreach bus [lsort [dict keys $buses]] {
  set pins [get_ports -quiet [list $bus "$bus\[*\]"]]
  if {[string match i_* $bus]} {
    report_checks -from $pins -path_count 1000000 -format end > $report
    set worst [dict create]
    foreach line [endpoints $report] {
      lassign $line endpoint slack
      if {[string first / $endpoint] >= 0} {
        set key in
      } else {
        set key [bus_of $endpoint]
      }
      if {![dict exists $worst $key] || $slack < [dict get $worst $key]} {
        dict set worst $key $slack
      }
    }
    dict for {key slack} $worst {
      if {$key eq "in"} {
        puts $tsv [format "in\t%s\t\t%.1f" $bus $slack]
      } else {
        puts $tsv [format "through\t%s\t%s\t%.1f" $bus $key $slack]
      }
    }
  } else {
    report_checks -from [all_registers -clock_pins] -to $pins -path_count 1 -format end > $report
    foreach line [endpoints $report] {
      puts $tsv [format "out\t%s\t\t%.1f" $bus [lindex $line 1]]
    }
  }
}
close $tsv
