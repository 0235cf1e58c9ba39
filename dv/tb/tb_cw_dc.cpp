// =============================================================================
// tb_cw_dc.cpp : DC tracker settings written during a CW run
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>
#include <vector>

#include "prt_cw.h"
#include "tb_cw_common.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescBase = 0x0380000;

// Shift in force when the run starts, and the one written during the run
constexpr int kShiftRun   = 8;
constexpr int kShiftAfter = 5;

// Updates of the run, in CPIs of three
constexpr int      kUpdates = 6;
constexpr uint32_t kCpiLen  = 3;

// Offset of each lane on the converter input, and the random amplitude on
// top of it
constexpr int kOffsetRe[kLanes] = {2500, 2800, 3100, 3400};
constexpr int kOffsetIm[kLanes] = {-1800, -1550, -1300, -1050};
constexpr int kAmplitude        = 1000;

// The input holds zero up to this many clocks after the setting writes, so
// that the start of tracking needs no exact clock, and the tracker then
// settles for 12 time constants before the enable
constexpr int64_t kQuietClocks  = 200;
constexpr int64_t kSettleClocks = 12 << kShiftRun;

// The group of input clock m updates the estimate with the register values
// of clock m + 28 (Interface specification, section 5.6)
constexpr int64_t kUpdateLead = 28;

constexpr int64_t kPulsedArmClocks = 5000;
constexpr int     kPulsedPulses    = 3;

// The estimate removes the offset to within this many LSB of the mean over
// the gate of each update and over the pulsed gates, against offsets of at
// least 1,050. The estimate at shift 5 has a noise of some 50 LSB RMS.
constexpr double kResidualMax = 250.0;

constexpr uint32_t kRunMode = kManual | PRT_CTRL_DC_ENABLE;

// Runs of one update whose DC_ENABLE clear lands next to the clock g0 + 28,
// in which the first gated group g0 updates the estimate. Landings at
// g0 + 26 to g0 + 28 change the corrected group g0, g0 + 1 or every group
// from g0 + 2 on, and one at g0 + 29 waits for the end of the run.
constexpr int kShiftOpen                 = 4;
constexpr int64_t kSettleOpenClocks      = 400;
const int kOpenLandings[]                = {-2, -1, 0, 1};
constexpr int64_t kDisableAfterRefClocks = 1000;

// =============================================================================
// Scenes
// =============================================================================

int spc() { return samples_per_clock(kBuild); }

Scene dc_cw_scene(uint32_t id) {
  Scene s = cw_scene(id, true, kCpiLen);
  s.doppler_enable = true;
  s.coarse_delay = 50;
  const double base = double(spc()) * s.coarse_delay;
  add_target(s, base + (kBuild == Build::W ? 900.3 : 250.3), 0.25, 250.0);
  add_target(s, base + (kBuild == Build::W ? 2100.7 : 600.7), 0.25, 0.0);
  return s;
}

Scene dc_pulsed_scene(uint32_t id) {
  Scene s = cw_scene(id, false, 2);
  s.cw_mode = false;
  s.gate_width = 512;
  s.coarse_delay = 50;
  add_target(s, double(spc()) * s.coarse_delay + 333.5, 0.3, 0.0);
  return s;
}

// =============================================================================
// Model runs
// =============================================================================

// Output clocks of [from, to) where two outputs differ
int64_t differing_clocks(const std::vector<DacGroup>& a, const std::vector<DacGroup>& b, int64_t from, int64_t to) {
  to = std::min<int64_t>(to, int64_t(std::min(a.size(), b.size())));
  int64_t count = 0;
  for (int64_t m = std::max<int64_t>(from, 0); m < to; ++m) {
    bool same = true;
    for (int l = 0; l < kLanes; ++l) same = same && a[size_t(m)].lane[size_t(l)] == b[size_t(m)].lane[size_t(l)];
    count += !same;
  }
  return count;
}

std::vector<DacGroup> seen_output(const Env& env) {
  std::vector<DacGroup> out;
  for (const OutputClock& o : env.output) out.push_back(o.dac);
  return out;
}

// Largest mean of one lane and component over the gated groups
double largest_residual(const std::vector<AdcGroup>& corrected, const std::vector<DcGate>& gates) {
  double sum[2 * kLanes] = {};
  int64_t groups = 0;
  for (const DcGate& g : gates) {
    for (int64_t m = std::max<int64_t>(g.start, 0); m < std::min<int64_t>(g.end, int64_t(corrected.size())); ++m) {
      for (int l = 0; l < kLanes; ++l) {
        sum[2 * l] += corrected[size_t(m)].lane[size_t(l)].re;
        sum[2 * l + 1] += corrected[size_t(m)].lane[size_t(l)].im;
      }
      ++groups;
    }
  }
  double largest = 0.0;
  for (double s : sum) largest = std::max(largest, std::fabs(s) / double(std::max<int64_t>(groups, 1)));
  return largest;
}

// =============================================================================
// Test
// =============================================================================

// An internal CW run with DC tracking on at shift 8 and an offset on every
// lane. During the run DC_CFG is written to shift 5, and CTRL.DC_ENABLE is
// cleared and set again. The run is disabled in its sixth update, and a
// pulsed scene follows with the tracker at shift 5.
void test_dc_write(Env& env) {
  const std::string what = "DC settings written during the run";
  const Scene s = dc_cw_scene(0xD31);
  const Scene p = dc_pulsed_scene(0xD3F);
  env.converter.config.amplitude = 0;
  bring_up(env);
  env.write(PRT_REG_DC_CFG, kShiftRun);
  env.write(PRT_REG_CTRL, kRunMode);
  const int64_t on = int64_t(env.input.size()) + kQuietClocks;
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    if (clock < on) return;
    for (int l = 0; l < kLanes; ++l) {
      g.lane[size_t(l)].re = int16_t(g.lane[size_t(l)].re + kOffsetRe[l]);
      g.lane[size_t(l)].im = int16_t(g.lane[size_t(l)].im + kOffsetIm[l]);
    }
  };
  env.expect_eq(what + ": CW scene", REASON_OK, uint64_t(env.load_scene(s, desc_address(kDescBase, 0))));
  run_to(env, on);
  env.converter.config.amplitude = kAmplitude;
  run_to(env, on + kSettleClocks);

  // Run, with the writes inside updates 2 and 3
  const int64_t enabled = enable(env, kRunMode);
  const int64_t arm = strobe_after(env, enabled, enabled + 20000, 16);
  if (arm < 0) {
    env.error(what + ": no update after the enable");
    return;
  }
  const int64_t first_ref = arm + kInternalRefAfterStrobe;
  auto ref = [&](int k) { return first_ref + int64_t(k) * s.pri; };
  run_to(env, ref(2) + 1000);
  const int64_t shift_written = write_held(env, PRT_REG_DC_CFG, kShiftAfter);
  run_to(env, ref(2) + 2500);
  const int64_t cleared = write_held(env, PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  run_to(env, ref(3) + 1500);
  const int64_t set_again = write_held(env, PRT_REG_CTRL, kRunMode | PRT_CTRL_ENABLE);
  run_to(env, ref(kUpdates - 1) + s.pri / 3);
  const int64_t stopped = write_held(env, PRT_REG_CTRL, kRunMode);
  if (!wait_idle(env, int64_t(s.pri) + s.coarse_delay + kDrainClocks + 2000)) {
    env.error(what + ": block not idle after the disable");
  }
  env.run(100);
  std::printf("%s: updates from clock %lld, shift written at %lld, DC_ENABLE cleared at %lld and set at %lld, "
              "disable at %lld\n",
              what.c_str(), (long long)first_ref, (long long)shift_written, (long long)cleared,
              (long long)set_again, (long long)stopped);

  // Pulsed scene with the tracker on
  env.expect_eq(what + ": pulsed scene", REASON_OK, uint64_t(env.load_scene(p, desc_address(kDescBase, 1))));
  const int64_t pulsed_from = enable(env, kRunMode);
  const int64_t first_pulse = pulsed_from + kPulsedArmClocks;
  for (int k = 0; k < kPulsedPulses; ++k) env.trigger.at_cycle(first_pulse + int64_t(k) * p.pri, 500.0, 6);
  run_to(env, first_pulse + int64_t(kPulsedPulses - 1) * p.pri + 3000);
  env.stimulus = nullptr;

  // Decisions of both parts
  TriggerResult run = decide_triggers(levels_between(env, 0, stopped), scene_trigger_config(s, arm));
  env.expect_eq(what + ": updates", uint64_t(kUpdates), run.pulses.size());
  if (run.pulses.size() != size_t(kUpdates)) return;
  if (run.pulses.front().ref != first_ref) env.error(what + ": stimulus: the model places the first update elsewhere");
  TriggerConfig pulsed_config = scene_trigger_config(p, first_pulse);
  pulsed_config.first_pulse = kUpdates;
  pulsed_config.first_cpi = (kUpdates + kCpiLen - 1) / kCpiLen;
  TriggerResult pulsed =
      decide_triggers(levels_between(env, pulsed_from, int64_t(env.trigger_levels.size())), pulsed_config);
  const std::vector<const Scene*> scene_of(size_t(kUpdates), &s);
  check_strobes(env, run, scene_of, what);

  // Tracker over both parts, the writes seen by the groups at the
  // correction stage in their clocks
  const std::vector<PulsePlay> plays = cw_plays(one_scene(run.pulses, s), kBuild, Mode::BitTrue, stopped);
  std::vector<DcGate> gates = dc_gates(plays, true);
  std::vector<DcGate> pulsed_gates;
  for (const PulseEvent& e : pulsed.pulses) {
    const int64_t start = e.ref + int64_t(p.gate_delay);
    pulsed_gates.push_back({start, start + int64_t(p.gate_width), false});
  }
  gates.insert(gates.end(), pulsed_gates.begin(), pulsed_gates.end());
  const std::vector<DcSetting> settings = {{0, true, kShiftRun},
                                           {shift_written - kUpdateLead, true, kShiftAfter},
                                           {cleared - kUpdateLead, false, kShiftAfter},
                                           {set_again - kUpdateLead, true, kShiftAfter}};
  const std::vector<AdcGroup> corrected = dc_track(env.input, gates, settings, kBuild);

  // Every output clock of the run, then the pulsed scene
  const int64_t close = cw_gate_close(run.pulses.back(), s, stopped);
  const SamplePathResult bit = run_sample_path(corrected, plays, cw_config());
  if (env.compare(bit, 0, pulsed_from, what + ", CW run, bit-true")) {
    describe_mismatches(env, bit, 0, pulsed_from, what + ", CW run");
  }
  expect_markers(env, bit, 0, pulsed_from, what + ": markers of the run");
  expect_quiet(env, close, int(s.coarse_delay), pulsed_from, what);
  check_pulsed(env, p, pulsed_from, pulsed_config, kPulsedPulses, what + ": pulsed scene after the run", &corrected);

  // The stimulus must make both halves of the rule visible: writes taken at
  // once change the run's output, and the settings of the run kept after it
  // change the pulsed output. Both estimates must remove the offset.
  std::vector<DcGate> unheld = gates;
  for (DcGate& g : unheld) g.cw = false;
  const std::vector<AdcGroup> taken = dc_track(env.input, unheld, settings, kBuild);
  const SamplePathResult at_once = run_sample_path(taken, plays, cw_config());
  const int64_t run_differs = differing_clocks(bit.out, at_once.out, 0, pulsed_from);
  const int64_t seen_at_once = differing_clocks(seen_output(env), at_once.out, 0, pulsed_from);
  const std::vector<AdcGroup> kept = dc_track(env.input, gates, {settings.front()}, kBuild);
  std::vector<PlanPulse> plan;
  for (size_t k = 0; k < pulsed.pulses.size(); ++k) {
    PlanPulse q;
    q.event = pulsed.pulses[k];
    q.scene = &p;
    q.scene_index = int64_t(k);
    plan.push_back(q);
  }
  const int64_t pulsed_end = int64_t(env.output.size());
  const int64_t pulsed_differs =
      differing_clocks(expected_output(corrected, plan, Mode::BitTrue, kUnity).out,
                       expected_output(kept, plan, Mode::BitTrue, kUnity).out, pulsed_from, pulsed_end);
  double run_residual = 0.0;
  double taken_residual = 0.0;
  for (const PulsePlay& q : plays) {
    const std::vector<DcGate> part = {{q.gate_start, q.gate_start + q.gate_width, true}};
    run_residual = std::max(run_residual, largest_residual(corrected, part));
    taken_residual = std::max(taken_residual, largest_residual(taken, part));
  }
  const double pulsed_residual = largest_residual(corrected, pulsed_gates);
  std::printf("%s: %lld run clocks differ with the writes taken at once (%lld of them in the output seen), %lld "
              "pulsed clocks with shift %d kept; largest mean in the gate of an update %.1f LSB (%.1f LSB with the "
              "writes taken at once), in the pulsed gates %.1f LSB\n",
              what.c_str(), (long long)run_differs, (long long)seen_at_once, (long long)pulsed_differs, kShiftRun,
              run_residual, taken_residual, pulsed_residual);
  if (run_differs == 0) env.error(what + ": stimulus: writes taken at once leave the run's output unchanged");
  if (pulsed_differs == 0) env.error(what + ": stimulus: the shift written leaves the pulsed output unchanged");
  if (run_residual > kResidualMax) env.error(what + ": stimulus: the held estimate leaves an offset in the run");
  if (pulsed_residual > kResidualMax) env.error(what + ": the estimate leaves an offset in the pulsed gates");

  // Records, counters and log
  check_record_plan(env, {{0, &s, kCpiLen, 0, 0}, {1, &s, kCpiLen, 0, 0}, {2, &p, 2, 0, 0}}, what);
  env.expect_eq(what + ": PULSES counter", run.pulses.size() + pulsed.pulses.size(), counter(env, PRT_CNT_PULSES));
  check_log(env, what, fault_entries(joined(run, pulsed)));
}

// One update with DC tracking at shift 4, whose DC_ENABLE clear lands at
// clock g0 + kUpdateLead + landing, disabled within the update
void dc_clear_at_open(Env& env, int landing) {
  const std::string what = "DC_ENABLE cleared at g0 + " + std::to_string(kUpdateLead + landing);
  const Scene s = dc_cw_scene(0xD32);
  env.converter.config.amplitude = 0;
  bring_up(env);
  env.write(PRT_REG_DC_CFG, kShiftOpen);
  env.write(PRT_REG_CTRL, kRunMode);
  const int64_t on = int64_t(env.input.size()) + kQuietClocks;
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    if (clock < on) return;
    for (int l = 0; l < kLanes; ++l) {
      g.lane[size_t(l)].re = int16_t(g.lane[size_t(l)].re + kOffsetRe[l]);
      g.lane[size_t(l)].im = int16_t(g.lane[size_t(l)].im + kOffsetIm[l]);
    }
  };
  env.expect_eq(what + ": CW scene", REASON_OK, uint64_t(env.load_scene(s, desc_address(kDescBase, 2))));
  run_to(env, on);
  env.converter.config.amplitude = kAmplitude;
  run_to(env, on + kSettleOpenClocks);

  // The clear, both valids in the clock two before the landing
  const int64_t enabled = enable(env, kRunMode);
  const int64_t arm = strobe_after(env, enabled, enabled + 20000, 1);
  if (arm < 0) {
    env.error(what + ": no update after the enable");
    return;
  }
  const int64_t first_ref = arm + kInternalRefAfterStrobe;
  const int64_t g0 = first_ref + int64_t(s.gate_delay);
  const int64_t target = g0 + kUpdateLead + landing;
  run_to(env, target - 2);
  const int64_t cleared = write_held(env, PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE, true);
  if (cleared != target) {
    env.error(what + ": stimulus: the clear landed at clock " + std::to_string(cleared) + ", not " +
              std::to_string(target));
  }
  run_to(env, first_ref + kDisableAfterRefClocks);
  const int64_t stopped = write_held(env, PRT_REG_CTRL, kManual);
  if (!wait_idle(env, int64_t(s.pri) + s.coarse_delay + kDrainClocks + 2000)) {
    env.error(what + ": block not idle after the disable");
  }
  env.run(100);
  env.stimulus = nullptr;
  const int64_t end = int64_t(env.input.size());

  // Model, and the same with the clear a clock either side
  TriggerResult run = decide_triggers(levels_between(env, 0, stopped), scene_trigger_config(s, arm));
  env.expect_eq(what + ": updates", 1, run.pulses.size());
  if (run.pulses.size() != 1) return;
  const std::vector<PulsePlay> plays = cw_plays(one_scene(run.pulses, s), kBuild, Mode::BitTrue, stopped);
  const std::vector<DcGate> gates = dc_gates(plays, true);
  auto expected = [&](int64_t clear, bool hold = true) {
    const std::vector<DcSetting> settings = {{0, true, kShiftOpen}, {clear - kUpdateLead, false, kShiftOpen}};
    std::vector<DcGate> spans = gates;
    for (DcGate& g : spans) g.cw = hold;
    return run_sample_path(dc_track(env.input, spans, settings, kBuild), plays, cw_config());
  };
  const SamplePathResult bit = expected(cleared);
  if (env.compare(bit, 0, end, what + ", bit-true")) describe_mismatches(env, bit, 0, end, what);
  expect_markers(env, bit, 0, end, what + ": markers");
  const int64_t earlier = differing_clocks(bit.out, expected(cleared - 1).out, 0, end);
  const int64_t later = differing_clocks(bit.out, expected(cleared + 1).out, 0, end);
  const int64_t seen_at_once = differing_clocks(seen_output(env), expected(cleared, false).out, 0, end);
  std::printf("%s (clock %lld, first gated group %lld): %lld output clocks differ with the clear a clock earlier, "
              "%lld a clock later, %lld of the output seen from the model with the clear taken at once\n",
              what.c_str(), (long long)cleared, (long long)g0, (long long)earlier, (long long)later,
              (long long)seen_at_once);
  if (landing > kOpenLandings[0] && earlier == 0) env.error(what + ": stimulus: a clock earlier looks the same");
  if (landing < 1 && later == 0) env.error(what + ": stimulus: a clock later looks the same");
  check_log(env, what, fault_entries(run));
}

void test_dc_open(Env& env) {
  for (int landing : kOpenLandings) dc_clear_at_open(env, landing);
}

Register r1("cw_dc_write", test_dc_write);
Register r2("cw_dc_open", test_dc_open);

}  // namespace
}  // namespace tb
