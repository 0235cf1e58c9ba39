// =============================================================================
// prt_model.cpp : names of log codes and reasons
// =============================================================================

#include "prt_model.h"

namespace prt {

const char* log_name(int code) {
  static const char* const names[] = {"NONE",    "GLITCH",        "EARLY",    "MISSING",   "LATE",
                                      "LOCK_LOST", "OVERRANGE",   "GAP",      "ENVELOPE_MISS",
                                      "SET_LATE", "SET_STALE",     "DESC_REJECT", "LANE_MISMATCH"};
  return code >= 0 && code <= LOG_LANE_MISMATCH ? names[code] : "UNKNOWN";
}

const char* reason_name(int reason) {
  static const char* const names[] = {"OK", "CRC", "BUDGET", "WINDOW", "STEP", "RANGE", "BUS", "BUSY", "MODE"};
  return reason >= 0 && reason <= REASON_MODE ? names[reason] : "UNKNOWN";
}

std::string to_string(const LogEntry& e) {
  return std::string(log_name(e.code)) + " pulse " + std::to_string(e.pulse) + " info " + std::to_string(e.info);
}

}  // namespace prt
