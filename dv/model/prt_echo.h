// =============================================================================
// prt_echo.h : double-precision echo of one contribution
// =============================================================================

#pragma once

#include <cmath>
#include <complex>
#include <cstdint>

#include "prt_model.h"

namespace prt {

// Samples that a moving delay may drift past the largest tap delay, for a
// reader that skips windows of zeros
constexpr int kDriftMargin = 16;

// Value of contribution c on one channel at window sample q, where window
// sample q holds the input sample q - shift and the pulse's first gated
// sample sits at window sample start. at(i) reads window sample i.
//
// A still contribution plays its delay P - shift. A moving one follows the
// echo model at the transmit instant t that reaches sample q, which solves
// q - start = t + P(t) - shift with P(t) = P + alpha*t. The integer delay is
// the floor of P(t) - shift, so it steps wherever the fraction crosses 0 or
// 1, the two samples around the delay are interpolated linearly, and the
// phase is turned by beta*t.
template <typename Read>
std::complex<double> contribution_echo(const Contribution& c, int channel, double shift, double start, int64_t q,
                                       Read at) {
  const std::complex<double> a = c.amp[size_t(channel)];
  double delay = c.delay - shift;
  std::complex<double> turn = 1.0;
  if (c.alpha != 0.0 || c.beta != 0.0) {
    const double t = (double(q) - start - delay) / (1.0 + c.alpha);
    delay += c.alpha * t;
    const double turns = c.beta * t;
    turn = std::polar(1.0, -2.0 * M_PI * (turns - std::floor(turns)));
  }
  const double whole = std::floor(delay);
  const double fraction = delay - whole;
  const int64_t d = int64_t(whole);
  return a * turn * ((1.0 - fraction) * at(q - d) + fraction * at(q - d - 1));
}

}  // namespace prt
