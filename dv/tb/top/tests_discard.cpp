#include "top_bench.h"

namespace sgt_top {
namespace {

constexpr int kLate = 1;
constexpr int kKeeping = 2;
constexpr uint32_t kLateHalfWidth = 512;
constexpr uint32_t kRaisedHalfWidth = 768;
constexpr uint32_t kLateTimeout = 200;
constexpr uint32_t kLatency = 1000;
constexpr uint64_t kCountsPerCycle = 3;
constexpr uint64_t kSoonAfter = 32;  // cycles from a rejoining commit to a declaration that follows it

uint64_t fine(uint64_t coarse, int64_t offset) {
  return ((coarse << 8) + static_cast<uint64_t>(offset)) & kTimeMask;
}

// SET-UP

// Reference source 0 with HALF_WIDTH 64, the late source 1 with 512 and LATE_TIMEOUT 200, and source 2 with
// 128 keeping up. Condition c requires the presence of source c.
uint64_t discard_start(Bench& bench, Settings* out) {
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.latency = kLatency;
  set.link_timeout = 0xFFFFFF;
  for (int s : {0, kLate, kKeeping}) set.enable[s] = true;
  set.half_width[0] = 64;
  set.half_width[kLate] = kLateHalfWidth;
  set.half_width[kKeeping] = 128;
  set.late_timeout[kLate] = kLateTimeout;
  for (int c = 0; c < 3; ++c) {
    set.cond[c].enable = true;
    set.set_code(c, SGT_FLAG_PRESENCE(c), SGT_CODE_REQUIRE);
  }
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s : {0, kLate, kKeeping}) bench.make_script(s);
  bench.follow_rejoins = true;
  bench.run_start(set.preset);
  bench.start_sources();
  bench.stimulus = "reference source 0 (HALF_WIDTH 64), source 1 (HALF_WIDTH 512, LATE_TIMEOUT 200) and source 2 "
                   "(HALF_WIDTH 128), preset " + hex(set.preset) + ", L " + std::to_string(kLatency);
  *out = set;
  return bench.now;
}

// Five references 60 cycles apart from the given coarse time, each with a primitive of source 2 and, when
// asked, one of the late source
void references(Bench& bench, uint64_t first, bool late_too) {
  for (uint16_t k = 0; k < 5; ++k) {
    const uint64_t coarse = first + 60 * k;
    bench.script[0]->add(fine(coarse, 100), k);
    bench.script[kKeeping]->add(fine(coarse, 130), k);
    if (late_too) bench.script[kLate]->add(fine(coarse, 90), k);
  }
}

// The reference R = {pin, 100}, after which the reference source's watermark stays at H = {pin + 1, 0}
// until the given coarse time. H passes R by more than the reference source's half-width, so R starts and
// the frontier then lies in [R, H].
void pin_frontier(Bench& bench, uint64_t pin, uint64_t until) {
  bench.script[0]->add(fine(pin, 100), 0x100);
  bench.script[kKeeping]->add(fine(pin, 130), 0x100);
  bench.script[0]->hold(pin + 1, until);
}

// CHECKS

struct PeriodCount {
  uint64_t counted = 0;
  uint64_t earliest = ~0ULL;  // first cycle in which a count can be made
};

// A late source's discard counter against the model, in the live set of the last run or in the bank that
// the next run start latched
PeriodCount expect_discards(Bench& bench, size_t index, bool bank, int source = kLate) {
  const Run& run = bench.runs_[index];
  const Bench::DiscardRange want = bench.late_discards(index, source, run.start_cycle, ~0ULL);
  if (want.uncertain != 0)
    bench.fail(bench.stimulus, "a stimulus whose late-period primitives lie clear of the discard cutoff in the model",
               std::to_string(want.uncertain) + " within the frontier bounds");
  PeriodCount count;
  count.counted = want.low;
  const uint64_t end = std::min(run.end_cycle, bench.cycle);
  for (const sgt_model::DecisionDiscard& discard : run.decision.late_discards(source, end))
    count.earliest = std::min(count.earliest, discard.first_cycle);

  const uint32_t address = SGT_SRC_COUNTER(source, SGT_SRC_DISCARD);
  const uint32_t got = bench.read(bank ? SGT_BANK(address) : address);
  const std::string name = "source " + std::to_string(source);
  const std::string where = bank ? " in the bank latched at the run start" : "";
  const std::string range = std::to_string(want.low) + (want.high != want.low ? " to " + std::to_string(want.high) : "");
  std::printf("%s entries discarded in late periods%s: model %s, counter %u\n", name.c_str(), where.c_str(),
              range.c_str(), got);
  bench.figure("entries discarded in the late periods of " + name + where + " (counter)", got, "model " + range);
  if (got < want.low || got > want.high)
    bench.fail(bench.stimulus, name + " entries discarded in late periods" + where + " = " + range + " (model)",
               std::to_string(got));
  return count;
}

// The period must leave primitives on both sides of the cutoff.
void expect_both_sides(Bench& bench, const PeriodCount& count, uint64_t period_prims) {
  const uint64_t kept = period_prims - std::min(period_prims, count.counted);
  bench.figure("primitives of the late period below the cutoff (model)", static_cast<double>(count.counted), "> 0");
  bench.figure("primitives of the late period at or above it (model)", static_cast<double>(kept), "> 0");
  if (count.counted == 0 || kept == 0)
    bench.fail(bench.stimulus, "a late period with primitives on both sides of its cutoff in the model",
               std::to_string(count.counted) + " below, " + std::to_string(kept) + " above");
}

const sgt_model::DecisionLateEpisode& only_period(Bench& bench, size_t index) {
  const auto& episodes = bench.runs_[index].decision.late_episodes(kLate);
  if (episodes.size() != 1)
    bench.fail(bench.stimulus, "one late period of source 1 (model)", std::to_string(episodes.size()));
  return episodes.front();
}

// LATE PERIOD WITH A REJOIN

// Source 1 falls silent and is declared late. While the reference source holds the frontier in [R, H],
// it sends five old primitives, then a frame with four primitives below R - 512 and five at or above
// H - 512 whose watermark rejoins it.
void test_late_discard_both_sides(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  const uint64_t pin = start + 1000;
  references(bench, start + 100, true);
  pin_frontier(bench, pin, start + 1700);
  bench.script[kLate]->silence(start + 500, start + 1300);
  bench.script[kLate]->hold(pin - 3, start + 1400);
  for (uint64_t coarse : {600, 700, 800, 900, 950}) bench.script[kLate]->add(fine(start + coarse, 10), 0x200);
  for (int64_t offset : {-700, -650, -600, -520, -150, -60, 250, 456}) bench.script[kLate]->add(fine(pin, offset), 0x300);
  bench.script[kLate]->add(fine(pin + 200, 50), 0x300);
  references(bench, start + 1800, true);
  bench.stimulus += ", source 1 silent for 800 cycles, then 5 old primitives while late and a rejoining frame with "
                    "4 primitives 108 or more fine steps below R - 512 and 5 at H - 406 or later, with the reference "
                    "source's watermark held at H = R + 156 from R on";
  bench.run(2600);
  const sgt_model::DecisionLateEpisode& period = only_period(bench, 0);
  if (!period.rejoined) bench.fail(bench.stimulus, "a rejoin of source 1 (model)", "still late");
  std::printf("source 1 declared late in cycle %" PRIu64 ", rejoins in cycle %" PRIu64 " (model)\n", period.declared_cycle,
              period.rejoin_cycle);
  bench.drain();
  const PeriodCount count = expect_discards(bench, 0, false);
  expect_both_sides(bench, count, 14);
  traffic_verify(bench, true);
  bench.pass();
}

// LATE PERIOD WITHOUT A REJOIN

// Source 1 falls silent and is declared late, then sends four primitives below R - 512 and three at or
// above H - 512, keeping its watermark below R. The run start or the disable comes 900 cycles later with
// the frontier still held.
uint64_t period_without_rejoin(Bench& bench, uint64_t start, uint64_t pin) {
  references(bench, start + 100, true);
  pin_frontier(bench, pin, start + 2600);
  bench.script[kLate]->silence(start + 500, start + 1300);
  bench.script[kLate]->hold(pin, start + 2800);
  for (uint64_t coarse : {600, 800}) bench.script[kLate]->add(fine(start + coarse, 10), 0x200);
  for (int64_t offset : {-700, -520, -150, -60, -10}) bench.script[kLate]->add(fine(pin, offset), 0x300);
  bench.stimulus += ", source 1 silent for 800 cycles, then while late 4 primitives below R - 512 and 3 at "
                    "H - 406 or later with its watermark held at R - 100, the reference source's watermark held at "
                    "H = R + 156 from R on";
  bench.run(start + 2200 - bench.now);
  if (!bench.runs_.back().decision.is_late(kLate)) bench.fail(bench.stimulus, "source 1 late (model)", "not late");
  return 7;
}

void test_late_discard_run_start(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  const uint64_t period_prims = period_without_rejoin(bench, start, start + 1000);
  set.preset = (set.preset + (uint64_t{1} << 30)) & kCoarseMask;
  bench.stimulus += ", run start to preset " + hex(set.preset) + " while source 1 is late";
  bench.set_preset(set.preset);
  bench.run_start(set.preset);
  const uint64_t ended = bench.runs_[0].end_cycle;
  for (int s : {0, kLate, kKeeping}) bench.make_script(s);
  bench.start_sources();
  references(bench, bench.now + 200, true);
  bench.run(1000);
  bench.drain();
  const sgt_model::DecisionLateEpisode& period = only_period(bench, 0);
  if (period.rejoined || period.end_cycle != ended)
    bench.fail(bench.stimulus, "the late period of source 1 ended by the run start in cycle " + std::to_string(ended) +
                                   " (model)",
               period.rejoined ? "rejoined" : "ended in cycle " + std::to_string(period.end_cycle));
  const PeriodCount count = expect_discards(bench, 0, true);
  expect_both_sides(bench, count, period_prims);
  traffic_verify(bench, true);
  bench.pass();
}

// After the disable the reference source lets the frontier go, so the three primitives left above the
// cutoff fall below it, and source 1 sends three more old primitives.
void test_late_discard_disable(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  const uint64_t period_prims = period_without_rejoin(bench, start, start + 1000);
  for (uint64_t coarse : {1100, 1200, 1300}) bench.script[kLate]->add(fine(start + coarse, 10), 0x400);
  references(bench, start + 3000, false);
  Settings next = set;
  next.enable[kLate] = false;
  bench.stimulus += ", COMMIT while stopped disabling source 1 while it is late, then the frontier released and 3 "
                    "more old primitives of source 1";
  bench.commit_stopped(next);
  const uint64_t disabled = bench.runs_[0].decision.late_episodes(kLate).front().end_cycle;
  bench.run(1500);
  bench.drain();
  const sgt_model::DecisionLateEpisode& period = only_period(bench, 0);
  if (period.rejoined || period.end_cycle == UINT64_MAX)
    bench.fail(bench.stimulus, "the late period of source 1 ended by the disable (model)",
               period.rejoined ? "rejoined" : "still open");
  std::printf("late period of source 1 from cycle %" PRIu64 " ended by the disable in cycle %" PRIu64 "\n",
              period.declared_cycle, disabled);
  const PeriodCount count = expect_discards(bench, 0, false);
  expect_both_sides(bench, count, period_prims);
  traffic_verify(bench, true);
  bench.pass();
}

// CATCH-UP AFTER A REJOIN

constexpr uint64_t kBacklog = 600;  // primitives of the late period that the cutoff passes in one step

struct CatchUp {
  uint64_t backlog = kBacklog;
  uint64_t release = 3400;  // end of the hold at H2
  uint64_t rejoin = 3090;   // end of the hold of source 1
};

// Source 1 falls silent and is declared late. While the reference source holds the frontier at
// H1 = {start + 801, 0}, it sends the backlog between H1 - 400 and H1 - 261, above the cutoff and below
// its watermark {start + 800, 0}, which is more than LATE_TIMEOUT old by then. The reference source then
// sends R2 at {start + 2700, 100} and holds H2 = {start + 2701, 0}, so the frontier jumps and the cutoff
// passes the whole backlog at once. Source 1 sends its rejoining frame at {start + rejoin}, by default 90
// cycles later, while at three counts a cycle most of the backlog is still to be counted.
void catch_up_period(Bench& bench, uint64_t start, const CatchUp& shape = CatchUp()) {
  references(bench, start + 100, true);
  pin_frontier(bench, start + 800, start + 3000);
  pin_frontier(bench, start + 2700, start + shape.release);
  bench.script[kLate]->silence(start + 500, start + 1100);
  bench.script[kLate]->hold(start + 800, start + shape.rejoin);
  for (uint64_t k = 0; k < shape.backlog; ++k)
    bench.script[kLate]->add(fine(start + 799, 112 + static_cast<int64_t>(k * 140 / shape.backlog)),
                             static_cast<uint16_t>(k));
  bench.stimulus += ", source 1 silent for 600 cycles, then while late " + std::to_string(shape.backlog) +
                    " primitives just above the cutoff with the frontier held at {start + 801, 0}, the frontier "
                    "then moved to {start + 2701, 0} and source 1 rejoining " +
                    std::to_string(shape.rejoin - 3000) + " cycles later, start " + hex(start);
}

uint64_t wait_rejoin(Bench& bench, size_t periods) {
  const auto& episodes = bench.runs_.back().decision.late_episodes(kLate);
  const uint64_t limit = bench.cycle + 5000;
  while (bench.cycle < limit && !(episodes.size() >= periods && episodes[periods - 1].rejoined)) bench.run(1);
  if (episodes.size() < periods || !episodes[periods - 1].rejoined)
    bench.fail(bench.stimulus, "rejoin " + std::to_string(periods) + " of source 1 (model)", "none");
  return episodes[periods - 1].rejoin_cycle;
}

// Entries of the first period that, at three counts a cycle from the earliest, cannot have been counted
// by the given cycle
void expect_catch_up(Bench& bench, const PeriodCount& count, uint64_t at, const std::string& what) {
  const uint64_t made = at >= count.earliest ? kCountsPerCycle * (at - count.earliest + 1) : 0;
  const uint64_t left = count.counted > made ? count.counted - made : 0;
  bench.figure("entries of the first late period still to count at " + what + " (model, three a cycle)",
               static_cast<double>(left), "> 0");
  if (left == 0)
    bench.fail(bench.stimulus, what + " while the first period's entries are still being counted",
               std::to_string(count.counted) + " entries countable from cycle " + std::to_string(count.earliest) +
                   ", " + what + " in cycle " + std::to_string(at));
}

// The rejoining frame carries one primitive above the cutoff, and its watermark {start + 2910, 0} is 194
// cycles old at the rejoin, so source 1 is declared late again a few cycles after it. A heartbeat after
// the hold at that watermark ends rejoins it a second time.
void test_late_discard_second_rejoin(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  catch_up_period(bench, start);
  bench.script[kLate]->hold(start + 2910, start + 3150);
  bench.script[kLate]->add(fine(start + 2701, 100), 0x500);
  references(bench, start + 3500, true);
  bench.stimulus += ", the rejoining watermark {start + 2910, 0} held until {start + 3150}, a heartbeat frame "
                    "rejoining source 1 again";
  const uint64_t first = wait_rejoin(bench, 1);
  const uint64_t second = wait_rejoin(bench, 2);
  std::printf("source 1 rejoins in cycles %" PRIu64 " and %" PRIu64 " (model)\n", first, second);
  bench.run(2000);
  bench.drain();
  const auto& episodes = bench.runs_[0].decision.late_episodes(kLate);
  if (episodes.size() != 2 || !episodes[1].rejoined || episodes[1].declared_cycle > first + kSoonAfter)
    bench.fail(bench.stimulus, "two late periods of source 1, the second declared within " +
                                   std::to_string(kSoonAfter) + " cycles of the first rejoining commit and rejoined (model)",
               std::to_string(episodes.size()) + " periods");
  const PeriodCount count = expect_discards(bench, 0, false);
  expect_catch_up(bench, count, second, "the second rejoin");
  traffic_verify(bench, true);
  bench.pass();
}

// The rejoining frame carries twelve primitives at {start + 2698, 50}, 50 fine steps below R2 - 512 and
// above H2 - 768. HALF_WIDTH of source 1 rises to 768 in the shadow set 40 cycles after the rejoin. The
// period has ended then, so its cutoff C stays that of HALF_WIDTH 512 and the twelve count.
void test_late_discard_raise(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  catch_up_period(bench, start);
  const uint64_t r2 = fine(start + 2700, 100);
  const uint64_t h2 = fine(start + 2701, 0);
  const uint64_t between = fine(start + 2698, 50);
  if (tdiff(between, r2 - kLateHalfWidth) >= 0 || tdiff(between, h2 - kRaisedHalfWidth) <= 0)
    bench.fail("test plan", "primitives below R2 - 512 and above H2 - 768", hex(between));
  for (uint16_t k = 0; k < 12; ++k) bench.script[kLate]->add(between, static_cast<uint16_t>(0x600 + k));
  references(bench, start + 3500, true);
  bench.stimulus += ", a rejoining frame of 12 primitives between H2 - 768 and R2 - 512, and HALF_WIDTH of source 1 "
                    "raised to 768 in the shadow set 40 cycles after the rejoin";
  const uint64_t rejoin = wait_rejoin(bench, 1);
  bench.run(rejoin + 40 - bench.cycle);
  bench.shadow_half_width(kLate, kRaisedHalfWidth);
  const uint64_t raised = bench.cycle - 2;
  std::printf("source 1 rejoins in cycle %" PRIu64 " (model), HALF_WIDTH 768 in the shadow set from cycle %" PRIu64 "\n",
              rejoin, raised);
  bench.run(2000);
  bench.drain();
  const sgt_model::DecisionLateEpisode& period = only_period(bench, 0);
  if (!period.rejoined) bench.fail(bench.stimulus, "a rejoin of source 1 (model)", "still late");
  const PeriodCount count = expect_discards(bench, 0, false);
  expect_catch_up(bench, count, raised, "the raise");
  traffic_verify(bench, true);
  bench.pass();
}

// WAITING PERIOD

// A backlog of 840 keeps the first period counting for about 280 cycles after the jump. Its rejoining
// frame carries one primitive far below the cutoff and the watermark W1 = {start + 2890, 0}, so the
// second period is declared about 15 cycles after that commit. The reference source then sends
// R3 = {start + 2910, 100} and holds {start + 2911, 0}. About 80 cycles later source 1 rejoins with six
// primitives just above W1 and below R3 - 512. With declare_again its watermark is {start + 3005, 0}, so
// the third declaration follows about 20 cycles after that commit, well inside the first period's count,
// and a heartbeat after {start + 3400} rejoins the third period with a current watermark.
void waiting_period(Bench& bench, uint64_t start, bool declare_again) {
  CatchUp shape;
  shape.backlog = 840;
  shape.release = 3085;
  shape.rejoin = 3070;
  catch_up_period(bench, start, shape);
  ScriptSource& late = *bench.script[kLate];

  // First rejoin, then quiet until the frontier has moved
  late.hold(start + 2890, start + 3170);
  late.silence(start + 3071, start + 3170);
  late.add(fine(start + 2650, 0), 0x500);

  // Second rejoin
  pin_frontier(bench, start + 2910, start + 3500);
  for (uint16_t k = 0; k < 6; ++k) late.add(fine(start + 2891 + k, 10), static_cast<uint16_t>(0x600 + k));
  if (declare_again) {
    late.hold(start + 3005, start + 3400);
    late.silence(start + 3171, start + 3400);
  }
  references(bench, start + 3500, true);
  bench.stimulus += ", the first rejoining watermark {start + 2890, 0}, R3 at {start + 2910, 100} held until "
                    "{start + 3500}, and a second rejoining frame at {start + 3170} with 6 primitives below R3 - 512";
  if (declare_again)
    bench.stimulus += " and the watermark {start + 3005, 0}, then a heartbeat rejoining source 1 a third time after "
                      "{start + 3400}";
}

std::vector<sgt_model::DecisionPeriodCount> period_counts(Bench& bench) {
  const Run& run = bench.runs_[0];
  return run.decision.late_counts(kLate, std::min(run.end_cycle, bench.cycle));
}

// The second period's counts follow the first period's, more than 64 cycles after its rejoin. The counter
// read while the first period still counts must lie in the model's range for the cycles of the read.
void test_late_discard_waiting(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  waiting_period(bench, start, false);
  wait_rejoin(bench, 1);
  const uint64_t second = wait_rejoin(bench, 2);
  bench.run(second + sgt_model::kDecisionFrontierMargin + 4 - bench.cycle);
  const uint64_t before = bench.cycle;
  const uint32_t early = bench.read(SGT_SRC_COUNTER(kLate, SGT_SRC_DISCARD));
  const uint64_t after = bench.cycle;
  const Run& run = bench.runs_[0];
  const uint64_t from = run.start_cycle;
  const Bench::DiscardRange low = bench.late_discards(0, kLate, from, before);
  const Bench::DiscardRange high = bench.late_discards(0, kLate, from, after + 1);
  const std::vector<sgt_model::DecisionPeriodCount> periods = period_counts(bench);
  uint64_t earliest = ~0ULL;
  for (const sgt_model::DecisionDiscard& discard : run.decision.late_discards(kLate, bench.cycle))
    earliest = std::min(earliest, discard.first_cycle);
  std::printf("source 1 rejoins a second time in cycle %" PRIu64 ", counter read in cycles %" PRIu64 " to %" PRIu64
              ", first count from cycle %" PRIu64 ", ending in cycles %" PRIu64 " to %" PRIu64 " (model)\n",
              second, before, after, earliest, periods[0].end_low, periods[0].end_high);
  bench.figure("entries discarded in late periods at the read 68 cycles after the second rejoin (counter)", early,
               "model " + std::to_string(low.low) + " to " + std::to_string(high.high));
  if (periods.size() != 2 || !periods[1].waiting || periods[1].counted == 0 || after >= periods[0].end_low)
    bench.fail(bench.stimulus,
               "two periods, the second waiting with counts of its own and the read before the first count ends "
               "(model)",
               std::to_string(periods.size()) + " periods, read in cycle " + std::to_string(after));
  if (high.high > periods[0].counted)
    bench.fail(bench.stimulus, "no count of the second period possible at the read (model)",
               std::to_string(high.high) + " counts possible");
  if (low.uncertain != 0 || early < low.low || early > high.high)
    bench.fail(bench.stimulus,
               "source 1 entries discarded in late periods at the read = " + std::to_string(low.low) + " to " +
                   std::to_string(high.high) + " (model)",
               std::to_string(early));

  bench.run(2000);
  bench.drain();
  expect_discards(bench, 0, false);
  traffic_verify(bench, true);
  bench.pass();
}

// The third declaration comes while the first period still counts, so the second period counts nothing.
void test_late_discard_third_declaration(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  waiting_period(bench, start, true);
  const uint64_t first = wait_rejoin(bench, 1);
  const uint64_t second = wait_rejoin(bench, 2);
  const uint64_t third = wait_rejoin(bench, 3);
  std::printf("source 1 rejoins in cycles %" PRIu64 ", %" PRIu64 " and %" PRIu64 " (model)\n", first, second, third);
  bench.run(2000);
  bench.drain();

  // The model must see the second period wait and lose its count
  const auto& episodes = bench.runs_[0].decision.late_episodes(kLate);
  if (episodes.size() != 3 || !episodes[2].rejoined)
    bench.fail(bench.stimulus, "three late periods of source 1, each rejoined (model)",
               std::to_string(episodes.size()) + " periods");
  const std::vector<sgt_model::DecisionPeriodCount> periods = period_counts(bench);
  const sgt_model::DecisionPeriodCount& waiting = periods[1];
  std::printf("declarations in cycles %" PRIu64 ", %" PRIu64 " and %" PRIu64 ", first count ends in cycles %" PRIu64
              " to %" PRIu64 " (model)\n",
              periods[0].declared_cycle, periods[1].declared_cycle, periods[2].declared_cycle, periods[0].end_low,
              periods[0].end_high);
  bench.figure("cycles from the third declaration to the earliest end of the first count (model)",
               static_cast<double>(periods[0].end_low) - static_cast<double>(periods[2].declared_cycle), "> 4");
  bench.figure("primitives of the second period below its cutoff (model)", static_cast<double>(waiting.lost), "> 0");
  if (!waiting.waiting || !waiting.dropped || waiting.unclear || waiting.lost == 0)
    bench.fail(bench.stimulus,
               "a second period that waits for the first count, rejoins and is followed by the third declaration "
               "before that count ends, with primitives below its cutoff (model)",
               std::string(waiting.waiting ? "waiting" : "not waiting") + (waiting.dropped ? ", dropped" : "") +
                   (waiting.unclear ? ", unclear" : "") + ", " + std::to_string(waiting.lost) + " below the cutoff");
  expect_discards(bench, 0, false);
  traffic_verify(bench, true);
  bench.pass();
}

const TestRegistrar kDiscardTests({
    {"late_discard_both_sides", test_late_discard_both_sides},
    {"late_discard_run_start", test_late_discard_run_start},
    {"late_discard_disable", test_late_discard_disable},
    {"late_discard_second_rejoin", test_late_discard_second_rejoin},
    {"late_discard_raise", test_late_discard_raise},
    {"late_discard_waiting", test_late_discard_waiting},
    {"late_discard_third_declaration", test_late_discard_third_declaration},
});

}  // namespace
}  // namespace sgt_top
