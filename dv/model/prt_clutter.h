// =============================================================================
// prt_clutter.h : Gaussian sources, clutter and receiver noise
// =============================================================================

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"

namespace prt {

// =============================================================================
// Gaussian source
// =============================================================================

enum GaussSeedRow : int {
  GAUSS_NOISE_0 = 0,
  GAUSS_NOISE_1 = 1,
  GAUSS_NOISE_2 = 2,
  GAUSS_NOISE_3 = 3,
  GAUSS_CLUTTER_COMMON = 4,
  GAUSS_CLUTTER_LOW = 5,
  GAUSS_CLUTTER_HIGH = 6
};

// 64-bit LFSR and Box-Muller draw of the Noise unit specification, section 3
class GaussSource {
 public:
  void load(uint32_t seed, int row);
  // Next draw: G_re and G_im, 16-bit signed in 2^-12
  std::complex<int32_t> draw();

 private:
  uint64_t state_ = 1;
};

const std::array<uint16_t, 544>& gauss_radius_table();
const std::array<uint16_t, 256>& gauss_cos_table();

// =============================================================================
// Clutter and noise at the AGC sum
// =============================================================================

// Clutter factors of one bank in build M (Clutter unit specification,
// section 6.1)
struct ClutterFactors {
  std::array<int32_t, kMaxChannels> cos_k{};
  std::array<int32_t, kMaxChannels> sin_k{};
  int64_t alpha = 0;
  int64_t beta = 0;
  int64_t drive_indep = 0;
};

ClutterFactors clutter_factors(const Scene& scene);

class ClutterNoise {
 public:
  ClutterNoise(Build build, bool clutter_enable, bool noise_enable);

  // A marker on the AGC input in the current clock, before value()
  void marker(const Scene& scene, bool cpi_first, bool scene_first);

  // Clutter plus noise of every lane for the group of the current clock,
  // in tree LSB; then the next clock
  std::array<std::complex<int64_t>, kLanes> value();

  // Clutter alone of the last value() call, for statistics
  const std::array<std::complex<int64_t>, kLanes>& last_clutter() const { return clutter_; }

 private:
  void start_window(const Scene& scene, bool scene_first);

  Build build_;
  bool clutter_request_ = false;
  bool noise_request_ = false;
  bool clutter_on_ = false;
  bool noise_on_ = false;
  bool seeded_ = false;
  uint32_t noise_power_ = 0;

  std::array<GaussSource, kLanes> noise_source_{};
  GaussSource common_;
  GaussSource indep_low_;
  GaussSource indep_high_;

  // Cell state (C1, C2) and the scaled cell values of the running window,
  // per channel, with S[1024] = S[1023]
  std::vector<std::complex<int64_t>> c1_;
  std::vector<std::complex<int64_t>> c2_;
  bool state_valid_ = false;
  std::array<std::vector<std::complex<int64_t>>, kMaxChannels> scaled_;
  int64_t window_clock_ = -1;
  std::array<std::complex<int64_t>, kLanes> clutter_{};
};

}  // namespace prt
