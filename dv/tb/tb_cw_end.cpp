// =============================================================================
// tb_cw_end.cpp : ends of continuous-wave runs and drains after swaps
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "prt_cw.h"
#include "prt_rotator.h"
#include "prt_scene_bt.h"
#include "tb_cw_common.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescBase = 0x0300000;

// First trigger after an enable, well past the priming set; a pulsed scene
// also waits for the window to clear
constexpr int64_t kArmClocks = 4000;
constexpr int64_t kPulsedArmClocks = 5000;

constexpr uint32_t kPri = 3840;
constexpr uint32_t kGateDelay = 32;

// =============================================================================
// Scenes
// =============================================================================

int spc() { return samples_per_clock(kBuild); }

Scene cw_base(uint32_t id, bool internal) {
  Scene s = cw_scene(id, internal, 1);
  s.doppler_enable = true;
  return s;
}

// =============================================================================
// Harness steps
// =============================================================================

int load(Env& env, const Scene& s, int slot) { return env.load_scene(s, desc_address(kDescBase, slot)); }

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

// =============================================================================
// Model runs
// =============================================================================

void compare_output(Env& env, const SamplePathResult& bit, int64_t from, int64_t to, const std::string& what) {
  if (env.compare(bit, from, to, what + ", bit-true")) describe_mismatches(env, bit, from, to, what);
  expect_markers(env, bit, from, to, what + ": markers");
}

// Planned records with no set fault, and no other record
void check_records(Env& env, const std::vector<RecordPlan>& plan, const std::string& what) {
  check_record_plan(env, plan, what);
  for (const RecordPlan& p : plan) {
    const Record* found = find_record(env, p.cpi);
    if (!found) continue;
    env.expect_eq(what + ": record of CPI " + std::to_string(p.cpi) + " set_faults", 0,
                  record_field(*found, kRecordSetFaultsLsb, 8));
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

// The slot holds two receding scatterers that stay in phase, a whole
// number of half wavelengths apart, with fractions about kFractionGap apart.
// The leading one reaches kEndFraction at the end of the last update's
// played samples, so neither crosses inside them and the set is not keyed
// one sample on. Their summed W1 then exceeds full scale only once the
// leading fraction has passed about 0.95, late in the update and in every
// segment played after it, and it clamps there at the phases near an axis.
// In the sets computed after the last update the leading scatterer is keyed
// one sample on and the trailing one is not, so they fall into two slots of
// half the level and never clamp in the grouper.
constexpr double kEndFraction = 0.99;
constexpr double kFractionGap = 0.15;
constexpr double kMemberLevel = 0.57;

// Tap delays in samples: one whose echo plays 100 groups past the close of
// the gate, and one below 2S, whose echo ends with the gate
constexpr int kLongDelay = PRT_BUILD ? 100 : 400;
constexpr int kShortDelay = 1;

// The update before a swap outlasts its PRI by more than the 2,060 clocks
// that the rotator waits for the next load
constexpr uint32_t kLongerPri = 3000;
constexpr uint32_t kLargerGateDelay = 3000;

constexpr int kSaturatingUpdates = 2;

// The set of update last_update (counted from the scene's first) has its
// leading fraction at kEndFraction at the end of its played samples, with
// the tap at delay. The carrier is raised by step sixteenths of a turn of
// two-way phase at the target's range, which moves the phase of the late
// segments and leaves the delay.
Scene saturating_at(uint32_t id, int delay, int last_update, int step) {
  Scene s = cw_base(id, false);
  s.platform_vy = velocity_word(kPlatformMps);
  const double rate = 2.0 * (kTargetMps - kPlatformMps) / kLightSpeed;
  const double end = double(spc()) * double(last_update + 1) * s.pri;
  const double leading = double(delay) + kEndFraction - rate * end;
  const double range = range_for(s, leading);
  const double carrier = kCarrierHz + double(step) * kLightSpeed / (32.0 * range);
  s.k_phase = k_phase_of(carrier);

  // Trailing scatterer whole half wavelengths nearer
  const double sample_metres = range_for(s, leading + 1.0) - range;
  const double half_wave = 0.5 * kLightSpeed / carrier;
  const double gap = std::round(kFractionGap * sample_metres / half_wave) * half_wave / sample_metres;
  add_target(s, leading, kMemberLevel, kTargetMps);
  add_target(s, leading - gap, kMemberLevel, kTargetMps);
  return s;
}

// Planned run of a saturating scene, every update on time
struct SaturationPlan {
  int rotated = 0;
  int grouper = 0;
  int slots = 0;
  int members = 0;
  int crossing = kCrossNone;
};

// Rotated saturations of the planned run's last update in the segments that
// overlap groups [from, to) of the update, and the grouper saturations of
// every set of the run and of the flushed sets computed after it
SaturationPlan planned_saturations(const Scene& s, int last_update, int64_t from, int64_t to, int flushed) {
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
  SaturationPlan plan;
  const PulsePlay play = cw_plays(updates, kBuild, Mode::BitTrue).back();
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = play.set.slot[size_t(tap)];
    if (!slot.valid) continue;
    ++plan.slots;
    plan.members += slot.members;
    plan.crossing = slot.crossing;
    if (!slot.moving()) continue;
    for (int64_t a = -(tap % kSegmentClocks); a < to; a += kSegmentClocks) {
      if (a + kSegmentClocks > from) plan.rotated += cw_rotate(play, tap, a, kBuild).saturations;
    }
  }

  // Grouper saturations, as check_saturations counts them
  SceneBitTrue model(kBuild);
  for (size_t k = 0; k < updates.size(); ++k) {
    plan.grouper += model.compute(s, update_command(updates, k)).counts.coef_saturations;
  }
  for (int n = 0; n < flushed; ++n) {
    PulseCommand command;
    command.pulse = uint32_t(last_update + 1);
    command.cpi_first = true;
    plan.grouper += model.compute(s, command).counts.coef_saturations;
  }
  return plan;
}

// The saturating scene whose last update has the most rotated saturations
// in groups [from, to), where the two counts part, among those whose sets
// never saturate in the grouper
Scene saturating_scene(Env& env, uint32_t id, int delay, int last_update, int64_t from, int64_t to, int flushed) {
  int best = 0;
  SaturationPlan best_plan;
  best_plan.rotated = -1;
  for (int step = 0; step < 16; ++step) {
    const SaturationPlan plan =
        planned_saturations(saturating_at(id, delay, last_update, step), last_update, from, to, flushed);
    if (plan.grouper == 0 && plan.rotated > best_plan.rotated) {
      best = step;
      best_plan = plan;
    }
  }
  std::printf("scene %X: carrier step %d, %d rotated saturations planned in groups %lld to %lld of the last update, "
              "%d slots of %d members, crossing %d\n",
              id, best, best_plan.rotated, (long long)from, (long long)(to - 1), best_plan.slots, best_plan.members,
              best_plan.crossing);
  if (best_plan.rotated <= 0) {
    char name[16];
    std::snprintf(name, sizeof name, "%X", id);
    env.error(std::string("scene ") + name + ": stimulus: no rotated saturation planned where the counts part");
  }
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
  const SaturationCounts counts = saturation_counts(model, updates, bit);
  std::vector<int> every_set = counts.set;
  for (size_t k = 0; k < updates.size(); ++k) {
    const CwUpdatePlan& u = updates[k];
    const int64_t played = k + 1 < bit.marker_clocks.size() ? bit.marker_clocks[k + 1] - bit.marker_clocks[k]
                                                            : int64_t(plays[k].gate_width);
    std::printf("%s: update %u of scene %X (CPI %u), %lld clocks played, %d set saturations, model %d rotated "
                "saturations, %d within one PRI of the update's transmit samples\n",
                what.c_str(), u.event.pulse, unsigned(u.scene->scene_id), u.event.cpi, (long long)played,
                counts.set[k], counts.rotated[k], gate_bound_saturations(plays[k]));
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
  for (const auto& item : counts.set_by_cpi) {
    const uint32_t cpi = item.first;
    const Record* found = find_record(env, cpi);
    if (!found) {
      env.error(what + ": no record of CPI " + std::to_string(cpi));
      continue;
    }
    const uint32_t expected = record_coef_saturations(item.second, counts.rotated_by_cpi.at(cpi));
    const uint64_t seen = record_field(*found, kRecordCoefSatLsb, 16);
    std::printf("%s: CPI %u coef_saturations %llu, model %u\n", what.c_str(), cpi, (unsigned long long)seen,
                expected);
    env.expect_eq(what + ": coef_saturations of CPI " + std::to_string(cpi), expected, seen);
  }

  // COEF_SAT counter over the whole part
  const uint32_t events = coef_sat_events(every_set, counts.rotated);
  const uint32_t seen = counter(env, PRT_CNT_COEF_SAT);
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
  const int flushed = lock_loss ? 2 : 1;
  const Scene s = saturating_scene(env, lock_loss ? 0xE12 : 0xE11, delay, kSaturatingUpdates - 1, from, to, flushed);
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
    env.run(s.coarse_delay + kDrainClocks + 200);
    stopped = disable(env);
  } else {
    run_to(env, first + int64_t(kSaturatingUpdates - 1) * s.pri + s.pri / 3);
    stopped = disable(env);
  }
  if (!wait_idle(env, limit)) env.error(what + ": block not idle after the drain");
  env.run(100);
  const int64_t end = int64_t(env.input.size());

  // Model of the run
  const int missing = lock_loss ? 1 : kMissingDefault;
  TriggerResult triggers =
      decide_triggers(levels_between(env, 0, stopped), scene_trigger_config(s, first, kGlitchDefault, missing));
  env.expect_eq(what + ": updates", uint64_t(kSaturatingUpdates), triggers.pulses.size());
  env.expect_eq(what + ": lock lost in the model", lock_loss ? 1 : 0, uint64_t(triggers.lock_lost));
  if (triggers.pulses.empty()) return;
  const int64_t drain = lock_loss ? cw_lock_loss_drain(triggers) : stopped;
  const auto updates = one_scene(triggers.pulses, s);
  const std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue, drain);
  const SamplePathResult bit = run_sample_path(env.input, plays, cw_config());
  std::printf("%s: drain from clock %lld, gate closed at %lld, idle at %lld\n", what.c_str(), (long long)drain,
              (long long)cw_gate_close(triggers.pulses.back(), s, drain), (long long)end);

  // Output, records, counter and log
  compare_output(env, bit, 0, end, what);
  check_saturations(env, what, updates, plays, bit, flushed);
  check_log(env, what, fault_entries(triggers));
}

// Two saturating updates of A and a swap to B at the CPI boundary, with B's
// first update a PRI of 6,840 clocks after A's last, or with B's gate delay
// 3,000 clocks above A's, then a disable in B's first update
void saturation_at_swap(Env& env, bool longer_pri) {
  const std::string what = longer_pri ? "swap to a longer PRI" : "swap to a larger gate delay";
  const int delay = longer_pri ? kLongDelay : kShortDelay;
  const int64_t bound = int64_t(kPri) + delay / spc() - 2;
  const Scene a =
      saturating_scene(env, longer_pri ? 0xE13 : 0xE15, delay, kSaturatingUpdates - 1, bound, bound + 400, 1);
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
  env.run(100);
  const int64_t end = int64_t(env.input.size());
  env.expect_eq(what + ": SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // Model of the run, each scene with its own fields
  const TriggerScene scene_a = trigger_scene(a, first, kSaturatingUpdates);
  const TriggerScene scene_b = trigger_scene(b, first);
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

// A trigger-sourced scene whose first window opens this much later than in
// the source swap tests, so that the old scene's last update outlasts its
// own PRI by some 1,000 clocks before the disable and the window follows
// some 1,000 clocks after it
constexpr uint32_t kLaterWindow = 2400;
constexpr int64_t kPastPri = 1000;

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
    r.arm = strobe_after(env, enabled, enabled + 20000, 16);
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

  TriggerConfig config = scene_trigger_config(p, first);
  config.first_pulse = first_pulse;
  config.first_cpi = first_cpi;
  return check_pulsed(env, p, from, config, count, what + ": pulsed scene after the drain");
}

enum class SwapDrain { ToTrigger, ToInternal, PastPri };

// Scene O for one CPI with N pending, a disable after N's swapping set is
// written and before N's first update, a new enable that primes N as a new
// scene for one CPI, a second disable, and a pulsed scene. With ToInternal
// O takes triggers and N the internal source, and the disable follows the
// write of the set by 16 clocks. Otherwise O is internal and N takes
// triggers: with ToTrigger the disable comes 200 clocks before N's first
// window opens, and with PastPri N's first window comes kLaterWindow clocks
// later and the disable kPastPri clocks after O's last PRI has passed, so
// that the gate closes from the clock of the drain. A trigger at the
// predicted reference of the first update not issued comes during each
// first drain and must be ignored.
void swap_drain_case(Env& env, SwapDrain kind) {
  const bool to_internal = kind == SwapDrain::ToInternal;
  const std::string what = to_internal                  ? "swap to the internal source"
                           : kind == SwapDrain::ToTrigger ? "swap to the trigger source"
                                                          : "swap to a later trigger window";
  const uint32_t id = kind == SwapDrain::ToInternal ? 0xE21 : kind == SwapDrain::ToTrigger ? 0xE23 : 0xE25;
  const Scene o = swap_scene(id, !to_internal, 0.0);
  Scene n = swap_scene(id + 1, to_internal, kBuild == Build::W ? 137.5 : 37.5);
  if (kind == SwapDrain::PastPri) n.pri += kLaterWindow;
  const Scene p = pulsed_scene(to_internal ? 0xE2F : kind == SwapDrain::ToTrigger ? 0xE2E : 0xE2D);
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
  if (kind == SwapDrain::PastPri && written > run_o.refs[1] + int64_t(o.pri)) {
    env.error(what + ": stimulus: swapping set written after O's PRI");
  }
  run_to(env, to_internal                     ? written + 16
              : kind == SwapDrain::ToTrigger ? run_o.refs[1] + int64_t(n.pri) - n.early - 200
                                             : run_o.refs[1] + int64_t(o.pri) + kPastPri);
  // The drain begins in the first clock of the write's bvalid
  const int64_t drain = write_held(env, PRT_REG_CTRL, kManual);
  const int64_t stopped = int64_t(env.input.size());
  std::printf("%s: swap strobe at clock %lld, set written at %lld, drain from %lld, next update due at %lld\n",
              what.c_str(), (long long)swap_strobe, (long long)written, (long long)drain, (long long)not_issued);
  if (!wait_idle(env, int64_t(o.pri) + o.coarse_delay + kDrainClocks + 2000)) {
    env.error(what + ": block not idle after the disable");
  }
  env.run(100);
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
  env.run(100);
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
      env.input, cw_plays(cw_updates(before.pulses, scene_before), kBuild, Mode::BitTrue, drain), cw_config());
  compare_output(env, first_run, 0, restarted, what + ", first run");
  const int64_t close_first = cw_gate_close(before.pulses.back(), o, drain);
  if (kind == SwapDrain::PastPri) {
    // A drain one clock either side must change the output
    if (close_first != drain + int64_t(o.gate_delay)) {
      env.error(what + ": stimulus: the gate does not close from the clock of the drain");
    }
    for (int64_t moved : {drain - 1, drain + 1}) {
      const SamplePathResult other = run_sample_path(
          env.input, cw_plays(cw_updates(before.pulses, scene_before), kBuild, Mode::BitTrue, moved), cw_config());
      bool differs = false;
      for (int64_t m = 0; m < std::min<int64_t>(restarted, int64_t(other.out.size())); ++m) {
        for (int l = 0; l < kLanes; ++l) {
          differs = differs || other.out[size_t(m)].lane[size_t(l)] != first_run.out[size_t(m)].lane[size_t(l)];
        }
      }
      if (!differs) {
        env.error(what + ": stimulus: a drain at clock " + std::to_string(moved) + " gives the same output");
      }
    }
  }
  const int64_t close_again = cw_gate_close(after.pulses.back(), n, stopped_again);
  const SamplePathResult second_run =
      run_sample_path(env.input, closed_plays(updates, {{1, close_first}, {3, close_again}}), cw_config());
  compare_output(env, second_run, restarted, pulsed_from, what + ", after the new enable");
  std::printf("%s: gate closed at %lld, enabled again at %lld, N from %lld, gate closed at %lld\n", what.c_str(),
              (long long)close_first, (long long)restarted, (long long)run_n.refs[0], (long long)close_again);

  // Pulsed scene, then records, counters and log of the whole run
  TriggerResult pulsed = pulsed_after_drain(env, what, 4, 2, p);
  all = joined(all, pulsed);
  check_records(env, {{0, &o, 2, 0, 0}, {1, &n, 2, 0, 0}, {2, &p, 2, 0, 0}}, what);
  env.expect_eq(what + ": PULSES counter", all.pulses.size(), counter(env, PRT_CNT_PULSES));
  env.expect_eq(what + ": TRIGGERS counter", uint64_t(all.triggers), counter(env, PRT_CNT_TRIGGERS));
  env.expect_eq(what + ": EARLY counter", 0, counter(env, PRT_CNT_EARLY));
  env.expect_eq(what + ": MISSING counter", 0, counter(env, PRT_CNT_MISSING));
  env.expect_eq(what + ": LOCK_LOST counter", 0, counter(env, PRT_CNT_LOCK_LOST));
  env.expect_eq(what + ": SET_LATE counter", 0, counter(env, PRT_CNT_SET_LATE));
  env.expect_eq(what + ": SET_STALE counter", 0, counter(env, PRT_CNT_SET_STALE));
  env.expect_eq(what + ": CPIS counter", 3, counter(env, PRT_CNT_CPIS));
  check_log(env, what, fault_entries(all));
}

void test_swap_drain(Env& env) {
  if (!env.need_probes()) return;
  swap_drain_case(env, SwapDrain::ToTrigger);
  swap_drain_case(env, SwapDrain::ToInternal);
}

void test_swap_drain_late(Env& env) {
  if (!env.need_probes()) return;
  swap_drain_case(env, SwapDrain::PastPri);
}

Register r1("cw_sat_end", test_sat_end);
Register r2("cw_swap_drain", test_swap_drain);
Register r3("cw_swap_drain_late", test_swap_drain_late);

}  // namespace
}  // namespace tb
