// =============================================================================
// prt_rotator.cpp : bit-true coefficient rotator of the tap bank
// =============================================================================

#include "prt_rotator.h"

#include <algorithm>
#include <cmath>

namespace prt {

namespace {

// =============================================================================
// Constants of the Tap Bank specification
// =============================================================================

constexpr uint32_t kThetaMask = (uint32_t(1) << 24) - 1;
constexpr int64_t kTwoPiQ16 = 411775;
constexpr int64_t kPiQ16 = 205887;
constexpr int kOperandW = 24;

struct Table {
  std::array<int32_t, kRotatorTableSize> cos{};
  std::array<int32_t, kRotatorTableSize> sin{};

  // std::llround rounds halves away from zero, as the table asks
  Table() {
    for (int k = 0; k < kRotatorTableSize; ++k) {
      double angle = 2.0 * M_PI * k / kRotatorTableSize;
      cos[size_t(k)] = int32_t(std::llround(std::ldexp(std::cos(angle), 20)));
      sin[size_t(k)] = int32_t(std::llround(std::ldexp(std::sin(angle), 20)));
    }
  }
};

const Table& table() {
  static const Table t;
  return t;
}

int64_t clamp(int64_t value, int bits, bool* hit) {
  bool changed = false;
  int64_t r = sat_signed(value, bits, &changed);
  *hit = *hit || changed;
  return r;
}

}  // namespace

bool Slot::moving() const {
  if (beta_ref != 0) return true;
  for (int ch = 0; ch < kMaxChannels; ++ch) {
    const Moment* m[3] = {&c[size_t(ch)], &b0[size_t(ch)], &b1[size_t(ch)]};
    for (const Moment* x : m) {
      if (x->re != 0 || x->im != 0) return true;
    }
  }
  return false;
}

// =============================================================================
// Arithmetic steps
// =============================================================================

int32_t rotator_cos_table(int k) { return table().cos[size_t(k & (kRotatorTableSize - 1))]; }
int32_t rotator_sin_table(int k) { return table().sin[size_t(k & (kRotatorTableSize - 1))]; }

RotatorPhase rotator_phase(int32_t beta_ref, int64_t m2) {
  RotatorPhase p;
  int64_t product = int64_t(beta_ref) * int64_t(m2);
  p.theta = uint32_t((product + (int64_t(1) << 10)) >> 11) & kThetaMask;
  int64_t rounded = int64_t(p.theta) + (int64_t(1) << 13);
  int k = int((rounded >> 14) & (kRotatorTableSize - 1));
  int64_t delta = (rounded & ((int64_t(1) << 14) - 1)) - (int64_t(1) << 13);
  int64_t e = (delta * kTwoPiQ16 + (int64_t(1) << 7)) >> 8;
  int64_t ct = table().cos[size_t(k)];
  int64_t st = table().sin[size_t(k)];
  p.cos = ct - ((st * e + (int64_t(1) << 31)) >> 32);
  p.sin = st + ((ct * e + (int64_t(1) << 31)) >> 32);
  return p;
}

int64_t rotator_time_factor(int64_t m2) { return (int64_t(m2) * kPiQ16 + (int64_t(1) << 11)) >> 12; }

int64_t segment_start(int64_t group, int phase) {
  int64_t g = std::min<int64_t>(std::max<int64_t>(group, 0), kGroupMax);
  return g - ((g + phase) & (kSegmentClocks - 1));
}

uint32_t segment_time(int64_t start, int delay, Build build) {
  const int64_t s = samples_per_clock(build);
  int64_t m2 = 2 * s * start + 4 * s - 1 - 2 * int64_t(delay);
  return uint32_t(std::min<int64_t>(std::max<int64_t>(m2, 0), kLocalTimeMax));
}

int32_t moment_time(int64_t m2, uint32_t gate_width, Build build) {
  return int32_t(int64_t(m2) - int64_t(samples_per_clock(build)) * int64_t(gate_width));
}

RotatedSlot rotate_slot(const Slot& slot, int64_t m2, uint32_t gate_width, Build build) {
  RotatedSlot r;
  if (!slot.valid) return r;
  const RotatorPhase p = rotator_phase(slot.beta_ref, m2);
  const int64_t m_pi = rotator_time_factor(m2);
  const int64_t t2 = moment_time(m2, gate_width, build);
  auto round_shift = [](int64_t value, int shift) { return (value + (int64_t(1) << (shift - 1))) >> shift; };
  // A component counts once when its clamp24, its clamp18 or both change it
  auto turn = [&](int64_t re, int64_t im, bool re_hit, bool im_hit, Coef* out) {
    out->re = int32_t(clamp(round_shift(re * p.cos + im * p.sin, 24), kCoefW, &re_hit));
    out->im = int32_t(clamp(round_shift(im * p.cos - re * p.sin, 24), kCoefW, &im_hit));
    r.saturations += int(re_hit) + int(im_hit);
  };
  for (int ch = 0; ch < channels(build); ++ch) {
    const size_t c = size_t(ch);
    const int64_t mc_re = round_shift(t2 * slot.c[c].re, 20);
    const int64_t mc_im = round_shift(t2 * slot.c[c].im, 20);
    const int64_t pb0_re = round_shift(m_pi * slot.b0[c].re, 31);
    const int64_t pb0_im = round_shift(m_pi * slot.b0[c].im, 31);
    const int64_t pb1_re = round_shift(m_pi * slot.b1[c].re, 31);
    const int64_t pb1_im = round_shift(m_pi * slot.b1[c].im, 31);

    // Operands in 2^-21 of full scale
    bool hit[4] = {false, false, false, false};
    int64_t p0_re = clamp(16 * int64_t(slot.w0[c].re) - mc_re + pb0_im, kOperandW, &hit[0]);
    int64_t p0_im = clamp(16 * int64_t(slot.w0[c].im) - mc_im - pb0_re, kOperandW, &hit[1]);
    int64_t p1_re = clamp(16 * int64_t(slot.w1[c].re) + mc_re + pb1_im, kOperandW, &hit[2]);
    int64_t p1_im = clamp(16 * int64_t(slot.w1[c].im) + mc_im - pb1_re, kOperandW, &hit[3]);

    turn(p0_re, p0_im, hit[0], hit[1], &r.w0[c]);
    turn(p1_re, p1_im, hit[2], hit[3], &r.w1[c]);
  }
  return r;
}

RotatedSlot tap_coefficients(const CoefSet& set, int tap, int64_t group, uint32_t gate_width, Build build) {
  if (!set.present) return RotatedSlot{};
  const Slot& slot = set.slot[size_t(tap)];
  int64_t start = segment_start(group, tap % kSegmentClocks);
  return rotate_slot(slot, segment_time(start, slot.delay, build), gate_width, build);
}

// =============================================================================
// Saturation counts
// =============================================================================

bool segment_counted(int64_t start, int delay, uint32_t gate_width, Build build) {
  const int64_t s = samples_per_clock(build);
  return 2 * s * start + 4 * s - 1 - 2 * int64_t(delay) < 2 * s * int64_t(gate_width);
}

int rotator_saturations(const CoefSet& set, uint32_t gate_width, Build build, int64_t next_load) {
  if (!set.present) return 0;

  // Segment a is written kRotatorLead + a clocks after the load, and the
  // write in the clock of the next load still counts
  const int64_t written = next_load == kNoNextLoad ? kGroupMax : next_load - kRotatorLead;

  int64_t count = 0;
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = set.slot[size_t(tap)];
    if (!slot.valid || !slot.moving()) continue;
    const int phase = tap % kSegmentClocks;
    const int64_t last = std::min(segment_start(kGroupMax, phase), written);
    for (int64_t start = segment_start(0, phase);
         start <= last && segment_counted(start, slot.delay, gate_width, build); start += kSegmentClocks) {
      count += rotate_slot(slot, segment_time(start, slot.delay, build), gate_width, build).saturations;
    }
  }
  return int(std::min<int64_t>(count, 65535));
}

uint32_t record_coef_saturations(const std::vector<int>& set_saturations,
                                 const std::vector<int>& rotator_saturations) {
  int64_t sum = 0;
  for (int n : set_saturations) sum += n;
  for (int n : rotator_saturations) sum += n;
  return uint32_t(std::min<int64_t>(sum, 65535));
}

uint32_t coef_sat_events(const std::vector<int>& set_saturations, const std::vector<int>& rotator_saturations) {
  uint32_t events = 0;
  for (int n : set_saturations) events += n != 0;
  for (int n : rotator_saturations) events += n != 0;
  return events;
}

}  // namespace prt
