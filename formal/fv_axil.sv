// =============================================================================
// fv_axil.sv : proof harness for the AXI4-Lite register file
// =============================================================================

module fv_axil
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
  // Manager
  // ===========================================================================

  // A request is held, with its payload, until its ready, as AXI requires
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   wvalid;
  logic                   wready;
  logic [           31:0] wdata;
  logic [            3:0] wstrb;
  logic                   bvalid;
  logic                   bready;
  logic [            1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   rvalid;
  logic                   rready;
  logic [           31:0] rdata;
  logic [            1:0] rresp;

  logic                   aw_hold_r;
  logic [AXIL_ADDR_W-1:0] aw_addr_r;
  logic                   w_hold_r;
  logic [           31:0] w_data_r;
  logic [            3:0] w_strb_r;
  logic                   ar_hold_r;
  logic [AXIL_ADDR_W-1:0] ar_addr_r;

  assign awvalid = aw_hold_r || i_stim[0];
  assign awaddr  = aw_hold_r ? aw_addr_r : i_stim[16+:AXIL_ADDR_W];
  assign wvalid  = w_hold_r || i_stim[1];
  assign wdata   = w_hold_r ? w_data_r : i_stim[32+:32];
  assign wstrb   = w_hold_r ? w_strb_r : i_stim[64+:4];
  assign arvalid = ar_hold_r || i_stim[2];
  assign araddr  = ar_hold_r ? ar_addr_r : i_stim[72+:AXIL_ADDR_W];
  assign bready  = i_stim[3];
  assign rready  = i_stim[4];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_hold_r <= 1'b0;
      w_hold_r  <= 1'b0;
      ar_hold_r <= 1'b0;
    end else begin
      aw_hold_r <= awvalid && !awready;
      w_hold_r  <= wvalid && !wready;
      ar_hold_r <= arvalid && !arready;
    end
  end

  always_ff @(posedge i_clk) begin
    aw_addr_r <= awaddr;
    w_data_r  <= wdata;
    w_strb_r  <= wstrb;
    ar_addr_r <= araddr;
  end

  // ===========================================================================
  // Status sources
  // ===========================================================================

  logic        [  COUNTERS-1:0][31:0] counter;
  status_rec_t                        record;
  log_evt_t                           log_head;
  ctrl_t                              ctrl;
  logic        [AXI_ADDR_W-1:0]       desc_addr;
  logic                               doorbell;
  logic                               irq;
  logic        [  COUNTERS-1:0]       counter_clear;
  logic                               log_pop;

  assign counter  = {COUNTERS{i_stim[96+:32]}};
  assign record   = status_rec_t'({10{i_stim[128+:32]}});
  assign log_head = log_evt_t'(i_stim[160+:$bits(log_evt_t)]);

  prt_axil_regs #(
      .BUILD(BUILD_W)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (awvalid),
      .o_axil_awready    (awready),
      .i_axil_awaddr     (awaddr),
      .i_axil_wvalid     (wvalid),
      .o_axil_wready     (wready),
      .i_axil_wdata      (wdata),
      .i_axil_wstrb      (wstrb),
      .o_axil_bvalid     (bvalid),
      .i_axil_bready     (bready),
      .o_axil_bresp      (bresp),
      .i_axil_arvalid    (arvalid),
      .o_axil_arready    (arready),
      .i_axil_araddr     (araddr),
      .o_axil_rvalid     (rvalid),
      .i_axil_rready     (rready),
      .o_axil_rdata      (rdata),
      .o_axil_rresp      (rresp),
      .o_ctrl            (ctrl),
      .o_desc_addr       (desc_addr),
      .o_doorbell        (doorbell),
      .i_status          (i_stim[224+:8]),
      .i_desc_result     (i_stim[232+:32]),
      .i_scene_active_id (i_stim[264+:32]),
      .i_scene_pending_id(i_stim[296+:32]),
      .i_irq_event       (i_stim[328+:IRQ_BITS]),
      .o_irq             (irq),
      .i_counter         (counter),
      .o_counter_clear   (counter_clear),
      .i_record_valid    (i_stim[5]),
      .i_record          (record),
      .i_log_head        (log_head),
      .i_log_count       (i_stim[336+:7]),
      .o_log_pop         (log_pop)
  );

endmodule
