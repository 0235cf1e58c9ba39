# =============================================================================
# hold_repair.tcl : hold buffers after clock tree synthesis
# =============================================================================

# The flow stops hold repair at a fixed share of buffers, which shift
# registers exceed at the fast corner, so repair runs again with room to finish.
set buffer_percent 60
if {[info exists ::env(HOLD_BUFFER_PERCENT)]} {
  set buffer_percent $::env(HOLD_BUFFER_PERCENT)
}
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) \
  -setup_margin $::env(SETUP_SLACK_MARGIN) -max_buffer_percent $buffer_percent
detailed_placement
check_placement
