# hold at the fast corner on global-route parasitics
# The flow's own pass after global routing stops at 20 % added buffers, which left RAM data
# pins fed from ports failing hold, so it runs again here without that cap.
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 \
  -warn_on_max_buffer_count -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
