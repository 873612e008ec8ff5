#pragma once

#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace sgt_model {
namespace front {

struct PhyWord {
  bool valid = false;
  bool ctrl = false;
  uint32_t data = 0;
};

enum class PhyFault : unsigned {
  None,
  Crc,
  CrcPayload,
  SeqSkip,
  HeaderReserved,
  HeaderId,
  UnknownKind,
  HeartbeatReserved,
  HeaderInFrame,
  Truncated,
  HeartbeatAfterWordA,
  DataForTrailer,
  Fifteenth,
  OrderInFrame,
  OrderBelowWatermark,
  OrderHeartbeatLow,
  RangeFuture,
  RangePast,
  RangeHeartbeatFuture,
  Count
};
const char* phy_fault_name(PhyFault fault);

struct PhyConfig {
  uint8_t source_id = 3;
  int64_t offset = 0;            // fine steps the receiver adds back
  unsigned arrival_delay = 0;    // cycles
  double rate = 0.1;             // primitives per cycle
  double burst_probability = 0;  // per cycle
  unsigned burst_length = 64;
  bool burst_spread = false;  // burst primitives one per cycle instead of all in one cycle
  bool burst_equal = false;   // burst primitives in one cycle all at one time
  double burst_rate = 1.0;    // primitives per cycle of a spread burst, 14 / 32 is the link's own rate
  bool burst_apart = false;   // no burst starts before the previous one has been sent
  double equal_time_probability = 0.05;
  double idle_in_frame = 0;  // per word, within the 32-cycle frame limit
  double lazy_watermark = 0;
  unsigned max_prims = 14;
  unsigned heartbeat_idle = 32;
  unsigned max_wait = 6;  // cycles the oldest primitive waits before a frame starts
  unsigned batch = 14;    // primitives that start a frame at once
  uint16_t first_seq = 0;
  uint32_t arrival_window = 16384;  // for range faults
};

// One primitive in the source's own (true) time base.
struct PhyPrim {
  uint64_t time = 0;
  uint16_t payload = 0;
  bool burst = false;  // part of a burst, for lag figures
};

class LinkPhy {
 public:
  LinkPhy(const PhyConfig& config, uint64_t seed);

  // Word seen at the receiver this cycle. now is the source's coarse time.
  PhyWord tick(uint64_t now);

  // The fault applies to the next frame that starts.
  void inject(PhyFault fault, unsigned argument = 0);
  // A burst of the configured shape starts on the next tick.
  void start_burst() { burst_request_ = true; }
  // Times of the last burst's primitives, and the cycle whose trailer committed its last primitive.
  const std::vector<uint64_t>& burst_times() const { return burst_times_; }
  bool burst_sent() const { return burst_sent_; }
  uint64_t burst_trailer_now() const { return burst_trailer_now_; }

  // No frames and no primitives for this many cycles after the current frame.
  void silence(unsigned cycles);
  // Drop the frame in progress and everything queued, and start a frame on the next tick.
  void restart();
  // Forget primitives and watermarks of the old time base.
  void resync();

  PhyConfig& config() { return config_; }
  bool in_frame() const { return !script_.empty(); }
  // No frame open and nothing left on its way to the receiver.
  bool quiet() const {
    for (const PhyWord& word : delay_line_)
      if (word.valid) return false;
    return script_.empty();
  }
  bool silent() const { return silence_left_ > 0; }
  size_t backlog() const { return pending_.size(); }
  size_t queued_faults() const { return faults_.size(); }
  uint16_t next_seq() const { return seq_; }
  void set_seq(uint16_t seq) { seq_ = seq; }

  uint64_t frames = 0;
  uint64_t primitives_sent = 0;
  uint64_t bursts = 0;
  uint64_t bursts_overlapping = 0;  // started before the previous burst's last frame was sent
  uint64_t fault_count[static_cast<unsigned>(PhyFault::Count)] = {};

  // Words of one frame, for fixed examples.
  static std::vector<uint32_t> frame_words(uint8_t source_id, uint16_t seq, const std::vector<PhyPrim>& raw_prims,
                                           uint64_t raw_watermark);

 private:
  enum class Token { Header, WordA, WordB, HeartbeatCtrl, HeartbeatData, Trailer, Idle, Extra };
  struct Step {
    Token token;
    unsigned index;
    bool ctrl;
    uint32_t data;
  };

  void generate(uint64_t now);
  void start_frame(uint64_t now);
  PhyWord emit(uint64_t now);
  uint64_t draw(uint64_t bound) { return bound ? rng_() % bound : 0; }
  uint64_t raw(uint64_t time) const;

  PhyConfig config_;
  std::mt19937_64 rng_;
  std::deque<PhyPrim> pending_;
  std::deque<PhyWord> delay_line_;
  std::deque<std::pair<PhyFault, unsigned>> faults_;

  // frame in progress
  std::deque<Step> script_;
  std::vector<PhyPrim> frame_prims_;
  std::vector<uint32_t> crc_words_;
  PhyFault frame_fault_ = PhyFault::None;
  uint64_t frame_watermark_ = 0;
  unsigned frame_words_ = 0;  // words and idle cycles of the open frame so far
  bool lazy_ = false;

  uint16_t seq_ = 0;
  unsigned idle_cycles_ = 0;
  unsigned silence_left_ = 0;
  unsigned burst_left_ = 0;
  double burst_credit_ = 0;
  bool burst_request_ = false;
  std::vector<uint64_t> burst_times_;
  bool burst_sent_ = false;
  bool burst_in_frame_ = false;
  uint64_t burst_trailer_now_ = 0;
  unsigned silence_queued_ = 0;
  bool force_start_ = false;
  bool good_valid_ = false;
  uint64_t good_watermark_ = 0;  // largest watermark or time of the frames sent without a fault
  uint64_t last_time_ = 0;
  bool have_last_time_ = false;
};

}  // namespace front
}  // namespace sgt_model
