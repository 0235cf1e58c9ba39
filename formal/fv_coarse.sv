// =============================================================================
// fv_coarse.sv : proof harness for the coarse delay tags
// =============================================================================

module fv_coarse
  import prt_pkg::*;
#(
    parameter int STIM_W = 512
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [STIM_W-1:0] i_stim
);

  // ===========================================================================
  // Start in reset
  // ===========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always @(*) begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end
`endif

  // ===========================================================================
  // Ingress and timing as they drive the coarse delay
  // ===========================================================================

  // One coarse delay of 0 to 15 clocks for both banks, taken in reset. Tags
  // come at least SPACING clocks apart and each gate closes before the next
  // tag, as the shortest PRI keeps them in the block.
  localparam int DELAY_SMALL_W = 4;
  localparam int SPACING = 12;
  localparam int SPACE_W = 4;

  logic       [DELAY_SMALL_W-1:0] delay_r;
  logic       [      SPACE_W-1:0] since_tag_r;
  logic                           gate_open_r;
  logic       [      PULSE_W-1:0] pulse_r;
  logic                           tag_go;
  logic                           tag_empty;
  logic                           gate;
  pulse_cmd_t                     tag;
  scene_t     [              1:0] scene;
  logic                           flush;
  group_t                         data_out;
  marker_t                        marker;
  logic                           idle;
  logic       [              3:0] tag_count;

  assign tag_go = i_stim[0] && !gate_open_r && (since_tag_r >= SPACE_W'(SPACING))
                  && (tag_count < 4'(TAG_FIFO_DEPTH));
  assign tag_empty = i_stim[1] && i_stim[2];
  assign gate = (tag_go && !tag_empty)
                || (gate_open_r && !i_stim[3] && (since_tag_r < SPACE_W'(SPACING - 2)));
  assign flush = (&i_stim[7:4]) && idle && !tag_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r     <= i_stim[8+:DELAY_SMALL_W];
      since_tag_r <= SPACE_W'(SPACING);
      gate_open_r <= 1'b0;
      pulse_r     <= '0;
    end else begin
      gate_open_r <= gate;
      if (tag_go) begin
        since_tag_r <= '0;
        pulse_r     <= pulse_r + 1'b1;
      end else if (since_tag_r != '1) begin
        since_tag_r <= since_tag_r + 1'b1;
      end
    end
  end

  always_comb begin
    tag = '0;
    tag.valid = tag_go;
    tag.info.pulse = pulse_r;
    tag.info.bank = i_stim[12];
    tag.info.cpi_first = i_stim[13];
    for (int bank = 0; bank < 2; bank++) begin
      scene[bank] = '0;
      scene[bank].coarse_delay = COARSE_W'(delay_r);
    end
  end

  prt_coarse #(
      .BUILD(BUILD_W)
  ) u_coarse (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_data     (group_t'(i_stim[64+:GROUP_W])),
      .i_gate     (gate),
      .i_tag      (tag),
      .i_tag_empty(tag_empty),
      .i_scene    (scene),
      .i_flush    (flush),
      .o_data     (data_out),
      .o_marker   (marker),
      .o_idle     (idle),
      .o_tag_count(tag_count)
  );

endmodule
