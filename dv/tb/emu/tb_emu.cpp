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
// now + 1, outputs show the state before them. The exact state, the bound readout and the checks come from
// the throttle model; the reservation state F_res and the correction of a drop are kept here, as the
// interface states them.
struct Reference {
  throttle::Emulator emulator;  // exact and projected finish times
  int64_t reservations = 0;     // F_res, the finish time of the reservations alone
  std::deque<throttle::EmuSettings> config;  // settings seen in each of the coming cycles

  // Run start
  void clear(int64_t now) {
    emulator.clear(now);
    reservations = now;
  }
  void reset(int64_t now) {
    emulator.reset(now);
    reservations = now;
  }
  // Settings, F following now, and the bound readout of cycle now
  void advance(const throttle::EmuSettings& settings, int64_t now) {
    emulator.configure(settings);
    emulator.follow(now);
    emulator.step_bound(now);
    reservations = std::max(reservations, now);
  }
  int64_t readout() const { return static_cast<int64_t>(emulator.settings().readout); }
  // An admitted candidate at slot S: F = max(F, S) + R for the projection and for F_res
  void reserve(int64_t slot) {
    emulator.reserve(slot);
    reservations = std::max(reservations, slot) + readout();
  }
  // A physics trigger dropped at release in cycle now, before the admission of that cycle: with a later
  // reservation pending F_proj = max(F_proj - R, F_res), with none F_proj = F_rel and F_res = now
  void drop(bool later_pending, int64_t now) {
    if (later_pending) {
      emulator.set_projection(std::max(emulator.projection() - readout(), reservations));
    } else {
      emulator.set_projection(emulator.exact());
      reservations = now;
    }
  }
};

// Exact finish time of the pending reservations: F_rel followed through them in slot order with
// F = max(F, S) + R
int64_t exact_finish(int64_t exact, const std::deque<int64_t>& slots, int64_t readout) {
  int64_t finish = exact;
  for (int64_t slot : slots) finish = std::max(finish, slot) + readout;
  return finish;
}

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
  std::deque<bool> clean;       // per pending reservation: must pass the exact check at its release
  bool candidate = false;       // a candidate is at admission this cycle
  int64_t candidate_slot = 0;
  bool last_admit_ok = false;   // the design's answer to the last candidate

  // EXACT FINISH TIME
  // The projection must never fall below the exact finish time of the pending reservations. That time is
  // defined while R has held since the pending reservations were last none and the projection was at or
  // above the exact state then. A reservation admitted while it is defined, with no special placed and
  // no setting changed before its release, passes the exact check at its release.
  bool chain_valid = false;
  throttle::EmuSettings chain_settings;
  uint64_t chain_checks = 0;      // cycles checked against the exact finish time
  uint64_t over_cycles = 0;       // of those, with the projection above it
  int64_t over_peak = 0;          // largest overestimate
  uint64_t drops_later = 0;       // drops with a later reservation pending, while defined
  uint64_t drops_exact = 0;       // of those, with the corrected projection exact
  uint64_t old_rule_below = 0;    // of those, where max(F_proj - R, last + R) falls below the exact time
  uint64_t clean_releases = 0;    // releases of reservations that must pass the exact check
  // Bounds of the excess F_proj - X: R for each drop with a later reservation pending and each special
  // placed with reservations pending since it was last 0, and (D - 1) x R plus R for each special placed
  // since the last admission
  int64_t excess_allowed = 0;
  bool admission_bound = false;  // an admission since the excess was last measured from scratch
  int64_t specials_since_admission = 0;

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
    clean.clear();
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
    clean.clear();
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

  // SCRIPTED STIMULUS
  // One cycle without random choices: a release at now + 1 strobes, or is dropped when drop is asked or
  // the exact state refuses it, the candidate at admission is admitted when the projection passes it, and
  // a candidate for next_slot is presented for the next cycle when asked.
  void script(bool drop, bool next_candidate = false, int64_t next_slot = 0) {
    if (cycle >= watchdog) fail("test end within " + std::to_string(watchdog) + " cycles", "watchdog expired");
    Inputs in;
    in.depth = settings.depth;
    in.readout = settings.readout;
    if (!pending.empty() && pending.front() == now + 1) {
      if (drop || !exact_admits_next()) {
        in.drop = true;
        in.drop_later = pending.size() > 1;
      } else {
        in.strobe = true;
      }
    } else if (drop) {
      fail("a release at now + 1 to drop", "none pending there");
    }
    in.admit = candidate;
    next_candidate_ = next_candidate;
    next_slot_ = next_slot;
    in.lead = static_cast<uint32_t>((next_slot - now - 1) & kLeadMask);
    top->rst_ni = 1;
    cycle_with(in);
  }

  // The exact state of the reference admits a strobe at now + 1
  bool exact_admits_next() const {
    Reference view = ref;
    view.advance(active(), now);
    return view.emulator.exact_admits(now + 1);
  }
  // The reference advanced to the current cycle, before its events
  Reference view() const {
    Reference view = ref;
    view.advance(active(), now);
    return view;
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
    const bool exact_ok = exact_admits_next();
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
                  top->emu_proj_backlog_o,
                  in.special ? top->emu_sched_admit_special_ok_o : top->emu_sched_admit_ok_o,
                  top->emu_sched_release_ok_o);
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

    // The exact finish time of the pending reservations, from the exact state of the model and the
    // stand-in's own list of reserved slots
    if (set.depth != chain_settings.depth || set.readout != chain_settings.readout) {
      chain_valid = false;
      std::fill(clean.begin(), clean.end(), false);
      chain_settings = set;
    }
    const int64_t exact_time = exact_finish(r.emulator.exact(), pending, set.readout);
    const int64_t over = r.emulator.projection() - std::max(exact_time, now);
    if (!chain_valid && pending.empty() && r.emulator.projection() >= r.emulator.exact()) {
      chain_valid = true;
      excess_allowed = over;  // measured from here
      admission_bound = false;
    }
    if (chain_valid) {
      ++chain_checks;
      if (top->emu_proj_backlog_o < backlog(exact_time))
        fail("projected backlog at least the exact finish time of the " + std::to_string(pending.size()) +
                 " pending reservations, " + std::to_string(backlog(exact_time)) + " (" + state + ")",
             std::to_string(top->emu_proj_backlog_o));
      if (over > 0) ++over_cycles;
      over_peak = std::max(over_peak, over);
      if (over == 0) excess_allowed = 0;
      if (over > excess_allowed)
        fail("excess of the projection over the exact finish time at most R per drop with a later reservation "
             "pending and per special with reservations pending since it was 0, " +
                 std::to_string(excess_allowed) + " (" + state + ")",
             std::to_string(over));
      const int64_t admission_allowed =
          set.allowance() + specials_since_admission * static_cast<int64_t>(set.readout);
      if (admission_bound && set.enabled() && over > admission_allowed)
        fail("excess at most (D - 1) x R plus R per special since the last admission, " +
                 std::to_string(admission_allowed) + " (" + state + ")",
             std::to_string(over));
    }
    const bool release = in.strobe ? !in.special : in.drop;
    if (release && !clean.empty() && clean.front()) {
      ++clean_releases;
      if (!release_ok)
        fail("reservation at slot now + 1, admitted by the projection with no special or setting change "
             "since, passes the exact check (" + state + ")",
             "exact check fails");
    }

    // The design answers for the projection with and without the special of this cycle.
    if (candidate) {
      const bool plain_ok = r.emulator.projection_admits(candidate_slot);
      if (top->emu_sched_admit_ok_o != plain_ok)
        fail(std::string("admit ok ") + (plain_ok ? "1" : "0") + " for slot now + " +
                 std::to_string(candidate_slot - now) + " without a special (" + state + ")",
             std::to_string(top->emu_sched_admit_ok_o));
    }

    // special, admission check, drop, then the admitted candidate
    if (in.special) {
      r.emulator.reserve(now + 1);
      std::fill(clean.begin(), clean.end(), false);
      if (!pending.empty()) excess_allowed += set.readout;
      ++specials_since_admission;
    }
    bool admit = false;
    if (candidate) {
      const bool admit_ok = r.emulator.projection_admits(candidate_slot);
      const bool design_ok = in.special ? top->emu_sched_admit_special_ok_o : top->emu_sched_admit_ok_o;
      last_admit_ok = design_ok;
      if (design_ok != admit_ok)
        fail(std::string("admit ok ") + (admit_ok ? "1" : "0") + " for slot now + " +
                 std::to_string(candidate_slot - now) + (in.special ? " after a special" : "") + " (" + state + ")",
             std::to_string(design_ok));
      admit = in.admit && admit_ok;
      top->sched_emu_admit_i = admit;
      top->eval();
      if (!admit_ok) ++refused_by_emulator;
    }
    if (in.drop) {
      if (!in.drop_later) ++drops_alone;
      ++drops;
      const int64_t before = r.emulator.projection();
      r.drop(in.drop_later, now);
      if (in.drop_later) excess_allowed += set.readout;
      pending.pop_front();
      clean.pop_front();
      if (in.drop_later && chain_valid) {
        // the rule against the exact finish time after the drop, and the earlier rule
        // max(F_proj - R, last reserved slot + R) against it
        const int64_t exact_after = exact_finish(r.emulator.exact(), pending, set.readout);
        const int64_t old_rule = std::max<int64_t>(before - set.readout, pending.back() + set.readout);
        ++drops_later;
        if (r.emulator.projection() == exact_after) ++drops_exact;
        if (old_rule < exact_after) ++old_rule_below;
      }
    }
    if (admit) {
      r.reserve(candidate_slot);
      pending.push_back(candidate_slot);
      clean.push_back(chain_valid);
      admission_bound = chain_valid;
      specials_since_admission = 0;
      ++admitted;
    }
    if (in.strobe) {
      if (!release_ok) fail("stand-in strobes only when the exact state admits", "strobe driven");
      r.emulator.strobe(now + 1);
      ++strobes;
      if (in.special) ++specials;
      if (!in.special) {
        pending.pop_front();
        clean.pop_front();
      }
      if (set.enabled()) {
        const uint32_t occupancy = r.emulator.occupancy(now + 1);
        peak = std::max(peak, occupancy);
        if (occupancy > set.depth)
          fail("derandomizer occupancy at most D = " + std::to_string(set.depth), std::to_string(occupancy));
      }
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

// The worked case of the interface: R = 10, an empty derandomizer, reservations at slots t0, t0 + 6 and
// t0 + 13, the first one dropped. The exact finish time of the other two is t0 + 26, while the earlier
// rule max(F_proj - R, last reserved slot + R) gave t0 + 23. With D = 2 a candidate at t0 + 14 then passed
// that projection (23 - 14 <= 10) and would be dropped by the exact check at its slot (26 - 14 > 10). All
// expected values come from the bench's reference.
void test_drop_worked(Bench& bench) {
  bench.reset(3);
  bench.settings = {2, 10};
  bench.stimulus = "D 2, R 10, reservations at t0, t0 + 6 and t0 + 13, t0 dropped, candidate at t0 + 14";
  for (int k = 0; k < 20; ++k) bench.script(false);  // the settings apply and the derandomizer is empty
  const int64_t readout = 10;
  const int64_t allowance = 10;  // (D - 1) x R
  const int64_t t0 = bench.now + 20;
  bench.script(false, true, t0);
  bench.script(false, true, t0 + 6);
  bench.script(false, true, t0 + 13);
  bench.script(false);
  if (bench.pending != std::deque<int64_t>{t0, t0 + 6, t0 + 13})
    bench.fail("reservations at t0, t0 + 6 and t0 + 13", std::to_string(bench.pending.size()) + " reservations");
  while (bench.now + 1 < t0) bench.script(false);

  // Before the drop in the release cycle t0 - 1
  Reference before = bench.view();
  if (before.emulator.exact() > bench.now) bench.fail("an empty derandomizer before t0", "exact state ahead of now");
  const std::deque<int64_t> remaining = {t0 + 6, t0 + 13};
  const int64_t exact_after = exact_finish(before.emulator.exact(), remaining, readout);
  const int64_t old_rule = std::max(before.emulator.projection() - readout, remaining.back() + readout);
  Reference after = before;
  after.drop(true, bench.now);
  const int64_t corrected = after.emulator.projection();
  if (exact_after - t0 != 26 || old_rule - t0 != 23 || corrected - t0 != 30)
    bench.fail("exact finish t0 + 26, earlier rule t0 + 23, projection t0 + 30",
               "t0 + " + std::to_string(exact_after - t0) + ", t0 + " + std::to_string(old_rule - t0) + ", t0 + " +
                   std::to_string(corrected - t0));
  const int64_t slot = t0 + 14;
  const bool old_admits = old_rule - slot <= allowance;
  const bool exact_drops = exact_after - slot > allowance;  // exact state at the release of slot
  if (!old_admits || !exact_drops)
    bench.fail("a candidate that the earlier rule admits and the exact check drops", "the case does not arise");

  bench.script(true, true, slot);  // drop t0; the candidate is at admission in cycle t0
  bench.script(false);
  if (bench.last_admit_ok)
    bench.fail("slot t0 + 14 refused by the projection (exact finish t0 + 26, limit 10)", "admitted");
  // A candidate at t0 + 20 fits the projection exactly, and its release passes the exact check.
  bench.script(false, true, t0 + 20);
  bench.script(false);
  if (!bench.last_admit_ok || bench.pending.back() != t0 + 20)
    bench.fail("slot t0 + 20 admitted (projection t0 + 30, limit 10)", "refused");
  const uint64_t strobes_before = bench.strobes;
  while (bench.now < t0 + 40) bench.script(false);
  if (bench.strobes - strobes_before != 3 || bench.drops != 1)
    bench.fail("strobes at t0 + 6, t0 + 13 and t0 + 20 and the one drop",
               std::to_string(bench.strobes - strobes_before) + " strobes, " + std::to_string(bench.drops) + " drops");
  bench.pass("exact finish after the drop t0 + 26, earlier rule t0 + 23, projection t0 + 30; slot t0 + 14 refused, "
             "slot t0 + 20 admitted and strobed");
}

std::string describe_drops(const Bench& bench) {
  return describe(bench) + "; checked against the exact finish time in " + std::to_string(bench.chain_checks) +
         " cycles, above it in " + std::to_string(bench.over_cycles) + " (peak " + std::to_string(bench.over_peak) +
         "); drops with a later reservation pending " + std::to_string(bench.drops_later) + " (" +
         std::to_string(bench.drops_exact) + " corrected exactly, " + std::to_string(bench.old_rule_below) +
         " where the earlier rule falls below the exact finish time); releases that had to pass the exact check " +
         std::to_string(bench.clean_releases);
}

// Random drops and specials with reservations pending, against the exact finish time of the pending
// reservations, in phases of 20,000 cycles after a run start
void test_drop_random(Bench& bench) {
  static const uint32_t depths[] = {1, 2, 3, 4, 8};
  static const uint32_t readouts[] = {2, 5, 10, 13, 30, 100};
  bench.reset(3);
  for (int phase = 0; phase < 12; ++phase) {
    bench.settings = {depths[bench.rng() % 5], readouts[bench.rng() % 6]};
    // gaps between reserved slots of up to 4 R, so the reservations often queue behind each other
    bench.lead_max = 1 + static_cast<int64_t>(bench.rng() % (4 * bench.settings.readout));
    bench.admit_rate = 0.1 + 0.3 * std::uniform_real_distribution<double>(0, 1)(bench.rng);
    bench.drop_rate = 0.1 + 0.5 * std::uniform_real_distribution<double>(0, 1)(bench.rng);
    bench.special_rate = phase % 2 == 0 ? 0.0 : 0.001 + 0.01 * std::uniform_real_distribution<double>(0, 1)(bench.rng);
    bench.stimulus = "phase " + std::to_string(phase) + ": D " + std::to_string(bench.settings.depth) + ", R " +
                     std::to_string(bench.settings.readout) + ", slot gaps up to " + std::to_string(bench.lead_max) +
                     ", drop rate " + std::to_string(bench.drop_rate) + ", special rate " +
                     std::to_string(bench.special_rate);
    bench.run(3);
    bench.run_start();
    bench.run(20000);
  }
  require_activity(bench, true);
  if (bench.drops_later < 1000 || bench.old_rule_below == 0 || bench.drops_exact == 0 || bench.over_cycles == 0 ||
      bench.clean_releases < 1000)
    bench.fail("drops with later reservations pending, some exact, some where the earlier rule falls below the "
               "exact finish time, and releases that had to pass the exact check",
               describe_drops(bench));
  bench.pass(describe_drops(bench));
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
      {"readout_change", test_readout_change}, {"drop_worked", test_drop_worked}, {"drop_random", test_drop_random},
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
