// Verilator bench of sgt_central checked end to end against the link, decision, scheduler and record models.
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
#include <random>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb.h"
#include "decision_model.h"
#include "frontend_model.h"
#include "link_phy.h"
#include "record_model.h"
#include "sched_model.h"
#include "sgt_regs.h"
#include "verilated.h"

using sgt_model::DecisionModel;
using sgt_model::DecisionOutcome;
using sgt_model::DecisionPrim;
using sgt_model::DecisionResult;
using sgt_model::DecisionSettings;
using sgt_model::front::FrontConfig;
using sgt_model::front::FrontendModel;
using sgt_model::front::FrontInputs;
using sgt_model::front::LinkErr;
using sgt_model::front::LinkPhy;
using sgt_model::front::PhyConfig;
using sgt_model::front::PhyPrim;
using sgt_model::front::PhyWord;
namespace sched = sgt_model::sched;
namespace record = sgt_model::record;

namespace {

constexpr int kSources = 16;
constexpr int kConditions = 16;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr uint64_t kCoarseMask = (uint64_t{1} << 40) - 1;
constexpr uint64_t kFine = 256;
constexpr unsigned kResetCycles = 2;       // cycles after rst_ni rises before the logic leaves reset
constexpr uint64_t kBoundarySlack = 4;     // cycles a loss may sit on either side of a record boundary
constexpr uint32_t kMarkTolerance = 48;    // beats the design's unsent count may differ from the port's
constexpr uint64_t kLogTolerance = 2;      // records the design's release log count may differ from the port's
constexpr int64_t kSkewLimit = 1228800;    // 50 us in fine steps
constexpr unsigned kArrivalLimit = 4800;   // 50 us in cycles
constexpr double kRate10MHz = 10.0 / 96.0;
constexpr uint64_t kAdmissionSlack = 64;  // cycles from a reference's window coverage to its admission
constexpr uint64_t kReturnSlack = 8;      // cycles from a record's last beat to the return of its space
constexpr uint64_t kDropSlack = 16;       // cycles from a dropped release to the output stage seeing it
constexpr uint64_t kSkipCycles = 4;       // cycles the output stage may take to skip one dropped record
constexpr uint64_t kReleaseLead = 4;      // cycles the design may count a release before its strobe
constexpr uint64_t kSendLag = 8;          // cycles the design may count a sent beat after its handshake

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

int64_t tdiff(uint64_t a, uint64_t b) { return sgt_model::decision_time_diff(a, b); }

// SCRIPTED SOURCE

// Sends given primitives as soon as their coarse time is reached, one frame per batch, with heartbeats.
class ScriptSource {
 public:
  ScriptSource(uint8_t source_id, int64_t offset) : source_id_(source_id), offset_(offset) {}

  void add(uint64_t time, uint16_t payload) { queue_.push_back({time & kTimeMask, payload}); }
  void start_now() { idle_ = 16; }
  size_t queued() const { return queue_.size(); }

  PhyWord tick(uint64_t now) {
    PhyWord word;
    if (words_.empty()) {
      std::vector<PhyPrim> prims;
      while (!queue_.empty() && prims.size() < 14 && (queue_.front().time >> 8) <= now) {
        prims.push_back(queue_.front());
        queue_.pop_front();
      }
      if (prims.empty() && idle_ < 16) {
        ++idle_;
        return word;
      }
      // every later primitive is at or after the next queued one and after this cycle
      uint64_t watermark = ((now + 1) << 8) & kTimeMask;
      if (!queue_.empty() && tdiff(queue_.front().time, watermark) < 0) watermark = queue_.front().time;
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
  std::deque<PhyPrim> queue_;
  std::deque<PhyWord> words_;
};

// SETTINGS

struct Condition {
  bool enable = false;
  uint32_t prescale = 1;
  std::array<uint32_t, 4> code{};
};

struct Settings {
  uint64_t preset = 0;
  int ref_source = 0;
  uint32_t arrival_window = 16384;
  uint32_t link_timeout = 4096;
  uint32_t latency = 192;
  uint32_t spacing = 8;
  uint32_t mark_high = 6144;
  uint32_t mark_low = 4096;
  std::array<int64_t, kSources> offset{};
  std::array<bool, kSources> enable{};
  std::array<uint32_t, kSources> mult{};
  std::array<uint32_t, kSources> half_width{};
  std::array<uint16_t, kSources> thresh0{};
  std::array<uint16_t, kSources> thresh1{};
  std::array<uint32_t, kSources> late_timeout{};
  std::array<Condition, kConditions> cond{};

  Settings() {
    enable.fill(false);
    mult.fill(1);
    late_timeout.fill(4096);
  }

  void set_code(int c, unsigned flag, unsigned code) {
    cond[c].code[flag / 16] &= ~(3u << (2 * (flag % 16)));
    cond[c].code[flag / 16] |= (code & 3u) << (2 * (flag % 16));
  }

  DecisionSettings decision() const {
    DecisionSettings d;
    d.num_sources = kSources;
    d.ref_source = ref_source;
    d.enable = 0;
    for (int s = 0; s < kSources; ++s) {
      if (enable[s]) d.enable |= 1u << s;
      d.half_width[s] = half_width[s];
      d.mult[s] = mult[s];
      d.thresh0[s] = thresh0[s];
      d.thresh1[s] = thresh1[s];
      d.late_timeout[s] = late_timeout[s];
    }
    d.arrival_window = arrival_window;
    d.trigger_enable = true;
    d.cond_enable = 0;
    for (int c = 0; c < kConditions; ++c) {
      if (cond[c].enable) d.cond_enable |= 1u << c;
      d.prescale[c] = cond[c].prescale;
      d.codes[c][0] = uint64_t{cond[c].code[0]} | (uint64_t{cond[c].code[1]} << 32);
      d.codes[c][1] = uint64_t{cond[c].code[2]} | (uint64_t{cond[c].code[3]} << 32);
    }
    return d;
  }
};

// RUN MODEL

struct Loss {
  uint64_t low;   // earliest cycle of the loss
  uint64_t high;  // latest cycle of the loss
  int cause;
};

struct Run {
  Settings settings;
  uint64_t preset = 0;
  uint64_t start_cycle = 0;  // first cycle with now equal to the preset
  uint64_t end_cycle = ~0ULL;  // cycle of the run start that ended it
  DecisionModel decision;
  std::array<std::vector<record::Prim>, kSources> committed;
  std::vector<uint64_t> horizon_cycle;  // per reference, the cycle every window was covered
  std::vector<std::pair<uint64_t, uint32_t>> latency_from;  // reference time from which L applies
  std::vector<std::pair<uint64_t, bool>> inhibit_from;      // reference time from which CONTROL inhibits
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

struct StrobeSeen {
  uint64_t cycle;
  uint64_t now;
  size_t run;
};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
};

class Failure {};

// BENCH

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& name, uint64_t seed) : name_(name), rng(seed) {
    top = std::make_unique<Vtb>(context);
    top->clk_i = 0;
    top->rst_ni = 1;
    top->m_axis_tready_i = 1;
    top->eval();
    for (int s = 0; s < kSources; ++s) {
      FrontConfig config;
      config.source_id = static_cast<uint8_t>(s);
      config.capacity = 1u << 30;
      front_.push_back(std::make_unique<FrontendModel>(config));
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
    std::printf("FAIL %s at cycle %" PRIu64 "\n  stimulus: %s\n  expected: %s\n  observed: %s\n", name_.c_str(),
                cycle, stimulus.c_str(), expected.c_str(), observed.c_str());
    std::fflush(stdout);
    throw Failure();
  }
  void pass() {
    std::printf("PASS %s (%" PRIu64 " cycles)\n", name_.c_str(), cycle);
    std::fflush(stdout);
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

  void make_phy(int s, const PhyConfig& config) {
    phy[s] = std::make_unique<LinkPhy>(config, rng());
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

  // SINK
  double ready_probability = 1.0;
  std::vector<std::pair<uint64_t, uint64_t>> stalls;  // cycles [from, to) with TREADY low

  // APB
  struct ApbOp {
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t strobe;
  };

  ApbResult apb(bool write, uint32_t addr, uint32_t data = 0, uint32_t strobe = 0xF) {
    apb_op_ = ApbOp{write, addr, data, strobe};
    apb_state_ = 1;
    uint64_t start = cycle;
    while (apb_state_ != 0) {
      step();
      if (cycle - start > 64) fail("APB " + std::string(write ? "write " : "read ") + hex(addr), "PREADY", "none in 64 cycles");
    }
    return apb_result_;
  }
  // Read for a diagnostic inside a failure report
  uint32_t read_quiet(uint32_t addr) { return apb(false, addr).data; }
  std::string outcome_summary() {
    std::ostringstream text;
    text << "design counters: references " << read_quiet(SGT_REFERENCES) << ", no match " << read_quiet(SGT_NOMATCH)
         << ", prescaled " << read_quiet(SGT_PRESCALED) << ", accepted " << read_quiet(SGT_ACCEPTED);
    for (int k = 0; k < sched::kNumCauses; ++k) {
      uint32_t dead = read_quiet(SGT_DEAD(k));
      if (dead) text << ", dead " << sched::cause_name(k) << " " << dead;
    }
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
    expected_.clear();
    losses_.clear();
    lane_frames_.clear();
    released_beats_ = 0;
    for (int s = 0; s < kSources; ++s) phy_active[s] = false;
    settings = Settings{};  // every register returns to its reset value
    rst_low_ = true;
    for (int i = 0; i < 4; ++i) step();
    rst_low_ = false;
    reset_tail_ = kResetCycles;
    step();
    step();
    now_known = false;
  }

  Settings settings;

  void configure(const Settings& next) {
    settings = next;
    write(SGT_PRESET_LO, static_cast<uint32_t>(settings.preset));
    write(SGT_PRESET_HI, static_cast<uint32_t>(settings.preset >> 32) & 0xFFu);
    write(SGT_REF_SOURCE, static_cast<uint32_t>(settings.ref_source));
    write(SGT_ARRIVAL_WINDOW, settings.arrival_window);
    write(SGT_LINK_TIMEOUT, settings.link_timeout);
    write(SGT_LATENCY, settings.latency);
    write(SGT_SPACING, settings.spacing);
    write(SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(settings.mark_high) | SGT_RECORD_MARKS_LOW(settings.mark_low));
    for (int s = 0; s < kSources; ++s) {
      write(SGT_OFFSET(s), static_cast<uint32_t>(settings.offset[s]) & 0xFFFFFFu);
      write(SGT_SOURCE_CFG(s), (settings.enable[s] ? SGT_SOURCE_CFG_ENABLE : 0u) |
                                   SGT_SOURCE_CFG_MULT(settings.mult[s]) | SGT_SOURCE_CFG_HW(settings.half_width[s]));
      write(SGT_THRESHOLDS(s), settings.thresh0[s] | (uint32_t{settings.thresh1[s]} << 16));
      write(SGT_LATE_TIMEOUT(s), settings.late_timeout[s]);
      FrontConfig config = front_[s]->config();
      config.offset = settings.offset[s];
      config.arrival_window = settings.arrival_window;
      config.link_timeout = settings.link_timeout;
      front_[s]->set_config(config);
    }
    for (int c = 0; c < kConditions; ++c) {
      write(SGT_COND_CFG(c), settings.cond[c].enable ? SGT_COND_CFG_ENABLE : 0u);
      write(SGT_PRESCALE(c), settings.cond[c].prescale);
      for (int k = 0; k < 4; ++k) write(SGT_CODE(c, k), settings.cond[c].code[k]);
    }
    write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  }

  // Run start on run_start_i; link words are held idle from the run start cycle until now equals the preset.
  void run_start(uint64_t preset) {
    if (!runs_.empty()) runs_.back().end_cycle = cycle;
    run_start_cycle_ = cycle;
    pending_preset_ = preset & kCoarseMask;
    start_pulse_ = true;
    step();  // cycle c
    step();  // cycle c + 1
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
      bool busy = top->m_axis_tvalid_o || !beat_buffer_.empty();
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

  // CHECKS
  void check_run(size_t index, bool final, bool expect_no_drops);
  void check_counters(bool expect_flush_zero = true);
  void check_source_counters();
  void check_records();
  uint64_t model_outcome(int kind) const { return outcome_counts_[kind]; }

  std::vector<Run> runs_;
  std::vector<StrobeSeen> strobes_;
  std::vector<std::vector<uint64_t>> records_;
  std::vector<uint64_t> record_end_cycle_;
  std::vector<uint64_t> sent_beats_;  // beats handshaken before each cycle
  std::vector<std::unique_ptr<FrontendModel>> front_;

  // Expected outcome tallies of the last checked run
  std::array<uint64_t, 4> outcome_counts_{};
  std::array<uint64_t, sched::kNumCauses> dead_{};
  std::array<std::array<uint64_t, sched::kNumCauses + 3>, kConditions> cond_counts_{};
  uint64_t references_ = 0;
  uint64_t accepted_ = 0;

  // per strobe: expected record, window contents and reference source
  struct Expected {
    record::Fields fields;
    std::array<std::vector<record::Prim>, kSources> in_window;
    int ref_source;
    size_t run;
  };
  std::vector<Expected> expected_;
  std::vector<Loss> losses_;
  uint64_t released_beats_ = 0;
  uint64_t most_outstanding_at_strobe_ = 0;
  uint64_t full_either_ = 0;  // admissions the record space bounds left open, decided by the strobe
  uint64_t fewest_outstanding_at_log_drop_ = ~0ULL;

  // Strobes before the cycle whose records have not yet ended on the stream
  uint64_t outstanding_records(uint64_t at) const {
    uint64_t strobes = 0;
    for (const StrobeSeen& strobe : strobes_) strobes += strobe.cycle < at;
    uint64_t ended = static_cast<uint64_t>(std::lower_bound(record_end_cycle_.begin(), record_end_cycle_.end(), at) -
                                           record_end_cycle_.begin());
    return strobes - ended;
  }
  uint64_t worst_coverage_ = 0;  // largest model delay from a reference's coarse time to its window coverage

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
  ApbOp apb_op_{};
  int apb_state_ = 0;  // 0 idle, 1 setup, 2 access
  ApbResult apb_result_;

  bool rst_low_ = false;
  unsigned reset_tail_ = 0;
  bool start_pulse_ = false;
  uint64_t run_start_cycle_ = 0;
  uint64_t pending_preset_ = 0;

  // monitors
  bool last_valid_ = false;
  bool last_ready_ = false;
  uint64_t last_data_ = 0;
  bool last_last_ = false;
  std::vector<uint64_t> beat_buffer_;
  uint64_t beats_total_ = 0;
  int lane_frame_cycle_ = -1;
  uint32_t lane_bits_ = 0;
  std::vector<uint32_t> lane_frames_;

  void sample_outputs(bool in_reset);
  void update_models(const std::array<PhyWord, kSources>& words, bool run_start_model);
  void track_horizon();

 public:
  const std::vector<uint32_t>& lane_frames() const { return lane_frames_; }
};

void Bench::step() {
  if (cycle >= watchdog)
    fail(stimulus, "test end within " + std::to_string(watchdog) + " cycles", "watchdog expired");
  const bool in_reset = rst_low_ || reset_tail_ > 0;

  // Run start timing: run_start_i in cycle c, now equals the preset in c + 2
  const bool pulse = start_pulse_;
  start_pulse_ = false;
  const bool masked = !in_reset && cycle >= run_start_cycle_ && cycle < run_start_cycle_ + 2 && !runs_.empty() &&
                      runs_.back().start_cycle > cycle;
  if (pulse) {
    Run next;
    next.settings = settings;
    next.preset = pending_preset_;
    next.start_cycle = cycle + 2;
    next.decision.configure(settings.decision());
    next.latency_from.push_back({0, settings.latency});
    runs_.push_back(std::move(next));
  }
  bool run_start_model = !runs_.empty() && runs_.back().start_cycle == cycle + 1;
  bool masked_now = pulse || masked || run_start_model;
  if (!runs_.empty() && runs_.back().start_cycle == cycle) {
    now = runs_.back().preset;
    now_known = true;
    runs_.back().decision.run_start(now, cycle);
  }

  // Link words
  std::array<PhyWord, kSources> words{};
  for (int s = 0; s < kSources; ++s) {
    if (!phy_active[s] || in_reset) continue;
    PhyWord word = phy[s] ? phy[s]->tick(phy_now[s]) : script[s]->tick(phy_now[s]);
    phy_now[s] = (phy_now[s] + 1) & kCoarseMask;
    if (!masked_now) words[s] = word;
  }

  // Inputs
  top->clk_i = 0;
  top->rst_ni = rst_low_ ? 0 : 1;
  top->run_start_i = pulse ? 1 : 0;
  uint32_t valid = 0;
  uint32_t ctrl = 0;
  for (int s = 0; s < kSources; ++s) {
    if (words[s].valid) valid |= 1u << s;
    if (words[s].ctrl) ctrl |= 1u << s;
    top->link_data_i[s] = words[s].data;
  }
  top->link_valid_i = static_cast<uint16_t>(valid);
  top->link_ctrl_i = static_cast<uint16_t>(ctrl);
  top->choke_i = 0;
  top->error_i = 0;
  top->spill_start_i = 0;
  top->spill_stop_i = 0;
  top->eb_release_i = 0;
  top->pprot_i = 0;
  top->psel_i = apb_state_ != 0;
  top->penable_i = apb_state_ == 2;
  top->pwrite_i = apb_op_.write;
  top->paddr_i = static_cast<uint16_t>(apb_op_.addr);
  top->pwdata_i = apb_op_.data;
  top->pstrb_i = apb_op_.strobe;
  bool ready = ready_probability >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng) < ready_probability;
  for (const auto& stall : stalls)
    if (cycle >= stall.first && cycle < stall.second) ready = false;
  top->m_axis_tready_i = ready;
  top->eval();

  sample_outputs(in_reset);
  if (!in_reset) update_models(words, run_start_model);

  top->clk_i = 1;
  top->eval();

  if (apb_state_ == 1)
    apb_state_ = 2;
  else if (apb_state_ == 3)
    apb_state_ = 0;
  if (!rst_low_ && reset_tail_ > 0) --reset_tail_;
  ++cycle;
  now = (now + 1) & kCoarseMask;
}

void Bench::sample_outputs(bool in_reset) {
  const bool ready = top->m_axis_tready_i;
  const bool valid = top->m_axis_tvalid_o;
  const uint64_t data = top->m_axis_tdata_o;
  const bool last = top->m_axis_tlast_o;
  sent_beats_.push_back(beats_total_);

  if (in_reset) {
    // Before the first clock edge the simulator has seen no reset edge when the synchronizer's random
    // initial value was already low, so the level of the outputs is only checked from cycle 1 on.
    if (cycle > 0 &&
        (top->pready_o || top->pslverr_o || valid || top->strobe_o || top->lane_o || top->calib_pulse_o))
      fail(stimulus + ", reset", "PREADY, PSLVERR, TVALID, strobe, lanes and calibration pulse low in reset",
           std::string("pready ") + std::to_string(top->pready_o) + " pslverr " + std::to_string(top->pslverr_o) +
               " tvalid " + std::to_string(valid) + " strobe " + std::to_string(top->strobe_o) + " lanes " +
               std::to_string(top->lane_o));
    last_valid_ = false;
    beat_buffer_.clear();
    lane_frame_cycle_ = -1;
    if (apb_state_ != 0) apb_state_ = 1;
    return;
  }

  // APB completion
  if (apb_state_ == 2 && top->pready_o) {
    apb_result_.data = top->prdata_o;
    apb_result_.error = top->pslverr_o;
    apb_state_ = 3;
  }

  // Stream
  if (last_valid_ && !last_ready_) {
    if (!valid || data != last_data_ || last != last_last_)
      fail(stimulus + ", TREADY low", "TVALID, TDATA and TLAST held", "beat changed while stalled: " + hex(data));
  }
  if (valid && ready) {
    beat_buffer_.push_back(data);
    ++beats_total_;
    if (last) {
      records_.push_back(beat_buffer_);
      record_end_cycle_.push_back(cycle);
      beat_buffer_.clear();
    }
  }
  last_valid_ = valid;
  last_ready_ = ready;
  last_data_ = data;
  last_last_ = last;

  // Strobe and lanes
  if (top->calib_pulse_o) fail(stimulus, "no calibration pulse in this build", "calib_pulse_o high");
  if (top->strobe_o) {
    if (!now_known || runs_.empty()) fail(stimulus, "no strobe before a run start", "strobe");
    if (lane_frame_cycle_ >= 0) fail(stimulus, "strobes at least SPACING apart", "strobe inside a lane frame");
    size_t run = runs_.size() - 1;
    if (run > 0 && cycle < runs_[run].start_cycle) {
      fail(stimulus, "no strobe in the two cycles of a run start (no slot pending there)", "strobe");
    }
    strobes_.push_back({cycle, now, run});
    lane_frame_cycle_ = 0;
    lane_bits_ = 0;
  }
  const unsigned lanes = top->lane_o & 0xFu;
  if (lane_frame_cycle_ >= 0) {
    lane_bits_ |= lanes << (4 * lane_frame_cycle_);
    if (++lane_frame_cycle_ == static_cast<int>(sched::kFrameCycles)) {
      lane_frames_.push_back(lane_bits_);
      lane_frame_cycle_ = -1;
    }
  } else if (lanes != 0) {
    fail(stimulus, "idle lanes 0 outside a frame", "lanes " + hex(lanes));
  }
}

void Bench::update_models(const std::array<PhyWord, kSources>& words, bool run_start_model) {
  if (runs_.empty()) return;
  Run& current = runs_.back();
  const bool started = cycle >= current.start_cycle;
  for (int s = 0; s < kSources; ++s) {
    FrontendModel& model = *front_[s];
    FrontInputs inputs;
    inputs.run_start = run_start_model;
    inputs.now = now;
    inputs.valid = words[s].valid;
    inputs.ctrl = words[s].ctrl;
    inputs.data = words[s].data;
    inputs.pops = static_cast<unsigned>(model.unpopped().size());
    inputs.hold_valid = false;
    inputs.retire = 0;
    size_t errors_before = model.errors.size();
    size_t commits_before = model.commits.size();
    model.step(cycle, inputs);
    if (!model.ambiguities.empty())
      fail(stimulus + ", source " + std::to_string(s), "a stimulus with one expected result",
           "ambiguous: " + model.ambiguities.front());
    if (!started) continue;
    for (size_t e = errors_before; e < model.errors.size(); ++e) {
      LinkErr code = model.errors[e].code;
      if (code == LinkErr::Down)
        current.decision.link_down(s, now, cycle);
      else if (code != LinkErr::Sequence)
        current.decision.abort(s, now, cycle);
    }
    for (size_t k = commits_before; k < model.commits.size(); ++k) {
      const auto& event = model.commits[k];
      std::vector<DecisionPrim> prims;
      const auto& queue = model.unpopped();
      for (size_t i = queue.size() - event.prims; i < queue.size(); ++i) {
        prims.push_back({queue[i].time, queue[i].payload});
        current.committed[s].push_back({queue[i].time, queue[i].payload});
      }
      current.decision.commit(s, prims, event.watermark, event.seq_gap, now, cycle);
    }
  }
  if (started) {
    current.decision.tick(now, cycle);
    track_horizon();
  }
}

void Bench::track_horizon() {
  Run& current = runs_.back();
  const int ref = current.settings.ref_source;
  const auto& refs = current.committed[ref];
  while (current.horizon_cycle.size() < refs.size()) {
    uint64_t t = refs[current.horizon_cycle.size()].time;
    bool covered = true;
    for (int s = 0; s < kSources && covered; ++s) {
      if (!current.settings.enable[s] || current.decision.is_late(s)) continue;
      uint64_t edge = sgt_model::decision_time_add(t, current.settings.half_width[s]);
      covered = tdiff(current.decision.watermark(s), edge) > 0;
    }
    if (!covered) break;
    current.horizon_cycle.push_back(cycle);
  }
}

// EXPECTED RESULTS OF ONE RUN

void Bench::check_run(size_t index, bool final, bool expect_no_drops) {
  Run& run = runs_[index];
  const Settings& set = run.settings;
  const int ref = set.ref_source;
  std::vector<DecisionResult> results = run.decision.decide(nullptr);
  sched::Timeline timeline;
  timeline.configure(set.spacing);
  timeline.run_start();

  std::vector<StrobeSeen> strobes;
  for (const StrobeSeen& strobe : strobes_)
    if (strobe.run == index) strobes.push_back(strobe);
  size_t strobe_index = 0;
  size_t first_strobe_global = 0;
  while (first_strobe_global < strobes_.size() && strobes_[first_strobe_global].run != index) ++first_strobe_global;

  outcome_counts_.fill(0);
  dead_.fill(0);
  for (auto& row : cond_counts_) row.fill(0);
  references_ = 0;
  accepted_ = 0;
  sched::RecordMarks marks(set.mark_high, set.mark_low, kMarkTolerance);
  uint64_t& released_beats = released_beats_;
  std::set<uint64_t> strobe_cycles;
  for (const StrobeSeen& strobe : strobes) strobe_cycles.insert(strobe.cycle);
  uint64_t last_admitted_slot = 0;
  sched::RecordSpace space;
  uint64_t most_outstanding_in_run = 0;
  for (const StrobeSeen& strobe : strobes)
    most_outstanding_in_run = std::max(most_outstanding_in_run, outstanding_records(strobe.cycle));

  for (size_t i = 0; i < results.size(); ++i) {
    const DecisionResult& result = results[i];
    const uint64_t t = result.ref_time;
    const uint32_t latency = run.latency_for(t);
    const uint64_t slot = sched::slot_of(t, latency);
    const uint64_t slot_cycle = run.cycle_of(slot);
    const bool decided = i < run.horizon_cycle.size();
    if (!final) {
      // Only references whose slot passed before the run ended are judged
      if (slot_cycle >= run.end_cycle) break;
    } else if (!decided) {
      fail(stimulus, "every reference covered by the horizon after drain",
           "reference " + hex(t) + " never covered in the model");
    }
    ++references_;
    if (decided) worst_coverage_ = std::max(worst_coverage_, run.horizon_cycle[i] - run.cycle_of(t >> 8));
    int cause = -1;
    bool strobe = false;
    bool admitted = false;
    if (result.outcome == DecisionOutcome::kNoMatch) {
      outcome_counts_[0]++;
    } else if (result.outcome == DecisionOutcome::kPrescaled) {
      outcome_counts_[1]++;
    } else if (run.inhibited(t)) {
      cause = sched::kInhibit;
      dead_[cause]++;
    } else {
      const bool had_last = timeline.have_last();
      const uint64_t previous_last = timeline.last_slot();
      sched::Admission admission = timeline.admit(t, latency);

      // Record space: the admission cycle lies between the window coverage and the slot less the late guard
      uint32_t beats = record::kHeaderBeats;
      for (int s = 0; s < kSources; ++s)
        if (set.enable[s] && !((result.late >> s) & 1u)) beats += result.range_count[s];
      const uint64_t admit_low = decided ? run.horizon_cycle[i] : slot_cycle;
      const uint64_t admit_high = std::min(admit_low + kAdmissionSlack, slot_cycle - sched::kLateGuard - 1);
      if (admission.admitted) {
        const sched::RecordSpace::Answer answer = space.check(beats, admit_low, admit_high);
        // Evidence at the slot: a strobe whose record carries this reference time
        bool seen = false;
        if (strobe_index < strobes.size() && strobes[strobe_index].cycle == slot_cycle) {
          const size_t global = first_strobe_global + strobe_index;
          seen = global >= records_.size() || records_[global].size() < 2 ||
                 (records_[global][1] & kTimeMask) == t;
        }
        bool full = answer == sched::RecordSpace::kFull;
        if (answer == sched::RecordSpace::kFull && seen)
          fail(stimulus + ", reference " + hex(t) + " (" + std::to_string(beats) + " beats, admission between cycles " +
                   std::to_string(admit_low) + " and " + std::to_string(admit_high) + ")",
               "death with cause full (record beats held at least " + std::to_string(space.held_lower(admit_high)) +
                   " of " + std::to_string(sched::kRecordRingBeats) + ")",
               "strobe at now " + hex(slot) + " with its record");
        if (answer == sched::RecordSpace::kEither && !seen) {
          // Either full at admission or dropped at release; a drop needs the marks or a full release log
          const bool log_possible = outstanding_records(slot_cycle) + kLogTolerance > most_outstanding_in_run;
          if (choke_possible(slot_cycle, set) || log_possible)
            fail(stimulus + ", reference " + hex(t) + " (" + std::to_string(beats) +
                     " beats, admission between cycles " + std::to_string(admit_low) + " and " +
                     std::to_string(admit_high) + ", record beats held " +
                     std::to_string(space.held_lower(admit_high)) + " to " +
                     std::to_string(space.held_upper(admit_low)) + ")",
                 "a stimulus that tells a full record buffer from a release drop", "no strobe at now " + hex(slot));
          full = true;
        }
        if (answer == sched::RecordSpace::kEither) ++full_either_;
        if (full) {
          timeline.restore(had_last, previous_last);
          admission.admitted = false;
          admission.cause = sched::kFull;
        }
      }
      if (admission.admitted) {
        last_admitted_slot = admission.slot;
        space.admit(beats, slot_cycle);
        admitted = true;
      }
      if (!admission.admitted) {
        cause = admission.cause;
        losses_.push_back({run.horizon_cycle[i], slot_cycle - sched::kLateGuard - 1, cause});
      } else {
        // Release at the slot
        uint64_t sent = slot_cycle < sent_beats_.size() ? sent_beats_[slot_cycle] : beats_total_;
        marks.update(static_cast<int64_t>(released_beats) - static_cast<int64_t>(sent));
        while (strobe_index < strobes.size() && strobes[strobe_index].cycle < slot_cycle) {
          fail(stimulus, "strobe only at a reserved slot",
               "strobe at now " + hex(strobes[strobe_index].now) + " where the model has no reservation (next slot " +
                   hex(slot) + " for reference " + hex(t) + "; last admitted slot before it " +
                   hex(last_admitted_slot) + "; " + outcome_summary() + ")");
        }
        const uint64_t outstanding = outstanding_records(slot_cycle);
        if (strobe_index < strobes.size() && strobes[strobe_index].cycle == slot_cycle) {
          most_outstanding_at_strobe_ = std::max(most_outstanding_at_strobe_, outstanding);
          if (marks.certain())
            fail(stimulus, "release at " + hex(slot) + " dropped with cause backpressure (unsent beats above the high mark)",
                 "strobe");
          strobe = true;
          ++strobe_index;
        } else {
          // A drop below the beat marks is left to a full release log, whose depth the interface does not give
          if (!expect_no_drops && !marks.possible())
            fewest_outstanding_at_log_drop_ = std::min(fewest_outstanding_at_log_drop_, outstanding);
          if (expect_no_drops)
            fail(stimulus + ", reference " + hex(t) + " (covered by every watermark " +
                     std::to_string(static_cast<int64_t>(run.horizon_cycle[i] - run.cycle_of(t >> 8))) +
                     " cycles after its coarse time), L " + std::to_string(latency) + ", dead late counter " +
                     std::to_string(read_quiet(SGT_DEAD(sched::kLate))) + ", released records not yet sent " +
                     std::to_string(outstanding) + "; " + outcome_summary(),
                 "strobe at now " + hex(slot) + " (cycle " + std::to_string(slot_cycle) + ")",
                 strobe_index < strobes.size() ? "next strobe at now " + hex(strobes[strobe_index].now)
                                               : std::string("no strobe"));
          cause = sched::kBackpressure;
          losses_.push_back({slot_cycle, slot_cycle, cause});
        }
      }
      if (strobe) {
        outcome_counts_[2]++;
        ++accepted_;
        // Expected record
        Expected expected;
        expected.ref_source = ref;
        expected.run = index;
        record::Fields& fields = expected.fields;
        fields.event = static_cast<uint32_t>(strobe_index - 1);
        fields.type = sched::kTypePhysics;
        fields.ref_time = t;
        fields.truncated = result.truncated;
        fields.matched = result.matched;
        fields.accepted = result.accepted;
        fields.late = result.late;
        fields.incomplete = result.incomplete;
        for (int s = 0; s < kSources; ++s) {
          if (!set.enable[s] || ((result.late >> s) & 1u)) continue;
          expected.in_window[s] = record::window(run.committed[s], t, set.half_width[s]);
          std::vector<record::Prim> list = expected.in_window[s];
          if (list.size() > record::kWindowDepth) list.resize(record::kWindowDepth);
          fields.prims[s] = list;
          fields.counts[s] = static_cast<uint8_t>(list.size());
          if (fields.counts[s] != result.range_count[s])
            fail("model", "decision and record windows agree", "source " + std::to_string(s));
        }
        released_beats += fields.beats();
        marks.update(static_cast<int64_t>(released_beats) - static_cast<int64_t>(sent_beats_[std::min(slot_cycle + 1, sent_beats_.size() - 1)]));
        expected_.push_back(expected);
        if (fields.beats() != beats) fail("model", "record size at admission and release agree", std::to_string(beats));
      } else if (cause >= 0) {
        dead_[cause]++;
      }

      // Return of the record space, sent or skipped in slot order
      if (admitted && strobe) {
        const size_t global = first_strobe_global + strobe_index - 1;
        if (global < record_end_cycle_.size())
          space.set_return(record_end_cycle_[global], record_end_cycle_[global] + kReturnSlack, 0);
        else
          space.set_return(~0ULL, ~0ULL, 0);
      } else if (admitted) {
        space.set_return(slot_cycle, slot_cycle + kDropSlack, kSkipCycles);
      }
    }
    for (int c = 0; c < kConditions; ++c) {
      if (!((result.matched >> c) & 1u)) continue;
      cond_counts_[c][0]++;
      if (!((result.accepted >> c) & 1u))
        cond_counts_[c][1]++;
      else if (strobe)
        cond_counts_[c][2]++;
      else
        cond_counts_[c][3 + cause]++;
    }
  }
  if (fewest_outstanding_at_log_drop_ != ~0ULL && most_outstanding_at_strobe_ >= fewest_outstanding_at_log_drop_ + kLogTolerance)
    fail(stimulus, "one release log depth: drops below the beat marks only with more released records unsent than at any strobe",
         "a drop with " + std::to_string(fewest_outstanding_at_log_drop_) + " records unsent and a strobe with " +
             std::to_string(most_outstanding_at_strobe_));
  if (strobe_index < strobes.size())
    fail(stimulus, "strobes only at reserved slots",
         std::to_string(strobes.size() - strobe_index) + " strobes beyond the model's reservations, first at now " +
             hex(strobes[strobe_index].now));
  std::printf("run %zu: %" PRIu64 " references, %" PRIu64 " no match, %" PRIu64 " prescaled, %" PRIu64
              " strobes, dead spacing %" PRIu64 ", dead backpressure %" PRIu64 ", records so far %zu\n",
              index, references_, outcome_counts_[0], outcome_counts_[1], accepted_, dead_[sched::kSpacing],
              dead_[sched::kBackpressure], records_.size());
  if (std::getenv("TB_DEBUG"))
    for (int s = 0; s < kSources; ++s)
      std::printf("source %d commits %zu errors %zu prims %zu\n", s, front_[s]->commits.size(), front_[s]->errors.size(),
                  run.committed[s].size());
  for (int s = 0; s < kSources; ++s)
    if (run.decision.is_late(s) && set.enable[s])
      fail(stimulus, "no late source in the model",
           "source " + std::to_string(s) + " late in the model from cycle " +
               std::to_string(run.decision.late_episodes(s).front().declared_cycle) + ", watermark " +
               hex(run.decision.late_episodes(s).front().watermark) + ", run start cycle " +
               std::to_string(run.start_cycle));
}

// Lanes and records against the expected list
void Bench::check_records() {
  const auto& frames = lane_frames_;
  for (size_t k = 0; k < strobes_.size() && k < frames.size(); ++k) {
    unsigned type = 0;
    uint32_t event = 0;
    bool good = sched::lane_decode(frames[k], &type, &event);
    if (k >= expected_.size()) break;
    uint32_t want = sched::lane_frame(expected_[k].fields.type, expected_[k].fields.event);
    if (frames[k] != want || !good)
      fail(stimulus + ", strobe at now " + hex(strobes_[k].now),
           "lane frame " + hex(want) + " (type " + std::to_string(expected_[k].fields.type) + ", event " +
               std::to_string(expected_[k].fields.event) + ")",
           "lane frame " + hex(frames[k]) + " (type " + std::to_string(type) + ", event " + std::to_string(event) +
               (good ? "" : ", bad start bit or parity") + ")");
  }
  if (records_.size() != strobes_.size())
    fail(stimulus, std::to_string(strobes_.size()) + " records, one per strobe",
         std::to_string(records_.size()) + " records");
  if (expected_.size() != strobes_.size())
    fail(stimulus, std::to_string(expected_.size()) + " strobes from the model",
         std::to_string(strobes_.size()) + " strobes");

  // Losses of each run, counted into the records of that run
  for (size_t k = 0; k < records_.size(); ++k) {
    record::Fields observed;
    std::string error = record::parse(records_[k], &observed);
    if (!error.empty()) fail(stimulus + ", record " + std::to_string(k), "a well-formed record", error);
    const Expected& expected = expected_[k];
    std::string diff = record::compare(expected.fields, expected.in_window, expected.ref_source, observed);
    if (!diff.empty())
      fail(stimulus + ", record " + std::to_string(k) + " of the strobe at now " + hex(strobes_[k].now),
           record::describe(expected.fields), diff + " (" + record::describe(observed) + ")");
  }

  // Lost counts, cumulative within each run, with boundaries known to the strobe cycle
  std::vector<record::Fields> parsed(records_.size());
  for (size_t k = 0; k < records_.size(); ++k) record::parse(records_[k], &parsed[k]);
  for (size_t r = 0; r < runs_.size(); ++r) {
    std::vector<size_t> list;
    for (size_t k = 0; k < strobes_.size(); ++k)
      if (strobes_[k].run == r) list.push_back(k);
    if (list.empty()) continue;
    // the first record of a later run may carry losses of the run before; it is the base
    size_t base = r == 0 ? 0 : 1;
    uint64_t base_cycle = r == 0 ? runs_[r].start_cycle : strobes_[list[0]].cycle;
    uint64_t total = 0;
    uint64_t previous_cycle = base_cycle;
    for (size_t j = base; j < list.size(); ++j) {
      const size_t k = list[j];
      const uint64_t at = strobes_[k].cycle;
      total += parsed[k].lost_count;
      uint64_t certain = 0;
      uint64_t possible = 0;
      uint16_t causes_possible = 0;
      uint16_t causes_certain = 0;
      for (const Loss& loss : losses_) {
        if (loss.low < runs_[r].start_cycle || loss.low >= runs_[r].end_cycle) continue;
        bool after_base = r == 0 || loss.low > base_cycle + kBoundarySlack;
        if (after_base && loss.high + kBoundarySlack < at) ++certain;
        bool maybe_after_base = r == 0 || loss.high + kBoundarySlack >= base_cycle;
        if (maybe_after_base && loss.low <= at + kBoundarySlack) ++possible;
        if (loss.high + kBoundarySlack >= previous_cycle && loss.low <= at + kBoundarySlack)
          causes_possible |= static_cast<uint16_t>(1u << loss.cause);
        if (loss.low > previous_cycle + kBoundarySlack && loss.high + kBoundarySlack < at)
          causes_certain |= static_cast<uint16_t>(1u << loss.cause);
      }
      if (j == base && r == 0) {
        // from run start
      }
      if (total < certain || total > possible)
        fail(stimulus + ", record " + std::to_string(k) + " (strobe at now " + hex(strobes_[k].now) + ")",
             "candidates lost since the run start (or first record) between " + std::to_string(certain) + " and " +
                 std::to_string(possible),
             std::to_string(total) + " (this record " + std::to_string(parsed[k].lost_count) + ")");
      const uint16_t causes = parsed[k].lost_causes;
      if ((causes & ~causes_possible) || (causes_certain & ~causes) || ((causes != 0) != (parsed[k].lost_count != 0)))
        fail(stimulus + ", record " + std::to_string(k) + " (strobe at now " + hex(strobes_[k].now) + ")",
             "lost causes within " + hex(causes_possible) + " and holding " + hex(causes_certain) +
                 ", nonzero with a nonzero count",
             "causes " + hex(causes) + ", count " + std::to_string(parsed[k].lost_count));
      previous_cycle = at;
    }
  }
}

void Bench::check_counters(bool expect_flush_zero) {
  (void)expect_flush_zero;
  auto expect = [&](const std::string& what, uint32_t addr, uint64_t want) {
    uint32_t got = read(addr);
    if (got != static_cast<uint32_t>(want))
      fail(stimulus, what + " (" + hex(addr) + ") = " + std::to_string(want), std::to_string(got));
  };
  expect("references", SGT_REFERENCES, references_);
  expect("no match", SGT_NOMATCH, outcome_counts_[0]);
  expect("prescaled", SGT_PRESCALED, outcome_counts_[1]);
  expect("accepted", SGT_ACCEPTED, accepted_);
  for (int k = 0; k < sched::kNumCauses; ++k)
    expect(std::string("dead ") + sched::cause_name(k), SGT_DEAD(k), dead_[k]);
  expect("references skipped", SGT_REF_SKIPPED, 0);
  uint64_t run_strobes = 0;
  for (const StrobeSeen& strobe : strobes_)
    if (strobe.run + 1 == runs_.size()) ++run_strobes;
  expect("strobes", SGT_STROBES, run_strobes);
  uint64_t run_records = 0;
  for (size_t k = 0; k < records_.size(); ++k)
    if (record_end_cycle_[k] >= runs_.back().start_cycle) ++run_records;
  expect("records sent", SGT_RECORDS, run_records);
  for (int c = 0; c < kConditions; ++c) {
    const std::string name = "condition " + std::to_string(c) + " ";
    uint32_t raw = read(SGT_COND_RAW(c));
    uint32_t prescaled = read(SGT_COND_PRESCALED(c));
    uint32_t accepted = read(SGT_COND_ACCEPTED(c));
    uint64_t sum = uint64_t{prescaled} + accepted;
    std::array<uint32_t, sched::kNumCauses> dead{};
    for (int k = 0; k < sched::kNumCauses; ++k) {
      dead[k] = read(SGT_COND_DEAD(c, k));
      sum += dead[k];
    }
    if (sum != raw)
      fail(stimulus, name + "raw = prescaled + accepted + dead",
           "raw " + std::to_string(raw) + ", sum " + std::to_string(sum));
    if (raw != cond_counts_[c][0]) fail(stimulus, name + "raw " + std::to_string(cond_counts_[c][0]), std::to_string(raw));
    if (prescaled != cond_counts_[c][1])
      fail(stimulus, name + "prescaled " + std::to_string(cond_counts_[c][1]), std::to_string(prescaled));
    if (accepted != cond_counts_[c][2])
      fail(stimulus, name + "accepted " + std::to_string(cond_counts_[c][2]), std::to_string(accepted));
    for (int k = 0; k < sched::kNumCauses; ++k)
      if (dead[k] != cond_counts_[c][3 + k])
        fail(stimulus, name + "dead " + sched::cause_name(k) + " " + std::to_string(cond_counts_[c][3 + k]),
             std::to_string(dead[k]));
  }
}

void Bench::check_source_counters() {
  const unsigned order[] = {SGT_SRC_CRC, SGT_SRC_MALFORMED, SGT_SRC_ORDER, SGT_SRC_RANGE,
                            SGT_SRC_OVERFLOW, SGT_SRC_SEQUENCE, SGT_SRC_LINK_DOWN};
  const LinkErr codes[] = {LinkErr::Crc, LinkErr::Malformed, LinkErr::Order, LinkErr::Range,
                           LinkErr::Overflow, LinkErr::Sequence, LinkErr::Down};
  const Run& current = runs_.back();
  for (int s = 0; s < kSources; ++s) {
    const FrontendModel& model = *front_[s];
    uint64_t prims = 0;
    std::array<uint64_t, 7> errors{};
    for (const auto& commit : model.commits)
      if (commit.cycle >= current.start_cycle) prims += commit.prims;
    for (const auto& error : model.errors)
      if (error.cycle >= current.start_cycle) errors[static_cast<unsigned>(error.code)]++;
    auto expect = [&](const std::string& what, uint32_t addr, uint64_t want) {
      uint32_t got = read(addr);
      if (got != static_cast<uint32_t>(want))
        fail(stimulus, "source " + std::to_string(s) + " " + what + " = " + std::to_string(want), std::to_string(got));
    };
    expect("primitives committed", SGT_SRC_COUNTER(s, SGT_SRC_PRIMITIVES), prims);
    for (int k = 0; k < 7; ++k)
      expect(sgt_model::front::link_err_name(codes[k]), SGT_SRC_COUNTER(s, order[k]),
             errors[static_cast<unsigned>(codes[k])]);
    expect("late declarations", SGT_SRC_COUNTER(s, SGT_SRC_LATE), 0);
  }
}

// SETTINGS HELPERS

uint64_t draw(std::mt19937_64& rng, uint64_t bound) { return bound ? rng() % bound : 0; }

// Sixteen enabled sources with random half-widths, thresholds and multiplicities, and conditions that mix
// presence, multiplicity, threshold and veto codes with small prescales.
Settings traffic_settings(std::mt19937_64& rng, uint32_t latency, bool skew, uint32_t late_timeout) {
  Settings set;
  set.preset = (draw(rng, 1u << 20) << 12) | 0x5A0;
  set.ref_source = static_cast<int>(draw(rng, kSources));
  set.latency = latency;
  set.spacing = 8;
  set.link_timeout = 16000;
  for (int s = 0; s < kSources; ++s) {
    set.enable[s] = true;
    set.half_width[s] = 64 + static_cast<uint32_t>(draw(rng, 449));
    set.mult[s] = 1 + static_cast<uint32_t>(draw(rng, 3));
    set.thresh0[s] = static_cast<uint16_t>(draw(rng, 0x8000));
    set.thresh1[s] = static_cast<uint16_t>(0x8000 + draw(rng, 0x8000));
    set.late_timeout[s] = late_timeout;
    set.offset[s] = skew ? static_cast<int64_t>(draw(rng, 2 * kSkewLimit + 1)) - kSkewLimit : 0;
  }
  for (int c = 0; c < 6; ++c) {
    set.cond[c].enable = true;
    set.cond[c].prescale = 1 + static_cast<uint32_t>(draw(rng, 3));
    int first = static_cast<int>(draw(rng, kSources));
    int second = static_cast<int>(draw(rng, kSources));
    set.set_code(c, SGT_FLAG_PRESENCE(first), SGT_CODE_REQUIRE);
    switch (c % 3) {
      case 0: set.set_code(c, SGT_FLAG_THRESH0(second), SGT_CODE_REQUIRE); break;
      case 1: set.set_code(c, SGT_FLAG_THRESH1(second), SGT_CODE_VETO); break;
      default: set.set_code(c, SGT_FLAG_MULT(set.ref_source), SGT_CODE_REQUIRE); break;
    }
  }
  // the reference's own payload keeps a share of references as candidates
  set.cond[6].enable = true;
  set.cond[6].prescale = 2;
  set.set_code(6, SGT_FLAG_THRESH0(set.ref_source), SGT_CODE_REQUIRE);
  set.cond[7].enable = true;
  set.cond[7].prescale = 0;  // acts as 1
  set.set_code(7, SGT_FLAG_THRESH1(set.ref_source), SGT_CODE_REQUIRE);
  return set;
}

PhyConfig phy_config(int s, const Settings& set, unsigned arrival_delay, double rate) {
  PhyConfig config;
  config.source_id = static_cast<uint8_t>(s);
  config.offset = set.offset[s];
  config.arrival_delay = arrival_delay;
  config.rate = rate;
  config.arrival_window = set.arrival_window;
  config.first_seq = static_cast<uint16_t>(s * 1000);
  return config;
}

struct TrafficOptions {
  uint32_t latency = 192;
  bool skew = true;
  unsigned arrival_max = 0;
  uint64_t cycles = 120000;
  double burst_probability = 0;
  bool burst_equal = false;  // the 64 primitives of a burst in one cycle at one time
  std::function<void(Settings&)> tweak;
};

// Reset, configuration, run start and Poisson sources on all sixteen links.
Settings traffic_start(Bench& bench, const TrafficOptions& options) {
  uint32_t late_timeout = options.arrival_max > 0 ? options.arrival_max + 1200 : 4096;
  Settings set = traffic_settings(bench.rng, options.latency, options.skew, late_timeout);
  if (options.tweak) options.tweak(set);
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s = 0; s < kSources; ++s) {
    unsigned delay = options.arrival_max ? static_cast<unsigned>(draw(bench.rng, options.arrival_max + 1)) : 0;
    bench.make_phy(s, phy_config(s, set, delay, kRate10MHz));
  }
  int other = -1;
  if (options.burst_probability > 0) {
    other = (set.ref_source + 1 + static_cast<int>(draw(bench.rng, kSources - 1))) % kSources;
    for (int s : {other, set.ref_source}) {
      bench.phy[s]->config().burst_probability = options.burst_probability;
      bench.phy[s]->config().burst_spread = !options.burst_equal;
      bench.phy[s]->config().burst_equal = options.burst_equal;
    }
  }
  std::ostringstream text;
  text << "16 sources at 10 MHz, L " << options.latency << ", time-stamp skew " << (options.skew ? "+-50 us" : "0")
       << ", arrival skew up to " << options.arrival_max << " cycles, reference source " << set.ref_source
       << ", preset " << hex(set.preset);
  if (options.burst_probability > 0)
    text << ", bursts of 64 on sources " << other << " and " << set.ref_source
         << (options.burst_equal ? " at one time" : " one per cycle");
  bench.stimulus = text.str();
  bench.run_start(set.preset);
  bench.start_sources();
  return set;
}

void traffic_verify(Bench& bench, bool expect_no_drops) {
  for (size_t r = 0; r < bench.runs_.size(); ++r) bench.check_run(r, r + 1 == bench.runs_.size(), expect_no_drops);
  bench.check_records();
  bench.check_counters();
  bench.check_source_counters();
}

void traffic_check(Bench& bench, bool expect_no_drops) {
  bench.drain();
  traffic_verify(bench, expect_no_drops);
}

void traffic_run(Bench& bench, const TrafficOptions& options) {
  traffic_start(bench, options);
  bench.run(options.cycles);
  traffic_check(bench, true);
}

// TESTS

void test_latency_192(Bench& bench) {
  TrafficOptions options;
  traffic_run(bench, options);
  bench.figure("dead late at L=192", static_cast<double>(bench.dead_[sched::kLate]), "0");
  bench.pass();
}

void test_latency_9600(Bench& bench) {
  TrafficOptions options;
  options.latency = 9600;
  traffic_run(bench, options);
  bench.figure("dead late at L=9600", static_cast<double>(bench.dead_[sched::kLate]), "0");
  bench.pass();
}

void test_latency_9600_arrival(Bench& bench) {
  TrafficOptions options;
  options.latency = 9600;
  options.arrival_max = kArrivalLimit;
  traffic_run(bench, options);
  bench.figure("dead late at L=9600 with arrival skew to 50 us", static_cast<double>(bench.dead_[sched::kLate]), "0");
  bench.pass();
}

// Bursts of 64 on the reference source and one other, on top of the load. The figures are printed before
// the zero overflow and zero late checks, and the end-to-end checks follow.
void bursts_run(Bench& bench, uint32_t latency, bool equal_time) {
  TrafficOptions options;
  options.latency = latency;
  options.burst_probability = 1.0 / 4000;
  options.burst_equal = equal_time;
  traffic_start(bench, options);
  bench.run(options.cycles);
  bench.drain();

  uint64_t overflow = 0;
  for (int s = 0; s < kSources; ++s) overflow += bench.read(SGT_SRC_COUNTER(s, SGT_SRC_OVERFLOW));
  const uint32_t late = bench.read(SGT_DEAD(sched::kLate));
  const uint32_t references = bench.read(SGT_REFERENCES);
  const std::string at = " at L=" + std::to_string(latency) + (equal_time ? ", bursts at one time" : "");
  // Candidates whose windows the model covers only when the slot is already within the late guard
  uint64_t covered_late = 0;
  const Run& run = bench.runs_.back();
  const std::vector<DecisionResult> results = run.decision.decide(nullptr);
  for (size_t i = 0; i < results.size() && i < run.horizon_cycle.size(); ++i)
    if (results[i].outcome == DecisionOutcome::kCandidate &&
        run.horizon_cycle[i] + sched::kLateGuard >= run.cycle_of(sched::slot_of(results[i].ref_time, latency)))
      ++covered_late;
  std::printf("references %u, model window coverage delay %" PRIu64 " cycles at most\n", references,
              bench.worst_coverage());
  std::printf("candidates by model margin from window coverage to slot:");
  for (uint64_t margin : {8, 16, 32, 64, 96, 128}) {
    uint64_t below = 0;
    for (size_t i = 0; i < results.size() && i < run.horizon_cycle.size(); ++i)
      if (results[i].outcome == DecisionOutcome::kCandidate &&
          run.horizon_cycle[i] + margin >= run.cycle_of(sched::slot_of(results[i].ref_time, latency)))
        ++below;
    std::printf(" %" PRIu64 " within %" PRIu64 ",", below, margin);
  }
  std::printf(" design dead late %u\n", late);
  bench.figure("candidates covered by the watermarks only within 8 cycles of their slot (model)" + at,
               static_cast<double>(covered_late), "0");
  bench.figure("overflow errors" + at, static_cast<double>(overflow), "0");
  bench.figure("late outcomes" + at, late, "0");
  bench.figure("worst decision delay, coarse time to window coverage (cycles)" + at,
               static_cast<double>(bench.worst_coverage()), "< L - 8 less the decision pipeline");
  if (overflow != 0 || late != 0)
    bench.fail(bench.stimulus, "no overflow error and no late outcome",
               std::to_string(overflow) + " overflow errors and " + std::to_string(late) + " late outcomes of " +
                   std::to_string(references) + " references; worst model window coverage " +
                   std::to_string(bench.worst_coverage()) + " cycles after the coarse time, " +
                   std::to_string(covered_late) + " candidates covered by the model only within 8 cycles of the slot");
  traffic_verify(bench, true);
  bench.pass();
}

void test_bursts(Bench& bench) { bursts_run(bench, 192, false); }
void test_bursts_9600(Bench& bench) { bursts_run(bench, 9600, false); }
void test_bursts_equal(Bench& bench) { bursts_run(bench, 192, true); }

// References decided under load with every source delayed by d cycles; the largest d without a late outcome
// gives the smallest L at zero arrival skew as 192 - d.
void test_min_latency(Bench& bench) {
  TrafficOptions options;
  options.skew = false;
  Settings set = traffic_start(bench, options);
  bench.run(30000);
  traffic_check(bench, true);
  const uint64_t coverage = bench.worst_coverage_;
  auto late_with_delay = [&](unsigned delay) {
    for (int s = 0; s < kSources; ++s) bench.make_phy(s, phy_config(s, set, delay, kRate10MHz));
    set.preset = (set.preset + 0x100000) & kCoarseMask;
    bench.set_preset(set.preset);
    bench.run_start(set.preset);
    bench.start_sources();
    bench.run(20000);
    bench.set_rate(0, 0);
    bench.run(600);
    uint32_t late = bench.read(SGT_DEAD(sched::kLate));
    uint32_t refs = bench.read(SGT_REFERENCES);
    std::printf("arrival delay %u on every source: %u references, %u dead late\n", delay, refs, late);
    return late;
  };
  unsigned good = 0;
  unsigned bad = 193;
  while (bad - good > 1) {
    unsigned middle = (good + bad) / 2;
    if (late_with_delay(middle) == 0)
      good = middle;
    else
      bad = middle;
  }
  const unsigned minimum = 192 - good;
  bench.figure("worst model window coverage delay at zero skew (cycles)", static_cast<double>(coverage), "none");
  bench.figure("minimum L without a late outcome at zero arrival skew (cycles)", minimum, "<= 192");
  if (bench.dead_[sched::kLate] != 0 || minimum > 192)
    bench.fail(bench.stimulus, "no late outcome at L = 192", "late outcomes");
  bench.pass();
}

void test_record_close(Bench& bench) {
  TrafficOptions options;
  options.cycles = 100000;
  options.tweak = [](Settings& set) {
    for (int s = 0; s < kSources; ++s) set.half_width[s] = 512 + (s * 17) % 257;
    set.half_width[set.ref_source] = 768;
    // accept-all condition next to the mixed ones
    set.cond[8].enable = true;
    set.cond[8].prescale = 1;
  };
  traffic_run(bench, options);
  bench.pass();
}

void test_counters(Bench& bench) {
  TrafficOptions options;
  options.cycles = 100000;
  options.tweak = [](Settings& set) {
    set.spacing = 23;
    for (int c = 0; c < kConditions; ++c) {
      set.cond[c].enable = true;
      if (c >= 8) set.cond[c].prescale = 1 + static_cast<uint32_t>(c % 5);
    }
    set.set_code(9, SGT_FLAG_MULT(set.ref_source), SGT_CODE_VETO);
    set.set_code(10, SGT_FLAG_PRESENCE((set.ref_source + 3) % kSources), SGT_CODE_VETO);
  };
  traffic_run(bench, options);
  bench.pass();
}

void test_accept_all(Bench& bench, bool choke) {
  TrafficOptions options;
  options.latency = 9600;
  options.cycles = choke ? 90000 : 60000;
  options.tweak = [choke](Settings& set) {
    for (int c = 0; c < kConditions; ++c) set.cond[c] = Condition{};
    set.cond[0].enable = true;
    set.cond[0].prescale = 1;
    if (choke) {
      set.mark_high = 96;
      set.mark_low = 48;
    }
  };
  if (choke) {
    bench.ready_probability = 0.9;
    bench.stalls = {{30000, 38000}, {60000, 72000}};
  }
  traffic_start(bench, options);
  if (choke) bench.stimulus += ", TREADY random 0.9 with long stalls, RECORD_MARKS 96/48";
  bench.run(options.cycles);
  traffic_check(bench, !choke);
  const double drops = static_cast<double>(bench.dead_[sched::kBackpressure]);
  bench.figure("backpressure drops", drops, choke ? "> 0" : "0");
  bench.figure("records delivered", static_cast<double>(bench.records_.size()), "one per strobe");
  bench.figure("full deaths (record buffer, capture or pending queue)",
               static_cast<double>(bench.dead_[sched::kFull]), choke ? "as the model" : "0");
  bench.figure("admissions the record space bounds left to the strobe", static_cast<double>(bench.full_either_),
               "none needed");
  if (bench.fewest_outstanding_at_log_drop_ != ~0ULL)
    bench.figure("released records unsent at the first drop below the beat marks (release log depth)",
                 static_cast<double>(bench.fewest_outstanding_at_log_drop_), "not given by the interface");
  if (choke && drops == 0) bench.fail(bench.stimulus, "backpressure drops under long stalls", "none");
  if (choke) {
    // recovery: strobes go on after the last stall
    uint64_t after = 0;
    for (const StrobeSeen& strobe : bench.strobes_)
      if (strobe.cycle > bench.stalls.back().second + 15000) ++after;
    if (after == 0) bench.fail(bench.stimulus, "strobes after the stalls end", "none");
  }
  bench.pass();
}

void test_accept_all_free(Bench& bench) { test_accept_all(bench, false); }
void test_accept_all_choke(Bench& bench) { test_accept_all(bench, true); }

// L lowered with reservations pending, then raised again; RUN is cleared around each commit.
void test_latency_change(Bench& bench) {
  TrafficOptions options;
  options.latency = 9600;
  Settings set = traffic_start(bench, options);
  const int ref = set.ref_source;
  auto change = [&](uint32_t latency) {
    bench.phy[ref]->config().rate = 0;
    bench.run(1000);
    bench.write(SGT_CONTROL, 0);
    bench.write(SGT_LATENCY, latency);
    bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
    bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    bench.set_latency_phase(bench.now << 8, latency);
    bench.phy[ref]->config().rate = kRate10MHz;
  };
  bench.run(30000);
  change(192);
  bench.stimulus += ", L lowered to 192 at now " + hex(bench.now);
  bench.run(15000);
  change(9600);
  bench.stimulus += " and raised to 9600 at now " + hex(bench.now);
  bench.run(20000);
  traffic_check(bench, true);
  bench.figure("spacing deaths", static_cast<double>(bench.dead_[sched::kSpacing]), "as the model");
  bench.pass();
}

// CONTROL cleared in turn to triggers disabled, run stopped and run stopped with triggers enabled, with
// reservations pending at each change. The reference source pauses around each write so that every
// reference is decided wholly before or after it.
void test_inhibit(Bench& bench) {
  TrafficOptions options;
  options.latency = 2000;
  Settings set = traffic_start(bench, options);
  const int ref = set.ref_source;
  struct Phase {
    uint64_t from;
    bool inhibit;
    const char* name;
  };
  std::vector<Phase> phases = {{0, false, "RUN and TRIGGER_ENABLE"}};
  auto control = [&](uint32_t value, const char* name) {
    bench.phy[ref]->config().rate = 0;
    bench.run(600);
    bench.write(SGT_CONTROL, value);
    const bool inhibit = value != (SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
    bench.set_inhibit_phase(bench.now << 8, inhibit);
    phases.push_back({(bench.now << 8) & kTimeMask, inhibit, name});
    bench.phy[ref]->config().rate = kRate10MHz;
  };
  const uint32_t both = SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN;
  bench.run(12000);
  control(SGT_CONTROL_RUN, "RUN only");
  bench.run(12000);
  control(both, "RUN and TRIGGER_ENABLE");
  bench.run(12000);
  control(0, "neither");
  bench.run(12000);
  control(both, "RUN and TRIGGER_ENABLE");
  bench.run(12000);
  control(SGT_CONTROL_TRIGGER_EN, "TRIGGER_ENABLE only");
  bench.run(12000);
  control(both, "RUN and TRIGGER_ENABLE");
  bench.run(12000);
  bench.stimulus += ", CONTROL RUN only, both, neither, both, TRIGGER_ENABLE only, both, 12000 cycles each";
  traffic_check(bench, true);

  // Model candidates and strobes per phase
  std::vector<uint64_t> candidates(phases.size(), 0);
  std::vector<uint64_t> strobes(phases.size(), 0);
  const Run& run = bench.runs_.back();
  for (const DecisionResult& result : run.decision.decide(nullptr)) {
    if (result.outcome != DecisionOutcome::kCandidate) continue;
    size_t k = 0;
    while (k + 1 < phases.size() && tdiff(result.ref_time, phases[k + 1].from) >= 0) ++k;
    ++candidates[k];
  }
  for (const auto& expected : bench.expected_) {
    size_t k = 0;
    while (k + 1 < phases.size() && tdiff(expected.fields.ref_time, phases[k + 1].from) >= 0) ++k;
    ++strobes[k];
  }
  for (size_t k = 0; k < phases.size(); ++k) {
    std::printf("phase %zu (%s): %" PRIu64 " candidates, %" PRIu64 " strobes of its references\n", k, phases[k].name,
                candidates[k], strobes[k]);
    if (phases[k].inhibit && (candidates[k] == 0 || strobes[k] != 0))
      bench.fail(bench.stimulus + ", phase " + std::to_string(k) + " (" + phases[k].name + ")",
                 "candidates dead with cause inhibit and no strobe of its references",
                 std::to_string(candidates[k]) + " candidates, " + std::to_string(strobes[k]) + " strobes");
  }
  bench.figure("dead inhibit (model, matched by the design counter)",
               static_cast<double>(bench.dead_[sched::kInhibit]), "every candidate of the inhibited phases");
  bench.pass();
}

// Run start while frames of the old time base are still on their way.
void test_run_start(Bench& bench) {
  TrafficOptions options;
  options.arrival_max = 2000;
  options.latency = 4000;
  options.skew = true;
  Settings set = traffic_start(bench, options);
  bench.run(30000);
  // every reservation of the old run is released before the run start
  bench.phy[set.ref_source]->config().rate = 0;
  bench.run(options.latency + options.arrival_max + 600);
  set.preset = (set.preset + (uint64_t{1} << 30)) & kCoarseMask;
  bench.stimulus += ", run start to preset " + hex(set.preset) + " in traffic";
  bench.set_preset(set.preset);
  bench.run_start(set.preset);
  for (int s = 0; s < kSources; ++s) {
    bench.phy_now[s] = bench.now;
    bench.phy[s]->resync();
  }
  bench.phy[set.ref_source]->config().rate = kRate10MHz;
  bench.run(50000);
  traffic_check(bench, true);
  uint64_t range = 0;
  for (int s = 0; s < kSources; ++s)
    for (const auto& error : bench.front_[s]->errors)
      if (error.cycle >= bench.runs_.back().start_cycle && error.code == LinkErr::Range) ++range;
  bench.figure("range errors after the run start", static_cast<double>(range), "> 0");
  if (range == 0) bench.fail(bench.stimulus, "old frames arriving after the run start", "no range error in the model");
  bench.pass();
}

// Reset in traffic; the first cycle after reset carries an APB read, a link header and TREADY.
void test_reset(Bench& bench) {
  TrafficOptions options;
  options.cycles = 20000;
  traffic_start(bench, options);
  bench.stalls = {{bench.cycle + 10000, bench.cycle + 30000}};
  bench.run(20000);
  bench.stimulus = "reset in traffic with records waiting";
  bench.stalls.clear();
  bench.ready_probability = 1.0;
  // source 1, as source 0 is the reference source after reset; its frame is stamped for OFFSET at
  // its reset value
  bench.settings.offset[1] = 0;
  bench.make_script(1);
  bench.script[1]->add(40 << 8, 0x1234);
  bench.script[1]->start_now();
  bench.phy_now[1] = 40;
  bench.reset();
  for (int s = 0; s < kSources; ++s)
    if (s != 1) bench.phy[s].reset();
  bench.phy_active[1] = true;
  ApbResult id = bench.apb(false, SGT_ID);
  if (id.error || id.data != SGT_ID_VALUE)
    bench.fail("APB read of ID in the first cycle after reset", hex(SGT_ID_VALUE), hex(id.data));
  bench.run(60);
  uint32_t now_low = bench.read(SGT_NOW_LO);
  if (now_low > 200) bench.fail(bench.stimulus, "coarse counter restarted at 0 (NOW_LO below 200)", hex(now_low));
  const std::vector<std::pair<uint32_t, uint32_t>> resets = {
      {SGT_CONTROL, 0},           {SGT_STATUS, 0},          {SGT_LATENCY, 192},
      {SGT_SPACING, 8},           {SGT_ARRIVAL_WINDOW, 16384}, {SGT_LINK_TIMEOUT, 4096},
      {SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(6144) | SGT_RECORD_MARKS_LOW(4096)},
      {SGT_SOURCE_CFG(5), 0x10},  {SGT_LATE_TIMEOUT(9), 4096}, {SGT_PRESCALE(3), 1},
      {SGT_REF_SOURCE, 0},        {SGT_OFFSET(2), 0},
      {SGT_STROBES, 0},           {SGT_RECORDS, 0},         {SGT_REFERENCES, 0}};
  for (const auto& entry : resets) {
    uint32_t value = bench.read(entry.first);
    if (value != entry.second)
      bench.fail(bench.stimulus, "register " + hex(entry.first) + " at its reset value " + hex(entry.second),
                 hex(value));
  }
  uint32_t prims = bench.read(SGT_SRC_COUNTER(1, SGT_SRC_PRIMITIVES));
  if (prims != 1)
    bench.fail("frame header on source 1 in the first cycle after reset (one primitive at time 0x2800, watermark "
               "0x2900, sequence 0)",
               "1 primitive committed", std::to_string(prims) + "; " + bench.outcome_summary() + "; source 1 errors crc " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_CRC))) + " malformed " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_MALFORMED))) + " order " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_ORDER))) + " range " +
                   std::to_string(bench.read_quiet(SGT_SRC_COUNTER(1, SGT_SRC_RANGE))) + ", OFFSET(1) " +
                   hex(bench.read_quiet(SGT_OFFSET(1))) + " (before reset " + hex(static_cast<uint32_t>(bench.settings.offset[1]) & 0xFFFFFFu) + ")");
  if (!bench.records_.empty() || !bench.strobes_.empty())
    bench.fail(bench.stimulus, "no record or strobe after reset", std::to_string(bench.records_.size()) + " records");
  // a full run after the reset
  options.cycles = 40000;
  traffic_run(bench, options);
  bench.pass();
}

// Refused writes get PSLVERR and change nothing; accepted ones read back.
void test_apb(Bench& bench) {
  bench.reset();
  bench.stimulus = "APB accesses";
  struct Case {
    const char* what;
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t strobe;
    uint32_t check;  // register read before and after, 0xFFFFFFFF for none
  };
  auto refused = [&](const Case& c) {
    uint32_t before = c.check != 0xFFFFFFFFu ? bench.read(c.check) : 0;
    ApbResult result = bench.apb(c.write, c.addr, c.data, c.strobe);
    if (!result.error)
      bench.fail(std::string(c.what) + ": " + (c.write ? "write " : "read ") + hex(c.addr) + " = " + hex(c.data) +
                     " strobes " + hex(c.strobe),
                 "PSLVERR", "no PSLVERR");
    if (c.check != 0xFFFFFFFFu) {
      uint32_t after = bench.read(c.check);
      if (after != before)
        bench.fail(std::string(c.what) + ": refused write to " + hex(c.addr), "register " + hex(c.check) +
                   " unchanged at " + hex(before), hex(after));
    }
  };
  auto accepted = [&](const char* what, uint32_t addr, uint32_t data, uint32_t readback) {
    ApbResult result = bench.apb(true, addr, data);
    if (result.error) bench.fail(std::string(what) + ": write " + hex(addr) + " = " + hex(data), "accepted", "PSLVERR");
    uint32_t value = bench.read(addr);
    if (value != readback) bench.fail(std::string(what) + ": read back " + hex(addr), hex(readback), hex(value));
  };
  const uint32_t none = 0xFFFFFFFFu;
  // range limits
  accepted("LATE_TIMEOUT 192", SGT_LATE_TIMEOUT(4), 192, 192);
  refused({"LATE_TIMEOUT 191", true, SGT_LATE_TIMEOUT(4), 191, 0xF, SGT_LATE_TIMEOUT(4)});
  accepted("MULT 8", SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(8) | SGT_SOURCE_CFG_HW(768),
           SGT_SOURCE_CFG_MULT(8) | SGT_SOURCE_CFG_HW(768));
  refused({"MULT 0", true, SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(0), 0xF, SGT_SOURCE_CFG(2)});
  refused({"MULT 9", true, SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(9), 0xF, SGT_SOURCE_CFG(2)});
  refused({"HALF_WIDTH 769", true, SGT_SOURCE_CFG(2), SGT_SOURCE_CFG_MULT(1) | SGT_SOURCE_CFG_HW(769), 0xF,
           SGT_SOURCE_CFG(2)});
  accepted("LATENCY 9600", SGT_LATENCY, 9600, 9600);
  refused({"LATENCY 9601", true, SGT_LATENCY, 9601, 0xF, SGT_LATENCY});
  accepted("LATENCY 192", SGT_LATENCY, 192, 192);
  refused({"LATENCY 191", true, SGT_LATENCY, 191, 0xF, SGT_LATENCY});
  accepted("SPACING 6", SGT_SPACING, 6, 6);
  refused({"SPACING 5", true, SGT_SPACING, 5, 0xF, SGT_SPACING});
  accepted("OFFSET +2457600", SGT_OFFSET(7), 2457600, 2457600);
  refused({"OFFSET +2457601", true, SGT_OFFSET(7), 2457601, 0xF, SGT_OFFSET(7)});
  refused({"OFFSET -2457601", true, SGT_OFFSET(7), static_cast<uint32_t>(-2457601) & 0xFFFFFFu, 0xF, SGT_OFFSET(7)});
  // addressing and strobes
  refused({"unmapped global", true, 0x01C, 1, 0xF, none});
  refused({"unmapped global read", false, 0x038, 0, 0xF, none});
  refused({"unmapped condition offset 0x18", true, SGT_COND_BASE(3) + 0x18, 1, 0xF, none});
  refused({"unmapped condition offset 0x1C read", false, SGT_COND_BASE(3) + 0x1C, 0, 0xF, none});
  refused({"unaligned", true, SGT_LATENCY + 1, 300, 0xF, SGT_LATENCY});
  refused({"unaligned read", false, SGT_SPACING + 2, 0, 0xF, none});
  refused({"partial strobes", true, SGT_LATENCY, 300, 0x7, SGT_LATENCY});
  refused({"partial strobes", true, SGT_PRESCALE(1), 5, 0x1, SGT_PRESCALE(1)});
  refused({"read-only ID", true, SGT_ID, 0, 0xF, SGT_ID});
  refused({"read-only counter", true, SGT_STROBES, 5, 0xF, SGT_STROBES});
  refused({"read-only source status", true, SGT_SOURCE_STATUS(1), 5, 0xF, SGT_SOURCE_STATUS(1)});
  // static settings while the run is active
  accepted("PRESET_LO while stopped", SGT_PRESET_LO, 0x1234, 0x1234);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN);
  refused({"PRESET_LO while running", true, SGT_PRESET_LO, 0x999, 0xF, SGT_PRESET_LO});
  refused({"PRESET_HI while running", true, SGT_PRESET_HI, 0x9, 0xF, SGT_PRESET_HI});
  refused({"REF_SOURCE while running", true, SGT_REF_SOURCE, 3, 0xF, SGT_REF_SOURCE});
  refused({"ARRIVAL_WINDOW while running", true, SGT_ARRIVAL_WINDOW, 1000, 0xF, SGT_ARRIVAL_WINDOW});
  refused({"LINK_TIMEOUT while running", true, SGT_LINK_TIMEOUT, 1000, 0xF, SGT_LINK_TIMEOUT});
  refused({"OFFSET while running", true, SGT_OFFSET(9), 1000, 0xF, SGT_OFFSET(9)});
  accepted("decision setting while running", SGT_SPACING, 12, 12);
  bench.write(SGT_CONTROL, 0);
  accepted("REF_SOURCE while stopped", SGT_REF_SOURCE, 3, 3);
  if (bench.read(SGT_COMMAND) != 0) bench.fail(bench.stimulus, "COMMAND reads 0", "nonzero");
  if (bench.read(SGT_ID) != SGT_ID_VALUE) bench.fail(bench.stimulus, "ID " + hex(SGT_ID_VALUE), "other");
  uint32_t build = bench.read(SGT_BUILD);
  if ((build & SGT_BUILD_SOURCES_MASK) != 16 || (build & SGT_BUILD_LOCAL))
    bench.fail(bench.stimulus, "BUILD with 16 sources, Central", hex(build));
  bench.pass();
}

// Every range limit on both sides, the edges of the counter blocks, and a COMMIT while running that waits
// for a spill start and leaves L unchanged at the strobes.
void test_apb_limits(Bench& bench) {
  bench.reset();
  bench.stimulus = "APB range limits and counter addresses, run stopped";
  auto expect_access = [&](const std::string& what, bool write, uint32_t addr, uint32_t data, bool error) {
    ApbResult result = bench.apb(write, addr, data);
    if (result.error != error)
      bench.fail(what + ": " + (write ? "write " + hex(addr) + " = " + hex(data) : "read " + hex(addr)),
                 error ? "PSLVERR" : "no PSLVERR", error ? "no PSLVERR" : "PSLVERR");
  };
  auto accepted = [&](const std::string& what, uint32_t addr, uint32_t data, uint32_t field) {
    expect_access(what, true, addr, data, false);
    const uint32_t value = bench.read(addr) & field;
    if (value != (data & field)) bench.fail(what + ": read back " + hex(addr), hex(data & field), hex(value));
  };
  auto refused = [&](const std::string& what, uint32_t addr, uint32_t data) {
    const uint32_t before = bench.read(addr);
    expect_access(what, true, addr, data, true);
    const uint32_t after = bench.read(addr);
    if (after != before)
      bench.fail(what + ": refused write " + hex(addr) + " = " + hex(data), "unchanged at " + hex(before), hex(after));
  };
  const uint32_t all = 0xFFFFFFFFu;
  const uint32_t offset_field = 0xFFFFFFu;
  auto offset_word = [](int64_t offset) { return static_cast<uint32_t>(offset) & 0xFFFFFFu; };
  auto source_cfg = [](uint32_t mult, uint32_t half_width) {
    return SGT_SOURCE_CFG_ENABLE | SGT_SOURCE_CFG_MULT(mult) | SGT_SOURCE_CFG_HW(half_width);
  };

  // RANGE LIMITS
  accepted("OFFSET -2457600", SGT_OFFSET(5), offset_word(-2457600), offset_field);
  refused("OFFSET -2457601", SGT_OFFSET(5), offset_word(-2457601));
  accepted("OFFSET +2457600", SGT_OFFSET(5), offset_word(2457600), offset_field);
  refused("OFFSET +2457601", SGT_OFFSET(5), offset_word(2457601));
  accepted("HALF_WIDTH 768", SGT_SOURCE_CFG(11), source_cfg(2, 768), all);
  refused("HALF_WIDTH 769", SGT_SOURCE_CFG(11), source_cfg(2, 769));
  accepted("MULT 8", SGT_SOURCE_CFG(11), source_cfg(8, 100), all);
  refused("MULT 9", SGT_SOURCE_CFG(11), source_cfg(9, 100));
  accepted("MULT 1", SGT_SOURCE_CFG(11), source_cfg(1, 100), all);
  refused("MULT 0", SGT_SOURCE_CFG(11), source_cfg(0, 100));
  accepted("LATENCY 192", SGT_LATENCY, 192, all);
  refused("LATENCY 191", SGT_LATENCY, 191);
  accepted("LATENCY 9600", SGT_LATENCY, 9600, all);
  refused("LATENCY 9601", SGT_LATENCY, 9601);
  accepted("SPACING 6", SGT_SPACING, 6, all);
  refused("SPACING 5", SGT_SPACING, 5);
  accepted("SPACING 255", SGT_SPACING, 255, all);
  accepted("LATE_TIMEOUT 192", SGT_LATE_TIMEOUT(13), 192, all);
  refused("LATE_TIMEOUT 191", SGT_LATE_TIMEOUT(13), 191);
  accepted("REF_SOURCE 15", SGT_REF_SOURCE, 15, all);
  refused("REF_SOURCE 16", SGT_REF_SOURCE, 16);
  accepted("RECORD_MARKS high 8192", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8192) | SGT_RECORD_MARKS_LOW(4096), all);
  refused("RECORD_MARKS high 8193", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8193) | SGT_RECORD_MARKS_LOW(4096));
  accepted("RECORD_MARKS low 8192", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8192) | SGT_RECORD_MARKS_LOW(8192), all);
  refused("RECORD_MARKS low 8193", SGT_RECORD_MARKS, SGT_RECORD_MARKS_HIGH(8192) | SGT_RECORD_MARKS_LOW(8193));

  // COUNTER BLOCK EDGES
  for (int c = 0; c < kConditions; ++c)
    for (uint32_t k = 0; k < 16; ++k)
      expect_access("condition " + std::to_string(c) + " counter " + std::to_string(k), false,
                    SGT_COND_RAW(c) + 4 * k, 0, k >= 14);
  for (uint32_t addr = SGT_REFERENCES; addr < SGT_REFERENCES + 0x50; addr += 4)
    expect_access("outcome counter", false, addr, 0, addr == SGT_DEAD(sched::kNumCauses) || addr == SGT_RECORDS + 4);
  for (int s = 0; s < kSources; ++s)
    for (uint32_t k = 0; k < 16; ++k)
      expect_access("source " + std::to_string(s) + " counter " + std::to_string(k), false, SGT_SRC_COUNTER(s, k), 0,
                    k > SGT_SRC_DISCARD);

  // COMMIT WHILE RUNNING
  TrafficOptions options;
  options.latency = 192;
  const uint32_t next_latency = 1000;
  Settings set = traffic_start(bench, options);
  const int ref = set.ref_source;
  auto expect_pending = [&](const std::string& when, bool pending) {
    const uint32_t status = bench.read(SGT_STATUS);
    if (((status & SGT_STATUS_COMMIT_PENDING) != 0) != pending)
      bench.fail(bench.stimulus + ", " + when, std::string("STATUS.commit_pending ") + (pending ? "1" : "0"),
                 "STATUS " + hex(status));
  };
  expect_pending("run active after a COMMIT while stopped", false);
  bench.run(20000);
  expect_pending("run active, no COMMIT since the one while stopped", false);
  bench.write(SGT_LATENCY, next_latency);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  const uint64_t commit_cycle = bench.cycle;
  bench.stimulus += ", LATENCY " + std::to_string(next_latency) + " and COMMIT while running at now " + hex(bench.now);
  for (int k = 0; k < 10; ++k) {
    expect_pending(std::to_string(k * 1500) + " cycles after the COMMIT, no spill start", true);
    bench.run(1500);
  }
  if (bench.read(SGT_LATENCY) != next_latency)
    bench.fail(bench.stimulus, "LATENCY reads the shadow value " + std::to_string(next_latency), "other");
  size_t held = 0;
  for (const StrobeSeen& strobe : bench.strobes_) held += strobe.cycle > commit_cycle + 200;
  if (held == 0) bench.fail(bench.stimulus, "strobes while the commit is pending", "none");

  // COMMIT WHILE STOPPED
  bench.phy[ref]->config().rate = 0;
  bench.run(1000);
  bench.write(SGT_CONTROL, 0);
  bench.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  expect_pending("COMMIT while stopped", false);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.set_latency_phase(bench.now << 8, next_latency);
  const uint64_t apply_cycle = bench.cycle;
  bench.stimulus += ", RUN cleared and COMMIT at now " + hex(bench.now);
  expect_pending("run active again after a COMMIT while stopped", false);
  bench.phy[ref]->config().rate = kRate10MHz;
  bench.run(15000);
  size_t applied = 0;
  for (const StrobeSeen& strobe : bench.strobes_) applied += strobe.cycle > apply_cycle + next_latency;
  if (applied == 0) bench.fail(bench.stimulus, "strobes after the applied commit", "none");
  std::printf("strobes while the commit was pending %zu, after it applied %zu\n", held, applied);
  traffic_check(bench, true);
  bench.pass();
}

// Two scripted sources; the second is moved against the first in fine steps and the coincidence rate measured.
void test_efficiency(Bench& bench) {
  const uint32_t hw = 16;
  const int span = 2 * static_cast<int>(2 * hw + 1);
  const unsigned pairs = 1000;
  const unsigned gap = 3;
  Settings set;
  set.preset = 0x40000000;
  set.ref_source = 0;
  set.latency = 192;
  set.link_timeout = 16000;
  for (int s = 0; s < 2; ++s) {
    set.enable[s] = true;
    set.half_width[s] = hw;
  }
  set.cond[0].enable = true;
  set.set_code(0, SGT_FLAG_PRESENCE(1), SGT_CODE_REQUIRE);
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  bench.make_script(0);
  bench.make_script(1);
  bench.stimulus = "two sources, half-width 16 fine steps, 1000 pairs per step of dt";
  bench.run_start(set.preset);
  bench.start_sources();
  bench.run(100);
  uint32_t raw_before = 0;
  uint32_t refs_before = 0;
  uint64_t model_before = 0;
  std::vector<std::pair<int, double>> curve;
  for (int dt = -span; dt <= span; ++dt) {
    uint64_t base = bench.now + 40;
    for (unsigned k = 0; k < pairs; ++k) {
      uint64_t t = ((base + gap * k) << 8) + 100 + draw(bench.rng, 56);
      bench.script[0]->add(t, static_cast<uint16_t>(k));
      bench.script[1]->add(t + static_cast<uint64_t>(static_cast<int64_t>(dt)), static_cast<uint16_t>(k));
    }
    bench.run(40 + gap * pairs + 400);
    uint32_t raw = bench.read(SGT_COND_RAW(0));
    uint32_t refs = bench.read(SGT_REFERENCES);
    uint64_t model = 0;
    for (const DecisionResult& result : bench.runs_.back().decision.decide(nullptr)) model += result.matched & 1u;
    uint32_t step_raw = raw - raw_before;
    uint32_t step_refs = refs - refs_before;
    if (step_refs != pairs)
      bench.fail(bench.stimulus + ", dt " + std::to_string(dt), std::to_string(pairs) + " references",
                 std::to_string(step_refs));
    if (step_raw != model - model_before)
      bench.fail(bench.stimulus + ", dt " + std::to_string(dt), std::to_string(model - model_before) + " coincidences",
                 std::to_string(step_raw));
    curve.push_back({dt, static_cast<double>(step_raw) / pairs});
    raw_before = raw;
    refs_before = refs;
    model_before = model;
  }
  double plateau = 1.0;
  double outside = 0.0;
  int rise = 0;
  int fall = 0;
  for (const auto& point : curve) {
    if (std::abs(point.first) <= static_cast<int>(hw)) plateau = std::min(plateau, point.second);
    else outside = std::max(outside, point.second);
    if (point.second > 0.5 && rise == 0) rise = point.first;
    if (point.second > 0.5) fall = point.first;
  }
  std::printf("efficiency curve: dt from %d to %d fine steps, 50%% points at %d and %d\n", -span, span, rise, fall);
  for (const auto& point : curve)
    if (std::abs(std::abs(point.first) - static_cast<int>(hw)) <= 2)
      std::printf("  dt %+4d  efficiency %.4f\n", point.first, point.second);
  // edge width: steps between the last point below 0.001 and the first above 0.999, on either side
  int edge = 0;
  for (size_t i = 1; i < curve.size(); ++i) {
    bool step_up = curve[i - 1].second < 0.001 && curve[i].second > 0.999;
    bool step_down = curve[i - 1].second > 0.999 && curve[i].second < 0.001;
    if (step_up || step_down) ++edge;
  }
  bench.figure("plateau efficiency", plateau, "> 0.999");
  bench.figure("efficiency outside the window", outside, "< 0.001");
  bench.figure("window edges no wider than one fine step", edge, "2");
  if (plateau <= 0.999 || outside >= 0.001 || edge != 2)
    bench.fail(bench.stimulus, "plateau > 0.999 and two edges of one fine step",
               "plateau " + std::to_string(plateau) + ", outside " + std::to_string(outside) + ", sharp edges " +
                   std::to_string(edge));
  bench.pass();
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"latency_192", test_latency_192},
      {"latency_9600", test_latency_9600},
      {"latency_9600_arrival", test_latency_9600_arrival},
      {"bursts", test_bursts},
      {"bursts_9600", test_bursts_9600},
      {"bursts_equal", test_bursts_equal},
      {"inhibit", test_inhibit},
      {"min_latency", test_min_latency},
      {"record_close", test_record_close},
      {"counters", test_counters},
      {"accept_all_free", test_accept_all_free},
      {"accept_all_choke", test_accept_all_choke},
      {"latency_change", test_latency_change},
      {"run_start", test_run_start},
      {"reset", test_reset},
      {"apb", test_apb},
      {"apb_limits", test_apb_limits},
      {"efficiency", test_efficiency},
  };
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::printf("FAIL unknown test '%s'\n", test.c_str());
    return 1;
  }
  Bench bench(context.get(), test, seed * 0x9E3779B97F4A7C15ULL + 5);
  try {
    found->second(bench);
  } catch (const Failure&) {
    return 1;
  }
  return 0;
}
