// =============================================================================
// prt_host_cover.sv : descriptor result and scene cover points
// =============================================================================

module prt_host_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_accepted,
    input logic       i_rejected,
    input logic [3:0] i_reason,
    input logic       i_swap_pending,
    input logic       i_irq,
    input logic       i_record,
    input logic       i_new_cw,
    input logic       i_clutter_cw,
    input logic       i_notice_short
);

  // Reason codes of the Interface specification, section 4.5
  localparam logic [3:0] CRC = 4'd1;
  localparam logic [3:0] BUDGET = 4'd2;
  localparam logic [3:0] WINDOW = 4'd3;
  localparam logic [3:0] STEP = 4'd4;
  localparam logic [3:0] RANGE = 4'd5;
  localparam logic [3:0] BUS = 4'd6;
  localparam logic [3:0] BUSY = 4'd7;
  localparam logic [3:0] MODE = 4'd8;

  host_desc_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accepted);
  host_reject_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == CRC);
  host_reject_budget :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == BUDGET);
  host_reject_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == WINDOW);
  host_reject_step :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == STEP);
  host_reject_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == RANGE);
  host_reject_bus :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == BUS);
  host_reject_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == BUSY);
  host_reject_mode :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == MODE);
  host_reject_step_cw :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == STEP && i_new_cw);
  host_reject_range_cw_clutter :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == RANGE && i_clutter_cw);
  host_reject_range_notice :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rejected && i_reason == RANGE && i_notice_short);
  host_cw_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_accepted && i_new_cw);
  host_pending_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_pending);
  host_irq :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_irq);
  host_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_record);

endmodule

bind prt_host prt_host_cover host_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_accepted    (accepted),
    .i_rejected    (rejected),
    .i_reason      (reject_reason),
    .i_swap_pending(i_scene_swap && o_scene_pending),
    .i_irq         (o_irq),
    .i_record      (i_record_valid),
    .i_new_cw      (scene[load_bank].cw_mode),
    .i_clutter_cw  (scene[load_bank].cw_mode && ctrl.clutter_enable && range_ok),
    .i_notice_short(scene[load_bank].cw_mode && !scene[load_bank].update_internal
                    && (32'(scene[load_bank].gate_delay) + 32'(scene[load_bank].coarse_delay)
                        < 32'(prt_pkg::CW_NOTICE_MIN_CLOCKS)))
);
