#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "coverage_write.h"
#include "Vtb.h"
#include "special_ref.h"
#include "verilated.h"

#include "../common/tb_main.h"

using namespace special_ref;

namespace {

constexpr uint64_t kCycleLimit = 4'000'000;  // watchdog on the whole test
constexpr uint64_t kStallLimit = 64;         // request held this long while every cycle grants

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

std::string mask_text(uint16_t mask) {
  std::string text;
  for (unsigned t = 0; t < 16; ++t)
    if ((mask >> t) & 1u) text += (text.empty() ? "" : ", ") + type_name(t);
  return "{" + text + "}";
}

struct Placement {
  uint64_t cycle;
  uint64_t now;
  unsigned type;
};

struct Claim {
  uint64_t cycle;
  uint64_t now;
  uint64_t slot;
};

class Bench {
 public:
  Bench(const std::string& name, uint64_t seed) : name_(name), seed_(seed), rng_(seed) {}

  // STIMULUS AND POLICIES
  Settings settings;
  uint64_t preset = 0x00FF'FFFF'FF00ull;  // near a 32-bit carry of now
  std::function<bool(uint64_t)> grant = [](uint64_t) { return true; };
  std::function<bool(uint64_t)> claim_ok = [](uint64_t) { return true; };
  uint64_t claim_extra = 0;  // cycles beyond the earliest slot now + CALIB_OFFSET + 8
  Inputs in;

  std::vector<Placement> placements;
  std::vector<Claim> claims;
  std::vector<uint64_t> pulses;  // now of each calibration pulse
  std::array<uint64_t, 16> merged{};
  std::array<uint64_t, 16> suppressed{};
  std::vector<uint64_t> spill_starts, spill_stops;  // cycles of the pulses
  bool verbose = false;
  std::string coverage_file;  // from the command line's context
  int rand_seed = 0;

  uint64_t cycle() const { return cycle_; }
  uint64_t now() const { return now_; }

  void clear_records() {
    placements.clear();
    claims.clear();
    pulses.clear();
    merged.fill(0);
    suppressed.fill(0);
    spill_starts.clear();
    spill_stops.clear();
  }

  void start() {
    context_ = std::make_unique<VerilatedContext>();
    coverage_write_ = std::make_unique<CoverageWrite>(context_.get(), coverage_file);
    context_->randReset(2);
    context_->randSeed(rand_seed);
    top_ = std::make_unique<Vtb>(context_.get());
    model_ = std::make_unique<Model>(settings);
    apply_settings();
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
    top_->rst_ni = 0;
    top_->eval();
  }

  void apply_settings() {
    top_->cfg_periodic_a_period_i = settings.period[0];
    top_->cfg_periodic_a_start_i = settings.start[0];
    top_->cfg_periodic_a_stop_i = settings.stop[0];
    top_->cfg_periodic_b_period_i = settings.period[1];
    top_->cfg_periodic_b_start_i = settings.start[1];
    top_->cfg_periodic_b_stop_i = settings.stop[1];
    top_->cfg_random_threshold_i = settings.threshold;
    top_->cfg_calib_offset_i = settings.calib_offset;
    top_->cfg_calib_period_i = settings.calib_period;
    top_->cfg_spill_mode_i = settings.spill_mode;
    top_->cfg_spill_period_i = settings.spill_period;
    top_->cfg_spill_length_i = settings.spill_length;
    top_->cfg_scaler_period_i = settings.scaler_period;
  }

  // Reset held low through the edges of n cycles.
  void reset(unsigned n) {
    for (unsigned i = 0; i < n; ++i) {
      drive_common();
      top_->rst_ni = 0;
      top_->run_start_i = 0;
      top_->sched_special_place_i = 0;
      top_->sched_special_calib_claim_i = 0;
      top_->sched_special_calib_busy_i = 0;
      top_->clk_i = 0;
      top_->eval();
      top_->clk_i = 1;
      top_->eval();
      context_->timeInc(1);
      model_->reset();
      stub_flight_ = false;
      now_ = (now_ + 1) & kCoarseMask;
      cycle_++;
      stall_ = 0;
    }
    top_->clk_i = 0;
    top_->rst_ni = 1;
    top_->eval();
  }

  // One cycle; returns false after printing a FAIL line.
  bool step(bool run_start = false) {
    if (cycle_ > kCycleLimit)
      return fail("  stimulus: test " + name_ + "\n  expected: end within " + std::to_string(kCycleLimit) +
                  " cycles\n  observed: still running (watchdog)");
    drive_common();
    top_->rst_ni = 1;
    top_->run_start_i = run_start;
    top_->sched_special_place_i = 0;
    top_->sched_special_calib_claim_i = 0;
    top_->sched_special_calib_busy_i = stub_flight_;
    top_->clk_i = 0;
    top_->eval();

    Outputs expected = model_->outputs(in);
    Outputs observed;
    observed.req = top_->special_sched_req_o;
    observed.type = top_->special_sched_type_o;
    observed.calib_req = top_->special_sched_calib_req_o;
    observed.calib_pulse = top_->calib_pulse_o;
    observed.spill_start = top_->special_ctrl_spill_start_o;
    observed.spill_stop = top_->special_ctrl_spill_stop_o;
    observed.spill_active = top_->special_ctrl_spill_active_o;
    observed.merged = top_->special_stats_merged_o;
    observed.suppressed = top_->special_stats_suppressed_o;
    std::string diff = compare(expected, observed);
    if (!diff.empty())
      return fail("  stimulus: test " + name_ + ", now " + hex(now_) + ", pending in the model " +
                  mask_text(model_->pending()) + "\n" + diff);

    // Stub scheduler
    bool place = observed.req && grant(cycle_);
    bool claim = observed.calib_req && !stub_flight_ && claim_ok(cycle_);
    uint64_t slot = (now_ + settings.calib_offset + 8 + claim_extra) & kCoarseMask;
    bool busy = stub_flight_ || claim;
    top_->sched_special_place_i = place;
    top_->sched_special_calib_claim_i = claim;
    top_->sched_special_calib_slot_i = slot;
    top_->sched_special_calib_busy_i = busy;
    top_->eval();
    model_->step(in, now_, place, claim, slot, busy, run_start);

    // Records
    if (place) placements.push_back({cycle_, now_, observed.type});
    if (claim) {
      claims.push_back({cycle_, now_, slot});
      stub_slot_ = slot;
    }
    if (observed.calib_pulse) pulses.push_back(now_);
    if (observed.spill_start) spill_starts.push_back(cycle_);
    if (observed.spill_stop) spill_stops.push_back(cycle_);
    for (unsigned t = 0; t < 16; ++t) {
      merged[t] += (observed.merged >> t) & 1u;
      suppressed[t] += (observed.suppressed >> t) & 1u;
    }
    if (verbose && (place || claim || observed.calib_pulse || observed.merged || observed.suppressed))
      std::printf("cycle %" PRIu64 " now %s place %d %s claim %d slot %s pulse %d merged %s suppressed %s\n",
                  cycle_, hex(now_).c_str(), place, type_name(observed.type).c_str(), claim,
                  hex(slot).c_str(), observed.calib_pulse, mask_text(observed.merged).c_str(),
                  mask_text(observed.suppressed).c_str());

    // Stall watchdog: a request must not wait while the stub grants every cycle
    bool waiting = (observed.req && !place) || (observed.calib_req && !claim);
    stall_ = waiting ? stall_ + 1 : 0;
    if (stall_ > kStallLimit && grant(cycle_) && claim_ok(cycle_))
      return fail("  stimulus: test " + name_ + "\n  expected: a request is placed while the stub grants\n"
                  "  observed: waiting for " + std::to_string(stall_) + " cycles (watchdog)");

    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    if (claim) stub_flight_ = true;
    if (stub_flight_ && !claim && now_ == stub_slot_) stub_flight_ = false;  // released at C
    if (run_start) stub_flight_ = false;
    now_ = run_start ? preset : ((now_ + 1) & kCoarseMask);
    cycle_++;
    return true;
  }

  bool run(uint64_t n) {
    for (uint64_t i = 0; i < n; ++i)
      if (!step()) return false;
    return true;
  }

  bool run_start() { return step(true); }

  // Placements of one type.
  std::vector<Placement> placed(unsigned type) const {
    std::vector<Placement> list;
    for (const Placement& p : placements)
      if (p.type == type) list.push_back(p);
    return list;
  }

  bool fail(const std::string& text) {
    if (!failed_) std::printf("FAIL %s seed=%" PRIu64 " cycle=%" PRIu64 "\n%s\n", name_.c_str(), seed_, cycle_,
                              text.c_str());
    failed_ = true;
    return false;
  }

  int failure(const std::string& text) {
    fail(text);
    return 1;
  }

  int pass() {
    if (failed_) return 1;
    std::printf("PASS %s seed=%" PRIu64 " cycles=%" PRIu64 " placed=%zu\n", name_.c_str(), seed_, cycle_,
                placements.size());
    return 0;
  }

  std::mt19937_64& rng() { return rng_; }
  Model& model() { return *model_; }

 private:
  void drive_common() {
    apply_settings();
    top_->now_i = now_;
    top_->spill_start_i = in.spill_start;
    top_->spill_stop_i = in.spill_stop;
    top_->ctrl_calibrate_i = in.calibrate;
    top_->ctrl_scaler_i = in.scaler;
    top_->throttle_special_choke_i = in.choke;
    top_->throttle_special_error_i = in.error;
  }

  static std::string compare(const Outputs& e, const Outputs& o) {
    std::string text;
    auto field = [&](const char* name, uint64_t a, uint64_t b, const std::string& as, const std::string& bs) {
      if (a != b) text += std::string("  expected: ") + name + " " + as + "\n  observed: " + name + " " + bs + "\n";
    };
    auto flag = [&](const char* name, bool a, bool b) { field(name, a, b, a ? "1" : "0", b ? "1" : "0"); };
    flag("special_sched_req_o", e.req, o.req);
    if (e.req || o.req) field("special_sched_type_o", e.type, o.type, type_name(e.type), type_name(o.type));
    flag("special_sched_calib_req_o", e.calib_req, o.calib_req);
    flag("calib_pulse_o", e.calib_pulse, o.calib_pulse);
    flag("special_ctrl_spill_start_o", e.spill_start, o.spill_start);
    flag("special_ctrl_spill_stop_o", e.spill_stop, o.spill_stop);
    flag("special_ctrl_spill_active_o", e.spill_active, o.spill_active);
    field("special_stats_merged_o", e.merged, o.merged, mask_text(e.merged), mask_text(o.merged));
    field("special_stats_suppressed_o", e.suppressed, o.suppressed, mask_text(e.suppressed),
          mask_text(o.suppressed));
    return text;
  }

  std::string name_;
  uint64_t seed_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  std::unique_ptr<CoverageWrite> coverage_write_;
  std::unique_ptr<Model> model_;
  uint64_t cycle_ = 0;
  uint64_t now_ = 0;
  bool stub_flight_ = false;
  uint64_t stub_slot_ = 0;
  uint64_t stall_ = 0;
  bool failed_ = false;
};

// SPILL STIMULUS
// A pulse on an asynchronous input is held for the given number of cycles.
bool pulse_input(Bench& b, bool Inputs::*pin, unsigned width = 3) {
  b.in.*pin = true;
  if (!b.run(width)) return false;
  b.in.*pin = false;
  return true;
}

bool begin(Bench& b) {
  b.start();
  b.reset(3);
  if (!b.run(4)) return false;
  if (!b.run_start()) return false;
  b.clear_records();
  return true;
}

// Expected placement cycles of a periodic stream with a stub that grants every cycle: the request
// is placed 3 cycles after spill start pulse + START + k x PERIOD, while the offset is below STOP
// and the firing cycle is before the spill stop pulse.
std::vector<uint64_t> periodic_expected(uint64_t start_pulse, uint64_t stop_pulse, uint32_t start, uint32_t stop,
                                        uint32_t period) {
  std::vector<uint64_t> list;
  if (period == 0) return list;
  for (uint64_t offset = start; offset < stop; offset += period) {
    if (start_pulse + 1 + offset >= stop_pulse) break;
    list.push_back(start_pulse + 3 + offset);
  }
  return list;
}

bool check_periodic(Bench& b, unsigned type, int k) {
  std::vector<uint64_t> expected;
  for (size_t i = 0; i < b.spill_starts.size(); ++i) {
    uint64_t stop = i < b.spill_stops.size() ? b.spill_stops[i] : UINT64_MAX;
    auto part = periodic_expected(b.spill_starts[i], stop, b.settings.start[k], b.settings.stop[k],
                                  b.settings.period[k]);
    for (uint64_t c : part)
      if (c < b.cycle()) expected.push_back(c);
  }
  auto got = b.placed(type);
  std::string e, o;
  for (auto c : expected) e += std::to_string(c) + " ";
  for (auto& p : got) o += std::to_string(p.cycle) + " ";
  if (expected.empty()) return b.fail("  stimulus: " + type_name(type) + "\n  expected: a test with firings");
  if (got.size() != expected.size())
    return b.fail("  stimulus: " + type_name(type) + " period " + std::to_string(b.settings.period[k]) +
                  "\n  expected: placements at " + e + "\n  observed: " + o);
  for (size_t i = 0; i < got.size(); ++i)
    if (got[i].cycle != expected[i])
      return b.fail("  stimulus: " + type_name(type) + "\n  expected: placements at " + e + "\n  observed: " + o);
  return true;
}

// TESTS
int test_periodic_inputs(Bench& b) {
  b.settings.period = {7, 13};
  b.settings.start = {0, 20};
  b.settings.stop = {60, 1000};
  if (!begin(b)) return 1;
  for (int spill = 0; spill < 4; ++spill) {
    if (!b.run(10 + spill * 3)) return 1;
    if (!pulse_input(b, &Inputs::spill_start)) return 1;
    if (!b.run(90 + spill * 17)) return 1;
    if (!pulse_input(b, &Inputs::spill_stop, 2)) return 1;
    if (!b.run(30)) return 1;
  }
  if (b.spill_starts.size() != 4 || b.spill_stops.size() != 4)
    return b.failure("  stimulus: four spills on the inputs\n  expected: 4 start and 4 stop pulses\n  observed: " +
                  std::to_string(b.spill_starts.size()) + " and " + std::to_string(b.spill_stops.size()));
  if (!check_periodic(b, kPeriodicA, 0) || !check_periodic(b, kPeriodicB, 1)) return 1;
  if (b.placed(kSpillStart).size() != 4 || b.placed(kSpillStop).size() != 4)
    return b.failure("  stimulus: four spills\n  expected: 4 spill start and 4 spill stop specials\n  observed: " +
                  std::to_string(b.placed(kSpillStart).size()) + " and " +
                  std::to_string(b.placed(kSpillStop).size()));
  return b.pass();
}

int test_periodic_internal(Bench& b) {
  b.settings.spill_mode = true;
  b.settings.spill_period = 200;
  b.settings.spill_length = 150;
  b.settings.period = {9, 1};
  b.settings.start = {5, 110};
  b.settings.stop = {100, 140};
  if (!begin(b)) return 1;
  // Inputs are ignored in this mode.
  if (!b.run(50)) return 1;
  if (!pulse_input(b, &Inputs::spill_stop)) return 1;
  if (!b.run(1000)) return 1;
  if (b.spill_starts.size() != 6 || b.spill_stops.size() != 5)
    return b.failure("  stimulus: internal spills, period 200, length 150, 1,056 cycles\n"
                  "  expected: 6 start and 5 stop pulses\n  observed: " +
                  std::to_string(b.spill_starts.size()) + " and " + std::to_string(b.spill_stops.size()));
  for (size_t i = 0; i < b.spill_starts.size(); ++i) {
    uint64_t expected_start = b.spill_starts[0] + 200 * i;
    if (b.spill_starts[i] != expected_start ||
        (i < b.spill_stops.size() && b.spill_stops[i] != expected_start + 150))
      return b.failure("  stimulus: internal spills\n  expected: spill " + std::to_string(i) + " from cycle " +
                    std::to_string(expected_start) + " to " + std::to_string(expected_start + 150) +
                    "\n  observed: from " + std::to_string(b.spill_starts[i]));
  }
  if (!check_periodic(b, kPeriodicA, 0) || !check_periodic(b, kPeriodicB, 1)) return 1;
  return b.pass();
}

int test_spill_toggle(Bench& b) {
  b.grant = [](uint64_t c) { return c % 16 == 0; };
  if (!begin(b)) return 1;
  unsigned edges = 0;
  for (int i = 0; i < 40; ++i) {
    if (!pulse_input(b, &Inputs::spill_start, 2)) return 1;
    if (!b.run(2)) return 1;
    if (!pulse_input(b, &Inputs::spill_stop, 2)) return 1;
    if (!b.run(2)) return 1;
    edges += 2;
  }
  if (!b.run(100)) return 1;
  uint64_t starts = b.placed(kSpillStart).size() + b.merged[kSpillStart];
  uint64_t stops = b.placed(kSpillStop).size() + b.merged[kSpillStop];
  if (b.spill_starts.size() != 40 || b.spill_stops.size() != 40 || starts != 40 || stops != 40 ||
      b.merged[kSpillStart] == 0)
    return b.failure("  stimulus: 40 spills of 4 cycles, a grant every 16 cycles\n"
                  "  expected: 40 start and 40 stop pulses, placed plus merged 40 each, some merged\n"
                  "  observed: pulses " + std::to_string(b.spill_starts.size()) + "/" +
                  std::to_string(b.spill_stops.size()) + ", starts " + std::to_string(starts) + " (" +
                  std::to_string(b.merged[kSpillStart]) + " merged), stops " + std::to_string(stops));
  return b.pass();
}

int test_random_rate(Bench& b) {
  const uint64_t cycles = 1u << 21;
  b.settings.threshold = 0x0400'0000u;  // 1/64 per cycle
  if (!begin(b)) return 1;
  if (!b.run(cycles)) return 1;
  // Exact sequence from the generator rule: fired in the cycle now = preset + k when state k <= T.
  uint32_t state = kSeed;
  std::vector<uint64_t> firings;
  for (uint64_t k = 0; k < cycles; ++k) {
    if (state <= b.settings.threshold) firings.push_back(k);
    state = random_cycle(state);
  }
  auto got = b.placed(kRandom);
  uint64_t count = got.size() + b.merged[kRandom];
  size_t expected_count = 0;
  for (uint64_t k : firings)
    if (k + 2 < cycles) expected_count++;
  if (count != expected_count)
    return b.failure("  stimulus: RANDOM_THRESHOLD " + hex(b.settings.threshold) + ", " + std::to_string(cycles) +
                  " cycles\n  expected: " + std::to_string(expected_count) + " firings\n  observed: " +
                  std::to_string(count));
  for (size_t i = 0; i < got.size(); ++i)
    if (got[i].now != ((b.preset + firings[i] + 2) & kCoarseMask))
      return b.failure("  stimulus: random stream, grant every cycle\n  expected: placement " + std::to_string(i) +
                       " at now " + hex((b.preset + firings[i] + 2) & kCoarseMask) + "\n  observed: " +
                       hex(got[i].now));
  double p = double(b.settings.threshold) / 4294967295.0;
  double mean = p * cycles, sigma = std::sqrt(cycles * p * (1 - p));
  double deviation = (double(count) - mean) / sigma;
  std::printf("random: %" PRIu64 " firings in %" PRIu64 " cycles, formula %.1f, %.2f sigma\n", count, cycles, mean,
              deviation);
  if (std::fabs(deviation) > 5.0)
    return b.failure("  stimulus: RANDOM_THRESHOLD " + hex(b.settings.threshold) + "\n  expected: " +
                  std::to_string(mean) + " firings within 5 sigma (" + std::to_string(sigma) +
                  ")\n  observed: " + std::to_string(count));
  return b.pass();
}

int test_merge_suppress(Bench& b) {
  b.settings.threshold = 0x0200'0000u;
  b.settings.period = {11, 5};
  b.settings.start = {0, 3};
  b.settings.stop = {100000, 100000};
  b.settings.calib_period = 97;
  b.settings.scaler_period = 53;
  b.settings.calib_offset = 20;
  b.claim_extra = 5;
  auto& rng = b.rng();
  b.grant = [&rng](uint64_t) { return rng() % 5 == 0; };
  b.claim_ok = [](uint64_t c) { return c % 3 == 0; };
  if (!begin(b)) return 1;
  if (!pulse_input(b, &Inputs::spill_start)) return 1;
  for (int i = 0; i < 20000; ++i) {
    b.in.calibrate = rng() % 41 == 0;
    b.in.scaler = rng() % 37 == 0;
    if (rng() % 300 == 0) b.in.choke = !b.in.choke;
    if (rng() % 500 == 0) b.in.error = !b.in.error;
    if (!b.step()) return 1;
  }
  b.in = Inputs{};
  if (!b.run(200)) return 1;
  uint64_t merged = 0, suppressed = 0;
  for (unsigned t = 0; t < 16; ++t) {
    merged += b.merged[t];
    suppressed += b.suppressed[t];
  }
  if (b.merged[kRandom] == 0 || b.merged[kPeriodicB] == 0 || b.suppressed[kPeriodicA] == 0 ||
      b.suppressed[kCalibration] == 0 || b.merged[kCalibration] == 0 || b.claims.empty())
    return b.failure("  stimulus: all streams, sparse grants, choke and error toggling\n"
                  "  expected: merged random, periodic B and calibration, suppressed periodic A and calibration\n"
                  "  observed: merged " + std::to_string(merged) + ", suppressed " + std::to_string(suppressed));
  return b.pass();
}

int test_priority_all(Bench& b) {
  b.settings.threshold = 0xFFFF'FFFFu;
  b.settings.period = {1000, 1000};
  b.settings.start = {0, 0};
  b.settings.stop = {1000, 1000};
  bool hold = true;
  b.grant = [&hold](uint64_t) { return !hold; };
  b.claim_ok = [&hold](uint64_t) { return !hold; };
  b.settings.calib_offset = 4;
  if (!begin(b)) return 1;
  if (!pulse_input(b, &Inputs::spill_start)) return 1;
  b.in.calibrate = b.in.scaler = true;
  if (!b.step()) return 1;
  b.in.calibrate = b.in.scaler = false;
  if (!b.run(8)) return 1;
  b.in.choke = b.in.error = true;
  if (!b.run(4)) return 1;
  // Every type is pending; grant one per cycle, then release choke and error. The calibration is
  // claimed in the first cycle with both clear, one cycle before the off announcements are pending.
  hold = false;
  if (!b.run(8)) return 1;
  b.in.choke = b.in.error = false;
  if (!b.run(8)) return 1;
  hold = true;
  std::vector<unsigned> order;
  for (const Placement& p : b.placements) order.push_back(p.type);
  for (const Claim& c : b.claims) {
    size_t at = 0;
    while (at < b.placements.size() && b.placements[at].cycle < c.cycle) ++at;
    order.insert(order.begin() + at, kCalibration);
  }
  const std::vector<unsigned> expected = {kChokeOn,  kErrorOn,  kSpillStart, kScaler,    kCalibration,
                                          kChokeOff, kErrorOff, kPeriodicA,  kPeriodicB, kRandom};
  std::string e, o;
  for (unsigned t : expected) e += type_name(t) + ", ";
  for (size_t i = 0; i < order.size() && i < expected.size() + 2; ++i) o += type_name(order[i]) + ", ";
  if (order.size() < expected.size() || !std::equal(expected.begin(), expected.end(), order.begin()))
    return b.failure("  stimulus: every type pending, choke and error set, grants one per cycle\n  expected: " + e +
                  "\n  observed: " + o);
  return b.pass();
}

int test_calib_offset(Bench& b) {
  const uint32_t offsets[] = {0, 1, 2, 65535, 300};
  if (!begin(b)) return 1;
  for (uint32_t offset : offsets) {
    for (uint64_t extra : {0u, 3u}) {
      b.settings.calib_offset = offset;
      b.claim_extra = extra;
      if (!b.run(2)) return 1;
      size_t claims = b.claims.size(), pulses = b.pulses.size();
      b.in.calibrate = true;
      if (!b.step()) return 1;
      b.in.calibrate = false;
      if (!b.run(offset + extra + 20)) return 1;
      if (b.claims.size() != claims + 1 || b.pulses.size() != pulses + 1)
        return b.failure("  stimulus: CALIBRATE with CALIB_OFFSET " + std::to_string(offset) +
                      "\n  expected: one claim and one pulse\n  observed: " +
                      std::to_string(b.claims.size() - claims) + " claims, " +
                      std::to_string(b.pulses.size() - pulses) + " pulses");
      uint64_t want = (b.claims.back().slot - offset) & kCoarseMask;
      if (b.pulses.back() != want)
        return b.failure("  stimulus: claim of slot " + hex(b.claims.back().slot) + " at now " +
                      hex(b.claims.back().now) + ", CALIB_OFFSET " + std::to_string(offset) +
                      "\n  expected: calib_pulse_o at now " + hex(want) + "\n  observed: at now " +
                      hex(b.pulses.back()));
    }
  }
  return b.pass();
}

int test_calib_merge(Bench& b) {
  b.settings.calib_offset = 500;
  b.settings.calib_period = 150;
  if (!begin(b)) return 1;
  for (int i = 0; i < 4000; ++i) {
    b.in.calibrate = i % 230 == 7;
    if (!b.step()) return 1;
  }
  b.in = Inputs{};
  if (!b.run(700)) return 1;
  uint64_t requests = 4000 / 150 + 4000 / 230 + 1;
  if (b.merged[kCalibration] == 0 || b.claims.size() != b.pulses.size() || b.claims.size() < 5 ||
      b.claims.size() + b.merged[kCalibration] + 2 < requests)
    return b.failure("  stimulus: CALIB_PERIOD 150, CALIBRATE every 230 cycles, CALIB_OFFSET 500\n"
                  "  expected: merges while one is in flight and one pulse per claim\n  observed: " +
                  std::to_string(b.claims.size()) + " claims, " + std::to_string(b.pulses.size()) +
                  " pulses, " + std::to_string(b.merged[kCalibration]) + " merged");
  for (size_t i = 1; i < b.claims.size(); ++i)
    if (b.claims[i].now <= b.claims[i - 1].slot)
      return b.failure("  stimulus: calibrations in flight\n  expected: no claim before the slot " +
                    hex(b.claims[i - 1].slot) + " is released\n  observed: claim at now " + hex(b.claims[i].now));
  return b.pass();
}

int test_announce_collapse(Bench& b) {
  b.grant = [](uint64_t c) { return c % 20 == 0; };
  if (!begin(b)) return 1;
  auto& rng = b.rng();
  unsigned toggles = 0;
  for (int i = 0; i < 6000; ++i) {
    if (rng() % 7 == 0) {
      b.in.choke = !b.in.choke;
      toggles++;
    }
    if (rng() % 11 == 0) b.in.error = !b.in.error;
    if (!b.step()) return 1;
  }
  if (!b.run(60)) return 1;
  // Announcements alternate on and off, end at the final state, and are far fewer than the toggles.
  auto check = [&](unsigned on, unsigned off, bool final_state) {
    bool state = false;
    unsigned count = 0;
    for (const Placement& p : b.placements) {
      if (p.type != on && p.type != off) continue;
      bool next = p.type == on;
      if (next == state) return false;
      state = next;
      count++;
    }
    return state == final_state && count > 10 && count * 2 < toggles;
  };
  if (!check(kChokeOn, kChokeOff, b.in.choke) || !check(kErrorOn, kErrorOff, b.in.error) ||
      b.merged[kChokeOn] + b.merged[kChokeOff] == 0)
    return b.failure("  stimulus: choke toggling " + std::to_string(toggles) +
                  " times, a grant every 20 cycles\n  expected: alternating announcements ending at the "
                  "final state, collapsed toggles counted merged\n  observed: " +
                  std::to_string(b.placements.size()) + " placements, " +
                  std::to_string(b.merged[kChokeOn] + b.merged[kChokeOff]) + " merged");
  return b.pass();
}

int test_each_type(Bench& b) {
  if (!begin(b)) return 1;
  auto only = [&](unsigned type, size_t from, size_t count) {
    if (b.placements.size() - from != count) return false;
    for (size_t i = from; i < b.placements.size(); ++i)
      if (b.placements[i].type != type) return false;
    return true;
  };
  struct Phase {
    unsigned type;
    std::function<bool()> act;
    size_t count;
  };
  std::vector<Phase> phases = {
      {kScaler, [&] { b.in.scaler = true; bool ok = b.step(); b.in.scaler = false; return ok; }, 1},
      {kSpillStart, [&] { return pulse_input(b, &Inputs::spill_start); }, 1},
      {kSpillStop, [&] { return pulse_input(b, &Inputs::spill_stop); }, 1},
      {kChokeOn, [&] { b.in.choke = true; return b.step(); }, 1},
      {kChokeOff, [&] { b.in.choke = false; return b.step(); }, 1},
      {kErrorOn, [&] { b.in.error = true; return b.step(); }, 1},
      {kErrorOff, [&] { b.in.error = false; return b.step(); }, 1},
  };
  for (const Phase& phase : phases) {
    size_t from = b.placements.size();
    if (!phase.act() || !b.run(30)) return 1;
    if (!only(phase.type, from, phase.count))
      return b.failure("  stimulus: " + type_name(phase.type) + " alone\n  expected: one placement of that type\n"
                    "  observed: " + std::to_string(b.placements.size() - from) + " placements");
  }
  size_t claims = b.claims.size();
  b.in.calibrate = true;
  if (!b.step()) return 1;
  b.in.calibrate = false;
  if (!b.run(40) || b.claims.size() != claims + 1 || b.pulses.size() != 1)
    return b.failure("  stimulus: CALIBRATE alone\n  expected: one claim and one pulse\n  observed: " +
                  std::to_string(b.claims.size() - claims) + " claims");
  // Periodic and random alone, one setting at a time.
  size_t from = b.placements.size();
  b.settings.threshold = 0x1000'0000u;
  if (!b.run(200)) return 1;
  b.settings.threshold = 0;
  if (!b.run(10) || b.placements.size() == from || !only(kRandom, from, b.placements.size() - from))
    return b.failure("  stimulus: random alone\n  expected: random placements only\n  observed: " +
                  std::to_string(b.placements.size() - from));
  for (int k = 0; k < 2; ++k) {
    b.settings = Settings{};
    b.settings.period[k] = 10;
    b.settings.stop[k] = 55;
    from = b.placements.size();
    if (!pulse_input(b, &Inputs::spill_start) || !b.run(100) || !pulse_input(b, &Inputs::spill_stop) ||
        !b.run(20))
      return 1;
    size_t stream = 0;
    for (size_t i = from; i < b.placements.size(); ++i) stream += b.placements[i].type == (k ? kPeriodicB : kPeriodicA);
    if (stream != 6 || b.placements.size() - from != 8)
      return b.failure("  stimulus: periodic " + std::string(k ? "B" : "A") +
                    " alone, PERIOD 10, START 0, STOP 55\n  expected: 6 firings and two spill specials\n"
                    "  observed: " + std::to_string(stream) + " firings, " +
                    std::to_string(b.placements.size() - from) + " placements");
  }
  return b.pass();
}

// Choke or error set from cycle t to u - 1 as the release checks see it. The random request waiting
// at t is held through u - 1 and placed at u, the announcements go out at t + 1 and u + 1, and the
// firings of t to u - 1 are suppressed. CALIBRATE in cycle t is suppressed and CALIBRATE in cycle u
// is claimed at u + 2, after the announcement that the state cleared.
int test_blocked_same_cycle(Bench& b) {
  b.settings.threshold = 0xFFFF'FFFFu;  // a firing every cycle
  if (!begin(b)) return 1;
  if (!b.run(20)) return 1;
  for (int round = 0; round < 4; ++round) {
    const bool by_error = round % 2 != 0;
    bool Inputs::*level = by_error ? &Inputs::error : &Inputs::choke;
    const unsigned on = by_error ? kErrorOn : kChokeOn;
    const unsigned off = by_error ? kErrorOff : kChokeOff;
    const uint64_t t = b.cycle();
    const uint64_t u = t + 3 + 7 * round;
    const size_t from = b.placements.size();
    const uint64_t suppressed = b.suppressed[kRandom];
    b.in.*level = true;
    if (!b.run(u - t)) return 1;
    b.in.*level = false;
    if (!b.run(20)) return 1;
    std::string o;
    bool ok = true;
    for (size_t i = from; i < b.placements.size() && b.placements[i].cycle <= u + 1; ++i) {
      const Placement& p = b.placements[i];
      o += std::to_string(p.cycle - t) + " " + type_name(p.type) + ", ";
      const unsigned want = p.cycle == t + 1 ? on : p.cycle == u ? unsigned(kRandom) : p.cycle == u + 1 ? off : 0;
      if (p.type != want) ok = false;
    }
    size_t count = 0;
    for (size_t i = from; i < b.placements.size() && b.placements[i].cycle <= u + 1; ++i) count++;
    if (!ok || count != 3 || b.suppressed[kRandom] - suppressed != u - t)
      return b.failure("  stimulus: random firing every cycle, grant every cycle, " +
                       std::string(by_error ? "error" : "choke") + " from cycle t to t + " +
                       std::to_string(u - t - 1) + "\n  expected: " + type_name(on) + " at t + 1, random at t + " +
                       std::to_string(u - t) + ", " + type_name(off) + " at t + " + std::to_string(u - t + 1) +
                       ", " + std::to_string(u - t) + " random suppressed\n  observed: " + o +
                       std::to_string(b.suppressed[kRandom] - suppressed) + " random suppressed");
  }

  b.settings.threshold = 0;
  if (!b.run(10)) return 1;
  for (int round = 0; round < 2; ++round) {
    bool Inputs::*level = round ? &Inputs::error : &Inputs::choke;
    const size_t claims = b.claims.size();
    const uint64_t suppressed = b.suppressed[kCalibration];
    b.in.*level = true;
    b.in.calibrate = true;
    if (!b.step()) return 1;
    b.in.calibrate = false;
    if (!b.run(10)) return 1;
    const uint64_t u = b.cycle();
    b.in.*level = false;
    b.in.calibrate = true;
    if (!b.step()) return 1;
    b.in.calibrate = false;
    if (!b.run(20)) return 1;
    if (b.suppressed[kCalibration] - suppressed != 1 || b.claims.size() != claims + 1 ||
        b.claims.back().cycle != u + 2)
      return b.failure("  stimulus: CALIBRATE in the cycle " + std::string(round ? "error" : "choke") +
                       " rises and in cycle u, the first with it clear\n  expected: one suppressed, one claim "
                       "at u + 2\n  observed: " +
                       std::to_string(b.suppressed[kCalibration] - suppressed) + " suppressed, " +
                       std::to_string(b.claims.size() - claims) + " claims" +
                       (b.claims.size() > claims ? ", the last at u + " +
                                                       std::to_string(int64_t(b.claims.back().cycle - u))
                                                 : std::string()));
  }
  return b.pass();
}

int test_reset_mid(Bench& b) {
  b.settings.threshold = 0x0800'0000u;
  b.settings.period = {3, 4};
  b.settings.stop = {1u << 30, 1u << 30};
  b.settings.calib_offset = 50;
  b.settings.scaler_period = 17;
  b.grant = [](uint64_t c) { return c % 3 == 0; };
  if (!begin(b)) return 1;
  if (!pulse_input(b, &Inputs::spill_start)) return 1;
  for (int round = 0; round < 3; ++round) {
    b.in.calibrate = true;
    if (!b.step()) return 1;
    b.in.calibrate = false;
    b.in.choke = true;
    if (!b.run(37 + round * 11)) return 1;
    b.in.choke = false;
    if (!b.run(41)) return 1;
    b.reset(1 + round);
    // An access in the first cycle after reset: a command and a grant of whatever is requested.
    b.grant = [](uint64_t) { return true; };
    b.in.scaler = true;
    if (!b.step()) return 1;
    b.in.scaler = false;
    if (!b.step()) return 1;
    if (b.placements.empty() || b.placements.back().type != kScaler || b.placements.back().cycle + 1 != b.cycle())
      return b.failure("  stimulus: SCALER in the first cycle after reset\n  expected: scaler request placed in the "
                    "next cycle\n  observed: none");
    b.grant = [](uint64_t c) { return c % 3 == 0; };
    if (!pulse_input(b, &Inputs::spill_start)) return 1;
    if (!b.run(60)) return 1;
  }
  return b.pass();
}

int test_run_start_mid(Bench& b) {
  b.settings.threshold = 0x0800'0000u;
  b.settings.period = {5, 7};
  b.settings.stop = {1u << 30, 1u << 30};
  b.settings.calib_offset = 100;
  b.settings.calib_period = 40;
  b.grant = [](uint64_t c) { return c % 9 == 0; };
  if (!begin(b)) return 1;
  for (int round = 0; round < 4; ++round) {
    if (!pulse_input(b, &Inputs::spill_start)) return 1;
    b.in.choke = round % 2;
    if (!b.run(70 + 13 * round)) return 1;
    if (!b.run_start()) return 1;
    if (!b.run(5)) return 1;
  }
  b.in.choke = false;
  if (!b.run(100)) return 1;
  return b.pass();
}

const std::map<std::string, std::function<int(Bench&)>> kTests = {
    {"each_type", test_each_type},
    {"periodic_inputs", test_periodic_inputs},
    {"periodic_internal", test_periodic_internal},
    {"spill_toggle", test_spill_toggle},
    {"random_rate", test_random_rate},
    {"merge_suppress", test_merge_suppress},
    {"priority_all", test_priority_all},
    {"calib_offset", test_calib_offset},
    {"calib_merge", test_calib_merge},
    {"announce_collapse", test_announce_collapse},
    {"reset_mid", test_reset_mid},
    {"run_start_mid", test_run_start_mid},
    {"blocked_same_cycle", test_blocked_same_cycle},
};

}  // namespace

int sgt_tb::run_test(VerilatedContext* context, const TestArgs& args) {
  // Each run makes its own context, which takes the command line's coverage file and seed
  const auto* test = find_test(kTests, args.test);
  if (test == nullptr) return 1;
  Bench bench(args.test, args.seed);
  bench.verbose = args.verbose;
  bench.coverage_file = context->coverageFilename();
  bench.rand_seed = context->randSeed();
  return (*test)(bench);
}
