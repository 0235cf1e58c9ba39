// =============================================================================
// prt_sync.sv : synchronizer wrapper for one asynchronous bit
// =============================================================================

module prt_sync #(
    parameter int STAGES = 3
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_async,
    output logic o_sync
);

  // ===========================================================================
  // Flop chain
  // ===========================================================================

  // ASAP7 has no synchronizer cell, so the chain is plain flops. The block is
  // kept so that synthesis neither retimes, merges nor gates them, and the unit
  // and top constraints give each stage at most 300 ps to the next so that
  // layout places the flops together.
  logic [STAGES-1:0] chain_r;

  (* dont_touch = "true" *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= '0;
    end else begin
      chain_r <= {chain_r[STAGES-2:0], i_async};
    end
  end

  assign o_sync = chain_r[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "synchronizer needs at least two stages");
  end
`endif

endmodule
