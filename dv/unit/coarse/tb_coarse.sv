// =============================================================================
// tb_coarse.sv : coarse delay unit test wrapper
// =============================================================================

module tb_coarse
  import prt_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic [ GROUP_W-1:0] i_data,
    input  logic                i_gate,
    input  logic                i_tag_valid,
    input  logic [ PULSE_W-1:0] i_tag_pulse,
    input  logic [   CPI_W-1:0] i_tag_cpi,
    input  logic                i_tag_bank,
    input  logic                i_tag_cpi_first,
    input  logic                i_tag_empty,
    input  logic                i_flush,
    input  logic [COARSE_W-1:0] i_coarse_bank0,
    input  logic [COARSE_W-1:0] i_coarse_bank1,
    input  logic                i_cw_bank0,
    input  logic                i_cw_bank1,
    output logic [ GROUP_W-1:0] o_data,
    output logic                o_marker_valid,
    output logic                o_marker_set_present,
    output logic [ PULSE_W-1:0] o_marker_pulse,
    output logic [   CPI_W-1:0] o_marker_cpi,
    output logic                o_marker_bank,
    output logic                o_marker_cpi_first,
    output logic                o_idle,
    output logic [         3:0] o_tag_count
);

  // ===========================================================================
  // Stimulus mapping
  // ===========================================================================

  pulse_cmd_t       tag;
  scene_t     [1:0] scene;
  group_t           data_in;
  group_t           data_out;
  marker_t          marker;

  assign data_in = group_t'(i_data);
  assign o_data  = GROUP_W'(data_out);

  always_comb begin
    tag = '0;
    tag.valid = i_tag_valid;
    tag.info.pulse = i_tag_pulse;
    tag.info.cpi = i_tag_cpi;
    tag.info.bank = i_tag_bank;
    tag.info.cpi_first = i_tag_cpi_first;
    tag.info.scene_first = 1'b0;
  end

  // Only the coarse delay and CW flag differ between the two banks
  always_comb begin
    scene = '0;
    scene[0].coarse_delay = i_coarse_bank0;
    scene[1].coarse_delay = i_coarse_bank1;
    scene[0].cw_mode = i_cw_bank0;
    scene[1].cw_mode = i_cw_bank1;
    scene[0].pri = 16'(PRI_MIN_CLOCKS);
    scene[1].pri = 16'(PRI_MIN_CLOCKS);
  end

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  prt_coarse u_coarse (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_data     (data_in),
      .i_gate     (i_gate),
      .i_tag      (tag),
      .i_tag_empty(i_tag_empty),
      .i_scene    (scene),
      .i_flush    (i_flush),
      .o_data     (data_out),
      .o_marker   (marker),
      .o_idle     (o_idle),
      .o_tag_count(o_tag_count)
  );

  assign o_marker_valid = marker.valid;
  assign o_marker_set_present = marker.set_present;
  assign o_marker_pulse = marker.info.pulse;
  assign o_marker_cpi = marker.info.cpi;
  assign o_marker_bank = marker.info.bank;
  assign o_marker_cpi_first = marker.info.cpi_first;

  // ===========================================================================
  // Port checks
  // ===========================================================================

  a_tag_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tag_count <= 4'(TAG_FIFO_DEPTH));

  a_marker_no_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_marker_valid |-> !o_marker_set_present);

endmodule
