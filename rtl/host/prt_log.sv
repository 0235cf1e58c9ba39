// =============================================================================
// prt_log.sv : error log with four pushes per clock
// =============================================================================

module prt_log
  import prt_pkg::*;
#(
    parameter int DEPTH   = LOG_DEPTH,
    parameter int SOURCES = LOG_SOURCES,
    parameter int COUNT_W = $clog2(DEPTH + 1),
    parameter int DROP_W  = $clog2(SOURCES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input log_evt_t [SOURCES-1:0] i_push,
    input logic                   i_pop,

    output log_evt_t               o_head,
    output logic     [COUNT_W-1:0] o_count,
    output logic     [ DROP_W-1:0] o_dropped,
    output logic                   o_first
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int ENTRY_W = $bits(log_evt_t) - 1;

  typedef logic [ENTRY_W-1:0] entry_t;

  // ===========================================================================
  // Placement of this clock's entries
  // ===========================================================================

  // Entries of one clock go to consecutive places in source order, which a
  // single-push FIFO cannot do, so the storage is written here directly.
  entry_t                           mem_r          [DEPTH];
  logic   [  PTR_W-1:0]             wr_ptr_r;
  logic   [  PTR_W-1:0]             rd_ptr_r;
  logic   [COUNT_W-1:0]             count_r;
  logic                             pop;
  logic   [SOURCES-1:0]             arriving;
  logic   [SOURCES-1:0]             kept;
  logic   [SOURCES-1:0][DROP_W-1:0] offset;
  logic   [ DROP_W-1:0]             kept_count;
  logic   [ DROP_W-1:0]             arriving_count;

  always_comb begin
    kept_count = '0;
    arriving_count = '0;
    for (int source = 0; source < SOURCES; source++) begin
      arriving[source] = i_push[source].valid;
      offset[source] = arriving_count;
      kept[source] = arriving[source] && (count_r + COUNT_W'(arriving_count) < COUNT_W'(DEPTH));
      arriving_count = arriving_count + DROP_W'(arriving[source]);
      kept_count = kept_count + DROP_W'(kept[source]);
    end
  end

  // ===========================================================================
  // Storage and pointers
  // ===========================================================================

  assign pop = i_pop && (count_r != '0);

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (kept[source]) begin
        mem_r[wr_ptr_r+PTR_W'(offset[source])] <= entry_t'(i_push[source]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(kept_count);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      count_r  <= count_r + COUNT_W'(kept_count) - COUNT_W'(pop);
    end
  end

  assign o_head = (count_r != '0) ? log_evt_t'({1'b1, mem_r[rd_ptr_r]}) : '0;
  assign o_count = count_r;
  assign o_dropped = arriving_count - kept_count;
  assign o_first = (count_r == '0) && (kept_count != '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointers_agree :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    PTR_W'(wr_ptr_r - rd_ptr_r) == PTR_W'(count_r)
  );

  a_drop_only_when_full :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_dropped != '0) |-> (int'(count_r) + int'(kept_count) == DEPTH)
  );
`endif

endmodule
