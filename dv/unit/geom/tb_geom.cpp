// =============================================================================
// tb_geom.cpp : geometry unit testbench
// =============================================================================

#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_geom.h"
#include "verilated.h"

namespace {

// =============================================================================
// Unit constants, from the Geometry unit specification
// =============================================================================

constexpr int kTargets = 64;
constexpr int kScatterers = 4;
constexpr int kCredits = 16;
constexpr int kIterations = 18;
constexpr int kComputeToRead = 10;
constexpr int kReadToRecord = 47;
constexpr int kUpdateBudget = 2600;

constexpr uint64_t kMask40 = (uint64_t{1} << 40) - 1;
constexpr uint64_t kMask60 = (uint64_t{1} << 60) - 1;
constexpr int64_t kLimit = int64_t{1} << 33;
constexpr int64_t kUnitStart = 5094007;
constexpr double kTwoPi = 6.283185307179586476925286766559;

int64_t SignExtend(uint64_t value, int bits) {
  const uint64_t sign = uint64_t{1} << (bits - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>((value ^ sign)) - static_cast<int64_t>(sign);
}

// =============================================================================
// Scene description
// =============================================================================

struct Scatterer {
  int64_t ox = 0;
  int64_t oy = 0;
  uint16_t rcs = 0;
  int paths = 0;
};

struct Target {
  int64_t x = 0;
  int64_t y = 0;
  int32_t vx = 0;
  int32_t vy = 0;
  int count = 0;
  bool swerling = false;
  uint16_t rcs = 0;
  Scatterer scat[kScatterers];
};

struct Scene {
  int targets = 0;
  uint16_t pri = 3840;
  int64_t px = 0;
  int64_t py = 0;
  int32_t pvx = 0;
  int32_t pvy = 0;
  Target target[kTargets];
  int order[kTargets] = {};
};

struct Record {
  bool valid = false;
  bool last = false;
  int target = 0;
  int scatterer = 0;
  int paths = 0;
  bool out_of_range = false;
  uint64_t range = 0;
  uint32_t angle = 0;
  int32_t sin = 0;
  uint32_t rcs = 0;
  bool swerling = false;
  int32_t range_rate = 0;
  // Exact relative position and velocity, for the double-precision comparison
  int64_t dx = 0;
  int64_t dy = 0;
  int64_t vx = 0;
  int64_t vy = 0;

  bool Same(const Record& other) const {
    return valid == other.valid && last == other.last && target == other.target &&
           scatterer == other.scatterer && paths == other.paths &&
           out_of_range == other.out_of_range && range == other.range &&
           angle == other.angle && sin == other.sin && rcs == other.rcs &&
           swerling == other.swerling && range_rate == other.range_rate;
  }

  std::string Text() const {
    char text[256];
    std::snprintf(text, sizeof(text),
                  "v%d l%d t%d s%d p%d oor%d R=%llu ang=%u sin=%d rcs=%u sw%d rate=%d",
                  valid, last, target, scatterer, paths, out_of_range,
                  static_cast<unsigned long long>(range), angle, sin, rcs,
                  swerling, range_rate);
    return text;
  }
};

// =============================================================================
// Bit-true model
// =============================================================================

struct Motion {
  uint64_t x = 0;
  uint64_t y = 0;
  uint16_t pulse = 0;
};

uint64_t FloorSqrt(unsigned __int128 value) {
  uint64_t root = static_cast<uint64_t>(std::sqrt(static_cast<long double>(value)));
  while (static_cast<unsigned __int128>(root) * root > value) {
    --root;
  }
  while (static_cast<unsigned __int128>(root + 1) * (root + 1) <= value) {
    ++root;
  }
  return root;
}

int32_t Saturate18(int64_t value) {
  if (value > 131071) return 131071;
  if (value < -131072) return -131072;
  return static_cast<int32_t>(value);
}

class Model {
 public:
  Model() {
    for (int i = 0; i < kIterations; ++i) {
      atan_[i] = static_cast<int64_t>(
          std::llround(std::atan(std::ldexp(1.0, -i)) / kTwoPi * 16777216.0));
    }
  }

  std::vector<Record> Compute(const Scene& scene, uint16_t pulse, bool first) {
    Update(platform_, scene.px, scene.py, scene.pvx, scene.pvy, scene.pri, pulse,
           first);
    std::vector<Record> records;
    for (int i = 0; i < scene.targets; ++i) {
      const int t = scene.order[i];
      const Target& target = scene.target[t];
      Update(state_[t], target.x, target.y, target.vx, target.vy, scene.pri, pulse,
             first);
      for (int s = 0; s < target.count; ++s) {
        records.push_back(Scatter(t, s, target, scene));
      }
    }
    if (records.empty()) {
      Record end;
      end.last = true;
      records.push_back(end);
    } else {
      records.back().last = true;
    }
    return records;
  }

  void Angle(int64_t dx, int64_t dy, uint32_t& angle, int32_t& sin, int32_t& cos) const {
    int64_t x = dy * 8;
    int64_t y = dx * 8;
    int64_t z = 0;
    int64_t u = kUnitStart;
    int64_t v = 0;
    if (dy < 0) {
      x = -x;
      y = -y;
      z = int64_t{1} << 23;
      u = -u;
    }
    for (int i = 0; i < kIterations; ++i) {
      const int64_t xs = x >> i;
      const int64_t ys = y >> i;
      const int64_t us = u >> i;
      const int64_t vs = v >> i;
      if (y < 0) {
        x -= ys;
        y += xs;
        z -= atan_[i];
        u += vs;
        v -= us;
      } else {
        x += ys;
        y -= xs;
        z += atan_[i];
        u -= vs;
        v += us;
      }
      z &= (int64_t{1} << 24) - 1;
    }
    angle = static_cast<uint32_t>(((z + 128) & ((int64_t{1} << 24) - 1)) >> 8);
    sin = Saturate18((v + 32) >> 6);
    cos = Saturate18((u + 32) >> 6);
  }

 private:
  void Update(Motion& state, int64_t x, int64_t y, int32_t vx, int32_t vy,
              uint16_t pri, uint16_t pulse, bool first) {
    if (first) {
      state.x = (static_cast<uint64_t>(x) & kMask40) << 20;
      state.y = (static_cast<uint64_t>(y) & kMask40) << 20;
    } else if (pulse != state.pulse) {
      state.x = (state.x + static_cast<uint64_t>(int64_t{vx} * pri)) & kMask60;
      state.y = (state.y + static_cast<uint64_t>(int64_t{vy} * pri)) & kMask60;
    }
    state.pulse = pulse;
  }

  Record Scatter(int t, int s, const Target& target, const Scene& scene) const {
    const Scatterer& scat = target.scat[s];
    Record rec;
    rec.valid = true;
    rec.target = t;
    rec.scatterer = s;
    rec.paths = scat.paths;
    rec.swerling = target.swerling;
    rec.rcs = (uint32_t{target.rcs} * scat.rcs + 32768u) >> 16;

    const uint64_t tx = state_[t].x >> 20;
    const uint64_t ty = state_[t].y >> 20;
    const uint64_t px = platform_.x >> 20;
    const uint64_t py = platform_.y >> 20;
    rec.dx = SignExtend(tx + static_cast<uint64_t>(scat.ox) - px, 40);
    rec.dy = SignExtend(ty + static_cast<uint64_t>(scat.oy) - py, 40);
    rec.out_of_range = std::llabs(rec.dx) >= kLimit || std::llabs(rec.dy) >= kLimit;
    if (!rec.out_of_range) {
      const unsigned __int128 r2 =
          static_cast<unsigned __int128>(static_cast<__int128>(rec.dx) * rec.dx) +
          static_cast<unsigned __int128>(static_cast<__int128>(rec.dy) * rec.dy);
      rec.range = (FloorSqrt(r2 * 4) + 1) >> 1;
      int32_t cos = 0;
      Angle(rec.dx, rec.dy, rec.angle, rec.sin, cos);

      // Range rate, section 5.4
      rec.vx = int64_t{target.vx} - scene.pvx;
      rec.vy = int64_t{target.vy} - scene.pvy;
      const int64_t q = rec.vx * rec.sin + rec.vy * cos;
      rec.range_rate = static_cast<int32_t>((q + 1024) >> 11);
    }
    return rec;
  }

  int64_t atan_[kIterations] = {};
  Motion platform_;
  Motion state_[kTargets];
};

// =============================================================================
// Harness
// =============================================================================

struct Accuracy {
  double range = 0.0;
  double angle = 0.0;
  double sin = 0.0;
  double rate = 0.0;
  double rate_lsb = 0.0;
  long samples = 0;
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed), top_(new Vtb_geom) {
    Reset(4);
  }

  ~Bench() { top_->final(); }

  // Checks
  void Check(bool condition, const std::string& what) {
    if (condition) {
      ++passed_;
    } else {
      ++failed_;
      if (failed_ <= 20) std::printf("FAIL %s\n", what.c_str());
    }
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }
  const Accuracy& accuracy() const { return accuracy_; }
  Model& model() { return model_; }
  std::mt19937& rng() { return rng_; }

  void set_credit_rate(double rate) { credit_rate_ = rate; }

  // Clock
  void Step() {
    top_->i_clk = 0;
    top_->eval();
    top_->i_clk = 1;
    top_->eval();
    ++clock_;
    top_->i_order_we = 0;
    top_->i_target_we = 0;
    top_->i_scat_we = 0;
    top_->i_compute_valid = 0;
    Observe();
  }

  void Reset(int clocks) {
    top_->i_rst_n = 0;
    top_->i_credit = 0;
    for (int i = 0; i < clocks; ++i) Step();
    top_->i_rst_n = 1;
    amp_queue_ = 0;
    pending_credits_ = 0;
    received_.clear();
  }

  void ResetDuringWalk(int after) {
    for (int i = 0; i < after; ++i) Step();
    Reset(3);
  }

  // Tables
  void Load(const Scene& scene, int bank) {
    top_->i_wr_bank = bank;
    for (int i = 0; i < kTargets; ++i) {
      top_->i_order_we = 1;
      top_->i_wr_index = i;
      top_->i_wr_order = scene.order[i];
      Step();
      const Target& target = scene.target[i];
      top_->i_target_we = 1;
      top_->i_wr_index = i;
      top_->i_wr_x = static_cast<uint64_t>(target.x) & kMask40;
      top_->i_wr_y = static_cast<uint64_t>(target.y) & kMask40;
      top_->i_wr_vx = static_cast<uint32_t>(target.vx) & 0xFFFFFF;
      top_->i_wr_vy = static_cast<uint32_t>(target.vy) & 0xFFFFFF;
      top_->i_wr_count = target.count;
      top_->i_wr_swerling = target.swerling;
      top_->i_wr_rcs = target.rcs;
      Step();
      for (int s = 0; s < kScatterers; ++s) {
        const Scatterer& scat = target.scat[s];
        top_->i_scat_we = 1;
        top_->i_wr_index = 4 * i + s;
        top_->i_wr_x = static_cast<uint64_t>(scat.ox) & kMask40;
        top_->i_wr_y = static_cast<uint64_t>(scat.oy) & kMask40;
        top_->i_wr_count = scat.paths;
        top_->i_wr_rcs = scat.rcs;
        Step();
      }
    }
    const uint32_t targets_word = top_->i_targets;
    top_->i_targets = bank ? ((targets_word & 0x7F) | (scene.targets << 7))
                           : ((targets_word & 0x3F80) | scene.targets);
    const uint32_t pri_word = top_->i_pri;
    top_->i_pri = bank ? ((pri_word & 0xFFFF) | (uint32_t{scene.pri} << 16))
                       : ((pri_word & 0xFFFF0000u) | scene.pri);
    const uint64_t px = static_cast<uint64_t>(scene.px) & kMask40;
    const uint64_t py = static_cast<uint64_t>(scene.py) & kMask40;
    const uint32_t pvx = static_cast<uint32_t>(scene.pvx) & 0xFFFFFF;
    const uint32_t pvy = static_cast<uint32_t>(scene.pvy) & 0xFFFFFF;
    if (bank) {
      top_->i_platform_x1 = px;
      top_->i_platform_y1 = py;
      top_->i_platform_vx1 = pvx;
      top_->i_platform_vy1 = pvy;
    } else {
      top_->i_platform_x0 = px;
      top_->i_platform_y0 = py;
      top_->i_platform_vx0 = pvx;
      top_->i_platform_vy0 = pvy;
    }
    Step();
  }

  // Starts a compute and returns its clock
  long Start(int bank, uint16_t pulse, bool first) {
    top_->i_compute_valid = 1;
    top_->i_compute_pulse = pulse;
    top_->i_compute_bank = bank;
    top_->i_compute_scene_first = first;
    const long start = clock_ + 1;
    first_read_ = -1;
    last_clock_ = -1;
    Step();
    return start;
  }

  // Runs one set and compares it with the model
  void RunSet(const Scene& scene, int bank, uint16_t pulse, bool first,
              const std::string& name) {
    const std::vector<Record> expect = model_.Compute(scene, pulse, first);
    received_.clear();
    const long start = Start(bank, pulse, first);
    while (received_.empty() || !received_.back().last) {
      Step();
      if (clock_ - start > 20000) break;
    }
    for (int i = 0; i < 80; ++i) Step();

    Check(received_.size() == expect.size(),
          name + ": record count " + std::to_string(received_.size()) + " for " +
              std::to_string(expect.size()));
    const size_t common = std::min(received_.size(), expect.size());
    int mismatches = 0;
    for (size_t i = 0; i < common; ++i) {
      const bool same = received_[i].Same(expect[i]);
      if (!same && mismatches < 3) {
        std::printf("  %s record %zu\n    got    %s\n    expect %s\n", name.c_str(), i,
                    received_[i].Text().c_str(), expect[i].Text().c_str());
      }
      mismatches += same ? 0 : 1;
      Check(same, name + ": record " + std::to_string(i));
      if (same && expect[i].valid) Measure(expect[i], received_[i]);
    }
    last_set_clocks_ = last_clock_ - start + 1;
    first_read_clocks_ = first_read_ - start + 1;
  }

  long last_set_clocks() const { return last_set_clocks_; }
  long first_read_clocks() const { return first_read_clocks_; }
  long read_to_record() const { return read_to_record_; }
  double rate_bits() const { return rate_bits_; }

 private:
  void Observe() {
    if (top_->o_scat_rd_en && first_read_ < 0) first_read_ = clock_;

    // Amplitude unit: an input queue of 16, popped at a random rate
    top_->i_credit = 0;
    if (pending_credits_ > 0) {
      top_->i_credit = 1;
      --pending_credits_;
    }
    if (amp_queue_ > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < credit_rate_) {
      --amp_queue_;
      ++pending_credits_;
    }

    if (top_->o_valid || top_->o_last) {
      Record rec;
      rec.valid = top_->o_valid;
      rec.last = top_->o_last;
      rec.target = top_->o_target;
      rec.scatterer = top_->o_scatterer;
      rec.paths = top_->o_paths;
      rec.out_of_range = top_->o_out_of_range;
      rec.range = top_->o_range;
      rec.angle = top_->o_look_angle;
      rec.sin = static_cast<int32_t>(SignExtend(top_->o_sin_look, 18));
      rec.rcs = top_->o_rcs_amp;
      rec.swerling = top_->o_swerling;
      rec.range_rate = static_cast<int32_t>(top_->o_range_rate);
      if (rec.range_rate != 0) {
        rate_bits_ = std::max(rate_bits_, std::log2(std::fabs(static_cast<double>(rec.range_rate))));
      }
      if (received_.empty() && first_read_ >= 0) read_to_record_ = clock_ - first_read_;
      received_.push_back(rec);
      last_clock_ = clock_;
      ++amp_queue_;
      if (amp_queue_ > kCredits) {
        Check(false, "amplitude queue overflow at clock " + std::to_string(clock_));
      }
    }
  }

  void Measure(const Record& expect, const Record& got) {
    if (expect.out_of_range) return;
    const long double dx = static_cast<long double>(expect.dx);
    const long double dy = static_cast<long double>(expect.dy);
    const long double range = std::sqrt(dx * dx + dy * dy);
    if (range < 1048576.0L) return;
    const long double theta = std::atan2(dx, dy);
    long double angle_error =
        static_cast<long double>(got.angle) - theta / kTwoPi * 65536.0L;
    angle_error = std::fmod(angle_error + 98304.0L, 65536.0L) - 32768.0L;
    const long double sin_exact = std::min(std::sin(theta) * 131072.0L, 131071.0L);
    accuracy_.range = std::max(accuracy_.range,
                               static_cast<double>(std::fabs(got.range - range)));
    accuracy_.angle = std::max(accuracy_.angle, static_cast<double>(std::fabs(angle_error)));
    accuracy_.sin = std::max(accuracy_.sin,
                             static_cast<double>(std::fabs(got.sin - sin_exact)));
    ++accuracy_.samples;

    // The rate error is the rounding plus the sine and cosine errors scaled by
    // the velocity, so it is given in LSB of sin_look per unit of velocity
    const long double vx = static_cast<long double>(expect.vx);
    const long double vy = static_cast<long double>(expect.vy);
    const long double rate_exact = (dx * vx + dy * vy) / range * 64.0L;
    const long double rate_error =
        std::fabs(static_cast<long double>(got.range_rate) - rate_exact);
    const long double scale = (std::fabs(vx) + std::fabs(vy)) / 2048.0L;
    accuracy_.rate_lsb = std::max(accuracy_.rate_lsb, static_cast<double>(rate_error));
    if (scale > 0.0L) {
      accuracy_.rate = std::max(accuracy_.rate,
                                static_cast<double>(std::max(0.0L, rate_error - 0.5L) / scale));
    } else {
      accuracy_.rate = std::max(accuracy_.rate, static_cast<double>(rate_error));
    }
  }

  std::mt19937 rng_;
  std::unique_ptr<Vtb_geom> top_;
  Model model_;
  Accuracy accuracy_;
  std::vector<Record> received_;
  double credit_rate_ = 1.0;
  int amp_queue_ = 0;
  int pending_credits_ = 0;
  long clock_ = 0;
  long first_read_ = -1;
  long last_clock_ = -1;
  long last_set_clocks_ = 0;
  long first_read_clocks_ = 0;
  long read_to_record_ = 0;
  double rate_bits_ = 0.0;
  int passed_ = 0;
  int failed_ = 0;
};

// =============================================================================
// Scene generation
// =============================================================================

int64_t Uniform(std::mt19937& rng, int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(rng);
}

// Targets around the platform, within reach unless far is set
Scene RandomScene(std::mt19937& rng, int targets, int max_count, bool far) {
  Scene scene;
  scene.targets = targets;
  scene.pri = static_cast<uint16_t>(Uniform(rng, 3840, 38400));
  scene.px = Uniform(rng, -(int64_t{1} << 38), int64_t{1} << 38);
  scene.py = Uniform(rng, -(int64_t{1} << 38), int64_t{1} << 38);
  scene.pvx = static_cast<int32_t>(Uniform(rng, -(1 << 23), (1 << 23) - 1));
  scene.pvy = static_cast<int32_t>(Uniform(rng, -(1 << 23), (1 << 23) - 1));
  const int64_t reach = far ? (int64_t{1} << 34) : (int64_t{1} << 32);
  for (int t = 0; t < kTargets; ++t) {
    Target& target = scene.target[t];
    target.x = SignExtend(static_cast<uint64_t>(scene.px + Uniform(rng, -reach, reach)), 40);
    target.y = SignExtend(static_cast<uint64_t>(scene.py + Uniform(rng, -reach, reach)), 40);
    target.vx = static_cast<int32_t>(Uniform(rng, -(1 << 23), (1 << 23) - 1));
    target.vy = static_cast<int32_t>(Uniform(rng, -(1 << 23), (1 << 23) - 1));
    target.count = static_cast<int>(Uniform(rng, 0, max_count));
    target.swerling = Uniform(rng, 0, 1);
    target.rcs = static_cast<uint16_t>(Uniform(rng, 0, 65535));
    for (int s = 0; s < kScatterers; ++s) {
      Scatterer& scat = target.scat[s];
      scat.ox = Uniform(rng, -(1 << 23), (1 << 23) - 1);
      scat.oy = Uniform(rng, -(1 << 23), (1 << 23) - 1);
      scat.rcs = static_cast<uint16_t>(Uniform(rng, 0, 65535));
      scat.paths = static_cast<int>(Uniform(rng, 0, 7));
    }
  }
  for (int i = 0; i < kTargets; ++i) scene.order[i] = i;
  std::shuffle(scene.order, scene.order + kTargets, rng);
  return scene;
}

// Fixed positions on the axes, at the range limit and at the platform
Scene EdgeScene() {
  Scene scene;
  scene.pri = 3840;
  const int64_t edge = kLimit - 1;
  const int64_t places[][2] = {
      {0, 1000000},   {1000000, 0},   {0, -1000000},  {-1000000, 0},
      {edge, 0},      {-edge, 0},     {0, edge},      {0, -edge},
      {edge, edge},   {-edge, -edge}, {kLimit, 0},    {0, -kLimit},
      {0, 0},         {1, 0},         {-edge, edge},  {edge, -edge},
      {123456789, -987654321}, {-(int64_t{1} << 39), 5}, {(int64_t{1} << 39) - 1, 0}};
  scene.targets = sizeof(places) / sizeof(places[0]);
  for (int t = 0; t < scene.targets; ++t) {
    scene.target[t].x = places[t][0];
    scene.target[t].y = places[t][1];
    scene.target[t].count = 1;
    scene.target[t].rcs = 65535;
    scene.target[t].scat[0].rcs = 65535;
    scene.target[t].scat[0].paths = 1;
    scene.order[t] = t;
  }
  return scene;
}

// Look angles around the compass at 1 km and near the range limit, with the
// relative velocity at its largest, closing (sign 1) or receding (sign -1)
Scene RateScene(int sign) {
  Scene scene;
  scene.pri = 3840;
  scene.px = int64_t{5} << 30;
  scene.py = -(int64_t{3} << 30);
  scene.pvx = sign > 0 ? (1 << 23) - 1 : -(1 << 23);
  scene.pvy = scene.pvx;
  const int32_t target_v = sign > 0 ? -(1 << 23) : (1 << 23) - 1;
  const long double near = 1000.0L * 1048576.0L;
  const long double far = 8150.0L * 1048576.0L;
  scene.targets = 24;
  for (int t = 0; t < scene.targets; ++t) {
    Target& target = scene.target[t];
    const long double theta = kTwoPi * (t < 16 ? t / 16.0L + 0.001L : (t - 16) / 8.0L + 0.03L);
    const long double reach = t < 16 ? near : far;
    // Far targets stay inside the square of the range check
    const long double limit = static_cast<long double>(kLimit) - 4096.0L;
    const long double dx = std::max(-limit, std::min(limit, reach * std::sin(theta)));
    const long double dy = std::max(-limit, std::min(limit, reach * std::cos(theta)));
    target.x = scene.px + static_cast<int64_t>(std::llround(dx));
    target.y = scene.py + static_cast<int64_t>(std::llround(dy));
    target.vx = target_v;
    target.vy = (t % 3 == 2) ? -target_v - 1 : target_v;
    target.count = 1;
    target.rcs = 65535;
    target.scat[0].rcs = 65535;
    target.scat[0].paths = 1;
    scene.order[t] = t;
  }
  return scene;
}

}  // namespace

// =============================================================================
// Tests
// =============================================================================

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::string(argv[i]).rfind("+seed=", 0) == 0) seed = std::stoul(argv[i] + 6);
  }
  Bench bench(seed);
  std::mt19937& rng = bench.rng();

  // Full set, credits returned every clock
  Scene full = RandomScene(rng, kTargets, kScatterers, false);
  for (int t = 0; t < kTargets; ++t) full.target[t].count = kScatterers;
  bench.Load(full, 0);
  bench.RunSet(full, 0, 100, true, "full first");
  const long compute_to_read = bench.first_read_clocks();
  const long read_to_record = bench.read_to_record();
  bench.Check(compute_to_read == kComputeToRead,
              "compute to first read " + std::to_string(bench.first_read_clocks()));
  bench.Check(bench.read_to_record() == kReadToRecord,
              "read to record " + std::to_string(bench.read_to_record()));
  const long full_clocks = bench.last_set_clocks();
  bench.Check(full_clocks <= kComputeToRead + 256 + kReadToRecord,
              "256 scatterers in " + std::to_string(full_clocks) + " clocks");
  bench.Check(full_clocks < kUpdateBudget, "update budget");
  for (uint16_t p = 101; p < 106; ++p) {
    bench.RunSet(full, 0, p, false, "full pulse " + std::to_string(p));
  }

  // Slow credits, and the same pulse computed again
  bench.set_credit_rate(0.3);
  bench.RunSet(full, 0, 106, false, "slow credits");
  bench.RunSet(full, 0, 106, false, "same pulse again");
  bench.set_credit_rate(1.0);

  // One scatterer per target, trailing targets without scatterers
  Scene sparse = RandomScene(rng, 40, 1, false);
  for (int t = 0; t < kTargets; ++t) sparse.target[t].count = 1;
  for (int i = 30; i < 40; ++i) sparse.target[sparse.order[i]].count = 0;
  bench.Load(sparse, 1);
  bench.RunSet(sparse, 1, 107, true, "sparse first");
  bench.RunSet(sparse, 1, 108, false, "sparse next");

  // One scatterer on every target, the fastest target rate
  Scene single = RandomScene(rng, kTargets, 1, false);
  for (int t = 0; t < kTargets; ++t) single.target[t].count = 1;
  bench.Load(single, 0);
  bench.RunSet(single, 0, 150, true, "single");
  const long single_clocks = bench.last_set_clocks();
  bench.Check(single_clocks <= kComputeToRead + 2 * kTargets + kReadToRecord,
              "64 single scatterers in " + std::to_string(single_clocks) + " clocks");

  // Empty sets
  Scene empty = RandomScene(rng, 0, 4, false);
  bench.Load(empty, 0);
  bench.RunSet(empty, 0, 109, true, "no targets");
  Scene silent = RandomScene(rng, 12, 0, false);
  bench.Load(silent, 0);
  bench.RunSet(silent, 0, 110, true, "no scatterers");
  bench.RunSet(silent, 0, 111, false, "no scatterers next");

  // Geometry edges
  Scene edges = EdgeScene();
  bench.Load(edges, 1);
  bench.RunSet(edges, 1, 200, true, "edges");

  // Reset in the middle of a walk, then a fresh scene
  bench.Load(full, 0);
  bench.Start(0, 300, true);
  bench.ResetDuringWalk(60);
  bench.RunSet(full, 0, 301, true, "after reset");
  bench.RunSet(full, 0, 302, false, "after reset next");

  // Random scenes with random credit rates, several pulses each
  for (int n = 0; n < 12; ++n) {
    const int bank = n & 1;
    Scene scene = RandomScene(rng, static_cast<int>(Uniform(rng, 0, kTargets)), kScatterers,
                              (n % 3) == 0);
    bench.Load(scene, bank);
    bench.set_credit_rate(std::uniform_real_distribution<double>(0.2, 1.0)(rng));
    const uint16_t base = static_cast<uint16_t>(Uniform(rng, 0, 65535));
    bench.RunSet(scene, bank, base, true, "random " + std::to_string(n));
    for (int p = 1; p < 6; ++p) {
      bench.RunSet(scene, bank, static_cast<uint16_t>(base + p), false,
                   "random " + std::to_string(n) + " pulse " + std::to_string(p));
    }
  }

  // Range rates at 24 look angles with the largest relative velocities
  bench.set_credit_rate(1.0);
  for (int sign = 1; sign >= -1; sign -= 2) {
    const int bank = sign > 0 ? 0 : 1;
    Scene rates = RateScene(sign);
    bench.Load(rates, bank);
    const std::string name = sign > 0 ? "rates closing" : "rates receding";
    bench.RunSet(rates, bank, 400, true, name);
    for (int p = 1; p < 4; ++p) {
      bench.RunSet(rates, bank, static_cast<uint16_t>(400 + p), false,
                   name + " pulse " + std::to_string(p));
    }
  }

  // Long motion at full speed
  Scene fast = RandomScene(rng, 8, 2, false);
  for (int t = 0; t < kTargets; ++t) {
    fast.target[t].vx = (t & 1) ? (1 << 23) - 1 : -(1 << 23);
    fast.target[t].vy = (t & 2) ? (1 << 23) - 1 : -(1 << 23);
  }
  fast.pri = 38400;
  bench.Load(fast, 0);
  bench.RunSet(fast, 0, 65530, true, "fast first");
  for (int p = 1; p < 40; ++p) {
    bench.RunSet(fast, 0, static_cast<uint16_t>(65530 + p), false,
                 "fast pulse " + std::to_string(p));
  }

  const Accuracy& accuracy = bench.accuracy();
  std::printf("compute to first read %ld clocks, read to record %ld clocks, "
              "256 scatterers in %ld clocks\n",
              compute_to_read, read_to_record, full_clocks);
  std::printf("64 targets of one scatterer in %ld clocks\n", single_clocks);
  std::printf("against double precision over %ld records with R >= 1 m: range %.3f LSB, "
              "look angle %.3f LSB, sin %.3f LSB\n",
              accuracy.samples, accuracy.range, accuracy.angle, accuracy.sin);
  bench.Check(accuracy.range <= 0.5 + 1e-9, "range within 0.5 LSB");
  bench.Check(accuracy.angle <= 0.65, "look angle within 0.65 LSB");
  bench.Check(accuracy.sin <= 2.0, "sin within 2 LSB");
  std::printf("range rate against double precision: %.3f LSB worst, %.3f LSB of sin and cos "
              "per unit of velocity beyond the rounding; largest rate %.4f bits\n",
              accuracy.rate_lsb, accuracy.rate, bench.rate_bits());
  bench.Check(accuracy.rate <= 2.0, "range rate within 2 LSB of sin and cos");
  bench.Check(bench.rate_bits() < 30.6, "range rate below 2^30.6");

  std::printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
