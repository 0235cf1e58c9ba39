// =============================================================================
// model_check.cpp : hand-worked cases for the reference model
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <set>
#include <string>

#include "prt_clutter.h"
#include "prt_cw.h"
#include "prt_rotator.h"
#include "prt_desc.h"
#include "prt_sample.h"
#include "prt_scene.h"
#include "prt_scene_bt.h"
#include "prt_scene_double.h"
#include "prt_trigger.h"

using namespace prt;

namespace {

int failures = 0;

void expect(bool condition, const std::string& what) {
  if (!condition) {
    ++failures;
    std::printf("FAIL %s\n", what.c_str());
  }
}

// =============================================================================
// CRC and descriptor
// =============================================================================

void check_crc() {
  const char* text = "123456789";
  expect(crc32(reinterpret_cast<const uint8_t*>(text), std::strlen(text)) == 0xCBF43926u, "CRC-32 check value");
  uint32_t part = crc32(reinterpret_cast<const uint8_t*>(text), 4);
  expect(crc32(reinterpret_cast<const uint8_t*>(text) + 4, 5, part) == 0xCBF43926u, "CRC-32 in two parts");
}

Scene base_scene() {
  Scene s;
  s.scene_id = 0x1234;
  s.pri = 3840;
  s.cpi_len = 8;
  s.gate_width = 256;
  s.targets = 1;
  s.target[0].scatterers = 1;
  s.target[0].x = int64_t(1000) << 20;
  s.target[0].vx = -12345;
  s.scat[0].paths = 2;
  s.scat[0].offset_y = -77;
  s.path_extra[1] = 99999;
  s.platform_y = -(int64_t(5) << 20);
  s.chan_phase[2] = -300;
  s.clutter_a1 = -1000;
  return s;
}

void check_descriptor() {
  Scene s = base_scene();
  std::vector<uint8_t> bytes = encode(s);
  expect(bytes.size() == 25232, "descriptor size");
  Scene d = decode(bytes);
  expect(d.target[0].x == s.target[0].x && d.target[0].vx == s.target[0].vx, "target round trip");
  expect(d.scat[0].offset_y == -77 && d.path_extra[1] == 99999, "scatterer and path round trip");
  expect(d.platform_y == s.platform_y && d.chan_phase[2] == -300 && d.clutter_a1 == -1000, "header round trip");

  CheckContext idle;
  expect(check(bytes, idle) == REASON_OK, "good descriptor accepted");
  expect(check(encode(s, true), idle) == REASON_CRC, "CRC reject");

  CheckContext busy;
  busy.busy = true;
  busy.bus_error = true;
  expect(check(encode(s, true), busy) == REASON_BUSY, "BUSY before BUS and CRC");
  CheckContext bus;
  bus.bus_error = true;
  expect(check(encode(s, true), bus) == REASON_BUS, "BUS before CRC");

  Scene r = s;
  r.early = 385;
  expect(check(encode(r), idle) == REASON_RANGE, "early window past 384 is RANGE");
  r = s;
  r.magic = 0;
  expect(check(encode(r), idle) == REASON_RANGE, "wrong magic is RANGE");

  // B against its own PRI: 2,000 + 2,048 + 64 > 3,840
  Scene b = s;
  b.gate_width = 2000;
  CheckContext with_a;
  with_a.scene_active = true;
  with_a.active = s;
  with_a.active.pri = 38400;
  expect(check(encode(b), with_a) == REASON_WINDOW, "WINDOW uses the new PRI_min");

  // Window limit exactly met
  Scene edge = s;
  edge.early = 0;
  edge.gate_delay = 0;
  edge.gate_width = 3840 - 2048 - 64;
  expect(check(encode(edge), idle) == REASON_OK, "WINDOW limit met");
  edge.gate_width += 1;
  expect(check(encode(edge), idle) == REASON_WINDOW, "WINDOW limit exceeded by one");

  // Step: active A with D = 16,384 at PRI 38,400, new scene at D = 0
  Scene a = s;
  a.pri = 20000;
  a.coarse_delay = 16384;
  a.gate_width = 2000;
  Scene n = s;
  n.coarse_delay = 0;
  CheckContext running;
  running.scene_active = true;
  running.active = a;
  expect(check(encode(n), running) == REASON_STEP, "STEP against the active scene");
  running.activates_at_once = true;
  expect(check(encode(n), running) == REASON_OK, "STEP skipped when active at once");
}

// =============================================================================
// Trigger decisions
// =============================================================================

std::vector<uint8_t> pulses_at(const std::vector<int64_t>& rises, int width, int64_t length) {
  std::vector<uint8_t> v(size_t(length), 0);
  for (int64_t r : rises) {
    for (int64_t i = r; i < r + width && i < length; ++i) v[size_t(i)] = 1;
  }
  return v;
}

void check_triggers() {
  TriggerConfig config;
  config.pri = 4000;
  config.early = 8;
  config.late = 4;
  config.glitch_len = 4;
  config.missing_limit = 3;
  config.cpi_len = 4;

  // Jitter of one clock either way logs nothing
  std::vector<int64_t> rises;
  int64_t t = 100;
  for (int k = 0; k < 12; ++k) {
    rises.push_back(t);
    t += 4000 + ((k % 2) ? 1 : -1);
  }
  TriggerResult jitter = decide_triggers(pulses_at(rises, 20, t), config);
  expect(jitter.faults.empty(), "jittered triggers log nothing");
  expect(jitter.pulses.size() == 12, "jittered triggers give 12 pulses");

  // A glitch, an early trigger and a missing trigger in one CPI
  std::vector<uint8_t> v = pulses_at({100, 4100, 8100, 16100}, 20, 20000);
  for (int i = 2000; i < 2002; ++i) v[i] = 1;
  for (int i = 12000; i < 12020; ++i) v[i] = 1;
  TriggerResult mixed = decide_triggers(v, config);
  int glitch = 0;
  int early = 0;
  int missing = 0;
  for (const TriggerFault& f : mixed.faults) {
    if (f.entry.code == LOG_GLITCH) ++glitch;
    if (f.entry.code == LOG_EARLY) ++early;
    if (f.entry.code == LOG_MISSING) ++missing;
  }
  expect(mixed.faults.size() == 3 && glitch == 1 && early == 1 && missing == 1, "one glitch, early and missing");
  expect(mixed.pulses.size() == 5 && mixed.pulses[3].ref == 12100 && !mixed.pulses[3].triggered,
         "flywheel pulse at the predicted clock");
  expect(mixed.pulses[4].cpi_first && mixed.pulses[4].pulse == 4, "CPI numbering");

  // Missing limit loses lock
  TriggerResult lost = decide_triggers(pulses_at({100}, 20, 20000), config);
  expect(lost.lock_lost == 1 && lost.missing == 2 && lost.pulses.size() == 3, "lock lost at the third missing");
  expect(lost.faults.back().entry.code == LOG_LOCK_LOST && lost.faults.back().entry.info == 3 &&
             lost.faults.back().entry.pulse == 2,
         "lock lost entry");

  // Lock lost after the last pulse of a CPI breaks that CPI, not the next
  TriggerConfig boundary = config;
  boundary.missing_limit = 1;
  TriggerResult closed = decide_triggers(pulses_at({100, 4100, 8100, 12100}, 20, 20000), boundary);
  expect(closed.lock_lost == 1 && closed.pulses.size() == 4 && closed.broken_cpis == std::vector<uint32_t>{0},
         "lock lost at a CPI boundary breaks the CPI of the last pulse");
}

// =============================================================================
// Sample path
// =============================================================================

void check_sample_path(Build build) {
  const int spc = samples_per_clock(build);
  std::vector<AdcGroup> input(6000);
  for (size_t n = 0; n < input.size(); ++n) {
    for (int l = 0; l < kLanes; ++l) {
      input[n].lane[l].re = int16_t((n * 37 + l * 11) % 2001 - 1000);
      input[n].lane[l].im = int16_t((n * 53 + l * 7) % 1999 - 999);
    }
  }
  input[1010].valid = 0x5;

  PulsePlay p;
  p.pulse = 7;
  p.cpi_first = true;
  p.gate_start = 1000;
  p.gate_width = 100;
  p.coarse = 300;
  p.gain.shift = 17;
  p.gain.fine = 0x8000;
  p.set.present = true;
  p.set.slot[0].valid = true;
  p.set.slot[0].delay = 0;
  for (int c = 0; c < kMaxChannels; ++c) p.set.slot[0].w0[c] = {1 << 16, 0};
  p.set.slot[1].valid = true;
  p.set.slot[1].delay = 9;
  for (int c = 0; c < kMaxChannels; ++c) p.set.slot[1].w1[c] = {0, -(1 << 15)};

  SamplePathConfig config;
  config.build = build;
  SamplePathResult r = run_sample_path(input, {p}, config);
  int64_t marker = 1000 + 300 + kLatencyClocks;
  expect(r.out[size_t(marker)].pulse_marker && r.out[size_t(marker)].cpi_marker, "marker clock");
  expect(r.out[size_t(marker - 1)].lane[0] == Cplx16{}, "zero before the marker");

  // First gated group at d = 0: half of the input, rounded half up
  const AdcGroup& g = input[1000];
  int64_t expected_re = (int64_t(g.lane[1].re) * 65536 * 32768 + (int64_t(1) << 31)) >> 32;
  expect(r.out[size_t(marker)].lane[1].re == expected_re, "half gain at d = 0");

  // Invalid lanes counted as gaps
  expect(r.pulse_counts[7].gaps == (build == Build::W ? 4 : 2), "gap count");
  expect(r.pulse_counts[7].lane_mismatch == (build == Build::W ? 1 : 0), "lane mismatch count");

  // Tap at d = 9 with W1 = -j/4 reaches the sample 10 samples back
  int64_t sample = int64_t(1050 - 1000) * spc;
  int64_t m = marker + sample / spc;
  int lane = build == Build::W ? int(sample % 4) : 0;
  int64_t src = sample - 10;
  int64_t src_clock = 1000 + src / spc;
  int src_lane = build == Build::W ? int(src % 4) : 0;
  const Cplx16 x0 = input[size_t(1000 + sample / spc)].lane[lane];
  const Cplx16 x1 = input[size_t(src_clock)].lane[src_lane];
  int64_t tree_re = int64_t(x0.re) * 65536 + int64_t(x1.im) * 32768;
  int64_t tree_im = int64_t(x0.im) * 65536 - int64_t(x1.re) * 32768;
  bool sat = false;
  expect(r.out[size_t(m)].lane[lane].re == agc_output(tree_re, p.gain, &sat), "two taps, I");
  expect(r.out[size_t(m)].lane[lane].im == agc_output(tree_im, p.gain, &sat), "two taps, Q");
}

void check_agc() {
  bool sat = false;
  Gain unity{17, 0x8000};
  expect(agc_output(int64_t(1000) << 17, unity, &sat) == 1000 && !sat, "unity gain");
  expect(agc_output(int64_t(1) << 40, unity, &sat) == 32767 && sat, "positive saturation");
  expect(agc_output(-(int64_t(1) << 40), unity, &sat) == -32768 && sat, "negative saturation");
  expect(agc_output(-(int64_t(3) << 16), unity, &sat) == -1, "round half up of -1.5");
  Gain big{0, 0xFFFF};
  expect(agc_output((int64_t(1) << 40) - 1, big, &sat) == 32767 && sat, "widest product saturates");
}

// =============================================================================
// Grouping
// =============================================================================

void check_grouping() {
  std::vector<ContribWord> words;
  for (int i = 0; i < 33; ++i) {
    ContribWord w;
    w.delay_int = uint32_t(100 + i);
    w.delay_frac = 0x4000;
    w.re[0] = 1000;
    w.im[0] = -1000;
    words.push_back(w);
  }
  words.push_back(words[5]);
  SetHeaderCounts counts;
  CoefSet set = group_words(words, Build::W, &counts);
  expect(counts.contributions == 34 && counts.dropped == 1, "33 distinct delays drop one");
  expect(counts.dropped_power == uint64_t((2000000) >> 12), "dropped power");
  // a = 1000, w0 = 49,152: r0 = floor((49,152,000 + 2,048) / 4,096) = 12,000
  expect(set.slot[0].w0[0].re == 750 && set.slot[0].w1[0].re == 250, "weights of one contribution");
  expect(set.slot[5].w0[0].re == 1500 && set.slot[5].w0[0].im == -1500, "two contributions in one slot");
  expect(!set.slot[31].valid || set.slot[31].delay == 131, "slots in arrival order");

  // Full scale into one slot saturates
  std::vector<ContribWord> loud(4);
  for (ContribWord& w : loud) {
    w.delay_int = 7;
    w.re[0] = 131071;
  }
  set = group_words(loud, Build::W, &counts);
  expect(set.slot[0].w0[0].re == 131071 && counts.coef_saturations == 1, "coefficient saturation");
}

// =============================================================================
// Automatic gain
// =============================================================================

void check_agc_update() {
  // P = 2^20: k = 20, i = 0, Y0 = 65,027, R = 65,532, Q = 2^14 R, q = 29
  Gain g = agc_update(uint64_t(1) << 20, 0x4000, Gain{17, 0x8000});
  expect(g.shift == 7 && g.fine == 65532, "gain update of P = 2^20");
  g = agc_update(0, 0x4000, Gain{9, 0x1234});
  expect(g.shift == 9 && g.fine == 0x1234, "P = 0 keeps the gain");
  g = agc_update(1, 0x7FFF, Gain{});
  expect(g.shift == 0 && g.fine == 65535, "largest gain below shift 0");

  // Outside the clamps the peak lands just below the target
  std::mt19937_64 rng(5);
  int misses = 0;
  for (int n = 0; n < 20000; ++n) {
    int bits = int(rng() % 40) + 1;
    uint64_t peak = (rng() & ((uint64_t(1) << bits) - 1)) | (uint64_t(1) << (bits - 1));
    uint32_t target = uint32_t(rng() % 0x7FFF) + 1;
    g = agc_update(peak, target, Gain{});
    if (g.shift == 0 || g.shift == 40) continue;
    unsigned __int128 y = ((unsigned __int128)peak * g.fine) >> (15 + g.shift);
    if (y > target || double(y) < target * (1.0 - 1.0 / 4096.0) - 1.0) ++misses;
  }
  expect(misses == 0, "automatic gain puts the peak just below the target");
}

// =============================================================================
// Gaussian source
// =============================================================================

void check_gauss() {
  const auto& radius = gauss_radius_table();
  const auto& cosine = gauss_cos_table();
  expect(radius[512] == 39769, "RADIUS[512]");
  expect(cosine[0] == 32768, "COS[0]");
  double second = 0.0;
  for (uint32_t u = 0; u < 65536u; ++u) {
    int zeros = 0;
    while (zeros < 16 && !((u << zeros) & 0x8000u)) ++zeros;
    int index = 32 * zeros + int((((u << zeros) & 0xFFFFu) >> 10) & 31u);
    second += double(radius[size_t(index)]) * radius[size_t(index)];
  }
  second /= 65536.0 * 67108864.0;
  expect(std::fabs(second - 1.99998) < 5e-6, "mean of R^2");

  // Draws of one seed: unit variance in 2^-12 and within 19,885
  GaussSource source;
  source.load(0x1234, GAUSS_NOISE_0);
  double power = 0.0;
  int32_t peak = 0;
  const int draws = 100000;
  for (int n = 0; n < draws; ++n) {
    std::complex<int32_t> v = source.draw();
    power += double(v.real()) * v.real() + double(v.imag()) * v.imag();
    peak = std::max({peak, std::abs(v.real()), std::abs(v.imag())});
  }
  power /= 2.0 * draws * 4096.0 * 4096.0;
  expect(std::fabs(power - 1.0) < 0.02, "Gaussian draw variance");
  expect(peak <= 19885, "Gaussian draw bound");
}

// =============================================================================
// Amplitude chain
// =============================================================================

void check_amplitude_pairs() {
  auto same = [](const AmpPair& pair, uint32_t mantissa, int exponent) {
    return pair.mantissa == mantissa && pair.exponent == exponent;
  };
  expect(same(amp_pair(1, 0), 1u << 23, -23), "pair of 1");
  expect(same(amp_pair(65535, 16), 16776960, -24), "pair of the largest 16-bit fraction");
  expect(same(amp_pair(0x1FFFFFF, 0), 0xFFFFFF, 1), "pair truncated to 24 bits");
  expect(amp_pair(0, 5).mantissa == 0, "pair of zero");
  expect(same(amp_product(amp_pair(1, 0), amp_pair(1, 0)), 1u << 23, -23), "product of ones");
  expect(same(amp_product(amp_pair(0xFFFFFF, 0), amp_pair(0xFFFFFF, 0)), 16777214, 24), "product truncated");
  expect(amp_product(amp_pair(0, 0), amp_pair(3, 0)).mantissa == 0, "product with a zero pair");

  // Final rounding is half up, and limited to 79,593
  AmpPair one = amp_pair(1, 0);
  expect(amp_round(one, 16) == 65536, "round of 2^16");
  expect(amp_round(one, 17) == 79593, "limit at 2^17");
  expect(amp_round(AmpPair{0x800040, -7}, 0) == 65537, "half rounds up");
  expect(amp_round(AmpPair{0x80003F, -7}, 0) == 65536, "below half rounds down");
  expect(amp_round(AmpPair{0xFFFFFF, -24}, 0) == 1, "smallest shift that can give 1");
  expect(amp_round(AmpPair{0xFFFFFF, -25}, 0) == 0, "shift of 25 gives 0");
  expect(amp_round(AmpPair{}, 60) == 0, "zero pair gives 0");
}

// Every path amplitude against the exact product, over the full factor ranges
void check_amplitude_bound() {
  std::mt19937_64 rng(7);
  auto spread = [&](double low, double high) {
    return std::exp(std::uniform_real_distribution<double>(std::log(low), std::log(high))(rng));
  };
  auto pick = [&](uint64_t low, uint64_t high) { return std::uniform_int_distribution<uint64_t>(low, high)(rng); };
  const long double tolerance = 1e-9L;
  const long double truncation = 13.0L / 8388608.0L;
  int inside = 0;
  int outside = 0;

  for (int round = 0; round < 256; ++round) {
    Scene scene;
    scene.amp_scale = uint32_t(spread(1.0, 65535.0));
    scene.path_ratio = round % 8 == 0 ? uint32_t(pick(0, 65535)) : uint32_t(spread(1.0, 65535.0));
    scene.swerling_seed = uint32_t(rng());
    for (auto& entry : scene.antenna) entry = uint16_t(pick(0, 3) == 0 ? pick(0, 255) : pick(0, 65535));
    for (auto& extra : scene.path_extra) extra = uint32_t(pick(0, 3) == 0 ? 0 : spread(1.0, 4294967295.0));

    std::vector<ScatRecord> records;
    for (int t = 0; t < kMaxTargets; ++t) {
      ScatRecord r;
      r.target = t;
      r.scatterer = int(pick(0, 3));
      r.paths = kMaxPaths;
      r.range = uint64_t(spread(1.0, 8589934591.0));
      // Look angles near the aspect zero half of the time
      uint64_t zero = pick(0, 1) ? 16384 : 49152;
      r.look_angle = pick(0, 1) ? uint32_t(pick(0, 65535)) : uint32_t(zero + pick(0, 1200) - 600);
      r.rcs_amp = uint32_t(spread(1.0, 65535.0));
      r.swerling = pick(0, 1);
      records.push_back(r);
    }

    SceneBitTrue model(Build::W);
    PulseCommand command;
    command.cpi_first = true;
    command.scene_first = true;
    std::vector<BtContribution> paths = model.amplitude(scene, command, records);
    expect(paths.size() == records.size() * kMaxPaths, "one amplitude per path");

    for (const BtContribution& b : paths) {
      const ScatRecord& r = records[size_t(b.target)];
      uint32_t y = 0;
      int lead = 0;
      range_reciprocal(b.path_range, &y, &lead);
      long double w = r.swerling ? model.swerling_factor(r.target) : 16384;
      long double exact = scene.amp_scale * (antenna_sum(scene, r.look_angle) / 16777216.0L) *
                          (aspect_sum(r.look_angle) / 4194304.0L) * (r.rcs_amp / 65536.0L) * (w / 16384.0L) *
                          std::pow(scene.path_ratio / 65536.0L, b.path) * (long double)(uint64_t(y) * y) /
                          17179869184.0L * std::ldexp(1.0L, 67 - 2 * lead);
      long double low = std::floor(exact * (1.0L - truncation) + 0.5L - tolerance);
      long double high = std::floor(exact + 0.5L + tolerance);
      long double limit = 79593.0L;
      bool ok = b.amplitude >= std::min(low, limit) && b.amplitude <= std::min(high, limit);
      if (!ok && failures < 10) {
        std::printf("  amplitude %u, exact %.6Lf, range %llu, angle %u, path %d\n", b.amplitude, exact,
                    (unsigned long long)b.path_range, r.look_angle, b.path);
      }
      expect(ok, "amplitude within the truncation bound of the exact product");
      if (b.amplitude > 0 && b.amplitude < 79593) {
        ++inside;
      } else {
        ++outside;
      }
    }
  }
  expect(inside > 20000, "amplitude bound exercised below the limit");
  std::printf("amplitude bound: %d paths below the limit, %d at 0 or the limit\n", inside, outside);
}


// =============================================================================
// Intra-pulse Doppler
// =============================================================================

Slot still_slot(Coef w0, Coef w1) {
  Slot s;
  s.valid = true;
  s.w0[0] = w0;
  s.w1[0] = w1;
  return s;
}

bool same(const Coef& a, int32_t re, int32_t im) { return a.re == re && a.im == im; }

void check_rotator() {
  // Zero phase returns W0 and W1 exactly, also at the largest local time
  Slot s = still_slot({1000, -2000}, {131071, -131072});
  RotatedSlot r = rotate_slot(s, kLocalTimeMax, 0, Build::W);
  expect(same(r.w0[0], 1000, -2000) && same(r.w1[0], 131071, -131072) && r.saturations == 0,
         "rotator: zero rate returns W0 and W1");
  s.beta_ref = 123456;
  r = rotate_slot(s, 0, 0, Build::W);
  expect(same(r.w0[0], 1000, -2000) && same(r.w1[0], 131071, -131072), "rotator: m2 = 0 returns W0 and W1");

  // Quarter turn: beta_ref * m2 = 2^33 gives theta = 2^22, and W * (-j)
  RotatorPhase p = rotator_phase(1 << 16, 1 << 17);
  expect(p.theta == (1u << 22) && p.cos == 0 && p.sin == (1 << 20), "rotator: quarter turn phase");
  s.beta_ref = 1 << 16;
  r = rotate_slot(s, 1 << 17, 0, Build::W);
  expect(same(r.w0[0], -2000, -1000) && same(r.w1[0], -131072, -131071) && r.saturations == 0,
         "rotator: quarter turn coefficients");

  // Table step: theta = 4,096 lies a quarter entry past CT[0], so e = 6,588,400
  // and sin = round(2^20 * e / 2^32) = 1,608
  p = rotator_phase(64, 131072);
  expect(p.theta == 4096 && p.cos == (1 << 20) && p.sin == 1608, "rotator: first-order table step");
  expect(rotator_cos_table(256) == 0 && rotator_sin_table(256) == (1 << 20) && rotator_cos_table(128) == 741455,
         "rotator: table entries");

  // Negative rate: theta wraps to 2^24 - 1, which rounds to entry 0
  p = rotator_phase(-1, 2048);
  expect(p.theta == 0xFFFFFFu && p.cos == (1 << 20) && p.sin == 0, "rotator: negative rate wraps");

  // Delay moment: m = 1 sample and C = 2^24 move 2 LSB from W0 to W1
  s = still_slot({100, 0}, {50, 0});
  s.c[0].re = 1 << 24;
  r = rotate_slot(s, 2, 0, Build::W);
  expect(same(r.w0[0], 98, 0) && same(r.w1[0], 52, 0), "rotator: delay moment");

  // The moment time runs from the tap's origin r: 0 from the load, and a
  // pulsed m2 clamped to 0 gives t2 = 0 whatever r is
  expect(moment_time(2, 0, true) == 2 && moment_time(100, 96, true) == 4 && moment_time(0, -6, true) == 0 &&
             moment_time(0, -6, false) == 6 && moment_time(-40, 8, false) == -48,
         "rotator: moment time from the origin");
  r = rotate_slot(s, 2, 30000, Build::W);
  expect(same(r.w0[0], 98, 0) && same(r.w1[0], 52, 0), "rotator: no middle reference");

  // Phase moment: m = 2,048 and B0 = 2^28 give -j * 2*pi*m*B0 = -j * 1,608.5 LSB
  s = still_slot({0, 0}, {0, 0});
  s.b0[0].re = 1 << 28;
  expect(rotator_time_factor(4096) == 205887, "rotator: time factor");
  r = rotate_slot(s, 4096, 0, Build::W);
  expect(same(r.w0[0], 0, -1608) && same(r.w1[0], 0, 0), "rotator: phase moment");

  // Saturation: 45 degrees of a full-scale corner, and clamp24 before clamp18
  s = still_slot({131071, 131071}, {0, 0});
  s.beta_ref = 1 << 15;
  r = rotate_slot(s, 1 << 17, 0, Build::W);
  expect(same(r.w0[0], 131071, 0) && r.saturations == 1, "rotator: clamp18 at 45 degrees");
  s = still_slot({131071, 0}, {0, 0});
  s.c[0].re = -(int64_t(1) << 31);
  r = rotate_slot(s, kLocalTimeMax, 0, Build::W);
  expect(same(r.w0[0], 131071, 0) && same(r.w1[0], -131072, 0) && r.saturations == 2,
         "rotator: W0.re and W1.re clamped at both stages count once each");

  // B0.im at full scale moves P0.re alone: pB0.im is about 2.6e7, so clamp24
  // and then clamp18 change W0.re, which counts one saturation
  s = still_slot({0, 0}, {0, 0});
  s.b0[0].im = 2147483647;
  r = rotate_slot(s, kLocalTimeMax, 0, Build::W);
  expect(same(r.w0[0], 131071, 0) && same(r.w1[0], 0, 0) && r.saturations == 1,
         "rotator: one component clamped at both stages counts 1");

  // Segments: the first segment of a tap with q > 0 is cut short by the marker
  expect(segment_start(0, 0) == 0 && segment_start(0, 1) == -1 && segment_start(5, 1) == 3 &&
             segment_start(0, 3) == -3 && segment_start(70000, 0) == 65532,
         "rotator: segment starts");
  expect(segment_time(0, 0, Build::W) == 15 && segment_time(-1, 0, Build::W) == 7 &&
             segment_time(-3, 0, Build::W) == 0 && segment_time(0, 100, Build::W) == 0 &&
             segment_time(8, 3, Build::M) == 13 && segment_time(65532, 0, Build::W) == 524271,
         "rotator: local time and its clamp at 0");

  // Pulse count: C = -2^31 at d = 0 in W and a gate of 2,048 clocks give
  // m2 = t2 = 32j + 15 for j = 0 to 511 and mC = -2,048*t2, so W0.re =
  // 128*t2 clamps for t2 >= 1,024 and W1.re = -128*t2 for t2 >= 1,025,
  // j = 32 to 511 for both, 480 segments each
  CoefSet set;
  set.present = true;
  set.slot[0] = still_slot({0, 0}, {0, 0});
  set.slot[0].crossing = kCrossNone;
  set.slot[0].c[0].re = -(int64_t(1) << 31);
  expect(rotator_saturations(set, 2048, Build::W) == 960, "rotator: saturations of one pulse");
  set.slot[0].c[0].re = 0;
  set.slot[0].w0[0] = {131071, -131072};
  expect(!set.slot[0].moving() && rotator_saturations(set, 2048, Build::W) == 0,
         "rotator: a still set never saturates");

  // Gate edge: segment a of a tap at d counts while 2Sa + 4S - 1 - 2d < 2SG
  expect(segment_counted(2044, 0, 2048, Build::W) && !segment_counted(2048, 0, 2048, Build::W) &&
             segment_counted(4092, 8190, 2048, Build::W) && !segment_counted(4096, 8190, 2048, Build::W) &&
             segment_counted(-1, 0, 1, Build::W) && !segment_counted(0, 0, 1, Build::W) &&
             segment_counted(-1, 0, 1, Build::M) && !segment_counted(0, 0, 1, Build::M) &&
             segment_counted(2045, 2046, 1, Build::M) && !segment_counted(2046, 2046, 1, Build::M),
         "rotator: counted segments end with the gate");

  // Largest delay in W: W1 = (131,000, 0) and C = 3,100,000 clamp W1.re for
  // t2 >= 387. Segment 4j has m2 = t2 = 32j - 16,365 from j = 512 on, so
  // W1.re clamps from j = 524. A gate of 2,048 clocks counts up to j =
  // 1,023 (500 segments), one of 30,000 clocks up to j = 8,011 (7,488).
  set.slot[0] = still_slot({72, 0}, {131000, 0});
  set.slot[0].crossing = kCrossNone;
  set.slot[0].delay = 8190;
  set.slot[0].c[0].re = 3100000;
  expect(rotator_saturations(set, 1, Build::W) == 0 && rotator_saturations(set, 2048, Build::W) == 500 &&
             rotator_saturations(set, 30000, Build::W) == 7488,
         "rotator: late saturations of the largest delay in a long gate");

  // Report cut short by the next load, D clocks after the pulse's own: the
  // results written up to that load are segments a <= D - 14. The slot of
  // the pulse count above sits on tap 0 (a = 4j, clamping for j = 32 to 511)
  // and tap 3 (a = 4j - 3, m2 = 32j - 9, clamping for j = 33 to 512), 1,920
  // components in all.
  set.slot[0] = still_slot({0, 0}, {0, 0});
  set.slot[0].crossing = kCrossNone;
  set.slot[0].c[0].re = -(int64_t(1) << 31);
  set.slot[3] = set.slot[0];
  const int full = rotator_saturations(set, 2048, Build::W);
  expect(full == 1920, "rotator cut: whole pulse on taps 0 and 3");
  expect(rotator_saturations(set, 2048, Build::W, 32) == 0 && rotator_saturations(set, 2048, Build::W, 141) == 0 &&
             rotator_saturations(set, 2048, Build::W, 142) == 2 &&
             rotator_saturations(set, 2048, Build::W, 146) == 6 &&
             rotator_saturations(set, 2048, Build::W, 1014) == 874,
         "rotator cut: segments written up to the next load");
  expect(rotator_saturations(set, 2048, Build::W, 2057) == 1916 &&
             rotator_saturations(set, 2048, Build::W, 2058) == 1918 &&
             rotator_saturations(set, 2048, Build::W, 2061) == full,
         "rotator cut: the last counted segments of each phase");

  // The full report of a gate of 2,048 clocks is due at D = G + 2,061, so a
  // next load at or after it cuts nothing
  expect(rotator_saturations(set, 2048, Build::W, 2048 + 2061) == full &&
             rotator_saturations(set, 2048, Build::W, 2048 + 2062) == full &&
             rotator_saturations(set, 2048, Build::W, 40000) == full,
         "rotator cut: a next load after the full report");

  // In M, m2 = t2 = 8j + 3 on tap 0 clamps both components from j = 128 to
  // 511, so a load at 526 (segments up to j = 128) cuts the count to 2. The
  // largest delay in W clamps W1.re from j = 524 on.
  set.slot[3] = Slot{};
  expect(rotator_saturations(set, 2048, Build::M) == 768 && rotator_saturations(set, 2048, Build::M, 525) == 0 &&
             rotator_saturations(set, 2048, Build::M, 526) == 2 &&
             rotator_saturations(set, 2048, Build::M, 1038) == 258,
         "rotator cut: build M");
  set.slot[0] = still_slot({72, 0}, {131000, 0});
  set.slot[0].crossing = kCrossNone;
  set.slot[0].delay = 8190;
  set.slot[0].c[0].re = 3100000;
  expect(rotator_saturations(set, 30000, Build::W, 4110) == 501 &&
             rotator_saturations(set, 30000, Build::W, 32057) == 7487 &&
             rotator_saturations(set, 30000, Build::W, 32058) == 7488,
         "rotator cut: late saturations of the largest delay");

  expect(record_coef_saturations({65535}, {1}) == 65535 && record_coef_saturations({2, 0}, {3}) == 5 &&
             coef_sat_events({0, 3}, {0, 5}) == 2,
         "rotator: record and counter sums");
}

void check_rates() {
  // Range rate: 1,000 LSB closing along y with cos_look at full scale
  expect(range_rate(0, 1000, 0, 0, 0, 131071) == 64000, "range rate: product and rounding");
  expect(range_rate(0, 0, 500, 0, -131071, 0) == 32000, "range rate: platform velocity enters negated");
  uint32_t angle = 0;
  int32_t sine = 0, cosine = 0;
  look_angle(0, int64_t(1000) << 20, &angle, &sine, &cosine);
  expect(std::abs(cosine - 131071) <= 2 && std::abs(sine) <= 2, "range rate: CORDIC cosine on the y axis");
  look_angle(-(int64_t(1000) << 20), 0, &angle, &sine, &cosine);
  expect(std::abs(cosine) <= 2 && std::abs(sine + 131072) <= 2, "range rate: CORDIC cosine on the -x axis");

  // alpha and beta: one rounding, half up
  const uint64_t k = uint64_t(1) << 39;
  expect(delay_rate(k, 32, Build::W) == 1 && delay_rate(k, 16, Build::W) == 1 && delay_rate(k, -16, Build::W) == 0 &&
             delay_rate(k, -17, Build::W) == -1,
         "delay rate: rounding in W");
  expect(phase_rate(k, 16, Build::M) == 1 && phase_rate(k, -16, Build::M) == 0 && phase_rate(k, -17, Build::M) == -1 &&
             phase_rate(k, 64, Build::W) == 1,
         "phase rate: rounding in M and W");
}

void check_rate_bins() {
  int32_t edge = 0;
  uint32_t offset = 0;
  rate_bin(-1, 4, &edge, &offset);
  expect(edge == -16 && offset == 15, "rate bin: -1 at shift 4");
  rate_bin(-16, 4, &edge, &offset);
  expect(edge == -16 && offset == 0, "rate bin: -16 at shift 4");
  rate_bin(-17, 4, &edge, &offset);
  expect(edge == -32 && offset == 15, "rate bin: -17 at shift 4");
  rate_bin(17, 4, &edge, &offset);
  expect(edge == 16 && offset == 1, "rate bin: 17 at shift 4");
  rate_bin(-(1 << 27), 16, &edge, &offset);
  expect(edge == -(1 << 27) && offset == 0, "rate bin: most negative beta");
  rate_bin(-12345, 0, &edge, &offset);
  expect(edge == -12345 && offset == 0, "rate bin: shift 0 keeps the rate");

  // Keys: -1 and -16 share a bin at shift 4, 0 and -1 do not
  auto word = [](uint32_t delay, int32_t beta) {
    ContribWord w;
    w.delay_int = delay;
    w.re[0] = 1000;
    w.beta = beta;
    return w;
  };
  SetHeaderCounts counts;
  CoefSet set = group_words({word(10, -1), word(10, -16), word(10, 0), word(10, -1)}, Build::W, &counts, nullptr, 4);
  expect(set.slot[0].valid && set.slot[0].beta_ref == -16 && set.slot[1].valid && set.slot[1].beta_ref == 0 &&
             !set.slot[2].valid && set.slot[0].w0[0].re == 3000 && set.slot[1].w0[0].re == 1000,
         "rate bin: equal delays in different bins take different slots");
  // B0 of slot 0: two members at offset 15, r0 = 1000 * 16 = 16,000, each
  // (15 * 16,000 + 64) >>> 7 = 1,875
  expect(set.slot[0].b0[0].re == 3750 && set.slot[0].b1[0].re == 0 && set.slot[1].b0[0].re == 0,
         "rate bin: phase moment of the offsets");
}

void check_moments() {
  auto word = [](int32_t alpha, int32_t beta) {
    ContribWord w;
    w.delay_int = 7;
    w.re[0] = 131071;
    w.alpha = alpha;
    w.beta = beta;
    return w;
  };

  // alpha = -2^29 on a = 131,071 gives rC = -536,866,816 exactly; five clamp
  // C to -2^31, and W0 clamps as well
  SetHeaderCounts counts;
  std::vector<ContribWord> words(5, word(-(1 << 29), 0));
  CoefSet set = group_words(words, Build::W, &counts);
  expect(set.slot[0].c[0].re == -(int64_t(1) << 31) && set.slot[0].c[0].im == 0 && set.slot[0].w0[0].re == 131071 &&
             counts.coef_saturations == 2,
         "moments: C saturates at -2^31 and counts");
  words.assign(4, word(-(1 << 29), 0));
  set = group_words(words, Build::W, &counts);
  expect(set.slot[0].c[0].re == -2147467264 && counts.coef_saturations == 1, "moments: four members do not clamp C");
  expect(delay_moment_term(1 << 28, 131071) == 268433408, "moments: delay term");

  // Delta beta = 65,535 at shift 16 on r0 = 2,097,136 gives 1,073,717,248;
  // three members clamp B0
  expect(phase_moment_term(65535, 2097136) == 1073717248, "moments: phase term");
  words.assign(3, word(0, 65535));
  set = group_words(words, Build::W, &counts, nullptr, 16);
  expect(set.slot[0].beta_ref == 0 && set.slot[0].b0[0].re == 2147483647 && set.slot[0].b1[0].re == 0 &&
             counts.coef_saturations == 2,
         "moments: B0 saturates at 2^31 - 1");
}

void check_doppler_scene(Build build) {
  // Zero velocities with the feature on give the release set
  Scene s = base_scene();
  s.target[0].vx = 0;
  s.target[0].y = int64_t(300) << 20;
  s.k_delay = 704374636544ull >> (build == Build::W ? 0 : 2);
  s.k_phase = 286331153067ull;
  s.doppler_enable = true;
  s.rate_bin_shift = 3;
  SceneBitTrue on(build), off(build);
  PulseCommand command;
  command.scene_first = true;
  BtSet a = on.compute(s, command);
  s.doppler_enable = false;
  BtSet b = off.compute(s, command);
  bool equal = a.kept == b.kept && a.counts.coef_saturations == b.counts.coef_saturations;
  for (int t = 0; t < kTaps; ++t) {
    const Slot& x = a.set.slot[size_t(t)];
    const Slot& y = b.set.slot[size_t(t)];
    equal = equal && x.valid == y.valid && x.delay == y.delay && !x.moving() && !y.moving();
    for (int ch = 0; ch < kMaxChannels; ++ch) {
      equal = equal && same(x.w0[ch], y.w0[ch].re, y.w0[ch].im) && same(x.w1[ch], y.w1[ch].re, y.w1[ch].im);
    }
  }
  expect(equal && a.rotator_saturations == 0, "doppler: zero velocities give the release set");

  // A radial target: beta times the PRI in samples equals the phase step
  // between pulses, in double exactly and in the bit-true model within rounding
  s.doppler_enable = true;
  s.target[0].x = 0;
  s.target[0].y = int64_t(1000) << 20;
  s.target[0].vx = 0;
  s.target[0].vy = 143166;
  s.scat[0] = ScatRec{};
  s.scat[0].paths = 1;
  s.scat[0].rcs_amp = 65535;
  s.target[0].rcs_amp = 65535;
  s.platform_x = s.platform_y = 0;
  SwerlingRoots roots;
  roots.fill(1.0);
  std::vector<DoublePath> first = scene_paths_double(s, build, 0, roots);
  std::vector<DoublePath> second = scene_paths_double(s, build, 1, roots);
  const double pri_samples = double(s.pri) * samples_per_clock(build);
  double step = second[0].path.phase - first[0].path.phase;
  double slope = first[0].path.beta * pri_samples;
  expect(std::fabs(std::remainder(step - slope, 1.0)) < 1e-9, "doppler: double phase slope equals the pulse step");
  expect(std::fabs(first[0].range_rate - 50.0) < 0.001, "doppler: double range rate of a radial target");

  SceneBitTrue model(build);
  BtSet p0 = model.compute(s, command);
  PulseCommand next;
  next.pulse = 1;
  BtSet p1 = model.compute(s, next);
  double bt_step = std::ldexp(double((p1.contributions[0].phase - p0.contributions[0].phase) & 0xFFFFFF), -24);
  double bt_slope = std::ldexp(double(p0.contributions[0].word.beta), -34) * pri_samples;
  // The range word rounds to 2^-20 m, which moves each pulse's phase by up
  // to half an LSB of range
  const double range_lsb_turns = std::ldexp(double(s.k_phase), -52);
  std::printf("doppler %s: bit-true step %.9f, beta * PRI %.9f turn\n", build == Build::W ? "W" : "M", bt_step,
              bt_slope);
  expect(std::fabs(std::remainder(bt_step - bt_slope, 1.0)) < range_lsb_turns + std::ldexp(1.0, -20),
         "doppler: bit-true phase slope equals the pulse step");
  expect(std::fabs(std::ldexp(double(p0.contributions[0].word.beta), -34) - first[0].path.beta) <
             std::ldexp(1.0, -33),
         "doppler: bit-true beta within its rounding of the double value");
}

void check_doppler_descriptor() {
  Scene s = base_scene();
  s.doppler_enable = true;
  s.rate_bin_shift = 16;
  std::vector<uint8_t> bytes = encode(s);
  expect(bytes[6 * kBeatBytes + 8] == 1 && bytes[6 * kBeatBytes + 9] == 16, "descriptor: doppler fields in beat 6");
  Scene d = decode(bytes);
  expect(d.doppler_enable && d.rate_bin_shift == 16, "descriptor: doppler fields decode");
  CheckContext context;
  expect(check(bytes, context) == REASON_OK, "descriptor: shift 16 accepted");
  s.rate_bin_shift = 17;
  expect(check(encode(s), context) == REASON_RANGE, "descriptor: shift 17 is RANGE");
}

// =============================================================================
// Integer-delay steps
// =============================================================================

void check_crossing() {
  // Reciprocal of |alpha| = 5*2^24 + 2^16: L = 26, i = 64, rho = 256, and
  // y = TR[64] - (((TR[64] - TR[65])*256 + 2^9) >> 10) = 104,858 - 82
  uint32_t y = 0;
  int lead = 0;
  const int32_t alpha = 5 * (1 << 24) + (1 << 16);
  range_reciprocal(uint64_t(alpha), &y, &lead);
  expect(y == 104776 && lead == 26, "crossing: reciprocal of |alpha|");

  // f = 0x6000 moving up: dist = 40,960 and mc = ((dist*y) << 7) >> 26 =
  // 8,185 samples, against 8,185.6 exactly
  KeyedDelay k = keyed_delay(8000, 0x6000, alpha, y, lead, 4 * 4096);
  expect(k.first_crossing == 8185 && k.crossing == 1 && k.delay == 8000 && k.fraction == 0x6000,
         "crossing: u = 16,185 rounds to instant 1");

  // u = mc + d0 rounds half up on 2^14: 8,191 gives 0, 8,192 gives 1
  k = keyed_delay(6, 0x6000, alpha, y, lead, 4 * 4096);
  expect(k.crossing == 0 && k.delay == 7 && k.fraction == 0x6000 - 65536, "crossing: u = 8,191 keys at d + 1");
  k = keyed_delay(7, 0x6000, alpha, y, lead, 4 * 4096);
  expect(k.crossing == 1 && k.delay == 7 && k.fraction == 0x6000, "crossing: u = 8,192 keys at d");

  // No crossing within the played samples P = S*N: mc = 8,185 in M
  k = keyed_delay(7, 0x6000, alpha, y, lead, 8185);
  expect(k.crossing == kCrossNone && k.delay == 7 && k.fraction == 0x6000, "crossing: mc = P does not cross");
  k = keyed_delay(7, 0x6000, alpha, y, lead, 8186);
  expect(k.crossing == 1, "crossing: mc = P - 1 crosses");

  // Moving down from f = 0x2000 at 2^26: y = 2^17, L = 26, dist = 8,192 and
  // mc = 2,048, so u = 3,048 keys at d - 1 with f + 2^16
  range_reciprocal(uint64_t(1) << 26, &y, &lead);
  expect(y == 131072 && lead == 26, "crossing: reciprocal of a power of two");
  k = keyed_delay(1000, 0x2000, -(1 << 26), y, lead, 4 * 4096);
  expect(k.first_crossing == 2048 && k.crossing == 0 && k.delay == 999 && k.fraction == 0x2000 + 65536,
         "crossing: keyed at d - 1 moving down");
  k = keyed_delay(0, 0x2000, -(1 << 26), y, lead, 4 * 4096);
  expect(k.delay == -1 && k.crossing == 0, "crossing: a key below 0 for the window check");

  // f = 0 moving down crosses at once, and f = 0 moving up after a whole
  // sample (mc = 2^16/4 = 16,384, so u = 16,484 is instant 1)
  k = keyed_delay(100, 0, -(1 << 26), y, lead, 4 * 4096);
  expect(k.first_crossing == 0 && k.crossing == 0 && k.delay == 99 && k.fraction == 65536,
         "crossing: f = 0 moving down");
  k = keyed_delay(100, 0, 1 << 26, y, lead, 4 * 8192);
  expect(k.first_crossing == 16384 && k.crossing == 1 && k.delay == 100 && k.fraction == 0,
         "crossing: f = 0 moving up");

  // The largest gate in W: alpha = 2^20 gives mc = 16*dist = 230,000 for
  // f = 51,161, and u = 238,000 rounds to 15, which is limited to 14
  range_reciprocal(uint64_t(1) << 20, &y, &lead);
  k = keyed_delay(8000, 51161, 1 << 20, y, lead, 4 * 65535);
  expect(k.first_crossing == 230000 && k.crossing == 14 && k.delay == 8000, "crossing: index limited to 14");

  // A slow rate saturates mc at 2^20 - 1, and alpha = 0 never crosses
  range_reciprocal(1, &y, &lead);
  k = keyed_delay(100, 0x8000, 1, y, lead, 4 * 38400);
  expect(k.first_crossing == (int64_t(1) << 20) - 1 && k.crossing == kCrossNone, "crossing: mc saturates");
  k = keyed_delay(100, 0x8000, 0, 0, 0, 4 * 38400);
  expect(k.crossing == kCrossNone && k.delay == 100 && k.fraction == 0x8000, "crossing: alpha = 0");
}

void check_step_keys() {
  auto word = [](uint32_t delay, int32_t fraction, int crossing, int32_t alpha) {
    ContribWord w;
    w.delay_int = delay;
    w.delay_frac = fraction;
    w.crossing = crossing;
    w.alpha = alpha;
    w.re[0] = 1000;
    return w;
  };

  // Keyed at d + 1 with f = 0xE000: w1 = -8,192 and w0 = 73,728, so
  // r0 = (1,000*73,728 + 2^11) >>> 12 = 18,000, r1 = -2,000, W0 = 1,125 and
  // W1 = (-2,000 + 8) >>> 4 = -125. Keyed at d - 1 the weights swap.
  SetHeaderCounts counts;
  CoefSet set = group_words({word(1001, 0xE000 - 65536, 0, 1 << 26), word(999, 0x2000 + 65536, 0, -(1 << 26))},
                            Build::W, &counts);
  expect(set.slot[0].w0[0].re == 1125 && set.slot[0].w1[0].re == -125 && set.slot[1].w0[0].re == -125 &&
             set.slot[1].w1[0].re == 1125 && counts.coef_saturations == 0,
         "keys: signed weights of members keyed at d + 1 and d - 1");

  // One delay and bin: different crossings, the two directions of one
  // crossing, and no crossing with either sign of alpha (direction 0)
  set = group_words({word(50, 100, 2, 300), word(50, 200, 3, 400), word(50, 300, 2, -500), word(50, 400, 2, 600),
                     word(50, 500, kCrossNone, -700), word(50, 600, kCrossNone, 800)},
                    Build::W, &counts);
  expect(set.slot[0].crossing == 2 && set.slot[0].alpha == 300 && set.slot[0].members == 2 &&
             set.slot[1].crossing == 3 && set.slot[1].members == 1 && set.slot[2].crossing == 2 &&
             set.slot[2].alpha == -500 && set.slot[2].members == 1 && set.slot[3].crossing == kCrossNone &&
             set.slot[3].alpha == -700 && set.slot[3].members == 2 && !set.slot[4].valid,
         "keys: crossing and direction split a delay");
  expect(set.slot[4].crossing == 0 && set.slot[4].alpha == 0 && set.slot[4].members == 0 && set.slot[4].delay == 0,
         "keys: a slot not taken is zero");

  // Members saturate at 4,095
  std::vector<ContribWord> many(4100, word(9, 0, kCrossNone, 0));
  set = group_words(many, Build::W, &counts);
  expect(set.slot[0].members == 4095, "keys: members saturate");
}

TapBase operand_base(int64_t w0_re, int64_t w0_im, int64_t w1_re, int64_t w1_im) {
  TapBase b;
  b.valid = true;
  b.delay = 500;
  b.w0[0] = {w0_re, w0_im};
  b.w1[0] = {w1_re, w1_im};
  return b;
}

bool coefficients(const RotatedSlot& r, int32_t w0_re, int32_t w0_im, int32_t w1_re, int32_t w1_im) {
  return same(r.w0[0], w0_re, w0_im) && same(r.w1[0], w1_re, w1_im);
}

bool operands_are(const TapBase& b, int64_t w0_re, int64_t w0_im, int64_t w1_re, int64_t w1_im) {
  return b.w0[0].re == w0_re && b.w0[0].im == w0_im && b.w1[0].re == w1_re && b.w1[0].im == w1_im;
}

void check_step_transform() {
  // P0 = (16,000, -3,200), P1 = (4,800, 800) with no moments and no phase:
  // Sum = (20,800, -2,400), and every result is P/16
  const TapBase base = operand_base(16000, -3200, 4800, 800);
  StepUpdate u = step_update(base, 1000, 1, 1, true, Build::W);
  expect(operands_are(u.next, 36800, -5600, -16000, 3200) && coefficients(u.coefficients, 2300, -350, -1000, 200) &&
             u.coefficients.saturations == 0 && u.next.delay == 501,
         "transform: k = 1 up is (2P0 + P1, -P0)");
  u = step_update(base, 1000, 1, -1, true, Build::W);
  expect(operands_are(u.next, -4800, -800, 25600, -1600) && coefficients(u.coefficients, -300, -50, 1600, -100) &&
             u.next.delay == 499,
         "transform: k = 1 down is (-P1, P0 + 2P1)");
  u = step_update(base, 1000, 3, 1, true, Build::W);
  expect(operands_are(u.next, 78400, -10400, -57600, 8000) && coefficients(u.coefficients, 4900, -650, -3600, 500) &&
             u.next.delay == 503,
         "transform: k = 3 up is (4P0 + 3P1, -3P0 - 2P1)");
  u = step_update(base, 1000, 3, -1, true, Build::W);
  expect(operands_are(u.next, -46400, 4000, 67200, -6400) && coefficients(u.coefficients, -2900, 250, 4200, -400) &&
             u.next.delay == 497,
         "transform: k = 3 down is (-2P0 - 3P1, 3P0 + 4P1)");

  // Three steps of one sample give the closed form of k = 3
  TapBase twice = step_update(step_update(base, 1000, 1, 1, true, Build::W).next, 1000, 1, 1, true, Build::W).next;
  twice.origin = 0;
  TapBase thrice = step_update(twice, 1000, 1, 1, true, Build::W).next;
  expect(operands_are(thrice, 78400, -10400, -57600, 8000), "transform: three single steps equal k = 3");

  // Phase moments transform alike: B0 = 1,000 and B1 = 3,000 step up to
  // 5,000 and -1,000, and C is kept
  TapBase moments = base;
  moments.b0[0] = {1000, -7};
  moments.b1[0] = {3000, 7};
  moments.c[0] = {123, -456};
  u = step_update(moments, 0, 1, 1, true, Build::W);
  expect(u.next.b0[0].re == 5000 && u.next.b0[0].im == -7 && u.next.b1[0].re == -1000 && u.next.b1[0].im == 7 &&
             u.next.c[0].re == 123 && u.next.c[0].im == -456,
         "transform: B0 and B1 step, C is kept");

  // Saturation: 2P0 + P1 = 17,000,000 clamps to 2^23 - 1 and then 2^17 - 1,
  // and -P0 clamps at clamp18, one count each. B0 + (B0 + B1) = 3*2^30
  // clamps to 2^31 - 1 and counts one more.
  TapBase big = operand_base(8000000, 0, 1000000, 0);
  big.b0[0] = {int64_t(1) << 30, 0};
  big.b1[0] = {int64_t(1) << 30, 0};
  u = step_update(big, 0, 1, 1, true, Build::W);
  expect(u.next.w0[0].re == 8388607 && u.next.w1[0].re == -8000000 && u.next.b0[0].re == 2147483647 &&
             u.next.b1[0].re == -(int64_t(1) << 30) && coefficients(u.coefficients, 131071, 0, -131072, 0) &&
             u.coefficients.saturations == 3,
         "transform: clamp24 of the transform and clamp32 of a moment count");
}

void check_rebase() {
  // Tap 1 (q = 1) at d = 1,000 in W with W0 = 10,000, W1 = 5,000 and
  // C = 2^20, so mC = t2. Crossing 1 and a small rate step it up by one at
  // instant 1, group 4,096 of a gate of 4,096 clocks, and instant 2 (8,192)
  // is skipped.
  CoefSet set;
  set.present = true;
  Slot& slot = set.slot[1];
  slot = still_slot({10000, 0}, {5000, 0});
  slot.delay = 1000;
  slot.c[0] = {1 << 20, 0};
  slot.crossing = 1;
  slot.alpha = 1 << 20;
  slot.members = 3;
  StepTiming timing;
  timing.played = 4096;
  StepPlan plan = step_plan(set, Build::W, timing);
  expect(plan.instants.size() == 1 && plan.instants[0] == 4096 && plan.taps[1].size() == 1 &&
             plan.taps[1][0].count == 1 && plan.taps[1][0].delay == 1001 && !plan.taps[1][0].off &&
             plan.turned_off == 0,
         "re-base: one step up at instant 1");

  // Segment 4,091 (m2 = 30,743): P0 = 129,257 and P1 = 110,743 play up to
  // group 4,095. The step segment 4,095 has m2_s = 30,775, P0 = 129,225,
  // P1 = 110,775, Sum = 240,000, so P0' = 369,225 and P1' = -129,225, which
  // play from group 4,096 with d = 1,001.
  TapPlayer player(slot, 1, plan.taps[1], timing, Build::W);
  TapPlayer::Play before = player.play(4091, 4091);
  TapPlayer::Play held = player.play(4095, 4095);
  TapPlayer::Play stepped = player.play(4095, 4096);
  TapPlayer::Play last = player.play(4095, 4098);
  expect(before.valid && before.delay == 1000 && coefficients(before.coefficients, 8079, 0, 6921, 0),
         "re-base: segment before the step");
  expect(held.delay == 1000 && coefficients(held.coefficients, 8079, 0, 6921, 0),
         "re-base: groups before the instant keep the previous value");
  expect(stepped.delay == 1001 && coefficients(stepped.coefficients, 23077, 0, -8077, 0) &&
             last.delay == 1001 && coefficients(last.coefficients, 23077, 0, -8077, 0),
         "re-base: the pending value plays from the instant with the new delay");

  // Origin r = 30,775 - 2 = 30,773. Segment 4,099 at d = 1,001 has m2 =
  // 30,805, so t2 = 32 = 2S*(4,099 - 4,095) and mC = 32.
  TapPlayer::Play next = player.play(4099, 4099);
  expect(next.delay == 1001 && coefficients(next.coefficients, 23075, 0, -8075, 0),
         "re-base: the next segment counts t2 from the step");
  RotatedSlot written;
  int delay = 0;
  expect(player.written(4095, &written, &delay) && delay == 1000 && coefficients(written, 23077, 0, -8077, 0),
         "re-base: the step segment writes the step update");

  // Tap 0 (q = 0) starts its segment at the instant, so nothing is held
  set.slot[0] = slot;
  set.slot[1] = Slot{};
  plan = step_plan(set, Build::W, timing);
  TapPlayer aligned(set.slot[0], 0, plan.taps[0], timing, Build::W);
  expect(aligned.play(4096, 4096).delay == 1001 && aligned.play(4092, 4095).delay == 1000,
         "re-base: aligned tap steps at its segment");
}

void check_step_plan() {
  CoefSet set;
  set.present = true;
  auto slot = [](int delay, int crossing, int32_t alpha, int members) {
    Slot s = still_slot({1000, 0}, {0, 0});
    s.delay = delay;
    s.crossing = crossing;
    s.alpha = alpha;
    s.members = members;
    return s;
  };

  // Crossing 0 at 2.5*2^26: A = 2^25 at the load, then k = 3, 2, 3, 2 as
  // floor(1/2 + 2.5*i) = 3, 5, 8, 10. Crossing 2 at 2^24: k = 1 at instant
  // 2, then A = 2^25 + 2^24*(i - 2) gives k = 1 at instant 4 only.
  const int32_t fast = 167772160;
  set.slot[0] = slot(100, 0, fast, 1);
  set.slot[1] = slot(4000, 0, -fast, 1);
  set.slot[2] = slot(200, 2, 1 << 24, 1);
  set.slot[3] = slot(300, kCrossNone, fast, 1);
  StepTiming timing;
  timing.played = 16384;
  StepPlan plan = step_plan(set, Build::W, timing);
  expect(plan.instants.size() == 4 && plan.instants[3] == 16384, "step plan: instants before N + window");
  const auto& up = plan.taps[0];
  expect(up.size() == 4 && up[0].count == 3 && up[1].count == 2 && up[2].count == 3 && up[3].count == 2 &&
             up[3].delay == 110 && up[3].direction == 1 && plan.largest_count == 3,
         "step plan: counts from the drift accumulator");
  const auto& down = plan.taps[1];
  expect(down.size() == 4 && down[0].delay == 3997 && down[3].delay == 3990 && down[0].direction == -1,
         "step plan: steps down");
  const auto& later = plan.taps[2];
  expect(later.size() == 2 && later[0].instant == 2 && later[0].count == 1 && later[1].instant == 4 &&
             later[1].delay == 202,
         "step plan: first step at the crossing, the next one a sample of drift later");
  expect(plan.taps[3].empty(), "step plan: no crossing never steps");

  // Turn-off at the window edges: d = 8,189 up by 3 and d = 1 down by 3 are
  // turned off at instant 1, and their members are counted
  set = CoefSet{};
  set.present = true;
  set.slot[5] = slot(8189, 0, fast, 7);
  set.slot[6] = slot(1, 0, -fast, 4095);
  set.slot[7] = slot(8187, 0, fast, 2);
  plan = step_plan(set, Build::W, timing);
  expect(record_dropped({65000, 3}, {600}) == 65535 && record_dropped({2}, {0, 7}) == 9 &&
             dropped_events({0, 1}, {0, 4095}) == 2,
         "step plan: record and counter sums of the turned-off members");
  expect(plan.taps[5].size() == 1 && plan.taps[5][0].off && plan.taps[5][0].delay == 8189 &&
             plan.taps[6].size() == 1 && plan.taps[6][0].off && plan.taps[7].size() == 2 &&
             !plan.taps[7][0].off && plan.taps[7][0].delay == 8190 && plan.taps[7][1].off &&
             plan.taps[7][1].instant == 2 && plan.turned_off == 4095,
         "step plan: turn-off at both window edges, members saturate");
  TapPlayer off(set.slot[5], 5, plan.taps[5], timing, Build::W);
  RotatedSlot written;
  int delay = 0;
  expect(off.play(4095, 4095).valid && !off.play(4095, 4096).valid && !off.play(4099, 4099).valid &&
             off.written(4095, &written, &delay) && !off.written(4099, &written, &delay),
         "step plan: a turned-off tap plays zero from its instant");

  // Skip rules. Pulsed: a_i < N + 2,048, so instant 1 (4,096) needs N >
  // 2,048 in W. CW: a_i = i*U_G - o < N - E - 64.
  timing.played = 2048;
  expect(step_plan(set, Build::W, timing).instants.empty(), "skip: pulsed N = 2,048 has no instant");
  timing.played = 2049;
  expect(step_plan(set, Build::W, timing).instants.size() == 1, "skip: pulsed N = 2,049 has instant 1");
  timing.played = 14336;
  expect(step_plan(set, Build::M, timing).instants.empty(), "skip: pulsed M needs N > 14,336");
  timing.played = 14337;
  expect(step_plan(set, Build::M, timing).instants.size() == 1, "skip: pulsed M at N = 14,337");
  timing.cw = true;
  timing.played = 4160;
  expect(step_plan(set, Build::W, timing).instants.empty(), "skip: CW instant at N - 64 is skipped");
  timing.played = 4161;
  expect(step_plan(set, Build::W, timing).instants.size() == 1, "skip: CW instant at N - 65 is kept");
  timing.offset = -384;
  timing.early = 384;
  timing.played = 4928;
  expect(step_plan(set, Build::W, timing).instants.empty(), "skip: CW early trigger, instant at 4,480 skipped");
  timing.played = 4929;
  plan = step_plan(set, Build::W, timing);
  expect(plan.instants.size() == 1 && plan.instants[0] == 4480, "skip: CW early trigger, instant at 4,480 kept");
  timing.offset = 16;
  timing.early = 0;
  expect(step_group(1, 16, Build::W) == 4080 && step_group(2, -5, Build::M) == 32773,
         "skip: instant groups with the offset");
}

// Rotated saturations of the last update of a CW run. Tap 0 (q = 0) holds
// W0 = (131,071, 131,071) with a small beta_ref, so each segment away from
// m2 = 0 clamps one component. With the gate close at group 3,000 and
// m2 = 8a + 15 - 2d, a segment counts when 8a + 15 - 2d < 24,000: up to
// a = 3,020 for d = 103 and up to a = 3,024 for d = 104, so the count
// equals that of a set cut short by a switch at 3,024 or 3,028 (755 and
// 756), six and seven segments more than those begun before the close (749).
void check_cw_end_count() {
  PulsePlay play;
  play.set.present = true;
  Slot& slot = play.set.slot[0];
  slot = still_slot({131071, 131071}, {0, 0});
  slot.crossing = kCrossNone;
  slot.beta_ref = 1 << 11;
  play.gate_width = 3000;
  for (int delay = 103; delay <= 104; ++delay) {
    slot.delay = delay;
    const int closed = cw_rotator_saturations(play, 0, kGateOpen, Build::W);
    const int cut = cw_rotator_saturations(play, 0, delay == 103 ? 3024 : 3028, Build::W);
    const int begun = cw_rotator_saturations(play, 0, 3000, Build::W);
    expect(closed == cut && closed == begun + delay - 97,
           "CW end count: d = " + std::to_string(delay) + " counts " + std::to_string(closed) + " against " +
               std::to_string(cut) + " up to the last segment whose middle was gated, " + std::to_string(begun) +
               " up to the close group");
  }
}

// Step at a CW lead start. Tap 1 (q = 1) of check_rebase steps up at
// instant 1 (group 4,096) of a CW set with pri 8,000, and tap 5 at d = 8,190
// is turned off there with 7 members. With the next switch at n0' and its
// lead start at n0' - 34, the instant is undecided from n0' = 4,096 down
// (decision at 4,061, or k = n0' - n_i = 0), held for k = 1 to 46 (lead
// start at 4,108 = n_i + 12 or before) and made from k = 47. Tap 1 issues
// its step update in clock n_i + 5 - ((4,096 + 1) mod 4) = 4,100, so the
// update of a held step is made in full from n0' = 4,134 on.
void check_step_hold() {
  CoefSet set;
  set.present = true;
  Slot& slot = set.slot[1];
  slot = still_slot({10000, 0}, {5000, 0});
  slot.delay = 1000;
  slot.c[0] = {1 << 20, 0};
  slot.crossing = 1;
  slot.alpha = 1 << 20;
  slot.members = 3;
  Slot& edge = set.slot[5];
  edge = slot;
  edge.delay = 8190;
  edge.members = 7;
  set.slot[3] = still_slot({2000, 0}, {0, 0});
  set.slot[3].crossing = kCrossNone;
  StepTiming timing;
  timing.cw = true;
  timing.played = 8000;

  StepPlan plan = step_plan(set, Build::W, timing);
  expect(plan.instants.size() == 1 && plan.instants[0] == 4096 && plan.taps[1].size() == 1 &&
             !plan.taps[1][0].held && plan.taps[1][0].delay == 1001 && plan.taps[5][0].off &&
             plan.turned_off == 7,
         "hold: no next switch, tap 1 steps and tap 5 is turned off");

  // k = 49 to 47: the step is made, k = 47 with its exchange in the clock of
  // the lead start; segment 4,091 (W0 = 8,079, W1 = 6,921) plays up to
  // group 4,095 and d' from 4,096
  for (int64_t k = 49; k >= 47; --k) {
    const std::string what = "hold: k = " + std::to_string(k) + ", ";
    timing.next_switch = 4096 + k;
    plan = step_plan(set, Build::W, timing);
    expect(!step_held(4096, timing) && !plan.taps[1][0].held && plan.taps[1][0].delay == 1001 &&
               plan.taps[5][0].off && !plan.taps[5][0].held && plan.turned_off == 7,
           what + "the step and the turn-off are made, 7 members");
    TapPlayer kept(slot, 1, plan.taps[1], timing, Build::W);
    const TapPlayer::Play before = kept.play(4095, 4095);
    expect(before.valid && before.delay == 1000 && coefficients(before.coefficients, 8079, 0, 6921, 0) &&
               kept.play(4095, 4096).valid && kept.play(4095, 4096).delay == 1001,
           what + "the step plays d' from the instant");
    TapPlayer off(edge, 5, plan.taps[5], timing, Build::W);
    expect(off.play(4095, 4095).valid && !off.play(4095, 4096).valid, what + "tap 5 plays zero from the instant");
  }

  // k = 46: the step update (23,077, -8,077) and the re-based segment 4,099
  // (23,075, -8,075) are made and play at d = 1,000 through the inverse
  // transform, as (8,077, 6,923) from group 4,095 and (8,075, 6,925)
  timing.next_switch = 4142;
  plan = step_plan(set, Build::W, timing);
  expect(step_held(4096, timing) && plan.instants.size() == 1 && plan.taps[1].size() == 1 &&
             plan.taps[1][0].held && plan.taps[1][0].made && plan.taps[5].size() == 1 && plan.taps[5][0].held &&
             plan.taps[5][0].off && plan.turned_off == 0,
         "hold: k = 46 holds the step and the turn-off, no members counted");
  TapPlayer made(slot, 1, plan.taps[1], timing, Build::W);
  TapPlayer::Play held = made.play(4095, 4095);
  expect(held.valid && held.delay == 1000 && coefficients(held.coefficients, 8077, 0, 6923, 0),
         "hold: k = 46, the step update plays through the inverse from its segment");
  held = made.play(4099, 4141);
  expect(made.play(4095, 4096).delay == 1000 && held.valid && held.delay == 1000 &&
             coefficients(held.coefficients, 8075, 0, 6925, 0),
         "hold: k = 46, the tap plays at its delay up to the switch, re-based and inverted");
  RotatedSlot written;
  int delay = 0;
  expect(made.written(4095, &written, &delay) && delay == 1000 && coefficients(written, 8077, 0, 6923, 0) &&
             made.written(4099, &written, &delay) && delay == 1001 && coefficients(written, 8075, 0, 6925, 0),
         "hold: k = 46, the rotator writes the inverted results");
  TapPlayer kept_edge(edge, 5, plan.taps[5], timing, Build::W);
  TapPlayer plain_edge(edge, 5, {}, timing, Build::W);
  const TapPlayer::Play edge_held = kept_edge.play(4099, 4100);
  const TapPlayer::Play edge_plain = plain_edge.play(4099, 4100);
  expect(edge_held.valid && edge_held.delay == 8190 &&
             coefficients(edge_held.coefficients, edge_plain.coefficients.w0[0].re, 0,
                          edge_plain.coefficients.w1[0].re, 0),
         "hold: k = 46, tap 5 plays on as a tap that does not step");
  TapPlayer still(set.slot[3], 3, plan.taps[3], timing, Build::W);
  expect(plan.taps[3].empty() && still.play(4097, 4100).valid, "hold: a tap that does not step plays on");

  // k = 38 still makes the update (issue at the lead start, 4,100)
  timing.next_switch = 4134;
  expect(step_plan(set, Build::W, timing).taps[1][0].made, "hold: k = 38, update issued at the lead start");

  // k = 37: the update would be issued at 4,100 after the lead start 4,099,
  // so the tap gets the ordinary update of segment 4,095 (m2 = 30,775, W0 =
  // 129,225/16, W1 = 110,775/16) and keeps its base, delay and origin
  timing.next_switch = 4133;
  plan = step_plan(set, Build::W, timing);
  expect(plan.taps[1][0].held && !plan.taps[1][0].made, "hold: k = 37, update issued after the lead start");
  TapPlayer ordinary(slot, 1, plan.taps[1], timing, Build::W);
  held = ordinary.play(4095, 4095);
  expect(held.valid && held.delay == 1000 && coefficients(held.coefficients, 8077, 0, 6923, 0) &&
             ordinary.play(4095, 4096).valid && ordinary.play(4095, 4096).delay == 1000,
         "hold: k = 37, the ordinary update plays before and after the instant");
  expect(ordinary.written(4095, &written, &delay) && delay == 1000 && coefficients(written, 8077, 0, 6923, 0) &&
             ordinary.written(4099, &written, &delay) && delay == 1000 && coefficients(written, 8075, 0, 6925, 0),
         "hold: k = 37, ordinary updates from the old base");

  timing.next_switch = 4096;
  plan = step_plan(set, Build::W, timing);
  expect(plan.instants.empty() && plan.taps[1].empty() && plan.turned_off == 0,
         "hold: k = 0 changes nothing");
  timing.next_switch = 4095;
  plan = step_plan(set, Build::W, timing);
  expect(plan.instants.empty() && plan.taps[1].empty() && plan.taps[5].empty() && plan.turned_off == 0,
         "hold: decision at the lead start is not made");

  // Sample path: a still input through tap 1 at W0 = 1/2 and tap 5 at zero,
  // and an empty set after the switch. The step keeps W0 + W1, so the
  // output stays at its value before the instant up to the switch whether
  // the step is held (markers 4,142 apart) or made (4,144 and 4,145).
  Scene scene;
  scene.cw_mode = true;
  scene.update_internal = true;
  scene.pri = 8000;
  const int64_t gate_start = 100;
  std::vector<AdcGroup> input(size_t(gate_start + 8400));
  for (AdcGroup& g : input) {
    for (Cplx16& x : g.lane) x = {8000, -4000};
  }
  for (int64_t spacing : {4142, 4144, 4145}) {
    std::vector<PulsePlay> plays(2);
    for (int k = 0; k < 2; ++k) {
      PulsePlay& p = plays[size_t(k)];
      p.pulse = uint32_t(20 + k);
      p.cpi_first = k == 0;
      p.scene_first = k == 0;
      p.scene = &scene;
      p.gate_start = gate_start + k * spacing;
      p.gain = {17, 0x8000};
      p.set.present = true;
    }
    Slot& tap = plays[0].set.slot[1];
    tap = slot;
    tap.w0.fill(Coef{1 << 15, 0});
    tap.w1.fill(Coef{});
    tap.c.fill(Moment{});
    plays[0].set.slot[5] = edge;
    plays[0].set.slot[5].w0.fill(Coef{});
    plays[0].set.slot[5].w1.fill(Coef{});
    cw_link_gates(plays);
    SamplePathConfig config;
    config.build = Build::W;
    config.cw_mode = true;
    const SamplePathResult r = run_sample_path(input, plays, config);
    const int64_t marker = r.marker_clocks[0];
    const Cplx16 level = r.out[size_t(marker + 4095)].lane[0];
    int moved = 0;
    for (int64_t g = 4096; g < spacing; ++g) {
      const Cplx16 y = r.out[size_t(marker + g)].lane[0];
      moved += std::abs(y.re - level.re) > 1 || std::abs(y.im - level.im) > 1;
    }
    const int members = spacing == 4142 ? 0 : 7;
    const std::string what = "hold: sample path, markers " + std::to_string(spacing) + " apart, ";
    expect(level != Cplx16{} && moved == 0 && r.turned_off.at(20) == members,
           what + std::to_string(moved) + " groups off the level up to the switch, " +
               std::to_string(r.turned_off.at(20)) + " members");
  }
}

// A ramp is extrapolated exactly, so a still slot that steps plays the same
// output as one that does not. A parabola around the samples read at the
// instant changes the output by -W0 times its second difference there.
void check_step_output(Build build) {
  const std::string tag = build == Build::W ? "step output W: " : "step output M: ";
  const int spc = samples_per_clock(build);
  const int64_t interval = step_interval(build);
  const int gate = int(interval) + 400;
  const int64_t gate_start = 100;
  const int64_t clocks = gate_start + gate + 400;
  const int delay = 20;
  const int64_t centre = spc * interval - delay - 1;
  for (int shape = 0; shape < 2; ++shape) {
    std::vector<AdcGroup> input(static_cast<size_t>(clocks));
    for (int64_t n = 0; n < clocks; ++n) {
      for (int l = 0; l < kLanes; ++l) {
        const int64_t i = (build == Build::W ? 4 * n + l : n) - spc * gate_start;
        const int64_t offset = std::min<int64_t>(std::llabs(i - centre), 45);
        const int64_t x = shape == 0 ? i : 16 * offset * offset;
        input[size_t(n)].lane[l] = {int16_t(x), int16_t(shape == 0 ? -x : 0)};
      }
    }
    PulsePlay p;
    p.pulse = 3;
    p.cpi_first = true;
    p.gate_start = gate_start;
    p.gate_width = gate;
    p.gain = {17, 0x8000};
    p.set.present = true;
    Slot& s = p.set.slot[2];
    s = still_slot({60000, 0}, {10000, 0});
    for (int c = 1; c < kMaxChannels; ++c) {
      s.w0[size_t(c)] = s.w0[0];
      s.w1[size_t(c)] = s.w1[0];
    }
    s.delay = delay;
    s.crossing = kCrossNone;
    SamplePathConfig config;
    config.build = build;
    SamplePathResult still = run_sample_path(input, {p}, config);
    s.crossing = 1;
    s.alpha = 1 << 20;
    s.members = 5;
    SamplePathResult stepped = run_sample_path(input, {p}, config);
    const int64_t marker = still.marker_clocks[0];
    int64_t first = -1;
    for (int64_t m = marker; m < int64_t(still.out.size()) && first < 0; ++m) {
      for (int l = 0; l < kLanes; ++l) {
        if (still.out[size_t(m)].lane[l] != stepped.out[size_t(m)].lane[l]) first = m;
      }
    }
    if (shape == 0) {
      // The ramp stops being linear where the gate closes
      expect(first < 0 || first >= marker + gate, tag + "a ramp plays the same across the step, first change at " +
                                                       std::to_string(first - marker));
    } else {
      // At the instant the taps read the parabola at its vertex: the second
      // difference is 32, so the tree moves by -60,000 * 32 = -1,920,000,
      // 14.6 LSB after the gain of 2^-17
      const Cplx16 a = still.out[size_t(marker + interval)].lane[0];
      const Cplx16 b = stepped.out[size_t(marker + interval)].lane[0];
      expect(first == marker + interval && a.re - b.re >= 14 && a.re - b.re <= 15,
             tag + "a parabola changes at the instant, first change at " + std::to_string(first - marker) +
                 " by " + std::to_string(a.re - b.re));
    }
    expect(stepped.turned_off[3] == 0, tag + "nothing turned off");
  }
}

// The same in a CW update with an early trigger (o = -100), whose instant
// lies at group U_G + 100, and a slot at the top of the window that is
// turned off there
void check_step_output_cw(Build build) {
  const std::string tag = build == Build::W ? "CW step output W: " : "CW step output M: ";
  const int spc = samples_per_clock(build);
  const int64_t instant = step_interval(build) + 100;
  Scene scene;
  scene.cw_mode = true;
  scene.pri = uint32_t(step_interval(build) + 400);
  scene.early = 100;
  scene.update_internal = false;
  const int64_t gate_start = 100;
  const int64_t clocks = gate_start + int64_t(scene.pri) + 300;
  const int delay = 20;
  const int64_t centre = spc * instant - delay - 1;
  for (int shape = 0; shape < 2; ++shape) {
    std::vector<AdcGroup> input(static_cast<size_t>(clocks));
    for (int64_t n = 0; n < clocks; ++n) {
      for (int l = 0; l < kLanes; ++l) {
        const int64_t i = (build == Build::W ? 4 * n + l : n) - spc * gate_start;
        const int64_t offset = std::min<int64_t>(std::llabs(i - centre), 45);
        const int64_t x = shape == 0 ? std::max<int64_t>(i, 0) : 16 * offset * offset;
        input[size_t(n)].lane[l] = {int16_t(x), int16_t(shape == 0 ? -x : 0)};
      }
    }
    std::vector<PulsePlay> plays(2);
    for (int k = 0; k < 2; ++k) {
      PulsePlay& p = plays[size_t(k)];
      p.pulse = uint32_t(10 + k);
      p.cpi_first = k == 0;
      p.scene_first = k == 0;
      p.scene = &scene;
      p.gate_start = gate_start + k * int64_t(scene.pri);
      p.gain = {17, 0x8000};
      p.offset = k == 0 ? -100 : 0;
      p.set.present = true;
      Slot& s = p.set.slot[2];
      s = still_slot({60000, 0}, {10000, 0});
      for (int c = 1; c < kMaxChannels; ++c) {
        s.w0[size_t(c)] = s.w0[0];
        s.w1[size_t(c)] = s.w1[0];
      }
      s.delay = delay;
      s.crossing = kCrossNone;
    }
    cw_link_gates(plays);
    SamplePathConfig config;
    config.build = build;
    config.cw_mode = true;
    SamplePathResult still = run_sample_path(input, plays, config);
    Slot& moving = plays[0].set.slot[2];
    moving.crossing = 1;
    moving.alpha = 1 << 20;
    moving.members = 5;
    Slot& edge = plays[0].set.slot[5];
    edge = moving;
    edge.delay = tap_delay_max(build);
    edge.w0.fill(Coef{});
    edge.w1.fill(Coef{});
    SamplePathResult stepped = run_sample_path(input, plays, config);
    const int64_t marker = still.marker_clocks[0];
    int64_t first = -1;
    for (int64_t m = marker; m < still.marker_clocks[1] && first < 0; ++m) {
      for (int l = 0; l < kLanes; ++l) {
        if (still.out[size_t(m)].lane[l] != stepped.out[size_t(m)].lane[l]) first = m;
      }
    }
    if (shape == 0) {
      expect(first < 0, tag + "a ramp plays the same across the step, first change at " +
                            std::to_string(first - marker));
    } else {
      const Cplx16 a = still.out[size_t(marker + instant)].lane[0];
      const Cplx16 b = stepped.out[size_t(marker + instant)].lane[0];
      expect(first == marker + instant && a.re - b.re >= 14 && a.re - b.re <= 15,
             tag + "a parabola changes at the instant, first change at " + std::to_string(first - marker) +
                 " by " + std::to_string(a.re - b.re));
    }
    expect(stepped.turned_off[10] == 5 && stepped.turned_off[11] == 0, tag + "the edge slot is turned off");
  }
}

// =============================================================================
// Continuous-wave mode
// =============================================================================

void check_cw_descriptor() {
  Scene s = base_scene();
  s.cw_mode = true;
  s.update_internal = true;
  std::vector<uint8_t> bytes = encode(s);
  expect(((bytes[6 * kBeatBytes + 8] >> 1) & 3u) == 3u, "CW descriptor: beat 6 bits 65 and 66");
  Scene d = decode(bytes);
  expect(d.cw_mode && d.update_internal, "CW descriptor: round trip");
  s.update_internal = false;
  d = decode(encode(s));
  expect(d.cw_mode && !d.update_internal, "CW descriptor: trigger source");
  expect(std::string(reason_name(REASON_MODE)) == "MODE", "CW descriptor: MODE reason name");

  // WINDOW does not apply in CW: a gate that fills the PRI is accepted
  Scene cw = base_scene();
  cw.cw_mode = true;
  cw.gate_width = 3840;
  cw.gate_delay = kCwNoticeMinClocks;
  CheckContext idle;
  expect(check(encode(cw), idle) == REASON_OK, "CW descriptor: no WINDOW rule");
  cw.cw_mode = false;
  expect(check(encode(cw), idle) == REASON_WINDOW, "CW descriptor: WINDOW still applies when pulsed");
  cw.cw_mode = true;

  // RANGE with clutter on, also when the rest would fail later
  CheckContext clutter;
  clutter.clutter_enable = true;
  expect(check(encode(cw), clutter) == REASON_RANGE, "CW descriptor: RANGE with clutter on");
  Scene pulsed = base_scene();
  expect(check(encode(pulsed), clutter) == REASON_OK, "CW descriptor: clutter on is fine for a pulsed scene");

  // MODE and STEP against the active scene, skipped when active at once
  CheckContext running;
  running.scene_active = true;
  running.active = pulsed;
  expect(check(encode(cw), running) == REASON_MODE, "CW descriptor: CW after pulsed is MODE");
  running.active = cw;
  expect(check(encode(pulsed), running) == REASON_MODE, "CW descriptor: pulsed after CW is MODE");
  Scene same = cw;
  same.scene_id = 77;
  same.pri = 5000;
  expect(check(encode(same), running) == REASON_OK, "CW descriptor: swap with the same D");
  same.coarse_delay = cw.coarse_delay + 1;
  expect(check(encode(same), running) == REASON_STEP, "CW descriptor: swap to another D is STEP");
  running.activates_at_once = true;
  expect(check(encode(same), running) == REASON_OK, "CW descriptor: another D when active at once");
  expect(check(encode(pulsed), running) == REASON_OK, "CW descriptor: other mode when active at once");
  running.activates_at_once = false;
  same.pri = 3000;
  expect(check(encode(same), running) == REASON_RANGE, "CW descriptor: RANGE before MODE and STEP");

  // The notice rule applies to the trigger source only, on gate_delay + D
  expect(cw_notice_minimum() == 27, "CW descriptor: notice minimum from the package");
  Scene notice = cw;
  notice.gate_delay = 20;
  notice.coarse_delay = 7;
  expect(check(encode(notice), idle) == REASON_OK, "CW descriptor: notice at its least value");
  notice.coarse_delay = 6;
  expect(check(encode(notice), idle) == REASON_RANGE, "CW descriptor: notice one below is RANGE");
  notice.update_internal = true;
  expect(check(encode(notice), idle) == REASON_OK, "CW descriptor: internal source needs no notice");

  // Gate delay within PRI_min less the guard, in place of WINDOW
  Scene delay = cw;
  delay.early = 100;
  delay.gate_delay = 3840 - 100 - kGuardClocks;
  expect(check(encode(delay), idle) == REASON_OK, "CW descriptor: gate delay at its limit");
  delay.gate_delay += 1;
  expect(check(encode(delay), idle) == REASON_RANGE, "CW descriptor: gate delay one past its limit is RANGE");

  // The new scene's first update after the running one's at the ingress
  CheckContext late;
  late.scene_active = true;
  late.active = cw;
  late.active.gate_delay = 3400;
  Scene next = cw;
  next.early = 384;
  next.update_internal = true;
  next.gate_delay = 3400 + kGuardClocks - (3840 - 384);
  expect(check(encode(next), late) == REASON_OK, "CW descriptor: second STEP term at its limit");
  next.gate_delay -= 1;
  expect(check(encode(next), late) == REASON_STEP, "CW descriptor: second STEP term one below");

  // A swap away from a CW scene with Doppler on may bring the next switch
  // earlier (a smaller gate delay, the trigger source with early 10): the
  // tap bank holds the steps that come too close to it, and the host
  // accepts the scene
  CheckContext moving;
  moving.scene_active = true;
  moving.active = cw;
  moving.active.doppler_enable = true;
  moving.active.update_internal = true;
  moving.active.gate_delay = 100;
  Scene swap = moving.active;
  swap.scene_id = 78;
  swap.gate_delay = 99;
  expect(check(encode(swap), moving) == REASON_OK, "CW descriptor: Doppler swap one clock early is accepted");
  swap.update_internal = false;
  swap.early = 10;
  swap.gate_delay = 64;
  expect(check(encode(swap), moving) == REASON_OK, "CW descriptor: Doppler swap to the trigger source is accepted");
  swap.coarse_delay = cw.coarse_delay + 1;
  expect(check(encode(swap), moving) == REASON_STEP, "CW descriptor: another D is still STEP with Doppler on");
}

void check_cw_triggers() {
  TriggerConfig config;
  config.pri = 4000;
  config.early = 300;
  config.late = 16;
  config.glitch_len = 4;
  config.missing_limit = 3;
  config.cpi_len = 4;
  config.cw = true;

  // Offsets of an early and a late trigger, a flywheel update and the first
  std::vector<uint8_t> v = pulses_at({100, 3800, 7816, 15816}, 20, 18000);
  TriggerResult r = decide_triggers(v, config);
  expect(r.pulses.size() == 5, "CW triggers: five updates");
  if (r.pulses.size() == 5) {
    expect(r.pulses[0].offset == 0, "CW triggers: first update has offset 0");
    expect(r.pulses[1].offset == -300, "CW triggers: early trigger at the window edge has offset -300");
    expect(r.pulses[2].offset == 16, "CW triggers: late trigger at the window edge has offset 16");
    expect(!r.pulses[3].triggered && r.pulses[3].offset == 0 && r.pulses[3].ref == 11816,
           "CW triggers: flywheel update at the predicted clock with offset 0");
    expect(r.pulses[4].triggered && r.pulses[4].offset == 0, "CW triggers: on time after the flywheel");
  }

  // The same train in a pulsed scene carries no offset
  config.cw = false;
  TriggerResult pulsed = decide_triggers(v, config);
  bool zero = true;
  for (const PulseEvent& e : pulsed.pulses) zero = zero && e.offset == 0;
  expect(zero && pulsed.pulses.size() == 5, "CW triggers: pulsed offsets are 0");

  // Internal source: references every pri clocks from the ready clock plus
  // 145, with the trigger ignored and nothing logged
  config.cw = true;
  config.internal = true;
  config.arm_clock = 1000;
  TriggerResult internal = decide_triggers(pulses_at({1200, 1300, 2000}, 2, 13000), config);
  expect(internal.faults.empty() && internal.triggers == 0, "CW internal: no trigger fault or count");
  bool spaced = internal.pulses.size() == 3;
  for (size_t k = 0; spaced && k < internal.pulses.size(); ++k) {
    spaced = internal.pulses[k].ref == 1145 + int64_t(k) * 4000 && internal.pulses[k].offset == 0;
  }
  expect(spaced, "CW internal: references at ready + 145 + k pri");
  expect(internal.pulses.size() == 3 && internal.pulses[3 - 1].cpi_first == false && internal.pulses[0].cpi_first,
         "CW internal: CPI numbering");

  // An update whose strobe falls inside the run is issued, one later is not
  TriggerResult edge = decide_triggers(std::vector<uint8_t>(size_t(1000 + 4000 + 1), 0), config);
  expect(edge.pulses.size() == 2, "CW internal: strobe in the last clock of the run is issued");
  edge = decide_triggers(std::vector<uint8_t>(size_t(1000 + 4000), 0), config);
  expect(edge.pulses.size() == 1, "CW internal: strobe past the run is not issued");
}

// Continuous input with every sample distinct
std::vector<AdcGroup> cw_input(size_t clocks) {
  std::vector<AdcGroup> input(clocks);
  for (size_t n = 0; n < clocks; ++n) {
    for (int l = 0; l < kLanes; ++l) {
      input[n].lane[l].re = int16_t((n * 4 + l) % 30011 - 15005);
      input[n].lane[l].im = int16_t((n * 4 * 7 + l * 7 + 13) % 29989 - 14994);
    }
  }
  return input;
}

Cplx16 input_sample(const std::vector<AdcGroup>& input, Build build, int channel, int64_t sample) {
  const int spc = samples_per_clock(build);
  if (sample < 0) return Cplx16{};
  int64_t clock = sample / spc;
  int lane = build == Build::W ? int(sample % 4) : channel;
  return clock < int64_t(input.size()) ? input[size_t(clock)].lane[lane] : Cplx16{};
}

void check_cw_still(Build build) {
  const std::string tag = build == Build::W ? "CW still W: " : "CW still M: ";
  const int spc = samples_per_clock(build);
  Scene scene;
  scene.cw_mode = true;
  scene.update_internal = true;
  scene.pri = 3840;
  scene.coarse_delay = 37;
  scene.gate_delay = 5;
  std::vector<AdcGroup> input = cw_input(20000);

  // A still tap at d = 7 with W0 = 1/2 over five updates, then a drain
  std::vector<PulsePlay> plays;
  for (int k = 0; k < 5; ++k) {
    PulsePlay p;
    p.pulse = uint32_t(k);
    p.cpi_first = k == 0;
    p.gate_start = 1000 + 5 + k * 3840;
    p.coarse = 37;
    p.gain = {17, 0x8000};
    p.scene = &scene;
    p.set.present = true;
    p.set.slot[3].valid = true;
    p.set.slot[3].delay = 7;
    for (int c = 0; c < kMaxChannels; ++c) p.set.slot[3].w0[c] = {1 << 16, 0};
    plays.push_back(p);
  }
  PulseEvent last;
  last.ref = 1000 + 4 * 3840;
  const int64_t drain = last.ref + 100;
  const int64_t close = cw_gate_close(last, scene, drain);
  expect(close == last.ref + 3840 + 5, tag + "gate closes at the predicted reference of the next update");
  cw_link_gates(plays, close);
  expect(plays[0].gate_width == 3840 && plays[4].gate_width == 3840, tag + "gate parts join");

  SamplePathConfig config;
  config.build = build;
  config.cw_mode = true;
  config.initial_gain = {17, 0x8000};
  SamplePathResult r = run_sample_path(input, plays, config);

  // Every output sample from the first marker on is half the input sample
  // S*(Lambda + D) + 7 before it, up to the gate close, and zero after the
  // last gated sample has left the tap
  const int64_t first = 1005 + 37 + kLatencyClocks;
  int wrong = 0;
  int markers = 0;
  for (int64_t m = first; m < int64_t(r.out.size()); ++m) {
    markers += r.out[size_t(m)].pulse_marker;
    for (int l = 0; l < kLanes; ++l) {
      const int channel = build == Build::W ? 0 : l;
      const int64_t sample = (build == Build::W ? 4 * m + l : m) - int64_t(spc) * (kLatencyClocks + 37) - 7;
      const bool gated = sample >= int64_t(spc) * 1005 && sample < int64_t(spc) * close;
      const Cplx16 x = gated ? input_sample(input, build, channel, sample) : Cplx16{};
      bool sat = false;
      Cplx16 want{agc_output(int64_t(x.re) << 16, {17, 0x8000}, &sat), agc_output(int64_t(x.im) << 16, {17, 0x8000}, &sat)};
      if (r.out[size_t(m)].lane[l] != want) ++wrong;
    }
  }
  expect(wrong == 0, tag + "input delayed and halved across every switch, " + std::to_string(wrong) + " wrong");
  expect(markers == 5, tag + "one marker per update");
  expect(r.marker_clocks.size() == 5 && r.marker_clocks[1] - r.marker_clocks[0] == 3840, tag + "markers pri apart");
  expect(r.pulse_counts[0].gaps == 0 && r.pulse_counts.size() == 5, tag + "counts per update");

  // DC tracker: it runs before the first update and holds its estimate over
  // the whole run, so the output less the input is one constant
  std::vector<AdcGroup> offset_input = input;
  for (AdcGroup& g : offset_input) {
    for (Cplx16& x : g.lane) x.re = int16_t(x.re / 2 + 300);
  }
  std::vector<PulsePlay> unity = plays;
  for (PulsePlay& p : unity) {
    for (int c = 0; c < kMaxChannels; ++c) p.set.slot[3].w0[c] = {1 << 16, 0};
  }
  SamplePathConfig dc = config;
  dc.dc_enable = true;
  dc.dc_shift = 4;
  dc.initial_gain = {16, 0x8000};
  for (PulsePlay& p : unity) p.gain = {16, 0x8000};
  SamplePathResult held = run_sample_path(offset_input, unity, dc);
  std::set<int> differences;
  const int64_t last_clock = std::min<int64_t>(close + 37 + kLatencyClocks - 10, int64_t(held.out.size()));
  for (int64_t m = first + 10; m < last_clock; ++m) {
    const int64_t sample = (build == Build::W ? 4 * m : m) - int64_t(spc) * (kLatencyClocks + 37) - 7;
    differences.insert(held.out[size_t(m)].lane[0].re - input_sample(offset_input, build, 0, sample).re);
  }
  expect(differences.size() == 1 && *differences.begin() != 0, tag + "DC estimate held over the run");

  // Automatic AGC over two CPIs of two updates: the peak of CPI 0 runs from
  // 14 clocks before its first marker to 15 clocks before the next one
  for (int k = 0; k < 5; ++k) {
    plays[size_t(k)].cpi = uint32_t(k / 2);
    plays[size_t(k)].cpi_first = k % 2 == 0;
    plays[size_t(k)].scene_first = k == 0;
    plays[size_t(k)].scene_gain = {17, 0x8000};
  }
  SamplePathConfig agc = config;
  agc.agc_automatic = true;
  agc.agc_target = 0x4000;
  SamplePathResult a = run_sample_path(input, plays, agc);
  uint64_t peak = 0;
  for (int64_t m = a.marker_clocks[0] - kAgcLeadClocks; m <= a.marker_clocks[2] - 15; ++m) {
    for (int l = 0; l < kLanes; ++l) {
      const int channel = build == Build::W ? 0 : l;
      const int64_t sample = (build == Build::W ? 4 * m + l : m) - int64_t(spc) * (kLatencyClocks + 37) - 7;
      const bool gated = sample >= int64_t(spc) * 1005 && sample < int64_t(spc) * close;
      const Cplx16 x = gated ? input_sample(input, build, channel, sample) : Cplx16{};
      peak = std::max<uint64_t>(peak, uint64_t(std::max(std::abs(int(x.re)), std::abs(int(x.im)))) << 16);
    }
  }
  expect(a.cpi_peaks.size() == 3 && a.cpi_peaks[1] == peak, tag + "AGC peak window of a CW CPI");
  expect(a.pulse_gains[2].fine == agc_update(peak, 0x4000, {17, 0x8000}).fine, tag + "AGC gain at the next CPI");
  std::map<uint32_t, int64_t> records = cw_record_clocks(plays, a);
  expect(records.size() == 2 && records[0] == a.marker_clocks[2] + 1 && records[1] == a.marker_clocks[4] + 1,
         tag + "record after the next CPI's first marker");
}

// The double-precision echo is continuous across switches with early and
// late triggers: the delay and phase of a fast radial target at the first
// sample of update k + 1 are the same from the old set and the new one
// DC settings written during a CW run: a constant input of 1,000 on every
// lane, shift 4 from the start, a gate over groups 100 to 199, and writes
// seen by groups 150 (shift 2), 160 (DC_ENABLE cleared) and 170 (set again)
void check_dc_hold() {
  const int64_t g0 = 100;
  const int64_t c = 200;
  std::vector<AdcGroup> input(260);
  for (AdcGroup& g : input) {
    for (Cplx16& x : g.lane) x = {1000, -1000};
  }
  const std::vector<DcSetting> writes = {{0, true, 4}, {150, true, 2}, {160, false, 2}, {170, true, 2}};
  const std::vector<DcSetting> cleared = {{0, true, 4}, {150, true, 2}, {160, false, 2}};

  // Accumulator after group g0 - 1, by hand
  int64_t a = 0;
  int64_t b = 0;
  for (int64_t m = 0; m < g0; ++m) {
    a = a - (a >> 4) + 1000;
    b = b - (b >> 4) - 1000;
  }
  const int16_t held = int16_t(1000 - ((a + 8) >> 4));
  const int16_t held_im = int16_t(-1000 - ((b + 8) >> 4));
  const int64_t after = a - (a >> 2) + 1000;

  const std::vector<AdcGroup> run = dc_track(input, {{g0, c, true}}, writes, Build::W);
  bool same = true;
  for (int64_t m = g0 + 2; m <= c + 2; ++m) same = same && run[size_t(m)].lane[2].re == held;
  expect(same && held != 1000, "DC: estimate after group g0 - 1 held from g0 + 2 to c + 2");
  expect(run[size_t(c + 3)].lane[2].re == int16_t(1000 - ((after + 2) >> 2)),
         "DC: group c updates with the values written during the run");
  expect(run[size_t(c + 2)].lane[1].im == held_im, "DC: held estimate of a negative offset");

  const std::vector<AdcGroup> off = dc_track(input, {{g0, c, true}}, cleared, Build::W);
  expect(off[size_t(c + 2)].lane[0].re == held, "DC: a clear during the run leaves the held estimate");
  expect(off[size_t(c + 3)].lane[0].re == 1000, "DC: a clear during the run takes effect at group c");

  // The same writes in a pulsed gate scale and then clear the estimate
  const std::vector<AdcGroup> pulsed = dc_track(input, {{g0, c, false}}, writes, Build::W);
  expect(pulsed[size_t(152)].lane[0].re == int16_t(1000 - ((a + 2) >> 2)), "DC: a pulsed gate takes a new shift");
  expect(pulsed[size_t(162)].lane[0].re == 1000, "DC: a pulsed gate takes a clear");
}

void check_cw_double(Build build) {
  const std::string tag = build == Build::W ? "CW double W: " : "CW double M: ";
  Scene s = base_scene();
  s.cw_mode = true;
  s.pri = 3840;
  s.early = 300;
  s.late = 16;
  s.gate_delay = 9;
  s.k_delay = 704374636544ull >> (build == Build::W ? 0 : 2);
  s.k_phase = 286331153067ull;
  s.doppler_enable = true;
  s.target[0].x = 0;
  s.target[0].y = int64_t(1000) << 20;
  s.target[0].vx = 0;
  s.target[0].vy = 1216800;
  s.scat[0] = ScatRec{};
  s.scat[0].paths = 1;
  s.platform_x = s.platform_y = 0;
  SwerlingRoots roots;
  roots.fill(1.0);

  std::vector<CwUpdatePlan> plan(4);
  const int offsets[4] = {0, -300, 16, 0};
  int64_t ref = 1000;
  for (int k = 0; k < 4; ++k) {
    if (k > 0) ref += s.pri + offsets[k];
    plan[size_t(k)].event.ref = ref;
    plan[size_t(k)].event.offset = offsets[k];
    plan[size_t(k)].event.pulse = uint32_t(k);
    plan[size_t(k)].scene = &s;
    plan[size_t(k)].scene_first = k == 0;
  }
  const std::vector<int64_t> motion = cw_motion_clocks(plan);
  expect(motion[1] == 3840 && motion[2] == 3840 + 3540 && motion[3] == 3840 + 3540 + 3856,
         tag + "motion steps of pri + e");

  double worst_delay = 0.0;
  double worst_phase = 0.0;
  for (size_t k = 0; k + 1 < plan.size(); ++k) {
    const DoublePath a = scene_paths_double_at(s, build, motion[k], roots)[0];
    const DoublePath b = scene_paths_double_at(s, build, motion[k + 1], roots)[0];
    const double at = double(samples_per_clock(build)) * double(cw_update_start(plan[k + 1].event, s));
    const double ma = at - cw_origin(plan[k].event, s, build);
    const double mb = at - cw_origin(plan[k + 1].event, s, build);
    expect(mb == double(samples_per_clock(build)) * offsets[k + 1], tag + "local time starts at S*e");
    worst_delay = std::max(worst_delay, std::fabs((a.path.delay + a.path.alpha * ma) - (b.path.delay + b.path.alpha * mb)));
    worst_phase = std::max(worst_phase, std::fabs(std::remainder((a.path.phase + a.path.beta * ma) -
                                                                  (b.path.phase + b.path.beta * mb), 1.0)));
  }
  std::printf("CW double %s: largest step at a switch %.3g sample, %.3g turn\n", build == Build::W ? "W" : "M",
              worst_delay, worst_phase);
  expect(worst_delay < 1e-6 && worst_phase < 1e-6, tag + "delay and phase continuous across every switch");
}

// Segments at a CW switch: counted from each set's own marker, the one that
// holds the switch group from the new set, and the old value held before it
void check_cw_switch(Build build) {
  const std::string tag = build == Build::W ? "CW switch W: " : "CW switch M: ";
  const int s = samples_per_clock(build);

  // Tap 1 (q = 1) has its first segment at a = -1, groups -1 to 2 of the set,
  // whatever the switch group's place in the tap bank's count
  const int64_t n0 = 1001;
  expect(cw_segment_used(0, 1, n0, kGateOpen) == -1 && cw_segment_used(2, 1, n0, kGateOpen) == -1,
         tag + "segment that holds the switch comes from the new set");
  expect(cw_segment_used(3, 1, n0, kGateOpen) == 3 && cw_segment_used(6, 1, n0, kGateOpen) == 3,
         tag + "later segments counted from the marker");
  expect(cw_segment_used(0, 1, 1002, kGateOpen) == -1, tag + "segments independent of the switch group");

  // The old update switched 3,840 groups earlier; its segment 3839 to 3842
  // straddles the next switch, so groups 3839 holds the segment 3835 to 3838
  const int64_t old_n0 = n0 - 3840;
  expect(cw_segment_used(3839, 1, old_n0, 3840) == 3835, tag + "old value held up to the switch");
  expect(cw_segment_used(3838, 1, old_n0, 3840) == 3835, tag + "segment before the hold plays as usual");

  // Tap 0 (q = 0) starts a segment at every switch, so no old value is held
  expect(cw_segment_used(0, 0, n0, kGateOpen) == 0 && cw_segment_used(3839, 0, old_n0, 3840) == 3836,
         tag + "aligned switch holds nothing");

  // The last old value plays from its segment's start up to the switch, at
  // most seven groups, for every phase of the switch
  int64_t longest = 0;
  for (int q = 0; q < 4; ++q) {
    for (int64_t next = 3840; next < 3844; ++next) {
      longest = std::max(longest, next - cw_segment_used(next - 1, q, old_n0, next));
    }
  }
  expect(longest <= 7, tag + "an old value plays at most seven groups, " + std::to_string(longest));

  // Signed local time from S*o with no clamp at zero
  expect(cw_segment_time(-2, 100, -300, build) == 2 * s * (-302) + 4 * s - 1 - 200, tag + "signed local time");

  // A still slot returns W0 and W1 at negative local times, and a moving one
  // takes its moment time from local time 0
  Scene scene;
  scene.cw_mode = true;
  scene.pri = 3840;
  PulsePlay play;
  play.scene = &scene;
  play.offset = -300;
  play.set.present = true;
  Slot& slot = play.set.slot[1];
  slot.valid = true;
  slot.delay = 100;
  slot.w0[0] = {5000, -7000};
  slot.w1[0] = {-3000, 2000};
  RotatedSlot still = cw_rotate(play, 1, -2, build);
  expect(still.w0[0].re == 5000 && still.w0[0].im == -7000 && still.w1[0].re == -3000 && still.w1[0].im == 2000,
         tag + "still slot unchanged at negative local time");
  slot.beta_ref = 12345;
  slot.c[0] = {1 << 20, 0};
  const int64_t m2 = cw_segment_time(-2, 100, -300, build);
  RotatedSlot moved = cw_rotate(play, 1, -2, build);
  RotatedSlot direct = rotate_slot(slot, m2, 3840, build);
  expect(m2 < 0 && moved.w0[0].re == direct.w0[0].re && moved.w1[0].im == direct.w1[0].im,
         tag + "moving slot rotated at its signed time");
  expect(moment_time(m2, 0, false) == m2, tag + "moment time from local time 0");
}

// A moving scene in CW under trigger offsets: the bit-true run against the
// double-precision echo across every switch
void check_cw_accuracy(Build build, uint64_t seed, bool single) {
  const std::string tag = std::string(build == Build::W ? "CW accuracy W" : "CW accuracy M") + " seed " +
                          std::to_string(seed) + (single ? " single target: " : ": ");
  Scene scene = random_scene(seed, build);
  if (single) {
    // One fast receding target whose fraction stays inside [0, 1] over the
    // run, so that any step at a switch is the model's and not the drift's
    // Along the look direction of the first target, where the antenna table
    // has gain
    const double dx = double(scene.target[0].x - scene.platform_x);
    const double dy = double(scene.target[0].y - scene.platform_y);
    const double range = std::hypot(dx, dy);
    const int64_t x0 = scene.target[0].x;
    const int64_t y0 = scene.target[0].y;
    scene.targets = 1;
    scene.target[0].vx = int32_t(std::lround(1216800.0 * dx / range));
    scene.target[0].vy = int32_t(std::lround(1216800.0 * dy / range));
    scene.target[0].scatterers = 1;
    scene.target[0].swerling = false;
    scene.scat[0].offset_x = 0;
    scene.scat[0].offset_y = 0;
    scene.scat[0].paths = 1;
    scene.path_extra[0] = 0;
    scene.platform_vx = scene.platform_vy = 0;
    scene.doppler_enable = true;
    SwerlingRoots roots;
    roots.fill(1.0);
    for (int64_t step = 0; step < 64; ++step) {
      scene.target[0].x = x0 + int64_t(std::lround(dx / range * double(step << 13)));
      scene.target[0].y = y0 + int64_t(std::lround(dy / range * double(step << 13)));
      const DoublePath p = scene_paths_double(scene, build, 0, roots)[0];
      const double fraction = p.path.delay - std::floor(p.path.delay);
      if (fraction > 0.25 && fraction < 0.35) break;
    }
  }
  scene.cw_mode = true;
  scene.doppler_enable = true;
  scene.rate_bin_shift = 0;
  scene.early = 384;
  scene.late = 16;
  scene.gate_delay = 30;
  scene.pri = 3840;

  const int offsets[8] = {0, -384, 16, 0, -5, 7, 0, -200};
  std::vector<CwUpdatePlan> plan(8);
  int64_t ref = 500;
  for (int k = 0; k < 8; ++k) {
    if (k > 0) ref += int64_t(scene.pri) + offsets[k];
    plan[size_t(k)].event.ref = ref;
    plan[size_t(k)].event.offset = offsets[k];
    plan[size_t(k)].event.pulse = uint32_t(k);
    plan[size_t(k)].event.cpi_first = k == 0;
    plan[size_t(k)].scene = &scene;
    plan[size_t(k)].scene_first = k == 0;
  }
  const int64_t clocks = ref + int64_t(scene.pri) + 200;
  // Three complex tones within a tenth of the sample rate, so that the
  // fraction drift of section 5.4 of the Numbers specification stays small
  std::mt19937 rng{uint32_t(seed)};
  std::uniform_real_distribution<double> tone(-0.1, 0.1);
  const double f[3] = {tone(rng), tone(rng), tone(rng)};
  std::vector<AdcGroup> input(static_cast<size_t>(clocks));
  for (int64_t n = 0; n < clocks; ++n) {
    for (int l = 0; l < kLanes; ++l) {
      const int64_t i = build == Build::W ? 4 * n + l : n;
      std::complex<double> x = 0.0;
      for (int t = 0; t < 3; ++t) x += std::polar(7000.0, 2.0 * M_PI * (f[t] * double(i) + 0.1 * t * l));
      input[size_t(n)].lane[l] = {int16_t(std::lround(x.real())), int16_t(std::lround(x.imag()))};
    }
  }

  SamplePathConfig config;
  config.build = build;
  config.cw_mode = true;
  config.initial_gain = {17, 0x8000};
  SamplePathResult bit = run_sample_path(input, cw_plays(plan, build, Mode::BitTrue), config);
  config.mode = Mode::Double;
  SamplePathResult dbl = run_sample_path(input, cw_plays(plan, build, Mode::Double), config);

  std::vector<std::complex<double>> reference;
  std::vector<std::complex<double>> seen;
  const int64_t from = bit.marker_clocks.front() + tap_delay_max(build) / samples_per_clock(build) + 2;
  const int64_t to = std::min<int64_t>(bit.marker_clocks.back() + int64_t(scene.pri), int64_t(bit.out.size()));
  for (int64_t m = from; m < to; ++m) {
    for (int l = 0; l < kLanes; ++l) {
      reference.push_back(dbl.out_double[size_t(m)][size_t(l)]);
      seen.push_back({double(bit.out[size_t(m)].lane[l].re), double(bit.out[size_t(m)].lane[l].im)});
    }
  }
  double peak = 0.0;
  for (const auto& v : reference) peak = std::max(peak, std::abs(v));
  expect(peak > 100.0, tag + "echo present, peak " + std::to_string(peak));
  const double value_nrmse = nrmse(reference, seen);
  std::printf("%sNRMSE %.4f %% over %lld clocks and 7 switches\n", tag.c_str(), 100.0 * value_nrmse,
              (long long)(to - from));
  expect(bit.saturated_clocks == 0, tag + "no saturation");
  expect(value_nrmse <= 0.0025, tag + "NRMSE within 0.25 %");

  // No step at a switch: the error of the 64 groups after each switch stays
  // within twice the error of the 64 groups before it
  for (size_t k = 1; single && k < bit.marker_clocks.size(); ++k) {
    auto error = [&](int64_t a, int64_t b) {
      double sum = 0.0;
      for (int64_t m = a; m < b; ++m) {
        for (int l = 0; l < kLanes; ++l) {
          std::complex<double> y(bit.out[size_t(m)].lane[l].re, bit.out[size_t(m)].lane[l].im);
          sum += std::norm(y - dbl.out_double[size_t(m)][size_t(l)]);
        }
      }
      return std::sqrt(sum / double(kLanes * (b - a)));
    };
    const int64_t at = bit.marker_clocks[k];
    const double before = error(at - 64, at);
    const double after = error(at, at + 64);
    expect(after <= 2.0 * before + 0.5, tag + "no step at switch " + std::to_string(k) + ", RMS " +
                                            std::to_string(before) + " before and " + std::to_string(after) +
                                            " after");
  }
}

}  // namespace

int main(int argc, char** argv) {
  std::string test;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
  }
  if (!test.empty() && test != "model_check") {
    std::printf("FAIL unknown case %s\n", test.c_str());
    return 1;
  }

  check_cw_accuracy(Build::W, 11, false);
  check_cw_accuracy(Build::M, 12, false);
  check_cw_accuracy(Build::W, 13, true);
  check_cw_accuracy(Build::M, 14, true);
  check_cw_switch(Build::W);
  check_cw_switch(Build::M);
  check_dc_hold();
  check_cw_double(Build::W);
  check_cw_double(Build::M);
  check_cw_triggers();
  check_cw_still(Build::W);
  check_cw_still(Build::M);
  check_cw_descriptor();
  check_crossing();
  check_step_keys();
  check_step_transform();
  check_rebase();
  check_step_plan();
  check_step_hold();
  check_cw_end_count();
  check_step_output(Build::W);
  check_step_output(Build::M);
  check_step_output_cw(Build::W);
  check_step_output_cw(Build::M);
  check_rotator();
  check_rates();
  check_rate_bins();
  check_moments();
  check_doppler_scene(Build::W);
  check_doppler_scene(Build::M);
  check_doppler_descriptor();
  check_grouping();
  check_crc();
  check_descriptor();
  check_triggers();
  check_agc();
  check_agc_update();
  check_gauss();
  check_amplitude_pairs();
  check_amplitude_bound();
  check_sample_path(Build::W);
  check_sample_path(Build::M);
  std::printf("%s model_check, %d failures\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
