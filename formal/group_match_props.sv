// =============================================================================
// group_match_props.sv : one-hot slot hits of the grouper match
// =============================================================================

module prt_group_match_props
  import prt_pkg::*;
#(
    parameter int LANES_IN = 2
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic [LANES_IN-1:0][       TAPS-1:0] s1_hit_r,
    input logic [LANES_IN-1:0][   LANES_IN-1:0] s1_ahead_match_r,
    input logic [LANES_IN-1:0]                  s1_accept_r,
    input logic [LANES_IN-1:0]                  taken_r,
    input logic [LANES_IN-1:0][DELAY_INT_W-1:0] s1_delay_r,
    input logic [LANES_IN-1:0][     BETA_W-1:0] s1_beta_ref_r,
    input logic [    TAPS-1:0]                  tag_valid_r,
    input logic [    TAPS-1:0][TAP_DELAY_W-1:0] tag_r,
    input logic [    TAPS-1:0][     BETA_W-1:0] tag_beta_r
);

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

  // A forwarded hit while a slot holds the same delay in another bin
  always_comb begin
    forward_other_bin = 1'b0;
    for (int slot = 0; slot < TAPS; slot++) begin
      if (s1_accept_r[0] && s1_ahead_match_r[0][0] && taken_r[0] && tag_valid_r[slot]
          && (tag_r[slot] == s1_delay_r[0][TAP_DELAY_W-1:0])
          && (tag_beta_r[slot] != s1_beta_ref_r[0])) begin
        forward_other_bin = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef GROUP_HITS
      a_hit_onehot : assert (hits_onehot);
`endif
      c_forward_other_bin : cover (forward_other_bin);
    end
  end
`else
  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hits_onehot);

  c_forward_other_bin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) forward_other_bin);
`endif

endmodule
