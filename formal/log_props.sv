// =============================================================================
// log_props.sv : error log order and overflow properties
// =============================================================================

module prt_log_props
  import prt_pkg::*;
#(
    parameter int DEPTH   = 4,
    parameter int SOURCES = 4,
    parameter int COUNT_W = 3,
    parameter int DROP_W  = 3,
    parameter int PTR_W   = 2
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input log_evt_t [SOURCES-1:0]             i_push,
    input logic                               pop,
    input log_evt_t                           o_head,
    input logic     [ DROP_W-1:0]             o_dropped,
    input logic     [SOURCES-1:0]             kept,
    input logic     [SOURCES-1:0][DROP_W-1:0] offset,
    input logic     [ DROP_W-1:0]             kept_count,
    input logic     [ DROP_W-1:0]             arriving_count,
    input logic     [COUNT_W-1:0]             count_r,
    input logic     [  PTR_W-1:0]             wr_ptr_r,
    input logic     [  PTR_W-1:0]             rd_ptr_r
);

  // The proof leaves the arm and the source choice undriven, so both are free
  logic                       arm;
  logic [$clog2(SOURCES)-1:0] arm_source;

`ifndef FORMAL
  always @(posedge i_clk) begin
    arm        <= 1'($urandom);
    arm_source <= $clog2(SOURCES)'($urandom);
  end
`endif

  // ===========================================================================
  // Tracked entry
  // ===========================================================================

  logic                   tracking_r;
  log_evt_t               tracked_r;
  logic     [COUNT_W-1:0] ahead_r;
  logic                   at_head;
  int                     room;
  int                     expected_kept;

  assign at_head = tracking_r && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracking_r <= 1'b0;
      ahead_r    <= '0;
    end else if (!tracking_r) begin
      if (arm && kept[arm_source]) begin
        tracking_r <= 1'b1;
        tracked_r  <= i_push[arm_source];
        ahead_r    <= count_r - COUNT_W'(pop) + COUNT_W'(offset[arm_source]);
      end
    end else if (pop) begin
      tracking_r <= (ahead_r != '0);
      ahead_r    <= ahead_r - COUNT_W'(ahead_r != '0);
    end
  end

  assign room = DEPTH - int'(count_r);
  assign expected_kept = (int'(arriving_count) < room) ? int'(arriving_count) : room;

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_order : assert (!at_head || (o_head == tracked_r));
      a_kept : assert (!tracking_r || (ahead_r < count_r));
      a_fill : assert (int'(kept_count) == expected_kept);
      a_dropped : assert (o_dropped == arriving_count - kept_count);
      a_count_range : assert (count_r <= COUNT_W'(DEPTH));
      a_pointers : assert (PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r));
      c_last_source : cover (at_head && pop && (tracked_r.pulse == i_push[SOURCES-1].pulse));
      c_overflow : cover (tracking_r && (o_dropped != '0) && (kept_count != '0));
    end
  end
`else
  a_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) at_head |-> o_head == tracked_r);

  a_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tracking_r |-> ahead_r < count_r);

  a_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(kept_count) == expected_kept);

  a_dropped :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_dropped == arriving_count - kept_count
  );

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointers :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r)
  );

  c_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_dropped != '0 && kept_count != '0);
`endif

endmodule
