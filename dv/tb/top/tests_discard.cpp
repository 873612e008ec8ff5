#include "top_bench.h"

#include "../common/tb_main.h"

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
  uint64_t jump = 3000;     // end of the hold at H1
  uint64_t release = 3400;  // end of the hold at H2
  uint64_t rejoin = 3090;   // end of the hold of source 1
  bool second_reference = true;  // R2 before H2, or the reference source's watermark alone
};

// Source 1 falls silent and is declared late. While the reference source holds the frontier at
// H1 = {start + 801, 0}, it sends the backlog between H1 - 400 and H1 - 261, above the cutoff and below
// its watermark {start + 800, 0}, which is more than LATE_TIMEOUT old by then. At {start + jump}, by default
// {start + 3000}, the reference source sends R2 at {start + 2700, 100} and holds H2 = {start + 2701, 0}, so
// the frontier jumps and the cutoff passes the whole backlog at once. Without R2 the watermark alone moves to
// H2, and the frontier with it. Source 1 sends its rejoining frame at {start + rejoin}, by default 90 cycles
// later, while at three counts a cycle most of the backlog is still to be counted.
void catch_up_period(Bench& bench, uint64_t start, const CatchUp& shape = CatchUp()) {
  references(bench, start + 100, true);
  pin_frontier(bench, start + 800, start + shape.jump);
  if (shape.second_reference)
    pin_frontier(bench, start + 2700, start + shape.release);
  else
    bench.script[0]->hold(start + 2701, start + shape.release);
  bench.script[kLate]->silence(start + 500, start + 1100);
  bench.script[kLate]->hold(start + 800, start + shape.rejoin);
  for (uint64_t k = 0; k < shape.backlog; ++k)
    bench.script[kLate]->add(fine(start + 799, 112 + static_cast<int64_t>(k * 140 / shape.backlog)),
                             static_cast<uint16_t>(k));
  bench.stimulus += ", source 1 silent for 600 cycles, then while late " + std::to_string(shape.backlog) +
                    " primitives just above the cutoff with the frontier held at {start + 801, 0}, the frontier "
                    "then moved to {start + 2701, 0}" + (shape.second_reference ? "" : " by the watermark alone") +
                    " and source 1 rejoining " +
                    std::to_string(shape.rejoin - shape.jump) + " cycles later, start " + hex(start);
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

constexpr uint64_t kBetween = 12;  // primitives of the rejoining frame between H2 - 768 and R2 - 512

// A catch-up period whose rejoining frame carries twelve primitives at {start + 2698, 50}, 50 fine steps below
// R2 - 512 and above H2 - 768, and references after it. Returns the time of the twelve.
uint64_t catch_up_for_raise(Bench& bench, uint64_t start, const std::string& raise) {
  catch_up_period(bench, start);
  const uint64_t r2 = fine(start + 2700, 100);
  const uint64_t h2 = fine(start + 2701, 0);
  const uint64_t between = fine(start + 2698, 50);
  if (tdiff(between, r2 - kLateHalfWidth) >= 0 || tdiff(between, h2 - kRaisedHalfWidth) <= 0)
    bench.fail("test plan", "primitives below R2 - 512 and above H2 - 768", hex(between));
  for (uint16_t k = 0; k < kBetween; ++k) bench.script[kLate]->add(between, static_cast<uint16_t>(0x600 + k));
  references(bench, start + 3500, true);
  bench.stimulus += ", a rejoining frame of 12 primitives between H2 - 768 and R2 - 512, and HALF_WIDTH of source 1 "
                    "raised to 768 in the shadow set " + raise;
  return between;
}

// The rejoining frame carries the twelve primitives between H2 - 768 and R2 - 512. HALF_WIDTH of source 1
// rises to 768 in the shadow set 40 cycles after the rejoin. The period has ended then, so its cutoff C stays
// that of HALF_WIDTH 512 and the twelve count.
void test_late_discard_raise(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  catch_up_for_raise(bench, start, "40 cycles after the rejoin");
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

// The same rejoining frame with HALF_WIDTH 768 written to the shadow set of source 1 while it is late, about
// 1,000 cycles before its rejoin. The cutoff of a late source uses the half-width in force, so C is that of
// HALF_WIDTH 512 and the twelve count.
void test_late_discard_raise_while_late(Bench& bench) {
  constexpr uint64_t kRaiseAt = 2000;  // coarse time of the shadow write after the start
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  const uint64_t between = catch_up_for_raise(bench, start, "at {start + 2000} while it is late");
  bench.run(start + kRaiseAt - bench.now);
  if (!bench.runs_.back().decision.is_late(kLate))
    bench.fail(bench.stimulus, "source 1 late at the raise (model)", "not late");
  bench.shadow_half_width(kLate, kRaisedHalfWidth);
  const uint64_t raised = bench.cycle - 2;
  const uint64_t rejoin = wait_rejoin(bench, 1);
  std::printf("HALF_WIDTH 768 in the shadow set from cycle %" PRIu64 ", source 1 rejoins in cycle %" PRIu64 " (model)\n",
              raised, rejoin);
  bench.run(2000);
  bench.drain();
  const sgt_model::DecisionLateEpisode& period = only_period(bench, 0);
  if (!period.rejoined || period.declared_cycle >= raised)
    bench.fail(bench.stimulus, "one late period of source 1 declared before the raise and rejoined (model)",
               period.rejoined ? "declared in cycle " + std::to_string(period.declared_cycle) : "still late");
  uint64_t counted = 0;
  for (const sgt_model::DecisionDiscard& discard : bench.runs_[0].decision.late_discards(kLate, bench.cycle))
    counted += discard.time == between && discard.certain;
  bench.figure("primitives between H2 - 768 and R2 - 512 below C (model)", static_cast<double>(counted),
               std::to_string(kBetween));
  if (counted != kBetween)
    bench.fail(bench.stimulus, "the 12 primitives between H2 - 768 and R2 - 512 below C (model)",
               std::to_string(counted));
  expect_discards(bench, 0, false);
  traffic_verify(bench, true);
  bench.pass();
}

// COMMIT OF A WIDER HALF_WIDTH AFTER A REJOIN

constexpr uint64_t kWiderJump = 2701;     // the reference source's watermark moves to H2
constexpr uint64_t kWiderRejoin = 2795;   // end of the hold of source 1 at {start + 800}
constexpr uint64_t kWiderCommit = 2950;   // COMMIT while stopped
constexpr uint64_t kWiderRelease = 3450;  // end of the hold at H2, when T goes out
constexpr uint16_t kWiderPayload = 0x700;

// Position of a committed primitive of a source in a run, all ones when there is none
size_t committed_index(const Run& run, int source, uint64_t time, uint16_t payload) {
  const auto& prims = run.committed[source];
  for (size_t i = 0; i < prims.size(); ++i)
    if (prims[i].time == time && prims[i].payload == payload) return i;
  return ~size_t{0};
}

// A catch-up period of 500 to 650 primitives, with HALF_WIDTH 768 of source 1 in the shadow set, written
// before its silence or while it is late. The reference source moves its watermark to H2 at {start + 2701}
// without a reference, since one there would take the slot of T, so C = H2 - 512 and the count of the
// backlog starts then. At {start + 2795}, late enough for the model to place the frontier at H2, source 1
// rejoins with its watermark W = {start + 2698, 0} behind H2, and 50 to 65 cycles later, before W ages past
// LATE_TIMEOUT and while the backlog is still being counted, it sends t = {start + 2698, 20 to 219}
// between H2 - 768 and C and a primitive at {start + 2700, 0} above C. A COMMIT while stopped then puts
// HALF_WIDTH 768 in force, and the reference T = {start + 2701, 1 to 10} follows, whose window under 768
// holds both. Since t was committed after the rejoin and lies above the cutoff of HALF_WIDTH 768, T must
// carry it, and the counter counts the backlog alone.
void test_late_rejoin_wider_commit(Bench& bench) {
  Settings set;
  const uint64_t start = discard_start(bench, &set);
  CatchUp shape;
  shape.backlog = 500 + draw(bench.rng, 151);
  shape.jump = kWiderJump;
  shape.rejoin = kWiderRejoin;
  shape.release = kWiderRelease;
  shape.second_reference = false;
  catch_up_period(bench, start, shape);
  const uint64_t h2 = fine(start + 2701, 0);
  const uint64_t between = fine(start + 2698, 20 + static_cast<int64_t>(draw(bench.rng, 200)));
  const uint64_t above = fine(start + 2700, 0);
  const uint64_t reference = fine(start + 2701, 1 + static_cast<int64_t>(draw(bench.rng, 10)));
  const uint64_t sent = kWiderRejoin + 50 + draw(bench.rng, 16);
  const bool raise_late = draw(bench.rng, 2) == 0;
  const uint64_t raise_at = raise_late ? 2000 : 400;
  auto below = [](uint64_t time, uint32_t half_width) {
    return sgt_model::decision_time_add(time, -static_cast<int64_t>(half_width));
  };
  if (tdiff(between, below(h2, kLateHalfWidth)) >= 0 || tdiff(between, below(h2, kRaisedHalfWidth)) <= 0 ||
      tdiff(below(reference, kRaisedHalfWidth), between) > 0)
    bench.fail("test plan", "t between H2 - 768 and H2 - 512, and inside the window of T under HALF_WIDTH 768",
               "t " + hex(between) + ", T " + hex(reference));
  bench.script[kLate]->hold(start + 2698, start + sent);
  bench.script[kLate]->add(between, kWiderPayload);
  bench.script[kLate]->add(above, kWiderPayload + 1);
  bench.script[0]->add(reference, kWiderPayload + 2);
  references(bench, start + 3700, true);
  bench.stimulus += ", HALF_WIDTH 768 of source 1 in the shadow set from {start + " + std::to_string(raise_at) +
                    "}, the rejoining watermark {start + 2698, 0}, t = " + hex(between) + " and a primitive at " +
                    hex(above) + " sent at {start + " + std::to_string(sent) + "}, a COMMIT while stopped at " +
                    "{start + " + std::to_string(kWiderCommit) + "} putting HALF_WIDTH 768 in force, and T = " +
                    hex(reference);

  // Shadow write, rejoin and the frame with t
  const Run& run = bench.runs_.back();
  bench.run(start + raise_at - bench.now);
  if (run.decision.is_late(kLate) != raise_late)
    bench.fail(bench.stimulus,
               std::string("source 1 ") + (raise_late ? "late" : "not late") + " at the shadow write (model)",
               raise_late ? "not late" : "late");
  bench.shadow_half_width(kLate, kRaisedHalfWidth);
  bench.run(start + kWiderCommit - bench.now);
  const sgt_model::DecisionLateEpisode& period = only_period(bench, 0);
  if (!period.rejoined) bench.fail(bench.stimulus, "a rejoin of source 1 before the COMMIT (model)", "still late");
  const size_t index = committed_index(run, kLate, between, kWiderPayload);
  uint64_t committed = ~0ULL;
  for (const FrameCommit& frame : run.frames[kLate])
    if (index != ~size_t{0} && frame.total > index) {
      committed = frame.cycle;
      break;
    }
  std::printf("source 1 declared late in cycle %" PRIu64 ", rejoining commit in cycle %" PRIu64
              ", t committed in cycle %" PRIu64 " (model), backlog of %" PRIu64 "\n",
              period.declared_cycle, period.rejoin_cycle, committed, shape.backlog);
  if (committed == ~0ULL || committed <= period.rejoin_cycle + sgt_model::kDecisionRejoinMargin)
    bench.fail(bench.stimulus,
               "t committed more than " + std::to_string(sgt_model::kDecisionRejoinMargin) +
                   " cycles after the rejoining commit (model)",
               committed == ~0ULL ? "not committed" : "committed in cycle " + std::to_string(committed));

  // COMMIT, then T
  Settings next = bench.settings;
  next.half_width[kLate] = kRaisedHalfWidth;
  bench.commit_stopped(next, h2);
  bench.run(start + kWiderRelease + 300 - bench.now);
  bench.drain();
  if (bench.runs_[0].decision.late_episodes(kLate).size() != 1)
    bench.fail(bench.stimulus, "one late period of source 1 (model)",
               std::to_string(bench.runs_[0].decision.late_episodes(kLate).size()) + " periods");

  // The model: t outside the late period's count, and T with source 1 under HALF_WIDTH 768
  for (const sgt_model::DecisionDiscard& discard : run.decision.late_discards(kLate, bench.cycle))
    if (discard.time == between) bench.fail(bench.stimulus, "t outside the late period's count (model)", "counted");
  const std::vector<record::Prim> window = record::window(run.committed[kLate], reference, kRaisedHalfWidth);
  const DecisionResult* decided = nullptr;
  std::vector<DecisionResult> results = bench.decide_run(run, nullptr);
  for (const DecisionResult& result : results)
    if (result.ref_time == reference) decided = &result;
  const bool has_between =
      std::find(window.begin(), window.end(), record::Prim{between, kWiderPayload}) != window.end();
  if (decided == nullptr || ((decided->late >> kLate) & 1u) || decided->range_count[kLate] != window.size() ||
      !has_between || bench.deciding_settings(run, reference).half_width[kLate] != kRaisedHalfWidth ||
      decided->outcome != DecisionOutcome::kCandidate)
    bench.fail(bench.stimulus,
               "T decided under HALF_WIDTH 768 as a candidate with source 1 taking part and t in its window (model)",
               decided == nullptr ? "T not decided" : "late mask " + hex(decided->late) + ", " +
                                                          std::to_string(decided->range_count[kLate]) + " of source 1");

  // The counter and the record of T
  expect_discards(bench, 0, false);
  record::Fields fields;
  bool found = false;
  for (const std::vector<uint64_t>& beats : bench.records_) {
    if (beats.size() < record::kHeaderBeats || (beats[1] & kTimeMask) != reference) continue;
    const std::string error = record::parse(beats, &fields);
    if (!error.empty()) bench.fail(bench.stimulus, "a record of T", error);
    found = true;
  }
  if (!found) bench.fail(bench.stimulus, "a record of T = " + hex(reference), "none");
  auto list = [](const std::vector<record::Prim>& prims) {
    std::string text;
    for (const record::Prim& prim : prims)
      text += (text.empty() ? "" : ", ") + hex(prim.time) + "/" + hex(prim.payload);
    return text.empty() ? std::string("none") : text;
  };
  std::printf("record of T = %s: source 1 %u primitives (%s), model %zu (%s)\n", hex(reference).c_str(),
              fields.counts[kLate], list(fields.prims[kLate]).c_str(), window.size(), list(window).c_str());
  bench.figure("primitives of source 1 in the record of T (record)", fields.counts[kLate],
               "model " + std::to_string(window.size()));
  if (fields.counts[kLate] != window.size() || fields.prims[kLate] != window)
    bench.fail(bench.stimulus,
               "record of T = " + hex(reference) + " with the " + std::to_string(window.size()) +
                   " primitives of source 1 in its window under HALF_WIDTH 768: " + list(window) + " (model)",
               std::to_string(fields.counts[kLate]) + " primitives of source 1: " + list(fields.prims[kLate]));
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

// REJOIN BEHIND THE FRONTIER

// Primitives of the source committed after each of its rejoins and before its next declaration whose time
// lies below the cutoff of the rejoin cycle. The frontier holds no reference from before the rejoin then,
// so it lies at or above the smaller of the other sources' watermarks that the merge has seen by the
// rejoining commit, and the cutoff at that less the source's half-width.
uint64_t below_cutoff_after_rejoins(Bench& bench, int source) {
  const Run& run = bench.runs_.back();
  const auto& episodes = run.decision.late_episodes(source);
  const auto& frames = run.frames[source];
  uint64_t below = 0;
  for (size_t period = 0; period < episodes.size(); ++period) {
    const sgt_model::DecisionLateEpisode& episode = episodes[period];
    if (!episode.rejoined) continue;
    const uint64_t next = period + 1 < episodes.size() ? episodes[period + 1].declared_cycle : ~0ULL;
    uint64_t floor = 0;
    bool any = false;
    for (int s = 0; s < kSources; ++s) {
      if (s == source || !run.settings.enable[s]) continue;
      const FrameCommit* seen = nullptr;
      for (const FrameCommit& frame : run.frames[s])
        if (frame.cycle + 5 <= episode.rejoin_cycle) seen = &frame;
      if (seen == nullptr) continue;
      if (!any || tdiff(seen->watermark, floor) < 0) floor = seen->watermark;
      any = true;
    }
    if (!any) continue;
    const uint64_t cutoff = sgt_model::decision_time_add(floor, -static_cast<int64_t>(run.settings.half_width[source]));
    size_t first = 0;
    for (const FrameCommit& frame : frames)
      if (frame.cycle <= episode.rejoin_cycle) first = frame.total;
    for (size_t k = 0; k < frames.size(); ++k) {
      const FrameCommit& frame = frames[k];
      if (frame.cycle <= episode.rejoin_cycle || frame.cycle >= next) continue;
      const size_t from = k == 0 ? 0 : frames[k - 1].total;
      for (size_t i = std::max(from, first); i < frame.total; ++i)
        below += tdiff(run.committed[source][i].time, cutoff) < 0;
    }
  }
  return below;
}

constexpr uint32_t kLagTimeout = 400;
constexpr uint32_t kLagHalfWidth = 100;
constexpr double kLagReferenceRate = 0.04;
constexpr double kLagRate = 0.05;
constexpr unsigned kLagReference = 2;      // arrival delay of the reference source
constexpr uint64_t kLagHealthy = 3000;     // cycles before the silence
constexpr unsigned kLagSilence = 900;
constexpr uint64_t kLagQuietBefore = 250;  // cycles without reference primitives before source 1 returns
constexpr uint64_t kLagQuietAfter = 400;   // and after

// Source 1 arrives lag cycles after its times, so while it is not late the frontier follows its watermark,
// and the reference source arrives 2 cycles after its own. Source 1 falls silent for 900 cycles, is declared
// late and returns as before. Its first frame rejoins it behind the frontier, which then holds until its
// watermark has passed it, and its primitives below the cutoff of the rejoin are discarded without a count.
void test_late_rejoin_lag(Bench& bench) {
  const unsigned lag = 30 + static_cast<unsigned>(draw(bench.rng, 121));
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.latency = 1500;
  set.link_timeout = 5000;
  for (int s : {0, kLate}) {
    set.enable[s] = true;
    set.half_width[s] = kLagHalfWidth;
    set.late_timeout[s] = kLagTimeout;
  }
  set.cond[0].enable = true;
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.make_phy(0, phy_config(0, set, kLagReference, kLagReferenceRate));
  bench.make_phy(kLate, phy_config(kLate, set, lag, kLagRate));
  bench.follow_rejoins = true;
  bench.run_start(set.preset);
  bench.start_sources();
  bench.stimulus = "reference source 0 at 4% a cycle arriving " + std::to_string(kLagReference) +
                   " cycles after its times, source 1 at 5% arriving " + std::to_string(lag) +
                   " cycles after them, HALF_WIDTH " + std::to_string(kLagHalfWidth) + ", LATE_TIMEOUT " +
                   std::to_string(kLagTimeout) + ", L 1500, LINK_TIMEOUT 5000, one accept-all condition, preset " +
                   hex(set.preset);
  bench.run(kLagHealthy);
  const Run& run = bench.runs_.back();
  if (!run.decision.late_episodes(kLate).empty())
    bench.fail(bench.stimulus, "source 1 never late in the first " + std::to_string(kLagHealthy) + " cycles (model)",
               "declared late in cycle " + std::to_string(run.decision.late_episodes(kLate).front().declared_cycle));
  expect_late_status(bench, kLate, false, "after the healthy cycles");

  const uint64_t silence = bench.cycle;
  bench.phy[kLate]->silence(kLagSilence);
  const uint64_t back = silence + kLagSilence + lag;
  bench.stimulus += ", source 1 silent for " + std::to_string(kLagSilence) + " cycles from cycle " +
                    std::to_string(silence) + ", the reference source without primitives for " +
                    std::to_string(kLagQuietBefore + kLagQuietAfter) + " cycles around the return";
  bench.run(back - kLagQuietBefore - bench.cycle);
  expect_late_status(bench, kLate, true, "during the silence");
  bench.phy[0]->config().rate = 0;
  bench.run(kLagQuietBefore + kLagQuietAfter);
  bench.phy[0]->config().rate = kLagReferenceRate;
  bench.run(3000);
  bench.drain();

  const auto& episodes = run.decision.late_episodes(kLate);
  if (episodes.size() != 1 || !episodes.front().rejoined)
    bench.fail(bench.stimulus, "one late period of source 1, ended by a rejoin (model)",
               std::to_string(episodes.size()) + " periods" +
                   (episodes.empty() || episodes.back().rejoined ? "" : ", the last still late"));
  const sgt_model::DecisionLateEpisode& period = episodes.front();
  std::printf("source 1 declared late in cycle %" PRIu64 " (%" PRIu64 " into the silence), rejoining commit in cycle %" PRIu64
              " (model)\n",
              period.declared_cycle, period.declared_cycle - silence, period.rejoin_cycle);
  expect_quiet_rejoins(bench);

  uint64_t seen_late = 0;
  uint64_t with_source = 0;
  for (const DecisionResult& result : run.decision.decide(nullptr)) {
    if ((result.late >> kLate) & 1u) ++seen_late;
    if (tdiff(result.ref_time, bench.rejoins_seen.front().boundary) > 0 && result.range_count[kLate] > 0) ++with_source;
  }
  const uint64_t below = below_cutoff_after_rejoins(bench, kLate);
  bench.figure("references seeing source 1 late (model)", static_cast<double>(seen_late), "> 0");
  bench.figure("references after the rejoin with primitives of source 1 (model)", static_cast<double>(with_source), "> 0");
  bench.figure("primitives of source 1 committed after the rejoin below its cutoff (model)", static_cast<double>(below),
               "as the lag gives");
  if (seen_late == 0 || with_source == 0)
    bench.fail(bench.stimulus, "references that see source 1 late and references after its rejoin that use it (model)",
               std::to_string(seen_late) + " late, " + std::to_string(with_source) + " using it");
  traffic_verify(bench, true);
  expect_late_status(bench, kLate, false, "at the end");
  bench.pass();
}

constexpr int kReturning = 2;
constexpr uint32_t kBehindTimeout = 300;
constexpr uint64_t kBehindSpacing = 20;      // cycles between primitives of source 2
constexpr double kBehindRate = 0.04;         // of sources 0 and 1
constexpr uint64_t kBehindApart = 1500;      // cycles from a return of source 2 to its next silence
constexpr uint64_t kBehindQuietBefore = 200;  // reference cycles without primitives before a return
constexpr uint64_t kBehindQuietAfter = 250;   // after the backlog has been sent
constexpr uint64_t kBehindQuietDown = 120;    // on either side of a link-down

// Sources 0 and 1 send throughout, and source 2 sends one primitive every 20 cycles and falls silent three
// times. When it resumes it sends its backlog in full frames, each carrying as watermark the time of the next
// primitive. The first frame whose watermark is within LATE_TIMEOUT rejoins it behind the frontier, and the
// frames after it carry primitives below the cutoff of the period, which are discarded without a count.
void test_late_discard_after_rejoin(Bench& bench) {
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.latency = 1500;
  set.link_timeout = 2000;
  for (int s : {0, kLate, kReturning}) {
    set.enable[s] = true;
    set.late_timeout[s] = kBehindTimeout;
  }
  set.half_width[0] = 64;
  set.half_width[kLate] = 128;
  set.half_width[kReturning] = 128;
  for (int c = 0; c < 3; ++c) {
    set.cond[c].enable = true;
    set.set_code(c, SGT_FLAG_PRESENCE(c), SGT_CODE_REQUIRE);
  }
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s : {0, kLate, kReturning}) bench.make_script(s);
  bench.follow_rejoins = true;
  bench.follow_copies_ = true;
  bench.run_start(set.preset);
  bench.start_sources();
  const uint64_t start = bench.now;

  // Silences of 600 or 2,500 cycles in random order
  std::vector<uint64_t> lengths = {600, 600, 2500};
  std::shuffle(lengths.begin(), lengths.end(), bench.rng);
  std::vector<Span> silences;
  std::vector<Span> quiet;
  uint64_t from = start + kBehindApart;
  for (uint64_t length : lengths) {
    silences.push_back({from, from + length});
    const uint64_t frames = length / kBehindSpacing / kFramePrims + 2;
    quiet.push_back({from + length - kBehindQuietBefore, from + length + 32 * frames + kBehindQuietAfter});
    if (length > set.link_timeout)
      quiet.push_back({from + set.link_timeout - kBehindQuietDown, from + set.link_timeout + kBehindQuietDown});
    from += length + kBehindApart;
  }
  const uint64_t end = from + 500;

  const uint64_t phase = draw(bench.rng, kBehindSpacing);
  uint16_t payload = 0;
  for (uint64_t coarse = start + 100 + phase; coarse < end; coarse += kBehindSpacing)
    bench.script[kReturning]->add(fine(coarse, static_cast<int64_t>(draw(bench.rng, 256))), payload++);
  for (const Span& span : silences) bench.script[kReturning]->silence(span.from, span.until);
  for (uint64_t coarse = start + 100; coarse < end; ++coarse)
    for (int s : {0, kLate}) {
      if (draw(bench.rng, 1000) >= static_cast<uint64_t>(kBehindRate * 1000)) continue;
      bool held = false;
      for (const Span& span : quiet) held = held || (s == 0 && span.holds(coarse));
      if (!held) bench.script[s]->add(fine(coarse, static_cast<int64_t>(draw(bench.rng, 256))), payload++);
    }
  std::ostringstream text;
  text << "reference source 0 (HALF_WIDTH 64) and source 1 (128) at 4% a cycle, source 2 (128) one primitive every "
       << kBehindSpacing << " cycles, LATE_TIMEOUT " << kBehindTimeout << ", L 1500, LINK_TIMEOUT 2000, preset "
       << hex(set.preset) << ", source 2 silent for";
  for (const Span& span : silences) text << " " << span.until - span.from << " cycles from {start + " << span.from - start << "}";
  text << " with its primitives held back, the reference source without primitives from " << kBehindQuietBefore
       << " cycles before each return until " << kBehindQuietAfter << " cycles after the backlog and within "
       << kBehindQuietDown << " cycles of the link-down, start " << hex(start);
  bench.stimulus = text.str();
  bench.run(end - bench.now);
  bench.drain();

  // A watermark that rejoins close to the timeout can age out before the next frame counts, and the source
  // is then declared late again and rejoins with that frame. Every other period belongs to one silence.
  const Run& run = bench.runs_.back();
  const auto& episodes = run.decision.late_episodes(kReturning);
  bool all_rejoined = true;
  size_t silence_periods = 0;
  for (size_t k = 0; k < episodes.size(); ++k) {
    all_rejoined = all_rejoined && episodes[k].rejoined;
    const bool again = k > 0 && episodes[k - 1].rejoined &&
                       episodes[k].declared_cycle < episodes[k - 1].rejoin_cycle + kBehindTimeout;
    silence_periods += again ? 0 : 1;
  }
  if (!all_rejoined || silence_periods != silences.size())
    bench.fail(bench.stimulus,
               "one late period of source 2 per silence, and any other declared within LATE_TIMEOUT cycles of the "
               "commit that rejoined the one before, each ended by a rejoin (model)",
               std::to_string(episodes.size()) + " periods, " + std::to_string(silence_periods) + " of them in silences");
  for (const sgt_model::DecisionLateEpisode& episode : episodes)
    std::printf("source 2 declared late in cycle %" PRIu64 ", rejoining commit in cycle %" PRIu64 " (model)\n",
                episode.declared_cycle, episode.rejoin_cycle);
  expect_quiet_rejoins(bench);
  const uint64_t below = below_cutoff_after_rejoins(bench, kReturning);
  bench.figure("primitives of source 2 committed after a rejoin below its cutoff (model)", static_cast<double>(below),
               "> 3");
  if (below <= 3)
    bench.fail(bench.stimulus, "several primitives of source 2 committed after a rejoin below the cutoff (model)",
               std::to_string(below));
  const PeriodCount count = expect_discards(bench, 0, false, kReturning);
  if (count.counted == 0)
    bench.fail(bench.stimulus, "late periods of source 2 with primitives below their cutoff (model)", "none");
  traffic_verify(bench, true);
  bench.pass();
}

// RANDOM SILENCES ON MANY SOURCES

constexpr double kSilenceReferenceRate = 0.04;
constexpr double kSilenceRate = 0.05;
constexpr uint64_t kSilenceReferenceLag = 2;
constexpr uint64_t kSilenceSpan = 100000;     // cycles of the run in which silences start
constexpr uint64_t kSilenceWarmUp = 2000;     // healthy cycles before the first silence
constexpr uint64_t kSilenceShortSlack = 200;  // a short silence ends this far inside LATE_TIMEOUT less the lag
constexpr uint64_t kSilenceLongSlack = 200;   // a long silence lasts this far beyond LATE_TIMEOUT at least
constexpr uint64_t kOffsetMost = 2457600;     // fine steps

// Four to eight sources with different arrival lags, offsets, LATE_TIMEOUT values and half-widths. The
// reference source arrives first. Groups of one to three other sources fall silent with overlapping silences
// shorter or longer than their timeouts, and the reference source falls silent alone for longer than its
// own. A silence holds its primitives back or loses them. The bench takes the reference source's watermark
// at a rejoin as the first reference that sees the source rejoined, so the reference source sends nothing
// from the largest lag plus 400 cycles before each return to 300 cycles after the rejoin.
void test_late_random_silences(Bench& bench) {
  const int count = 4 + static_cast<int>(draw(bench.rng, 5));
  const std::vector<int> sources = random_sources(bench, count);
  const int ref = sources.front();
  std::vector<int> others(sources.begin() + 1, sources.end());

  // Lags, offsets, timeouts and half-widths
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.ref_source = ref;
  set.link_timeout = 1u << 20;
  std::array<uint64_t, kSources> lag{};
  uint64_t lag_most = kSilenceReferenceLag;
  for (int s : others) {
    lag[s] = 10 + draw(bench.rng, 300);
    lag_most = std::max(lag_most, lag[s]);
  }
  lag[ref] = kSilenceReferenceLag;
  const uint32_t widths[] = {64, 128, 256, 512, 768};
  uint32_t timeout_most = 0;
  for (int s : sources) {
    set.enable[s] = true;
    set.offset[s] = static_cast<int64_t>(draw(bench.rng, 2 * kOffsetMost + 1)) - static_cast<int64_t>(kOffsetMost);
    set.half_width[s] = widths[draw(bench.rng, 5)];
    const uint64_t floor = s == ref ? lag_most + 300 : lag[s] + 250;
    set.late_timeout[s] = static_cast<uint32_t>(std::max<uint64_t>(192, floor + draw(bench.rng, 400)));
    timeout_most = std::max(timeout_most, set.late_timeout[s]);
  }
  set.latency = static_cast<uint32_t>(std::min<uint64_t>(9600, timeout_most + lag_most + 800));

  // Conditions on the other sources
  const int last = others.back() != others[2] ? others.back() : others[0];
  set.thresh0[others[2]] = 0x8000;
  set.thresh1[ref] = 0xC000;
  for (int c = 0; c < 5; ++c) set.cond[c].enable = true;
  set.cond[0].prescale = 3;
  set.set_code(0, SGT_FLAG_THRESH1(ref), SGT_CODE_VETO);
  set.set_code(1, SGT_FLAG_PRESENCE(others[0]), SGT_CODE_REQUIRE);
  set.set_code(2, SGT_FLAG_PRESENCE(others[1]), SGT_CODE_VETO);
  set.set_code(3, SGT_FLAG_THRESH0(others[2]), SGT_CODE_REQUIRE);
  set.set_code(3, SGT_FLAG_PRESENCE(last), SGT_CODE_VETO);
  set.set_code(4, SGT_FLAG_PRESENCE(others[0]), SGT_CODE_REQUIRE);
  set.set_code(4, SGT_FLAG_PRESENCE(others[1]), SGT_CODE_REQUIRE);
  set.cond[4].prescale = 2;

  const uint64_t start = silences_start(bench, set, sources, lag);
  const uint64_t end = start + kSilenceSpan + 6000;

  // Silences, longer or shorter than LATE_TIMEOUT less the lag
  auto draw_kind = [&](Silence& silence) {
    const int s = silence.source;
    const uint64_t timeout = set.late_timeout[s];
    const uint64_t short_most = timeout > lag[s] + kSilenceShortSlack + 100 ? timeout - lag[s] - kSilenceShortSlack : 0;
    silence.late = s == ref || short_most == 0 || draw(bench.rng, 3) != 0;
    const uint64_t length =
        silence.late ? timeout + kSilenceLongSlack + draw(bench.rng, 1200) : 100 + draw(bench.rng, short_most - 99);
    silence.until = silence.from + length;
    silence.held = draw(bench.rng, 2) == 0;
  };
  std::vector<Silence> silences =
      plan_silences(bench, set, others, start + kSilenceWarmUp, start + kSilenceSpan, lag_most, draw_kind);

  // Primitives, with what the silences leave out
  std::array<std::vector<TimedPrim>, kSources> prims;
  for (int s : sources)
    prims[s] = random_prims(bench, s == ref ? kSilenceReferenceRate : kSilenceRate, start + 100, end);
  const std::vector<Span> quiet = shape_backlogs(silences, prims, lag, set, lag_most);
  script_silences(bench, sources, silences, prims, lag, quiet);

  std::ostringstream text;
  text << "reference source " << ref << " (HALF_WIDTH " << set.half_width[ref] << ", LATE_TIMEOUT "
       << set.late_timeout[ref] << ", lag " << lag[ref] << ", OFFSET " << set.offset[ref] << ") at 4% a cycle";
  for (int s : others)
    text << ", source " << s << " (" << set.half_width[s] << ", " << set.late_timeout[s] << ", lag " << lag[s] << ", "
         << set.offset[s] << ")";
  text << " at 5%, L " << set.latency << ", preset " << hex(set.preset) << ", start " << hex(start);
  describe_silences(text, silences, start);
  bench.stimulus = text.str();

  // Late flags some cycles after each declaration and rejoin of the model
  LateStatusReads reads(sources);
  while (bench.now < end) {
    bench.run(1);
    reads.note_changes(bench);
    reads.read_due(bench);
  }
  bench.drain();

  // Every long silence a late period ended by a rejoin
  uint64_t periods = 0;
  uint64_t counted = 0;
  for (int s : sources) {
    periods += expect_late_periods(bench, s, silences);
    if (s != ref) counted += expect_discards(bench, 0, false, s).counted;
  }
  expect_quiet_rejoins(bench);
  uint64_t below = 0;
  for (int s : others) below += below_cutoff_after_rejoins(bench, s);
  bench.figure("late periods (model)", static_cast<double>(periods), "> 1");
  bench.figure("late-period primitives counted as discarded (model)", static_cast<double>(counted), "> 0");
  bench.figure("primitives committed after a rejoin below the cutoff (model)", static_cast<double>(below), "> 0");
  bench.figure("SOURCE_STATUS reads after a declaration or a rejoin", static_cast<double>(reads.count()), "> 0");
  if (periods < 2 || counted == 0 || below == 0)
    bench.fail(bench.stimulus,
               "several late periods, primitives of them below their cutoff, and primitives after a rejoin below "
               "the cutoff (model)",
               std::to_string(periods) + " periods, " + std::to_string(counted) + " counted, " + std::to_string(below) +
                   " after a rejoin");
  verify_late_run(bench, sources);
  bench.pass();
}

// SKIPPED REFERENCES AT A BOUNDARY

constexpr uint64_t kSkipSilence = 400;  // cycles of silence that make the reference source late
constexpr uint64_t kSkipStep = 2;       // coarse step between backlog primitives

// Reference source 0 (LATE_TIMEOUT 200) falls silent from the first cycle of the run until it is late
// and then sends a backlog of old primitives two cycles apart in time, in full frames back to back, with
// its watermark at the next queued primitive. Source 2 keeps the horizon near now with heartbeats, so
// every backlog primitive lies below the frontier when its frame commits and is skipped. Each frame
// therefore gives a burst of 14 skipped references, and no reference is started.
void skip_stream(Bench& bench, uint64_t prims) {
  for (int s : {0, kKeeping}) bench.make_script(s);
  bench.start_sources();
  const uint64_t start = bench.now;
  bench.script[0]->silence(start, start + kSkipSilence);
  for (uint64_t k = 0; k < prims; ++k)
    bench.script[0]->add(fine(start + 5 + kSkipStep * k, 100), static_cast<uint16_t>(k));
}

uint64_t skip_start(Bench& bench, uint64_t prims) {
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.link_timeout = 0xFFFFFF;
  for (int s : {0, kKeeping}) set.enable[s] = true;
  set.half_width[0] = 64;
  set.half_width[kKeeping] = 128;
  set.late_timeout[0] = kLateTimeout;
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.run_start(set.preset);
  skip_stream(bench, prims);
  bench.stimulus = "reference source 0 (LATE_TIMEOUT 200) silent for " + std::to_string(kSkipSilence) +
                   " cycles from the run start, then " + std::to_string(prims) +
                   " old primitives 2 cycles apart in full frames back to back, all below the frontier that "
                   "source 2 (heartbeats only) sets, preset " + hex(set.preset);
  return set.preset;
}

// Cycle of the next trailer on the reference source's link, two cycles after its heartbeat word, of a
// frame with primitives when asked
uint64_t next_reference_trailer(Bench& bench, bool with_prims = false, uint64_t within = 200) {
  uint64_t header = 0;
  for (uint64_t limit = bench.cycle + within; bench.cycle < limit;) {
    bench.step();
    const bool valid = (bench.top->link_valid_i & 1u) != 0;
    const bool ctrl = (bench.top->link_ctrl_i & 1u) != 0;
    const uint32_t kind = bench.top->link_data_i[0] >> 28;
    if (valid && ctrl && kind == 0x1) header = bench.cycle - 1;
    if (valid && ctrl && kind == 0x2 && (!with_prims || bench.cycle - 1 > header + 1)) return bench.cycle + 1;
  }
  bench.fail(bench.stimulus, std::string("a frame of the reference source") + (with_prims ? " with primitives" : "") +
                                 " within " + std::to_string(within) + " cycles",
             "none");
}

struct SkipBank {
  uint32_t skipped;    // 0x1840 of the bank
  uint32_t discarded;  // 0x28 of the reference source in the bank
};

SkipBank read_skip_bank(Bench& bench) {
  SkipBank bank;
  bank.skipped = bench.read(SGT_BANK(SGT_REF_SKIPPED));
  bank.discarded = bench.read(SGT_BANK(SGT_SRC_COUNTER(0, SGT_SRC_DISCARD)));
  return bank;
}

// Banks of the two skip counters, compared bank by bank.
struct SkipTally {
  std::string expected;
  std::string observed;
  uint64_t mismatches = 0;
  uint64_t skipped_total = 0;

  void add(const SkipBank& bank, const std::string& where) {
    skipped_total += bank.skipped;
    if (bank.skipped == bank.discarded) return;
    ++mismatches;
    expected += (expected.empty() ? "" : "; ") + where + "source 0 entries discarded = references skipped = " +
                std::to_string(bank.skipped);
    observed += (observed.empty() ? "" : "; ") + where + "entries discarded " + std::to_string(bank.discarded) +
                ", references skipped " + std::to_string(bank.skipped);
  }

  void finish(Bench& bench, const std::string& banks) const {
    bench.figure("references skipped in the banks of the " + banks, static_cast<double>(skipped_total), "> 0");
    bench.figure("banks whose skipped references and reference-source discards differ",
                 static_cast<double>(mismatches), "0");
    if (skipped_total == 0) bench.fail(bench.stimulus, "skipped references in the banks of the " + banks, "none");
    if (mismatches != 0) bench.fail(bench.stimulus, expected, observed);
  }
};

// The entries discarded of the reference source count its skipped references, the same events as 0x1840,
// by the cycle in which the block skips them. Spill ends come 302 cycles apart, 14 cycles later each time
// against the 32-cycle frames, so 16 of them fall at every even phase of the skip bursts. Each bank must
// hold the same count in both counters.
void test_skip_count_spill_ends(Bench& bench) {
  constexpr uint64_t kSpillEnds = 16;
  constexpr uint64_t kSpillSpacing = 302;
  skip_start(bench, 2600);
  bench.stimulus += ", spill start pulses 25 cycles before spill stop pulses " + std::to_string(kSpillSpacing) +
                    " cycles apart, each bank read once ready";
  bench.run(kSkipSilence + 200);
  const uint64_t base = bench.cycle;
  SkipTally tally;
  for (uint64_t i = 0; i < kSpillEnds; ++i) {
    const uint64_t stop = base + kSpillSpacing * (i + 1);
    bench.run(stop - 25 - bench.cycle);
    bench.spill_pulse(true);
    bench.run(stop - bench.cycle);
    bench.spill_pulse(false);
    bench.run(8);
    const uint64_t limit = bench.cycle + 200;
    while ((bench.read(SGT_STATUS) & SGT_STATUS_BANK_READY) == 0)
      if (bench.cycle > limit)
        bench.fail(bench.stimulus + ", spill stop pulse in cycle " + std::to_string(stop),
                   "bank ready (STATUS[3]) within 200 cycles", "not ready");
    const SkipBank bank = read_skip_bank(bench);
    std::printf("spill stop pulse in cycle %" PRIu64 ": bank references skipped %u, reference source entries "
                "discarded %u\n",
                stop, bank.skipped, bank.discarded);
    tally.add(bank, "bank of the spill stop pulse in cycle " + std::to_string(stop) + ": ");
  }
  tally.finish(bench, "spill ends");
  bench.pass();
}

// The same stream with a run start pulse placed 8 to 22 cycles after a trailer of the reference source, in
// the burst of skips of that frame, in eight runs. The bank latched at each run start must hold the same
// count in both counters.
void test_skip_count_run_start(Bench& bench) {
  const uint64_t preset = skip_start(bench, 600);
  bench.stimulus += ", in eight runs a run start pulse 8 to 22 cycles after a trailer of source 0";
  SkipTally tally;
  for (uint64_t round = 0; round < 8; ++round) {
    bench.run(kSkipSilence + 100);
    const uint64_t trailer = next_reference_trailer(bench);
    const uint64_t pulse = trailer + 8 + 2 * round;
    bench.run(pulse - bench.cycle);
    bench.run_start(preset);
    const SkipBank bank = read_skip_bank(bench);
    std::printf("run start pulse in cycle %" PRIu64 ", %" PRIu64 " cycles after a trailer: bank references "
                "skipped %u, reference source entries discarded %u\n",
                pulse, pulse - trailer, bank.skipped, bank.discarded);
    tally.add(bank, "bank of the run start pulse in cycle " + std::to_string(pulse) + ", " +
                        std::to_string(pulse - trailer) + " cycles after a trailer: ");
    skip_stream(bench, 600);
  }
  tally.finish(bench, "run starts");
  bench.pass();
}

// Ten primitives of the late source 1 wait just above its cutoff, eight in its window and two at its FIFO
// heads, while the reference source holds the frontier at H1 = {start + 801, 0}. The reference source then
// sends R2 at {start + 2700, 100}, whose load moves the cutoff past all ten in one cycle, so the block
// discards them together. A run start pulse follows the trailer of R2's frame by 24 down to 4 cycles in up
// to 21 runs. The period ends at the run start, so the bank it latches holds 0 when the ten were still
// waiting and 10 once they were discarded, and no other count.
void test_late_discard_run_start_burst(Bench& bench) {
  constexpr uint64_t kWaiting = 10;
  uint64_t counted_runs = 0;
  uint64_t waiting_runs = 0;
  std::string shape;
  for (uint64_t delay = 24; delay >= 4; --delay) {
    Settings set;
    const uint64_t start = discard_start(bench, &set);
    references(bench, start + 100, true);
    pin_frontier(bench, start + 800, start + 3000);
    pin_frontier(bench, start + 2700, start + 3400);
    bench.script[kLate]->silence(start + 500, start + 1100);
    bench.script[kLate]->hold(start + 800, start + 4000);
    for (uint64_t k = 0; k < kWaiting; ++k)
      bench.script[kLate]->add(fine(start + 799, 112 + 14 * static_cast<int64_t>(k)), static_cast<uint16_t>(k));
    shape = bench.stimulus + ", source 1 silent for 600 cycles, then while late 10 primitives just above the "
                             "cutoff with the frontier held at {start + 801, 0}, then R2 at {start + 2700, 100}";
    bench.run(start + 2990 - bench.now);
    const uint64_t trailer = next_reference_trailer(bench, true, 100);
    bench.run(trailer + delay - bench.cycle);
    bench.run_start(set.preset);
    const uint32_t got = bench.read(SGT_BANK(SGT_SRC_COUNTER(kLate, SGT_SRC_DISCARD)));
    std::printf("run start pulse %" PRIu64 " cycles after the trailer of R2: bank entries discarded of source 1 %u\n",
                delay, got);
    bench.stimulus = shape + ", a run start pulse " + std::to_string(delay) + " cycles after the trailer of R2's frame";
    if (got != 0 && got != kWaiting)
      bench.fail(bench.stimulus, "source 1 entries discarded in late periods in the bank latched at the run start = 0 "
                                 "or 10",
                 std::to_string(got));
    ++(got == 0 ? waiting_runs : counted_runs);
  }
  bench.stimulus = shape + ", a run start pulse 24 down to 4 cycles after the trailer of R2's frame in 21 runs";
  bench.figure("runs whose bank holds the ten discards", static_cast<double>(counted_runs), "> 0");
  bench.figure("runs whose bank holds none of them", static_cast<double>(waiting_runs), "> 0");
  if (counted_runs == 0 || waiting_runs == 0)
    bench.fail(bench.stimulus, "run starts both before and after the ten discards",
               std::to_string(waiting_runs) + " before, " + std::to_string(counted_runs) + " after");
  bench.pass();
}

// CATCH-UP PAST THE FRONTIER

constexpr int kLagging = 2;
constexpr uint32_t kCatchUpHalfWidth = 100;
constexpr uint32_t kCatchUpShadow = 768;
constexpr uint32_t kCatchUpLatency = 700;
constexpr std::array<uint32_t, 3> kCatchUpTimeout = {4096, 192, 1000};
constexpr std::array<unsigned, 3> kCatchUpLag = {2, 4, 600};
constexpr std::array<double, 3> kCatchUpRate = {0.04, 0.05, 0.04};
constexpr uint64_t kCatchUpShadowWrite = 2000;  // cycles after the run start
constexpr uint64_t kCatchUpSilence = 2100;
constexpr uint64_t kCatchUpReturn = 2810;
constexpr uint64_t kCatchUpBatchAt = 2596;  // coarse time of the 24 held-back primitives at one time
constexpr uint64_t kCatchUpBatch = 24;
constexpr int64_t kCatchUpReferenceAfter = 384;  // fine steps from the batch to the reference
constexpr uint64_t kCatchUpRunFrom = 2606;       // one primitive a cycle for 200 cycles
constexpr uint64_t kCatchUpRun = 200;
constexpr uint64_t kCatchUpHeld = 3600;  // the watermark of source 1 stays at the end of the run until then
constexpr uint64_t kCatchUpEnd = 4800;
// Coarse times without references, whose start ranges could hold the first catch-up frame of source 1, the
// frontier passing its watermark or the heartbeat after the hold
constexpr std::array<std::pair<uint64_t, uint64_t>, 3> kCatchUpQuiet = {{{2160, 2250}, {2745, 2835}, {2930, 3015}}};

// Random coarse times at the given rate from the coarse time from up to to, each with a random fine phase
std::vector<uint64_t> random_times(Bench& bench, double rate, uint64_t from, uint64_t to) {
  std::uniform_real_distribution<double> unit(0, 1);
  std::vector<uint64_t> times;
  for (uint64_t coarse = from; coarse < to; ++coarse)
    if (unit(bench.rng) < rate) times.push_back(fine(coarse, static_cast<int64_t>(draw(bench.rng, kFine))));
  return times;
}

// Source 2 arrives 600 cycles after its times, so the frontier runs about 600 cycles behind now. Source 1
// falls silent while late with its primitives held back, among them 24 at one time t_b, and a reference
// follows at t_b + 384. HALF_WIDTH 768 of source 1 waits in the shadow set. When source 1 sends its backlog,
// its watermark passes the reference's window while it is still late, and its entries at t_b lie between the
// cutoff of the shadow half-width and the window. The cutoff of a late source uses the half-width in force,
// so they are discarded and counted, and the reference starts within the bound.
void test_late_catch_up_shadow(Bench& bench) {
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.latency = kCatchUpLatency;
  set.link_timeout = 5000;
  for (int s : {0, kLate, kLagging}) {
    set.enable[s] = true;
    set.half_width[s] = kCatchUpHalfWidth;
    set.late_timeout[s] = kCatchUpTimeout[s];
  }
  set.cond[0].enable = true;
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s : {0, kLate, kLagging}) bench.make_script(s);
  bench.follow_rejoins = true;
  bench.run_start(set.preset);
  bench.start_sources();
  const uint64_t start = bench.now;

  // Scripts
  for (int s : {0, kLate, kLagging}) {
    bench.script[s]->set_lag(kCatchUpLag[s], start);
    bench.script[s]->set_idle_limit(32);
  }
  const uint64_t batch = fine(start + kCatchUpBatchAt, static_cast<int64_t>(draw(bench.rng, kFine)));
  const uint64_t reference = sgt_model::decision_time_add(batch, kCatchUpReferenceAfter);
  std::vector<uint64_t> refs;
  uint64_t from = start + 20;
  for (const auto& [quiet, until] : kCatchUpQuiet) {
    for (uint64_t time : random_times(bench, kCatchUpRate[0], from, start + quiet)) refs.push_back(time);
    from = start + until;
  }
  for (uint64_t time : random_times(bench, kCatchUpRate[0], from, start + kCatchUpEnd)) refs.push_back(time);
  refs.push_back(reference);
  std::sort(refs.begin(), refs.end());
  for (size_t k = 0; k < refs.size(); ++k) bench.script[0]->add(refs[k], static_cast<uint16_t>(k));
  for (uint64_t time : random_times(bench, kCatchUpRate[kLagging], start + 20, start + kCatchUpEnd))
    bench.script[kLagging]->add(time, 0x200);
  std::vector<uint64_t> late = random_times(bench, kCatchUpRate[kLate], start + 20, start + kCatchUpBatchAt);
  late.insert(late.end(), kCatchUpBatch, batch);
  for (uint64_t time : random_times(bench, kCatchUpRate[kLate], start + kCatchUpBatchAt + 1, start + kCatchUpRunFrom))
    late.push_back(time);
  for (uint64_t k = 0; k < kCatchUpRun; ++k)
    late.push_back(fine(start + kCatchUpRunFrom + k, static_cast<int64_t>(draw(bench.rng, kFine))));
  late.push_back(fine(start + kCatchUpHeld, static_cast<int64_t>(draw(bench.rng, kFine))));
  for (uint64_t time : random_times(bench, kCatchUpRate[kLate], start + kCatchUpHeld + 1, start + kCatchUpEnd))
    late.push_back(time);
  for (size_t k = 0; k < late.size(); ++k) bench.script[kLate]->add(late[k], static_cast<uint16_t>(0x100 + k));
  bench.script[kLate]->silence(start + kCatchUpSilence, start + kCatchUpReturn);
  bench.script[kLate]->hold(start + kCatchUpRunFrom + kCatchUpRun, start + kCatchUpHeld);
  bench.stimulus = "sources 0 (reference), 1 and 2 at 4%, 5% and 4% a cycle arriving 2, 4 and 600 cycles after "
                   "their times with watermarks as far behind, HALF_WIDTH 100, LATE_TIMEOUT 4096, 192 and 1000, "
                   "LINK_TIMEOUT 5000, L 700, one accept-all condition, preset " + hex(set.preset) +
                   "; HALF_WIDTH 768 of source 1 written to the shadow set in cycle 2000 of the run; source 1 "
                   "silent from cycle 2100 to 2810 with its primitives held back, among them 24 at t_b = " +
                   hex(batch) + " and one a cycle from coarse time 2606 for 200 cycles, then sent at the link's "
                   "rate with its watermark held at coarse time 2806 until its next primitive at 3600; a reference at "
                   "t_b + 384 and none at coarse times 2160 to 2249, 2745 to 2834 and 2930 to 3014";

  // Shadow write, silence and catch-up
  bench.run(start + kCatchUpShadowWrite - bench.now);
  bench.shadow_half_width(kLate, kCatchUpShadow);
  bench.run(start + kCatchUpEnd + 200 - bench.now);
  const Run& run = bench.runs_.back();
  const auto& episodes = run.decision.late_episodes(kLate);
  if (episodes.size() != 1 || !episodes.front().rejoined)
    bench.fail(bench.stimulus, "one late period of source 1, ended by a rejoin (model)",
               std::to_string(episodes.size()) + " periods" +
                   (episodes.empty() || episodes.back().rejoined ? "" : ", the last still late"));
  std::printf("source 1 declared late in cycle %" PRIu64 ", rejoining commit in cycle %" PRIu64 " (model)\n",
              episodes.front().declared_cycle - run.start_cycle, episodes.front().rejoin_cycle - run.start_cycle);

  // The reference at t_b + 384 and the late bits
  uint64_t ambiguous = 0;
  uint64_t caught_up = 0;
  bool found = false;
  for (const DecisionResult& result : run.decision.decide(nullptr)) {
    if (result.late_ambiguous != 0) {
      ++ambiguous;
      std::printf("reference %s: late bit of sources %s open (model)\n", hex(result.ref_time).c_str(),
                  hex(result.late_ambiguous).c_str());
    }
    const bool late_one = (result.late >> kLate) & 1u;
    caught_up += !late_one && tdiff(result.ref_time, batch) > 0 && (result.ref_time >> 8) < start + kCatchUpRunFrom + kCatchUpRun;
    if (result.ref_time != reference) continue;
    found = true;
    if (late_one)
      bench.fail(bench.stimulus, "source 1 taking part in the reference at t_b + 384 (model)", "seen late");
  }
  if (!found) bench.fail(bench.stimulus, "the reference at t_b + 384 decided (model)", "skipped or not committed");
  if (ambiguous != 0)
    bench.fail(bench.stimulus, "a stimulus that decides the late bit of every reference",
               std::to_string(ambiguous) + " references whose start range holds the catch-up or the declaration");
  bench.figure("references after t_b that source 1 takes part in while late (model)", static_cast<double>(caught_up),
               "> 0");

  // The batch at t_b counts among the discards of the late period
  uint64_t batch_counted = 0;
  for (const sgt_model::DecisionDiscard& discard : run.decision.late_discards(kLate, bench.cycle))
    batch_counted += discard.time == batch && discard.certain;
  bench.figure("primitives at t_b below the cutoff C of the late period (model)", static_cast<double>(batch_counted),
               std::to_string(kCatchUpBatch));
  if (batch_counted != kCatchUpBatch)
    bench.fail(bench.stimulus, "the 24 primitives at t_b below C (model)", std::to_string(batch_counted));
  directed_check(bench);
  expect_discards(bench, 0, false);
  bench.pass();
}

// RUN START SWEEP

constexpr uint32_t kSweepHalfWidth = 768;
constexpr uint32_t kSweepLatency = 1500;
constexpr uint32_t kSweepLateTimeout = 192;
constexpr uint32_t kSweepReferenceTimeout = 4096;
constexpr double kSweepRate = 0.04;
constexpr std::array<uint64_t, 2> kSweepLag = {2, 4};
constexpr uint64_t kSweepTraffic = 600;
constexpr uint64_t kSweepSilence = 640;    // from the first primitive time to the silence of source 1
constexpr uint64_t kSweepHold = 880;       // to the hold of the reference source's watermark, after the declaration
constexpr uint64_t kSweepHoldCycles = 250;
constexpr uint64_t kSweepSend = 190;       // from the hold to the frame of the ten, too late for a rejoin
constexpr uint64_t kSweepWaiting = 10;
constexpr uint64_t kSweepSettle = 16;      // cycles from a run start to the reads, past the counts that follow it
constexpr uint64_t kSweepNever = uint64_t{1} << 38;
// Run start delays after the trailer, all of 0 to 20 and some at which the model places the ten in the bank
constexpr std::array<uint64_t, 28> kSweepDelays = {0,  1,  2,  3,  4,  5,  6,  7,  8,  9,  10, 11, 12,  13,
                                                   14, 15, 16, 17, 18, 19, 20, 24, 32, 48, 64, 96, 160, 200};

// Both sources at 4% a cycle from the given coarse time, with the silence, the hold and the ten when asked.
// Returns the coarse time W_h of the held watermark.
uint64_t sweep_script(Bench& bench, uint64_t from, bool late_period) {
  const uint64_t held = from + kSweepHold;
  std::vector<uint64_t> refs = random_times(bench, kSweepRate, from, from + kSweepTraffic);
  for (size_t k = 0; k < refs.size(); ++k) bench.script[0]->add(refs[k], static_cast<uint16_t>(k));
  std::vector<uint64_t> late = random_times(bench, kSweepRate, from, from + kSweepTraffic);
  if (late_period) {
    bench.script[0]->hold(held, held + kSweepHoldCycles);
    bench.script[kLate]->silence(from + kSweepSilence, held + kSweepSend);
    bench.script[kLate]->silence(held + kSweepSend + 1, kSweepNever);
    bench.script[kLate]->hold(held + 3, kSweepNever);
    late.insert(late.end(), kSweepWaiting, fine(held + 2, static_cast<int64_t>(draw(bench.rng, kFine))));
  }
  for (size_t k = 0; k < late.size(); ++k) bench.script[kLate]->add(late[k], static_cast<uint16_t>(0x100 + k));
  return held;
}

// Scripts of a new run on the new time base, heartbeats only until the test adds primitives
void sweep_sources(Bench& bench) {
  for (int s : {0, kLate}) {
    bench.make_script(s);
    bench.script[s]->set_lag(kSweepLag[s], bench.now);
  }
  bench.start_sources();
}

// Trailer cycle of the first frame of the reference source whose header comes in this cycle or later
uint64_t next_frame_trailer(Bench& bench, uint64_t within) {
  bool header = false;
  for (uint64_t limit = bench.cycle + within; bench.cycle < limit;) {
    bench.step();
    const bool valid = (bench.top->link_valid_i & 1u) != 0;
    const bool ctrl = (bench.top->link_ctrl_i & 1u) != 0;
    const uint32_t kind = bench.top->link_data_i[0] >> 28;
    if (valid && ctrl && kind == 0x1) header = true;
    if (header && valid && ctrl && kind == 0x2) return bench.cycle + 1;
  }
  bench.fail(bench.stimulus, "a frame of the reference source within " + std::to_string(within) + " cycles", "none");
}

std::string value_list(const std::vector<uint64_t>& values) {
  std::string text;
  for (uint64_t value : values) text += (text.empty() ? "" : " or ") + std::to_string(value);
  return text;
}

// Sources 0 (reference) and 1 send primitives at 4% a cycle, 2 and 4 cycles after their times, for 600
// cycles. Source 1 falls silent and is declared late. The reference source then sends no primitives and
// holds its watermark at W_h for 250 cycles, while source 1 sends one frame of ten primitives at W_h + 2
// cycles whose watermark is too old to rejoin it. The first heartbeat frame of the reference source after
// the hold (trailer in cycle c) moves the cutoff past all ten in one cycle, and a run start pulse follows in
// cycle c + d. Each delay d has its own run, and the run start of one begins the run of the next. The
// discard counter of source 1 must hold a total of the model in the bank latched at the run start, and
// the model's count of the new run in the live set. With +shard=K/N the run covers the Kth of N ranges of
// the delays.
void test_late_discard_run_start_sweep(Bench& bench) {
  const sgt_tb::Shard shard = sgt_tb::shard_arg(bench.top->contextp());
  if (!shard.valid) bench.fail("run start sweep", "+shard=K/N with K below N", "malformed +shard");
  const size_t first = shard.first(kSweepDelays.size());
  const size_t last = shard.last(kSweepDelays.size());

  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.latency = kSweepLatency;
  set.link_timeout = 5000;
  for (int s : {0, kLate}) {
    set.enable[s] = true;
    set.half_width[s] = kSweepHalfWidth;
  }
  set.late_timeout[0] = kSweepReferenceTimeout;
  set.late_timeout[kLate] = kSweepLateTimeout;
  set.cond[0].enable = true;
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.follow_rejoins = true;
  bench.run_start_command(set.preset);
  sweep_sources(bench);
  bench.stimulus = "sources 0 (reference) and 1 at 4% a cycle arriving 2 and 4 cycles after their times for 600 "
                   "cycles, HALF_WIDTH 768, LATE_TIMEOUT 4096 and 192, LINK_TIMEOUT 5000, L 1500, one accept-all "
                   "condition, preset " + hex(set.preset) + ", first run start by RUN_START; source 1 silent "
                   "and late, the reference source's watermark held at W_h for 250 cycles, ten primitives of "
                   "source 1 at W_h + 2 cycles in one frame while late, then a run start pulse d cycles after the "
                   "trailer of the reference source's first heartbeat frame after the hold, in one run per d";
  const std::string shape = bench.stimulus;

  std::string expected;
  std::string observed;
  std::string banks;
  uint64_t counted_runs = 0;
  uint64_t certain_runs = 0;
  uint64_t open_runs = 0;
  for (size_t k = first; k < last; ++k) {
    const uint64_t delay = kSweepDelays[k];
    const size_t index = bench.runs_.size() - 1;
    const uint64_t from = bench.now + 20;
    const uint64_t held = sweep_script(bench, from, true);

    // Late period and the ten
    bench.run(held - bench.now);
    const uint64_t hold_cycle = bench.cycle;
    bench.run(held + kSweepHoldCycles - bench.now);
    const auto& periods = bench.runs_[index].decision.late_episodes(kLate);
    if (periods.size() != 1 || periods.front().rejoined || periods.front().declared_cycle >= hold_cycle)
      bench.fail(shape + ", d = " + std::to_string(delay),
                 "one late period of source 1, declared before the hold in cycle " + std::to_string(hold_cycle) +
                     " and not rejoined (model)",
                 std::to_string(periods.size()) + " periods" +
                     (periods.empty() ? "" : ", the first declared in cycle " +
                                                 std::to_string(periods.front().declared_cycle) +
                                                 (periods.front().rejoined ? " and rejoined" : "")));
    const uint64_t trailer = next_frame_trailer(bench, 100);
    bench.run(trailer + delay - bench.cycle);
    bench.run_start(set.preset);

    // The ended run's bank and the new run's live set
    sweep_sources(bench);
    bench.run(kSweepSettle);
    const std::vector<uint64_t> totals = bench.run_discard_totals(index, kLate);
    const Bench::DiscardRange live = bench.late_discards(index + 1, kLate, bench.runs_.back().start_cycle, ~0ULL);
    const uint32_t address = SGT_SRC_COUNTER(kLate, SGT_SRC_DISCARD);
    const uint32_t bank = bench.read(SGT_BANK(address));
    const uint32_t now_live = bench.read(address);
    std::printf("run start pulse %" PRIu64 " cycles after the trailer in cycle %" PRIu64
                ": source 1 entries discarded in the bank %u (model %s), live %u (model %" PRIu64 ")\n",
                delay, trailer, bank, value_list(totals).c_str(), now_live, live.low);
    const std::string where = "d = " + std::to_string(delay) + ": ";
    if (std::find(totals.begin(), totals.end(), bank) == totals.end()) {
      expected += (expected.empty() ? "" : "; ") + where + "bank " + value_list(totals);
      observed += (observed.empty() ? "" : "; ") + where + "bank " + std::to_string(bank);
    }
    if (live.uncertain != 0 || now_live < live.low || now_live > live.high) {
      expected += (expected.empty() ? "" : "; ") + where + "live " + std::to_string(live.low) +
                  (live.uncertain != 0 ? " (" + std::to_string(live.uncertain) + " uncertain)" : "");
      observed += (observed.empty() ? "" : "; ") + where + "live " + std::to_string(now_live);
    }
    banks += (banks.empty() ? "" : " ") + std::to_string(delay) + ":" + std::to_string(bank);
    counted_runs += bank == kSweepWaiting;
    certain_runs += totals.size() == 1 && totals.front() == kSweepWaiting;
    open_runs += totals.size() > 1;
    bench.capture_bank(index);
    bench.capture_source_bank(index);
  }
  bench.stimulus = shape + ", d from " + std::to_string(kSweepDelays[first]) + " to " +
                   std::to_string(kSweepDelays[last - 1]);
  std::printf("bank of source 1 entries discarded by d: %s\n", banks.c_str());
  bench.figure("runs whose bank holds the ten", static_cast<double>(counted_runs), "> 0");
  bench.figure("runs whose bank the model gives as 10 alone", static_cast<double>(certain_runs), "> 0");
  bench.figure("runs whose bank the model leaves at 0 or 10", static_cast<double>(open_runs), "> 0");
  if (!expected.empty()) bench.fail(bench.stimulus, expected, observed);
  if (shard.count == 1 && (certain_runs == 0 || open_runs == 0))
    bench.fail(bench.stimulus, "delays at which the model gives the bank as 10 alone and as 0 or 10",
               std::to_string(certain_runs) + " and " + std::to_string(open_runs) + " runs");

  // A last run without a late period, then every check of the bench
  sweep_script(bench, bench.now + 20, false);
  bench.run(kSweepTraffic + 100);
  bench.drain();
  traffic_verify(bench, true);
  const size_t ended = last - first;
  for (size_t r = 0; r < ended; ++r) bench.check_flush_bank(r);
  bench.check_source_banks(ended);
  bench.pass();
}

const TestRegistrar kDiscardTests({
    {"late_discard_both_sides", test_late_discard_both_sides},
    {"late_discard_run_start", test_late_discard_run_start},
    {"late_discard_disable", test_late_discard_disable},
    {"late_discard_second_rejoin", test_late_discard_second_rejoin},
    {"late_discard_raise", test_late_discard_raise},
    {"late_discard_raise_while_late", test_late_discard_raise_while_late},
    {"late_rejoin_wider_commit", test_late_rejoin_wider_commit},
    {"late_discard_waiting", test_late_discard_waiting},
    {"late_discard_third_declaration", test_late_discard_third_declaration},
    {"late_rejoin_lag", test_late_rejoin_lag},
    {"late_discard_after_rejoin", test_late_discard_after_rejoin},
    {"late_random_silences", test_late_random_silences},
    {"skip_count_spill_ends", test_skip_count_spill_ends},
    {"skip_count_run_start", test_skip_count_run_start},
    {"late_discard_run_start_burst", test_late_discard_run_start_burst},
    {"late_catch_up_shadow", test_late_catch_up_shadow},
    {"late_discard_run_start_sweep", test_late_discard_run_start_sweep},
});

}  // namespace
}  // namespace sgt_top
