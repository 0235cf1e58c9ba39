// =============================================================================
// prt_rotator.h : bit-true coefficient rotator of the tap bank
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <limits>
#include <vector>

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

// Moment time t2 = m2 - h in half samples, with h = S * gate_width the middle
// of the played samples, where the tap's delay and fraction were taken
int32_t moment_time(int64_t m2, uint32_t gate_width, Build build);

// Rotated coefficients of one slot at local time m2 of a pulse whose scene
// has gate_width (pri in CW, where m2 is signed and not clamped), with the number of real components that a clamp24 or a
// clamp18 changed. An invalid slot gives zero coefficients and no saturation.
struct RotatedSlot {
  std::array<Coef, kMaxChannels> w0{};
  std::array<Coef, kMaxChannels> w1{};
  int saturations = 0;
};
RotatedSlot rotate_slot(const Slot& slot, int64_t m2, uint32_t gate_width, Build build);

// Coefficients of tap t for group g of the pulse (g from the marker's group,
// saturating at 65,535)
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
int rotator_saturations(const CoefSet& set, uint32_t gate_width, Build build, int64_t next_load = kNoNextLoad);

// Status record coef_saturations of a CPI, from the header counts of its sets
// and the rotator counts of its pulses, saturating at 65,535
uint32_t record_coef_saturations(const std::vector<int>& set_saturations,
                                 const std::vector<int>& rotator_saturations);

// COEF_SAT counter events of a CPI: sets with a saturation plus pulses with
// a rotated saturation
uint32_t coef_sat_events(const std::vector<int>& set_saturations, const std::vector<int>& rotator_saturations);

}  // namespace prt
