// =============================================================================
// prt_scene_bt.h : bit-true scene path, geometry to coefficient set
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <limits>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"
#include "prt_scene.h"

namespace prt {

// =============================================================================
// Records between the stages
// =============================================================================

struct PulseCommand {
  uint32_t pulse = 0;
  bool cpi_first = false;
  bool scene_first = false;
  // Trigger offset of the CW pulse whose strobe requested the set: the step
  // is PRI + offset clocks of motion
  int offset = 0;
};

// Scatterer record as the geometry unit sends it (scat_rec_t)
struct ScatRecord {
  int target = 0;
  int scatterer = 0;
  int paths = 0;
  bool out_of_range = false;
  uint64_t range = 0;       // 2^-20 m
  uint32_t look_angle = 0;  // 2^-16 turn
  int32_t sin_look = 0;     // 2^-17
  uint32_t rcs_amp = 0;     // 2^-16
  bool swerling = false;
  int32_t cos_look = 0;     // 2^-17, from the same CORDIC, not in the record
  int64_t range_rate = 0;   // 2^-46 m per clock, zero when out of range
};

// One contribution with the intermediate values that the double model checks
struct BtContribution {
  ContribWord word;
  int target = 0;
  int scatterer = 0;
  int path = 0;
  uint64_t path_range = 0;  // Rp, 2^-20 m
  uint32_t phase = 0;       // channel 0 carrier phase, 2^-24 turn
  uint32_t amplitude = 0;   // rotation input a, before the CORDIC gain
};

struct BtSet {
  std::vector<ScatRecord> records;
  std::vector<BtContribution> contributions;
  CoefSet set;
  SetHeaderCounts counts;
  // One flag per contribution that found a slot
  std::vector<uint8_t> kept;
  // Rotated coefficient saturations of the pulse that plays this set, and
  // the members of its slots turned off at the window edge, both for a
  // pulsed set (a CW update's come from its play, which has the offset)
  int rotator_saturations = 0;
  int turned_off = 0;
};

// =============================================================================
// Scene path state across pulses
// =============================================================================

// Played length N in clocks, over which a moving contribution's first
// crossing is looked for
inline uint32_t played_length(const Scene& scene) { return scene.cw_mode ? scene.pri : scene.gate_width; }


class SceneBitTrue {
 public:
  explicit SceneBitTrue(Build build);

  // Whole set of one compute command: geometry, amplitude and grouping
  BtSet compute(const Scene& scene, const PulseCommand& command);

  // Stages alone, in the order compute() runs them
  std::vector<ScatRecord> geometry(const Scene& scene, const PulseCommand& command);
  std::vector<BtContribution> amplitude(const Scene& scene, const PulseCommand& command,
                                        const std::vector<ScatRecord>& records);

  // Swerling draw of a target in the current CPI: the 16-bit uniform U and
  // the factor W (2^-14)
  uint32_t swerling_uniform(int target) const { return uniform_[size_t(target)]; }
  uint32_t swerling_factor(int target) const { return factor_[size_t(target)]; }

  // Motion accumulators of the last compute, 2^-40 m modulo 2^60
  uint64_t target_x(int target) const { return target_state_[size_t(target)].x; }
  uint64_t target_y(int target) const { return target_state_[size_t(target)].y; }
  uint64_t platform_x() const { return platform_.x; }
  uint64_t platform_y() const { return platform_.y; }

 private:
  struct Motion {
    uint64_t x = 0;
    uint64_t y = 0;
    uint32_t pulse = 0;
  };

  void advance(Motion& body, int64_t x0, int64_t y0, int32_t vx, int32_t vy, const Scene& scene,
               const PulseCommand& command) const;

  Build build_;
  Motion platform_;
  std::array<Motion, kMaxTargets> target_state_{};
  uint32_t lfsr_ = 1;
  std::array<uint32_t, kMaxTargets> uniform_{};
  std::array<uint32_t, kMaxTargets> factor_{};
};

// =============================================================================
// Arithmetic steps, for unit checks
// =============================================================================

// Floor square root of a radicand below 2^70
uint64_t sqrt_floor(unsigned __int128 radicand);

// Vectoring CORDIC of the geometry unit: look angle (2^-16 turn), sin and
// cos (2^-17) of atan2(dx, dy)
void look_angle(int64_t dx, int64_t dy, uint32_t* angle, int32_t* sin_look, int32_t* cos_look = nullptr);

// Range rate (2^-46 m per clock) of target and platform velocities (2^-40 m
// per clock) on the look direction
int64_t range_rate(int32_t target_vx, int32_t target_vy, int32_t platform_vx, int32_t platform_vy,
                   int32_t sin_look, int32_t cos_look);

// Delay rate alpha (2^-40 sample per sample) and phase rate beta (2^-34 turn
// per sample) of a range rate with the scene constants
int32_t delay_rate(uint64_t k_delay, int64_t range_rate, Build build);
int32_t phase_rate(uint64_t k_phase, int64_t range_rate, Build build);

// Rotation CORDIC of the amplitude unit: (a, 0) turned by psi (2^-24 turn)
void rotate(uint32_t a, uint32_t psi, int32_t* re, int32_t* im);

// Swerling factor W (2^-14) of a 16-bit uniform U
uint32_t swerling_map(uint32_t uniform);

// Reciprocal of Rp: y (2^16 to 2^17) and the leading-one position L
void range_reciprocal(uint64_t path_range, uint32_t* y, int* lead);

// Crossing index and key of a contribution whose delay at local time 0 is
// whole + fraction/2^16, with delay rate alpha and the reciprocal y, L of
// |alpha| (range_reciprocal), over played = S*N samples. first_crossing is
// the saturated local time m_c of the first crossing of 0 or 1, and the
// index is limited to 14.
constexpr int64_t kCrossingTimeMax = (int64_t(1) << 20) - 1;
constexpr int kCrossingMax = 14;
struct KeyedDelay {
  int64_t delay = 0;
  int32_t fraction = 0;
  int crossing = kCrossNone;
  int64_t first_crossing = 0;
};
KeyedDelay keyed_delay(int64_t whole, int32_t fraction, int32_t alpha, uint32_t reciprocal, int lead,
                       int64_t played);

// Interpolation sums at look angle theta before their rounding: antenna G24
// and aspect C22
uint32_t antenna_sum(const Scene& scene, uint32_t theta);
uint32_t aspect_sum(uint32_t theta);

// Amplitude pair m·2^e with a 24-bit mantissa, bit 23 set, or zero when the
// mantissa is 0
struct AmpPair {
  uint32_t mantissa = 0;
  int exponent = 0;
};

// Pair of an integer in units of 2^-fraction_bits, truncated to 24 bits
AmpPair amp_pair(unsigned __int128 value, int fraction_bits);

// Product of two pairs, truncated to 24 bits
AmpPair amp_product(const AmpPair& a, const AmpPair& b);

// Rotation input a of pair z scaled by 2^scale, rounded and limited
uint32_t amp_round(const AmpPair& z, int scale);

// Gain of the 16-iteration rotation CORDIC
constexpr double kRotationGain = 1.6467602578654548;

}  // namespace prt
