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

int64_t moment_time(int64_t m2, int64_t origin, bool pulsed) { return pulsed && m2 == 0 ? 0 : m2 - origin; }

TapBase tap_base(const Slot& slot) {
  TapBase base;
  if (!slot.valid) return base;
  base.valid = true;
  base.delay = slot.delay;
  base.beta_ref = slot.beta_ref;
  for (int ch = 0; ch < kMaxChannels; ++ch) {
    const size_t c = size_t(ch);
    base.w0[c] = {16 * int64_t(slot.w0[c].re), 16 * int64_t(slot.w0[c].im)};
    base.w1[c] = {16 * int64_t(slot.w1[c].re), 16 * int64_t(slot.w1[c].im)};
    base.c[c] = slot.c[c];
    base.b0[c] = slot.b0[c];
    base.b1[c] = slot.b1[c];
  }
  return base;
}

namespace {

int64_t round_shift(int64_t value, int shift) { return (value + (int64_t(1) << (shift - 1))) >> shift; }

// Operands P0 and P1 of one channel, with a clamp24 flag per component in
// the order P0.re, P0.im, P1.re, P1.im
void operands(const TapBase& base, size_t c, int64_t t2, int64_t m_pi, Operand* p0, Operand* p1,
              std::array<bool, 4>* hit) {
  const int64_t mc_re = round_shift(t2 * base.c[c].re, 20);
  const int64_t mc_im = round_shift(t2 * base.c[c].im, 20);
  const int64_t pb0_re = round_shift(m_pi * base.b0[c].re, 31);
  const int64_t pb0_im = round_shift(m_pi * base.b0[c].im, 31);
  const int64_t pb1_re = round_shift(m_pi * base.b1[c].re, 31);
  const int64_t pb1_im = round_shift(m_pi * base.b1[c].im, 31);
  p0->re = clamp(base.w0[c].re - mc_re + pb0_im, kOperandW, &(*hit)[0]);
  p0->im = clamp(base.w0[c].im - mc_im - pb0_re, kOperandW, &(*hit)[1]);
  p1->re = clamp(base.w1[c].re + mc_re + pb1_im, kOperandW, &(*hit)[2]);
  p1->im = clamp(base.w1[c].im + mc_im - pb1_re, kOperandW, &(*hit)[3]);
}

// P * e^(-j*2*pi*theta), rounded and clamped to 18 bits; a component counts
// once when any of its flags or its clamp18 is set
Coef turn(const Operand& p, const RotatorPhase& phase, bool re_hit, bool im_hit, int* saturations) {
  Coef out;
  out.re = int32_t(clamp(round_shift(p.re * phase.cos + p.im * phase.sin, 24), kCoefW, &re_hit));
  out.im = int32_t(clamp(round_shift(p.im * phase.cos - p.re * phase.sin, 24), kCoefW, &im_hit));
  *saturations += int(re_hit) + int(im_hit);
  return out;
}

// turn() with the flag of each component kept, for the inverse of a held tap
Coef turn_flagged(const Operand& p, const RotatorPhase& phase, bool* re_hit, bool* im_hit) {
  Coef out;
  out.re = int32_t(clamp(round_shift(p.re * phase.cos + p.im * phase.sin, 24), kCoefW, re_hit));
  out.im = int32_t(clamp(round_shift(p.im * phase.cos - p.re * phase.sin, 24), kCoefW, im_hit));
  return out;
}

// Inverse step transform of one channel of a held tap's result, with the
// forward flags in hit (W0.re, W0.im, W1.re, W1.im); a component counts
// once for all its clamps
void held_inverse(Coef* w0, Coef* w1, int64_t factor, std::array<bool, 4> hit, int* saturations) {
  const int64_t sum_re = int64_t(w0->re) + w1->re;
  const int64_t sum_im = int64_t(w0->im) + w1->im;
  w0->re = int32_t(clamp(w0->re - factor * sum_re, kCoefW, &hit[0]));
  w0->im = int32_t(clamp(w0->im - factor * sum_im, kCoefW, &hit[1]));
  w1->re = int32_t(clamp(w1->re + factor * sum_re, kCoefW, &hit[2]));
  w1->im = int32_t(clamp(w1->im + factor * sum_im, kCoefW, &hit[3]));
  for (bool h : hit) *saturations += int(h);
}

}  // namespace

RotatedSlot rotate_base(const TapBase& base, int64_t m2, bool pulsed, Build build) {
  RotatedSlot r;
  if (!base.valid) return r;
  const RotatorPhase phase = rotator_phase(base.beta_ref, m2);
  const int64_t t2 = moment_time(m2, base.origin, pulsed);
  const int64_t m_pi = rotator_time_factor(t2);
  for (int ch = 0; ch < channels(build); ++ch) {
    const size_t c = size_t(ch);
    Operand p0, p1;
    std::array<bool, 4> hit{};
    operands(base, c, t2, m_pi, &p0, &p1, &hit);
    r.w0[c] = turn(p0, phase, hit[0], hit[1], &r.saturations);
    r.w1[c] = turn(p1, phase, hit[2], hit[3], &r.saturations);
  }
  return r;
}

StepUpdate step_update(const TapBase& base, int64_t m2, int count, int direction, bool pulsed, Build build,
                       bool held) {
  StepUpdate u;
  u.next = base;
  if (!base.valid) return u;
  const int64_t factor = int64_t(direction) * count;
  const RotatorPhase phase = rotator_phase(base.beta_ref, m2);
  const int64_t t2 = moment_time(m2, base.origin, pulsed);
  const int64_t m_pi = rotator_time_factor(t2);
  for (int ch = 0; ch < channels(build); ++ch) {
    const size_t c = size_t(ch);
    Operand p0, p1;
    std::array<bool, 4> hit{};
    operands(base, c, t2, m_pi, &p0, &p1, &hit);

    // Operands on the new sample pair
    const int64_t sum_re = p0.re + p1.re;
    const int64_t sum_im = p0.im + p1.im;
    Operand q0, q1;
    q0.re = clamp(p0.re + factor * sum_re, kOperandW, &hit[0]);
    q0.im = clamp(p0.im + factor * sum_im, kOperandW, &hit[1]);
    q1.re = clamp(p1.re - factor * sum_re, kOperandW, &hit[2]);
    q1.im = clamp(p1.im - factor * sum_im, kOperandW, &hit[3]);
    if (held) {
      Coef w0 = turn_flagged(q0, phase, &hit[0], &hit[1]);
      Coef w1 = turn_flagged(q1, phase, &hit[2], &hit[3]);
      held_inverse(&w0, &w1, factor, hit, &u.coefficients.saturations);
      u.coefficients.w0[c] = w0;
      u.coefficients.w1[c] = w1;
    } else {
      u.coefficients.w0[c] = turn(q0, phase, hit[0], hit[1], &u.coefficients.saturations);
      u.coefficients.w1[c] = turn(q1, phase, hit[2], hit[3], &u.coefficients.saturations);
    }

    // Re-base, with the phase moments transformed alike
    u.next.w0[c] = q0;
    u.next.w1[c] = q1;
    const Moment& b0 = base.b0[c];
    const Moment& b1 = base.b1[c];
    bool moment_hit[4] = {false, false, false, false};
    u.next.b0[c].re = sat_signed(b0.re + factor * (b0.re + b1.re), kMomentW, &moment_hit[0]);
    u.next.b0[c].im = sat_signed(b0.im + factor * (b0.im + b1.im), kMomentW, &moment_hit[1]);
    u.next.b1[c].re = sat_signed(b1.re - factor * (b0.re + b1.re), kMomentW, &moment_hit[2]);
    u.next.b1[c].im = sat_signed(b1.im - factor * (b0.im + b1.im), kMomentW, &moment_hit[3]);
    for (bool h : moment_hit) u.coefficients.saturations += int(h);
  }
  u.next.delay = base.delay + int(factor);
  u.next.origin = m2 - 2 * factor;
  return u;
}

RotatedSlot rotate_held(const TapBase& base, int64_t m2, bool pulsed, Build build, int64_t factor) {
  RotatedSlot r;
  if (!base.valid) return r;
  const RotatorPhase phase = rotator_phase(base.beta_ref, m2);
  const int64_t t2 = moment_time(m2, base.origin, pulsed);
  const int64_t m_pi = rotator_time_factor(t2);
  for (int ch = 0; ch < channels(build); ++ch) {
    const size_t c = size_t(ch);
    Operand p0, p1;
    std::array<bool, 4> hit{};
    operands(base, c, t2, m_pi, &p0, &p1, &hit);
    Coef w0 = turn_flagged(p0, phase, &hit[0], &hit[1]);
    Coef w1 = turn_flagged(p1, phase, &hit[2], &hit[3]);
    held_inverse(&w0, &w1, factor, hit, &r.saturations);
    r.w0[c] = w0;
    r.w1[c] = w1;
  }
  return r;
}

// =============================================================================
// Step instants
// =============================================================================

StepTiming step_timing(const Scene& scene, int offset) {
  StepTiming t;
  t.cw = scene.cw_mode;
  t.offset = scene.cw_mode ? offset : 0;
  t.played = scene.cw_mode ? scene.pri : scene.gate_width;
  t.early = scene.cw_mode && !scene.update_internal ? scene.early : 0;
  return t;
}

int64_t step_interval(Build build) { return kStepSamples / samples_per_clock(build); }

int64_t step_group(int instant, int offset, Build build) { return int64_t(instant) * step_interval(build) - offset; }

// Clocks of a step and of a CW switch from their groups: the decision of
// instant i at n_i - 35, the issue of the step update at n_i + 5 less the
// segment phase, the exchange at n_i + 14, the last lead start that holds
// the step at n_i + 12, the lead start at n0' - 34
constexpr int64_t kStepDecisionClocks = 35;
constexpr int64_t kStepIssueClocks = 5;
constexpr int64_t kStepExchangeClocks = 14;
constexpr int64_t kStepHoldClocks = 12;
constexpr int64_t kLeadStartClocks = kCwLeadClocks - kStepExchangeClocks;

bool step_skipped(int64_t group, const StepTiming& timing) {
  if (timing.cw) {
    if (group >= int64_t(timing.played) - int64_t(timing.early) - kGuardClocks) return true;
    if (timing.next_switch == kNoNextSwitch) return false;
    return group - kStepDecisionClocks >= timing.next_switch - kLeadStartClocks || group >= timing.next_switch;
  }
  return group >= int64_t(timing.played) + kWindowClocks;
}

bool step_held(int64_t group, const StepTiming& timing) {
  return timing.cw && timing.next_switch != kNoNextSwitch &&
         group + kStepHoldClocks >= timing.next_switch - kLeadStartClocks;
}

StepPlan step_plan(const CoefSet& set, Build build, const StepTiming& timing) {
  StepPlan plan;
  for (int i = 1; !step_skipped(step_group(i, timing.offset, build), timing); ++i) {
    plan.instants.push_back(step_group(i, timing.offset, build));
  }
  if (!set.present) return plan;

  // Drift accumulator A in 2^-26 sample
  constexpr int64_t kHalf = int64_t(1) << 25;
  constexpr int64_t kOne = int64_t(1) << 26;
  const int delay_max = tap_delay_max(build);
  int64_t members = 0;
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = set.slot[size_t(tap)];
    if (!slot.stepping()) continue;
    const int direction = slot.alpha >= 0 ? 1 : -1;
    const int64_t rate = std::llabs(int64_t(slot.alpha));
    int64_t accumulator = slot.crossing == 0 ? kHalf : 0;
    int delay = slot.delay;
    for (size_t n = 0; n < plan.instants.size(); ++n) {
      const int i = int(n) + 1;
      int count = 0;
      if (i == slot.crossing) {
        count = 1;
        accumulator = kHalf;
      } else if (i > slot.crossing) {
        accumulator += rate;
        count = int(accumulator >> 26);
        accumulator %= kOne;
      }
      if (count == 0) continue;
      plan.largest_count = std::max(plan.largest_count, count);
      TapStep step;
      step.instant = i;
      step.group = plan.instants[n];
      step.count = count;
      step.direction = direction;

      const int next = delay + direction * count;
      step.off = next < 0 || next > delay_max;
      step.delay = step.off ? delay : next;

      // A held instant is the last that the set decides
      step.held = step_held(step.group, timing);
      if (step.held) {
        const int64_t phase = ((step.group + tap) % kSegmentClocks + kSegmentClocks) % kSegmentClocks;
        step.made = !step.off && step.group + kStepIssueClocks - phase <= timing.next_switch - kLeadStartClocks;
        plan.taps[size_t(tap)].push_back(step);
        break;
      }
      plan.taps[size_t(tap)].push_back(step);
      if (step.off) {
        members += slot.members;
        break;
      }
      delay = next;
    }
  }
  plan.turned_off = int(std::min<int64_t>(members, kMembersMax));
  return plan;
}

// =============================================================================
// Taps of one played set
// =============================================================================

TapPlayer::TapPlayer(const Slot& slot, int tap, const std::vector<TapStep>& steps, const StepTiming& timing,
                     Build build)
    : build_(build), timing_(timing), initial_(tap_base(slot)) {
  const int phase = tap % kSegmentClocks;
  TapBase base = initial_;
  for (const TapStep& step : steps) {
    // A held step whose update was not issued plays as no step at all
    if (step.held && !step.off && !step.made) break;
    Event e;
    e.group = step.group;
    e.segment = step.group - (((step.group + phase) % kSegmentClocks + kSegmentClocks) % kSegmentClocks);
    e.off = step.off;
    e.held = step.held;
    e.before = base;
    if (!e.off) {
      e.update = step_update(base, local_time(e.segment, base.delay), step.count, step.direction, pulsed(), build,
                             e.held);
      base = e.update.next;
    } else {
      e.update.next = base;
    }
    events_.push_back(e);
    if (e.off || e.held) break;
  }
}

int64_t TapPlayer::local_time(int64_t segment, int delay) const {
  const int64_t s = samples_per_clock(build_);
  if (timing_.cw) return 2 * s * (segment + timing_.offset) + 4 * s - 1 - 2 * int64_t(delay);
  return segment_time(segment, delay, build_);
}

const RotatedSlot& TapPlayer::rotated(int64_t segment, int event) {
  for (int k = 0; k < 2; ++k) {
    if (cached_segment_[size_t(k)] == segment && cached_event_[size_t(k)] == event) return cached_[size_t(k)];
  }
  const int k = next_cache_;
  next_cache_ ^= 1;
  const TapBase& base = base_after(event);
  cached_segment_[size_t(k)] = segment;
  cached_event_[size_t(k)] = event;
  cached_[size_t(k)] = rotate_base(base, local_time(segment, base.delay), pulsed(), build_);
  return cached_[size_t(k)];
}

TapPlayer::Play TapPlayer::play(int64_t segment, int64_t group) {
  Play p;
  if (!initial_.valid) return p;
  int event = -1;
  for (size_t j = 0; j < events_.size(); ++j) {
    const Event& e = events_[j];

    // A tap turned off at a held instant keeps its base and plays on
    if (e.off && e.held) {
      event = int(j);
      break;
    }

    // A held step made in full plays its whole segment and every later one
    // at the old delay, through the inverse transform
    if (e.held && e.segment <= segment) {
      p.valid = true;
      p.delay = e.before.delay;
      if (e.segment == segment) {
        p.time = local_time(segment, e.before.delay);
        p.coefficients = e.update.coefficients;
      } else {
        const TapBase& base = e.update.next;
        p.time = local_time(segment, base.delay);
        p.coefficients = rotate_held(base, p.time, pulsed(), build_, int64_t(base.delay) - e.before.delay);
      }
      return p;
    }
    if (e.segment < segment) {
      if (e.off) return p;
      event = int(j);
      continue;
    }
    if (e.segment == segment) {
      // The step segment's update goes to the pending register, so the
      // groups before the instant keep the previous segment's value. A
      // turned-off tap has its usual update there and plays zero from the
      // instant on.
      if (group >= e.group) {
        if (e.off) return p;
        p.valid = true;
        p.delay = e.update.next.delay;
        p.time = local_time(segment, e.before.delay);
        p.coefficients = e.update.coefficients;
        return p;
      }
      const int64_t used = e.off ? segment : segment - kSegmentClocks;
      p.valid = true;
      p.delay = e.before.delay;
      p.time = local_time(used, e.before.delay);
      p.coefficients = rotated(used, event);
      return p;
    }
    break;
  }
  p.valid = true;
  p.delay = base_after(event).delay;
  p.time = local_time(segment, p.delay);
  p.coefficients = rotated(segment, event);
  return p;
}

bool TapPlayer::written(int64_t segment, RotatedSlot* result, int* delay) {
  *result = RotatedSlot{};
  *delay = initial_.delay;
  if (!initial_.valid) return true;
  int event = -1;
  bool uncounted = false;
  for (size_t j = 0; j < events_.size(); ++j) {
    const Event& e = events_[j];
    if (e.segment < segment) {
      if (e.off && !e.held) return false;
      uncounted = e.off;
      event = int(j);
      if (e.held && !e.off) {
        const TapBase& base = e.update.next;
        *result = rotate_held(base, local_time(segment, base.delay), pulsed(), build_,
                              int64_t(base.delay) - e.before.delay);
        *delay = base.delay;
        return true;
      }
      continue;
    }
    if (e.segment == segment && !e.off) {
      *result = e.update.coefficients;
      *delay = e.before.delay;
      return true;
    }
    break;
  }
  *result = rotated(segment, event);
  *delay = base_after(event).delay;
  if (uncounted) result->saturations = 0;
  return true;
}

RotatedSlot rotate_slot(const Slot& slot, int64_t m2, uint32_t gate_width, Build build) {
  (void)gate_width;
  return rotate_base(tap_base(slot), m2, true, build);
}

RotatedSlot tap_coefficients(const CoefSet& set, int tap, int64_t group, uint32_t gate_width, Build build) {
  if (!set.present) return RotatedSlot{};
  StepTiming timing;
  timing.played = gate_width;
  const StepPlan plan = step_plan(set, build, timing);
  TapPlayer player(set.slot[size_t(tap)], tap, plan.taps[size_t(tap)], timing, build);
  const int64_t g = std::min<int64_t>(std::max<int64_t>(group, 0), kGroupMax);
  return player.play(segment_start(g, tap % kSegmentClocks), g).coefficients;
}

// =============================================================================
// Saturation counts
// =============================================================================

bool segment_counted(int64_t start, int delay, uint32_t gate_width, Build build) {
  const int64_t s = samples_per_clock(build);
  return 2 * s * start + 4 * s - 1 - 2 * int64_t(delay) < 2 * s * int64_t(gate_width);
}

int rotator_saturations(const CoefSet& set, uint32_t gate_width, Build build, int64_t next_load,
                        const StepTiming* timing) {
  if (!set.present) return 0;
  StepTiming pulsed;
  pulsed.played = gate_width;
  const StepTiming& steps = timing ? *timing : pulsed;
  const StepPlan plan = step_plan(set, build, steps);

  // Segment a is written kRotatorLead + a clocks after the load, and the
  // write in the clock of the next load still counts
  const int64_t written = next_load == kNoNextLoad ? kGroupMax : next_load - kRotatorLead;

  int64_t count = 0;
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = set.slot[size_t(tap)];
    const std::vector<TapStep>& tap_steps = plan.taps[size_t(tap)];
    if (!slot.valid || (!slot.moving() && tap_steps.empty())) continue;
    TapPlayer player(slot, tap, tap_steps, steps, build);
    const int phase = tap % kSegmentClocks;
    const int64_t last = std::min(segment_start(kGroupMax, phase), written);

    // A step up lowers the local time, so a segment past the gate can be
    // followed by a counted one until the tap's last step
    for (int64_t start = segment_start(0, phase); start <= last; start += kSegmentClocks) {
      RotatedSlot result;
      int delay = 0;
      if (!player.written(start, &result, &delay)) break;
      if (segment_counted(start, delay, gate_width, build)) {
        count += result.saturations;
      } else if (start >= player.last_step_segment()) {
        break;
      }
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

uint32_t record_dropped(const std::vector<int>& set_dropped, const std::vector<int>& turned_off) {
  return record_coef_saturations(set_dropped, turned_off);
}

uint32_t dropped_events(const std::vector<int>& set_dropped, const std::vector<int>& turned_off) {
  return coef_sat_events(set_dropped, turned_off);
}

}  // namespace prt
