# gatesyn synthesis of one top; flow.mk passes the design through the environment

set out $::env(SYNTH_OUT)
file mkdir $out
set started [clock seconds]

foreach lib $::env(SYNTH_LIBS) {
  read_liberty -dont_use $::env(SYNTH_DONT_USE) $lib
}

set rtl_options [list -top $::env(SYNTH_TOP)]
foreach param $::env(SYNTH_PARAMS) {
  lappend rtl_options -parameter $param
}
read_rtl {*}$rtl_options {*}$::env(SYNTH_FILES)
set_design_rules -same_polarity
set_thread_count $::env(SYNTH_THREADS)
read_sdc $::env(SYNTH_SDC)

synthesize -stages $out/stages
write_netlist $out/$::env(SYNTH_TOP).v
report_estimate -path_count 2 > $out/estimate.rpt

set synth_seconds [expr {[clock seconds] - $started}]
source [file join [file dirname [info script]] synth_reports.tcl]
