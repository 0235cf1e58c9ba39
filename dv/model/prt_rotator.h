// =============================================================================
// prt_rotator.h : bit-true coefficient rotator of the tap bank
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <limits>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"

namespace prt {

// =============================================================================
// Arithmetic steps
// =============================================================================

constexpr int kRotatorTableSize = 1024;
constexpr uint32_t kLocalTimeMax = (uint32_t(1) << 19) - 1;
constexpr int64_t kGroupMax = 65535;

// Clocks from a load to the write of segment 0 (ROT_LEAD)
constexpr int64_t kRotatorLead = 14;

// Table entries CT[k] and ST[k], 2^20
int32_t rotator_cos_table(int k);
int32_t rotator_sin_table(int k);

// Phase theta (2^-24 turn) of a reference rate at local time m2, and its
// interpolated cosine and sine (2^20)
struct RotatorPhase {
  uint32_t theta = 0;
  int64_t cos = 0;
  int64_t sin = 0;
};
RotatorPhase rotator_phase(int32_t beta_ref, int64_t m2);

// Time factor m_pi = (m2 * 205,887 + 2^11) >>> 12
int64_t rotator_time_factor(int64_t m2);

// First group a of the segment that holds group g for update phase q, and
// the local time m2 at its middle in half samples for a tap at delay d
int64_t segment_start(int64_t group, int phase);
uint32_t segment_time(int64_t start, int delay, Build build);

// Moment time t2 = m2 - r in half samples from the tap's time origin r,
// which is 0 from the load to the tap's first step. A pulsed m2 clamped to 0
// gives t2 = 0.
int64_t moment_time(int64_t m2, int64_t origin, bool pulsed);

// Rotated coefficients of a tap, with the number of real components that a
// clamp24 or a clamp18 changed (and, for a step update, the transform's
// clamp24 or a moment's clamp32). An invalid slot gives zero coefficients
// and no saturation.
struct RotatedSlot {
  std::array<Coef, kMaxChannels> w0{};
  std::array<Coef, kMaxChannels> w1{};
  int saturations = 0;
};

// Rotated coefficients of one slot at local time m2 from its load, before
// any step (time origin 0). gate_width is no longer used, because the delay
// is taken at local time 0.
RotatedSlot rotate_slot(const Slot& slot, int64_t m2, uint32_t gate_width, Build build);

// =============================================================================
// Integer-delay steps
// =============================================================================

// Timing of a set's step instants: CW or pulsed, the set's offset o (CW
// info.offset of the update's notice, 0 pulsed), the played length N in
// clocks (gate_width pulsed, pri in CW), the scene's early E for a CW scene
// of the trigger source (0 otherwise) and, for a CW set, the group of the
// next CW switch counted from the set's own (kNoNextSwitch when none comes)
constexpr int64_t kNoNextSwitch = std::numeric_limits<int64_t>::max();
struct StepTiming {
  bool cw = false;
  int offset = 0;
  uint32_t played = 0;
  uint32_t early = 0;
  int64_t next_switch = kNoNextSwitch;
};

// Timing of a pulsed set of the scene, or of a CW update with offset o
StepTiming step_timing(const Scene& scene, int offset = 0);

// Groups U_G between instants (U_s / S), and group a_i = i*U_G - o of
// instant i counted from the set's switch group
int64_t step_interval(Build build);
int64_t step_group(int instant, int offset, Build build);

// True when an instant at group a is skipped: pulsed at or past N plus the
// receive window, CW at or past N - E - GUARD_CLOCKS. A CW instant whose
// decision (group a - 35) comes at or after the next switch's lead start
// (group n0' - 34) is skipped too, and so is one at the switch group
// itself, whose decision changes nothing.
bool step_skipped(int64_t group, const StepTiming& timing);

// True when a decided CW instant at group a is held by the next switch:
// that switch's lead start comes at or before a + 12 (k = n0' - a of 46 or
// less)
bool step_held(int64_t group, const StepTiming& timing);

// Step or turn-off of one tap at instant i (group a_i) with count k and
// direction sigma: delay is the new delay d', or the old one for a turn-off.
// At a held instant the tap keeps its delay and valid bit up to the next
// switch, and a turned-off tap's members are not counted. The rotator makes
// a held step's update and re-base in full (made) when the update is issued
// by the lead start, and every result of the tap from it on plays through
// the inverse step transform. Otherwise the tap plays as one that does not
// step.
struct TapStep {
  int instant = 0;
  int64_t group = 0;
  int count = 0;
  int direction = 1;
  int delay = 0;
  bool off = false;
  bool held = false;
  bool made = false;
};

// Steps of a set: the groups of the instants that are not skipped, every
// tap's steps and its turn-off in order, and the members of the turned-off
// slots, saturating at 4,095
struct StepPlan {
  std::vector<int64_t> instants;
  std::array<std::vector<TapStep>, kTaps> taps{};
  int turned_off = 0;
  int largest_count = 0;
};
StepPlan step_plan(const CoefSet& set, Build build, const StepTiming& timing);

// Rotator state of one tap: base operands W0b, W1b (24-bit, 2^-21), the
// moments, beta_ref, the current delay and the time origin r (half samples)
struct Operand {
  int64_t re = 0;
  int64_t im = 0;
};
struct TapBase {
  bool valid = false;
  int delay = 0;
  int64_t origin = 0;
  int32_t beta_ref = 0;
  std::array<Operand, kMaxChannels> w0{};
  std::array<Operand, kMaxChannels> w1{};
  std::array<Moment, kMaxChannels> c{};
  std::array<Moment, kMaxChannels> b0{};
  std::array<Moment, kMaxChannels> b1{};
};

// Base of a slot at its load: W0b = 16*W0, W1b = 16*W1, origin 0
TapBase tap_base(const Slot& slot);

// Rotated coefficients of a base at local time m2 (pulsed clamps apply to
// m2 before the call)
RotatedSlot rotate_base(const TapBase& base, int64_t m2, bool pulsed, Build build);

// Step update at local time m2 of the step segment with the old delay: the
// coefficients written to the pending register and the re-based state. For
// a held step the coefficients pass the inverse step transform.
struct StepUpdate {
  RotatedSlot coefficients;
  TapBase next;
};
StepUpdate step_update(const TapBase& base, int64_t m2, int count, int direction, bool pulsed, Build build,
                       bool held = false);

// Result of a held tap: rotate_base of its re-based state at m2 (formed with
// the new delay) through the inverse step transform of factor sigma*k,
// where a component counts one saturation for its forward and inverse
// clamps together
RotatedSlot rotate_held(const TapBase& base, int64_t m2, bool pulsed, Build build, int64_t factor);

// Taps of one played set: what each tap plays at every group, with its steps
class TapPlayer {
 public:
  TapPlayer() = default;
  TapPlayer(const Slot& slot, int tap, const std::vector<TapStep>& steps, const StepTiming& timing, Build build);

  // time is the local time m2 of the update whose result plays
  struct Play {
    bool valid = false;
    int delay = 0;
    int64_t time = 0;
    RotatedSlot coefficients;
  };

  // Group g of the set, in the segment that begins at group a (the segment
  // whose result the tap plays, as its schedule gives it)
  Play play(int64_t segment, int64_t group);

  // Result written for segment a, a step update's included, and whether it
  // is written at all (a turned-off tap's later segments are not). The
  // later segments of a tap turned off at a held instant are written and
  // count no saturation. delay is the delay of the segment's local time.
  bool written(int64_t segment, RotatedSlot* result, int* delay);

  // Local time m2 of segment a for delay d
  int64_t local_time(int64_t segment, int delay) const;

  // Segment of the tap's last step or turn-off
  int64_t last_step_segment() const {
    return events_.empty() ? std::numeric_limits<int64_t>::min() : events_.back().segment;
  }

 private:
  struct Event {
    int64_t segment = 0;
    int64_t group = 0;
    bool off = false;
    bool held = false;
    TapBase before;
    StepUpdate update;
  };
  // Normal update of segment a from the base after event j (-1 for the load)
  const RotatedSlot& rotated(int64_t segment, int event);
  const TapBase& base_after(int event) const { return event < 0 ? initial_ : events_[size_t(event)].update.next; }
  bool pulsed() const { return !timing_.cw; }

  Build build_ = Build::W;
  StepTiming timing_;
  TapBase initial_;
  std::vector<Event> events_;
  std::array<int64_t, 2> cached_segment_{{std::numeric_limits<int64_t>::min(), std::numeric_limits<int64_t>::min()}};
  std::array<int, 2> cached_event_{{-2, -2}};
  std::array<RotatedSlot, 2> cached_{};
  int next_cache_ = 0;
};

// Coefficients of tap t for group g of a pulsed set (g from the marker's
// group, saturating at 65,535 for the segment), with the set's steps
RotatedSlot tap_coefficients(const CoefSet& set, int tap, int64_t group, uint32_t gate_width, Build build);

// =============================================================================
// Saturation counts
// =============================================================================

// Segment a of a tap at delay d counts when its middle lies inside the gate
// of gate_width clocks
bool segment_counted(int64_t start, int delay, uint32_t gate_width, Build build);

// Rotated saturations of the pulse that plays the set: every valid tap and
// every counted segment written up to the next load, next_load clocks after
// the pulse's own, saturating at 65,535. A pulse whose next load is not
// known counts over its whole gate.
constexpr int64_t kNoNextLoad = std::numeric_limits<int64_t>::max();
// The set steps as a pulsed set of gate_width clocks, or at the given timing.
int rotator_saturations(const CoefSet& set, uint32_t gate_width, Build build, int64_t next_load = kNoNextLoad,
                        const StepTiming* timing = nullptr);

// Status record coef_saturations of a CPI, from the header counts of its sets
// and the rotator counts of its pulses, saturating at 65,535
uint32_t record_coef_saturations(const std::vector<int>& set_saturations,
                                 const std::vector<int>& rotator_saturations);

// COEF_SAT counter events of a CPI: sets with a saturation plus pulses with
// a rotated saturation
uint32_t coef_sat_events(const std::vector<int>& set_saturations, const std::vector<int>& rotator_saturations);

// Status record dropped of a CPI: the header counts of its sets plus the
// members turned off in its pulses, saturating at 65,535 (no dropped power
// is added for a turned-off member)
uint32_t record_dropped(const std::vector<int>& set_dropped, const std::vector<int>& turned_off);

// DROPPED counter events of a CPI: sets with a dropped contribution plus
// pulses with a turned-off member
uint32_t dropped_events(const std::vector<int>& set_dropped, const std::vector<int>& turned_off);

}  // namespace prt
