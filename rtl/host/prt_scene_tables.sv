// =============================================================================
// prt_scene_tables.sv : double-buffered scene parameters and tables
// =============================================================================

module prt_scene_tables
  import prt_pkg::*;
#(
    parameter int BEAT_INDEX_W = 11
) (
    input logic i_clk,
    input logic i_rst_n,

    // Descriptor beats
    input logic                    i_load_bank,
    input logic                    i_beat_valid,
    input logic [BEAT_INDEX_W-1:0] i_beat_index,
    input logic [  AXI_DATA_W-1:0] i_beat_data,

    output scene_t [1:0] o_scene,

    // Table reads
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
    input  logic                             i_clutter_rd_en,
    input  logic                             i_clutter_rd_bank,
    input  logic        [               6:0] i_clutter_rd_addr,
    output logic        [    AXI_DATA_W-1:0] o_clutter_rd_data
);

  localparam int TARGET_WORD_W = 2 * AXI_DATA_W;
  localparam int ENTRY_W = 16;
  localparam int ENTRIES_PER_WORD = 4;
  localparam int ANTENNA_WORDS = ANTENNA_ENTRIES / 8;
  localparam int ANTENNA_WORD_W = ENTRIES_PER_WORD * ENTRY_W;
  localparam int ANTENNA_ADDR_W = $clog2(ANTENNA_WORDS);
  localparam int HALF_INDEX_W = 7;
  localparam int CLUTTER_ADDR_W = $clog2(DESC_CLUTTER_BEATS);
  localparam int PATH_ADDR_W = PATH_INDEX_W - 1;

  // ===========================================================================
  // Beat decode
  // ===========================================================================

  logic [  TARGET_INDEX_W:0] target_offset;
  logic [  SCAT_INDEX_W-1:0] scat_offset;
  logic [   PATH_ADDR_W-1:0] path_offset;
  logic [ANTENNA_ADDR_W-1:0] antenna_offset;
  logic [CLUTTER_ADDR_W-1:0] clutter_offset;
  logic                      in_header;
  logic                      in_target;
  logic                      in_scat;
  logic                      in_path;
  logic                      in_antenna;
  logic                      in_clutter;
  logic [    AXI_DATA_W-1:0] target_low_r;
  logic                      target_we;
  logic [TARGET_INDEX_W-1:0] target_waddr;
  logic [ANTENNA_WORD_W-1:0] antenna_even_wdata;
  logic [ANTENNA_WORD_W-1:0] antenna_odd_wdata;

  assign target_offset = (TARGET_INDEX_W + 1)'(i_beat_index - BEAT_INDEX_W'(DESC_TARGET_BASE));
  assign scat_offset = SCAT_INDEX_W'(i_beat_index - BEAT_INDEX_W'(DESC_SCAT_BASE));
  assign path_offset = PATH_ADDR_W'(i_beat_index - BEAT_INDEX_W'(DESC_PATH_BASE));
  assign antenna_offset = ANTENNA_ADDR_W'(i_beat_index - BEAT_INDEX_W'(DESC_ANTENNA_BASE));
  assign clutter_offset = CLUTTER_ADDR_W'(i_beat_index - BEAT_INDEX_W'(DESC_CLUTTER_BASE));

  assign in_header = i_beat_valid && (i_beat_index < BEAT_INDEX_W'(DESC_TARGET_BASE));
  assign in_target = i_beat_valid && !in_header && (i_beat_index < BEAT_INDEX_W'(DESC_SCAT_BASE));
  assign in_scat = i_beat_valid && !in_header && !in_target
      && (i_beat_index < BEAT_INDEX_W'(DESC_PATH_BASE));
  assign in_path = i_beat_valid && (i_beat_index >= BEAT_INDEX_W'(DESC_PATH_BASE))
      && (i_beat_index < BEAT_INDEX_W'(DESC_ANTENNA_BASE));
  assign in_antenna = i_beat_valid && (i_beat_index >= BEAT_INDEX_W'(DESC_ANTENNA_BASE))
      && (i_beat_index < BEAT_INDEX_W'(DESC_CLUTTER_BASE));
  assign in_clutter = i_beat_valid && (i_beat_index >= BEAT_INDEX_W'(DESC_CLUTTER_BASE))
      && (i_beat_index < BEAT_INDEX_W'(DESC_CRC_BEAT));

  // Target words are 256 bits and the RAM has no write mask, so the even
  // beat waits here and the odd beat writes the whole word.
  always_ff @(posedge i_clk) begin
    if (in_target && !target_offset[0]) begin
      target_low_r <= i_beat_data;
    end
  end

  assign target_we = in_target && target_offset[0];
  assign target_waddr = target_offset[1+:TARGET_INDEX_W];

  // Even and odd antenna entries
  always_comb begin
    for (int lane = 0; lane < ENTRIES_PER_WORD; lane++) begin
      antenna_even_wdata[lane*ENTRY_W+:ENTRY_W] = i_beat_data[2*lane*ENTRY_W+:ENTRY_W];
      antenna_odd_wdata[lane*ENTRY_W+:ENTRY_W]  = i_beat_data[(2*lane+1)*ENTRY_W+:ENTRY_W];
    end
  end

  // ===========================================================================
  // Scene header registers
  // ===========================================================================

  scene_t [1:0] scene_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scene_r <= '0;
    end else if (in_header) begin
      case (i_beat_index[2:0])
        3'd0: begin
          scene_r[i_load_bank].scene_id <= i_beat_data[63:32];
          scene_r[i_load_bank].targets  <= i_beat_data[70:64];
        end
        3'd1: begin
          scene_r[i_load_bank].pri <= i_beat_data[15:0];
          scene_r[i_load_bank].cpi_len <= i_beat_data[26:16];
          scene_r[i_load_bank].early <= i_beat_data[40:32];
          scene_r[i_load_bank].late <= i_beat_data[52:48];
          scene_r[i_load_bank].coarse_delay <= i_beat_data[78:64];
          scene_r[i_load_bank].gate_delay <= i_beat_data[95:80];
          scene_r[i_load_bank].gate_width <= i_beat_data[111:96];
          scene_r[i_load_bank].arm_window <= i_beat_data[127:112];
        end
        3'd2: begin
          scene_r[i_load_bank].k_phase <= i_beat_data[39:0];
          scene_r[i_load_bank].k_delay <= i_beat_data[79:40];
          scene_r[i_load_bank].amp_scale <= i_beat_data[95:80];
          scene_r[i_load_bank].path_ratio <= i_beat_data[111:96];
          scene_r[i_load_bank].agc_init_shift <= i_beat_data[117:112];
        end
        3'd3: begin
          scene_r[i_load_bank].agc_init_fine <= i_beat_data[15:0];
          scene_r[i_load_bank].noise_power <= i_beat_data[31:16];
          scene_r[i_load_bank].chan_phase <= i_beat_data[95:32];
          scene_r[i_load_bank].swerling_seed <= i_beat_data[127:96];
        end
        3'd4: begin
          scene_r[i_load_bank].platform_x  <= i_beat_data[39:0];
          scene_r[i_load_bank].platform_y  <= i_beat_data[79:40];
          scene_r[i_load_bank].platform_vx <= i_beat_data[103:80];
          scene_r[i_load_bank].platform_vy <= i_beat_data[127:104];
        end
        3'd5: begin
          scene_r[i_load_bank].clutter_a1 <= i_beat_data[15:0];
          scene_r[i_load_bank].clutter_a2 <= i_beat_data[31:16];
          scene_r[i_load_bank].clutter_drive <= i_beat_data[47:32];
          scene_r[i_load_bank].clutter_indep <= i_beat_data[63:48];
          scene_r[i_load_bank].clutter_phase <= i_beat_data[127:64];
        end
        3'd6: begin
          scene_r[i_load_bank].noise_seed      <= i_beat_data[31:0];
          scene_r[i_load_bank].clutter_seed    <= i_beat_data[63:32];
          scene_r[i_load_bank].doppler_enable  <= i_beat_data[64];
          scene_r[i_load_bank].rate_bin_shift  <= i_beat_data[76:72];
          scene_r[i_load_bank].cw_mode         <= i_beat_data[65];
          // The update source exists only in CW, so a pulsed scene with a
          // stray bit 66 still shows the trigger source
          scene_r[i_load_bank].update_internal <= i_beat_data[66] && i_beat_data[65];
        end
        default: begin
        end
      endcase
    end
  end

  assign o_scene = scene_r;

  // ===========================================================================
  // Antenna read addresses
  // ===========================================================================

  // Entry a sits in the even RAM when a is even; the pair of an odd a wraps
  // to even entry 0 after entry 255.
  logic [HALF_INDEX_W-1:0] antenna_even_entry;
  logic [HALF_INDEX_W-1:0] antenna_odd_entry;
  logic                    antenna_odd_r;
  logic [             1:0] antenna_even_lane_r;
  logic [             1:0] antenna_odd_lane_r;

  assign antenna_odd_entry  = i_antenna_rd_addr[7:1];
  assign antenna_even_entry = i_antenna_rd_addr[0] ? antenna_odd_entry + 1'b1 : antenna_odd_entry;

  always_ff @(posedge i_clk) begin
    if (i_antenna_rd_en) begin
      antenna_odd_r <= i_antenna_rd_addr[0];
      antenna_even_lane_r <= antenna_even_entry[1:0];
      antenna_odd_lane_r <= antenna_odd_entry[1:0];
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic [1:0][ TARGET_WORD_W-1:0] target_rdata;
  logic [1:0][    AXI_DATA_W-1:0] scat_rdata;
  logic [1:0][    AXI_DATA_W-1:0] path_rdata;
  logic [1:0][ANTENNA_WORD_W-1:0] antenna_even_rdata;
  logic [1:0][ANTENNA_WORD_W-1:0] antenna_odd_rdata;
  logic [1:0][    AXI_DATA_W-1:0] clutter_rdata;
  logic [1:0]                     load_this;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic                      target_bank_we;
    logic                      scat_bank_we;
    logic                      path_bank_we;
    logic                      antenna_bank_we;
    logic                      clutter_bank_we;
    logic                      target_bank_rd;
    logic                      scat_bank_rd;
    logic                      path_bank_rd;
    logic                      antenna_bank_rd;
    logic                      clutter_bank_rd;
    logic [TARGET_INDEX_W-1:0] target_addr;
    logic [  SCAT_INDEX_W-1:0] scat_addr;
    logic [   PATH_ADDR_W-1:0] path_addr;
    logic [ANTENNA_ADDR_W-1:0] antenna_even_addr;
    logic [ANTENNA_ADDR_W-1:0] antenna_odd_addr;
    logic [CLUTTER_ADDR_W-1:0] clutter_addr;

    assign load_this[bank] = (i_load_bank == 1'(bank));

    assign target_bank_we = target_we && load_this[bank];
    assign scat_bank_we = in_scat && load_this[bank];
    assign path_bank_we = in_path && load_this[bank];
    assign antenna_bank_we = in_antenna && load_this[bank];
    assign clutter_bank_we = in_clutter && load_this[bank];

    assign target_bank_rd = i_target_rd_en && (i_target_rd_bank == 1'(bank));
    assign scat_bank_rd = i_scat_rd_en && (i_scat_rd_bank == 1'(bank));
    assign path_bank_rd = i_path_rd_en && (i_path_rd_bank == 1'(bank));
    assign antenna_bank_rd = i_antenna_rd_en && (i_antenna_rd_bank == 1'(bank));
    assign clutter_bank_rd = i_clutter_rd_en && (i_clutter_rd_bank == 1'(bank));

    assign target_addr = target_bank_we ? target_waddr : i_target_rd_addr;
    assign scat_addr = scat_bank_we ? scat_offset : i_scat_rd_addr;
    assign path_addr = path_bank_we ? path_offset : i_path_rd_addr;
    assign antenna_even_addr = antenna_bank_we ? antenna_offset
                                               : antenna_even_entry[2+:ANTENNA_ADDR_W];
    assign antenna_odd_addr = antenna_bank_we ? antenna_offset
                                              : antenna_odd_entry[2+:ANTENNA_ADDR_W];
    assign clutter_addr = clutter_bank_we ? clutter_offset : i_clutter_rd_addr;

    prt_ram_sp #(
        .DEPTH(MAX_TARGETS),
        .WIDTH(TARGET_WORD_W)
    ) u_target_ram (
        .i_clk  (i_clk),
        .i_en   (target_bank_we || target_bank_rd),
        .i_we   (target_bank_we),
        .i_addr (target_addr),
        .i_wdata({i_beat_data, target_low_r}),
        .o_rdata(target_rdata[bank])
    );

    prt_ram_sp #(
        .DEPTH(DESC_SCAT_BEATS),
        .WIDTH(AXI_DATA_W)
    ) u_scat_ram (
        .i_clk  (i_clk),
        .i_en   (scat_bank_we || scat_bank_rd),
        .i_we   (scat_bank_we),
        .i_addr (scat_addr),
        .i_wdata(i_beat_data),
        .o_rdata(scat_rdata[bank])
    );

    prt_ram_sp #(
        .DEPTH(DESC_PATH_BEATS),
        .WIDTH(AXI_DATA_W)
    ) u_path_ram (
        .i_clk  (i_clk),
        .i_en   (path_bank_we || path_bank_rd),
        .i_we   (path_bank_we),
        .i_addr (path_addr),
        .i_wdata(i_beat_data),
        .o_rdata(path_rdata[bank])
    );

    prt_ram_sp #(
        .DEPTH(ANTENNA_WORDS),
        .WIDTH(ANTENNA_WORD_W)
    ) u_antenna_even_ram (
        .i_clk  (i_clk),
        .i_en   (antenna_bank_we || antenna_bank_rd),
        .i_we   (antenna_bank_we),
        .i_addr (antenna_even_addr),
        .i_wdata(antenna_even_wdata),
        .o_rdata(antenna_even_rdata[bank])
    );

    prt_ram_sp #(
        .DEPTH(ANTENNA_WORDS),
        .WIDTH(ANTENNA_WORD_W)
    ) u_antenna_odd_ram (
        .i_clk  (i_clk),
        .i_en   (antenna_bank_we || antenna_bank_rd),
        .i_we   (antenna_bank_we),
        .i_addr (antenna_odd_addr),
        .i_wdata(antenna_odd_wdata),
        .o_rdata(antenna_odd_rdata[bank])
    );

    prt_ram_sp #(
        .DEPTH(DESC_CLUTTER_BEATS),
        .WIDTH(AXI_DATA_W)
    ) u_clutter_ram (
        .i_clk  (i_clk),
        .i_en   (clutter_bank_we || clutter_bank_rd),
        .i_we   (clutter_bank_we),
        .i_addr (clutter_addr),
        .i_wdata(i_beat_data),
        .o_rdata(clutter_rdata[bank])
    );
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  logic                      target_bank_r;
  logic                      scat_bank_r;
  logic                      path_bank_r;
  logic                      antenna_bank_r;
  logic                      clutter_bank_r;
  logic [ANTENNA_WORD_W-1:0] antenna_even_word;
  logic [ANTENNA_WORD_W-1:0] antenna_odd_word;
  logic [       ENTRY_W-1:0] antenna_even_value;
  logic [       ENTRY_W-1:0] antenna_odd_value;

  always_ff @(posedge i_clk) begin
    if (i_target_rd_en) begin
      target_bank_r <= i_target_rd_bank;
    end
    if (i_scat_rd_en) begin
      scat_bank_r <= i_scat_rd_bank;
    end
    if (i_path_rd_en) begin
      path_bank_r <= i_path_rd_bank;
    end
    if (i_antenna_rd_en) begin
      antenna_bank_r <= i_antenna_rd_bank;
    end
    if (i_clutter_rd_en) begin
      clutter_bank_r <= i_clutter_rd_bank;
    end
  end

  assign o_target_rd_data = target_rec_t'(target_rdata[target_bank_r]);
  assign o_scat_rd_data = scat_tab_t'(scat_rdata[scat_bank_r]);
  assign o_path_rd_data = path_rdata[path_bank_r];
  assign o_clutter_rd_data = clutter_rdata[clutter_bank_r];

  assign antenna_even_word = antenna_even_rdata[antenna_bank_r];
  assign antenna_odd_word = antenna_odd_rdata[antenna_bank_r];
  assign antenna_even_value = antenna_even_word[antenna_even_lane_r*ENTRY_W+:ENTRY_W];
  assign antenna_odd_value = antenna_odd_word[antenna_odd_lane_r*ENTRY_W+:ENTRY_W];
  assign o_antenna_rd_data = antenna_odd_r ? {antenna_even_value, antenna_odd_value}
                                           : {antenna_odd_value, antenna_even_value};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_read_while_loading :
  assert property (
    @(posedge i_clk) disable iff (!i_rst_n)
    !((target_we && i_target_rd_en && (i_target_rd_bank == i_load_bank))
      || (in_scat && i_scat_rd_en && (i_scat_rd_bank == i_load_bank))
      || (in_path && i_path_rd_en && (i_path_rd_bank == i_load_bank))
      || (in_antenna && i_antenna_rd_en && (i_antenna_rd_bank == i_load_bank))
      || (in_clutter && i_clutter_rd_en && (i_clutter_rd_bank == i_load_bank)))
  );

  a_one_section :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {in_header, in_target, in_scat, in_path, in_antenna, in_clutter}
  ));
`endif

endmodule
