// =============================================================================
// tb_taps_x.sv : four-state run of the tap bank ports
// =============================================================================

module tb_taps_x;
  import prt_pkg::*;
  import prt_taps_pkg::*;

  parameter build_e BUILD = BUILD_W;

  localparam int RESET_CLOCKS = 16;
  localparam int QUEUE_DEPTH = 8;
  localparam int SET_TAPS = 8;
  localparam int EMPTY_TAP = 5;
  localparam int DELAY_SPAN = 40;
  localparam int MARKERS = 6;

  // Pulses in marker order, and the one whose marker finds no set
  localparam logic [PULSE_W-1:0] PULSES[MARKERS] = '{16'd1, 16'd2, 16'd3, 16'd4, 16'd9, 16'd10};
  localparam logic [PULSE_W-1:0] LATE_PULSE = 16'd9;
  localparam logic [PULSE_W-1:0] LAST_PULSE = 16'd10;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b0;
  group_t                            data = '0;
  marker_t                           marker = '0;
  logic            [1:0][GATE_W-1:0] gate_width = {16'd300, 16'd300};
  logic                              setq_valid;
  set_header_t                       setq_header;
  logic                              setq_rd_en;
  logic            [TAP_INDEX_W-1:0] setq_rd_slot;
  slot_t                             setq_rd_data = '0;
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
      .i_gate_delay    ('0),
      .i_coarse_delay  ('0),
      .i_pri           ('0),
      .i_early         ('0),
      .i_cw_mode       (2'b00),
      .i_update_internal(2'b00),
      .i_notice        ('0),
      .i_gate_stop     (1'b0),
      .i_setq_valid    (setq_valid),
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
  // Set queue model
  // ===========================================================================

  slot_t              queue_slot [QUEUE_DEPTH][TAPS];
  logic [PULSE_W-1:0] queue_pulse[QUEUE_DEPTH];
  int                 head = 0;
  int                 tail = 0;

  assign setq_valid = (head != tail);

  always_comb begin
    setq_header = '0;
    setq_header.info.pulse = queue_pulse[head%QUEUE_DEPTH];
  end

  always @(posedge clk) begin
    if (setq_rd_en) setq_rd_data <= queue_slot[head%QUEUE_DEPTH][setq_rd_slot];
    if (setq_pop) head <= head + 1;
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned seed = 1;

  function automatic int unsigned draw();
    seed = seed * 1103515245 + 12345;
    return seed;
  endfunction

  function automatic logic [31:0] signed_draw(input int span);
    return 32'(int'(draw() % (2 * span)) - span);
  endfunction

  // Seven valid slots on taps 0 to 7, moving or still
  task automatic push_set(input logic [PULSE_W-1:0] pulse, input bit moving);
    for (int tap = 0; tap < TAPS; tap++) begin
      slot_t slot;
      slot = '0;
      slot.valid = (tap < SET_TAPS) && (tap != EMPTY_TAP);
      slot.delay = (tap < SET_TAPS) ? TAP_DELAY_W'(draw() % DELAY_SPAN) : '0;
      for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
        slot.w0[ch] = {COEF_W'(draw()), COEF_W'(draw())};
        slot.w1[ch] = {COEF_W'(draw()), COEF_W'(draw())};
        if (moving) begin
          slot.c[ch]  = {signed_draw(2000000), signed_draw(2000000)};
          slot.b0[ch] = {signed_draw(20000000), 32'(draw())};
          slot.b1[ch] = {32'(draw()), signed_draw(20000000)};
        end
      end
      if (moving) slot.beta_ref = BETA_W'(signed_draw(1000000));
      queue_slot[tail%QUEUE_DEPTH][tap] = slot;
    end
    queue_pulse[tail%QUEUE_DEPTH] = pulse;
    tail++;
  endtask

  task automatic run(input int clocks, input bit random_data);
    repeat (clocks) begin
      @(negedge clk);
      marker = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        data[lane] = random_data ? {16'(draw()), 16'(draw())} : '0;
      end
    end
  endtask

  task automatic send_marker(input logic [PULSE_W-1:0] pulse);
    @(negedge clk);
    data = '0;
    marker = '0;
    marker.valid = 1'b1;
    marker.info.pulse = pulse;
    marker.info.cpi = CPI_W'(pulse);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  int clock = 0;
  int unknown_clocks = 0;
  int markers_out = 0;
  int late_logs = 0;
  int other_logs = 0;
  int reports = 0;
  int last_reports = 0;
  int passed = 0;
  int failed = 0;

  always @(posedge clk) begin
    clock <= clock + 1;
    if (rst_n) begin
      if ($isunknown({tree, marker_out, log_event, count, report, busy, setq_rd_en, setq_pop,
                      shadow_valid, window_clear})) begin
        unknown_clocks++;
        if (unknown_clocks <= 5) $error("clock %0d: unknown value at a port", clock);
      end

      // Markers leave in order with their pulse
      if (marker_out.valid === 1'b1) begin
        if (markers_out < MARKERS && marker_out.info.pulse === PULSES[markers_out]) begin
          passed++;
        end else begin
          failed++;
          $error("clock %0d: marker %0d out with pulse %0d", clock, markers_out,
                 marker_out.info.pulse);
        end
        markers_out++;
      end

      // Only the marker of the late pulse logs, with SET_LATE
      if (log_event.valid === 1'b1) begin
        if (log_event.code === LOG_SET_LATE && log_event.pulse === LATE_PULSE) begin
          late_logs++;
        end else begin
          other_logs++;
          $error("clock %0d: log code %0d pulse %0d", clock, log_event.code, log_event.pulse);
        end
      end

      if (report.valid === 1'b1) begin
        reports++;
        if (report.cpi === CPI_W'(LAST_PULSE)) last_reports++;
        $display("clock %0d: report cpi %0d saturations %0d", clock, report.cpi,
                 report.saturations);
      end
    end
  end

  task automatic expect_count(input string what, input int seen, input int expected);
    if (seen == expected) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %0d, expected %0d", what, seen, expected);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("seed=%d", seed));
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_n = 1'b1;

    // Sets loaded before their markers, moving and still
    push_set(1, 1);
    run(80, 0);
    send_marker(1);
    push_set(2, 0);
    run(40, 1);
    run(19, 0);
    send_marker(2);
    push_set(3, 1);
    run(40, 1);
    run(19, 0);
    send_marker(3);
    push_set(4, 1);
    run(200, 1);
    run(16, 0);
    send_marker(4);
    run(300, 1);

    // Reset in mid-pulse, then a marker without a set and one with
    @(negedge clk);
    rst_n = 1'b0;
    run(3, 0);
    rst_n = 1'b1;
    run(40, 0);
    send_marker(LATE_PULSE);
    push_set(LAST_PULSE, 1);
    run(60, 0);
    send_marker(LAST_PULSE);
    run(2500, 1);

    expect_count("clocks with an unknown port", unknown_clocks, 0);
    expect_count("markers out", markers_out, MARKERS);
    expect_count("SET_LATE entries", late_logs, 1);
    expect_count("other log entries", other_logs, 0);
    expect_count("reports of the set after reset", last_reports, 1);

    // At most one report a pulse
    if (reports > MARKERS) begin
      failed++;
      $error("%0d rotator reports for %0d markers", reports, MARKERS);
    end
    $display("%0d reports, %0d clocks with unknown ports", reports, unknown_clocks);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
