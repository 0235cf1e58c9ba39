// =============================================================================
// prt_taps.sv : tap bank with window memory and adder tree
// =============================================================================

module prt_taps
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD  = BUILD_W,
    parameter int     COPIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Coarse delay output
    input group_t  i_data,
    input marker_t i_marker,
    input logic    i_flush,

    // Scene fields of each bank
    input logic [1:0][  GATE_W-1:0] i_gate_width,
    input logic [1:0][  GATE_W-1:0] i_gate_delay,
    input logic [1:0][COARSE_W-1:0] i_coarse_delay,
    input logic [1:0][   PRI_W-1:0] i_pri,
    input logic [1:0][ EARLY_W-1:0] i_early,
    input logic [1:0]               i_cw_mode,
    input logic [1:0]               i_update_internal,

    // Notice of an update, and the stop of a CW run's gate
    input notice_t i_notice,
    input logic    i_gate_stop,

    // Set queue
    input  logic                          i_setq_valid,
    input  set_header_t                   i_setq_header,
    output logic                          o_setq_rd_en,
    output logic        [TAP_INDEX_W-1:0] o_setq_rd_slot,
    input  slot_t                         i_setq_rd_data,
    output logic                          o_setq_pop,

    // Tree output
    output tree_group_t o_tree,
    output marker_t     o_marker,

    // Status
    output logic            o_shadow_valid,
    output logic            o_window_clear,
    output log_evt_t        o_log,
    output count_evt_t      o_count,
    output rotator_report_t o_rotator_report,
    output logic            o_rotator_busy
);

  localparam int CHANNELS = channels(BUILD);

  // ===========================================================================
  // Group counter and frame phase
  // ===========================================================================

  logic [GROUP_INDEX_W-1:0] group_r;
  logic [GROUP_INDEX_W-1:0] read_group_r;
  logic [FRAME_PHASE_W-1:0] phase_r;
  logic [  WORD_SLOT_W-1:0] word_slot;

  assign word_slot = group_r[WORD_SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      read_group_r <= GROUP_INDEX_W'(-READ_STAGE);
      phase_r <= FRAME_PHASE_W'(-WRITE_STAGE);
    end else begin
      group_r <= group_r + 1'b1;
      read_group_r <= group_r - GROUP_INDEX_W'(READ_STAGE - 1);
      phase_r <= phase_r + 1'b1;
    end
  end

  // ===========================================================================
  // Word assembly
  // ===========================================================================

  group_t [ WORD_GROUPS-2:0] assembly_r;
  word_t                     word_r;
  logic   [WORD_INDEX_W-1:0] word_index_r;
  logic   [ BANK_ADDR_W-1:0] word_addr_r;
  logic                      word_new_r;

  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < WORD_GROUPS - 1; slot++) begin
      if (word_slot == WORD_SLOT_W'(slot)) begin
        assembly_r[slot] <= i_data;
      end
    end
    if (word_slot == WORD_SLOT_W'(WORD_GROUPS - 1)) begin
      word_r <= {i_data, assembly_r};
    end
  end

  // Even and odd word of a pair share one bank address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_index_r <= '0;
      word_addr_r  <= BANK_ADDR_W'(BANK_WORDS - 1);
      word_new_r   <= 1'b0;
    end else begin
      word_new_r <= (word_slot == WORD_SLOT_W'(WORD_GROUPS - 1));
      if (word_slot == WORD_SLOT_W'(WORD_GROUPS - 1)) begin
        word_index_r <= group_r[GROUP_INDEX_W-1:WORD_SLOT_W];
        if (!group_r[WORD_SLOT_W]) begin
          word_addr_r <= (word_addr_r == BANK_ADDR_W'(BANK_WORDS - 1)) ? '0 : word_addr_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Marker pipeline
  // ===========================================================================

  marker_t [MARKER_STAGES:1] marker_q;
  logic                      restart;
  logic                      match;

  // The presence flag joins in the clock after the marker decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_q <= '0;
    end else begin
      marker_q[1] <= i_marker;
      marker_q[1].set_present <= 1'b0;
      for (int stage = 2; stage <= MARKER_STAGES; stage++) begin
        marker_q[stage] <= marker_q[stage-1];
      end
      marker_q[RESTART_STAGE+1].set_present <= match;
    end
  end

  assign o_marker = marker_q[MARKER_STAGES];

  // ===========================================================================
  // Notice queue
  // ===========================================================================

  typedef struct packed {
    logic [LEAD_TIME_W-1:0] lead_time;
    pulse_info_t            info;
  } notice_entry_t;

  localparam int NOTICE_W = $bits(notice_entry_t);

  logic          [           LEAD_TIME_W-1:0] time_r;
  logic                                       notice_cw;
  notice_entry_t                              notice_entry;
  logic                                       queue_ready;
  logic                                       queue_valid;
  notice_entry_t                              queue_head;
  logic                                       lead_due;
  logic                                       lead_soon;
  logic          [           LEAD_TIME_W-1:0] notice_ahead;
  logic          [$clog2(NOTICE_DEPTH+1)-1:0] notice_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_r <= '0;
    end else begin
      time_r <= time_r + 1'b1;
    end
  end

  // The lead starts NOTICE_SETUP_CLOCKS or more after the notice, and the
  // queue keeps the clock before it, when the head is compared
  assign notice_cw = i_notice.valid && i_cw_mode[i_notice.info.bank];

  always_comb begin
    notice_ahead = LEAD_TIME_W'(NOTICE_SETUP_CLOCKS - 1)
        + LEAD_TIME_W'(i_gate_delay[i_notice.info.bank])
        + LEAD_TIME_W'(i_coarse_delay[i_notice.info.bank])
        - LEAD_TIME_W'(i_notice.age);
    notice_entry.info = i_notice.info;
    notice_entry.lead_time = time_r + notice_ahead;
  end

  prt_fifo #(
      .WIDTH(NOTICE_W),
      .DEPTH(NOTICE_DEPTH)
  ) u_notice_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (1'b0),
      .i_push_valid(notice_cw),
      .o_push_ready(queue_ready),
      .i_push_data (notice_entry),
      .o_pop_valid (queue_valid),
      .i_pop_ready (lead_due),
      .o_pop_data  (queue_head),
      .o_count     (notice_count)
  );

  assign lead_due = queue_valid && (queue_head.lead_time == time_r);

  // A lead start in one of the next two clocks, from the queue head or from
  // a notice in this clock, which comes no later than that
  assign lead_soon = lead_due
      || (queue_valid && (queue_head.lead_time == time_r + 1'b1))
      || (notice_cw && (notice_ahead == LEAD_TIME_W'(NOTICE_SETUP_CLOCKS - 1)));

  // ===========================================================================
  // Gate close of a CW run
  // ===========================================================================

  // The stop command comes ALIGN_CLOCKS after its reference clock, and the
  // group of the gate close enters gate_delay + D + LAT_INGRESS + LAT_COARSE
  // clocks after that reference, with the fields of the last update's bank.
  // Only the rotators read the close, to end the counted segments of a CW set.
  localparam int CLOSE_AFTER_STOP = LAT_INGRESS + LAT_COARSE - ALIGN_CLOCKS - 1;

  logic [LEAD_TIME_W-1:0] close_lead_r;
  logic [LEAD_TIME_W-1:0] close_time_r;
  logic                   close_pending_r;
  logic                   close_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_lead_r <= '0;
      close_time_r <= '0;
      close_pending_r <= 1'b0;
      close_r <= 1'b0;
    end else begin
      if (notice_cw) begin
        close_lead_r <= LEAD_TIME_W'(CLOSE_AFTER_STOP)
            + LEAD_TIME_W'(i_gate_delay[i_notice.info.bank])
            + LEAD_TIME_W'(i_coarse_delay[i_notice.info.bank]);
      end
      if (i_gate_stop) begin
        close_time_r <= time_r + close_lead_r;
        close_pending_r <= 1'b1;
      end else if (close_pending_r && (close_time_r == time_r)) begin
        close_pending_r <= 1'b0;
      end
      close_r <= close_pending_r && (close_time_r == time_r);
    end
  end

  // ===========================================================================
  // Lead control
  // ===========================================================================

  logic                            lead_r;
  logic                            lead_active_r;
  logic        [ LEAD_COUNT_W-1:0] lead_count_r;
  logic        [      PULSE_W-1:0] lead_pulse_r;
  logic signed [TRIG_OFFSET_W-1:0] lead_offset_r;
  logic                            main_switch;
  logic                            swap;
  logic                            cw_marker;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r <= 1'b0;
      lead_active_r <= 1'b0;
      lead_count_r <= '0;
      lead_pulse_r <= '0;
      lead_offset_r <= '0;
    end else begin
      lead_r <= lead_due;
      if (lead_due) begin
        lead_active_r <= 1'b1;
        lead_count_r  <= '0;
        lead_pulse_r  <= queue_head.info.pulse;
        lead_offset_r <= queue_head.info.offset;
      end else if (lead_active_r) begin
        lead_count_r <= lead_count_r + 1'b1;
        if (lead_count_r == LEAD_COUNT_W'(LEAD_SWAP)) begin
          lead_active_r <= 1'b0;
        end
      end
    end
  end

  // Group of a marker due LEAD_TO_MARKER clocks from now, registered ahead
  // so that the taps form their first word from a flop
  logic [GROUP_INDEX_W-1:0] switch_group_r;

  logic [GROUP_INDEX_W-1:0] late_switch_group_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      switch_group_r <= GROUP_INDEX_W'(LEAD_TO_MARKER);
      late_switch_group_r <= GROUP_INDEX_W'(LEAD_TO_MARKER - 1);
    end else begin
      switch_group_r <= group_r + GROUP_INDEX_W'(LEAD_TO_MARKER + 1);
      late_switch_group_r <= switch_group_r;
    end
  end

  assign main_switch = lead_active_r && (lead_count_r == LEAD_COUNT_W'(LEAD_MAIN_SWITCH));
  assign swap = lead_active_r && (lead_count_r == LEAD_COUNT_W'(LEAD_SWAP));
  assign cw_marker = i_marker.valid && lead_active_r
      && (lead_count_r == LEAD_COUNT_W'(LEAD_TO_MARKER));

  // CW flags beside the marker pipeline, and the pending hold over the
  // clocks in which the new set's first segment of each tap is written
  localparam int PENDING_STAGE = SWITCH_STAGE - LANE_TAPS + 1;

  logic [SWITCH_STAGE:1] cw_q;
  logic                  cw_hold_r;
  logic                  cw_read_r;
  logic                  restart_pulsed;
  logic                  pulsed_marker;
  logic                  unmasked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_q <= '0;
      cw_hold_r <= 1'b0;
      cw_read_r <= 1'b0;
    end else begin
      cw_q <= {cw_q[SWITCH_STAGE-1:1], cw_marker};
      if (cw_q[PENDING_STAGE-1]) begin
        cw_hold_r <= 1'b1;
      end else if (cw_q[SWITCH_STAGE]) begin
        cw_hold_r <= 1'b0;
      end
      if (swap) begin
        cw_read_r <= 1'b1;
      end else if (pulsed_marker) begin
        cw_read_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Read point state
  // ===========================================================================

  // Masked from the restart until the marker's group reaches the read point
  logic                    pending_r;
  logic                    read_mask;
  logic [       AGE_W-1:0] age_r;
  logic [WORD_INDEX_W-1:0] first_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b1;
      age_r <= '1;
      first_word_r <= '0;
    end else begin
      if (i_marker.valid) begin
        first_word_r <= group_r[GROUP_INDEX_W-1:WORD_SLOT_W];
      end
      if (restart_pulsed) begin
        pending_r <= 1'b1;
      end else if (marker_q[READ_STAGE-1].valid) begin
        pending_r <= 1'b0;
      end
      if (marker_q[READ_STAGE-1].valid) begin
        age_r <= '0;
      end else if (age_r != '1) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // The groups read in the marker and restart clocks are masked as well,
  // which keeps the zero run before each marker at 14 groups with the read
  // point at stage 14
  // A pulsed marker after a CW run masks from its own clock, like any other
  assign pulsed_marker = i_marker.valid && !cw_marker;
  assign read_mask = pending_r || restart_pulsed || pulsed_marker;
  assign unmasked = cw_read_r && !pulsed_marker;

  // ===========================================================================
  // Shadow set
  // ===========================================================================

  logic       [TAPS-1:0]                  slot_valid;
  logic       [TAPS-1:0][TAP_DELAY_W-1:0] slot_delay;
  coef_t      [TAPS-1:0][   CHANNELS-1:0] slot_w0;
  coef_t      [TAPS-1:0][   CHANNELS-1:0] slot_w1;
  logic       [TAPS-1:0][     BETA_W-1:0] slot_beta;
  logic       [TAPS-1:0][    CROSS_W-1:0] slot_crossing;
  logic       [TAPS-1:0][    ALPHA_W-1:0] slot_alpha;
  logic       [TAPS-1:0][  MEMBERS_W-1:0] slot_members;
  moment_t    [TAPS-1:0][   CHANNELS-1:0] slot_c;
  moment_t    [TAPS-1:0][   CHANNELS-1:0] slot_b0;
  moment_t    [TAPS-1:0][   CHANNELS-1:0] slot_b1;
  count_evt_t                             shadow_count;
  logic                                   lead_found;

  prt_tap_shadow #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_shadow (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_marker       (i_marker),
      .i_switch       (marker_q[RELEASE_STAGE].valid),
      .i_flush        (i_flush),
      .i_lead         (lead_r),
      .i_lead_pulse   (lead_pulse_r),
      .i_cw_marker    (cw_marker),
      .o_lead_found   (lead_found),
      .i_setq_valid   (i_setq_valid),
      .i_setq_header  (i_setq_header),
      .o_setq_rd_en   (o_setq_rd_en),
      .o_setq_rd_slot (o_setq_rd_slot),
      .i_setq_rd_data (i_setq_rd_data),
      .o_setq_pop     (o_setq_pop),
      .o_slot_valid   (slot_valid),
      .o_slot_delay   (slot_delay),
      .o_slot_w0      (slot_w0),
      .o_slot_w1      (slot_w1),
      .o_slot_beta    (slot_beta),
      .o_slot_crossing(slot_crossing),
      .o_slot_alpha   (slot_alpha),
      .o_slot_members (slot_members),
      .o_slot_c       (slot_c),
      .o_slot_b0      (slot_b0),
      .o_slot_b1      (slot_b1),
      .o_restart      (restart),
      .o_match        (match),
      .o_shadow_valid (o_shadow_valid),
      .o_log          (o_log),
      .o_count        (shadow_count)
  );

  assign restart_pulsed = restart && !cw_q[RESTART_STAGE];

  // A CW update plays for its whole interval, so the rotator takes the PRI
  // where a pulse takes its gate width
  logic [GATE_W-1:0] played_length;

  assign played_length = cw_q[RESTART_STAGE] ? GATE_W'(i_pri[marker_q[RESTART_STAGE].info.bank])
      : i_gate_width[marker_q[RESTART_STAGE].info.bank];

  // Early window of the skip rule, which a CW update of the internal source
  // does not have
  logic [EARLY_W-1:0] skip_early;

  assign skip_early = (cw_q[RESTART_STAGE] && !i_update_internal[marker_q[RESTART_STAGE].info.bank])
      ? i_early[marker_q[RESTART_STAGE].info.bank] : '0;

  // Slots as the rotators read them, with the range check of the shadow
  slot_t [TAPS-1:0] slot;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      slot[tap] = '0;
      slot[tap].valid = slot_valid[tap];
      slot[tap].delay = slot_delay[tap];
      slot[tap].beta_ref = slot_beta[tap];
      slot[tap].crossing = slot_crossing[tap];
      slot[tap].alpha = slot_alpha[tap];
      slot[tap].members = slot_members[tap];
      for (int ch = 0; ch < CHANNELS; ch++) begin
        slot[tap].w0[ch] = slot_w0[tap][ch];
        slot[tap].w1[ch] = slot_w1[tap][ch];
        slot[tap].c[ch]  = slot_c[tap][ch];
        slot[tap].b0[ch] = slot_b0[tap][ch];
        slot[tap].b1[ch] = slot_b1[tap][ch];
      end
    end
  end

  // ===========================================================================
  // Spare slot schedule
  // ===========================================================================

  // The count gives the frame phase and number of the access two clocks
  // ahead, so the owner is registered for the clock its address is formed
  localparam int EVEN_SPARE_FIRST = WORD_GROUPS + 1;
  localparam int ODD_SPARE_FIRST = 1;

  logic         [SPARE_PHASE_W-1:0] spare_count_r;
  logic         [FRAME_PHASE_W-1:0] spare_phase;
  logic         [   COPY_TAP_W-1:0] spare_frame;
  spare_owner_t                     spare_owner_nxt;
  spare_owner_t                     spare_owner_r;

  assign spare_phase = spare_count_r[FRAME_PHASE_W-1:0];
  assign spare_frame = spare_count_r[SPARE_PHASE_W-1:FRAME_PHASE_W];

  always_comb begin
    spare_owner_nxt = '0;
    if (spare_phase >= FRAME_PHASE_W'(EVEN_SPARE_FIRST)) begin
      spare_owner_nxt.valid = 1'b1;
      spare_owner_nxt.bank = 1'b0;
      spare_owner_nxt.tap = COPY_TAP_W'(spare_phase - FRAME_PHASE_W'(EVEN_SPARE_FIRST))
          - spare_frame;
    end else if (spare_phase >= FRAME_PHASE_W'(ODD_SPARE_FIRST)
                 && spare_phase < FRAME_PHASE_W'(WORD_GROUPS)) begin
      spare_owner_nxt.valid = 1'b1;
      spare_owner_nxt.bank = 1'b1;
      spare_owner_nxt.tap = COPY_TAP_W'(spare_phase - FRAME_PHASE_W'(ODD_SPARE_FIRST))
          - spare_frame;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_count_r <= SPARE_PHASE_W'(2 - WRITE_STAGE);
      spare_owner_r <= '0;
    end else begin
      spare_count_r <= spare_count_r + 1'b1;
      spare_owner_r <= spare_owner_nxt;
    end
  end

  // ===========================================================================
  // Window copies and taps
  // ===========================================================================

  // Taps of index BUILT_TAPS and above are not built, and their shadow
  // slots are loaded but never read
  localparam int BUILT_TAPS = COPIES * COPY_TAPS;

  logic            [  BUILT_TAPS-1:0]                   write;
  logic            [  BUILT_TAPS-1:0]                   write_pending;
  logic            [      COPIES-1:0]                   copy_step_valid;
  logic            [  BUILT_TAPS-1:0]                   step;
  logic            [  BUILT_TAPS-1:0]                   step_off;
  logic            [  BUILT_TAPS-1:0][ TAP_DELAY_W-1:0] step_delay;
  coef_t           [  BUILT_TAPS-1:0][    CHANNELS-1:0] rotated_w0;
  coef_t           [  BUILT_TAPS-1:0][    CHANNELS-1:0] rotated_w1;
  rotator_report_t [      COPIES-1:0]                   copy_report;
  logic            [      COPIES-1:0]                   copy_busy;
  logic            [  BUILT_TAPS-1:0][       LAG_W-1:0] lag;
  logic            [  BUILT_TAPS-1:0]                   broadcast;
  logic            [  BUILT_TAPS-1:0]                   main_buffer;
  logic            [  BUILT_TAPS-1:0]                   spare_request;
  logic            [  BUILT_TAPS-1:0][WORD_INDEX_W-1:0] spare_word;
  lanes_t          [  BUILT_TAPS-1:0]                   x0;
  lanes_t          [  BUILT_TAPS-1:0]                   x1;
  tap_lanes_t      [  BUILT_TAPS-1:0]                   tap_sum;

  // ===========================================================================
  // Step control
  // ===========================================================================

  // The rotators decide an instant STEP_DECISION_CLOCKS before its group.
  // From the lead start the count runs like a CW lead, and every strobe of
  // a tap is registered from the count and the tap's own flags.
  logic                                                 step_decision;
  logic                                                 step_active_r;
  logic            [LEAD_COUNT_W-1:0]                   step_count_r;
  logic            [  BUILT_TAPS-1:0]                   step_taps_r;
  logic            [  BUILT_TAPS-1:0]                   off_taps_r;
  logic            [  BUILT_TAPS-1:0][ TAP_DELAY_W-1:0] step_delay_r;
  logic            [  BUILT_TAPS-1:0]                   tap_lead_r;
  logic            [  BUILT_TAPS-1:0]                   tap_main_switch_r;
  logic            [  BUILT_TAPS-1:0]                   tap_swap_r;
  logic            [  BUILT_TAPS-1:0]                   tap_turn_off_r;
  logic            [  BUILT_TAPS-1:0]                   pending_switch_r;
  logic                                                 cw_coef_switch;
  logic                                                 step_begun;
  logic                                                 step_dropped;
  logic                                                 step_held;
  logic            [  BUILT_TAPS-1:0]                   live_taps;
  logic            [  BUILT_TAPS-1:0]                   off_now;
  logic            [  BUILT_TAPS-1:0]                   late_lead_r;

  assign step_decision = (copy_step_valid != '0);

  // A CW lead start meets a step at a swap of scene banks. The count is
  // then n0' - n_i: at 0 the step is dropped, up to STEP_HOLD_LAST every tap
  // keeps its delay, valid bit and buffers, and later the step is made.
  assign step_begun = (step_count_r != '0);
  assign step_dropped = lead_r && !step_begun;
  assign step_held = lead_r && step_begun && (step_count_r <= LEAD_COUNT_W'(STEP_HOLD_LAST));
  assign live_taps = (step_dropped || step_held) ? '0 : step_taps_r;
  assign off_now = step_held ? '0 : off_taps_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_active_r <= 1'b0;
      step_count_r <= '0;
      step_taps_r <= '0;
      off_taps_r <= '0;
    end else begin
      if (step_decision) begin
        step_active_r <= 1'b1;
        step_count_r  <= '0;
        step_taps_r   <= step;
        off_taps_r    <= step_off;
      end else if (step_active_r) begin
        step_count_r <= step_count_r + 1'b1;
        if (step_count_r == LEAD_COUNT_W'(STEP_COEF_SWITCH) || step_dropped || step_held) begin
          step_active_r <= 1'b0;
          step_taps_r   <= '0;
          off_taps_r    <= '0;
        end
      end
    end
  end

  // A tap that exchanges in the clock of a CW lead start starts its CW lead
  // one clock later, on the buffer that the exchange leaves idle, with the
  // set decision of the lead start
  logic late_found_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_lead_r  <= '0;
      late_found_r <= 1'b0;
    end else begin
      late_lead_r <= lead_r ? tap_swap_r : '0;
      if (lead_r) begin
        late_found_r <= lead_found;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_decision) begin
      step_delay_r <= step_delay;
    end
  end

  // The CW coefficient switch is registered per tap with the step's, so the
  // MAC selects its pending value from a flop of its own
  assign cw_coef_switch = marker_q[SWITCH_STAGE-1].valid && cw_q[SWITCH_STAGE-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_lead_r <= '0;
      tap_main_switch_r <= '0;
      tap_swap_r <= '0;
      tap_turn_off_r <= '0;
      pending_switch_r <= '0;
    end else begin
      for (int tap = 0; tap < BUILT_TAPS; tap++) begin
        tap_lead_r[tap] <= step_decision && step[tap];
        tap_main_switch_r[tap] <= step_active_r && live_taps[tap]
            && (step_count_r == LEAD_COUNT_W'(STEP_MAIN_SWITCH - 1));
        tap_swap_r[tap] <= step_active_r && live_taps[tap]
            && (step_count_r == LEAD_COUNT_W'(LEAD_SWAP - 1));
        tap_turn_off_r[tap] <= step_active_r && off_now[tap]
            && (step_count_r == LEAD_COUNT_W'(STEP_COEF_SWITCH - 1));
        pending_switch_r[tap] <= cw_coef_switch || (step_active_r && live_taps[tap]
            && (step_count_r == LEAD_COUNT_W'(STEP_COEF_SWITCH - 1)));
      end
    end
  end

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    word_t                    bcast_word;
    logic  [WORD_INDEX_W-1:0] bcast_index;
    logic                     bcast_new;
    word_t                    read_word;
    logic  [WORD_INDEX_W-1:0] read_index;
    logic  [  COPY_TAP_W-1:0] read_tap;
    logic                     read_buffer;
    logic                     read_valid;
    word_t                    spare_read_word;
    logic  [WORD_INDEX_W-1:0] spare_read_index;
    logic  [  COPY_TAP_W-1:0] spare_read_tap;
    logic                     spare_read_valid;

    prt_window u_window (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_word       (word_r),
        .i_word_index (word_index_r),
        .i_word_addr  (word_addr_r),
        .i_word_new   (word_new_r),
        .i_phase      (phase_r),
        .i_lag        (lag[copy*COPY_TAPS+:COPY_TAPS]),
        .i_broadcast  (broadcast[copy*COPY_TAPS+:COPY_TAPS]),
        .i_main_buffer(main_buffer[copy*COPY_TAPS+:COPY_TAPS]),
        .i_spare_owner(spare_owner_r),
        .i_spare_valid(spare_request[copy*COPY_TAPS+:COPY_TAPS]),
        .i_spare_word (spare_word[copy*COPY_TAPS+:COPY_TAPS]),
        .o_bcast_word (bcast_word),
        .o_bcast_index(bcast_index),
        .o_bcast_new  (bcast_new),
        .o_read_word  (read_word),
        .o_read_index (read_index),
        .o_read_tap   (read_tap),
        .o_read_buffer(read_buffer),
        .o_read_valid (read_valid),
        .o_spare_word (spare_read_word),
        .o_spare_index(spare_read_index),
        .o_spare_tap  (spare_read_tap),
        .o_spare_valid(spare_read_valid)
    );

    // The per-clock count is read only by the rotator's own testbench
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ROT_SAT_W-1:0] copy_saturations;
    /* verilator lint_on UNUSEDSIGNAL */

    prt_tap_rotator #(
        .BUILD   (BUILD),
        .CHANNELS(CHANNELS)
    ) u_rotator (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_load         (restart),
        .i_cw           (cw_q[RESTART_STAGE]),
        .i_offset       (lead_offset_r),
        .i_found        (match),
        .i_cpi          (marker_q[RESTART_STAGE].info.cpi),
        .i_gate_width   (played_length),
        .i_early        (skip_early),
        .i_slot         (slot[copy*COPY_TAPS+:COPY_TAPS]),
        .i_close        (close_r),
        .i_cancel       (lead_r),
        .i_cancel_soon  (lead_due),
        .o_write        (write[copy*COPY_TAPS+:COPY_TAPS]),
        .o_write_pending(write_pending[copy*COPY_TAPS+:COPY_TAPS]),
        .o_w0           (rotated_w0[copy*COPY_TAPS+:COPY_TAPS]),
        .o_w1           (rotated_w1[copy*COPY_TAPS+:COPY_TAPS]),
        .o_saturations  (copy_saturations),
        .o_report       (copy_report[copy]),
        .o_busy         (copy_busy[copy]),
        .o_step_valid   (copy_step_valid[copy]),
        .o_step         (step[copy*COPY_TAPS+:COPY_TAPS]),
        .o_step_off     (step_off[copy*COPY_TAPS+:COPY_TAPS]),
        .o_step_delay   (step_delay[copy*COPY_TAPS+:COPY_TAPS])
    );

    for (genvar copy_tap = 0; copy_tap < COPY_TAPS; copy_tap++) begin : g_tap
      localparam int TAP = copy * COPY_TAPS + copy_tap;

      // A step lead takes the rotator's new delay, which is always in range.
      // A CW lead in the same clock wins and drops the step strobes of that
      // clock, except an exchange, which delays the tap's CW lead instead. A
      // step main switch is not made when a lead start is due within two
      // clocks, because that lead will hold the step.
      logic                     step_lead;
      logic                     cw_lead;
      logic                     tap_delay_valid;
      logic [  TAP_DELAY_W-1:0] tap_delay;
      logic [GROUP_INDEX_W-1:0] tap_switch_group;

      assign step_lead = tap_lead_r[TAP] && !lead_r;
      assign cw_lead = (lead_r && !tap_swap_r[TAP]) || late_lead_r[TAP];
      assign tap_delay_valid = step_lead || (late_lead_r[TAP] ? late_found_r && slot_valid[TAP]
          : ((lead_r ? lead_found : match) && slot_valid[TAP]));
      assign tap_delay = step_lead ? step_delay_r[TAP] : slot_delay[TAP];
      assign tap_switch_group = late_lead_r[TAP] ? late_switch_group_r : switch_group_r;

      prt_tap_prefetch #(
          .BUILD   (BUILD),
          .COPY_TAP(copy_tap)
      ) u_prefetch (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_restart      (restart_pulsed),
          .i_delay_valid  (tap_delay_valid),
          .i_delay        (tap_delay),
          .i_first_word   (first_word_r),
          .i_lead         (cw_lead || step_lead),
          .i_switch_group (tap_switch_group),
          .i_main_switch  (main_switch || (tap_main_switch_r[TAP] && !lead_soon && !lead_r)),
          .i_swap         (swap || tap_swap_r[TAP]),
          .i_unmasked     (unmasked),
          .i_bcast_word   (bcast_word),
          .i_bcast_index  (bcast_index),
          .i_bcast_new    (bcast_new),
          .i_read_word    (read_word),
          .i_read_index   (read_index),
          .i_read_tap     (read_tap),
          .i_read_buffer  (read_buffer),
          .i_read_valid   (read_valid),
          .i_spare_word   (spare_read_word),
          .i_spare_index  (spare_read_index),
          .i_spare_tap    (spare_read_tap),
          .i_spare_valid  (spare_read_valid),
          .o_lag          (lag[TAP]),
          .o_broadcast    (broadcast[TAP]),
          .o_main_buffer  (main_buffer[TAP]),
          .o_spare_request(spare_request[TAP]),
          .o_spare_word   (spare_word[TAP]),
          .i_read_group   (read_group_r),
          .i_age          (age_r),
          .i_pending      (read_mask),
          .o_x0           (x0[TAP]),
          .o_x1           (x1[TAP])
      );

      prt_tap_mac #(
          .BUILD   (BUILD),
          .CHANNELS(CHANNELS)
      ) u_mac (
          .i_clk           (i_clk),
          .i_rst_n         (i_rst_n),
          .i_switch        (marker_q[SWITCH_STAGE].valid),
          .i_use           (marker_q[SWITCH_STAGE].set_present),
          .i_valid         (slot_valid[TAP]),
          .i_write         (write[TAP]),
          .i_w0            (rotated_w0[TAP]),
          .i_w1            (rotated_w1[TAP]),
          .i_hold          (cw_hold_r),
          .i_write_pending (write_pending[TAP]),
          .i_pending_switch(pending_switch_r[TAP]),
          .i_turn_off      (tap_turn_off_r[TAP]),
          .i_x0            (x0[TAP]),
          .i_x1            (x1[TAP]),
          .o_sum           (tap_sum[TAP])
      );
    end
  end

  // ===========================================================================
  // Adder tree
  // ===========================================================================

  // The MAC and tree registers are not reset, so the output is held at zero
  // until a group that entered after reset can have reached it. The tree
  // loads its output register from the next value of the primed flag, which
  // keeps the gate off the output path.
  localparam int PRIME_W = $clog2(LAT_TAPS + 1);

  logic [PRIME_W-1:0] prime_count_r;
  logic               primed_r;
  logic               primed_nxt;

  always_comb begin
    primed_nxt = primed_r || (prime_count_r == PRIME_W'(LAT_TAPS - 2));
    if (!i_rst_n) begin
      primed_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prime_count_r <= '0;
      primed_r <= 1'b0;
    end else if (!primed_r) begin
      prime_count_r <= prime_count_r + 1'b1;
      primed_r <= primed_nxt;
    end
  end

  prt_tap_tree #(
      .INPUTS(BUILT_TAPS)
  ) u_tree (
      .i_clk   (i_clk),
      .i_enable(primed_nxt),
      .i_taps  (tap_sum),
      .o_tree  (o_tree)
  );

  if (BUILT_TAPS < TAPS) begin : g_absent
    logic unused_slots;
    assign unused_slots = ^{slot[TAPS-1:BUILT_TAPS]};
  end

  // ===========================================================================
  // Rotated saturations
  // ===========================================================================

  // The copies report in the same clock, and their saturating counts add
  // up to the saturating counts of the whole bank
  logic            [REPORT_SAT_W:0] report_sum;
  logic            [   MEMBERS_W:0] dropped_sum;
  rotator_report_t                  report_r;
  logic                             coef_sat_r;
  logic                             dropped_r;

  always_comb begin
    report_sum  = '0;
    dropped_sum = '0;
    for (int copy = 0; copy < COPIES; copy++) begin
      report_sum = report_sum + (REPORT_SAT_W + 1)'(copy_report[copy].saturations);
      if (report_sum[REPORT_SAT_W]) begin
        report_sum = {1'b0, {REPORT_SAT_W{1'b1}}};
      end
      dropped_sum = dropped_sum + (MEMBERS_W + 1)'(copy_report[copy].dropped);
      if (dropped_sum[MEMBERS_W]) begin
        dropped_sum = (MEMBERS_W + 1)'(DROPPED_MAX);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r   <= '0;
      coef_sat_r <= 1'b0;
      dropped_r  <= 1'b0;
    end else begin
      report_r.valid <= copy_report[0].valid;
      coef_sat_r <= copy_report[0].valid && (report_sum != '0);
      dropped_r <= copy_report[0].valid && (dropped_sum != '0);
      if (copy_report[0].valid) begin
        report_r.cpi <= copy_report[0].cpi;
        report_r.saturations <= report_sum[REPORT_SAT_W-1:0];
        report_r.dropped <= dropped_sum[MEMBERS_W-1:0];
      end
    end
  end

  assign o_rotator_report = report_r;

  // Busy keeps its alignment with the report
  logic rotator_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rotator_busy_r <= 1'b0;
    end else begin
      rotator_busy_r <= (copy_busy != '0);
    end
  end

  assign o_rotator_busy = rotator_busy_r;

  // The shadow never gives CNT_COEF_SAT or CNT_DROPPED, so every bit still
  // comes from a register
  always_comb begin
    o_count = shadow_count;
    o_count[CNT_COEF_SAT] = coef_sat_r;
    o_count[CNT_DROPPED] = dropped_r;
  end

  // ===========================================================================
  // Window clear
  // ===========================================================================

  logic [CLEAR_W-1:0] zero_groups_r;
  logic [CLEAR_W-1:0] zero_groups_nxt;
  logic               window_clear_r;

  always_comb begin
    if (i_data != '0) begin
      zero_groups_nxt = '0;
    end else if (zero_groups_r != CLEAR_W'(CLEAR_GROUPS)) begin
      zero_groups_nxt = zero_groups_r + 1'b1;
    end else begin
      zero_groups_nxt = zero_groups_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_groups_r  <= CLEAR_W'(CLEAR_GROUPS);
      window_clear_r <= 1'b1;
    end else begin
      zero_groups_r  <= zero_groups_nxt;
      window_clear_r <= (zero_groups_nxt == CLEAR_W'(CLEAR_GROUPS));
    end
  end

  assign o_window_clear = window_clear_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The copies must be in range, the read point must see a word broadcast at
  // d = 0, and the largest lag must fit the banks
  initial begin
    assert (COPIES >= 1 && COPIES <= MAX_COPIES)
    else $fatal(1, "window copies out of range");
    assert (READ_STAGE >= BROADCAST_READY)
    else $fatal(1, "read point ahead of the broadcast");
    assert (((2 ** GROUP_DELAY_W - 1 + LAG_BIAS) >> FRAME_PHASE_W) < BANK_WORDS)
    else $fatal(1, "largest lag exceeds the bank depth");
  end

  logic [MARKER_STAGES:1] marker_valid;
  logic [            7:0] spacing_r;

  always_comb begin
    for (int stage = 1; stage <= MARKER_STAGES; stage++) begin
      marker_valid[stage] = marker_q[stage].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spacing_r <= '1;
    end else if (i_marker.valid) begin
      spacing_r <= '0;
    end else if (spacing_r != '1) begin
      spacing_r <= spacing_r + 1'b1;
    end
  end

  a_marker_spacing :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_marker.valid |-> (int'(spacing_r) >= MARKER_SPACING_MIN - 1)
  );

  property p_marker_aligned;
    pulse_info_t info;
    @(posedge i_clk) disable iff (!i_rst_n) (i_marker.valid,
    info = i_marker.info
    ) |-> ##LAT_TAPS(o_marker.valid && (o_marker.info == info));
  endproperty

  a_marker_aligned :
  assert property (p_marker_aligned);

  a_marker_only :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !i_marker.valid |-> ##LAT_TAPS !o_marker.valid
  );

  a_flush_idle :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_flush |-> (marker_valid == '0) && !i_marker.valid
  );

  // Every copy reports together, and the rotation is aligned with the
  // switch: taps of phase 0 are written in the switch clock itself
  for (genvar copy = 1; copy < COPIES; copy++) begin : g_report_check
    a_copies_together :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      copy_report[copy].valid == copy_report[0].valid
    );
  end

  a_first_segment_at_switch :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    marker_q[SWITCH_STAGE].valid |-> (write[0] && write[LANE_TAPS])
  );

  a_shadow_no_coef_sat :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !shadow_count[CNT_COEF_SAT] && !shadow_count[CNT_DROPPED]
  );

  a_switch_stage :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    marker_q[READ_STAGE-1].valid && !cw_q[READ_STAGE-1] |-> pending_r
  );

  // Continuous-wave notices, leads and markers
  a_notice_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) notice_cw |-> queue_ready);

  a_notice_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(notice_count) <= NOTICE_DEPTH);

  a_lead_ahead :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    queue_valid |-> !logic'((queue_head.lead_time - time_r) >> (LEAD_TIME_W - 1))
  );

  a_one_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_due |-> !lead_active_r);

  a_cw_marker_on_time :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    lead_active_r && (lead_count_r == LEAD_COUNT_W'(LEAD_TO_MARKER))
        |-> i_marker.valid && (i_marker.info.pulse == lead_pulse_r)
  );

  // Steps: one instant at a time, apart from CW leads and markers, with
  // pending writes only in the last four clocks of a stepping tap
  for (genvar copy = 1; copy < COPIES; copy++) begin : g_step_check
    a_copies_step_together :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      copy_step_valid[copy] == copy_step_valid[0]
    );
  end

  // After a CW lead start only a step made before it goes on, and only a
  // swap of scene banks meets a step. A held step made no main switch, and
  // no tap turns off or switches to pending coefficients for it.
  logic lead_bank_r;
  logic set_bank_r;
  logic main_switched_r;
  logic held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_bank_r <= 1'b0;
      set_bank_r <= 1'b0;
      main_switched_r <= 1'b0;
      held_r <= 1'b0;
    end else begin
      if (lead_due) begin
        lead_bank_r <= queue_head.info.bank;
      end
      if (restart) begin
        set_bank_r <= marker_q[RESTART_STAGE].info.bank;
      end
      if (step_decision) begin
        main_switched_r <= 1'b0;
      end else if ((tap_main_switch_r != '0) && !lead_soon && !lead_r) begin
        main_switched_r <= 1'b1;
      end
      if (step_decision) begin
        held_r <= 1'b0;
      end else if (step_held) begin
        held_r <= 1'b1;
      end
    end
  end

  a_step_not_in_lead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lead_active_r |-> !step_decision);

  a_step_made_in_lead :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    lead_active_r && !lead_r && step_active_r
        |-> (step_count_r > LEAD_COUNT_W'(STEP_HOLD_LAST + 1)) && (tap_lead_r == '0)
        && (tap_main_switch_r == '0)
  );

  a_lead_meets_other_bank :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    lead_r && step_active_r && (step_count_r != LEAD_COUNT_W'(STEP_COEF_SWITCH))
        |-> lead_bank_r != set_bank_r
  );

  a_held_no_main_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_held |-> !main_switched_r);

  a_held_no_step_switch :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    held_r |-> (tap_swap_r == '0) && (tap_turn_off_r == '0)
        && ((pending_switch_r == '0) || marker_q[SWITCH_STAGE].valid)
  );

  a_step_no_marker :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    step_decision || step_active_r |-> !i_marker.valid && (marker_valid == '0)
  );

  // The step group is the group the decision names, read first with the
  // new delay at the exchange
  logic [GROUP_INDEX_W-1:0] step_group_r;

  always_ff @(posedge i_clk) begin
    if (step_decision) begin
      step_group_r <= group_r + GROUP_INDEX_W'(STEP_DECISION_CLOCKS);
    end
  end

  a_step_swap_group :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    step_active_r && (step_count_r == LEAD_COUNT_W'(LEAD_SWAP))
        |-> read_group_r == step_group_r - 1'b1
  );

  a_step_one_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_decision |-> !step_active_r);

  a_step_or_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_decision |-> (step & step_off) == '0);

  for (genvar tap = 0; tap < BUILT_TAPS; tap++) begin : g_pending_check
    a_pending_write_in_step :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      write[tap] && write_pending[tap] |-> step_active_r && step_taps_r[tap]
          && (step_count_r >= LEAD_COUNT_W'(STEP_PENDING_FIRST))
          && (step_count_r <= LEAD_COUNT_W'(STEP_COEF_SWITCH))
    );
  end

  a_cw_marker_noticed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_marker.valid && i_cw_mode[i_marker.info.bank] |-> cw_marker
  );
`endif

endmodule
