// =============================================================================
// fv_flywheel.sv : proof harness for the PRI flywheel
// =============================================================================

module fv_flywheel
  import prt_pkg::*;
#(
    parameter int STIM_W = 512
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  // ===========================================================================
  // Start in reset
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // ===========================================================================
  // Scene and set-up
  // ===========================================================================

  // The trigger fields are taken in reset and then held, as the scene tables
  // hold them. The PRI is reduced to 8 to 15 clocks and the early window to
  // at most 7, so the early window stays shorter than the PRI as RANGE
  // requires. The late window keeps its full range.
  localparam int PRI_SMALL_W = 4;
  localparam int EARLY_SMALL_W = 3;

  logic   [  PRI_SMALL_W-1:0] pri_r;
  logic   [EARLY_SMALL_W-1:0] early_r;
  logic   [              4:0] late_r;
  logic   [    CPI_LEN_W-1:0] cpi_len_r;
  scene_t [              1:0] scene;
  ctrl_t                      ctrl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pri_r     <= {1'b1, i_stim[100+:PRI_SMALL_W-1]};
      early_r   <= i_stim[104+:EARLY_SMALL_W];
      late_r    <= i_stim[108+:5];
      cpi_len_r <= CPI_LEN_W'(i_stim[114+:2]);
    end
  end

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      scene[bank] = '0;
      scene[bank].pri = PRI_W'(pri_r);
      scene[bank].early = 9'(early_r);
      scene[bank].late = late_r;
      scene[bank].cpi_len = cpi_len_r;
    end
    ctrl = '0;
    ctrl.enable = !(&i_stim[3:0]);
    ctrl.missing_limit = i_stim[120+:4];
  end

  // ===========================================================================
  // Flywheel
  // ===========================================================================

  logic           scene_swap;
  logic           idle;
  pulse_cmd_t     gate_cmd;
  pulse_cmd_t     compute_cmd;
  logic           flush;
  log_evt_t       log_event;
  timing_report_t report;
  count_evt_t     count;

  prt_flywheel u_flywheel (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event          (i_stim[4]),
      .i_glitch         (i_stim[5]),
      .i_glitch_width   (i_stim[8+:4]),
      .i_ctrl           (ctrl),
      .i_scene          (scene),
      .i_scene_valid    (i_stim[12] || i_stim[13]),
      .i_scene_bank     (i_stim[14]),
      .i_scene_pending  (i_stim[15]),
      .i_scene_activated(i_stim[16]),
      .o_scene_swap     (scene_swap),
      .o_idle           (idle),
      .i_coarse_idle    (i_stim[17]),
      .i_window_clear   (i_stim[18]),
      .i_shadow_valid   (i_stim[19]),
      .i_scene_busy     (i_stim[20]),
      .o_gate_cmd       (gate_cmd),
      .o_compute_cmd    (compute_cmd),
      .o_flush          (flush),
      .o_log            (log_event),
      .o_report         (report),
      .o_count          (count)
  );

endmodule
