// =============================================================================
// axil_props.sv : AXI4-Lite subordinate handshake and progress properties
// =============================================================================

module prt_axil_regs_props (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_axil_awvalid,
    input logic        o_axil_awready,
    input logic        i_axil_wvalid,
    input logic        o_axil_wready,
    input logic        o_axil_bvalid,
    input logic        i_axil_bready,
    input logic [ 1:0] o_axil_bresp,
    input logic        i_axil_arvalid,
    input logic        o_axil_arready,
    input logic        o_axil_rvalid,
    input logic        i_axil_rready,
    input logic [31:0] o_axil_rdata,
    input logic [ 1:0] o_axil_rresp,
    input logic        write_go
);

  // ===========================================================================
  // Requests and responses in flight
  // ===========================================================================

  logic        aw_fire;
  logic        w_fire;
  logic        b_fire;
  logic        ar_fire;
  logic        r_fire;
  logic [ 1:0] aw_open_r;
  logic [ 1:0] w_open_r;
  logic [ 1:0] ar_open_r;
  logic        owed;
  logic        owed_r;
  logic        b_stall_r;
  logic [ 1:0] bresp_r;
  logic        r_stall_r;
  logic [31:0] rdata_r;
  logic [ 1:0] rresp_r;

  assign aw_fire = i_axil_awvalid && o_axil_awready;
  assign w_fire  = i_axil_wvalid && o_axil_wready;
  assign b_fire  = o_axil_bvalid && i_axil_bready;
  assign ar_fire = i_axil_arvalid && o_axil_arready;
  assign r_fire  = o_axil_rvalid && i_axil_rready;

  // A write whose address and data are both in, with no response shown
  assign owed    = (aw_open_r != '0) && (w_open_r != '0) && !o_axil_bvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_open_r <= '0;
      w_open_r  <= '0;
      ar_open_r <= '0;
      owed_r    <= 1'b0;
      b_stall_r <= 1'b0;
      r_stall_r <= 1'b0;
    end else begin
      aw_open_r <= aw_open_r + 2'(aw_fire) - 2'(b_fire);
      w_open_r  <= w_open_r + 2'(w_fire) - 2'(b_fire);
      ar_open_r <= ar_open_r + 2'(ar_fire) - 2'(r_fire);
      owed_r    <= owed;
      b_stall_r <= o_axil_bvalid && !i_axil_bready;
      r_stall_r <= o_axil_rvalid && !i_axil_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    bresp_r <= o_axil_bresp;
    rdata_r <= o_axil_rdata;
    rresp_r <= o_axil_rresp;
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

`ifdef FORMAL
  always @(posedge i_clk) begin
    a_quiet_in_reset : assert (i_rst_n || !(o_axil_awready || o_axil_wready || o_axil_arready));
    if (i_rst_n) begin
      a_b_held : assert (!b_stall_r || (o_axil_bvalid && (o_axil_bresp == bresp_r)));
      a_r_held :
      assert (!r_stall_r || (o_axil_rvalid && (o_axil_rdata == rdata_r)
                                        && (o_axil_rresp == rresp_r)));
      a_b_has_request : assert (!o_axil_bvalid || ((aw_open_r != '0) && (w_open_r != '0)));
      a_write_open : assert ((aw_open_r <= 2'd2) && (w_open_r <= 2'd2));
      a_r_has_request : assert (o_axil_rvalid == (ar_open_r == 2'd1));
      a_read_open : assert (ar_open_r <= 2'd1);
      a_write_progress : assert (!(owed && owed_r));
      a_single_write : assert (!(write_go && o_axil_bvalid));
      c_back_to_back : cover (b_fire && (aw_open_r == 2'd2) && (w_open_r == 2'd2));
      c_read_stall : cover (r_stall_r && ar_fire == 1'b0 && i_axil_arvalid);
    end
  end
`else
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);

  a_b_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));

  a_r_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ) && $stable(
      o_axil_rresp
  ));

  a_b_has_request :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid |-> aw_open_r != '0 && w_open_r != '0
  );

  a_write_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_open_r <= 2'd2 && w_open_r <= 2'd2);

  a_r_has_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_axil_rvalid == (ar_open_r == 2'd1));

  a_read_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_open_r <= 2'd1);

  a_write_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed |=> !owed);

  a_single_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_go |-> !o_axil_bvalid);

  c_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) b_fire && aw_open_r == 2'd2);
`endif

endmodule
