// Throttle model: derandomizer emulators, autochoke bucket, lock, detector inputs and release checks.
#include "throttle_model.h"

#include <algorithm>

#include "sched_model.h"

namespace sgt_model {
namespace throttle {

// EMULATOR

void Emulator::clear(int64_t now) {
  exact_ = now;
  projection_ = now;
  reservations_ = now;
  events_.clear();
}

void Emulator::reset(int64_t now) {
  clear(now);
  bound_ = 1;
  held_bound_ = 1;
  stepped_readout_ = 1;
  have_hold_ = false;
  in_hold_ = false;
}

void Emulator::follow(int64_t now) {
  exact_ = std::max(exact_, now);
  projection_ = std::max(projection_, now);
  reservations_ = std::max(reservations_, now);
}

// A hold begins in the first cycle of a new R, with E = max(F_rel, now) of that cycle before its events.
// A cycle is in the hold while it is one of the first two of the new R or while now + 1 < E. In a hold B is
// the smaller of R and B of the cycle before, and outside it B = R.
void Emulator::step_bound(int64_t now) {
  const uint32_t readout = settings_.readout;
  if (stepped_readout_ != 0 && readout != stepped_readout_) {
    have_hold_ = true;
    hold_first_ = now;
    hold_end_ = std::max(exact_, now);
  }
  if (stepped_readout_ == 0) held_bound_ = readout;
  stepped_readout_ = readout;
  in_hold_ = have_hold_ && (now < hold_first_ + 2 || now + 1 < hold_end_);
  held_bound_ = in_hold_ ? std::min(held_bound_, readout) : readout;
  bound_ = held_bound_;
}

void Emulator::strobe(int64_t t) {
  exact_ = std::max(exact_, t) + settings_.readout;
  events_.push_back({t, exact_});
  occupancy(t);
}

void Emulator::reserve(int64_t slot) {
  projection_ = std::max(projection_, slot) + settings_.readout;
  reservations_ = std::max(reservations_, slot) + settings_.readout;
}

// F_res bounds the finish time of the later reservations alone, so the projection never falls below the
// exact finish time of what is still pending.
void Emulator::drop(bool later_pending, int64_t now) {
  if (later_pending) {
    projection_ = std::max(projection_ - static_cast<int64_t>(settings_.readout), reservations_);
  } else {
    projection_ = exact_;
    reservations_ = now;
  }
}

uint32_t Emulator::occupancy(int64_t now) {
  while (!events_.empty() && events_.front().finish <= now) events_.pop_front();
  uint32_t count = 0;
  for (const Event& event : events_)
    if (event.admitted <= now) ++count;
  peak_ = std::max(peak_, count);
  return count;
}

// AUTOCHOKE

void Autochoke::advance(int64_t now, bool physics_strobe) {
  if (period_ == 0) {
    clear(now);
    return;
  }
  int64_t bucket = static_cast<int64_t>(bucket_) + (physics_strobe ? 1 : 0) - (tick_before_ ? 1 : 0);
  bucket_ = static_cast<uint64_t>(std::clamp<int64_t>(bucket, 0, static_cast<int64_t>(kBucketMax)));
  tick_before_ = tick(now);
  if (bucket_ > high_) choking_ = true;
  if (bucket_ < low_) choking_ = false;
}

// RELEASE CHECKS

int release_cause(const ReleaseView& view) {
  if (view.emulator_full) return sched::kEmulator;
  if (view.lock) return sched::kLock;
  if (view.error) return sched::kError;
  if (view.choke) return sched::kChoke;
  if (view.autochoke) return sched::kAutochoke;
  if (view.backpressure) return sched::kBackpressure;
  return -1;
}

std::string describe(const ReleaseView& view) {
  std::string text;
  auto add = [&](bool on, const char* name) {
    if (!on) return;
    if (!text.empty()) text += ", ";
    text += name;
  };
  add(view.emulator_full, "emulator full");
  add(view.lock, "lock set");
  add(view.error, "error set");
  add(view.choke, "choke set");
  add(view.autochoke, "autochoke set");
  add(view.backpressure, "record marks above");
  return text.empty() ? "all release checks clear" : text;
}

}  // namespace throttle
}  // namespace sgt_model
