// =============================================================================
// prt_axil_regs.sv : AXI4-Lite register file and interrupt
// =============================================================================

module prt_axil_regs
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite subordinate
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    input  logic [           31:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    output logic [            1:0] o_axil_bresp,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [           31:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // Control
    output ctrl_t                  o_ctrl,
    output logic  [AXI_ADDR_W-1:0] o_desc_addr,
    output logic                   o_doorbell,

    // Status
    input  logic [         7:0] i_status,
    input  logic [        31:0] i_desc_result,
    input  logic [        31:0] i_scene_active_id,
    input  logic [        31:0] i_scene_pending_id,
    input  logic [IRQ_BITS-1:0] i_irq_event,
    output logic                o_irq,

    // Counters
    input  logic [COUNTERS-1:0][31:0] i_counter,
    output logic [COUNTERS-1:0]       o_counter_clear,

    // Status record
    input logic        i_record_valid,
    input status_rec_t i_record,

    // Error log
    input  log_evt_t       i_log_head,
    input  logic     [6:0] i_log_count,
    output logic           o_log_pop
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int WORD_W = AXIL_ADDR_W - 2;
  localparam int RECORD_W = STATUS_WORDS * 32;
  localparam int COUNTER_SEL_W = $clog2(COUNTERS);
  localparam int COUNTER_SLOTS = 2 ** COUNTER_SEL_W;
  localparam logic [31:0] VERSION_BUILD = (BUILD == BUILD_M) ? 32'h8000_0000 : 32'h0;
  localparam logic [31:0] TRIG_CFG_RESET = 32'h0000_0304;
  localparam logic [31:0] AGC_TARGET_RESET = 32'h0000_4000;
  localparam logic [31:0] AGC_MANUAL_RESET = 32'h0011_8000;
  localparam logic [31:0] CTRL_MASK = 32'h0000_0F07;
  localparam logic [31:0] TRIG_CFG_MASK = 32'h0000_0F0F;
  localparam logic [31:0] HALF_MASK = 32'h0000_FFFF;
  localparam logic [31:0] DC_CFG_MASK = 32'h0000_000F;
  localparam logic [31:0] AGC_TARGET_MASK = 32'h0000_7FFF;
  localparam logic [31:0] AGC_MANUAL_MASK = 32'h003F_FFFF;
  localparam logic [31:0] ADDR_HI_MASK = 32'h0000_00FF;
  localparam logic [31:0] IRQ_MASK = 32'h0000_003F;

  typedef logic [WORD_W-1:0] word_addr_t;

  function automatic word_addr_t word_of(logic [AXIL_ADDR_W-1:0] byte_addr);
    return word_addr_t'(byte_addr >> 2);
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strobe, logic [31:0] mask);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[lane*8+:8] = strobe[lane] ? data[lane*8+:8] : old_value[lane*8+:8];
    end
    return result & mask;
  endfunction

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam word_addr_t W_ID = word_of(REG_ID);
  localparam word_addr_t W_VERSION = word_of(REG_VERSION);
  localparam word_addr_t W_CTRL = word_of(REG_CTRL);
  localparam word_addr_t W_STATUS = word_of(REG_STATUS);
  localparam word_addr_t W_DESC_ADDR_LO = word_of(REG_DESC_ADDR_LO);
  localparam word_addr_t W_DESC_ADDR_HI = word_of(REG_DESC_ADDR_HI);
  localparam word_addr_t W_DOORBELL = word_of(REG_DOORBELL);
  localparam word_addr_t W_DESC_RESULT = word_of(REG_DESC_RESULT);
  localparam word_addr_t W_SCENE_ACTIVE = word_of(REG_SCENE_ACTIVE);
  localparam word_addr_t W_SCENE_PENDING = word_of(REG_SCENE_PENDING);
  localparam word_addr_t W_IRQ_STATUS = word_of(REG_IRQ_STATUS);
  localparam word_addr_t W_IRQ_ENABLE = word_of(REG_IRQ_ENABLE);
  localparam word_addr_t W_TRIG_CFG = word_of(REG_TRIG_CFG);
  localparam word_addr_t W_ENV_HIGH = word_of(REG_ENV_HIGH);
  localparam word_addr_t W_ENV_LOW = word_of(REG_ENV_LOW);
  localparam word_addr_t W_ENV_MIN_WIDTH = word_of(REG_ENV_MIN_WIDTH);
  localparam word_addr_t W_DC_CFG = word_of(REG_DC_CFG);
  localparam word_addr_t W_AGC_TARGET = word_of(REG_AGC_TARGET);
  localparam word_addr_t W_AGC_MANUAL = word_of(REG_AGC_MANUAL);
  localparam word_addr_t W_COUNTER_BASE = word_of(REG_COUNTER_BASE);
  localparam word_addr_t W_RECORD_BASE = word_of(REG_RECORD_BASE);
  localparam word_addr_t W_LOG_STATUS = word_of(REG_LOG_STATUS);
  localparam word_addr_t W_LOG_DATA_LO = word_of(REG_LOG_DATA_LO);
  localparam word_addr_t W_LOG_DATA_HI = word_of(REG_LOG_DATA_HI);

  function automatic logic is_counter(word_addr_t word);
    return (word >= W_COUNTER_BASE) && (word < W_COUNTER_BASE + word_addr_t'(COUNTERS));
  endfunction

  function automatic logic is_record(word_addr_t word);
    return (word >= W_RECORD_BASE) && (word < W_RECORD_BASE + word_addr_t'(STATUS_WORDS));
  endfunction

  function automatic logic in_map(word_addr_t word);
    return (word <= W_AGC_MANUAL) || is_counter(word) || is_record(word) ||
        (word == W_LOG_STATUS) || (word == W_LOG_DATA_LO) || (word == W_LOG_DATA_HI);
  endfunction

  // ===========================================================================
  // Write channel
  // ===========================================================================

  logic              aw_held_r;
  logic              w_held_r;
  word_addr_t        write_word_r;
  logic       [31:0] write_data_r;
  logic       [ 3:0] write_strobe_r;
  logic              bvalid_r;
  logic       [ 1:0] bresp_r;
  logic              write_go;

  assign o_axil_awready = i_rst_n && !aw_held_r;
  assign o_axil_wready = i_rst_n && !w_held_r;
  assign write_go = aw_held_r && w_held_r && !bvalid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
    end else begin
      if (i_axil_awvalid && o_axil_awready) begin
        aw_held_r <= 1'b1;
      end else if (write_go) begin
        aw_held_r <= 1'b0;
      end

      if (i_axil_wvalid && o_axil_wready) begin
        w_held_r <= 1'b1;
      end else if (write_go) begin
        w_held_r <= 1'b0;
      end

      if (write_go) begin
        bvalid_r <= 1'b1;
        bresp_r  <= in_map(write_word_r) ? RESP_OKAY : RESP_SLVERR;
      end else if (i_axil_bready) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axil_awvalid && o_axil_awready) begin
      write_word_r <= word_of(i_axil_awaddr);
    end
    if (i_axil_wvalid && o_axil_wready) begin
      write_data_r   <= i_axil_wdata;
      write_strobe_r <= i_axil_wstrb;
    end
  end

  assign o_axil_bvalid = bvalid_r;
  assign o_axil_bresp  = bresp_r;

  // ===========================================================================
  // Register file
  // ===========================================================================

  logic [31:0] ctrl_r;
  logic [31:0] desc_addr_lo_r;
  logic [31:0] desc_addr_hi_r;
  logic [31:0] irq_enable_r;
  logic [31:0] irq_status_r;
  logic [31:0] trig_cfg_r;
  logic [31:0] env_high_r;
  logic [31:0] env_low_r;
  logic [31:0] env_min_width_r;
  logic [31:0] dc_cfg_r;
  logic [31:0] agc_target_r;
  logic [31:0] agc_manual_r;
  logic [31:0] irq_clear;

  function automatic logic writes(logic go, word_addr_t word, word_addr_t target);
    return go && (word == target);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r <= '0;
      desc_addr_lo_r <= '0;
      desc_addr_hi_r <= '0;
      irq_enable_r <= '0;
      trig_cfg_r <= TRIG_CFG_RESET;
      env_high_r <= '0;
      env_low_r <= '0;
      env_min_width_r <= '0;
      dc_cfg_r <= '0;
      agc_target_r <= AGC_TARGET_RESET;
      agc_manual_r <= AGC_MANUAL_RESET;
    end else if (write_go) begin
      case (write_word_r)
        W_CTRL: ctrl_r <= merge(ctrl_r, write_data_r, write_strobe_r, CTRL_MASK);
        W_DESC_ADDR_LO: desc_addr_lo_r <= merge(desc_addr_lo_r, write_data_r, write_strobe_r, '1);
        W_DESC_ADDR_HI: begin
          desc_addr_hi_r <= merge(desc_addr_hi_r, write_data_r, write_strobe_r, ADDR_HI_MASK);
        end
        W_IRQ_ENABLE: irq_enable_r <= merge(irq_enable_r, write_data_r, write_strobe_r, IRQ_MASK);
        W_TRIG_CFG: trig_cfg_r <= merge(trig_cfg_r, write_data_r, write_strobe_r, TRIG_CFG_MASK);
        W_ENV_HIGH: env_high_r <= merge(env_high_r, write_data_r, write_strobe_r, HALF_MASK);
        W_ENV_LOW: env_low_r <= merge(env_low_r, write_data_r, write_strobe_r, HALF_MASK);
        W_ENV_MIN_WIDTH: begin
          env_min_width_r <= merge(env_min_width_r, write_data_r, write_strobe_r, HALF_MASK);
        end
        W_DC_CFG: dc_cfg_r <= merge(dc_cfg_r, write_data_r, write_strobe_r, DC_CFG_MASK);
        W_AGC_TARGET: begin
          agc_target_r <= merge(agc_target_r, write_data_r, write_strobe_r, AGC_TARGET_MASK);
        end
        W_AGC_MANUAL: begin
          agc_manual_r <= merge(agc_manual_r, write_data_r, write_strobe_r, AGC_MANUAL_MASK);
        end
        default: begin
        end
      endcase
    end
  end

  // Interrupt status, an event wins over a clear in the same clock
  assign irq_clear = (writes(
      write_go, write_word_r, W_IRQ_STATUS
  ) && write_strobe_r[0]) ? write_data_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= ((irq_status_r & ~irq_clear) | 32'(i_irq_event)) & IRQ_MASK;
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);

  assign o_doorbell = writes(
      write_go, write_word_r, W_DOORBELL
  ) && write_strobe_r[0] && write_data_r[0];

  for (genvar index = 0; index < COUNTERS; index++) begin : g_clear
    assign o_counter_clear[index] = writes(
        write_go, write_word_r, W_COUNTER_BASE + word_addr_t'(index)
    );
  end

  assign o_desc_addr = {desc_addr_hi_r[7:0], desc_addr_lo_r};

  always_comb begin
    o_ctrl = '0;
    o_ctrl.enable = ctrl_r[0];
    o_ctrl.gate_envelope = ctrl_r[1];
    o_ctrl.dc_enable = ctrl_r[2];
    o_ctrl.dc_shift = dc_cfg_r[3:0];
    o_ctrl.agc_mode = agc_mode_e'(ctrl_r[9:8]);
    o_ctrl.noise_enable = ctrl_r[10];
    o_ctrl.clutter_enable = ctrl_r[11];
    o_ctrl.glitch_len = trig_cfg_r[3:0];
    o_ctrl.missing_limit = trig_cfg_r[11:8];
    o_ctrl.env_high = env_high_r[15:0];
    o_ctrl.env_low = env_low_r[15:0];
    o_ctrl.env_min_width = env_min_width_r[15:0];
    o_ctrl.agc_target = agc_target_r[14:0];
    o_ctrl.agc_manual_shift = agc_manual_r[21:16];
    o_ctrl.agc_manual_fine = agc_manual_r[15:0];
  end

  // ===========================================================================
  // Status record
  // ===========================================================================

  logic [RECORD_W-1:0] record_r;
  logic [RECORD_W-1:0] snapshot_r;
  logic                snapshot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_r   <= '0;
      snapshot_r <= '0;
    end else begin
      if (i_record_valid) begin
        record_r <= RECORD_W'(i_record);
      end
      if (snapshot) begin
        snapshot_r <= record_r;
      end
    end
  end

  // ===========================================================================
  // Read channel
  // ===========================================================================

  logic                                 rvalid_r;
  logic       [             31:0]       rdata_r;
  logic       [              1:0]       rresp_r;
  logic                                 read_accept;
  word_addr_t                           read_word;
  logic       [             31:0]       read_value;
  logic       [COUNTER_SLOTS-1:0][31:0] counter_table;

  assign o_axil_arready = i_rst_n && !rvalid_r;
  assign read_accept = i_axil_arvalid && o_axil_arready;
  assign read_word = word_of(i_axil_araddr);
  assign counter_table = (COUNTER_SLOTS * 32)'(i_counter);

  assign snapshot = read_accept && (read_word == W_RECORD_BASE);
  assign o_log_pop = read_accept && (read_word == W_LOG_DATA_HI);

  always_comb begin
    read_value = '0;
    case (read_word)
      W_ID: read_value = ID_VALUE;
      W_VERSION: read_value = VERSION_VALUE | VERSION_BUILD;
      W_CTRL: read_value = ctrl_r;
      W_STATUS: read_value = 32'(i_status);
      W_DESC_ADDR_LO: read_value = desc_addr_lo_r;
      W_DESC_ADDR_HI: read_value = desc_addr_hi_r;
      W_DESC_RESULT: read_value = i_desc_result;
      W_SCENE_ACTIVE: read_value = i_scene_active_id;
      W_SCENE_PENDING: read_value = i_scene_pending_id;
      W_IRQ_STATUS: read_value = irq_status_r;
      W_IRQ_ENABLE: read_value = irq_enable_r;
      W_TRIG_CFG: read_value = trig_cfg_r;
      W_ENV_HIGH: read_value = env_high_r;
      W_ENV_LOW: read_value = env_low_r;
      W_ENV_MIN_WIDTH: read_value = env_min_width_r;
      W_DC_CFG: read_value = dc_cfg_r;
      W_AGC_TARGET: read_value = agc_target_r;
      W_AGC_MANUAL: read_value = agc_manual_r;
      W_LOG_STATUS: read_value = 32'(i_log_count);
      W_LOG_DATA_LO: read_value = i_log_head.info;
      W_LOG_DATA_HI: begin
        read_value = {i_log_head.valid, 10'd0, i_log_head.code, i_log_head.pulse};
      end
      default: begin
        if (is_counter(read_word)) begin
          read_value = counter_table[read_word[COUNTER_SEL_W-1:0]];
        end else if (read_word == W_RECORD_BASE) begin
          read_value = record_r[31:0];
        end else if (is_record(read_word)) begin
          read_value = snapshot_r[read_word[2:0]*32+:32];
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
      rresp_r  <= RESP_OKAY;
    end else if (read_accept) begin
      rvalid_r <= 1'b1;
      rdata_r  <= read_value;
      rresp_r  <= in_map(read_word) ? RESP_OKAY : RESP_SLVERR;
    end else if (i_axil_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  assign o_axil_rvalid = rvalid_r;
  assign o_axil_rdata  = rdata_r;
  assign o_axil_rresp  = rresp_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_bvalid_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ));

  a_rvalid_held :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rdata
  ));

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_go |=> !write_go);

  a_unknown_reads_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_accept && !in_map(
      read_word
  ) |-> (read_value == '0));
`endif

endmodule
