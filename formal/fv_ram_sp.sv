// =============================================================================
// fv_ram_sp.sv : single-port RAM abstraction keeping one word
// =============================================================================

// Proofs read this in place of the RAM wrapper. Only the watched word is
// stored, and every other read returns a free value, so a property that
// holds here holds for the real RAM at every address.
module prt_ram_sp #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // Holds its start value, which the proof leaves free
  logic [ADDR_W-1:0] watched_r;
  logic [ WIDTH-1:0] stored_r;
  logic [ WIDTH-1:0] other;
  logic [ WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    watched_r <= watched_r;
    if (i_en && i_we && (i_addr == watched_r)) begin
      stored_r <= i_wdata;
    end
    if (i_en && !i_we) begin
      rdata_r <= (i_addr == watched_r) ? stored_r : other;
    end
  end

  assign o_rdata = rdata_r;

endmodule
