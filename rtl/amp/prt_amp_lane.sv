// =============================================================================
// prt_amp_lane.sv : delay, phase and amplitude of one path
// =============================================================================

module prt_amp_lane
  import prt_pkg::*;
#(
    parameter int CHANNELS = 1,
    parameter int TAP_MAX  = 8190,
    parameter int OFFSET_W = 17,
    parameter int PLAYED_W = 18
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    // Path, stage 1
    input  logic                                             i_valid,
    input  logic        [        RANGE_W-1:0]                i_range,
    input  logic        [               31:0]                i_extra,
    input  logic                                             i_out_of_range,
    // Set constants
    input  logic        [       KDELAY_W-1:0]                i_k_delay,
    input  logic        [       KPHASE_W-1:0]                i_k_phase,
    input  logic        [       OFFSET_W-1:0]                i_offset,
    // Word and path factors, stages 3 and 5
    input  amp_pair_t                                        i_target_factor,
    input  amp_pair_t                                        i_path_scale,
    input  amp_pair_t                                        i_angle_factor,
    // Channel phases, stage 5
    input  logic        [       CHANNELS-1:0][  PHASE_W-1:0] i_chan_offset,
    // Played samples, set constant
    input  logic        [       PLAYED_W-1:0]                i_played,
    // Reciprocal and sign of the delay rate, stage 6
    input  logic        [               17:0]                i_alpha_recip,
    input  logic        [$clog2(ALPHA_W)-1:0]                i_alpha_exp,
    input  logic                                             i_alpha_down,
    input  logic                                             i_alpha_moving,
    // Contribution, stage 29
    output logic                                             o_valid,
    output logic                                             o_out_of_window,
    output logic        [    DELAY_INT_W-1:0]                o_delay_int,
    output logic signed [     FRAC_KEY_W-1:0]                o_delay_frac,
    output logic        [        CROSS_W-1:0]                o_crossing,
    output logic        [       CHANNELS-1:0][CONTRIB_W-1:0] o_re,
    output logic        [       CHANNELS-1:0][CONTRIB_W-1:0] o_im
);

  localparam int PATH_RANGE_W = RANGE_W + 1;
  localparam int DELAY_PRODUCT_W = PATH_RANGE_W + KDELAY_W;
  localparam int DELAY_POINT = 56;
  localparam int PHASE_PRODUCT_W = 52;
  localparam int PHASE_LOW = PHASE_PRODUCT_W - PHASE_W;
  localparam int WHOLE_W = DELAY_PRODUCT_W - DELAY_POINT + 1;
  localparam int FRAC_LOW = DELAY_POINT - DELAY_FRAC_W;
  localparam int ALPHA_EXP_W = $clog2(ALPHA_W);
  localparam int RECIP_W = 18;
  localparam int CROSS_PRODUCT_W = DELAY_FRAC_W + RECIP_W;
  // The first crossing time is scaled by 2^7 before the shift by the rate's
  // exponent and saturates to 20 bits
  localparam int CROSS_SCALE = 7;
  localparam int SCALED_W = CROSS_PRODUCT_W + CROSS_SCALE;
  localparam int CROSS_TIME_W = 20;
  localparam int INSTANT_SUM_W = CROSS_TIME_W + 1;
  localparam int INDEX_W = INSTANT_SUM_W - STEP_SAMPLES_W;
  localparam logic [CROSS_W-1:0] CROSS_MAX = CROSS_W'(14);
  localparam int EXP_W = $clog2(PATH_RANGE_W);
  localparam int AMP_W = 17;
  localparam logic [AMP_W-1:0] AMP_MAX = 17'd79593;
  localparam int SQUARE_W = 36;
  localparam int RANGE_SCALE = 34;
  localparam int RANGE_BIAS = 67 - RANGE_SCALE;
  localparam int ALIGNED_W = AMP_W + 1;
  localparam int DROP_W = 5;
  // Shift exponents that saturate, or round to zero
  localparam int SHIFT_SATURATE = -6;
  localparam int SHIFT_ZERO = -25;
  localparam int SHIFT_MIN = -214;
  localparam int SHIFT_MAX = 62;
  localparam int CORDIC_LATENCY = 18;
  localparam int KEY_STAGE = 11;
  localparam int OUT_STAGE = KEY_STAGE + CORDIC_LATENCY;

  // ===========================================================================
  // Stage 2: path range
  // ===========================================================================

  logic [PATH_RANGE_W-1:0] range2_r;
  logic                    out_of_range2_r;
  logic                    valid2;
  logic                    valid11;

  always_ff @(posedge i_clk) begin
    range2_r        <= PATH_RANGE_W'(i_range) + PATH_RANGE_W'(i_extra);
    out_of_range2_r <= i_out_of_range;
  end

  prt_amp_delay #(
      .WIDTH(1),
      .DEPTH(1),
      .RESET(1'b1)
  ) u_valid2 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_valid),
      .o_data (valid2)
  );

  prt_amp_delay #(
      .WIDTH(1),
      .DEPTH(10),
      .RESET(1'b1)
  ) u_valid11 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_valid),
      .o_data (valid11)
  );

  // ===========================================================================
  // Stages 3 to 5: delay and phase products
  // ===========================================================================

  // Only bits 40 and up of the delay product and bits 28 to 51 of the phase
  // product are read, and synthesis trims the rest
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DELAY_PRODUCT_W-1:0] delay_product5;
  logic [PHASE_PRODUCT_W-1:0] phase_product5;
  /* verilator lint_on UNUSEDSIGNAL */

  prt_amp_mul #(
      .A_W   (PATH_RANGE_W),
      .B_W   (KDELAY_W),
      .A_LO_W(18),
      .B_LO_W(20),
      .P_W   (DELAY_PRODUCT_W)
  ) u_delay_mul (
      .i_clk(i_clk),
      .i_a  (range2_r),
      .i_b  (i_k_delay),
      .o_p  (delay_product5)
  );

  prt_amp_mul #(
      .A_W   (PATH_RANGE_W),
      .B_W   (KPHASE_W),
      .A_LO_W(18),
      .B_LO_W(20),
      .P_W   (PHASE_PRODUCT_W)
  ) u_phase_mul (
      .i_clk(i_clk),
      .i_a  (range2_r),
      .i_b  (i_k_phase),
      .o_p  (phase_product5)
  );

  // ===========================================================================
  // Stages 3 to 6: reciprocal of the path range
  // ===========================================================================

  logic [     17:0] recip6;
  logic [EXP_W-1:0] exp6;
  logic             recip_valid6;

  prt_recip #(
      .IN_W(PATH_RANGE_W)
  ) u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid2),
      .i_x    (range2_r),
      .o_valid(recip_valid6),
      .o_y    (recip6),
      .o_exp  (exp6)
  );

  // ===========================================================================
  // Stage 6: programmed delay, channel phases
  // ===========================================================================

  logic                                        out_of_range6;
  logic signed [     WHOLE_W-1:0]              whole6_r;
  logic        [DELAY_FRAC_W-1:0]              frac6_r;
  logic        [    CHANNELS-1:0][PHASE_W-1:0] phase6_r;

  prt_amp_delay #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_out_of_range6 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (out_of_range2_r),
      .o_data (out_of_range6)
  );

  always_ff @(posedge i_clk) begin
    whole6_r <= $signed(
        {1'b0, delay_product5[DELAY_PRODUCT_W-1:DELAY_POINT]}
    ) - $signed(
        WHOLE_W'(i_offset)
    );
    frac6_r <= delay_product5[DELAY_POINT-1:FRAC_LOW];
    for (int c = 0; c < CHANNELS; c++) begin
      phase6_r[c] <= phase_product5[PHASE_PRODUCT_W-1:PHASE_LOW] + i_chan_offset[c];
    end
  end

  // ===========================================================================
  // Stages 4 to 7: path and angle factors
  // ===========================================================================

  amp_pair_t path5;
  amp_pair_t factor7;

  prt_amp_pair_mul u_path_mul (
      .i_clk(i_clk),
      .i_a  (i_target_factor),
      .i_b  (i_path_scale),
      .o_p  (path5)
  );

  prt_amp_pair_mul u_factor_mul (
      .i_clk(i_clk),
      .i_a  (i_angle_factor),
      .i_b  (path5),
      .o_p  (factor7)
  );

  // ===========================================================================
  // Stage 7: rotation angle, range factor
  // ===========================================================================

  logic      [CHANNELS-1:0][PHASE_W-1:0] angle7_r;
  // The square is at most 2^34 and its low bits are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [SQUARE_W-1:0]              square;
  /* verilator lint_on UNUSEDSIGNAL */
  amp_pair_t                             range7_r;

  assign square = recip6 * recip6;

  // The square lies in 2^32 to 2^34, so its leading one is one of three bits.
  // The exponent also carries 67 - 2L, which makes the final pair's exponent
  // the shift of the amplitude.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CHANNELS; c++) begin
      angle7_r[c] <= -phase6_r[c];
    end
    range7_r.zero <= 1'b0;
    if (square[34]) begin
      range7_r.mantissa <= square[34-:AMP_MANT_W];
      range7_r.exponent <= AMP_EXP_W'(11 + RANGE_BIAS) - AMP_EXP_W'({exp6, 1'b0});
    end else if (square[33]) begin
      range7_r.mantissa <= square[33-:AMP_MANT_W];
      range7_r.exponent <= AMP_EXP_W'(10 + RANGE_BIAS) - AMP_EXP_W'({exp6, 1'b0});
    end else begin
      range7_r.mantissa <= square[32-:AMP_MANT_W];
      range7_r.exponent <= AMP_EXP_W'(9 + RANGE_BIAS) - AMP_EXP_W'({exp6, 1'b0});
    end
  end

  // ===========================================================================
  // Stages 8 and 9: amplitude pair
  // ===========================================================================

  amp_pair_t amp9;

  prt_amp_pair_mul u_range_mul (
      .i_clk(i_clk),
      .i_a  (factor7),
      .i_b  (range7_r),
      .o_p  (amp9)
  );

  // ===========================================================================
  // Stages 10 and 11: exponent shift, round, saturate
  // ===========================================================================

  logic signed [AMP_EXP_W-1:0] shift9;
  logic        [   DROP_W-1:0] drop9;
  logic        [ALIGNED_W-1:0] aligned10_r;
  logic                        saturate10_r;
  logic        [ALIGNED_W-1:0] rounded;
  logic        [    AMP_W-1:0] amp11_r;

  assign shift9 = amp9.exponent;
  assign drop9  = DROP_W'(-shift9 - AMP_EXP_W'(1));

  // Keeps one bit below the result for the rounding of stage 11
  always_ff @(posedge i_clk) begin
    if (amp9.zero || shift9 <= AMP_EXP_W'(SHIFT_ZERO)) begin
      aligned10_r  <= '0;
      saturate10_r <= 1'b0;
    end else if (shift9 >= AMP_EXP_W'(SHIFT_SATURATE)) begin
      aligned10_r  <= '0;
      saturate10_r <= 1'b1;
    end else begin
      aligned10_r  <= ALIGNED_W'(amp9.mantissa >> drop9);
      saturate10_r <= 1'b0;
    end
  end

  assign rounded = ALIGNED_W'(((ALIGNED_W + 1)'(aligned10_r) + 1'b1) >> 1);

  always_ff @(posedge i_clk) begin
    if (saturate10_r || rounded > ALIGNED_W'(AMP_MAX)) begin
      amp11_r <= AMP_MAX;
    end else begin
      amp11_r <= AMP_W'(rounded);
    end
  end

  // ===========================================================================
  // Stage 7: distance to the next integer delay, delay in window
  // ===========================================================================

  logic                    in_window7_r;
  logic [ TAP_DELAY_W-1:0] base7_r;
  logic [DELAY_FRAC_W-1:0] frac7_r;
  logic [DELAY_FRAC_W-1:0] dist7_r;
  logic                    whole_sample7_r;
  logic [     RECIP_W-1:0] recip7_r;
  logic [ ALPHA_EXP_W-1:0] exp7_r;
  logic                    down7_r;
  logic                    moving7_r;

  always_ff @(posedge i_clk) begin
    in_window7_r    <= !out_of_range6 && whole6_r >= 0 && whole6_r <= WHOLE_W'(TAP_MAX);
    base7_r         <= TAP_DELAY_W'(whole6_r);
    frac7_r         <= frac6_r;
    dist7_r         <= i_alpha_down ? frac6_r : -frac6_r;
    whole_sample7_r <= !i_alpha_down && frac6_r == '0;
    recip7_r        <= i_alpha_recip;
    exp7_r          <= i_alpha_exp;
    down7_r         <= i_alpha_down;
    moving7_r       <= i_alpha_moving;
  end

  // ===========================================================================
  // Stage 8: distance over rate
  // ===========================================================================

  logic                       in_window8_r;
  logic [    TAP_DELAY_W-1:0] base8_r;
  logic [   DELAY_FRAC_W-1:0] frac8_r;
  logic [CROSS_PRODUCT_W-1:0] cross_product8_r;
  logic [    ALPHA_EXP_W-1:0] exp8_r;
  logic                       down8_r;
  logic                       moving8_r;

  // A distance of a whole sample only arises moving up from a zero fraction,
  // so it is taken as a shift and the product stays 16 x 18
  always_ff @(posedge i_clk) begin
    in_window8_r     <= in_window7_r;
    base8_r          <= base7_r;
    frac8_r          <= frac7_r;
    cross_product8_r <= whole_sample7_r ? {recip7_r, DELAY_FRAC_W'(0)} : dist7_r * recip7_r;
    exp8_r           <= exp7_r;
    down8_r          <= down7_r;
    moving8_r        <= moving7_r;
  end

  // ===========================================================================
  // Stage 9: first crossing time
  // ===========================================================================

  logic [    SCALED_W-1:0] scaled;
  logic                    in_window9_r;
  logic [ TAP_DELAY_W-1:0] base9_r;
  logic [DELAY_FRAC_W-1:0] frac9_r;
  logic [CROSS_TIME_W-1:0] cross_time9_r;
  logic                    down9_r;
  logic                    moving9_r;

  assign scaled = {cross_product8_r, CROSS_SCALE'(0)} >> exp8_r;

  always_ff @(posedge i_clk) begin
    in_window9_r  <= in_window8_r;
    base9_r       <= base8_r;
    frac9_r       <= frac8_r;
    cross_time9_r <= (scaled[SCALED_W-1:CROSS_TIME_W] != '0) ? '1 : scaled[CROSS_TIME_W-1:0];
    down9_r       <= down8_r;
    moving9_r     <= moving8_r;
  end

  // ===========================================================================
  // Stage 10: crossing index
  // ===========================================================================

  // Round half up to the nearest instant of the local time plus delay axis.
  // Only the bits from the instant up are read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INSTANT_SUM_W-1:0] instant_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      INDEX_W-1:0] instant;
  logic                     in_window10_r;
  logic [  TAP_DELAY_W-1:0] base10_r;
  logic [ DELAY_FRAC_W-1:0] frac10_r;
  logic                     crosses10_r;
  logic [      CROSS_W-1:0] index10_r;
  logic                     down10_r;

  assign instant_sum = INSTANT_SUM_W'(cross_time9_r) + INSTANT_SUM_W'(base9_r)
      + INSTANT_SUM_W'(STEP_SAMPLES / 2);
  assign instant = instant_sum[INSTANT_SUM_W-1:STEP_SAMPLES_W];

  always_ff @(posedge i_clk) begin
    in_window10_r <= in_window9_r;
    base10_r      <= base9_r;
    frac10_r      <= frac9_r;
    crosses10_r   <= moving9_r && cross_time9_r < CROSS_TIME_W'(i_played);
    index10_r     <= (instant > INDEX_W'(CROSS_MAX)) ? CROSS_MAX : CROSS_W'(instant);
    down10_r      <= down9_r;
  end

  // ===========================================================================
  // Stage 11: key delay and window decision
  // ===========================================================================

  // A member that crosses before the first instant is keyed one sample on,
  // with its fraction moved by one, which only changes the two top bits
  logic                          early;
  logic                          out_of_window;
  logic                          out_of_window11_r;
  logic        [DELAY_INT_W-1:0] delay_int11_r;
  logic signed [ FRAC_KEY_W-1:0] delay_frac11_r;
  logic        [    CROSS_W-1:0] crossing11_r;
  logic        [TAP_DELAY_W-1:0] key_delay;
  logic signed [ FRAC_KEY_W-1:0] key_frac;

  assign early = crosses10_r && index10_r == '0;

  // Decided before the delay word is formed, so the word never wraps
  assign out_of_window = !in_window10_r
      || (early && !down10_r && base10_r == TAP_DELAY_W'(TAP_MAX))
      || (early && down10_r && base10_r == '0);

  always_comb begin
    key_delay = base10_r;
    key_frac  = {2'b00, frac10_r};
    if (early && down10_r) begin
      key_delay = base10_r - 1'b1;
      key_frac  = {2'b01, frac10_r};
    end else if (early) begin
      key_delay = base10_r + 1'b1;
      key_frac  = {2'b11, frac10_r};
    end
  end

  always_ff @(posedge i_clk) begin
    out_of_window11_r <= out_of_window;
    delay_int11_r     <= out_of_window ? '0 : DELAY_INT_W'(key_delay);
    delay_frac11_r    <= out_of_window ? '0 : key_frac;
    crossing11_r      <= (out_of_window || !crosses10_r) ? CROSS_NONE : index10_r;
  end

  // ===========================================================================
  // Stages 12 to 29: rotation per channel
  // ===========================================================================

  logic [CHANNELS-1:0][PHASE_W-1:0] angle11;
  logic [CHANNELS-1:0]              rotation_valid;

  prt_amp_delay #(
      .WIDTH(CHANNELS * PHASE_W),
      .DEPTH(4)
  ) u_angle11 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (angle7_r),
      .o_data (angle11)
  );

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    prt_cordic_rot #(
        .AMP_W     (AMP_W),
        .ANGLE_W   (PHASE_W),
        .ITERATIONS(16),
        .GUARD_W   (4),
        .OUT_W     (CONTRIB_W)
    ) u_cordic (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid11),
        .i_amp  (amp11_r),
        .i_angle(angle11[c]),
        .o_valid(rotation_valid[c]),
        .o_re   (o_re[c]),
        .o_im   (o_im[c])
    );
  end

  prt_amp_delay #(
      .WIDTH(1 + DELAY_INT_W + FRAC_KEY_W + CROSS_W),
      .DEPTH(OUT_STAGE - KEY_STAGE)
  ) u_delay29 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({out_of_window11_r, delay_int11_r, delay_frac11_r, crossing11_r}),
      .o_data ({o_out_of_window, o_delay_int, o_delay_frac, o_crossing})
  );

  assign o_valid = rotation_valid[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_recip_exponent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recip_valid6 |-> exp6 < EXP_W'(PATH_RANGE_W));

  a_channels_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rotation_valid == {CHANNELS{o_valid}});

  a_delay_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !o_out_of_window |-> o_delay_int <= DELAY_INT_W'(TAP_MAX));

  a_crossing_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_crossing != CROSS_NONE |-> !o_out_of_window && o_crossing <= CROSS_MAX);

  a_key_fraction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && o_crossing != '0 |-> o_delay_frac[FRAC_KEY_W-1-:2] == 2'b00);

  a_square_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    recip_valid6 |-> square[SQUARE_W-1:32] inside {4'd1, 4'd2, 4'd3, 4'd4});

  a_amplitude_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid11 |-> $past(
      amp9.zero || amp9.mantissa[AMP_MANT_W-1], 2
  ));

  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid11 |-> $past(
      amp9.zero || (shift9 >= AMP_EXP_W'(SHIFT_MIN) && shift9 <= AMP_EXP_W'(SHIFT_MAX)), 2
  ));

  a_amplitude_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid11 |-> amp11_r <= AMP_MAX);
`endif

endmodule
