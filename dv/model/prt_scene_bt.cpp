// =============================================================================
// prt_scene_bt.cpp : bit-true scene path, geometry to coefficient set
// =============================================================================

#include "prt_scene_bt.h"

#include <algorithm>
#include <cmath>

#include "prt_rotator.h"

namespace prt {

namespace {

using uint128 = unsigned __int128;

// =============================================================================
// Constants of the geometry and amplitude specifications
// =============================================================================

constexpr int kRangeLimitBits = 33;
constexpr uint64_t kMask40 = (uint64_t(1) << 40) - 1;
constexpr uint64_t kMask60 = (uint64_t(1) << 60) - 1;
constexpr int kVectorIterations = 18;
constexpr int64_t kVectorGain = 5094007;
constexpr uint32_t kHalfTurn24 = uint32_t(1) << 23;
constexpr uint32_t kTurn24 = uint32_t(1) << 24;
constexpr int kRotateIterations = 16;
constexpr uint32_t kAmplitudeLimit = 79593;
constexpr uint32_t kLfsrTaps = 0x80200003u;
constexpr uint32_t kUnitFactor = 16384;
constexpr int kDelayFracShift = 40;
constexpr int kDelayIntShift = 56;
constexpr int kPhaseShift = 28;
constexpr int kMantissaBits = 24;
constexpr int kAmplitudeScale = 67;

constexpr std::array<uint32_t, kVectorIterations> kVectorAtan = {
    2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
    5215,    2608,    1304,   652,    326,    163,   81,    41,    20};

int64_t sat18(int64_t value) { return std::min<int64_t>(std::max<int64_t>(value, -131072), 131071); }

int64_t signed40(uint64_t value) {
  value &= kMask40;
  return (value & (uint64_t(1) << 39)) ? int64_t(value) - (int64_t(1) << 40) : int64_t(value);
}

int leading_one(unsigned __int128 value) {
  int position = 0;
  while (value > 1) {
    value >>= 1;
    ++position;
  }
  return position;
}

// =============================================================================
// Generated tables, from the formulas of the amplitude specification
// =============================================================================

struct Tables {
  std::array<uint32_t, kRotateIterations> rotate_atan{};
  std::array<int64_t, 258> aspect{};
  std::array<int64_t, 193> swerling_low{};
  std::array<int64_t, 193> swerling_high{};
  std::array<int64_t, 257> reciprocal{};

  Tables() {
    for (int i = 0; i < kRotateIterations; ++i) {
      rotate_atan[size_t(i)] = uint32_t(std::llround(std::ldexp(std::atan(std::ldexp(1.0, -i)), 24) / (2.0 * M_PI)));
    }
    for (int k = 0; k <= 256; ++k) {
      double c = std::cos(2.0 * M_PI * k / 1024.0);
      aspect[size_t(k)] = std::llround(65536.0 * std::pow(std::max(c, 0.0), 2.5) / kRotationGain);
    }
    aspect[257] = 0;
    for (int i = 0; i <= 192; ++i) {
      double x;
      if (i < 32) {
        x = i;
      } else if (i == 192) {
        x = 32768.0;
      } else {
        int q = 5 + (i - 32) / 16;
        int j = (i - 32) % 16;
        x = std::ldexp(1.0, q) + j * std::ldexp(1.0, q - 4);
      }
      double u = (x + 0.5) / 65536.0;
      swerling_low[size_t(i)] = std::llround(16384.0 * std::sqrt(-std::log(u)));
      swerling_high[size_t(i)] = std::llround(16384.0 * std::sqrt(-std::log(1.0 - u)));
    }
    for (int k = 0; k <= 256; ++k) {
      int64_t d = 256 + k;
      reciprocal[size_t(k)] = ((int64_t(1) << 26) + d) / (2 * d);
    }
  }
};

const Tables& tables() {
  static const Tables t;
  return t;
}

}  // namespace

// =============================================================================
// Arithmetic steps
// =============================================================================

uint64_t sqrt_floor(unsigned __int128 radicand) {
  unsigned __int128 root = 0;
  unsigned __int128 bit = uint128(1) << 70;
  while (bit > radicand) bit >>= 2;
  while (bit != 0) {
    if (radicand >= root + bit) {
      radicand -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return uint64_t(root);
}

void look_angle(int64_t dx, int64_t dy, uint32_t* angle, int32_t* sin_look, int32_t* cos_look) {
  int64_t x, y, u, v;
  uint32_t z;
  if (dy < 0) {
    x = -8 * dy;
    y = -8 * dx;
    z = kHalfTurn24;
    u = -kVectorGain;
  } else {
    x = 8 * dy;
    y = 8 * dx;
    z = 0;
    u = kVectorGain;
  }
  v = 0;
  for (int i = 0; i < kVectorIterations; ++i) {
    int64_t xs = x >> i, ys = y >> i, us = u >> i, vs = v >> i;
    if (y < 0) {
      x -= ys;
      y += xs;
      z = (z - kVectorAtan[size_t(i)]) % kTurn24;
      u += vs;
      v -= us;
    } else {
      x += ys;
      y -= xs;
      z = (z + kVectorAtan[size_t(i)]) % kTurn24;
      u -= vs;
      v += us;
    }
  }
  *angle = ((z + 128) % kTurn24) >> 8;
  *sin_look = int32_t(sat18((v + 32) >> 6));
  if (cos_look) *cos_look = int32_t(sat18((u + 32) >> 6));
}

int64_t range_rate(int32_t target_vx, int32_t target_vy, int32_t platform_vx, int32_t platform_vy,
                   int32_t sin_look, int32_t cos_look) {
  int64_t vrx = int64_t(target_vx) - platform_vx;
  int64_t vry = int64_t(target_vy) - platform_vy;
  int64_t q = vrx * sin_look + vry * cos_look;
  return (q + (int64_t(1) << 10)) >> 11;
}

int32_t delay_rate(uint64_t k_delay, int64_t range_rate, Build build) {
  const int shift = 42 + (build == Build::W ? 2 : 0);
  __int128 product = __int128(int64_t(k_delay)) * range_rate;
  return int32_t((product + (__int128(1) << (shift - 1))) >> shift);
}

int32_t phase_rate(uint64_t k_phase, int64_t range_rate, Build build) {
  const int shift = 44 + (build == Build::W ? 2 : 0);
  __int128 product = __int128(int64_t(k_phase)) * range_rate;
  return int32_t((product + (__int128(1) << (shift - 1))) >> shift);
}

void rotate(uint32_t a, uint32_t psi, int32_t* re, int32_t* im) {
  uint32_t u = (psi + (uint32_t(1) << 21)) % kTurn24;
  uint32_t quadrant = u >> 22;
  int64_t z = int64_t(u % (uint32_t(1) << 22)) - (int64_t(1) << 21);
  int64_t m = 16 * int64_t(a);
  int64_t x = 0, y = 0;
  switch (quadrant) {
    case 0: x = m; break;
    case 1: y = m; break;
    case 2: x = -m; break;
    default: y = -m; break;
  }
  const Tables& t = tables();
  for (int i = 0; i < kRotateIterations; ++i) {
    int64_t xs = x >> i, ys = y >> i;
    if (z >= 0) {
      x -= ys;
      y += xs;
      z -= t.rotate_atan[size_t(i)];
    } else {
      x += ys;
      y -= xs;
      z += t.rotate_atan[size_t(i)];
    }
  }
  *re = int32_t(sat18((x + 8) >> 4));
  *im = int32_t(sat18((y + 8) >> 4));
}

uint32_t swerling_map(uint32_t uniform) {
  const Tables& t = tables();
  bool high = (uniform >> 15) & 1;
  uint32_t x = (high ? ~uniform : uniform) & 0x7FFF;
  const auto& table = high ? t.swerling_high : t.swerling_low;
  if (x < 32) return uint32_t(table[x]);
  int q = leading_one(x);
  size_t i = size_t(32 + 16 * (q - 5) + ((x >> (q - 4)) & 15));
  int64_t rho = int64_t(x & ((uint32_t(1) << (q - 4)) - 1));
  int64_t step = ((table[i + 1] - table[i]) * rho + (int64_t(1) << (q - 5))) >> (q - 4);
  return uint32_t(table[i] + step);
}

void range_reciprocal(uint64_t path_range, uint32_t* y, int* lead) {
  const Tables& t = tables();
  int l = path_range ? leading_one(path_range) : 0;
  uint64_t n = path_range << (34 - l);
  size_t i = size_t((n >> 26) & 0xFF);
  int64_t rho = int64_t((n >> 16) & 0x3FF);
  *y = uint32_t(t.reciprocal[i] - (((t.reciprocal[i] - t.reciprocal[i + 1]) * rho + 512) >> 10));
  *lead = l;
}

KeyedDelay keyed_delay(int64_t whole, int32_t fraction, int32_t alpha, uint32_t reciprocal, int lead,
                       int64_t played) {
  KeyedDelay key;
  key.delay = whole;
  key.fraction = fraction;
  if (alpha == 0) return key;
  const int64_t distance = alpha > 0 ? 65536 - int64_t(fraction) : int64_t(fraction);
  key.first_crossing = std::min<int64_t>(((distance * int64_t(reciprocal)) << 7) >> lead, kCrossingTimeMax);
  if (key.first_crossing >= played) return key;
  const int64_t u = key.first_crossing + whole;
  // The limit keeps an index of a played length that the host rejects
  // apart from kCrossNone
  key.crossing = int(std::min<int64_t>((u + kStepSamples / 2) >> 14, kCrossingMax));
  if (key.crossing == 0) {
    key.delay = alpha > 0 ? whole + 1 : whole - 1;
    key.fraction = alpha > 0 ? fraction - 65536 : fraction + 65536;
  }
  return key;
}

uint32_t antenna_sum(const Scene& scene, uint32_t theta) {
  uint32_t a = (theta >> 8) & 0xFF;
  uint32_t f = theta & 0xFF;
  uint64_t g0 = scene.antenna[a];
  uint64_t g1 = scene.antenna[(a + 1) & 0xFF];
  return uint32_t(g0 * (256 - f) + g1 * f);
}

uint32_t aspect_sum(uint32_t theta) {
  const Tables& t = tables();
  uint32_t low = theta & 0x3FFF;
  uint32_t from_axis = ((theta >> 14) & 1) ? (uint32_t(1) << 14) - low : low;
  size_t i = from_axis >> 6;
  int64_t rho = from_axis & 63;
  return uint32_t(t.aspect[i] * (64 - rho) + t.aspect[i + 1] * rho);
}

AmpPair amp_pair(unsigned __int128 value, int fraction_bits) {
  AmpPair pair;
  if (value == 0) return pair;
  int excess = leading_one(value) - (kMantissaBits - 1);
  pair.mantissa = uint32_t(excess >= 0 ? value >> excess : value << -excess);
  pair.exponent = excess - fraction_bits;
  return pair;
}

AmpPair amp_product(const AmpPair& a, const AmpPair& b) {
  AmpPair pair = amp_pair(uint128(a.mantissa) * b.mantissa, 0);
  if (pair.mantissa != 0) pair.exponent += a.exponent + b.exponent;
  return pair;
}

uint32_t amp_round(const AmpPair& z, int scale) {
  if (z.mantissa == 0) return 0;
  int s = z.exponent + scale;
  uint128 value;
  if (s >= 0) {
    value = uint128(z.mantissa) << std::min(s, 100);
  } else if (-s > 100) {
    // The mantissa is below 2^24, so the rounded result is 0
    value = 0;
  } else {
    value = (uint128(z.mantissa) + (uint128(1) << (-s - 1))) >> -s;
  }
  return uint32_t(std::min<uint128>(value, kAmplitudeLimit));
}

// =============================================================================
// Scene path
// =============================================================================

SceneBitTrue::SceneBitTrue(Build build) : build_(build) {}

void SceneBitTrue::advance(Motion& body, int64_t x0, int64_t y0, int32_t vx, int32_t vy, const Scene& scene,
                           const PulseCommand& command) const {
  if (command.scene_first) {
    body.x = (uint64_t(x0) << 20) & kMask60;
    body.y = (uint64_t(y0) << 20) & kMask60;
  } else if (body.pulse != command.pulse) {
    const int64_t step = int64_t(scene.pri) + command.offset;
    body.x = (body.x + uint64_t(int64_t(vx) * step)) & kMask60;
    body.y = (body.y + uint64_t(int64_t(vy) * step)) & kMask60;
  }
  body.pulse = command.pulse;
}

std::vector<ScatRecord> SceneBitTrue::geometry(const Scene& scene, const PulseCommand& command) {
  std::vector<ScatRecord> records;
  advance(platform_, scene.platform_x, scene.platform_y, scene.platform_vx, scene.platform_vy, scene, command);
  uint64_t px = platform_.x >> 20;
  uint64_t py = platform_.y >> 20;

  for (int t : priority_order(scene)) {
    const TargetRec& target = scene.target[size_t(t)];
    Motion& state = target_state_[size_t(t)];
    advance(state, target.x, target.y, target.vx, target.vy, scene, command);
    uint64_t tx = state.x >> 20;
    uint64_t ty = state.y >> 20;

    int scatterers = int(std::min<uint32_t>(target.scatterers, kMaxScatterers));
    for (int s = 0; s < scatterers; ++s) {
      const ScatRec& scat = scene.scat[size_t(t * kMaxScatterers + s)];
      ScatRecord r;
      r.target = t;
      r.scatterer = s;
      r.paths = int(std::min<uint32_t>(scat.paths, kMaxPaths));
      r.swerling = target.swerling;
      r.rcs_amp = uint32_t((uint64_t(target.rcs_amp) * scat.rcs_amp + 32768) >> 16);

      int64_t dx = signed40(tx + uint64_t(int64_t(scat.offset_x)) - px);
      int64_t dy = signed40(ty + uint64_t(int64_t(scat.offset_y)) - py);
      const int64_t limit = int64_t(1) << kRangeLimitBits;
      r.out_of_range = dx >= limit || dx <= -limit || dy >= limit || dy <= -limit;
      if (!r.out_of_range) {
        unsigned __int128 square = uint128(__int128(dx) * dx) + uint128(__int128(dy) * dy);
        uint64_t q = sqrt_floor(square * 4);
        r.range = (q + 1) >> 1;
        look_angle(dx, dy, &r.look_angle, &r.sin_look, &r.cos_look);
        r.range_rate = range_rate(target.vx, target.vy, scene.platform_vx, scene.platform_vy, r.sin_look,
                                  r.cos_look);
      }
      records.push_back(r);
    }
  }
  return records;
}

std::vector<BtContribution> SceneBitTrue::amplitude(const Scene& scene, const PulseCommand& command,
                                                    const std::vector<ScatRecord>& records) {
  const int spc = samples_per_clock(build_);
  const int chans = channels(build_);
  const int64_t delay_max = tap_delay_max(build_);

  // Set start: attenuation pairs and the Swerling draws
  std::array<AmpPair, kMaxPaths> power{};
  const AmpPair ratio = amp_pair(scene.path_ratio, 16);
  power[0] = amp_pair(scene.amp_scale, 0);
  for (int k = 1; k < kMaxPaths; ++k) power[size_t(k)] = amp_product(power[size_t(k - 1)], ratio);
  if (command.scene_first) lfsr_ = scene.swerling_seed ? scene.swerling_seed : 1;
  if (command.scene_first || command.cpi_first) {
    for (int t = 0; t < kMaxTargets; ++t) {
      for (int step = 0; step < 32; ++step) {
        bool bit = lfsr_ & 1;
        lfsr_ >>= 1;
        if (bit) lfsr_ ^= kLfsrTaps;
      }
      uniform_[size_t(t)] = lfsr_ >> 16;
      factor_[size_t(t)] = swerling_map(uniform_[size_t(t)]);
    }
  }

  const __int128 window_start = __int128(spc) * (kLatencyClocks + int64_t(scene.coarse_delay)) << kDelayIntShift;
  const int64_t played = int64_t(spc) * int64_t(played_length(scene));
  std::vector<BtContribution> out;
  for (const ScatRecord& r : records) {
    AmpPair gain = amp_pair(antenna_sum(scene, r.look_angle), 24);
    AmpPair pattern = amp_product(gain, amp_pair(aspect_sum(r.look_angle), 22));
    uint64_t w = r.swerling ? factor_[size_t(r.target)] : kUnitFactor;
    uint64_t rcs_factor = uint64_t(r.rcs_amp) * w;
    int32_t alpha = scene.doppler_enable ? delay_rate(scene.k_delay, r.range_rate, build_) : 0;
    int32_t beta = scene.doppler_enable ? phase_rate(scene.k_phase, r.range_rate, build_) : 0;
    uint32_t rate_reciprocal = 0;
    int rate_lead = 0;
    if (alpha != 0) range_reciprocal(uint64_t(std::llabs(alpha)), &rate_reciprocal, &rate_lead);

    for (int p = 0; p < r.paths; ++p) {
      BtContribution b;
      b.target = r.target;
      b.scatterer = r.scatterer;
      b.path = p;
      uint32_t extra = scene.path_extra[size_t((r.target * kMaxScatterers + r.scatterer) * kMaxPaths + p)];
      b.path_range = r.range + extra;

      // Delay at local time 0, then the crossing and the key
      __int128 nd = __int128(b.path_range) * __int128(scene.k_delay);
      __int128 pd = nd - window_start;
      ContribWord& word = b.word;
      word.alpha = alpha;
      word.beta = beta;
      word.out_of_window = r.out_of_range || pd < 0 || (pd >> kDelayIntShift) > delay_max;
      if (!word.out_of_window) {
        const int64_t whole = int64_t(pd >> kDelayIntShift);
        const int32_t fraction = int32_t((pd >> kDelayFracShift) & 0xFFFF);
        const KeyedDelay key = keyed_delay(whole, fraction, alpha, rate_reciprocal, rate_lead, played);
        word.out_of_window = key.delay < 0 || key.delay > delay_max;
        if (!word.out_of_window) {
          word.delay_int = uint32_t(key.delay);
          word.delay_frac = key.fraction;
          word.crossing = key.crossing;
        }
      }

      // Carrier phase
      unsigned __int128 turns = uint128(b.path_range) * scene.k_phase;
      b.phase = uint32_t((turns >> kPhaseShift) % kTurn24);

      // Amplitude
      AmpPair v = amp_product(amp_pair(rcs_factor, 30), power[size_t(p)]);
      AmpPair x = amp_product(pattern, v);
      uint32_t y = 0;
      int lead = 0;
      range_reciprocal(b.path_range, &y, &lead);
      AmpPair z = amp_product(x, amp_pair(uint64_t(y) * y, 34));
      b.amplitude = amp_round(z, kAmplitudeScale - 2 * lead);

      // Rotation per channel
      for (int ch = 0; ch < chans; ++ch) {
        uint32_t phase = b.phase;
        if (build_ == Build::M) {
          int64_t offset = (int64_t(scene.chan_phase[size_t(ch)]) * r.sin_look + 128) >> 8;
          phase = uint32_t((int64_t(phase) + offset) & int64_t(kTurn24 - 1));
        }
        uint32_t psi = (kTurn24 - phase) % kTurn24;
        rotate(b.amplitude, psi, &word.re[size_t(ch)], &word.im[size_t(ch)]);
      }
      out.push_back(b);
    }
  }
  return out;
}

BtSet SceneBitTrue::compute(const Scene& scene, const PulseCommand& command) {
  BtSet result;
  result.records = geometry(scene, command);
  result.contributions = amplitude(scene, command, result.records);
  std::vector<ContribWord> words;
  words.reserve(result.contributions.size());
  for (const BtContribution& b : result.contributions) words.push_back(b.word);
  result.set = group_words(words, build_, &result.counts, &result.kept, int(scene.rate_bin_shift));
  result.rotator_saturations = rotator_saturations(result.set, played_length(scene), build_);
  StepTiming timing;
  timing.played = played_length(scene);
  result.turned_off = step_plan(result.set, build_, timing).turned_off;
  return result;
}

}  // namespace prt
