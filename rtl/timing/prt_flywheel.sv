// =============================================================================
// prt_flywheel.sv : PRI flywheel, pulse numbering and enable sequence
// =============================================================================

module prt_flywheel
  import prt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Filtered trigger
    input logic       i_event,
    input logic       i_glitch,
    input logic [3:0] i_glitch_width,

    // Set-up and scenes, of which only the trigger fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t        i_ctrl,
    input  scene_t [1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         i_scene_valid,
    input  logic         i_scene_bank,
    input  logic         i_scene_pending,
    input  logic         i_scene_activated,
    output logic         o_scene_swap,
    output logic         o_idle,

    // Sample path and scene path state
    input logic    i_coarse_idle,
    input logic    i_window_clear,
    input logic    i_shadow_valid,
    input logic    i_scene_busy,
    // Only the valid bit and bank of a release are read
    /* verilator lint_off UNUSEDSIGNAL */
    input marker_t i_release,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    i_rotator_busy,

    // Commands
    output pulse_cmd_t o_gate_cmd,
    output logic       o_gate_stop,
    output pulse_cmd_t o_compute_cmd,
    output logic       o_flush,
    output notice_t    o_notice,

    // Faults and counters
    output log_evt_t       o_log,
    output timing_report_t o_report,
    output count_evt_t     o_count
);

  localparam int ELAPSED_W = PRI_W + 2;
  localparam int INDEX_W = CPI_LEN_W;
  localparam int TRIGGER_DECIDE_CLOCKS = SYNC_STAGES + GLITCH_MAX_CLOCKS - 1;
  localparam int NOTICE_DELAY_CLOCKS = TRIGGER_DECIDE_CLOCKS + 1;
  localparam int INTERNAL_LEAD_CLOCKS = NOTICE_LEAD_CLOCKS + NOTICE_DELAY_CLOCKS;
  localparam int INTERNAL_GATE_WAIT = NOTICE_LEAD_CLOCKS + ALIGN_CLOCKS;
  localparam int GATE_WAIT_W = $clog2(INTERNAL_GATE_WAIT + 1);
  localparam int STOP_WAIT_CLOCKS = ALIGN_CLOCKS - 1;
  localparam int DRAIN_CLOCKS_W = $clog2(STOP_WAIT_CLOCKS + 1);
  localparam int TAG_WAIT_W = GATE_W + 2;
  localparam int TAG_MARGIN_CLOCKS = 8;
  localparam int MISSING_W = 4;

  // The flush closes the status record, so it must come after the last output
  // group of the window, whose saturations are counted at the end of its
  // clock. In M that group is LAT_TAPS + LAT_AGC + WINDOW_CLOCKS - 1 clocks
  // after the last gated group at the tap bank input, and in W one clock
  // later, because the largest tap reaches 8,191 samples. Both builds wait
  // for the group of W and flush in the clock after it. The record strobe
  // and IDLE follow the flush by one and two clocks, and a CW gate stop
  // leaves ALIGN_CLOCKS after the reference of the close.
  localparam int FLUSH_AFTER_DONE = 1;
  localparam int LARGEST_TAP_EXTRA_CLOCKS = 1;
  localparam int WINDOW_OUT_CLOCKS = LAT_TAPS + LAT_AGC + WINDOW_CLOCKS - 1
                                   + LARGEST_TAP_EXTRA_CLOCKS - FLUSH_AFTER_DONE;
  localparam int RELEASE_WAIT_CLOCKS = WINDOW_OUT_CLOCKS - 2;
  localparam int STOP_WAIT_OUT_CLOCKS = LAT_INGRESS + LAT_COARSE + WINDOW_OUT_CLOCKS
                                      - ALIGN_CLOCKS - 1;
  localparam int WINDOW_WAIT_W = GATE_W + 2;

  // A drain lasts at least three clocks, so that the fault report of the
  // clock in which it starts, and a glitch held behind a loss of lock, are in
  // the status table when the flush closes the record
  localparam int DRAIN_MIN_CLOCKS = 3;

  localparam logic signed [ELAPSED_W-1:0] ELAPSED_MAX = {1'b0, {(ELAPSED_W - 1) {1'b1}}};
  localparam logic signed [TRIG_OFFSET_W-1:0] OFFSET_MAX = {1'b0, {(TRIG_OFFSET_W - 1) {1'b1}}};
  localparam logic signed [TRIG_OFFSET_W-1:0] OFFSET_MIN = {1'b1, {(TRIG_OFFSET_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    ST_OFF   = 2'd0,
    ST_ARMED = 2'd1,
    ST_RUN   = 2'd2,
    ST_DRAIN = 2'd3
  } state_e;

  // Compute command of the pulse being waited for
  typedef enum logic [1:0] {
    CMD_IDLE   = 2'd0,
    CMD_WAIT   = 2'd1,
    CMD_ISSUED = 2'd2,
    CMD_SENT   = 2'd3
  } cmd_state_e;

  // Pulse number, CPI number and position in the CPI
  typedef struct packed {
    logic [CPI_W-1:0]   cpi;
    logic [PULSE_W-1:0] pulse;
    logic               cpi_first;
    logic [INDEX_W-1:0] index;
  } number_t;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                          state_r;
  state_e                          state_nxt;
  logic signed [    ELAPSED_W-1:0] elapsed_r;
  logic signed [    ELAPSED_W-1:0] elapsed_nxt;
  logic                            flywheel_last_r;
  logic                            flywheel_last_nxt;
  logic        [              4:0] late_missed_r;
  logic        [              4:0] late_missed_nxt;
  logic        [    MISSING_W-1:0] missing_r;
  logic        [    MISSING_W-1:0] missing_nxt;

  pulse_info_t                     next_info_r;
  logic        [      INDEX_W-1:0] next_index_r;
  pulse_info_t                     last_info_r;
  logic                            any_issued_r;

  cmd_state_e                      cmd_state_r;
  cmd_state_e                      cmd_state_nxt;
  number_t                         compute_num_r;
  logic signed [TRIG_OFFSET_W-1:0] compute_offset_r;
  logic                            activated_r;
  logic                            unissued_first_r;

  logic        [  GATE_WAIT_W-1:0] gate_wait_r;
  logic        [  GATE_WAIT_W-1:0] gate_wait_nxt;
  pulse_info_t                     gate_info_r;
  logic        [   TAG_WAIT_W-1:0] tag_wait_r;
  logic        [   TAG_WAIT_W-1:0] tag_wait_nxt;

  logic                            glitch_held_r;
  logic        [              3:0] glitch_width_r;
  pulse_info_t                     glitch_info_r;

  // ===========================================================================
  // Window of the pulse being waited for
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  scene_t                          next_scene;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [              4:0] late_clamped;
  logic signed [    ELAPSED_W-1:0] window_lo_r;
  logic signed [    ELAPSED_W-1:0] window_hi_r;
  logic signed [    ELAPSED_W-1:0] internal_due_r;
  logic signed [    ELAPSED_W-1:0] pri_r;
  logic        [              4:0] late_r;
  logic                            cw;
  logic                            internal;

  assign next_scene = i_scene[next_info_r.bank];

  always_comb begin
    late_clamped = next_scene.late;
    if (next_scene.late > 5'(LATE_MAX_CLOCKS)) begin
      late_clamped = 5'(LATE_MAX_CLOCKS);
    end
  end

  assign cw = next_scene.cw_mode;
  assign internal = next_scene.cw_mode && next_scene.update_internal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_lo_r <= '0;
      window_hi_r <= '0;
      internal_due_r <= '0;
      pri_r <= '0;
      late_r <= '0;
    end else begin
      if (ELAPSED_W'(next_scene.pri) > ELAPSED_W'(next_scene.early)) begin
        window_lo_r <= ELAPSED_W'(next_scene.pri) - ELAPSED_W'(next_scene.early);
      end else begin
        window_lo_r <= '0;
      end
      window_hi_r <= ELAPSED_W'(next_scene.pri) + ELAPSED_W'(late_clamped);
      internal_due_r <= ELAPSED_W'(next_scene.pri) - ELAPSED_W'(INTERNAL_LEAD_CLOCKS);
      pri_r <= ELAPSED_W'(next_scene.pri);
      late_r <= late_clamped;
    end
  end

  // ===========================================================================
  // Decisions
  // ===========================================================================

  logic ready;
  logic enabled;
  logic start;
  logic accept;
  logic flywheel;
  logic internal_fire;
  logic lock_lost;
  logic early;
  logic late;
  logic strobe;
  logic drain_done;
  logic at_window_end;
  logic missing_at_limit;
  logic set_sent;

  // A pulse is decided only once its compute command has left in an earlier
  // clock. The first trigger also waits for the scene path to finish the
  // priming set, so a shadow flag left over from before cannot let it in.
  assign set_sent = (cmd_state_r == CMD_SENT);
  assign enabled = i_ctrl.enable && i_scene_valid;
  // A CW run does not wait for a clear window, which live input never leaves
  assign ready = i_shadow_valid && i_coarse_idle && (i_window_clear || cw) && set_sent &&
                 !i_scene_busy;
  assign at_window_end = (elapsed_r >= window_hi_r);
  assign missing_at_limit = (i_ctrl.missing_limit != '0) &&
                            ({1'b0, missing_r} + 1'b1 >= {1'b0, i_ctrl.missing_limit});

  assign start = (state_r == ST_OFF) && enabled;

  always_comb begin
    accept = 1'b0;
    flywheel = 1'b0;
    internal_fire = 1'b0;
    lock_lost = 1'b0;
    early = 1'b0;
    late = 1'b0;

    if ((state_r == ST_ARMED) && i_ctrl.enable) begin
      if (internal) begin
        internal_fire = ready;
      end else begin
        accept = i_event && ready;
      end
    end

    if ((state_r == ST_RUN) && i_ctrl.enable) begin
      if (internal) begin
        internal_fire = (elapsed_r >= internal_due_r) && set_sent;
      end else if (i_event) begin
        if (elapsed_r >= window_lo_r) begin
          accept = set_sent;
        end else if (flywheel_last_r) begin
          late = 1'b1;
        end else begin
          early = 1'b1;
        end
      end else if (at_window_end) begin
        if (missing_at_limit) begin
          lock_lost = 1'b1;
        end else begin
          flywheel = set_sent;
        end
      end
    end
  end

  assign strobe = accept || flywheel || internal_fire;

  // A set is open from its command until busy has been seen high after it.
  // The drain ends only with no set open, so it does not rely on how soon the
  // scene path raises busy after a command.
  logic                      set_open_r;
  logic                      stop_pending_r;

  logic                      window_out;
  logic [DRAIN_CLOCKS_W-1:0] drain_clocks_r;

  assign drain_done = (state_r == ST_DRAIN) && (gate_wait_r == '0) && (tag_wait_r == '0) &&
                      !o_gate_cmd.valid && i_coarse_idle && i_window_clear && !i_scene_busy &&
                      !set_open_r && !stop_pending_r && !o_gate_stop && window_out &&
                      (drain_clocks_r >= DRAIN_CLOCKS_W'(DRAIN_MIN_CLOCKS));

  // ===========================================================================
  // Flywheel state
  // ===========================================================================

  always_comb begin
    state_nxt = state_r;
    elapsed_nxt = elapsed_r;
    flywheel_last_nxt = flywheel_last_r;
    late_missed_nxt = late_missed_r;
    missing_nxt = missing_r;

    if (elapsed_r != ELAPSED_MAX) begin
      elapsed_nxt = elapsed_r + 1'b1;
    end

    case (state_r)
      ST_OFF: begin
        if (enabled) begin
          state_nxt = ST_ARMED;
        end
      end

      ST_ARMED, ST_RUN: begin
        if (!i_ctrl.enable || lock_lost) begin
          state_nxt = ST_DRAIN;
        end else if (accept) begin
          state_nxt = ST_RUN;
          elapsed_nxt = ELAPSED_W'(1);
          flywheel_last_nxt = 1'b0;
          missing_nxt = '0;
        end else if (internal_fire) begin
          // The reference lies ahead of the strobe, so the count restarts
          // below zero
          state_nxt = ST_RUN;
          elapsed_nxt = ELAPSED_W'(1) - ELAPSED_W'(INTERNAL_LEAD_CLOCKS);
          flywheel_last_nxt = 1'b0;
          missing_nxt = '0;
        end else if (flywheel) begin
          elapsed_nxt = ELAPSED_W'(late_r) + 1'b1;
          flywheel_last_nxt = 1'b1;
          late_missed_nxt = late_r;
          if (missing_r != '1) begin
            missing_nxt = missing_r + 1'b1;
          end
        end
      end

      ST_DRAIN: begin
        if (drain_done) begin
          state_nxt   = ST_OFF;
          missing_nxt = '0;
        end
      end

      default: begin
        state_nxt = ST_OFF;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_OFF;
      elapsed_r <= '0;
      flywheel_last_r <= 1'b0;
      late_missed_r <= '0;
      missing_r <= '0;
    end else begin
      state_r <= state_nxt;
      elapsed_r <= elapsed_nxt;
      flywheel_last_r <= flywheel_last_nxt;
      late_missed_r <= late_missed_nxt;
      missing_r <= missing_nxt;
    end
  end

  // ===========================================================================
  // Trigger offset of the pulse issued
  // ===========================================================================

  logic signed [    ELAPSED_W-1:0] offset_raw;
  logic signed [TRIG_OFFSET_W-1:0] offset;
  pulse_info_t                     issue_info;

  assign offset_raw = elapsed_r - pri_r;

  always_comb begin
    offset = '0;
    if (accept && cw && (state_r == ST_RUN)) begin
      if (offset_raw > ELAPSED_W'(OFFSET_MAX)) begin
        offset = OFFSET_MAX;
      end else if (offset_raw < ELAPSED_W'(OFFSET_MIN)) begin
        offset = OFFSET_MIN;
      end else begin
        offset = offset_raw[TRIG_OFFSET_W-1:0];
      end
    end
  end

  always_comb begin
    issue_info = next_info_r;
    issue_info.offset = offset;
  end

  // ===========================================================================
  // Pulse numbering
  // ===========================================================================

  number_t                   advance_num;
  number_t                   prime_num;
  number_t                   request_num;
  logic        [INDEX_W-1:0] cpi_len;
  logic        [  INDEX_W:0] index_plus;
  logic                      compute_request;
  logic                      compute_fire;
  logic                      cancel;
  logic                      swap;
  pulse_info_t               compute_info;

  assign cpi_len = (next_scene.cpi_len == '0) ? INDEX_W'(1) : next_scene.cpi_len;
  assign index_plus = {1'b0, next_index_r} + 1'b1;

  always_comb begin
    advance_num.pulse = next_info_r.pulse + 1'b1;
    if (index_plus >= {1'b0, cpi_len}) begin
      advance_num.cpi = next_info_r.cpi + 1'b1;
      advance_num.cpi_first = 1'b1;
      advance_num.index = '0;
    end else begin
      advance_num.cpi = next_info_r.cpi;
      advance_num.cpi_first = 1'b0;
      advance_num.index = index_plus[INDEX_W-1:0];
    end
  end

  always_comb begin
    prime_num = '{cpi: '0, pulse: '0, cpi_first: 1'b1, index: '0};
    if (any_issued_r) begin
      prime_num.pulse = last_info_r.pulse + 1'b1;
      prime_num.cpi   = last_info_r.cpi + 1'b1;
    end
  end

  // A request waits while the scene path is busy, and a drain cancels it
  assign cancel = (state_nxt == ST_DRAIN) || (state_r == ST_DRAIN);

  always_comb begin
    request_num = compute_num_r;
    if (start) begin
      request_num = prime_num;
    end else if (strobe) begin
      request_num = advance_num;
    end
  end

  assign compute_request = start || strobe || (cmd_state_r == CMD_WAIT);
  assign compute_fire = compute_request && !i_scene_busy && !cancel;
  assign swap = compute_fire && request_num.cpi_first && i_scene_pending;

  always_comb begin
    cmd_state_nxt = cmd_state_r;
    if (cancel) begin
      cmd_state_nxt = CMD_IDLE;
    end else if (compute_fire) begin
      cmd_state_nxt = CMD_ISSUED;
    end else if (compute_request) begin
      cmd_state_nxt = CMD_WAIT;
    end else if (cmd_state_r == CMD_ISSUED) begin
      cmd_state_nxt = CMD_SENT;
    end
  end

  // The set requested at a CW strobe is computed for the next predicted clock,
  // pri + e after that of the pulse just decided
  logic signed [TRIG_OFFSET_W-1:0] request_offset;

  always_comb begin
    request_offset = compute_offset_r;
    if (start) begin
      request_offset = '0;
    end else if (strobe) begin
      request_offset = offset;
    end
  end

  always_comb begin
    compute_info.offset = request_offset;
    compute_info.cpi = request_num.cpi;
    compute_info.pulse = request_num.pulse;
    compute_info.cpi_first = request_num.cpi_first;
    compute_info.bank = swap ? !i_scene_bank : i_scene_bank;
    compute_info.scene_first = swap || activated_r || i_scene_activated;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_open_r <= 1'b0;
    end else if (compute_fire || (cmd_state_r == CMD_ISSUED)) begin
      set_open_r <= 1'b1;
    end else if (i_scene_busy) begin
      set_open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_state_r <= CMD_IDLE;
      compute_num_r <= '0;
      compute_offset_r <= '0;
      activated_r <= 1'b0;
      unissued_first_r <= 1'b0;
      next_info_r <= '0;
      next_index_r <= '0;
      last_info_r <= '0;
      any_issued_r <= 1'b0;
      o_compute_cmd <= '0;
      o_scene_swap <= 1'b0;
    end else begin
      cmd_state_r <= cmd_state_nxt;
      if (start || strobe) begin
        compute_num_r <= request_num;
        compute_offset_r <= request_offset;
      end

      // A flushed scene-first set that was never played hands its flag to the
      // prime after the drain, so the new scene still starts from its own
      // gain, clutter and noise state
      if (compute_fire) begin
        activated_r <= 1'b0;
      end else if (i_scene_activated || (drain_done && unissued_first_r)) begin
        activated_r <= 1'b1;
      end

      if (compute_fire) begin
        unissued_first_r <= compute_info.scene_first;
      end else if (strobe) begin
        unissued_first_r <= 1'b0;
      end

      if (compute_fire) begin
        next_info_r  <= compute_info;
        next_index_r <= request_num.index;
      end

      if (strobe) begin
        last_info_r  <= issue_info;
        any_issued_r <= 1'b1;
      end

      o_compute_cmd.valid <= compute_fire;
      o_compute_cmd.info <= compute_info;
      o_scene_swap <= swap;
    end
  end

  // ===========================================================================
  // Gate command
  // ===========================================================================

  // The command leaves ALIGN_CLOCKS after the reference. A trigger is decided
  // 10 clocks after its reference and a flywheel pulse late clocks after that,
  // so the countdown starts at 16 or at 16 - late. The internal source decides
  // NOTICE_LEAD_CLOCKS + 1 clocks ahead of its reference.
  logic        [GATE_WAIT_W-1:0] wait_clocks;
  logic                          gate_fire;
  pulse_info_t                   gate_info;
  /* verilator lint_off UNUSEDSIGNAL */
  scene_t                        gate_scene;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     GATE_W-1:0] arm_clocks;
  logic                          stop_fire;

  always_comb begin
    if (internal_fire) begin
      wait_clocks = GATE_WAIT_W'(INTERNAL_GATE_WAIT);
    end else if (flywheel) begin
      wait_clocks = GATE_WAIT_W'(LATE_MAX_CLOCKS) - GATE_WAIT_W'(late_r);
    end else begin
      wait_clocks = GATE_WAIT_W'(LATE_MAX_CLOCKS);
    end
  end

  always_comb begin
    gate_fire = (gate_wait_r == GATE_WAIT_W'(1));
    gate_info = gate_info_r;
    gate_wait_nxt = (gate_wait_r != '0) ? gate_wait_r - 1'b1 : '0;

    if (strobe) begin
      if (wait_clocks == '0) begin
        gate_fire = 1'b1;
        gate_info = issue_info;
      end else begin
        gate_wait_nxt = wait_clocks;
      end
    end
  end

  // A CW bank arms no gate, so its wait counts one arming clock whatever
  // arm_window holds
  assign gate_scene = i_scene[gate_info.bank];
  assign arm_clocks = (gate_scene.cw_mode || (gate_scene.arm_window == '0)) ? GATE_W'(1) :
                      gate_scene.arm_window;

  always_comb begin
    tag_wait_nxt = (tag_wait_r != '0) ? tag_wait_r - 1'b1 : '0;
    if (gate_fire || stop_fire) begin
      tag_wait_nxt = TAG_WAIT_W'(gate_scene.gate_delay) + TAG_WAIT_W'(arm_clocks) +
                     TAG_WAIT_W'(TAG_MARGIN_CLOCKS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_wait_r <= '0;
      gate_info_r <= '0;
      tag_wait_r <= '0;
      o_gate_cmd <= '0;
      o_flush <= 1'b0;
      o_idle <= 1'b1;
    end else begin
      gate_wait_r <= gate_wait_nxt;
      if (strobe) begin
        gate_info_r <= issue_info;
      end
      tag_wait_r <= tag_wait_nxt;
      o_gate_cmd.valid <= gate_fire;
      o_gate_cmd.info <= gate_info;
      o_flush <= drain_done;
      // One clock behind the flush, so the record of a drained CPI is
      // visible in the first IDLE clock
      o_idle <= (state_r == ST_OFF) && !enabled && !o_flush;
    end
  end

  // ===========================================================================
  // Stop of the CW gate
  // ===========================================================================

  // The gate of a CW run closes at the later of the last pulse's reference
  // plus its pri and the clock in which the drain starts
  logic                        last_cw_r;
  logic signed [ELAPSED_W-1:0] stop_due_r;
  logic                        drain_start;

  assign drain_start = ((state_r == ST_ARMED) || (state_r == ST_RUN)) && (state_nxt == ST_DRAIN);
  assign stop_fire = stop_pending_r && (elapsed_r >= stop_due_r) &&
                     (drain_clocks_r >= DRAIN_CLOCKS_W'(STOP_WAIT_CLOCKS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_cw_r <= 1'b0;
      stop_due_r <= '0;
      stop_pending_r <= 1'b0;
      drain_clocks_r <= '0;
      o_gate_stop <= 1'b0;
    end else begin
      if (strobe) begin
        last_cw_r  <= cw;
        stop_due_r <= pri_r + ELAPSED_W'(STOP_WAIT_CLOCKS - TRIGGER_DECIDE_CLOCKS);
      end

      if (drain_start) begin
        stop_pending_r <= (state_r == ST_RUN) && last_cw_r;
      end else if (stop_fire) begin
        stop_pending_r <= 1'b0;
      end

      if (drain_start) begin
        drain_clocks_r <= DRAIN_CLOCKS_W'(1);
      end else if (drain_clocks_r != '1) begin
        drain_clocks_r <= drain_clocks_r + 1'b1;
      end

      o_gate_stop <= stop_fire;
    end
  end

  // ===========================================================================
  // Receive window in flight
  // ===========================================================================

  // The drain ends once the last receive window has left the output, timed
  // from the release of a pulsed window into the tap bank or from the stop of
  // a CW gate. The wait does not look at the samples, because a window of
  // zeros is still in flight.
  logic                       release_r;
  logic                       release_cw;
  logic                       rotator_busy_r;
  logic                       release_bank_r;
  logic   [WINDOW_WAIT_W-1:0] window_wait_r;
  logic   [WINDOW_WAIT_W-1:0] window_wait_nxt;
  logic   [       GATE_W-1:0] release_width;
  /* verilator lint_off UNUSEDSIGNAL */
  scene_t                     release_scene;
  scene_t                     stop_scene;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      release_r <= 1'b0;
      rotator_busy_r <= 1'b0;
    end else begin
      release_r <= i_release.valid;
      rotator_busy_r <= i_rotator_busy;
    end
  end

  always_ff @(posedge i_clk) begin
    release_bank_r <= i_release.info.bank;
  end

  assign release_scene = i_scene[release_bank_r];
  assign release_cw = release_scene.cw_mode;
  assign release_width = (release_scene.gate_width == '0) ? GATE_W'(1) : release_scene.gate_width;
  assign stop_scene = i_scene[gate_info_r.bank];

  // A CW update's window lasts until the gate stop, which sets the count
  always_comb begin
    window_wait_nxt = (window_wait_r != '0) ? window_wait_r - 1'b1 : '0;
    if (o_gate_stop) begin
      window_wait_nxt = WINDOW_WAIT_W'(stop_scene.gate_delay)
          + WINDOW_WAIT_W'(stop_scene.coarse_delay) + WINDOW_WAIT_W'(STOP_WAIT_OUT_CLOCKS);
    end else if (release_r && !release_cw) begin
      window_wait_nxt = WINDOW_WAIT_W'(release_width) + WINDOW_WAIT_W'(RELEASE_WAIT_CLOCKS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_wait_r <= '0;
    end else begin
      window_wait_r <= window_wait_nxt;
    end
  end

  // The rotator reports a pulse before its window ends, and the wait on it
  // keeps the status record complete should that ever change
  assign window_out = (window_wait_r == '0) && !release_r && !rotator_busy_r;

  // ===========================================================================
  // Notice of each pulse
  // ===========================================================================

  logic signed [NOTICE_AGE_W-1:0] notice_age;

  always_comb begin
    if (internal_fire) begin
      notice_age = -NOTICE_AGE_W'(NOTICE_LEAD_CLOCKS);
    end else if (flywheel) begin
      notice_age = NOTICE_AGE_W'(late_r) + NOTICE_AGE_W'(NOTICE_DELAY_CLOCKS);
    end else begin
      notice_age = NOTICE_AGE_W'(NOTICE_DELAY_CLOCKS);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_notice <= '0;
    end else begin
      o_notice.valid <= strobe;
      o_notice.age   <= notice_age;
      o_notice.info  <= issue_info;
    end
  end

  // ===========================================================================
  // Log, report and counters
  // ===========================================================================

  log_evt_t             fault_log;
  timing_report_t       fault_report;
  logic                 glitch_in;
  logic                 glitch_out;
  logic           [3:0] glitch_width;
  pulse_info_t          glitch_info;
  log_evt_t             log_nxt;
  timing_report_t       report_nxt;
  count_evt_t           count_nxt;

  assign glitch_in = i_glitch && i_ctrl.enable && !internal &&
                     (((state_r == ST_ARMED) && ready) || (state_r == ST_RUN));

  always_comb begin
    fault_log = '0;
    fault_report = '0;
    fault_log.pulse = next_info_r.pulse;
    fault_report.info = next_info_r;

    if (early) begin
      fault_log.valid = 1'b1;
      fault_log.code = LOG_EARLY;
      fault_log.info = 32'(window_lo_r - elapsed_r);
      fault_report.early = 1'b1;
    end

    if (late) begin
      fault_log.valid = 1'b1;
      fault_log.code = LOG_LATE;
      fault_log.pulse = last_info_r.pulse;
      fault_log.info = 32'(elapsed_r - ELAPSED_W'(late_missed_r));
      fault_report.info = last_info_r;
      fault_report.late = 1'b1;
    end

    if (flywheel) begin
      fault_log.valid = 1'b1;
      fault_log.code = LOG_MISSING;
      fault_report.missing = 1'b1;
    end

    if (lock_lost) begin
      fault_log.valid = 1'b1;
      fault_log.code = LOG_LOCK_LOST;
      fault_log.pulse = last_info_r.pulse;
      fault_log.info = 32'(i_ctrl.missing_limit);
      fault_report.info = last_info_r;
      fault_report.lock_lost = 1'b1;
    end

    fault_report.valid = fault_log.valid;
  end

  // Trigger faults take the clock, and a held glitch goes out in the first
  // clock without one. Two fault clocks in a row at most, and glitches at
  // least two clocks apart, so one held entry is enough.
  always_comb begin
    glitch_out   = 1'b0;
    glitch_width = i_glitch_width;
    glitch_info  = next_info_r;
    if (!fault_log.valid) begin
      if (glitch_held_r) begin
        glitch_out   = 1'b1;
        glitch_width = glitch_width_r;
        glitch_info  = glitch_info_r;
      end else if (glitch_in) begin
        glitch_out = 1'b1;
      end
    end
  end

  always_comb begin
    log_nxt = fault_log;
    report_nxt = fault_report;
    if (glitch_out) begin
      log_nxt.valid = 1'b1;
      log_nxt.code = LOG_GLITCH;
      log_nxt.pulse = glitch_info.pulse;
      log_nxt.info = 32'(glitch_width);
      report_nxt = '0;
      report_nxt.valid = 1'b1;
      report_nxt.info = glitch_info;
      report_nxt.glitch = 1'b1;
    end
  end

  always_comb begin
    count_nxt = '0;
    count_nxt[CNT_PULSES] = strobe;
    count_nxt[CNT_TRIGGERS] = accept;
    count_nxt[CNT_GLITCHES] = glitch_in;
    count_nxt[CNT_EARLY] = early;
    count_nxt[CNT_MISSING] = flywheel;
    count_nxt[CNT_LATE] = late;
    count_nxt[CNT_LOCK_LOST] = lock_lost;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      glitch_held_r <= 1'b0;
      glitch_width_r <= '0;
      glitch_info_r <= '0;
      o_log <= '0;
      o_report <= '0;
      o_count <= '0;
    end else begin
      if (glitch_in && !(glitch_out && !glitch_held_r)) begin
        glitch_held_r  <= 1'b1;
        glitch_width_r <= i_glitch_width;
        glitch_info_r  <= next_info_r;
      end else if (glitch_out) begin
        glitch_held_r <= 1'b0;
      end
      o_log <= log_nxt;
      o_report <= report_nxt;
      o_count <= count_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int GATE_SPACING_MIN = PRI_MIN_CLOCKS - EARLY_MAX_CLOCKS;
  localparam int STROBE_SPACING_MIN = GATE_SPACING_MIN - LATE_MAX_CLOCKS;

  logic [ELAPSED_W-1:0] since_gate_r;
  logic [ELAPSED_W-1:0] since_strobe_r;
  logic                 gate_seen_r;
  logic                 strobe_seen_r;
  logic [          1:0] commands_base;
  logic [          1:0] commands_r;

  // Compute commands on the port from the clock of the last strobe on. A
  // command that leaves in the strobe clock counts against the new pulse,
  // because its set cannot be ready for the pulse just decided.
  assign commands_base = (strobe || o_flush) ? 2'd0 : commands_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commands_r <= '0;
    end else if (commands_base != 2'd3) begin
      commands_r <= commands_base + 2'(o_compute_cmd.valid);
    end else begin
      commands_r <= commands_base;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_flush) begin
      since_gate_r <= '0;
      since_strobe_r <= '0;
      gate_seen_r <= 1'b0;
      strobe_seen_r <= 1'b0;
    end else begin
      since_gate_r <= o_gate_cmd.valid ? ELAPSED_W'(1) :
                      (since_gate_r != '1) ? since_gate_r + 1'b1 : since_gate_r;
      since_strobe_r <= strobe ? ELAPSED_W'(1) :
                        (since_strobe_r != '1) ? since_strobe_r + 1'b1 : since_strobe_r;
      gate_seen_r <= gate_seen_r || o_gate_cmd.valid;
      strobe_seen_r <= strobe_seen_r || strobe;
    end
  end

  // Set of the last command outstanding until busy, seen high after it, is low
  logic set_out_r;
  logic busy_seen_r;
  logic set_outstanding;

  assign set_outstanding = o_compute_cmd.valid || (set_out_r && !(busy_seen_r && !i_scene_busy));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_out_r   <= 1'b0;
      busy_seen_r <= 1'b0;
    end else if (o_compute_cmd.valid) begin
      set_out_r   <= 1'b1;
      busy_seen_r <= 1'b0;
    end else begin
      set_out_r   <= set_outstanding;
      busy_seen_r <= busy_seen_r || i_scene_busy;
    end
  end

  a_compute_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_compute_cmd.valid |-> !i_scene_busy);

  a_gate_spacing :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_gate_cmd.valid && gate_seen_r) |-> (since_gate_r >= ELAPSED_W'(GATE_SPACING_MIN))
  );

  a_strobe_spacing :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (strobe && strobe_seen_r) |-> (since_strobe_r >= ELAPSED_W'(STROBE_SPACING_MIN))
  );

  a_strobe_computed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe |-> set_sent);

  a_one_command_per_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commands_r <= 2'd1);

  a_flush_alone :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_flush |-> !o_gate_cmd.valid && !o_compute_cmd.valid
  );

  // The coarse delay is idle at the end of a drain, so no window follows it
  a_no_release_at_drain_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_done |-> !i_release.valid);

  a_stop_starts_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_stop |=> window_wait_r != '0);

  a_no_flush_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> !set_outstanding);

  a_swap_cpi_first :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_scene_swap |-> o_compute_cmd.valid && o_compute_cmd.info.cpi_first
  );

  // Notices since the last gate command, the current clock included
  logic [1:0] notices_r;
  logic [1:0] notices_base;

  assign notices_base = (notices_r != 2'd3) ? notices_r + 2'(o_notice.valid) : notices_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || o_flush) begin
      notices_r <= '0;
    end else if (o_gate_cmd.valid) begin
      notices_r <= '0;
    end else begin
      notices_r <= notices_base;
    end
  end

  a_notice_per_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_cmd.valid |-> notices_base == 2'd1);

  a_notice_no_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flush |-> notices_r == 2'd0);

  a_stop_alone :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_gate_stop |-> !o_gate_cmd.valid && !o_compute_cmd.valid && !o_flush
  );

  a_stop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_gate_stop |=> !o_gate_stop);

  a_stop_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_fire |-> state_r == ST_DRAIN);

  a_stop_unarmed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    stop_fire |-> gate_scene.cw_mode && (arm_clocks == GATE_W'(1))
  );

  a_compute_offset_zero :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_compute_cmd.valid && !i_scene[o_compute_cmd.info.bank].cw_mode
    |-> o_compute_cmd.info.offset == '0
  );

  a_pulsed_offset_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe && !cw |-> offset == '0);

  a_glitch_not_lost :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (glitch_in && glitch_held_r) |-> glitch_out
  );
`endif

endmodule
