// Scheduler timeline model: admission, release, event numbers, lane frames and record marks.
#include "sched_model.h"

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
  if (have_last_ && coarse_diff(result.slot, last_slot_) < static_cast<int64_t>(spacing_)) {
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

}  // namespace sched
}  // namespace sgt_model
