// =============================================================================
// prt_window.sv : one window memory copy with its read schedule
// =============================================================================

module prt_window
  import prt_pkg::*;
  import prt_taps_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Completed word from the assembly
    input word_t                     i_word,
    input logic  [ WORD_INDEX_W-1:0] i_word_index,
    input logic  [  BANK_ADDR_W-1:0] i_word_addr,
    input logic                      i_word_new,
    input logic  [FRAME_PHASE_W-1:0] i_phase,

    // Tap read requests
    input logic [COPY_TAPS-1:0][LAG_W-1:0] i_lag,
    input logic [COPY_TAPS-1:0]            i_broadcast,
    input logic [COPY_TAPS-1:0]            i_main_buffer,

    // Spare slot requests of the idle buffers
    input spare_owner_t                                   i_spare_owner,
    input logic         [COPY_TAPS-1:0]                   i_spare_valid,
    input logic         [COPY_TAPS-1:0][WORD_INDEX_W-1:0] i_spare_word,

    // Broadcast to the prefetch buffers
    output word_t                    o_bcast_word,
    output logic  [WORD_INDEX_W-1:0] o_bcast_index,
    output logic                     o_bcast_new,

    // Read data to the prefetch buffers
    output word_t                    o_read_word,
    output logic  [WORD_INDEX_W-1:0] o_read_index,
    output logic  [  COPY_TAP_W-1:0] o_read_tap,
    output logic                     o_read_buffer,
    output logic                     o_read_valid,

    // Spare read data to the idle buffers
    output word_t                    o_spare_word,
    output logic  [WORD_INDEX_W-1:0] o_spare_index,
    output logic  [  COPY_TAP_W-1:0] o_spare_tap,
    output logic                     o_spare_valid
);

  localparam int WORD_W = $bits(word_t);
  localparam int BANKS = 2;

  // ===========================================================================
  // Broadcast register
  // ===========================================================================

  word_t                    bcast_word_r;
  logic  [WORD_INDEX_W-1:0] bcast_index_r;
  logic  [ BANK_ADDR_W-1:0] bcast_addr_r;
  logic                     bcast_new_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bcast_index_r <= '0;
      bcast_addr_r  <= '0;
      bcast_new_r   <= 1'b0;
    end else begin
      bcast_new_r <= i_word_new;
      if (i_word_new) begin
        bcast_index_r <= i_word_index;
        bcast_addr_r  <= i_word_addr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_word_new) begin
      bcast_word_r <= i_word;
    end
  end

  assign o_bcast_word  = bcast_word_r;
  assign o_bcast_index = bcast_index_r;
  assign o_bcast_new   = bcast_new_r;

  // ===========================================================================
  // Read address, one clock ahead of the slot
  // ===========================================================================

  // The word in the broadcast register is always the newest of the parity
  // read in the next clock, so a tap's word is that one less twice its lag.
  logic        [  COPY_TAP_W-1:0] slot_tap;
  logic                           slot_bank;
  logic        [       LAG_W-1:0] slot_lag;
  logic signed [ BANK_ADDR_W+1:0] slot_diff;
  logic        [ BANK_ADDR_W-1:0] slot_addr;

  logic                           issue_en_r;
  logic                           issue_bank_r;
  logic        [ BANK_ADDR_W-1:0] issue_addr_r;
  logic        [  COPY_TAP_W-1:0] issue_tap_r;
  logic        [WORD_INDEX_W-1:0] issue_index_r;
  logic                           issue_buffer_r;

  assign slot_tap  = i_phase[COPY_TAP_W-1:0];
  assign slot_bank = i_phase[FRAME_PHASE_W-1];
  assign slot_lag  = i_lag[slot_tap];
  assign slot_diff = $signed({2'b00, bcast_addr_r}) - $signed({2'b00, slot_lag});

  always_comb begin
    if (slot_diff < 0) begin
      slot_addr = BANK_ADDR_W'(slot_diff + (BANK_ADDR_W + 2)'(BANK_WORDS));
    end else begin
      slot_addr = BANK_ADDR_W'(slot_diff);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_en_r <= 1'b0;
      issue_bank_r <= 1'b0;
      issue_addr_r <= '0;
      issue_tap_r <= '0;
      issue_index_r <= '0;
      issue_buffer_r <= 1'b0;
    end else begin
      issue_en_r <= !i_broadcast[slot_tap];
      issue_bank_r <= slot_bank;
      issue_addr_r <= slot_addr;
      issue_tap_r <= slot_tap;
      issue_index_r <= bcast_index_r - WORD_INDEX_W'({slot_lag, 1'b0});
      issue_buffer_r <= i_main_buffer[slot_tap];
    end
  end

  // ===========================================================================
  // Spare read address, one clock ahead of the slot
  // ===========================================================================

  // A word is read only once written, so it is no newer than the word in
  // the broadcast register, and its bank address lies that many pairs back
  localparam int HALF_W = WORD_INDEX_W - 1;

  logic        [WORD_INDEX_W-1:0] spare_word;
  logic        [WORD_INDEX_W-1:0] spare_age;
  logic        [      HALF_W-1:0] spare_pairs;
  logic signed [ BANK_ADDR_W+1:0] spare_diff;
  logic        [ BANK_ADDR_W-1:0] spare_addr;
  logic                           spare_issue;

  logic                           spare_en_r;
  logic                           spare_bank_r;
  logic        [ BANK_ADDR_W-1:0] spare_addr_r;
  logic        [  COPY_TAP_W-1:0] spare_tap_r;
  logic        [WORD_INDEX_W-1:0] spare_index_r;

  assign spare_word = i_spare_word[i_spare_owner.tap];
  assign spare_age = bcast_index_r - spare_word;
  assign spare_pairs = bcast_index_r[WORD_INDEX_W-1:1] - spare_word[WORD_INDEX_W-1:1];
  assign spare_diff = $signed({2'b00, bcast_addr_r}) - $signed((BANK_ADDR_W + 2)'(spare_pairs));

  assign spare_issue = i_spare_owner.valid && i_spare_valid[i_spare_owner.tap]
      && (spare_word[0] == i_spare_owner.bank) && !spare_age[WORD_INDEX_W-1];

  always_comb begin
    if (spare_diff < 0) begin
      spare_addr = BANK_ADDR_W'(spare_diff + (BANK_ADDR_W + 2)'(BANK_WORDS));
    end else begin
      spare_addr = BANK_ADDR_W'(spare_diff);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_en_r <= 1'b0;
      spare_bank_r <= 1'b0;
      spare_addr_r <= '0;
      spare_tap_r <= '0;
      spare_index_r <= '0;
    end else begin
      spare_en_r <= spare_issue;
      spare_bank_r <= i_spare_owner.bank;
      spare_addr_r <= spare_addr;
      spare_tap_r <= i_spare_owner.tap;
      spare_index_r <= spare_word;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [BANKS-1:0]                  bank_write;
  logic [BANKS-1:0]                  bank_read;
  logic [BANKS-1:0]                  bank_spare;
  logic [BANKS-1:0]                  bank_en;
  logic [BANKS-1:0][BANK_ADDR_W-1:0] bank_addr;
  logic [BANKS-1:0][     WORD_W-1:0] bank_rdata;

  // No access while in reset, whatever the registers hold
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_write[bank] = bcast_new_r && (bcast_index_r[0] == 1'(bank));
      bank_read[bank] = issue_en_r && (issue_bank_r == 1'(bank));
      bank_spare[bank] = spare_en_r && (spare_bank_r == 1'(bank));
      bank_en[bank] = i_rst_n && (bank_write[bank] || bank_read[bank] || bank_spare[bank]);
      if (bank_write[bank]) begin
        bank_addr[bank] = bcast_addr_r;
      end else if (bank_spare[bank]) begin
        bank_addr[bank] = spare_addr_r;
      end else begin
        bank_addr[bank] = issue_addr_r;
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    prt_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[bank]),
        .i_we   (bank_write[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(bcast_word_r),
        .o_rdata(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Written bits
  // ===========================================================================

  logic [         BANKS-1:0][BANK_WORDS-1:0] written_r;
  logic [2**BANK_ADDR_W-1:0]                 written_lookup;
  logic [2**BANK_ADDR_W-1:0]                 spare_written_lookup;
  logic                                      written_q;
  logic                                      spare_written_q;

  // Padded to the address range, so a lookup never leaves the vector
  assign written_lookup = (2 ** BANK_ADDR_W)'(written_r[issue_bank_r]);
  assign spare_written_lookup = (2 ** BANK_ADDR_W)'(written_r[spare_bank_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      written_q <= 1'b0;
      spare_written_q <= 1'b0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_write[bank]) begin
          written_r[bank][bcast_addr_r] <= 1'b1;
        end
      end
      written_q <= written_lookup[issue_addr_r];
      spare_written_q <= spare_written_lookup[spare_addr_r];
    end
  end

  // ===========================================================================
  // Read data register
  // ===========================================================================

  logic                     data_valid_q;
  logic                     data_bank_q;
  logic  [  COPY_TAP_W-1:0] data_tap_q;
  logic  [WORD_INDEX_W-1:0] data_index_q;
  logic                     data_buffer_q;
  word_t                    read_word_r;
  logic  [WORD_INDEX_W-1:0] read_index_r;
  logic  [  COPY_TAP_W-1:0] read_tap_r;
  logic                     read_buffer_r;
  logic                     read_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_q  <= 1'b0;
      data_bank_q   <= 1'b0;
      data_tap_q    <= '0;
      data_index_q  <= '0;
      data_buffer_q <= 1'b0;
      read_index_r  <= '0;
      read_tap_r    <= '0;
      read_buffer_r <= 1'b0;
      read_valid_r  <= 1'b0;
    end else begin
      data_valid_q  <= issue_en_r;
      data_bank_q   <= issue_bank_r;
      data_tap_q    <= issue_tap_r;
      data_index_q  <= issue_index_r;
      data_buffer_q <= issue_buffer_r;
      read_index_r  <= data_index_q;
      read_tap_r    <= data_tap_q;
      read_buffer_r <= data_buffer_q;
      read_valid_r  <= data_valid_q;
    end
  end

  // A word never written since reset reads as zero
  always_ff @(posedge i_clk) begin
    if (data_valid_q) begin
      read_word_r <= written_q ? word_t'(bank_rdata[data_bank_q]) : '0;
    end
  end

  assign o_read_word   = read_word_r;
  assign o_read_index  = read_index_r;
  assign o_read_tap    = read_tap_r;
  assign o_read_buffer = read_buffer_r;
  assign o_read_valid  = read_valid_r;

  // ===========================================================================
  // Spare read data register
  // ===========================================================================

  logic                     spare_valid_q;
  logic                     spare_bank_q;
  logic  [  COPY_TAP_W-1:0] spare_tap_q;
  logic  [WORD_INDEX_W-1:0] spare_index_q;
  word_t                    spare_word_r;
  logic  [WORD_INDEX_W-1:0] spare_index_out_r;
  logic  [  COPY_TAP_W-1:0] spare_tap_out_r;
  logic                     spare_valid_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_valid_q     <= 1'b0;
      spare_bank_q      <= 1'b0;
      spare_tap_q       <= '0;
      spare_index_q     <= '0;
      spare_index_out_r <= '0;
      spare_tap_out_r   <= '0;
      spare_valid_out_r <= 1'b0;
    end else begin
      spare_valid_q     <= spare_en_r;
      spare_bank_q      <= spare_bank_r;
      spare_tap_q       <= spare_tap_r;
      spare_index_q     <= spare_index_r;
      spare_index_out_r <= spare_index_q;
      spare_tap_out_r   <= spare_tap_q;
      spare_valid_out_r <= spare_valid_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (spare_valid_q) begin
      spare_word_r <= spare_written_q ? word_t'(bank_rdata[spare_bank_q]) : '0;
    end
  end

  assign o_spare_word  = spare_word_r;
  assign o_spare_index = spare_index_out_r;
  assign o_spare_tap   = spare_tap_out_r;
  assign o_spare_valid = spare_valid_out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_check
    a_no_conflict :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      !(bank_write[bank] && bank_read[bank])
    );

    a_spare_alone :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      bank_spare[bank] |-> !bank_write[bank] && !bank_read[bank]
    );
  end

  // Spare reads take only the free phases of their bank, counted at the
  // access, and never reach past the bank depth
  a_spare_phase :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    spare_en_r |-> (spare_bank_r ? (i_phase >= 4'd1 && i_phase <= 4'd7)
                                 : (i_phase >= 4'd9))
  );

  a_spare_depth :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    spare_issue |-> (int'(spare_pairs) < BANK_WORDS)
  );

  a_write_phase :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    bcast_new_r |-> (i_phase == {bcast_index_r[0], COPY_TAP_W'(0)})
  );

  a_lag_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !i_broadcast[slot_tap] |-> (int'(slot_lag) < BANK_WORDS)
  );
`endif

endmodule
