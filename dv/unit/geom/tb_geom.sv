// =============================================================================
// tb_geom.sv : geometry unit test wrapper with scene tables
// =============================================================================

module tb_geom
  import prt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Compute command
    input logic               i_compute_valid,
    input logic [PULSE_W-1:0] i_compute_pulse,
    input logic               i_compute_bank,
    input logic               i_compute_scene_first,

    // Scene fields, per bank
    input logic        [     1:0][      6:0] i_targets,
    input logic        [     1:0][PRI_W-1:0] i_pri,
    input logic signed [POS_W-1:0]           i_platform_x0,
    input logic signed [POS_W-1:0]           i_platform_y0,
    input logic signed [VEL_W-1:0]           i_platform_vx0,
    input logic signed [VEL_W-1:0]           i_platform_vy0,
    input logic signed [POS_W-1:0]           i_platform_x1,
    input logic signed [POS_W-1:0]           i_platform_y1,
    input logic signed [VEL_W-1:0]           i_platform_vx1,
    input logic signed [VEL_W-1:0]           i_platform_vy1,

    // Table writes
    input logic                      i_order_we,
    input logic                      i_target_we,
    input logic                      i_scat_we,
    input logic                      i_wr_bank,
    input logic [  SCAT_INDEX_W-1:0] i_wr_index,
    input logic [TARGET_INDEX_W-1:0] i_wr_order,
    input logic signed [POS_W-1:0]   i_wr_x,
    input logic signed [POS_W-1:0]   i_wr_y,
    input logic signed [VEL_W-1:0]   i_wr_vx,
    input logic signed [VEL_W-1:0]   i_wr_vy,
    input logic [               2:0] i_wr_count,
    input logic                      i_wr_swerling,
    input logic [              15:0] i_wr_rcs,

    // Credit return
    input logic i_credit,

    // Record
    output logic                      o_valid,
    output logic                      o_last,
    output logic [TARGET_INDEX_W-1:0] o_target,
    output logic [               1:0] o_scatterer,
    output logic [               3:0] o_paths,
    output logic                      o_out_of_range,
    output logic [       RANGE_W-1:0] o_range,
    output logic [       ANGLE_W-1:0] o_look_angle,
    output logic signed [       17:0] o_sin_look,
    output logic [              15:0] o_rcs_amp,
    output logic                      o_swerling,
    output logic signed [ RATE_W-1:0] o_range_rate,

    // Table read strobes, for the timing checks
    output logic o_scat_rd_en
);

  // ===========================================================================
  // Scene
  // ===========================================================================

  scene_t [1:0] scene;

  always_comb begin
    scene = '0;
    scene[0].targets = i_targets[0];
    scene[0].pri = i_pri[0];
    scene[0].platform_x = i_platform_x0;
    scene[0].platform_y = i_platform_y0;
    scene[0].platform_vx = i_platform_vx0;
    scene[0].platform_vy = i_platform_vy0;
    scene[1].targets = i_targets[1];
    scene[1].pri = i_pri[1];
    scene[1].platform_x = i_platform_x1;
    scene[1].platform_y = i_platform_y1;
    scene[1].platform_vx = i_platform_vx1;
    scene[1].platform_vy = i_platform_vy1;
  end

  // ===========================================================================
  // Scene tables, one clock of read latency
  // ===========================================================================

  logic        [TARGET_INDEX_W-1:0] order_mem  [2][MAX_TARGETS];
  target_rec_t                      target_mem [2][MAX_TARGETS];
  scat_tab_t                        scat_mem   [2][MAX_TARGETS*MAX_SCATTERERS];

  logic                             order_rd_bank;
  logic        [TARGET_INDEX_W-1:0] order_rd_index;
  logic        [TARGET_INDEX_W-1:0] order_rd_target;
  logic                             target_rd_en;
  logic                             target_rd_bank;
  logic        [TARGET_INDEX_W-1:0] target_rd_addr;
  target_rec_t                      target_rd_data;
  logic                             scat_rd_en;
  logic                             scat_rd_bank;
  logic        [  SCAT_INDEX_W-1:0] scat_rd_addr;
  scat_tab_t                        scat_rd_data;
  target_rec_t                      target_wr;
  scat_tab_t                        scat_wr;

  always_comb begin
    target_wr = '0;
    target_wr.x = i_wr_x;
    target_wr.y = i_wr_y;
    target_wr.vx = i_wr_vx;
    target_wr.vy = i_wr_vy;
    target_wr.scatterers = i_wr_count;
    target_wr.swerling = i_wr_swerling;
    target_wr.rcs_amp = i_wr_rcs;
    scat_wr = '0;
    scat_wr.offset_x = i_wr_x[23:0];
    scat_wr.offset_y = i_wr_y[23:0];
    scat_wr.rcs_amp = i_wr_rcs;
    scat_wr.paths = {1'b0, i_wr_count};
  end

  always_ff @(posedge i_clk) begin
    if (i_order_we) begin
      order_mem[i_wr_bank][i_wr_index[TARGET_INDEX_W-1:0]] <= i_wr_order;
    end
    if (i_target_we) begin
      target_mem[i_wr_bank][i_wr_index[TARGET_INDEX_W-1:0]] <= target_wr;
    end
    if (i_scat_we) begin
      scat_mem[i_wr_bank][i_wr_index] <= scat_wr;
    end

    order_rd_target <= order_mem[order_rd_bank][order_rd_index];
    if (target_rd_en) begin
      target_rd_data <= target_mem[target_rd_bank][target_rd_addr];
    end
    if (scat_rd_en) begin
      scat_rd_data <= scat_mem[scat_rd_bank][scat_rd_addr];
    end
  end

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  pulse_cmd_t compute;
  scat_rec_t  scat;

  always_comb begin
    compute = '0;
    compute.valid = i_compute_valid;
    compute.info.pulse = i_compute_pulse;
    compute.info.bank = i_compute_bank;
    compute.info.scene_first = i_compute_scene_first;
  end

  prt_geom #(
      .BUILD(BUILD_W)
  ) u_geom (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_compute        (compute),
      .i_scene          (scene),
      .o_order_rd_bank  (order_rd_bank),
      .o_order_rd_index (order_rd_index),
      .i_order_rd_target(order_rd_target),
      .o_target_rd_en   (target_rd_en),
      .o_target_rd_bank (target_rd_bank),
      .o_target_rd_addr (target_rd_addr),
      .i_target_rd_data (target_rd_data),
      .o_scat_rd_en     (scat_rd_en),
      .o_scat_rd_bank   (scat_rd_bank),
      .o_scat_rd_addr   (scat_rd_addr),
      .i_scat_rd_data   (scat_rd_data),
      .o_scat           (scat),
      .i_credit         (i_credit)
  );

  assign o_valid = scat.valid;
  assign o_last = scat.last;
  assign o_target = scat.target;
  assign o_scatterer = scat.scatterer;
  assign o_paths = scat.paths;
  assign o_out_of_range = scat.out_of_range;
  assign o_range = scat.range;
  assign o_look_angle = scat.look_angle;
  assign o_sin_look = scat.sin_look;
  assign o_rcs_amp = scat.rcs_amp;
  assign o_swerling = scat.swerling;
  assign o_range_rate = scat.range_rate;
  assign o_scat_rd_en = scat_rd_en;

endmodule
