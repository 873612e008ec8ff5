// Special trigger model: requests, merges, suppression, announcements, free slots and calibration claims.
#include "special_model.h"

#include <algorithm>
#include <cmath>

namespace sgt_model {
namespace special {

const char* type_name(unsigned type) {
  static const char* const names[kTypes] = {"none",        "physics",     "periodic A", "periodic B",
                                            "random",      "calibration", "spill start", "spill stop",
                                            "scaler",      "choke on",    "choke off",  "error on",
                                            "error off",   "?",           "?",          "?"};
  return type < kTypes ? names[type] : "?";
}

bool is_special(unsigned type) { return type >= kPeriodicA && type <= kErrorOff; }

bool suppressible(unsigned type) {
  return type == kPeriodicA || type == kPeriodicB || type == kRandom || type == kCalibration;
}

int rank(unsigned type) {
  if (type == kChokeOff) type = kChokeOn;
  if (type == kErrorOff) type = kErrorOn;
  for (size_t i = 0; i < kPriority.size(); ++i)
    if (kPriority[i] == type) return static_cast<int>(i);
  return -1;
}

// GENERATORS

std::vector<uint64_t> periodic_offsets(const Periodic& periodic, uint64_t limit) {
  std::vector<uint64_t> offsets;
  if (periodic.period == 0) return offsets;
  for (uint64_t offset = periodic.start; offset < periodic.stop && offset < limit; offset += periodic.period)
    offsets.push_back(offset);
  return offsets;
}

std::vector<SpillEdge> internal_spill(int64_t first_start, uint32_t period, uint32_t length, int64_t until) {
  std::vector<SpillEdge> edges;
  if (period == 0) return edges;
  for (int64_t start = first_start; start < until; start += period) {
    edges.push_back({start, true});
    if (start + length < until) edges.push_back({start + static_cast<int64_t>(length), false});
  }
  return edges;
}

uint32_t random_next(uint32_t state) {
  for (int step = 0; step < 32; ++step) state = (state >> 1) ^ ((state & 1u) ? kRandomTaps : 0u);
  return state;
}

double random_mean(uint32_t threshold, uint64_t cycles) {
  return static_cast<double>(threshold) / 4294967295.0 * static_cast<double>(cycles);
}

double random_sigma(uint32_t threshold, uint64_t cycles) {
  const double p = static_cast<double>(threshold) / 4294967295.0;
  return std::sqrt(p * (1.0 - p) * static_cast<double>(cycles));
}

// ARBITER

void Arbiter::clear() {
  pending_ = 0;
  calib_in_flight_ = false;
  blocked_ = false;
  choke_announced_ = false;
  error_announced_ = false;
  merged_.fill(0);
  suppressed_.fill(0);
  requested_.fill(0);
}

void Arbiter::request(unsigned type, bool choke_or_error) {
  ++requested_[type];
  if (suppressible(type) && choke_or_error) {
    ++suppressed_[type];
    return;
  }
  if (type == kCalibration) {
    if (calib_in_flight_ || pending(type))
      ++merged_[type];
    else
      pending_ |= 1u << type;
    return;
  }
  if (pending(type)) {
    ++merged_[type];
    return;
  }
  pending_ |= 1u << type;
}

unsigned Arbiter::next() const {
  for (unsigned type : kPriority) {
    if (type == kChokeOn) {
      if (choke_announced_ != choke_actual_) return choke_actual_ ? kChokeOn : kChokeOff;
      continue;
    }
    if (type == kErrorOn) {
      if (error_announced_ != error_actual_) return error_actual_ ? kErrorOn : kErrorOff;
      continue;
    }
    if (pending(type) && !(blocked_ && suppressible(type))) return type;
  }
  return 0;
}

void Arbiter::placed(unsigned type) {
  switch (type) {
    case kChokeOn: choke_announced_ = true; break;
    case kChokeOff: choke_announced_ = false; break;
    case kErrorOn: error_announced_ = true; break;
    case kErrorOff: error_announced_ = false; break;
    default: pending_ &= ~(1u << type); break;
  }
  if (type == kCalibration) calib_in_flight_ = true;
}

}  // namespace special
}  // namespace sgt_model
