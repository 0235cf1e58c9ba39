// =============================================================================
// prt_amp_gain.sv : antenna, aspect and Swerling factors of a word
// =============================================================================

module prt_amp_gain
  import prt_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    // Bit 15 is not read because the aspect term repeats every half turn
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ANGLE_W-1:0] i_angle,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic               i_first,
    input  logic [       31:0] i_antenna,
    input  logic [       15:0] i_rcs,
    input  logic               i_swerling,
    input  logic [       15:0] i_draw,
    output logic [       17:0] o_scale
);

  localparam int TABLE_W = 16;
  localparam int ASPECT_RHO_W = 6;
  localparam int ANTENNA_FRAC_W = 8;
  localparam int SCALE_W = 18;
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
  // Stage 2: interpolations (i_first, i_antenna, i_rcs, i_swerling, i_draw)
  // ===========================================================================

  logic [       31:0] antenna;
  logic [       31:0] antenna_hold_r;
  logic [        8:0] antenna_weight;
  logic [        6:0] aspect_weight;
  // Rounded sums and products: the bits below the rounding point and the
  // guard bit above the result are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TABLE_W+8:0] antenna_sum;
  logic [TABLE_W+6:0] aspect_sum;
  logic [       31:0] product3;
  logic [       31:0] product4;
  logic [       33:0] product5;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TABLE_W-1:0] antenna2_r;
  logic [TABLE_W-1:0] aspect2_r;
  logic [       15:0] rcs2_r;
  logic [       15:0] draw2_r;

  // Later words of a scatterer reuse the antenna pair of its first word
  assign antenna = i_first ? i_antenna : antenna_hold_r;

  assign antenna_weight = 9'd256 - {1'b0, antenna_frac1_r};
  assign aspect_weight = 7'd64 - {1'b0, aspect_rho1_r};

  assign antenna_sum = (TABLE_W + 9)'(antenna[15:0] * antenna_weight)
                     + (TABLE_W + 9)'(antenna[31:16] * antenna_frac1_r) + (TABLE_W + 9)'(128);

  assign aspect_sum = (TABLE_W + 7)'(aspect_pair[15:0] * aspect_weight)
                    + (TABLE_W + 7)'(aspect_pair[31:16] * aspect_rho1_r) + (TABLE_W + 7)'(32);

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      antenna_hold_r <= antenna;
    end
    antenna2_r <= antenna_sum[TABLE_W+7:8];
    aspect2_r  <= aspect_sum[TABLE_W+5:6];
    rcs2_r     <= i_rcs;
    draw2_r    <= i_swerling ? i_draw : DRAW_ONE;
  end

  // ===========================================================================
  // Stages 3 to 5: products
  // ===========================================================================

  logic [       15:0] gain3_r;
  logic [       15:0] rcs3_r;
  logic [       15:0] draw3_r;
  logic [       15:0] gain4_r;
  logic [       15:0] draw4_r;
  logic [SCALE_W-1:0] scale5_r;

  assign product3 = antenna2_r * aspect2_r + 32'(1 << 15);
  assign product4 = gain3_r * rcs3_r + 32'(1 << 15);
  assign product5 = 34'(gain4_r * draw4_r) + 34'(1 << 13);

  always_ff @(posedge i_clk) begin
    gain3_r  <= product3[31:16];
    rcs3_r   <= rcs2_r;
    draw3_r  <= draw2_r;
    gain4_r  <= product4[31:16];
    draw4_r  <= draw3_r;
    scale5_r <= product5[31:14];
  end

  assign o_scale = scale5_r;

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
    end else begin
      valid1_r <= i_valid;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_half_turn_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> half_turn <= 15'd16384);

  a_product_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      valid1_r, 3
  ) |-> product5[33:32] == 2'b00);
`endif

endmodule
