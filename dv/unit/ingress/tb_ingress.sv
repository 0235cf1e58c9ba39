// =============================================================================
// tb_ingress.sv : prt_ingress smoke test against a model of its spec
// =============================================================================

module tb_ingress
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
);

  localparam int FIRST = 10;
  localparam int GROUPS = 2690;
  localparam int LAST = FIRST + GROUPS;
  localparam int ALIGN = ALIGN_CLOCKS;
  localparam int LATENCY = LAT_INGRESS;
  localparam int DC_SHIFT = 4;
  localparam int ENV_HIGH = 5000;
  localparam int ENV_LOW = 1000;
  localparam int ENV_MIN = 3;
  localparam int PULSES = 11;
  localparam int CW_RUNS = 2;

  typedef struct {
    int reference;
    bit envelope;
    bit bank;
    int delay;
    int width;
    int arm;
    bit cw;
    int stop;
  } pulse_t;

  typedef struct {
    int clock;
    int code;
    int pulse;
    int info;
  } log_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                        clk;
  logic                        rst_n;
  logic            [LANES-1:0] adc_valid;
  group_t                      adc_data;
  logic            [LANES-1:0] adc_ovr;
  ctrl_t                       ctrl;
  scene_t          [      1:0] scene;
  pulse_cmd_t                  gate_cmd;
  logic                        gate_stop;
  group_t                      data;
  logic                        gate;
  pulse_cmd_t                  tag;
  logic                        tag_empty;
  log_evt_t                    log_entry;
  ingress_report_t             report;
  count_evt_t                  count;

  prt_ingress #(
      .BUILD(BUILD)
  ) u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_adc_valid(adc_valid),
      .i_adc_data (adc_data),
      .i_adc_ovr  (adc_ovr),
      .i_ctrl     (ctrl),
      .i_scene    (scene),
      .i_gate_cmd (gate_cmd),
      .i_gate_stop(gate_stop),
      .o_data     (data),
      .o_gate     (gate),
      .o_tag      (tag),
      .o_tag_empty(tag_empty),
      .o_log      (log_entry),
      .o_report   (report),
      .o_count    (count)
  );

  // ===========================================================================
  // Stimulus tables
  // ===========================================================================

  int     in_re   [  LAST] [LANES];
  int     in_im   [  LAST] [LANES];
  bit     in_valid[  LAST] [LANES];
  bit     in_ovr  [  LAST] [LANES];
  pulse_t pulses  [PULSES];
  int     rng;

  // DC settings of each clock, and the gate of each CW run
  bit     dc_enable_at[LAST + LATENCY];
  int     dc_shift_at [LAST + LATENCY];
  int     run_open    [CW_RUNS];
  int     run_close   [CW_RUNS];

  function automatic int next_random();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >>> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int noise();
    return (next_random() & 511) - 256;
  endfunction

  function automatic void make_stimulus();
    rng = 32'h1234_5678;
    for (int m = 0; m < LAST; m++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        in_re[m][lane] = 300 + 40 * lane + noise();
        in_im[m][lane] = -150 + noise();
        in_valid[m][lane] = (m >= FIRST);
        in_ovr[m][lane] = 0;
      end
    end

    // Gaps and overrange inside the first gate
    in_valid[130][2] = 0;
    for (int lane = 0; lane < LANES; lane++) in_valid[135][lane] = 0;
    in_ovr[140][2] = 1;
    in_ovr[141][0] = 1;
    in_ovr[141][1] = 1;
    in_ovr[135][3] = 1;

    // Burst that opens the envelope gate of pulse 1
    for (int m = 430; m < 440; m++) begin
      in_re[m][1] = 12000;
      in_im[m][3] = -12000;
    end

    // Full-scale input saturates the correction
    for (int lane = 0; lane < LANES; lane++) begin
      in_re[150][lane] = -32768;
      in_im[150][lane] = 32767;
    end

    pulses[0] = '{100, 0, 0, 20, 40, 0, 0, -1};
    pulses[1] = '{400, 1, 1, 10, 40, 50, 0, -1};
    pulses[2] = '{700, 1, 1, 10, 40, 50, 0, -1};
    pulses[3] = '{900, 0, 0, 0, 1, 0, 0, -1};

    // A short burst held for the minimum width, and a long one cut at the width
    pulses[4] = '{1000, 1, 1, 10, 40, 50, 0, -1};
    pulses[5] = '{1100, 1, 1, 10, 40, 50, 0, -1};
    for (int m = 1020; m < 1022; m++) in_re[m][0] = 9000;
    for (int m = 1120; m < 1180; m++) in_im[m][2] = 9000;

    // A CW run over two banks with changing gate delays, one of them zero,
    // with the envelope mode set. The stop comes with the last update's delay.
    pulses[6] = '{1300, 0, 0, 20, 0, 0, 1, -1};
    pulses[7] = '{1500, 0, 1, 5, 0, 0, 1, -1};
    pulses[8] = '{1700, 0, 0, 0, 0, 0, 1, -1};
    pulses[9] = '{1900, 0, 1, 30, 0, 0, 1, 2100};

    // A second run of one update at zero delay
    pulses[10] = '{2300, 0, 0, 0, 0, 0, 1, 2500};

    // Faults on both sides of every change of update and of the stop
    in_valid[1504][1] = 0;
    in_valid[1505][3] = 0;
    in_ovr[1699][0] = 1;
    in_ovr[1700][2] = 1;
    in_valid[1800][0] = 0;
    in_valid[1800][2] = 0;
    in_ovr[2129][1] = 1;
    in_valid[2130][1] = 0;
    in_ovr[2131][1] = 1;
    in_ovr[2300][0] = 1;
    in_valid[2499][3] = 0;

    // DC settings written in pulsed mode, and during both CW runs, where they
    // wait for the gate close. The write in clock g0 + 27 of the first run
    // still reaches its held estimate, and the second run holds a zero one.
    for (int n = 0; n < LAST + LATENCY; n++) begin
      dc_enable_at[n] = 1'b1;
      dc_shift_at[n] = DC_SHIFT;
    end
    for (int n = 560; n < 1250; n++) dc_shift_at[n] = 5;
    for (int n = 1200; n < 1230; n++) dc_enable_at[n] = 1'b0;
    for (int n = 1347; n < LAST + LATENCY; n++) dc_shift_at[n] = 3;
    for (int n = 1400; n < LAST + LATENCY; n++) dc_shift_at[n] = 2;
    for (int n = 1600; n < 1800; n++) dc_enable_at[n] = 1'b0;
    for (int n = 2290; n < 2400; n++) dc_enable_at[n] = 1'b0;
    for (int n = 2450; n < LAST + LATENCY; n++) dc_shift_at[n] = 6;
    run_open[0]  = 1320;
    run_close[0] = 2130;
    run_open[1]  = 2300;
    run_close[1] = 2500;

    // Each part of a CW gate runs to the next update's start or to the stop
    for (int p = 0; p < PULSES; p++) begin
      if (pulses[p].cw) begin
        int last;
        if (pulses[p].stop >= 0) last = pulses[p].stop + pulses[p].delay - 1;
        else last = pulses[p+1].reference + pulses[p+1].delay - 1;
        pulses[p].width = last - (pulses[p].reference + pulses[p].delay) + 1;
      end
    end
  endfunction

  // ===========================================================================
  // Model, from the ingress unit specification
  // ===========================================================================

  int exp_re   [LAST + LATENCY][LANES];
  int exp_im   [LAST + LATENCY][LANES];
  bit exp_gate [LAST + LATENCY];
  int exp_tag  [LAST + LATENCY];
  bit exp_tag_empty [LAST + LATENCY];
  int exp_report [LAST + LATENCY];
  int exp_report_ovr [LAST + LATENCY];
  int exp_report_gaps [LAST + LATENCY];
  log_t exp_log[$];
  int exp_ovr_pulses;
  int exp_gap_pulses;

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic longint dc_of(longint acc, int shift);
    if (shift == 0) return sat16(acc);
    return sat16((acc + (longint'(1) << (shift - 1))) >>> shift);
  endfunction

  // CW run whose gate holds group m, or whose held estimate group m takes
  function automatic int cw_gate_run(int m);
    for (int r = 0; r < CW_RUNS; r++) begin
      if (m >= run_open[r] && m < run_close[r]) return r;
    end
    return -1;
  endfunction

  function automatic int cw_held_run(int m);
    for (int r = 0; r < CW_RUNS; r++) begin
      if (m >= run_open[r] + 2 && m <= run_close[r] + 2) return r;
    end
    return -1;
  endfunction

  // Estimate subtracted from group m, with the register values of each clock
  function automatic longint estimate(int m, const ref longint hist[LAST][LANES], int lane);
    int run;
    int at;
    longint acc;
    run = cw_held_run(m);
    if (run >= 0) begin
      at  = run_open[run] + 28;
      acc = hist[run_open[run]-1][lane];
    end else begin
      at  = m + 26;
      acc = (m >= 3) ? hist[m-3][lane] : 0;
    end
    return dc_enable_at[at] ? dc_of(acc, dc_shift_at[at]) : 0;
  endfunction

  function automatic bit good_of(int m, int lane);
    if (BUILD == BUILD_W) begin
      return in_valid[m][0] && in_valid[m][1] && in_valid[m][2] && in_valid[m][3];
    end
    return in_valid[m][lane];
  endfunction

  function automatic bit partial_of(int m);
    int n;
    n = 0;
    for (int lane = 0; lane < LANES; lane++) n += int'(in_valid[m][lane]);
    return (BUILD == BUILD_W) && (n != 0) && (n != LANES);
  endfunction

  function automatic void run_model();
    longint acc_re[LANES];
    longint acc_im[LANES];
    longint hist_re[LAST][LANES];
    longint hist_im[LAST][LANES];
    int cor_re[LANES];
    int cor_im[LANES];
    int envelope;
    int pulse_of[LAST];
    int phase[LAST];  // 0 none, 1 armed, 2 gated
    int opened[PULSES];
    int last_gated[PULSES];
    int ovr[PULSES];
    int gaps[PULSES];
    int mismatch[PULSES];
    int envelope_at[LAST];

    for (int lane = 0; lane < LANES; lane++) begin
      acc_re[lane] = 0;
      acc_im[lane] = 0;
    end
    for (int m = 0; m < LAST + LATENCY; m++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        exp_re[m][lane] = 0;
        exp_im[m][lane] = 0;
      end
      exp_gate[m] = 0;
      exp_tag[m] = -1;
      exp_tag_empty[m] = 0;
      exp_report[m] = -1;
    end
    for (int p = 0; p < PULSES; p++) begin
      opened[p] = -1;
      last_gated[p] = -1;
      ovr[p] = 0;
      gaps[p] = 0;
      mismatch[p] = 0;
    end

    for (int m = 0; m < LAST; m++) begin
      // Correction with the estimate after group m - 3
      for (int lane = 0; lane < LANES; lane++) begin
        longint dc_re;
        longint dc_im;
        dc_re = estimate(m, hist_re, lane);
        dc_im = estimate(m, hist_im, lane);
        cor_re[lane] = good_of(m, lane) ? sat16(in_re[m][lane] - dc_re) : 0;
        cor_im[lane] = good_of(m, lane) ? sat16(in_im[m][lane] - dc_im) : 0;
      end
      envelope = 0;
      for (int lane = 0; lane < LANES; lane++) begin
        if ((cor_re[lane] < 0 ? -cor_re[lane] : cor_re[lane]) > envelope)
          envelope = cor_re[lane] < 0 ? -cor_re[lane] : cor_re[lane];
        if ((cor_im[lane] < 0 ? -cor_im[lane] : cor_im[lane]) > envelope)
          envelope = cor_im[lane] < 0 ? -cor_im[lane] : cor_im[lane];
      end
      envelope_at[m] = envelope;

      // Gate of the pulse whose window holds group m
      phase[m] = 0;
      pulse_of[m] = -1;
      for (int p = 0; p < PULSES; p++) begin
        int start;
        start = pulses[p].reference + pulses[p].delay;
        if (!pulses[p].envelope) begin
          if (m >= start && m < start + pulses[p].width) phase[m] = 2;
        end else if (opened[p] < 0) begin
          if (m >= start && m < start + pulses[p].arm) begin
            if (envelope > ENV_HIGH) begin
              opened[p] = m;
              phase[m]  = 2;
            end else begin
              phase[m] = 1;
            end
          end
        end else if (last_gated[p] == m - 1) begin
          int j;
          j = m - opened[p];
          if (!(j >= pulses[p].width || (j >= ENV_MIN && envelope < ENV_LOW))) phase[m] = 2;
        end
        if (phase[m] != 0) pulse_of[m] = p;
        if (phase[m] == 2) begin
          if (last_gated[p] < 0) begin
            exp_tag[m+LATENCY] = p;
          end
          last_gated[p] = m;
          for (int lane = 0; lane < LANES; lane++) begin
            if (!good_of(m, lane)) gaps[p]++;
            else if (in_ovr[m][lane]) ovr[p]++;
          end
          mismatch[p] += int'(partial_of(m));
        end
        if (phase[m] != 0) break;
      end

      if (phase[m] == 2) begin
        exp_gate[m+LATENCY] = 1;
        for (int lane = 0; lane < LANES; lane++) begin
          exp_re[m+LATENCY][lane] = cor_re[lane];
          exp_im[m+LATENCY][lane] = cor_im[lane];
        end
      end

      // Tracker update outside the gate and the arming window, with the
      // settings of clock m + 28; a CW gate neither updates nor clears it
      for (int lane = 0; lane < LANES; lane++) begin
        if (cw_gate_run(m) >= 0) begin
        end else if (!dc_enable_at[m+28]) begin
          acc_re[lane] = 0;
          acc_im[lane] = 0;
        end else if (good_of(m, lane) && phase[m] == 0) begin
          acc_re[lane] = acc_re[lane] - (acc_re[lane] >>> dc_shift_at[m+28]) + in_re[m][lane];
          acc_im[lane] = acc_im[lane] - (acc_im[lane] >>> dc_shift_at[m+28]) + in_im[m][lane];
        end
        hist_re[m][lane] = acc_re[lane];
        hist_im[m][lane] = acc_im[lane];
      end
    end

    // Reports and log entries
    for (int p = 0; p < PULSES; p++) begin
      int at;
      int entry;
      if (last_gated[p] < 0) begin
        at = pulses[p].reference + pulses[p].delay + pulses[p].arm - 1 + LATENCY;
        exp_tag[at] = p;
        exp_tag_empty[at] = 1;
        exp_report[at] = p;
        exp_report_ovr[at] = 0;
        exp_report_gaps[at] = 0;
        exp_log.push_back('{at, int'(LOG_ENVELOPE_MISS), p, 0});
      end else begin
        at = last_gated[p] + 1 + LATENCY;
        exp_report[at] = p;
        exp_report_ovr[at] = ovr[p];
        exp_report_gaps[at] = gaps[p];
        exp_ovr_pulses += int'(ovr[p] != 0);
        exp_gap_pulses += int'(gaps[p] != 0);
        entry = 0;
        if (ovr[p] != 0) exp_log.push_back('{at + entry++, int'(LOG_OVERRANGE), p, ovr[p]});
        if (gaps[p] != 0) exp_log.push_back('{at + entry++, int'(LOG_GAP), p, gaps[p]});
        if (mismatch[p] != 0) begin
          exp_log.push_back('{at + entry++, int'(LOG_LANE_MISMATCH), p, mismatch[p]});
        end
      end
    end
  endfunction

  // ===========================================================================
  // Clock and drive
  // ===========================================================================

  int clock;
  int passed;
  int failed;
  int data_errors;
  log_t seen_log[$];
  int strobes[COUNTERS];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) clock <= clock + 1;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  always @(negedge clk) begin
    int m;
    m = clock;
    if (m < LAST) begin
      for (int lane = 0; lane < LANES; lane++) begin
        adc_data[lane].re = 16'(in_re[m][lane]);
        adc_data[lane].im = 16'(in_im[m][lane]);
        adc_valid[lane] = in_valid[m][lane];
        adc_ovr[lane] = in_ovr[m][lane];
      end
    end else begin
      adc_valid = '0;
      adc_ovr   = '0;
    end

    if (m < LAST + LATENCY) begin
      ctrl.dc_enable = dc_enable_at[m];
      ctrl.dc_shift  = 4'(dc_shift_at[m]);
    end
    gate_cmd  = '0;
    gate_stop = 1'b0;
    for (int p = 0; p < PULSES; p++) begin
      if (m == pulses[p].reference + ALIGN) begin
        gate_cmd.valid = 1'b1;
        gate_cmd.info.pulse = 16'(p);
        gate_cmd.info.cpi = 16'(7);
        gate_cmd.info.bank = pulses[p].bank;
        ctrl.gate_envelope = pulses[p].envelope || pulses[p].cw;
        scene[pulses[p].bank].cw_mode = pulses[p].cw;
        scene[pulses[p].bank].gate_delay = 16'(pulses[p].delay);
        scene[pulses[p].bank].gate_width = pulses[p].cw ? 16'd3 : 16'(pulses[p].width);
        scene[pulses[p].bank].arm_window = 16'(pulses[p].arm);
      end
      if (pulses[p].cw && (m == pulses[p].stop + ALIGN)) begin
        gate_stop = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Compare, from the first clock after reset
  // ===========================================================================

  always @(negedge clk) begin
    int c;
    c = clock;
    if (c >= FIRST && c < LAST + LATENCY) begin
      bit same;
      same = (gate == exp_gate[c]);
      for (int lane = 0; lane < LANES; lane++) begin
        same &= (int'(data[lane].re) == exp_re[c][lane]) && (int'(data[lane].im) == exp_im[c][lane]);
      end
      if (!same) begin
        data_errors++;
        if (data_errors < 5) begin
          $display("clock %0d: gate %0d/%0d lane0 %0d,%0d expected %0d,%0d", c, gate, exp_gate[c],
                   data[0].re, data[0].im, exp_re[c][0], exp_im[c][0]);
        end
      end
      if (tag.valid || exp_tag[c] >= 0) begin
        check(
            tag.valid && (int'(tag.info.pulse) == exp_tag[c]) && (tag_empty == exp_tag_empty[c])
              && (tag.info.bank == pulses[exp_tag[c]].bank),
            $sformatf(
            "tag at %0d: %0d pulse %0d empty %0d, expected %0d empty %0d",
            c,
            tag.valid,
            tag.info.pulse,
            tag_empty,
            exp_tag[c],
            exp_tag_empty[c]
            ));
      end
      if (report.valid || exp_report[c] >= 0) begin
        check(
            report.valid && (int'(report.info.pulse) == exp_report[c]) &&
              (int'(report.overrange) == exp_report_ovr[c]) &&
              (int'(report.gaps) == exp_report_gaps[c]),
            $sformatf(
            "report at %0d: %0d pulse %0d ovr %0d gaps %0d, expected %0d %0d %0d",
            c,
            report.valid,
            report.info.pulse,
            report.overrange,
            report.gaps,
            exp_report[c],
            exp_report_ovr[c],
            exp_report_gaps[c]
            ));
      end
      if (log_entry.valid) begin
        seen_log.push_back('{c, int'(log_entry.code), int'(log_entry.pulse), int'(log_entry.info)});
      end
      for (int i = 0; i < COUNTERS; i++) strobes[i] += int'(count[i]);
    end
  end

  initial begin
    rst_n = 1'b0;
    ctrl = '0;
    ctrl.dc_enable = 1'b1;
    ctrl.dc_shift = 4'(DC_SHIFT);
    ctrl.env_high = 16'(ENV_HIGH);
    ctrl.env_low = 16'(ENV_LOW);
    ctrl.env_min_width = 16'(ENV_MIN);
    scene = '0;
    clock = 0;
    adc_valid = '0;
    adc_ovr = '0;
    adc_data = '0;
    gate_cmd = '0;
    gate_stop = 1'b0;
    exp_ovr_pulses = 0;
    exp_gap_pulses = 0;
    make_stimulus();
    run_model();

    while (clock < FIRST) @(negedge clk);
    rst_n = 1'b1;
    while (clock < LAST + LATENCY) @(negedge clk);
    @(negedge clk);

    check(data_errors == 0, $sformatf("%0d output groups differ", data_errors));
    check(seen_log.size() == exp_log.size(), $sformatf(
          "%0d log entries, expected %0d", seen_log.size(), exp_log.size()));
    foreach (exp_log[i]) begin
      if (i < seen_log.size()) begin
        check(seen_log[i] == exp_log[i], $sformatf(
              "log %0d: clock %0d code %0d pulse %0d info %0d, expected %0d %0d %0d %0d",
              i,
              seen_log[i].clock,
              seen_log[i].code,
              seen_log[i].pulse,
              seen_log[i].info,
              exp_log[i].clock,
              exp_log[i].code,
              exp_log[i].pulse,
              exp_log[i].info
              ));
      end
    end
    check(exp_ovr_pulses == 5 && exp_gap_pulses == 5, $sformatf(
          "model counts %0d overrange and %0d gap pulses", exp_ovr_pulses, exp_gap_pulses));
    check(strobes[CNT_OVR_PULSES] == exp_ovr_pulses, $sformatf(
          "overrange pulses %0d", strobes[CNT_OVR_PULSES]));
    check(strobes[CNT_GAP_PULSES] == exp_gap_pulses, $sformatf(
          "gap pulses %0d", strobes[CNT_GAP_PULSES]));
    check(strobes[CNT_ENV_MISSING] == 1, $sformatf("envelope misses %0d", strobes[CNT_ENV_MISSING]
          ));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
