// =============================================================================
// tb_coarse.cpp : coarse delay unit testbench
// =============================================================================

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_coarse.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

// =============================================================================
// Unit constants, from the coarse delay specification
// =============================================================================

constexpr int kLatency = 6;
constexpr int kCoarseMax = 16384;
constexpr int kTagDepth = 8;
constexpr int kReleaseLead = 6;

struct Pulse {
  int64_t start = 0;
  int width = 0;
  bool empty = false;
  int bank = 0;
  int delay = 0;
  uint16_t number = 0;
  uint16_t cpi = 0;
  bool cpi_first = false;
  bool cw = false;
  int64_t release() const { return start + kLatency + delay; }
  int64_t last_out() const { return empty ? release() : release() + width - 1; }
};

// A flush or a reset; the output is zero from the clock after its first clock
struct Event {
  int64_t clock = 0;
  int length = 1;
  bool reset = false;
};

struct Plan {
  std::vector<Pulse> pulses;
  std::vector<Event> events;
  int64_t length = 0;
};

// =============================================================================
// Pulse plans
// =============================================================================

class Planner {
 public:
  explicit Planner(uint32_t seed) : rng_(seed) {}

  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  // Next pulse after the last one, keeping the unit's environment rules
  void add(Plan& plan, int delay, int width, bool empty, int gap) {
    Pulse p;
    p.delay = delay;
    p.width = empty ? 0 : width;
    p.empty = empty;
    p.number = number_++;
    p.cpi_first = (p.number % 4) == 0;
    p.cpi = uint16_t(p.number / 4);
    p.bank = bank_for(plan, delay);
    int64_t start = cursor_ + gap;
    if (!plan.pulses.empty()) {
      const Pulse& last = plan.pulses.back();
      int64_t gate_end = last.empty ? last.start : last.start + last.width - 1;
      start = std::max(start, gate_end + 2);
      // Last group of the previous pulse leaves before the release decision,
      // which is made up to six clocks ahead of the marker
      start = std::max(start, last.last_out() - kLatency - delay + 1 + kReleaseLead);
      // Tag store holds at most eight tags
      while (waiting(plan, start) >= kTagDepth - 1) start += 64;
    }
    p.start = start;
    cursor_ = p.empty ? start + 1 : start + p.width;
    plan.pulses.push_back(p);
    plan.length = std::max(plan.length, p.last_out() + 64);
  }

  // A CW run: updates of the given lengths back to back in one open gate, all
  // at one delay, alternating banks that both hold it. The run is cut short
  // by a reset at clock cut, if that falls inside it.
  void add_run(Plan& plan, int delay, const std::vector<int>& lengths, int gap, int64_t cut = -1) {
    Planner::add(plan, delay, lengths[0], false, gap);
    plan.pulses.back().cw = true;
    const int first_bank = plan.pulses.back().bank;
    have_[0] = have_[1] = true;
    delay_[0] = delay_[1] = delay;
    int64_t start = plan.pulses.back().start + lengths[0];
    for (size_t k = 1; k < lengths.size(); ++k) {
      if (cut >= 0 && start >= cut) break;
      Pulse p;
      p.delay = delay;
      p.width = lengths[k];
      p.number = number_++;
      p.cpi_first = (p.number % 4) == 0;
      p.cpi = uint16_t(p.number / 4);
      p.cw = true;
      p.bank = int(k / 3) % 2 ? 1 - first_bank : first_bank;
      p.start = start;
      start += p.width;
      plan.pulses.push_back(p);
    }
    Pulse& last = plan.pulses.back();
    if (cut >= 0 && last.start + last.width > cut) last.width = int(cut - last.start);
    bank_ = last.bank;
    cursor_ = last.start + last.width;
    plan.length = std::max(plan.length, last.last_out() + 64);
  }

  void skip(int64_t clocks) { cursor_ += clocks; }
  int64_t cursor() const { return cursor_; }
  void move_to(int64_t clock) { cursor_ = std::max(cursor_, clock); }

 private:
  static int waiting(const Plan& plan, int64_t clock) {
    int count = 0;
    for (const Pulse& p : plan.pulses) {
      if (p.release() + 4 >= clock) ++count;
    }
    return count;
  }

  // A bank keeps its delay while any pulse of it is in flight, so a new
  // delay goes to the other bank, as a scene change does
  int bank_for(const Plan& plan, int delay) {
    if (have_[bank_] && delay_[bank_] == delay) return bank_;
    int other = 1 - bank_;
    if (!plan.pulses.empty()) {
      // The other bank must be quiet before it is reloaded
      for (const Pulse& p : plan.pulses) {
        if (p.bank == other) cursor_ = std::max(cursor_, p.last_out() + 8);
      }
    }
    bank_ = other;
    have_[bank_] = true;
    delay_[bank_] = delay;
    return bank_;
  }

  std::mt19937 rng_;
  int64_t cursor_ = 32;
  uint16_t number_ = 0;
  int bank_ = 1;
  bool have_[2] = {false, false};
  int delay_[2] = {0, 0};
};

// =============================================================================
// Run and check
// =============================================================================

class Bench {
 public:
  Bench(const Plan& plan, uint32_t seed) : plan_(plan), rng_(seed ^ 0x5EED) {}

  int run() {
    top_.reset(new Vtb_coarse);
    const int64_t length = plan_.length;
    input_.assign(size_t(length), {0, 0, 0, 0});
    for (auto& g : input_) {
      for (auto& w : g) w = uint32_t(rng_());
    }
    expected_src_.assign(size_t(length), -1);
    expected_marker_.assign(size_t(length), -1);
    busy_.assign(size_t(length), 0);
    plan_expected();

    int64_t gate_until = -1;
    std::vector<int> tag_at(size_t(length), -1);
    for (size_t i = 0; i < plan_.pulses.size(); ++i) tag_at[size_t(plan_.pulses[i].start)] = int(i);
    int coarse[2] = {0, 0};
    bool cw[2] = {false, false};

    for (int64_t t = 0; t < length; ++t) {
      // Stimulus
      bool in_reset = t < 4;
      bool flush = false;
      for (const Event& e : plan_.events) {
        if (t >= e.clock && t < e.clock + e.length) {
          if (e.reset) in_reset = true;
          else flush = true;
        }
      }
      top_->i_rst_n = !in_reset;
      top_->i_flush = flush;
      for (int w = 0; w < 4; ++w) top_->i_data[w] = input_[size_t(t)][w];
      top_->i_tag_valid = 0;
      top_->i_tag_empty = 0;
      int index = tag_at[size_t(t)];
      if (index >= 0) {
        const Pulse& p = plan_.pulses[size_t(index)];
        coarse[p.bank] = p.delay;
        cw[p.bank] = p.cw;
        top_->i_tag_valid = 1;
        top_->i_tag_empty = p.empty;
        top_->i_tag_pulse = p.number;
        top_->i_tag_cpi = p.cpi;
        top_->i_tag_bank = p.bank;
        top_->i_tag_cpi_first = p.cpi_first;
        if (!p.empty) gate_until = t + p.width - 1;
      }
      top_->i_gate = t <= gate_until;
      top_->i_coarse_bank0 = coarse[0];
      top_->i_coarse_bank1 = coarse[1];
      top_->i_cw_bank0 = cw[0];
      top_->i_cw_bank1 = cw[1];

      // Ten time units a clock, so an assertion message gives clock * 10 + 5
      top_->i_clk = 0;
      top_->eval();
      check(t);
      Verilated::threadContextp()->timeInc(5);
      top_->i_clk = 1;
      top_->eval();
      Verilated::threadContextp()->timeInc(5);
    }
    top_->final();
    if (errors_ == 0 && markers_ != expected_markers_) {
      std::printf("ERROR markers seen %d, expected %d\n", markers_, expected_markers_);
      ++errors_;
    }
    return errors_;
  }

 private:
  void plan_expected() {
    for (const Pulse& p : plan_.pulses) {
      int64_t kill = plan_.length;
      for (const Event& e : plan_.events) {
        if (e.clock >= p.start && e.clock < kill) kill = e.clock + 1;
      }
      if (p.release() < kill) {
        expected_marker_[size_t(p.release())] = int(&p - plan_.pulses.data());
        ++expected_markers_;
      }
      if (!p.empty) {
        for (int64_t t = p.release(); t <= p.last_out() && t < kill; ++t) {
          expected_src_[size_t(t)] = t - kLatency - p.delay;
        }
      }
      for (int64_t t = p.start + 1; t < p.last_out() && t < kill; ++t) busy_[size_t(t)] = 1;
    }
  }

  void check(int64_t t) {
    // Outputs are unknown until the first reset edge
    if (t == 0) return;
    bool reset_zone = t <= 4;
    for (const Event& e : plan_.events) {
      if (e.reset && t > e.clock && t <= e.clock + e.length) reset_zone = true;
    }
    int64_t src = reset_zone ? -1 : expected_src_[size_t(t)];
    for (int w = 0; w < 4; ++w) {
      uint32_t want = src < 0 ? 0 : input_[size_t(src)][w];
      if (top_->o_data[w] != want) {
        report(t, "data lane " + std::to_string(w), want, top_->o_data[w]);
        break;
      }
    }
    int marker = reset_zone ? -1 : expected_marker_[size_t(t)];
    if (top_->o_marker_valid) ++markers_;
    if (bool(top_->o_marker_valid) != (marker >= 0)) {
      report(t, "marker valid", marker >= 0, top_->o_marker_valid);
    } else if (marker >= 0) {
      const Pulse& p = plan_.pulses[size_t(marker)];
      if (top_->o_marker_pulse != p.number || top_->o_marker_bank != p.bank ||
          top_->o_marker_cpi_first != p.cpi_first || top_->o_marker_cpi != p.cpi) {
        report(t, "marker info of pulse " + std::to_string(p.number), p.number, top_->o_marker_pulse);
      }
    }
    if (top_->o_tag_count > kTagDepth) report(t, "tag count", kTagDepth, top_->o_tag_count);
    if (!reset_zone && busy_[size_t(t)] && top_->o_idle) report(t, "idle during a pulse", 0, 1);
    bool quiet = true;
    for (int64_t k = std::max<int64_t>(0, t - 2); k <= t + 1 && k < int64_t(busy_.size()); ++k) {
      if (busy_[size_t(k)]) quiet = false;
    }
    if (!reset_zone && quiet && t > 8 && !pending(t) && !top_->o_idle) report(t, "not idle when empty", 1, 0);
  }

  // A tag accepted and not yet finished at clock t
  bool pending(int64_t t) const {
    for (const Pulse& p : plan_.pulses) {
      if (p.start < t && p.last_out() + 1 >= t) return true;
    }
    return false;
  }

  void report(int64_t t, const std::string& what, uint64_t want, uint64_t seen) {
    if (errors_ < 10) {
      std::printf("ERROR clock %lld: %s expected 0x%llx seen 0x%llx\n", (long long)t, what.c_str(),
                  (unsigned long long)want, (unsigned long long)seen);
    }
    ++errors_;
  }

  const Plan& plan_;
  std::mt19937 rng_;
  std::unique_ptr<Vtb_coarse> top_;
  std::vector<std::array<uint32_t, 4>> input_;
  std::vector<int64_t> expected_src_;
  std::vector<int> expected_marker_;
  std::vector<uint8_t> busy_;
  int errors_ = 0;
  int markers_ = 0;
  int expected_markers_ = 0;
};

// =============================================================================
// Tests
// =============================================================================

Plan fixed_delay(uint32_t seed, int delay, int pulses) {
  Planner planner(seed);
  Plan plan;
  for (int k = 0; k < pulses; ++k) {
    int width = k == 0 ? 1 : planner.range(1, 400);
    planner.add(plan, delay, width, false, planner.range(2, 700));
  }
  return plan;
}

Plan delay_changes(uint32_t seed) {
  Planner planner(seed);
  Plan plan;
  const int delays[] = {0, 16384, 1, 16383, 2, 3, 8191, 0, 16384, 16384, 5, 1};
  for (int d : delays) {
    for (int k = 0; k < 3; ++k) planner.add(plan, d, planner.range(1, 300), false, planner.range(2, 200));
  }
  return plan;
}

Plan empty_tags(uint32_t seed) {
  Planner planner(seed);
  Plan plan;
  for (int k = 0; k < 40; ++k) {
    int delay = (k / 10) % 2 ? 17 : 2;
    planner.add(plan, delay, planner.range(1, 200), planner.range(0, 2) == 0, planner.range(2, 300));
  }
  return plan;
}

Plan flush_and_reset(uint32_t seed, bool reset) {
  Planner planner(seed);
  Plan plan;
  for (int k = 0; k < 6; ++k) planner.add(plan, 1000, planner.range(50, 300), false, planner.range(2, 100));
  // Cut in while the third pulse plays and later tags wait
  Event e;
  e.reset = reset;
  e.length = reset ? 3 : 1;
  e.clock = plan.pulses[2].release() + 10;
  plan.events.push_back(e);
  planner.move_to(e.clock + e.length + 4);
  for (int k = 0; k < 6; ++k) {
    planner.add(plan, k % 2 ? 16384 : 0, planner.range(1, 300), false, planner.range(2, 100));
  }
  return plan;
}

std::vector<int> run_lengths(Planner& planner, int updates, int low, int high) {
  std::vector<int> lengths;
  for (int k = 0; k < updates; ++k) lengths.push_back(planner.range(low, high));
  return lengths;
}

// CW runs between pulses, at the delay edges, with short updates at small delays
Plan cw_runs(uint32_t seed) {
  Planner planner(seed);
  Plan plan;
  const int delays[] = {0, 1, 2, 5, 16383, 16384, 777};
  for (int d : delays) {
    planner.add(plan, d, planner.range(1, 300), false, planner.range(2, 200));
    int low = d < 100 ? 8 : 2400;
    int high = d < 100 ? 60 : 3600;
    planner.add_run(plan, d, run_lengths(planner, 8, low, high), planner.range(2, 200));
    planner.add(plan, d, planner.range(1, 300), false, planner.range(2, 200));
  }
  return plan;
}

// A reset in the middle of a CW run, then a pulse and a new run
Plan cw_reset(uint32_t seed) {
  Planner planner(seed);
  Plan plan;
  planner.add(plan, 1000, 100, false, 10);
  int64_t cut = planner.cursor() + 200 + 2500 * 3 + 1234;
  planner.add_run(plan, 1000, run_lengths(planner, 8, 2400, 2600), 200, cut);
  Event e;
  e.reset = true;
  e.length = 3;
  e.clock = cut;
  plan.events.push_back(e);
  planner.move_to(cut + e.length + 4);
  planner.add(plan, 0, 50, false, 10);
  planner.add_run(plan, 3, run_lengths(planner, 6, 8, 40), 20);
  return plan;
}

Plan random_plan(uint32_t seed) {
  Planner planner(seed);
  Plan plan;
  for (int k = 0; k < 60; ++k) {
    int pick = planner.range(0, 9);
    int delay = pick == 0 ? 0 : pick == 1 ? kCoarseMax : pick == 2 ? kCoarseMax - 1 : planner.range(0, 4000);
    if (k % 5) delay = plan.pulses.back().delay;
    bool empty = planner.range(0, 7) == 0;
    planner.add(plan, delay, planner.range(1, 1200), empty, planner.range(2, 3000));
  }
  return plan;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::string test = "coarse_random";
  uint32_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = uint32_t(std::strtoul(argv[i] + 6, nullptr, 0));
  }

  Plan plan;
  if (test == "coarse_d0") plan = fixed_delay(seed, 0, 40);
  else if (test == "coarse_d1") plan = fixed_delay(seed, 1, 40);
  else if (test == "coarse_d16383") plan = fixed_delay(seed, 16383, 24);
  else if (test == "coarse_d16384") plan = fixed_delay(seed, 16384, 24);
  else if (test == "coarse_delay_change") plan = delay_changes(seed);
  else if (test == "coarse_empty_tags") plan = empty_tags(seed);
  else if (test == "coarse_flush") plan = flush_and_reset(seed, false);
  else if (test == "coarse_reset") plan = flush_and_reset(seed, true);
  else if (test == "coarse_random") plan = random_plan(seed);
  else if (test == "coarse_cw") plan = cw_runs(seed);
  else if (test == "coarse_cw_reset") plan = cw_reset(seed);
  else {
    std::printf("FAIL %s: unknown test\n", test.c_str());
    return 2;
  }

  for (int i = 1; i < argc; ++i) {
    if (std::strcmp(argv[i], "+plan")) continue;
    for (const Pulse& p : plan.pulses) {
      std::printf("pulse %u bank %d D %d start %lld width %d empty %d release %lld last %lld\n", p.number, p.bank,
                  p.delay, (long long)p.start, p.width, p.empty, (long long)p.release(), (long long)p.last_out());
    }
  }

  Bench bench(plan, seed);
  int errors = bench.run();
#if VM_COVERAGE
  for (int i = 1; i < argc; ++i) {
    if (!std::strncmp(argv[i], "+coverage=", 10)) Verilated::threadContextp()->coveragep()->write(argv[i] + 10);
  }
#endif
  std::printf("%s %s seed %u, %zu pulses, %lld clocks, %d errors\n", errors ? "FAIL" : "PASS", test.c_str(), seed,
              plan.pulses.size(), (long long)plan.length, errors);
  return errors ? 1 : 0;
}
