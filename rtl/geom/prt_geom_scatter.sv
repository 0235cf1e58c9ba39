// =============================================================================
// prt_geom_scatter.sv : scatterer position, slant range and look angle
// =============================================================================

module prt_geom_scatter
  import prt_pkg::*;
#(
    parameter int SCAT_W  = $clog2(MAX_SCATTERERS),
    parameter int RCS_W   = 16,
    parameter int PATHS_W = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue from the walk
    input logic                             i_issue,
    input logic                             i_end,
    input logic        [TARGET_INDEX_W-1:0] i_target,
    input logic        [        SCAT_W-1:0] i_scatterer,
    input logic                             i_swerling,
    input logic        [         RCS_W-1:0] i_rcs,
    input logic signed [         POS_W-1:0] i_x,
    input logic signed [         POS_W-1:0] i_y,
    input logic signed [           VEL_W:0] i_vx,
    input logic signed [           VEL_W:0] i_vy,

    input logic signed [POS_W-1:0] i_platform_x,
    input logic signed [POS_W-1:0] i_platform_y,
    input logic                    i_platform_load,

    // Scatterer table, one clock of read latency
    output logic                         o_scat_rd_en,
    output logic      [SCAT_INDEX_W-1:0] o_scat_rd_addr,
    // Reserved bits of the table word are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  scat_tab_t                    i_scat_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic      o_push_valid,
    output scat_rec_t o_push_data
);

  // ===========================================================================
  // Formats
  // ===========================================================================

  // In range: |d| < 2^33 LSB, which is 2^13 m
  localparam int LIMIT_BIT = 33;
  localparam int NEAR_W = LIMIT_BIT + 1;
  localparam int MAG_W = LIMIT_BIT;
  localparam int SPLIT_W = 17;
  localparam int HIGH_W = MAG_W - SPLIT_W;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int R2_W = SQUARE_W + 1;
  localparam int RADICAND_PAD_W = 2;
  localparam int RADICAND_W = R2_W + RADICAND_PAD_W + 1;
  localparam int ROOT_W = RADICAND_W / 2;

  localparam int SIN_W = 18;
  localparam int VREL_W = VEL_W + 1;
  localparam int VELOCITY_W = 2 * VREL_W;
  localparam int RATE_PRODUCT_W = VREL_W + SIN_W;
  localparam int RATE_SUM_W = RATE_PRODUCT_W + 1;
  localparam int RATE_SHIFT = 11;
  localparam logic signed [RATE_SUM_W-1:0] RATE_ROUND = RATE_SUM_W'(1) <<< (RATE_SHIFT - 1);
  localparam int RCS_PRODUCT_W = 2 * RCS_W;
  localparam logic [RCS_PRODUCT_W-1:0] RCS_HALF = RCS_PRODUCT_W'(1) << (RCS_W - 1);

  // Square root and CORDIC run side by side. A CORDIC shorter than the root
  // has its output delayed to line up with it.
  localparam int SQUARE_STAGES = 3;
  localparam int CORDIC_LATENCY = 38;
  localparam int ALIGN_STAGES = SQUARE_STAGES + ROOT_W - CORDIC_LATENCY;

  // Record tag through the square root: end, target, scatterer, paths,
  // swerling, rcs, out of range
  localparam int TAG_W = 1 + TARGET_INDEX_W + SCAT_W + PATHS_W + 1 + RCS_W + 1;

  // ===========================================================================
  // Scatterer read
  // ===========================================================================

  logic                             read_valid_r;
  logic                             read_end_r;
  logic        [TARGET_INDEX_W-1:0] read_target_r;
  logic        [        SCAT_W-1:0] read_scatterer_r;
  logic                             read_swerling_r;
  logic        [         RCS_W-1:0] read_rcs_r;
  logic signed [         POS_W-1:0] read_x_r;
  logic signed [         POS_W-1:0] read_y_r;
  logic        [    VELOCITY_W-1:0] read_velocity_r;

  logic                             data_valid_r;
  logic                             data_end_r;
  logic        [TARGET_INDEX_W-1:0] data_target_r;
  logic        [        SCAT_W-1:0] data_scatterer_r;
  logic                             data_swerling_r;
  logic        [         RCS_W-1:0] data_rcs_r;
  logic signed [         POS_W-1:0] data_x_r;
  logic signed [         POS_W-1:0] data_y_r;
  logic        [    VELOCITY_W-1:0] data_velocity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      read_end_r   <= 1'b0;
      data_valid_r <= 1'b0;
      data_end_r   <= 1'b0;
    end else begin
      read_valid_r <= i_issue;
      read_end_r   <= i_end;
      data_valid_r <= read_valid_r;
      data_end_r   <= read_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_target_r <= i_target;
    read_scatterer_r <= i_scatterer;
    read_swerling_r <= i_swerling;
    read_rcs_r <= i_rcs;
    read_x_r <= i_x;
    read_y_r <= i_y;
    read_velocity_r <= {i_vy, i_vx};

    data_target_r <= read_target_r;
    data_scatterer_r <= read_scatterer_r;
    data_swerling_r <= read_swerling_r;
    data_rcs_r <= read_rcs_r;
    data_x_r <= read_x_r;
    data_y_r <= read_y_r;
    data_velocity_r <= read_velocity_r;
  end

  assign o_scat_rd_en   = read_valid_r;
  assign o_scat_rd_addr = {read_target_r, read_scatterer_r};

  // ===========================================================================
  // Relative position and range check
  // ===========================================================================

  localparam int SIDE_W = TAG_W - 2;

  logic                            place_valid_r;
  logic                            place_end_r;
  logic        [ SIDE_W-RCS_W-1:0] place_side_r;
  logic        [RCS_PRODUCT_W-1:0] place_rcs_r;
  logic signed [        POS_W-1:0] place_x_r;
  logic signed [        POS_W-1:0] place_y_r;

  logic                            relative_valid_r;
  logic                            relative_end_r;
  logic        [       SIDE_W-1:0] relative_side_r;
  logic signed [        POS_W-1:0] relative_x_r;
  logic signed [        POS_W-1:0] relative_y_r;

  logic                            magnitude_valid_r;
  logic                            magnitude_end_r;
  logic        [       SIDE_W-1:0] magnitude_side_r;
  logic signed [       NEAR_W-1:0] magnitude_dx_r;
  logic signed [       NEAR_W-1:0] magnitude_dy_r;
  logic        [        POS_W-1:0] magnitude_ax_r;
  logic        [        POS_W-1:0] magnitude_ay_r;

  logic                            near_valid_r;
  logic                            near_end_r;
  logic        [       SIDE_W-1:0] near_side_r;
  logic                            near_out_r;
  logic signed [       NEAR_W-1:0] near_dx_r;
  logic signed [       NEAR_W-1:0] near_dy_r;
  logic        [        MAG_W-1:0] near_ax_r;
  logic        [        MAG_W-1:0] near_ay_r;

  logic        [   VELOCITY_W-1:0] place_velocity_r;
  logic        [   VELOCITY_W-1:0] relative_velocity_r;
  logic        [   VELOCITY_W-1:0] magnitude_velocity_r;
  logic        [   VELOCITY_W-1:0] near_velocity_r;

  logic                            out_of_range;

  assign out_of_range = (magnitude_ax_r[POS_W-1:LIMIT_BIT] != '0)
                     || (magnitude_ay_r[POS_W-1:LIMIT_BIT] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      place_valid_r <= 1'b0;
      place_end_r <= 1'b0;
      relative_valid_r <= 1'b0;
      relative_end_r <= 1'b0;
      magnitude_valid_r <= 1'b0;
      magnitude_end_r <= 1'b0;
      near_valid_r <= 1'b0;
      near_end_r <= 1'b0;
    end else begin
      place_valid_r <= data_valid_r;
      place_end_r <= data_end_r;
      relative_valid_r <= place_valid_r;
      relative_end_r <= place_end_r;
      magnitude_valid_r <= relative_valid_r;
      magnitude_end_r <= relative_end_r;
      near_valid_r <= magnitude_valid_r;
      near_end_r <= magnitude_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    // Scatterer position
    place_side_r <= {data_target_r, data_scatterer_r, i_scat_rd_data.paths, data_swerling_r};
    place_rcs_r <= data_rcs_r * i_scat_rd_data.rcs_amp;
    place_x_r <= data_x_r + POS_W'(i_scat_rd_data.offset_x);
    place_y_r <= data_y_r + POS_W'(i_scat_rd_data.offset_y);

    // Relative to the platform, modulo 2^40
    relative_side_r <= {place_side_r, RCS_W'((place_rcs_r + RCS_HALF) >> RCS_W)};
    relative_x_r <= place_x_r - i_platform_x;
    relative_y_r <= place_y_r - i_platform_y;

    // Magnitudes
    magnitude_side_r <= relative_side_r;
    magnitude_dx_r <= relative_x_r[NEAR_W-1:0];
    magnitude_dy_r <= relative_y_r[NEAR_W-1:0];
    magnitude_ax_r <= relative_x_r[POS_W-1] ? POS_W'(-relative_x_r) : POS_W'(relative_x_r);
    magnitude_ay_r <= relative_y_r[POS_W-1] ? POS_W'(-relative_y_r) : POS_W'(relative_y_r);

    // Relative velocity, zero out of range so that the rate is zero too
    place_velocity_r <= data_velocity_r;
    relative_velocity_r <= place_velocity_r;
    magnitude_velocity_r <= relative_velocity_r;
    near_velocity_r <= out_of_range ? '0 : magnitude_velocity_r;

    // Range check, out of range goes on as zero
    near_side_r <= magnitude_side_r;
    near_out_r <= out_of_range;
    near_dx_r <= out_of_range ? '0 : magnitude_dx_r;
    near_dy_r <= out_of_range ? '0 : magnitude_dy_r;
    near_ax_r <= out_of_range ? '0 : magnitude_ax_r[MAG_W-1:0];
    near_ay_r <= out_of_range ? '0 : magnitude_ay_r[MAG_W-1:0];
  end

  // ===========================================================================
  // Squared range
  // ===========================================================================

  logic                      square_valid_r  [SQUARE_STAGES];
  logic                      square_end_r    [SQUARE_STAGES];
  logic [         TAG_W-2:0] square_tag_r    [SQUARE_STAGES];

  logic [      2*HIGH_W-1:0] part_xx_high_r;
  logic [HIGH_W+SPLIT_W-1:0] part_xx_cross_r;
  logic [     2*SPLIT_W-1:0] part_xx_low_r;
  logic [      2*HIGH_W-1:0] part_yy_high_r;
  logic [HIGH_W+SPLIT_W-1:0] part_yy_cross_r;
  logic [     2*SPLIT_W-1:0] part_yy_low_r;
  logic [      SQUARE_W-1:0] square_x_r;
  logic [      SQUARE_W-1:0] square_y_r;
  logic [          R2_W-1:0] range_squared_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < SQUARE_STAGES; k++) begin
        square_valid_r[k] <= 1'b0;
        square_end_r[k]   <= 1'b0;
      end
    end else begin
      square_valid_r[0] <= near_valid_r;
      square_end_r[0]   <= near_end_r;
      for (int k = 1; k < SQUARE_STAGES; k++) begin
        square_valid_r[k] <= square_valid_r[k-1];
        square_end_r[k]   <= square_end_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    square_tag_r[0] <= {near_side_r, near_out_r};
    for (int k = 1; k < SQUARE_STAGES; k++) begin
      square_tag_r[k] <= square_tag_r[k-1];
    end

    // Partial products
    part_xx_high_r <= near_ax_r[MAG_W-1-:HIGH_W] * near_ax_r[MAG_W-1-:HIGH_W];
    part_xx_cross_r <= near_ax_r[MAG_W-1-:HIGH_W] * near_ax_r[SPLIT_W-1:0];
    part_xx_low_r <= near_ax_r[SPLIT_W-1:0] * near_ax_r[SPLIT_W-1:0];
    part_yy_high_r <= near_ay_r[MAG_W-1-:HIGH_W] * near_ay_r[MAG_W-1-:HIGH_W];
    part_yy_cross_r <= near_ay_r[MAG_W-1-:HIGH_W] * near_ay_r[SPLIT_W-1:0];
    part_yy_low_r <= near_ay_r[SPLIT_W-1:0] * near_ay_r[SPLIT_W-1:0];

    // Squares, the cross term counts twice
    square_x_r <= {part_xx_high_r, part_xx_low_r} + (SQUARE_W'(part_xx_cross_r) << (SPLIT_W + 1));
    square_y_r <= {part_yy_high_r, part_yy_low_r} + (SQUARE_W'(part_yy_cross_r) << (SPLIT_W + 1));

    range_squared_r <= R2_W'(square_x_r) + R2_W'(square_y_r);
  end

  // ===========================================================================
  // Square root and look angle
  // ===========================================================================

  logic              root_valid;
  logic [ROOT_W-1:0] root;
  logic [ TAG_W-1:0] root_tag;

  // Root of 4 R^2, so the rounded root is one shift away
  prt_sqrt #(
      .IN_W (RADICAND_W),
      .TAG_W(TAG_W)
  ) u_sqrt (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (square_valid_r[SQUARE_STAGES-1] || square_end_r[SQUARE_STAGES-1]),
      .i_radicand({1'b0, range_squared_r, RADICAND_PAD_W'(0)}),
      .i_tag     ({square_end_r[SQUARE_STAGES-1], square_tag_r[SQUARE_STAGES-1]}),
      .o_valid   (root_valid),
      .o_root    (root),
      .o_tag     (root_tag)
  );

  logic                         cordic_valid;
  logic        [   ANGLE_W-1:0] cordic_angle;
  logic signed [     SIN_W-1:0] cordic_sin;
  logic signed [     SIN_W-1:0] cordic_cos;
  logic        [VELOCITY_W-1:0] cordic_velocity;

  // The angle is taken from +y toward +x, so dy goes in as x
  /* verilator lint_off PINCONNECTEMPTY */
  prt_cordic_vec #(
      .IN_W   (NEAR_W),
      .ANGLE_W(ANGLE_W),
      .SIN_W  (SIN_W),
      .TAG_W  (VELOCITY_W)
  ) u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (near_valid_r || near_end_r),
      .i_x        (near_dy_r),
      .i_y        (near_dx_r),
      .i_tag      (near_velocity_r),
      .o_valid    (cordic_valid),
      .o_angle    (cordic_angle),
      .o_magnitude(),
      .o_sin      (cordic_sin),
      .o_cos      (cordic_cos),
      .o_tag      (cordic_velocity)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic                      angle_valid;
  logic        [ANGLE_W-1:0] angle;
  logic signed [  SIN_W-1:0] angle_sin;

  if (ALIGN_STAGES == 0) begin : g_aligned
    assign angle_valid = cordic_valid;
    assign angle       = cordic_angle;
    assign angle_sin   = cordic_sin;
  end else begin : g_align
    logic                      align_valid_r[ALIGN_STAGES];
    logic        [ANGLE_W-1:0] align_angle_r[ALIGN_STAGES];
    logic signed [  SIN_W-1:0] align_sin_r  [ALIGN_STAGES];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int k = 0; k < ALIGN_STAGES; k++) begin
          align_valid_r[k] <= 1'b0;
        end
      end else begin
        align_valid_r[0] <= cordic_valid;
        for (int k = 1; k < ALIGN_STAGES; k++) begin
          align_valid_r[k] <= align_valid_r[k-1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      align_angle_r[0] <= cordic_angle;
      align_sin_r[0]   <= cordic_sin;
      for (int k = 1; k < ALIGN_STAGES; k++) begin
        align_angle_r[k] <= align_angle_r[k-1];
        align_sin_r[k]   <= align_sin_r[k-1];
      end
    end

    assign angle_valid = align_valid_r[ALIGN_STAGES-1];
    assign angle       = align_angle_r[ALIGN_STAGES-1];
    assign angle_sin   = align_sin_r[ALIGN_STAGES-1];
  end

  // ===========================================================================
  // Range rate inputs, aligned with the root
  // ===========================================================================

  logic signed [SIN_W-1:0] rate_sin;
  logic signed [SIN_W-1:0] rate_cos;
  logic [VELOCITY_W-1:0] rate_velocity;

  if (ALIGN_STAGES == 0) begin : g_rate_aligned
    assign rate_cos      = cordic_cos;
    assign rate_velocity = cordic_velocity;
  end else begin : g_rate_align
    logic signed [SIN_W-1:0] cos_r[ALIGN_STAGES];
    logic [VELOCITY_W-1:0] velocity_r[ALIGN_STAGES];

    always_ff @(posedge i_clk) begin
      cos_r[0] <= cordic_cos;
      velocity_r[0] <= cordic_velocity;
      for (int k = 1; k < ALIGN_STAGES; k++) begin
        cos_r[k] <= cos_r[k-1];
        velocity_r[k] <= velocity_r[k-1];
      end
    end

    assign rate_cos      = cos_r[ALIGN_STAGES-1];
    assign rate_velocity = velocity_r[ALIGN_STAGES-1];
  end

  assign rate_sin = angle_sin;

  // ===========================================================================
  // Record assembly
  // ===========================================================================

  logic                      root_end;
  logic [TARGET_INDEX_W-1:0] root_target;
  logic [        SCAT_W-1:0] root_scatterer;
  logic [       PATHS_W-1:0] root_paths;
  logic                      root_swerling;
  logic [         RCS_W-1:0] root_rcs;
  logic                      root_out;

  assign {root_end, root_target, root_scatterer, root_paths, root_swerling, root_rcs, root_out} = root_tag;

  logic                             tail_valid_r;
  logic                             tail_end_r;
  scat_rec_t                        tail_rec_r;

  logic signed [        VREL_W-1:0] rate_vx;
  logic signed [        VREL_W-1:0] rate_vy;
  logic signed [RATE_PRODUCT_W-1:0] tail_rate_x_r;
  logic signed [RATE_PRODUCT_W-1:0] tail_rate_y_r;
  logic signed [    RATE_SUM_W-1:0] rate_sum;
  logic signed [        RATE_W-1:0] tail_rate;
  logic                             hold_valid_r;
  logic                             hold_valid_nxt;
  scat_rec_t                        hold_r;
  scat_rec_t                        hold_nxt;
  scat_rec_t                        push_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= 1'b0;
      tail_end_r   <= 1'b0;
    end else begin
      tail_valid_r <= root_valid && !root_end;
      tail_end_r   <= root_valid && root_end;
    end
  end

  assign {rate_vy, rate_vx} = rate_velocity;

  // The rate products are registered with the record and summed on the way
  // into the hold register, where every record spends at least one clock
  assign rate_sum = RATE_SUM_W'(tail_rate_x_r) + RATE_SUM_W'(tail_rate_y_r) + RATE_ROUND;
  assign tail_rate = RATE_W'(rate_sum >>> RATE_SHIFT);

  always_ff @(posedge i_clk) begin
    tail_rate_x_r <= rate_vx * rate_sin;
    tail_rate_y_r <= rate_vy * rate_cos;
  end

  always_ff @(posedge i_clk) begin
    tail_rec_r <= '0;
    tail_rec_r.valid <= 1'b1;
    tail_rec_r.target <= root_target;
    tail_rec_r.scatterer <= root_scatterer;
    tail_rec_r.paths <= root_paths;
    tail_rec_r.out_of_range <= root_out;
    tail_rec_r.rcs_amp <= root_rcs;
    tail_rec_r.swerling <= root_swerling;
    if (!root_out) begin
      tail_rec_r.range <= RANGE_W'((ROOT_W'(1) + root) >> 1);
      tail_rec_r.look_angle <= angle;
      tail_rec_r.sin_look <= angle_sin;
    end
  end

  // A record waits here until it is known whether it is the last one
  always_comb begin
    push_data = '0;
    hold_nxt = hold_r;
    hold_valid_nxt = hold_valid_r;

    if (tail_valid_r) begin
      if (hold_valid_r) begin
        push_data = hold_r;
      end
      hold_nxt = tail_rec_r;
      hold_nxt.range_rate = tail_rate;
      hold_valid_nxt = 1'b1;
    end

    if (tail_end_r) begin
      if (hold_valid_r) begin
        push_data = hold_r;
      end
      push_data.last = 1'b1;
      hold_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= hold_nxt;
  end

  assign o_push_valid = (tail_valid_r && hold_valid_r) || tail_end_r;
  assign o_push_data  = push_data;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_platform_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_platform_load |-> !place_valid_r);

  a_root_alignment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) root_valid == angle_valid);

  a_rate_out_of_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    tail_valid_r && tail_rec_r.out_of_range |-> (tail_rate == '0)
  );

  a_one_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tail_valid_r && tail_end_r));
`endif

endmodule
