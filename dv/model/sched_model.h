// Scheduler timeline model: admission, release, event numbers, lane frames and record marks.
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <utility>
#include <vector>

namespace sgt_model {
namespace sched {

constexpr uint64_t kCoarseMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint32_t kLatencyMin = 192;
constexpr uint32_t kLatencyMax = 9600;
constexpr uint32_t kSpacingMin = 6;
constexpr uint32_t kSpacingMax = 255;
constexpr uint64_t kLateGuard = 8;  // a slot at or before now + 8 is late
constexpr unsigned kFrameBits = 20;
constexpr unsigned kLanes = 4;
constexpr unsigned kFrameCycles = kFrameBits / kLanes;
constexpr unsigned kTypePhysics = 0x1;

// Causes in the order of the outcome table
enum Cause : int {
  kInhibit = 0,
  kLate = 1,
  kSpacing = 2,
  kEmulator = 3,
  kFull = 4,
  kLock = 5,
  kError = 6,
  kChoke = 7,
  kAutochoke = 8,
  kBackpressure = 9,
  kFlush = 10,
  kNumCauses = 11
};
const char* cause_name(int cause);

inline int64_t coarse_diff(uint64_t a, uint64_t b) {
  uint64_t raw = (a - b) & kCoarseMask;
  if (raw & (uint64_t{1} << 39)) return static_cast<int64_t>(raw) - (int64_t{1} << 40);
  return static_cast<int64_t>(raw);
}

inline uint64_t slot_of(uint64_t ref_time, uint32_t latency) { return ((ref_time >> 8) + latency) & kCoarseMask; }

struct Admission {
  bool admitted = false;
  int cause = -1;  // cause of death when not admitted
  uint64_t slot = 0;
};

// Admission in reference order against the last reserved slot.
class Timeline {
 public:
  void configure(uint32_t spacing) { spacing_ = spacing; }
  void run_start() {
    have_last_ = false;
    have_claim_ = false;
  }

  // A placed special, or a calibration that sent its strobe, is the last slot when it is later than the last
  // reservation.
  void place(uint64_t slot) {
    if (!have_last_ || coarse_diff(slot, last_slot_) > 0) last_slot_ = slot;
    have_last_ = true;
  }
  // A claimed calibration does not move the last slot; candidates within SPACING of it on either side die with
  // cause spacing while it is claimed. Call claim_done when it is placed in C - 1, or after the admissions of
  // C - 1 when it fails its release checks there (see claim_seen).
  void claim(uint64_t slot) {
    have_claim_ = true;
    claim_slot_ = slot;
  }
  void claim_done() { have_claim_ = false; }

  // admission_now is the coarse time of the admission when the caller knows it, else null.
  Admission admit(uint64_t ref_time, uint32_t latency, const uint64_t* admission_now = nullptr);

  // Takes back the last admission, for a candidate found to have died at admission for a cause the model
  // does not predict.
  void restore(bool have_last, uint64_t last_slot) {
    have_last_ = have_last;
    last_slot_ = last_slot;
  }

  bool have_last() const { return have_last_; }
  uint64_t last_slot() const { return last_slot_; }

 private:
  uint32_t spacing_ = 8;
  bool have_last_ = false;
  uint64_t last_slot_ = 0;
  bool have_claim_ = false;
  uint64_t claim_slot_ = 0;
};

// Whether an admission in cycle admission sees a claim of slot C. A calibration dropped at its release checks in
// C - 1 is dropped after the admission of that cycle, so the claim counts for admissions up to C - 1 and not from
// C on. One that passes is placed in C - 1 and is the last slot from then on.
inline bool claim_seen(uint64_t claim_slot, bool dropped, uint64_t admission) {
  return !dropped || admission < claim_slot;
}

// Twenty frame bits of one strobe, bit k at position k.
uint32_t lane_frame(unsigned type, uint32_t event);
// Lane nibble of frame cycle k (0 to 4): lane j carries frame bit 4k + j.
unsigned lane_nibble(uint32_t frame, unsigned k);
// Type and event number from a frame; false when the start bit or parity is wrong.
bool lane_decode(uint32_t frame, unsigned* type, uint32_t* event);

// Release choke on released but unsent beats with hysteresis. The exact count the design compares
// may trail the port by a few cycles, so two bounds are kept: `certain` is set only when the design
// must be choking, and `possible` is clear only when it cannot be.
class RecordMarks {
 public:
  RecordMarks(uint32_t high, uint32_t low, uint32_t tolerance) : high_(high), low_(low), tolerance_(tolerance) {}
  void update(int64_t unsent);
  bool certain() const { return certain_; }
  bool possible() const { return possible_; }

 private:
  int64_t high_;
  int64_t low_;
  int64_t tolerance_;
  bool certain_ = false;
  bool possible_ = false;
};

// Record buffer ring and pending queue held by admitted triggers. The output stage returns space in
// slot order, so the bounds of every entry's return cycle do not decrease from one entry to the next.
// An admission whose cycle is known only within bounds is answered fits, full or either.
constexpr uint32_t kRecordRingBeats = 8192;
constexpr uint32_t kPendingDepth = 2048;
constexpr uint32_t kReleaseLogEntries = 32;
constexpr uint32_t kReleaseLogReserve = 4;  // the log counts as full while fewer entries are free

class RecordSpace {
 public:
  enum Answer { kFits, kFull, kEither };

  void clear() { entries_.clear(); }
  Answer check(uint32_t beats, uint64_t admit_low, uint64_t admit_high) const;
  // An admitted record; release_cycle is the cycle of its slot. A record that may also never have been
  // admitted counts only for the upper bounds.
  void admit(uint32_t beats, uint64_t release_cycle, bool certain = true);
  // Bounds of the cycle the last admitted record's space returns. They are raised to those of the entry
  // before, the upper one by step cycles more.
  void set_return(uint64_t low, uint64_t high, uint64_t step);
  // Beats held at a cycle, counting entries whose return may be later (upper) or must be later (lower).
  uint64_t held_upper(uint64_t cycle) const;
  uint64_t held_lower(uint64_t cycle) const;

 private:
  struct Entry {
    uint32_t beats;
    uint64_t release_cycle;
    uint64_t return_low;
    uint64_t return_high;
    bool certain;
  };
  std::vector<Entry> entries_;
};

// Capture queue and record copy, each cycle as two bounds. The lower bound takes only copies that certainly
// happened and lose no cycle. The upper bound takes every copy that may have happened, with the lost cycles
// that the caller's end bound allows for it. It is lowered where the queue depth or a caller's cap shows that
// a copy started or ended earlier.
constexpr uint32_t kCaptureDepth = 8;
constexpr uint64_t kCopyHeader = 3;     // header beats 1 to 3 ahead of the primitives
constexpr uint64_t kNoCap = ~uint64_t{0};

struct Bounds {
  uint64_t low;
  uint64_t high;
};

// Primitives a copy requests from each source, in record order
using CopyParts = std::vector<std::pair<int, uint32_t>>;

class CaptureQueue {
 public:
  enum Answer { kFits, kFull, kEither };
  // Latest last request of a copy of the given parts that starts anywhere between the two cycles
  using EndBound = std::function<uint64_t(const CopyParts& parts, uint64_t start_low, uint64_t start_high)>;

  explicit CaptureQueue(EndBound end_bound) : end_bound_(std::move(end_bound)) {}
  void clear();
  // The queue as an admission between the two cycles finds it. An entry whose copy starts in the cycle of
  // the admission still counts.
  Answer check(uint64_t admit_low, uint64_t admit_high) const;
  // Entries an admission between the two cycles certainly finds and may find
  void count(uint64_t admit_low, uint64_t admit_high, uint32_t* certain, uint32_t* possible) const;
  // A record admitted between the two cycles, certain false when the candidate may also have died at
  // admission, and end_cap the latest last request that other evidence allows. A certain admission found
  // fewer than kCaptureDepth entries, so the copy kCaptureDepth certain entries back had started. Returns
  // the bounds of the last request E of the new copy.
  Bounds admit(const CopyParts& parts, uint64_t admit_low, uint64_t admit_high, bool certain,
               uint64_t end_cap = kNoCap);
  // Number of the copy admitted last, and the present bounds of a copy's E by its number
  uint64_t last_copy() const { return next_copy_ - 1; }
  Bounds end_of(uint64_t copy) const;
  // Most lost cycles the end bound has allowed one copy so far
  uint64_t loss_most() const { return loss_most_; }

 private:
  struct Copy {
    CopyParts parts;
    uint32_t prims;
    uint64_t admit_high;
    bool certain;
    uint64_t start_cap;
    uint64_t end_cap;
    Bounds start;
    Bounds end;
    Bounds bound_for;  // start bounds the end bound below was taken for
    uint64_t bound_end;
  };
  uint64_t end_high(Copy& copy);
  // Upper bounds of every copy, after a cap. A copy ends before a later certain copy starts.
  void settle_high();
  EndBound end_bound_;
  std::deque<Copy> copies_;
  uint64_t next_copy_ = 0;
  uint64_t end_low_ = 0;     // last request of the latest certain copy
  uint64_t end_before_ = 0;  // latest last request of the copy before those kept
  uint64_t loss_most_ = 0;
};

// Pins of the merge, with the start and release of every reference as two bounds. References start and
// release their pins in start order, and a start needs fewer than kPins held in the cycle before it.
constexpr size_t kPins = 32;
constexpr uint64_t kPinRestart = 2;  // from the release that ends a stall on every pin to the next start

class PinQueue {
 public:
  void clear();
  // Bounds of the next start that the pins allow, 0 while fewer than kPins references have started
  Bounds next_start() const;
  // Release of the reference started last, from the bounds of its q and the latest release other evidence
  // allows
  void release(uint64_t q_low, uint64_t q_high, uint64_t cap = kNoCap);
  // Lowers the latest q of a reference, back counted from the one released last (0)
  void lower(size_t back, uint64_t q_high);
  size_t held() const { return holds_.size(); }

 private:
  struct Hold {
    Bounds q;
    uint64_t cap;
    Bounds release;
  };
  void settle(size_t from);
  std::deque<Hold> holds_;  // of the last kPins references and the one before them
};

}  // namespace sched
}  // namespace sgt_model
