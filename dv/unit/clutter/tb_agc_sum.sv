// =============================================================================
// tb_agc_sum.sv : AGC sum of tree, clutter and noise
// =============================================================================

`timescale 1ns / 1ps

module tb_agc_sum;
  import prt_pkg::*;

  localparam int GROUPS = 20000;
  localparam int LATENCY = 10;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  tree_group_t                    tree;
  tree_group_t                    clutter;
  tree_group_t                    noise;
  marker_t                        marker;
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

  prt_agc #(
      .BUILD(BUILD_W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tree        (tree),
      .i_marker      (marker),
      .i_clutter     (clutter),
      .i_noise       (noise),
      .i_ctrl        (ctrl),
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
  // Model: reset gain, shift 17 and fine 0x8000
  // ===========================================================================

  function automatic longint scale(longint s);
    longint y;
    y = (s * 32768 + (longint'(1) << 31)) >>> 32;
    if (y > 32767) y = 32767;
    if (y < -32768) y = -32768;
    return y;
  endfunction

  function automatic longint random_value(int bits);
    longint value;
    value = longint'({$urandom, $urandom});
    return value >>> (64 - bits);
  endfunction

  longint sum_history[GROUPS][LANES][2];
  longint tree_part[2][LANES][2];
  longint side_part[2][LANES][2][2];
  int passed = 0;
  int failed = 0;
  int mismatches = 0;

  task automatic check(string name, bit condition);
    if (condition) passed++;
    else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    tree = '0;
    clutter = '0;
    noise = '0;
    marker = '0;
    ctrl = '0;
    scene = '0;
    repeat (4) @(posedge clk);
    #0.1 rst_n = 1'b1;
    repeat (LATENCY + 2) @(posedge clk);

    // Group g is on i_tree in clock g, its clutter and noise in clock g + 1,
    // and it leaves on the output in clock g + LATENCY
    for (int g = 0; g < GROUPS + LATENCY + 1; g++) begin
      #0.1;
      clutter = '0;
      noise   = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int part = 0; part < 2; part++) begin
          longint t;
          longint c;
          longint n;
          if (g < 64) begin
            // Extremes of the three bounds, all of one sign
            t = (g % 2 == 0) ? (longint'(1) << 39) : -(longint'(1) << 39);
            c = (g % 2 == 0) ? (longint'(1) << 34) - 1 : -(longint'(1) << 34) + 1;
            n = (g % 2 == 0) ? (longint'(1) << 31) - 1 : -(longint'(1) << 31) + 1;
          end else begin
            t = random_value(33);
            c = random_value(31);
            n = random_value(30);
          end
          tree_part[g%2][lane][part] = t;
          side_part[g%2][lane][part][0] = c;
          side_part[g%2][lane][part][1] = n;
          if (g < GROUPS) sum_history[g][lane][part] = t + c + n;
        end
        tree[lane].re = TREE_W'(tree_part[g%2][lane][0]);
        tree[lane].im = TREE_W'(tree_part[g%2][lane][1]);
        if (g > 0) begin
          clutter[lane].re = TREE_W'(side_part[(g+1)%2][lane][0][0]);
          clutter[lane].im = TREE_W'(side_part[(g+1)%2][lane][1][0]);
          noise[lane].re   = TREE_W'(side_part[(g+1)%2][lane][0][1]);
          noise[lane].im   = TREE_W'(side_part[(g+1)%2][lane][1][1]);
        end
      end
      if (g >= LATENCY && g - LATENCY < GROUPS) begin
        int out_group;
        out_group = g - LATENCY;
        for (int lane = 0; lane < LANES; lane++) begin
          cplx16_t sample;
          sample = dac_data[lane];
          if (longint'(sample.re) != scale(
                  sum_history[out_group][lane][0]
              ) || longint'(sample.im) != scale(
                  sum_history[out_group][lane][1]
              )) begin
            if (mismatches < 5) begin
              $display("group %0d lane %0d got %0d %0d expected %0d %0d", out_group, lane,
                       sample.re, sample.im, scale(sum_history[out_group][lane][0]), scale(
                       sum_history[out_group][lane][1]));
            end
            mismatches++;
          end
        end
      end
      @(posedge clk);
    end
    check("output is the scaled sum of tree, clutter and noise", mismatches == 0);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
