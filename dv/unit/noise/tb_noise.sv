// =============================================================================
// tb_noise.sv : noise unit self-checking testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_noise;
  import prt_pkg::*;

  localparam int GROUPS_STATS = 40000;
  localparam int GROUPS_EXACT = 3000;
  localparam int POWER = 1000;
  localparam int SEED = 32'h1234_5678;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  marker_t           release_marker;
  marker_t           marker;
  ctrl_t             ctrl;
  scene_t      [1:0] scene;
  tree_group_t       noise;

  always #1 clk = ~clk;

  prt_noise #(
      .BUILD(BUILD_W)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_release(release_marker),
      .i_marker (marker),
      .i_ctrl   (ctrl),
      .i_scene  (scene),
      .o_noise  (noise)
  );

  // ===========================================================================
  // Marker delay of the tap bank
  // ===========================================================================

  marker_t marker_line[LAT_TAPS];

  // The tap bank's marker line is reset, so this model of it is reset too
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LAT_TAPS; i++) begin
        marker_line[i] <= '0;
      end
    end else begin
      marker_line[0] <= release_marker;
      for (int i = 1; i < LAT_TAPS; i++) begin
        marker_line[i] <= marker_line[i-1];
      end
    end
  end

  assign marker = rst_n ? marker_line[LAT_TAPS-1] : '0;

  // ===========================================================================
  // Model of the Gaussian source, from the specification
  // ===========================================================================

  int unsigned radius_table[544];
  int unsigned cos_table[256];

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
    foreach (sums[i]) begin
      sums[i]   = 0.0;
      counts[i] = 0;
    end
    for (int u = 0; u < 65536; u++) begin
      int index;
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

  logic [63:0] model_state[4];

  function automatic logic [31:0] lfsr_step(int k);
    logic [31:0] bits;
    logic [63:0] state;
    state = model_state[k];
    for (int j = 0; j < 32; j++) begin
      bits[j] = state[j] ^ state[j+1] ^ state[j+3] ^ state[j+4];
    end
    model_state[k] = {bits, state[63:32]};
    return bits;
  endfunction

  function automatic void gauss_draw(int k, output longint re, output longint im);
    logic [31:0] word;
    int unsigned u;
    int unsigned a;
    longint radius;
    longint ca;
    longint cb;
    longint c;
    longint s;
    word = lfsr_step(k);
    u = word[15:0];
    a = word[25:16];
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

  // ===========================================================================
  // Checks
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic check(string name, bit condition);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic send_marker(logic cpi_first, logic scene_first, logic bank);
    release_marker = '0;
    release_marker.valid = 1'b1;
    release_marker.set_present = 1'b1;
    release_marker.info.cpi_first = cpi_first;
    release_marker.info.scene_first = scene_first;
    release_marker.info.bank = bank;
    @(posedge clk);
    #0.1 release_marker = '0;
  endtask

  function automatic bit all_zero();
    return noise == '0;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================

  longint lane_sum[4][2];
  longint lane_square[4][2];
  real cross_sum;
  bit zeros_ok;
  bit exact_ok;
  int mismatches;
  localparam logic [31:0] HI[4] = '{32'h6A09E667, 32'h3C6EF372, 32'h510E527F, 32'h1F83D9AB};
  localparam logic [31:0] LO[4] = '{32'hBB67AE85, 32'hA54FF53A, 32'h9B05688C, 32'h5BE0CD19};

  initial begin
    build_tables();
    release_marker = '0;
    ctrl = '0;
    scene = '0;
    scene[1].noise_power = 16'(POWER);
    scene[1].noise_seed = SEED;
    scene[0].noise_power = 16'd7;
    repeat (5) @(posedge clk);
    #0.1 rst_n = 1'b1;

    // Noise off gives exact zeros, across a scene-first marker
    send_marker(1'b1, 1'b1, 1'b1);
    zeros_ok = 1'b1;
    repeat (3000) begin
      @(posedge clk);
      if (!all_zero()) zeros_ok = 1'b0;
    end
    check("noise off gives zeros", zeros_ok);

    // Enable at the next CPI-first marker and compare with the model
    ctrl.noise_enable = 1'b1;
    repeat (10) @(posedge clk);
    check("still zero before the CPI-first marker", all_zero());
    #0.1 send_marker(1'b1, 1'b1, 1'b1);
    for (int k = 0; k < 4; k++) begin
      model_state[k] = {SEED ^ HI[k], SEED ^ LO[k]};
    end

    // The wait ends at the edge that closes the marker's clock, and the
    // noise of the marker's group is on the output in the clock after it
    while (!(marker.valid)) @(posedge clk);
    mismatches = 0;
    for (int g = 0; g < GROUPS_EXACT; g++) begin
      #0.1;
      for (int k = 0; k < 4; k++) begin
        longint re;
        longint im;
        gauss_draw(k, re, im);
        if (noise[k].re != TREE_W'(re * POWER) || noise[k].im != TREE_W'(im * POWER)) begin
          if (mismatches < 5) begin
            $display("group %0d lane %0d: got %0d %0d, model %0d %0d", g, k, $signed(noise[k].re),
                     $signed(noise[k].im), re * POWER, im * POWER);
          end
          mismatches++;
        end
      end
      @(posedge clk);
    end
    check("bit-exact against the model after a scene-first marker", mismatches == 0);

    // Statistics per lane and component
    foreach (lane_sum[k, c]) begin
      lane_sum[k][c] = 0;
      lane_square[k][c] = 0;
    end
    cross_sum = 0.0;
    for (int g = 0; g < GROUPS_STATS; g++) begin
      @(posedge clk);
      for (int k = 0; k < 4; k++) begin
        longint re;
        longint im;
        re = longint'($signed(noise[k].re)) / POWER;
        im = longint'($signed(noise[k].im)) / POWER;
        lane_sum[k][0] += re;
        lane_sum[k][1] += im;
        lane_square[k][0] += re * re;
        lane_square[k][1] += im * im;
      end
      cross_sum += real'(longint'($signed(
          noise[0].re
      )) / POWER) * real'(longint'($signed(
          noise[1].re
      )) / POWER);
    end
    for (int k = 0; k < 4; k++) begin
      for (int c = 0; c < 2; c++) begin
        real mean;
        real variance;
        mean = real'(lane_sum[k][c]) / GROUPS_STATS;
        variance = real'(lane_square[k][c]) / GROUPS_STATS - mean * mean;
        // Mean within 4 standard errors, variance within 3 percent of 4096^2
        check($sformatf("lane %0d part %0d mean %f", k, c, mean), (mean < 4.0 * 4096.0 / $sqrt(
              GROUPS_STATS)) && (mean > -4.0 * 4096.0 / $sqrt(GROUPS_STATS)));
        check($sformatf("lane %0d part %0d variance %f", k, c, variance / (4096.0 * 4096.0)),
              (variance > 0.97 * 4096.0 * 4096.0) && (variance < 1.03 * 4096.0 * 4096.0));
      end
    end
    begin
      real correlation;
      correlation = cross_sum / GROUPS_STATS / (4096.0 * 4096.0);
      check($sformatf("lanes 0 and 1 uncorrelated %f", correlation),
            (correlation < 0.03) && (correlation > -0.03));
    end

    // Reset in mid-traffic: zero from the first clock after reset
    #0.1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    zeros_ok = 1'b1;
    repeat (200) begin
      @(posedge clk);
      if (!all_zero()) zeros_ok = 1'b0;
    end
    check("zero after reset until a CPI-first marker", zeros_ok);

    // A marker without cpi_first leaves the noise off
    #0.1 send_marker(1'b0, 1'b0, 1'b0);
    zeros_ok = 1'b1;
    repeat (200) begin
      @(posedge clk);
      if (!all_zero()) zeros_ok = 1'b0;
    end
    check("marker without cpi_first keeps the noise off", zeros_ok);

    // Bank 0 power after a CPI-first marker of bank 0
    #0.1 send_marker(1'b1, 1'b0, 1'b0);
    while (!(marker.valid)) @(posedge clk);
    #0.1;
    exact_ok = 1'b1;
    for (int k = 0; k < 4; k++) begin
      if ((longint'($signed(noise[k].re)) % 7) != 0 || (longint'($signed(noise[k].im)) % 7) != 0)
        exact_ok = 1'b0;
    end
    check("noise power taken from the marker bank", exact_ok && !all_zero());

    // A scene-first release in the first clock after reset
    @(posedge clk);
    #0.1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    release_marker = '0;
    release_marker.valid = 1'b1;
    release_marker.info.cpi_first = 1'b1;
    release_marker.info.scene_first = 1'b1;
    release_marker.info.bank = 1'b1;
    @(posedge clk);
    #0.1 release_marker = '0;
    for (int k = 0; k < 4; k++) begin
      model_state[k] = {SEED ^ HI[k], SEED ^ LO[k]};
    end
    while (!(marker.valid)) @(posedge clk);
    mismatches = 0;
    for (int g = 0; g < 100; g++) begin
      #0.1;
      for (int k = 0; k < 4; k++) begin
        longint re;
        longint im;
        gauss_draw(k, re, im);
        if (noise[k].re != TREE_W'(re * POWER) || noise[k].im != TREE_W'(im * POWER)) begin
          mismatches++;
        end
      end
      @(posedge clk);
    end
    check("release in the first clock after reset bit-exact", mismatches == 0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
