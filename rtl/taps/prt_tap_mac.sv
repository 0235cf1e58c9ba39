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

    // Pending coefficients: CW hold, step writes, and the switch of a CW
    // update or a step that makes them active
    input logic i_hold,
    input logic i_write_pending,
    input logic i_pending_switch,
    input logic i_turn_off,

    // Samples at n-d and n-d-1
    input lanes_t i_x0,
    input lanes_t i_x1,

    output tap_lanes_t o_sum
);

  localparam int TERMS = 2;

  // ===========================================================================
  // Active coefficients
  // ===========================================================================

  typedef logic signed [COEF_W:0] wide_coef_t;

  logic       [LANES-1:0] lane_valid;
  coef_t      [LANES-1:0] lane_w0;
  coef_t      [LANES-1:0] lane_w1;
  wide_coef_t [LANES-1:0] lane_neg_im0;
  wide_coef_t [LANES-1:0] lane_neg_im1;

  // Every lane holds its own active set, which in W repeats channel 0. The
  // copies are kept, because joined they would drive the products of all
  // four lanes and reach the product stage too late. The real part subtracts
  // the product of the imaginary parts, so the negated imaginary parts are
  // held as well, one bit wider, and no negation runs in the product stage.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_active
    localparam int CHANNEL = lane % CHANNELS;

    (* keep *) logic active_valid_r;
    (* keep *) coef_t active_w0_r;
    (* keep *) coef_t active_w1_r;
    (* keep *) wide_coef_t active_neg_im0_r;
    (* keep *) wide_coef_t active_neg_im1_r;

    // A tap turned off at the window edge plays zero up to the next set
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_valid_r <= 1'b0;
      end else if (i_switch) begin
        active_valid_r <= i_use && i_valid;
      end else if (i_turn_off) begin
        active_valid_r <= 1'b0;
      end
    end

    // Ahead of a CW switch or a step the new writes wait in the pending
    // register, and the last active value plays up to the switch
    coef_t pending_w0_r;
    coef_t pending_w1_r;
    coef_t next_w0;
    coef_t next_w1;
    logic  load_active;

    always_ff @(posedge i_clk) begin
      if (i_write && (i_hold || i_write_pending)) begin
        pending_w0_r <= i_w0[CHANNEL];
        pending_w1_r <= i_w1[CHANNEL];
      end
    end

    always_comb begin
      load_active = i_write && !i_hold && !i_write_pending;
      next_w0 = i_w0[CHANNEL];
      next_w1 = i_w1[CHANNEL];
      if (i_pending_switch) begin
        load_active = 1'b1;
        if (!i_write) begin
          next_w0 = pending_w0_r;
          next_w1 = pending_w1_r;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (load_active) begin
        active_w0_r      <= next_w0;
        active_w1_r      <= next_w1;
        active_neg_im0_r <= -wide_coef_t'(next_w0.im);
        active_neg_im1_r <= -wide_coef_t'(next_w1.im);
      end
    end

    assign lane_valid[lane]   = active_valid_r;
    assign lane_w0[lane]      = active_w0_r;
    assign lane_w1[lane]      = active_w1_r;
    assign lane_neg_im0[lane] = active_neg_im0_r;
    assign lane_neg_im1[lane] = active_neg_im1_r;
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  // An invalid slot multiplies by zero, which also keeps unloaded
  // coefficients out of the tree after reset.
  coef_t      [LANES-1:0][TERMS-1:0] coef;
  wide_coef_t [LANES-1:0][TERMS-1:0] neg_im;
  cplx16_t    [LANES-1:0][TERMS-1:0] sample;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      coef[lane][0]   = lane_valid[lane] ? lane_w0[lane] : '0;
      coef[lane][1]   = lane_valid[lane] ? lane_w1[lane] : '0;
      neg_im[lane][0] = lane_valid[lane] ? lane_neg_im0[lane] : '0;
      neg_im[lane][1] = lane_valid[lane] ? lane_neg_im1[lane] : '0;
      sample[lane][0] = i_x0[lane];
      sample[lane][1] = i_x1[lane];
    end
  end

  // ===========================================================================
  // Part products
  // ===========================================================================

  // Samples and coefficients are each split into a signed high part and an
  // unsigned low part, and the two products that meet in a complex part are
  // summed per pair of parts. The carry chains of this stage stay within 19
  // bits, because the sample and coefficient registers reach it late through
  // their fan-out once the taps are placed together.
  localparam int HALVES = 2;
  localparam int LOW = 0;
  localparam int HIGH = 1;
  localparam int HALF_W = SAMPLE_W / 2;
  localparam int COEF_LOW_W = COEF_W / 2;

  // The largest part is two low-by-low products added, 2 * 511 * 255, so
  // 19 bits hold every part with its sign. The high half of a negated
  // imaginary part reaches +256 and takes the same 10 bits.
  localparam int PART_PRODUCT_W = COEF_LOW_W + HALF_W + 2;

  typedef logic signed [HALF_W:0] half_t;
  typedef logic signed [COEF_LOW_W:0] coef_half_t;
  typedef logic signed [PART_PRODUCT_W-1:0] part_t;
  typedef half_t [HALVES-1:0] sample_halves_t;
  typedef coef_half_t [HALVES-1:0] coef_halves_t;

  function automatic sample_halves_t split_sample(input logic [SAMPLE_W-1:0] bits);
    sample_halves_t halves;
    halves[LOW]  = half_t'({1'b0, bits[HALF_W-1:0]});
    halves[HIGH] = half_t'($signed(bits[SAMPLE_W-1:HALF_W]));
    return halves;
  endfunction

  function automatic coef_halves_t split_coef(input logic [COEF_W:0] bits);
    coef_halves_t halves;
    halves[LOW]  = coef_half_t'({1'b0, bits[COEF_LOW_W-1:0]});
    halves[HIGH] = coef_half_t'($signed(bits[COEF_W:COEF_LOW_W]));
    return halves;
  endfunction

  coef_halves_t   [LANES-1:0][TERMS-1:0] coef_re;
  coef_halves_t   [LANES-1:0][TERMS-1:0] coef_im;
  coef_halves_t   [LANES-1:0][TERMS-1:0] coef_neg_im;
  sample_halves_t [LANES-1:0][TERMS-1:0] x_re;
  sample_halves_t [LANES-1:0][TERMS-1:0] x_im;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int term = 0; term < TERMS; term++) begin
        coef_re[lane][term]     = split_coef(wide_coef_t'(coef[lane][term].re));
        coef_im[lane][term]     = split_coef(wide_coef_t'(coef[lane][term].im));
        coef_neg_im[lane][term] = split_coef(neg_im[lane][term]);
        x_re[lane][term]        = split_sample(sample[lane][term].re);
        x_im[lane][term]        = split_sample(sample[lane][term].im);
      end
    end
  end

  // Indexed by lane, term, sample half and coefficient half
  part_t re_part_r[LANES][TERMS][HALVES][HALVES];
  part_t im_part_r[LANES][TERMS][HALVES][HALVES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int term = 0; term < TERMS; term++) begin
        for (int x_half = 0; x_half < HALVES; x_half++) begin
          for (int c_half = 0; c_half < HALVES; c_half++) begin
            re_part_r[lane][term][x_half][c_half] <=
                part_t'(coef_re[lane][term][c_half]) * part_t'(x_re[lane][term][x_half])
                + part_t'(coef_neg_im[lane][term][c_half]) * part_t'(x_im[lane][term][x_half]);
            im_part_r[lane][term][x_half][c_half] <=
                part_t'(coef_re[lane][term][c_half]) * part_t'(x_im[lane][term][x_half])
                + part_t'(coef_im[lane][term][c_half]) * part_t'(x_re[lane][term][x_half]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Term sums per sample half
  // ===========================================================================

  // The coefficient halves and the W0 and W1 terms are added before the
  // sample halves are joined, so neither this stage nor the join carries
  // across more than 28 bits
  localparam int TERM_SUM_W = COEF_W + HALF_W + 2;

  typedef logic signed [TERM_SUM_W-1:0] term_sum_t;

  function automatic term_sum_t join_terms(input part_t high_0, input part_t low_0,
                                           input part_t high_1, input part_t low_1);
    return (term_sum_t'(high_0) <<< COEF_LOW_W) + term_sum_t'(low_0)
        + (term_sum_t'(high_1) <<< COEF_LOW_W) + term_sum_t'(low_1);
  endfunction

  term_sum_t re_high_sum_r[LANES];
  term_sum_t re_low_sum_r [LANES];
  term_sum_t im_high_sum_r[LANES];
  term_sum_t im_low_sum_r [LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      re_high_sum_r[lane] <= join_terms(
          re_part_r[lane][0][HIGH][HIGH],
          re_part_r[lane][0][HIGH][LOW],
          re_part_r[lane][1][HIGH][HIGH],
          re_part_r[lane][1][HIGH][LOW]
      );
      re_low_sum_r[lane] <= join_terms(
          re_part_r[lane][0][LOW][HIGH],
          re_part_r[lane][0][LOW][LOW],
          re_part_r[lane][1][LOW][HIGH],
          re_part_r[lane][1][LOW][LOW]
      );
      im_high_sum_r[lane] <= join_terms(
          im_part_r[lane][0][HIGH][HIGH],
          im_part_r[lane][0][HIGH][LOW],
          im_part_r[lane][1][HIGH][HIGH],
          im_part_r[lane][1][HIGH][LOW]
      );
      im_low_sum_r[lane] <= join_terms(
          im_part_r[lane][0][LOW][HIGH],
          im_part_r[lane][0][LOW][LOW],
          im_part_r[lane][1][LOW][HIGH],
          im_part_r[lane][1][LOW][LOW]
      );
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

  // A valid tap never switches in CW without a value of the new set, and a
  // step always follows a pending write, whether the tap plays or not
  logic pending_loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_loaded_r <= 1'b0;
    end else if (i_pending_switch) begin
      pending_loaded_r <= 1'b0;
    end else if (i_write && (i_hold || i_write_pending)) begin
      pending_loaded_r <= 1'b1;
    end
  end

  a_pending_loaded :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_pending_switch && i_switch && i_use && i_valid |-> pending_loaded_r || i_write
  );

  a_pending_loaded_step :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_pending_switch && !i_switch |-> pending_loaded_r || (i_write && i_write_pending)
  );

  a_pending_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && i_write_pending && i_hold));

  a_turn_off_apart :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !(i_turn_off && (i_switch || i_pending_switch))
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_coef_known
    a_coef_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid[lane] |-> !$isunknown(
        {lane_w0[lane], lane_w1[lane], lane_neg_im0[lane], lane_neg_im1[lane]}
    ));
  end
`endif

endmodule
