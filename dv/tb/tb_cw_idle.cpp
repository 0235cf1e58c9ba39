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
#include "prt_record.h"
#include "tb_cw_common.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescCw     = 0x0300000;
constexpr uint64_t kDescPulsed = 0x0310000;

// A missing limit of 1, so the first window without a trigger loses lock
constexpr int      kGlitchLen    = 4;
constexpr int      kMissingLimit = 1;
constexpr uint32_t kTrigCfg      = (kMissingLimit << 8) | kGlitchLen;

// Scene and run
constexpr int kPri          = kPriMin;
constexpr int kEarly        = 16;
constexpr int kCpiLen       = 4;
constexpr int kUpdates      = 1;
// The priming set is ready some 150 clocks after the enable
constexpr int kFirstTrigger = 400;
constexpr int kPulsedPulses = 2;

// Largest gate delay that the continuous-wave gate delay rule accepts
constexpr int kGateDelayLarge = kPri - kEarly - kGuardClocks;
constexpr int kCoarseLarge    = 1000;

// A late rise is still timed up to the largest arm_window past the bound
constexpr int kIdleReportClocks = 65535 + 256;

const uint32_t kArmWindows[] = {0, 1, 32768, 65535};

// =============================================================================
// Scenes
// =============================================================================

// A pulsed scene at PRI_min with no gate delay
Scene base_scene(uint32_t id) {
  Scene s = cw_scene(id, false, kCpiLen);
  s.cw_mode = false;
  s.pri = kPri;
  s.gate_delay = 0;
  return s;
}

// The same two echoes at every gate delay, D and arm_window: one still and
// one receding at 300 m/s, both inside the window
Scene idle_scene(int gate_delay, int coarse, uint32_t arm_window) {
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

// =============================================================================
// Harness steps
// =============================================================================

// Reads with no random delay, so STATUS is polled every other clock
void bring_up_polled(Env& env) {
  env.reset(8);
  memory_without_stalls(env);
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
  env.write(PRT_REG_TRIG_CFG, kTrigCfg);
  env.write(PRT_REG_CTRL, kManual);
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
// close, whatever the input played
int64_t idle_expected(int64_t close, int coarse) { return cw_drain_end(close, coarse); }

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
  d.enabled = enable(env);
  int64_t first = d.enabled + kFirstTrigger;
  for (int k = 0; k < kUpdates; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 700.0, 6);
  int64_t last_ref = first + int64_t(kUpdates - 1) * s.pri;

  if (!lock_loss) {
    run_to(env, last_ref + int64_t(s.pri) / 3);
    d.drain = disable(env);
  } else {
    run_to(env, last_ref + int64_t(s.pri) - 64);
    int64_t at = 0;
    bool lost = false;
    while (!lost && int64_t(env.input.size()) < last_ref + 2 * int64_t(s.pri)) {
      lost = (read_status(env, &at) & PRT_STATUS_LOCK_LOST) != 0;
    }
    if (!lost) env.error(what + ": STATUS.LOCK_LOST not seen");
    disable(env);
  }

  TriggerConfig config = scene_trigger_config(s, first, kGlitchLen, kMissingLimit);
  if (before) {
    config.first_pulse = before->pulse + 1;
    config.first_cpi = before->cpi + 1;
  }
  d.triggers = decide_triggers(levels_between(env, d.enabled, int64_t(env.trigger_levels.size())), config);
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
  int64_t bound = idle_expected(d.close, int(s.coarse_delay));

  int64_t now = int64_t(env.input.size());
  if ((((now - d.close) % 2) + 2) % 2 != parity) env.run(1);
  int64_t low_clock = -1;
  int64_t high_clock = 0;
  d.seen = poll_idle(env, bound + 64, &low_clock, &high_clock);
  // A late rise is timed all the same, for the report
  if (!d.seen) d.seen = poll_idle(env, bound + kIdleReportClocks, &low_clock, &high_clock);
  d.idle_clock = int64_t(env.input.size());
  d.expected = bound - d.close;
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
  std::vector<PulseEvent> events;
  std::vector<std::pair<size_t, int64_t>> closes;
  for (const Drain& d : drains) {
    events.insert(events.end(), d.triggers.pulses.begin(), d.triggers.pulses.end());
    if (!events.empty()) closes.push_back({events.size() - 1, d.close});
  }
  if (events.empty()) return;
  SamplePathResult bit = run_sample_path(env.input, closed_plays(one_scene(events, s), closes), cw_config());
  const int64_t end = std::min<int64_t>(drains.back().idle_clock, int64_t(env.output.size()));
  env.compare(bit, 0, end, what + ", bit-true");
  expect_markers(env, bit, 0, end, what + ": pulse markers");

  for (size_t k = 0; k < drains.size(); ++k) {
    const Drain& d = drains[k];
    int64_t stop = k + 1 < drains.size() ? drains[k + 1].enabled : end;
    expect_quiet(env, d.close, int(s.coarse_delay), stop, what + ", " + drain_name(d.lock_loss));
  }
}

// =============================================================================
// Pulsed scene after the drain
// =============================================================================

void pulsed_after_idle(Env& env, const PulseEvent& last, const std::string& what) {
  Scene p = base_scene(0xC1DF);
  p.gate_width = 512;
  add_target(p, 333.5, 0.3, 0.0);
  env.expect_eq(what + ": pulsed scene after idle", REASON_OK, uint64_t(env.load_scene(p, kDescPulsed)));
  env.expect_eq(what + ": SCENE_ACTIVE", p.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  int64_t from = enable(env);
  int64_t first = from + kFirstTrigger;
  for (int k = 0; k < kPulsedPulses; ++k) env.trigger.at_cycle(first + int64_t(k) * p.pri, 700.0, 6);
  // End before the window of the next pulse closes
  run_to(env, first + int64_t(kPulsedPulses - 1) * p.pri + 3000);

  TriggerConfig config = scene_trigger_config(p, first, kGlitchLen, kMissingLimit);
  config.first_pulse = last.pulse + 1;
  config.first_cpi = last.cpi + 1;
  check_pulsed(env, p, from, config, kPulsedPulses, what + ": pulsed scene after idle");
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
  if (high > coarse + kDrainClocks) {
    env.error(what + ": STATUS.IDLE rises " + std::to_string(high) + " clocks after the gate close, past D + " +
              std::to_string(kDrainClocks));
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
      Scene s = idle_scene(where.gate_delay, where.coarse, arm);
      bring_up_polled(env);
      env.expect_eq(what + ": CW scene", REASON_OK, uint64_t(env.load_scene(s, kDescCw)));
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
