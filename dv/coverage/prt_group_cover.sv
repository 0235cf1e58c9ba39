// =============================================================================
// prt_group_cover.sv : grouper and set queue cover points
// =============================================================================

// The testbench lists its bind files ahead of the RTL package, so no package
// name is used here and the widths come from the bind.
module prt_group_cover #(
    parameter int DELAY_W     = 18,
    parameter int BIN_SHIFT_W = 5,
    parameter int BETA_W      = 28,
    parameter int MOMENT_W    = 32,
    parameter int MOMENTS     = 24,
    parameter int CROSS_W     = 4
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_compute,
    input logic        [     BIN_SHIFT_W-1:0] i_rate_bin_shift,
    input logic        [                 1:0] i_valid,
    input logic        [                 1:0] i_out_of_window,
    input logic        [         DELAY_W-1:0] i_delay_0,
    input logic        [         DELAY_W-1:0] i_delay_1,
    input logic        [         CROSS_W-1:0] i_crossing_0,
    input logic        [         CROSS_W-1:0] i_crossing_1,
    input logic signed [          BETA_W-1:0] i_beta_0,
    input logic signed [          BETA_W-1:0] i_beta_1,
    input logic                               i_slot_valid,
    input logic        [MOMENTS*MOMENT_W-1:0] i_slot_moments,
    input logic                               i_queued,
    input logic                               i_flush,
    input logic                               i_set_done,
    input logic                               i_set_empty,
    input logic                               i_set_dropped,
    input logic                               i_set_coef_sat,
    input logic                               i_queue_full,
    input logic                               i_pop
);

  // ===========================================================================
  // Previous clock
  // ===========================================================================

  logic [        1:0] valid_r;
  logic [DELAY_W-1:0] delay_0_r;
  logic [DELAY_W-1:0] delay_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= i_valid & ~i_out_of_window;
    end
    delay_0_r <= i_delay_0;
    delay_1_r <= i_delay_1;
  end

  // ===========================================================================
  // Rate bins of the set
  // ===========================================================================

  logic        [BIN_SHIFT_W-1:0] shift_r;
  logic signed [     BETA_W-1:0] bin_0;
  logic signed [     BETA_W-1:0] bin_1;
  logic signed [     BETA_W-1:0] bin_0_r;
  logic signed [     BETA_W-1:0] bin_1_r;
  logic signed [     BETA_W-1:0] beta_0_r;
  logic signed [     BETA_W-1:0] beta_1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
    end else if (i_compute) begin
      shift_r <= i_rate_bin_shift;
    end
    bin_0_r  <= bin_0;
    bin_1_r  <= bin_1;
    beta_0_r <= i_beta_0;
    beta_1_r <= i_beta_1;
  end

  assign bin_0 = i_beta_0 >>> shift_r;
  assign bin_1 = i_beta_1 >>> shift_r;

  logic [1:0] live;
  logic       equal_same_clock;
  logic       hit_previous;

  assign live = i_valid & ~i_out_of_window;
  assign equal_same_clock = &live && (i_delay_0 == i_delay_1);
  assign hit_previous = (live[0] && valid_r[0] && i_delay_0 == delay_0_r)
                     || (live[0] && valid_r[1] && i_delay_0 == delay_1_r)
                     || (live[1] && valid_r[0] && i_delay_1 == delay_0_r)
                     || (live[1] && valid_r[1] && i_delay_1 == delay_1_r);

  // Crossing index 0 marks a member keyed one sample on from its delay
  logic keyed_next_sample;

  assign keyed_next_sample = (live[0] && i_crossing_0 == '0) || (live[1] && i_crossing_1 == '0);

  logic other_bin_same_clock;
  logic other_bin_next;
  logic key_other_lane;

  assign other_bin_same_clock = &live && (i_delay_0 == i_delay_1) && (bin_0 != bin_1);
  assign other_bin_next = (live[0] && valid_r[0] && i_delay_0 == delay_0_r && bin_0 != bin_0_r)
                       || (live[0] && valid_r[1] && i_delay_0 == delay_1_r && bin_0 != bin_1_r)
                       || (live[1] && valid_r[0] && i_delay_1 == delay_0_r && bin_1 != bin_0_r)
                       || (live[1] && valid_r[1] && i_delay_1 == delay_1_r && bin_1 != bin_1_r);
  assign key_other_lane = (live[0] && valid_r[1] && i_delay_0 == delay_1_r && bin_0 == bin_1_r
                           && i_beta_0 != '0 && beta_1_r != '0)
                       || (live[1] && valid_r[0] && i_delay_1 == delay_0_r && bin_1 == bin_0_r
                           && i_beta_1 != '0 && beta_0_r != '0);

  // ===========================================================================
  // Moments read back at their clamp
  // ===========================================================================

  function automatic logic clamped(input logic signed [MOMENT_W-1:0] value);
    return value == {1'b0, {(MOMENT_W - 1) {1'b1}}} || value == {1'b1, {(MOMENT_W - 1) {1'b0}}};
  endfunction

  logic moment_clamped;

  always_comb begin
    moment_clamped = 1'b0;
    for (int index = 0; index < MOMENTS; index++) begin
      moment_clamped |= clamped(i_slot_moments[index*MOMENT_W+:MOMENT_W]);
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  group_equal_same_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) equal_same_clock);
  group_equal_then_next :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) equal_same_clock ##1 hit_previous);
  group_back_to_back_hit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) hit_previous);
  group_out_of_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_valid & i_out_of_window));
  group_flush_with_sets :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && i_queued);
  group_empty_set :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_done && i_set_empty);
  group_set_dropped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_dropped);
  group_set_coef_sat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_set_coef_sat);
  group_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_full);
  group_pop_with_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pop && i_set_done);
  group_other_bin_same_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) other_bin_same_clock);
  group_other_bin_next :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) other_bin_next);
  group_key_other_lane :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) key_other_lane);
  group_keyed_next_sample :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) keyed_next_sample);
  group_moment_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_valid && moment_clamped);

endmodule

bind prt_group prt_group_cover #(
    .DELAY_W    ($bits(i_contrib[0].delay_int)),
    .BIN_SHIFT_W($bits(i_rate_bin_shift)),
    .BETA_W     ($bits(i_contrib[0].beta)),
    .MOMENT_W   ($bits(o_setq_rd_data.c[0].re)),
    .MOMENTS    (6 * $size(o_setq_rd_data.c)),
    .CROSS_W    ($bits(i_contrib[0].crossing))
) group_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_compute       (i_compute.valid),
    .i_rate_bin_shift(i_rate_bin_shift),
    .i_valid         ({i_contrib[1].valid, i_contrib[0].valid}),
    .i_out_of_window ({i_contrib[1].out_of_window, i_contrib[0].out_of_window}),
    .i_delay_0       (i_contrib[0].delay_int),
    .i_delay_1       (i_contrib[1].delay_int),
    .i_crossing_0    (i_contrib[0].crossing),
    .i_crossing_1    (i_contrib[1].crossing),
    .i_beta_0        (i_contrib[0].beta),
    .i_beta_1        (i_contrib[1].beta),
    .i_slot_valid    (o_setq_rd_data.valid),
    .i_slot_moments  ({o_setq_rd_data.c, o_setq_rd_data.b0, o_setq_rd_data.b1}),
    .i_queued        (o_setq_count != '0),
    .i_flush         (i_flush),
    .i_set_done      (o_set_done),
    .i_set_empty     (o_set_header.contributions == '0),
    .i_set_dropped   (o_count[prt_pkg::CNT_DROPPED]),
    .i_set_coef_sat  (o_count[prt_pkg::CNT_COEF_SAT]),
    .i_queue_full    (o_setq_count == 4'd8),
    .i_pop           (i_setq_pop)
);
