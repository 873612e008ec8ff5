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

// No reference may lie near a rejoin, so that the model's rejoin boundary decides every reference. A test
// may leave out the reference source's own rejoins when the model's frontier bounds decide its references.
void check_rejoin_quiet(Bench& bench, int except = -1) {
  const Run& run = bench.runs_.back();
  const auto& refs = run.committed[run.settings.ref_source];
  for (const Bench::RejoinSeen& rejoin : bench.rejoins_seen) {
    if (rejoin.source == except) continue;
    const uint64_t low = sgt_model::decision_time_add(rejoin.first_commit, -static_cast<int64_t>(kRejoinGuard * kFine));
    const uint64_t high = sgt_model::decision_time_add(rejoin.boundary, static_cast<int64_t>(kRejoinGuard * kFine));
    for (const record::Prim& prim : refs)
      if (tdiff(prim.time, low) >= 0 && tdiff(prim.time, high) <= 0)
        bench.fail(bench.stimulus + ", rejoin of source " + std::to_string(rejoin.source) + " between " + hex(low) +
                       " and " + hex(high),
                   "a stimulus with no reference near a rejoin", "reference at " + hex(prim.time));
  }
}

// SPILL BOUNDARY

constexpr unsigned kSpillPulse = 3;          // cycles a spill input is held high
constexpr uint64_t kBoundaryQuiet = 300;     // cycles without references on either side of a spill start
constexpr uint64_t kSwitchAllowance = 2000;  // cycles from a spill start to the end of a pending commit

uint32_t status_of(Bench& bench) { return bench.read(SGT_STATUS); }

void expect_status(Bench& bench, const std::string& when, uint32_t mask, uint32_t want) {
  const uint32_t status = status_of(bench);
  if ((status & mask) != want)
    bench.fail(bench.stimulus + ", " + when, "STATUS & " + hex(mask) + " = " + hex(want), "STATUS " + hex(status));
}

// Spill start on the input; returns the time from which a commit pending at it applies.
uint64_t spill_start(Bench& bench) {
  bench.spill_pulse(true, kSpillPulse);
  const uint64_t boundary = ((bench.now + kSpillSeen) << 8) & kTimeMask;
  bench.run(kSpillPulse + 8);
  expect_status(bench, "spill start", SGT_STATUS_SPILL, SGT_STATUS_SPILL);
  return boundary;
}

// Spill start on the input with a commit pending; the staged set and the new L apply from the returned B.
uint64_t spill_start_commit(Bench& bench, uint32_t latency) {
  bench.spill_pulse(true, kSpillPulse);
  const uint64_t boundary = ((bench.now + kSpillSeen) << 8) & kTimeMask;
  bench.apply_decision(boundary);
  bench.set_latency_phase(boundary, latency);
  return boundary;
}

void spill_stop(Bench& bench) {
  bench.spill_pulse(false, kSpillPulse);
  bench.run(kSpillPulse + 8);
  expect_status(bench, "spill stop", SGT_STATUS_SPILL, 0);
}

struct ReadyWatch {
  uint64_t end_cycle = 0;       // spill end inside the block
  uint64_t last_not_ready = 0;  // start cycle of the last poll that read the flag clear
  uint64_t first_ready = 0;     // end cycle of the first poll that read it set
};

constexpr uint64_t kReadyPoll = 16;  // cycles between STATUS polls for the bank ready flag

// Spill stop with no primitive on any link for L + kBoundaryQuiet cycles before it and kBoundaryQuiet after it,
// so that no reference, link event, strobe or record lies near the epoch end. STATUS is polled from the stop
// until the bank is ready.
ReadyWatch poll_ready(Bench& bench, uint64_t resume, uint64_t limit);

ReadyWatch spill_stop_quiet(Bench& bench, uint32_t latency, uint64_t limit = 6000) {
  bench.set_rate(0, 0);
  bench.run(latency + kBoundaryQuiet);
  spill_stop(bench);
  return poll_ready(bench, bench.cycle + kBoundaryQuiet, limit);
}

// Polls STATUS from the spill end until the bank is ready; the links resume their primitives at resume.
ReadyWatch poll_ready(Bench& bench, uint64_t resume, uint64_t limit) {
  ReadyWatch watch;
  watch.end_cycle = bench.runs_.back().epochs.end_cycle(bench.runs_.back().epochs.count() - 2);
  const uint64_t give_up = bench.cycle + limit;
  while (watch.first_ready == 0 && bench.cycle < give_up) {
    const uint64_t before = bench.cycle;
    if (status_of(bench) & SGT_STATUS_BANK_READY)
      watch.first_ready = bench.cycle;
    else
      watch.last_not_ready = before;
    if (bench.cycle >= resume) bench.set_rate(kRate10MHz, 0);
    if (watch.first_ready == 0) bench.run(kReadyPoll);
  }
  if (bench.cycle < resume) bench.run(resume - bench.cycle);
  bench.set_rate(kRate10MHz, 0);
  if (watch.first_ready == 0)
    bench.fail(bench.stimulus, "bank ready within " + std::to_string(limit) + " cycles of the spill end", "not ready");
  return watch;
}

// STATISTICS EPOCHS

using sgt_model::stats::CounterImage;
using sgt_model::stats::kBankOffset;

std::map<uint32_t, uint32_t> read_counters(Bench& bench, uint32_t offset) {
  std::map<uint32_t, uint32_t> values;
  for (uint32_t addr : counter_addresses()) values[addr] = bench.read(addr + offset);
  return values;
}

constexpr uint64_t kCollectionMargin = 4;  // cycles an outcome must keep from the end of its bank's collection

// Counters of one statistics epoch of a run, from the outcomes of the run's check, which must be the last one,
// and the link models. Events of an ended run count up to the first cycle of the next run.
CounterImage epoch_image(Bench& bench, size_t epoch, size_t index) {
  const Run& run = bench.runs_[index];
  const auto& epochs = run.epochs;
  const uint64_t run_end = index + 1 < bench.runs_.size() ? bench.runs_[index + 1].start_cycle : ~0ULL;
  const uint64_t collection_end = epochs.collection_end(epoch, run.end_cycle);
  CounterImage image;
  const LinkErr codes[] = {LinkErr::Crc, LinkErr::Malformed, LinkErr::Order, LinkErr::Range,
                           LinkErr::Overflow, LinkErr::Sequence, LinkErr::Down};
  const unsigned counters[] = {SGT_SRC_CRC, SGT_SRC_MALFORMED, SGT_SRC_ORDER, SGT_SRC_RANGE,
                               SGT_SRC_OVERFLOW, SGT_SRC_SEQUENCE, SGT_SRC_LINK_DOWN};

  // Outcomes by the epoch of the reference, up to the end of the bank's collection. A reference whose epoch is
  // open may or may not count in the epoch.
  for (const Bench::OutcomeEntry& entry : bench.outcome_log_) {
    if (!entry.epochs.holds(epoch)) continue;
    if (entry.undecided)
      bench.fail(bench.stimulus + ", epoch " + std::to_string(epoch) + " of run " + std::to_string(index),
                 "a stimulus whose outcomes the model decides",
                 "reference " + hex(entry.ref_time) + " left open at the run start");
    if (collection_end != ~0ULL && entry.outcome_cycle > collection_end + kCollectionMargin) continue;
    if (collection_end != ~0ULL && entry.outcome_latest + kCollectionMargin >= collection_end)
      bench.fail(bench.stimulus + ", epoch " + std::to_string(epoch) + " of run " + std::to_string(index),
                 "a stimulus whose outcomes lie clear of the latch at cycle " + std::to_string(collection_end) +
                     " that ends the collection of their bank",
                 "reference " + hex(entry.ref_time) + " with its outcome in cycles " +
                     std::to_string(entry.outcome_cycle) + " to " + std::to_string(entry.outcome_latest));
    const bool open = !entry.epochs.decided();
    auto count = [&](uint32_t address) {
      if (open)
        image.add_range(address, 0, 1);
      else
        image.add(address);
    };
    const uint16_t sharing = static_cast<uint16_t>(entry.matched & entry.accepted);
    count(SGT_REFERENCES);
    const uint32_t kinds[] = {SGT_NOMATCH, SGT_PRESCALED, SGT_ACCEPTED};
    if (entry.kind < 3)
      count(kinds[entry.kind]);
    else if (open)
      image.open({static_cast<uint16_t>(entry.open_causes ? entry.open_causes : 1u << entry.cause), -1, sharing});
    else
      image.add(SGT_DEAD(entry.cause));
    if (entry.open_causes != 0 && !open) image.open({entry.open_causes, entry.cause, sharing});
    for (int c = 0; c < kConditions; ++c) {
      if (!((entry.matched >> c) & 1u)) continue;
      count(SGT_COND_RAW(c));
      if (!((entry.accepted >> c) & 1u))
        count(SGT_COND_PRESCALED(c));
      else if (entry.kind == 2)
        count(SGT_COND_ACCEPTED(c));
      else if (!open)
        image.add(SGT_COND_DEAD(c, entry.cause));
    }
  }

  // Strobes, specials and records by cycle
  for (const StrobeSeen& strobe : bench.strobes_) {
    if (strobe.run != index || epochs.of_cycle(strobe.cycle) != epoch) continue;
    image.add(SGT_STROBES);
    if (strobe.type != sched::kTypePhysics && strobe.type != 0) image.add(SGT_SPECIAL_SENT(strobe.type));
  }
  for (uint64_t end : bench.record_end_cycle_)
    if (end >= run.start_cycle && end < run_end && epochs.of_cycle(end) == epoch) image.add(SGT_RECORDS);

  // Link events, late declarations and rejoins by cycle
  for (int s = 0; s < kSources; ++s) {
    for (const auto& commit : bench.front_[s]->commits)
      if (commit.cycle >= run.start_cycle && commit.cycle < run_end && epochs.of_cycle(commit.cycle) == epoch)
        image.add(SGT_SRC_COUNTER(s, SGT_SRC_PRIMITIVES), commit.prims);
    for (const auto& error : bench.front_[s]->errors) {
      if (error.cycle < run.start_cycle || error.cycle >= run_end || epochs.of_cycle(error.cycle) != epoch) continue;
      for (int k = 0; k < 7; ++k)
        if (error.code == codes[k]) image.add(SGT_SRC_COUNTER(s, counters[k]));
    }
    for (const auto& episode : run.decision.late_episodes(s)) {
      if (epochs.of_cycle(episode.declared_cycle) == epoch) image.add(SGT_SRC_COUNTER(s, SGT_SRC_LATE));
      if (episode.rejoined && epochs.of_cycle(episode.rejoin_cycle) == epoch)
        image.add(SGT_SRC_COUNTER(s, SGT_SRC_REJOIN));
    }
  }

  // Discards in late periods by cycle, a count whose cycles straddle the epoch end taken as either
  const uint64_t from = epoch == 0 ? 0 : epochs.end_cycle(epoch - 1);
  const uint64_t to = epoch + 1 < epochs.count() ? epochs.end_cycle(epoch) : ~0ULL;
  for (int s = 0; s < kSources; ++s) {
    if (s == run.settings.ref_source) continue;
    const Bench::DiscardRange range = bench.late_discards(index, s, from, to);
    if (range.uncertain != 0)
      bench.fail(bench.stimulus + ", epoch " + std::to_string(epoch) + ", source " + std::to_string(s),
                 "a stimulus whose late-period primitives lie clear of the discard cutoff in the model",
                 std::to_string(range.uncertain) + " within the frontier bounds");
    image.add_range(SGT_SRC_COUNTER(s, SGT_SRC_DISCARD), range.low, range.high);
  }
  // The reference source counts its skipped references
  image.add(SGT_SRC_COUNTER(run.settings.ref_source, SGT_SRC_DISCARD), image.exact(SGT_REF_SKIPPED));
  return image;
}

CounterImage epoch_image(Bench& bench, size_t epoch) { return epoch_image(bench, epoch, bench.runs_.size() - 1); }

// Counters against an image: exact ones equal, dead ones within the causes left open with their sum kept, or
// raised by the deaths whose epoch is open
void compare_image(Bench& bench, const CounterImage& image, const std::map<uint32_t, uint32_t>& observed,
                   const std::string& what) {
  std::string expected_text;
  std::string observed_text;
  int mismatches = 0;
  auto mismatch = [&](const std::string& expected, const std::string& got) {
    if (mismatches++ >= 8) return;
    expected_text += (expected_text.empty() ? "" : "; ") + expected;
    observed_text += (observed_text.empty() ? "" : "; ") + got;
  };
  auto dead_block = [&](const std::string& name, uint32_t first, uint16_t conditions) {
    uint64_t sum_want = 0;
    uint64_t sum_got = 0;
    const uint64_t untallied = image.untallied(conditions);
    bool good = true;
    std::string range;
    std::string got_text;
    for (int k = 0; k < sched::kNumCauses; ++k) {
      const uint32_t addr = first + 4 * static_cast<uint32_t>(k);
      uint64_t low = 0;
      uint64_t high = 0;
      image.dead_range(k, image.exact(addr), conditions, &low, &high);
      const uint32_t got = observed.at(addr);
      sum_want += image.exact(addr);
      sum_got += got;
      good = good && got >= low && got <= high;
      range += std::string(k ? ", " : "") + std::to_string(low) + (low != high ? "-" + std::to_string(high) : "");
      got_text += std::string(k ? ", " : "") + std::to_string(got);
    }
    if (!good || sum_got < sum_want || sum_got > sum_want + untallied)
      mismatch(name + " dead by cause " + range + " summing to " + std::to_string(sum_want) +
                   (untallied ? " to " + std::to_string(sum_want + untallied) : std::string()),
               name + " " + got_text);
  };
  dead_block("outcome counters:", SGT_DEAD(0), 0);
  for (int c = 0; c < kConditions; ++c)
    dead_block("condition " + std::to_string(c) + ":", SGT_COND_DEAD(c, 0), static_cast<uint16_t>(1u << c));
  for (const auto& [addr, got] : observed) {
    const bool outcome_dead = addr >= SGT_DEAD(0) && addr <= SGT_DEAD(sched::kNumCauses - 1);
    const bool condition_dead = addr >= 0x1C00 && addr < 0x2000 && (addr & 0x3F) >= 0x0C;
    const uint64_t low = image.exact(addr) + image.range_low(addr);
    const uint64_t high = image.exact(addr) + image.range_high(addr);
    if (low != high && (got < low || got > high))
      mismatch(sgt_model::stats::counter_name(addr) + " (" + hex(addr) + ") = " + std::to_string(low) + " to " +
                   std::to_string(high),
               std::to_string(got));
    if (outcome_dead || condition_dead || low != high) continue;
    if (got != image.value(addr))
      mismatch(sgt_model::stats::counter_name(addr) + " (" + hex(addr) + ") = " + std::to_string(image.value(addr)),
               std::to_string(got));
  }
  if (mismatches > 0)
    bench.fail(bench.stimulus + ", " + what + ", " + std::to_string(mismatches) + " counters differ, the first 8 listed",
               expected_text, observed_text);
}

// The live set after the drain against the last epoch of the run
void check_live_epoch(Bench& bench) {
  if (bench.skipped_ != 0)
    bench.fail(bench.stimulus, "a stimulus without skipped references, whose cycle the model does not place",
               std::to_string(bench.skipped_) + " skipped");
  const Run& run = bench.runs_.back();
  compare_image(bench, epoch_image(bench, run.epochs.count() - 1), read_counters(bench, 0),
                "live counters of epoch " + std::to_string(run.epochs.count() - 1));
}

void spill_verify(Bench& bench) {
  bench.drain();
  for (size_t r = 0; r < bench.runs_.size(); ++r) bench.check_run(r, r + 1 == bench.runs_.size(), true);
  bench.check_records();
  check_live_epoch(bench);
}

// Decision settings written one register at a time at random cycles of a spill, then committed: thresholds,
// multiplicities, the codes of the mixed conditions and L all change. PRESCALE stays 1.
Settings write_during_spill(Bench& bench, const Settings& old, uint64_t spill_cycles, uint32_t latency) {
  Settings next = old;
  std::mt19937_64& rng = bench.rng;
  for (int s = 0; s < kSources; ++s) {
    next.mult[s] = 1 + static_cast<uint32_t>(draw(rng, 3));
    next.thresh0[s] = static_cast<uint16_t>(draw(rng, 0x8000));
    next.thresh1[s] = static_cast<uint16_t>(0x8000 + draw(rng, 0x8000));
  }
  for (int c = 0; c < 6; ++c) {
    next.cond[c].code = {};
    next.set_code(c, SGT_FLAG_PRESENCE(static_cast<int>(draw(rng, kSources))), SGT_CODE_REQUIRE);
    next.set_code(c, SGT_FLAG_THRESH0(static_cast<int>(draw(rng, kSources))), SGT_CODE_REQUIRE);
    next.set_code(c, SGT_FLAG_MULT(static_cast<int>(draw(rng, kSources))), draw(rng, 2) ? SGT_CODE_VETO : SGT_CODE_REQUIRE);
  }
  next.latency = latency;

  std::vector<std::pair<uint32_t, uint32_t>> writes;
  for (int s = 0; s < kSources; ++s) {
    writes.push_back({SGT_SOURCE_CFG(s), (next.enable[s] ? SGT_SOURCE_CFG_ENABLE : 0u) | SGT_SOURCE_CFG_MULT(next.mult[s]) |
                                             SGT_SOURCE_CFG_HW(next.half_width[s])});
    writes.push_back({SGT_THRESHOLDS(s), next.thresh0[s] | (uint32_t{next.thresh1[s]} << 16)});
  }
  for (int c = 0; c < 6; ++c)
    for (int k = 0; k < 4; ++k) writes.push_back({SGT_CODE(c, k), next.cond[c].code[k]});
  writes.push_back({SGT_LATENCY, latency});
  std::shuffle(writes.begin(), writes.end(), rng);
  const uint64_t per_write = spill_cycles / (writes.size() + 2);
  for (const auto& [addr, data] : writes) {
    bench.run(draw(rng, per_write));
    bench.write(addr, data);
    if (bench.read(addr) != data) bench.fail(bench.stimulus + ", shadow write " + hex(addr), "reads " + hex(data), "other");
  }
  bench.run(draw(rng, per_write));
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  bench.stage_decision(next);
  expect_status(bench, "COMMIT in a spill", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);
  return next;
}

// References of the run decided with the first set and with the staged one that differ in their matched
// conditions, among those from the given time on or before it
uint64_t settings_visible(const Run& run, uint64_t boundary, bool after) {
  const std::vector<DecisionResult> first = run.decision.decide(nullptr);
  const std::vector<DecisionResult> second = run.decision_from.back().second.decide(nullptr);
  uint64_t differ = 0;
  for (size_t i = 0; i < first.size() && i < second.size(); ++i)
    if ((tdiff(first[i].ref_time, boundary) >= 0) == after && first[i].matched != second[i].matched) ++differ;
  return differ;
}

// The reference source back at its rate, the switch seen in STATUS, the rest of the second spill and
// the check of every decision from the boundary on
void finish_second_spill(Bench& bench, int ref, uint32_t next_latency) {
  bench.phy[ref]->config().rate = kRate10MHz;
  bench.run(kSwitchAllowance);
  expect_status(bench, std::to_string(kSwitchAllowance) + " cycles into the second spill", SGT_STATUS_COMMIT_PENDING, 0);
  bench.run(30000);
  spill_stop_quiet(bench, next_latency);
  bench.run(3000);
  spill_verify(bench);
}

void check_two_spills(Bench& bench) {
  size_t spill_strobes[2] = {0, 0};
  for (const StrobeSeen& strobe : bench.strobes_) {
    if (strobe.type == SGT_TYPE_SPILL_START) ++spill_strobes[0];
    if (strobe.type == SGT_TYPE_SPILL_STOP) ++spill_strobes[1];
  }
  if (spill_strobes[0] != 2 || spill_strobes[1] != 2)
    bench.fail(bench.stimulus, "two spill start and two spill stop strobes",
               std::to_string(spill_strobes[0]) + " and " + std::to_string(spill_strobes[1]));
}

// Spill one carries the writes and the COMMIT; spill two starts with the new set. With held, a source
// falls silent just before the second spill start, so references that arrived before it are decided after it.
void spill_commit_run(Bench& bench, bool held) {
  TrafficOptions options;
  options.tweak = [](Settings& set) {
    for (int c = 0; c < kConditions; ++c) set.cond[c].prescale = 1;
  };
  const Settings set = traffic_start(bench, options);
  bench.predict_late = true;
  const int ref = set.ref_source;
  const int silent = (ref + 1 + static_cast<int>(draw(bench.rng, kSources - 1))) % kSources;
  const uint32_t next_latency = 600;
  bench.stimulus += std::string(", spill with decision writes and COMMIT, L to ") + std::to_string(next_latency) +
                    " at the next spill start" + (held ? ", source " + std::to_string(silent) + " silent across it" : "");

  bench.run(4000);
  expect_status(bench, "before the first spill", SGT_STATUS_SPILL | SGT_STATUS_COMMIT_PENDING, 0);
  spill_start(bench);
  write_during_spill(bench, set, 30000, next_latency);
  bench.run(draw(bench.rng, 3000));
  expect_status(bench, "in the spill after the COMMIT", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);
  spill_stop_quiet(bench, 192);
  bench.run(5000);
  expect_status(bench, "between spills", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);

  // Quiet reference source around the spill start, and in the held case a silent source before it
  const uint64_t hold = 200;
  const uint64_t before = held ? 50 : kBoundaryQuiet;
  if (held) {
    bench.run(kBoundaryQuiet - hold);
    bench.phy[silent]->silence(static_cast<unsigned>(hold + 100));
    bench.run(hold - before);
  } else {
    bench.run(kBoundaryQuiet - before);
  }
  bench.phy[ref]->config().rate = 0;
  bench.run(before);
  const uint64_t start_cycle = bench.cycle + kSpillSeen;
  const uint64_t boundary = spill_start(bench);
  bench.apply_decision(boundary);
  bench.set_latency_phase(boundary, next_latency);
  bench.run(kBoundaryQuiet);
  finish_second_spill(bench, ref, next_latency);

  // The stimulus must show a wrong switch
  const Run& run = bench.runs_.back();
  const uint64_t visible_after = settings_visible(run, boundary, true);
  const uint64_t visible_before = settings_visible(run, boundary, false);
  const auto& refs = run.committed[ref];
  uint64_t straddling = 0;
  for (size_t i = 0; i < refs.size() && i < run.horizon_cycle.size(); ++i)
    if (tdiff(refs[i].time, boundary) < 0 && run.horizon_cycle[i] > start_cycle) ++straddling;
  bench.figure("references from the spill start whose matches the new set changes", static_cast<double>(visible_after), "> 0");
  bench.figure("references before it whose matches the new set would change", static_cast<double>(visible_before), "> 0");
  bench.figure("references arrived before the spill start and decided after it", static_cast<double>(straddling),
               held ? "> 0" : "any");
  if (visible_after == 0 || visible_before == 0 || (held && straddling == 0))
    bench.fail(bench.stimulus, "a stimulus in which the settings switch is visible on both sides" +
                                   std::string(held ? " and references straddle the spill start" : ""),
               std::to_string(visible_after) + " after, " + std::to_string(visible_before) + " before, " +
                   std::to_string(straddling) + " straddling");
  check_two_spills(bench);
  bench.pass();
}

void test_spill_commit(Bench& bench) { spill_commit_run(bench, false); }
void test_spill_commit_held(Bench& bench) { spill_commit_run(bench, true); }

// SHADOW WRITES IN THE BOUNDARY WINDOW

constexpr uint64_t kWindowSilence = 300;  // cycles a source stays silent, from 200 cycles before the spill input

// A decision register written in the boundary window and again after the switch
struct WindowWrite {
  std::string name;
  uint32_t addr;
  uint32_t committed;  // shadow value of the committed set
  uint32_t other;      // value of both later writes
};

// Code word with the code of its lowest flag moved to another legal code
uint32_t other_code(uint32_t word) {
  return (word & ~3u) | ((word & 3u) == SGT_CODE_REQUIRE ? SGT_CODE_IGNORE : SGT_CODE_REQUIRE);
}

// Spill one carries decision writes, a PERIODIC_B_START write and the COMMIT. A source falls silent before the
// second spill start, so the merge frontier stays below B and the decision set cannot switch until it returns.
// A source setting, a source enable word, a condition code, LATENCY and PERIODIC_B_START are written so that
// they take effect from the cycle of B on, the first ending in B + 1: each gets PSLVERR and its shadow keeps the
// committed value. Once STATUS shows the switch, the same writes are taken and read back. PERIODIC_B_PERIOD
// stays 0, so the special setting changes no strobe.
// A write taking effect in B - 1 (ending in B) is not made here, because one APB port with two wait states
// cannot end accesses in both B and B + 1.
void test_spill_write_refused(Bench& bench) {
  TrafficOptions options;
  options.tweak = [](Settings& set) {
    for (int c = 0; c < kConditions; ++c) set.cond[c].prescale = 1;
  };
  const Settings set = traffic_start(bench, options);
  bench.predict_late = true;
  const int ref = set.ref_source;
  const int silent = (ref + 1 + static_cast<int>(draw(bench.rng, kSources - 1))) % kSources;
  const uint32_t next_latency = 600;
  const uint32_t periodic_start = 1000 + static_cast<uint32_t>(draw(bench.rng, 1000));
  bench.stimulus += ", spill with decision writes, PERIODIC_B_START " + std::to_string(periodic_start) +
                    " and COMMIT, L to " + std::to_string(next_latency) + " at the next spill start, source " +
                    std::to_string(silent) + " silent across it";

  bench.run(4000);
  expect_status(bench, "before the first spill", SGT_STATUS_SPILL | SGT_STATUS_COMMIT_PENDING, 0);
  spill_start(bench);
  bench.write(SGT_PERIODIC_B_START, periodic_start);
  if (bench.read(SGT_PERIODIC_B_START) != periodic_start)
    bench.fail(bench.stimulus + ", shadow write of PERIODIC_B_START", "reads " + hex(periodic_start), "other");
  const Settings next = write_during_spill(bench, set, 30000, next_latency);
  bench.run(draw(bench.rng, 3000));
  expect_status(bench, "in the spill after the COMMIT", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);
  spill_stop_quiet(bench, 192);
  bench.run(5000);
  expect_status(bench, "between spills", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);

  // Registers of every kind, each with a legal value other than the committed one
  const int thresholds_source = static_cast<int>(draw(bench.rng, kSources));
  const int cfg_source = static_cast<int>(draw(bench.rng, kSources));
  const int condition = static_cast<int>(draw(bench.rng, 6));
  const uint32_t thresholds = next.thresh0[thresholds_source] | (uint32_t{next.thresh1[thresholds_source]} << 16);
  const uint32_t mult = next.mult[cfg_source];
  const uint32_t cfg_rest = (next.enable[cfg_source] ? SGT_SOURCE_CFG_ENABLE : 0u) |
                            SGT_SOURCE_CFG_HW(next.half_width[cfg_source]);
  const uint32_t code = next.cond[condition].code[0];
  const std::vector<WindowWrite> writes = {
      {"THRESHOLDS of source " + std::to_string(thresholds_source), SGT_THRESHOLDS(thresholds_source), thresholds,
       thresholds ^ 1u},
      {"SOURCE_CFG of source " + std::to_string(cfg_source), SGT_SOURCE_CFG(cfg_source),
       cfg_rest | SGT_SOURCE_CFG_MULT(mult), cfg_rest | SGT_SOURCE_CFG_MULT(mult == 8 ? 1 : mult + 1)},
      {"CODE0 of condition " + std::to_string(condition), SGT_CODE(condition, 0), code, other_code(code)},
      {"LATENCY", SGT_LATENCY, next_latency, 800},
      {"PERIODIC_B_START", SGT_PERIODIC_B_START, periodic_start, periodic_start + 1},
  };
  std::string written = ", written to take effect from the cycle of B in this order:";
  for (const WindowWrite& entry : writes) written += " " + entry.name + " = " + hex(entry.other) + ",";
  bench.stimulus += written + " the first taking effect in the cycle of B and ending in B + 1";

  // Quiet reference source around the spill start and a silent source across it
  const uint64_t hold = 200;
  const uint64_t before = 50;
  bench.run(kBoundaryQuiet - hold);
  const uint64_t silence_from = bench.cycle;
  bench.phy[silent]->silence(static_cast<unsigned>(kWindowSilence));
  bench.run(hold - before);
  bench.phy[ref]->config().rate = 0;
  bench.run(before);

  // Spill start with the first write's setup in the cycle after, so that it takes effect in the cycle of B and
  // its PREADY falls in B + 1
  const uint64_t pulse_cycle = bench.cycle;
  const uint64_t boundary_cycle = pulse_cycle + kSpillSeen;
  const uint64_t boundary = spill_start_commit(bench, next_latency);
  bench.run(1);
  // A failure of the write taking effect in the cycle of B is reported at the end, so that every later check
  // still runs
  std::array<std::string, 3> first_refusal;
  for (size_t k = 0; k < writes.size(); ++k) {
    const ApbResult result = bench.apb(true, writes[k].addr, writes[k].other);
    const uint64_t ready_cycle = bench.cycle - 1;
    if (k == 0 && ready_cycle != boundary_cycle + 1)
      bench.fail(bench.stimulus, "first write ending in B + 1, cycle " + std::to_string(boundary_cycle + 1) +
                                     " (two wait states)",
                 "PREADY in cycle " + std::to_string(ready_cycle));
    if (!result.error) {
      const uint32_t status_after = bench.read_quiet(SGT_STATUS);
      const uint32_t value = bench.read_quiet(writes[k].addr);
      const std::string where = bench.stimulus + ", write of " + writes[k].name + " ending " +
                                std::to_string(ready_cycle - boundary_cycle) + " cycles after B";
      const std::string expected =
          "PSLVERR, a decision setting taking effect from the cycle of B until the decision set has switched";
      const std::string observed = "no PSLVERR, the register then reads " + hex(value) + " (committed " +
                                   hex(writes[k].committed) + "), STATUS " + hex(status_after);
      if (k != 0) bench.fail(where, expected, observed);
      first_refusal = {where, expected, observed};
    }
  }
  const uint64_t writes_end = bench.cycle;
  const uint32_t status = status_of(bench);
  uint64_t last_pending = bench.cycle - 1;
  if ((status & (SGT_STATUS_SPILL | SGT_STATUS_COMMIT_PENDING)) != (SGT_STATUS_SPILL | SGT_STATUS_COMMIT_PENDING))
    bench.fail(bench.stimulus + ", STATUS " + std::to_string(writes_end - boundary_cycle) + " cycles after B",
               "spill active and commit pending, the silent source holding the merge frontier below B",
               "STATUS " + hex(status));
  for (const WindowWrite& entry : writes) {
    const uint32_t value = bench.read(entry.addr);
    if (&entry == &writes.front() && !first_refusal[0].empty()) continue;
    if (value != entry.committed)
      bench.fail(bench.stimulus + ", read of " + entry.name + " after its refused write",
                 "the committed shadow value " + hex(entry.committed), hex(value));
  }

  // STATUS polled until the decision set has switched; the reference source resumes as in spill_commit
  const uint64_t resume = pulse_cycle + kSpillPulse + 8 + kBoundaryQuiet;
  uint64_t switch_seen = 0;
  while (switch_seen == 0 && bench.cycle < boundary_cycle + kSwitchAllowance) {
    if (bench.cycle >= resume) bench.phy[ref]->config().rate = kRate10MHz;
    if (status_of(bench) & SGT_STATUS_COMMIT_PENDING) {
      last_pending = bench.cycle - 1;
      bench.run(8);
    } else {
      switch_seen = bench.cycle - 1;
    }
  }
  if (switch_seen == 0)
    bench.fail(bench.stimulus, "commit no longer pending within " + std::to_string(kSwitchAllowance) + " cycles of B",
               "still pending");
  if (switch_seen < silence_from + kWindowSilence)
    bench.fail(bench.stimulus,
               "the decision set switching after source " + std::to_string(silent) + " returns (silent from cycle " +
                   std::to_string(silence_from) + " for at least " + std::to_string(kWindowSilence) +
                   " cycles), since the switch waits for the merge frontier to reach B",
               "commit no longer pending in cycle " + std::to_string(switch_seen));
  std::printf("decision switch seen %" PRIu64 " cycles after B (pending %" PRIu64 " cycles after B), writes refused up to %" PRIu64
              " cycles after B\n",
              switch_seen - boundary_cycle, last_pending - boundary_cycle, writes_end - 1 - boundary_cycle);

  // The same writes once the decision set has switched
  for (const WindowWrite& entry : writes) {
    const ApbResult result = bench.apb(true, entry.addr, entry.other);
    if (result.error)
      bench.fail(bench.stimulus + ", write of " + entry.name + " = " + hex(entry.other) + " after the switch",
                 "no PSLVERR", "PSLVERR");
    const uint32_t value = bench.read(entry.addr);
    if (value != entry.other)
      bench.fail(bench.stimulus + ", read of " + entry.name + " after the switch", hex(entry.other), hex(value));
  }

  if (bench.cycle < resume) bench.run(resume - bench.cycle);
  finish_second_spill(bench, ref, next_latency);

  // The stimulus must show a wrong switch
  const Run& run = bench.runs_.back();
  const uint64_t visible_after = settings_visible(run, boundary, true);
  const uint64_t visible_before = settings_visible(run, boundary, false);
  bench.figure("references from the spill start whose matches the new set changes", static_cast<double>(visible_after), "> 0");
  bench.figure("references before it whose matches the new set would change", static_cast<double>(visible_before), "> 0");
  bench.figure("cycles from B to the switch seen in STATUS", static_cast<double>(switch_seen - boundary_cycle),
               ">= " + std::to_string(silence_from + kWindowSilence - boundary_cycle));
  if (visible_after == 0 || visible_before == 0)
    bench.fail(bench.stimulus, "a stimulus in which the settings switch is visible on both sides",
               std::to_string(visible_after) + " after, " + std::to_string(visible_before) + " before");
  check_two_spills(bench);
  if (!first_refusal[0].empty()) bench.fail(first_refusal[0], first_refusal[1], first_refusal[2]);
  bench.pass();
}

// COMMIT WHILE EVERY SOURCE IS LATE

constexpr uint32_t kAllLateTimeout = 1000;  // LATE_TIMEOUT of every source
constexpr unsigned kRefDelay = 600;         // arrival delay of the reference source once it returns
constexpr uint32_t kAllLateLatency = 1500;  // L of the committed set, above that delay
constexpr uint64_t kLateCheck = 1200;       // cycles from the silence to the late check
constexpr uint64_t kRefReturn = 1300;       // and to the reference source's return
constexpr uint64_t kStartAfter = 1600;      // and to the spill start
constexpr uint64_t kRefQuiet = 50;          // cycles before the spill start without reference primitives
constexpr uint64_t kRefGap = 400;           // and after it, past the reference source's rejoin
constexpr uint64_t kRefSending = 1500;      // cycles from the spill start the reference source sends
constexpr uint64_t kOthersReturn = 900;     // cycles from its last primitive to the return of the others
constexpr uint64_t kRefPause = 1500;        // cycles from its last primitive to its next

// A COMMIT while running, then every link silent until every enabled source is late, then a spill start.
// The decision set must switch 2 cycles after the spill start cycle s, since no reference before the
// boundary B can still arrive, and STATUS[1] must read 0 from s + 3 on. A decision write taking effect in
// s is refused and the same write after the switch is taken. The reference source returns before s with
// a long arrival delay, so its primitives from before B arrive after the switch and are skipped, and those
// from B on are decided with the new set while every other source is still late. Its heartbeats alone
// cross B, so that its rejoin boundary lies between the skipped references and the decided ones, since the
// model places the rejoin only to the commit. The other sources return while the reference source pauses,
// so that no reference lies near their rejoins either.
void test_commit_all_late(Bench& bench) {
  TrafficOptions options;
  options.tweak = [](Settings& set) {
    for (int c = 0; c < kConditions; ++c) set.cond[c].prescale = 1;
    set.late_timeout.fill(kAllLateTimeout);
  };
  const Settings set = traffic_start(bench, options);
  bench.follow_rejoins = true;
  const int ref = set.ref_source;
  bench.stimulus += ", LATE_TIMEOUT " + std::to_string(kAllLateTimeout) + ", decision writes and COMMIT while running, L to " +
                    std::to_string(kAllLateLatency) + ", every link silent until every source is late, then a spill start";

  // COMMIT while running
  bench.run(4000);
  expect_status(bench, "before the COMMIT", SGT_STATUS_SPILL | SGT_STATUS_COMMIT_PENDING, 0);
  const Settings next = write_during_spill(bench, set, 10000, kAllLateLatency);
  bench.run(3000);
  expect_status(bench, "3000 cycles after the COMMIT", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);

  // Every link silent, the reference source quiet before
  bench.phy[ref]->config().rate = 0;
  bench.run(kBoundaryQuiet);
  const uint64_t silence_cycle = bench.cycle;
  const uint64_t others_silence = kStartAfter + kRefSending + kOthersReturn;
  for (int s = 0; s < kSources; ++s)
    bench.phy[s]->silence(static_cast<unsigned>(s == ref ? kRefReturn : others_silence));
  bench.run(kLateCheck);
  bench.phy[ref]->config().arrival_delay = kRefDelay;
  bench.phy[ref]->config().rate = kRate10MHz;
  const Run& current = bench.runs_.back();
  uint64_t last_declared = 0;
  for (int s = 0; s < kSources; ++s) {
    if (!current.decision.is_late(s))
      bench.fail(bench.stimulus, "every source late in the model " + std::to_string(kLateCheck) + " cycles into the silence",
                 "source " + std::to_string(s) + " not late");
    last_declared = std::max(last_declared, current.decision.late_episodes(s).back().declared_cycle);
  }
  for (int s = 0; s < kSources; ++s) {
    const uint32_t status = bench.read(SGT_SOURCE_STATUS(s));
    if (!(status & SGT_SOURCE_STATUS_LATE))
      bench.fail(bench.stimulus, "SOURCE_STATUS of silent source " + std::to_string(s) + " late", hex(status));
  }
  bench.run(silence_cycle + kStartAfter - kSpillSeen - kRefQuiet - bench.cycle);
  bench.phy[ref]->config().rate = 0;
  bench.run(kRefQuiet);
  expect_status(bench, "every source late, before the spill start", SGT_STATUS_COMMIT_PENDING, SGT_STATUS_COMMIT_PENDING);

  // Spill start, then a decision write taking effect in s and ending in s + 1
  const int written_source = static_cast<int>(draw(bench.rng, kSources));
  const uint32_t committed = next.thresh0[written_source] | (uint32_t{next.thresh1[written_source]} << 16);
  const uint32_t other = committed ^ 1u;
  const uint64_t pulse_cycle = bench.cycle;
  const uint64_t start_cycle = pulse_cycle + kSpillSeen;
  const uint64_t boundary = spill_start_commit(bench, kAllLateLatency);
  if (last_declared + kDeclareSlack >= start_cycle)
    bench.fail(bench.stimulus, "a spill start after the last late declaration", "declared in cycle " +
                                                                                    std::to_string(last_declared));
  const uint64_t switch_cycle = start_cycle + 2;
  bench.stimulus += ", silence from cycle " + std::to_string(silence_cycle) + ", spill start in cycle " +
                    std::to_string(start_cycle) + ", THRESHOLDS of source " + std::to_string(written_source) + " = " +
                    hex(other) + " taking effect in s";
  bench.run(1);
  const ApbResult refused = bench.apb(true, SGT_THRESHOLDS(written_source), other);
  const uint64_t ready_cycle = bench.cycle - 1;
  if (ready_cycle != start_cycle + 1)
    bench.fail(bench.stimulus, "the write ending in s + 1, cycle " + std::to_string(start_cycle + 1) + " (two wait states)",
               "PREADY in cycle " + std::to_string(ready_cycle));
  if (!refused.error)
    bench.fail(bench.stimulus, "PSLVERR, a decision write taking effect in the cycle of the spill start",
               "no PSLVERR, the register then reads " + hex(bench.read_quiet(SGT_THRESHOLDS(written_source))));

  // STATUS[1] clear from the cycle after the switch; a read completing in cycle c returns the state of
  // cycle c - 1 or c, so the first read judged is one whose cycle before PREADY is past s + 3
  const uint32_t status = bench.read(SGT_STATUS);
  const uint64_t status_cycle = bench.cycle - 2;
  if (status_cycle < switch_cycle + 1)
    bench.fail(bench.stimulus, "a STATUS read after cycle " + std::to_string(switch_cycle), "read in cycle " +
                                                                                                 std::to_string(status_cycle));
  if (status & SGT_STATUS_COMMIT_PENDING)
    bench.fail(bench.stimulus, "STATUS[1] 0 from cycle " + std::to_string(switch_cycle + 1) +
                                   " (the decision set switching in cycle max(s, D, P + 3) + 2 = s + 2)",
               "STATUS " + hex(status) + " read in cycle " + std::to_string(status_cycle));
  std::printf("spill start in cycle %" PRIu64 ", last late declaration in cycle %" PRIu64
              " (model), write refused ending in cycle %" PRIu64 ", STATUS %s read in cycle %" PRIu64 "\n",
              start_cycle, last_declared, ready_cycle, hex(status).c_str(), status_cycle);
  const uint32_t kept = bench.read(SGT_THRESHOLDS(written_source));
  if (kept != committed)
    bench.fail(bench.stimulus + ", read after the refused write", "the committed shadow value " + hex(committed), hex(kept));
  bench.write(SGT_THRESHOLDS(written_source), other);
  if (bench.read(SGT_THRESHOLDS(written_source)) != other)
    bench.fail(bench.stimulus + ", the same write after the switch", "reads " + hex(other), "other");
  if (current.decision.frontier_moved_cycle() == UINT64_MAX || current.decision.frontier_moved_cycle() > switch_cycle)
    bench.fail("model", "the frontier moved to B by cycle " + std::to_string(switch_cycle),
               "moved in cycle " + std::to_string(current.decision.frontier_moved_cycle()));

  // The reference source sends from after its rejoin with every other source late, pauses, and the others
  // return
  bench.run(start_cycle + kRefGap - bench.cycle);
  bench.phy[ref]->config().rate = kRate10MHz;
  bench.run(start_cycle + kRefSending - bench.cycle);
  bench.phy[ref]->config().rate = 0;
  bench.run(kRefPause);
  bench.phy[ref]->config().rate = kRate10MHz;
  bench.run(20000);
  bench.drain();

  // No reference from B to the reference source's rejoin boundary and shortly after it
  check_rejoin_quiet(bench, ref);
  const auto& refs = current.committed[ref];
  size_t ref_rejoins = 0;
  for (const Bench::RejoinSeen& rejoin : bench.rejoins_seen) {
    if (rejoin.source != ref) continue;
    ++ref_rejoins;
    const uint64_t high = sgt_model::decision_time_add(rejoin.boundary, static_cast<int64_t>(kRejoinGuard * kFine));
    for (const record::Prim& prim : refs)
      if (tdiff(prim.time, boundary) >= 0 && tdiff(prim.time, high) <= 0)
        bench.fail(bench.stimulus + ", rejoin of the reference source at " + hex(rejoin.boundary),
                   "no reference from B " + hex(boundary) + " to " + hex(high), "reference at " + hex(prim.time));
  }
  if (ref_rejoins != 1)
    bench.fail(bench.stimulus, "one rejoin of the reference source (model)", std::to_string(ref_rejoins));
  traffic_verify(bench, true);

  // The stimulus must reach the case
  const Run& run = bench.runs_.back();
  const uint64_t visible_after = settings_visible(run, boundary, true);
  const uint64_t visible_before = settings_visible(run, boundary, false);
  uint64_t decided_late = 0;
  for (const DecisionResult& result : bench.decide_run(run, nullptr))
    decided_late += tdiff(result.ref_time, boundary) >= 0 && result.late != 0;
  bench.figure("references before B committed after the switch and skipped (model, matched by REF_SKIPPED)",
               static_cast<double>(bench.skipped_), "> 0");
  bench.figure("references from B whose matches the new set changes", static_cast<double>(visible_after), "> 0");
  bench.figure("references before B whose matches the new set would change", static_cast<double>(visible_before), "> 0");
  bench.figure("references from B decided while the other sources were late (model)", static_cast<double>(decided_late),
               "> 0");
  if (bench.skipped_ == 0 || visible_after == 0 || visible_before == 0 || decided_late == 0)
    bench.fail(bench.stimulus,
               "a stimulus with skipped references, references from B decided with late sources and the settings "
               "switch visible on both sides",
               std::to_string(bench.skipped_) + " skipped, " + std::to_string(decided_late) + " decided with late sources, " +
                   std::to_string(visible_after) + " after, " + std::to_string(visible_before) + " before");
  bench.pass();
}

// STATISTICS BANK

constexpr uint64_t kReadyAllowance = 256;  // cycles from the last outcome and the frontier to the ready flag

// Ready only after the last outcome of the epoch, and soon after it
void check_ready(Bench& bench, const ReadyWatch& watch, size_t epoch) {
  uint64_t last_outcome = watch.end_cycle;
  uint64_t last_possible = watch.end_cycle;  // with the references whose epoch is open
  for (const Bench::OutcomeEntry& entry : bench.outcome_log_) {
    if (!entry.epochs.holds(epoch)) continue;
    last_possible = std::max(last_possible, entry.outcome_cycle);
    if (entry.epochs.decided()) last_outcome = std::max(last_outcome, entry.outcome_cycle);
  }
  if (watch.first_ready < last_outcome || watch.last_not_ready > last_possible + kReadyAllowance)
    bench.fail(bench.stimulus + ", bank of epoch " + std::to_string(epoch),
               "STATUS bank ready from the last outcome of the epoch at cycle " + std::to_string(last_outcome) +
                   (last_possible != last_outcome ? " (" + std::to_string(last_possible) + " with an open epoch)"
                                                  : std::string()) +
                   " (spill end at cycle " + std::to_string(watch.end_cycle) + "), within " +
                   std::to_string(kReadyAllowance) + " cycles",
               "clear at cycle " + std::to_string(watch.last_not_ready) + ", set by cycle " +
                   std::to_string(watch.first_ready));
  std::printf("bank of epoch %zu: last outcome %" PRIu64 " cycles after the spill end, ready seen after %" PRIu64 "\n",
              epoch, last_outcome - watch.end_cycle, watch.first_ready - watch.end_cycle);
}

void expect_overwrite(Bench& bench, const std::string& when, const sgt_model::stats::BankFlags& flags) {
  expect_status(bench, when, SGT_STATUS_BANK_OVERWRITE, flags.overwritten() ? SGT_STATUS_BANK_OVERWRITE : 0);
}

// LINK FAILURES

// Sixteen sources at 10 MHz with random link faults, one source dying and returning, and the reference
// source dying and returning. A spill end between the two deaths closes the first statistics epoch, whose
// bank is read while the second spill counts.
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
  spill_start(bench);
  const int ref = set.ref_source;
  const int dying = (ref + 1 + static_cast<int>(draw(bench.rng, kSources - 1))) % kSources;
  const uint64_t start = bench.cycle;
  const uint64_t dying_at = 25000 + draw(bench.rng, 5000);
  const uint64_t ref_dying_at = 60000 + draw(bench.rng, 5000);
  const uint64_t spill_end_at = 45000;
  std::vector<Busy> busy = {{dying, dying_at - 500, dying_at + kDeathCycles + 2000},
                            {ref, dying_at + kLinkFailLinkTimeout - 2 * kQuietBefore, dying_at + kDeathCycles + 2 * kQuietAfter},
                            {ref, ref_dying_at - 500, ref_dying_at + kDeathCycles + 2 * kQuietAfter}};
  for (int s = 0; s < kSources; ++s) busy.push_back({s, spill_end_at - 2 * kBoundaryQuiet, spill_end_at + 2 * kBoundaryQuiet});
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
  // Spill end with no reference whose slot or time lies near it and no primitive on any link around it
  run_to(spill_end_at - latency - kBoundaryQuiet);
  bench.phy[ref]->config().rate = 0;
  if (latency > 2 * kBoundaryQuiet) {
    run_to(spill_end_at - latency + kBoundaryQuiet);
    bench.phy[ref]->config().rate = kRate10MHz;
  }
  run_to(spill_end_at - kBoundaryQuiet);
  bench.set_rate(0, 0);
  run_to(spill_end_at - kSpillSeen);
  spill_stop(bench);
  const ReadyWatch watch = poll_ready(bench, start + spill_end_at + kBoundaryQuiet, latency + 6000);
  spill_start(bench);
  const std::map<uint32_t, uint32_t> bank = read_counters(bench, kBankOffset);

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
  bench.drain();
  bench.check_run(0, true, true);
  bench.check_records();
  check_ready(bench, watch, 0);
  compare_image(bench, epoch_image(bench, 0), bank, "bank of the first spill");
  check_live_epoch(bench);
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

// References placed on every side of the spill start that applies a commit and of the spill end: the commit
// enables a second accept-all condition, and the epoch of each reference shows in the bank and live counts.
void test_spill_edges(Bench& bench) {
  Settings set;
  set.preset = 0x7000000 + (draw(bench.rng, 1u << 16) << 8);
  set.ref_source = 0;
  set.latency = 192;
  set.link_timeout = 16000;
  set.enable[0] = true;
  set.half_width[0] = 64;
  set.cond[0].enable = true;
  set.cond[0].prescale = 1;
  set.cond[1].prescale = 1;
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.make_script(0);
  bench.predict_late = true;
  sgt_model::stats::BankFlags flags;
  bench.stimulus = "reference source 0 alone, references at fine steps 0, 1 and 255 of the two cycles on each side "
                   "of a spill start that applies a COMMIT enabling condition 1, and of the spill end";
  bench.run_start(set.preset);
  flags.run_start_latch();
  bench.start_sources();
  bench.run(300);

  Settings next = set;
  next.cond[1].enable = true;
  bench.write(SGT_COND_CFG(1), SGT_COND_CFG_ENABLE);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  bench.stage_decision(next);
  auto place = [&](uint64_t edge) {
    for (int k = -2; k <= 2; ++k)
      for (uint64_t fine : {0, 1, 255})
        bench.script[0]->add((((edge + static_cast<uint64_t>(k)) << 8) + fine) & kTimeMask, static_cast<uint16_t>(fine));
  };

  const uint64_t planned_start = (bench.now + 600) & kCoarseMask;
  place(planned_start);
  bench.run(planned_start - kSpillSeen - bench.now);
  const uint64_t boundary = spill_start(bench);
  if (boundary != (planned_start << 8)) bench.fail("bench", "spill start at " + hex(planned_start << 8), hex(boundary));
  bench.apply_decision(boundary);
  bench.run(2000);
  expect_status(bench, "after the spill start", SGT_STATUS_COMMIT_PENDING, 0);

  const uint64_t planned_end = (bench.now + 600) & kCoarseMask;
  place(planned_end);
  bench.run(planned_end - kSpillSeen - bench.now);
  bench.spill_pulse(false, kSpillPulse);
  flags.spill_end_latch();
  ReadyWatch watch;
  watch.end_cycle = bench.cycle + kSpillSeen;
  bench.run(kSpillSeen + 1);
  while (watch.first_ready == 0 && bench.cycle < watch.end_cycle + 4000) {
    const uint64_t before = bench.cycle;
    if (status_of(bench) & SGT_STATUS_BANK_READY)
      watch.first_ready = bench.cycle;
    else
      watch.last_not_ready = before;
  }
  expect_status(bench, "spill stop", SGT_STATUS_SPILL, 0);
  flags.ready();
  expect_overwrite(bench, "bank ready after the spill end, the bank of the run start unread", flags);
  const std::map<uint32_t, uint32_t> bank = read_counters(bench, kBankOffset);
  flags.read_while_ready();
  expect_overwrite(bench, "after the bank was read", flags);
  bench.run(1000);

  bench.drain();
  bench.check_run(0, true, true);
  bench.check_records();
  check_ready(bench, watch, 0);
  compare_image(bench, epoch_image(bench, 0), bank, "bank of the spill");
  check_live_epoch(bench);
  bench.pass();
}

// A source falls silent before the first spill end and holds the references of the spill's last stretch, so
// the bank waits for their outcomes; the bank is read while the next spill counts, the second bank is left
// unread and replaced by the third.
void test_spill_bank(Bench& bench) {
  TrafficOptions options;
  const Settings set = traffic_start(bench, options);
  bench.predict_late = true;
  sgt_model::stats::BankFlags flags;
  flags.run_start_latch();
  const int silent = (set.ref_source + 1 + static_cast<int>(draw(bench.rng, kSources - 1))) % kSources;
  const unsigned silence = 1100;
  bench.stimulus += ", three spills with quiet ends, source " + std::to_string(silent) + " silent " +
                    std::to_string(silence) + " cycles from 600 cycles before the first spill end";

  bench.run(3000);
  spill_start(bench);
  bench.run(20000);
  bench.phy[silent]->silence(silence);
  bench.run(600 - kBoundaryQuiet - 192);
  const ReadyWatch first = spill_stop_quiet(bench, 192);
  flags.spill_end_latch();
  flags.ready();
  expect_overwrite(bench, "first bank ready, the bank of the run start unread", flags);

  spill_start(bench);
  bench.run(500);
  const std::map<uint32_t, uint32_t> first_bank = read_counters(bench, kBankOffset);
  flags.read_while_ready();
  expect_overwrite(bench, "first bank read while the second spill counts", flags);
  bench.run(15000);
  const ReadyWatch second = spill_stop_quiet(bench, 192);
  flags.spill_end_latch();
  flags.ready();
  expect_overwrite(bench, "second bank ready, the first read", flags);

  spill_start(bench);
  bench.run(10000);
  const ReadyWatch third = spill_stop_quiet(bench, 192);
  flags.spill_end_latch();
  flags.ready();
  expect_overwrite(bench, "third bank ready, the second unread", flags);
  const std::map<uint32_t, uint32_t> third_bank = read_counters(bench, kBankOffset);
  flags.read_while_ready();
  expect_overwrite(bench, "third bank read", flags);
  spill_start(bench);
  bench.run(5000);

  bench.drain();
  bench.check_run(0, true, true);
  bench.check_records();
  compare_image(bench, epoch_image(bench, 0), first_bank, "first bank");
  compare_image(bench, epoch_image(bench, 2), third_bank, "third bank");
  check_ready(bench, first, 0);
  check_ready(bench, second, 1);
  check_ready(bench, third, 2);
  check_live_epoch(bench);

  // The silent source must hold references of the first spill past its end
  const auto& epochs = bench.runs_.back().epochs;
  uint64_t held = 0;
  for (const Bench::OutcomeEntry& entry : bench.outcome_log_)
    held += entry.epochs.decided() && entry.epochs.first == 0 && entry.outcome_cycle > epochs.end_cycle(0);
  bench.figure("references of the first spill decided after its end", static_cast<double>(held), "> 0");
  if (held == 0) bench.fail(bench.stimulus, "references of the first spill decided after its end", "none");
  bench.pass();
}

// STATISTICS EPOCHS AT LONG L

constexpr double kEpochRate = 0.05;  // primitives per cycle on each of the two links
constexpr uint64_t kEpochQuiet = 300;  // cycles without primitives before a run start

// The invariant of every counter set: references = no match + prescaled + accepted + dead, and for every
// condition raw = prescaled + accepted + dead
void expect_identity(Bench& bench, const std::map<uint32_t, uint32_t>& counters, const std::string& what) {
  uint64_t outcomes = uint64_t{counters.at(SGT_NOMATCH)} + counters.at(SGT_PRESCALED) + counters.at(SGT_ACCEPTED);
  for (int k = 0; k < sched::kNumCauses; ++k) outcomes += counters.at(SGT_DEAD(k));
  if (outcomes != counters.at(SGT_REFERENCES))
    bench.fail(bench.stimulus + ", " + what, "references = no match + prescaled + accepted + dead",
               "references " + std::to_string(counters.at(SGT_REFERENCES)) + ", sum " + std::to_string(outcomes));
  for (int c = 0; c < kConditions; ++c) {
    uint64_t sum = uint64_t{counters.at(SGT_COND_PRESCALED(c))} + counters.at(SGT_COND_ACCEPTED(c));
    for (int k = 0; k < sched::kNumCauses; ++k) sum += counters.at(SGT_COND_DEAD(c, k));
    if (sum != counters.at(SGT_COND_RAW(c)))
      bench.fail(bench.stimulus + ", " + what + ", condition " + std::to_string(c),
                 "raw = prescaled + accepted + dead",
                 "raw " + std::to_string(counters.at(SGT_COND_RAW(c))) + ", sum " + std::to_string(sum));
  }
}

// Reference source 0 and source 1 at 5 % a cycle each, one accept-all condition and, when prescaled, a second
// accept-all condition with PRESCALE 2 or 3. The links send heartbeats only until the rate is set.
Settings epoch_traffic_start(Bench& bench, uint32_t latency, bool prescaled) {
  Settings set;
  set.preset = (draw(bench.rng, 1u << 20) << 12) | 0x5A0;
  set.latency = latency;
  set.spacing = 6;
  set.ref_source = 0;
  set.link_timeout = 4000000;  // past the watchdog, so that the idle links never go down during the reads
  for (int s = 0; s < 2; ++s) {
    set.enable[s] = true;
    set.half_width[s] = 64 + static_cast<uint32_t>(draw(bench.rng, 449));
  }
  set.cond[0].enable = true;
  set.cond[0].prescale = 1;
  if (prescaled) {
    set.cond[1].enable = true;
    set.cond[1].prescale = 2 + static_cast<uint32_t>(draw(bench.rng, 2));
  }
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s = 0; s < 2; ++s) bench.make_phy(s, phy_config(s, set, 0, 0.0));
  std::ostringstream text;
  text << "reference source 0 and source 1 at 5 % a cycle, half-widths " << set.half_width[0] << " and "
       << set.half_width[1] << ", L " << latency << ", SPACING 6, accept-all condition 0";
  if (prescaled) text << " and accept-all condition 1 with PRESCALE " << set.cond[1].prescale;
  text << ", preset " << hex(set.preset);
  bench.stimulus = text.str();
  bench.run_start(set.preset);
  bench.start_sources();
  return set;
}

// Both links restart their scripts at now plus lead, as after a run start.
void resync_sources(Bench& bench, uint64_t lead) {
  for (int s = 0; s < 2; ++s) {
    bench.phy_now[s] = (bench.now + lead) & kCoarseMask;
    bench.phy[s]->resync();
  }
}

// Traffic of the new run, then the check of the run that the run start ended.
const Run& check_ended_run(Bench& bench, double rate) {
  bench.set_rate(rate);
  bench.run(3000);

  bench.drain();
  bench.check_before_runs();
  bench.check_run(0, false, true);
  return bench.runs_[0];
}

// The run start comes after a spill end whose bank still waits for the spill's reservations. The run start
// replaces that bank and ends its collection, so the flushes of the spill's candidates are lost, and the
// bank it latches takes the references after the spill end with the flushes of their candidates.
void test_flush_bank_epoch(Bench& bench) {
  const bool varied = draw(bench.rng, 3) != 0;  // the base stimulus on one seed in three, seed 1 among them
  Settings set = epoch_traffic_start(bench, 9600, varied);
  const uint64_t spill_cycles = varied ? 1500 + draw(bench.rng, 1001) : 2000;
  const uint64_t after_cycles = varied ? 400 + draw(bench.rng, 301) : 500;
  bench.stimulus += ", spill start, " + std::to_string(spill_cycles) + " cycles of traffic, spill stop, " +
                    std::to_string(after_cycles) + " more cycles of traffic, " + std::to_string(kEpochQuiet) +
                    " quiet cycles and a run start to a new preset";
  sgt_model::stats::BankFlags flags;
  flags.run_start_latch();
  bench.run(200);

  spill_start(bench);
  bench.set_rate(kEpochRate);
  bench.run(spill_cycles);
  spill_stop(bench);
  flags.spill_end_latch();
  expect_status(bench, "spill end with the reservations of the spill pending",
                SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE, flags.overwritten() ? SGT_STATUS_BANK_OVERWRITE : 0);
  bench.run(after_cycles);
  bench.set_rate(0);
  bench.run(kEpochQuiet / 2);
  set.preset = (set.preset + (uint64_t{1} << 28)) & kCoarseMask;
  bench.set_preset(set.preset);
  bench.run(kEpochQuiet / 2);
  expect_status(bench, "before the run start", SGT_STATUS_BANK_READY, 0);

  bench.run_start(set.preset);
  flags.run_start_latch();
  expect_status(bench, "after the run start", SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                SGT_STATUS_BANK_READY | (flags.overwritten() ? SGT_STATUS_BANK_OVERWRITE : 0));
  const std::map<uint32_t, uint32_t> bank = read_counters(bench, kBankOffset);
  flags.read_while_ready();
  expect_overwrite(bench, "bank latched at the run start read", flags);
  bench.capture_bank(0);
  resync_sources(bench, 0);
  const Run& ended = check_ended_run(bench, kEpochRate);
  const size_t last = ended.epochs.count() - 1;
  const CounterImage image = epoch_image(bench, last, 0);
  uint64_t lost = 0;
  for (const record::Prim& prim : ended.committed[0])
    lost += ended.epochs.of_time(prim.time) < last &&
            ended.cycle_of(sched::slot_of(prim.time, ended.latency_for(prim.time))) >= ended.end_cycle;
  bench.figure("references of the spill with their slot after the run start (model)", static_cast<double>(lost),
               "> 0");
  bench.figure("flushes in the bank latched at the run start (model)",
               static_cast<double>(image.exact(SGT_DEAD(sched::kFlush))), "> 0");
  if (lost == 0 || image.exact(SGT_DEAD(sched::kFlush)) == 0)
    bench.fail(bench.stimulus, "references of the spill and after it with their slots after the run start",
               std::to_string(lost) + " of the spill, " + std::to_string(image.exact(SGT_DEAD(sched::kFlush))) +
                   " flushes after it");
  compare_image(bench, image, bank, "bank latched at the run start");
  expect_identity(bench, bank, "bank latched at the run start");
  bench.check_flush_bank(0);

  bench.check_run(1, true, true);
  bench.check_records();
  bench.check_counters();
  bench.check_source_counters();
  expect_identity(bench, read_counters(bench, 0), "live counters of the new run");
  check_live_epoch(bench);
  bench.pass();
}

// Both links stamp their primitives 52 cycles ahead of now, inside the upper range limit, so references at
// and after a spill end may reach the condition stage before it and then belong to the spill's epoch. A run
// start follows the spill end while its reservations are pending, as in flush_bank_epoch, so the outcomes of
// the spill's epoch still to come are lost with its bank. The bank the run start latches must hold the other
// references from the spill end on with their outcomes and the flushes of their candidates, and keep the
// identity. A reference whose range of condition-stage cycles holds the spill end may count there or not.
void test_flush_bank_ahead(Bench& bench) {
  constexpr uint64_t kAhead = 52;
  constexpr double kAheadRate = 0.2;
  Settings set = epoch_traffic_start(bench, 9600, false);
  resync_sources(bench, kAhead);
  bench.stimulus += ", both source clocks " + std::to_string(kAhead) +
                    " cycles ahead of now, spill start, 2000 cycles at 20 % a cycle, spill stop, 500 more cycles, " +
                    std::to_string(kEpochQuiet) + " quiet cycles and a run start to a new preset";
  bench.run(200);
  spill_start(bench);
  bench.set_rate(kAheadRate);
  bench.run(2000);
  spill_stop(bench);
  bench.run(500);
  bench.set_rate(0);
  bench.run(kEpochQuiet / 2);
  set.preset = (set.preset + (uint64_t{1} << 28)) & kCoarseMask;
  bench.set_preset(set.preset);
  bench.run(kEpochQuiet / 2);
  bench.run_start(set.preset);
  const std::map<uint32_t, uint32_t> bank = read_counters(bench, kBankOffset);
  bench.capture_bank(0);
  resync_sources(bench, kAhead);
  const Run& ended = check_ended_run(bench, kAheadRate);
  const size_t last = ended.epochs.count() - 1;
  uint64_t ahead = 0;
  uint64_t certain = 0;
  for (const auto* log : {&bench.outcome_log_, &bench.tail_lost_log_})
    for (const Bench::OutcomeEntry& entry : *log) {
      if (ended.epochs.of_time(entry.ref_time) != last || entry.epochs.first == last) continue;
      ++ahead;
      certain += entry.epochs.decided();
    }
  bench.figure("references at or after the spill end whose condition stage may come before its cycle (model)",
               static_cast<double>(ahead), "> 0");
  bench.figure("of those, certainly before it", static_cast<double>(certain), "none set");
  if (ahead == 0)
    bench.fail(bench.stimulus, "references at or after the spill end whose condition stage may come before its cycle",
               "none");
  compare_image(bench, epoch_image(bench, last, 0), bank, "bank latched at the run start");
  expect_identity(bench, bank, "bank latched at the run start");
  bench.check_flush_bank(0);
  bench.check_run(1, true, true);
  bench.check_records();
  bench.check_counters();
  bench.pass();
}

// Six spills, each ending while the reservations of the one before are pending, so every spill end replaces a
// bank that is not ready and the outcomes still to come for it are lost. The bank of the last spill keeps
// every outcome of its references.
void test_bank_replaced_spills(Bench& bench) {
  constexpr int kSpills = 6;
  const uint32_t latency = 3000 + static_cast<uint32_t>(draw(bench.rng, 6601));
  epoch_traffic_start(bench, latency, false);
  bench.set_rate(kEpochRate);
  sgt_model::stats::BankFlags flags;
  flags.run_start_latch();
  std::ostringstream text;
  text << bench.stimulus << ", spills (cycles of spill and gap):";
  bench.run(300);
  for (int k = 0; k < kSpills; ++k) {
    const uint64_t length = 500 + draw(bench.rng, 1001);
    const uint64_t gap = 100 + draw(bench.rng, 401);
    text << " " << length << "/" << (k + 1 < kSpills ? std::to_string(gap) : "-");
    spill_start(bench);
    bench.run(length - kSpillPulse - 8);
    spill_stop(bench);
    flags.spill_end_latch();
    expect_status(bench, "spill end " + std::to_string(k + 1), SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                  flags.overwritten() ? SGT_STATUS_BANK_OVERWRITE : 0);
    if (k + 1 < kSpills) bench.run(gap - kSpillPulse - 8);
  }
  text << ", traffic for 300 cycles after the last spill end, then quiet links for L + 500 cycles";
  bench.stimulus = text.str();
  bench.run(300);
  bench.set_rate(0);

  ReadyWatch watch;
  watch.end_cycle = bench.runs_.back().epochs.end_cycle(kSpills - 1);
  const uint64_t quiet_end = bench.cycle + latency + 500;
  while (bench.cycle < quiet_end) {
    const uint64_t before = bench.cycle;
    if (status_of(bench) & SGT_STATUS_BANK_READY) {
      if (watch.first_ready == 0) watch.first_ready = bench.cycle;
    } else {
      watch.last_not_ready = before;
    }
    bench.run(kReadyPoll);
  }
  if (watch.first_ready == 0)
    bench.fail(bench.stimulus, "bank of the last spill ready within L + 500 cycles of the traffic end", "not ready");
  flags.ready();
  expect_status(bench, "bank of the last spill ready", SGT_STATUS_BANK_READY | SGT_STATUS_BANK_OVERWRITE,
                SGT_STATUS_BANK_READY | (flags.overwritten() ? SGT_STATUS_BANK_OVERWRITE : 0));
  const std::map<uint32_t, uint32_t> bank = read_counters(bench, kBankOffset);
  flags.read_while_ready();
  expect_overwrite(bench, "bank of the last spill read", flags);
  // Link events may still come during the reads, so the live set is compared after the drain
  const std::map<uint32_t, uint32_t> live = read_counters(bench, 0);

  bench.drain();
  bench.check_run(0, true, true);
  bench.check_records();

  // Every spill end but the first must come before the outcomes of the spill before it are complete
  const auto& epochs = bench.runs_.back().epochs;
  uint64_t lost = 0;
  for (size_t epoch = 0; epoch + 2 < epochs.count(); ++epoch) {
    const uint64_t stop = epochs.collection_end(epoch, ~0ULL);
    uint64_t last_outcome = 0;
    for (const Bench::OutcomeEntry& entry : bench.outcome_log_)
      if (entry.epochs.decided() && entry.epochs.first == epoch) {
        last_outcome = std::max(last_outcome, entry.outcome_cycle);
        lost += entry.outcome_cycle > stop;
      }
    if (last_outcome <= stop)
      bench.fail(bench.stimulus, "spill end " + std::to_string(epoch + 2) + " before the last outcome of spill " +
                                     std::to_string(epoch + 1),
                 "last outcome at cycle " + std::to_string(last_outcome) + ", spill end at cycle " + std::to_string(stop));
  }
  bench.figure("outcomes lost with the replaced banks (model)", static_cast<double>(lost), "> 0");

  compare_image(bench, epoch_image(bench, kSpills - 1), bank, "bank of the last spill");
  expect_identity(bench, bank, "bank of the last spill");
  expect_identity(bench, live, "live counters after the last spill");
  check_ready(bench, watch, kSpills - 1);
  check_live_epoch(bench);
  bench.pass();
}

// Reset in traffic with a spill active and a commit pending; the next run counts a spill under backpressure.
void test_spill_reset(Bench& bench) {
  TrafficOptions options;
  traffic_start(bench, options);
  bench.ready_probability = 0.8;
  spill_start(bench);
  bench.run(3000);
  bench.write(SGT_LATENCY, 500);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  bench.run(5000);
  expect_status(bench, "before the reset", SGT_STATUS_SPILL | SGT_STATUS_COMMIT_PENDING,
                SGT_STATUS_SPILL | SGT_STATUS_COMMIT_PENDING);
  bench.stimulus += ", reset in a spill with a COMMIT pending and TREADY random 0.8";
  bench.reset();
  expect_status(bench, "after the reset", 0xFFFFFFFFu, 0);
  for (uint32_t offset : {0u, kBankOffset})
    for (const auto& [addr, value] : read_counters(bench, offset))
      if (value != 0)
        bench.fail(bench.stimulus, sgt_model::stats::counter_name(addr) + (offset ? " in the bank" : "") + " 0 after reset",
                   std::to_string(value));
  if (bench.read(SGT_LATENCY) != 192) bench.fail(bench.stimulus, "LATENCY at its reset value 192 after reset", "other");

  traffic_start(bench, options);
  bench.stimulus += ", after a reset in a spill with a COMMIT pending, TREADY random 0.7";
  bench.ready_probability = 0.7;
  bench.predict_late = true;
  spill_start(bench);
  bench.run(15000);
  const ReadyWatch watch = spill_stop_quiet(bench, 192);
  spill_start(bench);
  const std::map<uint32_t, uint32_t> bank = read_counters(bench, kBankOffset);
  bench.run(8000);
  bench.drain();
  bench.check_run(0, true, true);
  bench.check_records();
  check_ready(bench, watch, 0);
  compare_image(bench, epoch_image(bench, 0), bank, "bank of the spill after the reset");
  check_live_epoch(bench);
  bench.pass();
}

// EFFICIENCY WITH LATE SOURCES

constexpr unsigned kOldEntries = 40;        // primitives a late source returns with, behind the frontier
constexpr uint64_t kOldEntriesFrom = 8000;  // cycles before now of the first, within ARRIVAL_WINDOW
constexpr uint64_t kOldEntriesApart = 100;  // cycles between them

// A silent late source returns with primitives far older than the frontier, in three frames of which only
// the last brings its watermark within LATE_TIMEOUT, and its rejoin discards them. Every discard counter
// is compared with the model.
void rejoin_with_old_entries(Bench& bench, int source) {
  bench.follow_rejoins = true;
  bench.make_script(source);
  bench.phy_now[source] = bench.now;
  bench.phy_active[source] = true;
  const uint64_t first = bench.now - kOldEntriesFrom;
  for (unsigned k = 0; k < kOldEntries; ++k)
    bench.script[source]->add(((first + kOldEntriesApart * k) << 8) + 128, static_cast<uint16_t>(k));
  bench.run(2000);
  bench.stimulus += ", then source " + std::to_string(source) + " returning with " + std::to_string(kOldEntries) +
                    " primitives from " + std::to_string(kOldEntriesFrom) + " cycles before now, " +
                    std::to_string(kOldEntriesApart) + " cycles apart";
  const Run& run = bench.runs_.back();
  const Bench::DiscardRange returned = bench.late_discards(bench.runs_.size() - 1, source, run.start_cycle, ~0ULL);
  std::printf("source %d: entries discarded in its late period %" PRIu64 " (model, of %zu committed), counter %u\n",
              source, returned.low, run.decision.committed(source).size(),
              bench.read(SGT_SRC_COUNTER(source, SGT_SRC_DISCARD)));
  bench.figure("entries discarded in the late period of the returning source (model)", static_cast<double>(returned.low),
               "> 1");
  if (returned.low <= 1)
    bench.fail(bench.stimulus, "a late period discarding more than one entry (model)", std::to_string(returned.low));

  sgt_model::DecisionCounts counts;
  run.decision.decide(&counts);
  if (counts.skip_unclear != 0)
    bench.fail(bench.stimulus, "a stimulus that decides whether each reference is skipped",
               std::to_string(counts.skip_unclear) + " references within the frontier margin of the model");
  for (int s = 0; s < kSources; ++s) {
    const uint32_t got = bench.read(SGT_SRC_COUNTER(s, SGT_SRC_DISCARD));
    Bench::DiscardRange want;
    if (s == run.settings.ref_source) {
      want.low = want.high = counts.skipped;
    } else {
      want = bench.late_discards(bench.runs_.size() - 1, s, run.start_cycle, ~0ULL);
      if (want.uncertain != 0)
        bench.fail(bench.stimulus + ", source " + std::to_string(s),
                   "a stimulus whose late-period primitives lie clear of the discard cutoff in the model",
                   std::to_string(want.uncertain) + " within the frontier bounds");
    }
    if (got < want.low || got > want.high)
      bench.fail(bench.stimulus + ", source " + std::to_string(s),
                 "entries discarded = " + std::to_string(want.low) +
                     (want.high != want.low ? " to " + std::to_string(want.high) : "") + " (model)",
                 std::to_string(got));
  }
}

// Pairs of the reference source and each measured source in turn, every measured source at its own time
// difference from the reference, while two enabled sources stay silent and late. Condition c requires the
// presence of measured source c + 1, so one reference measures thirteen differences at once. After the last
// round one of the late sources returns.
void efficiency_late_run(Bench& bench, uint32_t hw) {
  constexpr int kMeasured = 13;
  constexpr unsigned kPairs = 1000;
  const int span = 2 * static_cast<int>(2 * hw + 1);
  // Cycles between pairs: beyond the window of the neighbouring pair at any fine phase, within the link's 14
  // primitives a frame, and odd, so that the reference times pass through every cycle of a compare block.
  const unsigned fine = static_cast<unsigned>(kFine);
  const unsigned gap = std::max(3u, (static_cast<unsigned>(span) + hw + fine) / fine + 1) | 1u;
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.ref_source = 0;
  set.latency = 192;
  set.link_timeout = 16000;
  for (int s = 0; s < kSources; ++s) {
    set.enable[s] = true;
    set.half_width[s] = hw;
    set.late_timeout[s] = 192;
  }
  for (int c = 0; c < kMeasured; ++c) {
    set.cond[c].enable = true;
    set.set_code(c, SGT_FLAG_PRESENCE(c + 1), SGT_CODE_REQUIRE);
  }
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN);
  for (int s = 0; s <= kMeasured; ++s) bench.make_script(s);
  bench.stimulus = "reference source 0 and sources 1 to 13 in pairs, half-width " + std::to_string(hw) +
                   " fine steps, sources 14 and 15 enabled and silent, " + std::to_string(kPairs) +
                   " pairs per time difference at any fine phase, " + std::to_string(gap) + " cycles between pairs";
  bench.run_start(set.preset);
  bench.start_sources();
  bench.run(600);

  // Every difference once, dealt to the measured sources in random order
  std::vector<int> differences;
  for (int dt = -span; dt <= span; ++dt) differences.push_back(dt);
  std::shuffle(differences.begin(), differences.end(), bench.rng);
  struct Round {
    uint64_t first;  // reference times of the round
    uint64_t last;
    std::array<int, kMeasured> dt;
    std::array<uint32_t, kMeasured> raw;
    uint32_t references;
  };
  std::vector<Round> rounds;
  std::map<int, BlockCrossings> crossings;
  std::array<uint32_t, kMeasured> raw_before{};
  uint32_t refs_before = bench.read(SGT_REFERENCES);
  for (size_t next = 0; next < differences.size();) {
    Round round{};
    round.dt.fill(INT32_MIN);
    for (int c = 0; c < kMeasured && next < differences.size(); ++c) round.dt[c] = differences[next++];
    const uint64_t base = bench.now + 40;
    for (unsigned k = 0; k < kPairs; ++k) {
      const uint64_t t = (((base + gap * k) << 8) + draw(bench.rng, kFine)) & kTimeMask;
      if (k == 0) round.first = t;
      round.last = t;
      bench.script[0]->add(t, static_cast<uint16_t>(k));
      for (int c = 0; c < kMeasured; ++c)
        if (round.dt[c] != INT32_MIN) {
          bench.script[c + 1]->add(sgt_model::decision_time_add(t, round.dt[c]), static_cast<uint16_t>(k));
          crossings[round.dt[c]].add(t, round.dt[c], hw);
        }
    }
    bench.run(40 + gap * kPairs + 400);
    const uint32_t refs = bench.read(SGT_REFERENCES);
    round.references = refs - refs_before;
    refs_before = refs;
    for (int c = 0; c < kMeasured; ++c) {
      const uint32_t raw = bench.read(SGT_COND_RAW(c));
      round.raw[c] = raw - raw_before[c];
      raw_before[c] = raw;
    }
    rounds.push_back(round);
  }

  // Model counts per round and condition
  const Run& run = bench.runs_.back();
  const std::vector<DecisionResult> results = run.decision.decide(nullptr);
  size_t index = 0;
  std::map<int, double> curve;
  for (const Round& round : rounds) {
    std::array<uint32_t, kMeasured> model{};
    uint32_t references = 0;
    while (index < results.size() && tdiff(results[index].ref_time, round.first) < 0) ++index;
    for (; index < results.size() && tdiff(results[index].ref_time, round.last) <= 0; ++index) {
      ++references;
      if ((results[index].late & 0xC000u) != 0xC000u)
        bench.fail(bench.stimulus + ", reference " + hex(results[index].ref_time), "sources 14 and 15 late (model)",
                   "late mask " + hex(results[index].late));
      for (int c = 0; c < kMeasured; ++c) model[c] += (results[index].matched >> c) & 1u;
    }
    if (round.references != kPairs || references != kPairs)
      bench.fail(bench.stimulus + ", round from reference " + hex(round.first),
                 std::to_string(kPairs) + " references (model " + std::to_string(references) + ")",
                 std::to_string(round.references));
    for (int c = 0; c < kMeasured; ++c) {
      if (round.dt[c] == INT32_MIN) continue;
      if (round.raw[c] != model[c])
        bench.fail(bench.stimulus + ", source " + std::to_string(c + 1) + " at dt " + std::to_string(round.dt[c]),
                   std::to_string(model[c]) + " coincidences (condition " + std::to_string(c) + " raw)",
                   std::to_string(round.raw[c]));
      curve[round.dt[c]] = static_cast<double>(round.raw[c]) / kPairs;
    }
  }
  for (int s : {14, 15}) {
    const uint32_t status = bench.read(SGT_SOURCE_STATUS(s));
    if (!(status & 1u)) bench.fail(bench.stimulus, "SOURCE_STATUS of silent source " + std::to_string(s) + " late", hex(status));
  }
  rejoin_with_old_entries(bench, 14);

  double plateau = 1.0;
  double outside = 0.0;
  int edges = 0;
  double previous = -1;
  for (const auto& point : curve) {
    if (std::abs(point.first) <= static_cast<int>(hw))
      plateau = std::min(plateau, point.second);
    else
      outside = std::max(outside, point.second);
    if (previous >= 0 && ((previous < 0.001 && point.second > 0.999) || (previous > 0.999 && point.second < 0.001)))
      ++edges;
    previous = point.second;
  }
  for (const auto& point : curve)
    if (std::abs(std::abs(point.first) - static_cast<int>(hw)) <= 1)
      std::printf("  dt %+5d  efficiency %.4f\n", point.first, point.second);
  const std::string width = " at half-width " + std::to_string(hw) + " with two late sources";

  // BLOCK CROSSINGS
  BlockCrossings crossed;
  size_t uncrossed = 0;
  for (const auto& each : crossings) {
    crossed += each.second;
    uncrossed += each.second.pairs == 0;
  }
  bench.figure("pairs reaching a neighbouring compare block" + width, static_cast<double>(crossed.pairs), "> 0");
  bench.figure("time differences without such a pair" + width, static_cast<double>(uncrossed), "0");
  bench.figure("primitives in the window in a neighbouring block" + width, static_cast<double>(crossed.inside), "> 0");
  bench.figure("primitives past the window edge in the neighbouring block it reaches" + width,
               static_cast<double>(crossed.beyond), "> 0");
  if (uncrossed != 0 || crossed.inside == 0 || crossed.beyond == 0)
    bench.fail(bench.stimulus, "pairs across a compare block at every time difference, inside the window and past its edge",
               std::to_string(uncrossed) + " differences without one, " + std::to_string(crossed.inside) +
                   " inside, " + std::to_string(crossed.beyond) + " past the edge");

  bench.figure("plateau efficiency" + width, plateau, "> 0.999");
  bench.figure("efficiency outside the window" + width, outside, "< 0.001");
  bench.figure("window edges of one fine step" + width, edges, "2");
  if (curve.size() != differences.size() || plateau <= 0.999 || outside >= 0.001 || edges != 2)
    bench.fail(bench.stimulus, "plateau > 0.999, outside < 0.001 and two edges of one fine step over " +
                                   std::to_string(differences.size()) + " differences",
               "plateau " + std::to_string(plateau) + ", outside " + std::to_string(outside) + ", sharp edges " +
                   std::to_string(edges) + " over " + std::to_string(curve.size()) + " differences");
  bench.pass();
}

void test_efficiency_late(Bench& bench) { efficiency_late_run(bench, 64); }
void test_efficiency_late_768(Bench& bench) {
  bench.watchdog = 20000000;
  efficiency_late_run(bench, 768);
}

// LINK-DOWN AT A SPILL END

// Source 1 (LINK_TIMEOUT 300, disabled, so that its silence does not hold the frontier) falls silent after a
// good frame whose trailer is on the link in cycle a, so its link-down falls due in cycle D = a + 301. A
// header with the foreign source ID 5 comes on its link in cycle D - 1, D or D + 1, one run each, and fails
// as malformed. A declaration due in the cycle of a failing word takes the next cycle without one. A spill
// stop pulse makes D + 1 the spill-end cycle, and each event before it must be in the bank and each in it
// in the live set.
void test_link_down_error_boundary(Bench& bench) {
  constexpr uint32_t kLinkTimeout = 300;
  constexpr int kSilent = 1;
  std::string expected;
  std::string observed;
  std::string shape;
  for (int shift = -1; shift <= 1; ++shift) {
    Settings set;
    set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
    set.enable[0] = true;
    set.half_width[0] = 64;
    bench.reset();
    bench.configure(set);
    // LINK_TIMEOUT is written last, so that no source is declared down before the run start restarts its count.
    bench.write(SGT_LINK_TIMEOUT, kLinkTimeout);
    bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    for (int s : {0, kSilent}) bench.make_script(s);
    bench.run_start(set.preset);
    bench.start_sources();
    bench.stimulus = "source 0 enabled and source 1 disabled, both with heartbeats only, LINK_TIMEOUT 300, preset " +
                     hex(set.preset) + ", spill start, then source 1 silent after a good frame";
    shape = bench.stimulus;
    bench.run(200);
    bench.spill_pulse(true);
    bench.run(20);

    // Source 1 falls silent right after the trailer of a frame, two cycles after its heartbeat word.
    uint64_t heartbeat = ~0ULL;
    uint64_t last_trailer = ~0ULL;
    for (uint64_t i = 0; i < 100 && last_trailer == ~0ULL; ++i) {
      bench.step();
      const uint64_t word_cycle = bench.cycle - 1;
      const bool valid = ((bench.top->link_valid_i >> kSilent) & 1u) != 0;
      const bool ctrl = ((bench.top->link_ctrl_i >> kSilent) & 1u) != 0;
      if (valid && ctrl && (bench.top->link_data_i[kSilent] >> 28) == 0x2) heartbeat = word_cycle;
      if (valid && ctrl && heartbeat != ~0ULL && word_cycle == heartbeat + 2) last_trailer = word_cycle;
    }
    bench.script[kSilent]->silence(bench.now, bench.now + 1000000);
    if (last_trailer == ~0ULL) bench.fail(bench.stimulus, "a frame of source 1 before its silence", "none");
    const uint64_t due = last_trailer + kLinkTimeout + 1;
    const uint64_t header = due + shift;
    const uint64_t spill_end = due + 1;
    bench.stimulus += " (trailer in cycle " + std::to_string(last_trailer) + ", link-down due in cycle " +
                      std::to_string(due) + "), a header with source ID 5 on its link in cycle " +
                      std::to_string(header) + " and a spill stop pulse making cycle " + std::to_string(spill_end) +
                      " the spill-end cycle";

    // Expected cycles from the stimulus and the link-down rule
    const uint64_t declared = header == due ? due + 1 : due;
    const uint32_t want_bank_down = declared < spill_end ? 1 : 0;
    const uint32_t want_bank_malformed = header < spill_end ? 1 : 0;

    bench.run(spill_end - kSpillSeen - bench.cycle);
    bench.spill_pulse(false);
    bench.run(header - bench.cycle);
    bench.script[kSilent] = std::make_unique<ScriptSource>(5, 0);
    bench.script[kSilent]->start_now();
    bench.run(60);
    const uint64_t limit = bench.cycle + 400;
    while ((bench.read(SGT_STATUS) & SGT_STATUS_BANK_READY) == 0)
      if (bench.cycle > limit) bench.fail(bench.stimulus, "bank ready (STATUS[3]) within 400 cycles", "not ready");
    const uint32_t bank_down = bench.read(SGT_BANK(SGT_SRC_COUNTER(kSilent, SGT_SRC_LINK_DOWN)));
    const uint32_t live_down = bench.read(SGT_SRC_COUNTER(kSilent, SGT_SRC_LINK_DOWN));
    const uint32_t bank_malformed = bench.read(SGT_BANK(SGT_SRC_COUNTER(kSilent, SGT_SRC_MALFORMED)));
    std::printf("header in cycle %" PRIu64 ", link-down due in cycle %" PRIu64 ", spill-end cycle %" PRIu64
                ": link-down declarations bank %u, live %u; malformed frames in the bank %u\n",
                header, due, spill_end, bank_down, live_down, bank_malformed);
    if (bank_down != want_bank_down || live_down != 1 - want_bank_down || bank_malformed != want_bank_malformed) {
      const std::string where = "header in cycle " + std::to_string(header) + ": ";
      expected += (expected.empty() ? "" : "; ") + where + "declaration in cycle " + std::to_string(declared) +
                  ", bank " + std::to_string(want_bank_down) + ", live " + std::to_string(1 - want_bank_down) +
                  ", malformed in the bank " + std::to_string(want_bank_malformed);
      observed += (observed.empty() ? "" : "; ") + where + "bank " + std::to_string(bank_down) + ", live " +
                  std::to_string(live_down) + ", malformed in the bank " + std::to_string(bank_malformed);
    }
  }
  bench.stimulus = shape + ", in three runs a foreign header 1 cycle before, in or 1 cycle after the cycle its "
                           "link-down falls due, with the spill-end cycle 1 cycle after it";
  if (!expected.empty()) bench.fail(bench.stimulus, expected, observed);
  bench.pass();
}

// LATE DECLARATION AND REJOIN AT A SPILL END

// Heartbeat watermark and trailer cycle of the next frame of a source, read from its link
struct FrameSeen {
  uint64_t watermark = 0;
  uint64_t trailer = ~0ULL;
};

FrameSeen next_frame(Bench& bench, int s, uint64_t within) {
  FrameSeen seen;
  uint64_t heartbeat = ~0ULL;
  for (uint64_t limit = bench.cycle + within; bench.cycle < limit;) {
    bench.step();
    const uint64_t word_cycle = bench.cycle - 1;
    const bool valid = ((bench.top->link_valid_i >> s) & 1u) != 0;
    const bool ctrl = ((bench.top->link_ctrl_i >> s) & 1u) != 0;
    const uint32_t data = bench.top->link_data_i[s];
    if (valid && ctrl && (data >> 28) == 0x2) {
      heartbeat = word_cycle;
      seen.watermark = static_cast<uint64_t>(data & 0xFFFFu) << 32;
    }
    if (valid && !ctrl && heartbeat != ~0ULL && word_cycle == heartbeat + 1) seen.watermark |= data;
    if (valid && ctrl && heartbeat != ~0ULL && word_cycle == heartbeat + 2) {
      seen.trailer = word_cycle;
      return seen;
    }
  }
  bench.fail(bench.stimulus, "a frame of source " + std::to_string(s) + " within " + std::to_string(within) +
                                 " cycles",
             "none");
}

// Source 1 (LATE_TIMEOUT 200) sends heartbeats and falls silent after a frame with watermark W, so its late
// condition first holds in the cycle t in which now = W + 201 cycles. It then sends heartbeats again, and
// the first frame after the declaration, with its trailer in cycle c, rejoins it: the rejoin is decided in
// cycle c + 9. Both events take the cycle after their decision. In six runs a spill stop pulse makes the
// spill-end cycle t, t + 1 or t + 2 for the declaration and c + 9, c + 10 or c + 11 for the rejoin. An
// event before the spill-end cycle is counted in the bank and one in it or later in the live set.
void test_late_rejoin_boundary(Bench& bench) {
  constexpr uint32_t kTimeout = 200;
  constexpr int kSource = 1;
  std::string expected;
  std::string observed;
  std::string shape;
  for (int rejoin = 0; rejoin < 2; ++rejoin) {
    for (uint64_t offset = 0; offset < 3; ++offset) {
      Settings set;
      set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
      for (int s : {0, kSource}) {
        set.enable[s] = true;
        set.half_width[s] = 64;
      }
      set.late_timeout[kSource] = kTimeout;
      bench.reset();
      bench.configure(set);
      bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
      for (int s : {0, kSource}) bench.make_script(s);
      bench.run_start(set.preset);
      bench.start_sources();
      bench.stimulus = "sources 0 and 1 with heartbeats only, LATE_TIMEOUT 200 on source 1, preset " +
                       hex(set.preset) + ", spill start, then source 1 silent after a frame";
      shape = bench.stimulus;
      bench.run(200);
      bench.spill_pulse(true);
      bench.run(20);
      const FrameSeen last = next_frame(bench, kSource, 100);
      bench.script[kSource]->silence(bench.now, bench.now + 1000);
      const uint64_t target_now = (last.watermark >> 8) + kTimeout + 1;
      const uint64_t declared = bench.cycle + (target_now - bench.now);
      uint64_t event = declared;
      std::string name = "late declaration";
      uint32_t counter = SGT_SRC_LATE;
      if (rejoin != 0) {
        bench.run(declared + 40 - bench.cycle);
        bench.script[kSource] = std::make_unique<ScriptSource>(static_cast<uint8_t>(kSource), 0);
        bench.script[kSource]->start_now();
        const FrameSeen back = next_frame(bench, kSource, 40);
        event = back.trailer + 9;
        name = "rejoin";
        counter = SGT_SRC_REJOIN;
      }
      const uint64_t spill_end = event + offset;
      const uint64_t counted = event + 1;
      if (spill_end < bench.cycle + kSpillSeen)
        bench.fail(bench.stimulus, "a spill stop pulse still to come for cycle " + std::to_string(spill_end), "late");
      bench.run(spill_end - kSpillSeen - bench.cycle);
      bench.spill_pulse(false);
      bench.run(80);
      const uint64_t limit = bench.cycle + 400;
      while ((bench.read(SGT_STATUS) & SGT_STATUS_BANK_READY) == 0)
        if (bench.cycle > limit) bench.fail(bench.stimulus, "bank ready (STATUS[3]) within 400 cycles", "not ready");
      const uint32_t bank = bench.read(SGT_BANK(SGT_SRC_COUNTER(kSource, counter)));
      const uint32_t live = bench.read(SGT_SRC_COUNTER(kSource, counter));
      const bool in_bank = counted < spill_end;
      std::printf("%s of source 1 decided in cycle %" PRIu64 ", spill-end cycle %" PRIu64 ": bank %u, live %u\n",
                  name.c_str(), event, spill_end, bank, live);
      if (bank != (in_bank ? 1u : 0u) || live != (in_bank ? 0u : 1u)) {
        const std::string where = name + " decided in cycle " + std::to_string(event) + " (taking cycle " +
                                  std::to_string(counted) + ") with the spill-end cycle " +
                                  std::to_string(spill_end) + ": ";
        expected += (expected.empty() ? "" : "; ") + where + (in_bank ? "bank 1, live 0" : "bank 0, live 1");
        observed += (observed.empty() ? "" : "; ") + where + "bank " + std::to_string(bank) + ", live " +
                    std::to_string(live);
      }
    }
  }
  bench.stimulus = shape + ", in six runs a spill-end cycle 0 to 2 cycles after the late declaration or the rejoin";
  if (!expected.empty()) bench.fail(bench.stimulus, expected, observed);
  bench.pass();
}

const TestRegistrar kSpillTests({
    {"linkfail_192", test_linkfail_192},
    {"linkfail_9600", test_linkfail_9600},
    {"spill_commit", test_spill_commit},
    {"spill_edges", test_spill_edges},
    {"spill_bank", test_spill_bank},
    {"flush_bank_epoch", test_flush_bank_epoch},
    {"flush_bank_ahead", test_flush_bank_ahead},
    {"bank_replaced_spills", test_bank_replaced_spills},
    {"spill_reset", test_spill_reset},
    {"spill_commit_held", test_spill_commit_held},
    {"spill_write_refused", test_spill_write_refused},
    {"efficiency_late", test_efficiency_late},
    {"commit_all_late", test_commit_all_late},
    {"efficiency_late_768", test_efficiency_late_768},
    {"link_down_error_boundary", test_link_down_error_boundary},
    {"late_rejoin_boundary", test_late_rejoin_boundary},
});

}  // namespace
}  // namespace sgt_top
