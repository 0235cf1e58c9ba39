// =============================================================================
// prt_amp_swerling.sv : Swerling-I draws per target and CPI
// =============================================================================

module prt_amp_swerling
  import prt_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    input  logic                      i_load_seed,
    input  logic [              31:0] i_seed,
    output logic                      o_done,
    input  logic                      i_rd_en,
    input  logic [TARGET_INDEX_W-1:0] i_rd_target,
    output logic [              15:0] o_rd_data
);

  localparam int DRAWS = MAX_TARGETS;
  localparam int COUNT_W = TARGET_INDEX_W;
  localparam logic [31:0] LFSR_MASK = 32'h8020_0003;
  localparam int LFSR_STEPS = 32;
  localparam int X_W = 15;
  localparam int LEAD_W = 4;
  localparam int INDEX_W = 8;
  localparam int RHO_W = 10;
  localparam int SHIFT_W = 4;
  localparam int DIRECT = 32;
  localparam int DRAW_W = 16;

  // ===========================================================================
  // LFSR and draw counter
  // ===========================================================================

  // x^32 + x^22 + x^2 + x + 1, Galois form, 32 steps per draw
  function automatic logic [31:0] lfsr_leap(logic [31:0] state);
    logic [31:0] next;
    next = state;
    for (int step = 0; step < LFSR_STEPS; step++) begin
      next = next[0] ? ((next >> 1) ^ LFSR_MASK) : (next >> 1);
    end
    return next;
  endfunction

  logic               drawing_r;
  logic [COUNT_W-1:0] count_r;
  logic [       31:0] lfsr_r;
  logic [       31:0] lfsr_next;

  assign lfsr_next = lfsr_leap(lfsr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drawing_r <= 1'b0;
      count_r   <= '0;
    end else if (i_start) begin
      drawing_r <= 1'b1;
      count_r   <= '0;
    end else if (drawing_r) begin
      count_r <= count_r + 1'b1;
      if (count_r == COUNT_W'(DRAWS - 1)) begin
        drawing_r <= 1'b0;
      end
    end
  end

  // Loaded at a scene's first set only, so the state runs on across CPIs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lfsr_r <= 32'd1;
    end else if (i_start && i_load_seed) begin
      lfsr_r <= (i_seed == '0) ? 32'd1 : i_seed;
    end else if (drawing_r) begin
      lfsr_r <= lfsr_next;
    end
  end

  // ===========================================================================
  // Stage 1: uniform variate
  // ===========================================================================

  logic               valid1_r;
  logic [       15:0] uniform1_r;
  logic [COUNT_W-1:0] target1_r;

  always_ff @(posedge i_clk) begin
    uniform1_r <= lfsr_next[31:16];
    target1_r  <= count_r;
  end

  // ===========================================================================
  // Stage 2: octave index
  // ===========================================================================

  logic               half;
  logic [    X_W-1:0] folded;
  logic [ LEAD_W-1:0] lead;
  logic [INDEX_W-1:0] index;
  logic [  RHO_W-1:0] rho;
  logic [SHIFT_W-1:0] shift;
  logic               valid2_r;
  logic [        8:0] addr2_r;
  logic [  RHO_W-1:0] rho2_r;
  logic [SHIFT_W-1:0] shift2_r;
  logic [COUNT_W-1:0] target2_r;

  assign half   = uniform1_r[15];
  assign folded = half ? ~uniform1_r[X_W-1:0] : uniform1_r[X_W-1:0];

  always_comb begin
    lead = '0;
    for (int b = 0; b < X_W; b++) begin
      if (folded[b]) begin
        lead = LEAD_W'(b);
      end
    end
  end

  // Octave q holds 16 entries from index 16·(q − 3), and values below 32 are
  // tabulated one for one
  always_comb begin
    if (folded < X_W'(DIRECT)) begin
      index = INDEX_W'(folded);
      rho   = '0;
      shift = '0;
    end else begin
      shift = SHIFT_W'(lead - LEAD_W'(4));
      index = {lead - LEAD_W'(3), 4'(folded >> shift)};
      rho   = RHO_W'(folded & ((X_W'(1) << shift) - 1'b1));
    end
  end

  always_ff @(posedge i_clk) begin
    addr2_r   <= {half, index};
    rho2_r    <= rho;
    shift2_r  <= shift;
    target2_r <= target1_r;
  end

  // ===========================================================================
  // Stage 3: table pair
  // ===========================================================================

  logic [       31:0] pair3;
  logic               valid3_r;
  logic [  RHO_W-1:0] rho3_r;
  logic [SHIFT_W-1:0] shift3_r;
  logic [COUNT_W-1:0] target3_r;

  prt_amp_swerling_rom u_rom (
      .i_clk (i_clk),
      .i_addr(addr2_r),
      .o_data(pair3)
  );

  always_ff @(posedge i_clk) begin
    rho3_r    <= rho2_r;
    shift3_r  <= shift2_r;
    target3_r <= target2_r;
  end

  // ===========================================================================
  // Stages 4 to 6: interpolate
  // ===========================================================================

  localparam int PRODUCT_W = DRAW_W + 1 + RHO_W + 1;

  logic signed [     DRAW_W:0] difference4_r;
  logic        [   DRAW_W-1:0] base4_r;
  logic        [    RHO_W-1:0] rho4_r;
  logic        [  SHIFT_W-1:0] shift4_r;
  logic        [  COUNT_W-1:0] target4_r;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [PRODUCT_W-1:0] rounding;
  logic        [   DRAW_W-1:0] scaled5_r;
  logic        [   DRAW_W-1:0] base5_r;
  logic        [  COUNT_W-1:0] target5_r;
  logic        [   DRAW_W-1:0] draw6_r;
  logic        [  COUNT_W-1:0] target6_r;
  logic                        valid4_r;
  logic                        valid5_r;
  logic                        valid6_r;

  always_ff @(posedge i_clk) begin
    difference4_r <= $signed({1'b0, pair3[31:16]}) - $signed({1'b0, pair3[15:0]});
    base4_r       <= pair3[15:0];
    rho4_r        <= rho3_r;
    shift4_r      <= shift3_r;
    target4_r     <= target3_r;
  end

  assign product  = PRODUCT_W'(difference4_r) * $signed({1'b0, rho4_r});
  assign rounding = (shift4_r == '0) ? '0 : PRODUCT_W'(1) <<< (shift4_r - 1'b1);

  always_ff @(posedge i_clk) begin
    scaled5_r <= DRAW_W'((product + rounding) >>> shift4_r);
    base5_r   <= base4_r;
    target5_r <= target4_r;
    draw6_r   <= base5_r + scaled5_r;
    target6_r <= target5_r;
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid1_r <= 1'b0;
      valid2_r <= 1'b0;
      valid3_r <= 1'b0;
      valid4_r <= 1'b0;
      valid5_r <= 1'b0;
      valid6_r <= 1'b0;
    end else begin
      valid1_r <= drawing_r;
      valid2_r <= valid1_r;
      valid3_r <= valid2_r;
      valid4_r <= valid3_r;
      valid5_r <= valid4_r;
      valid6_r <= valid5_r;
    end
  end

  assign o_done = !(drawing_r || valid1_r || valid2_r || valid3_r || valid4_r || valid5_r || valid6_r);

  // ===========================================================================
  // Draw RAM
  // ===========================================================================

  prt_ram_sp #(
      .DEPTH(DRAWS),
      .WIDTH(DRAW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (valid6_r || i_rd_en),
      .i_we   (valid6_r),
      .i_addr (valid6_r ? target6_r : i_rd_target),
      .i_wdata(draw6_r),
      .o_rdata(o_rd_data)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_read_while_drawing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> o_done);

  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_done);

  a_lfsr_alive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) drawing_r |-> lfsr_r != '0);

  a_index_in_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid2_r |-> addr2_r[7:0] < 8'd192);
`endif

endmodule
