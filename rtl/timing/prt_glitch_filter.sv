// =============================================================================
// prt_glitch_filter.sv : trigger synchronizer and glitch filter
// =============================================================================

module prt_glitch_filter
  import prt_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_trigger,
    input  logic [3:0] i_glitch_len,
    output logic       o_event,
    output logic       o_glitch,
    output logic [3:0] o_glitch_width
);

  localparam int RUN_W = 4;
  localparam int EVENT_TAPS = GLITCH_MAX_CLOCKS - 1;
  localparam int TAP_W = $clog2(GLITCH_MAX_CLOCKS);

  // ===========================================================================
  // Synchronizer
  // ===========================================================================

  logic trigger_sync;

  prt_sync #(
      .STAGES(SYNC_STAGES)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_trigger),
      .o_sync (trigger_sync)
  );

  // ===========================================================================
  // Run length
  // ===========================================================================

  logic [RUN_W-1:0] filter_len;
  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] run_nxt;
  logic             confirm;

  always_comb begin
    if (i_glitch_len == '0) begin
      filter_len = RUN_W'(1);
    end else if (i_glitch_len > RUN_W'(GLITCH_MAX_CLOCKS)) begin
      filter_len = RUN_W'(GLITCH_MAX_CLOCKS);
    end else begin
      filter_len = i_glitch_len;
    end
  end

  always_comb begin
    run_nxt = '0;
    if (trigger_sync) begin
      run_nxt = (run_r == '1) ? run_r : run_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else begin
      run_r <= run_nxt;
    end
  end

  assign confirm = trigger_sync && (run_r == filter_len - 1'b1);

  assign o_glitch = !trigger_sync && (run_r != '0) && (run_r < filter_len);
  assign o_glitch_width = run_r;

  // ===========================================================================
  // Event delay line
  // ===========================================================================

  // The event leaves GLITCH_MAX_CLOCKS - 1 clocks after the first synchronized
  // sample for every filter length, so the flywheel sees one fixed latency.
  logic [EVENT_TAPS-1:0] delay_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r <= '0;
    end else begin
      delay_r <= {delay_r[EVENT_TAPS-2:0], confirm};
    end
  end

  // Tap i holds the confirmation delayed by i clocks, and tap 0 is undelayed
  logic [GLITCH_MAX_CLOCKS-1:0] taps;
  logic [            TAP_W-1:0] tap;

  assign taps = {delay_r, confirm};
  assign tap = TAP_W'(GLITCH_MAX_CLOCKS - 1) - filter_len[TAP_W-1:0] + 1'b1;
  assign o_event = taps[tap];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_event_per_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) confirm |-> !$past(confirm));

  a_glitch_short :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_glitch |-> (o_glitch_width < RUN_W'(GLITCH_MAX_CLOCKS))
  );
`endif

endmodule
