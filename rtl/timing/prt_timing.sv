// =============================================================================
// prt_timing.sv : trigger, PRI flywheel and pulse commands
// =============================================================================

module prt_timing
  import prt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_trigger,
    input  ctrl_t        i_ctrl,
    input  scene_t [1:0] i_scene,
    input  logic         i_scene_valid,
    input  logic         i_scene_bank,
    input  logic         i_scene_pending,
    input  logic         i_scene_activated,
    output logic         o_scene_swap,
    output logic         o_idle,

    input logic    i_coarse_idle,
    input logic    i_window_clear,
    input logic    i_shadow_valid,
    input logic    i_scene_busy,
    input marker_t i_release,
    input logic    i_rotator_busy,

    output pulse_cmd_t o_gate_cmd,
    output logic       o_gate_stop,
    output pulse_cmd_t o_compute_cmd,
    output logic       o_flush,
    output notice_t    o_notice,

    output log_evt_t       o_log,
    output timing_report_t o_report,
    output count_evt_t     o_count
);

  // ===========================================================================
  // Trigger filter
  // ===========================================================================

  logic       trigger_event;
  logic       glitch;
  logic [3:0] glitch_width;

  prt_glitch_filter u_filter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_trigger     (i_trigger),
      .i_glitch_len  (i_ctrl.glitch_len),
      .o_event       (trigger_event),
      .o_glitch      (glitch),
      .o_glitch_width(glitch_width)
  );

  // ===========================================================================
  // Flywheel
  // ===========================================================================

  prt_flywheel u_flywheel (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event          (trigger_event),
      .i_glitch         (glitch),
      .i_glitch_width   (glitch_width),
      .i_ctrl           (i_ctrl),
      .i_scene          (i_scene),
      .i_scene_valid    (i_scene_valid),
      .i_scene_bank     (i_scene_bank),
      .i_scene_pending  (i_scene_pending),
      .i_scene_activated(i_scene_activated),
      .o_scene_swap     (o_scene_swap),
      .o_idle           (o_idle),
      .i_coarse_idle    (i_coarse_idle),
      .i_window_clear   (i_window_clear),
      .i_shadow_valid   (i_shadow_valid),
      .i_scene_busy     (i_scene_busy),
      .i_release        (i_release),
      .i_rotator_busy   (i_rotator_busy),
      .o_gate_cmd       (o_gate_cmd),
      .o_gate_stop      (o_gate_stop),
      .o_compute_cmd    (o_compute_cmd),
      .o_flush          (o_flush),
      .o_notice         (o_notice),
      .o_log            (o_log),
      .o_report         (o_report),
      .o_count          (o_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_flush_without_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> !o_scene_swap);

  a_counts_own_bits :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_count[COUNTERS-1:CNT_LOCK_LOST+1] == '0
  );
`endif

endmodule
