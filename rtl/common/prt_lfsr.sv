// =============================================================================
// prt_lfsr.sv : 64-bit LFSR, 32 new bits per step
// =============================================================================

module prt_lfsr #(
    parameter logic [31:0] SEED_HI = 32'h6A09_E667,
    parameter logic [31:0] SEED_LO = 32'hBB67_AE85
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_load,
    input logic [31:0] i_seed,
    input logic        i_step,

    output logic [31:0] o_word
);

  localparam int STATE_W = 64;
  localparam int STEP_W = 32;

  // ===========================================================================
  // Step
  // ===========================================================================

  // b[n+64] = b[n] ^ b[n+1] ^ b[n+3] ^ b[n+4], 32 new bits at once
  function automatic logic [STEP_W-1:0] new_bits(logic [STATE_W-1:0] state);
    logic [STEP_W-1:0] bits;
    for (int j = 0; j < STEP_W; j++) begin
      bits[j] = state[j] ^ state[j+1] ^ state[j+3] ^ state[j+4];
    end
    return bits;
  endfunction

  logic [STATE_W-1:0] state_r;
  logic [STATE_W-1:0] state_used;
  logic [ STEP_W-1:0] bits;
  logic [ STEP_W-1:0] word_r;

  // A load draws from the new seed in the same clock
  assign state_used = i_load ? {i_seed ^ SEED_HI, i_seed ^ SEED_LO} : state_r;
  assign bits = new_bits(state_used);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {SEED_HI, SEED_LO};
    end else if (i_load || i_step) begin
      state_r <= {bits, state_used[STATE_W-1:STEP_W]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load || i_step) begin
      word_r <= bits;
    end
  end

  assign o_word = word_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (SEED_HI != SEED_LO)
    else $fatal(1, "equal seed constants allow a zero state");
  end

  a_state_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);
`endif

endmodule
