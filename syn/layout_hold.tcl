# Every input port has a minimum delay of 0 from the ideal clock edge while the registers behind it
# see the latency of the tree, so nearly every input bit of a unit needs delay cells. The flow's own
# hold repair stops at a share of the cell count that a small unit exceeds, so it is repeated here
# with a larger share.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
