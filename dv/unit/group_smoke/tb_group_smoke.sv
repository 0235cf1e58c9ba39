// =============================================================================
// tb_group_smoke.sv : self-checking smoke test of prt_group
// =============================================================================

module tb_group_smoke;
  import prt_pkg::*;

  parameter build_e BUILD = BUILD_W;
  parameter int SEED = 1;

  localparam int CHANNELS = channels(BUILD);
  localparam int DMAX = (BUILD == BUILD_W) ? 8190 : 2046;
  localparam int WRITE_CLOCKS = 39;
  localparam int FIRST_STALL_CLOCK = 5;
  localparam longint POWER_MAX = 64'hFFFF_FFFF;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  pulse_cmd_t             compute;
  logic [BIN_SHIFT_W-1:0] bin_shift;
  contrib_t [1:0]         contrib;
  logic                   set_end;
  logic                   flush;
  logic                   busy;
  logic                   setq_valid;
  set_header_t            setq_header;
  logic                   setq_rd_en;
  logic [TAP_INDEX_W-1:0] setq_rd_slot;
  slot_t                  setq_rd_data;
  logic                   setq_pop;
  logic [3:0]             setq_count;
  logic                   set_done;
  set_header_t            set_header;
  count_evt_t             count;

  always #5 clk = ~clk;

  prt_group #(
    .BUILD (BUILD)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_compute      (compute),
    .i_rate_bin_shift (bin_shift),
    .i_contrib      (contrib),
    .i_set_end      (set_end),
    .i_flush        (flush),
    .o_busy         (busy),
    .o_setq_valid   (setq_valid),
    .o_setq_header  (setq_header),
    .i_setq_rd_en   (setq_rd_en),
    .i_setq_rd_slot (setq_rd_slot),
    .o_setq_rd_data (setq_rd_data),
    .i_setq_pop     (setq_pop),
    .o_setq_count   (setq_count),
    .o_set_done     (set_done),
    .o_set_header   (set_header),
    .o_count        (count)
  );

  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ===========================================================================
  // Reference model, from the unit specification
  // ===========================================================================

  typedef struct {
    slot_t       slots[TAPS];
    set_header_t header;
  } set_t;

  typedef contrib_t [1:0] beat_t;

  int passed = 0;
  int failed = 0;
  set_t expected_q[$];

  function automatic longint round_shift(longint value, int shift);
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic [COEF_W-1:0] clamp_coef(longint value, ref int saturations);
    if (value > 131071) begin
      saturations++;
      return COEF_W'(131071);
    end
    if (value < -131072) begin
      saturations++;
      return COEF_W'(-131072);
    end
    return COEF_W'(value);
  endfunction

  function automatic logic [MOMENT_W-1:0] clamp_moment(longint value, ref int saturations);
    if (value > 64'sh7FFF_FFFF) begin
      saturations++;
      return MOMENT_W'(64'sh7FFF_FFFF);
    end
    if (value < -64'sh8000_0000) begin
      saturations++;
      return MOMENT_W'(-64'sh8000_0000);
    end
    return MOMENT_W'(value);
  endfunction

  function automatic set_t model_set(pulse_info_t info, int shift, beat_t beats[$]);
    set_t   result;
    int     used = 0;
    int     tags[TAPS];
    longint tag_betas[TAPS];
    int     tag_crossings[TAPS];
    bit     tag_downs[TAPS];
    int     tag_alphas[TAPS];
    int     members[TAPS];
    longint acc[TAPS][MAX_CHANNELS][2][2];
    longint moments[TAPS][MAX_CHANNELS][3][2];
    int     contributions = 0;
    int     dropped = 0;
    longint power = 0;
    int     saturations = 0;

    foreach (acc[s, c, w, p]) acc[s][c][w][p] = 0;
    foreach (moments[s, c, m, p]) moments[s][c][m][p] = 0;

    foreach (beats[b]) begin
      for (int lane = 0; lane < 2; lane++) begin
        contrib_t x = beats[b][lane];
        int slot = -1;
        longint beta = longint'($signed(x.beta));
        longint bin_width = longint'(1) << shift;
        longint beta_ref = (beta >>> shift) * bin_width;
        longint offset = beta - beta_ref;
        bit down = (x.crossing != CROSS_NONE) && x.alpha[ALPHA_W-1];

        if (!x.valid) continue;
        contributions++;

        if (!x.out_of_window && (int'(x.delay_int) <= DMAX)) begin
          for (int s = 0; s < used; s++) begin
            if (tags[s] == int'(x.delay_int) && tag_betas[s] == beta_ref
                && tag_crossings[s] == int'(x.crossing) && tag_downs[s] == down) begin
              slot = s;
            end
          end
          if (slot < 0 && used < TAPS) begin
            slot = used;
            tags[used] = int'(x.delay_int);
            tag_betas[used] = beta_ref;
            tag_crossings[used] = int'(x.crossing);
            tag_downs[used] = down;
            tag_alphas[used] = int'($signed(x.alpha));
            members[used] = 0;
            used++;
          end
        end

        if (slot < 0) begin
          longint re0 = longint'($signed(x.re[0]));
          longint im0 = longint'($signed(x.im[0]));
          dropped++;
          power += (re0 * re0 + im0 * im0) >>> 12;
          if (power > POWER_MAX) power = POWER_MAX;
        end else begin
          longint f = longint'($signed(x.delay_frac));
          if (members[slot] < 4095) members[slot]++;
          for (int c = 0; c < CHANNELS; c++) begin
            longint a[2];
            a[0] = longint'($signed(x.re[c]));
            a[1] = longint'($signed(x.im[c]));
            for (int p = 0; p < 2; p++) begin
              longint r0 = round_shift(a[p] * (65536 - f), 12);
              longint r1 = round_shift(a[p] * f, 12);
              acc[slot][c][0][p] += r0;
              acc[slot][c][1][p] += r1;
              moments[slot][c][0][p] += round_shift(longint'($signed(x.alpha)) * a[p], 17);
              moments[slot][c][1][p] += round_shift(offset * r0, 7);
              moments[slot][c][2][p] += round_shift(offset * r1, 7);
            end
          end
        end
      end
    end

    for (int s = 0; s < TAPS; s++) begin
      result.slots[s] = '0;
      if (s < used) begin
        result.slots[s].valid = 1'b1;
        result.slots[s].delay = TAP_DELAY_W'(tags[s]);
        result.slots[s].beta_ref = BETA_W'(tag_betas[s]);
        result.slots[s].crossing = CROSS_W'(tag_crossings[s]);
        result.slots[s].alpha = ALPHA_W'(tag_alphas[s]);
        result.slots[s].members = MEMBERS_W'(members[s]);
        for (int c = 0; c < CHANNELS; c++) begin
          result.slots[s].w0[c].re = clamp_coef(round_shift(acc[s][c][0][0], 4), saturations);
          result.slots[s].w0[c].im = clamp_coef(round_shift(acc[s][c][0][1], 4), saturations);
          result.slots[s].w1[c].re = clamp_coef(round_shift(acc[s][c][1][0], 4), saturations);
          result.slots[s].w1[c].im = clamp_coef(round_shift(acc[s][c][1][1], 4), saturations);
          result.slots[s].c[c].re = clamp_moment(moments[s][c][0][0], saturations);
          result.slots[s].c[c].im = clamp_moment(moments[s][c][0][1], saturations);
          result.slots[s].b0[c].re = clamp_moment(moments[s][c][1][0], saturations);
          result.slots[s].b0[c].im = clamp_moment(moments[s][c][1][1], saturations);
          result.slots[s].b1[c].re = clamp_moment(moments[s][c][2][0], saturations);
          result.slots[s].b1[c].im = clamp_moment(moments[s][c][2][1], saturations);
        end
      end
    end

    result.header.info = info;
    result.header.contributions = 12'(contributions);
    result.header.dropped = 12'(dropped);
    result.header.dropped_power = 32'(power);
    result.header.coef_saturations = 12'(saturations);
    return result;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (clock %0d)", what, cycle);
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic contrib_t make_contrib(int delay, int frac, int amplitude);
    contrib_t x = '0;
    x.valid = 1'b1;
    x.delay_int = DELAY_INT_W'(delay);
    x.delay_frac = FRAC_KEY_W'(frac);
    x.crossing = CROSS_NONE;
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      x.re[c] = CONTRIB_W'(amplitude + 17 * c);
      x.im[c] = CONTRIB_W'(-amplitude / 2 - 5 * c);
    end
    return x;
  endfunction

  function automatic contrib_t make_rated(int delay, int frac, int amplitude, int beta, int alpha);
    contrib_t x = make_contrib(delay, frac, amplitude);
    x.beta  = BETA_W'(beta);
    x.alpha = ALPHA_W'(alpha);
    return x;
  endfunction

  function automatic contrib_t make_crossing(int delay, int frac, int amplitude, int beta, int alpha,
                                            int crossing);
    contrib_t x = make_rated(delay, frac, amplitude, beta, alpha);
    x.crossing = CROSS_W'(crossing);
    return x;
  endfunction

  function automatic contrib_t random_contrib(int delay_pool[$], bit full_scale,
                                             int beta_pool[$] = {}, int shift = 0);
    contrib_t x = '0;
    x.valid = ($urandom_range(0, 9) != 0);
    x.out_of_window = ($urandom_range(0, 40) == 0);
    case ($urandom_range(0, 30))
      0: x.delay_int = DELAY_INT_W'(DMAX + 1);
      1: x.delay_int = DELAY_INT_W'($urandom);
      default: x.delay_int = DELAY_INT_W'(delay_pool[$urandom_range(0, delay_pool.size() - 1)]);
    endcase
    x.delay_frac = FRAC_KEY_W'($urandom_range(0, 65535));
    x.crossing = CROSS_NONE;
    if (beta_pool.size() > 0) begin
      x.beta = BETA_W'(beta_pool[$urandom_range(0, beta_pool.size() - 1)]
                       + $urandom_range(0, (1 << shift) - 1));
      x.alpha = ALPHA_W'($urandom);
      case ($urandom_range(0, 3))
        0: x.crossing = CROSS_NONE;
        1: begin
          // Keyed one sample on, with a weight outside [0, 1]
          x.crossing = '0;
          x.delay_frac = x.alpha[ALPHA_W-1] ? FRAC_KEY_W'(65536 + $urandom_range(0, 65535))
                                            : FRAC_KEY_W'(-1 - $urandom_range(0, 65535));
        end
        default: x.crossing = CROSS_W'($urandom_range(1, 2));
      endcase
    end
    for (int c = 0; c < MAX_CHANNELS; c++) begin
      if (full_scale) begin
        x.re[c] = $urandom_range(0, 1) ? CONTRIB_W'(-131072) : CONTRIB_W'(131071);
        x.im[c] = $urandom_range(0, 1) ? CONTRIB_W'(-131072) : CONTRIB_W'(131071);
      end else begin
        x.re[c] = CONTRIB_W'($urandom);
        x.im[c] = CONTRIB_W'($urandom);
      end
    end
    return x;
  endfunction

  // ===========================================================================
  // Set and queue sequences
  // ===========================================================================

  bit   read_noise = 1'b0;
  int   pulse_number = 0;

  // Drives one set and checks its report, with optional reads of the oldest
  // set from the taps side while it is written.
  task automatic run_set(beat_t beats[$], string name, bit at_once = 1'b0, int shift = 0);
    pulse_info_t info;
    set_t        model;
    int unsigned end_clock;
    int unsigned stalls = 0;
    int          read_slot = -1;
    int          timeout = 0;

    info = '0;
    info.pulse = PULSE_W'(pulse_number);
    info.cpi = CPI_W'(pulse_number / 3);
    info.cpi_first = (pulse_number % 3 == 0);
    info.bank = pulse_number[0];
    pulse_number++;
    model = model_set(info, shift, beats);

    if (!at_once) @(negedge clk);
    compute.valid = 1'b1;
    compute.info = info;
    bin_shift = BIN_SHIFT_W'(shift);
    @(negedge clk);
    compute = '0;
    bin_shift = BIN_SHIFT_W'($urandom_range(0, BIN_SHIFT_MAX));
    check(busy, {name, ": busy after compute"});

    foreach (beats[b]) begin
      contrib[0] = beats[b][0];
      contrib[1] = beats[b][1];
      @(negedge clk);
    end
    contrib = '0;
    set_end = 1'b1;
    end_clock = cycle;
    @(negedge clk);
    set_end = 1'b0;

    while (!set_done && timeout < 2000) begin
      if (read_slot >= 0) begin
        check(setq_rd_data == expected_q[0].slots[read_slot], {name, ": read during write"});
        read_slot = -1;
      end
      setq_rd_en = 1'b0;
      if (read_noise && setq_valid && ($urandom_range(0, 2) == 0)) begin
        read_slot = $urandom_range(0, TAPS - 1);
        setq_rd_en = 1'b1;
        setq_rd_slot = TAP_INDEX_W'(read_slot);
        if (cycle >= end_clock + FIRST_STALL_CLOCK) stalls++;
      end
      @(negedge clk);
      timeout++;
    end
    setq_rd_en = 1'b0;
    if (read_slot >= 0) begin
      check(setq_rd_data == expected_q[0].slots[read_slot], {name, ": read during write"});
    end

    check(set_done, {name, ": set done"});
    check(cycle - end_clock == WRITE_CLOCKS + stalls, $sformatf(
          "%s: set done %0d clocks after set end, %0d stalls", name, cycle - end_clock, stalls));
    check(!busy, {name, ": busy low with set done"});
    check(set_header == model.header, $sformatf(
          "%s: header contributions %0d/%0d dropped %0d/%0d power %0d/%0d saturations %0d/%0d",
          name, set_header.contributions, model.header.contributions, set_header.dropped,
          model.header.dropped, set_header.dropped_power, model.header.dropped_power,
          set_header.coef_saturations, model.header.coef_saturations));
    check(count[CNT_DROPPED] == (model.header.dropped != 0), {name, ": dropped strobe"});
    check(count[CNT_COEF_SAT] == (model.header.coef_saturations != 0), {name, ": saturation strobe"});
    expected_q.push_back(model);
    @(negedge clk);
    check(int'(setq_count) == expected_q.size(), {name, ": queue count"});
  endtask

  // Reads every slot of the oldest set, then pops it
  task automatic drain_one(string name);
    set_t expected;
    expected = expected_q.pop_front();
    check(setq_valid && (setq_header == expected.header), {name, ": head header"});
    for (int s = 0; s < TAPS; s++) begin
      setq_rd_en = 1'b1;
      setq_rd_slot = TAP_INDEX_W'(s);
      setq_pop = (s == TAPS - 1);
      @(negedge clk);
      setq_pop = 1'b0;
      if (setq_rd_data != expected.slots[s]) begin
        $display("  slot %0d got %h want %h", s, setq_rd_data, expected.slots[s]);
      end
      check(setq_rd_data == expected.slots[s], $sformatf("%s: slot %0d", name, s));
    end
    setq_rd_en = 1'b0;
  endtask

  task automatic drain_all(string name);
    while (expected_q.size() > 0) drain_one(name);
    check(!setq_valid && (setq_count == 0), {name, ": queue empty"});
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    beat_t beats[$];
    beat_t beat;
    int    pool[$];

    void'($urandom(SEED));
    compute = '0;
    bin_shift = '0;
    contrib = '0;
    set_end = 1'b0;
    flush = 1'b0;
    setq_rd_en = 1'b0;
    setq_rd_slot = '0;
    setq_pop = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // 33 distinct delays, the last one dropped
    beats.delete();
    for (int k = 0; k < 33; k += 2) begin
      beat[0] = make_contrib(100 + 7 * k, 1000 * k, 1000 + 300 * k);
      beat[1] = (k + 1 < 33) ? make_contrib(100 + 7 * (k + 1), 1000 * k + 77, -2000 - 300 * k) : '0;
      beats.push_back(beat);
    end
    run_set(beats, "distinct33");
    drain_all("distinct33");

    // Equal delays in one clock and in the next
    beats.delete();
    beat[0] = make_contrib(40, 0, 5000);
    beat[1] = make_contrib(40, 65535, 7000);
    beats.push_back(beat);
    beat[0] = make_contrib(40, 32768, -3000);
    beat[1] = make_contrib(41, 12345, 11);
    beats.push_back(beat);
    beat[0] = make_contrib(41, 1, 9999);
    beat[1] = make_contrib(40, 2, -9999);
    beats.push_back(beat);
    beat[0] = make_contrib(42, 3, 100);
    beat[1] = make_contrib(43, 4, 200);
    beats.push_back(beat);
    beat[0] = make_contrib(43, 5, 300);
    beat[1] = make_contrib(42, 6, 400);
    beats.push_back(beat);
    beat[0] = '0;
    beat[1] = make_contrib(44, 7, 500);
    beats.push_back(beat);
    beat[0] = make_contrib(44, 8, 600);
    beat[1] = '0;
    beats.push_back(beat);
    run_set(beats, "equal delays");
    drain_all("equal delays");

    // Window edges and the out-of-window flag
    beats.delete();
    beat[0] = make_contrib(DMAX, 100, 4000);
    beat[1] = make_contrib(DMAX + 1, 100, 4000);
    beats.push_back(beat);
    beat[0] = make_contrib(0, 100, -131072);
    beat[1] = make_contrib(5, 100, 4000);
    beat[1].out_of_window = 1'b1;
    beats.push_back(beat);
    beat[0] = make_contrib(5, 100, 4000);
    beat[1] = make_contrib(262143, 100, -131072);
    beats.push_back(beat);
    run_set(beats, "window");
    drain_all("window");

    // Full scale into one slot saturates
    beats.delete();
    for (int k = 0; k < 8; k++) begin
      beat[0] = make_contrib(7, 0, 131071 - 51);
      beat[1] = make_contrib(7, 65535, -131072 + 51);
      beats.push_back(beat);
    end
    run_set(beats, "saturation");
    drain_all("saturation");

    // Dropped power saturates
    beats.delete();
    for (int b = 0; b < 480; b++) begin
      beat[0] = make_contrib(b, 0, -131072);
      beat[1] = make_contrib(b + 1000, 0, 131071 - 51);
      beats.push_back(beat);
    end
    run_set(beats, "power saturation");
    drain_all("power saturation");

    // Empty set
    beats.delete();
    run_set(beats, "empty");
    drain_all("empty");

    // Equal delays in one rate bin and in other bins, in one clock and the
    // next, both lane orders, negative rates on the bin edges
    for (int shift = 0; shift <= BIN_SHIFT_MAX; shift += 4) begin
      automatic int width = 1 << shift;
      automatic int nudge = (width > 1) ? 1 : 0;
      beats.delete();
      beat[0] = make_rated(60, 100, 3000, 5 * width, 1 << 20);
      beat[1] = make_rated(60, 200, -4000, 5 * width + nudge, -(1 << 24));
      beats.push_back(beat);
      beat[0] = make_rated(60, 300, 5000, 6 * width, 12345);
      beat[1] = make_rated(60, 400, 6000, 5 * width, -777);
      beats.push_back(beat);
      beat[0] = make_rated(60, 500, 7000, 6 * width + nudge, 1 << 28);
      beat[1] = make_rated(61, 600, 8000, -1, -(1 << 29));
      beats.push_back(beat);
      beat[0] = make_rated(61, 700, -9000, -width, (1 << 29) - 1);
      beat[1] = make_rated(61, 800, 1000, -width - 1, 5);
      beats.push_back(beat);
      beat[0] = make_rated(61, 900, 2000, width - 1, -5);
      beat[1] = make_rated(61, 1000, 3000, 0, 99);
      beats.push_back(beat);
      beat[0] = make_rated(62, 1100, 131071, -(1 << 27), 1 << 29);
      beat[1] = make_rated(62, 1200, -131072, (1 << 27) - 1, 1 << 29);
      beats.push_back(beat);
      run_set(beats, $sformatf("rate bins s%0d", shift), 1'b0, shift);
      drain_all($sformatf("rate bins s%0d", shift));
    end

    // 33 distinct keys on one delay at shifts 0 and 16
    for (int shift = 0; shift <= BIN_SHIFT_MAX; shift += BIN_SHIFT_MAX) begin
      beats.delete();
      for (int k = 0; k < 34; k += 2) begin
        beat[0] = make_rated(90, 10 * k, 1000 + k, (k - 16) << shift, k << 20);
        beat[1] = make_rated(90, 10 * k + 1, 2000 + k, ((k - 15) << shift) + 1, -k << 20);
        beats.push_back(beat);
      end
      run_set(beats, $sformatf("distinct33 keys s%0d", shift), 1'b0, shift);
      drain_all($sformatf("distinct33 keys s%0d", shift));
    end

    // One delay and bin with other crossing indices and directions, in one
    // clock and the next, both lane orders
    beats.delete();
    beat[0] = make_crossing(70, 100, 3000, 64, 1 << 20, 1);
    beat[1] = make_crossing(70, 200, -4000, 64, 1 << 21, 2);
    beats.push_back(beat);
    beat[0] = make_crossing(70, 300, 5000, 64, 1 << 22, 2);
    beat[1] = make_crossing(70, 400, 6000, 64, -(1 << 20), 2);
    beats.push_back(beat);
    beat[0] = make_crossing(70, 500, 7000, 64, -(1 << 23), 2);
    beat[1] = make_crossing(70, 600, 8000, 64, 1 << 24, 1);
    beats.push_back(beat);
    beat[0] = make_rated(70, 700, -9000, 64, -(1 << 25));
    beat[1] = make_rated(70, 800, 1000, 64, 1 << 25);
    beats.push_back(beat);
    beat[0] = make_crossing(70, 900, 2000, 64, 1 << 26, 0);
    beat[1] = make_crossing(70, 1000, 3000, 64, 1 << 26, 3);
    beats.push_back(beat);
    beat[0] = make_crossing(70, 1100, 4000, 64, 1 << 27, 3);
    beat[1] = make_crossing(70, 1200, 5000, 64, 1 << 27, 0);
    beats.push_back(beat);
    run_set(beats, "crossings", 1'b0, 4);
    drain_all("crossings");

    // Keyed one sample on, weights outside [0, 1], with full scale clamped
    beats.delete();
    beat[0] = make_crossing(31, -65536, 131071 - 51, 0, 1 << 20, 0);
    beat[1] = make_crossing(29, 131071, 100000, 0, -(1 << 20), 0);
    beats.push_back(beat);
    beat[0] = make_crossing(31, -1, -77777, 0, 1 << 21, 0);
    beat[1] = make_crossing(29, 65536, -131072, 0, -(1 << 21), 0);
    beats.push_back(beat);
    beat[0] = make_crossing(33, -65536, -131072, 0, 1 << 22, 0);
    beat[1] = make_crossing(33, -65536, -131072 + 51, 0, 1 << 22, 0);
    beats.push_back(beat);
    beat[0] = make_crossing(DMAX, -40000, 4000, 0, 5, 0);
    beat[1] = make_crossing(0, 90000, 4000, 0, -5, 0);
    beats.push_back(beat);
    run_set(beats, "keyed on");
    drain_all("keyed on");

    // Moments saturate
    beats.delete();
    for (int k = 0; k < 4; k++) begin
      beat[0] = make_rated(8, 0, 131071 - 51, 65535, (1 << 29) - 1);
      beat[1] = make_rated(8, 65535, -131072 + 51, 65535, -(1 << 29));
      beats.push_back(beat);
    end
    run_set(beats, "moment saturation", 1'b0, BIN_SHIFT_MAX);
    drain_all("moment saturation");

    // Random sets with rates, with reads of the oldest set during the writes
    read_noise = 1'b1;
    for (int set = 0; set < 12; set++) begin
      automatic int shift = $urandom_range(0, BIN_SHIFT_MAX);
      automatic int betas[$];
      pool.delete();
      for (int k = 0; k < $urandom_range(1, 12); k++) pool.push_back($urandom_range(0, DMAX));
      for (int k = 0; k < 3; k++) betas.push_back($signed($urandom_range(0, 15)) - 8 << shift);
      beats.delete();
      for (int b = 0; b < $urandom_range(0, 200); b++) begin
        beat[0] = random_contrib(pool, set % 5 == 4, betas, shift);
        beat[1] = random_contrib(pool, set % 5 == 4, betas, shift);
        beats.push_back(beat);
      end
      run_set(beats, $sformatf("random rates %0d", set), 1'b0, shift);
      if (expected_q.size() == 7 || set % 5 == 2) begin
        while (expected_q.size() > 1) drain_one($sformatf("random rates %0d", set));
      end
    end
    drain_all("random rates");
    read_noise = 1'b0;

    // Random sets, with reads of the oldest set during the writes
    read_noise = 1'b1;
    for (int set = 0; set < 24; set++) begin
      automatic int pool_size = (set % 4 == 0) ? 48 : $urandom_range(1, 30);
      pool.delete();
      for (int k = 0; k < pool_size; k++) pool.push_back($urandom_range(0, DMAX));
      beats.delete();
      for (int b = 0; b < $urandom_range(0, 200); b++) begin
        beat[0] = random_contrib(pool, set % 5 == 4);
        beat[1] = random_contrib(pool, set % 5 == 4);
        beats.push_back(beat);
      end
      run_set(beats, $sformatf("random %0d", set));
      if (expected_q.size() == 7 || set % 5 == 2) begin
        while (expected_q.size() > 1) drain_one($sformatf("random %0d", set));
      end
    end
    drain_all("random");

    // Largest set, 2,048 contributions
    pool.delete();
    for (int k = 0; k < 40; k++) pool.push_back($urandom_range(0, DMAX));
    beats.delete();
    for (int b = 0; b < 1024; b++) begin
      beat[0] = random_contrib(pool, 1'b0);
      beat[1] = random_contrib(pool, 1'b0);
      beat[0].valid = 1'b1;
      beat[1].valid = 1'b1;
      beats.push_back(beat);
    end
    run_set(beats, "largest");
    drain_all("largest");

    // Flush empties the queue
    read_noise = 1'b0;
    beats.delete();
    beat[0] = make_contrib(9, 9, 9);
    beat[1] = '0;
    beats.push_back(beat);
    run_set(beats, "flush a");
    run_set(beats, "flush b");
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    check(!setq_valid && (setq_count == 0), "flush: queue empty");
    expected_q.delete();
    run_set(beats, "after flush");
    drain_all("after flush");

    // Reset while collecting and while writing, then a set at once
    for (int when = 0; when < 2; when++) begin
      beats.delete();
      for (int b = 0; b < 20; b++) begin
        beat[0] = make_contrib(b, 3 * b, 50 * b);
        beat[1] = make_contrib(b + 1, 5 * b, -70 * b);
        beats.push_back(beat);
      end
      run_set(beats, "before reset");
      @(negedge clk);
      compute.valid = 1'b1;
      @(negedge clk);
      compute = '0;
      foreach (beats[b]) begin
        contrib = beats[b];
        @(negedge clk);
        if (when == 0 && b == 10) break;
      end
      contrib = '0;
      if (when == 1) begin
        set_end = 1'b1;
        @(negedge clk);
        set_end = 1'b0;
        repeat (12) @(negedge clk);
        check(busy, "reset: writing");
      end
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      expected_q.delete();
      check(!busy && !setq_valid && (setq_count == 0) && !set_done && (count == '0),
            $sformatf("reset %0d: outputs cleared", when));
      beats.delete();
      beat[0] = make_contrib(3, 300, 3000);
      beat[1] = make_contrib(4, 400, 4000);
      beats.push_back(beat);
      run_set(beats, "after reset", 1'b1);
      drain_all("after reset");
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
