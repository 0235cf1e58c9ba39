// =============================================================================
// tb_geom_queue.sv : random push and pop test of the record queue
// =============================================================================

module tb_geom_queue;

  // The record width, so that a pair spills past one macro word
  localparam int WIDTH = $bits(prt_pkg::scat_rec_t);
  localparam int DEPTH = 64;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int CLOCKS = 200000;

  logic               clk;
  logic               rst_n;
  logic               push_valid;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] model        [$];
  int                 passed;
  int                 failed;
  int                 serial;
  int                 push_percent;
  int                 pop_percent;
  int                 deepest;

  prt_geom_queue #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_push_valid(push_valid),
      .i_push_data (push_data),
      .o_pop_valid (pop_valid),
      .i_pop_ready (pop_ready),
      .o_pop_data  (pop_data),
      .o_count     (count)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL %s at %0t", what, $time);
    end
  endtask

  initial begin
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < CLOCKS; cycle++) begin
      // Rates change every 2,000 clocks, from bursts to full streaming
      if (cycle % 2000 == 0) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 0);
      end

      @(negedge clk);
      check(pop_valid == (model.size() != 0), "valid");
      check(int'(count) == model.size(), "count");
      if (model.size() != 0) begin
        check(pop_data == model[0], "data");
      end

      pop_ready  = pop_valid && ($urandom_range(99, 0) < pop_percent);
      push_valid = (model.size() < DEPTH) && ($urandom_range(99, 0) < push_percent);
      push_data  = WIDTH'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), 4'(serial)});
      if (pop_ready) void'(model.pop_front());
      if (push_valid) begin
        model.push_back(push_data);
        serial++;
      end
      if (model.size() > deepest) deepest = model.size();
      @(posedge clk);
    end

    @(negedge clk);
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    check(deepest == DEPTH, "queue reached full depth");
    $display("deepest %0d, records %0d", deepest, serial);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
