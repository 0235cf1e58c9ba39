// =============================================================================
// log_bind.sv : error log properties bound into prt_log
// =============================================================================

bind prt_log prt_log_props #(
    .DEPTH  (DEPTH),
    .SOURCES(SOURCES),
    .COUNT_W(COUNT_W),
    .DROP_W (DROP_W),
    .PTR_W  (PTR_W)
) u_log_props (.*);
