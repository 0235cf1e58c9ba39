// =============================================================================
// tb_cw_common.h : scenes and harness steps of the CW tests
// =============================================================================

#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "prt_cw.h"
#include "prt_record.h"
#include "tb_env.h"

namespace tb {

// =============================================================================
// Constants
// =============================================================================

constexpr uint32_t kManual    = PRT_AGC_MANUAL << PRT_CTRL_AGC_MODE_SHIFT;
constexpr uint32_t kAutomatic = PRT_AGC_AUTO << PRT_CTRL_AGC_MODE_SHIFT;
const prt::Gain    kUnity{17, 0x8000};

// Glitch filter of 4 with a missing limit of 3, or of 1
constexpr uint32_t kTrigDefault    = 0x304;
constexpr uint32_t kTrigOneMissing = 0x104;
constexpr int      kGlitchDefault  = 4;
constexpr int      kMissingDefault = 3;

// Descriptor slots of a bench lie 64 KB apart from its own base
constexpr uint64_t kDescStride = 0x0010000;

// A trigger's strobe comes 10 clocks after its reference, and an internal
// strobe NOTICE_LEAD_CLOCKS + 1 clocks before it
constexpr int kStrobeAfterRef         = 10;
constexpr int kInternalRefAfterStrobe = prt::kNoticeLeadClocks + 1;

// After a disable, STATUS.IDLE rises D + 2,122 clocks after the first closed
// input clock, and the last record is written in the clock before
constexpr int kDrainClocks = prt::kLatencyClocks + prt::kDrainEndClocks;

constexpr double kCarrierHz = 10e9;

// Status record fields from bit 0
constexpr int kRecordSetFaultsLsb     = 0;
constexpr int kRecordTriggerFaultsLsb = 8;
constexpr int kRecordCoefSatLsb       = 80;
constexpr int kRecordBrokenLsb        = 166;
constexpr int kRecordPulsesLsb        = 167;
constexpr int kRecordSceneLsb         = 178;
constexpr int kRecordCpiLsb           = 210;

// =============================================================================
// Scenes
// =============================================================================

uint64_t k_delay_physical();
uint64_t k_phase_of(double carrier);

// Range in metres of a programmed delay under the scene's K_delay
double range_for(const prt::Scene& s, double programmed);

// Velocity in 2^-40 m per clock
int32_t velocity_word(double mps);

// A CW scene at 10 GHz with a PRI of 3,840 clocks, a gate delay of 32, the
// physical K_delay, unity initial gain, a flat antenna and no target
prt::Scene cw_scene(uint32_t id, bool internal = false, uint32_t cpi_len = 16);

// One scatterer on the +y axis at a programmed delay, moving along the axis
// (positive away), with its coefficient near level of full scale
void add_target(prt::Scene& s, double programmed, double level, double mps);

// =============================================================================
// Harness steps
// =============================================================================

uint64_t desc_address(uint64_t base, int slot);

// Memory with no stall and a short latency
void memory_without_stalls(Env& env);
void bring_up(Env& env, uint32_t trig_cfg = kTrigDefault);

// Sets or clears the enable and returns the clock after the write
int64_t enable(Env& env, uint32_t mode = kManual);
int64_t disable(Env& env);

// Writes a register and returns the first clock in which the register holds
// the new value, two clocks after the later of the AW and W handshakes
// (Interface specification, section 3.1). With at_once both valids are
// raised in the first clock.
int64_t write_held(Env& env, uint32_t address, uint32_t data, bool at_once = false);

void run_to(Env& env, int64_t clock);
bool wait_idle(Env& env, int64_t limit);
uint32_t counter(Env& env, int index);

prt::TriggerScene trigger_scene(const prt::Scene& s, int64_t arm, int cpis = 0);

// Trigger levels up to clock to, and zero before clock from
std::vector<uint8_t> levels_between(const Env& env, int64_t from, int64_t to);

// First pulse strobe seen at or after clock from, running step clocks at a
// time up to limit, or -1
int64_t strobe_after(Env& env, int64_t from, int64_t limit, int step);

// Strobe of a CW update: after a trigger's reference, after the end of a
// flywheel window, or ahead of an internal reference
int64_t expected_strobe(const prt::PulseEvent& e, const prt::Scene& s);

// =============================================================================
// Records, log and strobes
// =============================================================================

uint64_t record_field(const Record& r, int lsb, int width);

// Latest record of a CPI, or null
const Record* find_record(const Env& env, uint32_t cpi);

struct RecordPlan {
  uint32_t cpi;
  const prt::Scene* owner;
  uint64_t pulses;
  uint64_t broken;
  uint64_t trigger_faults;
};

// Scene, pulses, broken flag and trigger faults of each planned record
void check_record_plan(Env& env, const std::vector<RecordPlan>& plan, const std::string& what);

std::vector<prt::LogEntry> sorted(std::vector<prt::LogEntry> entries);
void check_log(Env& env, const std::string& what, std::vector<prt::LogEntry> expected);
std::vector<prt::LogEntry> fault_entries(const prt::TriggerResult& r);

// Decisions of two runs, the second after the first
prt::TriggerResult joined(const prt::TriggerResult& before, const prt::TriggerResult& after);

// Strobe of every decided update against its scene
void check_strobes(Env& env, const prt::TriggerResult& all, const std::vector<const prt::Scene*>& scene_of,
                   const std::string& what);

// =============================================================================
// Model runs
// =============================================================================

// Updates of a run, each with the scene of its bank; an update starts its
// scene when the scene differs from that of the update before
std::vector<prt::CwUpdatePlan> cw_updates(const std::vector<prt::PulseEvent>& events,
                                          const std::vector<const prt::Scene*>& scene_of);
std::vector<prt::CwUpdatePlan> one_scene(const std::vector<prt::PulseEvent>& events, const prt::Scene& s);

// Scene path command of update k, with the offset of the update before it
// in the same scene
prt::PulseCommand update_command(const std::vector<prt::CwUpdatePlan>& updates, size_t k);

// Coefficient saturations of each update, of its set in the grouper and of
// its rotated coefficients in the sample path, also gathered by CPI. The
// sets are computed by model in the order of the updates.
struct SaturationCounts {
  std::vector<int> set;
  std::vector<int> rotated;
  std::map<uint32_t, std::vector<int>> set_by_cpi;
  std::map<uint32_t, std::vector<int>> rotated_by_cpi;
};

SaturationCounts saturation_counts(prt::SceneBitTrue& model, const std::vector<prt::CwUpdatePlan>& updates,
                                   const prt::SamplePathResult& bit);

prt::SamplePathConfig cw_config(prt::Mode mode = prt::Mode::BitTrue);

// Bit-true plays of runs separated by drains: each listed update has its
// gate closed at the clock paired with it
std::vector<prt::PulsePlay> closed_plays(const std::vector<prt::CwUpdatePlan>& updates,
                                         const std::vector<std::pair<size_t, int64_t>>& closes);

// Where the output differs, update by update: the clocks that differ
// between one marker and the next, and the first of them counted from the
// marker
void describe_mismatches(const Env& env, const prt::SamplePathResult& bit, int64_t from, int64_t to,
                         const std::string& what);

// Pulse markers seen in [from, to) against the model's
void expect_markers(Env& env, const prt::SamplePathResult& r, int64_t from, int64_t to, const std::string& what);

// Nothing but zeros up to clock to once the window of a gate closed at
// gate_close has drained
void expect_quiet(Env& env, int64_t gate_close, int coarse, int64_t to, const std::string& what);

// A pulsed scene enabled at clock from, decided with config on the levels
// since from and compared with the bit-true model from there on, played from
// input (the converter input when null)
prt::TriggerResult check_pulsed(Env& env, const prt::Scene& p, int64_t from, const prt::TriggerConfig& config,
                                int count, const std::string& what,
                                const std::vector<prt::AdcGroup>* input = nullptr);

// =============================================================================
// Echo phase of impulse runs
// =============================================================================

// The hold of the old coefficient up to the switch gives under 0.2 degrees
// at 28 kHz, and output rounding adds about 0.01 degrees
constexpr double kPhaseRmsLimit = 0.05;
constexpr double kPhaseMaxLimit = 0.25;
constexpr double kNrmseLimit    = 0.0025;

// Programmed delay of a range in metres under the scene's K_delay
double range_for_inverse(const prt::Scene& s, double metres);

// Impulses on every channel, one every spacing samples of the channel
void impulse_stimulus(Env& env, int64_t spacing, int amplitude);
int64_t impulse_spacing();

std::vector<prt::DacGroup> port_output(const Env& env);

// Carrier phase of every echo of every impulse against the double model,
// per target and near the switches, and the RMS error over the echoes;
// enforce false only reports the figures
void check_echo_phase(Env& env, const std::vector<prt::DacGroup>& output, const prt::Scene& s,
                      const prt::SamplePathResult& dbl, const prt::SamplePathResult& bit, int64_t from, int64_t to,
                      const std::string& what, bool enforce = true);

}  // namespace tb
