// =============================================================================
// group_bind.sv : grouper properties bound into prt_group
// =============================================================================

bind prt_group prt_group_props #(.LANES_IN(LANES_IN)) u_group_props (.*);
