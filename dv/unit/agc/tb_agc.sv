// =============================================================================
// tb_agc.sv : AGC smoke test against a model of its specification
// =============================================================================

module tb_agc;
  import prt_pkg::*;

  localparam int LATENCY = 10;
  localparam int PEAK_CUTOFF = 15;
  localparam int CLOCKS = 4000;

  // Continuous-wave peak restart: the marker of a notice arrives at
  // t - age + gate_delay + D + 62, and the peak restarts 14 groups before it
  localparam int NOTICE_TO_MARKER = 62;
  localparam int LEAD = 14;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  tree_group_t                    tree;
  marker_t                        marker;
  notice_t                        notice;
  ctrl_t                          ctrl;
  scene_t      [             1:0] scene;
  logic        [       LANES-1:0] dac_valid;
  group_t                         dac_data;
  logic        [       LANES-1:0] dac_ovr;
  logic                           pulse_marker;
  logic                           cpi_marker;
  marker_t                        out_marker;
  logic        [GAIN_SHIFT_W-1:0] gain_shift;
  logic        [ GAIN_FINE_W-1:0] gain_fine;
  logic        [             2:0] saturations;
  count_evt_t                     count;

  always #1 clk = ~clk;

  prt_agc u_agc (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tree        (tree),
      .i_marker      (marker),
      .i_ctrl        (ctrl),
      .i_notice      (notice),
      .i_scene       (scene),
      .o_dac_valid   (dac_valid),
      .o_dac_data    (dac_data),
      .o_dac_ovr     (dac_ovr),
      .o_pulse_marker(pulse_marker),
      .o_cpi_marker  (cpi_marker),
      .o_out_marker  (out_marker),
      .o_gain_shift  (gain_shift),
      .o_gain_fine   (gain_fine),
      .o_saturations (saturations),
      .o_count       (count)
  );

  // ===========================================================================
  // Model
  // ===========================================================================

  function automatic int lead_one(longint unsigned value);
    int position;
    position = -1;
    for (int b = 0; b < 64; b++) begin
      if (value[b]) position = b;
    end
    return position;
  endfunction

  function automatic longint scale_raw(longint s, int shift, int fine);
    return (s * longint'(fine) + (longint'(1) <<< (14 + shift))) >>> (15 + shift);
  endfunction

  function automatic int scale(longint s, int shift, int fine);
    longint y;
    y = scale_raw(s, shift, fine);
    if (y > 32767) y = 32767;
    if (y < -32768) y = -32768;
    return int'(y);
  endfunction

  // A lane saturates only when a value is clamped, not when it rounds to full scale
  function automatic logic clamped(longint s, int shift, int fine);
    longint y;
    y = scale_raw(s, shift, fine);
    return (y > 32767) || (y < -32768);
  endfunction

  // Smallest input whose output reaches y at this gain
  function automatic longint input_for(longint y, int shift, int fine);
    longint s;
    s = ((y <<< (15 + shift)) - (longint'(1) <<< (14 + shift))) / longint'(fine);
    while (scale_raw(s, shift, fine) < y) s++;
    while (scale_raw(s - 1, shift, fine) >= y) s--;
    return s;
  endfunction

  // Steps 1 to 9 of the automatic update
  function automatic void auto_update(longint unsigned peak, int target, inout int shift,
                                      inout int fine);
    int k, q, raw, index;
    longint unsigned m, seed, d, recip, product;
    if (peak == 0 || target == 0) return;
    k = lead_one(peak);
    m = (k <= 15) ? (peak << (15 - k)) : (peak >> (k - 15));
    index = int'((m >> 9) & 63);
    seed = (64'd1 << 31) / longint'(32768 + 512 * index + 256);
    d = (64'd1 << 32) - m * seed;
    recip = (seed * d) >> 31;
    product = longint'(target) * recip;
    q = lead_one(product);
    raw = 16 + k - q;
    if (raw < 0) begin
      shift = 0;
      fine  = 65535;
    end else if (raw > 40) begin
      shift = 40;
      fine  = int'(product >> (q - 14));
    end else begin
      shift = raw;
      fine  = int'(product >> (q - 15));
    end
  endfunction

  // ===========================================================================
  // Stimulus plan
  // ===========================================================================

  typedef struct {
    longint  value[2*LANES];
    marker_t mark;
    logic    live;
    int      mode;
    int      manual_shift;
    int      manual_fine;
    int      target;
  } input_t;

  input_t  history            [CLOCKS];
  notice_t notices            [CLOCKS];
  logic    restart            [CLOCKS];
  logic    cw_test = 1'b0;
  int      cw_restarts = 0;
  int      cw_late = 0;
  int      model_shift        [CLOCKS];
  int      model_fine         [CLOCKS];
  int      passed = 0;
  int      failed = 0;
  int      saturated_seen = 0;
  int      auto_steps = 0;

  // Manual CPI at 100, a pulse at 400, a CPI at 700 after a manual change,
  // a scene-first CPI at 1300 in automatic mode, then automatic CPIs
  function automatic marker_t plan_marker(int t);
    marker_t m;
    m = '0;
    m.valid = 1'b1;
    m.info.pulse = 16'(t);
    m.info.cpi = 16'(t / 100);
    case (t)
      100, 700, 2200, 2900: m.info.cpi_first = 1'b1;
      400, 1600, 2500: m.info.cpi_first = 1'b0;
      1300: begin
        m.info.cpi_first = 1'b1;
        m.info.scene_first = 1'b1;
        m.info.bank = 1'b1;
      end
      default: m.valid = 1'b0;
    endcase
    return m;
  endfunction

  // Quiet for 64 clocks before each CPI-first marker, as the scene rules keep
  function automatic logic quiet(int t);
    int starts[4] = '{700, 1300, 2200, 2900};
    foreach (starts[i]) begin
      if (t >= starts[i] - 64 && t < starts[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint draw(int t);
    int bits;
    longint value;
    bits  = (t < 1300) ? 30 + (t % 4) : ((t < 2200) ? 33 : 36 + (t % 3));
    value = (longint'($urandom) <<< 8) ^ longint'($urandom);
    value = value % (longint'(1) <<< bits);
    return ($urandom % 2) ? -value : value;
  endfunction

  function automatic void plan();
    for (int t = 0; t < CLOCKS; t++) begin
      history[t].live = (t >= 4);
      history[t].mark = plan_marker(t);
      history[t].mode = (t < 1000) ? int'(AGC_MANUAL) : int'(AGC_AUTO);
      history[t].manual_shift = (t < 500) ? 14 : 22;
      history[t].manual_fine = (t < 500) ? 'h9000 : 'hF000;
      history[t].target = (t < 2700) ? 'h4000 : 'h2000;
      for (int c = 0; c < 2 * LANES; c++) begin
        history[t].value[c] = quiet(t) ? 0 : draw(t);
      end
    end

    // Outputs exactly at full scale, and one step past it, at the manual gain
    history[200].value[0] = input_for(32767, 14, 'h9000);
    history[201].value[1] = input_for(32768, 14, 'h9000) - 1;
    history[202].value[2] = input_for(-32768, 14, 'h9000);
    history[203].value[3] = input_for(32768, 14, 'h9000);
    history[204].value[4] = input_for(-32768, 14, 'h9000) - 1;

    // The overrange flag covers both components of a lane, so the other
    // component of each of these lanes is held at zero
    history[200].value[1] = 0;
    history[201].value[0] = 0;
    history[202].value[3] = 0;
    history[203].value[2] = 0;
    history[204].value[5] = 0;

    // Spikes on both sides of the peak cutoff
    history[2200-PEAK_CUTOFF+1].value[3] = longint'(1) <<< 37;
    history[2900-PEAK_CUTOFF].value[6] = -(longint'(1) <<< 39);
  endfunction

  // A notice for the marker at m, made age clocks after its reference
  function automatic void plan_notice(int m, int age);
    marker_t mark;
    int      t;
    int      restart_at;
    mark = history[m].mark;
    t = m + age - NOTICE_TO_MARKER - int'(scene[mark.info.bank].gate_delay)
        - int'(scene[mark.info.bank].coarse_delay);
    notices[t].valid = 1'b1;
    notices[t].age = NOTICE_AGE_W'(age);
    notices[t].info = mark.info;
    if (mark.info.cpi_first && scene[mark.info.bank].cw_mode) begin
      restart_at = (m - LEAD > t) ? m - LEAD : t;
      restart[restart_at] = 1'b1;
      if (restart_at != m - LEAD) cw_late++;
      cw_restarts++;
    end
  endfunction

  // CPI-first markers every 400 to 500 clocks with no quiet gap, notices up
  // to three CPIs ahead, a late notice, a notice ahead of the reference, and
  // spikes on both sides of each restart
  function automatic void plan_cw();
    int starts[8] = '{1300, 1700, 2100, 2500, 2900, 3250, 3550, 3750};
    int ages  [8] = '{20, 3, -100, 27, 0, 57, 15, 35};
    for (int t = 0; t < CLOCKS; t++) begin
      history[t].mark   = '0;
      history[t].mode   = int'(AGC_AUTO);
      history[t].target = (t < 2000) ? 'h4000 : 'h1000;
      for (int c = 0; c < 2 * LANES; c++) begin
        history[t].value[c] = draw(t) >>> 6;
      end
    end
    foreach (starts[i]) begin
      marker_t m;
      m = '0;
      m.valid = 1'b1;
      m.info.pulse = 16'(i);
      m.info.cpi = 16'(i);
      m.info.cpi_first = 1'b1;
      m.info.scene_first = (i == 0);
      m.info.bank = (i >= 5);
      history[starts[i]].mark = m;
      // Pulses within the CPI, whose notices are ignored
      m.info.cpi_first = 1'b0;
      m.info.scene_first = 1'b0;
      history[starts[i]+150].mark = m;
    end
    foreach (starts[i]) begin
      plan_notice(starts[i], ages[i]);
      plan_notice(starts[i] + 150, 10);
      history[starts[i]-LEAD].value[i%8] = (longint'(1) <<< 37) + (longint'(i) <<< 33);
      history[starts[i]-LEAD-1].value[(i+3)%8] = -((longint'(1) <<< 35) + (longint'(i) <<< 32));
    end
  endfunction

  // Gain of every input group, from the gain selection rules
  function automatic void run_model();
    int shift = 17;
    int fine = 'h8000;
    int cpi_start = 4;
    int previous_start = 4;
    for (int t = 4; t < CLOCKS - 2; t++) begin
      marker_t m;
      logic    marker_cw;
      m = history[t].mark;
      marker_cw = scene[m.info.bank].cw_mode;
      if (restart[t]) begin
        previous_start = cpi_start;
        cpi_start = t;
      end
      if (m.valid && m.info.cpi_first) begin
        if (history[t+2].mode == int'(AGC_MANUAL)) begin
          shift = history[t+2].manual_shift;
          fine  = history[t+2].manual_fine;
        end else if (history[t+2].mode != int'(AGC_FROZEN)) begin
          if (m.info.scene_first) begin
            shift = int'(scene[m.info.bank].agc_init_shift);
            fine  = int'(scene[m.info.bank].agc_init_fine);
          end else begin
            longint unsigned peak;
            peak = 0;
            for (int u = marker_cw ? previous_start : cpi_start; u <= t - PEAK_CUTOFF; u++) begin
              for (int c = 0; c < 2 * LANES; c++) begin
                longint magnitude;
                magnitude = history[u].value[c];
                if (magnitude < 0) magnitude = -magnitude;
                if (longint'(magnitude) > longint'(peak)) peak = magnitude;
              end
            end
            auto_update(peak, history[t-8].target, shift, fine);
            auto_steps++;
            $display("automatic step at %0d: peak %0d target %0d gives shift %0d fine %0d", t,
                     peak, history[t-8].target, shift, fine);
          end
        end
        if (!marker_cw) cpi_start = t;
      end
      model_shift[t] = shift;
      model_fine[t]  = fine;
    end
  endfunction

  // ===========================================================================
  // Drive and check
  // ===========================================================================

  task automatic check(string what, longint want, longint seen, int t);
    if (want == seen) begin
      passed++;
    end else begin
      failed++;
      if (failed < 12) $display("ERROR clock %0d: %s expected %0d seen %0d", t, what, want, seen);
    end
  endtask

  initial begin
    void'($urandom(7));
    tree = '0;
    marker = '0;
    ctrl = '0;
    scene = '0;
    scene[1].agc_init_shift = 6'd20;
    scene[1].agc_init_fine = 16'hA000;
    for (int t = 0; t < CLOCKS; t++) begin
      notices[t] = '0;
      restart[t] = 1'b0;
    end
    plan();
    if ($test$plusargs("test=agc_cw")) begin
      cw_test = 1'b1;
      scene[0].cw_mode = 1'b1;
      scene[0].gate_delay = 16'd100;
      scene[0].coarse_delay = 15'd1000;
      scene[0].agc_init_shift = 6'd18;
      scene[0].agc_init_fine = 16'h9000;
      scene[1].cw_mode = 1'b1;
      scene[1].gate_delay = 16'd0;
      scene[1].coarse_delay = 15'd0;
      plan_cw();
    end else begin
      // Notices of pulsed scenes leave the peak as it was
      plan_notice(1300, 5);
      plan_notice(2200, 0);
      plan_notice(2900, -20);
    end
    run_model();

    for (int t = 0; t < CLOCKS - 2; t++) begin
      rst_n = history[t].live;
      marker = history[t].mark;
      notice = notices[t];
      ctrl.agc_mode = agc_mode_e'(history[t].mode);
      ctrl.agc_manual_shift = GAIN_SHIFT_W'(history[t].manual_shift);
      ctrl.agc_manual_fine = GAIN_FINE_W'(history[t].manual_fine);
      ctrl.agc_target = 15'(history[t].target);
      for (int lane = 0; lane < LANES; lane++) begin
        tree[lane].re = TREE_W'(history[t].value[2*lane]);
        tree[lane].im = TREE_W'(history[t].value[2*lane+1]);
      end

      @(posedge clk);
      #0.5;

      // The output now carries the group of LATENCY clocks before
      if (t >= LATENCY + 4) begin
        int src;
        int lanes_saturated;
        src = t + 1 - LATENCY;
        lanes_saturated = 0;
        check("valid", 4'hF, dac_valid, t);
        check("marker", history[src].mark.valid, pulse_marker, t);
        check("cpi marker", history[src].mark.valid && history[src].mark.info.cpi_first, cpi_marker,
              t);
        if (history[src].mark.valid) begin
          check("marker info", history[src].mark.info, out_marker.info, t);
        end
        check("gain shift", model_shift[src], gain_shift, t);
        check("gain fine", model_fine[src], gain_fine, t);
        for (int lane = 0; lane < LANES; lane++) begin
          int   want_re;
          int   want_im;
          logic clipped;
          want_re = scale(history[src].value[2*lane], model_shift[src], model_fine[src]);
          want_im = scale(history[src].value[2*lane+1], model_shift[src], model_fine[src]);
          clipped = clamped(history[src].value[2*lane], model_shift[src], model_fine[src]) ||
              clamped(history[src].value[2*lane+1], model_shift[src], model_fine[src]);
          check("re", want_re, dac_data[lane].re, t);
          check("im", want_im, dac_data[lane].im, t);
          check("ovr", clipped, dac_ovr[lane], t);
          lanes_saturated += int'(clipped);
        end
        saturated_seen += lanes_saturated;
        check("saturations", lanes_saturated, saturations, t);
        check("count", lanes_saturated != 0, count[CNT_OUT_SAT], t);
      end else if (t < 3) begin
        check("valid in reset", 0, dac_valid, t);
        check("data in reset", 0, dac_data, t);
      end
    end

    if (saturated_seen == 0 && !cw_test) begin
      failed++;
      $display("ERROR no saturation exercised");
    end
    if (auto_steps < 2) begin
      failed++;
      $display("ERROR automatic steps missing");
    end
    if (cw_test && (cw_restarts != 8 || cw_late != 1)) begin
      failed++;
      $display("ERROR continuous-wave restarts %0d, late %0d", cw_restarts, cw_late);
    end
    $display("%s %s", (failed == 0) ? "PASS" : "FAIL", cw_test ? "agc_cw" : "agc_smoke");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
