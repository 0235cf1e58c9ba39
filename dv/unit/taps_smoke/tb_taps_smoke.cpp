// =============================================================================
// tb_taps_smoke.cpp : tap bank smoke test against an output-equation model
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vprt_taps.h"
#include "verilated.h"

#ifndef TAPS_BUILD_M
#define TAPS_BUILD_M 0
#endif

// =============================================================================
// Constants from the Tap Bank specification
// =============================================================================

static const bool BUILD_M = TAPS_BUILD_M != 0;
static const int TAPS = 32;
static const int LANES = 4;
static const int LATENCY = 26;
static const int ZERO_BEFORE_MARKER = 14;
static const int MARKER_STAGES = 26;
static const int LOG_SET_LATE = 9;
static const int LOG_SET_STALE = 10;
static const int CNT_SET_LATE = 10;
static const int CNT_SET_STALE = 11;
static const int CNT_DROPPED = 18;
static const int WINDOW_CLOCKS = 2048;
static const int GUARD_CLOCKS = 64;
static const int CLOSE_AFTER_STOP = 9;
static const int STEP_GROUPS = BUILD_M ? 16384 : 4096;
static const int DELAY_MAX = BUILD_M ? 2046 : 8190;
static const int COEF_MAX = (1 << 17) - 1;
static const int REPORT_VALID = 44;
static const int REPORT_DROPPED_W = 12;

// =============================================================================
// Bit packing helpers
// =============================================================================

template <typename W>
static void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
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
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    value |= static_cast<uint64_t>((wide[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

static int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  return static_cast<int64_t>((value ^ sign) - sign);
}

// =============================================================================
// Sets and stimulus
// =============================================================================

struct Coef {
  int re = 0;
  int im = 0;
};

// A slot with a crossing index steps at its instants (Tap Bank specification,
// section 13), and one without never does
struct Slot {
  bool valid = false;
  int delay = 0;
  int crossing = -1;
  int alpha = 0;
  int members = 0;
  Coef w0[4];
  Coef w1[4];
};

struct Set {
  uint16_t pulse = 0;
  Slot slot[TAPS];
};

struct Sample {
  int re = 0;
  int im = 0;
};

struct Group {
  Sample lane[LANES];
};

struct Marker {
  int group = 0;
  uint16_t pulse = 0;
  bool present = false;
  Set set;

  // Continuous-wave update: its scene bank, notice clock, age and bank fields
  bool cw = false;
  int bank = 0;
  int notice_clock = 0;
  int age = 0;
  int gate_delay = 0;
  int coarse_delay = 0;
  int offset = 0;
};

struct QueueEntry {
  int push_clock = 0;
  Set set;
};

struct LogEntry {
  int code = 0;
  uint16_t pulse = 0;
  uint32_t info = 0;
};

struct Scenario {
  int cw_banks = 0;
  int gate_width = 0;
  int pri = 0;
  int bank_pri[2] = {0, 0};
  bool internal = false;
  int gate_stop = -1;
  std::vector<int> dropped;
  std::vector<Group> data;
  std::vector<Marker> markers;
  std::vector<QueueEntry> queue;
  std::vector<LogEntry> log;
  std::vector<int> flushes;
};

static std::mt19937 rng;

static int random_range(int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(rng);
}

static Coef random_coef() {
  Coef coef;
  coef.re = random_range(-(1 << 17), (1 << 17) - 1);
  coef.im = random_range(-(1 << 17), (1 << 17) - 1);
  return coef;
}

static Set random_set(uint16_t pulse, const std::vector<int>& delays) {
  Set set;
  set.pulse = pulse;
  for (int tap = 0; tap < TAPS; tap++) {
    Slot& slot = set.slot[tap];
    slot.valid = tap < static_cast<int>(delays.size()) && delays[tap] >= 0;
    slot.delay = slot.valid ? delays[tap] : random_range(0, 8191);
    for (int ch = 0; ch < 4; ch++) {
      bool used = BUILD_M || ch == 0;
      slot.w0[ch] = used ? random_coef() : Coef();
      slot.w1[ch] = used ? random_coef() : Coef();
    }
  }
  return set;
}

static void fill_random(Scenario& scenario, int first, int count) {
  for (int group = first; group < first + count; group++) {
    for (int lane = 0; lane < LANES; lane++) {
      scenario.data[group].lane[lane].re = random_range(-32768, 32767);
      scenario.data[group].lane[lane].im = random_range(-32768, 32767);
    }
  }
}

// =============================================================================
// Reference: the output equation of the specification
// =============================================================================

static bool slot_usable(const Slot& slot) {
  return slot.valid && (!BUILD_M || slot.delay <= 2047);
}

static Sample sample_at(const Scenario& scenario, int first_group, int group, int lane) {
  if (group < first_group || group < 0 || group >= static_cast<int>(scenario.data.size())) {
    return Sample();
  }
  return scenario.data[group].lane[lane];
}

// Sample i of the single W channel, zero before the pulse's first group
static Sample w_sample(const Scenario& scenario, int first_group, int64_t index) {
  if (index < 0) {
    return Sample();
  }
  return sample_at(scenario, first_group, static_cast<int>(index / 4), static_cast<int>(index % 4));
}

static int clamp_coef(int value) {
  return std::max(-COEF_MAX - 1, std::min(COEF_MAX, value));
}

static int pri_of(const Scenario& scenario, const Marker* marker) {
  return scenario.bank_pri[marker->bank] > 0 ? scenario.bank_pri[marker->bank] : scenario.pri;
}

static const Marker* next_marker(const Scenario& scenario, const Marker* marker) {
  const Marker* next = nullptr;
  for (const Marker& other : scenario.markers) {
    if (other.group > marker->group && (next == nullptr || other.group < next->group)) {
      next = &other;
    }
  }
  return next;
}

// Instant 1 of a set is held when the next update is a CW update that
// switches 1 to 46 groups after it (Tap Bank specification, section 13.3.1)
static bool instant_held(const Scenario& scenario, const Marker* marker) {
  const Marker* next = next_marker(scenario, marker);
  if (next == nullptr || !next->cw) {
    return false;
  }
  const int k = next->group - (marker->group + STEP_GROUPS - marker->offset);
  return k >= 1 && k <= 46;
}

// Delay and coefficients of a slot at a group, for slots whose only step is
// the first one at instant 1 (crossing 1 and a rate far below one sample per
// instant). False once the slot is turned off. A held tap keeps its delay,
// and with no rate or moment its coefficients stay W0 and W1, also through
// the inverse step transform. A CW set of the internal source skips an
// instant from pri - GUARD_CLOCKS on.
static bool step_slot(const Scenario& scenario, const Marker* marker, Slot& slot, int group) {
  if (slot.crossing != 1) {
    return true;
  }
  const int instant = STEP_GROUPS - marker->offset;
  const int skip_from = marker->cw ? pri_of(scenario, marker) - GUARD_CLOCKS : scenario.gate_width + WINDOW_CLOCKS;
  if (instant >= skip_from || group < marker->group + instant) {
    return true;
  }
  if (instant_held(scenario, marker)) {
    return true;
  }
  const bool up = slot.alpha >= 0;
  const int delay = slot.delay + (up ? 1 : -1);
  if (delay < 0 || delay > DELAY_MAX) {
    return false;
  }
  slot.delay = delay;
  for (int ch = 0; ch < 4; ch++) {
    Coef w0 = slot.w0[ch];
    Coef w1 = slot.w1[ch];
    if (up) {
      slot.w0[ch].re = clamp_coef(2 * w0.re + w1.re);
      slot.w0[ch].im = clamp_coef(2 * w0.im + w1.im);
      slot.w1[ch].re = -w0.re;
      slot.w1[ch].im = -w0.im;
    } else {
      slot.w0[ch].re = -w1.re;
      slot.w0[ch].im = -w1.im;
      slot.w1[ch].re = clamp_coef(w0.re + 2 * w1.re);
      slot.w1[ch].im = clamp_coef(w0.im + 2 * w1.im);
    }
  }
  return true;
}

static void expected_tree(const Scenario& scenario, int group, int64_t re[LANES], int64_t im[LANES]) {
  for (int lane = 0; lane < LANES; lane++) {
    re[lane] = 0;
    im[lane] = 0;
  }
  const Marker* current = nullptr;
  for (const Marker& marker : scenario.markers) {
    if (marker.group <= group) {
      current = &marker;
    } else if (group >= marker.group - ZERO_BEFORE_MARKER && !marker.cw) {
      return;
    }
  }
  if (current == nullptr || !current->present) {
    return;
  }

  // A CW set reads the input before its marker as well
  const int first_group = current->cw ? 0 : current->group;
  for (int tap = 0; tap < TAPS; tap++) {
    const Slot& declared = current->set.slot[tap];
    if (!slot_usable(declared)) {
      continue;
    }
    Slot slot = declared;
    if (!step_slot(scenario, current, slot, group)) {
      continue;
    }
    for (int lane = 0; lane < LANES; lane++) {
      Sample x0;
      Sample x1;
      int ch = BUILD_M ? lane : 0;
      if (BUILD_M) {
        x0 = sample_at(scenario, first_group, group - slot.delay, lane);
        x1 = sample_at(scenario, first_group, group - slot.delay - 1, lane);
      } else {
        int64_t index = 4ll * group + lane - slot.delay;
        x0 = w_sample(scenario, first_group, index);
        x1 = w_sample(scenario, first_group, index - 1);
      }
      const Coef& w0 = slot.w0[ch];
      const Coef& w1 = slot.w1[ch];
      re[lane] += int64_t(w0.re) * x0.re - int64_t(w0.im) * x0.im + int64_t(w1.re) * x1.re -
                  int64_t(w1.im) * x1.im;
      im[lane] += int64_t(w0.re) * x0.im + int64_t(w0.im) * x0.re + int64_t(w1.re) * x1.im +
                  int64_t(w1.im) * x1.re;
    }
  }
}

// =============================================================================
// Scenarios
// =============================================================================

// One tap, an impulse, d = 0 then d = 100
static Scenario impulse_scenario() {
  Scenario scenario;
  const int pulse_clocks = 400;
  scenario.data.resize(3 * pulse_clocks + 200);
  for (int pulse = 0; pulse < 2; pulse++) {
    Marker marker;
    marker.group = 100 + pulse * pulse_clocks;
    marker.pulse = static_cast<uint16_t>(7 + pulse);
    marker.present = true;
    marker.set = random_set(marker.pulse, {pulse == 0 ? 0 : 100});
    scenario.markers.push_back(marker);
    scenario.queue.push_back({pulse == 0 ? 10 : marker.group - 150, marker.set});
    scenario.data[marker.group + 3].lane[2].re = 12345;
    scenario.data[marker.group + 3].lane[2].im = -2222;
  }
  return scenario;
}

static int max_delay() {
  return BUILD_M ? 2046 : 8190;
}

static std::vector<int> random_delays(int pulse) {
  std::vector<int> delays;
  if (pulse == 5 || pulse == 6) {
    // RAM words that arrive exactly when needed, or a frame early
    int early = pulse == 5 ? 0 : 15;
    for (int tap = 0; tap < TAPS; tap++) {
      int group_delay = 16 * random_range(1, 126) + tap % 8 - 3 + early;
      delays.push_back(BUILD_M ? group_delay : 4 * group_delay + random_range(0, 3));
    }
    return delays;
  }
  if (pulse % 2 == 0) {
    // Small delays around the broadcast limit, then the largest
    int fixed[] = {0, 1, 2, 3, 4, 5, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45};
    for (int d : fixed) {
      delays.push_back(BUILD_M ? d / 4 + (d % 4) * 3 : d);
    }
    delays.push_back(max_delay());
    delays.push_back(max_delay() - 1);
    delays.push_back(100);
    delays.push_back(-1);
  } else {
    // Large delays, then the small ones the previous pulse held large
    delays.push_back(max_delay());
    delays.push_back(0);
    delays.push_back(max_delay() - 3);
    delays.push_back(1);
  }
  while (delays.size() < TAPS) {
    delays.push_back(random_range(0, 5) == 0 ? -1 : random_range(0, max_delay()));
  }
  if (BUILD_M) {
    delays[TAPS - 1] = 3000;
  }
  return delays;
}

static Scenario random_scenario() {
  Scenario scenario;
  const int gate = 300;
  const int spacing[] = {2700, 1200, 2500, 2600, 600, 2600, 2400};
  const int markers = 7;
  int group = 120 + random_range(0, 15);
  std::vector<int> starts;
  for (int pulse = 0; pulse < markers; pulse++) {
    // Any phase of the word and of the 16-clock frame
    starts.push_back(group);
    group += spacing[pulse] + random_range(0, 15);
  }
  scenario.data.resize(group + 2200);

  for (int pulse = 0; pulse < markers; pulse++) {
    Marker marker;
    marker.group = starts[pulse];
    marker.pulse = static_cast<uint16_t>(0xfffd + pulse);
    marker.set = random_set(marker.pulse, random_delays(pulse));
    fill_random(scenario, marker.group, gate);

    // Nonzero input just before a marker, which the pulse must not see
    if (pulse == 2) {
      fill_random(scenario, marker.group - 40, 40);
    }

    int early = (pulse == 0) ? 5 : starts[pulse] - 200;
    switch (pulse) {
      case 2:
        // Set queued after its marker: late, then stale
        marker.present = false;
        scenario.queue.push_back({marker.group + 60, marker.set});
        scenario.log.push_back({LOG_SET_LATE, marker.pulse, 0});
        scenario.log.push_back({LOG_SET_STALE, marker.pulse, marker.pulse});
        break;
      case 4: {
        // The shadow holds this pulse's set, but the marker skips to the next
        // pulse number, so the marker is late and the shadow set is stale
        marker.present = false;
        scenario.queue.push_back({early, marker.set});
        uint16_t skipped = marker.pulse;
        marker.pulse = static_cast<uint16_t>(marker.pulse + 1);
        scenario.log.push_back({LOG_SET_LATE, marker.pulse, 0});
        scenario.log.push_back({LOG_SET_STALE, skipped, skipped});
        break;
      }
      default:
        marker.present = true;
        if (pulse > 4) {
          marker.pulse = static_cast<uint16_t>(marker.pulse + 1);
          marker.set.pulse = marker.pulse;
        }
        scenario.queue.push_back({early, marker.set});
        break;
    }
    scenario.markers.push_back(marker);
  }
  return scenario;
}

// Every tap valid at full-scale coefficients on full-scale input
static Scenario fullscale_scenario() {
  Scenario scenario;
  scenario.data.resize(3000);
  Marker marker;
  marker.group = 60;
  marker.pulse = 1;
  marker.present = true;
  marker.set.pulse = 1;
  for (int tap = 0; tap < TAPS; tap++) {
    Slot& slot = marker.set.slot[tap];
    slot.valid = true;
    slot.delay = BUILD_M ? tap : 3 * tap;
    for (int ch = 0; ch < 4; ch++) {
      bool used = BUILD_M || ch == 0;
      slot.w0[ch] = used ? Coef{-(1 << 17), (1 << 17) - 1} : Coef();
      slot.w1[ch] = used ? Coef{-(1 << 17), (1 << 17) - 1} : Coef();
    }
  }
  scenario.markers.push_back(marker);
  scenario.queue.push_back({0, marker.set});
  for (int group = marker.group; group < marker.group + 600; group++) {
    for (int lane = 0; lane < LANES; lane++) {
      scenario.data[group].lane[lane] = Sample{-32768, -32768};
    }
  }
  return scenario;
}

// =============================================================================
// Continuous-wave switches
// =============================================================================

// Clocks of a CW update, from the Tap Bank specification, section 12.2
static const int NOTICE_TO_MARKER = 36;
static const int LEAD_BEFORE_MARKER = 34;
static const int NOTICE_SETUP = 2;
static const int AGE_TRIGGER = 11;
static const int AGE_FLYWHEEL_MAX = 27;
static const int AGE_INTERNAL = -144;

static int group_delay_of(int delay) {
  return BUILD_M ? delay : delay / 4;
}

static int delay_of_group(int group_delay) {
  return BUILD_M ? group_delay : 4 * group_delay + random_range(0, 3);
}

// Delays of update k: random over the range, every tap at the largest
// delay, every tap back at 0 and 1, every tap of a copy at one delay, or
// every tap of a copy in one bank at the broadcast limit and beyond
static std::vector<int> cw_delays(int update) {
  std::vector<int> delays;
  const int largest_group = group_delay_of(max_delay());
  switch (update % 6) {
    case 0:
      for (int tap = 0; tap < TAPS; tap++) {
        delays.push_back(random_range(0, 9) == 0 ? -1 : random_range(0, max_delay()));
      }
      break;
    case 1:
      for (int tap = 0; tap < TAPS; tap++) {
        delays.push_back(max_delay() - (tap % 2));
      }
      break;
    case 2:
      for (int tap = 0; tap < TAPS; tap++) {
        delays.push_back(tap % 2);
      }
      break;
    case 3:
      for (int copy = 0; copy < TAPS / 8; copy++) {
        int one = random_range(0, max_delay());
        for (int tap = 0; tap < 8; tap++) {
          delays.push_back(one);
        }
      }
      break;
    case 4:
      // Eight taps of a copy whose first words lie in one bank
      for (int copy = 0; copy < TAPS / 8; copy++) {
        int base = random_range(12, largest_group - 16 * 8);
        for (int tap = 0; tap < 8; tap++) {
          delays.push_back(delay_of_group(base + 16 * tap));
        }
      }
      break;
    default:
      for (int tap = 0; tap < TAPS; tap++) {
        int group_delay = random_range(0, 1) ? random_range(9, 14) : random_range(largest_group - 20, largest_group);
        delays.push_back(std::min(delay_of_group(group_delay), max_delay()));
      }
      break;
  }
  return delays;
}

static Scenario cw_scenario(int updates = 24, int pulsed = 0) {
  Scenario scenario;

  // Both banks hold CW scenes, unless pulsed markers of bank 1 follow
  scenario.cw_banks = pulsed > 0 ? 1 : 3;
  int group = 3000 + random_range(0, 127);
  uint16_t pulse = static_cast<uint16_t>(random_range(0, 65535));
  for (int update = 0; update < updates; update++) {
    Marker marker;
    marker.cw = true;
    marker.bank = pulsed > 0 ? 0 : random_range(0, 1);
    marker.group = group;
    marker.pulse = pulse;
    marker.present = true;
    marker.set = random_set(marker.pulse, cw_delays(update));

    // Trigger, flywheel and internal notices, some at the shortest notice
    int kind = random_range(0, 3);
    marker.age = kind == 0   ? AGE_TRIGGER
                 : kind == 1 ? random_range(AGE_TRIGGER, AGE_FLYWHEEL_MAX)
                 : kind == 2 ? AGE_INTERNAL
                             : -random_range(0, 200);
    int slack = (update % 3 == 1) ? 0 : random_range(0, 300);
    int notice_span = std::max(marker.age, 0) + slack;
    marker.gate_delay = random_range(0, notice_span);
    marker.coarse_delay = notice_span - marker.gate_delay;
    marker.notice_clock = marker.group - NOTICE_TO_MARKER - marker.gate_delay - marker.coarse_delay + marker.age;

    // The set reaches the shadow before the lead starts, except one update
    // whose set comes after it: late, then stale
    int lead = marker.group - LEAD_BEFORE_MARKER;
    if (update == 9) {
      marker.present = false;
      scenario.queue.push_back({lead + 3, marker.set});
      scenario.log.push_back({LOG_SET_LATE, marker.pulse, 0});
      scenario.log.push_back({LOG_SET_STALE, marker.pulse, marker.pulse});
    } else {
      int previous = scenario.markers.empty() ? 0 : scenario.markers.back().group + 40;
      scenario.queue.push_back({previous, marker.set});
    }
    scenario.markers.push_back(marker);
    pulse = static_cast<uint16_t>(pulse + 1);
    group += 420 + random_range(0, 400);
  }
  scenario.data.resize(group + 2200 + pulsed * 2800);
  fill_random(scenario, 0, group + 2200 + pulsed * 2800);

  // Pulsed markers after the CW run, on live input, so that the masking of
  // a pulsed marker shows right after a CW set
  for (int extra = 0; extra < pulsed; extra++) {
    Marker marker;
    marker.bank = 1;
    marker.group = group;
    marker.pulse = pulse;
    marker.present = true;
    marker.set = random_set(marker.pulse, random_delays(extra));
    scenario.queue.push_back({scenario.markers.back().group + 40, marker.set});
    scenario.markers.push_back(marker);
    pulse = static_cast<uint16_t>(pulse + 1);
    group += 2400 + random_range(0, 15);
  }
  return scenario;
}

// Two pulses whose every tap steps at instant 1, up in the first and down in
// the second, each with one tap turned off at the window edge and one that
// never steps. Coefficients stay small, so no transform saturates.
static Scenario steps_scenario() {
  Scenario scenario;
  scenario.gate_width = STEP_GROUPS + 200;
  const int spacing = scenario.gate_width + WINDOW_CLOCKS + 100;
  const int first = 100;
  scenario.data.resize(first + 2 * spacing + 200);
  fill_random(scenario, 0, static_cast<int>(scenario.data.size()));
  for (int pulse = 0; pulse < 2; pulse++) {
    Marker marker;
    marker.group = first + pulse * spacing;
    marker.pulse = static_cast<uint16_t>(40 + pulse);
    marker.present = true;
    std::vector<int> delays;
    for (int tap = 0; tap < TAPS; tap++) {
      delays.push_back(random_range(1, DELAY_MAX - 1));
    }
    const int edge_tap = random_range(0, TAPS - 1);
    const int still_tap = (edge_tap + random_range(1, TAPS - 1)) % TAPS;
    delays[edge_tap] = pulse == 0 ? DELAY_MAX : 0;
    marker.set = random_set(marker.pulse, delays);
    for (int tap = 0; tap < TAPS; tap++) {
      Slot& slot = marker.set.slot[tap];
      slot.crossing = tap == still_tap ? -1 : 1;
      slot.alpha = pulse == 0 ? random_range(0, 1000) : -random_range(1, 1000);
      slot.members = random_range(1, 300);
      for (int ch = 0; ch < 4; ch++) {
        for (Coef* coef : {&slot.w0[ch], &slot.w1[ch]}) {
          coef->re /= 4;
          coef->im /= 4;
        }
      }
    }
    scenario.dropped.push_back(marker.set.slot[edge_tap].members);
    scenario.queue.push_back({pulse == 0 ? 10 : marker.group - spacing + 40, marker.set});
    scenario.markers.push_back(marker);
  }
  return scenario;
}

// CW updates of the internal source exactly pri apart, whose every tap
// steps at instant 1, up and down in turn. The offsets put the instant at
// the start of the update, just inside the skip distance before the next
// switch, just outside it, and at the largest offset.
static Scenario cw_steps_scenario() {
  Scenario scenario;
  scenario.cw_banks = 3;
  scenario.internal = true;
  scenario.pri = STEP_GROUPS + 400;
  const int inside = STEP_GROUPS - (scenario.pri - GUARD_CLOCKS - 1);
  const int offsets[] = {0, inside, inside - 1, 511};
  const int updates = 4;
  const int first = 400;
  scenario.data.resize(first + (updates + 1) * scenario.pri + WINDOW_CLOCKS + 200);
  fill_random(scenario, 0, static_cast<int>(scenario.data.size()));
  for (int update = 0; update < updates; update++) {
    Marker marker;
    marker.cw = true;
    marker.bank = update % 2;
    marker.group = first + update * scenario.pri;
    marker.pulse = static_cast<uint16_t>(200 + update);
    marker.present = true;
    marker.offset = offsets[update];
    marker.age = AGE_INTERNAL;
    marker.notice_clock = marker.group - NOTICE_TO_MARKER + marker.age;
    const bool up = update % 2 == 0;
    std::vector<int> delays;
    for (int tap = 0; tap < TAPS; tap++) {
      delays.push_back(random_range(1, DELAY_MAX - 1));
    }
    const int edge_tap = random_range(0, TAPS - 1);
    delays[edge_tap] = up ? DELAY_MAX : 0;
    marker.set = random_set(marker.pulse, delays);
    for (int tap = 0; tap < TAPS; tap++) {
      Slot& slot = marker.set.slot[tap];
      slot.crossing = 1;
      slot.alpha = up ? random_range(0, 1000) : -random_range(1, 1000);
      slot.members = random_range(1, 300);
      for (int ch = 0; ch < 4; ch++) {
        for (Coef* coef : {&slot.w0[ch], &slot.w1[ch]}) {
          coef->re /= 4;
          coef->im /= 4;
        }
      }
    }
    const bool skipped = STEP_GROUPS - marker.offset >= scenario.pri - GUARD_CLOCKS;
    scenario.dropped.push_back(skipped ? 0 : marker.set.slot[edge_tap].members);
    scenario.queue.push_back({update == 0 ? 10 : marker.group - scenario.pri + 40, marker.set});
    scenario.markers.push_back(marker);
  }

  // The run ends with a gate stop whose close group is the one that the next
  // update would have switched at, so the last update is reported
  scenario.gate_stop = first + updates * scenario.pri - CLOSE_AFTER_STOP;
  return scenario;
}

// CW updates of the internal source that swap scene banks, each switching k
// groups after instant 1 of the update before it. The two banks have one
// long pri, so no instant is skipped, and the swaps play the shorter pri of
// a new scene. A k of 1 to 46 holds the instant, where every tap plays its
// old delay up to the switch and no member is counted (36 and above with
// step updates made and inverted, 45 and 46 with the main switch stopped
// ahead of the lead start). A k of 0 or below leaves the instant to the new
// set, and a lead that starts before the decision (k of -1 and below) skips
// it. From 47 on the step is made, at 47 with the CW lead of the stepping
// taps one clock late.
static Scenario cw_cancel_scenario() {
  Scenario scenario;
  scenario.cw_banks = 3;
  scenario.internal = true;
  scenario.pri = STEP_GROUPS + 400;
  scenario.bank_pri[0] = scenario.pri;
  scenario.bank_pri[1] = STEP_GROUPS + 300;
  const int ks[] = {20, 44, 45, 46, 47, 48, 0, -10, 1, 49, 43, 36, random_range(2, 42)};
  const int updates = 14;
  const int first = 400;
  int group = first;
  for (int update = 0; update < updates; update++) {
    Marker marker;
    marker.cw = true;
    marker.bank = update % 2;
    marker.group = group;
    marker.pulse = static_cast<uint16_t>(300 + update);
    marker.present = true;
    marker.offset = random_range(-200, 300);
    marker.age = AGE_INTERNAL;
    marker.notice_clock = marker.group - NOTICE_TO_MARKER + marker.age;
    const bool up = update % 2 == 0;
    std::vector<int> delays;
    for (int tap = 0; tap < TAPS; tap++) {
      delays.push_back(random_range(1, DELAY_MAX - 1));
    }
    const int edge_tap = random_range(0, TAPS - 1);
    delays[edge_tap] = up ? DELAY_MAX : 0;
    marker.set = random_set(marker.pulse, delays);
    for (int tap = 0; tap < TAPS; tap++) {
      Slot& slot = marker.set.slot[tap];
      slot.crossing = tap == (edge_tap + 5) % TAPS ? -1 : 1;
      slot.alpha = up ? random_range(0, 1000) : -random_range(1, 1000);
      slot.members = random_range(1, 300);
      for (int ch = 0; ch < 4; ch++) {
        for (Coef* coef : {&slot.w0[ch], &slot.w1[ch]}) {
          coef->re /= 4;
          coef->im /= 4;
        }
      }
    }
    const int instant = STEP_GROUPS - marker.offset;
    const bool last = update == updates - 1;
    const int k = last ? pri_of(scenario, &marker) - instant : ks[update];
    scenario.dropped.push_back(k >= 47 ? marker.set.slot[edge_tap].members : 0);
    scenario.queue.push_back({update == 0 ? 10 : scenario.markers.back().group + 40, marker.set});
    scenario.markers.push_back(marker);
    group += instant + k;
  }

  // A gate stop whose close group is the switch the run would make next
  scenario.gate_stop = group - CLOSE_AFTER_STOP;
  scenario.data.resize(group + WINDOW_CLOCKS + 200);
  fill_random(scenario, 0, static_cast<int>(scenario.data.size()));
  return scenario;
}

// A flush empties a loaded shadow and forgets the expected pulse
static Scenario flush_scenario() {
  Scenario scenario;
  scenario.data.resize(5800);
  const uint16_t pulses[] = {10, 11, 3};
  const int groups[] = {60, 2700, 3300};
  const bool present[] = {true, false, true};
  const int pushes[] = {5, 300, 3100};
  for (int pulse = 0; pulse < 3; pulse++) {
    Marker marker;
    marker.group = groups[pulse];
    marker.pulse = pulses[pulse];
    marker.present = present[pulse];
    marker.set = random_set(marker.pulse, random_delays(pulse));
    scenario.queue.push_back({pushes[pulse], marker.set});
    fill_random(scenario, marker.group, 200);
    scenario.markers.push_back(marker);
    if (pulse == 1) {
      scenario.queue.push_back({2800, random_set(5, random_delays(3))});
    }
  }
  scenario.flushes = {2600, 3000};
  scenario.log.push_back({LOG_SET_LATE, 11, 0});
  scenario.log.push_back({LOG_SET_STALE, 5, 5});
  return scenario;
}

// =============================================================================
// Harness
// =============================================================================

static int passed = 0;
static int failed = 0;
static int reported = 0;

static void check(bool ok, const char* what, int clock) {
  if (ok) {
    passed++;
    return;
  }
  failed++;
  if (reported++ < 20) {
    std::printf("ERROR clock %d: %s\n", clock, what);
  }
}

// Slot layout: moments and beta_ref below the members, delay rate,
// crossing index, delay and valid bit
static const int SLOT_MEMBERS = 1084;
static const int SLOT_ALPHA = 1096;
static const int SLOT_CROSSING = 1126;
static const int SLOT_DELAY = 1130;
static const int SLOT_VALID = 1143;
static const int SLOT_WORDS = (SLOT_VALID + 32) / 32;
static const uint32_t CROSS_NONE = 0xF;

static void pack_slot(Vprt_taps* dut, const Slot& slot) {
  auto& wide = dut->i_setq_rd_data;
  // Rates and moments stay zero: the rotation must then return W0 and W1
  for (int word = 0; word < SLOT_WORDS; word++) {
    wide[word] = 0;
  }
  for (int ch = 0; ch < 4; ch++) {
    put_bits(wide, 36 * ch, 18, static_cast<uint32_t>(slot.w0[ch].re));
    put_bits(wide, 36 * ch + 18, 18, static_cast<uint32_t>(slot.w0[ch].im));
    put_bits(wide, 144 + 36 * ch, 18, static_cast<uint32_t>(slot.w1[ch].re));
    put_bits(wide, 144 + 36 * ch + 18, 18, static_cast<uint32_t>(slot.w1[ch].im));
  }
  put_bits(wide, SLOT_MEMBERS, 12, static_cast<uint32_t>(slot.members));
  put_bits(wide, SLOT_ALPHA, 30, static_cast<uint32_t>(slot.alpha) & 0x3FFFFFFFu);
  uint32_t crossing = slot.crossing >= 0 ? static_cast<uint32_t>(slot.crossing) : CROSS_NONE;
  put_bits(wide, SLOT_CROSSING, 4, slot.valid ? crossing : 0);
  put_bits(wide, SLOT_DELAY, 13, static_cast<uint32_t>(slot.delay));
  put_bits(wide, SLOT_VALID, 1, slot.valid ? 1 : 0);
}

static VerilatedContext* context = nullptr;

static void tick(Vprt_taps* dut) {
  dut->i_clk = 0;
  dut->eval();
  context->timeInc(1);
  dut->i_clk = 1;
  dut->eval();
  context->timeInc(1);
}

// Runs a scenario from reset; a limit below its length stops it mid-pulse
// and skips the end-of-run checks
static void run(Vprt_taps* dut, const Scenario& scenario, int limit) {
  const int full = static_cast<int>(scenario.data.size()) + LATENCY + 4;
  const int clocks = (limit > 0 && limit < full) ? limit : full;

  // Reset, with the inputs still moving
  dut->i_rst_n = 0;
  dut->i_flush = 0;
  dut->i_marker = 0;
  dut->i_setq_valid = 0;
  dut->i_notice = 0;
  dut->i_gate_stop = 0;
  dut->i_cw_mode = 0;
  dut->i_gate_delay = 0;
  dut->i_coarse_delay = 0;
  dut->i_pri = static_cast<uint32_t>(rng());
  dut->i_gate_width = static_cast<uint32_t>(scenario.gate_width) * 0x10001u;
  dut->i_early = static_cast<uint32_t>(rng()) & 0x3FFFFu;
  dut->i_update_internal = static_cast<uint8_t>(rng() & 3);
  if (scenario.pri > 0) {
    dut->i_pri = static_cast<uint32_t>(scenario.pri) * 0x10001u;
  }
  if (scenario.bank_pri[0] > 0) {
    dut->i_pri = (static_cast<uint32_t>(scenario.bank_pri[1]) << 16) | static_cast<uint32_t>(scenario.bank_pri[0]);
  }
  if (scenario.internal) {
    dut->i_update_internal = 3;
  }
  for (int clock = 0; clock < 20; clock++) {
    for (int word = 0; word < 4; word++) {
      dut->i_data[word] = static_cast<uint32_t>(rng());
    }
    tick(dut);
  }
  dut->i_rst_n = 1;

  std::deque<Set> queue;
  size_t next_push = 0;
  Slot read_data;
  std::vector<LogEntry> logged;
  int late_strobes = 0;
  int stale_strobes = 0;
  int dropped_strobes = 0;
  std::vector<int> reported_dropped;
  std::vector<QueueEntry> pushes = scenario.queue;

  for (int clock = 0; clock < clocks; clock++) {
    // Outputs of this clock
    int group = clock - LATENCY;
    int64_t re[LANES];
    int64_t im[LANES];
    expected_tree(scenario, group, re, im);
    bool tree_ok = true;
    for (int lane = 0; lane < LANES; lane++) {
      int64_t got_re = sign_extend(get_bits(dut->o_tree, 82 * lane, 41), 41);
      int64_t got_im = sign_extend(get_bits(dut->o_tree, 82 * lane + 41, 41), 41);
      if (got_re != re[lane] || got_im != im[lane]) {
        tree_ok = false;
        if (reported < 20) {
          std::printf("group %d lane %d: got %lld %lld expected %lld %lld\n", group, lane,
                      static_cast<long long>(got_re), static_cast<long long>(got_im),
                      static_cast<long long>(re[lane]), static_cast<long long>(im[lane]));
        }
      }
    }
    check(tree_ok, "tree output", clock);

    uint64_t marker_out = dut->o_marker;
    bool marker_valid = (marker_out >> 46) & 1;
    const Marker* expected_marker = nullptr;
    for (const Marker& marker : scenario.markers) {
      if (marker.group == group) {
        expected_marker = &marker;
      }
    }
    if (expected_marker != nullptr) {
      bool ok = marker_valid && (((marker_out >> 45) & 1) == (expected_marker->present ? 1u : 0u)) &&
                (((marker_out >> 3) & 0xffff) == expected_marker->pulse);
      check(ok, "marker", clock);
    } else if (marker_valid) {
      check(false, "marker without a marker group", clock);
    }

    uint64_t log = dut->o_log;
    if ((log >> 53) & 1) {
      logged.push_back({static_cast<int>((log >> 48) & 0x1f), static_cast<uint16_t>((log >> 32) & 0xffff),
                        static_cast<uint32_t>(log & 0xffffffffu)});
    }
    late_strobes += (dut->o_count >> CNT_SET_LATE) & 1;
    stale_strobes += (dut->o_count >> CNT_SET_STALE) & 1;
    dropped_strobes += (dut->o_count >> CNT_DROPPED) & 1;
    uint64_t report = dut->o_rotator_report;
    if ((report >> REPORT_VALID) & 1) {
      int dropped = static_cast<int>(report & ((1u << REPORT_DROPPED_W) - 1));
      reported_dropped.push_back(dropped);
      check(((dut->o_count >> CNT_DROPPED) & 1) == (dropped != 0 ? 1u : 0u), "turned-off strobe with its report",
            clock);
    } else {
      check(((dut->o_count >> CNT_DROPPED) & 1) == 0, "turned-off strobe without a report", clock);
    }

    bool read_enable = dut->o_setq_rd_en;
    int read_slot = dut->o_setq_rd_slot;
    bool pop = dut->o_setq_pop;
    if (read_enable || pop) {
      check(!queue.empty(), "queue access while empty", clock);
    }

    // Inputs of this clock
    while (next_push < pushes.size() && pushes[next_push].push_clock <= clock) {
      queue.push_back(pushes[next_push].set);
      next_push++;
    }
    for (int lane = 0; lane < LANES; lane++) {
      Sample sample = clock < static_cast<int>(scenario.data.size()) ? scenario.data[clock].lane[lane] : Sample();
      put_bits(dut->i_data, 32 * lane, 16, static_cast<uint16_t>(sample.re));
      put_bits(dut->i_data, 32 * lane + 16, 16, static_cast<uint16_t>(sample.im));
    }
    dut->i_marker = 0;
    dut->i_notice = 0;
    dut->i_cw_mode = static_cast<uint8_t>(scenario.cw_banks);
    for (const Marker& marker : scenario.markers) {
      if (marker.group == clock) {
        uint64_t bank = static_cast<uint64_t>(marker.bank);
        dut->i_marker = (1ull << 46) | (static_cast<uint64_t>(marker.pulse) << 3) | (bank << 2);
      }
      if (marker.cw && marker.notice_clock == clock) {
        // The other bank's fields hold values that must not be taken
        uint64_t age = static_cast<uint64_t>(marker.age) & 0x3ff;
        uint64_t bank = static_cast<uint64_t>(marker.bank);
        uint64_t offset = static_cast<uint64_t>(marker.offset) & 0x3ff;
        dut->i_notice = (1ull << 55) | (age << 45) | (offset << 35) | (static_cast<uint64_t>(marker.pulse) << 3) |
                        (bank << 2);
        uint32_t other_gate = static_cast<uint32_t>(random_range(0, 65535));
        uint32_t other_coarse = static_cast<uint32_t>(random_range(0, 32767));
        uint32_t gate = static_cast<uint32_t>(marker.gate_delay);
        uint32_t coarse = static_cast<uint32_t>(marker.coarse_delay);
        dut->i_gate_delay = marker.bank ? (gate << 16) | other_gate : (other_gate << 16) | gate;
        dut->i_coarse_delay = marker.bank ? (coarse << 15) | other_coarse : (other_coarse << 15) | coarse;
      }
    }
    dut->i_gate_stop = clock == scenario.gate_stop;
    bool flush = false;
    for (int flush_clock : scenario.flushes) {
      flush = flush || flush_clock == clock;
    }
    dut->i_flush = flush;
    dut->i_setq_valid = !queue.empty();
    for (int word = 0; word < 4; word++) {
      dut->i_setq_header[word] = 0;
    }
    if (!queue.empty()) {
      put_bits(dut->i_setq_header, 71, 16, queue.front().pulse);
    }
    pack_slot(dut, read_data);

    tick(dut);

    // Queue model after the edge
    if (read_enable && !queue.empty()) {
      read_data = queue.front().slot[read_slot];
    }
    if (flush) {
      queue.clear();
    } else if (pop && !queue.empty()) {
      queue.pop_front();
    }
  }

  if (clocks < full) {
    return;
  }

  // Log and counters
  bool log_ok = logged.size() == scenario.log.size();
  for (size_t entry = 0; log_ok && entry < logged.size(); entry++) {
    log_ok = logged[entry].code == scenario.log[entry].code && logged[entry].pulse == scenario.log[entry].pulse &&
             logged[entry].info == scenario.log[entry].info;
  }
  if (!log_ok) {
    for (const LogEntry& entry : logged) {
      std::printf("logged code %d pulse %u info %u\n", entry.code, entry.pulse, entry.info);
    }
  }
  check(log_ok, "log entries", clocks);
  int late = 0;
  int stale = 0;
  for (const LogEntry& entry : scenario.log) {
    late += entry.code == LOG_SET_LATE;
    stale += entry.code == LOG_SET_STALE;
  }
  check(late_strobes == late && stale_strobes == stale, "counter strobes", clocks);
  check(queue.empty(), "every set consumed", clocks);

  // Turned-off members of each stepping pulse, in the order of the reports
  if (!scenario.dropped.empty()) {
    bool dropped_ok = reported_dropped.size() >= scenario.dropped.size();
    int nonzero = 0;
    for (size_t pulse = 0; dropped_ok && pulse < scenario.dropped.size(); pulse++) {
      dropped_ok = reported_dropped[pulse] == scenario.dropped[pulse];
      nonzero += scenario.dropped[pulse] != 0;
      if (!dropped_ok) {
        std::printf("pulse %zu: turned-off members %d expected %d\n", pulse, reported_dropped[pulse],
                    scenario.dropped[pulse]);
      }
    }
    check(dropped_ok, "turned-off members in the reports", clocks);
    check(dropped_strobes == nonzero, "turned-off strobes", clocks);
  }
}

int main(int argc, char** argv) {
  context = new VerilatedContext;
  context->commandArgs(argc, argv);
  std::string test = "random";
  unsigned seed = 1;
  for (int arg = 1; arg < argc; arg++) {
    if (std::strncmp(argv[arg], "+test=", 6) == 0) {
      test = argv[arg] + 6;
    } else if (std::strncmp(argv[arg], "+seed=", 6) == 0) {
      seed = static_cast<unsigned>(std::strtoul(argv[arg] + 6, nullptr, 0));
    }
  }
  rng.seed(seed);

  Vprt_taps* dut = new Vprt_taps{context};
  if (test == "impulse") {
    run(dut, impulse_scenario(), 0);
  } else if (test == "random") {
    run(dut, random_scenario(), 0);
  } else if (test == "fullscale") {
    run(dut, fullscale_scenario(), 0);
  } else if (test == "cw") {
    run(dut, cw_scenario(), 0);
  } else if (test == "cw_pulsed") {
    run(dut, cw_scenario(8, 2), 0);
  } else if (test == "cw_reset") {
    // Reset in the lead of a CW switch, then a new CW run from reset
    Scenario first = cw_scenario();
    run(dut, first, first.markers[4].group - 20);
    run(dut, cw_scenario(), 0);
  } else if (test == "steps") {
    run(dut, steps_scenario(), 0);
  } else if (test == "cw_steps") {
    run(dut, cw_steps_scenario(), 0);
  } else if (test == "cw_cancel") {
    run(dut, cw_cancel_scenario(), 0);
  } else if (test == "flush") {
    run(dut, flush_scenario(), 0);
  } else if (test == "reset") {
    // Reset in the middle of a pulse, then a set queued in the first clock
    Scenario first = random_scenario();
    run(dut, first, first.markers[1].group + 150);
    Scenario second = fullscale_scenario();
    second.markers[0].group = 40;
    run(dut, second, 0);
  } else {
    std::printf("ERROR unknown test %s\n", test.c_str());
    failed++;
  }

  dut->final();
  delete dut;

  std::printf("%s %s build %s seed %u\n", failed == 0 ? "PASS" : "FAIL", test.c_str(), BUILD_M ? "M" : "W", seed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
