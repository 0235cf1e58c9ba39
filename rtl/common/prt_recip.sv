// =============================================================================
// prt_recip.sv : normalized reciprocal by table interpolation
// =============================================================================

module prt_recip #(
    parameter int IN_W  = 35,
    parameter int EXP_W = $clog2(IN_W)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  logic [ IN_W-1:0] i_x,
    output logic             o_valid,
    output logic [     17:0] o_y,
    output logic [EXP_W-1:0] o_exp
);

  localparam int Y_W = 18;
  localparam int INDEX_W = 8;
  localparam int RHO_W = 10;
  localparam int TABLE_SIZE = (1 << INDEX_W) + 1;
  localparam int DIVIDEND_BIT = Y_W + INDEX_W;

  // ===========================================================================
  // Table
  // ===========================================================================

  // round(2^25 / (256 + k)) by restoring long division of 2^26, evaluated at
  // elaboration only
  function automatic logic [Y_W-1:0] recip_entry(int k);
    logic [DIVIDEND_BIT+1:0] remainder;
    logic [DIVIDEND_BIT+1:0] divisor;
    logic [  DIVIDEND_BIT:0] quotient;
    remainder = '0;
    quotient  = '0;
    divisor   = (DIVIDEND_BIT + 2)'((1 << INDEX_W) + k);
    for (int b = DIVIDEND_BIT; b >= 0; b--) begin
      remainder = {remainder[DIVIDEND_BIT:0], (b == DIVIDEND_BIT)};
      quotient  = {quotient[DIVIDEND_BIT-1:0], 1'b0};
      if (remainder >= divisor) begin
        remainder   = remainder - divisor;
        quotient[0] = 1'b1;
      end
    end
    return Y_W'((quotient + 1'b1) >> 1);
  endfunction

  // Entries and the steps to their successors, both constant, so the
  // interpolation multiplies a 10-bit step
  localparam int STEP_W = 10;

  logic [TABLE_SIZE-2:0][   Y_W-1:0] table_w;
  logic [TABLE_SIZE-2:0][STEP_W-1:0] step_w;

  for (genvar k = 0; k < TABLE_SIZE - 1; k++) begin : g_table
    localparam logic [Y_W-1:0] ENTRY = recip_entry(k);
    localparam logic [Y_W-1:0] NEXT = recip_entry(k + 1);
    localparam logic [Y_W-1:0] STEP = ENTRY - NEXT;
    assign table_w[k] = ENTRY;
    assign step_w[k]  = STEP_W'(STEP);
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  localparam int LATENCY = 4;

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // ===========================================================================
  // Leading one
  // ===========================================================================

  logic [EXP_W-1:0] lead;
  logic [EXP_W-1:0] exp1_r;
  logic [ IN_W-1:0] x1_r;

  always_comb begin
    lead = '0;
    for (int b = 0; b < IN_W; b++) begin
      if (i_x[b]) begin
        lead = EXP_W'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    exp1_r <= lead;
    x1_r   <= i_x;
  end

  // ===========================================================================
  // Normalize
  // ===========================================================================

  logic [   IN_W-1:0] normal;
  logic [INDEX_W-1:0] index2_r;
  logic [  RHO_W-1:0] rho2_r;
  logic [  EXP_W-1:0] exp2_r;

  assign normal = x1_r << (EXP_W'(IN_W - 1) - exp1_r);

  always_ff @(posedge i_clk) begin
    index2_r <= normal[IN_W-2-:INDEX_W];
    rho2_r   <= normal[IN_W-2-INDEX_W-:RHO_W];
    exp2_r   <= exp1_r;
  end

  // ===========================================================================
  // Table pair
  // ===========================================================================

  logic [Y_W-1:0] low3_r;
  logic [STEP_W-1:0] step3_r;
  logic [RHO_W-1:0] rho3_r;
  logic [EXP_W-1:0] exp3_r;

  always_ff @(posedge i_clk) begin
    low3_r  <= table_w[index2_r];
    step3_r <= step_w[index2_r];
    rho3_r  <= rho2_r;
    exp3_r  <= exp2_r;
  end

  // ===========================================================================
  // Interpolate
  // ===========================================================================

  // Rounded product: the bits below the rounding point are never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [STEP_W+RHO_W:0] step_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       Y_W-1:0] y4_r;
  logic [     EXP_W-1:0] exp4_r;

  assign step_scaled = (STEP_W + RHO_W + 1)'(step3_r * rho3_r) + (STEP_W + RHO_W + 1)'(1 << (RHO_W - 1));

  always_ff @(posedge i_clk) begin
    y4_r   <= low3_r - Y_W'(step_scaled >> RHO_W);
    exp4_r <= exp3_r;
  end

  assign o_y   = y4_r;
  assign o_exp = exp4_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (recip_entry(0) - recip_entry(1) < (1 << STEP_W))
    else $fatal(1, "prt_recip: table step does not fit its word");
  end

  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] && x1_r != '0 |-> normal[IN_W-1]);

  a_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> y4_r >= Y_W'(1 << (Y_W - 2)) && y4_r <= Y_W'(1 << (Y_W - 1)));
`endif

endmodule
