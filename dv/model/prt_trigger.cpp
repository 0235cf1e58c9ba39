// =============================================================================
// prt_trigger.cpp : trigger decisions, pulse reference and numbering
// =============================================================================

#include "prt_trigger.h"

#include "prt_desc.h"

namespace prt {

namespace {

struct Edge {
  int64_t clock;
  int64_t width;
};

// A trigger event is decided this many clocks after its reference, the
// delay of the synchronizer and the filter
constexpr int64_t kEventClocks = kSyncStages + kGlitchMax - 1;

class Decider {
 public:
  Decider(const TriggerConfig& config, TriggerResult& result) : config_(&config), result_(result) {
    pulse_ = config.first_pulse;
    cpi_ = config.first_cpi;
    arm_clock_ = config.arm_clock;
  }

  Decider(const std::vector<TriggerScene>& scenes, TriggerResult& result)
      : Decider(scenes.front().config, result) {
    scenes_ = &scenes;
  }

  bool internal_source() const { return config_->cw && config_->internal; }

  // Strobe of the next internal pulse, NOTICE_LEAD_CLOCKS + 1 clocks before
  // its reference
  int64_t internal_strobe() const {
    if (!locked_) return arm_clock_;
    return last_ref_ + (config_->pri < 1 ? 1 : config_->pri) - kNoticeLeadClocks - 1;
  }

  void trigger(int64_t t) {
    flywheel_until(t);
    if (!locked_) {
      if (t < arm_clock_) return;
      issue(t, true);
      return;
    }
    int64_t delta = t - last_ref_;
    int64_t open = config_->pri - config_->early;
    int64_t close = config_->pri + config_->late;
    if (delta >= open && delta <= close) {
      issue(t, true, config_->cw ? int(sat_signed(delta - config_->pri, kTriggerOffsetW)) : 0);
    } else if (after_missing_) {
      ++result_.late;
      fault(t, LOG_LATE, uint32_t(delta - late_missed_), last_pulse_);
    } else {
      ++result_.early;
      fault(t, LOG_EARLY, uint32_t(open - delta), pulse_);
    }
  }

  // A pulse of the internal source clears the run of missing triggers
  void internal(int64_t t) {
    missing_run_ = 0;
    issue(t, false);
  }

  void glitch(int64_t t, int64_t width) {
    flywheel_until(t);
    if (!locked_ && t < arm_clock_) return;
    ++result_.glitches;
    fault(t, LOG_GLITCH, uint32_t(width > 15 ? 15 : width), pulse_);
  }

  // Flywheel pulses for every window that closed before clock t, up to a
  // pulse that passes the run to the internal source
  void flywheel_until(int64_t t) {
    while (locked_ && !internal_source() && t > last_ref_ + config_->pri + config_->late) {
      int64_t ref = last_ref_ + config_->pri;
      int64_t decision = ref + config_->late;
      if (config_->missing_limit > 0 && missing_run_ + 1 >= config_->missing_limit) {
        ++result_.lock_lost;
        fault(decision, LOG_LOCK_LOST, uint32_t(config_->missing_limit), last_pulse_);
        result_.broken_cpis.push_back(last_cpi_);
        locked_ = false;
        missing_run_ = 0;
        if (cpi_index_ != 0) {
          cpi_index_ = 0;
          ++cpi_;
        }
        arm_clock_ = decision + config_->rearm_clocks;
        return;
      }
      ++result_.missing;
      ++missing_run_;
      int late = config_->late;
      issue(ref, false);
      fault(decision, LOG_MISSING, 0, last_pulse_);
      after_missing_ = true;
      late_missed_ = late;
    }
  }

 private:
  void issue(int64_t ref, bool triggered, int offset = 0) {
    PulseEvent event;
    event.ref = ref;
    event.offset = offset;
    event.pulse = pulse_;
    event.cpi = cpi_;
    event.cpi_first = cpi_index_ == 0;
    event.triggered = triggered;
    result_.pulses.push_back(event);
    last_pulse_ = pulse_;
    last_cpi_ = cpi_;
    ++pulse_;
    if (++cpi_index_ >= (config_->cpi_len < 1 ? 1 : config_->cpi_len)) {
      cpi_index_ = 0;
      ++cpi_;
      next_scene();
    }
    if (triggered) {
      ++result_.triggers;
      missing_run_ = 0;
    }
    // Only a flywheel pulse makes an event before the next window LATE,
    // and the caller marks it
    after_missing_ = false;
    last_ref_ = ref;
    locked_ = true;
  }

  // The next scene takes over with the first pulse of a CPI
  void next_scene() {
    if (!scenes_ || scene_ + 1 >= scenes_->size()) return;
    if (++scene_cpis_ < (*scenes_)[scene_].cpis) return;
    scene_cpis_ = 0;
    ++scene_;
    config_ = &(*scenes_)[scene_].config;
  }

  void fault(int64_t clock, int code, uint32_t info, uint32_t pulse) {
    TriggerFault f;
    f.clock = clock;
    f.entry.code = code;
    f.entry.pulse = pulse & 0xFFFF;
    f.entry.info = info;
    result_.faults.push_back(f);
  }

  const TriggerConfig* config_;
  const std::vector<TriggerScene>* scenes_ = nullptr;
  size_t scene_ = 0;
  int scene_cpis_ = 0;
  int late_missed_ = 0;
  TriggerResult& result_;
  bool locked_ = false;
  bool after_missing_ = false;
  int64_t last_ref_ = 0;
  int64_t arm_clock_ = 0;
  uint32_t pulse_ = 0;
  uint32_t last_pulse_ = 0;
  uint32_t last_cpi_ = 0;
  uint32_t cpi_ = 0;
  int cpi_index_ = 0;
  int missing_run_ = 0;
};

}  // namespace

TriggerConfig scene_trigger_config(const Scene& scene, int64_t arm, int glitch_len, int missing_limit) {
  TriggerConfig c;
  c.pri = int(scene.pri);
  c.early = int(scene.early);
  c.late = int(scene.late);
  c.cpi_len = int(scene.cpi_len);
  c.glitch_len = glitch_len;
  c.missing_limit = missing_limit;
  c.arm_clock = arm;
  c.cw = scene.cw_mode;
  c.internal = scene.cw_mode && scene.update_internal;
  return c;
}

TriggerResult decide_triggers(const std::vector<uint8_t>& sampled, const TriggerConfig& config) {
  TriggerResult result;
  Decider decider(config, result);
  int64_t length = int64_t(sampled.size());

  // Internal source: no trigger is read and no fault is logged
  if (config.cw && config.internal) {
    const int64_t pri = config.pri < 1 ? 1 : config.pri;
    // The strobe of each update comes kNoticeLeadClocks + 1 clocks before
    // its reference, and only strobes inside the run are issued
    for (int64_t t = config.arm_clock + kNoticeLeadClocks + 1; t - kNoticeLeadClocks - 1 < length; t += pri) {
      decider.internal(t);
    }
    return result;
  }

  int64_t filter = config.glitch_len < 1 ? 1 : (config.glitch_len > kGlitchMax ? kGlitchMax : config.glitch_len);

  // Rising edges in clock order, each with its high run
  for (int64_t t = 0; t < length; ++t) {
    if (!sampled[t] || (t > 0 && sampled[t - 1])) continue;
    int64_t width = 0;
    while (t + width < length && sampled[t + width]) ++width;
    if (width >= filter) {
      decider.trigger(t);
    } else if (t + width < length) {
      decider.glitch(t, width);
    }
  }

  // Windows that close before the end of the run
  decider.flywheel_until(length);
  return result;
}

TriggerResult decide_trigger_scenes(const std::vector<uint8_t>& sampled, const std::vector<TriggerScene>& scenes) {
  TriggerResult result;
  if (scenes.empty()) return result;
  Decider decider(scenes, result);
  const int64_t length = int64_t(sampled.size());
  const int glitch_len = scenes.front().config.glitch_len;
  const int64_t filter = glitch_len < 1 ? 1 : (glitch_len > kGlitchMax ? kGlitchMax : glitch_len);

  // Rising edges in clock order, each with its high run
  std::vector<Edge> edges;
  for (int64_t t = 0; t < length; ++t) {
    if (!sampled[t] || (t > 0 && sampled[t - 1])) continue;
    int64_t width = 0;
    while (t + width < length && sampled[t + width]) ++width;
    edges.push_back({t, width});
  }

  size_t next = 0;
  for (;;) {
    if (decider.internal_source()) {
      // Events decided before the strobe belong to the internal pulse and
      // are ignored
      int64_t strobe = decider.internal_strobe();
      if (strobe >= length) break;
      while (next < edges.size() && edges[next].clock + kEventClocks < strobe) ++next;
      decider.internal(strobe + kNoticeLeadClocks + 1);
      continue;
    }
    if (next >= edges.size()) {
      decider.flywheel_until(length);
      if (decider.internal_source()) continue;
      break;
    }
    const Edge& edge = edges[next];
    decider.flywheel_until(edge.clock);
    if (decider.internal_source()) continue;
    ++next;
    if (edge.width >= filter) {
      decider.trigger(edge.clock);
    } else if (edge.clock + edge.width < length) {
      decider.glitch(edge.clock, edge.width);
    }
  }
  return result;
}

}  // namespace prt
