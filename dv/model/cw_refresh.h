// =============================================================================
// cw_refresh.h : full-range CW scenes with the set refreshed
// =============================================================================

#pragma once

#include <cstdint>

#include "prt_model.h"

namespace prt {

// Plays the scenes of the eight full-range CW lines from first_seed on
// through the bit-true model without the refresh and with parts of at most
// 9,600, 8,192, 5,488 and 4,096 clocks, against the double-precision model,
// and prints the figures per scene and in total. A variant with the refresh
// misses when a scene exceeds a target against the contributions that its
// parts kept. Returns 1 on such a miss or when a check cannot run.
int cw_refresh_study(Build build, uint32_t first_seed);

}  // namespace prt
