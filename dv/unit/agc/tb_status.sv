// =============================================================================
// tb_status.sv : status record smoke test
// =============================================================================

module tb_status;
  import prt_pkg::*;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  scene_t          [             1:0] scene;
  timing_report_t                     timing_report;
  ingress_report_t                    ingress_report;
  logic                               set_done;
  set_header_t                        set_header;
  pulse_cmd_t                         gate_cmd;
  logic                               flush;
  rotator_report_t                    rotator_report;
  marker_t                            out_marker;
  logic            [             2:0] out_saturations;
  logic            [GAIN_SHIFT_W-1:0] gain_shift;
  logic            [ GAIN_FINE_W-1:0] gain_fine;
  logic                               record_valid;
  status_rec_t                        record;

  always #1 clk = ~clk;

  prt_status u_status (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_scene          (scene),
      .i_timing_report  (timing_report),
      .i_ingress_report (ingress_report),
      .i_set_done       (set_done),
      .i_set_header     (set_header),
      .i_gate_cmd       (gate_cmd),
      .i_rotator_report (rotator_report),
      .i_out_marker     (out_marker),
      .i_out_saturations(out_saturations),
      .i_gain_shift     (gain_shift),
      .i_gain_fine      (gain_fine),
      .i_flush          (flush),
      .o_record_valid   (record_valid),
      .o_record         (record)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int passed = 0;
  int failed = 0;
  int records = 0;
  status_rec_t seen[$];

  task automatic check(string what, longint want, longint got);
    if (want == got) begin
      passed++;
    end else begin
      failed++;
      $display("ERROR %s expected %0d seen %0d", what, want, got);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && record_valid) seen.push_back(record);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic step(int clocks = 1);
    repeat (clocks) begin
      @(posedge clk);
      #0.5;
      timing_report = '0;
      ingress_report = '0;
      set_done = 1'b0;
      set_header = '0;
      gate_cmd = '0;
      flush = 1'b0;
      rotator_report = '0;
      out_marker = '0;
      out_saturations = '0;
    end
  endtask

  task automatic set_out(int cpi, int pulse, int dropped, int power, int coef);
    set_done = 1'b1;
    set_header.info.cpi = 16'(cpi);
    set_header.info.pulse = 16'(pulse);
    set_header.dropped = 12'(dropped);
    set_header.dropped_power = 32'(power);
    set_header.coef_saturations = 12'(coef);
  endtask

  task automatic gate_out(int pulse);
    gate_cmd.valid = 1'b1;
    gate_cmd.info.pulse = 16'(pulse);
  endtask

  task automatic marker_out(int cpi, logic first, logic set_present, logic bank);
    out_marker.valid = 1'b1;
    out_marker.set_present = set_present;
    out_marker.info.cpi = 16'(cpi);
    out_marker.info.cpi_first = first;
    out_marker.info.bank = bank;
    step();
  endtask

  initial begin
    scene = '0;
    scene[0].scene_id = 32'hABCD_0001;
    scene[0].cpi_len = 11'd2;
    scene[1].scene_id = 32'hABCD_0002;
    scene[1].cpi_len = 11'd3;
    gain_shift = 6'd19;
    gain_fine = 16'h8123;
    step(4);
    rst_n = 1'b1;
    step(4);

    // Reports ahead of the output for CPIs 5, 6 and 21 (same table entry as 5)
    timing_report.valid = 1'b1;
    timing_report.info.cpi = 16'd5;
    timing_report.glitch = 1'b1;
    timing_report.early = 1'b1;
    step();
    ingress_report.valid = 1'b1;
    ingress_report.info.cpi = 16'd5;
    ingress_report.overrange = 16'd3;
    ingress_report.gaps = 16'd2;
    gate_out(10);
    set_out(5, 10, 7, 1000, 4);
    step();

    // The sets of pulses 11 and 12 finish ahead of their gate commands and
    // are held, the second one arriving with the gate of the first
    set_out(5, 11, 1, 32'hFFFF_FF00, 0);
    step();
    ingress_report.valid = 1'b1;
    ingress_report.info.cpi = 16'd5;
    ingress_report.overrange = 16'hFFFF;
    step(3);
    gate_out(11);
    set_out(6, 12, 9, 0, 5);
    rotator_report.valid = 1'b1;
    rotator_report.cpi = 16'd5;
    rotator_report.saturations = 16'd10;
    step();
    rotator_report.valid = 1'b1;
    rotator_report.cpi = 16'd6;
    rotator_report.saturations = 16'd100;
    step();
    rotator_report.valid = 1'b1;
    rotator_report.cpi = 16'd5;
    rotator_report.saturations = 16'd65530;
    step(4);
    gate_out(12);
    step(10);

    // CPI 5 at the output: two pulses, one without its set, saturations
    marker_out(5, 1'b1, 1'b1, 1'b0);
    out_saturations = 3'd2;
    step();
    out_saturations = 3'd4;
    step(20);
    marker_out(5, 1'b0, 1'b0, 1'b0);
    out_saturations = 3'd1;
    step(30);

    // CPI 6 opens with a saturation in its own first clock
    gain_shift = 6'd25;
    out_saturations = 3'd3;
    marker_out(6, 1'b1, 1'b1, 1'b1);
    step(5);

    // A report for CPI 21 reuses the entry of CPI 5, and the last rotated
    // count of CPI 6 arrives after its first marker has left
    gate_out(13);
    set_out(21, 13, 2, 0, 0);
    rotator_report.valid = 1'b1;
    rotator_report.cpi = 16'd21;
    rotator_report.saturations = 16'd7;
    step();
    rotator_report.valid = 1'b1;
    rotator_report.cpi = 16'd6;
    rotator_report.saturations = 16'd200;
    step(5);

    // Drain with CPI 6 cut short after one pulse of three. The set of the
    // next pulse is flushed unplayed and never reaches a record, and the
    // flush closes the CPI with its record strobe in the next clock.
    set_out(6, 14, 100, 5000, 50);
    step(4);
    flush = 1'b1;
    step();
    check("records in the flush clock", 1, seen.size());
    step();
    check("records one clock after the flush", 2, seen.size());
    step(5);

    // The prime after the drain computes pulse 14 again, in CPI 7
    set_out(7, 14, 3, 300, 0);
    step(4);
    gate_out(14);
    step(5);

    // Drain of CPI 7 whose last rotator report comes two clocks before the
    // flush, the least that the timing unit leaves, and is in the record
    marker_out(7, 1'b1, 1'b1, 1'b0);
    step(100);
    rotator_report.valid = 1'b1;
    rotator_report.cpi = 16'd7;
    rotator_report.saturations = 16'd9;
    step(2);
    check("records before the flush", 2, seen.size());
    flush = 1'b1;
    step();
    check("records in the flush clock", 2, seen.size());
    step();
    check("records one clock after the flush", 3, seen.size());
    step(5);

    check("records", 3, seen.size());
    if (seen.size() >= 1) begin
      check("cpi", 5, seen[0].cpi);
      check("scene", 32'hABCD_0001, seen[0].scene_id);
      check("pulses", 2, seen[0].pulses);
      check("broken", 0, seen[0].broken);
      check("gain shift", 19, seen[0].gain_shift);
      check("gain fine", 16'h8123, seen[0].gain_fine);
      check("dropped", 8, seen[0].dropped);
      check("dropped power", 32'hFFFF_FFFF, seen[0].dropped_power);
      check("coefficient saturations", 65535, seen[0].coef_saturations);
      check("output saturations", 7, seen[0].out_saturations);
      check("overrange", 16'hFFFF, seen[0].overrange);
      check("gaps", 2, seen[0].gaps);
      check("trigger faults", 2, seen[0].trigger_faults);
      check("set faults", 1, seen[0].set_faults);
    end
    if (seen.size() >= 2) begin
      check("cpi", 6, seen[1].cpi);
      check("scene", 32'hABCD_0002, seen[1].scene_id);
      check("pulses", 1, seen[1].pulses);
      check("broken", 1, seen[1].broken);
      check("gain shift", 25, seen[1].gain_shift);
      check("dropped", 9, seen[1].dropped);
      check("dropped power", 0, seen[1].dropped_power);
      check("coefficient saturations", 305, seen[1].coef_saturations);
      check("output saturations", 3, seen[1].out_saturations);
      check("trigger faults", 0, seen[1].trigger_faults);
      check("set faults", 0, seen[1].set_faults);
    end
    if (seen.size() >= 3) begin
      check("cpi", 7, seen[2].cpi);
      check("coefficient saturations", 9, seen[2].coef_saturations);
      check("dropped", 3, seen[2].dropped);
      check("dropped power", 300, seen[2].dropped_power);
    end

    // =========================================================================
    // Continuous-wave run with the internal source
    // =========================================================================

    // The set of the next update finishes before the gate command of the
    // current one, so two sets wait at once. Records close on the next CPI's
    // first marker with no quiet gap, and the ingress report of an update
    // comes at the start of the next one.
    set_out(8, 15, 1, 10, 1);
    step(3);
    set_out(8, 16, 2, 20, 2);
    step(3);
    gate_out(15);
    set_out(9, 17, 4, 40, 4);
    step(3);
    out_saturations = 3'd2;
    marker_out(8, 1'b1, 1'b1, 1'b0);
    step(10);
    ingress_report.valid = 1'b1;
    ingress_report.info.cpi = 16'd8;
    ingress_report.overrange = 16'd6;
    ingress_report.gaps = 16'd1;
    gate_out(16);
    step(3);
    marker_out(8, 1'b0, 1'b1, 1'b0);
    step(10);
    set_out(9, 18, 8, 80, 8);
    step(3);

    // Last report of CPI 8 two clocks before CPI 9 leaves the output
    ingress_report.valid = 1'b1;
    ingress_report.info.cpi = 16'd8;
    ingress_report.overrange = 16'd4;
    gate_out(17);
    step(2);
    out_saturations = 3'd1;
    marker_out(9, 1'b1, 1'b1, 1'b0);
    check("continuous-wave records in the first marker clock", 3, seen.size());
    step();
    check("continuous-wave records one clock after the first marker", 4, seen.size());
    step(3);
    ingress_report.valid = 1'b1;
    ingress_report.info.cpi = 16'd9;
    ingress_report.overrange = 16'd2;
    gate_out(18);
    step(10);
    marker_out(9, 1'b0, 1'b1, 1'b0);
    step(5);

    // Disable with two sets of CPI 10 waiting. The stop command brings the
    // last report of CPI 9, and the flush discards both sets.
    set_out(10, 19, 16, 160, 16);
    step(3);
    set_out(10, 20, 32, 320, 32);
    step(3);
    ingress_report.valid = 1'b1;
    ingress_report.info.cpi = 16'd9;
    ingress_report.gaps = 16'd7;
    step(5);
    flush = 1'b1;
    step(6);

    // The prime computes update 19 again
    set_out(10, 19, 5, 50, 5);
    step(3);
    gate_out(19);
    step(5);
    marker_out(10, 1'b1, 1'b1, 1'b0);
    step(20);
    flush = 1'b1;
    step(6);

    check("continuous-wave records", 6, seen.size());
    if (seen.size() >= 4) begin
      check("cw cpi", 8, seen[3].cpi);
      check("cw pulses", 2, seen[3].pulses);
      check("cw broken", 0, seen[3].broken);
      check("cw dropped", 3, seen[3].dropped);
      check("cw dropped power", 30, seen[3].dropped_power);
      check("cw coefficient saturations", 3, seen[3].coef_saturations);
      check("cw output saturations", 2, seen[3].out_saturations);
      check("cw overrange", 10, seen[3].overrange);
      check("cw gaps", 1, seen[3].gaps);
      check("cw set faults", 0, seen[3].set_faults);
    end
    if (seen.size() >= 5) begin
      check("cw cpi", 9, seen[4].cpi);
      check("cw pulses", 2, seen[4].pulses);
      check("cw broken", 0, seen[4].broken);
      check("cw dropped", 12, seen[4].dropped);
      check("cw dropped power", 120, seen[4].dropped_power);
      check("cw coefficient saturations", 12, seen[4].coef_saturations);
      check("cw output saturations", 1, seen[4].out_saturations);
      check("cw overrange", 2, seen[4].overrange);
      check("cw gaps", 7, seen[4].gaps);
    end
    if (seen.size() >= 6) begin
      check("cw cpi", 10, seen[5].cpi);
      check("cw pulses", 1, seen[5].pulses);
      check("cw dropped", 5, seen[5].dropped);
      check("cw dropped power", 50, seen[5].dropped_power);
      check("cw coefficient saturations", 5, seen[5].coef_saturations);
    end

    $display("%s status_smoke", (failed == 0) ? "PASS" : "FAIL");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
