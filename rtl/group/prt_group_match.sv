// =============================================================================
// prt_group_match.sv : slot key compare, allocation and forwarding
// =============================================================================

module prt_group_match
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int LANES_IN = 2,
    parameter int TAP_DELAY_MAX = tap_delay_max(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Stage 1 input, registered by the parent
    input logic [LANES_IN-1:0]                  i_valid,
    input logic [LANES_IN-1:0]                  i_out_of_window,
    input logic [LANES_IN-1:0][DELAY_INT_W-1:0] i_delay,
    input logic [LANES_IN-1:0][     BETA_W-1:0] i_beta_ref,
    input logic [LANES_IN-1:0][    CROSS_W-1:0] i_crossing,
    input logic [LANES_IN-1:0]                  i_down,
    input logic [LANES_IN-1:0][    ALPHA_W-1:0] i_alpha,

    // Stage 2 result, valid two clocks after the input
    output logic [LANES_IN-1:0]                  o_enable,
    output logic [LANES_IN-1:0][TAP_INDEX_W-1:0] o_slot,
    output logic [LANES_IN-1:0]                  o_drop,

    // Slot tags and step fields for the set write
    output logic [TAPS-1:0]                  o_tag_valid,
    output logic [TAPS-1:0][TAP_DELAY_W-1:0] o_tag,
    output logic [TAPS-1:0][     BETA_W-1:0] o_tag_beta,
    output logic [TAPS-1:0][    CROSS_W-1:0] o_tag_crossing,
    output logic [TAPS-1:0][    ALPHA_W-1:0] o_tag_alpha,
    output logic [TAPS-1:0][  MEMBERS_W-1:0] o_members
);

  localparam int USED_W = TAP_INDEX_W + 1;

  // Lane 1 is resolved after lane 0 by hand, so exactly two lanes are built
  if (LANES_IN != 2) begin : g_lanes_check
    $error("prt_group takes exactly two contribution lanes");
  end

  // ===========================================================================
  // Slot tags
  // ===========================================================================

  logic [  TAPS-1:0]                  tag_valid_r;
  logic [  TAPS-1:0]                  tag_valid_nxt;
  logic [  TAPS-1:0][TAP_DELAY_W-1:0] tag_r;
  logic [  TAPS-1:0][TAP_DELAY_W-1:0] tag_nxt;
  logic [  TAPS-1:0][     BETA_W-1:0] tag_beta_r;
  logic [  TAPS-1:0][     BETA_W-1:0] tag_beta_nxt;
  logic [  TAPS-1:0][    CROSS_W-1:0] tag_crossing_r;
  logic [  TAPS-1:0][    CROSS_W-1:0] tag_crossing_nxt;
  logic [  TAPS-1:0]                  tag_down_r;
  logic [  TAPS-1:0]                  tag_down_nxt;
  logic [  TAPS-1:0][    ALPHA_W-1:0] tag_alpha_r;
  logic [  TAPS-1:0][    ALPHA_W-1:0] tag_alpha_nxt;
  logic [USED_W-1:0]                  used_r;
  logic [USED_W-1:0]                  used_nxt;

  assign o_tag_valid = tag_valid_r;
  assign o_tag = tag_r;
  assign o_tag_beta = tag_beta_r;
  assign o_tag_crossing = tag_crossing_r;
  assign o_tag_alpha = tag_alpha_r;

  // ===========================================================================
  // Stage 1: compare
  // ===========================================================================

  logic [LANES_IN-1:0]                  accept;
  logic [LANES_IN-1:0][       TAPS-1:0] hit;
  logic [LANES_IN-1:0][   LANES_IN-1:0] ahead_match;
  logic                                 same;

  logic [LANES_IN-1:0]                  s1_valid_r;
  logic [LANES_IN-1:0]                  s1_accept_r;
  logic [LANES_IN-1:0][       TAPS-1:0] s1_hit_r;
  logic [LANES_IN-1:0][   LANES_IN-1:0] s1_ahead_match_r;
  logic                                 s1_same_r;
  logic [LANES_IN-1:0][DELAY_INT_W-1:0] s1_delay_r;
  logic [LANES_IN-1:0][     BETA_W-1:0] s1_beta_ref_r;
  logic [LANES_IN-1:0][    CROSS_W-1:0] s1_crossing_r;
  logic [LANES_IN-1:0]                  s1_down_r;
  logic [LANES_IN-1:0][    ALPHA_W-1:0] s1_alpha_r;

  // Whole-key compares: delay, rate bin, crossing index and direction
  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      accept[lane] = i_valid[lane] && !i_out_of_window[lane]
                     && (i_delay[lane] <= DELAY_INT_W'(TAP_DELAY_MAX));

      for (int slot = 0; slot < TAPS; slot++) begin
        hit[lane][slot] = tag_valid_r[slot] && (tag_r[slot] == i_delay[lane][TAP_DELAY_W-1:0])
                          && (tag_beta_r[slot] == i_beta_ref[lane])
                          && (tag_crossing_r[slot] == i_crossing[lane])
                          && (tag_down_r[slot] == i_down[lane]);
      end

      // Pair one stage ahead, whose new tags are not written yet
      for (int ahead = 0; ahead < LANES_IN; ahead++) begin
        ahead_match[lane][ahead] = s1_accept_r[ahead] && (s1_delay_r[ahead] == i_delay[lane])
                                   && (s1_beta_ref_r[ahead] == i_beta_ref[lane])
                                   && (s1_crossing_r[ahead] == i_crossing[lane])
                                   && (s1_down_r[ahead] == i_down[lane]);
      end
    end

    same = (i_delay[0] == i_delay[1]) && (i_beta_ref[0] == i_beta_ref[1])
           && (i_crossing[0] == i_crossing[1]) && (i_down[0] == i_down[1]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r  <= '0;
      s1_accept_r <= '0;
    end else begin
      s1_valid_r  <= i_valid;
      s1_accept_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_hit_r <= hit;
    s1_ahead_match_r <= ahead_match;
    s1_same_r <= same;
    s1_delay_r <= i_delay;
    s1_beta_ref_r <= i_beta_ref;
    s1_crossing_r <= i_crossing;
    s1_down_r <= i_down;
    s1_alpha_r <= i_alpha;
  end

  // ===========================================================================
  // Stage 2: resolve and allocate
  // ===========================================================================

  // New slots taken by the previous pair, forwarded to the next one
  logic [LANES_IN-1:0]                  taken_r;
  logic [LANES_IN-1:0][TAP_INDEX_W-1:0] taken_slot_r;

  logic [LANES_IN-1:0]                  tag_hit;
  logic [LANES_IN-1:0][TAP_INDEX_W-1:0] tag_slot;
  logic [LANES_IN-1:0]                  forward_hit;
  logic [LANES_IN-1:0][TAP_INDEX_W-1:0] forward_slot;
  logic [LANES_IN-1:0]                  found;
  logic [LANES_IN-1:0][TAP_INDEX_W-1:0] found_slot;
  logic [  USED_W-1:0]                  next_free;
  logic [LANES_IN-1:0]                  take;
  logic [LANES_IN-1:0]                  enable;
  logic [LANES_IN-1:0][TAP_INDEX_W-1:0] slot_sel;
  logic [LANES_IN-1:0]                  drop;

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin

      // One-hot tag hit to index
      tag_hit[lane]  = |s1_hit_r[lane];
      tag_slot[lane] = '0;
      for (int slot = 0; slot < TAPS; slot++) begin
        if (s1_hit_r[lane][slot]) begin
          tag_slot[lane] = tag_slot[lane] | TAP_INDEX_W'(slot);
        end
      end

      // Forwarded allocation
      forward_hit[lane]  = 1'b0;
      forward_slot[lane] = '0;
      for (int ahead = 0; ahead < LANES_IN; ahead++) begin
        if (s1_ahead_match_r[lane][ahead] && taken_r[ahead]) begin
          forward_hit[lane]  = 1'b1;
          forward_slot[lane] = taken_slot_r[ahead];
        end
      end

      found[lane] = tag_hit[lane] || forward_hit[lane];
      found_slot[lane] = tag_hit[lane] ? tag_slot[lane] : forward_slot[lane];
    end

    // Lane 0
    take[0] = s1_accept_r[0] && !found[0] && (used_r < USED_W'(TAPS));
    enable[0] = s1_accept_r[0] && (found[0] || take[0]);
    slot_sel[0] = found[0] ? found_slot[0] : used_r[TAP_INDEX_W-1:0];

    // Lane 1, sharing lane 0's slot on an equal key
    next_free = used_r + USED_W'(take[0]);
    if (s1_same_r && s1_accept_r[0]) begin
      take[1] = 1'b0;
      enable[1] = s1_accept_r[1] && enable[0];
      slot_sel[1] = slot_sel[0];
    end else begin
      take[1] = s1_accept_r[1] && !found[1] && (next_free < USED_W'(TAPS));
      enable[1] = s1_accept_r[1] && (found[1] || take[1]);
      slot_sel[1] = found[1] ? found_slot[1] : next_free[TAP_INDEX_W-1:0];
    end

    for (int lane = 0; lane < LANES_IN; lane++) begin
      drop[lane] = s1_valid_r[lane] && !enable[lane];
    end
  end

  // Tag write
  always_comb begin
    tag_valid_nxt = tag_valid_r;
    tag_nxt = tag_r;
    tag_beta_nxt = tag_beta_r;
    tag_crossing_nxt = tag_crossing_r;
    tag_down_nxt = tag_down_r;
    tag_alpha_nxt = tag_alpha_r;
    used_nxt = used_r + USED_W'(take[0]) + USED_W'(take[1]);

    for (int lane = 0; lane < LANES_IN; lane++) begin
      if (take[lane]) begin
        tag_valid_nxt[slot_sel[lane]] = 1'b1;
        tag_nxt[slot_sel[lane]] = s1_delay_r[lane][TAP_DELAY_W-1:0];
        tag_beta_nxt[slot_sel[lane]] = s1_beta_ref_r[lane];
        tag_crossing_nxt[slot_sel[lane]] = s1_crossing_r[lane];
        tag_down_nxt[slot_sel[lane]] = s1_down_r[lane];
        tag_alpha_nxt[slot_sel[lane]] = s1_alpha_r[lane];
      end
    end

    if (i_clear) begin
      tag_valid_nxt = '0;
      used_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_valid_r <= '0;
      used_r <= '0;
      taken_r <= '0;
      o_enable <= '0;
      o_drop <= '0;
    end else begin
      tag_valid_r <= tag_valid_nxt;
      used_r <= used_nxt;
      taken_r <= i_clear ? '0 : take;
      o_enable <= enable;
      o_drop <= drop;
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r <= tag_nxt;
    tag_beta_r <= tag_beta_nxt;
    tag_crossing_r <= tag_crossing_nxt;
    tag_down_r <= tag_down_nxt;
    tag_alpha_r <= tag_alpha_nxt;
    taken_slot_r <= slot_sel;
    o_slot <= slot_sel;
  end

  // ===========================================================================
  // Stage 3: member counts
  // ===========================================================================

  // Counted from the registered decision, one clock after the resolve, to
  // keep the increment off the allocation path
  logic [TAPS-1:0][MEMBERS_W-1:0] members_r;
  logic [TAPS-1:0][MEMBERS_W-1:0] members_nxt;

  always_comb begin
    for (int slot = 0; slot < TAPS; slot++) begin
      logic [        1:0] increment;
      logic [MEMBERS_W:0] total;
      increment = 2'(o_enable[0] && (o_slot[0] == TAP_INDEX_W'(slot)))
                  + 2'(o_enable[1] && (o_slot[1] == TAP_INDEX_W'(slot)));
      total = (MEMBERS_W + 1)'(members_r[slot]) + (MEMBERS_W + 1)'(increment);
      members_nxt[slot] = total[MEMBERS_W] ? '1 : total[MEMBERS_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      members_r <= '0;
    end else begin
      members_r <= members_nxt;
    end
  end

  assign o_members = members_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // Tag hits and forwarding sources of a lane, at most one of them set
  logic [LANES_IN-1:0][TAPS+LANES_IN-1:0] hit_vector;

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      hit_vector[lane] = {s1_ahead_match_r[lane] & taken_r, s1_hit_r[lane]};
    end
  end

  for (genvar lane = 0; lane < LANES_IN; lane++) begin : g_lane_checks
    a_hit_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) s1_accept_r[lane] |-> $onehot0(
        hit_vector[lane]
    ));

    a_enable_or_drop :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r[lane] |-> (enable[lane] != drop[lane])
    );
  end

  // The down bit of a crossing slot is the sign of its first member's rate
  for (genvar slot = 0; slot < TAPS; slot++) begin : g_down_checks
    a_down_sign :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      tag_valid_r[slot] |-> (tag_down_r[slot]
          == ((tag_crossing_r[slot] != CROSS_NONE) && tag_alpha_r[slot][ALPHA_W-1]))
    );
  end

  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= USED_W'(TAPS));

  a_slots_in_order :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    tag_valid_r == TAPS'((64'(1) << used_r) - 64'(1))
  );

  for (genvar first = 0; first < TAPS; first++) begin : g_unique
    for (genvar second = first + 1; second < TAPS; second++) begin : g_pair
      a_tags_unique :
      assert property (
        @(posedge i_clk) disable iff (!i_rst_n)
        !(tag_valid_r[first] && tag_valid_r[second]
          && (tag_r[first] == tag_r[second]) && (tag_beta_r[first] == tag_beta_r[second])
          && (tag_crossing_r[first] == tag_crossing_r[second])
          && (tag_down_r[first] == tag_down_r[second]))
      );
    end
  end
`endif

endmodule
