// =============================================================================
// tb_group.cpp : delay grouper unit testbench
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vprt_group.h"
#include "verilated.h"

#ifndef GROUP_BUILD_M
#define GROUP_BUILD_M 0
#endif

// =============================================================================
// Constants of the Grouper specification
// =============================================================================

static const bool BUILD_M = GROUP_BUILD_M != 0;
static const int CHANNELS = BUILD_M ? 4 : 1;
static const uint32_t DELAY_MAX = BUILD_M ? 2046 : 8190;
static const int SLOTS = 32;
static const int QUEUE_DEPTH = 8;
static const int COEF_W = 18;
static const int MOMENT_W = 32;
static const int ALPHA_W = 30;
static const int BETA_W = 28;
static const int BIN_SHIFT_MAX = 16;
static const int FRAC_KEY_W = 18;
static const int CROSS_W = 4;
static const uint32_t CROSS_NONE = 15;
static const uint32_t CROSS_MAX = BUILD_M ? 3 : 10;
static const int MEMBERS_W = 12;
static const uint32_t MEMBERS_MAX = 4095;
static const int COUNT_MAX = 4095;
static const uint64_t POWER_MAX = 0xFFFFFFFFull;
static const int CNT_COEF_SAT = 17;
static const int CNT_DROPPED = 18;

// Write sequence: two pipeline clocks and 32 slot writes from e + 5
static const int WRITE_STEPS = 34;
static const int QUEUE_CHECK_OFFSET = 4;
static const int WRITE_START_OFFSET = 5;

static const int64_t WATCHDOG_CLOCKS = 200000;

// =============================================================================
// Port layout of the packed structs
// =============================================================================

// contrib_t, from bit 0: im[0..3], re[0..3], beta, alpha, crossing,
// delay_frac, delay_int, out_of_window, valid
static const int CONTRIB_BITS = 244;
static const int CONTRIB_RE = 72;
static const int CONTRIB_BETA = 144;
static const int CONTRIB_ALPHA = 172;
static const int CONTRIB_CROSS = 202;
static const int CONTRIB_FRAC = 206;
static const int CONTRIB_INT = 224;
static const int CONTRIB_OOW = 242;
static const int CONTRIB_VALID = 243;

// set_header_t, from bit 0
static const int HDR_SAT = 0;
static const int HDR_POWER = 12;
static const int HDR_DROPPED = 44;
static const int HDR_CONTRIB = 56;
static const int HDR_INFO = 68;
static const int INFO_BITS = 45;

// slot_t, from bit 0: w0[0..3], w1[0..3], c[0..3], b0[0..3], b1[0..3],
// beta_ref, members, alpha, crossing, delay, valid
static const int SLOT_W1 = 144;
static const int SLOT_C = 288;
static const int SLOT_B0 = 544;
static const int SLOT_B1 = 800;
static const int SLOT_BETA = 1056;
static const int SLOT_MEMBERS = 1084;
static const int SLOT_ALPHA = 1096;
static const int SLOT_CROSS = 1126;
static const int SLOT_DELAY = 1130;
static const int SLOT_VALID = 1143;

template <typename W>
static void put_bits(W& wide, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1) {
      wide[pos / 32] |= mask;
    } else {
      wide[pos / 32] &= ~mask;
    }
  }
}

template <typename W>
static uint64_t get_bits(const W& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int pos = lsb + bit;
    value |= uint64_t((wide[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

static int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  value &= (width == 64) ? ~0ull : ((1ull << width) - 1);
  return int64_t((value ^ sign) - sign);
}

// =============================================================================
// Reference model of one set
// =============================================================================

struct Contrib {
  bool valid = false;
  bool out_of_window = false;
  uint32_t delay_int = 0;
  int32_t delay_frac = 0;  // signed key fraction, 2^-16 sample
  uint32_t crossing = CROSS_NONE;
  int32_t alpha = 0;
  int32_t beta = 0;
  std::array<int32_t, 4> re{};
  std::array<int32_t, 4> im{};
};

using ContribPair = std::array<Contrib, 2>;

struct Header {
  uint64_t info = 0;
  uint32_t contributions = 0;
  uint32_t dropped = 0;
  uint64_t dropped_power = 0;
  uint32_t coef_saturations = 0;
  bool operator==(const Header& o) const {
    return info == o.info && contributions == o.contributions && dropped == o.dropped &&
           dropped_power == o.dropped_power && coef_saturations == o.coef_saturations;
  }
};

// Moment index: C, B0, B1; part: re, im
using Moments = std::array<std::array<std::array<int32_t, 2>, 3>, 4>;

struct SlotValue {
  bool valid = false;
  uint32_t delay = 0;
  int32_t beta_ref = 0;
  uint32_t crossing = 0;
  int32_t alpha = 0;
  uint32_t members = 0;
  std::array<int32_t, 4> w0_re{}, w0_im{}, w1_re{}, w1_im{};
  Moments moment{};
  bool operator==(const SlotValue& o) const {
    return valid == o.valid && delay == o.delay && beta_ref == o.beta_ref &&
           crossing == o.crossing && alpha == o.alpha && members == o.members && w0_re == o.w0_re &&
           w0_im == o.w0_im && w1_re == o.w1_re && w1_im == o.w1_im && moment == o.moment;
  }
};

struct SetValue {
  Header header;
  std::array<SlotValue, SLOTS> slot{};
};

// Forwarding and accumulation cases seen by the model
enum Cover {
  COV_SAME_CLOCK_NEW,
  COV_SAME_CLOCK_OLD,
  COV_PREV_CLOCK_NEW_L0_L0,
  COV_PREV_CLOCK_NEW_L0_L1,
  COV_PREV_CLOCK_NEW_L1_L0,
  COV_PREV_CLOCK_NEW_L1_L1,
  COV_TWO_CLOCKS_NEW,
  COV_BACK_TO_BACK_ACC,
  COV_HIT_AFTER_FULL,
  COV_DROP_FULL,
  COV_DROP_WINDOW,
  COV_SAME_CLOCK_OTHER_BIN,
  COV_PREV_CLOCK_OTHER_BIN,
  COV_HELD_DELAY_OTHER_BIN,
  COV_NEGATIVE_BIN_HIT,
  COV_SHARED_BIN_OFFSETS,
  COV_MOMENT_SATURATION,
  COV_SAME_CLOCK_OTHER_CROSS,
  COV_PREV_CLOCK_OTHER_CROSS,
  COV_SAME_CLOCK_OTHER_DIRECTION,
  COV_PREV_CLOCK_OTHER_DIRECTION,
  COV_CROSS_HIT,
  COV_KEYED_UP,
  COV_KEYED_DOWN,
  COV_MEMBERS_SATURATE,
  COV_COUNT
};

static const char* cover_name(int c) {
  static const char* names[] = {"same-clock new slot",     "same-clock old slot",
                                "next clock l0->l0",       "next clock l0->l1",
                                "next clock l1->l0",       "next clock l1->l1",
                                "two clocks new slot",     "back-to-back accumulate",
                                "hit after full",          "drop full",
                                "drop window",             "same clock, same delay, other bin",
                                "next clock, same delay, other bin",
                                "held delay, other bin",   "hit on a negative bin",
                                "one bin, two offsets",    "moment saturation",
                                "same clock, same delay and bin, other crossing",
                                "next clock, same delay and bin, other crossing",
                                "same clock, same crossing, other direction",
                                "next clock, same crossing, other direction",
                                "hit on a crossing slot",  "member keyed at d + 1",
                                "member keyed at d - 1",   "member count saturates"};
  return names[c];
}

static std::array<uint64_t, COV_COUNT> g_cover{};

static int64_t round_product(int64_t a, int64_t w) { return (a * w + 2048) >> 12; }

static int32_t finish_coef(int64_t acc, uint32_t& saturations) {
  int64_t v = (acc + 8) >> 4;
  const int64_t hi = (1 << (COEF_W - 1)) - 1;
  const int64_t lo = -(1 << (COEF_W - 1));
  if (v > hi) {
    ++saturations;
    return int32_t(hi);
  }
  if (v < lo) {
    ++saturations;
    return int32_t(lo);
  }
  return int32_t(v);
}

static int32_t finish_moment(int64_t acc, uint32_t& saturations) {
  const int64_t hi = (int64_t(1) << (MOMENT_W - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (MOMENT_W - 1));
  if (acc > hi || acc < lo) {
    ++saturations;
    ++g_cover[COV_MOMENT_SATURATION];
    return int32_t(acc > hi ? hi : lo);
  }
  return int32_t(acc);
}

// Reference rate and offset of a phase rate at bin shift s
static int32_t beta_ref_of(int32_t beta, int shift) {
  int s = std::min(shift, BIN_SHIFT_MAX);
  return int32_t(uint32_t(beta) & ~((1u << s) - 1));
}

static int64_t beta_offset_of(int32_t beta, int shift) { return int64_t(beta) - beta_ref_of(beta, shift); }

// Sequential allocation rule, one contribution at a time in arrival order
static SetValue model_set(uint64_t info, int shift, const std::vector<ContribPair>& clocks) {
  SetValue set;
  set.header.info = info;
  std::array<std::array<int64_t, 4>, SLOTS> a0re{}, a0im{}, a1re{}, a1im{};
  std::array<std::array<std::array<std::array<int64_t, 2>, 3>, 4>, SLOTS> amom{};
  std::array<uint32_t, SLOTS> tag{};
  std::array<int32_t, SLOTS> tag_beta{};
  std::array<uint32_t, SLOTS> tag_cross{};
  std::array<bool, SLOTS> tag_down{};
  std::array<int32_t, SLOTS> tag_alpha{};
  std::array<uint32_t, SLOTS> members{};
  std::array<int64_t, SLOTS> born{};
  std::array<int, SLOTS> born_lane{};
  std::array<int64_t, SLOTS> last_hit{};
  std::array<int64_t, SLOTS> first_offset{};
  last_hit.fill(-10);
  int used = 0;

  for (size_t t = 0; t < clocks.size(); ++t) {
    int lane0_slot = -1;
    bool lane0_new = false;
    for (int lane = 0; lane < 2; ++lane) {
      const Contrib& c = clocks[t][lane];
      if (!c.valid) continue;
      set.header.contributions = std::min<uint32_t>(set.header.contributions + 1, COUNT_MAX);
      int slot = -1;
      bool in_window = !c.out_of_window && c.delay_int <= DELAY_MAX;
      bool is_new = false;
      int32_t key_beta = beta_ref_of(c.beta, shift);
      int64_t offset = beta_offset_of(c.beta, shift);
      bool down = c.crossing != CROSS_NONE && c.alpha < 0;
      if (in_window) {
        bool delay_held = false;
        for (int s = 0; s < used; ++s) {
          bool same_delay = tag[s] == c.delay_int;
          bool same_bin = same_delay && tag_beta[s] == key_beta;
          bool same_cross = same_bin && tag_cross[s] == c.crossing;
          bool born_same = born[s] == int64_t(t) && born_lane[s] == 0 && lane == 1;
          bool born_prev = born[s] == int64_t(t) - 1;
          if (same_cross && tag_down[s] == down) slot = s;
          if (same_delay && !same_bin) {
            delay_held = true;
            if (born_same) ++g_cover[COV_SAME_CLOCK_OTHER_BIN];
            if (born_prev) ++g_cover[COV_PREV_CLOCK_OTHER_BIN];
          }
          if (same_bin && !same_cross) {
            if (born_same) ++g_cover[COV_SAME_CLOCK_OTHER_CROSS];
            if (born_prev) ++g_cover[COV_PREV_CLOCK_OTHER_CROSS];
          }
          if (same_cross && tag_down[s] != down) {
            if (born_same) ++g_cover[COV_SAME_CLOCK_OTHER_DIRECTION];
            if (born_prev) ++g_cover[COV_PREV_CLOCK_OTHER_DIRECTION];
          }
        }
        if (slot < 0 && used < SLOTS) {
          if (delay_held) ++g_cover[COV_HELD_DELAY_OTHER_BIN];
          slot = used++;
          tag[slot] = c.delay_int;
          tag_beta[slot] = key_beta;
          tag_cross[slot] = c.crossing;
          tag_down[slot] = down;
          tag_alpha[slot] = c.alpha;
          born[slot] = int64_t(t);
          born_lane[slot] = lane;
          first_offset[slot] = offset;
          is_new = true;
        } else if (slot >= 0) {
          if (used == SLOTS) ++g_cover[COV_HIT_AFTER_FULL];
          if (lane == 1 && slot == lane0_slot) {
            ++g_cover[lane0_new ? COV_SAME_CLOCK_NEW : COV_SAME_CLOCK_OLD];
          }
          if (born[slot] == int64_t(t) - 1) {
            ++g_cover[COV_PREV_CLOCK_NEW_L0_L0 + 2 * born_lane[slot] + lane];
          }
          if (born[slot] == int64_t(t) - 2) ++g_cover[COV_TWO_CLOCKS_NEW];
          if (last_hit[slot] == int64_t(t) - 1) ++g_cover[COV_BACK_TO_BACK_ACC];
          if (key_beta < 0) ++g_cover[COV_NEGATIVE_BIN_HIT];
          if (offset != first_offset[slot]) ++g_cover[COV_SHARED_BIN_OFFSETS];
          if (c.crossing != CROSS_NONE) ++g_cover[COV_CROSS_HIT];
        }
      }
      if (lane == 0) {
        lane0_slot = slot;
        lane0_new = is_new;
      }
      if (slot < 0) {
        ++g_cover[in_window ? COV_DROP_FULL : COV_DROP_WINDOW];
        set.header.dropped = std::min<uint32_t>(set.header.dropped + 1, COUNT_MAX);
        uint64_t power = uint64_t(int64_t(c.re[0]) * c.re[0] + int64_t(c.im[0]) * c.im[0]) >> 12;
        set.header.dropped_power = std::min(set.header.dropped_power + power, POWER_MAX);
        continue;
      }
      last_hit[slot] = int64_t(t);
      if (members[slot] == MEMBERS_MAX) ++g_cover[COV_MEMBERS_SATURATE];
      members[slot] = std::min(members[slot] + 1, MEMBERS_MAX);
      int64_t w1 = sign_extend(uint64_t(uint32_t(c.delay_frac)), FRAC_KEY_W);
      int64_t w0 = 65536 - w1;
      if (w1 < 0) ++g_cover[COV_KEYED_UP];
      if (w1 > 65535) ++g_cover[COV_KEYED_DOWN];
      for (int ch = 0; ch < CHANNELS; ++ch) {
        const int64_t amp[2] = {c.re[ch], c.im[ch]};
        for (int part = 0; part < 2; ++part) {
          int64_t r0 = round_product(amp[part], w0);
          int64_t r1 = round_product(amp[part], w1);
          (part ? a0im : a0re)[slot][ch] += r0;
          (part ? a1im : a1re)[slot][ch] += r1;
          amom[slot][ch][0][part] += (int64_t(c.alpha) * amp[part] + (1 << 16)) >> 17;
          amom[slot][ch][1][part] += (offset * r0 + (1 << 6)) >> 7;
          amom[slot][ch][2][part] += (offset * r1 + (1 << 6)) >> 7;
        }
      }
    }
  }

  uint32_t saturations = 0;
  for (int s = 0; s < used; ++s) {
    SlotValue& v = set.slot[s];
    v.valid = true;
    v.delay = tag[s];
    v.beta_ref = tag_beta[s];
    v.crossing = tag_cross[s];
    v.alpha = tag_alpha[s];
    v.members = members[s];
    for (int ch = 0; ch < CHANNELS; ++ch) {
      v.w0_re[ch] = finish_coef(a0re[s][ch], saturations);
      v.w0_im[ch] = finish_coef(a0im[s][ch], saturations);
      v.w1_re[ch] = finish_coef(a1re[s][ch], saturations);
      v.w1_im[ch] = finish_coef(a1im[s][ch], saturations);
      for (int m = 0; m < 3; ++m) {
        for (int part = 0; part < 2; ++part) {
          v.moment[ch][m][part] = finish_moment(amom[s][ch][m][part], saturations);
        }
      }
    }
  }
  set.header.coef_saturations = std::min<uint32_t>(saturations, COUNT_MAX);
  return set;
}

// =============================================================================
// Port-level model: set sequence, write timing and queue
// =============================================================================

struct Inputs {
  bool rst = false;
  bool compute = false;
  uint64_t info = 0;
  int bin_shift = 0;
  ContribPair contrib{};
  bool set_end = false;
  bool flush = false;
  bool rd_en = false;
  int rd_slot = 0;
  bool pop = false;
};

struct Outputs {
  bool busy = false;
  int count = 0;
  Header head;
  bool set_done = false;
  Header set_header;
  uint32_t count_evt = 0;
  bool rd_known = false;
  SlotValue rd_data;
};

struct PortModel {
  Outputs out;
  std::deque<SetValue> queue;
  bool collecting = false;
  uint64_t info = 0;
  int bin_shift = 0;
  std::vector<ContribPair> clocks;
  bool job = false;
  int64_t job_end = 0;
  int job_steps = 0;
  bool job_discard = false;
  SetValue job_set;

  void reset() {
    queue.clear();
    collecting = false;
    job = false;
    out.busy = false;
    out.set_done = false;
    out.set_header = Header{};
    out.count_evt = 0;
    out.rd_known = false;
    out.count = 0;
  }

  // Inputs of clock n give the outputs of clock n + 1
  void clock(int64_t n, const Inputs& in) {
    if (in.rst) {
      reset();
      return;
    }
    size_t held = queue.size();
    out.set_done = false;
    out.count_evt = 0;

    if (in.rd_en && !queue.empty()) {
      out.rd_data = queue.front().slot[in.rd_slot];
      out.rd_known = true;
    }
    if (in.flush) {
      queue.clear();
    } else if (in.pop && !queue.empty()) {
      queue.pop_front();
    }

    if (collecting && !in.compute) clocks.push_back(in.contrib);
    if (in.compute) {
      collecting = true;
      info = in.info;
      bin_shift = in.bin_shift;
      clocks.clear();
      out.busy = true;
    }
    if (in.set_end && collecting) {
      collecting = false;
      job = true;
      job_end = n;
      job_steps = 0;
      job_discard = false;
      job_set = model_set(info, bin_shift, clocks);
    }

    if (job && n == job_end + QUEUE_CHECK_OFFSET && held >= QUEUE_DEPTH) job_discard = true;
    if (job && job_discard && n == job_end + QUEUE_CHECK_OFFSET) {
      // A discarded set is never rounded, so only the drop strobe is given
      job = false;
      out.busy = false;
      out.count_evt = strobes(job_set.header) & (1u << CNT_DROPPED);
    } else if (job && n >= job_end + WRITE_START_OFFSET && !in.rd_en) {
      if (++job_steps == WRITE_STEPS) {
        job = false;
        out.busy = false;
        out.set_done = true;
        out.set_header = job_set.header;
        out.count_evt = strobes(job_set.header);
        queue.push_back(job_set);
      }
    }
    out.count = int(queue.size());
    if (!queue.empty()) out.head = queue.front().header;
  }

  static uint32_t strobes(const Header& h) {
    uint32_t evt = 0;
    if (h.dropped) evt |= 1u << CNT_DROPPED;
    if (h.coef_saturations) evt |= 1u << CNT_COEF_SAT;
    return evt;
  }
};

// =============================================================================
// Device under test
// =============================================================================

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vprt_group> dut;
  PortModel model;
  int64_t cycle = 0;
  int errors = 0;
  std::string first_error;
  std::mt19937_64 rng;

  explicit Bench(uint64_t seed) : rng(seed) {
    context = std::make_unique<VerilatedContext>();
    context->fatalOnError(false);
    const char* argv[] = {"tb", "+verilator+rand+reset+2"};
    context->commandArgs(2, argv);
    context->randSeed(int(seed & 0x7FFFFFFF));
    dut = std::make_unique<Vprt_group>(context.get());
  }

  void error(const std::string& what) {
    if (errors == 0) first_error = what;
    if (errors < 4) std::printf("    clock %lld: %s\n", (long long)cycle, what.c_str());
    ++errors;
  }

  static void drive_contrib(Vprt_group* d, int lane, const Contrib& c) {
    int base = lane * CONTRIB_BITS;
    for (int ch = 0; ch < 4; ++ch) {
      put_bits(d->i_contrib, base + 18 * ch, 18, uint64_t(uint32_t(c.im[ch])) & 0x3FFFF);
      put_bits(d->i_contrib, base + CONTRIB_RE + 18 * ch, 18, uint64_t(uint32_t(c.re[ch])) & 0x3FFFF);
    }
    put_bits(d->i_contrib, base + CONTRIB_BETA, BETA_W, uint64_t(uint32_t(c.beta)));
    put_bits(d->i_contrib, base + CONTRIB_ALPHA, ALPHA_W, uint64_t(uint32_t(c.alpha)));
    put_bits(d->i_contrib, base + CONTRIB_CROSS, CROSS_W, c.crossing);
    put_bits(d->i_contrib, base + CONTRIB_FRAC, FRAC_KEY_W, uint64_t(uint32_t(c.delay_frac)));
    put_bits(d->i_contrib, base + CONTRIB_INT, 18, c.delay_int);
    put_bits(d->i_contrib, base + CONTRIB_OOW, 1, c.out_of_window);
    put_bits(d->i_contrib, base + CONTRIB_VALID, 1, c.valid);
  }

  template <typename W>
  static Header read_header(const W& w) {
    Header h;
    h.coef_saturations = uint32_t(get_bits(w, HDR_SAT, 12));
    h.dropped_power = get_bits(w, HDR_POWER, 32);
    h.dropped = uint32_t(get_bits(w, HDR_DROPPED, 12));
    h.contributions = uint32_t(get_bits(w, HDR_CONTRIB, 12));
    h.info = get_bits(w, HDR_INFO, INFO_BITS);
    return h;
  }

  SlotValue read_slot() const {
    SlotValue v;
    const auto& w = dut->o_setq_rd_data;
    for (int ch = 0; ch < 4; ++ch) {
      v.w0_re[ch] = int32_t(sign_extend(get_bits(w, 36 * ch, 18), 18));
      v.w0_im[ch] = int32_t(sign_extend(get_bits(w, 36 * ch + 18, 18), 18));
      v.w1_re[ch] = int32_t(sign_extend(get_bits(w, SLOT_W1 + 36 * ch, 18), 18));
      v.w1_im[ch] = int32_t(sign_extend(get_bits(w, SLOT_W1 + 36 * ch + 18, 18), 18));
    }
    for (int ch = 0; ch < 4; ++ch) {
      const int base[3] = {SLOT_C, SLOT_B0, SLOT_B1};
      for (int m = 0; m < 3; ++m) {
        for (int part = 0; part < 2; ++part) {
          v.moment[ch][m][part] =
              int32_t(get_bits(w, base[m] + 2 * MOMENT_W * ch + MOMENT_W * part, MOMENT_W));
        }
      }
    }
    v.beta_ref = int32_t(sign_extend(get_bits(w, SLOT_BETA, BETA_W), BETA_W));
    v.members = uint32_t(get_bits(w, SLOT_MEMBERS, MEMBERS_W));
    v.alpha = int32_t(sign_extend(get_bits(w, SLOT_ALPHA, ALPHA_W), ALPHA_W));
    v.crossing = uint32_t(get_bits(w, SLOT_CROSS, CROSS_W));
    v.delay = uint32_t(get_bits(w, SLOT_DELAY, 13));
    v.valid = get_bits(w, SLOT_VALID, 1) != 0;
    return v;
  }

  static std::string show(const Header& h) {
    char text[160];
    std::snprintf(text, sizeof text, "{info %09llx contrib %u dropped %u power %llu sat %u}",
                  (unsigned long long)h.info, h.contributions, h.dropped,
                  (unsigned long long)h.dropped_power, h.coef_saturations);
    return text;
  }

  static std::string show(const SlotValue& s) {
    char text[400];
    std::snprintf(text, sizeof text,
                  "{valid %d delay %u beta_ref %d crossing %u alpha %d members %u w0 (%d,%d) "
                  "w1 (%d,%d) c (%d,%d) b0 (%d,%d) b1 (%d,%d)%s}",
                  s.valid, s.delay, s.beta_ref, s.crossing, s.alpha, s.members, s.w0_re[0], s.w0_im[0], s.w1_re[0], s.w1_im[0],
                  s.moment[0][0][0], s.moment[0][0][1], s.moment[0][1][0], s.moment[0][1][1],
                  s.moment[0][2][0], s.moment[0][2][1], CHANNELS > 1 ? " ..." : "");
    return text;
  }

  void compare() {
    const Outputs& e = model.out;
    auto check = [&](bool ok, const std::string& what) {
      if (!ok) error(what);
    };
    check(bool(dut->o_busy) == e.busy, "o_busy expected " + std::to_string(e.busy) + " seen " +
                                           std::to_string(int(dut->o_busy)));
    check(int(dut->o_setq_count) == e.count, "o_setq_count expected " + std::to_string(e.count) +
                                                 " seen " + std::to_string(int(dut->o_setq_count)));
    check(bool(dut->o_setq_valid) == (e.count > 0), "o_setq_valid expected " +
                                                        std::to_string(e.count > 0));
    if (e.count > 0) {
      Header h = read_header(dut->o_setq_header);
      check(h == e.head, "o_setq_header expected " + show(e.head) + " seen " + show(h));
    }
    check(bool(dut->o_set_done) == e.set_done, "o_set_done expected " + std::to_string(e.set_done));
    Header sh = read_header(dut->o_set_header);
    check(sh == e.set_header, "o_set_header expected " + show(e.set_header) + " seen " + show(sh));
    check(uint32_t(dut->o_count) == e.count_evt, "o_count expected " + std::to_string(e.count_evt) +
                                                     " seen " + std::to_string(dut->o_count));
    if (e.rd_known) {
      SlotValue s = read_slot();
      if (!(s == e.rd_data)) {
        std::string detail = "o_setq_rd_data expected " + show(e.rd_data) + " seen " + show(s);
        for (int ch = 1; ch < 4; ++ch) {
          if (s.w0_re[ch] != e.rd_data.w0_re[ch] || s.w0_im[ch] != e.rd_data.w0_im[ch] ||
              s.w1_re[ch] != e.rd_data.w1_re[ch] || s.w1_im[ch] != e.rd_data.w1_im[ch] ||
              s.moment[ch] != e.rd_data.moment[ch]) {
            detail += " (channel " + std::to_string(ch) + " differs)";
            break;
          }
        }
        check(false, detail);
      }
    }
  }

  void step(const Inputs& in) {
    dut->i_rst_n = !in.rst;
    dut->i_compute = (uint64_t(in.compute) << INFO_BITS) | (in.info & ((1ull << INFO_BITS) - 1));
    dut->i_rate_bin_shift = in.compute ? in.bin_shift : int(rng() % (BIN_SHIFT_MAX + 1));
    for (int lane = 0; lane < 2; ++lane) drive_contrib(dut.get(), lane, in.contrib[lane]);
    dut->i_set_end = in.set_end;
    dut->i_flush = in.flush;
    dut->i_setq_rd_en = in.rd_en;
    dut->i_setq_rd_slot = in.rd_slot;
    dut->i_setq_pop = in.pop;
    dut->i_clk = 0;
    dut->eval();
    dut->i_clk = 1;
    dut->eval();
    model.clock(cycle, in);
    ++cycle;
    if (context->gotError()) {
      error("assertion or $error in the RTL");
      context->gotError(false);
    }
    compare();
  }
};

// =============================================================================
// Stimulus
// =============================================================================

struct SetPlan {
  uint64_t info = 0;
  int bin_shift = 0;
  std::vector<ContribPair> clocks;
  int gap_before = 1;
};

enum class Reader { None, Taps, Random };

struct Scenario {
  std::vector<SetPlan> sets;
  Reader reader = Reader::Taps;
  int read_percent = 30;
  int pop_percent = 5;
  int hold_queue = 0;           // taps-like reader waits until this many sets are held
  int64_t flush_at_set = -1;    // flush after this set is done
  int64_t reset_at_clock = -1;  // reset pulse inside the run, relative to the start
  int reset_clocks = 3;
  bool drain = true;
};

static Contrib junk(std::mt19937_64& rng) {
  Contrib c;
  c.valid = false;
  c.out_of_window = rng() & 1;
  c.delay_int = uint32_t(rng() & 0x3FFFF);
  c.delay_frac = int32_t(sign_extend(rng(), FRAC_KEY_W));
  c.crossing = uint32_t(rng() & 0xF);
  c.alpha = int32_t(sign_extend(rng(), ALPHA_W));
  c.beta = int32_t(sign_extend(rng(), BETA_W));
  for (int ch = 0; ch < 4; ++ch) {
    c.re[ch] = int32_t(sign_extend(rng(), 18));
    c.im[ch] = int32_t(sign_extend(rng(), 18));
  }
  return c;
}

static Contrib make(std::mt19937_64& rng, uint32_t delay, int32_t amplitude_bits = 18) {
  Contrib c = junk(rng);
  c.valid = true;
  c.out_of_window = false;
  c.delay_int = delay;
  c.delay_frac = int32_t(rng() & 0xFFFF);
  c.crossing = CROSS_NONE;
  c.alpha = 0;
  c.beta = 0;
  for (int ch = 0; ch < 4; ++ch) {
    c.re[ch] = int32_t(sign_extend(rng(), amplitude_bits));
    c.im[ch] = int32_t(sign_extend(rng(), amplitude_bits));
    if (!BUILD_M && ch > 0) {
      // Junk on the channels that W does not have
      c.re[ch] = int32_t(sign_extend(rng(), 18));
      c.im[ch] = int32_t(sign_extend(rng(), 18));
    }
  }
  return c;
}

static Contrib make_rated(std::mt19937_64& rng, uint32_t delay, int32_t beta, int32_t alpha,
                          int32_t amplitude_bits = 18) {
  Contrib c = make(rng, delay, amplitude_bits);
  c.beta = beta;
  c.alpha = alpha;
  return c;
}

static int32_t random_alpha(std::mt19937_64& rng) {
  return int32_t(sign_extend(rng(), 1 + int(rng() % ALPHA_W)));
}

static uint64_t random_info(std::mt19937_64& rng) { return rng() & ((1ull << INFO_BITS) - 1); }

// Runs one scenario on a fresh reset and returns the failure count
static int run_scenario(Bench& b, const Scenario& sc) {
  Inputs idle;
  b.errors = 0;

  // Reset with random initial state underneath
  for (int i = 0; i < 4; ++i) {
    Inputs in;
    in.rst = true;
    b.step(in);
  }
  int64_t start = b.cycle;

  size_t next_set = 0;
  int64_t gap = 0;
  bool issuing = false;
  size_t clock_index = 0;
  bool compute_sent = false;
  int sets_done = 0;
  bool flushed = false;

  int read_slot = -1;  // taps-like reader position, -1 idle
  bool pop_pending = false;

  while (true) {
    if (b.cycle - start > WATCHDOG_CLOCKS) {
      b.error("watchdog: scenario did not finish");
      break;
    }
    Inputs in;
    in.contrib = {junk(b.rng), junk(b.rng)};
    bool busy = b.model.out.busy;
    int held = b.model.out.count;
    bool collecting_now = issuing;

    if (sc.reset_at_clock >= 0 && b.cycle - start >= sc.reset_at_clock &&
        b.cycle - start < sc.reset_at_clock + sc.reset_clocks) {
      in.rst = true;
      issuing = false;
      read_slot = -1;
      pop_pending = false;
      b.step(in);
      continue;
    }

    // Set issue
    if (!issuing && !busy && next_set < sc.sets.size()) {
      if (gap >= sc.sets[next_set].gap_before) {
        in.compute = true;
        in.info = sc.sets[next_set].info;
        in.bin_shift = sc.sets[next_set].bin_shift;
        issuing = true;
        clock_index = 0;
        compute_sent = true;
        gap = 0;
      } else {
        ++gap;
      }
    } else if (issuing && !in.compute && compute_sent) {
      const SetPlan& plan = sc.sets[next_set];
      if (clock_index < plan.clocks.size()) {
        in.contrib = plan.clocks[clock_index];
        for (int lane = 0; lane < 2; ++lane) {
          if (!in.contrib[lane].valid) in.contrib[lane] = junk(b.rng);
        }
        ++clock_index;
      } else {
        in.set_end = true;
        issuing = false;
        ++next_set;
      }
    }
    (void)collecting_now;

    // Read side
    if (held > 0) {
      if (sc.reader == Reader::Taps) {
        if (pop_pending) {
          in.pop = true;
          pop_pending = false;
        } else if (read_slot >= 0) {
          in.rd_en = true;
          in.rd_slot = read_slot;
          if (++read_slot == SLOTS) {
            read_slot = -1;
            pop_pending = true;
          }
        } else if (held >= std::max(1, sc.hold_queue) || (next_set >= sc.sets.size() && !busy)) {
          in.rd_en = true;
          in.rd_slot = 0;
          read_slot = 1;
        }
      } else if (sc.reader == Reader::Random) {
        if (int(b.rng() % 100) < sc.read_percent) {
          in.rd_en = true;
          in.rd_slot = int(b.rng() % SLOTS);
        }
        bool finished = next_set >= sc.sets.size() && !busy;
        if (int(b.rng() % 100) < (finished ? 50 : sc.pop_percent)) in.pop = true;
      }
    }

    // Flush once the chosen set is in the queue and the grouper is idle
    if (sc.flush_at_set >= 0 && !flushed && sets_done > sc.flush_at_set && !busy && !in.compute) {
      in.flush = true;
      in.pop = (b.rng() & 1) && held > 0;
      flushed = true;
      read_slot = -1;
      pop_pending = false;
    }

    if (b.model.out.set_done) ++sets_done;
    b.step(in);

    bool finished = next_set >= sc.sets.size() && !issuing && !b.model.out.busy;
    if (finished && (!sc.drain || (b.model.out.count == 0 && read_slot < 0 && !pop_pending))) break;
    if (finished && sc.reader == Reader::None) break;
  }
  for (int i = 0; i < 3; ++i) b.step(idle);
  return b.errors;
}

// =============================================================================
// Cases
// =============================================================================

static std::vector<ContribPair> pairs_from(const std::vector<Contrib>& list, std::mt19937_64& rng,
                                           int gap_percent = 0) {
  std::vector<ContribPair> clocks;
  size_t i = 0;
  while (i < list.size()) {
    ContribPair p{junk(rng), junk(rng)};
    for (int lane = 0; lane < 2 && i < list.size(); ++lane) {
      if (gap_percent && int(rng() % 100) < gap_percent) continue;
      p[lane] = list[i++];
    }
    clocks.push_back(p);
  }
  return clocks;
}

struct CaseResult {
  std::string name;
  int errors;
};

static std::vector<CaseResult> g_results;

static void report(const std::string& name, int errors, const std::string& note = "") {
  std::printf("%s %-28s %s\n", errors ? "FAIL" : "PASS", name.c_str(), note.c_str());
  g_results.push_back({name, errors});
}

static void case_distinct33(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  std::vector<Contrib> list;
  for (int i = 0; i < 33; ++i) list.push_back(make(b.rng, 100 + 7 * i));
  // Late contributions: one on a held delay, one on a new delay
  list.push_back(make(b.rng, 100 + 7 * 5));
  list.push_back(make(b.rng, 5000 % (DELAY_MAX + 1)));
  plan.clocks = pairs_from(list, b.rng);
  SetValue expect = model_set(plan.info, plan.bin_shift, plan.clocks);
  sc.sets.push_back(plan);
  int errors = run_scenario(b, sc);
  char note[128];
  std::snprintf(note, sizeof note, "dropped %u power %llu", expect.header.dropped,
                (unsigned long long)expect.header.dropped_power);
  if (expect.header.dropped != 2) ++errors;
  report("distinct_33_delays", errors, note);
}

static void case_equal_delays(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  // Equal in one clock, again in the next, then crossing lanes
  plan.clocks.push_back({make(b.rng, 10), make(b.rng, 10)});
  plan.clocks.push_back({make(b.rng, 10), make(b.rng, 10)});
  plan.clocks.push_back({make(b.rng, 11), make(b.rng, 12)});
  plan.clocks.push_back({make(b.rng, 12), make(b.rng, 11)});
  plan.clocks.push_back({make(b.rng, 13), make(b.rng, 11)});
  plan.clocks.push_back({make(b.rng, 11), make(b.rng, 13)});
  plan.clocks.push_back({junk(b.rng), junk(b.rng)});
  plan.clocks.push_back({make(b.rng, 13), make(b.rng, 13)});
  plan.clocks.push_back({make(b.rng, 14), junk(b.rng)});
  plan.clocks.push_back({junk(b.rng), make(b.rng, 14)});
  plan.clocks.push_back({make(b.rng, 14), make(b.rng, 15)});
  plan.clocks.push_back({make(b.rng, 15), make(b.rng, 15)});
  sc.sets.push_back(plan);
  report("equal_delays_same_and_next", run_scenario(b, sc));
}

static void case_random_forwarding(Bench& b, int sets, int alphabet, const std::string& name) {
  Scenario sc;
  sc.reader = Reader::Taps;
  for (int s = 0; s < sets; ++s) {
    SetPlan plan;
    plan.info = random_info(b.rng);
    plan.gap_before = int(b.rng() % 4);
    std::vector<uint32_t> delays;
    for (int i = 0; i < alphabet; ++i) delays.push_back(uint32_t(b.rng() % (DELAY_MAX + 1)));
    int count = 40 + int(b.rng() % 300);
    std::vector<Contrib> list;
    for (int i = 0; i < count; ++i) {
      uint32_t d = delays[b.rng() % delays.size()];
      // Bias toward repeats of the last two delays for forwarding
      if (!list.empty() && b.rng() % 3 == 0) d = list[list.size() - 1 - (b.rng() % std::min<size_t>(list.size(), 3))].delay_int;
      list.push_back(make(b.rng, d, 14 + int(b.rng() % 5)));
    }
    plan.clocks = pairs_from(list, b.rng, 15);
    sc.sets.push_back(plan);
  }
  report(name, run_scenario(b, sc));
}

static void case_window(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  std::vector<Contrib> list;
  list.push_back(make(b.rng, 0));
  list.push_back(make(b.rng, DELAY_MAX));
  list.push_back(make(b.rng, DELAY_MAX + 1));
  list.push_back(make(b.rng, DELAY_MAX + 2));
  list.push_back(make(b.rng, 8191));
  list.push_back(make(b.rng, 0x3FFFF));
  list.push_back(make(b.rng, 0x20000 | 5));
  Contrib flagged = make(b.rng, 17);
  flagged.out_of_window = true;
  list.push_back(flagged);
  list.push_back(make(b.rng, 17));
  Contrib flagged_held = make(b.rng, 0);
  flagged_held.out_of_window = true;
  list.push_back(flagged_held);
  if (BUILD_M) {
    list.push_back(make(b.rng, 2047));
    list.push_back(make(b.rng, 2048 + 17));
  }
  plan.clocks = pairs_from(list, b.rng);
  sc.sets.push_back(plan);
  report("out_of_window_both_ends", run_scenario(b, sc));
}

static void case_saturation(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  std::vector<Contrib> list;
  const int32_t full_pos = (1 << 17) - 1;
  const int32_t full_neg = -(1 << 17);
  for (int i = 0; i < 6; ++i) {
    Contrib c = make(b.rng, 40);
    c.delay_frac = 0;
    for (int ch = 0; ch < 4; ++ch) {
      c.re[ch] = full_pos;
      c.im[ch] = full_neg;
    }
    list.push_back(c);
    Contrib d = make(b.rng, 41);
    d.delay_frac = 0xFFFF;
    for (int ch = 0; ch < 4; ++ch) {
      d.re[ch] = full_neg;
      d.im[ch] = full_pos;
    }
    list.push_back(d);
    Contrib e = make(b.rng, 42);
    e.delay_frac = 0x8000;
    for (int ch = 0; ch < 4; ++ch) {
      e.re[ch] = full_neg;
      e.im[ch] = full_neg;
    }
    list.push_back(e);
  }
  // One full-scale contribution alone must not saturate
  Contrib single = make(b.rng, 43);
  single.delay_frac = 0;
  for (int ch = 0; ch < 4; ++ch) {
    single.re[ch] = full_neg;
    single.im[ch] = full_pos;
  }
  list.push_back(single);
  plan.clocks = pairs_from(list, b.rng);
  SetValue expect = model_set(plan.info, plan.bin_shift, plan.clocks);
  sc.sets.push_back(plan);
  int errors = run_scenario(b, sc);
  if (expect.header.coef_saturations == 0) ++errors;
  report("coefficient_saturation", errors,
         "saturations " + std::to_string(expect.header.coef_saturations));
}

static void case_dropped_power_saturates(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  std::vector<Contrib> list;
  for (int i = 0; i < 600; ++i) {
    Contrib c = make(b.rng, DELAY_MAX + 1);
    c.re[0] = -(1 << 17);
    c.im[0] = -(1 << 17);
    list.push_back(c);
  }
  plan.clocks = pairs_from(list, b.rng);
  sc.sets.push_back(plan);
  report("dropped_power_saturates", run_scenario(b, sc));
}

static void case_count_saturates(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  std::vector<Contrib> list;
  for (int i = 0; i < 4100; ++i) {
    uint32_t d = (i % 3 == 0) ? DELAY_MAX + 1 : uint32_t(i % 40);
    list.push_back(make(b.rng, d, 8));
  }
  plan.clocks = pairs_from(list, b.rng);
  sc.sets.push_back(plan);
  report("header_counts_saturate", run_scenario(b, sc));
}

static void case_empty_set(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  sc.sets.push_back(plan);
  sc.sets.push_back(plan);
  sc.sets[1].info = random_info(b.rng);
  report("empty_set", run_scenario(b, sc));
}

static std::vector<SetPlan> small_sets(Bench& b, int n) {
  std::vector<SetPlan> sets;
  for (int s = 0; s < n; ++s) {
    SetPlan plan;
    plan.info = random_info(b.rng);
    std::vector<Contrib> list;
    int count = 1 + int(b.rng() % 40);
    for (int i = 0; i < count; ++i) list.push_back(make(b.rng, uint32_t(b.rng() % (DELAY_MAX + 1)), 16));
    plan.clocks = pairs_from(list, b.rng, 10);
    sets.push_back(plan);
  }
  return sets;
}

static void case_queue_full_empty(Bench& b) {
  Scenario sc;
  sc.sets = small_sets(b, QUEUE_DEPTH);
  sc.reader = Reader::Taps;
  sc.hold_queue = QUEUE_DEPTH;
  report("queue_fill_to_8_and_drain", run_scenario(b, sc));
}

static void case_reads_during_write(Bench& b) {
  Scenario sc;
  sc.sets = small_sets(b, 12);
  sc.reader = Reader::Random;
  sc.read_percent = 45;
  sc.pop_percent = 4;
  report("reads_while_writing", run_scenario(b, sc));
}

static void case_taps_reader_stream(Bench& b) {
  Scenario sc;
  sc.sets = small_sets(b, 10);
  sc.reader = Reader::Taps;
  report("taps_reader_stream", run_scenario(b, sc));
}

static void case_flush(Bench& b) {
  Scenario sc;
  sc.sets = small_sets(b, 6);
  sc.reader = Reader::None;
  sc.flush_at_set = 2;
  sc.drain = false;
  int errors = run_scenario(b, sc);
  Scenario after;
  after.sets = small_sets(b, 2);
  after.reader = Reader::Taps;
  errors += run_scenario(b, after);
  report("flush", errors);
}

static void case_reset_mid_set(Bench& b) {
  Scenario sc;
  sc.sets = small_sets(b, 4);
  sc.reader = Reader::Taps;
  sc.hold_queue = 2;
  sc.reset_at_clock = 70 + int(b.rng() % 40);
  sc.reset_clocks = 2;
  int errors = run_scenario(b, sc);
  Scenario after;
  after.sets = small_sets(b, 2);
  after.sets[0].gap_before = 0;
  errors += run_scenario(b, after);
  report("reset_in_mid_set", errors);
}

static void case_reset_mid_write(Bench& b) {
  Scenario sc;
  sc.sets = small_sets(b, 1);
  std::vector<Contrib> list;
  for (int i = 0; i < 20; ++i) list.push_back(make(b.rng, uint32_t(b.rng() % (DELAY_MAX + 1)), 16));
  sc.sets[0].clocks = pairs_from(list, b.rng);
  sc.sets[0].gap_before = 0;
  sc.reader = Reader::None;
  sc.drain = false;
  sc.reset_at_clock = 30;
  sc.reset_clocks = 1;
  sc.sets.push_back(small_sets(b, 1)[0]);
  sc.sets[1].gap_before = 0;
  int errors = run_scenario(b, sc);
  report("reset_in_write_sequence", errors);
}

static void case_full_pulse(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  std::vector<Contrib> list;
  std::vector<uint32_t> delays;
  for (int i = 0; i < 45; ++i) delays.push_back(uint32_t(b.rng() % (DELAY_MAX + 60)));
  for (int i = 0; i < 2048; ++i) list.push_back(make(b.rng, delays[b.rng() % delays.size()], 12));
  plan.clocks = pairs_from(list, b.rng);
  sc.sets.push_back(plan);
  sc.reader = Reader::Random;
  sc.read_percent = 20;
  report("full_pulse_2048", run_scenario(b, sc));
}

// Equal delays in one rate bin and in neighbouring bins, in one clock and
// the next, in both lane orders, with negative rates on the bin edges
static void case_bins_same_and_next(Bench& b, int shift) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  plan.bin_shift = shift;
  const int32_t width = int32_t(1) << std::min(shift, BIN_SHIFT_MAX);
  const int32_t inside = (width > 1) ? 1 : 0;
  const int32_t base = int32_t(sign_extend(b.rng(), 20)) & ~(width - 1);
  const int32_t top = (int32_t(1) << (BETA_W - 1)) - 1;
  auto rated = [&](uint32_t delay, int32_t beta) {
    return make_rated(b.rng, delay, beta, random_alpha(b.rng));
  };
  plan.clocks.push_back({rated(10, base), rated(10, base + inside)});
  plan.clocks.push_back({rated(10, base + width), rated(10, base)});
  plan.clocks.push_back({rated(10, base + width + inside), rated(10, base + 2 * width)});
  plan.clocks.push_back({rated(10, base + 2 * width), rated(11, base)});
  plan.clocks.push_back({rated(11, base + width), rated(11, base + inside)});
  plan.clocks.push_back({rated(12, -1), rated(12, -width)});
  plan.clocks.push_back({rated(12, -width - 1), rated(12, 0)});
  plan.clocks.push_back({rated(12, width - 1), rated(12, -1)});
  plan.clocks.push_back({rated(13, -top - 1), rated(13, top)});
  plan.clocks.push_back({rated(13, top - inside), rated(13, -top - 1 + inside)});
  plan.clocks.push_back({junk(b.rng), rated(12, -2 * width)});
  plan.clocks.push_back({rated(12, -width - inside), junk(b.rng)});
  sc.sets.push_back(plan);
  report("rate_bins_same_and_next_s" + std::to_string(shift), run_scenario(b, sc));
}

// 33 distinct keys on one delay, the last one dropped
static void case_distinct33_keys(Bench& b, int shift) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  plan.bin_shift = shift;
  const int32_t width = int32_t(1) << shift;
  std::vector<Contrib> list;
  for (int k = -16; k <= 16; ++k) {
    int32_t offset = int32_t(b.rng() % uint64_t(width));
    list.push_back(make_rated(b.rng, 77, k * width + offset, random_alpha(b.rng)));
  }
  // Late contributions: one on a held key, one on a new key
  list.push_back(make_rated(b.rng, 77, 3 * width + width - 1, random_alpha(b.rng)));
  list.push_back(make_rated(b.rng, 77, 40 * width, random_alpha(b.rng)));
  plan.clocks = pairs_from(list, b.rng);
  SetValue expect = model_set(plan.info, plan.bin_shift, plan.clocks);
  sc.sets.push_back(plan);
  int errors = run_scenario(b, sc);
  if (expect.header.dropped != 2) ++errors;
  report("distinct_33_keys_s" + std::to_string(shift), errors,
         "dropped " + std::to_string(expect.header.dropped));
}

// Full-scale amplitudes at the largest rates and offsets into one slot
static void case_moment_saturation(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  plan.bin_shift = BIN_SHIFT_MAX;
  const int32_t alpha_max = (int32_t(1) << (ALPHA_W - 1)) - 1;
  const int32_t full_pos = (1 << 17) - 1;
  const int32_t full_neg = -(1 << 17);
  std::vector<Contrib> list;
  for (int i = 0; i < 5; ++i) {
    for (int sign = 0; sign < 2; ++sign) {
      Contrib c = make_rated(b.rng, 50 + sign, 0xFFFF, sign ? -alpha_max - 1 : alpha_max);
      c.delay_frac = (i & 1) ? 0xFFFF : 0;
      for (int ch = 0; ch < 4; ++ch) {
        c.re[ch] = full_pos;
        c.im[ch] = full_neg;
      }
      list.push_back(c);
    }
  }
  // One such contribution alone stays within the moment range
  Contrib single = make_rated(b.rng, 52, 0x1FFFF, alpha_max);
  for (int ch = 0; ch < 4; ++ch) {
    single.re[ch] = full_neg;
    single.im[ch] = full_pos;
  }
  list.push_back(single);
  plan.clocks = pairs_from(list, b.rng);
  SetValue expect = model_set(plan.info, plan.bin_shift, plan.clocks);
  sc.sets.push_back(plan);
  int errors = run_scenario(b, sc);
  if (expect.header.coef_saturations == 0) ++errors;
  report("moment_saturation", errors,
         "saturations " + std::to_string(expect.header.coef_saturations));
}

// Delay moments that end exactly on both limits of the 32-bit slot word, so
// neither is clamped. Pairs of opposite amplitude cancel in W0 and add in C.
static void case_moment_limits(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  plan.bin_shift = 0;
  const int32_t alpha_big = (int32_t(1) << (ALPHA_W - 1)) - 2;
  const int32_t half = 1 << 16;
  auto member = [&](uint32_t delay, int32_t alpha, int32_t re) {
    Contrib c = make_rated(b.rng, delay, 0, alpha);
    c.delay_frac = 0;
    for (int ch = 0; ch < 4; ++ch) {
      c.re[ch] = re;
      c.im[ch] = 0;
    }
    return c;
  };
  std::vector<Contrib> list;
  for (int i = 0; i < 4; ++i) {
    // 2^28 - 1 each toward the upper limit
    list.push_back(member(60, alpha_big, half));
    list.push_back(member(60, -alpha_big, -half));
    // -2^28 + 1 each toward the lower limit
    list.push_back(member(61, alpha_big, -half));
    list.push_back(member(61, -alpha_big, half));
  }
  list.push_back(member(60, 14, half));
  list.push_back(member(61, 17, -half));
  plan.clocks = pairs_from(list, b.rng);
  SetValue expect = model_set(plan.info, plan.bin_shift, plan.clocks);
  sc.sets.push_back(plan);
  int errors = run_scenario(b, sc);
  if (expect.header.coef_saturations != 0) ++errors;
  if (expect.slot[0].moment[0][0][0] != INT32_MAX || expect.slot[1].moment[0][0][0] != INT32_MIN) ++errors;
  report("moment_limits", errors);
}

// Random sets from small key pools with random bin shifts and rates
static void case_random_rates(Bench& b, int sets, int alphabet, const std::string& name) {
  Scenario sc;
  sc.reader = Reader::Random;
  sc.read_percent = 25;
  sc.pop_percent = 5;
  for (int s = 0; s < sets; ++s) {
    SetPlan plan;
    plan.info = random_info(b.rng);
    plan.gap_before = int(b.rng() % 4);
    const int shifts[] = {0, 0, 1, 3, 8, 14, 16, 16};
    plan.bin_shift = shifts[b.rng() % 8];
    const int32_t width = int32_t(1) << plan.bin_shift;
    std::vector<uint32_t> delays;
    std::vector<int32_t> bins;
    for (int i = 0; i < alphabet; ++i) delays.push_back(uint32_t(b.rng() % (DELAY_MAX + 1)));
    for (int i = 0; i < 4; ++i) bins.push_back(int32_t(sign_extend(b.rng(), 6)) * width);
    int count = 40 + int(b.rng() % 300);
    std::vector<Contrib> list;
    for (int i = 0; i < count; ++i) {
      uint32_t d = delays[b.rng() % delays.size()];
      int32_t beta = bins[b.rng() % bins.size()] + int32_t(b.rng() % uint64_t(width));
      if (b.rng() % 8 == 0) beta = int32_t(sign_extend(b.rng(), BETA_W));
      // Bias toward repeats of the last keys for forwarding
      if (!list.empty() && b.rng() % 3 == 0) {
        const Contrib& prev = list[list.size() - 1 - (b.rng() % std::min<size_t>(list.size(), 3))];
        d = prev.delay_int;
        if (b.rng() & 1) beta = prev.beta;
      }
      list.push_back(make_rated(b.rng, d, beta, random_alpha(b.rng), 14 + int(b.rng() % 5)));
    }
    plan.clocks = pairs_from(list, b.rng, 15);
    sc.sets.push_back(plan);
  }
  report(name, run_scenario(b, sc));
}

// A moving member with a crossing index and a key fraction in [0, 1)
static Contrib make_crossing(std::mt19937_64& rng, uint32_t delay, uint32_t crossing, bool down,
                             int32_t amplitude_bits = 18) {
  Contrib c = make(rng, delay, amplitude_bits);
  int32_t rate = 1 + int32_t(rng() % ((1u << 28) - 1));
  c.alpha = down ? -rate : rate;
  c.beta = int32_t(sign_extend(rng(), 12));
  c.crossing = crossing;
  return c;
}

// A member of crossing index 0, keyed one sample on: at d + 1 with a
// negative fraction when it moves up, at d - 1 with a fraction of 1 or more
// when it moves down
static Contrib make_keyed_on(std::mt19937_64& rng, uint32_t key_delay, bool down, int32_t frac,
                             int32_t amplitude_bits = 18) {
  Contrib c = make_crossing(rng, key_delay, 0, down, amplitude_bits);
  c.delay_frac = frac;
  return c;
}

// Slots of one delay and bin with different crossing indices and directions,
// in one clock and the next, in both lane orders
static void case_crossings(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  plan.bin_shift = BIN_SHIFT_MAX;
  const uint32_t last = CROSS_MAX;
  auto cross = [&](uint32_t delay, uint32_t crossing, bool down) {
    Contrib c = make_crossing(b.rng, delay, crossing, down);
    c.beta = 0x1234;
    return c;
  };
  auto still = [&](uint32_t delay, int32_t alpha) {
    Contrib c = make_rated(b.rng, delay, 0x1234, alpha);
    return c;
  };
  // Same clock: other crossing, then the same crossing back in the next clock
  plan.clocks.push_back({cross(20, 1, false), cross(20, 2, false)});
  plan.clocks.push_back({cross(20, 2, false), cross(20, 1, false)});
  // Same clock: other direction, and in the next clock both lane orders
  plan.clocks.push_back({cross(21, 3, false), cross(21, 3, true)});
  plan.clocks.push_back({cross(21, 3, true), cross(21, 3, false)});
  // Next clock: other crossing of a slot just taken, in each lane
  plan.clocks.push_back({cross(22, 0, false), junk(b.rng)});
  plan.clocks.push_back({junk(b.rng), cross(22, 1, false)});
  plan.clocks.push_back({cross(22, last, false), cross(22, 0, false)});
  plan.clocks.push_back({cross(22, last, true), cross(22, 1, false)});
  // No crossing index: opposite rates share one slot, and a crossing member
  // of the same delay and bin takes another
  plan.clocks.push_back({still(23, 1000), still(23, -1000)});
  plan.clocks.push_back({cross(23, 2, true), still(23, -5)});
  plan.clocks.push_back({still(23, 7), cross(23, 2, false)});
  plan.clocks.push_back({cross(23, 2, true), cross(23, 2, false)});
  // Equal crossing and delay in another bin
  Contrib other_bin = cross(22, 1, false);
  other_bin.beta = -0x40000;
  plan.clocks.push_back({other_bin, cross(22, 1, false)});
  sc.sets.push_back(plan);
  SetValue expect = model_set(plan.info, plan.bin_shift, plan.clocks);
  int errors = run_scenario(b, sc);
  int used = 0;
  for (const SlotValue& v : expect.slot) used += v.valid;
  report("crossings_same_and_next", errors, "slots " + std::to_string(used));
}

// Members keyed at d + 1 and d - 1 from the start, with weights outside
// [0, 1], alone and sharing slots with members of the same key
static void case_keyed_on(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  const int32_t full_pos = (1 << 17) - 1;
  const int32_t full_neg = -(1 << 17);
  std::vector<Contrib> list;
  const int32_t up_fracs[] = {-65536, -65535, -32768, -1};
  const int32_t down_fracs[] = {65536, 65537, 98304, 131071};
  for (int i = 0; i < 4; ++i) {
    list.push_back(make_keyed_on(b.rng, 31, false, up_fracs[i], 17));
    list.push_back(make_keyed_on(b.rng, 29, true, down_fracs[i], 17));
  }
  // Full scale at the largest weights, one of each alone and three summed
  for (int k = 0; k < 3; ++k) {
    for (int sign = 0; sign < 2; ++sign) {
      Contrib up = make_keyed_on(b.rng, 41 + k, false, -65536, 18);
      Contrib down = make_keyed_on(b.rng, 45 + k, true, 131071, 18);
      for (int ch = 0; ch < 4; ++ch) {
        up.re[ch] = sign ? full_neg : full_pos;
        up.im[ch] = sign ? full_pos : full_neg;
        down.re[ch] = sign ? full_pos : full_neg;
        down.im[ch] = sign ? full_neg : full_pos;
      }
      for (int copies = 0; copies <= k; ++copies) {
        list.push_back(up);
        list.push_back(down);
      }
    }
  }
  // Key delays at the window edges
  list.push_back(make_keyed_on(b.rng, 0, true, 70000));
  list.push_back(make_keyed_on(b.rng, DELAY_MAX, false, -70000));
  list.push_back(make_keyed_on(b.rng, DELAY_MAX + 1, false, -1000));
  plan.clocks = pairs_from(list, b.rng, 20);
  SetValue expect = model_set(plan.info, plan.bin_shift, plan.clocks);
  sc.sets.push_back(plan);
  int errors = run_scenario(b, sc);
  report("keyed_on_weights_outside", errors,
         "saturations " + std::to_string(expect.header.coef_saturations));
}

// One key past 4,095 members, so its count saturates
static void case_members_saturate(Bench& b) {
  Scenario sc;
  SetPlan plan;
  plan.info = random_info(b.rng);
  std::vector<Contrib> list;
  for (int i = 0; i < 4200; ++i) {
    Contrib c = (i % 64 == 0) ? make(b.rng, 90, 6) : make_crossing(b.rng, 91, 4, true, 6);
    c.beta = 0;
    list.push_back(c);
  }
  plan.clocks = pairs_from(list, b.rng);
  sc.sets.push_back(plan);
  report("members_saturate", run_scenario(b, sc));
}

// Random sets from small delay, bin and crossing pools
static void case_random_crossings(Bench& b, int sets, int alphabet, const std::string& name) {
  Scenario sc;
  sc.reader = Reader::Random;
  sc.read_percent = 25;
  sc.pop_percent = 5;
  for (int s = 0; s < sets; ++s) {
    SetPlan plan;
    plan.info = random_info(b.rng);
    plan.gap_before = int(b.rng() % 4);
    const int shifts[] = {0, 4, 12, 16};
    plan.bin_shift = shifts[b.rng() % 4];
    std::vector<uint32_t> delays;
    for (int i = 0; i < alphabet; ++i) delays.push_back(uint32_t(b.rng() % (DELAY_MAX + 1)));
    int count = 40 + int(b.rng() % 300);
    std::vector<Contrib> list;
    for (int i = 0; i < count; ++i) {
      uint32_t d = delays[b.rng() % delays.size()];
      uint32_t crossing = uint32_t(b.rng() % 4);
      if (crossing == 3) crossing = CROSS_NONE;
      bool down = b.rng() & 1;
      Contrib c = make_crossing(b.rng, d, crossing, down, 14 + int(b.rng() % 5));
      c.beta = int32_t(sign_extend(b.rng(), 2)) << plan.bin_shift;
      if (crossing == 0) {
        c.delay_frac = down ? 65536 + int32_t(b.rng() % 65536) : -1 - int32_t(b.rng() % 65536);
      }
      // Bias toward repeats of the last keys for forwarding
      if (!list.empty() && b.rng() % 3 == 0) {
        const Contrib& prev = list[list.size() - 1 - (b.rng() % std::min<size_t>(list.size(), 3))];
        c.delay_int = prev.delay_int;
        c.beta = prev.beta;
        if (b.rng() & 1) c.crossing = prev.crossing;
        if (b.rng() & 1) c.alpha = prev.alpha;
        if (c.crossing == 0) c.delay_frac = prev.delay_frac;
      }
      list.push_back(c);
    }
    plan.clocks = pairs_from(list, b.rng, 15);
    sc.sets.push_back(plan);
  }
  report(name, run_scenario(b, sc));
}

int main(int argc, char** argv) {
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
  }
  std::printf("prt_group unit testbench, build %s, seed %llu\n", BUILD_M ? "M" : "W",
              (unsigned long long)seed);
  Bench b(seed);

  case_distinct33(b);
  case_equal_delays(b);
  case_random_forwarding(b, 150, 6, "random_forwarding_dense");
  case_random_forwarding(b, 100, 40, "random_forwarding_overflow");
  case_window(b);
  case_saturation(b);
  case_dropped_power_saturates(b);
  case_count_saturates(b);
  case_empty_set(b);
  case_queue_full_empty(b);
  case_reads_during_write(b);
  case_taps_reader_stream(b);
  case_flush(b);
  case_reset_mid_set(b);
  case_reset_mid_write(b);
  case_full_pulse(b);
  case_bins_same_and_next(b, 0);
  case_bins_same_and_next(b, 1);
  case_bins_same_and_next(b, 4);
  case_bins_same_and_next(b, BIN_SHIFT_MAX);
  case_distinct33_keys(b, 0);
  case_distinct33_keys(b, BIN_SHIFT_MAX);
  case_moment_saturation(b);
  case_moment_limits(b);
  case_random_rates(b, 80, 3, "random_rates_dense");
  case_random_rates(b, 60, 20, "random_rates_overflow");
  case_crossings(b);
  case_keyed_on(b);
  case_members_saturate(b);
  case_random_crossings(b, 60, 3, "random_crossings_dense");
  case_random_crossings(b, 40, 12, "random_crossings_overflow");

  int missing = 0;
  for (int c = 0; c < COV_COUNT; ++c) {
    if (g_cover[c] == 0) {
      std::printf("    cover point not hit: %s\n", cover_name(c));
      ++missing;
    }
  }
  report("forwarding_cover_points", missing);

  int passed = 0;
  int failed = 0;
  for (const CaseResult& r : g_results) (r.errors ? failed : passed)++;
  std::printf("%d passed, %d failed\n", passed, failed);
  b.dut->final();
  return failed ? 1 : 0;
}
