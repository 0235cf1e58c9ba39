// =============================================================================
// fv_log.sv : proof harness for the error log
// =============================================================================

module fv_log
  import prt_pkg::*;
#(
    parameter int DEPTH  = 4,
    parameter int STIM_W = 512
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int DROP_W = $clog2(LOG_SOURCES + 1);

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
  // Sources and reader
  // ===========================================================================

  log_evt_t [LOG_SOURCES-1:0] push;
  logic                       pop;
  log_evt_t                   head;
  logic     [    COUNT_W-1:0] count;
  logic     [     DROP_W-1:0] dropped;
  logic                       first;

  assign pop  = i_stim[0];
  assign push = i_stim[1+:$bits(push)];

  prt_log #(
      .DEPTH(DEPTH)
  ) u_log (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (push),
      .i_pop    (pop),
      .o_head   (head),
      .o_count  (count),
      .o_dropped(dropped),
      .o_first  (first)
  );

endmodule
