// =============================================================================
// prt_timing_xcheck.sv : known control outputs of a timing netlist
// =============================================================================

module prt_timing_xcheck
  import prt_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           o_scene_swap,
    input logic           o_idle,
    input logic           o_flush,
    // Payloads may stay X, so only their valid bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input pulse_cmd_t     o_gate_cmd,
    input pulse_cmd_t     o_compute_cmd,
    input log_evt_t       o_log,
    input timing_report_t o_report,
    input count_evt_t     o_count
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic [6:0] control;
  logic       control_known;
  logic       outputs_known;

  assign control = {
    o_scene_swap,
    o_idle,
    o_flush,
    o_gate_cmd.valid,
    o_compute_cmd.valid,
    o_log.valid,
    o_report.valid
  };

  assign control_known = !$isunknown(control);
  assign outputs_known = control_known && !$isunknown(o_count);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // One clock in reset sets every control register, so outputs are checked
  // from the first edge after reset is released.
  a_control_known :
  assert property (@(posedge i_clk) $rose(i_rst_n) |-> outputs_known);

  a_control_stays_known :
  assert property (@(posedge i_clk) i_rst_n && $past(i_rst_n) |-> control_known);

endmodule

bind prt_timing prt_timing_xcheck u_xcheck (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_scene_swap (o_scene_swap),
    .o_idle       (o_idle),
    .o_flush      (o_flush),
    .o_gate_cmd   (o_gate_cmd),
    .o_compute_cmd(o_compute_cmd),
    .o_log        (o_log),
    .o_report     (o_report),
    .o_count      (o_count)
);
