// =============================================================================
// tb_rotator.cpp : prt_tap_rotator against its bit-true model
// =============================================================================

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vprt_tap_rotator.h"

#ifndef ROTATOR_BUILD_M
#define ROTATOR_BUILD_M 0
#endif

namespace {

// =============================================================================
// Constants of the Tap Bank specification
// =============================================================================

constexpr bool kBuildM = ROTATOR_BUILD_M != 0;
constexpr int kChannels = kBuildM ? 4 : 1;
constexpr int kMaxChannels = 4;
constexpr int kSamples = kBuildM ? 1 : 4;
constexpr int kCopyTaps = 8;
constexpr int kSegmentClocks = 4;
constexpr int kRotLead = 14;
constexpr int kRotDepth = 10;
constexpr int kReportAfter = kRotLead + 2049;
constexpr int64_t kGroupMax = 65535;
constexpr int64_t kLocalMax = (int64_t(1) << 19) - 1;
constexpr uint32_t kLongGate = 30000;
constexpr int kDelayMax = kBuildM ? 2046 : 8190;
constexpr int kOffsetMin = -512;
constexpr int kOffsetMax = 511;
constexpr uint32_t kOffsetMask = (1u << 10) - 1;
constexpr int kEarlyMax = 384;

// Steps: instants every 16,384 samples of local time plus delay
constexpr int64_t kInstantGroups = 16384 / kSamples;
constexpr int kEvaluateLead = 38;
constexpr int kDecisionLead = 36;
// A lead start up to this many clocks after a decision holds its instant
constexpr int kHoldClocks = 47;
constexpr int kWindowClocks = 2048;
constexpr int kGuardClocks = 64;
constexpr int kCrossNone = 15;
constexpr int64_t kDriftOne = int64_t(1) << 26;
constexpr int64_t kDriftHalf = int64_t(1) << 25;
constexpr int kMembersMax = 4095;

// slot_t field positions, from bit 0
constexpr int kCoefBits = 36;
constexpr int kMomentBits = 64;
constexpr int kBetaW = 28;
constexpr int kW0At = 0;
constexpr int kW1At = kW0At + kMaxChannels * kCoefBits;
constexpr int kCAt = kW1At + kMaxChannels * kCoefBits;
constexpr int kB0At = kCAt + kMaxChannels * kMomentBits;
constexpr int kB1At = kB0At + kMaxChannels * kMomentBits;
constexpr int kBetaAt = kB1At + kMaxChannels * kMomentBits;
constexpr int kMembersAt = kBetaAt + kBetaW;
constexpr int kAlphaAt = kMembersAt + 12;
constexpr int kCrossingAt = kAlphaAt + 30;
constexpr int kDelayAt = kCrossingAt + 4;
constexpr int kValidAt = kDelayAt + 13;
constexpr int kSlotBits = kValidAt + 1;

// rotator_report_t field positions
constexpr int kReportDroppedAt = 0;
constexpr int kReportSaturationsAt = 12;
constexpr int kReportCpiAt = 28;
constexpr int kReportValidAt = 44;

// =============================================================================
// Integer helpers
// =============================================================================

int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  value &= (sign << 1) - 1;
  return int64_t(value ^ sign) - int64_t(sign);
}

// Arithmetic shift right (floor)
int64_t shift_floor(int64_t value, int bits) {
  return value >= 0 ? value >> bits : -((-value + (int64_t(1) << bits) - 1) >> bits);
}

int64_t clamp_bits(int64_t value, int bits, bool& changed) {
  const int64_t top = (int64_t(1) << (bits - 1)) - 1;
  const int64_t bottom = -(int64_t(1) << (bits - 1));
  if (value > top) {
    changed = true;
    return top;
  }
  if (value < bottom) {
    changed = true;
    return bottom;
  }
  return value;
}

template <class Wide>
void set_bits(Wide& w, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    uint32_t mask = 1u << (b % 32);
    if ((value >> i) & 1) {
      w[b / 32] |= mask;
    } else {
      w[b / 32] &= ~mask;
    }
  }
}

template <class Wide>
uint64_t get_bits(const Wide& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; ++i) {
    int b = lsb + i;
    v |= uint64_t((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

// =============================================================================
// Bit-true rotator (Tap Bank specification, sections 11.3 to 11.10)
// =============================================================================

struct Cx {
  int64_t re = 0;
  int64_t im = 0;
};

struct TbSlot {
  bool valid = false;
  int delay = 0;
  int crossing = kCrossNone;
  int64_t alpha = 0;
  int members = 0;
  int64_t beta_ref = 0;
  std::array<Cx, kMaxChannels> w0{};
  std::array<Cx, kMaxChannels> w1{};
  std::array<Cx, kMaxChannels> c{};
  std::array<Cx, kMaxChannels> b0{};
  std::array<Cx, kMaxChannels> b1{};
};

// Values of one tap that the rotator keeps (section 11.2)
struct TapState {
  std::array<Cx, kMaxChannels> w0b{};
  std::array<Cx, kMaxChannels> w1b{};
  std::array<Cx, kMaxChannels> b0{};
  std::array<Cx, kMaxChannels> b1{};
  int delay = 0;
  int64_t origin = 0;
  int64_t drift = kDriftHalf;
  bool can_step = false;
  // Step decided and not yet made: its window opens at issue clock
  // window_start, and a turned-off tap counts nothing from count_end on
  bool pending = false;
  int64_t window_start = 0;
  int count = 0;
  bool down = false;
  int new_delay = 0;
  int64_t count_end = INT64_MAX;
  // Steps at the latest instant, re-based by its step update, and held by
  // a lead start (Tap Bank specification, section 13.3.1)
  bool stepping = false;
  bool rebased = false;
  bool held = false;
};

int32_t sine_table(int k, bool cosine) {
  const double angle = 2.0 * M_PI * double(k) / 1024.0;
  const double value = std::ldexp(cosine ? std::cos(angle) : std::sin(angle), 20);
  return int32_t(value >= 0 ? std::floor(value + 0.5) : -std::floor(-value + 0.5));
}

struct Phase {
  int64_t cos = 0;
  int64_t sin = 0;
};

Phase phase_of(int64_t beta_ref, int64_t m2) {
  const int64_t theta = shift_floor(beta_ref * m2 + (int64_t(1) << 10), 11) & ((int64_t(1) << 24) - 1);
  const int64_t offset = theta + (int64_t(1) << 13);
  const int k = int((offset >> 14) & 1023);
  const int64_t delta = (offset & ((int64_t(1) << 14) - 1)) - (int64_t(1) << 13);
  const int64_t e = shift_floor(delta * 411775 + (int64_t(1) << 7), 8);
  const int64_t ct = sine_table(k, true);
  const int64_t st = sine_table(k, false);
  Phase p;
  p.cos = ct - shift_floor(st * e + (int64_t(1) << 31), 32);
  p.sin = st + shift_floor(ct * e + (int64_t(1) << 31), 32);
  return p;
}

// Result of one update of a tap
struct Update {
  std::array<Cx, kMaxChannels> w0{};
  std::array<Cx, kMaxChannels> w1{};
  int saturations = 0;
  // New base values of a step update
  std::array<Cx, kMaxChannels> w0b{};
  std::array<Cx, kMaxChannels> w1b{};
  std::array<Cx, kMaxChannels> b0{};
  std::array<Cx, kMaxChannels> b1{};
};

// Local time m2 of segment a for a tap of delay d, clamped for a pulsed set
int64_t local_time(int64_t start, int delay, bool cw, int offset) {
  const int64_t raw = 2 * kSamples * (start + (cw ? offset : 0)) + 4 * kSamples - 1 - 2 * int64_t(delay);
  if (cw) return raw;
  return std::min<int64_t>(std::max<int64_t>(raw, 0), kLocalMax);
}

bool segment_counted(int64_t start, int delay, uint32_t gate_width) {
  return 2 * kSamples * start + 4 * kSamples - 1 - 2 * int64_t(delay) < 2 * kSamples * int64_t(gate_width);
}

// The inverse step transform of a held tap applies to the clamped result,
// and its clamps count with those of the same component
Update rotate(const TbSlot& slot, const TapState& st, int64_t m2, int count, bool down, int inverse_sigma_k = 0) {
  Update u;
  if (!slot.valid) return u;
  const int64_t t2 = m2 - st.origin;
  const Phase ph = phase_of(slot.beta_ref, m2);
  const int64_t mpi = shift_floor(t2 * 205887 + (int64_t(1) << 11), 12);
  const int64_t sigma_k = down ? -count : count;
  for (int ch = 0; ch < kChannels; ++ch) {
    const size_t c = size_t(ch);
    const int64_t mc_re = shift_floor(t2 * slot.c[c].re + (int64_t(1) << 19), 20);
    const int64_t mc_im = shift_floor(t2 * slot.c[c].im + (int64_t(1) << 19), 20);
    const Cx& b0 = st.b0[c];
    const Cx& b1 = st.b1[c];
    const int64_t pb0_re = shift_floor(mpi * b0.re + (int64_t(1) << 30), 31);
    const int64_t pb0_im = shift_floor(mpi * b0.im + (int64_t(1) << 30), 31);
    const int64_t pb1_re = shift_floor(mpi * b1.re + (int64_t(1) << 30), 31);
    const int64_t pb1_im = shift_floor(mpi * b1.im + (int64_t(1) << 30), 31);
    // Components: P0.re, P0.im, P1.re, P1.im
    bool sat[4] = {false, false, false, false};
    int64_t p[4];
    p[0] = clamp_bits(st.w0b[c].re - mc_re + pb0_im, 24, sat[0]);
    p[1] = clamp_bits(st.w0b[c].im - mc_im - pb0_re, 24, sat[1]);
    p[2] = clamp_bits(st.w1b[c].re + mc_re + pb1_im, 24, sat[2]);
    p[3] = clamp_bits(st.w1b[c].im + mc_im - pb1_re, 24, sat[3]);
    const int64_t t_re = sigma_k * (p[0] + p[2]);
    const int64_t t_im = sigma_k * (p[1] + p[3]);
    int64_t q[4];
    q[0] = clamp_bits(p[0] + t_re, 24, sat[0]);
    q[1] = clamp_bits(p[1] + t_im, 24, sat[1]);
    q[2] = clamp_bits(p[2] - t_re, 24, sat[2]);
    q[3] = clamp_bits(p[3] - t_im, 24, sat[3]);
    u.w0b[c] = {q[0], q[1]};
    u.w1b[c] = {q[2], q[3]};
    int64_t w[4];
    for (int term = 0; term < 2; ++term) {
      const int64_t re = q[2 * term];
      const int64_t im = q[2 * term + 1];
      w[2 * term] = clamp_bits(shift_floor(re * ph.cos + im * ph.sin + (int64_t(1) << 23), 24), 18, sat[2 * term]);
      w[2 * term + 1] =
          clamp_bits(shift_floor(im * ph.cos - re * ph.sin + (int64_t(1) << 23), 24), 18, sat[2 * term + 1]);
    }
    if (inverse_sigma_k != 0) {
      const int64_t sum_re = w[0] + w[2];
      const int64_t sum_im = w[1] + w[3];
      w[0] = clamp_bits(w[0] - inverse_sigma_k * sum_re, 18, sat[0]);
      w[1] = clamp_bits(w[1] - inverse_sigma_k * sum_im, 18, sat[1]);
      w[2] = clamp_bits(w[2] + inverse_sigma_k * sum_re, 18, sat[2]);
      w[3] = clamp_bits(w[3] + inverse_sigma_k * sum_im, 18, sat[3]);
    }
    u.w0[c] = {w[0], w[1]};
    u.w1[c] = {w[2], w[3]};
    for (bool s : sat) u.saturations += s ? 1 : 0;

    // Moment transform of a step update
    bool msat[4] = {false, false, false, false};
    u.b0[c].re = clamp_bits(b0.re + sigma_k * (b0.re + b1.re), 32, msat[0]);
    u.b0[c].im = clamp_bits(b0.im + sigma_k * (b0.im + b1.im), 32, msat[1]);
    u.b1[c].re = clamp_bits(b1.re - sigma_k * (b0.re + b1.re), 32, msat[2]);
    u.b1[c].im = clamp_bits(b1.im - sigma_k * (b0.im + b1.im), 32, msat[3]);
    if (count != 0) {
      for (bool s : msat) u.saturations += s ? 1 : 0;
    }
  }
  return u;
}

TapState load_state(const TbSlot& slot) {
  TapState st;
  if (!slot.valid) return st;
  for (int ch = 0; ch < kMaxChannels; ++ch) {
    const size_t c = size_t(ch);
    st.w0b[c] = {16 * slot.w0[c].re, 16 * slot.w0[c].im};
    st.w1b[c] = {16 * slot.w1[c].re, 16 * slot.w1[c].im};
    st.b0[c] = slot.b0[c];
    st.b1[c] = slot.b1[c];
  }
  st.delay = slot.delay;
  st.can_step = slot.crossing != kCrossNone;
  return st;
}

// Step count of a tap at instant i (section 11.9), advancing its accumulator
int step_count(TapState& st, const TbSlot& slot, int instant) {
  if (!st.can_step) return 0;
  if (instant < slot.crossing) return 0;
  if (instant == slot.crossing) {
    st.drift = kDriftHalf;
    return 1;
  }
  const int64_t sum = st.drift + std::llabs(slot.alpha);
  st.drift = sum % kDriftOne;
  return int(sum / kDriftOne);
}

// =============================================================================
// Bench
// =============================================================================

struct Load {
  int64_t clock = 0;
  uint32_t cpi = 0;
  uint32_t gate_width = 2048;
  int early = 0;  // E of a CW set, read with the load
  std::array<TbSlot, kCopyTaps> slot{};
  int64_t next = -1;     // clock of the next load, -1 while none
  bool next_cw = false;  // the next load is a CW load
  bool cw = false;       // a CW load lets the previous set's last updates finish
  int offset = 0;        // trigger offset of a CW update, read with the load
  int64_t close = -1;    // clock of the gate close of a CW set, -1 while none
  uint32_t expected_report = 0;
  uint32_t expected_dropped = 0;
  bool reported = false;
  uint32_t seen_report = 0;
  uint32_t seen_dropped = 0;

  // Model state of the taps and the instants
  std::array<TapState, kCopyTaps> tap{};
  int instant = 1;
  bool instants_done = false;
  int64_t steps = 0;
  int64_t turned_off = 0;

  // Lead start of the CW update that replaces the set (section 11.9), and
  // the latest decision with the turned-off count before it
  int64_t cancel = -1;
  int64_t last_decision = -1;
  uint32_t dropped_before = 0;
};

struct Bench {
  Vprt_tap_rotator* dut = nullptr;
  std::mt19937_64 rng;
  int64_t clock = 0;
  int errors = 0;
  int case_errors = 0;
  int64_t writes_checked = 0;
  int64_t saturating_writes = 0;
  int64_t late_writes = 0;
  int64_t reports_checked = 0;
  int64_t decisions_checked = 0;
  int64_t steps_checked = 0;
  int64_t turn_offs_checked = 0;
  int64_t step_saturations = 0;
  int64_t multi_steps = 0;
  int64_t late_steps = 0;  // steps past group 65,535
  int64_t cancels = 0;
  int64_t inverted_writes = 0;

  // Loads since the last reset, and the expected o_saturations of each clock
  std::deque<Load> loads;
  std::deque<std::pair<int64_t, uint32_t>> saturation_by_clock;
  int64_t reset_edge = -1;

  explicit Bench(uint64_t seed) : rng(seed) {
    dut = new Vprt_tap_rotator;
    dut->i_clk = 0;
    dut->i_rst_n = 0;
    dut->i_load = 0;
    dut->i_cw = 0;
    dut->i_close = 0;
    dut->i_cancel = 0;
    dut->i_cancel_soon = 0;
    dut->eval();
  }

  ~Bench() {
    dut->final();
    delete dut;
  }

  void error(const std::string& what) {
    if (case_errors < 6) std::printf("ERROR clock %lld: %s\n", (long long)clock, what.c_str());
    ++errors;
    ++case_errors;
  }

  // A set whose valid slots have no rate, moment or crossing index in the
  // unit's channels is written once per tap
  static bool still(const Load& l) {
    for (const TbSlot& s : l.slot) {
      if (!s.valid) continue;
      if (s.beta_ref != 0 || s.crossing != kCrossNone) return false;
      for (int ch = 0; ch < kChannels; ++ch) {
        const size_t c = size_t(ch);
        const Cx* m[3] = {&s.c[c], &s.b0[c], &s.b1[c]};
        for (const Cx* x : m) {
          if (x->re != 0 || x->im != 0) return false;
        }
      }
    }
    return true;
  }

  static int64_t instant_group(const Load& l, int instant) {
    return int64_t(instant) * kInstantGroups - (l.cw ? l.offset : 0);
  }

  static bool skipped(const Load& l, int64_t group) {
    const int64_t limit = l.cw ? int64_t(l.gate_width) - l.early - kGuardClocks
                               : int64_t(l.gate_width) + kWindowClocks;
    return group >= limit;
  }

  // ===========================================================================
  // Decisions of the latest load (section 11.9)
  // ===========================================================================

  void check_decision() {
    Load* l = nullptr;
    for (auto it = loads.rbegin(); it != loads.rend(); ++it) {
      if (it->clock < clock) {
        l = &*it;
        break;
      }
    }
    bool expect = false;
    uint32_t expect_step = 0;
    uint32_t expect_off = 0;
    std::array<int, kCopyTaps> expect_delay{};
    if (l && !l->instants_done) {
      const int64_t group = instant_group(*l, l->instant);
      if (skipped(*l, group) || (l->cancel >= 0 && clock >= l->cancel)) {
        l->instants_done = true;
      } else if (l->clock + group - kDecisionLead == clock) {
        expect = true;
        l->last_decision = clock;
        l->dropped_before = l->expected_dropped;
        for (int t = 0; t < kCopyTaps; ++t) {
          TapState& st = l->tap[size_t(t)];
          const TbSlot& s = l->slot[size_t(t)];
          st.stepping = false;
          st.rebased = false;
          st.held = false;
          const int k = step_count(st, s, l->instant);
          if (k > 7) error("step count " + std::to_string(k) + " out of its format");
          if (k == 0) continue;
          const bool down = s.alpha < 0;
          const int d = st.delay + (down ? -k : k);
          if (d < 0 || d > kDelayMax) {
            expect_off |= 1u << t;
            st.can_step = false;
            st.count_end = l->clock + group + 5;
            l->expected_dropped = std::min<uint32_t>(l->expected_dropped + uint32_t(s.members), kMembersMax);
            ++l->turned_off;
          } else {
            expect_step |= 1u << t;
            expect_delay[size_t(t)] = d;
            st.pending = true;
            st.stepping = true;
            st.window_start = l->clock + group + 1;
            st.count = k;
            st.down = down;
            st.new_delay = d;
            ++l->steps;
            if (k > 1) ++multi_steps;
            if (group > kGroupMax) ++late_steps;
          }
        }
        ++l->instant;
      }
    }
    const bool seen = dut->o_step_valid;
    if (seen != expect) {
      error(std::string("o_step_valid ") + (seen ? "1" : "0") + ", expected " + (expect ? "1" : "0"));
      return;
    }
    if (!expect) return;
    ++decisions_checked;
    const uint32_t seen_step = dut->o_step;
    const uint32_t seen_off = dut->o_step_off;
    if (seen_step != expect_step || seen_off != expect_off) {
      char text[160];
      std::snprintf(text, sizeof text, "instant %d: o_step %02x o_step_off %02x, expected %02x %02x",
                    l->instant - 1, seen_step, seen_off, expect_step, expect_off);
      error(text);
    }
    steps_checked += __builtin_popcount(expect_step);
    turn_offs_checked += __builtin_popcount(expect_off);
    for (int t = 0; t < kCopyTaps; ++t) {
      if (!((expect_step >> t) & 1)) continue;
      const int seen_delay = int(get_bits(dut->o_step_delay, t * 13, 13));
      if (seen_delay != expect_delay[size_t(t)]) {
        error("tap " + std::to_string(t) + " o_step_delay " + std::to_string(seen_delay) + ", expected " +
              std::to_string(expect_delay[size_t(t)]));
      }
    }
  }

  // ===========================================================================
  // Writes
  // ===========================================================================

  // Expected writes of the clock, from the latest load before it. The
  // results of the previous set issued up to a CW load are still written in
  // the ROT_DEPTH clocks after it (Tap Bank specification, section 12.7).
  void check_outputs() {
    check_decision();
    Load* governing = nullptr;
    for (auto it = loads.rbegin(); it != loads.rend(); ++it) {
      if (it->clock < clock && !(it->cw && clock <= it->clock + kRotDepth)) {
        governing = &*it;
        break;
      }
    }
    uint32_t counted = 0;
    for (int tap = 0; tap < kCopyTaps; ++tap) {
      const int phase = tap % kSegmentClocks;
      bool expect_write = false;
      int64_t start = 0;
      if (governing) {
        int64_t nominal = clock - governing->clock - kRotLead;
        expect_write = nominal >= -phase && ((nominal + phase) & 3) == 0;
        if (still(*governing)) expect_write = expect_write && nominal == -phase;
        if (nominal < 0) {
          start = nominal;
        } else {
          const int64_t g = std::min<int64_t>(nominal, kGroupMax);
          start = g - ((g + phase) & (kSegmentClocks - 1));
        }
      }
      const bool seen_write = (dut->o_write >> tap) & 1;
      const bool seen_pending = (dut->o_write_pending >> tap) & 1;
      if (seen_write != expect_write) {
        char text[160];
        std::snprintf(text, sizeof text, "tap %d write strobe %d, expected %d (load at %lld)", tap, int(seen_write),
                      int(expect_write), governing ? (long long)governing->clock : -1LL);
        error(text);
        continue;
      }
      if (!expect_write) {
        if (seen_pending) error("tap " + std::to_string(tap) + " pending strobe without a write");
        continue;
      }

      // The update written now was issued ROT_DEPTH clocks before. In its
      // tap's step window it is the step update.
      TapState& st = governing->tap[size_t(tap)];
      const TbSlot& slot = governing->slot[size_t(tap)];
      const int64_t issue = clock - kRotDepth;
      if (st.pending && governing->cancel >= 0 && issue > governing->cancel) st.pending = false;
      const bool step = st.pending && issue >= st.window_start && issue < st.window_start + kSegmentClocks;
      if (st.pending && issue >= st.window_start + kSegmentClocks) {
        error("tap " + std::to_string(tap) + " missed its step window");
        st.pending = false;
      }
      const bool invert = st.held && (step || st.rebased);
      if (seen_pending != (step && !invert)) {
        error("tap " + std::to_string(tap) + " pending strobe " + std::to_string(int(seen_pending)) + ", expected " +
              std::to_string(int(step && !invert)));
      }
      const int64_t m2 = local_time(start, st.delay, governing->cw, governing->offset);
      const int inverse_sigma_k = invert ? (st.down ? -st.count : st.count) : 0;
      if (invert) ++inverted_writes;
      const Update r = rotate(slot, st, m2, step ? st.count : 0, step && st.down, inverse_sigma_k);
      ++writes_checked;
      // A CW set counts every segment issued up to its gate close, and
      // after it the segments whose middle lies before the close group
      const bool counts = issue < st.count_end;
      const bool in_played = segment_counted(start, st.delay, governing->gate_width);
      bool in_bound = in_played;
      if (governing->cw) {
        in_bound = governing->close < 0 || issue <= governing->close ||
                   segment_counted(start, st.delay, close_gate(*governing));
      }
      if (slot.valid && counts && in_bound) {
        counted += uint32_t(r.saturations);
        if (r.saturations) ++saturating_writes;
        if (r.saturations && !in_played) ++late_writes;
        if (step) step_saturations += r.saturations;
      }
      for (int ch = 0; ch < kChannels; ++ch) {
        const int at = (tap * kChannels + ch) * kCoefBits;
        int64_t w0_re = sign_extend(get_bits(dut->o_w0, at, 18), 18);
        int64_t w0_im = sign_extend(get_bits(dut->o_w0, at + 18, 18), 18);
        int64_t w1_re = sign_extend(get_bits(dut->o_w1, at, 18), 18);
        int64_t w1_im = sign_extend(get_bits(dut->o_w1, at + 18, 18), 18);
        const Cx& e0 = r.w0[size_t(ch)];
        const Cx& e1 = r.w1[size_t(ch)];
        if (w0_re != e0.re || w0_im != e0.im || w1_re != e1.re || w1_im != e1.im) {
          char text[360];
          std::snprintf(text, sizeof text,
                        "tap %d channel %d segment %lld (m2 %lld, r %lld, delay %d, step %d): W0 (%lld, %lld) "
                        "W1 (%lld, %lld), expected W0 (%lld, %lld) W1 (%lld, %lld)",
                        tap, ch, (long long)start, (long long)m2, (long long)st.origin, st.delay,
                        step ? (st.down ? -st.count : st.count) : 0, (long long)w0_re, (long long)w0_im,
                        (long long)w1_re, (long long)w1_im, (long long)e0.re, (long long)e0.im, (long long)e1.re,
                        (long long)e1.im);
          error(text);
        }
      }

      // Re-base of a step update (section 11.10)
      if (step) {
        for (int ch = 0; ch < kChannels; ++ch) {
          const size_t c = size_t(ch);
          st.w0b[c] = r.w0b[c];
          st.w1b[c] = r.w1b[c];
          st.b0[c] = r.b0[c];
          st.b1[c] = r.b1[c];
        }
        st.origin = m2 - 2 * (st.down ? -st.count : st.count);
        st.delay = st.new_delay;
        st.pending = false;
        st.rebased = true;
      }
    }

    // Saturations of the results written one clock before
    uint32_t expect_saturations = 0;
    if (!saturation_by_clock.empty() && saturation_by_clock.back().first == clock - 1 && reset_edge != clock - 1) {
      expect_saturations = saturation_by_clock.back().second;
    }
    if (dut->o_saturations != expect_saturations) {
      error("o_saturations " + std::to_string(int(dut->o_saturations)) + ", expected " +
            std::to_string(expect_saturations));
    }
    saturation_by_clock.emplace_back(clock, counted);
    if (saturation_by_clock.size() > 4) saturation_by_clock.pop_front();

    // Each load's report sums o_saturations from the second clock after it,
    // the first that counts its own writes, up to the clock before the report.
    // A CW load counts from ROT_DEPTH clocks later.
    check_report();
    for (Load& l : loads) {
      const int64_t first = l.clock + 2 + (l.cw ? kRotDepth : 0);
      if (first <= clock && !l.reported) l.expected_report += expect_saturations;
    }
  }

  void check_report() {
    const uint64_t report = dut->o_report;
    const bool valid = (report >> kReportValidAt) & 1;
    Load* due = nullptr;
    for (Load& l : loads) {
      if (l.reported) continue;
      // A CW load reports the pulse it cuts short once the old set's last
      // results are written. A CW set without a next load waits for its
      // close, and then for the counted segments of a gate that ends there.
      int64_t at = l.clock + kReportAfter + int64_t(l.gate_width);
      if (l.cw) at = l.close < 0 ? -1 : l.close + 1 + kReportAfter;
      if (l.next >= 0) {
        const int64_t cut = l.next + 2 + (l.next_cw ? kRotDepth : 0);
        at = at < 0 ? cut : std::min(at, cut);
      }
      if (at == clock) due = &l;
    }
    if (valid != (due != nullptr)) {
      error(std::string("report strobe ") + (valid ? "1" : "0") + ", expected " + (due ? "1" : "0"));
      return;
    }
    if (!due) return;
    due->reported = true;
    ++reports_checked;
    const uint32_t cpi = uint32_t((report >> kReportCpiAt) & 0xFFFF);
    const uint32_t count = uint32_t((report >> kReportSaturationsAt) & 0xFFFF);
    const uint32_t dropped = uint32_t((report >> kReportDroppedAt) & 0xFFF);
    const uint32_t expected = std::min<uint32_t>(due->expected_report, 65535);
    due->seen_report = count;
    due->seen_dropped = dropped;
    if (cpi != due->cpi || count != expected || dropped != due->expected_dropped) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "report CPI %u count %u dropped %u, expected CPI %u count %u dropped %u (load at %lld)", cpi,
                    count, dropped, due->cpi, expected, due->expected_dropped, (long long)due->clock);
      error(text);
    }
  }

  // Close group of a CW set, counted from its marker (the clock before the
  // load) and held at the last group
  static uint32_t close_gate(const Load& l) {
    return uint32_t(std::min<int64_t>(l.close - l.clock + 1, kGroupMax));
  }

  // One clock: drive, read the outputs of the clock, then the rising edge
  void tick(bool load = false, const Load* pending = nullptr, bool reset = false, bool found = true,
            bool close = false, bool cancel = false, bool cancel_soon = false) {
    dut->i_rst_n = reset ? 0 : 1;
    dut->i_load = load ? 1 : 0;
    dut->i_close = close ? 1 : 0;
    dut->i_cancel = cancel ? 1 : 0;
    dut->i_cancel_soon = cancel_soon ? 1 : 0;
    if (cancel && !loads.empty()) {
      // A decision of the last 47 clocks is held: its turned-off members
      // come off the count, and its stepping taps take every result from
      // their step update on through the inverse transform
      Load& latest = loads.back();
      latest.cancel = clock;
      const int64_t since = clock - latest.last_decision;
      if (latest.last_decision >= 0 && since >= 1 && since <= kHoldClocks) {
        latest.expected_dropped = latest.dropped_before;
        for (TapState& st : latest.tap) st.held = st.stepping;
        ++cancels;
      }
    }
    dut->i_cw = (load && pending->cw) ? 1 : 0;
    dut->i_offset = (load ? uint32_t(pending->offset) : uint32_t(rng())) & kOffsetMask;
    // A CW set is read from the shadow up to three clocks after its load
    const Load* held = nullptr;
    if (!load && !reset && !loads.empty() && loads.back().cw && clock <= loads.back().clock + 3) {
      held = &loads.back();
    }
    if (held) {
      dut->i_found = rng() & 1;
      dut->i_cpi = uint32_t(rng());
      dut->i_gate_width = uint32_t(rng());
      dut->i_early = uint32_t(rng()) & 511;
      for (int t = 0; t < kCopyTaps; ++t) pack_slot(dut->i_slot, t, held->slot[size_t(t)]);
    } else if (load) {
      dut->i_found = found ? 1 : 0;
      dut->i_cpi = pending->cpi;
      dut->i_gate_width = pending->gate_width;
      // E is read only for a CW set
      dut->i_early = pending->cw ? uint32_t(pending->early) : uint32_t(rng()) & 511;
      for (int t = 0; t < kCopyTaps; ++t) pack_slot(dut->i_slot, t, pending->slot[size_t(t)]);
    } else {
      // Loose inputs outside the load clock, which the unit must not read
      dut->i_found = rng() & 1;
      dut->i_cpi = uint32_t(rng());
      dut->i_gate_width = uint32_t(rng());
      dut->i_early = uint32_t(rng()) & 511;
      if ((rng() & 63) == 0) {
        for (int i = 0; i < int(sizeof(dut->i_slot) / sizeof(dut->i_slot[0])); ++i) dut->i_slot[i] = uint32_t(rng());
      }
    }
    dut->i_clk = 0;
    dut->eval();
    if (!reset) check_outputs();
    if (reset) {
      loads.clear();
      saturation_by_clock.clear();
      reset_edge = clock;
    } else if (close) {
      if (!loads.empty() && loads.back().cw && loads.back().close < 0) loads.back().close = clock;
    } else if (load) {
      if (!loads.empty()) {
        loads.back().next = clock;
        loads.back().next_cw = pending->cw;
      }
      Load l = *pending;
      if (!found) {
        for (TbSlot& s : l.slot) s.valid = false;
      }
      l.clock = clock;
      for (int t = 0; t < kCopyTaps; ++t) l.tap[size_t(t)] = load_state(l.slot[size_t(t)]);
      loads.push_back(l);
      while (loads.size() > 4 && loads.front().reported) loads.pop_front();
    }
    dut->i_clk = 1;
    dut->eval();
    ++clock;
  }

  template <class Wide>
  static void pack_slot(Wide& w, int tap, const TbSlot& s) {
    const int base = tap * kSlotBits;
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      const size_t c = size_t(ch);
      set_bits(w, base + kW0At + ch * kCoefBits, 18, uint64_t(s.w0[c].re));
      set_bits(w, base + kW0At + ch * kCoefBits + 18, 18, uint64_t(s.w0[c].im));
      set_bits(w, base + kW1At + ch * kCoefBits, 18, uint64_t(s.w1[c].re));
      set_bits(w, base + kW1At + ch * kCoefBits + 18, 18, uint64_t(s.w1[c].im));
      const Cx* moments[3] = {&s.c[c], &s.b0[c], &s.b1[c]};
      const int at[3] = {kCAt, kB0At, kB1At};
      for (int k = 0; k < 3; ++k) {
        set_bits(w, base + at[k] + ch * kMomentBits, 32, uint64_t(moments[k]->re));
        set_bits(w, base + at[k] + ch * kMomentBits + 32, 32, uint64_t(moments[k]->im));
      }
    }
    set_bits(w, base + kBetaAt, kBetaW, uint64_t(s.beta_ref));
    set_bits(w, base + kMembersAt, 12, uint64_t(s.members));
    set_bits(w, base + kAlphaAt, 30, uint64_t(s.alpha));
    set_bits(w, base + kCrossingAt, 4, uint64_t(s.crossing));
    set_bits(w, base + kDelayAt, 13, uint64_t(s.delay));
    set_bits(w, base + kValidAt, 1, s.valid ? 1 : 0);
  }

  void run(int clocks) {
    for (int i = 0; i < clocks; ++i) tick();
  }

  void reset(int clocks) {
    for (int i = 0; i < clocks; ++i) tick(false, nullptr, true);
  }

  // Lead start of the CW update that replaces the set, announced one clock
  // ahead
  void cancel() {
    if (trace) std::printf("cancel at clock %lld\n", (long long)clock);
    tick(false, nullptr, false, true, false, false, true);
    tick(false, nullptr, false, true, false, true);
  }

  // The group of a CW run's gate close reaches the tap bank
  void close() {
    if (trace) std::printf("close at clock %lld\n", (long long)clock);
    tick(false, nullptr, false, true, true);
  }

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int64_t pick(int64_t low, int64_t high) { return std::uniform_int_distribution<int64_t>(low, high)(rng); }

  int32_t coefficient(int style) {
    switch (style) {
      case 0: return int32_t(pick(-2000, 2000));
      case 1: return (rng() & 1) ? 131071 : -131072;
      default: return int32_t(pick(-131072, 131071));
    }
  }

  int64_t moment(int style) {
    switch (pick(0, 5)) {
      case 0: return 0;
      case 1: return style == 2 ? ((rng() & 1) ? 2147483647 : -2147483648LL) : 0;
      case 2: return style == 2 ? pick(-2147483648LL, 2147483647) : pick(-(1 << 20), 1 << 20);
      default: return style == 0 ? pick(-(1 << 16), 1 << 16) : pick(-(1 << 26), 1 << 26);
    }
  }

  int32_t rate(int style) {
    switch (pick(0, 7)) {
      case 0: return 0;
      case 1: return -(1 << 27);
      case 2: return (1 << 27) - 1;
      case 3: return int32_t(pick(-(1 << 27), (1 << 27) - 1));
      case 4: return int32_t(pick(-1264000, 1264000)) & ~((1 << 14) - 1);
      default: return style == 0 ? int32_t(pick(-400000, 400000)) : int32_t(pick(-(1 << 27), (1 << 27) - 1));
    }
  }

  int delay() {
    switch (pick(0, 5)) {
      case 0: return 0;
      case 1: return kDelayMax;
      case 2: return int(pick(0, 8));
      case 3: return kDelayMax - int(pick(0, 8));
      default: return int(pick(0, kDelayMax));
    }
  }

  uint32_t gate_width() {
    switch (pick(0, 9)) {
      case 0: return 1;
      case 1: return 2048;
      case 2: return uint32_t(pick(2049, kLongGate));
      default: return uint32_t(pick(1, 2048));
    }
  }

  // Trigger offsets over the whole range, with both ends and zero often
  int offset() {
    switch (pick(0, 5)) {
      case 0: return kOffsetMin;
      case 1: return kOffsetMax;
      case 2: return 0;
      default: return int(pick(kOffsetMin, kOffsetMax));
    }
  }

  // The PRI that a CW load takes for its played length, over its whole range
  uint32_t cw_length() {
    switch (pick(0, 5)) {
      case 0: return 38400;
      case 1: return 65535;
      default: return uint32_t(pick(1, 65535));
    }
  }

  // A CW load of a moving or wild set at the given offset. Delays near the
  // top of the range and negative offsets start the local time below zero.
  Load cw_load(int kind, int trigger_offset) {
    Load l = random_load(kind);
    l.cw = true;
    l.offset = trigger_offset;
    l.gate_width = cw_length();
    return l;
  }

  // A base set: still (zero rates and moments), realistic or wild
  Load random_load(int kind, bool found = true) {
    Load l;
    l.cpi = uint32_t(rng() & 0xFFFF);
    l.gate_width = gate_width();
    for (int t = 0; t < kCopyTaps; ++t) {
      TbSlot& s = l.slot[size_t(t)];
      s.valid = found && pick(0, 7) != 0;
      s.delay = delay();
      int coef_style = kind == 2 ? int(pick(0, 2)) : int(pick(0, 1)) * 2;
      for (int ch = 0; ch < kMaxChannels; ++ch) {
        // slot_t carries four channels; the unit reads only its own
        const size_t c = size_t(ch);
        s.w0[c] = {coefficient(coef_style), coefficient(coef_style)};
        s.w1[c] = {coefficient(coef_style), coefficient(coef_style)};
        if (kind != 0) {
          s.c[c] = {moment(kind), moment(kind)};
          s.b0[c] = {moment(kind), moment(kind)};
          s.b1[c] = {moment(kind), moment(kind)};
        }
      }
      if (kind != 0) s.beta_ref = rate(kind);
    }
    return l;
  }

  // A load with i_found low: the unit takes the valid bits ANDed with it
  void tick_load_found(const Load& l, bool found) { tick(true, &l, false, found); }

  void load(const Load& l) {
    if (trace) std::printf("load at clock %lld\n", (long long)clock);
    tick(true, &l);
  }

  // ===========================================================================
  // Step stimulus
  // ===========================================================================

  // Delay rates from the slowest to the largest that keeps k at 7
  int64_t step_rate(int style) {
    int64_t magnitude;
    switch (style) {
      case 0: magnitude = pick(1, 1 << 20); break;
      case 1: magnitude = pick(int64_t(1) << 24, kDriftOne); break;
      case 2: magnitude = pick(kDriftOne, 7 * kDriftOne); break;
      default: magnitude = 7 * kDriftOne; break;
    }
    return (rng() & 1) ? -magnitude : magnitude;
  }

  // Slots that cross at instants 0 to 3 or not at all, with every rate
  // style, delays often near both ends of the window so that some taps are
  // turned off, and coefficients and moments from small to full scale, so
  // that the step transform and the moment transform clamp
  Load step_load(uint32_t gate) {
    Load l = random_load(int(pick(1, 2)));
    l.gate_width = gate;
    for (TbSlot& s : l.slot) {
      s.valid = pick(0, 7) != 0;
      s.crossing = pick(0, 4) == 0 ? kCrossNone : int(pick(0, 3));
      s.alpha = step_rate(int(pick(0, 3)));
      s.members = pick(0, 3) == 0 ? kMembersMax : int(pick(1, 300));
      switch (pick(0, 3)) {
        case 0: s.delay = s.alpha < 0 ? int(pick(0, 12)) : kDelayMax - int(pick(0, 12)); break;
        case 1: s.delay = int(pick(0, kDelayMax)); break;
        default: break;
      }
      if (pick(0, 2) == 0) {
        for (int ch = 0; ch < kMaxChannels; ++ch) {
          const size_t c = size_t(ch);
          s.b0[c] = {pick(-2147483648LL, 2147483647), pick(-2147483648LL, 2147483647)};
          s.b1[c] = {pick(-2147483648LL, 2147483647), pick(-2147483648LL, 2147483647)};
        }
      }
    }
    return l;
  }

  // Clocks from a load to the end of its last step, the earliest clock for
  // the next load
  static int64_t steps_end(const Load& l) {
    int64_t end = 1;
    for (int i = 1;; ++i) {
      const int64_t group = instant_group(l, i);
      if (skipped(l, group)) break;
      end = group + 15;
    }
    return end;
  }

  bool trace = false;
};

// =============================================================================
// Cases
// =============================================================================

struct Result {
  std::string name;
  bool pass;
};
std::vector<Result> results;

void finish_case(Bench& b, const std::string& name, int errors_before) {
  bool pass = b.errors == errors_before;
  results.push_back({name, pass});
  std::printf("%s %s\n", pass ? "pass" : "FAIL", name.c_str());
  b.case_errors = 0;
}

// Zero rates and moments: every write is W0 and W1 unchanged
void case_still(Bench& b) {
  int before = b.errors;
  for (int k = 0; k < 3; ++k) {
    b.load(b.random_load(0));
    b.run(int(b.pick(2100, 2400)));
  }
  finish_case(b, "still_sets", before);
}

// Directed sets: rotation alone, and moments alone at zero rate
void case_directed(Bench& b) {
  int before = b.errors;
  const int32_t rates[kCopyTaps] = {327680, 1 << 16, -(1 << 16), 64, -1, (1 << 27) - 1, -(1 << 27), 12345};
  Load l;
  l.cpi = 0x1234;
  for (int t = 0; t < kCopyTaps; ++t) {
    TbSlot& s = l.slot[size_t(t)];
    s.valid = true;
    s.delay = t;
    s.beta_ref = rates[t];
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      s.w0[size_t(ch)] = {100000, 0};
      s.w1[size_t(ch)] = {0, -100000};
    }
  }
  b.load(l);
  b.run(2100);
  finish_case(b, "rotation_only", before);

  before = b.errors;
  for (int t = 0; t < kCopyTaps; ++t) {
    TbSlot& s = l.slot[size_t(t)];
    s.beta_ref = 0;
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      s.c[size_t(ch)] = {t & 1 ? -25421068 : 25421068, t & 2 ? 1 << 24 : 0};
      s.b0[size_t(ch)] = {t & 4 ? -56354821 : 0, 8768047};
      s.b1[size_t(ch)] = {-770599, t & 1 ? 1 << 28 : 0};
    }
  }
  b.load(l);
  b.run(2100);
  finish_case(b, "moments_only", before);
}

// Random base sets at random load intervals, full and cut-short pulses
void case_random(Bench& b, int pulses) {
  int before = b.errors;
  for (int k = 0; k < pulses; ++k) {
    int kind = int(b.pick(0, 9)) < 6 ? 1 : 2;
    Load l = b.random_load(kind);
    if (b.pick(0, 9) == 0) {
      b.tick_load_found(l, false);
    } else {
      b.load(l);
    }
    const int full = kReportAfter + int(l.gate_width);
    int gap;
    switch (b.pick(0, 9)) {
      case 0:
      case 1: gap = int(b.pick(32, full - 1)); break;
      default: gap = int(b.pick(full, full + 500)); break;
    }
    b.run(gap);
  }
  b.run(2100);
  finish_case(b, "random_sets", before);
}

// Full-scale coefficients with the largest moments: every clamp is exercised
void case_saturation(Bench& b) {
  int before = b.errors;
  int64_t writes = b.saturating_writes;
  for (int k = 0; k < 4; ++k) {
    Load l = b.random_load(2);
    for (TbSlot& s : l.slot) {
      s.valid = true;
      for (int ch = 0; ch < kMaxChannels; ++ch) {
        s.c[size_t(ch)].re = (k & 1) ? 2147483647 : -2147483648LL;
        s.w0[size_t(ch)] = {131071, -131072};
      }
    }
    b.load(l);
    b.run(2100);
  }
  if (b.saturating_writes == writes) b.error("no saturating write in the saturation case");
  finish_case(b, "saturation", before);
}

// Every slot clamped in every segment of the longest gate, so the report
// count stops at 65,535
void case_report_limit(Bench& b) {
  int before = b.errors;
  Load l = b.random_load(2);
  l.gate_width = kLongGate;
  for (TbSlot& s : l.slot) {
    s.valid = true;
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      s.w0[size_t(ch)] = {131071, -131072};
      s.w1[size_t(ch)] = {-131072, 131071};
      s.c[size_t(ch)] = {2147483647, -2147483648LL};
    }
  }
  b.load(l);
  Load& loaded = b.loads.back();
  b.run(kReportAfter + int(l.gate_width) + 8);
  if (!loaded.reported || loaded.seen_report != 65535) {
    b.error("report count " + std::to_string(loaded.seen_report) + " did not stop at 65,535");
  }
  finish_case(b, "report_limit", before);
}

// A slot at the largest delay whose W1 clamps only after group 2,048: the
// report counts the clamped W1.re of every segment whose middle lies in the
// gate, and a one-clock gate counts none
void case_late_saturation(Bench& b) {
  int before = b.errors;
  const uint32_t gates[4] = {2048, 1, 2100, kLongGate};
  for (uint32_t gate : gates) {
    Load l;
    l.cpi = 0x0D5A;
    l.gate_width = gate;
    TbSlot& s = l.slot[0];
    s.valid = true;
    s.delay = kDelayMax;
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      s.w0[size_t(ch)] = {72, 0};
      s.w1[size_t(ch)] = {131000, 0};
      s.c[size_t(ch)].re = 3100000;
    }
    b.load(l);
    Load& loaded = b.loads.back();
    b.run(kReportAfter + int(gate) + 8);
    if (!loaded.reported || (gate == 1) != (loaded.seen_report == 0)) {
      b.error("late saturation, gate " + std::to_string(gate) + ": report count " +
              std::to_string(loaded.seen_report));
    }
  }
  finish_case(b, "late_saturation", before);
}

// Gates longer than the scene window, each played to its report
void case_long_gates(Bench& b) {
  int before = b.errors;
  for (int k = 0; k < 3; ++k) {
    Load l = b.random_load(2);
    l.gate_width = k == 0 ? kLongGate : uint32_t(b.pick(2049, kLongGate));
    b.load(l);
    b.run(kReportAfter + int(l.gate_width) + int(b.pick(0, 40)));
  }
  finish_case(b, "long_gates", before);
}

// Loads at the smallest spacing of the tap bank's markers, 32 clocks, so a
// pulse is cut short while its first results are still in the pipeline
void case_close_loads(Bench& b) {
  int before = b.errors;
  constexpr int kSpacing = 32;
  b.load(b.random_load(1));
  b.run(kSpacing - 1);
  b.load(b.random_load(1));
  b.run(kSpacing - 1);
  b.load(b.random_load(2));
  b.run(kSpacing + 4);
  b.load(b.random_load(1));
  b.run(kSpacing + kRotLead);
  b.load(b.random_load(2));
  b.run(kSpacing - 1);
  b.load(b.random_load(1));
  b.run(2100);
  finish_case(b, "close_loads", before);
}

// A pulse longer than 65,536 groups keeps its last segment
void case_long_pulse(Bench& b) {
  int before = b.errors;
  b.load(b.random_load(1));
  b.run(66000);
  b.load(b.random_load(0));
  b.run(2100);
  finish_case(b, "group_saturates", before);
}

// The same on delays 0 to 3, whose local time at the last segment passes
// the largest m2 in W, so m2 holds at that value
void case_long_pulse_near(Bench& b) {
  int before = b.errors;
  Load l = b.random_load(1);
  for (TbSlot& s : l.slot) s.delay = int(b.pick(0, 3));
  b.load(l);
  b.run(66000);
  b.load(b.random_load(0));
  b.run(2100);
  finish_case(b, "group_saturates_near", before);
}

// Reset mid-pulse stops the writes and drops the report, and a load in the
// first clock after reset is taken
// CW loads at random spacing: the old set's last results are written after
// each load, and the new set's base values are read in steps. The run ends
// with a gate close, and a close with no CW set open changes nothing.
void case_cw(Bench& b) {
  int before = b.errors;
  b.load(b.random_load(1));
  b.run(int(b.pick(300, 600)));
  b.close();
  b.run(int(b.pick(20, 60)));
  for (int k = 0; k < 12; ++k) {
    Load l = b.random_load(k % 3 == 2 ? 0 : 1);
    l.cw = true;
    l.offset = b.offset();
    b.load(l);
    b.run(int(b.pick(40, 700)));
  }
  b.close();
  b.run(2100);
  b.close();
  b.run(100);
  finish_case(b, "cw_loads", before);
}

// CW loads at both ends of the offset range and in between, on every delay
// style, so the local time starts negative, crosses zero and runs past the
// pulsed clamp at 2^19 - 1. A pulsed load between them must clamp again.
void case_cw_offsets(Bench& b) {
  int before = b.errors;
  const int ends[] = {kOffsetMin, kOffsetMax, -1, 0, kOffsetMin, kOffsetMax};
  for (int k = 0; k < 6; ++k) {
    Load l = b.cw_load(k % 2 ? 2 : 1, ends[k]);
    if (k < 2) {
      for (TbSlot& s : l.slot) s.delay = kDelayMax - int(b.pick(0, 8));
    }
    b.load(l);
    b.run(int(b.pick(200, 2600)));
  }
  b.load(b.random_load(1));
  b.run(int(b.pick(200, 600)));
  for (int k = 0; k < 12; ++k) {
    b.load(b.cw_load(int(b.pick(1, 2)), b.offset()));
    b.run(int(b.pick(40, 1200)));
  }
  b.close();
  b.run(2100);
  finish_case(b, "cw_offsets", before);
}

// A CW set at the largest offset and the smallest delays played past group
// 65,535, whose local time reaches 8 (65,535 + 511) + 15 in W
void case_cw_long(Bench& b) {
  int before = b.errors;
  Load l = b.cw_load(1, kOffsetMax);
  l.gate_width = 65535;
  for (TbSlot& s : l.slot) s.delay = int(b.pick(0, 3));
  b.load(l);
  b.run(66000);
  Load last = b.cw_load(2, kOffsetMin);
  b.load(last);
  b.run(66000);
  b.close();
  b.run(2100);
  finish_case(b, "cw_group_saturates", before);
}

// CW updates that outlast the counted segments of their played length, as a
// late trigger, a larger gate delay or a late stop makes them. Short lengths
// and small delays put that bound early, and wild sets clamp often. Every
// segment up to the next CW load counts, and the last sets of the runs
// here count up to the segments whose middle lies before their gate close,
// which comes up to 2,000 clocks after the played length.
void case_cw_tail(Bench& b) {
  int before = b.errors;
  const int64_t lates = b.late_writes;
  for (int run = 0; run < 3; ++run) {
    for (int k = 0; k < 6; ++k) {
      Load l = b.cw_load(k % 4 == 3 ? 1 : 2, b.offset());
      l.gate_width = uint32_t(b.pick(1, 300));
      for (TbSlot& s : l.slot) s.delay = int(b.pick(0, 4 * kSegmentClocks));
      b.load(l);
      const int played = int(l.gate_width) + kRotLead;
      b.run(std::max(32, played + int(b.pick(0, 2000))));
    }
    b.close();
    b.run(2100 + int(b.pick(0, 40)));
  }
  if (b.late_writes == lates) b.error("no counted saturating write past the played length");
  finish_case(b, "cw_tail", before);
}

void case_reset(Bench& b) {
  int before = b.errors;
  b.load(b.random_load(2));
  b.run(int(b.pick(100, 1500)));
  b.reset(int(b.pick(1, 4)));
  b.run(30);
  b.reset(2);
  b.load(b.random_load(1));
  b.run(2100);
  finish_case(b, "reset_mid_pulse", before);
}

// Every tap steps: up at instant 1, down at instant 2, several samples at
// once from instant 1 at the largest rates, and out of the window at both
// ends, where the members are counted as dropped up to 4,095
void case_steps_directed(Bench& b) {
  int before = b.errors;
  const int64_t offs_before = b.turn_offs_checked;
  Load l;
  l.cpi = 0x57E9;
  l.gate_width = 30000;
  const int crossings[kCopyTaps] = {1, 1, 2, 2, 0, 0, 1, 1};
  const int64_t rates[kCopyTaps] = {1000, 5 * kDriftOne / 2, -1000, -3 * kDriftOne, 7 * kDriftOne,
                                    -7 * kDriftOne, 2000, -2000};
  const int delays[kCopyTaps] = {100, 4000, 100, 4000, 1000, kDelayMax - 3, kDelayMax, 0};
  for (int t = 0; t < kCopyTaps; ++t) {
    TbSlot& s = l.slot[size_t(t)];
    s.valid = true;
    s.delay = delays[t];
    s.crossing = crossings[t];
    s.alpha = rates[t];
    s.members = t >= 6 ? kMembersMax : 10 * (t + 1);
    s.beta_ref = t * 20011 - 70000;
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      const size_t c = size_t(ch);
      s.w0[c] = {70000 - 9000 * t, 1000 * t};
      s.w1[c] = {60000, -50000 + 7000 * ch};
      s.c[c] = {(t & 1) ? -25421068 : 25421068, 1 << 20};
      s.b0[c] = {t == 5 ? 2147483647 : 8768047, -770599};
      s.b1[c] = {t == 5 ? 2147483647 : -56354821, 1 << 28};
    }
  }
  b.load(l);
  b.run(kReportAfter + int(l.gate_width) + 8);
  if (b.turn_offs_checked == offs_before) b.error("no tap was turned off");
  finish_case(b, "steps_directed", before);
}

// Random step sets on pulsed loads with long gates, each played to its
// report
void case_steps_pulsed(Bench& b, int pulses) {
  int before = b.errors;
  for (int k = 0; k < pulses; ++k) {
    const uint32_t gate = k == 0 ? kLongGate : uint32_t(b.pick(4000, kLongGate));
    Load l = b.step_load(gate);
    b.load(l);
    b.run(kReportAfter + int(gate) + int(b.pick(0, 60)));
  }
  finish_case(b, "steps_pulsed", before);
}

// Random step sets on CW loads of every offset and early window, each next
// load coming at a random clock after the end of the last step, so that some
// pulses are cut short and some reported whole
void case_steps_cw(Bench& b, int updates) {
  int before = b.errors;
  b.load(b.random_load(1));
  b.run(300);
  for (int k = 0; k < updates; ++k) {
    Load l = b.step_load(uint32_t(b.pick(20000, 65535)));
    l.cw = true;
    l.offset = b.offset();
    l.early = int(b.pick(0, 3)) == 0 ? 0 : int(b.pick(0, kEarlyMax));
    b.load(l);
    const int64_t end = Bench::steps_end(l);
    b.run(int(b.pick(std::max<int64_t>(end, 40), int64_t(l.gate_width) + 2100)));
  }
  b.close();
  b.run(2100);
  finish_case(b, "steps_cw", before);
}

// CW step sets each replaced by a CW update whose lead starts j clocks after
// the decision of instant 1: before it, in its clock, inside the 49 clocks
// that cancel it (also within the step window, so that some step updates
// are made in full), and after them. The next load follows the lead start
// by 35 clocks, as the switch does.
void case_steps_cancel(Bench& b) {
  int before = b.errors;
  const int64_t cancels_before = b.cancels;
  b.load(b.random_load(1));
  b.run(300);
  const int js[] = {-3, -1, 0, 1, 2, 14, 36, 37, 38, 39, 40, 41, 45, 46, 47, 48, 49, 50, 60, int(b.pick(3, 47))};
  for (int j : js) {
    Load l = b.step_load(65535);
    l.cw = true;
    l.offset = b.offset();
    l.early = 0;
    const int64_t load_clock = b.clock;
    b.load(l);
    const int64_t decision = load_clock + Bench::instant_group(l, 1) - kDecisionLead;
    b.run(int(decision + j - b.clock) - 1);
    b.cancel();
    b.run(34);
  }
  Load last = b.step_load(65535);
  last.cw = true;
  last.offset = b.offset();
  b.load(last);
  b.run(300);
  b.close();
  b.run(2100);
  if (b.cancels - cancels_before < 12) b.error("too few decisions cancelled");
  finish_case(b, "steps_cancel", before);
}

// A set with no rate or moment, after a moving set, in which one slot of
// zero amplitude crosses at instant 1: the copy is not still, and the step
// writes its tap's pending register
void case_steps_still_copy(Bench& b) {
  int before = b.errors;
  const int64_t pending_before = b.steps_checked;
  b.load(b.random_load(1));
  b.run(600);
  Load l = b.random_load(0);
  l.gate_width = kBuildM ? 20000 : 6000;
  TbSlot& s = l.slot[3];
  s.valid = true;
  s.delay = 100;
  s.crossing = 1;
  s.alpha = 3;
  s.members = 1;
  for (int ch = 0; ch < kMaxChannels; ++ch) {
    s.w0[size_t(ch)] = {0, 0};
    s.w1[size_t(ch)] = {0, 0};
  }
  b.load(l);
  b.run(kReportAfter + int(l.gate_width) + 8);
  if (b.steps_checked == pending_before) b.error("the crossing slot did not step");
  finish_case(b, "steps_still_copy", before);
}

// A pulsed set with the longest gate, whose last instant lies past group
// 65,535, where every tap keeps the last segment of its phase
void case_steps_group_saturates(Bench& b) {
  int before = b.errors;
  Load l = b.step_load(65535);
  // The crossing instant leaves the accumulator at 2^25, and the rate adds
  // the other half sample exactly at the last instant, group 65,536
  const int last = int((kGroupMax + 1) / kInstantGroups);
  const int crossing = kBuildM ? last - 1 : last / 2;
  for (TbSlot& s : l.slot) {
    s.valid = true;
    s.crossing = crossing;
    s.alpha = (s.alpha < 0 ? -1 : 1) * (kDriftHalf / (last - crossing));
    s.delay = int(b.pick(100, kDelayMax - 100));
  }
  const int64_t late_before = b.late_steps;
  b.load(l);
  b.run(kReportAfter + int(l.gate_width) + 8);
  if (b.late_steps == late_before) b.error("no step past group 65,535");
  finish_case(b, "steps_group_saturates", before);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  }
  std::printf("prt_tap_rotator unit testbench, build %s, seed %llu\n", kBuildM ? "M" : "W",
              (unsigned long long)seed);
  Bench b(seed);
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]) == "+trace") b.trace = true;
  }
  b.reset(4);
  b.run(50);

  case_still(b);
  case_directed(b);
  case_random(b, 40);
  case_saturation(b);
  case_long_pulse(b);
  case_long_pulse_near(b);
  case_reset(b);
  case_close_loads(b);
  case_late_saturation(b);
  case_report_limit(b);
  case_long_gates(b);
  case_cw(b);
  case_cw_offsets(b);
  case_cw_long(b);
  case_cw_tail(b);
  case_steps_directed(b);
  case_steps_still_copy(b);
  case_steps_pulsed(b, 6);
  case_steps_cw(b, 8);
  case_steps_group_saturates(b);
  case_steps_cancel(b);

  std::printf("%lld writes checked, %lld with counted saturations, %lld of them past the played length, %lld "
              "reports\n",
              (long long)b.writes_checked, (long long)b.saturating_writes, (long long)b.late_writes,
              (long long)b.reports_checked);
  std::printf("%lld decisions, %lld steps (%lld of more than one sample), %lld taps turned off, "
              "%lld saturations of step updates, %lld held writes inverted\n",
              (long long)b.decisions_checked, (long long)b.steps_checked, (long long)b.multi_steps,
              (long long)b.turn_offs_checked, (long long)b.step_saturations, (long long)b.inverted_writes);
  int passed = 0;
  int failed = 0;
  for (const Result& r : results) (r.pass ? passed : failed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
