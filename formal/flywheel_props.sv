// =============================================================================
// flywheel_props.sv : flywheel strobe progress and compute command count
// =============================================================================

module prt_flywheel_props
  import prt_pkg::*;
#(
    parameter int ELAPSED_W = 17
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input ctrl_t            i_ctrl,
    input scene_t           next_scene,
    input logic       [1:0] state_r,
    input logic             strobe,
    input pulse_cmd_t       o_compute_cmd,
    input logic             o_flush
);

  localparam logic [1:0] RUN = 2'd2;

  // ===========================================================================
  // Clocks since the last strobe
  // ===========================================================================

  logic [ELAPSED_W-1:0] gap_r;
  logic [ELAPSED_W-1:0] limit;
  logic [          4:0] late;
  logic                 locked;

  assign late   = (next_scene.late > 5'(LATE_MAX_CLOCKS)) ? 5'(LATE_MAX_CLOCKS) : next_scene.late;
  assign limit  = ELAPSED_W'(next_scene.pri) + ELAPSED_W'(late);
  assign locked = (state_r == RUN) && i_ctrl.enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || strobe || (state_r != RUN)) begin
      gap_r <= ELAPSED_W'(1);
    end else if (gap_r != '1) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // ===========================================================================
  // Compute commands since the last strobe
  // ===========================================================================

  // A command on the port in the strobe clock counts against the new pulse,
  // and a flush voids every command before it
  logic [1:0] commands_base;
  logic [1:0] commands_r;

  assign commands_base = (strobe || o_flush) ? 2'd0 : commands_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commands_r <= '0;
    end else if (commands_base != 2'd3) begin
      commands_r <= commands_base + 2'(o_compute_cmd.valid);
    end else begin
      commands_r <= commands_base;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      a_one_command_per_pulse : assert (commands_r <= 2'd1);
      c_command_then_strobe : cover (strobe && (commands_r == 2'd1) && (state_r == RUN));
`ifdef FV_PROGRESS
      a_strobe_in_time : assert (!locked || (gap_r <= limit));
      c_flywheel_run : cover (locked && strobe && (gap_r == limit) && (late != '0));
`endif
    end
  end
`else
  a_one_command_per_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commands_r <= 2'd1);

  a_strobe_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) locked |-> gap_r <= limit);

  c_command_then_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) strobe && commands_r == 2'd1);

  c_flywheel_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) locked && strobe && gap_r == limit);
`endif

endmodule
