// =============================================================================
// prt_ram_sp.sv : single-port RAM wrapper
// =============================================================================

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

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int FLOP_MAX_BITS = 4096;
  localparam bit SHALLOW = DEPTH <= 64;
  localparam int MACRO_DEPTH = SHALLOW ? 64 : 256;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_ADDR_W = SHALLOW ? 6 : 8;
  localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > FLOP_MAX_BITS;

  if (!USE_MACROS) begin : g_flops

    // =========================================================================
    // Small arrays in flops
    // =========================================================================

    logic [WIDTH-1:0] mem[DEPTH];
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

  end else begin : g_macros

    // =========================================================================
    // Tiled platform macros
    // =========================================================================

    logic [COLS*MACRO_WIDTH-1:0] wdata_wide;
    logic [COLS*MACRO_WIDTH-1:0] rdata_rows [2**ROW_W];
    logic [    MACRO_ADDR_W-1:0] macro_addr;
    logic [           ROW_W-1:0] row;

    assign wdata_wide = (COLS * MACRO_WIDTH)'(i_wdata);

    if (ROWS > 1) begin : g_row
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign row = ROW_W'(i_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign row = '0;
    end

    if (ROWS > 1) begin : g_row_select
      logic [ROW_W-1:0] read_row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          read_row_r <= row;
        end
      end

      assign o_rdata = rdata_rows[read_row_r][WIDTH-1:0];
    end else begin : g_row_only
      assign o_rdata = rdata_rows[0][WIDTH-1:0];
    end

    // Rows past the last macro read as zero, so the row select never runs off
    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_pad_rows
      assign rdata_rows[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      for (genvar c = 0; c < COLS; c++) begin : g_cols
        if (SHALLOW) begin : g_shallow
          fakeram7_64x256 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en && (row == ROW_W'(r))),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_deep
          fakeram7_256x256 u_macro (
              .clk    (i_clk),
              .ce_in  (i_en && (row == ROW_W'(r))),
              .we_in  (i_we),
              .addr_in(macro_addr),
              .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (rdata_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH));
`endif

endmodule
