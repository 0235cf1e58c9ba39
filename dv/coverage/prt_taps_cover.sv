// =============================================================================
// prt_taps_cover.sv : tap bank set switch cover points
// =============================================================================

module prt_taps_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_marker_with_set,
    input logic i_marker_without_set,
    input logic i_set_late,
    input logic i_set_stale,
    input logic i_flush
);

  taps_marker_with_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_with_set);
  taps_marker_without_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_without_set);
  taps_set_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_late);
  taps_set_stale :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_stale);
  taps_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush);

endmodule

bind prt_taps prt_taps_cover taps_cover (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_marker_with_set   (o_marker.valid && o_marker.set_present),
    .i_marker_without_set(o_marker.valid && !o_marker.set_present),
    .i_set_late          (o_count[prt_pkg::CNT_SET_LATE]),
    .i_set_stale         (o_count[prt_pkg::CNT_SET_STALE]),
    .i_flush             (i_flush)
);
