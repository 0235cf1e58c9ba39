// =============================================================================
// group_bind.sv : grouper properties bound into prt_group and its match
// =============================================================================

bind prt_group prt_group_props #(.LANES_IN(LANES_IN)) u_group_props (.*);
bind prt_group_match prt_group_match_props #(.LANES_IN(LANES_IN)) u_group_match_props (.*);
