// =============================================================================
// tb_steps.cpp : integer-delay steps at the top level
// =============================================================================

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "prt_cw.h"
#include "prt_scene_bt.h"
#include "prt_scene_double.h"
#include "tb_cw_common.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr int      kStepLeadClocks   = 34;
constexpr uint64_t kDescBase         = 0x0200000;
constexpr int      kPulsedFirst      = 4500;
constexpr int      kCwFirst          = 9000;
constexpr double   kTriggerOffsetPs  = 700.0;
constexpr double   kReferenceMps     = 425.0;
constexpr double   kNrmseTarget      = 0.0025;
constexpr int      kRecordDroppedLsb = 128;

// A planned crossing lies at least this far, in instants, from the edge at
// which its index would round the other way
constexpr double kCrossingMargin = 0.04;

// Largest velocity words, 24-bit signed
constexpr int32_t kVelocityMax = (1 << 23) - 1;
constexpr int32_t kVelocityMin = -(1 << 23);

int spc() { return samples_per_clock(kBuild); }
int step_groups() { return kStepSamples / spc(); }
int dmax() { return tap_delay_max(kBuild); }
bool is_w() { return kBuild == Build::W; }

// Delay rate in samples per sample of a range rate under the physical K_delay
double rate_of(double mps) { return 2.0 * mps / kLightSpeed; }

// =============================================================================
// Step plan from double-precision delays
// =============================================================================

// Crossing index and key of a member whose tap delay at local time 0 is
// delay and whose delay rate is alpha, over played samples
struct Crossing {
  bool moving = false;
  int key = 0;
  int index = -1;
  int sigma = 0;
  double margin = 1.0;
  bool in_window = true;
};

Crossing crossing_of(double delay, double alpha, int64_t played) {
  Crossing x;
  const int d0 = int(std::floor(delay));
  const double f = delay - double(d0);
  x.key = d0;
  x.in_window = delay >= 0.0 && d0 <= dmax();
  if (alpha == 0.0) return x;
  x.moving = true;
  x.sigma = alpha > 0.0 ? 1 : -1;
  const double mc = (alpha > 0.0 ? 1.0 - f : f) / std::fabs(alpha);
  if (mc >= double(played)) {
    x.margin = (mc - double(played)) / kStepSamples;
    return x;
  }
  const double u = (mc + double(d0)) / kStepSamples;
  x.index = int(std::floor(u + 0.5));
  x.margin = std::min(0.5 - std::fabs(u - double(x.index)), (double(played) - mc) / kStepSamples);
  if (x.index == 0) x.key = d0 + x.sigma;
  x.in_window = x.in_window && x.key >= 0 && x.key <= dmax();
  return x;
}

struct Step {
  int instant = 0;
  int count = 0;
  int delay = 0;
  bool off = false;
};

// Steps of a tap keyed as x, up to the last instant that is not skipped:
// the first at the crossing index, later ones at the instants nearest each
// further sample of drift
std::vector<Step> steps_of(const Crossing& x, double alpha, int last_instant) {
  std::vector<Step> steps;
  if (x.index < 0 || !x.in_window) return steps;
  const double per_instant = std::fabs(alpha) * kStepSamples;
  int delay = x.key;
  for (int i = std::max(1, x.index); i <= last_instant; ++i) {
    int count = 1;
    if (i != x.index) {
      count = int(std::floor(0.5 + per_instant * (i - x.index))) -
              int(std::floor(0.5 + per_instant * (i - 1 - x.index)));
    }
    if (count == 0) continue;
    int next = delay + x.sigma * count;
    if (next < 0 || next > dmax()) {
      steps.push_back({i, count, next, true});
      break;
    }
    delay = next;
    steps.push_back({i, count, delay, false});
  }
  return steps;
}

// Last instant that is not skipped: pulsed up to the last output group of
// the receive window, CW up to the guard before the earliest next switch
int last_instant_pulsed(const Scene& s) {
  int i = 0;
  while (int64_t(i + 1) * step_groups() < int64_t(s.gate_width) + kWindowClocks) ++i;
  return i;
}

int last_instant_cw(const Scene& s, int offset) {
  const int64_t early = s.update_internal ? 0 : int64_t(s.early);
  int i = 0;
  while (int64_t(i + 1) * step_groups() - offset < int64_t(s.pri) - early - kGuardClocks) ++i;
  return i;
}

struct Member {
  double delay = 0.0;
  double alpha = 0.0;
  Crossing crossing;
  std::vector<Step> steps;
};

struct Plan {
  std::vector<Member> members;
  int steps_up = 0;
  int steps_down = 0;
  int turned_off = 0;
  double margin = 1.0;
};

Plan plan_of(const std::vector<DoublePath>& paths, const Scene& s, int64_t played, int last_instant) {
  Plan plan;
  for (const DoublePath& p : paths) {
    Member m;
    m.delay = p.path.delay - double(spc()) * s.coarse_delay;
    m.alpha = p.path.alpha;
    m.crossing = crossing_of(m.delay, m.alpha, played);
    m.steps = steps_of(m.crossing, m.alpha, last_instant);
    if (m.crossing.moving) plan.margin = std::min(plan.margin, m.crossing.margin);
    for (const Step& step : m.steps) {
      if (step.off) {
        ++plan.turned_off;
      } else if (m.crossing.sigma > 0) {
        ++plan.steps_up;
      } else {
        ++plan.steps_down;
      }
    }
    plan.members.push_back(m);
  }
  return plan;
}

SwerlingRoots unit_roots() {
  SwerlingRoots roots;
  roots.fill(1.0);
  return roots;
}

Plan pulsed_plan(const Scene& s, int64_t index) {
  return plan_of(scene_paths_double(s, kBuild, index, unit_roots()), s, int64_t(spc()) * s.gate_width,
                 last_instant_pulsed(s));
}

std::vector<Plan> cw_plan(const std::vector<CwUpdatePlan>& updates) {
  std::vector<Plan> plans;
  std::vector<int64_t> motion = cw_motion_clocks(updates);
  for (size_t k = 0; k < updates.size(); ++k) {
    const Scene& s = *updates[k].scene;
    plans.push_back(plan_of(scene_paths_double_at(s, kBuild, motion[k], unit_roots()), s,
                            int64_t(spc()) * s.pri, last_instant_cw(s, updates[k].event.offset)));
  }
  return plans;
}

void print_plan(const Plan& plan, const std::string& what) {
  std::printf("%s: %d steps up, %d down, %d taps turned off, smallest margin %.3f instant\n", what.c_str(),
              plan.steps_up, plan.steps_down, plan.turned_off, plan.margin);
  for (size_t j = 0; j < plan.members.size(); ++j) {
    const Member& m = plan.members[j];
    if (!m.crossing.moving || m.crossing.index < 0) continue;
    std::string text;
    for (const Step& step : m.steps) {
      text += " " + std::to_string(step.instant) + (step.off ? ":off" : ":" + std::to_string(step.delay));
    }
    std::printf("  member %zu at %.4f, rate %+.3e: key %d, crossing %d (margin %.3f)%s\n", j, m.delay, m.alpha,
                m.crossing.key, m.crossing.index, m.crossing.margin, text.c_str());
  }
}

void expect_margin(Env& env, const Plan& plan, const std::string& what) {
  if (plan.margin < kCrossingMargin) {
    env.error("stimulus: " + what + " has a crossing within " + std::to_string(plan.margin) +
              " instant of a rounding edge");
  }
}

// The plan against the bit-true set and its step plan: every key that the
// plan keeps in the window is a slot with the same crossing index, and the
// slot steps at the planned instants by the planned counts
void expect_model_plan(Env& env, const Plan& plan, const CoefSet& set, const StepTiming& timing,
                       const std::string& what) {
  const StepPlan model = step_plan(set, kBuild, timing);
  std::set<std::pair<int, int>> planned;
  std::set<std::pair<int, int>> slots;
  int wrong = 0;
  for (const Member& m : plan.members) {
    if (!m.crossing.in_window) continue;
    const std::pair<int, int> key{m.crossing.key, m.crossing.index < 0 ? kCrossNone : m.crossing.index};
    if (!planned.insert(key).second) continue;
    for (int t = 0; t < kTaps; ++t) {
      const Slot& slot = set.slot[size_t(t)];
      if (!slot.valid || slot.delay != key.first || slot.crossing != key.second) continue;
      const std::vector<TapStep>& seen = model.taps[size_t(t)];
      bool same = seen.size() == m.steps.size();
      for (size_t j = 0; same && j < seen.size(); ++j) {
        same = seen[j].instant == m.steps[j].instant && seen[j].count == m.steps[j].count &&
               seen[j].off == m.steps[j].off && (seen[j].off || seen[j].delay == m.steps[j].delay);
      }
      if (!same && wrong++ < 4) {
        std::printf("ERROR %s: slot %d at %d, crossing %d: the model steps %zu times, the plan %zu times\n",
                    what.c_str(), t, slot.delay, slot.crossing, seen.size(), m.steps.size());
      }
    }
  }
  for (const Slot& slot : set.slot) {
    if (slot.valid) slots.insert({slot.delay, slot.crossing});
  }
  if (slots != planned) {
    env.error(what + ": " + std::to_string(slots.size()) + " slot keys in the model, " +
              std::to_string(planned.size()) + " in the plan");
    for (const auto& k : slots) {
      if (!planned.count(k)) std::printf("  model only: delay %d crossing %d\n", k.first, k.second);
    }
    for (const auto& k : planned) {
      if (!slots.count(k)) std::printf("  plan only: delay %d crossing %d\n", k.first, k.second);
    }
  }
  if (wrong) env.error(what + ": " + std::to_string(wrong) + " slots step otherwise than planned");
  if (model.turned_off != plan.turned_off) {
    env.error(what + ": " + std::to_string(model.turned_off) + " members turned off in the model, " +
              std::to_string(plan.turned_off) + " planned");
  }
}

// =============================================================================
// Scenes
// =============================================================================

Scene pulsed_scene(uint32_t id, uint32_t gate_width, uint32_t pri) {
  Scene s = cw_scene(id);
  s.cw_mode = false;
  s.doppler_enable = true;
  s.rate_bin_shift = 0;
  s.gate_delay = 16;
  s.gate_width = gate_width;
  s.pri = pri;
  s.cpi_len = 2;
  return s;
}

Scene stepping_cw_scene(uint32_t id, uint32_t pri) {
  Scene s = cw_scene(id);
  s.doppler_enable = true;
  s.pri = pri;
  s.cpi_len = 4;
  return s;
}

// Fraction of a member whose first crossing falls mc samples after local
// time 0, moving at alpha
double fraction_for(double mc, double alpha) {
  double distance = mc * std::fabs(alpha);
  return alpha > 0.0 ? 1.0 - distance : distance;
}

// =============================================================================
// Stimulus
// =============================================================================

std::complex<double> chirp_value(int64_t n, int64_t period, double span, double amplitude) {
  int64_t u = ((n % period) + period) % period;
  double slope = span / double(period);
  double turns = -0.5 * span * double(u) + 0.5 * slope * double(u) * double(u);
  turns -= std::floor(turns);
  return std::polar(amplitude, 2.0 * M_PI * turns);
}

// A linear chirp over span of the sample rate, repeating every period
// samples of each channel
void chirp_input(Env& env, int64_t period, double span, double amplitude) {
  env.stimulus = [=](int64_t clock, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (int l = 0; l < kLanes; ++l) {
      int64_t n = is_w() ? 4 * clock + l : clock + l * period / 4;
      std::complex<double> v = chirp_value(n, period, span, amplitude);
      g.lane[size_t(l)] = {int16_t(std::lround(v.real())), int16_t(std::lround(v.imag()))};
    }
  };
}

// =============================================================================
// Runs and checks
// =============================================================================

int load(Env& env, const Scene& s, int slot) { return env.load_scene(s, desc_address(kDescBase, slot)); }

// Pulsed run of scene a, or of a for its first CPI and b after it, from
// reset; returns the plan of every pulse
std::vector<PlanPulse> run_pulsed(Env& env, const Scene& a, const Scene* b, int pulses, const std::string& what) {
  bring_up(env);
  env.expect_eq(what + ": scene", REASON_OK, uint64_t(load(env, a, 0)));
  const int64_t first = enable(env) + kPulsedFirst;
  for (int k = 0; k < pulses; ++k) env.trigger.at_cycle(first + int64_t(k) * a.pri, kTriggerOffsetPs, 6);
  if (b) {
    run_to(env, first + 200);
    env.expect_eq(what + ": second scene", REASON_OK, uint64_t(load(env, *b, 1)));
  }
  const int64_t last = first + int64_t(pulses - 1) * a.pri;
  run_to(env, last + 1000);
  const int64_t stopped = disable(env);
  run_to(env, last + a.gate_delay + a.gate_width + a.coarse_delay + kWindowClocks + 3000);

  TriggerResult r = decide_triggers(levels_between(env, 0, stopped), scene_trigger_config(a, first));
  env.expect_eq(what + ": pulses", uint64_t(pulses), r.pulses.size());
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    bool second = b && e.pulse >= a.cpi_len;
    p.scene = second ? b : &a;
    p.scene_index = second ? int64_t(e.pulse - a.cpi_len) : int64_t(e.pulse);
    plan.push_back(p);
  }
  return plan;
}

// Output against the double model over [from, to), all lanes
double window_nrmse(const Env& env, const SamplePathResult& dbl, int64_t from, int64_t to) {
  std::vector<std::complex<double>> reference;
  std::vector<std::complex<double>> seen;
  to = std::min<int64_t>(to, std::min<int64_t>(int64_t(env.output.size()), int64_t(dbl.out_double.size())));
  for (int64_t m = from; m < to; ++m) {
    for (int l = 0; l < kLanes; ++l) {
      reference.push_back(dbl.out_double[size_t(m)][size_t(l)]);
      const Cplx16& y = env.output[size_t(m)].dac.lane[size_t(l)];
      seen.push_back({double(y.re), double(y.im)});
    }
  }
  return reference.empty() ? 0.0 : nrmse(reference, seen);
}

double model_nrmse(const SamplePathResult& bit, const SamplePathResult& dbl, int64_t from, int64_t to) {
  std::vector<std::complex<double>> reference;
  std::vector<std::complex<double>> seen;
  to = std::min<int64_t>(to, std::min<int64_t>(int64_t(bit.out.size()), int64_t(dbl.out_double.size())));
  for (int64_t m = from; m < to; ++m) {
    for (int l = 0; l < kLanes; ++l) {
      reference.push_back(dbl.out_double[size_t(m)][size_t(l)]);
      const Cplx16& y = bit.out[size_t(m)].lane[size_t(l)];
      seen.push_back({double(y.re), double(y.im)});
    }
  }
  return reference.empty() ? 0.0 : nrmse(reference, seen);
}

// NRMSE of every played pulse or update against the double model, between
// one marker and the next; returns the worst and errors above limit when
// limit is positive
double nrmse_by_marker(Env& env, const SamplePathResult& bit, const SamplePathResult& dbl, int64_t end, double limit,
                       const std::string& what) {
  double worst = 0.0;
  for (size_t k = 0; k < dbl.marker_clocks.size(); ++k) {
    int64_t from = dbl.marker_clocks[k];
    int64_t to = k + 1 < dbl.marker_clocks.size() ? dbl.marker_clocks[k + 1] : end;
    if (to > end) break;
    double seen = window_nrmse(env, dbl, from, to);
    double model = model_nrmse(bit, dbl, from, to);
    std::printf("%s %zu: NRMSE %.4f %% against the double model, bit-true model %.4f %% (target at most %.2f %%)\n",
                what.c_str(), k, 100.0 * seen, 100.0 * model, 100.0 * kNrmseTarget);
    worst = std::max(worst, seen);
    if (limit > 0.0 && !(seen <= limit)) env.error(what + " " + std::to_string(k) + ": NRMSE above 0.25 %");
  }
  return worst;
}

SamplePathResult check_pulsed_bit_true(Env& env, const std::vector<PlanPulse>& plan, const std::string& what) {
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), what + ", bit-true");
  if (bit.saturated_clocks) env.error("stimulus: the bit-true output of " + what + " saturates");
  return bit;
}

SamplePathResult pulsed_double(const Env& env, const std::vector<PlanPulse>& plan) {
  PathSetting kept;
  kept.kept_from_bit_true = true;
  return expected_output(env.input, plan, Mode::Double, kUnity, kept);
}

int valid_slots(const CoefSet& set) {
  int n = 0;
  for (const Slot& s : set.slot) n += s.valid;
  return n;
}

// Bit-true set of a pulse of the plan, computed in order from the first
BtSet pulsed_set(const std::vector<PlanPulse>& plan, size_t pulse) {
  SceneBitTrue model(kBuild);
  BtSet set;
  for (size_t k = 0; k <= pulse && k < plan.size(); ++k) {
    PulseCommand command;
    command.pulse = plan[k].event.pulse & 0xFFFF;
    command.cpi_first = plan[k].event.cpi_first;
    command.scene_first = plan[k].scene_index == 0;
    set = model.compute(*plan[k].scene, command);
  }
  return set;
}

// CW run of one scene from reset with triggers at the given offsets from
// their predicted clocks; the last update runs for tail clocks, half a PRI
// unless given
std::vector<CwUpdatePlan> run_cw(Env& env, const Scene& s, const std::vector<int>& offsets, uint32_t trig_cfg,
                                 int64_t* end, const std::string& what, int64_t tail = -1) {
  bring_up(env, trig_cfg);
  env.expect_eq(what + ": CW scene", REASON_OK, uint64_t(load(env, s, 0)));
  const int64_t first = enable(env) + kCwFirst;
  int64_t clock = first;
  int64_t last = first;
  for (size_t k = 0; k <= offsets.size(); ++k) {
    int e = k < offsets.size() ? offsets[k] : 0;
    clock += k ? int64_t(s.pri) + e : 0;
    env.trigger.at_cycle(clock, 600.0, 6);
    if (k + 1 == offsets.size()) last = clock;
  }
  run_to(env, last + (tail < 0 ? int64_t(s.pri) / 2 : tail));
  *end = int64_t(env.input.size());
  TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
  env.expect_eq(what + ": updates", uint64_t(offsets.size()), triggers.pulses.size());
  for (size_t k = 0; k < triggers.pulses.size() && k < offsets.size(); ++k) {
    if (triggers.pulses[k].offset != offsets[k]) env.error("stimulus: offset of update " + std::to_string(k));
  }
  return one_scene(triggers.pulses, s);
}

SamplePathResult cw_bit_true(Env& env, const std::vector<CwUpdatePlan>& updates, int64_t drain, int64_t to,
                             const std::string& what) {
  SamplePathResult bit = run_sample_path(env.input, cw_plays(updates, kBuild, Mode::BitTrue, drain), cw_config());
  if (env.compare(bit, 0, to, what + ", bit-true")) describe_mismatches(env, bit, 0, to, what);
  return bit;
}

// Motion clocks of planned updates, for placing fractions ahead of a run
std::vector<int64_t> planned_motion(const Scene& s, const std::vector<int>& offsets) {
  std::vector<PulseEvent> events(offsets.size());
  for (size_t k = 0; k < offsets.size(); ++k) events[k].offset = offsets[k];
  return cw_motion_clocks(one_scene(events, s));
}

// Plans of every pulse or update against the bit-true sets
void expect_pulsed_model(Env& env, const std::vector<PlanPulse>& pulses, const std::string& what) {
  SceneBitTrue model(kBuild);
  for (size_t k = 0; k < pulses.size(); ++k) {
    PulseCommand command;
    command.pulse = pulses[k].event.pulse & 0xFFFF;
    command.cpi_first = pulses[k].event.cpi_first;
    command.scene_first = pulses[k].scene_index == 0;
    const Scene& s = *pulses[k].scene;
    BtSet set = model.compute(s, command);
    expect_model_plan(env, pulsed_plan(s, pulses[k].scene_index), set.set, step_timing(s),
                      what + ", pulse " + std::to_string(k));
  }
}

void expect_cw_model(Env& env, const std::vector<CwUpdatePlan>& updates, const std::vector<Plan>& plans,
                     int64_t drain, const std::string& what) {
  std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue, drain);
  for (size_t k = 0; k < plays.size() && k < plans.size(); ++k) {
    expect_model_plan(env, plans[k], plays[k].set, cw_step_timing(plays[k]), what + ", update " + std::to_string(k));
  }
}

uint64_t record_dropped(const Record& r) { return record_field(r, kRecordDroppedLsb, 16); }

// =============================================================================
// Every tap stepping up at one instant and every tap down at the next
// =============================================================================

// Scene A holds 32 receding members that all cross at instant 1 of its
// second pulse, and scene B, swapped in at the next CPI, 32 closing members
// that all cross at instant 1 of its first pulse. Each member has a slot of
// its own at its own delay.
void test_all_taps(Env& env) {
  const uint32_t gate = is_w() ? 6000 : 17500;
  const uint32_t pri = is_w() ? 8400 : 19800;
  Scene a = pulsed_scene(0x5A1, gate, pri);
  Scene b = pulsed_scene(0x5B1, gate, pri);
  const double alpha = rate_of(kReferenceMps);
  const double drift = alpha * spc() * pri;
  for (int t = 0; t < kTaps; ++t) {
    const int d = is_w() ? 150 + 250 * t : 40 + 62 * t;
    const double mc = is_w() ? 16384.0 - d : 14000.0;
    add_target(a, d + fraction_for(mc, alpha) - drift, 0.025, kReferenceMps);
    add_target(b, d + fraction_for(mc, -alpha), 0.025, -kReferenceMps);
  }

  Plan up = pulsed_plan(a, 1);
  Plan down = pulsed_plan(b, 0);
  print_plan(up, "scene A, second pulse");
  print_plan(down, "scene B, first pulse");
  expect_margin(env, up, "scene A");
  expect_margin(env, down, "scene B");
  auto every_tap_at_one = [&](const Plan& plan, int sigma, const std::string& what) {
    int count = 0;
    for (const Member& m : plan.members) {
      count += m.steps.size() == 1 && m.steps[0].instant == 1 && !m.steps[0].off && m.crossing.sigma == sigma;
    }
    env.expect_eq("stimulus: " + what + " members stepping at instant 1", uint64_t(kTaps), uint64_t(count));
  };
  every_tap_at_one(up, 1, "scene A");
  every_tap_at_one(down, -1, "scene B");
  env.expect_eq("stimulus: steps in the first pulse of scene A", 0,
                uint64_t(pulsed_plan(a, 0).steps_up + pulsed_plan(a, 0).steps_down));

  const std::string what = "every tap stepping";
  std::vector<PlanPulse> plan = run_pulsed(env, a, &b, 4, what);
  for (size_t k = 0; k < plan.size(); ++k) {
    env.expect_eq("stimulus: slots of pulse " + std::to_string(k), uint64_t(kTaps),
                  uint64_t(valid_slots(pulsed_set(plan, k).set)));
  }
  expect_pulsed_model(env, plan, what);
  SamplePathResult bit = check_pulsed_bit_true(env, plan, what);
  nrmse_by_marker(env, bit, pulsed_double(env, plan), int64_t(env.output.size()), 0.0, what + ", pulse");
}

// =============================================================================
// One delay and rate bin with different crossing indices
// =============================================================================

// Three members per delay, of one velocity and so of one rate bin, whose
// fractions give two crossing indices in the pattern x, y, x. With an odd
// count per delay both pairings of the amplitude unit put two different
// keys of one delay into one clock and into consecutive clocks.
void test_same_key(Env& env) {
  const uint32_t gate = is_w() ? 10000 : 17500;
  const uint32_t pri = is_w() ? 12400 : 19800;
  Scene s = pulsed_scene(0x5C2, gate, pri);
  const double played = double(spc()) * gate;
  const double alpha = rate_of(kReferenceMps);
  // Place of the crossing on the u axis in instants, or -1 for none; a
  // member of index 0 is placed one sample off so that its key is d
  const std::vector<std::vector<double>> patterns =
      is_w() ? std::vector<std::vector<double>>{{1.0, 2.0, 1.2}, {2.0, -1.0, 1.8}}
             : std::vector<std::vector<double>>{{1.0, -1.0, 0.8}, {1.0, 0.2, 0.85}};
  std::set<std::pair<int, int>> keys;
  for (int k = 0; k < 6; ++k) {
    const int d = is_w() ? 500 + 1200 * k : 200 + 300 * k;
    const double speed = k % 2 == 0 ? kReferenceMps : -kReferenceMps;
    const double rate = k % 2 == 0 ? alpha : -alpha;
    for (double place : patterns[size_t(k % 2)]) {
      int d0 = d;
      double mc = 1.5 * played;
      if (place >= 0.0) {
        if (place < 0.5) d0 = d - (rate > 0 ? 1 : -1);
        mc = place * kStepSamples - d0;
      }
      add_target(s, d0 + fraction_for(mc, rate), 0.03, speed);
    }
  }

  Plan plan = pulsed_plan(s, 0);
  print_plan(plan, "same delay and bin");
  expect_margin(env, plan, "same delay and bin");
  for (const Member& m : plan.members) keys.insert({m.crossing.key, m.crossing.index});
  env.expect_eq("stimulus: distinct keys", 12, keys.size());

  const std::string what = "one delay and bin, different crossings";
  std::vector<PlanPulse> pulses = run_pulsed(env, s, nullptr, 2, what);
  BtSet set = pulsed_set(pulses, 0);
  env.expect_eq("stimulus: slots of the first pulse", 12, uint64_t(valid_slots(set.set)));
  env.expect_eq("stimulus: dropped in the first pulse", 0, uint64_t(set.counts.dropped));
  expect_pulsed_model(env, pulses, what);
  SamplePathResult bit = check_pulsed_bit_true(env, pulses, what);
  nrmse_by_marker(env, bit, pulsed_double(env, pulses), int64_t(env.output.size()), 0.0, what + ", pulse");
}

// =============================================================================
// Members keyed one sample on from the start
// =============================================================================

// Receding and closing members whose first crossing lies within half a step
// interval of local time 0, so they are keyed at d + 1 and d - 1; one at the
// key of another still member, and ones whose key leaves the window. The
// gate of 2,000 (W) or 4,000 (M) clocks holds every first crossing and no
// instant.
void test_keyed_start(Env& env) {
  Scene s = is_w() ? pulsed_scene(0x5C3, 2000, 4400) : pulsed_scene(0x5C3, 4000, 6400);
  s.cpi_len = 3;
  const double alpha = rate_of(kReferenceMps);
  struct Keyed {
    double delay;
    double mc;
    int sigma;
  };
  std::vector<Keyed> members = {{100, 3000, 1}, {1500, 2000, 1}, {is_w() ? 3000.0 : 1200.0, 1000, 1},
                                {1, 1500, -1},  {700, 2500, -1}, {is_w() ? 5000.0 : 1800.0, 1000, -1},
                                {0, 800, -1}};
  int outside = 1;
  if (!is_w()) {
    members.push_back({double(dmax()), 800, 1});
    ++outside;
  }
  for (const Keyed& k : members) {
    add_target(s, k.delay + fraction_for(k.mc, k.sigma * alpha), 0.05, k.sigma * kReferenceMps);
  }
  add_target(s, 101.5, 0.05, 0.0);

  Plan plan = pulsed_plan(s, 0);
  print_plan(plan, "keyed from the start");
  expect_margin(env, plan, "keyed from the start");
  int keyed = 0;
  int dropped = 0;
  for (const Member& m : plan.members) {
    keyed += m.crossing.index == 0 && m.crossing.in_window;
    dropped += m.crossing.index == 0 && !m.crossing.in_window;
  }
  env.expect_eq("stimulus: members keyed one sample on", uint64_t(members.size() - size_t(outside)), uint64_t(keyed));
  env.expect_eq("stimulus: keys outside the window", uint64_t(outside), uint64_t(dropped));

  const std::string what = "keyed from the start";
  const int pulses = 3;
  std::vector<PlanPulse> plan_pulses = run_pulsed(env, s, nullptr, pulses, what);
  uint64_t expected = 0;
  for (size_t k = 0; k < plan_pulses.size(); ++k) expected += uint64_t(pulsed_set(plan_pulses, k).counts.dropped);
  env.expect_eq("stimulus: dropped by the model in the CPI", uint64_t(outside * pulses), expected);
  expect_pulsed_model(env, plan_pulses, what);
  SamplePathResult bit = check_pulsed_bit_true(env, plan_pulses, what);
  nrmse_by_marker(env, bit, pulsed_double(env, plan_pulses), int64_t(env.output.size()), 0.0, what + ", pulse");
  env.run(100);
  const Record* r = find_record(env, 0);
  if (!r) {
    env.error(what + ": no record of CPI 0");
  } else {
    env.expect_eq(what + ": record dropped", expected, record_dropped(*r));
  }
}

// =============================================================================
// Design review S1: a transformed base at 0.9 of full scale
// =============================================================================

// W: CW, PRI 38,400, d = 1,000, f = 0.57, 0.9 of full scale, receding at
// 425 m/s, crossing index 9. M has no such case at 425 m/s within a PRI, so
// it takes f = 0.87 at 600 m/s, crossing index 2, where 2W0 + W1 is 1.02 of
// full scale.
void test_s1(Env& env) {
  Scene s = stepping_cw_scene(0x5D1, kPriMax);
  const double speed = is_w() ? kReferenceMps : 600.0;
  add_target(s, is_w() ? 1000.57 : 1000.87, 0.9, speed);
  // White input, as the full-range CW lines take it: the NRMSE divides by
  // the range of the echo's magnitude, which a chirp of constant envelope
  // leaves near zero once the echo has started
  env.converter.config.amplitude = 20000;
  const std::string what = "S1 base at 0.9 of full scale";
  int64_t end = 0;
  std::vector<CwUpdatePlan> updates = run_cw(env, s, {0, 0, 0}, kTrigDefault, &end, what, 2000);
  std::vector<Plan> plans = cw_plan(updates);
  print_plan(plans[0], what + ", update 0");
  expect_margin(env, plans[0], what);
  const int crossing = is_w() ? 9 : 2;
  if (plans[0].members.empty() || plans[0].members[0].crossing.index != crossing ||
      plans[0].members[0].steps.empty() || plans[0].members[0].steps[0].instant != crossing) {
    env.error("stimulus: " + what + " does not step at instant " + std::to_string(crossing));
  }
  expect_cw_model(env, updates, plans, kGateOpen, what);
  SamplePathResult bit = cw_bit_true(env, updates, kGateOpen, end, what);
  SamplePathResult dbl = run_sample_path(env.input, cw_plays(updates, kBuild, Mode::Double), cw_config(Mode::Double));
  nrmse_by_marker(env, bit, dbl, end, kNrmseTarget, what + ", update");
  env.expect_eq(what + ": COEF_SAT counter", 0, counter(env, PRT_CNT_COEF_SAT));
}

// =============================================================================
// Design review S2: steps with trigger offsets at the accept window's edges
// =============================================================================

// Fast members whose fractions are placed, through the planned motion, to
// cross in updates whose triggers came at the early or the late edge. In W
// some crossings fall on an instant that the early trigger moves past the
// skip bound.
void test_s2(Env& env) {
  const uint32_t pri = is_w() ? 9000 : 17300;
  Scene s = stepping_cw_scene(0x5D2, pri);
  s.early = kEarlyMax;
  s.late = kLateMax;
  s.coarse_delay = 50;
  const int count = is_w() ? 9 : 6;
  const int pattern[] = {0, -384, 16, 0, 16, -384};
  std::vector<int> offsets;
  for (int k = 0; k < count; ++k) offsets.push_back(k ? pattern[k % 6] : 0);
  std::vector<int64_t> motion = planned_motion(s, offsets);

  struct Crosser {
    int update;
    int index;
    int sigma;
  };
  const std::vector<Crosser> crossers =
      is_w() ? std::vector<Crosser>{{1, 1, 1}, {2, 2, -1}, {4, 1, 1}, {5, 2, -1}, {7, 1, -1}, {8, 2, 1}}
             : std::vector<Crosser>{{1, 1, 1}, {2, 1, -1}, {4, 1, 1}, {5, 1, -1}, {3, 1, -1}};
  const double alpha = rate_of(kReferenceMps);
  const int64_t spacing = impulse_spacing();
  const double far = is_w() ? 7000.0 : 1750.0;
  const size_t n = crossers.size();
  for (size_t j = 0; j < n; ++j) {
    const Crosser& c = crossers[j];
    int64_t base = int64_t(spc()) * s.coarse_delay + int64_t(120 + far * double(j) / double(n));
    int64_t want = int64_t(j) * spacing / int64_t(n) + spacing / 8;
    base += ((want - base % spacing) % spacing + spacing) % spacing;
    const int d = int(base - int64_t(spc()) * s.coarse_delay);
    const double rate = c.sigma * alpha;
    const double at_update = d + fraction_for(double(c.index) * kStepSamples - d, rate);
    const double programmed = double(spc()) * s.coarse_delay + at_update - rate * spc() * motion[size_t(c.update)];
    add_target(s, programmed, 0.25, c.sigma * kReferenceMps);
  }

  impulse_stimulus(env, spacing, 20000);
  const std::string what = "S2 offsets at the window edges";
  int64_t end = 0;
  std::vector<CwUpdatePlan> updates = run_cw(env, s, offsets, kTrigDefault, &end, what);
  std::vector<Plan> plans = cw_plan(updates);
  int early_steps = 0;
  int late_steps = 0;
  int skipped = 0;
  for (size_t k = 0; k < plans.size(); ++k) {
    const int e = updates[k].event.offset;
    print_plan(plans[k], what + ", update " + std::to_string(k) + " offset " + std::to_string(e));
    expect_margin(env, plans[k], what);
    const int steps = plans[k].steps_up + plans[k].steps_down;
    early_steps += e == -int(kEarlyMax) ? steps : 0;
    late_steps += e == kLateMax ? steps : 0;
    for (const Member& m : plans[k].members) {
      skipped += m.crossing.index > last_instant_cw(s, e) && m.crossing.in_window;
    }
  }
  std::printf("%s: %d steps after early triggers, %d after late ones, %d crossings past the bound\n", what.c_str(),
              early_steps, late_steps, skipped);
  if (early_steps == 0 || late_steps == 0) env.error("stimulus: no step after an early or a late trigger");
  // Build M has no instant that an early trigger moves past the bound
  if (is_w() && skipped == 0) env.error("stimulus: no crossing past the bound");
  expect_cw_model(env, updates, plans, kGateOpen, what);

  SamplePathResult bit = cw_bit_true(env, updates, kGateOpen, end, what);
  SamplePathResult dbl = run_sample_path(env.input, cw_plays(updates, kBuild, Mode::Double), cw_config(Mode::Double));
  const int64_t from = bit.marker_clocks.empty() ? 0 : bit.marker_clocks.front();
  check_echo_phase(env, port_output(env), s, dbl, bit, from, end, what + " against the double model");
  check_echo_phase(env, bit.out, s, dbl, bit, from, end, "bit-true model of " + what + " against the double model",
                   false);
  env.stimulus = nullptr;
}

// =============================================================================
// Design review S3: a pulsed scene after a CW run, a still copy that steps
// =============================================================================

// A CW run with moving members leaves a CW value in the pending register of
// tap 0. The pulsed scene after the drain puts a slow member of zero
// amplitude in slot 0, which crosses at a late instant of a long gate, and
// still members in the other slots, so its copy holds no rate moment.
void test_s3(Env& env) {
  Scene c = stepping_cw_scene(0x5D3, 3840);
  c.coarse_delay = 40;
  const double base = double(spc()) * c.coarse_delay;
  add_target(c, base + 100.25, 0.2, 300.0);
  add_target(c, base + (is_w() ? 3000.5 : 900.5), 0.2, -kReferenceMps);
  add_target(c, base + (is_w() ? 7000.75 : 1800.75), 0.2, kReferenceMps);

  const uint32_t gate = is_w() ? 24000 : 32000;
  Scene p = pulsed_scene(0x5D4, gate, is_w() ? 26400 : 34400);
  const double slow = 10.0;
  const int instant = is_w() ? 5 : 2;
  const int d = 2000;
  add_target(p, d + fraction_for(double(instant) * kStepSamples - d, rate_of(slow)), 0.2, slow);
  p.scat[0].rcs_amp = 0;
  for (int t = 0; t < 8; ++t) add_target(p, (is_w() ? 300.25 : 80.25) + (is_w() ? 900 : 220) * t, 0.05, 0.0);

  Plan plan = pulsed_plan(p, 0);
  print_plan(plan, "pulsed scene after the CW run");
  expect_margin(env, plan, "pulsed scene");
  if (plan.members.empty() || plan.members[0].steps.empty() || plan.members[0].steps[0].instant != instant) {
    env.error("stimulus: the slow member does not step at instant " + std::to_string(instant));
  }
  SceneBitTrue model(kBuild);
  PulseCommand command;
  command.cpi_first = true;
  command.scene_first = true;
  BtSet set = model.compute(p, command);
  expect_model_plan(env, plan, set.set, step_timing(p), "pulsed scene after the CW run");
  const Slot& zero = set.set.slot[0];
  std::printf("pulsed scene: %d slots, slot 0 at delay %d, valid %d, W0 (%d,%d), W1 (%d,%d)\n", valid_slots(set.set),
              zero.delay, zero.valid, zero.w0[0].re, zero.w0[0].im, zero.w1[0].re, zero.w1[0].im);
  env.expect_eq("stimulus: slots of the pulsed scene", 9, uint64_t(valid_slots(set.set)));
  env.expect_eq("stimulus: slot 0 of zero amplitude", 0,
                uint64_t(std::abs(zero.w0[0].re) + std::abs(zero.w0[0].im) + std::abs(zero.w1[0].re) +
                         std::abs(zero.w1[0].im)));

  const std::string what = "S3 pulsed after CW";
  bring_up(env);
  env.expect_eq(what + ": CW scene", REASON_OK, uint64_t(load(env, c, 0)));
  const int64_t first = enable(env) + kCwFirst;
  const int updates_count = 4;
  for (int k = 0; k < updates_count; ++k) env.trigger.at_cycle(first + int64_t(k) * c.pri, 700.0, 6);
  run_to(env, first + int64_t(updates_count - 1) * c.pri + int64_t(c.pri) / 3);
  const int64_t stopped = disable(env);
  if (!wait_idle(env, int64_t(c.pri) + c.coarse_delay + kDrainClocks + 2000)) env.error(what + ": not idle");
  const int64_t idle = int64_t(env.input.size());
  TriggerResult triggers = decide_triggers(levels_between(env, 0, stopped), scene_trigger_config(c, first));
  env.expect_eq(what + ": CW updates", uint64_t(updates_count), triggers.pulses.size());
  cw_bit_true(env, one_scene(triggers.pulses, c), stopped, idle, what + ", CW run");

  env.expect_eq(what + ": pulsed scene", REASON_OK, uint64_t(load(env, p, 1)));
  const int64_t from = enable(env);
  const int64_t pulsed_first = from + kPulsedFirst;
  env.trigger.at_cycle(pulsed_first, kTriggerOffsetPs, 6);
  env.trigger.at_cycle(pulsed_first + p.pri, kTriggerOffsetPs, 6);
  run_to(env, pulsed_first + p.pri + 1000);
  const int64_t pulsed_stop = disable(env);
  run_to(env, pulsed_first + p.pri + p.gate_width + kWindowClocks + 3000);
  TriggerConfig config = scene_trigger_config(p, pulsed_first);
  config.first_pulse = triggers.pulses.back().pulse + 1;
  config.first_cpi = triggers.pulses.back().cpi + 1;
  TriggerResult pulsed = decide_triggers(levels_between(env, from, pulsed_stop), config);
  env.expect_eq(what + ": pulses", 2, pulsed.pulses.size());
  std::vector<PlanPulse> pulses;
  for (size_t k = 0; k < pulsed.pulses.size(); ++k) {
    PlanPulse q;
    q.event = pulsed.pulses[k];
    q.scene = &p;
    q.scene_index = int64_t(k);
    pulses.push_back(q);
  }
  SamplePathResult bit = expected_output(env.input, pulses, Mode::BitTrue, kUnity);
  env.compare(bit, from + kLatencyClocks, int64_t(env.output.size()), what + ", pulsed scene, bit-true");
}

// =============================================================================
// Design review S4: the largest delay rate of the formats
// =============================================================================

// K_delay at its largest and the velocity words at their ends, with the
// platform moving against the targets along the diagonal: a receding and a
// closing member that step at every instant, by more than one sample
void test_s4(Env& env) {
  const uint32_t gate = is_w() ? 20000 : 36000;
  Scene s = pulsed_scene(0x5D5, gate, is_w() ? 22400 : kPriMax);
  s.k_delay = (uint64_t(1) << 40) - 1;
  s.platform_vx = kVelocityMin;
  s.platform_vy = kVelocityMin;
  const double level = 0.3;
  const double lsb = std::ldexp(1.0, 20);
  auto need = [&](double programmed) {
    const double metres = range_for(s, programmed);
    return level * metres * metres * 131072.0 / std::ldexp(1.0, 27);
  };
  const double near_delay = is_w() ? 1500.3 : 600.3;
  const double far_delay = is_w() ? 6500.6 : 1400.6;
  s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::ceil(need(far_delay) / 0.99))));
  auto diagonal = [&](double programmed, int sign) {
    const int64_t xy = std::llround(sign * range_for(s, programmed) / std::sqrt(2.0) * lsb);
    const double product = need(programmed) / s.amp_scale;
    int t = int(s.targets);
    s.targets = uint32_t(t + 1);
    s.target[t].x = xy;
    s.target[t].y = xy;
    s.target[t].vx = kVelocityMax;
    s.target[t].vy = kVelocityMax;
    s.target[t].scatterers = 1;
    s.target[t].rcs_amp = uint32_t(std::max(2.0, std::min(65535.0, std::round(product * 65536.0))));
    s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
    s.scat[t * kMaxScatterers].paths = 1;
  };
  diagonal(near_delay, 1);
  diagonal(far_delay, -1);

  Plan plan = pulsed_plan(s, 0);
  print_plan(plan, "largest rate");
  expect_margin(env, plan, "largest rate");
  int largest = 0;
  int instants = 0;
  for (const Member& m : plan.members) {
    for (const Step& step : m.steps) largest = std::max(largest, step.count);
    instants = std::max<int>(instants, int(m.steps.size()));
    std::printf("largest rate: member at %.3f, %.4e sample per sample, %.3f samples per instant\n", m.delay, m.alpha,
                std::fabs(m.alpha) * kStepSamples);
  }
  if (largest < 2) env.error("stimulus: no step of more than one sample");
  if (instants < (is_w() ? 4 : 2)) env.error("stimulus: too few instants with a step");

  chirp_input(env, 8192, 0.6, 12000.0);
  const std::string what = "largest rate";
  std::vector<PlanPulse> pulses = run_pulsed(env, s, nullptr, 2, what);
  expect_pulsed_model(env, pulses, what);
  SamplePathResult bit = check_pulsed_bit_true(env, pulses, what);
  double worst =
      nrmse_by_marker(env, bit, pulsed_double(env, pulses), int64_t(env.output.size()), 0.0, what + ", pulse");
  std::printf("largest rate: worst NRMSE %.4f %% against the double model, listed against the target of %.2f %%\n",
              100.0 * worst, 100.0 * kNrmseTarget);
  env.stimulus = nullptr;
}

// =============================================================================
// Design review S5: steps that leave the window
// =============================================================================

// Closing and receding members at both edges of the window: at d = 0 one
// closing member leaves at its step and one receding member steps up, at
// DMAX one receding member leaves and one closing member steps down. Every
// update is a CPI, so each record holds the turned-off members of its update
// and the members that the grouper dropped.
void test_s5(Env& env) {
  Scene s = stepping_cw_scene(0x5D6, kPriMax);
  s.cpi_len = 1;
  const double alpha = rate_of(kReferenceMps);
  const double top = dmax();
  if (is_w()) {
    add_target(s, 0.40, 0.2, -kReferenceMps);
    add_target(s, 0.0 + fraction_for(3.0 * kStepSamples, alpha), 0.2, kReferenceMps);
    add_target(s, top + 0.80, 0.2, kReferenceMps);
    add_target(s, top + fraction_for(4.0 * kStepSamples - top, -alpha), 0.2, -kReferenceMps);
  } else {
    add_target(s, 0.0 + fraction_for(30000.0, -alpha), 0.2, -kReferenceMps);
    add_target(s, 0.0 + fraction_for(16000.0, alpha), 0.2, kReferenceMps);
    add_target(s, top + fraction_for(kStepSamples - top, alpha), 0.2, kReferenceMps);
    add_target(s, top + fraction_for(30000.0 - top, -alpha), 0.2, -kReferenceMps);
  }

  const std::string what = "S5 steps out of the window";
  int64_t end = 0;
  const int64_t record_wait = int64_t(s.gate_delay) + s.coarse_delay + kLatencyClocks + 500;
  std::vector<CwUpdatePlan> updates = run_cw(env, s, {0, 0, 0}, kTrigDefault, &end, what, record_wait);
  std::vector<Plan> plans = cw_plan(updates);
  for (size_t k = 0; k < plans.size(); ++k) {
    print_plan(plans[k], what + ", update " + std::to_string(k));
    expect_margin(env, plans[k], what);
  }
  env.expect_eq("stimulus: members turned off in update 0", 2, uint64_t(plans[0].turned_off));
  env.expect_eq("stimulus: members stepping in update 0", 2, uint64_t(plans[0].steps_up + plans[0].steps_down));

  expect_cw_model(env, updates, plans, kGateOpen, what);
  std::vector<CwPlaySet> sets;
  cw_plays(updates, kBuild, Mode::BitTrue, kGateOpen, &sets);
  SamplePathResult bit = cw_bit_true(env, updates, kGateOpen, end, what);
  for (uint32_t cpi = 0; cpi + 1 < updates.size(); ++cpi) {
    const auto found = bit.turned_off.find(updates[cpi].event.pulse);
    const int off = found == bit.turned_off.end() ? 0 : found->second;
    const uint64_t expected = uint64_t(sets[cpi].set.counts.dropped) + uint64_t(off);
    std::printf("%s: CPI %u, %d dropped by the grouper, %d turned off in the model and %d in the plan\n",
                what.c_str(), cpi, sets[cpi].set.counts.dropped, off, plans[cpi].turned_off);
    const Record* r = find_record(env, cpi);
    if (!r) {
      env.error(what + ": no record of CPI " + std::to_string(cpi));
      continue;
    }
    env.expect_eq(what + ": record dropped of CPI " + std::to_string(cpi), expected, record_dropped(*r));
  }
  // One DROPPED event for every set with a dropped contribution and one for
  // every played update with a turned-off member; the last update's report
  // has not come yet. A set finished ahead of its update may add one.
  uint64_t events = 0;
  for (size_t k = 0; k < updates.size(); ++k) {
    const auto found = bit.turned_off.find(updates[k].event.pulse);
    events += sets[k].set.counts.dropped > 0;
    events += k + 1 < updates.size() && found != bit.turned_off.end() && found->second > 0;
  }
  const uint64_t seen = counter(env, PRT_CNT_DROPPED);
  std::printf("%s: DROPPED counter %llu, %llu events expected\n", what.c_str(), (unsigned long long)seen,
              (unsigned long long)events);
  if (seen < events || seen > events + 1) env.error(what + ": DROPPED counter outside the expected events");
  env.expect_eq(what + ": dropped by the grouper in update 1", 2, uint64_t(sets[1].set.counts.dropped));
}

// =============================================================================
// Skip bound before a CW switch
// =============================================================================

// Members cross at instant 1 of updates whose next trigger comes at the
// early edge, with the PRI one clock inside and at the skip bound
void skip_case(Env& env, bool inside) {
  const int early = 16;
  const uint32_t pri = uint32_t(step_groups() + early + kGuardClocks + (inside ? 1 : 0));
  Scene s = stepping_cw_scene(inside ? 0x5E1 : 0x5E2, pri);
  s.early = uint32_t(early);
  const int count = is_w() ? 6 : 4;
  std::vector<int> offsets;
  for (int k = 0; k < count; ++k) offsets.push_back(k % 2 == 0 && k > 0 ? -early : 0);
  std::vector<int64_t> motion = planned_motion(s, offsets);
  const double alpha = rate_of(kReferenceMps);
  std::vector<int> crossing_updates = is_w() ? std::vector<int>{1, 3, 5} : std::vector<int>{1, 3};
  for (size_t j = 0; j < crossing_updates.size(); ++j) {
    const int d = (is_w() ? 1500 : 400) * int(j + 1);
    const double rate = j % 2 ? -alpha : alpha;
    const double at_update = d + fraction_for(double(kStepSamples) - d - 2000.0, rate);
    add_target(s, at_update - rate * spc() * motion[size_t(crossing_updates[j])], 0.2,
               j % 2 ? -kReferenceMps : kReferenceMps);
  }

  const std::string what = std::string("instant ") + (inside ? "inside" : "at") + " the skip bound";
  int64_t end = 0;
  std::vector<CwUpdatePlan> updates = run_cw(env, s, offsets, kTrigDefault, &end, what);
  std::vector<Plan> plans = cw_plan(updates);
  int steps = 0;
  int crossings = 0;
  for (size_t k = 0; k < plans.size(); ++k) {
    print_plan(plans[k], what + ", update " + std::to_string(k));
    expect_margin(env, plans[k], what);
    steps += plans[k].steps_up + plans[k].steps_down;
    for (const Member& m : plans[k].members) crossings += m.crossing.index == 1;
  }
  env.expect_eq("stimulus: " + what + ", crossings at instant 1", crossing_updates.size(), uint64_t(crossings));
  env.expect_eq("stimulus: " + what + ", steps", inside ? crossing_updates.size() : 0, uint64_t(steps));
  expect_cw_model(env, updates, plans, kGateOpen, what);
  cw_bit_true(env, updates, kGateOpen, end, what);
}

void test_skip_bound(Env& env) {
  skip_case(env, true);
  skip_case(env, false);
}

// =============================================================================
// Drain, loss of lock and reset between a step's lead and its group
// =============================================================================

enum class Stop { Drain, LockLoss, Reset };

// One member crosses at instant 1 of update 1 and one at instant 2 of
// update 1, so the stop lands inside the lead of a step of the last set
Scene stop_scene(uint32_t id, int coarse) {
  Scene s = stepping_cw_scene(id, is_w() ? 9000 : 17000);
  s.coarse_delay = uint32_t(coarse);
  std::vector<int64_t> motion = planned_motion(s, {0, 0, 0});
  const double alpha = rate_of(kReferenceMps);
  const double base = double(spc()) * s.coarse_delay;
  const int d = is_w() ? 2500 : 600;
  add_target(s, base + d + fraction_for(double(kStepSamples) - d, alpha) - alpha * spc() * motion[1], 0.3,
             kReferenceMps);
  if (is_w()) {
    const int e = 5200;
    add_target(s, base + e + fraction_for(2.0 * kStepSamples - e, -alpha) + alpha * spc() * motion[1], 0.3,
               -kReferenceMps);
  }
  return s;
}

// Step groups of update k of a model run, from its marker
std::vector<int64_t> step_groups_of(const SamplePathResult& bit, const std::vector<CwUpdatePlan>& updates, size_t k) {
  std::vector<int64_t> groups;
  if (k >= bit.marker_clocks.size()) return groups;
  const int64_t switch_group = cw_tap_group(bit.marker_clocks[k]);
  const int last = last_instant_cw(*updates[k].scene, updates[k].event.offset);
  for (int i = 1; i <= last; ++i) groups.push_back(switch_group + int64_t(i) * step_groups() - updates[k].event.offset);
  return groups;
}

bool in_lead(int64_t clock, const std::vector<int64_t>& groups, int64_t* group) {
  for (int64_t g : groups) {
    if (clock >= g - kStepLeadClocks && clock <= g) {
      *group = g;
      return true;
    }
  }
  return false;
}

void stop_case(Env& env, Stop stop) {
  const std::string what = stop == Stop::Drain ? "disable in a step's lead"
                           : stop == Stop::LockLoss ? "loss of lock in a step's lead"
                                                    : "reset in a step's lead";
  int coarse = 40;
  const uint32_t trig_cfg = stop == Stop::LockLoss ? kTrigOneMissing : kTrigDefault;

  // The loss of lock comes a fixed time after the last trigger, so the
  // coarse delay is chosen to put the step groups of the last update around
  // it, from a model run of the planned triggers
  if (stop == Stop::LockLoss) {
    Scene probe = stop_scene(0x5F0, 0);
    Trigger planned;
    const int64_t first = 20000;
    planned.at_cycle(first, 600.0, 6);
    planned.at_cycle(first + probe.pri, 600.0, 6);
    std::vector<uint8_t> levels(size_t(first + 4 * int64_t(probe.pri)));
    for (size_t n = 0; n < levels.size(); ++n) levels[n] = planned.level(int64_t(n));
    TriggerResult r = decide_triggers(levels, scene_trigger_config(probe, first, kGlitchDefault, 1));
    const int64_t loss = cw_lock_loss_drain(r);
    std::vector<CwUpdatePlan> updates = one_scene(r.pulses, probe);
    std::vector<AdcGroup> quiet(levels.size());
    SamplePathResult path = run_sample_path(quiet, cw_plays(updates, kBuild, Mode::BitTrue), cw_config());
    std::vector<int64_t> groups = step_groups_of(path, updates, updates.size() - 1);
    if (loss == kGateOpen || groups.empty()) {
      env.error("stimulus: no loss of lock or no step in the planned run");
      return;
    }
    // The marker, and every step group with it, moves with the coarse delay
    const int64_t target = groups.back() - kStepLeadClocks / 2;
    coarse = int(std::clamp<int64_t>(loss - target, 0, kCoarseMax));
    std::printf("%s: loss of lock %lld clocks after the last trigger, coarse delay %d\n", what.c_str(),
                (long long)(loss - first - probe.pri), coarse);
  }

  Scene s = stop_scene(stop == Stop::Drain ? 0x5F1 : stop == Stop::LockLoss ? 0x5F2 : 0x5F3, coarse);
  bring_up(env, trig_cfg);
  env.expect_eq(what + ": CW scene", REASON_OK, uint64_t(load(env, s, 0)));
  const int64_t first = enable(env) + kCwFirst;
  env.trigger.at_cycle(first, 600.0, 6);
  env.trigger.at_cycle(first + s.pri, 600.0, 6);
  if (stop != Stop::LockLoss) env.trigger.at_cycle(first + 2 * int64_t(s.pri), 600.0, 6);

  // Marker of update 1, and its step groups as the model places them
  const int64_t second = first + s.pri;
  if (!env.run_until([&] { return !env.output.empty() && env.output.back().dac.pulse_marker &&
                                  int64_t(env.output.size()) > second; },
                     3 * int64_t(s.pri))) {
    env.error(what + ": no marker of update 1");
    return;
  }
  const int64_t marker = int64_t(env.output.size()) - 1;
  std::vector<int64_t> groups;
  const int64_t switch_group = cw_tap_group(marker);
  for (int i = 1; i <= last_instant_cw(s, 0); ++i) groups.push_back(switch_group + int64_t(i) * step_groups());

  int64_t event = -1;
  int64_t group = -1;
  if (stop == Stop::Drain) {
    run_to(env, groups.front() - kStepLeadClocks / 2 - 4);
    event = disable(env);
  } else if (stop == Stop::Reset) {
    run_to(env, groups.front() - kStepLeadClocks / 2);
    event = int64_t(env.input.size());
  }

  if (stop == Stop::Reset) {
    // Everything before the reset against the model, as the history goes
    TriggerResult triggers = decide_triggers(env.trigger_levels, scene_trigger_config(s, first));
    std::vector<CwUpdatePlan> updates = one_scene(triggers.pulses, s);
    SamplePathResult bit = cw_bit_true(env, updates, kGateOpen, event, what + ", before the reset");
    std::vector<int64_t> model_groups = step_groups_of(bit, updates, 1);
    if (!in_lead(event, model_groups, &group)) env.error("stimulus: the reset misses the lead of every step");
    std::printf("%s: reset in clock %lld, step group %lld\n", what.c_str(), (long long)event, (long long)group);
    env.reset(8);
    LiteOp op;
    op.write = true;
    op.address = PRT_REG_TRIG_CFG;
    op.data = kTrigDefault;
    op.aw_delay = 0;
    op.w_delay = 0;
    op.read_too = true;
    op.read_address = PRT_REG_ID;
    env.lite.ready_rate = 1.0;
    env.lite.start(op);
    if (!env.run_until([&] { return !env.lite.busy(); }, 100)) env.error(what + ": access after reset timed out");
    const LiteOp& result = env.lite.result();
    env.expect_eq(what + ": awready in the first clock", 0, uint64_t(result.aw_clock));
    env.expect_eq(what + ": wready in the first clock", 0, uint64_t(result.w_clock));
    env.expect_eq(what + ": arready in the first clock", 0, uint64_t(result.ar_clock));
    env.expect_eq(what + ": ID after reset", 0x50525453u, result.read_data);
    env.expect_eq(what + ": write response", 0, uint64_t(result.resp));
    env.lite.ready_rate = 0.7;
    env.run(200);
    for (size_t m = 0; m < env.output.size(); ++m) {
      bool zero = !env.output[m].dac.pulse_marker;
      for (int l = 0; l < kLanes; ++l) zero = zero && env.output[m].dac.lane[size_t(l)] == Cplx16{};
      if (!zero) {
        env.error(what + ": output not quiet after reset at clock " + std::to_string(m));
        break;
      }
    }

    // The same scene again, stepping at its instants
    env.write(PRT_REG_CTRL, kManual);
    env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
    env.expect_eq(what + ": reload", REASON_OK, uint64_t(load(env, s, 1)));
    const int64_t again = enable(env) + kCwFirst;
    for (int k = 0; k < 3; ++k) env.trigger.at_cycle(again + int64_t(k) * s.pri, 600.0, 6);
    run_to(env, again + 2 * int64_t(s.pri) + int64_t(s.pri) / 2);
    const int64_t end = int64_t(env.input.size());
    TriggerResult after = decide_triggers(env.trigger_levels, scene_trigger_config(s, again));
    env.expect_eq(what + ": updates after the reset", 3, after.pulses.size());
    std::vector<CwUpdatePlan> again_updates = one_scene(after.pulses, s);
    std::vector<Plan> plans = cw_plan(again_updates);
    expect_cw_model(env, again_updates, plans, kGateOpen, what + ", after the reset");
    env.expect_eq("stimulus: steps after the reset", is_w() ? 2 : 1,
                  uint64_t(plans[1].steps_up + plans[1].steps_down));
    cw_bit_true(env, again_updates, kGateOpen, end, what + ", after the reset");
    return;
  }

  // Drain to idle; after a loss of lock the host clears the enable once the
  // lock is seen lost
  const int64_t limit = 3 * int64_t(s.pri) + s.coarse_delay + kDrainClocks + 2000;
  if (stop == Stop::LockLoss) {
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST) != 0; }, limit)) {
      env.error(what + ": lock not lost");
    }
    env.run(int64_t(s.pri) + s.coarse_delay + kDrainClocks);
    disable(env);
  }
  if (!wait_idle(env, limit)) env.error(what + ": block not idle after the drain");
  const int64_t idle = int64_t(env.input.size());

  TriggerResult triggers = stop == Stop::Drain
                               ? decide_triggers(levels_between(env, 0, event), scene_trigger_config(s, first))
                               : decide_triggers(env.trigger_levels,
                                                 scene_trigger_config(s, first, kGlitchDefault, 1));
  if (stop == Stop::LockLoss) {
    env.expect_eq(what + ": lock lost", 1, uint64_t(triggers.lock_lost));
    event = cw_lock_loss_drain(triggers);
  }
  std::vector<CwUpdatePlan> updates = one_scene(triggers.pulses, s);
  SamplePathResult bit = cw_bit_true(env, updates, event, idle, what);
  std::vector<int64_t> model_groups = step_groups_of(bit, updates, updates.size() - 1);
  std::vector<Plan> plans = cw_plan(updates);
  expect_cw_model(env, updates, plans, event, what);
  const Plan& last = plans.back();
  std::printf("%s: stop in clock %lld, %d steps in the last update\n", what.c_str(), (long long)event,
              last.steps_up + last.steps_down);
  if (!in_lead(event, model_groups, &group)) {
    env.error("stimulus: the " + what + " misses the lead of every step group of the last update");
  } else {
    std::printf("%s: %lld clocks before step group %lld\n", what.c_str(), (long long)(group - event), (long long)group);
  }
  bool steps_there = false;
  for (const Member& m : last.members) {
    for (const Step& step : m.steps) {
      steps_there = steps_there || (step.instant >= 1 && size_t(step.instant) <= model_groups.size() &&
                                    model_groups[size_t(step.instant - 1)] == group);
    }
  }
  if (!steps_there) env.error("stimulus: no tap steps at the group after the stop");
  expect_markers(env, bit, 0, idle, what + ": markers");
}

void test_drain_in_lead(Env& env) {
  stop_case(env, Stop::Drain);
  stop_case(env, Stop::LockLoss);
}

void test_reset_in_lead(Env& env) { stop_case(env, Stop::Reset); }

// =============================================================================
// Cancel of a step at the lead start of a CW swap
// =============================================================================

// Scene A, of the internal source, plays one CPI of two updates. In its
// second update four members at 425 m/s (two receding, two closing) cross
// at instant 1, a closing member at delay 0 is turned off there, and a
// still member never steps.
Scene cancel_scene_a(uint32_t id, uint32_t pri) {
  Scene s = cw_scene(id, true, 2);
  s.doppler_enable = true;
  s.pri = pri;
  std::vector<int64_t> motion = planned_motion(s, {0, 0});
  const double alpha = rate_of(kReferenceMps);
  const double moved = double(spc()) * double(motion[1]);
  const std::vector<int> delays = is_w() ? std::vector<int>{900, 2700, 4300, 6100}
                                         : std::vector<int>{230, 680, 1090, 1530};
  for (size_t j = 0; j < delays.size(); ++j) {
    const int d = delays[j];
    const double rate = j % 2 ? -alpha : alpha;
    const double at_update = d + fraction_for(double(kStepSamples) - d, rate);
    add_target(s, at_update - rate * moved, 0.15, j % 2 ? -kReferenceMps : kReferenceMps);
  }
  add_target(s, fraction_for(double(kStepSamples), -alpha) + alpha * moved, 0.15, -kReferenceMps);
  add_target(s, is_w() ? 3500.5 : 850.5, 0.15, 0.0);
  return s;
}

// Scene B, of the internal source, with two still members. Its PRI puts its
// first switch lag groups after instant 1 of A's last update.
Scene cancel_scene_b(uint32_t id, int lag) {
  Scene s = cw_scene(id, true, 2);
  s.doppler_enable = true;
  s.pri = uint32_t(step_groups() + lag);
  add_target(s, is_w() ? 1800.25 : 450.25, 0.2, 0.0);
  add_target(s, is_w() ? 5200.75 : 1300.75, 0.2, 0.0);
  return s;
}

// Clocks of the pulse markers seen at the port, scanned from *scanned on
void scan_markers(const Env& env, size_t* scanned, std::vector<int64_t>* markers) {
  for (; *scanned < env.output.size(); ++*scanned) {
    if (env.output[*scanned].dac.pulse_marker) markers->push_back(int64_t(*scanned));
  }
}

bool run_to_markers(Env& env, size_t count, int64_t limit, size_t* scanned, std::vector<int64_t>* markers) {
  const int64_t stop = int64_t(env.input.size()) + limit;
  for (;;) {
    scan_markers(env, scanned, markers);
    if (markers->size() >= count) return true;
    if (int64_t(env.input.size()) >= stop) return false;
    env.run(16);
  }
}

// A swap from scene A to scene B, both of the internal source: B is loaded
// 300 clocks after the marker of A's second-to-last update, before the
// strobe of A's last update, and the run goes on for tail clocks after B's
// first marker. The updates are taken from the markers at the port, and
// their spacing is checked against the PRIs. Returns no update on a failure.
std::vector<CwUpdatePlan> run_swap(Env& env, const Scene& a, const Scene& b, int64_t tail, int64_t* end,
                                   const std::string& what) {
  std::vector<CwUpdatePlan> none;
  bring_up(env);
  env.expect_eq(what + ": scene A", REASON_OK, uint64_t(load(env, a, 0)));
  const int64_t enabled = enable(env);
  size_t scanned = 0;
  std::vector<int64_t> markers;
  const size_t before = a.cpi_len - 1;
  if (!run_to_markers(env, before, 20000 + int64_t(before) * a.pri, &scanned, &markers)) {
    env.error(what + ": no marker of update " + std::to_string(before - 1));
    return none;
  }

  // B pending before the strobe of A's last update, which starts the set of
  // the next CPI
  const int64_t first_ref = markers[0] - a.gate_delay - a.coarse_delay - kLatencyClocks;
  run_to(env, markers.back() + 300);
  env.expect_eq(what + ": scene B", REASON_OK, uint64_t(load(env, b, 1)));
  env.expect_eq(what + ": SCENE_PENDING", b.scene_id, env.read(PRT_REG_SCENE_PENDING));
  const int64_t strobe = first_ref + int64_t(before) * a.pri - kInternalRefAfterStrobe;
  if (int64_t(env.input.size()) + 50 > strobe) {
    env.error("stimulus: " + what + ": B pending only at clock " + std::to_string(env.input.size()) +
              ", strobe of A's last update at " + std::to_string(strobe));
  }

  // Up to B's first marker and the tail after it
  const size_t count = a.cpi_len + 1;
  if (!run_to_markers(env, count, 2 * int64_t(a.pri) + int64_t(b.pri), &scanned, &markers)) {
    env.error(what + ": " + std::to_string(markers.size()) + " markers seen, " + std::to_string(count) + " expected");
    return none;
  }
  env.run(tail);
  *end = int64_t(env.input.size());
  scan_markers(env, &scanned, &markers);
  env.expect_eq(what + ": markers", count, markers.size());
  env.expect_eq(what + ": SCENE_ACTIVE", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  std::printf("%s: enabled at clock %lld, markers at", what.c_str(), (long long)enabled);
  for (int64_t m : markers) std::printf(" %lld", (long long)m);
  std::printf("\n");

  // Updates from the markers, each at its reference plus gate delay, D and
  // the latency, with references one PRI of the later scene apart
  std::vector<PulseEvent> events;
  std::vector<const Scene*> scene_of;
  for (size_t k = 0; k < markers.size(); ++k) {
    const Scene* s = k < a.cpi_len ? &a : &b;
    PulseEvent e;
    e.ref = markers[k] - s->gate_delay - s->coarse_delay - kLatencyClocks;
    e.pulse = uint32_t(k);
    e.cpi = k < a.cpi_len ? 0 : 1 + uint32_t((k - a.cpi_len) / b.cpi_len);
    e.cpi_first = k < a.cpi_len ? k == 0 : (k - a.cpi_len) % b.cpi_len == 0;
    e.triggered = false;
    e.offset = 0;
    if (k > 0) {
      env.expect_eq(what + ": reference spacing before update " + std::to_string(k), s->pri,
                    uint64_t(e.ref - events.back().ref));
    }
    events.push_back(e);
    scene_of.push_back(s);
  }
  return cw_updates(events, scene_of);
}

// A swap from A to B whose first switch n0' lies lag groups after instant 1
// of A's last update. For lag 1 to 46 the lead start n0' - 34 falls after
// the instant's decision and at or before n_i + 12, so the instant is held;
// for lag 47 and 48 it falls at n_i + 13 or n_i + 14, and the step is made;
// for lag -2 or less it falls before the decision, and the instant is
// skipped.
void cancel_case(Env& env, uint32_t pri_a, int lag) {
  const bool skip = lag < 1;
  const bool hold = lag >= 1 && lag <= 46;
  const std::string what = std::string(skip ? "instant skipped" : hold ? "step held" : "step made") + " by a swap " +
                           std::to_string(lag) + " groups after it";
  Scene a = cancel_scene_a(skip ? 0x5E6 : 0x5E5, pri_a);
  Scene b = cancel_scene_b(skip ? 0x5B6 : 0x5B5, lag);
  int64_t end = 0;
  std::vector<CwUpdatePlan> updates = run_swap(env, a, b, 2000, &end, what);
  if (updates.empty()) return;
  const size_t count = a.cpi_len + 1;

  // Double-precision plan: the members cross at instant 1 of A's last
  // update, and nothing steps in any other update
  std::vector<Plan> plans = cw_plan(updates);
  for (size_t k = 0; k < plans.size(); ++k) {
    print_plan(plans[k], what + ", update " + std::to_string(k));
    expect_margin(env, plans[k], what);
  }
  const size_t last_a = a.cpi_len - 1;
  for (size_t k = 0; k < plans.size(); ++k) {
    const bool there = k == last_a;
    env.expect_eq("stimulus: " + what + ", steps planned in update " + std::to_string(k), there ? 4 : 0,
                  uint64_t(plans[k].steps_up + plans[k].steps_down));
    env.expect_eq("stimulus: " + what + ", turn-offs planned in update " + std::to_string(k), there ? 1 : 0,
                  uint64_t(plans[k].turned_off));
  }
  expect_cw_model(env, updates, plans, kGateOpen, what);

  // Every output clock against the bit-true model
  std::vector<CwPlaySet> sets;
  std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue, kGateOpen, &sets);
  SamplePathResult bit = cw_bit_true(env, updates, kGateOpen, end, what);
  expect_markers(env, bit, 0, end, what + ": markers against the model");
  if (bit.marker_clocks.size() < count) {
    env.error(what + ": the model has " + std::to_string(bit.marker_clocks.size()) + " markers");
    return;
  }

  // The model's step plan of A's last update, with and without B's switch
  StepTiming timing = cw_step_timing(plays[last_a]);
  const StepPlan alone = step_plan(plays[last_a].set, kBuild, timing);
  timing.next_switch = bit.marker_clocks[last_a + 1] - bit.marker_clocks[last_a];
  const StepPlan swapped = step_plan(plays[last_a].set, kBuild, timing);
  const int64_t instant = step_group(1, plays[last_a].offset, kBuild);
  const int64_t group = cw_tap_group(bit.marker_clocks[last_a]) + instant;
  const int64_t lead = cw_tap_group(bit.marker_clocks[last_a + 1]) - kStepLeadClocks;
  std::printf("%s: instant 1 at group %lld (decision %lld, exchange %lld), lead start of B at %lld\n", what.c_str(),
              (long long)group, (long long)(group - 35), (long long)(group + 14), (long long)lead);
  env.expect_eq("stimulus: " + what + ", switch of B after instant 1", uint64_t(int64_t(lag)),
                uint64_t(timing.next_switch - instant));
  int alone_steps = 0;
  int held = 0;
  int stepped = 0;
  int made = 0;
  for (int t = 0; t < kTaps; ++t) {
    for (const TapStep& step : alone.taps[size_t(t)]) alone_steps += step.instant == 1 && !step.held;
    for (const TapStep& step : swapped.taps[size_t(t)]) {
      held += step.instant == 1 && step.held;
      stepped += step.instant == 1 && !step.held;
      made += step.instant == 1 && step.held && step.made;
      if (step.held) {
        std::printf("%s: tap %d %s at instant 1, phase %lld, step update %s\n", what.c_str(), t,
                    step.off ? "turned off" : "steps", (long long)(((step.group + t) % 4 + 4) % 4),
                    step.made ? "made" : "replaced by an ordinary update");
      }
    }
  }
  std::printf("%s: %d taps change at instant 1 alone, %d with the swap and %d held (%d step updates made), "
              "%d members turned off alone and %d with the swap\n",
              what.c_str(), alone_steps, stepped, held, made, alone.turned_off, swapped.turned_off);
  env.expect_eq("model: " + what + ", taps changing at instant 1 without the swap", 5, uint64_t(alone_steps));
  env.expect_eq("model: " + what + ", members turned off without the swap", 1, uint64_t(alone.turned_off));
  const uint64_t turned_off = skip || hold ? 0 : 1;
  env.expect_eq("model: " + what + ", members turned off with the swap", turned_off, uint64_t(swapped.turned_off));
  env.expect_eq("model: " + what + ", taps held at instant 1", hold ? 5 : 0, uint64_t(held));
  env.expect_eq("model: " + what + ", taps changing at instant 1 with the swap", skip || hold ? 0 : 5,
                uint64_t(stepped));
  if (hold) {
    if (!(group - 35 < lead && lead <= group + 12)) env.error("stimulus: B's lead start outside the hold window");
    // From 36 to 38 groups the lead start comes between the issue clocks of
    // the update phases, so some step updates are made and some replaced
    if (lag >= 36 && lag <= 38 && (made == 0 || made == 4)) {
      env.error("stimulus: " + what + " does not split the step updates");
    }
  } else if (!skip) {
    if (!(group + 12 < lead && lead <= group + 14)) {
      env.error("stimulus: B's lead start not in the last two clocks before the exchange");
    }
  } else {
    if (!(lead < group - 35)) env.error("stimulus: B's lead start not before the decision of instant 1");
    env.expect_eq("model: " + what + ", instants decided with the swap", 0, uint64_t(swapped.instants.size()));
  }
  const auto found = bit.turned_off.find(updates[last_a].event.pulse);
  env.expect_eq("model: " + what + ", turned off in A's last update", turned_off,
                uint64_t(found == bit.turned_off.end() ? 0 : found->second));

  // Record of CPI 0 in the clock after B's first marker, and the DROPPED
  // counter, which count the turn-off only where the step is made
  uint64_t dropped = 0;
  uint64_t events_expected = 0;
  for (size_t k = 0; k < updates.size(); ++k) {
    const auto off = bit.turned_off.find(updates[k].event.pulse);
    const int turned_off = off == bit.turned_off.end() ? 0 : off->second;
    if (k < a.cpi_len) dropped += uint64_t(sets[k].set.counts.dropped) + uint64_t(turned_off);
    events_expected += sets[k].set.counts.dropped > 0;
    events_expected += k + 1 < updates.size() && turned_off > 0;
  }
  const std::map<uint32_t, int64_t> records = cw_record_clocks(plays, bit);
  const Record* record = find_record(env, 0);
  if (!record || !records.count(0)) {
    env.error(what + ": no record of CPI 0");
  } else {
    env.expect_eq(what + ": record of CPI 0, clock", uint64_t(records.at(0)), uint64_t(record->cycle));
    env.expect_eq(what + ": record of CPI 0, scene_id", a.scene_id, record_field(*record, kRecordSceneLsb, 32));
    env.expect_eq(what + ": record of CPI 0, pulses", a.cpi_len, record_field(*record, kRecordPulsesLsb, 11));
    env.expect_eq(what + ": record of CPI 0, dropped", dropped, record_dropped(*record));
  }
  const uint64_t seen = counter(env, PRT_CNT_DROPPED);
  std::printf("%s: record dropped %llu, DROPPED counter %llu, %llu events expected\n", what.c_str(),
              (unsigned long long)dropped, (unsigned long long)seen, (unsigned long long)events_expected);
  if (seen < events_expected || seen > events_expected + 1) {
    env.error(what + ": DROPPED counter outside the expected events");
  }
}

// The hold at 37 groups (W), where the step updates of taps in update
// phases 0 and 1 come after the lead start, or the step made at 48 groups
// (M), where the lead start meets the exchange; the skip 2 groups before
// the instant
void test_cancel(Env& env) {
  cancel_case(env, kPriMax, is_w() ? 37 : 48);
  cancel_case(env, is_w() ? 12000 : 24000, -2);
}

// =============================================================================
// Echo up to a swap that comes just after a step instant
// =============================================================================

constexpr double kSwapMps = 113.0;

int swap_delay() { return is_w() ? 7316 : 1829; }

// The tap of M reaches instant 1 at 14,555 samples from local time 0, where
// W's reaches it at 9,068. M takes a smaller fraction, which crosses 1 some
// 550 samples before the instant, so that the tap is not extrapolated over
// thousands of samples and its crossing lies inside the played PRI.
double swap_fraction() { return is_w() ? 0.9916 : 0.9894; }

// Scene A, of the internal source, with one member receding at 113 m/s
// whose tap in A's last update has delay 7,316 (1,829 in M) and fraction
// 0.9916 (0.9894 in M), so that it crosses 1 near instant 1. Build M plays
// two updates of A where W plays three, to keep the run short.
Scene swap_scene_a(uint32_t id) {
  Scene s = cw_scene(id, true, is_w() ? 3 : 2);
  s.doppler_enable = true;
  s.rate_bin_shift = 0;
  s.pri = is_w() ? 4411 : 16500;
  s.early = 0;
  s.gate_delay = 100;
  s.coarse_delay = 8;
  std::vector<int64_t> motion = planned_motion(s, std::vector<int>(s.cpi_len, 0));
  const double moved = rate_of(kSwapMps) * spc() * double(motion.back());
  add_target(s, double(spc()) * s.coarse_delay + swap_delay() + swap_fraction() - moved, 0.25, kSwapMps);
  return s;
}

// Scene B, of the internal source, with one still member. Its PRI puts its
// first switch lag groups after instant 1 of A's last update (PRI 3,919 for
// 19 groups in W).
Scene swap_scene_b(uint32_t id, const Scene& a, int lag) {
  Scene s = cw_scene(id, true, 2);
  s.early = 0;
  s.gate_delay = 296;
  s.coarse_delay = a.coarse_delay;
  s.pri = uint32_t(step_groups() + lag + int(a.gate_delay) - int(s.gate_delay));
  add_target(s, double(spc()) * s.coarse_delay + (is_w() ? 3000.5 : 700.5), 0.25, 0.0);
  return s;
}

// Every tap plays on up to the switch, so the groups from the instant to
// B's switch meet the accuracy target against the double-precision model
void swap_echo_case(Env& env, int lag) {
  const std::string what = "swap " + std::to_string(lag) + " groups after a step instant";
  Scene a = swap_scene_a(0x5E8);
  Scene b = swap_scene_b(0x5B8, a, lag);
  int64_t end = 0;
  std::vector<CwUpdatePlan> updates = run_swap(env, a, b, 200, &end, what);
  if (updates.empty()) return;
  const size_t last_a = a.cpi_len - 1;

  // The member steps at instant 1 of A's last update and nowhere else
  std::vector<Plan> plans = cw_plan(updates);
  for (size_t k = 0; k < plans.size(); ++k) {
    print_plan(plans[k], what + ", update " + std::to_string(k));
    expect_margin(env, plans[k], what);
    const bool there = k == last_a;
    env.expect_eq("stimulus: " + what + ", steps planned in update " + std::to_string(k), there ? 1 : 0,
                  uint64_t(plans[k].steps_up + plans[k].steps_down + plans[k].turned_off));
  }
  const Plan& plan = plans[last_a];
  if (plan.members.size() != 1 || plan.members[0].crossing.key != swap_delay() ||
      plan.members[0].crossing.index != 1 || plan.members[0].steps.empty() ||
      plan.members[0].steps[0].instant != 1) {
    env.error("stimulus: " + what + ": the member is not keyed at " + std::to_string(swap_delay()) +
              " with crossing index 1");
  } else {
    std::printf("%s: tap at delay %d, fraction %.4f in update %zu\n", what.c_str(), plan.members[0].crossing.key,
                plan.members[0].delay - plan.members[0].crossing.key, last_a);
  }
  expect_cw_model(env, updates, plans, kGateOpen, what);

  // Every output clock against the bit-true model
  SamplePathResult bit = cw_bit_true(env, updates, kGateOpen, end, what);
  expect_markers(env, bit, 0, end, what + ": markers against the model");
  if (bit.marker_clocks.size() < a.cpi_len + 1) {
    env.error(what + ": the model has " + std::to_string(bit.marker_clocks.size()) + " markers");
    return;
  }
  const int64_t instant = bit.marker_clocks[last_a] + step_group(1, 0, kBuild);
  const int64_t switched = bit.marker_clocks[last_a + 1];
  env.expect_eq("stimulus: " + what + ", groups from the instant to B's switch", uint64_t(lag),
                uint64_t(switched - instant));

  // Output groups from the instant to the switch against the double model,
  // with the groups around them for reference
  SamplePathResult dbl = run_sample_path(env.input, cw_plays(updates, kBuild, Mode::Double), cw_config(Mode::Double));
  const double seen = window_nrmse(env, dbl, instant, switched);
  const double model = model_nrmse(bit, dbl, instant, switched);
  const double before = window_nrmse(env, dbl, instant - 200, instant);
  const double after = window_nrmse(env, dbl, switched, end);
  std::printf("%s: output groups %lld to %lld, NRMSE %.4f %% against the double model, bit-true model %.4f %%, "
              "%.4f %% over the 200 groups before and %.4f %% after the switch\n",
              what.c_str(), (long long)instant, (long long)(switched - 1), 100.0 * seen, 100.0 * model,
              100.0 * before, 100.0 * after);
  if (!(seen <= kNrmseTarget)) env.error(what + ": NRMSE above 0.25 % from the instant to the switch");
  if (!(before <= kNrmseTarget) || !(after <= kNrmseTarget)) {
    env.error(what + ": NRMSE above 0.25 % before the instant or after the switch");
  }
}

// W: 19 groups, the case of three updates of A. M: 1 and 2 groups.
void test_swap_echo(Env& env) {
  if (is_w()) {
    swap_echo_case(env, 19);
    return;
  }
  swap_echo_case(env, 1);
  swap_echo_case(env, 2);
}

Register r1("steps_all_taps", test_all_taps);
Register r2("steps_same_key", test_same_key);
Register r3("steps_keyed_start", test_keyed_start);
Register r4("steps_s1_base", test_s1);
Register r5("steps_s2_offsets", test_s2);
Register r6("steps_s3_after_cw", test_s3);
Register r7("steps_s4_largest_rate", test_s4);
Register r8("steps_s5_window_edge", test_s5);
Register r9("steps_skip_bound", test_skip_bound);
Register r10("steps_drain_in_lead", test_drain_in_lead);
Register r11("steps_reset_in_lead", test_reset_in_lead);
Register r12("steps_cancel", test_cancel);
Register r13("steps_swap_echo", test_swap_echo);

}  // namespace
}  // namespace tb
