// =============================================================================
// prt_rotator_cover.sv : coefficient rotator cover points
// =============================================================================

module prt_rotator_cover #(
    parameter int SAT_W = 7,
    parameter int LEAD  = 14
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_load,
    input logic             i_write,
    input logic [SAT_W-1:0] i_saturations,
    input logic             i_report,
    input logic             i_still
);

  // A segment counter of the rotator stops at group 65,535, so writes from
  // this clock after a load all hold a segment at that limit.
  localparam int SINCE_W = 17;
  localparam logic [SINCE_W-1:0] GROUP_LIMIT = SINCE_W'(LEAD + 65536);

  // ===========================================================================
  // Open pulse and clocks since its load
  // ===========================================================================

  logic               open_r;
  logic [SINCE_W-1:0] since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r  <= 1'b0;
      since_r <= '0;
    end else if (i_load) begin
      open_r  <= 1'b1;
      since_r <= '0;
    end else begin
      if (i_report) begin
        open_r <= 1'b0;
      end
      if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Still and moving sets in turn
  // ===========================================================================

  // The still flag of a set is known from the second clock after its load,
  // and is taken when a repeated update would first be issued
  localparam logic [SINCE_W-1:0] STILL_KNOWN = SINCE_W'(4);

  logic known_r;
  logic last_still_r;
  logic decide;

  assign decide = open_r && !i_load && (since_r == STILL_KNOWN);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r      <= 1'b0;
      last_still_r <= 1'b0;
    end else if (decide) begin
      known_r      <= 1'b1;
      last_still_r <= i_still;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  taps_rotated_saturation :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_saturations != '0);
  taps_rotator_cut_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_load && open_r && !i_report);
  taps_rotator_group_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write && since_r >= GROUP_LIMIT);
  taps_rotator_still_after_moving :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decide && i_still && known_r && !last_still_r);
  taps_rotator_moving_after_still :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) decide && !i_still && known_r && last_still_r);

endmodule

bind prt_tap_rotator prt_rotator_cover #(
    .SAT_W($bits(o_saturations)),
    .LEAD (prt_taps_pkg::ROT_LEAD)
) rotator_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_load       (i_load),
    .i_write      (|o_write),
    .i_saturations(o_saturations),
    .i_report     (o_report.valid),
    .i_still      (still)
);
