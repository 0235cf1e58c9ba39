// =============================================================================
// prt_coarse_cover.sv : coarse delay release cover points
// =============================================================================

module prt_coarse_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_marker,
    input logic       i_empty_tag,
    input logic [3:0] i_tag_count,
    input logic       i_flush,
    input logic       i_delay_zero,
    input logic       i_delay_max,
    input logic       i_join
);

  coarse_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_marker);
  coarse_empty_tag :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_empty_tag);
  coarse_seven_tags :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tag_count >= 4'd7);
  coarse_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush);
  coarse_release_d0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_marker && i_delay_zero);
  coarse_release_dmax :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_marker && i_delay_max);
  coarse_cw_join :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_join);

endmodule

bind prt_coarse prt_coarse_cover coarse_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_marker(o_marker.valid),
    .i_empty_tag(i_tag.valid && i_tag_empty),
    .i_tag_count(o_tag_count),
    .i_flush(i_flush),
    .i_delay_zero(i_scene[o_marker.info.bank].coarse_delay == '0),
    .i_delay_max (i_scene[o_marker.info.bank].coarse_delay == prt_pkg::COARSE_W'(prt_pkg::COARSE_MAX_CLOCKS)),
    .i_join      (release_now && tag_head.joining)
);
