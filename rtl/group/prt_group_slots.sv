// =============================================================================
// prt_group_slots.sv : weight products and slot accumulators
// =============================================================================

module prt_group_slots
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int LANES_IN = 2,
    parameter int CHANNELS = channels(BUILD),
    parameter int ACC_W = 34
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // Stage 1 input, registered by the parent
    input logic [LANES_IN-1:0][DELAY_FRAC_W-1:0]                i_frac,
    input logic [LANES_IN-1:0][MAX_CHANNELS-1:0][CONTRIB_W-1:0] i_re,
    input logic [LANES_IN-1:0][MAX_CHANNELS-1:0][CONTRIB_W-1:0] i_im,

    // Slot decision from the matcher, aligned with stage 2
    input logic [LANES_IN-1:0]                  i_enable,
    input logic [LANES_IN-1:0][TAP_INDEX_W-1:0] i_slot,
    input logic [LANES_IN-1:0]                  i_drop,

    // Accumulators, indexed [slot][channel][weight][component]
    output logic signed [ACC_W-1:0] o_acc          [TAPS][CHANNELS][2][2],
    output logic        [     31:0] o_dropped_power
);

  // ===========================================================================
  // Word lengths
  // ===========================================================================

  localparam int WEIGHTS = 2;
  localparam int PARTS = 2;
  localparam int FRAC_PROD_W = CONTRIB_W + DELAY_FRAC_W;
  localparam int PROD_W = FRAC_PROD_W + 1;
  localparam int ROUND_SHIFT = 12;
  localparam int ROUND_W = PROD_W - ROUND_SHIFT;
  localparam int PAIR_W = ROUND_W + 1;
  localparam int SQUARE_W = 2 * CONTRIB_W;
  localparam int POWER_SHIFT = 12;
  localparam int POWER_W = SQUARE_W - POWER_SHIFT;
  localparam int POWER_PAIR_W = POWER_W + 1;
  localparam int DROPPED_POWER_W = 32;

  // The pair sum and the adder select are written for two lanes
  if (LANES_IN != 2) begin : g_lanes_check
    $error("prt_group takes exactly two contribution lanes");
  end

  // ===========================================================================
  // Stage 1: products a·f and squares
  // ===========================================================================

  logic signed [FRAC_PROD_W-1:0] s1_frac_prod_r[LANES_IN][CHANNELS] [PARTS];
  logic signed [  CONTRIB_W-1:0] s1_amp_r      [LANES_IN][CHANNELS] [PARTS];
  logic        [   SQUARE_W-1:0] s1_square_r   [LANES_IN][   PARTS];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        s1_amp_r[lane][ch][0] <= $signed(i_re[lane][ch]);
        s1_amp_r[lane][ch][1] <= $signed(i_im[lane][ch]);
        s1_frac_prod_r[lane][ch][0] <= FRAC_PROD_W'($signed(
            i_re[lane][ch]
        ) * $signed(
            {1'b0, i_frac[lane]}
        ));
        s1_frac_prod_r[lane][ch][1] <= FRAC_PROD_W'($signed(
            i_im[lane][ch]
        ) * $signed(
            {1'b0, i_frac[lane]}
        ));
      end

      s1_square_r[lane][0] <= SQUARE_W'($signed(i_re[lane][0]) * $signed(i_re[lane][0]));
      s1_square_r[lane][1] <= SQUARE_W'($signed(i_im[lane][0]) * $signed(i_im[lane][0]));
    end
  end

  // ===========================================================================
  // Stage 2: a·(1 - f) and power terms
  // ===========================================================================

  logic signed [ PROD_W-1:0] s2_prod_r [LANES_IN] [CHANNELS][WEIGHTS][PARTS];
  logic        [POWER_W-1:0] s2_power_r[LANES_IN];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int part = 0; part < PARTS; part++) begin
          s2_prod_r[lane][ch][0][part] <=
            (PROD_W'(s1_amp_r[lane][ch][part]) <<< DELAY_FRAC_W)
            - PROD_W'(s1_frac_prod_r[lane][ch][part]);
          s2_prod_r[lane][ch][1][part] <= PROD_W'(s1_frac_prod_r[lane][ch][part]);
        end
      end

      s2_power_r[lane] <= POWER_W'(
        ((SQUARE_W + 1)'(s1_square_r[lane][0]) + (SQUARE_W + 1)'(s1_square_r[lane][1]))
        >> POWER_SHIFT);
    end
  end

  // ===========================================================================
  // Stage 3: product rounding and dropped power terms
  // ===========================================================================

  logic signed [     ROUND_W-1:0]                  s3_round_r  [LANES_IN][CHANNELS][WEIGHTS][PARTS];
  logic        [    LANES_IN-1:0]                  s3_enable_r;
  logic        [    LANES_IN-1:0][TAP_INDEX_W-1:0] s3_slot_r;
  logic        [POWER_PAIR_W-1:0]                  s3_power_r;

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES_IN; lane++) begin
      for (int ch = 0; ch < CHANNELS; ch++) begin
        for (int weight = 0; weight < WEIGHTS; weight++) begin
          for (int part = 0; part < PARTS; part++) begin
            s3_round_r[lane][ch][weight][part] <= ROUND_W'(
              (s2_prod_r[lane][ch][weight][part] + PROD_W'(1 << (ROUND_SHIFT - 1)))
              >>> ROUND_SHIFT);
          end
        end
      end
    end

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

  always_ff @(posedge i_clk) begin
    s4_single_r <= s3_round_r;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int weight = 0; weight < WEIGHTS; weight++) begin
        for (int part = 0; part < PARTS; part++) begin
          s4_pair_r[ch][weight][part] <= PAIR_W'(s3_round_r[0][ch][weight][part])
                                         + PAIR_W'(s3_round_r[1][ch][weight][part]);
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

  // One copy of the select per channel and weight keeps the fan-out into the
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
