// =============================================================================
// prt_scene.cpp : scene path model, geometry to coefficient set
// =============================================================================

#include "prt_scene.h"

#include <algorithm>
#include <cmath>

namespace prt {

std::vector<int> priority_order(const Scene& scene) {
  std::vector<int> order;
  for (uint32_t t = 0; t < scene.targets && t < kMaxTargets; ++t) order.push_back(int(t));
  std::stable_sort(order.begin(), order.end(),
                   [&](int a, int b) { return scene.target[a].priority > scene.target[b].priority; });
  return order;
}

// =============================================================================
// Geometry
// =============================================================================

std::vector<ScatterGeometry> scene_geometry(const Scene& scene, int64_t pulse_index) {
  const double lsb = std::ldexp(1.0, -20);
  const double motion_lsb = std::ldexp(1.0, -40);
  std::vector<ScatterGeometry> out;

  // Exact integer advance in 2^-40 m
  auto advance = [&](int64_t position, int32_t velocity) {
    __int128 acc = (__int128(position) << 20) + __int128(velocity) * scene.pri * pulse_index;
    return double(acc) * motion_lsb;
  };
  double px = advance(scene.platform_x, scene.platform_vx);
  double py = advance(scene.platform_y, scene.platform_vy);

  for (int t : priority_order(scene)) {
    const TargetRec& target = scene.target[t];
    double tx = advance(target.x, target.vx);
    double ty = advance(target.y, target.vy);
    uint32_t scatterers = std::min<uint32_t>(target.scatterers, kMaxScatterers);
    for (uint32_t s = 0; s < scatterers; ++s) {
      const ScatRec& scat = scene.scat[t * kMaxScatterers + s];
      ScatterGeometry g;
      g.target = t;
      g.scatterer = int(s);
      double dx = tx + scat.offset_x * lsb - px;
      double dy = ty + scat.offset_y * lsb - py;
      g.out_of_range = std::fabs(dx) >= 8192.0 || std::fabs(dy) >= 8192.0;
      g.range = std::hypot(dx, dy);
      g.look_angle = std::atan2(dx, dy) / (2.0 * M_PI);
      out.push_back(g);
    }
  }
  return out;
}

// =============================================================================
// Paths
// =============================================================================

std::vector<PathContribution> scene_paths(const Scene& scene, Build build,
                                          const std::vector<ScatterGeometry>& geometry,
                                          const AmplitudeStage& amplitude) {
  const double lsb = std::ldexp(1.0, -20);
  const double k_delay = std::ldexp(double(scene.k_delay), -56);
  const double k_phase = std::ldexp(double(scene.k_phase), -52);
  const int spc = samples_per_clock(build);
  std::vector<PathContribution> out;
  for (const ScatterGeometry& g : geometry) {
    const ScatRec& scat = scene.scat[g.target * kMaxScatterers + g.scatterer];
    uint32_t paths = std::min<uint32_t>(scat.paths, kMaxPaths);
    for (uint32_t p = 0; p < paths; ++p) {
      PathContribution c;
      c.target = g.target;
      c.scatterer = g.scatterer;
      c.path = int(p);
      uint32_t extra = scene.path_extra[(g.target * kMaxScatterers + g.scatterer) * kMaxPaths + p];
      c.range = g.range + extra * lsb;
      double range_lsb = c.range / lsb;
      c.delay = range_lsb * k_delay - double(spc) * kLatencyClocks;
      c.phase = range_lsb * k_phase - std::floor(range_lsb * k_phase);
      if (g.out_of_range) c.delay = 1e12;
      if (amplitude) amplitude(scene, g, c);
      out.push_back(c);
    }
  }
  return out;
}

// =============================================================================
// Grouping
// =============================================================================

GroupResult group_contributions(const std::vector<PathContribution>& paths, Build build, int coarse_delay) {
  const int spc = samples_per_clock(build);
  const int chans = channels(build);
  GroupResult result;
  std::array<std::array<std::complex<double>, kMaxChannels>, kTaps> w0{};
  std::array<std::array<std::complex<double>, kMaxChannels>, kTaps> w1{};
  std::array<int, kTaps> tag{};
  int used = 0;

  for (const PathContribution& c : paths) {
    double programmed = c.delay - double(spc) * coarse_delay;
    double whole = std::floor(programmed);
    double fraction = programmed - whole;
    double power = 0.0;
    for (int ch = 0; ch < chans; ++ch) power += std::norm(c.amp[ch]);
    bool in_window = whole >= 0 && whole <= tap_delay_max(build);
    int slot = -1;
    if (in_window) {
      for (int i = 0; i < used; ++i) {
        if (tag[i] == int(whole)) slot = i;
      }
      if (slot < 0 && used < kTaps) {
        slot = used++;
        tag[slot] = int(whole);
      }
    }
    if (slot < 0) {
      ++result.dropped;
      result.dropped_power += power;
      continue;
    }
    for (int ch = 0; ch < chans; ++ch) {
      w0[slot][ch] += (1.0 - fraction) * c.amp[ch];
      w1[slot][ch] += fraction * c.amp[ch];
    }
    Contribution accepted;
    accepted.delay = c.delay;
    accepted.amp = c.amp;
    result.accepted.push_back(accepted);
  }

  // Round to 2^-17 and saturate to 18 bits
  auto quantize = [](double value) {
    return int32_t(sat_signed(int64_t(std::floor(std::ldexp(value, 17) + 0.5)), kCoefW));
  };
  result.set.present = true;
  for (int i = 0; i < used; ++i) {
    Slot& s = result.set.slot[i];
    s.valid = true;
    s.delay = tag[i];
    for (int ch = 0; ch < chans; ++ch) {
      s.w0[ch] = {quantize(w0[i][ch].real()), quantize(w0[i][ch].imag())};
      s.w1[ch] = {quantize(w1[i][ch].real()), quantize(w1[i][ch].imag())};
    }
  }
  return result;
}

}  // namespace prt
