// =============================================================================
// tb_hold_probe.cpp : still and moving sets across the tap bank copies
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <string>

#include "prt_rotator.h"
#include "prt_scene_bt.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescA = 0x0010000;
constexpr uint64_t kDescB = 0x0040000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr int kFirstTriggerDelay = 4500;
constexpr double kTriggerOffsetPs = 700.0;
const Gain kUnity{17, 0x8000};

constexpr int kTapsPerCopy = 8;
constexpr uint64_t kPhaseScaleMax = (uint64_t(1) << 40) - 1;
constexpr uint32_t kOneCopy = 1;

// Output clocks that a rotator taking a moving copy for still must change
constexpr int kVisibleClocks = 50;

// =============================================================================
// Scenes
// =============================================================================

int spc() { return samples_per_clock(kBuild); }
double sample_rate() { return kClockHz * spc(); }
int32_t velocity_lsb(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }
int64_t position_lsb(double m) { return std::llround(m * std::ldexp(1.0, 20)); }
uint64_t phase_scale(double carrier_hz) {
  return std::min(kPhaseScaleMax, uint64_t(std::llround(2.0 * carrier_hz / kLightSpeed * std::ldexp(1.0, 32))));
}

Scene hold_scene(uint32_t id, int shift, double carrier_hz) {
  Scene s;
  s.scene_id = id;
  s.pri = 3840;
  s.cpi_len = 4;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = 800;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  s.k_phase = phase_scale(carrier_hz);
  s.k_delay = uint64_t(std::llround(2.0 * sample_rate() / kLightSpeed * std::ldexp(1.0, 36)));
  s.doppler_enable = true;
  s.rate_bin_shift = uint32_t(shift);
  s.amp_scale = 16;
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

// Longest gate that WINDOW accepts at the scene's PRI
void widest_gate(Scene& s) { s.gate_width = s.pri - s.early - s.gate_delay - kWindowClocks - kGuardClocks; }

double range_for(const Scene& s, double programmed) {
  double total = programmed + double(spc()) * (kLatencyClocks + int(s.coarse_delay));
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

// A point target at a programmed delay in direction (ux, uy) from the
// platform, with an amplitude factor that puts its echo near fraction of full
// scale at the scene's amp_scale
int add_point(Scene& s, double programmed, double fraction, double ux, double uy, int32_t vx, int32_t vy) {
  double range = range_for(s, programmed);
  double norm = std::hypot(ux, uy);
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].x = s.platform_x + position_lsb(range * ux / norm);
  s.target[t].y = s.platform_y + position_lsb(range * uy / norm);
  s.target[t].vx = vx;
  s.target[t].vy = vy;
  s.target[t].scatterers = 1;
  double factor = fraction * 131072.0 * range * range / std::ldexp(1.0, 27) / double(s.amp_scale);
  s.target[t].rcs_amp = uint32_t(std::max(1.0, std::min(65535.0, std::round(65535.0 * factor))));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
  return t;
}

int add_radial(Scene& s, double programmed, double fraction, double mps) {
  return add_point(s, programmed, fraction, 0.0, 1.0, 0, velocity_lsb(mps));
}

// Targets at count distinct delays from first, step apart, each with its own
// delay fraction, on the line of sight. A speed of zero leaves them still,
// otherwise target k closes or recedes at a speed that grows with k.
void add_row(Scene& s, int count, double first, double step, double fraction, double speed_mps) {
  for (int k = 0; k < count; ++k) {
    double programmed = first + step * k + 0.13 + 0.71 * std::fmod(0.37 * k, 1.0);
    double mps = speed_mps * double(k + 1) / double(count) * (k % 2 ? -1.0 : 1.0);
    add_radial(s, programmed, fraction, mps);
  }
}

// Copies of one target, each of four scatterers at its position with eight
// direct paths, so that every contribution carries the same key and nearly
// the same word. A scene with clusters keeps its path ratio at 65,535.
void add_cluster(Scene& s, int copies, double programmed, double ux, double uy, int32_t vx, int32_t vy,
                 uint32_t rcs_amp) {
  s.path_ratio = 65535;
  for (int k = 0; k < copies; ++k) {
    int t = add_point(s, programmed, 0.01, ux, uy, vx, vy);
    s.target[t].rcs_amp = rcs_amp;
    s.target[t].scatterers = kMaxScatterers;
    for (int j = 0; j < kMaxScatterers; ++j) {
      s.scat[t * kMaxScatterers + j].rcs_amp = 0xFFFF;
      s.scat[t * kMaxScatterers + j].paths = kMaxPaths;
    }
  }
}

// Sets of the first pulses of a scene from its first pulse
std::vector<BtSet> scene_sets(const Scene& s, int pulses) {
  SceneBitTrue model(kBuild);
  std::vector<BtSet> sets;
  for (int k = 0; k < pulses; ++k) {
    PulseCommand command;
    command.pulse = uint32_t(k);
    command.cpi_first = k % int(s.cpi_len) == 0;
    command.scene_first = k == 0;
    sets.push_back(model.compute(s, command));
  }
  return sets;
}

// =============================================================================
// Set inspection
// =============================================================================

bool slot_moving(const Slot& slot) { return slot.valid && slot.moving(); }

// Bit c set when a valid slot of window copy c moves
uint32_t moving_copies(const CoefSet& set) {
  uint32_t mask = 0;
  for (int t = 0; t < kTaps; ++t) {
    if (slot_moving(set.slot[size_t(t)])) mask |= 1u << (t / kTapsPerCopy);
  }
  return mask;
}

int valid_slots(const CoefSet& set) {
  int count = 0;
  for (const Slot& slot : set.slot) count += slot.valid;
  return count;
}

int moving_slots(const CoefSet& set) {
  int count = 0;
  for (const Slot& slot : set.slot) count += slot_moving(slot);
  return count;
}

// Nonzero moment components of one slot, by name
struct MotionParts {
  bool beta_ref = false;
  int c = 0;
  int b0 = 0;
  int b1 = 0;
  uint32_t channels = 0;
};

MotionParts motion_parts(const Slot& slot) {
  MotionParts parts;
  parts.beta_ref = slot.beta_ref != 0;
  for (int ch = 0; ch < kMaxChannels; ++ch) {
    const Moment* m[3] = {&slot.c[size_t(ch)], &slot.b0[size_t(ch)], &slot.b1[size_t(ch)]};
    int* count[3] = {&parts.c, &parts.b0, &parts.b1};
    for (int i = 0; i < 3; ++i) {
      int nonzero = (m[i]->re != 0) + (m[i]->im != 0);
      *count[i] += nonzero;
      if (nonzero) parts.channels |= 1u << ch;
    }
  }
  return parts;
}

void print_slot(const char* what, int t, const Slot& slot) {
  std::printf("%s: slot %d (copy %d, phase %d), delay %d, beta_ref %d, W0 (%d, %d)", what, t, t / kTapsPerCopy, t % 4,
              slot.delay, slot.beta_ref, slot.w0[0].re, slot.w0[0].im);
  for (int ch = 0; ch < channels(kBuild); ++ch) {
    std::printf(", ch%d C (%lld, %lld) B0 (%lld, %lld) B1 (%lld, %lld)", ch, (long long)slot.c[size_t(ch)].re,
                (long long)slot.c[size_t(ch)].im, (long long)slot.b0[size_t(ch)].re, (long long)slot.b0[size_t(ch)].im,
                (long long)slot.b1[size_t(ch)].re, (long long)slot.b1[size_t(ch)].im);
  }
  std::printf("\n");
}

// First valid moving slot, or -1
int first_moving(const CoefSet& set) {
  for (int t = 0; t < kTaps; ++t) {
    if (slot_moving(set.slot[size_t(t)])) return t;
  }
  return -1;
}

void clear_motion(Slot& slot) {
  slot.beta_ref = 0;
  slot.c = {};
  slot.b0 = {};
  slot.b1 = {};
}

// =============================================================================
// Runs
// =============================================================================

void bring_up(Env& env, const Gain& gain = kUnity) {
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_AGC_MANUAL, (uint32_t(gain.shift) << 16) | gain.fine);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
}

int64_t enable(Env& env, int64_t delay = kFirstTriggerDelay) {
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  return int64_t(env.input.size()) + delay;
}

TriggerConfig trigger_config(const Scene& s, int64_t arm) {
  TriggerConfig c;
  c.pri = int(s.pri);
  c.early = int(s.early);
  c.late = int(s.late);
  c.cpi_len = int(s.cpi_len);
  c.glitch_len = 4;
  c.missing_limit = 3;
  c.arm_clock = arm;
  return c;
}

void triggers(Env& env, int64_t first, int count, int spacing) {
  for (int k = 0; k < count; ++k) env.trigger.at_cycle(first + int64_t(k) * spacing, kTriggerOffsetPs, 6);
}

// Runs to just before the flywheel would add a pulse after the last trigger,
// disables, and lets the last window leave; returns the disable clock
int64_t finish(Env& env, const Scene& s, int64_t last_trigger) {
  env.run(last_trigger + int64_t(s.pri) - int64_t(s.early) - 40 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  const int64_t disabled = int64_t(env.input.size());
  env.run(std::max(disabled + 4000, last_trigger + int64_t(s.gate_delay + s.coarse_delay + s.gate_width) +
                                        kWindowClocks + 400) -
          int64_t(env.input.size()));
  return disabled;
}

// Trigger decisions of the levels up to clock end, numbered from a pulse and
// CPI, appended to a plan
void decide(Env& env, const Scene& s, int64_t arm, int64_t end, uint32_t first_pulse, uint32_t first_cpi,
            TriggerResult& all) {
  TriggerConfig config = trigger_config(s, arm);
  config.first_pulse = first_pulse;
  config.first_cpi = first_cpi;
  end = std::min<int64_t>(end, int64_t(env.trigger_levels.size()));
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + end);
  TriggerResult part = decide_triggers(levels, config);
  all.pulses.insert(all.pulses.end(), part.pulses.begin(), part.pulses.end());
  all.lock_lost += part.lock_lost;
}

// Decisions of a run whose triggers keep one spacing while the scene changes
// at CPI boundaries: scene i takes counts[i] triggers, each part is decided
// with its own scene's CPI length, and numbering goes on across the parts
void decide_parts(Env& env, const std::vector<const Scene*>& scenes, const std::vector<int>& counts, int64_t first,
                  int spacing, TriggerResult& all) {
  int64_t arm = first;
  int64_t next = first;
  for (size_t i = 0; i < scenes.size(); ++i) {
    next += int64_t(counts[i]) * spacing;
    const bool last = i + 1 == scenes.size();
    const int64_t end = last ? next - scenes[i]->early - 40 : next - spacing + 1000;
    uint32_t pulse = all.pulses.empty() ? 0 : all.pulses.back().pulse + 1;
    uint32_t cpi = all.pulses.empty() ? 0 : all.pulses.back().cpi + 1;
    decide(env, *scenes[i], arm, end, pulse, cpi, all);
    arm = end;
  }
}

// Scene of each pulse: scenes[i] plays from pulse firsts[i] on
struct SceneRun {
  std::vector<const Scene*> scenes;
  std::vector<uint32_t> firsts;
};

std::vector<PlanPulse> plan_of(const TriggerResult& r, const SceneRun& run, const Gain& gain) {
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    size_t i = 0;
    while (i + 1 < run.firsts.size() && e.pulse >= run.firsts[i + 1]) ++i;
    PlanPulse p;
    p.event = e;
    p.scene = run.scenes[i];
    p.scene_index = int64_t(e.pulse - run.firsts[i]);
    p.gain = gain;
    plan.push_back(p);
  }
  return plan;
}

// Plays of a plan with their bit-true sets, as the sample path model takes
// them
std::vector<PulsePlay> plays_of(const std::vector<PlanPulse>& plan) {
  std::vector<PulsePlay> plays;
  SceneBitTrue model(kBuild);
  for (const PlanPulse& p : plan) {
    PulsePlay play;
    play.pulse = p.event.pulse;
    play.cpi = p.event.cpi;
    play.cpi_first = p.event.cpi_first;
    play.gate_start = p.event.ref + p.scene->gate_delay;
    play.gate_width = int(p.scene->gate_width);
    play.coarse = int(p.scene->coarse_delay);
    play.gain = p.gain;
    play.scene_first = p.scene_index == 0;
    play.scene_gain = {int(p.scene->agc_init_shift), p.scene->agc_init_fine};
    play.scene = p.scene;
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    play.set = model.compute(*p.scene, command).set;
    plays.push_back(play);
  }
  return plays;
}

SamplePathResult play_model(Env& env, const std::vector<PulsePlay>& plays, const Gain& gain) {
  SamplePathConfig config;
  config.build = kBuild;
  config.mode = Mode::BitTrue;
  config.initial_gain = gain;
  return run_sample_path(env.input, plays, config);
}

int differing_clocks(const SamplePathResult& a, const SamplePathResult& b) {
  int count = 0;
  size_t n = std::min(a.out.size(), b.out.size());
  for (size_t i = 0; i < n; ++i) {
    bool same = a.out[i].pulse_marker == b.out[i].pulse_marker;
    for (int l = 0; l < kLanes; ++l) same = same && a.out[i].lane[size_t(l)] == b.out[i].lane[size_t(l)];
    count += !same;
  }
  return count;
}

// Every output clock against the bit-true model; returns the model run
SamplePathResult check_bit_true(Env& env, const std::vector<PlanPulse>& plan, const Gain& gain,
                                const std::string& what) {
  SamplePathResult bit = play_model(env, plays_of(plan), gain);
  env.compare(bit, 0, int64_t(env.output.size()), what + ", bit-true");
  return bit;
}

// The stimulus must make a rotator that wrongly held the copies in mask
// visible at the ports: the model with their slots' rates and moments zeroed
// must differ in at least kVisibleClocks output clocks
void expect_visible(Env& env, const std::vector<PlanPulse>& plan, const Gain& gain, const SamplePathResult& bit,
                    uint32_t mask, const std::string& what) {
  std::vector<PulsePlay> plays = plays_of(plan);
  for (PulsePlay& play : plays) {
    for (int t = 0; t < kTaps; ++t) {
      if ((mask >> (t / kTapsPerCopy)) & 1u) clear_motion(play.set.slot[size_t(t)]);
    }
  }
  int differ = differing_clocks(bit, play_model(env, plays, gain));
  std::printf("%s: holding copies 0x%x would change %d output clocks\n", what.c_str(), mask, differ);
  if (differ < kVisibleClocks) env.error("stimulus: " + what + " would not show a held copy at the ports");
}

// Gain that puts an echo of total coefficient magnitude w on the random input
// near a third of full scale
Gain gain_for(double w) {
  double tree = w * double(Converter(1).config.amplitude);
  int shift = int(std::floor(std::log2(tree * 3.0 / 32768.0)));
  return {std::max(0, std::min(40, shift)), 0x8000};
}

struct SingleRun {
  std::vector<PlanPulse> plan;
  SamplePathResult bit;
};

// Pulses of one scene at its PRI from reset, compared with the bit-true model
SingleRun run_single(Env& env, const Scene& s, int pulses, const Gain& gain, const std::string& what) {
  bring_up(env, gain);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t start = enable(env);
  triggers(env, start, pulses, int(s.pri));
  finish(env, s, start + int64_t(pulses - 1) * s.pri);
  TriggerResult all;
  decide(env, s, start, start + int64_t(pulses) * s.pri - s.early - 40, 0, 0, all);
  env.expect_eq("pulses", uint64_t(pulses), all.pulses.size());
  SingleRun run;
  run.plan = plan_of(all, SceneRun{{&s}, {0}}, gain);
  run.bit = check_bit_true(env, run.plan, gain, what);
  return run;
}

// =============================================================================
// Swap from one scene to another at the STEP limit
// =============================================================================

// The second scene's coarse delay and gate meet STEP and WINDOW with
// equality, so its first marker follows the last of the first scene by the
// shortest spacing that the scene rules allow
void step_timing(const Scene& a, Scene& b) {
  widest_gate(b);
  b.coarse_delay = a.gate_delay + a.arm_window + a.gate_width + kWindowClocks + kGuardClocks + a.coarse_delay -
                   uint32_t(b.pri_min()) - b.gate_delay;
}

// Pulses of a, then of b from the STEP limit on. A hold of the copies of
// each mask in held must show at the ports.
void step_swap(Env& env, const Scene& a, const Scene& b, int a_pulses, int b_pulses, const std::string& what,
               const std::vector<uint32_t>& held = {0xF}) {
  CheckContext running;
  running.scene_active = true;
  running.active = a;
  env.expect_eq("model, second scene at the STEP limit", REASON_OK, uint64_t(check(encode(b), running)));
  Scene late = b;
  late.coarse_delay = b.coarse_delay - 1;
  env.expect_eq("model, one clock short of STEP", REASON_STEP, uint64_t(check(encode(late), running)));

  bring_up(env);
  env.expect_eq("first scene", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env, 7000);
  env.expect_eq("second scene", REASON_OK, env.load_scene(b, kDescB));
  if (int64_t(env.input.size()) >= first) env.error("loads did not finish before the first trigger");
  triggers(env, first, a_pulses, int(a.pri));
  const int64_t b_first = first + int64_t(a_pulses - 1) * a.pri + b.pri_min();
  triggers(env, b_first, b_pulses, int(b.pri));
  finish(env, b, b_first + int64_t(b_pulses - 1) * b.pri);
  env.expect_eq("SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  TriggerResult all;
  decide(env, a, first, first + int64_t(a_pulses - 1) * a.pri + 1000, 0, 0, all);
  decide(env, b, first + int64_t(a_pulses - 1) * a.pri + 1000,
         b_first + int64_t(b_pulses) * b.pri - b.early - 40, uint32_t(a_pulses), uint32_t(a_pulses / a.cpi_len),
         all);
  if (all.pulses.size() != size_t(a_pulses + b_pulses) || all.pulses[size_t(a_pulses)].ref != b_first) {
    env.error("trigger plan does not give the pulses of both scenes on their triggers");
    return;
  }
  SceneRun run{{&a, &b}, {0, uint32_t(a_pulses)}};
  auto plan = plan_of(all, run, kUnity);
  SamplePathResult bit = check_bit_true(env, plan, kUnity, what);
  const int64_t spacing = bit.marker_clocks[size_t(a_pulses)] - bit.marker_clocks[size_t(a_pulses - 1)];
  std::printf("%s: markers %lld clocks apart across the swap\n", what.c_str(), (long long)spacing);
  env.expect_eq("marker spacing across the swap", a.gate_width + kWindowClocks + kGuardClocks, uint64_t(spacing));
  for (uint32_t mask : held) expect_visible(env, plan, kUnity, bit, mask, what);
}

// A scene whose 32 slots all move, across the four copies
Scene moving_full(uint32_t id, uint32_t coarse_delay = 0) {
  Scene s = hold_scene(id, 8, 10e9);
  s.cpi_len = 2;
  s.gate_width = 1600;
  s.coarse_delay = coarse_delay;
  add_row(s, kTaps, kBuild == Build::W ? 40.0 : 10.0, kBuild == Build::W ? 245.0 : 61.0, 0.03, 420.0);
  return s;
}

void expect_moving(Env& env, const Scene& s) {
  if (moving_copies(scene_sets(s, 1)[0].set) != 0xF) env.error("stimulus: the moving scene must move in every copy");
}

// A still scene with fewer slots at other delays, so that the taps of the
// last copies lose their slot, and the others take new values
Scene still_part(uint32_t id, int slots) {
  Scene s = hold_scene(id, 8, 10e9);
  s.cpi_len = 3;
  add_row(s, slots, kBuild == Build::W ? 170.0 : 42.0, kBuild == Build::W ? 301.0 : 75.0, 0.04, 0.0);
  return s;
}

void test_swap_to_still(Env& env) {
  Scene a = moving_full(0xA01, 3000);
  Scene b = hold_scene(0xB01, 8, 10e9);
  b.cpi_len = 3;
  step_timing(a, b);
  add_row(b, 19, kBuild == Build::W ? 170.0 : 42.0, kBuild == Build::W ? 301.0 : 75.0, 0.04, 0.0);

  std::vector<BtSet> sa = scene_sets(a, 2);
  std::vector<BtSet> sb = scene_sets(b, 3);
  std::printf("moving set: %d slots, %d moving, copies 0x%x; still set: %d slots, %d moving\n",
              valid_slots(sa[1].set), moving_slots(sa[1].set), moving_copies(sa[1].set), valid_slots(sb[0].set),
              moving_slots(sb[0].set));
  if (moving_copies(sa[1].set) != 0xF || valid_slots(sa[1].set) != kTaps) {
    env.error("stimulus: the first scene must move in all 32 slots");
  }
  for (const BtSet& set : sb) {
    if (moving_slots(set.set) != 0 || valid_slots(set.set) != 19) env.error("stimulus: the second set must be still");
  }
  step_swap(env, a, b, 2, 3, "moving set to a still set at the STEP limit");
}

void test_swap_to_moving(Env& env) {
  Scene a = still_part(0xA02, kTaps);
  a.cpi_len = 2;
  a.gate_width = 1600;
  a.coarse_delay = 3000;
  a.targets = 0;
  add_row(a, kTaps, kBuild == Build::W ? 40.0 : 10.0, kBuild == Build::W ? 245.0 : 61.0, 0.03, 0.0);
  Scene b = hold_scene(0xB02, 8, 10e9);
  b.cpi_len = 3;
  step_timing(a, b);
  add_row(b, 21, kBuild == Build::W ? 170.0 : 42.0, kBuild == Build::W ? 301.0 : 75.0, 0.04, 410.0);

  std::vector<BtSet> sa = scene_sets(a, 2);
  std::vector<BtSet> sb = scene_sets(b, 3);
  std::printf("still set: %d slots, %d moving; moving set: %d slots, %d moving, copies 0x%x\n",
              valid_slots(sa[0].set), moving_slots(sa[0].set), valid_slots(sb[0].set), moving_slots(sb[0].set),
              moving_copies(sb[0].set));
  if (moving_slots(sa[0].set) != 0 || valid_slots(sa[0].set) != kTaps) env.error("stimulus: the first set must be still");
  if (moving_copies(sb[0].set) != 0x7) env.error("stimulus: the second set must move in copies 0 to 2 only");
  step_swap(env, a, b, 2, 3, "still set to a moving set at the STEP limit");
}

// Copy 0 moves and copies 1 to 3 are still, then at the STEP limit copy 3
// moves and copies 0 to 2 are still, so two copies change state in opposite
// directions at one load
void test_copy_swap(Env& env) {
  const double first = kBuild == Build::W ? 40.0 : 10.0;
  const double step = kBuild == Build::W ? 245.0 : 61.0;
  Scene a = hold_scene(0xA11, 8, 10e9);
  a.cpi_len = 2;
  a.gate_width = 1600;
  a.coarse_delay = 3000;
  add_row(a, kTapsPerCopy, first, step, 0.03, 420.0);
  add_row(a, kTaps - kTapsPerCopy, first + kTapsPerCopy * step, step, 0.03, 0.0);
  Scene b = hold_scene(0xB11, 8, 10e9);
  b.cpi_len = 3;
  step_timing(a, b);
  add_row(b, kTaps - kTapsPerCopy, first + 0.5 * step, step, 0.03, 0.0);
  add_row(b, kTapsPerCopy, first + (kTaps - kTapsPerCopy + 0.5) * step, step, 0.03, -380.0);

  const uint32_t moving_a = moving_copies(scene_sets(a, 2)[1].set);
  const uint32_t moving_b = moving_copies(scene_sets(b, 1)[0].set);
  std::printf("moving copies 0x%x, then 0x%x\n", moving_a, moving_b);
  if (moving_a != 0x1 || moving_b != 0x8) env.error("stimulus: copy 0 must move first and copy 3 after the swap");
  step_swap(env, a, b, 2, 3, "moving copy 0 to moving copy 3 at the STEP limit", {0x1, 0x8});
}

// =============================================================================
// Back-to-back pulses at the shortest spacing
// =============================================================================

// Triggers at the start of every early window, 3,456 clocks apart, with
// gates at the WINDOW limit: moving sets back to back, then still ones
void test_shortest_pri(Env& env) {
  auto timed = [](uint32_t id) {
    Scene s = hold_scene(id, 8, 10e9);
    s.early = uint32_t(kEarlyMax);
    s.cpi_len = 3;
    widest_gate(s);
    return s;
  };
  Scene a = timed(0xA03);
  add_row(a, kTaps, kBuild == Build::W ? 40.0 : 10.0, kBuild == Build::W ? 245.0 : 61.0, 0.03, 420.0);
  Scene b = timed(0xB03);
  add_row(b, 27, kBuild == Build::W ? 170.0 : 42.0, kBuild == Build::W ? 290.0 : 72.0, 0.03, 0.0);
  const int per_scene = 3;
  const int spacing = a.pri_min();

  CheckContext running;
  running.scene_active = true;
  running.active = a;
  env.expect_eq("model, still scene after the moving one", REASON_OK, uint64_t(check(encode(b), running)));
  std::vector<BtSet> sb = scene_sets(b, per_scene);
  for (const BtSet& set : sb) {
    if (moving_slots(set.set) != 0) env.error("stimulus: the second scene must be still");
  }
  if (moving_copies(scene_sets(a, 1)[0].set) != 0xF) env.error("stimulus: the first scene must move in every copy");

  bring_up(env);
  env.expect_eq("moving scene", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env);
  triggers(env, first, 2 * per_scene, spacing);
  env.run(first + 200 - int64_t(env.input.size()));
  env.expect_eq("still scene", REASON_OK, env.load_scene(b, kDescB));
  if (int64_t(env.input.size()) >= first + 2 * spacing) env.error("still scene not pending before the last strobe");
  finish(env, b, first + int64_t(2 * per_scene - 1) * spacing);
  env.expect_eq("SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  TriggerResult all;
  decide(env, a, first, first + int64_t(2 * per_scene) * spacing - 40, 0, 0, all);
  env.expect_eq("pulses", uint64_t(2 * per_scene), all.pulses.size());
  for (size_t k = 1; k < all.pulses.size(); ++k) {
    env.expect_eq("reference spacing", uint64_t(spacing), uint64_t(all.pulses[k].ref - all.pulses[k - 1].ref));
  }
  SceneRun run{{&a, &b}, {0, uint32_t(per_scene)}};
  auto plan = plan_of(all, run, kUnity);
  SamplePathResult bit = check_bit_true(env, plan, kUnity, "moving and still sets at the shortest spacing");
  expect_visible(env, plan, kUnity, bit, 0xF, "moving and still sets at the shortest spacing");
}

// =============================================================================
// Flushes between moving and still sets
// =============================================================================

// Moving, still and moving scenes, each activated at once while the block is
// disabled and idle, so that every change of set follows a flush
void test_disable_swaps(Env& env) {
  Scene a = moving_full(0xA04);
  expect_moving(env, a);
  Scene b = still_part(0xB04, 23);
  Scene c = hold_scene(0xC04, 12, 10e9);
  c.cpi_len = 2;
  add_row(c, 30, kBuild == Build::W ? 90.0 : 22.0, kBuild == Build::W ? 260.0 : 65.0, 0.03, -300.0);
  const int per_run = 2;
  if (moving_slots(scene_sets(b, per_run)[1].set) != 0) env.error("stimulus: the middle scene must be still");

  bring_up(env);
  const Scene* order[3] = {&a, &b, &c};
  TriggerResult all;
  SceneRun run;
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  for (int i = 0; i < 3; ++i) {
    const Scene& s = *order[i];
    env.expect_eq("scene " + std::to_string(i), REASON_OK, env.load_scene(s, i % 2 ? kDescB : kDescA));
    env.expect_eq("scene active at once", s.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
    int64_t first = enable(env);
    triggers(env, first, per_run, int(s.pri));
    int64_t disabled = finish(env, s, first + int64_t(per_run - 1) * s.pri);
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 40000)) {
      env.error("block not idle after the disable");
    }
    size_t before = all.pulses.size();
    decide(env, s, first, disabled, next_pulse, next_cpi, all);
    env.expect_eq("pulses of scene " + std::to_string(i), uint64_t(per_run), all.pulses.size() - before);
    run.scenes.push_back(&s);
    run.firsts.push_back(next_pulse);
    if (all.pulses.empty()) return;
    next_pulse = all.pulses.back().pulse + 1;
    next_cpi = all.pulses.back().cpi + 1;
  }
  auto plan = plan_of(all, run, kUnity);
  SamplePathResult bit = check_bit_true(env, plan, kUnity, "moving, still and moving sets across disables");
  expect_visible(env, plan, kUnity, bit, 0xF, "moving, still and moving sets across disables");
}

// Triggers stop after two pulses of a moving scene, the flywheel issues two
// more, and the third missing trigger loses lock. A still scene loaded
// meanwhile becomes active at the strobe of the last pulse, whose set is
// flushed by the drain and computed again after the re-arm.
void test_lock_loss_to_still(Env& env) {
  Scene a = moving_full(0xA05);
  expect_moving(env, a);
  a.cpi_len = 4;
  Scene b = still_part(0xB05, 26);
  const int b_pulses = 3;
  const int64_t resume_after = 9000;
  if (moving_slots(scene_sets(b, b_pulses)[0].set) != 0) env.error("stimulus: the second scene must be still");

  bring_up(env);
  env.expect_eq("moving scene", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env, 9000);
  triggers(env, first, 2, int(a.pri));
  env.run(first + 200 - int64_t(env.input.size()));
  env.expect_eq("still scene", REASON_OK, env.load_scene(b, kDescB));
  const int64_t resume = first + 4 * int64_t(a.pri) + resume_after;
  triggers(env, resume, b_pulses, int(b.pri));
  finish(env, b, resume + int64_t(b_pulses - 1) * b.pri);
  env.expect_eq("SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  TriggerConfig config = trigger_config(a, first);
  config.rearm_clocks = resume_after - 2 * int64_t(a.pri);
  const int64_t end = resume + int64_t(b_pulses) * b.pri - b.early - 40;
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + end);
  TriggerResult all = decide_triggers(levels, config);
  env.expect_eq("lock lost", 1, uint64_t(all.lock_lost));
  env.expect_eq("pulses", uint64_t(4 + b_pulses), all.pulses.size());
  SceneRun run{{&a, &b}, {0, 4}};
  auto plan = plan_of(all, run, kUnity);
  SamplePathResult bit = check_bit_true(env, plan, kUnity, "still set after a loss of lock");
  expect_visible(env, plan, kUnity, bit, 0xF, "still set after a loss of lock");
}

// =============================================================================
// Feature turned off, and an empty set
// =============================================================================

// The same moving targets with the feature off give a still set whose
// coefficients change from pulse to pulse, so each set must be written anew
void test_feature_off(Env& env) {
  Scene a = hold_scene(0xA06, 10, 10e9);
  a.cpi_len = 2;
  add_row(a, 28, kBuild == Build::W ? 60.0 : 15.0, kBuild == Build::W ? 270.0 : 68.0, 0.03, 425.0);
  Scene b = a;
  b.scene_id = 0xB06;
  b.cpi_len = 4;
  b.doppler_enable = false;
  b.rate_bin_shift = 0;
  const int a_pulses = 2;
  const int b_pulses = 4;

  std::vector<BtSet> sb = scene_sets(b, b_pulses);
  int changed = 0;
  for (int k = 0; k < b_pulses; ++k) {
    if (moving_slots(sb[size_t(k)].set) != 0) env.error("stimulus: a set with the feature off moves");
    if (k > 0) changed += sb[size_t(k)].set.slot[0].w0[0].re != sb[size_t(k - 1)].set.slot[0].w0[0].re;
  }
  if (changed != b_pulses - 1) env.error("stimulus: the coefficients with the feature off do not change per pulse");
  if (moving_copies(scene_sets(a, 1)[0].set) != 0xF) env.error("stimulus: the first scene must move in every copy");

  bring_up(env);
  env.expect_eq("scene with the feature on", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env);
  triggers(env, first, a_pulses + b_pulses, int(a.pri));
  env.run(first + 200 - int64_t(env.input.size()));
  env.expect_eq("scene with the feature off", REASON_OK, env.load_scene(b, kDescB));
  finish(env, b, first + int64_t(a_pulses + b_pulses - 1) * a.pri);
  env.expect_eq("SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  TriggerResult all;
  decide_parts(env, {&a, &b}, {a_pulses, b_pulses}, first, int(a.pri), all);
  env.expect_eq("pulses", uint64_t(a_pulses + b_pulses), all.pulses.size());
  SceneRun run{{&a, &b}, {0, uint32_t(a_pulses)}};
  auto plan = plan_of(all, run, kUnity);
  SamplePathResult bit = check_bit_true(env, plan, kUnity, "swap to the feature off");
  expect_visible(env, plan, kUnity, bit, 0xF, "swap to the feature off");
}

// A scene without targets gives a set with no valid slot after a moving set,
// and a moving scene follows it
void test_empty_set(Env& env) {
  Scene a = moving_full(0xA07);
  expect_moving(env, a);
  Scene b = hold_scene(0xB07, 8, 10e9);
  b.cpi_len = 4;
  Scene c = hold_scene(0xC07, 4, 10e9);
  c.cpi_len = 2;
  add_row(c, 32, kBuild == Build::W ? 75.0 : 19.0, kBuild == Build::W ? 248.0 : 62.0, 0.03, 380.0);
  const int pulses = 8;
  if (valid_slots(scene_sets(b, 1)[0].set) != 0) env.error("stimulus: the empty scene has a valid slot");

  bring_up(env);
  env.expect_eq("moving scene", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(a.pri));
  env.run(first + 200 - int64_t(env.input.size()));
  env.expect_eq("empty scene", REASON_OK, env.load_scene(b, kDescB));
  if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_BANK_FREE) != 0; }, 5 * int64_t(a.pri))) {
    env.error("bank of the moving scene not free");
  }
  const int64_t loaded = int64_t(env.input.size());
  env.expect_eq("second moving scene", REASON_OK, env.load_scene(c, kDescA));
  if (int64_t(env.input.size()) >= first + 5 * int64_t(a.pri)) env.error("third scene not pending before pulse 5");
  finish(env, c, first + int64_t(pulses - 1) * a.pri);
  env.expect_eq("SCENE_ACTIVE", c.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  std::printf("bank free at clock %lld, pulse 2 reference at %lld\n", (long long)loaded,
              (long long)(first + 2 * int64_t(a.pri)));

  TriggerResult all;
  decide_parts(env, {&a, &b, &c}, {2, 4, 2}, first, int(a.pri), all);
  env.expect_eq("pulses", uint64_t(pulses), all.pulses.size());
  SceneRun run{{&a, &b, &c}, {0, 2, 6}};
  auto plan = plan_of(all, run, kUnity);
  SamplePathResult bit = check_bit_true(env, plan, kUnity, "moving, empty and moving sets");
  expect_visible(env, plan, kUnity, bit, 0xF, "moving, empty and moving sets");
}

// =============================================================================
// One moving slot among still ones
// =============================================================================

// 31 still slots and one moving slot at tap 31 (last copy, update phase 3),
// then in a second run at tap 13 (copy 1, phase 1)
void test_one_tap(Env& env) {
  for (int moving : {31, 13}) {
    Scene s = hold_scene(0xD08 + uint32_t(moving), 6, 10e9);
    s.cpi_len = 3;
    s.gate_width = 1200;
    const double first = kBuild == Build::W ? 50.0 : 12.0;
    const double step = kBuild == Build::W ? 247.0 : 62.0;
    for (int k = 0; k < kTaps; ++k) {
      add_radial(s, first + step * k + 0.29, 0.03, k == moving ? -390.0 : 0.0);
    }
    BtSet set = scene_sets(s, 1)[0];
    std::printf("tap %d: moving slot %d, %d moving\n", moving, first_moving(set.set), moving_slots(set.set));
    if (first_moving(set.set) != moving || moving_slots(set.set) != 1) {
      env.error("stimulus: only slot " + std::to_string(moving) + " may move");
      continue;
    }
    const std::string what = "one moving slot at tap " + std::to_string(moving);
    SingleRun run = run_single(env, s, 3, kUnity, what);
    expect_visible(env, run.plan, kUnity, run.bit, kOneCopy << (moving / kTapsPerCopy), what);
  }
}

// =============================================================================
// Sets that move by a single term
// =============================================================================

// A scene with one moving slot, at slot, and the manual gain of its run
struct Probe {
  Scene scene;
  int slot = -1;
  Gain gain = kUnity;
};

using Judge = std::function<bool(const Slot&)>;

// Runs the scene, and checks that a hold of the moving slot's copy would show
void run_probe(Env& env, const Probe& probe, int pulses, const std::string& what) {
  SingleRun run = run_single(env, probe.scene, pulses, probe.gain, what);
  expect_visible(env, run.plan, probe.gain, run.bit, kOneCopy << (probe.slot / kTapsPerCopy), what);
}

// Every pulse's set must have exactly the one moving slot, passing judge
bool probe_sets_ok(const Probe& probe, int pulses, const Judge& judge, bool verbose) {
  for (const BtSet& set : scene_sets(probe.scene, pulses)) {
    int t = first_moving(set.set);
    if (verbose && t >= 0) print_slot("moving", t, set.set.slot[size_t(t)]);
    if (t != probe.slot || moving_slots(set.set) != 1 || set.counts.coef_saturations != 0) return false;
    if (!judge(set.set.slot[size_t(t)])) return false;
  }
  return true;
}

void add_still_row(Scene& s, int count) {
  add_row(s, count, kBuild == Build::W ? 30.0 : 8.0, kBuild == Build::W ? 120.0 : 30.0, 0.01, 0.0);
}

Gain probe_gain(const BtSet& set, int slot) {
  const Slot& x = set.set.slot[size_t(slot)];
  double w = std::hypot(x.w0[0].re, x.w0[0].im) + std::hypot(x.w1[0].re, x.w1[0].im);
  return gain_for(w);
}

// The delay moment C alone, in channel 3 of M (channels 0 to 2 exactly
// zero) or in the real part of W. The carrier scale is zero, so no phase
// rate or carrier phase arises; the channel phases of M put channel 3 on
// the real axis and the others at odd multiples of 45 degrees, where the
// cluster's rounded delay terms vanish.
void test_one_channel(Env& env) {
  const int slot = 20;
  const int pulses = 2;
  const double programmed = kBuild == Build::W ? 2700.4 : 700.4;
  const double ux = 0.5;
  const double uy = std::sqrt(0.75);
  Judge judge = [](const Slot& x) {
    MotionParts parts = motion_parts(x);
    bool only_c = !parts.beta_ref && parts.b0 == 0 && parts.b1 == 0 && parts.c > 0;
    if (kBuild == Build::M) return only_c && parts.channels == 8u;
    return only_c && x.c[0].im == 0 && x.c[0].re != 0;
  };
  Probe probe;
  bool found = false;
  for (uint32_t rcs = 40; rcs < 4000 && !found; rcs = rcs * 9 / 8 + 1) {
    for (int32_t speed = 100; speed < 3000 && !found; speed = speed * 9 / 8 + 1) {
      Scene s = hold_scene(0xD20, 12, 0.0);
      s.k_phase = 0;
      s.gate_width = kBuild == Build::W ? 2000 : 7000;
      s.pri = s.gate_width + s.gate_delay + s.early + kWindowClocks + kGuardClocks + 100;
      s.chan_phase = {8192, 24576, -24576, 0};
      add_still_row(s, slot);
      add_cluster(s, 44, programmed, ux, uy, int32_t(std::lround(speed * ux)), int32_t(std::lround(speed * uy)),
                  rcs);
      probe.scene = s;
      probe.slot = slot;
      found = probe_sets_ok(probe, pulses, judge, false);
    }
  }
  if (!found) {
    env.error("stimulus: no cluster gives the delay moment alone in one channel");
    return;
  }
  probe_sets_ok(probe, 1, judge, true);
  probe.gain = probe_gain(scene_sets(probe.scene, 1)[0], slot);
  run_probe(env, probe, pulses, "delay moment in one channel only");
}

// The phase moment B1 alone: a fraction just below 1 leaves the (1 - f)
// weights of the cluster below the rounding of B0, the rate lies inside the
// first bin at shift 16, and the delay rate is too small to give C
void test_phase_moment(Env& env) {
  const int slot = 12;
  const int pulses = 2;
  Judge judge = [](const Slot& x) {
    MotionParts parts = motion_parts(x);
    return !parts.beta_ref && parts.c == 0 && parts.b0 == 0 && parts.b1 > 0;
  };
  auto build = [&](double programmed, int32_t speed, uint32_t rcs) {
    Scene s = hold_scene(0xD21, kBinShiftMax, 38e9);
    s.k_phase = kPhaseScaleMax;
    s.gate_width = 2400;
    s.pri = s.gate_width + s.gate_delay + s.early + kWindowClocks + kGuardClocks + 100;
    add_still_row(s, slot);
    add_cluster(s, 1, programmed, 0.0, 1.0, 0, speed, rcs);
    return s;
  };

  // Fraction of at least 65,532 at the first pulse
  double programmed = kBuild == Build::W ? 1500.99985 : 400.99985;
  for (int step = 0; step < 200; ++step) {
    BtSet set = scene_sets(build(programmed, 0, 100), 1)[0];
    if (set.contributions.size() > size_t(slot) && set.contributions[size_t(slot)].word.delay_frac >= 65532) break;
    programmed += 2e-6;
  }

  // Largest amplitude, then largest rate, with C and B0 still zero
  Probe probe;
  probe.slot = slot;
  bool found = false;
  for (uint32_t rcs = 65535; rcs > 4 && !found; rcs = rcs * 4 / 5) {
    for (int32_t speed = 4000; speed > 1 && !found; speed = speed * 7 / 8) {
      probe.scene = build(programmed, speed, rcs);
      found = probe_sets_ok(probe, pulses, judge, false);
    }
  }
  if (!found) {
    env.error("stimulus: no cluster gives the phase moment B1 alone");
    return;
  }
  probe_sets_ok(probe, 1, judge, true);
  probe.gain = probe_gain(scene_sets(probe.scene, 1)[0], slot);
  run_probe(env, probe, pulses, "phase moment B1 only");
}

// The reference rate alone at shift 0, where the phase moments are zero by
// definition; the cluster's amplitude keeps its delay terms below rounding
void test_reference_rate(Env& env) {
  const int slot = 27;
  const int pulses = 2;
  Judge judge = [](const Slot& x) {
    MotionParts parts = motion_parts(x);
    return parts.beta_ref && parts.c == 0 && parts.b0 == 0 && parts.b1 == 0;
  };
  Probe probe;
  bool found = false;
  for (uint32_t rcs = 65535; rcs > 4 && !found; rcs = rcs * 4 / 5) {
    for (int32_t speed = 4000; speed > 1 && !found; speed = speed * 7 / 8) {
      Scene s = hold_scene(0xD22, 0, 38e9);
      s.k_phase = kPhaseScaleMax;
      s.gate_width = 2400;
      s.pri = s.gate_width + s.gate_delay + s.early + kWindowClocks + kGuardClocks + 100;
      add_still_row(s, slot);
      add_cluster(s, 2, kBuild == Build::W ? 4100.3 : 1050.3, 0.0, 1.0, 0, speed, rcs);
      probe.scene = s;
      probe.slot = slot;
      found = probe_sets_ok(probe, pulses, judge, false);
    }
  }
  if (!found) {
    env.error("stimulus: no cluster gives the reference rate alone");
    return;
  }
  probe_sets_ok(probe, 1, judge, true);
  probe.gain = probe_gain(scene_sets(probe.scene, 1)[0], slot);
  run_probe(env, probe, pulses, "reference rate only");
}

// Reference rates of +1 and -1 LSB at shift 0 in two copies, over a gate
// long enough for the turn to reach the output, every moment zero
void test_one_lsb(Env& env) {
  const int pulses = 2;
  const int slots[2] = {9, 26};
  Scene s = hold_scene(0xD23, 0, 38e9);
  s.k_phase = kPhaseScaleMax;
  s.gate_width = kBuild == Build::W ? 6000 : 22000;
  s.pri = s.gate_width + s.gate_delay + s.early + kWindowClocks + kGuardClocks + 100;
  add_still_row(s, slots[0]);
  // On the y axis a velocity word of 1 gives a range rate of 64 LSB, which
  // is one LSB of beta in W; M needs a quarter of it, from the look angle
  const double uy = kBuild == Build::W ? 1.0 : 0.25;
  const double ux = std::sqrt(1.0 - uy * uy);
  const int first_cluster = int(s.targets);
  add_cluster(s, 3, kBuild == Build::W ? 2200.2 : 560.2, ux, uy, 0, 1, 3000);
  add_row(s, slots[1] - slots[0] - 1, kBuild == Build::W ? 2400.0 : 600.0, kBuild == Build::W ? 100.0 : 25.0, 0.01,
          0.0);
  const int second_cluster = int(s.targets);
  add_cluster(s, 3, kBuild == Build::W ? 2300.7 : 585.7, ux, uy, 0, -1, 3000);

  // Amplitude as large as the coefficient format allows for three clusters
  bool found = false;
  for (uint32_t rcs = 65535; rcs > 4 && !found; rcs = rcs * 15 / 16) {
    for (int t = first_cluster; t < first_cluster + 3; ++t) s.target[t].rcs_amp = rcs;
    for (int t = second_cluster; t < second_cluster + 3; ++t) s.target[t].rcs_amp = rcs;
    bool ok = true;
    for (const BtSet& set : scene_sets(s, pulses)) {
      const Slot& plus = set.set.slot[size_t(slots[0])];
      const Slot& minus = set.set.slot[size_t(slots[1])];
      MotionParts p = motion_parts(plus);
      MotionParts m = motion_parts(minus);
      ok = ok && moving_slots(set.set) == 2 && plus.beta_ref == 1 && minus.beta_ref == -1 && p.c + p.b0 + p.b1 == 0 &&
           m.c + m.b0 + m.b1 == 0 && set.counts.coef_saturations == 0;
    }
    found = ok;
  }
  if (!found) {
    env.error("stimulus: no amplitude gives reference rates of one LSB alone");
    return;
  }
  BtSet set = scene_sets(s, 1)[0];
  for (int t : slots) print_slot("one LSB", t, set.set.slot[size_t(t)]);

  Gain gain = probe_gain(set, slots[0]);
  SingleRun run = run_single(env, s, pulses, gain, "reference rates of one LSB");
  for (int t : slots) {
    expect_visible(env, run.plan, gain, run.bit, kOneCopy << (t / kTapsPerCopy),
                   "reference rate of one LSB at slot " + std::to_string(t));
  }
}

// =============================================================================
// Reset in mid-pulse
// =============================================================================

// A reset inside a moving pulse, a still scene loaded at once after it, a
// reset inside a still pulse, and a moving scene after that. A reset starts
// the history of the harness again, so each part is compared on its own, up
// to the next reset.
void test_reset_mid_pulse(Env& env) {
  Scene a = moving_full(0xA09);
  expect_moving(env, a);
  Scene b = still_part(0xB09, 22);
  if (moving_slots(scene_sets(b, 2)[1].set) != 0) env.error("stimulus: the middle scene must be still");
  const Scene* order[3] = {&a, &b, &a};
  const int pulses = 2;
  bring_up(env);
  for (int i = 0; i < 3; ++i) {
    const Scene& s = *order[i];
    const std::string what = std::string(i == 1 ? "still" : "moving") + " set after a reset in mid-pulse";
    env.expect_eq("scene of part " + std::to_string(i), REASON_OK, env.load_scene(s, kDescA));
    int64_t start = enable(env, 1500);
    triggers(env, start, pulses, int(s.pri));
    const int64_t last = start + int64_t(pulses - 1) * s.pri;
    int64_t end = 0;
    if (i == 2) {
      end = finish(env, s, last);
    } else {
      // Up to the middle of the last echo, while its set is played
      env.run(last + s.gate_delay + s.gate_width / 2 + 100 - int64_t(env.input.size()));
      end = int64_t(env.input.size());
    }
    if (i > 0) {
      TriggerResult all;
      decide(env, s, start, end, 0, 0, all);
      env.expect_eq("pulses of part " + std::to_string(i), uint64_t(pulses), all.pulses.size());
      SceneRun run{{&s}, {0}};
      auto plan = plan_of(all, run, kUnity);
      SamplePathResult bit = play_model(env, plays_of(plan), kUnity);
      env.compare(bit, 0, int64_t(env.output.size()), what + ", bit-true");
      if (i == 2) expect_visible(env, plan, kUnity, bit, 0xF, what);
    }
    if (i < 2) {
      env.reset(3);
      env.write(PRT_REG_TRIG_CFG, 0x304);
      env.write(PRT_REG_CTRL, kManual);
      env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
    }
  }
}

// =============================================================================
// Moving set past group 65,535 of its pulse
// =============================================================================

// After the last pulse of a moving scene the rotator keeps rewriting its set
// until the next load. A quiet time of 67,000 clocks takes the group count of
// that pulse to its limit, and a pulse of a still scene then plays.
void test_group_limit(Env& env) {
  Scene a = moving_full(0xA10);
  expect_moving(env, a);
  Scene b = still_part(0xB10, 25);
  const int pulses = 1;
  const int64_t quiet = 67000;

  bring_up(env);
  env.expect_eq("moving scene", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(a.pri));
  int64_t disabled = finish(env, a, first + int64_t(pulses - 1) * a.pri);
  TriggerResult all;
  decide(env, a, first, disabled, 0, 0, all);
  env.expect_eq("pulses of the moving scene", uint64_t(pulses), all.pulses.size());
  if (all.pulses.empty()) return;
  const int64_t last_marker = all.pulses.back().ref + a.gate_delay + a.coarse_delay + kLatencyClocks;
  env.run(last_marker + quiet - int64_t(env.input.size()));
  env.expect_eq("still scene", REASON_OK, env.load_scene(b, kDescB));
  int64_t second = enable(env);
  triggers(env, second, pulses, int(b.pri));
  int64_t end = finish(env, b, second + int64_t(pulses - 1) * b.pri);
  decide(env, b, second, end, all.pulses.back().pulse + 1, all.pulses.back().cpi + 1, all);
  env.expect_eq("pulses", uint64_t(2 * pulses), all.pulses.size());
  SceneRun run{{&a, &b}, {0, uint32_t(pulses)}};
  auto plan = plan_of(all, run, kUnity);
  SamplePathResult bit = check_bit_true(env, plan, kUnity, "still set after a moving set past group 65,535");
  if (bit.marker_clocks.size() == plan.size()) {
    const int64_t gap = bit.marker_clocks[size_t(pulses)] - bit.marker_clocks[size_t(pulses - 1)];
    std::printf("markers %lld clocks apart around the quiet time\n", (long long)gap);
    if (gap < 65550 + kRotatorLead) env.error("stimulus: the quiet time does not reach group 65,535");
  }
}

Register r1("hold_swap_to_still", test_swap_to_still);
Register r2("hold_swap_to_moving", test_swap_to_moving);
Register r3("hold_shortest_pri", test_shortest_pri);
Register r4("hold_disable_swaps", test_disable_swaps);
Register r5("hold_lock_loss", test_lock_loss_to_still);
Register r6("hold_feature_off", test_feature_off);
Register r7("hold_empty_set", test_empty_set);
Register r8("hold_one_tap", test_one_tap);
Register r9("hold_one_channel", test_one_channel);
Register r10("hold_phase_moment", test_phase_moment);
Register r11("hold_reference_rate", test_reference_rate);
Register r12("hold_one_lsb", test_one_lsb);
Register r13("hold_reset_mid_pulse", test_reset_mid_pulse);
Register r14("hold_group_limit", test_group_limit);
Register r15("hold_copy_swap", test_copy_swap);

}  // namespace
}  // namespace tb
