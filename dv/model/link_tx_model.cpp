#include "link_tx_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>

#include "sgt_crc.h"

namespace sgt_model {
namespace tx {

namespace {

constexpr uint32_t kKindHeader = 0x1;
constexpr uint32_t kKindHeartbeat = 0x2;

int64_t time_diff(uint64_t a, uint64_t b) { return decision_time_diff(a, b); }

}  // namespace

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

std::vector<TxEntry> expected_entries(const std::vector<DecisionResult>& results) {
  std::vector<TxEntry> entries;
  for (size_t i = 0; i < results.size(); ++i) {
    if (results[i].outcome != DecisionOutcome::kCandidate) continue;
    entries.push_back({results[i].ref_time & kTimeMask, results[i].accepted, i});
  }
  return entries;
}

// STREAM CHECKS

void TxMonitor::restart(uint64_t first_cycle) {
  state_ = State::Idle;
  words_.clear();
  frame_prims_.clear();
  seq_known_ = true;
  last_seq_ = 0xFFFFu;  // the first frame carries sequence number 0
  committed_known_ = false;
  spacing_from_ = first_cycle;
  last_trailer_ = first_cycle - 1;  // the first cycle counts as the first idle cycle
  restart_sent = sent.size();
  restart_heartbeats = heartbeats.size();
}

std::string TxMonitor::broken(uint64_t cycle, const std::string& rule) {
  state_ = State::Idle;
  return "cycle " + std::to_string(cycle) + ": " + rule;
}

std::string TxMonitor::word(uint64_t cycle, bool valid, bool ctrl, uint32_t data) {
  const uint32_t kind = data >> 28;

  if (state_ == State::Idle) {
    const bool header = valid && ctrl && kind == kKindHeader;
    if (valid && !header)
      return broken(cycle, "word " + hex(data) + " (ctrl " + std::to_string(ctrl) + ") between frames where only a header may come");
    if (!header) {
      if (spacing_from_ != UINT64_MAX && cycle >= spacing_from_ && cycle >= last_trailer_ + 1 + kHeartbeatIdle) {
        const std::string error = broken(cycle, "more than " + std::to_string(kHeartbeatIdle) +
                                                    " idle cycles since the last trailer (cycle " +
                                                    std::to_string(last_trailer_) + ")");
        last_trailer_ = cycle;
        return error;
      }
      return "";
    }
    if ((data >> 24) & 0xFu) return broken(cycle, "header " + hex(data) + " with nonzero reserved bits");
    if (((data >> 16) & 0xFFu) != config_.source_id)
      return broken(cycle, "header " + hex(data) + " with source ID " + std::to_string((data >> 16) & 0xFFu) +
                               " where TX_SOURCE_ID is " + std::to_string(config_.source_id));
    seq_ = static_cast<uint16_t>(data & 0xFFFFu);
    header_cycle_ = cycle;
    words_.assign(1, data);
    frame_prims_.clear();
    state_ = State::Element;
    return "";
  }

  if (cycle - header_cycle_ + 1 > kFrameCycles)
    return broken(cycle, "frame of the header at cycle " + std::to_string(header_cycle_) + " still open after " +
                             std::to_string(kFrameCycles) + " cycles");
  if (!valid) return broken(cycle, "idle word inside the frame of the header at cycle " + std::to_string(header_cycle_));

  switch (state_) {
    case State::Element:
      if (!ctrl) {
        if (frame_prims_.size() == kMaxPrims) return broken(cycle, "a 15th primitive in one frame");
        word_a_ = data;
        word_a_cycle_ = cycle;
        words_.push_back(data);
        state_ = State::WordB;
        return "";
      }
      if (kind != kKindHeartbeat || ((data >> 16) & 0xFFFu))
        return broken(cycle, "control word " + hex(data) + " where a primitive or heartbeat is expected");
      heartbeat_high_ = data & 0xFFFFu;
      heartbeat_cycle_ = cycle;
      words_.push_back(data);
      state_ = State::HeartbeatData;
      return "";

    case State::WordB: {
      if (ctrl) return broken(cycle, "control word " + hex(data) + " where primitive word B is expected");
      words_.push_back(data);
      TxSent prim;
      prim.time = ((uint64_t{word_a_} << 16) | (data >> 16)) & kTimeMask;
      prim.payload = static_cast<uint16_t>(data & 0xFFFFu);
      prim.cycle = word_a_cycle_;
      prim.frame = frames.size();
      if (!frame_prims_.empty() && time_diff(prim.time, frame_prims_.back().time) < 0)
        return broken(cycle, "primitive at " + hex(prim.time) + " older than the one before it in the frame (" +
                                 hex(frame_prims_.back().time) + ")");
      if (committed_known_ && time_diff(prim.time, committed_) < 0)
        return broken(cycle, "primitive at " + hex(prim.time) + " below the watermark " + hex(committed_) +
                                 " promised by the frames before");
      frame_prims_.push_back(prim);
      state_ = State::Element;
      return "";
    }

    case State::HeartbeatData: {
      if (ctrl) return broken(cycle, "control word " + hex(data) + " where the heartbeat data word is expected");
      words_.push_back(data);
      const uint64_t watermark = (heartbeat_high_ << 32) | data;
      if (committed_known_ && time_diff(watermark, committed_) < 0)
        return broken(cycle, "heartbeat watermark " + hex(watermark) + " below " + hex(committed_) +
                                 " promised by the frames before");
      heartbeat_high_ = watermark;
      state_ = State::Trailer;
      return "";
    }

    case State::Trailer: {
      if (!ctrl) return broken(cycle, "data word " + hex(data) + " where the trailer is expected");
      const uint32_t crc = link_crc32(words_);
      if (data != crc) return broken(cycle, "trailer " + hex(data) + " where the CRC is " + hex(crc));
      if (seq_known_ && seq_ != static_cast<uint16_t>(last_seq_ + 1))
        return broken(cycle, "sequence number " + std::to_string(seq_) + " after " + std::to_string(last_seq_));
      const uint64_t watermark = heartbeat_high_;
      // With the queue empty a heartbeat frame follows exactly 32 idle cycles
      if (frame_prims_.empty() && spacing_from_ != UINT64_MAX && header_cycle_ != last_trailer_ + 1 + kHeartbeatIdle)
        return broken(cycle, "frame without primitives whose header at cycle " + std::to_string(header_cycle_) +
                                 " follows " + std::to_string(header_cycle_ - last_trailer_ - 1) +
                                 " idle cycles, not " + std::to_string(kHeartbeatIdle));
      seq_known_ = true;
      last_seq_ = seq_;
      uint64_t mark = committed_known_ ? committed_ : watermark;
      if (time_diff(watermark, mark) > 0) mark = watermark;
      if (!frame_prims_.empty() && time_diff(frame_prims_.back().time, mark) > 0) mark = frame_prims_.back().time;
      committed_ = mark;
      committed_known_ = true;
      frames.push_back({seq_, header_cycle_, cycle, static_cast<unsigned>(frame_prims_.size())});
      if (words_.size() + 1 == kFrameWords) ++full_frames;
      sent.insert(sent.end(), frame_prims_.begin(), frame_prims_.end());
      heartbeats.push_back({watermark, heartbeat_cycle_, frames.size() - 1});
      frame_prims_.clear();
      last_trailer_ = cycle;
      state_ = State::Idle;
      return "";
    }

    case State::Idle:
      break;
  }
  return "";
}

// WORD ORDER

const char* word_name(TxWord word) {
  switch (word) {
    case TxWord::Idle: return "idle";
    case TxWord::Header: return "header";
    case TxWord::WordA: return "word A";
    case TxWord::WordB: return "word B";
    case TxWord::Heartbeat: return "heartbeat";
    case TxWord::HeartbeatData: return "heartbeat data";
    case TxWord::Trailer: return "trailer";
  }
  return "?";
}

void TxSchedule::restart() {
  word_ = TxWord::Idle;
  queued_ = 0;
  frame_prims_ = 0;
  idle_ = 1;
}

bool TxSchedule::step(bool offered) {
  TxWord next = TxWord::Idle;
  switch (word_) {
    case TxWord::Idle:
    case TxWord::Trailer: {
      const bool heartbeat_due = word_ == TxWord::Idle && idle_ == kHeartbeatIdle;
      if (queued_ > 0 || heartbeat_due) next = TxWord::Header;
      break;
    }
    case TxWord::Header:
    case TxWord::WordB:
      next = (queued_ > 0 && frame_prims_ < kMaxPrims) ? TxWord::WordA : TxWord::Heartbeat;
      break;
    case TxWord::WordA: next = TxWord::WordB; break;
    case TxWord::Heartbeat: next = TxWord::HeartbeatData; break;
    case TxWord::HeartbeatData: next = TxWord::Trailer; break;
  }

  const bool accepted = offered && !full();
  if (next == TxWord::Header) frame_prims_ = 0;
  if (next == TxWord::WordA) {
    ++frame_prims_;
    --queued_;
  }
  if (accepted) ++queued_;
  idle_ = next == TxWord::Idle ? idle_ + 1 : 0;
  word_ = next;
  return accepted;
}

// ENTRIES AGAINST THE MODEL

TxCompare compare_entries(const std::vector<TxEntry>& expected, const std::vector<TxSent>& sent, bool allow_full,
                          const std::vector<uint64_t>& decided_low, unsigned queue_depth) {
  TxCompare result;
  result.sent.assign(expected.size(), false);
  std::vector<uint64_t> left_cycle(expected.size(), 0);  // word A cycle
  size_t next = 0;
  for (size_t j = 0; j < sent.size(); ++j) {
    size_t i = next;
    while (i < expected.size() && !(expected[i].time == sent[j].time && expected[i].payload == sent[j].payload)) {
      if (!allow_full) break;
      ++i;
    }
    if (i >= expected.size() || expected[i].time != sent[j].time || expected[i].payload != sent[j].payload) {
      std::string want = next < expected.size() ? "time " + hex(expected[next].time) + " payload " +
                                                      hex(expected[next].payload) + " (expected entry " +
                                                      std::to_string(next) + ")"
                                                : std::string("no further primitive");
      result.error = "sent primitive " + std::to_string(j) + " at cycle " + std::to_string(sent[j].cycle) +
                     ": expected " + want + ", observed time " + hex(sent[j].time) + " payload " +
                     hex(sent[j].payload) + (allow_full ? " (not among the later expected entries)" : "");
      return result;
    }
    result.sent[i] = true;
    left_cycle[i] = sent[j].cycle;
    next = i + 1;
  }
  for (size_t i = 0; i < expected.size(); ++i) {
    if (result.sent[i]) {
      ++result.matched;
      continue;
    }
    if (!allow_full) {
      result.error = "expected entry " + std::to_string(i) + " (time " + hex(expected[i].time) + " payload " +
                     hex(expected[i].payload) + ") never sent; " + std::to_string(result.matched) + " of " +
                     std::to_string(expected.size()) + " sent before it";
      return result;
    }
    ++result.full;
    // A death with cause full needs queue_depth entries queued in the cycle it was offered, which is no
    // earlier than its window coverage. An entry is queued up to the cycle before its word A.
    if (i < decided_low.size()) {
      uint64_t queued = 0;
      for (size_t j = 0; j < i; ++j)
        if (result.sent[j] && left_cycle[j] > decided_low[i]) ++queued;
      result.fewest_queued = std::min(result.fewest_queued, queued);
      if (queued < queue_depth) {
        result.error = "expected entry " + std::to_string(i) + " (time " + hex(expected[i].time) +
                       ") left out as full, but at most " + std::to_string(queued) +
                       " earlier entries were still queued when it can first have been decided (cycle " +
                       std::to_string(decided_low[i]) + "), below the queue depth of " + std::to_string(queue_depth);
        return result;
      }
    }
  }
  return result;
}

std::string check_watermarks(const std::vector<TxEntry>& expected, const TxCompare& compare,
                             const std::vector<TxSent>& sent, const std::vector<TxHeartbeat>& heartbeats,
                             const std::function<bool(uint64_t, uint64_t*)>& frontier_high) {
  // Sent cycles of the expected entries, in order
  std::vector<std::pair<uint64_t, uint64_t>> order;  // time, cycle
  size_t j = 0;
  for (size_t i = 0; i < expected.size(); ++i) {
    if (!compare.sent[i]) continue;
    if (j >= sent.size()) break;
    order.push_back({expected[i].time, sent[j].cycle});
    ++j;
  }
  size_t first_after = 0;
  for (const TxHeartbeat& heartbeat : heartbeats) {
    while (first_after < order.size() && order[first_after].second < heartbeat.cycle) ++first_after;
    for (size_t k = first_after; k < order.size(); ++k) {
      if (time_diff(order[k].first, heartbeat.watermark) >= 0) break;
      return "heartbeat at cycle " + std::to_string(heartbeat.cycle) + " with watermark " + hex(heartbeat.watermark) +
             " passed the coincidence at " + hex(order[k].first) + " sent later at cycle " +
             std::to_string(order[k].second);
    }
    uint64_t high = 0;
    if (frontier_high && frontier_high(heartbeat.cycle, &high) && time_diff(heartbeat.watermark, high) > 0)
      return "heartbeat at cycle " + std::to_string(heartbeat.cycle) + " with watermark " + hex(heartbeat.watermark) +
             " beyond the merge frontier, which is at most " + hex(high) + " then";
  }
  return "";
}

}  // namespace tx
}  // namespace sgt_model
