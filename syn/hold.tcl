# Hold repair after the clock tree

# The repair in the clock tree stage stops at 20% of the instances. A unit whose own tree is
# shallower than the SDC's tree_delay needs several buffers on every output at BC, so we let
# this pass go further.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
