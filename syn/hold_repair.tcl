# Ports may change 10 ps after the edge, so the registers fed straight from an
# input and the outputs fed straight from a register need delay cells. In the
# smallest runs these are more than the fifth of the design's cells to which
# the flow's own hold repair is held, so the hold repair of the clock tree step
# is run again here without that cap.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
