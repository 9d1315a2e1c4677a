# each of the four banks in a pair of columns, with channels as clear as those
# of the two-lane statistics run
set column_pairs 4
set clear_pin_channels 1
source [file join [file dirname [info script]] regfile_columns.tcl]
