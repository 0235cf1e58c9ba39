// =============================================================================
// prt_set_queue.sv : coefficient set queue for the taps
// =============================================================================

module prt_set_queue
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int CHANNELS = channels(BUILD),
    parameter int DEPTH = SET_QUEUE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Write side
    input  logic                          i_wr_en,
    input  logic        [TAP_INDEX_W-1:0] i_wr_slot,
    input  slot_t                         i_wr_data,
    input  logic                          i_commit,
    input  set_header_t                   i_commit_header,
    output logic                          o_full,

    // Read side, oldest set
    output logic                          o_valid,
    output set_header_t                   o_header,
    input  logic                          i_rd_en,
    input  logic        [TAP_INDEX_W-1:0] i_rd_slot,
    output slot_t                         o_rd_data,
    input  logic                          i_pop,
    output logic        [            3:0] o_count
);

  // ===========================================================================
  // Word layout
  // ===========================================================================

  // Only the channels of the build are stored, so W keeps 352 bits a slot
  // and M 1,144. Per channel the word holds W0, W1, C, B0 and B1.
  localparam int COEF_PAIR_W = $bits(coef_t);
  localparam int MOMENT_PAIR_W = $bits(moment_t);
  localparam int CHANNEL_W = 2 * COEF_PAIR_W + 3 * MOMENT_PAIR_W;
  localparam int KEY_W = 1 + TAP_DELAY_W + BETA_W + CROSS_W + ALPHA_W + MEMBERS_W;
  localparam int WORD_W = KEY_W + CHANNELS * CHANNEL_W;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int WORDS = DEPTH * TAPS;
  localparam int ADDR_W = PTR_W + TAP_INDEX_W;

  logic [WORD_W-1:0] wr_word;
  logic [WORD_W-1:0] rd_word;

  always_comb begin
    wr_word = '0;
    wr_word[0] = i_wr_data.valid;
    wr_word[1+:TAP_DELAY_W] = i_wr_data.delay;
    wr_word[1+TAP_DELAY_W+:BETA_W] = i_wr_data.beta_ref;
    wr_word[1+TAP_DELAY_W+BETA_W+:CROSS_W] = i_wr_data.crossing;
    wr_word[1+TAP_DELAY_W+BETA_W+CROSS_W+:ALPHA_W] = i_wr_data.alpha;
    wr_word[1+TAP_DELAY_W+BETA_W+CROSS_W+ALPHA_W+:MEMBERS_W] = i_wr_data.members;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      wr_word[KEY_W+ch*CHANNEL_W+:CHANNEL_W] = {
        i_wr_data.b1[ch], i_wr_data.b0[ch], i_wr_data.c[ch], i_wr_data.w1[ch], i_wr_data.w0[ch]
      };
    end
  end

  always_comb begin
    o_rd_data = '0;
    o_rd_data.valid = rd_word[0];
    o_rd_data.delay = rd_word[1+:TAP_DELAY_W];
    o_rd_data.beta_ref = rd_word[1+TAP_DELAY_W+:BETA_W];
    o_rd_data.crossing = rd_word[1+TAP_DELAY_W+BETA_W+:CROSS_W];
    o_rd_data.alpha = rd_word[1+TAP_DELAY_W+BETA_W+CROSS_W+:ALPHA_W];
    o_rd_data.members = rd_word[1+TAP_DELAY_W+BETA_W+CROSS_W+ALPHA_W+:MEMBERS_W];
    for (int ch = 0; ch < CHANNELS; ch++) begin
      {o_rd_data.b1[ch], o_rd_data.b0[ch], o_rd_data.c[ch], o_rd_data.w1[ch], o_rd_data.w0[ch]} =
          rd_word[KEY_W+ch*CHANNEL_W+:CHANNEL_W];
    end
  end

  // ===========================================================================
  // Pointers and headers
  // ===========================================================================

  logic        [  PTR_W-1:0] wr_ptr_r;
  logic        [  PTR_W-1:0] rd_ptr_r;
  logic        [COUNT_W-1:0] count_r;
  set_header_t               header_r [DEPTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_commit) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end

      if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end

      count_r <= count_r + COUNT_W'(i_commit) - COUNT_W'(i_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int set = 0; set < DEPTH; set++) begin
        header_r[set] <= '0;
      end
    end else if (i_commit) begin
      header_r[wr_ptr_r] <= i_commit_header;
    end
  end

  assign o_full   = (count_r == COUNT_W'(DEPTH));
  assign o_valid  = (count_r != '0);
  assign o_header = header_r[rd_ptr_r];
  assign o_count  = 4'(count_r);

  // ===========================================================================
  // Slot memory
  // ===========================================================================

  // Reads take the port: the writer holds its slot in a clock with a read
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_we   = i_wr_en && !i_rd_en;
  assign ram_en   = i_rd_en || ram_we;
  assign ram_addr = i_rd_en ? {rd_ptr_r, i_rd_slot} : {wr_ptr_r, i_wr_slot};

  prt_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(wr_word),
      .o_rdata(rd_word)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_yield :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_wr_en && i_rd_en));

  a_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_rd_en || i_pop) |-> o_valid);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !o_full || i_pop);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_write_quiet_on_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_wr_en && !i_commit);
`endif

endmodule
