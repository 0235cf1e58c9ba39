// =============================================================================
// prt_sample.cpp : sample path model, gate to AGC output
// =============================================================================

#include "prt_sample.h"

#include <algorithm>
#include <cmath>
#include <limits>
#include <stdexcept>

#include "prt_clutter.h"
#include "prt_cw.h"
#include "prt_echo.h"
#include "prt_rotator.h"

namespace prt {

// =============================================================================
// Helpers
// =============================================================================

int64_t sat_signed(int64_t value, int bits, bool* saturated) {
  int64_t high = (int64_t(1) << (bits - 1)) - 1;
  int64_t low = -(int64_t(1) << (bits - 1));
  bool hit = value > high || value < low;
  if (saturated) *saturated = hit;
  return hit ? (value > high ? high : low) : value;
}

int64_t sign_extend(uint64_t value, int bits) {
  uint64_t sign = uint64_t(1) << (bits - 1);
  value &= (bits >= 64) ? ~uint64_t(0) : (uint64_t(1) << bits) - 1;
  return int64_t((value ^ sign) - sign);
}

int16_t agc_output(int64_t tree, const Gain& gain, bool* saturated) {
  if (gain.shift < 0 || gain.shift > 40) throw std::runtime_error("AGC shift out of range");
  __int128 product = __int128(tree) * __int128(gain.fine);
  __int128 rounded = (product + (__int128(1) << (14 + gain.shift))) >> (15 + gain.shift);
  __int128 high = 32767;
  __int128 low = -32768;
  bool hit = rounded > high || rounded < low;
  if (saturated) *saturated = hit;
  return int16_t(hit ? (rounded > high ? high : low) : rounded);
}

std::complex<int64_t> tap_tree(const CoefSet& set, int channel, const std::vector<std::complex<int64_t>>& coarse,
                               int64_t sample) {
  int64_t re = 0;
  int64_t im = 0;
  if (!set.present) return {0, 0};
  auto at = [&](int64_t index) -> std::complex<int64_t> {
    if (index < 0 || index >= int64_t(coarse.size())) return {0, 0};
    return coarse[size_t(index)];
  };
  for (const Slot& slot : set.slot) {
    if (!slot.valid) continue;
    std::complex<int64_t> x0 = at(sample - slot.delay);
    std::complex<int64_t> x1 = at(sample - slot.delay - 1);
    const Coef& w0 = slot.w0[channel];
    const Coef& w1 = slot.w1[channel];
    re += w0.re * x0.real() - w0.im * x0.imag() + w1.re * x1.real() - w1.im * x1.imag();
    im += w0.re * x0.imag() + w0.im * x0.real() + w1.re * x1.imag() + w1.im * x1.real();
  }
  return {re, im};
}

namespace {

// Tap tree value of one sample with what every tap plays: its valid bit,
// its delay after the steps so far and its rotated coefficients
std::complex<int64_t> rotated_tree(const std::array<TapPlayer::Play, kTaps>& taps, int channel,
                                   const std::vector<std::complex<int64_t>>& coarse, int64_t sample) {
  int64_t re = 0;
  int64_t im = 0;
  auto at = [&](int64_t index) -> std::complex<int64_t> {
    if (index < 0 || index >= int64_t(coarse.size())) return {0, 0};
    return coarse[size_t(index)];
  };
  for (const TapPlayer::Play& tap : taps) {
    if (!tap.valid) continue;
    std::complex<int64_t> x0 = at(sample - tap.delay);
    std::complex<int64_t> x1 = at(sample - tap.delay - 1);
    const Coef& w0 = tap.coefficients.w0[size_t(channel)];
    const Coef& w1 = tap.coefficients.w1[size_t(channel)];
    re += w0.re * x0.real() - w0.im * x0.imag() + w1.re * x1.real() - w1.im * x1.imag();
    im += w0.re * x0.imag() + w0.im * x0.real() + w1.re * x1.imag() + w1.im * x1.real();
  }
  return {re, im};
}

bool set_moving(const CoefSet& set) {
  if (!set.present) return false;
  for (const Slot& slot : set.slot) {
    if (slot.valid && slot.moving()) return true;
  }
  return false;
}

}  // namespace

// =============================================================================
// Automatic gain
// =============================================================================

namespace {

int leading_one(uint64_t value) { return 63 - __builtin_clzll(value); }

}  // namespace

Gain agc_update(uint64_t peak, uint32_t target, const Gain& current) {
  if (peak == 0 || target == 0) return current;
  const int k = leading_one(peak);
  const uint64_t m = k <= 15 ? peak << (15 - k) : peak >> (k - 15);
  const uint64_t i = (m >> 9) & 63u;
  const uint64_t y0 = (uint64_t(1) << 31) / ((uint64_t(1) << 15) + 512u * i + 256u);
  const uint64_t d = (uint64_t(1) << 32) - m * y0;
  const uint64_t r = (y0 * d) >> 31;
  const uint64_t q_value = uint64_t(target) * r;
  const int q = leading_one(q_value);
  const int raw = 16 + k - q;
  Gain gain;
  if (raw < 0) {
    gain.shift = 0;
    gain.fine = 65535;
  } else if (raw > 40) {
    gain.shift = 40;
    gain.fine = uint32_t(q_value >> (q - 14));
  } else {
    gain.shift = raw;
    gain.fine = uint32_t(q_value >> (q - 15));
  }
  return gain;
}

// =============================================================================
// Sample path
// =============================================================================

std::vector<DcGate> dc_gates(const std::vector<PulsePlay>& plays, bool cw_mode) {
  std::vector<DcGate> gates;
  for (const PulsePlay& p : plays) {
    if (p.gate_width <= 0) continue;
    DcGate g;
    g.start = p.gate_start;
    g.end = p.gate_start + p.gate_width;
    g.cw = cw_mode || (p.scene && p.scene->cw_mode);
    if (g.cw && !gates.empty() && gates.back().cw && gates.back().end == g.start) {
      gates.back().end = g.end;
    } else {
      gates.push_back(g);
    }
  }
  return gates;
}

std::vector<AdcGroup> dc_track(const std::vector<AdcGroup>& input, const std::vector<DcGate>& gates,
                               const std::vector<DcSetting>& settings, Build build) {
  const int64_t clocks = int64_t(input.size());
  const size_t count = static_cast<size_t>(clocks);

  // Setting of the update by each group, and of the estimate subtracted
  // from it, the one of the group two before
  std::vector<DcSetting> update(count);
  size_t next = 0;
  DcSetting current;
  for (int64_t m = 0; m < clocks; ++m) {
    while (next < settings.size() && settings[next].from <= m) current = settings[next++];
    update[size_t(m)] = current;
  }
  std::vector<DcSetting> used(count);
  for (int64_t m = 2; m < clocks; ++m) used[size_t(m)] = update[size_t(m - 2)];

  // Gated groups. Over a CW run from g0 to c - 1 the accumulator is neither
  // updated nor cleared, and groups g0 + 2 to c + 2 take the estimate after
  // group g0 - 1 with the setting of group g0.
  std::vector<uint8_t> in_gate(count, 0);
  std::vector<uint8_t> held(count, 0);
  for (const DcGate& g : gates) {
    const int64_t from = std::max<int64_t>(g.start, 0);
    const int64_t to = std::min(g.end, clocks);
    for (int64_t m = from; m < to; ++m) in_gate[size_t(m)] = 1;
    if (!g.cw || from >= to) continue;
    for (int64_t m = from; m < to; ++m) held[size_t(m)] = 1;
    for (int64_t m = from + 2; m <= std::min(to + 2, clocks - 1); ++m) used[size_t(m)] = update[size_t(from)];
  }

  // Accumulators per lane and component; group m subtracts the estimate
  // after the update by group m - 3
  auto estimate = [](int64_t a, int shift) {
    int64_t rounded = shift >= 1 ? (a + (int64_t(1) << (shift - 1))) >> shift : a;
    return sat_signed(rounded, kSampleW, nullptr);
  };
  std::vector<AdcGroup> corrected = input;
  std::array<int64_t, 2 * kLanes> acc{};
  std::vector<std::array<int64_t, 2 * kLanes>> history(count);
  for (int64_t m = 0; m < clocks; ++m) {
    const AdcGroup& g = input[size_t(m)];
    const DcSetting& subtract = used[size_t(m)];
    const DcSetting& own = update[size_t(m)];
    for (int l = 0; l < kLanes; ++l) {
      const bool good = build == Build::W ? g.valid == 0xF : ((g.valid >> l) & 1u) != 0;
      for (int part = 0; part < 2; ++part) {
        const size_t index = size_t(2 * l + part);
        const int64_t x = part ? g.lane[l].im : g.lane[l].re;
        const int64_t dc = m >= 3 && subtract.enable ? estimate(history[size_t(m - 3)][index], subtract.shift) : 0;
        const int16_t y = int16_t(sat_signed(x - dc, kSampleW, nullptr));
        if (part) {
          corrected[size_t(m)].lane[l].im = y;
        } else {
          corrected[size_t(m)].lane[l].re = y;
        }
        if (held[size_t(m)]) continue;
        if (!own.enable) {
          acc[index] = 0;
        } else if (good && !in_gate[size_t(m)]) {
          acc[index] = acc[index] - (acc[index] >> own.shift) + x;
        }
      }
    }
    history[size_t(m)] = acc;
  }
  return corrected;
}

SamplePathResult run_sample_path(const std::vector<AdcGroup>& input, const std::vector<PulsePlay>& pulses,
                                 const SamplePathConfig& config) {
  const int spc = samples_per_clock(config.build);
  const int chans = channels(config.build);
  const int64_t clocks = int64_t(input.size());
  const int64_t samples = clocks * spc;
  SamplePathResult result;

  // DC tracker
  std::vector<AdcGroup> corrected;
  const bool tracking = config.dc_enable || !config.dc_settings.empty();
  if (tracking) {
    std::vector<DcSetting> settings = config.dc_settings;
    if (settings.empty()) settings.push_back({config.dc_from, true, config.dc_shift});
    corrected = dc_track(input, dc_gates(pulses, config.cw_mode), settings, config.build);
  }
  const std::vector<AdcGroup>& source = tracking ? corrected : input;

  // Gate, valid and overrange checks
  std::vector<std::vector<std::complex<int64_t>>> gated(chans, std::vector<std::complex<int64_t>>(samples));
  for (const PulsePlay& p : pulses) {
    PulseCounts& counts = result.pulse_counts[p.pulse];
    for (int64_t n = p.gate_start; n < p.gate_start + p.gate_width && n < clocks; ++n) {
      if (n < 0) continue;
      const AdcGroup& g = source[size_t(n)];
      bool partial = config.build == Build::W && g.valid != 0 && g.valid != 0xF;
      if (partial) ++counts.lane_mismatch;
      for (int l = 0; l < kLanes; ++l) {
        bool valid = (g.valid >> l) & 1u;
        if (partial && config.zero_partial_group) valid = false;
        if (!valid) {
          ++counts.gaps;
          continue;
        }
        if ((g.ovr >> l) & 1u) ++counts.overrange;
        int channel = config.build == Build::W ? 0 : l;
        int64_t sample = config.build == Build::W ? 4 * n + l : n;
        gated[channel][size_t(sample)] = {g.lane[l].re, g.lane[l].im};
      }
    }
  }

  // Coarse delay: each pulse plays its own gate from its release, and the
  // next release ends it
  std::vector<std::vector<std::complex<int64_t>>> coarse(chans, std::vector<std::complex<int64_t>>(samples));
  for (size_t k = 0; k < pulses.size(); ++k) {
    const PulsePlay& p = pulses[k];
    int64_t release = p.gate_start + p.coarse;
    int64_t end = release + p.gate_width;
    if (k + 1 < pulses.size()) end = std::min(end, pulses[k + 1].gate_start + pulses[k + 1].coarse);
    for (int64_t t = release; t < end && t < clocks; ++t) {
      int64_t n = t - p.coarse;
      if (t < 0 || n < 0) continue;
      for (int c = 0; c < chans; ++c) {
        for (int s = 0; s < spc; ++s) coarse[c][size_t(t * spc + s)] = gated[c][size_t(n * spc + s)];
      }
    }
  }

  // Running count of nonzero window samples, so the double mode can skip
  // clocks whose taps all read zero
  std::vector<std::vector<int64_t>> nonzero;
  if (config.mode == Mode::Double) {
    nonzero.assign(chans, std::vector<int64_t>(size_t(samples) + 1, 0));
    for (int c = 0; c < chans; ++c) {
      for (int64_t i = 0; i < samples; ++i) {
        const auto& v = coarse[c][size_t(i)];
        nonzero[c][size_t(i) + 1] = nonzero[c][size_t(i)] + (v.real() != 0 || v.imag() != 0);
      }
    }
  }

  // Taps and AGC, per output clock
  const int64_t out_clocks = clocks + kLatencyClocks;
  result.out.resize(size_t(out_clocks));
  result.out_double.resize(size_t(out_clocks));
  for (const PulsePlay& p : pulses) result.marker_clocks.push_back(p.gate_start + p.coarse + kLatencyClocks);

  size_t active = 0;
  bool have_active = false;
  Gain gain = config.initial_gain;

  // Step plans of the pulses. A set rotates when it has moments or steps.
  std::vector<uint8_t> moving(pulses.size(), 0);
  std::vector<uint8_t> cw(pulses.size(), 0);
  std::vector<StepTiming> timing(pulses.size());
  std::vector<StepPlan> plans(pulses.size());
  for (size_t k = 0; k < pulses.size(); ++k) {
    cw[k] = config.cw_mode || (pulses[k].scene && pulses[k].scene->cw_mode);
    if (cw[k]) {
      timing[k] = cw_step_timing(pulses[k]);
      if (k + 1 < pulses.size()) timing[k].next_switch = result.marker_clocks[k + 1] - result.marker_clocks[k];
    } else {
      timing[k].played = pulses[k].scene ? pulses[k].scene->gate_width : uint32_t(pulses[k].gate_width);
    }
    moving[k] = set_moving(pulses[k].set);
    if (config.mode == Mode::BitTrue && pulses[k].set.present) {
      plans[k] = step_plan(pulses[k].set, config.build, timing[k]);
      for (const auto& steps : plans[k].taps) moving[k] = moving[k] || !steps.empty();
      result.turned_off[pulses[k].pulse] = plans[k].turned_off;
    }
    if (config.mode == Mode::BitTrue && pulses[k].set.present) {
      // The count runs over the scene's gate_width, also for an envelope
      // gate. Loads keep the spacing of their markers, so the next marker
      // of the plan can cut the count short, and the last pulse of the plan
      // counts whole.
      const uint32_t gate = pulses[k].scene ? pulses[k].scene->gate_width : uint32_t(pulses[k].gate_width);
      const int64_t next_load =
          k + 1 < pulses.size() ? result.marker_clocks[k + 1] - result.marker_clocks[k] : kNoNextLoad;
      if (cw[k]) {
        const int count =
            moving[k] ? cw_rotator_saturations(pulses[k], cw_tap_group(result.marker_clocks[k]),
                                               next_load == kNoNextLoad ? kGateOpen : next_load, config.build,
                                               clocks + kLatencyClocks - result.marker_clocks[k])
                      : 0;
        result.rotator_saturations[pulses[k].pulse] = count;
      } else {
        result.rotator_saturations[pulses[k].pulse] =
            moving[k] ? rotator_saturations(pulses[k].set, gate, config.build, next_load) : 0;
      }
    }
  }
  // What every tap of the active pulse plays in the current group
  std::array<TapPlayer, kTaps> players{};
  std::array<TapPlayer::Play, kTaps> playing{};
  result.pulse_gains.assign(pulses.size(), gain);

  // Peak of |s| per output clock, and the output clock of the last CPI-first
  // marker; the 14 clocks before a CPI-first marker are not counted
  const bool automatic = config.agc_automatic && config.mode == Mode::BitTrue;
  std::vector<uint64_t> clock_peak(size_t(out_clocks), 0);
  int64_t cpi_start = 0;
  // The host masks the clutter enable while a CW scene is active
  const bool clutter_on = config.clutter_enable && !config.cw_mode;
  const bool extra = clutter_on || config.noise_enable;
  ClutterNoise clutter_noise(config.build, clutter_on, config.noise_enable);
  if (extra) result.clutter.resize(size_t(out_clocks));
  for (int64_t m = 0; m < out_clocks; ++m) {
    DacGroup& out = result.out[size_t(m)];
    out.valid = 0xF;
    while ((have_active ? active + 1 : 0) < pulses.size()) {
      size_t next = have_active ? active + 1 : 0;
      if (result.marker_clocks[next] > m) break;
      active = next;
      have_active = true;
      if (config.mode == Mode::BitTrue && moving[next]) {
        for (int tap = 0; tap < kTaps; ++tap) {
          players[size_t(tap)] = TapPlayer(pulses[next].set.slot[size_t(tap)], tap, plans[next].taps[size_t(tap)],
                                           timing[next], config.build);
        }
      }
      if (result.marker_clocks[next] == m) {
        out.pulse_marker = true;
        out.cpi_marker = pulses[next].cpi_first;
        if (extra && pulses[next].scene) {
          clutter_noise.marker(*pulses[next].scene, pulses[next].cpi_first, pulses[next].scene_first);
        }
      }
      if (pulses[next].cpi_first && automatic) {
        uint64_t peak = 0;
        for (int64_t j = cpi_start; j <= m - 15; ++j) peak = std::max(peak, clock_peak[size_t(j)]);
        gain = pulses[next].scene_first ? pulses[next].scene_gain : agc_update(peak, config.agc_target, gain);
        result.cpi_peaks.push_back(peak);
        // In CW the last groups before the marker carry echo and count
        // toward the CPI that the marker starts
        cpi_start = cw[next] ? std::max<int64_t>(m - kAgcLeadClocks, 0) : m;
      } else if (pulses[next].cpi_first) {
        gain = pulses[next].gain;
      }
      result.pulse_gains[next] = gain;
    }
    std::array<std::complex<int64_t>, kLanes> added{};
    if (extra) {
      added = clutter_noise.value();
      result.clutter[size_t(m)] = clutter_noise.last_clutter();
    }
    int64_t t = m - kLatencyClocks;
    if (!have_active || t < 0) continue;
    const PulsePlay& p = pulses[active];
    const bool rotating = config.mode == Mode::BitTrue && moving[active];
    const int64_t group = m - result.marker_clocks[active];
    const int64_t next_switch =
        active + 1 < pulses.size() ? result.marker_clocks[active + 1] - result.marker_clocks[active] : kGateOpen;
    if (rotating) {
      for (int tap = 0; tap < kTaps; ++tap) {
        const int phase = tap % kSegmentClocks;
        const int64_t start =
            cw[active] ? cw_segment_used(group, phase, cw_tap_group(result.marker_clocks[active]), next_switch)
                       : segment_start(group, phase);
        playing[size_t(tap)] = players[size_t(tap)].play(start, group);
      }
    }
    const int64_t pulse_sample = int64_t(spc) * (p.gate_start + p.coarse);
    const double echo_start = std::isnan(p.origin) ? double(pulse_sample) : double(spc) * p.coarse + p.origin;

    bool any_saturated = false;
    for (int l = 0; l < kLanes; ++l) {
      int channel = config.build == Build::W ? 0 : l;
      int64_t sample = config.build == Build::W ? 4 * t + l : t;
      if (config.mode == Mode::BitTrue) {
        std::complex<int64_t> tree =
            (rotating ? rotated_tree(playing, channel, coarse[channel], sample)
                      : tap_tree(p.set, channel, coarse[channel], sample)) +
            added[size_t(l)];
        uint64_t magnitude = uint64_t(std::max(std::llabs(tree.real()), std::llabs(tree.imag())));
        clock_peak[size_t(m)] = std::max(clock_peak[size_t(m)], magnitude);
        bool sat_re = false;
        bool sat_im = false;
        out.lane[l].re = agc_output(tree.real(), gain, &sat_re);
        out.lane[l].im = agc_output(tree.imag(), gain, &sat_im);
        if (sat_re || sat_im) {
          out.ovr |= uint8_t(1u << l);
          any_saturated = true;
          ++result.cpi_out_saturations[p.cpi];
        }
      } else {
        std::complex<double> y = 0.0;
        // A moving delay can drift a few samples past either end of the window
        int64_t low = std::max<int64_t>(0, sample - tap_delay_max(config.build) - kDriftMargin);
        int64_t high = std::min<int64_t>(samples - 1, sample + kDriftMargin);
        bool quiet = low > high || nonzero[channel][size_t(high) + 1] == nonzero[channel][size_t(low)];
        static const std::vector<Contribution> kNone;
        auto at = [&](int64_t index) -> std::complex<double> {
          if (index < 0 || index >= samples) return 0.0;
          auto v = coarse[channel][size_t(index)];
          return {double(v.real()), double(v.imag())};
        };
        for (const Contribution& c : quiet ? kNone : p.contributions) {
          y += contribution_echo(c, channel, double(spc) * p.coarse, echo_start, sample, at);
        }
        y += std::complex<double>(double(added[size_t(l)].real()), double(added[size_t(l)].imag())) *
             std::ldexp(1.0, -17);
        result.out_double[size_t(m)][l] = y * std::ldexp(double(gain.fine), 17 - 15 - gain.shift);
      }
    }
    if (any_saturated) ++result.saturated_clocks;
  }
  return result;
}

}  // namespace prt
