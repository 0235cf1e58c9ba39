// =============================================================================
// prt_tap_tree.sv : pipelined adder tree over the 32 taps
// =============================================================================

module prt_tap_tree
  import prt_pkg::*;
  import prt_taps_pkg::*;
(
    input  logic                   i_clk,
    input  tap_lanes_t  [TAPS-1:0] i_taps,
    output tree_group_t            o_tree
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

  tap_lanes_t [TAPS-1:0] taps_r;
  logic signed [L1_W-1:0] l1_r[TAPS/2][LANES][PARTS];
  logic signed [L2_W-1:0] l2_r[TAPS/4][LANES][PARTS];
  logic signed [L3_W-1:0] l3_r[TAPS/8][LANES][PARTS];
  logic signed [L4_W-1:0] l4_r[TAPS/16][LANES][PARTS];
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
      for (int node = 0; node < TAPS / 2; node++) begin
        l1_r[node][lane][RE] <= L1_W'(taps_r[2*node][lane].re) + L1_W'(taps_r[2*node+1][lane].re);
        l1_r[node][lane][IM] <= L1_W'(taps_r[2*node][lane].im) + L1_W'(taps_r[2*node+1][lane].im);
      end

      for (int part = 0; part < PARTS; part++) begin
        for (int node = 0; node < TAPS / 4; node++) begin
          l2_r[node][lane][part] <= L2_W'(l1_r[2*node][lane][part])
              + L2_W'(l1_r[2*node+1][lane][part]);
        end
        for (int node = 0; node < TAPS / 8; node++) begin
          l3_r[node][lane][part] <= L3_W'(l2_r[2*node][lane][part])
              + L3_W'(l2_r[2*node+1][lane][part]);
        end
        for (int node = 0; node < TAPS / 16; node++) begin
          l4_r[node][lane][part] <= L4_W'(l3_r[2*node][lane][part])
              + L4_W'(l3_r[2*node+1][lane][part]);
        end
        l5_r[lane][part] <= L5_W'(l4_r[0][lane][part]) + L5_W'(l4_r[1][lane][part]);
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
    assert (L5_W == TREE_W)
    else $fatal(1, "tree width differs from the package");
  end
`endif

endmodule
