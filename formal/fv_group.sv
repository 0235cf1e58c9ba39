// =============================================================================
// fv_group.sv : proof harness for the delay grouper
// =============================================================================

module fv_group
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
  // Scene path and taps as they drive the grouper
  // ===========================================================================

  localparam int ST_COLLECT = 1;

  // The cover task draws rates from 8 values and crossings from three, so
  // keys that differ beside the delay are frequent
  localparam int NARROW_BETA_W = 3;
  localparam int NARROW_SHIFT_W = 2;

  pulse_cmd_t                    compute;
  logic        [BIN_SHIFT_W-1:0] bin_shift;
  contrib_t    [            1:0] contrib;
  logic                          set_end;
  logic                          flush;
  logic                          busy;
  logic                          collecting;
  logic                          setq_valid;
  set_header_t                   setq_header;
  logic                          setq_rd_en;
  logic        [TAP_INDEX_W-1:0] setq_rd_slot;
  slot_t                         setq_rd_data;
  logic                          setq_pop;
  logic        [            3:0] setq_count;
  logic                          set_done;
  set_header_t                   set_header;
  count_evt_t                    count;

  // Contributions and the set end come only while a set is collected
  assign collecting = (int'(u_group.state_r) == ST_COLLECT);

  always_comb begin
    compute = '0;
    compute.valid = i_stim[0] && !busy;
    compute.info = pulse_info_t'(i_stim[8+:$bits(pulse_info_t)]);
    for (int lane = 0; lane < 2; lane++) begin
      contrib[lane] = '0;
      contrib[lane].valid = i_stim[1+lane] && collecting;
      contrib[lane].out_of_window = i_stim[3+lane] && i_stim[5+lane];
      contrib[lane].delay_int = i_stim[64+lane*DELAY_INT_W+:DELAY_INT_W];
      contrib[lane].delay_frac = i_stim[112+lane*FRAC_KEY_W+:FRAC_KEY_W];
`ifdef NARROW_RATES
      contrib[lane].crossing = i_stim[380+lane] ? CROSS_NONE : CROSS_W'(i_stim[382+lane]);
`else
      contrib[lane].crossing = i_stim[380+lane*CROSS_W+:CROSS_W];
`endif
`ifdef NARROW_RATES
      contrib[lane].beta = BETA_W'($signed(i_stim[256+lane*BETA_W+:NARROW_BETA_W]));
`else
      contrib[lane].beta = i_stim[256+lane*BETA_W+:BETA_W];
`endif
      contrib[lane].alpha = i_stim[312+lane*ALPHA_W+:ALPHA_W];
      contrib[lane].re[0] = i_stim[160+lane*CONTRIB_W+:CONTRIB_W];
      contrib[lane].im[0] = i_stim[200+lane*CONTRIB_W+:CONTRIB_W];
    end
  end

`ifdef NARROW_RATES
  assign bin_shift = BIN_SHIFT_W'(i_stim[372+:NARROW_SHIFT_W]);
`else
  assign bin_shift = (i_stim[372+:BIN_SHIFT_W] > BIN_SHIFT_W'(BIN_SHIFT_MAX)) ?
      BIN_SHIFT_W'(BIN_SHIFT_MAX) : i_stim[372+:BIN_SHIFT_W];
`endif

  assign set_end = i_stim[7] && i_stim[240] && collecting;
  assign flush = (&i_stim[244:241]) && !busy;
  assign setq_rd_en = i_stim[245] && setq_valid;
  assign setq_pop = i_stim[246] && i_stim[247] && setq_valid;
  assign setq_rd_slot = i_stim[248+:TAP_INDEX_W];

  prt_group #(
      .BUILD(BUILD_W)
  ) u_group (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_compute       (compute),
      .i_rate_bin_shift(bin_shift),
      .i_contrib       (contrib),
      .i_set_end       (set_end),
      .i_flush         (flush),
      .o_busy          (busy),
      .o_setq_valid    (setq_valid),
      .o_setq_header   (setq_header),
      .i_setq_rd_en    (setq_rd_en),
      .i_setq_rd_slot  (setq_rd_slot),
      .o_setq_rd_data  (setq_rd_data),
      .i_setq_pop      (setq_pop),
      .o_setq_count    (setq_count),
      .o_set_done      (set_done),
      .o_set_header    (set_header),
      .o_count         (count)
  );

endmodule
