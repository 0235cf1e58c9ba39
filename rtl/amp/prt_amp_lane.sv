// =============================================================================
// prt_amp_lane.sv : delay, phase and amplitude of one path
// =============================================================================

module prt_amp_lane
  import prt_pkg::*;
#(
    parameter int CHANNELS = 1,
    parameter int TAP_MAX  = 8190,
    parameter int OFFSET_W = 17
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // Path, stage 1
    input  logic                                   i_valid,
    input  logic [     RANGE_W-1:0]                i_range,
    input  logic [            31:0]                i_extra,
    input  logic                                   i_out_of_range,
    // Set constants
    input  logic [    KDELAY_W-1:0]                i_k_delay,
    input  logic [    KPHASE_W-1:0]                i_k_phase,
    input  logic [    OFFSET_W-1:0]                i_offset,
    input  logic [            15:0]                i_amp_scale,
    // Word factors, stage 5
    input  logic [            17:0]                i_scale,
    input  logic [            16:0]                i_power,
    input  logic [    CHANNELS-1:0][  PHASE_W-1:0] i_chan_offset,
    // Contribution, stage 29
    output logic                                   o_valid,
    output logic                                   o_out_of_window,
    output logic [ DELAY_INT_W-1:0]                o_delay_int,
    output logic [DELAY_FRAC_W-1:0]                o_delay_frac,
    output logic [    CHANNELS-1:0][CONTRIB_W-1:0] o_re,
    output logic [    CHANNELS-1:0][CONTRIB_W-1:0] o_im
);

  localparam int PATH_RANGE_W = RANGE_W + 1;
  localparam int DELAY_PRODUCT_W = PATH_RANGE_W + KDELAY_W;
  localparam int DELAY_POINT = 56;
  localparam int PHASE_PRODUCT_W = 52;
  localparam int PHASE_LOW = PHASE_PRODUCT_W - PHASE_W;
  localparam int WHOLE_W = DELAY_PRODUCT_W - DELAY_POINT + 1;
  localparam int EXP_W = $clog2(PATH_RANGE_W);
  localparam int SHIFT_W = 7;
  localparam int AMP_W = 17;
  localparam logic [AMP_W-1:0] AMP_MAX = 17'd79593;
  localparam int AMP_CLEAR = 17;
  localparam int CORDIC_LATENCY = 18;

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
  // Stage 6: programmed delay, channel phases, path attenuation
  // ===========================================================================

  logic                                        out_of_range6;
  logic signed [     WHOLE_W-1:0]              whole6_r;
  logic        [DELAY_FRAC_W-1:0]              frac6_r;
  logic        [    CHANNELS-1:0][PHASE_W-1:0] phase6_r;
  // Rounded product: the bits below the rounding point are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            35:0]              attenuated;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [            17:0]              attenuated6_r;

  prt_amp_delay #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_out_of_range6 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (out_of_range2_r),
      .o_data (out_of_range6)
  );

  assign attenuated = 36'(i_scale * i_power) + 36'(1 << 15);

  always_ff @(posedge i_clk) begin
    whole6_r <= $signed(
        {1'b0, delay_product5[DELAY_PRODUCT_W-1:DELAY_POINT]}
    ) - $signed(
        WHOLE_W'(i_offset)
    );
    frac6_r <= delay_product5[DELAY_POINT-1-:DELAY_FRAC_W];
    for (int c = 0; c < CHANNELS; c++) begin
      phase6_r[c] <= phase_product5[PHASE_PRODUCT_W-1:PHASE_LOW] + i_chan_offset[c];
    end
    attenuated6_r <= attenuated[33:16];
  end

  // ===========================================================================
  // Stage 7: window decision, rotation angle, squared reciprocal
  // ===========================================================================

  logic                                 out_of_window7_r;
  logic [ DELAY_INT_W-1:0]              delay_int7_r;
  logic [DELAY_FRAC_W-1:0]              delay_frac7_r;
  logic [    CHANNELS-1:0][PHASE_W-1:0] angle7_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            35:0]              recip_square;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            17:0]              recip_square7_r;
  logic [       EXP_W-1:0]              exp7_r;
  logic [            17:0]              attenuated7_r;
  logic                                 out_of_window;

  // Decided before the delay word is formed, so the word never wraps
  assign out_of_window = out_of_range6 || whole6_r < 0 || whole6_r > WHOLE_W'(TAP_MAX);

  assign recip_square  = 36'(recip6 * recip6) + 36'(1 << 16);

  always_ff @(posedge i_clk) begin
    out_of_window7_r <= out_of_window;
    delay_int7_r     <= out_of_window ? '0 : DELAY_INT_W'(whole6_r);
    delay_frac7_r    <= out_of_window ? '0 : frac6_r;
    for (int c = 0; c < CHANNELS; c++) begin
      angle7_r[c] <= -phase6_r[c];
    end
    recip_square7_r <= recip_square[34:17];
    exp7_r          <= exp6;
    attenuated7_r   <= attenuated6_r;
  end

  // ===========================================================================
  // Stages 8 and 9: range loss and scene scale
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       36:0] spread;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [       17:0] spread8_r;
  logic signed [SHIFT_W-1:0] shift8_r;
  logic        [       33:0] scaled9_r;
  logic signed [SHIFT_W-1:0] shift9_r;

  assign spread = 37'(attenuated7_r * recip_square7_r) + 37'(1 << 16);

  always_ff @(posedge i_clk) begin
    spread8_r <= spread[34:17];
    shift8_r  <= SHIFT_W'(51) - SHIFT_W'({exp7_r, 1'b0});
    scaled9_r <= spread8_r * i_amp_scale;
    shift9_r  <= shift8_r;
  end

  // ===========================================================================
  // Stages 10 and 11: exponent shift, round, saturate
  // ===========================================================================

  logic [     33:0] aligned10_r;
  logic             saturate10_r;
  logic [     33:0] rounded;
  logic [AMP_W-1:0] amp11_r;

  always_ff @(posedge i_clk) begin
    if (shift9_r < 0) begin
      aligned10_r  <= scaled9_r >> (-shift9_r - 1'b1);
      saturate10_r <= 1'b0;
    end else if (shift9_r >= SHIFT_W'(AMP_CLEAR)) begin
      aligned10_r  <= '0;
      saturate10_r <= scaled9_r != '0;
    end else begin
      aligned10_r  <= scaled9_r << (shift9_r + 1'b1);
      saturate10_r <= (scaled9_r >> (SHIFT_W'(AMP_CLEAR) - shift9_r)) != '0;
    end
  end

  assign rounded = (aligned10_r + 1'b1) >> 1;

  always_ff @(posedge i_clk) begin
    if (saturate10_r || rounded > 34'(AMP_MAX)) begin
      amp11_r <= AMP_MAX;
    end else begin
      amp11_r <= AMP_W'(rounded);
    end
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
      .WIDTH(1 + DELAY_INT_W + DELAY_FRAC_W),
      .DEPTH(CORDIC_LATENCY + 4)
  ) u_delay29 (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data ({out_of_window7_r, delay_int7_r, delay_frac7_r}),
      .o_data ({o_out_of_window, o_delay_int, o_delay_frac})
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

  a_amplitude_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid11 |-> amp11_r <= AMP_MAX);
`endif

endmodule
