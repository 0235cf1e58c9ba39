// =============================================================================
// tb_moving_targets.cpp : range and Doppler of moving targets
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Scene parameters
// =============================================================================

// Ranges of Table 2 of "A Resource-Efficient Streaming FPGA Radar Channel
// Emulator for Real-Time HIL Testing of SAR/GMTI Systems", section 3. The
// scene width is 0.9 of the range window, as in its equation 2, with the
// scene window of the build as the range window.
constexpr double kPlatformMin = 50.0;
constexpr double kPlatformMax = 1000.0;
constexpr double kPlatformSpeed = 250.0;
constexpr double kTargetSpeed = 50.0;
constexpr double kCarrierMin = 1e9;
constexpr double kCarrierMax = 10e9;
constexpr double kSceneWidthFraction = 0.9;

constexpr int kTargets = 8;
constexpr int kChirpClocks = 128;
constexpr int kChirpAmplitude = 8000;
constexpr int kBasePulses = 128;
constexpr double kBinLimit = 60.0;
constexpr double kEchoFraction = 0.12;
constexpr double kAspectMin = 0.35;
constexpr int kSeparationCells = 10;
constexpr int kMarginSamples = 16;
constexpr uint64_t kDescAddress = 0x0010000;
constexpr int kFirstTriggerDelay = 9000;
const Gain kUnity{17, 0x8000};

double metres(int64_t value) { return double(value) * std::ldexp(1.0, -20); }
double metres_per_second(int32_t value) { return double(value) * std::ldexp(1.0, -40) * kClockHz; }
int64_t position_lsb(double m) { return std::llround(m * std::ldexp(1.0, 20)); }
int32_t velocity_lsb(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }

struct Body {
  double x, y, vx, vy;
};

// Range from the platform at time t after the first pulse
double range_at(const Body& target, const Body& platform, double t) {
  return std::hypot(target.x + target.vx * t - platform.x - platform.vx * t,
                    target.y + target.vy * t - platform.y - platform.vy * t);
}

struct MovingScene {
  Scene scene;
  Body platform{};
  std::vector<Body> targets;
  double carrier = 0.0;
  int pulses = 0;
};

// =============================================================================
// Random scene of isolated moving targets
// =============================================================================

MovingScene draw_scene(std::mt19937& rng, int stratum) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  auto uniform = [&](double low, double high) { return low + (high - low) * unit(rng); };
  const int spc = samples_per_clock(kBuild);
  const double sample_rate = kClockHz * spc;
  const double samples_per_metre = 2.0 * sample_rate / kLightSpeed;
  const double range_cell = kLightSpeed / (2.0 * (kBuild == Build::W ? 300e6 : 150e6));
  const int window_samples = kWindowClocks * spc;
  const double half_width = 0.5 * kSceneWidthFraction * window_samples / samples_per_metre;
  const int latency_samples = spc * kLatencyClocks;
  const double chirp_samples = double(kChirpClocks * spc);

  MovingScene m;
  Scene& s = m.scene;
  s.scene_id = 0x3100u + (rng() & 0xFF);
  s.pri = uint32_t(kPriMin);
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = kChirpClocks + 40;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  for (auto& g : s.antenna) g = 0xFFFF;
  s.k_delay = uint64_t(std::llround(samples_per_metre * std::ldexp(1.0, 36)));

  // Carrier from one quarter of its range, and a CPI whose Doppler bin
  // resolves the target velocities
  const double quarter = (kCarrierMax - kCarrierMin) / 4.0;
  m.carrier = uniform(kCarrierMin + stratum * quarter, kCarrierMin + (stratum + 1) * quarter);
  s.k_phase = uint64_t(std::llround(2.0 * m.carrier / kLightSpeed * std::ldexp(1.0, 32)));
  const double pri_s = s.pri / kClockHz;
  const double lambda = kLightSpeed / m.carrier;
  m.pulses = kBasePulses;
  while (lambda / (2.0 * pri_s * m.pulses) > kBinLimit && m.pulses < kCpiMax) m.pulses *= 2;
  s.cpi_len = uint32_t(m.pulses);
  const double duration = pri_s * (m.pulses - 1);

  // Platform, and the window centred on the range of the scene centre where
  // the latency allows
  for (int attempt = 0; attempt < 1000 && int(m.targets.size()) < kTargets; ++attempt) {
    Body p{uniform(kPlatformMin, kPlatformMax), uniform(kPlatformMin, kPlatformMax),
           uniform(-kPlatformSpeed, kPlatformSpeed), uniform(-kPlatformSpeed, kPlatformSpeed)};
    p.x = metres(position_lsb(p.x));
    p.y = metres(position_lsb(p.y));
    p.vx = metres_per_second(velocity_lsb(p.vx));
    p.vy = metres_per_second(velocity_lsb(p.vy));
    m.platform = p;
    double centre = std::hypot(p.x, p.y) * samples_per_metre - latency_samples - window_samples / 2.0;
    s.coarse_delay = uint32_t(std::max(0, std::min(kCoarseMax, int(std::floor(centre / spc)))));
    const double low = double(spc * (kLatencyClocks + int(s.coarse_delay)) + kMarginSamples);
    const double high = low + tap_delay_max(kBuild) - chirp_samples - 2.0 * kMarginSamples;

    // Targets inside the window over the whole CPI, off the x axis, where
    // the aspect term vanishes, and apart in range
    m.targets.clear();
    for (int draw = 0; draw < 400 && int(m.targets.size()) < kTargets; ++draw) {
      Body t{uniform(-half_width, half_width), uniform(-half_width, half_width),
             uniform(-kTargetSpeed, kTargetSpeed), uniform(-kTargetSpeed, kTargetSpeed)};
      t.x = metres(position_lsb(t.x));
      t.y = metres(position_lsb(t.y));
      t.vx = metres_per_second(velocity_lsb(t.vx));
      t.vy = metres_per_second(velocity_lsb(t.vy));
      double first = range_at(t, p, 0.0) * samples_per_metre;
      double last = range_at(t, p, duration) * samples_per_metre;
      if (std::min(first, last) < low || std::max(first, last) > high) continue;
      double cosine = std::fabs(t.y - p.y) / range_at(t, p, 0.0);
      if (cosine < kAspectMin) continue;
      bool apart = true;
      for (const Body& o : m.targets) {
        apart = apart && std::fabs(range_at(o, p, duration / 2) - range_at(t, p, duration / 2)) >
                             kSeparationCells * range_cell;
      }
      if (apart) m.targets.push_back(t);
    }
  }

  // Equal echo levels: the weakest target takes the full RCS and sets the
  // amplitude scale, the others are brought down to it
  std::vector<double> weakness;
  for (const Body& t : m.targets) {
    double r = range_at(t, m.platform, 0.0);
    double aspect = std::pow(std::fabs(t.y - m.platform.y) / r, 2.5);
    weakness.push_back(r * r / aspect);
  }
  double weakest = *std::max_element(weakness.begin(), weakness.end());
  s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(kEchoFraction * 131072.0 * weakest /
                                                                         std::ldexp(1.0, 27)))));
  s.targets = uint32_t(m.targets.size());
  for (size_t i = 0; i < m.targets.size(); ++i) {
    const Body& t = m.targets[i];
    TargetRec& r = s.target[i];
    r.x = position_lsb(t.x);
    r.y = position_lsb(t.y);
    r.vx = velocity_lsb(t.vx);
    r.vy = velocity_lsb(t.vy);
    r.scatterers = 1;
    r.rcs_amp = uint32_t(std::max(1.0, std::round(65535.0 * weakness[i] / weakest)));
    s.scat[i * kMaxScatterers].rcs_amp = 0xFFFF;
    s.scat[i * kMaxScatterers].paths = 1;
  }
  s.platform_x = position_lsb(m.platform.x);
  s.platform_y = position_lsb(m.platform.y);
  s.platform_vx = velocity_lsb(m.platform.vx);
  s.platform_vy = velocity_lsb(m.platform.vy);
  if (kBuild == Build::M) {
    for (int c = 0; c < kMaxChannels; ++c) s.chan_phase[c] = int32_t(rng() % 65536) - 32768;
  }
  return m;
}

// =============================================================================
// Capture files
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

// =============================================================================
// Test
// =============================================================================

void test_moving_targets(Env& env) {
  const int spc = samples_per_clock(kBuild);
  const int chans = channels(kBuild);
  const double sample_rate = kClockHz * spc;
  const double bandwidth = kBuild == Build::W ? 300e6 : 150e6;
  const int chirp_samples = kChirpClocks * spc;
  const int samples = kWindowClocks * spc;

  std::mt19937 rng(env.seed * 2654435761u + 17);
  MovingScene m = draw_scene(rng, int(env.seed % 4));
  const Scene& s = m.scene;
  const double pri_s = s.pri / kClockHz;
  std::printf("scene: carrier %.3f GHz, PRI %u clocks, %d pulses, %zu targets, platform (%.1f, %.1f) m at "
              "(%.1f, %.1f) m/s, coarse delay %u, amplitude scale %u\n",
              m.carrier * 1e-9, s.pri, m.pulses, m.targets.size(), m.platform.x, m.platform.y, m.platform.vx,
              m.platform.vy, s.coarse_delay, s.amp_scale);
  if (m.targets.size() < 4) {
    env.error("fewer than four isolated targets drawn");
    return;
  }
  CheckContext alone;
  env.expect_eq("model check of the scene", REASON_OK, uint64_t(check(encode(s), alone)));

  // LFM chirp of every pulse, placed inside the gate
  std::vector<std::complex<double>> chirp(static_cast<size_t>(chirp_samples));
  for (int n = 0; n < chirp_samples; ++n) {
    double t = (n - chirp_samples / 2.0) / sample_rate;
    double rate = bandwidth / (chirp_samples / sample_rate);
    chirp[size_t(n)] = double(kChirpAmplitude) * std::polar(1.0, M_PI * rate * t * t);
  }

  env.converter.config.amplitude = 0;
  env.reset(8);
  env.write(PRT_REG_CTRL, PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT);
  env.memory.write(kDescAddress, encode(s));
  env.doorbell(kDescAddress);
  env.expect_eq("scene result", REASON_OK, env.wait_result() & PRT_DESC_RESULT_REASON_MASK);
  env.write(PRT_REG_CTRL, (PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT) | PRT_CTRL_ENABLE);
  const int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  std::uniform_real_distribution<double> offset(50.0, kClockPs - 50.0);
  for (int p = 0; p < m.pulses; ++p) env.trigger.at_cycle(first + int64_t(p) * s.pri, offset(rng), 6);
  const int64_t chirp_start = first + s.gate_delay + 16;
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    if (clock < chirp_start) return;
    int64_t pulse = (clock - chirp_start) / s.pri;
    int64_t at = (clock - chirp_start) % s.pri;
    if (pulse >= m.pulses || at >= kChirpClocks) return;
    for (int l = 0; l < kLanes; ++l) {
      std::complex<double> v = chirp[size_t(at * spc + (spc > 1 ? l : 0))];
      g.lane[size_t(l)] = {int16_t(std::lround(v.real())), int16_t(std::lround(v.imag()))};
    }
  };
  // Disable after the last pulse, before the flywheel would add one
  env.run(first + int64_t(m.pulses - 1) * s.pri + 1000 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT);
  const int64_t disabled = int64_t(env.input.size());
  env.run(first + int64_t(m.pulses) * s.pri + 1000 - int64_t(env.input.size()));
  env.stimulus = nullptr;

  // Pulses as the trigger model decides them, and the echo against the
  // double-precision model
  TriggerConfig config;
  config.pri = int(s.pri);
  config.early = int(s.early);
  config.late = int(s.late);
  config.cpi_len = int(s.cpi_len);
  config.arm_clock = first;
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult triggers = decide_triggers(levels, config);
  env.expect_eq("pulses decided", uint64_t(m.pulses), triggers.pulses.size());
  env.expect_eq("faults decided", 0, triggers.faults.size());
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : triggers.pulses) {
    PlanPulse p;
    p.event = e;
    p.scene = &s;
    p.scene_index = int64_t(e.pulse);
    plan.push_back(p);
  }
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  double nrmse = env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "moving targets");
  std::printf("RMS error over RMS signal against the double-precision model %.4f %%\n", 100.0 * nrmse);
  if (plan.empty()) return;

  // Reference: the gated input of the first pulse
  std::vector<std::complex<double>> reference;
  int64_t gate = plan[0].event.ref + s.gate_delay;
  double energy = 0.0;
  for (int64_t n = gate; n < gate + int64_t(s.gate_width); ++n) {
    for (int l = 0; l < spc; ++l) {
      const Cplx16& v = env.input[size_t(n)].lane[size_t(l)];
      reference.push_back({double(v.re), double(v.im)});
      energy += std::norm(reference.back());
    }
  }
  if (energy < 0.99 * double(kChirpAmplitude) * kChirpAmplitude * chirp_samples) {
    env.error("chirp not inside the gate");
  }

  // Capture of the whole scene window from each output marker
  std::vector<int64_t> markers;
  for (size_t c = 0; c < env.output.size(); ++c) {
    if (env.output[c].dac.pulse_marker) markers.push_back(int64_t(c));
  }
  if (int(markers.size()) != m.pulses) {
    env.error(std::to_string(markers.size()) + " pulses at the output, expected " + std::to_string(m.pulses));
    return;
  }
  std::vector<std::complex<double>> capture;
  capture.reserve(size_t(m.pulses) * samples * chans);
  for (int p = 0; p < m.pulses; ++p) {
    for (int n = 0; n < samples; ++n) {
      int64_t c = markers[size_t(p)] + n / spc;
      for (int ch = 0; ch < chans; ++ch) {
        int lane = spc > 1 ? n % spc : ch;
        const Cplx16& v = env.output[size_t(c)].dac.lane[size_t(lane)];
        capture.push_back({double(v.re), double(v.im)});
      }
    }
  }

  // Scene geometry for the independent check
  std::string folder = "moving_targets_" + std::string(kBuild == Build::W ? "w" : "m") + "_" +
                       std::to_string(env.seed);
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
               "{\"sample_rate_hz\": %.6f, \"carrier_hz\": %.6f, \"bandwidth_hz\": %.6f, \"pri_s\": %.12e,\n"
               " \"pulses\": %d, \"samples\": %d, \"channels\": %d, \"delay_offset_samples\": %d,\n"
               " \"data\": \"capture.bin\", \"reference\": \"reference.bin\", \"reference_samples\": %zu,\n"
               " \"platform\": {\"position_m\": [%.9f, %.9f], \"velocity_mps\": [%.9f, %.9f]},\n"
               " \"targets\": [",
               sample_rate, m.carrier, bandwidth, pri_s, m.pulses, samples, chans,
               spc * (kLatencyClocks + int(s.coarse_delay)), reference.size(), m.platform.x, m.platform.y,
               m.platform.vx, m.platform.vy);
  for (size_t t = 0; t < m.targets.size(); ++t) {
    const Body& b = m.targets[t];
    std::fprintf(meta, "%s\n  {\"position_m\": [%.9f, %.9f], \"velocity_mps\": [%.9f, %.9f]}", t ? "," : "", b.x,
                 b.y, b.vx, b.vy);
  }
  std::fprintf(meta, "]}\n");
  std::fclose(meta);

  std::fflush(stdout);
  std::string command = "python3 " + script_path("range_doppler.py") + " " + folder + "/capture.json";
  int status = std::system(command.c_str());
  if (status != 0) env.error("range and Doppler check failed (" + command + ")");
}

Register moving_targets("moving_targets", test_moving_targets);

}  // namespace
}  // namespace tb
