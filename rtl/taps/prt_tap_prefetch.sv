// =============================================================================
// prt_tap_prefetch.sv : tap delay, prefetch buffer and sample selection
// =============================================================================

module prt_tap_prefetch
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int COPY_TAP = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Restart at the write point
    input logic                    i_restart,
    input logic                    i_delay_valid,
    input logic [ TAP_DELAY_W-1:0] i_delay,
    input logic [WORD_INDEX_W-1:0] i_first_word,

    // Window copy
    input  word_t                    i_bcast_word,
    input  logic  [WORD_INDEX_W-1:0] i_bcast_index,
    input  logic                     i_bcast_new,
    input  word_t                    i_read_word,
    input  logic  [WORD_INDEX_W-1:0] i_read_index,
    input  logic  [  COPY_TAP_W-1:0] i_read_tap,
    input  logic                     i_read_valid,
    output logic  [       LAG_W-1:0] o_lag,
    output logic                     o_broadcast,

    // Read point
    input logic [GROUP_INDEX_W-1:0] i_read_group,
    input logic [        AGE_W-1:0] i_age,
    input logic                     i_pending,

    // Samples at n-d and n-d-1
    output lanes_t o_x0,
    output lanes_t o_x1
);

  // ===========================================================================
  // Delay state
  // ===========================================================================

  tap_delay_t tap_r;
  tap_delay_t tap_nxt;
  logic [GROUP_DELAY_W:0] lag_base;

  always_comb begin
    tap_nxt = '0;
    tap_nxt.broadcast = 1'b1;
    if (i_delay_valid) begin
      if (BUILD == BUILD_W) begin
        tap_nxt.group_delay = GROUP_DELAY_W'(i_delay >> LANE_OFFSET_W);
        tap_nxt.lane_offset = i_delay[LANE_OFFSET_W-1:0];
      end else begin
        tap_nxt.group_delay = GROUP_DELAY_W'(i_delay);
      end
    end
    tap_nxt.broadcast = (tap_nxt.group_delay <= GROUP_DELAY_W'(BROADCAST_MAX_DELAY));
    lag_base = (GROUP_DELAY_W + 1)'(tap_nxt.group_delay) + (GROUP_DELAY_W + 1)'(LAG_BIAS)
        - (GROUP_DELAY_W + 1)'(COPY_TAP);
    if (!tap_nxt.broadcast) begin
      tap_nxt.lag = LAG_W'(lag_base >> FRAME_PHASE_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_r <= '0;
      tap_r.broadcast <= 1'b1;
    end else if (i_restart) begin
      tap_r <= tap_nxt;
    end
  end

  assign o_lag = tap_r.lag;
  assign o_broadcast = tap_r.broadcast;

  // ===========================================================================
  // Buffer fill
  // ===========================================================================

  word_t                    buffer_r    [BUFFER_WORDS];
  logic  [BUFFER_PTR_W-1:0] wr_ptr_r;
  logic  [BUFFER_PTR_W-1:0] rd_ptr_r;
  logic  [BUFFER_PTR_W-1:0] count_r;
  logic  [WORD_INDEX_W-1:0] next_word_r;
  logic                     started_r;
  logic                     push;
  logic                     pop;
  word_t                    push_word;

  function automatic logic [BUFFER_PTR_W-1:0] ring_next(input logic [BUFFER_PTR_W-1:0] ptr);
    return (ptr == BUFFER_PTR_W'(BUFFER_WORDS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Only the next word the tap needs is taken, so words of an earlier pulse
  // and reads issued before the restart fall through. Nothing is taken
  // before the first restart after reset, since nothing would pop it.
  always_comb begin
    if (!started_r) begin
      push = 1'b0;
      push_word = i_bcast_word;
    end else if (tap_r.broadcast) begin
      push = i_bcast_new && (i_bcast_index == next_word_r);
      push_word = i_bcast_word;
    end else begin
      push = i_read_valid && (i_read_tap == COPY_TAP_W'(COPY_TAP)) && (i_read_index == next_word_r);
      push_word = i_read_word;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      next_word_r <= '0;
    end else if (i_restart) begin
      started_r <= 1'b1;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r <= '0;
      next_word_r <= i_first_word;
    end else begin
      if (push) begin
        wr_ptr_r <= ring_next(wr_ptr_r);
        next_word_r <= next_word_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= ring_next(rd_ptr_r);
      end
      if (push && !pop) begin
        count_r <= count_r + 1'b1;
      end else if (pop && !push) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      buffer_r[wr_ptr_r] <= push_word;
    end
  end

  // ===========================================================================
  // Group select at the read point
  // ===========================================================================

  logic   [GROUP_INDEX_W-1:0] source_group;
  logic   [  WORD_SLOT_W-1:0] slot;
  logic                       mask_now;
  logic                       mask_prev;
  word_t                      head;
  group_t                     group_now;
  group_t                     group_prev;
  group_t                     carry_r;
  group_t                     now_r;
  group_t                     prev_r;
  logic   [LANE_OFFSET_W-1:0] lane_offset_q;

  assign source_group = i_read_group - GROUP_INDEX_W'(tap_r.group_delay);
  assign slot = source_group[WORD_SLOT_W-1:0];

  // Groups before the pulse's first group read as zero
  assign mask_now = i_pending || (i_age < AGE_W'(tap_r.group_delay));
  assign mask_prev = i_pending || (i_age <= AGE_W'(tap_r.group_delay));
  assign pop = !mask_now && (slot == WORD_SLOT_W'(WORD_GROUPS - 1));

  // The pointer never reaches 3, so that code reuses the first entry
  always_comb begin
    case (rd_ptr_r)
      BUFFER_PTR_W'(1): head = buffer_r[1];
      BUFFER_PTR_W'(2): head = buffer_r[2];
      default: head = buffer_r[0];
    endcase
  end
  assign group_now  = head[slot];
  assign group_prev = (slot == '0) ? carry_r : head[slot-1'b1];

  always_ff @(posedge i_clk) begin
    if (pop) begin
      carry_r <= group_now;
    end
    lane_offset_q <= tap_r.lane_offset;
    now_r <= mask_now ? '0 : group_now;
    prev_r <= mask_prev ? '0 : group_prev;
  end

  // ===========================================================================
  // Lane select
  // ===========================================================================

  cplx16_t [2*LANES-1:0] pair;
  lanes_t                x0_r;
  lanes_t                x1_r;

  assign pair = {now_r, prev_r};

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (BUILD == BUILD_W) begin
        x0_r[lane] <= pair[LANES+lane-int'(lane_offset_q)];
        x1_r[lane] <= pair[LANES-1+lane-int'(lane_offset_q)];
      end else begin
        x0_r[lane] <= now_r[lane];
        x1_r[lane] <= prev_r[lane];
      end
    end
  end

  assign o_x0 = x0_r;
  assign o_x1 = x1_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [WORD_INDEX_W-1:0] head_word;

  assign head_word = next_word_r - WORD_INDEX_W'(count_r);

  a_no_overflow :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    push && !i_restart |-> (count_r < BUFFER_PTR_W'(BUFFER_WORDS)) || pop
  );

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mask_now |-> (count_r != '0));

  a_head_word :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !mask_now |-> (head_word == source_group[GROUP_INDEX_W-1:WORD_SLOT_W])
  );
`endif

endmodule
