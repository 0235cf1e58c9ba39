// =============================================================================
// prt_sqrt.sv : pipelined integer square root, floor
// =============================================================================

module prt_sqrt #(
    parameter int IN_W  = 70,
    parameter int TAG_W = 1,
    parameter int OUT_W = IN_W / 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [ IN_W-1:0] i_radicand,
    input logic [TAG_W-1:0] i_tag,

    output logic             o_valid,
    output logic [OUT_W-1:0] o_root,
    output logic [TAG_W-1:0] o_tag
);

  localparam int STAGES = OUT_W;
  localparam int REM_W = OUT_W + 2;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  logic             valid_r    [STAGES];
  logic [REM_W-1:0] remainder_r[STAGES];
  logic [OUT_W-1:0] root_r     [STAGES];
  logic [ IN_W-1:0] radicand_r [STAGES];
  logic [TAG_W-1:0] tag_r      [STAGES];

  // ===========================================================================
  // Restoring iterations, one root bit per stage
  // ===========================================================================

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    logic [REM_W-1:0] remainder_in;
    logic [OUT_W-1:0] root_in;
    logic [ IN_W-1:0] radicand_in;
    logic             valid_in;
    logic [TAG_W-1:0] tag_in;
    logic [REM_W-1:0] shifted;
    logic [REM_W-1:0] trial;
    logic [  REM_W:0] difference;
    logic             fits;

    if (k == 0) begin : g_first
      assign remainder_in = '0;
      assign root_in = '0;
      assign radicand_in = i_radicand;
      assign valid_in = i_valid;
      assign tag_in = i_tag;
    end else begin : g_next
      assign remainder_in = remainder_r[k-1];
      assign root_in = root_r[k-1];
      assign radicand_in = radicand_r[k-1];
      assign valid_in = valid_r[k-1];
      assign tag_in = tag_r[k-1];
    end

    // Next radicand pair enters from the top
    assign shifted = (remainder_in << 2) | REM_W'(radicand_in[IN_W-1-:2]);
    assign trial = {root_in, 2'b01};
    // One subtractor serves as the compare
    assign difference = {1'b0, shifted} - {1'b0, trial};
    assign fits = !difference[REM_W];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[k] <= 1'b0;
      end else begin
        valid_r[k] <= valid_in;
      end
    end

    always_ff @(posedge i_clk) begin
      remainder_r[k] <= fits ? difference[REM_W-1:0] : shifted;
      root_r[k] <= {root_in[OUT_W-2:0], fits};
      radicand_r[k] <= {radicand_in[IN_W-3:0], 2'b00};
      tag_r[k] <= tag_in;
    end
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_root  = root_r[STAGES-1];
  assign o_tag   = tag_r[STAGES-1];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (IN_W % 2 == 0 && OUT_W == IN_W / 2)
    else $fatal(1, "prt_sqrt: IN_W must be even and OUT_W = IN_W / 2");
  end

  a_root_exact :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_valid |-> (remainder_r[STAGES-1] <= {1'b0, o_root, 1'b0})
  );
`endif

endmodule
