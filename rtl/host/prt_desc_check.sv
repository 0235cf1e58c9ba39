// =============================================================================
// prt_desc_check.sv : descriptor CRC, range and scene rule checks
// =============================================================================

module prt_desc_check
  import prt_pkg::*;
#(
    parameter int BEAT_INDEX_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_start,
    input logic                    i_beat_valid,
    input logic [BEAT_INDEX_W-1:0] i_beat_index,
    // Only the checked fields of the beats and scenes are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  AXI_DATA_W-1:0] i_beat_data,
    input logic [            31:0] i_crc,

    input scene_t i_scene_new,
    input scene_t i_scene_active,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_valid,
    output logic o_crc_ok,
    output logic o_range_ok,
    output logic o_budget_ok,
    output logic o_window_ok,
    output logic o_mode_ok,
    output logic o_step_ok
);

  localparam int COUNT_W = 3;
  localparam int SCAT_TOTAL_W = SCAT_INDEX_W + 1;
  localparam int CONTRIB_TOTAL_W = PATH_INDEX_W + 1;
  localparam int SUM_W = 19;
  localparam int AGC_SHIFT_MAX = 40;
  localparam int EVAL_STAGES = 4;

  // ===========================================================================
  // Beat sections
  // ===========================================================================

  logic [  TARGET_INDEX_W:0] target_offset;
  logic [  SCAT_INDEX_W-1:0] scat_offset;
  logic                      target_beat;
  logic                      scat_beat;
  logic                      magic_beat;
  logic                      crc_beat;
  logic [TARGET_INDEX_W-1:0] target_index;
  logic [TARGET_INDEX_W-1:0] scat_target;
  logic [               1:0] scat_slot;
  logic [       COUNT_W-1:0] beat_scatterers;
  logic [               3:0] beat_paths;

  assign target_offset = (TARGET_INDEX_W + 1)'(i_beat_index - BEAT_INDEX_W'(DESC_TARGET_BASE));
  assign scat_offset = SCAT_INDEX_W'(i_beat_index - BEAT_INDEX_W'(DESC_SCAT_BASE));

  assign magic_beat = i_beat_valid && (i_beat_index == '0);
  assign target_beat = i_beat_valid && (i_beat_index >= BEAT_INDEX_W'(DESC_TARGET_BASE))
      && (i_beat_index < BEAT_INDEX_W'(DESC_SCAT_BASE)) && target_offset[0];
  assign scat_beat = i_beat_valid && (i_beat_index >= BEAT_INDEX_W'(DESC_SCAT_BASE))
      && (i_beat_index < BEAT_INDEX_W'(DESC_PATH_BASE));
  assign crc_beat = i_beat_valid && (i_beat_index == BEAT_INDEX_W'(DESC_CRC_BEAT));

  assign target_index = target_offset[1+:TARGET_INDEX_W];
  assign scat_target = scat_offset[2+:TARGET_INDEX_W];
  assign scat_slot = scat_offset[1:0];

  // Second beat of a target record: scatterers in bits 138:136 of the word
  assign beat_scatterers = i_beat_data[10:8];
  assign beat_paths = i_beat_data[67:64];

  // ===========================================================================
  // Counts of used scatterers and paths
  // ===========================================================================

  logic [    MAX_TARGETS-1:0][COUNT_W-1:0] scatterers_r;
  logic [   SCAT_TOTAL_W-1:0]              scat_total_r;
  logic [CONTRIB_TOTAL_W-1:0]              contrib_total_r;
  logic                                    count_error_r;
  logic                                    magic_ok_r;
  logic                                    crc_ok_r;
  logic                                    target_used;
  logic                                    scat_used;

  assign target_used = ({1'b0, target_index} < i_scene_new.targets);
  assign scat_used = ({1'b0, scat_target} < i_scene_new.targets)
      && ({1'b0, scat_slot} < scatterers_r[scat_target]);

  always_ff @(posedge i_clk) begin
    if (target_beat) begin
      scatterers_r[target_index] <= beat_scatterers;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      scat_total_r <= '0;
      contrib_total_r <= '0;
      count_error_r <= 1'b0;
      magic_ok_r <= 1'b0;
      crc_ok_r <= 1'b0;
    end else begin
      if (magic_beat) begin
        magic_ok_r <= (i_beat_data[31:0] == DESC_MAGIC);
      end
      if (target_beat && target_used && (beat_scatterers > COUNT_W'(MAX_SCATTERERS))) begin
        count_error_r <= 1'b1;
      end
      if (scat_beat && scat_used) begin
        scat_total_r <= scat_total_r + 1'b1;
        contrib_total_r <= contrib_total_r + CONTRIB_TOTAL_W'(beat_paths);
        if (beat_paths > 4'(MAX_PATHS)) begin
          count_error_r <= 1'b1;
        end
      end
      if (crc_beat) begin
        crc_ok_r <= (i_beat_data[31:0] == i_crc);
      end
    end
  end

  // ===========================================================================
  // Rule evaluation
  // ===========================================================================

  localparam int WINDOW_FIXED = WINDOW_CLOCKS + GUARD_CLOCKS;

  logic [    EVAL_STAGES-1:0] stage_r;
  logic                       header_ok_r;
  logic [          SUM_W-1:0] window_first_r;
  logic [          SUM_W-1:0] window_second_r;
  logic [CONTRIB_TOTAL_W-1:0] budget_load_r;
  logic [          SUM_W-1:0] step_first_r;
  logic [          SUM_W-1:0] step_second_r;
  logic [          SUM_W-1:0] step_left_r;
  logic [          SUM_W-1:0] window_need_r;
  logic [          SUM_W-1:0] budget_need_r;
  logic [          SUM_W-1:0] step_partial_r;
  logic [          SUM_W-1:0] step_need_r;
  logic [          SUM_W-1:0] gate_second_r;
  logic [          SUM_W-1:0] gate_left_r;
  logic [          SUM_W-1:0] gate_need_r;
  logic                       window_ok_r;
  logic                       budget_ok_r;
  logic                       step_ok_r;
  logic                       notice_ok_r;
  logic                       mode_ok_r;
  logic                       delay_same_r;
  logic [          SUM_W-1:0] cw_gate_left_r;
  logic                       cw_gate_ok_r;
  logic [          SUM_W-1:0] cw_step_need_r;
  logic [CONTRIB_TOTAL_W-1:0] half_contrib;

  assign half_contrib = (contrib_total_r + 1'b1) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[EVAL_STAGES-2:0], crc_beat};
    end
  end

  // Stage 1: header ranges and partial sums
  always_ff @(posedge i_clk) begin
    if (stage_r[0]) begin
      header_ok_r <= magic_ok_r
          && (i_scene_new.targets <= 7'(MAX_TARGETS))
          && (i_scene_new.pri >= PRI_W'(PRI_MIN_CLOCKS))
          && (i_scene_new.pri <= PRI_W'(PRI_MAX_CLOCKS))
          && (i_scene_new.cpi_len != '0)
          && (i_scene_new.cpi_len <= CPI_LEN_W'(CPI_MAX_PULSES))
          && (i_scene_new.early <= 9'(EARLY_MAX_CLOCKS))
          && (i_scene_new.late <= 5'(LATE_MAX_CLOCKS))
          && (i_scene_new.coarse_delay <= COARSE_W'(COARSE_MAX_CLOCKS))
          && (i_scene_new.gate_width != '0)
          && (i_scene_new.agc_init_shift <= GAIN_SHIFT_W'(AGC_SHIFT_MAX))
          && (i_scene_new.rate_bin_shift <= BIN_SHIFT_W'(BIN_SHIFT_MAX));
      notice_ok_r <= !i_scene_new.cw_mode || i_scene_new.update_internal
          || ((SUM_W'(i_scene_new.gate_delay) + SUM_W'(i_scene_new.coarse_delay))
              >= SUM_W'(CW_NOTICE_MIN_CLOCKS));
      cw_gate_left_r <= SUM_W'(i_scene_new.gate_delay) + SUM_W'(i_scene_new.early)
          + SUM_W'(GUARD_CLOCKS);
      mode_ok_r <= (i_scene_new.cw_mode == i_scene_active.cw_mode);
      delay_same_r <= (i_scene_new.coarse_delay == i_scene_active.coarse_delay);
      window_first_r <= SUM_W'(i_scene_new.gate_delay) + SUM_W'(i_scene_new.arm_window);
      window_second_r <= SUM_W'(i_scene_new.gate_width) + SUM_W'(i_scene_new.early)
          + SUM_W'(WINDOW_FIXED);
      budget_load_r <= (CONTRIB_TOTAL_W'(scat_total_r) > half_contrib)
                       ? CONTRIB_TOTAL_W'(scat_total_r) : half_contrib;
      // The first pulse of the new scene follows the last of the active one
      // by the new scene's PRI less its early window
      step_first_r <= SUM_W'(i_scene_active.gate_delay) + SUM_W'(i_scene_active.arm_window);
      step_second_r <= SUM_W'(i_scene_active.gate_width) + SUM_W'(i_scene_new.early)
          + SUM_W'(WINDOW_FIXED);
      step_left_r <= SUM_W'(i_scene_new.pri) + SUM_W'(i_scene_new.gate_delay)
          + SUM_W'(i_scene_new.coarse_delay);
      gate_second_r <= SUM_W'(i_scene_active.gate_width) + SUM_W'(i_scene_new.early);
      gate_left_r <= SUM_W'(i_scene_new.pri) + SUM_W'(i_scene_new.gate_delay);
    end
  end

  // Stage 2: requirements
  always_ff @(posedge i_clk) begin
    if (stage_r[1]) begin
      window_need_r <= window_first_r + window_second_r;
      budget_need_r <= SUM_W'(budget_load_r) + SUM_W'(i_scene_new.early)
          + SUM_W'(UPDATE_OVERHEAD_CLOCKS);
      step_partial_r <= step_first_r + step_second_r;
      gate_need_r <= step_first_r + gate_second_r;
      cw_step_need_r <= SUM_W'(i_scene_active.gate_delay) + SUM_W'(i_scene_new.early)
          + SUM_W'(GUARD_CLOCKS);
    end
  end

  // Stage 3: compare the new scene, finish the step sum
  always_ff @(posedge i_clk) begin
    if (stage_r[2]) begin
      window_ok_r  <= (window_need_r <= SUM_W'(i_scene_new.pri));
      budget_ok_r  <= (budget_need_r <= SUM_W'(i_scene_new.pri));
      // A CW gate delay within one PRI keeps the updates in flight as in pulsed mode
      cw_gate_ok_r <= !i_scene_new.cw_mode || (cw_gate_left_r <= SUM_W'(i_scene_new.pri));
      step_need_r  <= step_partial_r + SUM_W'(i_scene_active.coarse_delay);
    end
  end

  // Stage 4: step rule against the active scene
  always_ff @(posedge i_clk) begin
    if (stage_r[3]) begin
      if (i_scene_new.cw_mode) begin
        step_ok_r <= delay_same_r && (gate_left_r >= cw_step_need_r);
      end else begin
        step_ok_r <= (step_left_r >= step_need_r) && (gate_left_r >= gate_need_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      o_valid <= 1'b0;
    end else if (stage_r[EVAL_STAGES-1]) begin
      o_valid <= 1'b1;
    end
  end

  assign o_crc_ok = crc_ok_r;
  assign o_range_ok = header_ok_r && notice_ok_r && cw_gate_ok_r && !count_error_r;
  assign o_budget_ok = budget_ok_r;
  assign o_window_ok = window_ok_r || i_scene_new.cw_mode;
  assign o_mode_ok = mode_ok_r;
  assign o_step_ok = step_ok_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_crc_beat :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    crc_beat |-> (stage_r == '0) && !o_valid
  );

  a_totals_bounded :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (int'(scat_total_r) <= MAX_TARGETS * MAX_SCATTERERS)
      && (int'(contrib_total_r) <= MAX_TARGETS * MAX_SCATTERERS * 15)
  );
`endif

endmodule
