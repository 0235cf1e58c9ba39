// =============================================================================
// prt_cordic_vec.sv : pipelined vectoring CORDIC, atan2 with sin and cos
// =============================================================================

module prt_cordic_vec #(
    parameter int IN_W = 34,
    parameter int ANGLE_W = 16,
    parameter int SIN_W = 18,
    parameter int TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_valid,
    input logic signed [ IN_W-1:0] i_x,
    input logic signed [ IN_W-1:0] i_y,
    input logic        [TAG_W-1:0] i_tag,

    output logic                      o_valid,
    output logic        [ANGLE_W-1:0] o_angle,
    output logic        [     IN_W:0] o_magnitude,
    output logic signed [  SIN_W-1:0] o_sin,
    output logic signed [  SIN_W-1:0] o_cos,
    output logic        [  TAG_W-1:0] o_tag
);

  // ===========================================================================
  // Formats and tables
  // ===========================================================================

  localparam int ITERATIONS = 18;
  localparam int GUARD = 3;
  localparam int XY_W = IN_W + GUARD + 2;
  localparam int Z_W = 24;
  localparam int UV_FRAC = 23;
  localparam int UV_W = UV_FRAC + 2;
  localparam int UV_DROP = UV_FRAC - (SIN_W - 1);
  localparam int LOW_W = XY_W / 2;
  localparam int HIGH_W = XY_W - LOW_W;

  localparam logic [Z_W-1:0] HALF_TURN = Z_W'(1) << (Z_W - 1);
  localparam logic [Z_W-1:0] ANGLE_ROUND = Z_W'(1) << (Z_W - ANGLE_W - 1);
  localparam logic signed [UV_W-1:0] UV_ROUND = UV_W'(1) << (UV_DROP - 1);

  // round(2^23 / K) with K the gain of the 18 iterations, 1.6467602581
  localparam logic signed [UV_W-1:0] UNIT_START = UV_W'(5094007);

  // round(atan(2^-i) / 2pi * 2^24)
  localparam logic [Z_W-1:0] ATAN_TABLE[ITERATIONS] = '{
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
      24'd81,
      24'd41,
      24'd20
  };

  localparam logic signed [SIN_W-1:0] OUT_MAX = {1'b0, {(SIN_W - 1) {1'b1}}};
  localparam logic signed [SIN_W-1:0] OUT_MIN = {1'b1, {(SIN_W - 1) {1'b0}}};

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  // An iteration of (x, y) takes two clocks, low halves first. (z, u, v)
  // follow one iteration a clock and finish in the same clock as (x, y).
  logic                     valid_r     [ITERATIONS+1];
  logic signed [  XY_W-1:0] x_r         [ITERATIONS+1];
  logic signed [  XY_W-1:0] y_r         [ITERATIONS+1];
  logic        [ TAG_W-1:0] tag_r       [ITERATIONS+1];

  logic                     half_valid_r[  ITERATIONS];
  logic        [   LOW_W:0] x_low_r     [  ITERATIONS];
  logic        [   LOW_W:0] y_low_r     [  ITERATIONS];
  logic signed [HIGH_W-1:0] x_high_r    [  ITERATIONS];
  logic signed [HIGH_W-1:0] y_high_r    [  ITERATIONS];
  logic                     turn_r      [  ITERATIONS];
  logic        [ TAG_W-1:0] half_tag_r  [  ITERATIONS];

  logic                     flip_r      [  ITERATIONS];
  logic                     turn_held   [  ITERATIONS];
  logic        [   Z_W-1:0] z_r         [ITERATIONS+1];
  logic signed [  UV_W-1:0] u_r         [ITERATIONS+1];
  logic signed [  UV_W-1:0] v_r         [ITERATIONS+1];

  // ===========================================================================
  // Pre-rotation into the right half plane
  // ===========================================================================

  logic signed [  XY_W-1:0] x_scaled;
  logic signed [  XY_W-1:0] y_scaled;

  assign x_scaled = XY_W'(i_x) <<< GUARD;
  assign y_scaled = XY_W'(i_y) <<< GUARD;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_x < 0) begin
      x_r[0] <= -x_scaled;
      y_r[0] <= -y_scaled;
    end else begin
      x_r[0] <= x_scaled;
      y_r[0] <= y_scaled;
    end
    flip_r[0] <= i_x < 0;
    tag_r[0]  <= i_tag;
  end

  // ===========================================================================
  // Iterations of (x, y)
  // ===========================================================================

  // Each add is a + (b ^ s) + s, with s set to subtract. The sign of y fans
  // out to every adder, so its clock carries through the low half only.
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_iteration
    logic              negative;
    logic [ LOW_W-1:0] x_low_operand;
    logic [ LOW_W-1:0] y_low_operand;
    logic [HIGH_W-1:0] x_high_operand;
    logic [HIGH_W-1:0] y_high_operand;
    logic [HIGH_W-1:0] x_high_sum;
    logic [HIGH_W-1:0] y_high_sum;

    // Low halves, x turns toward y = 0
    assign negative = y_r[i][XY_W-1];
    assign x_low_operand = LOW_W'(y_r[i] >>> i) ^ {LOW_W{negative}};
    assign y_low_operand = LOW_W'(x_r[i] >>> i) ^ {LOW_W{!negative}};

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        half_valid_r[i] <= 1'b0;
      end else begin
        half_valid_r[i] <= valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      x_low_r[i] <= {1'b0, x_r[i][LOW_W-1:0]} + {1'b0, x_low_operand} + (LOW_W + 1)'(negative);
      y_low_r[i] <= {1'b0, y_r[i][LOW_W-1:0]} + {1'b0, y_low_operand} + (LOW_W + 1)'(!negative);
      x_high_r[i] <= x_r[i][XY_W-1:LOW_W];
      y_high_r[i] <= y_r[i][XY_W-1:LOW_W];
      turn_r[i] <= negative;
      half_tag_r[i] <= tag_r[i];
    end

    // High halves, shifted within the upper half with the sign filled in
    assign x_high_operand = HIGH_W'(y_high_r[i] >>> i) ^ {HIGH_W{turn_r[i]}};
    assign y_high_operand = HIGH_W'(x_high_r[i] >>> i) ^ {HIGH_W{!turn_r[i]}};
    assign x_high_sum = x_high_r[i] + x_high_operand + HIGH_W'(x_low_r[i][LOW_W]);
    assign y_high_sum = y_high_r[i] + y_high_operand + HIGH_W'(y_low_r[i][LOW_W]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[i+1] <= 1'b0;
      end else begin
        valid_r[i+1] <= half_valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      x_r[i+1]   <= {x_high_sum, x_low_r[i][LOW_W-1:0]};
      y_r[i+1]   <= {y_high_sum, y_low_r[i][LOW_W-1:0]};
      tag_r[i+1] <= half_tag_r[i];
    end

    // Direction held until the (z, u, v) iteration i
    localparam int HOLD = ITERATIONS - 1 - i;

    if (HOLD == 0) begin : g_direct
      assign turn_held[i] = turn_r[i];
    end else begin : g_hold
      logic [HOLD-1:0] hold_r;

      always_ff @(posedge i_clk) begin
        hold_r <= HOLD'({hold_r, turn_r[i]});
      end

      assign turn_held[i] = hold_r[HOLD-1];
    end
  end

  // ===========================================================================
  // Iterations of (z, u, v)
  // ===========================================================================

  // Half turn of the pre-rotation, held until (z, u, v) start
  for (genvar k = 1; k < ITERATIONS; k++) begin : g_flip_delay
    always_ff @(posedge i_clk) begin
      flip_r[k] <= flip_r[k-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (flip_r[ITERATIONS-1]) begin
      z_r[0] <= HALF_TURN;
      u_r[0] <= -UNIT_START;
    end else begin
      z_r[0] <= '0;
      u_r[0] <= UNIT_START;
    end
    v_r[0] <= '0;
  end

  // The (u, v) vector turns against the direction of (x, y), so it ends at
  // (cos, sin) of the angle that (x, y) was turned through.
  for (genvar i = 0; i < ITERATIONS; i++) begin : g_rotation
    logic signed [UV_W-1:0] u_shift;
    logic signed [UV_W-1:0] v_shift;

    assign u_shift = u_r[i] >>> i;
    assign v_shift = v_r[i] >>> i;

    always_ff @(posedge i_clk) begin
      if (turn_held[i]) begin
        z_r[i+1] <= z_r[i] - ATAN_TABLE[i];
        u_r[i+1] <= u_r[i] + v_shift;
        v_r[i+1] <= v_r[i] - u_shift;
      end else begin
        z_r[i+1] <= z_r[i] + ATAN_TABLE[i];
        u_r[i+1] <= u_r[i] - v_shift;
        v_r[i+1] <= v_r[i] + u_shift;
      end
    end
  end

  // ===========================================================================
  // Output rounding
  // ===========================================================================

  function automatic logic signed [SIN_W-1:0] round_unit(logic signed [UV_W-1:0] value);
    logic signed [UV_W-1:0] rounded;
    rounded = (value + UV_ROUND) >>> UV_DROP;
    if (rounded > UV_W'(OUT_MAX)) begin
      return OUT_MAX;
    end else if (rounded < UV_W'(OUT_MIN)) begin
      return OUT_MIN;
    end
    return SIN_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_r[ITERATIONS];
    end
  end

  always_ff @(posedge i_clk) begin
    o_angle <= ANGLE_W'((z_r[ITERATIONS] + ANGLE_ROUND) >> (Z_W - ANGLE_W));
    o_magnitude <= x_r[ITERATIONS][GUARD+:IN_W+1];
    o_sin <= round_unit(v_r[ITERATIONS]);
    o_cos <= round_unit(u_r[ITERATIONS]);
    o_tag <= tag_r[ITERATIONS];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam logic signed [IN_W-1:0] IN_MIN = {1'b1, {(IN_W - 1) {1'b0}}};

  a_input_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_x != IN_MIN) && (i_y != IN_MIN)
  );

  a_magnitude_positive :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_r[ITERATIONS] |-> !x_r[ITERATIONS][XY_W-1]
  );
`endif

endmodule
