// =============================================================================
// prt_geom.sv : target motion, slant range and look angle
// =============================================================================

module prt_geom
  import prt_pkg::*;
#(
    // Both builds share the geometry
    /* verilator lint_off UNUSEDPARAM */
    parameter build_e BUILD = BUILD_W
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic i_clk,
    input logic i_rst_n,

    input pulse_cmd_t       i_compute,
    input scene_t     [1:0] i_scene,

    // Scene tables, one clock of read latency
    output logic                             o_order_rd_bank,
    output logic        [TARGET_INDEX_W-1:0] o_order_rd_index,
    input  logic        [TARGET_INDEX_W-1:0] i_order_rd_target,
    output logic                             o_target_rd_en,
    output logic                             o_target_rd_bank,
    output logic        [TARGET_INDEX_W-1:0] o_target_rd_addr,
    input  target_rec_t                      i_target_rd_data,
    output logic                             o_scat_rd_en,
    output logic                             o_scat_rd_bank,
    output logic        [  SCAT_INDEX_W-1:0] o_scat_rd_addr,
    // Reserved bits of the table word are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  scat_tab_t                        i_scat_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scatterer records toward the amplitude unit
    output scat_rec_t o_scat,
    input  logic      i_credit
);

  // ===========================================================================
  // Formats
  // ===========================================================================

  localparam int ACC_W = POS_W + POS_FRAC_W;
  localparam int STEP_W = VEL_W + PRI_W + 1;
  localparam int MOTION_W = PULSE_W + 2 * ACC_W;
  localparam int COUNT_W = TARGET_INDEX_W + 1;
  localparam int SCAT_W = $clog2(MAX_SCATTERERS);
  localparam int SCAT_COUNT_W = SCAT_W + 1;
  localparam int PATHS_W = 4;

  // In range: |d| < 2^33 LSB, which is 2^13 m
  localparam int LIMIT_BIT = 33;
  localparam int NEAR_W = LIMIT_BIT + 1;
  localparam int MAG_W = LIMIT_BIT;
  localparam int SPLIT_W = 17;
  localparam int HIGH_W = MAG_W - SPLIT_W;
  localparam int SQUARE_W = 2 * MAG_W;
  localparam int R2_W = SQUARE_W + 1;
  localparam int RADICAND_W = R2_W + 3;
  localparam int ROOT_W = RADICAND_W / 2;

  localparam int RCS_W = 16;
  localparam int SIN_W = 18;
  localparam int CREDIT_W = $clog2(SCAT_CREDITS + 1);

  // Target queue between the motion stages and the scatterer issue
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Square root and CORDIC run side by side, the CORDIC output is delayed to
  // line up with the root
  localparam int SQUARE_STAGES = 3;
  localparam int CORDIC_LATENCY = 20;
  localparam int ALIGN_STAGES = SQUARE_STAGES + ROOT_W - CORDIC_LATENCY;

  // Output queue: every record in the pipeline has an entry reserved, so the
  // pipeline never stalls and the credit loop to the amplitude unit stays short
  localparam int OUT_DEPTH = 64;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Flop memories stop at 4,096 bits in synthesis, so the output queue is two
  // queues side by side, each with half of the record
  localparam int REC_W = $bits(scat_rec_t);
  localparam int OUT_LANES = 2;
  localparam int OUT_LANE_W = (REC_W + OUT_LANES - 1) / OUT_LANES;

  // Queue entry: target index, scatterer count, swerling, rcs, y, x
  localparam int ENTRY_W = TARGET_INDEX_W + SCAT_COUNT_W + 1 + RCS_W + 2 * POS_W;

  // Record tag through the square root: end, target, scatterer, paths,
  // swerling, rcs, out of range
  localparam int TAG_W = 1 + TARGET_INDEX_W + SCAT_W + PATHS_W + 1 + RCS_W + 1;

  // ===========================================================================
  // Compute command and walk control
  // ===========================================================================

  logic                       busy_r;
  logic                       bank_r;
  logic   [      PULSE_W-1:0] pulse_r;
  logic                       first_r;
  logic                       loaded_r;
  logic                       copy_r;
  logic   [      COUNT_W-1:0] targets_r;
  logic   [      COUNT_W-1:0] fetch_index_r;
  logic   [QUEUE_COUNT_W-1:0] inflight_r;
  logic                       issued_any_r;
  logic   [       SCAT_W-1:0] scat_index_r;
  logic   [     CREDIT_W-1:0] credits_r;
  logic   [     CREDIT_W-1:0] credits_nxt;

  logic                       start;
  logic                       fetch_go;
  logic                       issue_go;
  logic                       end_go;
  logic                       queue_pop;
  logic                       take_credit;
  logic                       take_room;
  logic                       room;
  logic   [  OUT_COUNT_W-1:0] reserved_r;
  logic                       out_push;
  logic                       out_pop;

  // Only the platform and PRI fields of the scene are read here
  /* verilator lint_off UNUSEDSIGNAL */
  scene_t                     scene;
  /* verilator lint_on UNUSEDSIGNAL */

  assign scene = i_scene[bank_r];
  assign start = i_compute.valid && !busy_r;

  // ===========================================================================
  // Platform motion
  // ===========================================================================

  logic                      platform_go_r;
  logic                      platform_load_r;
  logic                      platform_advance_r;
  logic        [PULSE_W-1:0] platform_pulse_r;
  logic signed [ STEP_W-1:0] platform_step_x_r;
  logic signed [ STEP_W-1:0] platform_step_y_r;
  logic signed [  ACC_W-1:0] platform_x_r;
  logic signed [  ACC_W-1:0] platform_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      platform_go_r <= 1'b0;
      platform_load_r <= 1'b0;
      platform_pulse_r <= '0;
    end else begin
      platform_go_r   <= start;
      platform_load_r <= platform_go_r;
      if (platform_load_r) begin
        platform_pulse_r <= pulse_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    platform_step_x_r  <= scene.platform_vx * $signed({1'b0, scene.pri});
    platform_step_y_r  <= scene.platform_vy * $signed({1'b0, scene.pri});
    platform_advance_r <= (pulse_r != platform_pulse_r);

    if (platform_load_r) begin
      if (first_r) begin
        platform_x_r <= {scene.platform_x, POS_FRAC_W'(0)};
        platform_y_r <= {scene.platform_y, POS_FRAC_W'(0)};
      end else if (platform_advance_r) begin
        platform_x_r <= platform_x_r + ACC_W'(platform_step_x_r);
        platform_y_r <= platform_y_r + ACC_W'(platform_step_y_r);
      end
    end
  end

  // ===========================================================================
  // Target fetch and motion
  // ===========================================================================

  logic                             order_valid_r;
  logic                             order_data_valid_r;
  logic                             target_valid_r;
  logic                             target_data_valid_r;
  logic        [TARGET_INDEX_W-1:0] order_index_r;
  logic        [TARGET_INDEX_W-1:0] target_addr_r;
  logic        [TARGET_INDEX_W-1:0] target_data_index_r;

  logic                             motion_valid_r;
  logic        [TARGET_INDEX_W-1:0] motion_index_r;
  target_rec_t                      motion_target_r;
  logic        [       PULSE_W-1:0] motion_pulse_r;
  logic signed [         ACC_W-1:0] motion_x_r;
  logic signed [         ACC_W-1:0] motion_y_r;

  logic                             step_valid_r;
  logic        [TARGET_INDEX_W-1:0] step_index_r;
  target_rec_t                      step_target_r;
  logic                             step_advance_r;
  logic signed [         ACC_W-1:0] step_acc_x_r;
  logic signed [         ACC_W-1:0] step_acc_y_r;
  logic signed [        STEP_W-1:0] step_x_r;
  logic signed [        STEP_W-1:0] step_y_r;

  logic                             moved_valid_r;
  logic        [TARGET_INDEX_W-1:0] moved_index_r;
  // Velocity and position fields are used up by the step
  /* verilator lint_off UNUSEDSIGNAL */
  target_rec_t                      moved_target_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [         ACC_W-1:0] moved_x_r;
  logic signed [         ACC_W-1:0] moved_y_r;

  logic        [      MOTION_W-1:0] motion_rdata        [2];
  logic        [      MOTION_W-1:0] motion_word;

  logic                             queue_push_ready;
  logic                             queue_pop_valid;
  logic        [       ENTRY_W-1:0] queue_push_data;
  logic        [       ENTRY_W-1:0] queue_pop_data;
  logic        [ QUEUE_COUNT_W-1:0] queue_count;

  // Reserve queue room for every fetch in flight
  assign fetch_go = busy_r
                 && (fetch_index_r != targets_r)
                 && (int'(queue_count) + int'(inflight_r) < QUEUE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_valid_r <= 1'b0;
      order_data_valid_r <= 1'b0;
      target_valid_r <= 1'b0;
      target_data_valid_r <= 1'b0;
      motion_valid_r <= 1'b0;
      step_valid_r <= 1'b0;
      moved_valid_r <= 1'b0;
    end else begin
      order_valid_r <= fetch_go;
      order_data_valid_r <= order_valid_r;
      target_valid_r <= order_data_valid_r;
      target_data_valid_r <= target_valid_r;
      motion_valid_r <= target_data_valid_r;
      step_valid_r <= motion_valid_r;
      moved_valid_r <= step_valid_r;
    end
  end

  assign motion_word = motion_rdata[copy_r];

  always_ff @(posedge i_clk) begin
    order_index_r <= fetch_index_r[TARGET_INDEX_W-1:0];
    target_addr_r <= i_order_rd_target;
    target_data_index_r <= target_addr_r;

    // Table and state words
    motion_index_r <= target_data_index_r;
    motion_target_r <= i_target_rd_data;
    {motion_pulse_r, motion_y_r, motion_x_r} <= motion_word;

    // Steps
    step_index_r <= motion_index_r;
    step_target_r <= motion_target_r;
    step_advance_r <= (pulse_r != motion_pulse_r);
    step_acc_x_r <= motion_x_r;
    step_acc_y_r <= motion_y_r;
    step_x_r <= motion_target_r.vx * $signed({1'b0, scene.pri});
    step_y_r <= motion_target_r.vy * $signed({1'b0, scene.pri});

    // Advance or load
    moved_index_r <= step_index_r;
    moved_target_r <= step_target_r;
    if (first_r) begin
      moved_x_r <= {step_target_r.x, POS_FRAC_W'(0)};
      moved_y_r <= {step_target_r.y, POS_FRAC_W'(0)};
    end else if (step_advance_r) begin
      moved_x_r <= step_acc_x_r + ACC_W'(step_x_r);
      moved_y_r <= step_acc_y_r + ACC_W'(step_y_r);
    end else begin
      moved_x_r <= step_acc_x_r;
      moved_y_r <= step_acc_y_r;
    end
  end

  assign o_order_rd_bank  = bank_r;
  assign o_order_rd_index = order_index_r;
  assign o_target_rd_en   = target_valid_r;
  assign o_target_rd_bank = bank_r;
  assign o_target_rd_addr = target_addr_r;

  // Two copies of the state: a pulse reads one and writes the other
  for (genvar c = 0; c < 2; c++) begin : g_motion_copy
    logic read;
    logic write;

    assign read  = target_valid_r && (copy_r == 1'(c));
    assign write = moved_valid_r && (copy_r != 1'(c));

    prt_ram_sp #(
        .DEPTH(MAX_TARGETS),
        .WIDTH(MOTION_W)
    ) u_motion (
        .i_clk  (i_clk),
        .i_en   (read || write),
        .i_we   (write),
        .i_addr (write ? moved_index_r : target_addr_r),
        .i_wdata({pulse_r, moved_y_r, moved_x_r}),
        .o_rdata(motion_rdata[c])
    );
  end

  assign queue_push_data = {
    moved_index_r,
    moved_target_r.scatterers,
    moved_target_r.swerling,
    moved_target_r.rcs_amp,
    moved_y_r[ACC_W-1-:POS_W],
    moved_x_r[ACC_W-1-:POS_W]
  };

  prt_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(moved_valid_r),
      .o_push_ready(queue_push_ready),
      .i_push_data (queue_push_data),
      .o_pop_valid (queue_pop_valid),
      .i_pop_ready (queue_pop),
      .o_pop_data  (queue_pop_data),
      .o_count     (queue_count)
  );

  // ===========================================================================
  // Scatterer issue
  // ===========================================================================

  logic        [TARGET_INDEX_W-1:0] head_index;
  logic        [  SCAT_COUNT_W-1:0] head_scatterers;
  logic                             head_swerling;
  logic        [         RCS_W-1:0] head_rcs;
  logic signed [         POS_W-1:0] head_y;
  logic signed [         POS_W-1:0] head_x;
  logic                             head_done;

  assign {head_index, head_scatterers, head_swerling, head_rcs, head_y, head_x} = queue_pop_data;

  assign head_done = (head_scatterers == '0) || ({1'b0, scat_index_r} == head_scatterers - 1'b1);
  assign issue_go = queue_pop_valid && (head_scatterers != '0) && room;
  assign queue_pop = queue_pop_valid && head_done && ((head_scatterers == '0) || issue_go);

  // The end of the set takes an output entry only as the empty record
  assign end_go = busy_r
               && (fetch_index_r == targets_r)
               && (inflight_r == '0)
               && !queue_pop_valid
               && (issued_any_r || room);

  assign take_room = issue_go || (end_go && !issued_any_r);
  assign take_credit = out_pop;

  always_comb begin
    credits_nxt = credits_r;
    if (i_credit) begin
      credits_nxt = credits_nxt + 1'b1;
    end
    if (take_credit) begin
      credits_nxt = credits_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      bank_r <= 1'b0;
      pulse_r <= '0;
      first_r <= 1'b0;
      loaded_r <= 1'b0;
      copy_r <= 1'b0;
      targets_r <= '0;
      fetch_index_r <= '0;
      inflight_r <= '0;
      issued_any_r <= 1'b0;
      scat_index_r <= '0;
      credits_r <= CREDIT_W'(SCAT_CREDITS);
      reserved_r <= '0;
    end else begin
      credits_r <= credits_nxt;

      if (take_room && !out_push) begin
        reserved_r <= reserved_r + 1'b1;
      end else if (!take_room && out_push) begin
        reserved_r <= reserved_r - 1'b1;
      end

      if (start) begin
        busy_r <= 1'b1;
        bank_r <= i_compute.info.bank;
        pulse_r <= i_compute.info.pulse;
        first_r <= i_compute.info.scene_first;
        targets_r <= i_scene[i_compute.info.bank].targets;
        fetch_index_r <= '0;
        issued_any_r <= 1'b0;
        scat_index_r <= '0;
        if (i_compute.info.scene_first) begin
          loaded_r <= 1'b1;
        end
      end

      if (fetch_go) begin
        fetch_index_r <= fetch_index_r + 1'b1;
      end

      if (fetch_go && !moved_valid_r) begin
        inflight_r <= inflight_r + 1'b1;
      end else if (!fetch_go && moved_valid_r) begin
        inflight_r <= inflight_r - 1'b1;
      end

      if (issue_go) begin
        issued_any_r <= 1'b1;
        scat_index_r <= head_done ? '0 : scat_index_r + 1'b1;
      end

      if (end_go) begin
        busy_r <= 1'b0;
        copy_r <= !copy_r;
      end
    end
  end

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

  logic                             data_valid_r;
  logic                             data_end_r;
  logic        [TARGET_INDEX_W-1:0] data_target_r;
  logic        [        SCAT_W-1:0] data_scatterer_r;
  logic                             data_swerling_r;
  logic        [         RCS_W-1:0] data_rcs_r;
  logic signed [         POS_W-1:0] data_x_r;
  logic signed [         POS_W-1:0] data_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      read_end_r   <= 1'b0;
      data_valid_r <= 1'b0;
      data_end_r   <= 1'b0;
    end else begin
      read_valid_r <= issue_go;
      read_end_r   <= end_go;
      data_valid_r <= read_valid_r;
      data_end_r   <= read_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_target_r <= head_index;
    read_scatterer_r <= scat_index_r;
    read_swerling_r <= head_swerling;
    read_rcs_r <= head_rcs;
    read_x_r <= head_x;
    read_y_r <= head_y;

    data_target_r <= read_target_r;
    data_scatterer_r <= read_scatterer_r;
    data_swerling_r <= read_swerling_r;
    data_rcs_r <= read_rcs_r;
    data_x_r <= read_x_r;
    data_y_r <= read_y_r;
  end

  assign o_scat_rd_en   = read_valid_r;
  assign o_scat_rd_bank = bank_r;
  assign o_scat_rd_addr = {read_target_r, read_scatterer_r};

  // ===========================================================================
  // Relative position and range check
  // ===========================================================================

  localparam int SIDE_W = TAG_W - 2;

  logic                           place_valid_r;
  logic                           place_end_r;
  logic        [SIDE_W-RCS_W-1:0] place_side_r;
  logic        [     2*RCS_W-1:0] place_rcs_r;
  logic signed [       POS_W-1:0] place_x_r;
  logic signed [       POS_W-1:0] place_y_r;

  logic                           relative_valid_r;
  logic                           relative_end_r;
  logic        [      SIDE_W-1:0] relative_side_r;
  logic signed [       POS_W-1:0] relative_x_r;
  logic signed [       POS_W-1:0] relative_y_r;

  logic                           magnitude_valid_r;
  logic                           magnitude_end_r;
  logic        [      SIDE_W-1:0] magnitude_side_r;
  logic signed [      NEAR_W-1:0] magnitude_dx_r;
  logic signed [      NEAR_W-1:0] magnitude_dy_r;
  logic        [       POS_W-1:0] magnitude_ax_r;
  logic        [       POS_W-1:0] magnitude_ay_r;

  logic                           near_valid_r;
  logic                           near_end_r;
  logic        [      SIDE_W-1:0] near_side_r;
  logic                           near_out_r;
  logic signed [      NEAR_W-1:0] near_dx_r;
  logic signed [      NEAR_W-1:0] near_dy_r;
  logic        [       MAG_W-1:0] near_ax_r;
  logic        [       MAG_W-1:0] near_ay_r;

  logic                           out_of_range;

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
    relative_side_r <= {place_side_r, RCS_W'((place_rcs_r + 32'h0000_8000) >> RCS_W)};
    relative_x_r <= place_x_r - platform_x_r[ACC_W-1-:POS_W];
    relative_y_r <= place_y_r - platform_y_r[ACC_W-1-:POS_W];

    // Magnitudes
    magnitude_side_r <= relative_side_r;
    magnitude_dx_r <= relative_x_r[NEAR_W-1:0];
    magnitude_dy_r <= relative_y_r[NEAR_W-1:0];
    magnitude_ax_r <= relative_x_r[POS_W-1] ? POS_W'(-relative_x_r) : POS_W'(relative_x_r);
    magnitude_ay_r <= relative_y_r[POS_W-1] ? POS_W'(-relative_y_r) : POS_W'(relative_y_r);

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
      .i_radicand({1'b0, range_squared_r, 2'b00}),
      .i_tag     ({square_end_r[SQUARE_STAGES-1], square_tag_r[SQUARE_STAGES-1]}),
      .o_valid   (root_valid),
      .o_root    (root),
      .o_tag     (root_tag)
  );

  logic                      cordic_valid;
  logic        [ANGLE_W-1:0] cordic_angle;
  logic signed [  SIN_W-1:0] cordic_sin;

  // The angle is taken from +y toward +x, so dy goes in as x
  /* verilator lint_off PINCONNECTEMPTY */
  prt_cordic_vec #(
      .IN_W   (NEAR_W),
      .ANGLE_W(ANGLE_W),
      .SIN_W  (SIN_W),
      .TAG_W  (1)
  ) u_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (near_valid_r || near_end_r),
      .i_x        (near_dy_r),
      .i_y        (near_dx_r),
      .i_tag      (1'b0),
      .o_valid    (cordic_valid),
      .o_angle    (cordic_angle),
      .o_magnitude(),
      .o_sin      (cordic_sin),
      .o_cos      (),
      .o_tag      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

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

  logic                                 tail_valid_r;
  logic                                 tail_end_r;
  scat_rec_t                            tail_rec_r;
  logic                                 hold_valid_r;
  logic                                 hold_valid_nxt;
  scat_rec_t                            hold_r;
  scat_rec_t                            hold_nxt;
  scat_rec_t                            out_push_data;
  logic                                 out_push_ready;
  logic                                 out_pop_valid;
  scat_rec_t                            out_pop_data;
  logic      [         OUT_COUNT_W-1:0] out_count;
  logic      [OUT_LANES*OUT_LANE_W-1:0] out_push_word;
  logic      [OUT_LANES*OUT_LANE_W-1:0] out_pop_word;
  logic      [           OUT_LANES-1:0] lane_push_ready;
  logic      [           OUT_LANES-1:0] lane_pop_valid;
  logic      [         OUT_COUNT_W-1:0] lane_count      [OUT_LANES];
  scat_rec_t                            scat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= 1'b0;
      tail_end_r   <= 1'b0;
    end else begin
      tail_valid_r <= root_valid && !root_end;
      tail_end_r   <= root_valid && root_end;
    end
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
      tail_rec_r.look_angle <= align_angle_r[ALIGN_STAGES-1];
      tail_rec_r.sin_look <= align_sin_r[ALIGN_STAGES-1];
    end
  end

  // A record waits here until it is known whether it is the last one
  always_comb begin
    out_push_data = '0;
    hold_nxt = hold_r;
    hold_valid_nxt = hold_valid_r;

    if (tail_valid_r) begin
      if (hold_valid_r) begin
        out_push_data = hold_r;
      end
      hold_nxt = tail_rec_r;
      hold_valid_nxt = 1'b1;
    end

    if (tail_end_r) begin
      if (hold_valid_r) begin
        out_push_data = hold_r;
      end
      out_push_data.last = 1'b1;
      hold_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= 1'b0;
      scat_r <= '0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
      scat_r <= out_pop ? out_pop_data : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_r <= hold_nxt;
  end

  assign out_push = (tail_valid_r && hold_valid_r) || tail_end_r;
  assign room = (int'(out_count) + int'(reserved_r) < OUT_DEPTH);
  assign out_pop = out_pop_valid && (credits_r != '0);

  assign out_push_word = (OUT_LANES * OUT_LANE_W)'(out_push_data);

  for (genvar lane = 0; lane < OUT_LANES; lane++) begin : g_out_lane
    prt_fifo #(
        .WIDTH(OUT_LANE_W),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_flush     (1'b0),
        .i_push_valid(out_push),
        .o_push_ready(lane_push_ready[lane]),
        .i_push_data (out_push_word[lane*OUT_LANE_W+:OUT_LANE_W]),
        .o_pop_valid (lane_pop_valid[lane]),
        .i_pop_ready (out_pop),
        .o_pop_data  (out_pop_word[lane*OUT_LANE_W+:OUT_LANE_W]),
        .o_count     (lane_count[lane])
    );
  end

  assign out_push_ready = &lane_push_ready;
  assign out_pop_valid = lane_pop_valid[0];
  assign out_pop_data = scat_rec_t'(out_pop_word[REC_W-1:0]);
  assign out_count = lane_count[0];

  assign o_scat = scat_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_r <= CREDIT_W'(SCAT_CREDITS));

  a_credit_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_credit |-> (credits_r != '0));

  a_walk_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_compute.valid |-> !busy_r);

  a_first_after_reset :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_compute.valid && !i_compute.info.scene_first |-> loaded_r
  );

  a_target_count :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    start |-> (int'(i_scene[i_compute.info.bank].targets) <= MAX_TARGETS)
  );

  a_scatterer_count :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    queue_pop_valid |-> (int'(head_scatterers) <= MAX_SCATTERERS)
  );

  a_platform_step :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    platform_go_r && !first_r |-> (PULSE_W'(pulse_r - platform_pulse_r) <= PULSE_W'(1))
  );

  a_target_step :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    motion_valid_r && !first_r |-> (PULSE_W'(pulse_r - motion_pulse_r) <= PULSE_W'(1))
  );

  a_platform_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) platform_load_r |-> !place_valid_r);

  a_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moved_valid_r |-> queue_push_ready);

  a_inflight_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(queue_count) + int'(inflight_r) <= QUEUE_DEPTH
  );

  a_out_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> out_push_ready);

  a_lanes_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lane_count[1] == lane_count[0]) && (lane_pop_valid[1] == lane_pop_valid[0])
  );

  a_room_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(out_count) + int'(reserved_r) <= OUT_DEPTH
  );

  a_root_alignment :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    root_valid == align_valid_r[ALIGN_STAGES-1]
  );

  a_one_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(tail_valid_r && tail_end_r));

  a_empty_terminator :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    scat_r.last && !scat_r.valid |-> (scat_r == scat_rec_t'({1'b0, 1'b1, 98'b0}))
  );
`endif

endmodule
