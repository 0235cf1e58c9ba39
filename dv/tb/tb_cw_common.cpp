// =============================================================================
// tb_cw_common.cpp : scenes and harness steps of the CW tests
// =============================================================================

#include "tb_cw_common.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <tuple>

namespace tb {

using namespace prt;

// =============================================================================
// Scenes
// =============================================================================

uint64_t k_delay_physical() {
  const double samples_per_metre = 2.0 * samples_per_clock(kBuild) * kClockHz / kLightSpeed;
  return uint64_t(std::llround(samples_per_metre / std::ldexp(1.0, 20) * std::ldexp(1.0, 56)));
}

uint64_t k_phase_of(double carrier) {
  return uint64_t(std::llround(2.0 * carrier / kLightSpeed * std::ldexp(1.0, 32)));
}

double range_for(const Scene& s, double programmed) {
  double total = programmed + double(samples_per_clock(kBuild)) * kLatencyClocks;
  return total * std::ldexp(1.0, 56) / double(s.k_delay) / std::ldexp(1.0, 20);
}

int32_t velocity_word(double mps) { return int32_t(std::llround(mps / kClockHz * std::ldexp(1.0, 40))); }

Scene cw_scene(uint32_t id, bool internal, uint32_t cpi_len) {
  Scene s;
  s.cw_mode = true;
  s.update_internal = internal;
  s.scene_id = id;
  s.pri = 3840;
  s.cpi_len = cpi_len;
  s.early = 16;
  s.late = 8;
  s.gate_delay = 32;
  s.gate_width = 256;
  s.coarse_delay = 0;
  s.agc_init_shift = 17;
  s.agc_init_fine = 0x8000;
  s.amp_scale = 0;
  s.k_delay = k_delay_physical();
  s.k_phase = k_phase_of(kCarrierHz);
  for (auto& g : s.antenna) g = 0xFFFF;
  return s;
}

// The amplitude unit keeps the product of target and scatterer RCS on 16
// bits, so the scatterer RCS is full scale, the target RCS sets the level,
// and the scene's amplitude scale is raised for a far target, with the
// targets before it scaled down to match.
void add_target(Scene& s, double programmed, double level, double mps) {
  const double lsb = std::ldexp(1.0, 20);
  int64_t y = std::llround(range_for(s, programmed) * lsb);
  double range = double(y) / lsb;
  double need = level * range * range * 131072.0 / std::ldexp(1.0, 27);
  const double full = 65534.0 / 65536.0;
  if (s.amp_scale == 0 || need / s.amp_scale > full) {
    uint32_t scale = uint32_t(std::min(65535.0, std::ceil(need / full)));
    for (uint32_t t = 0; t < s.targets; ++t) {
      double product = double(s.target[t].rcs_amp - 1) * s.amp_scale / scale;
      s.target[t].rcs_amp = uint32_t(std::max(2.0, std::round(product) + 1.0));
    }
    s.amp_scale = std::max(1u, scale);
  }
  double product = std::min(full, need / s.amp_scale);
  int t = int(s.targets);
  s.targets = uint32_t(t + 1);
  s.target[t].y = y;
  s.target[t].vy = velocity_word(mps);
  s.target[t].scatterers = 1;
  s.target[t].rcs_amp = uint32_t(std::max(2.0, std::round(product * 65536.0) + 1.0));
  s.scat[t * kMaxScatterers].rcs_amp = 0xFFFF;
  s.scat[t * kMaxScatterers].paths = 1;
}

// =============================================================================
// Harness steps
// =============================================================================

uint64_t desc_address(uint64_t base, int slot) { return base + uint64_t(slot) * kDescStride; }

void memory_without_stalls(Env& env) {
  env.memory.config.ar_ready_rate = 1.0;
  env.memory.config.r_valid_rate = 1.0;
  env.memory.config.latency_min = 2;
  env.memory.config.latency_max = 6;
}

void bring_up(Env& env, uint32_t trig_cfg) {
  env.reset(8);
  memory_without_stalls(env);
  env.write(PRT_REG_TRIG_CFG, trig_cfg);
  env.write(PRT_REG_CTRL, kManual);
  env.write(PRT_REG_IRQ_ENABLE, PRT_IRQ_ALL);
}

int64_t enable(Env& env, uint32_t mode) {
  env.write(PRT_REG_CTRL, mode | PRT_CTRL_ENABLE);
  return int64_t(env.input.size());
}

int64_t disable(Env& env) {
  env.write(PRT_REG_CTRL, kManual);
  return int64_t(env.input.size());
}

int64_t write_held(Env& env, uint32_t address, uint32_t data, bool at_once) {
  LiteOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  if (at_once) {
    op.aw_delay = 0;
    op.w_delay = 0;
  }
  const int64_t start = int64_t(env.input.size());
  env.lite.start(op);
  if (!env.run_until([&] { return !env.lite.busy(); }, 1000)) env.error("AXI4-Lite write timed out");
  const LiteOp& done = env.lite.result();
  return start + std::max(done.aw_clock, done.w_clock) + 2;
}

void run_to(Env& env, int64_t clock) {
  int64_t now = int64_t(env.input.size());
  if (clock > now) env.run(clock - now);
}

bool wait_idle(Env& env, int64_t limit) {
  return env.run_until([&] { return (env.read(PRT_REG_STATUS) & PRT_STATUS_IDLE) != 0; }, limit);
}

uint32_t counter(Env& env, int index) { return env.read(PRT_REG_COUNTER(index)); }

TriggerScene trigger_scene(const Scene& s, int64_t arm, int cpis) {
  TriggerScene t;
  t.config = scene_trigger_config(s, arm);
  t.cpis = cpis;
  return t;
}

std::vector<uint8_t> levels_between(const Env& env, int64_t from, int64_t to) {
  to = std::min<int64_t>(to, int64_t(env.trigger_levels.size()));
  std::vector<uint8_t> levels(size_t(std::max<int64_t>(to, 0)), 0);
  for (int64_t n = std::max<int64_t>(from, 0); n < to; ++n) levels[size_t(n)] = env.trigger_levels[size_t(n)];
  return levels;
}

int64_t strobe_after(Env& env, int64_t from, int64_t limit, int step) {
  for (;;) {
    for (int64_t t : env.strobe_clocks) {
      if (t >= from) return t;
    }
    if (int64_t(env.input.size()) > limit) return -1;
    env.run(step);
  }
}

int64_t expected_strobe(const PulseEvent& e, const Scene& s) {
  if (s.update_internal) return e.ref - kInternalRefAfterStrobe;
  if (e.triggered) return e.ref + kStrobeAfterRef;
  return e.ref + std::min<int64_t>(s.late, kLateMax) + kStrobeAfterRef;
}

// =============================================================================
// Records, log and strobes
// =============================================================================

uint64_t record_field(const Record& r, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    if ((r.words[size_t(bit / 32)] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

const Record* find_record(const Env& env, uint32_t cpi) {
  const Record* found = nullptr;
  for (const Record& r : env.records) {
    if (record_field(r, kRecordCpiLsb, 16) == cpi) found = &r;
  }
  return found;
}

void check_record_plan(Env& env, const std::vector<RecordPlan>& plan, const std::string& what) {
  for (const RecordPlan& p : plan) {
    std::string name = what + ": record of CPI " + std::to_string(p.cpi);
    const Record* found = find_record(env, p.cpi);
    if (!found) {
      env.error("no " + name);
      continue;
    }
    std::printf("%s at clock %lld, scene %llX, %llu pulses, broken %llu\n", name.c_str(), (long long)found->cycle,
                (unsigned long long)record_field(*found, kRecordSceneLsb, 32),
                (unsigned long long)record_field(*found, kRecordPulsesLsb, 11),
                (unsigned long long)record_field(*found, kRecordBrokenLsb, 1));
    env.expect_eq(name + " scene_id", p.owner->scene_id, record_field(*found, kRecordSceneLsb, 32));
    env.expect_eq(name + " pulses", p.pulses, record_field(*found, kRecordPulsesLsb, 11));
    env.expect_eq(name + " broken", p.broken, record_field(*found, kRecordBrokenLsb, 1));
    env.expect_eq(name + " trigger_faults", p.trigger_faults, record_field(*found, kRecordTriggerFaultsLsb, 8));
  }
}

std::vector<LogEntry> sorted(std::vector<LogEntry> entries) {
  std::sort(entries.begin(), entries.end(), [](const LogEntry& a, const LogEntry& b) {
    return std::tie(a.code, a.pulse, a.info) < std::tie(b.code, b.pulse, b.info);
  });
  return entries;
}

void check_log(Env& env, const std::string& what, std::vector<LogEntry> expected) {
  std::vector<LogEntry> seen = sorted(env.drain_log());
  expected = sorted(expected);
  if (seen == expected) return;
  env.error(what + ": log has " + std::to_string(seen.size()) + " entries, expected " +
            std::to_string(expected.size()));
  for (const LogEntry& e : expected) std::printf("  expected %s\n", to_string(e).c_str());
  for (const LogEntry& e : seen) std::printf("  seen     %s\n", to_string(e).c_str());
}

std::vector<LogEntry> fault_entries(const TriggerResult& r) {
  std::vector<LogEntry> entries;
  for (const TriggerFault& f : r.faults) entries.push_back(f.entry);
  return entries;
}

TriggerResult joined(const TriggerResult& before, const TriggerResult& after) {
  TriggerResult all = before;
  all.pulses.insert(all.pulses.end(), after.pulses.begin(), after.pulses.end());
  all.faults.insert(all.faults.end(), after.faults.begin(), after.faults.end());
  all.triggers += after.triggers;
  all.glitches += after.glitches;
  all.early += after.early;
  all.missing += after.missing;
  all.late += after.late;
  all.lock_lost += after.lock_lost;
  return all;
}

void check_strobes(Env& env, const TriggerResult& all, const std::vector<const Scene*>& scene_of,
                   const std::string& what) {
  int wrong = 0;
  for (size_t k = 0; k < all.pulses.size(); ++k) {
    int64_t want = expected_strobe(all.pulses[k], *scene_of[k]);
    int64_t seen = k < env.strobe_clocks.size() ? env.strobe_clocks[k] : -1;
    if (seen == want) continue;
    if (wrong++ < 8) {
      std::printf("ERROR %s: update %zu of scene %X strobed at clock %lld, expected %lld\n", what.c_str(), k,
                  unsigned(scene_of[k]->scene_id), (long long)seen, (long long)want);
    }
  }
  if (wrong) env.error(what + ": " + std::to_string(wrong) + " update strobes misplaced");
}

// =============================================================================
// Model runs
// =============================================================================

std::vector<CwUpdatePlan> cw_updates(const std::vector<PulseEvent>& events,
                                     const std::vector<const Scene*>& scene_of) {
  std::vector<CwUpdatePlan> updates;
  for (size_t k = 0; k < events.size(); ++k) {
    CwUpdatePlan u;
    u.event = events[k];
    u.scene = scene_of[k];
    u.scene_first = k == 0 || scene_of[k] != scene_of[k - 1];
    updates.push_back(u);
  }
  return updates;
}

std::vector<CwUpdatePlan> one_scene(const std::vector<PulseEvent>& events, const Scene& s) {
  return cw_updates(events, std::vector<const Scene*>(events.size(), &s));
}

PulseCommand update_command(const std::vector<CwUpdatePlan>& updates, size_t k) {
  const CwUpdatePlan& u = updates[k];
  PulseCommand command;
  command.pulse = u.event.pulse & 0xFFFF;
  command.cpi_first = u.event.cpi_first;
  command.scene_first = u.scene_first;
  command.offset = (k > 0 && !u.scene_first) ? updates[k - 1].event.offset : 0;
  return command;
}

SaturationCounts saturation_counts(SceneBitTrue& model, const std::vector<CwUpdatePlan>& updates,
                                   const SamplePathResult& bit) {
  SaturationCounts counts;
  for (size_t k = 0; k < updates.size(); ++k) {
    const CwUpdatePlan& u = updates[k];
    const BtSet set = model.compute(*u.scene, update_command(updates, k));
    auto found = bit.rotator_saturations.find(u.event.pulse);
    const int rotated = found == bit.rotator_saturations.end() ? 0 : found->second;
    counts.set.push_back(set.counts.coef_saturations);
    counts.rotated.push_back(rotated);
    counts.set_by_cpi[u.event.cpi].push_back(set.counts.coef_saturations);
    counts.rotated_by_cpi[u.event.cpi].push_back(rotated);
  }
  return counts;
}

SamplePathConfig cw_config(Mode mode) {
  SamplePathConfig config;
  config.build = kBuild;
  config.mode = mode;
  config.initial_gain = kUnity;
  config.cw_mode = true;
  return config;
}

std::vector<PulsePlay> closed_plays(const std::vector<CwUpdatePlan>& updates,
                                   const std::vector<std::pair<size_t, int64_t>>& closes) {
  std::vector<PulsePlay> plays = cw_plays(updates, kBuild, Mode::BitTrue);
  for (const auto& close : closes) {
    PulsePlay& closed = plays[close.first];
    closed.gate_width = int(std::clamp<int64_t>(close.second - closed.gate_start, 0, INT32_MAX));
  }
  return plays;
}

void describe_mismatches(const Env& env, const SamplePathResult& bit, int64_t from, int64_t to,
                         const std::string& what) {
  to = std::min<int64_t>(to, std::min<int64_t>(int64_t(env.output.size()), int64_t(bit.out.size())));
  std::vector<int64_t> bounds = bit.marker_clocks;
  bounds.insert(bounds.begin(), from);
  bounds.push_back(to);
  int updates = 0;
  int shown = 0;
  for (size_t k = 0; k + 1 < bounds.size(); ++k) {
    int64_t first = -1;
    int count = 0;
    for (int64_t m = std::max(from, bounds[k]); m < std::min(to, bounds[k + 1]); ++m) {
      const DacGroup& want = bit.out[size_t(m)];
      const DacGroup& seen = env.output[size_t(m)].dac;
      bool same = want.pulse_marker == seen.pulse_marker && want.cpi_marker == seen.cpi_marker && want.ovr == seen.ovr;
      for (int l = 0; l < kLanes; ++l) same = same && want.lane[size_t(l)] == seen.lane[size_t(l)];
      if (same) continue;
      if (first < 0) first = m;
      ++count;
    }
    if (count == 0) continue;
    ++updates;
    if (shown++ >= 6) continue;
    std::printf("%s: %s %lld, %d clocks differ, the first %lld clocks after it (output clock %lld)\n", what.c_str(),
                k == 0 ? "before the first marker at" : "after the marker at", (long long)bounds[k], count,
                (long long)(first - bounds[k]), (long long)first);
  }
  std::printf("%s: %d of %zu update intervals differ\n", what.c_str(), updates, bounds.size() - 1);
}

void expect_markers(Env& env, const SamplePathResult& r, int64_t from, int64_t to, const std::string& what) {
  to = std::min<int64_t>(to, int64_t(env.output.size()));
  uint64_t seen = 0;
  uint64_t want = 0;
  for (int64_t m = from; m < to; ++m) seen += env.output[size_t(m)].dac.pulse_marker;
  for (int64_t c : r.marker_clocks) want += c >= from && c < to;
  env.expect_eq(what, want, seen);
}

void expect_quiet(Env& env, int64_t gate_close, int coarse, int64_t to, const std::string& what) {
  const int64_t quiet = gate_close + coarse + kLatencyClocks + kWindowClocks + 64;
  to = std::min<int64_t>(to, int64_t(env.output.size()));
  for (int64_t m = quiet; m < to; ++m) {
    bool zero = true;
    for (int l = 0; l < kLanes; ++l) zero = zero && env.output[size_t(m)].dac.lane[size_t(l)] == Cplx16{};
    if (!zero) {
      env.error(what + ": output not zero at clock " + std::to_string(m) + " after the drain");
      return;
    }
  }
}

TriggerResult check_pulsed(Env& env, const Scene& p, int64_t from, const TriggerConfig& config, int count,
                           const std::string& what, const std::vector<AdcGroup>* input) {
  TriggerResult triggers = decide_triggers(levels_between(env, from, int64_t(env.trigger_levels.size())), config);
  std::vector<PlanPulse> plan;
  for (size_t k = 0; k < triggers.pulses.size(); ++k) {
    PlanPulse q;
    q.event = triggers.pulses[k];
    q.scene = &p;
    q.scene_index = int64_t(k);
    plan.push_back(q);
  }
  SamplePathResult bit = expected_output(input ? *input : env.input, plan, Mode::BitTrue, kUnity);
  env.compare(bit, from + kLatencyClocks, int64_t(env.output.size()), what);
  env.expect_eq(what + ": pulses", uint64_t(count), triggers.pulses.size());
  return triggers;
}

// =============================================================================
// Echo phase of impulse runs
// =============================================================================

double range_for_inverse(const Scene& s, double metres) {
  double total = metres * std::ldexp(1.0, 20) * double(s.k_delay) / std::ldexp(1.0, 56);
  return total - double(samples_per_clock(kBuild)) * kLatencyClocks;
}

void impulse_stimulus(Env& env, int64_t spacing, int amplitude) {
  env.stimulus = [=](int64_t clock, AdcGroup& g) {
    g.valid = 0xF;
    g.ovr = 0;
    for (int l = 0; l < kLanes; ++l) {
      int64_t n = kBuild == Build::W ? 4 * clock + l : clock;
      g.lane[size_t(l)] = {int16_t(n % spacing == 0 ? amplitude : 0), 0};
    }
  };
}

int64_t impulse_spacing() { return kBuild == Build::W ? 257 : 67; }

std::vector<DacGroup> port_output(const Env& env) {
  std::vector<DacGroup> groups;
  for (const OutputClock& o : env.output) groups.push_back(o.dac);
  return groups;
}

struct PhaseStats {
  int count = 0;
  double sum2 = 0.0;
  double worst = 0.0;
  void add(double degrees) {
    ++count;
    sum2 += degrees * degrees;
    worst = std::max(worst, std::fabs(degrees));
  }
  double rms() const { return count ? std::sqrt(sum2 / count) : 0.0; }
};

// Every echo of every impulse, each a run of nonzero samples of the double
// model, is summed over the run and one sample either side in the output
// and in the model. The phase of the ratio is the carrier phase error of
// that contribution at that transmit sample, and the sums hold whatever
// integer delay either side chose. Echoes within 16 clocks of a switch are
// also counted apart.
void check_echo_phase(Env& env, const std::vector<DacGroup>& output, const Scene& s, const SamplePathResult& dbl,
                      const SamplePathResult& bit, int64_t from, int64_t to, const std::string& what,
                      bool enforce) {
  const int spc = samples_per_clock(kBuild);
  const int chans = channels(kBuild);
  const int64_t spacing = impulse_spacing();
  to = std::min<int64_t>(to, std::min<int64_t>(int64_t(output.size()), int64_t(dbl.out_double.size())));
  std::vector<int64_t> residues;
  for (uint32_t t = 0; t < s.targets; ++t) {
    double programmed = range_for_inverse(s, double(s.target[t].y) / std::ldexp(1.0, 20));
    residues.push_back(((int64_t(std::floor(programmed)) % spacing) + spacing) % spacing);
  }
  // The bit-true model is measured the same way, to tell a miss of the
  // specification from one of the RTL, and its figures are only reported
  auto fail = [&](const std::string& text) {
    if (enforce) env.error(text);
  };
  std::vector<PhaseStats> per_target(residues.size());
  PhaseStats at_switch;
  double error_power = 0.0;
  double signal_power = 0.0;
  auto rtl = [&](int channel, int64_t q) -> std::complex<double> {
    int64_t m = kBuild == Build::W ? q / 4 : q;
    int lane = kBuild == Build::W ? int(q % 4) : channel;
    const Cplx16& v = output[size_t(m)].lane[size_t(lane)];
    return {double(v.re), double(v.im)};
  };
  auto model = [&](int channel, int64_t q) -> std::complex<double> {
    int64_t m = kBuild == Build::W ? q / 4 : q;
    int lane = kBuild == Build::W ? int(q % 4) : channel;
    return dbl.out_double[size_t(m)][size_t(lane)];
  };
  for (int channel = 0; channel < chans; ++channel) {
    int64_t q = from * spc;
    const int64_t end = to * spc - 2;
    while (q < end) {
      if (std::abs(model(channel, q)) < 1.0) {
        ++q;
        continue;
      }
      int64_t first = q;
      while (q < end && (std::abs(model(channel, q)) >= 1.0 || std::abs(model(channel, q + 1)) >= 1.0)) ++q;
      std::complex<double> seen = 0.0;
      std::complex<double> want = 0.0;
      for (int64_t i = first - 1; i <= q; ++i) {
        std::complex<double> a = rtl(channel, i);
        std::complex<double> b = model(channel, i);
        seen += a;
        want += b;
        error_power += std::norm(a - b);
        signal_power += std::norm(b);
      }
      double degrees = std::arg(seen * std::conj(want)) * 180.0 / M_PI;
      int64_t delay = ((first - int64_t(spc) * kLatencyClocks) % spacing + spacing) % spacing;
      size_t nearest = 0;
      for (size_t i = 1; i < residues.size(); ++i) {
        auto gap = [&](int64_t r) {
          return std::min((delay - r + spacing) % spacing, (r - delay + spacing) % spacing);
        };
        if (gap(residues[i]) < gap(residues[nearest])) nearest = i;
      }
      per_target[nearest].add(degrees);
      int64_t clock = first / spc;
      for (int64_t marker : bit.marker_clocks) {
        if (std::llabs(clock - marker) <= 16) {
          at_switch.add(degrees);
          break;
        }
      }
    }
  }
  double nrmse = signal_power > 0 ? std::sqrt(error_power / signal_power) : 0.0;
  std::printf("%s: NRMSE %.4f%% over the echoes (target at most %.2f%%)\n", what.c_str(), 100.0 * nrmse,
              100.0 * kNrmseLimit);
  for (size_t i = 0; i < per_target.size(); ++i) {
    std::printf("%s: target %zu at %.0f m/s, %d echoes, phase error %.4f deg RMS, worst %.4f deg\n", what.c_str(), i,
                double(s.target[i].vy) * kClockHz / std::ldexp(1.0, 40), per_target[i].count, per_target[i].rms(),
                per_target[i].worst);
    if (per_target[i].count < 100) fail(what + ": too few echoes of target " + std::to_string(i));
    if (per_target[i].rms() > kPhaseRmsLimit) fail(what + ": phase error above 0.05 deg RMS");
    if (per_target[i].worst > kPhaseMaxLimit) fail(what + ": phase error above 0.25 deg");
  }
  std::printf("%s: %d echoes within 16 clocks of a switch, phase error %.4f deg RMS, worst %.4f deg\n", what.c_str(),
              at_switch.count, at_switch.rms(), at_switch.worst);
  if (at_switch.count == 0) fail(what + ": no echo near a switch");
  if (nrmse > kNrmseLimit) fail(what + ": NRMSE above 0.25%");
}

}  // namespace tb
