#pragma once
#include <cstdint>
#include <utility>
#include <vector>

namespace sgt_tb {

// Record stream at an AXI4-Stream sink: a beat offered while TREADY was low must stay held, and the beats of
// the handshakes gather into records that end at TLAST.
class StreamMonitor {
 public:
  void clear() {
    last_valid_ = false;
    beats_.clear();
  }

  // Whether this cycle's beat breaks the hold of a beat stalled in the cycle before
  bool hold_broken(bool valid, uint64_t data, bool last) const {
    return last_valid_ && !last_ready_ && (!valid || data != last_data_ || last != last_last_);
  }

  // Takes this cycle's handshake. When it ends a record, the record's beats move to record and the result
  // is true.
  bool take(bool valid, bool ready, uint64_t data, bool last, std::vector<uint64_t>* record) {
    bool ended = false;
    if (valid && ready) {
      beats_.push_back(data);
      if (last) {
        *record = std::move(beats_);
        beats_.clear();
        ended = true;
      }
    }
    last_valid_ = valid;
    last_ready_ = ready;
    last_data_ = data;
    last_last_ = last;
    return ended;
  }

  // Beats of a record taken so far
  bool gathering() const { return !beats_.empty(); }

 private:
  bool last_valid_ = false;
  bool last_ready_ = false;
  uint64_t last_data_ = 0;
  bool last_last_ = false;
  std::vector<uint64_t> beats_;
};

}  // namespace sgt_tb
