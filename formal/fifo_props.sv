// =============================================================================
// fifo_props.sv : FIFO order, occupancy and pointer properties
// =============================================================================

module prt_fifo_props #(
    parameter int WIDTH   = 4,
    parameter int DEPTH   = 3,
    parameter int COUNT_W = 2,
    parameter int PTR_W   = 2
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_flush,
    input logic               push,
    input logic               pop,
    input logic [  WIDTH-1:0] i_push_data,
    input logic [  WIDTH-1:0] o_pop_data,
    input logic [  PTR_W-1:0] wr_ptr_r,
    input logic [  PTR_W-1:0] rd_ptr_r,
    input logic [COUNT_W-1:0] count_r
);

  // ===========================================================================
  // Tracked word
  // ===========================================================================

  // The proof leaves arm undriven, so it is free in every clock and the
  // tracked word can be any push.
  logic arm;

`ifndef FORMAL
  always @(posedge i_clk) begin
    arm <= 1'($urandom);
  end
`endif

  logic               tracking_r;
  logic [  WIDTH-1:0] tracked_r;
  logic [COUNT_W-1:0] ahead_r;
  logic [COUNT_W-1:0] pushed_r;
  logic               tracked_out;
  int                 occupied;

  assign tracked_out = tracking_r && pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (!tracking_r) begin
      if (arm && push) begin
        tracking_r <= 1'b1;
        tracked_r  <= i_push_data;
        ahead_r    <= count_r - COUNT_W'(pop);
      end
    end else if (pop) begin
      tracking_r <= (ahead_r != '0);
      ahead_r    <= ahead_r - COUNT_W'(ahead_r != '0);
    end
  end

  // Pushes less pops since reset or flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pushed_r <= '0;
    end else begin
      pushed_r <= pushed_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign occupied = (wr_ptr_r >= rd_ptr_r) ? int'(wr_ptr_r) - int'(rd_ptr_r)
                                           : DEPTH + int'(wr_ptr_r) - int'(rd_ptr_r);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_order : assert (!tracked_out || (o_pop_data == tracked_r));
      a_kept : assert (!tracking_r || (ahead_r < count_r));
      a_count : assert (count_r == pushed_r);
      a_count_range : assert (count_r <= COUNT_W'(DEPTH));
      a_pointer_range : assert ((int'(wr_ptr_r) < DEPTH) && (int'(rd_ptr_r) < DEPTH));
      a_pointers : assert (occupied == ((int'(count_r) == DEPTH) ? 0 : int'(count_r)));
      c_full_out : cover (tracked_out && (ahead_r == '0) && (count_r == COUNT_W'(DEPTH)));
      c_deep_out : cover (tracking_r && (ahead_r == COUNT_W'(DEPTH - 1)));
    end
  end
`else
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracked_out |-> o_pop_data == tracked_r);

  a_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < count_r);

  a_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == pushed_r);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointer_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(wr_ptr_r) < DEPTH && int'(rd_ptr_r) < DEPTH
  );

  a_pointers :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    occupied == ((int'(count_r) == DEPTH) ? 0 : int'(count_r))
  );

  c_full_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tracked_out && count_r == COUNT_W'(DEPTH));
`endif

endmodule
