// =============================================================================
// fv_tap_tree.sv : adder tree abstraction with a free output
// =============================================================================

// Proofs of the tap bank read this in place of the adder tree, whose sum no
// property reads. The output is left undriven, so the proof takes it as free.
// In simulation the file is empty and the RTL tree runs.
`ifdef FORMAL
module prt_tap_tree
  import prt_pkg::*;
  import prt_taps_pkg::*;
#(
    parameter int INPUTS = TAPS
) (
    input  logic                     i_clk,
    input  logic                     i_enable,
    input  tap_lanes_t  [INPUTS-1:0] i_taps,
    output tree_group_t              o_tree
);

  logic unused_inputs;

  assign unused_inputs = ^{i_clk, i_enable, i_taps};

endmodule
`endif
