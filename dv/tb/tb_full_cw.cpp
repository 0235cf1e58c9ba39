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
#include "prt_cw_scenes.h"
#include "prt_record.h"
#include "prt_rotator.h"
#include "prt_scene.h"
#include "prt_scene_bt.h"
#include "prt_scene_double.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Line settings
// =============================================================================

constexpr uint64_t kDescA = 0x0010000;
constexpr uint64_t kDescB = 0x0040000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
const Gain kUnity{17, 0x8000};

constexpr int    kInputAmplitude = kCwInputAmplitude;
constexpr int    kScenesPerLine  = kCwScenesPerLine;
constexpr int    kArmMargin      = kCwArmMargin;
constexpr int    kIdleLimit      = 80000;
constexpr uint32_t kRotateLimit  = 79593;
constexpr double kPhaseTarget    = 0.05;
constexpr double kNrmseTarget    = 0.0025;

constexpr int kUpdates = kCwSceneUpdates;

// After a disable, STATUS.IDLE rises D + 2,122 clocks after the first
// closed input clock
constexpr int kDrainClocks = kLatencyClocks + kDrainEndClocks;

// Internal strobes come NOTICE_LEAD_CLOCKS + 1 clocks before their reference
constexpr int kInternalRefAfterStrobe = kNoticeLeadClocks + 1;

// Upper PRI of each band of the figures, in clocks
constexpr std::array<uint32_t, 3> kBandTop = {10000, 20000, uint32_t(kPriMax)};

uint64_t record_bits(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= uint64_t((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) << i;
  }
  return value;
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

void describe(const CwDraw& d, int k) {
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
  const std::vector<CwDraw> draws = draw_cw_line(kBuild, env.seed, format);
  std::vector<SceneRun> runs;
  for (int k = 0; k < kScenesPerLine; ++k) {
    bool internal = k % 2 == 1;
    const CwDraw& d = draws[size_t(k)];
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
      std::vector<CwMember> members = cw_members(kBuild, set, kept, paths, int(s.coarse_delay), &orphans);
      if (orphans) env.error(where + ": a kept contribution finds no slot of its key");
      const PulsePlay& play = scene_plays[size_t(k)][u];
      int64_t next_switch = u + 1 < plan.size() ? int64_t(play.gate_width) : kGateOpen;
      const StepTiming timing = cw_step_timing(play);
      cw_update_phase(kBuild, set, members, plan[u].event.offset, play.gate_width, next_switch, &f.phase, &timing);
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
