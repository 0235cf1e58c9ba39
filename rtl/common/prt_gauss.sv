// =============================================================================
// prt_gauss.sv : LFSR and Box-Muller complex Gaussian source
// =============================================================================

module prt_gauss #(
    parameter logic [31:0] SEED_HI = 32'h6A09_E667,
    parameter logic [31:0] SEED_LO = 32'hBB67_AE85
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_load,
    input logic [31:0] i_seed,
    input logic        i_advance,

    output logic               o_valid,
    output logic signed [15:0] o_re,
    output logic signed [15:0] o_im
);

  localparam int U_W = 16;
  localparam int ANGLE_W = 10;
  localparam int MANT_W = 5;
  localparam int ZEROS_W = 5;
  localparam int INDEX_W = ZEROS_W + MANT_W;
  localparam int TABLE_W = 16;
  localparam int TRIG_W = TABLE_W + 1;
  localparam int PROD_W = TABLE_W + TRIG_W;
  localparam int OUT_W = 16;
  localparam int ROUND_SHIFT = 16;
  localparam int LATENCY = 6;
  localparam int OUT_LIMIT = 19885;

  // ===========================================================================
  // Uniform bits
  // ===========================================================================

  // Bits 31:26 of each word are not drawn on
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] word;
  /* verilator lint_on UNUSEDSIGNAL */

  prt_lfsr #(
      .SEED_HI(SEED_HI),
      .SEED_LO(SEED_LO)
  ) u_lfsr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_load),
      .i_seed (i_seed),
      .i_step (i_advance),
      .o_word (word)
  );

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_load || i_advance};
    end
  end

  // ===========================================================================
  // Radius index and angle
  // ===========================================================================

  function automatic logic [ZEROS_W-1:0] leading_zeros(logic [U_W-1:0] value);
    logic [ZEROS_W-1:0] zeros;
    zeros = ZEROS_W'(U_W);
    for (int b = 0; b < U_W; b++) begin
      if (value[b]) begin
        zeros = ZEROS_W'(U_W - 1 - b);
      end
    end
    return zeros;
  endfunction

  logic [    U_W-1:0] uniform;
  logic [ZEROS_W-1:0] zeros;
  // Only the bits below the leading one form the index
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    U_W-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [INDEX_W-1:0] index_r;
  logic [ANGLE_W-1:0] angle_r;

  assign uniform = word[U_W-1:0];
  assign zeros = leading_zeros(uniform);
  assign normalized = uniform << zeros;

  always_ff @(posedge i_clk) begin
    index_r <= {zeros, normalized[U_W-2-:MANT_W]};
    angle_r <= word[U_W+:ANGLE_W];
  end

  // ===========================================================================
  // Tables
  // ===========================================================================

  logic [TABLE_W-1:0] radius;
  logic [TABLE_W-1:0] cos_a;
  logic [TABLE_W-1:0] cos_b;
  logic [TABLE_W-1:0] radius_r;
  logic [TABLE_W-1:0] cos_a_r;
  logic [TABLE_W-1:0] cos_b_r;
  logic [        1:0] quadrant_r;

  prt_gauss_rom u_rom (
      .i_radius_index(index_r),
      .i_cos_index_a (angle_r[7:0]),
      .i_cos_index_b (~angle_r[7:0]),
      .o_radius      (radius),
      .o_cos_a       (cos_a),
      .o_cos_b       (cos_b)
  );

  always_ff @(posedge i_clk) begin
    radius_r   <= radius;
    cos_a_r    <= cos_a;
    cos_b_r    <= cos_b;
    quadrant_r <= angle_r[ANGLE_W-1-:2];
  end

  // ===========================================================================
  // Quadrant
  // ===========================================================================

  logic signed [ TRIG_W-1:0] cos_pos;
  logic signed [ TRIG_W-1:0] sin_pos;
  logic signed [ TRIG_W-1:0] cos_r;
  logic signed [ TRIG_W-1:0] sin_r;
  logic        [TABLE_W-1:0] radius_q_r;

  assign cos_pos = $signed({1'b0, cos_a_r});
  assign sin_pos = $signed({1'b0, cos_b_r});

  always_ff @(posedge i_clk) begin
    radius_q_r <= radius_r;
    case (quadrant_r)
      2'd0: begin
        cos_r <= cos_pos;
        sin_r <= sin_pos;
      end
      2'd1: begin
        cos_r <= -sin_pos;
        sin_r <= cos_pos;
      end
      2'd2: begin
        cos_r <= -cos_pos;
        sin_r <= -sin_pos;
      end
      default: begin
        cos_r <= sin_pos;
        sin_r <= -cos_pos;
      end
    endcase
  end

  // ===========================================================================
  // Products and rounding
  // ===========================================================================

  logic signed [PROD_W-1:0] prod_re_r;
  logic signed [PROD_W-1:0] prod_im_r;
  logic signed [ OUT_W-1:0] out_re_r;
  logic signed [ OUT_W-1:0] out_im_r;

  localparam logic signed [PROD_W-1:0] HALF = PROD_W'(1 << (ROUND_SHIFT - 1));

  always_ff @(posedge i_clk) begin
    prod_re_r <= $signed({1'b0, radius_q_r}) * cos_r;
    prod_im_r <= $signed({1'b0, radius_q_r}) * sin_r;
  end

  always_ff @(posedge i_clk) begin
    out_re_r <= OUT_W'((prod_re_r + HALF) >>> ROUND_SHIFT);
    out_im_r <= OUT_W'((prod_im_r + HALF) >>> ROUND_SHIFT);
  end

  assign o_valid = valid_r[LATENCY-1];
  assign o_re = out_re_r;
  assign o_im = out_im_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_output_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (o_re <= OUT_W'(OUT_LIMIT)) && (o_re >= -OUT_W'(OUT_LIMIT))
             && (o_im <= OUT_W'(OUT_LIMIT)) && (o_im >= -OUT_W'(OUT_LIMIT)));
`endif

endmodule
