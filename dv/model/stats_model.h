// Statistics epochs, counter images and banks of the register map.
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace sgt_model {
namespace stats {

constexpr uint32_t kBankOffset = 0x2000;
constexpr uint64_t kCounterMax = 0xFFFFFFFFull;  // counters saturate

// A candidate whose cause of death the stimulus leaves open among several. It is tallied under one of them, or
// under none (-1) when its epoch is open, so that it may count under any of them or nowhere.
struct OpenCause {
  uint16_t causes;
  int tallied;
  uint16_t conditions;  // conditions that share its outcome
};

// Expected values of one counter set, live or banked, by live address
class CounterImage {
 public:
  void add(uint32_t address, uint64_t count = 1) { counts_[address] += count; }
  uint64_t exact(uint32_t address) const;
  uint32_t value(uint32_t address) const;
  void open(const OpenCause& cause) { open_.push_back(cause); }
  const std::vector<OpenCause>& open_causes() const { return open_; }
  // Range of a dead counter of the given cause: the tally less the open ones tallied there, up to the tally
  // plus the open ones that may move there. conditions 0 selects every open cause.
  void dead_range(int cause, uint64_t tally, uint16_t conditions, uint64_t* low, uint64_t* high) const;
  // Open deaths tallied under no cause, by which the sum of the dead counters may exceed that of the tallies
  uint64_t untallied(uint16_t conditions) const;
  const std::map<uint32_t, uint64_t>& counts() const { return counts_; }
  // Counts whose cycle may fall on either side of an epoch end, from low to high on top of the exact count
  void add_range(uint32_t address, uint64_t low, uint64_t high);
  uint64_t range_low(uint32_t address) const;
  uint64_t range_high(uint32_t address) const;

 private:
  std::map<uint32_t, uint64_t> counts_;
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> ranges_;
  std::vector<OpenCause> open_;
};

// Flush counts of a run start as bounds, in all and per condition. A flushed candidate counts under every
// condition that matched and passed its prescaler, as any other outcome does.
class FlushBounds {
 public:
  static constexpr int kConditions = 16;
  // A candidate that may be flushed, one of those that certainly is (admitted with its slot after the run
  // start), and one that certainly left the condition stage before the run start, so that it was flushed or
  // died at admission
  void possible(uint16_t conditions);
  void certain(uint16_t conditions);
  void reached(uint16_t conditions);
  uint64_t low() const { return low_; }
  uint64_t high() const { return high_; }
  uint64_t reached() const { return reached_; }
  uint64_t low(int condition) const { return condition_low_[condition]; }
  uint64_t high(int condition) const { return condition_high_[condition]; }
  uint64_t reached(int condition) const { return condition_reached_[condition]; }

 private:
  uint64_t low_ = 0;
  uint64_t high_ = 0;
  uint64_t reached_ = 0;
  uint64_t condition_low_[kConditions] = {};
  uint64_t condition_high_[kConditions] = {};
  uint64_t condition_reached_[kConditions] = {};
};

// Epochs that a reference may belong to, from first to last
struct EpochSpan {
  size_t first;
  size_t last;
  bool decided() const { return first == last; }
  bool holds(size_t epoch) const { return epoch >= first && epoch <= last; }
};

// Statistics epochs of one run. Epoch 0 starts at the run start, and each spill end closes one: events
// counted by cycle belong to the epoch of their cycle, and a reference with all its outcomes to the epoch of
// its time, or to an earlier one when its condition-stage outcome comes in or before that epoch's spill-end
// cycle. The bank of an epoch collects the outcomes of its references until the next latch replaces it, and
// the outcomes that come later are lost. The run start latches the last epoch, whose flushes its bank takes.
class Epochs {
 public:
  void run_start(uint64_t cycle);
  // Spill end inside the block in the given cycle, with now in that cycle
  void spill_end(uint64_t cycle, uint64_t now_coarse);
  size_t count() const { return ends_.size() + 1; }
  size_t of_cycle(uint64_t cycle) const;
  size_t of_time(uint64_t time) const;
  // Epoch of a reference whose condition-stage outcome comes in one of the cycles stage_low to stage_high.
  // A span of more than one epoch is left open.
  EpochSpan of_reference(uint64_t time, uint64_t stage_low, uint64_t stage_high) const;
  uint64_t end_cycle(size_t epoch) const { return ends_[epoch].cycle; }
  uint64_t end_time(size_t epoch) const { return ends_[epoch].time; }
  // Cycles from an end within which an event counted by cycle is left undecided
  bool near_end(uint64_t cycle, uint64_t margin) const;
  // First cycle whose outcomes the bank of an epoch no longer takes: the next spill end, or the run start that
  // ended the run (run_end, all ones while it goes on) for the epoch before the last. All ones for the last.
  uint64_t collection_end(size_t epoch, uint64_t run_end) const;

 private:
  struct End {
    uint64_t cycle;
    uint64_t time;
  };
  uint64_t start_cycle_ = 0;
  std::vector<End> ends_;
};

// Status flags of the bank: ready and overwritten before read
class BankFlags {
 public:
  void run_start_latch();
  void spill_end_latch();
  void ready();
  void read_while_ready();
  bool is_ready() const { return ready_; }
  bool overwritten() const { return overwritten_; }

 private:
  bool ready_ = false;
  bool read_ = false;
  bool overwritten_ = false;
  bool latched_ = false;
};

std::string counter_name(uint32_t address);

}  // namespace stats
}  // namespace sgt_model
