// =============================================================================
// prt_envelope.sv : envelope threshold compares of one group
// =============================================================================

module prt_envelope
  import prt_pkg::*;
(
    input  group_t        i_sample,
    input  logic   [15:0] i_high,
    input  logic   [15:0] i_low,
    output logic          o_above,
    output logic          o_below
);

  localparam int CMP_W = SAMPLE_W + 2;
  localparam int PARTS = 2 * LANES;

  // ===========================================================================
  // Compares
  // ===========================================================================

  // |x| > H is x > H or x < -H, which avoids the absolute value and a max tree
  logic signed [CMP_W-1:0] sample[PARTS];
  logic signed [CMP_W-1:0] high;
  logic signed [CMP_W-1:0] low;
  logic        [PARTS-1:0] above;
  logic        [PARTS-1:0] below;

  assign high = CMP_W'({2'b00, i_high});
  assign low  = CMP_W'({2'b00, i_low});

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sample[2*lane]   = CMP_W'(i_sample[lane].re);
      sample[2*lane+1] = CMP_W'(i_sample[lane].im);
    end
    for (int part = 0; part < PARTS; part++) begin
      above[part] = (sample[part] > high) || (sample[part] < -high);
      below[part] = (sample[part] < low) && (sample[part] > -low);
    end
  end

  assign o_above = |above;
  assign o_below = &below;

endmodule
