// =============================================================================
// prt_trigger.h : trigger decisions, pulse reference and numbering
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

#include "prt_model.h"

namespace prt {

struct Scene;

struct TriggerConfig {
  int pri = 3840;
  int early = 0;
  int late = 0;
  int glitch_len = 4;
  int missing_limit = 3;
  int cpi_len = 16;
  uint32_t first_pulse = 0;
  uint32_t first_cpi = 0;
  // First clock at which the first trigger of an arming may be accepted
  int64_t arm_clock = 0;
  // Clocks after a loss of lock before the block re-arms
  int64_t rearm_clocks = 0;
  // Continuous-wave scene: each accepted trigger carries its offset. With
  // the internal source the trigger input is ignored, and the updates have
  // their references every pri clocks from arm_clock + kNoticeLeadClocks + 1,
  // with arm_clock the first clock in which the block is ready.
  bool cw = false;
  bool internal = false;
};


// Settings of a scene's own fields, armed from clock arm, with the glitch
// filter and missing limit of TRIG_CFG
TriggerConfig scene_trigger_config(const Scene& scene, int64_t arm, int glitch_len = 4, int missing_limit = 3);

struct PulseEvent {
  int64_t ref = 0;
  uint32_t pulse = 0;
  uint32_t cpi = 0;
  bool cpi_first = false;
  bool triggered = true;
  // CW: accepted trigger less its predicted clock, saturating to 10 bits.
  // Zero for the first trigger after an enable or a loss of lock, a flywheel
  // pulse, an internal update and every pulse of a pulsed scene.
  int offset = 0;
};

struct TriggerFault {
  int64_t clock = 0;
  LogEntry entry;
};

struct TriggerResult {
  std::vector<PulseEvent> pulses;
  std::vector<TriggerFault> faults;
  int triggers = 0;
  int glitches = 0;
  int early = 0;
  int missing = 0;
  int late = 0;
  int lock_lost = 0;
  // CPIs marked broken by a loss of lock, each that of the last pulse
  // issued, which the LOCK_LOST entry names
  std::vector<uint32_t> broken_cpis;
};

// sampled[n] is the trigger level seen at clock edge n; the run ends at the
// end of the vector, and a flywheel pulse is issued only for windows that
// close inside it
TriggerResult decide_triggers(const std::vector<uint8_t>& sampled, const TriggerConfig& config);

// One scene of a run whose scenes change at CPI boundaries. The scene holds
// for cpis CPIs, and the last one for the rest of the run. Only the first
// scene's numbering and arming fields are read.
struct TriggerScene {
  TriggerConfig config;
  int cpis = 0;
};

// As decide_triggers, with the fields of each pulse's own scene. The window
// or internal strobe of a scene's first pulse is placed from the reference
// of the last pulse of the scene before, and a trigger seen after the strobe
// of an internal pulse and before the next window is EARLY.
TriggerResult decide_trigger_scenes(const std::vector<uint8_t>& sampled, const std::vector<TriggerScene>& scenes);

}  // namespace prt
