// Scheduler timeline model: admission, release, event numbers, lane frames and record marks.
#include "sched_model.h"

#include <algorithm>
#include <cstdlib>

namespace sgt_model {
namespace sched {

const char* cause_name(int cause) {
  static const char* const names[kNumCauses] = {"inhibit", "late",  "spacing",   "emulator",     "full", "lock",
                                                "error",   "choke", "autochoke", "backpressure", "flush"};
  return cause >= 0 && cause < kNumCauses ? names[cause] : "?";
}

// ADMISSION

Admission Timeline::admit(uint64_t ref_time, uint32_t latency, const uint64_t* admission_now) {
  Admission result;
  result.slot = slot_of(ref_time, latency);
  if (admission_now != nullptr && coarse_diff(result.slot, *admission_now) <= static_cast<int64_t>(kLateGuard)) {
    result.cause = kLate;
    return result;
  }
  const bool near_claim =
      have_claim_ && std::llabs(coarse_diff(result.slot, claim_slot_)) < static_cast<int64_t>(spacing_);
  if ((have_last_ && coarse_diff(result.slot, last_slot_) < static_cast<int64_t>(spacing_)) || near_claim) {
    result.cause = kSpacing;
    return result;
  }
  result.admitted = true;
  have_last_ = true;
  last_slot_ = result.slot;
  return result;
}

// LANES

uint32_t lane_frame(unsigned type, uint32_t event) {
  uint32_t frame = 1;
  for (unsigned b = 0; b < 4; ++b) frame |= ((type >> (3 - b)) & 1u) << (1 + b);
  for (unsigned b = 0; b < 14; ++b) frame |= ((event >> (13 - b)) & 1u) << (5 + b);
  unsigned ones = 0;
  for (unsigned b = 0; b < kFrameBits - 1; ++b) ones += (frame >> b) & 1u;
  frame |= (ones & 1u) << (kFrameBits - 1);
  return frame;
}

unsigned lane_nibble(uint32_t frame, unsigned k) { return (frame >> (kLanes * k)) & 0xFu; }

bool lane_decode(uint32_t frame, unsigned* type, uint32_t* event) {
  unsigned ones = 0;
  for (unsigned b = 0; b < kFrameBits; ++b) ones += (frame >> b) & 1u;
  *type = 0;
  *event = 0;
  for (unsigned b = 0; b < 4; ++b) *type = (*type << 1) | ((frame >> (1 + b)) & 1u);
  for (unsigned b = 0; b < 14; ++b) *event = (*event << 1) | ((frame >> (5 + b)) & 1u);
  return (frame & 1u) && (ones % 2 == 0);
}

// RECORD MARKS

void RecordMarks::update(int64_t unsent) {
  if (unsent - tolerance_ > high_) certain_ = true;
  if (unsent - tolerance_ < low_) certain_ = false;
  if (unsent + tolerance_ > high_) possible_ = true;
  if (unsent + tolerance_ < low_) possible_ = false;
}

// RECORD SPACE

void RecordSpace::admit(uint32_t beats, uint64_t release_cycle) {
  entries_.push_back({beats, release_cycle, ~0ULL, ~0ULL});
}

void RecordSpace::set_return(uint64_t low, uint64_t high, uint64_t step) {
  Entry& entry = entries_.back();
  if (entries_.size() > 1) {
    const Entry& before = entries_[entries_.size() - 2];
    low = std::max(low, before.return_low);
    if (before.return_high != ~0ULL) high = std::max(high, before.return_high + step);
    else high = ~0ULL;
  }
  entry.return_low = low;
  entry.return_high = std::max(low, high);
}

uint64_t RecordSpace::held_upper(uint64_t cycle) const {
  uint64_t beats = 0;
  for (auto it = entries_.rbegin(); it != entries_.rend() && it->return_high >= cycle; ++it) beats += it->beats;
  return beats;
}

uint64_t RecordSpace::held_lower(uint64_t cycle) const {
  uint64_t beats = 0;
  for (auto it = entries_.rbegin(); it != entries_.rend() && it->return_low > cycle; ++it) beats += it->beats;
  return beats;
}

RecordSpace::Answer RecordSpace::check(uint32_t beats, uint64_t admit_low, uint64_t admit_high) const {
  // Pending entries leave at their slot, which admitted slots reach in order.
  uint64_t pending_upper = 0;
  uint64_t pending_lower = 0;
  for (auto it = entries_.rbegin(); it != entries_.rend() && it->release_cycle >= admit_low; ++it) {
    ++pending_upper;
    if (it->release_cycle > admit_high) ++pending_lower;
  }
  const bool full_certain =
      held_lower(admit_high) + beats > kRecordRingBeats || pending_lower >= kPendingDepth;
  const bool full_possible =
      held_upper(admit_low) + beats > kRecordRingBeats || pending_upper >= kPendingDepth;
  if (full_certain) return kFull;
  return full_possible ? kEither : kFits;
}

}  // namespace sched
}  // namespace sgt_model
