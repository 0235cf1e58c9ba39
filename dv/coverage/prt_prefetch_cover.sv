// =============================================================================
// prt_prefetch_cover.sv : continuous-wave delay switch cover points
// =============================================================================

module prt_prefetch_cover #(
    parameter int DELAY_W = 13
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_swap,
    input logic [DELAY_W-1:0] i_old_delay,
    input logic [DELAY_W-1:0] i_new_delay,
    input logic               i_spare_fill,
    input logic               i_pre_pop
);

  taps_cw_move_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap && i_new_delay > i_old_delay);
  taps_cw_move_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap && i_new_delay < i_old_delay);
  taps_cw_move_same :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap && i_new_delay == i_old_delay);
  taps_cw_spare_fill :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_spare_fill);
  taps_cw_first_word_carried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pre_pop);

endmodule

bind prt_tap_prefetch prt_prefetch_cover #(
    .DELAY_W(prt_taps_pkg::GROUP_DELAY_W + prt_taps_pkg::LANE_OFFSET_W)
) prefetch_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_swap      (i_swap),
    .i_old_delay ({tap_r.group_delay, tap_r.lane_offset}),
    .i_new_delay ({idle_tap_r.group_delay, idle_tap_r.lane_offset}),
    .i_spare_fill(spare_read && filling_r[!active_r] && push[!active_r]),
    .i_pre_pop   (pre_pop)
);
