// =============================================================================
// tb_env.h : top-level harness models and environment
// =============================================================================

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "prt_desc.h"
#include "prt_model.h"
#include "prt_regs.h"
#include "prt_sample.h"
#include "prt_scene.h"
#include "prt_trigger.h"

class Vprt_top;
class VerilatedContext;

namespace tb {

#ifndef PRT_BUILD
#define PRT_BUILD 0
#endif

constexpr prt::Build kBuild = PRT_BUILD ? prt::Build::M : prt::Build::W;

// A netlist has no internal signals, so its build (PRT_GATE) leaves the scene
// path probes empty and refuses every test that needs them
#ifdef PRT_GATE
constexpr bool kInternalProbes = false;
#else
constexpr bool kInternalProbes = true;
#endif
constexpr double kClockPs = 1e12 / prt::kClockHz;

// =============================================================================
// Converter input
// =============================================================================

struct ConverterConfig {
  int amplitude = 8000;
  double gap_rate = 0.0;      // clocks with no valid lane
  double partial_rate = 0.0;  // W clocks with some lanes valid
  double ovr_rate = 0.0;      // overrange per lane
  bool full_scale = false;    // every sample at -32,768 on I and Q
  int period = 0;             // repeat the samples every period clocks
};

class Converter {
 public:
  explicit Converter(uint32_t seed) : rng_(seed), seed_(seed) {}
  ConverterConfig config;
  prt::AdcGroup next();

 private:
  std::mt19937 rng_;
  uint32_t seed_ = 0;
  int64_t count_ = 0;
};

// =============================================================================
// Asynchronous trigger with sub-clock timing
// =============================================================================

class Trigger {
 public:
  // A high level from rise_ps for width_ps; the clock edge of cycle n is at
  // (n + 1) * kClockPs after the reset release origin
  void pulse(double rise_ps, double width_ps);
  // A trigger whose first sampling edge is cycle n, with the rise placed
  // offset_ps (0 to 1 clock) before that edge
  void at_cycle(int64_t cycle, double offset_ps, int width_clocks);
  bool level(int64_t cycle) const;
  void clear() { intervals_.clear(); }

 private:
  std::vector<std::pair<double, double>> intervals_;
};

// =============================================================================
// AXI4 memory with random latency, stalls and error regions
// =============================================================================

struct MemoryConfig {
  double ar_ready_rate = 0.7;
  double r_valid_rate = 0.8;
  int latency_min = 2;
  int latency_max = 40;
};

class AxiMemory {
 public:
  explicit AxiMemory(uint32_t seed) : rng_(seed) {}
  MemoryConfig config;
  void write(uint64_t address, const std::vector<uint8_t>& bytes);
  // Beats read from [low, high) answer with resp (2 SLVERR, 3 DECERR)
  void error_region(uint64_t low, uint64_t high, int resp) { errors_.push_back({low, high, resp}); }
  void clear_errors() { errors_.clear(); }
  void drive(Vprt_top* top, int64_t cycle);
  void sample(Vprt_top* top, int64_t cycle, std::vector<std::string>& faults);
  void reset();
  int bursts() const { return bursts_; }
  int outstanding() const { return int(queue_.size()); }

 private:
  struct Burst {
    uint64_t address;
    int beats;
    int id;
    int64_t ready_at;
  };
  struct Region {
    uint64_t low;
    uint64_t high;
    int resp;
  };
  std::mt19937 rng_;
  std::map<uint64_t, uint8_t> bytes_;
  std::vector<Region> errors_;
  std::deque<Burst> queue_;
  int beat_ = 0;
  bool ar_ready_ = false;
  bool r_valid_ = false;
  int bursts_ = 0;
};

// =============================================================================
// AXI4-Lite driver
// =============================================================================

struct LiteOp {
  bool write = false;
  uint32_t address = 0;
  uint32_t data = 0;
  uint8_t strobe = 0xF;
  int resp = 0;
  bool done = false;
  // Clocks from the start of the operation to each handshake
  int aw_clock = -1;
  int w_clock = -1;
  int ar_clock = -1;
  int response_clock = -1;
  // A write may carry a read of read_address in parallel, and each valid may
  // be held back a fixed number of clocks (-1 for the driver's own delay)
  bool read_too = false;
  uint32_t read_address = 0;
  uint32_t read_data = 0;
  int read_resp = 0;
  int aw_delay = -1;
  int w_delay = -1;
  int ar_delay = -1;
};

class AxiLite {
 public:
  explicit AxiLite(uint32_t seed) : rng_(seed) {}
  void start(const LiteOp& op);
  bool busy() const { return active_; }
  const LiteOp& result() const { return op_; }
  void drive(Vprt_top* top);
  void sample(Vprt_top* top);
  void reset() { active_ = false; }
  double ready_rate = 0.7;
  int max_wait = 3;  // largest random delay of awvalid and wvalid

 private:
  std::mt19937 rng_;
  LiteOp op_;
  bool active_ = false;
  int clock_ = 0;
  int aw_wait_ = 0;
  int w_wait_ = 0;
  int ar_wait_ = 0;
  bool aw_done_ = false;
  bool w_done_ = false;
  bool b_ready_ = false;
  bool ar_done_ = false;
  bool r_ready_ = false;
  bool write_over_ = false;
  bool read_over_ = false;
};

// =============================================================================
// Environment
// =============================================================================

struct OutputClock {
  prt::DacGroup dac;
  bool irq = false;
  bool record_valid = false;
};

struct Record {
  int64_t cycle = 0;
  std::array<uint32_t, 8> words{};
};

class Env {
 public:
  Env(int argc, char** argv, uint32_t seed);
  ~Env();

  // Clocks
  void tick();
  void run(int64_t cycles);
  void reset(int cycles);
  int64_t cycle() const { return cycle_; }
  bool run_until(const std::function<bool()>& done, int64_t limit);

  // Registers
  uint32_t read(uint32_t address, int* resp = nullptr);
  int write(uint32_t address, uint32_t data, uint8_t strobe = 0xF);

  // Scenes
  int load_scene(const prt::Scene& scene, uint64_t address, bool corrupt_crc = false);
  int doorbell(uint64_t address);
  uint32_t wait_result(int64_t limit = 200000);
  std::vector<prt::LogEntry> drain_log();

  // Checks
  void error(const std::string& text);
  void expect_eq(const std::string& what, uint64_t expected, uint64_t seen);
  int errors() const { return errors_; }
  // False, with an error, where the build has no internal probes
  bool need_probes();
  int compare(const prt::SamplePathResult& expected, int64_t from, int64_t to, const std::string& what);
  // Markers exact, zero exactly where the double model is zero, and
  // elsewhere within tolerance; returns the RMS error over the RMS signal of
  // the echo clocks
  double compare_double(const prt::SamplePathResult& expected, int64_t from, int64_t to, double tolerance,
                        const std::string& what);

  Converter converter;
  Trigger trigger;
  AxiMemory memory;
  AxiLite lite;
  uint32_t seed;

  // History since the last reset release, indexed by cycle
  std::vector<prt::AdcGroup> input;
  std::vector<uint8_t> trigger_levels;
  std::vector<OutputClock> output;
  std::vector<Record> records;

  // Scene path events inside prt_top, on the same clock count: the pulse
  // strobe (the clock before CNT_PULSES), compute commands and finished sets.
  // A netlist build leaves them empty.
  std::vector<int64_t> strobe_clocks;
  std::vector<int64_t> compute_clocks;
  std::vector<int64_t> set_done_clocks;

  // Converter override, given the clock since reset release and the group
  std::function<void(int64_t, prt::AdcGroup&)> stimulus;

  // Reset release origin, on the free-running cycle count
  int64_t origin() const { return origin_; }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vprt_top> top_;
  int64_t cycle_ = 0;
  int64_t origin_ = 0;
  bool in_reset_ = true;
  int64_t reset_clocks_ = 0;
  int errors_ = 0;
  std::string coverage_file_;
  std::mt19937 rng_;
};

// =============================================================================
// Model helpers
// =============================================================================

// Double-precision contributions of one pulse from the scene and the pulse
// index since the scene's first pulse
std::vector<prt::Contribution> scene_contributions(const prt::Scene& scene, int64_t pulse_index);

// Expected sample path of a run of pulses in trigger mode
struct PlanPulse {
  prt::PulseEvent event;
  const prt::Scene* scene = nullptr;
  int64_t scene_index = 0;
  // Envelope mode: first gated clock and gate length (zero for an empty tag)
  bool envelope = false;
  int64_t gate_start = 0;
  int gate_width = 0;
  // Gain taken at the marker when the pulse is CPI-first
  prt::Gain gain{17, 0x8000};
};

// Automatic AGC towards agc_target, and the DC tracker from input clock
// dc_from on; a double-mode run takes the gains of the bit-true run through
// PlanPulse::gain
struct PathSetting {
  bool agc_automatic = false;
  uint32_t agc_target = 0x4000;
  bool dc_enable = false;
  int dc_shift = 0;
  int64_t dc_from = 0;
  bool clutter_enable = false;
  bool noise_enable = false;
  // Double mode: take the contributions and slots that the bit-true set
  // kept, with the bit-true Swerling draws, instead of grouping in double
  bool kept_from_bit_true = false;
};

prt::SamplePathResult expected_output(const std::vector<prt::AdcGroup>& input, const std::vector<PlanPulse>& pulses,
                                      prt::Mode mode, const prt::Gain& gain, const PathSetting& setting = PathSetting());

using TestFunction = std::function<void(Env&)>;
std::map<std::string, TestFunction>& registry();

struct Register {
  Register(const std::string& name, TestFunction function) { registry()[name] = std::move(function); }
};

}  // namespace tb
