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
constexpr uint64_t kCutoffClear = 150;     // cycles from the cutoff of a rejoin to the primitives kept after it
constexpr uint64_t kStopQuiet = 300;       // cycles on either side of a COMMIT while stopped, beyond the lag
constexpr uint64_t kSettingMargin = 80;    // cycles of a setting write from the ends of the late period
constexpr uint64_t kEightApart = 300;      // cycles between the references of two eights, at the least
constexpr uint64_t kEightClear = 1500;     // cycles from an eight to a silence of its source
constexpr uint64_t kOffsetMost = 2457600;  // fine steps
constexpr uint32_t kWidths[] = {64, 128, 256, 512, 768};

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
  const std::vector<int> sources = random_sources(bench, count);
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

  const uint64_t start = silences_start(bench, set, sources, lag);
  const uint64_t end = start + kSpan + 6000 + lag_most;

  // Silences, longer or shorter than LATE_TIMEOUT less the lag. A long silence outlasts the clearance of its old
  // frames, so that a backlog is left to send.
  auto draw_kind = [&](Silence& silence) {
    const int s = silence.source;
    const uint64_t timeout = set.late_timeout[s];
    const uint64_t short_most = timeout > lag[s] + kShortSlack + 100 ? timeout - lag[s] - kShortSlack : 0;
    silence.late = s == ref || short_most == 0 || draw(bench.rng, 4) != 0;
    const uint64_t long_least = std::max(timeout + kLongSlack, lag_most + 600);
    const uint64_t length =
        silence.late ? long_least + draw(bench.rng, 1500) : 100 + draw(bench.rng, short_most - 99);
    silence.until = silence.from + length;
    silence.held = draw(bench.rng, 4) != 0;
  };
  std::vector<Silence> silences =
      plan_silences(bench, set, silent, start + kWarmUp + lag_most, start + kSpan, lag_most, draw_kind);

  // Primitives, a burst at one time stamp among the old ones of a held-back late silence
  std::array<std::vector<TimedPrim>, kSources> prims;
  for (int s : sources) prims[s] = random_prims(bench, s == ref ? kReferenceRate : kOtherRate, start + 100, end);
  for (Silence& silence : silences) {
    const int s = silence.source;
    if (s == ref || !silence.late || !silence.held) continue;
    const uint64_t old_limit = backlog_limit(silence, set.late_timeout[s], lag_most + 350);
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

  // Backlogs, and the reference source quiet around every return. Primitives kept after a rejoin start 150
  // cycles above its cutoff, which the frontier of the most lagging source sets, so that every primitive of the
  // period lies clear of it.
  std::vector<Span> quiet = shape_backlogs(silences, prims, lag, set, lag_most);
  for (Silence& silence : silences)
    if (silence.late && silence.held)
      silence.drop_until = std::max(silence.drop_until, (silence.rejoin + kCutoffClear - lag_most) << 8);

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
  script_silences(bench, sources, silences, prims, lag, quiet);

  std::ostringstream text;
  text << "reference source " << ref << " (HALF_WIDTH " << set.half_width[ref] << ", LATE_TIMEOUT "
       << set.late_timeout[ref] << ", lag " << lag[ref] << ", OFFSET " << set.offset[ref] << ") at 4% a cycle";
  for (int s : others)
    text << ", source " << s << " (" << set.half_width[s] << ", " << set.late_timeout[s] << ", lag " << lag[s] << ", "
         << set.offset[s] << ", MULT " << set.mult[s] << ")";
  text << " at 5%, source " << lagging << " lagging, L " << set.latency << ", preset " << hex(set.preset) << ", start "
       << hex(start);
  describe_silences(text, silences, start);
  text << ", HALF_WIDTH writes";
  for (const SettingWrite& write : writes)
    text << " " << write.source << ":{start + " << write.at - start << "} " << write.half_width
         << (write.commit ? " COMMIT" : " shadow");
  text << ", " << eights.size() << " eights (" << eights_apart << " with the primitives beyond in a later frame)";
  bench.stimulus = text.str();

  // Late flags some cycles after each declaration and rejoin of the model, and the writes in their cycles
  LateStatusReads reads(sources);
  uint64_t writes_late = 0;
  const Run& run = bench.runs_.back();
  while (bench.now < end) {
    bench.run(1);
    reads.note_changes(bench);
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
    reads.read_due(bench);
  }
  bench.drain();

  // Every long silence a late period ended by a rejoin
  uint64_t periods = 0;
  uint64_t ahead = 0;
  for (int s : sources) {
    // The frontier lies at or below the lagging source's watermark, which never turns late
    auto note = [&](const sgt_model::DecisionLateEpisode& episode) {
      uint64_t horizon = 0;
      bool seen = false;
      for (const FrameCommit& frame : run.frames[lagging])
        if (frame.cycle + 5 <= episode.declared_cycle) {
          horizon = frame.watermark;
          seen = true;
        }
      const bool before_frontier = s != ref && s != lagging && seen && tdiff(episode.watermark, horizon) > 0;
      ahead += before_frontier;
      return std::string(before_frontier ? " with its watermark ahead of the frontier" : "");
    };
    periods += expect_late_periods(bench, s, silences, note);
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
  bench.figure("SOURCE_STATUS reads after a declaration or a rejoin", static_cast<double>(reads.count()), "> 0");
  if (periods < 2 || ahead == 0 || counted == 0 || eight_clear == 0 || writes_late != writes.size())
    bench.fail(bench.stimulus,
               "several late periods, one declared ahead of the frontier, primitives of them below their cutoff, "
               "every HALF_WIDTH write inside a late period and references with exactly eight in range, all in the "
               "covering frame (model)",
               std::to_string(periods) + " periods, " + std::to_string(ahead) + " ahead, " + std::to_string(counted) +
                   " counted, " + std::to_string(writes_late) + " of " + std::to_string(writes.size()) +
                   " writes while late, " + std::to_string(eight_clear) + " references with an eight and the bit clear");
  verify_late_run(bench, sources);
  bench.pass();
}

const TestRegistrar kLagTests({
    {"late_lag_mix", test_late_lag_mix},
});

}  // namespace
}  // namespace sgt_top
