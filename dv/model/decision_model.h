#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace sgt_model {

// TIME
constexpr uint64_t kDecisionTimeMask = (uint64_t{1} << 48) - 1;

inline uint64_t decision_time_add(uint64_t time, int64_t delta) {
  return (time + static_cast<uint64_t>(delta)) & kDecisionTimeMask;
}

inline int64_t decision_time_diff(uint64_t a, uint64_t b) {
  uint64_t raw = (a - b) & kDecisionTimeMask;
  if (raw & (uint64_t{1} << 47)) return static_cast<int64_t>(raw) - (int64_t{1} << 48);
  return static_cast<int64_t>(raw);
}

// LIMITS
constexpr int kDecisionSources = 16;
constexpr int kDecisionConditions = 16;
constexpr int kDecisionWindowDepth = 8;
constexpr uint32_t kDecisionSeqModulo = 2048;

enum class DecisionOutcome : int { kNoMatch = 0, kPrescaled = 1, kCandidate = 2, kInhibit = 3 };

const char* decision_outcome_name(DecisionOutcome outcome);

struct DecisionPrim {
  uint64_t time;
  uint16_t payload;
};

struct DecisionGap {
  uint64_t start;
  uint64_t stop;
  bool open;
};

struct DecisionSettings {
  int num_sources = kDecisionSources;
  int ref_source = 0;
  uint32_t enable = 0;
  std::array<uint32_t, kDecisionSources> half_width{};
  std::array<uint32_t, kDecisionSources> mult{};
  std::array<uint16_t, kDecisionSources> thresh0{};
  std::array<uint16_t, kDecisionSources> thresh1{};
  std::array<uint32_t, kDecisionSources> late_timeout{};
  uint32_t arrival_window = 16384;
  bool trigger_enable = true;
  uint32_t cond_enable = 0;
  std::array<uint32_t, kDecisionConditions> prescale{};
  // Two bits per flag, flag f in bits [2f+1:2f].
  std::array<std::array<uint64_t, 2>, kDecisionConditions> codes{};
};

// Matches, passes and outcome that another legal choice of eight gives a reference
struct DecisionAlternative {
  uint16_t matched = 0;
  uint16_t accepted = 0;
  DecisionOutcome outcome = DecisionOutcome::kNoMatch;
};

struct DecisionResult {
  uint64_t ref_time = 0;
  uint32_t ref_index = 0;  // position among the reference source's committed primitives
  uint64_t flags = 0;
  uint16_t late = 0;
  uint16_t incomplete = 0;
  uint16_t truncated = 0;
  uint16_t eight = 0;            // sources with exactly eight primitives in the window
  uint16_t truncated_free = 0;   // of those, the ones whose start range leaves the truncated bit open
  std::array<uint16_t, kDecisionSources> range_first{};
  std::array<uint8_t, kDecisionSources> range_count{};
  uint16_t matched = 0;
  uint16_t accepted = 0;
  DecisionOutcome outcome = DecisionOutcome::kNoMatch;
  uint16_t choice_illegal = 0;  // truncated sources whose given eight are not a legal choice
  uint64_t flags_open = 0;      // threshold flags that another legal choice of eight gives otherwise
  uint16_t matched_open = 0;    // conditions whose match another legal choice of eight changes
  uint16_t prescaler_open = 0;  // of those, the ones with a prescaler count that the choice leaves open
  std::vector<DecisionAlternative> alternatives;  // one per other match that a legal choice gives
  uint16_t late_ambiguous = 0;  // ready too close to a late declaration, or to a catch-up past the window, to call
};

// Sequence number of the first of the eight entries used by a truncated source, as reported by
// the design under test, per reference and source; negative when none is reported.
using DecisionTruncationChoice = std::vector<std::array<int32_t, kDecisionSources>>;

// Earliest merge start of a reference from each event of the rule under Admission cycle, in cycles of
// the model after the event. The defaults count from the trailer of a frame on the link.
struct DecisionStartLeads {
  uint64_t reference = 11;     // frame carrying the reference
  uint64_t cover = 6;          // covering frame without primitives
  uint64_t cover_entry = 9;    // covering frame with primitives, and the frame with the eighth in range
  uint64_t late = 2;           // late declaration
  uint64_t rejoin = 5;         // commit that counts for the late condition and the rejoin rule
  uint64_t declare_slack = 4;  // cycles the design may see a late declaration before the model
  uint64_t excess = 32;        // cycles the start may come after its earliest
};

struct DecisionCounts {
  std::array<uint64_t, kDecisionConditions> raw{};
  std::array<uint64_t, kDecisionConditions> prescaled{};
  std::array<uint64_t, kDecisionConditions> accepted{};
  std::array<uint64_t, kDecisionConditions> inhibit{};
  uint64_t references = 0;
  uint64_t no_match = 0;
  uint64_t all_prescaled = 0;
  uint64_t candidates = 0;
  uint64_t inhibited = 0;
  uint64_t skipped = 0;
  uint64_t skip_unclear = 0;
};

// One late declaration of a source, with the first reference time that sees it rejoined. A
// reference is taken as decided while the source is late when it waited for the declaration, or,
// with an invalid watermark, when the other sources' watermarks passed its window only after it.
constexpr uint64_t kDecisionLateMargin = 64;  // cycles of pipeline either side of a declaration

struct DecisionLateEpisode {
  uint64_t declared_cycle;
  uint64_t watermark;
  bool watermark_valid;
  bool rejoined;
  uint64_t rejoin_boundary;
  uint64_t rejoin_cycle;  // commit of the frame that rejoined the source
  uint64_t end_cycle = UINT64_MAX;  // disable or run start that ended the period without a rejoin
  bool run_ended = false;           // ended by a run start
};

// One primitive of a late period that the discard counter counts, with the cycles in which the count can
// be made. It is uncertain when the frontier bounds or the commit at which the design rejoins leave open
// whether it lies below the cutoff C. The count of a period that a run start ended goes to the bank
// latched at that run start, also when it is made after it.
struct DecisionDiscard {
  int source;
  uint64_t time;
  uint64_t first_cycle;
  uint64_t last_cycle;
  bool certain;
  size_t period = 0;  // index in the source's late episodes
  uint64_t commit_cycle = 0;
  bool run_ended = false;  // of a period ended by a run start
};

// Totals that a discard counter taking every count of the given discards can hold. The certain ones always
// count. Uncertain ones of one time and one commit cycle count together or not at all, because the cutoff
// passes them in one cycle and they share the end of their period.
std::vector<uint64_t> decision_discard_totals(const std::vector<DecisionDiscard>& discards);

// The counter makes at most three counts a cycle. The counts of a period declared while an earlier
// period's count still runs follow that count, which ends in a cycle of [end_low, end_high]. The interface
// gives no slowest pace for a catch-up, and the latest cycles assume one count a cycle.
constexpr uint64_t kDecisionCountsPerCycle = 3;
constexpr uint64_t kDecisionSlowestCountsPerCycle = 1;
constexpr uint64_t kDecisionCountDelay = 4;  // cycles a count beyond three a cycle can follow

struct DecisionPeriodCount {
  uint64_t declared_cycle = 0;
  uint64_t counted = 0;   // certain counts
  uint64_t lost = 0;      // counts the drop removed
  uint64_t end_low = 0;   // last count of this and every earlier period, zero when none
  uint64_t end_high = 0;
  bool waiting = false;   // declared before the earlier count ended
  bool dropped = false;   // waiting, rejoined, and declared late again before that count ended
  bool unclear = false;   // a call within the margins, or a case the interface leaves open
};

constexpr uint64_t kDecisionCutoffSwitch = 2;   // cycles from a late declaration to the cutoff of HALF_WIDTH in force
constexpr uint64_t kDecisionMergeLead = 5;      // cycles from a trailer to its frame counting for the merge
constexpr uint64_t kDecisionDeclareMargin = 4;  // cycles of a commit from a late declaration left undecided
constexpr uint64_t kDecisionRejoinHold = 4;     // cycles the rejoin rule must hold before the source rejoins
constexpr uint64_t kDecisionRejoinMargin = 16;  // cycles from a commit to the rejoin decision of the merge

// The merge frontier is bracketed per cycle: from below by the horizon of the other sources while
// the reference source is late, from above by the running maximum of that horizon while it is late
// and of the reference source's watermark while it is not. A reference closer to a bound than the
// margin allows is not called.
constexpr uint64_t kDecisionFrontierMargin = 64;  // cycles of horizon and merge pipeline

enum class DecisionRejoin { kNo, kYes, kUnclear };

struct DecisionReferenceFate {
  uint64_t time;
  uint64_t commit_cycle;
  bool late_at_commit;  // committed while the reference source was late
  bool rejoin_frame;    // committed by the frame that rejoined the reference source
  bool skipped;
  bool unclear;
};

// Source FIFOs as the decision path sees them, and the reference decisions that follow.
class DecisionModel {
 public:
  void configure(const DecisionSettings& settings);
  void start_leads(const DecisionStartLeads& leads) { leads_ = leads; }
  const DecisionStartLeads& start_leads() const { return leads_; }
  const DecisionSettings& settings() const { return settings_; }

  // FIFO side
  void run_start(uint64_t preset_coarse, uint64_t cycle);
  void commit(int source, const std::vector<DecisionPrim>& prims, uint64_t heartbeat_watermark,
              bool sequence_gap, uint64_t now_coarse, uint64_t cycle);
  void abort(int source, uint64_t now_coarse, uint64_t cycle);
  void link_down(int source, uint64_t now_coarse, uint64_t cycle);

  // Late declarations are found from `now` every cycle; rejoins are given by the test. A late source's commit
  // in the given cycle meets the rejoin rule or not, and the source then rejoins rejoin_lead cycles later.
  void tick(uint64_t now_coarse, uint64_t cycle);
  DecisionRejoin rejoin_due(int source, uint64_t now_coarse, uint64_t cycle, uint64_t* rejoin_lead = nullptr) const;
  void rejoin(int source, uint64_t boundary);
  void rejoin(int source, uint64_t boundary, uint64_t commit_cycle);
  bool is_late(int source) const { return late_[source]; }
  // Commits of the source before or in the cycle of its open declaration that count after it
  std::vector<uint64_t> commits_after_declaration(int source) const;

  // A decision set that disables the source, or the run start that ends the run, ends its late period
  // without a rejoin in the given cycle. A disabled source is no longer declared late and leaves the horizon.
  void disable(int source, uint64_t cycle);
  void run_end(uint64_t cycle);
  bool enabled(int source) const { return ((settings_.enable >> source) & 1u) && !((disabled_ >> source) & 1u); }

  // HALF_WIDTH of the shadow set from the given cycle on. The discard cutoff uses the larger of it and the
  // one in force, except while a source other than the reference source is late.
  void shadow_half_width(const std::array<uint32_t, kDecisionSources>& half_width, uint64_t cycle);
  // HALF_WIDTH in force from the given cycle on, for the discard cutoff. Before the first change it is the
  // configured one.
  void force_half_width(const std::array<uint32_t, kDecisionSources>& half_width, uint64_t cycle);

  // Primitives of the source's late periods that its discard counter counts, for a source other than the
  // reference source. A period without a rejoin ends in end_cycle (the run start that ended the run, or the
  // cycle of the check while it is still open).
  std::vector<DecisionDiscard> late_discards(int source, uint64_t end_cycle) const;
  std::vector<DecisionPeriodCount> late_counts(int source, uint64_t end_cycle) const;

  // Spill start at the given time and cycle with a commit pending. In a later cycle in which every enabled
  // source is late, no reference before the boundary can still arrive and the frontier moves up to it. The
  // stimulus must leave no reference waiting in the merge and no reference primitive waiting to be loaded.
  void spill_boundary(uint64_t boundary, uint64_t cycle);
  // Cycle of that move, all ones while it has not happened
  uint64_t frontier_moved_cycle() const { return frontier_moved_cycle_; }

  // Merge frontier bounds
  uint64_t frontier_low(uint64_t cycle) const;
  bool frontier_high(uint64_t cycle, uint64_t* high) const;
  bool frontier_high_late(uint64_t rejoin, uint64_t* high) const;

  uint64_t watermark(int source) const { return watermark_[source]; }
  uint64_t watermark_at(int source, uint64_t cycle) const;
  bool watermark_valid(int source, uint64_t cycle) const;
  const std::vector<DecisionPrim>& committed(int source) const { return committed_[source]; }
  const std::vector<DecisionGap>& gaps(int source) const { return gaps_[source]; }
  const std::vector<DecisionLateEpisode>& late_episodes(int source) const {
    return episodes_[source];
  }

  // Earliest start that the frame with the source's eighth primitive in range allows for the
  // reference; all ones when there is none.
  uint64_t eighth_start(int source, uint64_t ref_time) const;

  // Decisions for every committed reference, in reference order.
  // A source with more than eight in-window entries is truncated. With exactly eight it is truncated
  // when the reference starts before its covering frame allows, and the bit is free when the start
  // range of the reference holds that cycle. Without a choice, a truncated source uses its oldest
  // eight in-window entries (the reference source slides forward to keep the reference itself).
  // With a choice, any eight consecutive in-window entries are legal, and the flags follow the
  // eight given. Without one, the flags and matches that another legal choice changes are marked open,
  // and each other match is listed with the passes and outcome it gives.
  // References that must be skipped are left out of the results and counted.
  std::vector<DecisionResult> decide(DecisionCounts* counts,
                                     const DecisionTruncationChoice* choice = nullptr,
                                     std::vector<DecisionReferenceFate>* fates = nullptr) const;

 private:
  bool seen_late(int source, uint64_t ref_time, bool* ambiguous, uint64_t* catch_up) const;
  uint16_t match_conditions(uint64_t flags) const;
  std::vector<uint16_t> open_matches(const std::array<uint8_t, kDecisionSources>& pairs, DecisionResult* result) const;
  uint64_t ready_cycle(int source, uint64_t limit) const;
  uint64_t eighth_cycle(int source, uint64_t ref_time) const;
  uint64_t commit_start(int source, uint64_t cycle) const;
  uint64_t source_ready(int source, uint64_t ref_time) const;
  bool overlaps_gap(int source, uint64_t low, uint64_t high) const;
  void open_gap(int source, uint64_t now_coarse, uint64_t cycle);
  DecisionReferenceFate reference_fate(size_t index) const;
  bool surely_late(int source, uint64_t cycle) const;
  uint64_t counted_watermark(int source, uint64_t cycle) const;
  uint64_t declare_margin(const DecisionLateEpisode& episode) const;
  uint64_t frontier_floor(uint64_t cycle, int except) const;
  uint64_t force_width(int source, uint64_t cycle) const;
  uint64_t discard_half_width(int source, uint64_t cycle) const;
  uint64_t period_cutoff(int source, uint64_t declared, uint64_t end, uint64_t frontier, bool low) const;
  std::vector<DecisionDiscard> period_discards(int source, uint64_t end_cycle) const;
  std::vector<DecisionDiscard> count_periods(int source, uint64_t end_cycle,
                                             std::vector<DecisionPeriodCount>* periods) const;
  void end_period(int source, uint64_t cycle);
  uint64_t frontier_high_at(uint64_t cycle) const;
  bool maybe_late(int source, uint64_t cycle) const;
  uint64_t frontier_ceiling(uint64_t cycle, int except, uint64_t high) const;
  uint64_t first_cycle_above(const std::vector<uint64_t>& history, uint64_t from, uint64_t time) const;

  DecisionSettings settings_;
  DecisionStartLeads leads_;
  std::array<std::vector<DecisionPrim>, kDecisionSources> committed_;
  std::array<std::vector<DecisionGap>, kDecisionSources> gaps_;
  std::array<std::vector<DecisionLateEpisode>, kDecisionSources> episodes_;
  std::array<std::vector<std::pair<uint64_t, uint64_t>>, kDecisionSources> history_;
  std::array<uint64_t, kDecisionSources> watermark_{};
  std::vector<std::pair<uint64_t, std::array<uint32_t, kDecisionSources>>> shadow_half_width_;
  std::vector<std::pair<uint64_t, std::array<uint32_t, kDecisionSources>>> force_half_width_;
  uint32_t disabled_ = 0;
  std::array<uint64_t, kDecisionSources> last_commit_cycle_{};
  std::array<bool, kDecisionSources> gap_open_{};
  std::array<bool, kDecisionSources> late_{};
  std::array<std::vector<uint64_t>, kDecisionSources> commit_cycle_;
  std::array<std::vector<bool>, kDecisionSources> commit_late_;
  uint64_t frontier_start_ = 0;
  uint64_t frontier_base_ = 0;
  uint64_t frontier_low_ = 0;
  uint64_t frontier_high_ = 0;
  std::vector<uint64_t> frontier_low_history_;
  std::vector<uint64_t> frontier_high_history_;
  uint64_t horizon_ = 0;
  std::vector<uint64_t> horizon_history_;  // other sources only
  bool boundary_open_ = false;
  uint64_t boundary_ = 0;
  uint64_t boundary_cycle_ = 0;
  uint64_t frontier_moved_cycle_ = UINT64_MAX;
};

std::string decision_hex(uint64_t value, int digits);

}  // namespace sgt_model
