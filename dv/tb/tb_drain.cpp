// =============================================================================
// tb_drain.cpp : status record and STATUS.IDLE at the end of a drain
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "prt_cw.h"
#include "prt_record.h"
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

constexpr uint64_t kDescBase = 0x0500000;

// The priming set is ready some 150 clocks after the enable
constexpr int64_t kArmClocks = 400;

// Pulsed scene of the record case: two triggers a PRI apart and a disable
// 40 clocks after the second
constexpr uint32_t kRecordPri     = 4000;
constexpr int      kDisableAfter  = 40;
constexpr uint32_t kLockLossCpi   = 4;

// The loss of lock is decided before the last window has left, with time
// for the host to clear the enable before the drain ends
constexpr int kLockLossCoarse = 2000;

// Zero-input case: a disable 30 clocks after a trigger of 6 clocks
constexpr int kMarkerDisableAfter = 30;
constexpr int kMarkerCoarse       = 2000;
// The sweep of gate widths is split over two lines to keep each short
const std::vector<int> kMarkerWidthsLow  = {1, 2, 3, 4, 5, 6, 7, 8};
const std::vector<int> kMarkerWidthsHigh = {9, 10, 11, 12, 13, 14, 15, 16, 32};

// STATUS is polled up to this many clocks past the longest drain
constexpr int64_t kPollMargin = 6000;

// Echo delay near the end of the window, in samples past S * D
double late_echo() { return kBuild == Build::W ? 8100.5 : 2020.5; }

// =============================================================================
// Harness steps
// =============================================================================

// AXI4-Lite with no random delay, so STATUS is read every other clock
void bring_up_polled(Env& env, uint32_t trig_cfg) {
  bring_up(env, trig_cfg);
  env.lite.ready_rate = 1.0;
  env.lite.max_wait = 0;
}

int load(Env& env, const Scene& s, int slot) { return env.load_scene(s, desc_address(kDescBase, slot)); }

// Clock of the last STATUS read with IDLE low and of the first with it high
struct IdlePoll {
  int64_t low = -1;
  int64_t high = -1;
};

uint32_t read_at(Env& env, uint32_t address, int64_t* accepted) {
  const int64_t start = int64_t(env.input.size());
  const uint32_t value = env.read(address);
  *accepted = start + env.lite.result().ar_clock;
  return value;
}

// The reads land on clocks of one parity from the expected rise, so that two
// drains polled at opposite parities pin the rise to one clock
IdlePoll poll_idle(Env& env, int64_t expected, int parity, int64_t limit) {
  IdlePoll poll;
  if ((((int64_t(env.input.size()) - expected) % 2) + 2) % 2 != parity) env.run(1);
  while (int64_t(env.input.size()) < limit) {
    int64_t at = 0;
    if (read_at(env, PRT_REG_STATUS, &at) & PRT_STATUS_IDLE) {
      poll.high = at;
      return poll;
    }
    poll.low = at;
  }
  return poll;
}

// Polls LOCK_LOST and clears the enable as soon as it is seen
int64_t disable_on_lock_loss(Env& env, int64_t limit) {
  int64_t at = 0;
  while (int64_t(env.input.size()) < limit) {
    if (read_at(env, PRT_REG_STATUS, &at) & PRT_STATUS_LOCK_LOST) return write_held(env, PRT_REG_CTRL, kManual, true);
  }
  env.error("STATUS.LOCK_LOST not seen by clock " + std::to_string(limit));
  return write_held(env, PRT_REG_CTRL, kManual, true);
}

// Starts the write that clears the enable in clock at, with both valids at
// once, and returns the first clock in which it has taken effect
int64_t disable_at(Env& env, int64_t at) {
  run_to(env, at);
  return write_held(env, PRT_REG_CTRL, kManual, true);
}

// Runs until the record of a CPI has been written, then clears
// IRQ_STATUS.RECORD so that only the drained CPI's record can set it again
void clear_record_irq_after(Env& env, uint32_t cpi, int64_t limit) {
  if (!env.run_until([&] { return find_record(env, cpi) != nullptr; }, limit)) {
    env.error("no record of CPI " + std::to_string(cpi) + " before the drain ends");
  }
  env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_RECORD);
}

// What software sees once it has read IDLE high
struct SoftwareView {
  std::array<uint32_t, 8> words{};
  uint32_t cpis = 0;
  uint32_t irq = 0;
};

// A record still missing is waited for, so that its clock can be reported
SoftwareView read_software_view(Env& env, uint32_t cpi) {
  SoftwareView view;
  for (int i = 0; i < 8; ++i) view.words[size_t(i)] = env.read(PRT_REG_RECORD(i));
  view.cpis = counter(env, PRT_CNT_CPIS);
  view.irq = env.read(PRT_REG_IRQ_STATUS);
  env.run_until([&] { return find_record(env, cpi) != nullptr; }, kWindowClocks + kPollMargin);
  return view;
}

// =============================================================================
// Checks
// =============================================================================

std::string describe(const StatusRecord& r) {
  char text[320];
  std::snprintf(text, sizeof(text),
                "cpi %u scene %X pulses %u broken %d gain %u/0x%04X dropped %u/%u coef_sat %u out_sat %u ovr %u "
                "gaps %u trig %u set %u",
                r.cpi, r.scene_id, r.pulses, int(r.broken), r.gain_shift, r.gain_fine, r.dropped, r.dropped_power,
                r.coef_saturations, r.out_saturations, r.overrange, r.gaps, r.trigger_faults, r.set_faults);
  return text;
}

void expect_record(Env& env, const StatusRecord& expected, const std::array<uint32_t, 8>& words,
                   const std::string& what) {
  const StatusRecord seen = unpack_record(words);
  if (seen == expected) return;
  env.error(what + " differs from the model");
  std::printf("  expected %s\n  seen     %s\n", describe(expected).c_str(), describe(seen).c_str());
}

// The drained CPI's record on the port no later than the first STATUS read
// with IDLE high, and the registers that software reads after it
// STATUS.IDLE low at the last read before the drain end and high from it on
void expect_idle_rise(Env& env, const IdlePoll& idle, int64_t drain_end, const std::string& what) {
  if (idle.high < 0) {
    env.error(what + ": STATUS.IDLE not high by the end of the poll");
    return;
  }
  if (idle.low >= drain_end || idle.high < drain_end) {
    env.error(what + ": STATUS.IDLE rises after clock " + std::to_string(idle.low) + " and by " +
              std::to_string(idle.high) + ", expected in " + std::to_string(drain_end));
  }
}

// The drained CPI's record on the port in the clock before the drain end,
// no later than the first STATUS read with IDLE high, and the registers that
// software reads after it
void check_drained_record(Env& env, const StatusRecord& expected, int64_t drain_end, const IdlePoll& idle,
                          const SoftwareView& view, uint32_t cpis, const std::string& what) {
  const Record* found = find_record(env, expected.cpi);
  if (!found) {
    env.error(what + ": no record of the drained CPI " + std::to_string(expected.cpi));
  } else {
    std::printf("%s: record of CPI %u in clock %lld, drain end %lld, STATUS.IDLE low in %lld and high in %lld\n",
                what.c_str(), expected.cpi, (long long)found->cycle, (long long)drain_end, (long long)idle.low,
                (long long)idle.high);
    if (idle.high >= 0 && found->cycle > idle.high) {
      env.error(what + ": record of CPI " + std::to_string(expected.cpi) + " in clock " +
                std::to_string(found->cycle) + ", after STATUS.IDLE read 1 in clock " + std::to_string(idle.high));
    }
    env.expect_eq(what + ": record clock", uint64_t(drain_record_clock(drain_end)), uint64_t(found->cycle));
    expect_record(env, expected, found->words, what + ": o_record");
  }
  expect_record(env, expected, view.words, what + ": RECORD[0..7] read after IDLE");
  env.expect_eq(what + ": CPIS read after IDLE", cpis, view.cpis);
  env.expect_eq(what + ": IRQ_STATUS.RECORD read after IDLE", PRT_IRQ_RECORD, view.irq & PRT_IRQ_RECORD);
}

// Last output clock in [from, to) with a marker or a nonzero lane in the model
int64_t last_active_clock(const SamplePathResult& bit, int64_t from, int64_t to) {
  int64_t last = -1;
  for (int64_t m = from; m < std::min<int64_t>(to, int64_t(bit.out.size())); ++m) {
    const DacGroup& g = bit.out[size_t(m)];
    bool active = g.pulse_marker || g.cpi_marker;
    for (int l = 0; l < kLanes; ++l) active = active || g.lane[size_t(l)] != Cplx16{};
    if (active) last = m;
  }
  return last;
}

// STATUS.IDLE read high only after the model's last marker and echo group
// of the run have left the output
void expect_idle_after_output(Env& env, const IdlePoll& idle, int64_t last, const std::string& what) {
  if (idle.high >= 0 && idle.high <= last) {
    env.error(what + ": STATUS.IDLE read 1 in clock " + std::to_string(idle.high) +
              ", before the last output group of the run in clock " + std::to_string(last));
  }
}

uint32_t trigger_faults_of(const TriggerResult& r, uint32_t cpi) {
  uint32_t faults = 0;
  for (const TriggerFault& f : r.faults) {
    const int code = f.entry.code;
    if (code != LOG_GLITCH && code != LOG_EARLY && code != LOG_MISSING && code != LOG_LATE) continue;
    for (const PulseEvent& e : r.pulses) {
      if ((e.pulse & 0xFFFF) == f.entry.pulse && e.cpi == cpi) ++faults;
    }
  }
  return faults;
}

bool broken_in(const TriggerResult& r, uint32_t cpi) {
  return std::find(r.broken_cpis.begin(), r.broken_cpis.end(), cpi) != r.broken_cpis.end();
}

// =============================================================================
// Model records
// =============================================================================

// Record of one CPI of pulsed plays, with the sets of the pulses computed in
// order from the scene's first pulse
StatusRecord pulsed_record(const std::vector<PlanPulse>& plan, const SamplePathResult& bit, const TriggerResult& r,
                           uint32_t cpi) {
  StatusRecord rec;
  rec.cpi = cpi;
  std::vector<int> set_dropped, set_saturations, rotated, turned_off;
  uint64_t power = 0;
  const Scene* scene = nullptr;
  SceneBitTrue model(kBuild);
  for (size_t i = 0; i < plan.size(); ++i) {
    const PlanPulse& p = plan[i];
    if (p.scene_index == 0) model = SceneBitTrue(kBuild);
    PulseCommand command;
    command.pulse = p.event.pulse & 0xFFFF;
    command.cpi_first = p.event.cpi_first;
    command.scene_first = p.scene_index == 0;
    const BtSet set = model.compute(*p.scene, command);
    if (p.event.cpi != cpi) continue;
    if (!scene) {
      scene = p.scene;
      rec.gain_shift = uint32_t(bit.pulse_gains[i].shift);
      rec.gain_fine = bit.pulse_gains[i].fine;
    }
    ++rec.pulses;
    set_dropped.push_back(set.counts.dropped);
    set_saturations.push_back(set.counts.coef_saturations);
    power += set.counts.dropped_power;
    auto found = bit.rotator_saturations.find(p.event.pulse);
    rotated.push_back(found == bit.rotator_saturations.end() ? 0 : found->second);
    auto off = bit.turned_off.find(p.event.pulse);
    turned_off.push_back(off == bit.turned_off.end() ? 0 : off->second);
    auto counts = bit.pulse_counts.find(p.event.pulse);
    if (counts != bit.pulse_counts.end()) {
      rec.overrange += uint32_t(counts->second.overrange);
      rec.gaps += uint32_t(counts->second.gaps);
    }
  }
  if (!scene) return rec;
  rec.scene_id = scene->scene_id;
  rec.broken = broken_in(r, cpi) || rec.pulses != scene->cpi_len;
  rec.dropped = record_dropped(set_dropped, turned_off);
  rec.dropped_power = uint32_t(std::min<uint64_t>(power, 0xFFFFFFFFu));
  rec.coef_saturations = record_coef_saturations(set_saturations, rotated);
  auto sat = bit.cpi_out_saturations.find(cpi);
  rec.out_saturations = sat == bit.cpi_out_saturations.end() ? 0 : uint32_t(sat->second);
  rec.overrange = std::min<uint32_t>(rec.overrange, 0xFFFF);
  rec.gaps = std::min<uint32_t>(rec.gaps, 0xFFFF);
  rec.trigger_faults = trigger_faults_of(r, cpi);
  return rec;
}

// Record of one CPI of a CW run played from the given updates
StatusRecord cw_record(const std::vector<CwUpdatePlan>& updates, const std::vector<PulsePlay>& plays,
                       const SamplePathResult& bit, const TriggerResult& r, uint32_t cpi) {
  StatusRecord rec;
  rec.cpi = cpi;
  std::vector<int> set_dropped, set_saturations, rotated, turned_off;
  uint64_t power = 0;
  const Scene* scene = nullptr;
  SceneBitTrue model(kBuild);
  for (size_t k = 0; k < updates.size(); ++k) {
    const CwUpdatePlan& u = updates[k];
    const BtSet set = model.compute(*u.scene, update_command(updates, k));
    if (u.event.cpi != cpi) continue;
    if (!scene) {
      scene = u.scene;
      rec.gain_shift = uint32_t(u.gain.shift);
      rec.gain_fine = u.gain.fine;
    }
    ++rec.pulses;
    set_dropped.push_back(set.counts.dropped);
    set_saturations.push_back(set.counts.coef_saturations);
    power += set.counts.dropped_power;
    auto found = bit.rotator_saturations.find(u.event.pulse);
    rotated.push_back(found == bit.rotator_saturations.end() ? 0 : found->second);
    turned_off.push_back(cw_turned_off(plays[k], kBuild));
    auto counts = bit.pulse_counts.find(u.event.pulse);
    if (counts != bit.pulse_counts.end()) {
      rec.overrange += uint32_t(counts->second.overrange);
      rec.gaps += uint32_t(counts->second.gaps);
    }
  }
  if (!scene) return rec;
  rec.scene_id = scene->scene_id;
  rec.broken = broken_in(r, cpi) || rec.pulses != scene->cpi_len;
  rec.dropped = record_dropped(set_dropped, turned_off);
  rec.dropped_power = uint32_t(std::min<uint64_t>(power, 0xFFFFFFFFu));
  rec.coef_saturations = record_coef_saturations(set_saturations, rotated);
  auto sat = bit.cpi_out_saturations.find(cpi);
  rec.out_saturations = sat == bit.cpi_out_saturations.end() ? 0 : uint32_t(sat->second);
  rec.trigger_faults = trigger_faults_of(r, cpi);
  return rec;
}

std::vector<PlanPulse> pulsed_plan(const TriggerResult& r, const Scene& s) {
  std::vector<PlanPulse> plan;
  for (size_t k = 0; k < r.pulses.size(); ++k) {
    PlanPulse p;
    p.event = r.pulses[k];
    p.scene = &s;
    p.scene_index = int64_t(k);
    plan.push_back(p);
  }
  return plan;
}

// =============================================================================
// top_drain_record
// =============================================================================

// Pulsed scene with one still echo near the end of the window
Scene record_scene(uint32_t id, uint32_t cpi_len, int coarse) {
  Scene s = cw_scene(id, false, cpi_len);
  s.cw_mode = false;
  s.pri = kRecordPri;
  s.early = 16;
  s.late = 8;
  s.gate_width = 100;
  s.gate_delay = 10;
  s.coarse_delay = uint32_t(coarse);
  add_target(s, double(samples_per_clock(kBuild)) * coarse + late_echo(), 0.3, 0.0);
  return s;
}

struct PulsedDrain {
  int64_t enabled = 0;
  int64_t stopped = 0;
  int64_t drain_end = 0;
  TriggerResult triggers;
  std::vector<PlanPulse> plan;
  SamplePathResult bit;
  IdlePoll idle;
  SoftwareView view;
};

// One pulsed run of two triggers a PRI apart, drained by a disable 40 clocks
// after the second or by the loss of lock at the third window. The STATUS
// reads take the given parity from the expected drain end.
PulsedDrain pulsed_drain(Env& env, const Scene& s, bool lock_loss, uint32_t first_pulse, uint32_t first_cpi,
                         int parity, const std::string& what) {
  PulsedDrain d;
  d.enabled = enable(env);
  const int64_t first = d.enabled + kArmClocks;
  const int64_t second = first + int64_t(s.pri);
  env.trigger.at_cycle(first, 600.0, 6);
  env.trigger.at_cycle(second, 600.0, 6);

  int64_t n_d = 0;
  if (lock_loss) {
    run_to(env, second + int64_t(s.pri) - 200);
    d.stopped = disable_on_lock_loss(env, second + 2 * int64_t(s.pri));
    n_d = second + int64_t(s.pri) + s.late + kStrobeAfterRef;
  } else {
    d.stopped = disable_at(env, second + kDisableAfter);
    n_d = d.stopped;
    clear_record_irq_after(env, first_cpi, 1000);
  }
  const int64_t marker = second + s.gate_delay + kLatencyClocks + s.coarse_delay;
  d.idle = poll_idle(env, pulsed_drain_end(marker, int(s.gate_width), n_d), parity,
                     second + int64_t(s.pri) + kPollMargin);
  d.view = read_software_view(env, first_cpi + (lock_loss ? 0 : 1));

  TriggerConfig config = scene_trigger_config(s, first, kGlitchDefault, 1);
  config.first_pulse = first_pulse;
  config.first_cpi = first_cpi;
  d.triggers = decide_triggers(levels_between(env, d.enabled, d.stopped), config);
  env.expect_eq(what + ": pulses in the model", 2, d.triggers.pulses.size());
  env.expect_eq(what + ": lock lost in the model", lock_loss ? 1 : 0, uint64_t(d.triggers.lock_lost));
  d.plan = pulsed_plan(d.triggers, s);
  d.bit = expected_output(env.input, d.plan, Mode::BitTrue, kUnity);
  env.compare(d.bit, d.enabled + kLatencyClocks, int64_t(env.output.size()), what + ", bit-true");
  expect_idle_after_output(env, d.idle, last_active_clock(d.bit, d.enabled, int64_t(env.output.size())), what);
  if (d.bit.marker_clocks.empty()) return d;

  // The drain end of the model, from the lock loss decision of the trigger
  // model or the clock of the disable
  if (lock_loss) n_d = cw_lock_loss_drain(d.triggers);
  d.drain_end = pulsed_drain_end(d.bit.marker_clocks.back(), int(s.gate_width), n_d);
  if (lock_loss && d.stopped > d.drain_end - 2) env.error(what + ": stimulus: enable cleared after the drain end");
  expect_idle_rise(env, d.idle, d.drain_end, what);
  return d;
}

// A disable 40 clocks after the second of two pulses, each a CPI, with an
// echo near the window end, then a CPI of four pulses ended by a loss of lock
// after its second pulse, with D = 2,000. Software polls STATUS and reads the record,
// CPIS and IRQ_STATUS as soon as it sees IDLE.
void test_drain_record(Env& env) {
  env.converter.config.amplitude = 6000;
  bring_up_polled(env, kTrigOneMissing);
  const Scene a = record_scene(0xD2A0, 1, 0);
  env.expect_eq("scene A", REASON_OK, uint64_t(load(env, a, 0)));
  PulsedDrain disabled = pulsed_drain(env, a, false, 0, 0, 0, "disable");
  if (disabled.triggers.pulses.size() != 2) return;
  check_drained_record(env, pulsed_record(disabled.plan, disabled.bit, disabled.triggers, 1), disabled.drain_end,
                       disabled.idle, disabled.view, 2, "disable");

  env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_ALL);
  const Scene b = record_scene(0xD2B0, kLockLossCpi, kLockLossCoarse);
  env.expect_eq("scene B", REASON_OK, uint64_t(load(env, b, 1)));
  PulsedDrain lost = pulsed_drain(env, b, true, 2, 2, 1, "loss of lock");
  if (lost.triggers.pulses.size() != 2) return;
  check_drained_record(env, pulsed_record(lost.plan, lost.bit, lost.triggers, 2), lost.drain_end, lost.idle,
                       lost.view, 3, "loss of lock");
}

// =============================================================================
// top_drain_marker
// =============================================================================

Scene marker_scene(uint32_t id, int width) {
  Scene s = cw_scene(id, false, 1);
  s.cw_mode = false;
  s.pri = 3840;
  s.early = 0;
  s.late = 4;
  s.gate_width = uint32_t(width);
  s.gate_delay = 0;
  s.coarse_delay = kMarkerCoarse;
  add_target(s, double(samples_per_clock(kBuild)) * kMarkerCoarse + 100.5, 0.3, 0.0);
  return s;
}

// Zero input, one trigger and a disable 30 clocks after it, at each gate
// width. The pulse's marker leaves the output some 2,000 clocks later, and
// STATUS.IDLE must stay low until it and the pulse's window have left.
void drain_marker(Env& env, const std::vector<int>& widths) {
  env.stimulus = [](int64_t, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (auto& lane : g.lane) lane = Cplx16{};
  };
  bring_up_polled(env, kTrigDefault);
  int parity = 0;
  for (size_t k = 0; k < widths.size(); ++k) {
    const int width = widths[k];
    const std::string what = "gate_width " + std::to_string(width);
    const Scene s = marker_scene(0xD3000u + uint32_t(width), width);
    if (load(env, s, int(k % 2)) != REASON_OK) {
      env.error(what + ": scene rejected");
      return;
    }
    const int64_t enabled = enable(env);
    const int64_t t0 = enabled + kArmClocks;
    env.trigger.at_cycle(t0, 600.0, 6);
    const int64_t drain = disable_at(env, t0 + kMarkerDisableAfter);

    // Reads alternate in parity from one width to the next
    const int64_t predicted = pulsed_drain_end(t0 + kLatencyClocks + kMarkerCoarse, width, drain);
    const IdlePoll idle = poll_idle(env, predicted, parity, t0 + kMarkerCoarse + kPollMargin);
    parity ^= 1;
    env.run(50);

    TriggerConfig config = scene_trigger_config(s, t0);
    config.first_pulse = uint32_t(k);
    config.first_cpi = uint32_t(k);
    const TriggerResult triggers = decide_triggers(levels_between(env, enabled, drain), config);
    if (triggers.pulses.size() != 1) {
      env.error(what + ": " + std::to_string(triggers.pulses.size()) + " pulses in the model");
      continue;
    }
    const std::vector<PlanPulse> plan = pulsed_plan(triggers, s);
    const SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
    env.compare(bit, enabled + kLatencyClocks, int64_t(env.output.size()), what + ", bit-true");
    const int64_t marker = bit.marker_clocks.empty() ? -1 : bit.marker_clocks.front();
    env.expect_eq(what + ": marker clock", uint64_t(t0 + kLatencyClocks + kMarkerCoarse), uint64_t(marker));
    const int64_t drain_end = pulsed_drain_end(marker, width, drain);
    std::printf("%s: marker in clock %lld, STATUS.IDLE low in %lld and high in %lld, drain end %lld\n",
                what.c_str(), (long long)marker, (long long)idle.low, (long long)idle.high, (long long)drain_end);
    if (idle.high < 0) {
      env.error(what + ": STATUS.IDLE not high by the end of the poll");
      return;
    }
    expect_idle_after_output(env, idle, marker, what);
    expect_idle_rise(env, idle, drain_end, what);

    const Record* found = find_record(env, uint32_t(k));
    if (!found) {
      env.error(what + ": no record of CPI " + std::to_string(k));
    } else {
      if (found->cycle > idle.high) {
        env.error(what + ": record in clock " + std::to_string(found->cycle) + ", after STATUS.IDLE read 1 in clock " +
                  std::to_string(idle.high));
      }
      env.expect_eq(what + ": record clock", uint64_t(drain_record_clock(drain_end)), uint64_t(found->cycle));
      expect_record(env, pulsed_record(plan, bit, triggers, uint32_t(k)), found->words, what + ": o_record");
    }
  }
  env.expect_eq("CPIS", widths.size(), counter(env, PRT_CNT_CPIS));
  check_log(env, "zero-input drains", {});
}

void test_drain_marker(Env& env) { drain_marker(env, kMarkerWidthsLow); }
void test_drain_marker_wide(Env& env) { drain_marker(env, kMarkerWidthsHigh); }

// =============================================================================
// top_cw_drain_record
// =============================================================================

// CW scene of the trigger source with one still echo near the window end
Scene cw_record_scene(uint32_t id) {
  Scene s = cw_scene(id, false, 2);
  add_target(s, late_echo(), 0.3, 0.0);
  return s;
}

struct CwDrain {
  int64_t enabled = 0;
  int64_t drain = 0;
  int64_t close = 0;
  int64_t drain_end = 0;
  TriggerResult triggers;
  IdlePoll idle;
  SoftwareView view;
};

// A CW run of the given updates, drained by a disable a third into the last
// one, or by the missing trigger after it with the enable cleared once
// LOCK_LOST reads 1
CwDrain cw_drain(Env& env, const Scene& s, int updates, bool lock_loss, const PulseEvent* before, int parity,
                 const std::string& what) {
  CwDrain d;
  d.enabled = enable(env);
  const int64_t first = d.enabled + kArmClocks;
  for (int k = 0; k < updates; ++k) env.trigger.at_cycle(first + int64_t(k) * s.pri, 700.0, 6);
  const int64_t last_ref = first + int64_t(updates - 1) * s.pri;
  const uint32_t first_cpi = before ? before->cpi + 1 : 0;

  if (lock_loss) {
    run_to(env, last_ref + int64_t(s.pri) - 64);
    disable_on_lock_loss(env, last_ref + 2 * int64_t(s.pri));
  } else {
    d.drain = disable_at(env, last_ref + int64_t(s.pri) / 3);
    if (updates > int(s.cpi_len)) clear_record_irq_after(env, first_cpi, 2 * int64_t(s.pri));
  }
  const int64_t stopped = int64_t(env.input.size());

  TriggerConfig config = scene_trigger_config(s, first, kGlitchDefault, 1);
  if (before) {
    config.first_pulse = before->pulse + 1;
    config.first_cpi = before->cpi + 1;
  }
  d.triggers = decide_triggers(levels_between(env, d.enabled, stopped), config);
  if (lock_loss) d.drain = cw_lock_loss_drain(d.triggers);
  env.expect_eq(what + ": updates in the model", uint64_t(updates), d.triggers.pulses.size());
  env.expect_eq(what + ": lock lost in the model", lock_loss ? 1 : 0, uint64_t(d.triggers.lock_lost));
  if (d.triggers.pulses.empty() || d.drain == kGateOpen) return d;
  d.close = cw_gate_close(d.triggers.pulses.back(), s, d.drain);

  d.drain_end = cw_drain_end(d.close, int(s.coarse_delay));
  if (lock_loss && stopped > d.drain_end - 2) env.error(what + ": stimulus: enable cleared after the drain end");
  d.idle = poll_idle(env, d.drain_end, parity, d.close + s.coarse_delay + kPollMargin);
  d.view = read_software_view(env, d.triggers.pulses.back().cpi);
  std::printf("%s: gate close %lld, STATUS.IDLE low in %lld and high in %lld, drain end %lld\n", what.c_str(),
              (long long)d.close, (long long)d.idle.low, (long long)d.idle.high, (long long)d.drain_end);
  expect_idle_rise(env, d.idle, d.drain_end, what);
  return d;
}

// A CW run of three updates, two CPIs of two, drained by a disable in the
// third, then a run of one update that loses lock
void test_cw_drain_record(Env& env) {
  env.converter.config.amplitude = 6000;
  bring_up_polled(env, kTrigOneMissing);
  const Scene s = cw_record_scene(0xD4C0);
  env.expect_eq("CW scene", REASON_OK, uint64_t(load(env, s, 0)));

  std::vector<CwDrain> drains;
  drains.push_back(cw_drain(env, s, 3, false, nullptr, 0, "disable"));
  if (drains.back().triggers.pulses.size() != 3) return;
  env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_ALL);
  const PulseEvent before = drains.back().triggers.pulses.back();
  drains.push_back(cw_drain(env, s, 1, true, &before, 1, "loss of lock"));
  if (drains.back().triggers.pulses.size() != 1) return;

  // Both runs against the bit-true model, each with its gate closed
  std::vector<PulseEvent> events;
  std::vector<std::pair<size_t, int64_t>> closes;
  for (const CwDrain& d : drains) {
    events.insert(events.end(), d.triggers.pulses.begin(), d.triggers.pulses.end());
    closes.push_back({events.size() - 1, d.close});
  }
  const std::vector<CwUpdatePlan> updates = one_scene(events, s);
  const std::vector<PulsePlay> plays = closed_plays(updates, closes);
  const SamplePathResult bit = run_sample_path(env.input, plays, cw_config());
  const int64_t end = int64_t(env.output.size());
  env.compare(bit, 0, end, "CW drains, bit-true");
  expect_markers(env, bit, 0, end, "CW drains: markers");

  const TriggerResult all = joined(drains[0].triggers, drains[1].triggers);
  const char* names[] = {"disable", "loss of lock"};
  const uint32_t cpis[] = {2, 3};
  for (size_t k = 0; k < drains.size(); ++k) {
    const CwDrain& d = drains[k];
    const uint32_t cpi = d.triggers.pulses.back().cpi;
    const int64_t to = k + 1 < drains.size() ? drains[k + 1].enabled : end;
    expect_idle_after_output(env, d.idle, last_active_clock(bit, d.enabled, to), names[k]);
    check_drained_record(env, cw_record(updates, plays, bit, all, cpi), d.drain_end, d.idle, d.view, cpis[k],
                         names[k]);
  }
  const auto closed = cw_record_clocks(plays, bit);
  const Record* first = find_record(env, 0);
  if (closed.count(0) && first) env.expect_eq("record of CPI 0 clock", uint64_t(closed.at(0)), uint64_t(first->cycle));
}

// =============================================================================
// top_drain_saturation and top_cw_drain_saturation
// =============================================================================

// One path at the largest integer delay, with both weights nonzero, and a
// gain at which full-scale input saturates the last group of the window
struct SaturationDraw {
  uint32_t pri = 0;
  uint32_t early = 0;
  uint32_t late = 0;
  uint32_t gate_width = 0;
  uint32_t gate_delay = 0;
  uint32_t coarse = 0;
  uint32_t cpi_len = 1;
  int amplitude = 0;
  double fraction = 0.0;
  int shift = 0;
};

constexpr uint32_t kFineFull = 0xFFFF;
constexpr int kAmplitudeLow = 8000;
constexpr int kAmplitudeHigh = 20000;
constexpr int kShiftLow = 6;
constexpr int kShiftHigh = 10;

// A lane that carries W1 alone saturates on full-scale input when
// |W1| * 65,535 / 2^(15 + shift) exceeds 1, and a margin of 1.25 is kept
constexpr double kShiftMargin = 1.25;

// The loss of lock comes before the window has left at every drawn PRI
constexpr uint32_t kLockLossCoarseLow = 2600;

// Quiet clocks checked after the last group of a window
constexpr int64_t kQuietClocks = 64;

// How a run ends: a disable, a disable from just before the predicted
// reference of the next update (CW), or a loss of lock
enum class RunEnd { kDisable, kLateDisable, kLockLoss };

// Numbers of the next pulse and CPI, and the records written since reset
struct Numbering {
  uint32_t pulse = 0;
  uint32_t cpi = 0;
  uint32_t records = 0;
};

int draw_int(std::mt19937& rng, int64_t low, int64_t high) {
  return int(std::uniform_int_distribution<int64_t>(low, high)(rng));
}

double draw_real(std::mt19937& rng, double low, double high) {
  return std::uniform_real_distribution<double>(low, high)(rng);
}

// Amplitude, fraction and the shift, at most the largest that still
// saturates a lane of W1 alone
void draw_path(std::mt19937& rng, SaturationDraw& d) {
  d.amplitude = draw_int(rng, kAmplitudeLow, kAmplitudeHigh);
  d.fraction = draw_real(rng, 0.03, 0.95);
  const double weight = d.fraction * d.amplitude * kFineFull / 32768.0 / kShiftMargin;
  const int most = std::clamp(int(std::floor(std::log2(weight))), kShiftLow, kShiftHigh);
  d.shift = draw_int(rng, kShiftLow, most);
}

SaturationDraw draw_pulsed(std::mt19937& rng, bool lock_loss) {
  SaturationDraw d;
  d.pri = uint32_t(draw_int(rng, 3840, 4600));
  d.early = uint32_t(draw_int(rng, 0, kEarlyMax));
  d.late = uint32_t(draw_int(rng, 0, kLateMax));
  d.gate_width = uint32_t(draw_int(rng, 1, 600));
  d.gate_delay = uint32_t(draw_int(rng, 0, d.pri - d.early - d.gate_width - kWindowClocks - kGuardClocks));
  d.coarse = uint32_t(draw_int(rng, 0, 63) + (lock_loss ? kLockLossCoarseLow : 0));
  draw_path(rng, d);
  return d;
}

SaturationDraw draw_cw(std::mt19937& rng) {
  SaturationDraw d;
  d.pri = uint32_t(draw_int(rng, 3840, 4600));
  d.early = uint32_t(draw_int(rng, 0, kEarlyMax));
  d.late = uint32_t(draw_int(rng, 0, kLateMax));
  d.gate_width = 256;
  d.coarse = uint32_t(draw_int(rng, 0, 63));
  const int notice = std::max(0, kCwNoticeMinClocks - int(d.coarse));
  d.gate_delay = uint32_t(draw_int(rng, notice, d.pri - d.early - kGuardClocks));
  d.cpi_len = uint32_t(draw_int(rng, 1, 2));
  draw_path(rng, d);
  return d;
}

std::string describe(const SaturationDraw& d) {
  char text[320];
  std::snprintf(text, sizeof(text),
                "pri %u early %u late %u gate_width %u gate_delay %u D %u cpi_len %u amplitude %d fraction %.3f "
                "shift %d",
                d.pri, d.early, d.late, d.gate_width, d.gate_delay, d.coarse, d.cpi_len, d.amplitude, d.fraction,
                d.shift);
  return text;
}

Scene saturation_scene(uint32_t id, const SaturationDraw& d, bool cw) {
  Scene s = cw_scene(id, false, d.cpi_len);
  s.cw_mode = cw;
  s.pri = d.pri;
  s.early = d.early;
  s.late = d.late;
  s.gate_width = d.gate_width;
  s.gate_delay = d.gate_delay;
  s.coarse_delay = d.coarse;
  const double programmed = double(samples_per_clock(kBuild)) * d.coarse + tap_delay_max(kBuild) + d.fraction;
  add_target(s, programmed, double(d.amplitude) / 131072.0, 0.0);
  return s;
}

uint32_t manual_gain(int shift, uint32_t fine) { return (uint32_t(shift) << 16) | fine; }

// The bit-true set holds one slot at the largest delay with both weights
// nonzero on every channel
void expect_last_slot(Env& env, const Scene& s, const std::string& what) {
  PulseCommand command;
  command.cpi_first = true;
  command.scene_first = true;
  const BtSet set = SceneBitTrue(kBuild).compute(s, command);
  int slots = 0;
  bool weights = true;
  for (const Slot& slot : set.set.slot) {
    if (!slot.valid) continue;
    ++slots;
    if (slot.delay != tap_delay_max(kBuild)) {
      env.error(what + ": stimulus: slot at delay " + std::to_string(slot.delay));
    }
    for (int c = 0; c < channels(kBuild); ++c) {
      weights = weights && (slot.w0[size_t(c)].re || slot.w0[size_t(c)].im);
      weights = weights && (slot.w1[size_t(c)].re || slot.w1[size_t(c)].im);
    }
  }
  if (slots != 1) env.error(what + ": stimulus: " + std::to_string(slots) + " slots in the set");
  if (!weights) env.error(what + ": stimulus: a weight of the slot is zero");
}

// Full-scale sample of random sign on I and Q, a function of the clock and
// lane alone
Cplx16 full_scale(uint32_t seed, int64_t clock, int lane) {
  uint64_t h = (uint64_t(seed) << 40) ^ (uint64_t(clock) << 2) ^ uint64_t(lane);
  h = (h ^ (h >> 30)) * 0xBF58476D1CE4E5B9ull;
  h = (h ^ (h >> 27)) * 0x94D049BB133111EBull;
  h ^= h >> 31;
  return {int16_t(h & 1 ? 32767 : -32768), int16_t(h & 2 ? 32767 : -32768)};
}

int lanes_saturated(const DacGroup& g) { return __builtin_popcount(g.ovr & 0xFu); }

// Saturated lanes on the port from clock from to clock last, both included
int64_t port_saturations(const Env& env, int64_t from, int64_t last) {
  int64_t count = 0;
  for (int64_t m = from; m <= last && m < int64_t(env.output.size()); ++m) {
    count += lanes_saturated(env.output[size_t(m)].dac);
  }
  return count;
}

// No lane nonzero or saturated after the last group of the window
void expect_quiet_after(Env& env, int64_t last, int64_t to, const std::string& what) {
  if (int64_t(env.output.size()) < to) env.error(what + ": output not run to clock " + std::to_string(to));
  for (int64_t m = last + 1; m < std::min<int64_t>(to, int64_t(env.output.size())); ++m) {
    const DacGroup& g = env.output[size_t(m)].dac;
    bool zero = g.ovr == 0;
    for (int l = 0; l < kLanes; ++l) zero = zero && g.lane[size_t(l)] == Cplx16{};
    if (!zero) {
      env.error(what + ": echo in output clock " + std::to_string(m) + ", after the last group of the window in " +
                std::to_string(last));
      return;
    }
  }
}

// The drained CPI's out_saturations against the lanes counted on the port
// from its first marker to the last group of the window, and the model's
void expect_window_count(Env& env, const SamplePathResult& bit, uint32_t cpi, int64_t from, int64_t last,
                         const std::string& what) {
  if (bit.out.size() <= size_t(last) || bit.out[size_t(last)].ovr == 0) {
    env.error(what + ": stimulus: no saturated lane in the last group of the window");
  }
  const int64_t port = port_saturations(env, from, last);
  const int64_t tail = port_saturations(env, last - 2, last);
  auto found = bit.cpi_out_saturations.find(cpi);
  const int64_t model = found == bit.cpi_out_saturations.end() ? 0 : found->second;
  const Record* rec = find_record(env, cpi);
  const uint64_t seen = rec ? unpack_record(rec->words).out_saturations : 0;
  std::printf("%s: CPI %u from clock %lld to the last group %lld: %lld lanes saturated on the port (%lld in the "
              "last three clocks), %lld in the model, out_saturations %llu\n",
              what.c_str(), cpi, (long long)from, (long long)last, (long long)port, (long long)tail,
              (long long)model, (unsigned long long)seen);
  env.expect_eq(what + ": saturated lanes of the model against the port", uint64_t(port), uint64_t(model));
  if (!rec) return;
  env.expect_eq(what + ": out_saturations against the lanes of the window", uint64_t(port), seen);
}

// STATUS.IDLE read 0 in every other clock around the end of a drain that
// a loss of lock started
void expect_idle_low(Env& env, int64_t drain_end, const std::string& what) {
  run_to(env, drain_end - 8);
  while (int64_t(env.input.size()) < drain_end + 8) {
    int64_t at = 0;
    if (read_at(env, PRT_REG_STATUS, &at) & PRT_STATUS_IDLE) {
      env.error(what + ": STATUS.IDLE read 1 in clock " + std::to_string(at) + " after the loss of lock");
      return;
    }
  }
}

// Record of a CPI on o_record in its clock and as the model gives it
void expect_record_at(Env& env, const StatusRecord& expected, int64_t clock, const std::string& what) {
  const Record* found = find_record(env, expected.cpi);
  if (!found) {
    env.error(what + ": no record of CPI " + std::to_string(expected.cpi));
    return;
  }
  std::printf("%s: record of CPI %u in clock %lld, expected in %lld\n", what.c_str(), expected.cpi,
              (long long)found->cycle, (long long)clock);
  env.expect_eq(what + ": record clock", uint64_t(clock), uint64_t(found->cycle));
  expect_record(env, expected, found->words, what + ": o_record");
}

// -----------------------------------------------------------------------------
// Pulsed runs
// -----------------------------------------------------------------------------

// Pulse 0 plays an impulse at gain shift 0, which saturates its two echo
// samples on every channel. AGC_MANUAL is then written for pulse 1, whose
// gate holds full-scale input, and the run is drained by a disable 30 clocks
// after pulse 1's trigger or by a loss of lock at the missing third trigger.
void pulsed_saturation_run(Env& env, std::mt19937& rng, int run, RunEnd end, int parity, Numbering& numbers) {
  const bool lock_loss = end == RunEnd::kLockLoss;
  const std::string what = std::string(lock_loss ? "loss of lock" : "disable") + " run " + std::to_string(run);
  const SaturationDraw d = draw_pulsed(rng, lock_loss);
  const int spc = samples_per_clock(kBuild);
  const int impulse = draw_int(rng, 0, int64_t(spc) * d.gate_width - 1);
  const int level = draw_int(rng, 4000, 32767) * (draw_int(rng, 0, 1) ? 1 : -1);
  const int gain_after = draw_int(rng, 1, 200);
  std::printf("%s: %s, impulse at gate sample %d of level %d, gain written %d clocks after marker 0\n", what.c_str(),
              describe(d).c_str(), impulse, level, gain_after);
  const Scene s = saturation_scene(0xD5000u + uint32_t(run), d, false);
  expect_last_slot(env, s, what);
  env.write(PRT_REG_AGC_MANUAL, manual_gain(0, 0x8000));
  if (load(env, s, run % 2) != REASON_OK) {
    env.error(what + ": scene rejected");
    return;
  }

  const int64_t enabled = enable(env);
  const int64_t t0 = enabled + kArmClocks;
  const int64_t t1 = t0 + int64_t(d.pri);
  const int64_t gate0 = t0 + d.gate_delay;
  const uint32_t seed = env.seed + uint32_t(run);
  env.stimulus = [=](int64_t clock, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (int l = 0; l < kLanes; ++l) {
      g.lane[size_t(l)] = full_scale(seed, clock, l);
      if (clock < gate0 || clock >= gate0 + int64_t(d.gate_width)) continue;
      const bool hit = kBuild == Build::W ? int64_t(impulse) == (clock - gate0) * spc + l : clock - gate0 == impulse;
      g.lane[size_t(l)] = {int16_t(hit ? level : 0), 0};
    }
  };
  env.trigger.at_cycle(t0, 600.0, 6);
  env.trigger.at_cycle(t1, 600.0, 6);

  const int64_t echo = int64_t(d.gate_delay) + kLatencyClocks + d.coarse;
  run_to(env, t0 + echo + gain_after - 2);
  write_held(env, PRT_REG_AGC_MANUAL, manual_gain(d.shift, kFineFull), true);

  int64_t n_d = 0;
  int64_t stopped = 0;
  IdlePoll idle;
  SoftwareView view;
  const uint32_t cpi0 = numbers.cpi;
  if (!lock_loss) {
    n_d = disable_at(env, t1 + kMarkerDisableAfter);
    stopped = n_d;
    run_to(env, t1 + echo + 2);
    env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_RECORD);
    const int64_t drain_end = pulsed_drain_end(t1 + echo, int(d.gate_width), n_d);
    idle = poll_idle(env, drain_end, parity, t1 + echo + kPollMargin);
    view = read_software_view(env, cpi0 + 1);
    run_to(env, drain_end + kQuietClocks);
  } else {
    // The missing third trigger is decided late + 10 clocks after its
    // predicted reference
    const int64_t lost = t1 + int64_t(d.pri) + d.late + kStrobeAfterRef;
    expect_idle_low(env, pulsed_drain_end(t1 + echo, int(d.gate_width), lost), what);
    run_to(env, t1 + echo + int64_t(d.gate_width) + kDrainEndClocks + kQuietClocks);
  }

  // Model of the run
  TriggerConfig config = scene_trigger_config(s, t0, kGlitchDefault, 1);
  config.first_pulse = numbers.pulse;
  config.first_cpi = cpi0;
  // Only triggers decided before the drain begins issue a pulse, and the
  // model decides in the clock of the reference
  const int64_t decided = lock_loss ? int64_t(env.input.size()) : stopped - kStrobeAfterRef;
  const TriggerResult triggers = decide_triggers(levels_between(env, enabled, decided), config);
  env.expect_eq(what + ": pulses in the model", 2, triggers.pulses.size());
  env.expect_eq(what + ": lock lost in the model", lock_loss ? 1 : 0, uint64_t(triggers.lock_lost));
  if (triggers.pulses.size() != 2) return;
  std::vector<PlanPulse> plan = pulsed_plan(triggers, s);
  plan[0].gain = {0, 0x8000};
  plan[1].gain = {d.shift, kFineFull};
  const SamplePathResult bit = expected_output(env.input, plan, Mode::BitTrue, kUnity);
  if (bit.marker_clocks.size() != 2) {
    env.error(what + ": model plays " + std::to_string(bit.marker_clocks.size()) + " pulses");
    return;
  }
  const int64_t m0 = bit.marker_clocks[0];
  const int64_t m1 = bit.marker_clocks[1];
  env.expect_eq(what + ": marker 1 of the model", uint64_t(t1 + echo), uint64_t(m1));
  if (lock_loss) n_d = cw_lock_loss_drain(triggers);
  const int64_t drain_end = pulsed_drain_end(m1, int(d.gate_width), n_d);
  const int64_t last = window_last_group(m1 + int64_t(d.gate_width), kBuild);
  std::printf("%s: markers in clocks %lld and %lld, drain from %lld, last group %lld, drain end %lld\n", what.c_str(),
              (long long)m0, (long long)m1, (long long)n_d, (long long)last, (long long)drain_end);
  if (drain_end != m1 + int64_t(d.gate_width) + kDrainEndClocks) {
    env.error(what + ": stimulus: the drain end is not set by the window");
  }

  // Pulse 0: the two echo samples of the impulse at the largest delay
  std::vector<uint8_t> want(size_t(m1 - m0), 0);
  for (int k = 0; k < 2; ++k) {
    const int64_t sample = int64_t(impulse) + tap_delay_max(kBuild) + k;
    want[size_t(sample / spc)] |= uint8_t(kBuild == Build::W ? 1u << (sample % spc) : 0xFu);
  }
  int64_t misplaced = 0;
  for (int64_t m = m0; m < std::min<int64_t>(m1, int64_t(env.output.size())); ++m) {
    misplaced += env.output[size_t(m)].dac.ovr != want[size_t(m - m0)];
  }
  if (misplaced) env.error(what + ": " + std::to_string(misplaced) + " clocks of pulse 0 with other lanes saturated");
  env.expect_eq(what + ": saturated lanes of pulse 0", uint64_t(2 * channels(kBuild)),
                uint64_t(port_saturations(env, m0, m1 - 1)));

  // Pulse 1 and the drain
  env.compare(bit, enabled + kLatencyClocks, int64_t(env.output.size()), what + ", bit-true");
  expect_window_count(env, bit, cpi0 + 1, m1, last, what);
  expect_quiet_after(env, last, drain_end + kQuietClocks, what);
  expect_record_at(env, pulsed_record(plan, bit, triggers, cpi0), m1 + 1, what + ", CPI " + std::to_string(cpi0));
  numbers.pulse += 2;
  numbers.cpi += 2;
  numbers.records += 2;
  const StatusRecord drained = pulsed_record(plan, bit, triggers, cpi0 + 1);
  if (!lock_loss) {
    expect_idle_rise(env, idle, drain_end, what);
    check_drained_record(env, drained, drain_end, idle, view, numbers.records, what);
    return;
  }
  expect_record_at(env, drained, drain_record_clock(drain_end), what + ", drained CPI");
  disable(env);
  if (!wait_idle(env, 20000)) env.error(what + ": not idle after the disable");
}

void test_drain_saturation(Env& env) {
  bring_up_polled(env, kTrigOneMissing);
  std::mt19937 rng(env.seed);
  Numbering numbers;
  pulsed_saturation_run(env, rng, 0, RunEnd::kDisable, 0, numbers);
  pulsed_saturation_run(env, rng, 1, RunEnd::kDisable, 1, numbers);
  pulsed_saturation_run(env, rng, 2, RunEnd::kLockLoss, 0, numbers);
  env.stimulus = nullptr;
}

// -----------------------------------------------------------------------------
// Continuous-wave runs
// -----------------------------------------------------------------------------

// Full-scale input throughout and a manual gain that saturates every CPI,
// two to four updates, and a disable in the last update or from two clocks
// before the next predicted reference up to the clock before the flywheel
// would decide it, or a loss of lock at the missing next trigger
void cw_saturation_run(Env& env, std::mt19937& rng, int run, RunEnd end, int parity, Numbering& numbers) {
  const bool lock_loss = end == RunEnd::kLockLoss;
  const std::string what = std::string(lock_loss ? "CW loss of lock" : "CW disable") + " run " + std::to_string(run);
  const SaturationDraw d = draw_cw(rng);
  const int count = draw_int(rng, 2, 4);
  const int64_t late_from = int64_t(d.pri) - 2;
  const int64_t disable_after = end == RunEnd::kLateDisable ? draw_int(rng, late_from, late_from + d.late + 6)
                                                            : draw_int(rng, 64, late_from - 1);
  std::printf("%s: %s, %d updates\n", what.c_str(), describe(d).c_str(), count);
  if (!lock_loss) {
    std::printf("%s: disable %lld clocks after the last reference\n", what.c_str(), (long long)disable_after);
  }
  const Scene s = saturation_scene(0xD6000u + uint32_t(run), d, true);
  expect_last_slot(env, s, what);
  env.write(PRT_REG_AGC_MANUAL, manual_gain(d.shift, kFineFull));
  if (load(env, s, run % 2) != REASON_OK) {
    env.error(what + ": scene rejected");
    return;
  }

  const int64_t enabled = enable(env);
  const int64_t first = enabled + kArmClocks;
  const uint32_t seed = env.seed + 16 + uint32_t(run);
  env.stimulus = [=](int64_t clock, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (int l = 0; l < kLanes; ++l) g.lane[size_t(l)] = full_scale(seed, clock, l);
  };
  for (int k = 0; k < count; ++k) env.trigger.at_cycle(first + int64_t(k) * d.pri, 700.0, 6);
  const int64_t last_ref = first + int64_t(count - 1) * d.pri;
  const int64_t echo = int64_t(d.gate_delay) + kLatencyClocks + d.coarse;

  // The last CPI's first update, whose marker comes with the record before
  // the drained one
  const int last_first = ((count - 1) / int(d.cpi_len)) * int(d.cpi_len);
  const int64_t last_marker = first + int64_t(last_first) * d.pri + echo;
  int64_t n_d = 0;
  IdlePoll idle;
  SoftwareView view;
  const uint32_t cpis = uint32_t((count + int(d.cpi_len) - 1) / int(d.cpi_len));
  if (!lock_loss) {
    n_d = disable_at(env, last_ref + disable_after);
    run_to(env, last_marker + 2);
    env.write(PRT_REG_IRQ_STATUS, PRT_IRQ_RECORD);
    const int64_t close = std::max(n_d, last_ref + int64_t(d.pri)) + d.gate_delay;
    const int64_t drain_end = cw_drain_end(close, int(d.coarse));
    idle = poll_idle(env, drain_end, parity, close + d.coarse + kPollMargin);
    view = read_software_view(env, numbers.cpi + cpis - 1);
    run_to(env, drain_end + kQuietClocks);
  } else {
    const int64_t close = last_ref + int64_t(d.pri) + d.late + kStrobeAfterRef + d.gate_delay;
    expect_idle_low(env, cw_drain_end(close, int(d.coarse)), what);
    run_to(env, close + kLatencyClocks + d.coarse + kDrainEndClocks + kQuietClocks);
  }

  // Model of the run
  TriggerConfig config = scene_trigger_config(s, first, kGlitchDefault, 1);
  config.first_pulse = numbers.pulse;
  config.first_cpi = numbers.cpi;
  const int64_t decided = lock_loss ? int64_t(env.input.size()) : n_d - kStrobeAfterRef;
  const TriggerResult triggers = decide_triggers(levels_between(env, enabled, decided), config);
  env.expect_eq(what + ": updates in the model", uint64_t(count), triggers.pulses.size());
  env.expect_eq(what + ": lock lost in the model", lock_loss ? 1 : 0, uint64_t(triggers.lock_lost));
  if (triggers.pulses.size() != size_t(count)) return;
  if (lock_loss) n_d = cw_lock_loss_drain(triggers);
  const int64_t close = cw_gate_close(triggers.pulses.back(), s, n_d);
  if (end == RunEnd::kLateDisable && close != n_d + d.gate_delay) {
    env.error(what + ": stimulus: the gate does not close from the clock of the disable");
  }
  std::vector<CwUpdatePlan> updates = one_scene(triggers.pulses, s);
  for (CwUpdatePlan& u : updates) u.gain = {d.shift, kFineFull};
  const std::vector<PulsePlay> plays = closed_plays(updates, {{updates.size() - 1, close}});
  const SamplePathResult bit = run_sample_path(env.input, plays, cw_config());
  const int64_t drain_end = cw_drain_end(close, int(d.coarse));
  const int64_t last = window_last_group(close + kLatencyClocks + d.coarse, kBuild);
  std::printf("%s: drain from %lld, gate close %lld, last group %lld, drain end %lld\n", what.c_str(), (long long)n_d,
              (long long)close, (long long)last, (long long)drain_end);
  env.compare(bit, enabled + kLatencyClocks, int64_t(env.output.size()), what + ", bit-true");
  expect_markers(env, bit, enabled + kLatencyClocks, int64_t(env.output.size()), what + ": markers");

  // Every CPI from its first marker to the next one's, the last to the
  // window's last group
  const auto record_clocks = cw_record_clocks(plays, bit);
  std::vector<size_t> starts;
  for (size_t k = 0; k < plays.size() && k < bit.marker_clocks.size(); ++k) {
    if (plays[k].cpi_first) starts.push_back(k);
  }
  for (size_t i = 0; i < starts.size(); ++i) {
    const uint32_t number = plays[starts[i]].cpi;
    const int64_t from = bit.marker_clocks[starts[i]];
    const std::string name = what + ", CPI " + std::to_string(number);
    const StatusRecord expected = cw_record(updates, plays, bit, triggers, number);
    if (i + 1 < starts.size()) {
      const int64_t to = bit.marker_clocks[starts[i + 1]];
      const Record* rec = find_record(env, number);
      const int64_t port = port_saturations(env, from, to - 1);
      std::printf("%s: %lld lanes saturated on the port from clock %lld to %lld\n", name.c_str(), (long long)port,
                  (long long)from, (long long)(to - 1));
      if (rec) env.expect_eq(name + ": out_saturations", uint64_t(port), unpack_record(rec->words).out_saturations);
      expect_record_at(env, expected, record_clocks.at(number), name);
      continue;
    }
    expect_window_count(env, bit, number, from, last, name);
    expect_quiet_after(env, last, drain_end + kQuietClocks, name);
    numbers.records += cpis;
    if (!lock_loss) {
      expect_idle_rise(env, idle, drain_end, name);
      check_drained_record(env, expected, drain_end, idle, view, numbers.records, name);
    } else {
      expect_record_at(env, expected, drain_record_clock(drain_end), name + ", drained");
    }
  }
  numbers.cpi += cpis;
  numbers.pulse += uint32_t(count);
  if (!lock_loss) return;
  disable(env);
  if (!wait_idle(env, 20000)) env.error(what + ": not idle after the disable");
}

void test_cw_drain_saturation(Env& env) {
  bring_up_polled(env, kTrigOneMissing);
  std::mt19937 rng(env.seed);
  Numbering numbers;
  cw_saturation_run(env, rng, 0, RunEnd::kDisable, 0, numbers);
  cw_saturation_run(env, rng, 1, RunEnd::kLateDisable, 1, numbers);
  cw_saturation_run(env, rng, 2, RunEnd::kLockLoss, 0, numbers);
  env.stimulus = nullptr;
}

Register r_drain_record("drain_record", test_drain_record);
Register r_drain_marker("drain_marker", test_drain_marker);
Register r_drain_marker_wide("drain_marker_wide", test_drain_marker_wide);
Register r_cw_drain_record("cw_drain_record", test_cw_drain_record);
Register r_drain_saturation("drain_saturation", test_drain_saturation);
Register r_cw_drain_saturation("cw_drain_saturation", test_cw_drain_saturation);

}  // namespace
}  // namespace tb
