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

void RecordSpace::admit(uint32_t beats, uint64_t release_cycle, bool certain) {
  entries_.push_back({beats, release_cycle, ~0ULL, ~0ULL, certain});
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
  for (auto it = entries_.rbegin(); it != entries_.rend() && it->return_low > cycle; ++it)
    if (it->certain) beats += it->beats;
  return beats;
}

RecordSpace::Answer RecordSpace::check(uint32_t beats, uint64_t admit_low, uint64_t admit_high) const {
  // Pending entries leave at their slot, which admitted slots reach in order.
  uint64_t pending_upper = 0;
  uint64_t pending_lower = 0;
  for (auto it = entries_.rbegin(); it != entries_.rend() && it->release_cycle >= admit_low; ++it) {
    ++pending_upper;
    if (it->release_cycle > admit_high && it->certain) ++pending_lower;
  }
  const bool full_certain =
      held_lower(admit_high) + beats > kRecordRingBeats || pending_lower >= kPendingDepth;
  const bool full_possible =
      held_upper(admit_low) + beats > kRecordRingBeats || pending_upper >= kPendingDepth;
  if (full_certain) return kFull;
  return full_possible ? kEither : kFits;
}

// CAPTURE QUEUE

void CaptureQueue::clear() {
  copies_.clear();
  end_before_ = 0;
  loss_most_ = 0;
  next_copy_ = 0;
  end_low_ = 0;
}

Bounds CaptureQueue::end_of(uint64_t copy) const {
  const uint64_t first = next_copy_ - copies_.size();
  if (copy < first || copy >= next_copy_) return {0, kNoCap};
  return copies_[copy - first].end;
}

void CaptureQueue::count(uint64_t admit_low, uint64_t admit_high, uint32_t* certain, uint32_t* possible) const {
  *certain = 0;
  *possible = 0;
  for (const Copy& copy : copies_) {
    if (copy.start.high >= admit_low) ++*possible;
    if (copy.certain && copy.start.low >= admit_high) ++*certain;
  }
}

CaptureQueue::Answer CaptureQueue::check(uint64_t admit_low, uint64_t admit_high) const {
  uint32_t certain = 0;
  uint32_t possible = 0;
  count(admit_low, admit_high, &certain, &possible);
  if (certain >= kCaptureDepth) return kFull;
  return possible >= kCaptureDepth ? kEither : kFits;
}

uint64_t CaptureQueue::end_high(Copy& copy) {
  if (copy.bound_for.low != copy.start.low || copy.bound_for.high != copy.start.high) {
    copy.bound_for = copy.start;
    copy.bound_end = std::max(end_bound_(copy.parts, copy.start.low, copy.start.high),
                              copy.start.high + kCopyHeader + copy.prims);
    loss_most_ = std::max(loss_most_, copy.bound_end - copy.start.high - kCopyHeader - copy.prims);
  }
  return copy.bound_end;
}

void CaptureQueue::settle_high() {
  auto forward = [this] {
    uint64_t previous_end = end_before_;
    for (Copy& copy : copies_) {
      uint64_t start = std::max(copy.admit_high + 1, previous_end);
      if (copy.end_cap != kNoCap && copy.end_cap >= kCopyHeader + copy.prims)
        start = std::min(start, copy.end_cap - kCopyHeader - copy.prims);
      copy.start.high = std::max(copy.start.low, std::min(start, copy.start_cap));
      copy.end.high = std::max(copy.end.low, std::min(end_high(copy), copy.end_cap));
      previous_end = copy.end.high;
    }
  };
  forward();
  uint64_t limit = kNoCap;
  for (size_t k = copies_.size(); k-- > 0;) {
    Copy& copy = copies_[k];
    copy.end_cap = std::min(copy.end_cap, limit);
    copy.start_cap = std::min(copy.start_cap, limit);
    if (copy.certain) limit = std::min(limit, copy.start.high);
  }
  forward();
}

Bounds CaptureQueue::admit(const CopyParts& parts, uint64_t admit_low, uint64_t admit_high, bool certain,
                           uint64_t end_cap) {
  uint32_t prims = 0;
  for (const auto& part : parts) prims += part.second;

  // The new entry found the copy kCaptureDepth certain entries back started
  if (certain) {
    uint32_t seen = 0;
    for (size_t k = copies_.size(); k-- > 0;) {
      if (!copies_[k].certain || ++seen < kCaptureDepth) continue;
      copies_[k].start_cap = std::min(copies_[k].start_cap, admit_high - 1);
      break;
    }
  }

  Copy copy{parts, prims, admit_high, certain, kNoCap, end_cap, {0, 0}, {0, 0}, {kNoCap, kNoCap}, 0};
  copy.start.low = std::max(admit_low + 1, end_low_);
  copy.end.low = copy.start.low + kCopyHeader + prims;
  copy.start.high = copy.start.low;
  copy.end.high = copy.end.low;
  if (certain) end_low_ = copy.end.low;
  copies_.push_back(copy);
  ++next_copy_;
  if (copies_.size() > 16 * kCaptureDepth) {
    end_before_ = copies_.front().end.high;
    copies_.pop_front();
  }
  settle_high();
  return copies_.back().end;
}

// PINS

void PinQueue::clear() { holds_.clear(); }

Bounds PinQueue::next_start() const {
  if (holds_.size() < kPins) return {0, 0};
  const Bounds& release = holds_[holds_.size() - kPins].release;
  return {release.low + kPinRestart, release.high + kPinRestart};
}

void PinQueue::settle(size_t from) {
  for (size_t k = from; k < holds_.size(); ++k) {
    Hold& hold = holds_[k];
    hold.release = hold.q;
    if (k > 0) {
      hold.release.low = std::max(hold.release.low, holds_[k - 1].release.low + 1);
      hold.release.high = std::max(hold.release.high, holds_[k - 1].release.high + 1);
    }
    hold.release.high = std::max(hold.release.low, std::min(hold.release.high, hold.cap));
  }
}

void PinQueue::release(uint64_t q_low, uint64_t q_high, uint64_t cap) {
  // The oldest release stays as the base of the chain
  holds_.push_back({{q_low, q_high}, cap, {0, 0}});
  if (holds_.size() > kPins + 1) holds_.pop_front();
  settle(holds_.size() - 1);
}

void PinQueue::lower(size_t back, uint64_t q_high) {
  if (back + 1 >= holds_.size()) return;
  const size_t k = holds_.size() - 1 - back;
  if (q_high >= holds_[k].q.high) return;
  holds_[k].q.high = std::max(holds_[k].q.low, q_high);
  settle(k);
}

}  // namespace sched
}  // namespace sgt_model
