// =============================================================================
// tb_cw_sat.cpp : rotated saturations of continuous-wave updates
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "prt_cw.h"
#include "prt_rotator.h"
#include "prt_scene_bt.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescAddress = 0x0010000;
constexpr uint32_t kManual = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr int kFirstTriggerDelay = 9000;
const Gain kUnity{17, 0x8000};

constexpr double kCarrierHz = 10e9;
constexpr double kRecedingSpeed = PRT_BUILD ? 2000.0 : 700.0;
constexpr double kEchoFraction = 0.99;
constexpr int16_t kToneLevel = 16000;

constexpr uint32_t kPri = PRT_BUILD ? 9000 : 6000;
constexpr int kCpiLength = 1;
constexpr int kUpdates = 12;
constexpr double kDelay = PRT_BUILD ? 100.10 : 400.10;

// A delay below S times the late window, so an update that a late trigger
// lengthens plays segments past the bound of the counted segments
constexpr double kShortDelay = PRT_BUILD ? 3.10 : 12.10;
constexpr int kLateClocks = 8;

// Record fields from bit 0
constexpr int kCoefSatLsb = 80;
constexpr int kPulsesLsb = 167;
constexpr int kCpiLsb = 210;

// =============================================================================
// Scene
// =============================================================================

int spc() { return samples_per_clock(kBuild); }
int32_t velocity_lsb(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }
int64_t position_lsb(double m) { return std::llround(m * std::ldexp(1.0, 20)); }

double range_for(const Scene& s, double programmed) {
  double total = programmed + double(spc()) * kLatencyClocks;
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

// Two receding point targets in one slot, whose rotated coefficient clamps
// near both ends of each update
Scene saturating_cw_scene(double delay) {
  Scene s;
  s.scene_id = 0xC5A7;
  s.cw_mode = true;
  s.update_internal = false;
  s.pri = kPri;
  s.cpi_len = kCpiLength;
  s.early = 384;
  s.late = 8;
  s.gate_delay = 32;
  s.gate_width = 256;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  const double sample_rate = kClockHz * spc();
  s.k_phase = uint64_t(std::llround(2.0 * kCarrierHz / kLightSpeed * std::ldexp(1.0, 32)));
  s.k_delay = uint64_t(std::llround(2.0 * sample_rate / kLightSpeed * std::ldexp(1.0, 36)));
  s.doppler_enable = true;
  s.rate_bin_shift = 0;
  for (auto& g : s.antenna) g = 0xFFFF;

  // The second target sits an eighth of a wavelength further, a quarter
  // turn of carrier phase, so the slot they share holds a coefficient near
  // 1.4 of full scale that clamps, and its rotation clamps again away from
  // the middle of each update
  const int64_t y = position_lsb(range_for(s, delay));
  const double range = double(y) * std::ldexp(1.0, -20);
  const double scale = kEchoFraction * 131072.0 * range * range / std::ldexp(1.0, 27);
  s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
  for (int t = 0; t < 2; ++t) {
    s.target[t].y = y + (t ? position_lsb(kLightSpeed / kCarrierHz / 8.0) : 0);
    s.target[t].vy = velocity_lsb(kRecedingSpeed);
    s.target[t].scatterers = 1;
    s.target[t].rcs_amp = 65535;
    s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
    s.scat[t * kMaxScatterers].paths = 1;
  }
  s.targets = 2;
  return s;
}

TriggerConfig trigger_config(const Scene& s, int64_t arm) {
  TriggerConfig c;
  c.pri = int(s.pri);
  c.early = int(s.early);
  c.late = int(s.late);
  c.cpi_len = int(s.cpi_len);
  c.glitch_len = 4;
  c.missing_limit = 3;
  c.arm_clock = arm;
  c.cw = true;
  return c;
}

uint64_t record_field(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= uint64_t((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

// =============================================================================
// Saturating rotated taps at every CW switch
// =============================================================================

void run_cw_saturation(Env& env, double delay, int late_clocks) {
  const Scene s = saturating_cw_scene(delay);

  // Bring-up and scene
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
  env.expect_eq("CW scene accepted", REASON_OK, env.load_scene(s, kDescAddress));
  env.stimulus = [](int64_t, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (auto& lane : g.lane) lane = {kToneLevel, 0};
  };

  // Triggers on time, or every second one late by late_clocks
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  const int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  for (int k = 0; k < kUpdates; ++k) {
    env.trigger.at_cycle(first + int64_t(k) * kPri + ((k % 2) ? late_clocks : 0), 700.0, 6);
  }

  // Disable in the last update, then drain and let the last record out
  const int64_t stop = first + int64_t(kUpdates - 1) * kPri + kPri / 3;
  env.run(stop - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  const int64_t stopped = int64_t(env.input.size());
  if (!env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, 3 * int64_t(kPri))) {
    env.error("block not idle after the drain");
  }
  env.run(kWindowClocks + kLatTaps + kLatAgc + 100);
  const int64_t end = int64_t(env.input.size());

  // Plan of the run
  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + stopped);
  TriggerResult triggers = decide_triggers(levels, trigger_config(s, first));
  env.expect_eq("updates", uint64_t(kUpdates), triggers.pulses.size());
  std::vector<CwUpdatePlan> updates;
  for (size_t k = 0; k < triggers.pulses.size(); ++k) {
    CwUpdatePlan u;
    u.event = triggers.pulses[k];
    u.scene = &s;
    u.scene_first = k == 0;
    updates.push_back(u);
  }

  // Output against the bit-true model
  SamplePathConfig config;
  config.build = kBuild;
  config.mode = Mode::BitTrue;
  config.initial_gain = kUnity;
  config.cw_mode = true;
  const std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue, stopped);
  SamplePathResult bit = run_sample_path(env.input, plays, config);
  env.compare(bit, 0, end, "saturating CW updates, bit-true");

  // Model counts per CPI: header saturations of each set, requested with the
  // offset of the update before, and the rotated saturations of its update
  SceneBitTrue model(kBuild);
  std::map<uint32_t, std::vector<int>> set_counts;
  std::map<uint32_t, std::vector<int>> rotated_counts;
  for (size_t k = 0; k < updates.size(); ++k) {
    const PulseEvent& e = updates[k].event;
    PulseCommand command;
    command.pulse = e.pulse & 0xFFFF;
    command.cpi_first = e.cpi_first;
    command.scene_first = updates[k].scene_first;
    command.offset = (k > 0) ? updates[k - 1].event.offset : 0;
    BtSet set = model.compute(s, command);
    auto found = bit.rotator_saturations.find(e.pulse);
    int rotated = found == bit.rotator_saturations.end() ? 0 : found->second;
    set_counts[e.cpi].push_back(set.counts.coef_saturations);
    rotated_counts[e.cpi].push_back(rotated);
    int64_t length = k + 1 < updates.size() ? updates[k + 1].event.ref - e.ref : 0;

    // Saturations of the segments that end in the last 12 groups before the
    // next switch, whose results are still on their way at the next load
    int tail = 0;
    if (k + 1 < bit.marker_clocks.size()) {
      const int64_t next = bit.marker_clocks[k + 1] - bit.marker_clocks[k];
      const int64_t group = cw_tap_group(bit.marker_clocks[k]);
      tail = cw_rotator_saturations(plays[k], group, next, kBuild, next) -
             cw_rotator_saturations(plays[k], group, next, kBuild, next - 12);
    }
    std::printf("update %u: %d rotated saturations in the last 12 groups\n", e.pulse, tail);
    std::printf("update %u (CPI %u, ref %lld, length %lld, offset %d): %d set saturations, %d rotated saturations\n",
                e.pulse, e.cpi, (long long)e.ref, (long long)length, e.offset, set.counts.coef_saturations, rotated);
  }

  // Records of the whole CPIs
  int checked = 0;
  for (const Record& rec : env.records) {
    uint32_t cpi = uint32_t(record_field(rec, kCpiLsb, 16));
    uint64_t pulses = record_field(rec, kPulsesLsb, 11);
    auto found = set_counts.find(cpi);
    if (found == set_counts.end()) continue;
    uint32_t expected = record_coef_saturations(found->second, rotated_counts[cpi]);
    uint64_t seen = record_field(rec, kCoefSatLsb, 16);
    std::printf("CPI %u (%llu updates): coef_saturations %llu, model %u\n", cpi, (unsigned long long)pulses,
                (unsigned long long)seen, expected);
    if (pulses != uint64_t(kCpiLength)) continue;
    env.expect_eq("coef_saturations of CPI " + std::to_string(cpi), expected, seen);
    ++checked;
  }
  if (checked < 2) env.error("fewer than two whole CPIs checked");
}

void test_cw_saturation(Env& env) { run_cw_saturation(env, kDelay, 0); }
void test_cw_saturation_late(Env& env) { run_cw_saturation(env, kShortDelay, kLateClocks); }

Register r1("cw_coef_saturation", test_cw_saturation);
Register r2("cw_coef_saturation_late", test_cw_saturation_late);

}  // namespace
}  // namespace tb
