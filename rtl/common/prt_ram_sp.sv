// =============================================================================
// prt_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module prt_ram_sp #(
  parameter int DEPTH = 256,
  parameter int WIDTH = 32,
  parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);

  // ===========================================================================
  // Storage
  // ===========================================================================

  // Behavioural array: the layout flow maps arrays over 4,096 bits onto the
  // platform's single-port macros, which have no write mask and one clock of
  // read latency, so the wrapper offers exactly that and nothing more.
  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        rdata_r <= mem[i_addr];
      end
    end
  end

  assign o_rdata = rdata_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_addr_range : assert property (
    @(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH)
  );
`endif

endmodule
