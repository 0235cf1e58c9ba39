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

// =============================================================================
// Bit-true grouping
// =============================================================================

void rate_bin(int32_t beta, int shift, int32_t* beta_ref, uint32_t* offset) {
  int32_t edge = int32_t((int64_t(beta) >> shift) * (int64_t(1) << shift));
  *beta_ref = edge;
  *offset = uint32_t(int64_t(beta) - edge);
}

int slot_of_word(const CoefSet& set, const ContribWord& word, int rate_bin_shift) {
  int32_t beta_ref = 0;
  uint32_t offset = 0;
  rate_bin(word.beta, rate_bin_shift, &beta_ref, &offset);
  const bool down = word.crossing != kCrossNone && word.alpha < 0;
  for (int k = 0; k < kTaps; ++k) {
    const Slot& slot = set.slot[size_t(k)];
    const bool slot_down = slot.crossing != kCrossNone && slot.alpha < 0;
    if (slot.valid && uint32_t(slot.delay) == word.delay_int && slot.beta_ref == beta_ref &&
        slot.crossing == word.crossing && slot_down == down) {
      return k;
    }
  }
  return -1;
}

int64_t delay_moment_term(int32_t alpha, int64_t component) {
  return (int64_t(alpha) * component + (int64_t(1) << 16)) >> 17;
}

int64_t phase_moment_term(uint32_t offset, int64_t weighted) {
  return (int64_t(offset) * weighted + (int64_t(1) << 6)) >> 7;
}

CoefSet group_words(const std::vector<ContribWord>& words, Build build, SetHeaderCounts* counts,
                    std::vector<uint8_t>* kept, int rate_bin_shift) {
  const int chans = channels(build);
  const uint32_t dmax = uint32_t(tap_delay_max(build));
  SetHeaderCounts local;
  SetHeaderCounts& c = counts ? *counts : local;
  c = SetHeaderCounts{};

  // Accumulators per slot, weight, channel and component
  struct Acc {
    std::array<int64_t, kMaxChannels> re0{}, im0{}, re1{}, im1{};
    std::array<int64_t, kMaxChannels> c_re{}, c_im{}, b0_re{}, b0_im{}, b1_re{}, b1_im{};
  };
  std::array<Acc, kTaps> acc{};
  // Key of each slot: delay, reference rate, crossing and step direction,
  // with the slot's first member's rate and the member count
  struct Key {
    uint32_t delay = 0;
    int32_t rate = 0;
    int crossing = 0;
    bool down = false;
    bool operator==(const Key& o) const {
      return delay == o.delay && rate == o.rate && crossing == o.crossing && down == o.down;
    }
  };
  std::array<Key, kTaps> tag{};
  std::array<int32_t, kTaps> first_alpha{};
  std::array<int, kTaps> members{};
  int used = 0;
  auto round_product = [](int64_t a, int64_t w) {
    int64_t p = a * w + (int64_t(1) << 11);
    return p >> 12;
  };

  if (kept) kept->assign(words.size(), 0);
  for (size_t k = 0; k < words.size(); ++k) {
    const ContribWord& w = words[k];
    c.contributions = std::min(c.contributions + 1, 4095);
    int32_t beta_ref = 0;
    uint32_t offset = 0;
    rate_bin(w.beta, rate_bin_shift, &beta_ref, &offset);
    Key key;
    key.delay = w.delay_int;
    key.rate = beta_ref;
    key.crossing = w.crossing;
    key.down = w.crossing != kCrossNone && w.alpha < 0;
    int slot = -1;
    if (!w.out_of_window && w.delay_int <= dmax) {
      for (int i = 0; i < used; ++i) {
        if (tag[i] == key) slot = i;
      }
      if (slot < 0 && used < kTaps) {
        slot = used++;
        tag[slot] = key;
        first_alpha[slot] = w.alpha;
      }
    }
    if (slot < 0) {
      c.dropped = std::min(c.dropped + 1, 4095);
      uint64_t power = uint64_t((int64_t(w.re[0]) * w.re[0] + int64_t(w.im[0]) * w.im[0]) >> 12);
      c.dropped_power = std::min<uint64_t>(c.dropped_power + power, 0xFFFFFFFFull);
      continue;
    }
    if (kept) (*kept)[k] = 1;
    members[slot] = std::min(members[slot] + 1, kMembersMax);
    // Signed weights: a member keyed one sample on has w1 = f - 2^16 or
    // f + 2^16, so w0 and w1 lie outside 0 to 2^16
    int64_t w1 = w.delay_frac;
    int64_t w0 = 65536 - w1;
    Acc& a = acc[slot];
    for (int ch = 0; ch < chans; ++ch) {
      int64_t r0_re = round_product(w.re[ch], w0);
      int64_t r0_im = round_product(w.im[ch], w0);
      int64_t r1_re = round_product(w.re[ch], w1);
      int64_t r1_im = round_product(w.im[ch], w1);
      a.re0[ch] += r0_re;
      a.im0[ch] += r0_im;
      a.re1[ch] += r1_re;
      a.im1[ch] += r1_im;
      a.c_re[ch] += delay_moment_term(w.alpha, w.re[ch]);
      a.c_im[ch] += delay_moment_term(w.alpha, w.im[ch]);
      a.b0_re[ch] += phase_moment_term(offset, r0_re);
      a.b0_im[ch] += phase_moment_term(offset, r0_im);
      a.b1_re[ch] += phase_moment_term(offset, r1_re);
      a.b1_im[ch] += phase_moment_term(offset, r1_im);
    }
  }

  // Round half up to 2^-17 and clamp to 18 bits, and clamp the moments to
  // 32 bits without rounding
  CoefSet set;
  set.present = true;
  int saturations = 0;
  auto finish = [&](int64_t a) {
    int64_t v = (a + 8) >> 4;
    bool hit = false;
    int64_t r = sat_signed(v, kCoefW, &hit);
    if (hit) ++saturations;
    return int32_t(r);
  };
  auto moment = [&](int64_t a) {
    bool hit = false;
    int64_t r = sat_signed(a, kMomentW, &hit);
    if (hit) ++saturations;
    return r;
  };
  for (int i = 0; i < used; ++i) {
    Slot& s = set.slot[i];
    const Acc& a = acc[i];
    s.valid = true;
    s.delay = int(tag[i].delay);
    s.beta_ref = tag[i].rate;
    s.crossing = tag[i].crossing;
    s.alpha = first_alpha[i];
    s.members = members[i];
    for (int ch = 0; ch < chans; ++ch) {
      s.w0[ch] = {finish(a.re0[ch]), finish(a.im0[ch])};
      s.w1[ch] = {finish(a.re1[ch]), finish(a.im1[ch])};
      s.c[ch] = {moment(a.c_re[ch]), moment(a.c_im[ch])};
      s.b0[ch] = {moment(a.b0_re[ch]), moment(a.b0_im[ch])};
      s.b1[ch] = {moment(a.b1_re[ch]), moment(a.b1_im[ch])};
    }
  }
  c.coef_saturations = std::min(saturations, 4095);
  return set;
}

}  // namespace prt
