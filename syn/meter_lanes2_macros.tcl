# the four banks two by two, each in two pairs of columns four high, as the
# one bank of the meter run
set column_pairs 4
set memory_rows 2
source [file join [file dirname [info script]] regfile_columns.tcl]
