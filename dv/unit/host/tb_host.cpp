// =============================================================================
// tb_host.cpp : host interface unit smoke test
// =============================================================================

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <numeric>
#include <set>
#include <string>
#include <vector>

#include "Vprt_host.h"
#include "verilated.h"

namespace {

// =============================================================================
// Constants, from the Interface specification, sections 3 and 4
// =============================================================================

constexpr uint32_t kRegId = 0x000;
constexpr uint32_t kRegVersion = 0x004;
constexpr uint32_t kRegCtrl = 0x008;
constexpr uint32_t kRegStatus = 0x00C;
constexpr uint32_t kRegDescAddrLo = 0x010;
constexpr uint32_t kRegDescAddrHi = 0x014;
constexpr uint32_t kRegDoorbell = 0x018;
constexpr uint32_t kRegDescResult = 0x01C;
constexpr uint32_t kRegSceneActive = 0x020;
constexpr uint32_t kRegScenePending = 0x024;
constexpr uint32_t kRegIrqStatus = 0x028;
constexpr uint32_t kRegIrqEnable = 0x02C;
constexpr uint32_t kRegTrigCfg = 0x030;
constexpr uint32_t kRegAgcTarget = 0x044;
constexpr uint32_t kRegAgcManual = 0x048;
constexpr uint32_t kRegCounterBase = 0x080;
constexpr uint32_t kRegLogStatus = 0x180;
constexpr uint32_t kRegLogDataLo = 0x184;
constexpr uint32_t kRegLogDataHi = 0x188;

constexpr int kCounterAccepted = 12;
constexpr int kCounterRejected = 13;
constexpr int kCounterLogOverflow = 14;
constexpr int kLogEntryBits = 54;

constexpr uint32_t kReasonOk = 0;
constexpr uint32_t kReasonCrc = 1;
constexpr uint32_t kReasonWindow = 3;
constexpr uint32_t kReasonStep = 4;
constexpr uint32_t kReasonRange = 5;
constexpr uint32_t kReasonBus = 6;
constexpr uint32_t kReasonBusy = 7;
constexpr uint32_t kReasonMode = 8;
constexpr uint32_t kLogDescReject = 11;
constexpr uint32_t kCtrlEnable = 0x001;
constexpr uint32_t kCtrlClutterEnable = 0x800;

// CW_NOTICE_MIN_CLOCKS of the package
constexpr int kCwNoticeMinClocks = 27;

// Bit positions in the packed ports
constexpr int kMarkerValidBit = 46;
constexpr int kMarkerPulseLow = 3;
constexpr int kCtrlClutterBit = 93;

constexpr int kBeats = 1577;
constexpr int kBeatBytes = 16;
constexpr int kTargetBase = 8;
constexpr int kScatBase = 136;
constexpr int kPathBase = 392;
constexpr int kAntennaBase = 1416;
constexpr int kClutterBase = 1448;
constexpr int kCrcBeat = 1576;
constexpr int kResultTimeout = 20000;

// =============================================================================
// Bit access on wide ports
// =============================================================================

template <typename W>
uint64_t get_bits(const W& wide, int low, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int index = low + bit;
    uint64_t one = (wide[index / 32] >> (index % 32)) & 1u;
    value |= one << bit;
  }
  return value;
}

template <typename W>
void set_bits(W& wide, int low, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int index = low + bit;
    uint32_t mask = 1u << (index % 32);
    if ((value >> bit) & 1u) {
      wide[index / 32] |= mask;
    } else {
      wide[index / 32] &= ~mask;
    }
  }
}

// Field offsets of scene_t, listed from the most significant field
struct SceneLayout {
  std::vector<std::pair<std::string, int>> fields = {
      {"scene_id", 32},      {"targets", 7},         {"pri", 16},
      {"cpi_len", 11},       {"early", 9},           {"late", 5},
      {"coarse_delay", 15},  {"gate_delay", 16},     {"gate_width", 16},
      {"arm_window", 16},    {"k_phase", 40},        {"k_delay", 40},
      {"amp_scale", 16},     {"path_ratio", 16},     {"agc_init_shift", 6},
      {"agc_init_fine", 16}, {"noise_power", 16},    {"chan_phase", 64},
      {"swerling_seed", 32}, {"platform_x", 40},     {"platform_y", 40},
      {"platform_vx", 24},   {"platform_vy", 24},    {"clutter_a1", 16},
      {"clutter_a2", 16},    {"clutter_drive", 16},  {"clutter_indep", 16},
      {"clutter_phase", 64}, {"noise_seed", 32},     {"clutter_seed", 32},
      {"doppler_enable", 1}, {"rate_bin_shift", 5},   {"cw_mode", 1},
      {"update_internal", 1}};

  int total() const {
    int sum = 0;
    for (const auto& field : fields) sum += field.second;
    return sum;
  }

  std::pair<int, int> find(const std::string& name) const {
    int low = total();
    for (const auto& field : fields) {
      low -= field.second;
      if (field.first == name) return {low, field.second};
    }
    return {-1, 0};
  }
};

// =============================================================================
// Descriptor image and CRC
// =============================================================================

uint32_t crc32_bytes(const uint8_t* data, size_t length) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (uint32_t entry = 0; entry < 256; ++entry) {
      uint32_t value = entry;
      for (int step = 0; step < 8; ++step) {
        value = (value & 1u) ? (value >> 1) ^ 0xEDB88320u : value >> 1;
      }
      table[entry] = value;
    }
    ready = true;
  }
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t index = 0; index < length; ++index) {
    crc = table[(crc ^ data[index]) & 0xFFu] ^ (crc >> 8);
  }
  return ~crc;
}

struct Descriptor {
  std::vector<uint8_t> bytes = std::vector<uint8_t>(kBeats * kBeatBytes, 0);

  void put(int beat, int low, int width, uint64_t value) {
    for (int bit = 0; bit < width; ++bit) {
      int index = beat * 128 + low + bit;
      uint8_t mask = uint8_t(1u << (index % 8));
      if ((value >> bit) & 1u) {
        bytes[index / 8] |= mask;
      } else {
        bytes[index / 8] &= uint8_t(~mask);
      }
    }
  }

  uint64_t get(int beat, int low, int width) const {
    uint64_t value = 0;
    for (int bit = 0; bit < width; ++bit) {
      int index = beat * 128 + low + bit;
      value |= uint64_t((bytes[index / 8] >> (index % 8)) & 1u) << bit;
    }
    return value;
  }

  void seal() {
    put(kCrcBeat, 0, 32, crc32_bytes(bytes.data(), kCrcBeat * kBeatBytes));
  }
};

struct Scene {
  uint32_t id = 0;
  int targets = 0;
  std::vector<int> priority;
  std::vector<int> scatterers;
  std::vector<int> paths;
  std::vector<uint16_t> antenna;
};

uint64_t lcg_state = 12345;
uint32_t next_random() {
  lcg_state = lcg_state * 6364136223846793005ull + 1442695040888963407ull;
  return uint32_t(lcg_state >> 33);
}

// A legal scene: PRI 3,840, gate 500, no early window
Descriptor make_descriptor(Scene& scene, uint32_t id, int targets, int gate_width = 500,
                           int coarse_delay = 100, int gate_delay = 10) {
  Descriptor desc;
  scene.id = id;
  scene.targets = targets;
  scene.priority.assign(64, 0);
  scene.scatterers.assign(64, 0);
  scene.paths.assign(256, 0);
  scene.antenna.assign(256, 0);

  desc.put(0, 0, 32, 0x31545250u);
  desc.put(0, 32, 32, id);
  desc.put(0, 64, 7, uint64_t(targets));
  desc.put(1, 0, 16, 3840);
  desc.put(1, 16, 11, 64);
  desc.put(1, 32, 9, 0);
  desc.put(1, 48, 5, 8);
  desc.put(1, 64, 15, uint64_t(coarse_delay));
  desc.put(1, 80, 16, uint64_t(gate_delay));
  desc.put(1, 96, 16, uint64_t(gate_width));
  desc.put(1, 112, 16, 0);
  desc.put(2, 0, 40, 0x12'3456'789Aull);
  desc.put(2, 40, 40, 0xAB'CDEF'0123ull);
  desc.put(2, 96, 16, 39322);
  desc.put(2, 112, 6, 17);
  desc.put(3, 0, 16, 0x8000);
  desc.put(4, 0, 40, 0x80'0000'0001ull);
  desc.put(6, 32, 32, 0xC0FFEE00u + id);

  for (int target = 0; target < 64; ++target) {
    int priority = int(next_random() % 8);
    int scatterers = int(next_random() % 5);
    scene.priority[target] = priority;
    scene.scatterers[target] = scatterers;
    int beat = kTargetBase + 2 * target;
    desc.put(beat, 0, 40, 0x1000ull * uint64_t(target + 1));
    desc.put(beat, 40, 40, 0x2000ull * uint64_t(target + 1));
    desc.put(beat, 80, 24, uint64_t(target));
    desc.put(beat, 104, 24, uint64_t(target * 3));
    desc.put(beat + 1, 0, 8, uint64_t(priority));
    desc.put(beat + 1, 8, 3, uint64_t(scatterers));
    desc.put(beat + 1, 16, 16, uint64_t(0x100 + target));
  }

  // Unused targets are not range checked
  if (targets < 64) {
    desc.put(kTargetBase + 2 * 63 + 1, 8, 3, 7);
    scene.scatterers[63] = 7;
  }

  for (int scat = 0; scat < 256; ++scat) {
    int paths = int(next_random() % 9);
    scene.paths[scat] = paths;
    int beat = kScatBase + scat;
    desc.put(beat, 0, 24, uint64_t(scat * 5));
    desc.put(beat, 24, 24, uint64_t(scat * 7));
    desc.put(beat, 48, 16, uint64_t(0x4000 + scat));
    desc.put(beat, 64, 4, uint64_t(paths));
  }

  for (int path = 0; path < 2048; ++path) {
    desc.put(kPathBase + path / 2, 64 * (path % 2), 32, uint64_t(path) * 0x10001u);
  }

  for (int entry = 0; entry < 256; ++entry) {
    uint16_t gain = uint16_t(next_random());
    scene.antenna[entry] = gain;
    desc.put(kAntennaBase + entry / 8, 16 * (entry % 8), 16, gain);
  }

  for (int cell = 0; cell < 1024; ++cell) {
    desc.put(kClutterBase + cell / 8, 16 * (cell % 8), 16, uint64_t(cell));
  }

  desc.seal();
  return desc;
}

// =============================================================================
// Harness
// =============================================================================

struct Burst {
  uint64_t addr = 0;
  int beats = 0;
  int sent = 0;
  uint64_t ready_at = 0;
};

class Harness {
 public:
  explicit Harness(VerilatedContext* context) : top(new Vprt_host(context)) {
    top->i_clk = 0;
    top->i_rst_n = 0;
    top->i_timing_idle = 1;

    // Every input is driven before the first edge, so a random start state
    // never reaches the unit through an undriven port
    top->i_axil_awvalid = 0;
    top->i_axil_wvalid = 0;
    top->i_axil_bready = 1;
    top->i_axil_arvalid = 0;
    top->i_axil_rready = 1;
    top->i_axi_arready = 0;
    top->i_axi_rvalid = 0;
    top->i_axi_rlast = 0;
    top->i_scene_swap = 0;
    top->i_order_rd_bank = 0;
    top->i_order_rd_index = 0;
    top->i_target_rd_en = 0;
    top->i_scat_rd_en = 0;
    top->i_path_rd_en = 0;
    top->i_antenna_rd_en = 0;
    top->i_clutter_rd_en = 0;
    top->i_count = 0;
    top->i_record_valid = 0;
    top->i_out_marker = 0;
    for (int word = 0; word < 7; ++word) top->i_log[word] = 0;
    top->eval();
  }

  ~Harness() { top->final(); }

  std::unique_ptr<Vprt_host> top;
  uint64_t cycle = 0;
  uint64_t memory_base = 0;
  std::vector<uint8_t> memory;
  std::set<uint64_t> error_beats;
  std::deque<Burst> bursts;
  int max_outstanding = 0;
  int beats_requested = 0;
  int rule_faults = 0;
  int activations = 0;

  void tick() {
    top->eval();
    bool ar_fire = top->o_axi_arvalid && top->i_axi_arready;
    bool r_fire = top->i_axi_rvalid && top->o_axi_rready;
    if (ar_fire) accept_burst();
    if (top->o_scene_activated) ++activations;
    top->i_clk = 1;
    top->eval();
    if (r_fire) advance_beat();
    top->i_clk = 0;
    top->eval();
    ++cycle;
    drive_memory();
  }

  void reset(int clocks) {
    top->i_rst_n = 0;
    for (int index = 0; index < clocks; ++index) {
      tick();
      if (top->o_axil_awready || top->o_axil_wready || top->o_axil_arready) {
        ++rule_faults;
      }
    }
    bursts.clear();

    // Strobes seen before the first reset edge come from the random start state
    activations = 0;
    top->i_rst_n = 1;
    top->eval();
  }

  // AXI4-Lite manager
  uint32_t write(uint32_t addr, uint32_t data, uint32_t strobe = 0xF) {
    top->i_axil_awvalid = 1;
    top->i_axil_awaddr = addr;
    top->i_axil_wvalid = 1;
    top->i_axil_wdata = data;
    top->i_axil_wstrb = strobe;
    top->i_axil_bready = 1;
    for (int guard = 0; guard < 100; ++guard) {
      top->eval();
      bool aw_fire = top->i_axil_awvalid && top->o_axil_awready;
      bool w_fire = top->i_axil_wvalid && top->o_axil_wready;
      bool b_fire = top->o_axil_bvalid && top->i_axil_bready;
      uint32_t response = top->o_axil_bresp;
      tick();
      if (aw_fire) top->i_axil_awvalid = 0;
      if (w_fire) top->i_axil_wvalid = 0;
      if (b_fire) {
        top->i_axil_bready = 0;
        return response;
      }
    }
    ++rule_faults;
    return 0xFF;
  }

  uint32_t read(uint32_t addr, uint32_t* response = nullptr) {
    top->i_axil_arvalid = 1;
    top->i_axil_araddr = addr;
    top->i_axil_rready = 1;
    for (int guard = 0; guard < 100; ++guard) {
      top->eval();
      bool ar_fire = top->i_axil_arvalid && top->o_axil_arready;
      bool r_fire = top->o_axil_rvalid && top->i_axil_rready;
      uint32_t data = top->o_axil_rdata;
      uint32_t resp = top->o_axil_rresp;
      tick();
      if (ar_fire) top->i_axil_arvalid = 0;
      if (r_fire) {
        top->i_axil_rready = 0;
        if (response) *response = resp;
        return data;
      }
    }
    ++rule_faults;
    return 0xDEADBEEF;
  }

  void load(uint64_t base, const Descriptor& desc) {
    memory_base = base;
    memory = desc.bytes;
  }

  uint32_t ring(uint64_t addr) {
    write(kRegDescAddrLo, uint32_t(addr));
    write(kRegDescAddrHi, uint32_t(addr >> 32));
    write(kRegDoorbell, 1);
    return wait_result();
  }

  uint32_t wait_result() {
    for (int guard = 0; guard < kResultTimeout; ++guard) {
      uint32_t result = read(kRegDescResult);
      if ((result & 0x100u) && !(result & 0x200u)) return result & 0xFu;
    }
    ++rule_faults;
    return 0xFF;
  }

  // Table reads, one clock of latency
  void table_read(int bank, int target, int scat, int path, int antenna, int order) {
    top->i_target_rd_en = 1;
    top->i_target_rd_bank = bank;
    top->i_target_rd_addr = target;
    top->i_scat_rd_en = 1;
    top->i_scat_rd_bank = bank;
    top->i_scat_rd_addr = scat;
    top->i_path_rd_en = 1;
    top->i_path_rd_bank = bank;
    top->i_path_rd_addr = path;
    top->i_antenna_rd_en = 1;
    top->i_antenna_rd_bank = bank;
    top->i_antenna_rd_addr = antenna;
    top->i_order_rd_bank = bank;
    top->i_order_rd_index = order;
    tick();
    top->i_target_rd_en = 0;
    top->i_scat_rd_en = 0;
    top->i_path_rd_en = 0;
    top->i_antenna_rd_en = 0;
  }

 private:
  void accept_burst() {
    Burst burst;
    burst.addr = top->o_axi_araddr;
    burst.beats = int(top->o_axi_arlen) + 1;
    burst.ready_at = cycle + 12 + next_random() % 8;
    uint64_t first_page = burst.addr >> 12;
    uint64_t last_page = (burst.addr + uint64_t(burst.beats) * 16 - 1) >> 12;
    if (first_page != last_page || burst.beats > 16 || top->o_axi_arsize != 4 ||
        top->o_axi_arburst != 1 || top->o_axi_arcache != 3 || top->o_axi_arprot != 0 ||
        top->o_axi_arid != 0 || (burst.addr & 15u) != 0) {
      ++rule_faults;
    }
    beats_requested += burst.beats;
    bursts.push_back(burst);
    max_outstanding = std::max<int>(max_outstanding, int(bursts.size()));
  }

  void advance_beat() {
    Burst& burst = bursts.front();
    if (++burst.sent == burst.beats) bursts.pop_front();
  }

  void drive_memory() {
    top->i_axi_arready = (next_random() % 4) != 0;
    top->i_axi_rvalid = 0;
    if (bursts.empty()) return;
    const Burst& burst = bursts.front();
    if (cycle < burst.ready_at || (next_random() % 8) == 0) return;
    uint64_t addr = burst.addr + uint64_t(burst.sent) * 16;
    uint64_t offset = addr - memory_base;
    for (int word = 0; word < 4; ++word) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; ++byte) {
        uint64_t index = offset + uint64_t(word * 4 + byte);
        uint32_t octet = index < memory.size() ? memory[index] : 0;
        value |= octet << (8 * byte);
      }
      top->i_axi_rdata[word] = value;
    }
    top->i_axi_rvalid = 1;
    top->i_axi_rid = 0;
    top->i_axi_rlast = (burst.sent + 1 == burst.beats);
    top->i_axi_rresp = error_beats.count(addr) ? 2 : 0;
  }
};

// =============================================================================
// Checks
// =============================================================================

int passed = 0;
int failed = 0;

void check(bool condition, const char* name, uint64_t got = 0, uint64_t expected = 0) {
  if (condition) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s: got 0x%llx expected 0x%llx\n", name, (unsigned long long)got,
                (unsigned long long)expected);
  }
}

void check_equal(uint64_t got, uint64_t expected, const char* name) {
  check(got == expected, name, got, expected);
}

std::vector<int> expected_order(const Scene& scene) {
  std::vector<int> order(scene.targets);
  std::iota(order.begin(), order.end(), 0);
  std::stable_sort(order.begin(), order.end(),
                   [&](int left, int right) { return scene.priority[left] > scene.priority[right]; });
  return order;
}

void check_tables(Harness& tb, const Scene& scene, const Descriptor& desc, int bank) {
  const int targets[] = {0, 5, 31, 63};
  const int scats[] = {0, 17, 128, 255};
  const int paths[] = {0, 300, 777, 1023};
  const int antennas[] = {0, 1, 100, 254, 255};
  for (int probe = 0; probe < 5; ++probe) {
    int target = targets[probe % 4];
    int scat = scats[probe % 4];
    int path = paths[probe % 4];
    int antenna = antennas[probe];
    tb.table_read(bank, target, scat, path, antenna, 0);
    for (int word = 0; word < 2; ++word) {
      for (int part = 0; part < 2; ++part) {
        uint64_t got = get_bits(tb.top->o_target_rd_data, 128 * word + 64 * part, 64);
        uint64_t expected = desc.get(kTargetBase + 2 * target + word, 64 * part, 64);
        check_equal(got, expected, "target table word");
      }
    }
    for (int part = 0; part < 2; ++part) {
      check_equal(get_bits(tb.top->o_scat_rd_data, 64 * part, 64),
                  desc.get(kScatBase + scat, 64 * part, 64), "scatterer table word");
      check_equal(get_bits(tb.top->o_path_rd_data, 64 * part, 64),
                  desc.get(kPathBase + path, 64 * part, 64), "path table word");
    }
    uint32_t pair = uint32_t(scene.antenna[(antenna + 1) % 256]) << 16 | scene.antenna[antenna];
    check_equal(tb.top->o_antenna_rd_data, pair, "antenna pair");
  }

  std::vector<int> order = expected_order(scene);
  for (int position = 0; position < scene.targets; ++position) {
    tb.table_read(bank, 0, 0, 0, 0, position);
    check_equal(tb.top->o_order_rd_target, uint64_t(order[position]), "order table");
  }
}

void check_log_head(Harness& tb, uint32_t reason, const char* name, uint32_t pulse = 0) {
  check_equal(tb.read(kRegLogStatus), 1, name);
  check_equal(tb.read(kRegLogDataLo), reason, name);
  check_equal(tb.read(kRegLogDataHi), 0x80000000u | (kLogDescReject << 16) | pulse, name);
  check_equal(tb.read(kRegLogStatus), 0, name);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  Harness tb(context.get());
  SceneLayout layout;

  // ===========================================================================
  // Reset values, and an access in the first clock after reset
  // ===========================================================================

  tb.reset(8);
  tb.top->i_axil_arvalid = 1;
  tb.top->i_axil_araddr = kRegId;
  tb.top->eval();
  check(tb.top->o_axil_arready, "arready in the first clock after reset");
  check_equal(tb.read(kRegId), 0x50525453u, "ID");
  check_equal(tb.read(kRegVersion), 0x03010200u, "VERSION");
  check_equal(tb.read(kRegCtrl), 0, "CTRL reset");
  check_equal(tb.read(kRegDescResult), 0, "DESC_RESULT reset");
  check_equal(tb.read(kRegTrigCfg), 0x304, "TRIG_CFG reset");
  check_equal(tb.read(kRegAgcTarget), 0x4000, "AGC_TARGET reset");
  check_equal(tb.read(kRegAgcManual), 0x00118000u, "AGC_MANUAL reset");
  check_equal(tb.read(kRegIrqStatus), 0, "IRQ_STATUS reset");
  check_equal(tb.read(kRegLogStatus), 0, "LOG_STATUS reset");
  check_equal(tb.read(kRegStatus), 0x80u | 0x20u, "STATUS reset, idle and bank free");
  uint32_t response = 0;
  check_equal(tb.read(0x07C, &response), 0, "unmapped read data");
  check_equal(response, 2, "unmapped read SLVERR");

  // ===========================================================================
  // Write and read back
  // ===========================================================================

  check_equal(tb.write(kRegTrigCfg, 0xFFFFFFFFu), 0, "TRIG_CFG write OKAY");
  check_equal(tb.read(kRegTrigCfg), 0x0F0F, "TRIG_CFG fields");
  tb.write(kRegAgcManual, 0x00AB1234u, 0x3);
  check_equal(tb.read(kRegAgcManual), 0x00111234u, "AGC_MANUAL byte strobes");
  check_equal(tb.write(kRegId, 0), 0, "read-only write OKAY");
  check_equal(tb.read(kRegId), 0x50525453u, "read-only unchanged");
  check_equal(tb.write(0x1F0, 0), 2, "unmapped write SLVERR");
  tb.write(kRegIrqEnable, 0x3F);
  check_equal(tb.read(kRegIrqEnable), 0x3F, "IRQ_ENABLE");

  // ===========================================================================
  // Good descriptor, loaded at once while idle and disabled
  // ===========================================================================

  uint64_t base = 0x12'3456'7F80ull;
  Scene scene_a;
  Descriptor desc_a = make_descriptor(scene_a, 0xA0000001u, 40);

  // Doppler on at the widest bin, with the reserved bits around both fields
  // set and the continuous-wave fields clear
  desc_a.put(6, 64, 16, 0xE079u | (16u << 8));
  desc_a.seal();
  tb.load(base, desc_a);
  check_equal(tb.ring(base), kReasonOk, "good descriptor accepted");
  check_equal(tb.beats_requested, kBeats, "beats requested");
  check(tb.max_outstanding >= 4, "several bursts outstanding", tb.max_outstanding, 4);
  check_equal(tb.read(kRegSceneActive), scene_a.id, "SCENE_ACTIVE");
  check_equal(tb.top->o_scene_valid, 1, "scene valid");
  check_equal(tb.top->o_scene_bank, 1, "first scene in bank 1");
  check_equal(tb.activations, 1, "one activation pulse");
  check_equal(tb.read(kRegCounterBase + 4 * kCounterAccepted), 1, "DESC_ACCEPTED");
  check_equal(tb.read(kRegIrqStatus), 1, "IRQ DESC_DONE");
  check_equal(tb.top->o_irq, 1, "irq line");
  tb.write(kRegIrqStatus, 0x3F);
  check_equal(tb.top->o_irq, 0, "irq cleared");

  auto scene_field = [&](int bank, const char* name) {
    auto field = layout.find(name);
    return get_bits(tb.top->o_scene, bank * layout.total() + field.first, field.second);
  };
  check_equal(layout.total(), 717, "scene_t width");
  check_equal(scene_field(1, "scene_id"), scene_a.id, "scene id field");
  check_equal(scene_field(1, "targets"), 40, "targets field");
  check_equal(scene_field(1, "pri"), 3840, "pri field");
  check_equal(scene_field(1, "k_phase"), 0x12'3456'789Aull, "k_phase field");
  check_equal(scene_field(1, "k_delay"), 0xAB'CDEF'0123ull, "k_delay field");
  check_equal(scene_field(1, "platform_x"), 0x80'0000'0001ull, "platform_x field");
  check_equal(scene_field(1, "clutter_seed"), 0xC0FFEE00u + scene_a.id, "clutter_seed field");
  check_equal(scene_field(1, "doppler_enable"), 1, "doppler_enable field");
  check_equal(scene_field(1, "rate_bin_shift"), 16, "rate_bin_shift field");
  check_equal(scene_field(0, "doppler_enable"), 0, "doppler_enable of the unloaded bank");
  check_equal(scene_field(1, "cw_mode"), 0, "cw_mode field of a pulsed scene");
  check_equal(scene_field(1, "update_internal"), 0, "update_internal field of a pulsed scene");

  check_tables(tb, scene_a, desc_a, 1);

  // ===========================================================================
  // Rejections
  // ===========================================================================

  Scene scene_b;
  Descriptor desc_b = make_descriptor(scene_b, 0xB0000002u, 64);
  desc_b.bytes[5000] ^= 0x10;
  tb.load(base, desc_b);
  check_equal(tb.ring(base), kReasonCrc, "CRC reject");
  check_equal(tb.read(kRegSceneActive), scene_a.id, "old scene kept after CRC");
  check_log_head(tb, kReasonCrc, "CRC log entry");

  Scene scene_c;
  Descriptor desc_c = make_descriptor(scene_c, 0xC0000003u, 10);
  desc_c.put(kTargetBase + 2 * 3 + 1, 8, 3, 5);
  desc_c.seal();
  tb.load(base, desc_c);
  check_equal(tb.ring(base), kReasonRange, "RANGE reject");
  check_log_head(tb, kReasonRange, "RANGE log entry");

  Scene scene_g;
  Descriptor desc_g = make_descriptor(scene_g, 0xC0000009u, 10);
  desc_g.put(6, 64, 1, 1);
  desc_g.put(6, 72, 5, 17);
  desc_g.seal();
  tb.load(base, desc_g);
  check_equal(tb.ring(base), kReasonRange, "RANGE reject, rate bin shift 17");
  check_log_head(tb, kReasonRange, "rate bin shift log entry");
  check_equal(tb.read(kRegSceneActive), scene_a.id, "old scene kept after the bin shift");

  check_equal(tb.ring(base + 8), kReasonBus, "BUS reject, misaligned");
  check_log_head(tb, kReasonBus, "misaligned log entry");

  Scene scene_d;
  Descriptor desc_d = make_descriptor(scene_d, 0xD0000004u, 64);
  tb.load(base, desc_d);
  tb.error_beats.insert(base + 16 * 700);
  check_equal(tb.ring(base), kReasonBus, "BUS reject, SLVERR");
  check(tb.bursts.empty(), "no burst left after SLVERR");
  tb.error_beats.clear();
  check_log_head(tb, kReasonBus, "SLVERR log entry");
  check_equal(tb.read(kRegCounterBase + 4 * kCounterRejected), 5, "DESC_REJECTED");
  check_equal(tb.read(kRegSceneActive), scene_a.id, "old scene kept after rejections");
  check_tables(tb, scene_a, desc_a, 1);

  // ===========================================================================
  // Pending scene, swap and bank release while running
  // ===========================================================================

  tb.write(kRegCtrl, 1);
  tb.top->i_timing_idle = 0;
  tb.load(base, desc_d);
  tb.write(kRegDescAddrLo, uint32_t(base));
  tb.write(kRegDoorbell, 1);
  tb.write(kRegDoorbell, 1);
  check_equal(tb.read(kRegDescResult), 0x300u | kReasonBusy, "BUSY while fetching");
  check_equal(tb.wait_result(), kReasonOk, "fetch result replaces BUSY");
  check_log_head(tb, kReasonBusy, "BUSY log entry");
  check_equal(tb.read(kRegScenePending), scene_d.id, "SCENE_PENDING");
  check_equal(tb.read(kRegStatus) & 0x86u, 0x06u, "STATUS pending, bank not free");
  tb.top->i_scene_swap = 1;
  tb.tick();
  tb.top->i_scene_swap = 0;
  check_equal(tb.top->o_scene_bank, 0, "swap to bank 0");
  check_equal(tb.read(kRegSceneActive), scene_d.id, "SCENE_ACTIVE after swap");
  check_equal(tb.read(kRegStatus) & 0x80u, 0, "old bank held");
  tb.top->i_out_marker = uint64_t(1) << kMarkerValidBit | uint64_t(0x55) << kMarkerPulseLow;
  tb.tick();
  tb.top->i_out_marker = 0;
  check_equal(tb.read(kRegStatus) & 0x80u, 0x80u, "bank released by the new scene's marker");
  check_tables(tb, scene_d, desc_d, 0);

  // ===========================================================================
  // Scene rules: WINDOW on the new scene, STEP against the active one
  // ===========================================================================

  Scene scene_e;
  Descriptor desc_e = make_descriptor(scene_e, 0xE0000006u, 8, 2000);
  tb.load(base, desc_e);
  check_equal(tb.ring(base), kReasonWindow, "WINDOW reject");
  check_log_head(tb, kReasonWindow, "WINDOW log entry", 0x55);

  tb.write(kRegCtrl, 0);
  tb.top->i_timing_idle = 1;
  desc_e = make_descriptor(scene_e, 0xE0000007u, 8, 1500, 16384);
  tb.load(base, desc_e);
  check_equal(tb.ring(base), kReasonOk, "scene at the WINDOW limit accepted at once");
  check_equal(tb.read(kRegSceneActive), scene_e.id, "SCENE_ACTIVE of the long delay scene");

  tb.write(kRegCtrl, 1);
  tb.top->i_timing_idle = 0;
  Scene scene_f;
  Descriptor desc_f = make_descriptor(scene_f, 0xF0000008u, 8, 500, 0);
  tb.load(base, desc_f);
  check_equal(tb.ring(base), kReasonStep, "STEP reject while running");
  check_log_head(tb, kReasonStep, "STEP log entry", 0x55);

  tb.write(kRegCtrl, 0);
  tb.top->i_timing_idle = 1;
  check_equal(tb.ring(base), kReasonOk, "STEP skipped on an activation at once");
  check_equal(tb.read(kRegSceneActive), scene_f.id, "SCENE_ACTIVE after the step");

  // ===========================================================================
  // Continuous-wave scenes: mode changes, MODE, STEP on D, RANGE rules
  // ===========================================================================

  auto make_cw = [&](Scene& scene, uint32_t id, int coarse_delay, int gate_delay, bool internal,
                     int gate_width = 500) {
    Descriptor desc = make_descriptor(scene, id, 8, gate_width, coarse_delay, gate_delay);
    desc.put(6, 65, 1, 1);
    desc.put(6, 66, 1, internal ? 1 : 0);
    desc.seal();
    return desc;
  };
  auto ctrl_clutter = [&]() { return get_bits(tb.top->o_ctrl, kCtrlClutterBit, 1); };
  auto out_marker = [&](int bank, uint32_t pulse) {
    tb.top->i_out_marker = uint64_t(1) << kMarkerValidBit |
                           uint64_t(pulse) << kMarkerPulseLow | uint64_t(bank) << 2;
    tb.tick();
    tb.top->i_out_marker = 0;
  };

  // The clutter rule reads the register even for a scene activated at once
  tb.write(kRegCtrl, kCtrlClutterEnable);
  check_equal(ctrl_clutter(), 1, "clutter passed on in a pulsed scene");
  Scene scene_h;
  Descriptor desc_h = make_cw(scene_h, 0x1000000Au, 100, 10, false);
  tb.load(base, desc_h);
  check_equal(tb.ring(base), kReasonRange, "RANGE reject, CW scene with clutter on");
  check_log_head(tb, kReasonRange, "CW clutter log entry", 0x55);

  tb.write(kRegCtrl, 0);
  check_equal(tb.ring(base), kReasonOk, "pulsed to CW at once");
  check_equal(tb.read(kRegSceneActive), scene_h.id, "SCENE_ACTIVE of the CW scene");
  check_equal(tb.top->o_scene_bank, 1, "CW scene in bank 1");
  check_equal(scene_field(1, "cw_mode"), 1, "cw_mode field");
  check_equal(scene_field(1, "update_internal"), 0, "trigger source field");

  tb.write(kRegCtrl, kCtrlClutterEnable | kCtrlEnable);
  check_equal(tb.read(kRegCtrl), kCtrlClutterEnable | kCtrlEnable, "CTRL reads back clutter in CW");
  check_equal(ctrl_clutter(), 0, "clutter masked while a CW scene is active");
  tb.top->i_timing_idle = 0;

  Scene scene_i;
  Descriptor desc_i = make_cw(scene_i, 0x1000000Bu, 100, 300, false, 30000);
  tb.load(base, desc_i);
  check_equal(tb.ring(base), kReasonRange, "RANGE reject, clutter on while CW runs");
  check_log_head(tb, kReasonRange, "running CW clutter log entry", 0x55);
  tb.write(kRegCtrl, kCtrlEnable);

  // A pulsed scene while CW runs: WINDOW comes before MODE
  Scene scene_j;
  Descriptor desc_j = make_descriptor(scene_j, 0x1000000Cu, 8, 2000);
  tb.load(base, desc_j);
  check_equal(tb.ring(base), kReasonWindow, "WINDOW ahead of MODE");
  check_log_head(tb, kReasonWindow, "WINDOW ahead of MODE log entry", 0x55);
  desc_j = make_descriptor(scene_j, 0x1000000Du, 8);
  tb.load(base, desc_j);
  check_equal(tb.ring(base), kReasonMode, "MODE reject, pulsed scene while CW runs");
  check_log_head(tb, kReasonMode, "MODE log entry", 0x55);
  check_equal(tb.read(kRegSceneActive), scene_h.id, "CW scene kept after MODE");
  check_equal(tb.read(kRegStatus) & 0x84u, 0x80u, "nothing pending after MODE");

  Scene scene_k;
  Descriptor desc_k = make_cw(scene_k, 0x1000000Eu, 101, 10, false);
  tb.load(base, desc_k);
  check_equal(tb.ring(base), kReasonStep, "STEP reject, CW scene with another D");
  check_log_head(tb, kReasonStep, "CW STEP log entry", 0x55);
  desc_k = make_cw(scene_k, 0x1000000Fu, 16384, 10, false);
  tb.load(base, desc_k);
  check_equal(tb.ring(base), kReasonStep, "STEP reject, CW scene with the largest D");
  check_log_head(tb, kReasonStep, "CW STEP largest D log entry", 0x55);

  // Same D, with a gate that WINDOW would refuse in a pulsed scene
  tb.load(base, desc_i);
  check_equal(tb.ring(base), kReasonOk, "CW scene with the same D pending");
  check_equal(tb.read(kRegScenePending), scene_i.id, "SCENE_PENDING of the CW scene");
  tb.top->i_scene_swap = 1;
  tb.tick();
  tb.top->i_scene_swap = 0;
  check_equal(tb.top->o_scene_bank, 0, "CW swap to bank 0");
  check_equal(scene_field(0, "gate_width"), 30000, "gate width beyond WINDOW kept");
  check_equal(tb.read(kRegStatus) & 0x80u, 0, "old CW bank held");
  out_marker(1, 0x56);
  check_equal(tb.read(kRegStatus) & 0x80u, 0, "old CW bank held by its own marker");
  out_marker(0, 0x57);
  check_equal(tb.read(kRegStatus) & 0x80u, 0x80u, "old CW bank released by the new marker");

  // A scene of the other mode and another D only through a disable
  tb.write(kRegCtrl, 0);
  tb.top->i_timing_idle = 1;
  Scene scene_m;
  Descriptor desc_m = make_cw(scene_m, 0x10000010u, 0, 0, true);
  tb.load(base, desc_m);
  check_equal(tb.ring(base), kReasonOk, "CW scene with a new D at once, internal source");
  check_equal(scene_field(1, "update_internal"), 1, "internal source field");

  Scene scene_n;
  Descriptor desc_n = make_cw(scene_n, 0x10000011u, 0, kCwNoticeMinClocks, false);
  tb.load(base, desc_n);
  check_equal(tb.ring(base), kReasonOk, "trigger-sourced CW scene at the shortest notice");
  if (kCwNoticeMinClocks > 0) {
    desc_n = make_cw(scene_n, 0x10000012u, 0, kCwNoticeMinClocks - 1, false);
    tb.load(base, desc_n);
    check_equal(tb.ring(base), kReasonRange, "RANGE reject, notice too short");
    check_log_head(tb, kReasonRange, "short notice log entry", 0x57);
    desc_n = make_cw(scene_n, 0x10000013u, 0, kCwNoticeMinClocks - 1, true);
    tb.load(base, desc_n);
    check_equal(tb.ring(base), kReasonOk, "short notice accepted with the internal source");
  }

  // Gate delay within one PRI, and the running gate kept ahead of the next scene's
  Scene scene_gd;
  Descriptor desc_gd = make_cw(scene_gd, 0x10000018u, 0, 3840 - 64 + 1, true);
  tb.load(base, desc_gd);
  check_equal(tb.ring(base), kReasonRange, "RANGE reject, CW gate delay past one PRI");
  check_log_head(tb, kReasonRange, "CW gate delay log entry", 0x57);
  desc_gd = make_cw(scene_gd, 0x10000019u, 0, 3840 - 64, true);
  tb.load(base, desc_gd);
  check_equal(tb.ring(base), kReasonOk, "CW gate delay at the limit, at once");
  tb.write(kRegCtrl, kCtrlEnable);
  tb.top->i_timing_idle = 0;
  Scene scene_s;
  Descriptor desc_s = make_cw(scene_s, 0x1000001Au, 0, 0, true);
  desc_s.put(1, 32, 9, 384);
  desc_s.seal();
  tb.load(base, desc_s);
  check_equal(tb.ring(base), kReasonStep, "STEP reject, CW gate of the new scene ahead of the old");
  check_log_head(tb, kReasonStep, "CW gate STEP log entry", 0x57);
  desc_s = make_cw(scene_s, 0x1000001Bu, 0, 3776 + 64 + 384 - 3840, true);
  desc_s.put(1, 32, 9, 384);
  desc_s.seal();
  tb.load(base, desc_s);
  check_equal(tb.ring(base), kReasonOk, "CW gate of the new scene at the STEP limit");
  tb.top->i_scene_swap = 1;
  tb.tick();
  tb.top->i_scene_swap = 0;
  out_marker(int(tb.top->o_scene_bank), 0x58);
  tb.write(kRegCtrl, 0);
  tb.top->i_timing_idle = 1;

  // CW to pulsed at once, where bit 66 alone has no meaning
  tb.write(kRegCtrl, kCtrlClutterEnable);
  Scene scene_l;
  Descriptor desc_l = make_descriptor(scene_l, 0x10000014u, 8);
  desc_l.put(6, 66, 1, 1);
  desc_l.seal();
  tb.load(base, desc_l);
  check_equal(tb.ring(base), kReasonOk, "CW to pulsed at once");
  int bank_l = int(tb.top->o_scene_bank);
  check_equal(scene_field(bank_l, "cw_mode"), 0, "cw_mode of the pulsed scene");
  check_equal(scene_field(bank_l, "update_internal"), 0, "bit 66 ignored in a pulsed scene");
  check_equal(ctrl_clutter(), 1, "clutter passed on again in a pulsed scene");
  tb.write(kRegCtrl, 0);

  // ===========================================================================
  // Error log: entries of one clock in source order, overflow
  // ===========================================================================

  auto push_log = [&](int source, uint32_t code, uint32_t pulse, uint32_t info) {
    int low = source * kLogEntryBits;
    set_bits(tb.top->i_log, low, 32, info);
    set_bits(tb.top->i_log, low + 32, 16, pulse);
    set_bits(tb.top->i_log, low + 48, 5, code);
    set_bits(tb.top->i_log, low + 53, 1, 1);
  };
  auto clear_log = [&]() {
    for (int word = 0; word < 7; ++word) tb.top->i_log[word] = 0;
  };

  tb.write(kRegIrqStatus, 0x3F);
  push_log(0, 1, 101, 10);
  push_log(1, 6, 102, 20);
  push_log(2, 9, 103, 30);
  tb.tick();
  clear_log();
  check_equal(tb.read(kRegLogStatus), 3, "three entries in one clock");
  const uint32_t codes[] = {1, 6, 9};
  for (int entry = 0; entry < 3; ++entry) {
    check_equal(tb.read(kRegLogDataLo), uint32_t(10 * (entry + 1)), "log info in source order");
    check_equal(tb.read(kRegLogDataHi), 0x80000000u | (codes[entry] << 16) | uint32_t(101 + entry),
                "log code and pulse in source order");
  }
  check_equal(tb.read(kRegIrqStatus) & 0x28u, 0x08u, "IRQ LOG without overflow");

  for (int clock = 0; clock < 22; ++clock) {
    push_log(0, 2, uint32_t(clock), 0);
    push_log(1, 7, uint32_t(clock), 1);
    push_log(2, 10, uint32_t(clock), 2);
    tb.tick();
  }
  clear_log();
  check_equal(tb.read(kRegLogStatus), 64, "log full");
  check_equal(tb.read(kRegCounterBase + 4 * kCounterLogOverflow), 2, "LOG_OVERFLOW counts drops");
  check_equal(tb.read(kRegIrqStatus) & 0x20u, 0x20u, "IRQ LOG_OVERFLOW");
  tb.write(kRegCounterBase + 4 * kCounterLogOverflow, 0);
  check_equal(tb.read(kRegCounterBase + 4 * kCounterLogOverflow), 0, "counter cleared by write");
  uint32_t last_entry = 0;
  for (int entry = 0; entry < 64; ++entry) last_entry = tb.read(kRegLogDataHi);
  check_equal(last_entry, 0x80000000u | (2u << 16) | 21u, "last kept entry");
  check_equal(tb.read(kRegLogStatus), 0, "log drained");
  check_equal(tb.read(kRegLogDataHi), 0, "empty log reads zero");

  // A pop and a push in one clock: the head is read and removed, and the new
  // entry stays behind it (Interface specification, section 3.7)
  push_log(0, 3, 200, 0);
  tb.tick();
  clear_log();
  push_log(1, 8, 201, 0);
  tb.top->i_axil_arvalid = 1;
  tb.top->i_axil_araddr = kRegLogDataHi;
  tb.top->i_axil_rready = 1;
  tb.top->eval();
  check_equal(tb.top->o_axil_arready, 1, "log read accepted with a push");
  tb.tick();
  clear_log();
  tb.top->i_axil_arvalid = 0;
  uint32_t popped = 0;
  for (int guard = 0; guard < 8 && !tb.top->o_axil_rvalid; ++guard) tb.tick();
  popped = tb.top->o_axil_rdata;
  tb.tick();
  check_equal(popped, 0x80000000u | (3u << 16) | 200u, "pop in the push clock reads the old head");
  check_equal(tb.read(kRegLogStatus), 1, "pushed entry kept");
  check_equal(tb.read(kRegLogDataHi), 0x80000000u | (8u << 16) | 201u, "pushed entry behind the head");

  // ===========================================================================
  // Reset in mid-fetch, then a reload
  // ===========================================================================

  desc_b = make_descriptor(scene_b, 0xB0000005u, 64);
  tb.load(base, desc_b);
  tb.write(kRegDescAddrLo, uint32_t(base));
  tb.write(kRegDoorbell, 1);
  for (int clock = 0; clock < 400; ++clock) tb.tick();
  tb.reset(3);
  tb.top->i_axil_awvalid = 1;
  tb.top->i_axil_wvalid = 1;
  tb.top->eval();
  check(tb.top->o_axil_awready && tb.top->o_axil_wready, "write ready in the first clock after reset");
  tb.top->i_axil_awvalid = 0;
  tb.top->i_axil_wvalid = 0;
  check_equal(tb.top->o_scene_valid, 0, "no scene after reset");
  check_equal(tb.read(kRegDescResult), 0, "DESC_RESULT after reset");
  check_equal(tb.read(kRegCounterBase + 4 * kCounterRejected), 0, "counters after reset");
  check_equal(tb.top->o_axi_arvalid, 0, "no read address after reset");
  tb.activations = 0;
  check_equal(tb.ring(base), kReasonOk, "reload after reset");
  check_equal(tb.top->o_scene_bank, 1, "reload into bank 1");
  check_equal(tb.activations, 1, "activation after reload");
  check_tables(tb, scene_b, desc_b, 1);

  check_equal(tb.rule_faults, 0, "AXI rule faults");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
