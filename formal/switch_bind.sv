// =============================================================================
// switch_bind.sv : switch properties bound into prt_taps and the prefetch
// =============================================================================

`ifndef FV_FILL_ONLY
bind prt_taps prt_switch_props u_switch_props (
    .*,
    .i_coef_switch(marker_q[SWITCH_STAGE].valid && cw_q[SWITCH_STAGE])
);
`endif

// The step properties also carry the rotator's promises, which the fill
// proof needs as well
bind prt_taps prt_switch_step_props #(.BUILT_TAPS(BUILT_TAPS)) u_switch_step_props (.*);

`ifndef FV_SWITCH_ONLY
bind prt_tap_prefetch prt_fill_props #(
    .BUILD   (BUILD),
    .COPY_TAP(COPY_TAP)
) u_fill_props (.*);
`endif
