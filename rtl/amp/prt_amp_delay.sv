// =============================================================================
// prt_amp_delay.sv : fixed delay line, optionally reset
// =============================================================================

module prt_amp_delay #(
    parameter int WIDTH = 1,
    parameter int DEPTH = 1,
    parameter bit RESET = 1'b0
) (
    input  logic             i_clk,
    // Read only when RESET is set
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] stage_r[DEPTH];

  for (genvar i = 0; i < DEPTH; i++) begin : g_stage
    logic [WIDTH-1:0] source;

    if (i == 0) begin : g_first
      assign source = i_data;
    end else begin : g_next
      assign source = stage_r[i-1];
    end

    if (RESET) begin : g_reset
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          stage_r[i] <= '0;
        end else begin
          stage_r[i] <= source;
        end
      end
    end else begin : g_plain
      always_ff @(posedge i_clk) begin
        stage_r[i] <= source;
      end
    end
  end

  assign o_data = stage_r[DEPTH-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "prt_amp_delay: DEPTH must be at least 1");
  end
`endif

endmodule
