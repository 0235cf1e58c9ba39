// =============================================================================
// fv_window_read.sv : window read port as the prefetch buffers see it
// =============================================================================

// Equivalence proofs of window mutants take this as their top. The buffer
// number is passed on only with the read strobe, because every prefetch
// buffer compares it only then. The other outputs are left open, so the
// proof keeps just the cone of the read port.
module fv_window_read
  import prt_pkg::*;
  import prt_taps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Window inputs
    input word_t                                              i_word,
    input logic         [ WORD_INDEX_W-1:0]                   i_word_index,
    input logic         [  BANK_ADDR_W-1:0]                   i_word_addr,
    input logic                                               i_word_new,
    input logic         [FRAME_PHASE_W-1:0]                   i_phase,
    input logic         [    COPY_TAPS-1:0][       LAG_W-1:0] i_lag,
    input logic         [    COPY_TAPS-1:0]                   i_broadcast,
    input logic         [    COPY_TAPS-1:0]                   i_main_buffer,
    input spare_owner_t                                       i_spare_owner,
    input logic         [    COPY_TAPS-1:0]                   i_spare_valid,
    input logic         [    COPY_TAPS-1:0][WORD_INDEX_W-1:0] i_spare_word,

    // Buffer number under the read strobe
    output logic o_read_buffer
);

  logic window_valid;
  logic window_buffer;

  prt_window u_window (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word       (i_word),
      .i_word_index (i_word_index),
      .i_word_addr  (i_word_addr),
      .i_word_new   (i_word_new),
      .i_phase      (i_phase),
      .i_lag        (i_lag),
      .i_broadcast  (i_broadcast),
      .i_main_buffer(i_main_buffer),
      .i_spare_owner(i_spare_owner),
      .i_spare_valid(i_spare_valid),
      .i_spare_word (i_spare_word),
      .o_bcast_word (),
      .o_bcast_index(),
      .o_bcast_new  (),
      .o_read_word  (),
      .o_read_index (),
      .o_read_tap   (),
      .o_read_buffer(window_buffer),
      .o_read_valid (window_valid),
      .o_spare_word (),
      .o_spare_index(),
      .o_spare_tap  (),
      .o_spare_valid()
  );

  assign o_read_buffer = window_valid && window_buffer;

endmodule
