// =============================================================================
// prt_cw.cpp : continuous-wave mode of the sample path and scene checks
// =============================================================================

#include "prt_cw.h"

#include <algorithm>
#include <climits>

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

int64_t cw_gate_close(const PulseEvent& last, const Scene& scene) {
  return last.ref + int64_t(scene.pri) + int64_t(scene.gate_delay);
}

double cw_motion_origin(int64_t first_start, int64_t index, const Scene& scene, Build build) {
  return double(samples_per_clock(build)) * double(first_start + index * int64_t(scene.pri));
}

// =============================================================================
// Tap coefficients at the switch
// =============================================================================

int64_t cw_segment_time(int64_t start, int delay, int offset, Build build) {
  const int64_t s = samples_per_clock(build);
  return 2 * s * (start + offset) + 4 * s - 1 - 2 * int64_t(delay);
}

int64_t cw_segment_used(int64_t group, int phase, int64_t next_switch) {
  int64_t start = group - (((group + phase) % kSegmentClocks + kSegmentClocks) % kSegmentClocks);
  if (next_switch != kGateOpen && start + kSegmentClocks > next_switch && start > 0) start -= kSegmentClocks;
  return start;
}

RotatedSlot cw_rotate(const PulsePlay& play, int tap, int64_t start, Build build) {
  if (!play.set.present) return RotatedSlot{};
  const Slot& slot = play.set.slot[size_t(tap)];
  const int64_t m2 = cw_segment_time(start, slot.delay, play.offset, build);
  return rotate_slot(slot, uint32_t(std::clamp<int64_t>(m2, 0, kLocalTimeMax)), build);
}

RotatedSlot cw_tap_coefficients(const PulsePlay& play, int tap, int64_t group, int64_t next_switch, Build build) {
  return cw_rotate(play, tap, cw_segment_used(group, tap % kSegmentClocks, next_switch), build);
}

// =============================================================================
// Scene checks
// =============================================================================

int cw_notice_minimum() { return 0; }

int cw_range_reason(const Scene& scene, bool clutter_enable) {
  if (!scene.cw_mode) return REASON_OK;
  if (clutter_enable) return REASON_RANGE;
  if (!scene.update_internal && int64_t(scene.gate_delay) + scene.coarse_delay < cw_notice_minimum()) {
    return REASON_RANGE;
  }
  return REASON_OK;
}

}  // namespace prt
