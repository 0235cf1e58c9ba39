// =============================================================================
// tb_cw_end.cpp : ends of continuous-wave runs and drains after swaps
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <tuple>
#include <vector>

#include "prt_cw.h"
#include "prt_rotator.h"
#include "prt_scene_bt.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescBase = 0x0300000;
constexpr uint64_t kDescStride = 0x0010000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr uint32_t kReasonMask = 0xF;
const Gain kUnity{17, 0x8000};

// Glitch filter of 4 with a missing limit of 3, or of 1
constexpr uint32_t kTrigDefault = 0x304;
constexpr uint32_t kTrigOneMissing = 0x104;
constexpr int kMissingDefault = 3;

// First trigger after an enable, well past the priming set; a pulsed scene
// also waits for the window to clear
constexpr int64_t kArmClocks = 4000;
constexpr int64_t kPulsedArmClocks = 5000;

// A trigger's strobe comes 10 clocks after its reference, and an internal
// strobe NOTICE_LEAD_CLOCKS + 1 clocks before it
constexpr int kStrobeAfterRef = 10;
constexpr int kInternalRefAfterStrobe = kNoticeLeadClocks + 1;

// A CW drain ends about D + 2,090 clocks after the gate closes, and the
// status unit closes the last record after WINDOW_CLOCKS + LAT_TAPS +
// LAT_AGC idle clocks
constexpr int kDrainClocks = 2090;
constexpr int kRecordIdleClocks = kWindowClocks + kLatTaps + kLatAgc;

constexpr double kCarrierHz = 10e9;
constexpr uint32_t kPri = 3840;
constexpr uint32_t kGateDelay = 32;

// Counters
constexpr int kCounterPulses = 0;
constexpr int kCounterTriggers = 1;
constexpr int kCounterEarly = 3;
constexpr int kCounterMissing = 4;
constexpr int kCounterLockLost = 6;
constexpr int kCounterSetLate = 10;
constexpr int kCounterSetStale = 11;
constexpr int kCounterCpis = 15;
constexpr int kCounterCoefSat = 17;

// Status record fields from bit 0
constexpr int kSetFaultsLsb = 0;
constexpr int kTriggerFaultsLsb = 8;
constexpr int kCoefSatLsb = 80;
constexpr int kBrokenLsb = 166;
constexpr int kPulsesLsb = 167;
constexpr int kSceneLsb = 178;
constexpr int kCpiLsb = 210;

// =============================================================================
// Scenes
// =============================================================================

int spc() { return samples_per_clock(kBuild); }

uint64_t k_delay_physical() {
  const double samples_per_metre = 2.0 * spc() * kClockHz / kLightSpeed;
  return uint64_t(std::llround(samples_per_metre / std::ldexp(1.0, 20) * std::ldexp(1.0, 56)));
}

uint64_t k_phase_of(double carrier) {
  return uint64_t(std::llround(2.0 * carrier / kLightSpeed * std::ldexp(1.0, 32)));
}

// Velocity in 2^-40 m per clock
int32_t velocity_word(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }

// Range in metres of a programmed delay under the scene's K_delay
double range_for(const Scene& s, double programmed) {
  double total = programmed + double(spc()) * kLatencyClocks;
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

Scene cw_base(uint32_t id, bool internal) {
  Scene s;
  s.cw_mode = true;
  s.update_internal = internal;
  s.scene_id = id;
  s.pri = kPri;
  s.cpi_len = 1;
  s.early = 16;
  s.late = 8;
  s.gate_delay = kGateDelay;
  s.gate_width = 256;
  s.coarse_delay = 0;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  s.amp_scale = 0;
  s.k_delay = k_delay_physical();
  s.k_phase = k_phase_of(kCarrierHz);
  s.doppler_enable = true;
  s.rate_bin_shift = 0;
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

// One scatterer on the +y axis at a programmed delay, moving along the axis
// (positive away), with its coefficient near level of full scale. The
// scatterer RCS is full scale, the target RCS sets the level, and a far
// target raises the scene's amplitude scale, with the targets before it
// scaled down to match.
void add_target(Scene& s, double programmed, double level, double mps) {
  const double lsb = std::ldexp(1.0, 20);
  int64_t y = std::llround(range_for(s, programmed) * lsb);
  double range = double(y) / lsb;
  double need = level * range * range * 131072.0 / std::ldexp(1.0, 27);
  const double full = 65534.0 / 65536.0;
  if (s.amp_scale == 0 || need / s.amp_scale > full) {
    uint32_t scale = uint32_t(std::min(65535.0, std::ceil(need / full)));
    for (uint32_t t = 0; t < s.targets; ++t) {
      double product = double(s.target[t].rcs_amp - 1) * s.amp_scale / scale;
      s.target[t].rcs_amp = uint32_t(std::max(2.0, std::round(product) + 1.0));
    }
    s.amp_scale = std::max(1u, scale);
  }
  double product = std::min(full, need / s.amp_scale);
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].y = y;
  s.target[t].vy = velocity_word(mps);
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp = uint32_t(std::max(2.0, std::round(product * 65536.0) + 1.0));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
}

// =============================================================================
// Harness steps
// =============================================================================

uint64_t desc_address(int slot) { return kDescBase + uint64_t(slot) * kDescStride; }

int load(Env& env, const Scene& s, int slot) {
  env.memory.write(desc_address(slot), encode(s));
  env.doorbell(desc_address(slot));
  return int(env.wait_result() & kReasonMask);
}

void bring_up(Env& env, uint32_t trig_cfg) {
  env.reset(8);
  env.memory.config.ar_ready_rate = 1.0;
  env.memory.config.r_valid_rate = 1.0;
  env.memory.config.latency_min = 2;
  env.memory.config.latency_max = 6;
  env.write(PRT_REG_TRIG_CFG, trig_cfg);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
}

int64_t enable(Env& env) {
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  return int64_t(env.input.size());
}

// Clears the enable and returns the clock taken as the start of the drain
int64_t disable(Env& env) {
  env.write(PRT_REG_CTRL, kManual);
  return int64_t(env.input.size());
}

void run_to(Env& env, int64_t clock) {
  int64_t now = int64_t(env.input.size());
  if (clock > now) env.run(clock - now);
}

bool wait_idle(Env& env, int64_t limit) {
  return env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, limit);
}

uint32_t counter(Env& env, int index) { return env.read(PRT_REG_COUNTER(index)); }

TriggerConfig trigger_config(const Scene& s, int64_t arm, int missing = kMissingDefault) {
  TriggerConfig c;
  c.pri = int(s.pri);
  c.early = int(s.early);
  c.late = int(s.late);
  c.cpi_len = int(s.cpi_len);
  c.glitch_len = 4;
  c.missing_limit = missing;
  c.arm_clock = arm;
  c.cw = s.cw_mode;
  c.internal = s.cw_mode && s.update_internal;
  return c;
}

// Trigger levels up to clock to, and zero before clock from
std::vector<uint8_t> levels_between(const Env& env, int64_t from, int64_t to) {
  to = std::min<int64_t>(to, int64_t(env.trigger_levels.size()));
  std::vector<uint8_t> levels(size_t(std::max<int64_t>(to, 0)), 0);
  for (int64_t n = std::max<int64_t>(from, 0); n < to; ++n) levels[size_t(n)] = env.trigger_levels[size_t(n)];
  return levels;
}

// First pulse strobe seen at or after clock from, running up to limit
int64_t strobe_after(Env& env, int64_t from, int64_t limit) {
  for (;;) {
    for (int64_t t : env.strobe_clocks) {
      if (t >= from) return t;
    }
    if (int64_t(env.input.size()) > limit) return -1;
    env.run(16);
  }
}

// First finished set after clock from, running up to limit
int64_t set_done_after(Env& env, int64_t from, int64_t limit) {
  for (;;) {
    for (int64_t t : env.set_done_clocks) {
      if (t > from) return t;
    }
    if (int64_t(env.input.size()) > limit) return -1;
    env.run(4);
  }
}

// Strobe of a CW update: after a trigger's reference, after the end of a
// flywheel window, or ahead of an internal reference
int64_t expected_strobe(const PulseEvent& e, const Scene& s) {
  if (s.update_internal) return e.ref - kInternalRefAfterStrobe;
  if (e.triggered) return e.ref + kStrobeAfterRef;
  return e.ref + std::min<int64_t>(s.late, kLateMax) + kStrobeAfterRef;
}

uint64_t record_field(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

const Record* find_record(const Env& env, uint32_t cpi) {
  const Record* found = nullptr;
  for (const Record& r : env.records) {
    if (record_field(r, kCpiLsb, 16) == cpi) found = &r;
  }
  return found;
}

std::vector<LogEntry> sorted(std::vector<LogEntry> entries) {
  std::sort(entries.begin(), entries.end(), [](const LogEntry& a, const LogEntry& b) {
    return std::tie(a.code, a.pulse, a.info) < std::tie(b.code, b.pulse, b.info);
  });
  return entries;
}

void check_log(Env& env, const std::string& what, std::vector<LogEntry> expected) {
  std::vector<LogEntry> seen = sorted(env.drain_log());
  expected = sorted(expected);
  if (seen == expected) return;
  env.error(what + ": log has " + std::to_string(seen.size()) + " entries, expected " +
            std::to_string(expected.size()));
  for (const LogEntry& e : expected) std::printf("  expected %s\n", to_string(e).c_str());
  for (const LogEntry& e : seen) std::printf("  seen     %s\n", to_string(e).c_str());
}

std::vector<LogEntry> fault_entries(const TriggerResult& r) {
  std::vector<LogEntry> entries;
  for (const TriggerFault& f : r.faults) entries.push_back(f.entry);
  return entries;
}

TriggerResult joined(const TriggerResult& before, const TriggerResult& after) {
  TriggerResult all = before;
  all.pulses.insert(all.pulses.end(), after.pulses.begin(), after.pulses.end());
  all.faults.insert(all.faults.end(), after.faults.begin(), after.faults.end());
  all.triggers += after.triggers;
  all.glitches += after.glitches;
  all.early += after.early;
  all.missing += after.missing;
  all.late += after.late;
  all.lock_lost += after.lock_lost;
  return all;
}

// =============================================================================
// Model runs
// =============================================================================

// Updates of a run, each with the scene of its bank; an update starts its
// scene when the scene differs from that of the update before
std::vector<CwUpdatePlan> cw_updates(const std::vector<PulseEvent>& events,
                                     const std::vector<const Scene*>& scene_of) {
  std::vector<CwUpdatePlan> updates;
  for (size_t k = 0; k < events.size(); ++k) {
    CwUpdatePlan u;
    u.event = events[k];
    u.scene = scene_of[k];
    u.scene_first = k == 0 || scene_of[k] != scene_of[k - 1];
    updates.push_back(u);
  }
  return updates;
}

SamplePathConfig cw_config() {
  SamplePathConfig config;
  config.build = kBuild;
  config.mode = Mode::BitTrue;
  config.initial_gain = kUnity;
  config.cw_mode = true;
  return config;
}

// Bit-true plays of runs separated by drains: each listed update has its
// gate closed at the clock paired with it
std::vector<PulsePlay> closed_plays(const std::vector<CwUpdatePlan>& updates,
                                    const std::vector<std::pair<size_t, int64_t>>& closes) {
  std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue);
  for (const auto& close : closes) {
    PulsePlay& closed = plays[close.first];
    closed.gate_width = int(std::clamp<int64_t>(close.second - closed.gate_start, 0, INT32_MAX));
  }
  return plays;
}

// Output clocks that differ, update by update
void describe_mismatches(const Env& env, const SamplePathResult& bit, int64_t from, int64_t to,
                         const std::string& what) {
  to = std::min<int64_t>(to, std::min<int64_t>(int64_t(env.output.size()), int64_t(bit.out.size())));
  std::vector<int64_t> bounds = bit.marker_clocks;
  bounds.insert(bounds.begin(), from);
  bounds.push_back(to);
  for (size_t k = 0; k + 1 < bounds.size(); ++k) {
    int64_t first = -1;
    int count = 0;
    for (int64_t m = std::max(from, bounds[k]); m < std::min(to, bounds[k + 1]); ++m) {
      const DacGroup& want = bit.out[size_t(m)];
      const DacGroup& seen = env.output[size_t(m)].dac;
      bool same = want.pulse_marker == seen.pulse_marker && want.cpi_marker == seen.cpi_marker && want.ovr == seen.ovr;
      for (int l = 0; l < kLanes; ++l) same = same && want.lane[size_t(l)] == seen.lane[size_t(l)];
      if (same) continue;
      if (first < 0) first = m;
      ++count;
    }
    if (count == 0) continue;
    std::printf("%s: from clock %lld, %d clocks differ, the first at clock %lld\n", what.c_str(),
                (long long)bounds[k], count, (long long)first);
  }
}

void compare_output(Env& env, const SamplePathResult& bit, int64_t from, int64_t to, const std::string& what) {
  if (env.compare(bit, from, to, what + ", bit-true")) describe_mismatches(env, bit, from, to, what);
  int seen = 0;
  int want = 0;
  to = std::min<int64_t>(to, int64_t(env.output.size()));
  for (int64_t m = from; m < to; ++m) seen += env.output[size_t(m)].dac.pulse_marker;
  for (int64_t c : bit.marker_clocks) want += c >= from && c < to;
  env.expect_eq(what + ": markers", uint64_t(want), uint64_t(seen));
}

void check_strobes(Env& env, const TriggerResult& all, const std::vector<const Scene*>& scene_of,
                   const std::string& what) {
  int wrong = 0;
  for (size_t k = 0; k < all.pulses.size(); ++k) {
    int64_t want = expected_strobe(all.pulses[k], *scene_of[k]);
    int64_t seen = k < env.strobe_clocks.size() ? env.strobe_clocks[k] : -1;
    if (seen == want) continue;
    if (wrong++ < 8) {
      std::printf("ERROR %s: update %zu of scene %X strobed at clock %lld, expected %lld\n", what.c_str(), k,
                  unsigned(scene_of[k]->scene_id), (long long)seen, (long long)want);
    }
  }
  if (wrong) env.error(what + ": " + std::to_string(wrong) + " update strobes misplaced");
}

struct RecordPlan {
  uint32_t cpi;
  const Scene* owner;
  uint64_t pulses;
  uint64_t broken;
};

void check_records(Env& env, const std::vector<RecordPlan>& plan, const std::string& what) {
  for (const RecordPlan& p : plan) {
    std::string name = what + ": record of CPI " + std::to_string(p.cpi);
    const Record* found = find_record(env, p.cpi);
    if (!found) {
      env.error("no " + name);
      continue;
    }
    std::printf("%s at clock %lld, scene %llX, %llu pulses, broken %llu\n", name.c_str(), (long long)found->cycle,
                (unsigned long long)record_field(*found, kSceneLsb, 32),
                (unsigned long long)record_field(*found, kPulsesLsb, 11),
                (unsigned long long)record_field(*found, kBrokenLsb, 1));
    env.expect_eq(name + " scene_id", p.owner->scene_id, record_field(*found, kSceneLsb, 32));
    env.expect_eq(name + " pulses", p.pulses, record_field(*found, kPulsesLsb, 11));
    env.expect_eq(name + " broken", p.broken, record_field(*found, kBrokenLsb, 1));
    env.expect_eq(name + " trigger_faults", 0, record_field(*found, kTriggerFaultsLsb, 8));
    env.expect_eq(name + " set_faults", 0, record_field(*found, kSetFaultsLsb, 8));
  }
  env.expect_eq(what + ": records written", plan.size(), env.records.size());
}

// =============================================================================
// Saturation counts at the end of an update
// =============================================================================

// The saturating target recedes, and in M the platform moves the other way,
// so that the delay drifts by about 0.2 (W) and 0.15 (M) sample over an
// update of 3,840 clocks
constexpr double kTargetMps = PRT_BUILD ? 2900.0 : 2000.0;
constexpr double kPlatformMps = PRT_BUILD ? -2900.0 : 0.0;

// The last update's set takes this fraction at its middle, so its fraction
// passes 1 some way before the end of the update. With a coefficient just
// below full scale, W1 then clamps at the phases near an axis in the late
// segments and in every segment played after the end, and nowhere else.
constexpr double kLastFraction = 0.97;
constexpr double kSaturatingLevel = 0.9997;

// Tap delays in samples: one whose echo plays 100 groups past the close of
// the gate, and one below 2S, whose echo ends with the gate
constexpr int kLongDelay = PRT_BUILD ? 100 : 400;
constexpr int kShortDelay = 1;

// The update before a swap outlasts its PRI by more than the 2,060 clocks
// that the rotator waits for the next load
constexpr uint32_t kLongerPri = 3000;
constexpr uint32_t kLargerGateDelay = 3000;

constexpr int kSaturatingUpdates = 2;

// The set of update last_update (counted from the scene's first) has
// fraction kLastFraction at its middle, with the tap at delay. The carrier
// is raised by step sixteenths of a turn of two-way phase at the target's
// range, which moves the phase of the late segments and leaves the delay.
Scene saturating_at(uint32_t id, int delay, int last_update, int step) {
  Scene s = cw_base(id, false);
  s.platform_vy = velocity_word(kPlatformMps);
  const double rate = 2.0 * (kTargetMps - kPlatformMps) / kLightSpeed;
  const double middle = double(spc()) * (double(last_update) * s.pri + 0.5 * s.pri);
  const double programmed = double(delay) + kLastFraction - rate * middle;
  const double range = range_for(s, programmed);
  s.k_phase = k_phase_of(kCarrierHz + double(step) * kLightSpeed / (32.0 * range));
  add_target(s, programmed, kSaturatingLevel, kTargetMps);
  return s;
}

// Rotated saturations of the planned run's last update in the segments that
// overlap groups [from, to) of the update, with every update on time
int planned_saturations(const Scene& s, int last_update, int64_t from, int64_t to) {
  std::vector<CwUpdatePlan> updates;
  for (int k = 0; k <= last_update; ++k) {
    CwUpdatePlan u;
    u.event.ref = 100000 + int64_t(k) * s.pri;
    u.event.pulse = uint32_t(k);
    u.event.cpi = uint32_t(k / int(s.cpi_len));
    u.event.cpi_first = k % int(s.cpi_len) == 0;
    u.scene = &s;
    u.scene_first = k == 0;
    updates.push_back(u);
  }
  const PulsePlay play = cw_plays(updates, kBuild, Mode::BitTrue).back();
  int count = 0;
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = play.set.slot[size_t(tap)];
    if (!slot.valid || !slot.moving()) continue;
    for (int64_t a = -(tap % kSegmentClocks); a < to; a += kSegmentClocks) {
      if (a + kSegmentClocks > from) count += cw_rotate(play, tap, a, kBuild).saturations;
    }
  }
  return count;
}

// The saturating scene whose last update has the most rotated saturations
// in groups [from, to), where the two counts part
Scene saturating_scene(uint32_t id, int delay, int last_update, int64_t from, int64_t to) {
  int best = 0;
  int best_count = -1;
  for (int step = 0; step < 16; ++step) {
    const int count = planned_saturations(saturating_at(id, delay, last_update, step), last_update, from, to);
    if (count > best_count) {
      best = step;
      best_count = count;
    }
  }
  std::printf("scene %X: carrier step %d, %d rotated saturations planned in groups %lld to %lld of the last update\n",
              id, best, best_count, (long long)from, (long long)(to - 1));
  return saturating_at(id, delay, last_update, best);
}

// A still echo well below full scale, which never saturates
Scene still_scene(uint32_t id, uint32_t pri, uint32_t gate_delay, int delay) {
  Scene s = cw_base(id, false);
  s.pri = pri;
  s.gate_delay = gate_delay;
  add_target(s, double(delay) + 0.4, 0.3, 0.0);
  return s;
}

// Rotated saturations of an update over the segments whose middle lies
// inside one PRI of transmit samples (Tap Bank specification, section 11.5).
// It is printed beside the model's count and never expected.
int gate_bound_saturations(const PulsePlay& play) {
  if (!play.set.present || !play.scene) return 0;
  const int64_t s = spc();
  const int64_t bound = 2 * s * int64_t(play.scene->pri);
  int64_t count = 0;
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = play.set.slot[size_t(tap)];
    if (!slot.valid || !slot.moving()) continue;
    for (int64_t a = -(tap % kSegmentClocks); 2 * s * a + 4 * s - 1 - 2 * slot.delay < bound; a += kSegmentClocks) {
      count += cw_rotate(play, tap, a, kBuild).saturations;
    }
  }
  return int(std::min<int64_t>(count, 65535));
}

// Records and the COEF_SAT counter against the bit-true model. Every update
// is a CPI of its own. flushed gives the sets computed after the last update
// and flushed by the drains, which COEF_SAT also counts.
void check_saturations(Env& env, const std::string& what, const std::vector<CwUpdatePlan>& updates,
                       const std::vector<PulsePlay>& plays, const SamplePathResult& bit, int flushed) {
  SceneBitTrue model(kBuild);
  std::map<uint32_t, std::vector<int>> set_counts;
  std::map<uint32_t, std::vector<int>> rotated_counts;
  std::vector<int> every_set;
  std::vector<int> every_rotated;

  // Sets and rotated counts of the updates, in the order of the scene path
  for (size_t k = 0; k < updates.size(); ++k) {
    const CwUpdatePlan& u = updates[k];
    PulseCommand command;
    command.pulse = u.event.pulse & 0xFFFF;
    command.cpi_first = u.event.cpi_first;
    command.scene_first = u.scene_first;
    command.offset = (k > 0 && !u.scene_first) ? updates[k - 1].event.offset : 0;
    BtSet set = model.compute(*u.scene, command);
    auto found = bit.rotator_saturations.find(u.event.pulse);
    const int rotated = found == bit.rotator_saturations.end() ? 0 : found->second;
    set_counts[u.event.cpi].push_back(set.counts.coef_saturations);
    rotated_counts[u.event.cpi].push_back(rotated);
    every_set.push_back(set.counts.coef_saturations);
    every_rotated.push_back(rotated);
    const int64_t played = k + 1 < bit.marker_clocks.size() ? bit.marker_clocks[k + 1] - bit.marker_clocks[k]
                                                            : int64_t(plays[k].gate_width);
    std::printf("%s: update %u of scene %X (CPI %u), %lld clocks played, %d set saturations, model %d rotated "
                "saturations, %d within one PRI of the update's transmit samples\n",
                what.c_str(), u.event.pulse, unsigned(u.scene->scene_id), u.event.cpi, (long long)played,
                set.counts.coef_saturations, rotated, gate_bound_saturations(plays[k]));
  }

  // Sets flushed after the last update
  for (int n = 0; n < flushed && !updates.empty(); ++n) {
    const CwUpdatePlan& last = updates.back();
    PulseCommand command;
    command.pulse = (last.event.pulse + 1) & 0xFFFF;
    command.cpi_first = true;
    command.offset = n == 0 ? last.event.offset : 0;
    every_set.push_back(model.compute(*last.scene, command).counts.coef_saturations);
  }
  for (int n : every_set) {
    if (n) env.error(what + ": stimulus: a set saturates in the grouper");
  }

  // Records, one per update
  for (const auto& item : set_counts) {
    const uint32_t cpi = item.first;
    const Record* found = find_record(env, cpi);
    if (!found) {
      env.error(what + ": no record of CPI " + std::to_string(cpi));
      continue;
    }
    const uint32_t expected = record_coef_saturations(item.second, rotated_counts[cpi]);
    const uint64_t seen = record_field(*found, kCoefSatLsb, 16);
    std::printf("%s: CPI %u coef_saturations %llu, model %u\n", what.c_str(), cpi, (unsigned long long)seen,
                expected);
    env.expect_eq(what + ": coef_saturations of CPI " + std::to_string(cpi), expected, seen);
  }

  // COEF_SAT counter over the whole part
  const uint32_t events = coef_sat_events(every_set, every_rotated);
  const uint32_t seen = counter(env, kCounterCoefSat);
  std::printf("%s: COEF_SAT %u, model %u\n", what.c_str(), seen, events);
  env.expect_eq(what + ": COEF_SAT counter", events, seen);
}

// A run of two saturating updates ended in the second by a disable, with the
// tap at the long delay, or by a loss of lock, with the tap at the short one
void saturation_at_stop(Env& env, bool lock_loss) {
  const std::string what = lock_loss ? "loss of lock" : "disable";
  // The disable's count parts after the end of the PRI, within the long
  // echo, and the loss of lock's from the end of the PRI to the gate close
  const int delay = lock_loss ? kShortDelay : kLongDelay;
  const int64_t end_of_pri = kPri;
  const int64_t from = lock_loss ? end_of_pri - 2 : end_of_pri;
  const int64_t to = lock_loss ? end_of_pri + kLateMax + 4 : end_of_pri + delay / spc() - 2;
  const Scene s = saturating_scene(lock_loss ? 0xE12 : 0xE11, delay, kSaturatingUpdates - 1, from, to);
  bring_up(env, lock_loss ? kTrigOneMissing : kTrigDefault);
  env.expect_eq(what + ": scene", REASON_OK, uint64_t(load(env, s, 0)));
  const int64_t first = enable(env) + kArmClocks;
  for (int k = 0; k < kSaturatingUpdates; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 600.0, 6);

  // Stop, drain and let the last record out
  const int64_t limit = int64_t(s.pri) + s.coarse_delay + kDrainClocks + 2000;
  int64_t stopped = 0;
  if (lock_loss) {
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST) != 0; }, 3 * int64_t(s.pri))) {
      env.error(what + ": lock not lost");
    }
    env.run(s.coarse_delay + kDrainClocks + kRecordIdleClocks + 200);
    stopped = disable(env);
  } else {
    run_to(env, first + int64_t(kSaturatingUpdates - 1) * s.pri + s.pri / 3);
    stopped = disable(env);
  }
  if (!wait_idle(env, limit)) env.error(what + ": block not idle after the drain");
  env.run(kRecordIdleClocks + 100);
  const int64_t end = int64_t(env.input.size());

  // Model of the run
  TriggerResult triggers =
      decide_triggers(levels_between(env, 0, stopped), trigger_config(s, first, lock_loss ? 1 : kMissingDefault));
  env.expect_eq(what + ": updates", uint64_t(kSaturatingUpdates), triggers.pulses.size());
  env.expect_eq(what + ": lock lost in the model", lock_loss ? 1 : 0, uint64_t(triggers.lock_lost));
  if (triggers.pulses.empty()) return;
  const int64_t drain = lock_loss ? cw_lock_loss_drain(triggers) : stopped;
  const auto updates = cw_updates(triggers.pulses, std::vector<const Scene*>(triggers.pulses.size(), &s));
  const std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue, drain);
  const SamplePathResult bit = run_sample_path(env.input, plays, cw_config());
  std::printf("%s: drain from clock %lld, gate closed at %lld, idle at %lld\n", what.c_str(), (long long)drain,
              (long long)cw_gate_close(triggers.pulses.back(), s, drain), (long long)end);

  // Output, records, counter and log
  compare_output(env, bit, 0, end, what);
  check_saturations(env, what, updates, plays, bit, lock_loss ? 2 : 1);
  check_log(env, what, fault_entries(triggers));
}

// Two saturating updates of A and a swap to B at the CPI boundary, with B's
// first update a PRI of 6,840 clocks after A's last, or with B's gate delay
// 3,000 clocks above A's, then a disable in B's first update
void saturation_at_swap(Env& env, bool longer_pri) {
  const std::string what = longer_pri ? "swap to a longer PRI" : "swap to a larger gate delay";
  const int delay = longer_pri ? kLongDelay : kShortDelay;
  const int64_t bound = int64_t(kPri) + delay / spc() - 2;
  const Scene a = saturating_scene(longer_pri ? 0xE13 : 0xE15, delay, kSaturatingUpdates - 1, bound, bound + 400);
  const Scene b = still_scene(longer_pri ? 0xE14 : 0xE16, longer_pri ? kPri + kLongerPri : kPri,
                              longer_pri ? kGateDelay : kGateDelay + kLargerGateDelay, delay + 7);
  bring_up(env, kTrigDefault);
  env.expect_eq(what + ": scene A", REASON_OK, uint64_t(load(env, a, 0)));
  const int64_t first = enable(env) + kArmClocks;
  const int64_t last_a = first + int64_t(kSaturatingUpdates - 1) * a.pri;
  const int64_t first_b = last_a + b.pri;
  for (int k = 0; k < kSaturatingUpdates; ++k) env.trigger.at_cycle(first + int64_t(k) * a.pri, 600.0, 6);
  env.trigger.at_cycle(first_b, 600.0, 6);

  // B rung once A's first update has freed the bank, pending before the
  // strobe of A's last update
  run_to(env, first + int64_t(a.gate_delay) + a.coarse_delay + 300);
  env.expect_eq(what + ": scene B", REASON_OK, uint64_t(load(env, b, 1)));
  if (int64_t(env.input.size()) + 50 > last_a + kStrobeAfterRef) {
    env.error(what + ": B pending only at clock " + std::to_string(env.input.size()));
  }

  // Disable in B's first update, once its gate is open and before its PRI
  // has passed, so the gate closes one PRI after B's reference
  run_to(env, first_b + std::min<int64_t>(b.gate_delay + b.pri / 3, b.pri - 300));
  const int64_t stopped = disable(env);
  if (!wait_idle(env, int64_t(b.pri) + b.coarse_delay + kDrainClocks + 2000)) {
    env.error(what + ": block not idle after the drain");
  }
  env.run(kRecordIdleClocks + 100);
  const int64_t end = int64_t(env.input.size());
  env.expect_eq(what + ": SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // Model of the run, each scene with its own fields
  TriggerScene scene_a;
  scene_a.config = trigger_config(a, first);
  scene_a.cpis = kSaturatingUpdates;
  TriggerScene scene_b;
  scene_b.config = trigger_config(b, first);
  TriggerResult triggers = decide_trigger_scenes(levels_between(env, 0, stopped), {scene_a, scene_b});
  env.expect_eq(what + ": updates", uint64_t(kSaturatingUpdates + 1), triggers.pulses.size());
  if (triggers.pulses.size() != size_t(kSaturatingUpdates + 1)) return;
  if (triggers.pulses.back().ref != first_b || triggers.pulses.back().offset != 0) {
    env.error(what + ": stimulus: B's first update is not placed one PRI of B after A's last");
  }
  std::vector<const Scene*> scene_of(size_t(kSaturatingUpdates), &a);
  scene_of.push_back(&b);
  const auto updates = cw_updates(triggers.pulses, scene_of);
  const std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue, stopped);
  const SamplePathResult bit = run_sample_path(env.input, plays, cw_config());

  compare_output(env, bit, 0, end, what);
  check_saturations(env, what, updates, plays, bit, 1);
  check_log(env, what, {});
}

void test_sat_end(Env& env) {
  saturation_at_stop(env, false);
  saturation_at_stop(env, true);
  saturation_at_swap(env, true);
  saturation_at_swap(env, false);
}

// =============================================================================
// Drains between a source-changing swap and the new scene's first update
// =============================================================================

// PRIs and accept windows of the two sources, as in the source swap tests
constexpr uint32_t kTriggerPri = 3968;
constexpr uint32_t kInternalPri = 4224;

// A moving and a still echo, with intra-pulse Doppler, in CPIs of two
// updates; shift moves both echoes so that every tap changes at the swap
Scene swap_scene(uint32_t id, bool internal, double shift) {
  Scene s = cw_base(id, internal);
  s.pri = internal ? kInternalPri : kTriggerPri;
  s.cpi_len = 2;
  s.early = 128;
  s.late = 12;
  s.coarse_delay = 50;
  const double base = double(spc()) * s.coarse_delay;
  add_target(s, base + (kBuild == Build::W ? 700.3 : 300.3) + shift, 0.25, 250.0);
  add_target(s, base + (kBuild == Build::W ? 2600.7 : 700.7) + shift, 0.25, 0.0);
  return s;
}

Scene pulsed_scene(uint32_t id) {
  Scene s = cw_base(id, false);
  s.cw_mode = false;
  s.doppler_enable = false;
  s.gate_width = 512;
  s.cpi_len = 2;
  s.coarse_delay = 50;
  add_target(s, double(spc()) * s.coarse_delay + 333.5, 0.3, 0.0);
  return s;
}

// References of the first two updates of a CW scene after an enable: from
// the planned triggers, or from the first internal strobe seen
struct RunStart {
  int64_t arm = 0;
  int64_t refs[2] = {0, 0};
};

RunStart start_run(Env& env, const Scene& s, int64_t enabled, int offset) {
  RunStart r;
  if (s.update_internal) {
    r.arm = strobe_after(env, enabled, enabled + 20000);
    r.refs[0] = r.arm + kInternalRefAfterStrobe;
    r.refs[1] = r.refs[0] + s.pri;
  } else {
    r.arm = enabled + kArmClocks;
    r.refs[0] = r.arm;
    r.refs[1] = r.refs[0] + s.pri + offset;
    env.trigger.at_cycle(r.refs[0], 600.0, 6);
    env.trigger.at_cycle(r.refs[1], 300.0, 6);
  }
  return r;
}

TriggerScene trigger_scene(const Scene& s, int64_t arm, int cpis) {
  TriggerScene t;
  t.config = trigger_config(s, arm);
  t.cpis = cpis;
  return t;
}

// A pulsed scene loaded once the block is idle, accepted at once, and three
// pulses compared with the model, numbered on from the last update issued
TriggerResult pulsed_after_drain(Env& env, const std::string& what, uint32_t first_pulse, uint32_t first_cpi,
                                 const Scene& p) {
  env.expect_eq(what + ": pulsed scene after the drain", REASON_OK, uint64_t(load(env, p, 2)));
  env.expect_eq(what + ": SCENE_ACTIVE after the pulsed load", p.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  const int64_t from = enable(env);
  const int64_t first = from + kPulsedArmClocks;
  const int count = 3;
  for (int k = 0; k < count; ++k) env.trigger.at_cycle(first + int64_t(k) * p.pri, 500.0, 6);
  run_to(env, first + int64_t(count - 1) * p.pri + 3000);

  TriggerConfig config = trigger_config(p, first);
  config.first_pulse = first_pulse;
  config.first_cpi = first_cpi;
  TriggerResult triggers = decide_triggers(levels_between(env, from, int64_t(env.trigger_levels.size())), config);
  std::vector<PlanPulse> plan;
  for (size_t k = 0; k < triggers.pulses.size(); ++k) {
    PlanPulse q;
    q.event = triggers.pulses[k];
    q.scene = &p;
    q.scene_index = int64_t(k);
    plan.push_back(q);
  }
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, from + kLatencyClocks, int64_t(env.output.size()), what + ": pulsed scene after the drain");
  env.expect_eq(what + ": pulsed pulses", uint64_t(count), triggers.pulses.size());
  return triggers;
}

// Scene O for one CPI with N pending, a disable after N's swapping set is
// written and before N's first update, a new enable that primes N as a new
// scene for one CPI, a second disable, and a pulsed scene. With to_internal
// O takes triggers and N the internal source, and the disable follows the
// write of the set by 16 clocks; otherwise O is internal, N takes triggers,
// and the disable comes 200 clocks before N's first window opens. A trigger
// at the predicted reference of the first update not issued comes during
// each first drain and must be ignored.
void swap_drain_case(Env& env, bool to_internal) {
  const std::string what = to_internal ? "swap to the internal source" : "swap to the trigger source";
  const Scene o = swap_scene(to_internal ? 0xE21 : 0xE23, !to_internal, 0.0);
  const Scene n = swap_scene(to_internal ? 0xE22 : 0xE24, to_internal, kBuild == Build::W ? 137.5 : 37.5);
  const Scene p = pulsed_scene(to_internal ? 0xE2F : 0xE2E);
  bring_up(env, kTrigDefault);
  env.expect_eq(what + ": scene O", REASON_OK, uint64_t(load(env, o, 0)));
  const int64_t enabled = enable(env);
  const RunStart run_o = start_run(env, o, enabled, -20);
  if (run_o.arm < 0) {
    env.error(what + ": no update after the enable");
    return;
  }

  // N rung once O's first update has freed the bank
  run_to(env, run_o.refs[0] + int64_t(o.gate_delay) + o.coarse_delay + 300);
  env.expect_eq(what + ": scene N", REASON_OK, uint64_t(load(env, n, 1)));
  PulseEvent last_o;
  last_o.ref = run_o.refs[1];
  const int64_t swap_strobe = expected_strobe(last_o, o);
  if (int64_t(env.input.size()) + 50 > swap_strobe) {
    env.error(what + ": N pending only at clock " + std::to_string(env.input.size()));
  }

  // The first update not issued: N's first window, or O's next window
  const int64_t not_issued = run_o.refs[1] + (to_internal ? o.pri : n.pri);
  env.trigger.at_cycle(not_issued, 600.0, 6);

  // Disable after the swapping set is written
  const int64_t written = set_done_after(env, swap_strobe, swap_strobe + 3000);
  if (written < 0) {
    env.error(what + ": no set after the swap strobe");
    return;
  }
  run_to(env, to_internal ? written + 16 : run_o.refs[1] + int64_t(n.pri) - n.early - 200);
  const int64_t stopped = disable(env);
  std::printf("%s: swap strobe at clock %lld, set written at %lld, disable at %lld, next update due at %lld\n",
              what.c_str(), (long long)swap_strobe, (long long)written, (long long)stopped, (long long)not_issued);
  if (!wait_idle(env, int64_t(o.pri) + o.coarse_delay + kDrainClocks + 2000)) {
    env.error(what + ": block not idle after the disable");
  }
  env.run(kRecordIdleClocks + 100);
  env.expect_eq(what + ": SCENE_ACTIVE after the drain", n.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // N primed as a new scene, one CPI, and a disable in its second update
  const int64_t restarted = enable(env);
  const RunStart run_n = start_run(env, n, restarted, 7);
  if (run_n.arm < 0) {
    env.error(what + ": no update after the new enable");
    return;
  }
  run_to(env, run_n.refs[1] + n.pri / 3);
  const int64_t stopped_again = disable(env);
  if (!wait_idle(env, int64_t(n.pri) + n.coarse_delay + kDrainClocks + 2000)) {
    env.error(what + ": block not idle after the second disable");
  }
  env.run(kRecordIdleClocks + 100);
  const int64_t pulsed_from = int64_t(env.input.size());

  // Model of both CW runs
  TriggerResult before = decide_trigger_scenes(levels_between(env, 0, stopped),
                                               {trigger_scene(o, run_o.arm, 1), trigger_scene(n, run_o.arm, 1)});
  env.expect_eq(what + ": updates before the disable", 2, before.pulses.size());
  TriggerScene again = trigger_scene(n, run_n.arm, 1);
  again.config.first_pulse = 2;
  again.config.first_cpi = 1;
  TriggerResult after = decide_trigger_scenes(levels_between(env, restarted, stopped_again), {again});
  env.expect_eq(what + ": updates after the new enable", 2, after.pulses.size());
  if (before.pulses.size() != 2 || after.pulses.size() != 2) return;
  for (int k = 0; k < 2; ++k) {
    if (before.pulses[size_t(k)].ref != run_o.refs[k] || after.pulses[size_t(k)].ref != run_n.refs[k]) {
      env.error(what + ": stimulus: the model places update " + std::to_string(k) + " elsewhere");
    }
  }
  if (!after.pulses.front().cpi_first || after.pulses.front().pulse != 2 || after.pulses.front().cpi != 1) {
    env.error(what + ": stimulus: the model does not start N at pulse 2 of CPI 1");
  }
  TriggerResult all = joined(before, after);
  const std::vector<const Scene*> scene_of = {&o, &o, &n, &n};
  check_strobes(env, all, scene_of, what);

  // Every output clock of both runs, with the gates closed by the disables
  const auto updates = cw_updates(all.pulses, scene_of);
  const std::vector<const Scene*> scene_before(scene_of.begin(), scene_of.begin() + 2);
  const SamplePathResult first_run = run_sample_path(
      env.input, cw_plays(cw_updates(before.pulses, scene_before), kBuild, Mode::BitTrue, stopped), cw_config());
  compare_output(env, first_run, 0, restarted, what + ", first run");
  const int64_t close_first = cw_gate_close(before.pulses.back(), o, stopped);
  const int64_t close_again = cw_gate_close(after.pulses.back(), n, stopped_again);
  const SamplePathResult second_run =
      run_sample_path(env.input, closed_plays(updates, {{1, close_first}, {3, close_again}}), cw_config());
  compare_output(env, second_run, restarted, pulsed_from, what + ", after the new enable");
  std::printf("%s: gate closed at %lld, enabled again at %lld, N from %lld, gate closed at %lld\n", what.c_str(),
              (long long)close_first, (long long)restarted, (long long)run_n.refs[0], (long long)close_again);

  // Pulsed scene, then records, counters and log of the whole run
  TriggerResult pulsed = pulsed_after_drain(env, what, 4, 2, p);
  all = joined(all, pulsed);
  check_records(env, {{0, &o, 2, 0}, {1, &n, 2, 0}, {2, &p, 2, 0}}, what);
  env.expect_eq(what + ": PULSES counter", all.pulses.size(), counter(env, kCounterPulses));
  env.expect_eq(what + ": TRIGGERS counter", uint64_t(all.triggers), counter(env, kCounterTriggers));
  env.expect_eq(what + ": EARLY counter", 0, counter(env, kCounterEarly));
  env.expect_eq(what + ": MISSING counter", 0, counter(env, kCounterMissing));
  env.expect_eq(what + ": LOCK_LOST counter", 0, counter(env, kCounterLockLost));
  env.expect_eq(what + ": SET_LATE counter", 0, counter(env, kCounterSetLate));
  env.expect_eq(what + ": SET_STALE counter", 0, counter(env, kCounterSetStale));
  env.expect_eq(what + ": CPIS counter", 3, counter(env, kCounterCpis));
  check_log(env, what, fault_entries(all));
}

void test_swap_drain(Env& env) {
  if (!env.need_probes()) return;
  swap_drain_case(env, false);
  swap_drain_case(env, true);
}

Register r1("cw_sat_end", test_sat_end);
Register r2("cw_swap_drain", test_swap_drain);

}  // namespace
}  // namespace tb
