// =============================================================================
// prt_scene.h : scene path model, geometry to coefficient set
// =============================================================================

#pragma once

#include <complex>
#include <cstdint>
#include <functional>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"

namespace prt {

// =============================================================================
// Stage records
// =============================================================================

struct ScatterGeometry {
  int target = 0;
  int scatterer = 0;
  bool out_of_range = false;
  double range = 0.0;       // metres
  double look_angle = 0.0;  // turns, atan2(dx, dy)
};

struct PathContribution {
  int target = 0;
  int scatterer = 0;
  int path = 0;
  double range = 0.0;   // metres, including the extra length
  double delay = 0.0;   // N_d - S * Lambda, samples
  double phase = 0.0;   // turns
  std::array<std::complex<double>, kMaxChannels> amp{};
  double alpha = 0.0;   // delay rate, samples per sample
  double beta = 0.0;    // phase rate, turns per sample
};

struct GroupResult {
  CoefSet set;
  std::vector<Contribution> accepted;
  int dropped = 0;
  double dropped_power = 0.0;
};

// Amplitude stage: the unit specification of the amplitude unit defines it,
// and a test supplies it until that stage is modelled
using AmplitudeStage = std::function<void(const Scene&, const ScatterGeometry&, PathContribution&)>;

// Contribution word as the amplitude unit delivers it (contrib_t)
struct ContribWord {
  bool out_of_window = false;
  uint32_t delay_int = 0;
  // Key fraction, signed: outside 0 to 65,535 for a member keyed one sample
  // on from its delay at local time 0
  int32_t delay_frac = 0;
  int crossing = kCrossNone;
  std::array<int32_t, kMaxChannels> re{};
  std::array<int32_t, kMaxChannels> im{};
  int32_t alpha = 0;  // 2^-40 sample per sample
  int32_t beta = 0;   // 2^-34 turn per sample
};

struct SetHeaderCounts {
  int contributions = 0;
  int dropped = 0;
  uint64_t dropped_power = 0;
  // Clamped coefficient and moment components of the set
  int coef_saturations = 0;
};

// =============================================================================
// Stages
// =============================================================================

// Target processing order: larger priority first, ties in index order
std::vector<int> priority_order(const Scene& scene);

// Geometry of every scatterer at pulse index k of the scene, in double
// precision from the exact integer positions
std::vector<ScatterGeometry> scene_geometry(const Scene& scene, int64_t pulse_index);

// Path expansion with delay and carrier phase from K_delay and K_phase
std::vector<PathContribution> scene_paths(const Scene& scene, Build build,
                                          const std::vector<ScatterGeometry>& geometry,
                                          const AmplitudeStage& amplitude);

// Grouping onto 32 slots in arrival order, with drops on overflow and out of
// window, and the set rounded to 18-bit coefficients
GroupResult group_contributions(const std::vector<PathContribution>& paths, Build build, int coarse_delay);

// Bit-true grouping of contribution words in arrival order, with the header
// counts of the set and, when kept is given, a flag per word that found a slot.
// Slots are keyed on the integer delay, the reference rate of the given rate
// bin shift, the crossing index and the step direction, and accumulate the
// delay and phase moments.
CoefSet group_words(const std::vector<ContribWord>& words, Build build, SetHeaderCounts* counts,
                    std::vector<uint8_t>* kept = nullptr, int rate_bin_shift = 0);

// Slot of a set whose key (delay, reference rate at the shift, crossing and
// direction) is that of a contribution word, or -1
int slot_of_word(const CoefSet& set, const ContribWord& word, int rate_bin_shift);

// Rate bin of a phase rate: the bin's lower edge and the offset from it
void rate_bin(int32_t beta, int shift, int32_t* beta_ref, uint32_t* offset);

// Moment terms of one component a (2^-17) with its rounded weight products
// r0 and r1 (2^-21): rC = (alpha*a + 2^16) >>> 17, rB = (offset*r + 2^6) >>> 7
int64_t delay_moment_term(int32_t alpha, int64_t component);
int64_t phase_moment_term(uint32_t offset, int64_t weighted);

}  // namespace prt
