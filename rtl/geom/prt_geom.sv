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
  localparam int MOTION_COPIES = 2;
  localparam int COUNT_W = TARGET_INDEX_W + 1;
  localparam int SCAT_W = $clog2(MAX_SCATTERERS);
  localparam int SCAT_COUNT_W = SCAT_W + 1;
  localparam int PATHS_W = 4;
  localparam int RCS_W = 16;
  localparam int CREDIT_W = $clog2(SCAT_CREDITS + 1);
  localparam int VREL_W = VEL_W + 1;

  // Target queue between the motion stages and the scatterer issue
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Output queue: every record in the pipeline has an entry reserved, so the
  // pipeline never stalls and the credit loop to the amplitude unit stays short
  localparam int OUT_DEPTH = 64;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int REC_W = $bits(scat_rec_t);

  // Queue entry: target index, scatterer count, swerling, rcs, y, x and the
  // velocity relative to the platform
  localparam int ENTRY_W = TARGET_INDEX_W + SCAT_COUNT_W + 1 + RCS_W + 2 * POS_W + 2 * VREL_W;

  localparam scat_rec_t EMPTY_LAST = '{last: 1'b1, default: '0};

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

  // Clocks of motion per step: pri, plus the trigger offset in CW
  localparam int ADVANCE_W = PRI_W + 1;

  logic signed [ADVANCE_W-1:0] advance_r;

  always_ff @(posedge i_clk) begin
    if (start) begin
      advance_r <= $signed({1'b0, i_scene[i_compute.info.bank].pri}) +
          ADVANCE_W'(i_compute.info.offset);
    end
  end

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
    platform_step_x_r  <= scene.platform_vx * advance_r;
    platform_step_y_r  <= scene.platform_vy * advance_r;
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
  logic signed [        VREL_W-1:0] moved_vx;
  logic signed [        VREL_W-1:0] moved_vy;

  logic        [      MOTION_W-1:0] motion_rdata        [MOTION_COPIES];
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
    step_x_r <= motion_target_r.vx * advance_r;
    step_y_r <= motion_target_r.vy * advance_r;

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
  for (genvar c = 0; c < MOTION_COPIES; c++) begin : g_motion_copy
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

  assign moved_vx = VREL_W'(moved_target_r.vx) - VREL_W'(scene.platform_vx);
  assign moved_vy = VREL_W'(moved_target_r.vy) - VREL_W'(scene.platform_vy);

  assign queue_push_data = {
    moved_index_r,
    moved_target_r.scatterers,
    moved_target_r.swerling,
    moved_target_r.rcs_amp,
    moved_vy,
    moved_vx,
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
  logic signed [        VREL_W-1:0] head_vy;
  logic signed [        VREL_W-1:0] head_vx;
  logic signed [         POS_W-1:0] head_y;
  logic signed [         POS_W-1:0] head_x;
  logic                             head_done;

  assign {head_index, head_scatterers, head_swerling, head_rcs, head_vy, head_vx, head_y, head_x} =
      queue_pop_data;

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
  // Scatterer pipeline
  // ===========================================================================

  scat_rec_t out_push_data;

  assign o_scat_rd_bank = bank_r;

  prt_geom_scatter #(
      .SCAT_W (SCAT_W),
      .RCS_W  (RCS_W),
      .PATHS_W(PATHS_W)
  ) u_scatter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue        (issue_go),
      .i_end          (end_go),
      .i_target       (head_index),
      .i_scatterer    (scat_index_r),
      .i_swerling     (head_swerling),
      .i_rcs          (head_rcs),
      .i_x            (head_x),
      .i_y            (head_y),
      .i_vx           (head_vx),
      .i_vy           (head_vy),
      .i_platform_x   (platform_x_r[ACC_W-1-:POS_W]),
      .i_platform_y   (platform_y_r[ACC_W-1-:POS_W]),
      .i_platform_load(platform_load_r),
      .o_scat_rd_en   (o_scat_rd_en),
      .o_scat_rd_addr (o_scat_rd_addr),
      .i_scat_rd_data (i_scat_rd_data),
      .o_push_valid   (out_push),
      .o_push_data    (out_push_data)
  );

  // ===========================================================================
  // Output queue and register
  // ===========================================================================

  logic                        out_pop_valid;
  logic      [      REC_W-1:0] out_pop_word;
  logic      [OUT_COUNT_W-1:0] out_count;
  scat_rec_t                   scat_r;

  assign room = (int'(out_count) + int'(reserved_r) < OUT_DEPTH);
  assign out_pop = out_pop_valid && (credits_r != '0);

  prt_geom_queue #(
      .WIDTH(REC_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(out_push),
      .i_push_data (out_push_data),
      .o_pop_valid (out_pop_valid),
      .i_pop_ready (out_pop),
      .o_pop_data  (out_pop_word),
      .o_count     (out_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scat_r <= '0;
    end else begin
      scat_r <= out_pop ? scat_rec_t'(out_pop_word) : '0;
    end
  end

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

  a_queue_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) moved_valid_r |-> queue_push_ready);

  a_inflight_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(queue_count) + int'(inflight_r) <= QUEUE_DEPTH
  );

  a_room_bound :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(out_count) + int'(reserved_r) <= OUT_DEPTH
  );

  a_empty_terminator :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    scat_r.last && !scat_r.valid |-> (scat_r == EMPTY_LAST)
  );
`endif

endmodule
