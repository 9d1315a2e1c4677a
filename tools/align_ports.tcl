# ports stand for neighbours with a clock tree like this run's own
align_virtual_clocks -follow
