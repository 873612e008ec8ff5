#include "top_bench.h"

namespace sgt_top {
namespace {

constexpr double kReferenceRate = 0.04;
constexpr double kOtherRate = 0.05;
constexpr uint64_t kReferenceLag = 2;
constexpr uint64_t kSpan = 60000;          // cycles of the run in which silences start
constexpr uint64_t kWarmUp = 2000;         // healthy cycles before the first silence
constexpr uint64_t kLongSlack = 200;       // a long silence lasts this far beyond LATE_TIMEOUT at least
constexpr uint64_t kShortSlack = 200;      // a short silence ends this far inside LATE_TIMEOUT less the lag
constexpr uint64_t kGuard = 40;            // cycles without primitives due before a silence
constexpr uint64_t kFrameCycles = 32;      // link cycles of a full frame
constexpr uint64_t kFramePrims = 14;
constexpr uint64_t kBacklogClear = 150;    // cycles by which a held-back watermark misses or meets LATE_TIMEOUT
constexpr uint64_t kCutoffClear = 150;     // cycles from the cutoff of a rejoin to the primitives kept after it
constexpr uint64_t kFirstFrame = 60;       // cycles after a lost silence without primitives before the next one
constexpr uint64_t kQuietBefore = 400;     // reference cycles without primitives before a return, beyond the lag
constexpr uint64_t kQuietAfter = 300;      // and after the rejoin
constexpr uint64_t kStopQuiet = 300;       // and on either side of a COMMIT while stopped, beyond the lag
constexpr uint64_t kSettingMargin = 80;    // cycles of a setting write from the ends of the late period
constexpr uint64_t kEightApart = 300;      // cycles between the references of two eights, at the least
constexpr uint64_t kEightClear = 1500;     // cycles from an eight to a silence of its source
constexpr uint64_t kRejoinQuiet = 150;     // cycles of reference times on either side of a rejoin boundary
constexpr uint64_t kOffsetMost = 2457600;  // fine steps
constexpr uint32_t kWidths[] = {64, 128, 256, 512, 768};

uint64_t fine(uint64_t coarse, int64_t offset) { return ((coarse << 8) + static_cast<uint64_t>(offset)) & kTimeMask; }

struct Span {
  uint64_t from;
  uint64_t until;
  bool holds(uint64_t at) const { return at >= from && at < until; }
};

struct Silence {
  int source;
  uint64_t from;  // now of the first silent cycle
  uint64_t until;
  bool late;  // long enough for a late declaration
  bool held;  // the primitives of the silence follow it
  uint64_t burst = 0;  // primitives of the held-back burst at one time stamp
  uint64_t drop_from = 0;  // fine times of the primitives left out
  uint64_t drop_until = 0;
  uint64_t frames = 0;  // held-back frames up to the one that rejoins the source
  uint64_t rejoin = 0;  // now of the rejoining frame's trailer, about
};

struct TimedPrim {
  uint64_t time;
  uint16_t payload;
};

// HALF_WIDTH write of a late source: to the shadow set alone, by a COMMIT while stopped, or to the shadow set
// first and committed later in the same period
struct SettingWrite {
  uint64_t at;
  int source;
  uint32_t half_width;
  bool commit;
  bool done = false;
};

// Exactly eight (sometimes seven or nine) primitives of a source in the window of a reference, with
// primitives just beyond its edges, sent in the covering frame or in a frame before it
struct Eight {
  uint64_t reference;
  int source;
  uint32_t half_width;
  uint64_t in_window;
  bool apart;  // the primitives beyond the upper edge follow in a later frame
};

// The held-back backlog goes out in full frames whose watermarks lie more than LATE_TIMEOUT plus 150 cycles
// (and the given clearance) behind, and the next frame rejoins the source. Its primitives start at least 150
// cycles above the cutoff of the rejoin, which the frontier of the most lagging source sets, so that every
// primitive of the period lies clear of it. The primitives between the two parts are lost.
void shape_silence(Silence& silence, const std::vector<TimedPrim>& prims, uint64_t lag, uint64_t timeout,
                   uint64_t lag_most) {
  const uint64_t clear = lag_most + 350;
  const uint64_t old_limit = silence.until - std::max(timeout + kBacklogClear, clear);
  std::vector<uint64_t> old;
  for (const TimedPrim& prim : prims) {
    const uint64_t sent = (prim.time >> 8) + lag;
    if (sent >= silence.from && sent < silence.until && (prim.time >> 8) < old_limit) old.push_back(prim.time);
  }
  const size_t kept = old.size() / kFramePrims * kFramePrims;
  if (!silence.held || kept == 0) {
    silence.held = false;
    silence.burst = 0;
    silence.drop_from = (silence.from - lag) << 8;
    silence.drop_until = (silence.until + (silence.late ? kFirstFrame : 0) - lag) << 8;
    silence.rejoin = silence.until + kFrameCycles;
    return;
  }
  silence.frames = kept / kFramePrims;
  silence.rejoin = silence.until + kFrameCycles * (silence.frames + 1);
  silence.drop_from = kept < old.size() ? old[kept] : old_limit << 8;
  const uint64_t rejoin_mark = silence.until + kFrameCycles * silence.frames + kBacklogClear - timeout;
  const uint64_t above_cutoff = silence.rejoin + kCutoffClear - lag_most;
  silence.drop_until = std::max(rejoin_mark, above_cutoff) << 8;
}

// The model takes the reference source's watermark in the rejoin cycle as the first reference that sees the
// source rejoined, so no reference may lie near it.
void expect_quiet_rejoins(Bench& bench) {
  const Run& run = bench.runs_.back();
  const auto& refs = run.committed[run.settings.ref_source];
  for (const Bench::RejoinSeen& rejoin : bench.rejoins_seen) {
    const int64_t guard = static_cast<int64_t>(kRejoinQuiet * kFine);
    const uint64_t low = sgt_model::decision_time_add(rejoin.boundary, -guard);
    const uint64_t high = sgt_model::decision_time_add(rejoin.boundary, guard);
    for (const record::Prim& prim : refs)
      if (tdiff(prim.time, low) >= 0 && tdiff(prim.time, high) <= 0)
        bench.fail(bench.stimulus + ", rejoin of source " + std::to_string(rejoin.source) + " with boundary " +
                       hex(rejoin.boundary),
                   "a stimulus with no reference within " + std::to_string(kRejoinQuiet) + " cycles of the boundary",
                   "reference at " + hex(prim.time));
  }
}

void expect_late_status(Bench& bench, int source, bool late, const std::string& when) {
  if (bench.runs_.back().decision.is_late(source) != late)
    bench.fail(bench.stimulus, "source " + std::to_string(source) + (late ? " late" : " not late") + " " + when +
                                   " (model)",
               late ? "not late" : "late");
  const uint32_t status = bench.read(SGT_SOURCE_STATUS(source));
  if (((status & SGT_SOURCE_STATUS_LATE) != 0) != late)
    bench.fail(bench.stimulus, "SOURCE_STATUS of source " + std::to_string(source) + " with late " +
                                   (late ? "set " : "clear ") + when,
               hex(status));
}

// LAGGING FRONTIER WITH LATE SOURCES AND FULL WINDOWS

// Five to seven sources. The reference source arrives 2 cycles after its times, one source 600 to 1,399
// cycles after them, within its LATE_TIMEOUT, so that the frontier lags, and the others 10 to 209 cycles
// after theirs. Groups of one to three of the others fall silent, some for longer than their timeouts, and
// the reference source falls silent alone now and then. About half of the timeouts, and always the first
// silent source's, lie at least 100 cycles below the lag of the lagging source, so such a source is
// declared late with its watermark still ahead of the frontier. A held-back
// silence sends its old primitives at the link's rate when it ends, a burst at one time stamp among them.
// Within late periods the HALF_WIDTH of the late source is written wider or narrower, to the shadow set
// alone, by a COMMIT while stopped, or both. Between them, references get exactly eight primitives of a
// source in their window, with primitives just beyond the edges in the covering frame or after it.
void test_late_lag_mix(Bench& bench) {
  const int count = 5 + static_cast<int>(draw(bench.rng, 3));
  std::vector<int> order(kSources);
  for (int s = 0; s < kSources; ++s) order[s] = s;
  std::shuffle(order.begin(), order.end(), bench.rng);
  std::vector<int> sources(order.begin(), order.begin() + count);
  const int ref = sources[0];
  const int lagging = sources[1];
  std::vector<int> others(sources.begin() + 1, sources.end());
  std::vector<int> silent(sources.begin() + 2, sources.end());

  // Lags, offsets, timeouts and half-widths
  Settings set;
  set.preset = 0x40000000 + (draw(bench.rng, 1u << 16) << 12);
  set.ref_source = ref;
  set.link_timeout = 1u << 20;
  std::array<uint64_t, kSources> lag{};
  lag[ref] = kReferenceLag;
  lag[lagging] = 600 + draw(bench.rng, 800);
  for (int s : silent) lag[s] = 10 + draw(bench.rng, 200);
  const uint64_t lag_most = lag[lagging];
  uint32_t timeout_most = 0;
  for (int s : sources) {
    set.enable[s] = true;
    set.offset[s] = static_cast<int64_t>(draw(bench.rng, 2 * kOffsetMost + 1)) - static_cast<int64_t>(kOffsetMost);
    set.half_width[s] = kWidths[draw(bench.rng, 5)];
    set.mult[s] = 1 + static_cast<uint32_t>(draw(bench.rng, 8));
    uint64_t timeout = 0;
    if (s == ref)
      timeout = lag_most + 300 + draw(bench.rng, 400);
    else if (s == lagging)
      timeout = lag[s] + 200 + draw(bench.rng, 200);
    else if (s == silent[0] || draw(bench.rng, 2) == 0)
      timeout = lag[s] + 250 + draw(bench.rng, lag_most - 350 - lag[s]);
    else
      timeout = lag[s] + 250 + draw(bench.rng, 700);
    set.late_timeout[s] = static_cast<uint32_t>(std::max<uint64_t>(192, timeout));
    timeout_most = std::max(timeout_most, set.late_timeout[s]);
  }
  set.latency = static_cast<uint32_t>(std::min<uint64_t>(9600, timeout_most + lag_most + 800));

  // Conditions on presence, thresholds and multiplicities, none prescaled, since the decision sets switch
  const int last = silent.back();
  set.mult[silent[0]] = 8;
  set.thresh0[last] = 0x8000;
  set.thresh1[ref] = 0xC000;
  for (int c = 0; c < 7; ++c) set.cond[c].enable = true;
  set.set_code(0, SGT_FLAG_THRESH1(ref), SGT_CODE_VETO);
  set.set_code(1, SGT_FLAG_PRESENCE(lagging), SGT_CODE_REQUIRE);
  set.set_code(2, SGT_FLAG_PRESENCE(silent[0]), SGT_CODE_VETO);
  set.set_code(3, SGT_FLAG_THRESH0(last), SGT_CODE_REQUIRE);
  set.set_code(3, SGT_FLAG_PRESENCE(lagging), SGT_CODE_VETO);
  set.set_code(4, SGT_FLAG_MULT(silent[0]), SGT_CODE_REQUIRE);
  set.set_code(5, SGT_FLAG_MULT(lagging), SGT_CODE_REQUIRE);
  set.set_code(5, SGT_FLAG_PRESENCE(silent[1]), SGT_CODE_REQUIRE);
  set.set_code(6, SGT_FLAG_MULT(last), SGT_CODE_VETO);

  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s : sources) {
    bench.make_script(s);
    bench.script[s]->set_lag(lag[s], set.preset);
  }
  bench.follow_rejoins = true;
  bench.follow_copies_ = true;
  bench.run_start(set.preset);
  bench.start_sources();
  const uint64_t start = bench.now;
  const uint64_t end = start + kSpan + 6000 + lag_most;

  // Silences in groups, the reference source's alone in one of the second to fourth groups and in about one
  // of eight later ones
  std::vector<Silence> silences;
  const uint64_t ref_group = 1 + draw(bench.rng, 3);
  uint64_t cursor = start + kWarmUp + lag_most;
  for (uint64_t group = 0; cursor < start + kSpan; ++group) {
    std::vector<int> members = {ref};
    if (group != ref_group && (group < ref_group || draw(bench.rng, 8) != 0)) {
      members = silent;
      std::shuffle(members.begin(), members.end(), bench.rng);
      members.resize(std::min<size_t>(members.size(), 1 + draw(bench.rng, 3)));
    }
    std::vector<Silence> group_silences;
    for (int s : members) {
      const uint64_t timeout = set.late_timeout[s];
      const uint64_t short_most = timeout > lag[s] + kShortSlack + 100 ? timeout - lag[s] - kShortSlack : 0;
      Silence silence;
      silence.source = s;
      silence.from = cursor + draw(bench.rng, 400);
      silence.late = s == ref || short_most == 0 || draw(bench.rng, 4) != 0;
      // A long silence outlasts the clearance of its old frames, so that a backlog is left to send
      const uint64_t long_least = std::max(timeout + kLongSlack, lag_most + 600);
      const uint64_t length =
          silence.late ? long_least + draw(bench.rng, 1500) : 100 + draw(bench.rng, short_most - 99);
      silence.until = silence.from + length;
      silence.held = draw(bench.rng, 4) != 0;
      group_silences.push_back(silence);
    }

    // The bench bounds the cutoff of a late period by the watermarks of the other sources at its rejoin, so
    // no rejoin may come while another member is silent and not yet surely late, or near another rejoin.
    // A long silence that would is lengthened past it.
    for (bool moved = true; moved;) {
      moved = false;
      for (Silence& silence : group_silences) {
        if (!silence.late) continue;
        for (const Silence& other : group_silences) {
          if (&other == &silence) continue;
          const uint64_t timeout = set.late_timeout[other.source];
          std::vector<Span> busy = {{other.from - 100, other.late ? other.from + timeout + 150 : other.until + 400}};
          if (other.late) busy.push_back({other.until - 150, other.until + 500});
          for (const Span& span : busy) {
            if (silence.until + 400 < span.from || silence.until > span.until + 100) continue;
            silence.until = span.until + 250;
            moved = true;
          }
        }
      }
    }
    uint64_t group_end = cursor;
    for (const Silence& silence : group_silences) {
      silences.push_back(silence);
      group_end = std::max(group_end, silence.until + 1500 + lag_most);
    }
    cursor = group_end + draw(bench.rng, 500);
  }

  // Primitives, a burst at one time stamp among the old ones of a held-back late silence
  std::array<std::vector<TimedPrim>, kSources> prims;
  for (int s : sources) {
    const double rate = s == ref ? kReferenceRate : kOtherRate;
    for (uint64_t coarse = start + 100; coarse < end; ++coarse)
      if (draw(bench.rng, 1000) < static_cast<uint64_t>(rate * 1000))
        prims[s].push_back({fine(coarse, static_cast<int64_t>(draw(bench.rng, 256))),
                            static_cast<uint16_t>(draw(bench.rng, 1u << 16))});
  }
  for (Silence& silence : silences) {
    const int s = silence.source;
    if (s == ref || !silence.late || !silence.held) continue;
    const uint64_t timeout = set.late_timeout[s];
    const uint64_t old_limit = silence.until - std::max(timeout + kBacklogClear, lag_most + 350);
    const uint64_t low = silence.from - lag[s];
    if (old_limit <= low + 2) continue;
    const uint64_t time = fine(low + 1 + draw(bench.rng, old_limit - low - 2), static_cast<int64_t>(draw(bench.rng, 256)));
    silence.burst = 6 + draw(bench.rng, 35);
    for (uint64_t k = 0; k < silence.burst; ++k)
      prims[s].push_back({time, static_cast<uint16_t>(draw(bench.rng, 1u << 16))});
  }
  for (int s : sources)
    std::stable_sort(prims[s].begin(), prims[s].end(),
                     [](const TimedPrim& a, const TimedPrim& b) { return tdiff(a.time, b.time) < 0; });

  // Backlogs, and the reference source quiet around every return
  std::vector<Span> quiet;
  for (Silence& silence : silences) {
    const int s = silence.source;
    if (!silence.late) {
      if (!silence.held) {
        silence.drop_from = (silence.from - lag[s]) << 8;
        silence.drop_until = (silence.until - lag[s]) << 8;
      }
      continue;
    }
    shape_silence(silence, prims[s], lag[s], set.late_timeout[s], lag_most);
    if (s == ref)
      silence.drop_until = std::max(silence.drop_until, (silence.rejoin + kQuietAfter) << 8);
    else
      quiet.push_back({silence.until - lag_most - kQuietBefore, silence.rejoin + kQuietAfter});
  }

  // Half-width writes inside the late periods of the other sources, clear of every return, of every other
  // declaration and of the reference source's silences
  std::vector<SettingWrite> writes;
  std::array<uint32_t, kSources> width_now = set.half_width;
  auto clear_of_silences = [&](uint64_t at, const Silence& own) {
    for (const Silence& other : silences) {
      if (&other == &own) continue;
      const uint64_t declared = other.from - lag[other.source] + set.late_timeout[other.source];
      if (other.source == ref && at + lag_most + 700 > other.from && at < other.rejoin + 700) return false;
      if (at + 700 > other.until && at < other.rejoin + 700) return false;
      if (at + 200 > declared && at < declared + 200) return false;
    }
    return true;
  };
  for (const Silence& silence : silences) {
    const int s = silence.source;
    if (s == ref || !silence.late || draw(bench.rng, 5) == 0) continue;
    const uint64_t declared = silence.from - lag[s] + set.late_timeout[s];
    const uint64_t first = declared + kSettingMargin;
    const uint64_t latest = silence.until > kSettingMargin + 600 ? silence.until - kSettingMargin - 600 : 0;
    if (latest <= first + 2) continue;
    uint32_t width = kWidths[draw(bench.rng, 5)];
    if (width == width_now[s]) width = width == kWidths[0] ? kWidths[4] : kWidths[0];
    const uint64_t kind = draw(bench.rng, 3);
    const uint64_t at = first + draw(bench.rng, latest - first);
    if (!clear_of_silences(at, silence)) continue;
    if (kind == 0 || kind == 2) writes.push_back({at, s, width, false});
    if (kind == 1 || kind == 2) {
      const uint64_t commit_at = kind == 1 ? at : at + (latest - at) / 2 + 1;
      if (!clear_of_silences(commit_at, silence)) continue;
      writes.push_back({commit_at, s, width, true});
      quiet.push_back({commit_at - lag_most - kStopQuiet, commit_at + kStopQuiet});
      width_now[s] = width;
    }
  }
  std::stable_sort(writes.begin(), writes.end(), [](const SettingWrite& a, const SettingWrite& b) { return a.at < b.at; });

  // HALF_WIDTH in force for a reference at the given coarse time, which lies outside every stop's quiet span
  auto width_at = [&](int s, uint64_t coarse) {
    uint32_t width = set.half_width[s];
    for (const SettingWrite& write : writes)
      if (write.commit && write.source == s && write.at <= coarse) width = write.half_width;
    return width;
  };

  // Eights on the sources other than the reference source, clear of their own silences and of the quiet spans
  std::vector<Eight> eights;
  for (uint64_t coarse = start + kWarmUp / 2; coarse + 3000 < end; coarse += kEightApart + draw(bench.rng, 300)) {
    // Most of them on the lagging source, whose frame is the last that a reference waits for
    const int s = draw(bench.rng, 4) != 0 ? lagging : others[draw(bench.rng, others.size())];
    bool clear = true;
    for (const Span& span : quiet) clear = clear && !(coarse + 200 > span.from && coarse < span.until + 200);
    for (const Silence& silence : silences) {
      if (silence.source == ref && coarse + 600 > silence.from - lag_most && coarse < silence.rejoin + 800) clear = false;
      if (silence.source == s && coarse + kEightClear + lag[s] > silence.from && coarse < silence.rejoin + kEightClear)
        clear = false;
    }
    for (const SettingWrite& write : writes)
      if (coarse + lag_most + 400 > write.at && coarse < write.at + 400) clear = false;
    if (!clear) continue;
    Eight eight;
    eight.source = s;
    eight.half_width = width_at(s, coarse);
    eight.reference = fine(coarse, static_cast<int64_t>(draw(bench.rng, 256)));
    const uint64_t pick = draw(bench.rng, 8);
    eight.in_window = pick == 0 ? 7 : pick == 1 ? 9 : 8;
    const uint64_t hw = eight.half_width;
    const uint64_t top = eight.reference + hw;
    // Apart needs room for the window below the coarse cycle of its upper edge
    eight.apart = draw(bench.rng, 4) == 0 && eight.reference - hw < (top & ~uint64_t{0xFF});
    eights.push_back(eight);
  }
  uint64_t eights_apart = 0;
  for (const Eight& eight : eights) {
    const int s = eight.source;
    const uint64_t hw = eight.half_width;
    const uint64_t low = eight.reference - hw;
    const uint64_t top = eight.reference + hw;
    const uint64_t window_high = eight.apart ? (top & ~uint64_t{0xFF}) - 1 : top;
    std::vector<TimedPrim>& list = prims[s];
    list.erase(std::remove_if(list.begin(), list.end(),
                              [&](const TimedPrim& prim) {
                                return tdiff(prim.time, low - 1024) >= 0 && tdiff(prim.time, top + 1024) <= 0;
                              }),
               list.end());
    std::vector<uint64_t> times;
    for (uint64_t k = 0; k < eight.in_window; ++k) times.push_back(low + draw(bench.rng, window_high - low + 1));
    if (draw(bench.rng, 2) == 0) times.front() = low;
    if (!eight.apart && draw(bench.rng, 2) == 0) times.back() = top;
    uint64_t beyond_low = top + 1;
    if (eight.apart) beyond_low = (top & ~uint64_t{0xFF}) + 256;
    const uint64_t beyond = 1 + draw(bench.rng, 3);
    std::vector<uint64_t> after;
    for (uint64_t k = 0; k < beyond; ++k)
      after.push_back(eight.apart ? beyond_low + draw(bench.rng, 256) : beyond_low + draw(bench.rng, 48));
    if (draw(bench.rng, 2) == 0) times.push_back(low - 1 - draw(bench.rng, 48));
    std::sort(times.begin(), times.end());
    std::sort(after.begin(), after.end());
    for (uint64_t time : times) list.push_back({time, static_cast<uint16_t>(draw(bench.rng, 1u << 16))});
    for (uint64_t time : after) list.push_back({time, static_cast<uint16_t>(draw(bench.rng, 1u << 16))});
    std::stable_sort(list.begin(), list.end(), [](const TimedPrim& a, const TimedPrim& b) { return tdiff(a.time, b.time) < 0; });
    prims[ref].push_back({eight.reference, static_cast<uint16_t>(draw(bench.rng, 1u << 16))});

    // The window goes out in one frame with the primitives beyond it, or the primitives beyond follow
    const uint64_t first_coarse = times.front() >> 8;
    if (!eight.apart) {
      bench.script[s]->hold(first_coarse, (after.back() >> 8) + lag[s] + 1);
    } else {
      ++eights_apart;
      bench.script[s]->hold(first_coarse, (times.back() >> 8) + lag[s] + 1);
      bench.script[s]->hold(top >> 8, (after.back() >> 8) + lag[s] + 40 + draw(bench.rng, 30));
    }
  }
  std::stable_sort(prims[ref].begin(), prims[ref].end(),
                   [](const TimedPrim& a, const TimedPrim& b) { return tdiff(a.time, b.time) < 0; });

  // Scripts, with what the silences and quiet spans leave out
  for (Silence& silence : silences) bench.script[silence.source]->silence(silence.from, silence.until);
  for (int s : sources) {
    for (const TimedPrim& prim : prims[s]) {
      const uint64_t sent = (prim.time >> 8) + lag[s];
      bool left_out = false;
      for (const Silence& silence : silences) {
        if (silence.source != s) continue;
        left_out = left_out || (tdiff(prim.time, silence.drop_from) >= 0 && tdiff(prim.time, silence.drop_until) < 0);
        left_out = left_out || (sent + kGuard >= silence.from && sent < silence.from);
      }
      for (const Span& span : quiet) left_out = left_out || (s == ref && span.holds(prim.time >> 8));
      if (!left_out) bench.script[s]->add(prim.time, prim.payload);
    }
  }

  std::ostringstream text;
  text << "reference source " << ref << " (HALF_WIDTH " << set.half_width[ref] << ", LATE_TIMEOUT "
       << set.late_timeout[ref] << ", lag " << lag[ref] << ", OFFSET " << set.offset[ref] << ") at 4% a cycle";
  for (int s : others)
    text << ", source " << s << " (" << set.half_width[s] << ", " << set.late_timeout[s] << ", lag " << lag[s] << ", "
         << set.offset[s] << ", MULT " << set.mult[s] << ")";
  text << " at 5%, source " << lagging << " lagging, L " << set.latency << ", preset " << hex(set.preset) << ", start "
       << hex(start) << ", silences";
  for (const Silence& silence : silences)
    text << " " << silence.source << ":{start + " << silence.from - start << "}+" << silence.until - silence.from
         << (silence.late ? " long" : " short")
         << (silence.held ? " held back in " + std::to_string(silence.frames) + " old frames" : "")
         << (silence.burst != 0 ? " with a burst of " + std::to_string(silence.burst) : "");
  text << ", HALF_WIDTH writes";
  for (const SettingWrite& write : writes)
    text << " " << write.source << ":{start + " << write.at - start << "} " << write.half_width
         << (write.commit ? " COMMIT" : " shadow");
  text << ", " << eights.size() << " eights (" << eights_apart << " with the primitives beyond in a later frame)";
  bench.stimulus = text.str();

  // Late flags some cycles after each declaration and rejoin of the model, and the writes in their cycles
  struct StatusRead {
    uint64_t at;
    int source;
    bool late;
  };
  std::vector<StatusRead> reads;
  std::array<bool, kSources> late_before{};
  uint64_t status_reads = 0;
  uint64_t writes_late = 0;
  const Run& run = bench.runs_.back();
  while (bench.now < end) {
    bench.run(1);
    for (int s : sources) {
      const bool late = run.decision.is_late(s);
      if (late != late_before[s]) reads.push_back({bench.cycle + (late ? 16 : 2), s, late});
      late_before[s] = late;
    }
    for (SettingWrite& write : writes) {
      if (write.done || bench.now < write.at) continue;
      write.done = true;
      writes_late += run.decision.is_late(write.source);
      if (write.commit) {
        Settings next = bench.settings;
        next.half_width[write.source] = write.half_width;
        bench.commit_stopped(next);
      } else {
        bench.shadow_half_width(write.source, write.half_width);
      }
    }
    if (!reads.empty() && reads.front().at <= bench.cycle) {
      const StatusRead due = reads.front();
      reads.erase(reads.begin());
      const std::string when = due.late ? "16 cycles after its declaration" : "2 cycles after its rejoin";
      expect_late_status(bench, due.source, due.late, when);
      ++status_reads;
    }
  }
  bench.drain();

  // Every long silence a late period ended by a rejoin
  uint64_t periods = 0;
  uint64_t ahead = 0;
  for (int s : sources) {
    uint64_t long_silences = 0;
    for (const Silence& silence : silences) long_silences += silence.source == s && silence.late;
    const auto& episodes = run.decision.late_episodes(s);
    bool rejoined = episodes.size() == long_silences;
    for (const sgt_model::DecisionLateEpisode& episode : episodes) {
      rejoined = rejoined && episode.rejoined;
      // The frontier lies at or below the lagging source's watermark, which never turns late
      uint64_t horizon = 0;
      bool seen = false;
      for (const FrameCommit& frame : run.frames[lagging])
        if (frame.cycle + 5 <= episode.declared_cycle) {
          horizon = frame.watermark;
          seen = true;
        }
      const bool before_frontier = s != ref && s != lagging && seen && tdiff(episode.watermark, horizon) > 0;
      ahead += before_frontier;
      std::printf("source %d declared late in cycle %" PRIu64 "%s, rejoining commit in cycle %" PRIu64 " (model)\n", s,
                  episode.declared_cycle, before_frontier ? " with its watermark ahead of the frontier" : "",
                  episode.rejoin_cycle);
    }
    if (!rejoined)
      bench.fail(bench.stimulus, "one late period of source " + std::to_string(s) + " for each of its " +
                                     std::to_string(long_silences) + " long silences, each ended by a rejoin (model)",
                 std::to_string(episodes.size()) + " periods");
    periods += episodes.size();
  }
  expect_quiet_rejoins(bench);

  uint64_t counted = 0;
  for (int s : others) {
    const Bench::DiscardRange want = bench.late_discards(0, s, run.start_cycle, ~0ULL);
    counted += want.low;
  }
  uint64_t eight_beyond = 0;
  uint64_t eight_clear = 0;  // with the primitives beyond in the covering frame and the truncated bit clear
  uint64_t eight_set = 0;    // with them in a later frame and the bit set
  for (const DecisionResult& result : run.decision.decide(nullptr)) {
    for (const Eight& eight : eights) {
      const uint16_t bit = static_cast<uint16_t>(1u << eight.source);
      if (result.ref_time != eight.reference || !(result.eight & bit) || (result.truncated_free & bit)) continue;
      ++eight_beyond;
      eight_clear += !eight.apart && !(result.truncated & bit);
      eight_set += eight.apart && (result.truncated & bit);
    }
  }
  bench.figure("late periods (model)", static_cast<double>(periods), "> 1");
  bench.figure("late declarations with the watermark ahead of the frontier (model)", static_cast<double>(ahead), "> 0");
  bench.figure("late-period primitives counted as discarded (model)", static_cast<double>(counted), "> 0");
  bench.figure("HALF_WIDTH writes while the source is late", static_cast<double>(writes_late), "as written");
  bench.figure("eights planned", static_cast<double>(eights.size()), "> 0");
  bench.figure("references with exactly eight of an eight's source in range and the truncated bit decided (model)",
               static_cast<double>(eight_beyond), "> 0");
  bench.figure("of those, with the primitives beyond in the covering frame and the bit clear (model)",
               static_cast<double>(eight_clear), "> 0");
  bench.figure("of those, with the primitives beyond in a later frame and the bit set (model)",
               static_cast<double>(eight_set), "as drawn");
  bench.figure("SOURCE_STATUS reads after a declaration or a rejoin", static_cast<double>(status_reads), "> 0");
  if (periods < 2 || ahead == 0 || counted == 0 || eight_clear == 0 || writes_late != writes.size())
    bench.fail(bench.stimulus,
               "several late periods, one declared ahead of the frontier, primitives of them below their cutoff, "
               "every HALF_WIDTH write inside a late period and references with exactly eight in range, all in the "
               "covering frame (model)",
               std::to_string(periods) + " periods, " + std::to_string(ahead) + " ahead, " + std::to_string(counted) +
                   " counted, " + std::to_string(writes_late) + " of " + std::to_string(writes.size()) +
                   " writes while late, " + std::to_string(eight_clear) + " references with an eight and the bit clear");
  traffic_verify(bench, true);
  for (int s : sources) expect_late_status(bench, s, false, "at the end");
  bench.figure("reference primitives skipped (counter)", bench.read(SGT_REF_SKIPPED), "as the model");
  bench.pass();
}

const TestRegistrar kLagTests({
    {"late_lag_mix", test_late_lag_mix},
});

}  // namespace
}  // namespace sgt_top
