// =============================================================================
// prt_group.sv : delay grouper and coefficient set queue
// =============================================================================

module prt_group
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Set control
    input  pulse_cmd_t                   i_compute,
    input  logic       [BIN_SHIFT_W-1:0] i_rate_bin_shift,
    input  contrib_t   [            1:0] i_contrib,
    input  logic                         i_set_end,
    input  logic                         i_flush,
    output logic                         o_busy,

    // Set queue, read by the taps
    output logic                          o_setq_valid,
    output set_header_t                   o_setq_header,
    input  logic                          i_setq_rd_en,
    input  logic        [TAP_INDEX_W-1:0] i_setq_rd_slot,
    output slot_t                         o_setq_rd_data,
    input  logic                          i_setq_pop,
    output logic        [            3:0] o_setq_count,

    // Set report and counters
    output logic        o_set_done,
    output set_header_t o_set_header,
    output count_evt_t  o_count
);

  // ===========================================================================
  // Parameters
  // ===========================================================================

  localparam int CHANNELS = channels(BUILD);
  localparam int LANES_IN = 2;
  localparam int TAP_DELAY_MAX = tap_delay_max(BUILD);
  localparam int ACC_W = 36;
  localparam int ACC_ROUND_SHIFT = 4;
  localparam int ACC_SHIFTED_W = ACC_W + 1 - ACC_ROUND_SHIFT;
  localparam int MOMENT_ACC_W = 44;
  localparam int MOMENT_LOW_W = 28;
  localparam int MOMENTS = 3;
  localparam int COUNT_FIELD_W = 12;
  localparam int DRAIN_CLOCKS = 4;
  localparam int ISSUE_W = TAP_INDEX_W + 1;
  localparam int ROW_VALUES = CHANNELS * 4 + CHANNELS * MOMENTS * 2;
  localparam int ROW_SAT_W = $clog2(ROW_VALUES + 1);
  localparam logic signed [ACC_SHIFTED_W-1:0] COEF_MAX = ACC_SHIFTED_W'((1 << (COEF_W - 1)) - 1);
  localparam logic signed [ACC_SHIFTED_W-1:0] COEF_MIN = -ACC_SHIFTED_W'(1 << (COEF_W - 1));
  localparam logic signed [MOMENT_ACC_W-1:0] MOMENT_MAX = MOMENT_ACC_W'((64'(1) << (MOMENT_W - 1)) - 1);
  localparam logic signed [MOMENT_ACC_W-1:0] MOMENT_MIN = -MOMENT_ACC_W'(64'(1) << (MOMENT_W - 1));

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_COLLECT = 2'd1,
    ST_DRAIN   = 2'd2,
    ST_WRITE   = 2'd3
  } state_e;

  // ===========================================================================
  // Set state
  // ===========================================================================

  state_e                          state_r;
  state_e                          state_nxt;
  logic                            clear;
  logic        [              1:0] drain_r;
  logic                            drain_done;
  logic                            queue_full;
  logic                            commit;
  pulse_info_t                     info_r;
  logic        [BETA_OFFSET_W-1:0] bin_mask_r;

  assign clear = i_compute.valid && (state_r == ST_IDLE);
  assign drain_done = (state_r == ST_DRAIN) && (drain_r == 2'(DRAIN_CLOCKS - 1));

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      ST_IDLE: begin
        if (i_compute.valid) begin
          state_nxt = ST_COLLECT;
        end
      end
      ST_COLLECT: begin
        if (i_set_end) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drain_done) begin
          state_nxt = queue_full ? ST_IDLE : ST_WRITE;
        end
      end
      ST_WRITE: begin
        if (commit) begin
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      drain_r <= '0;
    end else begin
      state_r <= state_nxt;
      drain_r <= (state_r == ST_DRAIN) ? drain_r + 1'b1 : '0;
    end
  end

  // The mask keeps 16 bits, so a shift above the largest acts as the largest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_r <= '0;
      bin_mask_r <= '0;
    end else if (clear) begin
      info_r <= i_compute.info;
      bin_mask_r <= BETA_OFFSET_W'((32'(1) << i_rate_bin_shift) - 1);
    end
  end

  assign o_busy = (state_r != ST_IDLE);

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic [LANES_IN-1:0]                                   in_valid_r;
  logic [LANES_IN-1:0]                                   in_out_of_window_r;
  logic [LANES_IN-1:0][  DELAY_INT_W-1:0]                in_delay_r;
  logic [LANES_IN-1:0][   FRAC_KEY_W-1:0]                in_frac_r;
  logic [LANES_IN-1:0][ MAX_CHANNELS-1:0][CONTRIB_W-1:0] in_re_r;
  logic [LANES_IN-1:0][ MAX_CHANNELS-1:0][CONTRIB_W-1:0] in_im_r;
  logic [LANES_IN-1:0][      ALPHA_W-1:0]                in_alpha_r;
  logic [LANES_IN-1:0][       BETA_W-1:0]                in_beta_ref_r;
  logic [LANES_IN-1:0][BETA_OFFSET_W-1:0]                in_beta_offset_r;
  logic [LANES_IN-1:0][      CROSS_W-1:0]                in_crossing_r;
  logic [LANES_IN-1:0]                                   in_down_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES_IN; lane++) begin
        in_valid_r[lane] <= i_contrib[lane].valid && (state_r == ST_COLLECT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      if (i_contrib[lane].valid) begin
        in_out_of_window_r[lane] <= i_contrib[lane].out_of_window;
        in_delay_r[lane] <= i_contrib[lane].delay_int;
        in_frac_r[lane] <= i_contrib[lane].delay_frac;
        in_re_r[lane] <= i_contrib[lane].re;
        in_im_r[lane] <= i_contrib[lane].im;
        in_alpha_r[lane] <= i_contrib[lane].alpha;
        in_beta_ref_r[lane] <= i_contrib[lane].beta & ~BETA_W'(bin_mask_r);
        in_beta_offset_r[lane] <= i_contrib[lane].beta[BETA_OFFSET_W-1:0] & bin_mask_r;
        in_crossing_r[lane] <= i_contrib[lane].crossing;
        in_down_r[lane] <= (i_contrib[lane].crossing != CROSS_NONE)
                           && i_contrib[lane].alpha[ALPHA_W-1];
      end
    end
  end

  // ===========================================================================
  // Match and accumulate
  // ===========================================================================

  logic        [    LANES_IN-1:0]                  match_enable;
  logic        [    LANES_IN-1:0][TAP_INDEX_W-1:0] match_slot;
  logic        [    LANES_IN-1:0]                  match_drop;
  logic        [        TAPS-1:0]                  tag_valid;
  logic        [        TAPS-1:0][TAP_DELAY_W-1:0] tag;
  logic        [        TAPS-1:0][     BETA_W-1:0] tag_beta;
  logic        [        TAPS-1:0][    CROSS_W-1:0] tag_crossing;
  logic        [        TAPS-1:0][    ALPHA_W-1:0] tag_alpha;
  logic        [        TAPS-1:0][  MEMBERS_W-1:0] members;
  logic signed [       ACC_W-1:0]                  acc           [TAPS][CHANNELS][      2][2];
  logic signed [MOMENT_ACC_W-1:0]                  moment_acc    [TAPS][CHANNELS][MOMENTS][2];
  logic                                            moment_carry  [TAPS][CHANNELS][MOMENTS][2];
  logic        [            31:0]                  dropped_power;

  prt_group_match #(
      .BUILD        (BUILD),
      .LANES_IN     (LANES_IN),
      .TAP_DELAY_MAX(TAP_DELAY_MAX)
  ) u_match (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_valid        (in_valid_r),
      .i_out_of_window(in_out_of_window_r),
      .i_delay        (in_delay_r),
      .i_beta_ref     (in_beta_ref_r),
      .i_crossing     (in_crossing_r),
      .i_down         (in_down_r),
      .i_alpha        (in_alpha_r),
      .o_enable       (match_enable),
      .o_slot         (match_slot),
      .o_drop         (match_drop),
      .o_tag_valid    (tag_valid),
      .o_tag          (tag),
      .o_tag_beta     (tag_beta),
      .o_tag_crossing (tag_crossing),
      .o_tag_alpha    (tag_alpha),
      .o_members      (members)
  );

  prt_group_slots #(
      .BUILD       (BUILD),
      .LANES_IN    (LANES_IN),
      .CHANNELS    (CHANNELS),
      .ACC_W       (ACC_W),
      .MOMENT_ACC_W(MOMENT_ACC_W),
      .MOMENT_LOW_W(MOMENT_LOW_W)
  ) u_slots (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (clear),
      .i_frac         (in_frac_r),
      .i_re           (in_re_r),
      .i_im           (in_im_r),
      .i_alpha        (in_alpha_r),
      .i_beta_offset  (in_beta_offset_r),
      .i_enable       (match_enable),
      .i_slot         (match_slot),
      .i_drop         (match_drop),
      .o_acc          (acc),
      .o_moment_acc   (moment_acc),
      .o_moment_carry (moment_carry),
      .o_dropped_power(dropped_power)
  );

  // ===========================================================================
  // Header counts
  // ===========================================================================

  logic [COUNT_FIELD_W-1:0] contributions_r;
  logic [COUNT_FIELD_W-1:0] dropped_r;
  logic [COUNT_FIELD_W-1:0] saturations_r;
  logic [    ROW_SAT_W-1:0] row_saturations;
  logic [    ROW_SAT_W-1:0] word_saturations_r;
  logic [COUNT_FIELD_W-1:0] set_saturations;
  logic                     write_en;

  function automatic logic [COUNT_FIELD_W-1:0] add_saturate(input logic [COUNT_FIELD_W-1:0] count,
                                                            input logic [ROW_SAT_W-1:0] increment);
    logic [COUNT_FIELD_W:0] sum;
    sum = (COUNT_FIELD_W + 1)'(count) + (COUNT_FIELD_W + 1)'(increment);
    return sum[COUNT_FIELD_W] ? '1 : sum[COUNT_FIELD_W-1:0];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      contributions_r <= '0;
      dropped_r <= '0;
      saturations_r <= '0;
    end else begin
      contributions_r <= add_saturate(
          contributions_r, ROW_SAT_W'(in_valid_r[0]) + ROW_SAT_W'(in_valid_r[1])
      );
      dropped_r <= add_saturate(dropped_r, ROW_SAT_W'(match_drop[0]) + ROW_SAT_W'(match_drop[1]));
      if (write_en) begin
        saturations_r <= add_saturate(saturations_r, word_saturations_r);
      end
    end
  end

  // ===========================================================================
  // Set write
  // ===========================================================================

  logic                           advance;
  logic        [     ISSUE_W-1:0] issue_r;
  logic                           issuing;
  logic                           row_valid_r;
  logic        [ TAP_INDEX_W-1:0] row_slot_r;
  logic                           row_tag_valid_r;
  logic        [ TAP_DELAY_W-1:0] row_tag_r;
  logic        [      BETA_W-1:0] row_tag_beta_r;
  logic        [     CROSS_W-1:0] row_crossing_r;
  logic        [     ALPHA_W-1:0] row_alpha_r;
  logic        [   MEMBERS_W-1:0] row_members_r;
  logic signed [       ACC_W-1:0] row_acc_r       [CHANNELS][      2][2];
  logic signed [MOMENT_ACC_W-1:0] row_moment_r    [CHANNELS][MOMENTS][2];
  logic                           row_carry_r     [CHANNELS][MOMENTS][2];
  logic                           word_valid_r;
  logic        [ TAP_INDEX_W-1:0] word_slot_r;
  slot_t                          word;
  slot_t                          word_r;
  set_header_t                    header;

  // The queue RAM has one port and the taps read without a ready, so the
  // whole write sequence holds in any clock with a read.
  assign advance = !i_setq_rd_en;
  assign issuing = (state_r == ST_WRITE) && (issue_r < ISSUE_W'(TAPS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= '0;
      row_valid_r <= 1'b0;
      word_valid_r <= 1'b0;
    end else if (state_r != ST_WRITE) begin
      issue_r <= '0;
      row_valid_r <= 1'b0;
      word_valid_r <= 1'b0;
    end else if (advance) begin
      issue_r <= issue_r + ISSUE_W'(issuing);
      row_valid_r <= issuing;
      word_valid_r <= row_valid_r;
    end
  end

  // Slot row select
  always_ff @(posedge i_clk) begin
    if (advance && issuing) begin
      row_slot_r <= issue_r[TAP_INDEX_W-1:0];
      row_tag_valid_r <= tag_valid[issue_r[TAP_INDEX_W-1:0]];
      row_tag_r <= tag[issue_r[TAP_INDEX_W-1:0]];
      row_tag_beta_r <= tag_beta[issue_r[TAP_INDEX_W-1:0]];
      row_crossing_r <= tag_crossing[issue_r[TAP_INDEX_W-1:0]];
      row_alpha_r <= tag_alpha[issue_r[TAP_INDEX_W-1:0]];
      row_members_r <= members[issue_r[TAP_INDEX_W-1:0]];
      row_acc_r <= acc[issue_r[TAP_INDEX_W-1:0]];
      row_moment_r <= moment_acc[issue_r[TAP_INDEX_W-1:0]];
      row_carry_r <= moment_carry[issue_r[TAP_INDEX_W-1:0]];
    end
  end

  // Round and saturate
  always_comb begin
    logic signed [          ACC_W:0] biased;
    logic signed [ACC_SHIFTED_W-1:0] shifted;
    logic signed [       COEF_W-1:0] coef    [      2][2];
    logic signed [     MOMENT_W-1:0] moment  [MOMENTS][2];
    logic signed [ MOMENT_ACC_W-1:0] total;

    word = '0;
    row_saturations = '0;
    word.valid = row_tag_valid_r;
    word.delay = row_tag_valid_r ? row_tag_r : '0;
    word.beta_ref = row_tag_valid_r ? row_tag_beta_r : '0;
    word.crossing = row_tag_valid_r ? row_crossing_r : '0;
    word.alpha = row_tag_valid_r ? row_alpha_r : '0;
    word.members = row_tag_valid_r ? row_members_r : '0;

    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int weight = 0; weight < 2; weight++) begin
        for (int part = 0; part < 2; part++) begin
          biased = (ACC_W + 1)'(row_acc_r[ch][weight][part])
                   + (ACC_W + 1)'(1 << (ACC_ROUND_SHIFT - 1));
          shifted = ACC_SHIFTED_W'(biased >>> ACC_ROUND_SHIFT);
          if (shifted > COEF_MAX) begin
            coef[weight][part] = COEF_W'(COEF_MAX);
            row_saturations = row_saturations + 1'b1;
          end else if (shifted < COEF_MIN) begin
            coef[weight][part] = COEF_W'(COEF_MIN);
            row_saturations = row_saturations + 1'b1;
          end else begin
            coef[weight][part] = COEF_W'(shifted);
          end
        end
      end
      word.w0[ch].re = coef[0][0];
      word.w0[ch].im = coef[0][1];
      word.w1[ch].re = coef[1][0];
      word.w1[ch].im = coef[1][1];

      // Moments are saturated without rounding
      for (int term = 0; term < MOMENTS; term++) begin
        for (int part = 0; part < 2; part++) begin
          total = row_moment_r[ch][term][part]
                  + (MOMENT_ACC_W'(row_carry_r[ch][term][part]) << MOMENT_LOW_W);
          if (total > MOMENT_MAX) begin
            moment[term][part] = MOMENT_W'(MOMENT_MAX);
            row_saturations = row_saturations + 1'b1;
          end else if (total < MOMENT_MIN) begin
            moment[term][part] = MOMENT_W'(MOMENT_MIN);
            row_saturations = row_saturations + 1'b1;
          end else begin
            moment[term][part] = MOMENT_W'(total);
          end
        end
      end
      word.c[ch].re  = moment[0][0];
      word.c[ch].im  = moment[0][1];
      word.b0[ch].re = moment[1][0];
      word.b0[ch].im = moment[1][1];
      word.b1[ch].re = moment[2][0];
      word.b1[ch].im = moment[2][1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance && row_valid_r) begin
      word_slot_r <= row_slot_r;
      word_r <= word;
      word_saturations_r <= row_saturations;
    end
  end

  assign write_en = word_valid_r && advance;
  assign commit = write_en && (word_slot_r == TAP_INDEX_W'(TAPS - 1));

  // The last slot's saturations join the count in the commit clock
  assign set_saturations = add_saturate(saturations_r, word_saturations_r);

  always_comb begin
    header.info = info_r;
    header.contributions = contributions_r;
    header.dropped = dropped_r;
    header.dropped_power = dropped_power;
    header.coef_saturations = set_saturations;
  end

  // ===========================================================================
  // Set queue
  // ===========================================================================

  prt_set_queue #(
      .BUILD   (BUILD),
      .CHANNELS(CHANNELS)
  ) u_queue (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_flush),
      .i_wr_en        (write_en),
      .i_wr_slot      (word_slot_r),
      .i_wr_data      (word_r),
      .i_commit       (commit),
      .i_commit_header(header),
      .o_full         (queue_full),
      .o_valid        (o_setq_valid),
      .o_header       (o_setq_header),
      .i_rd_en        (i_setq_rd_en),
      .i_rd_slot      (i_setq_rd_slot),
      .o_rd_data      (o_setq_rd_data),
      .i_pop          (i_setq_pop),
      .o_count        (o_setq_count)
  );

  // ===========================================================================
  // Set report
  // ===========================================================================

  logic discard;

  assign discard = drain_done && queue_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_set_done <= 1'b0;
      o_set_header <= '0;
      o_count <= '0;
    end else begin
      o_set_done <= commit;
      if (commit) begin
        o_set_header <= header;
      end
      o_count <= '0;
      if (commit || discard) begin
        o_count[CNT_DROPPED]  <= (dropped_r != '0);
        o_count[CNT_COEF_SAT] <= commit && (set_saturations != '0);
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  int unsigned received_total;
  int unsigned accumulated_total;
  int unsigned dropped_total;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      received_total <= 0;
      accumulated_total <= 0;
      dropped_total <= 0;
    end else begin
      received_total <= received_total + 32'(in_valid_r[0]) + 32'(in_valid_r[1]);
      accumulated_total <= accumulated_total + 32'(match_enable[0]) + 32'(match_enable[1]);
      dropped_total <= dropped_total + 32'(match_drop[0]) + 32'(match_drop[1]);
    end
  end

  a_compute_idle :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_compute.valid |-> (state_r == ST_IDLE)
  );

  a_bin_shift_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_compute.valid |-> (i_rate_bin_shift <= BIN_SHIFT_W'(BIN_SHIFT_MAX))
  );

  a_contrib_in_set :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_contrib[0].valid || i_contrib[1].valid || i_set_end) |-> (state_r == ST_COLLECT)
  );

  a_every_contribution :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    drain_done |-> (received_total == accumulated_total + dropped_total)
  );

  // No member count can saturate while the total stays below its limit
  int unsigned members_total;

  always_comb begin
    members_total = 0;
    for (int slot = 0; slot < TAPS; slot++) begin
      members_total = members_total + 32'(members[slot]);
    end
  end

  a_members_total :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    drain_done && (accumulated_total < (1 << MEMBERS_W)) |-> (members_total == accumulated_total)
  );

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_done |-> !queue_full);

  a_flush_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |-> (state_r == ST_IDLE));

  a_write_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en |-> (state_r == ST_WRITE));
`endif

endmodule
