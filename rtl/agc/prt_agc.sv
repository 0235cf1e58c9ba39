// =============================================================================
// prt_agc.sv : output gain, saturation, peak and gain update
// =============================================================================

module prt_agc
  import prt_pkg::*;
#(
    // Both builds scale four lanes of I and Q in the same way
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e BUILD = BUILD_W
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic i_clk,
    input logic i_rst_n,

    input tree_group_t       i_tree,
    input marker_t           i_marker,
    // Clutter and noise of the group on i_tree one clock before, zero when
    // left unconnected
    input tree_group_t       i_clutter = '0,
    input tree_group_t       i_noise = '0,
    // Only the AGC and timing fields of the set-up, scenes and notice are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t             i_ctrl,
    input scene_t      [1:0] i_scene,
    input notice_t           i_notice = '0,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic       [       LANES-1:0] o_dac_valid,
    output group_t                        o_dac_data,
    output logic       [       LANES-1:0] o_dac_ovr,
    output logic                          o_pulse_marker,
    output logic                          o_cpi_marker,
    output marker_t                       o_out_marker,
    output logic       [GAIN_SHIFT_W-1:0] o_gain_shift,
    output logic       [ GAIN_FINE_W-1:0] o_gain_fine,
    output logic       [             2:0] o_saturations,
    output count_evt_t                    o_count
);

  // ===========================================================================
  // Formats
  // ===========================================================================

  localparam int COMPONENTS = 2 * LANES;
  localparam int PROD_W = TREE_W + GAIN_FINE_W + 1;
  localparam int PART_W = 14;
  localparam int PART_PROD_W = PART_W + GAIN_FINE_W;
  localparam int HIGH_W = TREE_W - 2 * PART_W;
  localparam int HIGH_PROD_W = HIGH_W + GAIN_FINE_W + 1;
  localparam int LOW_SUM_W = 2 * PART_W + GAIN_FINE_W;
  localparam int ROUND_SHIFT = 14;
  localparam int SCALED_W = PROD_W - ROUND_SHIFT;
  localparam int PEAK_W = TREE_W;
  localparam int PEAK_INDEX_W = $clog2(PEAK_W);
  localparam int STAGES = LAT_AGC;

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Reset gain, equal to the reset value of AGC_MANUAL
  localparam logic [GAIN_SHIFT_W-1:0] RESET_SHIFT = GAIN_SHIFT_W'(17);
  localparam logic [GAIN_FINE_W-1:0] RESET_FINE = GAIN_FINE_W'(16'h8000);
  localparam logic [GAIN_SHIFT_W-1:0] SHIFT_LIMIT = GAIN_SHIFT_W'(40);

  typedef logic signed [TREE_W-1:0] value_t;
  typedef value_t [COMPONENTS-1:0] values_t;

  typedef struct packed {
    logic [GAIN_SHIFT_W-1:0] shift;
    logic [GAIN_FINE_W-1:0]  fine;
  } gain_t;

  // ===========================================================================
  // Reciprocal seed table
  // ===========================================================================

  localparam int SEED_INDEX_W = 6;
  localparam int SEEDS = 1 << SEED_INDEX_W;
  localparam int SEED_W = 16;

  // Built at elaboration from interval midpoints, so no divider is synthesized
  function automatic logic [SEEDS*SEED_W-1:0] seed_table();
    logic [SEEDS*SEED_W-1:0] table_bits;
    longint unsigned midpoint;
    for (int index = 0; index < SEEDS; index++) begin
      midpoint = longint'(32768 + 512 * index + 256);
      table_bits[index*SEED_W+:SEED_W] = SEED_W'((64'd1 << 31) / midpoint);
    end
    return table_bits;
  endfunction

  localparam logic [SEEDS*SEED_W-1:0] SEED_TABLE = seed_table();

  function automatic logic [PEAK_INDEX_W-1:0] lead_one_peak(logic [PEAK_W-1:0] value);
    logic [PEAK_INDEX_W-1:0] position;
    position = '0;
    for (int b = 0; b < PEAK_W; b++) begin
      if (value[b]) begin
        position = PEAK_INDEX_W'(b);
      end
    end
    return position;
  endfunction

  function automatic logic [4:0] lead_one_product(logic [31:0] value);
    logic [4:0] position;
    position = '0;
    for (int b = 0; b < 32; b++) begin
      if (value[b]) begin
        position = 5'(b);
      end
    end
    return position;
  endfunction

  // ===========================================================================
  // Reset tracking
  // ===========================================================================

  // Stage k is live when its group entered after the last reset edge
  logic [STAGES-1:0] live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= '0;
    end else begin
      live_r <= {live_r[STAGES-2:0], 1'b1};
    end
  end

  // ===========================================================================
  // Markers
  // ===========================================================================

  marker_t [STAGES-2:0] marker_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_r <= '0;
    end else begin
      marker_r <= {marker_r[STAGES-3:0], i_marker};
    end
  end

  // ===========================================================================
  // Input and sum stages
  // ===========================================================================

  // Tree, clutter and noise stay below 2^40 in magnitude, so the sum keeps
  // the tree width and cannot wrap
  localparam int SUM_LOW_W = 21;
  localparam int SUM_CARRY_W = 2;
  localparam int SUM_HIGH_W = TREE_W - SUM_LOW_W;

  typedef logic [SUM_LOW_W+SUM_CARRY_W-1:0] sum_low_t;
  typedef logic [SUM_HIGH_W-1:0] sum_high_t;

  values_t   in_r;
  values_t   clutter;
  values_t   noise;
  sum_low_t  sum_low_r [COMPONENTS];
  sum_high_t sum_high_r[COMPONENTS];
  values_t   sum;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      clutter[2*lane]   = i_clutter[lane].re;
      clutter[2*lane+1] = i_clutter[lane].im;
      noise[2*lane]     = i_noise[lane].re;
      noise[2*lane+1]   = i_noise[lane].im;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_r[2*lane]   <= i_tree[lane].re;
      in_r[2*lane+1] <= i_tree[lane].im;
    end
  end

  // Split the sum at bit 21 because the clutter and noise ports arrive late
  // in the clock. The carry of the low part is added in the next clock,
  // which was a plain copy, and the latency stays the same.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      sum_low_r[c] <= sum_low_t'(in_r[c][SUM_LOW_W-1:0]) + sum_low_t'(clutter[c][SUM_LOW_W-1:0])
          + sum_low_t'(noise[c][SUM_LOW_W-1:0]);
      sum_high_r[c] <= in_r[c][TREE_W-1:SUM_LOW_W] + clutter[c][TREE_W-1:SUM_LOW_W]
          + noise[c][TREE_W-1:SUM_LOW_W];
    end
  end

  // Carry of the low part
  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      sum[c][SUM_LOW_W-1:0] = sum_low_r[c][SUM_LOW_W-1:0];
      sum[c][TREE_W-1:SUM_LOW_W] = sum_high_r[c]
          + SUM_HIGH_W'(sum_low_r[c][SUM_LOW_W+SUM_CARRY_W-1:SUM_LOW_W]);
    end
  end

  // ===========================================================================
  // Continuous-wave peak restart
  // ===========================================================================

  localparam int TIME_W = 18;
  localparam int NOTICE_SUM_W = GATE_W + 1;
  localparam int DISTANCE_W = TIME_W + 1;
  localparam int RESTART_DEPTH = TAG_FIFO_DEPTH;
  localparam int RESTART_COUNT_W = $clog2(RESTART_DEPTH + 1);
  // A marker starts the peak two clocks after its arrival, and the distance
  // is taken one clock after the notice
  localparam int MARKER_TO_START = 2;
  localparam int RESTART_BASE = LATENCY_CLOCKS - LAT_AGC - AGC_LEAD_CLOCKS + MARKER_TO_START - 1;

  typedef struct packed {
    logic              late;
    logic [TIME_W-1:0] due;
  } restart_t;

  logic                              notice_use_r;
  logic        [   NOTICE_SUM_W-1:0] notice_sum_r;
  logic signed [   NOTICE_AGE_W-1:0] notice_age_r;
  logic        [         TIME_W-1:0] time_r;
  logic signed [     DISTANCE_W-1:0] distance;
  restart_t                          restart_new;
  restart_t                          restart_head;
  logic                              restart_ready;
  logic                              restart_waiting;
  logic        [RESTART_COUNT_W-1:0] restart_count;
  logic                              lead_start;
  logic                              notice_bank;

  assign notice_bank = i_notice.info.bank;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      notice_use_r <= 1'b0;
      time_r <= '0;
    end else begin
      notice_use_r <= i_notice.valid && i_notice.info.cpi_first && i_scene[notice_bank].cw_mode;
      time_r <= time_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    notice_sum_r <= NOTICE_SUM_W'(i_scene[notice_bank].gate_delay)
        + NOTICE_SUM_W'(i_scene[notice_bank].coarse_delay);
    notice_age_r <= i_notice.age;
  end

  // Restart at the notice's own group when the notice is too late
  assign distance = DISTANCE_W'(notice_sum_r) + DISTANCE_W'(RESTART_BASE) - DISTANCE_W'(notice_age_r);
  assign restart_new.late = (distance < DISTANCE_W'(1));
  assign restart_new.due = time_r + (restart_new.late ? TIME_W'(1) : distance[TIME_W-1:0]);

  prt_fifo #(
      .WIDTH($bits(restart_t)),
      .DEPTH(RESTART_DEPTH)
  ) u_restarts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(notice_use_r),
      .o_push_ready(restart_ready),
      .i_push_data (restart_new),
      .o_pop_valid (restart_waiting),
      .i_pop_ready (lead_start),
      .o_pop_data  (restart_head),
      .o_count     (restart_count)
  );

  assign lead_start = restart_waiting && (restart_head.due == time_r);

  // ===========================================================================
  // Peak per CPI
  // ===========================================================================

  logic [PEAK_W-1:0] abs_r        [COMPONENTS];
  logic [PEAK_W-1:0] max4_r       [         4];
  logic [PEAK_W-1:0] max2_r       [         2];
  logic [PEAK_W-1:0] max1_r;
  logic [       3:0] peak_start_r;
  logic [PEAK_W-1:0] peak_r;
  logic              cpi_start;
  logic              marker_cw;
  logic              peak_start;

  assign cpi_start  = marker_r[1].valid && marker_r[1].info.cpi_first;
  assign marker_cw  = i_scene[marker_r[1].info.bank].cw_mode;
  assign peak_start = (cpi_start && !marker_cw) || lead_start;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      abs_r[c] <= '0;
      if (live_r[1]) begin
        abs_r[c] <= sum[c][TREE_W-1] ? PEAK_W'(-sum[c]) : PEAK_W'(sum[c]);
      end
    end

    for (int i = 0; i < 4; i++) begin
      max4_r[i] <= (abs_r[2*i] > abs_r[2*i+1]) ? abs_r[2*i] : abs_r[2*i+1];
    end

    for (int i = 0; i < 2; i++) begin
      max2_r[i] <= (max4_r[2*i] > max4_r[2*i+1]) ? max4_r[2*i] : max4_r[2*i+1];
    end

    max1_r <= (max2_r[0] > max2_r[1]) ? max2_r[0] : max2_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_start_r <= '0;
      peak_r <= '0;
    end else begin
      peak_start_r <= {peak_start_r[2:0], peak_start};
      if (peak_start_r[3] || (max1_r > peak_r)) begin
        peak_r <= max1_r;
      end
    end
  end

  // ===========================================================================
  // Automatic gain calculation
  // ===========================================================================

  // Runs every clock on the stored peak, ten clocks deep, so a result is
  // always ready when a CPI-first marker arrives
  logic        [      PEAK_W-1:0] calc_peak_r;
  logic        [PEAK_INDEX_W-1:0] calc_lead_r;
  logic        [            14:0] calc_target_r [1:7];
  logic        [PEAK_INDEX_W-1:0] calc_k_r      [2:9];
  logic                           calc_keep_r   [1:9];
  logic        [            15:0] norm_r        [2:3];
  logic        [      SEED_W-1:0] seed_r        [3:5];
  logic        [            31:0] seed_prod_r;
  logic        [            31:0] error_r;
  logic        [            31:0] newton_low_r;
  logic        [            31:0] newton_high_r;
  logic        [            16:0] recip_r;
  logic        [            31:0] scaled_r      [8:9];
  logic        [             4:0] scaled_lead_r;
  logic        [            47:0] newton_sum;
  logic signed [             7:0] raw_shift;
  gain_t                          cand_nxt;
  gain_t                          cand_r;
  logic                           cand_keep_r;

  assign newton_sum = {newton_high_r, 16'b0} + 48'(newton_low_r);
  assign raw_shift  = 8'sd16 + 8'(calc_k_r[9]) - 8'(scaled_lead_r);

  always_comb begin
    cand_nxt.shift = raw_shift[GAIN_SHIFT_W-1:0];
    cand_nxt.fine  = GAIN_FINE_W'(scaled_r[9] >> (scaled_lead_r - 5'd15));
    if (raw_shift < 0) begin
      cand_nxt.shift = '0;
      cand_nxt.fine  = '1;
    end else if (raw_shift > 8'sd40) begin
      cand_nxt.shift = SHIFT_LIMIT;
      cand_nxt.fine  = GAIN_FINE_W'(scaled_r[9] >> (scaled_lead_r - 5'd14));
    end
  end

  always_ff @(posedge i_clk) begin
    // Leading one
    calc_peak_r <= peak_r;
    calc_lead_r <= lead_one_peak(peak_r);
    calc_keep_r[1] <= (peak_r == '0) || (i_ctrl.agc_target == '0);
    calc_target_r[1] <= i_ctrl.agc_target;

    // Normalize to 16 bits
    norm_r[2] <= 16'((calc_peak_r << (PEAK_INDEX_W'(PEAK_W - 1) - calc_lead_r)) >> (PEAK_W - 16));
    calc_k_r[2] <= calc_lead_r;

    // Seed
    seed_r[3] <= SEED_TABLE[norm_r[2][14:9]*SEED_W+:SEED_W];
    norm_r[3] <= norm_r[2];

    // Newton step
    seed_prod_r <= norm_r[3] * seed_r[3];
    error_r <= 32'((33'd1 << 32) - 33'(seed_prod_r));
    newton_low_r <= seed_r[5] * error_r[15:0];
    newton_high_r <= seed_r[5] * error_r[31:16];
    recip_r <= 17'(newton_sum >> 31);

    // Scale by the target
    scaled_r[8] <= calc_target_r[7] * recip_r;
    scaled_lead_r <= lead_one_product(scaled_r[8]);
    scaled_r[9] <= scaled_r[8];

    cand_r <= cand_nxt;
    cand_keep_r <= calc_keep_r[9];

    for (int i = 2; i <= 9; i++) begin
      calc_keep_r[i] <= calc_keep_r[i-1];
    end
    for (int i = 2; i <= 7; i++) begin
      calc_target_r[i] <= calc_target_r[i-1];
    end
    for (int i = 3; i <= 9; i++) begin
      calc_k_r[i] <= calc_k_r[i-1];
    end
    for (int i = 4; i <= 5; i++) begin
      seed_r[i] <= seed_r[i-1];
    end
  end

  // ===========================================================================
  // Gain in use
  // ===========================================================================

  gain_t gain_r;
  gain_t gain_nxt;
  logic  scene_bank;

  assign scene_bank = marker_r[1].info.bank;

  always_comb begin
    gain_nxt = gain_r;
    if (cpi_start) begin
      case (i_ctrl.agc_mode)
        AGC_MANUAL: begin
          gain_nxt.shift = i_ctrl.agc_manual_shift;
          gain_nxt.fine  = i_ctrl.agc_manual_fine;
        end
        AGC_FROZEN: begin
          gain_nxt = gain_r;
        end
        default: begin
          if (marker_r[1].info.scene_first) begin
            gain_nxt.shift = i_scene[scene_bank].agc_init_shift;
            gain_nxt.fine  = i_scene[scene_bank].agc_init_fine;
          end else if (!cand_keep_r) begin
            gain_nxt = cand_r;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r <= '{shift: RESET_SHIFT, fine: RESET_FINE};
    end else begin
      gain_r <= gain_nxt;
    end
  end

  // ===========================================================================
  // Multiply
  // ===========================================================================

  values_t                       mul_r;
  logic        [PART_PROD_W-1:0] part_low_r  [COMPONENTS];
  logic        [PART_PROD_W-1:0] part_mid_r  [COMPONENTS];
  logic signed [HIGH_PROD_W-1:0] part_high_r [COMPONENTS];
  logic        [  LOW_SUM_W-1:0] low_sum_r   [COMPONENTS];
  logic signed [HIGH_PROD_W-1:0] high_r      [COMPONENTS];
  logic signed [     PROD_W-1:0] prod_r      [COMPONENTS];
  gain_t       [     STAGES-1:4] gain_pipe_r;

  always_ff @(posedge i_clk) begin
    mul_r <= sum;
    gain_pipe_r[4] <= gain_r;
    for (int s = 5; s < STAGES; s++) begin
      gain_pipe_r[s] <= gain_pipe_r[s-1];
    end
  end

  // Three partial products of at most 14 by 17 bits
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      part_low_r[c]  <= mul_r[c][PART_W-1:0] * gain_r.fine;
      part_mid_r[c]  <= mul_r[c][2*PART_W-1:PART_W] * gain_r.fine;
      part_high_r[c] <= $signed(mul_r[c][TREE_W-1:2*PART_W]) * $signed({1'b0, gain_r.fine});
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      low_sum_r[c] <= {part_mid_r[c], PART_W'(0)} + LOW_SUM_W'(part_low_r[c]);
      high_r[c] <= part_high_r[c];
    end
  end

  // Only the bits above the two low parts carry into the high product
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      prod_r[c][2*PART_W-1:0] <= low_sum_r[c][2*PART_W-1:0];
      prod_r[c][PROD_W-1:2*PART_W] <= (PROD_W - 2 * PART_W)'(high_r[c] + $signed(
          {1'b0, low_sum_r[c][LOW_SUM_W-1:2*PART_W]}
      ));
    end
  end

  // ===========================================================================
  // Shift, round and saturate
  // ===========================================================================

  logic signed [  SCALED_W-1:0] scaled_value_r[COMPONENTS];
  logic signed [  SCALED_W-1:0] rounded_r     [COMPONENTS];
  logic signed [  SAMPLE_W-1:0] clamped_r     [COMPONENTS];
  logic        [COMPONENTS-1:0] clipped_r;

  // floor((p + 2^(14+n)) / 2^(15+n)) equals (floor(p / 2^(14+n)) + 1) >> 1
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      scaled_value_r[c] <= SCALED_W'(prod_r[c] >>> (7'(ROUND_SHIFT) + 7'(gain_pipe_r[6].shift)));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      rounded_r[c] <= (scaled_value_r[c] + $signed(SCALED_W'(1))) >>> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < COMPONENTS; c++) begin
      clipped_r[c] <= 1'b1;
      if (rounded_r[c] > SCALED_W'(SAMPLE_MAX)) begin
        clamped_r[c] <= SAMPLE_MAX;
      end else if (rounded_r[c] < SCALED_W'(SAMPLE_MIN)) begin
        clamped_r[c] <= SAMPLE_MIN;
      end else begin
        clamped_r[c] <= SAMPLE_W'(rounded_r[c]);
        clipped_r[c] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  logic    [LANES-1:0] lane_clipped;
  logic    [      2:0] lane_count;
  logic    [LANES-1:0] dac_valid_r;
  group_t              dac_data_r;
  logic    [LANES-1:0] dac_ovr_r;
  marker_t             out_marker_r;
  gain_t               out_gain_r;
  logic    [      2:0] saturations_r;

  always_comb begin
    lane_count = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_clipped[lane] = clipped_r[2*lane] || clipped_r[2*lane+1];
      lane_count = lane_count + 3'(lane_clipped[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dac_valid_r <= '0;
      dac_data_r <= '0;
      dac_ovr_r <= '0;
      out_marker_r <= '0;
      out_gain_r <= '0;
      saturations_r <= '0;
    end else begin
      dac_valid_r <= '1;
      dac_data_r <= '0;
      dac_ovr_r <= '0;
      out_marker_r <= '0;
      out_gain_r <= '0;
      saturations_r <= '0;
      if (live_r[STAGES-2]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          dac_data_r[lane].re <= clamped_r[2*lane];
          dac_data_r[lane].im <= clamped_r[2*lane+1];
        end
        dac_ovr_r <= lane_clipped;
        out_marker_r <= marker_r[STAGES-2];
        out_gain_r <= gain_pipe_r[STAGES-1];
        saturations_r <= lane_count;
      end
    end
  end

  always_comb begin
    o_count = '0;
    o_count[CNT_OUT_SAT] = (saturations_r != '0);
  end

  assign o_dac_valid = dac_valid_r;
  assign o_dac_data = dac_data_r;
  assign o_dac_ovr = dac_ovr_r;
  assign o_out_marker = out_marker_r;
  assign o_pulse_marker = out_marker_r.valid;
  assign o_cpi_marker = out_marker_r.valid && out_marker_r.info.cpi_first;
  assign o_gain_shift = out_gain_r.shift;
  assign o_gain_fine = out_gain_r.fine;
  assign o_saturations = saturations_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_marker_aligned :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    live_r[STAGES-1] |-> (o_out_marker == $past(
      i_marker, STAGES
  )));

  a_gain_at_cpi_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[0] && (gain_r != $past(
      gain_r
  )) |-> $past(
      cpi_start
  ));

  a_gain_stable_in_cpi :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_r[STAGES-1] && $past(
      live_r[STAGES-1]
  ) && (o_gain_shift != $past(
      o_gain_shift
  ) || o_gain_fine != $past(
      o_gain_fine
  )) |-> o_cpi_marker);

  a_saturation_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_saturations == 3'($countones(
      o_dac_ovr
  )));

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_checks
    a_clipped_full_scale :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      o_dac_ovr[lane] |-> (o_dac_data[lane].re == SAMPLE_MAX) || (o_dac_data[lane].re == SAMPLE_MIN)
                       || (o_dac_data[lane].im == SAMPLE_MAX) || (o_dac_data[lane].im == SAMPLE_MIN)
    );
  end

  // Clutter and noise bounds that, with the tree bound of 2^39, keep the sum
  // stage from wrapping
  localparam logic signed [TREE_W-1:0] CLUTTER_BOUND = TREE_W'(64'd1 << 34);
  localparam logic signed [TREE_W-1:0] NOISE_BOUND = TREE_W'(64'd1 << 31);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sum_bounds
    a_sum_operands :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_clutter[lane].re < CLUTTER_BOUND) && (i_clutter[lane].re > -CLUTTER_BOUND)
      && (i_clutter[lane].im < CLUTTER_BOUND) && (i_clutter[lane].im > -CLUTTER_BOUND)
      && (i_noise[lane].re < NOISE_BOUND) && (i_noise[lane].re > -NOISE_BOUND)
      && (i_noise[lane].im < NOISE_BOUND) && (i_noise[lane].im > -NOISE_BOUND)
    );
  end

  // Restarts of continuous-wave CPIs
  logic                       restart_seen_r;
  logic                       restart_exact_r;
  logic [         TIME_W-1:0] last_due_r;
  logic [         TIME_W-1:0] due_step;
  logic [AGC_LEAD_CLOCKS-1:0] lead_history_r;

  assign due_step = restart_new.due - last_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_seen_r <= 1'b0;
      restart_exact_r <= 1'b0;
      last_due_r <= '0;
      lead_history_r <= '0;
    end else begin
      lead_history_r <= {lead_history_r[AGC_LEAD_CLOCKS-2:0], lead_start};
      if (lead_start) begin
        restart_seen_r  <= 1'b1;
        restart_exact_r <= !restart_head.late;
      end else if (cpi_start && marker_cw) begin
        restart_seen_r <= 1'b0;
      end
      if (notice_use_r) begin
        last_due_r <= restart_new.due;
      end
    end
  end

  a_restart_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_use_r |-> restart_ready);

  a_restart_order :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    notice_use_r && (restart_count != '0) |-> !due_step[TIME_W-1]
  );

  a_cw_cpi_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpi_start && marker_cw |-> restart_seen_r);

  a_cw_restart_on_time :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    cpi_start && marker_cw && restart_exact_r |-> lead_history_r[AGC_LEAD_CLOCKS-1]
  );

  a_valid_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_dac_valid == '1);
`endif

endmodule
