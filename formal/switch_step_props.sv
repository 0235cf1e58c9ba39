// =============================================================================
// switch_step_props.sv : integer-delay step of any subset of taps
// =============================================================================

module prt_switch_step_props
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter int BUILT_TAPS = COPY_TAPS,
    parameter int DELAY_MAX  = 8190
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input marker_t                                      i_marker,
    input logic                                         lead_due,
    input logic                                         lead_r,
    input logic                                         lead_soon,
    input logic                                         lead_active_r,
    input marker_t [  MARKER_STAGES:1]                  marker_q,
    input logic    [GROUP_INDEX_W-1:0]                  group_r,
    input logic    [GROUP_INDEX_W-1:0]                  read_group_r,
    input logic                                         step_decision,
    input logic    [   BUILT_TAPS-1:0]                  step,
    input logic    [   BUILT_TAPS-1:0]                  step_off,
    input logic    [   BUILT_TAPS-1:0][TAP_DELAY_W-1:0] step_delay,
    input logic                                         step_active_r,
    input logic    [ LEAD_COUNT_W-1:0]                  step_count_r,
    input logic    [   BUILT_TAPS-1:0]                  step_taps_r,
    input logic    [   BUILT_TAPS-1:0]                  write,
    input logic    [   BUILT_TAPS-1:0]                  write_pending,
    input logic    [   BUILT_TAPS-1:0]                  tap_lead_r,
    input logic    [   BUILT_TAPS-1:0]                  tap_main_switch_r,
    input logic    [   BUILT_TAPS-1:0]                  tap_swap_r,
    input logic    [   BUILT_TAPS-1:0]                  tap_turn_off_r,
    input logic    [   BUILT_TAPS-1:0]                  pending_switch_r,
    input logic                                         step_held,
    input logic                                         cw_coef_switch
);

  // ===========================================================================
  // Step group, swap and pending writes of the step in progress
  // ===========================================================================

  logic [GROUP_INDEX_W-1:0] instant_group_r;
  logic [   BUILT_TAPS-1:0] swapped_r;
  logic [   BUILT_TAPS-1:0] written_r;
  logic [   BUILT_TAPS-1:0] off_r;
  logic                     cw_coef_q;
  logic                     in_window;
  logic                     quiet;
  logic [   BUILT_TAPS-1:0] pending_now;
  logic                     marker_inside;

  always_comb begin
    marker_inside = 1'b0;
    for (int stage = 1; stage <= MARKER_STAGES; stage++) begin
      marker_inside = marker_inside || marker_q[stage].valid;
    end
  end

  assign pending_now = written_r | (write & write_pending);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      instant_group_r <= '0;
      swapped_r <= '0;
      written_r <= '0;
      off_r <= '0;
      cw_coef_q <= 1'b0;
    end else begin
      cw_coef_q <= cw_coef_switch;
      if (step_decision) begin
        instant_group_r <= group_r + GROUP_INDEX_W'(STEP_DECISION_CLOCKS);
        swapped_r <= '0;
        written_r <= '0;
        off_r <= step_off;
      end else begin
        swapped_r <= swapped_r | tap_swap_r;
        written_r <= written_r | (write & write_pending);
      end
    end
  end

  assign in_window = step_active_r && (step_count_r >= LEAD_COUNT_W'(STEP_PENDING_FIRST))
      && (step_count_r <= LEAD_COUNT_W'(STEP_COEF_SWITCH));

  // No CW lead or marker around a decision, which the skip rules give
  assign quiet = !lead_due && !lead_active_r && !marker_inside && !i_marker.valid;

  // A CW lead start with a step count of 1 to STEP_HOLD_LAST holds the step,
  // and a later one lets it finish. A main switch made by the step is
  // remembered, to show that no held step has made one.
  logic held_r;
  logic main_made_r;
  logic hold_count;

  assign hold_count = (step_count_r != '0) && (step_count_r <= LEAD_COUNT_W'(STEP_HOLD_LAST));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || step_decision) begin
      held_r <= 1'b0;
      main_made_r <= 1'b0;
    end else begin
      if (lead_r && step_active_r && hold_count) begin
        held_r <= 1'b1;
      end
      if ((tap_main_switch_r != '0) && !lead_soon && !lead_r) begin
        main_made_r <= 1'b1;
      end
    end
  end

`ifdef FORMAL
  // The rotator decides one instant at a time, apart from every switch, with
  // new delays in range, and writes the pending register of every stepping
  // tap once in the last four clocks of the step. A notice may come during
  // a step, but its lead starts after it.
  // With FV_CANCEL a CW lead may start during a step, and the rotator then
  // decides nothing from the lead start on. A held step gets no pending
  // write from the lead start on, and a step that goes on gets all of them.
  always @(*) begin
    if (i_rst_n) begin
`ifdef FV_CANCEL
      assume (!step_decision || (!lead_r && !lead_active_r && !marker_inside && !i_marker.valid
          && !step_active_r));
      assume (!(write_pending & ~step_taps_r));
      assume (!((write_pending != '0) && (held_r || (lead_r && step_active_r && hold_count))));
      assume (!(step_active_r && (step_count_r == LEAD_COUNT_W'(STEP_COEF_SWITCH)))
          || (step_taps_r == pending_now));
`else
      assume (!step_decision || (quiet && !step_active_r));
      assume (!((step_decision || step_active_r) && (lead_due || i_marker.valid)));
      assume (!(write_pending & ~step_taps_r));
      assume (!(step_active_r && (step_count_r == LEAD_COUNT_W'(STEP_COEF_SWITCH)))
          || (step_taps_r == pending_now));
`endif
      assume (!step_decision || ((step & step_off) == '0));
      assume (!(write_pending != '0) || in_window);
      assume (!(write & write_pending & written_r));
    end
  end

  for (genvar tap = 0; tap < BUILT_TAPS; tap++) begin : g_delay
    always @(*) begin
      if (i_rst_n && step_decision && step[tap]) begin
        assume (int'(step_delay[tap]) <= DELAY_MAX);
      end
    end
  end

`ifndef FV_FILL_ONLY
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_step_lead_taps : assert ((tap_lead_r == '0) || (tap_lead_r == step_taps_r));
      a_step_swap_group : assert (!(tap_swap_r != '0) || (read_group_r == instant_group_r - 1'b1));
      a_step_swap_taps : assert ((tap_swap_r == '0) || (tap_swap_r == step_taps_r));
      a_step_coef_after_swap :
      assert ((pending_switch_r == '0) || cw_coef_q || (pending_switch_r == swapped_r));
      a_step_coef_written :
      assert ((pending_switch_r == '0) || cw_coef_q || ((pending_switch_r & ~pending_now) == '0));
      a_step_turn_off : assert ((tap_turn_off_r == '0) || (!held_r && (tap_turn_off_r == off_r)));
      a_hold_quiet :
      assert (!held_r || ((tap_swap_r == '0) && (tap_turn_off_r == '0) && (step_taps_r == '0)
          && ((pending_switch_r == '0) || cw_coef_q)));
      a_hold_main_kept : assert (!step_held || !main_made_r);
      a_lead_after_main :
      assert (!(lead_active_r && !lead_r) || ((tap_main_switch_r == '0) && (tap_lead_r == '0)));
`ifdef FV_CANCEL
      c_hold_ahead : cover (lead_r && step_active_r && (step_count_r == 6'(STEP_HOLD_LAST)));
      c_hold_late_lead : cover (lead_r && step_active_r && (step_count_r == 6'(STEP_HOLD_LAST + 1)));
      c_hold_exchanged : cover (lead_r && step_active_r && (step_count_r == 6'(STEP_HOLD_LAST + 2)));
      c_hold_turn_off : cover (held_r && lead_active_r && (off_r != '0));
`else
      c_step_subset : cover ((pending_switch_r != '0) && !cw_coef_q && (pending_switch_r != '1));
      c_step_turn_off : cover ((tap_turn_off_r != '0) && (pending_switch_r != '0));
`endif
    end
  end
`endif
`else

  a_step_swap_group :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (tap_swap_r != '0) |-> read_group_r == instant_group_r - 1'b1
  );

  a_step_coef_after_swap :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (pending_switch_r != '0) && !cw_coef_q |-> pending_switch_r == swapped_r
  );

  a_step_coef_written :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (pending_switch_r != '0) && !cw_coef_q |-> (pending_switch_r & ~pending_now) == '0
  );

  a_step_turn_off :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    tap_turn_off_r != '0 |-> !held_r && (tap_turn_off_r == off_r)
  );

  a_hold_quiet :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    held_r |-> (tap_swap_r == '0) && (tap_turn_off_r == '0) && (step_taps_r == '0)
        && ((pending_switch_r == '0) || cw_coef_q)
  );

  a_hold_main_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_held |-> !main_made_r);

  a_lead_after_main :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    lead_active_r && !lead_r |-> (tap_main_switch_r == '0) && (tap_lead_r == '0)
  );
`endif

endmodule
