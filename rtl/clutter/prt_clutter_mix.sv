// =============================================================================
// prt_clutter_mix.sv : build M channel rotation and independent mixing
// =============================================================================

module prt_clutter_mix
  import prt_pkg::*;
#(
    parameter int CELL_W  = 18,
    parameter int DRAW_W  = 16,
    parameter int MIXED_W = 19
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the clutter fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scene_t [1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         i_bank,

    input logic signed [CELL_W-1:0] i_value_re,
    input logic signed [CELL_W-1:0] i_value_im,
    input logic signed [DRAW_W-1:0] i_draw_re [MAX_CHANNELS],
    input logic signed [DRAW_W-1:0] i_draw_im [MAX_CHANNELS],

    output logic signed [MIXED_W-1:0] o_mixed_re[MAX_CHANNELS],
    output logic signed [MIXED_W-1:0] o_mixed_im[MAX_CHANNELS]
);

  localparam int TRIG_W = 18;
  localparam int FACTOR_W = 17;
  localparam int ROT_PROD_W = CELL_W + TRIG_W;
  localparam int ROT_W = 19;
  localparam int OWN_DRIVE_W = 24;
  localparam int PART_W = OWN_DRIVE_W / 2;
  localparam int IND_PROD_W = DRAW_W + PART_W + 1;
  localparam int IND_SUM_W = DRAW_W + OWN_DRIVE_W + 2;
  localparam int IND_W = CELL_W;
  localparam int MIX_PROD_W = FACTOR_W + 1 + ROT_W;
  localparam int ROUND_SHIFT = 16;
  localparam int PAIRS = 2 * MAX_CHANNELS;
  localparam int PAIR_W = $clog2(PAIRS);
  localparam int CORDIC_AMP_W = 17;
  localparam int CORDIC_ANGLE_W = 24;
  localparam int RADICAND_W = 34;

  // round(2^16 / K) for the 16-iteration CORDIC gain K
  localparam logic [CORDIC_AMP_W-1:0] UNIT_AMP = CORDIC_AMP_W'(39797);
  localparam logic [16:0] FULL_FRACTION = 17'h1_0000;

  // ===========================================================================
  // Channel phase factors per bank and channel
  // ===========================================================================

  // One CORDIC visits the eight bank and channel pairs in turn, so every
  // factor is refreshed within 26 clocks of a scene change
  logic        [        PAIR_W-1:0] pair_in_r;
  logic        [        PAIR_W-1:0] pair_out_r;
  logic        [CORDIC_ANGLE_W-1:0] angle;
  logic                             cordic_valid;
  logic signed [        TRIG_W-1:0] cordic_re;
  logic signed [        TRIG_W-1:0] cordic_im;
  logic signed [        TRIG_W-1:0] cos_r        [2][MAX_CHANNELS];
  logic signed [        TRIG_W-1:0] sin_r        [2][MAX_CHANNELS];

  assign angle = {i_scene[pair_in_r[PAIR_W-1]].clutter_phase[pair_in_r[PAIR_W-2:0]], 8'b0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_in_r  <= '0;
      pair_out_r <= '0;
    end else begin
      pair_in_r <= pair_in_r + 1'b1;
      if (cordic_valid) begin
        pair_out_r <= pair_out_r + 1'b1;
      end
    end
  end

  prt_cordic_rot #(
      .AMP_W     (CORDIC_AMP_W),
      .ANGLE_W   (CORDIC_ANGLE_W),
      .ITERATIONS(16),
      .GUARD_W   (4),
      .OUT_W     (TRIG_W)
  ) u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(1'b1),
      .i_amp  (UNIT_AMP),
      .i_angle(angle),
      .o_valid(cordic_valid),
      .o_re   (cordic_re),
      .o_im   (cordic_im)
  );

  always_ff @(posedge i_clk) begin
    if (cordic_valid) begin
      cos_r[pair_out_r[PAIR_W-1]][pair_out_r[PAIR_W-2:0]] <= cordic_re;
      sin_r[pair_out_r[PAIR_W-1]][pair_out_r[PAIR_W-2:0]] <= cordic_im;
    end
  end

  // ===========================================================================
  // Mixing factors per bank
  // ===========================================================================

  logic [           1:0] root_in_r;
  logic [          15:0] indep;
  logic [          16:0] indep_part;
  logic [RADICAND_W-1:0] radicand;
  logic                  root_valid;
  logic [  FACTOR_W-1:0] root;
  logic [           1:0] root_tag;
  logic [  FACTOR_W-1:0] alpha_r    [2];
  logic [  FACTOR_W-1:0] beta_r     [2];

  // Tag bit 0 selects beta = sqrt(indep) over alpha = sqrt(1 - indep)
  assign indep = i_scene[root_in_r[1]].clutter_indep;
  assign indep_part = root_in_r[0] ? {1'b0, indep} : FULL_FRACTION - {1'b0, indep};
  assign radicand = RADICAND_W'({indep_part, 16'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_in_r <= '0;
    end else begin
      root_in_r <= root_in_r + 1'b1;
    end
  end

  prt_sqrt #(
      .IN_W (RADICAND_W),
      .TAG_W(2),
      .OUT_W(FACTOR_W)
  ) u_sqrt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (1'b1),
      .i_radicand(radicand),
      .i_tag     (root_in_r),
      .o_valid   (root_valid),
      .o_root    (root),
      .o_tag     (root_tag)
  );

  always_ff @(posedge i_clk) begin
    if (root_valid) begin
      if (root_tag[0]) begin
        beta_r[root_tag[1]] <= root;
      end else begin
        alpha_r[root_tag[1]] <= root;
      end
    end
  end

  // ===========================================================================
  // Drive of the independent part per bank
  // ===========================================================================

  logic [OWN_DRIVE_W-1:0] own_drive[2];

  prt_clutter_gain #(
      .OWN_DRIVE_W(OWN_DRIVE_W)
  ) u_gain (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_scene    (i_scene),
      .o_own_drive(own_drive)
  );

  // ===========================================================================
  // Rotation and independent products
  // ===========================================================================

  logic signed [ROT_PROD_W-1:0] rot_a_r    [MAX_CHANNELS][2];
  logic signed [ROT_PROD_W-1:0] rot_b_r    [MAX_CHANNELS][2];
  logic signed [IND_PROD_W-1:0] ind_low_r  [MAX_CHANNELS][2];
  logic signed [IND_PROD_W-1:0] ind_high_r [MAX_CHANNELS][2];
  logic signed [      PART_W:0] drive_low;
  logic signed [      PART_W:0] drive_high;

  // The 24-bit drive is split so that each product is at most 16 by 13 bits
  assign drive_low  = $signed({1'b0, own_drive[i_bank][PART_W-1:0]});
  assign drive_high = $signed({1'b0, own_drive[i_bank][OWN_DRIVE_W-1:PART_W]});

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      rot_a_r[ch][0] <= i_value_re * cos_r[i_bank][ch];
      rot_b_r[ch][0] <= i_value_im * sin_r[i_bank][ch];
      rot_a_r[ch][1] <= i_value_re * sin_r[i_bank][ch];
      rot_b_r[ch][1] <= i_value_im * cos_r[i_bank][ch];
      ind_low_r[ch][0] <= drive_low * i_draw_re[ch];
      ind_low_r[ch][1] <= drive_low * i_draw_im[ch];
      ind_high_r[ch][0] <= drive_high * i_draw_re[ch];
      ind_high_r[ch][1] <= drive_high * i_draw_im[ch];
    end
  end

  // ===========================================================================
  // Round the rotated and independent parts
  // ===========================================================================

  localparam logic signed [ROT_PROD_W:0] ROT_HALF = (ROT_PROD_W + 1)'(1 << (ROUND_SHIFT - 1));
  localparam int IND_WIDE_W = IND_SUM_W - ROUND_SHIFT;
  localparam logic signed [IND_SUM_W-1:0] IND_HALF = IND_SUM_W'(1 << (ROUND_SHIFT - 1));
  localparam logic signed [IND_WIDE_W-1:0] IND_MAX = IND_WIDE_W'((1 << (IND_W - 1)) - 1);
  localparam logic signed [IND_WIDE_W-1:0] IND_MIN = -IND_WIDE_W'(1 << (IND_W - 1));

  logic signed [ROT_W-1:0] rotated_r[MAX_CHANNELS][2];
  logic signed [IND_W-1:0] indep_r[MAX_CHANNELS][2];
  logic signed [IND_WIDE_W-1:0] indep_wide[MAX_CHANNELS][2];

  always_comb begin
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      for (int part = 0; part < 2; part++) begin
        indep_wide[ch][part] = IND_WIDE_W'(((IND_SUM_W'(ind_high_r[ch][part]) <<< PART_W)
            + IND_SUM_W'(ind_low_r[ch][part]) + IND_HALF) >>> ROUND_SHIFT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      rotated_r[ch][0] <= ROT_W'(((ROT_PROD_W + 1)'(rot_a_r[ch][0]) - (ROT_PROD_W + 1)'(rot_b_r[ch][0])
                                  + ROT_HALF) >>> ROUND_SHIFT);
      rotated_r[ch][1] <= ROT_W'(((ROT_PROD_W + 1)'(rot_a_r[ch][1]) + (ROT_PROD_W + 1)'(rot_b_r[ch][1])
                                  + ROT_HALF) >>> ROUND_SHIFT);
      for (int part = 0; part < 2; part++) begin
        if (indep_wide[ch][part] > IND_MAX) begin
          indep_r[ch][part] <= IND_W'(IND_MAX);
        end else if (indep_wide[ch][part] < IND_MIN) begin
          indep_r[ch][part] <= IND_W'(IND_MIN);
        end else begin
          indep_r[ch][part] <= IND_W'(indep_wide[ch][part]);
        end
      end
    end
  end

  // ===========================================================================
  // Mix
  // ===========================================================================

  localparam int MIX_SUM_W = MIX_PROD_W + 1;
  localparam logic signed [MIX_SUM_W-1:0] MIX_HALF = MIX_SUM_W'(1 << (ROUND_SHIFT - 1));

  logic signed [MIX_PROD_W-1:0] common_r[MAX_CHANNELS][2];
  logic signed [MIX_PROD_W-1:0] own_r   [MAX_CHANNELS][2];
  logic signed [   MIXED_W-1:0] mixed_r [MAX_CHANNELS][2];

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      for (int part = 0; part < 2; part++) begin
        common_r[ch][part] <= $signed({1'b0, alpha_r[i_bank]}) * rotated_r[ch][part];
        own_r[ch][part] <= MIX_PROD_W'($signed({1'b0, beta_r[i_bank]}) * indep_r[ch][part]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < MAX_CHANNELS; ch++) begin
      for (int part = 0; part < 2; part++) begin
        mixed_r[ch][part] <= MIXED_W'((MIX_SUM_W'(common_r[ch][part]) + MIX_SUM_W'(own_r[ch][part])
                                       + MIX_HALF) >>> ROUND_SHIFT);
      end
    end
  end

  for (genvar ch = 0; ch < MAX_CHANNELS; ch++) begin : g_out
    assign o_mixed_re[ch] = mixed_r[ch][0];
    assign o_mixed_im[ch] = mixed_r[ch][1];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alpha_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    root_valid && !root_tag[0] |-> root <= FACTOR_W'(FULL_FRACTION));

  a_beta_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    root_valid && root_tag[0] |-> root < FACTOR_W'(FULL_FRACTION));
`endif

endmodule
