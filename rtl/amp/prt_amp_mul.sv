// =============================================================================
// prt_amp_mul.sv : pipelined wide unsigned multiplier
// =============================================================================

module prt_amp_mul #(
    parameter int A_W    = 35,
    parameter int B_W    = 40,
    parameter int A_LO_W = 18,
    parameter int B_LO_W = 20,
    parameter int P_W    = A_W + B_W
) (
    input  logic           i_clk,
    input  logic [A_W-1:0] i_a,
    input  logic [B_W-1:0] i_b,
    output logic [P_W-1:0] o_p
);

  localparam int A_HI_W = A_W - A_LO_W;
  localparam int B_HI_W = B_W - B_LO_W;
  localparam int LO_SUM_W = A_W + B_LO_W;
  localparam int HI_SUM_W = A_W + B_HI_W;

  // ===========================================================================
  // Partial products
  // ===========================================================================

  // With P_W below A_W + B_W the upper sum bits are never read, and
  // synthesis removes the logic that forms them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [A_LO_W+B_LO_W-1:0] ll_r;
  logic [A_LO_W+B_HI_W-1:0] lh_r;
  logic [A_HI_W+B_LO_W-1:0] hl_r;
  logic [A_HI_W+B_HI_W-1:0] hh_r;
  logic [     LO_SUM_W-1:0] lo_r;
  logic [     HI_SUM_W-1:0] hi_r;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    ll_r <= i_a[A_LO_W-1:0] * i_b[B_LO_W-1:0];
    lh_r <= i_a[A_LO_W-1:0] * i_b[B_W-1:B_LO_W];
    hl_r <= i_a[A_W-1:A_LO_W] * i_b[B_LO_W-1:0];
    hh_r <= i_a[A_W-1:A_LO_W] * i_b[B_W-1:B_LO_W];
  end

  // ===========================================================================
  // Column sums
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    lo_r <= LO_SUM_W'(ll_r) + {hl_r, A_LO_W'(0)};
    hi_r <= HI_SUM_W'(lh_r) + {hh_r, A_LO_W'(0)};
  end

  // ===========================================================================
  // Product
  // ===========================================================================

  logic [P_W-1:0] p_r;

  always_ff @(posedge i_clk) begin
    p_r <= P_W'(lo_r) + P_W'({hi_r, B_LO_W'(0)});
  end

  assign o_p = p_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (A_LO_W < A_W && B_LO_W < B_W && P_W <= A_W + B_W && P_W > B_LO_W)
    else $fatal(1, "prt_amp_mul: operand split outside the operands");
  end
`endif

endmodule
