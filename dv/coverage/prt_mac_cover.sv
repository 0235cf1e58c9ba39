// =============================================================================
// prt_mac_cover.sv : pending coefficient cover points of a tap
// =============================================================================

module prt_mac_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_write,
    input logic i_hold,
    input logic i_cw_switch
);

  // A pending value loaded since the last CW switch
  logic loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= 1'b0;
    end else if (i_cw_switch) begin
      loaded_r <= 1'b0;
    end else if (i_write && i_hold) begin
      loaded_r <= 1'b1;
    end
  end

  taps_cw_pending_taken :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cw_switch && !i_write && loaded_r);
  taps_cw_write_at_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cw_switch && i_write);

endmodule

bind prt_tap_mac prt_mac_cover mac_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_write    (i_write),
    .i_hold     (i_hold),
    .i_cw_switch(i_pending_switch && i_switch)
);
