// =============================================================================
// prt_tap_rotator_channel.sv : moment terms and rotation of one channel
// =============================================================================

module prt_tap_rotator_channel
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter int MOMENT_TIME_W = LOCAL_W + 2,
    parameter int TIME_FACTOR_W = MPI_W + 1
) (
    input logic i_clk,

    // Stage 1: moment time and delay moment
    input logic signed [MOMENT_TIME_W-1:0] i_time,
    input moment_t                         i_c,

    // Stage 2: time factor and phase moments
    input logic    [TIME_FACTOR_W-1:0] i_mpi,
    input moment_t                     i_b0,
    input moment_t                     i_b1,

    // A step update in stage 2, and its count and direction in stage 2 for
    // the moment transform and in stage 4 for the operand transform
    input logic                    i_moment_step,
    input logic [STEP_COUNT_W-1:0] i_moment_count,
    input logic                    i_moment_down,
    input logic [STEP_COUNT_W-1:0] i_operand_count,
    input logic                    i_operand_down,

    // Stage 4: base coefficients
    input base_coef_t i_w0,
    input base_coef_t i_w1,

    // Stage 6: sine and cosine
    input logic signed [SINE_W-1:0] i_cos,
    input logic signed [SINE_W-1:0] i_sin,

    // Stage 9: inverse step transform of a held tap, with the count of each
    // tap of the lane by direction and copies of the tap select
    input logic                                       i_invert,
    input logic [INVERT_COPIES-1:0][   LANE_TAPS-1:0] i_invert_select,
    input logic [    LANE_TAPS-1:0][STEP_COUNT_W-1:0] i_invert_up_count,
    input logic [    LANE_TAPS-1:0][STEP_COUNT_W-1:0] i_invert_down_count,

    // New base values of a step update, B0 and B1 registered after stage 4,
    // W0 and W1 in stage 6
    output moment_t    o_base_b0,
    output moment_t    o_base_b1,
    output base_coef_t o_base_w0,
    output base_coef_t o_base_w1,

    // Stage 10: result and its clamps, with the moment clamps of a step
    output coef_t       o_w0,
    output coef_t       o_w1,
    output logic  [3:0] o_saturations
);

  localparam int HALF_W = 16;
  localparam int SPLIT_W = 12;
  localparam int MC_SHIFT = 20;
  localparam int PB_SHIFT = 31;
  localparam int ROT_SHIFT = 24;

  typedef logic signed [OPERAND_W-1:0] operand_t;

  typedef struct packed {
    operand_t re;
    operand_t im;
  } cplx_operand_t;

  typedef struct packed {
    operand_t                 first;
    operand_t                 second;
    logic signed [SINE_W-1:0] cos;
    logic signed [SINE_W-1:0] sin;
  } rot_pair_t;

  function automatic logic signed [HALF_W:0] low_part(input logic [HALF_W-1:0] bits);
    return $signed({1'b0, bits});
  endfunction

  function automatic logic signed [HALF_W-1:0] high_part(input logic [HALF_W-1:0] bits);
    return $signed(bits);
  endfunction

  localparam logic signed [MOMENT_TERM_W-1:0] OPERAND_TOP = (1 <<< (OPERAND_W - 1)) - 1;
  localparam logic signed [MOMENT_TERM_W-1:0] OPERAND_BOTTOM = -(1 <<< (OPERAND_W - 1));
  localparam logic signed [ROTATED_W-1:0] COEF_TOP = (1 <<< (COEF_W - 1)) - 1;
  localparam logic signed [ROTATED_W-1:0] COEF_BOTTOM = -(1 <<< (COEF_W - 1));

  function automatic operand_t clamp24(input logic signed [MOMENT_TERM_W-1:0] value);
    if (value > OPERAND_TOP) begin
      return OPERAND_TOP[OPERAND_W-1:0];
    end else if (value < OPERAND_BOTTOM) begin
      return OPERAND_BOTTOM[OPERAND_W-1:0];
    end
    return value[OPERAND_W-1:0];
  endfunction

  function automatic logic clamped24(input logic signed [MOMENT_TERM_W-1:0] value);
    return (value > OPERAND_TOP) || (value < OPERAND_BOTTOM);
  endfunction

  function automatic logic signed [COEF_W-1:0] clamp18(input logic signed [ROTATED_W-1:0] value);
    if (value > COEF_TOP) begin
      return COEF_TOP[COEF_W-1:0];
    end else if (value < COEF_BOTTOM) begin
      return COEF_BOTTOM[COEF_W-1:0];
    end
    return value[COEF_W-1:0];
  endfunction

  function automatic logic clamped18(input logic signed [ROTATED_W-1:0] value);
    return (value > COEF_TOP) || (value < COEF_BOTTOM);
  endfunction

  // ===========================================================================
  // Stage 1: delay moment products
  // ===========================================================================

  // The moment time and each moment are split in two, and the time factor
  // in three, so no product of stages 1 and 2 is wider than 27 bits. Synthesis built a
  // whole product as one carry chain of nearly a clock, which missed when
  // the tap bank was timed as a whole.
  localparam int TIME_SPLIT = 10;
  localparam int MC_PART_W = TIME_SPLIT + HALF_W + 1;

  logic signed [MC_PART_W-1:0] time_half [2];
  logic signed [MC_PART_W-1:0] delay_half[2] [2];
  logic signed [MC_PART_W-1:0] mc_part_r [2] [2] [2];

  assign time_half[0] = MC_PART_W'($signed({1'b0, i_time[TIME_SPLIT-1:0]}));
  assign time_half[1] = MC_PART_W'($signed(i_time[MOMENT_TIME_W-1:TIME_SPLIT]));
  assign delay_half[0][0] = MC_PART_W'(low_part(i_c.re[HALF_W-1:0]));
  assign delay_half[0][1] = MC_PART_W'(high_part(i_c.re[MOMENT_W-1:HALF_W]));
  assign delay_half[1][0] = MC_PART_W'(low_part(i_c.im[HALF_W-1:0]));
  assign delay_half[1][1] = MC_PART_W'(high_part(i_c.im[MOMENT_W-1:HALF_W]));

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < 2; part++) begin
      for (int time_part = 0; time_part < 2; time_part++) begin
        for (int half = 0; half < 2; half++) begin
          mc_part_r[part][time_part][half] <= time_half[time_part] * delay_half[part][half];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 2: delay term, phase moment products
  // ===========================================================================

  localparam int MC_FULL_W = MOMENT_TIME_W + MOMENT_W + 1;
  localparam int MPI_PIECE_W = 8;
  localparam int MPI_PIECES = 3;
  localparam int PB_PART_W = MPI_PIECE_W + HALF_W + 3;

  logic signed [    MC_FULL_W-1:0] mc_full     [         2];
  logic signed [MOMENT_TERM_W-1:0] mc_r        [         2];
  logic signed [    PB_PART_W-1:0] mpi_piece   [MPI_PIECES];
  logic signed [     MOMENT_W-1:0] phase_moment[         4];
  logic signed [    PB_PART_W-1:0] moment_half [         4] [         2];
  logic signed [    PB_PART_W-1:0] pb_part_r   [         4] [MPI_PIECES] [2];

  assign mpi_piece[0] = PB_PART_W'($signed({1'b0, i_mpi[MPI_PIECE_W-1:0]}));
  assign mpi_piece[1] = PB_PART_W'($signed({1'b0, i_mpi[2*MPI_PIECE_W-1:MPI_PIECE_W]}));
  assign mpi_piece[2] = PB_PART_W'($signed(i_mpi[TIME_FACTOR_W-1:2*MPI_PIECE_W]));
  assign phase_moment[0] = i_b0.re;
  assign phase_moment[1] = i_b0.im;
  assign phase_moment[2] = i_b1.re;
  assign phase_moment[3] = i_b1.im;

  always_comb begin
    for (int part = 0; part < 4; part++) begin
      moment_half[part][0] = PB_PART_W'(low_part(phase_moment[part][HALF_W-1:0]));
      moment_half[part][1] = PB_PART_W'(high_part(phase_moment[part][MOMENT_W-1:HALF_W]));
    end
  end

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      mc_full[part] = MC_FULL_W'(1 <<< (MC_SHIFT - 1));
      for (int time_part = 0; time_part < 2; time_part++) begin
        for (int half = 0; half < 2; half++) begin
          mc_full[part] = mc_full[part] + (MC_FULL_W'(mc_part_r[part][time_part][half])
              <<< (time_part * TIME_SPLIT + half * HALF_W));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < 2; part++) begin
      mc_r[part] <= MOMENT_TERM_W'(mc_full[part] >>> MC_SHIFT);
    end
    for (int part = 0; part < 4; part++) begin
      for (int piece = 0; piece < MPI_PIECES; piece++) begin
        for (int half = 0; half < 2; half++) begin
          pb_part_r[part][piece][half] <= mpi_piece[piece] * moment_half[part][half];
        end
      end
    end
  end

  // ===========================================================================
  // Stage 3: phase terms
  // ===========================================================================

  localparam int PB_FULL_W = TIME_FACTOR_W + MOMENT_W;

  logic signed [    PB_FULL_W-1:0] pb_full[4];
  logic signed [ PHASE_TERM_W-1:0] pb_r   [4];
  logic signed [MOMENT_TERM_W-1:0] mc_q   [2];

  always_comb begin
    for (int part = 0; part < 4; part++) begin
      pb_full[part] = PB_FULL_W'(1 <<< (PB_SHIFT - 1));
      for (int piece = 0; piece < MPI_PIECES; piece++) begin
        for (int half = 0; half < 2; half++) begin
          pb_full[part] = pb_full[part] + (PB_FULL_W'(pb_part_r[part][piece][half])
              <<< (piece * MPI_PIECE_W + half * HALF_W));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < 4; part++) begin
      pb_r[part] <= PHASE_TERM_W'(pb_full[part] >>> PB_SHIFT);
    end
    mc_q <= mc_r;
  end

  // ===========================================================================
  // Stages 2 to 4: moment transform of a step update
  // ===========================================================================

  // B0' = clamp32(B0 + s k (B0 + B1)) and B1' = clamp32(B1 - s k (B0 + B1)).
  // The sum is taken at stage 2, its product by s k at stage 3 and the clamp
  // at stage 4. The tap's next update reads its moments in its stage 1, one
  // clock after this result is registered, and the lane passes the result
  // to it directly. The registers load only for a step update, and the
  // moments pass two of them, because the lane can issue step updates in
  // consecutive clocks.
  localparam int MOMENT_SUM_W = MOMENT_W + 1;
  localparam int STEP_MOMENT_W = MOMENT_W + STEP_COUNT_W + 2;
  localparam logic signed [STEP_MOMENT_W-1:0] MOMENT_TOP = (1 <<< (MOMENT_W - 1)) - 1;
  localparam logic signed [STEP_MOMENT_W-1:0] MOMENT_BOTTOM = -(1 <<< (MOMENT_W - 1));

  function automatic logic signed [MOMENT_W-1:0] clamp32(
      input logic signed [STEP_MOMENT_W-1:0] value);
    if (value > MOMENT_TOP) begin
      return MOMENT_TOP[MOMENT_W-1:0];
    end else if (value < MOMENT_BOTTOM) begin
      return MOMENT_BOTTOM[MOMENT_W-1:0];
    end
    return value[MOMENT_W-1:0];
  endfunction

  function automatic logic clamped32(input logic signed [STEP_MOMENT_W-1:0] value);
    return (value > MOMENT_TOP) || (value < MOMENT_BOTTOM);
  endfunction

  // s k x as one sum of the shifted terms masked by the bits of k, so that
  // synthesis builds a carry-save tree. A step down takes -x as ~x + 1, and
  // the sign joins the sum.
  function automatic logic signed [STEP_MOMENT_W-1:0] moment_step(
      input logic signed [MOMENT_SUM_W-1:0] value, input logic [STEP_COUNT_W-1:0] count,
      input logic down);
    logic signed [STEP_MOMENT_W-1:0] term;
    logic signed [STEP_MOMENT_W-1:0] sum;
    term = STEP_MOMENT_W'(value) ^ {STEP_MOMENT_W{down}};
    sum  = STEP_MOMENT_W'(count) & {STEP_MOMENT_W{down}};
    for (int bit_index = 0; bit_index < STEP_COUNT_W; bit_index++) begin
      sum = sum + ((term <<< bit_index) & {STEP_MOMENT_W{count[bit_index]}});
    end
    return sum;
  endfunction

  logic                            moment_step_q   [3:4];
  logic signed [     MOMENT_W-1:0] step_moment_r   [  4];
  logic signed [     MOMENT_W-1:0] step_moment_q   [  4];
  logic signed [ MOMENT_SUM_W-1:0] moment_sum_r    [  2];
  logic signed [STEP_MOMENT_W-1:0] moment_product_r[  2];
  logic signed [STEP_MOMENT_W-1:0] moment_new      [  4];
  logic        [              3:0] moment_sat;
  logic        [              3:0] moment_sat_r;

  // The count and direction are registered in each channel, which keeps the
  // nets that they drive short. The copies are kept, because synthesis would
  // otherwise join the equal registers of the channels.
  (* keep *)logic        [ STEP_COUNT_W-1:0] moment_count_r;
  (* keep *)logic                            moment_down_r;

  always_ff @(posedge i_clk) begin
    moment_step_q[3] <= i_moment_step;
    if (i_moment_step) begin
      moment_count_r <= i_moment_count;
      moment_down_r  <= i_moment_down;
    end
    moment_step_q[4] <= moment_step_q[3];
    if (i_moment_step) begin
      for (int part = 0; part < 4; part++) begin
        step_moment_r[part] <= phase_moment[part];
      end
      moment_sum_r[0] <= MOMENT_SUM_W'(i_b0.re) + MOMENT_SUM_W'(i_b1.re);
      moment_sum_r[1] <= MOMENT_SUM_W'(i_b0.im) + MOMENT_SUM_W'(i_b1.im);
    end
    if (moment_step_q[3]) begin
      step_moment_q <= step_moment_r;
      for (int part = 0; part < 2; part++) begin
        moment_product_r[part] <= moment_step(moment_sum_r[part], moment_count_r, moment_down_r);
      end
    end
  end

  // Parts 0 and 1 are B0.re and B0.im, parts 2 and 3 B1.re and B1.im
  always_comb begin
    for (int part = 0; part < 4; part++) begin
      if (part < 2) begin
        moment_new[part] = STEP_MOMENT_W'(step_moment_q[part]) + moment_product_r[part%2];
      end else begin
        moment_new[part] = STEP_MOMENT_W'(step_moment_q[part]) - moment_product_r[part%2];
      end
      moment_sat[part] = clamped32(moment_new[part]);
    end
  end

  // The new moments are registered here, so the base registers and the
  // lane's bypass take them from a register
  moment_t base_b0_r;
  moment_t base_b1_r;

  always_ff @(posedge i_clk) begin
    moment_sat_r <= moment_step_q[4] ? moment_sat : '0;
    if (moment_step_q[4]) begin
      base_b0_r.re <= clamp32(moment_new[0]);
      base_b0_r.im <= clamp32(moment_new[1]);
      base_b1_r.re <= clamp32(moment_new[2]);
      base_b1_r.im <= clamp32(moment_new[3]);
    end
  end

  assign o_base_b0 = base_b0_r;
  assign o_base_b1 = base_b1_r;

  // ===========================================================================
  // Stage 4: operands
  // ===========================================================================

  // P0 = W0 - mC - j pB0 and P1 = W1 + mC - j pB1
  logic signed   [MOMENT_TERM_W-1:0] operand_sum   [4];
  cplx_operand_t                     operand       [2];
  logic          [              3:0] operand_sat;
  cplx_operand_t                     operand_r     [2];
  logic          [              3:0] operand_sat_r;

  always_comb begin
    operand_sum[0] = MOMENT_TERM_W'(i_w0.re) - mc_q[0] + MOMENT_TERM_W'(pb_r[1]);
    operand_sum[1] = MOMENT_TERM_W'(i_w0.im) - mc_q[1] - MOMENT_TERM_W'(pb_r[0]);
    operand_sum[2] = MOMENT_TERM_W'(i_w1.re) + mc_q[0] + MOMENT_TERM_W'(pb_r[3]);
    operand_sum[3] = MOMENT_TERM_W'(i_w1.im) + mc_q[1] - MOMENT_TERM_W'(pb_r[2]);
    operand[0].re  = clamp24(operand_sum[0]);
    operand[0].im  = clamp24(operand_sum[1]);
    operand[1].re  = clamp24(operand_sum[2]);
    operand[1].im  = clamp24(operand_sum[3]);
    for (int part = 0; part < 4; part++) begin
      operand_sat[part] = clamped24(operand_sum[part]);
    end
  end

  (* keep *)logic [STEP_COUNT_W-1:0] operand_count_r;
  (* keep *)logic                    operand_down_r;

  always_ff @(posedge i_clk) begin
    operand_r <= operand;
    operand_sat_r <= operand_sat;
    operand_count_r <= i_operand_count;
    operand_down_r <= i_operand_down;
  end

  // ===========================================================================
  // Stage 5: step product while the sine and cosine are formed
  // ===========================================================================

  // T = s k (P0 + P1) per component, as a sum of the shifted terms of the
  // bits of k, so the stage holds one adder tree and no carry chain before
  // it. A step down takes -P as ~P + 1, so the sign joins the sum.
  localparam int STEP_OPERAND_W = OPERAND_W + STEP_COUNT_W + 2;

  function automatic logic signed [STEP_OPERAND_W-1:0] operand_step(
      input operand_t first, input operand_t second, input logic [STEP_COUNT_W-1:0] count,
      input logic down);
    logic signed [STEP_OPERAND_W-1:0] first_term;
    logic signed [STEP_OPERAND_W-1:0] second_term;
    logic signed [STEP_OPERAND_W-1:0] sum;
    first_term = STEP_OPERAND_W'(first) ^ {STEP_OPERAND_W{down}};
    second_term = STEP_OPERAND_W'(second) ^ {STEP_OPERAND_W{down}};
    sum = (STEP_OPERAND_W'(count) <<< 1) & {STEP_OPERAND_W{down}};
    for (int bit_index = 0; bit_index < STEP_COUNT_W; bit_index++) begin
      sum = sum + ((first_term <<< bit_index) & {STEP_OPERAND_W{count[bit_index]}})
          + ((second_term <<< bit_index) & {STEP_OPERAND_W{count[bit_index]}});
    end
    return sum;
  endfunction

  cplx_operand_t                      operand_q     [2];
  logic          [               3:0] operand_sat_q;
  logic          [               3:0] moment_sat_q;
  logic signed   [STEP_OPERAND_W-1:0] step_re_r;
  logic signed   [STEP_OPERAND_W-1:0] step_im_r;

  always_ff @(posedge i_clk) begin
    operand_q <= operand_r;
    operand_sat_q <= operand_sat_r;
    moment_sat_q <= moment_sat_r;
    step_re_r <= operand_step(operand_r[0].re, operand_r[1].re, operand_count_r, operand_down_r);
    step_im_r <= operand_step(operand_r[0].im, operand_r[1].im, operand_count_r, operand_down_r);
  end

  // ===========================================================================
  // Stage 6: step transform
  // ===========================================================================

  // P0' = clamp24(P0 + T) and P1' = clamp24(P1 - T). Every update that is
  // not a step has T = 0 and passes its operands unchanged.
  localparam logic signed [STEP_OPERAND_W:0] STEP_TOP = (1 <<< (OPERAND_W - 1)) - 1;
  localparam logic signed [STEP_OPERAND_W:0] STEP_BOTTOM = -(1 <<< (OPERAND_W - 1));

  function automatic operand_t clamp_step(input logic signed [STEP_OPERAND_W:0] value);
    if (value > STEP_TOP) begin
      return STEP_TOP[OPERAND_W-1:0];
    end else if (value < STEP_BOTTOM) begin
      return STEP_BOTTOM[OPERAND_W-1:0];
    end
    return value[OPERAND_W-1:0];
  endfunction

  function automatic logic clamped_step(input logic signed [STEP_OPERAND_W:0] value);
    return (value > STEP_TOP) || (value < STEP_BOTTOM);
  endfunction

  logic signed   [STEP_OPERAND_W:0] stepped_sum[4];
  cplx_operand_t                    stepped    [2];
  logic          [             3:0] step_sat;

  // Parts 0 and 1 are P0.re and P0.im, parts 2 and 3 P1.re and P1.im
  always_comb begin
    for (int term = 0; term < 2; term++) begin
      if (term == 0) begin
        stepped_sum[2*term]   = (STEP_OPERAND_W + 1)'(operand_q[term].re) + (STEP_OPERAND_W + 1)'(step_re_r);
        stepped_sum[2*term+1] = (STEP_OPERAND_W + 1)'(operand_q[term].im) + (STEP_OPERAND_W + 1)'(step_im_r);
      end else begin
        stepped_sum[2*term]   = (STEP_OPERAND_W + 1)'(operand_q[term].re) - (STEP_OPERAND_W + 1)'(step_re_r);
        stepped_sum[2*term+1] = (STEP_OPERAND_W + 1)'(operand_q[term].im) - (STEP_OPERAND_W + 1)'(step_im_r);
      end
      stepped[term].re = clamp_step(stepped_sum[2*term]);
      stepped[term].im = clamp_step(stepped_sum[2*term+1]);
    end
    for (int part = 0; part < 4; part++) begin
      step_sat[part] = clamped_step(stepped_sum[part]);
    end
  end

  assign o_base_w0.re = stepped[0].re;
  assign o_base_w0.im = stepped[0].im;
  assign o_base_w1.re = stepped[1].re;
  assign o_base_w1.im = stepped[1].im;

  // ===========================================================================
  // Stage 6: operand and sine copies
  // ===========================================================================

  // P.e^(-j theta): re = P.re cos + P.im sin, im = P.im cos - P.re sin.
  // Each pair of products reads copies of its own of the operands, sine and
  // cosine. They are kept, because synthesis would otherwise join the equal
  // registers and bring back the long nets.
  operand_t        rot_first  [2][2];
  operand_t        rot_second [2][2];
  rot_pair_t       pair       [2][2];
  logic      [3:0] copy_sat_r;

  always_comb begin
    for (int term = 0; term < 2; term++) begin
      rot_first[term][0]  = stepped[term].re;
      rot_second[term][0] = stepped[term].im;
      rot_first[term][1]  = stepped[term].im;
      rot_second[term][1] = stepped[term].re;
    end
  end

  for (genvar term = 0; term < 2; term++) begin : g_term
    for (genvar part = 0; part < 2; part++) begin : g_part
      (* keep *) rot_pair_t pair_r;

      always_ff @(posedge i_clk) begin
        pair_r.first  <= rot_first[term][part];
        pair_r.second <= rot_second[term][part];
        pair_r.cos    <= i_cos;
        pair_r.sin    <= i_sin;
      end

      assign pair[term][part] = pair_r;
    end
  end

  logic [3:0] copy_moment_sat_r;

  always_ff @(posedge i_clk) begin
    copy_sat_r <= operand_sat_q | step_sat;
    copy_moment_sat_r <= moment_sat_q;
  end

  // ===========================================================================
  // Stage 7: rotation products in halves of the operand and the sine
  // ===========================================================================

  // Each product of two halves has its own register, which keeps it at 25
  // bits
  localparam int TRIG_SPLIT_W = 11;
  localparam int PIECE_W = SPLIT_W + TRIG_SPLIT_W + 2;

  function automatic logic signed [PIECE_W-1:0] operand_half(input operand_t value,
                                                             input logic high);
    if (high) begin
      return PIECE_W'($signed(value[OPERAND_W-1:SPLIT_W]));
    end
    return PIECE_W'($signed({1'b0, value[SPLIT_W-1:0]}));
  endfunction

  function automatic logic signed [PIECE_W-1:0] trig_half(input logic signed [SINE_W-1:0] value,
                                                          input logic high);
    if (high) begin
      return PIECE_W'($signed(value[SINE_W-1:TRIG_SPLIT_W]));
    end
    return PIECE_W'($signed({1'b0, value[TRIG_SPLIT_W-1:0]}));
  endfunction

  // Indexes: term, part, cosine or sine product, operand half, sine half
  logic signed [PIECE_W-1:0] piece_r          [2][2][2][2][2];
  logic        [        3:0] rot_sat_r;
  logic        [        3:0] rot_moment_sat_r;

  always_ff @(posedge i_clk) begin
    for (int term = 0; term < 2; term++) begin
      for (int part = 0; part < 2; part++) begin
        for (int half = 0; half < 2; half++) begin
          for (int trig = 0; trig < 2; trig++) begin
            piece_r[term][part][0][half][trig] <= operand_half(
                pair[term][part].first, half[0]
            ) * trig_half(
                pair[term][part].cos, trig[0]
            );
            piece_r[term][part][1][half][trig] <= operand_half(
                pair[term][part].second, half[0]
            ) * trig_half(
                pair[term][part].sin, trig[0]
            );
          end
        end
      end
    end
    rot_sat_r <= copy_sat_r;
    rot_moment_sat_r <= copy_moment_sat_r;
  end

  // ===========================================================================
  // Stage 8: rounded rotation and result clamp
  // ===========================================================================

  // The clamp18 of the result is taken here, behind the rounding, so the
  // inverse step transform of stage 9 starts from a register
  localparam int ROT_FULL_W = OPERAND_W + SINE_W + 2;

  logic signed [ROT_FULL_W-1:0] rot_full             [2] [2];
  logic signed [ROT_FULL_W-1:0] cos_piece;
  logic signed [ROT_FULL_W-1:0] sin_piece;
  logic signed [ ROTATED_W-1:0] rotated              [2] [2];
  coef_t                        result               [2];
  logic        [           3:0] result_sat;
  coef_t                        result_r             [2];
  logic        [           3:0] forward_sat_r;
  logic        [           3:0] rotated_moment_sat_r;

  always_comb begin
    for (int term = 0; term < 2; term++) begin
      for (int part = 0; part < 2; part++) begin
        rot_full[term][part] = ROT_FULL_W'(1 <<< (ROT_SHIFT - 1));
        for (int half = 0; half < 2; half++) begin
          for (int trig = 0; trig < 2; trig++) begin
            cos_piece = ROT_FULL_W'(piece_r[term][part][0][half][trig])
                <<< (half * SPLIT_W + trig * TRIG_SPLIT_W);
            sin_piece = ROT_FULL_W'(piece_r[term][part][1][half][trig])
                <<< (half * SPLIT_W + trig * TRIG_SPLIT_W);
            if (part == 0) begin
              rot_full[term][part] = rot_full[term][part] + cos_piece + sin_piece;
            end else begin
              rot_full[term][part] = rot_full[term][part] + cos_piece - sin_piece;
            end
          end
        end
        rotated[term][part] = ROTATED_W'(rot_full[term][part] >>> ROT_SHIFT);
      end
      result[term].re = clamp18(rotated[term][0]);
      result[term].im = clamp18(rotated[term][1]);
      result_sat[2*term] = clamped18(rotated[term][0]);
      result_sat[2*term+1] = clamped18(rotated[term][1]);
    end
  end

  // A component clamped in several places of the forward path counts once
  always_ff @(posedge i_clk) begin
    result_r <= result;
    forward_sat_r <= rot_sat_r | result_sat;
    rotated_moment_sat_r <= rot_moment_sat_r;
  end

  // ===========================================================================
  // Stage 9: inverse step transform and saturation count
  // ===========================================================================

  // W0 - sigma k S and W1 + sigma k S per component, with S = W0 + W1 summed
  // while the count is selected. Each is one sum of its own result and the
  // terms of S shifted by the bits of k. A subtracted term enters as the
  // inverted S plus one, with the ones summed into the constant k, so no
  // negation or adder of the direction follows the sum.
  localparam int INVERSE_SUM_W = COEF_W + 1;
  localparam int INVERSE_W = ROTATED_W;

  function automatic logic signed [INVERSE_W-1:0] inverse_step(
      input logic signed [COEF_W-1:0] own, input logic signed [INVERSE_SUM_W-1:0] sum,
      input logic [STEP_COUNT_W-1:0] add_count, input logic [STEP_COUNT_W-1:0] subtract_count);
    logic signed [INVERSE_W-1:0] term;
    logic signed [INVERSE_W-1:0] total;
    total = INVERSE_W'(own) + INVERSE_W'(subtract_count);
    for (int bit_index = 0; bit_index < STEP_COUNT_W; bit_index++) begin
      term = (INVERSE_W'(sum) & {INVERSE_W{add_count[bit_index]}})
          | (~INVERSE_W'(sum) & {INVERSE_W{subtract_count[bit_index]}});
      total = total + (term <<< bit_index);
    end
    return total;
  endfunction

  // Each copy of the select picks the counts of the tap with one AND-OR
  logic [STEP_COUNT_W-1:0] up_count  [INVERT_COPIES];
  logic [STEP_COUNT_W-1:0] down_count[INVERT_COPIES];

  always_comb begin
    for (int copy = 0; copy < INVERT_COPIES; copy++) begin
      up_count[copy]   = '0;
      down_count[copy] = '0;
      for (int tap = 0; tap < LANE_TAPS; tap++) begin
        up_count[copy] = up_count[copy]
            | (i_invert_up_count[tap] & {STEP_COUNT_W{i_invert_select[copy][tap]}});
        down_count[copy] = down_count[copy]
            | (i_invert_down_count[tap] & {STEP_COUNT_W{i_invert_select[copy][tap]}});
      end
    end
  end

  // W0 subtracts the terms of a step up and W1 those of a step down. The
  // components take the copies of the select in turn.
  logic signed [       COEF_W-1:0] result_part     [2] [2];
  logic signed [INVERSE_SUM_W-1:0] inverse_sum     [2];
  logic signed [    INVERSE_W-1:0] inverse_full    [2] [2];
  coef_t                           inverse         [2];
  logic        [              3:0] inverse_clamped;
  coef_t                           w0_r;
  coef_t                           w1_r;
  logic        [              3:0] saturations_r;

  always_comb begin
    for (int term = 0; term < 2; term++) begin
      result_part[term][0] = result_r[term].re;
      result_part[term][1] = result_r[term].im;
    end
    for (int part = 0; part < 2; part++) begin
      inverse_sum[part] = INVERSE_SUM_W'(result_part[0][part])
          + INVERSE_SUM_W'(result_part[1][part]);
      inverse_full[0][part] = inverse_step(
        result_part[0][part],
        inverse_sum[part],
        down_count[part%INVERT_COPIES],
        up_count[part%INVERT_COPIES]
      );
      inverse_full[1][part] = inverse_step(
        result_part[1][part],
        inverse_sum[part],
        up_count[(2+part)%INVERT_COPIES],
        down_count[(2+part)%INVERT_COPIES]
      );
    end
    for (int term = 0; term < 2; term++) begin
      inverse[term].re = clamp18(inverse_full[term][0]);
      inverse[term].im = clamp18(inverse_full[term][1]);
      inverse_clamped[2*term] = i_invert && clamped18(inverse_full[term][0]);
      inverse_clamped[2*term+1] = i_invert && clamped18(inverse_full[term][1]);
    end
  end

  // The clamps of the inverse come last. The count is therefore formed
  // beforehand for every pattern of them, with those in components that the
  // forward path clamped already left out, and their pattern selects it.
  localparam int CLAMP_PATTERNS = 16;

  logic [3:0] early_count;
  logic [3:0] count_option[CLAMP_PATTERNS];

  assign early_count = 4'(forward_sat_r[0]) + 4'(forward_sat_r[1]) + 4'(forward_sat_r[2])
      + 4'(forward_sat_r[3]) + 4'(rotated_moment_sat_r[0]) + 4'(rotated_moment_sat_r[1])
      + 4'(rotated_moment_sat_r[2]) + 4'(rotated_moment_sat_r[3]);

  always_comb begin
    for (int pattern = 0; pattern < CLAMP_PATTERNS; pattern++) begin
      count_option[pattern] = early_count;
      for (int part = 0; part < 4; part++) begin
        count_option[pattern] = count_option[pattern] + 4'(pattern[part] && !forward_sat_r[part]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    w0_r <= i_invert ? inverse[0] : result_r[0];
    w1_r <= i_invert ? inverse[1] : result_r[1];
    saturations_r <= count_option[inverse_clamped];
  end

  assign o_w0 = w0_r;
  assign o_w1 = w1_r;
  assign o_saturations = saturations_r;

endmodule
