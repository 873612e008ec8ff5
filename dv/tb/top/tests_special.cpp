// Special trigger tests of the sgt_central bench.
#include <limits>
#include <memory>

#include "top_bench.h"

namespace sgt_top {
namespace {

// Specials of a type sent in the last run, and those since its last spill end (the live counter)
uint64_t sent(const Bench& bench, unsigned type, bool live_only) {
  uint64_t count = 0;
  for (const StrobeSeen& strobe : bench.strobes_)
    if (strobe.type == type && strobe.run + 1 == bench.runs_.size() &&
        (!live_only || !bench.live_epoch_ || strobe.cycle >= bench.live_from_cycle_))
      ++count;
  return count;
}

// Specials sent by type against the design's counters and against a floor the stimulus guarantees
void expect_sent(Bench& bench, unsigned type, uint64_t at_least) {
  const uint64_t live = sent(bench, type, true);
  const uint32_t counter = bench.read(0x1900u + 4u * type);
  if (counter != live)
    bench.fail(bench.stimulus, std::string(special::type_name(type)) + " specials sent counter = " +
                                   std::to_string(live) + " strobes seen since the last spill end",
               std::to_string(counter));
  const uint64_t count = sent(bench, type, false);
  if (count < at_least)
    bench.fail(bench.stimulus, "at least " + std::to_string(at_least) + " " + special::type_name(type) + " strobes",
               std::to_string(count));
}

// Input pulses as cycle windows [from, to)
struct Pulses {
  std::vector<std::pair<uint64_t, uint64_t>> spill_start, spill_stop, choke, error, release;
  uint16_t choke_bits = 0;
  uint16_t error_bits = 0;
};

bool within(const std::vector<std::pair<uint64_t, uint64_t>>& windows, uint64_t at) {
  for (const auto& window : windows)
    if (at >= window.first && at < window.second) return true;
  return false;
}

void drive(Bench& bench, std::shared_ptr<Pulses> pulses) {
  bench.driver = [pulses](Bench& b) {
    b.spill_start_in = within(pulses->spill_start, b.cycle);
    b.spill_stop_in = within(pulses->spill_stop, b.cycle);
    b.choke_in = within(pulses->choke, b.cycle) ? pulses->choke_bits : 0;
    b.error_in = within(pulses->error, b.cycle) ? pulses->error_bits : 0;
    b.eb_release_in = within(pulses->release, b.cycle);
  };
}

// A COMMAND write timed so that its bits act in cycle at, the cycle after the end of the write
uint64_t command_at(Bench& bench, uint64_t at, uint32_t bits) {
  static uint64_t write_cycles = 0;
  if (write_cycles == 0) {
    const uint64_t before = bench.cycle;
    bench.read(SGT_STATUS);
    write_cycles = bench.cycle - before;
  }
  if (bench.cycle + write_cycles > at) bench.fail(bench.stimulus, "a COMMAND write acting in cycle " + std::to_string(at), "too late in the bench");
  bench.run(at - write_cycles - bench.cycle);
  if (bits & SGT_COMMAND_LOCK_RELEASE)
    bench.lock_release_command();
  else
    bench.write(SGT_COMMAND, bits);
  if (bench.cycle != at)
    bench.fail(bench.stimulus, "a COMMAND write acting in cycle " + std::to_string(at), "cycle " + std::to_string(bench.cycle));
  return at;
}

std::vector<uint64_t> cycles_of(const Bench& bench, unsigned type) {
  std::vector<uint64_t> cycles;
  for (const StrobeSeen& strobe : bench.strobes_)
    if (strobe.type == type) cycles.push_back(strobe.cycle);
  return cycles;
}

std::string list(const std::vector<uint64_t>& cycles) {
  std::string text;
  for (uint64_t at : cycles) text += (text.empty() ? "" : " ") + std::to_string(at);
  return text.empty() ? "none" : text;
}

void expect_cycles(Bench& bench, unsigned type, const std::vector<uint64_t>& want, const std::string& rule) {
  const std::vector<uint64_t> got = cycles_of(bench, type);
  if (got != want)
    bench.fail(bench.stimulus, std::string(special::type_name(type)) + " strobes in cycles " + list(want) + " (" + rule + ")",
               "cycles " + list(got));
}

void expect_counter(Bench& bench, const std::string& what, uint32_t addr, uint64_t want) {
  const uint32_t got = bench.read(addr);
  if (got != want) bench.fail(bench.stimulus, what + " (" + hex(addr) + ") = " + std::to_string(want), std::to_string(got));
}

constexpr uint32_t kMerged = 0x1940;
constexpr uint32_t kSuppressed = 0x1980;

// Each type alone, without physics traffic
void test_special_each(Bench& bench) {
  ThrottleSettings t;
  t.choke_enable = 0x0004;
  t.error_enable = 0x0010;
  t.special.calib_offset = 40;
  directed_start(bench, 192, t);
  bench.stimulus = "reference source idle; SCALER and CALIBRATE commands, spill start and stop inputs, choke 2 and "
                   "error 4 raised and lowered";
  bench.run(200);
  bench.write(SGT_COMMAND, SGT_COMMAND_SCALER);
  bench.run(300);
  const uint64_t calibrate = bench.cycle;
  bench.write(SGT_COMMAND, SGT_COMMAND_CALIBRATE);
  bench.run(400);
  bench.driver = [](Bench& b) {
    const uint64_t phase = b.cycle % 4000;
    b.spill_start_in = phase >= 100 && phase < 102;
    b.spill_stop_in = phase >= 1100 && phase < 1102;
    b.choke_in = phase >= 2000 && phase < 2500 ? 0x0004 : 0;
    b.error_in = phase >= 3000 && phase < 3500 ? 0x0010 : 0;
  };
  bench.run(8000);
  bench.driver = nullptr;
  directed_check(bench);
  expect_sent(bench, special::kScaler, 1);
  expect_sent(bench, special::kCalibration, 1);
  expect_sent(bench, special::kSpillStart, 2);
  expect_sent(bench, special::kSpillStop, 2);
  expect_sent(bench, special::kChokeOn, 2);
  expect_sent(bench, special::kChokeOff, 2);
  expect_sent(bench, special::kErrorOn, 2);
  expect_sent(bench, special::kErrorOff, 2);
  for (const StrobeSeen& strobe : bench.strobes_)
    if (strobe.type == special::kCalibration) {
      const uint64_t earliest = calibrate + 40 + special::kCalibGuard;
      if (strobe.cycle < earliest)
        bench.fail(bench.stimulus, "calibration slot at least now + CALIB_OFFSET + 8 after the command (cycle " +
                                       std::to_string(earliest) + ")",
                   "cycle " + std::to_string(strobe.cycle));
    }
  bench.pass();
}

// Random stream's mean rate against threshold / 2^32 within five standard deviations of the run's length.
// The check runs 100,000 cycles (mean 250, sigma 15.8), and make long runs 400,000 (mean 1,000, sigma 31.6).
void random_rate_run(Bench& bench, uint64_t cycles) {
  ThrottleSettings t;
  t.special.random_threshold = 0xFFFFFFFFu / 400;
  directed_start(bench, 192, t);
  bench.stimulus = "RANDOM_THRESHOLD 2^32 / 400 for " + std::to_string(cycles) + " cycles, no physics";
  const uint64_t from = bench.cycle;
  bench.run(cycles);
  directed_check(bench);
  uint64_t count = 0;
  for (const StrobeSeen& strobe : bench.strobes_) count += strobe.type == special::kRandom && strobe.cycle >= from;
  const uint32_t merged = bench.read(0x1940u + 4u * special::kRandom);
  const double mean = special::random_mean(t.special.random_threshold, cycles);
  const double sigma = special::random_sigma(t.special.random_threshold, cycles);
  bench.figure("random strobes plus merged requests in " + std::to_string(cycles) + " cycles",
               static_cast<double>(count + merged), std::to_string(mean) + " +- 5 x " + std::to_string(sigma));
  if (std::fabs(static_cast<double>(count + merged) - mean) > 5 * sigma)
    bench.fail(bench.stimulus, "requests within " + std::to_string(mean) + " +- " + std::to_string(5 * sigma),
               std::to_string(count) + " strobes and " + std::to_string(merged) + " merged");
  expect_sent(bench, special::kRandom, 1);
  bench.pass();
}

void test_random_rate(Bench& bench) { random_rate_run(bench, 100000); }
void test_random_rate_long(Bench& bench) { random_rate_run(bench, 400000); }

// Calibration at the CALIB_OFFSET limits; the pulse precedes the strobe by exactly the offset
void test_calib_limits(Bench& bench) {
  for (uint32_t offset : {0u, 65535u}) {
    ThrottleSettings t;
    t.special.calib_offset = offset;
    directed_start(bench, 192, t);
    bench.stimulus = "CALIBRATE with CALIB_OFFSET " + std::to_string(offset) + " and a reference admitted near it";
    directed_reference(bench, 30, 192);
    bench.run(5);
    bench.write(SGT_COMMAND, SGT_COMMAND_CALIBRATE);
    bench.run(offset + 2000);
    directed_check(bench);
    expect_sent(bench, special::kCalibration, 1);
    if (bench.calib_pulses.empty()) bench.fail(bench.stimulus, "a calibration pulse", "none");
  }
  bench.pass();
}

// All types at once under the load, with periodic streams between spill edges from the internal generator
void specials_load(Bench& bench, uint32_t latency) {
  TrafficOptions options;
  options.latency = latency;
  options.tweak = [](Settings& set) {
    set.write_throttle = true;
    special::Settings& sp = set.throttle.special;
    set.throttle.choke_enable = 0x00FF;
    set.throttle.error_enable = 0xFF00;
    sp.periodic[0] = {700, 100, 20000};
    sp.periodic[1] = {1300, 500, 25000};
    sp.random_threshold = 0xFFFFFFFFu / 2000;
    sp.calib_offset = 300;
    sp.calib_period = 9000;
    sp.spill_internal = true;
    sp.spill_period = 40000;
    sp.spill_length = 30000;
    sp.scaler_period = 5000;
  };
  bench.throttle_checks = true;
  traffic_start(bench, options);
  bench.driver = [](Bench& b) {
    const uint64_t phase = b.cycle % 17000;
    b.choke_in = phase >= 3000 && phase < 3400 ? 0x0003 : 0;
    b.error_in = phase >= 9000 && phase < 9100 ? 0x0300 : 0;
  };
  bench.stimulus += ", every special type: periodic A/B, random, calibration every 9000, internal spill 40000/30000, "
                    "scaler every 5000, choke and error pulses";
  bench.run(100000);
  bench.driver = nullptr;
  bench.drain();
  traffic_verify(bench, false);
  for (unsigned type : {special::kPeriodicA, special::kPeriodicB, special::kRandom, special::kCalibration,
                        special::kSpillStart, special::kSpillStop, special::kScaler, special::kChokeOn,
                        special::kChokeOff, special::kErrorOn, special::kErrorOff})
    expect_sent(bench, type, 1);
  bench.pass();
}

void test_specials_load_192(Bench& bench) { specials_load(bench, 192); }
void test_specials_load_9600(Bench& bench) { specials_load(bench, 9600); }

// Placement cycles of a command, a spill input, a choke input and a calibration
void test_special_cycles(Bench& bench) {
  ThrottleSettings t;
  t.choke_enable = 0x0004;
  t.special.calib_offset = 30;
  directed_start(bench, 192, t);
  bench.stimulus = "reference source idle, SPACING 8, CALIB_OFFSET 30; SCALER command, spill start pulse, choke 2 "
                   "high for 100 cycles, CALIBRATE command, each alone";
  auto pulses = std::make_shared<Pulses>();
  pulses->choke_bits = 0x0004;
  drive(bench, pulses);
  bench.run(100);
  const uint64_t scaler = command_at(bench, bench.cycle + 20, SGT_COMMAND_SCALER);
  const uint64_t spill = bench.cycle + 100;
  pulses->spill_start.push_back({spill, spill + 1});
  const uint64_t choke = spill + 100;
  pulses->choke.push_back({choke, choke + 100});
  bench.run(choke + 300 - bench.cycle);
  const uint64_t calibrate = command_at(bench, bench.cycle + 20, SGT_COMMAND_CALIBRATE);
  bench.run(300);
  bench.driver = nullptr;
  directed_check(bench);
  expect_cycles(bench, special::kSpillStart, {spill + 5},
                "input edge in cycle " + std::to_string(spill) + ", spill start 3 cycles later, pending 1 after that");
  expect_cycles(bench, special::kChokeOn, {choke + 4},
                "input high from cycle " + std::to_string(choke) + ", seen 2 cycles later, pending 1 after that");
  expect_cycles(bench, special::kChokeOff, {choke + 104}, "input low from cycle " + std::to_string(choke + 100));
  expect_cycles(bench, special::kScaler, {scaler + 2},
                "command acting in cycle " + std::to_string(scaler) + ", pending one cycle later, placed there");
  expect_cycles(bench, special::kCalibration, {calibrate + 1 + 30 + special::kCalibGuard},
                "command acting in cycle " + std::to_string(calibrate) + ", claimed one cycle later at now + 30 + 8");
  if (!std::binary_search(bench.calib_pulses.begin(), bench.calib_pulses.end(), calibrate + 1 + special::kCalibGuard))
    bench.fail(bench.stimulus, "calib_pulse_o in cycle " + std::to_string(calibrate + 9), "cycles " + list(bench.calib_pulses));
  bench.pass();
}

// Periodic streams started by spill starts and ended by a spill stop or by their STOP offset
void test_periodic_spill_edges(Bench& bench) {
  ThrottleSettings t;
  t.special.periodic[0] = {40, 35, 1000};
  t.special.periodic[1] = {50, 7, 120};
  directed_start(bench, 192, t);
  bench.stimulus = "reference source idle, SPACING 8, periodic A period 40 start 35 stop 1000, periodic B period 50 "
                   "start 7 stop 120, spill inputs: start, stop 300 cycles later, start again, stop 390 cycles later";
  auto pulses = std::make_shared<Pulses>();
  drive(bench, pulses);
  const uint64_t first = bench.cycle + 50;
  const uint64_t second = first + 600;
  pulses->spill_start = {{first, first + 1}, {second, second + 1}};
  pulses->spill_stop = {{first + 300, first + 301}, {second + 390, second + 391}};
  bench.run(second + 600 - bench.cycle);
  bench.driver = nullptr;
  directed_check(bench);

  // Spill start s three cycles after the edge; a firing at s + 1 + offset is pending two cycles later
  std::vector<uint64_t> want_a, want_b, want_start, want_stop;
  for (const auto& spill : {std::make_pair(first + 3, first + 303), std::make_pair(second + 3, second + 393)}) {
    const uint64_t s = spill.first;
    want_start.push_back(s + 2);
    want_stop.push_back(spill.second + 2);
    for (const auto& stream : {std::make_pair(&t.special.periodic[0], &want_a), std::make_pair(&t.special.periodic[1], &want_b)})
      for (uint64_t offset : special::periodic_offsets(*stream.first, ~0ULL))
        if (s + 1 + offset < spill.second) stream.second->push_back(s + 1 + offset + 3);
  }
  expect_cycles(bench, special::kSpillStart, want_start, "spill start 3 cycles after the edge, pending 1 cycle later");
  expect_cycles(bench, special::kSpillStop, want_stop, "spill stop 3 cycles after the edge, pending 1 cycle later");
  expect_cycles(bench, special::kPeriodicA, want_a, "firings at s + 1 + 35 + 40k before the spill stop, pending 2 cycles later");
  expect_cycles(bench, special::kPeriodicB, want_b, "firings at s + 1 + 7 + 50k below offset 120, pending 2 cycles later");
  expect_sent(bench, special::kPeriodicA, want_a.size());
  expect_sent(bench, special::kPeriodicB, want_b.size());
  bench.pass();
}

// Spill inputs toggling every three cycles with SPACING 40: requests of a pending type merge
void test_spill_toggle_fast(Bench& bench) {
  ThrottleSettings t;
  directed_start(bench, 192, t, 40);
  bench.stimulus = "reference source idle, SPACING 40, ten spill start pulses 6 cycles apart with spill stop pulses 3 "
                   "cycles after each";
  auto pulses = std::make_shared<Pulses>();
  drive(bench, pulses);
  const uint64_t first = bench.cycle + 50;
  for (uint64_t i = 0; i < 10; ++i) {
    pulses->spill_start.push_back({first + 6 * i, first + 6 * i + 1});
    pulses->spill_stop.push_back({first + 6 * i + 3, first + 6 * i + 4});
  }
  bench.run(first + 400 - bench.cycle);
  bench.driver = nullptr;
  directed_check(bench);

  // Requests: start at first + 6i + 4, stop at first + 6i + 7. The first start goes out at once, later ones
  // wait for a free slot SPACING after the last strobe, spill start ahead of spill stop.
  expect_cycles(bench, special::kSpillStart, {first + 5, first + 45, first + 85},
                "start requests merge while one is pending; placed SPACING apart ahead of the stop");
  expect_cycles(bench, special::kSpillStop, {first + 125}, "stop requests merge while one is pending");
  // Each stop ends a spill and latches the bank; the last ends at first + 60
  expect_counter(bench, "spill start requests merged since the last spill end", kMerged + 4 * special::kSpillStart, 0);
  expect_counter(bench, "spill stop requests merged since the last spill end (the stop request at first + 61)",
                 kMerged + 4 * special::kSpillStop, 1);
  expect_counter(bench, "banked spill start merges between the last two spill ends (first + 58)",
                 SGT_BANK(kMerged + 4 * special::kSpillStart), 1);
  expect_counter(bench, "banked spill stop merges between the last two spill ends (first + 55)",
                 SGT_BANK(kMerged + 4 * special::kSpillStop), 1);
  if (bench.read(SGT_STATUS) & SGT_STATUS_SPILL) bench.fail(bench.stimulus, "STATUS[2] clear after the last stop", "set");
  bench.pass();
}

// Reference source 0 alone, as in the other directed tests, with its OFFSET register lag cycles below the offset
// its script sends with, so each reference arrives lag cycles after its compensated time
Settings lagged_start(Bench& bench, uint32_t latency, uint32_t spacing, const ThrottleSettings& t, uint64_t lag) {
  Settings set = directed_configure(bench, latency, spacing, t, -static_cast<int64_t>(lag * kFine));
  // The link stays idle until its compensated watermark is past the run start's {preset, 0}, since a heartbeat
  // below it is an order error
  bench.run_start(set.preset);
  bench.run(lag + 40);
  bench.make_script(0);
  bench.script[0] = std::make_unique<ScriptSource>(0, 0);
  bench.start_sources();
  bench.script[0]->start_now();
  return set;
}

// A reference of the lagged source whose slot falls in cycle slot_cycle; its script time is lag later than its time
void lagged_reference(Bench& bench, uint64_t slot_cycle, uint32_t latency, uint64_t lag) {
  if (slot_cycle + lag < bench.cycle + latency)
    bench.fail(bench.stimulus, "a reference for slot cycle " + std::to_string(slot_cycle), "too late in the bench");
  const uint64_t lead = slot_cycle + lag - latency - bench.cycle;
  bench.script[0]->add(((bench.now + lead) & kCoarseMask) << 8, 0x100);
}

// A calibration claimed around the admission of a candidate within SPACING of the claimed slot
void test_calib_race(Bench& bench) {
  ThrottleSettings t;
  const uint32_t latency = 400;
  const uint32_t spacing = 200;
  t.special.calib_offset = latency - 9 - 20;
  directed_start(bench, latency, t, spacing);
  bench.stimulus = "reference source alone, L 400, SPACING 200, CALIB_OFFSET 371; per trial a CALIBRATE command and a "
                   "reference x cycles from it (x = -40 to 0), so that the claimed slot is 20 + x from the slot and "
                   "the admission races the claim";
  struct Trial {
    int x;
    uint64_t slot;
    uint64_t claim;
  };
  std::vector<Trial> trials;
  for (int x = -40; x <= 0; ++x) {
    const uint64_t act = bench.cycle + 150;
    const uint64_t slot = directed_reference(bench, static_cast<uint64_t>(150 + x), latency);
    const uint64_t acted = command_at(bench, act, SGT_COMMAND_CALIBRATE);
    trials.push_back({x, slot, acted + 1 + t.special.calib_offset + special::kCalibGuard});
    bench.run(std::max(slot + spacing, trials.back().claim) + 300 - bench.cycle);
  }
  directed_check(bench);
  const std::vector<uint64_t> physics = cycles_of(bench, sched::kTypePhysics);
  const std::vector<uint64_t> calibration = cycles_of(bench, special::kCalibration);
  int admitted = 0;
  bool claimed_first = false;
  for (const Trial& trial : trials) {
    const bool strobe = std::binary_search(physics.begin(), physics.end(), trial.slot);
    const uint64_t want = strobe ? trial.slot + spacing : trial.claim;
    const std::string label = "trial x = " + std::to_string(trial.x) + ", slot " + std::to_string(trial.slot);
    if (!std::binary_search(calibration.begin(), calibration.end(), want))
      bench.fail(bench.stimulus + ", " + label,
                 strobe ? "calibration at slot + SPACING (the claim counts the candidate admitted before or with it)"
                        : "calibration at the claim now + CALIB_OFFSET + 8 (the candidate saw the claim and died)",
                 "calibrations " + list(calibration));
    if (strobe && claimed_first)
      bench.fail(bench.stimulus + ", " + label, "admission before the claim only for earlier references", "admitted");
    admitted += strobe;
    claimed_first |= !strobe;
  }
  if (admitted == 0 || !claimed_first)
    bench.fail(bench.stimulus, "both outcomes over the sweep", std::to_string(admitted) + " of " +
                                                                   std::to_string(trials.size()) + " admitted");
  bench.figure("trials admitted before the claim", admitted, "between 1 and 40");
  bench.pass();
}

// A passed calibration is the last slot: candidates less than SPACING after C die with cause spacing whether
// they are admitted before C (against the claim) or in or after the cycle of C (against the placed special).
// The reference source's OFFSET register is kCalibLag cycles below the offset its script sends with, so each
// reference arrives kCalibLag cycles after its compensated time and reaches admission about 16 cycles before
// its slot at L 192. Candidate j (slot C + j) is then admitted about j - 16 cycles from C.
void test_calib_spacing(Bench& bench) {
  constexpr uint32_t kLatency = 192;
  constexpr uint32_t kSpacing = 24;
  constexpr uint32_t kCalibOffset = 100;
  constexpr uint64_t kCalibLag = 156;
  constexpr uint64_t kTrialCycles = 400;
  constexpr uint64_t kCommandLead = 20;
  ThrottleSettings t;
  t.special.calib_offset = kCalibOffset;
  lagged_start(bench, kLatency, kSpacing, t, kCalibLag);
  bench.stimulus = "reference source alone, L " + std::to_string(kLatency) + ", SPACING " + std::to_string(kSpacing) +
                   ", CALIB_OFFSET " + std::to_string(kCalibOffset) + ", source OFFSET -" + std::to_string(kCalibLag) +
                   " cycles; per trial j = 1 to " + std::to_string(kSpacing + 2) +
                   " a CALIBRATE command claiming slot C, a reference with slot C - " + std::to_string(kSpacing + 1) +
                   " and one with slot C + j, which reaches admission about j - 16 cycles from C";

  auto reference_at = [&](uint64_t slot_cycle) { lagged_reference(bench, slot_cycle, kLatency, kCalibLag); };

  // Expected outcomes from the scheduler timeline model, in cycles. A candidate that may be admitted before or
  // after the calibration fires is admitted against both timelines, which must agree.
  sched::Timeline timeline;
  timeline.configure(kSpacing);
  auto admit = [&](sched::Timeline& line, uint64_t slot_cycle) {
    return line.admit((slot_cycle - kLatency) << 8, kLatency).admitted;
  };
  struct Trial {
    unsigned j;
    uint64_t claim;
    uint64_t early;
    uint64_t candidate;
    bool candidate_admitted;
  };
  std::vector<Trial> trials;
  std::vector<uint64_t> want_physics;
  std::vector<uint64_t> want_calibration;
  uint64_t want_spacing = 0;
  bench.run(200);
  for (unsigned j = 1; j <= kSpacing + 2; ++j) {
    const uint64_t base = bench.cycle;
    const uint64_t acts = base + kCommandLead;
    // The command acts in cycle acts and the claim is made one cycle later
    const uint64_t claim = static_cast<uint64_t>(special::calib_claim(static_cast<int64_t>(acts + 1), kCalibOffset,
                                                                       timeline.have_last(),
                                                                       static_cast<int64_t>(timeline.last_slot()),
                                                                       kSpacing));
    const Trial trial{j, claim, claim - kSpacing - 1, claim + j, false};
    reference_at(trial.early);
    reference_at(trial.candidate);
    command_at(bench, acts, SGT_COMMAND_CALIBRATE);
    bench.run(base + kTrialCycles - bench.cycle);

    timeline.claim(claim);
    if (admit(timeline, trial.early)) want_physics.push_back(trial.early);
    else ++want_spacing;
    sched::Timeline before = timeline;
    const bool admitted_before = admit(before, trial.candidate);
    timeline.claim_done();
    timeline.place(claim);
    const bool admitted_after = admit(timeline, trial.candidate);
    if (admitted_before != admitted_after)
      bench.fail(bench.stimulus, "one model outcome for the candidate of trial " + std::to_string(j),
                 "admitted only when seen " + std::string(admitted_before ? "before" : "after") + " the calibration");
    want_calibration.push_back(claim);
    trials.push_back(trial);
    trials.back().candidate_admitted = admitted_after;
    if (admitted_after) want_physics.push_back(trial.candidate);
    else ++want_spacing;
  }
  // A last reference whose record counts the loss of the last trial
  const uint64_t last = bench.cycle + kTrialCycles;
  reference_at(last);
  if (admit(timeline, last)) want_physics.push_back(last);
  bench.run(last + 200 - bench.cycle);
  bench.drain();

  // No two strobes closer than SPACING, physics and special alike
  for (size_t k = 1; k < bench.strobes_.size(); ++k) {
    const StrobeSeen& a = bench.strobes_[k - 1];
    const StrobeSeen& b = bench.strobes_[k];
    if (b.cycle - a.cycle < kSpacing)
      bench.fail(bench.stimulus, "strobes at least SPACING (" + std::to_string(kSpacing) + ") apart",
                 std::string(special::type_name(a.type)) + " strobe in cycle " + std::to_string(a.cycle) + " and " +
                     special::type_name(b.type) + " strobe in cycle " + std::to_string(b.cycle));
  }

  expect_cycles(bench, special::kCalibration, want_calibration, "claims of the model, now + CALIB_OFFSET + 8");
  expect_cycles(bench, sched::kTypePhysics, want_physics, "slots admitted by the timeline model");
  expect_counter(bench, "dead spacing", SGT_DEAD(sched::kSpacing), want_spacing);
  // Lane frames, records and every counter against the bench's run model
  traffic_verify(bench, false);

  // Each dead candidate is counted once, with cause spacing, in the calibration's record or the next one. One
  // counted after the calibration's record died at an admission near or after C, when the calibration had
  // passed its release checks or was about to. A link frame in flight can delay a reference by a few cycles,
  // so the ports do not give the admission cycle more closely.
  auto strobe_index = [&](uint64_t at) {
    for (size_t k = 0; k < bench.strobes_.size(); ++k)
      if (bench.strobes_[k].cycle == at) return k;
    bench.fail(bench.stimulus, "a strobe in cycle " + std::to_string(at), "none");
  };
  auto header = [&](size_t k) {
    if (k >= bench.records_.size() || bench.records_[k].empty())
      bench.fail(bench.stimulus, "a record for strobe " + std::to_string(k), "none");
    return bench.records_[k][0];
  };
  uint64_t dead_after_claim = 0;
  std::string after_trials;
  for (const Trial& trial : trials) {
    if (trial.candidate_admitted) continue;
    const size_t calibration = strobe_index(trial.claim);
    const uint64_t at_claim = header(calibration);
    const uint64_t next = header(calibration + 1);
    const uint64_t lost = (at_claim & 0xFFFF) + (next & 0xFFFF);
    const uint64_t causes = ((at_claim | next) >> 16) & 0x7FF;
    const std::string label = "trial j = " + std::to_string(trial.j) + ", candidate slot " +
                              std::to_string(trial.candidate) + ", calibration at " + std::to_string(trial.claim);
    if (lost != 1 || causes != (1u << sched::kSpacing))
      bench.fail(bench.stimulus + ", " + label,
                 "one loss with cause spacing in the records of the calibration and the strobe after it",
                 std::to_string(lost) + " losses with causes " + hex(causes));
    if ((at_claim & 0xFFFF) == 0) {
      ++dead_after_claim;
      after_trials += " " + std::to_string(trial.j);
    }
  }
  if (dead_after_claim == 0)
    bench.fail(bench.stimulus, "at least one candidate within SPACING after C counted after the calibration's record",
               "none");
  bench.figure("candidates within SPACING after C counted after the calibration's record", dead_after_claim,
               "at least 1 (trials" + after_trials + ")");
  bench.pass();
}

// A calibration dropped under the lock at its slot C keeps candidates within SPACING of C out while they are
// admitted up to C - 1, and no longer from C on. The lag of the reference source brings the admission of a
// candidate with slot S to about S - 16, so the candidates after C cross that cycle. The ports do not give the
// admission delay after window coverage, so SCALER trials measure it first: a special placed in P - 1 is seen by
// the admission of that cycle, and a reservation made earlier keeps the special out of P.
void test_calib_drop_spacing(Bench& bench) {
  constexpr uint32_t kLatency = 192;
  constexpr uint32_t kSpacing = 40;
  constexpr uint32_t kCalibOffset = 100;
  constexpr uint64_t kLag = 156;
  constexpr uint64_t kTrialCycles = 400;
  constexpr uint32_t kDropped = 0x19C0;
  ThrottleSettings t;
  t.lock = true;
  t.special.calib_offset = kCalibOffset;
  lagged_start(bench, kLatency, kSpacing, t, kLag);
  bench.stimulus = "reference source alone, L 192, SPACING 40, CALIB_OFFSET 100, lock on, source OFFSET -156 cycles; "
                   "SCALER trials j = 4 to 30 with the special at P and a reference with slot P + j; calibration "
                   "trials j = -39 to 42, each a CALIBRATE command claiming C, a reference with slot C - 82 whose "
                   "strobe sets the lock, a reference with slot C + j and LOCK_RELEASE acting in cycle C";

  struct Trial {
    bool calibration;
    int j;
    uint64_t special;  // P of the SCALER or C of the calibration
    uint64_t slot;
    uint64_t early;
    uint64_t release;  // cycle of the LOCK_RELEASE after the trial's strobes
  };
  std::vector<Trial> trials;
  auto reference_at = [&](uint64_t slot_cycle) { lagged_reference(bench, slot_cycle, kLatency, kLag); };
  bench.run(200);

  // SCALER trials
  for (int j = 4; j <= 30; ++j) {
    const uint64_t base = bench.cycle;
    const uint64_t acts = base + 150;
    const uint64_t placed = acts + 2;
    reference_at(placed + static_cast<uint64_t>(j));
    command_at(bench, acts, SGT_COMMAND_SCALER);
    const uint64_t release = command_at(bench, placed + 100, SGT_COMMAND_LOCK_RELEASE);
    command_at(bench, placed + 150, SGT_COMMAND_LOCK_RELEASE);
    trials.push_back({false, j, placed, placed + static_cast<uint64_t>(j), 0, release});
    bench.run(base + kTrialCycles - bench.cycle);
  }

  // Calibration trials
  uint64_t last_slot = trials.back().release + 1;
  for (int j = -static_cast<int>(kSpacing) + 1; j <= static_cast<int>(kSpacing) + 2; ++j) {
    const uint64_t base = bench.cycle;
    const uint64_t acts = base + 20;
    const uint64_t claim = static_cast<uint64_t>(
        special::calib_claim(static_cast<int64_t>(acts + 1), kCalibOffset, true, static_cast<int64_t>(last_slot), kSpacing));
    const uint64_t early = claim - 2 * kSpacing - 2;
    const uint64_t slot = claim + static_cast<uint64_t>(static_cast<int64_t>(j));
    reference_at(early);
    reference_at(slot);
    command_at(bench, acts, SGT_COMMAND_CALIBRATE);
    command_at(bench, claim, SGT_COMMAND_LOCK_RELEASE);
    const uint64_t release = command_at(bench, claim + 100, SGT_COMMAND_LOCK_RELEASE);
    trials.push_back({true, j, claim, slot, early, release});
    last_slot = std::max(slot, early);
    bench.run(base + kTrialCycles - bench.cycle);
  }
  directed_check(bench);

  // Window coverage of each candidate from the run model
  const Run& run = bench.runs_.back();
  auto covered = [&](uint64_t slot_cycle) {
    const std::vector<record::Prim>& refs = run.committed[0];
    for (size_t i = 0; i < refs.size() && i < run.horizon_cycle.size(); ++i)
      if (run.cycle_of(((refs[i].time >> 8) + kLatency) & kCoarseMask) == slot_cycle) return run.horizon_cycle[i];
    bench.fail(bench.stimulus, "window coverage of the reference with slot cycle " + std::to_string(slot_cycle),
               "none in the model");
  };
  const std::vector<uint64_t> physics = cycles_of(bench, sched::kTypePhysics);
  auto strobed = [&](uint64_t at) { return std::binary_search(physics.begin(), physics.end(), at); };

  // Admission delay after coverage: a candidate admitted in P - 1 or later died against the SCALER, one admitted
  // earlier was reserved ahead of it
  int64_t delay_low = std::numeric_limits<int64_t>::min();
  int64_t delay_high = std::numeric_limits<int64_t>::max();
  for (const Trial& trial : trials) {
    if (trial.calibration) continue;
    const int64_t room = static_cast<int64_t>(trial.special) - static_cast<int64_t>(covered(trial.slot));
    if (strobed(trial.slot))
      delay_high = std::min(delay_high, room - 2);
    else
      delay_low = std::max(delay_low, room - 1);
  }
  if (delay_low == std::numeric_limits<int64_t>::min() || delay_high == std::numeric_limits<int64_t>::max() ||
      delay_low != delay_high)
    bench.fail(bench.stimulus, "SCALER trials that give one admission delay after window coverage",
               "bounds " + std::to_string(delay_low) + " to " + std::to_string(delay_high) + " cycles");
  const int64_t delay = delay_low;
  bench.figure("admission delay after window coverage", static_cast<double>(delay), "one value over the SCALER trials");

  // Expected outcomes from the timeline model with that delay
  std::vector<uint64_t> want_physics;
  std::vector<uint64_t> want_scaler;
  std::vector<uint64_t> want_pulses;
  uint64_t want_spacing = 0;
  uint64_t calibrations = 0;
  int first_after = 0;
  int last_before = 0;
  for (const Trial& trial : trials) {
    const uint64_t admission = covered(trial.slot) + static_cast<uint64_t>(delay);
    sched::Timeline timeline;
    timeline.configure(kSpacing);
    auto admit = [&](uint64_t slot_cycle) { return timeline.admit((slot_cycle - kLatency) << 8, kLatency).admitted; };
    bool admitted = false;
    if (!trial.calibration) {
      if (admission + 1 >= trial.special) {
        timeline.place(trial.special);
        want_scaler.push_back(trial.special);
        admitted = admit(trial.slot);
      } else {
        admitted = admit(trial.slot);
        want_scaler.push_back(trial.release + 1);
      }
    } else {
      ++calibrations;
      want_pulses.push_back(trial.special - kCalibOffset);
      timeline.claim(trial.special);
      if (!admit(trial.early))
        bench.fail("model", "the early reference of a calibration trial admitted", "refused");
      want_physics.push_back(trial.early);
      if (!sched::claim_seen(trial.special, true, admission)) timeline.claim_done();
      admitted = admit(trial.slot);
      if (trial.j > 0 && trial.j < static_cast<int>(kSpacing)) {
        if (admitted && first_after == 0) first_after = trial.j;
        if (!admitted) last_before = trial.j;
      }
    }
    if (admitted)
      want_physics.push_back(trial.slot);
    else
      ++want_spacing;
  }
  std::sort(want_physics.begin(), want_physics.end());
  if (first_after == 0 || last_before == 0 || first_after != last_before + 1)
    bench.fail(bench.stimulus, "candidates within SPACING after C refused up to one trial and admitted after it",
               "last refused j " + std::to_string(last_before) + ", first admitted j " + std::to_string(first_after));
  bench.figure("first calibration trial admitted within SPACING after C", first_after,
               "admission in cycle C at the measured delay");

  expect_cycles(bench, sched::kTypePhysics, want_physics,
                "admission up to C - 1 sees the dropped claim, from C on it does not; SCALER seen from P - 1");
  expect_cycles(bench, special::kScaler, want_scaler, "at P, or in the cycle after the LOCK_RELEASE behind a reservation");
  expect_cycles(bench, special::kCalibration, {}, "every calibration dropped under the lock at C - 1");
  for (uint64_t pulse : want_pulses)
    if (!std::binary_search(bench.calib_pulses.begin(), bench.calib_pulses.end(), pulse))
      bench.fail(bench.stimulus, "calib_pulse_o in cycle " + std::to_string(pulse) + " before a dropped calibration",
                 "cycles " + list(bench.calib_pulses));
  expect_counter(bench, "calibrations dropped at release", kDropped + 4 * special::kCalibration, calibrations);
  expect_counter(bench, "dead spacing", SGT_DEAD(sched::kSpacing), want_spacing);
  expect_counter(bench, "dead lock", SGT_DEAD(sched::kLock), 0);
  bench.pass();
}

// CALIBRATION DROPPED BY A RELEASE CHECK

// A directed run replayed cycle by cycle in the order of the interface: the release checks of S - 1 and of
// a claimed calibration in C - 1, special placement, admission, the correction of a drop, the update of an
// admitted candidate, the claim and last the requests that arrive. Each candidate is admitted in the one cycle
// given for it. The lock, the autochoke, the record marks and the internal spill generator are left out, so
// the plan's throttle settings must not use them.
struct DirectedPlan {
  uint32_t latency = 192;
  uint32_t spacing = 8;
  ThrottleSettings throttle;
  const Pulses* inputs = nullptr;
  std::vector<uint64_t> calibrate;  // cycles in which a CALIBRATE command acts
  std::vector<uint64_t> scaler;     // cycles in which a SCALER command acts
  std::vector<uint64_t> slots;      // candidates in reference order
  std::vector<uint64_t> admission;  // their admission cycles
  uint64_t start = 0;               // first cycle of the run
  uint64_t end = 0;
  uint64_t triggers_off = ~0ULL;    // cycles [triggers_off, triggers_on) with triggers disabled
  uint64_t triggers_on = ~0ULL;
  uint64_t streams_off = ~0ULL;     // first cycle with the random stream, the periodic streams and the ticks off
  uint64_t last_strobe = ~0ULL;     // strobe before the run start, none when all ones
};

struct PlannedStrobe {
  uint64_t cycle;
  unsigned type;
  uint64_t lost = 0;
  uint16_t causes = 0;
  bool operator==(const PlannedStrobe& other) const {
    return cycle == other.cycle && type == other.type && lost == other.lost && causes == other.causes;
  }
};

struct DirectedOutcome {
  std::vector<PlannedStrobe> strobes;
  std::vector<uint64_t> pulses;
  std::vector<uint64_t> claims;
  std::vector<bool> dropped;  // per claim
  std::vector<int> fate;      // per candidate: -1 for its strobe, else the cause of its loss
  std::array<uint64_t, sched::kNumCauses> dead{};
  std::array<uint64_t, special::kTypes> sent{};
  std::array<uint64_t, special::kTypes> merged{};
  std::array<uint64_t, special::kTypes> suppressed{};
  uint64_t accepted = 0;
  uint64_t calib_dropped = 0;
  uint64_t near_strobe = 0;  // losses within kBoundarySlack of a strobe, whose record the ports leave open
  uint64_t claim_raised = 0;  // claims whose slot depends on whether last counts the placed specials
  bool operator==(const DirectedOutcome& other) const {
    return strobes == other.strobes && pulses == other.pulses && claims == other.claims &&
           dropped == other.dropped && fate == other.fate && dead == other.dead && sent == other.sent &&
           merged == other.merged && suppressed == other.suppressed && accepted == other.accepted &&
           calib_dropped == other.calib_dropped;
  }
};

DirectedOutcome play_directed(const DirectedPlan& plan) {
  DirectedOutcome out;
  out.fate.assign(plan.slots.size(), -2);
  const ThrottleSettings& set = plan.throttle;
  const uint32_t offset = set.special.calib_offset;
  const int64_t spacing = plan.spacing;
  auto seen = [](const std::vector<std::pair<uint64_t, uint64_t>>& windows, uint16_t bits, uint16_t enable,
                 uint64_t at) {
    return at >= throttle::kSyncCycles && within(windows, at - throttle::kSyncCycles) &&
           throttle::any_enabled(bits, enable);
  };
  auto choke = [&](uint64_t at) { return seen(plan.inputs->choke, plan.inputs->choke_bits, set.choke_enable, at); };
  auto error = [&](uint64_t at) { return seen(plan.inputs->error, plan.inputs->error_bits, set.error_enable, at); };
  auto blocked = [&](uint64_t at) { return choke(at) || error(at); };
  auto edge = [](const std::vector<std::pair<uint64_t, uint64_t>>& windows, uint64_t at) {
    return at >= kSpillSeen && within(windows, at - kSpillSeen) && !within(windows, at - kSpillSeen - 1);
  };

  sched::Timeline timeline;
  timeline.configure(plan.spacing);
  timeline.run_start();
  throttle::EmulatorBank bank;
  configure_bank(bank, set);
  bank.clear(static_cast<int64_t>(plan.start));
  special::Arbiter arbiter;
  arbiter.clear();
  std::map<uint64_t, std::pair<size_t, uint64_t>> pending;  // slot, candidate and admission cycle
  std::vector<std::pair<uint64_t, int>> losses;
  bool have_strobe = plan.last_strobe != ~0ULL;
  uint64_t last_strobe = have_strobe ? plan.last_strobe : 0;
  bool have_reserved = false;
  uint64_t last_reserved = 0;
  bool choke_actual = false;
  bool error_actual = false;
  bool claimed = false;
  bool claim_dropped = false;
  uint64_t claim = 0;
  size_t next = 0;
  uint32_t random_state = special::kRandomSeed;
  bool spill = false;
  uint64_t spill_start = 0;
  // Requests by the cycle they arrive, each with the choke or error state of its firing or tick
  std::multimap<uint64_t, std::pair<unsigned, bool>> arrivals;

  auto strobe = [&](uint64_t at, unsigned type) {
    out.strobes.push_back({at, type});
    have_strobe = true;
    last_strobe = at;
    bank.strobe(static_cast<int64_t>(at));
    if (type == sched::kTypePhysics) return;
    ++out.sent[type];
    for (throttle::Emulator& e : bank.emulator) e.special(static_cast<int64_t>(at));
    timeline.place(at);
  };

  for (uint64_t x = plan.start; x < plan.end; ++x) {
    bank.follow(static_cast<int64_t>(x));
    const bool enabled = x < plan.triggers_off || x >= plan.triggers_on;
    const bool streams = x < plan.streams_off;

    // Choke and error states as the generator has them, one cycle after they are seen; an announcement
    // withdrawn before it went out is merged under its type
    const bool choke_now = choke(x - 1);
    const bool error_now = error(x - 1);
    if (choke_actual != arbiter.choke_announced() && choke_now == arbiter.choke_announced())
      ++out.merged[choke_actual ? special::kChokeOn : special::kChokeOff];
    if (error_actual != arbiter.error_announced() && error_now == arbiter.error_announced())
      ++out.merged[error_actual ? special::kErrorOn : special::kErrorOff];
    choke_actual = choke_now;
    error_actual = error_now;
    arbiter.set_actual(choke_actual, error_actual);
    arbiter.set_blocked(blocked(x));

    // Release checks of a strobe at x + 1
    throttle::ReleaseView view;
    view.emulator_full = !bank.exact_admits(static_cast<int64_t>(x) + 1);
    view.error = error(x);
    view.choke = choke(x);
    const int cause = throttle::release_cause(view);
    bool placed = false;
    bool drop = false;
    bool drop_later = false;
    auto due = pending.find(x + 1);
    if (due != pending.end()) {
      const size_t k = due->second.first;
      pending.erase(due);
      if (cause < 0) {
        strobe(x + 1, sched::kTypePhysics);
        out.fate[k] = -1;
        ++out.accepted;
      } else {
        out.fate[k] = cause;
        ++out.dead[cause];
        losses.push_back({x + 1, cause});
        drop = true;
        drop_later = !pending.empty();
      }
    }
    if (claimed && claim == x + 1) {
      out.dropped.push_back(cause >= 0);
      if (cause < 0) {
        strobe(x + 1, special::kCalibration);
        placed = true;
        claimed = false;
      } else {
        ++out.calib_dropped;
        claim_dropped = true;
      }
    }
    const bool claim_counts = claimed && sched::claim_seen(claim, claim_dropped, x);

    // Placement in a free slot P = x + 1
    const uint64_t p = x + 1;
    const unsigned wanted = arbiter.next();
    if (!placed && enabled && wanted != 0 && wanted != special::kCalibration) {
      bool free = !have_strobe || static_cast<int64_t>(p - last_strobe) >= spacing;
      if (!pending.empty()) {
        const auto& earliest = *pending.begin();
        if (earliest.second.second + 2 >= x) free = false;  // no reservation visible yet
        if (static_cast<int64_t>(earliest.first) - static_cast<int64_t>(p) < spacing) free = false;
      }
      if (claim_counts && static_cast<int64_t>(claim) - static_cast<int64_t>(p) < spacing) free = false;
      if (!bank.exact_admits(static_cast<int64_t>(p))) free = false;
      if (free) {
        strobe(p, wanted);
        arbiter.placed(wanted);
        placed = true;
      }
    }

    // Admission: late, spacing against the last slot and the claim, then the projection
    bool admitted = false;
    uint64_t admitted_slot = 0;
    size_t admitted_index = 0;
    if (next < plan.slots.size() && plan.admission[next] <= x) {
      const uint64_t slot = plan.slots[next];
      if (claim_counts)
        timeline.claim(claim);
      else
        timeline.claim_done();
      const bool had_last = timeline.have_last();
      const uint64_t last = timeline.last_slot();
      const uint64_t now = x;
      sched::Admission admission = timeline.admit((slot - plan.latency) << 8, plan.latency, &now);
      if (admission.admitted && !bank.projection_admits(static_cast<int64_t>(slot))) {
        timeline.restore(had_last, last);
        admission.admitted = false;
        admission.cause = sched::kEmulator;
      }
      if (admission.admitted) {
        admitted = true;
        admitted_slot = slot;
        admitted_index = next;
      } else {
        out.fate[next] = admission.cause;
        ++out.dead[admission.cause];
        losses.push_back({x, admission.cause});
      }
      ++next;
    }
    if (drop) bank.drop(drop_later, static_cast<int64_t>(x));
    if (admitted) {
      bank.reserve(static_cast<int64_t>(admitted_slot));
      pending[admitted_slot] = {admitted_index, x};
      have_reserved = true;
      last_reserved = admitted_slot;
    }
    // A dropped claim ends when the next cycle's admission no longer sees it
    if (claimed && claim_dropped && !sched::claim_seen(claim, true, x + 1)) claimed = false;

    // Claim, counting a candidate admitted in this cycle
    if (wanted == special::kCalibration && enabled && !placed && !claimed) {
      const int64_t on_timeline = special::calib_claim(static_cast<int64_t>(x), offset, timeline.have_last(),
                                                       static_cast<int64_t>(timeline.last_slot()), plan.spacing);
      const int64_t on_reserved = special::calib_claim(static_cast<int64_t>(x), offset, have_reserved,
                                                       static_cast<int64_t>(last_reserved), plan.spacing);
      if (on_timeline != on_reserved) ++out.claim_raised;
      claim = static_cast<uint64_t>(on_timeline);
      claimed = true;
      claim_dropped = false;
      arbiter.placed(special::kCalibration);
      out.claims.push_back(claim);
      out.pulses.push_back(claim - offset);
    }

    // A spill change in cycle x, and a command acting in x, is a request from x + 1
    if (!spill && edge(plan.inputs->spill_start, x)) {
      spill = true;
      spill_start = x;
      arbiter.request(special::kSpillStart, false);
    } else if (spill && edge(plan.inputs->spill_stop, x)) {
      spill = false;
      arbiter.request(special::kSpillStop, false);
    }
    // A command and the tick of the cycle before make one request, suppressed only when both are
    auto command = [&](const std::vector<uint64_t>& cycles, unsigned type) {
      if (std::find(cycles.begin(), cycles.end(), x) == cycles.end()) return;
      bool suppress = blocked(x);
      for (auto arrival = arrivals.lower_bound(x); arrival != arrivals.end() && arrival->first == x; ++arrival)
        if (arrival->second.first == type) {
          suppress = suppress && arrival->second.second;
          arrivals.erase(arrival);
          break;
        }
      arbiter.request(type, suppress);
    };
    command(plan.scaler, special::kScaler);
    command(plan.calibrate, special::kCalibration);

    // Firings and ticks of cycle x arrive in x + 1 and are pending from x + 2
    if (streams && special::random_fires(random_state, set.special.random_threshold))
      arrivals.insert({x + 1, {special::kRandom, blocked(x)}});
    random_state = special::random_next(random_state);
    const uint64_t since = x - plan.start;
    if (streams && since != 0 && set.special.calib_period != 0 && since % set.special.calib_period == 0)
      arrivals.insert({x + 1, {special::kCalibration, blocked(x)}});
    if (streams && since != 0 && set.special.scaler_period != 0 && since % set.special.scaler_period == 0)
      arrivals.insert({x + 1, {special::kScaler, blocked(x)}});
    for (int k = 0; k < 2 && streams && spill && x > spill_start; ++k) {
      const special::Periodic& stream = set.special.periodic[k];
      const uint64_t offset = x - spill_start - 1;
      if (stream.period != 0 && offset >= stream.start && offset < stream.stop &&
          (offset - stream.start) % stream.period == 0)
        arrivals.insert({x + 1, {k == 0 ? special::kPeriodicA : special::kPeriodicB, blocked(x)}});
    }
    for (auto arrival = arrivals.lower_bound(x); arrival != arrivals.end() && arrival->first == x;) {
      arbiter.request(arrival->second.first, arrival->second.second);
      arrival = arrivals.erase(arrival);
    }

    // A calibration is in flight through the cycle of its slot
    if (arbiter.calib_in_flight() && !out.claims.empty() && x >= out.claims.back()) arbiter.calib_done();
  }

  for (unsigned type = 0; type < special::kTypes; ++type) {
    out.merged[type] += arbiter.merged(type);
    out.suppressed[type] += arbiter.suppressed(type);
  }

  // Each loss goes into the record of the first strobe after it
  for (const auto& loss : losses) {
    for (const PlannedStrobe& s : out.strobes)
      if (s.cycle + kBoundarySlack >= loss.first && s.cycle <= loss.first + kBoundarySlack) ++out.near_strobe;
    auto after = std::find_if(out.strobes.begin(), out.strobes.end(),
                              [&](const PlannedStrobe& s) { return s.cycle > loss.first; });
    if (after == out.strobes.end()) continue;
    ++after->lost;
    after->causes |= static_cast<uint16_t>(1u << loss.second);
  }
  return out;
}

enum class DropCheck { kChoke, kError, kEmulator };

// Calibration trials with candidates inside the claim's SPACING on both sides of C: B1 at C - 60 and B2 at
// C + 10, admitted before C, and A at C + 70, admitted after C. With the drop by a choke or error input, the
// early trial raises the input long before C and keeps it until A is reserved, so that the off announcement
// waits behind A. Two late trials raise it to be seen first in C - 2 and C - 1, so that the on announcement
// waits for the dropped claim up to C - 1, goes out at C + 1 and keeps A out, and the passing trial raises it
// one cycle later. With the drop by emulator 0 (D 2, R 300), two strobes E1 and E2 = E1 + 100 leave F_rel at
// C + 300 + m, and the trials take m = 20, 0 and 1. The last trial takes m = 1 again with a SCALER request
// pending from C - 2, which the dropped claim and the emulator hold until it goes out at C + 1.
void calib_drop_check(Bench& bench, DropCheck check) {
  constexpr uint32_t kLatency = 192;
  constexpr uint32_t kSpacing = 100;
  constexpr uint32_t kCalibOffset = 400;
  constexpr uint64_t kLag = 116;
  constexpr uint64_t kTrialCycles = 1200;
  constexpr uint64_t kCommandLead = 20;
  constexpr uint16_t kDetector = 0x0020;
  constexpr uint32_t kReadout = 300;
  const char* by = check == DropCheck::kChoke ? "choke" : check == DropCheck::kError ? "error" : "emulator";
  ThrottleSettings t;
  t.special.calib_offset = kCalibOffset;
  if (check == DropCheck::kChoke) t.choke_enable = kDetector;
  if (check == DropCheck::kError) t.error_enable = kDetector;
  if (check == DropCheck::kEmulator) t.emu[0] = {2, kReadout};
  lagged_start(bench, kLatency, kSpacing, t, kLag);
  auto pulses = std::make_shared<Pulses>();
  pulses->choke_bits = kDetector;
  pulses->error_bits = kDetector;
  drive(bench, pulses);
  auto& windows = check == DropCheck::kChoke ? pulses->choke : pulses->error;
  if (check == DropCheck::kEmulator)
    bench.stimulus = "reference source alone, L 192, SPACING 100, CALIB_OFFSET 400, emulator 0 D 2 R 300, source "
                     "OFFSET -116 cycles; per trial a CALIBRATE command claiming C, strobes E1 = C - 300 + m and "
                     "E2 = E1 + 100 (m = 20, 0, 1, and 1 with a SCALER command acting in C - 3), and candidates "
                     "B1 = C - 60, B2 = C + 10 and A = C + 70";
  else
    bench.stimulus = std::string("reference source alone, L 192, SPACING 100, CALIB_OFFSET 400, ") + by +
                     " 5 enabled, source OFFSET -116 cycles; per trial a CALIBRATE command claiming C, candidates "
                     "B1 = C - 60, B2 = C + 10 and A = C + 70, and " + by +
                     " 5 high from 10 cycles after the command to C + 53, from C - 4 to C + 53, from C - 3 to "
                     "C + 53, and from C - 2 to C + 150";

  struct Trial {
    std::string name;
    uint64_t claim;
    bool drop;       // the calibration fails its release checks in C - 1
    bool a_strobes;  // candidate A is reserved and sends its strobe
    std::vector<uint64_t> slots;
  };
  std::vector<Trial> trials;
  std::vector<uint64_t> commands;
  std::vector<uint64_t> scalers;
  bench.run(200);
  for (int variant = 0; variant < 4; ++variant) {
    const uint64_t base = bench.cycle;
    const uint64_t acts = base + kCommandLead;
    Trial trial;
    trial.claim =
        static_cast<uint64_t>(special::calib_claim(static_cast<int64_t>(acts + 1), kCalibOffset, false, 0, kSpacing));
    const uint64_t c = trial.claim;
    if (check == DropCheck::kEmulator) {
      const uint64_t margin = variant == 0 ? 20 : variant == 1 ? 0 : 1;
      const uint64_t e1 = c - kReadout + margin;
      trial.slots = {e1, e1 + kSpacing};
      trial.drop = margin > 0;
      trial.a_strobes = trial.drop && variant != 3;
      trial.name = "E1 = C - " + std::to_string(c - e1) + ", F_rel - C = " + std::to_string(kReadout + margin);
      if (variant == 3) trial.name += ", SCALER acting in C - 3";
    } else {
      const uint64_t from = variant == 0 ? acts + 10 : c - 5 + static_cast<uint64_t>(variant);
      const uint64_t until = variant == 3 ? c + 150 : c + 53;
      windows.push_back({from, until});
      trial.drop = variant != 3;
      trial.a_strobes = variant == 0;
      trial.name = std::string(by) + " 5 high in cycles C - " + std::to_string(c - from) + " to C + " +
                   std::to_string(until - c);
    }
    trial.name += ", C = " + std::to_string(c);
    for (uint64_t slot : {c - 60, c + 10, c + 70}) trial.slots.push_back(slot);
    for (uint64_t slot : trial.slots) lagged_reference(bench, slot, kLatency, kLag);
    commands.push_back(command_at(bench, acts, SGT_COMMAND_CALIBRATE));
    if (check == DropCheck::kEmulator && variant == 3)
      scalers.push_back(command_at(bench, c - 3, SGT_COMMAND_SCALER));
    trials.push_back(trial);
    bench.run(base + kTrialCycles - bench.cycle);
  }
  bench.driver = nullptr;
  bench.drain();

  // Admission range of every candidate from the link frames
  Run& run = bench.runs_.back();
  sgt_model::DecisionCounts counts;
  const std::vector<DecisionResult> results = bench.decide_run(run, &counts);
  const std::vector<AdmitRange> ranges = bench.admission_range(run, results);
  std::vector<uint64_t> planned;
  for (const Trial& trial : trials) planned.insert(planned.end(), trial.slots.begin(), trial.slots.end());
  DirectedPlan plan;
  plan.latency = kLatency;
  plan.spacing = kSpacing;
  plan.throttle = t;
  plan.inputs = pulses.get();
  plan.calibrate = commands;
  plan.scaler = scalers;
  plan.start = run.start_cycle;
  plan.end = bench.cycle;
  std::vector<uint64_t> low;
  std::vector<uint64_t> high;
  for (size_t i = 0; i < results.size() && i < ranges.size(); ++i) {
    if (results[i].outcome != DecisionOutcome::kCandidate) continue;
    plan.slots.push_back(run.cycle_of(sched::slot_of(results[i].ref_time, kLatency)));
    low.push_back(ranges[i].low);
    high.push_back(ranges[i].high);
  }
  if (plan.slots != planned)
    bench.fail(bench.stimulus, "candidates with slots in cycles " + list(planned), "cycles " + list(plan.slots));

  // Expected outcomes, the same at both ends of every admission range
  plan.admission = low;
  const DirectedOutcome want = play_directed(plan);
  plan.admission = high;
  const DirectedOutcome latest = play_directed(plan);
  std::string ranges_text;
  for (size_t i = 0; i < low.size(); ++i)
    ranges_text += " " + std::to_string(plan.slots[i]) + ": " + std::to_string(low[i]) + " to " +
                   std::to_string(high[i]);
  if (!(want == latest) || want.near_strobe != 0 || want.claim_raised != 0)
    bench.fail(bench.stimulus,
               "outcomes that do not depend on the admission cycle within its range, no loss within " +
                   std::to_string(kBoundarySlack) + " cycles of a strobe and claims that placed specials do not move",
               "admission ranges by slot cycle" + ranges_text);

  auto index_of = [&](uint64_t slot) {
    return static_cast<size_t>(std::find(plan.slots.begin(), plan.slots.end(), slot) - plan.slots.begin());
  };
  auto from_claim = [](uint64_t slot, uint64_t claim) {
    return slot < claim ? "C - " + std::to_string(claim - slot) : "C + " + std::to_string(slot - claim);
  };
  auto fate_name = [](int fate) { return fate < 0 ? std::string("strobe") : sched::cause_name(fate); };

  // The model carries out each trial as described: B1 and B2 die with cause spacing, and A strobes only after a
  // drop that leaves its admission free
  for (size_t k = 0; k < trials.size(); ++k) {
    const Trial& trial = trials[k];
    const std::string label = "model, trial " + std::to_string(k) + " (" + trial.name + ")";
    if (k >= want.claims.size() || want.claims[k] != trial.claim || want.dropped[k] != trial.drop)
      bench.fail(label, "the calibration claimed at C and " + std::string(trial.drop ? "dropped" : "sent"),
                 k >= want.claims.size() ? "no claim"
                                         : "claimed at " + std::to_string(want.claims[k]) +
                                               (want.dropped[k] ? ", dropped" : ", sent"));
    for (size_t j = 0; j < trial.slots.size(); ++j) {
      const bool near = j + 3 >= trial.slots.size();
      const bool a = j + 1 == trial.slots.size();
      const int fate = !near || (a && trial.a_strobes) ? -1 : sched::kSpacing;
      const int got = want.fate[index_of(trial.slots[j])];
      if (got != fate)
        bench.fail(label, "candidate at " + from_claim(trial.slots[j], trial.claim) + ": " + fate_name(fate),
                   fate_name(got));
    }
  }

  // Margins of the admission ranges to C: B2 before it, A from it on
  int64_t before = std::numeric_limits<int64_t>::max();
  int64_t after = std::numeric_limits<int64_t>::max();
  for (const Trial& trial : trials) {
    const size_t b2 = index_of(trial.claim + 10);
    before = std::min(before, static_cast<int64_t>(trial.claim) - static_cast<int64_t>(high[b2]));
    after = std::min(after, static_cast<int64_t>(low[b2 + 1]) - static_cast<int64_t>(trial.claim));
  }
  bench.figure("cycles from the latest admission of C + 10 to C, fewest", static_cast<double>(before), ">= 1");
  bench.figure("cycles from C to the earliest admission of C + 70, fewest", static_cast<double>(after), ">= 0");

  // Pre-pulses at C - CALIB_OFFSET, and no strobe at a dropped C
  if (bench.calib_pulses != want.pulses)
    bench.fail(bench.stimulus, "calib_pulse_o in cycles " + list(want.pulses) + " (C - CALIB_OFFSET of each claim)",
               "cycles " + list(bench.calib_pulses));
  std::set<uint64_t> strobe_cycles;
  for (const StrobeSeen& strobe : bench.strobes_) strobe_cycles.insert(strobe.cycle);
  for (size_t k = 0; k < trials.size(); ++k)
    if (trials[k].drop && strobe_cycles.count(trials[k].claim))
      bench.fail(bench.stimulus + ", trial " + std::to_string(k) + " (" + trials[k].name + ")",
                 std::string("no strobe at C, the calibration dropped by ") + by + " in C - 1", "a strobe at C");

  // The candidates within SPACING of each C
  for (size_t k = 0; k < trials.size(); ++k) {
    const Trial& trial = trials[k];
    for (size_t j = trial.slots.size() - 3; j < trial.slots.size(); ++j) {
      const uint64_t slot = trial.slots[j];
      const size_t i = index_of(slot);
      const bool strobed = strobe_cycles.count(slot) != 0;
      if (strobed != (want.fate[i] < 0))
        bench.fail(bench.stimulus + ", trial " + std::to_string(k) + " (" + trial.name + ")",
                   "candidate at " + from_claim(slot, trial.claim) + " (cycle " + std::to_string(slot) +
                       ", admission " + std::to_string(low[i]) + " to " + std::to_string(high[i]) + "): " +
                       (want.fate[i] < 0 ? "reserved and sent" : "lost with cause " + fate_name(want.fate[i])),
                   strobed ? "strobe at its slot" : "no strobe at its slot");
    }
  }

  // Every strobe with its type, lane frame and record header
  std::string want_text;
  std::string got_text;
  for (const PlannedStrobe& s : want.strobes)
    want_text += " " + std::to_string(s.cycle) + ":" + special::type_name(s.type);
  for (const StrobeSeen& s : bench.strobes_)
    got_text += " " + std::to_string(s.cycle) + ":" + special::type_name(s.type);
  if (want_text != got_text) bench.fail(bench.stimulus, "strobes" + want_text, "strobes" + got_text);
  const std::vector<uint32_t>& frames = bench.lane_frames();
  for (size_t k = 0; k < want.strobes.size(); ++k) {
    const PlannedStrobe& s = want.strobes[k];
    const std::string label =
        bench.stimulus + ", " + special::type_name(s.type) + " strobe in cycle " + std::to_string(s.cycle);
    const uint32_t frame = sched::lane_frame(s.type, static_cast<uint32_t>(k));
    if (k >= frames.size() || frames[k] != frame)
      bench.fail(label, "lane frame " + hex(frame) + " (event " + std::to_string(k) + ")",
                 k < frames.size() ? "lane frame " + hex(frames[k]) : "none");
    if (k >= bench.records_.size() || bench.records_[k].empty())
      bench.fail(label, "a record", "none");
    const uint64_t header = bench.records_[k][0];
    const uint64_t want_header = (uint64_t{k} << 32) | (uint64_t{s.type} << 28) | (uint64_t{s.causes} << 16) | s.lost;
    if (header != want_header)
      bench.fail(label,
                 "record beat 0 " + hex(want_header) + " (event " + std::to_string(k) + ", " + std::to_string(s.lost) +
                     " lost, causes " + hex(s.causes) + ")",
                 hex(header));
  }

  // Counters: the drop counts only as a dropped calibration, never as a dead candidate
  for (unsigned type = 0; type < special::kTypes; ++type) {
    const std::string name = special::type_name(type);
    expect_counter(bench, name + " specials dropped at release", SGT_SPECIAL_DROPPED(type),
                   type == special::kCalibration ? want.calib_dropped : 0);
    if (!special::is_special(type)) continue;
    expect_counter(bench, name + " specials sent", SGT_SPECIAL_SENT(type), want.sent[type]);
    expect_counter(bench, name + " requests merged", SGT_SPECIAL_MERGED(type), want.merged[type]);
    expect_counter(bench, name + " requests suppressed", SGT_SPECIAL_SUPPRESSED(type), want.suppressed[type]);
  }
  for (int k = 0; k < sched::kNumCauses; ++k)
    expect_counter(bench, std::string("dead ") + sched::cause_name(k), SGT_DEAD(k), want.dead[k]);
  expect_counter(bench, "accepted", SGT_ACCEPTED, want.accepted);
  expect_counter(bench, "strobes", SGT_STROBES, want.strobes.size());

  // Lane frames, records and every counter against the bench's run model as well
  traffic_verify(bench, false);
  bench.pass();
}

void test_calib_drop_choke(Bench& bench) { calib_drop_check(bench, DropCheck::kChoke); }
void test_calib_drop_error(Bench& bench) { calib_drop_check(bench, DropCheck::kError); }
void test_calib_drop_emulator(Bench& bench) { calib_drop_check(bench, DropCheck::kEmulator); }

// CHOKE AND ERROR SEEN BY THE RELEASE CHECKS

// Choke input 0 (error input 0 with seed 2) toggling every 3 to 22 cycles, SPACING 6 and a random request
// pending almost every cycle; seed 3 adds both periodic streams from a spill start, calibration ticks and
// CALIBRATE commands between them. The input is high across the run start, so that no special is placed
// near it, and the replay starts from the run's first cycle with the last strobe before it. It holds a pending periodic, random or calibration request in
// every cycle whose release checks see choke or error, and suppresses a new one when they see it in the
// cycle of its firing, tick or command. At the end the input stays high while the streams are switched off
// by a COMMIT with the run stopped, so that every later request is counted before the counters are read.
void test_special_choke_same_cycle(Bench& bench) {
  constexpr uint32_t kSpacing = 6;
  constexpr uint64_t kToggleCycles = 4000;
  constexpr uint64_t kShortest = 3;
  constexpr uint64_t kLongest = 22;
  constexpr uint16_t kDetector = 0x0001;
  constexpr uint64_t kCalibPeriod = 701;
  const std::string seed = bench.top->contextp()->commandArgsPlusMatch("seed=");
  const unsigned variant = seed.size() > 6 ? static_cast<unsigned>(std::stoul(seed.substr(6))) : 1;
  const bool by_error = variant == 2;
  const bool streams = variant == 3;
  ThrottleSettings t;
  t.choke_enable = kDetector;
  if (by_error) t.error_enable = kDetector;
  t.special.random_threshold = 0xFFFFFFFEu;
  if (streams) {
    t.special.periodic[0] = {37, 5, 100000};
    t.special.periodic[1] = {53, 11, 100000};
    t.special.calib_offset = 20;
    t.special.calib_period = kCalibPeriod;
  }
  const Settings set = directed_configure(bench, 192, kSpacing, t, 0);
  bench.make_script(0);
  const char* input = by_error ? "error" : "choke";
  bench.stimulus = std::string("no physics, SPACING 6, RANDOM_THRESHOLD 0xFFFFFFFE, ") + input + " 0 enabled and " +
                   "toggling every 3 to 22 cycles" +
                   (streams ? ", a spill start, periodic A 37/5, periodic B 53/11, CALIB_PERIOD 701 with CALIB_OFFSET "
                              "20 and CALIBRATE commands between the ticks"
                            : "") +
                   ", then the input high while RANDOM_THRESHOLD and the stream periods are set to 0 with the run "
                   "stopped";

  auto pulses = std::make_shared<Pulses>();
  pulses->choke_bits = kDetector;
  pulses->error_bits = kDetector;
  auto& windows = by_error ? pulses->error : pulses->choke;
  windows.push_back({bench.cycle, bench.cycle + 60});
  drive(bench, pulses);
  bench.run(20);
  bench.run_start(set.preset);
  bench.start_sources();
  bench.script[0]->start_now();
  const Run& run = bench.runs_.back();
  const uint64_t from = windows.back().second + kShortest;
  const uint64_t until = from + kToggleCycles;
  bool high = false;
  uint64_t at = from;
  while (at < until) {
    const uint64_t length = kShortest + draw(bench.rng, kLongest - kShortest + 1);
    if (high) windows.push_back({at, at + length});
    high = !high;
    at += length;
  }
  const uint64_t held = at + (high ? 0 : kLongest);
  if (streams) pulses->spill_start.push_back({bench.cycle + 10, bench.cycle + 12});

  std::vector<uint64_t> commands;
  for (uint64_t tick = run.start_cycle + kCalibPeriod / 2; streams && tick + 40 < held; tick += kCalibPeriod)
    commands.push_back(command_at(bench, tick, SGT_COMMAND_CALIBRATE));
  bench.run(held - bench.cycle);

  // Input high from held on; the announcement goes out and the pending requests wait
  windows.push_back({held, ~0ULL});
  bench.run(40);
  bench.write(SGT_CONTROL, 0);
  const uint64_t triggers_off = bench.cycle - 2;
  ThrottleSettings quiet = t;
  quiet.special.random_threshold = 0;
  quiet.special.periodic[0].period = 0;
  quiet.special.periodic[1].period = 0;
  quiet.special.calib_period = 0;
  bench.write(SGT_RANDOM_THRESHOLD, 0);
  bench.write(SGT_PERIODIC_A_PERIOD, 0);
  bench.write(SGT_PERIODIC_B_PERIOD, 0);
  bench.write(SGT_CALIB_PERIOD, 0);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  // A commit while stopped is in force from the PREADY cycle of the write, the last one of the access
  const uint64_t streams_off = bench.cycle - 1;
  bench.runs_.back().throttle_from.push_back({streams_off, quiet});
  bench.settings.throttle = quiet;
  bench.run(20);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  const uint64_t triggers_on = bench.cycle - 2;
  bench.run(20);
  windows.back().second = bench.cycle;
  bench.run(200);
  bench.driver = nullptr;
  const uint64_t end = bench.cycle;
  directed_check(bench);

  DirectedPlan plan;
  plan.spacing = kSpacing;
  plan.throttle = t;
  plan.inputs = pulses.get();
  plan.calibrate = commands;
  plan.start = run.start_cycle;
  plan.end = end;
  plan.triggers_off = triggers_off;
  plan.triggers_on = triggers_on;
  plan.streams_off = streams_off;
  size_t first = 0;
  while (first < bench.strobes_.size() && bench.strobes_[first].cycle < run.start_cycle) ++first;
  if (first > 0) plan.last_strobe = bench.strobes_[first - 1].cycle;
  const DirectedOutcome want = play_directed(plan);
  const std::vector<StrobeSeen> strobes(bench.strobes_.begin() + static_cast<std::ptrdiff_t>(first), bench.strobes_.end());

  // Every strobe with its type, lane frame and record header
  size_t differs = 0;
  while (differs < want.strobes.size() && differs < strobes.size() &&
         want.strobes[differs].cycle == strobes[differs].cycle && want.strobes[differs].type == strobes[differs].type)
    ++differs;
  if (differs != want.strobes.size() || differs != strobes.size()) {
    auto around = [&](auto get, size_t count) {
      std::string text;
      for (size_t k = differs > 3 ? differs - 3 : 0; k < count && k < differs + 4; ++k)
        text += " " + get(k);
      return text;
    };
    auto seen = [&](uint64_t cycle) {
      return std::string(within(windows, cycle - throttle::kSyncCycles) ? "+" : "");
    };
    const std::string wanted = around([&](size_t k) {
      return std::to_string(want.strobes[k].cycle) + seen(want.strobes[k].cycle - 1) + ":" +
             special::type_name(want.strobes[k].type);
    }, want.strobes.size());
    const std::string got = around([&](size_t k) {
      return std::to_string(strobes[k].cycle) + seen(strobes[k].cycle - 1) + ":" + special::type_name(strobes[k].type);
    }, strobes.size());
    size_t held_out = 0;
    for (const StrobeSeen& strobe : strobes)
      held_out += special::suppressible(strobe.type) && !seen(strobe.cycle - 1).empty();
    bench.fail(bench.stimulus + " (+ marks a slot whose release checks in the cycle before see " + input + ")",
               std::to_string(want.strobes.size()) + " strobes, from strobe " + std::to_string(differs) + ":" + wanted,
               std::to_string(strobes.size()) + " strobes, from strobe " + std::to_string(differs) + ":" + got + "; " +
                   std::to_string(held_out) + " periodic, random or calibration strobes in marked slots");
  }
  const std::vector<uint32_t>& frames = bench.lane_frames();
  for (size_t k = 0; k < want.strobes.size(); ++k) {
    const PlannedStrobe& s = want.strobes[k];
    const std::string label =
        bench.stimulus + ", " + special::type_name(s.type) + " strobe in cycle " + std::to_string(s.cycle);
    const uint32_t frame = sched::lane_frame(s.type, static_cast<uint32_t>(k));
    const size_t global = first + k;
    if (global >= frames.size() || frames[global] != frame)
      bench.fail(label, "lane frame " + hex(frame) + " (event " + std::to_string(k) + ")",
                 global < frames.size() ? "lane frame " + hex(frames[global]) : "none");
    if (global >= bench.records_.size() || bench.records_[global].empty()) bench.fail(label, "a record", "none");
    const uint64_t header = bench.records_[global][0];
    const uint64_t want_header = (uint64_t{k} << 32) | (uint64_t{s.type} << 28);
    if (header != want_header)
      bench.fail(label, "record beat 0 " + hex(want_header) + " (event " + std::to_string(k) + ")", hex(header));
  }
  std::vector<uint64_t> pulses_seen;
  for (uint64_t pulse : bench.calib_pulses)
    if (pulse >= run.start_cycle) pulses_seen.push_back(pulse);
  if (pulses_seen != want.pulses)
    bench.fail(bench.stimulus, "calib_pulse_o in cycles " + list(want.pulses), "cycles " + list(pulses_seen));

  for (unsigned type = 0; type < special::kTypes; ++type) {
    const std::string name = special::type_name(type);
    expect_counter(bench, name + " specials dropped at release", SGT_SPECIAL_DROPPED(type),
                   type == special::kCalibration ? want.calib_dropped : 0);
    if (!special::is_special(type)) continue;
    expect_counter(bench, name + " specials sent", SGT_SPECIAL_SENT(type), want.sent[type]);
    expect_counter(bench, name + " requests merged", SGT_SPECIAL_MERGED(type), want.merged[type]);
    expect_counter(bench, name + " requests suppressed", SGT_SPECIAL_SUPPRESSED(type), want.suppressed[type]);
  }
  const unsigned on = by_error ? special::kErrorOn : special::kChokeOn;
  bench.figure(std::string(input) + " on announcements", static_cast<double>(want.sent[on]), "> 20");
  bench.figure("random strobes", static_cast<double>(want.sent[special::kRandom]), "> 20");
  if (want.sent[on] <= 20 || want.sent[special::kRandom] <= 20 || (streams && want.claims.empty()))
    bench.fail(bench.stimulus, "more than 20 announcements and random strobes" +
                                   std::string(streams ? " and a calibration claim" : ""),
               std::to_string(want.sent[on]) + " and " + std::to_string(want.sent[special::kRandom]));
  bench.pass();
}

// A special wanted inside SPACING before a reservation, between two reservations closer than twice SPACING,
// between two reservations with a free slot, and in a reserved slot
void test_special_reserved_gap(Bench& bench) {
  ThrottleSettings t;
  const uint32_t latency = 300;
  const uint32_t spacing = 20;
  directed_start(bench, latency, t, spacing);
  bench.stimulus = "reference source alone, L 300, SPACING 20; SCALER pending 5 cycles before slot S1 with S2 = S1 + 30, "
                   "2 cycles after S3 with S4 = S3 + 45, and 1 cycle before S5";
  const uint64_t s1 = directed_reference(bench, 100, latency);
  const uint64_t s2 = directed_reference(bench, 130, latency);
  const uint64_t s3 = directed_reference(bench, 600, latency);
  const uint64_t s4 = directed_reference(bench, 645, latency);
  const uint64_t s5 = directed_reference(bench, 1000, latency);
  command_at(bench, s1 - 6, SGT_COMMAND_SCALER);
  command_at(bench, s3 + 1, SGT_COMMAND_SCALER);
  command_at(bench, s5 - 2, SGT_COMMAND_SCALER);
  bench.run(400);
  directed_check(bench);
  expect_cycles(bench, sched::kTypePhysics, {s1, s2, s3, s4, s5}, "every reference admitted");
  expect_cycles(bench, special::kScaler, {s2 + spacing, s3 + spacing, s5 + spacing},
                "first free slot: SPACING after the last strobe and before the next reservation");
  bench.pass();
}

// Specials held by the lock and released by LOCK_RELEASE and eb_release_i; merged and suppressed requests
void test_lock_specials(Bench& bench) {
  ThrottleSettings t;
  t.lock = true;
  t.choke_enable = 0x0002;
  directed_start(bench, 192, t);
  bench.stimulus = "reference source idle, SPACING 8, lock on; SCALER, two SCALER under the lock, LOCK_RELEASE, SCALER, "
                   "eb_release_i pulse, choke 1 high with LOCK_RELEASE, CALIBRATE under choke, choke low, LOCK_RELEASE";
  auto pulses = std::make_shared<Pulses>();
  pulses->choke_bits = 0x0002;
  drive(bench, pulses);
  const uint64_t a1 = command_at(bench, bench.cycle + 30, SGT_COMMAND_SCALER);
  const uint64_t a2 = command_at(bench, a1 + 40, SGT_COMMAND_SCALER);
  command_at(bench, a2 + 20, SGT_COMMAND_SCALER);
  const uint64_t a4 = command_at(bench, a2 + 60, SGT_COMMAND_LOCK_RELEASE);
  const uint64_t a5 = command_at(bench, a4 + 40, SGT_COMMAND_SCALER);
  const uint64_t release = a5 + 30;
  pulses->release.push_back({release, release + 2});
  const uint64_t choke = release + 60;
  pulses->choke.push_back({choke, choke + 200});
  const uint64_t a6 = command_at(bench, choke + 20, SGT_COMMAND_LOCK_RELEASE);
  command_at(bench, choke + 60, SGT_COMMAND_CALIBRATE);
  const uint64_t a8 = command_at(bench, choke + 260, SGT_COMMAND_LOCK_RELEASE);
  bench.run(300);
  bench.driver = nullptr;
  directed_check(bench);
  expect_cycles(bench, special::kScaler, {a1 + 2, a4 + 1, release + 3},
                "a pending special goes out in the cycle after the lock clears; LOCK_RELEASE in cycle " +
                    std::to_string(a4) + ", eb_release_i edge seen in cycle " + std::to_string(release + 2));
  expect_cycles(bench, special::kChokeOn, {a6 + 1}, "choke on waits for LOCK_RELEASE in cycle " + std::to_string(a6));
  expect_cycles(bench, special::kChokeOff, {a8 + 1}, "choke off waits for LOCK_RELEASE in cycle " + std::to_string(a8));
  expect_cycles(bench, special::kCalibration, {}, "CALIBRATE under choke is suppressed");
  expect_counter(bench, "scaler requests merged", kMerged + 4 * special::kScaler, 1);
  expect_counter(bench, "calibration requests suppressed", kSuppressed + 4 * special::kCalibration, 1);
  expect_counter(bench, "calibration requests merged", kMerged + 4 * special::kCalibration, 0);
  expect_sent(bench, special::kScaler, 3);
  bench.pass();
}

// A choke input (seed 2: an error input) enabled and high across a run start, with no physics and no other
// special. The run start sets the announced state to off, so the first strobe of the new run is the on
// announcement. It is pending from the first cycle of the run r (now = preset, two cycles after run_start_i)
// and placed there, so its strobe and the lane frame's first cycle come at r + 1.
void test_announce_run_start(Bench& bench) {
  constexpr uint16_t kDetector = 0x0004;
  constexpr uint64_t kRunStartToPreset = 2;  // run_start_i in cycle c, now equals the preset in c + 2
  constexpr uint64_t kHighBefore = 100;
  constexpr uint64_t kHighAfter = 300;
  const std::string seed = bench.top->contextp()->commandArgsPlusMatch("seed=");
  const unsigned variant = seed.size() > 6 ? static_cast<unsigned>(std::stoul(seed.substr(6))) : 1;
  const bool by_error = variant % 2 == 0;
  const char* input = by_error ? "error" : "choke";
  const unsigned on_type = by_error ? special::kErrorOn : special::kChokeOn;
  ThrottleSettings t;
  if (by_error)
    t.error_enable = kDetector;
  else
    t.choke_enable = kDetector;
  Settings set = directed_start(bench, 192, t);
  bench.run(100);
  set.preset = (set.preset + (uint64_t{1} << 24)) & kCoarseMask;
  bench.set_preset(set.preset);
  bench.stimulus = std::string("no physics, SPACING 8, ") + input + " 2 enabled and high from " +
                   std::to_string(kHighBefore) + " cycles before a run start to preset " + hex(set.preset) + " until " +
                   std::to_string(kHighAfter) + " cycles after it";

  auto pulses = std::make_shared<Pulses>();
  pulses->choke_bits = kDetector;
  pulses->error_bits = kDetector;
  auto& windows = by_error ? pulses->error : pulses->choke;
  const uint64_t start = bench.cycle + 20 + kHighBefore;
  windows.push_back({start - kHighBefore, start + kHighAfter});
  drive(bench, pulses);
  bench.run(start - bench.cycle);
  bench.run_start(set.preset);
  bench.make_script(0);
  bench.start_sources();
  bench.script[0]->start_now();
  const uint64_t first = start + kRunStartToPreset;
  const uint64_t want = first + 1;
  const uint64_t want_now = (set.preset + (want - first)) & kCoarseMask;
  bench.run(kHighAfter + 200);
  bench.driver = nullptr;
  directed_check(bench);

  // The run that ended announced the input at least SPACING before the new run's first slot
  const std::vector<uint64_t> on = cycles_of(bench, on_type);
  if (on.empty() || on.front() >= start || want - on.front() < set.spacing)
    bench.fail(bench.stimulus, std::string(input) + " on announced before the run start, SPACING before cycle " +
                                   std::to_string(want),
               std::string(input) + " on strobes in cycles " + list(on));

  // First strobe from the run start on
  size_t k = 0;
  while (k < bench.strobes_.size() && bench.strobes_[k].cycle < start) ++k;
  const std::string rule = "pending from the first cycle of the run (cycle " + std::to_string(first) +
                           ", two after run_start_i in " + std::to_string(start) + "), placed there with P = now + 1";
  if (k == bench.strobes_.size())
    bench.fail(bench.stimulus, std::string(input) + " on strobe in cycle " + std::to_string(want) + " (" + rule + ")",
               "no strobe after the run start");
  const StrobeSeen& strobe = bench.strobes_[k];
  if (strobe.cycle != want || strobe.now != want_now)
    bench.fail(bench.stimulus,
               "first strobe after the run start in cycle " + std::to_string(want) + " at now " + hex(want_now) +
                   " (" + rule + ")",
               "cycle " + std::to_string(strobe.cycle) + " at now " + hex(strobe.now));

  // Lane frame from the strobe cycle, and the record
  if (k >= bench.lane_frames().size())
    bench.fail(bench.stimulus, "a lane frame from cycle " + std::to_string(want), "none");
  const uint32_t frame = bench.lane_frames()[k];
  unsigned type = 0;
  uint32_t event = 0;
  const bool good = sched::lane_decode(frame, &type, &event);
  if (!good || type != on_type || event != 0)
    bench.fail(bench.stimulus,
               "lane frame from cycle " + std::to_string(want) + " with its start bit there, type " +
                   hex(on_type) + " and event 0",
               "frame " + hex(frame) + ", type " + hex(type) + ", event " + std::to_string(event) +
                   (good ? "" : ", bad start bit or parity"));
  if (k >= bench.records_.size())
    bench.fail(bench.stimulus, "a record of the strobe in cycle " + std::to_string(want), "none");
  record::Fields fields;
  const std::string error = record::parse(bench.records_[k], &fields);
  if (!error.empty() || fields.type != on_type || fields.event != 0 || fields.ref_time != (want_now << 8))
    bench.fail(bench.stimulus,
               "record of type " + hex(on_type) + ", event 0, time {" + hex(want_now) + ", 0}",
               error.empty() ? record::describe(fields) : error);
  bench.pass();
}

// A calibration claimed right after a run start keeps SPACING to a strobe sent before the run start, as a
// placed special does. The run start clears the last slot, which the claim alone takes for its spacing.
void test_calib_run_start_gap(Bench& bench) {
  constexpr uint32_t kSpacing = 100;
  ThrottleSettings t;
  Settings set = directed_start(bench, 192, t, kSpacing);
  bench.run(100);
  set.preset = (set.preset + (uint64_t{1} << 24)) & kCoarseMask;
  bench.set_preset(set.preset);
  bench.stimulus = "no physics, SPACING " + std::to_string(kSpacing) +
                   ", CALIB_OFFSET 0, a SCALER command, a RUN_START command once its strobe is out and a "
                   "CALIBRATE command right after the run start";
  bench.write(SGT_COMMAND, SGT_COMMAND_SCALER);
  bench.run(20);
  const std::vector<uint64_t> scaler = cycles_of(bench, special::kScaler);
  if (scaler.size() != 1)
    bench.fail(bench.stimulus, "one scaler strobe before the run start", "scaler strobes in cycles " + list(scaler));
  bench.run_start_command(set.preset);
  bench.make_script(0);
  bench.start_sources();
  bench.script[0]->start_now();
  bench.write(SGT_COMMAND, SGT_COMMAND_CALIBRATE);
  bench.run(400);
  const std::vector<uint64_t> calibration = cycles_of(bench, special::kCalibration);
  if (calibration.size() != 1 || calibration.front() < scaler.front() + kSpacing)
    bench.fail(bench.stimulus,
               "one calibration strobe at least SPACING after the scaler strobe in cycle " +
                   std::to_string(scaler.front()) + ", from cycle " + std::to_string(scaler.front() + kSpacing),
               "calibration strobes in cycles " + list(calibration));
  directed_check(bench);
  bench.pass();
}

// CALIBRATE commands acting around a spill start that applies a committed CALIB_OFFSET of 1000 over 0. Every
// claimed calibration fires calib_pulse_o at C - CALIB_OFFSET with the offset in force at its claim, so each
// calibration strobe has a pulse 0 or 1000 cycles before it.
void test_calib_offset_switch(Bench& bench) {
  constexpr uint32_t kNewOffset = 1000;
  constexpr uint64_t kSpillHigh = 3;
  ThrottleSettings t;
  directed_start(bench, 192, t);
  bench.stimulus = "no physics, CALIB_OFFSET 0 with 1000 committed for the next spill start, a CALIBRATE command "
                   "acting from 3 cycles before to 1 cycle after the spill start pulse inside the block";
  auto pulses = std::make_shared<Pulses>();
  drive(bench, pulses);
  for (int64_t shift = -3; shift <= 1; ++shift) {
    bench.write(SGT_CONTROL, 0);
    bench.write(SGT_CALIB_OFFSET, 0);
    bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
    bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    bench.run(50);
    bench.write(SGT_CALIB_OFFSET, kNewOffset);
    bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
    const uint64_t edge = bench.cycle + 40;
    const uint64_t start = edge + kSpillSeen;  // spill start pulse and STATUS[2] inside the block
    pulses->spill_start.push_back({edge, edge + kSpillHigh});
    const uint64_t acting = command_at(bench, static_cast<uint64_t>(static_cast<int64_t>(start) + shift),
                                       SGT_COMMAND_CALIBRATE);
    bench.run(kNewOffset + 400);
    pulses->spill_stop.push_back({bench.cycle, bench.cycle + kSpillHigh});
    bench.run(50);
    std::vector<uint64_t> calibration;
    for (uint64_t at : cycles_of(bench, special::kCalibration))
      if (at > acting) calibration.push_back(at);
    const std::string what = bench.stimulus + ", spill start in cycle " + std::to_string(start) +
                             ", CALIBRATE acting in cycle " + std::to_string(acting);
    if (calibration.size() != 1)
      bench.fail(what, "one calibration strobe", "calibration strobes in cycles " + list(calibration));
    const uint64_t strobe = calibration.front();
    const bool pulse = std::binary_search(bench.calib_pulses.begin(), bench.calib_pulses.end(), strobe) ||
                       std::binary_search(bench.calib_pulses.begin(), bench.calib_pulses.end(), strobe - kNewOffset);
    if (!pulse)
      bench.fail(what,
                 "calib_pulse_o in cycle " + std::to_string(strobe) + " or " + std::to_string(strobe - kNewOffset) +
                     " for the calibration strobe in cycle " + std::to_string(strobe),
                 "calib_pulse_o in cycles " + list(bench.calib_pulses));
  }
  bench.driver = nullptr;
  bench.pass();
}

const TestRegistrar kSpecialTests({
    {"special_each", test_special_each},
    {"random_rate", test_random_rate},
    {"random_rate_long", test_random_rate_long},
    {"calib_limits", test_calib_limits},
    {"specials_load_192", test_specials_load_192},
    {"specials_load_9600", test_specials_load_9600},
    {"special_cycles", test_special_cycles},
    {"periodic_spill_edges", test_periodic_spill_edges},
    {"spill_toggle_fast", test_spill_toggle_fast},
    {"calib_race", test_calib_race},
    {"calib_spacing", test_calib_spacing},
    {"calib_drop_spacing", test_calib_drop_spacing},
    {"calib_drop_choke", test_calib_drop_choke},
    {"calib_drop_error", test_calib_drop_error},
    {"calib_drop_emulator", test_calib_drop_emulator},
    {"special_reserved_gap", test_special_reserved_gap},
    {"lock_specials", test_lock_specials},
    {"special_choke_same_cycle", test_special_choke_same_cycle},
    {"announce_run_start", test_announce_run_start},
    {"calib_run_start_gap", test_calib_run_start_gap},
    {"calib_offset_switch", test_calib_offset_switch},
});

}  // namespace
}  // namespace sgt_top
