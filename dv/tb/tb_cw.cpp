// =============================================================================
// tb_cw.cpp : continuous-wave mode top-level tests
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include "prt_cw.h"
#include "prt_scene_bt.h"
#include "tb_cw_common.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescBase = 0x0100000;
constexpr int kFirstTriggerDelay = 9000;

// A trigger-sourced CW scene needs gate_delay + D of at least the largest
// age of a notice, late + 11 for a flywheel update
constexpr int kNoticeMin = kLateMax + 11;

// A status read that sees IDLE ends within this many clocks of its rise
constexpr int kIdlePollClocks = 64;

constexpr double kFastMps = 2500.0;

// =============================================================================
// Scenes
// =============================================================================

// Fetch a descriptor and return its reason code
int load(Env& env, const Scene& c, int slot, bool corrupt_crc = false) {
  return env.load_scene(c, desc_address(kDescBase, slot), corrupt_crc);
}

// Triggers every pri clocks from first, with a random sub-clock rise and a
// jitter of up to jitter clocks either way
void periodic(Env& env, int64_t first, int count, int pri, int jitter, std::mt19937& rng) {
  std::uniform_real_distribution<double> offset(0.0, kClockPs * 0.999);
  std::uniform_int_distribution<int> shift(-jitter, jitter);
  for (int k = 0; k < count; ++k) {
    int64_t cycle = first + int64_t(k) * pri + (k ? shift(rng) : 0);
    env.trigger.at_cycle(cycle, offset(rng), 6);
  }
}

// =============================================================================
// Stimulus
// =============================================================================

// Linear chirp of period samples per channel sweeping span of the sample
// rate, centred on zero; channel c starts c / 4 of a period later
std::complex<double> chirp_sample(int64_t n, int64_t period, double span, double amplitude) {
  int64_t u = ((n % period) + period) % period;
  double slope = span / double(period);
  double turns = -0.5 * span * double(u) + 0.5 * slope * double(u) * double(u);
  turns -= std::floor(turns);
  return std::polar(amplitude, 2.0 * M_PI * turns);
}

void chirp_stimulus(Env& env, int64_t period, double span, double amplitude) {
  env.stimulus = [=](int64_t clock, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (int l = 0; l < kLanes; ++l) {
      int64_t n = kBuild == Build::W ? 4 * clock + l : clock + l * period / 4;
      std::complex<double> v = chirp_sample(n, period, span, amplitude);
      g.lane[l] = {int16_t(std::lround(v.real())), int16_t(std::lround(v.imag()))};
    }
  };
}

// =============================================================================
// Update plans
// =============================================================================

// Expected output of a run whose drain begins in clock drain (kGateOpen
// while it goes on)
SamplePathResult cw_expected(const Env& env, const std::vector<CwUpdatePlan>& updates, Mode mode, int64_t drain,
                             const PathSetting& setting = PathSetting()) {
  SamplePathConfig config = cw_config(mode);
  config.agc_automatic = setting.agc_automatic;
  config.agc_target = setting.agc_target;
  return run_sample_path(env.input, cw_plays(updates, kBuild, mode, drain), config);
}

// Updates of the internal source, from the strobes seen inside the block
std::vector<PulseEvent> internal_updates(Env& env, const Scene& s, int64_t from, int64_t to, uint32_t first_pulse = 0,
                                         uint32_t first_cpi = 0) {
  std::vector<PulseEvent> updates;
  for (int64_t strobe : env.strobe_clocks) {
    if (strobe < from || strobe >= to) continue;
    PulseEvent e;
    e.ref = strobe + kInternalRefAfterStrobe;
    size_t k = updates.size();
    e.pulse = first_pulse + uint32_t(k);
    e.cpi = first_cpi + uint32_t(k / s.cpi_len);
    e.cpi_first = k % s.cpi_len == 0;
    e.triggered = false;
    if (k > 0 && e.ref - updates.back().ref != int64_t(s.pri)) {
      env.error("internal update " + std::to_string(k) + " comes " + std::to_string(e.ref - updates.back().ref) +
                " clocks after the one before, PRI is " + std::to_string(s.pri));
    }
    updates.push_back(e);
  }
  return updates;
}

SamplePathResult compare_bit_true(Env& env, const std::vector<CwUpdatePlan>& updates, int64_t drain, int64_t from,
                                  int64_t to, const std::string& what, const PathSetting& setting = PathSetting()) {
  SamplePathResult bit = cw_expected(env, updates, Mode::BitTrue, drain, setting);
  if (env.compare(bit, from, to, what + ", bit-true")) describe_mismatches(env, bit, from, to, what);
  return bit;
}

// Bit-true sets of a run, in order
std::vector<CoefSet> run_sets(const std::vector<CwUpdatePlan>& updates) {
  std::vector<CoefSet> sets;
  for (const PulsePlay& play : cw_plays(updates, kBuild, Mode::BitTrue)) sets.push_back(play.set);
  return sets;
}

bool same_set(const CoefSet& a, const CoefSet& b) {
  for (int t = 0; t < kTaps; ++t) {
    const Slot& x = a.slot[size_t(t)];
    const Slot& y = b.slot[size_t(t)];
    if (x.valid != y.valid || (x.valid && x.delay != y.delay)) return false;
    for (int c = 0; c < kMaxChannels && x.valid; ++c) {
      if (x.w0[c].re != y.w0[c].re || x.w0[c].im != y.w0[c].im || x.w1[c].re != y.w1[c].re ||
          x.w1[c].im != y.w1[c].im) {
        return false;
      }
    }
  }
  return true;
}

int valid_slots(const CoefSet& set) {
  int n = 0;
  for (const Slot& s : set.slot) n += s.valid;
  return n;
}

// Output of one still set over the raw input, delayed by the coarse delay
// and Lambda and read only where the gate was open; every output clock in
// [from, to) must match, whatever the switches in between
void check_delayed_copy(Env& env, const std::vector<DacGroup>& output, const CoefSet& set, int coarse,
                        int64_t gate_open, int64_t gate_close, int64_t from, int64_t to, const std::string& what) {
  const int spc = samples_per_clock(kBuild);
  to = std::min<int64_t>(to, int64_t(output.size()));
  auto input_at = [&](int channel, int64_t sample) -> std::complex<int64_t> {
    int64_t clock = kBuild == Build::W ? (sample >= 0 ? sample / 4 : -1) : sample;
    int lane = kBuild == Build::W ? int(sample - 4 * clock) : channel;
    if (clock < gate_open || clock >= gate_close || clock >= int64_t(env.input.size())) return {0, 0};
    const AdcGroup& g = env.input[size_t(clock)];
    if (!((g.valid >> lane) & 1u)) return {0, 0};
    return {g.lane[size_t(lane)].re, g.lane[size_t(lane)].im};
  };
  int mismatches = 0;
  for (int64_t m = from; m < to; ++m) {
    int64_t t = m - kLatencyClocks - coarse;
    for (int l = 0; l < kLanes; ++l) {
      int channel = kBuild == Build::W ? 0 : l;
      int64_t sample = kBuild == Build::W ? int64_t(spc) * t + l : t;
      int64_t re = 0;
      int64_t im = 0;
      for (const Slot& slot : set.slot) {
        if (!slot.valid) continue;
        std::complex<int64_t> x0 = input_at(channel, sample - slot.delay);
        std::complex<int64_t> x1 = input_at(channel, sample - slot.delay - 1);
        const Coef& w0 = slot.w0[size_t(channel)];
        const Coef& w1 = slot.w1[size_t(channel)];
        re += w0.re * x0.real() - w0.im * x0.imag() + w1.re * x1.real() - w1.im * x1.imag();
        im += w0.re * x0.imag() + w0.im * x0.real() + w1.re * x1.imag() + w1.im * x1.real();
      }
      Cplx16 want{agc_output(re, kUnity, nullptr), agc_output(im, kUnity, nullptr)};
      const Cplx16& seen = output[size_t(m)].lane[size_t(l)];
      if (want != seen) {
        if (mismatches < 8) {
          std::printf("ERROR %s output clock %lld lane %d: delayed copy (%d,%d), seen (%d,%d)\n", what.c_str(),
                      (long long)m, l, want.re, want.im, seen.re, seen.im);
        }
        ++mismatches;
      }
    }
  }
  if (mismatches) {
    env.error(what + ": " + std::to_string(mismatches) + " output lanes differ from the delayed copy of the input");
  }
}

int64_t first_marker(const SamplePathResult& r) { return r.marker_clocks.empty() ? 0 : r.marker_clocks.front(); }

void expect_no_set_faults(Env& env) {
  env.expect_eq("SET_LATE counter", 0, counter(env, 10));
  env.expect_eq("SET_STALE counter", 0, counter(env, 11));
}

// =============================================================================
// Scene swaps
// =============================================================================

// A run of scenes of one mode, scene j active from CPI j. Each descriptor is
// rung once the CPI before has released its first update, which frees the
// bank, and must be pending before the strobe that starts the next CPI.
struct SwapRun {
  std::vector<Scene> scenes;
  std::vector<CwUpdatePlan> updates;
  int64_t first = 0;
};

void swap_run(Env& env, SwapRun& run, int cpis_per_scene, int jitter) {
  std::mt19937 rng(env.seed);
  const Scene& s0 = run.scenes.front();
  const int pri = int(s0.pri);
  const int cpi = int(s0.cpi_len) * cpis_per_scene;
  const bool internal = run.scenes.front().update_internal;
  const int count = int(run.scenes.size());
  env.expect_eq("first scene", REASON_OK, load(env, run.scenes.front(), 0));
  int64_t enabled = enable(env);
  run.first = enabled + kFirstTriggerDelay;
  if (!internal) periodic(env, run.first, count * cpi, pri, jitter, rng);

  // Clock of update k: scheduled for the trigger source, seen for the
  // internal one
  auto update_clock = [&](int k) -> int64_t {
    if (!internal) return run.first + int64_t(k) * pri;
    while (int(env.strobe_clocks.size()) <= k) {
      env.run(64);
      if (int64_t(env.input.size()) > enabled + kFirstTriggerDelay + int64_t(k + 2) * pri) return -1;
    }
    return env.strobe_clocks[size_t(k)] + kInternalRefAfterStrobe;
  };
  std::vector<int64_t> starts;
  for (int j = 1; j < count; ++j) {
    int64_t start = update_clock((j - 1) * cpi);
    if (start < 0) {
      env.error("no update strobe for scene " + std::to_string(j - 1));
      return;
    }
    run_to(env, start + int64_t(s0.gate_delay) + int64_t(s0.coarse_delay) + 300);
    int reason = load(env, run.scenes[size_t(j)], j % 3);
    env.expect_eq("swap " + std::to_string(j) + " reason", REASON_OK, uint64_t(reason));
    int64_t strobe = start + int64_t(cpi - 1) * pri + kStrobeAfterRef;
    if (int64_t(env.input.size()) + 50 > strobe) {
      env.error("swap " + std::to_string(j) + " pending only at clock " + std::to_string(env.input.size()) +
                ", strobe of the CPI boundary at " + std::to_string(strobe));
    }
  }
  int64_t end = run.first + int64_t(count) * cpi * pri - pri / 2;
  if (internal) {
    int64_t last = update_clock(count * cpi - 1);
    end = (last < 0 ? int64_t(env.input.size()) : last) + pri / 2;
  }
  run_to(env, end);

  std::vector<PulseEvent> events;
  if (internal) {
    events = internal_updates(env, s0, 0, int64_t(env.input.size()));
  } else {
    events = decide_triggers(env.trigger_levels, scene_trigger_config(s0, run.first)).pulses;
  }
  std::vector<const Scene*> scene_of;
  for (size_t k = 0; k < events.size(); ++k) {
    scene_of.push_back(&run.scenes[std::min(k / size_t(cpi), size_t(count - 1))]);
  }
  run.updates = cw_updates(events, scene_of);
}

// Records of the CPIs that the next CPI closed, each in the clock after the
// next CPI's first marker, with every update counted and nothing broken
void check_records(Env& env, const std::vector<CwUpdatePlan>& updates, const SamplePathResult& bit, const Scene& s) {
  std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue);
  int checked = 0;
  for (const auto& item : cw_record_clocks(plays, bit)) {
    if (item.second >= int64_t(env.output.size())) continue;
    const Record* found = find_record(env, item.first);
    std::string what = "record of CPI " + std::to_string(item.first);
    if (!found) {
      env.error("no " + what);
      continue;
    }
    env.expect_eq(what + " clock", uint64_t(item.second), uint64_t(found->cycle));
    env.expect_eq(what + " scene_id", s.scene_id, record_field(*found, kRecordSceneLsb, 32));
    env.expect_eq(what + " pulses", s.cpi_len, record_field(*found, kRecordPulsesLsb, 11));
    env.expect_eq(what + " broken", 0, record_field(*found, kRecordBrokenLsb, 1));
    env.expect_eq(what + " set_faults", 0, record_field(*found, kRecordSetFaultsLsb, 8));
    ++checked;
  }
  if (checked == 0) env.error("no record checked");
}

// =============================================================================
// top_cw_still
// =============================================================================

// Two still echoes under a continuous chirp, with the coarse delay and a
// trigger jitter of two clocks, over 200 updates
void test_still(Env& env) {
  Scene c = cw_scene(0xC1);
  Scene& s = c;
  s.coarse_delay = 600;
  const int spc = samples_per_clock(kBuild);
  const double base = double(spc) * s.coarse_delay;
  add_target(s, base + (kBuild == Build::W ? 1234.0 : 300.0), 0.3, 0.0);
  add_target(s, base + (kBuild == Build::W ? 5000.5 : 1500.5), 0.2, 0.0);
  const int count = 200;
  chirp_stimulus(env, 2000, 0.8, 12000.0);

  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, count + 1, int(s.pri), 2, rng);
  run_to(env, first + int64_t(count) * s.pri - int64_t(s.pri) / 2);

  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
  env.expect_eq("updates", uint64_t(count), triggers.pulses.size());
  int64_t end = int64_t(env.input.size());
  auto updates = one_scene(triggers.pulses, s);
  SamplePathResult bit = compare_bit_true(env, updates, kGateOpen, 0, end, "still target under a chirp");
  expect_markers(env, bit, 0, end, "still target: markers");

  // Every update has the same set, so the output is one delayed copy
  std::vector<CoefSet> sets = run_sets(updates);
  if (sets.empty() || valid_slots(sets.front()) != 2) {
    env.error("stimulus does not give two slots");
    return;
  }
  for (size_t k = 1; k < sets.size(); ++k) {
    if (!same_set(sets[k], sets.front())) env.error("set of update " + std::to_string(k) + " differs from the first");
  }
  // The model must agree with the copy too, or the copy proves nothing
  std::vector<DacGroup> seen;
  for (const OutputClock& o : env.output) seen.push_back(o.dac);
  int64_t open = cw_update_start(updates.front().event, s);
  check_delayed_copy(env, seen, sets.front(), int(s.coarse_delay), open, end, first_marker(bit), end, "still target");
  check_delayed_copy(env, bit.out, sets.front(), int(s.coarse_delay), open, end, first_marker(bit), end,
                     "bit-true model of the still target");
  env.expect_eq("log entries", 0, env.read(PRT_REG_LOG_STATUS) & PRT_LOG_COUNT_MASK);
  expect_no_set_faults(env);
  env.expect_eq("PULSES counter", uint64_t(count), counter(env, 0));
  check_records(env, updates, bit, s);
}

// =============================================================================
// top_cw_taps_move
// =============================================================================

// Scenes whose 32 taps sit at low delays from 0, at high delays up to the
// largest, and packed into single window words; every target moves at
// 2,500 m/s, so every coefficient also changes from update to update
Scene spread_scene(uint32_t id, int kind, bool internal, int coarse, int gate_delay) {
  Scene c = cw_scene(id, internal);
  Scene& s = c;
  s.cpi_len = 2;
  s.coarse_delay = uint32_t(coarse);
  s.gate_delay = uint32_t(gate_delay);
  const double base = double(samples_per_clock(kBuild)) * coarse;
  const int largest = tap_delay_max(kBuild);
  for (int t = 0; t < kTaps; ++t) {
    double d = 0.0;
    double mps = kFastMps;
    switch (kind) {
      case 0:  // low, from 0
        d = 5.0 * t + (t == 0 ? 0.1 : 0.85);
        break;
      case 1:  // high, up to the largest delay, closing
        d = largest - 7.0 * t + 0.1;
        mps = -kFastMps;
        break;
      default:  // one word per copy, every word in one bank
        if (kBuild == Build::W) {
          d = 32.0 * 200 + t + 0.5;
        } else {
          d = 8.0 * (120 + 2 * (t / 8)) + (t % 8) + 0.5;
        }
        break;
    }
    add_target(s, base + d, 0.012, mps);
  }
  return c;
}

void check_full_sets(Env& env, const std::vector<CwUpdatePlan>& updates) {
  std::vector<CoefSet> sets = run_sets(updates);
  for (size_t k = 0; k < sets.size(); ++k) {
    if (valid_slots(sets[k]) != kTaps) {
      env.error("stimulus: set of update " + std::to_string(k) + " has " + std::to_string(valid_slots(sets[k])) +
                " slots");
      return;
    }
    if (k > 0 && same_set(sets[k], sets[k - 1])) env.error("stimulus: set of update " + std::to_string(k) + " repeats");
    for (int i = 0; i < kTaps; ++i) {
      const Slot& slot = sets[k].slot[size_t(i)];
      if (slot.w0[0].re == 0 && slot.w0[0].im == 0 && slot.w1[0].re == 0 && slot.w1[0].im == 0) {
        env.error("stimulus: slot " + std::to_string(i) + " of update " + std::to_string(k) + " is zero");
        return;
      }
    }
  }
}

void test_taps_move(Env& env) {
  const int order[] = {0, 1, 2, 1, 0, 2, 0, 1, 2, 1, 0, 2, 0, 1, 2, 1, 0, 2};
  SwapRun run;
  uint32_t id = 0xC200;
  for (int kind : order) run.scenes.push_back(spread_scene(id++, kind, false, 16, 16));
  env.converter.config.amplitude = 8000;
  bring_up(env);
  swap_run(env, run, 1, 1);
  int64_t end = int64_t(env.input.size());
  check_full_sets(env, run.updates);
  SamplePathResult bit = compare_bit_true(env, run.updates, kGateOpen, 0, end, "every tap moving at every switch");
  expect_markers(env, bit, 0, end, "taps moving: markers");
  expect_no_set_faults(env);
}

// =============================================================================
// top_cw_notice
// =============================================================================

// Every tap of every copy moves to large group delays whose first words all
// lie in one bank, the other bank at the next scene
Scene bank_scene(uint32_t id, int parity, bool internal, int coarse, int gate_delay) {
  Scene c = cw_scene(id, internal);
  Scene& s = c;
  s.cpi_len = 2;
  s.coarse_delay = uint32_t(coarse);
  s.gate_delay = uint32_t(gate_delay);
  const double base = double(samples_per_clock(kBuild)) * coarse;
  for (int t = 0; t < kTaps; ++t) {
    int k = t % 8;
    int copy = t / 8;
    int group = 1000 + 8 * parity + 16 * k + 2 * copy;
    double d = kBuild == Build::W ? 4.0 * group + 1.5 : double(group) + 0.5;
    add_target(s, base + d, 0.012, kFastMps);
  }
  return c;
}

void notice_case(Env& env, bool internal, int coarse, int gate_delay, const std::string& what) {
  SwapRun run;
  uint32_t id = internal ? 0xC380 : 0xC300;
  for (int j = 0; j < 12; ++j) run.scenes.push_back(bank_scene(id++, j % 2, internal, coarse, gate_delay));
  bring_up(env);

  // One clock less notice than the least allowed is refused
  if (!internal && coarse + gate_delay > 0) {
    Scene short_notice = bank_scene(0xC3FF, 0, false, coarse - 1, gate_delay);
    env.expect_eq(what + ": notice one clock short", REASON_RANGE, uint64_t(load(env, short_notice, 2)));
  }
  swap_run(env, run, 1, 0);
  int64_t end = int64_t(env.input.size());
  check_full_sets(env, run.updates);
  SamplePathResult bit = compare_bit_true(env, run.updates, kGateOpen, 0, end, what);
  expect_markers(env, bit, 0, end, what + ": markers");
  expect_no_set_faults(env);
}

void test_notice(Env& env) {
  notice_case(env, false, kNoticeMin, 0, "shortest notice, trigger source");
  notice_case(env, true, 0, 0, "shortest notice, internal source");
}

// =============================================================================
// top_cw_trigger and top_cw_internal
// =============================================================================

Scene mixed_scene(uint32_t id, bool internal) {
  Scene c = cw_scene(id, internal);
  Scene& s = c;
  s.coarse_delay = 40;
  const double base = double(samples_per_clock(kBuild)) * s.coarse_delay;
  add_target(s, base + 100.25, 0.2, 0.0);
  add_target(s, base + (kBuild == Build::W ? 3000.5 : 900.5), 0.2, 300.0);
  add_target(s, base + (kBuild == Build::W ? 7000.75 : 1800.75), 0.2, -kFastMps);
  return c;
}

void check_trigger_counters(Env& env, const TriggerResult& r) {
  env.expect_eq("PULSES counter", r.pulses.size(), counter(env, 0));
  env.expect_eq("TRIGGERS counter", uint64_t(r.triggers), counter(env, 1));
  env.expect_eq("GLITCHES counter", uint64_t(r.glitches), counter(env, 2));
  env.expect_eq("EARLY counter", uint64_t(r.early), counter(env, 3));
  env.expect_eq("MISSING counter", uint64_t(r.missing), counter(env, 4));
  env.expect_eq("LATE counter", uint64_t(r.late), counter(env, 5));
  env.expect_eq("LOCK_LOST counter", uint64_t(r.lock_lost), counter(env, 6));
}

bool any_broken_record(Env& env) {
  for (const Record& r : env.records) {
    if (record_field(r, kRecordBrokenLsb, 1)) return true;
  }
  return false;
}

// A loss of lock is decided with the strobe that the lost window would have
// had, late + 10 clocks after its predicted reference
int64_t lock_loss_clock(const Scene& s, const TriggerResult& triggers) {
  return triggers.pulses.back().ref + int64_t(s.pri) + std::min<int64_t>(s.late, kLateMax) + kStrobeAfterRef;
}

// A glitch, an early and a missing trigger in the second CPI, then the
// triggers stop and lock is lost, and the run drains
void test_trigger(Env& env) {
  Scene c = mixed_scene(0xC4, false);
  Scene& s = c;
  s.cpi_len = 8;
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  const int count = 20;
  for (int k = 0; k < count; ++k) {
    if (k == 12) continue;
    env.trigger.at_cycle(first + int64_t(k) * s.pri, 700.0, 6);
  }
  env.trigger.at_cycle(first + 9 * int64_t(s.pri) + 1500, 300.0, 2);
  env.trigger.at_cycle(first + 10 * int64_t(s.pri) - 900, 100.0, 6);
  int64_t last = first + int64_t(count - 1) * s.pri;
  run_to(env, last + 4 * int64_t(s.pri) + s.coarse_delay + kDrainClocks + 2000);
  env.expect_eq("STATUS.LOCK_LOST", PRT_STATUS_LOCK_LOST, env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST);

  // The block stays enabled and armed after the loss of lock, so it is idle
  // once the host clears the enable
  env.write(PRT_REG_CTRL, kManual);
  if (!wait_idle(env, 200)) env.error("block not idle at once after the disable that follows the loss of lock");

  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
  int glitch = 0, early = 0, missing = 0;
  for (const TriggerFault& f : triggers.faults) {
    if (f.entry.pulse >= 16) continue;
    glitch += f.entry.code == LOG_GLITCH;
    early += f.entry.code == LOG_EARLY;
    missing += f.entry.code == LOG_MISSING;
  }
  if (glitch != 1 || early != 1 || missing != 1) env.error("stimulus does not give one fault of each kind");
  env.expect_eq("lock lost", 1, uint64_t(triggers.lock_lost));

  int64_t end = int64_t(env.input.size());
  auto updates = one_scene(triggers.pulses, s);
  SamplePathResult bit =
      compare_bit_true(env, updates, lock_loss_clock(s, triggers), 0, end, "trigger faults and loss of lock");
  expect_markers(env, bit, 0, end, "trigger faults: markers");
  std::vector<LogEntry> expected = fault_entries(triggers);
  check_log(env, "trigger faults", expected);
  check_trigger_counters(env, triggers);
  if (!any_broken_record(env)) env.error("no record marked broken after the loss of lock");
}

// Internal source with the trigger input toggling at random all the time
void test_internal(Env& env) {
  Scene c = mixed_scene(0xC5, true);
  Scene& s = c;
  s.cpi_len = 8;
  const int count = 40;
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("CW scene, internal source", REASON_OK, load(env, c, 0));
  int64_t enabled = enable(env);
  std::printf("internal source enabled at clock %lld\n", (long long)enabled);
  std::fflush(stdout);
  std::uniform_int_distribution<int> gap(1, 900);
  std::uniform_int_distribution<int> width(1, 12);
  std::uniform_real_distribution<double> offset(0.0, kClockPs * 0.999);
  for (int64_t t = enabled + 10; t < enabled + kFirstTriggerDelay + int64_t(count + 2) * s.pri; t += gap(rng)) {
    env.trigger.at_cycle(t, offset(rng), width(rng));
  }
  run_to(env, enabled + kFirstTriggerDelay + int64_t(count) * s.pri);
  int64_t end = int64_t(env.input.size());

  auto updates = internal_updates(env, s, 0, end);
  if (updates.size() < size_t(count)) {
    env.error("internal source issued " + std::to_string(updates.size()) + " updates");
    return;
  }
  SamplePathResult bit =
      compare_bit_true(env, one_scene(updates, s), kGateOpen, 0, end, "internal source, trigger toggling");
  expect_markers(env, bit, 0, end, "internal source: markers");
  check_log(env, "internal source", {});
  for (int i = 1; i <= 6; ++i) env.expect_eq("trigger counter " + std::to_string(i), 0, counter(env, i));
  // Updates go on while the counter is read
  size_t before = env.strobe_clocks.size();
  uint32_t pulses = counter(env, 0);
  if (pulses < before || pulses > env.strobe_clocks.size()) {
    env.error("PULSES counter " + std::to_string(pulses) + ", " + std::to_string(before) + " strobes seen");
  }
}

// =============================================================================
// top_cw_swap
// =============================================================================

void expect_reject(Env& env, const std::string& what, int reason, int result, uint32_t active) {
  env.expect_eq(what + " reason", uint64_t(reason), uint64_t(result));
  env.expect_eq(what + " keeps the active scene", active, env.read(PRT_REG_SCENE_ACTIVE));
}

// Swap to a scene with the same D, then rejects of another D, of a pulsed
// scene, of a scene with clutter and of a bad CRC, all while the CW run goes
// on
void test_swap(Env& env) {
  Scene a = mixed_scene(0xC6A, false);
  a.cpi_len = 4;
  Scene b = a;
  b.scene_id = 0xC6B;
  b.target[1].vy = velocity_word(-1000.0);
  b.target[2].y += 4000;
  const int pri = int(a.pri);
  const int cpi = int(a.cpi_len);
  const int count = 6 * cpi;
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, load(env, a, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, count + 1, pri, 0, rng);

  // B with the same D takes over at the start of CPI 2
  run_to(env, first + int64_t(cpi) * pri + 500);
  env.expect_eq("swap with the same D", REASON_OK, uint64_t(load(env, b, 1)));
  int64_t accepted = int64_t(env.input.size());
  if (accepted + 50 > first + int64_t(2 * cpi - 1) * pri + kStrobeAfterRef) env.error("swap pending too late");

  // Rejects in CPIs 3 and 4, each in mid-CPI
  run_to(env, first + int64_t(3 * cpi) * pri + pri / 2);
  env.expect_eq("SCENE_ACTIVE after the swap", 0xC6B, env.read(PRT_REG_SCENE_ACTIVE));
  Scene other_d = b;
  other_d.scene_id = 0xC6C;
  other_d.coarse_delay += 1;
  std::vector<int64_t> rejected;
  expect_reject(env, "another D", REASON_STEP, load(env, other_d, 2), 0xC6B);
  rejected.push_back(int64_t(env.input.size()));
  Scene pulsed = b;
  pulsed.scene_id = 0xC6D;
  pulsed.cw_mode = false;
  expect_reject(env, "pulsed scene in a CW run", REASON_MODE, load(env, pulsed, 0), 0xC6B);
  rejected.push_back(int64_t(env.input.size()));
  run_to(env, first + int64_t(4 * cpi + 1) * pri + pri / 3);
  Scene clutter = b;
  clutter.scene_id = 0xC6E;
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE | PRT_CTRL_CLUTTER_ENABLE);
  expect_reject(env, "CW scene with clutter on", REASON_RANGE, load(env, clutter, 2), 0xC6B);
  rejected.push_back(int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  Scene bad = b;
  bad.scene_id = 0xC6F;
  expect_reject(env, "bad descriptor mid-CPI", REASON_CRC, load(env, bad, 0, true), 0xC6B);
  rejected.push_back(int64_t(env.input.size()));
  run_to(env, first + int64_t(count) * pri - pri / 2);
  int64_t end = int64_t(env.input.size());

  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(a, first));
  std::vector<const Scene*> scene_of;
  for (size_t k = 0; k < triggers.pulses.size(); ++k) scene_of.push_back(k >= size_t(2 * cpi) ? &b : &a);
  SamplePathResult bit =
      compare_bit_true(env, cw_updates(triggers.pulses, scene_of), kGateOpen, 0, end, "swaps and rejects");
  expect_markers(env, bit, 0, end, "swaps and rejects: markers");
  // Each entry carries the pulse of the last output marker at its result,
  // which the result clock fixes to within the poll of the result
  std::vector<LogEntry> seen = env.drain_log();
  const int reasons[] = {REASON_STEP, REASON_MODE, REASON_RANGE, REASON_CRC};
  if (seen.size() != 4) env.error("log has " + std::to_string(seen.size()) + " entries, expected 4");
  for (size_t i = 0; i < seen.size() && i < 4; ++i) {
    std::string what = "log entry " + std::to_string(i);
    env.expect_eq(what + " code", LOG_DESC_REJECT, uint64_t(seen[i].code));
    env.expect_eq(what + " reason", uint64_t(reasons[i]), seen[i].info);
    uint32_t latest = 0;
    uint32_t before = 0;
    for (size_t k = 0; k < bit.marker_clocks.size(); ++k) {
      if (bit.marker_clocks[k] > rejected[i]) break;
      before = latest;
      latest = triggers.pulses[k].pulse & 0xFFFF;
    }
    if (seen[i].pulse != latest && seen[i].pulse != before) {
      env.error(what + " pulse " + std::to_string(seen[i].pulse) + ", last marker before its result " +
                std::to_string(latest));
    }
  }
  env.expect_eq("DESC_REJECTED", 4, counter(env, 13));
  expect_no_set_faults(env);
}

// =============================================================================
// top_cw_drain
// =============================================================================

// A pulsed scene accepted after a drain, with its plan and a comparison from
// its enable on
void pulsed_after_drain(Env& env, const std::string& what, uint32_t first_pulse, uint32_t first_cpi) {
  Scene p = cw_scene(0xC7F);
  p.cw_mode = false;
  p.gate_width = 512;
  p.cpi_len = 4;
  add_target(p, 333.5, 0.3, 0.0);
  env.expect_eq(what + ": pulsed scene after the drain", REASON_OK, uint64_t(load(env, p, 2)));
  env.expect_eq(what + ": SCENE_ACTIVE", 0xC7F, env.read(PRT_REG_SCENE_ACTIVE));
  int64_t from = enable(env);
  int64_t first = from + kFirstTriggerDelay;
  std::mt19937 rng(env.seed + 7);
  periodic(env, first, 6, int(p.pri), 0, rng);
  // End before the window of a seventh pulse closes
  run_to(env, first + 5 * int64_t(p.pri) + 3000);

  TriggerConfig config = scene_trigger_config(p, first);
  config.first_pulse = first_pulse;
  config.first_cpi = first_cpi;
  check_pulsed(env, p, from, config, 6, what + ": pulsed scene after the drain");
}

void drain_case(Env& env, bool lock_loss) {
  const std::string what = lock_loss ? "loss of lock" : "disable";
  Scene c = mixed_scene(lock_loss ? 0xC72 : 0xC71, false);
  Scene& s = c;
  s.cpi_len = 4;
  s.coarse_delay = 900;
  // Unused in CW, and far longer than the drain
  s.arm_window = 50000;
  const int count = 10;
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq(what + ": CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, count, int(s.pri), 1, rng);

  // Disable in mid-update, or stop the triggers and lose lock; after a loss
  // of lock the host clears the enable once the drain time has passed
  int64_t stop = first + int64_t(count - 1) * s.pri + int64_t(s.pri) / 3;
  run_to(env, stop);
  if (!lock_loss) env.write(PRT_REG_CTRL, kManual);
  int64_t stopped = int64_t(env.input.size());
  int64_t limit = int64_t(s.pri) + s.coarse_delay + kDrainClocks + 2000;
  if (lock_loss) {
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST) != 0; }, 5 * int64_t(s.pri))) {
      env.error(what + ": lock not lost");
    }
    env.run(limit);
    env.write(PRT_REG_CTRL, kManual);
  }
  if (!wait_idle(env, limit)) env.error(what + ": block not idle after the drain");
  int64_t idle = int64_t(env.input.size());
  std::printf("%s: idle %lld clocks after the stop\n", what.c_str(), (long long)(idle - stopped));

  TriggerResult triggers = decide_triggers(levels_between(env, 0, stopped), scene_trigger_config(s, first));
  if (lock_loss) {
    triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
    env.expect_eq(what + ": lock lost", 1, uint64_t(triggers.lock_lost));
  }
  const PulseEvent& final_update = triggers.pulses.back();
  int64_t drain = lock_loss ? lock_loss_clock(s, triggers) : stopped;
  int64_t gate_end = cw_gate_close(final_update, s, drain);
  SamplePathResult bit = compare_bit_true(env, one_scene(triggers.pulses, s), drain, 0, idle, what + " in mid-stream");
  expect_markers(env, bit, 0, idle, what + ": markers");

  // Idle clock of a disable, whatever the last played group holds
  if (!lock_loss) {
    int64_t due = gate_end + int64_t(s.coarse_delay) + kDrainClocks;
    std::printf("%s: STATUS.IDLE seen %lld clocks after its due clock\n", what.c_str(), (long long)(idle - due));
    if (idle < due || idle > due + kIdlePollClocks) {
      env.error(what + ": STATUS.IDLE seen at clock " + std::to_string(idle) + ", due at " + std::to_string(due));
    }
  }

  expect_quiet(env, gate_end, int(s.coarse_delay), idle, what);

  // The last record is written in the clock before STATUS.IDLE rises
  env.run(100);
  for (const Record& r : env.records) {
    std::printf("%s: record of CPI %llu at clock %lld, %llu pulses, broken %llu\n", what.c_str(),
                (unsigned long long)record_field(r, kRecordCpiLsb, 16), (long long)r.cycle,
                (unsigned long long)record_field(r, kRecordPulsesLsb, 11),
                (unsigned long long)record_field(r, kRecordBrokenLsb, 1));
  }
  if (!any_broken_record(env)) env.error(what + ": no record marked broken");
  pulsed_after_drain(env, what, final_update.pulse + 1, final_update.cpi + 1);
}

void test_drain(Env& env) {
  drain_case(env, false);
  drain_case(env, true);
}

// =============================================================================
// top_cw_agc
// =============================================================================

// Automatic gain in CW with a gain change at every CPI boundary: the input
// level steps every CPI, and every output clock is compared bit for bit,
// including the gain taken at each CPI-first marker
void test_agc(Env& env) {
  Scene c = mixed_scene(0xC8, false);
  Scene& s = c;
  s.cpi_len = 4;
  s.agc_init_shift = 16;
  s.agc_init_fine = 0x6000;
  const int count = 24;
  const uint32_t target = 0x3000;
  const int pri = int(s.pri);
  std::mt19937 rng(env.seed);
  int64_t level_origin = 0;
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    int64_t cpi_index = std::max<int64_t>(0, clock - level_origin) / (int64_t(s.cpi_len) * pri);
    int amplitude = 2000 + 3000 * int(cpi_index % 4);
    std::uniform_int_distribution<int> sample(-amplitude, amplitude);
    for (int l = 0; l < kLanes; ++l) g.lane[size_t(l)] = {int16_t(sample(rng)), int16_t(sample(rng))};
  };
  bring_up(env);
  env.write(PRT_REG_AGC_TARGET, target);
  env.expect_eq("CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env, kAutomatic) + kFirstTriggerDelay;
  level_origin = first;
  periodic(env, first, count + 1, pri, 0, rng);
  run_to(env, first + int64_t(count) * pri - pri / 2);
  int64_t end = int64_t(env.input.size());

  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
  auto updates = one_scene(triggers.pulses, s);
  PathSetting agc;
  agc.agc_automatic = true;
  agc.agc_target = target;
  SamplePathResult bit = compare_bit_true(env, updates, kGateOpen, 0, end, "automatic gain in CW", agc);

  // The gain changes at CPI-first markers only, and it does change
  int changes = 0;
  for (size_t k = 1; k < bit.pulse_gains.size(); ++k) {
    bool changed = bit.pulse_gains[k].shift != bit.pulse_gains[k - 1].shift ||
                   bit.pulse_gains[k].fine != bit.pulse_gains[k - 1].fine;
    if (changed && !updates[k].event.cpi_first) env.error("model gain changes inside a CPI");
    changes += changed;
  }
  if (changes < 3) env.error("stimulus changes the gain only " + std::to_string(changes) + " times");
}

// =============================================================================
// top_cw_reset
// =============================================================================

// Reset in mid-update with an access in the first clock after it, then the
// same CW scene again from an immediate reload
void test_reset(Env& env) {
  Scene c = mixed_scene(0xC9, false);
  Scene& s = c;
  s.cpi_len = 4;
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, 6, int(s.pri), 0, rng);
  run_to(env, first + 5 * int64_t(s.pri) + 1234);

  env.reset(8);
  LiteOp op;
  op.write = true;
  op.address = PRT_REG_TRIG_CFG;
  op.data = 0x304;
  op.aw_delay = 0;
  op.w_delay = 0;
  op.read_too = true;
  op.read_address = PRT_REG_ID;
  env.lite.ready_rate = 1.0;
  env.lite.start(op);
  if (!env.run_until([&] { return !env.lite.busy(); }, 100)) env.error("access after reset timed out");
  const LiteOp& r = env.lite.result();
  env.expect_eq("awready in the first clock", 0, uint64_t(r.aw_clock));
  env.expect_eq("wready in the first clock", 0, uint64_t(r.w_clock));
  env.expect_eq("arready in the first clock", 0, uint64_t(r.ar_clock));
  env.expect_eq("ID after reset", 0x50525453u, r.read_data);
  env.expect_eq("write response", 0, uint64_t(r.resp));
  env.lite.ready_rate = 0.7;
  env.expect_eq("SCENE_ACTIVE after reset", 0, env.read(PRT_REG_SCENE_ACTIVE));
  uint32_t status = env.read(PRT_REG_STATUS);
  env.expect_eq("STATUS.IDLE after reset", PRT_STATUS_IDLE, status & PRT_STATUS_IDLE);
  env.expect_eq("STATUS.SCENE_VALID after reset", 0, status & PRT_STATUS_SCENE_VALID);
  for (size_t m = 0; m < env.output.size(); ++m) {
    bool zero = !env.output[m].dac.pulse_marker;
    for (int l = 0; l < kLanes; ++l) zero = zero && env.output[m].dac.lane[size_t(l)] == Cplx16{};
    if (!zero) {
      env.error("output not quiet after reset at clock " + std::to_string(m));
      break;
    }
  }

  // Reload at once and run again
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
  env.expect_eq("reload", REASON_OK, load(env, c, 1));
  int64_t again = enable(env) + 1500;
  periodic(env, again, 9, int(s.pri), 0, rng);
  run_to(env, again + 8 * int64_t(s.pri) + int64_t(s.pri) / 2);
  int64_t end = int64_t(env.input.size());
  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, again));
  SamplePathResult bit =
      compare_bit_true(env, one_scene(triggers.pulses, s), kGateOpen, 0, end, "CW run after a reset in mid-stream");
  expect_markers(env, bit, 0, end, "after reset: markers");
  env.expect_eq("updates after the reset", 9, triggers.pulses.size());
}

// =============================================================================
// Latency and update time in CW
// =============================================================================

void test_latency(Env& env) {
  Scene c = cw_scene(0xCA);
  Scene& s = c;
  s.k_phase = 0;
  add_target(s, 0.0, 0.5, 0.0);
  env.converter.config.amplitude = 0;
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  for (int k = 0; k < 3; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 1000.0, 6);

  // One impulse in the middle of the second update, then silence
  int64_t impulse = first + int64_t(s.pri) + int64_t(s.pri) / 2;
  run_to(env, impulse);
  env.converter.config.full_scale = true;
  env.tick();
  env.converter.config.full_scale = false;
  env.run(400);
  int64_t seen = -1;
  for (int64_t m = impulse; m < int64_t(env.output.size()); ++m) {
    if (env.output[size_t(m)].dac.lane[0] != Cplx16{}) {
      seen = m;
      break;
    }
  }
  if (seen < 0) {
    env.error("no output from the impulse");
    return;
  }
  std::printf("CW latency measured at the ports: %lld clocks, package constant %d, target at most %d\n",
              (long long)(seen - impulse), kLatencyClocks, kLatencyMaxClocks);
  env.expect_eq("latency", uint64_t(kLatencyClocks), uint64_t(seen - impulse));
  if (seen - impulse > kLatencyMaxClocks) env.error("latency above 80 clocks");
}

void test_update_time(Env& env) {
  if (!env.need_probes()) return;
  Scene c = cw_scene(0xCB);
  Scene& s = c;
  s.doppler_enable = true;
  std::mt19937 rng(env.seed);
  std::uniform_real_distribution<double> metres(40.0, 700.0);
  std::uniform_real_distribution<double> speed(-kFastMps, kFastMps);
  s.targets = kMaxTargets;
  s.platform_vx = velocity_word(200.0);
  for (int t = 0; t < kMaxTargets; ++t) {
    TargetRec& r = s.target[size_t(t)];
    double angle = 0.25 * (double(t) / kMaxTargets - 0.5);
    double range = metres(rng);
    r.x = std::llround(range * std::sin(angle) * std::ldexp(1.0, 20));
    r.y = std::llround(range * std::cos(angle) * std::ldexp(1.0, 20));
    r.vx = velocity_word(speed(rng) / 10.0);
    r.vy = velocity_word(speed(rng));
    r.scatterers = kMaxScatterers;
    r.rcs_amp = 2000;
    for (int k = 0; k < kMaxScatterers; ++k) {
      ScatRec& sc = s.scat[size_t(t * kMaxScatterers + k)];
      sc.offset_x = (k - 2) * 40000;
      sc.rcs_amp = 0x8000;
      sc.paths = kMaxPaths;
      for (int p = 0; p < kMaxPaths; ++p) s.path_extra[size_t((t * kMaxScatterers + k) * kMaxPaths + p)] = p * 900000u;
    }
  }
  s.amp_scale = 4000;
  env.expect_eq("contributions in the scene", 2048, uint64_t(s.contribution_count()));
  const int updates = 10;
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, updates + 1, int(s.pri), 0, rng);
  run_to(env, first + int64_t(updates) * s.pri - int64_t(s.pri) / 2);

  const auto& computes = env.compute_clocks;
  const auto& done = env.set_done_clocks;
  int64_t worst = 0;
  int measured = 0;
  size_t next = 0;
  for (int64_t strobe : env.strobe_clocks) {
    while (next < computes.size() && computes[next] <= strobe) ++next;
    if (next >= computes.size() || next >= done.size()) break;
    worst = std::max(worst, done[next] - strobe);
    ++measured;
    ++next;
  }
  std::printf("CW update time: %d sets of %d contributions, worst %lld clocks from the update strobe (target at most "
              "2,600)\n",
              measured, s.contribution_count(), (long long)worst);
  if (measured < updates - 2) env.error("only " + std::to_string(measured) + " sets measured");
  if (worst > 2600) env.error("update time above 2,600 clocks");
  expect_no_set_faults(env);
}

// =============================================================================
// top_cw_fmcw
// =============================================================================

std::string script_path(const char* name) {
  std::string here = __FILE__;
  size_t slash = here.rfind('/');
  std::string folder = slash == std::string::npos ? std::string(".") : here.substr(0, slash);
  return folder + "/../tests/" + name;
}

bool write_iq(const std::string& path, const std::vector<std::complex<double>>& data) {
  std::vector<int16_t> words;
  words.reserve(2 * data.size());
  for (const auto& v : data) {
    words.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(v.real())))));
    words.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(v.imag())))));
  }
  FILE* f = std::fopen(path.c_str(), "wb");
  if (!f) return false;
  bool ok = std::fwrite(words.data(), sizeof(int16_t), words.size(), f) == words.size();
  return std::fclose(f) == 0 && ok;
}

// Several isolated moving targets under a sawtooth FMCW chirp locked to the
// updates, one chirp per update, with intra-pulse Doppler on; the script
// dechirps every chirp of the frame and finds each target in range and
// Doppler from its position and velocity alone
void test_fmcw(Env& env) {
  Scene c = cw_scene(0xCC);
  Scene& s = c;
  s.doppler_enable = true;
  s.cpi_len = 32;
  const int spc = samples_per_clock(kBuild);
  const int64_t period = int64_t(spc) * s.pri;
  const double span = kBuild == Build::W ? 0.25 : 0.5;
  const double scale = kBuild == Build::W ? 1.0 : 0.25;
  struct Mover {
    double delay;
    double mps;
  };
  const Mover movers[] = {{900.0, 120.0}, {2600.0, -350.0}, {4700.0, 40.0}, {6900.0, -90.0}};
  for (const Mover& m : movers) add_target(s, m.delay * scale, 0.15, m.mps);
  const int frame = 32;

  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  // The chirp restarts at every trigger's update start
  int64_t chirp_origin = first + int64_t(s.gate_delay);
  env.stimulus = [=](int64_t clock, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (int l = 0; l < kLanes; ++l) {
      int64_t n = kBuild == Build::W ? 4 * (clock - chirp_origin) + l : clock - chirp_origin;
      std::complex<double> v = chirp_sample(n, period, span, 9000.0);
      g.lane[size_t(l)] = {int16_t(std::lround(v.real())), int16_t(std::lround(v.imag()))};
    }
  };
  periodic(env, first, frame + 2, int(s.pri), 0, rng);
  run_to(env, first + int64_t(frame + 1) * s.pri + 500);

  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
  if (triggers.pulses.size() < size_t(frame + 1)) {
    env.error("only " + std::to_string(triggers.pulses.size()) + " updates");
    return;
  }

  // Frame of chirps from the second update on, in output samples aligned to
  // the input by Lambda
  const int chans = channels(kBuild);
  std::vector<std::complex<double>> capture;
  std::vector<std::complex<double>> reference;
  int64_t start = triggers.pulses[1].ref + int64_t(s.gate_delay);
  for (int k = 0; k < frame; ++k) {
    int64_t chirp = start + int64_t(k) * s.pri;
    for (int64_t t = chirp; t < chirp + int64_t(s.pri); ++t) {
      for (int lane = 0; lane < kLanes; ++lane) {
        const AdcGroup& in = env.input[size_t(t)];
        const Cplx16& out = env.output[size_t(t + kLatencyClocks)].dac.lane[size_t(lane)];
        capture.push_back({double(out.re), double(out.im)});
        reference.push_back({double(in.lane[size_t(lane)].re), double(in.lane[size_t(lane)].im)});
      }
    }
  }
  std::string folder = "cw_fmcw_" + std::string(kBuild == Build::W ? "w" : "m");
  std::string command = "mkdir -p " + folder;
  if (std::system(command.c_str()) != 0 || !write_iq(folder + "/capture.bin", capture) ||
      !write_iq(folder + "/reference.bin", reference)) {
    env.error("cannot write the capture");
    return;
  }
  FILE* meta = std::fopen((folder + "/capture.json").c_str(), "w");
  if (!meta) {
    env.error("cannot write the capture description");
    return;
  }
  double sample_rate = spc * kClockHz;
  std::fprintf(meta,
               "{\"sample_rate_hz\": %.6f, \"carrier_hz\": %.6f, \"sweep_hz\": %.6f, \"chirp_samples\": %lld,\n"
               " \"chirps\": %d, \"channels\": %d, \"lanes\": %d, \"build\": \"%s\", \"latency_samples\": %d,\n"
               " \"chirp_s\": %.12e, \"first_chirp_update\": 1,\n"
               " \"data\": \"capture.bin\", \"reference\": \"reference.bin\", \"targets\": [",
               sample_rate, kCarrierHz, span * sample_rate, (long long)period, frame, chans, kLanes,
               kBuild == Build::W ? "W" : "M", spc * kLatencyClocks, double(s.pri) / kClockHz);
  for (uint32_t t = 0; t < s.targets; ++t) {
    const TargetRec& r = s.target[t];
    std::fprintf(meta, "%s{\"range_m\": %.9f, \"velocity_mps\": %.9f}", t ? ", " : "",
                 double(r.y) / std::ldexp(1.0, 20),
                 double(r.vy) * kClockHz / std::ldexp(1.0, 40));
  }
  std::fprintf(meta, "]}\n");
  std::fclose(meta);
  std::fflush(stdout);
  command = "python3 " + script_path("cw_fmcw.py") + " " + folder + "/capture.json";
  if (std::system(command.c_str()) != 0) env.error("FMCW range and Doppler check failed (" + command + ")");
}

// =============================================================================
// top_cw_doppler and top_cw_offset
// =============================================================================

// Moving targets whose programmed delays fall a quarter of the impulse
// spacing apart, so the echo of every contribution stands alone
Scene doppler_scene(uint32_t id, const std::vector<double>& speeds, int early, int late) {
  Scene s = cw_scene(id);
  s.doppler_enable = true;
  s.cpi_len = 16;
  s.early = uint32_t(early);
  s.late = uint32_t(late);
  s.coarse_delay = 50;
  const int spc = samples_per_clock(kBuild);
  const int64_t spacing = impulse_spacing();
  const double far = kBuild == Build::W ? 7000.0 : 1750.0;
  for (size_t i = 0; i < speeds.size(); ++i) {
    int64_t programmed = int64_t(spc) * s.coarse_delay + int64_t(120 + far * double(i) / double(speeds.size()));
    int64_t want = int64_t(i) * spacing / int64_t(speeds.size()) + spacing / 8;
    programmed += ((want - programmed % spacing) % spacing + spacing) % spacing;
    add_target(s, double(programmed) + 0.3, 0.25, speeds[i]);
  }
  return s;
}

void test_doppler(Env& env) {
  Scene s = doppler_scene(0xCD, {400.0, 250.0, -150.0, -400.0}, 16, 8);
  const int count = 200;
  impulse_stimulus(env, impulse_spacing(), 20000);
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, s, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, count + 1, int(s.pri), 1, rng);
  run_to(env, first + int64_t(count) * s.pri - int64_t(s.pri) / 2);
  int64_t end = int64_t(env.input.size());

  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
  env.expect_eq("updates", uint64_t(count), triggers.pulses.size());
  auto updates = one_scene(triggers.pulses, s);
  SamplePathResult bit = compare_bit_true(env, updates, kGateOpen, 0, end, "moving targets");
  SamplePathResult dbl = cw_expected(env, updates, Mode::Double, kGateOpen);
  check_echo_phase(env, port_output(env), s, dbl, bit, first_marker(bit), end,
                   "moving targets against the double model");
  check_echo_phase(env, bit.out, s, dbl, bit, first_marker(bit), end,
                   "bit-true model of the moving targets against the double model", false);
  expect_no_set_faults(env);
}

// Accepted triggers at both edges of the accept window, in turn with ones
// on time, with two targets at the largest reference range rate
void test_offset(Env& env) {
  Scene s = doppler_scene(0xCE, {425.0, -425.0}, 384, 16);
  const int count = 24;
  const int pattern[] = {0, -384, 16, 0, 16, -384};
  impulse_stimulus(env, impulse_spacing(), 20000);
  bring_up(env);
  env.expect_eq("CW scene", REASON_OK, load(env, s, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  int64_t clock = first;
  std::vector<int> offsets;
  for (int k = 0; k < count + 1; ++k) {
    int e = k ? pattern[k % 6] : 0;
    clock += k ? int64_t(s.pri) + e : 0;
    offsets.push_back(e);
    env.trigger.at_cycle(clock, 600.0, 6);
  }
  run_to(env, clock - int64_t(s.pri) / 2);
  int64_t end = int64_t(env.input.size());

  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
  env.expect_eq("updates", uint64_t(count), triggers.pulses.size());
  for (size_t k = 0; k < triggers.pulses.size() && k < offsets.size(); ++k) {
    if (triggers.pulses[k].offset != offsets[k]) env.error("stimulus: offset of update " + std::to_string(k));
  }
  env.expect_eq("trigger faults", 0, triggers.faults.size());
  auto updates = one_scene(triggers.pulses, s);
  SamplePathResult bit = compare_bit_true(env, updates, kGateOpen, 0, end, "offsets at the window edges");
  SamplePathResult dbl = cw_expected(env, updates, Mode::Double, kGateOpen);
  check_echo_phase(env, port_output(env), s, dbl, bit, first_marker(bit), end,
                   "offsets at the window edges against the double model");
  check_echo_phase(env, bit.out, s, dbl, bit, first_marker(bit), end,
                   "bit-true model of the offsets at the window edges against the double model", false);
  check_log(env, "offsets at the window edges", {});
  expect_no_set_faults(env);
}

// =============================================================================
// top_cw_source_swap
// =============================================================================

// The first trigger comes this long after the enable, past the 17-bit range
// of the flywheel's clock count
constexpr int64_t kArmWaitClocks = 135000;

// Impulses at least this often in every channel, so a longer run of zero
// output clocks after the first marker is a gap
int64_t impulse_period_clocks() { return impulse_spacing() / samples_per_clock(kBuild) + 1; }

struct SourcePlan {
  const Scene* scene;
  int count;
};

// Longest run of all-zero output clocks in [from, to)
int64_t longest_zero_run(const Env& env, int64_t from, int64_t to, int64_t* at) {
  int64_t best = 0;
  int64_t run = 0;
  to = std::min<int64_t>(to, int64_t(env.output.size()));
  for (int64_t m = from; m < to; ++m) {
    bool zero = true;
    for (const Cplx16& v : env.output[size_t(m)].dac.lane) zero = zero && v == Cplx16{};
    run = zero ? run + 1 : 0;
    if (run > best) {
      best = run;
      *at = m - run + 1;
    }
  }
  return best;
}

// CW scenes of the trigger and the internal source in turn: A (trigger,
// ending on a flywheel update), B (internal, with the trigger input
// toggling) and C (trigger, an early trigger and then a flywheel update
// after the last internal one), two CPIs each, with moving targets and
// intra-pulse Doppler
void test_source_swap(Env& env) {
  Scene a = doppler_scene(0xC7A, {250.0, 100.0, -150.0, -250.0}, 64, 16);
  a.cpi_len = 8;
  Scene b = a;
  b.scene_id = 0xC7B;
  b.update_internal = true;
  b.pri = 4224;
  Scene c = a;
  c.scene_id = 0xC7C;
  c.pri = 3968;
  c.early = 128;
  c.late = 12;
  const int cpi = int(a.cpi_len);
  const std::vector<SourcePlan> plan = {{&a, 2 * cpi}, {&b, 2 * cpi}, {&c, 2 * cpi}};
  const int total = 6 * cpi;
  impulse_stimulus(env, impulse_spacing(), 20000);
  bring_up(env);
  env.expect_eq("scene A, trigger source", REASON_OK, load(env, a, 0));
  int64_t enabled = enable(env);

  // Planned references, offsets and trigger clocks
  const int offsets_a[] = {0, -64, 16, 1, -1, 0, -30, 9};
  const int offsets_c[] = {0, 12, -128, 5, -7, 0, 11, -64};
  std::vector<int64_t> refs;
  std::vector<int> offsets;
  std::vector<int64_t> triggers;
  int64_t ref = enabled + kArmWaitClocks;
  for (int k = 0; k < total + 1; ++k) {
    int e = 0;
    if (k == 0) {
      triggers.push_back(ref);
    } else if (k < 2 * cpi) {
      e = k == 2 * cpi - 1 ? 0 : offsets_a[k % 8];
      ref += int64_t(a.pri) + e;
      if (k != 2 * cpi - 1) triggers.push_back(ref);
    } else if (k < 4 * cpi) {
      ref += int64_t(b.pri);
    } else {
      e = k == 4 * cpi ? 0 : (k == 4 * cpi + 1 ? 3 - int(c.early) : offsets_c[k % 8]);
      ref += int64_t(c.pri) + e;
      if (k != 4 * cpi) triggers.push_back(ref);
    }
    if (k < total) {
      refs.push_back(ref);
      offsets.push_back(e);
    }
  }
  for (int64_t t : triggers) env.trigger.at_cycle(t, 600.0, 6);

  // Toggles between the internal strobes, which nothing logs or counts
  for (int k = 2 * cpi; k < 4 * cpi - 1; ++k) {
    env.trigger.at_cycle(refs[size_t(k)] + 700, 300.0, 2);
    env.trigger.at_cycle(refs[size_t(k)] + 1900, 600.0, 6);
  }

  // Early for the first window of C, placed from the last internal update
  const int64_t early_trigger = refs[size_t(4 * cpi - 1)] + 1000;
  env.trigger.at_cycle(early_trigger, 600.0, 6);

  // B pending before the strobe that starts CPI 2, C before the one that
  // starts CPI 4, each rung once its bank is free
  for (int j = 1; j < 3; ++j) {
    int64_t ring = refs[size_t((2 * j - 1) * cpi)] + int64_t(a.gate_delay) + int64_t(a.coarse_delay) + 300;
    run_to(env, ring);
    const Scene& next = j == 1 ? b : c;
    env.expect_eq("swap to scene " + std::string(j == 1 ? "B" : "C") + " reason", REASON_OK,
                  uint64_t(load(env, next, j)));
    PulseEvent last;
    last.ref = refs[size_t(2 * j * cpi - 1)];
    last.triggered = false;
    int64_t strobe = expected_strobe(last, *plan[size_t(j - 1)].scene);
    if (int64_t(env.input.size()) + 50 > strobe) {
      env.error("swap " + std::to_string(j) + " pending only at clock " + std::to_string(env.input.size()) +
                ", strobe of the CPI boundary at " + std::to_string(strobe));
    }
  }
  run_to(env, refs.back() + int64_t(c.pri) / 2);
  int64_t end = int64_t(env.input.size());
  env.expect_eq("SCENE_ACTIVE at the end", c.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // Model decisions, each scene with its own source and windows
  std::vector<TriggerScene> trigger_scenes;
  for (const SourcePlan& p : plan) {
    trigger_scenes.push_back(trigger_scene(*p.scene, enabled + kArmWaitClocks, p.count / cpi));
  }
  TriggerResult decided = decide_trigger_scenes(levels_between(env, 0, end), trigger_scenes);
  env.expect_eq("updates", uint64_t(total), decided.pulses.size());
  if (decided.pulses.size() < size_t(total)) return;
  decided.pulses.resize(size_t(total));
  for (int k = 0; k < total; ++k) {
    const PulseEvent& e = decided.pulses[size_t(k)];
    if (e.ref != refs[size_t(k)] || e.offset != offsets[size_t(k)]) {
      env.error("stimulus: update " + std::to_string(k) + " decided at " + std::to_string(e.ref) + " offset " +
                std::to_string(e.offset) + ", planned " + std::to_string(refs[size_t(k)]) + " offset " +
                std::to_string(offsets[size_t(k)]));
    }
  }
  int missing = 0;
  int early = 0;
  for (const TriggerFault& f : decided.faults) {
    missing += f.entry.code == LOG_MISSING;
    early += f.entry.code == LOG_EARLY;
  }
  if (decided.faults.size() != 3 || missing != 2 || early != 1) {
    env.error("stimulus: the model expects other trigger faults than two MISSING and one EARLY");
  }

  std::vector<const Scene*> scene_of;
  for (const SourcePlan& p : plan) scene_of.insert(scene_of.end(), size_t(p.count), p.scene);
  auto updates = cw_updates(decided.pulses, scene_of);

  // Strobes placed from the last reference of the scene before
  if (env.need_probes()) check_strobes(env, decided, scene_of, "source swaps");

  // Every output clock against the bit-true model
  SamplePathResult bit = compare_bit_true(env, updates, kGateOpen, 0, end, "source swaps");
  expect_markers(env, bit, 0, end, "source swaps: markers");
  std::vector<LogEntry> expected = fault_entries(decided);
  check_log(env, "source swaps", expected);
  check_trigger_counters(env, decided);
  expect_no_set_faults(env);

  // Records of every closed CPI, with the scene of its updates
  int checked = 0;
  for (const auto& item : cw_record_clocks(cw_plays(updates, kBuild, Mode::BitTrue), bit)) {
    if (item.second >= end) continue;
    const Scene& owner = *scene_of[std::min(size_t(item.first) * size_t(cpi), scene_of.size() - 1)];
    const Record* found = find_record(env, item.first);
    std::string what = "record of CPI " + std::to_string(item.first);
    if (!found) {
      env.error("no " + what);
      continue;
    }
    env.expect_eq(what + " clock", uint64_t(item.second), uint64_t(found->cycle));
    env.expect_eq(what + " scene_id", owner.scene_id, record_field(*found, kRecordSceneLsb, 32));
    env.expect_eq(what + " pulses", owner.cpi_len, record_field(*found, kRecordPulsesLsb, 11));
    env.expect_eq(what + " broken", 0, record_field(*found, kRecordBrokenLsb, 1));
    ++checked;
  }
  if (checked < 5) env.error("only " + std::to_string(checked) + " records checked");

  // No gap in the echoes from the first switch on, the source switches
  // included. The window fills after the first marker, so that update is
  // left out.
  int64_t gap_at = 0;
  int64_t from = bit.marker_clocks.size() > 1 ? bit.marker_clocks[1] : end;
  int64_t gap = longest_zero_run(env, from, end, &gap_at);
  std::printf("source swaps: longest run of zero output clocks %lld at clock %lld, impulse period %lld clocks\n",
              (long long)gap, (long long)gap_at, (long long)impulse_period_clocks());
  if (gap >= impulse_period_clocks()) env.error("gap in the output at clock " + std::to_string(gap_at));

  // Accuracy and phase across the switches against the double model
  SamplePathResult dbl = cw_expected(env, updates, Mode::Double, kGateOpen);
  check_echo_phase(env, port_output(env), a, dbl, bit, first_marker(bit), end,
                   "source swaps against the double model");
  check_echo_phase(env, bit.out, a, dbl, bit, first_marker(bit), end,
                   "bit-true model of the source swaps against the double model", false);

  // Update time of every set from its strobe
  if (env.need_probes()) {
    int64_t worst = 0;
    int measured = 0;
    size_t next = 0;
    for (int64_t strobe : env.strobe_clocks) {
      while (next < env.compute_clocks.size() && env.compute_clocks[next] <= strobe) ++next;
      if (next >= env.compute_clocks.size() || next >= env.set_done_clocks.size()) break;
      worst = std::max(worst, env.set_done_clocks[next] - strobe);
      ++measured;
      ++next;
    }
    std::printf("source swaps: update time of %d sets, worst %lld clocks from the strobe (target at most 2,600)\n",
                measured, (long long)worst);
    if (measured < total - 2) env.error("only " + std::to_string(measured) + " sets measured");
    if (worst > 2600) env.error("update time above 2,600 clocks");
  }
}

// =============================================================================
// top_cw_source_swap_lock
// =============================================================================

// The trigger after a loss of lock comes this long after the decision, well
// past the drain and the priming set
constexpr int64_t kRelockClocks = 15000;

// Strobe of every update of the run, and no other strobe
void check_all_strobes(Env& env, const TriggerResult& all, const std::vector<const Scene*>& scene_of,
                       const std::string& what) {
  if (!env.need_probes()) return;
  check_strobes(env, all, scene_of, what);
  env.expect_eq(what + ": strobes", all.pulses.size(), env.strobe_clocks.size());
}

// Output clocks in [from, to) with a nonzero lane
int64_t nonzero_clocks(const Env& env, int64_t from, int64_t to) {
  int64_t count = 0;
  to = std::min<int64_t>(to, int64_t(env.output.size()));
  for (int64_t m = from; m < to; ++m) {
    bool zero = true;
    for (const Cplx16& v : env.output[size_t(m)].dac.lane) zero = zero && v == Cplx16{};
    count += !zero;
  }
  return count;
}

// Output of runs that drained and started again, the motion going on: each
// listed update has its gate closed at the clock paired with it
SamplePathResult closed_expected(const Env& env, const std::vector<CwUpdatePlan>& updates,
                                 const std::vector<std::pair<size_t, int64_t>>& closes) {
  return run_sample_path(env.input, closed_plays(updates, closes), cw_config());
}

// A (trigger, missing_limit 3) ends on two flywheel updates, B (internal)
// follows for two CPIs, and C (trigger) gets no trigger. The internal
// updates clear the missing count, so C's first two windows give flywheel
// updates and the third loses lock. The unit drains, primes again and locks
// on the next trigger.
void test_source_swap_lock(Env& env) {
  Scene a = doppler_scene(0xC8A, {250.0, 100.0, -150.0, -250.0}, 64, 16);
  a.cpi_len = 8;
  Scene b = a;
  b.scene_id = 0xC8B;
  b.update_internal = true;
  b.pri = 4224;
  Scene c = a;
  c.scene_id = 0xC8C;
  c.pri = 3968;
  c.early = 128;
  c.late = 12;
  const int cpi = int(a.cpi_len);
  const int missed_in_c = 2;
  const int before_loss = 4 * cpi + missed_in_c;
  const int relocked = 4;
  const std::vector<SourcePlan> plan = {{&a, 2 * cpi}, {&b, 2 * cpi}, {&c, missed_in_c + relocked}};
  impulse_stimulus(env, impulse_spacing(), 20000);
  bring_up(env);
  env.expect_eq("scene A, trigger source", REASON_OK, load(env, a, 0));
  int64_t enabled = enable(env);
  const int64_t arm = enabled + kFirstTriggerDelay;

  // Planned references up to the loss of lock. The last two windows of A
  // and every window of C get no trigger.
  const int offsets_a[] = {0, -64, 16, 1, -1, 0, -30, 9};
  std::vector<int64_t> refs;
  std::vector<int> offsets;
  int64_t ref = arm;
  for (int k = 0; k < before_loss; ++k) {
    int e = 0;
    if (k == 0) {
      env.trigger.at_cycle(ref, 600.0, 6);
    } else if (k < 2 * cpi) {
      bool missed = k >= 2 * cpi - 2;
      e = missed ? 0 : offsets_a[k % 8];
      ref += int64_t(a.pri) + e;
      if (!missed) env.trigger.at_cycle(ref, 600.0, 6);
    } else if (k < 4 * cpi) {
      ref += int64_t(b.pri);
    } else {
      ref += int64_t(c.pri);
    }
    refs.push_back(ref);
    offsets.push_back(e);
  }

  // Toggles between the internal strobes, which nothing logs or counts
  for (int k = 2 * cpi; k < 4 * cpi - 1; ++k) {
    env.trigger.at_cycle(refs[size_t(k)] + 700, 300.0, 2);
    env.trigger.at_cycle(refs[size_t(k)] + 1900, 600.0, 6);
  }

  // Loss of lock at the end of the third window of C, then triggers again
  const int64_t loss_decision = refs.back() + int64_t(c.pri) + int64_t(c.late);
  const int64_t relock = loss_decision + kRelockClocks;
  for (int k = 0; k < relocked; ++k) env.trigger.at_cycle(relock + int64_t(k) * c.pri, 600.0, 6);

  // Swaps rung once the bank is free, each pending before its CPI boundary
  for (int j = 1; j < 3; ++j) {
    int64_t ring = refs[size_t((2 * j - 1) * cpi)] + int64_t(a.gate_delay) + int64_t(a.coarse_delay) + 300;
    run_to(env, ring);
    const Scene& next = j == 1 ? b : c;
    env.expect_eq("swap to scene " + std::string(j == 1 ? "B" : "C") + " reason", REASON_OK,
                  uint64_t(load(env, next, j)));
    PulseEvent last;
    last.ref = refs[size_t(2 * j * cpi - 1)];
    last.triggered = false;
    int64_t strobe = expected_strobe(last, *plan[size_t(j - 1)].scene);
    if (int64_t(env.input.size()) + 50 > strobe) {
      env.error("swap " + std::to_string(j) + " pending only at clock " + std::to_string(env.input.size()) +
                ", strobe of the CPI boundary at " + std::to_string(strobe));
    }
  }
  run_to(env, loss_decision + 2000);
  env.expect_eq("STATUS.LOCK_LOST", PRT_STATUS_LOCK_LOST, env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST);
  run_to(env, relock + int64_t(relocked - 1) * c.pri + int64_t(c.pri) / 2);
  int64_t end = int64_t(env.input.size());
  env.expect_eq("SCENE_ACTIVE at the end", c.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // Model decisions, each scene with its own source and windows
  std::vector<TriggerScene> trigger_scenes;
  for (const SourcePlan& p : plan) {
    TriggerScene t = trigger_scene(*p.scene, arm, p.count / cpi);
    t.config.rearm_clocks = kRelockClocks - 2000;
    trigger_scenes.push_back(t);
  }
  TriggerResult decided = decide_trigger_scenes(env.trigger_levels, trigger_scenes);
  const int total = before_loss + relocked;
  env.expect_eq("updates", uint64_t(total), decided.pulses.size());
  if (decided.pulses.size() < size_t(total)) return;
  for (int k = 0; k < before_loss; ++k) {
    const PulseEvent& e = decided.pulses[size_t(k)];
    if (e.ref != refs[size_t(k)] || e.offset != offsets[size_t(k)]) {
      env.error("stimulus: update " + std::to_string(k) + " decided at " + std::to_string(e.ref) + " offset " +
                std::to_string(e.offset) + ", planned " + std::to_string(refs[size_t(k)]) + " offset " +
                std::to_string(offsets[size_t(k)]));
    }
  }
  const PulseEvent& first_relocked = decided.pulses[size_t(before_loss)];
  if (first_relocked.ref != relock || !first_relocked.cpi_first || first_relocked.cpi != 5) {
    env.error("stimulus: the model does not lock again on the trigger at " + std::to_string(relock));
  }

  // Two MISSING in A, two in C, then LOCK_LOST naming the last update
  std::vector<LogEntry> expected = fault_entries(decided);
  std::vector<LogEntry> planned;
  for (int k : {2 * cpi - 2, 2 * cpi - 1, 4 * cpi, 4 * cpi + 1}) planned.push_back({LOG_MISSING, uint32_t(k), 0});
  planned.push_back({LOG_LOCK_LOST, uint32_t(before_loss - 1), 3});
  if (sorted(expected) != sorted(planned)) env.error("stimulus: the model expects other trigger faults");
  env.expect_eq("lock lost", 1, uint64_t(decided.lock_lost));

  std::vector<const Scene*> scene_of;
  for (const SourcePlan& p : plan) scene_of.insert(scene_of.end(), size_t(p.count), p.scene);
  std::vector<PulseEvent> first_run(decided.pulses.begin(), decided.pulses.begin() + before_loss);
  scene_of.resize(size_t(before_loss));
  auto updates = cw_updates(first_run, scene_of);

  // Strobes up to the loss of lock, and of the update that locks again
  if (env.need_probes()) {
    int wrong = 0;
    for (int k = 0; k <= before_loss; ++k) {
      const Scene& owner = k < before_loss ? *scene_of[size_t(k)] : c;
      int64_t want = expected_strobe(decided.pulses[size_t(k)], owner);
      int64_t seen = k < int(env.strobe_clocks.size()) ? env.strobe_clocks[size_t(k)] : -1;
      if (seen == want) continue;
      if (wrong++ < 8) {
        std::printf("ERROR update %d of scene %X: strobe at clock %lld, expected %lld\n", k, unsigned(owner.scene_id),
                    (long long)seen, (long long)want);
      }
    }
    if (wrong) env.error(std::to_string(wrong) + " update strobes misplaced");
    env.expect_eq("strobes", uint64_t(total), env.strobe_clocks.size());
  }

  // Every output clock up to the update that locks again, the drain included
  const int64_t drain = cw_lock_loss_drain(decided);
  SamplePathResult bit = compare_bit_true(env, updates, drain, 0, relock, "source swaps and loss of lock");
  expect_markers(env, bit, 0, relock, "source swaps and loss of lock: markers");
  int64_t gate_end = cw_gate_close(first_run.back(), c, drain);
  expect_quiet(env, gate_end, int(c.coarse_delay), relock, "source swaps and loss of lock");
  check_log(env, "source swaps and loss of lock", expected);
  check_trigger_counters(env, decided);
  expect_no_set_faults(env);

  // Records of the closed CPIs, and of the CPI that lost lock
  const int missing_per_cpi[] = {0, 2, 0, 0, missed_in_c};
  std::vector<RecordPlan> records;
  for (uint32_t n = 0; n < 5; ++n) {
    const Scene* owner = scene_of[size_t(n) * size_t(cpi)];
    const bool lost = n == 4;
    records.push_back({n, owner, lost ? uint64_t(missed_in_c) : uint64_t(owner->cpi_len), lost ? 1u : 0u,
                       uint64_t(missing_per_cpi[n])});
  }
  check_record_plan(env, records, "source swaps and loss of lock");
  for (const auto& item : cw_record_clocks(cw_plays(updates, kBuild, Mode::BitTrue), bit)) {
    const Record* found = find_record(env, item.first);
    if (found && item.first < 4) {
      env.expect_eq("record of CPI " + std::to_string(item.first) + " clock", uint64_t(item.second),
                    uint64_t(found->cycle));
    }
  }
  if (find_record(env, 5)) env.error("record of CPI 5 written while it runs");

  // The run after the loss of lock, its sets continuing the motion of C,
  // against the same model with the gate closed from the drain until the
  // update that locks again
  std::vector<const Scene*> scene_of_all = scene_of;
  scene_of_all.resize(size_t(total), &c);
  SamplePathResult again =
      closed_expected(env, cw_updates(decided.pulses, scene_of_all), {{size_t(before_loss - 1), gate_end}});
  if (env.compare(again, relock, end, "after the loss of lock, bit-true")) {
    describe_mismatches(env, again, relock, end, "after the loss of lock");
  }

  std::printf("loss of lock: drain at clock %lld, gate closed at %lld, locked again at %lld, %lld of %lld output "
              "clocks nonzero after it\n",
              (long long)drain, (long long)gate_end, (long long)relock, (long long)nonzero_clocks(env, relock, end),
              (long long)(end - relock));

  // The run after the loss of lock is CPI 5, from the pulse after the last
  uint64_t markers = 0;
  for (int64_t m = relock; m < end; ++m) markers += env.output[size_t(m)].dac.pulse_marker;
  if (markers < uint64_t(relocked - 1)) {
    env.error(std::to_string(markers) + " markers after the trigger that locks again, expected at least " +
              std::to_string(relocked - 1));
  }
  env.expect_eq("pulse of the update that locks again", uint64_t(before_loss), first_relocked.pulse);
}

// =============================================================================
// top_cw_source_swap_disable
// =============================================================================

// A (trigger) for one CPI, then B (internal) disabled in its third update
// and enabled again, one more CPI of B, and a swap to C (trigger) whose
// first window is placed from the last internal update
void test_source_swap_disable(Env& env) {
  Scene a = doppler_scene(0xC9A, {250.0, 100.0, -150.0, -250.0}, 64, 16);
  a.cpi_len = 8;
  Scene b = a;
  b.scene_id = 0xC9B;
  b.update_internal = true;
  b.pri = 4224;
  Scene c = a;
  c.scene_id = 0xC9C;
  c.pri = 3968;
  c.early = 128;
  c.late = 12;
  const int cpi = int(a.cpi_len);
  const int b_before = 3;
  const int first_count = cpi + b_before;
  impulse_stimulus(env, impulse_spacing(), 20000);
  bring_up(env);
  env.expect_eq("scene A, trigger source", REASON_OK, load(env, a, 0));
  int64_t enabled = enable(env);
  const int64_t arm = enabled + kFirstTriggerDelay;

  // A's triggers, then B rung once A's first update has freed the bank
  const int offsets_a[] = {0, -64, 16, 1, -1, 0, -30, 9};
  int64_t ref = arm;
  for (int k = 0; k < cpi; ++k) {
    ref += k ? int64_t(a.pri) + offsets_a[k] : 0;
    env.trigger.at_cycle(ref, 600.0, 6);
  }
  const int64_t last_a = ref;
  run_to(env, arm + int64_t(a.gate_delay) + int64_t(a.coarse_delay) + 300);
  env.expect_eq("swap to scene B reason", REASON_OK, uint64_t(load(env, b, 1)));

  // Disable a third of the way into B's third update
  const int64_t third_b = last_a + int64_t(b_before) * b.pri;
  run_to(env, third_b + int64_t(b.pri) / 3);
  const int64_t stopped = disable(env);
  if (!wait_idle(env, int64_t(b.pri) + b.coarse_delay + kDrainClocks + 2000)) env.error("not idle after the disable");
  env.run(100);
  const int64_t restarted = enable(env);

  // B again for one CPI, then C rung once its first update is out
  const int64_t first_again = strobe_after(env, restarted, restarted + 20000, 64);
  if (first_again < 0) {
    env.error("no update after the new enable");
    return;
  }
  const int64_t ref_again = first_again + kInternalRefAfterStrobe;
  run_to(env, ref_again + int64_t(b.gate_delay) + int64_t(b.coarse_delay) + 300);
  env.expect_eq("swap to scene C reason", REASON_OK, uint64_t(load(env, c, 2)));
  const int64_t last_b = ref_again + int64_t(cpi - 1) * b.pri;
  if (int64_t(env.input.size()) + 50 > last_b - kInternalRefAfterStrobe) {
    env.error("swap to C pending only at clock " + std::to_string(env.input.size()));
  }
  const int offsets_c[] = {0, 12, -128, 5, -7, 0, 11, -64};
  ref = last_b;
  for (int k = 0; k < cpi; ++k) {
    ref += int64_t(c.pri) + offsets_c[k];
    env.trigger.at_cycle(ref, 600.0, 6);
  }
  run_to(env, ref + int64_t(c.pri) / 2);
  const int64_t end = int64_t(env.input.size());

  // Model decisions of the run before the disable and of the one after it
  TriggerScene scene_a = trigger_scene(a, arm, 1);
  TriggerScene scene_b = trigger_scene(b, arm);
  TriggerResult before = decide_trigger_scenes(levels_between(env, 0, stopped), {scene_a, scene_b});
  env.expect_eq("updates before the disable", uint64_t(first_count), before.pulses.size());
  if (before.pulses.size() != size_t(first_count)) return;
  TriggerScene again_b = scene_b;
  again_b.config.arm_clock = first_again;
  again_b.config.first_pulse = before.pulses.back().pulse + 1;
  again_b.config.first_cpi = before.pulses.back().cpi + 1;
  again_b.cpis = 1;
  TriggerScene scene_c = trigger_scene(c, arm);
  std::vector<uint8_t> levels = levels_between(env, restarted, int64_t(env.trigger_levels.size()));
  TriggerResult after = decide_trigger_scenes(levels, {again_b, scene_c});
  env.expect_eq("updates after the new enable", uint64_t(2 * cpi), after.pulses.size());
  if (after.pulses.size() != size_t(2 * cpi)) return;
  if (after.pulses.front().ref != ref_again || after.pulses.front().pulse != uint32_t(first_count) ||
      after.pulses.front().cpi != 2 || !after.pulses.front().cpi_first) {
    env.error("stimulus: the model does not start again at the strobe after the new enable");
  }
  for (int k = 0; k < cpi; ++k) {
    if (after.pulses[size_t(cpi + k)].offset != offsets_c[k]) {
      env.error("stimulus: offset of C's update " + std::to_string(k));
    }
  }

  TriggerResult all = joined(before, after);
  env.expect_eq("trigger faults in the model", 0, all.faults.size());
  std::vector<const Scene*> scene_of(size_t(cpi), &a);
  scene_of.resize(size_t(first_count + cpi), &b);
  scene_of.resize(all.pulses.size(), &c);

  // Strobes of every update
  check_all_strobes(env, all, scene_of, "disable during B");

  // Every output clock: up to the new enable with the drain of the disable,
  // and from it on with the gate closed in between
  std::vector<const Scene*> scene_before(scene_of.begin(), scene_of.begin() + first_count);
  auto updates_before = cw_updates(before.pulses, scene_before);
  SamplePathResult bit = compare_bit_true(env, updates_before, stopped, 0, restarted, "disable during B");
  expect_markers(env, bit, 0, restarted, "disable during B: markers");
  const int64_t gate_end = cw_gate_close(before.pulses.back(), b, stopped);
  auto updates = cw_updates(all.pulses, scene_of);
  SamplePathResult again = closed_expected(env, updates, {{size_t(first_count - 1), gate_end}});
  if (env.compare(again, restarted, end, "after the new enable, bit-true")) {
    describe_mismatches(env, again, restarted, end, "after the new enable");
  }
  std::printf("disable: stopped at clock %lld, gate closed at %lld, enabled again at %lld, first strobe at %lld, "
              "%lld of %lld output clocks nonzero after it\n",
              (long long)stopped, (long long)gate_end, (long long)restarted, (long long)first_again,
              (long long)nonzero_clocks(env, restarted, end), (long long)(end - restarted));
  expect_markers(env, again, restarted, end, "markers after the new enable");
  check_log(env, "disable during B", {});
  check_trigger_counters(env, all);
  expect_no_set_faults(env);

  // Records: A whole, B broken by the disable, B whole again
  check_record_plan(
      env, {{0, &a, uint64_t(cpi), 0, 0}, {1, &b, uint64_t(b_before), 1, 0}, {2, &b, uint64_t(cpi), 0, 0}},
      "disable during B");
  env.expect_eq("SCENE_ACTIVE at the end", c.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
}

// =============================================================================
// top_cw_source_swap_restart
// =============================================================================

// A (trigger) for one CPI with a swap to B (internal) pending, disabled
// while the swapping command's set is computed. The new enable primes B as a
// new scene. B plays one CPI with a swap to C (trigger) pending, and C's first
// window gets no trigger, so lock is lost before C's first update. The unit
// primes C again as a new scene and locks on the next trigger.
void test_source_swap_restart(Env& env) {
  Scene a = doppler_scene(0xCAA, {250.0, 100.0, -150.0, -250.0}, 64, 16);
  a.cpi_len = 8;
  Scene b = a;
  b.scene_id = 0xCAB;
  b.update_internal = true;
  b.pri = 4224;
  Scene c = a;
  c.scene_id = 0xCAC;
  c.pri = 3968;
  c.early = 128;
  c.late = 12;
  const int cpi = int(a.cpi_len);
  const int relocked = 4;
  impulse_stimulus(env, impulse_spacing(), 20000);
  bring_up(env, kTrigOneMissing);
  env.expect_eq("scene A, trigger source", REASON_OK, load(env, a, 0));
  int64_t enabled = enable(env);
  const int64_t arm = enabled + kFirstTriggerDelay;

  // A's triggers, then B rung once A's first update has freed the bank
  const int offsets_a[] = {0, -64, 16, 1, -1, 0, -30, 9};
  int64_t ref = arm;
  for (int k = 0; k < cpi; ++k) {
    ref += k ? int64_t(a.pri) + offsets_a[k] : 0;
    env.trigger.at_cycle(ref, 600.0, 6);
  }
  const int64_t last_a = ref;
  run_to(env, arm + int64_t(a.gate_delay) + int64_t(a.coarse_delay) + 300);
  env.expect_eq("swap to scene B reason", REASON_OK, uint64_t(load(env, b, 1)));
  if (int64_t(env.input.size()) + 50 > last_a + kStrobeAfterRef) {
    env.error("swap to B pending only at clock " + std::to_string(env.input.size()));
  }

  // Disable while the swapping command's set is computed, long before B's
  // first strobe
  run_to(env, last_a + kStrobeAfterRef + 40);
  const int64_t stopped = disable(env);
  if (stopped >= last_a + int64_t(b.pri) - kInternalRefAfterStrobe) env.error("disable after B's first strobe");
  if (!wait_idle(env, int64_t(b.pri) + b.coarse_delay + kDrainClocks + 2000)) env.error("not idle after the disable");
  env.run(100);
  const int64_t restarted = enable(env);

  // B for one CPI, with the trigger input toggling, then C rung once B's
  // first update is out
  const int64_t first_again = strobe_after(env, restarted, restarted + 20000, 64);
  if (first_again < 0) {
    env.error("no update after the new enable");
    return;
  }
  const int64_t ref_again = first_again + kInternalRefAfterStrobe;
  for (int k = 0; k < cpi - 1; ++k) {
    env.trigger.at_cycle(ref_again + int64_t(k) * b.pri + 700, 300.0, 2);
    env.trigger.at_cycle(ref_again + int64_t(k) * b.pri + 1900, 600.0, 6);
  }
  run_to(env, ref_again + int64_t(b.gate_delay) + int64_t(b.coarse_delay) + 300);
  env.expect_eq("swap to scene C reason", REASON_OK, uint64_t(load(env, c, 2)));
  const int64_t last_b = ref_again + int64_t(cpi - 1) * b.pri;
  if (int64_t(env.input.size()) + 50 > last_b - kInternalRefAfterStrobe) {
    env.error("swap to C pending only at clock " + std::to_string(env.input.size()));
  }

  // No trigger in C's first window, then triggers again well after the drain
  const int64_t loss_decision = last_b + int64_t(c.pri) + std::min<int64_t>(c.late, kLateMax) + kStrobeAfterRef;
  const int64_t relock = loss_decision + kRelockClocks;
  for (int k = 0; k < relocked; ++k) env.trigger.at_cycle(relock + int64_t(k) * c.pri, 600.0, 6);
  run_to(env, loss_decision + 2000);
  env.expect_eq("STATUS.LOCK_LOST", PRT_STATUS_LOCK_LOST, env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST);
  run_to(env, relock + int64_t(relocked - 1) * c.pri + int64_t(c.pri) / 2);
  const int64_t end = int64_t(env.input.size());
  env.expect_eq("SCENE_ACTIVE at the end", c.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // Model decisions of the run before the disable and of the one after it
  TriggerScene scene_a;
  scene_a.config = scene_trigger_config(a, arm, 4, 1);
  scene_a.cpis = 1;
  TriggerScene scene_b;
  scene_b.config = scene_trigger_config(b, arm, 4, 1);
  scene_b.config.internal = true;
  TriggerResult before = decide_trigger_scenes(levels_between(env, 0, stopped), {scene_a, scene_b});
  env.expect_eq("updates before the disable", uint64_t(cpi), before.pulses.size());
  if (before.pulses.size() != size_t(cpi)) return;
  TriggerScene again_b = scene_b;
  again_b.config.arm_clock = first_again;
  again_b.config.first_pulse = before.pulses.back().pulse + 1;
  again_b.config.first_cpi = before.pulses.back().cpi + 1;
  again_b.cpis = 1;
  TriggerScene scene_c;
  scene_c.config = scene_trigger_config(c, arm, 4, 1);
  scene_c.config.rearm_clocks = kRelockClocks - 2000;
  std::vector<uint8_t> levels = levels_between(env, restarted, int64_t(env.trigger_levels.size()));
  TriggerResult after = decide_trigger_scenes(levels, {again_b, scene_c});
  env.expect_eq("updates after the new enable", uint64_t(cpi + relocked), after.pulses.size());
  if (after.pulses.size() != size_t(cpi + relocked)) return;
  if (after.pulses.front().ref != ref_again || after.pulses.front().pulse != uint32_t(cpi) ||
      after.pulses.front().cpi != 1 || !after.pulses.front().cpi_first) {
    env.error("stimulus: the model does not start B again at the strobe after the new enable");
  }
  const PulseEvent& first_relocked = after.pulses[size_t(cpi)];
  if (first_relocked.ref != relock || !first_relocked.cpi_first || first_relocked.cpi != 2 ||
      first_relocked.pulse != uint32_t(2 * cpi)) {
    env.error("stimulus: the model does not lock again on the trigger at " + std::to_string(relock));
  }
  const std::vector<LogEntry> planned = {{LOG_LOCK_LOST, uint32_t(2 * cpi - 1), 1}};
  std::vector<LogEntry> expected = fault_entries(after);
  if (sorted(expected) != sorted(planned)) env.error("stimulus: the model expects other trigger faults");
  const int64_t drain = cw_lock_loss_drain(after);

  TriggerResult all = joined(before, after);
  std::vector<const Scene*> scene_of(size_t(cpi), &a);
  scene_of.resize(size_t(2 * cpi), &b);

  // The swapping commands are out before each drain
  if (env.need_probes()) {
    auto commands = [&](int64_t from, int64_t to) {
      std::vector<int64_t> found;
      for (int64_t t : env.compute_clocks) {
        if (t >= from && t < to) found.push_back(t);
      }
      return found;
    };
    auto done_after = [&](int64_t from) -> int64_t {
      for (int64_t t : env.set_done_clocks) {
        if (t > from) return t;
      }
      return -1;
    };
    const int64_t strobe_a = expected_strobe(before.pulses.back(), a);
    const int64_t strobe_b = expected_strobe(after.pulses[size_t(cpi - 1)], b);
    auto to_b = commands(strobe_a, stopped);
    auto to_c = commands(strobe_b, drain);
    if (to_b.size() != 1 || to_c.size() != 1) {
      env.error("stimulus: " + std::to_string(to_b.size()) + " commands before the disable and " +
                std::to_string(to_c.size()) + " before the loss of lock, expected one each");
    } else {
      std::printf("swap to B: command at clock %lld, set done at %lld, disable at %lld\n", (long long)to_b[0],
                  (long long)done_after(to_b[0]), (long long)stopped);
      std::printf("swap to C: command at clock %lld, set done at %lld, loss of lock at %lld\n", (long long)to_c[0],
                  (long long)done_after(to_c[0]), (long long)drain);
    }
  }
  scene_of.resize(all.pulses.size(), &c);
  check_all_strobes(env, all, scene_of, "restart");

  // Every output clock: up to the new enable with the drain of the disable,
  // and from it on with the gates closed by the disable and the loss of lock
  std::vector<const Scene*> scene_before(scene_of.begin(), scene_of.begin() + cpi);
  SamplePathResult bit =
      compare_bit_true(env, cw_updates(before.pulses, scene_before), stopped, 0, restarted, "disable after the swap");
  expect_markers(env, bit, 0, restarted, "disable after the swap: markers");
  const int64_t gate_disable = cw_gate_close(before.pulses.back(), a, stopped);
  const int64_t gate_lock = cw_gate_close(all.pulses[size_t(2 * cpi - 1)], b, drain);
  auto updates = cw_updates(all.pulses, scene_of);
  SamplePathResult again =
      closed_expected(env, updates, {{size_t(cpi - 1), gate_disable}, {size_t(2 * cpi - 1), gate_lock}});
  if (env.compare(again, restarted, end, "after the new enable, bit-true")) {
    describe_mismatches(env, again, restarted, end, "after the new enable");
  }
  expect_quiet(env, gate_lock, int(b.coarse_delay), relock, "restart");
  std::printf("restart: disabled at clock %lld, gate closed at %lld, enabled again at %lld, first strobe at %lld; "
              "lock lost at %lld, gate closed at %lld, locked again at %lld; %lld of %lld output clocks nonzero "
              "after the new enable\n",
              (long long)stopped, (long long)gate_disable, (long long)restarted, (long long)first_again,
              (long long)drain, (long long)gate_lock, (long long)relock, (long long)nonzero_clocks(env, restarted, end),
              (long long)(end - restarted));
  expect_markers(env, again, restarted, end, "markers after the new enable");
  check_log(env, "restart", expected);
  check_trigger_counters(env, all);
  expect_no_set_faults(env);

  // Records: A whole and closed by the disable, B whole and broken by the
  // loss of lock, C still running
  check_record_plan(env, {{0, &a, uint64_t(cpi), 0, 0}, {1, &b, uint64_t(cpi), 1, 0}}, "restart");
  if (find_record(env, 2)) env.error("record of CPI 2 written while it runs");
}

// =============================================================================
// top_cw_source_swap_to_internal
// =============================================================================

// A (trigger) disabled in a flywheel update of its second CPI, enabled
// again for one more CPI of A, and a swap to B (internal) whose first strobe
// is placed from A's last trigger
void test_source_swap_to_internal(Env& env) {
  Scene a = doppler_scene(0xCBA, {250.0, 100.0, -150.0, -250.0}, 64, 16);
  a.cpi_len = 8;
  Scene b = a;
  b.scene_id = 0xCBB;
  b.update_internal = true;
  b.pri = 4224;
  const int cpi = int(a.cpi_len);
  const int a_before = cpi + 3;
  const int b_count = cpi + 2;
  impulse_stimulus(env, impulse_spacing(), 20000);
  bring_up(env);
  env.expect_eq("scene A, trigger source", REASON_OK, load(env, a, 0));
  int64_t enabled = enable(env);
  const int64_t arm = enabled + kFirstTriggerDelay;

  // A's triggers, the last window before the disable left empty
  const int offsets_a[] = {0, -64, 16, 1, -1, 0, -30, 9};
  int64_t ref = arm;
  for (int k = 0; k < a_before; ++k) {
    bool missed = k == a_before - 1;
    ref += k ? int64_t(a.pri) + (missed ? 0 : offsets_a[k % 8]) : 0;
    if (!missed) env.trigger.at_cycle(ref, 600.0, 6);
  }

  // Disable a third of the way into the flywheel update
  run_to(env, ref + int64_t(a.pri) / 3);
  const int64_t stopped = disable(env);
  if (!wait_idle(env, int64_t(a.pri) + a.coarse_delay + kDrainClocks + 2000)) env.error("not idle after the disable");
  env.run(100);
  const int64_t restarted = enable(env);
  const int64_t arm_again = restarted + kFirstTriggerDelay;

  // A again for one CPI, B rung once its first update is out
  const int offsets_again[] = {0, 12, -64, 5, -7, 0, 11, -30};
  ref = arm_again;
  for (int k = 0; k < cpi; ++k) {
    ref += k ? int64_t(a.pri) + offsets_again[k] : 0;
    env.trigger.at_cycle(ref, 600.0, 6);
  }
  const int64_t last_a = ref;
  run_to(env, arm_again + int64_t(a.gate_delay) + int64_t(a.coarse_delay) + 300);
  env.expect_eq("swap to scene B reason", REASON_OK, uint64_t(load(env, b, 1)));
  if (int64_t(env.input.size()) + 50 > last_a + kStrobeAfterRef) {
    env.error("swap to B pending only at clock " + std::to_string(env.input.size()));
  }

  // Toggles between B's strobes, which nothing logs or counts
  for (int k = 1; k < b_count; ++k) {
    env.trigger.at_cycle(last_a + int64_t(k) * b.pri + 700, 300.0, 2);
    env.trigger.at_cycle(last_a + int64_t(k) * b.pri + 1900, 600.0, 6);
  }
  run_to(env, last_a + int64_t(b_count) * b.pri + int64_t(b.pri) / 2);
  const int64_t end = int64_t(env.input.size());
  env.expect_eq("SCENE_ACTIVE at the end", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // Model decisions of the run before the disable and of the one after it
  TriggerScene scene_a = trigger_scene(a, arm);
  TriggerResult before = decide_trigger_scenes(levels_between(env, 0, stopped), {scene_a});
  env.expect_eq("updates before the disable", uint64_t(a_before), before.pulses.size());
  if (before.pulses.size() != size_t(a_before)) return;
  TriggerScene again_a = trigger_scene(a, arm_again);
  again_a.config.first_pulse = before.pulses.back().pulse + 1;
  again_a.config.first_cpi = before.pulses.back().cpi + 1;
  again_a.cpis = 1;
  TriggerScene scene_b = trigger_scene(b, arm_again);
  std::vector<uint8_t> levels = levels_between(env, restarted, int64_t(env.trigger_levels.size()));
  TriggerResult after = decide_trigger_scenes(levels, {again_a, scene_b});
  env.expect_eq("updates after the new enable", uint64_t(cpi + b_count), after.pulses.size());
  if (after.pulses.size() != size_t(cpi + b_count)) return;
  if (after.pulses.front().ref != arm_again || after.pulses.front().pulse != uint32_t(a_before) ||
      after.pulses.front().cpi != 2 || !after.pulses.front().cpi_first) {
    env.error("stimulus: the model does not start A again on the first trigger after the new enable");
  }
  if (after.pulses[size_t(cpi)].ref != last_a + int64_t(b.pri)) {
    env.error("stimulus: the model does not place B's first update from A's last trigger");
  }
  const std::vector<LogEntry> planned = {{LOG_MISSING, uint32_t(a_before - 1), 0}};
  std::vector<LogEntry> expected;
  for (const TriggerFault& f : before.faults) expected.push_back(f.entry);
  for (const TriggerFault& f : after.faults) expected.push_back(f.entry);
  if (sorted(expected) != sorted(planned)) env.error("stimulus: the model expects other trigger faults");

  TriggerResult all = joined(before, after);
  std::vector<const Scene*> scene_of(size_t(a_before + cpi), &a);
  scene_of.resize(all.pulses.size(), &b);
  check_all_strobes(env, all, scene_of, "to internal");

  // Every output clock: up to the new enable with the drain of the disable,
  // and from it on with the gate closed in between
  std::vector<const Scene*> scene_before(scene_of.begin(), scene_of.begin() + a_before);
  SamplePathResult bit =
      compare_bit_true(env, cw_updates(before.pulses, scene_before), stopped, 0, restarted, "disable during A");
  expect_markers(env, bit, 0, restarted, "disable during A: markers");
  const int64_t gate_end = cw_gate_close(before.pulses.back(), a, stopped);
  auto updates = cw_updates(all.pulses, scene_of);
  SamplePathResult again = closed_expected(env, updates, {{size_t(a_before - 1), gate_end}});
  if (env.compare(again, restarted, end, "after the new enable, bit-true")) {
    describe_mismatches(env, again, restarted, end, "after the new enable");
  }
  std::printf("to internal: disabled at clock %lld, gate closed at %lld, enabled again at %lld, B from %lld, "
              "%lld of %lld output clocks nonzero after the new enable\n",
              (long long)stopped, (long long)gate_end, (long long)restarted, (long long)(last_a + b.pri),
              (long long)nonzero_clocks(env, restarted, end), (long long)(end - restarted));
  expect_markers(env, again, restarted, end, "markers after the new enable");
  check_log(env, "to internal", expected);
  check_trigger_counters(env, all);
  expect_no_set_faults(env);

  // Records: A whole, A broken by the disable, A whole again, B whole
  check_record_plan(env,
                    {{0, &a, uint64_t(cpi), 0, 0},
                     {1, &a, uint64_t(a_before - cpi), 1, 1},
                     {2, &a, uint64_t(cpi), 0, 0},
                     {3, &b, uint64_t(cpi), 0, 0}},
                    "to internal");
  const auto clocks = cw_record_clocks(cw_plays(updates, kBuild, Mode::BitTrue), again);
  for (uint32_t n : {2u, 3u}) {
    const Record* found = find_record(env, n);
    auto it = clocks.find(n);
    if (found && it != clocks.end()) {
      env.expect_eq("record of CPI " + std::to_string(n) + " clock", uint64_t(it->second), uint64_t(found->cycle));
    }
  }
}

// =============================================================================
// top_cw_lock_arm_window
// =============================================================================

// Loss of lock in a trigger-sourced CW run whose descriptor carries a long
// arm_window, which CW does not use. Lock is lost in the third window without
// a trigger, the triggers come back 1,000 clocks later, and the first update
// after the loss must come well within the relock time of a run whose
// arm_window is zero.
void lock_arm_window_case(Env& env, uint32_t arm_window) {
  const std::string what = "arm_window " + std::to_string(arm_window);
  Scene c = mixed_scene(0xC9A, false);
  Scene& s = c;
  s.arm_window = arm_window;
  bring_up(env);
  env.expect_eq(what + ": CW scene", REASON_OK, load(env, c, 0));
  int64_t first = enable(env) + kFirstTriggerDelay;
  const int before = 6;
  for (int k = 0; k < before; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 700.0, 6);

  int64_t loss = first + int64_t(before + 2) * s.pri + std::min<int64_t>(s.late, kLateMax) + kStrobeAfterRef;
  int64_t resume = loss + 1000;
  const int after = 20;
  for (int k = 0; k < after; ++k) env.trigger.at_cycle(resume + int64_t(k) * s.pri, 700.0, 6);

  run_to(env, loss + 200);
  env.expect_eq(what + ": STATUS.LOCK_LOST", PRT_STATUS_LOCK_LOST, env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST);

  // STATUS.LOCK_LOST clears with the first pulse after the loss
  int64_t limit = int64_t(after) * s.pri;
  bool relocked = env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST) == 0; }, limit);
  int64_t seen = int64_t(env.input.size());
  std::printf("%s: first update %lld clocks after the loss of lock\n", what.c_str(), (long long)(seen - loss));
  if (!relocked) {
    env.error(what + ": no update after the loss of lock");
  } else if (seen > loss + kRelockClocks) {
    env.error(what + ": first update " + std::to_string(seen - loss) +
              " clocks after the loss of lock, expected within " + std::to_string(kRelockClocks));
  }
}

void test_lock_arm_window(Env& env) {
  lock_arm_window_case(env, 0);
  lock_arm_window_case(env, 60000);
}

// =============================================================================
// top_cw_internal_disable
// =============================================================================

// Internal source: a disable in the clocks after the enable, before the
// priming set is ready, then a new enable and a disable between the strobe of
// the fourth update and its reference. The second run plays that update for
// a whole PRI.
void test_internal_disable(Env& env) {
  Scene c = mixed_scene(0xC9B, true);
  Scene& s = c;
  s.cpi_len = 4;
  bring_up(env);
  env.expect_eq("CW scene, internal source", REASON_OK, load(env, c, 0));

  // Armed
  int64_t armed = enable(env);
  env.write(PRT_REG_CTRL, kManual);
  if (!wait_idle(env, 6000)) env.error("armed: block not idle after the disable");
  int64_t idle = int64_t(env.input.size());
  std::printf("armed: idle %lld clocks after the enable\n", (long long)(idle - armed));
  env.expect_eq("armed: strobes", 0, env.strobe_clocks.size());
  env.expect_eq("armed: nonzero output clocks", 0, uint64_t(nonzero_clocks(env, 0, idle)));

  // Between a strobe and its reference
  int64_t enabled = enable(env);
  int64_t strobe = enabled - 1;
  for (int k = 0; k < 4; ++k) {
    strobe = strobe_after(env, strobe + 1, enabled + kFirstTriggerDelay + 5 * int64_t(s.pri), 64);
    if (strobe < 0) break;
  }
  if (strobe < 0) {
    env.error("fewer than four internal strobes");
    return;
  }
  run_to(env, strobe + 50);
  int64_t stopped = disable(env);
  if (!wait_idle(env, int64_t(s.pri) + s.coarse_delay + kDrainClocks + 3000)) {
    env.error("block not idle after the drain");
  }
  idle = int64_t(env.input.size());
  std::printf("strobe at %lld, disable at %lld, idle at %lld\n", (long long)strobe, (long long)stopped,
              (long long)idle);

  auto updates = internal_updates(env, s, enabled, idle);
  env.expect_eq("updates of the second run", 4, updates.size());
  if (updates.empty()) return;
  SamplePathResult bit =
      compare_bit_true(env, one_scene(updates, s), stopped, enabled, idle, "disable before the reference");
  expect_markers(env, bit, 0, idle, "disable before the reference: markers");
}

Register r01("cw_still", test_still);
Register r02("cw_taps_move", test_taps_move);
Register r03("cw_notice", test_notice);
Register r04("cw_trigger", test_trigger);
Register r05("cw_internal", test_internal);
Register r06("cw_swap", test_swap);
Register r07("cw_drain", test_drain);
Register r08("cw_agc", test_agc);
Register r09("cw_reset", test_reset);
Register r10("cw_latency", test_latency);
Register r11("cw_update_time", test_update_time);
Register r12("cw_fmcw", test_fmcw);
Register r13("cw_doppler", test_doppler);
Register r14("cw_offset", test_offset);
Register r15("cw_source_swap", test_source_swap);
Register r16("cw_source_swap_lock", test_source_swap_lock);
Register r17("cw_source_swap_disable", test_source_swap_disable);
Register r18("cw_source_swap_restart", test_source_swap_restart);
Register r19("cw_source_swap_to_internal", test_source_swap_to_internal);
Register r20("cw_lock_arm_window", test_lock_arm_window);
Register r21("cw_internal_disable", test_internal_disable);

}  // namespace
}  // namespace tb
