// =============================================================================
// prt_model.h : Potto-RTS transaction-level reference model
// =============================================================================

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <string>
#include <vector>

namespace prt {

// =============================================================================
// Constants, as in prt_pkg
// =============================================================================

constexpr int kLanes = 4;
constexpr int kMaxChannels = 4;
constexpr int kTaps = 32;
constexpr int kSampleW = 16;
constexpr int kCoefW = 18;
constexpr int kTreeW = 41;
constexpr int kPriMin = 3840;
constexpr int kPriMax = 38400;
constexpr int kCpiMax = 1024;
constexpr int kEarlyMax = 384;
constexpr int kLateMax = 16;
constexpr int kCoarseMax = 16384;
constexpr int kWindowClocks = 2048;
constexpr int kGuardClocks = 64;
constexpr int kSyncStages = 3;
constexpr int kGlitchMax = 8;
constexpr int kAlignClocks = kSyncStages + kGlitchMax + kLateMax;
constexpr int kLatIngress = kAlignClocks + 3;
constexpr int kLatCoarse = 6;
constexpr int kLatTaps = 26;
constexpr int kLatAgc = 10;
constexpr int kLatencyClocks = kLatIngress + kLatCoarse + kLatTaps + kLatAgc;
constexpr int kLatencyMaxClocks = 80;
constexpr int kUpdateOverhead = 256;
constexpr int kMaxTargets = 64;
constexpr int kMaxScatterers = 4;
constexpr int kMaxPaths = 8;
constexpr int kAntennaEntries = 256;
constexpr int kClutterCells = 1024;
constexpr int kLogDepth = 64;
constexpr int kRateW = 32;
constexpr int kAlphaW = 30;
constexpr int kBetaW = 28;
constexpr int kMomentW = 32;
constexpr int kBinShiftMax = 16;
constexpr int kBetaOffsetW = 16;
constexpr int kSegmentClocks = 4;
constexpr int kTriggerOffsetW = 10;
constexpr int kCwLeadClocks = 48;
constexpr int kNoticeLeadClocks = 144;
constexpr int kCwNoticeMinClocks = kLateMax + 11;
constexpr int kAgcLeadClocks = 14;
constexpr int kStepSamples = 16384;
constexpr int kCrossNone = 15;
constexpr int kStepCountMax = 7;
constexpr int kMembersMax = 4095;
constexpr double kClockHz = 384e6;
constexpr double kLightSpeed = 299792458.0;

enum class Build { W = 0, M = 1 };

inline int channels(Build b) { return b == Build::W ? 1 : 4; }
inline int samples_per_clock(Build b) { return b == Build::W ? 4 : 1; }
inline int tap_delay_max(Build b) { return b == Build::W ? 8190 : 2046; }

enum class Mode { BitTrue, Double };

// =============================================================================
// Samples and converter groups
// =============================================================================

struct Cplx16 {
  int16_t re = 0;
  int16_t im = 0;
  bool operator==(const Cplx16& o) const { return re == o.re && im == o.im; }
  bool operator!=(const Cplx16& o) const { return !(*this == o); }
};

struct AdcGroup {
  uint8_t valid = 0xF;
  uint8_t ovr = 0;
  std::array<Cplx16, kLanes> lane{};
};

struct DacGroup {
  uint8_t valid = 0;
  uint8_t ovr = 0;
  std::array<Cplx16, kLanes> lane{};
  bool pulse_marker = false;
  bool cpi_marker = false;
};

// =============================================================================
// Error log and reason codes, as in prt_pkg
// =============================================================================

enum LogCode : int {
  LOG_NONE = 0,
  LOG_GLITCH = 1,
  LOG_EARLY = 2,
  LOG_MISSING = 3,
  LOG_LATE = 4,
  LOG_LOCK_LOST = 5,
  LOG_OVERRANGE = 6,
  LOG_GAP = 7,
  LOG_ENVELOPE_MISS = 8,
  LOG_SET_LATE = 9,
  LOG_SET_STALE = 10,
  LOG_DESC_REJECT = 11,
  LOG_LANE_MISMATCH = 12
};

enum Reason : int {
  REASON_OK = 0,
  REASON_CRC = 1,
  REASON_BUDGET = 2,
  REASON_WINDOW = 3,
  REASON_STEP = 4,
  REASON_RANGE = 5,
  REASON_BUS = 6,
  REASON_BUSY = 7,
  REASON_MODE = 8
};

const char* log_name(int code);
const char* reason_name(int reason);

struct LogEntry {
  int code = LOG_NONE;
  uint32_t pulse = 0;
  uint32_t info = 0;
  bool operator==(const LogEntry& o) const {
    return code == o.code && pulse == o.pulse && info == o.info;
  }
};

std::string to_string(const LogEntry& e);

// =============================================================================
// Arithmetic helpers
// =============================================================================

int64_t sat_signed(int64_t value, int bits, bool* saturated = nullptr);
int64_t sign_extend(uint64_t value, int bits);

// =============================================================================
// Coefficient sets
// =============================================================================

struct Coef {
  int32_t re = 0;
  int32_t im = 0;
};

// Moment of a slot per channel (moment_t), 32-bit signed per component
struct Moment {
  int64_t re = 0;
  int64_t im = 0;
};

struct Slot {
  bool valid = false;
  int delay = 0;
  std::array<Coef, kMaxChannels> w0{};
  std::array<Coef, kMaxChannels> w1{};
  // Intra-pulse Doppler base values: reference rate (2^-34 turn per sample),
  // delay moment C (2^-40 per sample) and phase moments B0, B1 (2^-48 turn
  // per sample)
  int32_t beta_ref = 0;
  std::array<Moment, kMaxChannels> c{};
  std::array<Moment, kMaxChannels> b0{};
  std::array<Moment, kMaxChannels> b1{};
  // Integer-delay steps: crossing index of the key (kCrossNone for a slot
  // that never steps), delay rate of the slot's first member (2^-40 sample
  // per sample) and the number of contributions accumulated, saturating.
  // A slot not taken is all zero.
  int crossing = 0;
  int32_t alpha = 0;
  int members = 0;

  // True when the rotator changes the slot's coefficients within a pulse
  bool moving() const;

  // True when the slot steps its delay at the instants of its crossing
  bool stepping() const { return valid && crossing != kCrossNone; }
};

struct CoefSet {
  bool present = false;
  std::array<Slot, kTaps> slot{};
};

// One contribution in double precision: complex amplitude per channel and
// programmed delay P = N_d - S*Lambda in samples. Within the pulse the delay
// is P + alpha*m and the amplitude amp*exp(-j*2*pi*beta*m), with m the
// transmit sample from the gate start; both rates are zero with intra-pulse
// Doppler off.
struct Contribution {
  double delay = 0.0;
  std::array<std::complex<double>, kMaxChannels> amp{};
  double alpha = 0.0;  // samples per sample
  double beta = 0.0;   // turns per sample
};

struct Gain {
  int shift = 0;
  uint32_t fine = 0x8000;
};

}  // namespace prt
