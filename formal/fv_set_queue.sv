// =============================================================================
// fv_set_queue.sv : proof harness for the coefficient set queue
// =============================================================================

module fv_set_queue
  import prt_pkg::*;
#(
    parameter int DEPTH  = 2,
    parameter int STIM_W = 512
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  // ===========================================================================
  // Start in reset
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // ===========================================================================
  // Writer and reader as prt_group and prt_taps drive them
  // ===========================================================================

  logic                          flush;
  logic                          wr_en;
  logic        [TAP_INDEX_W-1:0] wr_slot;
  slot_t                         wr_data;
  logic                          commit;
  set_header_t                   commit_header;
  logic                          full;
  logic                          valid;
  set_header_t                   header;
  logic                          rd_en;
  logic        [TAP_INDEX_W-1:0] rd_slot;
  slot_t                         rd_data;
  logic                          pop;
  logic        [            3:0] count;

  // The writer fills a set only while the queue has room and yields to reads
  assign rd_en         = i_stim[0] && valid;
  assign pop           = i_stim[1] && i_stim[2] && valid;
  assign wr_en         = i_stim[3] && !full && !rd_en;
  assign commit        = wr_en && i_stim[4];
  assign flush         = (&i_stim[10:5]) && !wr_en;
  assign rd_slot       = i_stim[15:11];
  assign wr_slot       = i_stim[20:16];
  assign commit_header = set_header_t'(i_stim[21+:$bits(set_header_t)]);

  // Build W stores channel 0 only, so only its fields are driven
  localparam int FIELDS_LSB = 21 + $bits(set_header_t);

  always_comb begin
    wr_data = '0;
    {wr_data.valid, wr_data.delay, wr_data.beta_ref, wr_data.b1[0], wr_data.b0[0], wr_data.c[0],
     wr_data.w1[0], wr_data.w0[0]} = i_stim[FIELDS_LSB+:1+TAP_DELAY_W+BETA_W+3*$bits(moment_t)+
        2*$bits(coef_t)];
  end

  prt_set_queue #(
      .BUILD(BUILD_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (flush),
      .i_wr_en        (wr_en),
      .i_wr_slot      (wr_slot),
      .i_wr_data      (wr_data),
      .i_commit       (commit),
      .i_commit_header(commit_header),
      .o_full         (full),
      .o_valid        (valid),
      .o_header       (header),
      .i_rd_en        (rd_en),
      .i_rd_slot      (rd_slot),
      .o_rd_data      (rd_data),
      .i_pop          (pop),
      .o_count        (count)
  );

  // The tracked slot write is one to the word that the RAM abstraction keeps
`ifdef FORMAL
  always @(*) begin
    if (u_queue.u_set_queue_props.arm_slot) begin
      assume (u_queue.ram_addr == u_queue.u_ram.watched_r);
    end
  end

  // The kept word is the tracked slot, at its set's place in the queue. This
  // ties the abstraction to the tracker, so it is checked in the proof only.
  logic kept_slot;

  assign kept_slot = !(u_queue.u_set_queue_props.slot_writing_r
                       || u_queue.u_set_queue_props.slot_queued_r)
                     || ((u_queue.u_ram.watched_r == {u_queue.u_set_queue_props.slot_set,
                                                      u_queue.u_set_queue_props.slot_r})
                         && (u_queue.u_ram.stored_r == u_queue.u_set_queue_props.slot_word_r));

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_kept_slot : assert (kept_slot);
    end
  end
`endif

endmodule
