// Throttle model: derandomizer emulators, autochoke bucket, lock, detector inputs and release checks.
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <string>

namespace sgt_model {
namespace throttle {

constexpr int kEmulators = 4;
constexpr int kDetectors = 16;
constexpr unsigned kSyncCycles = 2;  // an asynchronous input is seen two cycles after it settles
constexpr uint32_t kDepthMax = 64;
constexpr uint32_t kReadoutMax = 65535;
constexpr uint64_t kBucketMax = 511;

// Times are cycles on one unwrapped axis (the bench's cycle count), so no comparison wraps.

struct EmuSettings {
  uint32_t depth = 0;  // 0 disables
  uint32_t readout = 1;
  bool enabled() const { return depth != 0; }
  int64_t allowance() const { return static_cast<int64_t>(depth - 1) * static_cast<int64_t>(readout); }
};

// One derandomizer emulator. The exact state follows the strobes that went out, the projection every
// reservation made at admission, and the reservation state the reservations alone. The checks use the limit (D - 1) x B with the bound readout B, which
// follows R outside a hold and keeps the smallest R of a hold. An emulator stepped cycle by cycle keeps
// its holds; one that is only configured has no hold and B = R, unless set_bound() says otherwise.
class Emulator {
 public:
  void configure(const EmuSettings& settings) {
    settings_ = settings;
    bound_ = settings.readout;
  }
  const EmuSettings& settings() const { return settings_; }

  // Run start: empty derandomizer; the hold and the bound readout stay
  void clear(int64_t now);
  // Reset: empty derandomizer, B = 1 and no hold
  void reset(int64_t now);

  // F follows max(F, now) every cycle
  void follow(int64_t now);
  // The hold and the bound readout of cycle now, after configure() and follow() of that cycle
  void step_bound(int64_t now);
  void set_bound(uint32_t bound) { bound_ = bound; }
  uint32_t bound() const { return bound_; }
  bool in_hold() const { return in_hold_; }
  int64_t allowance() const {
    return static_cast<int64_t>(settings_.depth - 1) * static_cast<int64_t>(bound_);
  }

  bool exact_admits(int64_t t) const { return admits(exact_, t); }
  bool projection_admits(int64_t t) const { return admits(projection_, t); }

  // A strobe went out at t
  void strobe(int64_t t);
  // A reservation at slot, after the correction of a drop in the same cycle
  void reserve(int64_t slot);
  // A special strobe at slot (placed, or a calibration that passed its checks)
  void special(int64_t slot) { projection_ = std::max(projection_, slot) + settings_.readout; }
  // A reserved trigger dropped at release in cycle now. A candidate admitted in that cycle is not a later
  // reservation, so reserve() for it comes after this call.
  void drop(bool later_pending, int64_t now);

  // Exact state taken from elsewhere (a bench that replays the strobes on its own)
  void set_exact(int64_t finish) { exact_ = finish; }
  void set_projection(int64_t finish) { projection_ = finish; }
  void set_reservations(int64_t finish) { reservations_ = finish; }

  int64_t exact() const { return exact_; }
  int64_t projection() const { return projection_; }
  int64_t reservations() const { return reservations_; }

  // Events admitted minus events read out at now
  uint32_t occupancy(int64_t now);
  uint32_t peak() const { return peak_; }

 private:
  bool admits(int64_t finish, int64_t t) const { return !settings_.enabled() || finish - t <= allowance(); }

  EmuSettings settings_;
  uint32_t bound_ = 1;            // B of the checks
  uint32_t held_bound_ = 1;       // B of the last stepped cycle
  uint32_t stepped_readout_ = 0;  // R of the last stepped cycle, 0 before the first
  int64_t hold_first_ = 0;        // first cycle of the latest new R
  int64_t hold_end_ = 0;          // E, max(F_rel, now) in that cycle
  bool have_hold_ = false;
  bool in_hold_ = false;
  int64_t exact_ = 0;
  int64_t projection_ = 0;
  int64_t reservations_ = 0;  // F_res
  struct Event {
    int64_t admitted;
    int64_t finish;
  };
  std::deque<Event> events_;
  uint32_t peak_ = 0;
};

// Autochoke bucket with hysteresis between the marks. Leak ticks fall in the cycles base + k x period
// (k >= 1), where the base is the last cycle before the run or the last cycle with the period 0.
class Autochoke {
 public:
  void configure(uint32_t period, uint32_t high, uint32_t low) {
    period_ = period;
    high_ = high;
    low_ = low;
  }
  void clear(int64_t now) {
    bucket_ = 0;
    choking_ = false;
    tick_before_ = false;
    base_ = now;
  }
  // The bucket of cycle now: a physics strobe in this cycle adds its token, and a tick in the cycle before
  // takes one away, so a tick in a release cycle cancels that release's token.
  void advance(int64_t now, bool physics_strobe);
  bool choking() const { return choking_; }
  uint64_t bucket() const { return bucket_; }
  bool enabled() const { return period_ != 0; }
  // A leak tick falls in cycle now
  bool tick(int64_t now) const { return period_ != 0 && now > base_ && (now - base_) % period_ == 0; }

 private:
  uint32_t period_ = 0;
  uint32_t high_ = 0;
  uint32_t low_ = 0;
  uint64_t bucket_ = 0;
  int64_t base_ = 0;
  bool tick_before_ = false;
  bool choking_ = false;
};

// Event-builder lock
class Lock {
 public:
  void configure(bool enable) {
    enable_ = enable;
    if (!enable) set_ = false;
  }
  void clear() { set_ = false; }
  void strobe() {
    if (enable_) set_ = true;
  }
  void release() { set_ = false; }
  bool held() const { return enable_ && set_; }

 private:
  bool enable_ = false;
  bool set_ = false;
};

// Synchronized detector levels and their enables
inline bool any_enabled(uint16_t levels, uint16_t enable) { return (levels & enable) != 0; }

// State seen by a release at its slot, and the cause of the first failing check (-1 for a strobe).
struct ReleaseView {
  bool emulator_full = false;
  bool lock = false;
  bool error = false;
  bool choke = false;
  bool autochoke = false;
  bool backpressure = false;
};
int release_cause(const ReleaseView& view);
std::string describe(const ReleaseView& view);

// The four emulators as one unit
struct EmulatorBank {
  std::array<Emulator, kEmulators> emulator;

  void clear(int64_t now) {
    for (Emulator& e : emulator) e.clear(now);
  }
  void follow(int64_t now) {
    for (Emulator& e : emulator) e.follow(now);
  }
  void step_bound(int64_t now) {
    for (Emulator& e : emulator) e.step_bound(now);
  }
  bool exact_admits(int64_t t) const {
    for (const Emulator& e : emulator)
      if (!e.exact_admits(t)) return false;
    return true;
  }
  bool projection_admits(int64_t t) const {
    for (const Emulator& e : emulator)
      if (!e.projection_admits(t)) return false;
    return true;
  }
  void strobe(int64_t t) {
    for (Emulator& e : emulator) e.strobe(t);
  }
  void reserve(int64_t slot) {
    for (Emulator& e : emulator) e.reserve(slot);
  }
  void drop(bool later_pending, int64_t now) {
    for (Emulator& e : emulator) e.drop(later_pending, now);
  }
};

}  // namespace throttle
}  // namespace sgt_model
