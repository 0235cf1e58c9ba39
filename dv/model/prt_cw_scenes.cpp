// =============================================================================
// prt_cw_scenes.cpp : full-range continuous-wave scene draw and measures
// =============================================================================

#include "prt_cw_scenes.h"

#include <algorithm>
#include <cmath>
#include <limits>

#include "prt_cw.h"
#include "prt_rotator.h"

namespace prt {

namespace {

// =============================================================================
// Ranges of the draw
// =============================================================================

constexpr double kMetre          = 1048576.0;
constexpr double kFullScale      = 131072.0;
constexpr double kPlatformLow    = 50.0;
constexpr double kPlatformHigh   = 1000.0;
constexpr double kRangeOffset    = 1.0;
constexpr double kExtraMax       = 25.0;
constexpr double kScatterOffset  = 7.0;
constexpr double kNearest        = 100.0;
constexpr double kSpacingLow     = 1.0;
constexpr double kSpacingHigh    = 4.0;
constexpr double kFill           = 0.8;
constexpr double kFillLeast      = 0.2;
constexpr int    kFullEvery      = 6;
constexpr int    kExtendedEvery  = 3;
constexpr int    kMarginSamples  = 16;
constexpr int    kAttempts       = 400;

// The carrier spans the whole k_phase field, up to 38.4 GHz
constexpr uint64_t kPhaseWordMax = (uint64_t(1) << 40) - 1;

// Velocity words span the whole 24-bit field, about +-2,930 m/s on each axis
constexpr int32_t kVelocityWordMax = (int32_t(1) << 23) - 1;
constexpr int32_t kVelocityWordMin = -(int32_t(1) << 23);

// Reference ranges, which the accuracy targets apply to: carrier 1 to 10 GHz,
// platform 250 m/s and targets 50 m/s on each axis, as the other full-range
// lines draw them
constexpr double kCarrierLow    = 1e9;
constexpr double kCarrierHigh   = 10e9;
constexpr double kPlatformSpeed = 250.0;
constexpr double kTargetSpeed   = 50.0;

PulseCommand command_of(const Scene& s, int k) {
  PulseCommand c;
  c.pulse = uint32_t(k);
  c.cpi_first = k % int(std::max<uint32_t>(s.cpi_len, 1)) == 0;
  c.scene_first = k == 0;
  return c;
}

// =============================================================================
// Coarse delay and amplitude scale
// =============================================================================

// As the full-range lines place a scene, over the updates of the run, with
// every magnitude widened by the fraction that an update can extrapolate.
// A coefficient of a fraction f + x with |x| up to h and its neighbour sum to
// at most (1 + 2h) times the amplitude.
bool place(Scene& s, Build build, bool* too_wide) {
  const int spc = samples_per_clock(build);
  const double half_played = 0.5 * spc * double(s.pri + s.late);
  *too_wide = false;
  s.amp_scale = 1;
  s.coarse_delay = 0;

  // Delay span over the run
  SwerlingRoots unit;
  unit.fill(1.0);
  double nearest = std::numeric_limits<double>::infinity();
  double farthest = -nearest;
  for (int k : {0, kCwSceneUpdates}) {
    for (const DoublePath& d : scene_paths_double(s, build, k, unit)) {
      nearest = std::min(nearest, d.path.delay);
      farthest = std::max(farthest, d.path.delay);
    }
  }
  int64_t coarse = int64_t(std::floor((nearest - kMarginSamples) / spc));
  if (coarse < 0 || coarse > kCoarseMax) return false;
  if (farthest - double(spc) * coarse > tap_delay_max(build) - kMarginSamples) {
    *too_wide = true;
    return false;
  }
  s.coarse_delay = uint32_t(coarse);

  // Largest widened kept sum and single magnitude at a scale of one
  SceneBitTrue model(build);
  double kept_sum = 0.0;
  double single = 0.0;
  for (int k = 0; k <= kCwSceneUpdates; ++k) {
    BtSet set = model.compute(s, command_of(s, k));
    std::vector<Contribution> kept;
    std::vector<DoublePath> paths;
    SwerlingRoots roots = swerling_roots(s, model);
    kept_contributions(s, build, k, set, roots, &kept, &paths);
    double sum = 0.0;
    for (size_t j = 0; j < paths.size() && j < kept.size(); ++j) {
      sum += paths[j].magnitude * (1.0 + 2.0 * std::fabs(kept[j].alpha) * half_played);
    }
    kept_sum = std::max(kept_sum, sum);
    for (const DoublePath& d : scene_paths_double(s, build, k, roots)) {
      double widen = 1.0 + 2.0 * std::fabs(d.path.alpha) * half_played;
      single = std::max(single, d.magnitude * widen);
    }
  }
  if (kept_sum <= 0.0) return false;
  double scale = std::min(kFill * kFullScale / kept_sum, kFill * kFullScale / single);
  scale = std::min(std::floor(scale), 65535.0);
  if (scale < 1.0 || scale * kept_sum < kFillLeast * kFullScale) return false;
  s.amp_scale = uint32_t(scale);
  return true;
}

// =============================================================================
// Scene draw
// =============================================================================

// Extended targets as in the full-range Doppler lines: scatterers in a row
// across the line of sight, pulled back by c^2/2R so that their ranges agree
// within a millimetre
void extend(Scene& s, std::mt19937_64& rng, bool full) {
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); };
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };

  const double platform_x = double(s.platform_x) / kMetre;
  const double platform_y = double(s.platform_y) / kMetre;
  for (uint32_t t = 0; t < s.targets; t += kExtendedEvery) {
    TargetRec& target = s.target[t];
    double dx = double(target.x) / kMetre - platform_x;
    double dy = double(target.y) / kMetre - platform_y;
    double range = std::hypot(dx, dy);
    double ux = dx / range;
    double uy = dy / range;

    int count = full ? kMaxScatterers : pick(2, kMaxScatterers);
    uint32_t paths = s.scat[t * kMaxScatterers].paths;
    target.scatterers = uint32_t(count);
    double spacing = uniform(kSpacingLow, kSpacingHigh);
    double range_offset = uniform(-kRangeOffset, kRangeOffset);
    std::array<uint32_t, kMaxPaths> extra{};
    for (uint32_t p = 0; p < paths; ++p) {
      extra[p] = uint32_t(std::llround((kRangeOffset + range_offset + (p ? uniform(0.0, kExtraMax) : 0.0)) * kMetre));
    }

    for (int k = 0; k < count; ++k) {
      double across = (k - 0.5 * (count - 1)) * spacing;
      double back = across * across / (2.0 * range);
      ScatRec& scat = s.scat[t * kMaxScatterers + uint32_t(k)];
      scat.offset_x = int32_t(std::llround((-uy * across - ux * back) * kMetre));
      scat.offset_y = int32_t(std::llround((ux * across - uy * back) * kMetre));
      if (scat.rcs_amp == 0) scat.rcs_amp = uint32_t(pick(0, 65535));
      scat.paths = paths;
      for (uint32_t p = 0; p < kMaxPaths; ++p) {
        s.path_extra[(t * kMaxScatterers + uint32_t(k)) * kMaxPaths + p] = p < paths ? extra[p] : 0u;
      }
    }
  }
}

}  // namespace

CwDraw draw_cw_scene(std::mt19937_64& rng, Build build, uint32_t id, bool full, bool internal, bool format) {
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); };
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
  // Uniform in the logarithm of one more than the value
  auto log_pick = [&](int low, int high) {
    double value = (low + 1) * std::exp(uniform(0.0, std::log(double(high + 1) / double(low + 1)))) - 1.0;
    return int(std::clamp<int64_t>(std::llround(value), low, high));
  };
  const double velocity_lsb = std::ldexp(1.0, 40) / kClockHz;
  auto velocity = [&](double speed) {
    if (format) return int32_t(std::uniform_int_distribution<int32_t>(kVelocityWordMin, kVelocityWordMax)(rng));
    return int32_t(std::llround(uniform(-speed, speed) * velocity_lsb));
  };

  const double samples_per_metre = 2.0 * samples_per_clock(build) * kClockHz / kLightSpeed;
  const double window_metres = tap_delay_max(build) / samples_per_metre;
  double half = 0.45 * window_metres;

  for (int attempt = 0; attempt < kAttempts; ++attempt) {
    CwDraw d;
    Scene& s = d.scene;
    s.scene_id = id;
    s.cw_mode = true;
    s.update_internal = internal;
    s.doppler_enable = true;
    s.rate_bin_shift = 0;

    // Radar and update timing
    s.k_delay = uint64_t(std::llround(samples_per_metre * std::ldexp(1.0, 36)));
    if (format) {
      s.k_phase = std::uniform_int_distribution<uint64_t>(1, kPhaseWordMax)(rng);
    } else {
      s.k_phase = uint64_t(std::llround(2.0 * uniform(kCarrierLow, kCarrierHigh) / kLightSpeed * std::ldexp(1.0, 32)));
    }
    d.carrier = std::ldexp(double(s.k_phase), -32) * kLightSpeed / 2.0;
    s.pri = uint32_t(std::llround(kPriMin * std::pow(double(kPriMax) / kPriMin, uniform(0.0, 1.0))));
    s.cpi_len = uint32_t(pick(0, 3) == 0 ? pick(1, kCwSceneUpdates - 1) : pick(kCwSceneUpdates, kCpiMax));
    s.early = uint32_t(pick(0, kEarlyMax));
    s.late = uint32_t(pick(0, kLateMax));
    s.gate_width = uint32_t(log_pick(1, 65535));
    s.arm_window = uint32_t(log_pick(0, 65535));
    s.path_ratio = pick(0, 1) ? 39322u : uint32_t(pick(0, 65535));
    s.swerling_seed = uint32_t(rng());
    s.agc_init_shift = 17;
    s.agc_init_fine = 0x8000;
    for (int c = 0; c < kMaxChannels; ++c) s.chan_phase[size_t(c)] = pick(-32768, 32767);
    for (int k = 1; k < kCwSceneUpdates; ++k) {
      d.offset[size_t(k)] = pick(-int(s.early), int(s.late));
      d.missing[size_t(k)] = !internal && pick(0, 7) == 0;
    }

    // Smooth antenna pattern over the whole turn
    std::array<double, 4> weight{}, phase{};
    for (int h = 0; h < 4; ++h) {
      weight[size_t(h)] = uniform(0.0, 1.0) / (h + 1);
      phase[size_t(h)] = uniform(0.0, 2.0 * M_PI);
    }
    std::array<double, kAntennaEntries> pattern{};
    for (int a = 0; a < kAntennaEntries; ++a) {
      double angle = 2.0 * M_PI * a / kAntennaEntries;
      for (int h = 0; h < 4; ++h) {
        pattern[size_t(a)] += weight[size_t(h)] * std::cos((h + 1) * angle + phase[size_t(h)]);
      }
    }
    double low = *std::min_element(pattern.begin(), pattern.end());
    double high = *std::max_element(pattern.begin(), pattern.end());
    double floor_gain = uniform(0.05, 0.5);
    for (int a = 0; a < kAntennaEntries; ++a) {
      double g = floor_gain + (1.0 - floor_gain) * (pattern[size_t(a)] - low) / std::max(high - low, 1e-9);
      s.antenna[size_t(a)] = uint16_t(std::llround(65535.0 * g));
    }

    // Platform
    double platform_x = uniform(kPlatformLow, kPlatformHigh);
    double platform_y = uniform(kPlatformLow, kPlatformHigh);
    s.platform_x = std::llround(platform_x * kMetre);
    s.platform_y = std::llround(platform_y * kMetre);
    s.platform_vx = velocity(kPlatformSpeed);
    s.platform_vy = velocity(kPlatformSpeed);

    // Targets, scatterers and paths
    s.targets = uint32_t(full ? kMaxTargets : pick(1, kMaxTargets));
    for (uint32_t t = 0; t < s.targets; ++t) {
      TargetRec& target = s.target[t];
      double x = 0.0, y = 0.0;
      do {
        x = uniform(-half, half);
        y = uniform(-half, half);
      } while (std::hypot(x - platform_x, y - platform_y) < kNearest + 2.0 * kScatterOffset);
      target.x = std::llround(x * kMetre);
      target.y = std::llround(y * kMetre);
      target.vx = velocity(kTargetSpeed);
      target.vy = velocity(kTargetSpeed);
      target.priority = uint32_t(pick(0, 255));
      target.scatterers = uint32_t(full ? kMaxScatterers : pick(1, kMaxScatterers));
      target.swerling = true;
      target.rcs_amp = uint32_t(pick(0, 65535));

      double range_offset = uniform(-kRangeOffset, kRangeOffset);
      for (uint32_t k = 0; k < target.scatterers; ++k) {
        ScatRec& scat = s.scat[t * kMaxScatterers + k];
        scat.offset_x = int32_t(std::llround(uniform(-kScatterOffset, kScatterOffset) * kMetre));
        scat.offset_y = int32_t(std::llround(uniform(-kScatterOffset, kScatterOffset) * kMetre));
        scat.rcs_amp = uint32_t(pick(0, 65535));
        scat.paths = uint32_t(full ? kMaxPaths : pick(1, kMaxPaths));
        for (uint32_t p = 0; p < scat.paths; ++p) {
          double extra = kRangeOffset + range_offset + (p ? uniform(0.0, kExtraMax) : 0.0);
          s.path_extra[(t * kMaxScatterers + k) * kMaxPaths + p] = uint32_t(std::llround(extra * kMetre));
        }
      }
    }
    extend(s, rng, full);

    bool too_wide = false;
    if (!place(s, build, &too_wide)) {
      if (too_wide) half *= 0.9;
      continue;
    }

    // Gate delay over the whole range that the notice and gate delay rules
    // leave for the drawn D and PRI_min
    int least = internal ? 0 : std::max(0, cw_notice_minimum() - int(s.coarse_delay));
    int most = s.pri_min() - kGuardClocks;
    if (most < least) continue;
    s.gate_delay = uint32_t(log_pick(least, most));
    if (cw_range_reason(s, false) != REASON_OK) continue;
    d.valid = true;
    return d;
  }
  return CwDraw();
}

std::vector<CwDraw> draw_cw_line(Build build, uint32_t seed, bool format) {
  std::mt19937_64 rng(uint64_t(seed) * 0x9E3779B97F4A7C15ull + 29);
  std::vector<CwDraw> draws;
  draws.reserve(kCwScenesPerLine);
  for (int k = 0; k < kCwScenesPerLine; ++k) {
    bool full = k % kFullEvery == 1;
    bool internal = k % 2 == 1;
    draws.push_back(draw_cw_scene(rng, build, 0x7000 + uint32_t(k), full, internal, format));
  }
  return draws;
}

// =============================================================================
// Phase within an update
// =============================================================================

double turns_between(double a, double b) {
  double d = a - b;
  return d - std::floor(d + 0.5);
}

void PhaseSum::add(double degrees) {
  ++count;
  square += degrees * degrees;
  worst = std::max(worst, std::fabs(degrees));
}

void PhaseSum::add(const PhaseSum& other) {
  count += other.count;
  square += other.square;
  worst = std::max(worst, other.worst);
}

double PhaseSum::value() const { return count ? std::sqrt(square / double(count)) : 0.0; }

std::vector<CwMember> cw_members(Build build, const BtSet& set, const std::vector<Contribution>& values,
                                 const std::vector<DoublePath>& paths, int coarse, int* orphans) {
  std::vector<CwMember> members;
  size_t index = 0;
  *orphans = 0;
  for (size_t j = 0; j < set.contributions.size(); ++j) {
    if (j >= set.kept.size() || !set.kept[j]) continue;
    if (index >= values.size() || index >= paths.size()) break;
    CwMember member;
    member.word = &set.contributions[j];
    member.value = &values[index];
    member.path = &paths[index];
    ++index;
    member.slot = slot_of_word(set.set, member.word->word, 0);
    if (member.slot < 0) {
      ++*orphans;
      continue;
    }
    member.fraction = member.value->delay - double(samples_per_clock(build)) * coarse -
                      double(set.set.slot[size_t(member.slot)].delay);
    members.push_back(member);
  }
  return members;
}

void cw_update_phase(Build build, const BtSet& set, const std::vector<CwMember>& members, int offset,
                     int64_t length, int64_t next_switch, PhaseSum* sum, const StepTiming* timing) {
  const int spc = samples_per_clock(build);
  StepTiming steps;
  steps.cw = true;
  steps.offset = offset;
  const StepPlan plan = timing ? step_plan(set.set, build, *timing) : StepPlan{};
  if (timing) steps = *timing;
  for (const CwMember& member : members) {
    const Slot& slot = set.set.slot[size_t(member.slot)];
    TapPlayer player(slot, member.slot, plan.taps[size_t(member.slot)], steps, build);
    const int phase_of_tap = member.slot % kSegmentClocks;
    const double word = std::ldexp(double(member.word->phase), -24);
    const double phase = member.path->path.phase;
    const double beta = member.value->beta;
    const double alpha = member.value->alpha;
    const double programmed = double(slot.delay) + member.fraction;
    int64_t used = std::numeric_limits<int64_t>::min();
    double applied = 0.0;
    for (int64_t g = 0; g < length; ++g) {
      const TapPlayer::Play play = player.play(cw_segment_used(g, phase_of_tap, 0, next_switch), g);
      if (!play.valid) break;
      if (play.time != used) {
        used = play.time;
        RotatorPhase turn = rotator_phase(slot.beta_ref, play.time);
        applied = word + std::atan2(double(turn.sin), double(turn.cos)) / (2.0 * M_PI);
      }
      for (int i = 0; i < spc; ++i) {
        double sample = double(spc) * double(g + offset) + i;
        double instant = (sample - programmed) / (1.0 + alpha);
        sum->add(360.0 * turns_between(applied, phase + beta * instant));
      }
    }
  }
}

}  // namespace prt
