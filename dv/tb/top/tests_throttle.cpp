// Throttle tests of the sgt_central bench.
#include "top_bench.h"

namespace sgt_top {

// Reference source 0 alone, with one accept-all condition, scripted primitives and the throttle set.
Settings directed_configure(Bench& bench, uint32_t latency, uint32_t spacing, const ThrottleSettings& throttle_settings,
                            int64_t offset) {
  Settings set;
  set.preset = 0x1000;
  set.latency = latency;
  set.spacing = spacing;
  set.enable[0] = true;
  set.offset[0] = offset;
  set.link_timeout = 0xFFFFFF;  // the other links stay silent
  set.cond[0].enable = true;
  set.write_throttle = true;
  set.throttle = throttle_settings;
  bench.reset();
  bench.throttle_checks = true;
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  return set;
}

Settings directed_start(Bench& bench, uint32_t latency, const ThrottleSettings& throttle_settings, uint32_t spacing) {
  Settings set = directed_configure(bench, latency, spacing, throttle_settings, 0);
  bench.make_script(0);
  bench.run_start(set.preset);
  bench.start_sources();
  bench.script[0]->start_now();
  return set;
}

// Admission ranges of the first references, counted from cycle first, for a failure report
static std::string admissions_from(const Run& run, size_t count, uint64_t first) {
  std::string text;
  for (size_t k = 0; k < run.admit_ranges.size() && k < count; ++k)
    text += " " + std::to_string(static_cast<int64_t>(run.admit_ranges[k].low - first)) + " to " +
            std::to_string(static_cast<int64_t>(run.admit_ranges[k].high - first));
  return text;
}

// A reference at coarse time now + lead; returns the cycle of its slot.
uint64_t directed_reference(Bench& bench, uint64_t lead, uint32_t latency) {
  const uint64_t coarse = (bench.now + lead) & kCoarseMask;
  bench.script[0]->add(coarse << 8, 0x100);
  return bench.cycle + lead + latency;
}

void directed_check(Bench& bench) {
  bench.drain();
  traffic_verify(bench, false);
}

namespace {

// Random choke and error pulses on all sixteen detectors, each held 50 to 400 cycles
void random_detectors(Bench& bench, double rate, std::array<uint64_t, 2 * throttle::kDetectors>& fall) {
  std::uniform_real_distribution<double> unit(0, 1);
  for (int d = 0; d < throttle::kDetectors; ++d) {
    const uint16_t bit = static_cast<uint16_t>(1u << d);
    for (int kind = 0; kind < 2; ++kind) {
      uint16_t& level = kind == 0 ? bench.choke_in : bench.error_in;
      uint64_t& until = fall[2 * d + kind];
      if ((level & bit) && bench.cycle >= until) level &= static_cast<uint16_t>(~bit);
      const double chance = kind == 0 ? rate : rate / 4;
      if (!(level & bit) && bench.cycle >= until + 2 && unit(bench.rng) < chance) {
        level |= bit;
        until = bench.cycle + 50 + draw(bench.rng, 351);
      }
    }
  }
}

constexpr uint64_t kSecondRun = 60000;
constexpr uint64_t kBeforeStretch = 32000;
constexpr uint64_t kTrainDelay = 1000;
constexpr uint64_t kTrainLength = 10000;
constexpr uint64_t kTrainPeriod = 500;
constexpr uint64_t kTrainHigh = 120;

void reconcile(Bench& bench, uint32_t latency) {
  TrafficOptions options;
  options.latency = latency;
  options.tweak = [&](Settings& set) {
    set.write_throttle = true;
    ThrottleSettings& t = set.throttle;
    t.choke_enable = static_cast<uint16_t>(bench.rng() | 0x0101) & 0xF7EF;
    t.error_enable = static_cast<uint16_t>(bench.rng() | 0x0202) & 0xEFF7;
    t.autochoke_period = 60;
    t.autochoke_high = 12;
    t.autochoke_low = 4;
    t.lock = true;
    t.emu[0] = {4, 90};
    t.emu[1] = {1, 25};
    t.emu[2] = {16, 40};
    t.emu[3] = {0, 1};
    set.mark_high = 400;
    set.mark_low = 200;
  };
  bench.throttle_checks = true;
  bench.ready_probability = 0.85;
  Settings set = traffic_start(bench, options);
  bench.stalls = {{bench.cycle + 20000, bench.cycle + 26000}, {bench.cycle + 70000, bench.cycle + 80000}};
  uint64_t next_release = bench.cycle + 50;
  std::array<uint64_t, 2 * throttle::kDetectors> fall{};
  uint16_t random_choke = 0;
  uint64_t train_from = ~0ULL;  // choke 0 pulse train of the second run
  uint64_t train_until = 0;
  bench.driver = [&](Bench& b) {
    b.choke_in = random_choke;
    random_detectors(b, 1.0 / 30000, fall);
    random_choke = b.choke_in;
    if (b.cycle >= train_from && b.cycle < train_until && (b.cycle - train_from) % kTrainPeriod < kTrainHigh)
      b.choke_in |= 0x0001;
    b.eb_release_in = b.cycle >= next_release && b.cycle < next_release + 2;
    if (b.cycle == next_release + 2) next_release = b.cycle + 20 + draw(b.rng, 200);
  };
  bench.stimulus += ", random choke and error pulses of 50 to 400 cycles on 16 detectors (enables " + hex(set.throttle.choke_enable) + "/" +
                    hex(set.throttle.error_enable) + "), autochoke 60/12/4, lock with random release, emulators "
                    "4x90, 1x25, 16x40, TREADY 0.85 with long stalls, RECORD_MARKS 400/200, run start in traffic";
  bench.run(50000);
  set.preset = (set.preset + (uint64_t{1} << 28)) & kCoarseMask;
  bench.set_preset(set.preset);
  bench.run_start(set.preset);
  for (int s = 0; s < kSources; ++s) {
    bench.phy_now[s] = bench.now;
    bench.phy[s]->resync();
  }
  bench.run(kBeforeStretch);

  // Open stretch: the emulators admit every slot SPACING apart and the lock is off, so a release dropped there
  // with choke set and error clear was certainly admitted and can only die of choke. The train starts once
  // every slot reserved before the stretch has passed.
  ThrottleSettings open = set.throttle;
  open.lock = false;
  for (int e = 0; e < 3; ++e) open.emu[e] = {64, 4};
  bench.commit_throttle(open, set.spacing);
  const uint64_t stretch = latency + kTrainDelay + kTrainLength + kTrainDelay;
  train_from = bench.cycle + latency + kTrainDelay;
  train_until = train_from + kTrainLength;
  bench.run(stretch);
  bench.commit_throttle(set.throttle, set.spacing);
  bench.run(kSecondRun - kBeforeStretch - stretch);
  bench.stimulus += ", in the second run from " + std::to_string(kBeforeStretch) + " cycles on a stretch of " +
                    std::to_string(stretch) + " cycles with emulators 64x4 and the lock off, in which choke 0 is " +
                    "high for " + std::to_string(kTrainHigh) + " of every " + std::to_string(kTrainPeriod) +
                    " cycles over " + std::to_string(kTrainLength) + " cycles";
  bench.driver = nullptr;
  bench.choke_in = 0;
  bench.error_in = 0;
  bench.drain();
  traffic_verify(bench, false);
  bench.check_flush_bank(0);
  const Bench::CheckFigures& figures = bench.figures_;
  for (int e = 0; e < 3; ++e)
    bench.figure("emulator " + std::to_string(e) + " peak occupancy", figures.emulator_peak[e],
                 "<= D " + std::to_string(set.throttle.emu[e].depth));
  for (int k : {sched::kEmulator, sched::kLock, sched::kError, sched::kChoke, sched::kAutochoke, sched::kBackpressure})
    bench.figure(std::string("dead ") + sched::cause_name(k), static_cast<double>(bench.dead_[k]), "> 0, as the model");
  bench.figure("admissions left open by the record space (full)", static_cast<double>(figures.full_either), "0");
  bench.figure("admissions left open by the emulator projection", static_cast<double>(figures.emulator_either), "0");
  bench.figure("of those, with a drop or special inside the admission range",
               static_cast<double>(figures.emulator_in_range), "0");
  bench.figure("of those, open within one alternative by the admission cycle",
               static_cast<double>(figures.emulator_by_cycle), "0");
  bench.figure("of those, decided by the two bounds alone", static_cast<double>(figures.emulator_bounds_only), "0");
  bench.figure("admissions the bounds left open and every alternative decided",
               static_cast<double>(figures.emulator_tracked), "none set");
  bench.figure("alternatives held at once, most", static_cast<double>(figures.tracker_peak), "none set");
  bench.figure("admissions the bounds decided and the alternatives decided otherwise",
               static_cast<double>(figures.tracker_conflicts), "0");
  bench.figure("runs left without an alternative", static_cast<double>(figures.tracker_lost), "0");
  bench.figure("admissions left open by a special or claim (spacing)", static_cast<double>(figures.spacing_open), "0");
  bench.figure("admissions left open by the late guard", static_cast<double>(figures.late_open), "0");
  bench.figure("strobes checked against the earliest admission", static_cast<double>(figures.early_checked), "> 0");
  if (figures.early_checked == 0) bench.fail(bench.stimulus, "strobes checked against the earliest admission", "none");
  for (int k : {sched::kEmulator, sched::kLock, sched::kChoke, sched::kAutochoke})
    if (bench.dead_[k] == 0)
      bench.fail(bench.stimulus, std::string("deaths with cause ") + sched::cause_name(k) + " in the last run",
                 "none in the model");
  bench.pass();
}

void test_reconcile_192(Bench& bench) { reconcile(bench, 192); }
void test_reconcile_9600(Bench& bench) { reconcile(bench, 9600); }

// Choke seen the cycle before, at and after a slot
void test_choke_edges(Bench& bench) {
  ThrottleSettings t;
  t.choke_enable = 0x0008;
  const uint32_t latency = 400;
  directed_start(bench, latency, t);
  bench.stimulus = "reference source alone, L 400, choke 3 raised for 40 cycles to be seen 1 before, at and 1 after "
                   "each of three slots";
  std::vector<std::pair<uint64_t, uint64_t>> windows;
  for (int k = 0; k < 3; ++k) {
    const uint64_t slot = directed_reference(bench, 200 + 1000 * k, latency);
    const uint64_t seen_at = slot - 1 + k;
    windows.push_back({seen_at - throttle::kSyncCycles, seen_at - throttle::kSyncCycles + 40});
  }
  bench.driver = [windows](Bench& b) {
    b.choke_in = 0;
    for (const auto& w : windows)
      if (b.cycle >= w.first && b.cycle < w.second) b.choke_in = 0x0008;
  };
  bench.run(4000);
  directed_check(bench);
  if (bench.dead_[sched::kChoke] == 0 || bench.accepted_ == 0)
    bench.fail(bench.stimulus, "the model has both a choke death and a strobe", "not so");
  bench.pass();
}

// D = 1: a drop with nothing pending, then a reservation right after it
void test_emu_depth1(Bench& bench) {
  ThrottleSettings t;
  t.choke_enable = 0x0001;
  t.emu[0] = {1, 300};
  const uint32_t latency = 200;
  directed_start(bench, latency, t);
  bench.stimulus = "reference source alone, L 200, emulator 0 D 1 R 300, references 120 cycles apart, choke 0 "
                   "over the fourth slot";
  std::vector<uint64_t> slots;
  for (int k = 0; k < 6; ++k) slots.push_back(directed_reference(bench, 100 + 120 * k, latency));
  // The second and third references die at admission, so the choke covers the fourth, the next reservation
  const uint64_t fourth = slots[3];
  bench.driver = [fourth](Bench& b) {
    b.choke_in = (b.cycle + throttle::kSyncCycles >= fourth - 2 && b.cycle + throttle::kSyncCycles < fourth + 3) ? 1 : 0;
  };
  bench.run(3000);
  directed_check(bench);
  if (bench.dead_[sched::kEmulator] == 0 || bench.dead_[sched::kChoke] == 0)
    bench.fail(bench.stimulus, "the model has emulator and choke deaths", "not so");
  bench.pass();
}

// The worked case of the emulator projection after a drop, with every time doubled so that the delayed
// candidate is admitted after the drop and before its late guard: D = 2, R = 20, SPACING 12, reservations at
// S0, S0 + 12 and S0 + 26, the first dropped by choke at release. The reference link holds the references
// from S0 + 38 on until S0 + 1, so the candidate at S0 + 38 is admitted after the drop. F_res is S0 + 60 and keeps the
// projection there, above the exact finish time S0 + 52, and the candidate dies at admission. The earlier
// rule gave S0 + 46 and admitted it. The candidate at S0 + 50 passes under either rule.
void test_emu_drop_worked(Bench& bench) {
  ThrottleSettings t;
  t.choke_enable = 0x0001;
  t.emu[0] = {2, 20};
  const uint32_t latency = 192;
  const uint32_t spacing = 12;
  directed_start(bench, latency, t, spacing);
  bench.stimulus = "reference source alone, L 192, SPACING 12, emulator 0 D 2 R 20, slots S0, S0 + 12, S0 + 26, "
                   "S0 + 38 and S0 + 50, choke 0 seen only by the release of S0, references from S0 + 38 on held "
                   "at the link until S0 + 1";
  constexpr uint64_t kLead = 300;
  std::vector<uint64_t> slots;
  for (uint64_t offset : {0, 12, 26, 38, 50}) slots.push_back(directed_reference(bench, kLead + offset, latency));
  const uint64_t first = slots[0];
  bench.script[0]->hold(bench.now + kLead + 38, bench.now + (first + 1 - bench.cycle));

  // Choke seen by the release of S0 in S0 - 1 alone; the release of S0 + 12 sees the input of S0 + 9
  bench.driver = [first](Bench& b) {
    b.choke_in = (b.cycle + throttle::kSyncCycles + 2 >= first && b.cycle + throttle::kSyncCycles < first + 3) ? 1 : 0;
  };
  bench.run(1500);
  directed_check(bench);

  const Run& run = bench.runs_.back();
  if (run.admit_ranges.size() < slots.size() || run.admit_ranges[2].high >= first - 1 ||
      run.admit_ranges[3].low < first) {
    bench.fail(bench.stimulus, "S0 + 26 admitted before the drop in S0 - 1 and S0 + 38 after it",
               "admission ranges of the references in cycles from S0:" + admissions_from(run, slots.size(), first));
  }
  if (bench.accepted_ != 3 || bench.dead_[sched::kChoke] != 1 || bench.dead_[sched::kEmulator] != 1)
    bench.fail(bench.stimulus,
               "the model has strobes at S0 + 12, S0 + 26 and S0 + 50, a choke drop at S0 and an emulator death "
               "at S0 + 38",
               std::to_string(bench.accepted_) + " strobes, " + std::to_string(bench.dead_[sched::kChoke]) +
                   " choke drops, " + std::to_string(bench.dead_[sched::kEmulator]) + " emulator deaths");
  bench.pass();
}

// A drop with nothing pending sets F_res to now. D = 2, R = 60, SPACING 12, the lock on: the strobe at
// S0 - 100 sets the lock, so the reservation at S0 is dropped with nothing pending, and S0 + 40 and S0 + 52,
// held at the link until S0 + 1, are reserved after it. S0 + 40 is dropped with S0 + 52 pending, which leaves
// F_proj = F_res = S0 + 160, and S0 + 110, held until S0 + 41, then passes the projection (limit 60). Had
// F_res kept S0 + 60 from the reservation at S0, it would be S0 + 180 and S0 + 110 would die at admission.
// Drops come from the lock rather than choke, because choke would place specials that add R.
void test_emu_drop_after_empty(Bench& bench) {
  ThrottleSettings t;
  t.lock = true;
  t.emu[0] = {2, 60};
  const uint32_t latency = 192;
  const uint32_t spacing = 12;
  directed_start(bench, latency, t, spacing);
  bench.stimulus = "reference source alone, L 192, SPACING 12, emulator 0 D 2 R 60, lock on, slots S0 - 100, S0, "
                   "S0 + 40, S0 + 52, S0 + 110 and S0 + 200, lock releases seen in S0 + 45, S0 + 82 and S0 + 152, "
                   "references from S0 + 40 on held at the link until S0 + 1 and from S0 + 110 on until S0 + 41";
  constexpr uint64_t kLead = 300;
  std::vector<uint64_t> slots;
  for (uint64_t offset : {0, 100, 140, 152, 210, 300})
    slots.push_back(directed_reference(bench, kLead - 100 + offset, latency));
  const uint64_t first = slots[1];
  const uint64_t first_now = bench.now + (first - bench.cycle);
  bench.script[0]->hold(bench.now + kLead + 40, first_now + 1);
  bench.script[0]->hold(bench.now + kLead + 110, first_now + 41);

  bench.driver = [first](Bench& b) {
    b.eb_release_in = false;
    for (uint64_t seen : {first + 45, first + 82, first + 152})
      if (b.cycle + throttle::kSyncCycles >= seen && b.cycle + throttle::kSyncCycles < seen + 2) b.eb_release_in = true;
  };
  bench.run(1500);
  bench.lock_release_command();
  directed_check(bench);

  const Run& run = bench.runs_.back();
  if (run.admit_ranges.size() < slots.size() || run.admit_ranges[2].low < first ||
      run.admit_ranges[4].low < first + 40) {
    bench.fail(bench.stimulus, "S0 + 40 admitted after the drop in S0 - 1 and S0 + 110 after the drop in S0 + 39",
               "admission ranges of the references in cycles from S0:" + admissions_from(run, slots.size(), first));
  }
  if (bench.accepted_ != 4 || bench.dead_[sched::kLock] != 2 || bench.dead_[sched::kEmulator] != 0)
    bench.fail(bench.stimulus,
               "the model has strobes at S0 - 100, S0 + 52, S0 + 110 and S0 + 200 and lock drops at S0 and S0 + 40",
               std::to_string(bench.accepted_) + " strobes, " + std::to_string(bench.dead_[sched::kLock]) +
                   " lock drops, " + std::to_string(bench.dead_[sched::kEmulator]) + " emulator deaths");
  bench.pass();
}

// Emulator and spacing settings committed with reservations pending
void test_settings_pending(Bench& bench) {
  TrafficOptions options;
  options.latency = 9600;
  options.tweak = [](Settings& set) {
    set.write_throttle = true;
    set.throttle.emu[0] = {8, 60};
  };
  bench.throttle_checks = true;
  Settings set = traffic_start(bench, options);
  bench.run(30000);
  ThrottleSettings next = set.throttle;
  next.emu[0] = {2, 200};
  next.emu[1] = {1, 90};
  bench.commit_throttle(next, 40);
  bench.stimulus += ", emulators 8x60 then 2x200 and 1x90 with SPACING 8 then 40, committed with reservations pending";
  bench.run(30000);
  next.emu[0] = {0, 1};
  next.emu[1] = {3, 30};
  bench.commit_throttle(next, 6);
  bench.stimulus += ", then 3x30 with SPACING 6";
  bench.run(20000);
  bench.drain();
  traffic_verify(bench, false);
  bench.pass();
}

// The lock released in a slot's own cycle, the cycle before and the cycle after
void test_lock_slot(Bench& bench) {
  ThrottleSettings t;
  t.lock = true;
  const uint32_t latency = 300;
  directed_start(bench, latency, t);
  bench.stimulus = "reference source alone, L 300, lock on, release pulses seen 1 before, at and 1 after slots";
  std::vector<uint64_t> releases;
  for (int k = 0; k < 6; ++k) {
    const uint64_t slot = directed_reference(bench, 100 + 500 * k, latency);
    releases.push_back(slot + (k % 3) - 1 - throttle::kSyncCycles);
  }
  bench.driver = [releases](Bench& b) {
    b.eb_release_in = false;
    for (uint64_t at : releases)
      if (b.cycle >= at && b.cycle < at + 2) b.eb_release_in = true;
  };
  bench.run(4000);
  bench.lock_release_command();
  directed_check(bench);
  if (bench.dead_[sched::kLock] == 0 || bench.accepted_ < 2)
    bench.fail(bench.stimulus, "the model has lock deaths and strobes", "not so");
  bench.pass();
}

// Reset in traffic with choke held; an access in the first cycle after reset, then a run with choke still held
void test_reset_choke(Bench& bench) {
  TrafficOptions options;
  options.tweak = [](Settings& set) {
    set.write_throttle = true;
    set.throttle.choke_enable = 0xFFFF;
  };
  bench.throttle_checks = true;
  traffic_start(bench, options);
  bench.choke_in = 0x0040;
  bench.run(20000);
  bench.reset();
  ApbResult enable = bench.apb(false, SGT_CHOKE_ENABLE);
  if (enable.error || enable.data != 0)
    bench.fail("reset in traffic with choke 6 held, read of CHOKE_ENABLE in the first cycle after reset",
               "0 (reset value)", enable.error ? "PSLVERR" : hex(enable.data));
  bench.choke_in = 0x0040;
  options.cycles = 30000;
  options.tweak = [](Settings& set) {
    set.write_throttle = true;
    set.throttle.choke_enable = 0x00BF;  // the held detector is disabled
  };
  traffic_start(bench, options);
  bench.choke_in = 0x0040;
  bench.stimulus += ", after a reset in traffic with choke 6 held and disabled";
  bench.run(options.cycles);
  bench.drain();
  traffic_verify(bench, true);
  bench.pass();
}

// Autochoke: strobes fill the bucket over the high mark, the leak empties it below the low mark
void test_autochoke_leak(Bench& bench) {
  ThrottleSettings t;
  t.autochoke_period = 300;
  t.autochoke_high = 2;
  t.autochoke_low = 1;
  const uint32_t latency = 200;
  directed_start(bench, latency, t);
  // Slots stay 30 cycles or more away from the leak ticks
  bench.stimulus = "reference source alone, L 200, AUTOCHOKE_PERIOD 300, marks 2/1, six references 30 cycles apart "
                   "from 130 cycles after the run start, then six more 300 cycles apart from 1,500 cycles on";
  for (int k = 0; k < 6; ++k) directed_reference(bench, 130 + 30 * k, latency);
  for (int k = 0; k < 6; ++k) directed_reference(bench, 1500 + 300 * k, latency);
  bench.run(4000);
  directed_check(bench);
  if (bench.dead_[sched::kAutochoke] == 0 || bench.accepted_ < 6)
    bench.fail(bench.stimulus, "the model has autochoke deaths and strobes after the leak", "not so");
  bench.pass();
}

// Releases in the cycles T - 3 to T around T = run start + k x AUTOCHOKE_PERIOD, each after two strobes that
// leave the bucket at the high mark. A tick in the cycle after the release lets the token set autochoke, a tick
// in the release cycle cancels it.
void test_autochoke_tick(Bench& bench) {
  ThrottleSettings t;
  t.autochoke_period = 300;
  t.autochoke_high = 2;
  t.autochoke_low = 1;
  const uint32_t latency = 200;
  directed_start(bench, latency, t);
  const uint64_t start = bench.runs_.back().start_cycle;
  bench.stimulus = "reference source alone, L 200, AUTOCHOKE_PERIOD 300, marks 2/1, run_start_i 2 cycles before now "
                   "equals the preset (cycle s), at T = s + 600, 1,500, 2,400 and 3,300: slots T - 200, T - 150, a "
                   "release in T - 3, T - 2, T - 1 and T in turn, then slots 40 and 80 cycles after T";
  uint64_t before = 3;
  for (uint64_t tick : {start + 600, start + 1500, start + 2400, start + 3300}) {
    for (uint64_t slot : {tick - 200, tick - 150, tick + 1 - before, tick + 40, tick + 80})
      directed_reference(bench, slot - latency - bench.cycle, latency);
    --before;
  }
  bench.run(4000);
  directed_check(bench);
  if (bench.dead_[sched::kAutochoke] == 0 || bench.accepted_ < 12)
    bench.fail(bench.stimulus, "the model has autochoke deaths and strobes around the ticks", "not so");
  bench.pass();
}

// The lock set by a strobe, the lock disabled and enabled again by commits while stopped
void test_lock_disable(Bench& bench) {
  ThrottleSettings t;
  t.lock = true;
  const uint32_t latency = 200;
  directed_start(bench, latency, t);
  bench.stimulus = "reference source alone, L 200, lock on, one reference, LOCK 0 and then 1 committed while stopped "
                   "with no release, three more references";
  directed_reference(bench, 100, latency);
  bench.run(600);
  ThrottleSettings off = t;
  off.lock = false;
  bench.commit_throttle(off, 8);
  bench.run(50);
  bench.commit_throttle(t, 8);
  bench.run(50);
  for (int k = 0; k < 3; ++k) directed_reference(bench, 100 + 400 * k, latency);
  bench.run(1600);
  directed_check(bench);
  if (bench.accepted_ < 2 || bench.dead_[sched::kLock] == 0)
    bench.fail(bench.stimulus, "the model has a strobe after the lock was disabled and a lock death after it", "not so");
  bench.pass();
}

// A candidate that fails the emulator while the record buffer is full dies with cause emulator, the first
// failing check. The stream is stalled and RECORD_MARKS 32/16 drops nearly every release, so the dropped
// records fill the buffer behind the stalled one. Emulator 0 is then set to D 1, R 1,500, and each SCALER
// special at P raises its projection to P + R, above the slot of every candidate admitted up to P + R - L.
void test_emu_over_full(Bench& bench) {
  constexpr uint32_t kLatency = 192;
  constexpr uint32_t kSpacing = 8;
  constexpr uint64_t kFill = 14000;
  constexpr uint64_t kReferences = 2150;  // the last one well before the check
  Settings set;
  set.preset = 0x1000;
  set.latency = kLatency;
  set.spacing = kSpacing;
  set.enable[0] = true;
  set.link_timeout = 0xFFFFFF;
  set.cond[0].enable = true;
  set.mark_high = 32;
  set.mark_low = 16;
  set.write_throttle = true;
  bench.reset();
  bench.throttle_checks = true;
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.make_script(0);
  bench.run_start(set.preset);
  bench.start_sources();
  bench.script[0]->start_now();
  bench.stalls = {{bench.cycle, ~0ULL}};
  for (uint64_t k = 0; k < kReferences; ++k)
    bench.script[0]->add(((bench.now + 100 + kSpacing * k) & kCoarseMask) << 8, 0x100);
  bench.stimulus = "reference source alone, L 192, SPACING 8, a reference every 8 cycles, TREADY low, RECORD_MARKS "
                   "32/16, emulators off for " + std::to_string(kFill) + " cycles, then emulator 0 D 1 R 1500 and "
                   "two SCALER requests";
  bench.run(kFill);

  ThrottleSettings slow;
  slow.emu[0] = {1, 1500};
  bench.commit_throttle(slow, kSpacing);
  bench.write(SGT_COMMAND, SGT_COMMAND_SCALER);
  bench.run(200);
  // Waits for the exact state, R after the first
  bench.write(SGT_COMMAND, SGT_COMMAND_SCALER);
  bench.run(3200);
  bench.stalls.clear();
  directed_check(bench);

  uint64_t scalers = 0;
  for (const StrobeSeen& strobe : bench.strobes_) scalers += strobe.type == special::kScaler;
  bench.figure("SCALER strobes", static_cast<double>(scalers), "2");
  const Bench::CheckFigures& figures = bench.figures_;
  bench.figure("emulator deaths with the record buffer certainly full", static_cast<double>(figures.emulator_over_full),
               "> 0");
  bench.figure("emulator checks left open with the record buffer full", static_cast<double>(figures.emulator_or_full),
               "none set");
  if (figures.emulator_over_full == 0)
    bench.fail(bench.stimulus, "candidates that fail the emulator with the record buffer certainly full", "none");

  // The per-condition counters were compared with the model in the check; these are the ones the case moves
  const uint32_t emulator_dead = bench.read(SGT_COND_DEAD(0, sched::kEmulator));
  const uint32_t full_dead = bench.read(SGT_COND_DEAD(0, sched::kFull));
  bench.figure("condition 0 dead emulator", emulator_dead,
               "model " + std::to_string(bench.cond_counts_[0][3 + sched::kEmulator]) + ", up to " +
                   std::to_string(figures.emulator_or_full) + " more");
  bench.figure("condition 0 dead full", full_dead,
               "model " + std::to_string(bench.cond_counts_[0][3 + sched::kFull]) + ", up to " +
                   std::to_string(figures.emulator_or_full) + " fewer");
  if (emulator_dead < figures.emulator_over_full)
    bench.fail(bench.stimulus,
               "condition 0 dead emulator at least " + std::to_string(figures.emulator_over_full) +
                   ", the model's emulator deaths with the record buffer certainly full",
               std::to_string(emulator_dead));
  bench.pass();
}

const TestRegistrar kThrottleTests({
    {"autochoke_leak", test_autochoke_leak},
    {"autochoke_tick", test_autochoke_tick},
    {"lock_disable", test_lock_disable},
    {"reconcile_192", test_reconcile_192},
    {"reconcile_9600", test_reconcile_9600},
    {"choke_edges", test_choke_edges},
    {"emu_depth1", test_emu_depth1},
    {"emu_drop_worked", test_emu_drop_worked},
    {"emu_drop_after_empty", test_emu_drop_after_empty},
    {"settings_pending", test_settings_pending},
    {"emu_over_full", test_emu_over_full},
    {"lock_slot", test_lock_slot},
    {"reset_choke", test_reset_choke},
});

}  // namespace
}  // namespace sgt_top
