// Harness of the chained bench: a Local build whose outbound link is one source of a Central build.
#pragma once
#include <array>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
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
#include "link_tx_model.h"
#include "record_model.h"
#include "sched_model.h"
#include "sgt_regs.h"
#include "verilated.h"

namespace sgt_chain {

using namespace sgt_tb::model_names;
namespace tx = sgt_model::tx;

using sgt_tb::kConditions;
using sgt_tb::kMaxSources;
constexpr int kLocalSources = 8;
constexpr int kCentralSources = 16;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kCoarseMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kFine = 256;
constexpr unsigned kResetCycles = 2;      // cycles after rst_ni rises before the logic leaves reset
constexpr uint64_t kAdmissionSlack = 64;  // cycles from a reference's window coverage to its admission
constexpr int64_t kOffsetLimit = 2457600;
constexpr double kRate10MHz = 10.0 / 96.0;

inline std::string hex(uint64_t value) { return tx::hex(value); }
inline int64_t tdiff(uint64_t a, uint64_t b) { return sgt_model::decision_time_diff(a, b); }
using sgt_tb::Condition;
using sgt_tb::draw;

// SETTINGS

struct Settings : sgt_tb::CoreSettings {
  uint8_t tx_source_id = 0;

  explicit Settings(int count = kCentralSources) : CoreSettings(count) {}
};

Settings random_settings(std::mt19937_64& rng, int sources, bool skew);

// RUN

struct Run {
  Settings settings;
  uint64_t preset = 0;
  uint64_t start_cycle = 0;  // first cycle with now equal to the preset
  DecisionModel decision;
  std::array<std::vector<record::Prim>, kMaxSources> committed;
  std::vector<uint64_t> covered_cycle;  // per reference, the cycle every window was covered
  uint64_t cycle_of(uint64_t slot) const { return start_cycle + ((slot - preset) & kCoarseMask); }
};

using sgt_tb::ApbPins;
using sgt_tb::ApbResult;

class Failure {};
class Chain;

// One build: reset, run start, APB port, input links and the models of its front end and decision path.
class Side {
 public:
  Side(Chain& chain, const std::string& name, int sources, ApbPins pins);

  std::string name;
  int sources;
  Settings settings;
  std::vector<Run> runs;
  std::vector<std::unique_ptr<LinkPhy>> phy;
  std::vector<uint64_t> phy_now;
  std::vector<bool> phy_active;
  std::vector<std::deque<PhyWord>> script;  // directed words, sent ahead of the source's traffic
  std::vector<std::unique_ptr<FrontendModel>> front;
  uint64_t now = 0;
  bool now_known = false;
  bool ignore_link_errors = false;  // a test that injects errors judges them itself

  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0, uint32_t strobe = 0xF);
  uint32_t read(uint32_t addr);
  uint32_t read_quiet(uint32_t addr) { return apb(false, addr).data; }
  void write(uint32_t addr, uint32_t data);
  void configure(const Settings& next);
  void reset();
  void run_start(uint64_t preset);
  void start_sources();
  void set_rate(double rate);
  bool in_reset() const { return rst_low_ || reset_tail_ > 0; }
  Run& run() { return runs.back(); }

  // Counter checks against the front end models of the last run
  void check_source_counters();
  std::string outcome_summary();

  // Cycle hooks of the chain
  void begin_cycle(uint64_t cycle, std::vector<PhyWord>* words, bool* pulse, bool* masked);
  void drive_apb();
  void sample_apb();
  void update_models(uint64_t cycle, const std::vector<PhyWord>& words, bool run_start_model);
  void end_cycle();
  bool run_start_model(uint64_t cycle) const { return !runs.empty() && runs.back().start_cycle == cycle + 1; }
  bool reset_pin() const { return !rst_low_; }

 private:
  Chain& chain_;
  ApbPins pins_;
  sgt_tb::ApbMaster apb_port_;
  // Each build is held in reset from the first cycle, so that its reset is an edge before the first
  // clock edge even while the other build's reset sequence runs first.
  bool rst_low_ = true;
  unsigned reset_tail_ = 0;
  bool start_pulse_ = false;
  uint64_t run_start_cycle_ = 0;
  uint64_t pending_preset_ = 0;
};

struct StrobeSeen {
  uint64_t cycle;
  uint64_t now;
};

// BENCH

class Chain {
 public:
  Chain(VerilatedContext* context, const std::string& name, uint64_t seed);
  ~Chain() { top->final(); }

  std::unique_ptr<Vtb> top;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  uint64_t watchdog = 2000000;
  std::string stimulus;

  Side local;
  Side central;

  // Link between the builds
  int chain_source = 0;
  bool connect_wanted = false;
  bool connected = false;
  uint64_t connect_cycle = 0;
  tx::TxMonitor monitor;
  bool monitor_armed = false;
  unsigned queue_depth = 64;

  // Central outputs
  double ready_probability = 1.0;
  std::vector<StrobeSeen> strobes;
  std::vector<std::vector<uint64_t>> records;

  [[noreturn]] void fail(const std::string& what, const std::string& expected, const std::string& observed);
  void pass();
  void figure(const std::string& what, double value, const std::string& target);

  void step();
  void run(uint64_t cycles);
  // Heartbeat spacing is checked from the cycle after a restart of the Local's outbound link.
  void arm_monitor(uint64_t first_cycle);
  void set_tx_source_id(uint8_t id);

  // Checks
  struct LocalResult {
    uint64_t candidates = 0;
    uint64_t sent = 0;
    uint64_t full = 0;
    uint64_t worst_lag = 0;  // cycles from a heartbeat to its watermark
    uint64_t fewest_queued = UINT64_MAX;
    uint64_t heartbeats_over_pipeline = 0;  // heartbeats sent while a later-sent candidate was just covered
  };
  LocalResult check_local(bool allow_full);
  void check_local_unmapped_counters();
  void check_central();

 private:
  std::string name_;
  sgt_tb::StreamMonitor stream_;
  bool local_was_reset_ = false;
  void sample_central(bool in_reset);
  void sample_tx();
};

// Both builds reset and configured, the Central's run started, then the Local's, and the link connected
// at the first frame boundary.
struct ChainOptions {
  uint64_t cycles = 60000;
  double local_rate = kRate10MHz;
  double central_rate = kRate10MHz;
  unsigned local_arrival_max = 0;
  bool local_skew = true;
  uint32_t central_latency = 2000;
  std::function<void(Settings&)> tweak_local;
  std::function<void(Settings&)> tweak_central;
};
void chain_start(Chain& chain, const ChainOptions& options);
// Primitives stop; heartbeats go on until the Local's queue and the Central's slots are through.
void chain_drain(Chain& chain);

using TestFn = std::function<void(Chain&)>;
std::map<std::string, TestFn>& test_registry();
struct TestRegistrar {
  TestRegistrar(std::initializer_list<std::pair<const char*, TestFn>> tests) {
    for (const auto& test : tests) test_registry()[test.first] = test.second;
  }
};

}  // namespace sgt_chain
