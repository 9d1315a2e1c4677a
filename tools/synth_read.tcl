# gatesyn: libraries, design and constraints of one synthesis, from the
# environment that flow.mk and pnr.mk set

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
