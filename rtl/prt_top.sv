// =============================================================================
// prt_top.sv : Potto-RTS radar target and channel emulator top
// =============================================================================

module prt_top
  import prt_pkg::*;
#(
    parameter int BUILD      = 0,
    parameter int TAP_COPIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Converter in
    input logic   [LANES-1:0] i_adc_valid,
    input group_t             i_adc_data,
    input logic   [LANES-1:0] i_adc_ovr,

    // Transmit trigger, asynchronous
    input logic i_trigger,

    // AXI4-Lite subordinate
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic [            2:0] i_axil_awprot,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [           31:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic [            2:0] i_axil_arprot,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [           31:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // AXI4 manager, read channels
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    // Converter out
    output logic   [LANES-1:0] o_dac_valid,
    output group_t             o_dac_data,
    output logic   [LANES-1:0] o_dac_ovr,

    // Markers, interrupt, status record
    output logic        o_pulse_marker,
    output logic        o_cpi_marker,
    output logic        o_irq,
    output logic        o_record_valid,
    output status_rec_t o_record
);

  // Build 0 is W and build 1 is M; tools differ in how they set enum values
  localparam build_e BUILD_KIND = (BUILD == 0) ? BUILD_W : BUILD_M;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  ctrl_t                                ctrl;
  scene_t          [               1:0] scene;
  logic                                 scene_valid;
  logic                                 scene_bank;
  logic                                 scene_pending;
  logic                                 scene_activated;
  logic                                 scene_swap;
  logic                                 timing_idle;

  pulse_cmd_t                           gate_cmd;
  logic                                 gate_stop;
  notice_t                              update_notice;
  // Read by the testbench to measure the update time, so kept by the simulators
  pulse_cmd_t                           compute_cmd  /* verilator public_flat_rd */;
  logic                                 flush;

  group_t                               ingress_data;
  logic                                 ingress_gate;
  pulse_cmd_t                           ingress_tag;
  logic                                 ingress_tag_empty;

  group_t                               coarse_data;
  marker_t                              coarse_marker;
  logic                                 coarse_idle;
  logic            [               3:0] coarse_tag_count;

  tree_group_t                          tree;
  marker_t                              tree_marker;
  logic                                 shadow_valid;
  logic                                 window_clear;

  logic                                 setq_valid;
  set_header_t                          setq_header;
  logic                                 setq_rd_en;
  logic            [   TAP_INDEX_W-1:0] setq_rd_slot;
  slot_t                                setq_rd_data;
  logic                                 setq_pop;
  logic            [               3:0] setq_count;
  logic                                 set_done  /* verilator public_flat_rd */;
  set_header_t                          set_header;
  logic                                 scene_busy;

  logic                                 order_rd_bank;
  logic            [TARGET_INDEX_W-1:0] order_rd_index;
  logic            [TARGET_INDEX_W-1:0] order_rd_target;
  logic                                 target_rd_en;
  logic                                 target_rd_bank;
  logic            [TARGET_INDEX_W-1:0] target_rd_addr;
  target_rec_t                          target_rd_data;
  logic                                 scat_rd_en;
  logic                                 scat_rd_bank;
  logic            [  SCAT_INDEX_W-1:0] scat_rd_addr;
  scat_tab_t                            scat_rd_data;
  logic                                 path_rd_en;
  logic                                 path_rd_bank;
  logic            [  PATH_INDEX_W-2:0] path_rd_addr;
  logic            [    AXI_DATA_W-1:0] path_rd_data;
  logic                                 antenna_rd_en;
  logic                                 antenna_rd_bank;
  logic            [               7:0] antenna_rd_addr;
  logic            [              31:0] antenna_rd_data;
  logic                                 clutter_rd_en;
  logic                                 clutter_rd_bank;
  logic            [               6:0] clutter_rd_addr;
  logic            [    AXI_DATA_W-1:0] clutter_rd_data;

  scat_rec_t                            scat;
  logic                                 scat_credit;
  contrib_t        [               1:0] contrib;
  logic                                 contrib_set_end;

  tree_group_t                          clutter;
  tree_group_t                          noise;
  marker_t                              out_marker;
  logic            [  GAIN_SHIFT_W-1:0] gain_shift;
  logic            [   GAIN_FINE_W-1:0] gain_fine;
  logic            [               2:0] out_saturations;

  log_evt_t        [   LOG_SOURCES-1:0] log_evt;
  count_evt_t                           count_timing  /* verilator public_flat_rd */;
  count_evt_t                           count_ingress;
  count_evt_t                           count_taps;
  count_evt_t                           count_group;
  count_evt_t                           count_agc;
  count_evt_t                           count_all;
  count_evt_t                           count_merged;
  rotator_report_t                      rotator_report;
  logic                                 rotator_busy;
  timing_report_t                       timing_report;
  ingress_report_t                      ingress_report;
  logic                                 record_valid;
  status_rec_t                          record;

  assign count_all = count_timing | count_ingress | count_merged | count_agc;
  assign log_evt[LOG_SRC_HOST] = '0;

  // ===========================================================================
  // Host interface
  // ===========================================================================

  prt_host #(
      .BUILD(BUILD_KIND)
  ) u_host (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awprot    (i_axil_awprot),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .o_axil_bresp     (o_axil_bresp),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arprot    (i_axil_arprot),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_axi_arvalid    (o_axi_arvalid),
      .i_axi_arready    (i_axi_arready),
      .o_axi_arid       (o_axi_arid),
      .o_axi_araddr     (o_axi_araddr),
      .o_axi_arlen      (o_axi_arlen),
      .o_axi_arsize     (o_axi_arsize),
      .o_axi_arburst    (o_axi_arburst),
      .o_axi_arcache    (o_axi_arcache),
      .o_axi_arprot     (o_axi_arprot),
      .i_axi_rvalid     (i_axi_rvalid),
      .o_axi_rready     (o_axi_rready),
      .i_axi_rid        (i_axi_rid),
      .i_axi_rdata      (i_axi_rdata),
      .i_axi_rresp      (i_axi_rresp),
      .i_axi_rlast      (i_axi_rlast),
      .o_irq            (o_irq),
      .o_ctrl           (ctrl),
      .o_scene          (scene),
      .o_scene_valid    (scene_valid),
      .o_scene_bank     (scene_bank),
      .o_scene_pending  (scene_pending),
      .o_scene_activated(scene_activated),
      .i_scene_swap     (scene_swap),
      .i_timing_idle    (timing_idle),
      .i_out_marker     (out_marker),
      .i_order_rd_bank  (order_rd_bank),
      .i_order_rd_index (order_rd_index),
      .o_order_rd_target(order_rd_target),
      .i_target_rd_en   (target_rd_en),
      .i_target_rd_bank (target_rd_bank),
      .i_target_rd_addr (target_rd_addr),
      .o_target_rd_data (target_rd_data),
      .i_scat_rd_en     (scat_rd_en),
      .i_scat_rd_bank   (scat_rd_bank),
      .i_scat_rd_addr   (scat_rd_addr),
      .o_scat_rd_data   (scat_rd_data),
      .i_path_rd_en     (path_rd_en),
      .i_path_rd_bank   (path_rd_bank),
      .i_path_rd_addr   (path_rd_addr),
      .o_path_rd_data   (path_rd_data),
      .i_antenna_rd_en  (antenna_rd_en),
      .i_antenna_rd_bank(antenna_rd_bank),
      .i_antenna_rd_addr(antenna_rd_addr),
      .o_antenna_rd_data(antenna_rd_data),
      .i_clutter_rd_en  (clutter_rd_en),
      .i_clutter_rd_bank(clutter_rd_bank),
      .i_clutter_rd_addr(clutter_rd_addr),
      .o_clutter_rd_data(clutter_rd_data),
      .i_log            (log_evt),
      .i_count          (count_all),
      .i_record_valid   (record_valid),
      .i_record         (record)
  );

  // ===========================================================================
  // Trigger and pulse timing
  // ===========================================================================

  prt_timing u_timing (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_trigger        (i_trigger),
      .i_ctrl           (ctrl),
      .i_scene          (scene),
      .i_scene_valid    (scene_valid),
      .i_scene_bank     (scene_bank),
      .i_scene_pending  (scene_pending),
      .i_scene_activated(scene_activated),
      .o_scene_swap     (scene_swap),
      .o_idle           (timing_idle),
      .i_coarse_idle    (coarse_idle),
      .i_window_clear   (window_clear),
      .i_shadow_valid   (shadow_valid),
      .i_scene_busy     (scene_busy),
      .i_release        (coarse_marker),
      .i_rotator_busy   (rotator_busy),
      .o_gate_cmd       (gate_cmd),
      .o_gate_stop      (gate_stop),
      .o_compute_cmd    (compute_cmd),
      .o_flush          (flush),
      .o_notice         (update_notice),
      .o_log            (log_evt[LOG_SRC_TIMING]),
      .o_report         (timing_report),
      .o_count          (count_timing)
  );

  // ===========================================================================
  // Sample path
  // ===========================================================================

  prt_ingress #(
      .BUILD(BUILD_KIND)
  ) u_ingress (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_adc_valid(i_adc_valid),
      .i_adc_data (i_adc_data),
      .i_adc_ovr  (i_adc_ovr),
      .i_ctrl     (ctrl),
      .i_scene    (scene),
      .i_gate_cmd (gate_cmd),
      .i_gate_stop(gate_stop),
      .o_data     (ingress_data),
      .o_gate     (ingress_gate),
      .o_tag      (ingress_tag),
      .o_tag_empty(ingress_tag_empty),
      .o_log      (log_evt[LOG_SRC_INGRESS]),
      .o_report   (ingress_report),
      .o_count    (count_ingress)
  );

  prt_coarse #(
      .BUILD(BUILD_KIND)
  ) u_coarse (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_data     (ingress_data),
      .i_gate     (ingress_gate),
      .i_tag      (ingress_tag),
      .i_tag_empty(ingress_tag_empty),
      .i_scene    (scene),
      .i_flush    (flush),
      .o_data     (coarse_data),
      .o_marker   (coarse_marker),
      .o_idle     (coarse_idle),
      .o_tag_count(coarse_tag_count)
  );

  prt_taps #(
      .BUILD (BUILD_KIND),
      .COPIES(TAP_COPIES)
  ) u_taps (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_data           (coarse_data),
      .i_marker         (coarse_marker),
      .i_flush          (flush),
      .i_gate_width     ({scene[1].gate_width, scene[0].gate_width}),
      .i_gate_delay     ({scene[1].gate_delay, scene[0].gate_delay}),
      .i_coarse_delay   ({scene[1].coarse_delay, scene[0].coarse_delay}),
      .i_pri            ({scene[1].pri, scene[0].pri}),
      .i_early          ({scene[1].early, scene[0].early}),
      .i_cw_mode        ({scene[1].cw_mode, scene[0].cw_mode}),
      .i_update_internal({scene[1].update_internal, scene[0].update_internal}),
      .i_notice         (update_notice),
      .i_gate_stop      (gate_stop),
      .i_setq_valid     (setq_valid),
      .i_setq_header    (setq_header),
      .o_setq_rd_en     (setq_rd_en),
      .o_setq_rd_slot   (setq_rd_slot),
      .i_setq_rd_data   (setq_rd_data),
      .o_setq_pop       (setq_pop),
      .o_tree           (tree),
      .o_marker         (tree_marker),
      .o_shadow_valid   (shadow_valid),
      .o_window_clear   (window_clear),
      .o_log            (log_evt[LOG_SRC_TAPS]),
      .o_count          (count_taps),
      .o_rotator_report (rotator_report),
      .o_rotator_busy   (rotator_busy)
  );

  // Both the grouper and the tap bank count coefficient saturations. When
  // their strobes meet, one is held and given in a later clock.
  localparam int HELD_W = 2;

  logic [HELD_W-1:0] coef_sat_held_r;
  logic [HELD_W-1:0] coef_sat_waiting;
  logic              coef_sat_strobe;

  assign coef_sat_waiting = coef_sat_held_r + HELD_W'(count_group[CNT_COEF_SAT])
      + HELD_W'(count_taps[CNT_COEF_SAT]);
  assign coef_sat_strobe = (coef_sat_waiting != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coef_sat_held_r <= '0;
    end else begin
      coef_sat_held_r <= coef_sat_waiting - HELD_W'(coef_sat_strobe);
    end
  end

  always_comb begin
    count_merged = count_taps | count_group;
    count_merged[CNT_COEF_SAT] = coef_sat_strobe;
  end

  prt_agc #(
      .BUILD(BUILD_KIND)
  ) u_agc (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tree        (tree),
      .i_marker      (tree_marker),
      .i_clutter     (clutter),
      .i_noise       (noise),
      .i_ctrl        (ctrl),
      .i_scene       (scene),
      .i_notice      (update_notice),
      .o_dac_valid   (o_dac_valid),
      .o_dac_data    (o_dac_data),
      .o_dac_ovr     (o_dac_ovr),
      .o_pulse_marker(o_pulse_marker),
      .o_cpi_marker  (o_cpi_marker),
      .o_out_marker  (out_marker),
      .o_gain_shift  (gain_shift),
      .o_gain_fine   (gain_fine),
      .o_saturations (out_saturations),
      .o_count       (count_agc)
  );

  // ===========================================================================
  // Clutter and noise
  // ===========================================================================

  // Both start from the release marker, because their pipelines need the lead
  // of the tap bank to be aligned with the tree output
  prt_clutter #(
      .BUILD(BUILD_KIND)
  ) u_clutter (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_release        (coarse_marker),
      .i_marker         (tree_marker),
      .i_ctrl           (ctrl),
      .i_scene          (scene),
      .o_profile_rd_en  (clutter_rd_en),
      .o_profile_rd_bank(clutter_rd_bank),
      .o_profile_rd_addr(clutter_rd_addr),
      .i_profile_rd_data(clutter_rd_data),
      .o_clutter        (clutter)
  );

  prt_noise #(
      .BUILD(BUILD_KIND)
  ) u_noise (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_release(coarse_marker),
      .i_marker (tree_marker),
      .i_ctrl   (ctrl),
      .i_scene  (scene),
      .o_noise  (noise)
  );

  // ===========================================================================
  // Scene path
  // ===========================================================================

  prt_geom #(
      .BUILD(BUILD_KIND)
  ) u_geom (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_compute        (compute_cmd),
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
      .i_credit         (scat_credit)
  );

  prt_amp #(
      .BUILD(BUILD_KIND)
  ) u_amp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_compute        (compute_cmd),
      .i_scene          (scene),
      .i_scat           (scat),
      .o_credit         (scat_credit),
      .o_path_rd_en     (path_rd_en),
      .o_path_rd_bank   (path_rd_bank),
      .o_path_rd_addr   (path_rd_addr),
      .i_path_rd_data   (path_rd_data),
      .o_antenna_rd_en  (antenna_rd_en),
      .o_antenna_rd_bank(antenna_rd_bank),
      .o_antenna_rd_addr(antenna_rd_addr),
      .i_antenna_rd_data(antenna_rd_data),
      .o_contrib        (contrib),
      .o_set_end        (contrib_set_end)
  );

  prt_group #(
      .BUILD(BUILD_KIND)
  ) u_group (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_compute       (compute_cmd),
      .i_rate_bin_shift(scene[compute_cmd.info.bank].rate_bin_shift),
      .i_contrib       (contrib),
      .i_set_end       (contrib_set_end),
      .i_flush         (flush),
      .o_busy          (scene_busy),
      .o_setq_valid    (setq_valid),
      .o_setq_header   (setq_header),
      .i_setq_rd_en    (setq_rd_en),
      .i_setq_rd_slot  (setq_rd_slot),
      .o_setq_rd_data  (setq_rd_data),
      .i_setq_pop      (setq_pop),
      .o_setq_count    (setq_count),
      .o_set_done      (set_done),
      .o_set_header    (set_header),
      .o_count         (count_group)
  );

  // ===========================================================================
  // Per-CPI status record
  // ===========================================================================

  prt_status u_status (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_scene          (scene),
      .i_timing_report  (timing_report),
      .i_ingress_report (ingress_report),
      .i_set_done       (set_done),
      .i_set_header     (set_header),
      .i_gate_cmd       (gate_cmd),
      .i_rotator_report (rotator_report),
      .i_out_marker     (out_marker),
      .i_out_saturations(out_saturations),
      .i_gain_shift     (gain_shift),
      .i_gain_fine      (gain_fine),
      .i_flush          (flush),
      .o_record_valid   (record_valid),
      .o_record         (record)
  );

  assign o_record_valid = record_valid;
  assign o_record = record;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY_CLOCKS <= LATENCY_MAX_CLOCKS)
    else $fatal(1, "latency budget exceeded");
  end

  a_tags_in_flight :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    int'(coarse_tag_count) <= SETS_IN_FLIGHT_MAX + 1
  );

  a_coef_sat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coef_sat_held_r <= HELD_W'(1));

  a_sets_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(setq_count) <= SET_QUEUE_DEPTH);
`endif

endmodule
