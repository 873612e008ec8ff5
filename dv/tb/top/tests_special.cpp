// Special trigger tests of the sgt_central bench.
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

// Random stream's mean rate against threshold / 2^32 within five standard deviations
void test_random_rate(Bench& bench) {
  ThrottleSettings t;
  t.special.random_threshold = 0xFFFFFFFFu / 400;
  directed_start(bench, 192, t);
  const uint64_t cycles = 400000;
  bench.stimulus = "RANDOM_THRESHOLD 2^32 / 400 for 400,000 cycles, no physics";
  const uint64_t from = bench.cycle;
  bench.run(cycles);
  directed_check(bench);
  uint64_t count = 0;
  for (const StrobeSeen& strobe : bench.strobes_) count += strobe.type == special::kRandom && strobe.cycle >= from;
  const uint32_t merged = bench.read(0x1940u + 4u * special::kRandom);
  const double mean = special::random_mean(t.special.random_threshold, cycles);
  const double sigma = special::random_sigma(t.special.random_threshold, cycles);
  bench.figure("random strobes plus merged requests", static_cast<double>(count + merged),
               std::to_string(mean) + " +- 5 x " + std::to_string(sigma));
  if (std::fabs(static_cast<double>(count + merged) - mean) > 5 * sigma)
    bench.fail(bench.stimulus, "requests within " + std::to_string(mean) + " +- " + std::to_string(5 * sigma),
               std::to_string(count) + " strobes and " + std::to_string(merged) + " merged");
  expect_sent(bench, special::kRandom, 1);
  bench.pass();
}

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

const TestRegistrar kSpecialTests({
    {"special_each", test_special_each},
    {"random_rate", test_random_rate},
    {"calib_limits", test_calib_limits},
    {"specials_load_192", test_specials_load_192},
    {"specials_load_9600", test_specials_load_9600},
});

}  // namespace
}  // namespace sgt_top
