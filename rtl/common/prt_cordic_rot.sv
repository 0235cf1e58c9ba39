// =============================================================================
// prt_cordic_rot.sv : pipelined CORDIC rotation of a real amplitude
// =============================================================================

module prt_cordic_rot #(
    parameter int AMP_W      = 17,
    parameter int ANGLE_W    = 24,
    parameter int ITERATIONS = 16,
    parameter int GUARD_W    = 4,
    parameter int OUT_W      = 18
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic        [  AMP_W-1:0] i_amp,
    input  logic        [ANGLE_W-1:0] i_angle,
    output logic                      o_valid,
    output logic signed [  OUT_W-1:0] o_re,
    output logic signed [  OUT_W-1:0] o_im
);

  localparam int XY_W = OUT_W + GUARD_W + 1;
  localparam int LATENCY = ITERATIONS + 2;
  localparam int EIGHTH = 1 << (ANGLE_W - 3);

  // atan(2^-i) in 2^-24 turn
  localparam logic [23:0] ATAN[16] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81
  };

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[LATENCY-1];

  // ===========================================================================
  // Quarter-turn step
  // ===========================================================================

  logic        [ANGLE_W-1:0] angle_shifted;
  logic        [        1:0] quadrant;
  logic signed [ANGLE_W-1:0] residual;
  logic signed [   XY_W-1:0] amp_scaled;
  logic signed [   XY_W-1:0] x_r           [ITERATIONS+1];
  logic signed [   XY_W-1:0] y_r           [ITERATIONS+1];
  logic signed [ANGLE_W-1:0] z_r           [ITERATIONS+1];

  assign angle_shifted = i_angle + ANGLE_W'(EIGHTH);
  assign quadrant = angle_shifted[ANGLE_W-1-:2];
  assign residual = ANGLE_W'(angle_shifted[ANGLE_W-3:0]) - ANGLE_W'(EIGHTH);
  assign amp_scaled = XY_W'({i_amp, GUARD_W'(0)});

  always_ff @(posedge i_clk) begin
    case (quadrant)
      2'd0: begin
        x_r[0] <= amp_scaled;
        y_r[0] <= '0;
      end
      2'd1: begin
        x_r[0] <= '0;
        y_r[0] <= amp_scaled;
      end
      2'd2: begin
        x_r[0] <= -amp_scaled;
        y_r[0] <= '0;
      end
      default: begin
        x_r[0] <= '0;
        y_r[0] <= -amp_scaled;
      end
    endcase
    z_r[0] <= residual;
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================

  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    localparam logic signed [ANGLE_W-1:0] STEP = ANGLE_W'(ATAN[i]);

    always_ff @(posedge i_clk) begin
      if (!z_r[i][ANGLE_W-1]) begin
        x_r[i+1] <= x_r[i] - (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] + (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] - STEP;
      end else begin
        x_r[i+1] <= x_r[i] + (y_r[i] >>> i);
        y_r[i+1] <= y_r[i] - (x_r[i] >>> i);
        z_r[i+1] <= z_r[i] + STEP;
      end
    end
  end

  // ===========================================================================
  // Round and saturate
  // ===========================================================================

  localparam int ROUND_W = XY_W - GUARD_W;
  localparam logic signed [ROUND_W-1:0] OUT_MAX = ROUND_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [ROUND_W-1:0] OUT_MIN = -ROUND_W'(1 << (OUT_W - 1));
  localparam logic signed [XY_W-1:0] HALF = XY_W'(1 << (GUARD_W - 1));

  logic signed [XY_W-1:0] x_sum;
  logic signed [XY_W-1:0] y_sum;
  logic signed [ROUND_W-1:0] x_round;
  logic signed [ROUND_W-1:0] y_round;
  logic signed [OUT_W-1:0] re_r;
  logic signed [OUT_W-1:0] im_r;

  assign x_sum   = x_r[ITERATIONS] + HALF;
  assign y_sum   = y_r[ITERATIONS] + HALF;
  assign x_round = ROUND_W'(x_sum >>> GUARD_W);
  assign y_round = ROUND_W'(y_sum >>> GUARD_W);

  always_ff @(posedge i_clk) begin
    if (x_round > OUT_MAX) begin
      re_r <= OUT_W'(OUT_MAX);
    end else if (x_round < OUT_MIN) begin
      re_r <= OUT_W'(OUT_MIN);
    end else begin
      re_r <= OUT_W'(x_round);
    end

    if (y_round > OUT_MAX) begin
      im_r <= OUT_W'(OUT_MAX);
    end else if (y_round < OUT_MIN) begin
      im_r <= OUT_W'(OUT_MIN);
    end else begin
      im_r <= OUT_W'(y_round);
    end
  end

  assign o_re = re_r;
  assign o_im = im_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (ANGLE_W == 24 && ITERATIONS <= 16)
    else $fatal(1, "prt_cordic_rot: angle table is for 24-bit angles and 16 iterations");
  end

  a_residual_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[0] |-> z_r[0] >= -ANGLE_W'(EIGHTH) && z_r[0] < ANGLE_W'(EIGHTH));
`endif

endmodule
