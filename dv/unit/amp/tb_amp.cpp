// =============================================================================
// tb_amp.cpp : prt_amp smoke test against the bit-true and double models
// =============================================================================

#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <deque>
#include <random>
#include <vector>

#include "Vtb_amp.h"
#include "amp_model.h"

using namespace amp_model;

const double kClockHz = 384e6;
const double kCarrierHz = 10e9;
const double kLight = 299792458.0;

#ifndef BUILD_M
#define BUILD_M 0
#endif

// =============================================================================
// Bit packing of prt_pkg structs
// =============================================================================

const int CONTRIB_BITS = 244;
const int SCAT_BITS = 132;

template <size_t N>
static uint64_t get_bits(const VlWide<N>& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    v |= (uint64_t)((w[b / 32] >> (b % 32)) & 1) << i;
  }
  return v;
}

template <size_t N>
static void set_bits(VlWide<N>& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    int b = lsb + i;
    uint32_t mask = 1u << (b % 32);
    if ((v >> i) & 1)
      w[b / 32] |= mask;
    else
      w[b / 32] &= ~mask;
  }
}

static void pack_record(VlWide<5>& w, const Record& r, bool drive) {
  for (int i = 0; i < 5; i++) w[i] = 0;
  if (!drive) return;
  set_bits(w, 0, 32, (uint32_t)r.range_rate);
  set_bits(w, 32, 1, r.swerling);
  set_bits(w, 33, 16, r.rcs);
  set_bits(w, 49, 18, (uint32_t)r.sin_look & 0x3ffff);
  set_bits(w, 67, 16, r.angle);
  set_bits(w, 83, 34, r.range);
  set_bits(w, 117, 1, r.out_of_range);
  set_bits(w, 118, 4, r.paths);
  set_bits(w, 122, 2, r.scatterer);
  set_bits(w, 124, 6, r.target);
  set_bits(w, 130, 1, r.last);
  set_bits(w, 131, 1, r.valid);
}

static int32_t sext(uint64_t v, int bits) {
  uint64_t sign = 1ull << (bits - 1);
  v &= (sign << 1) - 1;
  return (int32_t)((int64_t)(v ^ sign) - (int64_t)sign);
}

static int32_t sext18(uint64_t v) { return sext(v, 18); }

// =============================================================================
// Test bench
// =============================================================================

struct Seen {
  uint64_t cycle;
  int lane;
  Contrib c;
};

struct SetPlan {
  int bank;
  bool cpi_first;
  bool scene_first;
  bool write_scene;
  bool measure;
  std::vector<Record> records;
};

struct Bench {
  Vtb_amp* top;
  uint64_t cycle = 0;
  Build build;
  Unit unit;
  Scene scene[2];
  uint32_t extra[2][2048] = {};
  uint32_t antenna[2][256] = {};
  int passed = 0;
  int failed = 0;
  int credits = 16;
  int credit_returns = 0;
  std::vector<Seen> seen;
  std::vector<uint64_t> set_ends;
  // Error sums
  double err2 = 0, ref_max = 0, ref_min = 1e300;
  long err_count = 0;
  double phase2 = 0;
  long phase_count = 0;
  double phase_max = 0;
  long rate_count = 0;
  double alpha_error_max = 0;
  double beta_error_max = 0;
  // Cases of the crossing index, over the contributions with a rate
  long moving_none = 0, crossing_later = 0, keyed_up = 0, keyed_down = 0;
  long key_outside = 0, time_saturated = 0, index_limit = 0;

  Bench(Vtb_amp* t, Build b) : top(t), build(b), unit(b) {}

  void check(bool ok, const char* what) {
    if (ok) {
      passed++;
    } else {
      failed++;
      if (failed < 20) printf("FAIL cycle %lu: %s\n", (unsigned long)cycle, what);
    }
  }

  // Settle the inputs set since the falling edge and advance time before the
  // rising edge. A four-state simulator samples an input changed in the same
  // evaluation as the edge at its old value, so assertions see it a clock late.
  void tick() {
    top->eval();
    Verilated::threadContextp()->timeInc(1);

    // Sample requests and strobes of this clock
    bool prd = top->o_path_rd_en, ard = top->o_antenna_rd_en;
    int pb = top->o_path_rd_bank, pa = top->o_path_rd_addr;
    int ab = top->o_antenna_rd_bank, aa = top->o_antenna_rd_addr;
    if (top->o_credit) credit_returns++, credits++;
    for (int l = 0; l < 2; l++) {
      int base = l * CONTRIB_BITS;
      if (get_bits(top->o_contrib, base + 243, 1)) {
        Seen s;
        s.cycle = cycle;
        s.lane = l;
        s.c.out_of_window = get_bits(top->o_contrib, base + 242, 1);
        s.c.delay_int = get_bits(top->o_contrib, base + 224, 18);
        s.c.delay_frac = sext18(get_bits(top->o_contrib, base + 206, 18));
        s.c.crossing = get_bits(top->o_contrib, base + 202, 4);
        s.c.alpha = sext(get_bits(top->o_contrib, base + 172, 30), 30);
        s.c.beta = sext(get_bits(top->o_contrib, base + 144, 28), 28);
        for (int ch = 0; ch < 4; ch++) {
          s.c.re[ch] = sext18(get_bits(top->o_contrib, base + 72 + 18 * ch, 18));
          s.c.im[ch] = sext18(get_bits(top->o_contrib, base + 18 * ch, 18));
        }
        seen.push_back(s);
      }
    }
    if (top->o_set_end) set_ends.push_back(cycle);

    top->i_clk = 1;
    top->eval();
    Verilated::threadContextp()->timeInc(1);
    cycle++;

    // Host tables answer one clock after the request
    for (int i = 0; i < 4; i++) top->i_path_rd_data[i] = 0xdeadbeef;
    if (prd) {
      int w = pa;
      top->i_path_rd_data[0] = extra[pb][2 * w];
      top->i_path_rd_data[1] = 0;
      top->i_path_rd_data[2] = extra[pb][2 * w + 1];
      top->i_path_rd_data[3] = 0;
    }
    if (ard) top->i_antenna_rd_data = antenna[ab][aa] | (antenna[ab][(aa + 1) & 255] << 16);

    top->i_clk = 0;
    top->eval();
    Verilated::threadContextp()->timeInc(1);
  }

  void write_scene(int bank, const Scene& s) {
    scene[bank] = s;
    top->i_scene_wr = 1;
    top->i_scene_wr_bank = bank;
    top->i_k_phase = s.k_phase;
    top->i_k_delay = s.k_delay;
    top->i_amp_scale = s.amp_scale;
    top->i_path_ratio = s.path_ratio;
    uint64_t cp = 0;
    for (int c = 0; c < 4; c++) cp |= (uint64_t)(s.chan_phase[c] & 0xffff) << (16 * c);
    top->i_chan_phase = cp;
    top->i_swerling_seed = s.seed;
    top->i_coarse_delay = s.coarse_delay;
    top->i_doppler_enable = s.doppler_enable;
    top->i_gate_width = s.gate_width;
    top->i_cw_mode = s.cw_mode;
    top->i_pri = s.pri;
    tick();
    top->i_scene_wr = 0;
  }

  // Runs one set and compares it; returns false on a reset abort
  void run_set(const SetPlan& plan, std::mt19937_64& rng, int abort_after = -1) {
    const Scene& sc = scene[plan.bank];
    std::vector<Contrib> expect;
    unit.start(sc, plan.cpi_first, plan.scene_first);
    for (const Record& r : plan.records) {
      if (!r.valid) continue;
      for (int p = 0; p < r.paths; p++) {
        int idx = 8 * (4 * r.target + r.scatterer) + p;
        int a = r.angle >> 8;
        expect.push_back(unit.path(sc, r, p, extra[plan.bank][idx], antenna[plan.bank][a],
                                   antenna[plan.bank][(a + 1) & 255]));
      }
    }

    seen.clear();
    set_ends.clear();
    credit_returns = 0;
    top->i_compute_valid = 1;
    top->i_compute_bank = plan.bank;
    top->i_cpi_first = plan.cpi_first;
    top->i_scene_first = plan.scene_first;
    tick();
    top->i_compute_valid = 0;
    top->i_cpi_first = 0;
    top->i_scene_first = 0;
    uint64_t start = cycle;

    size_t next = 0;
    std::uniform_real_distribution<double> uni(0.0, 1.0);
    int guard = 0;
    while ((next < plan.records.size() || set_ends.empty()) && guard < 20000) {
      bool send = next < plan.records.size() && credits > 0 && uni(rng) < 0.8;
      pack_record(top->i_scat, send ? plan.records[next] : Record(), send);
      if (send) {
        next++;
        credits--;
      }
      tick();
      guard++;
      if (abort_after >= 0 && guard == abort_after) return;
    }
    pack_record(top->i_scat, Record(), false);
    for (int i = 0; i < 8; i++) tick();
    if (guard >= 20000) printf("set did not end: %zu of %zu records sent, %zu outputs\n", next, plan.records.size(), seen.size());

    // Structure
    check(set_ends.size() == 1, "one set end per set");
    check(seen.size() == expect.size(), "contribution count");
    check(credit_returns == (int)plan.records.size(), "one credit per record");
    bool tail_empty = !plan.records.back().valid || plan.records.back().paths == 0;
    if (!seen.empty() && !set_ends.empty()) {
      if (tail_empty)
        check(set_ends[0] > seen.back().cycle, "set end after the last contribution");
      else
        check(set_ends[0] == seen.back().cycle + 1, "set end one clock after the last contribution");
    }
    for (size_t i = 1; i < seen.size(); i++) {
      bool ordered = seen[i].cycle > seen[i - 1].cycle ||
                     (seen[i].cycle == seen[i - 1].cycle && seen[i].lane == 1 && seen[i - 1].lane == 0);
      if (!ordered) check(false, "contribution order");
    }

    // Values
    size_t n = std::min(seen.size(), expect.size());
    for (size_t i = 0; i < n; i++) {
      const Contrib& g = seen[i].c;
      const Contrib& e = expect[i];
      bool ok = g.out_of_window == e.out_of_window && g.delay_int == e.delay_int &&
                g.delay_frac == e.delay_frac && g.crossing == e.crossing;
      for (int ch = 0; ch < 4; ch++) ok = ok && g.re[ch] == e.re[ch] && g.im[ch] == e.im[ch];
      if (!ok && failed < 10)
        printf("  #%zu got oow %d d %u/%d c %u re %d im %d, expected oow %d d %u/%d c %u re %d im %d"
               " (alpha %d, d0 %ld, mc %ld)\n",
               i, g.out_of_window, g.delay_int, g.delay_frac, g.crossing, g.re[0], g.im[0], e.out_of_window,
               e.delay_int, e.delay_frac, e.crossing, e.re[0], e.im[0], e.alpha, (long)e.base_delay,
               (long)e.cross_time);
      check(ok, "contribution matches the bit-true model");
      if (e.alpha != 0) {
        bool base_inside = e.base_delay >= 0 && e.base_delay <= build.tap_max;
        if (!e.out_of_window && e.crossing == CROSS_NONE) moving_none++;
        if (!e.out_of_window && e.crossing != CROSS_NONE && e.crossing >= 1) crossing_later++;
        if (!e.out_of_window && e.crossing == 0 && e.delay_frac < 0) keyed_up++;
        if (!e.out_of_window && e.crossing == 0 && e.delay_frac >= 65536) keyed_down++;
        if (e.out_of_window && base_inside && !e.range_out) key_outside++;
        if (e.cross_time == (int64_t)CROSS_TIME_MAX) time_saturated++;
        if (!e.out_of_window && e.crossing == CROSS_MAX) index_limit++;
      }
      bool rates_ok = g.alpha == e.alpha && g.beta == e.beta;
      if (!rates_ok && failed < 10)
        printf("  #%zu got alpha %d beta %d, expected alpha %d beta %d\n", i, g.alpha, g.beta, e.alpha, e.beta);
      check(rates_ok, "rates match the bit-true model");
      if (sc.doppler_enable && plan.measure) {
        // The scenes of make_scene are at 10 GHz: alpha = 2v/c and beta = 2v·fc/(c·fs)
        double velocity = std::ldexp((double)e.range_rate, -46) * kClockHz;
        double alpha_ref = std::ldexp(2.0 * velocity / kLight, 40);
        double beta_ref = std::ldexp(2.0 * velocity * kCarrierHz / (kLight * build.samples * kClockHz), 34);
        rate_count++;
        double alpha_error = std::fabs(g.alpha - alpha_ref);
        double beta_error = std::fabs(g.beta - beta_ref);
        alpha_error_max = std::max(alpha_error_max, alpha_error);
        beta_error_max = std::max(beta_error_max, beta_error);
        check(alpha_error <= 0.501 && beta_error <= 0.501, "rates within half an LSB of double precision");
      }
      if (!plan.measure) continue;
      for (int ch = 0; ch < build.channels; ch++) {
        std::complex<double> got(g.re[ch], g.im[ch]), ref(e.ref_re[ch], e.ref_im[ch]);
        err2 += std::norm(got - ref);
        err_count++;
        ref_max = std::max(ref_max, std::abs(ref));
        ref_min = std::min(ref_min, std::abs(ref));
        if (std::abs(ref) >= 1024.0) {
          double d = std::arg(got * std::conj(ref)) * 180.0 / M_PI;
          phase2 += d * d;
          phase_count++;
          phase_max = std::max(phase_max, std::fabs(d));
        }
      }
    }
    size_t nonzero = 0;
    for (const Contrib& e : expect) nonzero += (e.re[0] != 0 || e.im[0] != 0);
    if (!seen.empty())
      printf("set: %zu contributions (%zu nonzero), %zu records, first output %lu clocks after compute, "
             "span %lu clocks\n",
             seen.size(), nonzero, plan.records.size(), (unsigned long)(seen.front().cycle - start),
             (unsigned long)(seen.back().cycle - seen.front().cycle + 1));
    else
      printf("set: no contributions, %zu records\n", plan.records.size());
  }
};

// =============================================================================
// Scenes and records
// =============================================================================

// Gate widths come from a generator of their own, for the same reason as
// the rates below: the ends of the field, and log-uniform between them
static std::mt19937_64 gate_rng(11);

static uint32_t draw_gate() {
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  double pick = uni(gate_rng);
  if (pick < 0.1) return 65535;
  if (pick < 0.2) return uint32_t(gate_rng() % 2);
  return uint32_t(std::llround(std::pow(65535.0, uni(gate_rng))));
}

static Scene make_scene(std::mt19937_64& rng, const Build& b, double r0, double gamma_max, uint32_t seed) {
  Scene s;
  double fc = kCarrierHz, c = kLight;
  double fs = b.samples * kClockHz;
  s.k_phase = (uint64_t)std::llround(2.0 * fc / c * std::ldexp(1.0, 32));
  s.k_delay = (uint64_t)std::llround(2.0 * fs / c * std::ldexp(1.0, 36));
  s.path_ratio = 39322;
  std::uniform_int_distribution<int> ph(-32768, 32767);
  for (int k = 0; k < 4; k++) s.chan_phase[k] = ph(rng);
  s.seed = seed;
  double nd = 2.0 * r0 * fs / c;
  s.coarse_delay = (uint32_t)std::max(0.0, nd / b.samples - b.latency - 150.0);
  double rmin = std::max(100.0, r0 - 300.0);
  double scale = 0.9 * 131071.0 * rmin * rmin / std::ldexp(1.0, 27) / gamma_max;
  s.amp_scale = (uint32_t)std::min(65535.0, std::max(1.0, std::floor(scale)));
  s.gate_width = draw_gate();
  return s;
}

// Range rates come from a generator of their own, so the other draws of a
// seed stay as they were before the rates were added
static std::mt19937_64 rate_rng(7);

// The geometry unit never gives a rate above 2^30.6 in magnitude
const int32_t kRateLimit = 1627000000;

static int32_t draw_rate() {
  const int32_t extremes[] = {-kRateLimit, kRateLimit, 0, 1, -1, 1 << 30, -(1 << 30)};
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  double pick = uni(rate_rng);
  if (pick < 0.1) return extremes[rate_rng() % 7];
  // 425 m/s is 7.79e7 LSB, and the geometry never exceeds 2^30.6
  double limit = pick < 0.6 ? 7.79e7 : std::ldexp(1.0, 30) * 1.5157;
  return (int32_t)std::llround((2.0 * uni(rate_rng) - 1.0) * limit);
}

// A record whose path 0 has delay d0 + f/2^16 at local time 0 and delay rate
// alpha, both to within the resolution of the range and rate words
static Record aimed_record(const Record& base, const Scene& sc, const Build& b, int64_t d0, uint32_t f,
                           double alpha) {
  Record r = base;
  r.paths = 1;
  r.out_of_range = false;
  __int128 offset = (__int128)b.samples * (b.latency + sc.coarse_delay);
  __int128 target = ((offset + d0) << 56) + ((__int128)f << 40);
  r.range = (uint64_t)((target + sc.k_delay - 1) / sc.k_delay);
  double shift = std::ldexp(1.0, 42 + (b.samples == 4 ? 2 : 0));
  double rate = std::round(alpha * shift / (double)sc.k_delay);
  r.range_rate = (int32_t)std::max(-2147483648.0, std::min(2147483647.0, rate));
  return r;
}

static std::vector<Record> make_records(std::mt19937_64& rng, double r0, int scatterers, bool full, double oor) {
  std::vector<Record> v;
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  for (int i = 0; i < scatterers; i++) {
    Record r;
    r.valid = true;
    r.target = (i / 4) & 63;
    r.scatterer = i & 3;
    r.paths = full ? 8 : (int)(uni(rng) * 9.0);
    r.out_of_range = uni(rng) < oor;
    double rm = std::max(100.0, r0 - 300.0 + uni(rng) * 800.0);
    r.range = (uint64_t)std::llround(rm * 1048576.0);
    r.angle = (uint32_t)(uni(rng) * 65536.0) & 0xffff;
    double sn = std::sin(2.0 * M_PI * r.angle / 65536.0) * 131072.0;
    r.sin_look = (int32_t)std::max(-131072.0, std::min(131071.0, std::floor(sn + 0.5)));
    r.rcs = 20000 + (uint32_t)(uni(rng) * 45535.0);
    r.swerling = uni(rng) < 0.5;
    r.range_rate = draw_rate();
    v.push_back(r);
  }
  if (!v.empty()) v.back().last = true;
  return v;
}

int main(int argc, char** argv) {
  setvbuf(stdout, nullptr, _IONBF, 0);
  Verilated::commandArgs(argc, argv);
  Vtb_amp* top = new Vtb_amp;
  top->i_clk = 0;
  top->i_rst_n = 0;

  // Every input is driven before the first edge, so a random start state
  // never reaches the unit through an undriven port
  top->i_compute_valid = 0;
  top->i_compute_bank = 0;
  top->i_cpi_first = 0;
  top->i_scene_first = 0;
  top->i_scene_wr = 0;
  top->i_scene_wr_bank = 0;
  top->i_k_phase = 0;
  top->i_k_delay = 0;
  top->i_amp_scale = 0;
  top->i_path_ratio = 0;
  top->i_chan_phase = 0;
  top->i_swerling_seed = 0;
  top->i_coarse_delay = 0;
  top->i_doppler_enable = 0;
  top->i_gate_width = 0;
  top->i_cw_mode = 0;
  top->i_pri = 0;
  pack_record(top->i_scat, Record(), false);
  for (int i = 0; i < 4; i++) top->i_path_rd_data[i] = 0;
  top->i_antenna_rd_data = 0;
  top->eval();

  Build b;
  b.channels = BUILD_M ? 4 : 1;
  b.samples = BUILD_M ? 1 : 4;
  b.tap_max = BUILD_M ? 2046 : 8190;
  b.latency = 0;
  Bench bench(top, b);
  for (int i = 0; i < 4; i++) bench.tick();
  top->i_rst_n = 1;

  // Credit pulses seen before the first reset edge come from the random start state
  bench.credits = 16;
  bench.credit_returns = 0;
  bench.build.latency = top->o_latency_clocks;
  bench.unit.b.latency = top->o_latency_clocks;
  for (int i = 0; i < 2; i++) bench.tick();

  uint64_t seed = 20261220;
  for (int i = 1; i < argc; i++)
    if (std::sscanf(argv[i], "+seed=%lu", &seed) == 1) printf("seed %lu\n", (unsigned long)seed);
  std::mt19937_64 rng(seed);
  std::uniform_real_distribution<double> uni(0.0, 1.0);
  for (int bank = 0; bank < 2; bank++) {
    for (int i = 0; i < 2048; i++) {
      int p = i & 7;
      bench.extra[bank][i] = p == 0 ? 0 : (uint32_t)(uni(rng) * 200.0 * 1048576.0);
    }
    bench.extra[bank][7] = 0xffffffffu;
    for (int a = 0; a < 256; a++) {
      double cs = std::cos(M_PI * a / 256.0 + bank * 0.3);
      bench.antenna[bank][a] = (uint32_t)std::llround(65535.0 * (0.3 + 0.7 * cs * cs));
    }
  }

  const double gamma_max = 3.5;
  double r0a = 2500.0, r0b = 5200.0;
  bench.write_scene(0, make_scene(rng, bench.build, r0a, gamma_max, 0x1234abcd));

  // Scene start, a full set of 2,048 contributions, then a new CPI
  SetPlan plan;
  plan = {0, true, true, false, true, make_records(rng, r0a, 120, false, 0.03)};
  bench.run_set(plan, rng);
  plan = {0, false, false, false, true, make_records(rng, r0a, 256, true, 0.0)};
  bench.run_set(plan, rng);
  plan = {0, true, false, false, true, make_records(rng, r0a, 90, false, 0.03)};
  bench.run_set(plan, rng);

  // Second bank, zero seed, then an empty set and a set of path-less records
  bench.write_scene(1, make_scene(rng, bench.build, r0b, gamma_max, 0));
  plan = {1, true, true, false, true, make_records(rng, r0b, 100, false, 0.03)};
  bench.run_set(plan, rng);
  Record term;
  term.valid = false;
  term.last = true;
  plan = {1, false, false, false, true, {term}};
  bench.run_set(plan, rng);
  plan = {1, false, false, false, true, make_records(rng, r0b, 6, false, 0.0)};
  for (Record& r : plan.records) r.paths = 0;
  bench.run_set(plan, rng);

  // Saturating amplitude, compared bit for bit only
  Scene hot = make_scene(rng, bench.build, 300.0, gamma_max, 77);
  hot.amp_scale = 65535;
  bench.write_scene(0, hot);
  plan = {0, true, true, false, false, make_records(rng, 300.0, 40, false, 0.0)};
  const uint64_t corner_range[] = {0, 1, 1ull << 20, 30ull << 20, 64ull << 20, (1ull << 34) - 1};
  const uint32_t corner_angle[] = {0x0000, 0x4000, 0xc000, 0x8000, 0x3fff, 0xffff};
  for (int i = 0; i < 6; i++) {
    plan.records[i].range = corner_range[i];
    plan.records[i].angle = corner_angle[i];
    plan.records[i].paths = 8;
  }
  bench.run_set(plan, rng);

  // Reset in the middle of a set, then a fresh scene start
  plan = {0, true, true, false, false, make_records(rng, r0a, 60, false, 0.0)};
  bench.run_set(plan, rng, 120);
  top->i_rst_n = 0;
  pack_record(top->i_scat, Record(), false);
  bench.tick();
  bench.seen.clear();
  bench.set_ends.clear();
  bench.write_scene(0, make_scene(rng, bench.build, r0a, gamma_max, 99));
  top->i_rst_n = 1;
  bench.credits = 16;
  bench.check(bench.seen.empty() && bench.set_ends.empty(), "no output during reset");

  // A set start in the first clock after reset
  plan = {0, true, true, false, true, make_records(rng, r0a, 80, false, 0.03)};
  bench.run_set(plan, rng);

  // Small factors, compared bit for bit only: aspect near and at its zero,
  // small cross sections, a steep path ratio, then a ratio of zero
  Scene faint = make_scene(rng, bench.build, r0a, gamma_max, 0x5eed);
  faint.amp_scale = 65535;
  faint.path_ratio = 24000;
  bench.write_scene(1, faint);
  plan = {1, true, true, false, false, make_records(rng, r0a, 64, true, 0.0)};
  for (size_t i = 0; i < plan.records.size(); i++) {
    Record& r = plan.records[i];
    uint32_t zero = (i & 1) ? 16384 : 49152;
    double offset = std::exp(std::log(16.0) + uni(rng) * std::log(256.0));
    r.angle = (zero + (uni(rng) < 0.5 ? -1 : 1) * (int)offset) & 0xffff;
    if (i % 8 == 0) r.angle = zero;
    r.rcs = (i % 16 == 5) ? 0 : (uint32_t)std::exp(std::log(64.0) + uni(rng) * std::log(1024.0));
    r.range = (uint64_t)std::llround((100.0 + uni(rng) * 400.0) * 1048576.0);
    r.swerling = true;
  }
  bench.run_set(plan, rng);
  faint.path_ratio = 0;
  faint.amp_scale = 1;
  bench.write_scene(1, faint);
  plan = {1, false, false, false, false, make_records(rng, 120.0, 20, true, 0.0)};
  bench.run_set(plan, rng);

  // Intra-pulse Doppler on: a partial set, a full set of back-to-back words,
  // and a set with the Doppler bank and a plain bank taking turns
  Scene moving = make_scene(rng, bench.build, r0a, gamma_max, 0x600d);
  moving.doppler_enable = true;
  bench.write_scene(0, moving);
  plan = {0, true, true, false, true, make_records(rng, r0a, 120, false, 0.03)};
  bench.run_set(plan, rng);
  plan = {0, false, false, false, true, make_records(rng, r0a, 256, true, 0.0)};
  bench.run_set(plan, rng);
  bench.write_scene(1, make_scene(rng, bench.build, r0b, gamma_max, 0x0ff));
  for (int turn = 0; turn < 4; turn++) {
    int bank = turn & 1;
    plan = {bank, turn < 2, turn < 2, false, true, make_records(rng, bank ? r0b : r0a, 40, false, 0.03)};
    bench.run_set(plan, rng);
  }

  // Largest scene constants with the extreme rates, compared bit for bit only
  Scene steep = make_scene(rng, bench.build, r0a, gamma_max, 0xface);
  steep.doppler_enable = true;
  steep.k_delay = (1ull << 40) - 1;
  steep.k_phase = (1ull << 40) - 1;
  bench.write_scene(1, steep);
  plan = {1, true, true, false, false, make_records(rng, r0a, 28, false, 0.0)};
  const int32_t steep_rates[] = {-kRateLimit, kRateLimit, -1, 1, 0, (1 << 16) - 1, -(1 << 16)};
  for (size_t i = 0; i < plan.records.size(); i++) {
    plan.records[i].range_rate = steep_rates[i % 7];
    plan.records[i].paths = 1 + (int)(i % 4);
  }
  bench.run_set(plan, rng);

  // Crossing cases aimed at the window edges, the first instant, the limit
  // of the index and the saturation of the crossing time: a pulsed scene, a
  // CW scene whose PRI sets the played length, and a pulsed scene with the
  // longest gate
  for (int variant = 0; variant < 3; variant++) {
    Scene aim = make_scene(rng, bench.build, r0a, gamma_max, 0xa11 + variant);
    aim.doppler_enable = true;
    aim.cw_mode = variant == 1;
    aim.gate_width = variant == 2 ? 65535 : (variant == 1 ? 100 : 20000);
    aim.pri = variant == 1 ? 38400 : 0;
    aim.coarse_delay = 40;
    bench.write_scene(variant & 1, aim);
    const int64_t top_delay = bench.build.tap_max;
    struct Aim {
      int64_t d0;
      uint32_t f;
      double alpha;
    };
    const Aim aims[] = {
        {top_delay, 65535, 2.0e7},      {top_delay - 1, 65535, 2.0e7}, {top_delay, 65000, 3.0e6},
        {top_delay - 1, 65000, 3.0e6},  {top_delay, 100, 3.0e6},
        {0, 300, -3.0e6},               {1, 300, -3.0e6},              {0, 65000, -3.0e6},
        {5, 0, -2.0e6},                 {100, 0, 2.0e6},               {100, 0, 1.0},
        {100, 32768, -1.0},             {2000, 40000, 4.0e7},          {2000, 40000, -4.0e7},
        {3000, 20000, 3.12e6},           {1000, 32768, 2.27e6},         {50, 32768, -2.2e6},
        {4000, 50000, -2.5e8},          {4000, 10000, 2.5e8},          {top_delay, 65535, 1.0e5},
        {7000, 12345, 3.0e5},           {7000, 12345, -3.0e5},         {500, 30000, 6.28e7},
        {500, 30000, -5.3e7},
    };
    plan = {variant & 1, true, true, false, false, make_records(rng, r0a, 24, false, 0.0)};
    for (size_t i = 0; i < plan.records.size(); i++) {
      const Aim& a = aims[i % (sizeof(aims) / sizeof(aims[0]))];
      plan.records[i] = aimed_record(plan.records[i], aim, bench.build, a.d0, a.f, a.alpha);
    }
    plan.records.back().last = true;
    bench.run_set(plan, rng);
  }

  // The largest delay rate magnitude, 2^29 in M, from the most negative rate
  steep.k_delay = (1ull << 40) - 1;
  bench.write_scene(1, steep);
  plan = {1, true, true, false, false, make_records(rng, r0a, 8, false, 0.0)};
  for (Record& r : plan.records) {
    r.range_rate = INT32_MIN;
    r.paths = 2;
  }
  bench.run_set(plan, rng);

  printf("crossing cases: %ld moving without crossing, %ld crossing at an instant, %ld keyed up, %ld keyed down, "
         "%ld out of window by the key, %ld saturated crossing times, %ld at the index limit\n",
         bench.moving_none, bench.crossing_later, bench.keyed_up, bench.keyed_down, bench.key_outside,
         bench.time_saturated, bench.index_limit);
  bench.check(bench.moving_none > 0 && bench.crossing_later > 0 && bench.keyed_up > 0 && bench.keyed_down > 0 &&
                  bench.key_outside > 0 && bench.time_saturated > 0,
              "every crossing case reached");
  if (!BUILD_M) bench.check(bench.index_limit > 0, "index limit reached");

  printf("rates against double precision over %ld contributions: alpha %.4f LSB, beta %.4f LSB worst\n",
         bench.rate_count, bench.alpha_error_max, bench.beta_error_max);

  double nrmse = std::sqrt(bench.err2 / std::max(1L, bench.err_count)) / (bench.ref_max - bench.ref_min);
  double phase_rms = std::sqrt(bench.phase2 / std::max(1L, bench.phase_count));
  printf("amplitude NRMSE %.5f%% over %ld contributions (target 0.25%%)\n", 100.0 * nrmse, bench.err_count);
  printf("phase error %.5f deg RMS, %.5f deg max, over %ld contributions of at least 1024 LSB (target 0.05)\n",
         phase_rms, bench.phase_max, bench.phase_count);
  bench.check(nrmse <= 0.0025, "NRMSE target");
  bench.check(phase_rms <= 0.05, "phase error target");

  top->final();
  printf("%d passed, %d failed\n", bench.passed, bench.failed);
  delete top;
  return bench.failed ? 1 : 0;
}
