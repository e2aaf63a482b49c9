# Hold repair on global-route parasitics, with a higher cap on added buffers,
# then the moved and new nets routed again

estimate_parasitics -global_routing
global_route -start_incremental
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) -verbose
detailed_placement
global_route -end_incremental
estimate_parasitics -global_routing
