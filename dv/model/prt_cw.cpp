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

int cw_refresh_parts(uint32_t pri, int64_t part_max) {
  if (part_max <= 0) return 1;
  return int(std::max<int64_t>(1, (int64_t(pri) + part_max - 1) / part_max));
}

int64_t cw_part_start(uint32_t pri, int parts, int j) { return int64_t(pri) * j / parts; }

std::vector<PulsePlay> cw_plays(const std::vector<CwUpdatePlan>& updates, Build build, Mode mode, int64_t drain,
                                int64_t refresh_max, std::vector<CwPlaySet>* sets) {
  std::vector<PulsePlay> plays;
  SceneBitTrue scene_path(build);
  const std::vector<int64_t> motion = cw_motion_clocks(updates);
  const int64_t close =
      updates.empty() ? kGateOpen : cw_gate_close(updates.back().event, *updates.back().scene, drain);
  int64_t last_motion = 0;
  for (size_t k = 0; k < updates.size(); ++k) {
    const CwUpdatePlan& u = updates[k];
    const Scene& scene = *u.scene;
    const int parts = mode == Mode::BitTrue ? cw_refresh_parts(scene.pri, refresh_max) : 1;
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
    if (parts > 1) {
      if (k > 0 && !u.scene_first) command.step = motion[k] - last_motion;
      command.played = uint32_t(cw_part_start(scene.pri, parts, 1));
      play.played = command.played;
    }
    BtSet set = scene_path.compute(scene, command);
    if (mode == Mode::BitTrue) {
      play.set = set.set;
    } else {
      play.set.present = true;
      kept_contributions_at(scene, build, motion[k], set, swerling_roots(scene, scene_path), &play.contributions);
    }
    plays.push_back(play);
    last_motion = motion[k];
    if (sets) sets->push_back({set, motion[k], swerling_roots(scene, scene_path)});

    // Refresh parts, each switched in at its own start on the update's
    // local time, up to the next update's switch or the gate close
    const int64_t next_start = k + 1 < updates.size() ? cw_update_start(updates[k + 1].event, *updates[k + 1].scene)
                                                      : close;
    for (int j = 1; j < parts; ++j) {
      const int64_t from = cw_part_start(scene.pri, parts, j);
      const int64_t to = j + 1 < parts ? cw_part_start(scene.pri, parts, j + 1) : int64_t(scene.pri);
      PulseCommand step;
      step.pulse = command.pulse;
      step.step = motion[k] + from - last_motion;
      step.played = uint32_t(to - from);
      BtSet part_set = scene_path.compute(scene, step);
      last_motion = motion[k] + from;

      PulsePlay part = play;
      part.part = j;
      part.cpi_first = false;
      part.scene_first = false;
      part.gate_start = play.gate_start - u.event.offset + from;
      part.offset = 0;
      part.origin = play.origin + double(samples_per_clock(build)) * double(from);
      part.played = step.played;
      part.set = part_set.set;
      if (part.gate_start <= plays.back().gate_start || part.gate_start >= std::min(next_start, close)) continue;
      plays.push_back(part);
      if (sets) sets->push_back({part_set, last_motion, swerling_roots(scene, scene_path)});
    }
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

RotatedSlot cw_rotate(const PulsePlay& play, int tap, int64_t start, Build build) {
  if (!play.set.present) return RotatedSlot{};
  const Slot& slot = play.set.slot[size_t(tap)];
  uint32_t played = play.scene ? played_length(*play.scene) : uint32_t(play.gate_width);
  if (play.played) played = play.played;
  return rotate_slot(slot, cw_segment_time(start, slot.delay, play.offset, build), played, build);
}

RotatedSlot cw_tap_coefficients(const PulsePlay& play, int tap, int64_t group, int64_t switch_group,
                                int64_t next_switch, Build build) {
  return cw_rotate(play, tap, cw_segment_used(group, tap % kSegmentClocks, switch_group, next_switch), build);
}

int cw_rotator_saturations(const PulsePlay& play, int64_t switch_group, int64_t next_switch, Build build,
                           int64_t end) {
  if (!play.set.present) return 0;
  end = std::min(end, next_switch == kGateOpen ? int64_t(play.gate_width) : next_switch);
  int64_t count = 0;
  for (int tap = 0; tap < kTaps; ++tap) {
    const Slot& slot = play.set.slot[size_t(tap)];
    if (!slot.valid || !slot.moving()) continue;
    const int phase = tap % kSegmentClocks;
    for (int64_t start = cw_segment_used(0, phase, switch_group, kGateOpen); start < end; start += kSegmentClocks) {
      if (next_switch != kGateOpen && start + kSegmentClocks > next_switch) break;
      count += cw_rotate(play, tap, start, build).saturations;
    }
  }
  return int(std::min<int64_t>(count, 65535));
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
