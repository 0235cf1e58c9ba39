// =============================================================================
// prt_cw.cpp : continuous-wave mode of the sample path and scene checks
// =============================================================================

#include "prt_cw.h"

#include <algorithm>
#include <climits>

#include "prt_scene_bt.h"
#include "prt_scene_double.h"

namespace prt {

// =============================================================================
// Run of updates
// =============================================================================

int64_t cw_update_start(const PulseEvent& event, const Scene& scene) { return event.ref + int64_t(scene.gate_delay); }

void cw_link_gates(std::vector<PulsePlay>& plays, int64_t close) {
  for (size_t k = 0; k < plays.size(); ++k) {
    int64_t end = k + 1 < plays.size() ? plays[k + 1].gate_start : close;
    end = std::min(end, close);
    plays[k].gate_width = int(std::clamp<int64_t>(end - plays[k].gate_start, 0, INT_MAX));
  }
}

int64_t cw_gate_close(const PulseEvent& last, const Scene& scene, int64_t drain) {
  if (drain == kGateOpen) return kGateOpen;
  return std::max(drain, last.ref + int64_t(scene.pri)) + int64_t(scene.gate_delay);
}

int64_t cw_lock_loss_drain(const TriggerResult& triggers) {
  for (const TriggerFault& f : triggers.faults) {
    if (f.entry.code == LOG_LOCK_LOST) return f.clock + kSyncStages + kGlitchMax - 1;
  }
  return kGateOpen;
}

double cw_origin(const PulseEvent& event, const Scene& scene, Build build) {
  return double(samples_per_clock(build)) * double(event.ref - event.offset + int64_t(scene.gate_delay));
}

std::vector<int64_t> cw_motion_clocks(const std::vector<CwUpdatePlan>& updates) {
  std::vector<int64_t> motion(updates.size(), 0);
  for (size_t k = 1; k < updates.size(); ++k) {
    if (updates[k].scene_first) continue;
    motion[k] = motion[k - 1] + int64_t(updates[k - 1].scene->pri) + updates[k - 1].event.offset;
  }
  return motion;
}

std::vector<PulsePlay> cw_plays(const std::vector<CwUpdatePlan>& updates, Build build, Mode mode, int64_t drain,
                                std::vector<CwPlaySet>* sets) {
  std::vector<PulsePlay> plays;
  SceneBitTrue scene_path(build);
  const std::vector<int64_t> motion = cw_motion_clocks(updates);
  const int64_t close =
      updates.empty() ? kGateOpen : cw_gate_close(updates.back().event, *updates.back().scene, drain);
  for (size_t k = 0; k < updates.size(); ++k) {
    const CwUpdatePlan& u = updates[k];
    const Scene& scene = *u.scene;
    PulsePlay play;
    play.pulse = u.event.pulse;
    play.cpi = u.event.cpi;
    play.cpi_first = u.event.cpi_first;
    play.scene_first = u.scene_first;
    play.gate_start = cw_update_start(u.event, scene);
    play.coarse = int(scene.coarse_delay);
    play.gain = u.gain;
    play.scene_gain = {int(scene.agc_init_shift), scene.agc_init_fine};
    play.scene = u.scene;
    play.offset = u.event.offset;
    play.origin = cw_origin(u.event, scene, build);

    // The set of update k is requested at the strobe of update k - 1 and
    // carries that update's offset
    PulseCommand command;
    command.pulse = u.event.pulse & 0xFFFF;
    command.cpi_first = u.event.cpi_first;
    command.scene_first = u.scene_first;
    command.offset = (k > 0 && !u.scene_first) ? updates[k - 1].event.offset : 0;
    BtSet set = scene_path.compute(scene, command);
    if (mode == Mode::BitTrue) {
      play.set = set.set;
    } else {
      play.set.present = true;
      kept_contributions_at(scene, build, motion[k], set, swerling_roots(scene, scene_path), &play.contributions);
    }
    plays.push_back(play);
    if (sets) sets->push_back({set, motion[k], swerling_roots(scene, scene_path)});
  }
  if (!plays.empty()) cw_link_gates(plays, close);
  return plays;
}

std::map<uint32_t, int64_t> cw_record_clocks(const std::vector<PulsePlay>& plays, const SamplePathResult& result) {
  std::map<uint32_t, int64_t> clocks;
  bool open = false;
  uint32_t cpi = 0;
  for (size_t k = 0; k < plays.size() && k < result.marker_clocks.size(); ++k) {
    if (!plays[k].cpi_first) continue;
    if (open) clocks[cpi] = result.marker_clocks[k] + 1;
    open = true;
    cpi = plays[k].cpi;
  }
  return clocks;
}

// =============================================================================
// Tap coefficients at the switch
// =============================================================================

int64_t cw_tap_group(int64_t output_clock) { return output_clock - kLatTaps - kLatAgc; }

int64_t cw_segment_time(int64_t start, int delay, int offset, Build build) {
  const int64_t s = samples_per_clock(build);
  return 2 * s * (start + offset) + 4 * s - 1 - 2 * int64_t(delay);
}

// Segments are counted from the set's own marker (Tap Bank specification,
// section 12.7), whatever the marker's group is in the tap bank's count
int64_t cw_segment_used(int64_t group, int phase, int64_t switch_group, int64_t next_switch) {
  (void)switch_group;
  const int64_t start = group - (((group + phase) % kSegmentClocks + kSegmentClocks) % kSegmentClocks);
  const bool straddles = next_switch != kGateOpen && start < next_switch && start + kSegmentClocks > next_switch;
  return straddles ? start - kSegmentClocks : start;
}

StepTiming cw_step_timing(const PulsePlay& play) {
  StepTiming timing;
  if (play.scene) {
    timing = step_timing(*play.scene, play.offset);
  } else {
    timing.played = uint32_t(play.gate_width);
    timing.offset = play.offset;
  }
  timing.cw = true;
  return timing;
}

RotatedSlot cw_rotate(const PulsePlay& play, int tap, int64_t start, Build build) {
  if (!play.set.present) return RotatedSlot{};
  const StepTiming timing = cw_step_timing(play);
  const StepPlan plan = step_plan(play.set, build, timing);
  TapPlayer player(play.set.slot[size_t(tap)], tap, plan.taps[size_t(tap)], timing, build);
  RotatedSlot result;
  int delay = 0;
  player.written(start, &result, &delay);
  return result;
}

RotatedSlot cw_tap_coefficients(const PulsePlay& play, int tap, int64_t group, int64_t switch_group,
                                int64_t next_switch, Build build) {
  if (!play.set.present) return RotatedSlot{};
  StepTiming timing = cw_step_timing(play);
  if (next_switch != kGateOpen) timing.next_switch = next_switch;
  const StepPlan plan = step_plan(play.set, build, timing);
  TapPlayer player(play.set.slot[size_t(tap)], tap, plan.taps[size_t(tap)], timing, build);
  return player.play(cw_segment_used(group, tap % kSegmentClocks, switch_group, next_switch), group).coefficients;
}

int cw_rotator_saturations(const PulsePlay& play, int64_t switch_group, int64_t next_switch, Build build,
                           int64_t end) {
  if (!play.set.present) return 0;
  const bool closed = next_switch == kGateOpen;
  StepTiming timing = cw_step_timing(play);
  if (!closed) timing.next_switch = next_switch;
  const StepPlan plan = step_plan(play.set, build, timing);

  // A set cut short by the next load counts every segment that it plays.
  // The last update of a run counts the segments whose middle lies inside
  // the gate up to its close group, as a pulsed set of that gate width.
  const uint32_t close_group = uint32_t(std::clamp<int64_t>(play.gate_width, 0, kGroupMax));
  if (!closed) end = std::min(end, next_switch);
  int64_t count = 0;
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = play.set.slot[size_t(tap)];
    const std::vector<TapStep>& steps = plan.taps[size_t(tap)];
    if (!slot.valid || (!slot.moving() && steps.empty())) continue;
    TapPlayer player(slot, tap, steps, timing, build);
    const int phase = tap % kSegmentClocks;
    const int64_t last = closed ? std::min(segment_start(kGroupMax, phase), end - 1) : end - 1;
    for (int64_t start = cw_segment_used(0, phase, switch_group, kGateOpen); start <= last;
         start += kSegmentClocks) {
      if (!closed && start + kSegmentClocks > next_switch) break;
      RotatedSlot result;
      int delay = 0;
      if (!player.written(start, &result, &delay)) break;
      if (!closed || segment_counted(start, delay, close_group, build)) {
        count += result.saturations;
      } else if (start >= player.last_step_segment()) {
        break;
      }
    }
  }
  return int(std::min<int64_t>(count, 65535));
}

int cw_turned_off(const PulsePlay& play, Build build) {
  if (!play.set.present) return 0;
  return step_plan(play.set, build, cw_step_timing(play)).turned_off;
}

// =============================================================================
// Scene checks
// =============================================================================

int cw_notice_minimum() { return kCwNoticeMinClocks; }

int cw_range_reason(const Scene& scene, bool clutter_enable) {
  if (!scene.cw_mode) return REASON_OK;
  if (clutter_enable) return REASON_RANGE;
  if (!scene.update_internal && int64_t(scene.gate_delay) + scene.coarse_delay < cw_notice_minimum()) {
    return REASON_RANGE;
  }
  if (int64_t(scene.gate_delay) + kGuardClocks > scene.pri_min()) return REASON_RANGE;
  return REASON_OK;
}

}  // namespace prt
