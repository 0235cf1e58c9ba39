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
    input  tap_lanes_t  [INPUTS-1:0] i_taps,
    output tree_group_t              o_tree
);

  // ===========================================================================
  // Level widths
  // ===========================================================================

  localparam int L1_W = TAP_SUM_W + 1;
  localparam int L2_W = TAP_SUM_W + 2;
  localparam int L3_W = TAP_SUM_W + 3;
  localparam int L4_W = TAP_SUM_W + 4;
  localparam int L5_W = TAP_SUM_W + 5;
  localparam int PARTS = 2;
  localparam int RE = 0;
  localparam int IM = 1;

  // Node counts, with an odd node passed on alone, so the depth stays five
  // levels whatever the number of inputs
  localparam int L1_NODES = (INPUTS + 1) / 2;
  localparam int L2_NODES = (L1_NODES + 1) / 2;
  localparam int L3_NODES = (L2_NODES + 1) / 2;
  localparam int L4_NODES = (L3_NODES + 1) / 2;

  tap_lanes_t [INPUTS-1:0] taps_r;
  logic signed [L1_W-1:0] l1_r[L1_NODES][LANES][PARTS];
  logic signed [L2_W-1:0] l2_r[L2_NODES][LANES][PARTS];
  logic signed [L3_W-1:0] l3_r[L3_NODES][LANES][PARTS];
  logic signed [L4_W-1:0] l4_r[L4_NODES][LANES][PARTS];
  logic signed [L5_W-1:0] l5_r[LANES][PARTS];

  // ===========================================================================
  // Input register
  // ===========================================================================

  // The tap sums cross the whole tap bank, so they get a clock of their own
  // before the first add
  always_ff @(posedge i_clk) begin
    taps_r <= i_taps;
  end

  // ===========================================================================
  // Levels
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int node = 0; node < INPUTS / 2; node++) begin
        l1_r[node][lane][RE] <= L1_W'(taps_r[2*node][lane].re) + L1_W'(taps_r[2*node+1][lane].re);
        l1_r[node][lane][IM] <= L1_W'(taps_r[2*node][lane].im) + L1_W'(taps_r[2*node+1][lane].im);
      end
      if (INPUTS % 2 == 1) begin
        l1_r[L1_NODES-1][lane][RE] <= L1_W'(taps_r[INPUTS-1][lane].re);
        l1_r[L1_NODES-1][lane][IM] <= L1_W'(taps_r[INPUTS-1][lane].im);
      end

      for (int part = 0; part < PARTS; part++) begin
        for (int node = 0; node < L1_NODES / 2; node++) begin
          l2_r[node][lane][part] <= L2_W'(l1_r[2*node][lane][part])
              + L2_W'(l1_r[2*node+1][lane][part]);
        end
        if (L1_NODES % 2 == 1) begin
          l2_r[L2_NODES-1][lane][part] <= L2_W'(l1_r[L1_NODES-1][lane][part]);
        end

        for (int node = 0; node < L2_NODES / 2; node++) begin
          l3_r[node][lane][part] <= L3_W'(l2_r[2*node][lane][part])
              + L3_W'(l2_r[2*node+1][lane][part]);
        end
        if (L2_NODES % 2 == 1) begin
          l3_r[L3_NODES-1][lane][part] <= L3_W'(l2_r[L2_NODES-1][lane][part]);
        end

        for (int node = 0; node < L3_NODES / 2; node++) begin
          l4_r[node][lane][part] <= L4_W'(l3_r[2*node][lane][part])
              + L4_W'(l3_r[2*node+1][lane][part]);
        end
        if (L3_NODES % 2 == 1) begin
          l4_r[L4_NODES-1][lane][part] <= L4_W'(l3_r[L3_NODES-1][lane][part]);
        end

        if (L4_NODES == 2) begin
          l5_r[lane][part] <= L5_W'(l4_r[0][lane][part]) + L5_W'(l4_r[L4_NODES-1][lane][part]);
        end else begin
          l5_r[lane][part] <= L5_W'(l4_r[0][lane][part]);
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_tree[lane].re = TREE_W'(l5_r[lane][RE]);
      o_tree[lane].im = TREE_W'(l5_r[lane][IM]);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (INPUTS >= 1 && INPUTS <= TAPS)
    else $fatal(1, "tree inputs out of range");
    assert (L5_W == TREE_W)
    else $fatal(1, "tree width differs from the package");
  end
`endif

endmodule
