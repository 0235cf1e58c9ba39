// =============================================================================
// tb_doppler.cpp : top-level tests of intra-pulse Doppler
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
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
constexpr uint64_t kDescB = 0x0040000;
constexpr uint64_t kDescC = 0x0070000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
// Every scene here has D = 0, so a window of zeros and the first set are
// ready well within this delay of the enable
constexpr int kFirstTriggerDelay = 4500;
constexpr double kTriggerOffsetPs = 700.0;
const Gain kUnity{17, 0x8000};

// First trigger clock of the current run, from which periodic input counts
int64_t run_origin = 0;

constexpr double kCarrierHz = 10e9;
constexpr double kFastSpeed = 425.0;
constexpr double kPlatformSpeed = 250.0;
constexpr int16_t kToneLevel = 16000;

// Widest recommended rate bin shift of each build
constexpr int kWideShift = PRT_BUILD ? 16 : 14;

// Bounds of the figures that these tests measure
constexpr double kPhaseRmsLimitDeg = 0.05;
constexpr double kStepLimitTurns = 1e-4;
constexpr double kRateLimitRelative = 1e-3;
constexpr double kDoubleTolerance = 0.01;

// =============================================================================
// Scenes
// =============================================================================

int spc() { return samples_per_clock(kBuild); }
double sample_rate() { return kClockHz * spc(); }
double samples_per_metre() { return 2.0 * sample_rate() / kLightSpeed; }
int32_t velocity_lsb(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }
double velocity_mps(int32_t lsb) { return double(lsb) * kClockHz * std::ldexp(1.0, -40); }
double metres(int64_t lsb) { return double(lsb) * std::ldexp(1.0, -20); }
int64_t position_lsb(double m) { return std::llround(m * std::ldexp(1.0, 20)); }
double carrier_of(const Scene& s) { return double(s.k_phase) * kLightSpeed * std::ldexp(1.0, -33); }

// Phase rate in LSB of 2^-34 turn per sample at a range rate, in double
double beta_lsb(const Scene& s, double range_rate_mps) {
  return 2.0 * carrier_of(s) * range_rate_mps / (kLightSpeed * sample_rate()) * std::ldexp(1.0, 34);
}

// Range rate that puts beta at position (in bins) of the scene's rate bins
double rate_at_bin(const Scene& s, double position) {
  return position * std::ldexp(1.0, int(s.rate_bin_shift)) / beta_lsb(s, 1.0);
}

Scene doppler_scene(uint32_t id, int shift) {
  Scene s;
  s.scene_id = id;
  s.pri = 3840;
  s.cpi_len = 8;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = 1600;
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

// A point target on the +y axis at a programmed delay, moving along the line
// of sight. The first target sets the amplitude scale so that its echo is
// near fraction of full scale, and later ones are scaled to the same level.
int add_target(Scene& s, double programmed, double fraction, double radial_mps) {
  int64_t y = position_lsb(range_for(s, programmed));
  double range = metres(y);
  if (s.amp_scale == 0) {
    double scale = fraction * 131072.0 * range * range / std::ldexp(1.0, 27);
    s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
  }
  double reference = std::sqrt(double(s.amp_scale) * std::ldexp(1.0, 27) / (fraction * 131072.0));
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].y = y;
  s.target[t].vy = velocity_lsb(radial_mps);
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp = uint32_t(std::max(1.0, std::min(65535.0, std::round(65535.0 * range * range /
                                                                               (reference * reference)))));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
  return t;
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

// Enables and returns the clock of the first trigger
int64_t enable(Env& env, int64_t delay = kFirstTriggerDelay) {
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  run_origin = int64_t(env.input.size()) + delay;
  return run_origin;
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

// A tone of one level on every lane
void tone(Env& env) {
  env.stimulus = [](int64_t, AdcGroup& g) {
    for (auto& lane : g.lane) lane = {kToneLevel, 0};
  };
}

// Random samples that depend on the clock from the first trigger modulo
// period alone, so two runs see the same input in every pulse
void periodic_noise(Env& env, int period, uint32_t seed) {
  env.stimulus = [period, seed](int64_t clock, AdcGroup& g) {
    int64_t phase = ((clock - run_origin) % period + period) % period;
    std::mt19937 rng(seed * 2654435761u + uint32_t(phase));
    std::uniform_int_distribution<int> sample(-12000, 12000);
    for (auto& lane : g.lane) lane = {int16_t(sample(rng)), int16_t(sample(rng))};
  };
}

struct Run {
  std::vector<PlanPulse> plan;
  SamplePathResult bit;
  SamplePathResult dbl;
  double nrmse = 0.0;
};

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

// Every output clock against the bit-true model, and the echo against the
// double model on the contributions that the bit-true sets kept
void check_models(Env& env, Run& run, const std::string& what) {
  run.bit = expected_output(env.input, run.plan, Mode::BitTrue, kUnity);
  env.compare(run.bit, 0, int64_t(env.output.size()), what + ", bit-true");
  PathSetting kept;
  kept.kept_from_bit_true = true;
  run.dbl = expected_output(env.input, run.plan, Mode::Double, kUnity, kept);
  run.nrmse = env.compare_double(run.dbl, 0, int64_t(env.output.size()), kDoubleTolerance, what);
  std::printf("%s: NRMSE %.5f %% against the double model\n", what.c_str(), 100.0 * run.nrmse);
}

// Runs past the last trigger and disables before the flywheel would add a
// pulse, then lets the last window leave; returns the pulses decided
TriggerResult finish(Env& env, const Scene& s, int64_t first, int64_t last_trigger) {
  env.run(last_trigger + 1000 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  const int64_t disabled = int64_t(env.input.size());
  env.run(last_trigger + int64_t(s.coarse_delay) + 5000 - int64_t(env.input.size()));
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  return decide_triggers(levels, trigger_config(s, first));
}

// One scene from reset: load, enable, trigger and compare with the models
Run run_scene(Env& env, const Scene& s, int pulses, const std::string& what) {
  bring_up(env);
  env.expect_eq(what + ", scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(s.pri));
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri);

  Run run;
  env.expect_eq(what + ", pulses", uint64_t(pulses), r.pulses.size());
  run.plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  check_models(env, run, what);
  return run;
}

// Output sample j of channel c in the window that starts at a marker clock
std::complex<double> window_sample(const Env& env, int64_t marker, int64_t j, int c) {
  int64_t clock = marker + j / spc();
  int lane = spc() > 1 ? int(j % spc()) : c;
  if (clock < 0 || clock >= int64_t(env.output.size())) return 0.0;
  const Cplx16& v = env.output[size_t(clock)].dac.lane[size_t(lane)];
  return {double(v.re), double(v.im)};
}

std::complex<double> expected_sample(const SamplePathResult& r, int64_t marker, int64_t j, int c) {
  int64_t clock = marker + j / spc();
  int lane = spc() > 1 ? int(j % spc()) : c;
  if (clock < 0 || clock >= int64_t(r.out_double.size())) return 0.0;
  return r.out_double[size_t(clock)][size_t(lane)];
}

std::vector<int64_t> output_markers(const Env& env) {
  std::vector<int64_t> markers;
  for (size_t m = 0; m < env.output.size(); ++m) {
    if (env.output[m].dac.pulse_marker) markers.push_back(int64_t(m));
  }
  return markers;
}

double wrap_turns(double turns) { return turns - std::round(turns); }

// =============================================================================
// Purely radial target: phase slope times PRI equals the pulse step
// =============================================================================

void test_radial(Env& env) {
  Scene s = doppler_scene(0xD1, 0);
  const double programmed = 137.4;
  add_target(s, programmed, 0.3, -kFastSpeed);
  const int pulses = 4;
  tone(env);
  Run run = run_scene(env, s, pulses, "radial target");
  env.stimulus = nullptr;

  std::vector<int64_t> markers = output_markers(env);
  if (int(markers.size()) != pulses) {
    env.error("markers at the output: " + std::to_string(markers.size()));
    return;
  }
  const int d = int(std::floor(programmed));
  const int64_t from = d + 2 + 4 * spc();
  const int64_t to = int64_t(s.gate_width) * spc() + d - 4 * spc();
  const double rate = velocity_mps(s.target[0].vy);
  const double beta_expected = beta_lsb(s, rate) * std::ldexp(1.0, -34);

  for (int c = 0; c < channels(kBuild); ++c) {
    for (int k = 0; k + 1 < pulses; ++k) {
      // Slope within pulse k: least squares on the unwrapped phase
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
      double slope = (count * sum_jp - sum_j * sum_p) / (count * sum_jj - sum_j * sum_j);
      double beta = -slope;

      // Step to pulse k + 1 at the same window samples
      std::complex<double> cross = 0.0;
      for (int64_t j = from; j < to; ++j) {
        cross += window_sample(env, markers[size_t(k + 1)], j, c) *
                 std::conj(window_sample(env, markers[size_t(k)], j, c));
      }
      double step = -std::arg(cross) / (2.0 * M_PI);
      double pri_samples = double(run.plan[size_t(k + 1)].event.ref - run.plan[size_t(k)].event.ref) * spc();
      double mismatch = wrap_turns(beta * pri_samples - step);
      std::printf("radial channel %d pulse %d: beta %.6e turn per sample (expected %.6e), beta x PRI %.6f turn, "
                  "step %.6f turn, difference %.2e turn (limit %.0e)\n",
                  c, k, beta, beta_expected, wrap_turns(beta * pri_samples), step, mismatch, kStepLimitTurns);
      if (std::fabs(mismatch) > kStepLimitTurns) env.error("phase slope times PRI differs from the pulse step");
      if (std::fabs(beta / beta_expected - 1.0) > kRateLimitRelative) {
        env.error("phase slope within the pulse differs from the range rate");
      }
    }
  }
}

// =============================================================================
// d = 0 at the largest reference rate: the first samples after the switch
// =============================================================================

void test_d0(Env& env) {
  Scene s = doppler_scene(0xD2, 0);
  add_target(s, 0.35, 0.3, -kFastSpeed);
  const int pulses = 3;
  tone(env);
  Run run = run_scene(env, s, pulses, "d = 0 at 425 m/s");
  env.stimulus = nullptr;

  // Per-sample phase against the double model: the first 16 clocks of each
  // window, where the rotator fills after the switch, and the whole echo
  const std::vector<int64_t>& markers = run.bit.marker_clocks;
  const int64_t first_span = 16 * spc();
  const int64_t span = int64_t(s.gate_width) * spc();
  double early_sum = 0.0, all_sum = 0.0, worst = 0.0;
  int early_count = 0, all_count = 0;
  for (int64_t marker : markers) {
    for (int c = 0; c < channels(kBuild); ++c) {
      for (int64_t j = 0; j < span; ++j) {
        std::complex<double> want = expected_sample(run.dbl, marker, j, c);
        if (std::abs(want) < 1000.0) continue;
        double degrees = std::arg(window_sample(env, marker, j, c) * std::conj(want)) * 180.0 / M_PI;
        all_sum += degrees * degrees;
        ++all_count;
        worst = std::max(worst, std::fabs(degrees));
        if (j < first_span) {
          early_sum += degrees * degrees;
          ++early_count;
        }
      }
    }
  }
  double early_rms = early_count ? std::sqrt(early_sum / early_count) : 0.0;
  double all_rms = all_count ? std::sqrt(all_sum / all_count) : 0.0;
  std::printf("d = 0: phase error per sample against the double model %.4f deg RMS over the first 16 clocks "
              "(%d samples), %.4f deg RMS over the echo (%d samples), %.4f deg worst (limit %.2f deg RMS)\n",
              early_rms, early_count, all_rms, all_count, worst, kPhaseRmsLimitDeg);
  if (early_count < int(markers.size()) * channels(kBuild) * int(first_span) / 2) {
    env.error("too few echo samples at the start of the window");
  }
  if (early_rms > kPhaseRmsLimitDeg) env.error("phase error at the start of the window above the limit");
  if (all_rms > kPhaseRmsLimitDeg) env.error("phase error over the window above the limit");

  // The first output clock of every window carries the echo
  for (int64_t marker : markers) {
    if (std::abs(window_sample(env, marker, 0, 0)) < 100.0 && std::abs(window_sample(env, marker, 1, 0)) < 100.0) {
      env.error("no echo in the first clock of the window at clock " + std::to_string(marker));
    }
  }
}

// =============================================================================
// Extended targets: scatterers in one range sample at different rates
// =============================================================================

// Three targets of four scatterers on a circle round the platform, which
// flies across them, so that each target's scatterers share a range sample
// and differ in range rate by up to about 35 m/s
Scene extended_scene(uint32_t id, int shift) {
  Scene s = doppler_scene(id, shift);
  s.cpi_len = 4;
  s.platform_vx = velocity_lsb(kPlatformSpeed);
  const double base = kBuild == Build::W ? 736.5 : 184.5;
  const double offsets[kMaxScatterers] = {-7.0, -2.3, 2.6, 7.3};
  const double target_rates[3] = {0.0, 4.0, -6.0};
  s.amp_scale = 0;
  for (int t = 0; t < 3; ++t) {
    double range = range_for(s, base + 23.0 * t);
    add_target(s, base + 23.0 * t, 0.08, target_rates[t]);
    TargetRec& r = s.target[t];
    r.y = position_lsb(range - 0.2);
    r.scatterers = kMaxScatterers;
    r.rcs_amp = 0xFFFF;
    for (int k = 0; k < kMaxScatterers; ++k) {
      ScatRec& sc = s.scat[t * kMaxScatterers + k];
      double x = offsets[k];
      sc.offset_x = int32_t(position_lsb(x));
      sc.offset_y = int32_t(position_lsb(std::sqrt(range * range - x * x)) - r.y);
      sc.rcs_amp = 0xFFFF;
      sc.paths = 1;
    }
  }
  return s;
}

// Sum of the magnitudes of the contributions that the set of the first pulse
// kept, in units of full scale
double kept_magnitude(const Scene& s) {
  SceneBitTrue model(kBuild);
  PulseCommand command;
  command.cpi_first = true;
  command.scene_first = true;
  BtSet set = model.compute(s, command);
  double sum = 0.0;
  for (size_t i = 0; i < set.contributions.size(); ++i) {
    if (!set.kept[i]) continue;
    const ContribWord& w = set.contributions[i].word;
    sum += std::hypot(double(w.re[0]), double(w.im[0])) / 131072.0;
  }
  int used = 0;
  for (const Slot& slot : set.set.slot) used += slot.valid;
  std::printf("shift %u: %zu contributions, %d slots\n", s.rate_bin_shift, set.contributions.size(), used);
  return sum;
}

void test_extended(Env& env) {
  Scene exact = extended_scene(0xD3, 0);
  Scene wide = extended_scene(0xD4, kWideShift);
  const int pulses = 2;
  tone(env);
  Run a = run_scene(env, exact, pulses, "extended targets, bin shift 0");
  std::vector<std::complex<double>> first;
  std::vector<int64_t> markers_a = output_markers(env);
  const int64_t span = std::min<int64_t>(kWindowClocks * spc(), int64_t(exact.gate_width) * spc() + 1000);
  for (int64_t marker : markers_a) {
    for (int64_t j = 0; j < span; ++j) first.push_back(window_sample(env, marker, j, 0));
  }
  Run b = run_scene(env, wide, pulses, "extended targets, bin shift " + std::to_string(kWideShift));
  env.stimulus = nullptr;
  std::vector<int64_t> markers_b = output_markers(env);
  if (markers_a.size() != size_t(pulses) || markers_b.size() != size_t(pulses)) {
    env.error("markers at the output: " + std::to_string(markers_a.size()) + " and " +
              std::to_string(markers_b.size()));
    return;
  }

  // Added error of the wide bin against the bound of its rate offsets
  const double magnitude = kept_magnitude(wide) * kToneLevel;
  kept_magnitude(exact);
  const double bin = std::ldexp(1.0, kWideShift - 34);
  const double alpha = 2.0 * (kPlatformSpeed + 10.0) / kLightSpeed;
  const int d_first = int(kBuild == Build::W ? 736 : 184);
  const double rounding = 3.0;
  double sum_square = 0.0, sum_bound = 0.0, worst_ratio = 0.0, worst = 0.0;
  int count = 0;
  for (int k = 0; k < pulses; ++k) {
    for (int64_t j = 0; j < span; ++j) {
      std::complex<double> diff = window_sample(env, markers_b[size_t(k)], j, 0) - first[size_t(k * span + j)];
      double m = std::max<double>(0.0, double(j - d_first));
      double x = 2.0 * M_PI * bin * m;
      double bound = magnitude * (x * x / 2.0 + 2.0 * M_PI * alpha * bin * m * m);
      sum_square += std::norm(diff);
      sum_bound += bound * bound;
      worst = std::max(worst, std::abs(diff));
      worst_ratio = std::max(worst_ratio, std::abs(diff) / (bound + rounding));
      ++count;
    }
  }
  double rms = std::sqrt(sum_square / count);
  std::printf("bin shift %d against 0: added error %.2f LSB RMS, %.2f LSB worst, bound %.2f LSB RMS over the "
              "window (sum of kept magnitudes %.0f LSB), worst ratio to the bound plus %.0f LSB %.3f\n",
              kWideShift, rms, worst, std::sqrt(sum_bound / count), magnitude, rounding, worst_ratio);
  std::printf("bin shift %d: added error relative to the kept magnitudes %.2e RMS and %.2e worst (bounds of the "
              "Numbers specification, section 5.3, over a full window: 5.4e-4 RMS, 1.2e-3 at its end)\n",
              kWideShift, rms / magnitude, worst / magnitude);
  std::printf("NRMSE against the double model: %.5f %% at bin shift 0, %.5f %% at bin shift %d\n",
              100.0 * a.nrmse, 100.0 * b.nrmse, kWideShift);
  if (worst_ratio > 1.0) env.error("added error of the wide bin above its bound");
}

// =============================================================================
// Grouper keys: equal delays in one bin and in different bins, 33 keys
// =============================================================================

uint64_t record_field(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

void test_keys(Env& env) {
  Scene s = doppler_scene(0xD5, 12);
  s.cpi_len = 4;
  s.gate_width = 512;
  auto delay_of = [](int k) { return 60.5 + 9.0 * k; };

  // Four equal keys first, two to a clock, on a new slot
  int lead = add_target(s, delay_of(0), 0.02, rate_at_bin(s, 0.5));
  s.scat[lead * kMaxScatterers].paths = 4;
  // For each of 16 delays: bin 0, bin 3 and bin 0 again at another rate, so
  // that equal delays in different bins and equal keys meet both in one
  // clock and in the next whatever the pairing
  for (int k = 0; k < 16; ++k) {
    add_target(s, delay_of(k), 0.02, rate_at_bin(s, 0.3));
    add_target(s, delay_of(k), 0.02, rate_at_bin(s, 3.5));
    add_target(s, delay_of(k), 0.02, rate_at_bin(s, 0.7));
  }
  // The 33rd key has no slot, and a known key after that still finds one
  add_target(s, delay_of(5), 0.02, rate_at_bin(s, -1.5));
  add_target(s, delay_of(7), 0.02, rate_at_bin(s, 3.4));

  // The stimulus, as the bit-true grouping sees it
  SceneBitTrue model(kBuild);
  PulseCommand command;
  command.cpi_first = true;
  command.scene_first = true;
  BtSet set = model.compute(s, command);
  std::set<std::pair<int, int32_t>> keys;
  std::set<int> delays;
  for (const BtContribution& c : set.contributions) {
    int32_t edge = 0;
    uint32_t offset = 0;
    rate_bin(c.word.beta, int(s.rate_bin_shift), &edge, &offset);
    keys.insert({int(c.word.delay_int), edge});
    delays.insert(int(c.word.delay_int));
  }
  int used = 0;
  for (const Slot& slot : set.set.slot) used += slot.valid;
  std::printf("keys: %zu contributions, %zu distinct keys on %zu delays, %d slots, %d dropped\n",
              set.contributions.size(), keys.size(), delays.size(), used, set.counts.dropped);
  env.expect_eq("distinct keys of the stimulus", 33, keys.size());
  env.expect_eq("distinct delays of the stimulus", 16, delays.size());
  env.expect_eq("dropped in the model", 1, uint64_t(set.counts.dropped));

  periodic_noise(env, int(s.pri), env.seed);
  const int pulses = 4;
  run_scene(env, s, pulses, "equal delays in rate bins, 33 keys");
  env.stimulus = nullptr;
  int records = 0;
  for (const Record& rec : env.records) {
    ++records;
    env.expect_eq("record dropped", uint64_t(s.cpi_len), record_field(rec, 128, 16));
  }
  if (records < 1) env.error("no status record");
  // Sets are computed ahead of their pulses, so one set more than the pulses
  // can be finished before the disable flushes it
  uint32_t dropped_sets = env.read(PRT_REG_COUNTER(PRT_CNT_DROPPED));
  if (dropped_sets < uint32_t(pulses) || dropped_sets > uint32_t(pulses + 1)) {
    env.error("DROPPED counter " + std::to_string(dropped_sets) + ", expected " + std::to_string(pulses) + " or " +
              std::to_string(pulses + 1));
  }
}

// =============================================================================
// Zero velocities with the feature on
// =============================================================================

void test_zero(Env& env) {
  Scene on = doppler_scene(0xD6, 6);
  on.gate_width = 512;
  add_target(on, 100.5, 0.2, 0.0);
  add_target(on, 260.75, 0.2, 0.0);
  add_target(on, 261.25, 0.2, 0.0);
  Scene off = on;
  off.scene_id = 0xD7;
  off.doppler_enable = false;
  off.rate_bin_shift = 0;
  const int pulses = 3;
  const int64_t span = int64_t(on.gate_width) + 400;

  periodic_noise(env, int(on.pri), env.seed);
  run_scene(env, on, pulses, "zero velocity, feature on");
  std::vector<int64_t> markers = output_markers(env);
  std::vector<OutputClock> windows;
  for (int64_t marker : markers) {
    for (int64_t i = 0; i < span; ++i) windows.push_back(env.output[size_t(marker + i)]);
  }
  if (markers.size() != size_t(pulses)) env.error("markers with the feature on: " + std::to_string(markers.size()));

  run_scene(env, off, pulses, "zero velocity, feature off");
  env.stimulus = nullptr;
  std::vector<int64_t> markers_off = output_markers(env);
  if (markers_off.size() != markers.size()) {
    env.error("markers with the feature off: " + std::to_string(markers_off.size()));
    return;
  }

  auto same = [](const OutputClock& a, const OutputClock& b) {
    bool equal = a.dac.ovr == b.dac.ovr && a.dac.pulse_marker == b.dac.pulse_marker;
    for (int l = 0; l < kLanes; ++l) equal = equal && a.dac.lane[size_t(l)] == b.dac.lane[size_t(l)];
    return equal;
  };
  int differ_pulses = 0;
  int differ_off = 0;
  for (size_t k = 0; k < markers.size(); ++k) {
    for (int64_t i = 0; i < span; ++i) {
      const OutputClock& seen = windows[size_t(k * span + i)];
      if (!same(seen, windows[size_t(i)])) ++differ_pulses;
      if (!same(seen, env.output[size_t(markers_off[k] + i)])) ++differ_off;
    }
  }
  std::printf("zero velocity: %d window clocks differ between pulses, %d differ from the feature off, of %lld\n",
              differ_pulses, differ_off, (long long)(span * int64_t(markers.size())));
  if (differ_pulses) env.error("pulses not bit-identical with the feature on");
  if (differ_off) env.error("output with the feature on differs from the feature off");
}

// =============================================================================
// Feature on and off across scene swaps
// =============================================================================

void test_swap(Env& env) {
  Scene a = doppler_scene(0xA6, 0);
  a.cpi_len = 3;
  a.gate_width = 700;
  add_target(a, 210.3, 0.2, -300.0);
  add_target(a, 530.6, 0.2, 120.0);
  a.doppler_enable = false;
  Scene b = a;
  b.scene_id = 0xB6;
  b.doppler_enable = true;
  b.rate_bin_shift = 8;
  Scene c = a;
  c.scene_id = 0xC6;
  const int pulses = 9;

  periodic_noise(env, int(a.pri), env.seed);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(a.pri));
  env.run(first + int64_t(a.pri) + 300 - int64_t(env.input.size()));
  env.expect_eq("scene B", REASON_OK, env.load_scene(b, kDescB));
  env.run(first + 4 * int64_t(a.pri) + 300 - int64_t(env.input.size()));
  env.expect_eq("SCENE_ACTIVE after the first swap", 0xB6, env.read(PRT_REG_SCENE_ACTIVE));
  if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_BANK_FREE) != 0; }, 3000)) {
    env.error("old bank not free after the first swap");
  }
  env.expect_eq("scene C", REASON_OK, env.load_scene(c, kDescC));
  env.run(first + 7 * int64_t(a.pri) - int64_t(env.input.size()));
  env.expect_eq("SCENE_ACTIVE after the second swap", 0xC6, env.read(PRT_REG_SCENE_ACTIVE));
  TriggerResult r = finish(env, a, first, first + int64_t(pulses - 1) * a.pri);
  env.stimulus = nullptr;

  Run run;
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  run.plan = plan_of(
      r, [&](uint32_t p) { return p < 3 ? &a : p < 6 ? &b : &c; },
      [](uint32_t p) { return int64_t(p % 3); });
  check_models(env, run, "feature off, on and off across swaps");
}

// =============================================================================
// Reset in mid-pulse with the feature on
// =============================================================================

void test_reset(Env& env) {
  Scene s = doppler_scene(0xD8, 4);
  s.gate_width = 1200;
  add_target(s, 1500.25, 0.2, -kFastSpeed);
  add_target(s, 60.5, 0.2, 200.0);
  periodic_noise(env, int(s.pri), env.seed);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, 2, int(s.pri));
  env.run(first + int64_t(s.pri) + 700 - int64_t(env.input.size()));

  // Reset inside the second gate, with an access in the first clock after it
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
  env.reset(3);
  LiteOp op;
  op.address = PRT_REG_VERSION;
  op.ar_delay = 0;
  env.lite.start(op);
  if (!env.run_until([&] { return !env.lite.busy(); }, 200)) env.error("AXI4-Lite read timed out");
  const LiteOp& seen = env.lite.result();
  env.expect_eq("VERSION read, AR accepted in the first clock", 0, uint64_t(int64_t(seen.ar_clock)));
  env.expect_eq("VERSION read response", 0, uint64_t(seen.resp));
  env.expect_eq("VERSION intra-pulse Doppler capability", 1, (seen.data >> 24) & 1u);
  env.expect_eq("STATUS after reset", PRT_STATUS_IDLE,
                env.read(PRT_REG_STATUS) & ~uint32_t(PRT_STATUS_BANK_FREE));
  env.lite.ready_rate = 0.7;
  env.lite.max_wait = 3;

  // Reload at once and trigger well within one window of the enable
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);
  env.expect_eq("reload", REASON_OK, env.load_scene(s, kDescA));
  int64_t again = enable(env, 1500);
  triggers(env, again, 3, int(s.pri));
  TriggerResult r = finish(env, s, again, again + 2 * int64_t(s.pri));
  env.stimulus = nullptr;

  Run run;
  run.plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  env.expect_eq("pulses after the reset", 3, run.plan.size());
  check_models(env, run, "reset in mid-pulse with the feature on");
}

// =============================================================================
// Long chirp against an independent NumPy echo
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

void test_chirp(Env& env) {
  const int chirp_clocks = 1024;
  const int chirp_samples = chirp_clocks * spc();
  const int lead_clocks = 16;
  const double bandwidth = kBuild == Build::W ? 40e6 : 10e6;
  const int pulses = 16;
  const int samples = kWindowClocks * spc();
  const int chans = channels(kBuild);

  // A fast closing target nearest, and two slower ones apart in range and
  // Doppler. The farthest is added first and sets the amplitude scale.
  Scene s = doppler_scene(0xD9, 0);
  s.cpi_len = uint32_t(pulses);
  s.gate_width = uint32_t(chirp_clocks + 40);
  const double delays_w[3] = {2800.2, 1500.6, 200.3};
  const double delays_m[3] = {700.2, 400.6, 100.3};
  const double speeds[3] = {20.0, 150.0, -kFastSpeed};
  const int fast = 2;
  for (int t = 0; t < 3; ++t) add_target(s, kBuild == Build::W ? delays_w[t] : delays_m[t], 0.25, speeds[t]);

  std::vector<std::complex<double>> chirp(static_cast<size_t>(chirp_samples));
  for (int n = 0; n < chirp_samples; ++n) {
    double t = (n - chirp_samples / 2.0) / sample_rate();
    double rate = bandwidth / (chirp_samples / sample_rate());
    chirp[size_t(n)] = 8000.0 * std::polar(1.0, M_PI * rate * t * t);
  }
  env.converter.config.amplitude = 0;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env);
  triggers(env, first, pulses, int(s.pri));
  const int64_t start = first + s.gate_delay + lead_clocks;
  const int64_t pri = s.pri;
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    if (clock < start) return;
    int64_t at = (clock - start) % pri;
    if ((clock - start) / pri >= pulses || at >= chirp_clocks) return;
    for (int l = 0; l < kLanes; ++l) {
      std::complex<double> v = chirp[size_t(at * spc() + (spc() > 1 ? l : 0))];
      g.lane[size_t(l)] = {int16_t(std::lround(v.real())), int16_t(std::lround(v.imag()))};
    }
  };
  TriggerResult r = finish(env, s, first, first + int64_t(pulses - 1) * s.pri);
  env.stimulus = nullptr;

  Run run;
  run.plan = plan_of(r, [&](uint32_t) { return &s; }, [](uint32_t p) { return int64_t(p); });
  env.expect_eq("pulses", uint64_t(pulses), run.plan.size());
  check_models(env, run, "long chirp");
  if (run.plan.empty()) return;

  // Gated input of the first pulse, the same in every pulse
  std::vector<std::complex<double>> reference;
  int64_t gate = run.plan[0].event.ref + s.gate_delay;
  for (int64_t n = gate; n < gate + int64_t(s.gate_width); ++n) {
    for (int l = 0; l < spc(); ++l) {
      const Cplx16& v = env.input[size_t(n)].lane[size_t(l)];
      reference.push_back({double(v.re), double(v.im)});
    }
  }

  std::vector<int64_t> markers = output_markers(env);
  if (int(markers.size()) != pulses) {
    env.error(std::to_string(markers.size()) + " pulses at the output");
    return;
  }
  std::vector<std::complex<double>> capture;
  capture.reserve(size_t(pulses) * samples * chans);
  for (int p = 0; p < pulses; ++p) {
    for (int n = 0; n < samples; ++n) {
      for (int c = 0; c < chans; ++c) capture.push_back(window_sample(env, markers[size_t(p)], n, c));
    }
  }

  std::string folder = "doppler_chirp_" + std::string(kBuild == Build::W ? "w" : "m");
  if (std::system(("mkdir -p " + folder).c_str()) != 0) env.error("cannot make " + folder);
  if (!write_iq(folder + "/capture.bin", capture) || !write_iq(folder + "/reference.bin", reference)) {
    env.error("cannot write the capture");
    return;
  }
  FILE* meta = std::fopen((folder + "/capture.json").c_str(), "w");
  if (!meta) {
    env.error("cannot write the capture description");
    return;
  }
  std::fprintf(meta,
               "{\"sample_rate_hz\": %.6f, \"carrier_hz\": %.9f, \"bandwidth_hz\": %.6f, \"pri_s\": %.15e,\n"
               " \"pulses\": %d, \"samples\": %d, \"channels\": %d, \"delay_offset_samples\": %d,\n"
               " \"chirp_samples\": %d, \"fast_target\": %d,\n"
               " \"data\": \"capture.bin\", \"reference\": \"reference.bin\", \"reference_samples\": %zu,\n"
               " \"targets\": [",
               sample_rate(), carrier_of(s), bandwidth, double(s.pri) / kClockHz, pulses, samples, chans,
               spc() * (kLatencyClocks + int(s.coarse_delay)), chirp_samples, fast, reference.size());
  for (int t = 0; t < int(s.targets); ++t) {
    std::fprintf(meta, "%s{\"range_m\": %.9f, \"velocity_mps\": %.9f}", t ? ", " : "", metres(s.target[t].y),
                 velocity_mps(s.target[t].vy));
  }
  std::fprintf(meta, "]}\n");
  std::fclose(meta);

  std::fflush(stdout);
  std::string command = "python3 " + script_path("doppler_chirp.py") + " " + folder + "/capture.json";
  if (std::system(command.c_str()) != 0) env.error("intra-pulse Doppler check failed (" + command + ")");
}

Register r1("doppler_radial", test_radial);
Register r2("doppler_d0", test_d0);
Register r3("doppler_extended", test_extended);
Register r4("doppler_keys", test_keys);
Register r5("doppler_zero", test_zero);
Register r6("doppler_swap", test_swap);
Register r7("doppler_reset", test_reset);
Register r8("doppler_chirp", test_chirp);

}  // namespace
}  // namespace tb
