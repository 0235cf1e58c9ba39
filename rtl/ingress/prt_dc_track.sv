// =============================================================================
// prt_dc_track.sv : per-lane DC offset estimators
// =============================================================================

module prt_dc_track
  import prt_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enable,
    input  logic   [      3:0] i_shift,
    input  group_t             i_sample,
    input  logic   [LANES-1:0] i_update,
    input  logic               i_run,
    input  logic               i_run_held,
    output group_t             o_dc
);

  localparam int ACC_W = 32;
  localparam int PARTS = 2 * LANES;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  localparam logic signed [ACC_W-1:0] SAT_MAX = ACC_W'(2 ** (SAMPLE_W - 1) - 1);
  localparam logic signed [ACC_W-1:0] SAT_MIN = -ACC_W'(2 ** (SAMPLE_W - 1));
  localparam logic signed [ACC_W-1:0] ONE = ACC_W'(1);
  localparam logic signed [ACC_W-1:0] ACC_LIMIT = ACC_W'(2 ** 30);

  function automatic logic signed [SAMPLE_W-1:0] sat16(input logic signed [ACC_W-1:0] value);
    if (value > SAT_MAX) begin
      return SAT_MAX[SAMPLE_W-1:0];
    end else if (value < SAT_MIN) begin
      return SAT_MIN[SAMPLE_W-1:0];
    end
    return value[SAMPLE_W-1:0];
  endfunction

  // ===========================================================================
  // Estimators
  // ===========================================================================

  logic signed [   ACC_W-1:0] acc_r  [PARTS];
  logic signed [   ACC_W-1:0] acc_nxt[PARTS];
  logic signed [   ACC_W-1:0] rounded[PARTS];
  logic signed [SAMPLE_W-1:0] sample [PARTS];
  logic signed [SAMPLE_W-1:0] dc_r   [PARTS];
  logic        [   PARTS-1:0] update;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sample[2*lane]   = i_sample[lane].re;
      sample[2*lane+1] = i_sample[lane].im;
      update[2*lane]   = i_update[lane];
      update[2*lane+1] = i_update[lane];
    end
  end

  // A <- A - (A >>> s) + x, and dc = (A + 2^(s-1)) >>> s. A CW run takes
  // no update, and its estimate is held with the settings of its first
  // clock, so a register write during the run waits for the gate close. The
  // estimate register holds one clock later than A, so that it still takes
  // the update of the last group before the gate.
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      acc_nxt[part] = acc_r[part];
      if (!i_enable && !i_run) begin
        acc_nxt[part] = '0;
      end else if (update[part]) begin
        acc_nxt[part] = acc_r[part] - (acc_r[part] >>> i_shift) + ACC_W'(sample[part]);
      end

      if (i_shift == '0) begin
        rounded[part] = acc_r[part];
      end else begin
        rounded[part] = (acc_r[part] + (ONE <<< (i_shift - 1'b1))) >>> i_shift;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        acc_r[part] <= '0;
        dc_r[part]  <= '0;
      end
    end else begin
      for (int part = 0; part < PARTS; part++) begin
        acc_r[part] <= acc_nxt[part];
        if (!i_run_held) begin
          dc_r[part] <= i_enable ? sat16(rounded[part]) : '0;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_dc[lane].re = dc_r[2*lane];
      o_dc[lane].im = dc_r[2*lane+1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The accumulator never leaves 31 signed bits for any shift from 0 to 15
  for (genvar part = 0; part < PARTS; part++) begin : g_check
    a_acc_range :
    assert property (
      @(posedge i_clk) disable iff (!i_rst_n)
      (acc_r[part] >= -ACC_LIMIT) && (acc_r[part] < ACC_LIMIT)
    );
  end
`endif

endmodule
