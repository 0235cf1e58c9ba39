// =============================================================================
// prt_ingress_cover.sv : ingress gate and input fault cover points
// =============================================================================

module prt_ingress_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_overrange,
    input logic i_gap,
    input logic i_envelope_miss,
    input logic i_lane_mismatch,
    input logic i_envelope_mode,
    input logic i_dc_enable
);

  ingress_overrange_pulse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_overrange);
  ingress_gap_pulse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_gap);
  ingress_envelope_miss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_envelope_miss);
  ingress_lane_mismatch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lane_mismatch);
  ingress_envelope_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_envelope_mode);
  ingress_dc_tracking :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dc_enable);

endmodule

bind prt_ingress prt_ingress_cover ingress_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_overrange    (o_count[prt_pkg::CNT_OVR_PULSES]),
    .i_gap          (o_count[prt_pkg::CNT_GAP_PULSES]),
    .i_envelope_miss(o_count[prt_pkg::CNT_ENV_MISSING]),
    .i_lane_mismatch(o_log.valid && o_log.code == prt_pkg::LOG_LANE_MISMATCH),
    .i_envelope_mode(o_tag.valid && i_ctrl.gate_envelope),
    .i_dc_enable    (o_tag.valid && i_ctrl.dc_enable)
);
