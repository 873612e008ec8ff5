// Special trigger model: requests, merges, suppression, announcements, free slots and calibration claims.
#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace sgt_model {
namespace special {

enum Type : unsigned {
  kPhysics = 0x1,
  kPeriodicA = 0x2,
  kPeriodicB = 0x3,
  kRandom = 0x4,
  kCalibration = 0x5,
  kSpillStart = 0x6,
  kSpillStop = 0x7,
  kScaler = 0x8,
  kChokeOn = 0x9,
  kChokeOff = 0xA,
  kErrorOn = 0xB,
  kErrorOff = 0xC,
  kTypes = 16
};
const char* type_name(unsigned type);
bool is_special(unsigned type);
// Periodic, random and calibration requests are suppressed and held by choke or error
bool suppressible(unsigned type);

// Highest priority first; the announcement of each kind is one entry (on or off)
constexpr std::array<unsigned, 9> kPriority = {kChokeOn, kErrorOn, kSpillStart, kSpillStop, kScaler,
                                               kCalibration, kPeriodicA, kPeriodicB, kRandom};
// Rank of a type in kPriority, announcements of either sense sharing one rank
int rank(unsigned type);

constexpr uint64_t kCalibGuard = 8;  // a claimed slot is at least now + CALIB_OFFSET + 8

struct Periodic {
  uint32_t period = 0;  // 0 disables
  uint32_t start = 0;
  uint32_t stop = 0;
};

struct Settings {
  std::array<Periodic, 2> periodic{};
  uint32_t random_threshold = 0;
  uint32_t calib_offset = 0;
  uint32_t calib_period = 0;
  bool spill_internal = false;
  uint32_t spill_period = 0;
  uint32_t spill_length = 0;
  uint32_t scaler_period = 0;
  uint32_t spacing = 8;
};

// A cycle is free when it is at least SPACING after the last strobe and at least SPACING before the next
// reserved or claimed slot. Times are cycles on one axis; has_next is false when nothing is reserved.
inline bool free_slot(int64_t cycle, bool has_last, int64_t last_strobe, bool has_next, int64_t next_reserved,
                      uint32_t spacing) {
  if (has_last && cycle - last_strobe < static_cast<int64_t>(spacing)) return false;
  if (has_next && next_reserved - cycle < static_cast<int64_t>(spacing)) return false;
  return true;
}

// Slot claimed by a calibration requested at now
inline int64_t calib_claim(int64_t now, uint32_t offset, bool has_last, int64_t last_reserved, uint32_t spacing) {
  int64_t slot = now + static_cast<int64_t>(offset) + static_cast<int64_t>(kCalibGuard);
  if (has_last) slot = std::max<int64_t>(slot, last_reserved + spacing);
  return slot;
}

// Offsets after spill start at which a periodic stream fires, up to a limit
std::vector<uint64_t> periodic_offsets(const Periodic& periodic, uint64_t limit);

// Internal spill generator: starts every SPILL_PERIOD cycles, stops SPILL_LENGTH cycles after each start.
struct SpillEdge {
  int64_t cycle;
  bool start;
};
std::vector<SpillEdge> internal_spill(int64_t first_start, uint32_t period, uint32_t length, int64_t until);

// Random stream: Galois generator x^32 + x^22 + x^2 + x + 1, 32 steps a cycle, seeded in the first cycle of the run
constexpr uint32_t kRandomSeed = 0x00000001u;
constexpr uint32_t kRandomTaps = 0x80200003u;
uint32_t random_next(uint32_t state);
inline bool random_fires(uint32_t state, uint32_t threshold) { return threshold != 0 && state <= threshold; }

// Mean number of random requests in a number of cycles, and its standard deviation
double random_mean(uint32_t threshold, uint64_t cycles);
double random_sigma(uint32_t threshold, uint64_t cycles);

// Pending requests of one generator: one bit per type, merges, suppressions and announcements.
class Arbiter {
 public:
  void clear();

  // A request, suppressed when choke or error is set as the release checks see it in the cycle of its firing,
  // tick or command
  void request(unsigned type, bool choke_or_error);

  // Choke and error state that the announcements follow, one cycle after the release checks see it
  void set_actual(bool choke, bool error) {
    choke_actual_ = choke;
    error_actual_ = error;
  }
  // Choke or error as the release checks of the cycle see it, which holds a pending periodic, random or
  // calibration request
  void set_blocked(bool blocked) { blocked_ = blocked; }

  // Highest-priority type wanted now, 0 for none. A calibration is wanted for its claim.
  unsigned next() const;
  // The type went out in a free slot
  void placed(unsigned type);

  bool pending(unsigned type) const { return (pending_ >> type) & 1u; }
  bool calib_in_flight() const { return calib_in_flight_; }
  void calib_claimed() { calib_in_flight_ = true; }
  void calib_done() { calib_in_flight_ = false; }

  uint64_t merged(unsigned type) const { return merged_[type]; }
  uint64_t suppressed(unsigned type) const { return suppressed_[type]; }
  uint64_t requested(unsigned type) const { return requested_[type]; }
  bool choke_announced() const { return choke_announced_; }
  bool error_announced() const { return error_announced_; }

 private:
  uint32_t pending_ = 0;
  bool calib_in_flight_ = false;
  bool choke_actual_ = false;
  bool error_actual_ = false;
  bool blocked_ = false;
  bool choke_announced_ = false;
  bool error_announced_ = false;
  std::array<uint64_t, kTypes> merged_{};
  std::array<uint64_t, kTypes> suppressed_{};
  std::array<uint64_t, kTypes> requested_{};
};

}  // namespace special
}  // namespace sgt_model
