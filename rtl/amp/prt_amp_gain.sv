// =============================================================================
// prt_amp_gain.sv : antenna, aspect and Swerling factors of a word
// =============================================================================

module prt_amp_gain
  import prt_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    // Bit 15 is not read because the aspect term repeats every half turn
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ANGLE_W-1:0] i_angle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_first,
    input  logic      [       31:0] i_antenna,
    input  logic      [       15:0] i_rcs,
    input  logic                    i_swerling,
    input  logic      [       15:0] i_draw,
    output amp_pair_t               o_target_factor,
    output amp_pair_t               o_angle_factor
);

  localparam int TABLE_W = 16;
  localparam int ASPECT_RHO_W = 6;
  localparam int ANTENNA_FRAC_W = 8;
  localparam int ANTENNA_SUM_W = TABLE_W + ANTENNA_FRAC_W;
  localparam int ASPECT_SUM_W = 22;
  localparam int TARGET_W = 32;
  localparam int TARGET_SCALE = 30;
  localparam logic [15:0] DRAW_ONE = 16'd16384;

  // ===========================================================================
  // Stage 1: aspect table address (i_angle, i_valid)
  // ===========================================================================

  logic [              14:0] half_turn;
  logic [              31:0] aspect_pair;
  logic [  ASPECT_RHO_W-1:0] aspect_rho1_r;
  logic [ANTENNA_FRAC_W-1:0] antenna_frac1_r;
  logic                      valid1_r;

  // Distance from the nearest multiple of a half turn, 0 to 2^14
  assign half_turn = i_angle[14] ? 15'(15'd16384 - {1'b0, i_angle[13:0]}) : {1'b0, i_angle[13:0]};

  prt_amp_cos_rom u_cos_rom (
      .i_clk (i_clk),
      .i_addr(half_turn[14:6]),
      .o_data(aspect_pair)
  );

  always_ff @(posedge i_clk) begin
    aspect_rho1_r   <= half_turn[5:0];
    antenna_frac1_r <= i_angle[7:0];
  end

  // ===========================================================================
  // Stage 2: interpolation sums (i_first, i_antenna, i_rcs, i_swerling, i_draw)
  // ===========================================================================

  logic [             31:0] antenna;
  logic [             31:0] antenna_hold_r;
  logic [              8:0] antenna_weight;
  logic [              6:0] aspect_weight;
  logic [ANTENNA_SUM_W-1:0] antenna2_r;
  logic [ ASPECT_SUM_W-1:0] aspect2_r;
  logic [             15:0] rcs2_r;
  logic [             15:0] draw2_r;

  // Later words of a scatterer reuse the antenna pair of its first word
  assign antenna = i_first ? i_antenna : antenna_hold_r;

  assign antenna_weight = 9'd256 - {1'b0, antenna_frac1_r};
  assign aspect_weight = 7'd64 - {1'b0, aspect_rho1_r};

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      antenna_hold_r <= antenna;
    end
    antenna2_r <= ANTENNA_SUM_W'(antenna[15:0] * antenna_weight)
                + ANTENNA_SUM_W'(antenna[31:16] * antenna_frac1_r);
    aspect2_r  <= ASPECT_SUM_W'(aspect_pair[15:0] * aspect_weight)
                + ASPECT_SUM_W'(aspect_pair[31:16] * aspect_rho1_r);
    rcs2_r <= i_rcs;
    draw2_r <= i_swerling ? i_draw : DRAW_ONE;
  end

  // ===========================================================================
  // Stage 3: normalized sums, target product
  // ===========================================================================

  amp_pair_t                gain_pair;
  amp_pair_t                aspect_pair_norm;
  amp_pair_t                gain3_r;
  amp_pair_t                aspect3_r;
  logic      [TARGET_W-1:0] target3_r;

  prt_amp_normalize #(
      .IN_W (ANTENNA_SUM_W),
      .SCALE(ANTENNA_SUM_W)
  ) u_gain_norm (
      .i_x   (antenna2_r),
      .o_pair(gain_pair)
  );

  prt_amp_normalize #(
      .IN_W (ASPECT_SUM_W),
      .SCALE(ASPECT_SUM_W)
  ) u_aspect_norm (
      .i_x   (aspect2_r),
      .o_pair(aspect_pair_norm)
  );

  always_ff @(posedge i_clk) begin
    gain3_r   <= gain_pair;
    aspect3_r <= aspect_pair_norm;
    target3_r <= rcs2_r * draw2_r;
  end

  // ===========================================================================
  // Stage 4: target factor
  // ===========================================================================

  amp_pair_t target_pair;
  amp_pair_t target4_r;

  prt_amp_normalize #(
      .IN_W (TARGET_W),
      .SCALE(TARGET_SCALE)
  ) u_target_norm (
      .i_x   (target3_r),
      .o_pair(target_pair)
  );

  always_ff @(posedge i_clk) begin
    target4_r <= target_pair;
  end

  assign o_target_factor = target4_r;

  // ===========================================================================
  // Stages 4 and 5: angle factor
  // ===========================================================================

  prt_amp_pair_mul u_angle_mul (
      .i_clk(i_clk),
      .i_a  (gain3_r),
      .i_b  (aspect3_r),
      .o_p  (o_angle_factor)
  );

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  logic valid2_r;
  logic valid3_r;
  logic valid4_r;
  logic valid5_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      valid5_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
      valid5_r <= valid4_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_half_turn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> half_turn <= 15'd16384);

  a_aspect_sum_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid2_r |-> aspect2_r <= 22'd2547008);

  a_target_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid4_r |-> target4_r.zero || target4_r.mantissa[AMP_MANT_W-1]);

  a_angle_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid5_r |-> o_angle_factor.zero || o_angle_factor.mantissa[AMP_MANT_W-1]);
`endif

endmodule
