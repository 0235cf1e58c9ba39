// =============================================================================
// fifo_bind.sv : FIFO properties bound into every prt_fifo
// =============================================================================

bind prt_fifo prt_fifo_props #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .PTR_W  (PTR_W)
) u_fifo_props (.*);
