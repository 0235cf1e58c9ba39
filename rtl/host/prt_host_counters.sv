// =============================================================================
// prt_host_counters.sv : saturating event counters
// =============================================================================

module prt_host_counters
  import prt_pkg::*;
#(
    parameter int EXTRA_W = 3
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  count_evt_t                      i_event,
    input  logic       [ EXTRA_W-1:0]       i_overflow_extra,
    input  logic       [COUNTERS-1:0]       i_clear,
    output logic       [COUNTERS-1:0][31:0] o_value
);

  localparam int VALUE_W = 32;
  localparam int STEP_W = EXTRA_W + 1;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNTERS-1:0][VALUE_W-1:0] value_r;
  logic [COUNTERS-1:0][ STEP_W-1:0] step;

  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      step[index] = STEP_W'(i_event[index]);
    end
    step[CNT_LOG_OVERFLOW] = step[CNT_LOG_OVERFLOW] + STEP_W'(i_overflow_extra);
  end

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    logic [VALUE_W:0] sum;

    assign sum = {1'b0, value_r[index]} + (VALUE_W + 1)'(step[index]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear[index]) begin
        value_r[index] <= '0;
      end else if (sum[VALUE_W]) begin
        value_r[index] <= '1;
      end else begin
        value_r[index] <= sum[VALUE_W-1:0];
      end
    end
  end

  assign o_value = value_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_clear));

  for (genvar index = 0; index < COUNTERS; index++) begin : g_check
    a_monotonic :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      !i_clear[index] |=> (value_r[index] >= $past(
        value_r[index]
    )));
  end
`endif

endmodule
