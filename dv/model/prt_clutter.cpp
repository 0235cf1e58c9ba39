// =============================================================================
// prt_clutter.cpp : Gaussian sources, clutter and receiver noise
// =============================================================================

#include "prt_clutter.h"

#include <cmath>

#include "prt_scene_bt.h"

namespace prt {

// =============================================================================
// Gaussian source
// =============================================================================

namespace {

constexpr int kWindowCells = 1024;

const uint32_t kSeedHigh[7] = {0x6A09E667u, 0x3C6EF372u, 0x510E527Fu, 0x1F83D9ABu,
                               0x428A2F98u, 0xB5C0FBCFu, 0x3956C25Bu};
const uint32_t kSeedLow[7] = {0xBB67AE85u, 0xA54FF53Au, 0x9B05688Cu, 0x5BE0CD19u,
                              0x71374491u, 0xE9B5DBA5u, 0x59F111F1u};

int radius_index(uint32_t uniform) {
  int zeros = 0;
  while (zeros < 16 && !((uniform << zeros) & 0x8000u)) ++zeros;
  uint32_t m = (((uniform << zeros) & 0xFFFFu) >> 10) & 31u;
  return 32 * zeros + int(m);
}

int64_t sat18(int64_t value) { return sat_signed(value, 18); }

}  // namespace

const std::array<uint16_t, 544>& gauss_radius_table() {
  static const std::array<uint16_t, 544> table = [] {
    std::array<double, 544> sum{};
    std::array<int, 544> count{};
    for (uint32_t u = 0; u < 65536u; ++u) {
      int k = radius_index(u);
      sum[size_t(k)] += -2.0 * std::log((u + 0.5) / 65536.0);
      ++count[size_t(k)];
    }
    std::array<uint16_t, 544> t{};
    for (int k = 0; k < 544; ++k) {
      if (count[size_t(k)] == 0) continue;
      t[size_t(k)] = uint16_t(std::floor(8192.0 * std::sqrt(sum[size_t(k)] / count[size_t(k)]) + 0.5));
    }
    return t;
  }();
  return table;
}

const std::array<uint16_t, 256>& gauss_cos_table() {
  static const std::array<uint16_t, 256> table = [] {
    std::array<uint16_t, 256> t{};
    for (int i = 0; i < 256; ++i) {
      t[size_t(i)] = uint16_t(std::floor(32768.0 * std::cos(2.0 * M_PI * (i + 0.5) / 1024.0) + 0.5));
    }
    return t;
  }();
  return table;
}

void GaussSource::load(uint32_t seed, int row) {
  state_ = (uint64_t(seed ^ kSeedHigh[row]) << 32) | uint64_t(seed ^ kSeedLow[row]);
}

std::complex<int32_t> GaussSource::draw() {
  uint64_t t = state_;
  uint32_t x = uint32_t((t ^ (t >> 1) ^ (t >> 3) ^ (t >> 4)) & 0xFFFFFFFFu);
  state_ = (uint64_t(x) << 32) | (t >> 32);

  uint32_t uniform = x & 0xFFFFu;
  uint32_t angle = (x >> 16) & 0x3FFu;
  int64_t radius = gauss_radius_table()[size_t(radius_index(uniform))];
  int quadrant = int(angle >> 8);
  int i = int(angle & 0xFFu);
  int64_t ca = gauss_cos_table()[size_t(i)];
  int64_t cb = gauss_cos_table()[size_t(255 - i)];
  int64_t c = 0;
  int64_t s = 0;
  switch (quadrant) {
    case 0: c = ca; s = cb; break;
    case 1: c = -cb; s = ca; break;
    case 2: c = -ca; s = -cb; break;
    default: c = cb; s = -ca; break;
  }
  return {int32_t((radius * c + 32768) >> 16), int32_t((radius * s + 32768) >> 16)};
}

// =============================================================================
// Build M factors
// =============================================================================

ClutterFactors clutter_factors(const Scene& scene) {
  ClutterFactors f;
  for (int k = 0; k < kMaxChannels; ++k) {
    uint32_t psi = (scene.clutter_phase[size_t(k)] & 0xFFFFu) << 8;
    rotate(39797u, psi, &f.cos_k[size_t(k)], &f.sin_k[size_t(k)]);
  }
  const uint64_t rho = scene.clutter_indep & 0xFFFFu;
  f.alpha = int64_t(sqrt_floor((unsigned __int128)((65536u - rho) << 16)));
  f.beta = int64_t(sqrt_floor((unsigned __int128)(rho << 16)));

  const int64_t a1 = scene.clutter_a1;
  const int64_t a2 = scene.clutter_a2;
  const int64_t u = 16384 - a2;
  const int64_t w = 16384 + a2;
  const int64_t q = u * u - a1 * a1;
  const uint64_t limit = uint64_t(1) << 32;
  uint64_t gain = limit;
  if (u > 0 && w > 0 && q > 0) {
    __int128 ratio = (__int128(u) << 44) / (__int128(w) * __int128(q));
    gain = ratio > __int128(limit) ? limit : uint64_t(ratio);
  }
  int64_t root = int64_t(sqrt_floor((unsigned __int128)gain));
  f.drive_indep = root * int64_t(scene.clutter_drive & 0xFFFFu) / 256;
  return f;
}

// =============================================================================
// Clutter and noise
// =============================================================================

ClutterNoise::ClutterNoise(Build build, bool clutter_enable, bool noise_enable)
    : build_(build),
      clutter_request_(clutter_enable),
      noise_request_(noise_enable),
      c1_(kWindowCells),
      c2_(kWindowCells) {}

void ClutterNoise::marker(const Scene& scene, bool cpi_first, bool scene_first) {
  if (cpi_first) {
    clutter_on_ = clutter_request_;
    noise_on_ = noise_request_;
  }
  noise_power_ = scene.noise_power & 0xFFFFu;
  if (scene_first) {
    for (int l = 0; l < kLanes; ++l) noise_source_[size_t(l)].load(scene.noise_seed, GAUSS_NOISE_0 + l);
    seeded_ = true;
  }
  start_window(scene, scene_first);
}

void ClutterNoise::start_window(const Scene& scene, bool scene_first) {
  if (scene_first) {
    common_.load(scene.clutter_seed, GAUSS_CLUTTER_COMMON);
    indep_low_.load(scene.clutter_seed, GAUSS_CLUTTER_LOW);
    indep_high_.load(scene.clutter_seed, GAUSS_CLUTTER_HIGH);
  }
  if (scene_first || !state_valid_) {
    std::fill(c1_.begin(), c1_.end(), std::complex<int64_t>());
    std::fill(c2_.begin(), c2_.end(), std::complex<int64_t>());
  }
  const int chans = channels(build_);
  ClutterFactors f;
  if (build_ == Build::M) f = clutter_factors(scene);
  for (int k = 0; k < chans; ++k) scaled_[size_t(k)].assign(kWindowCells + 1, {});

  const int64_t a1 = scene.clutter_a1;
  const int64_t a2 = scene.clutter_a2;
  const int64_t drive = scene.clutter_drive & 0xFFFFu;
  for (int c = 0; c < kWindowCells; ++c) {
    std::complex<int32_t> g = common_.draw();
    auto update = [&](int64_t one, int64_t two, int64_t draw) {
      int64_t acc = a1 * one + a2 * two;
      return sat18((4 * acc + drive * draw + 32768) >> 16);
    };
    std::complex<int64_t> c0(update(c1_[size_t(c)].real(), c2_[size_t(c)].real(), g.real()),
                             update(c1_[size_t(c)].imag(), c2_[size_t(c)].imag(), g.imag()));
    c2_[size_t(c)] = c1_[size_t(c)];
    c1_[size_t(c)] = c0;
    const int64_t profile = scene.clutter_profile[size_t(c)];
    if (build_ == Build::W) {
      scaled_[0][size_t(c)] = c0 * profile;
      continue;
    }

    // Build M: rotation, independent part and mixing per channel
    std::array<std::complex<int32_t>, kMaxChannels> h{};
    h[0] = indep_low_.draw();
    h[1] = indep_low_.draw();
    h[2] = indep_high_.draw();
    h[3] = indep_high_.draw();
    for (int k = 0; k < kMaxChannels; ++k) {
      const int64_t cs = f.cos_k[size_t(k)];
      const int64_t sn = f.sin_k[size_t(k)];
      int64_t r_re = (c0.real() * cs - c0.imag() * sn + 32768) >> 16;
      int64_t r_im = (c0.real() * sn + c0.imag() * cs + 32768) >> 16;
      int64_t j_re = sat18((f.drive_indep * h[size_t(k)].real() + 32768) >> 16);
      int64_t j_im = sat18((f.drive_indep * h[size_t(k)].imag() + 32768) >> 16);
      int64_t m_re = (f.alpha * r_re + f.beta * j_re + 32768) >> 16;
      int64_t m_im = (f.alpha * r_im + f.beta * j_im + 32768) >> 16;
      scaled_[size_t(k)][size_t(c)] = std::complex<int64_t>(m_re * profile, m_im * profile);
    }
  }
  for (int k = 0; k < chans; ++k) scaled_[size_t(k)][kWindowCells] = scaled_[size_t(k)][kWindowCells - 1];
  state_valid_ = true;
  window_clock_ = 0;
}

std::array<std::complex<int64_t>, kLanes> ClutterNoise::value() {
  std::array<std::complex<int64_t>, kLanes> sum{};
  clutter_ = {};

  // Clutter inside the window
  if (window_clock_ >= 0 && window_clock_ < 2 * kWindowCells) {
    const int64_t j = window_clock_;
    const size_t c = size_t(j >> 1);
    for (int l = 0; l < kLanes; ++l) {
      std::complex<int64_t> x;
      if (build_ == Build::W) {
        const int64_t f = 4 * (j & 1) + l;
        const auto& s = scaled_[0];
        x = {((8 - f) * s[c].real() + f * s[c + 1].real() + 4) >> 3,
             ((8 - f) * s[c].imag() + f * s[c + 1].imag() + 4) >> 3};
      } else {
        const int64_t f = j & 1;
        const auto& s = scaled_[size_t(l)];
        x = {((2 - f) * s[c].real() + f * s[c + 1].real() + 1) >> 1,
             ((2 - f) * s[c].imag() + f * s[c + 1].imag() + 1) >> 1};
      }
      clutter_[size_t(l)] = x;
      if (clutter_on_) sum[size_t(l)] += x;
    }
  }
  if (window_clock_ >= 0) ++window_clock_;

  // Noise of every lane, one draw per clock from the scene-first marker on
  if (seeded_) {
    for (int l = 0; l < kLanes; ++l) {
      std::complex<int32_t> g = noise_source_[size_t(l)].draw();
      if (noise_on_) {
        sum[size_t(l)] += std::complex<int64_t>(int64_t(g.real()) * noise_power_, int64_t(g.imag()) * noise_power_);
      }
    }
  }
  return sum;
}

}  // namespace prt
