// =============================================================================
// switch_props.sv : delay and coefficient switch in one group
// =============================================================================

module prt_switch_props
  import prt_taps_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     cw_marker,
    input logic                     swap,
    input logic [GROUP_INDEX_W-1:0] group_r,
    input logic [GROUP_INDEX_W-1:0] read_group_r,
    input logic                     i_coef_switch
);

  // Group of the last CW marker, the read group one clock back and the
  // buffer exchange two clocks back
  logic [GROUP_INDEX_W-1:0] switch_group_r;
  logic [GROUP_INDEX_W-1:0] read_group_q;
  logic [              1:0] swap_q;
  logic                     marked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_group_r <= '0;
      read_group_q   <= '0;
      swap_q         <= '0;
      marked_r       <= 1'b0;
    end else begin
      if (cw_marker) begin
        switch_group_r <= group_r;
        marked_r       <= 1'b1;
      end
      read_group_q <= read_group_r;
      swap_q       <= {swap_q[0], swap};
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_swap_last_old_group :
      assert (!swap || (marked_r && (read_group_r == switch_group_r - 1'b1)));
      a_coef_two_after_swap : assert (i_coef_switch == swap_q[1]);
      a_coef_first_new_group : assert (!i_coef_switch || (read_group_q == switch_group_r));
      c_coef_switch : cover (i_coef_switch);
    end
  end
`else
  a_swap_last_old_group :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    swap |-> marked_r && (read_group_r == switch_group_r - 1'b1)
  );

  a_coef_two_after_swap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_coef_switch == swap_q[1]);

  a_coef_first_new_group :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_coef_switch |-> read_group_q == switch_group_r
  );
`endif

endmodule
