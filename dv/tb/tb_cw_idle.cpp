// =============================================================================
// tb_cw_idle.cpp : STATUS.IDLE after continuous-wave drains
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <limits>
#include <string>
#include <vector>

#include "prt_cw.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescCw     = 0x0300000;
constexpr uint64_t kDescPulsed = 0x0310000;
constexpr uint32_t kManual     = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
const Gain kUnity{17, 0x8000};

// A missing limit of 1, so the first window without a trigger loses lock
constexpr int      kGlitchLen    = 4;
constexpr int      kMissingLimit = 1;
constexpr uint32_t kTrigCfg      = (kMissingLimit << 8) | kGlitchLen;

// Scene and run
constexpr int kPri          = kPriMin;
constexpr int kEarly        = 16;
constexpr int kLate         = 8;
constexpr int kCpiLen       = 4;
constexpr int kUpdates      = 1;
// The priming set is ready some 150 clocks after the enable
constexpr int kFirstTrigger = 400;
constexpr int kPulsedPulses = 2;

// Largest gate delay that the continuous-wave gate delay rule accepts
constexpr int kGateDelayLarge = kPri - kEarly - kGuardClocks;
constexpr int kCoarseLarge    = 1000;

// STATUS.IDLE rises at the later of g + D + kIdleAfterLast and
// c + D + kIdleAfterClose, with c the gate close and g the last input clock
// before it whose group is not zero, so never later than c + D + kIdleBound
constexpr int kIdleAfterLast  = 2119;
constexpr int kIdleAfterClose = 38;
constexpr int kIdleBound      = kIdleAfterLast - 1;

// A late rise is still timed up to the largest arm_window past the bound
constexpr int kIdleReportClocks = 65535 + 256;

const uint32_t kArmWindows[] = {0, 1, 32768, 65535};

constexpr double kCarrierHz = 10e9;

// =============================================================================
// Scenes
// =============================================================================

double samples_per_metre() { return 2.0 * samples_per_clock(kBuild) * kClockHz / kLightSpeed; }

uint64_t k_delay_physical() {
  return uint64_t(std::llround(samples_per_metre() / std::ldexp(1.0, 20) * std::ldexp(1.0, 56)));
}

// Range in metres of a programmed delay under the scene's K_delay
double range_for(const Scene& s, double programmed) {
  double total = programmed + double(samples_per_clock(kBuild)) * kLatencyClocks;
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

int32_t velocity_word(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }

// One scatterer on the +y axis at a programmed delay, moving along the axis,
// with its coefficient near level of full scale. The amplitude scale is
// raised for a far target, and the targets before it are scaled down to
// match.
void add_target(Scene& s, double programmed, double level, double mps) {
  const double lsb = std::ldexp(1.0, 20);
  int64_t y = std::llround(range_for(s, programmed) * lsb);
  double range = double(y) / lsb;
  double need = level * range * range * 131072.0 / std::ldexp(1.0, 27);
  const double full = 65534.0 / 65536.0;
  if (s.amp_scale == 0 || need / s.amp_scale > full) {
    uint32_t scale = uint32_t(std::min(65535.0, std::ceil(need / full)));
    for (uint32_t t = 0; t < s.targets; ++t) {
      double product = double(s.target[t].rcs_amp - 1) * s.amp_scale / scale;
      s.target[t].rcs_amp = uint32_t(std::max(2.0, std::round(product) + 1.0));
    }
    s.amp_scale = std::max(1u, scale);
  }
  double product = std::min(full, need / s.amp_scale);
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].y = y;
  s.target[t].vy = velocity_word(mps);
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp = uint32_t(std::max(2.0, std::round(product * 65536.0) + 1.0));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
}

Scene base_scene(uint32_t id) {
  Scene s;
  s.scene_id = id;
  s.pri = kPri;
  s.cpi_len = kCpiLen;
  s.early = kEarly;
  s.late = kLate;
  s.gate_width = 256;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  s.k_delay = k_delay_physical();
  s.k_phase = uint64_t(std::llround(2.0 * kCarrierHz / kLightSpeed * std::ldexp(1.0, 32)));
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

// The same two echoes at every gate delay, D and arm_window: one still and
// one receding at 300 m/s, both inside the window
Scene cw_scene(int gate_delay, int coarse, uint32_t arm_window) {
  Scene s = base_scene(0xC1D0000u | arm_window);
  s.cw_mode = true;
  s.gate_delay = uint32_t(gate_delay);
  s.coarse_delay = uint32_t(coarse);
  s.arm_window = arm_window;
  const double base = double(samples_per_clock(kBuild)) * coarse;
  add_target(s, base + 100.25, 0.3, 0.0);
  add_target(s, base + (kBuild == Build::W ? 3000.5 : 900.5), 0.3, 300.0);
  return s;
}

TriggerConfig trigger_config(const Scene& s, int64_t arm) {
  TriggerConfig c;
  c.pri = int(s.pri);
  c.early = int(s.early);
  c.late = int(s.late);
  c.cpi_len = int(s.cpi_len);
  c.glitch_len = kGlitchLen;
  c.missing_limit = kMissingLimit;
  c.arm_clock = arm;
  c.cw = s.cw_mode;
  return c;
}

// =============================================================================
// Harness steps
// =============================================================================

void run_to(Env& env, int64_t clock) {
  int64_t now = int64_t(env.input.size());
  if (clock > now) env.run(clock - now);
}

// Reads with no random delay, so STATUS is polled every other clock
void bring_up(Env& env) {
  env.reset(8);
  env.memory.config.ar_ready_rate = 1.0;
  env.memory.config.r_valid_rate = 1.0;
  env.memory.config.latency_min = 2;
  env.memory.config.latency_max = 6;
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
  env.write(PRT_REG_TRIG_CFG, kTrigCfg);
  env.write(PRT_REG_CTRL, kManual);
}

int load(Env& env, const Scene& s, uint64_t address) {
  env.memory.write(address, encode(s));
  env.doorbell(address);
  return int(env.wait_result() & PRT_DESC_RESULT_REASON_MASK);
}

// STATUS read with the input clock in which its address was accepted
uint32_t read_status(Env& env, int64_t* accepted) {
  int64_t start = int64_t(env.input.size());
  uint32_t status = env.read(PRT_REG_STATUS);
  *accepted = start + env.lite.result().ar_clock;
  return status;
}

// =============================================================================
// One drain
// =============================================================================

struct Drain {
  bool lock_loss = false;
  int64_t enabled = 0;
  int64_t drain = 0;
  int64_t close = 0;
  TriggerResult triggers;
  // Clocks from the gate close of the last read with IDLE low and of the
  // first with IDLE high, so the rise lies in (low, high]
  bool seen = false;
  int64_t low = 0;
  int64_t high = 0;
  int64_t expected = 0;
  int64_t idle_clock = 0;
};

std::string drain_name(bool lock_loss) { return lock_loss ? "loss of lock" : "disable"; }

// Clock in which STATUS.IDLE must rise after a drain whose gate closed at
// close, from the input played since open. The DC tracker is off, so a
// group is zero after gap zeroing when none of its valid samples is.
int64_t idle_expected(const Env& env, int64_t open, int64_t close, int coarse) {
  int64_t last = -1;
  for (int64_t n = std::min<int64_t>(close, int64_t(env.input.size())) - 1; n >= open && last < 0; --n) {
    const AdcGroup& g = env.input[size_t(n)];
    if (kBuild == Build::W && g.valid != 0xF) continue;
    for (int l = 0; l < kLanes; ++l) {
      if (((g.valid >> l) & 1u) && (g.lane[size_t(l)].re != 0 || g.lane[size_t(l)].im != 0)) last = n;
    }
  }
  int64_t rise = close + coarse + kIdleAfterClose;
  if (last >= 0) rise = std::max(rise, last + coarse + kIdleAfterLast);
  return rise;
}

// Reads STATUS every other clock up to limit and returns whether IDLE was
// seen high
bool poll_idle(Env& env, int64_t limit, int64_t* low_clock, int64_t* high_clock) {
  while (int64_t(env.input.size()) < limit) {
    int64_t at = 0;
    if (read_status(env, &at) & PRT_STATUS_IDLE) {
      *high_clock = at;
      return true;
    }
    *low_clock = at;
  }
  return false;
}

// A CW run of one update on the trigger source, drained by a disable a
// third into the update or by the missing trigger after it. The host clears
// the enable as soon as it sees the loss of lock, so that the block goes idle
// at the end of that drain. STATUS is polled every other clock from the
// drain on, on clocks of the given parity from the gate close.
Drain play_drain(Env& env, const Scene& s, bool lock_loss, const PulseEvent* before, int parity,
                 const std::string& what) {
  Drain d;
  d.lock_loss = lock_loss;
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  d.enabled = int64_t(env.input.size());
  int64_t first = d.enabled + kFirstTrigger;
  for (int k = 0; k < kUpdates; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 700.0, 6);
  int64_t last_ref = first + int64_t(kUpdates - 1) * s.pri;

  if (!lock_loss) {
    run_to(env, last_ref + int64_t(s.pri) / 3);
    env.write(PRT_REG_CTRL, kManual);
    d.drain = int64_t(env.input.size());
  } else {
    run_to(env, last_ref + int64_t(s.pri) - 64);
    int64_t at = 0;
    bool lost = false;
    while (!lost && int64_t(env.input.size()) < last_ref + 2 * int64_t(s.pri)) {
      lost = (read_status(env, &at) & PRT_STATUS_LOCK_LOST) != 0;
    }
    if (!lost) env.error(what + ": STATUS.LOCK_LOST not seen");
    env.write(PRT_REG_CTRL, kManual);
  }

  std::vector<uint8_t> levels(env.trigger_levels.size(), 0);
  std::copy(env.trigger_levels.begin() + d.enabled, env.trigger_levels.end(), levels.begin() + d.enabled);
  TriggerConfig config = trigger_config(s, first);
  if (before) {
    config.first_pulse = before->pulse + 1;
    config.first_cpi = before->cpi + 1;
  }
  d.triggers = decide_triggers(levels, config);
  if (lock_loss) {
    env.expect_eq(what + ": lock lost in the model", 1, uint64_t(d.triggers.lock_lost));
    d.drain = cw_lock_loss_drain(d.triggers);
    if (d.drain == kGateOpen) return d;
  }
  if (d.triggers.pulses.size() != size_t(kUpdates)) {
    env.error(what + ": " + std::to_string(d.triggers.pulses.size()) + " updates in the model");
    return d;
  }

  // Gate close of the Interface specification, section 5.5
  const PulseEvent& last = d.triggers.pulses.back();
  int64_t n_stop = std::max(d.drain, last.ref + int64_t(s.pri));
  d.close = n_stop + int64_t(s.gate_delay);
  env.expect_eq(what + ": model gate close", uint64_t(d.close), uint64_t(cw_gate_close(last, s, d.drain)));
  int64_t bound = d.close + int64_t(s.coarse_delay) + kIdleBound;

  int64_t now = int64_t(env.input.size());
  if ((((now - d.close) % 2) + 2) % 2 != parity) env.run(1);
  int64_t low_clock = -1;
  int64_t high_clock = 0;
  d.seen = poll_idle(env, bound + 64, &low_clock, &high_clock);
  // A late rise is timed all the same, for the report
  if (!d.seen) d.seen = poll_idle(env, bound + kIdleReportClocks, &low_clock, &high_clock);
  d.idle_clock = int64_t(env.input.size());
  d.expected = idle_expected(env, last.ref + int64_t(s.gate_delay), d.close, int(s.coarse_delay)) - d.close;
  d.low = low_clock - d.close;
  d.high = high_clock - d.close;
  if (low_clock < 0) env.error(what + ": STATUS.IDLE high at the first read after the drain");
  if (!d.seen) {
    env.error(what + ": STATUS.IDLE not high " + std::to_string(d.idle_clock - d.close) +
              " clocks after the gate close");
    return d;
  }
  std::printf("%s: STATUS.IDLE low at %lld, high at %lld clocks after the gate close at %lld, expected at %lld\n",
              what.c_str(), (long long)d.low, (long long)d.high, (long long)d.close, (long long)d.expected);
  if (d.low >= d.expected || d.high < d.expected) {
    env.error(what + ": STATUS.IDLE rises after " + std::to_string(d.low) + " and by " + std::to_string(d.high) +
              " clocks after the gate close, expected at " + std::to_string(d.expected));
  }
  return d;
}

// Every output clock of the drains of one scene against the bit-true model,
// with the echoes of each run stopped at its gate close and nothing but
// zeros once its window has drained
void check_output(Env& env, const Scene& s, const std::vector<Drain>& drains, const std::string& what) {
  std::vector<CwUpdatePlan> updates;
  std::vector<std::pair<size_t, int64_t>> closes;
  for (const Drain& d : drains) {
    for (const PulseEvent& e : d.triggers.pulses) {
      CwUpdatePlan u;
      u.event = e;
      u.scene = &s;
      u.scene_first = updates.empty();
      updates.push_back(u);
    }
    if (!updates.empty()) closes.push_back({updates.size() - 1, d.close});
  }
  if (updates.empty()) return;
  std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue);
  for (const auto& close : closes) {
    PulsePlay& closed = plays[close.first];
    closed.gate_width = int(std::clamp<int64_t>(close.second - closed.gate_start, 0, INT32_MAX));
  }
  SamplePathConfig config;
  config.build = kBuild;
  config.mode = Mode::BitTrue;
  config.initial_gain = kUnity;
  config.cw_mode = true;
  SamplePathResult bit = run_sample_path(env.input, plays, config);
  const int64_t end = std::min<int64_t>(drains.back().idle_clock, int64_t(env.output.size()));
  env.compare(bit, 0, end, what + ", bit-true");

  int markers = 0;
  int expected = 0;
  for (int64_t m = 0; m < end; ++m) markers += env.output[size_t(m)].dac.pulse_marker;
  for (int64_t c : bit.marker_clocks) expected += c < end;
  env.expect_eq(what + ": pulse markers", uint64_t(expected), uint64_t(markers));

  for (size_t k = 0; k < drains.size(); ++k) {
    const Drain& d = drains[k];
    int64_t quiet = d.close + int64_t(s.coarse_delay) + kLatencyClocks + kWindowClocks + 64;
    int64_t stop = k + 1 < drains.size() ? drains[k + 1].enabled : end;
    for (int64_t m = quiet; m < stop; ++m) {
      bool zero = true;
      for (int l = 0; l < kLanes; ++l) zero = zero && env.output[size_t(m)].dac.lane[size_t(l)] == Cplx16{};
      if (!zero) {
        env.error(what + ", " + drain_name(d.lock_loss) + ": output not zero at clock " + std::to_string(m) +
                  " after the drain");
        break;
      }
    }
  }
}

// =============================================================================
// Pulsed scene after the drain
// =============================================================================

void pulsed_after_idle(Env& env, const PulseEvent& last, const std::string& what) {
  Scene p = base_scene(0xC1DF);
  p.gate_width = 512;
  add_target(p, 333.5, 0.3, 0.0);
  env.expect_eq(what + ": pulsed scene after idle", REASON_OK, uint64_t(load(env, p, kDescPulsed)));
  env.expect_eq(what + ": SCENE_ACTIVE", p.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t from = int64_t(env.input.size());
  int64_t first = from + kFirstTrigger;
  for (int k = 0; k < kPulsedPulses; ++k) env.trigger.at_cycle(first + int64_t(k) * p.pri, 700.0, 6);
  // End before the window of the next pulse closes
  run_to(env, first + int64_t(kPulsedPulses - 1) * p.pri + 3000);

  std::vector<uint8_t> levels(env.trigger_levels.size(), 0);
  std::copy(env.trigger_levels.begin() + from, env.trigger_levels.end(), levels.begin() + from);
  TriggerConfig config = trigger_config(p, first);
  config.first_pulse = last.pulse + 1;
  config.first_cpi = last.cpi + 1;
  TriggerResult triggers = decide_triggers(levels, config);
  std::vector<PlanPulse> plan;
  for (size_t k = 0; k < triggers.pulses.size(); ++k) {
    PlanPulse q;
    q.event = triggers.pulses[k];
    q.scene = &p;
    q.scene_index = int64_t(k);
    plan.push_back(q);
  }
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, from + kLatencyClocks, int64_t(env.output.size()), what + ": pulsed scene after idle");
  env.expect_eq(what + ": pulsed pulses", kPulsedPulses, triggers.pulses.size());
}

// =============================================================================
// top_cw_idle_arm
// =============================================================================

struct Placement {
  int gate_delay;
  int coarse;
};

// Clocks from the gate close to the rise of STATUS.IDLE of every drain of one
// kind and placement, one for each arm_window
void check_rises(Env& env, const std::vector<Drain>& drains, int coarse, const std::string& what) {
  int64_t low = -1;
  int64_t high = std::numeric_limits<int64_t>::max();
  int seen = 0;
  for (const Drain& d : drains) {
    if (!d.seen) continue;
    ++seen;
    low = std::max(low, d.low);
    high = std::min(high, d.high);
  }
  if (seen != int(drains.size())) return;
  if (low >= high) {
    env.error(what + ": STATUS.IDLE does not rise in one clock for every arm_window");
    return;
  }
  std::printf("%s: STATUS.IDLE rises %lld%s clocks after the gate close for every arm_window\n", what.c_str(),
              (long long)high, high - low == 1 ? "" : " or fewer");
  if (high > coarse + kIdleBound) {
    env.error(what + ": STATUS.IDLE rises " + std::to_string(high) + " clocks after the gate close, past D + " +
              std::to_string(kIdleBound));
  }
}

// Each scene is drained by a disable, enabled again and drained by a loss of
// lock. The reads alternate in parity from one arm_window to the next, so
// equal rises of one placement meet in exactly one clock.
void test_idle_arm(Env& env) {
  const Placement placements[] = {{0, cw_notice_minimum()}, {kGateDelayLarge, kCoarseLarge}};
  bool idle = false;
  PulseEvent last;
  for (const Placement& where : placements) {
    std::string place = "gate_delay " + std::to_string(where.gate_delay) + ", D " + std::to_string(where.coarse);
    std::vector<Drain> disables;
    std::vector<Drain> losses;
    int parity = 0;
    for (uint32_t arm : kArmWindows) {
      std::string what = place + ", arm_window " + std::to_string(arm);
      Scene s = cw_scene(where.gate_delay, where.coarse, arm);
      bring_up(env);
      env.expect_eq(what + ": CW scene", REASON_OK, uint64_t(load(env, s, kDescCw)));
      std::vector<Drain> drains;
      drains.push_back(play_drain(env, s, false, nullptr, parity, "disable, " + what));
      disables.push_back(drains.back());
      idle = drains.back().seen && !drains.back().triggers.pulses.empty();
      if (idle) {
        const PulseEvent before = drains.back().triggers.pulses.back();
        drains.push_back(play_drain(env, s, true, &before, parity, "loss of lock, " + what));
        losses.push_back(drains.back());
        idle = drains.back().seen && !drains.back().triggers.pulses.empty();
        if (idle) last = drains.back().triggers.pulses.back();
      }
      check_output(env, s, drains, what);
      parity ^= 1;
    }
    check_rises(env, disables, where.coarse, "disable, " + place);
    check_rises(env, losses, where.coarse, "loss of lock, " + place);
  }
  if (idle) pulsed_after_idle(env, last, "loss of lock");
}

Register r01("cw_idle_arm", test_idle_arm);

}  // namespace
}  // namespace tb
