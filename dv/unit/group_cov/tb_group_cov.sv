// =============================================================================
// tb_group_cov.sv : grouper slots, empty set and flush over a pop
// =============================================================================

// Expected values follow the Grouper specification, sections 3.3 (slot
// order), 3.4 and 3.5 (weights and rounding), 3.7 (flush wins over a pop)
// and 3.8 (rate bins, moments and step fields).

module tb_group_cov
  import prt_pkg::*;
#(
    parameter build_e BUILD = BUILD_W
);

  localparam int CHANNELS = channels(BUILD);
  localparam int SLOTS = 32;
  localparam int SET_CLOCKS = 200;

  // ===========================================================================
  // Clock, reset and device
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  pulse_cmd_t compute = '0;
  logic [BIN_SHIFT_W-1:0] bin_shift = '0;
  contrib_t [1:0] contrib = '0;
  logic set_end = 1'b0;
  logic flush = 1'b0;
  logic busy;
  logic setq_valid;
  set_header_t setq_header;
  logic setq_rd_en = 1'b0;
  logic [TAP_INDEX_W-1:0] setq_rd_slot = '0;
  slot_t setq_rd_data;
  logic setq_pop = 1'b0;
  logic [3:0] setq_count;
  logic set_done;
  set_header_t set_header;
  count_evt_t count;

  prt_group #(
      .BUILD(BUILD)
  ) u_group (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_compute       (compute),
      .i_rate_bin_shift(bin_shift),
      .i_contrib     (contrib),
      .i_set_end     (set_end),
      .i_flush       (flush),
      .o_busy        (busy),
      .o_setq_valid  (setq_valid),
      .o_setq_header (setq_header),
      .i_setq_rd_en  (setq_rd_en),
      .i_setq_rd_slot(setq_rd_slot),
      .o_setq_rd_data(setq_rd_data),
      .i_setq_pop    (setq_pop),
      .o_setq_count  (setq_count),
      .o_set_done    (set_done),
      .o_set_header  (set_header),
      .o_count       (count)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // ===========================================================================
  // Model of one slot
  // ===========================================================================

  function automatic longint weight_product(longint amplitude, longint weight);
    longint product = amplitude * weight + 2048;
    return (product >= 0) ? product / 4096 : -((-product + 4095) / 4096);
  endfunction

  function automatic longint coefficient(longint accumulator);
    longint value = accumulator + 8;
    value = (value >= 0) ? value / 16 : -((-value + 15) / 16);
    if (value > 131071) return 131071;
    if (value < -131072) return -131072;
    return value;
  endfunction

  function automatic longint floor_shift(longint value, int shift);
    longint divisor = longint'(1) << shift;
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  function automatic longint rate_term(longint alpha, longint amplitude);
    return floor_shift(alpha * amplitude + 65536, 17);
  endfunction

  function automatic longint offset_term(longint offset, longint product);
    return floor_shift(offset * product + 64, 7);
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic pulse_cmd_t command(int pulse);
    pulse_cmd_t value = '0;
    value.valid = 1'b1;
    value.info.pulse = PULSE_W'(pulse);
    value.info.cpi = CPI_W'(pulse / 4);
    value.info.cpi_first = (pulse % 4) == 0;
    return value;
  endfunction

  function automatic contrib_t contribution(int delay, int fraction, int re, int im);
    contrib_t value = '0;
    value.valid = 1'b1;
    value.delay_int = DELAY_INT_W'(delay);
    value.delay_frac = FRAC_KEY_W'(fraction);
    value.crossing = CROSS_NONE;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      value.re[channel] = CONTRIB_W'(re + channel);
      value.im[channel] = CONTRIB_W'(im - channel);
    end
    return value;
  endfunction

  task automatic wait_done(output bit done);
    done = 1'b0;
    for (int clock = 0; clock < SET_CLOCKS; clock++) begin
      @(posedge clk);
      if (set_done) begin
        done = 1'b1;
        return;
      end
    end
  endtask

  task automatic read_slot(int slot, output slot_t value);
    @(negedge clk);
    setq_rd_en   = 1'b1;
    setq_rd_slot = TAP_INDEX_W'(slot);
    @(negedge clk);
    setq_rd_en = 1'b0;
    value = setq_rd_data;
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  function automatic contrib_t rated(int delay, int fraction, int re, int im, int beta,
                                     int alpha);
    contrib_t value = contribution(delay, fraction, re, im);
    value.beta  = BETA_W'(beta);
    value.alpha = ALPHA_W'(alpha);
    return value;
  endfunction

  initial begin
    bit done;
    slot_t slot;
    set_header_t header;

    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // A set of three contributions, one delay hit again a clock later
    compute = command(5);
    @(negedge clk);
    compute = '0;
    contrib[0] = contribution(40, 0, 1000, -2000);
    contrib[1] = contribution(7, 16384, -3000, 500);
    @(negedge clk);
    contrib[0] = contribution(40, 32768, 200, 300);
    contrib[1] = '0;
    check(busy, "busy while collecting");
    @(negedge clk);
    contrib = '0;
    set_end = 1'b1;
    @(negedge clk);
    set_end = 1'b0;
    wait_done(done);
    check(done, "set written");
    header = set_header;
    check(header.info.pulse == PULSE_W'(5), $sformatf(
          "header carries the command's pulse, seen %0d", header.info.pulse));
    check(header.contributions == 12'd3, $sformatf(
          "three contributions counted, seen %0d", header.contributions));
    check(header.dropped == 12'd0, "nothing dropped");
    repeat (3) @(posedge clk);
    check(!busy, "idle after the set");
    check(setq_count == 4'd1, $sformatf("one set queued, seen %0d", setq_count));

    // Slots in order of first arrival: delay 40, then delay 7
    read_slot(0, slot);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      automatic
      longint
      w0_re = coefficient(
          weight_product(1000 + channel, 65536) + weight_product(200 + channel, 32768)
      );
      automatic
      longint
      w1_re = coefficient(
          weight_product(1000 + channel, 0) + weight_product(200 + channel, 32768)
      );
      automatic
      longint
      w0_im = coefficient(
          weight_product(-2000 - channel, 65536) + weight_product(300 - channel, 32768)
      );
      check(slot.valid && slot.delay == TAP_DELAY_W'(40), "slot 0 holds delay 40");
      check(
          longint'(slot.w0[channel].re) == w0_re && longint'(slot.w1[channel].re) == w1_re
            && longint'(slot.w0[channel].im) == w0_im,
          $sformatf(
          "slot 0 channel %0d: expected W0 (%0d, %0d) W1 re %0d, seen (%0d, %0d) %0d",
          channel,
          w0_re,
          w0_im,
          w1_re,
          slot.w0[channel].re,
          slot.w0[channel].im,
          slot.w1[channel].re
          ));
    end
    read_slot(1, slot);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      automatic longint w0_re = coefficient(weight_product(-3000 + channel, 49152));
      automatic longint w1_im = coefficient(weight_product(500 - channel, 16384));
      check(slot.valid && slot.delay == TAP_DELAY_W'(7), "slot 1 holds delay 7");
      check(longint'(slot.w0[channel].re) == w0_re && longint'(slot.w1[channel].im) == w1_im,
            $sformatf(
            "slot 1 channel %0d: expected W0 re %0d W1 im %0d, seen %0d %0d",
            channel,
            w0_re,
            w1_im,
            slot.w0[channel].re,
            slot.w1[channel].im
            ));
    end
    for (int index = 2; index < SLOTS; index++) begin
      read_slot(index, slot);
      check(slot == '0, $sformatf("slot %0d untaken and zero", index));
    end

    // A second set, then a flush with both queued
    @(negedge clk);
    compute = command(6);
    @(negedge clk);
    compute = '0;
    set_end = 1'b1;
    @(negedge clk);
    set_end = 1'b0;
    wait_done(done);
    check(done, "empty set written");
    check(set_header.contributions == 12'd0, "empty set has no contributions");
    @(negedge clk);
    check(setq_count == 4'd2, $sformatf("two sets queued, seen %0d", setq_count));
    flush = 1'b1;
    setq_pop = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    setq_pop = 1'b0;
    check(setq_count == 4'd0 && !setq_valid, "flush empties the queue and wins over the pop");

    // Rate bins of 16 LSB: rates -3 and -14 share the bin at -16, rate 2 takes
    // its own slot on the same delay
    compute = command(7);
    bin_shift = BIN_SHIFT_W'(4);
    @(negedge clk);
    compute = '0;
    bin_shift = BIN_SHIFT_W'(9);
    contrib[0] = rated(300, 16384, 40000, -50000, -3, 1 << 27);
    contrib[1] = rated(300, 49152, -60000, 70000, -14, -(1 << 25));
    @(negedge clk);
    contrib[0] = rated(300, 0, 1000, 2000, 2, 77);
    contrib[1] = '0;
    @(negedge clk);
    contrib = '0;
    set_end = 1'b1;
    @(negedge clk);
    set_end = 1'b0;
    wait_done(done);
    check(done, "rated set written");
    check(set_header.coef_saturations == 12'd0, "rated set has no saturation");

    read_slot(0, slot);
    check(slot.valid && slot.delay == TAP_DELAY_W'(300) && slot.beta_ref == -BETA_W'(16), $sformatf(
          "slot 0 holds delay 300 at rate -16, seen %0d at %0d", slot.delay, slot.beta_ref));
    for (int channel = 0; channel < CHANNELS; channel++) begin
      automatic longint re_a = 40000 + channel;
      automatic longint re_b = -60000 + channel;
      automatic longint im_b = 70000 - channel;
      automatic longint c_re = rate_term(1 << 27, re_a) + rate_term(-(1 << 25), re_b);
      automatic longint b0_re = offset_term(13, weight_product(re_a, 49152))
                                + offset_term(2, weight_product(re_b, 16384));
      automatic longint b1_im = offset_term(13, weight_product(-50000 - channel, 16384))
                                + offset_term(2, weight_product(im_b, 49152));
      check(longint'(slot.c[channel].re) == c_re && longint'(slot.b0[channel].re) == b0_re
              && longint'(slot.b1[channel].im) == b1_im, $sformatf(
            "slot 0 channel %0d: expected C re %0d B0 re %0d B1 im %0d, seen %0d %0d %0d",
            channel, c_re, b0_re, b1_im, slot.c[channel].re, slot.b0[channel].re,
            slot.b1[channel].im));
    end

    read_slot(1, slot);
    check(slot.valid && slot.delay == TAP_DELAY_W'(300) && slot.beta_ref == BETA_W'(0),
          "slot 1 holds delay 300 at rate 0");
    for (int channel = 0; channel < CHANNELS; channel++) begin
      automatic longint b0_re = offset_term(2, weight_product(1000 + channel, 65536));
      check(longint'(slot.c[channel].im) == rate_term(77, 2000 - channel)
              && longint'(slot.b0[channel].re) == b0_re && slot.b1[channel] == '0,
            $sformatf("slot 1 channel %0d: C im %0d B0 re %0d, B1 zero at fraction 0",
                      channel, slot.c[channel].im, slot.b0[channel].re));
    end
    read_slot(2, slot);
    check(slot == '0, "slot 2 untaken and zero");

    // Without a crossing index the step fields hold CROSS_NONE, the first
    // member's rate and the count
    read_slot(0, slot);
    check(slot.crossing == CROSS_NONE && slot.alpha == ALPHA_W'(1 << 27)
            && slot.members == MEMBERS_W'(2), $sformatf(
          "slot 0: no crossing, first alpha, two members, seen %0d %0d %0d", slot.crossing,
          slot.alpha, slot.members));
    read_slot(1, slot);
    check(slot.crossing == CROSS_NONE && slot.alpha == ALPHA_W'(77)
            && slot.members == MEMBERS_W'(1), "slot 1: no crossing, one member");
    @(negedge clk);
    setq_pop = 1'b1;
    @(negedge clk);
    setq_pop = 1'b0;
    check(setq_count == 4'd0, "rated set popped");

    // Crossing slots on one delay: a member keyed at d + 1 (crossing 0, up),
    // one of crossing 2 moving down, and one of crossing 2 moving up, which
    // takes a third slot; then a hit on the first slot a clock later
    compute = command(8);
    @(negedge clk);
    compute = '0;
    contrib[0] = rated(500, -16384, 4000, -8000, 0, 1 << 24);
    contrib[0].crossing = '0;
    contrib[1] = rated(500, 16384, 1000, 1000, 0, -(1 << 20));
    contrib[1].crossing = CROSS_W'(2);
    @(negedge clk);
    contrib[0] = rated(500, 16384, 1000, 1000, 0, 1 << 20);
    contrib[0].crossing = CROSS_W'(2);
    contrib[1] = rated(500, -65536, -2000, 100, 0, 1 << 26);
    contrib[1].crossing = '0;
    @(negedge clk);
    contrib = '0;
    set_end = 1'b1;
    @(negedge clk);
    set_end = 1'b0;
    wait_done(done);
    check(done, "crossing set written");
    check(set_header.contributions == 12'd4 && set_header.dropped == 12'd0,
          "crossing set counts four contributions and no drop");

    read_slot(0, slot);
    check(slot.valid && slot.delay == TAP_DELAY_W'(500) && slot.crossing == '0
            && slot.alpha == ALPHA_W'(1 << 24) && slot.members == MEMBERS_W'(2),
          $sformatf("slot 0: crossing 0, first alpha, two members, seen %0d %0d %0d",
                    slot.crossing, slot.alpha, slot.members));
    for (int channel = 0; channel < CHANNELS; channel++) begin
      // Weights 1.25 and -0.25, then 2 and -1
      automatic longint w0_re = coefficient(
          weight_product(4000 + channel, 81920) + weight_product(-2000 + channel, 131072));
      automatic longint w1_re = coefficient(
          weight_product(4000 + channel, -16384) + weight_product(-2000 + channel, -65536));
      automatic longint w1_im = coefficient(
          weight_product(-8000 - channel, -16384) + weight_product(100 - channel, -65536));
      check(longint'(slot.w0[channel].re) == w0_re && longint'(slot.w1[channel].re) == w1_re
              && longint'(slot.w1[channel].im) == w1_im, $sformatf(
            "slot 0 channel %0d: expected W0 re %0d W1 (%0d, %0d), seen %0d (%0d, %0d)",
            channel, w0_re, w1_re, w1_im, slot.w0[channel].re, slot.w1[channel].re,
            slot.w1[channel].im));
    end
    read_slot(1, slot);
    check(slot.valid && slot.delay == TAP_DELAY_W'(500) && slot.crossing == CROSS_W'(2)
            && slot.alpha == -ALPHA_W'(1 << 20) && slot.members == MEMBERS_W'(1),
          "slot 1: crossing 2 down, one member");
    read_slot(2, slot);
    check(slot.valid && slot.delay == TAP_DELAY_W'(500) && slot.crossing == CROSS_W'(2)
            && slot.alpha == ALPHA_W'(1 << 20) && slot.members == MEMBERS_W'(1),
          "slot 2: crossing 2 up, one member");
    read_slot(3, slot);
    check(slot == '0, "slot 3 untaken and zero");

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
