// =============================================================================
// tb_drain.cpp : status record and STATUS.IDLE at the end of a drain
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdio>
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

Register r_drain_record("drain_record", test_drain_record);
Register r_drain_marker("drain_marker", test_drain_marker);
Register r_drain_marker_wide("drain_marker_wide", test_drain_marker_wide);
Register r_cw_drain_record("cw_drain_record", test_cw_drain_record);

}  // namespace
}  // namespace tb
