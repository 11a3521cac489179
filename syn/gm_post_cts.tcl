# hold at the fast corner
# The flow's own repair stops at 20 % added buffers, which left ends failing hold on units
# where most registers read ports with a 50 ps minimum input delay, so it runs again here
# without that cap and the placement is legalized after it.
estimate_parasitics -placement
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
  -warn_on_max_buffer_count -verbose
detailed_placement
check_placement -verbose
