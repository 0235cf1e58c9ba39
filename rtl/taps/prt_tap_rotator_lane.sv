// =============================================================================
// prt_tap_rotator_lane.sv : phase, sine and cosine of one rotation lane
// =============================================================================

module prt_tap_rotator_lane
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int CHANNELS = channels(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_kill,

    // Time origin of the set in half samples
    input logic                       i_signed,
    input logic signed [ORIGIN_W-1:0] i_origin,

    // Base values of the lane's taps, zero for an invalid slot, with each
    // tap's moment offset 2d + r and top moment time 2^19 - 1 - r
    input logic       [LANE_TAPS-1:0][TAP_DELAY_W-1:0] i_delay,
    input logic       [LANE_TAPS-1:0][   ORIGIN_W-1:0] i_moment_offset,
    input logic       [LANE_TAPS-1:0][   ORIGIN_W-1:0] i_moment_top,
    input logic       [LANE_TAPS-1:0][     BETA_W-1:0] i_beta,
    input base_coef_t [LANE_TAPS-1:0][   CHANNELS-1:0] i_w0,
    input base_coef_t [LANE_TAPS-1:0][   CHANNELS-1:0] i_w1,
    input moment_t    [LANE_TAPS-1:0][   CHANNELS-1:0] i_c,
    input moment_t    [LANE_TAPS-1:0][   CHANNELS-1:0] i_b0,
    input moment_t    [LANE_TAPS-1:0][   CHANNELS-1:0] i_b1,

    // Issue of one tap update, with the count and direction of a step
    input logic                           i_issue,
    input logic        [  LANE_TAP_W-1:0] i_tap,
    input logic signed [   SEGMENT_W-1:0] i_segment,
    input logic                           i_step,
    input logic        [STEP_COUNT_W-1:0] i_step_count,
    input logic                           i_step_down,

    // The issued update follows the tap's step update of the latest instant,
    // and the taps of a held instant take such results through the inverse
    // step transform
    input logic                                   i_rebased,
    input logic [LANE_TAPS-1:0]                   i_invert_taps,
    input logic [LANE_TAPS-1:0][STEP_COUNT_W-1:0] i_invert_count,
    input logic [LANE_TAPS-1:0]                   i_invert_down,

    // Local time of the update issued one clock before, and the new base
    // values of a step update, B0 and B1 five clocks and W0 and W1 six
    // clocks after its issue
    output logic signed [ORIGIN_W-1:0] o_local_time,
    output moment_t     [CHANNELS-1:0] o_base_b0,
    output moment_t     [CHANNELS-1:0] o_base_b1,
    output base_coef_t  [CHANNELS-1:0] o_base_w0,
    output base_coef_t  [CHANNELS-1:0] o_base_w1,

    // Result, ROT_DEPTH clocks after the issue
    output logic                        o_write,
    output logic                        o_pending,
    output logic  [LANE_TAP_W-1:0]      o_tap,
    output coef_t [  CHANNELS-1:0]      o_w0,
    output coef_t [  CHANNELS-1:0]      o_w1,
    output logic  [  CHANNELS-1:0][3:0] o_saturations
);

  // A CW set takes a signed local time up to 8 (65,535 + 511) + 15 in W,
  // one bit wider than the pulsed range, so the local time, the moment time
  // and the time factor each carry a sign and one more bit
  localparam int SAMPLE_SHIFT = (BUILD == BUILD_W) ? 3 : 1;
  localparam int TIME_W = SEGMENT_W + SAMPLE_SHIFT + 2;
  localparam int LOCAL_MAX = (1 << LOCAL_W) - 1;
  localparam int SIGNED_LOCAL_W = LOCAL_W + 2;
  localparam int MOMENT_TIME_W = LOCAL_W + 2;
  localparam int TIME_FACTOR_W = MPI_W + 1;

  // round(pi 2^16) and round(2 pi 2^16)
  localparam int PI_FACTOR = 205_887;
  localparam int TWO_PI_FACTOR = 411_775;

  localparam int MOMENT_BYPASS_STAGE = LANE_TAPS + 1;

  localparam int PHASE_SPLIT = 10;
  localparam int BETA_SPLIT = 14;
  localparam int QUARTER_W = 9;
  localparam int TABLE_W = 21;
  localparam int E_SPLIT = 13;
  localparam int TABLE_SPLIT = 11;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================

  logic [  ROT_DEPTH:1]                   valid_q;
  logic [  ROT_DEPTH:1]                   step_q;
  logic [  ROT_DEPTH:1][  LANE_TAP_W-1:0] tap_q;
  logic [          4:1][STEP_COUNT_W-1:0] count_q;
  logic [          4:1]                   down_q;
  logic [ROT_DEPTH-1:1]                   rebased_q;
  logic                                   invert;
  logic                                   invert_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_q   <= '0;
      step_q    <= '0;
      rebased_q <= '0;
      invert_r  <= 1'b0;
    end else if (i_kill) begin
      valid_q   <= '0;
      step_q    <= '0;
      rebased_q <= '0;
      invert_r  <= 1'b0;
    end else begin
      valid_q   <= {valid_q[ROT_DEPTH-1:1], i_issue};
      step_q    <= {step_q[ROT_DEPTH-1:1], i_issue && i_step};
      rebased_q <= {rebased_q[ROT_DEPTH-2:1], i_issue && i_rebased};
      invert_r  <= invert;
    end
  end

  // The hold is known by the clock before the step update's write at the
  // latest, which is the clamp stage
  assign invert = rebased_q[ROT_DEPTH-1] && i_invert_taps[tap_q[ROT_DEPTH-1]];

  // Every update that is not a step carries a count of zero, which leaves
  // its operands and moments unchanged
  always_ff @(posedge i_clk) begin
    tap_q   <= {tap_q[ROT_DEPTH-1:1], i_tap};
    count_q <= {count_q[3:1], (i_issue && i_step) ? i_step_count : '0};
    down_q  <= {down_q[3:1], i_step_down};
  end

  // ===========================================================================
  // Stage 0: local time at the segment middle
  // ===========================================================================

  // Both sums are kept whole and selected only where they lie within range
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [        TIME_W-1:0] local_time;
  logic signed [        TIME_W-1:0] moment_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [SIGNED_LOCAL_W-1:0] m2;
  logic signed [SIGNED_LOCAL_W-1:0] m2_r;
  logic signed [ MOMENT_TIME_W-1:0] moment_time;
  logic signed [ MOMENT_TIME_W-1:0] moment_time_r;

  assign local_time = (TIME_W'(i_segment) <<< SAMPLE_SHIFT) + TIME_W'(i_origin) - $signed(
      TIME_W'(i_delay[i_tap]) << 1
  );

  // The moment time t2 = m2 - r is summed beside the local time with the
  // tap's moment offset 2d + r and selected by the clamp of m2, so no
  // subtraction follows the clamp
  assign moment_sum = (TIME_W'(i_segment) <<< SAMPLE_SHIFT) + TIME_W'(i_origin) - TIME_W'($signed(
      i_moment_offset[i_tap]
  ));

  // Base values are selected a clock ahead of their products. The input
  // registers load only with an update, so the lane holds still between
  // updates.
  logic       [  BETA_W-1:0] beta_r;
  moment_t    [CHANNELS-1:0] c_r;
  moment_t    [CHANNELS-1:0] b0_r;
  moment_t    [CHANNELS-1:0] b1_r;
  base_coef_t [CHANNELS-1:0] w0_r;
  base_coef_t [CHANNELS-1:0] w1_r;

  // The moments of a step update are written to the base registers one
  // clock after the next update of the tap reads them, so that update takes
  // them from the channels
  logic                      rebase_moments;

  assign rebase_moments = step_q[MOMENT_BYPASS_STAGE] && (tap_q[MOMENT_BYPASS_STAGE] == tap_q[1]);

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      beta_r <= i_beta[i_tap];
      c_r    <= i_c[i_tap];
    end
    if (valid_q[1] && rebase_moments) begin
      b0_r <= o_base_b0;
      b1_r <= o_base_b1;
    end else if (valid_q[1]) begin
      b0_r <= i_b0[tap_q[1]];
      b1_r <= i_b1[tap_q[1]];
    end
    if (valid_q[3]) begin
      w0_r <= i_w0[tap_q[3]];
      w1_r <= i_w1[tap_q[3]];
    end
  end

  // Clamps of a pulsed set
  always_comb begin
    if (i_signed) begin
      m2 = SIGNED_LOCAL_W'(local_time);
    end else if (local_time < 0) begin
      m2 = '0;
    end else if (local_time > TIME_W'(LOCAL_MAX)) begin
      m2 = SIGNED_LOCAL_W'(LOCAL_MAX);
    end else begin
      m2 = SIGNED_LOCAL_W'(local_time);
    end
  end

  // A pulsed m2 clamps to 0 only before the tap's first step, where r = 0
  always_comb begin
    if (i_signed) begin
      moment_time = MOMENT_TIME_W'(moment_sum);
    end else if (local_time[TIME_W-1]) begin
      moment_time = '0;
    end else if (local_time > TIME_W'(LOCAL_MAX)) begin
      moment_time = $signed(i_moment_top[i_tap]);
    end else begin
      moment_time = MOMENT_TIME_W'(moment_sum);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      m2_r <= m2;
      moment_time_r <= moment_time;
    end
  end

  assign o_local_time = m2_r;

  // Each channel reads copies of its own of the moment time and the time
  // factor. They are kept, because synthesis would otherwise join the equal
  // registers and bring back the long nets.
  logic [CHANNELS-1:0][MOMENT_TIME_W-1:0] channel_time;
  logic [CHANNELS-1:0][TIME_FACTOR_W-1:0] channel_mpi;

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_time_copy
    (* keep *) logic [MOMENT_TIME_W-1:0] time_copy_r;

    always_ff @(posedge i_clk) begin
      if (i_issue) begin
        time_copy_r <= moment_time;
      end
    end

    assign channel_time[ch] = time_copy_r;
  end

  // ===========================================================================
  // Stage 1: phase parts and time factor
  // ===========================================================================

  // beta and m2 are both split in two, so no product here is wider than 25
  // bits. Synthesis built a whole product as one carry chain of nearly a
  // clock, which missed when the tap bank was timed as a whole.
  localparam int PHASE_PART_W = BETA_SPLIT + PHASE_SPLIT + 1;
  localparam int MPI_FULL_W = SIGNED_LOCAL_W + 19;

  logic signed [PHASE_PART_W-1:0] beta_half   [2];
  logic signed [PHASE_PART_W-1:0] m2_half     [2];
  logic signed [PHASE_PART_W-1:0] phase_part_r[2] [2];
  logic signed [  MPI_FULL_W-1:0] mpi_full;

  assign beta_half[0] = PHASE_PART_W'($signed({1'b0, beta_r[BETA_SPLIT-1:0]}));
  assign beta_half[1] = PHASE_PART_W'($signed(beta_r[BETA_W-1:BETA_SPLIT]));
  assign m2_half[0] = PHASE_PART_W'($signed({1'b0, m2_r[PHASE_SPLIT-1:0]}));
  assign m2_half[1] = PHASE_PART_W'($signed(m2_r[SIGNED_LOCAL_W-1:PHASE_SPLIT]));
  assign mpi_full = MPI_FULL_W'(moment_time_r) * MPI_FULL_W'(PI_FACTOR) + MPI_FULL_W'(1 << 11);

  always_ff @(posedge i_clk) begin
    for (int beta = 0; beta < 2; beta++) begin
      for (int time_half = 0; time_half < 2; time_half++) begin
        phase_part_r[beta][time_half] <= beta_half[beta] * m2_half[time_half];
      end
    end
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_mpi_copy
    (* keep *) logic [TIME_FACTOR_W-1:0] mpi_r;

    always_ff @(posedge i_clk) begin
      mpi_r <= TIME_FACTOR_W'(mpi_full >>> 12);
    end

    assign channel_mpi[ch] = mpi_r;
  end

  // ===========================================================================
  // Stage 2: phase, offset by half a table step
  // ===========================================================================

  // theta + 2^13 = (beta m2 + 2^10 + 2^24) >> 11, kept modulo one turn
  localparam int PHASE_SUM_W = THETA_W + 11;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [PHASE_SUM_W-1:0] phase_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    THETA_W-1:0] theta_r;

  always_comb begin
    phase_sum = PHASE_SUM_W'((1 << 10) + (1 << 24));
    for (int beta = 0; beta < 2; beta++) begin
      for (int time_half = 0; time_half < 2; time_half++) begin
        phase_sum = phase_sum + (PHASE_SUM_W'(phase_part_r[beta][time_half])
            << (beta * BETA_SPLIT + time_half * PHASE_SPLIT));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    theta_r <= phase_sum[PHASE_SUM_W-1:11];
  end

  // ===========================================================================
  // Stage 3: table lookup and angle step
  // ===========================================================================

  logic        [             1:0] quadrant;
  logic        [   QUARTER_W-2:0] offset;
  logic        [   QUARTER_W-1:0] sine_index;
  logic        [   QUARTER_W-1:0] cosine_index;
  logic        [     TABLE_W-1:0] sine_value;
  logic        [     TABLE_W-1:0] cosine_value;
  logic signed [ SINE_FRAC_W-1:0] delta;
  logic signed [            33:0] step_full;
  logic signed [      SINE_W-1:0] table_sin_r;
  logic signed [      SINE_W-1:0] table_cos_r;
  logic signed [ANGLE_STEP_W-1:0] step_r;

  assign quadrant = theta_r[THETA_W-1-:2];
  assign offset = theta_r[THETA_W-3-:QUARTER_W-1];
  assign sine_index = quadrant[0] ? QUARTER_W'(256) - QUARTER_W'(offset) : QUARTER_W'(offset);
  assign cosine_index = quadrant[0] ? QUARTER_W'(offset) : QUARTER_W'(256) - QUARTER_W'(offset);
  assign delta = {~theta_r[SINE_FRAC_W-1], theta_r[SINE_FRAC_W-2:0]};
  assign step_full = 34'(delta) * 34'(TWO_PI_FACTOR) + 34'(1 << 7);

  prt_tap_sine_rom u_sine (
      .i_index(sine_index),
      .o_value(sine_value)
  );

  prt_tap_sine_rom u_cosine (
      .i_index(cosine_index),
      .o_value(cosine_value)
  );

  always_ff @(posedge i_clk) begin
    table_sin_r <= quadrant[1] ? -SINE_W'(sine_value) : SINE_W'(sine_value);
    table_cos_r <= (quadrant[1] ^ quadrant[0]) ? -SINE_W'(cosine_value) : SINE_W'(cosine_value);
    step_r <= ANGLE_STEP_W'(step_full >>> 8);
  end

  // ===========================================================================
  // Stage 4: first-order correction products
  // ===========================================================================

  // The table values and the step are split in two, which keeps every
  // product at 25 bits
  localparam int CORR_PART_W = TABLE_SPLIT + E_SPLIT + 1;

  logic signed [CORR_PART_W-1:0] step_half   [2];
  logic signed [CORR_PART_W-1:0] sin_half    [2];
  logic signed [CORR_PART_W-1:0] cos_half    [2];
  logic signed [CORR_PART_W-1:0] sin_step_r  [2] [2];
  logic signed [CORR_PART_W-1:0] cos_step_r  [2] [2];
  logic signed [     SINE_W-1:0] table_sin_q;
  logic signed [     SINE_W-1:0] table_cos_q;

  assign step_half[0] = CORR_PART_W'($signed({1'b0, step_r[E_SPLIT-1:0]}));
  assign step_half[1] = CORR_PART_W'($signed(step_r[ANGLE_STEP_W-1:E_SPLIT]));
  assign sin_half[0]  = CORR_PART_W'($signed({1'b0, table_sin_r[TABLE_SPLIT-1:0]}));
  assign sin_half[1]  = CORR_PART_W'($signed(table_sin_r[SINE_W-1:TABLE_SPLIT]));
  assign cos_half[0]  = CORR_PART_W'($signed({1'b0, table_cos_r[TABLE_SPLIT-1:0]}));
  assign cos_half[1]  = CORR_PART_W'($signed(table_cos_r[SINE_W-1:TABLE_SPLIT]));

  always_ff @(posedge i_clk) begin
    for (int table_half = 0; table_half < 2; table_half++) begin
      for (int step = 0; step < 2; step++) begin
        sin_step_r[table_half][step] <= sin_half[table_half] * step_half[step];
        cos_step_r[table_half][step] <= cos_half[table_half] * step_half[step];
      end
    end
    table_sin_q <= table_sin_r;
    table_cos_q <= table_cos_r;
  end

  // ===========================================================================
  // Stage 5: sine and cosine
  // ===========================================================================

  // cos = CT - ((ST e + 2^31) >> 32) is taken as one floor of
  // (CT 2^32 - ST e + 2^31 - 1) >> 32, which saves a carry chain
  localparam int TRIG_SUM_W = SINE_W + 32 + 2;

  logic signed [TRIG_SUM_W-1:0] cos_sum;
  logic signed [TRIG_SUM_W-1:0] sin_sum;
  logic signed [    SINE_W-1:0] cos_r;
  logic signed [    SINE_W-1:0] sin_r;

  always_comb begin
    cos_sum = (TRIG_SUM_W'(table_cos_q) <<< 32) + TRIG_SUM_W'((64'd1 << 31) - 64'd1);
    sin_sum = (TRIG_SUM_W'(table_sin_q) <<< 32) + TRIG_SUM_W'(64'd1 << 31);
    for (int table_half = 0; table_half < 2; table_half++) begin
      for (int step = 0; step < 2; step++) begin
        cos_sum = cos_sum - (TRIG_SUM_W'(sin_step_r[table_half][step])
            <<< (table_half * TABLE_SPLIT + step * E_SPLIT));
        sin_sum = sin_sum + (TRIG_SUM_W'(cos_step_r[table_half][step])
            <<< (table_half * TABLE_SPLIT + step * E_SPLIT));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cos_r <= SINE_W'(cos_sum >>> 32);
    sin_r <= SINE_W'(sin_sum >>> 32);
  end

  // ===========================================================================
  // Invert tap select
  // ===========================================================================

  // The tap of the clamp stage is decoded one stage early into one-hot
  // copies for each channel, so the channels pick the count and direction of
  // the held tap with an AND-OR instead of a multiplexer on the tap index.
  // The copies are kept, because synthesis would otherwise join the equal
  // registers and bring back the long nets.
  logic [ CHANNELS-1:0][INVERT_COPIES-1:0][LANE_TAPS-1:0] channel_select;
  logic [LANE_TAPS-1:0][ STEP_COUNT_W-1:0]                invert_up_count;
  logic [LANE_TAPS-1:0][ STEP_COUNT_W-1:0]                invert_down_count;

  // The count of each tap is split by direction before the select, so the
  // direction drives a few gates of the lane rather than every copy
  always_comb begin
    for (int tap = 0; tap < LANE_TAPS; tap++) begin
      invert_up_count[tap]   = i_invert_count[tap] & {STEP_COUNT_W{!i_invert_down[tap]}};
      invert_down_count[tap] = i_invert_count[tap] & {STEP_COUNT_W{i_invert_down[tap]}};
    end
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_select_channel
    for (genvar copy = 0; copy < INVERT_COPIES; copy++) begin : g_select_copy
      (* keep *) logic [LANE_TAPS-1:0] select_r;

      always_ff @(posedge i_clk) begin
        select_r <= LANE_TAPS'(1) << tap_q[ROT_DEPTH-2];
      end

      assign channel_select[ch][copy] = select_r;
    end
  end

  // ===========================================================================
  // Channels
  // ===========================================================================

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_channel
    prt_tap_rotator_channel #(
        .MOMENT_TIME_W(MOMENT_TIME_W),
        .TIME_FACTOR_W(TIME_FACTOR_W)
    ) u_channel (
        .i_clk              (i_clk),
        .i_time             (channel_time[ch]),
        .i_c                (c_r[ch]),
        .i_mpi              (channel_mpi[ch]),
        .i_b0               (b0_r[ch]),
        .i_b1               (b1_r[ch]),
        .i_moment_step      (step_q[2]),
        .i_moment_count     (count_q[2]),
        .i_moment_down      (down_q[2]),
        .i_operand_count    (count_q[4]),
        .i_operand_down     (down_q[4]),
        .i_w0               (w0_r[ch]),
        .i_w1               (w1_r[ch]),
        .i_cos              (cos_r),
        .i_sin              (sin_r),
        .i_invert           (invert),
        .i_invert_select    (channel_select[ch]),
        .i_invert_up_count  (invert_up_count),
        .i_invert_down_count(invert_down_count),
        .o_base_b0          (o_base_b0[ch]),
        .o_base_b1          (o_base_b1[ch]),
        .o_base_w0          (o_base_w0[ch]),
        .o_base_w1          (o_base_w1[ch]),
        .o_w0               (o_w0[ch]),
        .o_w1               (o_w1[ch]),
        .o_saturations      (o_saturations[ch])
    );
  end

  assign o_write   = valid_q[ROT_DEPTH];
  assign o_pending = step_q[ROT_DEPTH] && !invert_r;
  assign o_tap     = tap_q[ROT_DEPTH];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (ROT_DEPTH == 10)
    else $fatal(1, "lane stages do not match ROT_DEPTH");
  end

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |-> !$isunknown(
      {o_w0, o_w1, o_saturations}
  ));

  // A signed local time and its moment time never wrap
  localparam logic signed [TIME_W-1:0] SIGNED_TOP = TIME_W'((1 << (SIGNED_LOCAL_W - 1)) - 1);
  localparam logic signed [TIME_W-1:0] SIGNED_BOTTOM = -TIME_W'(1 << (SIGNED_LOCAL_W - 1));

  a_signed_time_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_issue && i_signed |-> (local_time <= SIGNED_TOP) && (local_time >= SIGNED_BOTTOM)
        && (moment_sum <= SIGNED_TOP) && (moment_sum >= SIGNED_BOTTOM)
  );

  // Before its first step a tap has r = 0, so its moment offset is 2d
  a_clamp_origin :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_issue && !i_signed && local_time[TIME_W-1]
        |-> i_moment_offset[i_tap] == ORIGIN_W'({i_delay[i_tap], 1'b0})
  );

  // Every copy of the invert select is the decode of the clamp stage's tap
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_select_check
    for (genvar copy = 0; copy < INVERT_COPIES; copy++) begin : g_copy
      a_invert_select :
      assert property (
        @(posedge i_clk) disable iff (!i_rst_n)
        valid_q[ROT_DEPTH-1] |-> channel_select[ch][copy] == (LANE_TAPS'(1) << tap_q[ROT_DEPTH-1])
      );
    end
  end

  // At a zero phase the table gives the cosine 2^20 and the sine 0 exactly
  a_zero_phase :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_q[3] && (theta_r == THETA_W'(1 << 13)) |-> ##3 (cos_r == SINE_W'(1 << 20)) && (sin_r == '0)
  );
`endif

endmodule
