// =============================================================================
// prt_gate_cover.sv : continuous-wave gate cover points
// =============================================================================

module prt_gate_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cw_start,
    input logic i_join,
    input logic i_join_delayed,
    input logic i_stop,
    input logic i_stop_delayed
);

  ingress_cw_gate_open :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cw_start);
  ingress_cw_update_join :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_join && !i_join_delayed);
  ingress_cw_update_join_delayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_join_delayed);
  ingress_cw_gate_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stop && !i_stop_delayed);
  ingress_cw_gate_stop_delayed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_stop_delayed);

endmodule

bind prt_gate prt_gate_cover gate_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cw_start    (i_cmd.valid && i_cw && !cmd_join),
    .i_join        (cmd_join),
    .i_join_delayed(cmd_join && (i_delay != '0)),
    .i_stop        (stop_take),
    .i_stop_delayed(stop_take && (cw_delay_r != '0))
);
