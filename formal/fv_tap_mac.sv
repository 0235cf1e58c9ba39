// =============================================================================
// fv_tap_mac.sv : tap MAC abstraction with a free sum
// =============================================================================

// Proofs of the tap switch read this in place of the MAC. The properties
// check the switch strobes at its ports, so its sum is left free. In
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

    input logic i_cw_switch,
    input logic i_hold,

    input lanes_t i_x0,
    input lanes_t i_x1,

    output tap_lanes_t o_sum
);

  logic unused_inputs;

  assign unused_inputs = ^{i_clk, i_rst_n, i_switch, i_use, i_valid, i_write, i_w0, i_w1,
                           i_cw_switch, i_hold, i_x0, i_x1};

endmodule
`endif
