// =============================================================================
// tb_tests.cpp : top-level tests
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <set>

#include "prt_cw.h"
#include "prt_record.h"
#include "prt_scene_double.h"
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
const Gain kUnity{17, 0x8000};

Scene quiet_scene(uint32_t id) {
  Scene s;
  s.scene_id = id;
  s.pri = 3840;
  s.cpi_len = 8;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = 512;
  s.coarse_delay = 0;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

// Samples of delay per metre of range at the build's sample rate
double samples_per_metre() { return 2.0 * samples_per_clock(kBuild) * kClockHz / kLightSpeed; }

// Range in metres of a programmed delay under the scene's K_delay
double range_for(const Scene& s, double programmed) {
  double total = programmed + double(samples_per_clock(kBuild)) * kLatencyClocks;
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

// One scatterer on the +y axis whose programmed delay is S * D + d + f
// samples. A scene without K_delay gets the physical one, and a scene without
// an amplitude scale gets one that puts this echo near fraction of full scale
void add_echo(Scene& s, double programmed, double fraction) {
  const double lsb = std::ldexp(1.0, 20);
  if (s.k_delay == 0) s.k_delay = uint64_t(std::llround(samples_per_metre() / lsb * std::ldexp(1.0, 56)));
  int64_t y = std::llround(range_for(s, programmed) * lsb);
  if (s.amp_scale == 0) {
    double range = double(y) / lsb;
    double scale = fraction * 131072.0 * range * range / std::ldexp(1.0, 27);
    s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
  }
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].y = y;
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
}

void bring_up(Env& env, uint32_t trig_cfg = 0x304) {
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, trig_cfg);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
}

int64_t enable(Env& env, uint32_t extra = 0) {
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE | extra);
  return int64_t(env.input.size());
}

TriggerConfig trigger_config(const Scene& s, int64_t arm, int glitch = 4, int missing = 3) {
  TriggerConfig c;
  c.pri = int(s.pri);
  c.early = int(s.early);
  c.late = int(s.late);
  c.cpi_len = int(s.cpi_len);
  c.glitch_len = glitch;
  c.missing_limit = missing;
  c.arm_clock = arm;
  return c;
}

// Triggers every pri clocks from first, each with a random sub-clock rise
// and a jitter of up to jitter clocks either way
void periodic(Env& env, int64_t first, int count, int pri, int jitter, std::mt19937& rng) {
  std::uniform_real_distribution<double> offset(0.0, kClockPs * 0.999);
  std::uniform_int_distribution<int> shift(-jitter, jitter);
  for (int k = 0; k < count; ++k) {
    int64_t cycle = first + int64_t(k) * pri + (k ? shift(rng) : 0);
    env.trigger.at_cycle(cycle, offset(rng), 6);
  }
}

std::vector<PlanPulse> plan_of(const TriggerResult& r, const std::function<const Scene*(uint32_t)>& scene_of,
                               const std::function<int64_t(uint32_t)>& index_of) {
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    p.scene = scene_of(e.pulse);
    p.scene_index = index_of(e.pulse);
    plan.push_back(p);
  }
  return plan;
}

// Bit-exact comparison with the bit-true model over the whole run
void compare_bit_true(Env& env, const std::vector<PlanPulse>& plan, const std::string& what) {
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), what + ", bit-true");
}

// =============================================================================
// Log, counters and records
// =============================================================================

std::vector<LogEntry> expected_log(const TriggerResult& triggers, const SamplePathResult& sample) {
  std::vector<LogEntry> log;
  for (const TriggerFault& f : triggers.faults) log.push_back(f.entry);
  for (const auto& item : sample.pulse_counts) {
    const PulseCounts& c = item.second;
    auto add = [&](int code, int count) {
      if (count > 0) log.push_back({code, item.first & 0xFFFF, uint32_t(std::min(count, 65535))});
    };
    add(LOG_OVERRANGE, c.overrange);
    add(LOG_GAP, c.gaps);
    if (kBuild == Build::W) add(LOG_LANE_MISMATCH, c.lane_mismatch);
  }
  return log;
}

void check_log(Env& env, std::vector<LogEntry> expected) {
  std::vector<LogEntry> seen = env.drain_log();
  auto order = [](const LogEntry& a, const LogEntry& b) {
    return std::tie(a.code, a.pulse, a.info) < std::tie(b.code, b.pulse, b.info);
  };
  std::sort(expected.begin(), expected.end(), order);
  std::sort(seen.begin(), seen.end(), order);
  if (seen == expected) return;
  env.error("log has " + std::to_string(seen.size()) + " entries, expected " + std::to_string(expected.size()));
  for (const LogEntry& e : expected) std::printf("  expected %s\n", to_string(e).c_str());
  for (const LogEntry& e : seen) std::printf("  seen     %s\n", to_string(e).c_str());
}

uint32_t counter(Env& env, int index) { return env.read(PRT_REG_COUNTER(index)); }

void check_trigger_counters(Env& env, const TriggerResult& r) {
  env.expect_eq("PULSES counter", r.pulses.size(), counter(env, 0));
  env.expect_eq("TRIGGERS counter", uint64_t(r.triggers), counter(env, 1));
  env.expect_eq("GLITCHES counter", uint64_t(r.glitches), counter(env, 2));
  env.expect_eq("EARLY counter", uint64_t(r.early), counter(env, 3));
  env.expect_eq("MISSING counter", uint64_t(r.missing), counter(env, 4));
  env.expect_eq("LATE counter", uint64_t(r.late), counter(env, 5));
  env.expect_eq("LOCK_LOST counter", uint64_t(r.lock_lost), counter(env, 6));
}

uint64_t record_field(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((r.words[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

struct RecordFields {
  uint64_t cpi, scene_id, pulses, broken, gain_shift, gain_fine, out_saturations, trigger_faults, set_faults;
};

RecordFields fields(const Record& r) {
  RecordFields f;
  f.set_faults = record_field(r, 0, 8);
  f.trigger_faults = record_field(r, 8, 8);
  f.out_saturations = record_field(r, 48, 32);
  f.gain_fine = record_field(r, 144, 16);
  f.gain_shift = record_field(r, 160, 6);
  f.broken = record_field(r, 166, 1);
  f.pulses = record_field(r, 167, 11);
  f.scene_id = record_field(r, 178, 32);
  f.cpi = record_field(r, 210, 16);
  return f;
}

// Records of the CPIs whose last window has left by the end of the run
void check_records(Env& env, const TriggerResult& r, const SamplePathResult& sample, const Scene& scene) {
  std::map<uint32_t, int> pulses;
  std::map<uint32_t, int64_t> last_end;
  for (size_t i = 0; i < r.pulses.size(); ++i) {
    ++pulses[r.pulses[i].cpi];
    last_end[r.pulses[i].cpi] = sample.marker_clocks[i] + scene.gate_width + 64;
  }
  int64_t end = int64_t(env.output.size());
  for (const auto& item : pulses) {
    if (item.second < int(scene.cpi_len) || last_end[item.first] + 200 > end) continue;
    const Record* found = nullptr;
    for (const Record& rec : env.records) {
      if (fields(rec).cpi == item.first) found = &rec;
    }
    if (!found) {
      env.error("no status record for CPI " + std::to_string(item.first));
      continue;
    }
    RecordFields f = fields(*found);
    env.expect_eq("record scene_id", scene.scene_id, f.scene_id);
    env.expect_eq("record pulses", uint64_t(item.second), f.pulses);
    env.expect_eq("record broken", 0, f.broken);
    env.expect_eq("record gain_shift", 17, f.gain_shift);
    env.expect_eq("record gain_fine", 0x8000, f.gain_fine);
    env.expect_eq("record set_faults", 0, f.set_faults);
  }
}

// =============================================================================
// Registers and reset
// =============================================================================

void test_axil_after_reset(Env& env) {
  env.reset(8);
  // First clock after reset: a read and a write of the same register
  int resp = -1;
  env.expect_eq("ID", PRT_ID_VALUE, env.read(PRT_REG_ID, &resp));
  env.expect_eq("ID response", 0, resp);
  uint32_t version = env.read(PRT_REG_VERSION);
  env.expect_eq("VERSION", PRT_VERSION_VALUE | (kBuild == Build::M ? PRT_VERSION_BUILD_M : 0), version);
  env.expect_eq("VERSION major", 1, PRT_VERSION_MAJOR(version));
  env.expect_eq("VERSION minor", 2, PRT_VERSION_MINOR(version));
  env.expect_eq("VERSION Doppler capability", PRT_VERSION_CAP_DOPPLER, version & PRT_VERSION_CAP_DOPPLER);
  env.expect_eq("VERSION continuous-wave capability", PRT_VERSION_CAP_CW, version & PRT_VERSION_CAP_CW);
  env.expect_eq("CTRL reset", 0, env.read(PRT_REG_CTRL));
  env.expect_eq("TRIG_CFG reset", PRT_TRIG_CFG_RESET, env.read(PRT_REG_TRIG_CFG));
  env.expect_eq("AGC_TARGET reset", PRT_AGC_TARGET_RESET, env.read(PRT_REG_AGC_TARGET));
  env.expect_eq("AGC_MANUAL reset", PRT_AGC_MANUAL_RESET, env.read(PRT_REG_AGC_MANUAL));
  env.expect_eq("DESC_RESULT reset", 0, env.read(PRT_REG_DESC_RESULT));
  env.expect_eq("SCENE_ACTIVE reset", 0, env.read(PRT_REG_SCENE_ACTIVE));
  env.expect_eq("LOG_STATUS reset", 0, env.read(PRT_REG_LOG_STATUS));
  uint32_t status = env.read(PRT_REG_STATUS);
  env.expect_eq("STATUS.SCENE_VALID after reset", 0, status & PRT_STATUS_SCENE_VALID);
  env.expect_eq("STATUS.IDLE after reset", PRT_STATUS_IDLE, status & PRT_STATUS_IDLE);

  // Plain storage with byte strobes
  env.write(PRT_REG_DESC_ADDR_LO, 0x12345670);
  env.write(PRT_REG_DESC_ADDR_LO, 0xAB000000, 0x8);
  env.expect_eq("DESC_ADDR_LO strobes", 0xAB345670, env.read(PRT_REG_DESC_ADDR_LO));
  env.expect_eq("ENV_HIGH", 0, env.read(PRT_REG_ENV_HIGH));
  env.write(PRT_REG_ENV_HIGH, 0xFFFFFFFF);
  env.expect_eq("ENV_HIGH field", 0xFFFF, env.read(PRT_REG_ENV_HIGH));

  // Read-only write ignored with OKAY, unmapped address answers SLVERR
  env.expect_eq("write to ID response", 0, env.write(PRT_REG_ID, 0));
  env.expect_eq("ID after write", PRT_ID_VALUE, env.read(PRT_REG_ID));
  env.expect_eq("unmapped write response", 2, env.write(0x7F0, 1));
  env.expect_eq("unmapped read data", 0, env.read(0x7F0, &resp));
  env.expect_eq("unmapped read response", 2, resp);

  // Reset in mid-access, then an access in the first clock after it
  LiteOp op;
  op.write = true;
  op.address = PRT_REG_IRQ_ENABLE;
  op.data = 0x3F;
  env.lite.start(op);
  env.tick();
  env.reset(3);
  env.expect_eq("IRQ_ENABLE after reset", 0, env.read(PRT_REG_IRQ_ENABLE));
  env.write(PRT_REG_IRQ_ENABLE, 0x15);
  env.expect_eq("IRQ_ENABLE", 0x15, env.read(PRT_REG_IRQ_ENABLE));
  env.run(20);
}

void test_reset_output_quiet(Env& env) {
  // From random initial state the output must be zero after every reset
  for (int length : {8, 1, 3}) {
    env.reset(length);
    env.run(200);
    for (size_t m = 0; m < env.output.size(); ++m) {
      const OutputClock& o = env.output[m];
      bool quiet = o.dac.ovr == 0 && !o.dac.pulse_marker && !o.dac.cpi_marker && !o.record_valid;
      for (int l = 0; l < kLanes; ++l) quiet = quiet && o.dac.lane[l] == Cplx16{};
      if (!quiet) {
        env.error("output not zero in clock " + std::to_string(m) + " after a reset of " + std::to_string(length) +
                  " clocks");
        break;
      }
    }
  }
}

void test_first_scene(Env& env) {
  bring_up(env);
  Scene a = quiet_scene(0xA1);
  env.expect_eq("first scene result", REASON_OK, env.load_scene(a, kDescA));
  env.expect_eq("SCENE_ACTIVE", 0xA1, env.read(PRT_REG_SCENE_ACTIVE));
  uint32_t status = env.read(PRT_REG_STATUS);
  env.expect_eq("STATUS.SCENE_VALID", PRT_STATUS_SCENE_VALID, status & PRT_STATUS_SCENE_VALID);
  env.expect_eq("STATUS.PENDING", 0, status & PRT_STATUS_PENDING);
  env.expect_eq("IRQ_STATUS.DESC_DONE", PRT_IRQ_DESC_DONE, env.read(PRT_REG_IRQ_STATUS) & PRT_IRQ_DESC_DONE);
  env.expect_eq("DESC_ACCEPTED", 1, counter(env, 12));
  env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_ALL);
  env.expect_eq("IRQ cleared", 0, env.read(PRT_REG_IRQ_STATUS));
  // 1,577 beats from a 4 KB aligned address: 98 bursts of 16 and one of 9
  env.expect_eq("descriptor bursts", 99, uint64_t(env.memory.bursts()));
}

// =============================================================================
// Descriptor rejects
// =============================================================================

void expect_reject(Env& env, const char* what, int reason, int result, uint32_t active) {
  env.expect_eq(std::string(what) + " reason", uint64_t(reason), uint64_t(result));
  env.expect_eq(std::string(what) + " keeps the active scene", active, env.read(PRT_REG_SCENE_ACTIVE));
}

void test_desc_rejects(Env& env) {
  bring_up(env);
  Scene a = quiet_scene(0xA);
  a.pri = 38400;
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));

  // B passes WINDOW against A's PRI but not against its own
  Scene b = quiet_scene(0xB);
  b.gate_width = 2000;
  expect_reject(env, "WINDOW", REASON_WINDOW, env.load_scene(b, kDescB), 0xA);

  Scene c = quiet_scene(0xC);
  expect_reject(env, "CRC", REASON_CRC, env.load_scene(c, kDescB, true), 0xA);
  Scene r = quiet_scene(0xD);
  r.early = 385;
  expect_reject(env, "RANGE early", REASON_RANGE, env.load_scene(r, kDescB), 0xA);
  r = quiet_scene(0xD);
  r.cpi_len = 0;
  expect_reject(env, "RANGE cpi_len", REASON_RANGE, env.load_scene(r, kDescB), 0xA);

  // Misaligned address and error responses
  env.memory.write(kDescC + 8, encode(quiet_scene(0xE)));
  env.doorbell(kDescC + 8);
  expect_reject(env, "BUS misaligned", REASON_BUS, int(env.wait_result() & 7), 0xA);
  env.memory.error_region(kDescC + 0x2000, kDescC + 0x2010, 2);
  expect_reject(env, "BUS SLVERR", REASON_BUS, env.load_scene(quiet_scene(0xE), kDescC), 0xA);
  env.memory.clear_errors();
  env.memory.error_region(kDescC + 0x6000, kDescC + 0x6010, 3);
  expect_reject(env, "BUS DECERR", REASON_BUS, env.load_scene(quiet_scene(0xE), kDescC), 0xA);
  env.memory.clear_errors();

  // A doorbell while a fetch runs is BUSY and leaves the fetch alone
  Scene f = quiet_scene(0xF);
  env.memory.write(kDescB, encode(f));
  env.doorbell(kDescB);
  env.write(PRT_REG_DOORBELL, PRT_DOORBELL_RING);
  uint32_t busy = env.read(PRT_REG_DESC_RESULT);
  env.expect_eq("BUSY reason", REASON_BUSY, busy & 7);
  env.expect_eq("BUSY keeps fetching", PRT_DESC_RESULT_FETCHING, busy & PRT_DESC_RESULT_FETCHING);
  env.expect_eq("fetch after BUSY", REASON_OK, env.wait_result() & 7);
  env.expect_eq("SCENE_ACTIVE after disabled load", 0xF, env.read(PRT_REG_SCENE_ACTIVE));

  env.expect_eq("DESC_REJECTED", 8, counter(env, 13));
  std::vector<LogEntry> log;
  for (int reason : {REASON_WINDOW, REASON_CRC, REASON_RANGE, REASON_RANGE, REASON_BUS, REASON_BUS, REASON_BUS,
                     REASON_BUSY}) {
    log.push_back({LOG_DESC_REJECT, 0, uint32_t(reason)});
  }
  check_log(env, log);
}

// =============================================================================
// Pulses with a quiet scene: markers, numbering, log, counters, records
// =============================================================================

struct QuietRun {
  Scene scene;
  TriggerResult triggers;
  SamplePathResult expected;
};

QuietRun quiet_run(Env& env, Scene scene, int pulses, int jitter) {
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(scene, kDescA));
  int64_t enabled = enable(env);
  int64_t first = enabled + kFirstTriggerDelay;
  periodic(env, first, pulses, int(scene.pri), jitter, rng);
  env.run(first + int64_t(pulses) * scene.pri + scene.coarse_delay + 6000 - int64_t(env.input.size()));

  QuietRun run;
  run.scene = scene;
  run.triggers = decide_triggers(env.trigger_levels, trigger_config(scene, first));
  const Scene* s = &run.scene;
  auto plan = plan_of(run.triggers, [&](uint32_t) { return s; }, [&](uint32_t p) { return int64_t(p); });
  run.expected = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(run.expected, 0, int64_t(env.output.size()), "quiet scene");
  return run;
}

void test_jitter_quiet(Env& env) {
  QuietRun r = quiet_run(env, quiet_scene(0x51), 20, 1);
  env.expect_eq("accepted triggers", 20, uint64_t(r.triggers.triggers));
  check_log(env, expected_log(r.triggers, r.expected));
  check_trigger_counters(env, r.triggers);
  check_records(env, r.triggers, r.expected, r.scene);
}

void test_trigger_faults_logged(Env& env) {
  Scene s = quiet_scene(0x53);
  s.cpi_len = 16;
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  for (int k = 0; k < 12; ++k) {
    if (k == 6) continue;
    env.trigger.at_cycle(first + int64_t(k) * s.pri, 700.0, 6);
  }
  env.trigger.at_cycle(first + 2 * s.pri - 1500, 300.0, 2);
  env.trigger.at_cycle(first + 4 * s.pri - 900, 100.0, 6);
  env.run(first + 13 * int64_t(s.pri) + 4000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  int glitch = 0, early = 0, missing = 0;
  for (const TriggerFault& f : triggers.faults) {
    if (f.entry.pulse > 11) continue;
    glitch += f.entry.code == LOG_GLITCH;
    early += f.entry.code == LOG_EARLY;
    missing += f.entry.code == LOG_MISSING;
  }
  if (glitch != 1 || early != 1 || missing != 1) env.error("stimulus does not give one fault of each kind");
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  SamplePathResult expected = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(expected, 0, int64_t(env.output.size()), "faults in one CPI");
  check_log(env, expected_log(triggers, expected));
  check_trigger_counters(env, triggers);
}

void test_early_after_enable(Env& env) {
  Scene s = quiet_scene(0x54);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t enabled = enable(env);
  // Too soon: the set is not ready and the window is not clear
  env.trigger.at_cycle(enabled + 40, 500.0, 6);
  env.trigger.at_cycle(enabled + 25, 500.0, 2);
  int64_t first = enabled + kFirstTriggerDelay;
  for (int k = 0; k < 4; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 500.0, 6);
  env.run(first + 4 * int64_t(s.pri) + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  SamplePathResult expected = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(expected, 0, int64_t(env.output.size()), "early trigger after enable");
  check_log(env, expected_log(triggers, expected));
  check_trigger_counters(env, triggers);
}

void test_lock_lost(Env& env) {
  Scene s = quiet_scene(0x55);
  bring_up(env, 0x304);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  for (int k = 0; k < 5; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 900.0, 6);
  // Three missing triggers lose lock, then triggers resume well after
  int64_t resume = first + 4 * int64_t(s.pri) + 3 * int64_t(s.pri) + kFirstTriggerDelay;
  for (int k = 0; k < 6; ++k) env.trigger.at_cycle(resume + int64_t(k) * s.pri, 900.0, 6);
  env.run(resume + 6 * int64_t(s.pri) + 4000 - int64_t(env.input.size()));

  TriggerConfig c = trigger_config(s, first);
  c.rearm_clocks = kFirstTriggerDelay - 2 * int64_t(s.pri);
  TriggerResult triggers = decide_triggers(env.trigger_levels, c);
  env.expect_eq("lock lost", 1, triggers.lock_lost);
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  SamplePathResult expected = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(expected, 0, int64_t(env.output.size()), "loss of lock and re-arm");
  // Receive windows never overlap
  for (size_t i = 1; i < expected.marker_clocks.size(); ++i) {
    if (expected.marker_clocks[i] - expected.marker_clocks[i - 1] < int64_t(s.gate_width)) {
      env.error("overlapping pulses in the plan");
    }
  }
  check_log(env, expected_log(triggers, expected));
  check_trigger_counters(env, triggers);
  bool broken = false;
  for (const Record& rec : env.records) broken = broken || fields(rec).broken;
  if (!broken) env.error("no record marked broken after the loss of lock");
}

// =============================================================================
// Echoes
// =============================================================================

struct EchoRun {
  Scene scene;
  TriggerResult triggers;
  SamplePathResult bit;
  SamplePathResult dbl;
  double nrmse = 0.0;
};

EchoRun echo_run(Env& env, const Scene& scene, int pulses, double tolerance, const char* what) {
  std::mt19937 rng(env.seed);
  EchoRun run;
  run.scene = scene;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(run.scene, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, pulses, int(scene.pri), 0, rng);
  env.run(first + int64_t(pulses) * scene.pri + scene.coarse_delay + 6000 - int64_t(env.input.size()));

  run.triggers = decide_triggers(env.trigger_levels, trigger_config(run.scene, first));
  const Scene* sp = &run.scene;
  auto plan = plan_of(run.triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  run.dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  run.bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(run.bit, 0, int64_t(env.output.size()), std::string(what) + ", bit-true");
  run.nrmse = env.compare_double(run.dbl, 0, int64_t(env.output.size()), tolerance, what);
  std::printf("%s: RMS error over RMS signal %.5f%% against the double model\n", what, 100.0 * run.nrmse);
  return run;
}

Scene echo_scene(uint32_t id, int coarse, double d) {
  Scene s = quiet_scene(id);
  s.coarse_delay = uint32_t(coarse);
  s.pri = uint32_t(std::max(3840, coarse + 4000));
  add_echo(s, double(samples_per_clock(kBuild)) * coarse + d, 0.2);
  return s;
}

void coarse_case(Env& env, int coarse) {
  Scene s = echo_scene(0x60 + uint32_t(coarse % 7), coarse, 37.25);
  echo_run(env, s, 4, 0.01, "coarse delay at top level");
}

void test_coarse_d0(Env& env) { coarse_case(env, 0); }
void test_coarse_d1(Env& env) { coarse_case(env, 1); }
void test_coarse_d16383(Env& env) { coarse_case(env, 16383); }
void test_coarse_d16384(Env& env) { coarse_case(env, 16384); }

void test_latency(Env& env) {
  static_assert(kLatencyClocks <= kLatencyMaxClocks, "latency budget");
  Scene s = echo_scene(0x70, 0, 0.25);
  env.converter.config.amplitude = 0;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  env.trigger.at_cycle(first, 1000.0, 6);
  env.run(first + int64_t(s.gate_delay) - int64_t(env.input.size()));

  // One impulse at the first gated clock, then silence
  int64_t impulse = int64_t(env.input.size());
  env.converter.config.amplitude = 0;
  env.converter.config.full_scale = true;
  env.tick();
  env.converter.config.full_scale = false;
  env.run(400);
  int64_t seen = -1;
  for (int64_t m = impulse; m < int64_t(env.output.size()); ++m) {
    if (env.output[size_t(m)].dac.lane[0] != Cplx16{}) {
      seen = m;
      break;
    }
  }
  if (seen < 0) {
    env.error("no output from the impulse");
    return;
  }
  std::printf("latency measured at the ports: %lld clocks, package constant %d\n", (long long)(seen - impulse),
              kLatencyClocks);
  env.expect_eq("latency", uint64_t(kLatencyClocks), uint64_t(seen - impulse));
  if (seen - impulse > kLatencyMaxClocks) env.error("latency above 80 clocks");
  env.expect_eq("marker with the impulse", 1, env.output[size_t(seen)].dac.pulse_marker);
}

void test_zero_velocity(Env& env) {
  Scene s = echo_scene(0x71, 0, 100.5);
  add_echo(s, 260.75, 0.2);
  env.converter.config.amplitude = 12000;
  env.converter.config.period = int(s.pri);
  EchoRun r = echo_run(env, s, 6, 0.01, "zero velocity");

  // Identical gate input must give bit-identical windows
  const auto& markers = r.dbl.marker_clocks;
  int64_t span = int64_t(s.gate_width) + 400;
  for (size_t k = 1; k < markers.size(); ++k) {
    for (int64_t i = 0; i < span; ++i) {
      size_t a = size_t(markers[0] + i);
      size_t b = size_t(markers[k] + i);
      if (b >= env.output.size()) break;
      bool same = true;
      for (int l = 0; l < kLanes; ++l) same = same && env.output[a].dac.lane[l] == env.output[b].dac.lane[l];
      if (!same) {
        env.error("pulse " + std::to_string(k) + " differs from pulse 0 at window clock " + std::to_string(i));
        break;
      }
    }
  }
}

void test_full_scale_taps(Env& env) {
  Scene s = quiet_scene(0x72);
  for (int t = 0; t < 32; ++t) add_echo(s, 10.0 + 3.0 * t, 1.0);
  s.amp_scale = 65535;
  env.converter.config.full_scale = true;
  EchoRun r = echo_run(env, s, 2, 0.01, "32 taps at full scale");
  // Lanes near the limit may go either way, so the count is bounded
  uint64_t sure = 0;
  uint64_t possible = 0;
  uint64_t seen = 0;
  for (size_t m = 0; m < env.output.size() && m < r.dbl.out_double.size(); ++m) {
    double peak = 0.0;
    for (int l = 0; l < kLanes; ++l) {
      std::complex<double> y = r.dbl.out_double[m][l];
      peak = std::max(peak, std::max(std::fabs(y.real()), std::fabs(y.imag())));
    }
    sure += peak > 32767.0 * 1.01;
    possible += peak > 32767.0 * 0.99;
    seen += env.output[m].dac.ovr != 0;
  }
  if (sure == 0) env.error("stimulus does not saturate");
  if (seen < sure || seen > possible) {
    env.error("clocks with saturated lanes " + std::to_string(seen) + ", expected " + std::to_string(sure) + " to " +
              std::to_string(possible));
  }
  env.expect_eq("OUT_SAT counter", seen, counter(env, 16));
}

void test_window_limit(Env& env) {
  Scene s = quiet_scene(0x73);
  s.gate_delay = 0;
  s.early = 0;
  s.gate_width = s.pri - kWindowClocks - kGuardClocks;
  add_echo(s, double(tap_delay_max(kBuild)) - 0.5, 0.2);
  echo_run(env, s, 3, 0.01, "scene at the WINDOW limit");
}

void test_shortest_pri(Env& env) {
  Scene s = quiet_scene(0x74);
  s.early = 384;
  s.coarse_delay = 16384;
  s.gate_width = 256;
  s.cpi_len = 16;
  add_echo(s, double(samples_per_clock(kBuild)) * 16384 + 5.5, 0.2);
  EchoRun r = echo_run(env, s, 14, 0.01, "shortest PRI, longest D, widest early window");
  // Seven sets in flight and no set fault
  check_log(env, expected_log(r.triggers, r.dbl));
}

void test_bad_desc_mid_cpi(Env& env) {
  Scene a = quiet_scene(0x75);
  a.cpi_len = 16;
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, 10, int(a.pri), 0, rng);
  env.run(first + 3 * int64_t(a.pri) + 1000 - int64_t(env.input.size()));
  Scene bad = quiet_scene(0x76);
  expect_reject(env, "bad descriptor mid-CPI", REASON_CRC, env.load_scene(bad, kDescB, true), 0x75);
  env.run(first + 10 * int64_t(a.pri) + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(a, first));
  const Scene* sp = &a;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  SamplePathResult expected = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(expected, 0, int64_t(env.output.size()), "old scene keeps running");
  env.expect_eq("accepted triggers", 10, uint64_t(triggers.triggers));
}

void test_reset_mid_pulse(Env& env) {
  Scene s = echo_scene(0x77, 0, 6000.0 / (kBuild == Build::W ? 1 : 4));
  s.gate_width = 1200;
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, 2, int(s.pri), 0, rng);
  env.run(first + int64_t(s.pri) + 700 - int64_t(env.input.size()));

  // Reset inside the second pulse's gate, reload at once and trigger well
  // within one window length of the enable
  bring_up(env);
  env.expect_eq("reload", REASON_OK, env.load_scene(s, kDescA));
  int64_t again = enable(env) + 1500;
  periodic(env, again, 3, int(s.pri), 0, rng);
  env.run(again + 3 * int64_t(s.pri) + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, again));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  compare_bit_true(env, plan, "echo");
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "after reset in mid-pulse");
}

// =============================================================================
// Scene changes
// =============================================================================

// Pulse number of the last marker before clock, as the host logs it
uint32_t last_marker_pulse(const SamplePathResult& r, const std::vector<PlanPulse>& plan, int64_t clock) {
  uint32_t pulse = 0;
  for (size_t i = 0; i < plan.size(); ++i) {
    if (r.marker_clocks[i] <= clock) pulse = plan[i].event.pulse;
  }
  return pulse;
}

void test_scene_change(Env& env) {
  const int spc = samples_per_clock(kBuild);
  Scene a = quiet_scene(0xA0);
  a.cpi_len = 4;
  a.coarse_delay = 16384;
  a.gate_width = 256;
  add_echo(a, spc * 16384.0 + tap_delay_max(kBuild) - 600.5, 0.2);
  Scene b = quiet_scene(0xB0);
  b.cpi_len = 4;
  b.coarse_delay = 16384;
  b.gate_delay = 40;
  b.gate_width = 300;
  add_echo(b, spc * 16384.0 + 0.25, 0.2);

  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  const int pulses = 16;
  periodic(env, first, pulses, int(a.pri), 0, rng);

  // B becomes pending in CPI 0 and swaps in at the compute of pulse 4
  env.run(first + int64_t(a.pri) + 200 - int64_t(env.input.size()));
  env.expect_eq("scene B", REASON_OK, env.load_scene(b, kDescB));
  env.expect_eq("STATUS.PENDING", PRT_STATUS_PENDING, env.read(PRT_REG_STATUS) & PRT_STATUS_PENDING);
  std::vector<int64_t> busy_clocks;
  env.doorbell(kDescC);
  busy_clocks.push_back(int64_t(env.input.size()));
  env.expect_eq("doorbell while pending", REASON_BUSY, env.read(PRT_REG_DESC_RESULT) & 7);

  // Old bank held until B's first window reaches the output
  int64_t b_out = first + 4 * int64_t(a.pri) + b.gate_delay + kLatencyClocks + 16384;
  env.run(first + 5 * int64_t(a.pri) - int64_t(env.input.size()));
  env.expect_eq("SCENE_ACTIVE after the swap", 0xB0, env.read(PRT_REG_SCENE_ACTIVE));
  env.expect_eq("STATUS.BANK_FREE while held", 0, env.read(PRT_REG_STATUS) & PRT_STATUS_BANK_FREE);
  env.doorbell(kDescC);
  busy_clocks.push_back(int64_t(env.input.size()));
  env.expect_eq("doorbell while the old bank is held", REASON_BUSY, env.read(PRT_REG_DESC_RESULT) & 7);
  env.run(b_out + 400 - int64_t(env.input.size()));
  env.expect_eq("STATUS.BANK_FREE after release", PRT_STATUS_BANK_FREE,
                env.read(PRT_REG_STATUS) & PRT_STATUS_BANK_FREE);
  env.run(first + int64_t(pulses) * a.pri + 16384 + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(a, first));
  auto plan = plan_of(
      triggers, [&](uint32_t p) { return p < 4 ? &a : &b; },
      [&](uint32_t p) { return p < 4 ? int64_t(p) : int64_t(p) - 4; });
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  compare_bit_true(env, plan, "echo");
  double nrmse = env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "scene change at D = 16,384");
  std::printf("scene change: RMS error over RMS signal %.5f%% against the double model\n", 100.0 * nrmse);

  std::vector<LogEntry> log = expected_log(triggers, dbl);
  for (int64_t clock : busy_clocks) {
    log.push_back({LOG_DESC_REJECT, last_marker_pulse(dbl, plan, clock), REASON_BUSY});
  }
  check_log(env, log);
}

void test_disable_new_scene(Env& env) {
  const int spc = samples_per_clock(kBuild);
  Scene a = quiet_scene(0xA2);
  a.coarse_delay = 16384;
  a.cpi_len = 4;
  add_echo(a, spc * 16384.0 + 40.5, 0.2);
  Scene b = quiet_scene(0xB2);
  b.coarse_delay = 0;
  b.cpi_len = 4;
  b.gate_width = 700;
  add_echo(b, 900.25, 0.3);

  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, 6, int(a.pri), 0, rng);
  env.run(first + 5 * int64_t(a.pri) + a.pri / 2 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  int64_t disabled = int64_t(env.input.size());
  if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 40000)) {
    env.error("block not idle after the disable");
  }

  // A step from D = 16,384 to 0 would fail STEP against a running scene
  env.expect_eq("scene B while disabled", REASON_OK, env.load_scene(b, kDescB));
  env.expect_eq("SCENE_ACTIVE", 0xB2, env.read(PRT_REG_SCENE_ACTIVE));
  int64_t second = enable(env) + kFirstTriggerDelay;
  periodic(env, second, 6, int(b.pri), 0, rng);
  env.run(second + 6 * int64_t(b.pri) + 3000 - int64_t(env.input.size()));

  std::vector<uint8_t> before(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult one = decide_triggers(before, trigger_config(a, first));
  TriggerConfig c = trigger_config(b, second);
  c.first_pulse = one.pulses.back().pulse + 1;
  c.first_cpi = one.pulses.back().cpi + 1;
  TriggerResult two = decide_triggers(env.trigger_levels, c);
  TriggerResult all = one;
  all.pulses.insert(all.pulses.end(), two.pulses.begin(), two.pulses.end());
  all.faults.insert(all.faults.end(), two.faults.begin(), two.faults.end());
  all.triggers += two.triggers;
  uint32_t b_first = c.first_pulse;
  auto plan = plan_of(
      all, [&](uint32_t p) { return p < b_first ? &a : &b; },
      [&](uint32_t p) { return p < b_first ? int64_t(p) : int64_t(p - b_first); });
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  compare_bit_true(env, plan, "echo");
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "disable and re-enable with a new scene");
  check_log(env, expected_log(all, dbl));
  env.expect_eq("TRIGGERS counter", uint64_t(all.triggers), counter(env, 1));
}

void test_gain_step(Env& env) {
  Scene s = quiet_scene(0x78);
  s.gate_delay = 0;
  s.early = 0;
  s.cpi_len = 2;
  s.gate_width = s.pri - kWindowClocks - kGuardClocks;
  add_echo(s, double(tap_delay_max(kBuild)) - 0.5, 0.2);
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, 4, int(s.pri), 0, rng);

  // A new manual gain inside CPI 0 applies from the marker of pulse 2
  env.run(first + int64_t(s.pri) + 500 - int64_t(env.input.size()));
  Gain step{16, 0x6000};
  env.write(PRT_REG_AGC_MANUAL, (uint32_t(step.shift) << PRT_AGC_SHIFT_SHIFT) | step.fine);
  env.run(first + 4 * int64_t(s.pri) + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  for (PlanPulse& p : plan) p.gain = p.event.pulse >= 2 ? step : kUnity;
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  compare_bit_true(env, plan, "echo");
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "gain step at a CPI boundary");
}

// =============================================================================
// Ingress faults and envelope gate
// =============================================================================

void test_ingress_faults(Env& env) {
  Scene s = quiet_scene(0x79);
  env.converter.config.gap_rate = 0.004;
  env.converter.config.partial_rate = 0.004;
  env.converter.config.ovr_rate = 0.002;
  QuietRun r = quiet_run(env, s, 10, 0);
  check_log(env, expected_log(r.triggers, r.expected));
  uint64_t ovr = 0;
  uint64_t gaps = 0;
  for (const auto& item : r.expected.pulse_counts) {
    ovr += item.second.overrange > 0;
    gaps += item.second.gaps > 0;
  }
  env.expect_eq("OVR_PULSES counter", ovr, counter(env, 7));
  env.expect_eq("GAP_PULSES counter", gaps, counter(env, 8));
}

// Envelope gate of the ingress specification: first armed group above the
// upper threshold, closed by width or by the lower threshold after the
// minimum width
void envelope_gate(const std::vector<AdcGroup>& input, int64_t armed, int arm, int width, int high, int low,
                   int min_width, PlanPulse& p) {
  auto envelope = [&](int64_t n) {
    int peak = 0;
    for (int l = 0; l < kLanes; ++l) {
      const AdcGroup& g = input[size_t(n)];
      bool valid = (g.valid >> l) & 1u;
      if (!valid || (kBuild == Build::W && g.valid != 0xF)) continue;
      peak = std::max(peak, std::max(std::abs(int(g.lane[l].re)), std::abs(int(g.lane[l].im))));
    }
    return peak;
  };
  p.envelope = true;
  int window = std::max(arm, 1);
  for (int64_t g = armed; g < armed + window && g < int64_t(input.size()); ++g) {
    if (envelope(g) <= high) continue;
    int j = 1;
    while (j < width && g + j < int64_t(input.size()) && !(j >= min_width && envelope(g + j) < low)) ++j;
    p.gate_start = g;
    p.gate_width = j;
    return;
  }
  p.gate_start = armed + window - 1;
  p.gate_width = 0;
}

void test_envelope_late_burst(Env& env) {
  Scene s = quiet_scene(0x7A);
  s.arm_window = 600;
  s.gate_width = 400;
  add_echo(s, 120.75, 0.3);
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.write(PRT_REG_ENV_HIGH, 12000);
  env.write(PRT_REG_ENV_LOW, 6000);
  env.write(PRT_REG_ENV_MIN_WIDTH, 32);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env, PRT_CTRL_GATE_ENVELOPE) + kFirstTriggerDelay;
  const int pulses = 6;
  periodic(env, first, pulses, int(s.pri), 0, rng);

  // Quiet input, with a burst late in the arming window of every pulse but
  // pulse 3, which has none
  env.converter.config.amplitude = 3000;
  for (int k = 0; k < pulses; ++k) {
    int64_t burst = first + int64_t(k) * s.pri + s.gate_delay + s.arm_window - 20 + k;
    env.run(burst - int64_t(env.input.size()));
    env.converter.config.amplitude = k == 3 ? 3000 : 20000;
    env.run(150 + 30 * k);
    env.converter.config.amplitude = 3000;
  }
  env.run(first + int64_t(pulses + 1) * s.pri + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  for (PlanPulse& p : plan) {
    envelope_gate(env.input, p.event.ref + s.gate_delay, int(s.arm_window), int(s.gate_width), 12000, 6000, 32, p);
  }
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  compare_bit_true(env, plan, "echo");
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "envelope gate with a late burst");
  std::vector<LogEntry> log = expected_log(triggers, dbl);
  for (const PlanPulse& p : plan) {
    if (p.gate_width == 0) log.push_back({LOG_ENVELOPE_MISS, p.event.pulse, 0});
  }
  check_log(env, log);
}

// =============================================================================
// Grouping corners
// =============================================================================

uint64_t record_dropped(const Record& r) { return record_field(r, 128, 16); }

void test_group_corners(Env& env) {
  Scene s = quiet_scene(0x7B);
  s.cpi_len = 4;
  s.gate_width = 300;
  // Ranges four times those of W, so that each echo stays small
  s.k_delay = uint64_t(std::llround(2.0 * kClockHz / kLightSpeed * std::ldexp(1.0, 36)));
  // 33 distinct delays, the last of which has no slot
  for (int t = 0; t < 33; ++t) add_echo(s, 50.25 + 7.0 * t, 0.02);
  // Target 0 gets three more paths at its own delay: equal delays in one
  // clock and again in the next
  s.scat[0].paths = 4;
  // One scatterer past 2^13 m and one past the window
  int far = int(s.targets);
  add_echo(s, 60.0, 0.02);
  s.target[far].y = int64_t(9000) << 20;
  add_echo(s, double(tap_delay_max(kBuild)) + 40.0, 0.02);

  EchoRun r = echo_run(env, s, 8, 0.01, "33 delays, equal delays, out of window");
  int records = 0;
  for (const Record& rec : env.records) {
    ++records;
    env.expect_eq("record dropped", 3 * 4, record_dropped(rec));
  }
  if (records < 1) env.error("no status record");
  if (counter(env, 18) < 8) env.error("DROPPED counter below the pulse count");
  (void)r;
}

// =============================================================================
// Random scenes against the double model
// =============================================================================

Scene random_scene(std::mt19937& rng, uint32_t id) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
  Scene s = quiet_scene(id);
  s.gate_width = uint32_t(pick(64, 1200));
  s.gate_delay = uint32_t(pick(0, 200));
  s.k_phase = uint64_t(unit(rng) * std::ldexp(1.0, 39));
  s.path_ratio = uint32_t(pick(20000, 60000));
  for (int i = 0; i < kAntennaEntries; ++i) {
    s.antenna[i] = uint16_t(40000 + 25000 * std::cos(2.0 * M_PI * i / 256.0) * std::cos(2.0 * M_PI * i / 256.0));
  }
  int targets = pick(1, 8);
  for (int t = 0; t < targets; ++t) {
    add_echo(s, unit(rng) * (tap_delay_max(kBuild) - 200) + 20.0, 0.05);
    s.target[t].x = std::llround((unit(rng) - 0.5) * 40.0 * std::ldexp(1.0, 20));
    s.target[t].scatterers = uint32_t(pick(1, 4));
    s.target[t].rcs_amp = uint32_t(pick(30000, 65535));
    for (uint32_t k = 0; k < s.target[t].scatterers; ++k) {
      ScatRec& r = s.scat[t * kMaxScatterers + k];
      r.offset_x = pick(-(1 << 22), 1 << 22);
      r.offset_y = pick(-(1 << 22), 1 << 22);
      r.rcs_amp = uint32_t(pick(30000, 65535));
      r.paths = uint32_t(pick(1, 3));
      for (uint32_t p = 1; p < r.paths; ++p) {
        s.path_extra[(t * kMaxScatterers + k) * kMaxPaths + p] = uint32_t(pick(0, 20 << 20));
      }
    }
  }
  // Scale so that the magnitudes sum to 0.7 of full scale, which cannot
  // saturate at the input amplitude of these scenes
  double sum = 0.0;
  for (const Contribution& c : scene_contributions(s, 0)) sum += std::abs(c.amp[0]);
  double scale = sum > 0.0 ? double(s.amp_scale) * 0.7 / sum : double(s.amp_scale);
  s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::floor(scale))));
  return s;
}

void rms_error_scenes(Env& env, int count, int first = 0) {
  std::mt19937 rng(env.seed * 977 + 5);
  env.converter.config.amplitude = 30000;
  bring_up(env);

  // Draws of the scenes before the first one, so that a part runs the same
  // scenes as the whole sequence
  for (int k = 0; k < first; ++k) random_scene(rng, 0x1000 + uint32_t(k));

  std::vector<Scene> scenes;
  scenes.reserve(size_t(count));
  std::vector<std::pair<int64_t, int64_t>> segments;
  std::vector<int64_t> firsts;
  const int pulses = 2;
  for (int k = 0; k < count; ++k) {
    const int number = first + k;
    scenes.push_back(random_scene(rng, 0x1000 + uint32_t(number)));
    const Scene& s = scenes.back();
    env.expect_eq("random scene " + std::to_string(number), REASON_OK,
                  env.load_scene(s, number % 2 ? kDescB : kDescA));
    int64_t start = enable(env);
    int64_t first = start + 4000;
    for (int p = 0; p < pulses; ++p) env.trigger.at_cycle(first + int64_t(p) * s.pri, 800.0, 6);
    env.run(first + int64_t(pulses - 1) * s.pri + s.pri / 2 - int64_t(env.input.size()));
    env.write(PRT_REG_CTRL, kManual);
    int64_t end = int64_t(env.input.size());
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 40000)) {
      env.error("block not idle after the disable");
    }
    segments.push_back({start, end});
    firsts.push_back(first);
  }
  env.run(200);

  // Each scene is a segment of its own, with numbering carried on
  std::vector<PlanPulse> plan;
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  std::vector<size_t> scene_of_plan;
  for (int k = 0; k < count; ++k) {
    std::vector<uint8_t> levels(env.trigger_levels.size(), 0);
    for (int64_t n = segments[size_t(k)].first; n < segments[size_t(k)].second; ++n) {
      levels[size_t(n)] = env.trigger_levels[size_t(n)];
    }
    TriggerConfig c = trigger_config(scenes[size_t(k)], firsts[size_t(k)]);
    c.first_pulse = next_pulse;
    c.first_cpi = next_cpi;
    TriggerResult r = decide_triggers(std::vector<uint8_t>(levels.begin(), levels.begin() + segments[size_t(k)].second), c);
    if (r.pulses.size() != size_t(pulses)) env.error("scene " + std::to_string(k) + " plan has the wrong pulse count");
    for (const PulseEvent& e : r.pulses) {
      PlanPulse p;
      p.event = e;
      p.scene = &scenes[size_t(k)];
      p.scene_index = int64_t(e.pulse - next_pulse);
      plan.push_back(p);
      scene_of_plan.push_back(size_t(k));
    }
    if (!r.pulses.empty()) {
      next_pulse = r.pulses.back().pulse + 1;
      next_cpi = r.pulses.back().cpi + 1;
    }
  }
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);

  // RMS error over RMS signal per scene, over its own echoes
  double worst = 0.0;
  double sum = 0.0;
  for (int k = 0; k < count; ++k) {
    int64_t from = segments[size_t(k)].first;
    int64_t to = k + 1 < count ? segments[size_t(k) + 1].first : int64_t(env.output.size());
    const std::string label = "random scene " + std::to_string(first + k);
    env.compare(bit, from, to, label + ", bit-true");
    double rms_error = env.compare_double(dbl, from, to, 0.01, label);
    worst = std::max(worst, rms_error);
    sum += rms_error;
  }
  std::printf("random scenes: %d, RMS error over RMS signal mean %.4f%%, worst %.4f%% (limit 0.25%%)\n", count,
              100.0 * sum / count, 100.0 * worst);
  if (worst > 0.0025) env.error("RMS error over RMS signal above 0.25 %");
}

void test_rms_error_12(Env& env) { rms_error_scenes(env, 12); }
void test_rms_error_200(Env& env) { rms_error_scenes(env, 200); }

// The 200 scenes also run as eight parts of 25 in test lines of their own
constexpr int kRmsErrorParts = 8;
constexpr int kRmsErrorPartScenes = 25;

struct RmsErrorParts {
  RmsErrorParts() {
    for (int part = 0; part < kRmsErrorParts; ++part) {
      registry()["rms_error_200_" + std::to_string(part)] = [part](Env& env) {
        rms_error_scenes(env, kRmsErrorPartScenes, part * kRmsErrorPartScenes);
      };
    }
  }
};

// =============================================================================
// Update time
// =============================================================================

// A full scene of 64 targets of 4 scatterers of 8 paths, all in the window
Scene full_scene(uint32_t id, std::mt19937& rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  auto pick = [&](int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng); };
  Scene s = quiet_scene(id);
  s.cpi_len = 8;
  s.gate_width = 256;
  for (int t = 0; t < kMaxTargets; ++t) {
    add_echo(s, 100.0 + unit(rng) * (tap_delay_max(kBuild) - 400), 0.002);
    s.target[t].vy = pick(-(1 << 20), 1 << 20);
    s.target[t].priority = uint32_t(pick(0, 3));
    s.target[t].scatterers = kMaxScatterers;
    for (int k = 0; k < kMaxScatterers; ++k) {
      ScatRec& r = s.scat[t * kMaxScatterers + k];
      r.offset_x = pick(-(1 << 21), 1 << 21);
      r.offset_y = pick(-(1 << 21), 1 << 21);
      r.rcs_amp = uint32_t(pick(20000, 65535));
      r.paths = kMaxPaths;
      for (int p = 1; p < kMaxPaths; ++p) {
        s.path_extra[(t * kMaxScatterers + k) * kMaxPaths + p] = uint32_t(pick(0, 8 << 20));
      }
    }
  }
  return s;
}

void test_update_time(Env& env) {
  if (!env.need_probes()) return;
  std::mt19937 rng(env.seed);
  Scene s = full_scene(0x91, rng);
  env.expect_eq("contributions in the scene", 2048, uint64_t(s.contribution_count()));
  const int pulses = 10;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, pulses, int(s.pri), 0, rng);
  env.run(first + int64_t(pulses) * s.pri + 3000 - int64_t(env.input.size()));

  // The probe agrees with the timing specification: strobe at n_ref + 10
  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  for (const PulseEvent& e : triggers.pulses) {
    if (!e.triggered) continue;
    int64_t want = e.ref + 10;
    if (std::find(env.strobe_clocks.begin(), env.strobe_clocks.end(), want) == env.strobe_clocks.end()) {
      env.error("no pulse strobe at clock " + std::to_string(want) + " for pulse " + std::to_string(e.pulse));
    }
  }

  // Sets finish in command order, and each strobe's set is the next command
  const auto& computes = env.compute_clocks;
  const auto& done = env.set_done_clocks;
  if (done.size() > computes.size()) env.error("more finished sets than compute commands");
  int64_t worst = 0;
  int64_t worst_compute = 0;
  int measured = 0;
  size_t next = 0;
  for (int64_t strobe : env.strobe_clocks) {
    while (next < computes.size() && computes[next] <= strobe) ++next;
    if (next >= computes.size() || next >= done.size()) break;
    if (done[next] < computes[next]) env.error("set done before its compute command");
    worst = std::max(worst, done[next] - strobe);
    worst_compute = std::max(worst_compute, done[next] - computes[next]);
    ++measured;
    ++next;
  }
  std::printf("update time: %d sets of %d contributions, worst %lld clocks from the pulse strobe, %lld from the "
              "compute command (target at most %d)\n",
              measured, s.contribution_count(), (long long)worst, (long long)worst_compute, kUpdateTargetClocks);
  if (measured < pulses - 1) env.error("only " + std::to_string(measured) + " sets measured");
  if (worst > kUpdateTargetClocks) env.error("update time above 2,600 clocks");
  env.expect_eq("SET_LATE counter", 0, counter(env, 10));
  env.expect_eq("SET_STALE counter", 0, counter(env, 11));
}

// =============================================================================
// Carrier phase at 10 GHz
// =============================================================================

constexpr double kCarrierHz = 10e9;

uint64_t k_phase_of(double carrier) {
  return uint64_t(std::llround(2.0 * carrier / kLightSpeed * std::ldexp(1.0, 32)));
}

// One moving scatterer at range metres, placed in the window with the
// coarse delay
Scene phase_scene(uint32_t id, double range, std::mt19937& rng) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const int spc = samples_per_clock(kBuild);
  Scene s = quiet_scene(id);
  s.cpi_len = 8;
  s.gate_width = 256;
  s.k_phase = k_phase_of(kCarrierHz);
  double programmed = range * samples_per_metre() - spc * kLatencyClocks;
  double offset = 50.0 + unit(rng) * (tap_delay_max(kBuild) - 400);
  int coarse = int(std::floor((programmed - offset) / spc));
  s.coarse_delay = uint32_t(std::max(0, std::min(kCoarseMax, coarse)));
  s.pri = uint32_t(std::max(3840, int(s.coarse_delay) + 4000));
  add_echo(s, programmed, 0.3);
  s.target[0].x = std::llround((unit(rng) - 0.5) * 0.2 * range * std::ldexp(1.0, 20));
  s.target[0].vy = int32_t((unit(rng) - 0.5) * std::ldexp(1.0, 22));
  s.target[0].vx = int32_t((unit(rng) - 0.5) * std::ldexp(1.0, 20));
  if (kBuild == Build::M) {
    for (int c = 0; c < kMaxChannels; ++c) s.chan_phase[c] = int32_t((unit(rng) - 0.5) * 65536.0);
  }
  return s;
}

void test_phase_error(Env& env) {
  const int count = 10;
  const int pulses = 5;
  std::mt19937 rng(env.seed * 131 + 3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  env.converter.config.amplitude = 20000;
  bring_up(env);
  std::vector<Scene> scenes;
  scenes.reserve(count);
  std::vector<std::pair<int64_t, int64_t>> segments;
  std::vector<int64_t> firsts;
  for (int k = 0; k < count; ++k) {
    double range = k == 0 ? 6400.0 : 100.0 + unit(rng) * 6300.0;
    scenes.push_back(phase_scene(0x2000 + uint32_t(k), range, rng));
    const Scene& s = scenes.back();
    env.expect_eq("phase scene " + std::to_string(k), REASON_OK, env.load_scene(s, k % 2 ? kDescB : kDescA));
    int64_t start = enable(env);
    int64_t first = start + 4000;
    for (int p = 0; p < pulses; ++p) env.trigger.at_cycle(first + int64_t(p) * s.pri, 700.0, 6);
    env.run(first + int64_t(pulses) * s.pri + 2000 - int64_t(env.input.size()));
    env.write(PRT_REG_CTRL, kManual);
    int64_t end = int64_t(env.input.size());
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 40000)) {
      env.error("block not idle after the disable");
    }
    segments.push_back({start, end});
    firsts.push_back(first);
  }
  env.run(200);

  std::vector<PlanPulse> plan;
  uint32_t next_pulse = 0;
  uint32_t next_cpi = 0;
  for (int k = 0; k < count; ++k) {
    std::vector<uint8_t> levels(size_t(segments[size_t(k)].second), 0);
    for (int64_t n = segments[size_t(k)].first; n < segments[size_t(k)].second; ++n) {
      levels[size_t(n)] = env.trigger_levels[size_t(n)];
    }
    TriggerConfig c = trigger_config(scenes[size_t(k)], firsts[size_t(k)]);
    c.first_pulse = next_pulse;
    c.first_cpi = next_cpi;
    TriggerResult r = decide_triggers(levels, c);
    for (const PulseEvent& e : r.pulses) {
      PlanPulse p;
      p.event = e;
      p.scene = &scenes[size_t(k)];
      p.scene_index = int64_t(e.pulse - next_pulse);
      plan.push_back(p);
    }
    if (!r.pulses.empty()) {
      next_pulse = r.pulses.back().pulse + 1;
      next_cpi = r.pulses.back().cpi + 1;
    }
  }
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);

  // Phase of each contribution: the angle between the output and the
  // double-precision echo over the pulse, per channel
  const int chans = channels(kBuild);
  double sum_square = 0.0;
  double worst = 0.0;
  int measured = 0;
  for (size_t i = 0; i < dbl.marker_clocks.size(); ++i) {
    int64_t from = dbl.marker_clocks[i];
    int64_t to = i + 1 < dbl.marker_clocks.size() ? dbl.marker_clocks[i + 1] : int64_t(env.output.size());
    to = std::min<int64_t>({to, int64_t(env.output.size()), int64_t(dbl.out_double.size())});
    for (int c = 0; c < chans; ++c) {
      std::complex<double> cross = 0.0;
      double power = 0.0;
      for (int64_t m = from; m < to; ++m) {
        for (int l = 0; l < kLanes; ++l) {
          if (chans > 1 && l != c) continue;
          std::complex<double> want = dbl.out_double[size_t(m)][l];
          const Cplx16& seen = env.output[size_t(m)].dac.lane[l];
          cross += std::complex<double>(seen.re, seen.im) * std::conj(want);
          power += std::norm(want);
        }
      }
      if (power < 1e6) {
        env.error("pulse " + std::to_string(plan[i].event.pulse) + " has no echo to measure");
        continue;
      }
      double degrees = std::arg(cross) * 180.0 / M_PI;
      sum_square += degrees * degrees;
      worst = std::max(worst, std::fabs(degrees));
      ++measured;
    }
  }
  double rms = measured ? std::sqrt(sum_square / measured) : 0.0;
  std::printf("carrier phase at 10 GHz: %d contributions of %d scenes up to 6.4 km, error %.5f deg RMS, %.5f deg "
              "worst (target at most 0.05 deg RMS)\n",
              measured, count, rms, worst);
  if (measured < count * pulses * chans) env.error("fewer contributions measured than issued");
  if (rms > 0.05) env.error("carrier phase error above 0.05 deg RMS");
}

// =============================================================================
// Range and Doppler of a captured CPI
// =============================================================================

std::string script_path(const char* name) {
  std::string here = __FILE__;
  size_t slash = here.rfind('/');
  std::string folder = slash == std::string::npos ? std::string(".") : here.substr(0, slash);
  return folder + "/../tests/" + name;
}

void write_iq(const std::string& path, const std::vector<std::complex<double>>& data) {
  std::vector<int16_t> words;
  words.reserve(2 * data.size());
  for (const auto& v : data) {
    words.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(v.real())))));
    words.push_back(int16_t(std::max(-32768.0, std::min(32767.0, std::round(v.imag())))));
  }
  FILE* f = std::fopen(path.c_str(), "wb");
  if (!f) return;
  std::fwrite(words.data(), sizeof(int16_t), words.size(), f);
  std::fclose(f);
}

void test_range_doppler(Env& env) {
  const int spc = samples_per_clock(kBuild);
  const double sample_rate = kClockHz * spc;
  const double bandwidth = kBuild == Build::W ? 300e6 : 150e6;
  const int chirp_clocks = 128;
  const int chirp_samples = chirp_clocks * spc;
  const int pulses = 32;
  const int samples = kBuild == Build::W ? 4096 : 2048;
  const double lambda = kLightSpeed / kCarrierHz;

  Scene s = quiet_scene(0x92);
  s.cpi_len = pulses;
  s.gate_width = chirp_clocks + 40;
  s.k_phase = k_phase_of(kCarrierHz);
  const double pri_s = s.pri / kClockHz;
  const double velocity_cell = lambda / (2.0 * pri_s * pulses);

  // Three targets apart in range and Doppler, the farthest first so that it
  // sets the amplitude scale, and the others brought to its level
  const double delays[3] = {0.70 * samples, 0.45 * samples + 0.37, 0.15 * samples + 0.81};
  const double bins[3] = {-7.3, 3.6, 11.2};
  double far = 0.0;
  std::vector<std::pair<double, double>> truth;
  for (int t = 0; t < 3; ++t) {
    add_echo(s, delays[t], 0.25);
    double range = double(s.target[t].y) / std::ldexp(1.0, 20);
    if (t == 0) far = range;
    s.target[t].rcs_amp = uint32_t(std::round(65535.0 * (range / far) * (range / far)));
    double velocity = -bins[t] * velocity_cell;
    s.target[t].vy = int32_t(std::llround(velocity / kClockHz * std::ldexp(1.0, 40)));
    truth.push_back({range, double(s.target[t].vy) * kClockHz * std::ldexp(1.0, -40)});
  }

  // LFM chirp of every pulse, placed inside the gate
  std::vector<std::complex<double>> chirp(static_cast<size_t>(chirp_samples));
  for (int n = 0; n < chirp_samples; ++n) {
    double t = (n - chirp_samples / 2.0) / sample_rate;
    double rate = bandwidth / (chirp_samples / sample_rate);
    chirp[size_t(n)] = 8000.0 * std::polar(1.0, M_PI * rate * t * t);
  }
  std::mt19937 rng(env.seed);
  env.converter.config.amplitude = 0;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  std::vector<int64_t> starts;
  for (int p = 0; p < pulses; ++p) {
    env.trigger.at_cycle(first + int64_t(p) * s.pri, 600.0, 6);
    starts.push_back(first + int64_t(p) * s.pri + s.gate_delay + 16);
  }
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    for (int64_t start : starts) {
      if (clock < start || clock >= start + chirp_clocks) continue;
      for (int l = 0; l < kLanes; ++l) {
        int n = int(clock - start) * spc + (spc > 1 ? l : 0);
        std::complex<double> v = chirp[size_t(n)];
        g.lane[size_t(l)] = {int16_t(std::lround(v.real())), int16_t(std::lround(v.imag()))};
      }
    }
  };
  env.run(first + int64_t(pulses) * s.pri + 3000 - int64_t(env.input.size()));
  env.stimulus = nullptr;

  // The echo must also match the models
  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "LFM echo");

  // Reference: the gated input of the first pulse, which must hold the chirp
  std::vector<std::complex<double>> reference;
  if (plan.empty()) {
    env.error("no pulse issued");
    return;
  }
  int64_t gate = plan[0].event.ref + s.gate_delay;
  double energy = 0.0;
  for (int64_t n = gate; n < gate + int64_t(s.gate_width); ++n) {
    for (int l = 0; l < spc; ++l) {
      const Cplx16& v = env.input[size_t(n)].lane[size_t(l)];
      reference.push_back({double(v.re), double(v.im)});
      energy += std::norm(reference.back());
    }
  }
  if (energy < 0.99 * 64e6 * chirp_samples) env.error("chirp not inside the gate");

  // Capture from each output marker, channel-major per sample
  const int chans = channels(kBuild);
  std::vector<int64_t> markers;
  for (size_t m = 0; m < env.output.size(); ++m) {
    if (env.output[m].dac.pulse_marker) markers.push_back(int64_t(m));
  }
  if (int(markers.size()) < pulses) {
    env.error("only " + std::to_string(markers.size()) + " pulses at the output");
    return;
  }
  std::vector<std::complex<double>> capture;
  for (int p = 0; p < pulses; ++p) {
    for (int n = 0; n < samples; ++n) {
      int64_t m = markers[size_t(p)] + n / spc;
      for (int c = 0; c < chans; ++c) {
        int lane = spc > 1 ? n % spc : c;
        const Cplx16& v = env.output[size_t(m)].dac.lane[size_t(lane)];
        capture.push_back({double(v.re), double(v.im)});
      }
    }
  }

  std::string folder = "range_doppler_" + std::string(kBuild == Build::W ? "w" : "m");
  if (std::system(("mkdir -p " + folder).c_str()) != 0) env.error("cannot make " + folder);
  write_iq(folder + "/capture.bin", capture);
  write_iq(folder + "/reference.bin", reference);
  FILE* meta = std::fopen((folder + "/capture.json").c_str(), "w");
  if (!meta) {
    env.error("cannot write the capture description");
    return;
  }
  std::fprintf(meta,
               "{\"sample_rate_hz\": %.6f, \"carrier_hz\": %.6f, \"bandwidth_hz\": %.6f, \"pri_s\": %.12e,\n"
               " \"pulses\": %d, \"samples\": %d, \"channels\": %d, \"delay_offset_samples\": %d,\n"
               " \"data\": \"capture.bin\", \"reference\": \"reference.bin\", \"reference_samples\": %zu,\n"
               " \"targets\": [",
               sample_rate, kCarrierHz, bandwidth, pri_s, pulses, samples, chans,
               spc * (kLatencyClocks + int(s.coarse_delay)), reference.size());
  for (size_t t = 0; t < truth.size(); ++t) {
    std::fprintf(meta, "%s{\"range_m\": %.6f, \"velocity_mps\": %.6f}", t ? ", " : "", truth[t].first,
                 truth[t].second);
  }
  std::fprintf(meta, "]}\n");
  std::fclose(meta);

  std::fflush(stdout);
  std::string command = "python3 " + script_path("range_doppler.py") + " " + folder + "/capture.json";
  int status = std::system(command.c_str());
  if (status != 0) env.error("range and Doppler check failed (" + command + ")");
}

// =============================================================================
// Clutter and noise settings
// =============================================================================

constexpr uint32_t kClutterNoise = PRT_CTRL_CLUTTER_ENABLE | PRT_CTRL_NOISE_ENABLE;

// AR(2) clutter of a1 = 1.2 and a2 = -0.5 over a ramp profile, and noise
void add_clutter(Scene& s, uint32_t seed, uint32_t drive, uint32_t noise_power) {
  s.clutter_a1 = 19661;
  s.clutter_a2 = -8192;
  s.clutter_drive = drive;
  s.clutter_seed = seed;
  s.noise_seed = seed * 7 + 1;
  s.noise_power = noise_power;
  for (int c = 0; c < kClutterCells; ++c) s.clutter_profile[size_t(c)] = uint16_t(4000 + 30 * c);
}

// =============================================================================
// Automatic AGC
// =============================================================================

// With clutter and noise on, the peak is that of their sum with the echo
void agc_auto(Env& env, bool clutter_noise) {
  Scene s = quiet_scene(0x93);
  s.cpi_len = 2;
  s.gate_width = 600;
  s.agc_init_shift = 16;
  s.agc_init_fine = 0x6000;
  add_echo(s, 300.25, 0.2);
  add_echo(s, 1100.5, 0.1);
  if (clutter_noise) add_clutter(s, 0x4444, 20000, 400);
  const uint32_t target = 0x3000;
  const int pulses = 10;
  std::mt19937 rng(env.seed);
  env.converter.config.amplitude = 3000;
  bring_up(env);
  env.write(PRT_REG_AGC_TARGET, target);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.write(PRT_REG_CTRL,
            (PRT_AGC_AUTO << PRT_CTRL_AGC_MODE_SHIFT) | PRT_CTRL_ENABLE | (clutter_noise ? kClutterNoise : 0));
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  periodic(env, first, pulses, int(s.pri), 0, rng);

  // Input steps up in CPI 2 and down in CPI 4, in the gap before each
  env.run(first + 4 * int64_t(s.pri) - 100 - int64_t(env.input.size()));
  env.converter.config.amplitude = 24000;
  env.run(first + 8 * int64_t(s.pri) - 100 - int64_t(env.input.size()));
  env.converter.config.amplitude = 9000;
  env.run(first + int64_t(pulses) * s.pri + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  PathSetting agc;
  agc.agc_automatic = true;
  agc.agc_target = target;
  agc.clutter_enable = clutter_noise;
  agc.noise_enable = clutter_noise;
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity, agc);
  env.compare(bit, 0, int64_t(env.output.size()), "automatic AGC, bit-true");
  for (size_t i = 0; i < plan.size(); ++i) plan[i].gain = bit.pulse_gains[i];
  PathSetting extra;
  extra.clutter_enable = clutter_noise;
  extra.noise_enable = clutter_noise;
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity, extra);
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "automatic AGC");

  // Gain of every CPI in its record
  std::set<std::pair<int, uint32_t>> gains;
  for (size_t i = 0; i < plan.size(); ++i) {
    if (!plan[i].event.cpi_first) continue;
    const Gain& g = bit.pulse_gains[i];
    gains.insert({g.shift, g.fine});
    std::printf("CPI %u: gain shift %d fine 0x%04x\n", plan[i].event.cpi, g.shift, g.fine);
    bool found = false;
    for (const Record& rec : env.records) {
      RecordFields f = fields(rec);
      if (f.cpi != plan[i].event.cpi) continue;
      found = true;
      env.expect_eq("record gain_shift of CPI " + std::to_string(f.cpi), uint64_t(g.shift), f.gain_shift);
      env.expect_eq("record gain_fine of CPI " + std::to_string(f.cpi), g.fine, f.gain_fine);
    }
    if (!found && plan[i].event.pulse + s.cpi_len <= uint32_t(pulses)) {
      env.error("no status record for CPI " + std::to_string(plan[i].event.cpi));
    }
  }
  if (gains.size() < 3) env.error("stimulus does not step the gain");
  if (bit.pulse_gains.empty() || bit.pulse_gains[0].shift != 16 || bit.pulse_gains[0].fine != 0x6000) {
    env.error("first CPI does not take the scene's initial gain in the model");
  }
}

void test_agc_auto(Env& env) { agc_auto(env, false); }
void test_agc_auto_clutter(Env& env) { agc_auto(env, true); }

// =============================================================================
// DC tracker
// =============================================================================

void test_dc_offset(Env& env) {
  Scene s = quiet_scene(0x94);
  s.cpi_len = 4;
  s.gate_width = 500;
  add_echo(s, 200.5, 0.2);
  add_echo(s, 900.25, 0.1);
  const int shift = 7;
  const int pulses = 8;
  std::mt19937 rng(env.seed);
  env.converter.config.amplitude = 0;
  env.converter.config.gap_rate = 0.002;
  env.converter.config.partial_rate = 0.002;
  bring_up(env);
  env.write(PRT_REG_DC_CFG, shift);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t enabled = enable(env, PRT_CTRL_DC_ENABLE);
  int64_t first = enabled + kFirstTriggerDelay;
  periodic(env, first, pulses, int(s.pri), 0, rng);

  // Offsets per lane and component start from a zero input, so that the
  // first tracked group needs no exact clock
  const int64_t on = enabled + 200;
  env.stimulus = [&](int64_t clock, AdcGroup& g) {
    if (clock < on) return;
    for (int l = 0; l < kLanes; ++l) {
      g.lane[size_t(l)].re = int16_t(g.lane[size_t(l)].re + 2500 + 300 * l);
      g.lane[size_t(l)].im = int16_t(g.lane[size_t(l)].im - 1800 + 250 * l);
    }
  };
  env.run(on - int64_t(env.input.size()));
  env.converter.config.amplitude = 3000;
  env.run(first + int64_t(pulses) * s.pri + 3000 - int64_t(env.input.size()));
  env.stimulus = nullptr;

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  PathSetting dc;
  dc.dc_enable = true;
  dc.dc_shift = shift;
  dc.dc_from = enabled;
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity, dc);
  env.compare(bit, 0, int64_t(env.output.size()), "DC offset removed, bit-true");
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity, dc);
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "DC offset removed");
  check_log(env, expected_log(triggers, dbl));
}

// =============================================================================
// Clutter and noise
// =============================================================================

// Bit-true comparison pulse by pulse, from each marker to the next
void compare_per_pulse(Env& env, const SamplePathResult& bit, const std::vector<PlanPulse>& plan,
                       const std::string& what) {
  int failed = 0;
  for (size_t i = 0; i < bit.marker_clocks.size(); ++i) {
    int64_t from = i == 0 ? 0 : bit.marker_clocks[i];
    int64_t to = i + 1 < bit.marker_clocks.size() ? bit.marker_clocks[i + 1] : int64_t(env.output.size());
    if (env.compare(bit, from, to, what + ", pulse " + std::to_string(plan[i].event.pulse))) ++failed;
  }
  std::printf("%s: %zu pulses compared bit-exactly, %d differ\n", what.c_str(), bit.marker_clocks.size(), failed);
}

void test_scene_change_clutter(Env& env) {
  const int spc = samples_per_clock(kBuild);
  Scene a = quiet_scene(0xA5);
  a.cpi_len = 4;
  a.coarse_delay = 16384;
  a.gate_width = 256;
  add_echo(a, spc * 16384.0 + tap_delay_max(kBuild) - 600.5, 0.2);
  add_clutter(a, 0x1111, 12000, 64);
  a.clutter_indep = 16384;
  a.clutter_phase = {0, 5000, 20000, 41000};
  Scene b = quiet_scene(0xB5);
  b.cpi_len = 4;
  b.coarse_delay = 16384;
  b.gate_delay = 40;
  b.gate_width = 300;
  add_echo(b, spc * 16384.0 + 0.25, 0.2);
  add_clutter(b, 0x2222, 30000, 200);
  b.clutter_a1 = 8000;
  b.clutter_a2 = 3000;
  b.clutter_indep = 40000;
  b.clutter_phase = {1000, 30000, 50000, 7000};
  for (int c = 0; c < kClutterCells; ++c) b.clutter_profile[size_t(c)] = uint16_t(30000 - 20 * c);

  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env, kClutterNoise) + kFirstTriggerDelay;
  const int pulses = 12;
  periodic(env, first, pulses, int(a.pri), 0, rng);

  // B becomes pending in CPI 0 and swaps in at the compute of pulse 4
  env.run(first + int64_t(a.pri) + 200 - int64_t(env.input.size()));
  env.expect_eq("scene B", REASON_OK, env.load_scene(b, kDescB));
  env.run(first + int64_t(pulses) * a.pri + 16384 + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(a, first));
  auto plan = plan_of(
      triggers, [&](uint32_t p) { return p < 4 ? &a : &b; },
      [&](uint32_t p) { return p < 4 ? int64_t(p) : int64_t(p) - 4; });
  PathSetting setting;
  setting.clutter_enable = true;
  setting.noise_enable = true;
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity, setting);
  compare_per_pulse(env, bit, plan, "scene change at D = 16,384 with clutter and noise");
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity, setting);
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "scene change with clutter and noise, double");
}

void test_clutter_correlation(Env& env) {
  Scene s = quiet_scene(0x95);
  const int pulses = 40;
  const int settle = 8;
  s.cpi_len = pulses;
  add_clutter(s, 0x3333, 16384, 0);
  s.clutter_indep = 16384;
  s.clutter_phase = {0, 4096, 20000, 50000};
  for (int c = 0; c < kClutterCells; ++c) s.clutter_profile[size_t(c)] = 40000;
  std::mt19937 rng(env.seed);
  env.converter.config.amplitude = 0;
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  int64_t first = enable(env, PRT_CTRL_CLUTTER_ENABLE) + kFirstTriggerDelay;
  periodic(env, first, pulses, int(s.pri), 0, rng);
  env.run(first + int64_t(pulses) * s.pri + 3000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  PathSetting setting;
  setting.clutter_enable = true;
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity, setting);
  env.compare(bit, 0, int64_t(env.output.size()), "clutter alone, bit-true");

  // Correlation of channel 0 with the others, from the output ports
  const double expected = 1.0 - s.clutter_indep / 65536.0;
  std::array<std::complex<double>, kLanes> cross{};
  std::array<double, kLanes> power{};
  int windows = 0;
  for (size_t i = settle; i < bit.marker_clocks.size(); ++i) {
    ++windows;
    for (int64_t j = 0; j < 2 * kClutterCells; ++j) {
      size_t m = size_t(bit.marker_clocks[i] + j);
      if (m >= env.output.size()) break;
      const auto& lane = env.output[m].dac.lane;
      std::complex<double> x0(lane[0].re, lane[0].im);
      for (int k = 0; k < kLanes; ++k) {
        std::complex<double> xk(lane[size_t(k)].re, lane[size_t(k)].im);
        cross[size_t(k)] += x0 * std::conj(xk);
        power[size_t(k)] += std::norm(xk);
      }
    }
  }
  if (windows < pulses - settle) env.error("fewer windows than pulses");
  for (int k = 1; k < kLanes; ++k) {
    std::complex<double> rho = cross[size_t(k)] / std::sqrt(power[0] * power[size_t(k)]);
    double turns = std::arg(rho) / (2.0 * M_PI);
    double want = (double(s.clutter_phase[0]) - double(s.clutter_phase[size_t(k)])) / 65536.0;
    double phase_error = turns - want - std::round(turns - want);
    std::printf("clutter correlation of channels 0 and %d over %d windows: %.4f (1 - clutter_indep = %.4f), "
                "phase %+.4f turn (expected %+.4f)\n",
                k, windows, std::abs(rho), expected, turns, want - std::round(want));
    if (std::fabs(std::abs(rho) - expected) > 0.02) env.error("clutter correlation outside 1 - clutter_indep +- 0.02");
    if (std::fabs(phase_error) > 0.01) env.error("clutter correlation phase off by more than 0.01 turn");
  }
}

// =============================================================================
// Drains, STEP and records after a loss of lock
// =============================================================================

constexpr uint32_t kAutomatic = PRT_AGC_AUTO << PRT_CTRL_AGC_MODE_SHIFT;

Scene agc_scene(uint32_t id, int shift, uint32_t fine, double programmed) {
  Scene s = quiet_scene(id);
  s.cpi_len = 4;
  s.gate_width = 600;
  s.agc_init_shift = uint32_t(shift);
  s.agc_init_fine = fine;
  add_echo(s, programmed, 0.2);
  return s;
}

// Index in the plan of the first pulse numbered pulse, or -1
int plan_index(const std::vector<PlanPulse>& plan, uint32_t pulse) {
  for (size_t i = 0; i < plan.size(); ++i) {
    if (plan[i].event.pulse == pulse) return int(i);
  }
  return -1;
}

const Record* record_of(Env& env, uint64_t cpi) {
  const Record* found = nullptr;
  for (const Record& rec : env.records) {
    if (fields(rec).cpi == cpi && !found) found = &rec;
  }
  return found;
}

// Record of the CPI that starts at plan index i, against the model's gain
void check_cpi_record(Env& env, const std::vector<PlanPulse>& plan, const SamplePathResult& bit, int i,
                      const Scene& scene) {
  const uint32_t cpi = plan[size_t(i)].event.cpi;
  const std::string what = "record of CPI " + std::to_string(cpi);
  const Record* rec = record_of(env, cpi);
  if (!rec) {
    env.error("no status record for CPI " + std::to_string(cpi));
    return;
  }
  RecordFields f = fields(*rec);
  const Gain& g = bit.pulse_gains[size_t(i)];
  env.expect_eq(what + " scene_id", scene.scene_id, f.scene_id);
  env.expect_eq(what + " gain_shift", uint64_t(g.shift), f.gain_shift);
  env.expect_eq(what + " gain_fine", g.fine, f.gain_fine);
  env.expect_eq(what + " pulses", scene.cpi_len, f.pulses);
}

// Scene B swaps in at the compute command of pulse 4, the first pulse of
// CPI 1. A disable, or a loss of lock, then flushes that set before the
// pulse is issued, and B's first played pulse must still be scene-first.
void scene_first_after_drain(Env& env, bool lock_loss) {
  if (!env.need_probes()) return;
  Scene a = agc_scene(0xA4, 16, 0x6000, 300.25);
  Scene b = agc_scene(0xB4, 15, 0x5000, 700.5);
  const uint32_t target = 0x3000;
  const int b_pulses = 9;
  std::mt19937 rng(env.seed);
  env.converter.config.amplitude = 3000;
  bring_up(env);
  env.write(PRT_REG_AGC_TARGET, target);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  env.write(PRT_REG_CTRL, kAutomatic | PRT_CTRL_ENABLE);
  int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;

  // Loss of lock: pulses 2 and 3 are flywheel pulses, and the third missing
  // trigger, that of pulse 4, loses lock
  periodic(env, first, lock_loss ? 2 : 4, int(a.pri), 0, rng);
  env.run(first + 200 - int64_t(env.input.size()));
  env.expect_eq("scene B", REASON_OK, env.load_scene(b, kDescB));
  env.expect_eq("STATUS.PENDING", PRT_STATUS_PENDING, env.read(PRT_REG_STATUS) & PRT_STATUS_PENDING);

  // Swap at the strobe of pulse 3
  env.run(first + 3 * int64_t(a.pri) + int64_t(a.pri) / 2 - int64_t(env.input.size()));
  env.expect_eq("SCENE_ACTIVE after the swap", 0xB4, env.read(PRT_REG_SCENE_ACTIVE));
  env.expect_eq("pulse strobes before the drain", 4, env.strobe_clocks.size());
  if (env.strobe_clocks.size() == 4 &&
      (env.compute_clocks.empty() || env.compute_clocks.back() <= env.strobe_clocks.back())) {
    env.error("no compute command after the strobe of pulse 3");
  }

  int64_t disabled = int64_t(env.input.size());
  int64_t resume = first + 4 * int64_t(a.pri) + kFirstTriggerDelay;
  if (!lock_loss) {
    env.write(PRT_REG_CTRL, kAutomatic);
    disabled = int64_t(env.input.size());
    if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 40000)) {
      env.error("block not idle after the disable");
    }
    env.write(PRT_REG_CTRL, kAutomatic | PRT_CTRL_ENABLE);
    resume = int64_t(env.input.size()) + kFirstTriggerDelay;
  }
  periodic(env, resume, b_pulses, int(b.pri), 0, rng);
  env.run(resume + int64_t(b_pulses) * b.pri + 3000 - int64_t(env.input.size()));

  // Trigger decisions, in two parts around a disable
  TriggerResult all;
  if (lock_loss) {
    TriggerConfig c = trigger_config(a, first);
    c.rearm_clocks = kFirstTriggerDelay - 2 * int64_t(a.pri);
    all = decide_triggers(env.trigger_levels, c);
    env.expect_eq("lock lost", 1, uint64_t(all.lock_lost));
  } else {
    std::vector<uint8_t> before(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
    all = decide_triggers(before, trigger_config(a, first));
    TriggerConfig c = trigger_config(b, resume);
    c.first_pulse = all.pulses.back().pulse + 1;
    c.first_cpi = all.pulses.back().cpi + 1;
    TriggerResult two = decide_triggers(env.trigger_levels, c);
    all.pulses.insert(all.pulses.end(), two.pulses.begin(), two.pulses.end());
    all.faults.insert(all.faults.end(), two.faults.begin(), two.faults.end());
    all.triggers += two.triggers;
  }
  const uint32_t b_first = 4;
  auto plan = plan_of(
      all, [&](uint32_t p) { return p < b_first ? &a : &b; },
      [&](uint32_t p) { return p < b_first ? int64_t(p) : int64_t(p - b_first); });
  PathSetting agc;
  agc.agc_automatic = true;
  agc.agc_target = target;
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity, agc);
  env.compare(bit, 0, int64_t(env.output.size()), "scene-first after a drain, bit-true");

  // B's first CPI takes agc_init, the next one the update from its peak
  int i = plan_index(plan, b_first);
  int next = plan_index(plan, b_first + b.cpi_len);
  if (i < 0 || next < 0 || !plan[size_t(i)].event.cpi_first || !plan[size_t(next)].event.cpi_first) {
    env.error("plan has no CPI-first pulses 4 and 8");
    return;
  }
  for (int k : {0, i, next}) {
    const Gain& g = bit.pulse_gains[size_t(k)];
    std::printf("pulse %u, CPI %u: gain shift %d fine 0x%04x\n", plan[size_t(k)].event.pulse,
                plan[size_t(k)].event.cpi, g.shift, g.fine);
  }
  const Gain& g = bit.pulse_gains[size_t(i)];
  if (g.shift != int(b.agc_init_shift) || g.fine != b.agc_init_fine) {
    env.error("model does not take B's initial gain in B's first CPI");
  }
  const Gain& h = bit.pulse_gains[size_t(next)];
  if (h.shift == g.shift && h.fine == g.fine) env.error("stimulus leaves the gain of B's second CPI unchanged");
  check_cpi_record(env, plan, bit, 0, a);
  check_cpi_record(env, plan, bit, i, b);
  check_log(env, expected_log(all, bit));
  env.expect_eq("TRIGGERS counter", uint64_t(all.triggers), counter(env, 1));
  if (lock_loss) check_trigger_counters(env, all);
}

void test_scene_first_after_drain(Env& env) { scene_first_after_drain(env, false); }
void test_scene_first_after_lock_loss(Env& env) { scene_first_after_drain(env, true); }

// A long-gate scene A and short-PRI descriptors that only STEP rejects
void test_step_new_pri(Env& env) {
  Scene a = quiet_scene(0xA5);
  a.pri = 38400;
  a.cpi_len = 2;
  a.gate_delay = 20000;
  a.gate_width = 10000;
  add_echo(a, 500.25, 0.2);

  // B fails the first term, and E only the second, which keeps the gates apart
  Scene b = quiet_scene(0xB5);
  b.gate_width = 1000;
  Scene e = quiet_scene(0xE5);
  e.pri = 20000;
  e.gate_width = 1000;
  e.coarse_delay = 16384;

  // C meets the first term with equality
  Scene c = quiet_scene(0xC5);
  c.cpi_len = 2;
  c.gate_width = 1000;
  c.pri = a.gate_delay + a.arm_window + a.gate_width + kWindowClocks + kGuardClocks + a.coarse_delay + c.early -
          c.gate_delay - c.coarse_delay;
  add_echo(c, 800.75, 0.2);

  CheckContext alone;
  CheckContext running;
  running.scene_active = true;
  running.active = a;
  for (const Scene* s : {&b, &e, &c}) {
    if (check(encode(*s), alone) != REASON_OK) env.error("model rejects a descriptor without an active scene");
  }
  env.expect_eq("model, B against A", REASON_STEP, uint64_t(check(encode(b), running)));
  env.expect_eq("model, E against A", REASON_STEP, uint64_t(check(encode(e), running)));
  env.expect_eq("model, C against A", REASON_OK, uint64_t(check(encode(c), running)));

  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene A", REASON_OK, env.load_scene(a, kDescA));
  int64_t first = enable(env) + kFirstTriggerDelay;
  env.trigger.at_cycle(first, 400.0, 6);
  env.trigger.at_cycle(first + a.pri, 400.0, 6);
  const int c_pulses = 3;
  int64_t c_first = first + int64_t(a.pri) + c.pri;
  periodic(env, c_first, c_pulses, int(c.pri), 0, rng);

  // Rejects while A runs, then C pending for the CPI-first pulse 2
  env.run(first + 200 - int64_t(env.input.size()));
  expect_reject(env, "STEP, new PRI", REASON_STEP, env.load_scene(b, kDescB), 0xA5);
  expect_reject(env, "STEP, gates apart", REASON_STEP, env.load_scene(e, kDescB), 0xA5);
  env.expect_eq("STATUS.PENDING after the rejects", 0, env.read(PRT_REG_STATUS) & PRT_STATUS_PENDING);
  env.expect_eq("scene C", REASON_OK, env.load_scene(c, kDescC));
  env.expect_eq("STATUS.PENDING", PRT_STATUS_PENDING, env.read(PRT_REG_STATUS) & PRT_STATUS_PENDING);
  env.run(c_first + int64_t(c_pulses) * c.pri + 3000 - int64_t(env.input.size()));
  env.expect_eq("SCENE_ACTIVE", 0xC5, env.read(PRT_REG_SCENE_ACTIVE));

  // The window of pulse 2 follows C's PRI, so decide it in two parts
  int64_t split = first + int64_t(a.pri) + 1000;
  std::vector<uint8_t> before(env.trigger_levels.begin(), env.trigger_levels.begin() + split);
  TriggerResult all = decide_triggers(before, trigger_config(a, first));
  TriggerConfig config = trigger_config(c, split);
  config.first_pulse = 2;
  config.first_cpi = 1;
  TriggerResult two = decide_triggers(env.trigger_levels, config);
  all.pulses.insert(all.pulses.end(), two.pulses.begin(), two.pulses.end());
  all.faults.insert(all.faults.end(), two.faults.begin(), two.faults.end());
  all.triggers += two.triggers;
  if (all.pulses.size() < 2 || all.pulses[1].pulse != 1 || two.pulses.empty() || two.pulses[0].ref != c_first) {
    env.error("trigger plan does not give pulses 0 and 1 of A and pulse 2 of C on its trigger");
  }
  auto plan = plan_of(
      all, [&](uint32_t p) { return p < 2 ? &a : &c; },
      [&](uint32_t p) { return p < 2 ? int64_t(p) : int64_t(p) - 2; });
  SamplePathResult dbl = expected_output(env.input, plan, Mode::Double, kUnity);
  compare_bit_true(env, plan, "STEP rejects and a scene at the STEP limit");
  env.compare_double(dbl, 0, int64_t(env.output.size()), 0.01, "STEP rejects and a scene at the STEP limit");

  std::vector<LogEntry> log = expected_log(all, dbl);
  log.push_back({LOG_DESC_REJECT, 0, REASON_STEP});
  log.push_back({LOG_DESC_REJECT, 0, REASON_STEP});
  check_log(env, log);
  env.expect_eq("DESC_REJECTED", 2, counter(env, 13));
  env.expect_eq("TRIGGERS counter", uint64_t(all.triggers), counter(env, 1));
}

// Triggers stop for good while enabled: the broken CPI still gets its record
void test_record_after_lock_loss(Env& env) {
  Scene s = quiet_scene(0x57);
  s.cpi_len = 8;
  add_echo(s, 200.5, 0.2);
  std::mt19937 rng(env.seed);
  bring_up(env);
  env.expect_eq("scene", REASON_OK, env.load_scene(s, kDescA));
  env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_ALL);
  int64_t first = enable(env) + kFirstTriggerDelay;
  periodic(env, first, 3, int(s.pri), 0, rng);

  // Pulses 3 and 4 are flywheel pulses, and lock is lost at the window of 5
  int64_t lost = first + 5 * int64_t(s.pri) + s.late;
  env.run(lost + 30000 - int64_t(env.input.size()));

  TriggerResult triggers = decide_triggers(env.trigger_levels, trigger_config(s, first));
  env.expect_eq("lock lost", 1, uint64_t(triggers.lock_lost));
  env.expect_eq("pulses issued", 5, triggers.pulses.size());
  const Scene* sp = &s;
  auto plan = plan_of(triggers, [&](uint32_t) { return sp; }, [&](uint32_t p) { return int64_t(p); });
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "record after loss of lock, bit-true");
  check_log(env, expected_log(triggers, bit));
  check_trigger_counters(env, triggers);

  uint64_t faults = 0;
  for (const TriggerFault& f : triggers.faults) {
    if (f.entry.code == LOG_GLITCH || f.entry.code == LOG_EARLY || f.entry.code == LOG_MISSING ||
        f.entry.code == LOG_LATE) {
      ++faults;
    }
  }
  env.expect_eq("records written", 1, env.records.size());
  env.expect_eq("CNT_CPIS", 1, counter(env, 15));
  env.expect_eq("IRQ_STATUS.RECORD", PRT_IRQ_RECORD, env.read(PRT_REG_IRQ_STATUS) & PRT_IRQ_RECORD);
  env.expect_eq("STATUS.LOCK_LOST", PRT_STATUS_LOCK_LOST, env.read(PRT_REG_STATUS) & PRT_STATUS_LOCK_LOST);
  if (env.records.empty()) return;
  const Record& rec = env.records.front();
  RecordFields f = fields(rec);
  std::printf("record of CPI %llu in clock %lld, lock lost in clock %lld\n", (unsigned long long)f.cpi,
              (long long)rec.cycle, (long long)lost);
  env.expect_eq("record cpi", 0, f.cpi);
  env.expect_eq("record scene_id", s.scene_id, f.scene_id);
  env.expect_eq("record pulses", triggers.pulses.size(), f.pulses);
  env.expect_eq("record broken", 1, f.broken);
  env.expect_eq("record trigger_faults", faults, f.trigger_faults);
  env.expect_eq("record gain_shift", 17, f.gain_shift);
  env.expect_eq("record gain_fine", 0x8000, f.gain_fine);
  if (bit.marker_clocks.empty()) return;
  const int64_t drain_end = pulsed_drain_end(bit.marker_clocks.back(), int(s.gate_width), cw_lock_loss_drain(triggers));
  env.expect_eq("record clock", uint64_t(drain_record_clock(drain_end)), uint64_t(rec.cycle));
}

// =============================================================================
// Registry
// =============================================================================

Register r01("axil_after_reset", test_axil_after_reset);
Register r02("first_scene", test_first_scene);
Register r03("desc_rejects", test_desc_rejects);
Register r04("jitter_quiet", test_jitter_quiet);
Register r05("trigger_faults", test_trigger_faults_logged);
Register r06("early_after_enable", test_early_after_enable);
Register r07("lock_lost_rearm", test_lock_lost);
Register r08("coarse_d0", test_coarse_d0);
Register r09("coarse_d1", test_coarse_d1);
Register r10("coarse_d16383", test_coarse_d16383);
Register r11("coarse_d16384", test_coarse_d16384);
Register r12("latency", test_latency);
Register r13("zero_velocity", test_zero_velocity);
Register r14("full_scale_taps", test_full_scale_taps);
Register r15("window_limit", test_window_limit);
Register r16("shortest_pri", test_shortest_pri);
Register r17("bad_desc_mid_cpi", test_bad_desc_mid_cpi);
Register r18("reset_mid_pulse", test_reset_mid_pulse);
Register r19("scene_change", test_scene_change);
Register r20("disable_new_scene", test_disable_new_scene);
Register r21("gain_step", test_gain_step);
Register r22("ingress_faults", test_ingress_faults);
Register r23("envelope_late_burst", test_envelope_late_burst);
Register r24("reset_output_quiet", test_reset_output_quiet);
Register r25("group_corners", test_group_corners);
Register r26("rms_error_12", test_rms_error_12);
Register r27("rms_error_200", test_rms_error_200);
RmsErrorParts r27_parts;
Register r28("update_time", test_update_time);
Register r29("phase_error", test_phase_error);
Register r30("range_doppler", test_range_doppler);
Register r31("agc_auto", test_agc_auto);
Register r32("dc_offset", test_dc_offset);
Register r33("scene_change_clutter", test_scene_change_clutter);
Register r34("clutter_correlation", test_clutter_correlation);
Register r35("agc_auto_clutter", test_agc_auto_clutter);
Register r36("scene_first_after_drain", test_scene_first_after_drain);
Register r37("scene_first_after_lock_loss", test_scene_first_after_lock_loss);
Register r38("step_new_pri", test_step_new_pri);
Register r39("record_after_lock_loss", test_record_after_lock_loss);

}  // namespace
}  // namespace tb
