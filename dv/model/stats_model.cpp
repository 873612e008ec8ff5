// Statistics epochs, counter images and banks of the register map.
#include "stats_model.h"

#include <algorithm>
#include <cstdio>


namespace sgt_model {
namespace stats {

uint64_t CounterImage::exact(uint32_t address) const {
  auto found = counts_.find(address);
  return found == counts_.end() ? 0 : found->second;
}

void CounterImage::add_range(uint32_t address, uint64_t low, uint64_t high) {
  auto& range = ranges_[address];
  range.first += low;
  range.second += high;
}

uint64_t CounterImage::range_low(uint32_t address) const {
  auto found = ranges_.find(address);
  return found == ranges_.end() ? 0 : found->second.first;
}

uint64_t CounterImage::range_high(uint32_t address) const {
  auto found = ranges_.find(address);
  return found == ranges_.end() ? 0 : found->second.second;
}

uint32_t CounterImage::value(uint32_t address) const {
  return static_cast<uint32_t>(std::min(exact(address), kCounterMax));
}

void CounterImage::dead_range(int cause, uint64_t tally, uint16_t conditions, uint64_t* low, uint64_t* high) const {
  uint64_t down = 0;
  uint64_t up = 0;
  for (const OpenCause& entry : open_) {
    if (conditions != 0 && !(entry.conditions & conditions)) continue;
    if (entry.tallied == cause)
      ++down;
    else if ((entry.causes >> cause) & 1u)
      ++up;
  }
  *low = tally - std::min(tally, down);
  *high = std::min(tally + up, kCounterMax);
}

uint64_t CounterImage::untallied(uint16_t conditions) const {
  uint64_t count = 0;
  for (const OpenCause& entry : open_)
    count += entry.tallied < 0 && (conditions == 0 || (entry.conditions & conditions));
  return count;
}

void FlushBounds::possible(uint16_t conditions) {
  ++high_;
  for (int c = 0; c < kConditions; ++c)
    if ((conditions >> c) & 1u) ++condition_high_[c];
}

void FlushBounds::certain(uint16_t conditions) {
  ++low_;
  for (int c = 0; c < kConditions; ++c)
    if ((conditions >> c) & 1u) ++condition_low_[c];
}

void FlushBounds::reached(uint16_t conditions) {
  ++reached_;
  for (int c = 0; c < kConditions; ++c)
    if ((conditions >> c) & 1u) ++condition_reached_[c];
}

void Epochs::run_start(uint64_t cycle) {
  start_cycle_ = cycle;
  ends_.clear();
}

void Epochs::spill_end(uint64_t cycle, uint64_t now_coarse) {
  ends_.push_back({cycle, (now_coarse << 8) & ((uint64_t{1} << 48) - 1)});
}

size_t Epochs::of_cycle(uint64_t cycle) const {
  size_t epoch = 0;
  while (epoch < ends_.size() && cycle >= ends_[epoch].cycle) ++epoch;
  return epoch;
}

size_t Epochs::of_time(uint64_t time) const {
  size_t epoch = 0;
  while (epoch < ends_.size()) {
    uint64_t raw = (time - ends_[epoch].time) & ((uint64_t{1} << 48) - 1);
    const bool before = (raw >> 47) & 1u;
    if (before) break;
    ++epoch;
  }
  return epoch;
}

EpochSpan Epochs::of_reference(uint64_t time, uint64_t stage_low, uint64_t stage_high) const {
  auto ended_before = [&](uint64_t cycle) {
    size_t epoch = 0;
    while (epoch < ends_.size() && ends_[epoch].cycle < cycle) ++epoch;
    return epoch;
  };
  const size_t by_time = of_time(time);
  return {std::min(by_time, ended_before(stage_low)), std::min(by_time, ended_before(stage_high))};
}

bool Epochs::near_end(uint64_t cycle, uint64_t margin) const {
  for (const End& end : ends_)
    if (cycle + margin >= end.cycle && cycle <= end.cycle + margin) return true;
  return false;
}

uint64_t Epochs::collection_end(size_t epoch, uint64_t run_end) const {
  if (epoch + 1 >= count()) return ~uint64_t{0};
  if (epoch + 1 < ends_.size()) return ends_[epoch + 1].cycle;
  return run_end;
}

// BANK FLAGS

void BankFlags::run_start_latch() {
  if (latched_ && !read_) overwritten_ = true;
  latched_ = true;
  read_ = false;
  ready_ = true;
}

// A spill end replaces the bank; it was read only when a counter was read while ready.
void BankFlags::spill_end_latch() {
  if (latched_ && !read_) overwritten_ = true;
  latched_ = true;
  read_ = false;
  ready_ = false;
}

void BankFlags::ready() { ready_ = true; }

void BankFlags::read_while_ready() {
  if (!ready_) return;
  read_ = true;
  overwritten_ = false;
}

std::string counter_name(uint32_t address) {
  static const char* const blocks[] = {"sent", "merged", "suppressed", "dropped"};
  char text[48];
  if (address >= 0x1000 && address < 0x1400)
    std::snprintf(text, sizeof text, "source %u counter %u", (address - 0x1000) / 0x40, (address & 0x3F) / 4);
  else if (address >= 0x1C00 && address < 0x2000)
    std::snprintf(text, sizeof text, "condition %u counter %u", (address - 0x1C00) / 0x40, (address & 0x3F) / 4);
  else if (address >= 0x1900 && address < 0x1A00)
    std::snprintf(text, sizeof text, "specials %s of type %u", blocks[(address - 0x1900) / 0x40], (address & 0x3F) / 4);
  else
    std::snprintf(text, sizeof text, "outcome counter 0x%x", address);
  return text;
}

}  // namespace stats
}  // namespace sgt_model
