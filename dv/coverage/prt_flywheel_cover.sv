// =============================================================================
// prt_flywheel_cover.sv : continuous-wave update and drain cover points
// =============================================================================

module prt_flywheel_cover #(
    parameter int OFFSET_W = 10
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_cw,
    input logic                       i_accept,
    input logic                       i_internal_fire,
    input logic                       i_flywheel,
    input logic                       i_strobe,
    input logic signed [OFFSET_W-1:0] i_offset,
    input logic                       i_drain_start,
    input logic                       i_cw_run,
    input logic                       i_lock_lost,
    input logic                       i_gate_stop,
    input logic                       i_flush
);

  // ===========================================================================
  // Cause of the drain in progress
  // ===========================================================================

  logic cw_drain_r;
  logic lock_drain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_drain_r   <= 1'b0;
      lock_drain_r <= 1'b0;
    end else if (i_drain_start) begin
      cw_drain_r   <= i_cw_run;
      lock_drain_r <= i_lock_lost;
    end else if (i_flush) begin
      cw_drain_r   <= 1'b0;
      lock_drain_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  timing_cw_trigger_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accept && i_cw);
  timing_cw_internal_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_internal_fire);
  timing_cw_flywheel_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flywheel && i_cw);
  timing_cw_offset_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_strobe && i_offset < 0);
  timing_cw_offset_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_strobe && i_offset > 0);
  timing_cw_gate_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_gate_stop);
  timing_cw_drain_disable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && cw_drain_r && !lock_drain_r);
  timing_cw_drain_lock_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && cw_drain_r && lock_drain_r);

endmodule

bind prt_flywheel prt_flywheel_cover #(
    .OFFSET_W(prt_pkg::TRIG_OFFSET_W)
) flywheel_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cw           (cw),
    .i_accept       (accept),
    .i_internal_fire(internal_fire),
    .i_flywheel     (flywheel),
    .i_strobe       (strobe),
    .i_offset       (issue_info.offset),
    .i_drain_start  (drain_start),
    .i_cw_run       ((state_r == ST_RUN) && last_cw_r),
    .i_lock_lost    (lock_lost),
    .i_gate_stop    (o_gate_stop),
    .i_flush        (o_flush)
);
