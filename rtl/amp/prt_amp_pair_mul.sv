// =============================================================================
// prt_amp_pair_mul.sv : two-stage product of amplitude pairs
// =============================================================================

module prt_amp_pair_mul
  import prt_pkg::*;
(
    input  logic      i_clk,
    input  amp_pair_t i_a,
    input  amp_pair_t i_b,
    output amp_pair_t o_p
);

  localparam int HALF_W = AMP_MANT_W / 2;
  localparam int PART_W = AMP_MANT_W + HALF_W;
  localparam int PRODUCT_W = 2 * AMP_MANT_W;

  // ===========================================================================
  // Stage 1: partial products
  // ===========================================================================

  logic        [   PART_W-1:0] high_r;
  logic        [   PART_W-1:0] low_r;
  logic signed [AMP_EXP_W-1:0] exponent_r;
  logic                        zero_r;

  always_ff @(posedge i_clk) begin
    high_r     <= i_a.mantissa * i_b.mantissa[AMP_MANT_W-1:HALF_W];
    low_r      <= i_a.mantissa * i_b.mantissa[HALF_W-1:0];
    exponent_r <= i_a.exponent + i_b.exponent;
    zero_r     <= i_a.zero || i_b.zero;
  end

  // ===========================================================================
  // Stage 2: sum and one-bit normalization
  // ===========================================================================

  // The bits below the kept mantissa are truncated
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  amp_pair_t                 p_r;

  assign product = {high_r, HALF_W'(0)} + PRODUCT_W'(low_r);

  always_ff @(posedge i_clk) begin
    p_r.zero <= zero_r;
    if (product[PRODUCT_W-1]) begin
      p_r.mantissa <= product[PRODUCT_W-1-:AMP_MANT_W];
      p_r.exponent <= exponent_r + AMP_EXP_W'(AMP_MANT_W);
    end else begin
      p_r.mantissa <= product[PRODUCT_W-2-:AMP_MANT_W];
      p_r.exponent <= exponent_r + AMP_EXP_W'(AMP_MANT_W - 1);
    end
  end

  assign o_p = p_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (AMP_MANT_W % 2 == 0)
    else $fatal(1, "prt_amp_pair_mul: mantissa width must be even");
  end
`endif

endmodule
