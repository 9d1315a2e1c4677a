# the reset has its buffer tree once placement has repaired its fanout
unset_path_exceptions -from [get_ports i_rst_n]
