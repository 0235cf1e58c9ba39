// =============================================================================
// prt_tap_shadow.sv : shadow coefficient set and pulse matching
// =============================================================================

module prt_tap_shadow
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int CHANNELS = channels(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Marker at the write point, switch at the read point
    input marker_t i_marker,
    input logic    i_switch,
    input logic    i_flush,

    // Continuous-wave decision at the lead start, used by its marker
    input  logic               i_lead,
    input  logic [PULSE_W-1:0] i_lead_pulse,
    input  logic               i_cw_marker,
    output logic               o_lead_found,

    // Set queue head
    input  logic                          i_setq_valid,
    input  set_header_t                   i_setq_header,
    output logic                          o_setq_rd_en,
    output logic        [TAP_INDEX_W-1:0] o_setq_rd_slot,
    input  slot_t                         i_setq_rd_data,
    output logic                          o_setq_pop,

    // Shadow set
    output logic    [TAPS-1:0]                  o_slot_valid,
    output logic    [TAPS-1:0][TAP_DELAY_W-1:0] o_slot_delay,
    output coef_t   [TAPS-1:0][   CHANNELS-1:0] o_slot_w0,
    output coef_t   [TAPS-1:0][   CHANNELS-1:0] o_slot_w1,
    output logic    [TAPS-1:0][     BETA_W-1:0] o_slot_beta,
    output logic    [TAPS-1:0][    CROSS_W-1:0] o_slot_crossing,
    output logic    [TAPS-1:0][    ALPHA_W-1:0] o_slot_alpha,
    output logic    [TAPS-1:0][  MEMBERS_W-1:0] o_slot_members,
    output moment_t [TAPS-1:0][   CHANNELS-1:0] o_slot_c,
    output moment_t [TAPS-1:0][   CHANNELS-1:0] o_slot_b0,
    output moment_t [TAPS-1:0][   CHANNELS-1:0] o_slot_b1,
    output logic                                o_restart,
    output logic                                o_match,
    output logic                                o_shadow_valid,

    // Log and counters
    output log_evt_t   o_log,
    output count_evt_t o_count
);

  // Largest M delay that the window can serve
  localparam int M_DELAY_MAX = 2047;

  typedef enum logic [2:0] {
    S_EMPTY,
    S_STALE_POP,
    S_POP_WAIT,
    S_LOAD,
    S_LOAD_POP,
    S_FULL,
    S_COMMIT
  } state_e;

  function automatic logic older(input logic [PULSE_W-1:0] a, input logic [PULSE_W-1:0] b);
    logic [PULSE_W-1:0] diff;
    diff = a - b;
    return diff[PULSE_W-1];
  endfunction

  // ===========================================================================
  // Control
  // ===========================================================================

  state_e                       state_r;
  state_e                       state_nxt;
  logic       [TAP_INDEX_W-1:0] slot_r;
  logic       [TAP_INDEX_W-1:0] slot_nxt;
  logic                         rd_en_r;
  logic                         rd_en_nxt;
  logic                         pop_r;
  logic                         pop_nxt;
  logic       [    PULSE_W-1:0] pulse_r;
  logic       [    PULSE_W-1:0] pulse_nxt;
  logic       [    PULSE_W-1:0] expected_r;
  logic       [    PULSE_W-1:0] expected_nxt;
  logic                         expected_valid_r;
  logic                         expected_valid_nxt;
  logic                         restart_r;
  logic                         match_r;
  logic                         shadow_valid_r;
  log_evt_t                     log_r;
  log_evt_t                     log_nxt;
  count_evt_t                   count_r;
  count_evt_t                   count_nxt;

  logic                         match;
  logic                         late;
  logic       [    PULSE_W-1:0] stale_pulse_r;
  logic       [    PULSE_W-1:0] stale_pulse_nxt;
  logic                         stale_deferred_r;
  logic                         stale_head;
  logic                         stale_shadow;

  logic                         lead_found_r;
  logic                         lead_found;
  logic                         pulsed_match;

  assign lead_found = (state_r == S_FULL) && (pulse_r == i_lead_pulse);
  assign pulsed_match = (state_r == S_FULL) && (pulse_r == i_marker.info.pulse);
  assign match = i_cw_marker ? lead_found_r : pulsed_match;
  assign o_lead_found = lead_found;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_found_r <= 1'b0;
    end else if (i_lead) begin
      lead_found_r <= lead_found;
    end
  end
  assign late = i_marker.valid && !match;

  always_comb begin
    state_nxt = state_r;
    slot_nxt = slot_r;
    rd_en_nxt = 1'b0;
    pop_nxt = 1'b0;
    pulse_nxt = pulse_r;
    stale_pulse_nxt = stale_pulse_r;
    stale_shadow = 1'b0;

    case (state_r)
      S_EMPTY: begin
        if (i_setq_valid && !i_marker.valid) begin
          if (expected_valid_r && older(i_setq_header.info.pulse, expected_r)) begin
            stale_pulse_nxt = i_setq_header.info.pulse;
            pop_nxt = 1'b1;
            state_nxt = S_STALE_POP;
          end else begin
            rd_en_nxt = 1'b1;
            slot_nxt  = '0;
            pulse_nxt = i_setq_header.info.pulse;
            state_nxt = S_LOAD;
          end
        end
      end

      S_STALE_POP: begin
        state_nxt = S_POP_WAIT;
      end

      S_POP_WAIT: begin
        state_nxt = S_EMPTY;
      end

      S_LOAD: begin
        if (slot_r == TAP_INDEX_W'(TAPS - 1)) begin
          pop_nxt   = 1'b1;
          state_nxt = S_LOAD_POP;
        end else begin
          rd_en_nxt = 1'b1;
          slot_nxt  = slot_r + 1'b1;
        end
      end

      S_LOAD_POP: begin
        state_nxt = S_FULL;
      end

      S_FULL: begin
        if (i_marker.valid) begin
          if (match) begin
            state_nxt = S_COMMIT;
          end
        end else if (expected_valid_r && older(pulse_r, expected_r)) begin
          stale_shadow = 1'b1;
          state_nxt = S_EMPTY;
        end
      end

      S_COMMIT: begin
        if (i_switch) begin
          state_nxt = S_EMPTY;
        end
      end

      default: begin
        state_nxt = S_EMPTY;
      end
    endcase

    if (i_flush) begin
      state_nxt = S_EMPTY;
      rd_en_nxt = 1'b0;
      pop_nxt = 1'b0;
      stale_shadow = 1'b0;
    end
  end

  // ===========================================================================
  // Expected pulse
  // ===========================================================================

  always_comb begin
    expected_nxt = expected_r;
    expected_valid_nxt = expected_valid_r;
    if (i_marker.valid) begin
      expected_nxt = i_marker.info.pulse + 1'b1;
      expected_valid_nxt = 1'b1;
    end
    if (i_flush) begin
      expected_valid_nxt = 1'b0;
    end
  end

  // ===========================================================================
  // Log and counters
  // ===========================================================================

  // A stale head is logged in the clock after its pop, or one clock later
  // when a marker's SET_LATE entry takes that clock
  assign stale_head = ((state_r == S_STALE_POP) || stale_deferred_r) && !late;

  always_comb begin
    log_nxt   = '0;
    count_nxt = '0;
    if (late) begin
      log_nxt.valid = 1'b1;
      log_nxt.code = LOG_SET_LATE;
      log_nxt.pulse = i_marker.info.pulse;
      count_nxt[CNT_SET_LATE] = 1'b1;
    end else if (stale_head) begin
      log_nxt.valid = 1'b1;
      log_nxt.code = LOG_SET_STALE;
      log_nxt.pulse = stale_pulse_r;
      log_nxt.info = 32'(stale_pulse_r);
      count_nxt[CNT_SET_STALE] = 1'b1;
    end else if (stale_shadow) begin
      log_nxt.valid = 1'b1;
      log_nxt.code = LOG_SET_STALE;
      log_nxt.pulse = pulse_r;
      log_nxt.info = 32'(pulse_r);
      count_nxt[CNT_SET_STALE] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_EMPTY;
      slot_r <= '0;
      rd_en_r <= 1'b0;
      pop_r <= 1'b0;
      pulse_r <= '0;
      stale_pulse_r <= '0;
      stale_deferred_r <= 1'b0;
      expected_r <= '0;
      expected_valid_r <= 1'b0;
      restart_r <= 1'b0;
      match_r <= 1'b0;
      shadow_valid_r <= 1'b0;
      log_r <= '0;
      count_r <= '0;
    end else begin
      state_r <= state_nxt;
      slot_r <= slot_nxt;
      rd_en_r <= rd_en_nxt;
      pop_r <= pop_nxt;
      pulse_r <= pulse_nxt;
      stale_pulse_r <= stale_pulse_nxt;
      stale_deferred_r <= (state_r == S_STALE_POP) && late;
      expected_r <= expected_nxt;
      expected_valid_r <= expected_valid_nxt;
      restart_r <= i_marker.valid;
      match_r <= match;
      shadow_valid_r <= (state_nxt == S_FULL) || (state_nxt == S_COMMIT);
      log_r <= log_nxt;
      count_r <= count_nxt;
    end
  end

  assign o_setq_rd_en = rd_en_r;
  assign o_setq_rd_slot = slot_r;
  assign o_setq_pop = pop_r;
  assign o_restart = restart_r;
  assign o_match = match_r;
  assign o_shadow_valid = shadow_valid_r;
  assign o_log = log_r;
  assign o_count = count_r;

  // ===========================================================================
  // Shadow registers
  // ===========================================================================

  logic                                       capture_q;
  logic    [TAP_INDEX_W-1:0]                  capture_slot_q;
  logic    [       TAPS-1:0]                  valid_r;
  logic    [       TAPS-1:0][TAP_DELAY_W-1:0] delay_r;
  coef_t   [       TAPS-1:0][   CHANNELS-1:0] w0_r;
  coef_t   [       TAPS-1:0][   CHANNELS-1:0] w1_r;
  logic    [       TAPS-1:0][     BETA_W-1:0] beta_r;
  logic    [       TAPS-1:0][    CROSS_W-1:0] crossing_r;
  logic    [       TAPS-1:0][    ALPHA_W-1:0] alpha_r;
  logic    [       TAPS-1:0][  MEMBERS_W-1:0] members_r;
  moment_t [       TAPS-1:0][   CHANNELS-1:0] c_r;
  moment_t [       TAPS-1:0][   CHANNELS-1:0] b0_r;
  moment_t [       TAPS-1:0][   CHANNELS-1:0] b1_r;
  logic                                       slot_in_range;

  // M slots past the window are loaded as invalid
  assign slot_in_range = (BUILD == BUILD_W) || (int'(i_setq_rd_data.delay) <= M_DELAY_MAX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_q <= 1'b0;
      capture_slot_q <= '0;
      valid_r <= '0;
    end else begin
      capture_q <= rd_en_r && !i_flush;
      capture_slot_q <= slot_r;
      if (capture_q) begin
        valid_r[capture_slot_q] <= i_setq_rd_data.valid && slot_in_range;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture_q) begin
      delay_r[capture_slot_q] <= i_setq_rd_data.delay;
      beta_r[capture_slot_q] <= i_setq_rd_data.beta_ref;
      crossing_r[capture_slot_q] <= i_setq_rd_data.crossing;
      alpha_r[capture_slot_q] <= i_setq_rd_data.alpha;
      members_r[capture_slot_q] <= i_setq_rd_data.members;
      for (int ch = 0; ch < CHANNELS; ch++) begin
        w0_r[capture_slot_q][ch] <= i_setq_rd_data.w0[ch];
        w1_r[capture_slot_q][ch] <= i_setq_rd_data.w1[ch];
        c_r[capture_slot_q][ch]  <= i_setq_rd_data.c[ch];
        b0_r[capture_slot_q][ch] <= i_setq_rd_data.b0[ch];
        b1_r[capture_slot_q][ch] <= i_setq_rd_data.b1[ch];
      end
    end
  end

  assign o_slot_valid = valid_r;
  assign o_slot_delay = delay_r;
  assign o_slot_w0 = w0_r;
  assign o_slot_w1 = w1_r;
  assign o_slot_beta = beta_r;
  assign o_slot_crossing = crossing_r;
  assign o_slot_alpha = alpha_r;
  assign o_slot_members = members_r;
  assign o_slot_c = c_r;
  assign o_slot_b0 = b0_r;
  assign o_slot_b1 = b1_r;

  // Header counts and the incoming presence flag are not used here
  logic unused_fields;
  assign unused_fields = ^{i_setq_header.contributions,
                           i_setq_header.dropped,
                           i_setq_header.dropped_power,
                           i_setq_header.coef_saturations,
                           i_setq_header.info.cpi,
                           i_setq_header.info.bank,
                           i_setq_header.info.cpi_first,
                           i_setq_header.info.scene_first,
                           i_marker.set_present};

  // Channels beyond the build's are zero from the queue
  if (CHANNELS < MAX_CHANNELS) begin : g_unused
    logic unused_channels;
    assign unused_channels = ^{i_setq_rd_data.w0[MAX_CHANNELS-1:CHANNELS],
                               i_setq_rd_data.w1[MAX_CHANNELS-1:CHANNELS],
                               i_setq_rd_data.c[MAX_CHANNELS-1:CHANNELS],
                               i_setq_rd_data.b0[MAX_CHANNELS-1:CHANNELS],
                               i_setq_rd_data.b1[MAX_CHANNELS-1:CHANNELS]};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_read_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_setq_rd_en |-> i_setq_valid);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_setq_pop |-> i_setq_valid);

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {late, stale_head, stale_shadow}
  ));

  a_cw_decision_kept :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_cw_marker && lead_found_r |-> pulsed_match
  );

  a_switch_committed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_COMMIT) |-> !i_marker.valid
  );
`endif

endmodule
