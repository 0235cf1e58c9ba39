// =============================================================================
// prt_log_cover.sv : error log cover points
// =============================================================================

module prt_log_cover #(
    parameter int SOURCES = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [SOURCES-1:0] i_push,
    input logic               i_pop,
    input logic               i_full,
    input logic               i_dropped
);

  log_two_sources :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) $countones(i_push) > 1);
  log_push_and_pop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_push && i_pop);
  log_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_full);
  log_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dropped);

endmodule

bind prt_log prt_log_cover #(
    .SOURCES(SOURCES)
) log_cover (
    .i_clk    (i_clk),
    .i_rst_n  (i_rst_n),
    .i_push   (arriving),
    .i_pop    (i_pop),
    .i_full   (o_count == COUNT_W'(DEPTH)),
    .i_dropped(o_dropped != '0)
);
