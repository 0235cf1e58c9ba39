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
#include "tb_cw_common.h"
#include "tb_env.h"

namespace tb {
namespace {

using namespace prt;

// =============================================================================
// Constants
// =============================================================================

constexpr uint64_t kDescAddress = 0x0010000;
constexpr int kFirstTriggerDelay = 9000;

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

// =============================================================================
// Scene
// =============================================================================

int64_t position_lsb(double m) { return std::llround(m * std::ldexp(1.0, 20)); }

// Two receding point targets in one slot, whose rotated coefficient clamps
// near both ends of each update
Scene saturating_cw_scene(double delay) {
  Scene s = cw_scene(0xC5A7, false, kCpiLength);
  s.pri = kPri;
  s.early = 384;
  s.doppler_enable = true;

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
    s.target[t].vy = velocity_word(kRecedingSpeed);
    s.target[t].scatterers = 1;
    s.target[t].rcs_amp = 65535;
    s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
    s.scat[t * kMaxScatterers].paths = 1;
  }
  s.targets = 2;
  return s;
}

// =============================================================================
// Saturating rotated taps at every CW switch
// =============================================================================

void run_cw_saturation(Env& env, double delay, int late_clocks) {
  const Scene s = saturating_cw_scene(delay);

  // Bring-up and scene
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, kTrigDefault);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
  env.expect_eq("CW scene accepted", REASON_OK, env.load_scene(s, kDescAddress));
  env.stimulus = [](int64_t, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (auto& lane : g.lane) lane = {kToneLevel, 0};
  };

  // Triggers on time, or every second one late by late_clocks
  const int64_t first = enable(env) + kFirstTriggerDelay;
  for (int k = 0; k < kUpdates; ++k) {
    env.trigger.at_cycle(first + int64_t(k) * kPri + ((k % 2) ? late_clocks : 0), 700.0, 6);
  }

  // Disable in the last update, then drain and let the last record out
  const int64_t stop = first + int64_t(kUpdates - 1) * kPri + kPri / 3;
  run_to(env, stop);
  const int64_t stopped = disable(env);
  if (!wait_idle(env, 3 * int64_t(kPri))) env.error("block not idle after the drain");
  env.run(100);
  const int64_t end = int64_t(env.input.size());

  // Plan of the run
  TriggerResult triggers = decide_triggers(levels_between(env, 0, stopped), scene_trigger_config(s, first));
  env.expect_eq("updates", uint64_t(kUpdates), triggers.pulses.size());
  const std::vector<CwUpdatePlan> updates = one_scene(triggers.pulses, s);

  // Output against the bit-true model
  const std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue, stopped);
  SamplePathResult bit = run_sample_path(env.input, plays, cw_config());
  env.compare(bit, 0, end, "saturating CW updates, bit-true");

  // Model counts per CPI: header saturations of each set, requested with the
  // offset of the update before, and the rotated saturations of its update
  SceneBitTrue model(kBuild);
  const SaturationCounts counts = saturation_counts(model, updates, bit);
  for (size_t k = 0; k < updates.size(); ++k) {
    const PulseEvent& e = updates[k].event;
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
                e.pulse, e.cpi, (long long)e.ref, (long long)length, e.offset, counts.set[k], counts.rotated[k]);
  }

  // Records of the whole CPIs
  int checked = 0;
  for (const Record& rec : env.records) {
    uint32_t cpi = uint32_t(record_field(rec, kRecordCpiLsb, 16));
    uint64_t pulses = record_field(rec, kRecordPulsesLsb, 11);
    auto found = counts.set_by_cpi.find(cpi);
    if (found == counts.set_by_cpi.end()) continue;
    uint32_t expected = record_coef_saturations(found->second, counts.rotated_by_cpi.at(cpi));
    uint64_t seen = record_field(rec, kRecordCoefSatLsb, 16);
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
