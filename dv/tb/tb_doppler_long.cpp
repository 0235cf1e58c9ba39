// =============================================================================
// tb_doppler_long.cpp : long gates with fast targets
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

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
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr int kFirstTriggerDelay = 4500;
constexpr double kTriggerOffsetPs = 700.0;
const Gain kUnity{17, 0x8000};

constexpr double kCarrierHz    = 10e9;
constexpr double kFastSpeed    = 425.0;
constexpr uint32_t kLongPri    = 38400;
constexpr uint32_t kLongGate   = 32000;
constexpr int kLongPulses      = 2;
constexpr double kTargetLevel  = 0.2;
constexpr double kChirpLevel   = 16000.0;
constexpr double kChirpSpan    = 0.6;
constexpr double kNrmseTarget  = 0.0025;
constexpr double kPhaseTarget  = 0.05;
constexpr double kAngleFloor   = 1024.0;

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

Scene long_scene(uint32_t id) {
  Scene s;
  s.scene_id = id;
  s.pri = kLongPri;
  s.cpi_len = 8;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = kLongGate;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  s.k_phase = uint64_t(std::llround(2.0 * kCarrierHz / kLightSpeed * std::ldexp(1.0, 32)));
  s.k_delay = uint64_t(std::llround(samples_per_metre() * std::ldexp(1.0, 36)));
  s.doppler_enable = true;
  s.rate_bin_shift = 0;
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

// Range in metres whose programmed delay is programmed samples
double range_for(const Scene& s, double programmed) {
  double total = programmed + double(spc()) * kLatencyClocks;
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

// A point target on the +y axis at a programmed delay, moving along the line
// of sight, with its echo near level of full scale
void add_target(Scene& s, double programmed, double level, double radial_mps) {
  int64_t y = position_lsb(range_for(s, programmed));
  double range = metres(y);
  if (s.amp_scale == 0) {
    double scale = level * 131072.0 * range * range / std::ldexp(1.0, 27);
    s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
  }
  double reference = std::sqrt(double(s.amp_scale) * std::ldexp(1.0, 27) / (level * 131072.0));
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].y = y;
  s.target[t].vy = velocity_lsb(radial_mps);
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp =
      uint32_t(std::max(1.0, std::min(65535.0, std::round(65535.0 * range * range / (reference * reference)))));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
}

// Fast targets whose fractions cross 0 or 1 within the gate, and one that
// stays inside, at delays spread over the window
Scene fast_scene() {
  Scene s = long_scene(0xD11);
  if (kBuild == Build::W) {
    add_target(s, 1000.20, kTargetLevel, -kFastSpeed);
    add_target(s, 3000.85, kTargetLevel, kFastSpeed);
    add_target(s, 5200.50, kTargetLevel, 300.0);
    add_target(s, 7000.10, kTargetLevel, -200.0);
  } else {
    add_target(s, 250.05, kTargetLevel, -kFastSpeed);
    add_target(s, 700.96, kTargetLevel, kFastSpeed);
    add_target(s, 1300.50, kTargetLevel, 300.0);
    add_target(s, 1800.03, kTargetLevel, -200.0);
  }
  return s;
}

// =============================================================================
// Files for the NumPy check
// =============================================================================

std::string script_path(const char* name) {
  std::string here = __FILE__;
  size_t slash = here.rfind('/');
  std::string folder = slash == std::string::npos ? std::string(".") : here.substr(0, slash);
  return folder + "/../tests/" + name;
}

bool write_complex(const std::string& path, const std::vector<std::complex<double>>& data) {
  std::vector<double> words;
  words.reserve(2 * data.size());
  for (const auto& v : data) {
    words.push_back(v.real());
    words.push_back(v.imag());
  }
  FILE* f = std::fopen(path.c_str(), "wb");
  if (!f) return false;
  bool ok = std::fwrite(words.data(), sizeof(double), words.size(), f) == words.size();
  return std::fclose(f) == 0 && ok;
}

// Linear chirp over kChirpSpan of the sample rate, centred on zero
std::complex<double> chirp(int64_t n, int64_t length) {
  double centred = double(n) - 0.5 * double(length);
  double turns = 0.5 * kChirpSpan / double(length) * centred * centred;
  return std::polar(kChirpLevel, 2.0 * M_PI * (turns - std::floor(turns)));
}

// =============================================================================
// Double-precision echo against NumPy
// =============================================================================

void test_echo_numpy(Env& env) {
  Scene s = long_scene(0xD10);
  const double programmed = kBuild == Build::W ? 2000.85 : 500.97;
  add_target(s, programmed, kTargetLevel, kFastSpeed);

  SwerlingRoots unit;
  unit.fill(1.0);
  std::vector<DoublePath> paths = scene_paths_double(s, kBuild, 0, unit);
  std::vector<Contribution> contributions = to_contributions(paths);
  if (paths.size() != 1 || contributions.size() != 1) {
    env.error("stimulus: one contribution expected in the window");
    return;
  }

  const int64_t samples = int64_t(spc()) * s.gate_width;
  std::vector<std::complex<double>> input(static_cast<size_t>(samples));
  for (int64_t n = 0; n < samples; ++n) input[size_t(n)] = chirp(n, samples);
  const size_t length = size_t(samples + int64_t(programmed) + 64);
  std::vector<std::complex<double>> echo = echo_double(contributions, kBuild, int(s.coarse_delay), 0, input, length);

  std::string folder = "doppler_echo_" + std::string(kBuild == Build::W ? "w" : "m");
  if (std::system(("mkdir -p " + folder).c_str()) != 0) env.error("cannot make " + folder);
  if (!write_complex(folder + "/input.bin", input) || !write_complex(folder + "/echo.bin", echo)) {
    env.error("cannot write the echo");
    return;
  }
  FILE* meta = std::fopen((folder + "/echo.json").c_str(), "w");
  if (!meta) {
    env.error("cannot write the echo description");
    return;
  }
  std::fprintf(meta,
               "{\"sample_rate_hz\": %.6f, \"k_delay\": %llu, \"k_phase\": %llu, \"offset_samples\": %d,\n"
               " \"platform_x_m\": %.12f, \"platform_y_m\": %.12f, \"platform_vx_mps\": %.12f,"
               " \"platform_vy_mps\": %.12f,\n"
               " \"target_x_m\": %.12f, \"target_y_m\": %.12f, \"target_vx_mps\": %.12f, \"target_vy_mps\": %.12f,\n"
               " \"extra_m\": 0.0, \"magnitude\": %.12f, \"length\": %zu,\n"
               " \"input\": \"input.bin\", \"echo\": \"echo.bin\"}\n",
               sample_rate(), (unsigned long long)s.k_delay, (unsigned long long)s.k_phase,
               spc() * (kLatencyClocks + int(s.coarse_delay)), metres(s.platform_x), metres(s.platform_y),
               velocity_mps(s.platform_vx), velocity_mps(s.platform_vy), metres(s.target[0].x),
               metres(s.target[0].y), velocity_mps(s.target[0].vx), velocity_mps(s.target[0].vy),
               paths[0].magnitude, length);
  std::fclose(meta);

  std::fflush(stdout);
  std::string command = "python3 " + script_path("doppler_echo.py") + " " + folder + "/echo.json";
  if (std::system(command.c_str()) != 0) env.error("double-precision echo differs from NumPy (" + command + ")");
}

// =============================================================================
// Long gate at the RTL
// =============================================================================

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

struct LongFigures {
  double nrmse_worst = 0.0;
  int64_t phase_count = 0;
  double phase_square = 0.0;
  double phase_worst = 0.0;
};

// Carrier phase that each tap applies at every transmit sample of the gate,
// from the played W0 + W1 of its single member, against the double model's
// phase at the transmit instant that reaches the same output sample. The tap
// reads each sample at its delay of the moment, which its steps change.
void played_phase(const Scene& s, int64_t pulse_index, const BtSet& set, const SwerlingRoots& roots,
                  LongFigures* figures) {
  std::vector<Contribution> kept;
  std::vector<DoublePath> paths;
  kept_contributions(s, kBuild, pulse_index, set, roots, &kept, &paths);
  const StepPlan steps = step_plan(set.set, kBuild, step_timing(s));
  const double shift = double(spc()) * s.coarse_delay;
  const int64_t samples = int64_t(spc()) * s.gate_width;
  size_t index = 0;
  for (size_t j = 0; j < set.contributions.size() && index < kept.size(); ++j) {
    if (!set.kept[j]) continue;
    const BtContribution& b = set.contributions[j];
    const Contribution& c = kept[index++];
    const int tap = slot_of_word(set.set, b.word, int(s.rate_bin_shift));
    if (tap < 0) continue;
    const std::vector<TapStep>& own = steps.taps[size_t(tap)];
    size_t next = 0;
    int delay = set.set.slot[size_t(tap)].delay;
    const double programmed = c.delay - shift;
    int64_t group = -1;
    RotatedSlot played;
    for (int64_t m = 0; m < samples; ++m) {
      int64_t q = m + delay;
      while (next < own.size() && q / spc() >= own[next].group && !own[next].off) {
        delay = own[next++].delay;
        q = m + delay;
      }
      if (next < own.size() && own[next].off && q / spc() >= own[next].group) break;
      if (q / spc() != group) {
        group = q / spc();
        played = tap_coefficients(set.set, tap, group, s.gate_width, kBuild);
      }
      const double t = (double(q) - programmed) / (1.0 + c.alpha);
      const double turns = c.beta * t;
      const std::complex<double> turn = std::polar(1.0, -2.0 * M_PI * (turns - std::floor(turns)));
      for (int ch = 0; ch < channels(kBuild); ++ch) {
        const std::complex<double> expected = c.amp[size_t(ch)] * turn;
        const std::complex<double> seen(double(played.w0[size_t(ch)].re + played.w1[size_t(ch)].re),
                                        double(played.w0[size_t(ch)].im + played.w1[size_t(ch)].im));
        if (std::abs(seen) < kAngleFloor) continue;
        const double degrees = std::arg(seen * std::conj(expected)) * 180.0 / M_PI;
        figures->phase_square += degrees * degrees;
        figures->phase_worst = std::max(figures->phase_worst, std::fabs(degrees));
        ++figures->phase_count;
      }
    }
  }
}

void long_gate(Env& env, bool targets) {
  Scene s = fast_scene();
  const int64_t samples = int64_t(spc()) * s.gate_width;

  // The fractions over the gate, from the exact range rates
  SwerlingRoots unit;
  unit.fill(1.0);
  int crossings = 0;
  for (const DoublePath& d : scene_paths_double(s, kBuild, 0, unit)) {
    double programmed = d.path.delay - double(spc()) * s.coarse_delay;
    double end = programmed + d.path.alpha * double(samples);
    bool crosses = std::floor(end) != std::floor(programmed);
    crossings += crosses;
    std::printf("target at %.3f samples, %+.1f m/s: drift %+.4f samples over the gate, fraction %.4f to %.4f%s\n",
                programmed, d.range_rate, d.path.alpha * double(samples), programmed - std::floor(programmed),
                end - std::floor(programmed), crosses ? ", crosses an integer" : "");
  }
  if (crossings < 2) env.error("stimulus: fewer than two fractions cross an integer within the gate");

  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  const int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  for (int k = 0; k < kLongPulses; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, kTriggerOffsetPs, 6);

  // The chirp repeats every PRI from the first trigger and covers the gate
  const int64_t pri = s.pri;
  const int64_t period = int64_t(s.gate_width) + 64;
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    if (clock < first) return;
    int64_t at = (clock - first) % pri;
    if (at >= period) return;
    for (int l = 0; l < kLanes; ++l) {
      int64_t n = kBuild == Build::W ? at * spc() + l : at;
      std::complex<double> v = chirp(n, period * spc());
      g.lane[size_t(l)] = {int16_t(std::lround(v.real())), int16_t(std::lround(v.imag()))};
    }
  };
  const int64_t last = first + int64_t(kLongPulses - 1) * pri;
  env.run(last + pri - s.early - 40 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  const int64_t disabled = int64_t(env.input.size());
  env.run(last + int64_t(s.gate_width) + kWindowClocks + 4000 - int64_t(env.input.size()));
  env.stimulus = nullptr;

  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult r = decide_triggers(levels, trigger_config(s, first));
  env.expect_eq("pulses", uint64_t(kLongPulses), r.pulses.size());
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    p.scene = &s;
    p.scene_index = int64_t(e.pulse);
    plan.push_back(p);
  }

  // Bit for bit against the bit-true model
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "long gate, bit-true");
  if (bit.saturated_clocks) env.error("stimulus: the bit-true output saturates");

  // NRMSE of every pulse against the double model
  PathSetting setting;
  setting.kept_from_bit_true = true;
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity, setting);
  LongFigures figures;
  const int64_t end = std::min<int64_t>(int64_t(env.output.size()), int64_t(dbl.out_double.size()));
  for (size_t k = 0; k < dbl.marker_clocks.size(); ++k) {
    int64_t from = dbl.marker_clocks[k];
    int64_t to = k + 1 < dbl.marker_clocks.size() ? dbl.marker_clocks[k + 1] : end;
    std::vector<std::complex<double>> reference;
    std::vector<std::complex<double>> seen;
    std::vector<std::complex<double>> model;
    for (int64_t m = from; m < std::min(to, end); ++m) {
      for (int l = 0; l < kLanes; ++l) {
        reference.push_back(dbl.out_double[size_t(m)][size_t(l)]);
        const Cplx16& y = env.output[size_t(m)].dac.lane[size_t(l)];
        seen.push_back({double(y.re), double(y.im)});
        const Cplx16& b = bit.out[size_t(std::min<int64_t>(m, int64_t(bit.out.size()) - 1))].lane[size_t(l)];
        model.push_back({double(b.re), double(b.im)});
      }
    }
    double value = nrmse(reference, seen);
    std::printf("long gate pulse %zu: NRMSE %.4f %% against the double model, bit-true model %.4f %% (target at "
                "most 0.25 %%)\n",
                k, 100.0 * value, 100.0 * nrmse(reference, model));
    figures.nrmse_worst = std::max(figures.nrmse_worst, value);
  }

  // Per-sample carrier phase of every contribution
  SceneBitTrue model(kBuild);
  for (const PlanPulse& p : plan) {
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    BtSet set = model.compute(s, command);
    played_phase(s, p.scene_index, set, swerling_roots(s, model), &figures);
  }
  double phase_rms = figures.phase_count ? std::sqrt(figures.phase_square / double(figures.phase_count)) : 0.0;
  std::printf("long gate: gate %u clocks, worst NRMSE %.4f %% (target at most 0.25 %%), carrier phase %.5f deg "
              "RMS and %.5f deg worst over %lld contribution samples (target at most 0.05 deg RMS)\n",
              s.gate_width, 100.0 * figures.nrmse_worst, phase_rms, figures.phase_worst,
              (long long)figures.phase_count);
  if (figures.phase_count == 0) env.error("no contribution sample to measure the phase on");
  if (!targets) return;
  if (!(figures.nrmse_worst <= kNrmseTarget)) env.error("long gate: NRMSE above 0.25 %");
  if (!(phase_rms <= kPhaseTarget)) env.error("long gate: carrier phase above 0.05 deg RMS");
}

void test_long(Env& env) { long_gate(env, false); }
void test_long_targets(Env& env) { long_gate(env, true); }

Register r1("doppler_echo_numpy", test_echo_numpy);
Register r2("doppler_long", test_long);
Register r3("doppler_long_targets", test_long_targets);

}  // namespace
}  // namespace tb
