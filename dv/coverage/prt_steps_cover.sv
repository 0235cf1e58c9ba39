// =============================================================================
// prt_steps_cover.sv : integer-delay step cover points
// =============================================================================

module prt_steps_cover #(
    parameter int TAPS    = 8,
    parameter int COUNT_W = 3
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_load,
    input logic                         i_evaluate,
    input logic                         i_skip,
    input logic [TAPS-1:0][COUNT_W-1:0] i_count,
    input logic                         i_step_valid,
    input logic [TAPS-1:0]              i_step,
    input logic [TAPS-1:0]              i_step_off,
    input logic [TAPS-1:0]              i_down,
    input logic [TAPS-1:0][COUNT_W-1:0] i_step_count
);

  // ===========================================================================
  // Taps that stepped in the set
  // ===========================================================================

  logic [TAPS-1:0] stepped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load) begin
      stepped_r <= '0;
    end else if (i_step_valid) begin
      stepped_r <= stepped_r | i_step;
    end
  end

  logic [TAPS-1:0] would_step;
  logic [TAPS-1:0] wide;

  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      would_step[tap] = (i_count[tap] != '0);
      wide[tap]       = (i_step_count[tap] > COUNT_W'(1));
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  taps_step_up :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid && |(i_step & ~i_down));
  taps_step_down :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid && |(i_step & i_down));
  taps_step_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evaluate && i_skip && !i_load && |would_step);
  taps_step_turn_off :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid && |i_step_off);
  taps_step_twice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid && |(i_step & stepped_r));
  taps_step_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_step_valid && |(i_step & wide));

endmodule

bind prt_tap_rotator_steps prt_steps_cover #(
    .TAPS   ($bits(o_step)),
    .COUNT_W($bits(o_issue_count[0]))
) steps_cover (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_load      (i_load),
    .i_evaluate  (evaluate),
    .i_skip      (skip),
    .i_count     (count),
    .i_step_valid(o_step_valid),
    .i_step      (o_step),
    .i_step_off  (o_step_off),
    .i_down      (down_r),
    .i_step_count(step_count_r)
);
