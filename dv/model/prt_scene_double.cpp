// =============================================================================
// prt_scene_double.cpp : double-precision echo model and accuracy measures
// =============================================================================

#include "prt_scene_double.h"

#include <algorithm>
#include <cmath>
#include <limits>
#include <random>

#include "prt_echo.h"
#include "prt_rotator.h"

namespace prt {

namespace {

constexpr double kTwoPi = 2.0 * M_PI;
constexpr double kMetresPerLsb = 1.0 / 1048576.0;
constexpr double kFullScale = 131072.0;
constexpr double kSwerlingRootMax = 56242.0 / 16384.0;
constexpr double kRangeLimitMetres = 8192.0;

double wrap_turns(double turns) { return turns - std::floor(turns); }

}  // namespace

// =============================================================================
// Contributions
// =============================================================================

SwerlingRoots swerling_roots(const Scene& scene, const SceneBitTrue& model) {
  SwerlingRoots roots;
  for (int t = 0; t < kMaxTargets; ++t) {
    double u = (double(model.swerling_uniform(t)) + 0.5) / 65536.0;
    roots[size_t(t)] = scene.target[size_t(t)].swerling ? std::sqrt(-std::log(u)) : 1.0;
  }
  return roots;
}

std::vector<DoublePath> scene_paths_double(const Scene& scene, Build build, int64_t pulse_index,
                                           const SwerlingRoots& roots) {
  return scene_paths_double_at(scene, build, int64_t(scene.pri) * pulse_index, roots);
}

std::vector<DoublePath> scene_paths_double_at(const Scene& scene, Build build, int64_t motion_clocks,
                                              const SwerlingRoots& roots) {
  const int spc = samples_per_clock(build);
  const int chans = channels(build);
  const double k_delay = std::ldexp(double(scene.k_delay), -56);
  const double shift_samples = double(spc) * scene.coarse_delay;

  // Exact positions in 2^-40 m
  auto position = [&](int64_t start, int32_t velocity) {
    return (__int128(start) << 20) + __int128(velocity) * __int128(motion_clocks);
  };
  __int128 px = position(scene.platform_x, scene.platform_vx);
  __int128 py = position(scene.platform_y, scene.platform_vy);

  std::vector<DoublePath> out;
  for (int t : priority_order(scene)) {
    const TargetRec& target = scene.target[size_t(t)];
    __int128 tx = position(target.x, target.vx);
    __int128 ty = position(target.y, target.vy);
    int scatterers = int(std::min<uint32_t>(target.scatterers, kMaxScatterers));
    for (int s = 0; s < scatterers; ++s) {
      const ScatRec& scat = scene.scat[size_t(t * kMaxScatterers + s)];
      double dx = std::ldexp(double(tx + (__int128(scat.offset_x) << 20) - px), -40);
      double dy = std::ldexp(double(ty + (__int128(scat.offset_y) << 20) - py), -40);
      bool out_of_range = std::fabs(dx) >= kRangeLimitMetres || std::fabs(dy) >= kRangeLimitMetres;
      double range = std::hypot(dx, dy);
      double theta = wrap_turns(std::atan2(dx, dy) / kTwoPi);
      double sin_theta = range > 0.0 ? dx / range : 0.0;

      // Range rate from the exact positions, per clock and per sample
      double vrx = std::ldexp(double(int64_t(target.vx) - scene.platform_vx), -40);
      double vry = std::ldexp(double(int64_t(target.vy) - scene.platform_vy), -40);
      double rate_clock = range > 0.0 && !out_of_range ? (dx * vrx + dy * vry) / range : 0.0;
      double rate_lsb = rate_clock / kMetresPerLsb / spc;
      double alpha = scene.doppler_enable ? rate_lsb * std::ldexp(double(scene.k_delay), -56) : 0.0;
      double beta = scene.doppler_enable ? rate_lsb * std::ldexp(double(scene.k_phase), -52) : 0.0;

      // Scatterer factors
      double position_in_table = theta * 256.0;
      int entry = int(std::floor(position_in_table)) & 255;
      double f = position_in_table - std::floor(position_in_table);
      double gain = (scene.antenna[size_t(entry)] * (1.0 - f) + scene.antenna[size_t((entry + 1) & 255)] * f) / 65536.0;
      double aspect = std::pow(std::fabs(std::cos(kTwoPi * theta)), 2.5);
      double rcs = (target.rcs_amp / 65536.0) * (scat.rcs_amp / 65536.0);

      int paths = int(std::min<uint32_t>(scat.paths, kMaxPaths));
      for (int p = 0; p < paths; ++p) {
        DoublePath d;
        d.look_angle = theta;
        d.range_rate = rate_clock * kClockHz;
        PathContribution& c = d.path;
        c.alpha = alpha;
        c.beta = beta;
        c.target = t;
        c.scatterer = s;
        c.path = p;
        uint32_t extra = scene.path_extra[size_t((t * kMaxScatterers + s) * kMaxPaths + p)];
        double range_lsb = range / kMetresPerLsb + double(extra);
        c.range = range_lsb * kMetresPerLsb;
        c.delay = range_lsb * k_delay - double(spc) * kLatencyClocks;

        // Carrier phase, the whole part of the range exactly
        double whole = std::floor(range_lsb);
        __int128 exact = __int128(int64_t(whole)) * __int128(scene.k_phase);
        double turns = std::ldexp(double(exact & ((__int128(1) << 52) - 1)), -52) +
                       (range_lsb - whole) * std::ldexp(double(scene.k_phase), -52);
        c.phase = wrap_turns(turns);

        double programmed = c.delay - shift_samples;
        d.out_of_window = out_of_range || programmed < 0.0 || std::floor(programmed) > tap_delay_max(build);

        double ratio = std::pow(scene.path_ratio / 65536.0, p);
        double metres = c.range;
        d.magnitude = scene.amp_scale * std::ldexp(1.0, 27) * gain * aspect * rcs * roots[size_t(t)] * ratio /
                      (metres * metres);
        for (int ch = 0; ch < chans; ++ch) {
          double phase = c.phase;
          if (build == Build::M) phase += scene.chan_phase[size_t(ch)] / 32768.0 * sin_theta;
          c.amp[size_t(ch)] = std::polar(d.magnitude / kFullScale, -kTwoPi * phase);
        }
        out.push_back(d);
      }
    }
  }
  return out;
}

std::vector<Contribution> to_contributions(const std::vector<DoublePath>& paths) {
  std::vector<Contribution> out;
  for (const DoublePath& d : paths) {
    if (d.out_of_window) continue;
    Contribution c;
    c.delay = d.path.delay;
    c.amp = d.path.amp;
    c.alpha = d.path.alpha;
    c.beta = d.path.beta;
    out.push_back(c);
  }
  return out;
}

int kept_contributions(const Scene& scene, Build build, int64_t pulse_index, const BtSet& set,
                       const SwerlingRoots& roots, std::vector<Contribution>* contributions,
                       std::vector<DoublePath>* paths) {
  return kept_contributions_at(scene, build, int64_t(scene.pri) * pulse_index, set, roots, contributions, paths);
}

int kept_contributions_at(const Scene& scene, Build build, int64_t motion_clocks, const BtSet& set,
                          const SwerlingRoots& roots, std::vector<Contribution>* contributions,
                          std::vector<DoublePath>* paths) {
  std::vector<DoublePath> all = scene_paths_double_at(scene, build, motion_clocks, roots);
  int misaligned = all.size() == set.contributions.size() ? 0 : 1;
  contributions->clear();
  if (paths) paths->clear();
  size_t n = std::min(all.size(), set.contributions.size());
  for (size_t i = 0; i < n; ++i) {
    if (i >= set.kept.size() || !set.kept[i]) continue;
    const BtContribution& b = set.contributions[i];
    const DoublePath& d = all[i];
    if (b.target != d.path.target || b.scatterer != d.path.scatterer || b.path != d.path.path) {
      ++misaligned;
      continue;
    }

    Contribution c;
    c.delay = d.path.delay;
    c.amp = d.path.amp;
    c.alpha = d.path.alpha;
    c.beta = d.path.beta;
    contributions->push_back(c);
    if (paths) paths->push_back(d);
  }
  return misaligned;
}

std::vector<std::complex<double>> echo_double(const std::vector<Contribution>& contributions, Build build,
                                              int coarse_delay, int channel,
                                              const std::vector<std::complex<double>>& input, size_t length) {
  const double shift = double(samples_per_clock(build)) * coarse_delay;
  std::vector<std::complex<double>> y(length);
  auto at = [&](int64_t index) -> std::complex<double> {
    return (index < 0 || index >= int64_t(input.size())) ? 0.0 : input[size_t(index)];
  };
  for (const Contribution& c : contributions) {
    Contribution scaled = c;
    for (auto& a : scaled.amp) a *= kFullScale;
    for (size_t m = 0; m < length; ++m) y[m] += contribution_echo(scaled, channel, shift, 0.0, int64_t(m), at);
  }
  return y;
}

// =============================================================================
// Accuracy measures
// =============================================================================

double nrmse(const std::vector<std::complex<double>>& reference, const std::vector<std::complex<double>>& test) {
  size_t n = std::min(reference.size(), test.size());
  if (n == 0) return std::numeric_limits<double>::quiet_NaN();
  double sum = 0.0;
  double high = 0.0;
  double low = std::numeric_limits<double>::infinity();
  for (size_t i = 0; i < n; ++i) {
    sum += std::norm(reference[i] - test[i]);
    high = std::max(high, std::abs(reference[i]));
    low = std::min(low, std::abs(reference[i]));
  }
  double rms = std::sqrt(sum / double(n));
  if (high - low <= 0.0) return rms == 0.0 ? 0.0 : std::numeric_limits<double>::infinity();
  return rms / (high - low);
}

PhaseError phase_error(const std::vector<BtContribution>& bit_true, const std::vector<DoublePath>& reference,
                       Build build, double min_magnitude) {
  PhaseError e;
  double sum = 0.0;
  size_t n = std::min(bit_true.size(), reference.size());
  for (size_t i = 0; i < n; ++i) {
    for (int ch = 0; ch < channels(build); ++ch) {
      std::complex<double> ref = reference[i].path.amp[size_t(ch)] * kFullScale;
      if (std::abs(ref) < min_magnitude) continue;
      std::complex<double> seen(bit_true[i].word.re[size_t(ch)], bit_true[i].word.im[size_t(ch)]);
      double degrees = std::arg(seen * std::conj(ref)) * 180.0 / M_PI;
      sum += degrees * degrees;
      e.max_degrees = std::max(e.max_degrees, std::fabs(degrees));
      ++e.count;
    }
  }
  e.rms_degrees = e.count ? std::sqrt(sum / e.count) : 0.0;
  return e;
}

PhaseError doppler_phase_error(const BtSet& set, const std::vector<DoublePath>& reference, Build build,
                               int rate_bin_shift, int window_groups, double min_magnitude,
                               const StepTiming* timing) {
  PhaseError e;
  double sum = 0.0;
  const int spc = samples_per_clock(build);
  size_t n = std::min(set.contributions.size(), reference.size());
  for (size_t i = 0; i < n; ++i) {
    if (i >= set.kept.size() || !set.kept[i]) continue;
    const BtContribution& b = set.contributions[i];
    const DoublePath& d = reference[i];
    if (b.target != d.path.target || b.scatterer != d.path.scatterer || b.path != d.path.path) continue;

    // Slot of the contribution's key
    int32_t beta_ref = 0;
    uint32_t offset = 0;
    rate_bin(b.word.beta, rate_bin_shift, &beta_ref, &offset);
    const int tap = slot_of_word(set.set, b.word, rate_bin_shift);
    if (tap < 0) continue;
    const int delay = int(b.word.delay_int);
    std::vector<TapStep> none;
    StepTiming still;
    const StepPlan plan = timing ? step_plan(set.set, build, *timing) : StepPlan{};
    TapPlayer player(set.set.slot[size_t(tap)], tap, timing ? plan.taps[size_t(tap)] : none,
                     timing ? *timing : still, build);

    for (int ch = 0; ch < channels(build); ++ch) {
      std::complex<double> ref = d.path.amp[size_t(ch)] * kFullScale;
      if (std::abs(ref) < min_magnitude) continue;
      std::complex<double> word(b.word.re[size_t(ch)], b.word.im[size_t(ch)]);
      double base = std::arg(word * std::conj(ref)) / kTwoPi;
      int64_t time = std::numeric_limits<int64_t>::min();
      double applied = 0.0;
      for (int64_t g = 0; g < window_groups; ++g) {
        const TapPlayer::Play play = player.play(segment_start(g, tap % kSegmentClocks), g);
        if (!play.valid) break;
        if (play.time != time) {
          time = play.time;
          const int64_t m2 = play.time;
          RotatorPhase p = rotator_phase(beta_ref, m2);
          double first_order = std::atan(kTwoPi * std::ldexp(double(offset), -34) * 0.5 * m2) / kTwoPi;
          applied = -std::atan2(double(p.sin), double(p.cos)) / kTwoPi - first_order;
        }
        for (int lane = 0; lane < spc; ++lane) {
          int64_t m = g * spc + lane - delay;
          if (m < 0) continue;
          double turns = base + applied + d.path.beta * double(m);
          turns -= std::nearbyint(turns);
          double degrees = turns * 360.0;
          sum += degrees * degrees;
          e.max_degrees = std::max(e.max_degrees, std::fabs(degrees));
          ++e.count;
        }
      }
    }
  }
  e.rms_degrees = e.count ? std::sqrt(sum / e.count) : 0.0;
  return e;
}

int distinct_delays(const std::vector<BtContribution>& contributions) {
  std::vector<uint32_t> delays;
  for (const BtContribution& b : contributions) {
    if (!b.word.out_of_window) delays.push_back(b.word.delay_int);
  }
  std::sort(delays.begin(), delays.end());
  return int(std::unique(delays.begin(), delays.end()) - delays.begin());
}

// =============================================================================
// Update time
// =============================================================================

int update_budget(const Scene& scene) {
  int half = (scene.contribution_count() + 1) / 2;
  return kUpdateOverhead + std::max(scene.scatterer_count(), half);
}

void UpdateTimeMeter::set_done(int64_t clock) {
  if (pending_.empty()) {
    ++unmatched_;
    return;
  }
  worst_ = std::max(worst_, clock - pending_.front());
  pending_.pop_front();
  ++sets_;
}

// =============================================================================
// Random scenes
// =============================================================================

Scene random_scene(uint64_t seed, Build build, bool zero_velocity, SceneDraw* draw) {
  std::mt19937_64 rng(seed);
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); };
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };

  const int spc = samples_per_clock(build);
  const double sample_rate = kClockHz * spc;
  const double samples_per_metre = 2.0 * sample_rate / kLightSpeed;
  const double window_metres = tap_delay_max(build) / samples_per_metre;
  const double velocity_lsb = std::ldexp(1.0, 40) / kClockHz;
  const double margin = 8.0;

  for (int attempt = 0;; ++attempt) {
    Scene s;
    s.scene_id = uint32_t(seed);
    double carrier = uniform(1e9, 10e9);
    s.k_delay = uint64_t(std::llround(samples_per_metre * std::ldexp(1.0, 36)));
    s.k_phase = uint64_t(std::llround(2.0 * carrier / kLightSpeed * std::ldexp(1.0, 32)));
    s.pri = uint32_t(std::llround(uniform(10e-6, 100e-6) * kClockHz));
    s.cpi_len = uint32_t(pick(128, 1024));
    s.early = uint32_t(pick(0, kEarlyMax));
    s.late = uint32_t(pick(0, kLateMax));
    s.gate_width = uint32_t(pick(64, 512));
    s.path_ratio = 39322;
    s.swerling_seed = uint32_t(rng());
    for (int c = 0; c < kMaxChannels; ++c) s.chan_phase[size_t(c)] = pick(-32767, 32767);

    // Platform on the +y side of the scene centre, so the look angle stays
    // near a half turn and the aspect term near one
    double half = window_metres * 0.3 / (1.0 + attempt * 0.2);
    double centre_range = uniform(std::max(100.0, 2.5 * half), std::max(100.0, 2.5 * half) + 1000.0);
    double bearing = uniform(-M_PI / 6, M_PI / 6);
    double platform_x = centre_range * std::sin(bearing);
    double platform_y = centre_range * std::cos(bearing);
    s.platform_x = std::llround(platform_x / kMetresPerLsb);
    s.platform_y = std::llround(platform_y / kMetresPerLsb);
    if (!zero_velocity) {
      s.platform_vx = int32_t(std::llround(uniform(-250.0, 250.0) * velocity_lsb));
      s.platform_vy = int32_t(std::llround(uniform(-250.0, 250.0) * velocity_lsb));
    }

    // Antenna: Gaussian beam on the scene centre, wide enough for the scene
    double boresight = wrap_turns(std::atan2(-platform_x, -platform_y) / kTwoPi);
    double width = std::max(std::atan(half * 1.5 / centre_range) / kTwoPi, 0.01);
    for (int a = 0; a < kAntennaEntries; ++a) {
      double offset = wrap_turns(a / 256.0 - boresight + 0.5) - 0.5;
      s.antenna[size_t(a)] = uint16_t(std::llround(65535.0 * std::exp(-0.5 * std::pow(offset / width, 2.0))));
    }

    // Targets
    s.targets = uint32_t(pick(1, 8));
    for (uint32_t t = 0; t < s.targets; ++t) {
      TargetRec& target = s.target[t];
      target.x = std::llround(uniform(-half, half) / kMetresPerLsb);
      target.y = std::llround(uniform(-half, half) / kMetresPerLsb);
      if (!zero_velocity) {
        target.vx = int32_t(std::llround(uniform(-50.0, 50.0) * velocity_lsb));
        target.vy = int32_t(std::llround(uniform(-50.0, 50.0) * velocity_lsb));
      }
      target.priority = uint32_t(pick(0, 255));
      target.scatterers = uint32_t(pick(1, 2));
      target.swerling = pick(0, 1);
      target.rcs_amp = uint32_t(pick(16384, 65535));
      for (uint32_t k = 0; k < target.scatterers; ++k) {
        ScatRec& scat = s.scat[t * kMaxScatterers + k];
        scat.offset_x = int32_t(std::llround(uniform(-5.0, 5.0) / kMetresPerLsb));
        scat.offset_y = int32_t(std::llround(uniform(-5.0, 5.0) / kMetresPerLsb));
        scat.rcs_amp = uint32_t(pick(16384, 65535));
        scat.paths = uint32_t(pick(1, 2));
        for (uint32_t p = 1; p < scat.paths; ++p) {
          s.path_extra[(t * kMaxScatterers + k) * kMaxPaths + p] = uint32_t(std::llround(uniform(0.0, 25.0) / kMetresPerLsb));
        }
      }
    }

    // Coarse delay from the nearest path over the CPI, and the window check
    SwerlingRoots bound;
    for (int t = 0; t < kMaxTargets; ++t) bound[size_t(t)] = s.target[size_t(t)].swerling ? kSwerlingRootMax : 1.0;
    s.amp_scale = 1;
    double nearest = 1e30, farthest = -1e30, total = 0.0;
    for (int64_t pulse : {int64_t(0), int64_t(s.cpi_len) - 1}) {
      for (const DoublePath& d : scene_paths_double(s, build, pulse, bound)) {
        nearest = std::min(nearest, d.path.delay);
        farthest = std::max(farthest, d.path.delay);
        if (pulse == 0) total += d.magnitude;
      }
    }
    int64_t coarse = int64_t(std::floor((nearest - margin) / spc));
    if (coarse < 0 || coarse > kCoarseMax) continue;
    if (farthest - double(spc) * coarse > tap_delay_max(build) - margin) continue;
    s.coarse_delay = uint32_t(coarse);

    // Sum of all contributions below 0.9 of full scale
    double scale = std::floor(0.9 * kFullScale / total);
    if (scale < 1.0) continue;
    s.amp_scale = uint32_t(std::min(scale, 65535.0));

    if (draw) {
      draw->carrier_hz = carrier;
      draw->sample_rate_hz = sample_rate;
      draw->scene_half_width_m = half;
    }
    return s;
  }
}

}  // namespace prt
