// =============================================================================
// fill_props.sv : idle buffer fill of a tap at a continuous-wave switch
// =============================================================================

module prt_fill_props
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD    = BUILD_W,
    parameter int     COPY_TAP = 0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_lead,
    input logic [GROUP_INDEX_W-1:0] i_switch_group,
    input logic                     i_delay_valid,
    input logic [  TAP_DELAY_W-1:0] i_delay,
    input logic                     i_swap,
    input logic                     active_r,
    input logic [ BUFFER_PTR_W-1:0] count_r       [BUFFERS],
    input logic [ WORD_INDEX_W-1:0] next_word_r   [BUFFERS],
    input logic                     mask_now,
    input logic [GROUP_INDEX_W-1:0] source_group
);

  // ===========================================================================
  // Word of the group before the first one that the new delay reads
  // ===========================================================================

  logic [GROUP_DELAY_W-1:0] new_delay;
  logic [GROUP_INDEX_W-1:0] before_group;
  logic [ WORD_INDEX_W-1:0] first_word_r;
  logic [ WORD_INDEX_W-1:0] idle_head;
  logic [ WORD_INDEX_W-1:0] active_head;
  logic                     reading;

  always_comb begin
    new_delay = '0;
    if (i_delay_valid) begin
      new_delay = (BUILD == BUILD_W) ? GROUP_DELAY_W'(i_delay >> LANE_OFFSET_W)
                                     : GROUP_DELAY_W'(i_delay);
    end
  end

  assign before_group = i_switch_group - GROUP_INDEX_W'(1) - GROUP_INDEX_W'(new_delay);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_word_r <= '0;
    end else if (i_lead) begin
      first_word_r <= before_group[GROUP_INDEX_W-1:WORD_SLOT_W];
    end
  end

  assign idle_head = next_word_r[!active_r] - WORD_INDEX_W'(count_r[!active_r]);
  assign active_head = next_word_r[active_r] - WORD_INDEX_W'(count_r[active_r]);
  assign reading = !mask_now;

`ifdef FORMAL
  // The proof checks tap 0 of the copy, which keeps it within the time limit
  always @(posedge i_clk) begin
    if (i_rst_n && (COPY_TAP == 0)) begin
      a_idle_first_word :
      assert (!i_swap || ((count_r[!active_r] != '0) && (idle_head == first_word_r)));
      a_read_at_head :
      assert (!reading || ((count_r[active_r] != '0)
          && (active_head == source_group[GROUP_INDEX_W-1:WORD_SLOT_W])));
      a_bound_0 : assert (count_r[0] <= BUFFER_PTR_W'(BUFFER_WORDS));
      a_bound_1 : assert (count_r[1] <= BUFFER_PTR_W'(BUFFER_WORDS));
      c_swap_filled : cover (i_swap && (count_r[!active_r] >= 2'd2));
    end
  end
`else
  a_idle_first_word :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> (count_r[!active_r] != '0) && (idle_head == first_word_r)
  );

  a_read_at_head :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    reading |-> (count_r[active_r] != '0)
        && (active_head == source_group[GROUP_INDEX_W-1:WORD_SLOT_W])
  );

  a_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (count_r[0] <= BUFFER_PTR_W'(BUFFER_WORDS)) && (count_r[1] <= BUFFER_PTR_W'(BUFFER_WORDS))
  );
`endif

endmodule
