#include "frontend_model.h"

#include <cstdlib>
#include <sstream>

#include "sgt_crc.h"

namespace sgt_model {
namespace front {

namespace {

constexpr uint32_t kKindHeader = 0x1;
constexpr uint32_t kKindHeartbeat = 0x2;
constexpr unsigned kMaxPrims = 14;
constexpr unsigned kGapQueue = 4;
constexpr uint64_t kAheadCycles = 64;
constexpr uint64_t kRangeDelay = 2;  // cycles from an element's last word to the now its range check uses
constexpr uint16_t kSeqMask = 0x7FF;
constexpr uint64_t kFreeWindow = 32;  // cycles in which a freed entry may not yet be seen as room

uint32_t kind_of(uint32_t data) { return data >> 28; }

bool seq_before(uint16_t entry, uint16_t hold) {
  uint16_t distance = static_cast<uint16_t>((hold - entry) & kSeqMask);
  return distance != 0 && distance <= 1024;
}

uint64_t cycles_between(uint64_t later, uint64_t earlier) { return later >= earlier ? later - earlier : 0; }

}  // namespace

const char* link_err_name(LinkErr code) {
  switch (code) {
    case LinkErr::Crc: return "crc";
    case LinkErr::Malformed: return "malformed";
    case LinkErr::Order: return "order";
    case LinkErr::Range: return "range";
    case LinkErr::Overflow: return "overflow";
    case LinkErr::Sequence: return "sequence";
    case LinkErr::Down: return "link-down";
  }
  return "?";
}

bool FrontGap::operator==(const FrontGap& other) const {
  if (open != other.open) return false;
  uint64_t tolerance = start_tolerance > other.start_tolerance ? start_tolerance : other.start_tolerance;
  if (static_cast<uint64_t>(std::llabs(time_diff(start, other.start))) > tolerance) return false;
  return open || stop == other.stop;
}

bool FrontWatermark::operator==(const FrontWatermark& other) const {
  if (!known || !other.known) return true;
  if (valid != other.valid) return false;
  return !valid || value == other.value;
}

FrontendModel::FrontendModel(const FrontConfig& config) : config_(config) { clear_all(0, 0, false); }

void FrontendModel::ambiguous(uint64_t cycle, const std::string& what) {
  std::ostringstream text;
  text << "cycle " << cycle << ": " << what;
  ambiguities.push_back(text.str());
}

void FrontendModel::record_watermark(uint64_t cycle) {
  if (!watermark_history.empty()) {
    const FrontWatermark& last = watermark_history.back().state;
    if (last.known == watermark_.known && last.valid == watermark_.valid &&
        (!last.valid || last.value == watermark_.value))
      return;
  }
  watermark_history.push_back({cycle, watermark_});
}

void FrontendModel::record_gaps(uint64_t cycle) { gap_history.push_back({cycle, gaps_}); }

void FrontendModel::clear_all(uint64_t cycle, uint64_t now, bool watermark_known) {
  state_ = RxState::Hunt;
  frame_words_.clear();
  have_prev_ = false;
  seq_known_ = false;
  link_down_ = false;
  last_commit_cycle_ = cycle;
  pending_.clear();
  unpopped_.clear();
  held_.clear();
  next_seq_ = 0;
  bool had_gaps = !gaps_.empty();
  gaps_.clear();
  if (had_gaps || gap_history.empty()) record_gaps(cycle);
  if (!watermark_known) {
    // After reset the interface gives no watermark; it is taken as {0, 0} and any use of it is flagged.
    watermark_.known = false;
    watermark_.valid = true;
    watermark_.value = coarse_time(now);
    record_watermark(cycle);
  }
}

void FrontendModel::step(uint64_t cycle, const FrontInputs& inputs) {
  if (inputs.reset) {
    clear_all(cycle, 0, false);
    return;
  }

  // Run start sets the watermark to the preset, which is now in the following cycle
  if (inputs.run_start) {
    // Frames still in the receiver when the run start arrives
    if (config_.run_start_cut != 0)
      while (!commits.empty() && commits.back().cycle + config_.run_start_cut >= cycle) {
        committed_prims -= commits.back().prims;
        commits.pop_back();
      }
    clear_all(cycle, inputs.now, true);
    watermark_ = FrontWatermark{true, true, coarse_time(inputs.preset)};
    record_watermark(cycle);
    return;
  }

  apply_pops(cycle, inputs);

  // Gap retirement
  size_t before = gaps_.size();
  for (size_t i = 0; i < gaps_.size();) {
    if (!gaps_[i].open && time_diff(inputs.retire, gaps_[i].stop) > 0)
      gaps_.erase(gaps_.begin() + static_cast<long>(i));
    else
      ++i;
  }
  if (gaps_.size() != before) record_gaps(cycle);

  if (inputs.valid) take_word(cycle, inputs);

  // Timers
  uint64_t silent = cycles_between(cycle, last_commit_cycle_);
  if (watermark_.valid && silent >= config_.arrival_window) {
    watermark_.valid = false;
    watermark_.known = true;
    record_watermark(cycle);
  }
  if (!link_down_ && silent > config_.link_timeout) {
    link_down_ = true;
    seq_known_ = false;
    errors.push_back({cycle, LinkErr::Down});
    error_count[static_cast<unsigned>(LinkErr::Down)]++;
    open_gap(cycle, inputs.now);
  }
}

void FrontendModel::apply_pops(uint64_t cycle, const FrontInputs& inputs) {
  for (unsigned i = 0; i < inputs.pops; ++i) {
    if (unpopped_.empty()) {
      ambiguous(cycle, "bench popped more entries than were committed");
      break;
    }
    held_.push_back(unpopped_.front());
    unpopped_.pop_front();
  }
  size_t freed = 0;
  while (!held_.empty() && (!inputs.hold_valid || seq_before(held_.front().seq, inputs.hold))) {
    held_.pop_front();
    ++freed;
  }
  if (freed > 0 || inputs.hold_valid != last_hold_valid_ || (inputs.hold_valid && inputs.hold != last_hold_))
    last_free_change_cycle_ = cycle;
  last_hold_valid_ = inputs.hold_valid;
  last_hold_ = inputs.hold;
}

bool FrontendModel::watermark_compared(uint64_t cycle) {
  uint64_t silent = cycles_between(cycle, last_commit_cycle_);
  uint64_t window = config_.arrival_window;
  uint64_t distance = silent > window ? silent - window : window - silent;
  if (distance <= config_.margin_cycles) ambiguous(cycle, "watermark compared while it turns invalid");
  return watermark_.valid;
}

// A run start or reset between the last word and the check drops the frame, so now plus the delay is the
// value of now in the cycle of every check that can decide a frame.
bool FrontendModel::range_error(uint64_t cycle, uint64_t now, uint64_t time) {
  uint64_t start = coarse_time(now + kRangeDelay);
  uint64_t lower = time_wrap(start - static_cast<uint64_t>(config_.arrival_window) * kFine);
  uint64_t upper = time_wrap(start + kAheadCycles * kFine);
  int64_t below = time_diff(time, lower);
  int64_t above = time_diff(time, upper);
  int64_t margin = static_cast<int64_t>(config_.range_margin);
  if (margin > 0 && (std::llabs(below) <= margin || std::llabs(above) <= margin)) {
    std::ostringstream text;
    text << "time 0x" << std::hex << time << " within the margin of the range limits at now 0x" << now;
    ambiguous(cycle, text.str());
  }
  return below < 0 || above > 0;
}

void FrontendModel::take_header(uint64_t cycle, uint32_t data) {
  (void)cycle;
  state_ = RxState::Element;
  frame_seq_ = static_cast<uint16_t>(data & 0xFFFF);
  frame_words_.assign(1, data);
  pending_.clear();
  have_prev_ = false;
}

void FrontendModel::take_word(uint64_t cycle, const FrontInputs& inputs) {
  const uint32_t data = inputs.data;
  const bool ctrl = inputs.ctrl;
  const uint64_t now = inputs.now;
  const uint64_t offset = static_cast<uint64_t>(config_.offset);
  switch (state_) {
    case RxState::Hunt:
    case RxState::Idle:
      if (ctrl && kind_of(data) == kKindHeader) {
        if (((data >> 24) & 0xF) != 0 || ((data >> 16) & 0xFF) != config_.source_id) {
          if (state_ == RxState::Hunt) ++hunt_malformed;
          fail(cycle, now, LinkErr::Malformed);
        }
        else
          take_header(cycle, data);
      } else if (state_ == RxState::Idle) {
        ambiguous(cycle, "word other than a header between frames");
      }
      break;

    case RxState::Element:
      if (!ctrl) {
        if (pending_.size() >= kMaxPrims) {
          fail(cycle, now, LinkErr::Malformed);
        } else {
          word_a_ = data;
          frame_words_.push_back(data);
          state_ = RxState::WordB;
        }
      } else if (kind_of(data) == kKindHeartbeat && ((data >> 16) & 0xFFF) == 0) {
        heartbeat_high_ = data & 0xFFFF;
        frame_words_.push_back(data);
        state_ = RxState::HeartbeatData;
      } else {
        fail(cycle, now, LinkErr::Malformed);
      }
      break;

    case RxState::WordB: {
      if (ctrl) {
        fail(cycle, now, LinkErr::Malformed);
        break;
      }
      uint64_t raw = (static_cast<uint64_t>(word_a_) << 16) | (data >> 16);
      uint64_t time = time_wrap(raw + offset);
      if (range_error(cycle, now, time)) {
        fail(cycle, now, LinkErr::Range);
        break;
      }
      bool below_frame = have_prev_ && time_diff(time, prev_time_) < 0;
      bool below_watermark = false;
      if (!watermark_.known) {
        if (time_diff(time, watermark_.value) < 0) ambiguous(cycle, "primitive compared with the reset watermark");
      } else if (time_diff(time, watermark_.value) < 0) {
        below_watermark = watermark_compared(cycle);
      }
      if (below_frame || below_watermark) {
        fail(cycle, now, LinkErr::Order);
        break;
      }
      if (occupancy() >= config_.capacity) {
        if (cycles_between(cycle, last_free_change_cycle_) <= kFreeWindow && last_free_change_cycle_ != 0)
          ambiguous(cycle, "FIFO full within a few cycles of a pop");
        fail(cycle, now, LinkErr::Overflow);
        break;
      }
      if (occupancy() + 1 >= config_.capacity && cycles_between(cycle, last_free_change_cycle_) <= kFreeWindow &&
          last_free_change_cycle_ != 0)
        ambiguous(cycle, "FIFO one entry from full within a few cycles of a pop");
      FrontEntry entry;
      entry.time = time;
      entry.payload = static_cast<uint16_t>(data & 0xFFFF);
      pending_.push_back(entry);
      prev_time_ = time;
      have_prev_ = true;
      frame_words_.push_back(data);
      state_ = RxState::Element;
      break;
    }

    case RxState::HeartbeatData: {
      if (ctrl) {
        if (kind_of(data) == kKindHeartbeat) ambiguous(cycle, "heartbeat word in place of its data word");
        fail(cycle, now, LinkErr::Malformed);
        break;
      }
      uint64_t raw = (static_cast<uint64_t>(heartbeat_high_) << 32) | data;
      uint64_t time = time_wrap(raw + offset);
      if (range_error(cycle, now, time)) {
        fail(cycle, now, LinkErr::Range);
        break;
      }
      bool below_watermark = false;
      if (!watermark_.known) {
        if (time_diff(time, watermark_.value) < 0) ambiguous(cycle, "heartbeat compared with the reset watermark");
      } else if (time_diff(time, watermark_.value) < 0) {
        below_watermark = watermark_compared(cycle);
      }
      if (below_watermark) {
        fail(cycle, now, LinkErr::Order);
        break;
      }
      heartbeat_ = time;
      frame_words_.push_back(data);
      state_ = RxState::Trailer;
      break;
    }

    case RxState::Trailer:
      if (!ctrl) {
        fail(cycle, now, LinkErr::Malformed);
      } else if (data != link_crc32(frame_words_)) {
        fail(cycle, now, LinkErr::Crc);
      } else {
        commit(cycle, now, heartbeat_);
      }
      break;
  }
}

void FrontendModel::fail(uint64_t cycle, uint64_t now, LinkErr code) {
  errors.push_back({cycle, code});
  error_count[static_cast<unsigned>(code)]++;
  pending_.clear();
  frame_words_.clear();
  have_prev_ = false;
  state_ = RxState::Hunt;
  open_gap(cycle, now);
}

uint64_t FrontendModel::gap_start(uint64_t cycle, uint64_t now, uint64_t* tolerance) {
  *tolerance = 0;
  if (!watermark_.known) {
    ambiguous(cycle, "gap opened before the first commit after reset");
    return watermark_.value;
  }
  if (watermark_compared(cycle)) return watermark_.value;
  *tolerance = config_.margin_cycles * kFine;
  return time_wrap(coarse_time(now) - static_cast<uint64_t>(config_.arrival_window) * kFine);
}

void FrontendModel::open_gap(uint64_t cycle, uint64_t now) {
  for (const FrontGap& gap : gaps_)
    if (gap.open) return;
  uint64_t tolerance = 0;
  uint64_t start = gap_start(cycle, now, &tolerance);
  if (gaps_.size() < kGapQueue) {
    FrontGap gap;
    gap.open = true;
    gap.start = start;
    gap.start_tolerance = tolerance;
    gaps_.push_back(gap);
  } else {
    gaps_.back().open = true;
    gaps_.back().stop = 0;
  }
  record_gaps(cycle);
}

void FrontendModel::commit(uint64_t cycle, uint64_t now, uint64_t heartbeat) {
  uint64_t silent = cycles_between(cycle, last_commit_cycle_);
  uint64_t declare = static_cast<uint64_t>(config_.link_timeout) + 1;
  uint64_t distance = silent > declare ? silent - declare : declare - silent;
  if (distance <= config_.margin_cycles) ambiguous(cycle, "frame committed near the link timeout");

  uint64_t first = pending_.empty() ? heartbeat : pending_.front().time;
  bool seq_gap = seq_known_ && frame_seq_ != static_cast<uint16_t>(last_seq_ + 1);
  if (seq_gap) {
    errors.push_back({cycle, LinkErr::Sequence});
    error_count[static_cast<unsigned>(LinkErr::Sequence)]++;
  }

  // Gaps close at the first time of the frame
  bool closed = false;
  for (FrontGap& gap : gaps_) {
    if (gap.open) {
      gap.open = false;
      gap.stop = first;
      closed = true;
    }
  }
  if (!closed && seq_gap) {
    uint64_t tolerance = 0;
    uint64_t start = gap_start(cycle, now, &tolerance);
    if (gaps_.size() < kGapQueue) {
      FrontGap gap;
      gap.open = false;
      gap.start = start;
      gap.stop = first;
      gap.start_tolerance = tolerance;
      gaps_.push_back(gap);
    } else {
      gaps_.back().stop = first;
    }
  }
  if (closed || seq_gap) record_gaps(cycle);

  // Committed watermark
  uint64_t watermark = heartbeat;
  if (!pending_.empty()) watermark = time_max(watermark, pending_.back().time);
  if (!watermark_.known) {
    if (time_diff(watermark, watermark_.value) < 0) ambiguous(cycle, "commit below the reset watermark");
  } else if (time_diff(watermark_.value, watermark) > 0 && watermark_compared(cycle)) {
    watermark = watermark_.value;
  }

  for (FrontEntry entry : pending_) {
    entry.seq = next_seq_;
    entry.commit_cycle = cycle;
    next_seq_ = static_cast<uint16_t>((next_seq_ + 1) & kSeqMask);
    unpopped_.push_back(entry);
  }
  commits.push_back({cycle, static_cast<unsigned>(pending_.size()), heartbeat, first, seq_gap});
  committed_prims += pending_.size();
  pending_.clear();
  frame_words_.clear();
  last_seq_ = frame_seq_;
  seq_known_ = true;
  watermark_ = FrontWatermark{true, true, watermark};
  record_watermark(cycle);
  last_commit_cycle_ = cycle;
  link_down_ = false;
  state_ = RxState::Idle;
}

uint64_t FrontendModel::primitives_since(uint64_t cycle) const {
  uint64_t prims = 0;
  for (const auto& commit : commits)
    if (commit.cycle >= cycle) prims += commit.prims;
  return prims;
}

std::array<uint64_t, kNumLinkErr> FrontendModel::errors_since(uint64_t cycle) const {
  std::array<uint64_t, kNumLinkErr> counts{};
  for (const auto& error : errors)
    if (error.cycle >= cycle) counts[static_cast<unsigned>(error.code)]++;
  return counts;
}

}  // namespace front
}  // namespace sgt_model
