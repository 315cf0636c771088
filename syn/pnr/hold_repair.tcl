# Hold repair past the buffer limit

# The port delays are set against the clock at the port, while the registers
# that capture port data sit behind the clock tree, so every port path of a
# unit misses hold by about the tree's latency. The flow's repair stops at a
# fifth more cells, which is too few for a unit with wide ports, so hold is
# repaired again here without that limit.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
