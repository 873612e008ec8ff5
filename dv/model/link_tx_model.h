// Outbound link of the Local build: expected primitives, frame checks and the watermark promise.
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "decision_model.h"

namespace sgt_model {
namespace tx {

constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr unsigned kMaxPrims = 14;
constexpr unsigned kFrameWords = 32;
constexpr unsigned kFrameCycles = 32;    // header to trailer, both included
constexpr unsigned kHeartbeatIdle = 32;  // idle cycles allowed between a trailer and the next header

struct TxConfig {
  uint8_t source_id = 0;
  unsigned queue_depth = 64;
};

// One accepted coincidence as it must leave: the reference time and the accepted-condition vector.
struct TxEntry {
  uint64_t time = 0;
  uint16_t payload = 0;
  size_t result = 0;  // index into the decision results
};

// Candidates of the decision results, in reference order.
std::vector<TxEntry> expected_entries(const std::vector<DecisionResult>& results);

struct TxSent {
  uint64_t time = 0;
  uint16_t payload = 0;
  uint64_t cycle = 0;    // cycle of word A on the link
  uint64_t frame = 0;
};

struct TxHeartbeat {
  uint64_t watermark = 0;
  uint64_t cycle = 0;  // cycle of the heartbeat control word
  uint64_t frame = 0;
};

struct TxFrame {
  uint16_t seq = 0;
  uint64_t header_cycle = 0;
  uint64_t trailer_cycle = 0;
  unsigned prims = 0;
};

// Word-by-word check of the outbound stream against the framing rules. Every primitive and heartbeat
// of a good frame is kept for the checks against the expected entries.
class TxMonitor {
 public:
  explicit TxMonitor(const TxConfig& config) : config_(config) {}
  void set_config(const TxConfig& config) { config_ = config; }
  const TxConfig& config() const { return config_; }

  // A reset or run start of the Local build: the frame in progress ends, the next frame carries sequence
  // number 0, and the given cycle is the first idle cycle.
  void restart(uint64_t first_cycle);
  // Heartbeat spacing is not checked until the next restart.
  void stop() { spacing_from_ = UINT64_MAX; }

  // One cycle of the link; an empty answer or the first rule broken.
  std::string word(uint64_t cycle, bool valid, bool ctrl, uint32_t data);

  bool in_frame() const { return state_ != State::Idle; }
  uint64_t committed_watermark() const { return committed_; }

  std::vector<TxSent> sent;
  std::vector<TxHeartbeat> heartbeats;
  std::vector<TxFrame> frames;
  size_t restart_sent = 0;       // sent entries before the last restart
  size_t restart_heartbeats = 0;  // heartbeats before the last restart
  uint64_t full_frames = 0;      // frames of 32 words

 private:
  enum class State { Idle, Element, WordB, HeartbeatData, Trailer };
  std::string broken(uint64_t cycle, const std::string& rule);

  TxConfig config_;
  State state_ = State::Idle;
  std::vector<uint32_t> words_;
  std::vector<TxSent> frame_prims_;
  uint64_t word_a_ = 0;
  uint64_t word_a_cycle_ = 0;
  uint64_t heartbeat_high_ = 0;
  uint64_t heartbeat_cycle_ = 0;
  uint64_t header_cycle_ = 0;
  uint16_t seq_ = 0;
  bool seq_known_ = false;
  uint16_t last_seq_ = 0;
  bool committed_known_ = false;
  uint64_t committed_ = 0;  // largest watermark or primitive time of the frames sent
  uint64_t last_trailer_ = 0;
  uint64_t spacing_from_ = UINT64_MAX;
};

// Kind of the word on the outbound link in one cycle.
enum class TxWord { Idle, Header, WordA, WordB, Heartbeat, HeartbeatData, Trailer };

const char* word_name(TxWord word);

// Word order of the outbound link by the framing rules of the Local build, one cycle at a time. A primitive
// counts as queued from the cycle after its offer up to the cycle before its word A is on the link.
class TxSchedule {
 public:
  explicit TxSchedule(unsigned queue_depth = 64) : queue_depth_(queue_depth) {}

  // A reset or run start: the next cycle is the first idle cycle, with the queue empty.
  void restart();

  TxWord word() const { return word_; }  // on the link in this cycle
  unsigned queued() const { return queued_; }
  bool full() const { return queued_ >= queue_depth_; }

  // The clock edge at the end of this cycle. offered: a candidate was offered in this cycle, and it is
  // accepted unless the queue is full. Returns whether it was accepted.
  bool step(bool offered);

 private:
  unsigned queue_depth_;
  TxWord word_ = TxWord::Idle;
  unsigned queued_ = 0;
  unsigned frame_prims_ = 0;
  unsigned idle_ = 1;  // idle cycles up to and including this one
};

// Observed entries against the expected ones of one run.
struct TxCompare {
  std::string error;         // empty when the stream agrees
  uint64_t matched = 0;      // expected entries that were sent
  uint64_t full = 0;         // expected entries left out, taken as deaths with cause full
  uint64_t fewest_queued = UINT64_MAX;  // smallest bound on the queue level met by a death with cause full
  std::vector<bool> sent;    // per expected entry
};

// Without allow_full the sent entries equal the expected ones. With it they are the expected ones in
// order with some left out, and each left-out entry decided while the outbound queue may have been full.
// decided_low gives, per expected entry, the first cycle its reference can have been decided (every window
// covered). An entry whose word A went out after that cycle may still have been queued then.
TxCompare compare_entries(const std::vector<TxEntry>& expected, const std::vector<TxSent>& sent, bool allow_full,
                          const std::vector<uint64_t>& decided_low, unsigned queue_depth);

// The watermark promise against the expected entries: no expected entry below a heartbeat's watermark
// is sent after that heartbeat. A left-out entry (compare.sent false) is not looked at. frontier_high
// gives an upper bound of the merge frontier in a cycle, and no heartbeat may pass it.
std::string check_watermarks(const std::vector<TxEntry>& expected, const TxCompare& compare,
                             const std::vector<TxSent>& sent, const std::vector<TxHeartbeat>& heartbeats,
                             const std::function<bool(uint64_t, uint64_t*)>& frontier_high);

std::string hex(uint64_t value);

}  // namespace tx
}  // namespace sgt_model
