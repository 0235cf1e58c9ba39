// =============================================================================
// prt_crc32.sv : CRC-32 over one 128-bit beat per clock
// =============================================================================

module prt_crc32 #(
    parameter int DATA_W = 128
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_valid,
    input  logic [DATA_W-1:0] i_data,
    output logic [      31:0] o_crc
);

  localparam int CRC_W = 32;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;
  localparam logic [CRC_W-1:0] INIT = 32'hFFFF_FFFF;
  localparam int IN_W = CRC_W + DATA_W;

  typedef logic [IN_W-1:0] row_t;
  typedef row_t [CRC_W-1:0] matrix_t;

  // ===========================================================================
  // XOR matrix
  // ===========================================================================

  // Runs the bit-serial reflected CRC on symbolic inputs: each state bit is a
  // mask over {data, crc}, and the update XORs masks instead of bits.
  function automatic matrix_t crc_matrix();
    matrix_t state;
    row_t feedback;
    for (int bit_index = 0; bit_index < CRC_W; bit_index++) begin
      state[bit_index] = row_t'(1) << bit_index;
    end
    for (int data_index = 0; data_index < DATA_W; data_index++) begin
      feedback = state[0] ^ (row_t'(1) << (CRC_W + data_index));
      for (int bit_index = 0; bit_index < CRC_W - 1; bit_index++) begin
        state[bit_index] = state[bit_index+1];
        if (POLY[bit_index]) begin
          state[bit_index] = state[bit_index] ^ feedback;
        end
      end
      state[CRC_W-1] = POLY[CRC_W-1] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t MATRIX = crc_matrix();

  // ===========================================================================
  // Register
  // ===========================================================================

  logic [CRC_W-1:0] crc_r;
  logic [CRC_W-1:0] crc_nxt;
  row_t             operand;

  assign operand = {i_data, crc_r};

  always_comb begin
    for (int bit_index = 0; bit_index < CRC_W; bit_index++) begin
      crc_nxt[bit_index] = ^(operand & MATRIX[bit_index]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      crc_r <= INIT;
    end else if (i_valid) begin
      crc_r <= crc_nxt;
    end
  end

  assign o_crc = ~crc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_clear_with_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_valid));
`endif

endmodule
