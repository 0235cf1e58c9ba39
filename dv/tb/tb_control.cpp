// =============================================================================
// tb_control.cpp : directed tests of enable, doorbell and reset
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <set>
#include <tuple>

#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Scenes and set-up
// =============================================================================

constexpr uint64_t kDescA = 0x0010000;
constexpr uint64_t kDescB = 0x0040000;
constexpr uint64_t kDescC = 0x0070000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr int kFirstTriggerDelay = 9000;
constexpr int kToggleTriggerDelay = 4000;
const Gain kUnity{17, 0x8000};

// Two moving scatterers, so that every pulse has a set of its own
Scene moving_scene(uint32_t id, uint32_t cpi_len) {
  Scene s;
  s.scene_id = id;
  s.pri = 3840;
  s.cpi_len = cpi_len;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = 512;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  for (auto& g : s.antenna) g = 0xFFFF;
  const double lsb = std::ldexp(1.0, 20);
  const double samples_per_metre = 2.0 * samples_per_clock(kBuild) * kClockHz / kLightSpeed;
  s.k_delay = uint64_t(std::llround(samples_per_metre / lsb * std::ldexp(1.0, 56)));
  s.k_phase = uint64_t(std::llround(2.0 * 5e9 / kLightSpeed * std::ldexp(1.0, 32)));
  const double ranges[2] = {60.3, 171.9};
  const double speeds[2] = {31.0, -17.5};
  s.amp_scale = uint32_t(std::round(0.2 * 131072.0 * ranges[1] * ranges[1] / std::ldexp(1.0, 27)));
  s.targets = 2;
  for (int t = 0; t < 2; ++t) {
    s.target[t].y = std::llround(ranges[t] * lsb);
    s.target[t].x = std::llround(0.1 * ranges[t] * lsb);
    s.target[t].vy = int32_t(std::llround(speeds[t] / kClockHz * std::ldexp(1.0, 40)));
    s.target[t].scatterers = 1;
    s.target[t].rcs_amp = uint32_t(std::round(65535.0 * (ranges[t] / ranges[1]) * (ranges[t] / ranges[1])));
    s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
    s.scat[t * kMaxScatterers].paths = 1;
  }
  return s;
}

void bring_up(Env& env) {
  env.reset(8);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
}

uint32_t counter(Env& env, int index) { return env.read(PRT_REG_COUNTER(index)); }

bool wait_idle(Env& env) {
  return env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 40000);
}

TriggerConfig trigger_config(const Scene& s, int64_t arm) {
  TriggerConfig c;
  c.pri = int(s.pri);
  c.early = int(s.early);
  c.late = int(s.late);
  c.cpi_len = int(s.cpi_len);
  c.arm_clock = arm;
  return c;
}

// Runs to the last of count pulses from first, disables before the flywheel
// would add one, and lets the last window leave the output. Returns the
// trigger levels up to the disable.
std::vector<uint8_t> finish_pulses(Env& env, int64_t first, int count, const Scene& s) {
  env.run(first + int64_t(count - 1) * s.pri + 1000 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  std::vector<uint8_t> levels = env.trigger_levels;
  env.run(3000);
  return levels;
}

std::vector<PlanPulse> plan_of(const TriggerResult& r, const Scene* a, const Scene* b = nullptr,
                               uint32_t b_first = 0) {
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    bool second = b && e.pulse >= b_first;
    p.scene = second ? b : a;
    p.scene_index = second ? int64_t(e.pulse - b_first) : int64_t(e.pulse);
    plan.push_back(p);
  }
  return plan;
}

// =============================================================================
// Records and log
// =============================================================================

uint64_t record_field(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

struct RecordFields {
  uint64_t cpi, scene_id, pulses, broken, gain_shift, gain_fine, trigger_faults, set_faults;
};

RecordFields fields(const Record& r) {
  RecordFields f;
  f.set_faults = record_field(r, 0, 8);
  f.trigger_faults = record_field(r, 8, 8);
  f.gain_fine = record_field(r, 144, 16);
  f.gain_shift = record_field(r, 160, 6);
  f.broken = record_field(r, 166, 1);
  f.pulses = record_field(r, 167, 11);
  f.scene_id = record_field(r, 178, 32);
  f.cpi = record_field(r, 210, 16);
  return f;
}

void print_log(const std::vector<LogEntry>& entries) {
  for (const LogEntry& e : entries) std::printf("  log %s\n", to_string(e).c_str());
}

// =============================================================================
// Enable, disable and re-enable in quick succession
// =============================================================================

// One run of the flywheel: the clocks of its first trigger and its end, and
// the number of priming commands that its enables give
struct Run {
  int64_t start = 0;
  int64_t first = 0;
  int64_t end = 0;
  int primings = 0;
};

enum class Place { Enable, SetDone, Pulses };

// Where the disable is placed, and the gap to the next enable. After pulses,
// the disable is the one that ends the run before, and a gap of -1 enables
// again in the clock after STATUS.IDLE is seen.
struct Toggle {
  Place place;
  int to_disable;  // clocks from the enable response, or from the finished set
  int to_enable;   // clocks from the disable response
};

void toggle_runs(Env& env, const std::vector<Toggle>& toggles) {
  const int pulses_per_run = 3;
  Scene s = moving_scene(0x7A, 2);
  env.converter.config.amplitude = 8000;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));

  // Writes with no random delay, so the gaps are exact
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
  std::mt19937 rng(env.seed);
  std::uniform_real_distribution<double> offset(50.0, kClockPs - 50.0);
  std::vector<Run> runs;
  auto pulse_run = [&](Run& run, bool wait) {
    env.expect_eq("STATUS.IDLE while enabled", 0, env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE);
    run.first = int64_t(env.input.size()) + kToggleTriggerDelay;
    for (int p = 0; p < pulses_per_run; ++p) env.trigger.at_cycle(run.first + int64_t(p) * s.pri, offset(rng), 6);
    env.run(run.first + int64_t(pulses_per_run - 1) * s.pri + 1000 - int64_t(env.input.size()));
    env.expect_eq("STATUS.RUNNING", PRT_STATUS_RUNNING, env.read(PRT_REG_STATUS) & PRT_STATUS_RUNNING);
    env.write(PRT_REG_CTRL, kManual);
    run.end = int64_t(env.input.size());
    if (wait && !wait_idle(env)) env.error("block not idle after the disable");
  };

  // One plain run first, so that later runs follow an issued pulse
  Run warm;
  warm.start = int64_t(env.input.size());
  warm.primings = 1;
  size_t computes_before = env.compute_clocks.size();
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  pulse_run(warm, true);
  runs.push_back(warm);
  int64_t set_time = 0;
  if (env.compute_clocks.size() > computes_before && !env.set_done_clocks.empty()) {
    int64_t prime = env.compute_clocks[computes_before];
    for (int64_t c : env.set_done_clocks) {
      if (c > prime) {
        set_time = c - prime;
        break;
      }
    }
  }
  std::printf("priming set finished %lld clocks after its compute command\n", (long long)set_time);
  if (set_time <= 0) env.error("no finished set after the priming command");

  for (size_t k = 0; k < toggles.size(); ++k) {
    const Toggle& t = toggles[k];
    Run run;
    size_t before = env.compute_clocks.size();
    int64_t enabled = int64_t(env.input.size());
    int64_t disabled = enabled;
    if (t.place == Place::Pulses) {
      // The run before ended with its disable and a set in the shadow
      run.start = enabled;
      run.primings = 1;
      if (t.to_enable < 0) {
        if (!wait_idle(env)) env.error("block not idle after the disable");
      } else {
        env.run(t.to_enable);
      }
    } else {
      run.start = enabled;
      run.primings = 2;
      env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
      enabled = int64_t(env.input.size());
      if (t.place == Place::SetDone) {
        env.run_until([&] { return env.compute_clocks.size() > before; }, 100);
        int64_t prime = env.compute_clocks.size() > before ? env.compute_clocks[before] : enabled;
        // A write takes about two clocks to take effect after it starts
        int64_t at = prime + set_time + t.to_disable - 2;
        env.run(std::max<int64_t>(0, at - int64_t(env.input.size())));
      } else {
        env.run(t.to_disable);
      }
      env.write(PRT_REG_CTRL, kManual);
      disabled = int64_t(env.input.size());
      env.run(t.to_enable);
    }
    env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
    int64_t reenabled = int64_t(env.input.size());
    bool next_after_pulses = k + 1 < toggles.size() && toggles[k + 1].place == Place::Pulses;
    pulse_run(run, !next_after_pulses);

    // Clocks relative to the first priming command, for the log
    std::vector<int64_t> primes;
    for (size_t i = before; i < env.compute_clocks.size() && env.compute_clocks[i] < run.first; ++i) {
      primes.push_back(env.compute_clocks[i]);
    }
    int64_t origin = primes.empty() ? enabled : primes.front();
    int64_t done = -1;
    for (int64_t c : env.set_done_clocks) {
      if (c > origin && done < 0) done = c - origin;
    }
    const char* place = t.place == Place::Enable ? "enable" : t.place == Place::SetDone ? "set done" : "pulses";
    std::printf("toggle after %s %d/%d: set done %+lld, disable response %+lld, enable response %+lld, "
                "primings at",
                place, t.to_disable, t.to_enable, (long long)done, (long long)(disabled - origin),
                (long long)(reenabled - origin));
    for (int64_t c : primes) std::printf(" %+lld", (long long)(c - origin));
    std::printf("\n");
    runs.push_back(run);
  }
  env.run(3000);

  // Trigger decisions run by run, numbering on from the last issued pulse
  TriggerResult all;
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  std::vector<size_t> run_pulses;
  for (const Run& run : runs) {
    std::vector<uint8_t> levels(size_t(run.end), 0);
    for (int64_t n = run.start; n < run.end; ++n) levels[size_t(n)] = env.trigger_levels[size_t(n)];
    TriggerConfig c = trigger_config(s, run.first);
    c.first_pulse = next_pulse;
    c.first_cpi = next_cpi;
    TriggerResult r = decide_triggers(levels, c);
    run_pulses.push_back(r.pulses.size());
    if (r.pulses.size() != size_t(pulses_per_run)) env.error("trigger model gives a run without its pulses");
    if (!r.pulses.empty()) {
      next_pulse = r.pulses.back().pulse + 1;
      next_cpi = r.pulses.back().cpi + 1;
    }
    all.pulses.insert(all.pulses.end(), r.pulses.begin(), r.pulses.end());
    all.faults.insert(all.faults.end(), r.faults.begin(), r.faults.end());
    all.triggers += r.triggers;
  }

  // Each pulse against the bit-true model, every sample
  std::vector<PlanPulse> plan = plan_of(all, &s);
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "enable toggle, bit-true");

  // One compute command per priming and per pulse strobe, run by run
  for (size_t k = 0; k < runs.size(); ++k) {
    int64_t from = runs[k].start;
    int64_t to = k + 1 < runs.size() ? runs[k + 1].start : int64_t(env.output.size());
    auto within = [&](const std::vector<int64_t>& clocks) {
      return uint64_t(std::count_if(clocks.begin(), clocks.end(), [&](int64_t c) { return c >= from && c < to; }));
    };
    uint64_t strobes = within(env.strobe_clocks);
    env.expect_eq("run " + std::to_string(k) + " pulse strobes", run_pulses[k], strobes);
    env.expect_eq("run " + std::to_string(k) + " compute commands", uint64_t(runs[k].primings) + strobes,
                  within(env.compute_clocks));
  }

  // Counters, records and log as the specification gives them
  env.expect_eq("PULSES counter", all.pulses.size(), counter(env, PRT_CNT_PULSES));
  env.expect_eq("TRIGGERS counter", uint64_t(all.triggers), counter(env, PRT_CNT_TRIGGERS));
  env.expect_eq("SET_LATE counter", 0, counter(env, PRT_CNT_SET_LATE));
  env.expect_eq("SET_STALE counter", 0, counter(env, PRT_CNT_SET_STALE));
  std::map<uint32_t, int> cpi_pulses;
  for (const PulseEvent& e : all.pulses) ++cpi_pulses[e.cpi];
  env.expect_eq("records written", cpi_pulses.size(), env.records.size());
  env.expect_eq("CPIS counter", cpi_pulses.size(), counter(env, PRT_CNT_CPIS));
  for (const Record& rec : env.records) {
    RecordFields f = fields(rec);
    std::string what = "record of CPI " + std::to_string(f.cpi);
    auto found = cpi_pulses.find(uint32_t(f.cpi));
    if (found == cpi_pulses.end()) {
      env.error(what + " has no pulses in the plan");
      continue;
    }
    env.expect_eq(what + " scene_id", s.scene_id, f.scene_id);
    env.expect_eq(what + " pulses", uint64_t(found->second), f.pulses);
    env.expect_eq(what + " broken", found->second != int(s.cpi_len), f.broken);
    env.expect_eq(what + " set_faults", 0, f.set_faults);
    env.expect_eq(what + " trigger_faults", 0, f.trigger_faults);
    env.expect_eq(what + " gain_shift", 17, f.gain_shift);
    env.expect_eq(what + " gain_fine", 0x8000, f.gain_fine);
  }
  std::vector<LogEntry> log = env.drain_log();
  if (!all.faults.empty()) env.error("trigger model logs faults for exact triggers");
  if (!log.empty()) {
    env.error("log holds " + std::to_string(log.size()) + " entries, expected none");
    print_log(log);
  }
}

void enable_toggle(Env& env) {
  toggle_runs(env, {{Place::Enable, 0, 0},    {Place::Enable, 1, 1},    {Place::Enable, 4, 3},
                    {Place::SetDone, -6, 0},  {Place::SetDone, -2, 1},  {Place::SetDone, 0, 0},
                    {Place::SetDone, 3, 2},   {Place::SetDone, 8, 6},   {Place::SetDone, -4, 10},
                    {Place::SetDone, 0, 20},  {Place::SetDone, 2, 40},  {Place::SetDone, 40, 0},
                    {Place::SetDone, 60, 1},  {Place::SetDone, 100, 0}, {Place::SetDone, 100, 2},
                    {Place::Pulses, 0, 0},    {Place::Pulses, 0, 1},    {Place::Pulses, 0, 5},
                    {Place::Pulses, 0, 300},  {Place::Pulses, 0, -1}});
}

// Seven of the toggles above, every place, and the disable just before and
// at the finished set
void enable_toggle_short(Env& env) {
  toggle_runs(env, {{Place::Enable, 0, 0},
                    {Place::Enable, 4, 3},
                    {Place::SetDone, -2, 1},
                    {Place::SetDone, 0, 0},
                    {Place::SetDone, 100, 0},
                    {Place::Pulses, 0, 1},
                    {Place::Pulses, 0, -1}});
}

// =============================================================================
// Doorbell and AXI4-Lite in the first clock after reset
// =============================================================================

// Starts an operation in the current clock and runs until it completes
LiteOp access(Env& env, bool write, uint32_t address, uint32_t data = 0) {
  LiteOp op;
  op.write = write;
  op.address = address;
  op.data = data;
  env.lite.start(op);
  if (!env.run_until([&] { return !env.lite.busy(); }, 200)) env.error("AXI4-Lite access timed out");
  return env.lite.result();
}

void expect_first_clock(Env& env, const LiteOp& op, const std::string& what) {
  if (op.write) {
    env.expect_eq(what + ", AW accepted in the first clock", 0, uint64_t(int64_t(op.aw_clock)));
    env.expect_eq(what + ", W accepted in the first clock", 0, uint64_t(int64_t(op.w_clock)));
  } else {
    env.expect_eq(what + ", AR accepted in the first clock", 0, uint64_t(int64_t(op.ar_clock)));
  }
}

// The descriptor address registers reset to zero, so a doorbell in the
// first clock after reset fetches from address 0
void doorbell_after_reset(Env& env) {
  Scene s = moving_scene(0x5D, 4);
  env.memory.write(0, encode(s));
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
  env.reset(5);
  LiteOp ring = access(env, true, PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  expect_first_clock(env, ring, "doorbell");
  env.expect_eq("doorbell response", 0, ring.resp);
  uint32_t result = env.wait_result();
  env.expect_eq("DESC_RESULT", PRT_DESC_RESULT_DONE | REASON_OK, result);
  env.expect_eq("SCENE_ACTIVE", s.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  env.expect_eq("DESC_ACCEPTED", 1, counter(env, PRT_CNT_DESC_ACCEPTED));
  env.expect_eq("DESC_REJECTED", 0, counter(env, PRT_CNT_DESC_REJECTED));
  env.expect_eq("IRQ_STATUS", PRT_IRQ_DESC_DONE, env.read(PRT_REG_IRQ_STATUS));
  env.expect_eq("descriptor bursts", 99, uint64_t(env.memory.bursts()));

  // The scene runs from there, bit-exact
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  for (int p = 0; p < 4; ++p) env.trigger.at_cycle(first + int64_t(p) * s.pri, 900.0, 6);
  TriggerResult r = decide_triggers(finish_pulses(env, first, 4, s), trigger_config(s, first));
  std::vector<PlanPulse> plan = plan_of(r, &s);
  env.expect_eq("pulses", 4, plan.size());
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "scene fetched after reset, bit-true");
  std::vector<LogEntry> log = env.drain_log();
  env.expect_eq("log entries", 0, log.size());
  print_log(log);
}

// A reset in the middle of a running scene, then an access in the first clock
// after it, and every register back at its reset value
void axil_after_reset_mid_scene(Env& env) {
  Scene s = moving_scene(0x5E, 2);
  std::mt19937 rng(env.seed);
  env.converter.config.amplitude = 8000;
  env.converter.config.ovr_rate = 0.001;
  bring_up(env);

  struct Expect {
    uint32_t address;
    uint32_t value;
    const char* name;
  };
  const Expect resets[] = {
      {PRT_REG_STATUS, PRT_STATUS_IDLE, "STATUS"},
      {PRT_REG_CTRL, 0, "CTRL"},
      {PRT_REG_SCENE_ACTIVE, 0, "SCENE_ACTIVE"},
      {PRT_REG_DESC_RESULT, 0, "DESC_RESULT"},
      {PRT_REG_IRQ_STATUS, 0, "IRQ_STATUS"},
      {PRT_REG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
      {PRT_REG_COUNTER(PRT_CNT_PULSES), 0, "PULSES"},
      {PRT_REG_COUNTER(PRT_CNT_TRIGGERS), 0, "TRIGGERS"},
      {PRT_REG_COUNTER(PRT_CNT_CPIS), 0, "CPIS"},
      {PRT_REG_COUNTER(PRT_CNT_OVR_PULSES), 0, "OVR_PULSES"},
      {PRT_REG_RECORD(0), 0, "RECORD[0]"},
      {PRT_REG_RECORD(7), 0, "RECORD[7]"},
      {PRT_REG_LOG_STATUS, 0, "LOG_STATUS"},
      {PRT_REG_TRIG_CFG, PRT_TRIG_CFG_RESET, "TRIG_CFG"},
      {PRT_REG_AGC_MANUAL, PRT_AGC_MANUAL_RESET, "AGC_MANUAL"},
  };
  // STATUS.BANK_FREE is left out, because its value with no scene is not given
  auto check_resets = [&](const std::string& when) {
    for (const Expect& e : resets) {
      uint32_t mask = e.address == PRT_REG_STATUS ? ~uint32_t(PRT_STATUS_BANK_FREE) : ~0u;
      int resp = -1;
      uint32_t value = env.read(e.address, &resp);
      env.expect_eq(std::string(e.name) + " " + when, e.value & mask, value & mask);
    }
  };

  // First-clock accesses, each after its own reset mid-pulse
  const LiteOp accesses[] = {
      {false, PRT_REG_STATUS, 0, 0xF, 0, false},
      {false, PRT_REG_RECORD(0), 0, 0xF, 0, false},
      {true, PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL, 0xF, 0, false},
      {false, PRT_REG_COUNTER(PRT_CNT_PULSES), 0, 0xF, 0, false},
  };
  for (const LiteOp& a : accesses) {
    env.lite.ready_rate = 0.7;
    env.lite.max_wait = 3;
    env.write(PRT_REG_CTRL, kManual);
    env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
    env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE | PRT_CTRL_DC_ENABLE);
    int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
    for (int p = 0; p < 4; ++p) env.trigger.at_cycle(first + int64_t(p) * s.pri, 900.0, 6);
    env.run(first + 3 * int64_t(s.pri) + 100 + int64_t(rng() % 700) - int64_t(env.input.size()));
    env.expect_eq("records before the reset", 1, env.records.size());
    env.expect_eq("STATUS.RUNNING before the reset", PRT_STATUS_RUNNING,
                  env.read(PRT_REG_STATUS) & PRT_STATUS_RUNNING);

    env.lite.ready_rate = 1.0;
    env.lite.max_wait = 0;
    env.reset(2 + int(rng() % 4));
    LiteOp op = access(env, a.write, a.address, a.data);
    std::string what = std::string(a.write ? "write" : "read") + " of 0x" + std::to_string(a.address);
    expect_first_clock(env, op, what);
    env.expect_eq(what + " response", 0, op.resp);
    if (a.write) {
      env.expect_eq("IRQ_ENABLE written in the first clock", a.data, env.read(a.address));
      env.write(a.address, 0);
    } else {
      for (const Expect& e : resets) {
        if (e.address != a.address) continue;
        uint32_t mask = e.address == PRT_REG_STATUS ? ~uint32_t(PRT_STATUS_BANK_FREE) : ~0u;
        env.expect_eq(std::string(e.name) + " in the first clock after reset", e.value & mask, op.data & mask);
      }
    }
    check_resets("after reset");
    bool quiet = true;
    for (const OutputClock& o : env.output) {
      quiet = quiet && !o.dac.pulse_marker && !o.record_valid && o.dac.ovr == 0;
      for (int l = 0; l < kLanes; ++l) quiet = quiet && o.dac.lane[size_t(l)] == Cplx16{};
    }
    if (!quiet) env.error("output not quiet after a reset mid-scene");
  }
}

// =============================================================================
// Doorbells back to back, and while a scene is pending
// =============================================================================

void doorbell_busy(Env& env) {
  Scene a = moving_scene(0xA6, 4);
  Scene b = moving_scene(0xB6, 4);
  b.target[0].vy = -b.target[0].vy;
  env.memory.write(kDescA, encode(a));
  env.memory.write(kDescB, encode(b));
  env.memory.write(kDescC, encode(moving_scene(0xC6, 4)));
  bring_up(env);
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;

  // A second doorbell right after the first one is refused, and the running
  // fetch still writes its own result
  env.write(PRT_REG_DESC_ADDR_LO, uint32_t(kDescA));
  LiteOp first = access(env, true, PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  env.write(PRT_REG_DESC_ADDR_LO, uint32_t(kDescC));
  LiteOp second = access(env, true, PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  env.expect_eq("doorbell responses", 0, uint64_t(first.resp | second.resp));
  uint32_t refused = env.read(PRT_REG_DESC_RESULT);
  env.expect_eq("DESC_RESULT after the refusal", PRT_DESC_RESULT_DONE | PRT_DESC_RESULT_FETCHING | REASON_BUSY,
                refused);
  env.expect_eq("IRQ_STATUS.DESC_REJECT", PRT_IRQ_DESC_REJECT, env.read(PRT_REG_IRQ_STATUS) & PRT_IRQ_DESC_REJECT);
  env.expect_eq("DESC_RESULT of the first fetch", PRT_DESC_RESULT_DONE | REASON_OK, env.wait_result());
  env.expect_eq("SCENE_ACTIVE", a.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  env.expect_eq("descriptor bursts", 99, uint64_t(env.memory.bursts()));

  // Scene B pending while A runs: back-to-back doorbells are refused, in the
  // fetch and after it
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t start = int64_t(env.input.size()) + kFirstTriggerDelay;
  const int pulses = 6;
  for (int p = 0; p < pulses; ++p) env.trigger.at_cycle(start + int64_t(p) * a.pri, 900.0, 6);
  env.run(start + 200 - int64_t(env.input.size()));
  env.write(PRT_REG_DESC_ADDR_LO, uint32_t(kDescB));
  access(env, true, PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  env.write(PRT_REG_DESC_ADDR_LO, uint32_t(kDescC));
  access(env, true, PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  env.expect_eq("DESC_RESULT of B", PRT_DESC_RESULT_DONE | REASON_OK, env.wait_result());
  env.expect_eq("STATUS.PENDING", PRT_STATUS_PENDING, env.read(PRT_REG_STATUS) & PRT_STATUS_PENDING);
  env.expect_eq("SCENE_PENDING", b.scene_id, env.read(PRT_REG_SCENE_PENDING));
  access(env, true, PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  env.expect_eq("DESC_RESULT while B is pending", PRT_DESC_RESULT_DONE | REASON_BUSY,
                env.read(PRT_REG_DESC_RESULT));
  env.expect_eq("SCENE_PENDING after the refusal", b.scene_id, env.read(PRT_REG_SCENE_PENDING));
  std::vector<uint8_t> levels = finish_pulses(env, start, pulses, a);
  env.expect_eq("SCENE_ACTIVE after the swap", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  // B swaps in at pulse 4, the first of CPI 1, and C's data was never used
  TriggerResult r = decide_triggers(levels, trigger_config(a, start));
  std::vector<PlanPulse> plan = plan_of(r, &a, &b, 4);
  env.expect_eq("pulses", uint64_t(pulses), plan.size());
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "doorbells refused with BUSY, bit-true");

  env.expect_eq("DESC_ACCEPTED", 2, counter(env, PRT_CNT_DESC_ACCEPTED));
  env.expect_eq("DESC_REJECTED", 3, counter(env, PRT_CNT_DESC_REJECTED));
  std::vector<LogEntry> log = env.drain_log();
  int busy = 0;
  for (const LogEntry& e : log) busy += e.code == LOG_DESC_REJECT && e.info == uint32_t(REASON_BUSY);
  env.expect_eq("log entries", 3, log.size());
  env.expect_eq("BUSY log entries", 3, uint64_t(busy));
  print_log(log);
}

// =============================================================================
// Reset in the middle of a descriptor fetch with the memory stalling
// =============================================================================

void reset_mid_fetch(Env& env) {
  Scene a = moving_scene(0xA7, 4);
  env.memory.write(kDescA, encode(a));
  env.memory.config.ar_ready_rate = 0.3;
  env.memory.config.r_valid_rate = 0.2;
  env.memory.config.latency_min = 20;
  env.memory.config.latency_max = 120;
  std::mt19937 rng(env.seed);
  const int cuts[] = {2, 3, 40, 900, 2500};
  for (int cut : cuts) {
    bring_up(env);
    int before = env.memory.bursts();
    env.doorbell(kDescA);
    env.run(cut + int(rng() % 5));
    bool fetching = (env.read(PRT_REG_DESC_RESULT) & PRT_DESC_RESULT_FETCHING) != 0;
    if (!fetching) env.error("fetch over before the reset at " + std::to_string(cut));
    if (env.memory.bursts() == before && cut > 100) env.error("no burst issued before the reset");

    // The interconnect is reset with the block, and the first clock after
    // reset takes a new doorbell
    env.lite.ready_rate = 1.0;
    env.lite.max_wait = 0;
    env.reset(1 + int(rng() % 3));
    env.write(PRT_REG_DESC_ADDR_LO, uint32_t(kDescA));
    LiteOp status = access(env, false, PRT_REG_STATUS);
    env.expect_eq("STATUS.SCENE_VALID after reset", 0, status.data & PRT_STATUS_SCENE_VALID);
    env.expect_eq("STATUS.FETCHING after reset", 0, status.data & PRT_STATUS_FETCHING);
    env.expect_eq("DESC_RESULT after reset", 0, env.read(PRT_REG_DESC_RESULT));
    env.lite.ready_rate = 0.7;
    env.lite.max_wait = 3;
    int start = env.memory.bursts();
    env.doorbell(kDescA);
    env.expect_eq("DESC_RESULT after the new fetch", PRT_DESC_RESULT_DONE | REASON_OK,
                  env.wait_result(400000));
    env.expect_eq("bursts of the new fetch", 99, uint64_t(env.memory.bursts() - start));
    env.expect_eq("SCENE_ACTIVE", a.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
    env.expect_eq("DESC_ACCEPTED", 1, counter(env, PRT_CNT_DESC_ACCEPTED));
  }

  // The scene fetched last runs bit-exact
  env.memory.config = MemoryConfig();
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  for (int p = 0; p < 3; ++p) env.trigger.at_cycle(first + int64_t(p) * a.pri, 900.0, 6);
  TriggerResult r = decide_triggers(finish_pulses(env, first, 3, a), trigger_config(a, first));
  std::vector<PlanPulse> plan = plan_of(r, &a);
  env.expect_eq("pulses", 3, plan.size());
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "scene after resets in mid-fetch, bit-true");
}

// =============================================================================
// Log read while entries arrive
// =============================================================================

// Expected entries: trigger faults, then one per pulse and kind of the gate
std::vector<LogEntry> expected_entries(const TriggerResult& triggers, const SamplePathResult& sample) {
  std::vector<LogEntry> log;
  for (const TriggerFault& f : triggers.faults) log.push_back(f.entry);
  for (const auto& item : sample.pulse_counts) {
    auto add = [&](int code, int count) {
      if (count > 0) log.push_back({code, item.first & 0xFFFF, uint32_t(std::min(count, 65535))});
    };
    add(LOG_OVERRANGE, item.second.overrange);
    add(LOG_GAP, item.second.gaps);
    if (kBuild == Build::W) add(LOG_LANE_MISMATCH, item.second.lane_mismatch);
  }
  return log;
}

// Software polls the log all through a run with faults in every pulse, so
// that entries arrive in the clocks of its pops; nothing may be lost, added
// or changed
void log_read_while_filling(Env& env) {
  Scene s = moving_scene(0x5F, 4);
  const int pulses = 10;
  env.converter.config.amplitude = 8000;
  env.converter.config.ovr_rate = 0.004;
  env.converter.config.gap_rate = 0.004;
  env.converter.config.partial_rate = 0.004;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  std::mt19937 rng(env.seed);
  for (int p = 0; p < pulses; ++p) {
    env.trigger.at_cycle(first + int64_t(p) * s.pri, 900.0, 6);
    // A glitch in every PRI but the last
    if (p + 1 < pulses) env.trigger.at_cycle(first + int64_t(p) * s.pri + 800 + rng() % 2000, 500.0, 2);
  }

  std::vector<LogEntry> seen;
  auto poll = [&]() {
    uint32_t held = env.read(PRT_REG_LOG_STATUS) & PRT_LOG_COUNT_MASK;
    for (uint32_t i = 0; i < held; ++i) {
      uint32_t info = env.read(PRT_REG_LOG_DATA_LO);
      uint32_t high = env.read(PRT_REG_LOG_DATA_HI);
      if (!(high & PRT_LOG_VALID)) {
        env.error("log entry counted in LOG_STATUS but not valid");
        break;
      }
      LogEntry e;
      e.code = int((high & PRT_LOG_CODE_MASK) >> PRT_LOG_CODE_SHIFT);
      e.pulse = (high & PRT_LOG_PULSE_MASK) >> PRT_LOG_PULSE_SHIFT;
      e.info = info;
      seen.push_back(e);
    }
  };
  int64_t stop = first + int64_t(pulses - 1) * s.pri + 1000;
  while (int64_t(env.input.size()) < stop) poll();
  env.write(PRT_REG_CTRL, kManual);
  std::vector<uint8_t> levels = env.trigger_levels;
  if (!wait_idle(env)) env.error("block not idle after the disable");
  env.run(3000);
  poll();

  TriggerResult r = decide_triggers(levels, trigger_config(s, first));
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  std::vector<PlanPulse> plan = plan_of(r, &s);
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "log read while filling, bit-true");
  std::vector<LogEntry> expected = expected_entries(r, bit);
  auto order = [](const LogEntry& a, const LogEntry& b) {
    return std::tie(a.code, a.pulse, a.info) < std::tie(b.code, b.pulse, b.info);
  };
  std::printf("%zu log entries read while the run went on, %zu expected\n", seen.size(), expected.size());
  std::sort(expected.begin(), expected.end(), order);
  std::sort(seen.begin(), seen.end(), order);
  if (seen != expected) {
    env.error("log entries differ from the model");
    for (const LogEntry& e : expected) std::printf("  expected %s\n", to_string(e).c_str());
    for (const LogEntry& e : seen) std::printf("  seen     %s\n", to_string(e).c_str());
  }
  env.expect_eq("LOG_OVERFLOW counter", 0, counter(env, PRT_CNT_LOG_OVERFLOW));
  env.expect_eq("LOG_STATUS at the end", 0, env.read(PRT_REG_LOG_STATUS) & PRT_LOG_COUNT_MASK);
  env.expect_eq("GLITCHES counter", uint64_t(r.glitches), counter(env, PRT_CNT_GLITCHES));
  if (r.glitches != pulses - 1) env.error("stimulus does not give a glitch in every PRI");
}

// =============================================================================
// Record snapshot read across a record strobe
// =============================================================================

// RECORD[0] is read at clocks around the strobe of each new record, then
// RECORD[1..7]. The eight words must always come from one record: the old one
// when RECORD[0] is accepted in the clock of o_record_valid or earlier, and
// the new one when it is accepted in the next clock or later (Interface
// specification, status record).
void record_snapshot(Env& env) {
  Scene s = moving_scene(0x60, 2);
  const int cpis = 9;
  const int pulses = 2 * cpis;
  const int offsets[cpis - 1] = {-8, -4, -3, -2, -1, 0, 1, 3};
  env.converter.config.amplitude = 8000;
  env.converter.config.ovr_rate = 0.002;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  for (int p = 0; p < pulses; ++p) env.trigger.at_cycle(first + int64_t(p) * s.pri, 900.0, 6);
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;

  struct Snapshot {
    int64_t ar_clock;
    std::array<uint32_t, 8> words;
  };
  std::vector<Snapshot> snapshots;
  for (int j = 1; j < cpis; ++j) {
    // Marker of the CPI's first pulse as the interface gives it; the record
    // of the CPI before is due in the clock after it
    int64_t marker = first + int64_t(2 * j) * s.pri + s.gate_delay + kLatencyClocks + s.coarse_delay;
    int64_t start = marker + 1 + offsets[j - 1];
    env.run(start - int64_t(env.input.size()));
    Snapshot snap;
    LiteOp op = access(env, false, PRT_REG_RECORD(0));
    snap.ar_clock = start + op.ar_clock;
    snap.words[0] = op.data;
    for (int w = 1; w < 8; ++w) snap.words[size_t(w)] = env.read(PRT_REG_RECORD(w));
    snapshots.push_back(snap);
  }
  std::vector<uint8_t> levels = finish_pulses(env, first, pulses, s);
  if (!wait_idle(env)) env.error("block not idle after the disable");
  env.run(2500);

  TriggerResult r = decide_triggers(levels, trigger_config(s, first));
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  env.expect_eq("records", uint64_t(cpis), env.records.size());
  for (size_t i = 0; i < env.records.size(); ++i) {
    RecordFields f = fields(env.records[i]);
    env.expect_eq("record " + std::to_string(i) + " cpi", i, f.cpi);
    env.expect_eq("record " + std::to_string(i) + " pulses", 2, f.pulses);
  }
  const std::array<uint32_t, 8> reset_words{};
  for (size_t k = 0; k < snapshots.size() && k < env.records.size(); ++k) {
    const Snapshot& snap = snapshots[k];
    const std::array<uint32_t, 8>& old_words = k > 0 ? env.records[k - 1].words : reset_words;
    const Record& new_record = env.records[k];
    int64_t strobe = new_record.cycle;
    bool is_old = snap.words == old_words;
    bool is_new = snap.words == new_record.words;
    std::printf("RECORD[0] read %+lld clocks from the strobe of the record of CPI %zu: %s\n",
                (long long)(snap.ar_clock - strobe), k, is_new ? "new" : is_old ? "old" : "torn");
    std::string what = "snapshot " + std::to_string(k);
    if (snap.ar_clock - strobe != offsets[k]) {
      env.error(what + ": RECORD[0] accepted " + std::to_string(snap.ar_clock - strobe) +
                " clocks from the strobe, planned " + std::to_string(offsets[k]));
    }
    if (!is_old && !is_new) env.error(what + " matches neither record");
    if (snap.ar_clock <= strobe && !is_old) {
      env.error(what + " accepted in or before the clock of o_record_valid is not the old record");
    }
    if (snap.ar_clock > strobe && !is_new) {
      env.error(what + " accepted after the clock of o_record_valid is not the new record");
    }
  }
}

// =============================================================================
// Log overflow under traffic
// =============================================================================

// A glitch, an early trigger, overrange and gaps in every PRI, with no reads,
// fill the log; the earliest 64 entries are kept and the rest counted
void log_overflow(Env& env) {
  Scene s = moving_scene(0x61, 4);
  const int pulses = 20;
  env.converter.config.amplitude = 8000;
  env.converter.config.ovr_rate = 0.004;
  env.converter.config.gap_rate = 0.004;
  env.converter.config.partial_rate = 0.004;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_ALL);
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  std::mt19937 rng(env.seed);
  for (int p = 0; p < pulses; ++p) {
    int64_t ref = first + int64_t(p) * s.pri;
    env.trigger.at_cycle(ref, 900.0, 6);
    if (p + 1 == pulses) continue;
    env.trigger.at_cycle(ref + 700 + rng() % 1500, 500.0, 2);
    env.trigger.at_cycle(ref + s.pri - s.early - 100 - rng() % 800, 400.0, 6);
  }
  std::vector<uint8_t> levels = finish_pulses(env, first, pulses, s);
  if (!wait_idle(env)) env.error("block not idle after the disable");

  TriggerResult r = decide_triggers(levels, trigger_config(s, first));
  env.expect_eq("pulses", uint64_t(pulses), r.pulses.size());
  std::vector<PlanPulse> plan = plan_of(r, &s);
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "log overflow, bit-true");
  std::vector<LogEntry> expected = expected_entries(r, bit);
  const uint64_t depth = PRT_LOG_DEPTH;
  std::printf("%zu entries expected for a log of %llu\n", expected.size(), (unsigned long long)depth);
  if (expected.size() <= depth + 8) env.error("stimulus does not overfill the log");

  env.expect_eq("LOG_STATUS", depth, env.read(PRT_REG_LOG_STATUS) & PRT_LOG_COUNT_MASK);
  env.expect_eq("LOG_OVERFLOW counter", expected.size() - depth, counter(env, PRT_CNT_LOG_OVERFLOW));
  env.expect_eq("IRQ_STATUS.LOG_OVERFLOW", PRT_IRQ_LOG_OVERFLOW,
                env.read(PRT_REG_IRQ_STATUS) & PRT_IRQ_LOG_OVERFLOW);
  if (!env.output.back().irq) env.error("o_irq low with LOG_OVERFLOW pending and enabled");
  std::vector<LogEntry> kept = env.drain_log();
  env.expect_eq("entries read", depth, kept.size());
  env.expect_eq("LOG_DATA_HI valid when empty", 0, env.read(PRT_REG_LOG_DATA_HI) & PRT_LOG_VALID);

  // Kept entries come from the model's list, and every pulse but the last
  // two kept ones is complete, because the log keeps the oldest
  auto order = [](const LogEntry& a, const LogEntry& b) {
    return std::tie(a.code, a.pulse, a.info) < std::tie(b.code, b.pulse, b.info);
  };
  std::vector<LogEntry> rest = expected;
  std::sort(rest.begin(), rest.end(), order);
  uint32_t last = 0;
  for (const LogEntry& e : kept) {
    auto found = std::find(rest.begin(), rest.end(), e);
    if (found == rest.end()) {
      env.error("kept entry not predicted: " + to_string(e));
      continue;
    }
    rest.erase(found);
    last = std::max(last, e.pulse);
  }
  for (const LogEntry& e : rest) {
    if (e.pulse + 2 <= last) env.error("older entry dropped: " + to_string(e));
  }
}

// =============================================================================
// AXI4-Lite read against the acceptance of a write
// =============================================================================

// A read of the register being written returns the old value when its
// address is accepted no later than the write, and the new value from the
// second clock after the write is accepted
void axil_same_clock(Env& env) {
  struct Case {
    uint32_t address;
    uint32_t mask;
    uint8_t strobe;
    int aw_delay, w_delay, ar_delay;
    bool after_reset;
  };
  const Case cases[] = {
      {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0xF, 0, 0, 0, true},  {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0xF, 0, 0, 0, false},
      {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0x5, 0, 4, 0, false}, {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0xF, 0, 4, 4, false},
      {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0xA, 0, 4, 6, false}, {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0xF, 4, 0, 4, false},
      {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0x3, 4, 0, 6, false}, {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0xF, 3, 3, 0, false},
      {PRT_REG_DESC_ADDR_LO, 0xFFFFFFFF, 0xF, 0, 0, 2, false}, {PRT_REG_ENV_LOW, 0x0000FFFF, 0xF, 2, 1, 2, true},
      {PRT_REG_ENV_LOW, 0x0000FFFF, 0x2, 1, 1, 1, false},      {PRT_REG_ENV_LOW, 0x0000FFFF, 0xF, 1, 1, 3, false},
  };
  std::mt19937 rng(env.seed);
  env.reset(8);
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
  int same_clock = 0;
  for (const Case& c : cases) {
    uint32_t old_value = rng() & c.mask;
    uint32_t new_value = rng();
    if (c.after_reset) {
      env.reset(3);
      old_value = 0;
    } else {
      env.write(c.address, old_value);
    }
    uint32_t bytes = 0;
    for (int b = 0; b < 4; ++b) bytes |= (c.strobe >> b & 1u) ? 0xFFu << (8 * b) : 0u;
    uint32_t written = ((old_value & ~bytes) | (new_value & bytes)) & c.mask;

    LiteOp op;
    op.write = true;
    op.address = c.address;
    op.data = new_value;
    op.strobe = c.strobe;
    op.read_too = true;
    op.read_address = c.address;
    op.aw_delay = c.aw_delay;
    op.w_delay = c.w_delay;
    op.ar_delay = c.ar_delay;
    env.lite.start(op);
    if (!env.run_until([&] { return !env.lite.busy(); }, 200)) env.error("AXI4-Lite access timed out");
    const LiteOp& r = env.lite.result();
    int accepted = std::max(r.aw_clock, r.w_clock);
    char text[200];
    std::snprintf(text, sizeof(text), "0x%03x strobe %x: AW %d, W %d, AR %d", c.address, c.strobe, r.aw_clock,
                  r.w_clock, r.ar_clock);
    std::printf("%s, read 0x%08x (old 0x%08x, new 0x%08x)\n", text, r.read_data, old_value, written);
    if (c.after_reset && c.aw_delay == 0 && c.w_delay == 0 && c.ar_delay == 0) {
      expect_first_clock(env, r, text);
      env.expect_eq(std::string(text) + ", AR accepted in the first clock", 0, uint64_t(int64_t(r.ar_clock)));
    }
    env.expect_eq(std::string(text) + ", write response", 0, r.resp);
    env.expect_eq(std::string(text) + ", read response", 0, r.read_resp);
    if (r.ar_clock == accepted) ++same_clock;
    if (r.ar_clock <= accepted) env.expect_eq(std::string(text) + ", read before the write", old_value, r.read_data);
    if (r.ar_clock >= accepted + 2) env.expect_eq(std::string(text) + ", read after the write", written, r.read_data);
    env.expect_eq(std::string(text) + ", value after the write", written, env.read(c.address));
  }
  if (same_clock == 0) env.error("no read was accepted in the clock of its write");
}

// =============================================================================
// Doorbell while the old bank is still in use
// =============================================================================

// B swaps in at pulse 4. Until B's first window reaches the output the old
// bank holds A, so a doorbell is refused with BUSY and BANK_FREE is low;
// after it C is fetched and swaps in at pulse 8
void doorbell_bank_in_use(Env& env) {
  Scene a = moving_scene(0xA8, 4);
  Scene b = moving_scene(0xB8, 4);
  Scene c = moving_scene(0xC8, 4);
  b.target[0].vy = -b.target[0].vy;
  c.target[1].vy = -c.target[1].vy;
  const int pulses = 12;
  env.memory.write(kDescB, encode(b));
  env.memory.write(kDescC, encode(c));
  env.converter.config.amplitude = 8000;
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  for (int p = 0; p < pulses; ++p) env.trigger.at_cycle(first + int64_t(p) * a.pri, 900.0, 6);
  env.run(first + 200 - int64_t(env.input.size()));
  env.expect_eq("scene B", REASON_OK, env.load_scene(b, kDescB));
  env.expect_eq("BANK_FREE with B pending", 0, env.read(PRT_REG_STATUS) & PRT_STATUS_BANK_FREE);

  // After the swap at the strobe of pulse 3, before pulse 4's window leaves
  env.run(first + 3 * int64_t(a.pri) + 600 - int64_t(env.input.size()));
  env.expect_eq("SCENE_ACTIVE after the swap", b.scene_id, env.read(PRT_REG_SCENE_ACTIVE));
  uint32_t status = env.read(PRT_REG_STATUS);
  env.expect_eq("PENDING after the swap", 0, status & PRT_STATUS_PENDING);
  env.expect_eq("BANK_FREE before B's first window", 0, status & PRT_STATUS_BANK_FREE);
  env.write(PRT_REG_DESC_ADDR_LO, uint32_t(kDescC));
  env.write(PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  env.expect_eq("DESC_RESULT with the old bank in use", PRT_DESC_RESULT_DONE | REASON_BUSY,
                env.read(PRT_REG_DESC_RESULT));

  // B's first marker leaves with output clock ref + gate_delay + latency + D
  int64_t marker = first + 4 * int64_t(a.pri) + b.gate_delay + kLatencyClocks + b.coarse_delay;
  env.run(marker + 20 - int64_t(env.input.size()));
  env.expect_eq("BANK_FREE after B's first window", PRT_STATUS_BANK_FREE,
                env.read(PRT_REG_STATUS) & PRT_STATUS_BANK_FREE);
  env.write(PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  env.expect_eq("scene C", PRT_DESC_RESULT_DONE | REASON_OK, env.wait_result());
  env.expect_eq("SCENE_PENDING", c.scene_id, env.read(PRT_REG_SCENE_PENDING));
  std::vector<uint8_t> levels = finish_pulses(env, first, pulses, a);
  env.expect_eq("SCENE_ACTIVE at the end", c.scene_id, env.read(PRT_REG_SCENE_ACTIVE));

  TriggerResult r = decide_triggers(levels, trigger_config(a, first));
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    p.scene = e.pulse < 4 ? &a : e.pulse < 8 ? &b : &c;
    p.scene_index = int64_t(e.pulse % 4);
    plan.push_back(p);
  }
  env.expect_eq("pulses", uint64_t(pulses), plan.size());
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "scenes A, B and C, bit-true");
  env.expect_eq("DESC_ACCEPTED", 3, counter(env, PRT_CNT_DESC_ACCEPTED));
  env.expect_eq("DESC_REJECTED", 1, counter(env, PRT_CNT_DESC_REJECTED));
  std::vector<LogEntry> log = env.drain_log();
  env.expect_eq("log entries", 1, log.size());
  if (!log.empty()) {
    env.expect_eq("log code", LOG_DESC_REJECT, uint64_t(log[0].code));
    env.expect_eq("log info", REASON_BUSY, log[0].info);
    // The pulse of the last output marker, pulse 3's
    env.expect_eq("log pulse", 3, log[0].pulse);
  }
}

// =============================================================================
// Trigger train across the re-arm after a drain
// =============================================================================

// The block is enabled again while it drains, so it primes in the clock
// after its flush. A train of triggers, one every 8 clocks, is placed across
// that clock, so that the first one it accepts meets the priming command and
// the shadow flag as the flush leaves them. The accepted trigger is found
// from the output marker; every pulse must still play its own set.
void rearm_trigger_train(Env& env) {
  Scene s = moving_scene(0x7B, 2);
  const int pulses_per_run = 3;
  const int trains = 6;
  env.converter.config.amplitude = 8000;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;

  struct TrainRun {
    int64_t start = 0;
    int64_t first = 0;
    int64_t end = 0;
    int primings = 1;
  };
  std::vector<TrainRun> runs;
  const int64_t echo_offset = s.gate_delay + kLatencyClocks + s.coarse_delay;

  // Pulses after the accepted first one, then a disable with the next set in
  // the shadow and an enable in the next clocks
  auto finish_run = [&](TrainRun& run) {
    for (int p = 1; p < pulses_per_run; ++p) env.trigger.at_cycle(run.first + int64_t(p) * s.pri, 900.0, 6);
    env.run(run.first + int64_t(pulses_per_run - 1) * s.pri + 1000 - int64_t(env.input.size()));
    env.write(PRT_REG_CTRL, kManual);
    run.end = int64_t(env.input.size());
    env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  };

  // First run, and one drain with a plain trigger after it to measure the
  // clock of the priming command from the disable
  TrainRun run;
  run.start = int64_t(env.input.size());
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  run.first = int64_t(env.input.size()) + kToggleTriggerDelay;
  env.trigger.at_cycle(run.first, 900.0, 6);
  finish_run(run);
  runs.push_back(run);
  size_t before = env.compute_clocks.size();
  int64_t disabled = run.end;
  env.run_until([&] { return env.compute_clocks.size() > before; }, 20000);
  int64_t prime_delay = env.compute_clocks.size() > before ? env.compute_clocks[before] - disabled : -1;
  std::printf("priming %lld clocks after the disable response\n", (long long)prime_delay);
  if (prime_delay <= 0) {
    env.error("no priming command after the drain");
    return;
  }
  run = TrainRun();
  run.start = disabled;
  run.first = int64_t(env.input.size()) + kToggleTriggerDelay;
  env.trigger.at_cycle(run.first, 900.0, 6);
  finish_run(run);
  runs.push_back(run);

  // Trains shifted by a few clocks each time across the priming clock
  for (int k = 0; k < trains; ++k) {
    TrainRun train;
    train.start = runs.back().end;
    int64_t prime = train.start + prime_delay;
    int64_t from = prime - 12 + k * 3;
    std::vector<int64_t> clocks;
    size_t computes = env.compute_clocks.size();
    size_t strobes = env.strobe_clocks.size();
    int64_t look_from = int64_t(env.output.size());
    env.run(std::max<int64_t>(0, from - 2 - int64_t(env.input.size())));

    // Triggers until the first pulse strobe, so that few early ones follow
    for (int i = 0; i < 80 && env.strobe_clocks.size() == strobes; ++i) {
      clocks.push_back(from + 8 * i);
      env.trigger.at_cycle(clocks.back(), 300.0 + 300.0 * (i % 7), 6);
      env.run(clocks.back() + 6 - int64_t(env.input.size()));
    }
    bool marked = env.run_until(
        [&] {
          for (int64_t c = look_from; c < int64_t(env.output.size()); ++c) {
            if (env.output[size_t(c)].dac.pulse_marker) return true;
          }
          return false;
        },
        2000);
    int64_t marker = -1;
    for (int64_t c = look_from; c < int64_t(env.output.size()) && marker < 0; ++c) {
      if (env.output[size_t(c)].dac.pulse_marker) marker = c;
    }
    int64_t actual_prime = env.compute_clocks.size() > computes ? env.compute_clocks[computes] : -1;
    if (!marked || marker < 0) {
      env.error("train " + std::to_string(k) + " gives no pulse");
      return;
    }
    train.first = marker - echo_offset;
    std::printf("train %d: triggers from %+lld to %+lld of the priming command, pulse at %+lld\n", k,
                (long long)(from - actual_prime), (long long)(clocks.back() - actual_prime),
                (long long)(train.first - actual_prime));
    if (std::find(clocks.begin(), clocks.end(), train.first) == clocks.end()) {
      env.error("train " + std::to_string(k) + ": the pulse is not on a trigger of the train");
    }
    finish_run(train);
    runs.push_back(train);
  }
  env.write(PRT_REG_CTRL, kManual);
  if (!wait_idle(env)) env.error("block not idle after the disable");
  env.run(3000);

  // Decisions run by run, from the accepted trigger on
  TriggerResult all;
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  std::vector<size_t> run_pulses;
  for (const TrainRun& r : runs) {
    std::vector<uint8_t> levels(size_t(r.end), 0);
    for (int64_t n = r.start; n < r.end; ++n) levels[size_t(n)] = env.trigger_levels[size_t(n)];
    TriggerConfig c = trigger_config(s, r.first);
    c.first_pulse = next_pulse;
    c.first_cpi = next_cpi;
    TriggerResult d = decide_triggers(levels, c);
    run_pulses.push_back(d.pulses.size());
    if (d.pulses.size() != size_t(pulses_per_run)) env.error("trigger model gives a run without its pulses");
    if (!d.pulses.empty()) {
      next_pulse = d.pulses.back().pulse + 1;
      next_cpi = d.pulses.back().cpi + 1;
    }
    all.pulses.insert(all.pulses.end(), d.pulses.begin(), d.pulses.end());
    all.faults.insert(all.faults.end(), d.faults.begin(), d.faults.end());
    all.triggers += d.triggers;
    all.early += d.early;
  }
  std::vector<PlanPulse> plan = plan_of(all, &s);
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "trigger trains across the re-arm, bit-true");

  for (size_t k = 0; k < runs.size(); ++k) {
    int64_t from = runs[k].start;
    int64_t to = k + 1 < runs.size() ? runs[k + 1].start : int64_t(env.output.size());
    auto within = [&](const std::vector<int64_t>& clocks) {
      return uint64_t(std::count_if(clocks.begin(), clocks.end(), [&](int64_t c) { return c >= from && c < to; }));
    };
    uint64_t strobes = within(env.strobe_clocks);
    env.expect_eq("run " + std::to_string(k) + " pulse strobes", run_pulses[k], strobes);
    env.expect_eq("run " + std::to_string(k) + " compute commands", uint64_t(runs[k].primings) + strobes,
                  within(env.compute_clocks));
  }
  env.expect_eq("PULSES counter", all.pulses.size(), counter(env, PRT_CNT_PULSES));
  env.expect_eq("TRIGGERS counter", uint64_t(all.triggers), counter(env, PRT_CNT_TRIGGERS));
  env.expect_eq("EARLY counter", uint64_t(all.early), counter(env, PRT_CNT_EARLY));
  env.expect_eq("SET_LATE counter", 0, counter(env, PRT_CNT_SET_LATE));
  env.expect_eq("SET_STALE counter", 0, counter(env, PRT_CNT_SET_STALE));
  std::vector<LogEntry> expected;
  for (const TriggerFault& f : all.faults) expected.push_back(f.entry);
  std::vector<LogEntry> seen = env.drain_log();
  auto order = [](const LogEntry& a, const LogEntry& b) {
    return std::tie(a.code, a.pulse, a.info) < std::tie(b.code, b.pulse, b.info);
  };
  std::sort(expected.begin(), expected.end(), order);
  std::sort(seen.begin(), seen.end(), order);
  if (seen != expected) {
    env.error("log differs from the model");
    for (const LogEntry& e : expected) std::printf("  expected %s\n", to_string(e).c_str());
    for (const LogEntry& e : seen) std::printf("  seen     %s\n", to_string(e).c_str());
  }
}

// =============================================================================
// Trigger train across the re-arm after a loss of lock
// =============================================================================

// Records of every CPI from the plan and the trigger faults: pulses, broken
// on a lock loss or a short CPI, and the trigger faults of its pulses
void check_cpi_records(Env& env, const TriggerResult& all, const Scene& s) {
  std::map<uint32_t, uint32_t> cpi_of;
  std::map<uint32_t, int> pulses;
  std::map<uint32_t, int> faults;
  std::set<uint32_t> lost;
  for (const PulseEvent& e : all.pulses) {
    cpi_of[e.pulse & 0xFFFF] = e.cpi;
    ++pulses[e.cpi];
  }
  for (const TriggerFault& f : all.faults) {
    auto found = cpi_of.find(f.entry.pulse);
    if (found == cpi_of.end()) continue;
    if (f.entry.code == LOG_LOCK_LOST) lost.insert(found->second);
    if (f.entry.code != LOG_LOCK_LOST) ++faults[found->second];
  }
  env.expect_eq("records written", pulses.size(), env.records.size());
  for (const Record& rec : env.records) {
    RecordFields f = fields(rec);
    std::string what = "record of CPI " + std::to_string(f.cpi);
    auto found = pulses.find(uint32_t(f.cpi));
    if (found == pulses.end()) {
      env.error(what + " has no pulses in the plan");
      continue;
    }
    bool broken = found->second != int(s.cpi_len) || lost.count(uint32_t(f.cpi));
    env.expect_eq(what + " pulses", uint64_t(found->second), f.pulses);
    env.expect_eq(what + " broken", broken, f.broken);
    env.expect_eq(what + " trigger_faults", uint64_t(faults[uint32_t(f.cpi)]), f.trigger_faults);
    env.expect_eq(what + " set_faults", 0, f.set_faults);
  }
}

// Triggers stop after two pulses, two flywheel pulses follow and lock is
// lost. The block drains and primes again at once, and a train of triggers
// across that priming command re-arms it.
void lock_loss_trigger_train(Env& env) {
  Scene s = moving_scene(0x7C, 2);
  const int losses = 5;
  env.converter.config.amplitude = 8000;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
  const int64_t echo_offset = s.gate_delay + kLatencyClocks + s.coarse_delay;

  struct Segment {
    int64_t start = 0;
    int64_t first = 0;
    int64_t end = 0;
  };
  std::vector<Segment> segments;
  Segment seg;
  seg.start = int64_t(env.input.size());
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  seg.first = int64_t(env.input.size()) + kToggleTriggerDelay;
  env.trigger.at_cycle(seg.first, 900.0, 6);
  int64_t prime_delay = -1;
  for (int k = 0; k <= losses; ++k) {
    // Second triggered pulse, then two flywheel pulses and the loss
    env.trigger.at_cycle(seg.first + s.pri, 900.0, 6);
    auto issued = [&] {
      return std::count_if(env.strobe_clocks.begin(), env.strobe_clocks.end(),
                           [&](int64_t c) { return c >= seg.first - 1; });
    };
    if (!env.run_until([&] { return issued() >= 4; }, seg.first + 6 * int64_t(s.pri) - int64_t(env.input.size()))) {
      env.error("no flywheel pulses after the triggers stopped");
      return;
    }
    int64_t last_strobe = env.strobe_clocks.back();

    if (k == 0) {
      // Clock of the priming command from the last flywheel strobe
      auto primed = [&] { return !env.compute_clocks.empty() && env.compute_clocks.back() > last_strobe + s.pri; };
      if (!env.run_until(primed, 20000)) {
        env.error("no priming command after the loss of lock");
        return;
      }
      prime_delay = env.compute_clocks.back() - last_strobe;
      std::printf("priming %lld clocks after the last flywheel strobe\n", (long long)prime_delay);
      seg.end = int64_t(env.input.size());
      segments.push_back(seg);
      seg = Segment();
      seg.start = int64_t(env.input.size());
      seg.first = seg.start + kToggleTriggerDelay;
      env.trigger.at_cycle(seg.first, 900.0, 6);
      continue;
    }

    int64_t from = last_strobe + prime_delay - 12 + 2 * k;
    seg.end = from - 1;
    segments.push_back(seg);
    seg = Segment();
    seg.start = from - 1;
    env.run(std::max<int64_t>(0, from - 2 - int64_t(env.input.size())));
    std::vector<int64_t> clocks;
    size_t before = env.strobe_clocks.size();
    int64_t look_from = int64_t(env.output.size());
    for (int i = 0; i < 80 && env.strobe_clocks.size() == before; ++i) {
      clocks.push_back(from + 8 * i);
      env.trigger.at_cycle(clocks.back(), 300.0 + 300.0 * (i % 7), 6);
      env.run(clocks.back() + 6 - int64_t(env.input.size()));
    }
    env.run(300);
    int64_t marker = -1;
    for (int64_t c = look_from; c < int64_t(env.output.size()) && marker < 0; ++c) {
      if (env.output[size_t(c)].dac.pulse_marker) marker = c;
    }
    if (marker < 0) {
      env.error("train " + std::to_string(k) + " gives no pulse");
      return;
    }
    seg.first = marker - echo_offset;
    int64_t prime = -1;
    for (int64_t c : env.compute_clocks) {
      if (c <= seg.first) prime = c;
    }
    std::printf("train %d: triggers from %+lld to %+lld of the priming command, pulse at %+lld\n", k,
                (long long)(from - prime), (long long)(clocks.back() - prime), (long long)(seg.first - prime));
    if (std::find(clocks.begin(), clocks.end(), seg.first) == clocks.end()) {
      env.error("train " + std::to_string(k) + ": the pulse is not on a trigger of the train");
    }
  }

  // The last segment ends with a disable after its second pulse
  env.trigger.at_cycle(seg.first + s.pri, 900.0, 6);
  env.run(seg.first + s.pri + 1000 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  seg.end = int64_t(env.input.size());
  segments.push_back(seg);
  if (!wait_idle(env)) env.error("block not idle after the disable");
  env.run(3000);

  TriggerResult all;
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  for (const Segment& g : segments) {
    std::vector<uint8_t> levels(size_t(g.end), 0);
    for (int64_t n = g.start; n < g.end; ++n) levels[size_t(n)] = env.trigger_levels[size_t(n)];
    TriggerConfig c = trigger_config(s, g.first);
    c.first_pulse = next_pulse;
    c.first_cpi = next_cpi;
    c.missing_limit = 3;
    TriggerResult d = decide_triggers(levels, c);
    if (!d.pulses.empty()) {
      next_pulse = d.pulses.back().pulse + 1;
      next_cpi = d.pulses.back().cpi + 1;
    }
    all.pulses.insert(all.pulses.end(), d.pulses.begin(), d.pulses.end());
    all.faults.insert(all.faults.end(), d.faults.begin(), d.faults.end());
    all.triggers += d.triggers;
    all.missing += d.missing;
    all.early += d.early;
    all.lock_lost += d.lock_lost;
  }
  env.expect_eq("losses of lock in the model", uint64_t(losses + 1), uint64_t(all.lock_lost));
  std::vector<PlanPulse> plan = plan_of(all, &s);
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "trigger trains after losses of lock, bit-true");

  env.expect_eq("PULSES counter", all.pulses.size(), counter(env, PRT_CNT_PULSES));
  env.expect_eq("TRIGGERS counter", uint64_t(all.triggers), counter(env, PRT_CNT_TRIGGERS));
  env.expect_eq("MISSING counter", uint64_t(all.missing), counter(env, PRT_CNT_MISSING));
  env.expect_eq("EARLY counter", uint64_t(all.early), counter(env, PRT_CNT_EARLY));
  env.expect_eq("LOCK_LOST counter", uint64_t(all.lock_lost), counter(env, PRT_CNT_LOCK_LOST));
  env.expect_eq("SET_LATE counter", 0, counter(env, PRT_CNT_SET_LATE));
  env.expect_eq("SET_STALE counter", 0, counter(env, PRT_CNT_SET_STALE));
  check_cpi_records(env, all, s);
  std::vector<LogEntry> expected;
  for (const TriggerFault& f : all.faults) expected.push_back(f.entry);
  std::vector<LogEntry> seen = env.drain_log();
  auto order = [](const LogEntry& a, const LogEntry& b) {
    return std::tie(a.code, a.pulse, a.info) < std::tie(b.code, b.pulse, b.info);
  };
  std::sort(expected.begin(), expected.end(), order);
  std::sort(seen.begin(), seen.end(), order);
  if (seen != expected) {
    env.error("log differs from the model");
    for (const LogEntry& e : expected) std::printf("  expected %s\n", to_string(e).c_str());
    for (const LogEntry& e : seen) std::printf("  seen     %s\n", to_string(e).c_str());
  }
}

Register r_enable_toggle("enable_toggle", enable_toggle);
Register r_enable_toggle_short("enable_toggle_short", enable_toggle_short);
Register r_doorbell_after_reset("doorbell_after_reset", doorbell_after_reset);
Register r_axil_after_reset_mid_scene("axil_after_reset_mid_scene", axil_after_reset_mid_scene);
Register r_doorbell_busy("doorbell_busy", doorbell_busy);
Register r_reset_mid_fetch("reset_mid_fetch", reset_mid_fetch);
Register r_log_read_while_filling("log_read_while_filling", log_read_while_filling);
Register r_record_snapshot("record_snapshot", record_snapshot);
Register r_log_overflow("log_overflow", log_overflow);
Register r_axil_same_clock("axil_same_clock", axil_same_clock);
Register r_doorbell_bank_in_use("doorbell_bank_in_use", doorbell_bank_in_use);
Register r_rearm_trigger_train("rearm_trigger_train", rearm_trigger_train);
Register r_lock_loss_trigger_train("lock_loss_trigger_train", lock_loss_trigger_train);

}  // namespace
}  // namespace tb
