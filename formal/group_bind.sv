// =============================================================================
// group_bind.sv : grouper properties bound into prt_group and its match
// =============================================================================

bind prt_group prt_group_props #(
    .LANES_IN(LANES_IN)
) u_group_props (
    .*,
    .state_r       (2'(state_r)),
    .match_valid   (u_match.s1_valid_r),
    .tag_key       (u_match.u_group_match_props.tag_key),
    .match_delay   (u_match.s1_delay_r),
    .match_key     (u_match.u_group_match_props.s1_key),
    .match_s2_delay(u_match.u_group_match_props.s2_delay_r),
    .match_s2_key  (u_match.u_group_match_props.s2_key_r)
);
bind prt_group_match prt_group_match_props #(
    .LANES_IN     (LANES_IN),
    .TAP_DELAY_MAX(TAP_DELAY_MAX)
) u_group_match_props (.*);
