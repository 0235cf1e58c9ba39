// =============================================================================
// prt_timing_cover.sv : trigger, flywheel and scene swap cover points
// =============================================================================

module prt_timing_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pulse,
    input logic i_trigger_accepted,
    input logic i_glitch,
    input logic i_early,
    input logic i_missing,
    input logic i_late,
    input logic i_lock_lost,
    input logic i_flush,
    input logic i_scene_swap,
    input logic i_scene_activated,
    input logic i_cpi_first
);

  timing_pulse :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pulse);
  timing_trigger_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trigger_accepted);
  timing_glitch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_glitch);
  timing_early :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_early);
  timing_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_missing);
  timing_late :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_late);
  timing_lock_lost :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_lock_lost);
  timing_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_flush);
  timing_scene_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scene_swap);
  timing_scene_at_once :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scene_activated);
  timing_cpi_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cpi_first);

endmodule

bind prt_timing prt_timing_cover timing_cover (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_pulse           (o_count[prt_pkg::CNT_PULSES]),
    .i_trigger_accepted(o_count[prt_pkg::CNT_TRIGGERS]),
    .i_glitch          (o_count[prt_pkg::CNT_GLITCHES]),
    .i_early           (o_count[prt_pkg::CNT_EARLY]),
    .i_missing         (o_count[prt_pkg::CNT_MISSING]),
    .i_late            (o_count[prt_pkg::CNT_LATE]),
    .i_lock_lost       (o_count[prt_pkg::CNT_LOCK_LOST]),
    .i_flush           (o_flush),
    .i_scene_swap      (o_scene_swap),
    .i_scene_activated (i_scene_activated),
    .i_cpi_first       (o_compute_cmd.valid && o_compute_cmd.info.cpi_first)
);
