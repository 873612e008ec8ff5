// Exact-latency, burst, record, counter, register and efficiency tests of the sgt_central bench.
#include "top_bench.h"

#include "../common/tb_main.h"

namespace sgt_top {
namespace {


void test_latency_192(Bench& bench) {
  TrafficOptions options;
  traffic_run(bench, options);
  bench.figure("dead late at L=192", static_cast<double>(bench.dead_[sched::kLate]), "0");
  bench.pass();
}

// Two sources and one accept-all condition at L = 192, short enough for a replay on the netlist of the
// Central build at two sources. With +gate_files=<prefix> the port trace of every cycle up to the end of
// the drain goes to <prefix>.ports, and the strobe cycles of the model's reservations with their lane
// frames to <prefix>.strobes.
void test_gate_latency_192(Bench& bench) {
  const std::string arg = bench.top->contextp()->commandArgsPlusMatch("gate_files=");
  const std::string prefix = arg.empty() ? "" : arg.substr(std::strlen("+gate_files="));
  if (!prefix.empty()) {
    bench.port_trace = std::fopen((prefix + ".ports").c_str(), "w");
    if (!bench.port_trace) bench.fail("gate files", "a port trace file " + prefix + ".ports", "none written");
  }

  TrafficOptions options;
  options.sources = 2;
  options.cycles = 4000;
  options.tweak = [&options](Settings& set) {
    for (int s = options.sources; s < kSources; ++s) set.enable[s] = false;
    set.ref_source %= options.sources;
    for (int c = 0; c < kConditions; ++c) set.cond[c] = Condition{};
    set.cond[0].enable = true;
    set.cond[0].prescale = 1;
  };
  traffic_start(bench, options);
  bench.run(options.cycles);
  bench.drain();
  if (bench.port_trace) std::fclose(bench.port_trace);
  bench.port_trace = nullptr;
  traffic_verify(bench, true);

  // The strobe list is the model's own only when no admission was left to the strobe.
  if (bench.figures_.full_either != 0)
    bench.fail(bench.stimulus, "every admission decided by the model",
               std::to_string(bench.figures_.full_either) + " left to the strobe");
  if (bench.admitted_.empty()) bench.fail(bench.stimulus, "strobes", "none");
  bench.figure("strobes reserved by the model", static_cast<double>(bench.admitted_.size()), "> 0");
  if (!prefix.empty()) {
    std::FILE* file = std::fopen((prefix + ".strobes").c_str(), "w");
    if (!file) bench.fail("gate files", "a strobe file " + prefix + ".strobes", "none written");
    // Events count from 0 at the run start, in slot order.
    for (size_t k = 0; k < bench.admitted_.size(); ++k)
      std::fprintf(file, "%" PRIu64 " %05x\n", bench.admitted_[k].first,
                   sched::lane_frame(sched::kTypePhysics, static_cast<uint32_t>(k)));
    std::fclose(file);
  }
  bench.pass();
}

void test_latency_9600(Bench& bench) {
  TrafficOptions options;
  options.latency = 9600;
  traffic_run(bench, options);
  bench.figure("dead late at L=9600", static_cast<double>(bench.dead_[sched::kLate]), "0");
  bench.pass();
}

void test_latency_9600_arrival(Bench& bench) {
  TrafficOptions options;
  options.latency = 9600;
  options.arrival_max = kArrivalLimit;
  traffic_run(bench, options);
  bench.figure("dead late at L=9600 with arrival skew to 50 us", static_cast<double>(bench.dead_[sched::kLate]), "0");
  bench.pass();
}

// Which checks a burst run makes. A run whose late figure is a listed known issue checks it alone, and
// the same stimulus under its own name makes every other check.
enum class BurstChecks { kAll, kAllButLate, kLateOnly };

// Bursts of 64 on the reference source and one other, on top of the load
void bursts_run(Bench& bench, uint32_t latency, bool equal_time, double rate = 1.0, bool apart = false,
                BurstChecks checks = BurstChecks::kAll) {
  TrafficOptions options;
  options.latency = latency;
  options.burst_probability = 1.0 / 4000;
  options.burst_equal = equal_time;
  options.burst_rate = rate;
  options.burst_apart = apart;
  traffic_start(bench, options);
  bench.run(options.cycles);
  bench.drain();

  uint64_t overflow = 0;
  for (int s = 0; s < kSources; ++s) overflow += bench.read(SGT_SRC_COUNTER(s, SGT_SRC_OVERFLOW));
  const uint32_t late = bench.read(SGT_DEAD(sched::kLate));
  const uint32_t references = bench.read(SGT_REFERENCES);
  const std::string at = " at L=" + std::to_string(latency) +
                         (equal_time ? ", bursts at one time" : rate < 1.0 ? ", bursts at the link's rate" : "") +
                         (apart ? ", bursts apart" : "");
  // Candidates whose windows the model covers only when the slot is already within the late guard
  uint64_t covered_late = 0;
  const Run& run = bench.runs_.back();
  const std::vector<DecisionResult> results = run.decision.decide(nullptr);
  for (size_t i = 0; i < results.size() && i < run.horizon_cycle.size(); ++i)
    if (results[i].outcome == DecisionOutcome::kCandidate &&
        run.horizon_cycle[i] + sched::kLateGuard >= run.cycle_of(sched::slot_of(results[i].ref_time, latency)))
      ++covered_late;
  // References whose match depends on which eight of a truncated window are used
  uint64_t open_matches = 0;
  for (const DecisionResult& result : results) open_matches += result.matched_open != 0;
  std::printf("references %u, model window coverage delay %" PRIu64 " cycles at most\n", references,
              bench.worst_coverage());
  uint64_t bursts = 0, overlapping = 0;
  for (int s = 0; s < kSources; ++s)
    if (bench.phy[s]) {
      bursts += bench.phy[s]->bursts;
      overlapping += bench.phy[s]->bursts_overlapping;
    }
  std::printf("bursts %" PRIu64 ", %" PRIu64 " of them started before the previous burst of their source was sent\n",
              bursts, overlapping);
  std::printf("candidates by model margin from window coverage to slot:");
  for (uint64_t margin : {8, 16, 32, 64, 96, 128}) {
    uint64_t below = 0;
    for (size_t i = 0; i < results.size() && i < run.horizon_cycle.size(); ++i)
      if (results[i].outcome == DecisionOutcome::kCandidate &&
          run.horizon_cycle[i] + margin >= run.cycle_of(sched::slot_of(results[i].ref_time, latency)))
        ++below;
    std::printf(" %" PRIu64 " within %" PRIu64 ",", below, margin);
  }
  std::printf(" design dead late %u\n", late);
  bench.figure("candidates covered by the watermarks only within 8 cycles of their slot (model)" + at,
               static_cast<double>(covered_late), "0");
  bench.figure("references whose matched conditions another legal choice of eight changes (model)" + at,
               static_cast<double>(open_matches), "followed from the records or bounded");
  if (checks != BurstChecks::kLateOnly) bench.figure("overflow errors" + at, static_cast<double>(overflow), "0");
  bench.figure("late outcomes" + at, late, checks == BurstChecks::kAllButLate ? "as the model" : "0");
  bench.figure("worst decision delay, coarse time to window coverage (cycles)" + at,
               static_cast<double>(bench.worst_coverage()), "< L - 8 less the decision pipeline");
  if (checks != BurstChecks::kLateOnly) {
    traffic_verify(bench, true);
    bench.figure("records whose eights are not the oldest legal ones" + at,
                 static_cast<double>(bench.records_other_eights_), "as the design");
    bench.figure("references with an open match whose eights no record shows" + at,
                 static_cast<double>(bench.open_choices_.references), "as the model");
    if (overflow != 0)
      bench.fail(bench.stimulus, "no overflow error",
                 std::to_string(overflow) + " overflow errors of " + std::to_string(references) + " references");
  }
  if (checks != BurstChecks::kAllButLate && late != 0)
    bench.fail(bench.stimulus, "no late outcome",
               std::to_string(late) + " late outcomes of " + std::to_string(references) +
                   " references; worst model window coverage " + std::to_string(bench.worst_coverage()) +
                   " cycles after the coarse time, " + std::to_string(covered_late) +
                   " candidates covered by the model only within 8 cycles of the slot");
  bench.pass();
}

// At L = 192 with bursts overlapping on one link or at one time stamp, the late outcomes are checked
// against the model, and the zero late figure is a test of its own
void test_bursts(Bench& bench) { bursts_run(bench, 192, false, 1.0, false, BurstChecks::kAllButLate); }
void test_bursts_late(Bench& bench) { bursts_run(bench, 192, false, 1.0, false, BurstChecks::kLateOnly); }
void test_bursts_9600(Bench& bench) { bursts_run(bench, 9600, false); }
void test_bursts_equal(Bench& bench) { bursts_run(bench, 192, true, 1.0, false, BurstChecks::kAllButLate); }
void test_bursts_equal_late(Bench& bench) { bursts_run(bench, 192, true, 1.0, false, BurstChecks::kLateOnly); }
// Time stamps at the rate a link carries primitives, 14 in a 32-cycle frame
void test_bursts_link_rate(Bench& bench) { bursts_run(bench, 192, false, 14.0 / 32.0); }
// One primitive per cycle, with no second burst on a source before the first has left its link
void test_bursts_apart(Bench& bench) { bursts_run(bench, 192, false, 1.0, true); }

// Bursts apart under one accept-all condition with wide windows. The large record of a burst's first
// reference holds the head pin while the rest of the burst starts, so all 32 pins fill.
void bursts_accept_all_run(Bench& bench, uint32_t latency) {
  bench.follow_copies_ = true;
  TrafficOptions options;
  options.latency = latency;
  options.cycles = 20000;
  options.burst_probability = 1.0 / 1000;
  options.burst_apart = true;
  options.tweak = [](Settings& set) {
    for (int s = 0; s < kSources; ++s) set.half_width[s] = 512 + (s * 17) % 257;
    set.half_width[set.ref_source] = 768;
    for (int c = 0; c < kConditions; ++c) set.cond[c] = Condition{};
    set.cond[0].enable = true;
    set.cond[0].prescale = 1;
  };
  traffic_start(bench, options);
  bench.run(options.cycles);
  traffic_check(bench, true);
  const Bench::CheckFigures& figures = bench.figures_;
  bench.figure("admissions that certainly find the capture queue full", static_cast<double>(figures.capture_full),
               "as the model");
  bench.figure("admissions the capture queue bounds left to the strobe", static_cast<double>(figures.capture_either),
               "none needed");
  bench.figure("references whose earliest start the pins raised", static_cast<double>(figures.pin_raised_low),
               "as the model");
  bench.figure("references whose latest start the pin stalls raised", static_cast<double>(figures.pin_raised_high),
               "as the model");
  bench.figure("most lost cycles the bench allowed one copy", static_cast<double>(figures.copy_loss_most),
               "as derived");
  bench.pass();
}

void test_bursts_accept_all(Bench& bench) { bursts_accept_all_run(bench, 192); }
void test_bursts_accept_all_9600(Bench& bench) { bursts_accept_all_run(bench, 9600); }

// Deaths of cause full from the capture queue alone. The references of a burst arrive in one frame, so they
// start and are admitted about one per cycle, while each copy of about a hundred primitives takes about a
// hundred cycles. The record buffer keeps room for dozens of such records.
void test_capture_full(Bench& bench) {
  constexpr uint32_t kLatency = 640;
  constexpr uint32_t kSpacing = 6;
  constexpr int kReference = 14;
  constexpr unsigned kBurstLength = 120;
  constexpr int kBursts = 20;
  constexpr uint64_t kBurstPeriod = 2500;
  constexpr uint64_t kReferences = 14;
  constexpr uint64_t kReferenceStep = 7;
  constexpr uint64_t kFirstReference = 10;  // coarse cycles after the burst start
  constexpr uint64_t kArrival = 250;        // cycles the reference frame waits
  constexpr uint64_t kDecidedLeast = 20;

  bench.follow_copies_ = true;
  Settings set;
  set.preset = (draw(bench.rng, 1u << 20) << 12) | 0x5A0;
  set.latency = kLatency;
  set.spacing = kSpacing;
  set.ref_source = kReference;
  set.link_timeout = 16000;
  for (int s = 0; s < kSources; ++s) {
    set.enable[s] = true;
    set.half_width[s] = 768;
  }
  set.cond[0].enable = true;
  set.cond[0].prescale = 1;
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s = 0; s < kSources; ++s) {
    if (s == kReference) continue;
    PhyConfig config = phy_config(s, set, 0, 0.0);
    config.burst_length = kBurstLength;
    config.burst_spread = true;
    bench.make_phy(s, config);
  }
  bench.make_script(kReference);
  bench.run_start(set.preset);
  bench.start_sources();
  bench.script[kReference]->start_now();
  bench.stimulus = "16 sources, hw 768, L 640, SPACING 6, one accept-all condition, preset " + hex(set.preset) +
                   ", 20 bursts 2,500 cycles apart, each 120 primitives one per cycle on the 15 sources other than "
                   "reference source 14 and 14 references 7 cycles apart from 10 cycles after the burst start, sent "
                   "in one frame 250 cycles after the first";

  // BURSTS
  for (int b = 0; b < kBursts; ++b) {
    const uint64_t first = bench.now + kFirstReference;
    for (int s = 0; s < kSources; ++s)
      if (bench.phy[s]) bench.phy[s]->start_burst();
    for (uint64_t k = 0; k < kReferences; ++k)
      bench.script[kReference]->add(((first + kReferenceStep * k) & kCoarseMask) << 8, 0x100);
    bench.script[kReference]->hold(first, first + kArrival);
    bench.run(kBurstPeriod);
  }
  traffic_check(bench, true);

  // CHECKS
  const uint32_t full_design = bench.read(SGT_DEAD(sched::kFull));
  const uint64_t full_model = bench.dead_[sched::kFull];
  const Bench::CheckFigures& figures = bench.figures_;
  bench.figure("admissions that certainly find the capture queue full with room in the record buffer",
               static_cast<double>(figures.capture_full_room), ">= " + std::to_string(kDecidedLeast));
  bench.figure("admissions that certainly find the capture queue full", static_cast<double>(figures.capture_full),
               "as the model");
  bench.figure("admissions the capture queue bounds left to the strobe", static_cast<double>(figures.capture_either),
               "decided by the strobe");
  bench.figure("full deaths, design", full_design, "model " + std::to_string(full_model));
  bench.figure("strobes reserved by the model", static_cast<double>(bench.admitted_.size()), "> 0");
  if (figures.capture_full_room < kDecidedLeast)
    bench.fail(bench.stimulus,
               "at least " + std::to_string(kDecidedLeast) +
                   " admissions that certainly find the capture queue full with room in the record buffer",
               std::to_string(figures.capture_full_room));
  if (full_design != full_model)
    bench.fail(bench.stimulus, "full deaths " + std::to_string(full_model) + " as the model",
               std::to_string(full_design));
  bench.pass();
}

// References decided under load with every source delayed by d cycles; the largest d without a late outcome
// gives the smallest L at zero arrival skew as 192 - d.
void test_min_latency(Bench& bench) {
  TrafficOptions options;
  options.skew = false;
  Settings set = traffic_start(bench, options);
  bench.run(30000);
  traffic_check(bench, true);
  const uint64_t coverage = bench.figures_.worst_coverage;
  auto late_with_delay = [&](unsigned delay) {
    for (int s = 0; s < kSources; ++s) bench.make_phy(s, phy_config(s, set, delay, kRate10MHz));
    set.preset = (set.preset + 0x100000) & kCoarseMask;
    bench.set_preset(set.preset);
    bench.run_start(set.preset);
    bench.start_sources();
    bench.run(20000);
    bench.set_rate(0, 0);
    bench.run(600);
    uint32_t late = bench.read(SGT_DEAD(sched::kLate));
    uint32_t refs = bench.read(SGT_REFERENCES);
    std::printf("arrival delay %u on every source: %u references, %u dead late\n", delay, refs, late);
    return late;
  };
  unsigned good = 0;
  unsigned bad = 193;
  while (bad - good > 1) {
    unsigned middle = (good + bad) / 2;
    if (late_with_delay(middle) == 0)
      good = middle;
    else
      bad = middle;
  }
  const unsigned minimum = 192 - good;
  bench.figure("worst model window coverage delay at zero skew (cycles)", static_cast<double>(coverage), "none");
  bench.figure("minimum L without a late outcome at zero arrival skew (cycles)", minimum, "<= 192");
  if (bench.dead_[sched::kLate] != 0 || minimum > 192)
    bench.fail(bench.stimulus, "no late outcome at L = 192", "late outcomes");
  bench.pass();
}

void test_record_close(Bench& bench) {
  TrafficOptions options;
  options.cycles = 100000;
  options.tweak = [](Settings& set) {
    for (int s = 0; s < kSources; ++s) set.half_width[s] = 512 + (s * 17) % 257;
    set.half_width[set.ref_source] = 768;
    // accept-all condition next to the mixed ones
    set.cond[8].enable = true;
    set.cond[8].prescale = 1;
  };
  traffic_run(bench, options);
  bench.pass();
}

void test_counters(Bench& bench) {
  TrafficOptions options;
  options.cycles = 100000;
  options.tweak = [](Settings& set) {
    set.spacing = 23;
    for (int c = 0; c < kConditions; ++c) {
      set.cond[c].enable = true;
      if (c >= 8) set.cond[c].prescale = 1 + static_cast<uint32_t>(c % 5);
    }
    set.set_code(9, SGT_FLAG_MULT(set.ref_source), SGT_CODE_VETO);
    set.set_code(10, SGT_FLAG_PRESENCE((set.ref_source + 3) % kSources), SGT_CODE_VETO);
  };
  traffic_run(bench, options);
  bench.pass();
}

void test_accept_all(Bench& bench, bool choke) {
  TrafficOptions options;
  options.latency = 9600;
  options.cycles = choke ? 90000 : 60000;
  options.tweak = [choke](Settings& set) {
    for (int c = 0; c < kConditions; ++c) set.cond[c] = Condition{};
    set.cond[0].enable = true;
    set.cond[0].prescale = 1;
    if (choke) {
      set.mark_high = 96;
      set.mark_low = 48;
    }
  };
  if (choke) {
    bench.ready_probability = 0.9;
    bench.stalls = {{30000, 38000}, {60000, 72000}};
  }
  traffic_start(bench, options);
  if (choke) bench.stimulus += ", TREADY random 0.9 with long stalls, RECORD_MARKS 96/48";
  bench.run(options.cycles);
  traffic_check(bench, !choke);
  const double drops = static_cast<double>(bench.dead_[sched::kBackpressure]);
  bench.figure("backpressure drops", drops, choke ? "> 0" : "0");
  bench.figure("records delivered", static_cast<double>(bench.records_.size()), "one per strobe");
  bench.figure("full deaths (record buffer, capture or pending queue)",
               static_cast<double>(bench.dead_[sched::kFull]), choke ? "as the model" : "0");
  bench.figure("admissions the record space bounds left to the strobe", static_cast<double>(bench.figures_.full_either),
               "none needed");
  if (bench.figures_.fewest_outstanding_at_log_drop != ~0ULL)
    bench.figure("released records unsent at the first drop below the beat marks (release log depth)",
                 static_cast<double>(bench.figures_.fewest_outstanding_at_log_drop), "not given by the interface");
  if (choke && drops == 0) bench.fail(bench.stimulus, "backpressure drops under long stalls", "none");
  if (choke) {
    // recovery: strobes go on after the last stall
    uint64_t after = 0;
    for (const StrobeSeen& strobe : bench.strobes_)
      if (strobe.cycle > bench.stalls.back().second + 15000) ++after;
    if (after == 0) bench.fail(bench.stimulus, "strobes after the stalls end", "none");
  }
  bench.pass();
}

void test_accept_all_free(Bench& bench) { test_accept_all(bench, false); }
void test_accept_all_choke(Bench& bench) { test_accept_all(bench, true); }

// L lowered with reservations pending, then raised again; RUN is cleared around each commit.
void test_latency_change(Bench& bench) {
  TrafficOptions options;
  options.latency = 9600;
  Settings set = traffic_start(bench, options);
  const int ref = set.ref_source;
  auto change = [&](uint32_t latency) {
    bench.phy[ref]->config().rate = 0;
    bench.run(1000);
    bench.write(SGT_CONTROL, 0);
    bench.write(SGT_LATENCY, latency);
    bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
    bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    bench.set_latency_phase(bench.now << 8, latency);
    bench.phy[ref]->config().rate = kRate10MHz;
  };
  bench.run(30000);
  change(192);
  bench.stimulus += ", L lowered to 192 at now " + hex(bench.now);
  bench.run(15000);
  change(9600);
  bench.stimulus += " and raised to 9600 at now " + hex(bench.now);
  bench.run(20000);
  traffic_check(bench, true);
  bench.figure("spacing deaths", static_cast<double>(bench.dead_[sched::kSpacing]), "as the model");
  bench.pass();
}

// CONTROL cleared in turn to triggers disabled, run stopped and run stopped with triggers enabled, with
// reservations pending at each change. The reference source pauses around each write so that every
// reference is decided wholly before or after it.
void test_inhibit(Bench& bench) {
  TrafficOptions options;
  options.latency = 2000;
  Settings set = traffic_start(bench, options);
  const int ref = set.ref_source;
  struct Phase {
    uint64_t from;
    bool inhibit;
    const char* name;
  };
  std::vector<Phase> phases = {{0, false, "RUN and TRIGGER_ENABLE"}};
  auto control = [&](uint32_t value, const char* name) {
    bench.phy[ref]->config().rate = 0;
    bench.run(600);
    bench.write(SGT_CONTROL, value);
    const bool inhibit = value != (SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    bench.set_inhibit_phase(bench.now << 8, inhibit);
    phases.push_back({(bench.now << 8) & kTimeMask, inhibit, name});
    bench.phy[ref]->config().rate = kRate10MHz;
  };
  const uint32_t both = SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN;
  bench.run(12000);
  control(SGT_CONTROL_RUN, "RUN only");
  bench.run(12000);
  control(both, "RUN and TRIGGER_ENABLE");
  bench.run(12000);
  control(0, "neither");
  bench.run(12000);
  control(both, "RUN and TRIGGER_ENABLE");
  bench.run(12000);
  control(SGT_CONTROL_TRIGGER_EN, "TRIGGER_ENABLE only");
  bench.run(12000);
  control(both, "RUN and TRIGGER_ENABLE");
  bench.run(12000);
  bench.stimulus += ", CONTROL RUN only, both, neither, both, TRIGGER_ENABLE only, both, 12000 cycles each";
  traffic_check(bench, true);

  // Model candidates and strobes per phase
  std::vector<uint64_t> candidates(phases.size(), 0);
  std::vector<uint64_t> strobes(phases.size(), 0);
  const Run& run = bench.runs_.back();
  for (const DecisionResult& result : run.decision.decide(nullptr)) {
    if (result.outcome != DecisionOutcome::kCandidate) continue;
    size_t k = 0;
    while (k + 1 < phases.size() && tdiff(result.ref_time, phases[k + 1].from) >= 0) ++k;
    ++candidates[k];
  }
  for (const auto& expected : bench.expected_) {
    size_t k = 0;
    while (k + 1 < phases.size() && tdiff(expected.fields.ref_time, phases[k + 1].from) >= 0) ++k;
    ++strobes[k];
  }
  for (size_t k = 0; k < phases.size(); ++k) {
    std::printf("phase %zu (%s): %" PRIu64 " candidates, %" PRIu64 " strobes of its references\n", k, phases[k].name,
                candidates[k], strobes[k]);
    if (phases[k].inhibit && (candidates[k] == 0 || strobes[k] != 0))
      bench.fail(bench.stimulus + ", phase " + std::to_string(k) + " (" + phases[k].name + ")",
                 "candidates dead with cause inhibit and no strobe of its references",
                 std::to_string(candidates[k]) + " candidates, " + std::to_string(strobes[k]) + " strobes");
  }
  bench.figure("dead inhibit (model, matched by the design counter)",
               static_cast<double>(bench.dead_[sched::kInhibit]), "every candidate of the inhibited phases");
  bench.pass();
}

// Run start while frames of the old time base are still on their way.
void test_run_start(Bench& bench) {
  TrafficOptions options;
  options.arrival_max = 2000;
  options.latency = 4000;
  options.skew = true;
  Settings set = traffic_start(bench, options);
  bench.run(30000);
  // every reservation of the old run is released before the run start
  bench.phy[set.ref_source]->config().rate = 0;
  bench.run(options.latency + options.arrival_max + 600);
  set.preset = (set.preset + (uint64_t{1} << 30)) & kCoarseMask;
  bench.stimulus += ", run start to preset " + hex(set.preset) + " in traffic";
  bench.set_preset(set.preset);
  bench.run_start(set.preset);
  for (int s = 0; s < kSources; ++s) {
    bench.phy_now[s] = bench.now;
    bench.phy[s]->resync();
  }
  bench.phy[set.ref_source]->config().rate = kRate10MHz;
  bench.run(50000);
  traffic_check(bench, true);
  uint64_t range = 0;
  for (int s = 0; s < kSources; ++s)
    for (const auto& error : bench.front_[s]->errors)
      if (error.cycle >= bench.runs_.back().start_cycle && error.code == LinkErr::Range) ++range;
  bench.figure("range errors after the run start", static_cast<double>(range), "> 0");
  if (range == 0) bench.fail(bench.stimulus, "old frames arriving after the run start", "no range error in the model");
  bench.pass();
}

// One reservation at a time with its release in the run-start cycle or in the cycle after it, the run start
// on run_start_i or by the RUN_START command. A trigger released in the run-start cycle or earlier goes out,
// and one released after it is flushed, so the bank of its run holds it as a flush and not as accepted.
void test_run_start_release(Bench& bench) {
  constexpr uint32_t kLatency = 192;
  constexpr uint64_t kLead = 20;
  constexpr uint64_t kCommandSetup = 2;  // from the setup cycle of the RUN_START write to its effect
  ThrottleSettings t;
  Settings set = directed_start(bench, kLatency, t);
  bench.stimulus = "reference source 0 alone, L " + std::to_string(kLatency) + ", accept-all condition 0";
  for (int command = 0; command < 2; ++command) {
    for (uint64_t after = 0; after < 2; ++after) {
      bench.run(400);
      set.preset = (set.preset + (uint64_t{1} << 24)) & kCoarseMask;
      bench.set_preset(set.preset);
      bench.run(50);
      const uint64_t slot_cycle = directed_reference(bench, kLead, kLatency);
      const uint64_t release = slot_cycle - 1;
      const uint64_t run_start = release - after;
      const std::string source = command ? "the RUN_START write taking effect" : "run_start_i high";
      const std::string what = bench.stimulus + ", one reference with its release in cycle " +
                               std::to_string(release) + ", " + source + " in cycle " + std::to_string(run_start);

      // Expected outcome from the release cycle against the run-start cycle
      const bool goes_out = release <= run_start;
      const uint32_t want_accepted = goes_out ? 1 : 0;
      const uint32_t want_flush = goes_out ? 0 : 1;

      if (command) {
        bench.run(run_start - kCommandSetup - bench.cycle);
        bench.run_start_command(set.preset);
      } else {
        bench.run(run_start - bench.cycle);
        bench.run_start(set.preset);
      }
      bench.make_script(0);
      bench.start_sources();
      bench.script[0]->start_now();
      bench.run(20);
      bool strobe = false;
      for (const StrobeSeen& seen : bench.strobes_) strobe |= seen.cycle == slot_cycle;
      const uint32_t accepted = bench.read(SGT_ACCEPTED + 0x2000u);
      const uint32_t flush = bench.read(SGT_DEAD(sched::kFlush) + 0x2000u);
      std::printf("release in cycle %" PRIu64 ", %s in cycle %" PRIu64 ": %s in cycle %" PRIu64
                  ", bank accepted %u, dead flush %u\n",
                  release, source.c_str(), run_start, strobe ? "a strobe" : "no strobe", slot_cycle, accepted, flush);
      if (strobe != goes_out || accepted != want_accepted || flush != want_flush)
        bench.fail(what,
                   std::string(goes_out ? "a strobe" : "no strobe") + " in cycle " + std::to_string(slot_cycle) +
                       " and in the bank of the ended run accepted " + std::to_string(want_accepted) +
                       ", dead flush " + std::to_string(want_flush),
                   std::string(strobe ? "a strobe" : "no strobe") + ", accepted " + std::to_string(accepted) +
                       ", dead flush " + std::to_string(flush));
    }
  }
  directed_check(bench);
  bench.pass();
}

// Run starts while the old run still has reservations pending and candidates in the decision path. Each
// ended run's bank is read right after its run start, before the next one latches it again.
void test_run_start_open(Bench& bench) {
  constexpr int kEndedRuns = 4;
  constexpr double kDenseRate = 0.3;
  constexpr uint64_t kDenseCycles = 300;
  TrafficOptions options;
  options.latency = 2400 + static_cast<uint32_t>(draw(bench.rng, 1601));
  options.tweak = [](Settings& set) {
    set.cond[8].enable = true;
    set.cond[8].prescale = 1;
    set.cond[9].enable = true;
    set.cond[9].prescale = 3;
  };
  Settings set = traffic_start(bench, options);
  bench.stimulus += ", accept-all conditions 8 and 9 (prescale 1 and 3), " + std::to_string(kEndedRuns) +
                    " run starts in traffic with the slots of L still pending, each 0 to 31 cycles after CONTROL "
                    "is written back to RUN, the reference source at " + std::to_string(kDenseRate).substr(0, 3) +
                    " primitives a cycle for the " + std::to_string(kDenseCycles) + " cycles before the preset write";
  const int ref = set.ref_source;
  for (int k = 0; k < kEndedRuns; ++k) {
    bench.run(9000 + draw(bench.rng, 4001));

    // Denser references just before the run start keep the decision path busy in its cycle
    bench.phy[ref]->config().rate = kDenseRate;
    bench.run(kDenseCycles);
    set.preset = (set.preset + (uint64_t{1} << 28) + (draw(bench.rng, 1u << 16) << 4)) & kCoarseMask;
    bench.set_preset(set.preset);
    bench.run(draw(bench.rng, 32));
    bench.run_start(set.preset);
    for (int s = 0; s < kSources; ++s) {
      bench.phy_now[s] = bench.now;
      bench.phy[s]->resync();
    }
    bench.phy[ref]->config().rate = kRate10MHz;
    bench.capture_bank(bench.runs_.size() - 2);
  }
  bench.run(12000);
  traffic_check(bench, true);

  // FLUSH BANKS
  uint64_t near_end = 0;
  for (int r = 0; r < kEndedRuns; ++r) {
    bench.check_flush_bank(r);
    const Bench::RunTally& tally = bench.tallies_[r];
    const auto& image = bench.bank_images_[r];
    uint64_t beyond = image.at(SGT_DEAD(sched::kFlush));
    for (int k = 0; k < sched::kFlush; ++k) beyond += image.at(SGT_DEAD(k)) - tally.dead[k];
    std::printf("run %d flush bank: total %u (model %" PRIu64 " to %" PRIu64 "), with the admission deaths of "
                "the flush candidates %" PRIu64 " (model %" PRIu64 " to %" PRIu64 "), %" PRIu64
                " candidates covered in the last %" PRIu64 " cycles, per condition",
                r, image.at(SGT_DEAD(sched::kFlush)), tally.flush.low(), tally.flush.high(), beyond,
                tally.flush.reached(), tally.flush.high(), tally.covered_near_end, Bench::kNearEnd);
    for (int c = 0; c < kConditions; ++c)
      if (set.cond[c].enable)
        std::printf(" %d:%u(%" PRIu64 "-%" PRIu64 ")", c, image.at(SGT_COND_DEAD(c, sched::kFlush)),
                    tally.flush.low(c), tally.flush.high(c));
    std::printf("\n");
    near_end += tally.covered_near_end;
    if (tally.flush.low() == 0)
      bench.fail(bench.stimulus + ", run start that ended run " + std::to_string(r),
                 "reservations pending at the run start", "none certainly admitted in the model");
  }
  uint64_t certain = 0;
  for (int r = 0; r < kEndedRuns; ++r) certain += bench.tallies_[r].flush.low();
  bench.figure("reservations certainly flushed, all run starts", static_cast<double>(certain), "> 0 at each");
  bench.figure("candidates covered in the last " + std::to_string(Bench::kNearEnd) + " cycles before a run start",
               static_cast<double>(near_end), "> 0");
  if (near_end == 0)
    bench.fail(bench.stimulus, "candidates reaching the decision path just before a run start", "none");
  bench.pass();
}

// RUN_START commands while every link keeps sending frames. At each run start the sources take clocks at
// their own distance from the new now, so that their times lie just beyond either range limit, just inside
// the lower one, ahead within the upper one or behind the preset, while the frames in flight still carry the
// old time base. The sources out of range or below the preset return to the run's time base a few hundred
// cycles later. The reference source is quiet from before the preset write until they have returned. The
// source counters of every ended run are read from the bank latched at its run start.
void test_run_start_range(Bench& bench) {
  constexpr int kRunStarts = 3;
  constexpr uint64_t kQuietBefore = 600;
  constexpr uint64_t kPresetWrites = 16;  // cycles of the four writes of set_preset, an estimate
  constexpr uint64_t kCommandCycles = 4;  // from the setup cycle of RUN_START to the first cycle of the run
  constexpr int kClasses = 6;
  const char* const class_names[kClasses] = {"in step", "ahead", "behind the preset", "beyond the lower limit",
                                             "inside the lower limit", "beyond the upper limit"};
  TrafficOptions options;
  options.latency = 2400 + static_cast<uint32_t>(draw(bench.rng, 3601));
  Settings set = traffic_start(bench, options);
  const int ref = set.ref_source;
  const uint64_t window = set.arrival_window;
  bench.stimulus += ", " + std::to_string(kRunStarts) +
                    " RUN_START commands in traffic, each with source clocks drawn per source " +
                    "(in step, ahead by 1 to 48 cycles, behind by 100 to 1500, beyond the lower range limit by 8 to "
                    "200, inside it by 200 to 600, beyond the upper limit by 196 to 1936), the out-of-range and "
                    "inside-limit sources back in step 200 to 1500 cycles after the run start";

  // Scheduled returns to the run's time base, and the reference source's resume
  auto back_at = std::make_shared<std::array<uint64_t, kSources>>();
  auto resume_at = std::make_shared<uint64_t>(~0ULL);
  back_at->fill(~0ULL);
  bench.driver = [back_at, resume_at, ref](Bench& b) {
    for (int s = 0; s < kSources; ++s)
      if (b.cycle == (*back_at)[s]) {
        b.phy_now[s] = (b.now + 1) & kCoarseMask;
        b.phy[s]->resync();
      }
    if (b.cycle == *resume_at) b.phy[ref]->config().rate = kRate10MHz;
  };

  std::array<int, kSources> order{};
  for (int s = 0; s < kSources; ++s) order[s] = s;
  for (int k = 0; k < kRunStarts; ++k) {
    bench.run(3000 + draw(bench.rng, 5001));
    bench.phy[ref]->config().rate = 0;
    bench.run(kQuietBefore);

    // The old time base lies beyond the upper limit, beyond the lower limit or between it and the preset
    const uint64_t delay = draw(bench.rng, 64);
    const unsigned old_class = static_cast<unsigned>(draw(bench.rng, 3));
    int64_t old_distance = 0;
    if (old_class == 0)
      old_distance = 300 + static_cast<int64_t>(draw(bench.rng, 2701));
    else if (old_class == 1)
      old_distance = -static_cast<int64_t>(window + 300 + draw(bench.rng, 3001));
    else
      old_distance = -static_cast<int64_t>(300 + draw(bench.rng, window - 599));
    const uint64_t old_now = bench.now + kPresetWrites + delay + kCommandCycles;
    set.preset = (old_now - static_cast<uint64_t>(old_distance)) & kCoarseMask;
    bench.set_preset(set.preset);
    bench.run(delay);
    const uint64_t before = bench.cycle;
    const uint64_t now_before = bench.now;
    bench.run_start_command(set.preset);
    const uint64_t old_at_start = (now_before + (bench.cycle - before)) & kCoarseMask;
    const int64_t old_offset = tdiff(old_at_start << 8, set.preset << 8) / static_cast<int64_t>(kFine);

    // Source clocks of the new run
    std::shuffle(order.begin(), order.end(), bench.rng);
    std::ostringstream classes;
    uint64_t last_back = bench.cycle;
    for (int i = 0; i < kSources; ++i) {
      const int s = order[i];
      const int source_class = i % kClasses;
      int64_t distance = 0;
      switch (source_class) {
        case 0: distance = 0; break;
        case 1: distance = 1 + static_cast<int64_t>(draw(bench.rng, 48)); break;
        case 2: distance = -100 - static_cast<int64_t>(draw(bench.rng, 1401)); break;
        case 3: distance = -static_cast<int64_t>(window + 8 + draw(bench.rng, 193)); break;
        case 4: distance = -static_cast<int64_t>(window - 200 - draw(bench.rng, 401)); break;
        default: distance = 260 + static_cast<int64_t>(draw(bench.rng, 1741)); break;
      }
      bench.phy_now[s] = (bench.now + static_cast<uint64_t>(distance)) & kCoarseMask;
      (*back_at)[s] = ~0ULL;
      if (source_class >= 3) {
        (*back_at)[s] = bench.cycle + 200 + draw(bench.rng, 1301);
        last_back = std::max(last_back, (*back_at)[s]);
      }
      classes << " " << s << ":" << class_names[source_class] << " " << distance;
    }
    *resume_at = last_back + 300;
    std::printf("run start %d in cycle %" PRIu64 ", preset %s, old time base %" PRId64
                " cycles from it, source clocks from the new now:%s\n",
                k + 1, bench.runs_.back().start_cycle, hex(set.preset).c_str(), old_offset, classes.str().c_str());

    bench.capture_bank(bench.runs_.size() - 2);
    bench.capture_source_bank(bench.runs_.size() - 2);
    if (bench.cycle < *resume_at) bench.run(*resume_at - bench.cycle + 1);
  }
  bench.driver = nullptr;
  bench.run(8000);
  traffic_check(bench, true);

  // The stimulus must have reached both range limits and the order check against the preset
  uint64_t range = 0;
  uint64_t order_errors = 0;
  for (int s = 0; s < kSources; ++s)
    for (const auto& error : bench.front_[s]->errors) {
      if (error.cycle < bench.runs_[1].start_cycle) continue;
      range += error.code == LinkErr::Range;
      order_errors += error.code == LinkErr::Order;
    }
  bench.figure("range errors from the first RUN_START on (model, matched by the counters)",
               static_cast<double>(range), "> 0");
  bench.figure("order errors from the first RUN_START on (model, matched by the counters)",
               static_cast<double>(order_errors), "> 0");
  if (range == 0 || order_errors == 0)
    bench.fail(bench.stimulus, "range and order errors after the run starts",
               std::to_string(range) + " range and " + std::to_string(order_errors) + " order errors in the model");
  for (int r = 0; r < kRunStarts; ++r) bench.check_flush_bank(r);
  bench.check_source_banks(kRunStarts);
  bench.pass();
}

// Reset in traffic; the first cycle after reset carries an APB read, a link header and TREADY.
void test_reset(Bench& bench) {
  TrafficOptions options;
  options.cycles = 20000;
  traffic_start(bench, options);
  bench.stalls = {{bench.cycle + 10000, bench.cycle + 30000}};
  bench.run(20000);
  bench.stimulus = "reset in traffic with records waiting";
  bench.stalls.clear();
  bench.ready_probability = 1.0;
  // source 1, as source 0 is the reference source after reset; its frame is stamped for OFFSET at
  // its reset value
  bench.settings.offset[1] = 0;
  bench.make_script(1);
  bench.script[1]->add(40 << 8, 0x1234);
  bench.script[1]->start_now();
  bench.phy_now[1] = 40;
  bench.reset();
  for (int s = 0; s < kSources; ++s)
    if (s != 1) bench.phy[s].reset();
  bench.phy_active[1] = true;
  ApbResult id = bench.apb(false, SGT_ID);
  if (id.error || id.data != SGT_ID_VALUE)
    bench.fail("APB read of ID in the first cycle after reset", hex(SGT_ID_VALUE), hex(id.data));
  bench.run(60);
  uint32_t now_low = bench.read(SGT_NOW_LO);
  if (now_low > 200) bench.fail(bench.stimulus, "coarse counter restarted at 0 (NOW_LO below 200)", hex(now_low));
  const std::vector<std::pair<uint32_t, uint32_t>> resets = {
      {SGT_CONTROL, 0},           {SGT_STATUS, 0},          {SGT_LATENCY, 192},
      {SGT_SPACING, 8},           {SGT_ARRIVAL_WINDOW, 16384}, {SGT_LINK_TIMEOUT, 4096},
      {SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(6144) | SGT_RECORD_MARKS_LOW(4096)},
      {SGT_SOURCE_CFG(5), 0x10},  {SGT_LATE_TIMEOUT(9), 4096}, {SGT_PRESCALE(3), 1},
      {SGT_REF_SOURCE, 0},        {SGT_OFFSET(2), 0},
      {SGT_STROBES, 0},           {SGT_RECORDS, 0},         {SGT_REFERENCES, 0}};
  for (const auto& entry : resets) {
    uint32_t value = bench.read(entry.first);
    if (value != entry.second)
      bench.fail(bench.stimulus, "register " + hex(entry.first) + " at its reset value " + hex(entry.second),
                 hex(value));
  }
  uint32_t prims = bench.read(SGT_SRC_COUNTER(1, SGT_SRC_PRIMITIVES));
  if (prims != 1)
    bench.fail("frame header on source 1 in the first cycle after reset (one primitive at time 0x2800, watermark "
               "0x2900, sequence 0)",
               "1 primitive committed", std::to_string(prims) + "; " + bench.outcome_summary() + "; source 1 errors crc " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_CRC))) + " malformed " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_MALFORMED))) + " order " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_ORDER))) + " range " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_RANGE))) + ", OFFSET(1) " +
                   hex(bench.read_quiet(SGT_OFFSET(1))) + " (before reset " + hex(static_cast<uint32_t>(bench.settings.offset[1]) & 0xFFFFFFu) + ")");
  if (!bench.records_.empty() || !bench.strobes_.empty())
    bench.fail(bench.stimulus, "no record or strobe after reset", std::to_string(bench.records_.size()) + " records");
  // a full run after the reset
  options.cycles = 40000;
  traffic_run(bench, options);
  bench.pass();
}

// Refused writes get PSLVERR and change nothing; accepted ones read back.
void test_apb(Bench& bench) {
  bench.reset();
  bench.stimulus = "APB accesses";
  struct Case {
    const char* what;
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t strobe;
    uint32_t check;  // register read before and after, 0xFFFFFFFF for none
  };
  auto refused = [&](const Case& c) {
    uint32_t before = c.check != 0xFFFFFFFFu ? bench.read(c.check) : 0;
    ApbResult result = bench.apb(c.write, c.addr, c.data, c.strobe);
    if (!result.error)
      bench.fail(std::string(c.what) + ": " + (c.write ? "write " : "read ") + hex(c.addr) + " = " + hex(c.data) +
                     " strobes " + hex(c.strobe),
                 "PSLVERR", "no PSLVERR");
    if (c.check != 0xFFFFFFFFu) {
      uint32_t after = bench.read(c.check);
      if (after != before)
        bench.fail(std::string(c.what) + ": refused write to " + hex(c.addr), "register " + hex(c.check) +
                   " unchanged at " + hex(before), hex(after));
    }
  };
  auto accepted = [&](const char* what, uint32_t addr, uint32_t data, uint32_t readback) {
    ApbResult result = bench.apb(true, addr, data);
    if (result.error) bench.fail(std::string(what) + ": write " + hex(addr) + " = " + hex(data), "accepted", "PSLVERR");
    uint32_t value = bench.read(addr);
    if (value != readback) bench.fail(std::string(what) + ": read back " + hex(addr), hex(readback), hex(value));
  };
  const uint32_t none = 0xFFFFFFFFu;
  // range limits
  accepted("LATE_TIMEOUT 192", SGT_LATE_TIMEOUT(4), 192, 192);
  refused({"LATE_TIMEOUT 191", true, SGT_LATE_TIMEOUT(4), 191, 0xF, SGT_LATE_TIMEOUT(4)});
  accepted("MULT 8", SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(8) | SGT_SOURCE_CFG_HW(768),
           SGT_SOURCE_CFG_MULT(8) | SGT_SOURCE_CFG_HW(768));
  refused({"MULT 0", true, SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(0), 0xF, SGT_SOURCE_CFG(2)});
  refused({"MULT 9", true, SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(9), 0xF, SGT_SOURCE_CFG(2)});
  refused({"HALF_WIDTH 769", true, SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(1) | SGT_SOURCE_CFG_HW(769), 0xF,
           SGT_SOURCE_CFG(2)});
  accepted("LATENCY 9600", SGT_LATENCY, 9600, 9600);
  refused({"LATENCY 9601", true, SGT_LATENCY, 9601, 0xF, SGT_LATENCY});
  accepted("LATENCY 192", SGT_LATENCY, 192, 192);
  refused({"LATENCY 191", true, SGT_LATENCY, 191, 0xF, SGT_LATENCY});
  accepted("SPACING 6", SGT_SPACING, 6, 6);
  refused({"SPACING 5", true, SGT_SPACING, 5, 0xF, SGT_SPACING});
  accepted("OFFSET +2457600", SGT_OFFSET(7), 2457600, 2457600);
  refused({"OFFSET +2457601", true, SGT_OFFSET(7), 2457601, 0xF, SGT_OFFSET(7)});
  refused({"OFFSET -2457601", true, SGT_OFFSET(7), static_cast<uint32_t>(-2457601) & 0xFFFFFFu, 0xF, SGT_OFFSET(7)});
  // addressing and strobes
  refused({"unmapped global", true, 0x01C, 1, 0xF, none});
  refused({"unmapped global read", false, 0x038, 0, 0xF, none});
  refused({"unmapped condition offset 0x18", true, SGT_COND_BASE(3) + 0x18, 1, 0xF, none});
  refused({"unmapped condition offset 0x1C read", false, SGT_COND_BASE(3) + 0x1C, 0, 0xF, none});
  refused({"unaligned", true, SGT_LATENCY + 1, 300, 0xF, SGT_LATENCY});
  refused({"unaligned read", false, SGT_SPACING + 2, 0, 0xF, none});
  refused({"partial strobes", true, SGT_LATENCY, 300, 0x7, SGT_LATENCY});
  refused({"partial strobes", true, SGT_PRESCALE(1), 5, 0x1, SGT_PRESCALE(1)});
  refused({"read-only ID", true, SGT_ID, 0, 0xF, SGT_ID});
  refused({"read-only counter", true, SGT_STROBES, 5, 0xF, SGT_STROBES});
  refused({"read-only source status", true, SGT_SOURCE_STATUS(1), 5, 0xF, SGT_SOURCE_STATUS(1)});
  // static settings while the run is active
  accepted("PRESET_LO while stopped", SGT_PRESET_LO, 0x1234, 0x1234);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN);
  refused({"PRESET_LO while running", true, SGT_PRESET_LO, 0x999, 0xF, SGT_PRESET_LO});
  refused({"PRESET_HI while running", true, SGT_PRESET_HI, 0x9, 0xF, SGT_PRESET_HI});
  refused({"REF_SOURCE while running", true, SGT_REF_SOURCE, 3, 0xF, SGT_REF_SOURCE});
  refused({"ARRIVAL_WINDOW while running", true, SGT_ARRIVAL_WINDOW, 1000, 0xF, SGT_ARRIVAL_WINDOW});
  refused({"LINK_TIMEOUT while running", true, SGT_LINK_TIMEOUT, 1000, 0xF, SGT_LINK_TIMEOUT});
  refused({"OFFSET while running", true, SGT_OFFSET(9), 1000, 0xF, SGT_OFFSET(9)});
  accepted("decision setting while running", SGT_SPACING, 12, 12);
  bench.write(SGT_CONTROL, 0);
  accepted("REF_SOURCE while stopped", SGT_REF_SOURCE, 3, 3);
  if (bench.read(SGT_COMMAND) != 0) bench.fail(bench.stimulus, "COMMAND reads 0", "nonzero");
  if (bench.read(SGT_ID) != SGT_ID_VALUE) bench.fail(bench.stimulus, "ID " + hex(SGT_ID_VALUE), "other");
  uint32_t build = bench.read(SGT_BUILD);
  if ((build & SGT_BUILD_SOURCES_MASK) != 16 || (build & SGT_BUILD_LOCAL))
    bench.fail(bench.stimulus, "BUILD with 16 sources, Central", hex(build));
  bench.pass();
}

// Every range limit on both sides, the edges of the counter blocks, and a COMMIT while running that waits
// for a spill start and leaves L unchanged at the strobes.
void test_apb_limits(Bench& bench) {
  bench.reset();
  bench.stimulus = "APB range limits and counter addresses, run stopped";
  auto expect_access = [&](const std::string& what, bool write, uint32_t addr, uint32_t data, bool error) {
    ApbResult result = bench.apb(write, addr, data);
    if (result.error != error)
      bench.fail(what + ": " + (write ? "write " + hex(addr) + " = " + hex(data) : "read " + hex(addr)),
                 error ? "PSLVERR" : "no PSLVERR", error ? "no PSLVERR" : "PSLVERR");
  };
  auto accepted = [&](const std::string& what, uint32_t addr, uint32_t data, uint32_t field) {
    expect_access(what, true, addr, data, false);
    const uint32_t value = bench.read(addr) & field;
    if (value != (data & field)) bench.fail(what + ": read back " + hex(addr), hex(data & field), hex(value));
  };
  auto refused = [&](const std::string& what, uint32_t addr, uint32_t data) {
    const uint32_t before = bench.read(addr);
    expect_access(what, true, addr, data, true);
    const uint32_t after = bench.read(addr);
    if (after != before)
      bench.fail(what + ": refused write " + hex(addr) + " = " + hex(data), "unchanged at " + hex(before), hex(after));
  };
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t offset_field = 0xFFFFFFu;
  auto offset_word = [](int64_t offset) { return static_cast<uint32_t>(offset) & 0xFFFFFFu; };
  auto source_cfg = [](uint32_t mult, uint32_t half_width) {
    return SGT_SOURCE_CFG_ENABLE | SGT_SOURCE_CFG_MULT(mult) | SGT_SOURCE_CFG_HW(half_width);
  };

  // RANGE LIMITS
  accepted("OFFSET -2457600", SGT_OFFSET(5), offset_word(-2457600), offset_field);
  refused("OFFSET -2457601", SGT_OFFSET(5), offset_word(-2457601));
  accepted("OFFSET +2457600", SGT_OFFSET(5), offset_word(2457600), offset_field);
  refused("OFFSET +2457601", SGT_OFFSET(5), offset_word(2457601));
  accepted("HALF_WIDTH 768", SGT_SOURCE_CFG(11), source_cfg(2, 768), all);
  refused("HALF_WIDTH 769", SGT_SOURCE_CFG(11), source_cfg(2, 769));
  accepted("MULT 8", SGT_SOURCE_CFG(11), source_cfg(8, 100), all);
  refused("MULT 9", SGT_SOURCE_CFG(11), source_cfg(9, 100));
  accepted("MULT 1", SGT_SOURCE_CFG(11), source_cfg(1, 100), all);
  refused("MULT 0", SGT_SOURCE_CFG(11), source_cfg(0, 100));
  accepted("LATENCY 192", SGT_LATENCY, 192, all);
  refused("LATENCY 191", SGT_LATENCY, 191);
  accepted("LATENCY 9600", SGT_LATENCY, 9600, all);
  refused("LATENCY 9601", SGT_LATENCY, 9601);
  accepted("SPACING 6", SGT_SPACING, 6, all);
  refused("SPACING 5", SGT_SPACING, 5);
  accepted("SPACING 255", SGT_SPACING, 255, all);
  accepted("LATE_TIMEOUT 192", SGT_LATE_TIMEOUT(13), 192, all);
  refused("LATE_TIMEOUT 191", SGT_LATE_TIMEOUT(13), 191);
  accepted("REF_SOURCE 15", SGT_REF_SOURCE, 15, all);
  refused("REF_SOURCE 16", SGT_REF_SOURCE, 16);
  accepted("RECORD_MARKS high 8192", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8192) | SGT_RECORD_MARKS_LOW(4096), all);
  refused("RECORD_MARKS high 8193", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8193) | SGT_RECORD_MARKS_LOW(4096));
  accepted("RECORD_MARKS low 8192", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8192) | SGT_RECORD_MARKS_LOW(8192), all);
  refused("RECORD_MARKS low 8193", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8192) | SGT_RECORD_MARKS_LOW(8193));

  // COUNTER BLOCK EDGES
  for (int c = 0; c < kConditions; ++c)
    for (uint32_t k = 0; k < 16; ++k)
      expect_access("condition " + std::to_string(c) + " counter " + std::to_string(k), false,
                    SGT_COND_RAW(c) + 4 * k, 0, k >= 14);
  for (uint32_t addr = SGT_REFERENCES; addr < SGT_REFERENCES + 0x50; addr += 4)
    expect_access("outcome counter", false, addr, 0, addr == SGT_DEAD(sched::kNumCauses) || addr == SGT_RECORDS + 4);
  for (int s = 0; s < kSources; ++s)
    for (uint32_t k = 0; k < 16; ++k)
      expect_access("source " + std::to_string(s) + " counter " + std::to_string(k), false, SGT_SRC_COUNTER(s, k), 0,
                    k > SGT_SRC_DISCARD);

  // COMMIT WHILE RUNNING
  TrafficOptions options;
  options.latency = 192;
  const uint32_t next_latency = 1000;
  Settings set = traffic_start(bench, options);
  const int ref = set.ref_source;
  auto expect_pending = [&](const std::string& when, bool pending) {
    const uint32_t status = bench.read(SGT_STATUS);
    if (((status & SGT_STATUS_COMMIT_PENDING) != 0) != pending)
      bench.fail(bench.stimulus + ", " + when, std::string("STATUS.commit_pending ") + (pending ? "1" : "0"),
                 "STATUS " + hex(status));
  };
  expect_pending("run active after a COMMIT while stopped", false);
  bench.run(20000);
  expect_pending("run active, no COMMIT since the one while stopped", false);
  bench.write(SGT_LATENCY, next_latency);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  const uint64_t commit_cycle = bench.cycle;
  bench.stimulus += ", LATENCY " + std::to_string(next_latency) + " and COMMIT while running at now " + hex(bench.now);
  for (int k = 0; k < 10; ++k) {
    expect_pending(std::to_string(k * 1500) + " cycles after the COMMIT, no spill start", true);
    bench.run(1500);
  }
  if (bench.read(SGT_LATENCY) != next_latency)
    bench.fail(bench.stimulus, "LATENCY reads the shadow value " + std::to_string(next_latency), "other");
  size_t held = 0;
  for (const StrobeSeen& strobe : bench.strobes_) held += strobe.cycle > commit_cycle + 200;
  if (held == 0) bench.fail(bench.stimulus, "strobes while the commit is pending", "none");

  // COMMIT WHILE STOPPED
  bench.phy[ref]->config().rate = 0;
  bench.run(1000);
  bench.write(SGT_CONTROL, 0);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  expect_pending("COMMIT while stopped", false);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.set_latency_phase(bench.now << 8, next_latency);
  const uint64_t apply_cycle = bench.cycle;
  bench.stimulus += ", RUN cleared and COMMIT at now " + hex(bench.now);
  expect_pending("run active again after a COMMIT while stopped", false);
  bench.phy[ref]->config().rate = kRate10MHz;
  bench.run(15000);
  size_t applied = 0;
  for (const StrobeSeen& strobe : bench.strobes_) applied += strobe.cycle > apply_cycle + next_latency;
  if (applied == 0) bench.fail(bench.stimulus, "strobes after the applied commit", "none");
  std::printf("strobes while the commit was pending %zu, after it applied %zu\n", held, applied);
  traffic_check(bench, true);
  bench.pass();
}

constexpr uint32_t kEightLatency = 500;
constexpr uint32_t kEightHalfWidth = 300;
constexpr uint64_t kEightReferenceLead = 2;
constexpr uint64_t kEight = 8;

// Sources 0 (reference) and 1 with HALF_WIDTH 300, L 500 and one accept-all condition. The reference source
// sends 2 cycles ahead and source 1 up to other_lead cycles ahead, and a heartbeat follows the idle cycles
// given (0 keeps the script's limit).
void eight_start(Bench& bench, uint64_t preset, unsigned reference_idle, uint64_t other_lead, unsigned other_idle,
                 const std::string& stimulus) {
  Settings set;
  set.preset = preset;
  set.latency = kEightLatency;
  set.link_timeout = 0xFFFFFF;
  for (int s = 0; s < 2; ++s) {
    set.enable[s] = true;
    set.half_width[s] = kEightHalfWidth;
  }
  set.cond[0].enable = true;
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.make_script(0);
  bench.make_script(1);
  bench.script[0]->set_lead(kEightReferenceLead);
  bench.script[0]->set_idle_limit(reference_idle);
  bench.script[1]->set_lead(other_lead);
  if (other_idle != 0) bench.script[1]->set_idle_limit(other_idle);
  bench.stimulus = stimulus;
  bench.run_start(set.preset);
  bench.start_sources();
  bench.script[0]->start_now();
  bench.script[1]->start_now();
}

// Every reference with exactly eight of source 1 in range counted, with none left open or truncated by its
// start range
void expect_eights_clear(Bench& bench, uint64_t eights, const std::string& start_range) {
  const Run& run = bench.runs_.back();
  if (run.eight_in_range != eights || run.eight_either != 0 || run.eight_truncated != 0)
    bench.fail(bench.stimulus,
               std::to_string(eights) + " references with exactly eight of source 1 in range, each with the start "
                                        "range " + start_range,
               std::to_string(run.eight_in_range) + " with eight, " + std::to_string(run.eight_either) +
                   " left open and " + std::to_string(run.eight_truncated) + " truncated by the start range");
}

// References of source 0 alone in their frames, each covered only by a heartbeat frame 32 idle cycles later.
// Source 1 sends n primitives of each window (n from 1 to 9, eight in half the references) in one frame that
// covers it, and the frame with the next window's primitives commits before the reference can start, so
// with exactly eight the start range lies after the covering frame and the truncated bit is clear.
void test_truncated_eight_commit(Bench& bench) {
  constexpr uint64_t kPeriod = 48;
  constexpr uint64_t kOtherLead = 30;
  constexpr uint64_t kOtherRelease = 28;  // cycles before the reference's coarse time
  constexpr unsigned kHeartbeatIdle = 32;
  constexpr int kReferences = 200;
  eight_start(bench, 0x160000, kHeartbeatIdle, kOtherLead, 0,
              "sources 0 (reference) and 1, HALF_WIDTH 300, L 500; every 48 cycles a reference at T sent 2 "
              "cycles ahead alone in its frame and covered by a heartbeat frame 32 idle cycles later; source 1 "
              "sends n primitives at T - 250 + 50 i (n from 1 to 9) in one frame 28 cycles before T, so that its frame "
              "for the next reference commits before T can start");

  const uint64_t first = bench.now + 100;
  uint64_t eights = 0;
  for (int k = 0; k < kReferences; ++k) {
    const uint64_t coarse = first + kPeriod * static_cast<uint64_t>(k);
    const uint64_t t = (coarse << 8) + draw(bench.rng, kFine);
    const uint64_t n = draw(bench.rng, 2) ? kEight : 1 + draw(bench.rng, 9);
    eights += n == kEight;
    bench.script[0]->add(t, static_cast<uint16_t>(k));
    bench.script[1]->hold(coarse - 1, coarse - kOtherRelease);
    for (uint64_t i = 0; i < n; ++i) bench.script[1]->add(t - 250 + 50 * i, static_cast<uint16_t>(i));
  }
  bench.run(kPeriod * kReferences + 200);
  directed_check(bench);
  expect_eights_clear(bench, eights, "after its covering frame");
  bench.pass();
}

// References of source 0 alone in their frames, covered by a heartbeat frame 4 idle cycles later. Within 12
// cycles of each, source 1 sends one frame that covers it, with none to three primitives just below the window,
// eight in it and one to five just beyond it. The eight are in the covering frame, so the start range lies at
// or after the start that frame allows and the truncated bit is clear.
void test_truncated_eight_beyond(Bench& bench) {
  constexpr uint64_t kPeriod = 40;
  constexpr uint64_t kOtherLead = 20;
  constexpr uint64_t kSpread = 12;  // cycles between the reference's frame and source 1's, either way
  constexpr int kReferences = 150;
  eight_start(bench, 0x160000 + (draw(bench.rng, 1u << 12) << 8), 4, kOtherLead, 32,
              "sources 0 (reference) and 1, HALF_WIDTH 300, L 500, one accept-all condition; every 40 cycles a "
              "reference at T with fine phase 0x80 sent 2 cycles ahead alone in its frame; from 12 cycles before "
              "to 12 cycles after it source 1 sends one frame with 0 to 3 primitives at T - 301 - 7 k, 8 at "
              "T - 250 + 70 i and 1 to 5 at T + 301 + 30 j, whose watermark passes T + 300");

  const uint64_t first = bench.now + 100;
  for (int k = 0; k < kReferences; ++k) {
    const uint64_t coarse = first + kPeriod * static_cast<uint64_t>(k);
    const uint64_t t = (coarse << 8) + 0x80;
    const uint64_t below = draw(bench.rng, 4);
    const uint64_t beyond = 1 + draw(bench.rng, std::min<uint64_t>(5, 6 - below));
    bench.script[0]->add(t, static_cast<uint16_t>(k));
    const uint64_t release = coarse - kEightReferenceLead - kSpread + draw(bench.rng, 2 * kSpread + 1);
    bench.script[1]->hold(coarse - 1, release);
    std::vector<uint64_t> times;
    for (uint64_t i = 0; i < below; ++i) times.push_back(t - 301 - 7 * i);
    for (uint64_t i = 0; i < kEight; ++i) times.push_back(t - 250 + 70 * i);
    for (uint64_t j = 0; j < beyond; ++j) times.push_back(t + 301 + 30 * j);
    std::sort(times.begin(), times.end());
    for (size_t i = 0; i < times.size(); ++i) bench.script[1]->add(times[i], static_cast<uint16_t>(i));
  }
  bench.run(kPeriod * kReferences + 200);
  directed_check(bench);
  expect_eights_clear(bench, kReferences, "at or after the start its covering frame allows");
  bench.pass();
}

// Two scripted sources; the second is moved against the first in fine steps and the coincidence rate measured.
// With +shard=K/N the run covers the Kth of N ranges of steps and checks the plateau, the outside and the
// edges on its own steps. It measures the step before its range too, so that every edge between two
// neighbouring steps falls in exactly one shard. Reference times take every fine phase, and the gap of 3
// cycles between pairs takes them through every cycle of a compare block.
void test_efficiency(Bench& bench) {
  const uint32_t hw = 16;
  const int span = 2 * static_cast<int>(2 * hw + 1);
  const unsigned pairs = 1000;
  const unsigned gap = 3;
  const sgt_tb::Shard shard = sgt_tb::shard_arg(bench.top->contextp());
  if (!shard.valid) bench.fail("efficiency sweep", "+shard=K/N with K below N", "malformed +shard");
  const size_t steps = static_cast<size_t>(2 * span + 1);
  const size_t first = shard.first(steps);
  const size_t last = shard.last(steps);
  const size_t measured_first = first == 0 ? 0 : first - 1;
  Settings set;
  set.preset = 0x40000000;
  set.ref_source = 0;
  set.latency = 192;
  set.link_timeout = 16000;
  for (int s = 0; s < 2; ++s) {
    set.enable[s] = true;
    set.half_width[s] = hw;
  }
  set.cond[0].enable = true;
  set.set_code(0, SGT_FLAG_PRESENCE(1), SGT_CODE_REQUIRE);
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.make_script(0);
  bench.make_script(1);
  const int dt_first = static_cast<int>(measured_first) - span;
  const int dt_last = static_cast<int>(last) - 1 - span;
  bench.stimulus = "two sources, half-width 16 fine steps, 1000 pairs per step of dt at any fine phase, dt from " +
                   std::to_string(dt_first) + " to " + std::to_string(dt_last);
  bench.run_start(set.preset);
  bench.start_sources();
  bench.run(100);
  uint32_t raw_before = 0;
  uint32_t refs_before = 0;
  uint64_t model_before = 0;
  std::vector<std::pair<int, double>> curve;
  std::vector<BlockCrossings> crossings;
  for (int dt = dt_first; dt <= dt_last; ++dt) {
    uint64_t base = bench.now + 40;
    BlockCrossings crossing;
    for (unsigned k = 0; k < pairs; ++k) {
      uint64_t t = ((base + gap * k) << 8) + draw(bench.rng, kFine);
      crossing.add(t, dt, hw);
      bench.script[0]->add(t, static_cast<uint16_t>(k));
      bench.script[1]->add(t + static_cast<uint64_t>(static_cast<int64_t>(dt)), static_cast<uint16_t>(k));
    }
    bench.run(40 + gap * pairs + 400);
    uint32_t raw = bench.read(SGT_COND_RAW(0));
    uint32_t refs = bench.read(SGT_REFERENCES);
    uint64_t model = 0;
    for (const DecisionResult& result : bench.runs_.back().decision.decide(nullptr)) model += result.matched & 1u;
    uint32_t step_raw = raw - raw_before;
    uint32_t step_refs = refs - refs_before;
    if (step_refs != pairs)
      bench.fail(bench.stimulus + ", dt " + std::to_string(dt), std::to_string(pairs) + " references",
                 std::to_string(step_refs));
    if (step_raw != model - model_before)
      bench.fail(bench.stimulus + ", dt " + std::to_string(dt), std::to_string(model - model_before) + " coincidences",
                 std::to_string(step_raw));
    curve.push_back({dt, static_cast<double>(step_raw) / pairs});
    crossings.push_back(crossing);
    raw_before = raw;
    refs_before = refs;
    model_before = model;
  }

  // OWN STEPS
  // Point i of the curve is step measured_first + i; the shard judges the points of its own range.
  const size_t own = first - measured_first;
  double plateau = 1.0;
  double outside = 0.0;
  size_t plateau_steps = 0;
  int rise = 0;
  int fall = 0;
  for (size_t i = own; i < curve.size(); ++i) {
    const auto& point = curve[i];
    if (std::abs(point.first) <= static_cast<int>(hw)) {
      plateau = std::min(plateau, point.second);
      ++plateau_steps;
    } else {
      outside = std::max(outside, point.second);
    }
    if (point.second > 0.5 && rise == 0) rise = point.first;
    if (point.second > 0.5) fall = point.first;
  }
  std::printf("efficiency curve: dt from %d to %d fine steps (shard %s of the sweep from %d to %d), %zu in the window",
              curve[own].first, dt_last, shard.name().c_str(), -span, span, plateau_steps);
  if (shard.count == 1) std::printf(", 50%% points at %d and %d", rise, fall);
  std::printf("\n");
  for (size_t i = own; i < curve.size(); ++i)
    if (std::abs(std::abs(curve[i].first) - static_cast<int>(hw)) <= 2)
      std::printf("  dt %+4d  efficiency %.4f\n", curve[i].first, curve[i].second);

  // EDGES
  // A sharp edge lies between the last step below 0.001 and the first above 0.999. The window edges lie
  // between dt -hw - 1 and -hw and between hw and hw + 1, and each is counted by the shard that owns its
  // upper step.
  int edge = 0;
  int edges_owned = 0;
  for (size_t i = std::max<size_t>(own, 1); i < curve.size(); ++i) {
    bool step_up = curve[i - 1].second < 0.001 && curve[i].second > 0.999;
    bool step_down = curve[i - 1].second > 0.999 && curve[i].second < 0.001;
    if (step_up || step_down) ++edge;
    if (curve[i].first == -static_cast<int>(hw) || curve[i].first == static_cast<int>(hw) + 1) ++edges_owned;
  }
  const std::string range = shard.count == 1 ? "" : ", shard " + shard.name();

  // BLOCK CROSSINGS
  // Every step must have pairs that reach a neighbouring compare block, and the shard must find primitives
  // there both inside the window and past its edge where it has such steps.
  BlockCrossings crossed;
  size_t steps_uncrossed = 0;
  bool inside_steps = false;
  for (size_t i = own; i < curve.size(); ++i) {
    crossed += crossings[i];
    steps_uncrossed += crossings[i].pairs == 0;
    inside_steps = inside_steps || (curve[i].first != 0 && std::abs(curve[i].first) <= static_cast<int>(hw));
  }
  const bool beyond_steps = plateau_steps < curve.size() - own;
  bench.figure("pairs reaching a neighbouring compare block" + range, static_cast<double>(crossed.pairs), "> 0");
  bench.figure("steps without such a pair" + range, static_cast<double>(steps_uncrossed), "0");
  if (inside_steps)
    bench.figure("primitives in the window in a neighbouring block" + range, static_cast<double>(crossed.inside),
                 "> 0");
  if (beyond_steps)
    bench.figure("primitives past the window edge in the neighbouring block it reaches" + range,
                 static_cast<double>(crossed.beyond), "> 0");
  if (steps_uncrossed != 0 || (inside_steps && crossed.inside == 0) || (beyond_steps && crossed.beyond == 0))
    bench.fail(bench.stimulus, "pairs across a compare block in every step, inside the window and past its edge",
               std::to_string(steps_uncrossed) + " steps without one, " + std::to_string(crossed.inside) +
                   " inside, " + std::to_string(crossed.beyond) + " past the edge");

  if (plateau_steps > 0) bench.figure("plateau efficiency" + range, plateau, "> 0.999");
  if (beyond_steps) bench.figure("efficiency outside the window" + range, outside, "< 0.001");
  bench.figure("window edges no wider than one fine step" + range, edge, std::to_string(edges_owned));
  if (plateau <= 0.999 || outside >= 0.001 || edge != edges_owned)
    bench.fail(bench.stimulus, "plateau > 0.999 and " + std::to_string(edges_owned) + " edges of one fine step",
               "plateau " + std::to_string(plateau) + ", outside " + std::to_string(outside) + ", sharp edges " +
                   std::to_string(edge));
  bench.pass();
}

const TestRegistrar kBaseTests({
    {"latency_192", test_latency_192},
    {"gate_latency_192", test_gate_latency_192},
    {"latency_9600", test_latency_9600},
    {"latency_9600_arrival", test_latency_9600_arrival},
    {"bursts", test_bursts},
    {"bursts_late", test_bursts_late},
    {"bursts_9600", test_bursts_9600},
    {"bursts_equal", test_bursts_equal},
    {"bursts_equal_late", test_bursts_equal_late},
    {"bursts_link_rate", test_bursts_link_rate},
    {"bursts_apart", test_bursts_apart},
    {"bursts_accept_all", test_bursts_accept_all},
    {"bursts_accept_all_9600", test_bursts_accept_all_9600},
    {"capture_full", test_capture_full},
    {"inhibit", test_inhibit},
    {"min_latency", test_min_latency},
    {"record_close", test_record_close},
    {"counters", test_counters},
    {"accept_all_free", test_accept_all_free},
    {"accept_all_choke", test_accept_all_choke},
    {"latency_change", test_latency_change},
    {"run_start", test_run_start},
    {"run_start_release", test_run_start_release},
    {"run_start_open", test_run_start_open},
    {"run_start_range", test_run_start_range},
    {"reset", test_reset},
    {"apb", test_apb},
    {"apb_limits", test_apb_limits},
    {"efficiency", test_efficiency},
    {"truncated_eight_commit", test_truncated_eight_commit},
    {"truncated_eight_beyond", test_truncated_eight_beyond},
});

}  // namespace
}  // namespace sgt_top
