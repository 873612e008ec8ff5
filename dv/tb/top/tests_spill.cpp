// Link-failure, spill-boundary, statistics-bank and late-source efficiency tests of the sgt_central bench.
#include "top_bench.h"

namespace sgt_top {
namespace {

constexpr uint32_t kLinkFailLateTimeout = 400;
constexpr uint32_t kLinkFailLinkTimeout = 2000;
constexpr unsigned kDeathCycles = 3000;     // longer than the link and late timeouts
constexpr unsigned kShortSilenceMax = 200;  // shorter than the late timeout less the watermark lag
constexpr uint64_t kQuietBefore = 400;      // cycles without references before a source returns
constexpr uint64_t kQuietAfter = 900;       // and after
constexpr uint64_t kRejoinGuard = 300;      // cycles around a rejoin that must hold no reference

enum class Fault { kCrc, kCrcPayload, kSequence, kDrop, kSilence };

const char* fault_name(Fault fault) {
  switch (fault) {
    case Fault::kCrc: return "crc";
    case Fault::kCrcPayload: return "crc payload";
    case Fault::kSequence: return "sequence gap";
    case Fault::kDrop: return "dropped frame";
    case Fault::kSilence: return "silence";
  }
  return "?";
}

// A span of cycles (from the traffic start) in which a source takes no random fault
struct Busy {
  int source;
  uint64_t from;
  uint64_t to;
};

// No reference may lie near a rejoin, so that the model's rejoin boundary decides every reference.
void check_rejoin_quiet(Bench& bench) {
  const Run& run = bench.runs_.back();
  const auto& refs = run.committed[run.settings.ref_source];
  for (const Bench::RejoinSeen& rejoin : bench.rejoins_seen) {
    const uint64_t low = sgt_model::decision_time_add(rejoin.first_commit, -static_cast<int64_t>(kRejoinGuard * kFine));
    const uint64_t high = sgt_model::decision_time_add(rejoin.boundary, static_cast<int64_t>(kRejoinGuard * kFine));
    for (const record::Prim& prim : refs)
      if (tdiff(prim.time, low) >= 0 && tdiff(prim.time, high) <= 0)
        bench.fail(bench.stimulus + ", rejoin of source " + std::to_string(rejoin.source) + " between " + hex(low) +
                       " and " + hex(high),
                   "a stimulus with no reference near a rejoin", "reference at " + hex(prim.time));
  }
}

// Sixteen sources at 10 MHz with random link faults, one source dying and returning, and the reference
// source dying and returning.
void linkfail_run(Bench& bench, uint32_t latency) {
  TrafficOptions options;
  options.latency = latency;
  options.cycles = 100000;
  options.tweak = [](Settings& set) {
    set.link_timeout = kLinkFailLinkTimeout;
    set.late_timeout.fill(kLinkFailLateTimeout);
  };
  const Settings set = traffic_start(bench, options);
  bench.predict_late = true;
  bench.follow_rejoins = true;
  const int ref = set.ref_source;
  const int dying = (ref + 1 + static_cast<int>(draw(bench.rng, kSources - 1))) % kSources;
  const uint64_t start = bench.cycle;
  const uint64_t dying_at = 25000 + draw(bench.rng, 5000);
  const uint64_t ref_dying_at = 60000 + draw(bench.rng, 5000);
  std::vector<Busy> busy = {{dying, dying_at - 500, dying_at + kDeathCycles + 2000},
                            {ref, dying_at + kLinkFailLinkTimeout - 2 * kQuietBefore, dying_at + kDeathCycles + 2 * kQuietAfter},
                            {ref, ref_dying_at - 500, ref_dying_at + kDeathCycles + 2 * kQuietAfter}};
  std::ostringstream text;
  text << bench.stimulus << ", LATE_TIMEOUT " << kLinkFailLateTimeout << ", LINK_TIMEOUT " << kLinkFailLinkTimeout
       << ", source " << dying << " silent " << kDeathCycles << " cycles from cycle " << dying_at
       << ", reference source silent " << kDeathCycles << " cycles from cycle " << ref_dying_at;

  std::array<std::array<uint64_t, 5>, kSources> injected{};
  auto is_busy = [&](int s, uint64_t at) {
    for (const Busy& span : busy)
      if (span.source == s && at >= span.from && at < span.to) return true;
    return false;
  };
  auto run_to = [&](uint64_t at) {
    while (bench.cycle - start < at) {
      const uint64_t next = std::min<uint64_t>(at, bench.cycle - start + 300 + draw(bench.rng, 300));
      bench.run(next - (bench.cycle - start));
      if (bench.cycle - start >= at) break;
      const int s = static_cast<int>(draw(bench.rng, kSources));
      if (is_busy(s, bench.cycle - start)) continue;
      const Fault fault = static_cast<Fault>(draw(bench.rng, 5));
      switch (fault) {
        case Fault::kCrc: bench.phy[s]->inject(sgt_model::front::PhyFault::Crc); break;
        case Fault::kCrcPayload: bench.phy[s]->inject(sgt_model::front::PhyFault::CrcPayload); break;
        case Fault::kSequence: bench.phy[s]->inject(sgt_model::front::PhyFault::SeqSkip); break;
        case Fault::kDrop: bench.drop_frame(s); break;
        case Fault::kSilence:
          bench.phy[s]->silence(50 + static_cast<unsigned>(draw(bench.rng, kShortSilenceMax - 50)));
          break;
      }
      injected[s][static_cast<int>(fault)]++;
    }
  };

  // Source dying mid-run and returning while the reference source is quiet; the reference source is quiet
  // around its link-down declaration as well, which opens a gap
  run_to(dying_at);
  bench.phy[dying]->silence(kDeathCycles);
  run_to(dying_at + kLinkFailLinkTimeout - kQuietBefore);
  bench.phy[ref]->config().rate = 0;
  run_to(dying_at + kLinkFailLinkTimeout + kQuietBefore / 2);
  bench.phy[ref]->config().rate = kRate10MHz;
  run_to(dying_at + kDeathCycles - kQuietBefore);
  bench.phy[ref]->config().rate = 0;
  run_to(dying_at + kDeathCycles + kQuietAfter);
  bench.phy[ref]->config().rate = kRate10MHz;

  // Reference source dying and returning with heartbeats only at first
  run_to(ref_dying_at);
  bench.phy[ref]->silence(kDeathCycles);
  run_to(ref_dying_at + kDeathCycles - kQuietBefore);
  bench.phy[ref]->config().rate = 0;
  run_to(ref_dying_at + kDeathCycles + kQuietAfter);
  bench.phy[ref]->config().rate = kRate10MHz;
  run_to(options.cycles);

  uint64_t faults = 0;
  text << ", random faults (crc/crc payload/sequence/drop/silence):";
  for (int s = 0; s < kSources; ++s) {
    text << " " << s << ":";
    for (int k = 0; k < 5; ++k) {
      text << (k ? "/" : "") << injected[s][k];
      faults += injected[s][k];
    }
  }
  bench.stimulus = text.str();
  traffic_check(bench, true);
  check_rejoin_quiet(bench);

  // The stimulus must reach what the test is for
  const Run& run = bench.runs_.back();
  uint64_t late_refs = 0;
  uint64_t incomplete_refs = 0;
  uint64_t late_strobes = 0;
  for (const DecisionResult& result : run.decision.decide(nullptr)) {
    late_refs += result.late != 0;
    incomplete_refs += result.incomplete != 0;
  }
  for (const auto& expected : bench.expected_) late_strobes += expected.fields.late != 0;
  const size_t dying_episodes = run.decision.late_episodes(dying).size();
  const size_t ref_episodes = run.decision.late_episodes(ref).size();
  bench.figure("references seeing a late source (model)", static_cast<double>(late_refs), "> 0");
  bench.figure("strobes whose record carries a late mask", static_cast<double>(late_strobes), "> 0");
  bench.figure("references with an incomplete window (model)", static_cast<double>(incomplete_refs), "> 0");
  bench.figure("dead late (model, matched by the design)", static_cast<double>(bench.dead_[sched::kLate]),
               latency < 1000 ? "as the model" : "0");
  bench.figure("candidates whose cause of death the stimulus leaves open", static_cast<double>(bench.open_causes_.size()),
               "few");
  bench.figure("random link faults injected", static_cast<double>(faults), "> 0");
  if (late_refs == 0 || late_strobes == 0 || incomplete_refs == 0 || dying_episodes != 1 || ref_episodes != 1 ||
      bench.rejoins_seen.size() != 2)
    bench.fail(bench.stimulus,
               "references seeing a late source with strobes, incomplete windows, one late declaration and rejoin of "
               "source " + std::to_string(dying) + " and of the reference source",
               std::to_string(late_refs) + " late, " + std::to_string(late_strobes) + " late strobes, " +
                   std::to_string(incomplete_refs) + " incomplete, " + std::to_string(dying_episodes) + " and " +
                   std::to_string(ref_episodes) + " declarations, " + std::to_string(bench.rejoins_seen.size()) +
                   " rejoins");
  if (latency >= 1000 && bench.dead_[sched::kLate] != 0)
    bench.fail(bench.stimulus, "no late outcome at L = " + std::to_string(latency),
               std::to_string(bench.dead_[sched::kLate]) + " in the model");
  bench.pass();
}

void test_linkfail_192(Bench& bench) { linkfail_run(bench, 192); }
void test_linkfail_9600(Bench& bench) { linkfail_run(bench, 9600); }

const TestRegistrar kSpillTests({
    {"linkfail_192", test_linkfail_192},
    {"linkfail_9600", test_linkfail_9600},
});

}  // namespace
}  // namespace sgt_top
