// =============================================================================
// prt_host_cover.sv : descriptor result and scene cover points
// =============================================================================

module prt_host_cover (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_accepted,
    input logic       i_rejected,
    input logic [2:0] i_reason,
    input logic       i_swap_pending,
    input logic       i_irq,
    input logic       i_record
);

  // Reason codes of the Interface specification, section 4.5
  localparam logic [2:0] CRC = 3'd1;
  localparam logic [2:0] BUDGET = 3'd2;
  localparam logic [2:0] WINDOW = 3'd3;
  localparam logic [2:0] STEP = 3'd4;
  localparam logic [2:0] RANGE = 3'd5;
  localparam logic [2:0] BUS = 3'd6;
  localparam logic [2:0] BUSY = 3'd7;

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
    .i_record      (i_record_valid)
);
