// =============================================================================
// prt_cw_scenes.h : full-range continuous-wave scene draw and measures
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <random>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"
#include "prt_scene_bt.h"
#include "prt_scene_double.h"

namespace prt {

// =============================================================================
// Scene draw
// =============================================================================

// Updates per scene. Update 0 ends at the switch to update 1, which plays a
// whole PRI up to the gate close of the drain.
constexpr int kCwSceneUpdates = 2;

struct CwDraw {
  Scene scene;
  double carrier = 0.0;
  // Offset of each trigger from the one before plus pri, and whether it is
  // left out so that the flywheel issues the update
  std::array<int, kCwSceneUpdates> offset{};
  std::array<bool, kCwSceneUpdates> missing{};
  bool valid = false;
};

// One CW scene of the full-range lines: carrier and velocities from the
// reference ranges, or over their whole fields with format, placed in the
// window with the amplitude scale widened by the largest extrapolation of
// an update. The draw takes its values from rng in a fixed order, so a seed
// gives the same scenes in every bench.
CwDraw draw_cw_scene(std::mt19937_64& rng, Build build, uint32_t id, bool full, bool internal, bool format);

// The scenes of one full-range CW line of the given seed, in order. Every
// sixth scene from the second has 2,048 contributions, and odd scenes take
// the internal update source.
constexpr int kCwScenesPerLine = 25;

// Converter input of the lines, white over +-24,000 on I and Q, and the
// clocks from the enable to the first trigger beyond the update budget
constexpr int kCwInputAmplitude = 24000;
constexpr int kCwArmMargin = 1200;
std::vector<CwDraw> draw_cw_line(Build build, uint32_t seed, bool format);

// =============================================================================
// Phase within an update
// =============================================================================

double turns_between(double a, double b);

struct PhaseSum {
  int64_t count = 0;
  double square = 0.0;
  double worst = 0.0;
  void add(double degrees);
  void add(const PhaseSum& other);
  double value() const;
};

// A kept contribution with its bit-true word, its double value and path,
// the slot of its key and its fraction against that slot's delay
struct CwMember {
  const BtContribution* word = nullptr;
  const Contribution* value = nullptr;
  const DoublePath* path = nullptr;
  int slot = -1;
  double fraction = 0.0;
};

// Members of a set at rate bin shift 0. orphans counts the kept
// contributions that find no slot of their key.
std::vector<CwMember> cw_members(Build build, const BtSet& set, const std::vector<Contribution>& values,
                                 const std::vector<DoublePath>& paths, int coarse, int* orphans);

// Carrier phase that the tap applies to each member at every output sample
// of the update, from its switch up to the next one (length clocks), against
// the double phase at the transmit instant that reaches that sample. The
// tap holds the segment before a straddled switch, as the bit-true model
// gives it. With the update's step timing (cw_step_timing) the phase
// follows the taps' delay steps, and a turned-off tap counts no sample.
void cw_update_phase(Build build, const BtSet& set, const std::vector<CwMember>& members, int offset,
                     int64_t length, int64_t next_switch, PhaseSum* sum, const StepTiming* timing = nullptr);

}  // namespace prt
