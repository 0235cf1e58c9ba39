// =============================================================================
// fv_switch.sv : proof harness for the continuous-wave switch of a tap copy
// =============================================================================

module fv_switch
  import prt_pkg::*;
  import prt_taps_pkg::*;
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
  // Scene of every update
  // ===========================================================================

  // Both banks are CW with one gate delay and coarse delay of 0 to 15 clocks
  // each, taken in reset. Notices have an age from -4 to 27 clocks and never
  // more than the gate delay plus D, which is the least-notice rule.
  localparam int SMALL_W = 4;
  localparam int WAIT_W = 13;
  localparam int MARKER_CLOCKS = 36;
  localparam int AGE_BIAS = 4;
  localparam int AGE_MAX = LATE_MAX_CLOCKS + 11;

  // The proof lets the next notice follow 16 clocks after a marker, which
  // only the abstracted rotator accepts. Simulation runs the RTL rotator, so
  // its markers keep the shortest PRI of the scene rules.
`ifdef FORMAL
  localparam int REST_CLOCKS = 16;
`else
  localparam int REST_CLOCKS = PRI_MIN_CLOCKS;
`endif

  logic [SMALL_W-1:0] gate_delay_r;
  logic [SMALL_W-1:0] coarse_delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_delay_r   <= i_stim[0+:SMALL_W];
      coarse_delay_r <= i_stim[4+:SMALL_W];
    end
  end

  // ===========================================================================
  // Notices and markers
  // ===========================================================================

  // One update at a time: its notice, its marker exactly in the clock that
  // the notice sets, then a rest before the next notice
  typedef enum logic [1:0] {
    ST_IDLE   = 2'd0,
    ST_NOTICE = 2'd1,
    ST_REST   = 2'd2
  } state_e;

  state_e                         state_r;
  logic        [      WAIT_W-1:0] wait_r;
  logic        [     PULSE_W-1:0] pulse_r;
  logic signed [NOTICE_AGE_W-1:0] age;
  logic        [      WAIT_W-1:0] marker_wait;
  logic                           notice_go;
  notice_t                        notice;
  marker_t                        marker;

  always_comb begin
    age = NOTICE_AGE_W'(i_stim[8+:5]) - NOTICE_AGE_W'(AGE_BIAS);
    if (age > NOTICE_AGE_W'(AGE_MAX)) begin
      age = NOTICE_AGE_W'(AGE_MAX);
    end
    if (age > NOTICE_AGE_W'(gate_delay_r) + NOTICE_AGE_W'(coarse_delay_r)) begin
      age = NOTICE_AGE_W'(gate_delay_r) + NOTICE_AGE_W'(coarse_delay_r);
    end
  end

  assign marker_wait = WAIT_W'(MARKER_CLOCKS + int'(gate_delay_r) + int'(coarse_delay_r)) - WAIT_W'(age);
  assign notice_go = (state_r == ST_IDLE) && i_stim[13];

  always_comb begin
    notice = '0;
    notice.valid = notice_go;
    notice.age = age;
    notice.info.pulse = pulse_r;
    marker = '0;
    marker.valid = (state_r == ST_NOTICE) && (wait_r == '0);
    marker.info.pulse = pulse_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      wait_r  <= '0;
      pulse_r <= '0;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (notice_go) begin
            state_r <= ST_NOTICE;
            wait_r  <= marker_wait - 1'b1;
          end
        end
        ST_NOTICE: begin
          if (wait_r == '0) begin
            state_r <= ST_REST;
            wait_r  <= WAIT_W'(REST_CLOCKS);
            pulse_r <= pulse_r + 1'b1;
          end else begin
            wait_r <= wait_r - 1'b1;
          end
        end
        default: begin
          if (wait_r == '0) begin
            state_r <= ST_IDLE;
          end else begin
            wait_r <= wait_r - 1'b1;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Set queue
  // ===========================================================================

  // The set of the update in flight is queued at a free clock and popped by
  // the tap bank, and every slot read returns a free delay and valid bit
  logic        setq_valid_r;
  logic        setq_pop;
  set_header_t setq_header;
  slot_t       setq_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setq_valid_r <= 1'b0;
    end else if (setq_pop) begin
      setq_valid_r <= 1'b0;
    end else if ((state_r == ST_NOTICE) && i_stim[14]) begin
      setq_valid_r <= 1'b1;
    end
  end

  always_comb begin
    setq_header = '0;
    setq_header.info.pulse = pulse_r;
    setq_slot = '0;
    setq_slot.valid = i_stim[15];
    setq_slot.delay = i_stim[16+:TAP_DELAY_W];
  end

  // ===========================================================================
  // Tap bank, one copy
  // ===========================================================================

  logic                              setq_rd_en;
  logic            [TAP_INDEX_W-1:0] setq_rd_slot;
  tree_group_t                       tree;
  marker_t                           marker_out;
  logic                              shadow_valid;
  logic                              window_clear;
  log_evt_t                          log_evt;
  count_evt_t                        count;
  rotator_report_t                   rotator_report;
  logic                              rotator_busy;

  prt_taps #(
      .BUILD (BUILD_W),
      .COPIES(1)
  ) u_taps (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_data          ('0),
      .i_marker        (marker),
      .i_flush         (1'b0),
      .i_gate_width    ({2{GATE_W'(64)}}),
      .i_gate_delay    ({2{GATE_W'(gate_delay_r)}}),
      .i_coarse_delay  ({2{COARSE_W'(coarse_delay_r)}}),
      .i_pri           ({2{PRI_W'(PRI_MIN_CLOCKS)}}),
      .i_early         ('0),
      .i_cw_mode       (2'b11),
      .i_update_internal(2'b11),
      .i_notice        (notice),
      .i_gate_stop     (1'b0),
      .i_setq_valid    (setq_valid_r),
      .i_setq_header   (setq_header),
      .o_setq_rd_en    (setq_rd_en),
      .o_setq_rd_slot  (setq_rd_slot),
      .i_setq_rd_data  (setq_slot),
      .o_setq_pop      (setq_pop),
      .o_tree          (tree),
      .o_marker        (marker_out),
      .o_shadow_valid  (shadow_valid),
      .o_window_clear  (window_clear),
      .o_log           (log_evt),
      .o_count         (count),
      .o_rotator_report(rotator_report),
      .o_rotator_busy  (rotator_busy)
  );

  logic unused_outputs;

  assign unused_outputs = ^{setq_rd_en, setq_rd_slot, tree, marker_out, shadow_valid,
                            window_clear, log_evt, count, rotator_report, rotator_busy};

endmodule
