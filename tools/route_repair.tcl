# =============================================================================
# route_repair.tcl : hold repair on extracted wires after routing
# =============================================================================

# Hold repair before routing counts the delay of a long net as estimated,
# and some of it is gone once the net is routed, so hold is repaired again on
# the extraction, to the margin that config.mk gives in ROUTE_HOLD_MARGIN.
repair_routed_timing -hold_margin $::env(ROUTE_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
