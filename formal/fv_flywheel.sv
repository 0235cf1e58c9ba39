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
  // hold them. The proof reduces the PRI to 8 to 15 clocks and the early
  // window to at most 7, so the early window stays shorter than the PRI as
  // RANGE requires. Simulation keeps the full ranges, because the unit's own
  // assertions check the shortest PRI. The late window keeps its full range.
`ifdef FORMAL
  localparam int PRI_BASE = 8;
  localparam int PRI_SPAN_W = 3;
  localparam int EARLY_SPAN_W = 3;
`else
  localparam int PRI_BASE = PRI_MIN_CLOCKS;
  localparam int PRI_SPAN_W = 4;
  localparam int EARLY_SPAN_W = 8;
`endif

  logic       [  PRI_SPAN_W-1:0] pri_offset_r;
  logic       [EARLY_SPAN_W-1:0] early_r;
  logic       [             4:0] late_r;
  logic       [   CPI_LEN_W-1:0] cpi_len_r;
  logic                          scene_busy_r;
  pulse_cmd_t                    compute_cmd;
  logic                          flush;
  scene_t     [             1:0] scene;
  ctrl_t                         ctrl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pri_offset_r <= i_stim[100+:PRI_SPAN_W];
      early_r      <= i_stim[104+:EARLY_SPAN_W];
      late_r       <= i_stim[112+:5];
      cpi_len_r    <= CPI_LEN_W'(i_stim[117+:2]);
    end
  end

  // The glitch filter reports a glitch at most every third clock and never
  // beside an event
  logic       event_in;
  logic       glitch;
  logic [1:0] since_glitch_r;

  assign event_in = i_stim[4];
  assign glitch   = i_stim[5] && i_stim[6] && !event_in && (since_glitch_r == 2'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || glitch) begin
      since_glitch_r <= '0;
    end else if (since_glitch_r != 2'd3) begin
      since_glitch_r <= since_glitch_r + 1'b1;
    end
  end

  // Shadow coefficients turn valid when the scene path finishes a set, and a
  // flush clears them. The proof leaves the flag free in every clock, as a
  // tap bank that never clears it would drive it.
`ifdef FORMAL
  localparam bit SHADOW_MODEL = 1'b0;
`else
  localparam bit SHADOW_MODEL = 1'b1;
`endif

  logic shadow_valid_r;
  logic busy_was_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      shadow_valid_r <= 1'b0;
      busy_was_r     <= 1'b0;
    end else begin
      busy_was_r <= scene_busy_r;
      if (busy_was_r && !scene_busy_r) begin
        shadow_valid_r <= 1'b1;
      end
    end
  end

  // The scene path turns busy after each compute command and stays busy for
  // a random time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scene_busy_r <= 1'b0;
    end else begin
      scene_busy_r <= compute_cmd.valid || (scene_busy_r && i_stim[20]);
    end
  end

  // The proof leaves the busy flag free. Progress needs the set of each pulse
  // in time, so its task holds busy for at most BUSY_RUN_MAX clocks in a row,
  // well inside the shortest PRI of the proof.
  localparam int BUSY_RUN_MAX = 3;

  logic       busy_free;
  logic [1:0] busy_run_r;

`ifdef FV_PROGRESS
  assign busy_free = i_stim[20] && (busy_run_r < 2'(BUSY_RUN_MAX));
`else
  assign busy_free = i_stim[20];
`endif

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_free) begin
      busy_run_r <= '0;
    end else if (busy_run_r != '1) begin
      busy_run_r <= busy_run_r + 1'b1;
    end
  end

  // The compute command proof takes every trigger field of both banks free in
  // every clock, wider than any scene the host accepts
  localparam int BANK_STIM = 200;
  localparam int BANK_STIM_W = 64;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      scene[bank] = '0;
`ifdef FV_FREE_SCENE
      scene[bank].pri = i_stim[BANK_STIM+bank*BANK_STIM_W+:PRI_W];
      scene[bank].cpi_len = i_stim[BANK_STIM+bank*BANK_STIM_W+16+:CPI_LEN_W];
      scene[bank].early = i_stim[BANK_STIM+bank*BANK_STIM_W+27+:9];
      scene[bank].late = i_stim[BANK_STIM+bank*BANK_STIM_W+36+:5];
      scene[bank].gate_delay = GATE_W'(i_stim[BANK_STIM+bank*BANK_STIM_W+41+:8]);
      scene[bank].arm_window = GATE_W'(i_stim[BANK_STIM+bank*BANK_STIM_W+49+:8]);
`else
      scene[bank].pri = PRI_W'(PRI_BASE) + PRI_W'(pri_offset_r);
      scene[bank].early = 9'(early_r);
      scene[bank].late = late_r;
      scene[bank].cpi_len = cpi_len_r;
`endif
    end
    ctrl = '0;
    ctrl.enable = !(&i_stim[3:0]);
    ctrl.missing_limit = i_stim[120+:4];
  end

  // ===========================================================================
  // Flywheel
  // ===========================================================================

  // Releases into the tap bank and the rotator's busy flag are free, and a
  // release takes bank 0 or 1 from the stimulus
  marker_t release_marker;

  always_comb begin
    release_marker = '0;
    release_marker.valid = i_stim[22];
    release_marker.info.bank = i_stim[23];
  end

  logic           scene_swap;
  logic           idle;
  pulse_cmd_t     gate_cmd;
  log_evt_t       log_event;
  timing_report_t report;
  count_evt_t     count;

  prt_flywheel u_flywheel (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_event          (event_in),
      .i_glitch         (glitch),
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
      .i_shadow_valid   (SHADOW_MODEL ? shadow_valid_r : i_stim[21]),
      .i_scene_busy     (SHADOW_MODEL ? scene_busy_r : busy_free),
      .i_release        (release_marker),
      .i_rotator_busy   (i_stim[24]),
      .o_gate_cmd       (gate_cmd),
      .o_compute_cmd    (compute_cmd),
      .o_flush          (flush),
      .o_log            (log_event),
      .o_report         (report),
      .o_count          (count)
  );

endmodule
