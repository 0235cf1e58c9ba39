// =============================================================================
// fv_spare.sv : proof harness for the window spare-slot reads
// =============================================================================

module fv_spare
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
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
  // Word assembly and frame phase
  // ===========================================================================

  // A word completes every 8 clocks, so that the write of an even word takes
  // access phase 0 and that of an odd word phase 8. The phase and frame
  // number start anywhere, taken in reset.
  localparam int OFFSET_W = 8;
  localparam int LAG_SMALL_W = 7;

  logic [FRAME_PHASE_W-1:0] phase_r;
  logic [FRAME_PHASE_W-1:0] access_phase;
  logic [   COPY_TAP_W-1:0] frame_r;
  logic [ WORD_INDEX_W-2:0] pair_r;
  logic [  BANK_ADDR_W-1:0] addr_r;
  logic [ WORD_INDEX_W-1:0] last_index_r;
  logic                     word_new;
  logic                     word_odd;
  logic [ WORD_INDEX_W-1:0] word_index;

  assign access_phase = phase_r + 1'b1;
  assign word_new = (phase_r[WORD_SLOT_W-1:0] == '1);
  assign word_odd = !phase_r[FRAME_PHASE_W-1];
  assign word_index = {pair_r, word_odd};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r      <= i_stim[0+:FRAME_PHASE_W];
      frame_r      <= i_stim[8+:COPY_TAP_W];
      pair_r       <= '0;
      addr_r       <= '0;
      last_index_r <= '0;
    end else begin
      phase_r <= phase_r + 1'b1;
      if (access_phase == FRAME_PHASE_W'(WORD_GROUPS + 1)) begin
        frame_r <= frame_r + 1'b1;
      end
      if (word_new) begin
        last_index_r <= word_index;
        if (word_odd) begin
          pair_r <= pair_r + 1'b1;
          addr_r <= (addr_r == BANK_ADDR_W'(BANK_WORDS - 1)) ? '0 : addr_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Spare owner of the next access
  // ===========================================================================

  spare_owner_t owner;

  always_comb begin
    owner = '0;
    if (access_phase >= FRAME_PHASE_W'(WORD_GROUPS + 1)) begin
      owner.valid = 1'b1;
      owner.bank  = 1'b0;
      owner.tap   = COPY_TAP_W'(access_phase - FRAME_PHASE_W'(WORD_GROUPS + 1)) - frame_r;
    end else if ((access_phase >= FRAME_PHASE_W'(1)) &&
                 (access_phase < FRAME_PHASE_W'(WORD_GROUPS))) begin
      owner.valid = 1'b1;
      owner.bank  = 1'b1;
      owner.tap   = COPY_TAP_W'(access_phase - FRAME_PHASE_W'(1)) - frame_r;
    end
  end

  // ===========================================================================
  // Tap requests
  // ===========================================================================

  // Lags stay below the bank depth and spare words lie at most 255 words
  // behind the broadcast, as the prefetch keeps them. Everything else is free.
  logic [COPY_TAPS-1:0][       LAG_W-1:0] lag;
  logic [COPY_TAPS-1:0][WORD_INDEX_W-1:0] spare_word;

  always_comb begin
    for (int tap = 0; tap < COPY_TAPS; tap++) begin
      lag[tap] = LAG_W'(i_stim[16+tap*LAG_SMALL_W+:LAG_SMALL_W]);
      spare_word[tap] = last_index_r - WORD_INDEX_W'(i_stim[80+tap*OFFSET_W+:OFFSET_W]);
    end
  end

  // ===========================================================================
  // Window copy
  // ===========================================================================

  word_t                    bcast_word;
  logic  [WORD_INDEX_W-1:0] bcast_index;
  logic                     bcast_new;
  word_t                    read_word;
  logic  [WORD_INDEX_W-1:0] read_index;
  logic  [  COPY_TAP_W-1:0] read_tap;
  logic                     read_buffer;
  logic                     read_valid;
  word_t                    spare_read_word;
  logic  [WORD_INDEX_W-1:0] spare_read_index;
  logic  [  COPY_TAP_W-1:0] spare_read_tap;
  logic                     spare_read_valid;

  prt_window u_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word       (word_t'(i_stim[160+:64])),
      .i_word_index (word_index),
      .i_word_addr  (addr_r),
      .i_word_new   (word_new),
      .i_phase      (phase_r),
      .i_lag        (lag),
      .i_broadcast  (i_stim[144+:COPY_TAPS]),
      .i_main_buffer(i_stim[152+:COPY_TAPS]),
      .i_spare_owner(owner),
      .i_spare_valid(i_stim[224+:COPY_TAPS]),
      .i_spare_word (spare_word),
      .o_bcast_word (bcast_word),
      .o_bcast_index(bcast_index),
      .o_bcast_new  (bcast_new),
      .o_read_word  (read_word),
      .o_read_index (read_index),
      .o_read_tap   (read_tap),
      .o_read_buffer(read_buffer),
      .o_read_valid (read_valid),
      .o_spare_word (spare_read_word),
      .o_spare_index(spare_read_index),
      .o_spare_tap  (spare_read_tap),
      .o_spare_valid(spare_read_valid)
  );

  logic unused_outputs;

  assign unused_outputs = ^{bcast_word, bcast_index, bcast_new, read_word, read_index, read_tap,
                            read_buffer, read_valid, spare_read_word, spare_read_index,
                            spare_read_tap, spare_read_valid};

endmodule
