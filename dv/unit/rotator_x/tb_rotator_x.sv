// =============================================================================
// tb_rotator_x.sv : four-state marker without a set after reset
// =============================================================================

module tb_rotator_x;
  import prt_pkg::*;
  import prt_taps_pkg::*;

  parameter build_e BUILD = BUILD_W;

  localparam int CHANNELS = channels(BUILD);
  localparam int RESET_CLOCKS = 16;
  localparam int IDLE_CLOCKS = 40;
  localparam int DRAIN_CLOCKS = 60;
  localparam logic [PULSE_W-1:0] PULSE = 16'd5;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  group_t                            data = '0;
  marker_t                           marker = '0;
  logic            [1:0][GATE_W-1:0] gate_width = {16'd100, 16'd100};
  set_header_t                       setq_header = '0;
  slot_t                             setq_rd_data = '0;
  logic                              setq_rd_en;
  logic            [TAP_INDEX_W-1:0] setq_rd_slot;
  logic                              setq_pop;
  tree_group_t                       tree;
  marker_t                           marker_out;
  logic                              shadow_valid;
  logic                              window_clear;
  log_evt_t                          log_event;
  count_evt_t                        count;
  rotator_report_t                   report;
  logic                              busy;

  prt_taps #(
      .BUILD (BUILD),
      .COPIES(1)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_data          (data),
      .i_marker        (marker),
      .i_flush         (1'b0),
      .i_gate_width    (gate_width),
      .i_setq_valid    (1'b0),
      .i_setq_header   (setq_header),
      .o_setq_rd_en    (setq_rd_en),
      .o_setq_rd_slot  (setq_rd_slot),
      .i_setq_rd_data  (setq_rd_data),
      .o_setq_pop      (setq_pop),
      .o_tree          (tree),
      .o_marker        (marker_out),
      .o_shadow_valid  (shadow_valid),
      .o_window_clear  (window_clear),
      .o_log           (log_event),
      .o_count         (count),
      .o_rotator_report(report),
      .o_rotator_busy  (busy)
  );

  always #1 clk = ~clk;

  // ===========================================================================
  // Checks
  // ===========================================================================

  // A pulse that does not find its set plays zero coefficients (Tap Bank
  // specification, section 11.2), so every tap write must carry zero
  int clock = 0;
  int writes = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    clock <= clock + 1;
    if (rst_n) begin
      for (int tap = 0; tap < COPY_TAPS; tap++) begin
        if (dut.write[tap] === 1'b1) begin
          writes++;
          if (dut.rotated_w0[tap] === '0 && dut.rotated_w1[tap] === '0) begin
            passed++;
          end else begin
            failed++;
            if (failed <= 4) begin
              $error("clock %0d: tap %0d written with W0 %h W1 %h, base delay %h", clock, tap,
                     dut.rotated_w0[tap], dut.rotated_w1[tap],
                     dut.g_copy[0].u_rotator.base_delay_r[tap]);
            end
          end
        end
      end
      if ($isunknown({tree, marker_out, log_event, count, report.valid, busy})) begin
        failed++;
        $error("clock %0d: unknown value at a port", clock);
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CLOCKS) @(negedge clk);

    // Marker with an empty shadow and set queue
    marker.valid = 1'b1;
    marker.info.pulse = PULSE;
    @(negedge clk);
    marker = '0;
    repeat (DRAIN_CLOCKS) @(negedge clk);

    // Every tap of the copy is written at least once
    if (writes < COPY_TAPS) begin
      failed++;
      $error("%0d tap writes after the marker, expected at least %0d", writes, COPY_TAPS);
    end
    $display("marker without a set after reset: %0d tap writes, %0d unknown or not zero", writes,
             writes - passed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
