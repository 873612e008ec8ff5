// Randomized statistics-bank test of the sgt_central bench.
#include "top_bench.h"

namespace sgt_top {
namespace {

using sgt_model::stats::kBankOffset;

constexpr unsigned kStatsPulse = 3;         // cycles a spill input is held high
constexpr uint64_t kSampleMargin = 4;       // cycles before its event in which a read may already see it
// The interface places an event in its port cycle for the epochs and gives no latency from there to a register
// read, so a count is taken as certain only this many cycles after its cycle. A frame commits 4 cycles after
// its trailer, and a read whose PREADY comes 5 cycles after the trailer may not show it yet.
constexpr uint64_t kCountLag = 8;
constexpr uint64_t kLatchAmbiguity = 2;     // cycles around a latch in which a read may see either set
constexpr uint64_t kReadyAllowance = 256;   // cycles from the last outcome of a bank to its ready flag
constexpr uint64_t kRunStartQuiet = 600;    // cycles without primitives before a run start, at the least
constexpr uint64_t kStatsCycles = 160000;   // stimulus cycles after the first run start
constexpr int kRunStartsMost = 3;

// READ RECORDS

struct Sample {
  uint32_t address;  // live address
  uint32_t value;
  uint64_t cycle;    // cycle of PREADY
  int ready;         // ready flag of a bank read: 0, 1, or -1 when the model leaves it open
  std::vector<std::pair<uint64_t, uint64_t>> allowed;  // expected ranges, one per set the read may have seen
};

struct ImageRead {
  bool bank;
  std::vector<Sample> samples;
  uint32_t status_before = 0;
  uint32_t status_after = 0;
  bool stable_live = false;  // the model has no outcome of the live epoch in flight across the reads
};

struct StatusRead {
  uint64_t cycle;
  uint32_t value;
  int ready = -1;  // expected bank ready flag: 0, 1, or -1 when the model leaves it open
};

// A counter set: the live set of an epoch, the bank latched at a spill end, or the bank latched at the run
// start that ended a run
struct SetRef {
  enum Kind { kNone, kLive, kBank, kRunStartBank };
  Kind kind = kNone;
  size_t run = 0;
  size_t epoch = 0;
  bool operator==(const SetRef& other) const {
    return kind == other.kind && run == other.run && epoch == other.epoch;
  }
};

class StatsRandom {
 public:
  explicit StatsRandom(Bench& bench) : bench_(bench) {}
  void run();

 private:
  Bench& bench_;
  Settings set_;
  std::array<double, kSources> rates_{};
  bool spill_ = false;
  bool hold_detectors_ = false;
  uint64_t planned_stop_ = ~0ULL;
  std::array<uint64_t, 8> toggle_at_{};
  std::vector<ImageRead> images_;
  std::vector<StatusRead> statuses_;
  std::map<size_t, size_t> run_start_banks_;  // ended run and its bank image read just after the run start
  int run_starts_ = 0;
  uint64_t spill_ends_ = 0;
  uint64_t replaced_ = 0;
  uint64_t dead_throttle_ = 0;  // deaths with cause choke or error in every epoch

  // Stimulus
  void configure();
  void drive(Bench& b);
  uint32_t status();
  size_t read_image(bool bank, uint64_t stop_after = 0);
  void spill_start();
  void spill_stop();
  void quiet(uint64_t cycles);
  void random_reads(uint64_t cycles);
  void run_start();

  // Checks
  struct Merge {
    unsigned type;
    uint64_t cycle;
    bool certain;
  };
  std::vector<Merge> special_merges(size_t index) const;
  SetRef set_at(uint64_t cycle, bool bank) const;
  void expect_sets(size_t run);
  void set_ranges(const SetRef& ref, ImageRead& image);
  int ready_at(const SetRef& ref, uint64_t at) const;
  void check_flags();
  void check_samples();
  void expect_identity(const ImageRead& image, const std::string& what);
  std::string describe(const ImageRead& image) const;
};

// STIMULUS

void StatsRandom::configure() {
  std::mt19937_64& rng = bench_.rng;
  Settings& set = set_;
  set.preset = (draw(rng, 1u << 20) << 12) | 0x5A0;
  set.ref_source = 0;
  set.link_timeout = 4000000;  // past the watchdog, so that no link goes down in the quiet gaps
  set.latency = 192 + static_cast<uint32_t>(draw(rng, 9409));
  const double unit = std::uniform_real_distribution<double>(0, 1)(rng);
  set.spacing = static_cast<uint32_t>(std::lround(6.0 * std::pow(255.0 / 6.0, unit)));
  const int sources = 3 + static_cast<int>(draw(rng, 3));
  for (int s = 0; s < sources; ++s) {
    set.enable[s] = true;
    set.half_width[s] = 64 + static_cast<uint32_t>(draw(rng, 449));
    set.mult[s] = 1 + static_cast<uint32_t>(draw(rng, 3));
    set.thresh0[s] = static_cast<uint16_t>(draw(rng, 0x8000));
    set.thresh1[s] = static_cast<uint16_t>(0x8000 + draw(rng, 0x8000));
  }
  const int conditions = 3 + static_cast<int>(draw(rng, 4));
  for (int c = 0; c < conditions; ++c) {
    set.cond[c].enable = true;
    set.cond[c].prescale = 1 + static_cast<uint32_t>(draw(rng, 4));
    const unsigned first = static_cast<unsigned>(draw(rng, sources));
    const unsigned second = static_cast<unsigned>(draw(rng, sources));
    set.set_code(c, SGT_FLAG_PRESENCE(first), SGT_CODE_REQUIRE);
    switch (draw(rng, 3)) {
      case 0: set.set_code(c, SGT_FLAG_THRESH0(second), SGT_CODE_REQUIRE); break;
      case 1: set.set_code(c, SGT_FLAG_THRESH1(second), SGT_CODE_VETO); break;
      default: set.set_code(c, SGT_FLAG_MULT(0), SGT_CODE_REQUIRE); break;
    }
  }
  set.write_throttle = true;
  set.throttle.choke_enable = static_cast<uint16_t>((bench_.rng() & 0xFFF0u) | 0x3u);
  set.throttle.error_enable = static_cast<uint16_t>((bench_.rng() & 0xFFF0u) | 0x5u);

  // Specials need free slots, so the reference rate falls as SPACING grows.
  rates_.fill(0);
  rates_[0] = std::clamp(0.3 / set.spacing, 0.003, 0.05);
  for (int s = 1; s < sources; ++s) rates_[s] = 0.02 + 0.04 * std::uniform_real_distribution<double>(0, 1)(rng);

  bench_.reset();
  bench_.throttle_checks = true;
  bench_.configure(set);
  bench_.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s = 0; s < sources; ++s) bench_.make_phy(s, phy_config(s, set, 0, rates_[s]));
  for (uint64_t& at : toggle_at_) at = 2000 + draw(rng, 6000);

  std::ostringstream text;
  text << sources << " sources (reference 0 at " << rates_[0] << " a cycle), L " << set.latency << ", SPACING "
       << set.spacing << ", " << conditions << " conditions with PRESCALE 1 to 4, choke/error enables "
       << hex(set.throttle.choke_enable) << "/" << hex(set.throttle.error_enable)
       << " with choke and error 0 to 3 toggling, preset " << hex(set.preset);
  bench_.stimulus = text.str();
}

// Choke and error inputs 0 to 3 are high for 300 to 1,800 cycles and low for 1,500 to 7,500. A spill stop may be
// planned for a cycle inside a run of register reads.
void StatsRandom::drive(Bench& b) {
  if (b.cycle == planned_stop_ && spill_) {
    b.spill_pulse(false, kStatsPulse);
    spill_ = false;
    ++spill_ends_;
  }
  if (hold_detectors_) return;
  for (int d = 0; d < 8; ++d) {
    if (b.cycle < toggle_at_[d]) continue;
    uint16_t& level = d < 4 ? b.choke_in : b.error_in;
    const uint16_t bit = static_cast<uint16_t>(1u << (d & 3));
    level ^= bit;
    toggle_at_[d] = b.cycle + ((level & bit) ? 300 + draw(b.rng, 1501) : 1500 + draw(b.rng, 6001));
  }
}

uint32_t StatsRandom::status() {
  const uint32_t value = bench_.read(SGT_STATUS);
  statuses_.push_back({bench_.cycle - 1, value});
  return value;
}

// Every counter of the live set or the bank, with STATUS before and after. With stop_after, the spill stop comes
// that many cycles into the reads.
size_t StatsRandom::read_image(bool bank, uint64_t stop_after) {
  ImageRead image;
  image.bank = bank;
  image.status_before = status();
  if (stop_after != 0) planned_stop_ = bench_.cycle + stop_after;
  for (uint32_t addr : counter_addresses()) {
    const uint32_t value = bench_.read(addr + (bank ? kBankOffset : 0));
    image.samples.push_back({addr, value, bench_.cycle - 1, -1, {}});
  }
  if (stop_after != 0 && spill_) bench_.fail(bench_.stimulus, "spill stop inside the reads", "none made");
  planned_stop_ = ~0ULL;
  image.status_after = status();
  images_.push_back(std::move(image));
  return images_.size() - 1;
}

void StatsRandom::spill_start() {
  bench_.spill_pulse(true, kStatsPulse);
  spill_ = true;
  bench_.run(kStatsPulse + 8);
  if (!(status() & SGT_STATUS_SPILL)) bench_.fail(bench_.stimulus, "STATUS spill active after a spill start", "clear");
}

void StatsRandom::spill_stop() {
  bench_.spill_pulse(false, kStatsPulse);
  spill_ = false;
  ++spill_ends_;
  bench_.run(kStatsPulse + 8);
  if (status() & SGT_STATUS_SPILL) bench_.fail(bench_.stimulus, "STATUS spill clear after a spill stop", "set");
}

void StatsRandom::quiet(uint64_t cycles) {
  bench_.set_rate(0, 0);
  bench_.run(cycles);
  for (int s = 0; s < kSources; ++s)
    if (bench_.phy[s]) bench_.phy[s]->config().rate = rates_[s];
}

// Traffic for about the given cycles with STATUS polls, image reads and quiet gaps at random points
void StatsRandom::random_reads(uint64_t cycles) {
  const uint64_t until = bench_.cycle + cycles;
  while (bench_.cycle < until) {
    const uint64_t step = 1 + draw(bench_.rng, std::min<uint64_t>(until - bench_.cycle, 1200));
    bench_.run(step);
    switch (draw(bench_.rng, 8)) {
      case 0: read_image(false); break;
      case 1:
        if (spill_ends_ > 0) read_image(true);
        break;
      case 2: quiet(200 + draw(bench_.rng, 1301)); break;
      default: status(); break;
    }
  }
}

// A quiet gap, reads, a new preset and a run start by the command or the input, then reads again
void StatsRandom::run_start() {
  hold_detectors_ = true;
  bench_.set_rate(0, 0);
  bench_.run(kRunStartQuiet + draw(bench_.rng, 601));
  if (draw(bench_.rng, 2)) read_image(false);
  if (draw(bench_.rng, 2)) read_image(true);
  status();
  set_.preset = (set_.preset + (uint64_t{1} << 28)) & kCoarseMask;
  bench_.set_preset(set_.preset);
  const size_t ended = bench_.runs_.size() - 1;
  if (draw(bench_.rng, 3) != 0)
    bench_.run_start_command(set_.preset);
  else
    bench_.run_start(set_.preset);
  spill_ = false;
  ++run_starts_;
  for (int s = 0; s < kSources; ++s)
    if (bench_.phy[s]) {
      bench_.phy_now[s] = bench_.now;
      bench_.phy[s]->resync();
    }
  status();
  run_start_banks_[ended] = read_image(true);
  if (draw(bench_.rng, 2)) read_image(false);
  for (int s = 0; s < kSources; ++s)
    if (bench_.phy[s]) bench_.phy[s]->config().rate = rates_[s];
  hold_detectors_ = false;
}

void StatsRandom::run() {
  configure();
  bench_.driver = [this](Bench& b) { drive(b); };
  bench_.run_start(set_.preset);
  bench_.start_sources();
  const uint64_t latency = set_.latency;
  const uint64_t end = bench_.cycle + kStatsCycles;
  std::ostringstream text;
  text << ", spills, run starts and reads at random cycles for " << kStatsCycles << " cycles";
  bench_.stimulus += text.str();
  status();
  while (bench_.cycle < end) {
    random_reads(100 + draw(bench_.rng, latency));
    spill_start();
    random_reads(latency / 8 + draw(bench_.rng, 2 * latency));

    // Spill stop alone, inside a read of the live set or of the bank, or after a quiet gap
    switch (draw(bench_.rng, 4)) {
      case 0: read_image(false, 1 + draw(bench_.rng, 1500)); break;
      case 1: read_image(spill_ends_ > 0, 1 + draw(bench_.rng, 1500)); break;
      case 2: quiet(100 + draw(bench_.rng, 600)); spill_stop(); break;
      default: spill_stop(); break;
    }
    if (draw(bench_.rng, 2)) read_image(true);
    if (draw(bench_.rng, 3) == 0) read_image(false);

    // Short spills, each ending before the bank of the one before can be ready
    if (draw(bench_.rng, 3) == 0) {
      const uint64_t spills = 2 + draw(bench_.rng, 3);
      for (uint64_t k = 0; k < spills; ++k) {
        bench_.run(50 + draw(bench_.rng, latency / 4));
        spill_start();
        bench_.run(latency / 8 + draw(bench_.rng, latency / 4));
        spill_stop();
      }
      if (draw(bench_.rng, 2)) read_image(true);
    }
    if (run_starts_ < kRunStartsMost && draw(bench_.rng, 5) == 0) run_start();
  }
  if (spill_) spill_stop();
  bench_.driver = nullptr;
  bench_.choke_in = 0;
  bench_.error_in = 0;
  bench_.drain();
  bench_.run(kReadyAllowance);
  read_image(true);
  read_image(false);

  // Records, strobes and the run checks of the bench, then every read against the model's sets
  bench_.check_before_runs();
  for (size_t r = 0; r < bench_.runs_.size(); ++r) {
    bench_.check_run(r, r + 1 == bench_.runs_.size(), false);
    if (bench_.skipped_ != 0)
      bench_.fail(bench_.stimulus + ", run " + std::to_string(r),
                  "a stimulus without skipped references, whose cycle the model does not place",
                  std::to_string(bench_.skipped_) + " skipped");
    expect_sets(r);
  }
  bench_.check_records();
  bench_.check_counters();
  bench_.check_source_counters();
  for (const auto& [ended, index] : run_start_banks_) {
    auto& captured = bench_.bank_images_;
    if (captured.size() <= ended) captured.resize(ended + 1);
    captured[ended].clear();
    for (const Sample& sample : images_[index].samples) captured[ended][sample.address] = sample.value;
    bench_.check_flush_bank(ended);
  }
  check_samples();
  check_flags();

  uint64_t exact = 0;
  uint64_t samples = 0;
  for (const ImageRead& image : images_)
    for (const Sample& sample : image.samples) {
      ++samples;
      exact += sample.allowed.size() == 1 && sample.allowed[0].first == sample.allowed[0].second;
    }
  bench_.figure("counter reads", static_cast<double>(samples), "> 0");
  bench_.figure("of those, with one exact expected value", static_cast<double>(exact), "most");
  bench_.figure("spill ends", static_cast<double>(spill_ends_), "> 0");
  bench_.figure("run starts", static_cast<double>(run_starts_), "none set");
  bench_.figure("banks replaced before they were ready", static_cast<double>(replaced_), "none set");
  bench_.figure("deaths with cause choke and error (model)", static_cast<double>(dead_throttle_), "> 0");
  bench_.pass();
}

// CHECKS

// The set a read in the given cycle sees
SetRef StatsRandom::set_at(uint64_t at, bool bank) const {
  SetRef ref;
  const auto& runs = bench_.runs_;
  size_t r = runs.size();
  for (size_t k = 0; k < runs.size(); ++k)
    if (runs[k].start_cycle <= at) r = k;
  if (r == runs.size()) return ref;
  const size_t epoch = runs[r].epochs.of_cycle(at);
  if (!bank) {
    ref.kind = SetRef::kLive;
    ref.run = r;
    ref.epoch = epoch;
  } else if (epoch > 0) {
    ref.kind = SetRef::kBank;
    ref.run = r;
    ref.epoch = epoch - 1;
  } else if (r > 0) {
    ref.kind = SetRef::kRunStartBank;
    ref.run = r - 1;
    ref.epoch = runs[r - 1].epochs.count() - 1;
  }
  return ref;
}

// Ready flag of a bank in a cycle from the model: 1 for a run-start bank and once every outcome of the epoch has
// come with the allowance, 0 while one is still to come, -1 between. A reference whose epoch is open may hold
// the flag, but is not known to.
int StatsRandom::ready_at(const SetRef& ref, uint64_t at) const {
  if (ref.kind == SetRef::kRunStartBank) return 1;
  if (ref.kind != SetRef::kBank) return -1;
  const Run& run = bench_.runs_[ref.run];
  const uint64_t end = run.epochs.end_cycle(ref.epoch);
  uint64_t last_low = end;
  uint64_t last_high = end;
  auto follow = [&](const Bench::OutcomeEntry& entry, uint64_t low, uint64_t high) {
    if (!entry.epochs.holds(ref.epoch)) return;
    if (entry.epochs.decided()) last_low = std::max(last_low, low);
    last_high = std::max(last_high, high);
  };
  for (const Bench::OutcomeEntry& entry : bench_.outcome_log_) {
    const bool final = entry.kind >= 2;
    follow(entry, final ? entry.outcome_cycle : entry.stage_low, final ? entry.outcome_latest : entry.stage_high);
  }
  // A candidate that met the run start stays pending up to it
  for (const Bench::OutcomeEntry& entry : bench_.tail_lost_log_) {
    follow(entry, entry.stage_low, entry.stage_high);
    if (entry.kind >= 2 && entry.cause != sched::kInhibit) follow(entry, run.end_cycle, run.end_cycle);
  }
  if (at <= end + kLatchAmbiguity || at + kSampleMargin < last_low) return 0;
  if (at > last_high + kReadyAllowance) return 1;
  return -1;
}

// Expected ranges of every read that may have seen a set of this run, and the ready flags of its banks. Runs are
// checked in order, so the outcome log is that of this run.
void StatsRandom::expect_sets(size_t index) {
  const Run& run = bench_.runs_[index];
  for (const Bench::OutcomeEntry& entry : bench_.outcome_log_)
    dead_throttle_ += entry.kind == 3 && (entry.cause == sched::kChoke || entry.cause == sched::kError);
  for (const Bench::OutcomeEntry& entry : bench_.outcome_log_)
    if (entry.undecided && entry.kind != 3)
      bench_.fail(bench_.stimulus + ", run " + std::to_string(index),
                  "a stimulus in which every reference before a run start reaches the condition stage",
                  "reference " + hex(entry.ref_time) + " left open at the run start");
  for (size_t j = 0; j + 1 < run.epochs.count(); ++j) {
    const uint64_t next = run.epochs.collection_end(j, run.end_cycle);
    replaced_ += next != ~0ULL && ready_at({SetRef::kBank, index, j}, next) != 1;
  }

  for (ImageRead& image : images_) {
    std::vector<SetRef> refs;
    for (const Sample& sample : image.samples)
      for (uint64_t at : {sample.cycle - kLatchAmbiguity, sample.cycle + kLatchAmbiguity}) {
        const SetRef ref = set_at(at, image.bank);
        if (ref.kind != SetRef::kNone && ref.run == index && std::find(refs.begin(), refs.end(), ref) == refs.end()) refs.push_back(ref);
      }
    for (const SetRef& ref : refs) set_ranges(ref, image);
    if (!image.bank) continue;
    for (Sample& sample : image.samples) {
      const SetRef before = set_at(sample.cycle - kLatchAmbiguity, true);
      const SetRef after = set_at(sample.cycle + kLatchAmbiguity, true);
      if (before == after && std::find(refs.begin(), refs.end(), after) != refs.end())
        sample.ready = ready_at(after, sample.cycle);
    }
  }
  for (StatusRead& read : statuses_) {
    const SetRef before = set_at(read.cycle - kLatchAmbiguity, true);
    const SetRef after = set_at(read.cycle + kLatchAmbiguity, true);
    if (!(before == after) || after.kind == SetRef::kNone || after.run != index) continue;
    read.ready = ready_at(after, read.cycle);
  }
}

// Ranges of the samples that may have seen the set. An event counts in a sample whose cycle comes more than the
// margin after it, and may count in one up to the margin before it.
void StatsRandom::set_ranges(const SetRef& ref, ImageRead& image) {
  const Run& run = bench_.runs_[ref.run];
  const auto& epochs = run.epochs;
  const uint64_t run_end = ref.run + 1 < bench_.runs_.size() ? bench_.runs_[ref.run + 1].start_cycle : ~0ULL;
  const bool whole = ref.kind == SetRef::kRunStartBank;  // every event of the set has come

  std::map<uint32_t, size_t> position;
  std::vector<uint64_t> low(image.samples.size(), 0);
  std::vector<uint64_t> high(image.samples.size(), 0);
  std::vector<bool> seen(image.samples.size(), false);
  for (size_t i = 0; i < image.samples.size(); ++i) {
    const Sample& sample = image.samples[i];
    for (uint64_t at : {sample.cycle - kLatchAmbiguity, sample.cycle + kLatchAmbiguity})
      if (set_at(at, image.bank) == ref) seen[i] = true;
    position[sample.address] = i;
  }
  auto add = [&](uint32_t address, uint64_t first, uint64_t last, bool certain, uint64_t count = 1) {
    auto found = position.find(address);
    if (found == position.end()) return;
    const uint64_t at = image.samples[found->second].cycle;
    if (certain && (whole || last + kCountLag < at)) low[found->second] += count;
    if (whole || first < at + kSampleMargin) high[found->second] += count;
  };

  // Cycle window of the events counted by cycle
  const uint64_t from = ref.epoch == 0 ? run.start_cycle : epochs.end_cycle(ref.epoch - 1);
  const uint64_t to = ref.kind == SetRef::kBank ? epochs.end_cycle(ref.epoch) : run_end;
  auto inside = [&](uint64_t at) { return at >= from && at < to; };

  // Outcomes by the epoch of the reference, of which one whose epoch is open may count. An entry logged at the
  // run start is a candidate that met it: a certain flush counts there, and an open one may have died at
  // admission before it.
  auto outcome = [&](const Bench::OutcomeEntry& entry, bool final_counted) {
    if (!entry.epochs.holds(ref.epoch)) return;
    const bool member = entry.epochs.decided();
    const bool tail = run.end_cycle != ~0ULL && entry.outcome_cycle == run.end_cycle;
    uint64_t final_low = entry.outcome_cycle;
    uint64_t final_high = entry.outcome_latest;
    uint16_t causes = entry.kind == 3 && entry.cause >= 0 ? static_cast<uint16_t>(1u << entry.cause) : 0;
    if (entry.open_causes != 0) causes = entry.open_causes;
    if (entry.kind == 3 && entry.cause == sched::kInhibit) {
      final_low = entry.stage_low;
      final_high = entry.stage_high;
    } else if (tail && entry.kind == 3 && entry.cause != sched::kFlush) {
      final_low = entry.stage_low;
      final_high = entry.undecided ? run.end_cycle : entry.stage_high;
      if (entry.undecided) causes |= static_cast<uint16_t>(1u << sched::kLate);
    } else if (tail && entry.kind == 3 && entry.undecided) {
      final_low = entry.stage_low;
      causes |= static_cast<uint16_t>((1u << sched::kSpacing) | (1u << sched::kEmulator) | (1u << sched::kFull));
    }
    const bool open = (causes & (causes - 1)) != 0;
    final_counted = final_counted || (entry.kind == 3 && entry.cause == sched::kInhibit);

    add(SGT_REFERENCES, entry.stage_low, entry.stage_high, member);
    if (entry.kind == 0) add(SGT_NOMATCH, entry.stage_low, entry.stage_high, member);
    if (entry.kind == 1) add(SGT_PRESCALED, entry.stage_low, entry.stage_high, member);
    if (final_counted && entry.kind == 2) add(SGT_ACCEPTED, final_low, final_high, member);
    if (final_counted && entry.kind == 3)
      for (int k = 0; k < sched::kNumCauses; ++k)
        if ((causes >> k) & 1u) add(SGT_DEAD(k), final_low, final_high, member && !open);
    for (int c = 0; c < kConditions; ++c) {
      if (!((entry.matched >> c) & 1u)) continue;
      add(SGT_COND_RAW(c), entry.stage_low, entry.stage_high, member);
      if (!((entry.accepted >> c) & 1u)) {
        add(SGT_COND_PRESCALED(c), entry.stage_low, entry.stage_high, member);
      } else if (!final_counted) {
        continue;
      } else if (entry.kind == 2) {
        add(SGT_COND_ACCEPTED(c), final_low, final_high, member);
      } else {
        for (int k = 0; k < sched::kNumCauses; ++k)
          if ((causes >> k) & 1u) add(SGT_COND_DEAD(c, k), final_low, final_high, member && !open);
      }
    }
  };
  for (const Bench::OutcomeEntry& entry : bench_.outcome_log_) outcome(entry, true);
  for (const Bench::OutcomeEntry& entry : bench_.tail_lost_log_) outcome(entry, false);

  // Strobes, specials and records
  for (const StrobeSeen& strobe : bench_.strobes_) {
    if (strobe.run != ref.run || !inside(strobe.cycle)) continue;
    add(SGT_STROBES, strobe.cycle, strobe.cycle, true);
    if (strobe.type != sched::kTypePhysics && strobe.type != 0)
      add(SGT_SPECIAL_SENT(strobe.type), strobe.cycle, strobe.cycle, true);
  }
  for (uint64_t at : bench_.record_end_cycle_)
    if (at >= run.start_cycle && inside(at)) add(SGT_RECORDS, at, at, true);

  for (const Merge& merge : special_merges(ref.run))
    if (inside(merge.cycle)) add(SGT_SPECIAL_MERGED(merge.type), merge.cycle, merge.cycle, merge.certain);

  // Link events, late declarations and rejoins
  const LinkErr codes[] = {LinkErr::Crc, LinkErr::Malformed, LinkErr::Order, LinkErr::Range,
                           LinkErr::Overflow, LinkErr::Sequence, LinkErr::Down};
  const unsigned counters[] = {SGT_SRC_CRC, SGT_SRC_MALFORMED, SGT_SRC_ORDER, SGT_SRC_RANGE,
                               SGT_SRC_OVERFLOW, SGT_SRC_SEQUENCE, SGT_SRC_LINK_DOWN};
  for (int s = 0; s < kSources; ++s) {
    for (const auto& commit : bench_.front_[s]->commits)
      if (inside(commit.cycle))
        add(SGT_SRC_COUNTER(s, SGT_SRC_PRIMITIVES), commit.cycle, commit.cycle, true, commit.prims);
    for (const auto& error : bench_.front_[s]->errors)
      if (inside(error.cycle))
        for (int k = 0; k < 7; ++k)
          if (error.code == codes[k]) add(SGT_SRC_COUNTER(s, counters[k]), error.cycle, error.cycle, true);
    for (const auto& episode : run.decision.late_episodes(s)) {
      if (inside(episode.declared_cycle))
        add(SGT_SRC_COUNTER(s, SGT_SRC_LATE), episode.declared_cycle, episode.declared_cycle, true);
      if (episode.rejoined && inside(episode.rejoin_cycle))
        add(SGT_SRC_COUNTER(s, SGT_SRC_REJOIN), episode.rejoin_cycle, episode.rejoin_cycle, true);
    }
    if (s == set_.ref_source) continue;
    const Bench::DiscardRange range = bench_.late_discards(ref.run, s, from, to);
    if (range.uncertain != 0 || range.high != 0)
      bench_.fail(bench_.stimulus + ", source " + std::to_string(s),
                  "a stimulus without discards in late periods, whose cycles the reads do not place",
                  std::to_string(range.high + range.uncertain) + " discards");
  }

  // The live set is stable across the reads when no outcome of its epoch is in flight over them
  if (ref.kind == SetRef::kLive && !image.samples.empty()) {
    const uint64_t first = image.samples.front().cycle;
    const uint64_t last = image.samples.back().cycle;
    bool stable = set_at(first - kLatchAmbiguity, false) == ref && set_at(last + kLatchAmbiguity, false) == ref;
    for (const Bench::OutcomeEntry& entry : bench_.outcome_log_) {
      if (!entry.epochs.holds(ref.epoch)) continue;
      const uint64_t done = entry.kind >= 2 ? std::max(entry.outcome_latest, entry.stage_high) : entry.stage_high;
      if (!(done + kCountLag < first || entry.stage_low > last + kSampleMargin)) stable = false;
    }
    for (const Bench::OutcomeEntry& entry : bench_.tail_lost_log_)
      if (entry.epochs.holds(ref.epoch)) stable = false;
    image.stable_live = stable;
  }

  for (size_t i = 0; i < image.samples.size(); ++i)
    if (seen[i]) image.samples[i].allowed.push_back({low[i], std::min(high[i], sgt_model::stats::kCounterMax)});
}

// Requests merged into a pending request of their type, from the inputs and the placements seen. A choke or
// error announcement that the state withdraws before it goes out counts as merged under its type, and so does a
// spill change while one of its type waits. A placement near the merge leaves it open.
std::vector<StatsRandom::Merge> StatsRandom::special_merges(size_t index) const {
  constexpr uint64_t kNear = 3;
  const Run& run = bench_.runs_[index];
  const uint64_t end = std::min<uint64_t>(index + 1 < bench_.runs_.size() ? bench_.runs_[index + 1].start_cycle
                                                                          : bench_.cycle,
                                          bench_.cycle);
  std::map<unsigned, std::vector<uint64_t>> placed;
  for (const StrobeSeen& strobe : bench_.strobes_)
    if (strobe.run == index && strobe.cycle >= run.start_cycle) placed[strobe.type].push_back(strobe.cycle - 1);
  auto placed_near = [&](unsigned type, uint64_t at) {
    for (uint64_t cycle : placed[type])
      if (cycle + kNear >= at && cycle <= at + kNear) return true;
    return false;
  };
  auto placed_between = [&](unsigned type, uint64_t from, uint64_t to) {
    for (uint64_t cycle : placed[type])
      if (cycle >= from && cycle < to) return true;
    return false;
  };
  std::vector<Merge> merges;

  // Announcements follow the state one cycle after the release checks see it
  for (int kind = 0; kind < 2; ++kind) {
    const unsigned on = kind == 0 ? special::kChokeOn : special::kErrorOn;
    const unsigned off = kind == 0 ? special::kChokeOff : special::kErrorOff;
    const auto& trace = kind == 0 ? bench_.choke_trace : bench_.error_trace;
    auto actual = [&](uint64_t at) {
      const ThrottleSettings& t = run.throttle_at(at);
      return throttle::any_enabled(bench_.seen(trace, at), kind == 0 ? t.choke_enable : t.error_enable);
    };
    bool announced = false;
    bool follow = actual(run.start_cycle - 1);
    std::vector<uint64_t> placements;
    for (unsigned type : {on, off})
      for (uint64_t cycle : placed[type]) placements.push_back(cycle);
    std::sort(placements.begin(), placements.end());
    size_t next = 0;
    for (uint64_t at = run.start_cycle; at < end; ++at) {
      while (next < placements.size() && placements[next] < at) {
        announced = std::binary_search(placed[on].begin(), placed[on].end(), placements[next]);
        ++next;
      }
      const bool now_follow = actual(at - 1);
      if (now_follow != follow && now_follow == announced) {
        const unsigned withdrawn = follow ? on : off;
        merges.push_back({withdrawn, at, !placed_near(withdrawn, at)});
      }
      follow = now_follow;
    }
  }

  // Spill changes, seen 3 cycles after the input edge, pending from the next cycle until placed
  bool active = false;
  std::array<uint64_t, 2> last_request{~0ULL, ~0ULL};
  for (uint64_t edge = run.start_cycle > kSpillSeen ? run.start_cycle - kSpillSeen : 1; edge + kSpillSeen < end; ++edge) {
    if (edge >= bench_.spill_start_trace.size()) break;
    const bool start = bench_.spill_start_trace[edge] && !bench_.spill_start_trace[edge - 1];
    const bool stop = bench_.spill_stop_trace[edge] && !bench_.spill_stop_trace[edge - 1];
    const uint64_t at = edge + kSpillSeen;
    if (at < run.start_cycle) continue;
    int which = -1;
    if (start && !active) which = 0;
    if (stop && active) which = 1;
    if (which < 0) continue;
    active = which == 0;
    const unsigned type = which == 0 ? special::kSpillStart : special::kSpillStop;
    uint64_t& previous = last_request[which];
    if (previous != ~0ULL && !placed_between(type, previous + 1, at + 1))
      merges.push_back({type, at, !placed_near(type, at)});
    if (previous == ~0ULL || placed_between(type, previous + 1, at + 1)) previous = at;
  }
  return merges;
}

std::string StatsRandom::describe(const ImageRead& image) const {
  const uint64_t first = image.samples.empty() ? 0 : image.samples.front().cycle;
  const uint64_t last = image.samples.empty() ? 0 : image.samples.back().cycle;
  return std::string(image.bank ? "bank" : "live counters") + " read in cycles " + std::to_string(first) + " to " +
         std::to_string(last) + " (STATUS " + hex(image.status_before) + " before, " + hex(image.status_after) +
         " after)";
}

void StatsRandom::expect_identity(const ImageRead& image, const std::string& what) {
  std::map<uint32_t, uint64_t> value;
  for (const Sample& sample : image.samples) value[sample.address] = sample.value;
  uint64_t outcomes = value[SGT_NOMATCH] + value[SGT_PRESCALED] + value[SGT_ACCEPTED];
  for (int k = 0; k < sched::kNumCauses; ++k) outcomes += value[SGT_DEAD(k)];
  if (outcomes != value[SGT_REFERENCES])
    bench_.fail(bench_.stimulus + ", " + what + ", " + describe(image),
                "references = no match + prescaled + accepted + dead",
                "references " + std::to_string(value[SGT_REFERENCES]) + ", sum " + std::to_string(outcomes));
  for (int c = 0; c < kConditions; ++c) {
    uint64_t sum = value[SGT_COND_PRESCALED(c)] + value[SGT_COND_ACCEPTED(c)];
    for (int k = 0; k < sched::kNumCauses; ++k) sum += value[SGT_COND_DEAD(c, k)];
    if (sum != value[SGT_COND_RAW(c)])
      bench_.fail(bench_.stimulus + ", " + what + ", " + describe(image) + ", condition " + std::to_string(c),
                  "raw = prescaled + accepted + dead",
                  "raw " + std::to_string(value[SGT_COND_RAW(c)]) + ", sum " + std::to_string(sum));
  }
}

// Every sample within the range of a set it may have seen, and the identity in every bank read while ready and
// every live set read while the model has nothing of it in flight
void StatsRandom::check_samples() {
  uint64_t identities = 0;
  for (const ImageRead& image : images_) {
    std::string expected_text;
    std::string observed_text;
    int mismatches = 0;
    for (const Sample& sample : image.samples) {
      if (sample.allowed.empty())
        bench_.fail(bench_.stimulus + ", " + describe(image),
                    sgt_model::stats::counter_name(sample.address) + " in cycle " + std::to_string(sample.cycle) +
                        " read from a set the model follows",
                    "the bank of the first run start, which holds counts from before the run");
      bool good = false;
      std::string range;
      for (const auto& allowed : sample.allowed) {
        good = good || (sample.value >= allowed.first && sample.value <= allowed.second);
        range += std::string(range.empty() ? "" : " or ") + std::to_string(allowed.first) +
                 (allowed.first != allowed.second ? " to " + std::to_string(allowed.second) : "");
      }
      if (good) continue;
      if (mismatches++ >= 8) continue;
      const std::string name = sgt_model::stats::counter_name(sample.address) + " (" + hex(sample.address) +
                               ") in cycle " + std::to_string(sample.cycle);
      expected_text += (expected_text.empty() ? "" : "; ") + name + " = " + range;
      observed_text += (observed_text.empty() ? "" : "; ") + name + " = " + std::to_string(sample.value);
    }
    if (mismatches > 0)
      bench_.fail(bench_.stimulus + ", " + describe(image) + ", " + std::to_string(mismatches) +
                      " counters differ, the first 8 listed",
                  expected_text, observed_text);

    const bool one_set = !image.samples.empty() &&
                         set_at(image.samples.front().cycle - kLatchAmbiguity, image.bank) ==
                             set_at(image.samples.back().cycle + kLatchAmbiguity, image.bank);
    const bool ready = (image.status_before & SGT_STATUS_BANK_READY) && (image.status_after & SGT_STATUS_BANK_READY);
    if (image.bank && one_set && ready) {
      expect_identity(image, "bank read while ready");
      ++identities;
    } else if (!image.bank && image.stable_live) {
      expect_identity(image, "live set with no outcome in flight");
      ++identities;
    }
  }
  bench_.figure("images checked for the identity", static_cast<double>(identities), "> 0");
  if (identities == 0) bench_.fail(bench_.stimulus, "a bank or live image with the identity checked", "none");
}

// STATUS[3] against the model, and STATUS[4] against the latches and the bank reads. A bank read whose ready
// flag the model leaves open may or may not count as read, so the flags follow every possible state.
void StatsRandom::check_flags() {
  struct Event {
    uint64_t cycle;
    int kind;  // 0 latch, 1 bank read, 2 STATUS read
    int ready;
    uint32_t value;
  };
  std::vector<Event> events;
  for (size_t r = 0; r < bench_.runs_.size(); ++r) {
    const Run& run = bench_.runs_[r];
    events.push_back({run.start_cycle - 1, 0, 0, 0});
    for (size_t j = 0; j + 1 < run.epochs.count(); ++j) events.push_back({run.epochs.end_cycle(j), 0, 0, 0});
  }
  uint64_t checked = 0;
  for (const StatusRead& read : statuses_) {
    events.push_back({read.cycle, 2, read.ready, read.value});
    if (read.ready < 0) continue;
    ++checked;
    if (((read.value & SGT_STATUS_BANK_READY) != 0) != (read.ready == 1))
      bench_.fail(bench_.stimulus + ", STATUS read in cycle " + std::to_string(read.cycle),
                  std::string("bank ready ") + (read.ready ? "set" : "clear") + " (STATUS[3])",
                  "STATUS " + hex(read.value));
  }
  bench_.figure("STATUS reads with the ready flag decided by the model", static_cast<double>(checked), "> 0");

  for (const ImageRead& image : images_)
    if (image.bank)
      for (const Sample& sample : image.samples) events.push_back({sample.cycle, 1, sample.ready, 0});
  std::stable_sort(events.begin(), events.end(), [](const Event& a, const Event& b) { return a.cycle < b.cycle; });

  // Possible states as a mask over (read, overwritten), bit 2 x read + overwritten
  unsigned states = 1u;  // neither
  bool latched = false;
  for (const Event& event : events) {
    unsigned next = 0;
    if (event.kind == 0) {
      for (unsigned state = 0; state < 4; ++state) {
        if (!((states >> state) & 1u)) continue;
        const bool read = state & 2u;
        const bool overwritten = (state & 1u) || (latched && !read);
        next |= 1u << (overwritten ? 1u : 0u);
      }
      latched = true;
      states = next;
    } else if (event.kind == 1) {
      const int ready = event.ready;
      if (ready == 0) continue;
      if (ready == 1) {
        states = 1u << 2;
        continue;
      }
      states |= 1u << 2;
    } else {
      const bool overwritten = (event.value & SGT_STATUS_BANK_OVERWRITE) != 0;
      unsigned match = 0;
      for (unsigned state = 0; state < 4; ++state)
        if (((states >> state) & 1u) && ((state & 1u) != 0) == overwritten) match |= 1u << state;
      if (match == 0)
        bench_.fail(bench_.stimulus + ", STATUS read in cycle " + std::to_string(event.cycle),
                    std::string("bank overwritten before read (STATUS[4]) ") + (overwritten ? "clear" : "set") +
                        " after the latches and bank reads before it",
                    "STATUS " + hex(event.value));
      states = match;
    }
  }
}

// COUNTER LATENCY

// A read whose access phase starts in cycle a shows an event of port cycle e exactly when e <= a - k, with k
// of the event's family as the interface gives it.
constexpr int64_t kLinkShows = 4;      // link counters of a source, from the word that decides the frame
constexpr int64_t kLateShows = 1;      // late declarations and rejoins, from the cycle the interface decides them
constexpr int64_t kStageShows = 0;     // references and condition-stage counts, from the condition-stage outcome
constexpr int64_t kReportShows = 0;    // deaths at admission, from their reports
constexpr int64_t kReleaseShows = -1;  // accepted, from the strobe
constexpr int64_t kStrobeShows = 0;    // strobes and specials sent, from strobe_o
constexpr int64_t kRecordShows = 1;    // records, from the last beat
constexpr int64_t kLatchShows = 3;     // the bank of a spill end, from the spill stop edge
constexpr uint64_t kStageAfterTrailer = kCarryLead + kStartToAdmit - 1;  // a reference its own frame covers
constexpr uint32_t kProbeLatency = 400;
constexpr uint32_t kFirstLateTimeout = 192;
constexpr uint32_t kSecondLateTimeout = 197;
constexpr uint64_t kRejoinAfterTrailer = 9;  // the first frame after the declaration meets the rule
constexpr uint64_t kSilentLead = 40;         // watermark lead of sources 1 and 2
constexpr uint64_t kSilentCycles = 600;      // silence of source 1 at the end
constexpr uint64_t kSilentStagger = 40;      // more for source 2, so that the rejoins are apart
constexpr uint64_t kFrameWords = 4;          // a heartbeat frame
constexpr uint64_t kReferenceFrameWords = kFrameWords + 2;  // with one primitive
constexpr uint64_t kProbeGap = 60;      // idle cycles after the last record of an occurrence
constexpr uint64_t kSpecialWait = 100;  // cycles from a spill edge by which its special has gone out
constexpr uint64_t kChokeCycles = 20;   // choke 0 high from the cycle it is seen in S - 1
constexpr uint64_t kCloseLead = 3;      // a second reference this many cycles after the first, inside SPACING
constexpr uint64_t kReportAfterTrailer = kStageAfterTrailer + 2;  // a death at admission with nothing before it

class CounterLatency {
 public:
  explicit CounterLatency(Bench& bench) : bench_(bench) {}
  void run();

 private:
  enum Family { kLink, kLate, kStage, kReport, kRelease, kStrobe, kRecord, kSpecial, kBank, kFamilies };
  enum Reads { kFirstReads, kSecondReads, kThirdReads };
  struct Read {
    Family family;
    uint32_t address;
    uint64_t access;  // first cycle of the access phase
    uint64_t target;  // port cycle of the event the read is placed at
    int early;        // 0 when placed to see the event, 1 when placed one cycle before that
    uint32_t value;
  };
  struct Event {
    uint64_t cycle;
    uint32_t weight;
  };

  Bench& bench_;
  std::vector<Read> reads_;
  std::vector<uint64_t> spill_stops_;  // first cycle of each spill stop pulse
  std::vector<uint64_t> drops_;        // slots of the triggers dropped by choke
  std::vector<uint64_t> reports_;      // report cycles of the spacing deaths
  uint64_t choke_from_ = ~0ULL;        // choke 0 high in [choke_from_, choke_until_)
  uint64_t choke_until_ = 0;
  uint64_t record_after_strobe_ = 0;
  uint64_t special_after_start_ = 0;
  // Frames of links 0 to 2 as seen on their pins, each trailer weighted by the primitives of its frame
  struct Link {
    bool in_frame = false;
    bool after_heartbeat = false;
    uint32_t words = 0;
    uint64_t watermark = 0;
    uint64_t header = 0;  // cycle of the last header
    std::vector<Event> trailers;
    std::vector<uint64_t> watermarks;  // of each frame, from its heartbeat
  };
  std::array<Link, 3> links_;
  std::array<uint64_t, 3> declared_{};     // cycle in which the late condition first holds
  std::array<uint64_t, 3> silent_from_{};  // a cycle after the last frame before the silence

  static int64_t shows(Family family);
  static const char* name(Family family);
  void watch_links();
  std::vector<Event> reference_frames() const;
  void read_at(Family family, uint32_t address, uint64_t target, int early);
  uint64_t next_trailer();
  void settle(uint64_t after);
  void physics(Reads reads, int early);
  void dropped(int early);
  void spaced(int early);
  void spill_start(int early);
  void spill_stop(int early);
  std::vector<Event> events(Family family, uint32_t address) const;
  void check() const;
};

int64_t CounterLatency::shows(Family family) {
  switch (family) {
    case kLink: return kLinkShows;
    case kLate: return kLateShows;
    case kStage: return kStageShows;
    case kReport: return kReportShows;
    case kRelease: return kReleaseShows;
    case kRecord: return kRecordShows;
    case kBank: return kLatchShows;
    default: return kStrobeShows;
  }
}

const char* CounterLatency::name(Family family) {
  static const char* const names[] = {"link",   "late",   "condition-stage", "admission death", "release",
                                      "strobe", "record", "special",         "bank"};
  return names[family];
}

// The driver sees the link pins of the cycle before, so a trailer found in cycle x was on the link in x - 1.
void CounterLatency::watch_links() {
  const Vtb& top = *bench_.top;
  for (size_t s = 0; s < links_.size(); ++s) {
    Link& link = links_[s];
    if (!((top.link_valid_i >> s) & 1u)) continue;
    const bool ctrl = ((top.link_ctrl_i >> s) & 1u) != 0;
    const uint32_t data = top.link_data_i[s];
    const uint32_t kind = data >> 28;
    // The trailer holds the CRC, so any control word after the heartbeat is the trailer.
    if (link.in_frame && ctrl && link.after_heartbeat) {
      link.trailers.push_back({bench_.cycle - 1, link.words / 2});
      link.watermarks.push_back(link.watermark);
      link.in_frame = false;
    } else if (ctrl && kind == 0x1) {
      link.in_frame = true;
      link.after_heartbeat = false;
      link.words = 0;
      link.header = bench_.cycle - 1;
    } else if (link.in_frame && ctrl && kind == 0x2) {
      link.after_heartbeat = true;
      link.watermark = static_cast<uint64_t>(data & 0xFFFFu) << 32;
    } else if (link.in_frame && link.after_heartbeat) {
      link.watermark |= data;
    } else if (link.in_frame) {
      ++link.words;
    }
  }
}

std::vector<CounterLatency::Event> CounterLatency::reference_frames() const {
  std::vector<Event> list;
  for (const Event& trailer : links_[0].trailers)
    if (trailer.weight != 0) list.push_back(trailer);
  return list;
}

// One read with its access phase from cycle target + k - early
void CounterLatency::read_at(Family family, uint32_t address, uint64_t target, int early) {
  const uint64_t access = static_cast<uint64_t>(static_cast<int64_t>(target) + shows(family) - early);
  if (bench_.cycle + 1 > access)
    bench_.fail(bench_.stimulus, std::string("a ") + name(family) + " read of " + hex(address) +
                                     " with its access phase from cycle " + std::to_string(access),
                "cycle " + std::to_string(bench_.cycle) + " already reached");
  bench_.run(access - 1 - bench_.cycle);
  const uint32_t value = bench_.read(address);
  if (bench_.cycle - 1 != access + 2)
    bench_.fail(bench_.stimulus + ", read of " + hex(address), "PREADY in cycle " + std::to_string(access + 2),
                "cycle " + std::to_string(bench_.cycle - 1));
  reads_.push_back({family, address, access, target, early, value});
}

// Cycle of the trailer of the next frame with a primitive on the reference link, from its first primitive word,
// so that a read can be placed from the cycle after that word. The check finds the trailer there.
uint64_t CounterLatency::next_trailer() {
  const Link& link = links_[0];
  const uint64_t limit = bench_.cycle + 400;
  while (!(link.in_frame && link.words != 0) && bench_.cycle < limit) bench_.run(1);
  if (!(link.in_frame && link.words != 0))
    bench_.fail(bench_.stimulus, "a frame with the reference within 400 cycles", "none");
  return link.header + kReferenceFrameWords - 1;
}

// Until a cycle has passed, every strobe has its record and the stream has been idle for a while
void CounterLatency::settle(uint64_t after) {
  if (bench_.cycle <= after) bench_.run(after + 1 - bench_.cycle);
  const uint64_t limit = bench_.cycle + 1000;
  while (bench_.cycle < limit && (bench_.records_.size() < bench_.strobes_.size() || bench_.top->m_axis_tvalid_o))
    bench_.run(1);
  if (bench_.records_.size() < bench_.strobes_.size())
    bench_.fail(bench_.stimulus, "a record for every strobe",
                std::to_string(bench_.records_.size()) + " records of " + std::to_string(bench_.strobes_.size()) +
                    " strobes");
  bench_.run(kProbeGap);
}

// One reference alone, read around its frame, its condition-stage outcome, its strobe and its record
void CounterLatency::physics(Reads reads, int early) {
  const uint64_t slot = directed_reference(bench_, 100, kProbeLatency);
  const uint64_t trailer = next_trailer();
  const uint64_t stage = trailer + kStageAfterTrailer;
  switch (reads) {
    case kFirstReads:
      read_at(kLink, SGT_SRC_COUNTER(0, SGT_SRC_PRIMITIVES), trailer, early);
      read_at(kStage, SGT_REFERENCES, stage, early);
      read_at(kStrobe, SGT_STROBES, slot, early);
      read_at(kRecord, SGT_RECORDS, slot + record_after_strobe_, early);
      break;
    case kSecondReads:
      read_at(kStage, SGT_COND_RAW(0), stage, early);
      read_at(kRelease, SGT_ACCEPTED, slot, early);
      break;
    case kThirdReads:
      read_at(kRelease, SGT_COND_ACCEPTED(0), slot, early);
      break;
  }
  settle(slot);
}

// One reference alone whose release sees choke 0, read at its slot
void CounterLatency::dropped(int early) {
  const uint64_t slot = directed_reference(bench_, 100, kProbeLatency);
  drops_.push_back(slot);
  choke_from_ = slot - 1 - throttle::kSyncCycles;
  choke_until_ = choke_from_ + kChokeCycles;
  next_trailer();
  read_at(kRelease, SGT_DEAD(SGT_CAUSE_CHOKE), slot, early);
  settle(choke_until_ + kSpecialWait);
}

// Two references closer than SPACING, each in its own frame, so that the second dies of spacing at its
// admission and is reported in the next cycle. The read is placed at that report.
void CounterLatency::spaced(int early) {
  const uint64_t slot = directed_reference(bench_, 100, kProbeLatency);
  directed_reference(bench_, 100 + kCloseLead, kProbeLatency);
  next_trailer();
  const uint64_t first_header = links_[0].header;
  const uint64_t limit = bench_.cycle + 100;
  while (links_[0].header == first_header && bench_.cycle < limit) bench_.run(1);
  const uint64_t trailer = next_trailer();
  reports_.push_back(trailer + kReportAfterTrailer);
  read_at(kReport, SGT_DEAD(SGT_CAUSE_SPACING), reports_.back(), early);
  settle(slot);
}

void CounterLatency::spill_start(int early) {
  const uint64_t edge = bench_.cycle;
  bench_.spill_pulse(true);
  read_at(kSpecial, SGT_SPECIAL_SENT(SGT_TYPE_SPILL_START), edge + special_after_start_, early);
  settle(edge + kSpecialWait);
}

void CounterLatency::spill_stop(int early) {
  const uint64_t edge = bench_.cycle;
  spill_stops_.push_back(edge);
  bench_.spill_pulse(false);
  read_at(kBank, SGT_BANK(SGT_STROBES), edge, early);
  settle(edge + kSpecialWait);
}

// Events of a counter by port cycle, from the stimulus and the outputs
std::vector<CounterLatency::Event> CounterLatency::events(Family family, uint32_t address) const {
  const Run& run = bench_.runs_.back();
  std::vector<Event> list;
  switch (family) {
    case kLink: return reference_frames();
    case kLate: {
      const uint32_t stride = SGT_SRC_COUNTER(1, 0) - SGT_SRC_COUNTER(0, 0);
      const uint32_t source = (address - SGT_SRC_COUNTER(0, 0)) / stride;
      if (source >= links_.size() || silent_from_[source] == 0) break;
      if (address == SGT_SRC_COUNTER(source, SGT_SRC_LATE)) {
        list.push_back({declared_[source], 1});
        break;
      }
      for (const Event& trailer : links_[source].trailers)
        if (trailer.cycle > silent_from_[source]) {
          list.push_back({trailer.cycle + kRejoinAfterTrailer, 1});
          break;
        }
      break;
    }
    case kReport:
      for (uint64_t report : reports_) list.push_back({report, 1});
      break;
    case kStage:
      for (const Event& trailer : reference_frames())
        list.push_back({trailer.cycle + kStageAfterTrailer, trailer.weight});
      break;
    case kRelease:
      if (address == SGT_DEAD(SGT_CAUSE_CHOKE)) {
        for (uint64_t slot : drops_) list.push_back({slot, 1});
        break;
      }
      [[fallthrough]];
    case kStrobe:
    case kBank:
    case kSpecial:
      for (const StrobeSeen& strobe : bench_.strobes_) {
        const bool counted = family == kRelease ? strobe.type == SGT_TYPE_PHYSICS :
                             family == kSpecial ? strobe.type == SGT_TYPE_SPILL_START : true;
        if (counted) list.push_back({strobe.cycle, 1});
      }
      break;
    case kRecord:
      for (uint64_t end : bench_.record_end_cycle_) list.push_back({end, 1});
      break;
    default: break;
  }
  return list;
}

// Each read against the events of its counter in the set it reads, up to cycle a - k. The read sees the sets
// latched at the spill stop edges up to cycle a - k of the bank, each counting from its spill end on, which
// comes kSpillSeen cycles after its edge.
void CounterLatency::check() const {
  const Run& run = bench_.runs_.back();
  std::array<unsigned, kFamilies> placed{};
  for (const Read& read : reads_) {
    const std::vector<Event> list = events(read.family == kBank ? kStrobe : read.family, read.address);
    const int64_t k = shows(read.family);
    std::vector<uint64_t> starts = {run.start_cycle};
    for (uint64_t edge : spill_stops_)
      if (static_cast<int64_t>(edge) <= static_cast<int64_t>(read.access) - kLatchShows)
        starts.push_back(edge + kSpillSeen);
    uint64_t from = starts.back();
    uint64_t until = ~0ULL;
    if ((read.address & SGT_BANK_OFFSET) != 0) {
      until = starts.back();
      from = starts.size() > 1 ? starts[starts.size() - 2] : 0;
    }
    const int64_t shown = static_cast<int64_t>(read.access) - (read.family == kBank ? kStrobeShows : k);
    uint64_t expected = 0;
    bool target_seen = read.family == kBank;
    for (const Event& event : list) {
      target_seen = target_seen || event.cycle == read.target;
      if (event.cycle >= from && event.cycle < until && static_cast<int64_t>(event.cycle) <= shown)
        expected += event.weight;
    }
    std::ostringstream where;
    where << bench_.stimulus << ", " << name(read.family) << " read of " << hex(read.address)
          << " with its access phase in cycles " << read.access << " to " << read.access + 2 << ", placed "
          << (read.early ? "one cycle before it can" : "where it must") << " show the event of cycle " << read.target
          << " (k " << k << ")";
    if (!target_seen) bench_.fail(where.str(), "an event in cycle " + std::to_string(read.target), "none there");
    if (read.value != expected)
      bench_.fail(where.str(), std::to_string(expected) + " from the events of the set up to cycle a - k",
                  std::to_string(read.value));
    placed[read.family] |= 1u << read.early;
    if (std::getenv("TB_DEBUG"))
      std::printf("%s read of %s in cycle %" PRIu64 " at the event of cycle %" PRIu64 ", early %d: %u, expected %" PRIu64
                  "\n",
                  name(read.family), hex(read.address).c_str(), read.access, read.target, read.early, read.value,
                  expected);
  }
  for (int family = 0; family < kFamilies; ++family)
    if (placed[family] != 3u)
      bench_.fail(bench_.stimulus, std::string("reads at both edges of the ") + name(static_cast<Family>(family)) +
                                       " counters",
                  "not made");
}

ThrottleSettings choke_settings() {
  ThrottleSettings settings;
  settings.choke_enable = 0x0001;
  return settings;
}

// Reference source 0 with an accept-all condition, and sources 1 and 2 with heartbeats far enough ahead to cover
// every reference at once. At the end sources 1 and 2 fall silent until they are declared late, and rejoin.
void CounterLatency::run() {
  Settings set = directed_configure(bench_, kProbeLatency, 8, choke_settings(), 0);
  bench_.stimulus = "reference source 0 with an accept-all condition, L " + std::to_string(kProbeLatency) +
                    ", sources 1 and 2 with heartbeats " + std::to_string(kSilentLead) +
                    " cycles ahead, single references, two of them dropped by choke 0 at release, pairs of references "
                    "3 cycles apart, and spill pulses "
                    "one at a time, then sources 1 and 2 silent "
                    "with LATE_TIMEOUT " + std::to_string(kFirstLateTimeout) + " and " +
                    std::to_string(kSecondLateTimeout) + " until declared late";
  set.enable[1] = true;
  set.enable[2] = true;
  set.late_timeout[1] = kFirstLateTimeout;
  set.late_timeout[2] = kSecondLateTimeout;
  bench_.write(SGT_CONTROL, 0);
  bench_.configure(set);
  bench_.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s = 0; s < 3; ++s) bench_.make_script(s);
  for (int s : {1, 2}) bench_.script[s]->set_lead(kSilentLead);
  bench_.follow_rejoins = true;
  bench_.driver = [this](Bench& b) {
    watch_links();
    b.choke_in = b.cycle >= choke_from_ && b.cycle < choke_until_ ? 1 : 0;
  };
  bench_.run_start(set.preset);
  bench_.start_sources();
  for (int s = 0; s < 3; ++s) bench_.script[s]->start_now();
  bench_.run(200);

  // A first reference and a first spill start give the cycles from a strobe to its record's end and from the
  // spill start edge to its special.
  const uint64_t slot = directed_reference(bench_, 100, kProbeLatency);
  next_trailer();
  settle(slot);
  if (bench_.strobes_.empty() || bench_.strobes_.back().cycle != slot)
    bench_.fail(bench_.stimulus, "the strobe of the first reference in cycle " + std::to_string(slot), "none there");
  record_after_strobe_ = bench_.record_end_cycle_.back() - slot;

  for (int early : {0, 1})
    for (Reads reads : {kFirstReads, kSecondReads, kThirdReads}) physics(reads, early);
  for (int early : {0, 1}) dropped(early);
  for (int early : {0, 1}) spaced(early);

  const uint64_t edge = bench_.cycle;
  const size_t strobes = bench_.strobes_.size();
  bench_.spill_pulse(true);
  settle(edge + kSpecialWait);
  if (bench_.strobes_.size() != strobes + 1)
    bench_.fail(bench_.stimulus, "one special after the spill start edge of cycle " + std::to_string(edge),
                std::to_string(bench_.strobes_.size() - strobes));
  special_after_start_ = bench_.strobes_.back().cycle - edge;

  spill_stop(0);
  spill_start(0);
  spill_stop(1);
  spill_start(1);
  spill_stop(0);

  // Late declarations and rejoins after the last spill end. A source is declared late in the first cycle
  // whose now exceeds the coarse part of its last watermark by more than its timeout.
  const Run& run = bench_.runs_.back();
  const uint64_t silent_from = bench_.now + 4;
  for (int s : {1, 2}) bench_.script[s]->silence(silent_from, silent_from + kSilentCycles + kSilentStagger * (s - 1));
  bench_.run(kFrameWords + 8);
  for (int s : {1, 2}) silent_from_[s] = bench_.cycle;
  for (int s : {1, 2}) {
    const uint64_t coarse = links_[s].watermarks.back() >> 8;
    declared_[s] = run.cycle_of((coarse + run.settings.late_timeout[s] + 1) & kCoarseMask);
    read_at(kLate, SGT_SRC_COUNTER(s, SGT_SRC_LATE), declared_[s], s - 1);
  }
  for (int s : {1, 2}) {
    const size_t before = links_[s].trailers.size();
    const uint64_t limit = bench_.cycle + kSilentCycles + 200;
    while (links_[s].trailers.size() == before && bench_.cycle < limit) bench_.run(1);
    if (links_[s].trailers.size() == before)
      bench_.fail(bench_.stimulus, "a frame of source " + std::to_string(s) + " after its silence", "none");
    read_at(kLate, SGT_SRC_COUNTER(s, SGT_SRC_REJOIN), links_[s].trailers.back().cycle + kRejoinAfterTrailer, s - 1);
  }
  bench_.run(100);
  check();

  bench_.driver = nullptr;
  directed_check(bench_);
  bench_.pass();
}

void test_counter_latency(Bench& bench) {
  CounterLatency test(bench);
  test.run();
}

void test_stats_random(Bench& bench) {
  StatsRandom test(bench);
  test.run();
}

const TestRegistrar kStatsTests({
    {"stats_random", test_stats_random},
    {"counter_latency", test_counter_latency},
});

}  // namespace
}  // namespace sgt_top
