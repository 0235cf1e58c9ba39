// =============================================================================
// set_queue_props.sv : set queue order and slot data properties
// =============================================================================

module prt_set_queue_props
  import prt_pkg::*;
#(
    parameter int DEPTH   = 2,
    parameter int PTR_W   = 1,
    parameter int COUNT_W = 2,
    parameter int WORD_W  = 86
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_flush,
    input logic                          i_wr_en,
    input logic        [TAP_INDEX_W-1:0] i_wr_slot,
    input logic                          i_commit,
    input set_header_t                   i_commit_header,
    input logic                          o_full,
    input logic                          o_valid,
    input set_header_t                   o_header,
    input logic                          i_rd_en,
    input logic        [TAP_INDEX_W-1:0] i_rd_slot,
    input logic                          i_pop,
    input logic        [     WORD_W-1:0] wr_word,
    input logic        [     WORD_W-1:0] rd_word,
    input logic                          ram_we,
    input logic        [    COUNT_W-1:0] count_r,
    input logic        [      PTR_W-1:0] wr_ptr_r,
    input logic        [      PTR_W-1:0] rd_ptr_r,
    input set_header_t                   header_r       [DEPTH]
);

  // The proof leaves both arm signals undriven, so they are free
  logic arm_header;
  logic arm_slot;

`ifndef FORMAL
  always @(posedge i_clk) begin
    arm_header <= 1'($urandom);
    arm_slot   <= 1'($urandom);
  end
`endif

  // ===========================================================================
  // Tracked header
  // ===========================================================================

  logic                      header_tracking_r;
  set_header_t               header_tracked_r;
  logic        [COUNT_W-1:0] header_ahead_r;
  logic                      header_at_head;

  assign header_at_head = header_tracking_r && (header_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      header_tracking_r <= 1'b0;
      header_ahead_r    <= '0;
    end else if (!header_tracking_r) begin
      if (arm_header && i_commit) begin
        header_tracking_r <= 1'b1;
        header_tracked_r  <= i_commit_header;
        header_ahead_r    <= count_r - COUNT_W'(i_pop);
      end
    end else if (i_pop) begin
      header_tracking_r <= (header_ahead_r != '0);
      header_ahead_r    <= header_ahead_r - COUNT_W'(header_ahead_r != '0);
    end
  end

  // ===========================================================================
  // Tracked slot write
  // ===========================================================================

  // Writing while the set is built, then queued with a number of sets ahead
  logic                   slot_writing_r;
  logic                   slot_queued_r;
  logic [TAP_INDEX_W-1:0] slot_r;
  logic [     WORD_W-1:0] slot_word_r;
  logic [    COUNT_W-1:0] slot_ahead_r;
  logic                   slot_read;
  logic                   slot_check_r;

  assign slot_read = slot_queued_r && (slot_ahead_r == '0) && i_rd_en && (i_rd_slot == slot_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_writing_r <= 1'b0;
      slot_queued_r  <= 1'b0;
      slot_ahead_r   <= '0;
    end else begin
      if (!slot_writing_r && !slot_queued_r && arm_slot && ram_we) begin
        slot_writing_r <= !i_commit;
        slot_queued_r  <= i_commit;
        slot_r         <= i_wr_slot;
        slot_word_r    <= wr_word;
        slot_ahead_r   <= count_r - COUNT_W'(i_pop);
      end else if (slot_writing_r) begin
        if (ram_we && (i_wr_slot == slot_r)) begin
          slot_word_r <= wr_word;
        end
        if (i_commit) begin
          slot_writing_r <= 1'b0;
          slot_queued_r  <= 1'b1;
          slot_ahead_r   <= count_r - COUNT_W'(i_pop);
        end
      end else if (slot_queued_r && i_pop) begin
        slot_queued_r <= (slot_ahead_r != '0);
        slot_ahead_r  <= slot_ahead_r - COUNT_W'(slot_ahead_r != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_check_r <= 1'b0;
    end else begin
      slot_check_r <= slot_read;
    end
  end

  // ===========================================================================
  // Queue state
  // ===========================================================================

  // The pointers are count apart, and a tracked header sits in the entry that
  // its place in the queue names. With these the proof is inductive.
  logic [PTR_W-1:0] header_entry;
  logic [PTR_W-1:0] slot_set;
  logic             pointers_apart;
  logic             header_stored;

  assign header_entry   = rd_ptr_r + PTR_W'(header_ahead_r);
  assign slot_set       = slot_writing_r ? wr_ptr_r : rd_ptr_r + PTR_W'(slot_ahead_r);
  assign pointers_apart = (wr_ptr_r == rd_ptr_r + PTR_W'(count_r));
  assign header_stored  = !header_tracking_r || (header_r[header_entry] == header_tracked_r);

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_header_order : assert (!header_at_head || (o_valid && (o_header == header_tracked_r)));
      a_header_kept : assert (!header_tracking_r || (header_ahead_r < count_r));
      a_slot_data : assert (!slot_check_r || (rd_word == slot_word_r));
      a_slot_kept : assert (!slot_queued_r || (slot_ahead_r < count_r));
      a_exclusive : assert (!(ram_we && i_rd_en));
      a_no_overflow : assert (count_r <= COUNT_W'(DEPTH));
      a_pointers_apart : assert (pointers_apart);
      a_header_stored : assert (header_stored);
      a_slot_one_state : assert (!(slot_writing_r && slot_queued_r));
      c_slot_checked : cover (slot_check_r && (count_r == COUNT_W'(DEPTH)));
      c_header_last : cover (header_at_head && i_pop && (count_r == COUNT_W'(DEPTH)));
    end
  end
`else
  a_header_order :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    header_at_head |-> o_valid && o_header == header_tracked_r
  );

  a_header_kept :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    header_tracking_r |-> header_ahead_r < count_r
  );

  a_slot_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_read |=> rd_word == slot_word_r);

  a_slot_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_queued_r |-> slot_ahead_r < count_r);

  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_we && i_rd_en));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_pointers_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers_apart);

  a_header_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_stored);

  a_slot_one_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(slot_writing_r && slot_queued_r));

  c_slot_checked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) slot_read && count_r == COUNT_W'(DEPTH));
`endif

endmodule
