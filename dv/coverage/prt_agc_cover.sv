// =============================================================================
// prt_agc_cover.sv : AGC gain mode and saturation cover points
// =============================================================================

module prt_agc_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_saturated,
    input logic       i_cpi_marker,
    input logic [1:0] i_mode,
    input logic       i_scene_first,
    input logic       i_cw_restart,
    input logic       i_cw_cpi_start
);

  agc_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_saturated);
  agc_cpi_auto :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cpi_marker && (i_mode == 2'd0 || i_mode == 2'd3) && !i_scene_first);
  agc_cpi_manual :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cpi_marker && i_mode == 2'd1);
  agc_cpi_frozen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cpi_marker && i_mode == 2'd2);
  agc_scene_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cpi_marker && i_scene_first);
  agc_cw_peak_restart :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cw_restart);
  agc_cw_cpi_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cw_cpi_start);

endmodule

bind prt_agc prt_agc_cover agc_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_saturated  (o_saturations != '0),
    .i_cpi_marker (o_out_marker.valid && o_out_marker.info.cpi_first),
    .i_mode       (i_ctrl.agc_mode),
    .i_scene_first(o_out_marker.info.scene_first),
    .i_cw_restart  (lead_start),
    .i_cw_cpi_start(cpi_start && marker_cw)
);
