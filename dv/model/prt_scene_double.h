// =============================================================================
// prt_scene_double.h : double-precision echo model and accuracy measures
// =============================================================================

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"
#include "prt_rotator.h"
#include "prt_scene.h"
#include "prt_scene_bt.h"

namespace prt {

// =============================================================================
// Contributions in double precision
// =============================================================================

// Square root of the Swerling-I variate per target, 1.0 where the target has
// no fluctuation
using SwerlingRoots = std::array<double, kMaxTargets>;

// The roots of the bit-true draws of the current CPI, sqrt(-ln u) with
// u = (U + 0.5) / 2^16
SwerlingRoots swerling_roots(const Scene& scene, const SceneBitTrue& model);

struct DoublePath {
  PathContribution path;        // range in m, delay P = N_d - S*Lambda, phase in turns, amp per channel
  bool out_of_window = false;   // the programmed delay less S*D falls outside the taps
  double magnitude = 0.0;       // |a| in coefficient LSB (2^-17 of full scale)
  double look_angle = 0.0;      // turns, atan2(dx, dy)
  double range_rate = 0.0;      // m/s, exact, positive receding
};

// Every path of the scene at pulse_index pulses after its first pulse, in
// the order in which the scene path delivers them, from the exact positions.
// With the scene's doppler_enable each path carries alpha and beta in double
// from its exact range rate.
std::vector<DoublePath> scene_paths_double(const Scene& scene, Build build, int64_t pulse_index,
                                           const SwerlingRoots& roots);

// The same after motion_clocks clocks of motion from the scene's first
// pulse, for a CW run whose steps are PRI + e
std::vector<DoublePath> scene_paths_double_at(const Scene& scene, Build build, int64_t motion_clocks,
                                              const SwerlingRoots& roots);

// The paths that reach the taps, as the sample path model takes them
std::vector<Contribution> to_contributions(const std::vector<DoublePath>& paths);

// The contributions that the bit-true set of the same pulse kept, with their
// values and delays in double precision. Returns the number of contributions
// whose target, scatterer and path do not line up with the bit-true set,
// which is zero unless the two orders disagree.
int kept_contributions(const Scene& scene, Build build, int64_t pulse_index, const BtSet& set,
                       const SwerlingRoots& roots, std::vector<Contribution>* contributions,
                       std::vector<DoublePath>* paths = nullptr);

// The same from the paths after motion_clocks clocks of motion (CW)
int kept_contributions_at(const Scene& scene, Build build, int64_t motion_clocks, const BtSet& set,
                          const SwerlingRoots& roots, std::vector<Contribution>* contributions,
                          std::vector<DoublePath>* paths = nullptr);

// Echo of one channel: y[m] = sum of a * x(m - (P - S*D)) with linear
// interpolation, where m counts samples after the fixed latency S*Lambda and
// the pulse's first transmit sample is input sample 0. A moving contribution
// follows its own delay and phase per sample (contribution_echo).
std::vector<std::complex<double>> echo_double(const std::vector<Contribution>& contributions, Build build,
                                              int coarse_delay, int channel,
                                              const std::vector<std::complex<double>>& input, size_t length);

// =============================================================================
// Accuracy measures
// =============================================================================

// RMS error over the range of the reference magnitude, max|x| - min|x|, as
// "A Resource-Efficient Streaming FPGA Radar Channel Emulator for Real-Time
// HIL Testing of SAR/GMTI Systems" defines it in section 5.4 (equation 33)
double nrmse(const std::vector<std::complex<double>>& reference, const std::vector<std::complex<double>>& test);

struct PhaseError {
  int count = 0;
  double rms_degrees = 0.0;
  double max_degrees = 0.0;
};

// Carrier phase of every bit-true contribution against the double path of
// the same index, over contributions of at least min_magnitude LSB
PhaseError phase_error(const std::vector<BtContribution>& bit_true, const std::vector<DoublePath>& reference,
                       Build build, double min_magnitude = 1024.0);

// Carrier phase within the pulse: for every kept bit-true contribution of at
// least min_magnitude LSB, the phase that its tap applies at each transmit
// sample m of the window (its word, the rotator's theta at the segment middle
// and the first-order rate offset term) against the double path of the same
// index, exp(-j*2*pi*(phase + beta*m)). reference is every path of the pulse
// in delivery order (scene_paths_double) and window_groups the groups played.
// With the set's step timing the phase follows the tap's delay steps, and a
// turned-off tap counts no sample.
PhaseError doppler_phase_error(const BtSet& set, const std::vector<DoublePath>& reference, Build build,
                               int rate_bin_shift, int window_groups = kWindowClocks,
                               double min_magnitude = 1024.0, const StepTiming* timing = nullptr);

// Number of distinct integer delays among the in-window contributions
int distinct_delays(const std::vector<BtContribution>& contributions);

// =============================================================================
// Update time
// =============================================================================

// Clocks from the pulse strobe that the scene rules allow for its set
int update_budget(const Scene& scene);

constexpr int kUpdateTargetClocks = 2600;

// Pairs pulse strobes with finished sets in order and keeps the worst delay
class UpdateTimeMeter {
 public:
  void strobe(int64_t clock) { pending_.push_back(clock); }
  void set_done(int64_t clock);
  int64_t worst() const { return worst_; }
  int sets() const { return sets_; }
  int unmatched() const { return unmatched_; }

 private:
  std::deque<int64_t> pending_;
  int64_t worst_ = 0;
  int sets_ = 0;
  int unmatched_ = 0;
};

// =============================================================================
// Random scenes
// =============================================================================

struct SceneDraw {
  double carrier_hz = 0.0;
  double sample_rate_hz = 0.0;
  double scene_half_width_m = 0.0;
};

// A scene drawn from the parameter ranges of the same paper, section 3
// (Table 2), scaled to this block. It has 1 to 8 targets of 1 or 2
// scatterers with 1 or 2 paths, so every delay finds a slot, and an amplitude
// scale that keeps the sum of all contributions below 0.9 of full scale.
// zero_velocity stops every body.
Scene random_scene(uint64_t seed, Build build, bool zero_velocity = false, SceneDraw* draw = nullptr);

}  // namespace prt
