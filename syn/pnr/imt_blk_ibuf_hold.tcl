# Input buffer hold repair

# Repair hold again past the flow's buffer limit
# The data pins of the ten macros need 50 ps of hold, and the repair of the
# flow stops at its buffer limit with some of them still short after routing.
# The margin covers the change from global to detailed routing.
log_cmd estimate_parasitics -global_routing
log_cmd repair_timing -hold -hold_margin 10 -max_buffer_percent 60 -verbose

# Place and route the new buffers
log_cmd global_route -start_incremental
log_cmd detailed_placement
log_cmd global_route -end_incremental
log_cmd estimate_parasitics -global_routing
