// =============================================================================
// tb_formal.sv : random stimulus for a proof harness in simulation
// =============================================================================

`ifndef HARNESS
`define HARNESS fv_fifo
`endif

module tb_formal;

  localparam int STIM_W = 512;
  localparam int STIM_WORDS = STIM_W / 32;
  localparam int CLOCKS = 50000;
  localparam int RESET_ODDS = 20000;

  logic              clk;
  logic              rst_n;
  logic [STIM_W-1:0] stim;

  `HARNESS u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_stim (stim)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Inputs change on the falling edge, and a rare reset lands in mid-traffic
  initial begin
    rst_n = 1'b0;
    stim  = '0;
    repeat (4) @(posedge clk);
    for (int clock = 0; clock < CLOCKS; clock++) begin
      @(negedge clk);
      for (int word = 0; word < STIM_WORDS; word++) begin
        stim[word*32+:32] = $urandom;
      end
      rst_n = ($urandom_range(RESET_ODDS - 1) != 0);
    end
    $display("tb_formal: %0d clocks of random stimulus done", CLOCKS);
    $finish;
  end

endmodule
