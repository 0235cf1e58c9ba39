// =============================================================================
// prt_gate.sv : transmit gate, per-pulse counts, tags and log
// =============================================================================

module prt_gate
  import prt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Stage 28: command, gate settings and corrected group
    input  pulse_cmd_t              i_cmd,
    input  logic                    i_cw,
    input  logic                    i_stop,
    input  logic                    i_envelope_mode,
    input  logic       [GATE_W-1:0] i_delay,
    input  logic       [GATE_W-1:0] i_width,
    input  logic       [GATE_W-1:0] i_arm,
    input  logic       [GATE_W-1:0] i_min_width,
    input  group_t                  i_data,
    input  logic       [ LANES-1:0] i_good,
    input  logic       [ LANES-1:0] i_ovr,
    input  logic                    i_partial,
    input  logic                    i_above,
    input  logic                    i_below,
    output logic                    o_hold,
    output logic                    o_cw_hold,

    // Stage 30
    output group_t          o_data,
    output logic            o_gate,
    output pulse_cmd_t      o_tag,
    output logic            o_tag_empty,
    output log_evt_t        o_log,
    output ingress_report_t o_report,
    output count_evt_t      o_count
);

  localparam int COUNT_W = 16;
  localparam int LANE_COUNT_W = $clog2(LANES + 1);

  typedef enum logic [3:0] {
    ST_IDLE     = 4'd0,
    ST_DELAY    = 4'd1,
    ST_ARMED    = 4'd2,
    ST_OPEN     = 4'd3,
    ST_ENV_OPEN = 4'd4,
    ST_CLOSE    = 4'd5,
    ST_CW_START = 4'd6,
    ST_CW_OPEN  = 4'd7,
    ST_CW_NEXT  = 4'd8,
    ST_CW_STOP  = 4'd9
  } state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [LANE_COUNT_W-1:0] popcount(input logic [LANES-1:0] bits);
    logic [LANE_COUNT_W-1:0] total;
    total = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      total = total + LANE_COUNT_W'(bits[lane]);
    end
    return total;
  endfunction

  function automatic logic [COUNT_W-1:0] add_sat(input logic [COUNT_W-1:0] count,
                                                 input logic [LANE_COUNT_W-1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(step);
    return sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
  endfunction

  // ===========================================================================
  // Gate state
  // ===========================================================================

  state_e                   state_r;
  state_e                   state_nxt;
  logic        [GATE_W-1:0] count_r;
  logic        [GATE_W-1:0] count_nxt;
  logic        [GATE_W-1:0] width_r;
  logic        [GATE_W-1:0] arm_r;
  logic                     mode_r;
  logic                     cw_r;
  pulse_info_t              info_r;
  logic        [GATE_W-1:0] cw_delay_r;
  pulse_info_t              next_info_r;
  logic        [GATE_W-1:0] next_delay_r;
  pulse_info_t              old_info_r;
  logic                     part_close_r;

  state_e                   current;
  logic        [GATE_W-1:0] current_count;
  logic        [GATE_W-1:0] current_width;
  logic        [GATE_W-1:0] current_arm;
  logic                     current_mode;
  logic                     current_cw;
  pulse_info_t              current_info;
  logic        [GATE_W-1:0] current_cw_delay;
  pulse_info_t              current_next_info;
  logic        [GATE_W-1:0] current_next_delay;
  logic                     cw_open;
  logic                     cmd_join;
  logic                     stop_take;
  pulse_info_t              info_nxt;
  logic        [GATE_W-1:0] cw_delay_nxt;
  logic                     part_close_nxt;
  logic                     close_part;
  logic        [GATE_W-1:0] width_clamped;
  logic        [GATE_W-1:0] arm_clamped;

  logic                     gated;
  logic                     first;
  logic                     close_own;
  logic                     miss;
  logic                     close_old;
  logic                     old_untagged;

  assign width_clamped = (i_width == '0) ? GATE_W'(1) : i_width;
  assign arm_clamped = (i_arm == '0) ? GATE_W'(1) : i_arm;

  // A CW command that finds its run's gate open only schedules the change of
  // update, and the old part stays open through the new command's delay
  assign cw_open = (state_r == ST_CW_START) || (state_r == ST_CW_OPEN);
  assign cmd_join = i_cmd.valid && i_cw && cw_open;
  assign stop_take = i_stop && !i_cmd.valid && cw_open;

  // A new command takes over this group, and the old pulse ends before it
  always_comb begin
    current = state_r;
    current_count = count_r;
    current_width = width_r;
    current_arm = arm_r;
    current_mode = mode_r;
    current_cw = cw_r;
    current_info = info_r;
    current_cw_delay = cw_delay_r;
    current_next_info = next_info_r;
    current_next_delay = next_delay_r;

    if (cmd_join && (i_delay != '0)) begin
      current = ST_CW_NEXT;
      current_count = i_delay;
      current_next_info = i_cmd.info;
      current_next_delay = i_delay;
    end else if (i_cmd.valid) begin
      current_info = i_cmd.info;
      current_width = width_clamped;
      current_arm = arm_clamped;
      current_mode = i_envelope_mode && !i_cw;
      current_cw = i_cw;
      current_cw_delay = i_delay;
      if (i_delay != '0) begin
        current = ST_DELAY;
        current_count = i_delay;
      end else if (i_cw) begin
        current = ST_CW_START;
      end else if (i_envelope_mode) begin
        current = ST_ARMED;
        current_count = arm_clamped;
      end else begin
        current = ST_OPEN;
        current_count = width_clamped;
      end
    end else if (stop_take) begin
      if (cw_delay_r != '0) begin
        current = ST_CW_STOP;
        current_count = cw_delay_r;
      end else begin
        current = ST_CLOSE;
      end
    end
  end

  assign close_old = i_cmd.valid && (state_r != ST_IDLE) && !(cmd_join && (i_delay != '0));
  assign old_untagged = i_cmd.valid && ((state_r == ST_DELAY) || (state_r == ST_ARMED));
  assign close_part = (current == ST_CW_START) && part_close_r && !i_cmd.valid;

  always_comb begin
    state_nxt = current;
    count_nxt = current_count;
    info_nxt = current_info;
    cw_delay_nxt = current_cw_delay;
    part_close_nxt = 1'b0;
    gated = 1'b0;
    first = 1'b0;
    close_own = 1'b0;
    miss = 1'b0;

    case (current)
      ST_CLOSE: begin
        close_own = 1'b1;
        state_nxt = ST_IDLE;
      end

      ST_DELAY: begin
        if (current_count == GATE_W'(1)) begin
          if (current_cw) begin
            state_nxt = ST_CW_START;
          end else begin
            state_nxt = current_mode ? ST_ARMED : ST_OPEN;
            count_nxt = current_mode ? current_arm : current_width;
          end
        end else begin
          count_nxt = current_count - 1'b1;
        end
      end

      ST_OPEN: begin
        gated = 1'b1;
        first = (current_count == current_width);
        if (current_count == GATE_W'(1)) begin
          state_nxt = ST_CLOSE;
        end else begin
          count_nxt = current_count - 1'b1;
        end
      end

      ST_ARMED: begin
        if (i_above) begin
          gated = 1'b1;
          first = 1'b1;
          state_nxt = ST_ENV_OPEN;
          count_nxt = GATE_W'(1);
        end else if (current_count == GATE_W'(1)) begin
          miss = 1'b1;
          state_nxt = ST_IDLE;
        end else begin
          count_nxt = current_count - 1'b1;
        end
      end

      ST_ENV_OPEN: begin
        if ((current_count >= current_width) || ((current_count >= i_min_width) && i_below)) begin
          close_own = 1'b1;
          state_nxt = ST_IDLE;
        end else begin
          gated = 1'b1;
          count_nxt = current_count + 1'b1;
        end
      end

      ST_CW_START: begin
        gated = 1'b1;
        first = 1'b1;
        state_nxt = ST_CW_OPEN;
      end

      ST_CW_OPEN: begin
        gated = 1'b1;
      end

      // The old update keeps the gate until the new one's delay has passed
      ST_CW_NEXT: begin
        gated = 1'b1;
        if (current_count == GATE_W'(1)) begin
          state_nxt = ST_CW_START;
          info_nxt = current_next_info;
          cw_delay_nxt = current_next_delay;
          part_close_nxt = 1'b1;
        end else begin
          count_nxt = current_count - 1'b1;
        end
      end

      ST_CW_STOP: begin
        gated = 1'b1;
        if (current_count == GATE_W'(1)) begin
          state_nxt = ST_CLOSE;
        end else begin
          count_nxt = current_count - 1'b1;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  assign o_hold = gated || (current == ST_ARMED);

  // A group of a CW run's gate is at this stage
  assign o_cw_hold = gated && ((current == ST_CW_START) || (current == ST_CW_OPEN)
      || (current == ST_CW_NEXT) || (current == ST_CW_STOP));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      count_r <= '0;
      width_r <= '0;
      arm_r   <= '0;
      mode_r  <= 1'b0;
      cw_r    <= 1'b0;
      info_r  <= '0;
      cw_delay_r <= '0;
      next_info_r <= '0;
      next_delay_r <= '0;
      old_info_r <= '0;
      part_close_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      count_r <= count_nxt;
      width_r <= current_width;
      arm_r   <= current_arm;
      mode_r  <= current_mode;
      cw_r    <= current_cw;
      info_r  <= info_nxt;
      cw_delay_r <= cw_delay_nxt;
      next_info_r <= current_next_info;
      next_delay_r <= current_next_delay;
      old_info_r <= current_info;
      part_close_r <= part_close_nxt;
    end
  end

  // ===========================================================================
  // Stage 29
  // ===========================================================================

  group_t                         data_r;
  logic                           gate_r;
  logic                           first_r;
  pulse_cmd_t                     tag_r;
  logic                           tag_empty_r;
  logic                           close_r;
  logic                           close_empty_r;
  logic                           miss_r;
  pulse_info_t                    close_info_r;
  logic        [LANE_COUNT_W-1:0] gaps_r;
  logic        [LANE_COUNT_W-1:0] ovr_r;
  logic                           partial_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_r <= '0;
      gate_r <= 1'b0;
      first_r <= 1'b0;
      tag_r <= '0;
      tag_empty_r <= 1'b0;
      close_r <= 1'b0;
      close_empty_r <= 1'b0;
      miss_r <= 1'b0;
      close_info_r <= '0;
      gaps_r <= '0;
      ovr_r <= '0;
      partial_r <= 1'b0;
    end else begin
      data_r <= gated ? i_data : '0;
      gate_r <= gated;
      first_r <= gated && first;

      // The new pulse's own tag wins over an old pulse cut short
      tag_r.valid <= (gated && first) || miss || old_untagged;
      tag_r.info <= ((gated && first) || miss) ? current_info : info_r;
      tag_empty_r <= !(gated && first);

      close_r <= close_old || close_own || miss || close_part;
      close_info_r <= close_old ? info_r : close_part ? old_info_r : current_info;
      close_empty_r <= close_old ? old_untagged : miss;
      miss_r <= miss && !close_old;

      gaps_r <= gated ? popcount(~i_good) : '0;
      ovr_r <= gated ? popcount(i_good & i_ovr) : '0;
      partial_r <= gated && i_partial;
    end
  end

  // ===========================================================================
  // Stage 30: output, counts and report
  // ===========================================================================

  logic [COUNT_W-1:0] ovr_count_r;
  logic [COUNT_W-1:0] gap_count_r;
  logic [COUNT_W-1:0] mismatch_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ovr_count_r <= '0;
      gap_count_r <= '0;
      mismatch_count_r <= '0;
    end else if (first_r) begin
      ovr_count_r <= COUNT_W'(ovr_r);
      gap_count_r <= COUNT_W'(gaps_r);
      mismatch_count_r <= COUNT_W'(partial_r);
    end else if (gate_r) begin
      ovr_count_r <= add_sat(ovr_count_r, ovr_r);
      gap_count_r <= add_sat(gap_count_r, gaps_r);
      mismatch_count_r <= add_sat(mismatch_count_r, LANE_COUNT_W'(partial_r));
    end
  end

  logic [COUNT_W-1:0] report_ovr;
  logic [COUNT_W-1:0] report_gaps;

  assign report_ovr  = close_empty_r ? '0 : ovr_count_r;
  assign report_gaps = close_empty_r ? '0 : gap_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_data <= '0;
      o_gate <= 1'b0;
      o_tag <= '0;
      o_tag_empty <= 1'b0;
      o_report <= '0;
    end else begin
      o_data <= data_r;
      o_gate <= gate_r;
      o_tag <= tag_r;
      o_tag_empty <= tag_r.valid && tag_empty_r;
      o_report.valid <= close_r;
      o_report.info <= close_info_r;
      o_report.overrange <= report_ovr;
      o_report.gaps <= report_gaps;
    end
  end

  // ===========================================================================
  // Log entries, one per clock
  // ===========================================================================

  localparam int KINDS = 3;
  localparam int KIND_OVR = 0;
  localparam int KIND_GAP = 1;
  localparam int KIND_MISMATCH = 2;

  logic       [  KINDS-1:0] pending_r;
  logic       [  KINDS-1:0] pending_nxt;
  logic       [COUNT_W-1:0] pending_count_r [KINDS];
  logic       [PULSE_W-1:0] pending_pulse_r;
  logic       [  KINDS-1:0] wanted;
  logic       [  KINDS-1:0] source;
  log_evt_t                 log_nxt;
  count_evt_t               strobes_nxt;

  localparam log_code_e KIND_CODE[KINDS] = '{LOG_OVERRANGE, LOG_GAP, LOG_LANE_MISMATCH};

  logic [COUNT_W-1:0] close_count[KINDS];

  assign close_count[KIND_OVR] = report_ovr;
  assign close_count[KIND_GAP] = report_gaps;
  assign close_count[KIND_MISMATCH] = mismatch_count_r;
  assign wanted = {mismatch_count_r != '0, report_gaps != '0, report_ovr != '0};

  always_comb begin
    log_nxt = '0;
    source = (close_r && !close_empty_r) ? wanted : pending_r;
    pending_nxt = source;

    if (close_r && miss_r) begin
      log_nxt.valid = 1'b1;
      log_nxt.code  = LOG_ENVELOPE_MISS;
      log_nxt.pulse = close_info_r.pulse;
      pending_nxt   = pending_r;
    end else begin
      for (int kind = KINDS - 1; kind >= 0; kind--) begin
        if (source[kind]) begin
          log_nxt.valid = 1'b1;
          log_nxt.code  = KIND_CODE[kind];
          log_nxt.pulse = close_r ? close_info_r.pulse : pending_pulse_r;
          log_nxt.info  = 32'(close_r ? close_count[kind] : pending_count_r[kind]);
          pending_nxt   = source & ~(KINDS'(1) << kind);
        end
      end
    end
  end

  always_comb begin
    strobes_nxt = '0;
    strobes_nxt[CNT_OVR_PULSES] = close_r && (report_ovr != '0);
    strobes_nxt[CNT_GAP_PULSES] = close_r && (report_gaps != '0);
    strobes_nxt[CNT_ENV_MISSING] = close_r && miss_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      pending_pulse_r <= '0;
      for (int kind = 0; kind < KINDS; kind++) begin
        pending_count_r[kind] <= '0;
      end
      o_log   <= '0;
      o_count <= '0;
    end else begin
      pending_r <= pending_nxt;
      if (close_r && !close_empty_r) begin
        pending_pulse_r <= close_info_r.pulse;
        for (int kind = 0; kind < KINDS; kind++) begin
          pending_count_r[kind] <= close_count[kind];
        end
      end
      o_log   <= log_nxt;
      o_count <= strobes_nxt;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.valid && !cmd_join |-> (state_r == ST_IDLE) || (state_r == ST_CLOSE)
  );

  a_cw_one_change :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.valid |-> (state_r != ST_CW_NEXT) && (state_r != ST_CW_STOP)
  );

  a_cw_stop_placed :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> !i_cmd.valid && (state_r != ST_CW_NEXT) && (state_r != ST_DELAY)
  );

  a_cw_gate_stays_open :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_CW_OPEN) && !stop_take |-> gated
  );

  a_log_drained :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (close_r && !close_empty_r) |-> (pending_r == '0)
  );

  a_tag_with_gate :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tag.valid && !o_tag_empty) |-> o_gate
  );

  a_zero_outside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_gate |-> (o_data == '0));
`endif

endmodule
