# Timing repair on the extracted route
# Before the route, the estimates can put the clock of the register that the
# port delays count from some 30 ps off its routed arrival, so a port path that
# met there misses by a few ps once extracted. repair_routed_timing repairs
# setup and hold on the extracted route, routes its changes again and undoes a
# round that does not pay.
set rules [expr {[info exists ::env(RCX_RULES)] ? $::env(RCX_RULES) : "$::env(PLATFORM_DIR)/rcx_patterns.rules"}]
define_process_corner -ext_model_index 0 X
repair_routed_timing -setup_margin 2 -hold_margin 2 -extract_args [list -ext_model_file $rules]
