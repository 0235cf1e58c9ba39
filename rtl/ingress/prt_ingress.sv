// =============================================================================
// prt_ingress.sv : converter input, alignment, DC removal and gate
// =============================================================================

module prt_ingress
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Converter in
    input logic   [LANES-1:0] i_adc_valid,
    input group_t             i_adc_data,
    input logic   [LANES-1:0] i_adc_ovr,

    // Set-up, scenes and pulses; only the gate and DC fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t            i_ctrl,
    input scene_t     [1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */
    input pulse_cmd_t       i_gate_cmd,
    input logic             i_gate_stop,

    // Gated groups and tags
    output group_t     o_data,
    output logic       o_gate,
    output pulse_cmd_t o_tag,
    output logic       o_tag_empty,

    // Faults and counters
    output log_evt_t        o_log,
    output ingress_report_t o_report,
    output count_evt_t      o_count
);

  // Input register plus the delay that lines the group up with its gate command
  localparam int ALIGN_STAGES = ALIGN_CLOCKS;

  // ===========================================================================
  // Input register and alignment delay
  // ===========================================================================

  group_t             align_data_r [ALIGN_STAGES];
  logic   [LANES-1:0] align_valid_r[ALIGN_STAGES];
  logic   [LANES-1:0] align_ovr_r  [ALIGN_STAGES];

  always_ff @(posedge i_clk) begin
    align_data_r[0] <= i_adc_data;
    for (int stage = 1; stage < ALIGN_STAGES; stage++) begin
      align_data_r[stage] <= align_data_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < ALIGN_STAGES; stage++) begin
        align_valid_r[stage] <= '0;
        align_ovr_r[stage]   <= '0;
      end
    end else begin
      align_valid_r[0] <= i_adc_valid;
      align_ovr_r[0]   <= i_adc_ovr;
      for (int stage = 1; stage < ALIGN_STAGES; stage++) begin
        align_valid_r[stage] <= align_valid_r[stage-1];
        align_ovr_r[stage]   <= align_ovr_r[stage-1];
      end
    end
  end

  // ===========================================================================
  // Lane checks
  // ===========================================================================

  group_t             aligned;
  logic   [LANES-1:0] aligned_valid;
  logic   [LANES-1:0] good;
  logic               partial;

  assign aligned = align_data_r[ALIGN_STAGES-1];
  assign aligned_valid = align_valid_r[ALIGN_STAGES-1];

  always_comb begin
    if (BUILD == BUILD_W) begin
      good = {LANES{&aligned_valid}};
      partial = (aligned_valid != '0) && !(&aligned_valid);
    end else begin
      good = aligned_valid;
      partial = 1'b0;
    end
  end

  // ===========================================================================
  // Stage 28: DC correction and gate command
  // ===========================================================================

  group_t                  dc;
  group_t                  corrected;
  group_t                  corrected_r;
  group_t                  raw_r;
  logic       [ LANES-1:0] good_r;
  logic       [ LANES-1:0] ovr_r;
  logic                    partial_r;
  pulse_cmd_t              cmd_r;
  logic                    cw_r;
  logic                    stop_r;
  logic                    envelope_mode_r;
  logic       [GATE_W-1:0] delay_r;
  logic       [GATE_W-1:0] width_r;
  logic       [GATE_W-1:0] arm_r;
  /* verilator lint_off UNUSEDSIGNAL */
  scene_t                  cmd_scene;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [SAMPLE_W-1:0] sub_sat(input logic signed [SAMPLE_W-1:0] x,
                                                         input logic signed [SAMPLE_W-1:0] y);
    logic signed [SAMPLE_W:0] diff;
    diff = {x[SAMPLE_W-1], x} - {y[SAMPLE_W-1], y};
    if (diff[SAMPLE_W] != diff[SAMPLE_W-1]) begin
      return diff[SAMPLE_W] ? {1'b1, {(SAMPLE_W - 1) {1'b0}}} : {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end
    return diff[SAMPLE_W-1:0];
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      corrected[lane].re = good[lane] ? sub_sat(aligned[lane].re, dc[lane].re) : '0;
      corrected[lane].im = good[lane] ? sub_sat(aligned[lane].im, dc[lane].im) : '0;
    end
  end

  assign cmd_scene = i_scene[i_gate_cmd.info.bank];

  always_ff @(posedge i_clk) begin
    corrected_r <= corrected;
    raw_r <= aligned;
    delay_r <= cmd_scene.gate_delay;
    width_r <= cmd_scene.gate_width;
    arm_r <= cmd_scene.arm_window;
    cw_r <= cmd_scene.cw_mode;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      good_r <= '0;
      ovr_r <= '0;
      partial_r <= 1'b0;
      cmd_r <= '0;
      stop_r <= 1'b0;
      envelope_mode_r <= 1'b0;
    end else begin
      good_r <= good;
      ovr_r <= align_ovr_r[ALIGN_STAGES-1];
      partial_r <= partial;
      cmd_r <= i_gate_cmd;
      stop_r <= i_gate_stop;
      envelope_mode_r <= i_ctrl.gate_envelope;
    end
  end

  // ===========================================================================
  // DC tracker
  // ===========================================================================

  logic hold;
  logic cw_hold;
  logic cw_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_hold_r <= 1'b0;
    end else begin
      cw_hold_r <= cw_hold;
    end
  end

  prt_dc_track u_dc (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_ctrl.dc_enable),
      .i_shift   (i_ctrl.dc_shift),
      .i_sample  (raw_r),
      .i_update  (good_r & {LANES{!hold}}),
      .i_run     (cw_hold),
      .i_run_held(cw_hold_r),
      .o_dc      (dc)
  );

  // ===========================================================================
  // Envelope and gate
  // ===========================================================================

  logic above;
  logic below;

  prt_envelope u_envelope (
      .i_sample(corrected_r),
      .i_high  (i_ctrl.env_high),
      .i_low   (i_ctrl.env_low),
      .o_above (above),
      .o_below (below)
  );

  prt_gate u_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd          (cmd_r),
      .i_cw           (cw_r),
      .i_stop         (stop_r),
      .i_envelope_mode(envelope_mode_r),
      .i_delay        (delay_r),
      .i_width        (width_r),
      .i_arm          (arm_r),
      .i_min_width    (i_ctrl.env_min_width),
      .i_data         (corrected_r),
      .i_good         (good_r),
      .i_ovr          (ovr_r),
      .i_partial      (partial_r),
      .i_above        (above),
      .i_below        (below),
      .o_hold         (hold),
      .o_cw_hold      (cw_hold),
      .o_data         (o_data),
      .o_gate         (o_gate),
      .o_tag          (o_tag),
      .o_tag_empty    (o_tag_empty),
      .o_log          (o_log),
      .o_report       (o_report),
      .o_count        (o_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (ALIGN_STAGES + 3 == LAT_INGRESS)
    else $fatal(1, "ingress latency does not match LAT_INGRESS");
  end

  a_gate_cmd_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gate_cmd.valid |=> !i_gate_cmd.valid);

  a_gate_stop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gate_stop |-> !i_gate_cmd.valid);
`endif

endmodule
