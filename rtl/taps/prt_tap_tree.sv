// =============================================================================
// prt_tap_tree.sv : pipelined adder tree over the built taps
// =============================================================================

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

  // ===========================================================================
  // Level widths
  // ===========================================================================

  // Every level adds the low and the high half of its operands on their own,
  // so no carry chain spans more than half the width plus the growth. The
  // carries out of the low half are added into the high half by the join.
  localparam int HALF_W = TAP_SUM_W / 2;
  localparam int L1_W = HALF_W + 1;
  localparam int L2_W = HALF_W + 2;
  localparam int L3_W = HALF_W + 3;
  localparam int L4_W = HALF_W + 4;
  localparam int L5_W = HALF_W + 5;
  localparam int HIGH_W = TREE_W - HALF_W;
  localparam int CARRY_W = L5_W - HALF_W;
  localparam int PARTS = 2;
  localparam int RE = 0;
  localparam int IM = 1;
  localparam int HALVES = 2;
  localparam int LOW = 0;
  localparam int HIGH = 1;

  // The low half is unsigned and the high half carries the sign
  localparam logic [HALVES-1:0] SIGNED_HALF = 2'b10;

  // Node counts, so the depth stays five levels whatever the number of inputs
  localparam int L1_NODES = (INPUTS + 1) / 2;
  localparam int L2_NODES = (L1_NODES + 1) / 2;
  localparam int L3_NODES = (L2_NODES + 1) / 2;
  localparam int L4_NODES = (L3_NODES + 1) / 2;

  tap_lanes_t  [INPUTS-1:0] taps_r;
  logic        [  L1_W-1:0] l1_r    [L1_NODES][LANES] [ PARTS] [HALVES];
  logic        [  L2_W-1:0] l2_r    [L2_NODES][LANES] [ PARTS] [HALVES];
  logic        [  L3_W-1:0] l3_r    [L3_NODES][LANES] [ PARTS] [HALVES];
  logic        [  L4_W-1:0] l4_r    [L4_NODES][LANES] [ PARTS] [HALVES];
  logic        [  L5_W-1:0] l5_r    [   LANES][PARTS] [HALVES];
  logic signed [TREE_W-1:0] joined_r[   LANES][PARTS];

  // ===========================================================================
  // Input register
  // ===========================================================================

  // The tap sums cross the whole tap bank, so they get a clock of their own
  // before the first add
  always_ff @(posedge i_clk) begin
    taps_r <= i_taps;
  end

  // ===========================================================================
  // Operands, split into halves and padded with zero to an even count
  // ===========================================================================

  logic [HALF_W-1:0] l0_in[2*L1_NODES][LANES][PARTS][HALVES];
  logic [  L1_W-1:0] l1_in[2*L2_NODES][LANES][PARTS][HALVES];
  logic [  L2_W-1:0] l2_in[2*L3_NODES][LANES][PARTS][HALVES];
  logic [  L3_W-1:0] l3_in[2*L4_NODES][LANES][PARTS][HALVES];
  logic [  L4_W-1:0] l4_in[         2][LANES][PARTS][HALVES];

  for (genvar node = 0; node < 2 * L1_NODES; node++) begin : g_l0_in
    if (node < INPUTS) begin : g_node
      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          l0_in[node][lane][RE][LOW]  = taps_r[node][lane].re[HALF_W-1:0];
          l0_in[node][lane][RE][HIGH] = taps_r[node][lane].re[TAP_SUM_W-1:HALF_W];
          l0_in[node][lane][IM][LOW]  = taps_r[node][lane].im[HALF_W-1:0];
          l0_in[node][lane][IM][HIGH] = taps_r[node][lane].im[TAP_SUM_W-1:HALF_W];
        end
      end
    end else begin : g_zero
      assign l0_in[node] = '{default: '{default: '{default: '0}}};
    end
  end

  for (genvar node = 0; node < 2 * L2_NODES; node++) begin : g_l1_in
    if (node < L1_NODES) begin : g_node
      assign l1_in[node] = l1_r[node];
    end else begin : g_zero
      assign l1_in[node] = '{default: '{default: '{default: '0}}};
    end
  end

  for (genvar node = 0; node < 2 * L3_NODES; node++) begin : g_l2_in
    if (node < L2_NODES) begin : g_node
      assign l2_in[node] = l2_r[node];
    end else begin : g_zero
      assign l2_in[node] = '{default: '{default: '{default: '0}}};
    end
  end

  for (genvar node = 0; node < 2 * L4_NODES; node++) begin : g_l3_in
    if (node < L3_NODES) begin : g_node
      assign l3_in[node] = l3_r[node];
    end else begin : g_zero
      assign l3_in[node] = '{default: '{default: '{default: '0}}};
    end
  end

  for (genvar node = 0; node < 2; node++) begin : g_l4_in
    if (node < L4_NODES) begin : g_node
      assign l4_in[node] = l4_r[node];
    end else begin : g_zero
      assign l4_in[node] = '{default: '{default: '{default: '0}}};
    end
  end

  // ===========================================================================
  // Levels
  // ===========================================================================

  // Each operand grows by one bit, zero for the low half and the sign for the
  // high half
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        for (int half = 0; half < HALVES; half++) begin
          for (int node = 0; node < L1_NODES; node++) begin
            l1_r[node][lane][part][half] <=
                {SIGNED_HALF[half] & l0_in[2*node][lane][part][half][HALF_W-1],
                 l0_in[2*node][lane][part][half]}
                + {SIGNED_HALF[half] & l0_in[2*node+1][lane][part][half][HALF_W-1],
                   l0_in[2*node+1][lane][part][half]};
          end
          for (int node = 0; node < L2_NODES; node++) begin
            l2_r[node][lane][part][half] <=
                {SIGNED_HALF[half] & l1_in[2*node][lane][part][half][L1_W-1],
                 l1_in[2*node][lane][part][half]}
                + {SIGNED_HALF[half] & l1_in[2*node+1][lane][part][half][L1_W-1],
                   l1_in[2*node+1][lane][part][half]};
          end
          for (int node = 0; node < L3_NODES; node++) begin
            l3_r[node][lane][part][half] <=
                {SIGNED_HALF[half] & l2_in[2*node][lane][part][half][L2_W-1],
                 l2_in[2*node][lane][part][half]}
                + {SIGNED_HALF[half] & l2_in[2*node+1][lane][part][half][L2_W-1],
                   l2_in[2*node+1][lane][part][half]};
          end
          for (int node = 0; node < L4_NODES; node++) begin
            l4_r[node][lane][part][half] <=
                {SIGNED_HALF[half] & l3_in[2*node][lane][part][half][L3_W-1],
                 l3_in[2*node][lane][part][half]}
                + {SIGNED_HALF[half] & l3_in[2*node+1][lane][part][half][L3_W-1],
                   l3_in[2*node+1][lane][part][half]};
          end
          l5_r[lane][part][half] <=
              {SIGNED_HALF[half] & l4_in[0][lane][part][half][L4_W-1], l4_in[0][lane][part][half]}
              + {SIGNED_HALF[half] & l4_in[1][lane][part][half][L4_W-1],
                 l4_in[1][lane][part][half]};
        end
      end
    end
  end

  // ===========================================================================
  // Join of the halves
  // ===========================================================================

  // Carries of the low half into the high half. The output register loads
  // zero while the enable is low, so the output leaves a register.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < PARTS; part++) begin
        if (i_enable) begin
          joined_r[lane][part][HALF_W-1:0] <= l5_r[lane][part][LOW][HALF_W-1:0];
          joined_r[lane][part][TREE_W-1:HALF_W] <= HIGH_W'(l5_r[lane][part][HIGH])
              + HIGH_W'(l5_r[lane][part][LOW][L5_W-1:HALF_W]);
        end else begin
          joined_r[lane][part] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_tree[lane].re = joined_r[lane][RE];
      o_tree[lane].im = joined_r[lane][IM];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (INPUTS >= 1 && INPUTS <= TAPS)
    else $fatal(1, "tree inputs out of range");
    assert (2 * HALF_W == TAP_SUM_W)
    else $fatal(1, "tap sum width is odd");
    assert (L5_W + HALF_W == TREE_W)
    else $fatal(1, "tree width differs from the package");
    assert (CARRY_W <= HIGH_W)
    else $fatal(1, "low half carries exceed the high half");
  end
`endif

endmodule
