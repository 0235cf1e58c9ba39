// =============================================================================
// tb_doppler_sat.cpp : rotated saturations over a long gate
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <map>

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
constexpr int kFirstTriggerDelay = 4500;
constexpr double kTriggerOffsetPs = 700.0;
const Gain kUnity{17, 0x8000};

constexpr double kCarrierHz = 10e9;
// The fraction is taken at the middle of the gate, so M moves faster to
// reach full scale within the second half of its gate
constexpr double kRecedingSpeed = PRT_BUILD ? 2000.0 : 700.0;
constexpr double kEchoFraction = 0.99;
constexpr int16_t kToneLevel = 16000;

// Gate and PRI of each build, so that the delay moment of a receding target
// moves W1 past full scale well after group 2,048
constexpr uint32_t kGateWidth = PRT_BUILD ? 6000 : 3000;
constexpr uint32_t kPri = PRT_BUILD ? 9000 : 6000;
constexpr int kCpiLength = 3;
constexpr int kPulses = 6;

// Programmed delays in samples near the largest tap delay. The second
// target sits three pulse steps of fraction behind the first, so each CPI
// has a pulse whose W1 saturates after group 2,048.
const double kDelays[2] = {PRT_BUILD ? 2030.96 : 8150.97, PRT_BUILD ? 2000.60 : 8100.64};

// Record fields from bit 0
constexpr int kCoefSatLsb = 80;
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

// Point targets on the +y axis receding along the line of sight, each with
// an echo near kEchoFraction of full scale
Scene saturating_scene() {
  Scene s;
  s.scene_id = 0xD5A7;
  s.pri = kPri;
  s.cpi_len = kCpiLength;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 16;
  s.gate_width = kGateWidth;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  const double sample_rate = kClockHz * spc();
  s.k_phase = uint64_t(std::llround(2.0 * kCarrierHz / kLightSpeed * std::ldexp(1.0, 32)));
  s.k_delay = uint64_t(std::llround(2.0 * sample_rate / kLightSpeed * std::ldexp(1.0, 36)));
  s.doppler_enable = true;
  s.rate_bin_shift = 0;
  for (auto& g : s.antenna) g = 0xFFFF;

  double reference = 0.0;
  for (int t = 0; t < 2; ++t) {
    int64_t y = position_lsb(range_for(s, kDelays[t]));
    double range = double(y) * std::ldexp(1.0, -20);
    if (t == 0) {
      double scale = kEchoFraction * 131072.0 * range * range / std::ldexp(1.0, 27);
      s.amp_scale = uint32_t(std::max(1.0, std::min(65535.0, std::round(scale))));
      reference = std::sqrt(double(s.amp_scale) * std::ldexp(1.0, 27) / (kEchoFraction * 131072.0));
    }
    s.target[t].y = y;
    s.target[t].vy = velocity_lsb(kRecedingSpeed);
    s.target[t].scatterers = 1;
    s.target[t].rcs_amp =
        uint32_t(std::max(1.0, std::min(65535.0, std::round(65535.0 * range * range / (reference * reference)))));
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
  return c;
}

// Rotated saturations in the segments that begin before group 2,048, the
// only ones that were counted before the count covered the whole gate
int early_saturations(const CoefSet& set, uint32_t gate_width) {
  int count = 0;
  for (int tap = 0; tap < kTaps && set.present; ++tap) {
    const Slot& slot = set.slot[size_t(tap)];
    if (!slot.valid) continue;
    for (int64_t start = segment_start(0, tap % kSegmentClocks); start < 2048; start += kSegmentClocks) {
      count += rotate_slot(slot, segment_time(start, slot.delay, kBuild), gate_width, kBuild).saturations;
    }
  }
  return count;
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
// Saturating moving taps at a large delay in a gate longer than 2,048 clocks
// =============================================================================

void test_saturation(Env& env) {
  const Scene s = saturating_scene();

  // Bring-up and scene
  env.reset(8);
  env.write(PRT_REG_TRIG_CFG, 0x304);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
  env.expect_eq("scene accepted", REASON_OK, env.load_scene(s, kDescAddress));
  env.stimulus = [](int64_t, AdcGroup& g) {
    for (auto& lane : g.lane) lane = {kToneLevel, 0};
  };

  // Triggers, and a disable after the last pulse's report but before the
  // flywheel would add a pulse
  env.write(PRT_REG_CTRL, kManual | PRT_CTRL_ENABLE);
  const int64_t first = int64_t(env.input.size()) + kFirstTriggerDelay;
  for (int k = 0; k < kPulses; ++k) env.trigger.at_cycle(first + int64_t(k) * kPri, kTriggerOffsetPs, 6);
  const int64_t last = first + int64_t(kPulses - 1) * kPri;
  env.run(last + int64_t(kPri) - 200 - int64_t(env.input.size()));
  env.write(PRT_REG_CTRL, kManual);
  const int64_t disabled = int64_t(env.input.size());
  env.run(4000);
  env.stimulus = nullptr;

  std::vector<uint8_t> levels(env.trigger_levels.begin(), env.trigger_levels.begin() + disabled);
  TriggerResult r = decide_triggers(levels, trigger_config(s, first));
  env.expect_eq("pulses", uint64_t(kPulses), r.pulses.size());
  std::vector<PlanPulse> plan;
  for (const PulseEvent& e : r.pulses) {
    PlanPulse p;
    p.event = e;
    p.scene = &s;
    p.scene_index = int64_t(e.pulse);
    plan.push_back(p);
  }

  // Output against the bit-true model
  SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, 0, int64_t(env.output.size()), "saturating targets, bit-true");

  // Model counts per CPI: header saturations of each set and the rotated
  // saturations of its pulse
  SceneBitTrue model(kBuild);
  std::map<uint32_t, std::vector<int>> set_counts;
  std::map<uint32_t, std::vector<int>> rotated_counts;
  int late_pulses = 0;
  for (const PlanPulse& p : plan) {
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    BtSet set = model.compute(s, command);
    auto found = bit.rotator_saturations.find(p.event.pulse);
    int rotated = found == bit.rotator_saturations.end() ? 0 : found->second;
    set_counts[p.event.cpi].push_back(set.counts.coef_saturations);
    rotated_counts[p.event.cpi].push_back(rotated);
    env.expect_eq("rotated saturations of pulse " + std::to_string(p.event.pulse) + " in both models",
                  uint64_t(set.rotator_saturations), uint64_t(rotated));

    // The count of the first 2,048 groups alone misses some of these
    // saturations. The delay moment runs from the middle of the gate, so a
    // pulse can also saturate before group 2,048.
    if (rotated > early_saturations(set.set, s.gate_width)) ++late_pulses;
    std::printf("pulse %u (CPI %u): %d set saturations, %d rotated saturations\n", p.event.pulse, p.event.cpi,
                set.counts.coef_saturations, rotated);
  }
  if (late_pulses < 2) env.error("fewer than two pulses saturate after group 2,048");

  // Records and the COEF_SAT counter
  env.expect_eq("records", uint64_t(set_counts.size()), env.records.size());
  uint32_t events = 0;
  for (const Record& rec : env.records) {
    uint32_t cpi = uint32_t(record_field(rec, kCpiLsb, 16));
    auto found = set_counts.find(cpi);
    if (found == set_counts.end()) {
      env.error("record of CPI " + std::to_string(cpi) + " has no pulses in the plan");
      continue;
    }
    uint32_t expected = record_coef_saturations(found->second, rotated_counts[cpi]);
    uint64_t seen = record_field(rec, kCoefSatLsb, 16);
    std::printf("CPI %u: coef_saturations %llu, model %u\n", cpi, (unsigned long long)seen, expected);
    env.expect_eq("coef_saturations of CPI " + std::to_string(cpi), expected, seen);
    events += coef_sat_events(found->second, rotated_counts[cpi]);
  }
  env.expect_eq("COEF_SAT counter", events, env.read(PRT_REG_COUNTER(PRT_CNT_COEF_SAT)));
}

Register r1("doppler_saturation", test_saturation);

}  // namespace
}  // namespace tb
