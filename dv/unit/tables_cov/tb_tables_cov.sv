// =============================================================================
// tb_tables_cov.sv : generated tables and CORDIC rotation against their specs
// =============================================================================

// Table values come from the formulas of the Amplitude unit specification,
// sections 4.9, 5.1 and 5.2, and the Noise unit specification, section 3.3.
// The vectoring CORDIC follows the Geometry unit specification, section 5.3.
// The word layout of the two amplitude ROMs ({T[i+1], T[i]} at address i, TH
// from address 256) is the one their headers give.

module tb_tables_cov;

  localparam int AMP_W = 17;
  localparam int ANGLE_W = 24;
  localparam int OUT_W = 18;
  localparam int AMP_LIMIT = 79593;
  localparam int ROTATIONS = 20000;
  localparam int VECTORS = 20000;
  localparam int VEC_IN_W = 34;
  localparam int VEC_ANGLE_W = 16;
  localparam longint VEC_LIMIT = (64'sd1 <<< (VEC_IN_W - 1)) - 1;
  localparam longint UNIT_START = 5094007;
  localparam real TWO_PI = 6.283185307179586;
  localparam real CORDIC_GAIN = 1.6467602578654548;

  // ===========================================================================
  // Clock, reset and devices
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic [8:0] swerling_addr;
  logic [31:0] swerling_data;
  logic [8:0] aspect_addr;
  logic [31:0] aspect_data;
  logic [9:0] radius_index;
  logic [7:0] cos_index_a;
  logic [7:0] cos_index_b;
  logic [15:0] radius;
  logic [15:0] cos_a;
  logic [15:0] cos_b;

  logic rot_valid_in = 1'b0;
  logic [AMP_W-1:0] rot_amp = '0;
  logic [ANGLE_W-1:0] rot_angle = '0;
  logic rot_valid;
  logic signed [OUT_W-1:0] rot_re;
  logic signed [OUT_W-1:0] rot_im;

  logic vec_valid_in = 1'b0;
  logic signed [VEC_IN_W-1:0] vec_x = '0;
  logic signed [VEC_IN_W-1:0] vec_y = '0;
  logic vec_valid;
  logic [VEC_ANGLE_W-1:0] vec_angle;
  logic [VEC_IN_W:0] vec_magnitude;
  logic signed [OUT_W-1:0] vec_sin;
  logic signed [OUT_W-1:0] vec_cos;
  logic vec_tag;

  prt_amp_swerling_rom u_swerling (
      .i_clk (clk),
      .i_addr(swerling_addr),
      .o_data(swerling_data)
  );

  prt_amp_cos_rom u_aspect (
      .i_clk (clk),
      .i_addr(aspect_addr),
      .o_data(aspect_data)
  );

  prt_gauss_rom u_gauss (
      .i_radius_index(radius_index),
      .i_cos_index_a (cos_index_a),
      .i_cos_index_b (cos_index_b),
      .o_radius      (radius),
      .o_cos_a       (cos_a),
      .o_cos_b       (cos_b)
  );

  prt_cordic_rot #(
      .AMP_W     (AMP_W),
      .ANGLE_W   (ANGLE_W),
      .ITERATIONS(16),
      .GUARD_W   (4),
      .OUT_W     (OUT_W)
  ) u_rotation (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(rot_valid_in),
      .i_amp  (rot_amp),
      .i_angle(rot_angle),
      .o_valid(rot_valid),
      .o_re   (rot_re),
      .o_im   (rot_im)
  );

  prt_cordic_vec #(
      .IN_W   (VEC_IN_W),
      .ANGLE_W(VEC_ANGLE_W),
      .SIN_W  (OUT_W),
      .TAG_W  (1)
  ) u_vector (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (vec_valid_in),
      .i_x        (vec_x),
      .i_y        (vec_y),
      .i_tag      (1'b0),
      .o_valid    (vec_valid),
      .o_angle    (vec_angle),
      .o_magnitude(vec_magnitude),
      .o_sin      (vec_sin),
      .o_cos      (vec_cos),
      .o_tag      (vec_tag)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endfunction

  function automatic longint round_half_up(real value);
    return longint'($floor(value + 0.5));
  endfunction

  // ===========================================================================
  // Table models
  // ===========================================================================

  function automatic longint swerling_x(int index);
    int q;
    int j;
    if (index < 32) return index;
    if (index == 192) return 1 << 15;
    q = 5 + (index - 32) / 16;
    j = (index - 32) % 16;
    return (1 << q) + j * (1 << (q - 4));
  endfunction

  function automatic longint swerling_low(int index);
    real x = (real'(swerling_x(index)) + 0.5) / 65536.0;
    return round_half_up(16384.0 * $sqrt(-$ln(x)));
  endfunction

  function automatic longint swerling_high(int index);
    real x = (real'(swerling_x(index)) + 0.5) / 65536.0;
    return round_half_up(16384.0 * $sqrt(-$ln(1.0 - x)));
  endfunction

  function automatic longint aspect(int index);
    if (index >= 257) return 0;
    return round_half_up(65536.0 * $pow($cos(TWO_PI * index / 1024.0), 2.5) / CORDIC_GAIN);
  endfunction

  function automatic longint gauss_cos(int index);
    return round_half_up(32768.0 * $cos(TWO_PI * (index + 0.5) / 1024.0));
  endfunction

  function automatic int radius_bin(int u);
    int zeros = 16;
    int shifted;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (u[bit_index]) begin
        zeros = 15 - bit_index;
        break;
      end
    end
    shifted = (u << zeros) & 16'hffff;
    return 32 * zeros + ((shifted >> 10) & 31);
  endfunction

  // ===========================================================================
  // CORDIC rotation model
  // ===========================================================================

  localparam longint ATAN[16] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81
  };

  int saturations_expected = 0;

  function automatic longint saturate(longint value);
    if (value > 131071) begin
      saturations_expected++;
      return 131071;
    end
    if (value < -131072) begin
      saturations_expected++;
      return -131072;
    end
    return value;
  endfunction

  function automatic void rotate(longint amp, longint angle, output longint re, output longint im);
    longint u = (angle + (1 << 21)) % (1 << 24);
    longint quadrant = u >> 22;
    longint z = (u % (1 << 22)) - (1 << 21);
    longint x;
    longint y;
    longint x_next;
    case (quadrant)
      0: begin
        x = 16 * amp;
        y = 0;
      end
      1: begin
        x = 0;
        y = 16 * amp;
      end
      2: begin
        x = -16 * amp;
        y = 0;
      end
      default: begin
        x = 0;
        y = -16 * amp;
      end
    endcase
    for (int i = 0; i < 16; i++) begin
      if (z >= 0) begin
        x_next = x - (y >>> i);
        y = y + (x >>> i);
        z = z - ATAN[i];
      end else begin
        x_next = x + (y >>> i);
        y = y - (x >>> i);
        z = z + ATAN[i];
      end
      x = x_next;
    end
    re = saturate((x + 8) >>> 4);
    im = saturate((y + 8) >>> 4);
  endfunction

  // ===========================================================================
  // Rotation stimulus and scoreboard
  // ===========================================================================

  longint expected_re[$];
  longint expected_im[$];
  longint expected_amp[$];
  longint expected_angle[$];

  longint stimulus_amp[$];
  longint stimulus_angle[$];
  bit stimulus_gap[$];

  function automatic void send_rotation(longint amp, longint angle, bit gap = 1'b0);
    longint re;
    longint im;
    rotate(amp, angle, re, im);
    expected_re.push_back(re);
    expected_im.push_back(im);
    expected_amp.push_back(amp);
    expected_angle.push_back(angle);
    stimulus_amp.push_back(amp);
    stimulus_angle.push_back(angle);
    stimulus_gap.push_back(gap);
  endfunction

  // One rotation per clock, with an idle clock where a gap is asked for
  bit idle_next = 1'b0;

  always @(posedge clk) begin
    rot_valid_in <= 1'b0;
    if (idle_next) begin
      idle_next <= 1'b0;
    end else if (stimulus_amp.size() != 0) begin
      rot_valid_in <= 1'b1;
      rot_amp <= AMP_W'(stimulus_amp.pop_front());
      rot_angle <= ANGLE_W'(stimulus_angle.pop_front());
      idle_next <= stimulus_gap.pop_front();
    end
  end

  always @(posedge clk) begin
    if (rst_n && rot_valid) begin
      if (expected_re.size() == 0) begin
        check(1'b0, "rotation output without input");
      end else begin
        automatic longint re = expected_re.pop_front();
        automatic longint im = expected_im.pop_front();
        automatic longint amp = expected_amp.pop_front();
        automatic longint angle = expected_angle.pop_front();
        check(longint'(rot_re) == re && longint'(rot_im) == im, $sformatf(
              "rotation a=%0d psi=%0d: expected (%0d, %0d), seen (%0d, %0d)",
              amp,
              angle,
              re,
              im,
              rot_re,
              rot_im
              ));
      end
    end
  end

  // ===========================================================================
  // Vectoring CORDIC model
  // ===========================================================================

  localparam longint ALPHA[18] = '{
      2097152,
      1238021,
      654136,
      332050,
      166669,
      83416,
      41718,
      20860,
      10430,
      5215,
      2608,
      1304,
      652,
      326,
      163,
      81,
      41,
      20
  };

  function automatic void vectorize(longint dx, longint dy, output longint angle,
                                    output longint sin_value, output longint cos_value,
                                    output longint magnitude);
    longint x;
    longint y;
    longint z;
    longint u;
    longint v;
    longint x_next;
    longint y_next;
    longint u_next;
    if (dy < 0) begin
      x = -8 * dy;
      y = -8 * dx;
      z = 1 << 23;
      u = -UNIT_START;
    end else begin
      x = 8 * dy;
      y = 8 * dx;
      z = 0;
      u = UNIT_START;
    end
    v = 0;
    for (int i = 0; i < 18; i++) begin
      if (y < 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - ALPHA[i];
        u_next = u + (v >>> i);
        v = v - (u >>> i);
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + ALPHA[i];
        u_next = u - (v >>> i);
        v = v + (u >>> i);
      end
      x = x_next;
      y = y_next;
      u = u_next;
    end
    angle = ((z + 128) & 64'hffffff) >> 8;
    sin_value = saturate((v + 32) >>> 6);
    cos_value = saturate((u + 32) >>> 6);
    magnitude = x >>> 3;
  endfunction

  longint vec_angle_expected[$];
  longint vec_sin_expected[$];
  longint vec_cos_expected[$];
  longint vec_magnitude_expected[$];
  longint vec_dx[$];
  longint vec_dy[$];

  function automatic void send_vector(longint dx, longint dy);
    longint angle;
    longint sin_value;
    longint cos_value;
    longint magnitude;
    vectorize(dx, dy, angle, sin_value, cos_value, magnitude);
    vec_angle_expected.push_back(angle);
    vec_sin_expected.push_back(sin_value);
    vec_cos_expected.push_back(cos_value);
    vec_magnitude_expected.push_back(magnitude);
    vec_dx.push_back(dx);
    vec_dy.push_back(dy);
  endfunction

  always @(posedge clk) begin
    vec_valid_in <= 1'b0;
    if (vec_dx.size() != 0) begin
      vec_valid_in <= 1'b1;
      vec_x <= VEC_IN_W'(vec_dy.pop_front());
      vec_y <= VEC_IN_W'(vec_dx.pop_front());
    end
    if (rst_n && vec_valid) begin
      if (vec_angle_expected.size() == 0) begin
        check(1'b0, "vector output without input");
      end else begin
        automatic longint angle = vec_angle_expected.pop_front();
        automatic longint sin_value = vec_sin_expected.pop_front();
        automatic longint cos_value = vec_cos_expected.pop_front();
        automatic longint magnitude = vec_magnitude_expected.pop_front();
        check(
            longint'(vec_angle) == angle && longint'(vec_sin) == sin_value
              && longint'(vec_cos) == cos_value && longint'(vec_magnitude) == magnitude,
            $sformatf(
            "vector: expected angle %0d sin %0d cos %0d magnitude %0d, seen %0d %0d %0d %0d",
            angle,
            sin_value,
            cos_value,
            magnitude,
            vec_angle,
            vec_sin,
            vec_cos,
            vec_magnitude
            ));
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================

  initial begin
    int radius_count[1024];
    longint corner_angles[$];

    swerling_addr = '0;
    aspect_addr   = '0;
    radius_index  = '0;
    cos_index_a   = '0;
    cos_index_b   = '0;
    void'($urandom(1));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Swerling draw table, TL then TH
    @(negedge clk);
    for (int addr = 0; addr < 512; addr++) begin
      swerling_addr = 9'(addr);
      @(posedge clk);
      @(negedge clk);
      if (addr < 192) begin
        check(swerling_data == {16'(swerling_low(addr + 1)), 16'(swerling_low(addr))}, $sformatf(
              "TL word %0d: seen %h", addr, swerling_data));
      end else if (addr >= 256 && addr < 448) begin
        check(swerling_data == {16'(swerling_high(addr - 255)), 16'(swerling_high(addr - 256))},
              $sformatf("TH word %0d: seen %h", addr - 256, swerling_data));
      end
    end
    check(swerling_low(0) == 56242, "TL[0] is 56,242");

    // Aspect table
    for (int addr = 0; addr < 512; addr++) begin
      aspect_addr = 9'(addr);
      @(posedge clk);
      @(negedge clk);
      if (addr <= 256) begin
        check(aspect_data == {16'(aspect(addr + 1)), 16'(aspect(addr))}, $sformatf(
              "TC word %0d: seen %h expected %h %h",
              addr,
              aspect_data,
              16'(aspect(
                  addr + 1
              )),
              16'(aspect(
                  addr
              ))
              ));
      end
    end
    check(aspect(0) == 39797 && aspect(256) == 0, "TC[0] is 39,797 and TC[256] is 0");

    // Box-Muller radius table, every index, and cosine table on both ports
    for (int k = 0; k < 1024; k++) begin
      radius_count[k] = 0;
    end
    begin
      real sums[1024];
      for (int k = 0; k < 1024; k++) sums[k] = 0.0;
      for (int u = 0; u < 65536; u++) begin
        automatic int bin = radius_bin(u);
        sums[bin] += -2.0 * $ln((real'(u) + 0.5) / 65536.0);
        radius_count[bin]++;
      end
      for (int k = 0; k < 1024; k++) begin
        automatic longint expected = 0;
        if (radius_count[k] != 0) begin
          expected = round_half_up(8192.0 * $sqrt(sums[k] / radius_count[k]));
        end
        radius_index = 10'(k);
        #1;
        check(longint'(radius) == expected, $sformatf(
              "RADIUS[%0d]: expected %0d, seen %0d", k, expected, radius));
      end
    end
    radius_index = 10'd512;
    #1;
    check(radius == 16'd39769, "RADIUS[512] is 39,769");
    for (int i = 0; i < 256; i++) begin
      cos_index_a = 8'(i);
      cos_index_b = 8'(255 - i);
      #1;
      check(longint'(cos_a) == gauss_cos(i) && longint'(cos_b) == gauss_cos(255 - i), $sformatf(
            "COS[%0d]: seen %0d and %0d", i, cos_a, cos_b));
    end

    // Rotation at the quarter-turn edges with the largest amplitude, where
    // the output reaches the saturation limits, then random operands
    @(posedge clk);
    for (int quarter = 0; quarter < 4; quarter++) begin
      for (int offset = -3; offset <= 3; offset++) begin
        corner_angles.push_back((quarter * (1 << 22) + offset + (1 << 24)) % (1 << 24));
        corner_angles.push_back((quarter * (1 << 22) + (1 << 21) + offset + (1 << 24)) % (1 << 24));
      end
    end
    foreach (corner_angles[i]) begin
      send_rotation(AMP_LIMIT, corner_angles[i]);
      send_rotation(AMP_LIMIT - 1, corner_angles[i]);
      send_rotation(0, corner_angles[i]);
    end
    for (int n = 0; n < ROTATIONS; n++) begin
      automatic longint amp = longint'($urandom()) % (1 << AMP_W);
      automatic longint angle = longint'($urandom()) % (1 << 24);
      if (n % 7 == 0) amp = AMP_LIMIT;
      if (n % 3 == 0) amp = amp % (AMP_LIMIT + 1);
      send_rotation(amp, angle, n % 5 == 0);
    end
    wait (stimulus_amp.size() == 0);
    repeat (40) @(posedge clk);
    check(expected_re.size() == 0, "every rotation came out");
    check(saturations_expected > 0, "amplitudes past the limit saturate");

    // Vectoring: the axes, where sin and cos reach the limits, then random
    // positions inside the input range
    saturations_expected = 0;
    send_vector(1000, 0);
    send_vector(-1000, 0);
    send_vector(0, 1000);
    send_vector(0, -1000);
    send_vector(0, 0);
    send_vector(VEC_LIMIT, 0);
    send_vector(-VEC_LIMIT, 0);
    send_vector(0, VEC_LIMIT);
    send_vector(0, -VEC_LIMIT);
    send_vector(VEC_LIMIT, VEC_LIMIT);
    send_vector(-VEC_LIMIT, -VEC_LIMIT);
    for (int n = 0; n < VECTORS; n++) begin
      automatic longint dx = (longint'({$urandom(), $urandom()}) % (VEC_LIMIT + 1));
      automatic longint dy = (longint'({$urandom(), $urandom()}) % (VEC_LIMIT + 1));
      if (n % 4 == 1) dx = dx >>> 20;
      if (n % 4 == 2) dy = dy >>> 20;
      send_vector(dx, dy);
    end
    wait (vec_dx.size() == 0);
    repeat (40) @(posedge clk);
    check(vec_angle_expected.size() == 0, "every vector came out");
    check(saturations_expected > 0, "sin and cos reach the limits on the axes");

    // Reset in mid-stream clears the valid pipeline
    for (int n = 0; n < 8; n++) send_rotation(1000, n * 100000);
    repeat (4) @(posedge clk);
    rst_n <= 1'b0;
    expected_re.delete();
    expected_im.delete();
    expected_amp.delete();
    expected_angle.delete();
    stimulus_amp.delete();
    stimulus_angle.delete();
    stimulus_gap.delete();
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (30) begin
      @(posedge clk);
      check(!rot_valid, "no rotation output after reset");
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
