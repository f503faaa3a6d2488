# Finish hold repair past the buffer cap

# The flow's repair after the clock tree stops at a cap of 20% more cells.
# Short register-to-register paths at the fast corner need more hold
# buffers than that in wide units, so the repair goes on here.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
