// =============================================================================
// tb_budget_doppler.cpp : update time and latency with intra-pulse Doppler
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>

#include "prt_scene_bt.h"
#include "prt_scene_double.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescA = 0x0010000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr int kFirstTriggerDelay = 9000;
constexpr double kTriggerOffsetPs = 1000.0;
const Gain kUnity{17, 0x8000};

constexpr double kCarrierHz = 10e9;
constexpr double kFastSpeed = 425.0;
constexpr double kPlatformSpeed = 250.0;
constexpr double kDoubleTolerance = 0.01;

// The four targets of a delay group draw their range rates from four
// quarters of ±425 m/s, each narrowed by a margin at both ends. Rates of one
// group then lie at least 100 m/s apart, more than the 88 m/s bin of shift 16
// in W, and the groups together cover some 10 bins at that shift.
constexpr int kGroupTargets = 4;
constexpr double kRateLow = -kFastSpeed;
constexpr double kRateStep = 2.0 * kFastSpeed / kGroupTargets;
constexpr double kRateMargin = 50.0;

// The pulse count and first trigger of the release 1.0 update time test. Its
// slowest set, the eighth after the first strobe, takes 14 clocks more than
// the others, and a run of 6 pulses misses it.
constexpr int kUpdatePulses = 10;
constexpr int kUpdateShifts[2] = {0, kBinShiftMax};

// =============================================================================
// Scenes
// =============================================================================

int spc() { return samples_per_clock(kBuild); }
double samples_per_metre() { return 2.0 * spc() * kClockHz / kLightSpeed; }
int32_t velocity_lsb(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }
int64_t position_lsb(double m) { return std::llround(m * std::ldexp(1.0, 20)); }

Scene doppler_scene(uint32_t id, int shift) {
  Scene s;
  s.scene_id = id;
  s.pri = 3840;
  s.cpi_len = 8;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = 256;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  s.k_phase = uint64_t(std::llround(2.0 * kCarrierHz / kLightSpeed * std::ldexp(1.0, 32)));
  s.k_delay = uint64_t(std::llround(samples_per_metre() * std::ldexp(1.0, 36)));
  s.doppler_enable = true;
  s.rate_bin_shift = uint32_t(shift);
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

// Range in metres whose programmed delay is programmed samples
double range_for(const Scene& s, double programmed) {
  double total = programmed + double(spc()) * kLatencyClocks;
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

// A target on the +y axis at a programmed delay, moving along the line of
// sight. The first target sets the amplitude scale, and every target's
// amplitude factor brings its echo near fraction of full scale. Near the
// latency range the scale sits at its floor of 1, and only the amplitude
// factor keeps the amplitude below full scale.
int add_target(Scene& s, double programmed, double fraction, double radial_mps) {
  int64_t y = position_lsb(range_for(s, programmed));
  double range = double(y) * std::ldexp(1.0, -20);
  if (s.amp_scale == 0) {
    double scale = fraction * 131072.0 * range * range / std::ldexp(1.0, 27);
    s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
  }
  double reference_square = double(s.amp_scale) * std::ldexp(1.0, 27) / (fraction * 131072.0);
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].y = y;
  s.target[t].vy = velocity_lsb(radial_mps);
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp = uint32_t(std::max(1.0, std::min(65535.0, std::round(65535.0 * range * range /
                                                                               reference_square))));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
  return t;
}

// A full scene of 64 targets of 4 scatterers of 8 paths, all in the window,
// in 16 delay groups of four targets. The targets of a group share their
// position, priority, scatterer offsets and path lengths and differ in range
// rate. Scatterers lie across the line of sight, so the paths of one index
// share a delay within a target, and the platform's cross motion gives each
// scatterer a slightly different rate.
Scene budget_scene(uint32_t id, int shift, std::mt19937& rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
  Scene s = doppler_scene(id, shift);
  s.platform_vx = velocity_lsb(kPlatformSpeed);

  for (int group = 0; group < kMaxTargets / kGroupTargets; ++group) {
    double programmed = 100.0 + unit(rng) * (tap_delay_max(kBuild) - 400);
    uint32_t priority = uint32_t(pick(0, 3));
    int32_t vx = velocity_lsb((unit(rng) - 0.5) * 100.0);
    std::array<int32_t, kMaxScatterers> offset_x{};
    std::array<uint32_t, kMaxScatterers> rcs{};
    for (int k = 0; k < kMaxScatterers; ++k) {
      offset_x[size_t(k)] = pick(-(1 << 21), 1 << 21);
      rcs[size_t(k)] = uint32_t(pick(20000, 65535));
    }
    std::array<uint32_t, kMaxPaths> extra{};
    for (int p = 1; p < kMaxPaths; ++p) extra[size_t(p)] = uint32_t(pick(p << 20, (p << 20) + (1 << 19)));

    for (int member = 0; member < kGroupTargets; ++member) {
      double rate = kRateLow + kRateStep * member + kRateMargin + unit(rng) * (kRateStep - 2.0 * kRateMargin);
      int t = add_target(s, programmed, 0.002, rate);
      TargetRec& r = s.target[t];
      r.vx = vx;
      r.priority = priority;
      r.scatterers = kMaxScatterers;
      for (int k = 0; k < kMaxScatterers; ++k) {
        ScatRec& sc = s.scat[t * kMaxScatterers + k];
        sc.offset_x = offset_x[size_t(k)];
        sc.offset_y = 0;
        sc.rcs_amp = rcs[size_t(k)];
        sc.paths = kMaxPaths;
        uint32_t* paths = &s.path_extra[size_t((t * kMaxScatterers + k) * kMaxPaths)];
        for (int p = 1; p < kMaxPaths; ++p) paths[p] = extra[size_t(p)];
      }
    }
  }
  return s;
}

// =============================================================================
// Runs
// =============================================================================

void bring_up(Env& env) {
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
}

int64_t enable(Env& env) {
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  return int64_t(env.input.size()) + kFirstTriggerDelay;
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

std::vector<PlanPulse> plan_of(const TriggerResult& r, const Scene& s) {
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    p.scene = &s;
    p.scene_index = int64_t(e.pulse);
    plan.push_back(p);
  }
  return plan;
}

// Every output clock against the bit-true model, and the echo against the
// double model on the contributions that the bit-true sets kept
void check_models(Env& env, const std::vector<PlanPulse>& plan, const std::string& what, bool with_double) {
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), what + ", bit-true");
  if (!with_double) return;
  PathSetting kept;
  kept.kept_from_bit_true = true;
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity, kept);
  double nrmse = env.compare_double(dbl, 0, int64_t(env.output.size()), kDoubleTolerance, what);
  std::printf("%s: NRMSE %.5f %% against the double model\n", what.c_str(), 100.0 * nrmse);
}

BtSet first_set(const Scene& s) {
  SceneBitTrue model(kBuild);
  PulseCommand command;
  command.cpi_first = true;
  command.scene_first = true;
  return model.compute(s, command);
}

// =============================================================================
// Update time
// =============================================================================

// Rate bins, keys and slots of the first pulse, as the bit-true grouping
// sees them
void check_budget_stimulus(Env& env, const Scene& s, const std::string& what) {
  BtSet set = first_set(s);
  std::set<int32_t> bins;
  std::set<std::pair<uint32_t, int32_t>> keys;
  int moving = 0;
  int out = 0;
  for (const BtContribution& c : set.contributions) {
    int32_t edge = 0;
    uint32_t offset = 0;
    rate_bin(c.word.beta, int(s.rate_bin_shift), &edge, &offset);
    bins.insert(edge);
    keys.insert({c.word.delay_int, edge});
    moving += c.word.beta != 0;
    out += c.word.out_of_window;
  }
  std::map<int, int> slots_of_delay;
  int used = 0;
  for (const Slot& slot : set.set.slot) {
    if (!slot.valid) continue;
    ++used;
    ++slots_of_delay[slot.delay];
  }
  int shared = 0;
  for (const auto& entry : slots_of_delay) shared += entry.second > 1 ? entry.second : 0;
  std::printf("%s: %zu contributions, %d moving, %d out of window, %zu rate bins, %zu keys, %d slots, %d of them "
              "on a delay shared with another slot\n",
              what.c_str(), set.contributions.size(), moving, out, bins.size(), keys.size(), used, shared);
  env.expect_eq(what + ", contributions of the first pulse", 2048, set.contributions.size());
  env.expect_eq(what + ", contributions out of the window", 0, uint64_t(out));
  env.expect_eq(what + ", moving contributions", 2048, uint64_t(moving));
  env.expect_eq(what + ", slots in use", kTaps, uint64_t(used));
  if (bins.size() < 8) env.error(what + ": rates fall into fewer than 8 bins");
  if (shared < 2) env.error(what + ": no two slots share a delay in different bins");
}

// Clocks from each pulse strobe to the set that it starts, as in the update
// time test of release 1.0; returns the worst
int64_t measure_update(Env& env, const Scene& s, const std::string& what) {
  std::mt19937 rng(env.seed);
  std::uniform_real_distribution<double> offset(0.0, kClockPs * 0.999);
  bring_up(env);
  env.expect_eq(what + ", scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  for (int k = 0; k < kUpdatePulses; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, offset(rng), 6);
  env.run(first + int64_t(kUpdatePulses) * s.pri + 3000 - int64_t(env.input.size()));

  // The probe agrees with the timing specification: strobe at n_ref + 10
  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  for (const PulseEvent& e : triggers.pulses) {
    if (!e.triggered) continue;
    int64_t want = e.ref + 10;
    if (std::find(env.strobe_clocks.begin(), env.strobe_clocks.end(), want) == env.strobe_clocks.end()) {
      env.error(what + ": no pulse strobe at clock " + std::to_string(want) + " for pulse " +
                std::to_string(e.pulse));
    }
  }

  // Sets finish in command order, and each strobe's set is the next command
  const auto& computes = env.compute_clocks;
  const auto& done = env.set_done_clocks;
  if (done.size() > computes.size()) env.error(what + ": more finished sets than compute commands");
  int64_t worst = 0;
  int64_t worst_compute = 0;
  int measured = 0;
  size_t next = 0;
  for (int64_t strobe : env.strobe_clocks) {
    while (next < computes.size() && computes[next] <= strobe) ++next;
    if (next >= computes.size() || next >= done.size()) break;
    if (done[next] < computes[next]) env.error(what + ": set done before its compute command");
    std::printf("%s: set %d done %lld clocks after its pulse strobe\n", what.c_str(), measured,
                (long long)(done[next] - strobe));
    worst = std::max(worst, done[next] - strobe);
    worst_compute = std::max(worst_compute, done[next] - computes[next]);
    ++measured;
    ++next;
  }
  std::printf("%s: %d sets of %d contributions, worst %lld clocks from the pulse strobe, %lld from the compute "
              "command (target at most %d)\n",
              what.c_str(), measured, s.contribution_count(), (long long)worst, (long long)worst_compute,
              kUpdateTargetClocks);
  if (measured < kUpdatePulses - 1) env.error(what + ": only " + std::to_string(measured) + " sets measured");
  if (worst > kUpdateTargetClocks) env.error(what + ": update time above 2,600 clocks");
  env.expect_eq(what + ", SET_LATE counter", 0, env.read(PRT_REG_COUNTER(PRT_CNT_SET_LATE)));
  env.expect_eq(what + ", SET_STALE counter", 0, env.read(PRT_REG_COUNTER(PRT_CNT_SET_STALE)));

  check_models(env, plan_of(triggers, s), what, false);
  return worst;
}

void test_update_time_doppler(Env& env) {
  if (!env.need_probes()) return;
  int64_t worst = 0;
  for (int shift : kUpdateShifts) {
    std::mt19937 rng(env.seed);
    Scene s = budget_scene(0x93 + uint32_t(shift), shift, rng);
    std::string what = "update time, bin shift " + std::to_string(shift);
    env.expect_eq(what + ", contributions in the scene", 2048, uint64_t(s.contribution_count()));
    check_budget_stimulus(env, s, what);
    worst = std::max(worst, measure_update(env, s, what));
  }
  std::printf("update time with intra-pulse Doppler: worst %lld clocks over bin shifts 0 and %d\n",
              (long long)worst, kBinShiftMax);
}

// =============================================================================
// Latency
// =============================================================================

void test_latency_doppler(Env& env) {
  Scene s = doppler_scene(0x94, 0);
  s.gate_width = 512;
  add_target(s, 0.25, 0.3, -kFastSpeed);

  BtSet set = first_set(s);
  int used = 0;
  for (const Slot& slot : set.set.slot) used += slot.valid;
  env.expect_eq("slots of the first set", 1, uint64_t(used));
  env.expect_eq("integer delay of the slot", 0, uint64_t(set.set.slot[0].delay));
  if (set.set.slot[0].beta_ref == 0 || !set.set.slot[0].moving()) env.error("the slot of the target does not move");
  std::printf("latency target: slot delay %d, beta_ref %d (2^-34 turn per sample)\n", set.set.slot[0].delay,
              set.set.slot[0].beta_ref);

  // One full-scale impulse at the first gated clock, silence, then random
  // samples to the end of the gate
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  const int64_t impulse = first + int64_t(s.gate_delay);
  const int64_t noise_from = impulse + 8;
  const int64_t gate_end = impulse + int64_t(s.gate_width);
  const uint32_t seed = env.seed;
  env.stimulus = [=](int64_t clock, AdcGroup& g) {
    for (auto& lane : g.lane) lane = {};
    if (clock == impulse) {
      for (auto& lane : g.lane) lane = {-32768, -32768};
    } else if (clock >= noise_from && clock < gate_end) {
      std::mt19937 rng(seed * 2654435761u + uint32_t(clock));
      std::uniform_int_distribution<int> sample(-8000, 8000);
      for (auto& lane : g.lane) lane = {int16_t(sample(rng)), int16_t(sample(rng))};
    }
  };
  env.trigger.at_cycle(first, kTriggerOffsetPs, 6);
  env.run(gate_end + kLatencyMaxClocks + 400 - int64_t(env.input.size()));
  env.stimulus = nullptr;

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  env.expect_eq("pulses", 1, triggers.pulses.size());
  if (triggers.pulses.empty()) return;
  env.expect_eq("first gated clock", uint64_t(impulse), uint64_t(triggers.pulses[0].ref + int64_t(s.gate_delay)));

  int64_t seen = -1;
  for (int64_t m = 0; m < int64_t(env.output.size()); ++m) {
    bool any = false;
    for (const Cplx16& lane : env.output[size_t(m)].dac.lane) any = any || lane != Cplx16{};
    if (any) {
      seen = m;
      break;
    }
  }
  if (seen < 0) {
    env.error("no output from the impulse");
    return;
  }
  std::printf("latency with intra-pulse Doppler at the ports: %lld clocks, package constant %d\n",
              (long long)(seen - impulse), kLatencyClocks);
  env.expect_eq("latency", uint64_t(kLatencyClocks), uint64_t(seen - impulse));
  if (seen - impulse > kLatencyMaxClocks) env.error("latency above 80 clocks");
  env.expect_eq("marker with the impulse", 1, env.output[size_t(seen)].dac.pulse_marker);
  for (int c = 0; c < channels(kBuild); ++c) {
    if (env.output[size_t(seen)].dac.lane[size_t(c)] == Cplx16{}) {
      env.error("no impulse echo in channel " + std::to_string(c));
    }
  }

  check_models(env, plan_of(triggers, s), "latency with intra-pulse Doppler", true);
}

Register r1("update_time_doppler", test_update_time_doppler);
Register r2("latency_doppler", test_latency_doppler);

}  // namespace
}  // namespace tb
