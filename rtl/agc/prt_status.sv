// =============================================================================
// prt_status.sv : per-CPI status record collection
// =============================================================================

module prt_status
  import prt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Only a few fields of the scenes, the set header and the gate command are read
    /* verilator lint_off UNUSEDSIGNAL */
    input scene_t          [             1:0] i_scene,
    input set_header_t                        i_set_header,
    input pulse_cmd_t                         i_gate_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input timing_report_t                     i_timing_report,
    input ingress_report_t                    i_ingress_report,
    input logic                               i_set_done,
    input rotator_report_t                    i_rotator_report,
    input marker_t                            i_out_marker,
    input logic            [             2:0] i_out_saturations,
    input logic            [GAIN_SHIFT_W-1:0] i_gain_shift,
    input logic            [ GAIN_FINE_W-1:0] i_gain_fine,
    input logic                               i_flush,

    output logic        o_record_valid,
    output status_rec_t o_record
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int ENTRIES = 16;
  localparam int INDEX_W = $clog2(ENTRIES);
  localparam int TAG_W = CPI_W - INDEX_W;

  // ===========================================================================
  // Saturating adds
  // ===========================================================================

  function automatic logic [7:0] add8(logic [7:0] total, logic [7:0] step);
    logic [8:0] sum;
    sum = {1'b0, total} + {1'b0, step};
    return sum[8] ? '1 : sum[7:0];
  endfunction

  function automatic logic [15:0] add16(logic [15:0] total, logic [15:0] step);
    logic [16:0] sum;
    sum = {1'b0, total} + {1'b0, step};
    return sum[16] ? '1 : sum[15:0];
  endfunction

  function automatic logic [31:0] add32(logic [31:0] total, logic [31:0] step);
    logic [32:0] sum;
    sum = {1'b0, total} + {1'b0, step};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // ===========================================================================
  // Report registers
  // ===========================================================================

  timing_report_t                timing_r;
  ingress_report_t               ingress_r;
  logic                          set_done_r;
  logic            [  CPI_W-1:0] set_cpi_r;
  logic            [PULSE_W-1:0] set_pulse_r;
  logic                          gate_valid_r;
  logic            [PULSE_W-1:0] gate_pulse_r;
  logic                          flush_r;
  logic            [       11:0] set_dropped_r;
  logic            [       31:0] set_power_r;
  logic            [       11:0] set_coef_r;
  rotator_report_t               rotator_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timing_r.valid <= 1'b0;
      ingress_r.valid <= 1'b0;
      set_done_r <= 1'b0;
      gate_valid_r <= 1'b0;
      flush_r <= 1'b0;
      rotator_r.valid <= 1'b0;
    end else begin
      rotator_r.valid <= i_rotator_report.valid;
      timing_r.valid <= i_timing_report.valid;
      ingress_r.valid <= i_ingress_report.valid;
      set_done_r <= i_set_done;
      gate_valid_r <= i_gate_cmd.valid;
      flush_r <= i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    timing_r.info <= i_timing_report.info;
    timing_r.glitch <= i_timing_report.glitch;
    timing_r.early <= i_timing_report.early;
    timing_r.missing <= i_timing_report.missing;
    timing_r.late <= i_timing_report.late;
    timing_r.lock_lost <= i_timing_report.lock_lost;
    ingress_r.info <= i_ingress_report.info;
    ingress_r.overrange <= i_ingress_report.overrange;
    ingress_r.gaps <= i_ingress_report.gaps;
    set_cpi_r <= i_set_header.info.cpi;
    set_pulse_r <= i_set_header.info.pulse;
    gate_pulse_r <= i_gate_cmd.info.pulse;
    set_dropped_r <= i_set_header.dropped;
    set_power_r <= i_set_header.dropped_power;
    set_coef_r <= i_set_header.coef_saturations;
    rotator_r.cpi <= i_rotator_report.cpi;
    rotator_r.saturations <= i_rotator_report.saturations;
    rotator_r.dropped <= i_rotator_report.dropped;
  end

  // ===========================================================================
  // Trigger fault table
  // ===========================================================================

  logic [ENTRIES-1:0] trig_used_r;
  logic [  TAG_W-1:0] trig_tag_r   [ENTRIES];
  logic [        7:0] trig_faults_r[ENTRIES];
  logic               trig_lock_r  [ENTRIES];
  logic [INDEX_W-1:0] trig_index;
  logic [  TAG_W-1:0] trig_tag;
  logic               trig_same;
  logic [        7:0] trig_step;

  assign trig_index = timing_r.info.cpi[INDEX_W-1:0];
  assign trig_tag = timing_r.info.cpi[CPI_W-1:INDEX_W];
  assign trig_same = trig_used_r[trig_index] && (trig_tag_r[trig_index] == trig_tag);
  assign trig_step = 8'(timing_r.glitch) + 8'(timing_r.early) + 8'(timing_r.missing)
                   + 8'(timing_r.late);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_used_r <= '0;
    end else if (timing_r.valid) begin
      trig_used_r[trig_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (timing_r.valid) begin
      trig_tag_r[trig_index] <= trig_tag;
      trig_faults_r[trig_index] <= add8(trig_same ? trig_faults_r[trig_index] : '0, trig_step);
      trig_lock_r[trig_index] <= (trig_same && trig_lock_r[trig_index]) || timing_r.lock_lost;
    end
  end

  // ===========================================================================
  // Ingress count table
  // ===========================================================================

  logic [ENTRIES-1:0] gate_used_r;
  logic [  TAG_W-1:0] gate_tag_r      [ENTRIES];
  logic [       15:0] gate_overrange_r[ENTRIES];
  logic [       15:0] gate_gaps_r     [ENTRIES];
  logic [INDEX_W-1:0] gate_index;
  logic [  TAG_W-1:0] gate_tag;
  logic               gate_same;

  assign gate_index = ingress_r.info.cpi[INDEX_W-1:0];
  assign gate_tag   = ingress_r.info.cpi[CPI_W-1:INDEX_W];
  assign gate_same  = gate_used_r[gate_index] && (gate_tag_r[gate_index] == gate_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_used_r <= '0;
    end else if (ingress_r.valid) begin
      gate_used_r[gate_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ingress_r.valid) begin
      gate_tag_r[gate_index] <= gate_tag;
      gate_overrange_r[gate_index] <= add16(
          gate_same ? gate_overrange_r[gate_index] : '0, ingress_r.overrange
      );
      gate_gaps_r[gate_index] <= add16(gate_same ? gate_gaps_r[gate_index] : '0, ingress_r.gaps);
    end
  end

  // ===========================================================================
  // Set hold
  // ===========================================================================

  // A set that finishes ahead of its pulse waits for the pulse's gate command.
  // The set computed at the last strobe before a drain is flushed unplayed and
  // primed again after it, so its counts must not reach the table twice.
  // Two sets can wait at once, because the internal source issues its gate
  // command 172 clocks after the strobe that starts the next set.
  localparam int HOLD_DEPTH = 2;

  logic               hold_valid_r   [HOLD_DEPTH];
  logic [  CPI_W-1:0] hold_cpi_r     [HOLD_DEPTH];
  logic [PULSE_W-1:0] hold_pulse_r   [HOLD_DEPTH];
  logic [       11:0] hold_dropped_r [HOLD_DEPTH];
  logic [       31:0] hold_power_r   [HOLD_DEPTH];
  logic [       11:0] hold_coef_r    [HOLD_DEPTH];
  logic               gated_seen_r;
  logic [PULSE_W-1:0] gated_pulse_r;
  logic               gated_seen;
  logic [PULSE_W-1:0] gated_pulse;
  logic [PULSE_W-1:0] set_lead;
  logic               set_ahead;
  logic               set_hold;
  logic               set_pass;
  logic               hold_release;
  logic               hold_to_second;
  logic               add_valid_r;
  logic [  CPI_W-1:0] add_cpi_r;
  logic [PULSE_W-1:0] add_pulse_r;
  logic [       11:0] add_dropped_r;
  logic [       31:0] add_power_r;
  logic [       11:0] add_coef_r;

  assign gated_seen = gated_seen_r || gate_valid_r;
  assign gated_pulse = gate_valid_r ? gate_pulse_r : gated_pulse_r;
  assign set_lead = set_pulse_r - gated_pulse;
  assign set_ahead = !gated_seen || ((set_lead != '0) && !set_lead[PULSE_W-1]);
  assign set_hold = set_done_r && set_ahead && !flush_r;
  assign set_pass = set_done_r && !set_ahead;
  assign hold_release = hold_valid_r[0] && !flush_r && gate_valid_r
                      && (gate_pulse_r == hold_pulse_r[0]);

  // A new set goes behind the oldest one unless that one leaves now
  assign hold_to_second = hold_valid_r[0] && !hold_release;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gated_seen_r  <= 1'b0;
      gated_pulse_r <= '0;
    end else if (gate_valid_r) begin
      gated_seen_r  <= 1'b1;
      gated_pulse_r <= gate_pulse_r;
    end
  end

  // Hold valid bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r[0] <= 1'b0;
      hold_valid_r[1] <= 1'b0;
    end else if (flush_r) begin
      hold_valid_r[0] <= 1'b0;
      hold_valid_r[1] <= 1'b0;
    end else if (hold_release) begin
      hold_valid_r[0] <= hold_valid_r[1] || set_hold;
      hold_valid_r[1] <= hold_valid_r[1] && set_hold;
    end else if (set_hold) begin
      hold_valid_r[0] <= 1'b1;
      hold_valid_r[1] <= hold_valid_r[0];
    end
  end

  // Oldest set
  always_ff @(posedge i_clk) begin
    if (hold_release && hold_valid_r[1]) begin
      hold_cpi_r[0] <= hold_cpi_r[1];
      hold_pulse_r[0] <= hold_pulse_r[1];
      hold_dropped_r[0] <= hold_dropped_r[1];
      hold_power_r[0] <= hold_power_r[1];
      hold_coef_r[0] <= hold_coef_r[1];
    end else if (set_hold && !hold_to_second) begin
      hold_cpi_r[0] <= set_cpi_r;
      hold_pulse_r[0] <= set_pulse_r;
      hold_dropped_r[0] <= set_dropped_r;
      hold_power_r[0] <= set_power_r;
      hold_coef_r[0] <= set_coef_r;
    end
  end

  // Second set
  always_ff @(posedge i_clk) begin
    if (set_hold && (hold_to_second || (hold_release && hold_valid_r[1]))) begin
      hold_cpi_r[1] <= set_cpi_r;
      hold_pulse_r[1] <= set_pulse_r;
      hold_dropped_r[1] <= set_dropped_r;
      hold_power_r[1] <= set_power_r;
      hold_coef_r[1] <= set_coef_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= set_pass || hold_release;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_release) begin
      add_cpi_r <= hold_cpi_r[0];
      add_pulse_r <= hold_pulse_r[0];
      add_dropped_r <= hold_dropped_r[0];
      add_power_r <= hold_power_r[0];
      add_coef_r <= hold_coef_r[0];
    end else begin
      add_cpi_r <= set_cpi_r;
      add_pulse_r <= set_pulse_r;
      add_dropped_r <= set_dropped_r;
      add_power_r <= set_power_r;
      add_coef_r <= set_coef_r;
    end
  end

  // ===========================================================================
  // Set count table
  // ===========================================================================

  logic [ENTRIES-1:0] set_used_r;
  logic [  TAG_W-1:0] set_tag_r    [ENTRIES];
  logic [       15:0] set_dropped_t[ENTRIES];
  logic [       31:0] set_power_t  [ENTRIES];
  logic [       15:0] set_coef_t   [ENTRIES];
  logic [INDEX_W-1:0] set_index;
  logic [  TAG_W-1:0] set_tag;
  logic               set_same;

  assign set_index = add_cpi_r[INDEX_W-1:0];
  assign set_tag   = add_cpi_r[CPI_W-1:INDEX_W];
  assign set_same  = set_used_r[set_index] && (set_tag_r[set_index] == set_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_used_r <= '0;
    end else if (add_valid_r) begin
      set_used_r[set_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (add_valid_r) begin
      set_tag_r[set_index] <= set_tag;
      set_dropped_t[set_index] <= add16(
          set_same ? set_dropped_t[set_index] : '0, 16'(add_dropped_r)
      );
      set_power_t[set_index] <= add32(set_same ? set_power_t[set_index] : '0, add_power_r);
      set_coef_t[set_index] <= add16(set_same ? set_coef_t[set_index] : '0, 16'(add_coef_r));
    end
  end

  // ===========================================================================
  // Rotated saturation and turned-off member table
  // ===========================================================================

  logic [ENTRIES-1:0] rot_used_r;
  logic [  TAG_W-1:0] rot_tag_r    [ENTRIES];
  logic [       15:0] rot_coef_t   [ENTRIES];
  logic [       15:0] rot_dropped_t[ENTRIES];
  logic [INDEX_W-1:0] rot_index;
  logic [  TAG_W-1:0] rot_tag;
  logic               rot_same;

  assign rot_index = rotator_r.cpi[INDEX_W-1:0];
  assign rot_tag   = rotator_r.cpi[CPI_W-1:INDEX_W];
  assign rot_same  = rot_used_r[rot_index] && (rot_tag_r[rot_index] == rot_tag);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rot_used_r <= '0;
    end else if (rotator_r.valid) begin
      rot_used_r[rot_index] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rotator_r.valid) begin
      rot_tag_r[rot_index] <= rot_tag;
      rot_coef_t[rot_index] <= add16(rot_same ? rot_coef_t[rot_index] : '0, rotator_r.saturations);
      rot_dropped_t[rot_index] <= add16(
          rot_same ? rot_dropped_t[rot_index] : '0, 16'(rotator_r.dropped)
      );
    end
  end

  // ===========================================================================
  // Output CPI
  // ===========================================================================

  logic                    open_r;
  logic [       CPI_W-1:0] open_cpi_r;
  logic [            31:0] open_scene_id_r;
  logic [   CPI_LEN_W-1:0] open_cpi_len_r;
  logic [   CPI_LEN_W-1:0] open_pulses_r;
  logic [             7:0] open_set_faults_r;
  logic [            31:0] open_out_sat_r;
  logic [GAIN_SHIFT_W-1:0] open_gain_shift_r;
  logic [ GAIN_FINE_W-1:0] open_gain_fine_r;
  logic                    opens;
  logic                    closes;
  logic                    open_bank;

  // The timing unit flushes once the last window of a drain has left the
  // output and the rotator has reported it, so the flush closes the CPI
  assign open_bank = i_out_marker.info.bank;
  assign opens = i_out_marker.valid
               && (i_out_marker.info.cpi_first || !open_r || (i_out_marker.info.cpi != open_cpi_r));
  assign closes = open_r && (opens || i_flush);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (opens) begin
      open_r <= 1'b1;
    end else if (i_flush) begin
      open_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (opens) begin
      open_cpi_r <= i_out_marker.info.cpi;
      open_scene_id_r <= i_scene[open_bank].scene_id;
      open_cpi_len_r <= i_scene[open_bank].cpi_len;
      open_pulses_r <= CPI_LEN_W'(1);
      open_set_faults_r <= 8'(!i_out_marker.set_present);
      open_out_sat_r <= 32'(i_out_saturations);
      open_gain_shift_r <= i_gain_shift;
      open_gain_fine_r <= i_gain_fine;
    end else begin
      if (i_out_marker.valid) begin
        open_pulses_r <= (open_pulses_r == '1) ? open_pulses_r : open_pulses_r + 1'b1;
        open_set_faults_r <= add8(open_set_faults_r, 8'(!i_out_marker.set_present));
      end
      open_out_sat_r <= add32(open_out_sat_r, 32'(i_out_saturations));
    end
  end

  // ===========================================================================
  // Record
  // ===========================================================================

  logic        [INDEX_W-1:0] close_index;
  logic        [  TAG_W-1:0] close_tag;
  logic                      close_trig;
  logic                      close_gate;
  logic                      close_set;
  logic                      close_rot;
  logic        [       15:0] close_set_coef;
  logic        [       15:0] close_rot_coef;
  logic        [       15:0] close_set_dropped;
  logic        [       15:0] close_rot_dropped;
  status_rec_t               record_nxt;
  status_rec_t               record_r;
  logic                      record_valid_r;

  assign close_index = open_cpi_r[INDEX_W-1:0];
  assign close_tag = open_cpi_r[CPI_W-1:INDEX_W];
  assign close_trig = trig_used_r[close_index] && (trig_tag_r[close_index] == close_tag);
  assign close_gate = gate_used_r[close_index] && (gate_tag_r[close_index] == close_tag);
  assign close_set = set_used_r[close_index] && (set_tag_r[close_index] == close_tag);
  assign close_rot = rot_used_r[close_index] && (rot_tag_r[close_index] == close_tag);
  assign close_set_coef = close_set ? set_coef_t[close_index] : '0;
  assign close_rot_coef = close_rot ? rot_coef_t[close_index] : '0;
  assign close_set_dropped = close_set ? set_dropped_t[close_index] : '0;
  assign close_rot_dropped = close_rot ? rot_dropped_t[close_index] : '0;

  always_comb begin
    record_nxt = '0;
    record_nxt.cpi = open_cpi_r;
    record_nxt.scene_id = open_scene_id_r;
    record_nxt.pulses = open_pulses_r;
    record_nxt.broken = (open_pulses_r != open_cpi_len_r)
                      || (close_trig && trig_lock_r[close_index]);
    record_nxt.gain_shift = open_gain_shift_r;
    record_nxt.gain_fine = open_gain_fine_r;
    record_nxt.out_saturations = open_out_sat_r;
    record_nxt.set_faults = open_set_faults_r;
    if (close_trig) begin
      record_nxt.trigger_faults = trig_faults_r[close_index];
    end
    if (close_gate) begin
      record_nxt.overrange = gate_overrange_r[close_index];
      record_nxt.gaps = gate_gaps_r[close_index];
    end
    if (close_set) begin
      record_nxt.dropped_power = set_power_t[close_index];
    end
    record_nxt.dropped = add16(close_set_dropped, close_rot_dropped);
    record_nxt.coef_saturations = add16(close_set_coef, close_rot_coef);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_valid_r <= 1'b0;
      record_r <= '0;
    end else begin
      record_valid_r <= closes;
      if (closes) begin
        record_r <= record_nxt;
      end
    end
  end

  assign o_record_valid = record_valid_r;
  assign o_record = record_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_record_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_record_valid |=> !o_record_valid);

  // A restart may never discard the counts of the CPI at the output
  a_trig_restart_closed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    timing_r.valid && trig_used_r[trig_index] && !trig_same && open_r
    |-> {trig_tag_r[trig_index], trig_index} != open_cpi_r
  );

  a_gate_restart_closed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    ingress_r.valid && gate_used_r[gate_index] && !gate_same && open_r
    |-> {gate_tag_r[gate_index], gate_index} != open_cpi_r
  );

  a_set_restart_closed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    add_valid_r && set_used_r[set_index] && !set_same && open_r
    |-> {set_tag_r[set_index], set_index} != open_cpi_r
  );

  // Only the set of a pulse that has had its gate command reaches the table
  logic [PULSE_W-1:0] add_lag;

  assign add_lag = gated_pulse_r - add_pulse_r;

  a_set_added_gated :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    add_valid_r |-> gated_seen_r && !add_lag[PULSE_W-1]
  );

  a_set_one_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(set_pass && hold_release));

  a_hold_not_replaced :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    set_hold && hold_valid_r[1] |-> hold_release
  );

  a_hold_in_order :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    hold_valid_r[1] |-> hold_valid_r[0] && (hold_pulse_r[1] - hold_pulse_r[0] == PULSE_W'(1))
  );

  // A gate command never passes the oldest held set
  logic [PULSE_W-1:0] hold_lag;

  assign hold_lag = gate_pulse_r - hold_pulse_r[0];

  a_hold_not_passed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    gate_valid_r && hold_valid_r[0] && !flush_r |-> (hold_lag == '0) || hold_lag[PULSE_W-1]
  );

  a_rot_restart_closed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    rotator_r.valid && rot_used_r[rot_index] && !rot_same && open_r
    |-> {rot_tag_r[rot_index], rot_index} != open_cpi_r
  );

  a_close_needs_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_record_valid |-> $past(open_r));

  // Nothing of a drained CPI is still on its way to the output
  a_flush_not_opening :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> !i_out_marker.valid);
`endif

endmodule
