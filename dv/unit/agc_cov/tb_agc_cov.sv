// =============================================================================
// tb_agc_cov.sv : AGC gain selection in manual and frozen modes
// =============================================================================

// Expected gains follow the AGC and Status specification, section 6: the gain
// changes only at a CPI-first marker, already on the marker's own group,
// manual mode takes AGC_MANUAL, frozen mode keeps the gain, and reset gives
// shift 17 and fine 0x8000. Section 3 gives the 10-clock latency.

module tb_agc_cov;
  import prt_pkg::*;

  localparam int LATENCY = 10;
  localparam int SPACING = 200;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  tree_group_t tree = '0;
  marker_t marker = '0;
  ctrl_t ctrl = '0;
  scene_t [1:0] scene = '0;
  logic [LANES-1:0] dac_valid;
  group_t dac_data;
  logic [LANES-1:0] dac_ovr;
  logic pulse_marker;
  logic cpi_marker;
  marker_t out_marker;
  logic [GAIN_SHIFT_W-1:0] gain_shift;
  logic [GAIN_FINE_W-1:0] gain_fine;
  logic [2:0] saturations;
  count_evt_t count;

  prt_agc u_agc (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tree        (tree),
      .i_marker      (marker),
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
  // Checks
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Sends a marker, waits for it at the output and checks the gain on its group
  task automatic send_marker(bit cpi_first, bit scene_first, int shift, int fine, string what);
    @(negedge clk);
    marker = '0;
    marker.valid = 1'b1;
    marker.info.cpi_first = cpi_first;
    marker.info.scene_first = scene_first;
    @(negedge clk);
    marker = '0;
    repeat (LATENCY - 1) @(negedge clk);
    check(out_marker.valid && pulse_marker && (cpi_marker == cpi_first), $sformatf(
          "%s: marker leaves after %0d clocks", what, LATENCY));
    check(int'(gain_shift) == shift && int'(gain_fine) == fine, $sformatf(
          "%s: expected gain (%0d, %h), seen (%0d, %h)", what, shift, fine, gain_shift, gain_fine));
    repeat (SPACING) @(negedge clk);
    check(int'(gain_shift) == shift && int'(gain_fine) == fine, $sformatf(
          "%s: gain held inside the CPI", what));
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  initial begin
    ctrl.agc_mode = AGC_MANUAL;
    ctrl.agc_manual_shift = GAIN_SHIFT_W'(5);
    ctrl.agc_manual_fine = GAIN_FINE_W'(16'h4000);
    scene[0].agc_init_shift = GAIN_SHIFT_W'(12);
    scene[0].agc_init_fine = GAIN_FINE_W'(16'h6000);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (LATENCY + 2) @(negedge clk);
    check(dac_valid == '1, "output valid after reset");
    check(int'(gain_shift) == 17 && int'(gain_fine) == 16'h8000, "reset gain is (17, 8000)");

    // Manual mode: only a CPI-first marker takes the register
    send_marker(1'b0, 1'b0, 17, 16'h8000, "manual, not CPI-first");
    send_marker(1'b1, 1'b0, 5, 16'h4000, "manual, CPI-first");

    // Frozen mode keeps the gain whatever the register or the scene says
    ctrl.agc_mode = AGC_FROZEN;
    ctrl.agc_manual_shift = GAIN_SHIFT_W'(9);
    ctrl.agc_manual_fine = GAIN_FINE_W'(16'h7000);
    send_marker(1'b1, 1'b0, 5, 16'h4000, "frozen, CPI-first");
    send_marker(1'b1, 1'b1, 5, 16'h4000, "frozen, scene-first");

    // Back to manual, then automatic at a scene start takes the scene's gain
    ctrl.agc_mode = AGC_MANUAL;
    send_marker(1'b1, 1'b0, 9, 16'h7000, "manual again");
    ctrl.agc_mode = agc_mode_e'(2'd3);
    send_marker(1'b1, 1'b1, 12, 16'h6000, "mode 3 at a scene start");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
