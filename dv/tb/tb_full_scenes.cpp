// =============================================================================
// tb_full_scenes.cpp : random scenes over the full parameter ranges
// =============================================================================

#include <array>
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <limits>
#include <random>

#include "prt_rotator.h"
#include "prt_scene_double.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Ranges of the draw
// =============================================================================

constexpr uint64_t kDescA = 0x0010000;
constexpr uint64_t kDescB = 0x0040000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
const Gain kUnity{17, 0x8000};

constexpr double kMetre          = 1048576.0;
constexpr double kFullScale      = 131072.0;
constexpr double kPlatformLow    = 50.0;
constexpr double kPlatformHigh   = 1000.0;
constexpr double kPlatformSpeed  = 250.0;
constexpr double kTargetSpeed    = 50.0;
constexpr double kRangeOffset    = 1.0;
constexpr double kExtraMax       = 25.0;
constexpr double kScatterOffset  = 7.0;
constexpr double kNearest        = 100.0;
constexpr double kFill           = 0.8;
constexpr double kFillLeast      = 0.2;
constexpr int    kInputAmplitude = 24000;
constexpr int    kScenesPerLine  = 25;
constexpr int    kFullEvery      = 6;
constexpr int    kCpiPulses      = 64;
constexpr int    kMarginSamples  = 16;
constexpr int    kArmMargin      = 1200;
constexpr int    kDisableAfter   = 200;
constexpr int    kAttempts       = 400;
constexpr uint32_t kRotateLimit  = 79593;
constexpr double kPhaseTarget    = 0.05;
constexpr double kNrmseTarget    = 0.0025;

// Whole fields of the format lines: 24-bit velocity words and the 40-bit
// phase constant
constexpr int32_t  kVelocityWordMin = -(int32_t(1) << 23);
constexpr int32_t  kVelocityWordMax = (int32_t(1) << 23) - 1;
constexpr uint64_t kPhaseWordMax    = (uint64_t(1) << 40) - 1;

// Extended targets of the intra-pulse Doppler draw
constexpr double kSpacingLow     = 1.0;
constexpr double kSpacingHigh    = 4.0;
constexpr int    kExtendedEvery  = 3;
constexpr int    kWideTargets    = 4;
constexpr int    kWidePaths      = 2;
constexpr int    kWideScenes     = 10;

// Shorter lines of the per-landing CI
constexpr int    kShortScenes     = 8;
constexpr int    kShortWideScenes = 4;
constexpr double kAngleFloor     = 1024.0;

// Gates are drawn log-uniform from kGateLow clocks up to the WINDOW rule's
// limit. The wide-bin line keeps gates of at most kWideGateMax clocks, because
// its shift is the widest recommended for gates up to 2,048 clocks.
constexpr double kGateLow        = 64.0;
constexpr int    kWideGateMax    = 1024;
constexpr int    kIdleLimit      = 80000;

// Upper gate width of each band of the figures, in clocks
constexpr std::array<uint32_t, 3> kBandTop = {1024, 8192, 65535};
constexpr double kWideFloor      = 16384.0;

// RMS bound of the rate bin remainder over the window, as a fraction of the
// member amplitudes, at the widest recommended bin
constexpr double kBinBoundRms    = 5.4e-4;

struct Variant {
  bool doppler = false;
  int bin_shift = 0;
  bool wide = false;
  bool format = false;
  int scenes = 0;
};

struct Draw {
  Scene scene;
  int pulses = 0;
  double carrier = 0.0;
};

PulseCommand command_of(const Scene& s, int k) {
  PulseCommand c;
  c.pulse = uint32_t(k);
  c.cpi_first = k % int(std::max<uint32_t>(s.cpi_len, 1)) == 0;
  c.scene_first = k == 0;
  return c;
}

// Record field of width bits from bit lsb (out_saturations at 48, coef_saturations at 80)
uint64_t record_bits(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= uint64_t((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

double turns_between(double a, double b) {
  double d = a - b;
  return d - std::floor(d + 0.5);
}

// =============================================================================
// Coarse delay and amplitude scale
// =============================================================================

// Places the nearest path of the run a margin inside the window, and scales
// the amplitude so that the kept contributions of every pulse sum to at most
// kFill of full scale. Fails when the scene does not fit the window or cannot
// reach kFillLeast of full scale.
bool place(Scene& s, int pulses, bool* too_wide, double headroom = 1.0) {
  const int spc = samples_per_clock(kBuild);
  *too_wide = false;
  s.amp_scale = 1;
  s.coarse_delay = 0;

  // Delay span over the run
  SwerlingRoots unit;
  unit.fill(1.0);
  double nearest = std::numeric_limits<double>::infinity();
  double farthest = -nearest;
  for (int k : {0, pulses - 1}) {
    for (const DoublePath& d : scene_paths_double(s, kBuild, k, unit)) {
      nearest = std::min(nearest, d.path.delay);
      farthest = std::max(farthest, d.path.delay);
    }
  }
  int64_t coarse = int64_t(std::floor((nearest - kMarginSamples) / spc));
  if (coarse < 0 || coarse > kCoarseMax) return false;
  if (farthest - double(spc) * coarse > tap_delay_max(kBuild) - kMarginSamples) {
    *too_wide = true;
    return false;
  }
  s.coarse_delay = uint32_t(coarse);

  // Largest kept sum and largest single magnitude at a scale of one
  SceneBitTrue model(kBuild);
  double kept_sum = 0.0;
  double single = 0.0;
  for (int k = 0; k < pulses; ++k) {
    PulseCommand command = command_of(s, k);
    BtSet set = model.compute(s, command);
    if (k != 0 && k != pulses - 1 && !command.cpi_first) continue;
    std::vector<Contribution> kept;
    std::vector<DoublePath> paths;
    SwerlingRoots roots = swerling_roots(s, model);
    kept_contributions(s, kBuild, k, set, roots, &kept, &paths);
    double sum = 0.0;
    for (const DoublePath& d : paths) sum += d.magnitude;
    kept_sum = std::max(kept_sum, sum);
    for (const DoublePath& d : scene_paths_double(s, kBuild, k, roots)) single = std::max(single, d.magnitude);
  }
  if (kept_sum <= 0.0) return false;
  double scale = std::min(kFill * kFullScale / kept_sum, kFill * kFullScale / single) / headroom;
  scale = std::min(std::floor(scale), 65535.0);
  if (scale < 1.0 || scale * kept_sum < kFillLeast * kFullScale) return false;
  s.amp_scale = uint32_t(scale);
  return true;
}

// =============================================================================
// Scene draw
// =============================================================================

// Turns some targets into extended targets: two to four scatterers in a row
// across the line of sight at pulse 0, pulled back by c^2/2R so that their
// ranges stay within a millimetre, with one set of extra path lengths for
// all of them. Their range rates then differ through the look angle alone.
void extend(Scene& s, std::mt19937_64& rng, bool full, const Variant& variant) {
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); };
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };

  const double platform_x = double(s.platform_x) / kMetre;
  const double platform_y = double(s.platform_y) / kMetre;
  for (uint32_t t = 0; t < s.targets; ++t) {
    if (!variant.wide && t % kExtendedEvery != 0) continue;
    TargetRec& target = s.target[t];
    double dx = double(target.x) / kMetre - platform_x;
    double dy = double(target.y) / kMetre - platform_y;
    double range = std::hypot(dx, dy);
    double ux = dx / range;
    double uy = dy / range;

    int count = full ? kMaxScatterers : pick(2, kMaxScatterers);
    uint32_t paths = s.scat[t * kMaxScatterers].paths;
    if (variant.wide) paths = uint32_t(pick(1, kWidePaths));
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
      if (scat.rcs_amp == 0) scat.rcs_amp = uint32_t(pick(16384, 65535));
      scat.paths = paths;
      for (uint32_t p = 0; p < kMaxPaths; ++p) {
        s.path_extra[(t * kMaxScatterers + uint32_t(k)) * kMaxPaths + p] = p < paths ? extra[p] : 0u;
      }
    }
  }
}

Draw draw_scene(std::mt19937_64& rng, uint32_t id, bool full, bool whole_cpi, const Variant& variant) {
  auto uniform = [&](double low, double high) { return std::uniform_real_distribution<double>(low, high)(rng); };
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };

  const double samples_per_metre = 2.0 * samples_per_clock(kBuild) * kClockHz / kLightSpeed;
  const double window_metres = tap_delay_max(kBuild) / samples_per_metre;
  const double velocity_lsb = std::ldexp(1.0, 40) / kClockHz;
  double half = 0.45 * window_metres;

  for (int attempt = 0; attempt < kAttempts; ++attempt) {
    Draw d;
    Scene& s = d.scene;
    s.scene_id = id;

    // Radar
    d.carrier = uniform(1e9, 10e9);
    s.k_delay = uint64_t(std::llround(samples_per_metre * std::ldexp(1.0, 36)));
    s.k_phase = uint64_t(std::llround(2.0 * d.carrier / kLightSpeed * std::ldexp(1.0, 32)));
    if (variant.format) {
      s.k_phase = std::uniform_int_distribution<uint64_t>(1, kPhaseWordMax)(rng);
      d.carrier = std::ldexp(double(s.k_phase), -32) * kLightSpeed / 2.0;
    }
    auto velocity = [&](double speed) {
      if (variant.format) return int32_t(std::uniform_int_distribution<int32_t>(kVelocityWordMin, kVelocityWordMax)(rng));
      return int32_t(std::llround(uniform(-speed, speed) * velocity_lsb));
    };
    if (whole_cpi) {
      s.pri = uint32_t(pick(kPriMin, kPriMin + 360));
      s.cpi_len = kCpiPulses;
      d.pulses = kCpiPulses + 1;
    } else {
      s.pri = uint32_t(std::llround(kPriMin * std::pow(double(kPriMax) / kPriMin, uniform(0.0, 1.0))));
      s.cpi_len = uint32_t(pick(0, 3) == 0 ? pick(1, 2) : pick(128, kCpiMax));
      d.pulses = s.pri < 8000 ? pick(2, 4) : 2;
    }
    s.early = uint32_t(pick(0, 64));
    s.late = uint32_t(pick(0, 8));
    s.gate_delay = uint32_t(pick(0, 64));
    int widest = int(s.pri - s.early - s.gate_delay - s.arm_window) - kWindowClocks - kGuardClocks;
    if (variant.wide) widest = std::min(widest, kWideGateMax);
    s.gate_width = uint32_t(std::llround(kGateLow * std::pow(double(widest) / kGateLow, uniform(0.0, 1.0))));
    s.path_ratio = pick(0, 1) ? 39322u : uint32_t(pick(0, 65535));
    s.swerling_seed = uint32_t(rng());
    s.agc_init_shift = 17;
    s.agc_init_fine = 0x8000;
    for (int c = 0; c < kMaxChannels; ++c) s.chan_phase[size_t(c)] = pick(-32767, 32767);

    // Smooth antenna pattern over the whole turn
    std::array<double, 4> weight{}, offset{};
    for (int h = 0; h < 4; ++h) {
      weight[size_t(h)] = uniform(0.0, 1.0) / (h + 1);
      offset[size_t(h)] = uniform(0.0, 2.0 * M_PI);
    }
    std::array<double, kAntennaEntries> pattern{};
    for (int a = 0; a < kAntennaEntries; ++a) {
      double angle = 2.0 * M_PI * a / kAntennaEntries;
      for (int h = 0; h < 4; ++h) {
        pattern[size_t(a)] += weight[size_t(h)] * std::cos((h + 1) * angle + offset[size_t(h)]);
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
    s.targets = uint32_t(full ? kMaxTargets : pick(1, variant.wide ? kWideTargets : kMaxTargets));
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
      target.rcs_amp = uint32_t(pick(16384, 65535));

      // The range offset rides on every path of the target, on a 1 m base
      // because the extra length is unsigned
      double range_offset = uniform(-kRangeOffset, kRangeOffset);
      for (uint32_t k = 0; k < target.scatterers; ++k) {
        ScatRec& scat = s.scat[t * kMaxScatterers + k];
        scat.offset_x = int32_t(std::llround(uniform(-kScatterOffset, kScatterOffset) * kMetre));
        scat.offset_y = int32_t(std::llround(uniform(-kScatterOffset, kScatterOffset) * kMetre));
        scat.rcs_amp = uint32_t(pick(16384, 65535));
        scat.paths = uint32_t(full ? kMaxPaths : pick(1, kMaxPaths));
        for (uint32_t p = 0; p < scat.paths; ++p) {
          double extra = kRangeOffset + range_offset + (p ? uniform(0.0, kExtraMax) : 0.0);
          s.path_extra[(t * kMaxScatterers + k) * kMaxPaths + p] = uint32_t(std::llround(extra * kMetre));
        }
      }
    }

    if (variant.doppler) {
      s.doppler_enable = true;
      s.rate_bin_shift = uint32_t(variant.bin_shift);
      extend(s, rng, full, variant);
    }

    // The format lines leave room for a fraction extrapolated by h samples
    // between steps, as the CW format lines do
    double headroom = 1.0;
    if (variant.format) {
      double fastest = 0.0;
      for (uint32_t t = 0; t < s.targets; ++t) {
        fastest = std::max(fastest, std::hypot(double(s.target[t].vx), double(s.target[t].vy)));
      }
      double speed = (std::hypot(double(s.platform_vx), double(s.platform_vy)) + fastest) / velocity_lsb;
      double span = std::min(double(samples_per_clock(kBuild)) * s.gate_width, double(kStepSamples));
      headroom = 1.0 + 2.0 * (2.0 * speed / kLightSpeed) * span;
    }

    bool too_wide = false;
    if (place(s, d.pulses, &too_wide, headroom)) return d;
    if (too_wide) half *= 0.9;
  }
  return Draw();
}

// =============================================================================
// Intra-pulse Doppler measures
// =============================================================================

struct DopplerTotals {
  int64_t phase_count = 0;
  double phase_square = 0.0;
  double phase_worst = 0.0;
  int64_t angle_count = 0;
  double angle_square = 0.0;
  double angle_worst = 0.0;
  int64_t slots = 0;
  int64_t shared_delay_slots = 0;
  int64_t mixed_rate_slots = 0;
  double largest_rate = 0.0;

  // Rate bin remainder at the wide shift, against the same pulse at shift 0
  int64_t bin_count = 0;
  double bin_square = 0.0;
  double bin_worst = 0.0;
  double bound_square = 0.0;
  int64_t bound_checked = 0;
  int64_t bound_misses = 0;
  int pulses_compared = 0;
  int pulses_skipped = 0;
};

// Measures of the phase within the pulse, summed over scenes
void add_phase(DopplerTotals* into, const DopplerTotals& from) {
  into->phase_count += from.phase_count;
  into->phase_square += from.phase_square;
  into->phase_worst = std::max(into->phase_worst, from.phase_worst);
  into->angle_count += from.angle_count;
  into->angle_square += from.angle_square;
  into->angle_worst = std::max(into->angle_worst, from.angle_worst);
  into->slots += from.slots;
  into->shared_delay_slots += from.shared_delay_slots;
  into->mixed_rate_slots += from.mixed_rate_slots;
  into->largest_rate = std::max(into->largest_rate, from.largest_rate);
}

double rms(double square, int64_t count) { return count ? std::sqrt(square / double(count)) : 0.0; }

// Figures of one scene: its gate, the largest drift |alpha| * S * N of a kept
// contribution, its NRMSE and its phase within the pulse
struct SceneFigures {
  uint32_t gate = 0;
  double drift = 0.0;
  double nrmse = 0.0;
  double excursion = 0.0;
  DopplerTotals doppler;
};

int band_of(uint32_t gate) {
  int band = 0;
  while (band + 1 < int(kBandTop.size()) && gate > kBandTop[size_t(band)]) ++band;
  return band;
}

// A kept contribution with its double value and the slot that holds it
struct Member {
  const BtContribution* word = nullptr;
  const Contribution* value = nullptr;
  const DoublePath* path = nullptr;
  int slot = -1;
  uint32_t offset = 0;
  double fraction = 0.0;
};

double turns_to_degrees(double turns) { return 360.0 * (turns - std::floor(turns + 0.5)); }

// Members of every slot, in the order of the kept words
std::vector<Member> members_of(const BtSet& set, const std::vector<Contribution>& values,
                               const std::vector<DoublePath>& paths, int shift, int coarse, int* orphans) {
  std::vector<Member> members;
  size_t index = 0;
  *orphans = 0;
  for (size_t j = 0; j < set.contributions.size(); ++j) {
    if (j >= set.kept.size() || !set.kept[j]) continue;
    if (index >= values.size() || index >= paths.size()) break;
    Member member;
    member.word = &set.contributions[j];
    member.value = &values[index];
    member.path = &paths[index];
    ++index;
    int32_t beta_ref = 0;
    rate_bin(member.word->word.beta, shift, &beta_ref, &member.offset);
    member.slot = slot_of_word(set.set, member.word->word, shift);
    if (member.slot < 0) {
      ++*orphans;
      continue;
    }
    member.fraction = member.value->delay - double(samples_per_clock(kBuild)) * coarse -
                      double(set.set.slot[size_t(member.slot)].delay);
    members.push_back(member);
  }
  return members;
}

// Walks the segments of tap t that hold transmit samples 0 to end - 1, and
// gives each segment's local time and its first and last transmit sample
template <typename Visit>
void for_segments(int tap, int delay, int64_t end, Visit visit) {
  const int64_t spc = samples_per_clock(kBuild);
  const int64_t last = std::min<int64_t>(int64_t(delay) + end, spc * kWindowClocks);
  for (int64_t start = segment_start(delay / spc, tap % kSegmentClocks); spc * start < last; start += kSegmentClocks) {
    int64_t from = std::max<int64_t>(spc * start, delay);
    int64_t to = std::min<int64_t>(spc * (start + kSegmentClocks), last);
    if (from >= to) continue;
    visit(segment_time(start, delay, kBuild), from - delay, to - delay);
  }
}

// Largest distance of a kept member's fraction past 0 or 1, against the
// tap's delay between its steps, over the transmit samples of the gate. The
// fraction is linear between steps, so the ends of each interval hold it.
double fraction_excursion(const BtSet& set, const std::vector<Member>& members, const Scene& scene) {
  const int64_t spc = samples_per_clock(kBuild);
  const int64_t played = spc * int64_t(scene.gate_width);
  const StepPlan steps = step_plan(set.set, kBuild, step_timing(scene));
  double largest = 0.0;
  for (const Member& member : members) {
    const Slot& slot = set.set.slot[size_t(member.slot)];
    const std::vector<TapStep>& taps = steps.taps[size_t(member.slot)];
    const double ideal = double(slot.delay) + member.fraction;
    const double alpha = member.value->alpha;
    int delay = slot.delay;
    int64_t start = 0;
    for (size_t n = 0; n <= taps.size(); ++n) {
      const int64_t end = n < taps.size() ? spc * taps[n].group : INT64_MAX;
      const int64_t from = std::max<int64_t>(start, delay);
      const int64_t to = std::min<int64_t>(end, int64_t(delay) + played) - 1;
      for (int64_t u : {from, to}) {
        if (from > to) break;
        double fraction = ideal + alpha * double(u - delay) - double(delay);
        largest = std::max({largest, -fraction, fraction - 1.0});
      }
      if (n == taps.size() || taps[n].off) break;
      delay = taps[n].delay;
      start = end;
    }
  }
  return largest;
}

// Carrier phase that the tap applies to each kept contribution at every
// transmit sample of the gate, and the angle of the played coefficients
// against the double coefficients of the slot's members
void doppler_pulse(const BtSet& set, const std::vector<Member>& members, uint32_t gate_width,
                   DopplerTotals* totals) {
  const int64_t gate_samples = int64_t(samples_per_clock(kBuild)) * gate_width;
  // Phase of each contribution
  for (const Member& member : members) {
    const Slot& slot = set.set.slot[size_t(member.slot)];
    const double word = std::ldexp(double(member.word->phase), -24);
    const double offset = std::ldexp(double(member.offset), -34);
    const double phase = member.path->path.phase;
    const double beta = member.value->beta;
    const double alpha = member.value->alpha;
    const double programmed = double(slot.delay) + member.fraction;
    totals->largest_rate = std::max(totals->largest_rate, std::fabs(member.path->range_rate));
    for_segments(member.slot, slot.delay, gate_samples, [&](uint32_t m2, int64_t from, int64_t to) {
      double middle = 0.5 * double(m2);
      RotatorPhase turn = rotator_phase(slot.beta_ref, m2);
      double applied = word + (std::atan2(double(turn.sin), double(turn.cos)) +
                               std::atan(2.0 * M_PI * offset * middle)) / (2.0 * M_PI);
      for (int64_t m = from; m < to; ++m) {
        double instant = (double(m + slot.delay) - programmed) / (1.0 + alpha);
        double degrees = turns_to_degrees(applied - phase - beta * instant);
        totals->phase_square += degrees * degrees;
        totals->phase_worst = std::max(totals->phase_worst, std::fabs(degrees));
        ++totals->phase_count;
      }
    });
  }

  // Played coefficients of each slot
  for (int k = 0; k < kTaps; ++k) {
    const Slot& slot = set.set.slot[size_t(k)];
    if (!slot.valid) continue;
    std::vector<const Member*> own;
    for (const Member& member : members) {
      if (member.slot == k) own.push_back(&member);
    }
    ++totals->slots;
    bool mixed = false;
    for (const Member* member : own) mixed |= member->word->word.beta != own.front()->word->word.beta;
    totals->mixed_rate_slots += mixed;
    for (int j = 0; j < kTaps; ++j) {
      const Slot& other = set.set.slot[size_t(j)];
      if (j != k && other.valid && other.delay == slot.delay) {
        ++totals->shared_delay_slots;
        break;
      }
    }
    if (own.empty()) continue;

    std::vector<std::complex<double>> phasor(own.size());
    std::vector<std::complex<double>> step(own.size());
    std::vector<double> fraction(own.size());
    for (size_t i = 0; i < own.size(); ++i) {
      step[i] = std::polar(1.0, -2.0 * M_PI * own[i]->value->beta);
      fraction[i] = own[i]->fraction;
    }
    for_segments(k, slot.delay, gate_samples, [&](uint32_t m2, int64_t from, int64_t to) {
      RotatedSlot played = rotate_slot(slot, m2, gate_width, kBuild);
      for (size_t i = 0; i < own.size(); ++i) phasor[i] = std::polar(1.0, -2.0 * M_PI * own[i]->value->beta * double(from));
      for (int64_t m = from; m < to; ++m) {
        for (int ch = 0; ch < channels(kBuild); ++ch) {
          std::complex<double> w0 = 0.0;
          std::complex<double> w1 = 0.0;
          for (size_t i = 0; i < own.size(); ++i) {
            std::complex<double> a = own[i]->value->amp[size_t(ch)] * kFullScale * phasor[i];
            double f = fraction[i] + own[i]->value->alpha * double(m);
            w0 += (1.0 - f) * a;
            w1 += f * a;
          }
          const Coef* seen[2] = {&played.w0[size_t(ch)], &played.w1[size_t(ch)]};
          const std::complex<double> expected[2] = {w0, w1};
          for (int c = 0; c < 2; ++c) {
            if (std::abs(expected[c]) < kAngleFloor) continue;
            std::complex<double> value(seen[c]->re, seen[c]->im);
            double degrees = std::arg(value * std::conj(expected[c])) * 180.0 / M_PI;
            totals->angle_square += degrees * degrees;
            totals->angle_worst = std::max(totals->angle_worst, std::fabs(degrees));
            ++totals->angle_count;
          }
        }
        for (size_t i = 0; i < own.size(); ++i) phasor[i] *= step[i];
      }
    });
  }
}

// Rate bin remainder: every slot of the wide set against the slots of the
// shift-0 set that hold the same contributions, both rotated at the local
// times of the wide slot's tap over the whole window. Pulses whose two sets
// keep different contributions are skipped and counted.
void bin_remainder(const BtSet& wide, const BtSet& zero, int shift, uint32_t gate_width, DopplerTotals* totals) {
  if (wide.kept != zero.kept || wide.contributions.size() != zero.contributions.size()) {
    ++totals->pulses_skipped;
    return;
  }
  ++totals->pulses_compared;
  const int chans = channels(kBuild);
  for (int k = 0; k < kTaps; ++k) {
    const Slot& slot = wide.set.slot[size_t(k)];
    if (!slot.valid) continue;
    std::vector<int> parts;
    for (int j = 0; j < kTaps; ++j) {
      const Slot& part = zero.set.slot[size_t(j)];
      int32_t beta_ref = 0;
      uint32_t offset = 0;
      rate_bin(part.beta_ref, shift, &beta_ref, &offset);
      if (part.valid && part.delay == slot.delay && beta_ref == slot.beta_ref) parts.push_back(j);
    }

    // Member magnitudes per channel, and their rates for the bound
    std::array<double, kMaxChannels> magnitude{};
    struct Rates {
      double magnitude;
      double offset;
      double alpha;
    };
    std::vector<Rates> rates;
    for (size_t j = 0; j < wide.contributions.size(); ++j) {
      const ContribWord& w = wide.contributions[j].word;
      if (!wide.kept[j] || w.out_of_window || w.delay_int != uint32_t(slot.delay)) continue;
      int32_t beta_ref = 0;
      uint32_t offset = 0;
      rate_bin(w.beta, shift, &beta_ref, &offset);
      if (beta_ref != slot.beta_ref) continue;
      double largest = 0.0;
      for (int ch = 0; ch < chans; ++ch) {
        double a = std::hypot(double(w.re[size_t(ch)]), double(w.im[size_t(ch)]));
        magnitude[size_t(ch)] += a;
        largest = std::max(largest, a);
      }
      rates.push_back({largest, std::ldexp(double(offset), -34), std::fabs(std::ldexp(double(w.alpha), -40))});
    }

    const double allowance = 4.0 * double(parts.size() + 1);
    for (int64_t start = segment_start(0, k % kSegmentClocks); start < kWindowClocks; start += kSegmentClocks) {
      uint32_t m2 = segment_time(start, slot.delay, kBuild);
      double m = 0.5 * double(m2);
      double from_middle = std::fabs(m - 0.5 * double(samples_per_clock(kBuild)) * gate_width);
      RotatedSlot played = rotate_slot(slot, m2, gate_width, kBuild);
      std::array<std::complex<double>, kMaxChannels> sum0{}, sum1{};
      for (int j : parts) {
        RotatedSlot exact = rotate_slot(zero.set.slot[size_t(j)], m2, gate_width, kBuild);
        for (int ch = 0; ch < chans; ++ch) {
          sum0[size_t(ch)] += std::complex<double>(exact.w0[size_t(ch)].re, exact.w0[size_t(ch)].im);
          sum1[size_t(ch)] += std::complex<double>(exact.w1[size_t(ch)].re, exact.w1[size_t(ch)].im);
        }
      }
      double bound_fraction = 0.0;
      double bound_total = 0.0;
      for (const Rates& r : rates) {
        double x = 2.0 * M_PI * r.offset * m;
        double b = 0.5 * x * x + 2.0 * M_PI * r.alpha * r.offset * m * from_middle;
        bound_total += r.magnitude * b;
      }
      for (int ch = 0; ch < chans; ++ch) {
        double error = std::abs(std::complex<double>(played.w0[size_t(ch)].re, played.w0[size_t(ch)].im) -
                                sum0[size_t(ch)]) +
                       std::abs(std::complex<double>(played.w1[size_t(ch)].re, played.w1[size_t(ch)].im) -
                                sum1[size_t(ch)]);
        ++totals->bound_checked;
        if (error > bound_total + allowance) ++totals->bound_misses;
        if (magnitude[size_t(ch)] < kWideFloor) continue;
        double relative = error / magnitude[size_t(ch)];
        bound_fraction = bound_total / magnitude[size_t(ch)];
        totals->bin_square += relative * relative;
        totals->bound_square += bound_fraction * bound_fraction;
        totals->bin_worst = std::max(totals->bin_worst, relative);
        ++totals->bin_count;
      }
    }
  }
}

// =============================================================================
// Run and measures
// =============================================================================

struct Totals {
  int scenes = 0;
  int pulses = 0;
  int64_t contributions = 0;
  int64_t kept = 0;
  int full = 0;
  double nrmse_sum = 0.0;
  double nrmse_worst = 0.0;
  int64_t carrier_count = 0;
  double carrier_square = 0.0;
  double carrier_worst = 0.0;
  int64_t angle_count = 0;
  double angle_square = 0.0;
  double angle_worst = 0.0;
};

void full_scenes(Env& env, bool whole_cpi, const Variant& variant = Variant()) {
  const int scenes = variant.scenes ? variant.scenes : variant.wide ? kWideScenes : kScenesPerLine;
  std::mt19937_64 rng(uint64_t(env.seed) * 0x9E3779B97F4A7C15ull + 17);
  env.converter.config.amplitude = kInputAmplitude;
  env.memory.config.ar_ready_rate = 1.0;
  env.memory.config.r_valid_rate = 0.95;
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);

  // Scenes, each a segment of its own that ends idle
  std::vector<Draw> draws;
  draws.reserve(size_t(scenes));
  std::vector<std::pair<int64_t, int64_t>> segments;
  std::vector<int64_t> firsts;
  Totals totals;
  for (int k = 0; k < scenes; ++k) {
    bool cpi = whole_cpi && k == 0;
    bool full = !cpi && !variant.wide && k % kFullEvery == 1;
    draws.push_back(draw_scene(rng, 0x5000 + uint32_t(k), full, cpi, variant));
    const Draw& d = draws.back();
    const Scene& s = d.scene;
    if (d.pulses == 0) {
      env.error("scene " + std::to_string(k) + " found no draw that fits the window");
      return;
    }
    totals.full += s.contribution_count() == kMaxTargets * kMaxScatterers * kMaxPaths;
    env.expect_eq("scene " + std::to_string(k), REASON_OK, env.load_scene(s, k % 2 ? kDescB : kDescA));
    env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
    int64_t start = int64_t(env.input.size());
    int64_t first = start + update_budget(s) + kArmMargin;
    for (int p = 0; p < d.pulses; ++p) env.trigger.at_cycle(first + int64_t(p) * s.pri, 800.0, 6);
    env.run(first + int64_t(d.pulses - 1) * s.pri + kDisableAfter - int64_t(env.input.size()));
    env.write(PRT_REG_CTRL, kManual);
    int64_t end = int64_t(env.input.size());
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, kIdleLimit)) {
      env.error("block not idle after the disable");
    }
    segments.push_back({start, end});
    firsts.push_back(first);
  }
  env.run(200);

  // Plan, with pulse and CPI numbers carried across the scenes
  std::vector<PlanPulse> plan;
  std::vector<int> scene_of;
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  for (int k = 0; k < scenes; ++k) {
    const Scene& s = draws[size_t(k)].scene;
    std::vector<uint8_t> levels(size_t(segments[size_t(k)].second), 0);
    for (int64_t n = segments[size_t(k)].first; n < segments[size_t(k)].second; ++n) {
      levels[size_t(n)] = env.trigger_levels[size_t(n)];
    }
    TriggerConfig c;
    c.pri = int(s.pri);
    c.early = int(s.early);
    c.late = int(s.late);
    c.cpi_len = int(s.cpi_len);
    c.glitch_len = 4;
    c.missing_limit = 3;
    c.arm_clock = firsts[size_t(k)];
    c.first_pulse = next_pulse;
    c.first_cpi = next_cpi;
    TriggerResult r = decide_triggers(levels, c);
    if (r.pulses.size() != size_t(draws[size_t(k)].pulses)) {
      env.error("scene " + std::to_string(k) + " plan has the wrong pulse count");
    }
    for (const PulseEvent& e : r.pulses) {
      PlanPulse p;
      p.event = e;
      p.scene = &s;
      p.scene_index = int64_t(e.pulse - next_pulse);
      plan.push_back(p);
      scene_of.push_back(k);
    }
    if (!r.pulses.empty()) {
      next_pulse = r.pulses.back().pulse + 1;
      next_cpi = r.pulses.back().cpi + 1;
    }
  }
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  PathSetting setting;
  setting.kept_from_bit_true = true;
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity, setting);
  if (bit.saturated_clocks != 0) env.error("bit-true model saturates the output");

  // Scene path per pulse: saturation, alignment and phase of kept paths. The
  // wide bin also runs each scene at shift 0 in the model alone.
  SceneBitTrue model(kBuild);
  SceneBitTrue zero_model(kBuild);
  std::vector<Scene> zero_scenes;
  for (const Draw& d : draws) {
    zero_scenes.push_back(d.scene);
    zero_scenes.back().rate_bin_shift = 0;
  }
  DopplerTotals doppler;
  std::vector<SceneFigures> figures(static_cast<size_t>(scenes));
  for (int k = 0; k < scenes; ++k) figures[size_t(k)].gate = draws[size_t(k)].scene.gate_width;
  for (size_t i = 0; i < plan.size(); ++i) {
    const PlanPulse& p = plan[i];
    const Scene& s = *p.scene;
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    BtSet set = model.compute(s, command);
    std::string where = "scene " + std::to_string(scene_of[i]) + " pulse " + std::to_string(p.event.pulse);
    if (set.counts.coef_saturations) env.error(where + ": coefficients saturate");
    for (const BtContribution& b : set.contributions) {
      if (b.amplitude >= kRotateLimit) {
        env.error(where + ": a contribution saturates");
        break;
      }
    }
    std::vector<Contribution> kept;
    std::vector<DoublePath> paths;
    if (kept_contributions(s, kBuild, p.scene_index, set, swerling_roots(s, model), &kept, &paths)) {
      env.error(where + ": double and bit-true contributions do not line up");
    }
    std::vector<BtContribution> kept_words;
    for (size_t j = 0; j < set.contributions.size(); ++j) {
      if (set.kept[j]) kept_words.push_back(set.contributions[j]);
    }
    SceneFigures& scene_figures = figures[size_t(scene_of[i])];
    for (const Contribution& c : kept) {
      scene_figures.drift = std::max(scene_figures.drift, std::fabs(c.alpha) * samples_per_clock(kBuild) * s.gate_width);
    }
    totals.contributions += int64_t(set.contributions.size());
    totals.kept += int64_t(kept_words.size());
    ++totals.pulses;

    // Carrier phase word of every kept path
    for (size_t j = 0; j < kept_words.size() && j < paths.size(); ++j) {
      double degrees = 360.0 * turns_between(std::ldexp(double(kept_words[j].phase), -24), paths[j].path.phase);
      totals.carrier_square += degrees * degrees;
      totals.carrier_worst = std::max(totals.carrier_worst, std::fabs(degrees));
      ++totals.carrier_count;
    }

    // Angle of the rotated contribution, over those of at least 1,024 LSB
    PhaseError e = phase_error(kept_words, paths, kBuild);
    totals.angle_square += e.rms_degrees * e.rms_degrees * e.count;
    totals.angle_worst = std::max(totals.angle_worst, e.max_degrees);
    totals.angle_count += e.count;

    // Within the pulse
    if (variant.doppler) {
      int orphans = 0;
      std::vector<Member> members = members_of(set, kept, paths, int(s.rate_bin_shift), int(s.coarse_delay), &orphans);
      if (orphans) env.error(where + ": a kept contribution finds no slot of its key");
      if (rotator_saturations(set.set, s.gate_width, kBuild)) env.error(where + ": rotated coefficients saturate");
      doppler_pulse(set, members, s.gate_width, &scene_figures.doppler);
      scene_figures.excursion = std::max(scene_figures.excursion, fraction_excursion(set, members, s));
      if (variant.wide) {
        BtSet zero_set = zero_model.compute(zero_scenes[size_t(scene_of[i])], command);
        bin_remainder(set, zero_set, int(s.rate_bin_shift), s.gate_width, &doppler);
      }
    }
  }

  // Output against both models, scene by scene
  const std::string label = variant.doppler ? "full-range Doppler" : "full-range";
  for (int k = 0; k < scenes; ++k) {
    std::string what = label + " scene " + std::to_string(k);
    int64_t from = segments[size_t(k)].first;
    int64_t to = k + 1 < scenes ? segments[size_t(k) + 1].first : int64_t(env.output.size());
    env.compare(bit, from, to, what + ", bit-true");

    std::vector<std::complex<double>> reference;
    std::vector<std::complex<double>> seen;
    to = std::min<int64_t>({to, int64_t(env.output.size()), int64_t(dbl.out_double.size())});
    for (int64_t m = from; m < to; ++m) {
      for (int l = 0; l < kLanes; ++l) {
        reference.push_back(dbl.out_double[size_t(m)][l]);
        const Cplx16& y = env.output[size_t(m)].dac.lane[l];
        seen.push_back({double(y.re), double(y.im)});
      }
    }
    double peak = 0.0;
    for (const auto& v : reference) peak = std::max({peak, std::fabs(v.real()), std::fabs(v.imag())});
    if (peak == 0.0) {
      env.error(what + " has no echo to measure");
      continue;
    }
    if (peak > 32767.0) env.error(what + ": double-precision output exceeds 16 bits");
    double value = nrmse(reference, seen);
    if (!(value <= kNrmseTarget)) {
      std::printf("ERROR %s: NRMSE %.4f%%, above 0.25%%\n", what.c_str(), 100.0 * value);
      env.error(what + ": NRMSE above 0.25 %");
    }
    figures[size_t(k)].nrmse = value;
    totals.nrmse_sum += value;
    totals.nrmse_worst = std::max(totals.nrmse_worst, value);
    ++totals.scenes;
  }

  // Figures by band of gate width, and the drift at which the misses start
  for (const SceneFigures& f : figures) add_phase(&doppler, f.doppler);
  std::array<int, kBandTop.size()> band_scenes{};
  std::array<double, kBandTop.size()> band_nrmse{}, band_mean{}, band_drift{}, band_excursion{};
  std::array<DopplerTotals, kBandTop.size()> band_phase{};
  double first_miss = std::numeric_limits<double>::infinity();
  double last_pass = 0.0;
  for (int k = 0; k < scenes; ++k) {
    const SceneFigures& f = figures[size_t(k)];
    const size_t band = size_t(band_of(f.gate));
    double phase = rms(f.doppler.phase_square, f.doppler.phase_count);
    bool miss = f.nrmse > kNrmseTarget || phase > kPhaseTarget;
    std::printf("%s scene %d: gate %u clocks, drift %.4f samples, NRMSE %.4f%%", label.c_str(), k, f.gate, f.drift,
                100.0 * f.nrmse);
    if (variant.doppler) {
      std::printf(", phase within the pulse %.4f deg RMS, fraction excursion %.4f samples", phase, f.excursion);
    }
    std::printf("%s\n", miss ? ", misses a target" : "");
    ++band_scenes[band];
    band_nrmse[band] = std::max(band_nrmse[band], f.nrmse);
    band_mean[band] += f.nrmse;
    band_excursion[band] = std::max(band_excursion[band], f.excursion);
    band_drift[band] = std::max(band_drift[band], f.drift);
    add_phase(&band_phase[band], f.doppler);
    if (miss) first_miss = std::min(first_miss, f.drift);
    if (!miss) last_pass = std::max(last_pass, f.drift);
  }
  for (size_t band = 0; band < kBandTop.size(); ++band) {
    uint32_t low = band ? kBandTop[band - 1] + 1 : 0;
    double phase = rms(band_phase[band].phase_square, band_phase[band].phase_count);
    double mean = band_scenes[band] ? band_mean[band] / band_scenes[band] : 0.0;
    std::printf("%s band %u to %u clocks: %d scenes, worst NRMSE %.4f%%, mean %.4f%% (target at most 0.25%%)",
                label.c_str(), low, kBandTop[band], band_scenes[band], 100.0 * band_nrmse[band], 100.0 * mean);
    if (variant.doppler) {
      std::printf(", phase within the pulse %.4f deg RMS (target at most 0.05 deg RMS), largest drift %.4f samples, "
                  "largest fraction excursion %.4f samples",
                  phase, band_drift[band], band_excursion[band]);
    }
    std::printf("\n");
    if (variant.doppler && phase > kPhaseTarget) {
      env.error("phase within the pulse above 0.05 deg RMS in the band up to " + std::to_string(kBandTop[band]) +
                " clocks");
    }
  }
  if (std::isfinite(first_miss)) {
    std::printf("%s misses start at a drift of %.4f samples, and the largest drift of a scene within both targets "
                "is %.4f samples\n",
                label.c_str(), first_miss, last_pass);
  }

  // Status records
  int records = 0;
  for (const Record& r : env.records) {
    if (record_bits(r, 48, 32) || record_bits(r, 80, 16)) env.error("a status record shows saturation");
    ++records;
  }
  if (records == 0) env.error("no status record to check");

  double carrier_rms = totals.carrier_count ? std::sqrt(totals.carrier_square / double(totals.carrier_count)) : 0.0;
  double angle_rms = totals.angle_count ? std::sqrt(totals.angle_square / double(totals.angle_count)) : 0.0;
  const char* name = label.c_str();
  std::printf("%s scenes: %d scenes (%d at 2,048 contributions), %d pulses, %lld of %lld contributions kept, "
              "%d records\n",
              name, totals.scenes, totals.full, totals.pulses, (long long)totals.kept,
              (long long)totals.contributions, records);
  std::printf("%s NRMSE: mean %.5f%%, worst %.5f%% over %d scenes (target at most 0.25%%)\n", name,
              totals.scenes ? 100.0 * totals.nrmse_sum / totals.scenes : 0.0, 100.0 * totals.nrmse_worst,
              totals.scenes);
  std::printf("%s carrier phase: %lld kept contributions, %.5f deg RMS, %.5f deg worst\n", name,
              (long long)totals.carrier_count, carrier_rms, totals.carrier_worst);
  std::printf("%s contribution angle: %lld of at least 1,024 LSB, %.5f deg RMS, %.5f deg worst (target at "
              "most 0.05 deg RMS)\n",
              name, (long long)totals.angle_count, angle_rms, totals.angle_worst);
  if (totals.carrier_count == 0 || totals.angle_count == 0) env.error("no contribution to measure the phase on");
  if (carrier_rms > kPhaseTarget) env.error("carrier phase error above 0.05 deg RMS");
  if (angle_rms > kPhaseTarget) env.error("contribution angle error above 0.05 deg RMS");
  if (!variant.doppler) return;

  // Within the pulse
  const DopplerTotals& d = doppler;
  double phase_rms = d.phase_count ? std::sqrt(d.phase_square / double(d.phase_count)) : 0.0;
  double played_rms = d.angle_count ? std::sqrt(d.angle_square / double(d.angle_count)) : 0.0;
  std::printf("%s rate bin shift %d: %lld slots, %lld sharing a delay with another slot, %lld holding two or more "
              "rates, largest range rate %.1f m/s\n",
              name, variant.bin_shift, (long long)d.slots, (long long)d.shared_delay_slots,
              (long long)d.mixed_rate_slots, d.largest_rate);
  std::printf("%s phase within the pulse: %lld contribution samples, %.5f deg RMS, %.5f deg worst (target at most "
              "0.05 deg RMS)\n",
              name, (long long)d.phase_count, phase_rms, d.phase_worst);
  std::printf("%s played coefficient angle: %lld samples of at least 1,024 LSB, %.5f deg RMS, %.5f deg worst "
              "(target at most 0.05 deg RMS)\n",
              name, (long long)d.angle_count, played_rms, d.angle_worst);
  if (d.phase_count == 0 || d.angle_count == 0) env.error("no sample to measure the phase within the pulse on");
  if (phase_rms > kPhaseTarget) env.error("phase within the pulse above 0.05 deg RMS");
  if (played_rms > kPhaseTarget) env.error("played coefficient angle above 0.05 deg RMS");
  if (!variant.wide) {
    if (d.shared_delay_slots == 0) env.error("no two slots share a delay at different rates");
    return;
  }

  double bin_rms = d.bin_count ? std::sqrt(d.bin_square / double(d.bin_count)) : 0.0;
  double bound_rms = d.bin_count ? std::sqrt(d.bound_square / double(d.bin_count)) : 0.0;
  std::printf("%s rate bin remainder: %d pulses compared with shift 0, %d skipped, %lld segments of at least "
              "16,384 LSB, %.3g RMS and %.3g worst of the member amplitudes (bound %.3g RMS for these offsets, "
              "%.3g for a full bin), %lld of %lld segments above the bound with rounding\n",
              name, d.pulses_compared, d.pulses_skipped, (long long)d.bin_count, bin_rms, d.bin_worst, bound_rms,
              kBinBoundRms, (long long)d.bound_misses, (long long)d.bound_checked);
  if (d.mixed_rate_slots == 0) env.error("no slot holds two rates");
  if (d.bin_count == 0) env.error("no segment to measure the rate bin remainder on");
  if (d.bound_misses) env.error("rate bin remainder above its bound");
  if (bin_rms > kBinBoundRms) env.error("rate bin remainder above its RMS bound");
}

Variant doppler_variant(bool wide) {
  Variant v;
  v.doppler = true;
  v.wide = wide;
  v.bin_shift = wide ? (kBuild == Build::W ? 14 : 16) : 0;
  return v;
}

void test_full_scenes(Env& env) { full_scenes(env, false); }
void test_full_scenes_cpi(Env& env) { full_scenes(env, true); }

void test_full_doppler(Env& env) { full_scenes(env, false, doppler_variant(false)); }
void test_full_doppler_cpi(Env& env) { full_scenes(env, true, doppler_variant(false)); }
void test_full_doppler_wide(Env& env) { full_scenes(env, false, doppler_variant(true)); }

void test_full_doppler_format(Env& env) {
  Variant v = doppler_variant(false);
  v.format = true;
  full_scenes(env, false, v);
}

void test_full_scenes_short(Env& env) {
  Variant v;
  v.scenes = kShortScenes;
  full_scenes(env, false, v);
}

void test_full_doppler_wide_short(Env& env) {
  Variant v = doppler_variant(true);
  v.scenes = kShortWideScenes;
  full_scenes(env, false, v);
}

Register r_full("full_scenes", test_full_scenes);
Register r_full_cpi("full_scenes_cpi", test_full_scenes_cpi);
Register r_full_doppler("full_doppler", test_full_doppler);
Register r_full_doppler_cpi("full_doppler_cpi", test_full_doppler_cpi);
Register r_full_doppler_wide("full_doppler_wide", test_full_doppler_wide);
Register r_full_doppler_format("full_doppler_format", test_full_doppler_format);
Register r_full_short("full_scenes_short", test_full_scenes_short);
Register r_full_doppler_wide_short("full_doppler_wide_short", test_full_doppler_wide_short);

}  // namespace
}  // namespace tb
