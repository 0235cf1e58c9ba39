// =============================================================================
// prt_amp_normalize.sv : integer to normalized amplitude pair
// =============================================================================

module prt_amp_normalize
  import prt_pkg::*;
#(
    parameter int IN_W  = 24,
    parameter int SCALE = 0
) (
    input  logic      [IN_W-1:0] i_x,
    output amp_pair_t            o_pair
);

  localparam int WIDE_W = (IN_W > AMP_MANT_W) ? IN_W : AMP_MANT_W;
  localparam int LEAD_W = $clog2(WIDE_W);
  localparam int BIAS = AMP_MANT_W - 1 + SCALE;

  // ===========================================================================
  // Leading one
  // ===========================================================================

  logic [LEAD_W-1:0] lead;

  always_comb begin
    lead = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (i_x[i]) begin
        lead = LEAD_W'(i);
      end
    end
  end

  // ===========================================================================
  // Shift to bit 23, truncating
  // ===========================================================================

  // Only the top mantissa bits of the shifted word are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDE_W-1:0] wide;
  logic [WIDE_W-1:0] shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wide = WIDE_W'(i_x) << (WIDE_W - IN_W);
  assign shifted = wide << (LEAD_W'(IN_W - 1) - lead);

  assign o_pair.zero = i_x == '0;
  assign o_pair.mantissa = shifted[WIDE_W-1-:AMP_MANT_W];
  assign o_pair.exponent = AMP_EXP_W'(lead) - AMP_EXP_W'(BIAS);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (IN_W > 1 && IN_W < (1 << LEAD_W) + 1 && BIAS < (1 << (AMP_EXP_W - 1)))
    else $fatal(1, "prt_amp_normalize: input or scale outside the pair format");
  end
`endif

endmodule
