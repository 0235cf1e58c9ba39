// =============================================================================
// prt_tap_rotator.sv : coefficient rotator of one window copy
// =============================================================================

module prt_tap_rotator
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int CHANNELS = channels(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Matching decision, and whether it switches a CW update
    input logic                            i_load,
    input logic                            i_cw,
    input logic signed [TRIG_OFFSET_W-1:0] i_offset,
    input logic                            i_found,
    input logic        [        CPI_W-1:0] i_cpi,
    input logic        [       GATE_W-1:0] i_gate_width,
    input logic        [      EARLY_W-1:0] i_early,
    input slot_t       [    COPY_TAPS-1:0] i_slot,

    // The group of a CW run's gate close reaches the tap bank
    input logic i_close,

    // Lead start of the CW update that replaces the set, and the clock
    // before it
    input logic i_cancel,
    input logic i_cancel_soon,

    // Coefficient writes, to the pending register for a step update
    output logic  [COPY_TAPS-1:0]               o_write,
    output logic  [COPY_TAPS-1:0]               o_write_pending,
    output coef_t [COPY_TAPS-1:0][CHANNELS-1:0] o_w0,
    output coef_t [COPY_TAPS-1:0][CHANNELS-1:0] o_w1,

    // Step decisions of an instant
    output logic                                  o_step_valid,
    output logic [COPY_TAPS-1:0]                  o_step,
    output logic [COPY_TAPS-1:0]                  o_step_off,
    output logic [COPY_TAPS-1:0][TAP_DELAY_W-1:0] o_step_delay,

    // Saturations
    output logic            [ROT_SAT_W-1:0] o_saturations,
    output rotator_report_t                 o_report,
    output logic                            o_busy
);

  // ===========================================================================
  // Base values
  // ===========================================================================

  // An invalid slot is held as zero, which rotates to zero coefficients and
  // never saturates. Its delay is masked too, because the shadow's delay
  // register has no reset.
  logic       [COPY_TAPS-1:0][TAP_DELAY_W-1:0] base_delay_r;
  logic       [COPY_TAPS-1:0][     BETA_W-1:0] base_beta_r;
  base_coef_t [COPY_TAPS-1:0][   CHANNELS-1:0] base_w0_r;
  base_coef_t [COPY_TAPS-1:0][   CHANNELS-1:0] base_w1_r;
  moment_t    [COPY_TAPS-1:0][   CHANNELS-1:0] base_c_r;
  moment_t    [COPY_TAPS-1:0][   CHANNELS-1:0] base_b0_r;
  moment_t    [COPY_TAPS-1:0][   CHANNELS-1:0] base_b1_r;
  logic       [COPY_TAPS-1:0]                  take;

  always_comb begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      take[tap] = i_found && i_slot[tap].valid;
    end
  end

  logic [GATE_W-1:0] gate_width_r;

  // Time origin of the set
  // A CW set starts its local time at 2S.o + 4S - 1, so it can be negative,
  // and a pulsed set keeps o = 0. The origin is summed here at the load,
  // which leaves the lanes one adder fewer in the issue clock.
  localparam int SAMPLE_SHIFT = (BUILD == BUILD_W) ? 3 : 1;
  localparam int SEGMENT_MIDDLE = (BUILD == BUILD_W) ? 15 : 3;
  localparam int W_SCALE_SHIFT = 4;

  logic signed [TRIG_OFFSET_W-1:0] load_offset;
  logic signed [     ORIGIN_W-1:0] load_origin;
  logic signed [     ORIGIN_W-1:0] origin_r;
  logic                            cw_set_r;

  assign load_offset = i_cw ? i_offset : '0;
  assign load_origin = (ORIGIN_W'(load_offset) <<< SAMPLE_SHIFT) + ORIGIN_W'(SEGMENT_MIDDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_set_r <= 1'b0;
    end else if (i_load) begin
      cw_set_r <= i_cw;
    end
  end

  // A CW load lets the old set's last updates finish, and those read B0 and
  // B1 one clock and W0 and W1 three clocks after their issue, so these base
  // values of a CW set are taken from the shadow that much later
  localparam int PHASE_STAGE = 1;
  localparam int COEF_STAGE = 3;

  logic [ COEF_STAGE:1] cw_load_q;
  logic [COPY_TAPS-1:0] take_r;
  logic [COPY_TAPS-1:0] take_now;
  logic                 load_phase;
  logic                 load_coef;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_load_q <= '0;
    end else begin
      cw_load_q <= {cw_load_q[COEF_STAGE-1:1], i_load && i_cw};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      take_r <= take;
    end
  end

  assign take_now   = i_load ? take : take_r;
  assign load_phase = (i_load && !i_cw) || cw_load_q[PHASE_STAGE];
  assign load_coef  = (i_load && !i_cw) || cw_load_q[COEF_STAGE];

  // W0 and W1 of the slot in the operand unit
  function automatic base_coef_t load_coef_value(input coef_t value);
    base_coef_t result;
    result.re = OPERAND_W'(value.re) <<< W_SCALE_SHIFT;
    result.im = OPERAND_W'(value.im) <<< W_SCALE_SHIFT;
    return result;
  endfunction

  // ===========================================================================
  // Segment counter and round robin
  // ===========================================================================

  // The counter holds the segment start whose result is issued now, so it
  // reaches segment a ROT_DEPTH clocks before the write of a
  localparam int ISSUE_LEAD = ROT_LEAD - ROT_DEPTH;
  localparam int FIRST_SEGMENT = -(LANE_TAPS - 1);
  localparam int SEGMENT_WRAP = SEGMENT_LAST + 1;

  logic                         still;
  logic                         started_r;
  logic signed [ SEGMENT_W-1:0] segment_r;
  logic signed [ SEGMENT_W-1:0] segment;
  logic        [LANE_TAP_W-1:0] issue_tap;
  logic                         issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      segment_r <= '0;
    end else if (i_load) begin
      started_r <= 1'b1;
      segment_r <= SEGMENT_W'(1 - ISSUE_LEAD);
    end else if (segment_r == SEGMENT_W'(SEGMENT_WRAP + LANE_TAPS - 1)) begin
      segment_r <= SEGMENT_W'(SEGMENT_WRAP);
    end else begin
      segment_r <= segment_r + 1'b1;
    end
  end

  // Past group 65,535 every tap keeps the last segment of its phase
  assign segment = (segment_r >= SEGMENT_W'(SEGMENT_WRAP))
      ? SEGMENT_W'(SEGMENT_WRAP - LANE_TAPS) + SEGMENT_W'(segment_r[LANE_TAP_W-1:0])
      : segment_r;
  assign issue_tap = LANE_TAP_W'(-segment_r[LANE_TAP_W-1:0]);
  assign issue = started_r && (segment_r >= SEGMENT_W'(FIRST_SEGMENT))
      && (!still || (segment_r <= SEGMENT_W'(0)));

  // ===========================================================================
  // Step instants
  // ===========================================================================

  logic [ROT_LANES-1:0]                   step_issue;
  logic [ROT_LANES-1:0][  COPY_TAP_W-1:0] issue_copy_tap;
  logic [ROT_LANES-1:0][STEP_COUNT_W-1:0] issue_count;
  logic [ROT_LANES-1:0]                   issue_down;
  logic [ROT_LANES-1:0][ TAP_DELAY_W-1:0] issue_delay;
  logic [COPY_TAPS-1:0]                   counts;
  logic [COPY_TAPS-1:0]                   crossing;
  logic [MEMBERS_W-1:0]                   dropped;
  logic [MEMBERS_W-1:0]                   cut_dropped;
  logic                                   hold;
  logic                                   hold_soon;
  logic [COPY_TAPS-1:0][STEP_COUNT_W-1:0] tap_count;
  logic [COPY_TAPS-1:0]                   tap_down;

  always_comb begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      issue_copy_tap[lane] = COPY_TAP_W'(lane * LANE_TAPS) + COPY_TAP_W'(issue_tap);
    end
  end

  prt_tap_rotator_steps #(
      .BUILD(BUILD)
  ) u_steps (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (i_load),
      .i_cw         (i_cw),
      .i_offset     (load_offset),
      .i_gate_width (i_gate_width),
      .i_early      (i_early),
      .i_take       (take),
      .i_slot       (i_slot),
      .i_cancel     (i_cancel),
      .i_cancel_soon(i_cancel_soon),
      .i_delay      (base_delay_r),
      .i_issue      (issue),
      .i_issue_tap  (issue_copy_tap),
      .o_step_valid (o_step_valid),
      .o_step       (o_step),
      .o_step_off   (o_step_off),
      .o_step_delay (o_step_delay),
      .o_step_issue (step_issue),
      .o_issue_count(issue_count),
      .o_issue_down (issue_down),
      .o_issue_delay(issue_delay),
      .o_counts     (counts),
      .o_crossing   (crossing),
      .o_hold       (hold),
      .o_hold_soon  (hold_soon),
      .o_tap_count  (tap_count),
      .o_tap_down   (tap_down),
      .o_dropped    (dropped),
      .o_cut_dropped(cut_dropped)
  );

  // ===========================================================================
  // Step updates
  // ===========================================================================

  // In the step window every lane issues each of its taps once, and the
  // issue of a stepping tap is its step update. The new delay takes effect
  // at the end of the issue clock, the origin one clock later, the moment
  // offset two, B0 and B1 five and W0 and W1 six clocks later. The next
  // update of the tap reads the new moments from its lane and the rest from
  // the base registers. A load drops the re-base in flight.
  localparam int REBASE_LAST = 6;
  localparam int REBASE_ORIGIN = 1;
  localparam int REBASE_OFFSET = 2;
  localparam int REBASE_MOMENTS = 5;
  localparam int REBASE_COEFS = 6;

  logic [ROT_LANES-1:0][   REBASE_LAST:1]                 rebase_q;
  logic [ROT_LANES-1:0][   REBASE_LAST:1][COPY_TAP_W-1:0] rebase_tap_q;
  logic [ROT_LANES-1:0][STEP_COUNT_W-1:0]                 rebase_count_q;
  logic [ROT_LANES-1:0]                                   rebase_down_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebase_q <= '0;
    end else if (i_load) begin
      rebase_q <= '0;
    end else begin
      for (int lane = 0; lane < ROT_LANES; lane++) begin
        rebase_q[lane] <= {rebase_q[lane][REBASE_LAST-1:1], step_issue[lane]};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      rebase_tap_q[lane]   <= {rebase_tap_q[lane][REBASE_LAST-1:1], issue_copy_tap[lane]};
      rebase_count_q[lane] <= issue_count[lane];
      rebase_down_q[lane]  <= issue_down[lane];
    end
  end

  // Time origin of each tap and the words that the lanes take from it: the
  // moment offset 2d + r and the top moment time 2^19 - 1 - r
  localparam logic signed [ORIGIN_W-1:0] LOCAL_TOP = ORIGIN_W'((1 << LOCAL_W) - 1);

  logic signed [COPY_TAPS-1:0][ORIGIN_W-1:0] tap_origin_r;
  logic signed [COPY_TAPS-1:0][ORIGIN_W-1:0] moment_offset_r;
  logic signed [COPY_TAPS-1:0][ORIGIN_W-1:0] moment_top_r;
  logic signed [ROT_LANES-1:0][ORIGIN_W-1:0] lane_local_time;
  logic signed [ROT_LANES-1:0][ORIGIN_W-1:0] step_origin;

  always_comb begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      if (rebase_down_q[lane]) begin
        step_origin[lane] = lane_local_time[lane] + ORIGIN_W'({rebase_count_q[lane], 1'b0});
      end else begin
        step_origin[lane] = lane_local_time[lane] - ORIGIN_W'({rebase_count_q[lane], 1'b0});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        tap_origin_r[tap]    <= '0;
        moment_offset_r[tap] <= take[tap] ? ORIGIN_W'({i_slot[tap].delay, 1'b0}) : '0;
        moment_top_r[tap]    <= LOCAL_TOP;
      end
    end else begin
      for (int lane = 0; lane < ROT_LANES; lane++) begin
        if (rebase_q[lane][REBASE_ORIGIN]) begin
          tap_origin_r[rebase_tap_q[lane][REBASE_ORIGIN]] <= step_origin[lane];
        end
        if (rebase_q[lane][REBASE_OFFSET]) begin
          moment_offset_r[rebase_tap_q[lane][REBASE_OFFSET]] <=
              ORIGIN_W'({base_delay_r[rebase_tap_q[lane][REBASE_OFFSET]], 1'b0})
              + tap_origin_r[rebase_tap_q[lane][REBASE_OFFSET]];
          moment_top_r[rebase_tap_q[lane][REBASE_OFFSET]] <=
              LOCAL_TOP - tap_origin_r[rebase_tap_q[lane][REBASE_OFFSET]];
        end
      end
    end
  end

  // ===========================================================================
  // Counted segments
  // ===========================================================================

  // A segment counts while 2S.a + 4S - 1 - 2d < 2S.G, which for integers is
  // a < G - 1 + floor(d / S). The bound is kept per tap, and the compare is
  // made one clock after the issue from registered values. The gate of a CW
  // set stays open up to the next switch, so every segment counts until the
  // gate close of its run, and G is then the close group counted from the
  // set's marker.
  localparam int DELAY_SHIFT = (BUILD == BUILD_W) ? 2 : 0;
  localparam int BOUND_W = SEGMENT_W + 1;
  localparam int CLOSE_SEGMENT_LEAD = ISSUE_LEAD + 1;

  logic signed [   BOUND_W-1:0] count_bound_r  [COPY_TAPS];
  logic signed [ SEGMENT_W-1:0] segment_q;
  logic        [LANE_TAP_W-1:0] issue_tap_q;
  logic        [ ROT_LANES-1:0] issue_counts_q;
  logic                         unbounded_r;
  logic                         unbounded_q;
  logic                         close_take;
  logic signed [   BOUND_W-1:0] close_group;
  logic        [    GATE_W-1:0] close_gate;

  // The issue of the close clock is for segment G - ISSUE_LEAD - 1
  assign close_take = i_close && unbounded_r;
  assign close_group = BOUND_W'(segment_r) + BOUND_W'(CLOSE_SEGMENT_LEAD);
  assign close_gate  = (close_group > BOUND_W'(SEGMENT_LAST)) ? GATE_W'(SEGMENT_LAST)
      : GATE_W'(close_group);

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      gate_width_r <= i_gate_width;
    end else if (close_take) begin
      gate_width_r <= close_gate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unbounded_r <= 1'b0;
    end else if (i_load) begin
      unbounded_r <= i_cw;
    end else if (i_close) begin
      unbounded_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      count_bound_r[tap] <= BOUND_W'(gate_width_r) - BOUND_W'(1)
          + BOUND_W'(base_delay_r[tap] >> DELAY_SHIFT);
    end
    segment_q   <= segment;
    issue_tap_q <= issue_tap;
    unbounded_q <= unbounded_r;
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      issue_counts_q[lane] <= counts[issue_copy_tap[lane]];
    end
  end

  // ===========================================================================
  // Held instants
  // ===========================================================================

  // A tap re-based by its step update at the latest instant marks every
  // later issue of the set. When a lead start holds that instant, these
  // results of its stepping taps go through the inverse step transform, from
  // the clock before the lead start on.
  logic [COPY_TAPS-1:0] rebased_r;
  logic [COPY_TAPS-1:0] held_r;
  logic [COPY_TAPS-1:0] invert_taps;
  logic [ROT_LANES-1:0] issue_rebased;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load || o_step_valid) begin
      rebased_r <= '0;
    end else begin
      for (int lane = 0; lane < ROT_LANES; lane++) begin
        if (step_issue[lane]) begin
          rebased_r[issue_copy_tap[lane]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_step_valid) begin
      held_r <= '0;
    end else if (hold) begin
      held_r <= o_step;
    end
  end

  assign invert_taps = held_r | ((hold || hold_soon) ? o_step : '0);

  always_comb begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      issue_rebased[lane] = step_issue[lane] || rebased_r[issue_copy_tap[lane]];
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic       [ROT_LANES-1:0]                      lane_write;
  logic       [ROT_LANES-1:0]                      lane_pending;
  moment_t    [ROT_LANES-1:0][  CHANNELS-1:0]      lane_base_b0;
  moment_t    [ROT_LANES-1:0][  CHANNELS-1:0]      lane_base_b1;
  base_coef_t [ROT_LANES-1:0][  CHANNELS-1:0]      lane_base_w0;
  base_coef_t [ROT_LANES-1:0][  CHANNELS-1:0]      lane_base_w1;
  logic       [ROT_LANES-1:0][LANE_TAP_W-1:0]      lane_tap;
  coef_t      [ROT_LANES-1:0][  CHANNELS-1:0]      lane_w0;
  coef_t      [ROT_LANES-1:0][  CHANNELS-1:0]      lane_w1;
  logic       [ROT_LANES-1:0][  CHANNELS-1:0][3:0] lane_saturations;
  logic       [ROT_LANES-1:0]                      lane_counted;
  logic       [ROT_LANES-1:0]                      in_bound;
  logic       [ROT_LANES-1:0][   ROT_DEPTH:2]      counted_q;

  for (genvar lane = 0; lane < ROT_LANES; lane++) begin : g_lane
    localparam int FIRST = lane * LANE_TAPS;

    prt_tap_rotator_lane #(
        .BUILD   (BUILD),
        .CHANNELS(CHANNELS)
    ) u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_kill         (i_load && !i_cw),
        .i_signed       (cw_set_r),
        .i_origin       (origin_r),
        .i_delay        (base_delay_r[FIRST+:LANE_TAPS]),
        .i_moment_offset(moment_offset_r[FIRST+:LANE_TAPS]),
        .i_moment_top   (moment_top_r[FIRST+:LANE_TAPS]),
        .i_beta         (base_beta_r[FIRST+:LANE_TAPS]),
        .i_w0           (base_w0_r[FIRST+:LANE_TAPS]),
        .i_w1           (base_w1_r[FIRST+:LANE_TAPS]),
        .i_c            (base_c_r[FIRST+:LANE_TAPS]),
        .i_b0           (base_b0_r[FIRST+:LANE_TAPS]),
        .i_b1           (base_b1_r[FIRST+:LANE_TAPS]),
        .i_issue        (issue),
        .i_tap          (issue_tap),
        .i_segment      (segment),
        .i_step         (step_issue[lane]),
        .i_step_count   (issue_count[lane]),
        .i_step_down    (issue_down[lane]),
        .i_rebased      (issue_rebased[lane]),
        .i_invert_taps  (invert_taps[FIRST+:LANE_TAPS]),
        .i_invert_count (tap_count[FIRST+:LANE_TAPS]),
        .i_invert_down  (tap_down[FIRST+:LANE_TAPS]),
        .o_local_time   (lane_local_time[lane]),
        .o_base_b0      (lane_base_b0[lane]),
        .o_base_b1      (lane_base_b1[lane]),
        .o_base_w0      (lane_base_w0[lane]),
        .o_base_w1      (lane_base_w1[lane]),
        .o_write        (lane_write[lane]),
        .o_pending      (lane_pending[lane]),
        .o_tap          (lane_tap[lane]),
        .o_w0           (lane_w0[lane]),
        .o_w1           (lane_w1[lane]),
        .o_saturations  (lane_saturations[lane])
    );
  end

  // ===========================================================================
  // Base registers
  // ===========================================================================

  // The load writes the set's values, a CW load its moments and coefficients
  // a few clocks later, and a step update re-bases its tap. A load takes
  // precedence, and it drops the re-base in flight.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      origin_r <= load_origin;
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        base_delay_r[tap] <= take[tap] ? i_slot[tap].delay : '0;
        base_beta_r[tap]  <= take[tap] ? i_slot[tap].beta_ref : '0;
        for (int ch = 0; ch < CHANNELS; ch++) begin
          base_c_r[tap][ch] <= take[tap] ? i_slot[tap].c[ch] : '0;
        end
      end
    end else begin
      for (int lane = 0; lane < ROT_LANES; lane++) begin
        if (step_issue[lane]) begin
          base_delay_r[issue_copy_tap[lane]] <= issue_delay[lane];
        end
      end
    end
    if (load_phase) begin
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          base_b0_r[tap][ch] <= take_now[tap] ? i_slot[tap].b0[ch] : '0;
          base_b1_r[tap][ch] <= take_now[tap] ? i_slot[tap].b1[ch] : '0;
        end
      end
    end else begin
      for (int lane = 0; lane < ROT_LANES; lane++) begin
        if (rebase_q[lane][REBASE_MOMENTS]) begin
          base_b0_r[rebase_tap_q[lane][REBASE_MOMENTS]] <= lane_base_b0[lane];
          base_b1_r[rebase_tap_q[lane][REBASE_MOMENTS]] <= lane_base_b1[lane];
        end
      end
    end
    if (load_coef) begin
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        for (int ch = 0; ch < CHANNELS; ch++) begin
          base_w0_r[tap][ch] <= take_now[tap] ? load_coef_value(i_slot[tap].w0[ch]) : '0;
          base_w1_r[tap][ch] <= take_now[tap] ? load_coef_value(i_slot[tap].w1[ch]) : '0;
        end
      end
    end else begin
      for (int lane = 0; lane < ROT_LANES; lane++) begin
        if (rebase_q[lane][REBASE_COEFS]) begin
          base_w0_r[rebase_tap_q[lane][REBASE_COEFS]] <= lane_base_w0[lane];
          base_w1_r[rebase_tap_q[lane][REBASE_COEFS]] <= lane_base_w1[lane];
        end
      end
    end
  end

  // The counted flag of each lane leaves with the result
  always_comb begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      in_bound[lane] = unbounded_q
          || (BOUND_W'(segment_q) < count_bound_r[lane*LANE_TAPS+int'(issue_tap_q)]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      counted_q[lane][2] <= issue_counts_q[lane] && in_bound[lane];
      for (int stage = 3; stage <= ROT_DEPTH; stage++) begin
        counted_q[lane][stage] <= counted_q[lane][stage-1];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      lane_counted[lane] = lane_write[lane] && counted_q[lane][ROT_DEPTH];
    end
  end

  always_comb begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      o_write[tap] = lane_write[tap/LANE_TAPS]
          && (lane_tap[tap/LANE_TAPS] == LANE_TAP_W'(tap % LANE_TAPS));
      o_write_pending[tap] = o_write[tap] && lane_pending[tap/LANE_TAPS];
      o_w0[tap] = lane_w0[tap/LANE_TAPS];
      o_w1[tap] = lane_w1[tap/LANE_TAPS];
    end
  end

  // ===========================================================================
  // Saturation count
  // ===========================================================================

  logic [ROT_SAT_W-1:0] clock_saturations;
  logic [ROT_SAT_W-1:0] saturations_r;

  always_comb begin
    clock_saturations = '0;
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        if (lane_counted[lane]) begin
          clock_saturations = clock_saturations + ROT_SAT_W'(lane_saturations[lane][ch]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      saturations_r <= '0;
    end else begin
      saturations_r <= clock_saturations;
    end
  end

  assign o_saturations = saturations_r;

  // ===========================================================================
  // Pulse report
  // ===========================================================================

  function automatic logic [REPORT_SAT_W-1:0] add_saturating(input logic [REPORT_SAT_W-1:0] total,
                                                             input logic [ROT_SAT_W-1:0] step);
    logic [REPORT_SAT_W:0] sum;
    sum = {1'b0, total} + (REPORT_SAT_W + 1)'(step);
    return sum[REPORT_SAT_W] ? '1 : sum[REPORT_SAT_W-1:0];
  endfunction

  // A pulse is open from its load until its report. The report comes after
  // the last counted segment, or two clocks after the next load when that
  // load cuts the pulse short. A long gate takes the wait past the segment
  // counter's wrap, so the wait has a counter of its own. A CW pulse waits
  // for its next load or for the gate close, and after the close it waits
  // as a pulsed one whose gate ends there.
  localparam int REPORT_WAIT = ROT_LEAD + WINDOW_SEGMENTS - 2;
  localparam int REPORT_WAIT_W = GATE_W + 1;
  localparam int CLOSE_WAIT = REPORT_WAIT + 2;

  // A CW load lets the old set's updates in flight finish, so a pulse that
  // it cuts short is reported ROT_DEPTH clocks later with their results, and
  // the new pulse counts from then on
  logic                                cut_start;
  logic            [      ROT_DEPTH:1] cw_cut_q;
  logic            [    ROT_DEPTH+1:1] cw_restart_q;
  logic                                restart_total;

  logic                                load_q;
  logic            [REPORT_WAIT_W-1:0] report_wait_r;
  logic                                open_r;
  logic                                cut_r;
  logic                                report_now;
  logic                                report_due;
  logic            [        CPI_W-1:0] cpi_r;
  logic            [        CPI_W-1:0] cut_cpi_r;
  logic            [ REPORT_SAT_W-1:0] total_r;
  logic            [ REPORT_SAT_W-1:0] total_nxt;
  rotator_report_t                     report_r;

  assign report_due = open_r && !load_q && !unbounded_r && (report_wait_r == '0);
  assign report_now = report_due || cut_r;
  assign total_nxt  = add_saturating(total_r, saturations_r);
  assign cut_start  = i_load && open_r && !report_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_cut_q     <= '0;
      cw_restart_q <= '0;
    end else begin
      cw_cut_q     <= {cw_cut_q[ROT_DEPTH-1:1], cut_start && i_cw};
      cw_restart_q <= {cw_restart_q[ROT_DEPTH:1], i_load && i_cw};
    end
  end

  // Outside an open pulse nothing is counted. The totals are also cleared in
  // the clock after a pulsed load, which drops the last write of a set whose
  // report has already been given.
  assign restart_total = report_now || !open_r || (load_q && !cw_set_r) || cw_restart_q[ROT_DEPTH+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_q <= 1'b0;
      report_wait_r <= '0;
      open_r <= 1'b0;
      cut_r <= 1'b0;
      total_r <= '0;
      report_r.valid <= 1'b0;
    end else begin
      load_q <= i_load;
      if (load_q) begin
        report_wait_r <= REPORT_WAIT_W'(gate_width_r) + REPORT_WAIT_W'(REPORT_WAIT);
      end else if (close_take) begin
        report_wait_r <= REPORT_WAIT_W'(CLOSE_WAIT);
      end else if (report_wait_r != '0) begin
        report_wait_r <= report_wait_r - 1'b1;
      end
      cut_r <= (cut_start && !i_cw) || cw_cut_q[ROT_DEPTH];
      if (i_load) begin
        open_r <= 1'b1;
      end else if (report_due) begin
        open_r <= 1'b0;
      end
      if (restart_total) begin
        total_r <= '0;
      end else begin
        total_r <= total_nxt;
      end
      report_r.valid <= report_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      cpi_r <= i_cpi;
      cut_cpi_r <= cpi_r;
    end
    if (report_now) begin
      report_r.cpi <= cut_r ? cut_cpi_r : cpi_r;
      report_r.saturations <= total_nxt;
      report_r.dropped <= cut_r ? cut_dropped : dropped;
    end
  end

  assign o_report = report_r;

  // ===========================================================================
  // Still sets and busy
  // ===========================================================================

  // A set with no nonzero rate or moment rotates to W0 and W1 in every
  // segment. Its taps are written once, and the lanes then hold, which
  // saves their power. The flag is known from the third clock after the
  // load, before the first repeated update is issued.
  logic [COPY_TAPS-1:0] rotates_r;
  logic                 busy_r;

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      rotates_r[tap] <= (base_beta_r[tap] != '0) || (base_c_r[tap] != '0)
          || (base_b0_r[tap] != '0) || (base_b1_r[tap] != '0)
          || crossing[tap];
    end
  end

  assign still = (rotates_r == '0);

  // Only a set with a nonzero rate or moment can saturate, so only such a
  // pulse holds the status record's drain close until its report is out. A
  // rotating pulse cut short by a CW load stays busy up to its late report.
  logic cut_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_busy_r <= 1'b0;
      busy_r     <= 1'b0;
    end else begin
      if (cut_start && i_cw) begin
        cut_busy_r <= (rotates_r != '0);
      end else if (cw_cut_q[ROT_DEPTH]) begin
        cut_busy_r <= 1'b0;
      end
      busy_r <= (open_r && !load_q && (rotates_r != '0)) || cut_busy_r;
    end
  end

  assign o_busy = busy_r;

  // Channels beyond the build's are zero from the shadow
  if (CHANNELS < MAX_CHANNELS) begin : g_unused
    logic unused_channels;
    always_comb begin
      unused_channels = 1'b0;
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        unused_channels ^= ^{i_slot[tap].w0[MAX_CHANNELS-1:CHANNELS],
                             i_slot[tap].w1[MAX_CHANNELS-1:CHANNELS],
                             i_slot[tap].c[MAX_CHANNELS-1:CHANNELS],
                             i_slot[tap].b0[MAX_CHANNELS-1:CHANNELS],
                             i_slot[tap].b1[MAX_CHANNELS-1:CHANNELS]};
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (ISSUE_LEAD >= 1 - FIRST_SEGMENT)
    else $fatal(1, "rotator pipeline too deep for its lead");
    assert (LANE_TAPS == (1 << LANE_TAP_W))
    else $fatal(1, "lane taps and tap index differ");
  end

  localparam int AGE_MAX = 255;
  localparam int REPORT_AGE_W = GATE_W + 2;

  logic [             7:0]                 since_load_r;
  logic [   COPY_TAPS-1:0]                 tap_live_r;
  logic [   COPY_TAPS-1:0][           2:0] tap_age_r;
  logic [   COPY_TAPS-1:0]                 tap_taken_r;
  logic [     ROT_DEPTH:1]                 issued_q;
  logic [     ROT_DEPTH:1][LANE_TAP_W-1:0] issued_tap_q;
  logic [             1:0]                 unreported_r;
  logic [REPORT_AGE_W-1:0]                 report_age_r;
  logic [   COPY_TAPS-1:0]                 old_taken_r;
  logic                                    cw_r;
  logic                                    overlap;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      tap_taken_r <= take;
      old_taken_r <= tap_taken_r;
      cw_r <= i_cw;
    end
  end

  // The old set's last results of a CW load are written in its first
  // ROT_DEPTH clocks
  assign overlap = cw_r && (int'(since_load_r) < ROT_DEPTH);

  // Updates issued and not dropped by a load, by their age
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issued_q <= '0;
    end else if (i_load && !i_cw) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[ROT_DEPTH-1:1], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    issued_tap_q <= {issued_tap_q[ROT_DEPTH-1:1], issue_tap};
  end

  // Loads not yet reported, and the clocks since the last load or report.
  // The age restarts at every load, because the limit takes the gate of the
  // latest load, and it stands still while a CW pulse waits for its close.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unreported_r <= '0;
      report_age_r <= '0;
    end else begin
      unreported_r <= unreported_r + 2'(i_load) - 2'(o_report.valid);
      if (i_load || o_report.valid || (unreported_r == '0) || unbounded_r) begin
        report_age_r <= '0;
      end else if (report_age_r != '1) begin
        report_age_r <= report_age_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_load_r <= 8'(AGE_MAX);
      tap_live_r <= '0;
      tap_age_r <= '0;
    end else begin
      if (i_load) begin
        since_load_r <= '0;
      end else if (since_load_r != 8'(AGE_MAX)) begin
        since_load_r <= since_load_r + 1'b1;
      end
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        tap_live_r[tap] <= !(i_load && !i_cw) && !(cw_r && (int'(since_load_r) == ROT_DEPTH - 1))
            && (tap_live_r[tap] || o_write[tap]);
        tap_age_r[tap] <= o_write[tap] ? '0 : ((tap_age_r[tap] == '1) ? '1 : tap_age_r[tap] + 1'b1);
      end
    end
  end

  for (genvar tap = 0; tap < COPY_TAPS; tap++) begin : g_check
    localparam int PHASE = tap % LANE_TAPS;

    // Every tap is written once in every 4 clocks once it has started, and
    // a tap of a still set only once
    a_tap_period :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      tap_live_r[tap] && !still && !overlap |-> (o_write[tap] == (tap_age_r[tap] == 3'(LANE_TAPS - 1)))
    );

    a_still_once :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      tap_live_r[tap] && still && !overlap |-> !o_write[tap]
    );

    // The first result of a set is that of the tap's first segment, in time
    // for the first group of that segment
    a_first_write :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      o_write[tap] && !tap_live_r[tap] |-> (int'(since_load_r) == ROT_LEAD - PHASE - 1)
    );

    // A write is the update that the round robin issued to this tap
    // ROT_DEPTH clocks before, unless a load came in between
    a_write_issued :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      o_write[tap] == (issued_q[ROT_DEPTH] && (issued_tap_q[ROT_DEPTH] == LANE_TAP_W'(PHASE)))
    );

    a_invalid_zero :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      o_write[tap] && !(overlap ? old_taken_r[tap] : tap_taken_r[tap])
          |-> (o_w0[tap] == '0) && (o_w1[tap] == '0)
    );
  end

  // No result of the previous set follows a load
  a_old_set_dropped :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (int'(since_load_r) < ROT_LEAD - LANE_TAPS) && !overlap |-> (o_write == '0)
  );

  a_load_spacing :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> (int'(since_load_r) >= MARKER_SPACING_MIN - 1)
  );

  a_report_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_report.valid |=> !o_report.valid);

  // Every load gives exactly one report. A report needs a load that is not
  // yet reported, a load finds at most the previous pulse unreported, and a
  // report follows within the longest pulse.
  a_report_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_report.valid |-> unreported_r != '0);

  a_load_reported :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> (unreported_r - 2'(o_report.valid)) <= 2'd1
  );

  // Steps: counts within their format, one outcome per tap and instant, a
  // turned-off tap left alone, and one pending write per step in the four
  // clocks before its coefficient switch
  localparam int PENDING_FIRST = 47;
  localparam int PENDING_LAST = PENDING_FIRST + LANE_TAPS - 1;
  localparam int SINCE_STEP_MAX = 63;

  logic [COPY_TAPS-1:0] off_seen_r;
  logic [COPY_TAPS-1:0] expect_pending_r;
  logic [          5:0] since_step_r;
  logic                 step_open_r;
  logic [COPY_TAPS-1:0] issued_now;
  logic [COPY_TAPS-1:0] issued_r;

  // Step updates issued since the decision, which a cancel still writes
  always_comb begin
    issued_now = issued_r;
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      if (step_issue[lane]) begin
        issued_now[issue_copy_tap[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_step_valid) begin
      issued_r <= '0;
    end else begin
      issued_r <= issued_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_seen_r       <= '0;
      expect_pending_r <= '0;
      since_step_r     <= 6'(SINCE_STEP_MAX);
      step_open_r      <= 1'b0;
    end else begin
      if (i_load) begin
        off_seen_r <= '0;
      end else if (o_step_valid) begin
        off_seen_r <= off_seen_r | o_step_off;
      end
      if (o_step_valid) begin
        expect_pending_r <= o_step;
        since_step_r     <= 6'd1;
        step_open_r      <= (o_step | o_step_off) != '0;
      end else if (hold) begin
        expect_pending_r <= '0;
        step_open_r      <= 1'b0;
        if (since_step_r != 6'(SINCE_STEP_MAX)) begin
          since_step_r <= since_step_r + 1'b1;
        end
      end else if (i_cancel) begin
        expect_pending_r <= expect_pending_r & issued_now & ~o_write_pending;
        step_open_r      <= 1'b0;
        if (since_step_r != 6'(SINCE_STEP_MAX)) begin
          since_step_r <= since_step_r + 1'b1;
        end
      end else begin
        expect_pending_r <= expect_pending_r & ~o_write_pending;
        if (since_step_r != 6'(SINCE_STEP_MAX)) begin
          since_step_r <= since_step_r + 1'b1;
        end
      end
    end
  end

  a_step_or_off :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_step_valid |-> ((o_step & o_step_off) == '0) && (((o_step | o_step_off) & off_seen_r) == '0)
  );

  a_pending_step :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_write_pending != '0 |-> ((o_write_pending & ~expect_pending_r) == '0)
        && (int'(since_step_r) >= PENDING_FIRST) && (int'(since_step_r) <= PENDING_LAST)
  );

  a_pending_done :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(since_step_r) == PENDING_LAST + 1 |-> expect_pending_r == '0
  );

  a_step_no_load :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> !((o_step_valid && ((o_step | o_step_off) != '0))
        || (step_open_r && (int'(since_step_r) <= PENDING_LAST)))
  );

  a_report_in_time :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    unreported_r != '0 |-> report_age_r <= REPORT_AGE_W'(gate_width_r) + REPORT_AGE_W'(REPORT_WAIT + 4)
  );
`endif

endmodule
