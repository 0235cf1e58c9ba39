// =============================================================================
// tb_taps.cpp : tap bank unit testbench
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vprt_taps.h"
#include "verilated.h"

#ifndef TAPS_BUILD_M
#define TAPS_BUILD_M 0
#endif

// Window copies built in the unit; sets occupy only the slots of built taps
#ifndef TAPS_COPIES
#define TAPS_COPIES 4
#endif

// =============================================================================
// Constants of the Tap Bank specification
// =============================================================================

static const bool BUILD_M = TAPS_BUILD_M != 0;
static const int TAPS = 32;
static const int BUILT_TAPS = 8 * TAPS_COPIES;
static const int LANES = 4;
static const int LAT_TAPS = 26;
static const int ZERO_BEFORE_MARKER = 14;
static const int SPC = BUILD_M ? 1 : 4;
static const int DELAY_MAX = BUILD_M ? 2046 : 8190;
static const int M_DELAY_LOADED_MAX = 2047;
static const int CLEAR_GROUPS = 2080;
static const int RESET_CLOCKS = 16;
static const int TREE_W = 41;

static const int LOG_SET_LATE = 9;
static const int LOG_SET_STALE = 10;
static const int CNT_SET_LATE = 10;
static const int CNT_SET_STALE = 11;

// Slack for events whose clock the specification leaves open
static const int LOAD_START_SLACK = 48;
static const int SHADOW_EMPTY_AFTER = 18;

// =============================================================================
// Port layout of the packed structs
// =============================================================================

static const int INFO_BITS = 45;
static const int INFO_PULSE = 3;
static const int MARKER_PRESENT = 45;
static const int MARKER_VALID = 46;
static const int HDR_INFO = 68;
static const int SLOT_W1 = 144;
static const int SLOT_MOMENTS = 288;
static const int SLOT_CROSSING = 1126;
static const int SLOT_DELAY = 1130;
static const int SLOT_VALID = 1143;
static const uint32_t CROSS_NONE = 0xF;
static const int TREE_LANE_BITS = 2 * TREE_W;
static const int LOG_PULSE = 32;
static const int LOG_CODE = 48;
static const int LOG_VALID = 53;

template <typename W>
static void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      wide[pos / 32] |= mask;
    } else {
      wide[pos / 32] &= ~mask;
    }
  }
}

template <typename W>
static uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    value |= uint64_t((wide[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

static uint64_t get_bits64(uint64_t word, int lsb, int width) {
  return (word >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}

static int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  value &= (1ull << width) - 1;
  return int64_t((value ^ sign) - sign);
}

// =============================================================================
// Sets, samples and the output equation
// =============================================================================

struct Coef {
  int32_t re = 0;
  int32_t im = 0;
};

struct Slot {
  bool valid = false;
  int delay = 0;
  std::array<Coef, 4> w0{};
  std::array<Coef, 4> w1{};
};

struct Set {
  uint32_t pulse = 0;
  uint64_t header_rest = 0;  // other header bits, random
  std::array<Slot, TAPS> slot{};
};

struct Sample {
  int32_t re = 0;
  int32_t im = 0;
};

using Group = std::array<Sample, LANES>;

static bool older(uint32_t a, uint32_t b) { return ((a - b) & 0xFFFF) >= 0x8000; }

struct Marker {
  int64_t group = 0;
  uint32_t pulse = 0;
  uint64_t info = 0;
  bool found = false;
  Set set;  // active set from this marker
};

struct LogEvent {
  int64_t clock = 0;
  int code = 0;
  uint32_t pulse = 0;
  uint32_t info = 0;
};

// =============================================================================
// Bench
// =============================================================================

// TAPS_TRACE prints markers, pops and log entries
static const bool g_trace = std::getenv("TAPS_TRACE") != nullptr;

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vprt_taps> dut;
  std::mt19937_64 rng;

  // Epoch since the last reset: clock c is group c
  int64_t clock = 0;
  std::vector<Group> groups;
  std::vector<Marker> markers;
  std::vector<int64_t> nonzero_groups;

  // Set queue as the grouper would show it
  std::deque<Set> queue;
  Slot read_latch;
  int read_run = -1;  // next slot expected in a load, -1 none

  // Shadow as the specification defines it
  bool shadow_full = false;
  Set shadow;
  int64_t shadow_since = 0;
  int64_t last_consume = -1000;
  bool expected_known = false;
  uint32_t expected_pulse = 0;

  // Expected log events
  std::vector<LogEvent> expect_exact;
  std::vector<LogEvent> seen_log;
  std::vector<std::pair<int64_t, int>> shadow_valid_events;  // from clock, value (-1 open)
  int64_t stale_drop_from = -1;
  uint32_t stale_drop_pulse = 0;
  int64_t load_wait = 0;

  int errors = 0;
  int printed_base = 0;
  int64_t tree_checks = 0;

  explicit Bench(uint64_t seed) : rng(seed) {
    context = std::make_unique<VerilatedContext>();
    context->fatalOnError(false);
    const char* argv[] = {"tb", "+verilator+rand+reset+2"};
    context->commandArgs(2, argv);
    context->randSeed(int(seed & 0x7FFFFFFF));
    dut = std::make_unique<Vprt_taps>(context.get());
  }

  void error(const std::string& what) {
    if (errors - printed_base < 5) std::printf("    clock %lld: %s\n", (long long)clock, what.c_str());
    ++errors;
  }

  // Sample i of a channel as the pulse of marker m reads it
  Sample sample(const Marker& m, int64_t group, int lane) const {
    if (group < m.group || group < 0 || group >= int64_t(groups.size())) return Sample{};
    return groups[size_t(group)][size_t(lane)];
  }

  std::array<std::array<int64_t, 2>, LANES> model_output(int64_t n) const {
    std::array<std::array<int64_t, 2>, LANES> out{};
    if (n < 0) return out;
    const Marker* active = nullptr;
    for (const Marker& m : markers) {
      if (m.group - ZERO_BEFORE_MARKER <= n && n < m.group) return out;
      if (m.group <= n) active = &m;
    }
    if (!active) return out;
    for (const Slot& s : active->set.slot) {
      if (!s.valid) continue;
      if (BUILD_M && s.delay > M_DELAY_LOADED_MAX) continue;
      for (int k = 0; k < LANES; ++k) {
        Sample x0, x1;
        Coef w0, w1;
        if (BUILD_M) {
          x0 = sample(*active, n - s.delay, k);
          x1 = sample(*active, n - s.delay - 1, k);
          w0 = s.w0[k];
          w1 = s.w1[k];
        } else {
          int64_t i0 = 4 * n + k - s.delay;
          int64_t i1 = i0 - 1;
          auto floor_div = [](int64_t a) { return a >= 0 ? a / 4 : -((-a + 3) / 4); };
          auto mod4 = [](int64_t a) { return int(((a % 4) + 4) % 4); };
          x0 = sample(*active, floor_div(i0), mod4(i0));
          x1 = sample(*active, floor_div(i1), mod4(i1));
          w0 = s.w0[0];
          w1 = s.w1[0];
        }
        out[k][0] += int64_t(w0.re) * x0.re - int64_t(w0.im) * x0.im + int64_t(w1.re) * x1.re -
                     int64_t(w1.im) * x1.im;
        out[k][1] += int64_t(w0.re) * x0.im + int64_t(w0.im) * x0.re + int64_t(w1.re) * x1.im +
                     int64_t(w1.im) * x1.re;
      }
    }
    return out;
  }

  bool window_clear_model(int64_t upto) const {
    // Groups 0 .. upto have arrived
    if (nonzero_groups.empty()) return true;
    return nonzero_groups.back() < upto - CLEAR_GROUPS + 1;
  }

  void drive_slot(const Slot& s) {
    auto& w = dut->i_setq_rd_data;
    for (int ch = 0; ch < 4; ++ch) {
      put_bits(w, 36 * ch, 18, uint32_t(s.w0[ch].re) & 0x3FFFF);
      put_bits(w, 36 * ch + 18, 18, uint32_t(s.w0[ch].im) & 0x3FFFF);
      put_bits(w, SLOT_W1 + 36 * ch, 18, uint32_t(s.w1[ch].re) & 0x3FFFF);
      put_bits(w, SLOT_W1 + 36 * ch + 18, 18, uint32_t(s.w1[ch].im) & 0x3FFFF);
    }
    // Rates and moments are zero: the rotation must then return W0 and W1,
    // and no slot crosses an instant
    for (int bit = SLOT_MOMENTS; bit < SLOT_CROSSING; bit += 32) {
      put_bits(w, bit, std::min(32, SLOT_CROSSING - bit), 0);
    }
    put_bits(w, SLOT_CROSSING, 4, s.valid ? CROSS_NONE : 0);
    put_bits(w, SLOT_DELAY, 13, uint32_t(s.delay));
    put_bits(w, SLOT_VALID, 1, s.valid);
  }

  void drive_header(const Set& set) {
    auto& w = dut->i_setq_header;
    put_bits(w, 0, 64, set.header_rest);
    put_bits(w, 64, HDR_INFO - 64, 0);
    uint64_t info = (set.header_rest >> 7) & ((1ull << INFO_BITS) - 1);
    info &= ~(0xFFFFull << INFO_PULSE);
    info |= uint64_t(set.pulse & 0xFFFF) << INFO_PULSE;
    put_bits(w, HDR_INFO, INFO_BITS, info);
  }

  void reset(int clocks = RESET_CLOCKS) {
    dut->i_rst_n = 0;
    dut->i_marker = 0;
    dut->i_flush = 0;
    dut->i_setq_valid = 0;
    dut->i_notice = 0;
    dut->i_gate_stop = 0;
    dut->i_cw_mode = 0;
    dut->i_gate_delay = uint32_t(rng());
    dut->i_coarse_delay = uint32_t(rng()) & 0x3FFFFFFFu;
    dut->i_pri = uint32_t(rng());
    dut->i_early = uint32_t(rng()) & 0x3FFFFu;
    dut->i_update_internal = uint8_t(rng() & 3);
    for (int i = 0; i < clocks; ++i) {
      for (int w = 0; w < 4; ++w) dut->i_data[w] = uint32_t(rng());
      tick();
      if (i >= 1) {
        if (dut->o_setq_rd_en || dut->o_setq_pop) error("queue read or pop in reset");
        if (get_bits64(dut->o_marker, MARKER_VALID, 1)) error("marker valid in reset");
        if (get_bits64(dut->o_log, LOG_VALID, 1) || dut->o_count) error("log or count in reset");
        if (!dut->o_window_clear) error("o_window_clear low in reset");
        if (dut->o_shadow_valid) error("o_shadow_valid high in reset");
      }
    }
    dut->i_rst_n = 1;
    clock = 0;
    groups.clear();
    markers.clear();
    nonzero_groups.clear();
    queue.clear();
    read_run = -1;
    shadow_full = false;
    last_consume = -1000;
    expected_known = false;
    expect_exact.clear();
    seen_log.clear();
    shadow_valid_events.clear();
    stale_drop_from = -1;
    load_wait = 0;
  }

  void tick() {
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
    if (context->gotError()) {
      error("assertion or $error in the RTL");
      context->gotError(false);
    }
  }

  // One clock: the group, an optional marker and flush
  void step(const Group& g, bool marker, uint32_t pulse, bool flush = false) {
    bool rd_en = dut->o_setq_rd_en;
    int rd_slot = dut->o_setq_rd_slot;
    bool pop = dut->o_setq_pop;
    bool stale_pop = pop && !rd_en && read_run <= 0 && !queue.empty();
    // A stale head is logged in the clock after its pop (Tap Bank specification, section 5.5)
    if (stale_pop) expect_exact.push_back({clock + 1, LOG_SET_STALE, queue.front().pulse, queue.front().pulse});

    // Outputs of this clock
    check_outputs();

    // Queue side inputs of this clock
    dut->i_setq_valid = !queue.empty();
    if (!queue.empty()) drive_header(queue.front());
    drive_slot(read_latch);

    // Group and marker
    for (int k = 0; k < LANES; ++k) {
      uint32_t word = (uint32_t(uint16_t(g[k].im)) << 16) | uint16_t(g[k].re);
      dut->i_data[k] = word;
    }
    uint64_t info = rng() & ((1ull << INFO_BITS) - 1);
    info &= ~(0xFFFFull << INFO_PULSE);
    info |= uint64_t(pulse & 0xFFFF) << INFO_PULSE;
    dut->i_marker = marker ? ((1ull << MARKER_VALID) | info) : (rng() & ((1ull << INFO_BITS) - 1));
    dut->i_flush = flush;

    // Queue protocol
    if ((rd_en || pop) && queue.empty()) error("queue read or pop while the queue is empty");

    // Marker decision, before this clock's queue actions take effect
    groups.push_back(g);
    bool nonzero = false;
    for (const Sample& s : g) nonzero |= s.re != 0 || s.im != 0;
    if (nonzero) nonzero_groups.push_back(clock);
    if (marker) decide(pulse, info);
    if (flush) {
      shadow_full = false;
      expected_known = false;
      read_run = -1;
      shadow_valid_events.push_back({clock + 1, 0});
    }

    // Loads and stale pops seen at the queue
    if (rd_en && !queue.empty()) {
      if (rd_slot == 0) read_run = 0;
      if (read_run != rd_slot) error("load reads slot " + std::to_string(rd_slot) + " out of order");
      read_run = rd_slot + 1;
      read_latch = queue.front().slot[size_t(rd_slot)];
    }
    if (pop && !queue.empty()) {
      Set head = queue.front();
      if (g_trace) std::printf("      pop clock %lld pulse %u run %d\n", (long long)clock, head.pulse, read_run);
      queue.pop_front();
      if (read_run == TAPS && !rd_en) {
        load_done(head);
      } else if (stale_pop) {
        if (!(expected_known && older(head.pulse, expected_pulse))) {
          error("head of pulse " + std::to_string(head.pulse) + " popped unread but not stale");
        }
      } else {
        error("pop in the middle of a load, after slot " + std::to_string(read_run - 1));
      }
      read_run = -1;
    }

    // Stale shadow drop, logged one clock later
    if (stale_drop_from >= 0 && clock >= stale_drop_from && !marker) {
      expect_exact.push_back({clock + 1, LOG_SET_STALE, stale_drop_pulse, stale_drop_pulse});
      shadow_valid_events.push_back({clock, -1});
      shadow_valid_events.push_back({clock + 1, 0});
      stale_drop_from = -1;
    }

    // A load must start soon after the shadow can take a set
    bool idle = !shadow_full && !queue.empty() && read_run < 0 && clock > last_consume + LOAD_START_SLACK;
    load_wait = idle ? load_wait + 1 : 0;
    if (load_wait > LOAD_START_SLACK) {
      error("shadow load did not start");
      load_wait = -1000000;
    }

    tick();
    ++clock;
  }

  void load_done(const Set& set) {
    if (expected_known && older(set.pulse, expected_pulse)) {
      // Arrived after its marker's decision: full, then dropped
      stale_drop_from = clock + 1;
      stale_drop_pulse = set.pulse;
      shadow_valid_events.push_back({clock + 1, -1});
      return;
    }
    shadow_full = true;
    shadow = set;
    shadow_since = clock + 1;
    shadow_valid_events.push_back({clock + 1, 1});
  }

  void decide(uint32_t pulse, uint64_t info) {
    if (g_trace) std::printf("      marker clock %lld pulse %u shadow %d/%u\n", (long long)clock, pulse, shadow_full, shadow.pulse);
    Marker m;
    m.group = clock;
    m.pulse = pulse;
    m.info = info;
    if (!markers.empty() && clock - markers.back().group < 32) error("test bench: markers too close");
    if (shadow_full && shadow_since <= clock && shadow.pulse == pulse) {
      m.found = true;
      m.set = shadow;
      shadow_full = false;
      last_consume = clock;
      shadow_valid_events.push_back({clock + SHADOW_EMPTY_AFTER, 0});
    } else {
      m.found = false;
      expect_exact.push_back({clock + 1, LOG_SET_LATE, pulse, 0});
      // A stale pop in the marker's clock is logged after the SET_LATE entry
      for (auto& e : expect_exact) {
        if (e.code == LOG_SET_STALE && e.clock == clock + 1) e.clock = clock + 2;
      }
    }
    expected_known = true;
    expected_pulse = (pulse + 1) & 0xFFFF;
    if (shadow_full && older(shadow.pulse, expected_pulse)) {
      // Dropped in the next clock without a marker
      stale_drop_from = clock + 1;
      stale_drop_pulse = shadow.pulse;
      shadow_full = false;
      last_consume = clock;
    }
    markers.push_back(m);
  }

  void check_outputs() {
    // Tree, exactly, for group clock - 26
    auto expect = model_output(clock - LAT_TAPS);
    for (int k = 0; k < LANES; ++k) {
      int64_t re = sign_extend(get_bits(dut->o_tree, k * TREE_LANE_BITS, TREE_W), TREE_W);
      int64_t im = sign_extend(get_bits(dut->o_tree, k * TREE_LANE_BITS + TREE_W, TREE_W), TREE_W);
      if (re != expect[k][0] || im != expect[k][1]) {
        char text[200];
        std::snprintf(text, sizeof text, "o_tree group %lld lane %d expected (%lld,%lld) seen (%lld,%lld)",
                      (long long)(clock - LAT_TAPS), k, (long long)expect[k][0],
                      (long long)expect[k][1], (long long)re, (long long)im);
        error(text);
        break;
      }
    }
    ++tree_checks;

    // Marker
    const Marker* due = nullptr;
    for (const Marker& m : markers) {
      if (m.group + LAT_TAPS == clock) due = &m;
    }
    uint64_t mk = dut->o_marker;
    bool valid = get_bits64(mk, MARKER_VALID, 1);
    if (valid != (due != nullptr)) {
      error(std::string("o_marker.valid expected ") + (due ? "1" : "0"));
    } else if (due) {
      if (get_bits64(mk, 0, INFO_BITS) != due->info) error("o_marker.info differs from the input");
      if (get_bits64(mk, MARKER_PRESENT, 1) != uint64_t(due->found)) {
        error(std::string("o_marker.set_present expected ") + (due->found ? "1" : "0"));
      }
    }

    // Log and counter strobes
    uint64_t lg = dut->o_log;
    uint32_t count = dut->o_count;
    if (get_bits64(lg, LOG_VALID, 1)) {
      LogEvent e{clock, int(get_bits64(lg, LOG_CODE, 5)), uint32_t(get_bits64(lg, LOG_PULSE, 16)),
                 uint32_t(get_bits64(lg, 0, 32))};
      if (g_trace) std::printf("      log clock %lld code %d pulse %u\n", (long long)clock, e.code, e.pulse);
      uint32_t want = e.code == LOG_SET_LATE ? (1u << CNT_SET_LATE)
                      : e.code == LOG_SET_STALE ? (1u << CNT_SET_STALE) : 0u;
      if (count != want) error("o_count does not match the log entry");
      match_log(e);
    } else if (count) {
      error("o_count strobe without a log entry");
    }
    for (size_t i = 0; i < expect_exact.size();) {
      if (expect_exact[i].clock < clock) {
        char text[120];
        std::snprintf(text, sizeof text, "missing log code %d pulse %u at clock %lld", expect_exact[i].code,
                      expect_exact[i].pulse, (long long)expect_exact[i].clock);
        error(text);
        expect_exact.erase(expect_exact.begin() + long(i));
      } else {
        ++i;
      }
    }

    // Shadow valid
    int shadow_expect = 0;
    for (const auto& event : shadow_valid_events) {
      if (event.first <= clock) shadow_expect = event.second;
    }
    if (shadow_expect >= 0 && bool(dut->o_shadow_valid) != bool(shadow_expect)) {
      error("o_shadow_valid expected " + std::to_string(shadow_expect));
    }

    // Window clear: groups up to the previous clock
    bool clear = window_clear_model(clock - 1);
    if (bool(dut->o_window_clear) != clear) error(std::string("o_window_clear expected ") + (clear ? "1" : "0"));
  }

  void match_log(const LogEvent& e) {
    for (size_t i = 0; i < expect_exact.size(); ++i) {
      const LogEvent& x = expect_exact[i];
      if (x.clock == e.clock && x.code == e.code && x.pulse == e.pulse && x.info == e.info) {
        expect_exact.erase(expect_exact.begin() + long(i));
        return;
      }
    }
    char text[120];
    std::snprintf(text, sizeof text, "unexpected log code %d pulse %u info %u", e.code, e.pulse, e.info);
    error(text);
  }
};

// =============================================================================
// Stimulus
// =============================================================================

static Sample random_sample(std::mt19937_64& rng) {
  return {int32_t(int16_t(rng())), int32_t(int16_t(rng()))};
}

static Group random_group(std::mt19937_64& rng) {
  Group g;
  for (Sample& s : g) s = random_sample(rng);
  return g;
}

static Coef random_coef(std::mt19937_64& rng) {
  return {int32_t(sign_extend(rng(), 18)), int32_t(sign_extend(rng(), 18))};
}

static Set random_set(std::mt19937_64& rng, uint32_t pulse, const std::vector<int>& delays) {
  Set set;
  set.pulse = pulse;
  set.header_rest = rng();
  for (size_t t = 0; t < TAPS; ++t) {
    Slot& s = set.slot[t];
    if (t < delays.size() && t < size_t(BUILT_TAPS)) {
      s.valid = true;
      s.delay = delays[t];
      for (int ch = 0; ch < (BUILD_M ? 4 : 1); ++ch) {
        s.w0[size_t(ch)] = random_coef(rng);
        s.w1[size_t(ch)] = random_coef(rng);
      }
    } else {
      // Invalid slots carry junk that must not be used
      s.valid = false;
      s.delay = int(rng() % 8192);
      s.w0[0] = random_coef(rng);
      s.w1[0] = random_coef(rng);
    }
  }
  return set;
}

static std::vector<int> random_delays(std::mt19937_64& rng, int count, int max) {
  std::vector<int> d;
  for (int i = 0; i < count; ++i) d.push_back(int(rng() % uint64_t(max + 1)));
  return d;
}

// One pulse plan: a marker every pri clocks, input active for gate groups
struct PulsePlan {
  uint32_t pulse = 0;
  Set set;
  bool queue_set = true;   // put the set into the queue ahead of the marker
  int queue_lead = 200;    // clocks before the marker
  bool marker = true;
};

struct Run {
  int pri = 400;
  int gate = 120;
  int quiet = 16;          // zero groups before each marker
  int first_marker = 40;
  int tail = 0;            // clocks after the last marker, beyond the window
  bool full_scale = false;
};

static Group input_group(Bench& b, const Run& r, int64_t since_marker, int64_t to_next_marker) {
  Group zero{};
  if (to_next_marker <= r.quiet && to_next_marker > 0) return zero;
  if (since_marker < 0 || since_marker >= r.gate) return zero;
  if (r.full_scale) {
    Group g;
    for (Sample& s : g) s = {-32768, -32768};
    return g;
  }
  return random_group(b.rng);
}

// Plays pulses back to back; sets are pushed queue_lead clocks before their marker
static void play(Bench& b, const Run& r, std::vector<PulsePlan>& plans) {
  int64_t start = b.clock;
  std::vector<int64_t> marker_clock;
  for (size_t i = 0; i < plans.size(); ++i) marker_clock.push_back(start + r.first_marker + int64_t(i) * r.pri);
  int64_t end = marker_clock.back() + r.pri + r.tail + LAT_TAPS + 4;
  size_t next_push = 0;
  for (int64_t c = start; c < end; ++c) {
    while (next_push < plans.size() && c >= marker_clock[next_push] - plans[next_push].queue_lead) {
      if (plans[next_push].queue_set) b.queue.push_back(plans[next_push].set);
      ++next_push;
    }
    int64_t since = -1;
    int64_t to_next = 1 << 30;
    int idx = -1;
    for (size_t i = 0; i < plans.size(); ++i) {
      if (marker_clock[i] <= c) {
        since = c - marker_clock[i];
        idx = int(i);
      } else {
        to_next = std::min<int64_t>(to_next, marker_clock[i] - c);
      }
    }
    bool marker = idx >= 0 && since == 0 && plans[size_t(idx)].marker;
    b.step(input_group(b, r, since, to_next), marker, marker ? plans[size_t(idx)].pulse : 0);
  }
}

static void idle(Bench& b, int clocks) {
  for (int i = 0; i < clocks; ++i) b.step(Group{}, false, 0);
}

// =============================================================================
// Cases
// =============================================================================

struct CaseResult {
  std::string name;
  bool pass;
};

static std::vector<CaseResult> g_results;

static void report(Bench& b, const std::string& name, int before, const std::string& note = "") {
  bool pass = b.errors == before;
  std::printf("%s %-30s %s\n", pass ? "PASS" : "FAIL", name.c_str(), note.c_str());
  g_results.push_back({name, pass});
  b.printed_base = b.errors;
}

static uint32_t g_pulse = 100;

static void case_latency(Bench& b) {
  int before = b.errors;
  b.reset();
  Set set;
  set.pulse = g_pulse;
  set.slot[0].valid = true;
  set.slot[0].delay = 0;
  for (auto& c : set.slot[0].w0) c = {1 << 16, 0};
  b.queue.push_back(set);
  idle(b, 60);
  Group impulse{};
  impulse[0] = {1000, -7};
  b.step(impulse, true, g_pulse);
  ++g_pulse;
  // Output must appear exactly 26 clocks later, and nowhere else
  int64_t marker_clock = b.clock - 1;
  for (int i = 0; i < 40; ++i) {
    int64_t re = sign_extend(get_bits(b.dut->o_tree, 0, TREE_W), TREE_W);
    if (re != 0 && b.clock - marker_clock != LAT_TAPS) b.error("impulse response at the wrong clock");
    if (b.clock - marker_clock == LAT_TAPS && re != 1000ll << 16) b.error("impulse response missing");
    b.step(Group{}, false, 0);
  }
  report(b, "latency_lat_taps", before, "26 clocks");
}

static void case_delays(Bench& b, const std::vector<int>& delays, const std::string& name, int pulses = 2) {
  int before = b.errors;
  b.reset();
  Run r;
  int maxd = *std::max_element(delays.begin(), delays.end());
  r.pri = std::max(300, maxd / SPC + 200);
  r.gate = 160;
  std::vector<PulsePlan> plans;
  for (int p = 0; p < pulses; ++p) {
    PulsePlan plan;
    plan.pulse = g_pulse++;
    plan.set = random_set(b.rng, plan.pulse, delays);
    plan.queue_lead = r.pri - 60;
    plans.push_back(plan);
  }
  play(b, r, plans);
  report(b, name, before);
}

static void case_random_32(Bench& b, int pulses) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = BUILD_M ? 2100 : 2200;
  r.gate = 400;
  std::vector<PulsePlan> plans;
  for (int p = 0; p < pulses; ++p) {
    PulsePlan plan;
    plan.pulse = g_pulse++;
    plan.set = random_set(b.rng, plan.pulse, random_delays(b.rng, TAPS, DELAY_MAX));
    plan.queue_lead = 400 + int(b.rng() % 1000);
    plans.push_back(plan);
  }
  play(b, r, plans);
  report(b, "all_32_taps_random_switching", before, std::to_string(pulses) + " pulses");
}

static void case_large_to_zero(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = DELAY_MAX / SPC + 120;
  r.gate = 100;
  std::vector<PulsePlan> plans;
  for (int p = 0; p < 3; ++p) {
    PulsePlan plan;
    plan.pulse = g_pulse++;
    std::vector<int> delays = {p % 2 == 0 ? DELAY_MAX : 0, p % 2 == 0 ? DELAY_MAX - 5 : 1, 3, 2000 % DELAY_MAX};
    plan.set = random_set(b.rng, plan.pulse, delays);
    plan.queue_lead = 300;
    plans.push_back(plan);
  }
  play(b, r, plans);
  report(b, "large_delay_to_zero", before);
}

static void case_full_scale(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 300;
  r.gate = 100;
  r.full_scale = true;
  PulsePlan plan;
  plan.pulse = g_pulse++;
  plan.set.pulse = plan.pulse;
  for (size_t t = 0; t < TAPS; ++t) {
    Slot& s = plan.set.slot[t];
    s.valid = t < size_t(BUILT_TAPS);
    s.delay = 0;
    for (auto& c : s.w0) c = {-(1 << 17), -(1 << 17)};
    for (auto& c : s.w1) c = {-(1 << 17), -(1 << 17)};
  }
  PulsePlan second = plan;
  second.pulse = g_pulse++;
  second.set.pulse = second.pulse;
  for (Slot& s : second.set.slot) {
    for (auto& c : s.w0) c = {-(1 << 17), (1 << 17) - 1};
    for (auto& c : s.w1) c = {(1 << 17) - 1, -(1 << 17)};
  }
  std::vector<PulsePlan> plans = {plan, second};
  play(b, r, plans);
  report(b, "full_scale_32_in_phase", before);
}

static void case_reset_mid_pulse(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 2400;
  r.gate = 2000;
  std::vector<PulsePlan> plans;
  PulsePlan plan;
  plan.pulse = g_pulse++;
  plan.set = random_set(b.rng, plan.pulse, random_delays(b.rng, TAPS, DELAY_MAX));
  plans.push_back(plan);
  // Run into the middle of the pulse, then reset and start at once
  int64_t start = b.clock;
  b.queue.push_back(plan.set);
  idle(b, 40);
  b.step(random_group(b.rng), true, plan.pulse);
  while (b.clock - start < 1800) b.step(random_group(b.rng), false, 0);
  b.reset(RESET_CLOCKS);
  Set fresh = random_set(b.rng, g_pulse, {DELAY_MAX, DELAY_MAX - 1, 6000 % (DELAY_MAX + 1), 1500, 700, 33, 1, 0});
  b.queue.push_back(fresh);
  idle(b, 36);
  b.step(random_group(b.rng), true, g_pulse++);
  for (int i = 0; i < DELAY_MAX / SPC + 200; ++i) b.step(random_group(b.rng), false, 0);
  report(b, "reset_mid_pulse_window_zero", before);
}

static void case_set_late(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 300;
  r.gate = 100;
  std::vector<PulsePlan> plans;
  for (int p = 0; p < 5; ++p) {
    PulsePlan plan;
    plan.pulse = g_pulse++;
    plan.set = random_set(b.rng, plan.pulse, random_delays(b.rng, 6, 500));
    plan.queue_lead = 200;
    plans.push_back(plan);
  }
  // Pulse 1 has no set at all, pulse 3 gets its set only after its marker,
  // and pulse 4's load is still running at its marker
  plans[1].queue_set = false;
  plans[3].queue_lead = -20;
  plans[4].queue_lead = 20;
  play(b, r, plans);
  report(b, "set_late_empty_set", before);
}

static void case_shadow_kept(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 300;
  r.gate = 100;
  std::vector<PulsePlan> plans;
  for (int p = 0; p < 4; ++p) {
    PulsePlan plan;
    plan.pulse = g_pulse++;
    plan.set = random_set(b.rng, plan.pulse, random_delays(b.rng, 5, 400));
    plans.push_back(plan);
  }
  // The set of pulse 1 is missing, so the shadow holds pulse 2 at marker 1
  plans[1].queue_set = false;
  plans[2].queue_lead = 400;
  play(b, r, plans);
  report(b, "set_late_later_shadow_kept", before);
}

static void case_stale(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 300;
  r.gate = 100;
  std::vector<PulsePlan> plans;
  for (int p = 0; p < 5; ++p) {
    PulsePlan plan;
    plan.pulse = g_pulse++;
    plan.set = random_set(b.rng, plan.pulse, random_delays(b.rng, 4, 300));
    plans.push_back(plan);
  }
  // Pulse 2's marker is missing: its set waits in the shadow and turns stale
  plans[2].marker = false;
  // Two stale sets at the head of the queue before pulse 4's set
  Set old_a = random_set(b.rng, plans[0].pulse, {5});
  Set old_b = random_set(b.rng, plans[1].pulse, {6});
  plans[4].queue_set = false;
  play(b, r, plans);
  b.queue.push_back(old_a);
  b.queue.push_back(old_b);
  idle(b, 100);
  uint32_t next = g_pulse++;
  b.queue.push_back(random_set(b.rng, next, {7, 8}));
  idle(b, 100);
  b.step(random_group(b.rng), true, next);
  idle(b, 200);
  report(b, "stale_head_and_shadow", before);
}

static void case_flush(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 300;
  r.gate = 200;
  std::vector<PulsePlan> plans;
  PulsePlan plan;
  plan.pulse = g_pulse++;
  plan.set = random_set(b.rng, plan.pulse, random_delays(b.rng, 8, 600));
  plans.push_back(plan);
  play(b, r, plans);
  // Shadow loaded with a later set, then flushed; the active set stays
  uint32_t next = g_pulse++;
  b.queue.push_back(random_set(b.rng, next, {9, 10}));
  idle(b, 80);
  b.step(Group{}, false, 0, true);
  for (int i = 0; i < 60; ++i) b.step(random_group(b.rng), false, 0);
  // After the flush the expected pulse is unknown, so an old number is not stale
  uint32_t old = next - 7;
  b.queue.push_back(random_set(b.rng, old, {11}));
  idle(b, 80);
  b.step(random_group(b.rng), true, old);
  for (int i = 0; i < 200; ++i) b.step(random_group(b.rng), false, 0);
  report(b, "flush_shadow_keeps_active", before);
}

static void case_pulse_wrap(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 200;
  r.gate = 80;
  std::vector<PulsePlan> plans;
  for (uint32_t pulse : {0xFFFDu, 0xFFFEu, 0xFFFFu, 0x0000u, 0x0001u}) {
    PulsePlan plan;
    plan.pulse = pulse;
    plan.set = random_set(b.rng, pulse, random_delays(b.rng, 8, 400));
    plan.queue_lead = 150;
    plans.push_back(plan);
  }
  // A stale set from before the wrap sits behind pulse 0's set
  play(b, r, plans);
  b.queue.push_back(random_set(b.rng, 0xFFF0u, {3}));
  b.queue.push_back(random_set(b.rng, 0x0002u, {4, 5}));
  idle(b, 120);
  b.step(random_group(b.rng), true, 0x0002u);
  for (int i = 0; i < 150; ++i) b.step(random_group(b.rng), false, 0);
  report(b, "pulse_number_wrap", before);
}

static void case_reset_mid_load(Bench& b) {
  int before = b.errors;
  b.reset();
  b.queue.push_back(random_set(b.rng, g_pulse, {1, 2, 3}));
  idle(b, 12);
  b.reset(RESET_CLOCKS);
  // The queue holds a set in the first clock after reset
  uint32_t pulse = g_pulse++;
  b.queue.push_back(random_set(b.rng, pulse, {0, 9, 100}));
  idle(b, 60);
  b.step(random_group(b.rng), true, pulse);
  for (int i = 0; i < 200; ++i) b.step(random_group(b.rng), false, 0);
  report(b, "reset_mid_load", before);
}

static void case_close_markers(Bench& b, int pri) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = pri;
  r.gate = pri - 16;
  r.quiet = 15;
  std::vector<PulsePlan> plans;
  for (int p = 0; p < 12; ++p) {
    PulsePlan plan;
    plan.pulse = g_pulse++;
    plan.set = random_set(b.rng, plan.pulse, random_delays(b.rng, 6, 2 * pri));
    plan.queue_lead = 40 + p * 10;
    plans.push_back(plan);
  }
  play(b, r, plans);
  idle(b, 100);
  report(b, "markers_" + std::to_string(pri) + "_apart", before);
}

static void case_window_clear(Bench& b) {
  int before = b.errors;
  b.reset();
  idle(b, 50);
  Group one{};
  one[2] = {0, 1};
  b.step(one, false, 0);
  idle(b, CLEAR_GROUPS + 40);
  for (int i = 0; i < 100; ++i) b.step(random_group(b.rng), false, 0);
  idle(b, CLEAR_GROUPS + 40);
  report(b, "window_clear", before);
}

static void case_m_invalid_delay(Bench& b) {
  int before = b.errors;
  b.reset();
  Run r;
  r.pri = 2300;
  r.gate = 200;
  std::vector<PulsePlan> plans;
  PulsePlan plan;
  plan.pulse = g_pulse++;
  plan.set = random_set(b.rng, plan.pulse, {2046, 2047, 2048, 4095, 8191, 12, 0});
  plans.push_back(plan);
  play(b, r, plans);
  report(b, "m_delay_above_2047_invalid", before);
}

// Group delays of 10 to 13 on every tap of a copy, or delays whose read word
// arrives in the clock it is first needed
static std::vector<int> limit_delays(bool lag_edges) {
  std::vector<int> d;
  for (int slot = 0; slot < TAPS; ++slot) {
    int copy = slot / 8;
    int tap = slot % 8;
    int group = lag_edges ? 15 + tap + 16 * copy : 10 + copy;
    d.push_back(group * SPC + (BUILD_M ? 0 : tap % SPC));
  }
  return d;
}

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  }
  std::printf("prt_taps unit testbench, build %s, seed %llu\n", BUILD_M ? "M" : "W",
              (unsigned long long)seed);
  Bench b(seed);
  g_pulse = uint32_t(b.rng() & 0xFFFF);

  case_latency(b);
  case_delays(b, {0, 1, 31, 32, 33, DELAY_MAX}, "delays_0_1_31_32_33_max");
  case_delays(b, {DELAY_MAX, DELAY_MAX - 1, DELAY_MAX - 4, 4, 5, 2, 3}, "delays_near_max_and_phases");
  case_delays(b, limit_delays(false), "delays_broadcast_limit");
  case_delays(b, limit_delays(true), "delays_read_lag_edges");
  case_random_32(b, 24);
  case_large_to_zero(b);
  case_full_scale(b);
  case_reset_mid_pulse(b);
  case_set_late(b);
  case_shadow_kept(b);
  case_stale(b);
  case_flush(b);
  case_pulse_wrap(b);
  case_close_markers(b, 32);
  case_close_markers(b, 64);
  case_reset_mid_load(b);
  case_window_clear(b);
  if (BUILD_M) case_m_invalid_delay(b);

  int passed = 0;
  int failed = 0;
  for (const CaseResult& r : g_results) (r.pass ? passed : failed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  b.dut->final();
  return failed ? 1 : 0;
}
