// =============================================================================
// fv_fifo.sv : proof harness for the flop FIFO
// =============================================================================

module fv_fifo #(
    parameter int WIDTH  = 4,
    parameter int DEPTH  = 3,
    parameter int STIM_W = 512
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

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
  // Stimulus
  // ===========================================================================

  logic               flush;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  // Flush needs four stimulus bits, so it stays rare in simulation
  assign flush      = &i_stim[3:0];
  assign push_valid = i_stim[4];
  assign pop_ready  = i_stim[5];
  assign push_data  = i_stim[8+:WIDTH];

  prt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (flush),
      .i_push_valid(push_valid),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

endmodule
