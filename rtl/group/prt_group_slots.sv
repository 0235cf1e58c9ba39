// =============================================================================
// prt_group_slots.sv : weight and moment products, slot accumulators
// =============================================================================

module prt_group_slots
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int LANES_IN = 2,
    parameter int CHANNELS = channels(BUILD),
    parameter int ACC_W = 36,
    parameter int MOMENT_ACC_W = 44,
    parameter int MOMENT_LOW_W = 28
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Stage 1 input, registered by the parent
    input logic [LANES_IN-1:0][   FRAC_KEY_W-1:0]                i_frac,
    input logic [LANES_IN-1:0][ MAX_CHANNELS-1:0][CONTRIB_W-1:0] i_re,
    input logic [LANES_IN-1:0][ MAX_CHANNELS-1:0][CONTRIB_W-1:0] i_im,
    input logic [LANES_IN-1:0][      ALPHA_W-1:0]                i_alpha,
    input logic [LANES_IN-1:0][BETA_OFFSET_W-1:0]                i_beta_offset,

    // Slot decision from the matcher, aligned with stage 2
    input logic [LANES_IN-1:0]                  i_enable,
    input logic [LANES_IN-1:0][TAP_INDEX_W-1:0] i_slot,
    input logic [LANES_IN-1:0]                  i_drop,

    // Accumulators, indexed [slot][channel][weight][component]
    output logic signed [       ACC_W-1:0] o_acc          [TAPS][CHANNELS][2][2],
    output logic signed [MOMENT_ACC_W-1:0] o_moment_acc   [TAPS][CHANNELS][3][2],
    output logic                           o_moment_carry [TAPS][CHANNELS][3][2],
    output logic        [            31:0] o_dropped_power
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int WEIGHTS = 2;
  localparam int PARTS = 2;
  localparam int FRAC_PROD_W = CONTRIB_W + FRAC_KEY_W;
  localparam int PROD_W = FRAC_PROD_W + 1;
  localparam int ROUND_SHIFT = 12;
  localparam int ROUND_W = 24;
  localparam int PAIR_W = ROUND_W + 1;
  localparam int SQUARE_W = 2 * CONTRIB_W;
  localparam int POWER_SHIFT = 12;
  localparam int POWER_W = SQUARE_W - POWER_SHIFT;
  localparam int POWER_PAIR_W = POWER_W + 1;
  localparam int DROPPED_POWER_W = 32;
  localparam int MOMENTS = 3;
  localparam int ALPHA_PROD_W = ALPHA_W + CONTRIB_W;
  localparam int ALPHA_SHIFT = 17;
  localparam int RATE_TERM_W = ALPHA_PROD_W - ALPHA_SHIFT;
  localparam int BETA_PROD_W = BETA_OFFSET_W + 1 + ROUND_W;
  localparam int BETA_SHIFT = 7;
  localparam int PHASE_TERM_W = BETA_PROD_W - BETA_SHIFT;
  localparam int MOMENT_TERM_W = (RATE_TERM_W > PHASE_TERM_W) ? RATE_TERM_W : PHASE_TERM_W;
  localparam int MOMENT_PAIR_W = MOMENT_TERM_W + 1;
  localparam int MOMENT_HIGH_W = MOMENT_ACC_W - MOMENT_LOW_W;
  localparam int MOMENT_C = 0;
  localparam int MOMENT_B0 = 1;

  // The pair sum and the adder select are written for two lanes
  if (LANES_IN != 2) begin : g_lanes_check
    $error("prt_group takes exactly two contribution lanes");
  end

  // ===========================================================================
  // Stage 1: products a·f and squares
  // ===========================================================================

  // The key fraction is signed and reaches beyond [0, 1) for members keyed
  // one sample on, so both weights can leave [0, 1].

  logic signed [  FRAC_PROD_W-1:0] s1_frac_prod_r  [LANES_IN] [CHANNELS] [PARTS];
  logic signed [    CONTRIB_W-1:0] s1_amp_r        [LANES_IN] [CHANNELS] [PARTS];
  logic        [     SQUARE_W-1:0] s1_square_r     [LANES_IN] [   PARTS];
  logic signed [      ALPHA_W-1:0] s1_alpha_r      [LANES_IN];
  logic        [BETA_OFFSET_W-1:0] s1_beta_offset_r[LANES_IN];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        s1_amp_r[lane][ch][0] <= $signed(i_re[lane][ch]);
        s1_amp_r[lane][ch][1] <= $signed(i_im[lane][ch]);
        s1_frac_prod_r[lane][ch][0] <= FRAC_PROD_W'($signed(
            i_re[lane][ch]
        ) * $signed(
            i_frac[lane]
        ));
        s1_frac_prod_r[lane][ch][1] <= FRAC_PROD_W'($signed(
            i_im[lane][ch]
        ) * $signed(
            i_frac[lane]
        ));
      end

      s1_square_r[lane][0] <= SQUARE_W'($signed(i_re[lane][0]) * $signed(i_re[lane][0]));
      s1_square_r[lane][1] <= SQUARE_W'($signed(i_im[lane][0]) * $signed(i_im[lane][0]));
      s1_alpha_r[lane] <= $signed(i_alpha[lane]);
      s1_beta_offset_r[lane] <= i_beta_offset[lane];
    end
  end

  // ===========================================================================
  // Stage 2: rounded weight products and power terms
  // ===========================================================================

  // The weight products are rounded here, one stage early, so that the phase
  // moment products of stage 3 can start from them.
  logic signed [      ROUND_W-1:0] s2_round_r      [LANES_IN] [CHANNELS][WEIGHTS] [PARTS];
  logic signed [    CONTRIB_W-1:0] s2_amp_r        [LANES_IN] [CHANNELS][  PARTS];
  logic        [      POWER_W-1:0] s2_power_r      [LANES_IN];
  logic signed [      ALPHA_W-1:0] s2_alpha_r      [LANES_IN];
  logic        [BETA_OFFSET_W-1:0] s2_beta_offset_r[LANES_IN];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int part = 0; part < PARTS; part++) begin
          s2_round_r[lane][ch][0][part] <= ROUND_W'(
            ((PROD_W'(s1_amp_r[lane][ch][part]) <<< DELAY_FRAC_W)
             - PROD_W'(s1_frac_prod_r[lane][ch][part]) + PROD_W'(1 << (ROUND_SHIFT - 1)))
            >>> ROUND_SHIFT);
          s2_round_r[lane][ch][1][part] <= ROUND_W'(
            (PROD_W'(s1_frac_prod_r[lane][ch][part]) + PROD_W'(1 << (ROUND_SHIFT - 1)))
            >>> ROUND_SHIFT);
        end
      end

      s2_amp_r[lane] <= s1_amp_r[lane];
      s2_alpha_r[lane] <= s1_alpha_r[lane];
      s2_beta_offset_r[lane] <= s1_beta_offset_r[lane];
      s2_power_r[lane] <= POWER_W'(
        ((SQUARE_W + 1)'(s1_square_r[lane][0]) + (SQUARE_W + 1)'(s1_square_r[lane][1]))
        >> POWER_SHIFT);
    end
  end

  // ===========================================================================
  // Stage 3: moment products and dropped power terms
  // ===========================================================================

  logic signed [ROUND_W-1:0] s3_round_r[LANES_IN][CHANNELS][WEIGHTS][PARTS];
  logic signed [MOMENT_TERM_W-1:0] s3_moment_r[LANES_IN][CHANNELS][MOMENTS][PARTS];
  logic [LANES_IN-1:0] s3_enable_r;
  logic [LANES_IN-1:0][TAP_INDEX_W-1:0] s3_slot_r;
  logic [POWER_PAIR_W-1:0] s3_power_r;

  // Each rounding constant is added inside its product, which keeps the
  // round-half-up of the specification at the cost of one more addend.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int part = 0; part < PARTS; part++) begin
          s3_moment_r[lane][ch][MOMENT_C][part] <= MOMENT_TERM_W'(
            (ALPHA_PROD_W'(s2_alpha_r[lane]) * ALPHA_PROD_W'(s2_amp_r[lane][ch][part])
             + ALPHA_PROD_W'(1 << (ALPHA_SHIFT - 1)))
            >>> ALPHA_SHIFT);
          for (int weight = 0; weight < WEIGHTS; weight++) begin
            s3_moment_r[lane][ch][MOMENT_B0+weight][part] <=
                MOMENT_TERM_W'((BETA_PROD_W'($signed({1'b0, s2_beta_offset_r[lane]})) *
                                BETA_PROD_W'(s2_round_r[lane][ch][weight][part]) +
                                BETA_PROD_W'(1 << (BETA_SHIFT - 1))) >>> BETA_SHIFT);
          end
        end
      end
    end

    s3_round_r <= s2_round_r;
    s3_slot_r <= i_slot;
    s3_power_r <= (i_drop[0] ? POWER_PAIR_W'(s2_power_r[0]) : '0)
                  + (i_drop[1] ? POWER_PAIR_W'(s2_power_r[1]) : '0);
  end

  // ===========================================================================
  // Stage 4: pair sum, adder selection, dropped power
  // ===========================================================================

  logic signed [ROUND_W-1:0] s4_single_r[LANES_IN][CHANNELS][WEIGHTS][PARTS];
  logic signed [PAIR_W-1:0] s4_pair_r[CHANNELS][WEIGHTS][PARTS];
  logic [LANES_IN-1:0][TAPS-1:0] s3_select;
  logic [LANES_IN-1:0][TAPS-1:0] s4_select[CHANNELS][WEIGHTS];
  logic [DROPPED_POWER_W-1:0] dropped_power_r;
  logic [DROPPED_POWER_W:0] dropped_power_sum;

  logic signed [MOMENT_TERM_W-1:0] s4_moment_single_r[LANES_IN][CHANNELS][MOMENTS][PARTS];
  logic signed [MOMENT_PAIR_W-1:0] s4_moment_pair_r[CHANNELS][MOMENTS][PARTS];
  logic [LANES_IN-1:0][TAPS-1:0] s4_moment_select[CHANNELS][MOMENTS];

  always_ff @(posedge i_clk) begin
    s4_single_r <= s3_round_r;
    s4_moment_single_r <= s3_moment_r;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int weight = 0; weight < WEIGHTS; weight++) begin
          s4_pair_r[ch][weight][part] <= PAIR_W'(s3_round_r[0][ch][weight][part])
                                         + PAIR_W'(s3_round_r[1][ch][weight][part]);
        end
        for (int moment = 0; moment < MOMENTS; moment++) begin
          s4_moment_pair_r[ch][moment][part] <= MOMENT_PAIR_W'(s3_moment_r[0][ch][moment][part])
                                                + MOMENT_PAIR_W'(s3_moment_r[1][ch][moment][part]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_enable_r <= '0;
    end else begin
      s3_enable_r <= i_enable;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int slot = 0; slot < TAPS; slot++) begin
        s3_select[lane][slot] = s3_enable_r[lane] && (s3_slot_r[lane] == TAP_INDEX_W'(slot));
      end
    end
  end

  // One copy of the select per channel and term keeps the fan-out into the
  // accumulators local. The copies are kept apart, because synthesis would
  // otherwise join equal registers and restore the long nets.
  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_select
    for (genvar weight = 0; weight < WEIGHTS; weight++) begin : g_copy
      (* keep *) logic [LANES_IN-1:0][TAPS-1:0] select_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          select_r <= '0;
        end else begin
          select_r <= s3_select;
        end
      end

      assign s4_select[ch][weight] = select_r;
    end

    for (genvar moment = 0; moment < MOMENTS; moment++) begin : g_moment_copy
      (* keep *) logic [LANES_IN-1:0][TAPS-1:0] select_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          select_r <= '0;
        end else begin
          select_r <= s3_select;
        end
      end

      assign s4_moment_select[ch][moment] = select_r;
    end
  end

  assign dropped_power_sum = (DROPPED_POWER_W + 1)'(dropped_power_r)
                             + (DROPPED_POWER_W + 1)'(s3_power_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      dropped_power_r <= '0;
    end else if (dropped_power_sum[DROPPED_POWER_W]) begin
      dropped_power_r <= '1;
    end else begin
      dropped_power_r <= dropped_power_sum[DROPPED_POWER_W-1:0];
    end
  end

  assign o_dropped_power = dropped_power_r;

  // ===========================================================================
  // Stage 5: accumulators
  // ===========================================================================

  // Every accumulator has its own adder and is read and written in the same
  // clock, so hits on one slot in consecutive clocks need no forwarding here.
  logic signed [ACC_W-1:0] acc_r[TAPS][CHANNELS][WEIGHTS][PARTS];

  for (genvar slot = 0; slot < TAPS; slot++) begin : g_slot
    for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_ch
      for (genvar weight = 0; weight < WEIGHTS; weight++) begin : g_weight
        for (genvar part = 0; part < PARTS; part++) begin : g_part
          logic signed [ACC_W-1:0] addend;

          always_comb begin
            unique case ({
              s4_select[ch][weight][1][slot], s4_select[ch][weight][0][slot]
            })
              2'b11:   addend = ACC_W'(s4_pair_r[ch][weight][part]);
              2'b10:   addend = ACC_W'(s4_single_r[1][ch][weight][part]);
              2'b01:   addend = ACC_W'(s4_single_r[0][ch][weight][part]);
              default: addend = '0;
            endcase
          end

          always_ff @(posedge i_clk) begin
            if (i_clear) begin
              acc_r[slot][ch][weight][part] <= '0;
            end else if (s4_select[ch][weight][0][slot] || s4_select[ch][weight][1][slot]) begin
              acc_r[slot][ch][weight][part] <= acc_r[slot][ch][weight][part] + addend;
            end
          end

          assign o_acc[slot][ch][weight][part] = acc_r[slot][ch][weight][part];
        end
      end
    end
  end

  // Moments in the same form, with wider accumulators. A 44-bit add does not
  // fit the clock behind the select, so each is split at bit 28 and the carry
  // of the low part enters the high part one clock later. The set write adds
  // a carry that is still pending.
  logic        [ MOMENT_LOW_W-1:0] moment_low_r  [TAPS][CHANNELS][MOMENTS][PARTS];
  logic signed [MOMENT_HIGH_W-1:0] moment_high_r [TAPS][CHANNELS][MOMENTS][PARTS];
  logic                            moment_carry_r[TAPS][CHANNELS][MOMENTS][PARTS];

  for (genvar slot = 0; slot < TAPS; slot++) begin : g_moment_slot
    for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_ch
      for (genvar moment = 0; moment < MOMENTS; moment++) begin : g_moment
        for (genvar part = 0; part < PARTS; part++) begin : g_part
          logic signed [MOMENT_PAIR_W-1:0] addend;
          logic        [   MOMENT_LOW_W:0] low_sum;
          logic                            selected;

          assign selected = s4_moment_select[ch][moment][0][slot]
                            || s4_moment_select[ch][moment][1][slot];

          always_comb begin
            unique case ({
              s4_moment_select[ch][moment][1][slot], s4_moment_select[ch][moment][0][slot]
            })
              2'b11:   addend = s4_moment_pair_r[ch][moment][part];
              2'b10:   addend = MOMENT_PAIR_W'(s4_moment_single_r[1][ch][moment][part]);
              2'b01:   addend = MOMENT_PAIR_W'(s4_moment_single_r[0][ch][moment][part]);
              default: addend = '0;
            endcase
          end

          assign low_sum = (MOMENT_LOW_W + 1)'(moment_low_r[slot][ch][moment][part])
                           + (MOMENT_LOW_W + 1)'(addend[MOMENT_LOW_W-1:0]);

          always_ff @(posedge i_clk) begin
            if (i_clear) begin
              moment_low_r[slot][ch][moment][part]   <= '0;
              moment_high_r[slot][ch][moment][part]  <= '0;
              moment_carry_r[slot][ch][moment][part] <= 1'b0;
            end else if (selected || moment_carry_r[slot][ch][moment][part]) begin
              moment_low_r[slot][ch][moment][part] <= low_sum[MOMENT_LOW_W-1:0];
              moment_carry_r[slot][ch][moment][part] <= low_sum[MOMENT_LOW_W];
              moment_high_r[slot][ch][moment][part] <= moment_high_r[slot][ch][moment][part]
                  + MOMENT_HIGH_W'(addend >>> MOMENT_LOW_W)
                  + MOMENT_HIGH_W'(moment_carry_r[slot][ch][moment][part]);
            end
          end

          assign o_moment_acc[slot][ch][moment][part] = {
            moment_high_r[slot][ch][moment][part], moment_low_r[slot][ch][moment][part]
          };
          assign o_moment_carry[slot][ch][moment][part] = moment_carry_r[slot][ch][moment][part];
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES_IN; lane++) begin : g_lane_checks
    a_slot_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(s4_select[0][0][lane]));
  end

  for (genvar ch = 0; ch < CHANNELS; ch++) begin : g_copy_checks
    for (genvar weight = 0; weight < WEIGHTS; weight++) begin : g_weight
      a_select_copy :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_select[ch][weight] == s4_select[0][0]);
    end

    for (genvar moment = 0; moment < MOMENTS; moment++) begin : g_moment
      a_select_copy :
      assert property (
        @(posedge i_clk) disable iff (!i_rst_n)
        s4_moment_select[ch][moment] == s4_select[0][0]
      );
    end
  end

  a_enable_drop_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_enable & i_drop) == '0);

  a_clear_idle :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_clear |-> (i_enable == '0) && (s3_enable_r == '0) && (s4_select[0][0] == '0)
  );
`endif

endmodule
