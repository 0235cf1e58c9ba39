// =============================================================================
// prt_noise.sv : per-lane complex white Gaussian receiver noise
// =============================================================================

module prt_noise
  import prt_pkg::*;
#(
    // Four lanes of noise in either build
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e BUILD = BUILD_W
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the flags and bank of the markers and the noise fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input marker_t       i_release,
    input marker_t       i_marker,
    input ctrl_t         i_ctrl,
    input scene_t  [1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */

    output tree_group_t o_noise
);

  localparam int GAUSS_W = 16;
  localparam int POWER_W = 16;
  localparam int NOISE_W = GAUSS_W + POWER_W;
  localparam int GAUSS_LAT = 6;

  // Release to AGC input, and the draw lead ahead of the AGC input group
  localparam int MARK_DELAY = LAT_TAPS;
  localparam int DRAW_LEAD = GAUSS_LAT + 1;
  localparam int LOAD_TAP = MARK_DELAY - DRAW_LEAD;
  localparam int BANK_TAP = MARK_DELAY - 2;

  localparam logic [LANES-1:0][31:0] SEED_HI = {
    32'h1F83_D9AB, 32'h510E_527F, 32'h3C6E_F372, 32'h6A09_E667
  };
  localparam logic [LANES-1:0][31:0] SEED_LO = {
    32'h5BE0_CD19, 32'h9B05_688C, 32'hA54F_F53A, 32'hBB67_AE85
  };

  typedef struct packed {
    logic valid;
    logic bank;
    logic cpi_first;
    logic scene_first;
  } mark_t;

  // ===========================================================================
  // Release marker delay
  // ===========================================================================

  mark_t [MARK_DELAY:1] mark_r;
  mark_t                release_mark;

  assign release_mark = '{
          valid: i_release.valid,
          bank: i_release.info.bank,
          cpi_first: i_release.info.cpi_first,
          scene_first: i_release.info.scene_first
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mark_r <= '0;
    end else begin
      mark_r <= {mark_r[MARK_DELAY-1:1], release_mark};
    end
  end

  // ===========================================================================
  // Sources
  // ===========================================================================

  logic                      load;
  logic        [       31:0] seed;
  logic signed [GAUSS_W-1:0] draw_re    [LANES];
  logic signed [GAUSS_W-1:0] draw_im    [LANES];
  logic        [  LANES-1:0] draw_valid;

  assign load = mark_r[LOAD_TAP].valid && mark_r[LOAD_TAP].scene_first;
  assign seed = i_scene[mark_r[LOAD_TAP].bank].noise_seed;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    prt_gauss #(
        .SEED_HI(SEED_HI[lane]),
        .SEED_LO(SEED_LO[lane])
    ) u_gauss (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_load   (load),
        .i_seed   (seed),
        .i_advance(1'b1),
        .o_valid  (draw_valid[lane]),
        .o_re     (draw_re[lane]),
        .o_im     (draw_im[lane])
    );
  end

  // ===========================================================================
  // Scale by the noise power of the playing bank
  // ===========================================================================

  logic                      bank_r;
  logic                      bank_now;
  logic        [POWER_W-1:0] power_r;
  logic signed [NOISE_W-1:0] noise_re_r[LANES];
  logic signed [NOISE_W-1:0] noise_im_r[LANES];

  assign bank_now = mark_r[BANK_TAP].valid ? mark_r[BANK_TAP].bank : bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_r <= 1'b0;
    end else begin
      bank_r <= bank_now;
    end
  end

  // The power is selected a clock ahead so that the multiply has its own clock
  always_ff @(posedge i_clk) begin
    power_r <= i_scene[bank_now].noise_power;
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      noise_re_r[lane] <= draw_re[lane] * $signed({1'b0, power_r});
      noise_im_r[lane] <= draw_im[lane] * $signed({1'b0, power_r});
    end
  end

  // ===========================================================================
  // Shadowed enable and output
  // ===========================================================================

  logic        enable_r;
  logic        enable_now;
  tree_group_t noise_r;

  assign enable_now = (i_marker.valid && i_marker.info.cpi_first) ? i_ctrl.noise_enable : enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      noise_r  <= '0;
    end else begin
      enable_r <= enable_now;
      noise_r  <= '0;
      if (enable_now) begin
        for (int lane = 0; lane < LANES; lane++) begin
          noise_r[lane].re <= TREE_W'(noise_re_r[lane]);
          noise_r[lane].im <= TREE_W'(noise_im_r[lane]);
        end
      end
    end
  end

  assign o_noise = noise_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_marker_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_marker.valid == mark_r[MARK_DELAY].valid)
    && (!i_marker.valid || (i_marker.info.bank == mark_r[MARK_DELAY].bank
                            && i_marker.info.cpi_first == mark_r[MARK_DELAY].cpi_first
                            && i_marker.info.scene_first == mark_r[MARK_DELAY].scene_first)));

  a_zero_when_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(enable_now) |-> (o_noise == '0));

  logic [GAUSS_LAT-1:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else begin
      settled_r <= {settled_r[GAUSS_LAT-2:0], 1'b1};
    end
  end

  a_sources_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    settled_r[GAUSS_LAT-1] |-> (draw_valid == '1));
`endif

endmodule
