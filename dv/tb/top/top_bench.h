// Harness of the sgt_central bench: link sources, APB driver, output monitors and model checks.
#pragma once
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <tuple>
#include <vector>

#include "../common/apb.h"
#include "../common/front_feed.h"
#include "../common/model_names.h"
#include "../common/reset_sync.h"
#include "../common/settings.h"
#include "../common/stream_monitor.h"
#include "Vtb.h"
#include "decision_model.h"
#include "frontend_model.h"
#include "link_phy.h"
#include "record_model.h"
#include "sched_model.h"
#include "sgt_regs.h"
#include "special_model.h"
#include "stats_model.h"
#include "throttle_model.h"
#include "verilated.h"

using namespace sgt_tb::model_names;
namespace throttle = sgt_model::throttle;
namespace special = sgt_model::special;

namespace sgt_top {

constexpr int kSources = 16;
constexpr int kConditions = 16;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kCoarseMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kFine = 256;
constexpr unsigned kResetCycles = 2;       // cycles after rst_ni rises before the logic leaves reset
constexpr uint64_t kBoundarySlack = 4;     // cycles a loss may sit on either side of a record boundary
constexpr uint32_t kMarkTolerance = 48;    // beats the design's unsent count may differ from the port's
constexpr uint64_t kLogLag = 2;            // cycles from a record's first beat on the port to its log entry being free
constexpr unsigned kArrivalLimit = 4800;   // 50 us in cycles
constexpr double kRate10MHz = 10.0 / 96.0;
constexpr uint64_t kAdmissionSlack = 64;  // cycles from a reference's window coverage to its admission
constexpr uint64_t kCarryLead = 11;       // cycles from the trailer of the frame carrying a reference to its start
constexpr uint64_t kCoverLead = 6;        // from the trailer of a covering frame without primitives
constexpr uint64_t kCoverEntryLead = 9;   // from the trailer of a covering frame with primitives
constexpr uint64_t kLateLead = 2;         // from a late declaration
constexpr uint64_t kStartToAdmit = 4;     // cycles from the merge start to the admission
constexpr uint64_t kStartExcess = 32;     // cycles the start may come after its earliest, stalls aside
constexpr uint64_t kReturnSlack = 8;      // cycles from a record's last beat to the return of its space
constexpr uint64_t kDropSlack = 16;       // cycles from a dropped release to the output stage seeing it
constexpr uint64_t kSkipCycles = 4;       // cycles the output stage may take to skip one dropped record
constexpr uint64_t kReleaseLead = 4;      // cycles the design may count a release before its strobe
constexpr uint64_t kSendLag = 8;          // cycles the design may count a sent beat after its handshake
constexpr uint64_t kDrainCycles = 2;      // cycles per reference the decision path may take to drain a backlog
constexpr uint64_t kDeclareSlack = 4;     // cycles the design may see a late declaration before the model
constexpr uint64_t kPinAfterCopy = 7;       // from the last request of a copy to the release of its pin
constexpr uint64_t kPinAfterHeader = 4;     // the same, at the earliest, for a record without primitives
constexpr uint64_t kPinAfterCopyMost = 12;  // the latest measured, which the bench takes as a bound
constexpr uint64_t kCopyToBuffer = 5;       // from the last request of a copy to its last beat in the buffer
constexpr uint64_t kRowWriteLead = 36;      // an aborted frame's row writes before its error, at the most
constexpr uint64_t kRowWriteLag = 3;        // a row write after its frame's commit or error, at the most
constexpr uint64_t kFrameRows = 7;          // FIFO rows of a frame's primitives, at the most
constexpr uint64_t kOutputHeld = 8;         // beats the output stage may hold read but not yet sent, assumed
constexpr uint64_t kWindowAhead = 8;        // entries a source may load past the windows of started references, assumed
constexpr uint64_t kCopySpanMost = 4096;    // cycles of one source's requests in a copy, beyond which the bound stops
constexpr uint64_t kStartsTried = 64;       // widest start range of a copy whose starts are tried one by one
constexpr uint64_t kCounterLag = 16;       // cycles a link event may take to show in its counter, assumed
constexpr uint64_t kSpillSeen = 3;         // cycles from a spill input edge to the spill change inside the block

inline std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

inline int64_t tdiff(uint64_t a, uint64_t b) { return sgt_model::decision_time_diff(a, b); }

// Addresses of every statistics counter of a counter set, live or bank by offset
inline std::vector<uint32_t> counter_addresses() {
  std::vector<uint32_t> list = {SGT_REFERENCES, SGT_NOMATCH, SGT_PRESCALED, SGT_ACCEPTED};
  for (int k = 0; k < sched::kNumCauses; ++k) list.push_back(SGT_DEAD(k));
  for (uint32_t addr : {SGT_REF_SKIPPED, SGT_STROBES, SGT_RECORDS}) list.push_back(addr);
  for (int c = 0; c < kConditions; ++c)
    for (uint32_t k = 0; k < 3 + sched::kNumCauses; ++k) list.push_back(SGT_COND_RAW(c) + 4 * k);
  for (int s = 0; s < kSources; ++s)
    for (uint32_t k = 0; k <= SGT_SRC_DISCARD; ++k) list.push_back(SGT_SRC_COUNTER(s, k));
  for (uint32_t t = 0; t < 16; ++t)
    for (uint32_t addr : {SGT_SPECIAL_SENT(t), SGT_SPECIAL_MERGED(t), SGT_SPECIAL_SUPPRESSED(t), SGT_SPECIAL_DROPPED(t)})
      list.push_back(addr);
  return list;
}

// COMPARE BLOCKS

// The coincidence compare splits a time into a block of 2,048 fine steps and a position in it, and finds an
// entry in the neighbouring block only through the carry or borrow of the window edges
constexpr uint64_t kCompareBlock = 2048;

// Reference and primitive pairs of a sweep that reach beyond the compare block of the reference
struct BlockCrossings {
  uint64_t pairs = 0;   // a window edge or the primitive in a neighbouring block
  uint64_t inside = 0;  // the primitive in the window and in a neighbouring block
  uint64_t beyond = 0;  // the primitive past the window edge, in the neighbouring block the window reaches

  void add(uint64_t reference, int64_t difference, uint32_t half_width) {
    const uint64_t position = (reference & kTimeMask) % kCompareBlock;
    const bool carry = position + half_width >= kCompareBlock;
    const bool borrow = position < half_width;
    const uint64_t primitive = sgt_model::decision_time_add(reference, difference);
    const bool neighbour = primitive / kCompareBlock != (reference & kTimeMask) / kCompareBlock;
    const bool in_window = std::llabs(difference) <= static_cast<int64_t>(half_width);
    pairs += carry || borrow || neighbour;
    inside += neighbour && in_window;
    beyond += neighbour && !in_window && ((carry && difference > 0) || (borrow && difference < 0));
  }

  BlockCrossings& operator+=(const BlockCrossings& other) {
    pairs += other.pairs;
    inside += other.inside;
    beyond += other.beyond;
    return *this;
  }
};

// SCRIPTED SOURCE

// Sends given primitives as soon as their coarse time is reached, one frame per batch, with heartbeats.
class ScriptSource {
 public:
  ScriptSource(uint8_t source_id, int64_t offset) : source_id_(source_id), offset_(offset) {}

  void add(uint64_t time, uint16_t payload) { queue_.push_back({time & kTimeMask, payload}); }
  void start_now() { idle_ = idle_limit_; }
  // Primitives with a coarse time at or after from wait until now reaches until, and the watermark stays
  // at from meanwhile
  void hold(uint64_t from, uint64_t until) { holds_.push_back({from, until}); }
  // No frame starts while now lies in [from, until), so nothing commits and the watermark stays
  void silence(uint64_t from, uint64_t until) { silences_.push_back({from, until}); }
  // Primitives go out up to lead cycles before their coarse time
  void set_lead(uint64_t lead) { lead_ = lead; }
  // Primitives go out lag cycles after their coarse time, and the watermark trails now by as much but
  // never falls below the given coarse time
  void set_lag(uint64_t lag, uint64_t floor) {
    lag_ = lag;
    floor_ = floor;
    floor_set_ = true;
  }
  // Idle cycles before a heartbeat frame
  void set_idle_limit(unsigned cycles) { idle_limit_ = cycles; }
  size_t queued() const { return queue_.size(); }

  PhyWord tick(uint64_t now) {
    PhyWord word;
    if (words_.empty()) {
      for (const Hold& silence : silences_)
        if (now >= silence.from && now < silence.until) return word;
      uint64_t held_from = ~0ULL;
      for (const Hold& hold : holds_)
        if (now < hold.until) held_from = std::min(held_from, hold.from);
      const uint64_t reach = now + lead_ - lag_;
      std::vector<PhyPrim> prims;
      while (!queue_.empty() && prims.size() < 14 && (queue_.front().time >> 8) <= reach &&
             (queue_.front().time >> 8) < held_from) {
        prims.push_back(queue_.front());
        queue_.pop_front();
      }
      if (prims.empty() && idle_ < idle_limit_) {
        ++idle_;
        return word;
      }
      // every later primitive is at or after the next queued one and after the lead
      uint64_t watermark = ((reach + 1) << 8) & kTimeMask;
      if (floor_set_ && tdiff(watermark, floor_ << 8) < 0) watermark = (floor_ << 8) & kTimeMask;
      if (!queue_.empty() && tdiff(queue_.front().time, watermark) < 0) watermark = queue_.front().time;
      if (held_from != ~0ULL && tdiff(held_from << 8, watermark) < 0) watermark = held_from << 8;
      for (PhyPrim& prim : prims) prim.time = (prim.time - static_cast<uint64_t>(offset_)) & kTimeMask;
      std::vector<uint32_t> data =
          LinkPhy::frame_words(source_id_, seq_++, prims, (watermark - static_cast<uint64_t>(offset_)) & kTimeMask);
      for (size_t i = 0; i < data.size(); ++i) {
        PhyWord next;
        next.valid = true;
        next.ctrl = i == 0 || i + 3 == data.size() || i + 1 == data.size();
        next.data = data[i];
        words_.push_back(next);
      }
      idle_ = 0;
    }
    word = words_.front();
    words_.pop_front();
    return word;
  }

 private:
  uint8_t source_id_;
  int64_t offset_;
  uint16_t seq_ = 0;
  unsigned idle_ = 0;
  uint64_t lead_ = 0;
  uint64_t lag_ = 0;
  uint64_t floor_ = 0;
  bool floor_set_ = false;
  unsigned idle_limit_ = 16;
  struct Hold {
    uint64_t from;
    uint64_t until;
  };
  std::vector<Hold> holds_;
  std::vector<Hold> silences_;
  std::deque<PhyPrim> queue_;
  std::deque<PhyWord> words_;
};

// SETTINGS

using sgt_tb::Condition;

// Throttle and special trigger settings, written only by the tests that use them
struct ThrottleSettings {
  uint16_t choke_enable = 0;
  uint16_t error_enable = 0;
  uint32_t autochoke_period = 0;
  uint32_t autochoke_high = 0;
  uint32_t autochoke_low = 0;
  bool lock = false;
  std::array<throttle::EmuSettings, throttle::kEmulators> emu{};
  special::Settings special;
};

struct Settings : sgt_tb::CoreSettings {
  uint32_t mark_high = 6144;
  uint32_t mark_low = 4096;
  bool write_throttle = false;
  ThrottleSettings throttle;
};

// RUN MODEL

struct Loss {
  uint64_t low;   // earliest cycle of the loss
  uint64_t high;  // latest cycle of the loss
  int cause;
  uint16_t alternatives = 0;  // other causes the stimulus leaves open
  bool optional = false;      // another legal choice of eight may leave the reference without a candidacy
};

// A frame a source committed in a run, at its trailer cycle on the link
struct FrameCommit {
  uint64_t cycle;
  uint64_t watermark;  // the source's watermark after the commit
  bool prims;
  size_t total;  // primitives of the source committed in the run up to and including this frame
  uint64_t header;  // cycle of the frame's header on the link
};

// Admission cycles a reference allows: from its earliest merge start to its latest, plus the fixed path
struct AdmitRange {
  uint64_t low;
  uint64_t high;
};

struct Run {
  Settings settings;
  uint64_t preset = 0;
  uint64_t start_cycle = 0;  // first cycle with now equal to the preset
  uint64_t end_cycle = ~0ULL;  // cycle of the run start that ended it
  DecisionModel decision;
  sgt_model::DecisionTruncationChoice choice;  // per decided reference, the eights its record shows
  std::array<std::vector<record::Prim>, kSources> committed;
  std::vector<uint64_t> horizon_cycle;  // per reference, the cycle every window was covered
  std::array<std::vector<uint64_t>, kSources> gap_cycle;  // per source, the cycle each model gap opened
  std::array<std::vector<uint64_t>, kSources> gap_closed_cycle;  // and closed, all ones while open
  std::array<std::vector<FrameCommit>, kSources> frames;
  std::vector<uint64_t> stall_cycles;  // merge stalls after a change of HALF_WIDTH or a threshold
  std::vector<AdmitRange> admit_ranges;  // per decided reference, filled by the run's check
  uint64_t eight_in_range = 0;           // references with exactly eight of a source in range
  uint64_t eight_truncated = 0;          // of those, with the truncated bit set by the start range
  uint64_t eight_either = 0;             // of those, with the truncated bit left open by the start range
  // Decision sets committed during the run, each with the first reference time it decides (all ones until
  // its spill start is known) and a model fed like the first
  std::vector<std::pair<uint64_t, DecisionModel>> decision_from;
  sgt_model::stats::Epochs epochs;
  std::vector<std::pair<uint64_t, uint32_t>> latency_from;  // reference time from which L applies
  std::vector<std::pair<uint64_t, bool>> inhibit_from;      // reference time from which CONTROL inhibits
  std::vector<std::pair<uint64_t, ThrottleSettings>> throttle_from;  // cycle from which the settings apply
  std::vector<std::pair<uint64_t, uint32_t>> spacing_from;           // cycle from which SPACING applies
  const ThrottleSettings& throttle_at(uint64_t at) const {
    const ThrottleSettings* found = &throttle_from.front().second;
    for (const auto& entry : throttle_from)
      if (at >= entry.first) found = &entry.second;
    return *found;
  }
  uint32_t spacing_at(uint64_t at) const {
    uint32_t spacing = spacing_from.front().second;
    for (const auto& entry : spacing_from)
      if (at >= entry.first) spacing = entry.second;
    return spacing;
  }
  uint64_t cycle_of(uint64_t slot) const { return start_cycle + ((slot - preset) & kCoarseMask); }
  uint32_t latency_for(uint64_t ref_time) const {
    uint32_t latency = latency_from.front().second;
    for (const auto& entry : latency_from)
      if (tdiff(ref_time, entry.first) >= 0) latency = entry.second;
    return latency;
  }
  bool inhibited(uint64_t ref_time) const {
    bool inhibit = false;
    for (const auto& entry : inhibit_from)
      if (tdiff(ref_time, entry.first) >= 0) inhibit = entry.second;
    return inhibit;
  }
};

constexpr size_t kBeforeRuns = ~size_t{0};  // run index of a special sent before the first run start

struct StrobeSeen {
  uint64_t cycle;
  uint64_t now;
  size_t run;
  unsigned type = 0;  // from the lane frame, 0 until it has been received
};

using sgt_tb::ApbResult;

class Failure {};

// Throttle state of each cycle of a run, replayed from the inputs and the strobes that went out
struct ThrottleReplay {
  uint64_t start = 0;
  std::vector<std::array<int64_t, throttle::kEmulators>> finish;  // exact F before the cycle's strobe
  std::vector<std::array<uint32_t, throttle::kEmulators>> bound;  // bound readout of the cycle's checks
  std::vector<uint8_t> emulator_full;
  std::vector<uint8_t> lock;
  std::vector<uint8_t> autochoke;
  std::vector<uint32_t> bucket;
  bool covers(uint64_t at) const { return at >= start && at - start < lock.size(); }
  int64_t exact(int e, uint64_t at) const {
    if (finish.empty()) return static_cast<int64_t>(at);
    const uint64_t i = std::min<uint64_t>(at < start ? 0 : at - start, finish.size() - 1);
    return std::max<int64_t>(finish[i][e], static_cast<int64_t>(at));
  }
  // Smallest or largest bound readout of the cycles from low to high that the replay covers
  void bound_range(int e, uint64_t low, uint64_t high, uint32_t* smallest, uint32_t* largest) const {
    for (uint64_t at = std::max(low, start); at <= high && at - start < bound.size(); ++at) {
      *smallest = std::min(*smallest, bound[at - start][e]);
      *largest = std::max(*largest, bound[at - start][e]);
    }
  }
};

inline void configure_bank(throttle::EmulatorBank& bank, const ThrottleSettings& set) {
  for (int e = 0; e < throttle::kEmulators; ++e) bank.emulator[e].configure(set.emu[e]);
}

// The bound readouts of an admission between low and high: the smallest for the bank that must admit,
// the largest for the one that may.
inline void bound_bank(throttle::EmulatorBank& bank, const ThrottleReplay& replay, uint64_t low, uint64_t high,
                       bool smallest) {
  for (int e = 0; e < throttle::kEmulators; ++e) {
    uint32_t low_bound = bank.emulator[e].settings().readout;
    uint32_t high_bound = low_bound;
    replay.bound_range(e, low, high, &low_bound, &high_bound);
    bank.emulator[e].set_bound(smallest ? low_bound : high_bound);
  }
}

// BENCH

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& name, uint64_t seed) : name_(name), rng(seed) {
    top = std::make_unique<Vtb>(context);
    sgt_tb::release_reset_syncs(context, 1);
    top->clk_i = 0;
    top->rst_ni = 1;
    top->m_axis_tready_i = 1;
    top->eval();
    apb_port_.connect(sgt_tb::apb_pins(top.get()));
    // A frame whose trailer is on the link from three cycles before the run start pulse is dropped without a
    // count, and the receiver models take the run start in the cycle after the pulse.
    for (int s = 0; s < kSources; ++s) {
      front_.push_back(sgt_tb::make_front(s));
      sgt_model::front::FrontConfig config = front_.back()->config();
      config.run_start_cut = 4;
      front_.back()->set_config(config);
    }
  }
  ~Bench() { top->final(); }

  std::unique_ptr<Vtb> top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t watchdog = 3000000;
  uint64_t now = 0;
  bool now_known = false;

  // FAILURE REPORT
  [[noreturn]] void fail(const std::string& stimulus, const std::string& expected, const std::string& observed) {
    eight_figure();
    std::printf("FAIL %s at cycle %" PRIu64 "\n  stimulus: %s\n  expected: %s\n  observed: %s\n", name_.c_str(),
                cycle, stimulus.c_str(), expected.c_str(), observed.c_str());
    std::fflush(stdout);
    throw Failure();
  }
  void pass() {
    eight_figure();
    std::printf("PASS %s (%" PRIu64 " cycles)\n", name_.c_str(), cycle);
    std::fflush(stdout);
  }
  // References of the checked runs with exactly eight of a source in range, and those whose truncated bit
  // the start range leaves open
  void eight_figure() {
    uint64_t eight = 0;
    uint64_t truncated = 0;
    uint64_t either = 0;
    for (size_t r = 0; r < runs_.size(); ++r) {
      if (pass_state_ && pass_state_->run == r) {
        eight += pass_state_->eight_in_range;
        truncated += pass_state_->eight_truncated;
        either += pass_state_->eight_either;
        continue;
      }
      eight += runs_[r].eight_in_range;
      truncated += runs_[r].eight_truncated;
      either += runs_[r].eight_either;
    }
    if (eight != 0)
      std::printf("FIGURE references with exactly eight of a source in range, truncated bit left open = %" PRIu64
                  " of %" PRIu64 ", %" PRIu64 " set (target none)\n",
                  either, eight, truncated);
  }
  void figure(const std::string& what, double value, const std::string& target) {
    std::printf("FIGURE %s = %g (target %s)\n", what.c_str(), value, target.c_str());
  }
  std::string stimulus = "";

  // SOURCES
  std::array<std::unique_ptr<LinkPhy>, kSources> phy;
  std::array<std::unique_ptr<ScriptSource>, kSources> script;
  std::array<uint64_t, kSources> phy_now{};
  std::array<bool, kSources> phy_active{};

  void make_phy(int s, const PhyConfig& config) { set_phy(s, std::make_unique<LinkPhy>(config, rng())); }
  void set_phy(int s, std::unique_ptr<LinkPhy> source) {
    phy[s] = std::move(source);
    script[s].reset();
    phy_active[s] = false;
  }
  void make_script(int s) {
    script[s] = std::make_unique<ScriptSource>(static_cast<uint8_t>(s), settings.offset[s]);
    phy[s].reset();
    phy_active[s] = false;
  }
  void set_rate(double rate, double burst = 0) {
    for (int s = 0; s < kSources; ++s)
      if (phy[s]) {
        phy[s]->config().rate = rate;
        phy[s]->config().burst_probability = burst;
      }
  }

  // DETECTOR, LOCK AND SPILL INPUTS
  // Levels driven in the next cycle; driver runs first in every cycle and may change them.
  uint16_t choke_in = 0;
  uint16_t error_in = 0;
  bool eb_release_in = false;
  bool spill_start_in = false;
  bool spill_stop_in = false;
  std::function<void(Bench&)> driver;
  // Per cycle, the levels driven
  std::vector<uint16_t> choke_trace;
  std::vector<uint16_t> error_trace;
  std::vector<uint8_t> release_trace;
  std::vector<uint8_t> spill_start_trace;
  std::vector<uint8_t> spill_stop_trace;
  std::vector<uint64_t> lock_commands;  // cycles in which a LOCK_RELEASE write completed
  std::vector<uint64_t> calib_pulses;   // cycles with calib_pulse_o high
  bool throttle_checks = false;         // release and special checks of the throttle tests

  // Synchronized level of an input trace in a cycle
  template <typename Trace>
  auto seen(const Trace& trace, uint64_t at) const -> typename Trace::value_type {
    if (at < throttle::kSyncCycles || at - throttle::kSyncCycles >= trace.size()) return 0;
    return trace[at - throttle::kSyncCycles];
  }

  void configure_throttle(const ThrottleSettings& next);
  // A committed change of throttle or spacing settings while stopped, applying from the cycle after the write
  void commit_throttle(const ThrottleSettings& next, uint32_t spacing);
  void lock_release_command() {
    write(SGT_COMMAND, SGT_COMMAND_LOCK_RELEASE);
    lock_commands.push_back(cycle - 1);
  }

  // PORT TRACE
  // While a file is open, each cycle writes its input ports and PREADY as one line of hex fields, for
  // syn/gate_top.sh to replay on a netlist.
  std::FILE* port_trace = nullptr;
  void write_port_trace();

  // SINK
  double ready_probability = 1.0;
  std::vector<std::pair<uint64_t, uint64_t>> stalls;  // cycles [from, to) with TREADY low

  // APB
  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0, uint32_t strobe = 0xF) {
    ApbResult result;
    if (!apb_port_.transfer(write, addr, data, strobe, [this] { step(); }, &result))
      fail("APB " + std::string(write ? "write " : "read ") + hex(addr), "PREADY", "none in 64 cycles");
    return result;
  }
  // Read for a diagnostic inside a failure report
  uint32_t read_quiet(uint32_t addr) { return apb(false, addr).data; }
  std::string outcome_summary() {
    std::ostringstream text;
    text << "design counters: " << sgt_tb::outcome_counters([this](uint32_t addr) { return read_quiet(addr); });
    text << "; source status";
    for (int s = 0; s < kSources; ++s) text << " " << hex(read_quiet(SGT_SOURCE_STATUS(s)));
    text << "; source primitives/range/late";
    for (int s = 0; s < kSources; ++s)
      text << " " << read_quiet(SGT_SRC_COUNTER(s, SGT_SRC_PRIMITIVES)) << "/"
           << read_quiet(SGT_SRC_COUNTER(s, SGT_SRC_RANGE)) << "/" << read_quiet(SGT_SRC_COUNTER(s, SGT_SRC_LATE));
    return text.str();
  }
  uint32_t read(uint32_t addr) {
    ApbResult result = apb(false, addr);
    if (result.error) fail("APB read " + hex(addr), "no PSLVERR", "PSLVERR");
    return result.data;
  }
  void write(uint32_t addr, uint32_t data) {
    ApbResult result = apb(true, addr, data);
    if (result.error) fail("APB write " + hex(addr) + " = " + hex(data), "no PSLVERR", "PSLVERR");
  }

  // RESET AND RUN CONTROL
  void reset() {
    runs_.clear();
    strobes_.clear();
    records_.clear();
    record_end_cycle_.clear();
    record_head_cycle_.clear();
    head_cycle_ = ~0ULL;
    log_drops_.clear();
    expected_.clear();
    losses_.clear();
    lane_frames_.clear();
    released_beats_ = 0;
    rejoins_seen.clear();
    drop_state_.fill(0);
    seen_after_late_.fill(false);
    rejoin_check_.fill(false);
    rejoin_at_.fill(0);
    spill_start_until_ = 0;
    spill_stop_until_ = 0;
    choke_in = 0;
    error_in = 0;
    eb_release_in = false;
    spill_start_in = false;
    spill_stop_in = false;
    for (int s = 0; s < kSources; ++s) phy_active[s] = false;
    settings = Settings{};  // every register returns to its reset value
    rst_low_ = true;
    for (int i = 0; i < 4; ++i) step();
    rst_low_ = false;
    reset_tail_ = kResetCycles;
    leaving_reset_ = true;
    step();
    step();
  }

  Settings settings;

  void configure(const Settings& next) {
    settings = next;
    for (const auto& [address, data] : sgt_tb::static_registers(settings)) write(address, data);
    write(SGT_LATENCY, settings.latency);
    write(SGT_SPACING, settings.spacing);
    write(SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(settings.mark_high) | SGT_RECORD_MARKS_LOW(settings.mark_low));
    for (int s = 0; s < kSources; ++s) {
      for (const auto& [address, data] : sgt_tb::source_registers(settings, s)) write(address, data);
      sgt_tb::configure_front(settings, s, front_[s].get());
    }
    for (int c = 0; c < kConditions; ++c)
      for (const auto& [address, data] : sgt_tb::condition_registers(settings, c)) write(address, data);
    if (settings.write_throttle) configure_throttle(settings.throttle);
    write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  }

  // The run that ends at a run start pulse in cycle pulse
  void begin_run_start(uint64_t pulse, uint64_t preset) {
    if (!runs_.empty()) {
      Run& ended = runs_.back();
      ended.end_cycle = pulse;
      ended.decision.run_end(pulse);
      for (auto& entry : ended.decision_from) entry.second.run_end(pulse);
    }
    run_start_cycle_ = pulse;
    rejoin_at_.fill(0);
    pending_preset_ = preset & kCoarseMask;
  }

  // Run start on run_start_i; link words are held idle from the run start cycle until now equals the preset.
  void run_start(uint64_t preset) {
    begin_run_start(cycle, preset);
    start_pulse_ = true;
    step();  // cycle c
    step();  // cycle c + 1
    now = pending_preset_;
    now_known = true;
  }

  // Run start by the RUN_START command. Its write takes effect in the cycle before PREADY, which comes in the
  // third access cycle, and now equals the preset as for run_start_i high in that cycle, so the bench models it
  // as that pulse without driving the pin.
  void run_start_command(uint64_t preset) {
    const uint64_t pulse = cycle + 2;  // setup in this cycle, PREADY in cycle + 3
    begin_run_start(pulse, preset);
    command_start_at_ = pulse;
    write(SGT_COMMAND, SGT_COMMAND_RUN_START);
    command_start_at_ = ~0ULL;
    if (runs_.back().start_cycle != cycle)
      fail(stimulus + ", RUN_START command written from cycle " + std::to_string(pulse - 2),
           "PREADY in the third access cycle, cycle " + std::to_string(pulse + 1),
           "the write ended in cycle " + std::to_string(cycle - 1));
    now = pending_preset_;
    now_known = true;
  }

  // PRESET is static, so the run is stopped around the write.
  void set_preset(uint64_t preset) {
    write(SGT_CONTROL, 0);
    write(SGT_PRESET_LO, static_cast<uint32_t>(preset));
    write(SGT_PRESET_HI, static_cast<uint32_t>(preset >> 32) & 0xFFu);
    write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    settings.preset = preset;
  }

  // Sources start on the new time base.
  void start_sources() {
    for (int s = 0; s < kSources; ++s) {
      phy_now[s] = now;
      if (phy[s]) phy[s]->resync();
      phy_active[s] = phy[s] || script[s];
    }
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  // Primitives stop, heartbeats go on until every reference has been released and every beat sent.
  void drain() {
    set_rate(0, 0);
    Run& current = runs_.back();
    uint32_t latency = 0;
    for (const auto& entry : current.latency_from) latency = std::max(latency, entry.second);
    uint64_t limit = cycle + 40000 + latency;
    run(latency + 600);
    while (cycle < limit) {
      bool busy = top->m_axis_tvalid_o || stream_.gathering();
      bool decided = current.horizon_cycle.size() == current.committed[current.settings.ref_source].size();
      if (!busy && decided) break;
      step();
    }
    ready_probability = 1.0;
    run(200);
    if (top->m_axis_tvalid_o) fail(stimulus + ", drain", "record stream idle", "TVALID high after drain");
  }

  void set_latency_phase(uint64_t ref_time_from, uint32_t latency) {
    runs_.back().latency_from.push_back({ref_time_from & kTimeMask, latency});
  }
  void set_inhibit_phase(uint64_t ref_time_from, bool inhibit) {
    runs_.back().inhibit_from.push_back({ref_time_from & kTimeMask, inhibit});
  }

  // Largest model delay from a reference's coarse time to the coverage of its window, over every run
  uint64_t worst_coverage() const {
    uint64_t worst = 0;
    for (const Run& run : runs_) {
      const auto& refs = run.committed[run.settings.ref_source];
      for (size_t i = 0; i < run.horizon_cycle.size(); ++i)
        worst = std::max(worst, run.horizon_cycle[i] - run.cycle_of(refs[i].time >> 8));
    }
    return worst;
  }

  // Quiet reference source for the given cycles (other sources go on).
  void quiet_reference(uint64_t cycles, double resume_rate) {
    int ref = settings.ref_source;
    phy[ref]->config().rate = 0;
    phy[ref]->config().burst_probability = 0;
    run(cycles);
    (void)resume_rate;
  }

  // LINK FAULTS AND SPILL INPUTS
  bool predict_late = false;    // candidates covered near their slot may die late
  bool follow_rejoins = false;  // late sources rejoin in the model by the spec's rule
  struct RejoinSeen {
    int source;
    uint64_t first_commit;  // watermark of the first commit after the declaration
    uint64_t boundary;      // first reference time the model sees it rejoined
  };
  std::vector<RejoinSeen> rejoins_seen;
  void drop_frame(int s) { drop_state_[s] = 1; }
  void spill_pulse(bool start, unsigned cycles = 3);
  std::vector<uint64_t> admission_high(const Run& run) const;
  std::vector<AdmitRange> admission_range(const Run& run, const std::vector<DecisionResult>& results) const;
  const DecisionSettings& deciding_settings(const Run& run, uint64_t t) const;
  static std::vector<FrameCommit>::const_iterator covering_frame(const std::vector<FrameCommit>& frames, uint64_t edge);
  static uint64_t cover_start(const std::vector<FrameCommit>& frames, std::vector<FrameCommit>::const_iterator cover);
  // Decision settings staged by a COMMIT during the run, and the reference time from which they apply
  void stage_decision(const Settings& next);
  // A COMMIT while stopped, between two writes of CONTROL, with the source configurations of the set given.
  // The set decides the references from the time of the COMMIT's last cycle on, or from the given time when
  // a held frontier leaves references below now to be started after it.
  void commit_stopped(const Settings& next, uint64_t from_time = ~0ULL);
  // A shadow write of a source's HALF_WIDTH while running, with no COMMIT after it
  void shadow_half_width(int s, uint32_t half_width);
  void apply_decision(uint64_t ref_time_from);
  std::vector<DecisionResult> decide_run(const Run& run, sgt_model::DecisionCounts* counts);
  // The eights a record shows of each source with eight or more in range, as the first entry's sequence
  // number, -1 for the others. Legal is cleared when the reference source's eight cannot hold the reference,
  // and oldest when an eight is not the oldest legal one.
  std::array<int32_t, kSources> record_choice(const Run& run, const DecisionResult& result,
                                              const std::vector<uint64_t>& beats, bool* legal, bool* oldest = nullptr);
  // Each record of the run given to the first reference at its time that may be a candidate and whose
  // eight the record can show, before the run's check gives the strobes to references
  void guess_choices(size_t index);
  void late_incomplete(const Run& run, std::vector<DecisionResult>& results, const std::vector<uint64_t>& admit_high);
  uint16_t open_admission(const Run& run, const std::vector<DecisionResult>& results, size_t index, uint64_t slot_cycle, uint64_t admit_high, bool strobe_seen,
                          bool spacing_kills) const;

  // CHECKS
  void check_run(size_t index, bool final, bool expect_no_drops);
  // One pass of a run's check, false when the strobes go to other references than its choice
  bool check_pass(size_t index, bool final, bool expect_no_drops, unsigned pass);
  void check_counters(bool expect_flush_zero = true);
  void check_source_counters();
  static bool link_counter(int s, uint32_t address);
  // Source counters of the events in the cycles [from, to), with late declarations and rejoins of the whole run
  std::vector<sgt_tb::CounterExpectation> source_counts(int s, uint64_t from, uint64_t to,
                                                        const DecisionModel& decision) const;
  // Source counters of the bank latched at the run start that ended a run, read before a later run start
  // latches the bank again, and checked against that run's events
  std::vector<std::map<uint32_t, uint32_t>> source_bank_images_;
  void capture_source_bank(size_t index);
  // The banks of the first runs, every mismatch of every bank in one report
  void check_source_banks(size_t runs);
  std::pair<std::string, std::string> source_bank_mismatches(size_t index);
  // Expected discard counter of a source other than the reference source over the cycles [from, to) of a run:
  // low counts the discards whose cycles all lie inside, high those that can, and uncertain those the model
  // cannot place on either side of the cutoff.
  struct DiscardRange {
    uint64_t low = 0;
    uint64_t high = 0;
    uint64_t uncertain = 0;
  };
  DiscardRange late_discards(size_t index, int s, uint64_t from, uint64_t to) const;
  // Values of that counter over the whole of a run, in the bank latched at the run start that ended it or in
  // the live set of the last run without a spill end, from the model's totals
  std::vector<uint64_t> run_discard_totals(size_t index, int s) const;
  void check_records();
  void check_specials(size_t index, const ThrottleReplay& replay);
  void check_before_runs();
  // Causes of the candidates lost before the first strobe after a cycle, from that strobe's record
  uint16_t lost_causes_after(uint64_t at) const;
  // Causes of the records that may count a loss made between two cycles, all ones when one is missing or
  // comes near or after the end of the run
  uint16_t lost_causes_between(uint64_t low, uint64_t high, uint64_t end) const;
  // Loss count and causes of the first record after a cycle, in words
  std::string lost_describe(uint64_t at) const;
  // Spill-end cycles of a run (spill stops while it is active), from the spill inputs or the internal generator
  std::vector<uint64_t> spill_ends(size_t index) const;
  // Live counters restart at the last spill end of the last run; strobes, records and specials from that cycle
  // on and references of the last epoch are counted live.
  bool live_epoch_ = false;
  uint64_t live_from_cycle_ = 0;
  uint64_t live_from_time_ = 0;
  void build_replay(size_t index, ThrottleReplay* replay, std::array<uint32_t, throttle::kEmulators>* peak);
  throttle::ReleaseView release_view(const ThrottleReplay& replay, const Run& run, uint64_t at) const;
  bool release_possible(const ThrottleReplay& replay, const Run& run, uint64_t at) const;
  std::string replay_describe(const ThrottleReplay& replay, const Run& run, uint64_t at) const;
  std::vector<std::pair<uint64_t, uint64_t>> admitted_;  // slot cycle and latest admission cycle, last run checked
  uint64_t throttle_drops_ = 0;
  std::array<uint64_t, special::kTypes> specials_sent_{};
  // Figures of the checked runs
  struct CheckFigures {
    uint64_t pin_raised_low = 0;        // references whose earliest start the pins raised
    uint64_t pin_raised_high = 0;       // references whose latest start the pin stalls raised
    uint64_t capture_full = 0;          // admissions that certainly find the capture queue full
    uint64_t capture_full_room = 0;     // of those, with room certainly left in the record buffer
    uint64_t capture_either = 0;        // admissions the capture queue bounds left open
    uint64_t copy_loss_most = 0;        // most lost cycles the copy bound allowed one copy
    uint64_t full_either = 0;           // admissions the record space bounds left open, decided by the strobe
    uint64_t emulator_either = 0;       // admissions the emulator projection bounds left to the strobe
    uint64_t emulator_in_range = 0;     // of those, with a drop or special strobe inside the admission range
    uint64_t emulator_tracked = 0;      // admissions the bounds leave open and every alternative decides
    uint64_t emulator_by_cycle = 0;     // of those, open within one alternative by the admission cycle
    uint64_t emulator_bounds_only = 0;  // of those, decided by the two bounds alone
    uint64_t emulator_over_full = 0;    // certain emulator deaths with the record buffer certainly full
    uint64_t emulator_or_full = 0;      // open emulator checks with the record buffer full, either cause
    std::array<uint32_t, throttle::kEmulators> emulator_peak{};
    uint64_t tracker_conflicts = 0;  // admissions the bounds decide and the alternatives decide otherwise
    uint64_t tracker_lost = 0;       // runs in which no alternative was left
    size_t tracker_peak = 0;         // most alternatives held at once
    uint64_t spacing_open = 0;       // admissions a special or claim within the range left open
    uint64_t late_open = 0;          // admissions whose range holds the late guard
    uint64_t early_checked = 0;      // strobes checked against the earliest admission
    uint64_t most_outstanding_at_strobe = 0;
    uint64_t fewest_outstanding_at_log_drop = ~0ULL;
    uint64_t worst_coverage = 0;  // largest model delay from a reference's coarse time to its window coverage
  };
  CheckFigures figures_;
  uint64_t model_outcome(int kind) const { return outcome_counts_[kind]; }

  // References whose statistics epoch the model leaves open between the last one of their run and an earlier
  // one. Each may count in the live set, and in the bank of the run start that ends the run, or not, so it only
  // raises the upper bounds. Columns as in cond_counts_, with no match, prescaled and accepted first for the
  // outcome counters, and a death under every cause it may have.
  struct EpochOpen {
    uint64_t references = 0;
    std::array<uint64_t, sched::kNumCauses + 3> outcomes{};
    uint64_t dead = 0;
    std::array<std::array<uint64_t, sched::kNumCauses + 3>, kConditions> conditions{};
    std::array<uint64_t, kConditions> condition_dead{};
    void add(int kind, uint16_t causes, uint16_t matched, uint16_t accepted) {
      ++references;
      auto count = [&](std::array<uint64_t, sched::kNumCauses + 3>& columns, uint64_t& dead_sum) {
        if (kind < 3) {
          ++columns[kind];
          return;
        }
        ++dead_sum;
        for (int k = 0; k < sched::kNumCauses; ++k)
          if ((causes >> k) & 1u) ++columns[3 + k];
      };
      count(outcomes, dead);
      for (int c = 0; c < kConditions; ++c) {
        if (!((matched >> c) & 1u)) continue;
        ++conditions[c][0];
        if (!((accepted >> c) & 1u))
          ++conditions[c][1];
        else
          count(conditions[c], condition_dead[c]);
      }
    }
  };

  // Outcomes of each checked run, with bounds on the flush count of the run start that ended it
  struct RunTally {
    uint64_t references = 0;
    uint64_t accepted = 0;
    std::array<uint64_t, sched::kNumCauses> dead{};
    std::array<uint64_t, sched::kNumCauses> open_down{};  // open deaths tallied under the cause
    std::array<uint64_t, sched::kNumCauses> open_up{};    // open deaths that may belong to the cause
    sgt_model::stats::FlushBounds flush;
    std::array<std::array<uint64_t, sched::kNumCauses + 3>, kConditions> conditions{};  // judged, as cond_counts_
    std::array<uint64_t, kConditions> tail_matched{};  // covered before the run start with the slot after it
    EpochOpen epoch_open;
    uint64_t covered_near_end = 0;  // candidates of the flush bound covered in the last kNearEnd cycles of the run
  };
  static constexpr uint64_t kNearEnd = 16;
  std::vector<RunTally> tallies_;
  // Bank counters read after the run start that ended a run, by address, so that a later run start may latch
  // the bank again before the run is checked
  std::vector<std::map<uint32_t, uint32_t>> bank_images_;
  void capture_bank(size_t index);
  // The bank latched at the run start that ended a run against that run's outcomes, from its captured image
  // when there is one
  void check_flush_bank(size_t index);
  std::vector<Run> runs_;
  std::vector<StrobeSeen> strobes_;
  std::vector<std::vector<uint64_t>> records_;
  std::vector<uint64_t> record_end_cycle_;
  std::vector<uint64_t> record_head_cycle_;  // first cycle with the record's first beat valid
  uint64_t head_cycle_ = ~0ULL;
  // Dropped releases by release cycle S - 1, for the release log: physics drops (certain or possible) and
  // dropped calibrations
  enum LogDrop { kLogPhysics, kLogCalibration };
  std::map<uint64_t, LogDrop> log_drops_;
  // Whether the release log may be full at a release check in cycle at, with the drops given
  bool log_full_possible(const std::map<uint64_t, LogDrop>& drops, uint64_t at) const;
  std::vector<uint64_t> sent_beats_;  // beats handshaken before each cycle
  std::vector<std::unique_ptr<FrontendModel>> front_;

  // Expected outcome tallies of the last checked run
  std::array<uint64_t, 4> outcome_counts_{};
  std::array<uint64_t, sched::kNumCauses> dead_{};
  std::array<std::array<uint64_t, sched::kNumCauses + 3>, kConditions> cond_counts_{};
  uint64_t references_ = 0;
  uint64_t accepted_ = 0;
  uint64_t skipped_ = 0;
  // Candidates whose cause of death the stimulus leaves open among several; each is tallied under the first
  struct OpenCause {
    uint16_t causes;
    int tallied;
    uint16_t conditions;
  };
  std::vector<OpenCause> open_causes_;
  // Counters that another legal choice of eight may move, for references whose eights no record shows.
  // Columns as in cond_counts_, with column 0 the no match count (raw for a condition), and each count moved
  // at most once by each such reference.
  struct OpenChoices {
    uint64_t references = 0;
    std::array<uint64_t, sched::kNumCauses + 3> down{};
    std::array<uint64_t, sched::kNumCauses + 3> up{};
    uint64_t dead_down = 0;  // of the sum of the dead counts
    uint64_t dead_up = 0;
    std::array<std::array<uint64_t, sched::kNumCauses + 3>, kConditions> condition_down{};
    std::array<std::array<uint64_t, sched::kNumCauses + 3>, kConditions> condition_up{};
    std::array<uint64_t, kConditions> condition_dead_down{};
    std::array<uint64_t, kConditions> condition_dead_up{};
  };
  OpenChoices open_choices_;
  EpochOpen epoch_open_;
  uint64_t records_other_eights_ = 0;  // records of the checked runs with eights other than the oldest
  // Outcome of every reference of the last checked run that a counter set takes, for the statistics epochs. The
  // flushes of references of an earlier epoch than the last of a run are counted nowhere and are left out.
  struct OutcomeEntry {
    uint64_t ref_time;
    int kind;  // 0 no match, 1 prescaled, 2 accepted, 3 dead
    int cause;
    uint16_t matched;
    uint16_t accepted;
    uint16_t open_causes;     // nonzero when the cause is left open among these
    uint64_t outcome_cycle;   // earliest cycle of the outcome: the slot of an admitted candidate, else its coverage
    uint64_t outcome_latest;  // latest cycle of the outcome: the slot, else the latest admission
    bool undecided = false;   // a run start may have cut it, or the stimulus leaves its outcome open
    uint64_t stage_low = 0;              // earliest cycle of its condition-stage counts
    uint64_t stage_high = ~uint64_t{0};  // and the latest
    sgt_model::stats::EpochSpan epochs{0, 0};  // epochs it may belong to
  };
  std::vector<OutcomeEntry> outcome_log_;
  // References of an ended run of an earlier epoch than its last whose candidates met the run start. Their
  // condition-stage counts went to their epoch and their flush is counted nowhere.
  std::vector<OutcomeEntry> tail_lost_log_;
  bool spill_active_ = false;

  // per strobe: expected record, window contents and reference source
  struct Expected {
    bool valid = false;
    record::Fields fields;
    std::array<std::vector<record::Prim>, kSources> in_window;
    int ref_source;
    size_t run;
  };
  std::vector<Expected> expected_;
  std::vector<Loss> losses_;
  uint64_t released_beats_ = 0;

  // Everything one pass of a run's check builds. A pass starts from the run and from what the runs checked
  // before it left, and only the pass whose strobes go to the references it chose is kept.
  struct PassState {
    PassState(size_t index, const Bench& bench)
        : run(index), log_drops(bench.log_drops_), released_beats(bench.released_beats_), figures(bench.figures_) {}
    size_t run;
    std::vector<Loss> losses;               // of this run alone
    std::map<uint64_t, LogDrop> log_drops;  // of this run and the runs checked before it
    uint64_t released_beats;
    CheckFigures figures;
    std::vector<AdmitRange> admit_ranges;
    uint64_t eight_in_range = 0;
    uint64_t eight_truncated = 0;
    uint64_t eight_either = 0;
    std::array<uint64_t, 4> outcome_counts{};
    std::array<uint64_t, sched::kNumCauses> dead{};
    std::array<std::array<uint64_t, sched::kNumCauses + 3>, kConditions> cond_counts{};
    uint64_t references = 0;
    uint64_t accepted = 0;
    uint64_t skipped = 0;
    std::vector<OpenCause> open_causes;
    OpenChoices open_choices;
    EpochOpen epoch_open;
    std::vector<OutcomeEntry> outcome_log;
    std::vector<OutcomeEntry> tail_lost_log;
    std::vector<std::pair<uint64_t, uint64_t>> admitted;
    std::vector<std::pair<size_t, Expected>> expected;  // by strobe
    bool live_epoch = false;
    uint64_t live_from_cycle = 0;
    uint64_t live_from_time = 0;
  };
  // The newest pass of the run in check, whose eights a failure report counts for that run
  std::optional<PassState> pass_state_;
  void eight_in_range(const Run& run, PassState& state, DecisionResult& result, size_t index) const;
  // The kept pass becomes the state of the bench and of its run
  void keep_pass(Run& run);
  // The latest starts and the full checks follow the upper bounds of the copies and pins. Without it the
  // bench takes the capture queue as full only when it certainly is and leaves pin stalls out of the latest
  // start.
  bool follow_copies_ = false;

  // Strobes before the cycle whose records have not yet ended on the stream
  uint64_t outstanding_records(uint64_t at) const {
    uint64_t strobes = 0;
    for (const StrobeSeen& strobe : strobes_) strobes += strobe.cycle < at;
    uint64_t ended = static_cast<uint64_t>(std::lower_bound(record_end_cycle_.begin(), record_end_cycle_.end(), at) -
                                           record_end_cycle_.begin());
    return strobes - ended;
  }

  // Whether the design may drop a release at the cycle for unsent beats. Its count of released but unsent
  // beats is taken to lie between the port's count with releases up to kReleaseLead cycles later and sends
  // up to kSendLag cycles earlier, so the choke is certainly off once that upper bound fell below the low mark
  // after it last rose above the high mark.
  bool choke_possible(uint64_t at, const Settings& set) const {
    std::vector<uint64_t> released(at + kReleaseLead + 2, 0);
    for (size_t k = 0; k < strobes_.size(); ++k) {
      if (strobes_[k].cycle >= released.size()) break;
      released[strobes_[k].cycle] += k < records_.size() ? records_[k].size() : record::kHeaderBeats + 8 * kSources;
    }
    for (size_t c = 1; c < released.size(); ++c) released[c] += released[c - 1];
    for (uint64_t c = at + 1; c-- > 0;) {
      const uint64_t sent = c >= kSendLag && c - kSendLag < sent_beats_.size() ? sent_beats_[c - kSendLag] : 0;
      const int64_t upper = static_cast<int64_t>(released[c + kReleaseLead]) - static_cast<int64_t>(sent);
      if (upper > static_cast<int64_t>(set.mark_high)) return true;
      if (upper < static_cast<int64_t>(set.mark_low)) return false;
    }
    return false;
  }

  void step();

 private:
  std::string name_;

  // APB state
  sgt_tb::ApbMaster apb_port_;

  bool rst_low_ = true;  // in reset from the first cycle
  unsigned reset_tail_ = 0;
  bool leaving_reset_ = false;
  bool start_pulse_ = false;
  uint64_t run_start_cycle_ = 0;
  uint64_t pending_preset_ = 0;
  uint64_t command_start_at_ = ~0ULL;  // cycle that stands for run_start_i of a RUN_START command

  // monitors
  sgt_tb::StreamMonitor stream_;
  uint64_t beats_total_ = 0;
  int lane_frame_cycle_ = -1;
  uint32_t lane_bits_ = 0;
  std::vector<uint32_t> lane_frames_;

  std::array<int, kSources> drop_state_{};  // 1 waiting for a header, 2 in the frame, 3 after the heartbeat
  std::array<uint64_t, kSources> first_after_late_{};
  std::array<bool, kSources> seen_after_late_{};
  std::array<bool, kSources> rejoin_check_{};
  std::array<uint64_t, kSources> rejoin_at_{};      // cycle of a rejoin the rule has decided, 0 for none
  std::array<uint64_t, kSources> rejoin_commit_{};  // and the commit that met the rule, with its watermark
  std::array<uint64_t, kSources> rejoin_mark_{};
  std::array<uint64_t, kSources> header_cycle_{};  // last header on each link
  uint64_t spill_start_until_ = 0;  // cycle in which a spill pulse of the harness ends
  uint64_t spill_stop_until_ = 0;
  bool swallow(int s, const PhyWord& word);
  void rejoin_on_commit(int s, uint64_t commit);
  void rejoin_in_cycle(int s);

  void sample_outputs(bool in_reset);
  void update_models(const std::array<PhyWord, kSources>& words, bool run_start_model);
  void track_horizon();

 public:
  const std::vector<uint32_t>& lane_frames() const { return lane_frames_; }
};

// SETTINGS HELPERS
using sgt_tb::draw;
using sgt_tb::phy_config;
Settings traffic_settings(std::mt19937_64& rng, uint32_t latency, bool skew, uint32_t late_timeout);

struct TrafficOptions {
  uint32_t latency = 192;
  bool skew = true;
  unsigned arrival_max = 0;
  uint64_t cycles = 120000;
  double burst_probability = 0;
  bool burst_equal = false;  // the 64 primitives of a burst in one cycle at one time
  double burst_rate = 1.0;   // primitives per cycle of a spread burst
  bool burst_apart = false;  // a source starts no burst while its previous one is on the link
  int sources = kSources;    // links with a Poisson source, from 0 up
  std::function<void(Settings&)> tweak;
};

Settings traffic_start(Bench& bench, const TrafficOptions& options);
void traffic_verify(Bench& bench, bool expect_no_drops);
void traffic_check(Bench& bench, bool expect_no_drops);
void traffic_run(Bench& bench, const TrafficOptions& options);
Settings directed_configure(Bench& bench, uint32_t latency, uint32_t spacing, const ThrottleSettings& throttle_settings,
                            int64_t offset);
Settings directed_start(Bench& bench, uint32_t latency, const ThrottleSettings& throttle_settings,
                        uint32_t spacing = 8);
uint64_t directed_reference(Bench& bench, uint64_t lead, uint32_t latency);
void directed_check(Bench& bench);

// RANDOM SILENCES
constexpr uint64_t kFrameCycles = 32;         // link cycles of a full frame
constexpr uint64_t kFramePrims = 14;
constexpr uint64_t kBacklogClear = 150;       // cycles by which a held-back watermark misses or meets LATE_TIMEOUT
constexpr uint64_t kFirstFrame = 60;          // cycles after a lost silence without primitives before the next one
constexpr uint64_t kSilenceGuard = 40;        // cycles without primitives due before a silence
constexpr uint64_t kReturnQuietBefore = 400;  // reference cycles without primitives before a return, beyond the lag
constexpr uint64_t kReturnQuietAfter = 300;   // and after the rejoin
constexpr uint64_t kRejoinQuiet = 150;        // cycles of reference times on either side of a rejoin boundary

inline uint64_t fine(uint64_t coarse, int64_t offset) {
  return ((coarse << 8) + static_cast<uint64_t>(offset)) & kTimeMask;
}

struct Span {
  uint64_t from;
  uint64_t until;
  bool holds(uint64_t at) const { return at >= from && at < until; }
};

struct TimedPrim {
  uint64_t time;
  uint16_t payload;
};

struct Silence {
  int source;
  uint64_t from;  // now of the first silent cycle
  uint64_t until;
  bool late;  // long enough for a late declaration
  bool held;  // the primitives of the silence follow it
  uint64_t burst = 0;  // primitives of the held-back burst at one time stamp
  uint64_t drop_from = 0;  // fine times of the primitives left out
  uint64_t drop_until = 0;
  uint64_t frames = 0;  // held-back frames up to the one that rejoins the source
  uint64_t rejoin = 0;  // now of the rejoining frame's trailer, about
};

using EpisodeNote = std::function<std::string(const sgt_model::DecisionLateEpisode&)>;

std::vector<int> random_sources(Bench& bench, int count);
uint64_t silences_start(Bench& bench, const Settings& set, const std::vector<int>& sources,
                        const std::array<uint64_t, kSources>& lag);
std::vector<Silence> plan_silences(Bench& bench, const Settings& set, const std::vector<int>& others, uint64_t cursor,
                                   uint64_t span_end, uint64_t lag_most,
                                   const std::function<void(Silence&)>& draw_kind);
std::vector<TimedPrim> random_prims(Bench& bench, double rate, uint64_t from, uint64_t until);
uint64_t backlog_limit(const Silence& silence, uint64_t timeout, uint64_t clear);
void shape_silence(Silence& silence, const std::vector<TimedPrim>& prims, uint64_t lag, uint64_t timeout,
                   uint64_t clear);
std::vector<Span> shape_backlogs(std::vector<Silence>& silences,
                                 const std::array<std::vector<TimedPrim>, kSources>& prims,
                                 const std::array<uint64_t, kSources>& lag, const Settings& set, uint64_t lag_most);
void script_silences(Bench& bench, const std::vector<int>& sources, const std::vector<Silence>& silences,
                     const std::array<std::vector<TimedPrim>, kSources>& prims,
                     const std::array<uint64_t, kSources>& lag, const std::vector<Span>& quiet);
void describe_silences(std::ostringstream& text, const std::vector<Silence>& silences, uint64_t start);
void expect_late_status(Bench& bench, int source, bool late, const std::string& when);
uint64_t expect_late_periods(Bench& bench, int source, const std::vector<Silence>& silences,
                             const EpisodeNote& note = nullptr);
void expect_quiet_rejoins(Bench& bench);
void verify_late_run(Bench& bench, const std::vector<int>& sources);

// SOURCE_STATUS of a source read 16 cycles after each late declaration of the model and 2 cycles after each
// rejoin, one read a cycle. A test calls note_changes and read_due after every cycle it runs.
class LateStatusReads {
 public:
  explicit LateStatusReads(const std::vector<int>& sources) : sources_(sources) {}
  void note_changes(Bench& bench);
  void read_due(Bench& bench);
  uint64_t count() const { return count_; }

 private:
  struct Read {
    uint64_t at;
    int source;
    bool late;
  };
  std::vector<int> sources_;
  std::vector<Read> reads_;
  std::array<bool, kSources> late_before_{};
  uint64_t count_ = 0;
};

// TEST REGISTRY
using TestFn = std::function<void(Bench&)>;
std::map<std::string, TestFn>& test_registry();

// Each test file adds its tests with one static registrar.
struct TestRegistrar {
  TestRegistrar(std::initializer_list<std::pair<const char*, TestFn>> tests) {
    for (const auto& test : tests) test_registry()[test.first] = test.second;
  }
};

}  // namespace sgt_top
