# Hold repair after the clock tree, with room for the buffers behind border inputs
# The flow's own repair stops at a fifth of the unit's cells in hold buffers. A unit with
# thousands of border inputs, each met 20 ps after the edge by a clock that arrives 200 to
# 400 ps late, needs more than that, so we go on here with a larger share.
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50
detailed_placement
check_placement -verbose
