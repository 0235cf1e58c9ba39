// =============================================================================
// tb_doppler_probe.cpp : intra-pulse Doppler at its format and rule limits
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <set>

#include "prt_rotator.h"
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
constexpr uint64_t kDescB = 0x0040000;
constexpr uint64_t kDescC = 0x0070000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr uint32_t kAutomatic = PRT_AGC_AUTO << PRT_CTRL_AGC_MODE_SHIFT;
constexpr int kFirstTriggerDelay = 4500;
constexpr double kTriggerOffsetPs = 700.0;
const Gain kUnity{17, 0x8000};

constexpr int16_t kToneLevel = 16000;
constexpr double kDoubleTolerance = 0.01;
constexpr double kRateLimitRelative = 1e-3;

// Velocity words at the ends of their 24-bit format
constexpr int32_t kVelocityMax = (1 << 23) - 1;
constexpr int32_t kVelocityMin = -(1 << 23);
constexpr uint64_t kPhaseScaleMax = (uint64_t(1) << 40) - 1;

constexpr int kWideShift = PRT_BUILD ? 16 : 14;

// Record fields from bit 0
constexpr int kCoefSatLsb = 80;
constexpr int kDroppedLsb = 128;
constexpr int kGainFineLsb = 144;
constexpr int kGainShiftLsb = 160;
constexpr int kCpiLsb = 210;

// =============================================================================
// Scenes
// =============================================================================

int spc() { return samples_per_clock(kBuild); }
double sample_rate() { return kClockHz * spc(); }
double velocity_mps(int32_t lsb) { return double(lsb) * kClockHz * std::ldexp(1.0, -40); }
int32_t velocity_lsb(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }
int64_t position_lsb(double m) { return std::llround(m * std::ldexp(1.0, 20)); }
double carrier_of(const Scene& s) { return double(s.k_phase) * kLightSpeed * std::ldexp(1.0, -33); }
uint64_t phase_scale(double carrier_hz) {
  return uint64_t(std::llround(2.0 * carrier_hz / kLightSpeed * std::ldexp(1.0, 32)));
}

Scene probe_scene(uint32_t id, int shift, double carrier_hz) {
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
  s.k_phase = std::min(kPhaseScaleMax, phase_scale(carrier_hz));
  s.k_delay = uint64_t(std::llround(2.0 * sample_rate() / kLightSpeed * std::ldexp(1.0, 36)));
  s.doppler_enable = true;
  s.rate_bin_shift = uint32_t(shift);
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

double range_for(const Scene& s, double programmed) {
  double total = programmed + double(spc()) * (kLatencyClocks + int(s.coarse_delay));
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

// Amplitude scale that puts a target at the farthest programmed delay near
// fraction of full scale, so that nearer targets reach it through rcs_amp
void scale_for(Scene& s, double farthest, double fraction) {
  double range = range_for(s, farthest);
  double scale = fraction * 131072.0 * range * range / std::ldexp(1.0, 27);
  s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
}

// A point target at a programmed delay from the platform's start position,
// in direction (ux, uy), with its own velocity words. The first target sets
// the amplitude scale for an echo near fraction of full scale, and later
// ones are scaled to the same level. The aspect term of a look angle off
// the y axis is left in.
int add_point(Scene& s, double programmed, double fraction, double ux, double uy, int32_t vx, int32_t vy) {
  double range = range_for(s, programmed);
  double norm = std::hypot(ux, uy);
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].x = s.platform_x + position_lsb(range * ux / norm);
  s.target[t].y = s.platform_y + position_lsb(range * uy / norm);
  s.target[t].vx = vx;
  s.target[t].vy = vy;
  if (s.amp_scale == 0) {
    double scale = fraction * 131072.0 * range * range / std::ldexp(1.0, 27);
    s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
  }
  double reference = std::sqrt(double(s.amp_scale) * std::ldexp(1.0, 27) / (fraction * 131072.0));
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp =
      uint32_t(std::max(1.0, std::min(65535.0, std::round(65535.0 * range * range / (reference * reference)))));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
  return t;
}

// A target on the +y axis moving along the line of sight
int add_radial(Scene& s, double programmed, double fraction, double radial_mps) {
  return add_point(s, programmed, fraction, 0.0, 1.0, 0, velocity_lsb(radial_mps));
}

// Range rate of target t at pulse 0 from its words, in m/s
double range_rate_of(const Scene& s, int t) {
  double dx = double(s.target[t].x - s.platform_x);
  double dy = double(s.target[t].y - s.platform_y);
  double vx = velocity_mps(s.target[t].vx - s.platform_vx);
  double vy = velocity_mps(s.target[t].vy - s.platform_vy);
  return (dx * vx + dy * vy) / std::hypot(dx, dy);
}

BtSet first_set(const Scene& s) {
  SceneBitTrue model(kBuild);
  PulseCommand command;
  command.cpi_first = true;
  command.scene_first = true;
  return model.compute(s, command);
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

int64_t enable(Env& env, uint32_t control = kManual, int64_t delay = kFirstTriggerDelay) {
  env.write(PRT_REG_CTRL, control | PRT_CTRL_ENABLE);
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

void triggers(Env& env, int64_t first, int count, int pri) {
  for (int k = 0; k < count; ++k) env.trigger.at_cycle(first + int64_t(k) * pri, kTriggerOffsetPs, 6);
}

void tone(Env& env) {
  env.stimulus = [](int64_t, AdcGroup& g) {
    for (auto& lane : g.lane) lane = {kToneLevel, 0};
  };
}

// A complex exponential of cycles_per_sample on every channel
void slow_tone(Env& env, double cycles_per_sample, double level) {
  env.stimulus = [cycles_per_sample, level](int64_t clock, AdcGroup& g) {
    for (int l = 0; l < kLanes; ++l) {
      int64_t n = kBuild == Build::W ? 4 * clock + l : clock;
      double turn = 2.0 * M_PI * std::fmod(cycles_per_sample * double(n), 1.0);
      g.lane[size_t(l)] = {int16_t(std::lround(level * std::cos(turn))), int16_t(std::lround(level * std::sin(turn)))};
    }
  };
}

std::vector<PlanPulse> plan_of(const TriggerResult& r, const std::function<const Scene*(uint32_t)>& scene_of,
                               const std::function<int64_t(uint32_t)>& index_of) {
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    p.scene = scene_of(e.pulse);
    p.scene_index = index_of(e.pulse);
    plan.push_back(p);
  }
  return plan;
}

SamplePathResult check_bit_true(Env& env, const std::vector<PlanPulse>& plan, const std::string& what,
                                const PathSetting& setting = PathSetting()) {
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity, setting);
  env.compare(bit, 0, int64_t(env.output.size()), what + ", bit-true");
  return bit;
}

double check_double(Env& env, std::vector<PlanPulse> plan, const SamplePathResult& bit, const std::string& what,
                    PathSetting setting = PathSetting()) {
  for (size_t i = 0; i < plan.size() && i < bit.pulse_gains.size(); ++i) plan[i].gain = bit.pulse_gains[i];
  setting.agc_automatic = false;
  setting.kept_from_bit_true = true;
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity, setting);
  double nrmse = env.compare_double(dbl, 0, int64_t(env.output.size()), kDoubleTolerance, what);
  std::printf("%s: NRMSE %.5f %% against the double model\n", what.c_str(), 100.0 * nrmse);
  return nrmse;
}

// Runs past the last trigger, disables before the flywheel would add a
// pulse, lets the last window leave and decides the pulses
TriggerResult finish(Env& env, const Scene& s, int64_t first, int64_t last_trigger, uint32_t control = kManual) {
  env.run(last_trigger + int64_t(s.pri) - int64_t(s.early) - 40 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, control);
  const int64_t disabled = int64_t(env.input.size());
  // A record after a disable waits for the drain
  env.run(std::max(disabled + 4000, last_trigger + int64_t(s.coarse_delay) + int64_t(s.gate_width) +
                                        kWindowClocks + 400) -
          int64_t(env.input.size()));
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  return decide_triggers(levels, trigger_config(s, first));
}

std::complex<double> window_sample(const Env& env, int64_t marker, int64_t j, int c) {
  int64_t clock = marker + j / spc();
  int lane = spc() > 1 ? int(j % spc()) : c;
  if (clock < 0 || clock >= int64_t(env.output.size())) return 0.0;
  const Cplx16& v = env.output[size_t(clock)].dac.lane[size_t(lane)];
  return {double(v.re), double(v.im)};
}

std::vector<int64_t> output_markers(const Env& env) {
  std::vector<int64_t> markers;
  for (size_t m = 0; m < env.output.size(); ++m) {
    if (env.output[m].dac.pulse_marker) markers.push_back(int64_t(m));
  }
  return markers;
}

double wrap_turns(double turns) { return turns - std::round(turns); }

uint64_t record_field(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

uint32_t counter(Env& env, int index) { return env.read(PRT_REG_COUNTER(index)); }

// Rejected with reason, and the active scene left as it was
void expect_reject(Env& env, const std::string& what, int reason, int seen, uint32_t active) {
  env.expect_eq(what + " reason", uint64_t(reason), uint64_t(seen));
  env.expect_eq(what + " leaves SCENE_ACTIVE", active, env.read(PRT_REG_SCENE_ACTIVE));
  env.expect_eq(what + " leaves nothing pending", 0, env.read(PRT_REG_STATUS) & PRT_STATUS_PENDING);
}

// =============================================================================
// Rate bin shift at the RANGE limit
// =============================================================================

void test_shift_range(Env& env) {
  // W plays shift 16 over a short gate, because the bin remainder grows
  // with the square of the gate and 16 is beyond the W recommendation
  Scene a = probe_scene(0xA16, 16, 10e9);
  a.cpi_len = 5;
  a.gate_width = kBuild == Build::W ? 300 : 800;
  scale_for(a, 900.7, 0.2);
  add_radial(a, 300.4, 0.2, -425.0);
  add_radial(a, 301.1, 0.2, -380.0);
  add_radial(a, 900.7, 0.2, 250.0);
  Scene e = probe_scene(0xE16, 16, 10e9);
  e.cpi_len = 4;
  e.gate_width = a.gate_width;
  scale_for(e, 640.9, 0.2);
  add_radial(e, 120.2, 0.2, 425.0);
  add_radial(e, 640.9, 0.2, -300.0);
  const int pulses = 8;

  // Shift 17 and 31 out of range, also with the feature off
  Scene b = a;
  b.scene_id = 0xB17;
  b.rate_bin_shift = 17;
  Scene c = a;
  c.scene_id = 0xC31;
  c.rate_bin_shift = 31;
  Scene d = a;
  d.scene_id = 0xD17;
  d.doppler_enable = false;
  d.rate_bin_shift = 17;
  CheckContext running;
  running.scene_active = true;
  running.active = a;
  env.expect_eq("model, shift 16", REASON_OK, uint64_t(check(encode(e), running)));
  for (const Scene* s : {&b, &c, &d}) {
    env.expect_eq("model, shift above 16", REASON_RANGE, uint64_t(check(encode(*s), running)));
  }

  // Four fetches must finish within the first CPI
  env.memory.config.ar_ready_rate = 1.0;
  env.memory.config.r_valid_rate = 1.0;
  env.memory.config.latency_max = 8;
  tone(env);
  bring_up(env);
  env.expect_eq("scene at shift 16", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(a.pri));
  env.run(first + 200 - int64_t(env.input.size()));
  env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_ALL);
  const uint32_t rejected_before = counter(env, PRT_CNT_DESC_REJECTED);
  expect_reject(env, "shift 17", REASON_RANGE, env.load_scene(b, kDescB), a.scene_id);
  env.expect_eq("IRQ_STATUS.DESC_REJECT", PRT_IRQ_DESC_REJECT, env.read(PRT_REG_IRQ_STATUS) & PRT_IRQ_DESC_REJECT);
  expect_reject(env, "shift 31", REASON_RANGE, env.load_scene(c, kDescB), a.scene_id);
  expect_reject(env, "shift 17 with the feature off", REASON_RANGE, env.load_scene(d, kDescB), a.scene_id);
  env.expect_eq("DESC_REJECTED", rejected_before + 3, counter(env, PRT_CNT_DESC_REJECTED));
  env.expect_eq("scene E at shift 16", REASON_OK, env.load_scene(e, kDescC));
  env.expect_eq("STATUS.PENDING", PRT_STATUS_PENDING, env.read(PRT_REG_STATUS) & PRT_STATUS_PENDING);
  TriggerResult r = finish(env, a, first, first + int64_t(pulses - 1) * a.pri);
  env.stimulus = nullptr;
  env.expect_eq("SCENE_ACTIVE", e.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // The DESC_REJECT entries carry the reason; their pulse field is that of
  // the last output marker, so only its range is checked
  int rejects = 0;
  for (const LogEntry& entry : env.drain_log()) {
    if (entry.code != LOG_DESC_REJECT) {
      env.error("unexpected log entry " + to_string(entry));
      continue;
    }
    ++rejects;
    env.expect_eq("DESC_REJECT info", REASON_RANGE, entry.info);
    if (entry.pulse >= uint32_t(pulses)) env.error("DESC_REJECT pulse field " + std::to_string(entry.pulse));
  }
  env.expect_eq("DESC_REJECT entries", 3, uint64_t(rejects));

  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(
      r, [&](uint32_t p) { return p < a.cpi_len ? &a : &e; },
      [&](uint32_t p) { return p < a.cpi_len ? int64_t(p) : int64_t(p - a.cpi_len); });
  SamplePathResult bit = check_bit_true(env, plan, "rate bin shift 16 and rejects above it");
  check_double(env, plan, bit, "rate bin shift 16 and rejects above it");

  BtSet set = first_set(a);
  int shared = 0;
  for (const Slot& slot : set.set.slot) shared += slot.valid && slot.b0[0].re != 0;
  if (shared == 0) env.error("no slot of the shift-16 scene holds a rate offset");
}

// =============================================================================
// Velocity and carrier at the ends of their formats
// =============================================================================

// Platform and targets at the largest velocity words on both axes and the
// largest carrier scale, so that the range rate nears the end of its 32-bit
// format and beta that of its 28-bit format in M
void test_rate_limits(Env& env) {
  Scene s = probe_scene(0xF11, 0, 40e9);
  s.k_phase = kPhaseScaleMax;
  s.gate_width = 300;
  s.cpi_len = 3;
  s.platform_vx = kVelocityMax;
  s.platform_vy = kVelocityMax;
  const double near = kBuild == Build::W ? 500.3 : 150.3;
  const double far = kBuild == Build::W ? 3000.6 : 900.6;
  scale_for(s, far, 0.25);
  add_point(s, near, 0.25, 1.0, 1.0, kVelocityMin, kVelocityMin);
  add_point(s, far, 0.25, -1.0, -1.0, kVelocityMin, kVelocityMin);
  const int pulses = 3;

  BtSet set = first_set(s);
  int32_t largest_beta = 0;
  int64_t largest_rate = 0;
  for (const ScatRecord& record : set.records) {
    largest_rate = std::max<int64_t>(largest_rate, std::llabs(record.range_rate));
  }
  for (const BtContribution& c : set.contributions) largest_beta = std::max(largest_beta, std::abs(c.word.beta));
  std::printf("largest range rate %lld LSB (%.4f of the format), largest beta %d LSB (%.4f of the format)\n",
              (long long)largest_rate, double(largest_rate) * std::ldexp(1.0, -31), largest_beta,
              double(largest_beta) * std::ldexp(1.0, -27));
  for (int t = 0; t < 2; ++t) std::printf("target %d: range rate %.3f m/s\n", t, range_rate_of(s, t));
  if (double(largest_rate) < 0.6 * std::ldexp(1.0, 31)) env.error("stimulus: range rate well inside its format");
  if (set.contributions.size() != 2) env.error("stimulus: both contributions must be kept");

  tone(env);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(s.pri));
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri);
  env.stimulus = nullptr;
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  check_bit_true(env, plan, "largest velocity words and carrier");

  // Phase slope of each echo against the physical rate; the 4-clock
  // sawtooth reaches several degrees here, so no sample bound is taken
  std::vector<int64_t> markers = output_markers(env);
  if (markers.size() != size_t(pulses)) {
    env.error("markers at the output: " + std::to_string(markers.size()));
    return;
  }
  const double delays[2] = {near, far};
  for (int t = 0; t < 2; ++t) {
    const double expected = 2.0 * carrier_of(s) * range_rate_of(s, t) / (kLightSpeed * sample_rate());
    const int64_t from = int64_t(delays[t]) + 2 + 8 * spc();
    const int64_t to = int64_t(delays[t]) + int64_t(s.gate_width) * spc() - 8 * spc();
    for (int c = 0; c < channels(kBuild); ++c) {
      for (int k = 0; k < pulses; ++k) {
        double sum_j = 0, sum_p = 0, sum_jj = 0, sum_jp = 0, previous = 0, phase = 0;
        int count = 0;
        for (int64_t j = from; j < to; ++j) {
          double angle = std::arg(window_sample(env, markers[size_t(k)], j, c)) / (2.0 * M_PI);
          phase = count ? phase + wrap_turns(angle - previous) : angle;
          previous = angle;
          sum_j += double(j);
          sum_p += phase;
          sum_jj += double(j) * double(j);
          sum_jp += double(j) * phase;
          ++count;
        }
        double beta = -(count * sum_jp - sum_j * sum_p) / (count * sum_jj - sum_j * sum_j);
        double relative = beta / expected - 1.0;
        if (c == 0) {
          std::printf("target %d pulse %d: beta %.6e turn per sample, physical %.6e, relative %.2e\n", t, k, beta,
                      expected, relative);
        }
        if (std::fabs(relative) > kRateLimitRelative) {
          env.error("phase slope of target " + std::to_string(t) + " differs from the range rate");
        }
      }
    }
  }
}

// =============================================================================
// Fraction drifting past 0 and past 1 within a long gate
// =============================================================================

void test_drift(Env& env) {
  // A low carrier keeps the 4-clock sawtooth of the two overlapping echoes
  // within the sample tolerance where they cancel
  Scene s = probe_scene(0xF12, 0, 0.5e9);
  s.gate_width = 8000;
  s.pri = 10400;
  s.cpi_len = 2;
  s.platform_vy = kVelocityMax;
  const double closing = kBuild == Build::W ? 1000.15 : 300.05;
  const double receding = kBuild == Build::W ? 4000.85 : 1200.95;
  scale_for(s, receding, 0.2);
  add_point(s, closing, 0.2, 0.0, 1.0, 0, kVelocityMin);
  add_point(s, receding, 0.2, 0.0, -1.0, 0, kVelocityMin);
  const int pulses = 2;

  // The fractions at the gate's end, from the delay rate 2R'/c
  double lowest = 1.0, highest = 0.0;
  const double programmed[2] = {closing, receding};
  for (int t = 0; t < 2; ++t) {
    double alpha = 2.0 * range_rate_of(s, t) / kLightSpeed;
    double f = programmed[t] - std::floor(programmed[t]) + alpha * double(spc()) * double(s.gate_width);
    lowest = std::min(lowest, f);
    highest = std::max(highest, f);
  }
  std::printf("fraction at the end of the gate: %.4f and %.4f\n", lowest, highest);
  if (lowest >= 0.0 || highest <= 1.0) env.error("stimulus: the fractions do not leave [0, 1]");

  slow_tone(env, 1.0 / 512.0, 12000.0);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(s.pri));
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri);
  env.stimulus = nullptr;
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = check_bit_true(env, plan, "fraction past 0 and 1");
  check_double(env, plan, bit, "fraction past 0 and 1");
  if (!bit.rotator_saturations.empty() && bit.rotator_saturations.begin()->second != 0) {
    env.error("stimulus: rotated saturations in the model");
  }
}

// =============================================================================
// Longest gate that the WINDOW rule accepts, at the recommended shift
// =============================================================================

void test_long_gate(Env& env) {
  Scene s = probe_scene(0xF13, 0, 10e9);
  s.pri = 38400;
  s.cpi_len = 1;
  s.gate_width = s.pri - s.early - s.gate_delay - kWindowClocks - kGuardClocks;
  const int doublings = int(std::ceil(std::log2(double(s.gate_width) / 2048.0)));
  s.rate_bin_shift = uint32_t(kWideShift - doublings);

  // Targets at one delay whose rates share a bin, and one on its own
  const double d = kBuild == Build::W ? 600.4 : 150.4;
  scale_for(s, kBuild == Build::W ? 7000.8 : 1900.8, 0.15);
  const double bin_mps = std::ldexp(1.0, int(s.rate_bin_shift)) /
                         (2.0 * carrier_of(s) / (kLightSpeed * sample_rate()) * std::ldexp(1.0, 34));
  const double bin = std::floor(-300.0 / bin_mps);
  add_radial(s, d, 0.15, (bin + 0.2) * bin_mps);
  add_radial(s, d, 0.15, (bin + 0.7) * bin_mps);
  add_radial(s, kBuild == Build::W ? 7000.8 : 1900.8, 0.15, 425.0);
  const int pulses = 1;

  BtSet set = first_set(s);
  int used = 0;
  for (const Slot& slot : set.set.slot) used += slot.valid;
  std::printf("gate %u clocks, shift %u, %zu contributions in %d slots\n", s.gate_width, s.rate_bin_shift,
              set.contributions.size(), used);
  if (used != 2 || set.contributions.size() != 3) env.error("stimulus: two rates must share a slot");

  slow_tone(env, 1.0 / 1024.0, 12000.0);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(s.pri));
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri);
  env.stimulus = nullptr;
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = check_bit_true(env, plan, "longest gate");
  check_double(env, plan, bit, "longest gate");
  env.expect_eq("COEF_SAT", 0, counter(env, PRT_CNT_COEF_SAT));
}

// =============================================================================
// Moments at their clamps, and the saturation counts read back
// =============================================================================

// 32 delays of 64 equal contributions each, closing at the largest
// relative velocity, so that W0, W1, C, B0 and B1 clamp and the rotated
// coefficients saturate in most segments
Scene clamp_scene(double carrier_hz) {
  Scene s = probe_scene(0xF14, kBinShiftMax, carrier_hz);
  s.gate_width = kBuild == Build::W ? 5000 : 3000;
  s.pri = s.gate_width + s.gate_delay + s.early + kWindowClocks + kGuardClocks + 56;
  s.cpi_len = 2;
  s.path_ratio = 65535;
  s.platform_vy = kVelocityMax;
  scale_for(s, kBuild == Build::W ? 100.5 + 37.0 * (kTaps - 1) : 50.5 + 31.0 * (kTaps - 1), 0.9);
  for (int k = 0; k < kTaps; ++k) {
    double programmed = kBuild == Build::W ? 100.5 + 37.0 * k : 50.5 + 31.0 * k;
    for (int j = 0; j < 2; ++j) {
      int t = add_point(s, programmed, 0.9, 0.0, 1.0, 0, kVelocityMin);
      s.target[t].scatterers = kMaxScatterers;
      for (int sc = 0; sc < kMaxScatterers; ++sc) {
        s.scat[t * kMaxScatterers + sc].rcs_amp = 0xFFFF;
        s.scat[t * kMaxScatterers + sc].paths = kMaxPaths;
      }
    }
  }
  return s;
}

bool clamped(int64_t value) { return value == (int64_t(1) << 31) - 1 || value == -(int64_t(1) << 31); }

void test_moments(Env& env) {
  // Carrier chosen so that the rate offset lies in the upper part of the bin
  Scene s;
  BtSet set;
  bool found = false;
  for (int step = 0; step < 64 && !found; ++step) {
    s = clamp_scene(10e9 * (1.0 + 0.002 * step));
    set = first_set(s);
    int c_clamped = 0, b_clamped = 0;
    for (const Slot& slot : set.set.slot) {
      if (!slot.valid) continue;
      c_clamped += clamped(slot.c[0].re) || clamped(slot.c[0].im);
      bool b0 = clamped(slot.b0[0].re) || clamped(slot.b0[0].im);
      bool b1 = clamped(slot.b1[0].re) || clamped(slot.b1[0].im);
      b_clamped += b0 && b1;
    }
    int32_t edge = 0;
    uint32_t offset = 0;
    if (!set.contributions.empty()) rate_bin(set.contributions[0].word.beta, int(s.rate_bin_shift), &edge, &offset);
    found = c_clamped > 0 && b_clamped > 0 && offset > 40000 && set.rotator_saturations >= 65535;
    if (found) {
      std::printf("carrier %.4f GHz: rate offset %u, %d slots with C clamped, %d with B0 and B1 clamped, %d set "
                  "saturations, %d rotated saturations in pulse 0\n",
                  carrier_of(s) * 1e-9, offset, c_clamped, b_clamped, set.counts.coef_saturations,
                  set.rotator_saturations);
    }
  }
  if (!found) {
    env.error("stimulus: no carrier clamps every moment");
    return;
  }
  env.expect_eq("contributions", 2048, set.contributions.size());

  const int pulses = 2;
  tone(env);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(s.pri));
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri);
  env.stimulus = nullptr;
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = check_bit_true(env, plan, "moments at their clamps");

  // Record, COEF_SAT and the record registers
  SceneBitTrue model(kBuild);
  std::vector<int> set_counts, rotated_counts;
  for (const PlanPulse& p : plan) {
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    BtSet pulse_set = model.compute(s, command);
    auto rotated = bit.rotator_saturations.find(p.event.pulse);
    set_counts.push_back(pulse_set.counts.coef_saturations);
    rotated_counts.push_back(rotated == bit.rotator_saturations.end() ? 0 : rotated->second);
    std::printf("pulse %u: %d set saturations, %d rotated saturations\n", p.event.pulse,
                pulse_set.counts.coef_saturations, rotated_counts.back());
  }
  const uint32_t expected = record_coef_saturations(set_counts, rotated_counts);
  if (expected != 65535) env.error("stimulus: the record count does not saturate");
  env.expect_eq("records", 1, env.records.size());
  if (env.records.empty()) return;
  const Record& last = env.records.back();
  env.expect_eq("record cpi", 0, record_field(last, kCpiLsb, 16));
  env.expect_eq("record coef_saturations", expected, record_field(last, kCoefSatLsb, 16));
  for (int i = 0; i < 8; ++i) {
    env.expect_eq("RECORD[" + std::to_string(i) + "]", last.words[size_t(i)], env.read(PRT_REG_RECORD(i)));
  }

  // The set of the pulse after the last one can finish before the disable
  // flushes it, and it saturates like the others
  if (!env.need_probes()) return;
  const int64_t extra_sets = int64_t(env.set_done_clocks.size()) - int64_t(plan.size());
  if (extra_sets < 0 || extra_sets > 1) env.error("finished sets: " + std::to_string(env.set_done_clocks.size()));
  env.expect_eq("COEF_SAT", coef_sat_events(set_counts, rotated_counts) + uint32_t(std::max<int64_t>(extra_sets, 0)),
                counter(env, PRT_CNT_COEF_SAT));
}

// =============================================================================
// Swap between two shifts at the shortest marker spacing of the STEP rule
// =============================================================================

void test_step_swap(Env& env) {
  Scene a = probe_scene(0xA55, 0, 10e9);
  a.cpi_len = 2;
  a.gate_width = 1600;
  a.coarse_delay = 3000;
  scale_for(a, kBuild == Build::W ? 8150.4 : 2030.4, 0.2);
  add_radial(a, kBuild == Build::W ? 8150.4 : 2030.4, 0.2, -425.0);
  add_radial(a, kBuild == Build::W ? 2000.7 : 500.7, 0.2, 300.0);

  // B meets both STEP terms and WINDOW with equality
  Scene b = probe_scene(0xB55, kWideShift, 10e9);
  b.cpi_len = 2;
  b.gate_width = b.pri - b.early - b.gate_delay - kWindowClocks - kGuardClocks;
  b.coarse_delay = a.gate_delay + a.arm_window + a.gate_width + kWindowClocks + kGuardClocks + a.coarse_delay -
                   uint32_t(b.pri_min()) - b.gate_delay;
  scale_for(b, kBuild == Build::W ? 4000.6 : 1000.6, 0.2);
  add_radial(b, 0.3, 0.2, 410.0);
  add_radial(b, kBuild == Build::W ? 4000.6 : 1000.6, 0.2, -250.0);
  add_radial(b, kBuild == Build::W ? 4000.2 : 1000.2, 0.2, -262.0);
  Scene late = b;
  late.scene_id = 0xB54;
  late.coarse_delay = b.coarse_delay - 1;

  CheckContext running;
  running.scene_active = true;
  running.active = a;
  env.expect_eq("model, B at the STEP limit", REASON_OK, uint64_t(check(encode(b), running)));
  env.expect_eq("model, B one clock short", REASON_STEP, uint64_t(check(encode(late), running)));

  const int b_pulses = 3;
  slow_tone(env, 1.0 / 256.0, 12000.0);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env, kManual, 7000);
  expect_reject(env, "one clock short of STEP", REASON_STEP, env.load_scene(late, kDescB), a.scene_id);
  env.expect_eq("scene B", REASON_OK, env.load_scene(b, kDescC));
  if (int64_t(env.input.size()) >= first) env.error("loads did not finish before the first trigger");

  // A's two pulses, then B's first trigger at the start of its accept window
  env.trigger.at_cycle(first, kTriggerOffsetPs, 6);
  env.trigger.at_cycle(first + a.pri, kTriggerOffsetPs, 6);
  const int64_t b_first = first + int64_t(a.pri) + b.pri_min();
  triggers(env, b_first, b_pulses, int(b.pri));
  finish(env, b, b_first, b_first + int64_t(b_pulses - 1) * b.pri);
  env.stimulus = nullptr;
  env.expect_eq("SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  const int64_t split = first + int64_t(a.pri) + 1000;
  std::vector<uint8_t> before(env.trigger_levels.begin(), env.trigger_levels.begin() + split);
  TriggerResult all = decide_triggers(before, trigger_config(a, first));
  TriggerConfig config = trigger_config(b, split);
  config.first_pulse = 2;
  config.first_cpi = 1;
  const int64_t disabled = b_first + int64_t(b_pulses) * b.pri - b.early - 40;
  std::vector<uint8_t> levels(env.trigger_levels.begin(),
                              env.trigger_levels.begin() +
                                  std::min<int64_t>(int64_t(env.trigger_levels.size()), disabled));
  TriggerResult two = decide_triggers(levels, config);
  all.pulses.insert(all.pulses.end(), two.pulses.begin(), two.pulses.end());
  if (all.pulses.size() != size_t(2 + b_pulses) || two.pulses.empty() || two.pulses[0].ref != b_first) {
    env.error("trigger plan does not give two pulses of A and B's first on its trigger");
    return;
  }
  auto plan = plan_of(
      all, [&](uint32_t p) { return p < 2 ? &a : &b; },
      [&](uint32_t p) { return p < 2 ? int64_t(p) : int64_t(p) - 2; });
  const std::string what = "shift 0 to shift " + std::to_string(kWideShift) + " at the STEP limit";
  SamplePathResult bit = check_bit_true(env, plan, what);
  check_double(env, plan, bit, what);
  const int64_t spacing = bit.marker_clocks[2] - bit.marker_clocks[1];
  std::printf("marker spacing across the swap %lld clocks (gate of A plus %lld)\n", (long long)spacing,
              (long long)(spacing - a.gate_width));
  env.expect_eq("marker spacing across the swap", a.gate_width + kWindowClocks + kGuardClocks, uint64_t(spacing));
}

// =============================================================================
// Clutter, noise, automatic AGC and M channel phases with the feature on
// =============================================================================

void test_busy(Env& env) {
  Scene s = probe_scene(0xF15, kWideShift, 9e9);
  s.cpi_len = 2;
  s.gate_width = 700;
  s.agc_init_shift = 16;
  s.agc_init_fine = 0x6000;
  s.chan_phase = {0, 9000, -12000, 30000};
  s.platform_vx = velocity_lsb(250.0);
  s.clutter_a1 = 19661;
  s.clutter_a2 = -8192;
  s.clutter_drive = 20000;
  s.clutter_seed = 0x5151;
  s.clutter_indep = 16384;
  s.clutter_phase = {0, 12000, 30000, 50000};
  s.noise_seed = 0x2323;
  s.noise_power = 400;
  for (int c = 0; c < kClutterCells; ++c) s.clutter_profile[size_t(c)] = uint16_t(4000 + 30 * c);
  scale_for(s, kBuild == Build::W ? 5200.75 : 1300.75, 0.15);

  // An extended target across the line of sight, whose scatterers share a
  // delay at rates that differ by a few m/s, and two points off the axis
  const double programmed = kBuild == Build::W ? 900.5 : 230.5;
  int t = add_point(s, programmed, 0.15, 0.3, 1.0, 0, velocity_lsb(-200.0));
  const double range = range_for(s, programmed);
  const double offsets[kMaxScatterers] = {-6.0, -2.0, 2.5, 6.5};
  TargetRec& target = s.target[t];
  target.scatterers = kMaxScatterers;
  double cx = double(target.x) * std::ldexp(1.0, -20);
  double cy = double(target.y) * std::ldexp(1.0, -20);
  for (int k = 0; k < kMaxScatterers; ++k) {
    ScatRec& sc = s.scat[t * kMaxScatterers + k];
    double x = cx + offsets[k] * cy / range;
    double y = cy - offsets[k] * cx / range;
    double pull = std::hypot(x, y) - range;
    x -= pull * x / range;
    y -= pull * y / range;
    sc.offset_x = int32_t(position_lsb(x - cx));
    sc.offset_y = int32_t(position_lsb(y - cy));
    sc.rcs_amp = 0xFFFF;
    sc.paths = 2;
  }
  add_point(s, kBuild == Build::W ? 2500.25 : 640.25, 0.15, -0.5, 1.0, velocity_lsb(100.0), velocity_lsb(380.0));
  add_point(s, kBuild == Build::W ? 5200.75 : 1300.75, 0.15, 0.8, 1.0, 0, velocity_lsb(-425.0));

  BtSet set = first_set(s);
  std::map<int, std::set<int32_t>> rates;
  for (size_t i = 0; i < set.contributions.size(); ++i) {
    if (set.kept[i]) rates[int(set.contributions[i].word.delay_int)].insert(set.contributions[i].word.beta);
  }
  size_t most = 0;
  for (const auto& item : rates) most = std::max(most, item.second.size());
  int shared = 0;
  for (const Slot& slot : set.set.slot) shared += slot.valid && (slot.b0[0].re != 0 || slot.b0[0].im != 0);
  std::printf("%zu contributions, at most %zu rates on one delay, %d slots with phase moments\n",
              set.contributions.size(), most, shared);
  if (most < 3 || shared == 0) env.error("stimulus: the extended target does not share a slot across rates");

  const uint32_t target_peak = 0x3000;
  const int pulses = 6;
  std::mt19937 rng(env.seed);
  env.converter.config.amplitude = 4000;
  bring_up(env);
  env.write(PRT_REG_AGC_TARGET, target_peak);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  const uint32_t control = kAutomatic | PRT_CTRL_CLUTTER_ENABLE | PRT_CTRL_NOISE_ENABLE;
  int64_t first = enable(env, control);
  triggers(env, first, pulses, int(s.pri));
  env.run(first + 2 * int64_t(s.pri) - 100 - int64_t(env.input.size()));
  env.converter.config.amplitude = 20000;
  env.run(first + 4 * int64_t(s.pri) - 100 - int64_t(env.input.size()));
  env.converter.config.amplitude = 9000;
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri, control);
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });

  PathSetting setting;
  setting.agc_automatic = true;
  setting.agc_target = target_peak;
  setting.clutter_enable = true;
  setting.noise_enable = true;
  SamplePathResult bit = check_bit_true(env, plan, "clutter, noise and AGC with the feature on", setting);
  check_double(env, plan, bit, "clutter, noise and AGC with the feature on", setting);

  std::set<std::pair<int, uint32_t>> gains;
  for (size_t i = 0; i < plan.size(); ++i) {
    if (!plan[i].event.cpi_first) continue;
    const Gain& g = bit.pulse_gains[i];
    gains.insert({g.shift, g.fine});
    for (const Record& rec : env.records) {
      if (record_field(rec, kCpiLsb, 16) != plan[i].event.cpi) continue;
      env.expect_eq("record gain_shift", uint64_t(g.shift), record_field(rec, kGainShiftLsb, 6));
      env.expect_eq("record gain_fine", g.fine, record_field(rec, kGainFineLsb, 16));
    }
  }
  env.expect_eq("records", 3, env.records.size());
  if (gains.size() < 2) env.error("stimulus does not step the gain");
}

// =============================================================================
// Envelope gate with the feature on
// =============================================================================

// First armed group whose envelope exceeds high, closed by width or by the
// first group below low after min_width, as the Ingress specification gives
void envelope_gate(const std::vector<AdcGroup>& input, int64_t armed, int arm, int width, int high, int low,
                   int min_width, PlanPulse& p) {
  auto envelope = [&](int64_t n) {
    int peak = 0;
    for (int l = 0; l < kLanes; ++l) {
      const AdcGroup& g = input[size_t(n)];
      bool valid = (g.valid >> l) & 1u;
      if (!valid || (kBuild == Build::W && g.valid != 0xF)) continue;
      peak = std::max(peak, std::max(std::abs(int(g.lane[l].re)), std::abs(int(g.lane[l].im))));
    }
    return peak;
  };
  p.envelope = true;
  int window = std::max(arm, 1);
  for (int64_t g = armed; g < armed + window && g < int64_t(input.size()); ++g) {
    if (envelope(g) <= high) continue;
    int j = 1;
    while (j < width && g + j < int64_t(input.size()) && !(j >= min_width && envelope(g + j) < low)) ++j;
    p.gate_start = g;
    p.gate_width = j;
    return;
  }
  p.gate_start = armed + window - 1;
  p.gate_width = 0;
}

void test_envelope(Env& env) {
  Scene s = probe_scene(0xF16, 8, 10e9);
  s.cpi_len = 5;
  s.arm_window = 600;
  s.gate_width = 500;
  scale_for(s, kBuild == Build::W ? 2600.3 : 650.3, 0.3);
  add_radial(s, kBuild == Build::W ? 310.6 : 80.6, 0.3, -425.0);
  add_radial(s, kBuild == Build::W ? 2600.3 : 650.3, 0.3, 330.0);
  const int pulses = 5;
  const int high = 12000;
  const int low = 6000;
  const int min_width = 32;

  bring_up(env);
  env.write(PRT_REG_ENV_HIGH, uint32_t(high));
  env.write(PRT_REG_ENV_LOW, uint32_t(low));
  env.write(PRT_REG_ENV_MIN_WIDTH, uint32_t(min_width));
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env, kManual | PRT_CTRL_GATE_ENVELOPE);
  triggers(env, first, pulses, int(s.pri));

  // A burst of a slow tone at a different place in each arming window: at
  // its first clock, in the middle, near its end, and one burst longer than
  // the gate
  const int64_t offsets[pulses] = {0, 250, 560, 40, 599};
  const int lengths[pulses] = {300, 200, 150, 700, 120};
  env.converter.config.amplitude = 3000;
  for (int k = 0; k < pulses; ++k) {
    int64_t burst = first + int64_t(k) * s.pri + s.gate_delay + offsets[k];
    env.run(burst - int64_t(env.input.size()));
    slow_tone(env, 1.0 / 300.0, 20000.0);
    env.run(lengths[k]);
    env.stimulus = nullptr;
  }
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri, kManual | PRT_CTRL_GATE_ENVELOPE);
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  for (PlanPulse& p : plan) {
    envelope_gate(env.input, p.event.ref + s.gate_delay, int(s.arm_window), int(s.gate_width), high, low, min_width,
                  p);
    std::printf("pulse %u: gate opens %lld clocks into the arming window for %d clocks\n", p.event.pulse,
                (long long)(p.gate_start - p.event.ref - s.gate_delay), p.gate_width);
  }
  SamplePathResult bit = check_bit_true(env, plan, "envelope gate with the feature on");
  check_double(env, plan, bit, "envelope gate with the feature on");
}

// =============================================================================
// Drain close in envelope mode while the rotator still counts
// =============================================================================

// A few delays of 64 equal full-scale contributions closing at the largest
// relative velocity, so that the rotated coefficients saturate in most
// segments while a pulse's count stays well below 65,535 (four delays in W,
// one in M)
void add_saturating(Scene& s, double first_delay) {
  s.path_ratio = 65535;
  s.platform_vy = kVelocityMax;
  const int delays = kBuild == Build::W ? 4 : 1;
  scale_for(s, first_delay + 51.0 * (delays - 1), 0.9);
  for (int k = 0; k < delays; ++k) {
    for (int j = 0; j < 2; ++j) {
      int t = add_point(s, first_delay + 51.0 * k, 0.9, 0.0, 1.0, 0, kVelocityMin);
      s.target[t].scatterers = kMaxScatterers;
      for (int sc = 0; sc < kMaxScatterers; ++sc) {
        s.scat[t * kMaxScatterers + sc].rcs_amp = 0xFFFF;
        s.scat[t * kMaxScatterers + sc].paths = kMaxPaths;
      }
    }
  }
}

// The envelope gate closes after a short burst while the rotator counts
// over the scene's gate_width, so its report of the last pulse comes long
// after the drain's idle count could close the record. The middle pulse
// has no burst, and its empty gate is still counted over gate_width.
void test_envelope_drain(Env& env) {
  Scene s = probe_scene(0xF17, kBinShiftMax, 10e9);
  s.cpi_len = 4;
  s.arm_window = 600;
  s.gate_width = 3000;
  s.pri = s.gate_delay + s.arm_window + s.gate_width + kWindowClocks + kGuardClocks + s.early + 56;
  add_saturating(s, 400.5);
  const int pulses = 3;
  const int missed = 1;
  const int high = 12000;
  const int low = 6000;
  const int min_width = 32;
  const int64_t burst_offset = 100;
  const int burst_clocks = 40;

  BtSet set = first_set(s);
  std::printf("%zu contributions, %d set saturations, %d rotated saturations in pulse 0\n", set.contributions.size(),
              set.counts.coef_saturations, set.rotator_saturations);
  if (set.rotator_saturations == 0 || 2 * set.rotator_saturations >= 65535) {
    env.error("stimulus: the rotated count must be nonzero and below the record's limit");
  }

  env.converter.config.amplitude = 3000;
  bring_up(env);
  env.write(PRT_REG_ENV_HIGH, uint32_t(high));
  env.write(PRT_REG_ENV_LOW, uint32_t(low));
  env.write(PRT_REG_ENV_MIN_WIDTH, uint32_t(min_width));
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  const uint32_t control = kManual | PRT_CTRL_GATE_ENVELOPE;
  int64_t first = enable(env, control);
  triggers(env, first, pulses, int(s.pri));
  for (int k = 0; k < pulses; ++k) {
    if (k == missed) continue;
    int64_t burst = first + int64_t(k) * s.pri + s.gate_delay + burst_offset;
    env.run(burst - int64_t(env.input.size()));
    tone(env);
    env.run(burst_clocks);
    env.stimulus = nullptr;
  }

  // Disable soon after the last gate has closed, so that the record closes
  // on the drain
  env.run(200);
  env.write(PRT_REG_CTRL, control & ~PRT_CTRL_ENABLE);
  const int64_t disabled = int64_t(env.input.size());
  env.run(s.gate_width + 3 * kWindowClocks);
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult r = decide_triggers(levels, trigger_config(s, first));
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  for (PlanPulse& p : plan) {
    envelope_gate(env.input, p.event.ref + s.gate_delay, int(s.arm_window), int(s.gate_width), high, low, min_width,
                  p);
    std::printf("pulse %u: gate opens %lld clocks into the arming window for %d clocks\n", p.event.pulse,
                (long long)(p.gate_start - p.event.ref - s.gate_delay), p.gate_width);
  }
  SamplePathResult bit = check_bit_true(env, plan, "drain in envelope mode with rotated saturations");

  std::vector<int> set_counts, rotated_counts;
  SceneBitTrue model(kBuild);
  for (const PlanPulse& p : plan) {
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    set_counts.push_back(model.compute(s, command).counts.coef_saturations);
    auto rotated = bit.rotator_saturations.find(p.event.pulse);
    rotated_counts.push_back(rotated == bit.rotator_saturations.end() ? 0 : rotated->second);
  }

  // The set of the next pulse of the same CPI can finish before the disable
  // flushes it. That pulse is never played, so the record leaves it out.
  if (!env.need_probes()) return;
  const int64_t extra_sets = int64_t(env.set_done_clocks.size()) - int64_t(plan.size());
  if (extra_sets < 0 || extra_sets > 1) env.error("finished sets: " + std::to_string(env.set_done_clocks.size()));
  if (extra_sets == 1) {
    PulseCommand command;
    command.pulse = uint32_t(pulses);
    std::printf("set of pulse %d finished before the flush: %d set saturations, not in the record\n", pulses,
                model.compute(s, command).counts.coef_saturations);
  }
  env.expect_eq("records", 1, env.records.size());
  if (env.records.empty()) return;
  const Record& rec = env.records.front();
  const uint64_t seen = record_field(rec, kCoefSatLsb, 16);
  const uint32_t expected = record_coef_saturations(set_counts, rotated_counts);
  std::printf("record in clock %lld, %lld clocks after the disable: coef_saturations %llu, model %u\n",
              (long long)rec.cycle, (long long)(rec.cycle - disabled), (unsigned long long)seen, expected);
  for (size_t i = 0; i < set_counts.size(); ++i) {
    std::printf("  set %zu: %d set saturations, %d rotated saturations\n", i, set_counts[i], rotated_counts[i]);
  }
  env.expect_eq("record coef_saturations after the drain", expected, seen);
  env.expect_eq("record pulses", uint64_t(pulses), record_field(rec, 167, 11));
  env.expect_eq("record broken", 1, record_field(rec, 166, 1));
  env.expect_eq("ENV_MISSING", 1, counter(env, PRT_CNT_ENV_MISSING));
  if (rotated_counts[size_t(missed)] == 0) env.error("stimulus: the missed gate counts no rotated saturation");
}

// =============================================================================
// Rotated saturations across a swap to a scene of another gate width
// =============================================================================

// The pending scene becomes active at the strobe that starts the set of the
// next CPI, before the last pulse of the old scene plays, so that pulse must
// still count over the old gate_width. With still_after the new scene has
// the feature off, so its sets take the release 1.0 path.
void swap_saturation(Env& env, bool still_after) {
  Scene a = probe_scene(0xA57, kBinShiftMax, 10e9);
  a.cpi_len = 1;
  a.gate_width = 3000;
  a.pri = a.gate_delay + a.gate_width + kWindowClocks + kGuardClocks + a.early + 56;
  add_saturating(a, 300.5);
  Scene b = probe_scene(0xB57, kBinShiftMax, 10e9);
  b.cpi_len = 1;
  b.gate_width = 1000;
  b.coarse_delay = a.gate_delay + a.gate_width + kWindowClocks + kGuardClocks - uint32_t(b.pri_min()) -
                   b.gate_delay + 12;
  add_saturating(b, 600.5);
  if (still_after) {
    b.scene_id = 0xB58;
    b.doppler_enable = false;
    b.rate_bin_shift = 0;
  }
  CheckContext running;
  running.scene_active = true;
  running.active = a;
  env.expect_eq("model, B after A", REASON_OK, uint64_t(check(encode(b), running)));

  const int a_pulses = 2;
  const int b_pulses = 2;
  tone(env);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env);
  env.trigger.at_cycle(first, kTriggerOffsetPs, 6);
  env.trigger.at_cycle(first + a.pri, kTriggerOffsetPs, 6);
  const int64_t b_first = first + int64_t(a.pri) + b.pri_min();
  triggers(env, b_first, b_pulses, int(b.pri));
  env.run(first + 100 - int64_t(env.input.size()));
  env.expect_eq("scene B", REASON_OK, env.load_scene(b, kDescB));
  if (int64_t(env.input.size()) >= first + int64_t(a.pri)) env.error("scene B was not pending before pulse 1");
  finish(env, b, b_first, b_first + int64_t(b_pulses - 1) * b.pri);
  env.stimulus = nullptr;
  env.expect_eq("SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  const int64_t split = first + int64_t(a.pri) + 1000;
  std::vector<uint8_t> before(env.trigger_levels.begin(), env.trigger_levels.begin() + split);
  TriggerResult all = decide_triggers(before, trigger_config(a, first));
  TriggerConfig config = trigger_config(b, split);
  config.first_pulse = a_pulses;
  config.first_cpi = a_pulses;
  const int64_t disabled = b_first + int64_t(b_pulses) * b.pri - b.early - 40;
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult tail = decide_triggers(levels, config);
  all.pulses.insert(all.pulses.end(), tail.pulses.begin(), tail.pulses.end());
  if (all.pulses.size() != size_t(a_pulses + b_pulses) || tail.pulses.empty() || tail.pulses[0].ref != b_first) {
    env.error("trigger plan does not give two pulses of A and two of B");
    return;
  }
  auto plan = plan_of(
      all, [&](uint32_t p) { return p < uint32_t(a_pulses) ? &a : &b; },
      [&](uint32_t p) { return p < uint32_t(a_pulses) ? int64_t(p) : int64_t(p) - a_pulses; });
  SamplePathResult bit = check_bit_true(env, plan, "rotated saturations across a swap of gate width");

  // One record per pulse, each with its own set and rotated counts
  SceneBitTrue model_a(kBuild);
  SceneBitTrue model_b(kBuild);
  env.expect_eq("records", uint64_t(a_pulses + b_pulses), env.records.size());
  for (const PlanPulse& p : plan) {
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    BtSet pulse_set = (p.scene == &a ? model_a : model_b).compute(*p.scene, command);
    auto rotated = bit.rotator_saturations.find(p.event.pulse);
    int rotated_count = rotated == bit.rotator_saturations.end() ? 0 : rotated->second;
    uint32_t expected = record_coef_saturations({pulse_set.counts.coef_saturations}, {rotated_count});
    std::printf("pulse %u (scene %X, gate %u): %d set saturations, %d rotated saturations\n", p.event.pulse,
                p.scene->scene_id, p.scene->gate_width, pulse_set.counts.coef_saturations, rotated_count);
    bool found = false;
    for (const Record& rec : env.records) {
      if (record_field(rec, kCpiLsb, 16) != p.event.cpi) continue;
      found = true;
      uint64_t seen = record_field(rec, kCoefSatLsb, 16);
      std::printf("  record of CPI %u: coef_saturations %llu, model %u\n", p.event.cpi, (unsigned long long)seen,
                  expected);
      env.expect_eq("coef_saturations of CPI " + std::to_string(p.event.cpi), expected, seen);
    }
    if (!found) env.error("no record of CPI " + std::to_string(p.event.cpi));
    if (still_after && p.scene == &b && rotated_count != 0) env.error("rotated saturations with the feature off");
  }
}

void test_swap_saturation(Env& env) { swap_saturation(env, false); }
void test_swap_to_still(Env& env) { swap_saturation(env, true); }

// =============================================================================
// Rotator products at the longest local time
// =============================================================================

// The largest rates at the largest carrier and shift 16 over the longest
// gate, so that beta_ref times m2 and the moment products use their full
// widths; a W segment then turns by about 8 degrees, beyond the accuracy
// that the targets assume, so only the bit-true model is compared
void test_long_products(Env& env) {
  Scene s = probe_scene(0xF18, kBinShiftMax, 40e9);
  s.k_phase = kPhaseScaleMax;
  s.pri = 38400;
  s.cpi_len = 1;
  s.gate_width = s.pri - s.early - s.gate_delay - kWindowClocks - kGuardClocks;
  s.platform_vx = kVelocityMax;
  s.platform_vy = kVelocityMax;
  const double far = kBuild == Build::W ? 4000.6 : 1000.6;
  scale_for(s, far, 0.3);
  add_point(s, 40.3, 0.3, 1.0, 1.0, kVelocityMin, kVelocityMin);
  add_point(s, far, 0.3, -1.0, -1.0, kVelocityMin, kVelocityMin);

  // Two scatterers at one position and nearly one rate share a slot
  const double shared = kBuild == Build::W ? 2000.2 : 500.2;
  add_point(s, shared, 0.3, 0.0, 1.0, kVelocityMin, kVelocityMin);
  add_point(s, shared, 0.3, 0.0, 1.0, kVelocityMin, kVelocityMin + 1000);
  const int pulses = 1;

  BtSet set = first_set(s);
  int used = 0;
  double largest_product = 0.0;
  const double m2_max = 2.0 * spc() * (double(s.gate_width) + kWindowClocks);
  for (const Slot& slot : set.set.slot) {
    if (!slot.valid) continue;
    ++used;
    largest_product = std::max(largest_product, std::fabs(double(slot.beta_ref)) * (m2_max - 2.0 * slot.delay));
  }
  std::printf("%zu contributions in %d slots, largest beta_ref times m2 2^%.2f\n", set.contributions.size(), used,
              std::log2(largest_product));
  if (set.contributions.size() != 4 || used != 3) env.error("stimulus: two scatterers must share a slot");

  tone(env);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(s.pri));
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri);
  env.stimulus = nullptr;
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  auto plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = check_bit_true(env, plan, "rotator products at the longest local time");

  std::vector<int> set_counts{set.counts.coef_saturations};
  std::vector<int> rotated_counts{bit.rotator_saturations.empty() ? 0 : bit.rotator_saturations.begin()->second};
  env.expect_eq("records", 1, env.records.size());
  if (!env.records.empty()) {
    env.expect_eq("record coef_saturations", record_coef_saturations(set_counts, rotated_counts),
                  record_field(env.records.front(), kCoefSatLsb, 16));
  }
}

// =============================================================================
// Re-enable with a silent input: the rotator report not cut short
// =============================================================================

// With no input the window memory stays clear, but the drain still ends only
// once the last window has left the output (Interface specification,
// section 5.2). The block is enabled again as soon as it is idle and the
// next trigger comes 1,500 clocks later, so the next marker comes at least
// G + 2,064 clocks after the last one and the rotator of the last pulse
// reports its whole gate. Saturating taps near the largest delay count up to
// the end of the gate.
void test_quick_rearm(Env& env) {
  if (!env.need_probes()) return;
  Scene s = probe_scene(0xF19, kBinShiftMax, 10e9);
  s.cpi_len = 1;
  s.gate_width = 3000;
  s.pri = s.gate_delay + s.gate_width + kWindowClocks + kGuardClocks + s.early + 56;
  add_saturating(s, kBuild == Build::W ? 7800.5 : 1990.5);
  add_radial(s, kBuild == Build::W ? 8300.5 : 2100.5, 0.1, 0.0);
  const int64_t rearm_trigger = 1500;

  env.converter.config.amplitude = 0;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  env.trigger.at_cycle(first, kTriggerOffsetPs, 6);
  env.run(first + 300 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  const int64_t disabled = int64_t(env.input.size());
  if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 20000)) {
    env.error("block not idle after the disable");
  }
  int64_t second = enable(env, kManual, rearm_trigger);
  env.trigger.at_cycle(second, kTriggerOffsetPs, 6);
  finish(env, s, second, second);

  std::vector<uint8_t> before(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult all = decide_triggers(before, trigger_config(s, first));
  TriggerConfig config = trigger_config(s, second);
  config.first_pulse = 1;
  config.first_cpi = 1;
  const int64_t end = second + int64_t(s.pri) - s.early - 40;
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + end);
  TriggerResult tail = decide_triggers(levels, config);
  all.pulses.insert(all.pulses.end(), tail.pulses.begin(), tail.pulses.end());
  if (all.pulses.size() != 2 || all.pulses[1].ref != second) {
    env.error("trigger plan does not give one pulse on each trigger");
    return;
  }
  auto plan = plan_of(all, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = check_bit_true(env, plan, "re-enable with a silent input");

  const int64_t spacing = bit.marker_clocks[1] - bit.marker_clocks[0];
  std::printf("markers %lld clocks apart, G + 2,064 is %u\n", (long long)spacing, s.gate_width + 2064);
  if (spacing < int64_t(s.gate_width) + 2064) {
    env.error("the second marker cuts the first pulse short after a drain");
  }

  SceneBitTrue model(kBuild);
  std::vector<uint32_t> expected;
  int lost = 0;
  int full_first = 0;
  for (size_t k = 0; k < plan.size(); ++k) {
    PulseCommand command;
    command.pulse = plan[k].event.pulse;
    command.cpi_first = true;
    command.scene_first = k == 0;
    BtSet pulse_set = model.compute(s, command);
    int full = pulse_set.rotator_saturations;
    auto rotated = bit.rotator_saturations.find(plan[k].event.pulse);
    int played = rotated == bit.rotator_saturations.end() ? 0 : rotated->second;
    if (k == 0) {
      lost = full - played;
      full_first = full;
    }
    if (k == 1 && played != full) env.error("model: pulse 1 is not counted over its whole gate");
    expected.push_back(record_coef_saturations({pulse_set.counts.coef_saturations}, {played}));
    std::printf("pulse %u: %d set saturations, %d rotated saturations over the gate, %d written before the "
                "next load\n",
                plan[k].event.pulse, pulse_set.counts.coef_saturations, full, played);
  }
  if (lost != 0) env.error("the first pulse loses " + std::to_string(lost) + " rotated saturations");
  if (full_first <= 0) env.error("stimulus: the first pulse counts no rotated saturation");
  // The set of pulse 1 is computed after the strobe of pulse 0, flushed by
  // the disable, and computed again by the priming after the enable; the
  // record of CPI 1 holds the header counts of the set that was played
  std::printf("sets finished: %zu, at clocks", env.set_done_clocks.size());
  for (int64_t c : env.set_done_clocks) std::printf(" %lld", (long long)c);
  std::printf(" (disable at %lld, enable at %lld)\n", (long long)disabled, (long long)(second - rearm_trigger));
  env.expect_eq("records", 2, env.records.size());
  for (const Record& rec : env.records) {
    uint64_t cpi = record_field(rec, kCpiLsb, 16);
    if (cpi > 1) {
      env.error("record of CPI " + std::to_string(cpi));
      continue;
    }
    uint64_t seen = record_field(rec, kCoefSatLsb, 16);
    uint64_t dropped = record_field(rec, kDroppedLsb, 16);
    std::printf("record of CPI %llu: coef_saturations %llu, expected %u; dropped %llu, expected 1\n",
                (unsigned long long)cpi, (unsigned long long)seen, expected[size_t(cpi)],
                (unsigned long long)dropped);
    env.expect_eq("coef_saturations of CPI " + std::to_string(cpi), expected[size_t(cpi)], seen);
    env.expect_eq("dropped of CPI " + std::to_string(cpi), 1, dropped);
  }
}

// =============================================================================
// Disable in the last pulse of a CPI and enable again
// =============================================================================

// The set of the next CPI's first pulse is computed at the strobe of the
// last pulse and flushed by the disable, and the enable primes the same
// pulse and CPI again. Each record must count the drop of each played pulse
// once.
void test_rearm_cpi(Env& env) {
  if (!env.need_probes()) return;
  Scene s = probe_scene(0xF1A, 8, 10e9);
  s.cpi_len = 2;
  s.gate_width = 600;
  scale_for(s, kBuild == Build::W ? 8300.5 : 2100.5, 0.1);
  add_radial(s, kBuild == Build::W ? 900.3 : 230.3, 0.1, -300.0);
  add_radial(s, kBuild == Build::W ? 8300.5 : 2100.5, 0.1, 0.0);
  const int per_run = 2;

  tone(env);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, per_run, int(s.pri));
  env.run(first + int64_t(s.pri) + 300 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  const int64_t disabled = int64_t(env.input.size());
  if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 20000)) {
    env.error("block not idle after the disable");
  }
  int64_t second = enable(env);
  triggers(env, second, per_run, int(s.pri));
  finish(env, s, second, second + int64_t(per_run - 1) * s.pri);
  env.stimulus = nullptr;

  std::vector<uint8_t> before(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult all = decide_triggers(before, trigger_config(s, first));
  TriggerConfig config = trigger_config(s, second);
  config.first_pulse = per_run;
  config.first_cpi = 1;
  const int64_t end = second + int64_t(per_run) * s.pri - s.early - 40;
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + end);
  TriggerResult tail = decide_triggers(levels, config);
  all.pulses.insert(all.pulses.end(), tail.pulses.begin(), tail.pulses.end());
  env.expect_eq("pulses", uint64_t(2 * per_run), all.pulses.size());
  auto plan = plan_of(all, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = check_bit_true(env, plan, "disable in the last pulse of a CPI");

  BtSet set = first_set(s);
  std::printf("%zu contributions, %d dropped per set; sets finished: %zu\n", set.contributions.size(),
              set.counts.dropped, env.set_done_clocks.size());
  if (set.counts.dropped != 1) env.error("stimulus: one contribution must be dropped");
  env.expect_eq("records", 2, env.records.size());
  for (const Record& rec : env.records) {
    uint64_t cpi = record_field(rec, kCpiLsb, 16);
    uint64_t dropped = record_field(rec, kDroppedLsb, 16);
    std::printf("record of CPI %llu: dropped %llu, expected %d\n", (unsigned long long)cpi,
                (unsigned long long)dropped, per_run);
    env.expect_eq("dropped of CPI " + std::to_string(cpi), uint64_t(per_run), dropped);
  }
}

// =============================================================================
// Loss of lock with one pulse per CPI
// =============================================================================

// Triggers stop after pulse 2, pulses 3 and 4 come from the flywheel and
// the third missing trigger loses lock. The set of pulse 5 is computed at
// the strobe of pulse 4 and flushed by the drain, and the block primes
// pulse 5 again at once. Each record must count the drop of its pulse once.
void test_lock_rearm(Env& env) {
  if (!env.need_probes()) return;
  Scene s = probe_scene(0xF1B, 8, 10e9);
  s.cpi_len = 1;
  s.gate_width = 600;
  scale_for(s, kBuild == Build::W ? 8300.5 : 2100.5, 0.1);
  add_radial(s, kBuild == Build::W ? 900.3 : 230.3, 0.1, -300.0);
  add_radial(s, kBuild == Build::W ? 8300.5 : 2100.5, 0.1, 0.0);
  const int before_loss = 3;
  const int after_loss = 2;
  const int64_t resume_after = 12000;
  const int64_t rearm_clocks = 6000;

  tone(env);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, before_loss, int(s.pri));
  const int64_t lost = first + int64_t(before_loss + 2) * s.pri + s.late;
  const int64_t resume = lost + resume_after;
  triggers(env, resume, after_loss, int(s.pri));
  finish(env, s, first, resume + int64_t(after_loss - 1) * s.pri);
  env.stimulus = nullptr;

  TriggerConfig config = trigger_config(s, first);
  config.rearm_clocks = rearm_clocks;
  const int64_t end = resume + int64_t(after_loss) * s.pri - s.early - 40;
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + end);
  TriggerResult all = decide_triggers(levels, config);
  env.expect_eq("lock lost", 1, uint64_t(all.lock_lost));
  env.expect_eq("pulses", uint64_t(before_loss + 2 + after_loss), all.pulses.size());
  auto plan = plan_of(all, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = check_bit_true(env, plan, "loss of lock with one pulse per CPI");

  std::printf("sets finished: %zu, records: %zu\n", env.set_done_clocks.size(), env.records.size());
  env.expect_eq("records", all.pulses.size(), env.records.size());
  for (const Record& rec : env.records) {
    uint64_t cpi = record_field(rec, kCpiLsb, 16);
    uint64_t dropped = record_field(rec, kDroppedLsb, 16);
    std::printf("record of CPI %llu: dropped %llu, expected 1\n", (unsigned long long)cpi,
                (unsigned long long)dropped);
    env.expect_eq("dropped of CPI " + std::to_string(cpi), 1, dropped);
  }
}

Register r1("doppler_probe_shift_range", test_shift_range);
Register r2("doppler_probe_rate_limits", test_rate_limits);
Register r3("doppler_probe_drift", test_drift);
Register r4("doppler_probe_long_gate", test_long_gate);
Register r5("doppler_probe_moments", test_moments);
Register r6("doppler_probe_step_swap", test_step_swap);
Register r7("doppler_probe_busy", test_busy);
Register r8("doppler_probe_envelope", test_envelope);
Register r9("doppler_probe_envelope_drain", test_envelope_drain);
Register r10("doppler_probe_swap_saturation", test_swap_saturation);
Register r11("doppler_probe_long_products", test_long_products);
Register r12("doppler_probe_quick_rearm", test_quick_rearm);
Register r13("doppler_probe_swap_to_still", test_swap_to_still);
Register r14("doppler_probe_rearm_cpi", test_rearm_cpi);
Register r15("doppler_probe_lock_rearm", test_lock_rearm);

}  // namespace
}  // namespace tb
