// =============================================================================
// tb_rotator.cpp : prt_tap_rotator against the bit-true rotator
// =============================================================================

#include <verilated.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vprt_tap_rotator.h"
#include "prt_cw.h"
#include "prt_model.h"
#include "prt_rotator.h"

#ifndef ROTATOR_BUILD_M
#define ROTATOR_BUILD_M 0
#endif

using namespace prt;

namespace {

// =============================================================================
// Constants of the Tap Bank specification
// =============================================================================

constexpr Build kBuild = ROTATOR_BUILD_M ? Build::M : Build::W;
constexpr int kChannels = ROTATOR_BUILD_M ? 4 : 1;
constexpr int kCopyTaps = 8;
constexpr int kRotLead = 14;
constexpr int kRotDepth = 10;
constexpr int kReportAfter = kRotLead + 2049;
constexpr uint32_t kLongGate = 30000;
constexpr int kDelayMax = ROTATOR_BUILD_M ? 2046 : 8190;
constexpr int kOffsetMin = -512;
constexpr int kOffsetMax = 511;
constexpr uint32_t kOffsetMask = (1u << 10) - 1;

// slot_t field positions, from bit 0
constexpr int kCoefBits = 36;
constexpr int kMomentBits = 64;
constexpr int kW0At = 0;
constexpr int kW1At = kW0At + kMaxChannels * kCoefBits;
constexpr int kCAt = kW1At + kMaxChannels * kCoefBits;
constexpr int kB0At = kCAt + kMaxChannels * kMomentBits;
constexpr int kB1At = kB0At + kMaxChannels * kMomentBits;
constexpr int kBetaAt = kB1At + kMaxChannels * kMomentBits;
constexpr int kDelayAt = kBetaAt + kBetaW;
constexpr int kValidAt = kDelayAt + 13;
constexpr int kSlotBits = kValidAt + 1;

// =============================================================================
// Bit packing
// =============================================================================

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

template <class Wide>
void pack_slot(Wide& w, int tap, const Slot& s) {
  const int base = tap * kSlotBits;
  for (int ch = 0; ch < kMaxChannels; ++ch) {
    const size_t c = size_t(ch);
    set_bits(w, base + kW0At + ch * kCoefBits, 18, uint64_t(int64_t(s.w0[c].re)));
    set_bits(w, base + kW0At + ch * kCoefBits + 18, 18, uint64_t(int64_t(s.w0[c].im)));
    set_bits(w, base + kW1At + ch * kCoefBits, 18, uint64_t(int64_t(s.w1[c].re)));
    set_bits(w, base + kW1At + ch * kCoefBits + 18, 18, uint64_t(int64_t(s.w1[c].im)));
    const Moment* moments[3] = {&s.c[c], &s.b0[c], &s.b1[c]};
    const int at[3] = {kCAt, kB0At, kB1At};
    for (int k = 0; k < 3; ++k) {
      set_bits(w, base + at[k] + ch * kMomentBits, 32, uint64_t(moments[k]->re));
      set_bits(w, base + at[k] + ch * kMomentBits + 32, 32, uint64_t(moments[k]->im));
    }
  }
  set_bits(w, base + kBetaAt, kBetaW, uint64_t(int64_t(s.beta_ref)));
  set_bits(w, base + kDelayAt, 13, uint64_t(s.delay));
  set_bits(w, base + kValidAt, 1, s.valid ? 1 : 0);
}

// =============================================================================
// Bench
// =============================================================================

struct Load {
  int64_t clock = 0;
  uint32_t cpi = 0;
  uint32_t gate_width = 2048;
  std::array<Slot, kCopyTaps> slot{};
  int64_t next = -1;  // clock of the next load, -1 while none
  bool next_cw = false;  // the next load is a CW load
  bool cw = false;     // a CW load lets the previous set's last updates finish
  int offset = 0;      // trigger offset of a CW update, read with the load
  int64_t close = -1;  // clock of the gate close of a CW set, -1 while none
  uint32_t expected_report = 0;
  bool reported = false;
  uint32_t seen_report = 0;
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

  // Loads since the last reset, and the expected o_saturations of each clock
  std::deque<Load> loads;
  std::deque<std::pair<int64_t, uint32_t>> saturation_by_clock;
  int64_t reset_edge = -1;
  int64_t saturation_sum_window = 0;

  explicit Bench(uint64_t seed) : rng(seed) {
    dut = new Vprt_tap_rotator;
    dut->i_clk = 0;
    dut->i_rst_n = 0;
    dut->i_load = 0;
    dut->i_cw = 0;
    dut->i_close = 0;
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

  // A set whose valid slots have no rate or moment in the unit's channels is
  // written once per tap
  static bool still(const Load& l) {
    for (const Slot& s : l.slot) {
      if (!s.valid) continue;
      if (s.beta_ref != 0) return false;
      for (int ch = 0; ch < kChannels; ++ch) {
        const size_t c = size_t(ch);
        const Moment* m[3] = {&s.c[c], &s.b0[c], &s.b1[c]};
        for (const Moment* x : m) {
          if (x->re != 0 || x->im != 0) return false;
        }
      }
    }
    return true;
  }

  // Expected writes of the clock, from the latest load before it. The
  // results of the previous set issued up to a CW load are still written in
  // the ROT_DEPTH clocks after it (Tap Bank specification, section 12.7).
  void check_outputs() {
    const Load* governing = nullptr;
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
        start = nominal < 0 ? nominal : segment_start(std::min<int64_t>(nominal, kGroupMax), phase);
      }
      bool seen_write = (dut->o_write >> tap) & 1;
      if (seen_write != expect_write) {
        char text[160];
        std::snprintf(text, sizeof text, "tap %d write strobe %d, expected %d (load at %lld)", tap, int(seen_write),
                      int(expect_write), governing ? (long long)governing->clock : -1LL);
        error(text);
        continue;
      }
      if (!expect_write) continue;

      // Signed local time with the offset for a CW set, clamped for a pulsed one
      const Slot& slot = governing->slot[size_t(tap)];
      const int64_t m2 = governing->cw ? cw_segment_time(start, slot.delay, governing->offset, kBuild)
                                       : int64_t(segment_time(start, slot.delay, kBuild));
      RotatedSlot r = rotate_slot(slot, m2, governing->gate_width, kBuild);
      ++writes_checked;
      // A CW set counts every segment issued up to its gate close, and
      // after it the segments whose middle lies before the close group
      const bool in_played = segment_counted(start, slot.delay, governing->gate_width, kBuild);
      bool in_bound = in_played;
      if (governing->cw) {
        const int64_t issued = clock - kRotDepth;
        in_bound = governing->close < 0 || issued <= governing->close ||
                   segment_counted(start, slot.delay, close_gate(*governing), kBuild);
      }
      if (slot.valid && in_bound) {
        counted += uint32_t(r.saturations);
        if (r.saturations) ++saturating_writes;
        if (r.saturations && !in_played) ++late_writes;
      }
      for (int ch = 0; ch < kChannels; ++ch) {
        const int at = (tap * kChannels + ch) * kCoefBits;
        int32_t w0_re = int32_t(sign_extend(get_bits(dut->o_w0, at, 18), 18));
        int32_t w0_im = int32_t(sign_extend(get_bits(dut->o_w0, at + 18, 18), 18));
        int32_t w1_re = int32_t(sign_extend(get_bits(dut->o_w1, at, 18), 18));
        int32_t w1_im = int32_t(sign_extend(get_bits(dut->o_w1, at + 18, 18), 18));
        const Coef& e0 = r.w0[size_t(ch)];
        const Coef& e1 = r.w1[size_t(ch)];
        if (w0_re != e0.re || w0_im != e0.im || w1_re != e1.re || w1_im != e1.im) {
          char text[320];
          std::snprintf(text, sizeof text,
                        "tap %d channel %d segment %lld (m2 %lld, delay %d, beta_ref %d): W0 (%d, %d) W1 (%d, %d), "
                        "expected W0 (%d, %d) W1 (%d, %d)",
                        tap, ch, (long long)start, (long long)m2, slot.delay,
                        slot.beta_ref, w0_re, w0_im, w1_re, w1_im, e0.re, e0.im, e1.re, e1.im);
          error(text);
          if (case_errors == 1) {
            std::printf("  base W0 (%d, %d) W1 (%d, %d) C (%lld, %lld) B0 (%lld, %lld) B1 (%lld, %lld)\n",
                        slot.w0[size_t(ch)].re, slot.w0[size_t(ch)].im, slot.w1[size_t(ch)].re,
                        slot.w1[size_t(ch)].im, (long long)slot.c[size_t(ch)].re, (long long)slot.c[size_t(ch)].im,
                        (long long)slot.b0[size_t(ch)].re, (long long)slot.b0[size_t(ch)].im,
                        (long long)slot.b1[size_t(ch)].re, (long long)slot.b1[size_t(ch)].im);
          }
        }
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
    uint64_t report = dut->o_report;
    bool valid = (report >> 32) & 1;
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
    uint32_t cpi = uint32_t((report >> 16) & 0xFFFF);
    uint32_t count = uint32_t(report & 0xFFFF);
    uint32_t expected = std::min<uint32_t>(due->expected_report, 65535);
    due->seen_report = count;
    if (cpi != due->cpi || count != expected) {
      char text[160];
      std::snprintf(text, sizeof text, "report CPI %u count %u, expected CPI %u count %u (load at %lld)", cpi, count,
                    due->cpi, expected, (long long)due->clock);
      error(text);
    }
  }

  // Close group of a CW set, counted from its marker (the clock before the
  // load) and held at the last group
  static uint32_t close_gate(const Load& l) {
    return uint32_t(std::min<int64_t>(l.close - l.clock + 1, kGroupMax));
  }

  // One clock: drive, read the outputs of the clock, then the rising edge
  void tick(bool load = false, const Load* pending = nullptr, bool reset = false, bool close = false) {
    dut->i_rst_n = reset ? 0 : 1;
    dut->i_load = load ? 1 : 0;
    dut->i_close = close ? 1 : 0;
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
      for (int t = 0; t < kCopyTaps; ++t) pack_slot(dut->i_slot, t, held->slot[size_t(t)]);
    } else if (load) {
      dut->i_found = 1;
      dut->i_cpi = pending->cpi;
      dut->i_gate_width = pending->gate_width;
      for (int t = 0; t < kCopyTaps; ++t) pack_slot(dut->i_slot, t, pending->slot[size_t(t)]);
    } else {
      // Loose inputs outside the load clock, which the unit must not read
      dut->i_found = rng() & 1;
      dut->i_cpi = uint32_t(rng());
      dut->i_gate_width = uint32_t(rng());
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
      l.clock = clock;
      loads.push_back(l);
      while (loads.size() > 4 && loads.front().reported) loads.pop_front();
    }
    dut->i_clk = 1;
    dut->eval();
    ++clock;
  }

  void run(int clocks) {
    for (int i = 0; i < clocks; ++i) tick();
  }

  void reset(int clocks) {
    for (int i = 0; i < clocks; ++i) tick(false, nullptr, true);
  }

  // The group of a CW run's gate close reaches the tap bank
  void close() {
    if (trace) std::printf("close at clock %lld\n", (long long)clock);
    tick(false, nullptr, false, true);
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
      Slot& s = l.slot[size_t(t)];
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
  void tick_load_found(Load& l, bool found) {
    Load expected = l;
    if (!found) {
      for (Slot& s : expected.slot) s.valid = false;
    }
    dut->i_rst_n = 1;
    dut->i_load = 1;
    dut->i_close = 0;
    dut->i_found = found ? 1 : 0;
    dut->i_cpi = l.cpi;
    dut->i_gate_width = l.gate_width;
    dut->i_offset = uint32_t(rng()) & kOffsetMask;
    for (int t = 0; t < kCopyTaps; ++t) pack_slot(dut->i_slot, t, l.slot[size_t(t)]);
    dut->i_clk = 0;
    dut->eval();
    check_outputs();
    if (!loads.empty()) {
      loads.back().next = clock;
      loads.back().next_cw = expected.cw;
    }
    expected.clock = clock;
    loads.push_back(expected);
    while (loads.size() > 4 && loads.front().reported) loads.pop_front();
    dut->i_clk = 1;
    dut->eval();
    ++clock;
  }

  void load(const Load& l) {
    if (trace) std::printf("load at clock %lld\n", (long long)clock);
    tick(true, &l);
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
    Slot& s = l.slot[size_t(t)];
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
    Slot& s = l.slot[size_t(t)];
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
    for (Slot& s : l.slot) {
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
  for (Slot& s : l.slot) {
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
    Slot& s = l.slot[0];
    s.valid = true;
    s.delay = kDelayMax;
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      s.w0[size_t(ch)] = {72, 0};
      s.w1[size_t(ch)] = {131000, 0};
      s.c[size_t(ch)].re = 3100000;
    }
    CoefSet set;
    set.present = true;
    set.slot[0] = s;
    const uint32_t expected = uint32_t(rotator_saturations(set, gate, kBuild));
    if ((gate == 1) != (expected == 0)) b.error("late saturation case: model count " + std::to_string(expected));

    b.load(l);
    Load& loaded = b.loads.back();
    b.run(kReportAfter + int(gate) + 8);
    if (!loaded.reported || loaded.seen_report != expected) {
      b.error("late saturation, gate " + std::to_string(gate) + ": report count " +
              std::to_string(loaded.seen_report) + ", expected " + std::to_string(expected));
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
  for (Slot& s : l.slot) s.delay = int(b.pick(0, 3));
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
      for (Slot& s : l.slot) s.delay = kDelayMax - int(b.pick(0, 8));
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
  for (Slot& s : l.slot) s.delay = int(b.pick(0, 3));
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
      for (Slot& s : l.slot) s.delay = int(b.pick(0, 4 * kSegmentClocks));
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

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  }
  std::printf("prt_tap_rotator unit testbench, build %s, seed %llu\n", ROTATOR_BUILD_M ? "M" : "W",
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

  std::printf("%lld writes checked, %lld with counted saturations, %lld of them past the played length, %lld "
              "reports\n",
              (long long)b.writes_checked, (long long)b.saturating_writes, (long long)b.late_writes,
              (long long)b.reports_checked);
  int passed = 0;
  int failed = 0;
  for (const Result& r : results) (r.pass ? passed : failed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
