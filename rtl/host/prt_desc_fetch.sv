// =============================================================================
// prt_desc_fetch.sv : AXI4 read manager for scene descriptors
// =============================================================================

module prt_desc_fetch
  import prt_pkg::*;
#(
    parameter int MAX_OUTSTANDING = 8,
    parameter int BEAT_INDEX_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_start,
    input  logic [AXI_ADDR_W-1:0] i_addr,
    output logic                  o_busy,
    output logic                  o_done,
    output logic                  o_bus_error,

    output logic                    o_beat_valid,
    output logic [BEAT_INDEX_W-1:0] o_beat_index,
    output logic [  AXI_DATA_W-1:0] o_beat_data,

    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast
);

  localparam int BURST_MAX = 16;
  localparam int BURST_W = 5;
  localparam int PAGE_BEATS = 256;
  localparam int PAGE_W = 9;
  localparam int BEAT_SHIFT = 4;
  localparam int OUTSTANDING_W = $clog2(MAX_OUTSTANDING + 1);
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_PREP,
    ISSUE_ADDR,
    ISSUE_STEP
  } issue_e;

  // ===========================================================================
  // Burst issue
  // ===========================================================================

  issue_e                     issue_r;
  issue_e                     issue_nxt;
  logic   [   AXI_ADDR_W-1:0] addr_r;
  logic   [   AXI_ADDR_W-1:0] addr_nxt;
  logic   [   BEAT_INDEX_W:0] remaining_r;
  logic   [   BEAT_INDEX_W:0] remaining_nxt;
  logic   [      BURST_W-1:0] length_r;
  logic   [      BURST_W-1:0] length_nxt;
  logic   [OUTSTANDING_W-1:0] outstanding_r;
  logic   [OUTSTANDING_W-1:0] outstanding_nxt;
  logic                       busy_r;
  logic                       busy_nxt;
  logic                       error_r;
  logic                       error_nxt;
  logic                       done_r;
  logic                       done_nxt;
  logic   [       PAGE_W-1:0] page_left;
  logic   [   BEAT_INDEX_W:0] burst_length;
  logic                       ar_fire;
  logic                       r_fire;
  logic                       r_last;
  logic                       r_error;

  assign ar_fire = o_axi_arvalid && i_axi_arready;
  assign r_fire = i_axi_rvalid && o_axi_rready;
  assign r_last = r_fire && i_axi_rlast;
  assign r_error = r_fire && ((i_axi_rresp == RESP_SLVERR) || (i_axi_rresp == RESP_DECERR));

  assign page_left = PAGE_W'(PAGE_BEATS) - PAGE_W'(addr_r[BEAT_SHIFT+:PAGE_W-1]);

  always_comb begin
    burst_length = (remaining_r < (BEAT_INDEX_W + 1)'(BURST_MAX)) ? remaining_r
                                                                   : (BEAT_INDEX_W + 1)'(BURST_MAX);
    if ((BEAT_INDEX_W + 1)'(page_left) < burst_length) begin
      burst_length = (BEAT_INDEX_W + 1)'(page_left);
    end
  end

  always_comb begin
    issue_nxt = issue_r;
    addr_nxt = addr_r;
    remaining_nxt = remaining_r;
    length_nxt = length_r;
    busy_nxt = busy_r;
    error_nxt = error_r;
    done_nxt = 1'b0;
    outstanding_nxt = outstanding_r;

    if (ar_fire) begin
      outstanding_nxt = outstanding_nxt + 1'b1;
    end
    if (r_last) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end

    if (r_error) begin
      error_nxt = 1'b1;
    end

    case (issue_r)
      ISSUE_PREP: begin
        if (error_r || (remaining_r == '0)) begin
          issue_nxt = ISSUE_IDLE;
        end else if (outstanding_r < OUTSTANDING_W'(MAX_OUTSTANDING)) begin
          length_nxt = BURST_W'(burst_length);
          issue_nxt  = ISSUE_ADDR;
        end
      end
      ISSUE_ADDR: begin
        if (ar_fire) begin
          issue_nxt = ISSUE_STEP;
        end
      end
      ISSUE_STEP: begin
        addr_nxt = addr_r + (AXI_ADDR_W'(length_r) << BEAT_SHIFT);
        remaining_nxt = remaining_r - (BEAT_INDEX_W + 1)'(length_r);
        issue_nxt = ISSUE_PREP;
      end
      default: begin
        if (busy_r && (outstanding_r == '0)) begin
          busy_nxt = 1'b0;
          done_nxt = 1'b1;
        end
      end
    endcase

    if (i_start && !busy_r) begin
      issue_nxt = ISSUE_PREP;
      addr_nxt = i_addr;
      remaining_nxt = (BEAT_INDEX_W + 1)'(DESC_BEATS);
      busy_nxt = 1'b1;
      error_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= ISSUE_IDLE;
      addr_r <= '0;
      remaining_r <= '0;
      length_r <= '0;
      outstanding_r <= '0;
      busy_r <= 1'b0;
      error_r <= 1'b0;
      done_r <= 1'b0;
    end else begin
      issue_r <= issue_nxt;
      addr_r <= addr_nxt;
      remaining_r <= remaining_nxt;
      length_r <= length_nxt;
      outstanding_r <= outstanding_nxt;
      busy_r <= busy_nxt;
      error_r <= error_nxt;
      done_r <= done_nxt;
    end
  end

  assign o_axi_arvalid = (issue_r == ISSUE_ADDR);
  assign o_axi_arid = '0;
  assign o_axi_araddr = addr_r;
  assign o_axi_arlen = 8'(length_r - 1'b1);
  assign o_axi_arsize = 3'd4;
  assign o_axi_arburst = 2'b01;
  assign o_axi_arcache = 4'b0011;
  assign o_axi_arprot = 3'b000;
  assign o_axi_rready = busy_r;

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_bus_error = error_r;

  // ===========================================================================
  // Beat stream
  // ===========================================================================

  logic                    beat_valid_r;
  logic [BEAT_INDEX_W-1:0] beat_index_r;
  logic [BEAT_INDEX_W-1:0] beat_count_r;
  logic [  AXI_DATA_W-1:0] beat_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_count_r <= '0;
    end else begin
      beat_valid_r <= r_fire && !error_r && !r_error;
      if (i_start && !busy_r) begin
        beat_count_r <= '0;
      end else if (r_fire) begin
        beat_count_r <= beat_count_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_fire) begin
      beat_index_r <= beat_count_r;
      beat_data_r  <= i_axi_rdata;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat_index = beat_index_r;
  assign o_beat_data  = beat_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_ar_stable :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));

  a_no_4k_cross :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> (int'(o_axi_araddr[11:BEAT_SHIFT]) + int'(o_axi_arlen) < PAGE_BEATS)
  );

  a_burst_length :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axi_arvalid |-> (o_axi_arlen < 8'(BURST_MAX))
  );

  a_outstanding :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= OUTSTANDING_W'(MAX_OUTSTANDING)
  );

  a_no_stray_beat :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    r_fire |-> (outstanding_r != '0) && (i_axi_rid == '0)
  );

  a_beats_in_range :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    r_fire |-> (int'(beat_count_r) < DESC_BEATS)
  );

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
`endif

endmodule
