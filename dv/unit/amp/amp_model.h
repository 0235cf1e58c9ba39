// =============================================================================
// amp_model.h : bit-true and double models of the amplitude unit
// =============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <vector>

namespace amp_model {

typedef unsigned __int128 u128;

// =============================================================================
// Scene, records, contributions
// =============================================================================

struct Scene {
  uint64_t k_phase = 0;
  uint64_t k_delay = 0;
  uint32_t amp_scale = 0;
  uint32_t path_ratio = 0;
  int32_t chan_phase[4] = {0, 0, 0, 0};
  uint32_t seed = 0;
  uint32_t coarse_delay = 0;
  bool doppler_enable = false;
  // Played length in clocks: the gate width, or the PRI in CW mode
  bool cw_mode = false;
  uint32_t gate_width = 0;
  uint32_t pri = 0;
};

struct Record {
  bool valid = false;
  bool last = false;
  int target = 0;
  int scatterer = 0;
  int paths = 0;
  bool out_of_range = false;
  uint64_t range = 0;
  uint32_t angle = 0;
  int32_t sin_look = 0;
  uint32_t rcs = 0;
  bool swerling = false;
  int32_t range_rate = 0;
};

struct Contrib {
  bool out_of_window = false;
  uint32_t delay_int = 0;
  int32_t delay_frac = 0;
  uint32_t crossing = 15;
  int32_t re[4] = {0, 0, 0, 0};
  int32_t im[4] = {0, 0, 0, 0};
  int32_t alpha = 0;
  int32_t beta = 0;
  int32_t range_rate = 0;
  // Delay d0 at local time 0 and first crossing time mc in samples (-1
  // without a rate), kept for the bench's case counts
  int64_t base_delay = 0;
  int64_t cross_time = -1;
  bool range_out = false;
  // Double-precision reference, output LSB
  double ref_re[4] = {0, 0, 0, 0};
  double ref_im[4] = {0, 0, 0, 0};
};

struct Build {
  int channels;
  int samples;
  int tap_max;
  int latency;
};

// =============================================================================
// Tables
// =============================================================================

const int CORDIC_ITERATIONS = 16;
const int32_t ATAN[16] = {2097152, 1238021, 654136, 332050, 166669, 83416,
                          41718,   20860,   10430,  5215,   2608,   1304,
                          652,     326,     163,    81};
const uint32_t AMP_MAX = 79593;
const uint32_t CROSS_NONE = 15;
const uint32_t CROSS_MAX = 14;
const int STEP_SAMPLES_W = 14;
const uint64_t CROSS_TIME_MAX = (1u << 20) - 1;

inline double cordic_gain() {
  double k = 1.0;
  for (int i = 0; i < CORDIC_ITERATIONS; i++) k *= std::sqrt(1.0 + std::ldexp(1.0, -2 * i));
  return k;
}

inline int64_t round_half_up(double x) { return (int64_t)std::floor(x + 0.5); }

struct Tables {
  uint32_t cos[258];
  uint32_t recip[257];
  uint32_t low[193];
  uint32_t high[193];

  static uint32_t swerling_point(int i) {
    if (i < 32) return i;
    if (i == 192) return 1u << 15;
    int q = 5 + (i - 32) / 16;
    int j = (i - 32) % 16;
    return (1u << q) + j * (1u << (q - 4));
  }

  Tables() {
    double k = cordic_gain();
    for (int i = 0; i < 257; i++)
      cos[i] = (uint32_t)round_half_up(65536.0 * std::pow(std::fabs(std::cos(2.0 * M_PI * i / 1024.0)), 2.5) / k);
    cos[256] = 0;
    cos[257] = 0;
    for (int i = 0; i < 257; i++) recip[i] = (uint32_t)((((1ull << 26) / (256 + i)) + 1) >> 1);
    for (int i = 0; i < 193; i++) {
      double x = (swerling_point(i) + 0.5) / 65536.0;
      low[i] = (uint32_t)round_half_up(16384.0 * std::sqrt(-std::log(x)));
      high[i] = (uint32_t)round_half_up(16384.0 * std::sqrt(-std::log(1.0 - x)));
    }
  }
};

// =============================================================================
// Swerling draws
// =============================================================================

inline uint32_t lfsr_step(uint32_t s) { return (s & 1) ? ((s >> 1) ^ 0x80200003u) : (s >> 1); }

inline int msb(u128 x) {
  int b = 0;
  for (int i = 0; i < 128; i++)
    if ((x >> i) & 1) b = i;
  return b;
}

inline uint32_t swerling_map(const Tables& t, uint32_t u) {
  bool h = (u >> 15) & 1;
  uint32_t x = h ? (~u & 0x7fff) : (u & 0x7fff);
  const uint32_t* tab = h ? t.high : t.low;
  if (x < 32) return tab[x];
  int q = msb(x);
  int i = 32 + 16 * (q - 5) + ((x >> (q - 4)) & 15);
  int64_t rho = x & ((1u << (q - 4)) - 1);
  int64_t d = (int64_t)tab[i + 1] - (int64_t)tab[i];
  int64_t s = (d * rho + (1ll << (q - 5))) >> (q - 4);
  return (uint32_t)(tab[i] + s) & 0xffff;
}

// =============================================================================
// Normalized pairs of the amplitude chain
// =============================================================================

// m·2^e with m of 24 bits and bit 23 set; m = 0 is the zero pair
struct Pair {
  uint32_t m = 0;
  int e = 0;
};

// F(x, k): x in units of 2^-k, truncated to 24 significant bits
inline Pair to_pair(u128 x, int k) {
  Pair p;
  if (x == 0) return p;
  int nu = msb(x) - 23;
  p.m = (uint32_t)(nu >= 0 ? x >> nu : x << -nu);
  p.e = nu - k;
  return p;
}

inline Pair times(const Pair& a, const Pair& b) {
  if (a.m == 0 || b.m == 0) return Pair();
  Pair p = to_pair((u128)a.m * b.m, 0);
  p.e += a.e + b.e;
  return p;
}

// =============================================================================
// Unit state across sets
// =============================================================================

struct Unit {
  Tables t;
  Build b;
  uint32_t lfsr = 1;
  uint32_t draw[64] = {};
  uint32_t uniform[64] = {};

  explicit Unit(Build build) : b(build) {}

  void start(const Scene& sc, bool cpi_first, bool scene_first) {
    if (scene_first) lfsr = sc.seed ? sc.seed : 1;
    if (cpi_first || scene_first) {
      for (int n = 0; n < 64; n++) {
        for (int k = 0; k < 32; k++) lfsr = lfsr_step(lfsr);
        uniform[n] = lfsr >> 16;
        draw[n] = swerling_map(t, uniform[n]);
      }
    }
  }

  static void cordic(uint32_t a, uint32_t psi, int32_t& re, int32_t& im) {
    uint32_t u = (psi + (1u << 21)) & 0xffffff;
    int q = u >> 22;
    int64_t z = (int64_t)(u & 0x3fffff) - (1 << 21);
    int64_t a16 = (int64_t)a << 4;
    int64_t x = 0, y = 0;
    if (q == 0) x = a16;
    if (q == 1) y = a16;
    if (q == 2) x = -a16;
    if (q == 3) y = -a16;
    for (int i = 0; i < CORDIC_ITERATIONS; i++) {
      int64_t xs = x >> i, ys = y >> i;
      if (z >= 0) {
        x -= ys;
        y += xs;
        z -= ATAN[i];
      } else {
        x += ys;
        y -= xs;
        z += ATAN[i];
      }
    }
    auto sat = [](int64_t v) {
      v = (v + 8) >> 4;
      if (v > 131071) v = 131071;
      if (v < -131072) v = -131072;
      return (int32_t)v;
    };
    re = sat(x);
    im = sat(y);
  }

  // Normalized reciprocal of x > 0 (or 0, taken as lead 0): y and the lead L
  uint64_t reciprocal(uint64_t x, int& lead) const {
    lead = x ? msb(x) : 0;
    uint64_t n = x << (34 - lead);
    uint32_t i = (n >> 26) & 255, rho = (n >> 16) & 1023;
    return t.recip[i] - ((((uint64_t)t.recip[i] - t.recip[i + 1]) * rho + 512) >> 10);
  }

  // (k * rate + 2^(shift-1)) >>> shift on the exact 72-bit product
  static int32_t rate(uint64_t k, int32_t range_rate, int shift) {
    __int128 product = (__int128)k * range_rate + ((__int128)1 << (shift - 1));
    return (int32_t)(int64_t)(product >> shift);
  }

  // One path of a record, bit-true and double precision
  Contrib path(const Scene& sc, const Record& r, int p, uint32_t extra, uint32_t g0, uint32_t g1) const {
    Contrib c;
    uint64_t rp = r.range + extra;

    // Rates, shared by the paths of the record
    c.range_rate = r.range_rate;
    if (sc.doppler_enable) {
      int sample_shift = b.samples == 4 ? 2 : 0;
      c.alpha = rate(sc.k_delay, r.range_rate, 42 + sample_shift);
      c.beta = rate(sc.k_phase, r.range_rate, 44 + sample_shift);
    }

    // Delay at local time 0
    u128 nd = (u128)rp * sc.k_delay;
    int64_t offset = (int64_t)b.samples * (b.latency + sc.coarse_delay);
    __int128 pd = (__int128)nd - ((__int128)offset << 56);
    int64_t d0 = (int64_t)(pd >> 56);
    int32_t frac = (int32_t)((pd >> 40) & 0xffff);
    c.base_delay = d0;
    c.range_out = r.out_of_range;

    // Crossing index and key
    int64_t key = d0;
    int32_t key_frac = frac;
    uint32_t crossing = CROSS_NONE;
    c.cross_time = -1;
    if (c.alpha != 0) {
      int lead;
      uint64_t magnitude = (uint64_t)std::llabs((int64_t)c.alpha);
      uint64_t y = reciprocal(magnitude, lead);
      uint64_t dist = c.alpha > 0 ? 65536 - frac : frac;
      u128 product = (u128)dist * y;
      u128 scaled = lead <= 7 ? product << (7 - lead) : product >> (lead - 7);
      uint64_t mc = scaled > CROSS_TIME_MAX ? CROSS_TIME_MAX : (uint64_t)scaled;
      uint64_t played = (uint64_t)b.samples * (sc.cw_mode ? sc.pri : sc.gate_width);
      c.cross_time = (int64_t)mc;
      if (mc < played) {
        int64_t index = ((int64_t)mc + d0 + (1 << (STEP_SAMPLES_W - 1))) >> STEP_SAMPLES_W;
        crossing = (uint32_t)std::min<int64_t>(std::max<int64_t>(index, 0), CROSS_MAX);
        if (crossing == 0) {
          key = c.alpha > 0 ? d0 + 1 : d0 - 1;
          key_frac = c.alpha > 0 ? frac - 65536 : frac + 65536;
        }
      }
    }
    c.out_of_window = r.out_of_range || pd < 0 || d0 > b.tap_max || key < 0 || key > b.tap_max;
    c.delay_int = c.out_of_window ? 0 : (uint32_t)key;
    c.delay_frac = c.out_of_window ? 0 : key_frac;
    c.crossing = c.out_of_window ? CROSS_NONE : crossing;

    // Phase
    u128 np = (u128)rp * sc.k_phase;
    uint32_t phase = (uint32_t)((np >> 28) & 0xffffff);

    // Amplitude: interpolation sums, then pairs with one rounding at the end
    uint32_t f = r.angle & 255;
    uint64_t g24 = (uint64_t)g0 * (256 - f) + (uint64_t)g1 * f;
    uint32_t half = ((r.angle >> 14) & 1) ? 16384 - (r.angle & 0x3fff) : (r.angle & 0x3fff);
    uint32_t ci = half >> 6, crho = half & 63;
    uint64_t c22 = (uint64_t)t.cos[ci] * (64 - crho) + (uint64_t)t.cos[ci + 1] * crho;
    uint64_t w = r.swerling ? draw[r.target] : 16384;
    uint64_t rw = (uint64_t)r.rcs * w;
    Pair q = to_pair(sc.amp_scale, 0);
    for (int k = 1; k <= p; k++) q = times(q, to_pair(sc.path_ratio, 16));
    int lead = rp ? msb(rp) : 0;
    uint64_t n = rp << (34 - lead);
    uint32_t ri = (n >> 26) & 255, rrho = (n >> 16) & 1023;
    uint64_t y = t.recip[ri] - ((((uint64_t)t.recip[ri] - t.recip[ri + 1]) * rrho + 512) >> 10);
    Pair pa = times(to_pair(g24, 24), to_pair(c22, 22));
    Pair pv = times(to_pair(rw, 30), q);
    Pair px = times(pa, pv);
    Pair pz = times(px, to_pair(y * y, 34));
    int s = pz.e + 67 - 2 * lead;
    uint64_t a;
    if (pz.m == 0 || s <= -25) {
      a = 0;
    } else if (s >= -6) {
      a = AMP_MAX + 1;
    } else {
      a = ((uint64_t)pz.m + (1ull << (-s - 1))) >> (-s);
    }
    if (a > AMP_MAX) a = AMP_MAX;

    // Double precision
    double rm = std::ldexp((double)rp, -20);
    double g = (g0 + ((double)g1 - g0) * f / 256.0) / 65536.0;
    double cs = std::pow(std::fabs(std::cos(2.0 * M_PI * r.angle / 65536.0)), 2.5);
    double sg = r.swerling ? std::sqrt(-std::log((uniform[r.target] + 0.5) / 65536.0)) : 1.0;
    double amp = sc.amp_scale * std::ldexp(1.0, 27) * g * cs * (r.rcs / 65536.0) * sg *
                 std::pow(sc.path_ratio / 65536.0, p) / (rm * rm);
    double phase_d = (double)(uint64_t)(np & ((((u128)1) << 52) - 1)) / std::ldexp(1.0, 52);

    for (int ch = 0; ch < b.channels; ch++) {
      uint32_t phc = phase;
      double phd = phase_d;
      if (b.channels > 1) {
        int64_t prod = (int64_t)sc.chan_phase[ch] * r.sin_look;
        phc = (uint32_t)((phase + (uint64_t)((prod + 128) >> 8)) & 0xffffff);
        phd += (sc.chan_phase[ch] / 32768.0) * (r.sin_look / 131072.0);
      }
      cordic((uint32_t)a, (0x1000000u - phc) & 0xffffff, c.re[ch], c.im[ch]);
      c.ref_re[ch] = amp * std::cos(2.0 * M_PI * phd);
      c.ref_im[ch] = -amp * std::sin(2.0 * M_PI * phd);
    }
    return c;
  }
};

}  // namespace amp_model
