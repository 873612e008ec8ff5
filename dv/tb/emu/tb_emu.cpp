// Buffer emulator bench: a scheduler stand-in drives admissions, strobes, specials and drops.
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>

#include "coverage_write.h"
#include "Vtb.h"
#include "throttle_model.h"
#include "verilated.h"

namespace throttle = sgt_model::throttle;

namespace {

constexpr unsigned kConfigDelay = 2;  // a new depth or readout applies two cycles after it switches
constexpr int64_t kLateGuard = 8;
constexpr uint64_t kLeadMask = 0xFFFF;
constexpr int64_t kLatencyMax = 9600;  // no slot lies further ahead than the largest L

class Failure {};

// Emulator of the interface with the cycle semantics of the unit: events of a cycle refer to a strobe at
// now + 1, outputs show the state before them.
struct Reference {
  throttle::Emulator emulator;  // exact and projected finish times
  bool have_last = false;
  int64_t last = 0;
  std::deque<throttle::EmuSettings> config;  // settings seen in each of the coming cycles

  // Run start
  void clear(int64_t now) {
    emulator.clear(now);
    have_last = false;
  }
  void reset(int64_t now) {
    emulator.reset(now);
    have_last = false;
  }
  // Settings, F following now, and the bound readout of cycle now
  void advance(const throttle::EmuSettings& settings, int64_t now) {
    emulator.configure(settings);
    emulator.follow(now);
    emulator.step_bound(now);
  }
};

struct Inputs {
  bool run_start = false;
  uint32_t depth = 0;
  uint32_t readout = 1;
  uint32_t lead = 0;  // for the admission of the next cycle
  bool admit = false;
  bool special = false;
  bool strobe = false;
  bool drop = false;
  bool drop_later = false;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& name, uint64_t seed) : name_(name), rng(seed) {
    top = std::make_unique<Vtb>(context);
    top->clk_i = 0;
    top->rst_ni = 1;
    top->eval();
  }
  ~Bench() { top->final(); }

  std::unique_ptr<Vtb> top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t watchdog = 2000000;
  int64_t now = 0;
  std::string stimulus;

  [[noreturn]] void fail(const std::string& expected, const std::string& observed) {
    std::printf("FAIL %s at cycle %" PRIu64 "\n  stimulus: %s\n  expected: %s\n  observed: %s\n", name_.c_str(), cycle,
                stimulus.c_str(), expected.c_str(), observed.c_str());
    std::fflush(stdout);
    throw Failure();
  }
  void pass(const std::string& figures) {
    std::printf("PASS %s (%" PRIu64 " cycles; %s)\n", name_.c_str(), cycle, figures.c_str());
    std::fflush(stdout);
  }

  // SCHEDULER STAND-IN
  throttle::EmuSettings settings;  // as driven
  double admit_rate = 0.2;
  double special_rate = 0.02;
  double drop_rate = 0.15;
  double refuse_rate = 0.05;  // admissions refused for a cause outside the emulator
  int64_t lead_max = 400;
  bool in_reset = false;
  std::deque<int64_t> pending;  // reserved slots, increasing
  bool candidate = false;       // a candidate is at admission this cycle
  int64_t candidate_slot = 0;

  uint64_t admitted = 0, refused_by_emulator = 0, strobes = 0, specials = 0, drops = 0, drops_alone = 0;
  uint64_t hold_cycles = 0;      // cycles with the bound readout below R
  uint64_t held_releases = 0;    // release checks failed by the bound that (D - 1) x R would have passed
  uint64_t held_full = 0;        // of those, with D events already in the derandomizer
  uint32_t peak = 0;
  Reference ref;

  void reset(unsigned low_cycles) {
    in_reset = true;
    for (unsigned i = 0; i < low_cycles; ++i) step(true);
    in_reset = false;
    pending.clear();
    candidate = false;
    ref.reset(now);
    ref.config.assign(kConfigDelay, throttle::EmuSettings{0, 1});
  }

  void run_start() {
    Inputs inputs;
    inputs.run_start = true;
    inputs.depth = settings.depth;
    inputs.readout = settings.readout;
    pending.clear();
    candidate = false;
    cycle_with(inputs);
    ref.clear(now);
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step(false);
  }

  void step(bool reset_low) {
    if (cycle >= watchdog) fail("test end within " + std::to_string(watchdog) + " cycles", "watchdog expired");
    Inputs inputs;
    if (!reset_low) inputs = choose();
    top->rst_ni = reset_low ? 0 : 1;
    cycle_with(inputs, reset_low);
  }

 private:
  std::string name_;

  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; }

  throttle::EmuSettings active() const { return ref.config.empty() ? throttle::EmuSettings{0, 1} : ref.config.front(); }

  // Next cycle's stimulus from the reference state
  Inputs choose() {
    Inputs in;
    in.depth = settings.depth;
    in.readout = settings.readout;
    const bool release = !pending.empty() && pending.front() == now + 1;
    Reference view = ref;
    view.advance(active(), now);
    bool exact_ok = view.emulator.exact_admits(now + 1);
    if (release) {
      if (!exact_ok || chance(drop_rate)) {
        in.drop = true;
        in.drop_later = pending.size() > 1;
      } else {
        in.strobe = true;
      }
    } else if (chance(special_rate) && exact_ok && (pending.empty() || pending.front() > now + 1)) {
      in.special = true;
      in.strobe = true;
    }
    in.admit = candidate && !chance(refuse_rate);  // the emulator's answer is ANDed in by the design's user
    // lead of the next cycle's candidate, after the last reserved slot and clear of the late guard
    if (chance(admit_rate)) {
      // the candidate of this cycle may still be admitted, so slots stay in order behind it as well
      int64_t last = pending.empty() ? 0 : pending.back();
      if (candidate) last = std::max(last, candidate_slot);
      const int64_t low = std::max<int64_t>(now + 1 + kLateGuard + 1, last + 1);
      const int64_t slot = low + static_cast<int64_t>(rng() % static_cast<uint64_t>(lead_max));
      next_candidate_ = slot - now <= kLatencyMax;
      next_slot_ = slot;
      in.lead = static_cast<uint32_t>((slot - now - 1) & kLeadMask);
    } else {
      in.lead = static_cast<uint32_t>(rng() & kLeadMask);
      next_candidate_ = false;
    }
    return in;
  }

  bool next_candidate_ = false;
  int64_t next_slot_ = 0;
  uint64_t trace_from_ = std::getenv("TB_TRACE") ? std::strtoull(std::getenv("TB_TRACE"), nullptr, 10) : 0;

  void cycle_with(const Inputs& in, bool reset_low = false) {
    top->clk_i = 0;
    top->run_start_i = in.run_start;
    top->cfg_depth_i = in.depth;
    top->cfg_readout_i = in.readout;
    top->sched_emu_lead_i = in.lead;
    top->sched_emu_admit_i = in.admit && candidate;
    top->sched_emu_special_i = in.special;
    top->sched_emu_strobe_i = in.strobe;
    top->sched_emu_drop_i = in.drop;
    top->sched_emu_drop_later_i = in.drop_later;
    top->eval();

    if (trace_from_ && cycle >= trace_from_)
      std::printf("cycle %" PRIu64 " reset %d run_start %d cfg %u/%u lead %u candidate %d slot now+%" PRId64
                  " admit %d special %d strobe %d drop %d later %d | design rel %u proj %u admit_ok %d release_ok %d\n",
                  cycle, reset_low, in.run_start, in.depth, in.readout, in.lead, candidate, candidate_slot - now,
                  in.admit, in.special, in.strobe, in.drop, in.drop_later, top->emu_rel_backlog_o,
                  top->emu_proj_backlog_o, top->emu_sched_admit_ok_o, top->emu_sched_release_ok_o);
    if (!reset_low && !in.run_start) check_and_apply(in);
    if (!reset_low && in.run_start) ref.advance(active(), now);

    top->clk_i = 1;
    top->eval();
    ++cycle;
    ++now;
    // configuration pipeline: the setting driven now applies kConfigDelay cycles later
    throttle::EmuSettings driven;
    driven.depth = in.depth;
    driven.readout = in.readout == 0 ? 1 : in.readout;
    if (reset_low) driven = throttle::EmuSettings{0, 1};
    while (ref.config.size() < kConfigDelay) ref.config.push_back(throttle::EmuSettings{0, 1});
    ref.config.push_back(driven);
    ref.config.pop_front();
    candidate = !reset_low && !in.run_start && next_candidate_;
    candidate_slot = next_slot_;
    if (reset_low) ref.reset(now);
  }

  void check_and_apply(const Inputs& in) {
    Reference& r = ref;
    r.advance(active(), now);
    const throttle::EmuSettings set = active();
    if (r.emulator.bound() < set.readout) ++hold_cycles;
    auto backlog = [&](int64_t finish) { return static_cast<uint64_t>(std::max<int64_t>(finish, now) - now); };
    const std::string state = "D " + std::to_string(set.depth) + ", R " + std::to_string(set.readout) +
                              ", bound readout " + std::to_string(r.emulator.bound()) +
                              ", exact backlog " + std::to_string(backlog(r.emulator.exact())) +
                              ", projected backlog " + std::to_string(backlog(r.emulator.projection()));

    if (top->emu_rel_backlog_o != backlog(r.emulator.exact()))
      fail("release backlog " + std::to_string(backlog(r.emulator.exact())) + " (" + state + ")",
           std::to_string(top->emu_rel_backlog_o));
    if (top->emu_proj_backlog_o != backlog(r.emulator.projection()))
      fail("projected backlog " + std::to_string(backlog(r.emulator.projection())) + " (" + state + ")",
           std::to_string(top->emu_proj_backlog_o));
    const bool release_ok = r.emulator.exact_admits(now + 1);
    if (set.enabled() && !release_ok &&
        backlog(r.emulator.exact()) - 1 <= static_cast<uint64_t>(set.allowance())) {
      ++held_releases;
      if (r.emulator.occupancy(now + 1) >= set.depth) ++held_full;
    }
    if (top->emu_sched_release_ok_o != release_ok)
      fail(std::string("release ok ") + (release_ok ? "1" : "0") + " for a strobe at now + 1 (" + state + ")",
           std::to_string(top->emu_sched_release_ok_o));

    // special before the admission of the cycle
    if (in.special) r.emulator.reserve(now + 1);
    if (candidate) {
      const bool admit_ok = r.emulator.projection_admits(candidate_slot);
      if (top->emu_sched_admit_ok_o != admit_ok)
        fail(std::string("admit ok ") + (admit_ok ? "1" : "0") + " for slot now + " +
                 std::to_string(candidate_slot - now) + (in.special ? " after a special" : "") + " (" + state + ")",
             std::to_string(top->emu_sched_admit_ok_o));
      const bool admit = in.admit && admit_ok;
      top->sched_emu_admit_i = admit;
      top->eval();
      if (admit) {
        r.emulator.reserve(candidate_slot);
        r.have_last = true;
        r.last = candidate_slot;
        pending.push_back(candidate_slot);
        ++admitted;
      } else if (!admit_ok) {
        ++refused_by_emulator;
      }
    }
    if (in.strobe) {
      if (!release_ok) fail("stand-in strobes only when the exact state admits", "strobe driven");
      r.emulator.strobe(now + 1);
      ++strobes;
      if (in.special) ++specials;
      if (!in.special) pending.pop_front();
      if (set.enabled()) {
        const uint32_t occupancy = r.emulator.occupancy(now + 1);
        peak = std::max(peak, occupancy);
        if (occupancy > set.depth)
          fail("derandomizer occupancy at most D = " + std::to_string(set.depth), std::to_string(occupancy));
      }
    }
    if (in.drop) {
      pending.pop_front();
      const bool later = in.drop_later || top->sched_emu_admit_i;
      if (!later) ++drops_alone;
      ++drops;
      r.emulator.drop(later, r.last);
    }
  }
};

// TESTS

struct Draw {
  uint32_t depth;
  uint32_t readout;
};

Draw draw_settings(std::mt19937_64& rng) {
  static const uint32_t depths[] = {1, 2, 3, 4, 8, 16, 64};
  static const uint32_t readouts[] = {1, 2, 7, 30, 100, 1000, 65535};
  Draw d;
  d.depth = depths[rng() % 7];
  d.readout = rng() % 3 == 0 ? 1 + static_cast<uint32_t>(rng() % 200) : readouts[rng() % 7];
  return d;
}

std::string describe(const Bench& bench) {
  return "admitted " + std::to_string(bench.admitted) + ", refused by the projection " +
         std::to_string(bench.refused_by_emulator) + ", strobes " + std::to_string(bench.strobes) + " (specials " +
         std::to_string(bench.specials) + "), drops " + std::to_string(bench.drops) + " (" +
         std::to_string(bench.drops_alone) + " with nothing pending), peak occupancy " + std::to_string(bench.peak);
}

void require_activity(Bench& bench, bool refusals) {
  if (bench.admitted == 0 || bench.strobes == 0 || bench.drops == 0 || (refusals && bench.refused_by_emulator == 0))
    bench.fail("admissions, strobes, drops and refusals by the projection", describe(bench));
}

// Random settings in phases of 20,000 cycles, each after a run start
void test_random(Bench& bench) {
  bench.reset(3);
  bench.stimulus = "random D and R per phase, admissions, specials and drops";
  for (int phase = 0; phase < 12; ++phase) {
    Draw d = draw_settings(bench.rng);
    bench.settings = {d.depth, d.readout};
    bench.lead_max = 1 + static_cast<int64_t>(bench.rng() % 3000);
    bench.admit_rate = 0.02 + 0.3 * std::uniform_real_distribution<double>(0, 1)(bench.rng);
    bench.stimulus = "phase " + std::to_string(phase) + ": D " + std::to_string(d.depth) + ", R " +
                     std::to_string(d.readout) + ", lead up to " + std::to_string(bench.lead_max);
    bench.run(3);
    bench.run_start();
    bench.run(20000);
  }
  require_activity(bench, true);
  bench.pass(describe(bench));
}

void test_depth1(Bench& bench) {
  bench.reset(3);
  bench.settings = {1, 13};
  bench.admit_rate = 0.3;
  bench.lead_max = 60;
  bench.stimulus = "D 1, R 13, dense admissions";
  bench.run(40000);
  require_activity(bench, true);
  if (bench.peak != 1) bench.fail("peak occupancy 1", std::to_string(bench.peak));
  bench.pass(describe(bench));
}

// Sparse admissions, so that most drops have nothing pending after them
void test_drop_alone(Bench& bench) {
  bench.reset(3);
  bench.settings = {3, 200};
  bench.admit_rate = 0.01;
  bench.lead_max = 30;
  bench.special_rate = 0.01;
  bench.drop_rate = 0.5;
  bench.stimulus = "D 3, R 200, sparse admissions, half of the releases dropped";
  bench.run(60000);
  require_activity(bench, false);
  if (bench.drops_alone < 20) bench.fail("at least 20 drops with nothing pending", describe(bench));
  bench.pass(describe(bench));
}

// New D and R with reservations pending, every 997 cycles, including disabled
void test_settings_change(Bench& bench) {
  bench.reset(3);
  bench.admit_rate = 0.25;
  bench.lead_max = 2000;
  bench.stimulus = "D and R changed every 997 cycles with reservations pending";
  for (int k = 0; k < 120; ++k) {
    Draw d = draw_settings(bench.rng);
    bench.settings = {k % 9 == 4 ? 0 : d.depth, d.readout};
    bench.run(997);
  }
  require_activity(bench, true);
  bench.pass(describe(bench));
}

// R raised and lowered with the derandomizer full. Every fourth setting lasts only a few cycles, so the
// next change comes inside the hold of the one before.
void test_readout_change(Bench& bench) {
  static const uint32_t readouts[] = {100, 1000, 30, 300, 5, 60, 2, 400, 50, 700, 7, 90};
  bench.reset(3);
  bench.admit_rate = 0.03;
  bench.lead_max = 30;
  bench.drop_rate = 0.02;
  bench.special_rate = 0.05;
  bench.stimulus = "D 4, R raised and lowered with the derandomizer full, some changes inside a hold";
  for (int k = 0; k < 48; ++k) {
    const uint32_t readout = readouts[k % 12];
    bench.settings = {4, readout};
    bench.stimulus = "D 4, setting " + std::to_string(k) + " R " + std::to_string(readout);
    bench.run(k % 4 == 3 ? 3 + bench.rng() % 40 : 3000);
  }
  require_activity(bench, true);
  const std::string figures = describe(bench) + ", cycles with the bound readout below R " +
                              std::to_string(bench.hold_cycles) + ", releases refused by the bound alone " +
                              std::to_string(bench.held_releases) + " (" + std::to_string(bench.held_full) +
                              " with D events buffered)";
  if (bench.hold_cycles == 0 || bench.held_full == 0)
    bench.fail("cycles with the bound readout below R and releases refused by it with D events buffered", figures);
  bench.pass(figures);
}

// Reset in mid-traffic, with admissions and strobes in the first cycle after it
void test_reset_traffic(Bench& bench) {
  bench.reset(3);
  bench.settings = {4, 50};
  bench.admit_rate = 0.3;
  bench.lead_max = 300;
  bench.stimulus = "D 4, R 50, reset every 5,000 cycles in traffic";
  for (int k = 0; k < 12; ++k) {
    bench.run(5000);
    bench.reset(1 + static_cast<unsigned>(bench.rng() % 4));
    // configuration returns to D 0 through reset; the same settings are driven again at once
  }
  bench.run(5000);
  require_activity(bench, true);
  bench.pass(describe(bench));
}

// Run start with reservations pending and traffic in the next cycle
void test_run_start(Bench& bench) {
  bench.reset(3);
  bench.settings = {8, 40};
  bench.admit_rate = 0.3;
  bench.lead_max = 500;
  bench.stimulus = "D 8, R 40, run start every 3,000 cycles with reservations pending";
  for (int k = 0; k < 20; ++k) {
    bench.run(3000);
    bench.run_start();
  }
  bench.run(3000);
  require_activity(bench, true);
  bench.pass(describe(bench));
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"random", test_random},         {"depth1", test_depth1},           {"drop_alone", test_drop_alone},
      {"settings_change", test_settings_change}, {"reset_traffic", test_reset_traffic}, {"run_start", test_run_start},
      {"readout_change", test_readout_change},
  };
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::printf("FAIL unknown test '%s'\n", test.c_str());
    return 1;
  }
  Bench bench(context.get(), test, seed * 0x9E3779B97F4A7C15ULL + 11);
  const CoverageWrite coverage_write(context.get());
  try {
    found->second(bench);
  } catch (const Failure&) {
    return 1;
  }
  return 0;
}
