// =============================================================================
// tb_clutter.sv : clutter unit self-checking testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_clutter #(
    parameter int BUILD = 0
);
  import prt_pkg::*;

  localparam bit BUILD_IS_M = (BUILD == 1);
  localparam int CHANNELS = BUILD_IS_M ? 4 : 1;
  localparam int CELLS = 1024;
  localparam int WINDOW = 2048;
  localparam int PERIOD = 2200;
  localparam int STAT_WINDOWS = 60;
  localparam int STAT_SKIP = 20;

  logic                clk = 1'b0;
  logic                rst_n = 1'b0;
  marker_t             release_marker;
  marker_t             marker;
  ctrl_t               ctrl;
  scene_t      [  1:0] scene;
  logic                profile_rd_en;
  logic                profile_rd_bank;
  logic        [  6:0] profile_rd_addr;
  logic        [127:0] profile_rd_data;
  tree_group_t         clutter;

  always #1 clk = ~clk;

  prt_clutter #(
      .BUILD(build_e'(BUILD))
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_release        (release_marker),
      .i_marker         (marker),
      .i_ctrl           (ctrl),
      .i_scene          (scene),
      .o_profile_rd_en  (profile_rd_en),
      .o_profile_rd_bank(profile_rd_bank),
      .o_profile_rd_addr(profile_rd_addr),
      .i_profile_rd_data(profile_rd_data),
      .o_clutter        (clutter)
  );

  // ===========================================================================
  // Environment: profile tables and the tap bank marker delay
  // ===========================================================================

  logic [15:0] profile[2][CELLS];

  always_ff @(posedge clk) begin
    if (profile_rd_en) begin
      for (int e = 0; e < 8; e++) begin
        profile_rd_data[16*e+:16] <= profile[profile_rd_bank][8*profile_rd_addr+e];
      end
    end
  end

  marker_t marker_line[LAT_TAPS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT_TAPS; i++) marker_line[i] <= '0;
    end else begin
      marker_line[0] <= release_marker;
      for (int i = 1; i < LAT_TAPS; i++) marker_line[i] <= marker_line[i-1];
    end
  end

  assign marker = marker_line[LAT_TAPS-1];

  // ===========================================================================
  // Capture: the output of clock m + 1 + j is window clock j
  // ===========================================================================

  longint cycle = 0;
  longint marker_cycle = -100000;
  longint got[WINDOW][4][2];
  bit outside_zero = 1'b1;
  bit capture_on = 1'b0;

  always @(negedge clk) begin
    longint j;
    cycle++;
    if (marker.valid) marker_cycle = cycle;
    j = cycle - marker_cycle - 1;
    if (j >= 0 && j < WINDOW) begin
      for (int lane = 0; lane < 4; lane++) begin
        got[j][lane][0] = longint'($signed(clutter[lane].re));
        got[j][lane][1] = longint'($signed(clutter[lane].im));
      end
    end else if (capture_on && clutter != '0) begin
      outside_zero = 1'b0;
    end
  end

  // ===========================================================================
  // Model, from the specification
  // ===========================================================================

  int unsigned radius_table[544];
  int unsigned cos_table[256];
  logic [63:0] source_state[3];
  longint state_new[CELLS][2];
  longint state_old[CELLS][2];
  bit primed = 1'b0;
  longint expect_value[WINDOW][4][2];
  localparam logic [31:0] HI[3] = '{32'h428A2F98, 32'hB5C0FBCF, 32'h3956C25B};
  localparam logic [31:0] LO[3] = '{32'h71374491, 32'hE9B5DBA5, 32'h59F111F1};

  function automatic int radius_index(int unsigned u);
    int zeros;
    int unsigned shifted;
    zeros = 16;
    for (int b = 0; b < 16; b++) begin
      if (u[b]) zeros = 15 - b;
    end
    shifted = (u << zeros) & 32'hFFFF;
    return zeros * 32 + int'((shifted >> 10) & 32'h1F);
  endfunction

  task automatic build_tables();
    real sums  [544];
    int  counts[544];
    int  index;
    foreach (sums[i]) begin
      sums[i]   = 0.0;
      counts[i] = 0;
    end
    for (int u = 0; u < 65536; u++) begin
      index = radius_index(u);
      sums[index] += -2.0 * $ln((real'(u) + 0.5) / 65536.0);
      counts[index]++;
    end
    foreach (radius_table[i]) begin
      radius_table[i] = (counts[i] == 0) ? 0 :
          int'($floor($sqrt(sums[i] / counts[i]) * 8192.0 + 0.5));
    end
    foreach (cos_table[i]) begin
      cos_table[i] = int
          '($floor(32768.0 * $cos(2.0 * 3.14159265358979323846 * (real'(i) + 0.5) / 1024.0) + 0.5));
    end
  endtask

  function automatic void seed_source(int k, logic [31:0] seed);
    source_state[k] = {seed ^ HI[k], seed ^ LO[k]};
  endfunction

  function automatic void draw(int k, output longint re, output longint im);
    logic [31:0] bits;
    logic [63:0] state;
    int unsigned u;
    int unsigned a;
    longint radius, ca, cb, c, s;
    state = source_state[k];
    for (int j = 0; j < 32; j++) bits[j] = state[j] ^ state[j+1] ^ state[j+3] ^ state[j+4];
    source_state[k] = {bits, state[63:32]};
    u = bits[15:0];
    a = bits[25:16];
    radius = radius_table[radius_index(u)];
    ca = cos_table[a%256];
    cb = cos_table[255-(a%256)];
    case (a / 256)
      0: begin
        c = ca;
        s = cb;
      end
      1: begin
        c = -cb;
        s = ca;
      end
      2: begin
        c = -ca;
        s = -cb;
      end
      default: begin
        c = cb;
        s = -ca;
      end
    endcase
    re = (radius * c + 32768) >>> 16;
    im = (radius * s + 32768) >>> 16;
  endfunction

  // CORDIC rotation of the Amplitude unit specification, section 4.9
  localparam int ATAN[16] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81
  };

  function automatic longint sat18(longint value);
    if (value > 131071) return 131071;
    if (value < -131072) return -131072;
    return value;
  endfunction

  function automatic void cordic(int phase, output longint re, output longint im);
    longint u, q, z, x, y, xn, yn;
    u = ((longint'(phase) << 8) + (1 << 21)) % (1 << 24);
    q = u >> 22;
    z = (u % (1 << 22)) - (1 << 21);
    case (q)
      0: begin
        x = 16 * 39797;
        y = 0;
      end
      1: begin
        x = 0;
        y = 16 * 39797;
      end
      2: begin
        x = -16 * 39797;
        y = 0;
      end
      default: begin
        x = 0;
        y = -16 * 39797;
      end
    endcase
    for (int i = 0; i < 16; i++) begin
      if (z >= 0) begin
        xn = x - (y >>> i);
        yn = y + (x >>> i);
        z  = z - ATAN[i];
      end else begin
        xn = x + (y >>> i);
        yn = y - (x >>> i);
        z  = z + ATAN[i];
      end
      x = xn;
      y = yn;
    end
    re = sat18((x + 8) >>> 4);
    im = sat18((y + 8) >>> 4);
  endfunction

  // Drive of the independent part: the drive times the root of the AR(2)
  // power gain, from exact integers
  function automatic longint own_drive(logic bank);
    longint a1, a2, upper, lower, pole, gain, root;
    a1 = longint'($signed(scene[bank].clutter_a1));
    a2 = longint'($signed(scene[bank].clutter_a2));
    upper = 16384 - a2;
    lower = 16384 + a2;
    pole = upper * upper - a1 * a1;
    if (upper <= 0 || lower <= 0 || pole <= 0) begin
      gain = longint'(1) << 32;
    end else begin
      gain = (upper << 44) / (lower * pole);
      if (gain > (longint'(1) << 32)) gain = longint'(1) << 32;
    end
    root = isqrt(gain);
    return (root * longint'(scene[bank].clutter_drive)) >> 8;
  endfunction

  function automatic longint isqrt(longint value);
    longint root;
    root = longint'($floor($sqrt(real'(value))));
    while ((root + 1) * (root + 1) <= value) root++;
    while (root * root > value) root--;
    return root;
  endfunction

  // One window of the model, filling expect_value
  function automatic void model_window(logic bank, bit scene_first);
    longint a1, a2, drive, value[2], newer[2], older[2], g[2], acc, t;
    longint h[4][2], cosv[4], sinv[4], alpha, beta, rotated[2], own[2], drive_own;
    longint scaled[CELLS+1][4][2];
    longint p;
    bit zero_state;
    int c, f;
    a1 = longint'($signed(scene[bank].clutter_a1));
    a2 = longint'($signed(scene[bank].clutter_a2));
    drive = longint'(scene[bank].clutter_drive);
    alpha = isqrt((65536 - longint'(scene[bank].clutter_indep)) * 65536);
    beta = isqrt(longint'(scene[bank].clutter_indep) * 65536);
    drive_own = own_drive(bank);
    for (int ch = 0; ch < 4; ch++) cordic(int'(scene[bank].clutter_phase[ch]), cosv[ch], sinv[ch]);
    zero_state = scene_first || !primed;
    if (scene_first) begin
      for (int k = 0; k < 3; k++) seed_source(k, scene[bank].clutter_seed);
    end
    for (c = 0; c < CELLS; c++) begin
      draw(0, g[0], g[1]);
      if (BUILD_IS_M) begin
        draw(1, h[0][0], h[0][1]);
        draw(1, h[1][0], h[1][1]);
        draw(2, h[2][0], h[2][1]);
        draw(2, h[3][0], h[3][1]);
      end
      p = longint'(profile[bank][c]);
      for (int part = 0; part < 2; part++) begin
        newer[part] = zero_state ? 0 : state_new[c][part];
        older[part] = zero_state ? 0 : state_old[c][part];
        acc = a1 * newer[part] + a2 * older[part];
        t = (4 * acc + drive * g[part] + 32768) >>> 16;
        value[part] = sat18(t);
        state_old[c][part] = newer[part];
        state_new[c][part] = value[part];
      end
      if (!BUILD_IS_M) begin
        scaled[c][0][0] = value[0] * p;
        scaled[c][0][1] = value[1] * p;
      end else begin
        for (int ch = 0; ch < 4; ch++) begin
          rotated[0] = (value[0] * cosv[ch] - value[1] * sinv[ch] + 32768) >>> 16;
          rotated[1] = (value[0] * sinv[ch] + value[1] * cosv[ch] + 32768) >>> 16;
          for (int part = 0; part < 2; part++) begin
            own[part] = sat18((drive_own * h[ch][part] + 32768) >>> 16);
            scaled[c][ch][part] = ((alpha * rotated[part] + beta * own[part] + 32768) >>> 16) * p;
          end
        end
      end
    end
    scaled[CELLS] = scaled[CELLS-1];
    primed = 1'b1;
    for (int j = 0; j < WINDOW; j++) begin
      c = j >> 1;
      for (int lane = 0; lane < 4; lane++) begin
        for (int part = 0; part < 2; part++) begin
          if (!BUILD_IS_M) begin
            f = 4 * (j % 2) + lane;
            expect_value[j][lane][part] =
                ((8 - f) * scaled[c][0][part] + f * scaled[c+1][0][part] + 4) >>> 3;
          end else begin
            f = j % 2;
            expect_value[j][lane][part] =
                ((2 - f) * scaled[c][lane][part] + f * scaled[c+1][lane][part] + 1) >>> 1;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic check(string name, bit condition);
    if (condition) passed++;
    else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic send_release(logic cpi_first, logic scene_first, logic bank);
    @(posedge clk);
    #0.1;
    release_marker = '0;
    release_marker.valid = 1'b1;
    release_marker.set_present = 1'b1;
    release_marker.info.cpi_first = cpi_first;
    release_marker.info.scene_first = scene_first;
    release_marker.info.bank = bank;
    @(posedge clk);
    #0.1 release_marker = '0;
  endtask

  // Plays one window and compares it with the model (or with zeros)
  task automatic play_window(logic cpi_first, logic scene_first, logic bank, bit enabled,
                             string name);
    int mismatches;
    model_window(bank, scene_first);
    send_release(cpi_first, scene_first, bank);
    repeat (PERIOD - 2) @(posedge clk);
    mismatches = 0;
    for (int j = 0; j < WINDOW; j++) begin
      for (int lane = 0; lane < 4; lane++) begin
        for (int part = 0; part < 2; part++) begin
          if (got[j][lane][part] != (enabled ? expect_value[j][lane][part] : 0)) begin
            if (mismatches < 4) begin
              $display("%s: window clock %0d lane %0d part %0d got %0d expected %0d", name, j,
                       lane, part, got[j][lane][part], enabled ? expect_value[j][lane][part] : 0);
            end
            mismatches++;
          end
        end
      end
    end
    check($sformatf("%s bit-exact", name), mismatches == 0);
  endtask

  // ===========================================================================
  // Statistics
  // ===========================================================================

  real cell_history[STAT_WINDOWS][CELLS][4][2];

  task automatic collect_window(int w);
    for (int c = 0; c < CELLS; c++) begin
      for (int lane = 0; lane < 4; lane++) begin
        for (int part = 0; part < 2; part++) begin
          cell_history[w][c][lane][part] = real'(got[2*c][lane][part]);
        end
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    build_tables();
    release_marker = '0;
    ctrl = '0;
    scene = '0;
    foreach (profile[b, c]) profile[b][c] = 16'($urandom_range(0, 65535));
    scene[0].clutter_a1 = 16'sd8192;
    scene[0].clutter_a2 = -16'sd4096;
    scene[0].clutter_drive = 16'd20000;
    scene[0].clutter_seed = 32'hABCD_EF01;
    scene[0].clutter_indep = 16'd20000;
    scene[0].clutter_phase = {16'd50000, 16'd21000, 16'd8192, 16'd0};
    repeat (5) @(posedge clk);
    #0.1 rst_n = 1'b1;
    capture_on = 1'b1;
    // The per-bank factors settle within 200 clocks of reset
    repeat (200) @(posedge clk);

    // Clutter off: exact zeros, while the state still advances
    play_window(1'b1, 1'b1, 1'b0, 1'b0, "off at scene start");

    // Enabled from the next CPI-first marker
    ctrl.clutter_enable = 1'b1;
    play_window(1'b0, 1'b0, 1'b0, 1'b0, "enable waits for CPI-first");
    play_window(1'b1, 1'b0, 1'b0, 1'b1, "window 2");
    play_window(1'b0, 1'b0, 1'b0, 1'b1, "window 3");
    play_window(1'b0, 1'b0, 1'b0, 1'b1, "window 4");
    check("zero outside the windows", outside_zero);

    // Restart at a scene-first marker
    play_window(1'b1, 1'b1, 1'b0, 1'b1, "scene restart");
    play_window(1'b0, 1'b0, 1'b0, 1'b1, "after restart");

    // Reset in mid-window, then a window that is not scene-first
    send_release(1'b1, 1'b0, 1'b0);
    repeat (1200) @(posedge clk);
    #0.1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    outside_zero = 1'b1;
    repeat (1500) @(posedge clk);
    check("zero after reset", outside_zero);
    repeat (200) @(posedge clk);
    for (int k = 0; k < 3; k++) source_state[k] = {HI[k], LO[k]};
    primed = 1'b0;
    play_window(1'b0, 1'b0, 1'b0, 1'b0, "after reset, enable cleared");
    play_window(1'b1, 1'b0, 1'b0, 1'b1, "after reset, enabled again");
    check("zero outside the windows after reset", outside_zero);

    // Build W has no per-bank factors, so a release may come in the first
    // clock after reset
    if (!BUILD_IS_M) begin
      int mismatches;
      @(posedge clk);
      #0.1 rst_n = 1'b0;
      repeat (3) @(posedge clk);
      for (int k = 0; k < 3; k++) source_state[k] = {HI[k], LO[k]};
      primed = 1'b0;
      model_window(1'b0, 1'b1);
      #0.1;
      rst_n = 1'b1;
      release_marker = '0;
      release_marker.valid = 1'b1;
      release_marker.info.cpi_first = 1'b1;
      release_marker.info.scene_first = 1'b1;
      @(posedge clk);
      #0.1 release_marker = '0;
      repeat (PERIOD - 2) @(posedge clk);
      mismatches = 0;
      for (int j = 0; j < WINDOW; j++) begin
        for (int lane = 0; lane < 4; lane++) begin
          for (int part = 0; part < 2; part++) begin
            if (got[j][lane][part] != expect_value[j][lane][part]) mismatches++;
          end
        end
      end
      check("release in the first clock after reset bit-exact", mismatches == 0);
    end

    // Parameters outside the stable region clamp the power gain
    scene[0].clutter_a1 = 16'sd30000;
    scene[0].clutter_a2 = -16'sd16384;
    scene[0].clutter_drive = 16'd65535;
    repeat (200) @(posedge clk);
    play_window(1'b1, 1'b1, 1'b0, 1'b1, "unstable, first");
    play_window(1'b0, 1'b0, 1'b0, 1'b1, "unstable, second");
    play_window(1'b0, 1'b0, 1'b0, 1'b1, "unstable, third");

    // Statistics: AR(2) in build W, cross-channel correlation in build M
    foreach (profile[b, c]) if (b == 1) profile[b][c] = 16'd1;
    scene[1].clutter_seed = 32'h0BAD_5EED;
    if (!BUILD_IS_M) begin
      scene[1].clutter_a1 = 16'sd19661;
      scene[1].clutter_a2 = -16'sd8192;
      scene[1].clutter_drive = 16'd4096;
    end else begin
      scene[1].clutter_a1 = 16'sd19661;
      scene[1].clutter_a2 = -16'sd8192;
      scene[1].clutter_drive = 16'd4096;
      scene[1].clutter_indep = 16'd16384;
      scene[1].clutter_phase = {16'd19661, 16'd32768, 16'd8192, 16'd0};
    end
    for (int w = 0; w < STAT_WINDOWS; w++) begin
      send_release(w == 0, w == 0, 1'b1);
      repeat (PERIOD - 2) @(posedge clk);
      collect_window(w);
    end

    if (!BUILD_IS_M) begin
      real sum, square, lag1, lag2, mean, variance, rho1, rho2, n;
      real expected_variance;
      sum = 0;
      square = 0;
      lag1 = 0;
      lag2 = 0;
      n = 0;
      for (int w = STAT_SKIP; w < STAT_WINDOWS; w++) begin
        for (int c = 0; c < CELLS; c++) begin
          for (int part = 0; part < 2; part++) begin
            sum += cell_history[w][c][0][part];
            square += cell_history[w][c][0][part] ** 2;
            lag1 += cell_history[w][c][0][part] * cell_history[w-1][c][0][part];
            lag2 += cell_history[w][c][0][part] * cell_history[w-2][c][0][part];
            n += 1;
          end
        end
      end
      mean = sum / n;
      variance = square / n - mean * mean;
      rho1 = lag1 / n / variance;
      rho2 = lag2 / n / variance;
      // Drive 4096 gives 256 LSB per component, AR gain (1-a2)/((1+a2)((1-a2)^2-a1^2))
      expected_variance = 256.0 * 256.0 * 1.5 / (0.5 * (2.25 - 1.2 * 1.2));
      $display("W AR(2): mean %f variance %f (model %f) rho1 %f (0.8) rho2 %f (0.46)", mean,
               variance, expected_variance, rho1, rho2);
      check("AR(2) mean", mean < 10.0 && mean > -10.0);
      check("AR(2) variance",
            variance > 0.9 * expected_variance && variance < 1.1 * expected_variance);
      check("AR(2) lag-1 correlation", rho1 > 0.77 && rho1 < 0.83);
      check("AR(2) lag-2 correlation", rho2 > 0.41 && rho2 < 0.51);
    end else begin
      real power[4], cross_re, cross_im, magnitude, phase, expected_phase;
      foreach (power[k]) power[k] = 0;
      for (int pair = 1; pair < 4; pair++) begin
        cross_re = 0;
        cross_im = 0;
        for (int k = 0; k < 4; k++) power[k] = 0;
        for (int w = STAT_SKIP; w < STAT_WINDOWS; w++) begin
          for (int c = 0; c < CELLS; c++) begin
            real a_re, a_im, b_re, b_im;
            a_re = cell_history[w][c][0][0];
            a_im = cell_history[w][c][0][1];
            b_re = cell_history[w][c][pair][0];
            b_im = cell_history[w][c][pair][1];
            cross_re += a_re * b_re + a_im * b_im;
            cross_im += a_im * b_re - a_re * b_im;
            power[0] += a_re * a_re + a_im * a_im;
            power[pair] += b_re * b_re + b_im * b_im;
          end
        end
        magnitude = $sqrt(cross_re ** 2 + cross_im ** 2) / $sqrt(power[0] * power[pair]);
        phase = $atan2(cross_im, cross_re) / (2.0 * 3.14159265358979323846);
        expected_phase = -real'(scene[1].clutter_phase[pair]) / 65536.0;
        while (phase - expected_phase > 0.5) phase -= 1.0;
        while (phase - expected_phase < -0.5) phase += 1.0;
        $display("M channels 0 and %0d: correlation %f (0.75) phase %f turn (%f)", pair, magnitude,
                 phase, expected_phase);
        check($sformatf("M correlation 0-%0d", pair), magnitude > 0.73 && magnitude < 0.77);
        check($sformatf("M phase 0-%0d", pair),
              (phase - expected_phase) < 0.01 && (phase - expected_phase) > -0.01);
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
