// =============================================================================
// group_match_props.sv : one-hot slot hits of the grouper match
// =============================================================================

module prt_group_match_props
  import prt_pkg::*;
#(
    parameter int LANES_IN = 2,
    parameter int TAP_DELAY_MAX = 8190,
    parameter int KEY_EXT_W = BETA_W + CROSS_W + 1
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_clear,
    input logic [ LANES_IN-1:0][       TAPS-1:0] s1_hit_r,
    input logic [ LANES_IN-1:0][   LANES_IN-1:0] s1_ahead_match_r,
    input logic [ LANES_IN-1:0]                  s1_valid_r,
    input logic [ LANES_IN-1:0]                  s1_accept_r,
    input logic                                  s1_same_r,
    input logic [ LANES_IN-1:0]                  taken_r,
    input logic [ LANES_IN-1:0][TAP_INDEX_W-1:0] taken_slot_r,
    input logic [ LANES_IN-1:0][DELAY_INT_W-1:0] s1_delay_r,
    input logic [ LANES_IN-1:0][     BETA_W-1:0] s1_beta_ref_r,
    input logic [ LANES_IN-1:0][    CROSS_W-1:0] s1_crossing_r,
    input logic [ LANES_IN-1:0]                  s1_down_r,
    input logic [     TAPS-1:0]                  tag_valid_r,
    input logic [     TAPS-1:0][TAP_DELAY_W-1:0] tag_r,
    input logic [     TAPS-1:0][     BETA_W-1:0] tag_beta_r,
    input logic [     TAPS-1:0][    CROSS_W-1:0] tag_crossing_r,
    input logic [     TAPS-1:0]                  tag_down_r,
    input logic [TAP_INDEX_W:0]                  used_r,
    input logic [ LANES_IN-1:0]                  o_enable,
    input logic [ LANES_IN-1:0][TAP_INDEX_W-1:0] o_slot
);

  localparam int USED_W = TAP_INDEX_W + 1;

  // ===========================================================================
  // Keys beside the delay
  // ===========================================================================

  // Rate bin, crossing index and direction, compared as one field
  logic [LANES_IN-1:0][KEY_EXT_W-1:0] s1_key;
  logic [    TAPS-1:0][KEY_EXT_W-1:0] tag_key;

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      s1_key[lane] = {s1_beta_ref_r[lane], s1_crossing_r[lane], s1_down_r[lane]};
    end
    for (int slot = 0; slot < TAPS; slot++) begin
      tag_key[slot] = {tag_beta_r[slot], tag_crossing_r[slot], tag_down_r[slot]};
    end
  end

  // ===========================================================================
  // Hit vectors
  // ===========================================================================

  // Per lane, the tag hits and the forwarding sources taken together. Each
  // source stands for a slot that the pair ahead has just taken. The compare
  // registers are not reset, so only an accepted lane is checked.
  logic [LANES_IN-1:0][TAPS+LANES_IN-1:0] hit_vector;
  logic [LANES_IN-1:0]                    lane_onehot;
  logic                                   hits_onehot;
  logic                                   forward_other_bin;

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      hit_vector[lane] = {s1_ahead_match_r[lane] & taken_r, s1_hit_r[lane]};
      lane_onehot[lane] = !s1_accept_r[lane]
                          || ((hit_vector[lane] & (hit_vector[lane] - 1'b1)) == '0);
    end
    hits_onehot = &lane_onehot;
  end

  // A forwarded hit while a slot holds the same delay under another key
  always_comb begin
    forward_other_bin = 1'b0;
    for (int slot = 0; slot < TAPS; slot++) begin
      if (s1_accept_r[0] && s1_ahead_match_r[0][0] && taken_r[0] && tag_valid_r[slot]
          && (tag_r[slot] == s1_delay_r[0][TAP_DELAY_W-1:0])
          && (tag_key[slot] != s1_key[0])) begin
        forward_other_bin = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Pair in stage 2
  // ===========================================================================

  // The pair that left stage 1 last clock, whose slots are in taken_r and
  // whose result is in o_enable and o_slot
  logic [LANES_IN-1:0]                  s2_accept_r;
  logic [LANES_IN-1:0][DELAY_INT_W-1:0] s2_delay_r;
  logic [LANES_IN-1:0][  KEY_EXT_W-1:0] s2_key_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_accept_r <= '0;
    end else begin
      s2_accept_r <= s1_accept_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_delay_r <= s1_delay_r;
    s2_key_r   <= s1_key;
  end

  // ===========================================================================
  // Match state
  // ===========================================================================

  // Together with the unique keys these make the match state inductive, so
  // the slot properties hold in every clock and not only up to a depth.
  logic            accept_valid;
  logic            slots_in_order;
  logic            keys_in_range;
  logic            same_key;
  logic [TAPS-1:0] taken_mask;
  logic            taken_last;
  logic            taken_keys;
  logic            stage1_hits;
  logic            stage1_ahead;
  logic            result_slots;

  // Slots fill from zero up, so the valid tags are the first used_r
  always_comb begin
    slots_in_order = (used_r <= USED_W'(TAPS));
    for (int slot = 0; slot < TAPS; slot++) begin
      if (tag_valid_r[slot] != (USED_W'(slot) < used_r)) begin
        slots_in_order = 1'b0;
      end
    end
  end

  assign accept_valid = ((s1_accept_r & ~s1_valid_r) == '0);

  always_comb begin
    keys_in_range = 1'b1;
    for (int lane = 0; lane < LANES_IN; lane++) begin
      if (s1_accept_r[lane] && (s1_delay_r[lane] > DELAY_INT_W'(TAP_DELAY_MAX))) begin
        keys_in_range = 1'b0;
      end
      if (s2_accept_r[lane] && (s2_delay_r[lane] > DELAY_INT_W'(TAP_DELAY_MAX))) begin
        keys_in_range = 1'b0;
      end
    end
  end

  assign same_key = !(s1_accept_r[0] && s1_accept_r[1])
                    || (s1_same_r == ((s1_delay_r[0] == s1_delay_r[1])
                                      && (s1_key[0] == s1_key[1])));

  // Slots taken last clock are the newest ones and hold their pair's keys
  always_comb begin
    taken_mask = '0;
    taken_keys = 1'b1;
    for (int ahead = 0; ahead < LANES_IN; ahead++) begin
      if (taken_r[ahead]) begin
        taken_mask[taken_slot_r[ahead]] = 1'b1;
        if (!s2_accept_r[ahead] || !tag_valid_r[taken_slot_r[ahead]]
            || (tag_r[taken_slot_r[ahead]] != s2_delay_r[ahead][TAP_DELAY_W-1:0])
            || (tag_key[taken_slot_r[ahead]] != s2_key_r[ahead])) begin
          taken_keys = 1'b0;
        end
      end
    end

    unique case (taken_r)
      2'b00: taken_last = 1'b1;
      2'b01: taken_last = (USED_W'(taken_slot_r[0]) == used_r - 1'b1);
      2'b10: taken_last = (USED_W'(taken_slot_r[1]) == used_r - 1'b1);
      default:
      taken_last = (USED_W'(taken_slot_r[0]) == used_r - 2'd2)
                            && (USED_W'(taken_slot_r[1]) == used_r - 1'b1);
    endcase
  end

  // Stage 1 compared against the tags before last clock's new slots, and
  // against the keys of the pair that took them
  always_comb begin
    stage1_hits  = 1'b1;
    stage1_ahead = 1'b1;
    for (int lane = 0; lane < LANES_IN; lane++) begin
      if (s1_accept_r[lane]) begin
        for (int slot = 0; slot < TAPS; slot++) begin
          if (s1_hit_r[lane][slot] != (tag_valid_r[slot] && !taken_mask[slot]
                                       && (tag_r[slot] == s1_delay_r[lane][TAP_DELAY_W-1:0])
                                       && (tag_key[slot] == s1_key[lane]))) begin
            stage1_hits = 1'b0;
          end
        end
        for (int ahead = 0; ahead < LANES_IN; ahead++) begin
          if ((s1_ahead_match_r[lane][ahead] && taken_r[ahead])
              != (taken_r[ahead] && (s2_delay_r[ahead] == s1_delay_r[lane])
                  && (s2_key_r[ahead] == s1_key[lane]))) begin
            stage1_ahead = 1'b0;
          end
        end
      end
    end
  end

  // Each enabled result names a valid slot with its pair's keys
  logic [LANES_IN-1:0] result_right;

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      result_right[lane] = !o_enable[lane]
                           || (s2_accept_r[lane] && tag_valid_r[o_slot[lane]]
                               && (tag_r[o_slot[lane]] == s2_delay_r[lane][TAP_DELAY_W-1:0])
                               && (tag_key[o_slot[lane]] == s2_key_r[lane]));
    end
    result_slots = &result_right;
  end

`ifdef FORMAL
  // ===========================================================================
  // Tracked slot pair
  // ===========================================================================

  // The proof picks two free slot indices, held for the whole run, and
  // states key uniqueness and the one-hot hit vector for that pair. Because
  // the pair is free, both hold for every pair, and the solver never
  // compares all 496 pairs at once.
  logic [TAP_INDEX_W-1:0]                  pair_r        [2];
  logic                                    pair_unique;
  logic                                    pair_onehot;
  logic [   LANES_IN-1:0]                  pair_taken    [2];
  logic [   LANES_IN-1:0]                  pair_effective[2];

  // Last clock's rows, the rows that stage 1 compared against. They match
  // the rows now unless the slots were cleared in between, and no accepted
  // contribution follows a clear.
  logic [       TAPS-1:0]                  seen_valid_r;
  logic [       TAPS-1:0][TAP_DELAY_W-1:0] seen_delay_r;
  logic [       TAPS-1:0][  KEY_EXT_W-1:0] seen_key_r;
  logic                                    cleared_r;
  logic                                    seen_rows;
  logic                                    seen_hits;

  always_ff @(posedge i_clk) begin
    pair_r       <= pair_r;
    cleared_r    <= !i_rst_n || i_clear;
    seen_valid_r <= tag_valid_r;
    seen_delay_r <= tag_r;
    seen_key_r   <= tag_key;
  end

  always_comb begin
    seen_rows = !cleared_r || (s1_accept_r == '0);
    for (int slot = 0; slot < TAPS; slot++) begin
      if (!cleared_r && ((seen_valid_r[slot] != (tag_valid_r[slot] && !taken_mask[slot]))
                         || (seen_valid_r[slot] && ((seen_delay_r[slot] != tag_r[slot])
                                                    || (seen_key_r[slot] != tag_key[slot]))))) begin
        seen_rows = 1'b0;
      end
    end
    seen_hits = 1'b1;
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int slot = 0; slot < TAPS; slot++) begin
        if (s1_accept_r[lane]
            && (s1_hit_r[lane][slot] != (seen_valid_r[slot]
                                         && (seen_delay_r[slot] == s1_delay_r[lane][TAP_DELAY_W-1:0])
                                         && (seen_key_r[slot] == s1_key[lane])))) begin
          seen_hits = 1'b0;
        end
      end
    end
  end

  always_comb begin
    pair_unique = (pair_r[0] == pair_r[1]) || !tag_valid_r[pair_r[0]] || !tag_valid_r[pair_r[1]]
                  || (tag_r[pair_r[0]] != tag_r[pair_r[1]])
                  || (tag_key[pair_r[0]] != tag_key[pair_r[1]]);
    pair_onehot = 1'b1;
    for (int member = 0; member < 2; member++) begin
      for (int lane = 0; lane < LANES_IN; lane++) begin
        pair_taken[member][lane] = 1'b0;
        for (int ahead = 0; ahead < LANES_IN; ahead++) begin
          if (s1_ahead_match_r[lane][ahead] && taken_r[ahead]
              && (taken_slot_r[ahead] == pair_r[member])) begin
            pair_taken[member][lane] = 1'b1;
          end
        end
        pair_effective[member][lane] = s1_hit_r[lane][pair_r[member]] || pair_taken[member][lane];
      end
    end
    for (int lane = 0; lane < LANES_IN; lane++) begin
      if (s1_accept_r[lane] && (pair_r[0] != pair_r[1]) && pair_effective[0][lane]
          && pair_effective[1][lane]) begin
        pair_onehot = 1'b0;
      end
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_accept_valid : assert (accept_valid);
`ifdef GROUP_SLOTS
      a_slots_in_order : assert (slots_in_order);
      a_keys_in_range : assert (keys_in_range);
      a_same_key : assert (same_key);
      a_taken_last : assert (taken_last);
      a_taken_keys : assert (taken_keys);
      a_stage1_ahead : assert (stage1_ahead);
`endif
`ifdef GROUP_PAIRS
      a_tags_unique : assert (pair_unique);
      a_stage1_hits : assert (seen_hits);
      a_seen_rows : assert (seen_rows);
      a_hit_onehot : assert (pair_onehot);
`endif
`ifdef GROUP_RESULTS
      a_result_slots : assert (result_slots);
      // Proved for a free pair of slots and for every slot by the pair task
      u_hit_onehot : assume (hits_onehot);
      u_stage1_hits : assume (stage1_hits);
`endif
      c_forward_other_bin : cover (forward_other_bin);
    end
  end
`else
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hits_onehot);

  a_accept_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_valid);

  a_slots_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_in_order);

  a_keys_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_in_range);

  a_same_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) same_key);

  a_taken_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_last);

  a_taken_keys :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_keys);

  a_stage1_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage1_hits);

  a_stage1_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage1_ahead);

  a_result_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) result_slots);

  c_forward_other_bin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forward_other_bin);
`endif

endmodule
