// =============================================================================
// tb_top_xcheck.sv : known control outputs of a top netlist
// =============================================================================

module tb_top_xcheck;

  import prt_pkg::*;

  localparam int RESET_CLOCKS = 8;
  localparam int CHECK_CLOCKS = 400;
  localparam int READ_LIMIT = 64;
  localparam int CONTROL_W = 15;
  localparam int QUIET_W = 12;

  // ID register, as the Interface specification gives it
  localparam logic [AXIL_ADDR_W-1:0] ID_ADDRESS = 12'h000;
  localparam logic [31:0] ID_EXPECTED = 32'h5052_5453;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // ===========================================================================
  // Ports
  // ===========================================================================

  // Payloads may stay X, so outputs other than the control bits go unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          clk;
  logic                          rst_n;

  logic        [      LANES-1:0] adc_valid;
  group_t                        adc_data;
  logic        [      LANES-1:0] adc_ovr;
  logic                          trigger;

  logic                          axil_awvalid;
  logic                          axil_awready;
  logic        [AXIL_ADDR_W-1:0] axil_awaddr;
  logic                          axil_wvalid;
  logic                          axil_wready;
  logic        [           31:0] axil_wdata;
  logic        [            3:0] axil_wstrb;
  logic                          axil_bvalid;
  logic                          axil_bready;
  logic        [            1:0] axil_bresp;
  logic                          axil_arvalid;
  logic                          axil_arready;
  logic        [AXIL_ADDR_W-1:0] axil_araddr;
  logic                          axil_rvalid;
  logic                          axil_rready;
  logic        [           31:0] axil_rdata;
  logic        [            1:0] axil_rresp;

  logic                          axi_arvalid;
  logic                          axi_arready;
  logic        [   AXI_ID_W-1:0] axi_arid;
  logic        [ AXI_ADDR_W-1:0] axi_araddr;
  logic        [            7:0] axi_arlen;
  logic        [            2:0] axi_arsize;
  logic        [            1:0] axi_arburst;
  logic        [            3:0] axi_arcache;
  logic        [            2:0] axi_arprot;
  logic                          axi_rvalid;
  logic                          axi_rready;
  logic        [   AXI_ID_W-1:0] axi_rid;
  logic        [ AXI_DATA_W-1:0] axi_rdata;
  logic        [            1:0] axi_rresp;
  logic                          axi_rlast;

  logic        [      LANES-1:0] dac_valid;
  group_t                        dac_data;
  logic        [      LANES-1:0] dac_ovr;
  logic                          pulse_marker;
  logic                          cpi_marker;
  logic                          irq;
  logic                          record_valid;
  status_rec_t                   record;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Design
  // ===========================================================================

  prt_top u_top (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_adc_valid   (adc_valid),
      .i_adc_data    (adc_data),
      .i_adc_ovr     (adc_ovr),
      .i_trigger     (trigger),
      .i_axil_awvalid(axil_awvalid),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr (axil_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (axil_wvalid),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  (axil_wdata),
      .i_axil_wstrb  (axil_wstrb),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (axil_bready),
      .o_axil_bresp  (axil_bresp),
      .i_axil_arvalid(axil_arvalid),
      .o_axil_arready(axil_arready),
      .i_axil_araddr (axil_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (axil_rready),
      .o_axil_rdata  (axil_rdata),
      .o_axil_rresp  (axil_rresp),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (axi_arready),
      .o_axi_arid    (axi_arid),
      .o_axi_araddr  (axi_araddr),
      .o_axi_arlen   (axi_arlen),
      .o_axi_arsize  (axi_arsize),
      .o_axi_arburst (axi_arburst),
      .o_axi_arcache (axi_arcache),
      .o_axi_arprot  (axi_arprot),
      .i_axi_rvalid  (axi_rvalid),
      .o_axi_rready  (axi_rready),
      .i_axi_rid     (axi_rid),
      .i_axi_rdata   (axi_rdata),
      .i_axi_rresp   (axi_rresp),
      .i_axi_rlast   (axi_rlast),
      .o_dac_valid   (dac_valid),
      .o_dac_data    (dac_data),
      .o_dac_ovr     (dac_ovr),
      .o_pulse_marker(pulse_marker),
      .o_cpi_marker  (cpi_marker),
      .o_irq         (irq),
      .o_record_valid(record_valid),
      .o_record      (record)
  );

  // ===========================================================================
  // Clock and idle inputs
  // ===========================================================================

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    rst_n        = 1'b0;
    adc_valid    = '0;
    adc_data     = '0;
    adc_ovr      = '0;
    trigger      = 1'b0;
    axil_awvalid = 1'b0;
    axil_awaddr  = '0;
    axil_wvalid  = 1'b0;
    axil_wdata   = '0;
    axil_wstrb   = '0;
    axil_bready  = 1'b0;
    axil_arvalid = 1'b0;
    axil_araddr  = '0;
    axil_rready  = 1'b0;
    axi_arready  = 1'b0;
    axi_rvalid   = 1'b0;
    axi_rid      = '0;
    axi_rdata    = '0;
    axi_rresp    = '0;
    axi_rlast    = 1'b0;
  end

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  logic [CONTROL_W-1:0] control;
  logic [  QUIET_W-1:0] quiet;

  assign control = {
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    axi_arvalid,
    axi_rready,
    dac_valid,
    pulse_marker,
    cpi_marker,
    irq,
    record_valid
  };

  // Outputs held low in reset
  assign quiet = {
    axil_awready,
    axil_wready,
    axil_arready,
    axi_arvalid,
    dac_valid,
    pulse_marker,
    cpi_marker,
    irq,
    record_valid
  };

  // Clocks since the edge that entered reset and since its release
  int reset_edges;
  int released_edges;
  int checks;
  int failures;

  initial begin
    reset_edges    = 0;
    released_edges = 0;
    checks         = 0;
    failures       = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges <= reset_edges + 1;
    end else begin
      released_edges <= released_edges + 1;
    end
    if (rst_n || reset_edges >= 1) begin
      checks <= checks + 1;
    end
  end

  // ===========================================================================
  // Sequence: reset, a read in the first clock after it, then idle
  // ===========================================================================

  int read_clocks;

  initial begin
    repeat (RESET_CLOCKS) @(posedge clk);

    // First clock after reset: the read address goes with the release
    @(negedge clk);
    rst_n        = 1'b1;
    axil_arvalid = 1'b1;
    axil_araddr  = ID_ADDRESS;
    axil_rready  = 1'b1;

    read_clocks  = 0;
    forever begin
      @(posedge clk);
      if (axil_arready === 1'b1 || read_clocks >= READ_LIMIT) break;
      read_clocks++;
    end
    @(negedge clk);
    axil_arvalid = 1'b0;
    axil_araddr  = '0;

    forever begin
      if (axil_rvalid === 1'b1 || read_clocks >= READ_LIMIT) break;
      @(posedge clk);
      read_clocks++;
    end
    if (axil_rvalid !== 1'b1) begin
      failures++;
      $error("no read response within %0d clocks of the release", READ_LIMIT);
    end else if (axil_rdata !== ID_EXPECTED || axil_rresp !== RESP_OKAY) begin
      failures++;
      $error("ID read after reset: data %h response %b, expected %h response %b", axil_rdata,
             axil_rresp, ID_EXPECTED, RESP_OKAY);
    end else begin
      $display("ID read in the first clock after reset: %h after %0d clocks", axil_rdata,
               read_clocks + 1);
    end
    @(posedge clk);
    @(negedge clk);
    axil_rready = 1'b0;

    wait (released_edges >= CHECK_CLOCKS);
    @(negedge clk);
    $display("top x-check: %0d clocks, %0d of them in reset, and one read checked, %0d failed",
             checks, RESET_CLOCKS - 1, failures);
    $finish;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The first edge in reset sets every registered output, so checks start at
  // the second one
  a_known_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges >= 1 |-> !$isunknown(control))
  else begin
    failures++;
    $error("control output unknown in reset: %b", control);
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges >= 1 |-> quiet == '0)
  else begin
    failures++;
    $error("output active in reset: %b", quiet);
  end

  a_known_after_reset :
  assert property (@(posedge clk) rst_n |-> !$isunknown(control))
  else begin
    failures++;
    $error("control output unknown %0d clocks after reset: %b", released_edges, control);
  end

  a_dac_valid_after_reset :
  assert property (@(posedge clk) rst_n && released_edges >= 1 |-> dac_valid == '1)
  else begin
    failures++;
    $error("o_dac_valid not all ones %0d clocks after reset: %b", released_edges, dac_valid);
  end

endmodule
