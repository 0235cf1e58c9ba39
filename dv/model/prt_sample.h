// =============================================================================
// prt_sample.h : sample path model, gate to AGC output
// =============================================================================

#pragma once

#include <complex>
#include <cstdint>
#include <limits>
#include <map>
#include <vector>

#include "prt_desc.h"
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
  // Initial gain of the pulse's scene, for the automatic AGC
  Gain scene_gain;
  // Scene of the pulse's bank, for clutter and noise
  const Scene* scene = nullptr;
  // Gain taken at this pulse's marker when it is CPI-first
  Gain gain;
  // Continuous-wave update: accepted trigger less its predicted clock, and
  // the input sample at which local time 0 of the double-precision
  // contributions falls (NaN takes the first gated sample)
  int offset = 0;
  double origin = std::numeric_limits<double>::quiet_NaN();
};

// DC tracker setting from input group from on: the values of CTRL.DC_ENABLE
// and DC_CFG in clock from + 28, in which that group updates the estimate
struct DcSetting {
  int64_t from = 0;
  bool enable = false;
  int shift = 0;
};

// Input groups [start, end) inside a gate. The gates of a CW run join into
// one span, over which the tracker holds its estimate and setting.
struct DcGate {
  int64_t start = 0;
  int64_t end = 0;
  bool cw = false;
};

struct SamplePathConfig {
  Build build = Build::W;
  Mode mode = Mode::BitTrue;
  Gain initial_gain;
  // A partly valid W group is zeroed whole and counts four gaps
  bool zero_partial_group = true;
  // Automatic AGC (bit-true mode only): each CPI-first pulse takes its
  // scene's initial gain when scene_first, and otherwise the update from the
  // peak of the CPI before, towards agc_target
  bool agc_automatic = false;
  uint32_t agc_target = 0x4000;
  // DC tracker with its shift, updated by groups from dc_from on, or with
  // the settings of dc_settings when that is not empty
  bool dc_enable = false;
  int dc_shift = 0;
  int64_t dc_from = 0;
  std::vector<DcSetting> dc_settings;
  // Clutter and noise enables, taken at every CPI-first marker
  bool clutter_enable = false;
  bool noise_enable = false;
  // Continuous-wave run: the gates of the plays join up (cw_link_gates), the
  // taps read across every switch, and the rotator holds and switches as the
  // Tap Bank specification gives for CW. A play whose scene has cw_mode is
  // also played so, and cw_mode masks clutter for the whole run.
  bool cw_mode = false;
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
  // Output clock of each play's switch, which carries its markers
  std::vector<int64_t> marker_clocks;
  // Gain applied at each pulse's marker, and the peak |s| of each CPI that
  // ended at a CPI-first marker, in pulse order
  std::vector<Gain> pulse_gains;
  std::vector<uint64_t> cpi_peaks;
  // Clutter of every output clock and lane, when clutter or noise is on
  std::vector<std::array<std::complex<int64_t>, kLanes>> clutter;
  // Rotated coefficient saturations of each pulse with a set, by pulse
  // number, counted up to the load of the next marker of the plan
  std::map<uint32_t, int> rotator_saturations;
  // Members of the slots turned off at the window edge in each pulse with a
  // set, by pulse number, saturating at 4,095 (bit-true mode)
  std::map<uint32_t, int> turned_off;
};

// Gated spans of a list of plays, with the gates of CW plays that follow on
// from each other joined into one span per run
std::vector<DcGate> dc_gates(const std::vector<PulsePlay>& plays, bool cw_mode);

// Converter input after the DC tracker of the Ingress unit specification,
// section 5: updated outside the gates by good samples, each group less the
// estimate after the update by the group three before it, with the setting
// of the group two before it. Over a CW run from g0 to c - 1 the estimate
// after group g0 - 1 with the setting of group g0 is subtracted from groups
// g0 + 2 to c + 2, and the accumulator is neither updated nor cleared up to
// group c, which takes the setting of its own clock. The settings are sorted
// by group, and before the first one the tracker is off.
std::vector<AdcGroup> dc_track(const std::vector<AdcGroup>& input, const std::vector<DcGate>& gates,
                               const std::vector<DcSetting>& settings, Build build);

SamplePathResult run_sample_path(const std::vector<AdcGroup>& input, const std::vector<PulsePlay>& pulses,
                                 const SamplePathConfig& config);

// Automatic gain update from the peak P of a CPI and the target T, as the
// AGC and Status specification gives it with a table reciprocal and one
// Newton step
Gain agc_update(uint64_t peak, uint32_t target, const Gain& current);

// AGC output rounding and saturation of one real component
int16_t agc_output(int64_t tree, const Gain& gain, bool* saturated);

// Tap tree value of one sample: the sum over the set's valid slots, with the
// coefficients held still as in release 1.0
std::complex<int64_t> tap_tree(const CoefSet& set, int channel, const std::vector<std::complex<int64_t>>& coarse,
                               int64_t sample);

}  // namespace prt
