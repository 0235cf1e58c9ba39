// =============================================================================
// prt_amp.sv : amplitude and phase unit
// =============================================================================

module prt_amp
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Pulse number, CPI number and the reserved scene fields are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  pulse_cmd_t                    i_compute,
    input  scene_t     [             1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */
    input  scat_rec_t                     i_scat,
    output logic                          o_credit,
    output logic                          o_path_rd_en,
    output logic                          o_path_rd_bank,
    output logic       [PATH_INDEX_W-2:0] o_path_rd_addr,
    // The reserved upper half of each path record is not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [  AXI_DATA_W-1:0] i_path_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                          o_antenna_rd_en,
    output logic                          o_antenna_rd_bank,
    output logic       [             7:0] o_antenna_rd_addr,
    input  logic       [            31:0] i_antenna_rd_data,
    output contrib_t   [             1:0] o_contrib,
    output logic                          o_set_end
);

  localparam int CHANNELS = channels(BUILD);
  localparam int SAMPLES = samples_per_clock(BUILD);
  localparam int TAP_MAX = tap_delay_max(BUILD);
  localparam int OFFSET_W = 17;
  localparam int POWERS = MAX_PATHS;
  localparam int RATIO_W = 16;
  localparam int RATIO_SCALE = 16;
  localparam int WORD_W = 2;
  localparam int REC_W = $bits(scat_rec_t);
  localparam int LANES_PER_WORD = 2;
  localparam int EXTRA_W = 32;
  localparam int PATH_REC_W = 64;
  // Stages after word issue
  localparam int LANE_OUT_STAGE = 30;
  localparam int PATH_SCALE_STAGE = 4;
  localparam int CHAN_OFFSET_STAGE = 6;
  localparam int RATE_STAGES = 2;
  localparam int SAMPLE_SHIFT = $clog2(SAMPLES);
  localparam int PLAYED_W = GATE_W + 2;
  localparam int ALPHA_EXP_W = $clog2(ALPHA_W);
  localparam int RECIP_W = 18;
  localparam int RECIP_STAGES = 4;

  // ===========================================================================
  // Set control and scene constants
  // ===========================================================================

  logic                               bank_r;
  logic                               active_r;
  logic                               busy_r;
  logic                               set_end_r;
  logic                               scene_bank;
  logic                               compute_valid;
  // Only the fields of this unit are read from the selected scene
  /* verilator lint_off UNUSEDSIGNAL */
  scene_t                             scene;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [    KDELAY_W-1:0]       k_delay_r;
  logic      [    KPHASE_W-1:0]       k_phase_r;
  logic                               doppler_r;
  // Channel phases and the sine of the look angle are read in M only
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [MAX_CHANNELS-1:0][15:0] chan_phase_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [            31:0]       seed_r;
  logic      [    OFFSET_W-1:0]       offset_r;
  logic      [    PLAYED_W-1:0]       played_r;
  logic                               go;
  logic                               pop;
  logic                               set_last;
  scat_rec_t                          head;
  logic                               draw_start_r;
  logic                               draw_seed_r;
  logic                               draw_done;
  logic                               draw_rd_en;
  logic      [            15:0]       draw1;

  assign compute_valid = i_compute.valid;
  assign scene_bank = i_compute.valid ? i_compute.info.bank : bank_r;
  assign scene = i_scene[scene_bank];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r   <= 1'b0;
      active_r <= 1'b0;
      busy_r   <= 1'b0;
    end else begin
      if (i_compute.valid) begin
        bank_r   <= i_compute.info.bank;
        active_r <= 1'b1;
        busy_r   <= 1'b1;
      end else begin
        if (pop && set_last) begin
          active_r <= 1'b0;
        end
        if (set_end_r) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    k_delay_r <= scene.k_delay;
    k_phase_r <= scene.k_phase;
    doppler_r <= scene.doppler_enable;
    chan_phase_r <= scene.chan_phase;
    seed_r <= scene.swerling_seed;
    offset_r <= OFFSET_W'((OFFSET_W'(scene.coarse_delay) + OFFSET_W'(LATENCY_CLOCKS)) * OFFSET_W'(SAMPLES));
    played_r <= (scene.cw_mode ? PLAYED_W'(scene.pri) : PLAYED_W'(scene.gate_width)) << SAMPLE_SHIFT;
  end

  // ===========================================================================
  // Path scales
  // ===========================================================================

  amp_pair_t                   amp_scale_pair;
  amp_pair_t                   ratio_pair;
  amp_pair_t                   ratio_r;
  amp_pair_t                   path_scale_r   [POWERS];
  amp_pair_t                   scale_last_r;
  amp_pair_t                   scale_next;
  logic      [            2:0] power_count_r;
  logic      [            2:0] scale_index_r;
  logic                        scale_write_r;
  logic                        power_busy_r;
  // The ratio mantissa has eight zero bits below its 16 significant bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [AMP_MANT_W+15:0] scale_product;
  /* verilator lint_on UNUSEDSIGNAL */

  prt_amp_normalize #(
      .IN_W (16),
      .SCALE(0)
  ) u_amp_scale_norm (
      .i_x   (scene.amp_scale),
      .o_pair(amp_scale_pair)
  );

  prt_amp_normalize #(
      .IN_W (RATIO_W),
      .SCALE(RATIO_SCALE)
  ) u_ratio_norm (
      .i_x   (scene.path_ratio),
      .o_pair(ratio_pair)
  );

  always_ff @(posedge i_clk) begin
    ratio_r <= ratio_pair;
  end

  // One product per clock, normalized by at most one bit
  assign scale_product = scale_last_r.mantissa * ratio_r.mantissa[AMP_MANT_W-1-:RATIO_W];

  always_comb begin
    scale_next.zero = scale_last_r.zero || ratio_r.zero;
    if (scale_product[AMP_MANT_W+15]) begin
      scale_next.mantissa = scale_product[AMP_MANT_W+15-:AMP_MANT_W];
      scale_next.exponent = scale_last_r.exponent + ratio_r.exponent + AMP_EXP_W'(AMP_MANT_W);
    end else begin
      scale_next.mantissa = scale_product[AMP_MANT_W+14-:AMP_MANT_W];
      scale_next.exponent = scale_last_r.exponent + ratio_r.exponent + AMP_EXP_W'(AMP_MANT_W - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_busy_r  <= 1'b0;
      power_count_r <= '0;
    end else if (i_compute.valid) begin
      power_busy_r  <= 1'b1;
      power_count_r <= 3'd1;
    end else if (power_busy_r) begin
      power_count_r <= power_count_r + 1'b1;
      if (power_count_r == 3'(POWERS - 1)) begin
        power_busy_r <= 1'b0;
      end
    end
  end

  // The table is written one clock after each product, so the product's
  // timing path ends at one register. The last entry lands in the first ready
  // clock, four clocks before the first word reads it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_write_r <= 1'b0;
    end else begin
      scale_write_r <= i_compute.valid || power_busy_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scale_index_r <= i_compute.valid ? '0 : power_count_r;
    if (i_compute.valid) begin
      scale_last_r <= amp_scale_pair;
    end else if (power_busy_r) begin
      scale_last_r <= scale_next;
    end
    if (scale_write_r) begin
      path_scale_r[scale_index_r] <= scale_last_r;
    end
  end

  // ===========================================================================
  // Record FIFO and word sequencer
  // ===========================================================================

  logic [                 REC_W-1:0] head_bits;
  logic                              fifo_ready;
  logic                              fifo_valid;
  logic [$clog2(SCAT_CREDITS+1)-1:0] fifo_count;
  logic                              ready;
  logic [                       2:0] words;
  logic [                WORD_W-1:0] word_r;
  logic                              last_word;
  logic [        LANES_PER_WORD-1:0] lanes;
  logic                              credit_r;

  prt_fifo #(
      .WIDTH(REC_W),
      .DEPTH(SCAT_CREDITS)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(i_scat.valid || i_scat.last),
      .o_push_ready(fifo_ready),
      .i_push_data (i_scat),
      .o_pop_valid (fifo_valid),
      .i_pop_ready (pop),
      .o_pop_data  (head_bits),
      .o_count     (fifo_count)
  );

  assign head = head_bits;
  assign ready = !power_busy_r && !draw_start_r && draw_done;
  assign go = active_r && ready && fifo_valid;
  assign words = head.valid ? 3'((5'(head.paths) + 5'd1) >> 1) : 3'd0;
  assign last_word = (words == 3'd0) || ({1'b0, word_r} == words - 3'd1);
  assign pop = go && last_word;
  assign set_last = head.last;
  assign lanes[0] = (words != 3'd0) && (4'({word_r, 1'b0}) < head.paths);
  assign lanes[1] = (words != 3'd0) && (4'({word_r, 1'b1}) < head.paths);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r   <= '0;
      credit_r <= 1'b0;
    end else begin
      credit_r <= pop;
      if (go) begin
        word_r <= last_word ? '0 : word_r + 1'b1;
      end
    end
  end

  assign o_credit = credit_r;

  // ===========================================================================
  // Stage 0: path word and table reads
  // ===========================================================================

  logic        [LANES_PER_WORD-1:0] slot_lanes_r;
  logic                             slot_last_r;
  logic                             slot_first_r;
  logic        [TARGET_INDEX_W-1:0] slot_target_r;
  logic        [               1:0] slot_scatterer_r;
  logic        [        WORD_W-1:0] slot_word_r;
  logic        [       RANGE_W-1:0] slot_range_r;
  logic        [       ANGLE_W-1:0] slot_angle_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [              17:0] slot_sin_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [              15:0] slot_rcs_r;
  logic                             slot_swerling_r;
  logic                             slot_out_of_range_r;
  logic signed [        RATE_W-1:0] slot_rate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_lanes_r <= '0;
      slot_last_r  <= 1'b0;
    end else begin
      slot_lanes_r <= go ? lanes : '0;
      slot_last_r  <= go && last_word && set_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      slot_first_r        <= word_r == '0;
      slot_target_r       <= head.target;
      slot_scatterer_r    <= head.scatterer;
      slot_word_r         <= word_r;
      slot_range_r        <= head.range;
      slot_angle_r        <= head.look_angle;
      slot_sin_r          <= head.sin_look;
      slot_rcs_r          <= head.rcs_amp;
      slot_swerling_r     <= head.swerling;
      slot_out_of_range_r <= head.out_of_range;
      slot_rate_r         <= doppler_r ? head.range_rate : '0;
    end
  end

  assign o_path_rd_en      = slot_lanes_r[0];
  assign o_path_rd_bank    = bank_r;
  assign o_path_rd_addr    = {slot_target_r, slot_scatterer_r, slot_word_r};
  assign o_antenna_rd_en   = slot_lanes_r[0] && slot_first_r;
  assign o_antenna_rd_bank = bank_r;
  assign o_antenna_rd_addr = slot_angle_r[15:8];
  assign draw_rd_en        = slot_lanes_r[0];

  // ===========================================================================
  // Swerling draws
  // ===========================================================================


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draw_start_r <= 1'b0;
      draw_seed_r  <= 1'b0;
    end else begin
      draw_start_r <= i_compute.valid && (i_compute.info.cpi_first || i_compute.info.scene_first);
      draw_seed_r  <= i_compute.valid && i_compute.info.scene_first;
    end
  end

  prt_amp_swerling u_swerling (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (draw_start_r),
      .i_load_seed(draw_seed_r),
      .i_seed     (seed_r),
      .o_done     (draw_done),
      .i_rd_en    (draw_rd_en),
      .i_rd_target(slot_target_r),
      .o_rd_data  (draw1)
  );

  // ===========================================================================
  // Stage 1: path records arrive
  // ===========================================================================

  logic [LANES_PER_WORD-1:0] lanes1_r;
  logic                      first1_r;
  logic [       RANGE_W-1:0] range1_r;
  logic [              15:0] rcs1_r;
  logic                      swerling1_r;
  logic                      out_of_range1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes1_r <= '0;
    end else begin
      lanes1_r <= slot_lanes_r;
    end
  end

  always_ff @(posedge i_clk) begin
    first1_r        <= slot_first_r;
    range1_r        <= slot_range_r;
    rcs1_r          <= slot_rcs_r;
    swerling1_r     <= slot_swerling_r;
    out_of_range1_r <= slot_out_of_range_r;
  end

  // ===========================================================================
  // Stage 2: path records registered
  // ===========================================================================

  // The read data comes unregistered through the table row mux, so it is
  // registered before the range sum. Each lane stage is therefore one clock
  // later than the stage number in prt_amp_lane.
  logic [LANES_PER_WORD-1:0]              lanes2_r;
  logic [       RANGE_W-1:0]              range2_r;
  logic                                   out_of_range2_r;
  logic [LANES_PER_WORD-1:0][EXTRA_W-1:0] extra2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes2_r <= '0;
    end else begin
      lanes2_r <= lanes1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    range2_r        <= range1_r;
    out_of_range2_r <= out_of_range1_r;
    for (int l = 0; l < LANES_PER_WORD; l++) begin
      extra2_r[l] <= i_path_rd_data[l*PATH_REC_W+:EXTRA_W];
    end
  end

  // ===========================================================================
  // Word factors
  // ===========================================================================

  amp_pair_t target_factor4;
  amp_pair_t angle_factor5;
  amp_pair_t angle_factor6_r;

  prt_amp_gain u_gain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (slot_lanes_r[0]),
      .i_angle        (slot_angle_r),
      .i_first        (first1_r),
      .i_antenna      (i_antenna_rd_data),
      .i_rcs          (rcs1_r),
      .i_swerling     (swerling1_r),
      .i_draw         (draw1),
      .o_target_factor(target_factor4),
      .o_angle_factor (angle_factor5)
  );

  always_ff @(posedge i_clk) begin
    angle_factor6_r <= angle_factor5;
  end

  // Path scale of each lane's path index
  logic      [        WORD_W-1:0] word3;
  amp_pair_t [LANES_PER_WORD-1:0] path_scale4_r;

  prt_amp_delay #(
      .WIDTH(WORD_W),
      .DEPTH(PATH_SCALE_STAGE - 1)
  ) u_word3 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (slot_word_r),
      .o_data (word3)
  );

  always_ff @(posedge i_clk) begin
    path_scale4_r[0] <= path_scale_r[{word3, 1'b0}];
    path_scale4_r[1] <= path_scale_r[{word3, 1'b1}];
  end

  // Channel phase offsets
  logic [CHANNELS-1:0][PHASE_W-1:0] chan_offset6;

  if (CHANNELS > 1) begin : g_chan_offset
    logic signed [CHANNELS-1:0][33:0] product1_r;
    logic [CHANNELS-1:0][PHASE_W-1:0] offset2_r;

    always_ff @(posedge i_clk) begin
      for (int c = 0; c < CHANNELS; c++) begin
        product1_r[c] <= $signed(chan_phase_r[c]) * slot_sin_r;
        offset2_r[c]  <= PHASE_W'((product1_r[c] + 34'sd128) >>> 8);
      end
    end

    prt_amp_delay #(
        .WIDTH(CHANNELS * PHASE_W),
        .DEPTH(CHAN_OFFSET_STAGE - 2)
    ) u_offset6 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (offset2_r),
        .o_data (chan_offset6)
    );
  end else begin : g_no_chan_offset
    assign chan_offset6 = '0;
  end

  // ===========================================================================
  // Delay and phase rates of a word
  // ===========================================================================

  logic signed [ALPHA_W-1:0] alpha2;
  logic signed [ BETA_W-1:0] beta2;
  logic signed [ALPHA_W-1:0] alpha_out;
  logic signed [ BETA_W-1:0] beta_out;

  prt_amp_rate #(
      .K_W  (KDELAY_W),
      .SHIFT(42 + SAMPLE_SHIFT),
      .OUT_W(ALPHA_W)
  ) u_alpha (
      .i_clk  (i_clk),
      .i_rate (slot_rate_r),
      .i_k    (k_delay_r),
      .o_value(alpha2)
  );

  prt_amp_rate #(
      .K_W  (KPHASE_W),
      .SHIFT(44 + SAMPLE_SHIFT),
      .OUT_W(BETA_W)
  ) u_beta (
      .i_clk  (i_clk),
      .i_rate (slot_rate_r),
      .i_k    (k_phase_r),
      .o_value(beta2)
  );

  prt_amp_delay #(
      .WIDTH(ALPHA_W + BETA_W),
      .DEPTH(LANE_OUT_STAGE - RATE_STAGES)
  ) u_rates_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({alpha2, beta2}),
      .o_data ({alpha_out, beta_out})
  );

  // ===========================================================================
  // Reciprocal of the delay rate
  // ===========================================================================

  logic                   alpha_valid3_r;
  logic [    ALPHA_W-1:0] alpha_magnitude3_r;
  logic                   alpha_down3_r;
  logic                   alpha_moving3_r;
  // The lanes carry their own valid bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   alpha_recip_valid7;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    RECIP_W-1:0] alpha_recip7;
  logic [ALPHA_EXP_W-1:0] alpha_exp7;
  logic                   alpha_down7;
  logic                   alpha_moving7;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alpha_valid3_r <= 1'b0;
    end else begin
      alpha_valid3_r <= lanes2_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    alpha_magnitude3_r <= alpha2[ALPHA_W-1] ? ALPHA_W'(-alpha2) : ALPHA_W'(alpha2);
    alpha_down3_r <= alpha2[ALPHA_W-1];
    alpha_moving3_r <= alpha2 != '0;
  end

  prt_recip #(
      .IN_W(ALPHA_W)
  ) u_alpha_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(alpha_valid3_r),
      .i_x    (alpha_magnitude3_r),
      .o_valid(alpha_recip_valid7),
      .o_y    (alpha_recip7),
      .o_exp  (alpha_exp7)
  );

  prt_amp_delay #(
      .WIDTH(2),
      .DEPTH(RECIP_STAGES)
  ) u_alpha_sign7 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({alpha_down3_r, alpha_moving3_r}),
      .o_data ({alpha_down7, alpha_moving7})
  );

  // ===========================================================================
  // Path lanes
  // ===========================================================================

  logic [LANES_PER_WORD-1:0] lane_valid;
  logic [LANES_PER_WORD-1:0] lane_out_of_window;
  logic [LANES_PER_WORD-1:0][DELAY_INT_W-1:0] lane_delay_int;
  logic [LANES_PER_WORD-1:0][FRAC_KEY_W-1:0] lane_delay_frac;
  logic [LANES_PER_WORD-1:0][CROSS_W-1:0] lane_crossing;
  logic [LANES_PER_WORD-1:0][CHANNELS-1:0][CONTRIB_W-1:0] lane_re;
  logic [LANES_PER_WORD-1:0][CHANNELS-1:0][CONTRIB_W-1:0] lane_im;

  for (genvar l = 0; l < LANES_PER_WORD; l++) begin : g_lane
    prt_amp_lane #(
        .CHANNELS(CHANNELS),
        .TAP_MAX (TAP_MAX),
        .OFFSET_W(OFFSET_W),
        .PLAYED_W(PLAYED_W)
    ) u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_valid        (lanes2_r[l]),
        .i_range        (range2_r),
        .i_extra        (extra2_r[l]),
        .i_out_of_range (out_of_range2_r),
        .i_k_delay      (k_delay_r),
        .i_k_phase      (k_phase_r),
        .i_offset       (offset_r),
        .i_target_factor(target_factor4),
        .i_path_scale   (path_scale4_r[l]),
        .i_angle_factor (angle_factor6_r),
        .i_chan_offset  (chan_offset6),
        .i_played       (played_r),
        .i_alpha_recip  (alpha_recip7),
        .i_alpha_exp    (alpha_exp7),
        .i_alpha_down   (alpha_down7),
        .i_alpha_moving (alpha_moving7),
        .o_valid        (lane_valid[l]),
        .o_out_of_window(lane_out_of_window[l]),
        .o_delay_int    (lane_delay_int[l]),
        .o_delay_frac   (lane_delay_frac[l]),
        .o_crossing     (lane_crossing[l]),
        .o_re           (lane_re[l]),
        .o_im           (lane_im[l])
    );
  end

  // ===========================================================================
  // Output
  // ===========================================================================

  logic                          last_out;
  contrib_t [LANES_PER_WORD-1:0] contrib_r;
  logic     [LANES_PER_WORD-1:0] contrib_valid_r;
  logic                          last_r;

  prt_amp_delay #(
      .WIDTH(1),
      .DEPTH(LANE_OUT_STAGE),
      .RESET(1'b1)
  ) u_last (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (slot_last_r),
      .o_data (last_out)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r    <= 1'b0;
      set_end_r <= 1'b0;
      contrib_valid_r <= '0;
    end else begin
      last_r    <= last_out;
      set_end_r <= last_r;
      contrib_valid_r <= lane_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES_PER_WORD; l++) begin
      contrib_r[l].valid         <= 1'b0;
      contrib_r[l].out_of_window <= lane_out_of_window[l];
      contrib_r[l].delay_int     <= lane_delay_int[l];
      contrib_r[l].delay_frac    <= lane_delay_frac[l];
      contrib_r[l].crossing      <= lane_crossing[l];
      contrib_r[l].alpha         <= alpha_out;
      contrib_r[l].beta          <= beta_out;
      for (int c = 0; c < MAX_CHANNELS; c++) begin
        contrib_r[l].re[c] <= (c < CHANNELS) ? lane_re[l][c%CHANNELS] : '0;
        contrib_r[l].im[c] <= (c < CHANNELS) ? lane_im[l][c%CHANNELS] : '0;
      end
    end
  end

  always_comb begin
    o_contrib = contrib_r;
    for (int l = 0; l < LANES_PER_WORD; l++) begin
      o_contrib[l].valid = contrib_valid_r[l];
    end
  end
  assign o_set_end = set_end_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_credit_respected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_scat.valid || i_scat.last) |-> fifo_ready);

  a_fifo_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_count <= $bits(
      fifo_count
  )'(SCAT_CREDITS));

  a_compute_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compute_valid |-> !busy_r);

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_contrib[1].valid |-> o_contrib[0].valid);

  a_output_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_contrib[0].valid || o_set_end |-> busy_r);

  a_no_draw_read_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go |-> draw_done);

  a_rates_gated :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_contrib[0].valid && !doppler_r |-> (o_contrib[0].alpha == '0) && (o_contrib[0].beta == '0)
  );

  a_still_never_crosses :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_contrib[0].valid && !doppler_r |-> o_contrib[0].crossing == CROSS_NONE
  );

  a_word_in_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go && head.valid |-> head.paths <= 4'(MAX_PATHS));
`endif

endmodule
