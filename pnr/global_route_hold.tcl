# Second hold repair on global-route parasitics, then the placement and
# routes it moved are made legal again
estimate_parasitics -global_routing
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -max_buffer_percent 60 -verbose
global_route -start_incremental
detailed_placement
global_route -end_incremental
