// =============================================================================
// prt_tap_prefetch.sv : tap delay, prefetch buffers and sample selection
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

    // Continuous-wave lead, main lag change and buffer exchange
    input logic                     i_lead,
    input logic [GROUP_INDEX_W-1:0] i_switch_group,
    input logic                     i_main_switch,
    input logic                     i_swap,
    input logic                     i_unmasked,

    // Window copy
    input  word_t                    i_bcast_word,
    input  logic  [WORD_INDEX_W-1:0] i_bcast_index,
    input  logic                     i_bcast_new,
    input  word_t                    i_read_word,
    input  logic  [WORD_INDEX_W-1:0] i_read_index,
    input  logic  [  COPY_TAP_W-1:0] i_read_tap,
    input  logic                     i_read_buffer,
    input  logic                     i_read_valid,
    input  word_t                    i_spare_word,
    input  logic  [WORD_INDEX_W-1:0] i_spare_index,
    input  logic  [  COPY_TAP_W-1:0] i_spare_tap,
    input  logic                     i_spare_valid,
    output logic  [       LAG_W-1:0] o_lag,
    output logic                     o_broadcast,
    output logic                     o_main_buffer,
    output logic                     o_spare_request,
    output logic  [WORD_INDEX_W-1:0] o_spare_word,

    // Read point
    input logic [GROUP_INDEX_W-1:0] i_read_group,
    input logic [        AGE_W-1:0] i_age,
    input logic                     i_pending,

    // Samples at n-d and n-d-1
    output lanes_t o_x0,
    output lanes_t o_x1
);

  // ===========================================================================
  // Delay states
  // ===========================================================================

  function automatic tap_delay_t tap_delay(input logic valid, input logic [TAP_DELAY_W-1:0] delay);
    tap_delay_t                   result;
    logic       [GROUP_DELAY_W:0] lag_base;
    result = '0;
    if (valid) begin
      if (BUILD == BUILD_W) begin
        result.group_delay = GROUP_DELAY_W'(delay >> LANE_OFFSET_W);
        result.lane_offset = delay[LANE_OFFSET_W-1:0];
      end else begin
        result.group_delay = GROUP_DELAY_W'(delay);
      end
    end
    result.broadcast = (result.group_delay <= GROUP_DELAY_W'(BROADCAST_MAX_DELAY));
    lag_base = (GROUP_DELAY_W + 1)'(result.group_delay) + (GROUP_DELAY_W + 1)'(LAG_BIAS)
        - (GROUP_DELAY_W + 1)'(COPY_TAP);
    if (!result.broadcast) begin
      result.lag = LAG_W'(lag_base >> FRAME_PHASE_W);
    end
    return result;
  endfunction

  // Read point delay, main slot lag and the idle buffer's next delay
  tap_delay_t             tap_r;
  logic       [LAG_W-1:0] main_lag_r;
  logic                   main_broadcast_r;
  tap_delay_t             idle_tap_r;
  tap_delay_t             tap_nxt;

  assign tap_nxt = tap_delay(i_delay_valid, i_delay);

  logic active_r;
  logic main_buffer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_r <= '0;
      tap_r.broadcast <= 1'b1;
      main_lag_r <= '0;
      main_broadcast_r <= 1'b1;
      idle_tap_r <= '0;
      idle_tap_r.broadcast <= 1'b1;
      active_r <= 1'b0;
      main_buffer_r <= 1'b0;
    end else begin
      if (i_restart) begin
        tap_r <= tap_nxt;
        main_lag_r <= tap_nxt.lag;
        main_broadcast_r <= tap_nxt.broadcast;
      end
      if (i_lead) begin
        idle_tap_r <= tap_nxt;
        main_lag_r <= tap_r.lag;
        main_broadcast_r <= tap_r.broadcast;
        main_buffer_r <= active_r;
      end
      if (i_main_switch) begin
        main_lag_r <= idle_tap_r.lag;
        main_broadcast_r <= idle_tap_r.broadcast;
        main_buffer_r <= !active_r;
      end
      if (i_swap) begin
        tap_r <= idle_tap_r;
        active_r <= !active_r;
      end
    end
  end

  assign o_lag = main_lag_r;
  assign o_broadcast = main_broadcast_r;
  assign o_main_buffer = main_buffer_r;


  // ===========================================================================
  // First word of the new delay
  // ===========================================================================

  // The word of the group just before the first one that the new delay
  // reads, which the first read needs as its previous group
  logic [WORD_INDEX_W-1:0] lead_word;

  assign lead_word = WORD_INDEX_W'((i_switch_group - GROUP_INDEX_W'(1)
      - GROUP_INDEX_W'(tap_nxt.group_delay)) >> WORD_SLOT_W);

  // ===========================================================================
  // Buffers
  // ===========================================================================

  logic  [BUFFER_PTR_W-1:0] wr_ptr_r     [BUFFERS];
  logic  [BUFFER_PTR_W-1:0] rd_ptr_r     [BUFFERS];
  logic  [BUFFER_PTR_W-1:0] count_r      [BUFFERS];
  logic  [WORD_INDEX_W-1:0] next_word_r  [BUFFERS];
  logic  [     BUFFERS-1:0] started_r;
  logic  [     BUFFERS-1:0] filling_r;
  logic                     spare_open_r;
  logic  [     BUFFERS-1:0] push;
  logic  [     BUFFERS-1:0] pop;
  logic  [     BUFFERS-1:0] restart;
  word_t                    push_word    [BUFFERS];
  word_t                    head         [BUFFERS];

  function automatic logic [BUFFER_PTR_W-1:0] ring_next(input logic [BUFFER_PTR_W-1:0] ptr);
    return (ptr == BUFFER_PTR_W'(BUFFER_WORDS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Only the next word a buffer needs is taken, so words of an earlier set
  // and reads issued for the other buffer fall through. Read data wins over
  // the broadcast, and the idle buffer takes at most three words before the
  // exchange from the broadcast and its spare reads.
  logic main_read;
  logic spare_read;

  assign main_read  = i_read_valid && (i_read_tap == COPY_TAP_W'(COPY_TAP));
  assign spare_read = i_spare_valid && (i_spare_tap == COPY_TAP_W'(COPY_TAP));

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      logic is_active;
      logic fill_open;
      is_active = (active_r == 1'(b));
      fill_open = !is_active && filling_r[b] && (count_r[b] != BUFFER_PTR_W'(BUFFER_WORDS));
      restart[b] = (i_restart && is_active) || (i_lead && !is_active);
      push[b] = 1'b0;
      push_word[b] = i_read_word;
      if (started_r[b]) begin
        if (main_read && (i_read_buffer == 1'(b)) && (i_read_index == next_word_r[b])) begin
          push[b] = 1'b1;
          push_word[b] = i_read_word;
        end else if (spare_read && fill_open && (i_spare_index == next_word_r[b])) begin
          push[b] = 1'b1;
          push_word[b] = i_spare_word;
        end else if (i_bcast_new && (i_bcast_index == next_word_r[b])
                     && ((is_active && tap_r.broadcast) || fill_open)) begin
          push[b] = 1'b1;
          push_word[b] = i_bcast_word;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (!i_rst_n) begin
        started_r[b] <= 1'b0;
        filling_r[b] <= 1'b0;
        wr_ptr_r[b] <= '0;
        rd_ptr_r[b] <= '0;
        count_r[b] <= '0;
        next_word_r[b] <= '0;
      end else if (restart[b]) begin
        started_r[b] <= 1'b1;
        filling_r[b] <= i_lead && (active_r != 1'(b));
        wr_ptr_r[b] <= '0;
        rd_ptr_r[b] <= '0;
        count_r[b] <= '0;
        next_word_r[b] <= (i_lead && (active_r != 1'(b))) ? lead_word : i_first_word;
      end else begin
        if (push[b]) begin
          wr_ptr_r[b] <= ring_next(wr_ptr_r[b]);
          next_word_r[b] <= next_word_r[b] + 1'b1;
        end
        if (pop[b]) begin
          rd_ptr_r[b] <= ring_next(rd_ptr_r[b]);
        end
        if (push[b] && !pop[b]) begin
          count_r[b] <= count_r[b] + 1'b1;
        end else if (pop[b] && !push[b]) begin
          count_r[b] <= count_r[b] - 1'b1;
        end
        if (i_swap) begin
          filling_r[b] <= 1'b0;
        end
      end
    end
  end

  // One array per buffer keeps each under the flop array limit of synthesis
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    word_t entry_r[BUFFER_WORDS];

    always_ff @(posedge i_clk) begin
      if (push[b]) begin
        entry_r[wr_ptr_r[b]] <= push_word[b];
      end
    end

    // The pointer never reaches 3, so that code reuses the first entry
    always_comb begin
      case (rd_ptr_r[b])
        BUFFER_PTR_W'(1): head[b] = entry_r[1];
        BUFFER_PTR_W'(2): head[b] = entry_r[2];
        default: head[b] = entry_r[0];
      endcase
    end
  end

  // Spare requests stop when the main slots take over the new delay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_open_r <= 1'b0;
    end else if (i_lead) begin
      spare_open_r <= 1'b1;
    end else if (i_main_switch) begin
      spare_open_r <= 1'b0;
    end
  end

  assign o_spare_request = spare_open_r && filling_r[!active_r]
      && (count_r[!active_r] != BUFFER_PTR_W'(BUFFER_WORDS));
  assign o_spare_word = next_word_r[!active_r];

  // ===========================================================================
  // Group select at the read point
  // ===========================================================================

  logic   [GROUP_INDEX_W-1:0] source_group;
  logic   [GROUP_INDEX_W-1:0] idle_source_group;
  logic   [  WORD_SLOT_W-1:0] slot;
  logic                       mask_now;
  logic                       mask_prev;
  logic                       pre_pop;
  word_t                      active_head;
  group_t                     group_now;
  group_t                     group_prev;
  group_t                     carry_r;
  group_t                     now_r;
  group_t                     prev_r;
  logic   [LANE_OFFSET_W-1:0] lane_offset_q;

  assign source_group = i_read_group - GROUP_INDEX_W'(tap_r.group_delay);
  assign idle_source_group = i_read_group - GROUP_INDEX_W'(idle_tap_r.group_delay);
  assign slot = source_group[WORD_SLOT_W-1:0];
  assign active_head = head[active_r];

  // Groups before the pulse's first group read as zero, except in CW
  assign mask_now = !i_unmasked && (i_pending || (i_age < AGE_W'(tap_r.group_delay)));
  assign mask_prev = !i_unmasked && (i_pending || (i_age <= AGE_W'(tap_r.group_delay)));

  // In the clock before the exchange the new delay's previous group may end
  // the idle buffer's first word, which then leaves for the carry
  assign pre_pop = i_swap && (idle_source_group[WORD_SLOT_W-1:0] == WORD_SLOT_W'(WORD_GROUPS - 1));

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (active_r == 1'(b)) begin
        pop[b] = !mask_now && (slot == WORD_SLOT_W'(WORD_GROUPS - 1));
      end else begin
        pop[b] = pre_pop;
      end
    end
  end

  assign group_now  = active_head[slot];
  assign group_prev = (slot == '0) ? carry_r : active_head[slot-1'b1];

  always_ff @(posedge i_clk) begin
    if (pre_pop) begin
      carry_r <= head[!active_r][WORD_GROUPS-1];
    end else if (pop[active_r]) begin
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
  logic [WORD_INDEX_W-1:0] idle_head_word;

  assign head_word = next_word_r[active_r] - WORD_INDEX_W'(count_r[active_r]);
  assign idle_head_word = next_word_r[!active_r] - WORD_INDEX_W'(count_r[!active_r]);

  for (genvar b = 0; b < BUFFERS; b++) begin : g_check
    a_no_overflow :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      push[b] && !restart[b] |-> (count_r[b] < BUFFER_PTR_W'(BUFFER_WORDS)) || pop[b]
    );
  end

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !mask_now |-> (count_r[active_r] != '0));

  a_head_word :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !mask_now |-> (head_word == source_group[GROUP_INDEX_W-1:WORD_SLOT_W])
  );

  // In the clock before the exchange the idle buffer holds the word of the
  // new delay's previous group, and one more when that group ends its word
  a_idle_ready :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_swap |-> (count_r[!active_r] != '0)
        && (idle_head_word == idle_source_group[GROUP_INDEX_W-1:WORD_SLOT_W])
        && (!pre_pop || (count_r[!active_r] > BUFFER_PTR_W'(1))
            || (push[!active_r] && (next_word_r[!active_r] == idle_head_word + 1'b1)))
  );

  a_one_control :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !(i_restart && (i_lead || i_swap || i_main_switch))
  );

  a_lead_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lead |-> !i_swap && !i_main_switch);
`endif

endmodule
