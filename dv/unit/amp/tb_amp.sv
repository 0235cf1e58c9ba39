// =============================================================================
// tb_amp.sv : scene register wrapper around prt_amp for the smoke test
// =============================================================================

module tb_amp
  import prt_pkg::*;
#(
    parameter int BUILD_SEL = 0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_compute_valid,
    input  logic                         i_compute_bank,
    input  logic                         i_cpi_first,
    input  logic                         i_scene_first,
    input  logic                         i_scene_wr,
    input  logic                         i_scene_wr_bank,
    input  logic      [    KPHASE_W-1:0] i_k_phase,
    input  logic      [    KDELAY_W-1:0] i_k_delay,
    input  logic      [            15:0] i_amp_scale,
    input  logic      [            15:0] i_path_ratio,
    input  logic      [            63:0] i_chan_phase,
    input  logic      [            31:0] i_swerling_seed,
    input  logic      [    COARSE_W-1:0] i_coarse_delay,
    input  logic                         i_doppler_enable,
    input  logic      [      GATE_W-1:0] i_gate_width,
    input  logic                         i_cw_mode,
    input  logic      [       PRI_W-1:0] i_pri,
    input  scat_rec_t                    i_scat,
    output logic                         o_credit,
    output logic                         o_path_rd_en,
    output logic                         o_path_rd_bank,
    output logic      [PATH_INDEX_W-2:0] o_path_rd_addr,
    input  logic      [  AXI_DATA_W-1:0] i_path_rd_data,
    output logic                         o_antenna_rd_en,
    output logic                         o_antenna_rd_bank,
    output logic      [             7:0] o_antenna_rd_addr,
    input  logic      [            31:0] i_antenna_rd_data,
    output contrib_t  [             1:0] o_contrib,
    output logic                         o_set_end,
    output logic      [            15:0] o_latency_clocks
);

  scene_t     [1:0] scene_r;
  pulse_cmd_t       compute;

  always_ff @(posedge i_clk) begin
    if (i_scene_wr) begin
      scene_r[i_scene_wr_bank] <= '0;
      scene_r[i_scene_wr_bank].k_phase <= i_k_phase;
      scene_r[i_scene_wr_bank].k_delay <= i_k_delay;
      scene_r[i_scene_wr_bank].amp_scale <= i_amp_scale;
      scene_r[i_scene_wr_bank].path_ratio <= i_path_ratio;
      scene_r[i_scene_wr_bank].chan_phase <= i_chan_phase;
      scene_r[i_scene_wr_bank].swerling_seed <= i_swerling_seed;
      scene_r[i_scene_wr_bank].coarse_delay <= i_coarse_delay;
      scene_r[i_scene_wr_bank].doppler_enable <= i_doppler_enable;
      scene_r[i_scene_wr_bank].gate_width <= i_gate_width;
      scene_r[i_scene_wr_bank].cw_mode <= i_cw_mode;
      scene_r[i_scene_wr_bank].pri <= i_pri;
    end
  end

  always_comb begin
    compute = '0;
    compute.valid = i_compute_valid;
    compute.info.bank = i_compute_bank;
    compute.info.cpi_first = i_cpi_first;
    compute.info.scene_first = i_scene_first;
  end

  assign o_latency_clocks = 16'(LATENCY_CLOCKS);

  prt_amp #(
      .BUILD(build_e'(BUILD_SEL))
  ) u_amp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_compute        (compute),
      .i_scene          (scene_r),
      .i_scat           (i_scat),
      .o_credit         (o_credit),
      .o_path_rd_en     (o_path_rd_en),
      .o_path_rd_bank   (o_path_rd_bank),
      .o_path_rd_addr   (o_path_rd_addr),
      .i_path_rd_data   (i_path_rd_data),
      .o_antenna_rd_en  (o_antenna_rd_en),
      .o_antenna_rd_bank(o_antenna_rd_bank),
      .o_antenna_rd_addr(o_antenna_rd_addr),
      .i_antenna_rd_data(i_antenna_rd_data),
      .o_contrib        (o_contrib),
      .o_set_end        (o_set_end)
  );

endmodule
