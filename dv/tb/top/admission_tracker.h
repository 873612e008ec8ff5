#pragma once
#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <set>
#include <vector>

#include "top_bench.h"

namespace sgt_top {

class AdmissionTracker {
 public:
  // What the bench knows of a reference before the emulator: not a candidate at admission, dead at admission
  // for a cause that holds in every alternative, decided by the reservations and the emulators, one that
  // may or may not have been reserved for a reason the tracker does not follow, or one known not to have
  // been reserved whose cause of death is not known
  enum Kind { kPass, kDead, kNormal, kEither, kUnreserved };
  // Outcomes at admission, as bits
  enum Outcome : unsigned { kReserved = 1, kEmulator = 2, kSpacing = 4, kOther = 8 };

  struct Candidate {
    Kind kind;
    uint64_t slot;  // slot cycle
    uint64_t low;   // admission range
    uint64_t high;
    uint32_t spacing;
    bool strobe;     // a strobe at the slot
    int drop_cause;  // cause of a drop at release without a strobe, -1 when no release check can fail
  };

  // Lost causes of every record that may count a loss made between the two cycles, all ones when one of
  // them is missing
  using CausesFn = std::function<uint16_t(uint64_t, uint64_t)>;

  AdmissionTracker(const Run& run, const ThrottleReplay& replay, std::vector<uint64_t> specials,
                   const std::set<uint64_t>& physics_strobes, CausesFn causes)
      : run_(run), replay_(replay), specials_(std::move(specials)), physics_strobes_(physics_strobes),
        causes_(std::move(causes)) {
    std::sort(specials_.begin(), specials_.end());
    Hypothesis first;
    first.projection.fill(static_cast<int64_t>(run.start_cycle));
    first.reservations.fill(static_cast<int64_t>(run.start_cycle));
    first.from = run.start_cycle;
    first.applied = 2 * run.start_cycle;
    hypotheses_.push_back(first);
  }

  bool valid() const { return !hypotheses_.empty(); }
  void invalidate() { hypotheses_.clear(); }
  size_t size() const { return hypotheses_.size(); }
  size_t peak() const { return peak_; }
  // The last candidate's outcome changed with its admission cycle within one alternative
  bool split_by_cycle() const { return last_split_by_cycle_; }

  // Outcomes the live alternatives give the candidate before its own strobe and records are seen. The
  // alternatives that disagree with those are then dropped, and the outcomes left go to after.
  unsigned admit(const Candidate& candidate, unsigned* after);

 private:
  struct Hypothesis {
    std::array<int64_t, throttle::kEmulators> projection{};
    std::array<int64_t, throttle::kEmulators> reservations{};
    uint64_t applied = 0;    // events with a smaller key are in
    uint64_t from = 0;       // earliest cycle of the next admission
    uint64_t last_slot = 0;  // latest reserved slot, 0 for none
    size_t special_next = 0;
    std::vector<uint64_t> pending;  // reserved slots not yet released, in order
    bool same_state(const Hypothesis& other) const {
      return projection == other.projection && reservations == other.reservations && last_slot == other.last_slot &&
             pending == other.pending;
    }
  };

  // Event keys: a special at P comes before the admission check of P - 1, a release at S after the check of
  // S - 1 and before that cycle's update
  static uint64_t special_key(uint64_t slot) { return 2 * (slot - 1); }
  static uint64_t release_key(uint64_t slot) { return 2 * (slot - 1) + 1; }

  const throttle::EmuSettings& settings(int e, uint64_t at) const { return run_.throttle_at(at).emu[e]; }
  uint32_t bound(int e, uint64_t at) const {
    if (replay_.covers(at)) return replay_.bound[at - replay_.start][e];
    return settings(e, at).readout;
  }

  // Applies every event with a key below limit
  void advance(Hypothesis& h, uint64_t limit) const;
  bool admits(const Hypothesis& h, uint64_t slot, uint64_t at) const;
  void reserve(Hypothesis& h, uint64_t slot, uint64_t at) const;
  bool dominates(const Hypothesis& earlier, const Hypothesis& later) const;
  void merge(std::vector<Hypothesis>& list) const;
  void report(const char* what, const Candidate& candidate, const std::vector<Hypothesis>& list) const;

  const Run& run_;
  const ThrottleReplay& replay_;
  std::vector<uint64_t> specials_;
  const std::set<uint64_t>& physics_strobes_;
  CausesFn causes_;
  std::vector<Hypothesis> hypotheses_;
  size_t peak_ = 0;
  bool last_split_by_cycle_ = false;
};

}  // namespace sgt_top
