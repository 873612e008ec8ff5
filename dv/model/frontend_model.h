#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace sgt_model {
namespace front {

// TIME ARITHMETIC
constexpr uint64_t kTimeMask = (1ULL << 48) - 1;
constexpr uint64_t kCoarseMask = (1ULL << 40) - 1;
constexpr uint64_t kFine = 256;

inline uint64_t time_wrap(uint64_t value) { return value & kTimeMask; }

inline int64_t time_diff(uint64_t a, uint64_t b) {
  uint64_t diff = (a - b) & kTimeMask;
  if (diff & (1ULL << 47)) return static_cast<int64_t>(diff) - static_cast<int64_t>(1ULL << 48);
  return static_cast<int64_t>(diff);
}

inline uint64_t time_max(uint64_t a, uint64_t b) { return time_diff(a, b) >= 0 ? a : b; }

inline uint64_t coarse_time(uint64_t coarse) { return time_wrap(coarse << 8); }

// Signed fine-step offset from its 24-bit register image.
inline int64_t offset_value(uint32_t field) {
  field &= 0xFFFFFFu;
  return (field & 0x800000u) ? static_cast<int64_t>(field) - (1 << 24) : static_cast<int64_t>(field);
}

// Error codes, numbered as link_err_e
enum class LinkErr : unsigned { Crc = 0, Malformed = 1, Order = 2, Range = 3, Overflow = 4, Sequence = 5, Down = 6 };
constexpr unsigned kNumLinkErr = 7;
const char* link_err_name(LinkErr code);

struct FrontConfig {
  uint8_t source_id = 3;
  int64_t offset = 0;  // fine steps
  uint32_t arrival_window = 16384;
  uint32_t link_timeout = 4096;
  uint32_t capacity = 1024;
  uint32_t margin_cycles = 8;  // timing slack that makes a stimulus ambiguous
  uint64_t range_margin = 8 * kFine;  // fine steps around a range limit that make a time ambiguous, 0 for none
  uint64_t run_start_cut = 0;  // a frame committed this many cycles before the run start step or later is dropped
};

struct FrontInputs {
  bool reset = false;
  bool run_start = false;
  uint64_t preset = 0;  // coarse value that a run start loads
  uint64_t now = 0;
  bool valid = false;
  bool ctrl = false;
  uint32_t data = 0;
  unsigned pops = 0;
  bool hold_valid = false;
  uint16_t hold = 0;
  uint64_t retire = 0;
};

struct FrontEntry {
  uint64_t time = 0;
  uint16_t payload = 0;
  uint16_t seq = 0;
  uint64_t commit_cycle = 0;
};

struct FrontErrorEvent {
  uint64_t cycle = 0;
  LinkErr code = LinkErr::Crc;
};

struct FrontCommitEvent {
  uint64_t cycle = 0;
  unsigned prims = 0;
  uint64_t watermark = 0;  // heartbeat watermark, compensated
  uint64_t first = 0;
  bool seq_gap = false;
};

struct FrontGap {
  bool open = true;
  uint64_t start = 0;
  uint64_t stop = 0;
  uint64_t start_tolerance = 0;  // fine steps, nonzero when the start comes from now
  bool operator==(const FrontGap& other) const;
};

struct FrontWatermark {
  bool known = true;  // false right after reset, where the interface leaves the value open
  bool valid = true;
  uint64_t value = 0;
  bool operator==(const FrontWatermark& other) const;
};

// Snapshot of a state together with the cycle after which it holds.
template <typename State>
struct FrontSnapshot {
  uint64_t cycle;
  State state;
};

class FrontendModel {
 public:
  explicit FrontendModel(const FrontConfig& config);

  void set_config(const FrontConfig& config) { config_ = config; }
  const FrontConfig& config() const { return config_; }

  // One clock edge. The pops are those the bench issued against the head this cycle.
  void step(uint64_t cycle, const FrontInputs& inputs);

  // Committed, not yet popped entries in order.
  const std::deque<FrontEntry>& unpopped() const { return unpopped_; }
  size_t held_count() const { return held_.size(); }
  const std::deque<FrontEntry>& held() const { return held_; }
  size_t occupancy() const { return pending_.size() + unpopped_.size() + held_.size(); }
  const FrontWatermark& watermark() const { return watermark_; }
  const std::vector<FrontGap>& gaps() const { return gaps_; }
  bool link_down() const { return link_down_; }
  bool receiver_idle() const { return state_ == RxState::Idle || state_ == RxState::Hunt; }

  // Event and state history, appended as the model runs.
  std::vector<FrontErrorEvent> errors;
  std::vector<FrontCommitEvent> commits;
  std::vector<FrontSnapshot<FrontWatermark>> watermark_history;
  std::vector<FrontSnapshot<std::vector<FrontGap>>> gap_history;
  uint64_t error_count[kNumLinkErr] = {};
  uint64_t committed_prims = 0;
  uint64_t hunt_malformed = 0;  // malformed headers met while hunting, such as a trailer whose top nibble is 1

  // Reasons the stimulus left the expected result open; a test with any of these cannot be judged.
  std::vector<std::string> ambiguities;

  // Committed primitives and errors by kind from the given cycle on, as the source counters count them.
  uint64_t primitives_since(uint64_t cycle) const;
  std::array<uint64_t, kNumLinkErr> errors_since(uint64_t cycle) const;

 private:
  enum class RxState { Hunt, Idle, Element, WordB, HeartbeatData, Trailer };

  void clear_all(uint64_t cycle, uint64_t now, bool watermark_known);
  void take_word(uint64_t cycle, const FrontInputs& inputs);
  void take_header(uint64_t cycle, uint32_t data);
  void fail(uint64_t cycle, uint64_t now, LinkErr code);
  void commit(uint64_t cycle, uint64_t now, uint64_t heartbeat);
  void open_gap(uint64_t cycle, uint64_t now);
  uint64_t gap_start(uint64_t cycle, uint64_t now, uint64_t* tolerance);
  bool watermark_compared(uint64_t cycle);
  bool range_error(uint64_t cycle, uint64_t now, uint64_t time);
  void apply_pops(uint64_t cycle, const FrontInputs& inputs);
  void record_watermark(uint64_t cycle);
  void record_gaps(uint64_t cycle);
  void ambiguous(uint64_t cycle, const std::string& what);

  FrontConfig config_;

  // receiver
  RxState state_ = RxState::Hunt;
  uint16_t frame_seq_ = 0;
  std::vector<uint32_t> frame_words_;
  uint32_t word_a_ = 0;
  uint32_t heartbeat_high_ = 0;
  uint64_t heartbeat_ = 0;
  bool have_prev_ = false;
  uint64_t prev_time_ = 0;
  bool seq_known_ = false;
  uint16_t last_seq_ = 0;
  bool link_down_ = false;
  uint64_t last_commit_cycle_ = 0;

  // source FIFO
  std::vector<FrontEntry> pending_;
  std::deque<FrontEntry> unpopped_;
  std::deque<FrontEntry> held_;
  uint16_t next_seq_ = 0;
  uint64_t last_free_change_cycle_ = 0;
  bool last_hold_valid_ = false;
  uint16_t last_hold_ = 0;
  FrontWatermark watermark_;
  std::vector<FrontGap> gaps_;
};

}  // namespace front
}  // namespace sgt_model
