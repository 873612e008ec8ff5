#include "link_phy.h"

#include <algorithm>

#include "frontend_model.h"
#include "sgt_crc.h"

namespace sgt_model {
namespace front {

namespace {

constexpr unsigned kFrameCycles = 32;
constexpr uint32_t kKindHeader = 0x1;
constexpr uint32_t kKindHeartbeat = 0x2;

uint32_t header_word(uint8_t source_id, uint16_t seq) {
  return (kKindHeader << 28) | (static_cast<uint32_t>(source_id) << 16) | seq;
}

uint64_t time_min(uint64_t a, uint64_t b) { return time_diff(a, b) <= 0 ? a : b; }

}  // namespace

const char* phy_fault_name(PhyFault fault) {
  switch (fault) {
    case PhyFault::None: return "none";
    case PhyFault::Crc: return "crc";
    case PhyFault::CrcPayload: return "crc_payload";
    case PhyFault::SeqSkip: return "seq_skip";
    case PhyFault::HeaderReserved: return "header_reserved";
    case PhyFault::HeaderId: return "header_id";
    case PhyFault::UnknownKind: return "unknown_kind";
    case PhyFault::HeartbeatReserved: return "heartbeat_reserved";
    case PhyFault::HeaderInFrame: return "header_in_frame";
    case PhyFault::Truncated: return "truncated";
    case PhyFault::HeartbeatAfterWordA: return "heartbeat_after_word_a";
    case PhyFault::DataForTrailer: return "data_for_trailer";
    case PhyFault::Fifteenth: return "fifteenth_primitive";
    case PhyFault::OrderInFrame: return "order_in_frame";
    case PhyFault::OrderBelowWatermark: return "order_below_watermark";
    case PhyFault::OrderHeartbeatLow: return "order_heartbeat_low";
    case PhyFault::RangeFuture: return "range_future";
    case PhyFault::RangePast: return "range_past";
    case PhyFault::RangeHeartbeatFuture: return "range_heartbeat_future";
    default: return "?";
  }
}

LinkPhy::LinkPhy(const PhyConfig& config, uint64_t seed) : config_(config), rng_(seed), seq_(config.first_seq) {}

uint64_t LinkPhy::raw(uint64_t time) const {
  return time_wrap(time - static_cast<uint64_t>(config_.offset));
}

void LinkPhy::inject(PhyFault fault, unsigned argument) { faults_.emplace_back(fault, argument); }

void LinkPhy::silence(unsigned cycles) { silence_queued_ += cycles; }

void LinkPhy::restart() {
  script_.clear();
  delay_line_.clear();
  pending_.clear();
  silence_left_ = 0;
  silence_queued_ = 0;
  idle_cycles_ = 0;
  force_start_ = true;
  good_valid_ = false;
}

void LinkPhy::resync() {
  pending_.clear();
  good_valid_ = false;
}

PhyWord LinkPhy::tick(uint64_t now) {
  generate(now);
  delay_line_.push_back(emit(now));
  PhyWord word;
  if (delay_line_.size() > config_.arrival_delay) {
    word = delay_line_.front();
    delay_line_.pop_front();
  }
  return word;
}

void LinkPhy::generate(uint64_t now) {
  if (silence_left_ > 0) return;
  std::poisson_distribution<int> poisson(config_.rate);
  unsigned count = config_.rate > 0 ? static_cast<unsigned>(poisson(rng_)) : 0;
  unsigned equal = 0;
  unsigned burst = 0;
  bool fire = burst_request_;
  burst_request_ = false;
  if (config_.burst_probability > 0 && std::uniform_real_distribution<double>(0, 1)(rng_) < config_.burst_probability)
    fire = true;
  if (fire && config_.burst_apart && !burst_sent_ && !burst_times_.empty()) fire = false;
  if (fire) {
    ++bursts;
    if (!burst_sent_ && !burst_times_.empty()) ++bursts_overlapping;
    burst_times_.clear();
    burst_sent_ = false;
    if (config_.burst_spread) {
      burst_left_ += config_.burst_length;
      burst_credit_ = 1.0;
    } else if (config_.burst_equal) {
      equal = config_.burst_length;
    } else {
      burst = config_.burst_length;
    }
  }
  if (burst_left_ > 0) {
    burst_credit_ = std::min(burst_credit_ + config_.burst_rate, 1.0 + config_.burst_rate);
    if (burst_credit_ >= 1.0) {
      burst_credit_ -= 1.0;
      ++burst;
      --burst_left_;
    }
  }
  std::vector<std::pair<uint64_t, bool>> fine;
  for (unsigned i = 0; i < count; ++i) fine.push_back({draw(256), false});
  for (unsigned i = 0; i < burst; ++i) fine.push_back({draw(256), true});
  const uint64_t equal_fine = equal > 0 ? draw(256) : 256;
  fine.insert(fine.end(), equal, {equal_fine, true});
  std::sort(fine.begin(), fine.end());
  count += burst + equal;
  for (unsigned i = 0; i < count; ++i) {
    PhyPrim prim;
    prim.time = coarse_time(now) + fine[i].first;
    if (i > 0 && !(equal > 0 && fine[i].first == equal_fine) &&
        std::uniform_real_distribution<double>(0, 1)(rng_) < config_.equal_time_probability)
      prim.time = pending_.back().time;
    prim.payload = static_cast<uint16_t>(draw(1u << 16));
    prim.burst = fine[i].second;
    if (prim.burst) burst_times_.push_back(prim.time);
    pending_.push_back(prim);
  }
}

void LinkPhy::start_frame(uint64_t now) {
  frame_fault_ = PhyFault::None;
  unsigned argument = 0;
  if (!faults_.empty()) {
    frame_fault_ = faults_.front().first;
    argument = faults_.front().second;
    faults_.pop_front();
    fault_count[static_cast<unsigned>(frame_fault_)]++;
  }
  if (frame_fault_ == PhyFault::SeqSkip) seq_ = static_cast<uint16_t>(seq_ + (argument ? argument : 1 + draw(100)));

  // Primitives of this frame
  frame_prims_.clear();
  while (!pending_.empty() && frame_prims_.size() < config_.max_prims) {
    frame_prims_.push_back(pending_.front());
    pending_.pop_front();
  }
  const uint64_t base = coarse_time(now);
  auto synthesize = [&](uint64_t time) {
    PhyPrim prim;
    prim.time = time_wrap(time);
    prim.payload = static_cast<uint16_t>(draw(1u << 16));
    frame_prims_.push_back(prim);
  };
  switch (frame_fault_) {
    case PhyFault::OrderInFrame: {
      while (frame_prims_.size() < 2) synthesize(frame_prims_.empty() ? base - 2 * kFine : frame_prims_.back().time);
      size_t index = 1 + draw(frame_prims_.size() - 1);
      frame_prims_[index].time = time_wrap(frame_prims_[index - 1].time - 1 - draw(255));
      break;
    }
    case PhyFault::OrderBelowWatermark: {
      if (frame_prims_.empty()) synthesize(base);
      uint64_t floor = good_valid_ ? good_watermark_ : base;
      frame_prims_[0].time = time_wrap(floor - (argument ? argument : 1 + draw(100 * kFine)));
      break;
    }
    case PhyFault::RangeFuture:
      if (frame_prims_.size() >= config_.max_prims) frame_prims_.pop_back();
      synthesize(coarse_time(now + config_.arrival_delay + 150 + draw(2000)) + draw(256));
      break;
    case PhyFault::RangePast:
      if (frame_prims_.empty()) synthesize(base);
      frame_prims_[0].time = coarse_time(now - config_.arrival_window - 100 - draw(2000)) + draw(256);
      break;
    case PhyFault::HeartbeatAfterWordA:
      if (frame_prims_.empty()) synthesize(base);
      break;
    case PhyFault::Fifteenth: {
      uint64_t floor = base;
      if (!frame_prims_.empty()) floor = time_max(floor, frame_prims_.back().time);
      if (good_valid_) floor = time_max(floor, good_watermark_);
      unsigned k = 0;
      while (frame_prims_.size() < 15) synthesize(floor + k++);
      break;
    }
    default: break;
  }

  // Word script
  script_.clear();
  script_.push_back({Token::Header, 0, true, 0});
  for (unsigned i = 0; i < frame_prims_.size(); ++i) {
    script_.push_back({Token::WordA, i, false, 0});
    script_.push_back({Token::WordB, i, false, 0});
  }
  script_.push_back({Token::HeartbeatCtrl, 0, true, 0});
  script_.push_back({Token::HeartbeatData, 0, false, 0});
  script_.push_back({Token::Trailer, 0, true, 0});

  auto element_starts = [&]() {
    std::vector<size_t> positions;
    for (size_t i = 1; i < script_.size(); ++i)
      if (script_[i].token == Token::WordA || script_[i].token == Token::HeartbeatCtrl) positions.push_back(i);
    return positions;
  };
  switch (frame_fault_) {
    case PhyFault::UnknownKind: {
      auto positions = element_starts();
      uint32_t kind = static_cast<uint32_t>(draw(14));
      kind = kind == 0 ? 0 : kind + 2;  // 0 or 3..15
      Step step{Token::Extra, 0, true, (kind << 28) | static_cast<uint32_t>(draw(1u << 28))};
      script_.insert(script_.begin() + static_cast<long>(positions[draw(positions.size())]), step);
      break;
    }
    case PhyFault::HeaderInFrame: {
      size_t position = 1 + draw(script_.size() - 2);
      Step step{Token::Extra, 0, true, header_word(config_.source_id, static_cast<uint16_t>(seq_ + 1))};
      script_.insert(script_.begin() + static_cast<long>(position), step);
      break;
    }
    case PhyFault::Truncated: {
      size_t keep = 1 + draw(script_.size() - 2);
      script_.resize(keep);
      force_start_ = true;
      break;
    }
    case PhyFault::HeartbeatAfterWordA: {
      for (auto it = script_.begin(); it != script_.end(); ++it)
        if (it->token == Token::WordB && it->index == frame_prims_.size() - 1) {
          script_.erase(it);
          break;
        }
      break;
    }
    case PhyFault::DataForTrailer: {
      Step step{Token::Extra, 0, false, static_cast<uint32_t>(draw(1ULL << 32))};
      script_.insert(script_.end() - 1, step);
      break;
    }
    default: break;
  }

  // Idle cycles inside the frame, within the 32-cycle limit
  if (config_.idle_in_frame > 0 && script_.size() < kFrameCycles) {
    unsigned budget = kFrameCycles - static_cast<unsigned>(script_.size());
    for (size_t i = 1; i < script_.size() && budget > 0; ++i) {
      if (std::uniform_real_distribution<double>(0, 1)(rng_) < config_.idle_in_frame) {
        script_.insert(script_.begin() + static_cast<long>(i), Step{Token::Idle, 0, false, 0});
        ++i;
        --budget;
      }
    }
  }

  crc_words_.clear();
  frame_words_ = 0;
  lazy_ = std::uniform_real_distribution<double>(0, 1)(rng_) < config_.lazy_watermark;
  ++frames;
}

PhyWord LinkPhy::emit(uint64_t now) {
  PhyWord word;
  if (script_.empty()) {
    if (silence_left_ == 0 && silence_queued_ > 0) {
      silence_left_ = silence_queued_;
      silence_queued_ = 0;
    }
    if (silence_left_ > 0) {
      --silence_left_;
      pending_.clear();
      idle_cycles_ = 0;
      return word;
    }
    bool start = force_start_ || idle_cycles_ >= config_.heartbeat_idle;
    if (!pending_.empty()) {
      uint64_t age = (now - (pending_.front().time >> 8)) & kCoarseMask;
      if (pending_.size() >= config_.batch || age >= config_.max_wait) start = true;
    }
    if (!start) {
      ++idle_cycles_;
      return word;
    }
    force_start_ = false;
    start_frame(now);
  }

  // A clean frame takes the primitives that became ready while it was sent, up to the primitive and
  // word limits, so a backlog leaves in full frames.
  const bool clean = frame_fault_ == PhyFault::None || frame_fault_ == PhyFault::SeqSkip;
  const unsigned words_after = frame_words_ + static_cast<unsigned>(script_.size()) + 2;
  if (script_.front().token == Token::HeartbeatCtrl && clean && !pending_.empty() &&
      frame_prims_.size() < config_.max_prims && words_after <= kFrameCycles) {
    frame_prims_.push_back(pending_.front());
    pending_.pop_front();
    const unsigned index = static_cast<unsigned>(frame_prims_.size() - 1);
    script_.push_front({Token::WordB, index, false, 0});
    script_.push_front({Token::WordA, index, false, 0});
  }

  Step step = script_.front();
  script_.pop_front();
  ++frame_words_;
  word.valid = step.token != Token::Idle;
  word.ctrl = step.ctrl;
  switch (step.token) {
    case Token::Header: {
      word.data = header_word(config_.source_id, seq_);
      if (frame_fault_ == PhyFault::HeaderReserved) word.data |= static_cast<uint32_t>(1 + draw(15)) << 24;
      if (frame_fault_ == PhyFault::HeaderId)
        word.data ^= static_cast<uint32_t>(1 + draw(255)) << 16;
      crc_words_.push_back(word.data);
      seq_ = static_cast<uint16_t>(seq_ + 1);
      break;
    }
    case Token::WordA:
      word.data = static_cast<uint32_t>(raw(frame_prims_[step.index].time) >> 16);
      crc_words_.push_back(word.data);
      break;
    case Token::WordB: {
      const PhyPrim& prim = frame_prims_[step.index];
      word.data = static_cast<uint32_t>((raw(prim.time) & 0xFFFF) << 16) | prim.payload;
      crc_words_.push_back(word.data);
      if (frame_fault_ == PhyFault::CrcPayload && step.index == 0) word.data ^= 1u << draw(16);
      ++primitives_sent;
      break;
    }
    case Token::HeartbeatCtrl: {
      uint64_t watermark = coarse_time(now);
      if (!pending_.empty()) watermark = time_min(watermark, pending_.front().time);
      if (lazy_ && good_valid_) watermark = good_watermark_;
      if (frame_fault_ == PhyFault::OrderHeartbeatLow && good_valid_)
        watermark = time_wrap(good_watermark_ - 1 - draw(100 * kFine));
      if (frame_fault_ == PhyFault::RangeHeartbeatFuture)
        watermark = coarse_time(now + config_.arrival_delay + 150 + draw(2000));
      frame_watermark_ = watermark;
      word.data = (kKindHeartbeat << 28) | static_cast<uint32_t>((raw(watermark) >> 32) & 0xFFFF);
      if (frame_fault_ == PhyFault::HeartbeatReserved) word.data |= static_cast<uint32_t>(1 + draw(0xFFF)) << 16;
      crc_words_.push_back(word.data);
      break;
    }
    case Token::HeartbeatData:
      word.data = static_cast<uint32_t>(raw(frame_watermark_) & 0xFFFFFFFFu);
      crc_words_.push_back(word.data);
      if (frame_fault_ == PhyFault::CrcPayload && frame_prims_.empty()) {
        // without a primitive the flip goes into the sequence field of the header copy
        crc_words_.front() ^= 1u << draw(16);
      }
      break;
    case Token::Trailer:
      word.data = link_crc32(crc_words_);
      if (frame_fault_ == PhyFault::Crc) word.data ^= 1u << draw(32);
      if (clean && !burst_sent_ && burst_left_ == 0 && !burst_times_.empty()) {
        bool pending_burst = false;
        for (const PhyPrim& prim : pending_) pending_burst = pending_burst || prim.burst;
        if (!pending_burst) {
          burst_sent_ = true;
          burst_trailer_now_ = now;
        }
      }
      if (clean) {
        uint64_t high = frame_watermark_;
        if (!frame_prims_.empty()) high = time_max(high, frame_prims_.back().time);
        good_watermark_ = good_valid_ ? time_max(good_watermark_, high) : high;
        good_valid_ = true;
      }
      break;
    case Token::Extra:
      word.data = step.data;
      break;
    case Token::Idle:
      break;
  }
  if (script_.empty()) idle_cycles_ = 0;
  return word;
}

std::vector<uint32_t> LinkPhy::frame_words(uint8_t source_id, uint16_t seq, const std::vector<PhyPrim>& raw_prims,
                                           uint64_t raw_watermark) {
  std::vector<uint32_t> words;
  words.push_back(header_word(source_id, seq));
  for (const PhyPrim& prim : raw_prims) {
    words.push_back(static_cast<uint32_t>(prim.time >> 16));
    words.push_back(static_cast<uint32_t>((prim.time & 0xFFFF) << 16) | prim.payload);
  }
  words.push_back((kKindHeartbeat << 28) | static_cast<uint32_t>((raw_watermark >> 32) & 0xFFFF));
  words.push_back(static_cast<uint32_t>(raw_watermark & 0xFFFFFFFFu));
  words.push_back(link_crc32(words));
  return words;
}

}  // namespace front
}  // namespace sgt_model
