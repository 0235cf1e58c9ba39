// =============================================================================
// prt_coarse.sv : coarse delay memory with pulse tags
// =============================================================================

module prt_coarse
  import prt_pkg::*;
#(
    // Both builds move 128 bits per clock through the same delay
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e BUILD = BUILD_W
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic i_clk,
    input logic i_rst_n,

    input group_t           i_data,
    input logic             i_gate,
    input pulse_cmd_t       i_tag,
    input logic             i_tag_empty,
    // Only the coarse delay and CW flag of each bank are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scene_t     [1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             i_flush,

    output group_t        o_data,
    output marker_t       o_marker,
    output logic          o_idle,
    output logic    [3:0] o_tag_count
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Longest delay, the six-clock pipeline and two groups
  localparam int GROUPS = COARSE_MAX_CLOCKS + LAT_COARSE + 2;
  localparam int WORDS = GROUPS / 2;
  localparam int GROUP_ADDR_W = $clog2(GROUPS);
  localparam int WORD_ADDR_W = $clog2(WORDS);
  localparam int WORD_W = 2 * GROUP_W;
  localparam int TIME_W = 16;
  localparam int TAG_COUNT_W = $clog2(TAG_FIFO_DEPTH + 1);

  localparam logic [GROUP_ADDR_W-1:0] LAST_GROUP = GROUP_ADDR_W'(GROUPS - 1);
  localparam logic [WORD_ADDR_W-1:0] LAST_WORD = WORD_ADDR_W'(WORDS - 1);

  typedef struct packed {
    pulse_info_t             info;
    logic                    empty;
    logic                    odd;
    logic [GROUP_ADDR_W-1:0] start;
    logic [TIME_W-1:0]       release_time;
    logic                    joining;
  } tag_entry_t;

  typedef struct packed {
    logic        odd;
    pulse_info_t info;
    group_t      data;
  } stage_t;

  // ===========================================================================
  // Write address and clock count
  // ===========================================================================

  logic [GROUP_ADDR_W-1:0] wr_addr_r;
  logic [      TIME_W-1:0] time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
      time_r <= '0;
    end else begin
      wr_addr_r <= (wr_addr_r == LAST_GROUP) ? '0 : wr_addr_r + 1'b1;
      time_r <= time_r + 1'b1;
    end
  end

  // ===========================================================================
  // Word assembly
  // ===========================================================================

  group_t                   even_r;
  logic   [     WORD_W-1:0] wr_word_r;
  logic   [WORD_ADDR_W-1:0] wr_word_addr_r;
  logic                     wr_valid_r;

  always_ff @(posedge i_clk) begin
    if (!wr_addr_r[0]) begin
      even_r <= i_data;
    end else begin
      wr_word_r <= {i_data, even_r};
      wr_word_addr_r <= wr_addr_r[GROUP_ADDR_W-1:1];
    end
  end

  // Writes fall in clocks with an even write address, reads in the others
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= wr_addr_r[0];
    end
  end

  // ===========================================================================
  // Tag FIFO
  // ===========================================================================

  // A tag that finds the gate already open joins a CW run
  logic                         gate_r;
  logic       [   COARSE_W-1:0] tag_delay;
  logic       [     TIME_W-1:0] tag_release_time;
  tag_entry_t                   tag_push_data;
  logic                         tag_push_ready;
  logic                         tag_valid;
  logic                         tag_pop;
  tag_entry_t                   tag_head;
  logic       [TAG_COUNT_W-1:0] tag_count;

  assign tag_delay = i_scene[i_tag.info.bank].coarse_delay;

  // Release on the even clock before the word of the gate start is read
  assign tag_release_time = {time_r[TIME_W-1:1], 1'b0} + TIME_W'(2)
                          + TIME_W'({tag_delay[COARSE_W-1:1], 1'b0});

  always_comb begin
    tag_push_data = '0;
    tag_push_data.info = i_tag.info;
    tag_push_data.empty = i_tag_empty;
    tag_push_data.odd = tag_delay[0];
    tag_push_data.start = wr_addr_r;
    tag_push_data.release_time = tag_release_time;
    tag_push_data.joining = gate_r && !i_tag_empty;
  end

  prt_fifo #(
      .WIDTH  ($bits(tag_entry_t)),
      .DEPTH  (TAG_FIFO_DEPTH),
      .COUNT_W(TAG_COUNT_W)
  ) u_tag_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(i_tag.valid),
      .o_push_ready(tag_push_ready),
      .i_push_data (tag_push_data),
      .o_pop_valid (tag_valid),
      .i_pop_ready (tag_pop),
      .o_pop_data  (tag_head),
      .o_count     (tag_count)
  );

  // ===========================================================================
  // Gate end FIFO
  // ===========================================================================

  logic [GROUP_ADDR_W-1:0] gate_last_r;
  logic                    end_push;
  logic                    end_push_ready;
  logic                    end_valid;
  logic                    end_pop;
  logic [GROUP_ADDR_W-1:0] end_head;
  logic [ TAG_COUNT_W-1:0] end_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_r <= 1'b0;
    end else begin
      gate_r <= i_gate;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_gate) begin
      gate_last_r <= wr_addr_r;
    end
  end

  assign end_push = gate_r && !i_gate;

  prt_fifo #(
      .WIDTH  (GROUP_ADDR_W),
      .DEPTH  (TAG_FIFO_DEPTH),
      .COUNT_W(TAG_COUNT_W)
  ) u_end_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_push_valid(end_push),
      .o_push_ready(end_push_ready),
      .i_push_data (gate_last_r),
      .o_pop_valid (end_valid),
      .i_pop_ready (end_pop),
      .o_pop_data  (end_head),
      .o_count     (end_count)
  );

  // ===========================================================================
  // Release
  // ===========================================================================

  logic [TIME_W-1:0] wait_left;
  logic              release_now;

  // A tag that reaches the head late is released at once, not lost
  assign wait_left = tag_head.release_time - time_r;
  assign release_now = tag_valid && ((wait_left == '0) || wait_left[TIME_W-1]);
  assign tag_pop = release_now;

  // ===========================================================================
  // Read and select control
  // ===========================================================================

  logic                           read_on_r;
  logic                           read_on_nxt;
  logic        [ WORD_ADDR_W-1:0] rd_word_r;
  logic        [ WORD_ADDR_W-1:0] rd_word_nxt;
  logic                           pend1_r;
  logic                           pend2_r;
  pulse_info_t                    cur_info_r;
  logic                           cur_empty_r;
  logic                           cur_odd_r;
  logic        [GROUP_ADDR_W-1:0] cur_start_r;
  logic                           restart;
  logic                           ram_re;
  logic                           start_now;

  logic                           sel_play_r;
  logic                           sel_play_nxt;
  logic                           sel_mark_r;
  logic                           sel_mark_nxt;
  logic        [GROUP_ADDR_W-1:0] sel_addr_r;
  logic        [GROUP_ADDR_W-1:0] sel_addr_nxt;
  logic                           sel_last;

  assign ram_re = read_on_r && wr_addr_r[0];

  // An even gate start is selected two clocks after the release, an odd one
  // three, since it sits in the upper half of the word read for both
  assign start_now = (pend1_r && !cur_start_r[0]) || (pend2_r && cur_start_r[0]);
  assign sel_last = sel_play_r && end_valid && (sel_addr_r == end_head);
  // A pulse cut short by the next release still gives up its gate end. A tag
  // that joins a CW run leaves the read running and only places its marker.
  assign restart = release_now && !tag_head.joining;
  assign end_pop = sel_last || (restart && sel_play_r && end_valid);

  always_comb begin
    read_on_nxt  = read_on_r;
    rd_word_nxt  = rd_word_r;
    sel_play_nxt = sel_play_r;
    sel_mark_nxt = 1'b0;
    sel_addr_nxt = sel_addr_r;

    if (ram_re) begin
      rd_word_nxt = (rd_word_r == LAST_WORD) ? '0 : rd_word_r + 1'b1;
    end

    if (sel_play_r) begin
      sel_addr_nxt = (sel_addr_r == LAST_GROUP) ? '0 : sel_addr_r + 1'b1;
    end

    if (sel_last) begin
      sel_play_nxt = 1'b0;
      read_on_nxt  = 1'b0;
    end

    if (start_now) begin
      sel_mark_nxt = 1'b1;
      sel_play_nxt = !cur_empty_r;
      sel_addr_nxt = cur_start_r;
    end

    if (restart) begin
      read_on_nxt  = !tag_head.empty;
      rd_word_nxt  = tag_head.start[GROUP_ADDR_W-1:1];
      sel_play_nxt = 1'b0;
    end

    if (i_flush) begin
      read_on_nxt  = 1'b0;
      sel_play_nxt = 1'b0;
      sel_mark_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_on_r <= 1'b0;
      pend1_r <= 1'b0;
      pend2_r <= 1'b0;
      sel_play_r <= 1'b0;
      sel_mark_r <= 1'b0;
    end else begin
      read_on_r <= read_on_nxt;
      pend1_r <= release_now && !i_flush;
      pend2_r <= pend1_r && !i_flush;
      sel_play_r <= sel_play_nxt;
      sel_mark_r <= sel_mark_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_word_r  <= rd_word_nxt;
    sel_addr_r <= sel_addr_nxt;
    if (release_now) begin
      cur_info_r  <= tag_head.info;
      cur_empty_r <= tag_head.empty;
      cur_odd_r   <= tag_head.odd;
      cur_start_r <= tag_head.start;
    end
  end

  // ===========================================================================
  // Delay memory
  // ===========================================================================

  logic [WORD_ADDR_W-1:0] ram_addr;
  logic [     WORD_W-1:0] ram_rdata;
  logic                   ram_en;

  // The enable flops are unknown until the first reset edge, so reset gates
  // the RAM to keep it from being written in reset
  assign ram_en   = i_rst_n && (wr_valid_r || ram_re);
  assign ram_addr = wr_valid_r ? wr_word_addr_r : rd_word_r;

  prt_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (wr_valid_r),
      .i_addr (ram_addr),
      .i_wdata(wr_word_r),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Select, parity delay and output
  // ===========================================================================

  stage_t  sel_data;
  stage_t  stage1_r;
  stage_t  stage2_r;
  logic    stage1_active_r;
  logic    stage1_mark_r;
  logic    stage2_active_r;
  logic    stage2_mark_r;
  logic    pick_stage2;
  logic    pick_stage1;
  group_t  out_data_nxt;
  marker_t out_marker_nxt;
  group_t  out_data_r;
  marker_t out_marker_r;
  logic    out_active_r;

  always_comb begin
    sel_data.odd  = cur_odd_r;
    sel_data.info = cur_info_r;
    sel_data.data = '0;
    if (sel_play_r) begin
      sel_data.data = sel_addr_r[0] ? ram_rdata[WORD_W-1:GROUP_W] : ram_rdata[GROUP_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_r <= sel_data;
    stage2_r <= stage1_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage1_active_r <= 1'b0;
      stage1_mark_r   <= 1'b0;
      stage2_active_r <= 1'b0;
      stage2_mark_r   <= 1'b0;
    end else begin
      stage1_active_r <= sel_play_r || sel_mark_r;
      stage1_mark_r   <= sel_mark_r;
      stage2_active_r <= stage1_active_r;
      stage2_mark_r   <= stage1_mark_r;
    end
  end

  // An odd delay reads one clock early and takes the extra register
  assign pick_stage2 = stage2_active_r && stage2_r.odd;
  assign pick_stage1 = stage1_active_r && !stage1_r.odd;

  always_comb begin
    out_data_nxt   = '0;
    out_marker_nxt = '0;
    if (pick_stage2) begin
      out_data_nxt = stage2_r.data;
      out_marker_nxt.valid = stage2_mark_r;
      out_marker_nxt.info = stage2_r.info;
    end else if (pick_stage1) begin
      out_data_nxt = stage1_r.data;
      out_marker_nxt.valid = stage1_mark_r;
      out_marker_nxt.info = stage1_r.info;
    end
    if (i_flush) begin
      out_data_nxt   = '0;
      out_marker_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_data_r   <= '0;
      out_marker_r <= '0;
      out_active_r <= 1'b0;
    end else begin
      out_data_r   <= out_data_nxt;
      out_marker_r <= out_marker_nxt;
      out_active_r <= (pick_stage2 || pick_stage1) && !i_flush;
    end
  end

  assign o_data = out_data_r;
  assign o_marker = out_marker_r;
  assign o_tag_count = 4'(tag_count);

  assign o_idle = (tag_count == '0) && !pend1_r && !pend2_r && !sel_play_r && !sel_mark_r
               && !stage1_active_r && !pick_stage2 && !out_active_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_tag_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.valid |-> tag_push_ready);

  a_end_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_push |-> end_push_ready);

  a_tag_count :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_tag_count <= 4'(SETS_IN_FLIGHT_MAX + 1)
  );

  a_ends_behind_tags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_count <= tag_count + 1'b1);

  a_tag_with_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.valid && !i_tag_empty |-> i_gate);

  a_empty_tag_no_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tag.valid && i_tag_empty |-> !i_gate);

  // Only a tag of a CW bank may find the gate open, so a pulsed tag never
  // joins the run of a CW scene
  a_pulsed_tag_not_joining :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_tag.valid && !i_tag_empty && !i_scene[i_tag.info.bank].cw_mode |-> !gate_r
  );

  a_release_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_now |-> wait_left == '0);

  a_read_ends_before_release :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    restart |-> (!sel_play_r || sel_last) && !pend1_r && !(pend2_r && cur_start_r[0])
  );

  // A joining tag keeps the run's delay, so its first group is the next one
  // that the running read selects
  logic [GROUP_ADDR_W-1:0] sel_addr_next;
  logic                    cur_joining_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_joining_r <= 1'b0;
    end else if (release_now) begin
      cur_joining_r <= tag_head.joining;
    end
  end

  assign sel_addr_next = (sel_addr_r == LAST_GROUP) ? '0 : sel_addr_r + 1'b1;

  a_join_same_delay :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    release_now && tag_head.joining |-> sel_play_r && (tag_head.odd == cur_odd_r) && !sel_last
  );

  a_join_in_step :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    start_now && cur_joining_r |-> sel_play_r && (sel_addr_next == cur_start_r)
  );

  a_end_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sel_play_r && !end_valid |-> gate_r);

  a_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pick_stage2 && pick_stage1));

  a_marker_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_marker.valid |=> !o_marker.valid);

  a_marker_no_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_marker.set_present);
`endif

endmodule
