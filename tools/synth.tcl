# gatesyn synthesis of one top; flow.mk passes the design through the environment

set out $::env(SYNTH_OUT)
file mkdir $out
set started [clock seconds]

source [file join [file dirname [info script]] synth_read.tcl]

synthesize -stages $out/stages
write_netlist $out/$::env(SYNTH_TOP).v
report_estimate -path_count 2 > $out/estimate.rpt

set synth_seconds [expr {[clock seconds] - $started}]
source [file join [file dirname [info script]] synth_reports.tcl]
