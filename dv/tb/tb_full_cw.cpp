// =============================================================================
// tb_full_cw.cpp : continuous-wave scenes over the full parameter ranges
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <limits>
#include <random>
#include <string>

#include "prt_cw.h"
#include "prt_rotator.h"
#include "prt_scene.h"
#include "prt_scene_bt.h"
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
constexpr double kRangeOffset    = 1.0;
constexpr double kExtraMax       = 25.0;
constexpr double kScatterOffset  = 7.0;
constexpr double kNearest        = 100.0;
constexpr double kSpacingLow     = 1.0;
constexpr double kSpacingHigh    = 4.0;
constexpr double kFill           = 0.8;
constexpr double kFillLeast      = 0.2;
constexpr int    kInputAmplitude = 24000;
constexpr int    kScenesPerLine  = 25;
constexpr int    kFullEvery      = 6;
constexpr int    kExtendedEvery  = 3;
constexpr int    kMarginSamples  = 16;
constexpr int    kArmMargin      = 1200;
constexpr int    kIdleLimit      = 80000;
constexpr int    kAttempts       = 400;
constexpr uint32_t kRotateLimit  = 79593;
constexpr double kPhaseTarget    = 0.05;
constexpr double kNrmseTarget    = 0.0025;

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

// Updates per scene. Update 0 ends at the switch to update 1, which plays a
// whole PRI up to the gate close of the drain.
constexpr int kUpdates = 2;

// After a disable, STATUS.IDLE rises D + 2,118 clocks after the first
// closed input clock when the last played group is not zero
constexpr int kDrainClocks = 2118;

// Internal strobes come NOTICE_LEAD_CLOCKS + 1 clocks before their reference
constexpr int kInternalRefAfterStrobe = kNoticeLeadClocks + 1;

// Upper PRI of each band of the figures, in clocks
constexpr std::array<uint32_t, 3> kBandTop = {10000, 20000, uint32_t(kPriMax)};

struct Draw {
  Scene scene;
  double carrier = 0.0;
  // Offset of each trigger from the one before plus pri, and whether it is
  // left out so that the flywheel issues the update
  std::array<int, kUpdates> offset{};
  std::array<bool, kUpdates> missing{};
  bool valid = false;
};

PulseCommand command_of(const Scene& s, int k) {
  PulseCommand c;
  c.pulse = uint32_t(k);
  c.cpi_first = k % int(std::max<uint32_t>(s.cpi_len, 1)) == 0;
  c.scene_first = k == 0;
  return c;
}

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

double rms(double square, int64_t count) { return count ? std::sqrt(square / double(count)) : 0.0; }

// =============================================================================
// Coarse delay and amplitude scale
// =============================================================================

// As the full-range lines place a scene, over the updates of the run, with
// every magnitude widened by the fraction that an update can extrapolate.
// A coefficient of a fraction f + x with |x| up to h and its neighbour sum to
// at most (1 + 2h) times the amplitude.
bool place(Scene& s, bool* too_wide) {
  const int spc = samples_per_clock(kBuild);
  const double half_played = 0.5 * spc * double(s.pri + s.late);
  *too_wide = false;
  s.amp_scale = 1;
  s.coarse_delay = 0;

  // Delay span over the run
  SwerlingRoots unit;
  unit.fill(1.0);
  double nearest = std::numeric_limits<double>::infinity();
  double farthest = -nearest;
  for (int k : {0, kUpdates}) {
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

  // Largest widened kept sum and single magnitude at a scale of one
  SceneBitTrue model(kBuild);
  double kept_sum = 0.0;
  double single = 0.0;
  for (int k = 0; k <= kUpdates; ++k) {
    BtSet set = model.compute(s, command_of(s, k));
    std::vector<Contribution> kept;
    std::vector<DoublePath> paths;
    SwerlingRoots roots = swerling_roots(s, model);
    kept_contributions(s, kBuild, k, set, roots, &kept, &paths);
    double sum = 0.0;
    for (size_t j = 0; j < paths.size() && j < kept.size(); ++j) {
      sum += paths[j].magnitude * (1.0 + 2.0 * std::fabs(kept[j].alpha) * half_played);
    }
    kept_sum = std::max(kept_sum, sum);
    for (const DoublePath& d : scene_paths_double(s, kBuild, k, roots)) {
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

Draw draw_scene(std::mt19937_64& rng, uint32_t id, bool full, bool internal, bool format) {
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

  const double samples_per_metre = 2.0 * samples_per_clock(kBuild) * kClockHz / kLightSpeed;
  const double window_metres = tap_delay_max(kBuild) / samples_per_metre;
  double half = 0.45 * window_metres;

  for (int attempt = 0; attempt < kAttempts; ++attempt) {
    Draw d;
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
    s.cpi_len = uint32_t(pick(0, 3) == 0 ? pick(1, kUpdates - 1) : pick(kUpdates, kCpiMax));
    s.early = uint32_t(pick(0, kEarlyMax));
    s.late = uint32_t(pick(0, kLateMax));
    s.gate_width = uint32_t(log_pick(1, 65535));
    s.arm_window = uint32_t(log_pick(0, 65535));
    s.path_ratio = pick(0, 1) ? 39322u : uint32_t(pick(0, 65535));
    s.swerling_seed = uint32_t(rng());
    s.agc_init_shift = 17;
    s.agc_init_fine = 0x8000;
    for (int c = 0; c < kMaxChannels; ++c) s.chan_phase[size_t(c)] = pick(-32768, 32767);
    for (int k = 1; k < kUpdates; ++k) {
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
    if (!place(s, &too_wide)) {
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
  return Draw();
}

// =============================================================================
// Phase within an update
// =============================================================================

struct Member {
  const BtContribution* word = nullptr;
  const Contribution* value = nullptr;
  const DoublePath* path = nullptr;
  int slot = -1;
  double fraction = 0.0;
};

int slot_of(const CoefSet& set, uint32_t delay, int32_t beta_ref) {
  for (int k = 0; k < kTaps; ++k) {
    const Slot& slot = set.slot[size_t(k)];
    if (slot.valid && uint32_t(slot.delay) == delay && slot.beta_ref == beta_ref) return k;
  }
  return -1;
}

std::vector<Member> members_of(const BtSet& set, const std::vector<Contribution>& values,
                               const std::vector<DoublePath>& paths, int coarse, int* orphans) {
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
    uint32_t offset = 0;
    rate_bin(member.word->word.beta, 0, &beta_ref, &offset);
    member.slot = slot_of(set.set, member.word->word.delay_int, beta_ref);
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

struct PhaseSum {
  int64_t count = 0;
  double square = 0.0;
  double worst = 0.0;
  void add(double degrees) {
    ++count;
    square += degrees * degrees;
    worst = std::max(worst, std::fabs(degrees));
  }
  void add(const PhaseSum& other) {
    count += other.count;
    square += other.square;
    worst = std::max(worst, other.worst);
  }
  double value() const { return rms(square, count); }
};

// Carrier phase that the tap applies to each kept contribution at every
// output sample of the update, from its switch up to the next one
// (length clocks), against the double phase at the transmit instant that
// reaches that sample. The tap holds the segment before a straddled switch,
// as the bit-true model gives it.
void update_phase(const BtSet& set, const std::vector<Member>& members, int offset, int64_t length,
                  int64_t next_switch, PhaseSum* sum) {
  const int spc = samples_per_clock(kBuild);
  for (const Member& member : members) {
    const Slot& slot = set.set.slot[size_t(member.slot)];
    const int phase_of_tap = member.slot % kSegmentClocks;
    const double word = std::ldexp(double(member.word->phase), -24);
    const double phase = member.path->path.phase;
    const double beta = member.value->beta;
    const double alpha = member.value->alpha;
    const double programmed = double(slot.delay) + member.fraction;
    int64_t used = std::numeric_limits<int64_t>::min();
    double applied = 0.0;
    for (int64_t g = 0; g < length; ++g) {
      int64_t start = cw_segment_used(g, phase_of_tap, 0, next_switch);
      if (start != used) {
        used = start;
        RotatorPhase turn = rotator_phase(slot.beta_ref, cw_segment_time(start, slot.delay, offset, kBuild));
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

// =============================================================================
// Run and measures
// =============================================================================

struct SceneRun {
  int64_t start = 0;
  int64_t first = 0;
  int64_t stopped = 0;
  int64_t end = 0;
  size_t strobe_base = 0;
};

struct SceneFigures {
  uint32_t pri = 0;
  bool internal = false;
  uint32_t coarse = 0;
  int kept = 0;
  double drift = 0.0;
  double nrmse = 0.0;
  PhaseSum phase;
  bool exact = true;
  // Clocks from the gate close to the end of the status read that sees
  // STATUS.IDLE, beyond D + 2,118
  int64_t idle_late = 0;
};

int band_of(uint32_t pri) {
  int band = 0;
  while (band + 1 < int(kBandTop.size()) && pri > kBandTop[size_t(band)]) ++band;
  return band;
}

void describe(const Draw& d, int k) {
  const Scene& s = d.scene;
  std::printf("scene %d descriptor: pri %u, early %u, late %u, cpi_len %u, gate_delay %u, coarse_delay %u, "
              "gate_width %u, arm_window %u, carrier %.6e Hz, amp_scale %u, targets %u, contributions %d, "
              "update_internal %d, second trigger offset %d, missing %d\n",
              k, s.pri, s.early, s.late, s.cpi_len, s.gate_delay, s.coarse_delay, s.gate_width, s.arm_window,
              d.carrier, s.amp_scale, s.targets, s.contribution_count(), int(s.update_internal), d.offset[1],
              int(d.missing[1]));
}

bool wait_idle(Env& env) {
  return env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, kIdleLimit);
}

void run_full_cw(Env& env, bool format) {
  std::mt19937_64 rng(uint64_t(env.seed) * 0x9E3779B97F4A7C15ull + 29);
  std::mt19937 edges(env.seed);
  std::uniform_real_distribution<double> sub_clock(0.0, kClockPs * 0.999);
  env.converter.config.amplitude = kInputAmplitude;
  env.memory.config.ar_ready_rate = 1.0;
  env.memory.config.r_valid_rate = 0.95;
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);

  // Scenes, each a run of its own that drains to idle, the update sources
  // in turn
  std::vector<Draw> draws;
  std::vector<SceneRun> runs;
  draws.reserve(kScenesPerLine);
  for (int k = 0; k < kScenesPerLine; ++k) {
    bool full = k % kFullEvery == 1;
    bool internal = k % 2 == 1;
    draws.push_back(draw_scene(rng, 0x7000 + uint32_t(k), full, internal, format));
    const Draw& d = draws.back();
    const Scene& s = d.scene;
    if (!d.valid) {
      env.error("scene " + std::to_string(k) + " found no draw within the scene rules");
      return;
    }
    describe(d, k);
    std::fflush(stdout);

    SceneRun run;
    run.start = int64_t(env.input.size());
    env.expect_eq("scene " + std::to_string(k), REASON_OK, env.load_scene(s, k % 2 ? kDescB : kDescA));
    run.strobe_base = env.strobe_clocks.size();
    env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
    int64_t last_ref = 0;
    if (!internal) {
      run.first = int64_t(env.input.size()) + update_budget(s) + kArmMargin;
      int64_t ref = run.first;
      for (int u = 0; u < kUpdates; ++u) {
        if (u) ref += int64_t(s.pri) + (d.missing[size_t(u)] ? 0 : d.offset[size_t(u)]);
        if (!d.missing[size_t(u)]) env.trigger.at_cycle(ref, sub_clock(edges), 6);
      }
      last_ref = ref;
    } else {
      int64_t limit = int64_t(env.input.size()) + update_budget(s) + kArmMargin + int64_t(kUpdates + 1) * s.pri;
      while (env.strobe_clocks.size() < run.strobe_base + kUpdates && int64_t(env.input.size()) < limit) env.run(64);
      if (env.strobe_clocks.size() < run.strobe_base + kUpdates) {
        env.error("scene " + std::to_string(k) + ": internal source issued too few updates");
        return;
      }
      run.first = env.strobe_clocks[run.strobe_base] + kInternalRefAfterStrobe;
      last_ref = env.strobe_clocks[run.strobe_base + kUpdates - 1] + kInternalRefAfterStrobe;
    }

    // Disable a third of a PRI into the last update, which still plays up to
    // its predicted end
    int64_t stop = last_ref + int64_t(s.pri) / 3;
    if (stop > int64_t(env.input.size())) env.run(stop - int64_t(env.input.size()));
    env.write(PRT_REG_CTRL, kManual);
    run.stopped = int64_t(env.input.size());
    if (!wait_idle(env)) env.error("scene " + std::to_string(k) + ": block not idle after the drain");
    run.end = int64_t(env.input.size());
    runs.push_back(run);
  }
  env.run(200);

  // Updates of every run, with pulse and CPI numbers carried across
  std::vector<std::vector<CwUpdatePlan>> updates(static_cast<size_t>(kScenesPerLine));
  std::vector<PulsePlay> bit_plays;
  std::vector<PulsePlay> double_plays;
  std::vector<std::vector<PulsePlay>> scene_plays(static_cast<size_t>(kScenesPerLine));
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  for (int k = 0; k < kScenesPerLine; ++k) {
    const Scene& s = draws[size_t(k)].scene;
    const SceneRun& run = runs[size_t(k)];
    std::vector<PulseEvent> events;
    if (!s.update_internal) {
      std::vector<uint8_t> levels(size_t(run.stopped), 0);
      for (int64_t n = run.start; n < run.stopped; ++n) levels[size_t(n)] = env.trigger_levels[size_t(n)];
      TriggerConfig c;
      c.pri = int(s.pri);
      c.early = int(s.early);
      c.late = int(s.late);
      c.cpi_len = int(s.cpi_len);
      c.glitch_len = 4;
      c.missing_limit = 3;
      c.arm_clock = run.first;
      c.first_pulse = next_pulse;
      c.first_cpi = next_cpi;
      c.cw = true;
      events = decide_triggers(levels, c).pulses;
    } else {
      for (int64_t strobe : env.strobe_clocks) {
        if (strobe < run.start || strobe >= run.stopped) continue;
        PulseEvent e;
        e.ref = strobe + kInternalRefAfterStrobe;
        size_t u = events.size();
        e.pulse = next_pulse + uint32_t(u);
        e.cpi = next_cpi + uint32_t(u / s.cpi_len);
        e.cpi_first = u % s.cpi_len == 0;
        e.triggered = false;
        if (u > 0 && e.ref - events.back().ref != int64_t(s.pri)) {
          env.error("scene " + std::to_string(k) + ": internal update " + std::to_string(u) + " not pri after the one before");
        }
        events.push_back(e);
      }
    }
    if (events.size() != size_t(kUpdates)) {
      env.error("scene " + std::to_string(k) + " has " + std::to_string(events.size()) + " updates");
      return;
    }
    for (const PulseEvent& e : events) {
      CwUpdatePlan u;
      u.event = e;
      u.scene = &s;
      u.scene_first = updates[size_t(k)].empty();
      updates[size_t(k)].push_back(u);
    }
    next_pulse = events.back().pulse + 1;
    next_cpi = events.back().cpi + 1;

    scene_plays[size_t(k)] = cw_plays(updates[size_t(k)], kBuild, Mode::BitTrue, run.stopped);
    const auto& bits = scene_plays[size_t(k)];
    bit_plays.insert(bit_plays.end(), bits.begin(), bits.end());
    std::vector<PulsePlay> doubles = cw_plays(updates[size_t(k)], kBuild, Mode::Double, run.stopped);
    double_plays.insert(double_plays.end(), doubles.begin(), doubles.end());
  }
  SamplePathConfig config;
  config.build = kBuild;
  config.mode = Mode::BitTrue;
  config.initial_gain = kUnity;
  config.cw_mode = true;
  SamplePathResult bit = run_sample_path(env.input, bit_plays, config);
  config.mode = Mode::Double;
  SamplePathResult dbl = run_sample_path(env.input, double_plays, config);
  if (bit.saturated_clocks != 0) env.error("bit-true model saturates the output");
  for (const auto& item : bit.rotator_saturations) {
    if (item.second) {
      env.error("rotated coefficients saturate in update " + std::to_string(item.first));
      break;
    }
  }

  // Scene path per update: saturation, alignment, carrier phase word,
  // contribution angle and phase within the update
  std::vector<SceneFigures> figures(static_cast<size_t>(kScenesPerLine));
  PhaseSum carrier;
  PhaseSum angle;
  PhaseSum within;
  int64_t kept_total = 0;
  int64_t computed_total = 0;
  int full_scenes = 0;
  const int spc = samples_per_clock(kBuild);
  for (int k = 0; k < kScenesPerLine; ++k) {
    const Scene& s = draws[size_t(k)].scene;
    const auto& plan = updates[size_t(k)];
    SceneFigures& f = figures[size_t(k)];
    f.pri = s.pri;
    f.internal = s.update_internal;
    f.coarse = s.coarse_delay;
    const int64_t close = cw_gate_close(plan.back().event, s, runs[size_t(k)].stopped);
    f.idle_late = runs[size_t(k)].end - close - int64_t(s.coarse_delay) - kDrainClocks;
    full_scenes += s.contribution_count() == kMaxTargets * kMaxScatterers * kMaxPaths;
    SceneBitTrue model(kBuild);
    std::vector<int64_t> motion = cw_motion_clocks(plan);
    for (size_t u = 0; u < plan.size(); ++u) {
      PulseCommand command;
      command.pulse = plan[u].event.pulse & 0xFFFF;
      command.cpi_first = plan[u].event.cpi_first;
      command.scene_first = plan[u].scene_first;
      command.offset = u > 0 ? plan[u - 1].event.offset : 0;
      BtSet set = model.compute(s, command);
      std::string where = "scene " + std::to_string(k) + " update " + std::to_string(u);
      if (set.counts.coef_saturations) env.error(where + ": coefficients saturate");
      for (const BtContribution& b : set.contributions) {
        if (b.amplitude >= kRotateLimit) {
          env.error(where + ": a contribution saturates");
          break;
        }
      }
      std::vector<Contribution> kept;
      std::vector<DoublePath> paths;
      if (kept_contributions_at(s, kBuild, motion[u], set, swerling_roots(s, model), &kept, &paths)) {
        env.error(where + ": double and bit-true contributions do not line up");
      }
      std::vector<BtContribution> kept_words;
      for (size_t j = 0; j < set.contributions.size(); ++j) {
        if (set.kept[j]) kept_words.push_back(set.contributions[j]);
      }
      computed_total += int64_t(set.contributions.size());
      kept_total += int64_t(kept_words.size());
      f.kept = std::max(f.kept, int(kept_words.size()));
      for (const Contribution& c : kept) f.drift = std::max(f.drift, std::fabs(c.alpha) * spc * s.pri);

      for (size_t j = 0; j < kept_words.size() && j < paths.size(); ++j) {
        carrier.add(360.0 * turns_between(std::ldexp(double(kept_words[j].phase), -24), paths[j].path.phase));
      }
      PhaseError e = phase_error(kept_words, paths, kBuild);
      angle.count += e.count;
      angle.square += e.rms_degrees * e.rms_degrees * e.count;
      angle.worst = std::max(angle.worst, e.max_degrees);

      int orphans = 0;
      std::vector<Member> members = members_of(set, kept, paths, int(s.coarse_delay), &orphans);
      if (orphans) env.error(where + ": a kept contribution finds no slot of its key");
      const PulsePlay& play = scene_plays[size_t(k)][u];
      int64_t next_switch = u + 1 < plan.size() ? int64_t(play.gate_width) : kGateOpen;
      update_phase(set, members, plan[u].event.offset, play.gate_width, next_switch, &f.phase);
    }
    within.add(f.phase);
  }

  // Output against both models, scene by scene
  for (int k = 0; k < kScenesPerLine; ++k) {
    SceneFigures& f = figures[size_t(k)];
    std::string what = "full-range CW scene " + std::to_string(k);
    int64_t from = runs[size_t(k)].start;
    int64_t to = k + 1 < kScenesPerLine ? runs[size_t(k) + 1].start : int64_t(env.output.size());
    if (env.compare(bit, from, to, what + ", bit-true")) {
      f.exact = false;
      describe(draws[size_t(k)], k);
    }

    std::vector<std::complex<double>> reference;
    std::vector<std::complex<double>> seen;
    to = std::min<int64_t>({to, int64_t(env.output.size()), int64_t(dbl.out_double.size())});
    for (int64_t m = from; m < to; ++m) {
      for (int l = 0; l < kLanes; ++l) {
        reference.push_back(dbl.out_double[size_t(m)][size_t(l)]);
        const Cplx16& y = env.output[size_t(m)].dac.lane[size_t(l)];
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
    f.nrmse = nrmse(reference, seen);
    if (!(f.nrmse <= kNrmseTarget)) {
      std::printf("ERROR %s: NRMSE %.4f%%, above 0.25%%\n", what.c_str(), 100.0 * f.nrmse);
      env.error(what + ": NRMSE above 0.25 %");
    }
  }

  // Per scene, then by PRI band and by update source
  struct Group {
    int scenes = 0;
    int misses = 0;
    double nrmse_sum = 0.0;
    double nrmse_worst = 0.0;
    double drift = 0.0;
    PhaseSum phase;
    void add(const SceneFigures& f, bool miss) {
      ++scenes;
      misses += miss;
      nrmse_sum += f.nrmse;
      nrmse_worst = std::max(nrmse_worst, f.nrmse);
      drift = std::max(drift, f.drift);
      phase.add(f.phase);
    }
    void print(const char* name) const {
      std::printf("full-range CW %s: %d scenes, NRMSE mean %.4f%%, worst %.4f%% (target at most 0.25%%), phase "
                  "within the update %.4f deg RMS (target at most 0.05 deg RMS), largest drift %.4f samples, %d "
                  "misses\n",
                  name, scenes, scenes ? 100.0 * nrmse_sum / scenes : 0.0, 100.0 * nrmse_worst, phase.value(),
                  drift, misses);
    }
  };
  std::array<Group, kBandTop.size()> bands{};
  std::array<Group, 2> sources{};
  Group line;
  uint32_t coarse_most = 0;
  double first_miss = std::numeric_limits<double>::infinity();
  double last_pass = 0.0;
  int64_t idle_latest = std::numeric_limits<int64_t>::min();
  for (int k = 0; k < kScenesPerLine; ++k) {
    const SceneFigures& f = figures[size_t(k)];
    bool miss = f.nrmse > kNrmseTarget || f.phase.value() > kPhaseTarget;
    if (miss) first_miss = std::min(first_miss, f.drift);
    if (!miss) last_pass = std::max(last_pass, f.drift);
    std::printf("full-range CW scene %d: PRI %u clocks, %s source, D %u, %d kept, drift %.4f samples, NRMSE "
                "%.4f%%, phase within the update %.4f deg RMS, idle %lld clocks after D + 2,118, %s%s\n",
                k, f.pri, f.internal ? "internal" : "trigger", f.coarse, f.kept, f.drift, 100.0 * f.nrmse,
                f.phase.value(), (long long)f.idle_late, f.exact ? "bit-exact" : "NOT bit-exact",
                miss ? ", misses a target" : "");
    idle_latest = std::max(idle_latest, f.idle_late);
    bands[size_t(band_of(f.pri))].add(f, miss);
    sources[f.internal ? 1 : 0].add(f, miss);
    line.add(f, miss);
    coarse_most = std::max(coarse_most, f.coarse);
  }
  for (size_t band = 0; band < kBandTop.size(); ++band) {
    uint32_t low = band ? kBandTop[band - 1] + 1 : uint32_t(kPriMin);
    std::string name = "PRI " + std::to_string(low) + " to " + std::to_string(kBandTop[band]) + " clocks";
    bands[band].print(name.c_str());
  }
  sources[0].print("trigger source");
  sources[1].print("internal source");
  line.print("line");
  if (std::isfinite(first_miss)) {
    std::printf("full-range CW misses start at a drift of %.4f samples, and the largest drift of a scene within both "
                "targets is %.4f samples\n",
                first_miss, last_pass);
  }

  // Status records
  int records = 0;
  for (const Record& r : env.records) {
    if (record_bits(r, 48, 32) || record_bits(r, 80, 16)) env.error("a status record shows saturation");
    ++records;
  }
  if (records == 0) env.error("no status record to check");

  std::printf("full-range CW scenes: %d scenes (%d at 2,048 contributions), %d updates, %lld of %lld "
              "contributions kept, %d records, largest D %u clocks\n",
              kScenesPerLine, full_scenes, kScenesPerLine * kUpdates, (long long)kept_total,
              (long long)computed_total, records, coarse_most);
  std::printf("full-range CW carrier phase: %lld kept contributions, %.5f deg RMS, %.5f deg worst\n",
              (long long)carrier.count, carrier.value(), carrier.worst);
  std::printf("full-range CW contribution angle: %lld of at least 1,024 LSB, %.5f deg RMS, %.5f deg worst (target "
              "at most 0.05 deg RMS)\n",
              (long long)angle.count, angle.value(), angle.worst);
  std::printf("full-range CW phase within the update: %lld contribution samples, %.5f deg RMS, %.5f deg worst "
              "(target at most 0.05 deg RMS)\n",
              (long long)within.count, within.value(), within.worst);
  std::printf("full-range CW drain: STATUS.IDLE at most %lld clocks after D + 2,118 from the gate close\n",
              (long long)idle_latest);
  std::printf("full-range CW clocks simulated: %lld\n", (long long)env.input.size());
  if (carrier.count == 0 || angle.count == 0 || within.count == 0) env.error("no contribution to measure the phase on");
  if (carrier.value() > kPhaseTarget) env.error("carrier phase error above 0.05 deg RMS");
  if (angle.value() > kPhaseTarget) env.error("contribution angle error above 0.05 deg RMS");
  if (within.value() > kPhaseTarget) env.error("phase within the update above 0.05 deg RMS");
}

void full_cw(Env& env) { run_full_cw(env, false); }
void full_cw_format(Env& env) { run_full_cw(env, true); }

Register r_full_cw("full_cw", full_cw);
Register r_full_cw_format("full_cw_format", full_cw_format);

}  // namespace
}  // namespace tb
