# =============================================================================
# hold_repair.tcl : hold buffers after clock tree synthesis
# =============================================================================

# The flow stops hold repair at a fixed share of buffers, which shift
# registers exceed at the fast corner, so repair runs again with room to finish.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -setup_margin $::env(SETUP_SLACK_MARGIN) -max_buffer_percent 60
detailed_placement
check_placement
