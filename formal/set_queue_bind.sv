// =============================================================================
// set_queue_bind.sv : set queue properties bound into prt_set_queue
// =============================================================================

bind prt_set_queue prt_set_queue_props #(
    .DEPTH  (DEPTH),
    .PTR_W  (PTR_W),
    .COUNT_W(COUNT_W),
    .WORD_W (WORD_W)
) u_set_queue_props (.*);
