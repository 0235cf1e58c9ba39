// =============================================================================
// prt_clutter.sv : AR(2) range-cell clutter across pulses
// =============================================================================

module prt_clutter
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Only the flags and bank of the markers and the clutter fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input marker_t       i_release,
    input marker_t       i_marker,
    input ctrl_t         i_ctrl,
    input scene_t  [1:0] i_scene,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                                  o_profile_rd_en,
    output logic                                  o_profile_rd_bank,
    output logic [$clog2(DESC_CLUTTER_BEATS)-1:0] o_profile_rd_addr,
    input  logic [                AXI_DATA_W-1:0] i_profile_rd_data,

    output tree_group_t o_clutter
);

  // ===========================================================================
  // Formats and schedule
  // ===========================================================================

  localparam bit BUILD_IS_M = (BUILD == BUILD_M);
  localparam int CHANNELS = BUILD_IS_M ? MAX_CHANNELS : 1;
  localparam int CELLS = CLUTTER_CELLS;
  localparam int CELL_INDEX_W = $clog2(CELLS);
  localparam int ENTRIES_PER_WORD = 8;
  localparam int ENTRY_W = 16;
  localparam int ENTRY_INDEX_W = $clog2(ENTRIES_PER_WORD);

  localparam int CELL_W = 18;
  localparam int AR_COEF_W = 16;
  localparam int DRAW_W = 16;
  localparam int AR_PROD_W = AR_COEF_W + CELL_W;
  localparam int DRIVE_W = 16;
  localparam int DRIVE_PROD_W = DRAW_W + DRIVE_W + 1;
  localparam int ACC_W = AR_PROD_W + 1;
  localparam int UPDATE_W = ACC_W + 3;
  localparam int MIXED_W = 19;
  localparam int SCALED_W = 35;
  localparam int STATE_W = 4 * CELL_W;
  localparam int ROUND_SHIFT = 16;
  localparam int CELL_SHIFT = BUILD_IS_M ? 1 : 3;

  // Clocks after the release: the cell value of cell c is ready at
  // VALUE_CLOCK + 2c, so the window that starts LAT_TAPS clocks after the
  // release finds both neighbours of every cell ready
  localparam int GAUSS_LAT = 6;
  localparam int VALUE_DEPTH = BUILD_IS_M ? 10 : 6;
  localparam int WRITE_DEPTH = 5;
  localparam int VALUE_CLOCK = LAT_TAPS - 4;
  localparam int READ_CLOCK = VALUE_CLOCK - VALUE_DEPTH;
  localparam int DRAW_CLOCK = READ_CLOCK + 1 - GAUSS_LAT;
  localparam int OWN_DRAW_CLOCK = READ_CLOCK - 2;
  localparam int TAIL_CLOCK = VALUE_CLOCK + 2 * CELLS;
  localparam int BLEND_CLOCK = LAT_TAPS - 1;
  localparam int OUT_FIRST = LAT_TAPS;
  localparam int OUT_LAST = LAT_TAPS + WINDOW_CLOCKS - 1;
  localparam int COUNT_W = $clog2(OUT_LAST + 1);

  localparam logic signed [CELL_W-1:0] CELL_MAX = {1'b0, {(CELL_W - 1) {1'b1}}};
  localparam logic signed [CELL_W-1:0] CELL_MIN = {1'b1, {(CELL_W - 1) {1'b0}}};

  typedef logic signed [CELL_W-1:0] cell_t;
  typedef logic signed [TREE_W-1:0] wide_t;

  // ===========================================================================
  // Window control
  // ===========================================================================

  logic               run_r;
  logic [COUNT_W-1:0] clock_r;
  logic               bank_r;
  logic               scene_first_r;
  logic               zero_state_r;
  logic               primed_r;
  logic               primed_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      clock_r <= '0;
      bank_r <= 1'b0;
      scene_first_r <= 1'b0;
      zero_state_r <= 1'b1;
      primed_r <= 1'b0;
    end else begin
      if (i_release.valid) begin
        run_r <= 1'b1;
        clock_r <= COUNT_W'(1);
        bank_r <= i_release.info.bank;
        scene_first_r <= i_release.info.scene_first;
        zero_state_r <= i_release.info.scene_first || !primed_r;
      end else if (run_r) begin
        clock_r <= clock_r + 1'b1;
        if (clock_r == COUNT_W'(OUT_LAST)) begin
          run_r <= 1'b0;
        end
      end
      if (primed_set) begin
        primed_r <= 1'b1;
      end
    end
  end

  // Cell slots from the clock count
  logic                    read_now;
  logic [CELL_INDEX_W-1:0] read_cell;
  logic                    draw_now;
  logic                    draw_first;
  logic                    tail_now;
  logic                    blend_odd;
  logic                    out_now;
  logic [     COUNT_W-1:0] read_offset;
  logic [     COUNT_W-1:0] draw_offset;

  assign read_offset = clock_r - COUNT_W'(READ_CLOCK);
  assign draw_offset = clock_r - COUNT_W'(DRAW_CLOCK);

  assign read_now = run_r && (clock_r >= COUNT_W'(READ_CLOCK))
      && (read_offset < COUNT_W'(2 * CELLS)) && !read_offset[0];
  assign read_cell = read_offset[CELL_INDEX_W:1];
  assign draw_now = run_r && (clock_r >= COUNT_W'(DRAW_CLOCK))
      && (draw_offset < COUNT_W'(2 * CELLS)) && !draw_offset[0];
  assign draw_first = run_r && (clock_r == COUNT_W'(DRAW_CLOCK)) && scene_first_r;
  assign tail_now = run_r && (clock_r == COUNT_W'(TAIL_CLOCK));
  assign blend_odd = clock_r[0] ^ 1'(BLEND_CLOCK % 2);
  assign out_now = run_r && (clock_r >= COUNT_W'(OUT_FIRST));

  // ===========================================================================
  // Cell pipeline valid and index
  // ===========================================================================

  logic [VALUE_DEPTH:1] valid_r;
  logic [CELL_INDEX_W-1:0] cell_r[1:VALUE_DEPTH];

  // A new release drops the cells still in flight, so no old write meets a
  // read of the new window
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_release.valid) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[VALUE_DEPTH-1:1], read_now};
    end
  end

  always_ff @(posedge i_clk) begin
    cell_r[1] <= read_cell;
    for (int s = 2; s <= VALUE_DEPTH; s++) begin
      cell_r[s] <= cell_r[s-1];
    end
  end

  // ===========================================================================
  // Common source
  // ===========================================================================

  logic signed [DRAW_W-1:0] draw_re;
  logic signed [DRAW_W-1:0] draw_im;
  logic                     draw_valid;

  prt_gauss #(
      .SEED_HI(32'h428A_2F98),
      .SEED_LO(32'h7137_4491)
  ) u_gauss_common (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (draw_first),
      .i_seed   (i_scene[bank_r].clutter_seed),
      .i_advance(draw_now),
      .o_valid  (draw_valid),
      .o_re     (draw_re),
      .o_im     (draw_im)
  );

  // ===========================================================================
  // State RAM, read at even and written at odd clocks of the schedule
  // ===========================================================================

  logic                     ram_write;
  logic  [CELL_INDEX_W-1:0] ram_addr;
  logic  [     STATE_W-1:0] ram_wdata;
  logic  [     STATE_W-1:0] ram_rdata;
  cell_t                    value_r   [            2];
  cell_t                    newer_r   [2:WRITE_DEPTH] [2];

  assign ram_write  = valid_r[WRITE_DEPTH];
  assign ram_addr   = ram_write ? cell_r[WRITE_DEPTH] : read_cell;
  assign ram_wdata  = {value_r[1], value_r[0], newer_r[WRITE_DEPTH][1], newer_r[WRITE_DEPTH][0]};
  assign primed_set = ram_write && (cell_r[WRITE_DEPTH] == CELL_INDEX_W'(CELLS - 1));

  prt_ram_sp #(
      .DEPTH(CELLS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (ram_write || read_now),
      .i_we   (ram_write),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // AR(2) update
  // ===========================================================================

  cell_t                                  newer        [2];
  cell_t                                  older        [2];
  logic signed [           AR_COEF_W-1:0] a1;
  logic signed [           AR_COEF_W-1:0] a2;
  logic        [             DRIVE_W-1:0] drive;
  logic signed [              DRAW_W-1:0] draw         [2];
  logic signed [           AR_PROD_W-1:0] a1_prod_r    [2];
  logic signed [           AR_PROD_W-1:0] a2_prod_r    [2];
  logic signed [        DRIVE_PROD_W-1:0] drive_prod_r [2];
  logic signed [               ACC_W-1:0] acc_r        [2];
  logic signed [          DRIVE_PROD_W:0] drive_round_r[2];
  logic signed [            UPDATE_W-1:0] update_r     [2];
  logic signed [UPDATE_W-ROUND_SHIFT-1:0] shifted      [2];

  assign a1 = i_scene[bank_r].clutter_a1;
  assign a2 = i_scene[bank_r].clutter_a2;
  assign drive = i_scene[bank_r].clutter_drive;
  assign draw[0] = draw_re;
  assign draw[1] = draw_im;

  // Word layout: newer value im, re, then older value im, re
  always_comb begin
    for (int part = 0; part < 2; part++) begin
      newer[part] = ram_rdata[(2+part)*CELL_W+:CELL_W];
      older[part] = ram_rdata[part*CELL_W+:CELL_W];
      if (zero_state_r) begin
        newer[part] = '0;
        older[part] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < 2; part++) begin
      a1_prod_r[part] <= a1 * newer[part];
      a2_prod_r[part] <= a2 * older[part];
      drive_prod_r[part] <= $signed({1'b0, drive}) * draw[part];
      newer_r[2][part] <= newer[part];

      acc_r[part] <= ACC_W'(a1_prod_r[part]) + ACC_W'(a2_prod_r[part]);
      drive_round_r[part] <= (DRIVE_PROD_W + 1)'(drive_prod_r[part])
          + (DRIVE_PROD_W + 1)'(1 << (ROUND_SHIFT - 1));

      update_r[part] <= (UPDATE_W'(acc_r[part]) <<< 2) + UPDATE_W'(drive_round_r[part]);

      if (shifted[part] > (UPDATE_W - ROUND_SHIFT)'(CELL_MAX)) begin
        value_r[part] <= CELL_MAX;
      end else if (shifted[part] < (UPDATE_W - ROUND_SHIFT)'(CELL_MIN)) begin
        value_r[part] <= CELL_MIN;
      end else begin
        value_r[part] <= CELL_W'(shifted[part]);
      end

      for (int s = 3; s <= WRITE_DEPTH; s++) begin
        newer_r[s][part] <= newer_r[s-1][part];
      end
    end
  end

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      shifted[part] = (UPDATE_W - ROUND_SHIFT)'(update_r[part] >>> ROUND_SHIFT);
    end
  end

  // ===========================================================================
  // Range profile
  // ===========================================================================

  localparam int PROFILE_DEPTH = VALUE_DEPTH - 1;

  logic [AXI_DATA_W-1:0] profile_word_r;
  logic [ENTRY_W-1:0]    profile_r[3:PROFILE_DEPTH];

  assign o_profile_rd_en   = read_now && (read_cell[ENTRY_INDEX_W-1:0] == '0);
  assign o_profile_rd_bank = bank_r;
  assign o_profile_rd_addr = read_cell[CELL_INDEX_W-1:ENTRY_INDEX_W];

  always_ff @(posedge i_clk) begin
    if (valid_r[1] && (cell_r[1][ENTRY_INDEX_W-1:0] == '0)) begin
      profile_word_r <= i_profile_rd_data;
    end
    profile_r[3] <= profile_word_r[cell_r[2][ENTRY_INDEX_W-1:0]*ENTRY_W+:ENTRY_W];
    for (int s = 4; s <= PROFILE_DEPTH; s++) begin
      profile_r[s] <= profile_r[s-1];
    end
  end

  // ===========================================================================
  // Channel values older scaling
  // ===========================================================================

  logic signed [MIXED_W-1:0] mixed_re[CHANNELS];
  logic signed [MIXED_W-1:0] mixed_im[CHANNELS];

  if (BUILD_IS_M) begin : g_mix

    // Two own sources draw every clock of the window, lower channel first
    logic [COUNT_W-1:0] own_offset;
    logic               own_draw_now;
    logic               own_draw_first;

    assign own_offset = clock_r - COUNT_W'(OWN_DRAW_CLOCK);
    assign own_draw_now = run_r && (clock_r >= COUNT_W'(OWN_DRAW_CLOCK))
        && (own_offset < COUNT_W'(2 * CELLS));
    assign own_draw_first = run_r && (clock_r == COUNT_W'(OWN_DRAW_CLOCK)) && scene_first_r;

    logic signed [DRAW_W-1:0] own_re      [           2];
    logic signed [DRAW_W-1:0] own_im      [           2];
    logic        [       1:0] own_valid;
    logic signed [DRAW_W-1:0] held_re_r   [           2];
    logic signed [DRAW_W-1:0] held_im_r   [           2];
    logic signed [DRAW_W-1:0] chan_draw_re[MAX_CHANNELS];
    logic signed [DRAW_W-1:0] chan_draw_im[MAX_CHANNELS];

    prt_gauss #(
        .SEED_HI(32'hB5C0_FBCF),
        .SEED_LO(32'hE9B5_DBA5)
    ) u_gauss_low (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_load   (own_draw_first),
        .i_seed   (i_scene[bank_r].clutter_seed),
        .i_advance(own_draw_now),
        .o_valid  (own_valid[0]),
        .o_re     (own_re[0]),
        .o_im     (own_im[0])
    );

    prt_gauss #(
        .SEED_HI(32'h3956_C25B),
        .SEED_LO(32'h59F1_11F1)
    ) u_gauss_high (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_load   (own_draw_first),
        .i_seed   (i_scene[bank_r].clutter_seed),
        .i_advance(own_draw_now),
        .o_valid  (own_valid[1]),
        .o_re     (own_re[1]),
        .o_im     (own_im[1])
    );

    always_ff @(posedge i_clk) begin
      if (valid_r[WRITE_DEPTH-1]) begin
        held_re_r <= own_re;
        held_im_r <= own_im;
      end
    end

    for (genvar source = 0; source < 2; source++) begin : g_source
      assign chan_draw_re[2*source]   = held_re_r[source];
      assign chan_draw_im[2*source]   = held_im_r[source];
      assign chan_draw_re[2*source+1] = own_re[source];
      assign chan_draw_im[2*source+1] = own_im[source];
    end

    prt_clutter_mix #(
        .CELL_W (CELL_W),
        .DRAW_W (DRAW_W),
        .MIXED_W(MIXED_W)
    ) u_mix (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_scene   (i_scene),
        .i_bank    (bank_r),
        .i_value_re(value_r[0]),
        .i_value_im(value_r[1]),
        .i_draw_re (chan_draw_re),
        .i_draw_im (chan_draw_im),
        .o_mixed_re(mixed_re),
        .o_mixed_im(mixed_im)
    );


  end else begin : g_single
    assign mixed_re[0] = MIXED_W'(value_r[0]);
    assign mixed_im[0] = MIXED_W'(value_r[1]);
  end

  // ===========================================================================
  // Scale by the profile
  // ===========================================================================

  logic signed [SCALED_W-1:0] scaled_r[CHANNELS][2];

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      scaled_r[ch][0] <= SCALED_W'(mixed_re[ch] * $signed({1'b0, profile_r[PROFILE_DEPTH]}));
      scaled_r[ch][1] <= SCALED_W'(mixed_im[ch] * $signed({1'b0, profile_r[PROFILE_DEPTH]}));
    end
  end

  // ===========================================================================
  // Neighbouring cells
  // ===========================================================================

  wide_t previous_r[CHANNELS][2];
  wide_t current_r [CHANNELS][2];
  wide_t step_r    [CHANNELS][2];

  always_ff @(posedge i_clk) begin
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int part = 0; part < 2; part++) begin
        if (valid_r[VALUE_DEPTH]) begin
          previous_r[ch][part] <= TREE_W'(scaled_r[ch][part]);
          if (cell_r[VALUE_DEPTH] != '0) begin
            current_r[ch][part] <= previous_r[ch][part];
            step_r[ch][part] <= TREE_W'(scaled_r[ch][part]) - previous_r[ch][part];
          end
        end else if (tail_now) begin
          current_r[ch][part] <= previous_r[ch][part];
          step_r[ch][part] <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Interpolation
  // ===========================================================================

  wide_t base_r [LANES][2];
  wide_t slope_r[LANES][2];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2; part++) begin
        if (BUILD_IS_M) begin
          base_r[lane][part] <= (current_r[lane%CHANNELS][part] <<< 1) + TREE_W'(1)
              + (blend_odd ? step_r[lane%CHANNELS][part] : '0);
          slope_r[lane][part] <= '0;
        end else begin
          base_r[lane][part] <= (current_r[0][part] <<< 3) + TREE_W'(4)
              + (blend_odd ? (step_r[0][part] <<< 2) : '0);
          slope_r[lane][part] <= step_r[0][part] * TREE_W'(lane);
        end
      end
    end
  end

  // ===========================================================================
  // Shadowed enable and output
  // ===========================================================================

  logic        enable_r;
  logic        enable_now;
  tree_group_t clutter_r;

  assign enable_now = (i_marker.valid && i_marker.info.cpi_first) ? i_ctrl.clutter_enable
                                                                  : enable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r  <= 1'b0;
      clutter_r <= '0;
    end else begin
      enable_r  <= enable_now;
      clutter_r <= '0;
      if (enable_now && out_now) begin
        for (int lane = 0; lane < LANES; lane++) begin
          clutter_r[lane].re <= (base_r[lane][0] + slope_r[lane][0]) >>> CELL_SHIFT;
          clutter_r[lane].im <= (base_r[lane][1] + slope_r[lane][1]) >>> CELL_SHIFT;
        end
      end
    end
  end

  assign o_clutter = clutter_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DRAW_CLOCK >= 1 && OWN_DRAW_CLOCK >= 1)
    else $fatal(1, "clutter draws would start older the release");
  end

  typedef struct packed {
    logic valid;
    logic bank;
    logic cpi_first;
    logic scene_first;
  } mark_t;

  mark_t mark_r[LAT_TAPS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < LAT_TAPS; i++) begin
        mark_r[i] <= '0;
      end
    end else begin
      mark_r[0] <= '{
          valid: i_release.valid,
          bank: i_release.info.bank,
          cpi_first: i_release.info.cpi_first,
          scene_first: i_release.info.scene_first
      };
      for (int i = 1; i < LAT_TAPS; i++) begin
        mark_r[i] <= mark_r[i-1];
      end
    end
  end

  a_marker_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_marker.valid == mark_r[LAT_TAPS-1].valid)
    && (!i_marker.valid || (i_marker.info.bank == mark_r[LAT_TAPS-1].bank
                            && i_marker.info.cpi_first == mark_r[LAT_TAPS-1].cpi_first
                            && i_marker.info.scene_first == mark_r[LAT_TAPS-1].scene_first)));

  a_ram_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ram_write && read_now));

  a_common_draw_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[1] |-> draw_valid);

  if (BUILD_IS_M) begin : g_mix_checks
    a_own_draws :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[WRITE_DEPTH] |-> g_mix.own_valid == 2'b11);
  end

  a_zero_outside_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !($past(
      enable_now
  ) && $past(
      out_now
  )) |-> (o_clutter == '0));
`endif

endmodule
