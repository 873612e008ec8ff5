#include "decision_model.h"

#include <algorithm>
#include <cstdio>

namespace sgt_model {

const char* decision_outcome_name(DecisionOutcome outcome) {
  switch (outcome) {
    case DecisionOutcome::kNoMatch:
      return "no match";
    case DecisionOutcome::kPrescaled:
      return "prescaled";
    case DecisionOutcome::kCandidate:
      return "candidate";
    case DecisionOutcome::kInhibit:
      return "inhibit";
  }
  return "?";
}

std::string decision_hex(uint64_t value, int digits) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return text;
}

void DecisionModel::configure(const DecisionSettings& settings) { settings_ = settings; }

// FIFO SIDE

void DecisionModel::run_start(uint64_t preset_coarse, uint64_t cycle) {
  for (int s = 0; s < kDecisionSources; ++s) {
    committed_[s].clear();
    gaps_[s].clear();
    episodes_[s].clear();
    watermark_[s] = (preset_coarse << 8) & kDecisionTimeMask;
    history_[s].assign(1, {cycle, watermark_[s]});
    last_commit_cycle_[s] = cycle;
    gap_open_[s] = false;
    late_[s] = false;
    commit_cycle_[s].clear();
    commit_late_[s].clear();
  }
  frontier_start_ = cycle;
  frontier_base_ = (preset_coarse << 8) & kDecisionTimeMask;
  frontier_low_ = frontier_base_;
  frontier_high_ = frontier_base_;
  horizon_ = frontier_base_;
  frontier_low_history_.clear();
  frontier_high_history_.clear();
  horizon_history_.clear();
  boundary_open_ = false;
  frontier_moved_cycle_ = UINT64_MAX;
}

bool DecisionModel::watermark_valid(int source, uint64_t cycle) const {
  return cycle - last_commit_cycle_[source] < settings_.arrival_window;
}

void DecisionModel::open_gap(int source, uint64_t now_coarse, uint64_t cycle) {
  if (gap_open_[source]) return;
  uint64_t start = watermark_[source];
  if (!watermark_valid(source, cycle)) {
    start = decision_time_add(now_coarse << 8, -static_cast<int64_t>(settings_.arrival_window) * 256);
  }
  gaps_[source].push_back({start, 0, true});
  gap_open_[source] = true;
}

void DecisionModel::commit(int source, const std::vector<DecisionPrim>& prims,
                           uint64_t heartbeat_watermark, bool sequence_gap, uint64_t now_coarse,
                           uint64_t cycle) {
  (void)now_coarse;
  uint64_t first = prims.empty() ? heartbeat_watermark : prims.front().time;
  if (gap_open_[source]) {
    gaps_[source].back().stop = first;
    gaps_[source].back().open = false;
    gap_open_[source] = false;
  } else if (sequence_gap) {
    gaps_[source].push_back({watermark_[source], first, false});
  }

  uint64_t mark = watermark_[source];
  if (!watermark_valid(source, cycle)) mark = heartbeat_watermark;
  if (decision_time_diff(heartbeat_watermark, mark) > 0) mark = heartbeat_watermark;
  if (!prims.empty() && decision_time_diff(prims.back().time, mark) > 0) mark = prims.back().time;
  watermark_[source] = mark;
  history_[source].push_back({cycle, mark});
  last_commit_cycle_[source] = cycle;
  for (const DecisionPrim& prim : prims) {
    committed_[source].push_back(prim);
    commit_cycle_[source].push_back(cycle);
    commit_late_[source].push_back(late_[source]);
  }
}

void DecisionModel::abort(int source, uint64_t now_coarse, uint64_t cycle) {
  open_gap(source, now_coarse, cycle);
}

void DecisionModel::link_down(int source, uint64_t now_coarse, uint64_t cycle) {
  open_gap(source, now_coarse, cycle);
}

// LATE SOURCES

void DecisionModel::tick(uint64_t now_coarse, uint64_t cycle) {
  for (int s = 0; s < settings_.num_sources; ++s) {
    if (!enabled(s) || late_[s]) continue;
    bool valid = watermark_valid(s, cycle);
    const uint64_t mark = counted_watermark(s, cycle);
    int64_t age = decision_time_diff(now_coarse << 8, mark);
    if (!valid || age > static_cast<int64_t>(settings_.late_timeout[s]) * 256) {
      late_[s] = true;
      episodes_[s].push_back({cycle, mark, valid, false, 0, 0});
    }
  }

  // Spill boundary with every enabled source late
  if (boundary_open_ && decision_time_diff(frontier_low_, boundary_) >= 0) boundary_open_ = false;
  if (boundary_open_ && cycle > boundary_cycle_) {
    bool all_late = true;
    for (int s = 0; s < settings_.num_sources; ++s)
      if (enabled(s) && !late_[s]) all_late = false;
    if (all_late) {
      if (decision_time_diff(boundary_, frontier_low_) > 0) frontier_low_ = boundary_;
      if (decision_time_diff(boundary_, frontier_high_) > 0) frontier_high_ = boundary_;
      boundary_open_ = false;
      frontier_moved_cycle_ = cycle;
    }
  }

  // Frontier bounds
  const int ref = settings_.ref_source;
  bool any = false;
  uint64_t horizon = 0;
  for (int s = 0; s < settings_.num_sources; ++s) {
    if (s == ref || !enabled(s) || late_[s]) continue;
    if (!any || decision_time_diff(watermark_[s], horizon) < 0) horizon = watermark_[s];
    any = true;
  }
  if (any) horizon_ = horizon;
  if (late_[ref]) {
    if (any && decision_time_diff(horizon, frontier_high_) > 0) frontier_high_ = horizon;
    if (any && decision_time_diff(horizon, frontier_low_) > 0) frontier_low_ = horizon;
  } else if (decision_time_diff(watermark_[ref], frontier_high_) > 0) {
    frontier_high_ = watermark_[ref];
  }
  while (frontier_low_history_.size() + frontier_start_ <= cycle) {
    frontier_low_history_.push_back(frontier_low_);
    frontier_high_history_.push_back(frontier_high_);
    horizon_history_.push_back(horizon_);
  }
}

// The late condition sees a commit from leads_.rejoin cycles after it, and the run start at once.
uint64_t DecisionModel::counted_watermark(int source, uint64_t cycle) const {
  const auto& history = history_[source];
  if (history.empty()) return watermark_[source];
  for (size_t i = history.size(); i-- > 1;)
    if (history[i].first + leads_.rejoin <= cycle) return history[i].second;
  return history.front().second;
}

// Commits that the declaration of the open period found still on their way, so they count after it
std::vector<uint64_t> DecisionModel::commits_after_declaration(int source) const {
  std::vector<uint64_t> cycles;
  if (!late_[source] || episodes_[source].empty()) return cycles;
  const uint64_t declared = episodes_[source].back().declared_cycle;
  const auto& history = history_[source];
  for (size_t i = 1; i < history.size(); ++i)
    if (history[i].first <= declared && history[i].first + leads_.rejoin > declared) cycles.push_back(history[i].first);
  return cycles;
}

// A declaration by age follows the counted watermark and now of its cycle exactly, so a commit is called
// on either side of it. One by an invalid watermark keeps a margin, because the cycle in which the
// receiver's timer counts for the late condition is not given.
uint64_t DecisionModel::declare_margin(const DecisionLateEpisode& episode) const {
  return episode.watermark_valid ? 0 : kDecisionDeclareMargin;
}

void DecisionModel::end_period(int source, uint64_t cycle) {
  if (!late_[source] || episodes_[source].empty()) return;
  episodes_[source].back().end_cycle = cycle;
  late_[source] = false;
}

void DecisionModel::disable(int source, uint64_t cycle) {
  disabled_ |= 1u << source;
  end_period(source, cycle);
}

void DecisionModel::run_end(uint64_t cycle) {
  for (int s = 0; s < kDecisionSources; ++s) {
    if (late_[s] && !episodes_[s].empty()) episodes_[s].back().run_ended = true;
    end_period(s, cycle);
  }
}

// The rule holds from the first cycle after a commit that counts after the declaration, or from the
// cycle in which a later commit counts, while the watermark is valid and within the timeout. It must hold
// for four cycles, and the watermark only ages in them, so its age in the last of them decides. A commit
// within the declaration's margin, or an age near the timeout, is not called. The commit can precede the
// declaration by less than leads_.rejoin cycles, and its watermark is then the one of its own cycle.
DecisionRejoin DecisionModel::rejoin_due(int source, uint64_t now_coarse, uint64_t cycle, uint64_t* rejoin_lead) const {
  if (!late_[source] || episodes_[source].empty()) return DecisionRejoin::kNo;
  if (cycle >= last_commit_cycle_[source] && !watermark_valid(source, cycle)) return DecisionRejoin::kNo;
  const DecisionLateEpisode& episode = episodes_[source].back();
  const uint64_t declared = episode.declared_cycle;
  const uint64_t window = declare_margin(episode);
  const uint64_t counts = cycle + leads_.rejoin;
  if (window == 0 ? counts <= declared : counts + window < declared) return DecisionRejoin::kNo;
  bool earlier = false;
  for (const auto& entry : history_[source])
    if (entry.first < cycle && entry.first + leads_.rejoin > declared + window) earlier = true;
  bool unclear = false;
  if (!earlier && counts <= declared + window) unclear = true;
  const uint64_t first = earlier ? counts : counts + 1;
  const uint64_t last = first + kDecisionRejoinHold - 1;
  const int64_t age = decision_time_diff((now_coarse + (last - cycle)) << 8, watermark_at(source, cycle));
  const int64_t limit = static_cast<int64_t>(settings_.late_timeout[source]) * 256;
  const int64_t margin = static_cast<int64_t>(kDecisionDeclareMargin) * 256;
  if (age > limit + margin) return DecisionRejoin::kNo;
  if (age > limit - margin) unclear = true;
  if (rejoin_lead != nullptr) *rejoin_lead = last + 1 - cycle;
  return unclear ? DecisionRejoin::kUnclear : DecisionRejoin::kYes;
}

void DecisionModel::rejoin(int source, uint64_t boundary) { rejoin(source, boundary, last_commit_cycle_[source]); }

void DecisionModel::rejoin(int source, uint64_t boundary, uint64_t commit_cycle) {
  if (!late_[source] || episodes_[source].empty()) return;
  episodes_[source].back().rejoined = true;
  episodes_[source].back().rejoin_boundary = boundary;
  episodes_[source].back().rejoin_cycle = commit_cycle;
  late_[source] = false;
}

// Late in the cycle with no commit that counts after the declaration, so that no rejoin can have happened
bool DecisionModel::surely_late(int source, uint64_t cycle) const {
  uint64_t declared = UINT64_MAX;
  for (const DecisionLateEpisode& episode : episodes_[source])
    if (episode.declared_cycle <= cycle) declared = episode.declared_cycle;
  if (declared == UINT64_MAX) return false;
  const auto& history = history_[source];
  for (size_t i = 1; i < history.size(); ++i)
    if (history[i].first + leads_.rejoin > declared && history[i].first <= cycle) return false;
  return true;
}

// Lower bound of the frontier in a cycle: the bound of the margin before, or a reference whose window every
// other source not late had passed by then, since it was started and the frontier lies at the next one. A
// late source never holds a reference back, so the source given is left out. References committed while the
// reference source was late are not started. When no reference committed by then is left to start, the
// frontier is at least the smallest watermark of the sources that can take part, since a later reference
// lies at or above the reference source's watermark.
uint64_t DecisionModel::frontier_floor(uint64_t cycle, int except) const {
  const uint64_t before = cycle >= kDecisionFrontierMargin ? cycle - kDecisionFrontierMargin : 0;
  uint64_t floor = frontier_low(before);
  const int ref = settings_.ref_source;
  auto watermarks = [&](uint64_t at_least) {
    bool any = false;
    uint64_t smallest = 0;
    for (int s = 0; s < settings_.num_sources; ++s) {
      if (s == except || !enabled(s) || surely_late(s, before)) continue;
      const uint64_t mark = watermark_at(s, before);
      if (!any || decision_time_diff(mark, smallest) < 0) smallest = mark;
      any = true;
    }
    return any && decision_time_diff(smallest, at_least) > 0 ? smallest : at_least;
  };
  bool latest = true;
  for (size_t i = committed_[ref].size(); i-- > 0;) {
    if (commit_cycle_[ref][i] > before || commit_late_[ref][i]) continue;
    const uint64_t time = committed_[ref][i].time;
    if (decision_time_diff(time, floor) <= 0) break;
    bool started = true;
    for (int s = 0; s < settings_.num_sources && started; ++s) {
      if (s == except || !enabled(s) || surely_late(s, before)) continue;
      started = ready_cycle(s, decision_time_add(time, settings_.half_width[s])) <= before;
    }
    if (started) return latest ? watermarks(time) : time;
    latest = false;
  }
  return latest ? watermarks(floor) : floor;
}

// A source that may be late near the cycle holds no reference back
bool DecisionModel::maybe_late(int source, uint64_t cycle) const {
  for (const DecisionLateEpisode& episode : episodes_[source]) {
    if (episode.declared_cycle > cycle + kDecisionFrontierMargin) break;
    if (!episode.rejoined || episode.rejoin_cycle + kDecisionFrontierMargin >= cycle) return true;
  }
  return false;
}

// Upper bound of the frontier in a cycle: the first committed reference that some source surely taking part
// holds back until after the margin, since it cannot have been started. It applies while the reference
// source is surely not late, and the source given is left out.
uint64_t DecisionModel::frontier_ceiling(uint64_t cycle, int except, uint64_t high) const {
  const int ref = settings_.ref_source;
  if (maybe_late(ref, cycle)) return high;
  const uint64_t after = cycle + kDecisionRejoinMargin;
  const uint64_t floor = frontier_floor(cycle, except);
  const std::vector<DecisionPrim>& refs = committed_[ref];
  size_t first = 0;
  size_t last = refs.size();
  while (first < last) {
    const size_t middle = first + (last - first) / 2;
    if (decision_time_diff(refs[middle].time, floor) < 0)
      first = middle + 1;
    else
      last = middle;
  }
  for (size_t i = first; i < refs.size(); ++i) {
    if (commit_cycle_[ref][i] > cycle) break;
    const uint64_t time = refs[i].time;
    if (decision_time_diff(time, high) >= 0) break;
    for (int s = 0; s < settings_.num_sources; ++s) {
      if (s == except || !enabled(s) || maybe_late(s, cycle)) continue;
      if (ready_cycle(s, decision_time_add(time, settings_.half_width[s])) > after) return time;
    }
  }

  // With no reference waiting, the smaller of the reference source's watermark and the horizon
  for (int s = 0; s < settings_.num_sources; ++s) {
    if (s == except || !enabled(s) || maybe_late(s, cycle)) continue;
    const uint64_t mark = watermark_at(s, after);
    if (decision_time_diff(mark, high) < 0) high = mark;
  }
  return high;
}

uint64_t DecisionModel::watermark_at(int source, uint64_t cycle) const {
  const auto& history = history_[source];
  auto found = std::upper_bound(history.begin(), history.end(), cycle,
                                [](uint64_t at, const std::pair<uint64_t, uint64_t>& entry) { return at < entry.first; });
  return found == history.begin() ? watermark_[source] : std::prev(found)->second;
}

// LATE DISCARDS

void DecisionModel::shadow_half_width(const std::array<uint32_t, kDecisionSources>& half_width, uint64_t cycle) {
  shadow_half_width_.push_back({cycle, half_width});
}

void DecisionModel::force_half_width(const std::array<uint32_t, kDecisionSources>& half_width, uint64_t cycle) {
  force_half_width_.push_back({cycle, half_width});
}

uint64_t DecisionModel::force_width(int source, uint64_t cycle) const {
  uint64_t width = settings_.half_width[source];
  for (const auto& [from, half_width] : force_half_width_)
    if (from <= cycle) width = half_width[source];
  return width;
}

uint64_t DecisionModel::discard_half_width(int source, uint64_t cycle) const {
  uint64_t shadow = 0;
  for (const auto& [from, half_width] : shadow_half_width_)
    if (from <= cycle) shadow = half_width[source];
  return std::max(force_width(source, cycle), shadow);
}

// Highest cutoff bound of a period ending in the given cycle, from the frontier bound there. While the source
// is late its cutoff uses the HALF_WIDTH in force, and in the cycles before the switch the larger of it and
// the shadow one. The design may declare the source a few cycles before the model, so the low bound takes the
// larger one up to the switch and the high bound the one in force from the declaration on. A half-width that
// changes within the period splits it, and each earlier part has its highest cutoff in its last cycle.
uint64_t DecisionModel::period_cutoff(int source, uint64_t declared, uint64_t end, uint64_t frontier, bool low) const {
  auto width = [&](uint64_t cycle) {
    return low && cycle < declared + kDecisionCutoffSwitch ? discard_half_width(source, cycle)
                                                          : force_width(source, cycle);
  };
  uint64_t cutoff = decision_time_add(frontier, -static_cast<int64_t>(width(end)));
  std::vector<uint64_t> lasts;
  for (const auto* changes : {&shadow_half_width_, &force_half_width_})
    for (const auto& entry : *changes)
      if (entry.first > declared && entry.first <= end) lasts.push_back(entry.first - 1);
  if (declared + kDecisionCutoffSwitch <= end) lasts.push_back(declared + kDecisionCutoffSwitch - 1);
  for (const uint64_t last : lasts) {
    const uint64_t bound = low ? frontier_floor(last, source) : frontier_ceiling(last, source, frontier_high_at(last));
    const uint64_t earlier = decision_time_add(bound, -static_cast<int64_t>(width(last)));
    if (decision_time_diff(earlier, cutoff) > 0) cutoff = earlier;
  }
  return cutoff;
}

// Upper bound of the frontier as the merge sees it in a cycle, allowing for its pipeline
uint64_t DecisionModel::frontier_high_at(uint64_t cycle) const {
  uint64_t high = frontier_base_;
  if (!frontier_high_history_.empty()) high = frontier_high_history_.back();
  frontier_high(cycle + kDecisionFrontierMargin, &high);
  return high;
}

// First cycle from the given one in which a running bound of the frontier lies above the time, all ones
// when it never does. The bounds never move back.
uint64_t DecisionModel::first_cycle_above(const std::vector<uint64_t>& history, uint64_t from, uint64_t time) const {
  size_t low = from > frontier_start_ ? static_cast<size_t>(from - frontier_start_) : 0;
  size_t high = history.size();
  if (low >= high) return UINT64_MAX;
  while (low < high) {
    const size_t middle = low + (high - low) / 2;
    if (decision_time_diff(history[middle], time) > 0)
      high = middle;
    else
      low = middle + 1;
  }
  return low == history.size() ? UINT64_MAX : frontier_start_ + low;
}

// With one half-width, C is the frontier minus the half-width in the rejoin cycle, since the frontier never
// moves back. It lies at or above the frontier floor of the rejoining commit, and the rejoining watermark
// may lie on either side of it. A primitive is certain only when both bounds of C give it the same side.
// A period that a disable or a run start ended keeps the cycle of its end.
std::vector<DecisionDiscard> DecisionModel::period_discards(int source, uint64_t end_cycle) const {
  std::vector<DecisionDiscard> list;
  if (source == settings_.ref_source) return list;
  const std::vector<DecisionPrim>& prims = committed_[source];

  for (size_t period = 0; period < episodes_[source].size(); ++period) {
    const DecisionLateEpisode& episode = episodes_[source][period];
    const uint64_t declared = episode.declared_cycle;
    const bool ended = !episode.rejoined && episode.end_cycle != UINT64_MAX;
    const uint64_t end = episode.rejoined ? episode.rejoin_cycle : ended ? std::min(episode.end_cycle, end_cycle) : end_cycle;
    // The model takes a frame in its trailer cycle. Frames whose watermarks and primitives count for the merge
    // only after a run start cannot move the cutoff or be discarded in the period it ends, and the receiver
    // drops those of the last cycles before it.
    const uint64_t counted_until =
        episode.run_ended ? (end >= kDecisionMergeLead ? end - kDecisionMergeLead : 0) : UINT64_MAX;
    // Narrowest and widest half-width of the cutoff in the period, for the cycles in which it passes a primitive
    uint64_t narrow = force_width(source, declared);
    uint64_t wide = narrow;
    for (const auto& entry : force_half_width_) {
      if (entry.first <= declared || entry.first > end) continue;
      narrow = std::min<uint64_t>(narrow, entry.second[source]);
      wide = std::max<uint64_t>(wide, entry.second[source]);
    }

    // Cutoff bounds per candidate rejoin commit, or at the end of a period without one
    struct Candidate {
      uint64_t cycle;
      uint64_t cutoff_low;
      uint64_t cutoff_high;
    };
    std::vector<Candidate> candidates;
    if (episode.rejoined) {
      const uint64_t cycle = episode.rejoin_cycle;
      const uint64_t high = frontier_ceiling(cycle, source, frontier_high_at(cycle));
      candidates.push_back({cycle, period_cutoff(source, declared, cycle, frontier_floor(cycle, source), true),
                            period_cutoff(source, declared, cycle, high, false)});
    } else {
      const uint64_t settled = end >= kDecisionFrontierMargin ? end - kDecisionFrontierMargin : 0;
      uint64_t high = frontier_high_at(end);
      if (episode.run_ended) frontier_high(counted_until, &high);
      candidates.push_back({end, period_cutoff(source, declared, settled, frontier_floor(settled, source), true),
                            period_cutoff(source, declared, end, frontier_ceiling(end, source, high), false)});
    }
    if (candidates.empty()) continue;

    const uint64_t margin = declare_margin(episode);
    for (size_t i = 0; i < prims.size(); ++i) {
      const uint64_t commit = commit_cycle_[source][i];
      if (commit > end) continue;
      if (margin == 0 ? commit + leads_.rejoin <= declared : commit + margin < declared) continue;
      const uint64_t t = prims[i].time;
      const bool near_declaration = margin != 0 && commit <= declared + margin;
      bool everywhere = !near_declaration;
      bool somewhere = false;
      for (const Candidate& candidate : candidates) {
        const bool in_period = episode.rejoined ? commit <= candidate.cycle : commit < end && commit <= counted_until;
        const bool below_low = decision_time_diff(t, candidate.cutoff_low) < 0;
        const bool below_high = decision_time_diff(t, candidate.cutoff_high) < 0;
        everywhere = everywhere && in_period && below_low;
        somewhere = somewhere || (in_period && below_high);
      }
      // A period without a rejoin counts only what the cutoff passed a few cycles before it ended
      if (!episode.rejoined && commit + kDecisionFrontierMargin > end) everywhere = false;
      if (!somewhere) continue;

      const uint64_t passed_high =
          first_cycle_above(frontier_high_history_, commit, decision_time_add(t, static_cast<int64_t>(narrow)));
      const uint64_t passed_low =
          first_cycle_above(frontier_low_history_, commit, decision_time_add(t, static_cast<int64_t>(wide)));
      // Counted after the cutoff passed it, or after the rejoin
      const uint64_t latest_start = episode.rejoined ? episode.rejoin_cycle : end;
      DecisionDiscard discard{source, t, std::min(std::max(commit, passed_high), latest_start),
                              end + (episode.rejoined ? kDecisionFrontierMargin : 0), everywhere, period};
      discard.commit_cycle = commit;
      discard.run_ended = ended && episode.run_ended;
      if (passed_low != UINT64_MAX) discard.last_cycle = std::min(discard.last_cycle, passed_low + kDecisionFrontierMargin);
      if (discard.last_cycle < discard.first_cycle) discard.last_cycle = discard.first_cycle;
      list.push_back(discard);
    }
  }
  return list;
}

namespace {

// Cycles of counts made at a given pace in the order given, none before its ready cycle
struct CountQueue {
  explicit CountQueue(uint64_t pace) : per_cycle(pace) {}
  uint64_t per_cycle;
  uint64_t cycle = 0;
  uint64_t used = 0;
  bool any = false;

  uint64_t next(uint64_t ready) {
    if (!any || ready > cycle) {
      cycle = ready;
      used = 0;
      any = true;
    } else if (used == per_cycle) {
      ++cycle;
      used = 0;
    }
    ++used;
    return cycle;
  }
};

}  // namespace

// CATCH-UP

// The counts of a period follow every count of the earlier periods that still runs at its declaration.
// When such a waiting period has rejoined and the source is declared late again before that count has
// ended, the waiting period counts nothing. The interface leaves open what a later declaration within
// the same count does once a period has been dropped, so the period before it is not called.
//
// The interface bounds the pace of a catch-up only from above, so the latest cycles assume one count a
// cycle from the last ready cycle of each, plus the delay a count beyond three can take.
std::vector<DecisionDiscard> DecisionModel::count_periods(int source, uint64_t end_cycle,
                                                          std::vector<DecisionPeriodCount>* periods) const {
  const std::vector<DecisionDiscard> all = period_discards(source, end_cycle);
  const std::vector<DecisionLateEpisode>& episodes = episodes_[source];
  std::vector<DecisionPeriodCount> counts(episodes.size());
  std::vector<DecisionDiscard> list;
  CountQueue low(kDecisionCountsPerCycle);
  CountQueue high(kDecisionSlowestCountsPerCycle);
  bool dropped_in_count = false;
  size_t first = 0;

  for (size_t period = 0; period < episodes.size(); ++period) {
    DecisionPeriodCount& count = counts[period];
    count.declared_cycle = episodes[period].declared_cycle;
    size_t last = first;
    while (last < all.size() && all[last].period == period) ++last;

    // Waiting on the earlier count
    const uint64_t end_low = low.any ? low.cycle : 0;
    const uint64_t end_high = high.any ? high.cycle + kDecisionCountDelay : 0;
    const bool surely_waits = low.any && count.declared_cycle + kDecisionDeclareMargin < end_low;
    const bool may_wait = high.any && count.declared_cycle <= end_high + kDecisionDeclareMargin;
    if (!may_wait) dropped_in_count = false;
    count.waiting = surely_waits;

    // Dropped by the next declaration
    if (may_wait && episodes[period].rejoined && period + 1 < episodes.size()) {
      const uint64_t next = episodes[period + 1].declared_cycle;
      const bool surely_before = next + kDecisionDeclareMargin < end_low;
      const bool maybe_before = next <= end_high + kDecisionDeclareMargin;
      count.dropped = surely_waits && surely_before && !dropped_in_count;
      count.unclear = maybe_before && !count.dropped;
      if (maybe_before) dropped_in_count = true;
    }
    const bool dropped = count.dropped;
    const bool unclear = count.unclear;

    std::vector<DecisionDiscard> own(all.begin() + static_cast<std::ptrdiff_t>(first),
                                     all.begin() + static_cast<std::ptrdiff_t>(last));
    first = last;
    if (dropped) {
      for (const DecisionDiscard& discard : own) count.lost += discard.certain ? 1 : 0;
      count.end_low = end_low;
      count.end_high = end_high;
      continue;
    }

    // Count cycles in ready order behind the earlier counts
    std::vector<size_t> order(own.size());
    for (size_t k = 0; k < order.size(); ++k) order[k] = k;
    std::sort(order.begin(), order.end(), [&](size_t a, size_t b) { return own[a].first_cycle < own[b].first_cycle; });
    for (size_t k : order) {
      if (unclear) own[k].certain = false;
      if (own[k].certain) own[k].first_cycle = low.next(own[k].first_cycle);
    }
    std::sort(order.begin(), order.end(), [&](size_t a, size_t b) { return own[a].last_cycle < own[b].last_cycle; });
    for (size_t k : order) {
      DecisionDiscard& discard = own[k];
      const uint64_t made = high.next(discard.last_cycle);
      if (made > discard.last_cycle) discard.last_cycle = made + kDecisionCountDelay;
      if (discard.last_cycle < discard.first_cycle) discard.last_cycle = discard.first_cycle;
      if (discard.certain) ++count.counted;
    }
    count.end_low = low.any ? low.cycle : 0;
    count.end_high = high.any ? high.cycle + kDecisionCountDelay : 0;
    list.insert(list.end(), own.begin(), own.end());
  }
  if (periods != nullptr) *periods = counts;
  return list;
}

std::vector<DecisionDiscard> DecisionModel::late_discards(int source, uint64_t end_cycle) const {
  return count_periods(source, end_cycle, nullptr);
}

std::vector<uint64_t> decision_discard_totals(const std::vector<DecisionDiscard>& discards) {
  uint64_t certain = 0;
  std::vector<std::pair<uint64_t, uint64_t>> keys;
  for (const DecisionDiscard& discard : discards) {
    if (discard.certain)
      ++certain;
    else
      keys.push_back({discard.time, discard.commit_cycle});
  }
  std::sort(keys.begin(), keys.end());

  // Subset sums of the group sizes
  std::vector<bool> reached(keys.size() + 1, false);
  reached[0] = true;
  for (size_t first = 0; first < keys.size();) {
    size_t last = first;
    while (last < keys.size() && keys[last] == keys[first]) ++last;
    const size_t group = last - first;
    for (size_t sum = keys.size(); sum >= group; --sum)
      if (reached[sum - group]) reached[sum] = true;
    first = last;
  }
  std::vector<uint64_t> totals;
  for (size_t sum = 0; sum < reached.size(); ++sum)
    if (reached[sum]) totals.push_back(certain + sum);
  return totals;
}

std::vector<DecisionPeriodCount> DecisionModel::late_counts(int source, uint64_t end_cycle) const {
  std::vector<DecisionPeriodCount> periods;
  count_periods(source, end_cycle, &periods);
  return periods;
}

void DecisionModel::spill_boundary(uint64_t boundary, uint64_t cycle) {
  boundary_open_ = true;
  boundary_ = boundary & kDecisionTimeMask;
  boundary_cycle_ = cycle;
}

// FRONTIER

uint64_t DecisionModel::frontier_low(uint64_t cycle) const {
  if (cycle < frontier_start_ || frontier_low_history_.empty()) return frontier_base_;
  size_t index = static_cast<size_t>(cycle - frontier_start_);
  if (index >= frontier_low_history_.size()) return frontier_low_history_.back();
  return frontier_low_history_[index];
}

bool DecisionModel::frontier_high(uint64_t cycle, uint64_t* high) const {
  if (cycle < frontier_start_) {
    *high = frontier_base_;
    return true;
  }
  size_t index = static_cast<size_t>(cycle - frontier_start_);
  if (index >= frontier_high_history_.size()) return false;
  *high = frontier_high_history_[index];
  return true;
}

// The merge may still follow the horizon for a few cycles after a rejoin.
bool DecisionModel::frontier_high_late(uint64_t rejoin, uint64_t* high) const {
  if (!frontier_high(rejoin, high)) return false;
  for (uint64_t c = rejoin; c <= rejoin + kDecisionFrontierMargin; ++c) {
    if (c < frontier_start_) continue;
    size_t index = static_cast<size_t>(c - frontier_start_);
    if (index >= horizon_history_.size()) return false;
    if (decision_time_diff(horizon_history_[index], *high) > 0) *high = horizon_history_[index];
  }
  return true;
}

// A reference is skipped when the frontier passed it before the reference source took part
// again, at its commit or while the source stayed late.
DecisionReferenceFate DecisionModel::reference_fate(size_t index) const {
  const int ref = settings_.ref_source;
  DecisionReferenceFate fate{};
  fate.time = committed_[ref][index].time;
  fate.commit_cycle = commit_cycle_[ref][index];
  fate.late_at_commit = commit_late_[ref][index];
  const uint64_t t = fate.time;
  const uint64_t c = fate.commit_cycle;
  const uint64_t margin = kDecisionFrontierMargin;

  if (fate.late_at_commit) {
    uint64_t rejoin = UINT64_MAX;
    for (const DecisionLateEpisode& episode : episodes_[ref]) {
      if (episode.declared_cycle > c) break;
      rejoin = episode.rejoined ? episode.rejoin_cycle : UINT64_MAX;
    }
    fate.rejoin_frame = rejoin == c;
    uint64_t until = rejoin == UINT64_MAX ? rejoin : (rejoin >= margin ? rejoin - margin : 0);
    uint64_t low = frontier_low(until);
    uint64_t high = 0;
    if (decision_time_diff(t, low) < 0) {
      fate.skipped = true;
    } else if (rejoin == UINT64_MAX || !frontier_high_late(rejoin, &high) ||
               decision_time_diff(t, high) < 0) {
      fate.unclear = true;
    }
    return fate;
  }

  if (decision_time_diff(t, frontier_low(c >= margin ? c - margin : 0)) < 0) {
    fate.skipped = true;
    return fate;
  }

  // The reference source can rejoin behind the frontier, which then holds, so a reference below the
  // frontier bound of a rejoin before it may still be skipped
  for (const DecisionLateEpisode& episode : episodes_[ref]) {
    if (episode.declared_cycle > c) break;
    uint64_t high = 0;
    if (!episode.rejoined || episode.rejoin_cycle > c) continue;
    if (!frontier_high_late(episode.rejoin_cycle, &high) || decision_time_diff(t, high) < 0) {
      fate.unclear = true;
      return fate;
    }
  }

  // Still waiting when the reference source is declared late
  for (const DecisionLateEpisode& episode : episodes_[ref]) {
    if (episode.declared_cycle <= c) continue;
    uint64_t ready = 0;
    for (int s = 0; s < settings_.num_sources; ++s) {
      if (!enabled(s)) continue;
      uint64_t at = source_ready(s, t);
      if (at != UINT64_MAX) ready = std::max(ready, at);
    }
    if (ready + margin >= episode.declared_cycle) fate.unclear = true;
    break;
  }
  return fate;
}

// First commit cycle at which the source's watermark passed the given time.
uint64_t DecisionModel::ready_cycle(int source, uint64_t limit) const {
  for (const auto& [cycle, mark] : history_[source]) {
    if (decision_time_diff(mark, limit) > 0) return cycle;
  }
  return UINT64_MAX;
}

// Commit cycle of the eighth primitive of the source in the window of the reference, which
// decides the source for it without the watermark.
uint64_t DecisionModel::eighth_cycle(int source, uint64_t ref_time) const {
  const int64_t hw = settings_.half_width[source];
  const std::vector<DecisionPrim>& prims = committed_[source];
  auto low = std::partition_point(prims.begin(), prims.end(), [&](const DecisionPrim& prim) {
    return decision_time_diff(prim.time, ref_time) < -hw;
  });
  const size_t eighth = static_cast<size_t>(low - prims.begin()) + kDecisionWindowDepth - 1;
  if (eighth >= prims.size() || decision_time_diff(prims[eighth].time, ref_time) > hw) return UINT64_MAX;
  return commit_cycle_[source][eighth];
}

// Earliest start a commit allows, with the longer lead when the frame carried primitives
uint64_t DecisionModel::commit_start(int source, uint64_t cycle) const {
  const std::vector<uint64_t>& cycles = commit_cycle_[source];
  const bool prims = std::binary_search(cycles.begin(), cycles.end(), cycle);
  return cycle + (prims ? leads_.cover_entry : leads_.cover);
}

uint64_t DecisionModel::eighth_start(int source, uint64_t ref_time) const {
  const uint64_t cycle = eighth_cycle(source, ref_time);
  return cycle == UINT64_MAX ? cycle : cycle + leads_.cover_entry;
}

uint64_t DecisionModel::source_ready(int source, uint64_t ref_time) const {
  return std::min(ready_cycle(source, decision_time_add(ref_time, settings_.half_width[source])),
                  eighth_cycle(source, ref_time));
}

// A source seen late by a reference at its declaration may catch up past the window while still late, or
// rejoin, before the reference starts. The first cycle in which neither can leave it seen late is given,
// and the caller compares it with the start range.
bool DecisionModel::seen_late(int source, uint64_t ref_time, bool* ambiguous, uint64_t* catch_up) const {
  uint64_t high = decision_time_add(ref_time, settings_.half_width[source]);
  *catch_up = UINT64_MAX;
  for (const DecisionLateEpisode& episode : episodes_[source]) {
    if (episode.rejoined && decision_time_diff(ref_time, episode.rejoin_boundary) >= 0) continue;
    const auto& history = history_[source];
    const uint64_t counted = episode.declared_cycle >= leads_.rejoin ? episode.declared_cycle - leads_.rejoin : 0;
    auto after = std::upper_bound(history.begin(), history.end(), counted,
                                  [](uint64_t at, const std::pair<uint64_t, uint64_t>& entry) { return at < entry.first; });
    if (after == history.begin() && after != history.end()) ++after;
    for (; after != history.end(); ++after) {
      if (episode.rejoined && after->first > episode.rejoin_cycle) break;
      if (decision_time_diff(after->second, high) <= 0) continue;
      *catch_up = after->first + leads_.rejoin;
      break;
    }
    if (episode.rejoined)
      *catch_up = std::min(*catch_up, episode.rejoin_cycle + leads_.rejoin + kDecisionRejoinHold + 1);

    // A window short of its watermark is still decided by eight primitives in range, so the
    // reference is seen late only when the others and those eight were not all there before the
    // declaration.
    uint64_t ready = 0;
    if (decision_time_diff(high, episode.watermark) >= 0) {
      ready = eighth_cycle(source, ref_time);
      if (ready == UINT64_MAX) return true;
    } else if (episode.watermark_valid) {
      *catch_up = UINT64_MAX;
      return false;
    }
    for (int s = 0; s < settings_.num_sources; ++s) {
      if (s == source || !enabled(s)) continue;
      ready = std::max(ready, source_ready(s, ref_time));
    }
    if (ready + kDecisionLateMargin > episode.declared_cycle &&
        ready < episode.declared_cycle + kDecisionLateMargin) {
      *ambiguous = true;
    }
    if (ready <= episode.declared_cycle) *catch_up = UINT64_MAX;
    return ready > episode.declared_cycle;
  }
  return false;
}

bool DecisionModel::overlaps_gap(int source, uint64_t low, uint64_t high) const {
  for (const DecisionGap& gap : gaps_[source]) {
    if (decision_time_diff(gap.start, high) > 0) continue;
    if (!gap.open && decision_time_diff(gap.stop, low) < 0) continue;
    return true;
  }
  return false;
}

// DECISIONS

uint16_t DecisionModel::match_conditions(uint64_t flags) const {
  uint16_t matched = 0;
  for (int c = 0; c < kDecisionConditions; ++c) {
    if (!((settings_.cond_enable >> c) & 1u)) continue;
    bool match = true;
    for (int f = 0; f < 64 && match; ++f) {
      uint32_t code = static_cast<uint32_t>(settings_.codes[c][f / 32] >> (2 * (f % 32))) & 3u;
      bool flag = (flags >> f) & 1u;
      if (code == 1 && !flag) match = false;
      if (code == 2 && flag) match = false;
    }
    if (match) matched |= static_cast<uint16_t>(1u << c);
  }
  return matched;
}

// Every combination of the threshold flag pairs that the truncated sources allow, with the flags and
// matches that differ from the oldest eight marked open. Returns the other matches.
std::vector<uint16_t> DecisionModel::open_matches(const std::array<uint8_t, kDecisionSources>& pairs,
                                                  DecisionResult* result) const {
  std::vector<uint16_t> others;
  std::vector<int> open;
  for (int s = 0; s < kDecisionSources; ++s)
    if (__builtin_popcount(pairs[s]) > 1) open.push_back(s);
  if (open.empty()) return others;
  std::vector<uint64_t> variants{result->flags};
  for (int s : open) {
    const uint64_t field = uint64_t{0xC} << (4 * s);
    std::vector<uint64_t> next;
    for (uint64_t flags : variants)
      for (unsigned pair = 0; pair < 4; ++pair)
        if ((pairs[s] >> pair) & 1u) next.push_back((flags & ~field) | (uint64_t{pair} << (4 * s + 2)));
    variants.swap(next);
  }
  for (uint64_t flags : variants) {
    const uint16_t matched = match_conditions(flags);
    result->flags_open |= flags ^ result->flags;
    result->matched_open |= static_cast<uint16_t>(matched ^ result->matched);
    if (matched != result->matched && std::find(others.begin(), others.end(), matched) == others.end())
      others.push_back(matched);
  }
  return others;
}

std::vector<DecisionResult> DecisionModel::decide(
    DecisionCounts* counts, const DecisionTruncationChoice* choice,
    std::vector<DecisionReferenceFate>* fates) const {
  std::vector<DecisionResult> results;
  const int ref = settings_.ref_source;
  const std::vector<DecisionPrim>& refs = committed_[ref];
  std::array<size_t, kDecisionSources> low_index{};
  std::array<size_t, kDecisionSources> high_index{};
  std::array<uint32_t, kDecisionConditions> prescale_count{};
  std::array<size_t, kDecisionSources> cover_index{};
  uint64_t previous_low = 0;
  uint64_t previous_high = 0;
  uint64_t previous_latest = 0;

  for (size_t i = 0; i < refs.size(); ++i) {
    DecisionReferenceFate fate = reference_fate(i);
    if (fates != nullptr) fates->push_back(fate);
    if (fate.skipped || fate.unclear) {
      if (counts != nullptr) ++(fate.skipped ? counts->skipped : counts->skip_unclear);
      continue;
    }
    const size_t started = results.size();
    DecisionResult result;
    const uint64_t t = refs[i].time;
    result.ref_time = t;
    result.ref_index = static_cast<uint32_t>(i);
    // Threshold flag pairs (bit 2*over1 + over0) that the legal choices of eight give, per source
    std::array<uint8_t, kDecisionSources> pairs{};

    std::array<uint64_t, kDecisionSources> catch_up{};
    catch_up.fill(UINT64_MAX);

    // Eight entries at most: the oldest in range, slid forward on the reference source so that the
    // reference itself stays in its own window. More than eight truncate, and exactly eight wait for
    // the start range below.
    auto take_part = [&](int s) {
      const std::vector<DecisionPrim>& prims = committed_[s];
      const size_t low = low_index[s];
      const size_t high = high_index[s];
      size_t count = high - low;
      size_t first = low;
      if (count == kDecisionWindowDepth) result.eight |= static_cast<uint16_t>(1u << s);
      if (count >= kDecisionWindowDepth) {
        if (count > kDecisionWindowDepth) result.truncated |= static_cast<uint16_t>(1u << s);
        size_t first_min = low;
        size_t first_max = high - kDecisionWindowDepth;
        if (s == ref) {
          first_min = std::max(first_min, i >= kDecisionWindowDepth - 1 ? i - (kDecisionWindowDepth - 1) : 0);
          first_max = std::min(first_max, i);
        }
        first = first_min;
        int32_t given =
            (choice != nullptr && started < choice->size()) ? (*choice)[started][s] : -1;
        if (given >= 0) {
          bool legal = false;
          for (size_t k = first_min; k <= first_max; ++k) {
            if (k % kDecisionSeqModulo == static_cast<size_t>(given)) {
              first = k;
              legal = true;
              break;
            }
          }
          if (!legal) result.choice_illegal |= static_cast<uint16_t>(1u << s);
        } else {
          for (size_t k = first_min; k <= first_max; ++k) {
            bool any0 = false;
            bool any1 = false;
            for (size_t e = k; e < k + kDecisionWindowDepth; ++e) {
              any0 = any0 || prims[e].payload >= settings_.thresh0[s];
              any1 = any1 || prims[e].payload >= settings_.thresh1[s];
            }
            pairs[s] |= static_cast<uint8_t>(1u << ((any1 ? 2 : 0) + (any0 ? 1 : 0)));
          }
        }
        count = kDecisionWindowDepth;
      }
      bool over0 = false;
      bool over1 = false;
      for (size_t k = first; k < first + count; ++k) {
        over0 = over0 || prims[k].payload >= settings_.thresh0[s];
        over1 = over1 || prims[k].payload >= settings_.thresh1[s];
      }
      uint32_t mult = settings_.mult[s] == 0 ? 1 : settings_.mult[s];
      uint64_t source_flags = (count > 0 ? 1u : 0u) | (count >= mult ? 2u : 0u) |
                              (count > 0 && over0 ? 4u : 0u) | (count > 0 && over1 ? 8u : 0u);
      result.flags |= source_flags << (4 * s);
      result.range_count[s] = static_cast<uint8_t>(count);
      result.range_first[s] = count > 0 ? static_cast<uint16_t>(first % kDecisionSeqModulo) : 0;
    };

    for (int s = 0; s < settings_.num_sources; ++s) {
      const int64_t hw = settings_.half_width[s];
      const std::vector<DecisionPrim>& prims = committed_[s];
      size_t& low = low_index[s];
      size_t& high = high_index[s];
      while (low < prims.size() && decision_time_diff(prims[low].time, t) < -hw) ++low;
      if (high < low) high = low;
      while (high < prims.size() && decision_time_diff(prims[high].time, t) <= hw) ++high;

      if (!((settings_.enable >> s) & 1u)) continue;
      if (overlaps_gap(s, decision_time_add(t, -hw), decision_time_add(t, hw))) {
        result.incomplete |= static_cast<uint16_t>(1u << s);
      }
      bool ambiguous = false;
      bool late = seen_late(s, t, &ambiguous, &catch_up[s]);
      if (ambiguous) result.late_ambiguous |= static_cast<uint16_t>(1u << s);
      if (late) {
        result.late |= static_cast<uint16_t>(1u << s);
        continue;
      }
      take_part(s);
    }

    // START RANGE
    // Each enabled source allows the start from its covering frame, from the frame with its eighth
    // in range when it has eight or more, and from its declaration when seen late.
    uint64_t low = 0;
    uint64_t high = 0;
    uint64_t latest = 0;
    std::array<uint64_t, kDecisionSources> cover{};
    auto start_range = [&]() {
      low = results.empty() ? 0 : previous_low + 1;
      high = results.empty() ? 0 : previous_high + 1;
      low = std::max(low, commit_cycle_[ref][i] + leads_.reference);
      high = std::max(high, commit_cycle_[ref][i] + leads_.reference);
      bool known = true;
      for (int s = 0; s < settings_.num_sources; ++s) {
        if (!((settings_.enable >> s) & 1u)) continue;
        const uint64_t edge = decision_time_add(t, settings_.half_width[s]);
        const auto& history = history_[s];
        size_t& k = cover_index[s];
        while (k < history.size() && decision_time_diff(history[k].second, edge) <= 0) ++k;
        cover[s] = k < history.size() ? commit_start(s, history[k].first) : UINT64_MAX;
        uint64_t term_low = cover[s];
        uint64_t term_high = cover[s];
        if (((result.eight | result.truncated) >> s) & 1u) {
          const uint64_t eighth = eighth_start(s, t);
          term_low = std::min(term_low, eighth);
          term_high = std::min(term_high, eighth);
        }
        if ((result.late >> s) & 1u) {
          const uint64_t until = k < history.size() ? history[k].first : UINT64_MAX;
          const DecisionLateEpisode* episode = nullptr;
          for (const DecisionLateEpisode& each : episodes_[s])
            if (each.declared_cycle <= until) episode = &each;
          if (episode != nullptr) {
            const uint64_t declared = episode->declared_cycle;
            term_low = std::min(term_low, (declared > leads_.declare_slack ? declared - leads_.declare_slack : 0) +
                                              leads_.late);
            term_high = std::min(term_high, declared + leads_.late);
          }
        }
        if (term_high == UINT64_MAX) {
          known = false;
          continue;
        }
        low = std::max(low, term_low);
        high = std::max(high, term_high);
      }
      latest = known ? high + leads_.excess : UINT64_MAX;
      if (!results.empty() && previous_latest != UINT64_MAX) latest = std::max(latest, previous_latest + 1);
      if (!results.empty() && previous_latest == UINT64_MAX) latest = UINT64_MAX;
    };
    start_range();

    // A late source whose catch-up counts for the merge, or whose rejoin comes, by the earliest start is no
    // longer seen late, and the reference waits for its window like that of any other source. One within the
    // range may go either way.
    uint16_t caught = 0;
    for (int s = 0; s < settings_.num_sources; ++s) {
      const uint16_t bit = static_cast<uint16_t>(1u << s);
      if (!(result.late & bit) || catch_up[s] == UINT64_MAX) continue;
      if (catch_up[s] <= low) {
        caught |= bit;
      } else if (catch_up[s] <= latest + 1) {
        result.late_ambiguous |= bit;
      }
    }
    if (caught != 0) {
      result.late &= static_cast<uint16_t>(~caught);
      for (int s = 0; s < settings_.num_sources; ++s)
        if ((caught >> s) & 1u) take_part(s);
      start_range();
    }
    previous_low = low;
    previous_high = high;
    previous_latest = latest;

    // Exactly eight truncate when the whole range lies before the covering frame of the source
    // allows the start, and not when it lies at or after it.
    for (int s = 0; s < settings_.num_sources; ++s) {
      const uint16_t bit = static_cast<uint16_t>(1u << s);
      if (!(result.eight & bit)) continue;
      if (latest < cover[s]) {
        result.truncated |= bit;
      } else if (low < cover[s]) {
        result.truncated_free |= bit;
      }
    }

    // Conditions and prescalers
    result.matched = match_conditions(result.flags);
    const std::vector<uint16_t> others = open_matches(pairs, &result);
    const std::array<uint32_t, kDecisionConditions> prescale_before = prescale_count;
    for (int c = 0; c < kDecisionConditions; ++c) {
      if (!((result.matched >> c) & 1u)) continue;
      uint32_t n = settings_.prescale[c] == 0 ? 1 : settings_.prescale[c];
      if (++prescale_count[c] >= n) {
        prescale_count[c] = 0;
        result.accepted |= static_cast<uint16_t>(1u << c);
      }
    }
    auto outcome_of = [&](uint16_t matched, uint16_t accepted) {
      if (matched == 0) return DecisionOutcome::kNoMatch;
      if (accepted == 0) return DecisionOutcome::kPrescaled;
      if (!settings_.trigger_enable) return DecisionOutcome::kInhibit;
      return DecisionOutcome::kCandidate;
    };
    result.outcome = outcome_of(result.matched, result.accepted);

    // Other legal choices of eight. A condition with a prescaler whose match they change leaves the count
    // of every later reference open.
    for (uint16_t matched : others) {
      DecisionAlternative alternative;
      alternative.matched = matched;
      for (int c = 0; c < kDecisionConditions; ++c) {
        const uint16_t bit = static_cast<uint16_t>(1u << c);
        if (!(matched & bit)) continue;
        const uint32_t n = settings_.prescale[c] == 0 ? 1 : settings_.prescale[c];
        if (prescale_before[c] + 1 >= n) alternative.accepted |= bit;
      }
      alternative.outcome = outcome_of(matched, alternative.accepted);
      for (int c = 0; c < kDecisionConditions; ++c) {
        const uint16_t bit = static_cast<uint16_t>(1u << c);
        if (((matched ^ result.matched) & bit) && settings_.prescale[c] > 1) result.prescaler_open |= bit;
      }
      result.alternatives.push_back(alternative);
    }

    if (counts != nullptr) {
      ++counts->references;
      for (int c = 0; c < kDecisionConditions; ++c) {
        if (!((result.matched >> c) & 1u)) continue;
        ++counts->raw[c];
        if (!((result.accepted >> c) & 1u)) {
          ++counts->prescaled[c];
        } else if (result.outcome == DecisionOutcome::kInhibit) {
          ++counts->inhibit[c];
        } else {
          ++counts->accepted[c];
        }
      }
      switch (result.outcome) {
        case DecisionOutcome::kNoMatch:
          ++counts->no_match;
          break;
        case DecisionOutcome::kPrescaled:
          ++counts->all_prescaled;
          break;
        case DecisionOutcome::kCandidate:
          ++counts->candidates;
          break;
        case DecisionOutcome::kInhibit:
          ++counts->inhibited;
          break;
      }
    }
    results.push_back(result);
  }
  return results;
}

}  // namespace sgt_model
