// =============================================================================
// fv_tap_mac.sv : tap MAC abstraction with a free sum
// =============================================================================

// Proofs of the tap switch read this in place of the MAC. The properties
// check the switch strobes at its ports, so its sum is left free, and it
// keeps only the record of pending writes that a step must follow. In
// simulation the file is empty and the RTL MAC runs.
`ifdef FORMAL
module prt_tap_mac
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter build_e BUILD = BUILD_W,
    parameter int CHANNELS = channels(BUILD)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_switch,
    input logic                 i_use,
    input logic                 i_valid,
    input logic                 i_write,
    input coef_t [CHANNELS-1:0] i_w0,
    input coef_t [CHANNELS-1:0] i_w1,

    input logic i_hold,
    input logic i_write_pending,
    input logic i_pending_switch,
    input logic i_turn_off,

    input lanes_t i_x0,
    input lanes_t i_x1,

    output tap_lanes_t o_sum
);

  logic unused_inputs;

  assign unused_inputs = ^{i_use, i_valid, i_w0, i_w1, i_turn_off, i_x0, i_x1};

  // A pending value written since the last switch
  logic pending_loaded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_loaded_r <= 1'b0;
    end else if (i_pending_switch) begin
      pending_loaded_r <= 1'b0;
    end else if (i_write && (i_hold || i_write_pending)) begin
      pending_loaded_r <= 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_pending_loaded_step :
      assert (!(i_pending_switch && !i_switch) || pending_loaded_r || (i_write && i_write_pending));
    end
  end

endmodule
`endif
