// =============================================================================
// prt_tap_mac.sv : active coefficients and complex products of one tap
// =============================================================================

module prt_tap_mac
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int CHANNELS = channels(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Valid switch at the read point, coefficients from the rotator
    input logic                 i_switch,
    input logic                 i_use,
    input logic                 i_valid,
    input logic                 i_write,
    input coef_t [CHANNELS-1:0] i_w0,
    input coef_t [CHANNELS-1:0] i_w1,

    // Samples at n-d and n-d-1
    input lanes_t i_x0,
    input lanes_t i_x1,

    output tap_lanes_t o_sum
);

  localparam int TERMS = 2;

  // ===========================================================================
  // Active coefficients
  // ===========================================================================

  logic                 active_valid_r;
  coef_t [CHANNELS-1:0] active_w0_r;
  coef_t [CHANNELS-1:0] active_w1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_valid_r <= 1'b0;
    end else if (i_switch) begin
      active_valid_r <= i_use && i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_write) begin
      active_w0_r <= i_w0;
      active_w1_r <= i_w1;
    end
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  // An invalid slot multiplies by zero, which also keeps unloaded
  // coefficients out of the tree after reset.
  coef_t   [LANES-1:0][TERMS-1:0] coef;
  cplx16_t [LANES-1:0][TERMS-1:0] sample;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (BUILD == BUILD_W) begin
        coef[lane][0] = active_valid_r ? active_w0_r[0] : '0;
        coef[lane][1] = active_valid_r ? active_w1_r[0] : '0;
      end else begin
        coef[lane][0] = active_valid_r ? active_w0_r[lane%CHANNELS] : '0;
        coef[lane][1] = active_valid_r ? active_w1_r[lane%CHANNELS] : '0;
      end
      sample[lane][0] = i_x0[lane];
      sample[lane][1] = i_x1[lane];
    end
  end

  // ===========================================================================
  // Half products
  // ===========================================================================

  // Each sample is split into a signed high byte and an unsigned low byte,
  // and the two products that meet in a complex part are summed per half.
  // That halves the carry chain of this stage, which otherwise misses the
  // clock once the taps are placed together.
  localparam int HALF_W = SAMPLE_W / 2;
  localparam int HALF_SUM_W = COEF_W + HALF_W + 1;

  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [HALF_SUM_W-1:0] half_sum_t;

  function automatic half_t high_half(input logic [SAMPLE_W-1:HALF_W] bits);
    return half_t'($signed(bits));
  endfunction

  function automatic half_t low_half(input logic [HALF_W-1:0] bits);
    return half_t'({1'b0, bits});
  endfunction

  half_sum_t [LANES-1:0][TERMS-1:0] coef_re;
  half_sum_t [LANES-1:0][TERMS-1:0] coef_im;
  half_t     [LANES-1:0][TERMS-1:0] x_re_high;
  half_t     [LANES-1:0][TERMS-1:0] x_re_low;
  half_t     [LANES-1:0][TERMS-1:0] x_im_high;
  half_t     [LANES-1:0][TERMS-1:0] x_im_low;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int term = 0; term < TERMS; term++) begin
        coef_re[lane][term]   = half_sum_t'(coef[lane][term].re);
        coef_im[lane][term]   = half_sum_t'(coef[lane][term].im);
        x_re_high[lane][term] = high_half(sample[lane][term].re[SAMPLE_W-1:HALF_W]);
        x_re_low[lane][term]  = low_half(sample[lane][term].re[HALF_W-1:0]);
        x_im_high[lane][term] = high_half(sample[lane][term].im[SAMPLE_W-1:HALF_W]);
        x_im_low[lane][term]  = low_half(sample[lane][term].im[HALF_W-1:0]);
      end
    end
  end

  half_sum_t re_high_r[LANES][TERMS];
  half_sum_t re_low_r [LANES][TERMS];
  half_sum_t im_high_r[LANES][TERMS];
  half_sum_t im_low_r [LANES][TERMS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int term = 0; term < TERMS; term++) begin
        re_high_r[lane][term] <= coef_re[lane][term] * x_re_high[lane][term]
            - coef_im[lane][term] * x_im_high[lane][term];
        re_low_r[lane][term] <= coef_re[lane][term] * x_re_low[lane][term]
            - coef_im[lane][term] * x_im_low[lane][term];
        im_high_r[lane][term] <= coef_re[lane][term] * x_im_high[lane][term]
            + coef_im[lane][term] * x_re_high[lane][term];
        im_low_r[lane][term] <= coef_re[lane][term] * x_im_low[lane][term]
            + coef_im[lane][term] * x_re_low[lane][term];
      end
    end
  end

  // ===========================================================================
  // Term sums per half
  // ===========================================================================

  // The W0 and W1 terms are added before the halves are joined, so neither
  // this stage nor the join carries across more than 28 bits
  localparam int TERM_SUM_W = HALF_SUM_W + 1;

  typedef logic signed [TERM_SUM_W-1:0] term_sum_t;

  term_sum_t re_high_sum_r[LANES];
  term_sum_t re_low_sum_r [LANES];
  term_sum_t im_high_sum_r[LANES];
  term_sum_t im_low_sum_r [LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      re_high_sum_r[lane] <= TERM_SUM_W'(re_high_r[lane][0]) + TERM_SUM_W'(re_high_r[lane][1]);
      re_low_sum_r[lane]  <= TERM_SUM_W'(re_low_r[lane][0]) + TERM_SUM_W'(re_low_r[lane][1]);
      im_high_sum_r[lane] <= TERM_SUM_W'(im_high_r[lane][0]) + TERM_SUM_W'(im_high_r[lane][1]);
      im_low_sum_r[lane]  <= TERM_SUM_W'(im_low_r[lane][0]) + TERM_SUM_W'(im_low_r[lane][1]);
    end
  end

  // ===========================================================================
  // Tap sum
  // ===========================================================================

  tap_lanes_t sum_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_r[lane].re <= (TAP_SUM_W'(re_high_sum_r[lane]) <<< HALF_W)
          + TAP_SUM_W'(re_low_sum_r[lane]);
      sum_r[lane].im <= (TAP_SUM_W'(im_high_sum_r[lane]) <<< HALF_W)
          + TAP_SUM_W'(im_low_sum_r[lane]);
    end
  end

  assign o_sum = sum_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (TERM_SUM_W + HALF_W == TAP_SUM_W)
    else $fatal(1, "term sums do not fill the tap sum");
  end

  a_coef_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_valid_r |-> !$isunknown(
      {active_w0_r, active_w1_r}
  ));
`endif

endmodule
