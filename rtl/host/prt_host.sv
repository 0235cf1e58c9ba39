// =============================================================================
// prt_host.sv : registers, descriptor fetch and scene tables
// =============================================================================

module prt_host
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
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes are ignored by the register map
    input  logic [            2:0] i_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] i_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,
    output logic [           31:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,

    // AXI4 manager, read channels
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
    input  logic                  i_axi_rlast,

    output logic  o_irq,
    output ctrl_t o_ctrl,

    // Scene banks
    output scene_t  [1:0] o_scene,
    output logic          o_scene_valid,
    output logic          o_scene_bank,
    output logic          o_scene_pending,
    output logic          o_scene_activated,
    input  logic          i_scene_swap,
    input  logic          i_timing_idle,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the valid bit, bank and pulse number of the marker are used
    input  marker_t       i_out_marker,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table reads
    input  logic                             i_order_rd_bank,
    input  logic        [TARGET_INDEX_W-1:0] i_order_rd_index,
    output logic        [TARGET_INDEX_W-1:0] o_order_rd_target,
    input  logic                             i_target_rd_en,
    input  logic                             i_target_rd_bank,
    input  logic        [TARGET_INDEX_W-1:0] i_target_rd_addr,
    output target_rec_t                      o_target_rd_data,
    input  logic                             i_scat_rd_en,
    input  logic                             i_scat_rd_bank,
    input  logic        [  SCAT_INDEX_W-1:0] i_scat_rd_addr,
    output scat_tab_t                        o_scat_rd_data,
    input  logic                             i_path_rd_en,
    input  logic                             i_path_rd_bank,
    input  logic        [  PATH_INDEX_W-2:0] i_path_rd_addr,
    output logic        [    AXI_DATA_W-1:0] o_path_rd_data,
    input  logic                             i_antenna_rd_en,
    input  logic                             i_antenna_rd_bank,
    input  logic        [               7:0] i_antenna_rd_addr,
    output logic        [              31:0] o_antenna_rd_data,
    // Clutter profile, idle when its inputs are left unconnected
    input  logic                             i_clutter_rd_en,
    input  logic                             i_clutter_rd_bank,
    input  logic        [               6:0] i_clutter_rd_addr,
    output logic        [    AXI_DATA_W-1:0] o_clutter_rd_data,

    // Log, counters, status record
    /* verilator lint_off UNUSEDSIGNAL */
    // The host entry of the log is made inside the unit
    input log_evt_t    [LOG_SOURCES-1:0] i_log,
    /* verilator lint_on UNUSEDSIGNAL */
    input count_evt_t                    i_count,
    input logic                          i_record_valid,
    input status_rec_t                   i_record
);

  localparam int BEAT_INDEX_W = 11;
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int DROP_W = $clog2(LOG_SOURCES + 1);
  localparam int ALIGN_BITS = 4;

  // ===========================================================================
  // Registers
  // ===========================================================================

  ctrl_t                            ctrl;
  logic     [ AXI_ADDR_W-1:0]       desc_addr;
  logic                             doorbell;
  logic     [            7:0]       status;
  logic     [           31:0]       desc_result;
  logic     [           31:0]       scene_active_id;
  logic     [           31:0]       scene_pending_id;
  logic     [   IRQ_BITS-1:0]       irq_event;
  logic     [   COUNTERS-1:0][31:0] counter_value;
  logic     [   COUNTERS-1:0]       counter_clear;
  log_evt_t                         log_head;
  logic     [LOG_COUNT_W-1:0]       log_count;
  logic                             log_pop;

  prt_axil_regs #(
      .BUILD(BUILD)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_axil_awvalid    (i_axil_awvalid),
      .o_axil_awready    (o_axil_awready),
      .i_axil_awaddr     (i_axil_awaddr),
      .i_axil_wvalid     (i_axil_wvalid),
      .o_axil_wready     (o_axil_wready),
      .i_axil_wdata      (i_axil_wdata),
      .i_axil_wstrb      (i_axil_wstrb),
      .o_axil_bvalid     (o_axil_bvalid),
      .i_axil_bready     (i_axil_bready),
      .o_axil_bresp      (o_axil_bresp),
      .i_axil_arvalid    (i_axil_arvalid),
      .o_axil_arready    (o_axil_arready),
      .i_axil_araddr     (i_axil_araddr),
      .o_axil_rvalid     (o_axil_rvalid),
      .i_axil_rready     (i_axil_rready),
      .o_axil_rdata      (o_axil_rdata),
      .o_axil_rresp      (o_axil_rresp),
      .o_ctrl            (ctrl),
      .o_desc_addr       (desc_addr),
      .o_doorbell        (doorbell),
      .i_status          (status),
      .i_desc_result     (desc_result),
      .i_scene_active_id (scene_active_id),
      .i_scene_pending_id(scene_pending_id),
      .i_irq_event       (irq_event),
      .o_irq             (o_irq),
      .i_counter         (counter_value),
      .o_counter_clear   (counter_clear),
      .i_record_valid    (i_record_valid),
      .i_record          (i_record),
      .i_log_head        (log_head),
      .i_log_count       (log_count),
      .o_log_pop         (log_pop)
  );

  // ===========================================================================
  // Descriptor fetch
  // ===========================================================================

  logic                    fetch_start;
  logic                    fetch_busy;
  logic                    fetch_done;
  logic                    fetch_error;
  logic                    beat_valid;
  logic [BEAT_INDEX_W-1:0] beat_index;
  logic [  AXI_DATA_W-1:0] beat_data;
  logic [            31:0] crc;
  logic                    load_bank;

  prt_desc_fetch #(
      .BEAT_INDEX_W(BEAT_INDEX_W)
  ) u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (fetch_start),
      .i_addr       (desc_addr),
      .o_busy       (fetch_busy),
      .o_done       (fetch_done),
      .o_bus_error  (fetch_error),
      .o_beat_valid (beat_valid),
      .o_beat_index (beat_index),
      .o_beat_data  (beat_data),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast)
  );

  prt_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(fetch_start),
      .i_valid(beat_valid && (beat_index < BEAT_INDEX_W'(DESC_CRC_BEAT))),
      .i_data (beat_data),
      .o_crc  (crc)
  );

  // ===========================================================================
  // Scene tables, checks and order
  // ===========================================================================

  scene_t [1:0] scene;
  logic         active_bank_r;
  logic         check_valid;
  logic         crc_ok;
  logic         range_ok;
  logic         budget_ok;
  logic         window_ok;
  logic         mode_ok;
  logic         step_ok;
  logic         order_busy;
  logic         order_done;

  assign load_bank = !active_bank_r;

  prt_scene_tables #(
      .BEAT_INDEX_W(BEAT_INDEX_W)
  ) u_tables (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load_bank      (load_bank),
      .i_beat_valid     (beat_valid),
      .i_beat_index     (beat_index),
      .i_beat_data      (beat_data),
      .o_scene          (scene),
      .i_target_rd_en   (i_target_rd_en),
      .i_target_rd_bank (i_target_rd_bank),
      .i_target_rd_addr (i_target_rd_addr),
      .o_target_rd_data (o_target_rd_data),
      .i_scat_rd_en     (i_scat_rd_en),
      .i_scat_rd_bank   (i_scat_rd_bank),
      .i_scat_rd_addr   (i_scat_rd_addr),
      .o_scat_rd_data   (o_scat_rd_data),
      .i_path_rd_en     (i_path_rd_en),
      .i_path_rd_bank   (i_path_rd_bank),
      .i_path_rd_addr   (i_path_rd_addr),
      .o_path_rd_data   (o_path_rd_data),
      .i_antenna_rd_en  (i_antenna_rd_en),
      .i_antenna_rd_bank(i_antenna_rd_bank),
      .i_antenna_rd_addr(i_antenna_rd_addr),
      .o_antenna_rd_data(o_antenna_rd_data),
      .i_clutter_rd_en  (i_clutter_rd_en),
      .i_clutter_rd_bank(i_clutter_rd_bank),
      .i_clutter_rd_addr(i_clutter_rd_addr),
      .o_clutter_rd_data(o_clutter_rd_data)
  );

  assign o_scene = scene;

  prt_desc_check #(
      .BEAT_INDEX_W(BEAT_INDEX_W)
  ) u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (fetch_start),
      .i_beat_valid  (beat_valid),
      .i_beat_index  (beat_index),
      .i_beat_data   (beat_data),
      .i_crc         (crc),
      .i_scene_new   (scene[load_bank]),
      .i_scene_active(scene[active_bank_r]),
      .o_valid       (check_valid),
      .o_crc_ok      (crc_ok),
      .o_range_ok    (range_ok),
      .o_budget_ok   (budget_ok),
      .o_window_ok   (window_ok),
      .o_mode_ok     (mode_ok),
      .o_step_ok     (step_ok)
  );

  prt_target_order #(
      .BEAT_INDEX_W(BEAT_INDEX_W)
  ) u_order (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_load_bank      (load_bank),
      .i_beat_valid     (beat_valid),
      .i_beat_index     (beat_index),
      .i_beat_priority  (beat_data[7:0]),
      .i_targets        (scene[load_bank].targets),
      .i_start          (fetch_done && !fetch_error),
      .o_busy           (order_busy),
      .o_done           (order_done),
      .i_order_rd_bank  (i_order_rd_bank),
      .i_order_rd_index (i_order_rd_index),
      .o_order_rd_target(o_order_rd_target)
  );

  // ===========================================================================
  // Doorbell and result
  // ===========================================================================

  logic    fetching_r;
  logic    result_ready_r;
  logic    bus_result_r;
  reason_e reason_r;
  logic    done_r;
  logic    scene_valid_r;
  logic    pending_r;
  logic    hold_r;
  logic    activated_r;
  logic    busy_refusal;
  logic    bus_refusal;
  logic    commit;
  logic    immediate;
  reason_e check_reason;
  reason_e commit_reason;
  logic    accepted;
  logic    rejected;
  reason_e reject_reason;

  assign busy_refusal = doorbell && (fetching_r || pending_r || hold_r);
  assign bus_refusal = doorbell && !busy_refusal && (desc_addr[ALIGN_BITS-1:0] != '0);
  assign fetch_start = doorbell && !busy_refusal && !bus_refusal;

  // A result due in the clock of a doorbell waits one clock, so the host
  // never makes two log entries in one clock.
  assign commit = result_ready_r && !doorbell;
  assign immediate = !scene_valid_r || (i_timing_idle && !ctrl.enable);

  logic load_cw;

  assign load_cw = scene[load_bank].cw_mode;

  always_comb begin
    if (!crc_ok) begin
      check_reason = REASON_CRC;
    end else if (!range_ok || (load_cw && ctrl.clutter_enable)) begin
      check_reason = REASON_RANGE;
    end else if (!budget_ok) begin
      check_reason = REASON_BUDGET;
    end else if (!window_ok) begin
      check_reason = REASON_WINDOW;
    end else if (!immediate && !mode_ok) begin
      check_reason = REASON_MODE;
    end else if (!immediate && !step_ok) begin
      check_reason = REASON_STEP;
    end else begin
      check_reason = REASON_OK;
    end
  end

  assign commit_reason = bus_result_r ? REASON_BUS : check_reason;
  assign accepted = commit && (commit_reason == REASON_OK);
  assign rejected = busy_refusal || bus_refusal || (commit && (commit_reason != REASON_OK));
  assign reject_reason = busy_refusal ? REASON_BUSY : bus_refusal ? REASON_BUS : commit_reason;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetching_r <= 1'b0;
      result_ready_r <= 1'b0;
      bus_result_r <= 1'b0;
      reason_r <= REASON_OK;
      done_r <= 1'b0;
    end else begin
      if (fetch_done && fetch_error) begin
        result_ready_r <= 1'b1;
        bus_result_r   <= 1'b1;
      end else if (order_done) begin
        result_ready_r <= 1'b1;
        bus_result_r   <= 1'b0;
      end else if (commit) begin
        result_ready_r <= 1'b0;
      end

      if (fetch_start) begin
        fetching_r <= 1'b1;
        done_r <= 1'b0;
        reason_r <= REASON_OK;
      end else if (busy_refusal || bus_refusal) begin
        done_r   <= 1'b1;
        reason_r <= reject_reason;
      end else if (commit) begin
        fetching_r <= 1'b0;
        done_r <= 1'b1;
        reason_r <= commit_reason;
      end
    end
  end

  // ===========================================================================
  // Scene activation and bank release
  // ===========================================================================

  logic release_old;

  assign release_old = (i_out_marker.valid && (i_out_marker.info.bank == active_bank_r))
      || i_timing_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scene_valid_r <= 1'b0;
      active_bank_r <= 1'b0;
      pending_r <= 1'b0;
      hold_r <= 1'b0;
      activated_r <= 1'b0;
    end else begin
      activated_r <= 1'b0;

      if (accepted && immediate) begin
        scene_valid_r <= 1'b1;
        active_bank_r <= load_bank;
        activated_r   <= 1'b1;
      end else if (accepted) begin
        pending_r <= 1'b1;
      end else if (i_scene_swap && pending_r) begin
        active_bank_r <= !active_bank_r;
        pending_r <= 1'b0;
      end

      if (i_scene_swap && pending_r) begin
        hold_r <= 1'b1;
      end else if (release_old) begin
        hold_r <= 1'b0;
      end
    end
  end

  assign o_scene_valid = scene_valid_r;
  assign o_scene_bank = active_bank_r;
  assign o_scene_pending = pending_r;
  assign o_scene_activated = activated_r;

  // Clutter plays per receive window, which a CW scene does not have. The
  // register keeps its value and the mask covers a write after acceptance.
  always_comb begin
    o_ctrl = ctrl;
    if (scene_valid_r && scene[active_bank_r].cw_mode) begin
      o_ctrl.clutter_enable = 1'b0;
    end
  end

  // ===========================================================================
  // Status words
  // ===========================================================================

  logic lock_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_lost_r <= 1'b0;
    end else if (i_count[CNT_LOCK_LOST]) begin
      lock_lost_r <= 1'b1;
    end else if (i_count[CNT_PULSES]) begin
      lock_lost_r <= 1'b0;
    end
  end

  assign status = {
    !fetching_r && !pending_r && !hold_r,
    lock_lost_r,
    i_timing_idle,
    active_bank_r,
    fetching_r,
    pending_r,
    scene_valid_r,
    ctrl.enable && !i_timing_idle
  };

  assign desc_result = {22'd0, fetching_r, done_r, 4'd0, reason_r};
  assign scene_active_id = scene_valid_r ? scene[active_bank_r].scene_id : '0;
  assign scene_pending_id = pending_r ? scene[load_bank].scene_id : '0;

  // ===========================================================================
  // Error log
  // ===========================================================================

  log_evt_t                   host_log_r;
  logic     [    PULSE_W-1:0] last_pulse_r;
  log_evt_t [LOG_SOURCES-1:0] log_push;
  logic     [     DROP_W-1:0] log_dropped;
  logic                       log_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_log_r   <= '0;
      last_pulse_r <= '0;
    end else begin
      host_log_r.valid <= rejected;
      host_log_r.code  <= LOG_DESC_REJECT;
      host_log_r.pulse <= last_pulse_r;
      host_log_r.info  <= 32'(reject_reason);
      if (i_out_marker.valid) begin
        last_pulse_r <= i_out_marker.info.pulse;
      end
    end
  end

  always_comb begin
    log_push = i_log;
    log_push[LOG_SRC_HOST] = host_log_r;
  end

  prt_log u_log (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_push   (log_push),
      .i_pop    (log_pop),
      .o_head   (log_head),
      .o_count  (log_count),
      .o_dropped(log_dropped),
      .o_first  (log_first)
  );

  // ===========================================================================
  // Counters and interrupt events
  // ===========================================================================

  count_evt_t count_event;

  always_comb begin
    count_event = i_count;
    count_event[CNT_DESC_ACCEPTED] = i_count[CNT_DESC_ACCEPTED] || accepted;
    count_event[CNT_DESC_REJECTED] = i_count[CNT_DESC_REJECTED] || rejected;
    count_event[CNT_CPIS] = i_count[CNT_CPIS] || i_record_valid;
  end

  prt_host_counters #(
      .EXTRA_W(DROP_W)
  ) u_counters (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_event         (count_event),
      .i_overflow_extra(log_dropped),
      .i_clear         (counter_clear),
      .o_value         (counter_value)
  );

  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DESC_DONE] = accepted;
    irq_event[IRQ_DESC_REJECT] = rejected;
    irq_event[IRQ_RECORD] = i_record_valid;
    irq_event[IRQ_LOG] = log_first;
    irq_event[IRQ_LOCK_LOST] = i_count[CNT_LOCK_LOST];
    irq_event[IRQ_LOG_OVERFLOW] = (log_dropped != '0);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_fetch_only_when_free :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    fetch_start |-> !fetch_busy && !pending_r && !hold_r && !order_busy
  );

  a_checks_before_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit && !bus_result_r |-> check_valid);

  a_pending_needs_scene :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> scene_valid_r);

  a_no_load_of_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_busy |-> !pending_r && !hold_r);

  a_activation_pulse :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    o_scene_activated |=> !o_scene_activated
  );
`endif

endmodule
