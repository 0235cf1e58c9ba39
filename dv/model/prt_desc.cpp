// =============================================================================
// prt_desc.cpp : scene descriptor, CRC-32 and acceptance checks
// =============================================================================

#include "prt_desc.h"

#include "prt_cw.h"

namespace prt {

// =============================================================================
// CRC-32, reflected polynomial 0xEDB88320
// =============================================================================

namespace {

struct CrcTable {
  std::array<uint32_t, 256> entry{};
  CrcTable() {
    for (uint32_t i = 0; i < 256; ++i) {
      uint32_t c = i;
      for (int bit = 0; bit < 8; ++bit) c = (c & 1u) ? (c >> 1) ^ 0xEDB88320u : c >> 1;
      entry[i] = c;
    }
  }
};

const CrcTable crc_table;

}  // namespace

uint32_t crc32(const uint8_t* data, size_t length, uint32_t crc) {
  crc = ~crc;
  for (size_t i = 0; i < length; ++i) crc = crc_table.entry[(crc ^ data[i]) & 0xFFu] ^ (crc >> 8);
  return ~crc;
}

// =============================================================================
// Bit fields of a beat
// =============================================================================

namespace {

void put(std::vector<uint8_t>& bytes, int beat, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = beat * kBeatBytes * 8 + lsb + i;
    uint8_t mask = uint8_t(1u << (bit % 8));
    if ((value >> i) & 1u) {
      bytes[bit / 8] |= mask;
    } else {
      bytes[bit / 8] &= uint8_t(~mask);
    }
  }
}

uint64_t get(const std::vector<uint8_t>& bytes, int beat, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = beat * kBeatBytes * 8 + lsb + i;
    if ((bytes[bit / 8] >> (bit % 8)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

uint64_t mask(int width) { return width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1; }

}  // namespace

// =============================================================================
// Counts
// =============================================================================

int Scene::scatterer_count() const {
  int count = 0;
  for (uint32_t t = 0; t < targets && t < kMaxTargets; ++t) {
    count += int(target[t].scatterers > kMaxScatterers ? kMaxScatterers : target[t].scatterers);
  }
  return count;
}

int Scene::contribution_count() const {
  int count = 0;
  for (uint32_t t = 0; t < targets && t < kMaxTargets; ++t) {
    uint32_t scatterers = target[t].scatterers > kMaxScatterers ? kMaxScatterers : target[t].scatterers;
    for (uint32_t s = 0; s < scatterers; ++s) {
      uint32_t paths = scat[t * kMaxScatterers + s].paths;
      count += int(paths > kMaxPaths ? kMaxPaths : paths);
    }
  }
  return count;
}

// =============================================================================
// Encode and decode
// =============================================================================

std::vector<uint8_t> encode(const Scene& s, bool corrupt_crc) {
  std::vector<uint8_t> bytes(kDescBytes, 0);

  // Header
  put(bytes, 0, 0, 32, s.magic);
  put(bytes, 0, 32, 32, s.scene_id);
  put(bytes, 0, 64, 7, s.targets);
  put(bytes, 1, 0, 16, s.pri);
  put(bytes, 1, 16, 11, s.cpi_len);
  put(bytes, 1, 32, 9, s.early);
  put(bytes, 1, 48, 5, s.late);
  put(bytes, 1, 64, 15, s.coarse_delay);
  put(bytes, 1, 80, 16, s.gate_delay);
  put(bytes, 1, 96, 16, s.gate_width);
  put(bytes, 1, 112, 16, s.arm_window);
  put(bytes, 2, 0, 40, s.k_phase);
  put(bytes, 2, 40, 40, s.k_delay);
  put(bytes, 2, 80, 16, s.amp_scale);
  put(bytes, 2, 96, 16, s.path_ratio);
  put(bytes, 2, 112, 6, s.agc_init_shift);
  put(bytes, 3, 0, 16, s.agc_init_fine);
  put(bytes, 3, 16, 16, s.noise_power);
  for (int c = 0; c < kMaxChannels; ++c) put(bytes, 3, 32 + 16 * c, 16, uint64_t(s.chan_phase[c]) & 0xFFFF);
  put(bytes, 3, 96, 32, s.swerling_seed);
  put(bytes, 4, 0, 40, uint64_t(s.platform_x) & mask(40));
  put(bytes, 4, 40, 40, uint64_t(s.platform_y) & mask(40));
  put(bytes, 4, 80, 24, uint64_t(s.platform_vx) & mask(24));
  put(bytes, 4, 104, 24, uint64_t(s.platform_vy) & mask(24));
  put(bytes, 5, 0, 16, uint64_t(s.clutter_a1) & 0xFFFF);
  put(bytes, 5, 16, 16, uint64_t(s.clutter_a2) & 0xFFFF);
  put(bytes, 5, 32, 16, s.clutter_drive);
  put(bytes, 5, 48, 16, s.clutter_indep);
  for (int c = 0; c < kMaxChannels; ++c) put(bytes, 5, 64 + 16 * c, 16, s.clutter_phase[c]);
  put(bytes, 6, 0, 32, s.noise_seed);
  put(bytes, 6, 32, 32, s.clutter_seed);
  put(bytes, 6, 64, 1, s.doppler_enable ? 1 : 0);
  put(bytes, 6, 65, 1, s.cw_mode ? 1 : 0);
  put(bytes, 6, 66, 1, s.update_internal ? 1 : 0);
  put(bytes, 6, 72, 5, s.rate_bin_shift);

  // Targets, two beats each as one 256-bit word
  for (int t = 0; t < kMaxTargets; ++t) {
    const TargetRec& r = s.target[t];
    int beat = kTargetBase + 2 * t;
    put(bytes, beat, 0, 40, uint64_t(r.x) & mask(40));
    put(bytes, beat, 40, 40, uint64_t(r.y) & mask(40));
    put(bytes, beat, 80, 24, uint64_t(r.vx) & mask(24));
    put(bytes, beat, 104, 24, uint64_t(r.vy) & mask(24));
    put(bytes, beat, 128, 8, r.priority);
    put(bytes, beat, 136, 3, r.scatterers);
    put(bytes, beat, 139, 1, r.swerling ? 1 : 0);
    put(bytes, beat, 144, 16, r.rcs_amp);
  }

  // Scatterers
  for (int i = 0; i < kMaxTargets * kMaxScatterers; ++i) {
    const ScatRec& r = s.scat[i];
    int beat = kScatBase + i;
    put(bytes, beat, 0, 24, uint64_t(r.offset_x) & mask(24));
    put(bytes, beat, 24, 24, uint64_t(r.offset_y) & mask(24));
    put(bytes, beat, 48, 16, r.rcs_amp);
    put(bytes, beat, 64, 4, r.paths);
  }

  // Paths, two per beat
  for (int i = 0; i < kMaxTargets * kMaxScatterers * kMaxPaths; ++i) {
    put(bytes, kPathBase + i / 2, 64 * (i % 2), 32, s.path_extra[i]);
  }

  // Antenna table and clutter profile, eight entries per beat
  for (int i = 0; i < kAntennaEntries; ++i) put(bytes, kAntennaBase + i / 8, 16 * (i % 8), 16, s.antenna[i]);
  for (int i = 0; i < kClutterCells; ++i) put(bytes, kClutterBase + i / 8, 16 * (i % 8), 16, s.clutter_profile[i]);

  // CRC over every beat before the CRC beat
  uint32_t crc = crc32(bytes.data(), size_t(kCrcBeat) * kBeatBytes);
  put(bytes, kCrcBeat, 0, 32, corrupt_crc ? ~crc : crc);
  return bytes;
}

Scene decode(const std::vector<uint8_t>& b) {
  Scene s;
  s.magic = uint32_t(get(b, 0, 0, 32));
  s.scene_id = uint32_t(get(b, 0, 32, 32));
  s.targets = uint32_t(get(b, 0, 64, 7));
  s.pri = uint32_t(get(b, 1, 0, 16));
  s.cpi_len = uint32_t(get(b, 1, 16, 11));
  s.early = uint32_t(get(b, 1, 32, 9));
  s.late = uint32_t(get(b, 1, 48, 5));
  s.coarse_delay = uint32_t(get(b, 1, 64, 15));
  s.gate_delay = uint32_t(get(b, 1, 80, 16));
  s.gate_width = uint32_t(get(b, 1, 96, 16));
  s.arm_window = uint32_t(get(b, 1, 112, 16));
  s.k_phase = get(b, 2, 0, 40);
  s.k_delay = get(b, 2, 40, 40);
  s.amp_scale = uint32_t(get(b, 2, 80, 16));
  s.path_ratio = uint32_t(get(b, 2, 96, 16));
  s.agc_init_shift = uint32_t(get(b, 2, 112, 6));
  s.agc_init_fine = uint32_t(get(b, 3, 0, 16));
  s.noise_power = uint32_t(get(b, 3, 16, 16));
  for (int c = 0; c < kMaxChannels; ++c) s.chan_phase[c] = int32_t(sign_extend(get(b, 3, 32 + 16 * c, 16), 16));
  s.swerling_seed = uint32_t(get(b, 3, 96, 32));
  s.platform_x = sign_extend(get(b, 4, 0, 40), 40);
  s.platform_y = sign_extend(get(b, 4, 40, 40), 40);
  s.platform_vx = int32_t(sign_extend(get(b, 4, 80, 24), 24));
  s.platform_vy = int32_t(sign_extend(get(b, 4, 104, 24), 24));
  s.clutter_a1 = int32_t(sign_extend(get(b, 5, 0, 16), 16));
  s.clutter_a2 = int32_t(sign_extend(get(b, 5, 16, 16), 16));
  s.clutter_drive = uint32_t(get(b, 5, 32, 16));
  s.clutter_indep = uint32_t(get(b, 5, 48, 16));
  for (int c = 0; c < kMaxChannels; ++c) s.clutter_phase[c] = uint32_t(get(b, 5, 64 + 16 * c, 16));
  s.noise_seed = uint32_t(get(b, 6, 0, 32));
  s.clutter_seed = uint32_t(get(b, 6, 32, 32));
  s.doppler_enable = get(b, 6, 64, 1) != 0;
  s.cw_mode = get(b, 6, 65, 1) != 0;
  s.update_internal = get(b, 6, 66, 1) != 0;
  s.rate_bin_shift = uint32_t(get(b, 6, 72, 5));

  for (int t = 0; t < kMaxTargets; ++t) {
    TargetRec& r = s.target[t];
    int beat = kTargetBase + 2 * t;
    r.x = sign_extend(get(b, beat, 0, 40), 40);
    r.y = sign_extend(get(b, beat, 40, 40), 40);
    r.vx = int32_t(sign_extend(get(b, beat, 80, 24), 24));
    r.vy = int32_t(sign_extend(get(b, beat, 104, 24), 24));
    r.priority = uint32_t(get(b, beat, 128, 8));
    r.scatterers = uint32_t(get(b, beat, 136, 3));
    r.swerling = get(b, beat, 139, 1) != 0;
    r.rcs_amp = uint32_t(get(b, beat, 144, 16));
  }
  for (int i = 0; i < kMaxTargets * kMaxScatterers; ++i) {
    ScatRec& r = s.scat[i];
    int beat = kScatBase + i;
    r.offset_x = int32_t(sign_extend(get(b, beat, 0, 24), 24));
    r.offset_y = int32_t(sign_extend(get(b, beat, 24, 24), 24));
    r.rcs_amp = uint32_t(get(b, beat, 48, 16));
    r.paths = uint32_t(get(b, beat, 64, 4));
  }
  for (int i = 0; i < kMaxTargets * kMaxScatterers * kMaxPaths; ++i) {
    s.path_extra[i] = uint32_t(get(b, kPathBase + i / 2, 64 * (i % 2), 32));
  }
  for (int i = 0; i < kAntennaEntries; ++i) s.antenna[i] = uint16_t(get(b, kAntennaBase + i / 8, 16 * (i % 8), 16));
  for (int i = 0; i < kClutterCells; ++i) s.clutter_profile[i] = uint16_t(get(b, kClutterBase + i / 8, 16 * (i % 8), 16));
  return s;
}

// =============================================================================
// Checks, in the order of their priority
// =============================================================================

int check_fields(const Scene& s, const CheckContext& context) {
  // Range
  bool range_ok = s.magic == kDescMagic && s.targets <= kMaxTargets && s.pri >= kPriMin &&
                  s.pri <= kPriMax && s.cpi_len >= 1 && s.cpi_len <= kCpiMax && s.early <= kEarlyMax &&
                  s.late <= kLateMax && s.coarse_delay <= kCoarseMax && s.gate_width >= 1 &&
                  s.agc_init_shift <= 40 && s.rate_bin_shift <= kBinShiftMax;
  for (uint32_t t = 0; range_ok && t < s.targets; ++t) {
    if (s.target[t].scatterers > kMaxScatterers) range_ok = false;
    for (uint32_t k = 0; range_ok && k < s.target[t].scatterers; ++k) {
      if (s.scat[t * kMaxScatterers + k].paths > kMaxPaths) range_ok = false;
    }
  }
  if (!range_ok) return REASON_RANGE;
  if (cw_range_reason(s, context.clutter_enable) != REASON_OK) return REASON_RANGE;

  // Budget and window against the scene's own PRI_min
  int pri_min = s.pri_min();
  int half = (s.contribution_count() + 1) / 2;
  int streaming = s.scatterer_count() > half ? s.scatterer_count() : half;
  if (kUpdateOverhead + streaming > pri_min) return REASON_BUDGET;
  long window = long(s.gate_delay) + s.arm_window + s.gate_width + kWindowClocks + kGuardClocks;
  if (!s.cw_mode && window > pri_min) return REASON_WINDOW;

  // Mode and step against the active scene, unless the new one activates at
  // once. A CW run keeps its coarse delay.
  const bool follows = context.scene_active && !context.activates_at_once;
  if (follows && s.cw_mode != context.active.cw_mode) return REASON_MODE;
  if (follows && s.cw_mode) {
    // The new scene's first update must also follow the running one's at
    // the ingress
    const bool step = s.coarse_delay != context.active.coarse_delay ||
                      long(s.pri_min()) + s.gate_delay < long(context.active.gate_delay) + kGuardClocks;
    return step ? REASON_STEP : REASON_OK;
  }
  if (follows) {
    // The new scene's first pulse follows the active scene's last by the
    // new PRI_min (Interface specification, section 4.5)
    const Scene& a = context.active;
    long tail = long(a.gate_delay) + a.arm_window + a.gate_width;
    long lead = long(s.pri_min()) + s.gate_delay;
    if (lead + long(s.coarse_delay) < tail + kWindowClocks + kGuardClocks + long(a.coarse_delay)) {
      return REASON_STEP;
    }
    if (lead < tail) return REASON_STEP;
  }
  return REASON_OK;
}

int check(const std::vector<uint8_t>& bytes, const CheckContext& context) {
  if (context.busy) return REASON_BUSY;
  if (context.misaligned || context.bus_error) return REASON_BUS;
  uint32_t crc = crc32(bytes.data(), size_t(kCrcBeat) * kBeatBytes);
  if (uint32_t(get(bytes, kCrcBeat, 0, 32)) != crc) return REASON_CRC;
  return check_fields(decode(bytes), context);
}

}  // namespace prt
