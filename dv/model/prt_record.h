// =============================================================================
// prt_record.h : status record fields and drain clocks
// =============================================================================

#pragma once

#include <array>
#include <cstdint>

#include "prt_model.h"

namespace prt {

// =============================================================================
// Status record
// =============================================================================

// Fields of status_rec_t, packed from bit 0 of word 0 as RECORD[0..7] holds it
struct StatusRecord {
  uint32_t cpi = 0;
  uint32_t scene_id = 0;
  uint32_t pulses = 0;
  bool broken = false;
  uint32_t gain_shift = 0;
  uint32_t gain_fine = 0;
  uint32_t dropped = 0;
  uint32_t dropped_power = 0;
  uint32_t coef_saturations = 0;
  uint32_t out_saturations = 0;
  uint32_t overrange = 0;
  uint32_t gaps = 0;
  uint32_t trigger_faults = 0;
  uint32_t set_faults = 0;

  bool operator==(const StatusRecord& other) const { return pack_words() == other.pack_words(); }
  bool operator!=(const StatusRecord& other) const { return !(*this == other); }
  std::array<uint32_t, 8> pack_words() const;
};

StatusRecord unpack_record(const std::array<uint32_t, 8>& words);

// =============================================================================
// Drain clocks
// =============================================================================

// Clock n_idle in which a drain ends (Interface specification, sections 5.2
// and 5.5). After a disable STATUS.IDLE reads 1 from it on, and after a loss
// of lock the block primes again as after an enable taking effect in
// n_idle - 2. n_d is the clock in which the drain begins.

// n_idle lies this many clocks after the output clock of the first input
// clock past the gate (m + w for a pulse, c + Lambda + D for a CW run)
constexpr int kDrainEndClocks = kWindowClocks + 2;

// Output clock of the last group of a window, the echo of the last gated
// sample through the W1 weight at the largest integer delay, for a gate
// whose first input clock past it leaves the output in clock end
int64_t window_last_group(int64_t end, Build build);

// Pulsed run: marker is the output clock of the last issued pulse's marker
// and gate_width that of its scene
int64_t pulsed_drain_end(int64_t marker, int gate_width, int64_t n_d);

// Continuous-wave run: close is the first input clock after the gate, and
// coarse the run's D
int64_t cw_drain_end(int64_t close, int coarse);

// Output clock of o_record_valid of the CPI that a drain closes
inline int64_t drain_record_clock(int64_t drain_end) { return drain_end - 1; }

}  // namespace prt
