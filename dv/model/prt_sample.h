// =============================================================================
// prt_sample.h : sample path model, gate to AGC output
// =============================================================================

#pragma once

#include <complex>
#include <cstdint>
#include <map>
#include <vector>

#include "prt_model.h"

namespace prt {

// One released pulse as the sample path sees it
struct PulsePlay {
  uint32_t pulse = 0;
  uint32_t cpi = 0;
  bool cpi_first = false;
  bool scene_first = false;
  // Input clock of the first gated group, and gate length in clocks (zero
  // for an empty tag, which is released at gate_start + coarse)
  int64_t gate_start = 0;
  int gate_width = 0;
  int coarse = 0;
  CoefSet set;
  std::vector<Contribution> contributions;
  // Gain taken at this pulse's marker when it is CPI-first
  Gain gain;
};

struct SamplePathConfig {
  Build build = Build::W;
  Mode mode = Mode::BitTrue;
  Gain initial_gain;
  // A partly valid W group is zeroed whole and counts four gaps
  bool zero_partial_group = true;
};

struct PulseCounts {
  int overrange = 0;
  int gaps = 0;
  int lane_mismatch = 0;
};

struct SamplePathResult {
  // Indexed by output clock, the same count as input clock plus Lambda
  std::vector<DacGroup> out;
  std::vector<std::array<std::complex<double>, kLanes>> out_double;
  std::map<uint32_t, PulseCounts> pulse_counts;
  std::map<uint32_t, int64_t> cpi_out_saturations;
  int64_t saturated_clocks = 0;
  std::vector<int64_t> marker_clocks;
};

SamplePathResult run_sample_path(const std::vector<AdcGroup>& input, const std::vector<PulsePlay>& pulses,
                                 const SamplePathConfig& config);

// AGC output rounding and saturation of one real component
int16_t agc_output(int64_t tree, const Gain& gain, bool* saturated);

// Tap tree value of one sample: the sum over the set's valid slots
std::complex<int64_t> tap_tree(const CoefSet& set, int channel, const std::vector<std::complex<int64_t>>& coarse,
                               int64_t sample);

}  // namespace prt
