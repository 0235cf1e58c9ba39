// =============================================================================
// prt_amp_rate.sv : range rate times a scene constant, rounded
// =============================================================================

module prt_amp_rate
  import prt_pkg::*;
#(
    parameter int K_W   = 40,
    parameter int SHIFT = 42,
    parameter int OUT_W = 30
) (
    input  logic                     i_clk,
    input  logic signed [RATE_W-1:0] i_rate,
    input  logic        [   K_W-1:0] i_k,
    output logic signed [ OUT_W-1:0] o_value
);

  // ===========================================================================
  // Formats
  // ===========================================================================

  // The 72-bit product is formed as two 40 x 16 halves, a clock each for the
  // halves and for their sum, so neither clock holds a 40 x 32 multiply.
  localparam int HALF_W = RATE_W / 2;
  localparam int PART_W = K_W + HALF_W + 1;
  localparam int UPPER_W = PART_W + 1;
  localparam int UPPER_SHIFT = SHIFT - HALF_W;

  localparam logic signed [UPPER_W-1:0] ROUND = UPPER_W'(1) <<< (UPPER_SHIFT - 1);

  // ===========================================================================
  // Halves
  // ===========================================================================

  // Bits of the low half below 2^16 only carry into the bits above, and the
  // rounding point lies above 2^16, so they are not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [       PART_W-2:0] low;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [       PART_W-1:0] high_r;
  logic        [PART_W-2-HALF_W:0] low_r;

  assign low = i_k * i_rate[HALF_W-1:0];

  always_ff @(posedge i_clk) begin
    high_r <= $signed({1'b0, i_k}) * $signed(i_rate[RATE_W-1:HALF_W]);
    low_r  <= low[PART_W-2:HALF_W];
  end

  // ===========================================================================
  // Sum and rounding
  // ===========================================================================

  logic signed [UPPER_W-1:0] upper;
  logic signed [  OUT_W-1:0] value_r;

  assign upper = UPPER_W'(high_r) + UPPER_W'($signed({1'b0, low_r})) + ROUND;

  always_ff @(posedge i_clk) begin
    value_r <= OUT_W'(upper >>> UPPER_SHIFT);
  end

  assign o_value = value_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (UPPER_SHIFT > 0)
    else $fatal(1, "prt_amp_rate: rounding point outside the product");
  end
`endif

endmodule
