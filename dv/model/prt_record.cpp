// =============================================================================
// prt_record.cpp : status record fields and drain clocks
// =============================================================================

#include "prt_record.h"

#include <algorithm>
#include <cstddef>

#include "prt_model.h"

namespace prt {

namespace {

// Field positions of status_rec_t from bit 0
struct Field {
  int lsb;
  int width;
};

constexpr Field kSetFaults       = {0, 8};
constexpr Field kTriggerFaults   = {8, 8};
constexpr Field kGaps            = {16, 16};
constexpr Field kOverrange       = {32, 16};
constexpr Field kOutSaturations  = {48, 32};
constexpr Field kCoefSaturations = {80, 16};
constexpr Field kDroppedPower    = {96, 32};
constexpr Field kDropped         = {128, 16};
constexpr Field kGainFine        = {144, 16};
constexpr Field kGainShift       = {160, 6};
constexpr Field kBroken          = {166, 1};
constexpr Field kPulses          = {167, 11};
constexpr Field kSceneId         = {178, 32};
constexpr Field kCpi             = {210, 16};

void put(std::array<uint32_t, 8>& words, Field f, uint64_t value) {
  for (int i = 0; i < f.width; ++i) {
    const int bit = f.lsb + i;
    if ((value >> i) & 1u) words[std::size_t(bit / 32)] |= 1u << (bit % 32);
  }
}

uint32_t get(const std::array<uint32_t, 8>& words, Field f) {
  uint64_t value = 0;
  for (int i = 0; i < f.width; ++i) {
    const int bit = f.lsb + i;
    if ((words[std::size_t(bit / 32)] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return uint32_t(value);
}

}  // namespace

std::array<uint32_t, 8> StatusRecord::pack_words() const {
  std::array<uint32_t, 8> words{};
  put(words, kSetFaults, set_faults);
  put(words, kTriggerFaults, trigger_faults);
  put(words, kGaps, gaps);
  put(words, kOverrange, overrange);
  put(words, kOutSaturations, out_saturations);
  put(words, kCoefSaturations, coef_saturations);
  put(words, kDroppedPower, dropped_power);
  put(words, kDropped, dropped);
  put(words, kGainFine, gain_fine);
  put(words, kGainShift, gain_shift);
  put(words, kBroken, broken ? 1 : 0);
  put(words, kPulses, pulses);
  put(words, kSceneId, scene_id);
  put(words, kCpi, cpi);
  return words;
}

StatusRecord unpack_record(const std::array<uint32_t, 8>& words) {
  StatusRecord r;
  r.set_faults = get(words, kSetFaults);
  r.trigger_faults = get(words, kTriggerFaults);
  r.gaps = get(words, kGaps);
  r.overrange = get(words, kOverrange);
  r.out_saturations = get(words, kOutSaturations);
  r.coef_saturations = get(words, kCoefSaturations);
  r.dropped_power = get(words, kDroppedPower);
  r.dropped = get(words, kDropped);
  r.gain_fine = get(words, kGainFine);
  r.gain_shift = get(words, kGainShift);
  r.broken = get(words, kBroken) != 0;
  r.pulses = get(words, kPulses);
  r.scene_id = get(words, kSceneId);
  r.cpi = get(words, kCpi);
  return r;
}

int64_t window_last_group(int64_t end, Build build) {
  return end + tap_delay_max(build) / samples_per_clock(build);
}

// Pulsed n_idle = max(m + w + 2,050, n_d + 6), and CW n_idle = c + D + 2,122
int64_t pulsed_drain_end(int64_t marker, int gate_width, int64_t n_d) {
  return std::max(marker + std::max(gate_width, 1) + kDrainEndClocks, n_d + 6);
}

int64_t cw_drain_end(int64_t close, int coarse) { return close + coarse + kLatencyClocks + kDrainEndClocks; }

}  // namespace prt
