// =============================================================================
// tb_timing.sv : prt_timing smoke test
// =============================================================================

module tb_timing
  import prt_pkg::*;
#(
    parameter int GLITCH_LEN = 4
);

  localparam int PRI = 4000;
  localparam int EARLY = 100;
  localparam int LATE = 10;
  localparam int CPI_LEN = 4;
  localparam int WIDTH = GLITCH_LEN + 2;
  localparam int GLITCH_WIDTH = 2;
  localparam int MISSING_LIMIT = 3;
  localparam int BUSY_CLOCKS = 100;

  // Reference to gate command, trigger decision and log entry
  localparam int GATE_AFTER = ALIGN_CLOCKS;
  localparam int DECIDE_AFTER = SYNC_STAGES + GLITCH_MAX_CLOCKS - 1;

  typedef enum int {
    EV_GATE,
    EV_COMPUTE,
    EV_LOG,
    EV_FLUSH,
    EV_SWAP,
    EV_STOP,
    EV_NOTICE
  } kind_e;

  typedef struct {
    kind_e kind;
    int    clock;
    int    pulse;
    int    cpi;
    int    flags;
    int    code;
    int    info;
  } event_t;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic                 clk;
  logic                 rst_n;
  logic                 trigger;
  ctrl_t                ctrl;
  scene_t         [1:0] scene;
  logic                 scene_valid;
  logic                 scene_bank;
  logic                 scene_pending;
  logic                 scene_activated;
  logic                 scene_swap;
  logic                 idle;
  logic                 coarse_idle;
  logic                 window_clear;
  logic                 shadow_valid;
  logic                 scene_busy;
  marker_t              release_marker;
  logic                 rotator_busy;
  pulse_cmd_t           gate_cmd;
  logic                 gate_stop;
  pulse_cmd_t           compute_cmd;
  logic                 flush;
  notice_t              notice;
  log_evt_t             log_entry;
  timing_report_t       report;
  count_evt_t           count;

  prt_timing u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_trigger        (trigger),
      .i_ctrl           (ctrl),
      .i_scene          (scene),
      .i_scene_valid    (scene_valid),
      .i_scene_bank     (scene_bank),
      .i_scene_pending  (scene_pending),
      .i_scene_activated(scene_activated),
      .o_scene_swap     (scene_swap),
      .o_idle           (idle),
      .i_coarse_idle    (coarse_idle),
      .i_window_clear   (window_clear),
      .i_shadow_valid   (shadow_valid),
      .i_scene_busy     (scene_busy),
      .i_release        (release_marker),
      .i_rotator_busy   (rotator_busy),
      .o_gate_cmd       (gate_cmd),
      .o_gate_stop      (gate_stop),
      .o_compute_cmd    (compute_cmd),
      .o_flush          (flush),
      .o_notice         (notice),
      .o_log            (log_entry),
      .o_report         (report),
      .o_count          (count)
  );

  // ===========================================================================
  // Clock, cycle count and scene path model
  // ===========================================================================

  int clock;
  int busy_left;
  int hold_from;
  int hold_to;
  int passed;
  int failed;
  int counts[COUNTERS];
  int reports;
  int flush_busy;
  event_t seen[$];
  event_t expected[$];
  int notice_refs[$];
  bit watch_notices;
  bit toggle_on;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) begin
    clock <= clock + 1;
  end

  // Inputs change on the falling edge, so a value set there is "in clock n"
  always @(negedge clk) begin
    if (compute_cmd.valid) begin
      busy_left = BUSY_CLOCKS;
    end else if (busy_left > 0) begin
      busy_left--;
    end
    scene_busy <= ((busy_left > 0) && !compute_cmd.valid) ||
                  ((clock >= hold_from) && (clock < hold_to));
    if (flush) begin
      shadow_valid <= 1'b0;
    end
    if (scene_swap) begin
      scene_bank <= !scene_bank;
      scene_pending <= 1'b0;
    end
  end

  // ===========================================================================
  // Monitor
  // ===========================================================================

  function automatic int flags_of(pulse_info_t info);
    return int'({info.bank, info.cpi_first, info.scene_first});
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      notice_refs.delete();
    end else begin
      // Every gate command has its notice, and the notice's age gives its reference
      if (notice.valid) begin
        notice_refs.push_back(clock - int'(notice.age));
      end
      if (gate_cmd.valid) begin
        check(notice_refs.size() > 0 && notice_refs[0] == clock - GATE_AFTER, $sformatf(
              "gate command at %0d without its notice", clock));
        if (notice_refs.size() > 0) begin
          void'(notice_refs.pop_front());
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (gate_cmd.valid) begin
        seen.push_back('{EV_GATE, clock, int'(gate_cmd.info.pulse), int'(gate_cmd.info.cpi),
                       flags_of(gate_cmd.info), 0, int'(gate_cmd.info.offset)});
      end
      if (notice.valid && watch_notices) begin
        seen.push_back('{EV_NOTICE, clock, int'(notice.info.pulse), int'(notice.info.cpi),
                       flags_of(notice.info), int'(notice.age), int'(notice.info.offset)});
      end
      if (gate_stop) begin
        seen.push_back('{EV_STOP, clock, 0, 0, 0, 0, 0});
      end
      if (compute_cmd.valid) begin
        seen.push_back('{EV_COMPUTE, clock, int'(compute_cmd.info.pulse),
                       int'(compute_cmd.info.cpi), flags_of(compute_cmd.info), 0,
                       int'(compute_cmd.info.offset)});
      end
      if (log_entry.valid) begin
        seen.push_back('{EV_LOG, clock, int'(log_entry.pulse), 0, 0, int'(log_entry.code),
                       int'(log_entry.info)});
      end
      if (flush) begin
        seen.push_back('{EV_FLUSH, clock, 0, 0, 0, 0, 0});
      end
      if (scene_swap) begin
        seen.push_back('{EV_SWAP, clock, 0, 0, 0, 0, 0});
      end
      for (int i = 0; i < COUNTERS; i++) begin
        counts[i] += int'(count[i]);
      end
      reports += int'(report.valid);
      flush_busy += int'(flush && scene_busy);
    end
  end

  // A trigger of WIDTH clocks and a one-clock glitch in every 97 clocks
  always @(negedge clk) begin
    if (toggle_on) begin
      trigger <= ((clock % 97) < WIDTH) || ((clock % 97) == 50);
    end
  end

  // ===========================================================================
  // Expectations, from the Timing unit specification
  // ===========================================================================

  function automatic void expect_event(kind_e kind, int at, int pulse, int cpi, int flags, int code,
                                       int info);
    expected.push_back('{kind, at, pulse, cpi, flags, code, info});
  endfunction

  function automatic void expect_gate(int reference, int pulse, int cpi, int flags);
    expect_event(EV_GATE, reference + GATE_AFTER, pulse, cpi, flags, 0, 0);
  endfunction

  function automatic void expect_compute(int at, int pulse, int cpi, int flags, int offset = 0);
    expect_event(EV_COMPUTE, at, pulse, cpi, flags, 0, offset);
  endfunction

  function automatic void expect_log(int at, log_code_e code, int pulse, int info);
    expect_event(EV_LOG, at, pulse, 0, 0, int'(code), info);
  endfunction

  // A continuous-wave update: its gate command and notice carry the offset
  function automatic void expect_update(int reference, int age, int pulse, int cpi, int flags,
                                        int offset);
    expect_event(EV_GATE, reference + GATE_AFTER, pulse, cpi, flags, 0, offset);
    expect_event(EV_NOTICE, reference + age, pulse, cpi, flags, age, offset);
  endfunction

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL: %s", what);
    end
  endfunction

  // ===========================================================================
  // Compare
  // ===========================================================================

  task automatic compare_events();
    check(seen.size() == expected.size(), $sformatf(
          "%0d events seen, %0d expected", seen.size(), expected.size()));
    foreach (expected[i]) begin
      bit found;
      found = 0;
      foreach (seen[j]) begin
        if (seen[j] == expected[i]) found = 1;
      end
      check(found, $sformatf(
            "expected kind %0d at %0d pulse %0d cpi %0d flags %0d code %0d info %0d",
            expected[i].kind,
            expected[i].clock,
            expected[i].pulse,
            expected[i].cpi,
            expected[i].flags,
            expected[i].code,
            expected[i].info
            ));
    end
    foreach (seen[j]) begin
      bit found;
      found = 0;
      foreach (expected[i]) begin
        if (seen[j] == expected[i]) found = 1;
      end
      check(found, $sformatf(
            "unexpected kind %0d at %0d pulse %0d cpi %0d flags %0d code %0d info %0d",
            seen[j].kind,
            seen[j].clock,
            seen[j].pulse,
            seen[j].cpi,
            seen[j].flags,
            seen[j].code,
            seen[j].info
            ));
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic wait_clock(int n);
    while (clock < n) @(negedge clk);
  endtask

  task automatic pulse_trigger(int at, int width);
    wait_clock(at);
    trigger = 1'b1;
    wait_clock(at + width);
    trigger = 1'b0;
  endtask

  function automatic scene_t make_scene(int cpi_len);
    scene_t s;
    s = '0;
    s.pri = PRI_W'(PRI);
    s.early = 9'(EARLY);
    s.late = 5'(LATE);
    s.cpi_len = CPI_LEN_W'(cpi_len);
    s.gate_width = 16'd100;
    return s;
  endfunction

  localparam int CW_GATE_DELAY = 50;
  // Unused in CW, and far longer than the drain, so a wait that counts it
  // moves the flush
  localparam int CW_ARM_WINDOW = 40000;

  function automatic scene_t make_cw_scene(bit internal);
    scene_t s;
    s = make_scene(CPI_LEN);
    s.gate_delay = GATE_W'(CW_GATE_DELAY);
    s.arm_window = GATE_W'(CW_ARM_WINDOW);
    s.cw_mode = 1'b1;
    s.update_internal = internal;
    return s;
  endfunction

  localparam int TRIGGER_AGE = DECIDE_AFTER + 1;
  localparam int INTERNAL_AGE = -NOTICE_LEAD_CLOCKS;
  localparam int FLYWHEEL_AGE = LATE + TRIGGER_AGE;

  // Clocks that a drain lasts beyond its first, at the least
  localparam int DRAIN_MIN = 2;

  // Clocks from a release to its flush and from a CW stop to its flush, D 0.
  // The flush comes in the clock after the window's last output group in W,
  // which is WINDOW_CLOCKS clocks after the last group entered the tap bank.
  localparam int RELEASE_FLUSH = 3 + LAT_TAPS + LAT_AGC + WINDOW_CLOCKS - 3;
  localparam int CW_STOP_FLUSH = 2 + CW_GATE_DELAY + LAT_INGRESS + LAT_COARSE + LAT_TAPS + LAT_AGC
                               + WINDOW_CLOCKS - ALIGN_CLOCKS - 2;

  localparam int F_FIRST = 2;
  localparam int F_SCENE = 1;
  localparam int F_BANK1 = 4;

  int reference;
  int decide;
  int disable_at;
  int flush_at;
  int enable_at;
  int lost_at;
  int stop_at;
  int ready_at;

  initial begin
    rst_n = 1'b0;
    trigger = 1'b0;
    ctrl = '0;
    ctrl.glitch_len = 4'(GLITCH_LEN);
    ctrl.missing_limit = 4'(MISSING_LIMIT);
    scene[0] = make_scene(CPI_LEN);
    scene[1] = make_scene(CPI_LEN);
    scene_valid = 1'b1;
    scene_bank = 1'b0;
    scene_pending = 1'b0;
    scene_activated = 1'b0;
    coarse_idle = 1'b1;
    window_clear = 1'b1;
    release_marker = '0;
    rotator_busy = 1'b0;
    shadow_valid = 1'b0;
    scene_busy = 1'b0;
    busy_left = 0;
    hold_from = 0;
    hold_to = 0;
    clock = 0;
    watch_notices = 1'b0;
    toggle_on = 1'b0;

    wait_clock(10);
    check(idle, "idle in reset");
    rst_n = 1'b1;
    wait_clock(11);
    check(idle, "idle in the first clock after reset");
    wait_clock(12);
    check(idle, "idle after reset");

    // Enable primes pulse 0 of CPI 0
    wait_clock(20);
    ctrl.enable = 1'b1;
    scene_activated = 1'b1;
    expect_compute(21, 0, 0, F_FIRST | F_SCENE);
    wait_clock(21);
    scene_activated = 1'b0;
    wait_clock(30);
    check(!idle, "not idle once primed");

    // Trigger and glitch before the shadow set is ready: ignored, not logged
    pulse_trigger(300, WIDTH);
    pulse_trigger(350, GLITCH_WIDTH);
    wait_clock(400);
    shadow_valid = 1'b1;

    // First pulse, then jittered triggers inside the window
    reference = 1000;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 0, 0, F_FIRST | F_SCENE);
    expect_compute(reference + DECIDE_AFTER + 1, 1, 0, 0);

    reference += PRI + 1;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 1, 0, 0);
    expect_compute(reference + DECIDE_AFTER + 1, 2, 0, 0);

    // The scene path is still busy at this strobe, so the command waits
    reference += PRI - 1;
    hold_from = reference;
    hold_to   = reference + DECIDE_AFTER + 20;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 2, 0, 0);
    expect_compute(hold_to + 1, 3, 0, 0);

    // Pending scene swaps with the CPI-first compute command of pulse 4
    wait_clock(12000);
    scene_pending = 1'b1;
    reference += PRI;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 3, 0, 0);
    expect_compute(reference + DECIDE_AFTER + 1, 4, 1, F_BANK1 | F_FIRST | F_SCENE);
    expect_event(EV_SWAP, reference + DECIDE_AFTER + 1, 0, 0, 0, 0, 0);

    // A glitch of two clocks
    if (GLITCH_LEN > GLITCH_WIDTH) begin
      pulse_trigger(15000, GLITCH_WIDTH);
      expect_log(15000 + GLITCH_WIDTH + SYNC_STAGES + 1, LOG_GLITCH, 4, GLITCH_WIDTH);
    end

    // An early trigger, 50 clocks before the window
    pulse_trigger(reference + PRI - EARLY - 50, WIDTH);
    expect_log(reference + PRI - EARLY - 50 + DECIDE_AFTER + 1, LOG_EARLY, 4, 50);

    reference += PRI;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 4, 1, F_BANK1 | F_FIRST | F_SCENE);
    expect_compute(reference + DECIDE_AFTER + 1, 5, 1, F_BANK1);

    // Missing trigger, then a late one 5 clocks after the window
    reference += PRI;
    decide = reference + LATE + DECIDE_AFTER;
    expect_log(decide + 1, LOG_MISSING, 5, 0);
    expect_compute(decide + 1, 6, 1, F_BANK1);
    expect_gate(reference, 5, 1, F_BANK1);
    pulse_trigger(reference + LATE + 5, WIDTH);
    expect_log(reference + LATE + 5 + DECIDE_AFTER + 1, LOG_LATE, 5, 5);

    reference += PRI + 3;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 6, 1, F_BANK1);
    expect_compute(reference + DECIDE_AFTER + 1, 7, 1, F_BANK1);

    // Triggers stop: two flywheel pulses, then loss of lock
    reference += PRI;
    decide = reference + LATE + DECIDE_AFTER;
    expect_log(decide + 1, LOG_MISSING, 7, 0);
    expect_compute(decide + 1, 8, 2, F_BANK1 | F_FIRST);
    expect_gate(reference, 7, 1, F_BANK1);

    reference += PRI;
    decide = reference + LATE + DECIDE_AFTER;
    expect_log(decide + 1, LOG_MISSING, 8, 0);
    expect_compute(decide + 1, 9, 2, F_BANK1);
    expect_gate(reference, 8, 2, F_BANK1 | F_FIRST);

    reference += PRI;
    decide = reference + LATE + DECIDE_AFTER;
    expect_log(decide + 1, LOG_LOCK_LOST, 8, MISSING_LIMIT);
    expect_event(EV_FLUSH, decide + 2 + DRAIN_MIN, 0, 0, 0, 0, 0);
    expect_compute(decide + 3 + DRAIN_MIN, 9, 3, F_BANK1 | F_FIRST);

    // A trigger 4 clocks after the loss of lock is not taken
    pulse_trigger(decide + 4, WIDTH);
    wait_clock(decide + 300);
    shadow_valid = 1'b1;

    // Re-armed: the next trigger is a CPI-first pulse
    reference = 40000;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 9, 3, F_BANK1 | F_FIRST);
    expect_compute(reference + DECIDE_AFTER + 1, 10, 3, F_BANK1);

    // Disable with the gate command still scheduled: the gate is issued, and
    // the flush waits for the scene path, busy until 100 clocks after its command
    disable_at = reference + DECIDE_AFTER + 2;
    wait_clock(disable_at);
    ctrl.enable = 1'b0;
    flush_at = reference + DECIDE_AFTER + 1 + BUSY_CLOCKS + 1;
    expect_event(EV_FLUSH, flush_at, 0, 0, 0, 0, 0);
    wait_clock(flush_at);
    check(!idle, "not idle before the flush");
    wait_clock(flush_at + 1);
    check(!idle, "not idle in the clock after the flush");
    wait_clock(flush_at + 2);
    check(idle, "idle two clocks after the flush");

    // A window released into the tap bank holds the next drain for its own
    // length, and the rotator's busy flag holds it beyond that
    reference += PRI;
    wait_clock(reference);
    ctrl.enable = 1'b1;
    expect_compute(reference + 1, 10, 4, F_BANK1 | F_FIRST);
    wait_clock(reference + 2);
    ctrl.enable = 1'b0;
    wait_clock(reference + 10);
    release_marker.valid = 1'b1;
    release_marker.info.bank = 1'b1;
    wait_clock(reference + 11);
    release_marker = '0;
    flush_at = reference + 10 + 100 + RELEASE_FLUSH;
    expect_event(EV_FLUSH, flush_at, 0, 0, 0, 0, 0);
    wait_clock(flush_at - 1);
    check(!idle, "not idle before the flush of a released window");
    wait_clock(flush_at + 2);
    check(idle, "idle after the flush of a released window");
    wait_clock(flush_at + 100);
    ctrl.enable = 1'b1;
    expect_compute(flush_at + 101, 10, 4, F_BANK1 | F_FIRST);
    wait_clock(flush_at + 102);
    ctrl.enable  = 1'b0;
    rotator_busy = 1'b1;
    wait_clock(flush_at + 1000);
    rotator_busy = 1'b0;
    flush_at += 1000 + 2;
    expect_event(EV_FLUSH, flush_at, 0, 0, 0, 0, 0);
    wait_clock(flush_at + 2);
    check(idle, "idle after the rotator's last report");

    // Triggers while disabled are ignored
    pulse_trigger(reference + PRI, WIDTH);

    // Enable with the shadow flag left set. The trigger decided in the clock
    // after the priming command and the one while its set is computed are
    // both ignored, and the first pulse waits for the set.
    enable_at = reference + 2 * PRI;
    shadow_valid = 1'b1;
    pulse_trigger(enable_at + 1 - DECIDE_AFTER, WIDTH);
    wait_clock(enable_at);
    ctrl.enable = 1'b1;
    expect_compute(enable_at + 1, 10, 4, F_BANK1 | F_FIRST);
    pulse_trigger(enable_at + 50, WIDTH);

    reference = enable_at + BUSY_CLOCKS + 100;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 10, 4, F_BANK1 | F_FIRST);
    expect_compute(reference + DECIDE_AFTER + 1, 11, 4, F_BANK1);
    wait_clock(reference + 200);

    compare_events();

    check(counts[CNT_PULSES] == 11, $sformatf("pulses %0d", counts[CNT_PULSES]));
    check(counts[CNT_TRIGGERS] == 8, $sformatf("triggers %0d", counts[CNT_TRIGGERS]));
    check(counts[CNT_GLITCHES] == int'(GLITCH_LEN > GLITCH_WIDTH), $sformatf(
          "glitches %0d", counts[CNT_GLITCHES]));
    check(counts[CNT_EARLY] == 1, $sformatf("early %0d", counts[CNT_EARLY]));
    check(counts[CNT_MISSING] == 3, $sformatf("missing %0d", counts[CNT_MISSING]));
    check(counts[CNT_LATE] == 1, $sformatf("late %0d", counts[CNT_LATE]));
    check(counts[CNT_LOCK_LOST] == 1, $sformatf("lock lost %0d", counts[CNT_LOCK_LOST]));
    check(reports == 6 + int'(GLITCH_LEN > GLITCH_WIDTH), $sformatf("reports %0d", reports));

    check(flush_busy == 0, "no flush while the scene path is busy");

    // =========================================================================
    // Fault clocks and drains
    // =========================================================================

    seen.delete();
    expected.delete();
    counts  = '{default: 0};
    reports = 0;

    // Pulse 11 is missed. A trigger one clock after its window is LATE, and a
    // one-clock glitch detected with the MISSING decision waits behind both
    // trigger faults.
    decide  = reference + PRI + LATE + DECIDE_AFTER;
    expect_log(decide + 1, LOG_MISSING, 11, 0);
    expect_compute(decide + 1, 12, 4, F_BANK1);
    expect_gate(reference + PRI, 11, 4, F_BANK1);
    pulse_trigger(decide - 9, GLITCH_LEN);
    expect_log(decide + 2, LOG_LATE, 11, 1);
    pulse_trigger(decide - 4, 1);
    expect_log(decide + 3, LOG_GLITCH, 11, 1);

    // Pulse 12 missed, then loss of lock. The scene path is held busy over the
    // flush, so the re-prime waits, and enable falls in the clock in which
    // busy does.
    reference += 2 * PRI;
    decide = reference + LATE + DECIDE_AFTER;
    expect_log(decide + 1, LOG_MISSING, 12, 0);
    expect_compute(decide + 1, 13, 4, F_BANK1);
    expect_gate(reference, 12, 4, F_BANK1);

    lost_at = reference + PRI + LATE + DECIDE_AFTER;
    expect_log(lost_at + 1, LOG_LOCK_LOST, 12, MISSING_LIMIT);
    expect_event(EV_FLUSH, lost_at + 2 + DRAIN_MIN, 0, 0, 0, 0, 0);
    hold_from = lost_at + 2 + DRAIN_MIN;
    hold_to   = lost_at + 12 + DRAIN_MIN;
    wait_clock(hold_to);
    ctrl.enable = 1'b0;
    expect_event(EV_FLUSH, hold_to + 2 + DRAIN_MIN, 0, 0, 0, 0, 0);
    wait_clock(hold_to + 20);
    check(idle, "idle after a disable during the re-prime");

    // Disable in the clock of the priming command: the flush waits for its set
    enable_at = hold_to + 100;
    wait_clock(enable_at);
    ctrl.enable = 1'b1;
    expect_compute(enable_at + 1, 13, 5, F_BANK1 | F_FIRST);
    wait_clock(enable_at + 1);
    ctrl.enable = 1'b0;
    expect_event(EV_FLUSH, enable_at + 1 + BUSY_CLOCKS + 1, 0, 0, 0, 0, 0);

    // Scene A has a long gate delay, scene B none. The swap goes with the
    // strobe of pulse 13, the last of A, and the disable right after it.
    // The drain waits for the tag of pulse 13 with A's gate delay.
    wait_clock(enable_at + 300);
    scene[1].pri = PRI_W'(38400);
    scene[1].gate_delay = GATE_W'(30000);
    scene[1].gate_width = 16'd1000;
    scene[1].cpi_len = CPI_LEN_W'(1);
    enable_at += 400;
    wait_clock(enable_at);
    ctrl.enable = 1'b1;
    expect_compute(enable_at + 1, 13, 5, F_BANK1 | F_FIRST);
    wait_clock(enable_at + BUSY_CLOCKS + 10);
    shadow_valid = 1'b1;
    scene_pending = 1'b1;

    reference = enable_at + 1000;
    pulse_trigger(reference, WIDTH);
    expect_gate(reference, 13, 5, F_BANK1 | F_FIRST);
    expect_compute(reference + DECIDE_AFTER + 1, 14, 6, F_FIRST | F_SCENE);
    expect_event(EV_SWAP, reference + DECIDE_AFTER + 1, 0, 0, 0, 0, 0);
    wait_clock(reference + DECIDE_AFTER + 2);
    ctrl.enable = 1'b0;
    flush_at = reference + GATE_AFTER + 30000 + 1 + 8 + 1;
    expect_event(EV_FLUSH, flush_at, 0, 0, 0, 0, 0);
    wait_clock(flush_at + 100);

    compare_events();

    check(counts[CNT_PULSES] == 3, $sformatf("pulses %0d", counts[CNT_PULSES]));
    check(counts[CNT_TRIGGERS] == 1, $sformatf("triggers %0d", counts[CNT_TRIGGERS]));
    check(counts[CNT_GLITCHES] == 1, $sformatf("glitches %0d", counts[CNT_GLITCHES]));
    check(counts[CNT_MISSING] == 2, $sformatf("missing %0d", counts[CNT_MISSING]));
    check(counts[CNT_LATE] == 1, $sformatf("late %0d", counts[CNT_LATE]));
    check(counts[CNT_LOCK_LOST] == 1, $sformatf("lock lost %0d", counts[CNT_LOCK_LOST]));
    check(reports == 5, $sformatf("reports %0d", reports));
    check(flush_busy == 0, "no flush while the scene path is busy");

    // =========================================================================
    // Continuous wave, internal source
    // =========================================================================

    seen.delete();
    expected.delete();
    counts = '{default: 0};
    reports = 0;
    watch_notices = 1'b1;

    // Reset, then a CW scene with the internal source. The window never
    // reports clear, which a CW run does not wait for.
    wait_clock(flush_at + 200);
    rst_n = 1'b0;
    ctrl.enable = 1'b0;
    scene[0] = make_cw_scene(1'b1);
    scene[1] = make_cw_scene(1'b1);
    scene_bank = 1'b0;
    scene_pending = 1'b0;
    shadow_valid = 1'b0;
    window_clear = 1'b0;
    wait_clock(flush_at + 210);
    rst_n = 1'b1;

    // The trigger toggles with triggers and glitches all through the run
    toggle_on = 1'b1;
    enable_at = flush_at + 300;
    wait_clock(enable_at);
    ctrl.enable = 1'b1;
    scene_activated = 1'b1;
    expect_compute(enable_at + 1, 0, 0, F_FIRST | F_SCENE);
    wait_clock(enable_at + 1);
    scene_activated = 1'b0;

    // The first strobe is the first ready clock, NOTICE_LEAD_CLOCKS + 1 ahead
    // of the reference, and the references follow every PRI clocks
    ready_at = enable_at + 300;
    wait_clock(ready_at);
    shadow_valid = 1'b1;
    reference = ready_at + NOTICE_LEAD_CLOCKS + 1;
    for (int k = 0; k < 6; k++) begin
      expect_update(reference + k * PRI, INTERNAL_AGE, k, k / CPI_LEN,
                    (k == 0) ? (F_FIRST | F_SCENE) : ((k % CPI_LEN == 0) ? F_FIRST : 0), 0);
      expect_compute(reference + k * PRI + INTERNAL_AGE, k + 1, (k + 1) / CPI_LEN,
                     ((k + 1) % CPI_LEN == 0) ? F_FIRST : 0);
    end

    // Disable in the middle of update 5: the gate stops at the reference that
    // update 6 would have had
    reference += 5 * PRI;
    disable_at = reference + 1000;
    wait_clock(disable_at);
    ctrl.enable = 1'b0;
    window_clear = 1'b1;
    stop_at = reference + PRI + GATE_AFTER;
    expect_event(EV_STOP, stop_at, 0, 0, 0, 0, 0);
    flush_at = stop_at + CW_STOP_FLUSH;
    expect_event(EV_FLUSH, flush_at, 0, 0, 0, 0, 0);
    wait_clock(flush_at + 1);
    check(!idle, "not idle before the flush of the CW run");
    wait_clock(flush_at + 2);
    check(idle, "idle after the CW drain");
    toggle_on = 1'b0;
    trigger   = 1'b0;

    compare_events();

    check(counts[CNT_PULSES] == 6, $sformatf("internal pulses %0d", counts[CNT_PULSES]));
    check(counts[CNT_TRIGGERS] == 0, $sformatf("internal triggers %0d", counts[CNT_TRIGGERS]));
    check(counts[CNT_GLITCHES] == 0, $sformatf("internal glitches %0d", counts[CNT_GLITCHES]));
    check(counts[CNT_EARLY] == 0, $sformatf("internal early %0d", counts[CNT_EARLY]));
    check(counts[CNT_MISSING] == 0, $sformatf("internal missing %0d", counts[CNT_MISSING]));
    check(counts[CNT_LATE] == 0, $sformatf("internal late %0d", counts[CNT_LATE]));
    check(reports == 0, $sformatf("internal reports %0d", reports));

    // =========================================================================
    // Continuous wave, trigger source
    // =========================================================================

    seen.delete();
    expected.delete();
    counts = '{default: 0};
    reports = 0;

    scene[0] = make_cw_scene(1'b0);
    scene[1] = make_cw_scene(1'b0);
    window_clear = 1'b0;
    enable_at = flush_at + 500;
    wait_clock(enable_at);
    ctrl.enable = 1'b1;
    expect_compute(enable_at + 1, 6, 2, F_FIRST);
    wait_clock(enable_at + 200);
    shadow_valid = 1'b1;

    // The first trigger after enable carries no offset
    reference = enable_at + 1000;
    pulse_trigger(reference, WIDTH);
    expect_update(reference, TRIGGER_AGE, 6, 2, F_FIRST, 0);
    expect_compute(reference + TRIGGER_AGE, 7, 2, 0);

    // Accepted 30 clocks early
    reference += PRI - 30;
    pulse_trigger(reference, WIDTH);
    expect_update(reference, TRIGGER_AGE, 7, 2, 0, -30);
    expect_compute(reference + TRIGGER_AGE, 8, 2, 0, -30);

    // A glitch, then a trigger accepted at the late edge of the window
    if (GLITCH_LEN > GLITCH_WIDTH) begin
      pulse_trigger(reference + 1000, GLITCH_WIDTH);
      expect_log(reference + 1000 + GLITCH_WIDTH + SYNC_STAGES + 1, LOG_GLITCH, 8, GLITCH_WIDTH);
    end
    reference += PRI + LATE;
    pulse_trigger(reference, WIDTH);
    expect_update(reference, TRIGGER_AGE, 8, 2, 0, LATE);
    expect_compute(reference + TRIGGER_AGE, 9, 2, 0, LATE);

    // An early trigger outside the window, then one at the early edge
    pulse_trigger(reference + PRI - EARLY - 50, WIDTH);
    expect_log(reference + PRI - EARLY - 50 + TRIGGER_AGE, LOG_EARLY, 9, 50);
    reference += PRI - EARLY;
    pulse_trigger(reference, WIDTH);
    expect_update(reference, TRIGGER_AGE, 9, 2, 0, -EARLY);
    expect_compute(reference + TRIGGER_AGE, 10, 3, F_FIRST, -EARLY);

    // Missing trigger: the flywheel update has no offset
    reference += PRI;
    expect_update(reference, FLYWHEEL_AGE, 10, 3, F_FIRST, 0);
    expect_log(reference + FLYWHEEL_AGE, LOG_MISSING, 10, 0);
    expect_compute(reference + FLYWHEEL_AGE, 11, 3, 0);

    // The next trigger is measured from the flywheel's reference
    reference += PRI - 5;
    pulse_trigger(reference, WIDTH);
    expect_update(reference, TRIGGER_AGE, 11, 3, 0, -5);
    expect_compute(reference + TRIGGER_AGE, 12, 3, 0, -5);

    // Triggers stop: two flywheel updates, then loss of lock, which stops the
    // gate in the clock of its decision
    reference += PRI;
    expect_update(reference, FLYWHEEL_AGE, 12, 3, 0, 0);
    expect_log(reference + FLYWHEEL_AGE, LOG_MISSING, 12, 0);
    expect_compute(reference + FLYWHEEL_AGE, 13, 3, 0);
    reference += PRI;
    expect_update(reference, FLYWHEEL_AGE, 13, 3, 0, 0);
    expect_log(reference + FLYWHEEL_AGE, LOG_MISSING, 13, 0);
    expect_compute(reference + FLYWHEEL_AGE, 14, 4, F_FIRST);
    reference += PRI;
    lost_at = reference + LATE + DECIDE_AFTER;
    expect_log(lost_at + 1, LOG_LOCK_LOST, 13, MISSING_LIMIT);
    stop_at = lost_at + GATE_AFTER;
    expect_event(EV_STOP, stop_at, 0, 0, 0, 0, 0);
    wait_clock(lost_at);
    window_clear = 1'b1;
    flush_at = stop_at + CW_STOP_FLUSH;
    expect_event(EV_FLUSH, flush_at, 0, 0, 0, 0, 0);
    expect_compute(flush_at + 1, 14, 4, F_FIRST);
    wait_clock(flush_at + 300);
    window_clear = 1'b0;
    shadow_valid = 1'b1;

    // Re-armed, then a reset in the middle of the run: no stop and no flush
    reference = flush_at + 1000;
    pulse_trigger(reference, WIDTH);
    expect_update(reference, TRIGGER_AGE, 14, 4, F_FIRST, 0);
    expect_compute(reference + TRIGGER_AGE, 15, 4, 0);
    wait_clock(reference + 2000);
    rst_n = 1'b0;
    ctrl.enable = 1'b0;
    wait_clock(reference + 2010);
    rst_n = 1'b1;
    wait_clock(reference + 2012);
    check(idle, "idle after a reset in the CW run");
    wait_clock(reference + 2 * PRI);

    compare_events();

    check(counts[CNT_PULSES] == 9, $sformatf("cw pulses %0d", counts[CNT_PULSES]));
    check(counts[CNT_TRIGGERS] == 6, $sformatf("cw triggers %0d", counts[CNT_TRIGGERS]));
    check(counts[CNT_GLITCHES] == int'(GLITCH_LEN > GLITCH_WIDTH), $sformatf(
          "cw glitches %0d", counts[CNT_GLITCHES]));
    check(counts[CNT_EARLY] == 1, $sformatf("cw early %0d", counts[CNT_EARLY]));
    check(counts[CNT_MISSING] == 3, $sformatf("cw missing %0d", counts[CNT_MISSING]));
    check(counts[CNT_LOCK_LOST] == 1, $sformatf("cw lock lost %0d", counts[CNT_LOCK_LOST]));
    check(reports == 5 + int'(GLITCH_LEN > GLITCH_WIDTH), $sformatf("cw reports %0d", reports));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
