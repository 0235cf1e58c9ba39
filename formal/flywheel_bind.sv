// =============================================================================
// flywheel_bind.sv : progress property bound into prt_flywheel
// =============================================================================

bind prt_flywheel prt_flywheel_props #(
    .ELAPSED_W(ELAPSED_W)
) u_flywheel_props (
    .*,
    .state_r(2'(state_r))
);
