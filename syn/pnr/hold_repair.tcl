# Hold repair past the buffer limit

# The hold checks carry the whole clock uncertainty, so at the fast corner
# most short paths between registers miss hold by a few picoseconds. The
# flow's repair stops at a fifth more cells, which is too few for that, so
# hold is repaired again here without the limit.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
