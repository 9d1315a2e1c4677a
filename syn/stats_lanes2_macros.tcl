# The two-lane run keeps every cell out of the halo in front of a pin side.
# Under the soft blockage alone the tie cell of each tied pin sat 2.5 um from
# the pins, and 222 of the run's 281 router violations lay at tied pins, where
# an M4 landing ended within the end-of-line keepout of the pin's own M4 stub.
set clear_pin_channels 1
source [file join [file dirname [info script]] regfile_columns.tcl]
