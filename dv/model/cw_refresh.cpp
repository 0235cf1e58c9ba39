// =============================================================================
// cw_refresh.cpp : full-range CW scenes with the set refreshed
// =============================================================================

#include "cw_refresh.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <limits>
#include <random>
#include <string>
#include <vector>

#include "prt_cw.h"
#include "prt_cw_scenes.h"
#include "prt_sample.h"
#include "prt_scene_bt.h"
#include "prt_scene_double.h"
#include "prt_trigger.h"

namespace prt {

namespace {

// =============================================================================
// Settings
// =============================================================================

constexpr int    kLines          = 8;
constexpr double kNrmseTarget    = 0.0025;
constexpr double kPhaseTarget    = 0.05;
constexpr int    kDrainClocks    = 2090;
constexpr int    kTailClocks     = 200;
constexpr int    kTriggerClocks  = 6;
constexpr uint32_t kRotateLimit  = 79593;

// Clocks of a descriptor load and the enable, before the arming of a scene
// in the top-level line. Only the zeros that lead each scene depend on it.
constexpr int kLoadClocks = 1700;

// Longest part of an update, 0 for the design as built. Parts last at least
// half of it, so 5,488 keeps every part at 2,744 clocks or more, the update
// time target of 2,600 clocks plus the notice lead of 144.
constexpr std::array<int64_t, 5> kPartMax = {0, 9600, 8192, 5488, 4096};
constexpr size_t kVariants = kPartMax.size();

// Upper PRI of each band, in clocks
constexpr std::array<uint32_t, 3> kBandTop = {10000, 20000, uint32_t(kPriMax)};

// Upper drift of each band over the longest part, in samples
constexpr std::array<double, 5> kDriftTop = {0.025, 0.05, 0.1, 0.2, 1.0};

int drift_band(double drift) {
  int band = 0;
  while (band + 1 < int(kDriftTop.size()) && drift > kDriftTop[size_t(band)]) ++band;
  return band;
}

int band_of(uint32_t pri) {
  int band = 0;
  while (band + 1 < int(kBandTop.size()) && pri > kBandTop[size_t(band)]) ++band;
  return band;
}

std::string variant_name(size_t v) {
  return kPartMax[v] ? "refresh at " + std::to_string(kPartMax[v]) + " clocks" : "no refresh";
}

// =============================================================================
// Figures
// =============================================================================

struct SceneResult {
  uint32_t pri = 0;
  bool internal = false;
  int parts = 1;
  // Largest |alpha|*S*N of a kept contribution over the update (N = pri)
  // and over the longest part
  double drift = 0.0;
  double part_drift = 0.0;
  // NRMSE against the double-precision model with the contributions that
  // each update kept, and with those that each part kept
  double nrmse = 0.0;
  double nrmse_parts = 0.0;
  PhaseSum phase;
  PhaseSum carrier;
  // Contributions whose kept flag in some part differs from the update's
  // set without the refresh
  int kept_changes = 0;
};

struct Group {
  int scenes = 0;
  int misses = 0;
  int above = 0;
  int above_parts = 0;
  double nrmse_sum = 0.0;
  double nrmse_worst = 0.0;
  double parts_sum = 0.0;
  double parts_worst = 0.0;
  double phase_worst = 0.0;
  double drift = 0.0;
  double first_miss = std::numeric_limits<double>::infinity();
  double last_pass = 0.0;
  int kept_scenes = 0;
  PhaseSum phase;
  PhaseSum carrier;

  // A miss is a scene above either target, with the NRMSE taken against
  // the contributions that the played sets kept
  void add(const SceneResult& r) {
    const bool miss = !(r.nrmse_parts <= kNrmseTarget) || r.phase.value() > kPhaseTarget;
    ++scenes;
    misses += miss;
    above += !(r.nrmse <= kNrmseTarget);
    above_parts += !(r.nrmse_parts <= kNrmseTarget);
    nrmse_sum += r.nrmse;
    nrmse_worst = std::max(nrmse_worst, r.nrmse);
    parts_sum += r.nrmse_parts;
    parts_worst = std::max(parts_worst, r.nrmse_parts);
    phase_worst = std::max(phase_worst, r.phase.value());
    drift = std::max(drift, r.part_drift);
    if (miss) first_miss = std::min(first_miss, r.part_drift);
    if (!miss) last_pass = std::max(last_pass, r.part_drift);
    kept_scenes += r.kept_changes > 0;
    phase.add(r.phase);
    carrier.add(r.carrier);
  }

  void print(const char* build, const std::string& what) const {
    const double count = scenes ? double(scenes) : 1.0;
    std::printf("%s %s: %d scenes; with the kept set of each update NRMSE mean %.4f%%, worst %.4f%%, %d above "
                "0.25%%; with the kept set of each part NRMSE mean %.4f%%, worst %.4f%%, %d above 0.25%%; phase "
                "within the update %.4f deg RMS, worst scene %.4f deg; carrier phase word %.4f deg RMS; largest "
                "drift %.4f samples; %d misses; %d scenes whose kept set changes within an update\n",
                build, what.c_str(), scenes, 100.0 * nrmse_sum / count, 100.0 * nrmse_worst, above,
                100.0 * parts_sum / count, 100.0 * parts_worst, above_parts, phase.value(), phase_worst,
                carrier.value(), drift, misses, kept_scenes);
    if (std::isfinite(first_miss)) {
      std::printf("%s %s: misses start at a drift of %.4f samples, largest drift of a scene within both targets "
                  "%.4f samples\n",
                  build, what.c_str(), first_miss, last_pass);
    }
  }
};

// =============================================================================
// One scene
// =============================================================================

class Study {
 public:
  Study(Build build, uint32_t seed) : build_(build), noise_(seed) {}
  int errors = 0;

  // Plays one scene through both models and fills one result per variant
  bool play(const CwDraw& draw, const std::string& where, std::array<SceneResult, kVariants>* results);

 private:
  void error(const std::string& text) {
    ++errors;
    std::printf("ERROR %s\n", text.c_str());
  }
  std::vector<PulseEvent> events_of(const CwDraw& draw, int64_t first, int64_t* stop);
  std::vector<PulsePlay> double_parts(const Scene& scene, const std::vector<PulsePlay>& plays,
                                      const std::vector<CwPlaySet>& sets, const std::string& where);
  void measure(const Scene& scene, const std::vector<PulsePlay>& plays, const std::vector<CwPlaySet>& sets,
               const std::vector<CwPlaySet>& base, const std::string& where, SceneResult* result);

  Build build_;
  std::mt19937 noise_;
};

std::vector<PulseEvent> Study::events_of(const CwDraw& draw, int64_t first, int64_t* stop) {
  const Scene& s = draw.scene;
  std::vector<PulseEvent> events;
  if (!s.update_internal) {
    // Trigger levels as the harness's trigger gives them, high for six
    // clocks from the first sampling edge
    std::vector<int64_t> rises;
    int64_t ref = first;
    for (int u = 0; u < kCwSceneUpdates; ++u) {
      if (u) ref += int64_t(s.pri) + (draw.missing[size_t(u)] ? 0 : draw.offset[size_t(u)]);
      if (!draw.missing[size_t(u)]) rises.push_back(ref);
    }
    *stop = ref + int64_t(s.pri) / 3;
    std::vector<uint8_t> levels(size_t(*stop), 0);
    for (int64_t rise : rises) {
      for (int64_t n = rise; n < rise + kTriggerClocks && n < *stop; ++n) levels[size_t(n)] = 1;
    }
    events = decide_triggers(levels, scene_trigger_config(s, first)).pulses;
  } else {
    for (int u = 0; u < kCwSceneUpdates; ++u) {
      PulseEvent e;
      e.ref = first + int64_t(u) * s.pri;
      e.pulse = uint32_t(u);
      e.cpi = uint32_t(u) / s.cpi_len;
      e.cpi_first = uint32_t(u) % s.cpi_len == 0;
      e.triggered = false;
      events.push_back(e);
    }
    *stop = events.back().ref + int64_t(s.pri) / 3;
  }
  return events;
}

// Double-precision plays that follow the contributions each part kept. Every
// part takes its update's motion, Swerling roots and local time 0, so the
// echo of a contribution is the one that the update's play gives, and a
// part whose kept set equals its update's plays the same output.
std::vector<PulsePlay> Study::double_parts(const Scene& scene, const std::vector<PulsePlay>& plays,
                                           const std::vector<CwPlaySet>& sets, const std::string& where) {
  std::vector<PulsePlay> out;
  size_t head = 0;
  for (size_t i = 0; i < plays.size() && i < sets.size(); ++i) {
    if (plays[i].part == 0) head = i;
    PulsePlay play = plays[i];
    play.set = CoefSet{};
    play.set.present = true;
    play.origin = plays[head].origin;
    if (kept_contributions_at(scene, build_, sets[head].motion, sets[i].set, sets[head].roots, &play.contributions)) {
      error(where + " play " + std::to_string(i) + ": double and bit-true contributions do not line up");
    }
    out.push_back(play);
  }
  return out;
}

void Study::measure(const Scene& scene, const std::vector<PulsePlay>& plays, const std::vector<CwPlaySet>& sets,
                    const std::vector<CwPlaySet>& base, const std::string& where, SceneResult* result) {
  const int spc = samples_per_clock(build_);
  size_t update = 0;
  std::vector<uint8_t> changed;
  for (size_t i = 0; i < plays.size() && i < sets.size(); ++i) {
    const PulsePlay& play = plays[i];
    const BtSet& set = sets[i].set;
    if (i > 0 && play.part == 0) ++update;
    const std::string at = where + " play " + std::to_string(i);
    if (set.counts.coef_saturations) error(at + ": coefficients saturate");
    for (const BtContribution& b : set.contributions) {
      if (b.amplitude >= kRotateLimit) {
        error(at + ": a contribution saturates");
        break;
      }
    }

    // Kept flags against the update's set without the refresh
    if (update < base.size()) {
      const std::vector<uint8_t>& reference = base[update].set.kept;
      changed.resize(std::max(changed.size(), set.kept.size()), 0);
      for (size_t j = 0; j < set.kept.size() && j < reference.size(); ++j) {
        if (set.kept[j] != reference[j]) changed[j] = 1;
      }
    }

    std::vector<Contribution> kept;
    std::vector<DoublePath> paths;
    if (kept_contributions_at(scene, build_, sets[i].motion, set, sets[i].roots, &kept, &paths)) {
      error(at + ": double and bit-true contributions do not line up");
    }
    const double played = play.played ? double(play.played) : double(scene.pri);
    for (const Contribution& c : kept) {
      result->drift = std::max(result->drift, std::fabs(c.alpha) * spc * scene.pri);
      result->part_drift = std::max(result->part_drift, std::fabs(c.alpha) * spc * played);
    }
    std::vector<BtContribution> words;
    for (size_t j = 0; j < set.contributions.size(); ++j) {
      if (j < set.kept.size() && set.kept[j]) words.push_back(set.contributions[j]);
    }
    for (size_t j = 0; j < words.size() && j < paths.size(); ++j) {
      result->carrier.add(360.0 * turns_between(std::ldexp(double(words[j].phase), -24), paths[j].path.phase));
    }

    int orphans = 0;
    std::vector<CwMember> members = cw_members(build_, set, kept, paths, int(scene.coarse_delay), &orphans);
    if (orphans) error(at + ": a kept contribution finds no slot of its key");
    const int64_t next_switch = i + 1 < plays.size() ? int64_t(play.gate_width) : kGateOpen;
    cw_update_phase(build_, set, members, play.offset, play.gate_width, next_switch, &result->phase);
  }
  for (uint8_t c : changed) result->kept_changes += c;
}

bool Study::play(const CwDraw& draw, const std::string& where, std::array<SceneResult, kVariants>* results) {
  const Scene& s = draw.scene;
  if (!draw.valid) {
    error(where + " found no draw within the scene rules");
    return false;
  }

  // Updates
  int64_t stop = 0;
  const int64_t first = kLoadClocks + update_budget(s) + kCwArmMargin;
  std::vector<PulseEvent> events = events_of(draw, first, &stop);
  if (events.size() != size_t(kCwSceneUpdates)) {
    error(where + " has " + std::to_string(events.size()) + " updates");
    return false;
  }
  std::vector<CwUpdatePlan> plan;
  for (const PulseEvent& e : events) {
    CwUpdatePlan u;
    u.event = e;
    u.scene = &s;
    u.scene_first = plan.empty();
    plan.push_back(u);
  }

  // Input up to the end of the drain
  const int64_t close = cw_gate_close(plan.back().event, s, stop);
  const int64_t clocks = close + int64_t(s.coarse_delay) + kDrainClocks + kTailClocks;
  std::uniform_int_distribution<int> sample(-kCwInputAmplitude, kCwInputAmplitude);
  std::vector<AdcGroup> input(static_cast<size_t>(clocks));
  for (AdcGroup& g : input) {
    for (Cplx16& lane : g.lane) {
      lane.re = int16_t(sample(noise_));
      lane.im = int16_t(sample(noise_));
    }
  }

  // Double-precision reference, as the top-level line takes it
  SamplePathConfig config;
  config.build = build_;
  config.mode = Mode::Double;
  config.initial_gain = {17, 0x8000};
  config.cw_mode = true;
  SamplePathResult reference = run_sample_path(input, cw_plays(plan, build_, Mode::Double, stop), config);
  double peak = 0.0;
  for (const auto& group : reference.out_double) {
    for (const auto& v : group) peak = std::max({peak, std::fabs(v.real()), std::fabs(v.imag())});
  }
  if (peak == 0.0) {
    error(where + " has no echo to measure");
    return false;
  }
  if (peak > 32767.0) error(where + ": double-precision output exceeds 16 bits");
  std::vector<std::complex<double>> expected;
  for (const auto& group : reference.out_double) expected.insert(expected.end(), group.begin(), group.end());

  // Bit-true runs, without and with the refresh
  config.mode = Mode::BitTrue;
  std::vector<CwPlaySet> base;
  for (size_t v = 0; v < kVariants; ++v) {
    std::vector<CwPlaySet> sets;
    std::vector<PulsePlay> plays = cw_plays(plan, build_, Mode::BitTrue, stop, kPartMax[v], &sets);
    if (v == 0) base = sets;
    SamplePathResult bit = run_sample_path(input, plays, config);
    const std::string at = where + ", " + variant_name(v);
    if (bit.saturated_clocks) error(at + ": the bit-true output saturates");
    for (const auto& item : bit.rotator_saturations) {
      if (item.second) {
        error(at + ": rotated coefficients saturate in update " + std::to_string(item.first));
        break;
      }
    }
    std::vector<std::complex<double>> seen;
    seen.reserve(expected.size());
    for (const DacGroup& group : bit.out) {
      for (const Cplx16& y : group.lane) seen.push_back({double(y.re), double(y.im)});
    }

    SceneResult& r = (*results)[v];
    r.pri = s.pri;
    r.internal = s.update_internal;
    r.parts = cw_refresh_parts(s.pri, kPartMax[v]);
    r.nrmse = nrmse(expected, seen);
    measure(s, plays, sets, base, at, &r);

    // Against the contributions that each part kept
    config.mode = Mode::Double;
    SamplePathResult parts = run_sample_path(input, double_parts(s, plays, sets, at), config);
    config.mode = Mode::BitTrue;
    std::vector<std::complex<double>> part_expected;
    for (const auto& group : parts.out_double) part_expected.insert(part_expected.end(), group.begin(), group.end());
    r.nrmse_parts = nrmse(part_expected, seen);
    if (r.kept_changes == 0 && part_expected != expected) {
      error(at + ": the double plays of the parts differ from the update's with the same kept set");
    }
  }
  return true;
}

}  // namespace

// =============================================================================
// Lines
// =============================================================================

int cw_refresh_study(Build build, uint32_t first_seed) {
  const char* name = build == Build::W ? "W" : "M";
  std::array<Group, kVariants> line{};
  std::array<std::array<Group, kBandTop.size()>, kVariants> bands{};
  std::array<std::array<Group, kDriftTop.size()>, kVariants> drifts{};
  int errors = 0;
  for (int l = 0; l < kLines; ++l) {
    const uint32_t seed = first_seed + uint32_t(l);
    Study study(build, seed);
    const std::vector<CwDraw> draws = draw_cw_line(build, seed, false);
    for (int k = 0; k < kCwScenesPerLine; ++k) {
      std::array<SceneResult, kVariants> results{};
      const std::string where = std::string(name) + " seed " + std::to_string(seed) + " scene " + std::to_string(k);
      if (!study.play(draws[size_t(k)], where, &results)) continue;
      const SceneResult& r = results[0];
      std::printf("%s: PRI %u clocks, %s source, drift %.4f samples, NRMSE %.4f%%, phase %.4f deg RMS", where.c_str(),
                  r.pri, r.internal ? "internal" : "trigger", r.drift, 100.0 * r.nrmse, r.phase.value());
      for (size_t v = 1; v < kVariants; ++v) {
        const SceneResult& p = results[v];
        std::printf("; at %lld: %d parts, drift %.4f, NRMSE %.4f%% (%.4f%% with the parts' kept sets), phase "
                    "%.4f deg RMS, %d kept changes",
                    (long long)kPartMax[v], p.parts, p.part_drift, 100.0 * p.nrmse, 100.0 * p.nrmse_parts,
                    p.phase.value(), p.kept_changes);
      }
      std::printf("\n");
      std::fflush(stdout);
      for (size_t v = 0; v < kVariants; ++v) {
        line[v].add(results[v]);
        bands[v][size_t(band_of(results[v].pri))].add(results[v]);
        drifts[v][size_t(drift_band(results[v].part_drift))].add(results[v]);
      }
    }
    errors += study.errors;
  }

  // Totals by variant and PRI band
  for (size_t v = 0; v < kVariants; ++v) {
    line[v].print(name, variant_name(v));
    for (size_t b = 0; b < kBandTop.size(); ++b) {
      uint32_t low = b ? kBandTop[b - 1] + 1 : uint32_t(kPriMin);
      bands[v][b].print(name, variant_name(v) + ", PRI " + std::to_string(low) + " to " +
                                  std::to_string(kBandTop[b]) + " clocks");
    }
    for (size_t b = 0; b < kDriftTop.size(); ++b) {
      const Group& g = drifts[v][b];
      std::printf("%s %s, drift %.3f to %.3f samples: %d scenes, %d misses, NRMSE worst %.4f%%\n", name,
                  variant_name(v).c_str(), b ? kDriftTop[b - 1] : 0.0, kDriftTop[b], g.scenes, g.misses,
                  100.0 * g.parts_worst);
    }
  }

  // The refresh is judged on the targets, and the design as built is
  // reported only
  for (size_t v = 1; v < kVariants; ++v) {
    if (line[v].scenes != kLines * kCwScenesPerLine) {
      std::printf("ERROR %s %s: %d of %d scenes measured\n", name, variant_name(v).c_str(), line[v].scenes,
                  kLines * kCwScenesPerLine);
      ++errors;
    }
    if (line[v].misses) {
      std::printf("ERROR %s %s: %d scenes miss a target\n", name, variant_name(v).c_str(), line[v].misses);
      ++errors;
    }
  }
  std::printf("%s cw_refresh_%s, %d errors\n", errors ? "FAIL" : "PASS", build == Build::W ? "w" : "m", errors);
  return errors ? 1 : 0;
}

}  // namespace prt
