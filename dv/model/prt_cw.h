// =============================================================================
// prt_cw.h : continuous-wave mode of the sample path and scene checks
// =============================================================================

#pragma once

#include <cstdint>
#include <limits>
#include <map>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"
#include "prt_rotator.h"
#include "prt_sample.h"
#include "prt_scene_bt.h"
#include "prt_scene_double.h"
#include "prt_trigger.h"

namespace prt {

// =============================================================================
// Run of updates
// =============================================================================

constexpr int64_t kGateOpen = std::numeric_limits<int64_t>::max();

// First input clock of update k of a run: its reference plus the gate delay
int64_t cw_update_start(const PulseEvent& event, const Scene& scene);

// Gives every update of a CW run its gate up to the next update's start, and
// the last one up to close, the input clock at which the gate closes
// (kGateOpen while updates are still issued at the end of the input)
void cw_link_gates(std::vector<PulsePlay>& plays, int64_t close = kGateOpen);

// Input clock at which the gate of a run closes. The drain begins in clock
// drain (enable seen low or lock lost), and the stop reference is the later
// of that clock and the predicted reference of the first update not issued.
int64_t cw_gate_close(const PulseEvent& last, const Scene& scene, int64_t drain);

// Clock in which the timing unit decides the first loss of lock of a run,
// the drain clock of cw_gate_close: the model's decision clock (reference
// domain) plus the delay of the trigger filter. kGateOpen without one.
int64_t cw_lock_loss_drain(const TriggerResult& triggers);

// Input sample at which local time 0 of an update's set falls: S times the
// predicted reference plus the gate delay. The set is computed for that
// clock, and the taps start its local time at S*e on the update's first
// sample.
double cw_origin(const PulseEvent& event, const Scene& scene, Build build);

// One update of a run: its pulse event, the scene of its bank and whether
// it is the first update of that scene
struct CwUpdatePlan {
  PulseEvent event;
  const Scene* scene = nullptr;
  bool scene_first = false;
  // Gain taken at the marker when the update is CPI-first (manual AGC)
  Gain gain{17, 0x8000};
};

// Plays of a CW run for run_sample_path with SamplePathConfig::cw_mode. The
// bit-true sets come from the scene path with the offset of the update
// before (a step of PRI + e), and the double-precision contributions are the
// ones that the bit-true set kept, evaluated after the same motion in double
// with their local time 0 at cw_origin. drain is the clock in which the
// drain begins, or kGateOpen while the run goes on.
//
// sets, when given, receives the bit-true set of every play with its clocks
// of motion from the scene's first update and the Swerling roots in force.
struct CwPlaySet {
  BtSet set;
  int64_t motion = 0;
  SwerlingRoots roots{};
};
std::vector<PulsePlay> cw_plays(const std::vector<CwUpdatePlan>& updates, Build build, Mode mode,
                                int64_t drain = kGateOpen, std::vector<CwPlaySet>* sets = nullptr);

// Clocks of motion from the scene's first update to each update of the run:
// the sum of PRI + e over the updates before it in the same scene
std::vector<int64_t> cw_motion_clocks(const std::vector<CwUpdatePlan>& updates);

// Output clock of the status record of every CPI of a CW run whose next CPI
// has started, by CPI number: the clock after the next CPI's first marker.
// The last CPI of a run is closed by the drain, as in pulsed mode.
std::map<uint32_t, int64_t> cw_record_clocks(const std::vector<PulsePlay>& plays, const SamplePathResult& result);

// =============================================================================
// Tap coefficients at the switch
// =============================================================================

// Tap bank group of an output clock: groups count from the first clock after
// reset, and a group leaves the block kLatTaps + kLatAgc clocks after it
// enters the tap bank
int64_t cw_tap_group(int64_t output_clock);

// Local time of a segment of a CW update in half samples, signed and not
// clamped: the middle of the segment that begins at group a (counted from
// the update's switch group) for a tap at delay d, from the update's offset o
int64_t cw_segment_time(int64_t start, int delay, int offset, Build build);

// Segment whose result a tap of update phase q plays at group g of an update
// (g counted from its switch group switch_group, a tap bank group). Segments
// begin at the groups n with (n + q) mod 4 = 0 for every set. next_switch is
// the group of the next update's switch counted from this one's, or
// kGateOpen. The segment that holds the next switch is computed from the next
// set, so the tap holds the segment before it up to the switch. Returns the
// segment's first group counted from switch_group.
int64_t cw_segment_used(int64_t group, int phase, int64_t switch_group, int64_t next_switch);

// Step timing of an update: CW, with the update's offset, its scene's pri
// as the played length and the scene's early for the trigger source
StepTiming cw_step_timing(const PulsePlay& play);

// Rotated coefficients written for tap t of an update for the segment that
// begins at group a (counted from its switch group), at its signed local
// time and with the tap's steps (a step segment gives its step update)
RotatedSlot cw_rotate(const PulsePlay& play, int tap, int64_t start, Build build);

// Members of the slots of an update turned off at the window edge
int cw_turned_off(const PulsePlay& play, Build build);

// Coefficients of tap t for group g of an update whose switch is tap bank
// group switch_group. A next switch whose lead start comes at or before
// n_i + 12 holds the step of instant i, and every tap plays on up to it.
RotatedSlot cw_tap_coefficients(const PulsePlay& play, int tap, int64_t group, int64_t switch_group,
                                int64_t next_switch, Build build);

// Rotated saturations of a CW update: every segment whose result plays, from
// the one that holds the switch group up to the next switch. Without a next
// switch the update is the last of its run, and its segments count by the
// pulsed rule with the gate close group (gate_width of the play, saturating
// at 65,535) as the gate. A tap that the next switch silences counts the
// results that its rotator writes. Only segments before group end count,
// and the sum saturates at 65,535.
int cw_rotator_saturations(const PulsePlay& play, int64_t switch_group, int64_t next_switch, Build build,
                           int64_t end = kGateOpen);

// =============================================================================
// Scene checks
// =============================================================================

// Reason of a CW scene's own fields, REASON_OK when they pass: RANGE with
// clutter on, with too little notice for the trigger source, or with a gate
// delay past PRI_min less the guard
int cw_range_reason(const Scene& scene, bool clutter_enable);

// Smallest gate delay plus coarse delay that gives a trigger-sourced CW
// scene the notice of its switch
int cw_notice_minimum();

}  // namespace prt
