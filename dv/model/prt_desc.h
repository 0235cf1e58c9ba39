// =============================================================================
// prt_desc.h : scene descriptor, CRC-32 and acceptance checks
// =============================================================================

#pragma once

#include <array>
#include <cstdint>
#include <vector>

#include "prt_model.h"

namespace prt {

// =============================================================================
// Layout, in 16-byte beats
// =============================================================================

constexpr uint32_t kDescMagic = 0x31545250u;
constexpr int kBeatBytes = 16;
constexpr int kHeaderBeats = 8;
constexpr int kTargetBase = 8;
constexpr int kScatBase = 136;
constexpr int kPathBase = 392;
constexpr int kAntennaBase = 1416;
constexpr int kClutterBase = 1448;
constexpr int kCrcBeat = 1576;
constexpr int kDescBeats = 1577;
constexpr int kDescBytes = kDescBeats * kBeatBytes;

uint32_t crc32(const uint8_t* data, size_t length, uint32_t crc = 0);

// =============================================================================
// Descriptor fields
// =============================================================================

struct TargetRec {
  int64_t x = 0;
  int64_t y = 0;
  int32_t vx = 0;
  int32_t vy = 0;
  uint32_t priority = 0;
  uint32_t scatterers = 0;
  bool swerling = false;
  uint32_t rcs_amp = 0;
};

struct ScatRec {
  int32_t offset_x = 0;
  int32_t offset_y = 0;
  uint32_t rcs_amp = 0;
  uint32_t paths = 0;
};

struct Scene {
  uint32_t magic = kDescMagic;
  uint32_t scene_id = 0;
  uint32_t targets = 0;
  uint32_t pri = 3840;
  uint32_t cpi_len = 16;
  uint32_t early = 0;
  uint32_t late = 0;
  uint32_t coarse_delay = 0;
  uint32_t gate_delay = 0;
  uint32_t gate_width = 256;
  uint32_t arm_window = 0;
  uint64_t k_phase = 0;
  uint64_t k_delay = 0;
  uint32_t amp_scale = 0;
  uint32_t path_ratio = 39322;
  uint32_t agc_init_shift = 0;
  uint32_t agc_init_fine = 0x8000;
  uint32_t noise_power = 0;
  std::array<int32_t, kMaxChannels> chan_phase{};
  uint32_t swerling_seed = 1;
  int64_t platform_x = 0;
  int64_t platform_y = 0;
  int32_t platform_vx = 0;
  int32_t platform_vy = 0;
  int32_t clutter_a1 = 0;
  int32_t clutter_a2 = 0;
  uint32_t clutter_drive = 0;
  uint32_t clutter_indep = 0;
  std::array<uint32_t, kMaxChannels> clutter_phase{};
  uint32_t noise_seed = 1;
  uint32_t clutter_seed = 1;
  bool doppler_enable = false;
  uint32_t rate_bin_shift = 0;
  // Continuous-wave mode, and its update source: internal every pri clocks
  // when set, trigger when clear
  bool cw_mode = false;
  bool update_internal = false;

  std::array<TargetRec, kMaxTargets> target{};
  std::array<ScatRec, kMaxTargets * kMaxScatterers> scat{};
  std::array<uint32_t, kMaxTargets * kMaxScatterers * kMaxPaths> path_extra{};
  std::array<uint16_t, kAntennaEntries> antenna{};
  std::array<uint16_t, kClutterCells> clutter_profile{};

  int pri_min() const { return int(pri) - int(early); }
  int scatterer_count() const;
  int contribution_count() const;
};

// Encodes the scene into host memory bytes; the CRC beat is filled in
// unless corrupt_crc is set, in which case it is inverted
std::vector<uint8_t> encode(const Scene& scene, bool corrupt_crc = false);
Scene decode(const std::vector<uint8_t>& bytes);

// =============================================================================
// Acceptance checks
// =============================================================================

struct CheckContext {
  bool busy = false;
  bool misaligned = false;
  bool bus_error = false;
  bool scene_active = false;
  bool activates_at_once = false;
  Scene active{};
  // CTRL.CLUTTER_ENABLE when the checks run, which a CW scene must find clear
  bool clutter_enable = false;
};

int check(const std::vector<uint8_t>& bytes, const CheckContext& context);
int check_fields(const Scene& scene, const CheckContext& context);

}  // namespace prt
