// =============================================================================
// tb_env.cpp : top-level harness models and environment
// =============================================================================

#include "tb_env.h"

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "Vprt_top.h"
#ifndef PRT_GATE
#include "Vprt_top___024root.h"
#endif
#include "prt_scene_bt.h"
#include "prt_scene_double.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

using namespace prt;

// =============================================================================
// Converter
// =============================================================================

AdcGroup Converter::next() {
  AdcGroup g;
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  std::uniform_int_distribution<int> sample(-config.amplitude, config.amplitude);
  int64_t phase = config.period > 0 ? count_ % config.period : count_;
  ++count_;

  // The periodic generator is seeded only when a period is given, because
  // seeding takes longer than the rest of the clock
  const bool periodic = config.period > 0;
  if (periodic) {
    std::mt19937 repeat(uint32_t(seed_ * 2654435761u + uint32_t(phase)));
    for (int l = 0; l < kLanes; ++l) g.lane[l] = {int16_t(sample(repeat)), int16_t(sample(repeat))};
  }
  for (int l = 0; l < kLanes; ++l) {
    if (!periodic && config.full_scale) {
      g.lane[l] = {-32768, -32768};
    } else if (!periodic) {
      g.lane[l] = {int16_t(sample(rng_)), int16_t(sample(rng_))};
    }
    if (chance(rng_) < config.ovr_rate) g.ovr |= uint8_t(1u << l);
  }
  if (chance(rng_) < config.gap_rate) {
    g.valid = kBuild == Build::W ? 0x0 : uint8_t(1u << (rng_() % 4));
    if (kBuild == Build::M) g.valid ^= 0xF;
  } else if (kBuild == Build::W && chance(rng_) < config.partial_rate) {
    g.valid = uint8_t(1 + rng_() % 14);
  }
  return g;
}

// =============================================================================
// Trigger
// =============================================================================

void Trigger::pulse(double rise_ps, double width_ps) { intervals_.push_back({rise_ps, rise_ps + width_ps}); }

void Trigger::at_cycle(int64_t cycle, double offset_ps, int width_clocks) {
  double rise = double(cycle) * kClockPs - offset_ps;
  pulse(rise, width_clocks * kClockPs);
}

bool Trigger::level(int64_t cycle) const {
  double edge = double(cycle) * kClockPs;
  for (const auto& i : intervals_) {
    if (i.first <= edge && edge < i.second) return true;
  }
  return false;
}

// =============================================================================
// AXI4 memory
// =============================================================================

void AxiMemory::write(uint64_t address, const std::vector<uint8_t>& bytes) {
  for (size_t i = 0; i < bytes.size(); ++i) bytes_[address + i] = bytes[i];
}

void AxiMemory::reset() {
  queue_.clear();
  beat_ = 0;
  ar_ready_ = false;
  r_valid_ = false;
}

void AxiMemory::drive(Vprt_top* top, int64_t cycle) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  ar_ready_ = chance(rng_) < config.ar_ready_rate;
  top->i_axi_arready = ar_ready_;

  // A beat once offered stays until taken
  if (!r_valid_ && !queue_.empty() && cycle >= queue_.front().ready_at && chance(rng_) < config.r_valid_rate) {
    r_valid_ = true;
  }
  top->i_axi_rvalid = r_valid_;
  if (r_valid_) {
    const Burst& b = queue_.front();
    uint64_t address = b.address + uint64_t(beat_) * 16;
    int resp = 0;
    for (const Region& r : errors_) {
      if (address >= r.low && address < r.high) resp = r.resp;
    }
    for (int w = 0; w < 4; ++w) {
      uint32_t word = 0;
      for (int k = 0; k < 4; ++k) {
        auto it = bytes_.find(address + uint64_t(4 * w + k));
        word |= uint32_t(it == bytes_.end() ? 0 : it->second) << (8 * k);
      }
      top->i_axi_rdata[w] = word;
    }
    top->i_axi_rid = b.id;
    top->i_axi_rresp = resp;
    top->i_axi_rlast = beat_ == b.beats - 1;
  } else {
    for (int w = 0; w < 4; ++w) top->i_axi_rdata[w] = 0;
    top->i_axi_rid = 0;
    top->i_axi_rresp = 0;
    top->i_axi_rlast = 0;
  }
}

void AxiMemory::sample(Vprt_top* top, int64_t cycle, std::vector<std::string>& faults) {
  if (top->o_axi_arvalid && ar_ready_) {
    Burst b;
    b.address = top->o_axi_araddr;
    b.beats = int(top->o_axi_arlen) + 1;
    b.id = int(top->o_axi_arid);
    std::uniform_int_distribution<int> latency(config.latency_min, config.latency_max);
    b.ready_at = cycle + latency(rng_);
    if (top->o_axi_arburst != 1) faults.push_back("AXI arburst is not INCR");
    if (top->o_axi_arsize != 4) faults.push_back("AXI arsize is not 16 bytes");
    if (b.address % 16) faults.push_back("AXI araddr not 16-byte aligned");
    if ((b.address & ~uint64_t(0xFFF)) != ((b.address + uint64_t(b.beats) * 16 - 1) & ~uint64_t(0xFFF))) {
      faults.push_back("AXI burst crosses a 4 KB boundary");
    }
    queue_.push_back(b);
    ++bursts_;
  }
  if (r_valid_ && top->o_axi_rready) {
    r_valid_ = false;
    if (++beat_ == queue_.front().beats) {
      beat_ = 0;
      queue_.pop_front();
    }
  }
}

// =============================================================================
// AXI4-Lite driver
// =============================================================================

void AxiLite::start(const LiteOp& op) {
  op_ = op;
  op_.done = false;
  active_ = true;
  clock_ = 0;
  std::uniform_int_distribution<int> wait(0, std::max(0, max_wait));
  aw_wait_ = wait(rng_);
  w_wait_ = wait(rng_);
  if (op.aw_delay >= 0) aw_wait_ = op.aw_delay;
  if (op.w_delay >= 0) w_wait_ = op.w_delay;
  ar_wait_ = std::max(0, op.ar_delay);
  aw_done_ = w_done_ = ar_done_ = false;
  b_ready_ = r_ready_ = false;
  write_over_ = !op.write;
  read_over_ = op.write && !op.read_too;
}

void AxiLite::drive(Vprt_top* top) {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  top->i_axil_awvalid = 0;
  top->i_axil_wvalid = 0;
  top->i_axil_arvalid = 0;
  top->i_axil_awprot = 0;
  top->i_axil_arprot = 0;
  b_ready_ = chance(rng_) < ready_rate;
  r_ready_ = chance(rng_) < ready_rate;
  top->i_axil_bready = b_ready_;
  top->i_axil_rready = r_ready_;
  if (!active_) return;
  if (!write_over_) {
    top->i_axil_awaddr = op_.address;
    top->i_axil_wdata = op_.data;
    top->i_axil_wstrb = op_.strobe;
    top->i_axil_awvalid = !aw_done_ && aw_wait_ <= 0;
    top->i_axil_wvalid = !w_done_ && w_wait_ <= 0;
  }
  if (!read_over_) {
    top->i_axil_araddr = op_.write ? op_.read_address : op_.address;
    top->i_axil_arvalid = !ar_done_ && ar_wait_ <= 0;
  }
}

void AxiLite::sample(Vprt_top* top) {
  if (!active_) return;
  --aw_wait_;
  --w_wait_;
  --ar_wait_;
  if (!write_over_) {
    if (top->i_axil_awvalid && top->o_axil_awready) {
      aw_done_ = true;
      op_.aw_clock = clock_;
    }
    if (top->i_axil_wvalid && top->o_axil_wready) {
      w_done_ = true;
      op_.w_clock = clock_;
    }
    if (top->o_axil_bvalid && b_ready_) {
      op_.resp = top->o_axil_bresp;
      op_.response_clock = clock_;
      write_over_ = true;
    }
  }
  if (!read_over_) {
    if (top->i_axil_arvalid && top->o_axil_arready) {
      ar_done_ = true;
      op_.ar_clock = clock_;
    }
    if (top->o_axil_rvalid && r_ready_) {
      if (op_.write) {
        op_.read_data = top->o_axil_rdata;
        op_.read_resp = top->o_axil_rresp;
      } else {
        op_.data = top->o_axil_rdata;
        op_.resp = top->o_axil_rresp;
      }
      op_.response_clock = clock_;
      read_over_ = true;
    }
  }
  if (write_over_ && read_over_) {
    op_.done = true;
    active_ = false;
  }
  ++clock_;
}

// =============================================================================
// Environment
// =============================================================================

Env::Env(int argc, char** argv, uint32_t seed_value)
    : converter(seed_value * 7 + 1),
      memory(seed_value * 11 + 2),
      lite(seed_value * 13 + 3),
      seed(seed_value),
      rng_(seed_value) {
  context_.reset(new VerilatedContext);
  context_->commandArgs(argc, argv);
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+coverage=", 0) == 0) coverage_file_ = arg.substr(10);
  }
  top_.reset(new Vprt_top(context_.get()));
  top_->i_clk = 0;
  top_->i_rst_n = 0;
  top_->i_trigger = 0;
  top_->i_adc_valid = 0;
  top_->eval();
}

Env::~Env() {
  top_->final();
#if VM_COVERAGE
  if (!coverage_file_.empty()) context_->coveragep()->write(coverage_file_.c_str());
#endif
}

void Env::error(const std::string& text) {
  if (errors_ < 20) std::printf("ERROR cycle %lld: %s\n", (long long)(cycle_ - origin_), text.c_str());
  ++errors_;
}

bool Env::need_probes() {
  if (kInternalProbes) return true;
  error("test refused: it reads internal signals, which the netlist build does not have");
  return false;
}

void Env::expect_eq(const std::string& what, uint64_t expected, uint64_t seen) {
  if (expected != seen) {
    char text[256];
    std::snprintf(text, sizeof(text), "%s expected 0x%llx seen 0x%llx", what.c_str(), (unsigned long long)expected,
                  (unsigned long long)seen);
    error(text);
  }
}

void Env::tick() {
  Vprt_top* top = top_.get();
  int64_t rel = cycle_ - origin_;

  // Inputs of this cycle
  AdcGroup g = converter.next();
  if (stimulus && !in_reset_) stimulus(rel, g);
  top->i_adc_valid = g.valid;
  top->i_adc_ovr = g.ovr;
  for (int l = 0; l < kLanes; ++l) top->i_adc_data[l] = uint32_t(uint16_t(g.lane[l].re)) | (uint32_t(uint16_t(g.lane[l].im)) << 16);
  bool level = !in_reset_ && trigger.level(rel);
  top->i_trigger = level;
  lite.drive(top);
  memory.drive(top, cycle_);
  if (in_reset_) {
    // The interconnect is reset with the block
    top->i_axi_arready = 0;
    top->i_axi_rvalid = 0;
  }

  top->i_clk = 0;
  top->eval();

  // Outputs of this cycle, registered at the previous edge
  std::vector<std::string> faults;
  if (!in_reset_) {
    input.push_back(g);
    trigger_levels.push_back(level);
    OutputClock o;
    o.dac.valid = top->o_dac_valid;
    o.dac.ovr = top->o_dac_ovr;
    for (int l = 0; l < kLanes; ++l) {
      uint32_t w = top->o_dac_data[l];
      o.dac.lane[l] = {int16_t(w & 0xFFFF), int16_t(w >> 16)};
    }
    o.dac.pulse_marker = top->o_pulse_marker;
    o.dac.cpi_marker = top->o_cpi_marker;
    o.irq = top->o_irq;
    o.record_valid = top->o_record_valid;
    output.push_back(o);
    if (top->o_record_valid) {
      Record r;
      r.cycle = rel;
      for (int w = 0; w < 8; ++w) r.words[w] = top->o_record[w];
      records.push_back(r);
    }
#ifndef PRT_GATE
    // Internal scene path events, read through the model's root members
    const Vprt_top___024root* root = top->rootp;
    if (root->prt_top__DOT__count_timing & 1u) strobe_clocks.push_back(rel - 1);
    if ((root->prt_top__DOT__compute_cmd >> 45) & 1u) compute_clocks.push_back(rel);
    if (root->prt_top__DOT__set_done) set_done_clocks.push_back(rel);
#endif
    if (rel > 0 && top->o_dac_valid != 0xF) faults.push_back("o_dac_valid not all ones after reset");
  } else if (cycle_ > 0) {
    // Nothing is accepted or issued while in reset
    if (top->o_axil_awready || top->o_axil_wready || top->o_axil_arready) faults.push_back("AXI4-Lite ready in reset");
    // Registered outputs clear at the first reset edge, so the first clock
    // of a reset still shows their old values
    if (reset_clocks_ > 0) {
      if (top->o_axi_arvalid) faults.push_back("AXI4 read address in reset");
      if (top->o_dac_valid || top->o_pulse_marker || top->o_cpi_marker || top->o_irq || top->o_record_valid) {
        faults.push_back("output active in reset");
      }
    }
  }
  if (!in_reset_) {
    lite.sample(top);
    memory.sample(top, cycle_, faults);
  }
  for (const std::string& f : faults) error(f);

  context_->timeInc(1);
  top->i_clk = 1;
  top->eval();
  context_->timeInc(1);
  ++cycle_;
  reset_clocks_ = in_reset_ ? reset_clocks_ + 1 : 0;
}

void Env::run(int64_t cycles) {
  for (int64_t i = 0; i < cycles; ++i) tick();
}

bool Env::run_until(const std::function<bool()>& done, int64_t limit) {
  for (int64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    tick();
  }
  return done();
}

void Env::reset(int cycles) {
  in_reset_ = true;
  top_->i_rst_n = 0;
  lite.reset();
  memory.reset();
  run(cycles);
  top_->i_rst_n = 1;
  in_reset_ = false;
  origin_ = cycle_;
  input.clear();
  trigger_levels.clear();
  output.clear();
  records.clear();
  trigger.clear();
  strobe_clocks.clear();
  compute_clocks.clear();
  set_done_clocks.clear();
}

uint32_t Env::read(uint32_t address, int* resp) {
  LiteOp op;
  op.address = address;
  lite.start(op);
  if (!run_until([&] { return !lite.busy(); }, 1000)) error("AXI4-Lite read timed out");
  if (resp) *resp = lite.result().resp;
  return lite.result().data;
}

int Env::write(uint32_t address, uint32_t data, uint8_t strobe) {
  LiteOp op;
  op.write = true;
  op.address = address;
  op.data = data;
  op.strobe = strobe;
  lite.start(op);
  if (!run_until([&] { return !lite.busy(); }, 1000)) error("AXI4-Lite write timed out");
  return lite.result().resp;
}

int Env::doorbell(uint64_t address) {
  write(PRT_REG_DESC_ADDR_LO, uint32_t(address));
  write(PRT_REG_DESC_ADDR_HI, uint32_t(address >> 32) & 0xFF);
  return write(PRT_REG_DOORBELL, PRT_DOORBELL_RING);
}

uint32_t Env::wait_result(int64_t limit) {
  uint32_t result = 0;
  int64_t start = cycle_;
  while (cycle_ - start < limit) {
    result = read(PRT_REG_DESC_RESULT);
    if ((result & PRT_DESC_RESULT_DONE) && !(result & PRT_DESC_RESULT_FETCHING)) return result;
    run(50);
  }
  error("descriptor result timed out");
  return result;
}

int Env::load_scene(const Scene& scene, uint64_t address, bool corrupt_crc) {
  memory.write(address, encode(scene, corrupt_crc));
  doorbell(address);
  return int(wait_result() & PRT_DESC_RESULT_REASON_MASK);
}

std::vector<LogEntry> Env::drain_log() {
  std::vector<LogEntry> entries;
  uint32_t held = read(PRT_REG_LOG_STATUS) & PRT_LOG_COUNT_MASK;
  for (uint32_t i = 0; i < held + 1; ++i) {
    uint32_t info = read(PRT_REG_LOG_DATA_LO);
    uint32_t high = read(PRT_REG_LOG_DATA_HI);
    if (!(high & 0x80000000u)) break;
    LogEntry e;
    e.code = int((high & PRT_LOG_CODE_MASK) >> PRT_LOG_CODE_SHIFT);
    e.pulse = (high & PRT_LOG_PULSE_MASK) >> PRT_LOG_PULSE_SHIFT;
    e.info = info;
    entries.push_back(e);
  }
  return entries;
}

int Env::compare(const SamplePathResult& expected, int64_t from, int64_t to, const std::string& what) {
  int mismatches = 0;
  to = std::min<int64_t>(to, int64_t(output.size()));
  to = std::min<int64_t>(to, int64_t(expected.out.size()));
  for (int64_t m = from; m < to; ++m) {
    const DacGroup& want = expected.out[size_t(m)];
    const DacGroup& seen = output[size_t(m)].dac;
    bool same = want.pulse_marker == seen.pulse_marker && want.cpi_marker == seen.cpi_marker && want.ovr == seen.ovr;
    for (int l = 0; l < kLanes; ++l) same = same && want.lane[l] == seen.lane[l];
    if (!same) {
      if (mismatches < 8) {
        char text[320];
        std::snprintf(text, sizeof(text),
                      "%s output clock %lld: expected marker %d/%d lane0 (%d,%d) ovr %x, seen marker %d/%d lane0 "
                      "(%d,%d) ovr %x",
                      what.c_str(), (long long)m, want.pulse_marker, want.cpi_marker, want.lane[0].re,
                      want.lane[0].im, want.ovr, seen.pulse_marker, seen.cpi_marker, seen.lane[0].re,
                      seen.lane[0].im, seen.ovr);
        std::printf("ERROR %s\n", text);
      }
      ++mismatches;
    }
  }
  if (mismatches) {
    ++errors_;
    std::printf("ERROR %s: %d of %lld output clocks differ\n", what.c_str(), mismatches, (long long)(to - from));
  }
  return mismatches;
}

double Env::compare_double(const SamplePathResult& expected, int64_t from, int64_t to, double tolerance,
                           const std::string& what) {
  int mismatches = 0;
  double error_power = 0.0;
  double signal_power = 0.0;
  to = std::min<int64_t>(to, int64_t(output.size()));
  to = std::min<int64_t>(to, int64_t(expected.out_double.size()));
  for (int64_t m = from; m < to; ++m) {
    const DacGroup& want = expected.out[size_t(m)];
    const DacGroup& seen = output[size_t(m)].dac;
    std::string fault;
    if (want.pulse_marker != seen.pulse_marker || want.cpi_marker != seen.cpi_marker) fault = "marker";
    for (int l = 0; l < kLanes && fault.empty(); ++l) {
      std::complex<double> y = expected.out_double[size_t(m)][l];
      double re = std::max(-32768.0, std::min(32767.0, y.real()));
      double im = std::max(-32768.0, std::min(32767.0, y.imag()));
      if (y == std::complex<double>(0.0, 0.0)) {
        if (seen.lane[l].re != 0 || seen.lane[l].im != 0) fault = "nonzero where no echo";
        continue;
      }
      double dre = seen.lane[l].re - re;
      double dim = seen.lane[l].im - im;
      error_power += dre * dre + dim * dim;
      signal_power += re * re + im * im;
      // The amplitude unit's table approximations, about 1e-4 of each term,
      // add up to a few LSB at full-scale input where terms cancel
      double limit = 5.0 + tolerance * std::abs(std::complex<double>(re, im));
      if (std::fabs(dre) > limit || std::fabs(dim) > limit) fault = "outside tolerance";
      double peak = std::max(std::fabs(y.real()), std::fabs(y.imag()));
      bool ovr = (seen.ovr >> l) & 1u;
      if (peak > 32767.0 * 1.01 && !ovr) fault = "saturated lane without its overrange bit";
      if (peak < 32767.0 * 0.99 && ovr) fault = "overrange bit without saturation";
    }
    if (!fault.empty()) {
      if (mismatches < 8) {
        std::printf("ERROR %s output clock %lld: %s, expected marker %d/%d lane0 (%.1f,%.1f), seen marker %d/%d "
                    "lane0 (%d,%d)\n",
                    what.c_str(), (long long)m, fault.c_str(), want.pulse_marker, want.cpi_marker,
                    expected.out_double[size_t(m)][0].real(), expected.out_double[size_t(m)][0].imag(),
                    seen.pulse_marker, seen.cpi_marker, seen.lane[0].re, seen.lane[0].im);
      }
      ++mismatches;
    }
  }
  if (mismatches) {
    ++errors_;
    std::printf("ERROR %s: %d of %lld output clocks differ\n", what.c_str(), mismatches, (long long)(to - from));
  }
  return signal_power > 0 ? std::sqrt(error_power / signal_power) : 0.0;
}

// =============================================================================
// Model helpers
// =============================================================================

std::vector<Contribution> scene_contributions(const Scene& scene, int64_t pulse_index) {
  auto amplitude = [](const Scene& s, const ScatterGeometry& g, PathContribution& c) {
    // Antenna interpolation, aspect term and path attenuation in double
    double theta = g.look_angle - std::floor(g.look_angle);
    double position = theta * 256.0;
    int a = int(std::floor(position)) & 255;
    double f = position - std::floor(position);
    double gain = (s.antenna[a] * (1.0 - f) + s.antenna[(a + 1) & 255] * f) / 65536.0;
    double aspect = std::pow(std::fabs(std::cos(2.0 * M_PI * theta)), 2.5);
    const TargetRec& t = s.target[g.target];
    const ScatRec& sc = s.scat[g.target * kMaxScatterers + g.scatterer];
    double rcs = (t.rcs_amp / 65536.0) * (sc.rcs_amp / 65536.0);
    double ratio = std::pow(s.path_ratio / 65536.0, c.path);
    double magnitude = s.amp_scale * std::ldexp(1.0, 27) * gain * aspect * rcs * ratio / (c.range * c.range);
    magnitude = std::min(magnitude, 131071.0);
    for (int ch = 0; ch < channels(kBuild); ++ch) {
      double phase = c.phase;
      if (kBuild == Build::M) phase += s.chan_phase[ch] / 32768.0 * std::sin(2.0 * M_PI * g.look_angle);
      c.amp[ch] = std::polar(magnitude / 131072.0, -2.0 * M_PI * phase);
    }
  };
  std::vector<ScatterGeometry> geometry = scene_geometry(scene, pulse_index);
  std::vector<PathContribution> paths = scene_paths(scene, kBuild, geometry, amplitude);

  // Slot overflow and out-of-window drops, in priority order
  return group_contributions(paths, kBuild, int(scene.coarse_delay)).accepted;
}

SamplePathResult expected_output(const std::vector<AdcGroup>& input, const std::vector<PlanPulse>& pulses, Mode mode,
                                 const Gain& gain, const PathSetting& setting) {
  std::vector<PulsePlay> plays;
  SceneBitTrue scene_path(kBuild);
  for (const PlanPulse& p : pulses) {
    PulsePlay play;
    play.pulse = p.event.pulse;
    play.cpi = p.event.cpi;
    play.cpi_first = p.event.cpi_first;
    play.gate_start = p.envelope ? p.gate_start : p.event.ref + p.scene->gate_delay;
    play.gate_width = p.envelope ? p.gate_width : int(p.scene->gate_width);
    play.coarse = int(p.scene->coarse_delay);
    play.gain = p.gain;
    play.scene_first = p.scene_index == 0;
    play.scene_gain = {int(p.scene->agc_init_shift), p.scene->agc_init_fine};
    play.scene = p.scene;
    play.set.present = true;
    if (mode == Mode::BitTrue) {
      PulseCommand command;
      command.pulse = p.event.pulse & 0xFFFF;
      command.cpi_first = p.event.cpi_first;
      command.scene_first = p.scene_index == 0;
      play.set = scene_path.compute(*p.scene, command).set;
    } else if (setting.kept_from_bit_true) {
      PulseCommand command;
      command.pulse = p.event.pulse & 0xFFFF;
      command.cpi_first = p.event.cpi_first;
      command.scene_first = p.scene_index == 0;
      BtSet set = scene_path.compute(*p.scene, command);
      kept_contributions(*p.scene, kBuild, p.scene_index, set, swerling_roots(*p.scene, scene_path),
                         &play.contributions);
    } else if (p.scene->targets > 0) {
      play.contributions = scene_contributions(*p.scene, p.scene_index);
    }
    plays.push_back(play);
  }
  SamplePathConfig config;
  config.build = kBuild;
  config.mode = mode;
  config.initial_gain = gain;
  config.agc_automatic = setting.agc_automatic;
  config.agc_target = setting.agc_target;
  config.dc_enable = setting.dc_enable;
  config.dc_shift = setting.dc_shift;
  config.dc_from = setting.dc_from;
  config.clutter_enable = setting.clutter_enable;
  config.noise_enable = setting.noise_enable;
  return run_sample_path(input, plays, config);
}

std::map<std::string, TestFunction>& registry() {
  static std::map<std::string, TestFunction> tests;
  return tests;
}

}  // namespace tb
