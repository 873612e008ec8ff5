#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "coverage_write.h"
#include "Vtb.h"
#include "decision_model.h"
#include "verilated.h"

#include "../common/tb_main.h"

using sgt_model::DecisionCounts;
using sgt_model::DecisionModel;
using sgt_model::DecisionOutcome;
using sgt_model::DecisionPrim;
using sgt_model::DecisionReferenceFate;
using sgt_model::DecisionRejoin;
using sgt_model::DecisionResult;
using sgt_model::DecisionSettings;
using sgt_model::decision_hex;
using sgt_model::decision_time_add;
using sgt_model::decision_time_diff;

namespace {

constexpr int kSources = 16;
constexpr int kConditions = 16;
constexpr int kTimeBits = 48;
constexpr int kPrimBits = 64;
constexpr int kRangeBits = 15;
constexpr int kMaxFramePrims = 14;
constexpr int kIdleLimit = 32;
constexpr uint64_t kCoarseMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kWatchdogCycles = 4000;

// WIDE PORT ACCESS
template <typename Wide>
void wide_set(Wide& wide, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

template <typename Wide>
uint64_t wide_get(const Wide& wide, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    if ((wide[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t{1} << b;
  }
  return value;
}

// STIMULUS
struct PendingPrim {
  int64_t rel_time;  // fine steps after {preset, 0}
  uint16_t payload;
  uint64_t arrival;  // first cycle the source may send it
};

enum class FrameFate { kCommit, kAbort, kSequenceGap };

struct FateEvent {
  int source;
  uint64_t cycle;  // first frame that ends at or after this cycle
  FrameFate fate;
  bool used;
};

struct Silence {
  int source;
  uint64_t from;
  uint64_t to;
};

struct Rejoin {
  int source;
  uint64_t resume_cycle;
  int64_t boundary_rel;
  bool done;
  bool on_rule;  // at the first commit that meets the rejoin rule
};

enum class Phase { kIdle, kHeader, kWordA, kWordB, kHeartbeat, kHeartbeatData, kTrailer };

struct SourceState {
  std::deque<PendingPrim> pending;
  Phase phase = Phase::kIdle;
  int idle = 0;
  std::vector<DecisionPrim> frame;
  uint64_t watermark = 0;
  bool abort_frame = false;
};

struct Plan {
  uint64_t preset = 0;
  DecisionSettings settings;
  std::array<uint32_t, kSources> half_width_max{};
  std::array<double, kSources> rate{};
  uint64_t traffic_end = 20000;
  uint64_t drain = 3000;
  std::vector<Silence> silences;
  std::vector<Silence> holds;  // heartbeats only, watermark frozen
  std::vector<FateEvent> fates;
  std::vector<std::pair<int, uint64_t>> link_downs;
  std::vector<Rejoin> rejoins;
  std::vector<std::pair<int, PendingPrim>> extra;
  // Removed primitive ranges per source (rel fine steps, half-open).
  std::vector<std::tuple<int, int64_t, int64_t>> quiet;
  uint16_t full_is_error = 0xFFFF;
  bool measure_backlog = false;
  uint64_t backlog_release = 0;
  bool check_frontier = false;
  uint64_t frontier_from = 0;
  uint64_t frontier_to = 0;
  uint32_t expect_late_declared = 0;  // sources whose declaration and rejoin are checked
  // The frame that holds this primitive waits before its heartbeat until the given cycle
  int64_t stall_rel = -1;
  uint64_t stall_until = 0;
  bool check_frontier_bounds = false;  // never back, and within the model's bounds, all run
  // Minimum numbers of references the test must produce, so that it exercises what it is for
  int need_late = 0;
  int need_late_complete = 0;  // seen late with the window complete before the declaration
  int need_incomplete = 0;
  int need_truncated = 0;
  int need_eight_truncated = 0;  // exactly eight in range, truncated by the start range
  int need_eight_clear = 0;      // exactly eight in range, clear by the start range
  int need_edge_in = 0;
  int need_edge_out = 0;
  int64_t edge_offset = -1;
  int need_skipped_late = 0;    // committed below the frontier while the reference source is late
  int need_skipped_rejoin = 0;  // written before the declaration, skipped by the rejoining frame
  int need_after_rejoin = 0;    // started after the reference source rejoined
  // Spill boundary: cycle s of the spill start, and the boundary stays open until the switch
  uint64_t boundary_start = 0;
};

struct Observed {
  uint64_t cycle;
  uint64_t ref_time;
  uint32_t tag;
  uint64_t flags;
  uint16_t late;
  uint16_t incomplete;
  uint16_t truncated;
  std::array<uint16_t, kSources> range_first;
  std::array<uint8_t, kSources> range_count;
};

struct CondObserved {
  uint64_t cycle;
  bool candidate;
  int outcome;
  uint16_t matched;
  uint16_t accepted;
  uint64_t ref_time;
  uint16_t late;
  uint16_t incomplete;
  uint16_t truncated;
  std::array<uint16_t, kSources> range_first;
  std::array<uint8_t, kSources> range_count;
};

class Bench {
 public:
  Bench(std::string name, uint64_t seed) : name_(std::move(name)), rng_(seed), seed_(seed) {}

  std::mt19937_64& rng() { return rng_; }
  Plan& plan() { return plan_; }
  int run();

 private:
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  void generate_traffic();
  void apply_settings();
  void clock();
  void drive_sources(uint64_t cycle, uint64_t now);
  void observe(uint64_t cycle);
  int fail(const std::string& text);
  int compare();
  std::string describe_source(int source, uint64_t ref_time) const;

  std::string name_;
  std::mt19937_64 rng_;
  uint64_t seed_;
  Plan plan_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb> top_;
  std::unique_ptr<CoverageWrite> coverage_write_;
  DecisionModel model_;
  std::array<SourceState, kSources> sources_;
  std::vector<Observed> observed_;
  std::vector<CondObserved> cond_observed_;
  std::deque<std::pair<uint32_t, uint64_t>> resolves_;
  std::array<uint32_t, kSources> rtl_declared_{};
  std::array<uint32_t, kSources> rtl_rejoined_{};
  uint64_t skipped_ = 0;
  uint64_t stall_write_cycle_ = UINT64_MAX;
  std::vector<uint64_t> frontier_trace_;
  uint64_t cycle_ = 0;
  std::string failure_;
  uint64_t backlog_committed_ = 0;
  uint64_t backlog_decided_ = 0;
  bool frontier_seen_ = false;
  uint64_t frontier_last_ = 0;
  uint64_t frontier_first_ = 0;
  uint64_t last_progress_ = 0;
  bool boundary_open_ = false;
  uint64_t boundary_switch_ = 0;
  uint64_t switch_frontier_ = 0;
  bool boundary_switched_ = false;
  bool last_start_seen_ = false;
  uint64_t last_start_ = 0;
  std::array<uint64_t, kSources> late_rise_{};
  std::array<bool, kSources> late_seen_{};
  std::string boundary_trace_;

  void boundary_cycle(uint64_t cycle);
  int boundary_compare();

 public:
  bool verbose_ = false;
  std::string coverage_file_;  // from the command line's context
  int rand_seed_ = 0;
};

int Bench::fail(const std::string& text) {
  std::printf("FAIL %s seed=%" PRIu64 " cycle=%" PRIu64 "\n%s\n", name_.c_str(), seed_, cycle_,
              text.c_str());
  return 1;
}

// Poisson primitives per source, each sent after a short random delay, in time order.
void Bench::generate_traffic() {
  std::vector<std::vector<PendingPrim>> lists(kSources);
  for (int s = 0; s < plan_.settings.num_sources; ++s) {
    double rate = plan_.rate[s];
    if (rate <= 0.0) continue;
    double t = 64.0 * 256.0;
    while (true) {
      t += -std::log(1.0 - uniform()) / rate * 256.0;
      if (t >= static_cast<double>(plan_.traffic_end) * 256.0) break;
      PendingPrim prim;
      prim.rel_time = static_cast<int64_t>(t);
      prim.payload = static_cast<uint16_t>(rng_());
      prim.arrival = static_cast<uint64_t>(prim.rel_time / 256) + rng_() % 24;
      lists[s].push_back(prim);
    }
  }
  for (auto& [source, prim] : plan_.extra) lists[source].push_back(prim);
  for (int s = 0; s < kSources; ++s) {
    std::vector<PendingPrim>& list = lists[s];
    list.erase(std::remove_if(list.begin(), list.end(),
                              [&](const PendingPrim& prim) {
                                for (auto& [source, from, to] : plan_.quiet) {
                                  if (source == s && prim.rel_time >= from && prim.rel_time < to)
                                    return true;
                                }
                                return false;
                              }),
               list.end());
    std::stable_sort(list.begin(), list.end(), [](const PendingPrim& a, const PendingPrim& b) {
      return a.rel_time < b.rel_time;
    });
    uint64_t arrival = 0;
    for (PendingPrim& prim : list) {
      arrival = std::max(arrival, prim.arrival);
      prim.arrival = arrival;
      sources_[s].pending.push_back(prim);
    }
  }
}

void Bench::apply_settings() {
  const DecisionSettings& set = plan_.settings;
  top_->cfg_arrival_window_i = set.arrival_window;
  top_->cfg_ref_source_i = set.ref_source;
  top_->cfg_enable_i = set.enable;
  top_->cfg_trigger_enable_i = set.trigger_enable;
  top_->cfg_cond_enable_i = set.cond_enable;
  top_->cfg_prescale_clear_i = 0;
  uint64_t mult = 0;
  for (int s = 0; s < kSources; ++s) {
    wide_set(top_->cfg_half_width_i, 10 * s, 10, set.half_width[s]);
    wide_set(top_->cfg_half_width_max_i, 10 * s, 10, plan_.half_width_max[s]);
    wide_set(top_->cfg_thresh0_i, 16 * s, 16, set.thresh0[s]);
    wide_set(top_->cfg_thresh1_i, 16 * s, 16, set.thresh1[s]);
    wide_set(top_->cfg_late_timeout_i, 24 * s, 24, set.late_timeout[s]);
    mult |= static_cast<uint64_t>(set.mult[s] & 0xF) << (4 * s);
  }
  top_->cfg_mult_i = mult;
  for (int c = 0; c < kConditions; ++c) {
    wide_set(top_->cfg_prescale_i, 24 * c, 24, set.prescale[c]);
    wide_set(top_->cfg_codes_i, 128 * c, 64, set.codes[c][0]);
    wide_set(top_->cfg_codes_i, 128 * c + 64, 64, set.codes[c][1]);
  }
}

void Bench::clock() {
  top_->clk_i = 0;
  top_->eval();
  context_->timeInc(1);
  top_->clk_i = 1;
  top_->eval();
  context_->timeInc(1);
}

// One link per source as a frame sequencer: header, primitives at one per two cycles, heartbeat,
// trailer. The heartbeat watermark is the oldest unsent primitive time or now, whichever is older.
void Bench::drive_sources(uint64_t cycle, uint64_t now) {
  uint16_t write = 0;
  uint16_t commit = 0;
  uint16_t seq_gap = 0;
  uint16_t abort = 0;
  uint16_t link_down = 0;
  const uint64_t base = (plan_.preset << 8) & sgt_model::kDecisionTimeMask;

  for (auto& [source, at] : plan_.link_downs) {
    if (at == cycle) {
      link_down |= static_cast<uint16_t>(1u << source);
      model_.link_down(source, now, cycle);
    }
  }

  for (int s = 0; s < plan_.settings.num_sources; ++s) {
    SourceState& src = sources_[s];
    bool silent = false;
    for (const Silence& silence : plan_.silences) {
      if (silence.source == s && cycle >= silence.from && cycle < silence.to) silent = true;
    }
    bool held = false;
    for (const Silence& hold : plan_.holds) {
      if (hold.source == s && cycle >= hold.from && cycle < hold.to) held = true;
    }
    bool ready = !held && !src.pending.empty() && src.pending.front().arrival <= cycle;
    switch (src.phase) {
      case Phase::kIdle:
        if (!silent && (ready || src.idle >= kIdleLimit)) {
          src.phase = Phase::kHeader;
          src.frame.clear();
          src.abort_frame = false;
        } else {
          ++src.idle;
        }
        break;
      case Phase::kHeader:
      case Phase::kWordB:
        if (src.phase == Phase::kWordB) {
          const PendingPrim prim = src.pending.front();
          src.pending.pop_front();
          DecisionPrim entry{decision_time_add(base, prim.rel_time), prim.payload};
          if (top_->fifo_full_o & (1u << s)) {
            if ((plan_.full_is_error >> s) & 1u) {
              failure_ = "  stimulus: source " + std::to_string(s) +
                         " writes a primitive at cycle " + std::to_string(cycle) +
                         "\n  expected: fifo_rx_full_o low (decided entries are discarded)\n" +
                         "  observed: fifo_rx_full_o high, FIFO level " +
                         std::to_string(wide_get(top_->fifo_level_o, 11 * s, 11));
            }
            src.abort_frame = true;
          } else {
            write |= static_cast<uint16_t>(1u << s);
            if (plan_.stall_rel >= 0 && s == plan_.settings.ref_source &&
                entry.time == decision_time_add(base, plan_.stall_rel)) {
              stall_write_cycle_ = cycle;
            }
            wide_set(top_->rx_prim_i, kPrimBits * s, 16, entry.payload);
            wide_set(top_->rx_prim_i, kPrimBits * s + 16, kTimeBits, entry.time);
            src.frame.push_back(entry);
          }
          ready = !held && !src.pending.empty() && src.pending.front().arrival <= cycle;
        }
        if (ready && src.frame.size() < kMaxFramePrims && !src.abort_frame) {
          src.phase = Phase::kWordA;
        } else {
          src.phase = Phase::kHeartbeat;
        }
        break;
      case Phase::kWordA:
        src.phase = Phase::kWordB;
        break;
      case Phase::kHeartbeat: {
        if (plan_.stall_rel >= 0 && cycle < plan_.stall_until &&
            std::any_of(src.frame.begin(), src.frame.end(), [&](const DecisionPrim& prim) {
              return prim.time == decision_time_add(base, plan_.stall_rel);
            })) {
          break;
        }
        int64_t mark = static_cast<int64_t>(cycle) * 256;
        if (!src.pending.empty()) mark = std::min(mark, src.pending.front().rel_time);
        src.watermark = held ? model_.watermark(s) : decision_time_add(base, mark);
        src.phase = Phase::kHeartbeatData;
        break;
      }
      case Phase::kHeartbeatData:
        src.phase = Phase::kTrailer;
        break;
      case Phase::kTrailer: {
        FrameFate fate = FrameFate::kCommit;
        for (FateEvent& event : plan_.fates) {
          if (!event.used && event.source == s && cycle >= event.cycle) {
            fate = event.fate;
            event.used = true;
            break;
          }
        }
        if (src.abort_frame) fate = FrameFate::kAbort;
        uint64_t first = src.frame.empty() ? src.watermark : src.frame.front().time;
        wide_set(top_->rx_commit_watermark_i, kTimeBits * s, kTimeBits, src.watermark);
        wide_set(top_->rx_commit_first_i, kTimeBits * s, kTimeBits, first);
        if (fate == FrameFate::kAbort) {
          abort |= static_cast<uint16_t>(1u << s);
          model_.abort(s, now, cycle);
        } else {
          commit |= static_cast<uint16_t>(1u << s);
          if (fate == FrameFate::kSequenceGap) seq_gap |= static_cast<uint16_t>(1u << s);
          bool was_late = model_.is_late(s);
          model_.commit(s, src.frame, src.watermark, fate == FrameFate::kSequenceGap, now, cycle);
          DecisionRejoin due = DecisionRejoin::kNo;
          if (s == plan_.settings.ref_source && was_late) due = model_.rejoin_due(s, now, cycle);
          if (due == DecisionRejoin::kUnclear) {
            failure_ = "  stimulus: late reference source " + std::to_string(s) +
                       " commits watermark " + decision_hex(src.watermark, 12) + " at cycle " +
                       std::to_string(cycle) +
                       "\n  expected (test plan): a commit clearly after the declaration with a watermark "
                       "clearly within or past the late timeout\n  observed: within " +
                       std::to_string(sgt_model::kDecisionDeclareMargin) +
                       " cycles of either, the test cannot call the rejoin";
          }
          bool rejoined = false;
          for (Rejoin& rejoin : plan_.rejoins) {
            if (rejoin.done || rejoin.source != s) continue;
            bool now_due =
                rejoin.on_rule ? due == DecisionRejoin::kYes : cycle >= rejoin.resume_cycle;
            if (!now_due) continue;
            model_.rejoin(s, decision_time_add(base, rejoin.boundary_rel));
            rejoin.done = true;
            rejoined = true;
          }
          if (s == plan_.settings.ref_source && was_late &&
              (due == DecisionRejoin::kYes) != rejoined && failure_.empty()) {
            failure_ = "  stimulus: late reference source " + std::to_string(s) +
                       " commits watermark " + decision_hex(src.watermark, 12) + " at cycle " +
                       std::to_string(cycle) + "\n  expected (test plan): rejoin " +
                       (due == DecisionRejoin::kYes ? "by the rule" : "not by the rule") +
                       "\n  observed: the plan " + (rejoined ? "rejoins" : "does not rejoin") +
                       " the source here";
          }
        }
        src.phase = Phase::kIdle;
        src.idle = 0;
        break;
      }
    }
  }
  top_->rx_write_i = write;
  top_->rx_commit_i = commit;
  top_->rx_commit_seq_gap_i = seq_gap;
  top_->rx_abort_i = abort;
  top_->rx_link_down_i = link_down;
}

void Bench::observe(uint64_t cycle) {
  if (top_->coinc_valid_o) {
    Observed ob{};
    ob.cycle = cycle;
    ob.ref_time = top_->coinc_ref_time_o;
    ob.tag = top_->coinc_tag_o;
    ob.flags = top_->coinc_flags_o;
    ob.late = top_->coinc_late_o;
    ob.incomplete = top_->coinc_incomplete_o;
    ob.truncated = top_->coinc_truncated_o;
    for (int s = 0; s < kSources; ++s) {
      ob.range_count[s] = static_cast<uint8_t>(wide_get(top_->coinc_ranges_o, kRangeBits * s, 4));
      ob.range_first[s] =
          static_cast<uint16_t>(wide_get(top_->coinc_ranges_o, kRangeBits * s + 4, 11));
    }
    observed_.push_back(ob);
  }
  if (top_->cand_valid_o) {
    CondObserved ob{};
    ob.cycle = cycle;
    ob.candidate = true;
    ob.outcome = static_cast<int>(DecisionOutcome::kCandidate);
    for (int s = 0; s < kSources; ++s) {
      ob.range_count[s] = static_cast<uint8_t>(wide_get(top_->cand_o, kRangeBits * s, 4));
      ob.range_first[s] = static_cast<uint16_t>(wide_get(top_->cand_o, kRangeBits * s + 4, 11));
    }
    ob.truncated = static_cast<uint16_t>(wide_get(top_->cand_o, 240, 16));
    ob.incomplete = static_cast<uint16_t>(wide_get(top_->cand_o, 256, 16));
    ob.late = static_cast<uint16_t>(wide_get(top_->cand_o, 272, 16));
    ob.accepted = static_cast<uint16_t>(wide_get(top_->cand_o, 288, 16));
    ob.matched = static_cast<uint16_t>(wide_get(top_->cand_o, 304, 16));
    uint32_t tag = static_cast<uint32_t>(wide_get(top_->cand_o, 320, 5));
    ob.ref_time = wide_get(top_->cand_o, 326, 48);
    cond_observed_.push_back(ob);
    resolves_.push_back({tag, cycle + 3});
  }
  if (top_->outcome_valid_o) {
    CondObserved ob{};
    ob.cycle = cycle;
    ob.candidate = false;
    ob.outcome = top_->outcome_o;
    ob.matched = top_->outcome_matched_o;
    ob.accepted = top_->outcome_accepted_o;
    cond_observed_.push_back(ob);
  }
  for (int s = 0; s < kSources; ++s) {
    if ((top_->late_declared_o >> s) & 1u) ++rtl_declared_[s];
    if ((top_->rejoined_o >> s) & 1u) ++rtl_rejoined_[s];
  }
  if (top_->ref_skipped_o) ++skipped_;
}

std::string Bench::describe_source(int source, uint64_t ref_time) const {
  std::string text;
  const auto& prims = model_.committed(source);
  int64_t reach = static_cast<int64_t>(plan_.settings.half_width[source]) + 2;
  int shown = 0;
  for (size_t i = 0; i < prims.size(); ++i) {
    int64_t d = decision_time_diff(prims[i].time, ref_time);
    if (d < -reach || d > reach) continue;
    if (shown++ < 12) {
      text += "    source " + std::to_string(source) + " seq " + std::to_string(i % 2048) +
              " t=T" + (d >= 0 ? "+" : "") + std::to_string(d) + " payload " +
              decision_hex(prims[i].payload, 4) + "\n";
    }
  }
  if (shown > 12) text += "    (" + std::to_string(shown) + " primitives within the half-width)\n";
  for (const auto& gap : model_.gaps(source)) {
    text += "    source " + std::to_string(source) + " gap [" + decision_hex(gap.start, 12) + ", " +
            (gap.open ? std::string("open") : decision_hex(gap.stop, 12)) + "]\n";
  }
  return text;
}

std::string flags_text(uint64_t flags, int source) {
  unsigned f = static_cast<unsigned>(flags >> (4 * source)) & 0xF;
  char text[64];
  std::snprintf(text, sizeof text, "P%u M%u T0=%u T1=%u", f & 1, (f >> 1) & 1, (f >> 2) & 1,
                (f >> 3) & 1);
  return text;
}

int Bench::compare() {
  // Which eight entries a truncated source uses is left open, so the design's choice is taken
  // and checked for legality, and the flags must then follow that choice.
  sgt_model::DecisionTruncationChoice choice(observed_.size());
  for (size_t i = 0; i < observed_.size(); ++i) {
    for (int s = 0; s < kSources; ++s) {
      bool truncated = (observed_[i].truncated >> s) & 1u;
      choice[i][s] = truncated && observed_[i].range_count[s] == 8 ? observed_[i].range_first[s] : -1;
    }
  }
  DecisionCounts counts;
  std::vector<DecisionReferenceFate> fates;
  std::vector<DecisionResult> expected = model_.decide(&counts, &choice, &fates);
  const DecisionSettings& set = plan_.settings;
  const size_t n = std::min(expected.size(), observed_.size());
  const uint64_t base = (plan_.preset << 8) & sgt_model::kDecisionTimeMask;

  // Skipped references
  auto fate_text = [&](const DecisionReferenceFate& fate) {
    uint64_t before = fate.commit_cycle >= sgt_model::kDecisionFrontierMargin
                          ? fate.commit_cycle - sgt_model::kDecisionFrontierMargin
                          : 0;
    return "reference T=" + decision_hex(fate.time, 12) + " (run time " +
           std::to_string(decision_time_diff(fate.time, base)) +
           " fine steps) committed at cycle " +
           std::to_string(fate.commit_cycle) +
           (fate.late_at_commit ? " while the reference source is late" : "") +
           (fate.rejoin_frame ? " by the frame that rejoins it" : "") + ", frontier at least " +
           decision_hex(model_.frontier_low(before), 12) + " " +
           std::to_string(sgt_model::kDecisionFrontierMargin) + " cycles earlier";
  };
  for (const DecisionReferenceFate& fate : fates) {
    if (!fate.unclear) continue;
    return fail("  stimulus: " + fate_text(fate) +
                "\n  expected (test plan): every reference clearly above or below the merge "
                "frontier while it waits\n  observed: too close to call, " +
                std::to_string(counts.skip_unclear) + " such references");
  }

  for (size_t i = 0; i < n; ++i) {
    const DecisionResult& e = expected[i];
    const Observed& o = observed_[i];
    std::string head = "  stimulus: reference #" + std::to_string(i) + " T=" +
                       decision_hex(e.ref_time, 12) + " (run time " +
                       std::to_string(decision_time_diff(e.ref_time, base)) +
                       " fine steps), reference source " + std::to_string(set.ref_source) + "\n";
    if (e.late_ambiguous != 0) {
      return fail(head + "  expected (test plan): every reference decided well clear of a late "
                  "declaration\n  observed: sources " + decision_hex(e.late_ambiguous, 4) +
                  " became ready within " + std::to_string(sgt_model::kDecisionLateMargin) +
                  " cycles of one, the test cannot call the late bit");
    }
    if (o.ref_time != e.ref_time) {
      std::string skipped_note;
      for (const DecisionReferenceFate& fate : fates) {
        if (fate.skipped && fate.time == o.ref_time) {
          skipped_note = "\n  the observed one is the skipped " + fate_text(fate);
          break;
        }
      }
      return fail(head + "  expected: reference time " + decision_hex(e.ref_time, 12) +
                  "\n  observed: reference time " + decision_hex(o.ref_time, 12) +
                  " at the coincidence output (cycle " + std::to_string(o.cycle) + ")" +
                  skipped_note);
    }
    for (int s = 0; s < set.num_sources; ++s) {
      uint16_t bit = static_cast<uint16_t>(1u << s);
      uint64_t fmask = uint64_t{0xF} << (4 * s);
      if (e.choice_illegal & bit) {
        return fail(head + "  source " + std::to_string(s) + ": half-width " +
                    std::to_string(set.half_width[s]) + "\n" + describe_source(s, e.ref_time) +
                    "  expected: truncated, the eight used are consecutive in-window primitives" +
                    (s == set.ref_source ? " that include the reference itself" : "") +
                    "\n  observed: range {first " + std::to_string(o.range_first[s]) +
                    ", count 8} (cycle " + std::to_string(o.cycle) + ")");
      }
      bool bad = ((e.flags ^ o.flags) & fmask) || ((e.late ^ o.late) & bit) ||
                 ((e.incomplete ^ o.incomplete) & bit) ||
                 ((e.truncated ^ o.truncated) & bit & ~e.truncated_free) ||
                 e.range_count[s] != o.range_count[s] ||
                 (e.range_count[s] != 0 && e.range_first[s] != o.range_first[s]);
      if (!bad) continue;
      auto side = [&](uint64_t flags, uint16_t late, uint16_t inc, uint16_t trunc, uint16_t first,
                      uint8_t count) {
        return flags_text(flags, s) + " late " + std::to_string((late >> s) & 1) +
               " incomplete " + std::to_string((inc >> s) & 1) + " truncated " +
               std::to_string((trunc >> s) & 1) + " range {first " + std::to_string(first) +
               ", count " + std::to_string(count) + "}";
      };
      return fail(head + "  source " + std::to_string(s) +
                  (((set.enable >> s) & 1u) ? " (enabled)" : " (disabled)") + ": half-width " +
                  std::to_string(set.half_width[s]) + ", mult " + std::to_string(set.mult[s]) +
                  ", thresholds " + decision_hex(set.thresh0[s], 4) + "/" +
                  decision_hex(set.thresh1[s], 4) + "\n" + describe_source(s, e.ref_time) +
                  "  expected: " +
                  side(e.flags, e.late, e.incomplete, e.truncated, e.range_first[s],
                       e.range_count[s]) +
                  "\n  observed: " +
                  side(o.flags, o.late, o.incomplete, o.truncated, o.range_first[s],
                       o.range_count[s]) +
                  " (cycle " + std::to_string(o.cycle) + ")");
    }
    if (i >= cond_observed_.size()) break;
    const CondObserved& c = cond_observed_[i];
    if (c.outcome != static_cast<int>(e.outcome) || c.matched != e.matched ||
        c.accepted != e.accepted) {
      std::string obs = c.outcome >= 0 && c.outcome <= 3
                            ? sgt_model::decision_outcome_name(static_cast<DecisionOutcome>(c.outcome))
                            : "code " + std::to_string(c.outcome);
      return fail(head + "  flags " + decision_hex(e.flags, 16) + "\n  expected: outcome " +
                  sgt_model::decision_outcome_name(e.outcome) + ", matched " +
                  decision_hex(e.matched, 4) + ", accepted " + decision_hex(e.accepted, 4) +
                  "\n  observed: outcome " + obs + ", matched " + decision_hex(c.matched, 4) +
                  ", accepted " + decision_hex(c.accepted, 4) + " (cycle " +
                  std::to_string(c.cycle) + ")");
    }
    if (c.candidate && (c.ref_time != o.ref_time || c.late != o.late ||
                        c.incomplete != o.incomplete || c.truncated != o.truncated ||
                        c.range_first != o.range_first || c.range_count != o.range_count)) {
      return fail(head + "  expected: candidate carries the reference time and masks of the " +
                  "coincidence result (late " + decision_hex(o.late, 4) + ", incomplete " +
                  decision_hex(o.incomplete, 4) + ", truncated " + decision_hex(o.truncated, 4) +
                  ")\n  observed: candidate time " + decision_hex(c.ref_time, 12) + ", late " +
                  decision_hex(c.late, 4) + ", incomplete " + decision_hex(c.incomplete, 4) +
                  ", truncated " + decision_hex(c.truncated, 4));
    }
  }

  if (observed_.size() != expected.size()) {
    std::string text = "  stimulus: " + std::to_string(expected.size()) +
                       " reference primitives committed on source " +
                       std::to_string(set.ref_source) + "\n  expected: " +
                       std::to_string(expected.size()) + " references decided\n  observed: " +
                       std::to_string(observed_.size()) + " references at the coincidence output";
    if (observed_.size() < expected.size()) {
      text += ", first missing T=" + decision_hex(expected[observed_.size()].ref_time, 12);
    } else {
      text += ", first extra T=" + decision_hex(observed_[expected.size()].ref_time, 12);
    }
    return fail(text);
  }
  if (cond_observed_.size() != observed_.size()) {
    return fail("  stimulus: " + std::to_string(observed_.size()) +
                " references into the condition stage\n  expected: one outcome or candidate each\n" +
                "  observed: " + std::to_string(cond_observed_.size()));
  }
  if (skipped_ != counts.skipped) {
    std::string first;
    for (const DecisionReferenceFate& fate : fates) {
      if (fate.skipped) {
        first = ", first " + fate_text(fate);
        break;
      }
    }
    return fail("  stimulus: " + std::to_string(fates.size()) + " reference primitives, " +
                std::to_string(counts.skipped) + " of them below the merge frontier" + first +
                "\n  expected: " + std::to_string(counts.skipped) +
                " merge_ctrl_ref_skipped_o pulses\n  observed: " + std::to_string(skipped_));
  }

  // Per-condition counts from the observed outcomes
  DecisionCounts seen;
  for (const CondObserved& c : cond_observed_) {
    for (int k = 0; k < kConditions; ++k) {
      if (!((c.matched >> k) & 1u)) continue;
      ++seen.raw[k];
      if (!((c.accepted >> k) & 1u)) {
        ++seen.prescaled[k];
      } else if (c.outcome == static_cast<int>(DecisionOutcome::kInhibit)) {
        ++seen.inhibit[k];
      } else {
        ++seen.accepted[k];
      }
    }
  }
  for (int k = 0; k < kConditions; ++k) {
    if (seen.raw[k] != counts.raw[k] || seen.prescaled[k] != counts.prescaled[k] ||
        seen.accepted[k] != counts.accepted[k] || seen.inhibit[k] != counts.inhibit[k]) {
      return fail("  stimulus: condition " + std::to_string(k) + ", prescale " +
                  std::to_string(set.prescale[k]) + "\n  expected: raw " +
                  std::to_string(counts.raw[k]) + " prescaled " +
                  std::to_string(counts.prescaled[k]) + " accepted " +
                  std::to_string(counts.accepted[k]) + " inhibit " +
                  std::to_string(counts.inhibit[k]) + "\n  observed: raw " +
                  std::to_string(seen.raw[k]) + " prescaled " + std::to_string(seen.prescaled[k]) +
                  " accepted " + std::to_string(seen.accepted[k]) + " inhibit " +
                  std::to_string(seen.inhibit[k]));
    }
  }

  // Late declarations and rejoins
  for (int s = 0; s < set.num_sources; ++s) {
    size_t declared = model_.late_episodes(s).size();
    size_t rejoined = 0;
    for (const auto& episode : model_.late_episodes(s)) rejoined += episode.rejoined ? 1 : 0;
    if (declared != rtl_declared_[s] || rejoined != rtl_rejoined_[s]) {
      return fail("  stimulus: source " + std::to_string(s) + ", late timeout " +
                  std::to_string(set.late_timeout[s]) + " cycles\n  expected: " +
                  std::to_string(declared) + " late declarations, " + std::to_string(rejoined) +
                  " rejoins\n  observed: " + std::to_string(rtl_declared_[s]) +
                  " late declarations, " + std::to_string(rtl_rejoined_[s]) + " rejoins");
    }
  }
  if (plan_.expect_late_declared != 0) {
    for (int s = 0; s < set.num_sources; ++s) {
      if (!((plan_.expect_late_declared >> s) & 1u)) continue;
      if (model_.late_episodes(s).empty()) {
        return fail("  stimulus: source " + std::to_string(s) +
                    " silent past its late timeout\n  expected (test plan): a late declaration\n" +
                    "  observed: the model saw none, the test is not exercising lateness");
      }
    }
  }

  // Backlog drain rate
  if (plan_.measure_backlog) {
    uint64_t backlog = backlog_committed_ - backlog_decided_;
    if (backlog < 500) {
      return fail("  stimulus: horizon hold until cycle " + std::to_string(plan_.backlog_release) +
                  "\n  expected (test plan): a backlog of at least 500 references\n" +
                  "  observed: backlog " + std::to_string(backlog) + " (test setup too weak)");
    }
    uint64_t first = observed_[backlog_decided_].cycle;
    uint64_t last = observed_[backlog_decided_ + backlog - 1].cycle;
    double rate = static_cast<double>(backlog) / static_cast<double>(last - first + 1);
    std::printf("backlog of %" PRIu64 " references drained in %" PRIu64
                " cycles (%.3f per cycle), first %" PRIu64 " cycles after the release\n",
                backlog, last - first + 1, rate, first - plan_.backlog_release);
    if (rate < 0.9) {
      return fail("  stimulus: " + std::to_string(backlog) +
                  " references held behind one source's watermark, released at cycle " +
                  std::to_string(plan_.backlog_release) +
                  "\n  expected: drain at 0.9 references per cycle or more\n  observed: " +
                  std::to_string(rate) + " per cycle (" + std::to_string(last - first + 1) +
                  " cycles)");
    }
  }

  // Coverage of what the test is for
  int with_late = 0;
  int with_incomplete = 0;
  int with_truncated = 0;
  int eight_truncated = 0;
  int eight_clear = 0;
  int eight_free = 0;
  int edge_in = 0;
  int edge_out = 0;
  int late_complete = 0;
  for (const DecisionResult& e : expected) {
    with_late += e.late != 0;
    for (int s = 0; s < set.num_sources; ++s) {
      if (!((e.late >> s) & 1u)) continue;
      for (const auto& episode : model_.late_episodes(s)) {
        if (!episode.watermark_valid &&
            decision_time_diff(decision_time_add(e.ref_time, set.half_width[s]),
                               episode.watermark) < 0) {
          ++late_complete;
          break;
        }
      }
    }
    with_incomplete += e.incomplete != 0;
    with_truncated += e.truncated != 0;
    eight_truncated += (e.eight & e.truncated) != 0;
    eight_clear += (e.eight & ~e.truncated & ~e.truncated_free) != 0;
    eight_free += e.truncated_free != 0;
    if (plan_.edge_offset < 0) continue;
    for (int s = 0; s < set.num_sources; ++s) {
      if (s == set.ref_source) continue;
      for (const DecisionPrim& prim : model_.committed(s)) {
        int64_t d = std::llabs(decision_time_diff(prim.time, e.ref_time));
        if (d == plan_.edge_offset && ((e.flags >> (4 * s)) & 1u)) ++edge_in;
        if (d == plan_.edge_offset + 1 && !((e.flags >> (4 * s)) & 1u)) ++edge_out;
      }
    }
  }
  std::printf("%zu references, %" PRIu64 " candidates, %" PRIu64 " no match, %" PRIu64
              " prescaled, %" PRIu64 " inhibit; with late %d (%d with a complete window), "
              "incomplete %d, truncated %d; edge hits in %d, one step out %d\n",
              expected.size(), counts.candidates, counts.no_match, counts.all_prescaled,
              counts.inhibited, with_late, late_complete, with_incomplete, with_truncated, edge_in,
              edge_out);
  std::printf("exactly eight in range: truncated %d, clear %d, either %d\n", eight_truncated,
              eight_clear, eight_free);
  int skipped_late = 0;
  int after_rejoin = 0;
  int skipped_rejoin = 0;
  const auto& ref_episodes = model_.late_episodes(set.ref_source);
  for (const DecisionReferenceFate& fate : fates) {
    if (fate.skipped && fate.late_at_commit && !fate.rejoin_frame) ++skipped_late;
    if (fate.skipped || ref_episodes.empty() || !ref_episodes.back().rejoined) continue;
    if (fate.commit_cycle > ref_episodes.back().rejoin_cycle) ++after_rejoin;
  }
  // Stalled primitives skipped by the rejoining frame
  if (plan_.stall_rel >= 0) {
    uint64_t stalled = decision_time_add(base, plan_.stall_rel);
    for (const DecisionReferenceFate& fate : fates) {
      int64_t offset = decision_time_diff(fate.time, stalled);
      if (offset < 0 || offset >= 8 * kMaxFramePrims) continue;
      if (!fate.skipped || !fate.rejoin_frame) continue;
      for (const auto& episode : ref_episodes) {
        if (stall_write_cycle_ < episode.declared_cycle && episode.rejoined &&
            episode.rejoin_cycle == fate.commit_cycle) {
          ++skipped_rejoin;
        }
      }
    }
  }
  if (plan_.need_skipped_late != 0 || plan_.need_skipped_rejoin != 0 ||
      plan_.need_after_rejoin != 0) {
    std::printf("%" PRIu64 " skipped; %d committed below the frontier while late, %d stalled "
                "since before the declaration and committed by the rejoining frame, %d started "
                "after the rejoin\n",
                counts.skipped, skipped_late, skipped_rejoin, after_rejoin);
  }
  if (skipped_late < plan_.need_skipped_late || skipped_rejoin < plan_.need_skipped_rejoin ||
      after_rejoin < plan_.need_after_rejoin) {
    return fail("  stimulus: test plan " + name_ + "\n  expected (test plan): at least " +
                std::to_string(plan_.need_skipped_late) +
                " references skipped after a commit below the frontier while the reference source "
                "is late, " + std::to_string(plan_.need_skipped_rejoin) +
                " skipped that were written before the declaration and committed by the frame "
                "that rejoins, " + std::to_string(plan_.need_after_rejoin) +
                " started after the rejoin\n  observed: " + std::to_string(skipped_late) + ", " +
                std::to_string(skipped_rejoin) + " (first written at cycle " +
                (stall_write_cycle_ == UINT64_MAX ? std::string("none")
                                                  : std::to_string(stall_write_cycle_)) +
                "), " + std::to_string(after_rejoin));
  }
  if (late_complete < plan_.need_late_complete) {
    return fail("  stimulus: test plan " + name_ +
                "\n  expected (test plan): at least " + std::to_string(plan_.need_late_complete) +
                " references seen late through an invalid watermark with a complete window\n"
                "  observed: " + std::to_string(late_complete));
  }
  if (with_late < plan_.need_late || with_incomplete < plan_.need_incomplete ||
      with_truncated < plan_.need_truncated || edge_in < plan_.need_edge_in ||
      edge_out < plan_.need_edge_out || eight_truncated < plan_.need_eight_truncated ||
      eight_clear < plan_.need_eight_clear) {
    return fail("  stimulus: test plan " + name_ +
                "\n  expected (test plan): at least late " + std::to_string(plan_.need_late) +
                ", incomplete " + std::to_string(plan_.need_incomplete) + ", truncated " +
                std::to_string(plan_.need_truncated) + ", edge in " +
                std::to_string(plan_.need_edge_in) + ", edge out " +
                std::to_string(plan_.need_edge_out) + ", exactly eight truncated " +
                std::to_string(plan_.need_eight_truncated) + ", exactly eight clear " +
                std::to_string(plan_.need_eight_clear) + " references\n  observed: late " +
                std::to_string(with_late) + ", incomplete " + std::to_string(with_incomplete) +
                ", truncated " + std::to_string(with_truncated) + ", edge in " +
                std::to_string(edge_in) + ", edge out " + std::to_string(edge_out) +
                ", exactly eight truncated " + std::to_string(eight_truncated) + ", clear " +
                std::to_string(eight_clear));
  }
  return 0;
}

// The bench stands in for the control block at the spill boundary. The boundary opens in the
// cycle after the spill start s and closes after the cycle of the switch, which comes when the
// merge reports the boundary reached and no reference started in that cycle or the four before.
// Signals are sampled in the cycle they belong to, before the clock edge.
void Bench::boundary_cycle(uint64_t cycle) {
  const uint64_t boundary = (((plan_.preset + plan_.boundary_start) & kCoarseMask) << 8);
  if (cycle == plan_.boundary_start + 1) boundary_open_ = true;
  top_->boundary_valid_i = boundary_open_;
  top_->boundary_time_i = boundary;
  top_->eval();
  if (top_->merge_valid_o) {
    last_start_seen_ = true;
    last_start_ = cycle;
  }
  for (int s = 0; s < kSources; ++s) {
    if (!late_seen_[s] && ((top_->late_o >> s) & 1u)) {
      late_seen_[s] = true;
      late_rise_[s] = cycle;
    }
  }
  if (!boundary_open_) return;
  bool busy = last_start_seen_ && cycle <= last_start_ + 4;
  if (top_->boundary_reached_o && !busy) {
    boundary_open_ = false;
    boundary_switched_ = true;
    boundary_switch_ = cycle;
    switch_frontier_ = top_->frontier_o;
    boundary_trace_ = "frontier " + decision_hex(top_->frontier_o, 12) + " at the switch";
  } else if (decision_time_diff(top_->frontier_o, boundary) >= 0 && !top_->boundary_reached_o &&
             !busy) {
    boundary_trace_ = "frontier " + decision_hex(top_->frontier_o, 12) + " at cycle " +
                      std::to_string(cycle) + " without the boundary reached";
  }
}

// Switch cycle max(s, D, P + 3) + 2 with the frontier at {B, 0}, from the specification of the
// spill boundary while every enabled source is late.
int Bench::boundary_compare() {
  const DecisionSettings& set = plan_.settings;
  const uint64_t s = plan_.boundary_start;
  const uint64_t boundary = (((plan_.preset + s) & kCoarseMask) << 8);
  uint64_t expected = s;
  uint64_t last_declared = 0;
  bool any_enabled = false;
  std::string terms = "s " + std::to_string(s);
  for (int source = 0; source < set.num_sources; ++source) {
    if (!((set.enable >> source) & 1u)) continue;
    const auto& episodes = model_.late_episodes(source);
    if (episodes.empty() || episodes.back().rejoined) {
      return fail("  stimulus: every enabled source silent\n  expected (test plan): source " +
                  std::to_string(source) + " declared late\n  observed: the model has it on time");
    }
    uint64_t declared = episodes.back().declared_cycle;
    if (!late_seen_[source] || late_rise_[source] != declared + 1) {
      return fail("  stimulus: source " + std::to_string(source) + " silent, declared late by "
                  "the model in cycle " + std::to_string(declared) +
                  "\n  expected: late flag of the horizon set from cycle " +
                  std::to_string(declared + 1) + "\n  observed: " +
                  (late_seen_[source] ? "from cycle " + std::to_string(late_rise_[source])
                                      : std::string("never set")));
    }
    last_declared = std::max(last_declared, declared);
    any_enabled = true;
  }
  if (any_enabled) {
    expected = std::max(expected, last_declared);
    terms += ", D " + std::to_string(last_declared);
  }
  if (last_start_seen_) {
    expected = std::max(expected, last_start_ + 3);
    terms += ", P " + std::to_string(last_start_);
  }
  expected += 2;
  if (!boundary_switched_ || boundary_switch_ != expected || switch_frontier_ != boundary) {
    return fail("  stimulus: spill boundary B " + decision_hex(boundary, 12) + " at cycle " +
                std::to_string(s) + ", every enabled source late (" + terms +
                ")\n  expected: decision switch in cycle max(s, D, P + 3) + 2 = " +
                std::to_string(expected) + " with the frontier at B\n  observed: " +
                (boundary_switched_ ? "switch in cycle " + std::to_string(boundary_switch_)
                                    : std::string("no switch")) +
                ", " + boundary_trace_);
  }
  std::printf("  boundary switch in cycle %" PRIu64 " (%s), %s\n", boundary_switch_,
              terms.c_str(), boundary_trace_.c_str());
  return 0;
}

int Bench::run() {
  context_ = std::make_unique<VerilatedContext>();
  coverage_write_ = std::make_unique<CoverageWrite>(context_.get(), coverage_file_);
  context_->randReset(2);
  context_->randSeed(rand_seed_);
  top_ = std::make_unique<Vtb>(context_.get());
  model_.configure(plan_.settings);
  // The model sees a commit in the cycle the receiver commits, four cycles after the trailer.
  sgt_model::DecisionStartLeads leads;
  leads.reference -= 4;
  leads.cover -= 4;
  leads.cover_entry -= 4;
  leads.rejoin -= 4;
  model_.start_leads(leads);
  generate_traffic();
  std::printf("test %s seed %" PRIu64 ": reference source %d, enable %04x, conditions %04x\n",
              name_.c_str(), seed_, plan_.settings.ref_source, plan_.settings.enable,
              plan_.settings.cond_enable);
  for (int c = 0; c < kConditions; ++c) {
    if (!((plan_.settings.cond_enable >> c) & 1u)) continue;
    std::printf("  condition %d prescale %u codes %016" PRIx64 "%016" PRIx64 "\n", c,
                plan_.settings.prescale[c], plan_.settings.codes[c][1], plan_.settings.codes[c][0]);
  }

  // Reset, settings, run start
  top_->rst_ni = 0;
  top_->run_start_i = 0;
  top_->preset_i = plan_.preset & kCoarseMask;
  top_->sched_resolve_i = 0;
  top_->rx_write_i = 0;
  top_->rx_commit_i = 0;
  top_->rx_abort_i = 0;
  top_->rx_link_down_i = 0;
  top_->rx_commit_seq_gap_i = 0;
  top_->boundary_valid_i = 0;
  top_->boundary_time_i = 0;
  apply_settings();
  for (int i = 0; i < 4; ++i) clock();
  top_->rst_ni = 1;
  for (int i = 0; i < 3; ++i) clock();
  top_->run_start_i = 1;
  clock();
  top_->run_start_i = 0;
  model_.run_start(plan_.preset & kCoarseMask, 0);

  const uint64_t end = plan_.traffic_end + plan_.drain;
  for (cycle_ = 0; cycle_ < end; ++cycle_) {
    uint64_t now = top_->now_o;
    if (now != ((plan_.preset + cycle_) & kCoarseMask)) {
      return fail("  stimulus: run start with preset " + decision_hex(plan_.preset, 10) +
                  "\n  expected: now " + decision_hex((plan_.preset + cycle_) & kCoarseMask, 10) +
                  "\n  observed: now " + decision_hex(now, 10) + " (bench counter)");
    }
    model_.tick(now, cycle_);
    drive_sources(cycle_, now);
    if (!failure_.empty()) return fail(failure_);

    top_->sched_resolve_i = 0;
    if (!resolves_.empty() && resolves_.front().second <= cycle_) {
      top_->sched_resolve_i = 1;
      top_->sched_resolve_tag_i = resolves_.front().first;
      resolves_.pop_front();
    }
    if (plan_.measure_backlog && cycle_ == plan_.backlog_release) {
      backlog_committed_ = model_.committed(plan_.settings.ref_source).size();
      backlog_decided_ = observed_.size();
    }
    if (plan_.boundary_start != 0) boundary_cycle(cycle_);

    clock();
    size_t before = observed_.size();
    observe(cycle_);

    // Watchdog on decisions
    size_t committed = model_.committed(plan_.settings.ref_source).size();
    size_t handled = observed_.size() + skipped_;
    if (observed_.size() != before || committed <= handled) last_progress_ = cycle_;
    if (committed > handled && cycle_ > last_progress_ + kWatchdogCycles) {
      return fail("  stimulus: " + std::to_string(committed) + " references committed\n" +
                  "  expected: a reference decided at least every " +
                  std::to_string(kWatchdogCycles) + " cycles while any is waiting\n" +
                  "  observed: none since cycle " + std::to_string(last_progress_) + ", " +
                  std::to_string(observed_.size()) + " decided, " + std::to_string(skipped_) +
                  " skipped (watchdog)");
    }
    if (plan_.check_frontier_bounds) frontier_trace_.push_back(top_->frontier_o);

    if (plan_.check_frontier && cycle_ >= plan_.frontier_from && cycle_ < plan_.frontier_to) {
      uint64_t frontier = top_->frontier_o;
      if (!frontier_seen_) {
        frontier_seen_ = true;
        frontier_first_ = frontier;
      } else if (decision_time_diff(frontier, frontier_last_) < 0) {
        return fail("  stimulus: reference source silent and declared late\n"
                    "  expected: merge frontier never moves back\n  observed: frontier " +
                    decision_hex(frontier_last_, 12) + " then " + decision_hex(frontier, 12));
      }
      frontier_last_ = frontier;
    }
  }

  if (plan_.boundary_start != 0) {
    int result = boundary_compare();
    if (result != 0) return result;
  }
  if (plan_.check_frontier) {
    int64_t moved = decision_time_diff(frontier_last_, frontier_first_);
    int64_t span = static_cast<int64_t>(plan_.frontier_to - plan_.frontier_from) * 256;
    if (!frontier_seen_ || moved < span - 300 * 256) {
      return fail("  stimulus: reference source silent and late from cycle " +
                  std::to_string(plan_.frontier_from) + " to " + std::to_string(plan_.frontier_to) +
                  ", other sources busy\n  expected: merge frontier advances with the horizon, by "
                  "at least " + std::to_string(span / 256 - 300) +
                  " cycles\n  observed: advanced by " + std::to_string(moved / 256) + " cycles");
    }
  }
  if (plan_.check_frontier_bounds) {
    const uint64_t margin = sgt_model::kDecisionFrontierMargin;
    for (uint64_t c = 16; c < frontier_trace_.size(); ++c) {
      uint64_t frontier = frontier_trace_[c];
      uint64_t low = model_.frontier_low(c >= margin ? c - margin : 0);
      uint64_t high = 0;
      bool bounded = model_.frontier_high(c + 1, &high);
      const auto& episodes = model_.late_episodes(plan_.settings.ref_source);
      std::string stimulus =
          "  stimulus: reference source " + std::to_string(plan_.settings.ref_source) +
          (episodes.empty() ? std::string()
                            : ", declared late at cycle " +
                                  std::to_string(episodes.front().declared_cycle)) +
          ", merge frontier at cycle " + std::to_string(c) + "\n";
      if (decision_time_diff(frontier, frontier_trace_[c - 1]) < 0) {
        cycle_ = c;
        return fail(stimulus + "  expected: the frontier never moves back\n  observed: " +
                    decision_hex(frontier_trace_[c - 1], 12) + " then " +
                    decision_hex(frontier, 12));
      }
      if (decision_time_diff(frontier, low) < 0 ||
          (bounded && decision_time_diff(frontier, high) > 0)) {
        cycle_ = c;
        return fail(stimulus + "  expected: at least " + decision_hex(low, 12) +
                    " (horizon of the other sources " + std::to_string(margin) +
                    " cycles earlier while the reference source is late), at most " +
                    (bounded ? decision_hex(high, 12) : std::string("?")) +
                    " (highest reference watermark so far, or other sources' horizon while the "
                    "reference source is late)\n  observed: " +
                    decision_hex(frontier, 12));
      }
    }
  }
  for (int s = 0; s < kSources; ++s) {
    if (!sources_[s].pending.empty() && sources_[s].pending.front().rel_time <
                                            static_cast<int64_t>(plan_.traffic_end) * 256) {
      return fail("  stimulus: source " + std::to_string(s) +
                  "\n  expected (test plan): every generated primitive sent\n  observed: " +
                  std::to_string(sources_[s].pending.size()) + " still pending");
    }
  }
  if (verbose_) {
    const uint64_t base = (plan_.preset << 8) & sgt_model::kDecisionTimeMask;
    for (size_t i = 0; i < observed_.size(); ++i) {
      const Observed& o = observed_[i];
      std::printf("reference %zu cycle %" PRIu64 " run time %" PRId64 " late %04x incomplete %04x"
                  " truncated %04x\n",
                  i, o.cycle, decision_time_diff(o.ref_time, base), o.late, o.incomplete,
                  o.truncated);
    }
  }
  int result = compare();
  top_->final();
  if (result != 0) return result;
  std::printf("PASS %s seed=%" PRIu64 "\n", name_.c_str(), seed_);
  return 0;
}

// TEST PLANS
void random_conditions(Bench& bench, uint32_t sources_used) {
  auto& rng = bench.rng();
  DecisionSettings& set = bench.plan().settings;
  set.cond_enable = 0;
  std::vector<int> usable;
  for (int s = 0; s < kSources; ++s) {
    if ((sources_used >> s) & 1u) usable.push_back(s);
  }
  for (int c = 0; c < kConditions; ++c) {
    if (rng() % 3 == 0) set.cond_enable |= 1u << c;
    uint32_t roll = rng() % 6;
    set.prescale[c] = roll == 0 ? 0 : (roll < 4 ? 1 : 1 + rng() % 5);
    set.codes[c] = {0, 0};
    for (int f = 0; f < 64; ++f) {
      if (rng() % 5 == 0) set.codes[c][f / 32] |= uint64_t{3} << (2 * (f % 32));
    }
    int terms = rng() % 40 == 0 ? 0 : 1 + static_cast<int>(rng() % 4);
    for (int k = 0; k < terms; ++k) {
      int s = usable[rng() % usable.size()];
      int f = 4 * s + static_cast<int>(rng() % 4);
      uint64_t code = (rng() % 4 == 0) ? 2 : 1;
      set.codes[c][f / 32] &= ~(uint64_t{3} << (2 * (f % 32)));
      set.codes[c][f / 32] |= code << (2 * (f % 32));
    }
  }
}

void base_plan(Bench& bench, double rate) {
  auto& rng = bench.rng();
  Plan& plan = bench.plan();
  DecisionSettings& set = plan.settings;
  set.num_sources = kSources;
  set.ref_source = static_cast<int>(rng() % kSources);
  set.enable = 0xFFFF;
  set.arrival_window = 16384;
  set.trigger_enable = true;
  for (int s = 0; s < kSources; ++s) {
    set.half_width[s] = static_cast<uint32_t>(rng() % 769);
    plan.half_width_max[s] = set.half_width[s];
    set.mult[s] = 1 + static_cast<uint32_t>(rng() % 3);
    set.thresh0[s] = static_cast<uint16_t>(rng() % 0x8000);
    set.thresh1[s] = static_cast<uint16_t>(0x8000 + rng() % 0x8000);
    set.late_timeout[s] = 4096;
    plan.rate[s] = rate;
  }
  random_conditions(bench, set.enable);
}

void add_burst(Bench& bench, int source, int count, int64_t rel_time) {
  for (int k = 0; k < count; ++k) {
    PendingPrim prim{rel_time, static_cast<uint16_t>(bench.rng()()),
                     static_cast<uint64_t>(rel_time / 256 + 2)};
    bench.plan().extra.push_back({source, prim});
  }
}

bool on_ref_count(const std::string& test) { return test.find("_ref") != std::string::npos; }

bool build_plan(const std::string& test, Bench& bench) {
  auto& rng = bench.rng();
  Plan& plan = bench.plan();
  DecisionSettings& set = plan.settings;

  if (test == "burst9_ref" || test == "burst64_ref" || test == "burst9_other" ||
      test == "burst64_other") {
    base_plan(bench, 0.05);
    plan.traffic_end = 12000;
    int count = test.find("64") != std::string::npos ? 64 : 9;
    plan.need_truncated = on_ref_count(test) ? 3 * count : 3;
    bool on_ref = test.find("_ref") != std::string::npos;
    int target = on_ref ? set.ref_source : (set.ref_source + 5) % kSources;
    for (int b = 0; b < 3; ++b) {
      int64_t t0 = (2000 + 3000 * b) * 256 + static_cast<int64_t>(rng() % 256);
      add_burst(bench, target, count, t0);
      if (!on_ref) {
        // References before, on and after the burst, inside its half-width
        int64_t hw = set.half_width[target];
        for (int64_t d : {-hw, -hw / 2, int64_t{0}, hw / 2, hw, hw + 1}) {
          plan.extra.push_back({set.ref_source, {t0 + d, static_cast<uint16_t>(rng()),
                                                 static_cast<uint64_t>((t0 + d) / 256 + 3)}});
        }
      }
    }
    return true;
  }

  if (test == "eight_in_range") {
    // Exactly eight primitives of one source in the window of a reference, committed 50 cycles
    // ahead, while the source holds its watermark below the window's upper edge, so the reference
    // starts before the covering frame and the bit is set
    base_plan(bench, 0.05);
    plan.traffic_end = 12000;
    plan.need_eight_truncated = 3;
    int target = (set.ref_source + 5) % kSources;
    plan.rate[target] = 0.0;
    set.half_width[target] = 768;
    plan.half_width_max[target] = 768;
    for (int b = 0; b < 3; ++b) {
      uint64_t at = 2000 + 3000 * b;
      int64_t t0 = static_cast<int64_t>(at) * 256 + static_cast<int64_t>(rng() % 256);
      uint64_t sent = at - 50;
      for (int64_t d : {-700, -500, -300, -100, 100, 300, 500, 700})
        plan.extra.push_back({target, {t0 + d, static_cast<uint16_t>(rng()), sent}});
      plan.extra.push_back({set.ref_source, {t0, static_cast<uint16_t>(rng()), sent}});
      plan.holds.push_back({target, sent + 35, at + 120});
    }
    return true;
  }

  if (test == "eight_in_range_covered") {
    // Exactly eight primitives of one source in the window of a reference, with the source's
    // watermark past the window's upper edge by the time the eighth reaches the merge. The
    // reference comes 170 cycles after the eight and at least two idle heartbeats after the
    // covering watermark, or waits while the eighth comes in the covering frame, alone or with the
    // other seven. Every start then comes after the covering frame, so the bit is clear.
    base_plan(bench, 0.05);
    plan.traffic_end = 12000;
    plan.need_eight_clear = 3;
    int target = (set.ref_source + 5) % kSources;
    plan.rate[target] = 0.0;
    set.half_width[target] = 768;
    plan.half_width_max[target] = 768;
    for (int b = 0; b < 3; ++b) {
      uint64_t at = 2000 + 3000 * b;
      int64_t t0 = static_cast<int64_t>(at) * 256 + static_cast<int64_t>(rng() % 256);
      uint64_t ref_sent = b == 0 ? at + 120 : at - 50;
      for (int64_t d : {-700, -500, -300, -100, 100, 300, 500, 700}) {
        uint64_t sent = b == 0 || (b == 1 && d < 700) ? at - 50 : at + 10;
        plan.extra.push_back({target, {t0 + d, static_cast<uint16_t>(rng()), sent}});
      }
      plan.extra.push_back({set.ref_source, {t0, static_cast<uint16_t>(rng()), ref_sent}});
      plan.quiet.push_back({set.ref_source, t0 - 100 * 256, t0});
      plan.quiet.push_back({set.ref_source, t0 + 1, t0 + 100 * 256});
    }
    return true;
  }

  if (test == "hw_pending") {
    base_plan(bench, 0.1);
    for (int s = 0; s < kSources; ++s) {
      set.half_width[s] = static_cast<uint32_t>(rng() % 400);
      plan.half_width_max[s] = 768;
    }
    plan.traffic_end = 15000;
    return true;
  }

  if (test == "quiet_ref") {
    base_plan(bench, 0.3);
    plan.rate[set.ref_source] = 0.0;
    plan.traffic_end = 9000;
    for (int k = 0; k < 40; ++k) {
      int64_t t = (8000 + 25 * k) * 256 + static_cast<int64_t>(rng() % 256);
      plan.extra.push_back(
          {set.ref_source, {t, static_cast<uint16_t>(rng()), static_cast<uint64_t>(t / 256 + 1)}});
    }
    return true;
  }

  if (test == "backlog") {
    base_plan(bench, 0.02);
    int held = (set.ref_source + 3) % kSources;
    plan.rate[set.ref_source] = 0.42;
    plan.rate[held] = 0.0;
    plan.traffic_end = 4000;
    plan.drain = 3000;
    plan.silences.push_back({held, 400, 2100});
    plan.measure_backlog = true;
    plan.backlog_release = 2100;
    for (int s = 0; s < kSources; ++s) set.half_width[s] = static_cast<uint32_t>(rng() % 200);
    for (int s = 0; s < kSources; ++s) plan.half_width_max[s] = set.half_width[s];
    return true;
  }

  if (test == "edge_hw0" || test == "edge_hw1" || test == "edge_hw768") {
    base_plan(bench, 0.0);
    uint32_t hw = test == "edge_hw0" ? 0 : (test == "edge_hw1" ? 1 : 768);
    for (int s = 0; s < kSources; ++s) {
      set.half_width[s] = hw;
      plan.half_width_max[s] = hw;
      set.mult[s] = 1;
    }
    plan.traffic_end = 40 * 500 + 2000;
    plan.edge_offset = hw;
    plan.need_edge_in = 40 * 7;
    plan.need_edge_out = 40 * 7;
    for (int j = 0; j < 40; ++j) {
      int64_t t = (1000 + 500 * j) * 256 + static_cast<int64_t>(rng() % 256);
      plan.extra.push_back(
          {set.ref_source, {t, static_cast<uint16_t>(rng()), static_cast<uint64_t>(t / 256 + 1)}});
      for (int s = 0; s < kSources; ++s) {
        if (s == set.ref_source) continue;
        int64_t h = hw;
        int64_t offsets[4] = {h, -h, h + 1, -h - 1};
        int64_t d = offsets[(s + j) % 4];
        plan.extra.push_back({s, {t + d, static_cast<uint16_t>(rng()),
                                  static_cast<uint64_t>((t + d) / 256 + 1 + rng() % 8)}});
      }
    }
    return true;
  }

  if (test == "wrap") {
    base_plan(bench, 0.1);
    plan.preset = ((uint64_t{1} << 40) - 5000);
    plan.traffic_end = 12000;
    // References a few fine steps before the wrap with hits just after it
    int64_t wrap_rel = 5000 * 256;
    int other = (set.ref_source + 1) % kSources;
    set.half_width[other] = std::max<uint32_t>(set.half_width[other], 300);
    plan.half_width_max[other] = set.half_width[other];
    for (int64_t d : {-6, -130, -255}) {
      int64_t t = wrap_rel + d;
      plan.extra.push_back({set.ref_source, {t, static_cast<uint16_t>(rng()), 5002}});
      plan.extra.push_back({other, {wrap_rel + 10, static_cast<uint16_t>(rng()), 5002}});
      plan.extra.push_back({other, {t - 20, static_cast<uint16_t>(rng()), 5002}});
    }
    return true;
  }

  if (test == "gaps") {
    base_plan(bench, 0.1);
    plan.traffic_end = 20000;
    int ref = set.ref_source;
    int a = (ref + 1) % kSources;
    int b = (ref + 2) % kSources;
    int c = (ref + 3) % kSources;
    for (int k = 0; k < 4; ++k) {
      uint64_t at = 2000 + 4000 * k;
      plan.fates.push_back({a, at, FrameFate::kAbort, false});
      plan.fates.push_back({b, at + 700, FrameFate::kSequenceGap, false});
      plan.silences.push_back({c, at + 1400, at + 1700});
      plan.link_downs.push_back({c, at + 1600});
      plan.fates.push_back({ref, at + 2500, FrameFate::kAbort, false});
    }
    plan.need_incomplete = 4;
    return true;
  }

  if (test == "late") {
    base_plan(bench, 0.1);
    plan.traffic_end = 14000;
    int ref = set.ref_source;
    int x = (ref + 4) % kSources;
    set.late_timeout[x] = 300;
    // Silent for ten late timeouts, then back, with no reference near the rejoin
    plan.silences.push_back({x, 3000, 6000});
    plan.quiet.push_back({x, (3000 - 100) * 256, (6000 + 100) * 256});
    plan.quiet.push_back({ref, (6000 - 1000) * 256, (6000 + 1000) * 256});
    plan.rejoins.push_back({x, 6000, 6000 * 256, false, false});
    plan.expect_late_declared = 1u << x;
    plan.need_late = 20;
    return true;
  }

  if (test == "late_invalid") {
    // A source goes late through an invalid watermark while another source holds older
    // references, which then see the first source as late although their windows were complete.
    base_plan(bench, 0.1);
    plan.traffic_end = 14000;
    int ref = set.ref_source;
    int x = (ref + 4) % kSources;
    int y = (ref + 7) % kSources;
    set.arrival_window = 1500;
    plan.silences.push_back({x, 3000, 6000});
    plan.holds.push_back({y, 2900, 4800});
    plan.quiet.push_back({x, (3000 - 100) * 256, (6000 + 100) * 256});
    plan.quiet.push_back({ref, (6000 - 1000) * 256, (6000 + 1000) * 256});
    plan.rejoins.push_back({x, 6000, 6000 * 256, false, false});
    plan.expect_late_declared = 1u << x;
    plan.need_late = 20;
    plan.need_late_complete = 3;
    return true;
  }

  if (test == "dead_ref") {
    base_plan(bench, 0.3);
    plan.traffic_end = 14000;
    int ref = set.ref_source;
    plan.rate[ref] = 0.05;
    set.late_timeout[ref] = 1000;
    plan.silences.push_back({ref, 2000, 10000});
    plan.quiet.push_back({ref, (2000 - 100) * 256, (10000 + 1000) * 256});
    plan.rejoins.push_back({ref, 10000, (10000 + 500) * 256, false, false});
    plan.check_frontier = true;
    plan.frontier_from = 2000 + 1000 + 100;
    plan.frontier_to = 10000;
    plan.expect_late_declared = 1u << ref;
    return true;
  }

  if (test == "ref_late_catchup") {
    // The reference source holds its watermark, is declared late, and sends its backlog after
    // the frontier has passed it. A quiet stretch separates the backlog from later references.
    base_plan(bench, 0.1);
    plan.traffic_end = 10000;
    int ref = set.ref_source;
    set.late_timeout[ref] = 300;
    plan.holds.push_back({ref, 3000, 6000});
    plan.quiet.push_back({ref, 2800 * 256, 3000 * 256});
    plan.quiet.push_back({ref, 5500 * 256, 6900 * 256});
    plan.rejoins.push_back({ref, 0, 6900 * 256, false, true});
    plan.expect_late_declared = 1u << ref;
    plan.check_frontier_bounds = true;
    plan.need_skipped_late = 100;
    plan.need_after_rejoin = 50;
    return true;
  }

  if (test == "ref_late_rejoin") {
    // A full frame of reference primitives is written and stalls before its heartbeat until long
    // after the declaration, then commits with a watermark above the frontier. Fourteen of them
    // keep the merge busy past the cycle in which the rejoin takes effect.
    base_plan(bench, 0.1);
    plan.traffic_end = 8000;
    int ref = set.ref_source;
    set.late_timeout[ref] = 300;
    int64_t t0 = 3000 * 256 + static_cast<int64_t>(rng() % 256);
    for (int k = 0; k < kMaxFramePrims; ++k) {
      int64_t t = t0 + 8 * k;
      plan.extra.push_back(
          {ref, {t, static_cast<uint16_t>(rng()), static_cast<uint64_t>(t0 / 256 + 1)}});
    }
    plan.quiet.push_back({ref, 2800 * 256, t0});
    plan.quiet.push_back({ref, t0 + 8 * kMaxFramePrims, 3900 * 256});
    plan.stall_rel = t0;
    plan.stall_until = 3800;
    plan.rejoins.push_back({ref, 0, 3900 * 256, false, true});
    plan.expect_late_declared = 1u << ref;
    plan.check_frontier_bounds = true;
    plan.need_skipped_rejoin = kMaxFramePrims;
    plan.need_after_rejoin = 50;
    return true;
  }

  if (test == "boundary_late" || test == "boundary_late_last" || test == "boundary_late_wait" ||
      test == "boundary_none") {
    // Every link falls silent at cycle 3000, and a spill boundary opens while every enabled
    // source is late (or, for the last one, before the last source is declared late).
    base_plan(bench, 0.1);
    plan.traffic_end = 6000;
    plan.drain = 1000;
    plan.boundary_start = 4000;
    for (int s = 0; s < kSources; ++s) {
      set.late_timeout[s] = 300;
      plan.silences.push_back({s, 3000, 7000});
      plan.quiet.push_back({s, 2950 * 256, 7000 * 256});
    }
    if (test == "boundary_late_last") {
      set.late_timeout[(set.ref_source + 6) % kSources] = 2000;
    }
    if (test == "boundary_late_wait") {
      // Three references after the other watermarks wait for the last declaration, so the last
      // start falls right before the switch.
      int ref = set.ref_source;
      set.late_timeout[(ref + 6) % kSources] = 2000;
      plan.silences[ref].from = 3100;
      for (int k = 0; k < 3; ++k) {
        int64_t t = 3050 * 256 + 40 * k;
        plan.extra.push_back({ref, {t, static_cast<uint16_t>(rng()), 3051}});
      }
      plan.quiet[ref] = {ref, 3060 * 256, 7000 * 256};
    }
    if (test == "boundary_none") {
      set.enable = 0;
      set.arrival_window = 1000;
      for (int s = 0; s < kSources; ++s) plan.rate[s] = 0.0;
    }
    return true;
  }

  if (test == "random" || test == "random_inhibit" || test == "random_all") {
    base_plan(bench, 96.0 / 960.0);
    plan.traffic_end = 40000;
    for (int s = 0; s < kSources; ++s) {
      set.mult[s] = 1 + static_cast<uint32_t>(rng() % 8);
      if (rng() % 3 == 0) set.mult[s] = 1;
      if (test != "random_all" && s != set.ref_source && rng() % 6 == 0) set.enable &= ~(1u << s);
    }
    plan.full_is_error = static_cast<uint16_t>(set.enable);
    random_conditions(bench, set.enable);
    set.trigger_enable = test != "random_inhibit";
    return true;
  }
  return false;
}

}  // namespace

int sgt_tb::run_test(VerilatedContext* context, const TestArgs& args) {
  // Each run makes its own context, which takes the command line's coverage file and seed
  Bench bench(args.test, args.seed);
  bench.verbose_ = args.verbose;
  bench.coverage_file_ = context->coverageFilename();
  bench.rand_seed_ = context->randSeed();
  if (!build_plan(args.test, bench)) {
    std::printf("FAIL unknown test '%s'\n", args.test.c_str());
    return 1;
  }
  return bench.run();
}
