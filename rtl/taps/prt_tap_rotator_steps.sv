// =============================================================================
// prt_tap_rotator_steps.sv : step instants and decisions of one window copy
// =============================================================================

module prt_tap_rotator_steps
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Load of a set, with the offset of a CW set and zero for a pulsed one
    input logic                            i_load,
    input logic                            i_cw,
    input logic signed [TRIG_OFFSET_W-1:0] i_offset,
    input logic        [       GATE_W-1:0] i_gate_width,
    input logic        [      EARLY_W-1:0] i_early,
    input logic        [    COPY_TAPS-1:0] i_take,
    input slot_t       [    COPY_TAPS-1:0] i_slot,

    // Lead start of the CW update that replaces the set, and the clock
    // before it
    input logic i_cancel,
    input logic i_cancel_soon,

    // Delay of every tap, and the taps that the lanes issue now
    input logic [COPY_TAPS-1:0][TAP_DELAY_W-1:0] i_delay,
    input logic                                  i_issue,
    input logic [ROT_LANES-1:0][ COPY_TAP_W-1:0] i_issue_tap,

    // Decision of an instant
    output logic                                  o_step_valid,
    output logic [COPY_TAPS-1:0]                  o_step,
    output logic [COPY_TAPS-1:0]                  o_step_off,
    output logic [COPY_TAPS-1:0][TAP_DELAY_W-1:0] o_step_delay,

    // Step updates issued now, with their count, direction and new delay
    output logic [ROT_LANES-1:0]                   o_step_issue,
    output logic [ROT_LANES-1:0][STEP_COUNT_W-1:0] o_issue_count,
    output logic [ROT_LANES-1:0]                   o_issue_down,
    output logic [ROT_LANES-1:0][ TAP_DELAY_W-1:0] o_issue_delay,

    // Taps that count saturations, and taps with a crossing index
    output logic [COPY_TAPS-1:0] o_counts,
    output logic [COPY_TAPS-1:0] o_crossing,

    // The lead start holds the latest instant now or in the next clock, and
    // the count and direction of every tap at that instant
    output logic                                   o_hold,
    output logic                                   o_hold_soon,
    output logic [COPY_TAPS-1:0][STEP_COUNT_W-1:0] o_tap_count,
    output logic [COPY_TAPS-1:0]                   o_tap_down,

    // Turned-off members of the open pulse, and of the pulse before the last
    // load
    output logic [MEMBERS_W-1:0] o_dropped,
    output logic [MEMBERS_W-1:0] o_cut_dropped
);

  // ===========================================================================
  // Instants
  // ===========================================================================

  // Instant i lies at group a_i = i U_G - o of the set. It is evaluated in
  // clock l + a_i - 38 and decided in the next clock, so the decision leaves
  // in clock l + a_i - 36 and the tap bank starts its lead one clock later.
  localparam int INSTANT_GROUPS = STEP_SAMPLES / samples_per_clock(BUILD);
  localparam int EVALUATE_LEAD = 38;
  localparam int DELAY_MAX = tap_delay_max(BUILD);
  localparam int STEP_DELAY_W = TAP_DELAY_W + 1;
  localparam int LIMIT_W = INSTANT_GROUP_W + 1;
  localparam int DRIFT_COUNT_W = DRIFT_SUM_W - DRIFT_W;
  localparam logic [DRIFT_W-1:0] DRIFT_HALF = DRIFT_W'(1) << (DRIFT_W - 1);

  // The step window opens 38 clocks after the decision clock and holds one
  // issue of every update phase
  localparam int WINDOW_COUNT_W = 6;
  localparam int WINDOW_START = EVALUATE_LEAD + LANE_TAPS - 1;

  // Per-tap step state, taken at the load
  logic [COPY_TAPS-1:0]                  can_step_r;
  logic [COPY_TAPS-1:0][    CROSS_W-1:0] crossing_r;
  logic [COPY_TAPS-1:0]                  down_r;
  logic [COPY_TAPS-1:0][DRIFT_SUM_W-1:0] rate_r;
  logic [COPY_TAPS-1:0][    DRIFT_W-1:0] drift_r;
  logic [COPY_TAPS-1:0][  MEMBERS_W-1:0] members_r;

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        crossing_r[tap] <= i_take[tap] ? i_slot[tap].crossing : CROSS_NONE;
        down_r[tap] <= i_take[tap] && i_slot[tap].alpha[ALPHA_W-1];
        rate_r[tap]     <= i_take[tap] ? DRIFT_SUM_W'(i_slot[tap].alpha[ALPHA_W-1]
            ? -i_slot[tap].alpha : i_slot[tap].alpha) : '0;
        members_r[tap] <= i_take[tap] ? i_slot[tap].members : '0;
      end
    end
  end

  // Instant counter. The load sets the first evaluation at a_1 - 38 clocks,
  // and every evaluation sets the next one U_G clocks later.
  logic                              instants_r;
  logic        [      INSTANT_W-1:0] instant_r;
  logic        [INSTANT_GROUP_W-1:0] wait_r;
  logic signed [        LIMIT_W-1:0] instant_group_r;
  logic signed [        LIMIT_W-1:0] instant_limit_r;
  logic signed [        LIMIT_W-1:0] load_group;
  logic signed [        LIMIT_W-1:0] load_limit;
  logic                              evaluate;
  logic                              skip;
  logic                              decide_r;

  assign load_group = LIMIT_W'(INSTANT_GROUPS) - LIMIT_W'(i_offset);
  assign load_limit = i_cw ? LIMIT_W'(i_gate_width) - LIMIT_W'(i_early) - LIMIT_W'(GUARD_CLOCKS)
      : LIMIT_W'(i_gate_width) + LIMIT_W'(WINDOW_CLOCKS);
  assign evaluate = instants_r && (wait_r == '0);
  assign skip = (instant_group_r >= instant_limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      instants_r <= 1'b0;
      decide_r   <= 1'b0;
    end else begin
      decide_r <= !i_load && !i_cancel && evaluate && !skip;
      if (i_load) begin
        instants_r <= 1'b1;
      end else if (i_cancel || (evaluate && skip)) begin
        instants_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      instant_r <= '0;
      wait_r    <= '0;
    end else if (i_load) begin
      instant_r <= INSTANT_W'(1);
      wait_r    <= INSTANT_GROUP_W'(load_group - LIMIT_W'(EVALUATE_LEAD + 1));
    end else if (evaluate) begin
      instant_r <= instant_r + 1'b1;
      wait_r    <= INSTANT_GROUP_W'(INSTANT_GROUPS - 1);
    end else if (wait_r != '0) begin
      wait_r <= wait_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      instant_group_r <= load_group;
      instant_limit_r <= load_limit;
    end else if (evaluate) begin
      instant_group_r <= instant_group_r + LIMIT_W'(INSTANT_GROUPS);
    end
  end

  // Step counts: the crossing instant steps once, and every later instant
  // by the drift accumulated at the slot's rate
  logic [COPY_TAPS-1:0][  DRIFT_SUM_W-1:0] drift_sum;
  logic [COPY_TAPS-1:0][DRIFT_COUNT_W-1:0] count_full;
  logic [COPY_TAPS-1:0][ STEP_COUNT_W-1:0] count;
  logic [COPY_TAPS-1:0][ STEP_COUNT_W-1:0] count_r;
  logic [COPY_TAPS-1:0][      DRIFT_W-1:0] drift_next;

  always_comb begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      drift_sum[tap]  = DRIFT_SUM_W'(drift_r[tap]) + rate_r[tap];
      count_full[tap] = '0;
      drift_next[tap] = drift_r[tap];
      if (!can_step_r[tap]) begin
        count_full[tap] = '0;
      end else if (INSTANT_W'(crossing_r[tap]) == instant_r) begin
        count_full[tap] = DRIFT_COUNT_W'(1);
        drift_next[tap] = DRIFT_HALF;
      end else if (INSTANT_W'(crossing_r[tap]) < instant_r) begin
        count_full[tap] = drift_sum[tap][DRIFT_SUM_W-1:DRIFT_W];
        drift_next[tap] = drift_sum[tap][DRIFT_W-1:0];
      end
      count[tap] = STEP_COUNT_W'(count_full[tap]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      drift_r <= {COPY_TAPS{DRIFT_HALF}};
    end else if (evaluate && !skip) begin
      drift_r <= drift_next;
    end
    if (evaluate) begin
      count_r <= count;
    end
  end

  // Decision: the new delay, or a turn-off where it leaves the window
  logic signed [COPY_TAPS-1:0][STEP_DELAY_W-1:0] new_delay;
  logic        [COPY_TAPS-1:0]                   in_window;
  logic        [COPY_TAPS-1:0]                   stepping;
  logic        [COPY_TAPS-1:0]                   turning_off;

  always_comb begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      if (down_r[tap]) begin
        new_delay[tap] = STEP_DELAY_W'(i_delay[tap]) - STEP_DELAY_W'(count_r[tap]);
      end else begin
        new_delay[tap] = STEP_DELAY_W'(i_delay[tap]) + STEP_DELAY_W'(count_r[tap]);
      end
      in_window[tap] = !new_delay[tap][STEP_DELAY_W-1]
          && (new_delay[tap] <= STEP_DELAY_W'(DELAY_MAX));
      stepping[tap] = (count_r[tap] != '0) && in_window[tap];
      turning_off[tap] = (count_r[tap] != '0) && !in_window[tap];
    end
  end

  logic                                        step_valid_r;
  logic [     COPY_TAPS-1:0]                   step_r;
  logic [     COPY_TAPS-1:0]                   step_down_r;
  logic [     COPY_TAPS-1:0]                   step_off_r;
  logic [     COPY_TAPS-1:0][ TAP_DELAY_W-1:0] step_delay_r;
  logic [     COPY_TAPS-1:0][STEP_COUNT_W-1:0] step_count_r;
  logic [     COPY_TAPS-1:0]                   pending_r;
  logic [     COPY_TAPS-1:0]                   counts_r;
  logic [WINDOW_COUNT_W-1:0]                   window_wait_r;
  logic                                        window;

  assign window = (window_wait_r != '0) && (window_wait_r <= WINDOW_COUNT_W'(LANE_TAPS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r  <= 1'b0;
      window_wait_r <= '0;
    end else begin
      step_valid_r <= decide_r && !i_load && !i_cancel;
      if (i_load) begin
        window_wait_r <= '0;
      end else if (decide_r) begin
        window_wait_r <= WINDOW_COUNT_W'(WINDOW_START);
      end else if (window_wait_r != '0) begin
        window_wait_r <= window_wait_r - 1'b1;
      end
    end
  end

  // A tap turned off can no longer step, and it counts no saturation in the
  // updates issued after its step window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      can_step_r <= '0;
      pending_r  <= '0;
      counts_r   <= '1;
    end else if (i_load) begin
      pending_r <= '0;
      counts_r  <= '1;
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        can_step_r[tap] <= i_take[tap] && (i_slot[tap].crossing != CROSS_NONE);
      end
    end else begin
      if (decide_r) begin
        can_step_r <= can_step_r & ~turning_off;
      end
      if (i_cancel) begin
        pending_r <= '0;
      end else if (decide_r) begin
        pending_r <= stepping;
      end else begin
        for (int lane = 0; lane < ROT_LANES; lane++) begin
          if (o_step_issue[lane]) begin
            pending_r[i_issue_tap[lane]] <= 1'b0;
          end
        end
      end
      if (window_wait_r == WINDOW_COUNT_W'(1)) begin
        counts_r <= counts_r & ~step_off_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide_r) begin
      step_r      <= stepping;
      step_down_r <= down_r;
      step_off_r  <= turning_off;
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        step_delay_r[tap] <= TAP_DELAY_W'(new_delay[tap]);
        step_count_r[tap] <= count_r[tap];
      end
    end
  end

  // A decision formed before the cancel is not given in its clock
  assign o_step_valid = step_valid_r && !i_cancel;
  assign o_step       = step_r;
  assign o_tap_count  = step_count_r;
  assign o_tap_down   = step_down_r;
  assign o_step_off   = step_off_r;
  assign o_step_delay = step_delay_r;

  // ===========================================================================
  // Step window
  // ===========================================================================

  // The issue of a stepping tap in the window is its step update
  always_comb begin
    for (int lane = 0; lane < ROT_LANES; lane++) begin
      o_step_issue[lane]  = i_issue && window && pending_r[i_issue_tap[lane]];
      o_issue_count[lane] = step_count_r[i_issue_tap[lane]];
      o_issue_down[lane]  = down_r[i_issue_tap[lane]];
      o_issue_delay[lane] = step_delay_r[i_issue_tap[lane]];
    end
  end

  assign o_counts = counts_r;

  always_comb begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      o_crossing[tap] = (crossing_r[tap] != CROSS_NONE);
    end
  end

  // ===========================================================================
  // Turned-off members
  // ===========================================================================

  // Members of the taps turned off at an instant, summed in the clock after
  // the decision
  localparam int MEMBERS_SUM_W = MEMBERS_W + COPY_TAP_W;

  // The latest instant is held when the lead starts in clocks n_i - 33 to
  // n_i + 12, and its members are added in clock n_i - 34, so they are
  // taken back when the lead starts up to UNDO_CLOCKS clocks after the add
  localparam int UNDO_CLOCKS = STEP_HOLD_LAST;
  localparam int UNDO_COUNT_W = 6;

  logic [MEMBERS_SUM_W-1:0] off_members;
  logic [MEMBERS_SUM_W-1:0] off_members_r;
  logic                     off_add_r;
  logic [    MEMBERS_W-1:0] dropped_r;
  logic [    MEMBERS_W-1:0] dropped_before_r;
  logic [ UNDO_COUNT_W-1:0] undo_wait_r;
  logic [    MEMBERS_W-1:0] cut_dropped_r;
  logic [      MEMBERS_W:0] dropped_sum;

  always_comb begin
    off_members = '0;
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      if (step_off_r[tap]) begin
        off_members = off_members + MEMBERS_SUM_W'(members_r[tap]);
      end
    end
  end

  assign dropped_sum = (MEMBERS_W + 1)'(dropped_r) + (MEMBERS_W + 1)'(off_members_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      off_add_r <= 1'b0;
      dropped_r <= '0;
      dropped_before_r <= '0;
      undo_wait_r <= '0;
    end else begin
      off_add_r <= step_valid_r && !i_cancel;
      if (i_load) begin
        undo_wait_r <= '0;
      end else if (off_add_r && !i_cancel) begin
        undo_wait_r <= UNDO_COUNT_W'(UNDO_CLOCKS);
      end else if (undo_wait_r != '0) begin
        undo_wait_r <= undo_wait_r - 1'b1;
      end
      if (off_add_r) begin
        dropped_before_r <= dropped_r;
      end
      if (i_load) begin
        dropped_r <= '0;
      end else if (i_cancel) begin
        if (undo_wait_r != '0) begin
          dropped_r <= dropped_before_r;
        end
      end else if (off_add_r) begin
        if ((off_members_r >> MEMBERS_W) != '0 || dropped_sum[MEMBERS_W]) begin
          dropped_r <= '1;
        end else begin
          dropped_r <= dropped_sum[MEMBERS_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    off_members_r <= off_members;
    if (i_load) begin
      cut_dropped_r <= dropped_r;
    end
  end

  assign o_hold        = i_cancel && (undo_wait_r != '0);
  assign o_hold_soon   = i_cancel_soon && (undo_wait_r > UNDO_COUNT_W'(1));
  assign o_dropped     = dropped_r;
  assign o_cut_dropped = cut_dropped_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar tap = 0; tap < COPY_TAPS; tap++) begin : g_check
    a_step_count :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      evaluate && !skip && can_step_r[tap] |-> count_full[tap] <= DRIFT_COUNT_W'((1 << STEP_COUNT_W) - 1)
    );
  end

  // A stepping tap takes its step update exactly once, in its window
  a_step_window :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    window_wait_r == WINDOW_COUNT_W'(1) |=> pending_r == '0
  );
`endif

endmodule
