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

#include "coverage_write.h"
#include "Vtb.h"
#include "frontend_model.h"
#include "link_phy.h"
#include "sgt_crc.h"
#include "verilated.h"

#include "../common/tb_main.h"

using namespace sgt_model::front;

namespace {

constexpr uint64_t kLatency = 16;     // cycles an output may trail the model
constexpr uint64_t kEarly = 2;        // cycles an event pulse may lead the model
constexpr uint64_t kHistory = 48;     // link words shown with a failure
constexpr uint8_t kSourceId = 3;
constexpr unsigned kCapacity = 1024;
constexpr int64_t kOffsetLimit = 2457600;

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

std::string gap_text(const std::vector<FrontGap>& gaps) {
  std::ostringstream text;
  text << "{";
  for (size_t i = 0; i < gaps.size(); ++i) {
    if (i) text << ", ";
    text << "[" << hex(gaps[i].start) << ", " << (gaps[i].open ? std::string("open") : hex(gaps[i].stop)) << "]";
  }
  text << "}";
  return text.str();
}

std::string watermark_text(const FrontWatermark& watermark) {
  if (!watermark.known) return "unknown";
  return watermark.valid ? hex(watermark.value) + " valid" : "invalid";
}

bool gaps_equal(const std::vector<FrontGap>& expected, const std::vector<FrontGap>& observed) {
  if (expected.size() != observed.size()) return false;
  std::vector<bool> used(observed.size(), false);
  for (const FrontGap& gap : expected) {
    bool found = false;
    for (size_t i = 0; i < observed.size(); ++i) {
      if (!used[i] && gap == observed[i]) {
        used[i] = true;
        found = true;
        break;
      }
    }
    if (!found) return false;
  }
  return true;
}

// Every observed gap is one the model held in one of the recent states.
bool gaps_plausible(const std::vector<const std::vector<FrontGap>*>& window, const std::vector<FrontGap>& observed) {
  for (const FrontGap& gap : observed) {
    bool found = false;
    for (const auto* state : window)
      for (const FrontGap& candidate : *state)
        if (candidate == gap) found = true;
    if (!found) return false;
  }
  return true;
}

// Tracks an observed state against the model's history of that state.
template <typename State>
struct StateTracker {
  size_t index = 0;
  uint64_t reset_epoch = 0;

  // Returns an empty string when the observation is consistent.
  // A state between two model states, made of their parts, passes when plausible() accepts it; two
  // updates of different output latency can meet this way.
  std::string observe(uint64_t cycle, const std::vector<FrontSnapshot<State>>& history, const State& observed,
                      const std::function<bool(const State&, const State&)>& equal,
                      const std::function<std::string(const State&)>& show,
                      const std::function<bool(const std::vector<const State*>&, const State&)>& plausible = nullptr) {
    size_t last = index;
    while (last + 1 < history.size() && history[last + 1].cycle < cycle) ++last;
    if (equal(history[last].state, observed)) {
      index = last;
      return "";
    }
    size_t match = history.size();
    for (size_t j = last; j-- > index;) {
      if (equal(history[j].state, observed)) {
        match = j;
        break;
      }
    }
    if (match == history.size()) {
      std::vector<const State*> window;
      for (size_t j = index; j <= last; ++j) window.push_back(&history[j].state);
      if (index == last || !plausible || !plausible(window, observed))
        return "expected " + show(history[last].state) + " (model state since cycle " +
               std::to_string(history[last].cycle) + "), observed " + show(observed);
      match = index;
    }
    index = match;
    if (history[index + 1].cycle + kLatency < cycle)
      return "expected " + show(history[index + 1].state) + " within " + std::to_string(kLatency) +
             " cycles of model cycle " + std::to_string(history[index + 1].cycle) + ", observed " + show(observed);
    return "";
  }
};

struct RtlPulse {
  uint64_t cycle;
  unsigned code;
  uint64_t epoch;
};

struct RtlCommit {
  uint64_t cycle;
  unsigned prims;
  uint64_t watermark;
  uint64_t first;
  bool seq_gap;
  uint64_t epoch;
};

struct LinkRecord {
  uint64_t cycle;
  uint64_t now;
  bool reset;
  bool run_start;
  PhyWord word;
};

class Bench {
 public:
  Bench(VerilatedContext* context, const std::string& name, uint64_t seed)
      : context_(context), name_(name), rng(seed), model(FrontConfig{}) {
    top = std::make_unique<Vtb>(context_);
    // rst_ni starts high so that the first reset is a falling edge
    top->clk_i = 0;
    top->rst_ni = 1;
    top->eval();
    config.source_id = kSourceId;
    config.capacity = kCapacity;
    model.set_config(config);
  }

  ~Bench() { top->final(); }

  // CONFIGURATION
  void configure(const FrontConfig& next) {
    config = next;
    config.source_id = kSourceId;
    config.capacity = kCapacity;
    model.set_config(config);
  }

  // STIMULUS
  std::unique_ptr<LinkPhy> phy;
  std::deque<PhyWord> script;  // words sent ahead of the link model
  bool phy_enabled = true;
  uint64_t phy_now = 0;

  std::vector<uint32_t> frame(uint16_t seq, const std::vector<PhyPrim>& prims, uint64_t watermark) {
    std::vector<PhyPrim> raw_prims = prims;
    for (PhyPrim& prim : raw_prims) prim.time = time_wrap(prim.time - static_cast<uint64_t>(config.offset));
    return LinkPhy::frame_words(kSourceId, seq, raw_prims,
                                time_wrap(watermark - static_cast<uint64_t>(config.offset)));
  }

  void queue_frame(const std::vector<uint32_t>& words) {
    for (size_t i = 0; i < words.size(); ++i) {
      PhyWord word;
      word.valid = true;
      word.ctrl = i == 0 || i + 3 == words.size() || i + 1 == words.size();
      word.data = words[i];
      script.push_back(word);
    }
  }

  // READ SIDE
  bool pops_enabled = true;
  double pop_probability = 0.8;
  bool hold_valid = false;
  uint16_t hold = 0;
  uint64_t retire = 0;
  bool retire_follows_now = true;  // retire at now minus the arrival window
  bool capture_enabled = false;

  // RUN CONTROL
  uint64_t cycle = 0;
  uint64_t now = 0;
  uint64_t watchdog = 2000000;
  bool in_reset = false;

  void reset(unsigned cycles) {
    in_reset = true;
    for (unsigned i = 0; i < cycles; ++i) step(false, true);
    in_reset = false;
  }

  // One cycle. run_start asks for a run start in this cycle with the given preset.
  void step(bool run_start = false, bool keep_reset = false, uint64_t preset = 0) {
    if (cycle >= watchdog) failure("watchdog", "a test end within " + std::to_string(watchdog) + " cycles",
                                   "still running");
    const bool resetting = in_reset || keep_reset;

    // Link word of this cycle
    PhyWord word;
    if (!script.empty()) {
      word = script.front();
      script.pop_front();
      if (phy && phy_enabled) phy->tick(phy_now);  // the link model keeps its time but its word is replaced
    } else if (phy && phy_enabled) {
      word = phy->tick(phy_now);
    }
    if (run_start_on_header && word.valid && word.ctrl && (word.data >> 28) == 0x1) {
      run_start = true;
      preset = run_start_preset;
      run_start_on_header = false;
    }
    history_.push_back({cycle, now, resetting, run_start, word});
    if (history_.size() > kHistory) history_.pop_front();

    if (retire_follows_now)
      retire = time_wrap(coarse_time(now) - static_cast<uint64_t>(config.arrival_window) * kFine);

    top->clk_i = 0;
    top->rst_ni = resetting ? 0 : 1;
    top->run_start_i = run_start;
    top->now_i = now;
    if (run_start) top->cfg_preset_i = preset & kCoarseMask;
    top->cfg_offset_i = static_cast<uint32_t>(config.offset) & 0xFFFFFFu;
    top->cfg_arrival_window_i = config.arrival_window;
    top->cfg_link_timeout_i = config.link_timeout;
    top->link_valid_i = word.valid;
    top->link_ctrl_i = word.ctrl;
    top->link_data_i = word.data;
    top->merge_fifo_pop_i = 0;
    top->merge_fifo_hold_i = hold;
    top->merge_fifo_hold_valid_i = hold_valid;
    top->merge_fifo_retire_i = retire;
    drive_capture();
    top->eval();

    unsigned pops = 0;
    if (resetting) {
      check_quiet_in_reset();
    } else {
      pops = check_head(run_start);
      collect_events();
      check_capture();
    }
    top->merge_fifo_pop_i = pops;
    top->eval();

    FrontInputs inputs;
    inputs.reset = resetting;
    inputs.run_start = run_start && !resetting;
    inputs.now = now;
    inputs.preset = preset & kCoarseMask;
    inputs.valid = word.valid;
    inputs.ctrl = word.ctrl;
    inputs.data = word.data;
    inputs.pops = pops;
    inputs.hold_valid = hold_valid;
    inputs.hold = hold;
    inputs.retire = retire;
    size_t errors_before = model.errors.size();
    size_t commits_before = model.commits.size();
    model.step(cycle, inputs);
    if (!model.ambiguities.empty())
      failure("stimulus", "a stimulus with one expected result", "ambiguous: " + model.ambiguities.front());

    if (trace_from <= cycle && cycle <= trace_to) trace(word, run_start, resetting, pops, errors_before, commits_before);
    error_epoch_.resize(model.errors.size(), epoch_);
    commit_epoch_.resize(model.commits.size(), epoch_);
    if (!resetting) {
      match_events();
      check_states();
    }
    // Events of a frame that ends within the output latency of a run start or reset may be lost with it
    if (resetting || run_start) end_epoch();

    top->clk_i = 1;
    top->eval();
    ++cycle;
    phy_now = (phy_now + 1) & kCoarseMask;
    if (resetting)
      now = 0;
    else if (run_start)
      now = preset & kCoarseMask;
    else
      now = (now + 1) & kCoarseMask;
    if (resetting) phy_now = now;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  void run_start(uint64_t preset) { step(true, false, preset); }

  // The source follows the receiver's time base again.
  void sync_phy() {
    phy_now = now;
    if (phy) phy->resync();
  }

  bool run_start_on_header = false;
  uint64_t run_start_preset = 0;
  uint64_t trace_from = ~0ULL;
  uint64_t trace_to = 0;

  // One line per cycle for debugging a failure (+trace=FROM:TO)
  void trace(const PhyWord& word, bool run_start, bool resetting, unsigned pops, size_t errors_before,
             size_t commits_before) {
    std::printf("T %" PRIu64 " now %s%s%s", cycle, hex(now).c_str(), resetting ? " RST" : "", run_start ? " RUNSTART" : "");
    if (word.valid) std::printf(" w%c %08x", word.ctrl ? 'C' : 'D', word.data);
    std::printf(" | rtl err %02x commit %d/%d fcommit %d abort %d ldown %d write %d full %d lvl %d hv %d wm %s/%d gaps v%x o%x pops %u",
                static_cast<unsigned>(top->error_o), top->commit_o, top->commit_prims_o, top->fifo_commit_o,
                top->fifo_abort_o, top->fifo_link_down_o, top->fifo_write_o, top->full_o, top->level_o,
                top->head_valid_o, hex(top->watermark_o).c_str(), top->watermark_valid_o, top->gap_valid_o,
                top->gap_open_o, pops);
    for (size_t i = errors_before; i < model.errors.size(); ++i)
      std::printf(" | model %s", link_err_name(model.errors[i].code));
    for (size_t i = commits_before; i < model.commits.size(); ++i)
      std::printf(" | model commit %u first %s", model.commits[i].prims, hex(model.commits[i].first).c_str());
    std::printf(" | occ %zu\n", model.occupancy());
  }

  // Idle link, all entries popped and every event settled.
  void drain(uint64_t cycles = 200) {
    bool enabled = phy_enabled;
    phy_enabled = false;
    bool pops = pops_enabled;
    pops_enabled = true;
    double probability = pop_probability;
    pop_probability = 1.0;
    run(cycles);
    if (!model.unpopped().empty())
      failure("drain", "every committed entry popped", std::to_string(model.unpopped().size()) + " left unpopped");
    if (!top->empty_o) failure("drain", "fifo_merge_empty_o high with nothing committed", "low");
    if (!hold_valid) check_level();
    phy_enabled = enabled;
    pops_enabled = pops;
    pop_probability = probability;
  }

  void check_level() {
    uint64_t expected = model.unpopped().size() + model.held_count();
    if (top->level_o != expected)
      failure("level", "fifo_ctrl_level_o " + std::to_string(expected), std::to_string(top->level_o));
  }

  // Idle cycles until the link model has no frame open.
  void finish_frame() {
    while (phy && phy->in_frame()) step();
  }

  // The link goes quiet, with every word of its last frame delivered, and the link model stops.
  void stop_link() {
    phy->silence(phy->config().arrival_delay + 64);
    while (!phy->quiet()) step();
    phy_enabled = false;
  }

  [[noreturn]] void failure(const std::string& what, const std::string& expected, const std::string& observed) {
    std::printf("FAIL %s cycle %" PRIu64 " now %s: %s\n", name_.c_str(), cycle, hex(now).c_str(), what.c_str());
    std::printf("  stimulus: seed %" PRIu64 ", offset %" PRId64 ", arrival window %u, link timeout %u; last link words:\n",
                seed_, config.offset, config.arrival_window, config.link_timeout);
    for (const LinkRecord& record : history_) {
      std::printf("    cycle %" PRIu64 " now %s%s%s", record.cycle, hex(record.now).c_str(), record.reset ? " reset" : "",
                  record.run_start ? " run_start" : "");
      if (record.word.valid) std::printf(" ctrl %d data 0x%08x", record.word.ctrl ? 1 : 0, record.word.data);
      std::printf("\n");
    }
    std::printf("  expected: %s\n", expected.c_str());
    std::printf("  observed: %s\n", observed.c_str());
    std::fflush(stdout);
    std::exit(1);
  }

  void pass() {
    drain_events();
    std::printf("model: %" PRIu64 " primitives committed, errors crc %" PRIu64 " malformed %" PRIu64 " order %" PRIu64
                " range %" PRIu64 " overflow %" PRIu64 " sequence %" PRIu64 " link-down %" PRIu64 ", %zu entries popped\n",
                model.committed_prims, model.error_count[0], model.error_count[1], model.error_count[2],
                model.error_count[3], model.error_count[4], model.error_count[5], model.error_count[6], popped_);
    std::printf("PASS %s\n", name_.c_str());
  }

  // Malformed counts may exceed the injected faults by the headers met while hunting.
  void expect_count(LinkErr code, uint64_t count) {
    uint64_t seen = model.error_count[static_cast<unsigned>(code)];
    uint64_t spare = code == LinkErr::Malformed ? model.hunt_malformed : 0;
    if (seen < count || seen > count + spare)
      failure("stimulus intent",
              std::to_string(count) + " " + link_err_name(code) + " errors in the model" +
                  (spare ? " plus up to " + std::to_string(spare) + " met while hunting" : ""),
              std::to_string(seen));
  }

  void expect_frame_errors(uint64_t count) {
    uint64_t seen = 0;
    for (LinkErr code : {LinkErr::Crc, LinkErr::Malformed, LinkErr::Order, LinkErr::Range})
      seen += model.error_count[static_cast<unsigned>(code)];
    if (seen < count || seen > count + model.hunt_malformed)
      failure("stimulus intent",
              std::to_string(count) + " frame errors in the model plus up to " +
                  std::to_string(model.hunt_malformed) + " met while hunting",
              std::to_string(seen));
  }

  uint64_t seed_ = 0;
  std::mt19937_64 rng;
  FrontConfig config;
  FrontendModel model;
  std::unique_ptr<Vtb> top;
  size_t popped_ = 0;
  uint64_t capture_checked = 0;

 private:
  void check_quiet_in_reset() {
    if (top->error_o || top->commit_o || top->fifo_commit_o || (top->head_valid_o & 1))
      failure("reset", "no pulses and no head entry while rst_ni is low", "activity on the outputs");
  }

  unsigned check_head(bool run_start) {
    const unsigned valid = top->head_valid_o;
    if ((valid & 2) && !(valid & 1)) failure("head", "fifo_merge_head_valid_o[1] only with [0]", "[1] without [0]");
    const auto& queue = model.unpopped();
    unsigned shown = (valid & 1) + ((valid & 2) ? 1 : 0);
    for (unsigned i = 0; i < shown; ++i) {
      uint64_t time = i == 0 ? top->head0_time_o : top->head1_time_o;
      uint16_t payload = static_cast<uint16_t>(i == 0 ? top->head0_payload_o : top->head1_payload_o);
      uint16_t seq = static_cast<uint16_t>(i == 0 ? top->head0_seq_o : top->head1_seq_o);
      std::string observed = "head[" + std::to_string(i) + "] time " + hex(time) + " payload " + hex(payload) +
                             " seq " + std::to_string(seq);
      if (i >= queue.size()) failure("head", "no committed entry at head[" + std::to_string(i) + "]", observed);
      const FrontEntry& entry = queue[i];
      if (entry.time != time || entry.payload != payload || entry.seq != seq)
        failure("head", "head[" + std::to_string(i) + "] time " + hex(entry.time) + " payload " + hex(entry.payload) +
                            " seq " + std::to_string(entry.seq) + " (committed in cycle " +
                            std::to_string(entry.commit_cycle) + ")",
                observed);
    }

    // Empty flag and progress of the read side
    bool model_empty = queue.empty();
    if (top->empty_o && !model_empty && queue.front().commit_cycle + kLatency < cycle)
      failure("empty", "fifo_merge_empty_o low, entry seq " + std::to_string(queue.front().seq) +
                           " committed in cycle " + std::to_string(queue.front().commit_cycle),
              "high");
    empty_wrong_ = (!top->empty_o && model_empty) ? empty_wrong_ + 1 : 0;
    if (empty_wrong_ > kLatency) failure("empty", "fifo_merge_empty_o high with nothing committed unpopped", "low");
    bool waiting = !model_empty && shown == 0 && queue.front().commit_cycle + kLatency < cycle;
    stalled_ = waiting ? stalled_ + 1 : 0;
    if (stalled_ > kLatency)
      failure("head", "entry seq " + std::to_string(queue.front().seq) + " at the head", "no valid head entry");

    if (run_start || !pops_enabled || shown == 0) return 0;
    if (std::uniform_real_distribution<double>(0, 1)(rng) >= pop_probability) return 0;
    unsigned pops = 1 + static_cast<unsigned>(rng() % shown);
    popped_ += pops;
    return pops;
  }

  void drive_capture() {
    top->record_fifo_req_i = 0;
    top->record_fifo_seq_i = 0;
    if (!capture_enabled || model.held_count() + model.unpopped().size() == 0 || !hold_valid) return;
    if (capture_request_) {
      top->record_fifo_req_i = 1;
      top->record_fifo_seq_i = capture_seq_;
      return;
    }
    if (rng() % 4) return;
    // Any retained entry from the hold on
    std::vector<FrontEntry> retained = retained_entries();
    if (retained.empty()) return;
    const FrontEntry& entry = retained[rng() % retained.size()];
    capture_request_ = true;
    capture_seq_ = entry.seq;
    capture_expected_ = entry;
    top->record_fifo_req_i = 1;
    top->record_fifo_seq_i = capture_seq_;
  }

  std::vector<FrontEntry> retained_entries();

  void check_capture() {
    if (!capture_enabled) return;
    if (capture_request_ && top->record_gnt_o) {
      capture_granted_.push_back(capture_expected_);
      capture_request_ = false;
    }
    if (top->record_valid_o) {
      if (capture_granted_.empty()) failure("capture", "no capture data before a grant", "fifo_record_valid_o high");
      FrontEntry entry = capture_granted_.front();
      capture_granted_.pop_front();
      if (top->record_time_o != entry.time || top->record_payload_o != entry.payload)
        failure("capture", "seq " + std::to_string(entry.seq) + " time " + hex(entry.time) + " payload " +
                               hex(entry.payload),
                "time " + hex(top->record_time_o) + " payload " + hex(top->record_payload_o));
      ++capture_checked;
    }
  }

  void collect_events() {
    uint32_t bits = top->error_o;
    for (unsigned code = 0; code < kNumLinkErr; ++code)
      if (bits & (1u << code)) rtl_errors_.push_back({cycle, code, epoch_});
    if (top->commit_o) rtl_commits_.push_back({cycle, top->commit_prims_o, 0, 0, false, epoch_});
    if (top->fifo_commit_o)
      rtl_fifo_commits_.push_back({cycle, 0, top->fifo_commit_watermark_o, top->fifo_commit_first_o,
                                   top->fifo_commit_seq_gap_o != 0, epoch_});
  }

  void end_epoch() {
    if (!rtl_errors_.empty())
      failure("error pulse", "no error pulse without a model error",
              "rx_ctrl_error_o bit " + std::to_string(rtl_errors_.front().code) + " in cycle " +
                  std::to_string(rtl_errors_.front().cycle) + " before a run start or reset");
    if (!rtl_commits_.empty() || !rtl_fifo_commits_.empty())
      failure("commit", "no commit pulse without a model commit", "commit pulse before a run start or reset");
    for (size_t j = 0; j < error_matched_.size(); ++j) error_matched_[j] = true;
    error_matched_.resize(model.errors.size(), true);
    first_unmatched_error_ = model.errors.size();
    commit_index_ = model.commits.size();
    fifo_commit_index_ = model.commits.size();
    ++epoch_;
  }

  void match_events() {
    // Error pulses, matched by code within the latency window
    const auto& errors = model.errors;
    if (error_matched_.size() < errors.size()) error_matched_.resize(errors.size(), false);
    for (auto it = rtl_errors_.begin(); it != rtl_errors_.end();) {
      bool matched = false;
      for (size_t j = first_unmatched_error_; j < errors.size(); ++j) {
        if (error_matched_[j] || static_cast<unsigned>(errors[j].code) != it->code) continue;
        if (error_epoch_[j] != it->epoch) continue;
        if (errors[j].cycle + kLatency < it->cycle || errors[j].cycle > it->cycle + kEarly) continue;
        error_matched_[j] = true;
        matched = true;
        break;
      }
      if (matched) {
        it = rtl_errors_.erase(it);
      } else if (it->cycle + kEarly < cycle) {
        failure("error pulse", "no " + std::string(link_err_name(static_cast<LinkErr>(it->code))) +
                                   " error near cycle " + std::to_string(it->cycle),
                "rx_ctrl_error_o bit " + std::to_string(it->code) + " in cycle " + std::to_string(it->cycle));
      } else {
        ++it;
      }
    }
    while (first_unmatched_error_ < errors.size() && error_matched_[first_unmatched_error_]) ++first_unmatched_error_;
    for (size_t j = first_unmatched_error_; j < errors.size(); ++j)
      if (!error_matched_[j] && errors[j].cycle + kLatency < cycle)
        failure("error pulse",
                std::string(link_err_name(errors[j].code)) + " error of model cycle " + std::to_string(errors[j].cycle),
                "no rx_ctrl_error_o pulse within " + std::to_string(kLatency) + " cycles");

    // Commits, in order
    const auto& commits = model.commits;
    while (!rtl_commits_.empty() && commit_index_ < commits.size()) {
      const RtlCommit& seen = rtl_commits_.front();
      const FrontCommitEvent& want = commits[commit_index_];
      if (want.cycle + kLatency < seen.cycle || want.cycle > seen.cycle + kEarly)
        failure("commit", "commit of model cycle " + std::to_string(want.cycle),
                "rx_ctrl_commit_o in cycle " + std::to_string(seen.cycle));
      if (seen.prims != want.prims)
        failure("commit", "rx_ctrl_commit_prims_o " + std::to_string(want.prims) + " for the frame of cycle " +
                              std::to_string(want.cycle),
                std::to_string(seen.prims));
      rtl_commits_.pop_front();
      ++commit_index_;
    }
    if (!rtl_commits_.empty() && rtl_commits_.front().cycle + kEarly < cycle)
      failure("commit", "no commit", "rx_ctrl_commit_o in cycle " + std::to_string(rtl_commits_.front().cycle));
    if (commit_index_ < commits.size() && commits[commit_index_].cycle + kLatency < cycle)
      failure("commit", "rx_ctrl_commit_o for the frame of cycle " + std::to_string(commits[commit_index_].cycle),
              "no commit pulse");

    while (!rtl_fifo_commits_.empty() && fifo_commit_index_ < commits.size()) {
      const RtlCommit& seen = rtl_fifo_commits_.front();
      const FrontCommitEvent& want = commits[fifo_commit_index_];
      if (want.cycle + kLatency < seen.cycle || want.cycle > seen.cycle + kEarly)
        failure("fifo commit", "commit of model cycle " + std::to_string(want.cycle),
                "rx_fifo_commit_o in cycle " + std::to_string(seen.cycle));
      if (seen.watermark != want.watermark || seen.first != want.first || seen.seq_gap != want.seq_gap)
        failure("fifo commit",
                "watermark " + hex(want.watermark) + " first " + hex(want.first) + " seq_gap " +
                    std::to_string(want.seq_gap) + " for the frame of cycle " + std::to_string(want.cycle),
                "watermark " + hex(seen.watermark) + " first " + hex(seen.first) + " seq_gap " +
                    std::to_string(seen.seq_gap));
      rtl_fifo_commits_.pop_front();
      ++fifo_commit_index_;
    }
    if (!rtl_fifo_commits_.empty() && rtl_fifo_commits_.front().cycle + kEarly < cycle)
      failure("fifo commit", "no commit", "rx_fifo_commit_o in cycle " + std::to_string(rtl_fifo_commits_.front().cycle));
    if (fifo_commit_index_ < commits.size() && commits[fifo_commit_index_].cycle + kLatency < cycle)
      failure("fifo commit", "rx_fifo_commit_o for the frame of cycle " + std::to_string(commits[fifo_commit_index_].cycle),
              "no commit pulse");
  }

  void check_states() {
    FrontWatermark watermark{true, top->watermark_valid_o != 0, top->watermark_o};
    std::string why = watermark_tracker_.observe(
        cycle, model.watermark_history, watermark,
        [](const FrontWatermark& a, const FrontWatermark& b) { return a == b; }, watermark_text);
    if (!why.empty()) failure("watermark", why.substr(0, why.find(", observed")), why.substr(why.find("observed") + 9));

    std::vector<FrontGap> gaps;
    const uint64_t starts[4] = {top->gap0_start_o, top->gap1_start_o, top->gap2_start_o, top->gap3_start_o};
    const uint64_t stops[4] = {top->gap0_stop_o, top->gap1_stop_o, top->gap2_stop_o, top->gap3_stop_o};
    for (unsigned g = 0; g < 4; ++g) {
      if (!((top->gap_valid_o >> g) & 1)) continue;
      FrontGap gap;
      gap.open = (top->gap_open_o >> g) & 1;
      gap.start = starts[g];
      gap.stop = stops[g];
      gaps.push_back(gap);
    }
    why = gap_tracker_.observe(cycle, model.gap_history, gaps, gaps_equal, gap_text, gaps_plausible);
    if (!why.empty()) failure("gaps", why.substr(0, why.find(", observed")), why.substr(why.find("observed") + 9));
  }

  void drain_events() {
    for (uint64_t i = 0; i < kLatency + kEarly + 2; ++i) step();
  }

  VerilatedContext* context_;
  std::string name_;
  std::deque<LinkRecord> history_;
  std::vector<RtlPulse> rtl_errors_;
  std::deque<RtlCommit> rtl_commits_;
  std::deque<RtlCommit> rtl_fifo_commits_;
  std::vector<bool> error_matched_;
  size_t first_unmatched_error_ = 0;
  size_t commit_index_ = 0;
  size_t fifo_commit_index_ = 0;
  std::vector<uint64_t> error_epoch_;
  std::vector<uint64_t> commit_epoch_;
  uint64_t epoch_ = 0;
  unsigned empty_wrong_ = 0;
  unsigned stalled_ = 0;
  StateTracker<FrontWatermark> watermark_tracker_;
  StateTracker<std::vector<FrontGap>> gap_tracker_;
  bool capture_request_ = false;
  uint16_t capture_seq_ = 0;
  FrontEntry capture_expected_;
  std::deque<FrontEntry> capture_granted_;
};

// Entries the FIFO must still hold: popped but held, and not yet popped.
std::vector<FrontEntry> Bench::retained_entries() {
  return std::vector<FrontEntry>(model.held().begin(), model.held().end());
}

// SETUP SHARED BY THE TESTS

uint64_t random_preset(Bench& bench) {
  switch (bench.rng() % 3) {
    case 0: return kCoarseMask - 3000 - bench.rng() % 20000;  // coarse wrap inside the test
    case 1: return 20000 + bench.rng() % 1000000;
    default: return bench.rng() & kCoarseMask;
  }
}

PhyConfig link_config(Bench& bench, double rate) {
  PhyConfig config;
  config.source_id = kSourceId;
  config.offset = bench.config.offset;
  config.rate = rate;
  config.arrival_window = bench.config.arrival_window;
  config.first_seq = static_cast<uint16_t>(bench.rng());
  return config;
}

void start(Bench& bench, const PhyConfig& link, uint64_t preset) {
  bench.phy = std::make_unique<LinkPhy>(link, bench.rng());
  bench.phy_enabled = false;
  bench.reset(4);
  bench.run(3);
  bench.run_start(preset);
  bench.sync_phy();
  bench.phy_enabled = true;
}

// Faults spaced so that each one decides exactly one frame.
void inject_spaced(Bench& bench, const std::vector<PhyFault>& faults, unsigned count, uint64_t spacing,
                   std::vector<uint64_t>* per_fault = nullptr) {
  for (unsigned i = 0; i < count; ++i) {
    PhyFault fault = faults[bench.rng() % faults.size()];
    bench.phy->inject(fault);
    if (per_fault) (*per_fault)[static_cast<unsigned>(fault)]++;
    bench.run(spacing + bench.rng() % spacing);
  }
}

// TESTS

void test_clean_random(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % (2 * kOffsetLimit + 1)) - kOffsetLimit;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.22 + 0.15 * std::uniform_real_distribution<double>(0, 1)(bench.rng));
  link.arrival_delay = static_cast<unsigned>(bench.rng() % 400);
  link.burst_probability = 0.001;
  link.idle_in_frame = 0.04;
  link.lazy_watermark = 0.25;
  link.batch = 1 + static_cast<unsigned>(bench.rng() % 14);
  link.max_wait = static_cast<unsigned>(bench.rng() % 10);
  link.heartbeat_idle = 8 + static_cast<unsigned>(bench.rng() % 25);
  start(bench, link, random_preset(bench));
  for (int phase = 0; phase < 12; ++phase) {
    bench.pops_enabled = true;
    bench.pop_probability = 0.3 + 0.7 * std::uniform_real_distribution<double>(0, 1)(bench.rng);
    bench.run(3000);
    bench.pops_enabled = false;  // read side stalls for a while
    bench.run(100 + bench.rng() % 300);
  }
  bench.pops_enabled = true;
  bench.drain(600);
  for (unsigned code = 0; code < kNumLinkErr; ++code) bench.expect_count(static_cast<LinkErr>(code), 0);
  if (bench.model.committed_prims < 5000)
    bench.failure("stimulus intent", "at least 5000 primitives committed", std::to_string(bench.model.committed_prims));
  bench.pass();
}

void test_clean_burst(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % 20000) - 10000;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.3);
  link.burst_probability = 0.004;
  link.burst_length = 64;
  link.batch = 14;
  link.max_wait = 0;
  link.heartbeat_idle = 32;
  link.equal_time_probability = 0.2;
  start(bench, link, random_preset(bench));
  bench.pop_probability = 1.0;
  bench.run(40000);
  bench.drain(800);
  for (unsigned code = 0; code < kNumLinkErr; ++code) bench.expect_count(static_cast<LinkErr>(code), 0);
  bench.pass();
}

// Isolated bursts of 64 on top of the 10 MHz load, in the three shapes, with the lag of each step up to the
// committed watermark. The link needs at least 2 x 64 + 4 x 5 = 148 cycles for 64 primitives in frames of 14,
// and the watermark follows a good trailer by the receiver's four stages and the FIFO's register.
void test_burst_lag(Bench& bench) {
  constexpr unsigned kBursts = 24;
  constexpr uint64_t kLinkFloor = 2 * 64 + 4 * 5;
  constexpr uint64_t kTrailerToWatermark = 5;
  struct Shape {
    const char* name;
    bool spread;
    bool equal;
    double rate;
  };
  const Shape shapes[] = {{"link rate", true, false, 14.0 / 32.0},
                          {"one per cycle", true, false, 1.0},
                          {"one time stamp", false, true, 1.0}};
  FrontConfig config;
  bench.configure(config);
  for (const Shape& shape : shapes) {
    PhyConfig link = link_config(bench, 10.0 / 96.0);
    link.burst_spread = shape.spread;
    link.burst_equal = shape.equal;
    link.burst_rate = shape.rate;
    link.equal_time_probability = 0;  // the watermark then passes the last burst time at that frame's commit
    start(bench, link, random_preset(bench));
    bench.pop_probability = 1.0;
    uint64_t link_worst = 0, link_sum = 0, lag_worst = 0, lag_sum = 0;
    for (unsigned b = 0; b < kBursts; ++b) {
      bench.run(1500 + bench.rng() % 500);
      bench.phy->start_burst();
      bench.step();
      const std::vector<uint64_t>& times = bench.phy->burst_times();
      if (times.empty()) bench.failure("stimulus intent", "a burst started", "no burst primitive");
      std::vector<bool> covered;
      size_t done = 0;
      uint64_t burst_lag = 0;
      uint64_t watermark_at = 0;
      const uint64_t start_now = times.front() >> 8;
      for (uint64_t guard = 0; done < 64 || watermark_at == 0; ++guard) {
        if (guard > 4000) bench.failure(std::string("burst ") + std::to_string(b) + " of " + shape.name,
                                        "every burst primitive below the watermark within 4000 cycles", "not yet");
        if (times.size() > 64) bench.failure("stimulus intent", "64 burst primitives", std::to_string(times.size()));
        covered.resize(times.size(), false);
        const uint64_t watermark = bench.top->watermark_o;
        const bool valid = bench.top->watermark_valid_o;
        for (size_t i = 0; i < times.size() && valid; ++i)
          if (!covered[i] && time_diff(watermark, times[i]) > 0) {
            covered[i] = true;
            ++done;
            burst_lag = std::max(burst_lag, ((bench.now - (times[i] >> 8)) & kCoarseMask));
          }
        if (valid && watermark_at == 0 && bench.phy->burst_sent() && times.size() == 64 &&
            time_diff(watermark, times.back()) > 0) {
          watermark_at = bench.now;
          const uint64_t carry = (bench.phy->burst_trailer_now() - start_now) & kCoarseMask;
          const uint64_t commit = (bench.now - bench.phy->burst_trailer_now()) & kCoarseMask;
          if (carry < kLinkFloor)
            bench.failure(std::string("burst of ") + shape.name, "link carry time >= " + std::to_string(kLinkFloor),
                          std::to_string(carry));
          if (commit != kTrailerToWatermark)
            bench.failure(std::string("burst of ") + shape.name,
                          "watermark " + std::to_string(kTrailerToWatermark) + " cycles after the trailer",
                          std::to_string(commit) + " cycles");
          link_worst = std::max(link_worst, carry);
          link_sum += carry;
        }
        bench.step();
      }
      lag_worst = std::max(lag_worst, burst_lag);
      lag_sum += burst_lag;
    }
    std::printf("FIGURE link carry time of a burst of 64, %s (cycles) = %.1f mean, %" PRIu64 " worst (floor %" PRIu64
                ")\n",
                shape.name, static_cast<double>(link_sum) / kBursts, link_worst, kLinkFloor);
    std::printf("FIGURE good trailer to committed watermark, %s (cycles) = %" PRIu64 "\n", shape.name,
                kTrailerToWatermark);
    std::printf("FIGURE watermark lag of a burst primitive, %s (cycles) = %.1f mean, %" PRIu64 " worst\n",
                shape.name, static_cast<double>(lag_sum) / kBursts, lag_worst);
  }
  bench.drain(600);
  for (unsigned code = 0; code < kNumLinkErr; ++code) bench.expect_count(static_cast<LinkErr>(code), 0);
  bench.pass();
}

void test_worked_example(Bench& bench) {
  FrontConfig config;
  bench.configure(config);
  std::vector<PhyPrim> prims = {{0x000000123456ULL, 0xBEEF}};
  std::vector<uint32_t> words = LinkPhy::frame_words(3, 1, prims, 0x000000123456ULL);
  const uint32_t table[6] = {0x10030001, 0x00000012, 0x3456BEEF, 0x20000000, 0x00123456, 0x72F81301};
  for (unsigned i = 0; i < 6; ++i)
    if (words.size() != 6 || words[i] != table[i])
      bench.failure("encoder", "word " + std::to_string(i) + " " + hex(table[i]) + " of the worked example",
                    words.size() == 6 ? hex(words[i]) : "frame of " + std::to_string(words.size()) + " words");
  bench.reset(4);
  bench.run(2);
  bench.run_start(0x1200);
  bench.queue_frame(words);
  bench.pops_enabled = false;
  bench.run(40);
  if (bench.model.unpopped().size() != 1 || bench.model.unpopped()[0].time != 0x123456 ||
      bench.model.unpopped()[0].payload != 0xBEEF)
    bench.failure("model", "one committed entry at 0x123456 with payload 0xbeef", "something else in the model");
  if (!(bench.top->head_valid_o & 1) || bench.top->head0_time_o != 0x123456 || bench.top->head0_payload_o != 0xBEEF ||
      bench.top->head0_seq_o != 0)
    bench.failure("head", "entry time 0x123456 payload 0xbeef seq 0", "time " + hex(bench.top->head0_time_o));
  bench.drain(40);
  bench.pass();
}

void test_err_crc(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % 100000) - 50000;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.2);
  link.idle_in_frame = 0.03;
  start(bench, link, random_preset(bench));
  bench.run(500);
  inject_spaced(bench, {PhyFault::Crc, PhyFault::CrcPayload}, 60, 120);
  bench.drain(400);
  bench.expect_count(LinkErr::Crc, 60);
  bench.pass();
}

void test_err_malformed(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % 100000) - 50000;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.25);
  link.idle_in_frame = 0.03;
  start(bench, link, random_preset(bench));
  bench.run(500);
  const std::vector<PhyFault> faults = {PhyFault::HeaderReserved,   PhyFault::HeaderId,      PhyFault::UnknownKind,
                                        PhyFault::HeartbeatReserved, PhyFault::HeaderInFrame, PhyFault::Truncated,
                                        PhyFault::HeartbeatAfterWordA, PhyFault::DataForTrailer, PhyFault::Fifteenth};
  // every variant at least four times, then a random mix
  for (PhyFault fault : faults)
    for (int i = 0; i < 4; ++i) {
      bench.phy->inject(fault);
      bench.run(120 + bench.rng() % 120);
    }
  inject_spaced(bench, faults, 40, 120);
  bench.drain(400);
  bench.expect_count(LinkErr::Malformed, faults.size() * 4 + 40);
  bench.expect_count(LinkErr::Crc, 0);
  bench.pass();
}

void test_err_order(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % 100000) - 50000;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.35);
  link.batch = 1;  // back-to-back frames, so the watermark of one frame meets the next frame at once
  link.max_wait = 0;
  start(bench, link, random_preset(bench));
  bench.run(500);
  unsigned injected = 0;
  for (int i = 0; i < 20; ++i) {
    bench.phy->inject(PhyFault::OrderBelowWatermark, 1);  // one fine step below the previous frame
    ++injected;
    bench.run(120 + bench.rng() % 120);
  }
  inject_spaced(bench, {PhyFault::OrderInFrame, PhyFault::OrderBelowWatermark, PhyFault::OrderHeartbeatLow}, 50, 120);
  injected += 50;
  bench.drain(400);
  bench.expect_count(LinkErr::Order, injected);
  bench.pass();
}

void test_err_range(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % 100000) - 50000;
  config.arrival_window = 1000 + static_cast<uint32_t>(bench.rng() % 16000);
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.2);
  link.arrival_delay = static_cast<unsigned>(bench.rng() % 200);
  start(bench, link, random_preset(bench));
  bench.run(500);
  inject_spaced(bench, {PhyFault::RangeFuture, PhyFault::RangePast, PhyFault::RangeHeartbeatFuture}, 60, 120);

  // Both limits, with a margin of a few cycles either side
  bench.stop_link();
  uint16_t seq = bench.phy->next_seq();
  auto single = [&](int64_t ahead) {
    uint64_t time = coarse_time(bench.now + 2 + static_cast<uint64_t>(ahead)) + 128;  // word B arrives 2 cycles on
    bench.queue_frame(bench.frame(seq++, {{time, 0x5A5A}}, time));
    bench.run(80);
  };
  const int64_t window = config.arrival_window;
  single(55);
  single(75);
  single(-window - 12);
  bench.run(config.arrival_window + 20);  // the watermark turns invalid, so the next frame is not order checked
  single(-window + 12);
  bench.phy->set_seq(seq);
  bench.sync_phy();
  bench.phy_enabled = true;
  bench.run(1000);
  bench.drain(600);
  bench.expect_count(LinkErr::Range, 62);
  bench.expect_count(LinkErr::Order, 0);
  bench.pass();
}

void test_err_overflow(Bench& bench) {
  FrontConfig config;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.4);
  link.batch = 6;
  start(bench, link, random_preset(bench));
  for (int round = 0; round < 3; ++round) {
    bench.pops_enabled = false;
    uint64_t limit = bench.cycle + 6000;
    uint64_t overflows = bench.model.error_count[static_cast<unsigned>(LinkErr::Overflow)];
    while (bench.model.error_count[static_cast<unsigned>(LinkErr::Overflow)] < overflows + 8 && bench.cycle < limit)
      bench.step();
    bench.run(300);
    // Silence the link before the read side starts again, so that no write meets a freshly freed entry
    bench.phy->silence(300);
    bench.finish_frame();
    bench.pops_enabled = true;
    bench.pop_probability = 1.0;
    bench.run(1400);
    // The level is compared on a quiet link, because a commit reaches it a few cycles late
    bench.phy->silence(100);
    bench.finish_frame();
    bench.run(20);
    bench.check_level();
  }
  bench.drain(400);
  if (bench.model.error_count[static_cast<unsigned>(LinkErr::Overflow)] < 24)
    bench.failure("stimulus intent", "at least 24 overflow errors in the model",
                  std::to_string(bench.model.error_count[static_cast<unsigned>(LinkErr::Overflow)]));
  bench.pass();
}

void test_err_overflow_hold(Bench& bench) {
  FrontConfig config;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.4);
  start(bench, link, random_preset(bench));
  bench.hold_valid = true;
  bench.hold = 0;
  bench.capture_enabled = true;
  bench.pop_probability = 1.0;
  uint64_t limit = bench.cycle + 6000;
  while (bench.model.error_count[static_cast<unsigned>(LinkErr::Overflow)] < 8 && bench.cycle < limit) bench.step();
  bench.run(300);
  bench.phy->silence(400);
  bench.finish_frame();
  bench.run(100);
  bench.check_level();
  bench.capture_enabled = false;
  bench.run(50);
  bench.hold_valid = false;
  bench.run(200);
  bench.check_level();
  bench.run(2000);
  bench.drain(400);
  if (bench.model.error_count[static_cast<unsigned>(LinkErr::Overflow)] < 8)
    bench.failure("stimulus intent", "at least 8 overflow errors in the model",
                  std::to_string(bench.model.error_count[static_cast<unsigned>(LinkErr::Overflow)]));
  bench.pass();
}

void test_err_sequence(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % 100000) - 50000;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.2);
  link.first_seq = 0xFFF0;  // the first frames cross 0xFFFF to 0 without an error
  start(bench, link, random_preset(bench));
  bench.run(1500);
  unsigned jumps = 0;
  for (int i = 0; i < 30; ++i) {
    bench.phy->inject(PhyFault::SeqSkip);
    ++jumps;
    bench.run(100 + bench.rng() % 200);
  }
  // a jump across the wrap, then an ordinary crossing
  bench.finish_frame();
  bench.phy->set_seq(0xFFFD);
  ++jumps;
  bench.phy->inject(PhyFault::None);
  bench.phy->inject(PhyFault::None);
  bench.phy->inject(PhyFault::SeqSkip, 2);  // 0xFFFE is followed by 0x0001
  ++jumps;
  bench.run(300);
  bench.finish_frame();
  bench.phy->set_seq(0xFFFC);
  ++jumps;
  bench.run(600);
  bench.drain(400);
  bench.expect_count(LinkErr::Sequence, jumps);
  bench.pass();
}

void test_err_mixed(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % (2 * kOffsetLimit + 1)) - kOffsetLimit;
  config.arrival_window = 2000 + static_cast<uint32_t>(bench.rng() % 14000);
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.3);
  link.arrival_delay = static_cast<unsigned>(bench.rng() % 300);
  link.idle_in_frame = 0.03;
  link.lazy_watermark = 0.2;
  link.burst_probability = 0.0005;
  start(bench, link, random_preset(bench));
  bench.run(1000);
  std::vector<PhyFault> faults;
  for (unsigned f = 1; f < static_cast<unsigned>(PhyFault::Count); ++f) faults.push_back(static_cast<PhyFault>(f));
  std::vector<uint64_t> per_fault(static_cast<unsigned>(PhyFault::Count), 0);
  inject_spaced(bench, faults, 150, 100, &per_fault);
  bench.drain(600);
  bench.expect_frame_errors(150 - per_fault[static_cast<unsigned>(PhyFault::SeqSkip)]);
  bench.pass();
}

void test_rollback(Bench& bench) {
  FrontConfig config;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.42);
  link.batch = 14;
  link.max_wait = 30;
  start(bench, link, random_preset(bench));
  bench.run(300);
  // faults at the end of full frames: trailer, last primitive and the word after the heartbeat
  const std::vector<PhyFault> late = {PhyFault::Crc, PhyFault::RangeFuture, PhyFault::DataForTrailer,
                                      PhyFault::OrderHeartbeatLow, PhyFault::RangeHeartbeatFuture};
  for (int i = 0; i < 60; ++i) {
    bench.phy->inject(late[bench.rng() % late.size()]);
    if (bench.rng() % 2) bench.phy->inject(late[bench.rng() % late.size()]);  // two aborted frames in a row
    bench.run(150 + bench.rng() % 100);
  }
  bench.drain(600);
  bench.pass();
}

void test_link_down(Bench& bench) {
  FrontConfig config;
  config.link_timeout = 300 + static_cast<uint32_t>(bench.rng() % 300);
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.15);
  start(bench, link, random_preset(bench));
  bench.run(1000);
  unsigned downs = 0;
  for (int i = 0; i < 6; ++i) {
    bench.finish_frame();
    bench.phy->silence(config.link_timeout + 100 + static_cast<unsigned>(bench.rng() % 800));
    bench.run(20);
    bench.phy->set_seq(static_cast<uint16_t>(bench.rng()));  // the first frame after link-down sets the sequence
    ++downs;
    bench.run(config.link_timeout + 1500);
  }
  // errors on every frame for longer than the timeout, then recovery
  for (int i = 0; i < 2; ++i) {
    uint64_t until = bench.cycle + config.link_timeout + 200;
    while (bench.cycle < until) {
      if (bench.phy->queued_faults() == 0) bench.phy->inject(PhyFault::Crc);
      bench.step();
    }
    ++downs;
    bench.run(800);
  }
  // a link of heartbeat frames only stays up
  bench.phy->config().rate = 0;
  bench.run(3 * config.link_timeout);
  bench.drain(200);  // shorter than the link timeout
  bench.expect_count(LinkErr::Down, downs);
  bench.pass();
}

void test_offset_limits(Bench& bench) {
  for (int pass = 0; pass < 2; ++pass) {
    FrontConfig config;
    config.offset = pass == 0 ? kOffsetLimit : -kOffsetLimit;
    bench.configure(config);
    PhyConfig link = link_config(bench, 0.3);
    link.arrival_delay = static_cast<unsigned>(bench.rng() % 500);
    link.lazy_watermark = 0.2;
    if (pass == 0) {
      start(bench, link, kCoarseMask - 4000);
    } else {
      // a second run with the other offset: static settings change while stopped, then run start
      bench.phy = std::make_unique<LinkPhy>(link, bench.rng());
      bench.phy_enabled = false;
      bench.run(50);
      bench.run_start(15000 + bench.rng() % 100000);
      bench.sync_phy();
      bench.phy_enabled = true;
    }
    bench.run(15000);
    bench.drain(800);
    bench.phy_enabled = false;
  }
  for (unsigned code = 0; code < kNumLinkErr; ++code) bench.expect_count(static_cast<LinkErr>(code), 0);
  bench.pass();
}

void test_run_start_old(Bench& bench) {
  FrontConfig config;
  config.offset = static_cast<int64_t>(bench.rng() % 100000) - 50000;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.3);
  link.arrival_delay = static_cast<unsigned>(bench.rng() % 100);
  start(bench, link, 100000 + bench.rng() % 1000000);
  bench.run(1000);
  // time base jumps forward, back a little, and forward inside the arrival window
  const int64_t jumps[4] = {60000, -200, 1000, 30};
  for (int64_t jump : jumps) {
    while (!bench.phy->in_frame()) bench.step();
    bench.run(3 + bench.rng() % 8);  // run start in the middle of a frame
    bench.run_start(static_cast<uint64_t>(static_cast<int64_t>(bench.now) + jump));
    bench.run(600);  // frames of the old time base keep arriving
    bench.sync_phy();
    bench.run(2000);
  }
  // run start in the cycle of a header
  bench.run_start_on_header = true;
  bench.run_start_preset = bench.now + 5000;
  bench.run(200);
  if (bench.run_start_on_header) bench.failure("stimulus", "a header within 200 cycles", "none");
  bench.sync_phy();
  bench.run(1000);
  bench.drain(400);
  bench.pass();
}

void test_reset_midframe(Bench& bench) {
  FrontConfig config;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.3);
  start(bench, link, random_preset(bench));
  bench.run(1000);
  for (int i = 0; i < 8; ++i) {
    while (!bench.phy->in_frame()) bench.step();
    bench.run(2 + bench.rng() % 10);
    bench.reset(1 + static_cast<unsigned>(bench.rng() % 4));
    bench.phy->restart();  // header in the first cycle after reset
    bench.phy_now = bench.now;
    bench.run(1500 + bench.rng() % 1000);
    if (i % 3 == 2) {
      bench.run_start(random_preset(bench));
      bench.sync_phy();
      bench.run(1000);
    }
  }
  bench.drain(400);
  for (unsigned code = 0; code < kNumLinkErr; ++code) bench.expect_count(static_cast<LinkErr>(code), 0);
  bench.pass();
}

void test_random_init(Bench& bench) {
  FrontConfig config;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.3);
  link.idle_in_frame = 0.05;
  bench.phy = std::make_unique<LinkPhy>(link, bench.rng());
  // one reset cycle, then a header at once, with no run start
  bench.phy_enabled = false;
  bench.reset(1);
  bench.phy->restart();
  bench.phy_now = bench.now;
  bench.phy_enabled = true;
  bench.run(6000);
  inject_spaced(bench, {PhyFault::Crc, PhyFault::HeaderId, PhyFault::OrderInFrame}, 20, 100);
  bench.drain(400);
  bench.expect_frame_errors(20);
  bench.pass();
}

void test_wm_invalid(Bench& bench) {
  FrontConfig config;
  config.arrival_window = 600;
  config.link_timeout = 2000;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.2);
  start(bench, link, random_preset(bench));
  bench.run(1500);
  bench.stop_link();
  uint16_t seq = bench.phy->next_seq();

  // A heartbeat 50 cycles ahead, then silence past the arrival window
  uint64_t base = bench.now;
  bench.queue_frame(bench.frame(seq++, {{coarse_time(base - 2) + 17, 0x1111}}, coarse_time(base + 50)));
  bench.run(config.arrival_window + 20);
  if (bench.model.watermark().valid) bench.failure("model", "watermark invalid after the arrival window", "valid");
  // A primitive below the stale watermark is not an order error, and the new watermark is not raised by the old one
  uint64_t time = coarse_time(base + 40);
  bench.queue_frame(bench.frame(seq++, {{time, 0x2222}}, time));
  bench.run(40);
  if (!bench.model.watermark().valid || bench.model.watermark().value != time)
    bench.failure("model", "watermark " + hex(time) + " after the frame", watermark_text(bench.model.watermark()));

  // An error while the watermark is invalid starts its gap at now minus the arrival window
  bench.run(config.arrival_window + 20);
  std::vector<uint32_t> bad = bench.frame(seq++, {{coarse_time(bench.now - 1), 0x3333}}, coarse_time(bench.now));
  bad.back() ^= 0x10;
  bench.queue_frame(bad);
  bench.run(100);
  bench.queue_frame(bench.frame(seq++, {{coarse_time(bench.now - 1), 0x4444}}, coarse_time(bench.now)));
  bench.run(100);

  // Link-down with the watermark invalid
  bench.run(config.link_timeout + 100);
  bench.queue_frame(bench.frame(seq++, {}, coarse_time(bench.now)));
  bench.run(100);

  // Live traffic again
  bench.phy->set_seq(seq);
  bench.sync_phy();
  bench.phy_enabled = true;
  bench.run(3000);
  bench.drain(400);
  bench.expect_count(LinkErr::Order, 0);
  bench.expect_count(LinkErr::Crc, 1);
  bench.expect_count(LinkErr::Down, 1);
  bench.pass();
}

void test_gap_queue(Bench& bench) {
  FrontConfig config;
  bench.configure(config);
  PhyConfig link = link_config(bench, 0.1);
  start(bench, link, random_preset(bench));
  bench.retire_follows_now = false;
  bench.retire = time_wrap(coarse_time(bench.now) - kFine);  // before every gap of this run
  bench.run(500);

  // Five gaps: the fifth extends the fourth
  for (int i = 0; i < 5; ++i) {
    bench.phy->inject(PhyFault::Crc);
    bench.run(200);
  }
  if (bench.model.gaps().size() != 4) bench.failure("model", "four gap entries", std::to_string(bench.model.gaps().size()));
  bench.run(200);
  const std::vector<FrontGap> gaps = bench.model.gaps();
  for (const FrontGap& gap : gaps) {
    // a retire equal to the stop keeps the gap, one step later removes it
    bench.retire = gap.stop;
    bench.run(40);
    bench.retire = time_wrap(gap.stop + 1);
    bench.run(40);
  }
  if (!bench.model.gaps().empty()) bench.failure("model", "no gap left", gap_text(bench.model.gaps()));
  // two errors in a row keep one open gap
  bench.phy->inject(PhyFault::Crc);
  bench.phy->inject(PhyFault::HeaderId);
  bench.run(300);
  bench.phy->inject(PhyFault::SeqSkip, 5);
  bench.run(300);
  bench.retire_follows_now = true;
  bench.run(20000);  // every gap retires as the retire point passes it
  bench.drain(400);
  if (!bench.model.gaps().empty()) bench.failure("model", "no gap left", gap_text(bench.model.gaps()));
  bench.pass();
}

// RANGE EDGE STIMULUS

// Frames right after a run start against the preset watermark, which is valid for the arrival window
// whatever the watermark was before, so a time below it is an order error unless it is out of range
void test_run_start_watermark(Bench& bench) {
  FrontConfig config;
  config.arrival_window = 1000 + static_cast<uint32_t>(bench.rng() % 4000);
  config.offset = static_cast<int64_t>(bench.rng() % 200001) - 100000;
  config.link_timeout = 0xFFFFFF;  // no link-down in the silences
  bench.configure(config);
  bench.reset(4);
  bench.run(3);
  bench.run_start(random_preset(bench));

  enum class Case { HeartbeatBelow, PrimitivesAbove, BelowRange, AtPreset, UnderOldWatermark };
  uint16_t seq = static_cast<uint16_t>(bench.rng());
  uint64_t orders = 0;
  uint64_t ranges = 0;
  uint64_t commits = 0;
  uint64_t committed_prims = 0;
  const uint64_t window = config.arrival_window;
  for (unsigned round = 0; round < 24; ++round) {
    const Case kind = static_cast<Case>(round % 5);
    const bool old_valid = kind == Case::UnderOldWatermark || (round / 5) % 2 == 1;

    // The old watermark, valid and near now, or expired
    if (old_valid) {
      bench.queue_frame(bench.frame(seq++, {}, coarse_time(bench.now + 20)));
      bench.run(40 + bench.rng() % 40);
      ++commits;
    } else {
      bench.run(window + 20 + bench.rng() % 40);
      if (bench.model.watermark().valid) bench.failure("model", "watermark invalid after the arrival window", "valid");
    }

    // A time base moved back puts the old watermark above the preset
    const uint64_t back = 200 + bench.rng() % 300;
    const uint64_t forward = 1 + bench.rng() % 3000;
    const uint64_t preset =
        (kind == Case::UnderOldWatermark ? bench.now - back : bench.now + forward) & kCoarseMask;
    bench.run_start(preset);
    bench.run(bench.rng() % 4);
    const uint64_t base = coarse_time(preset);

    // Elements within 16 words of the header, so their range checks see now below preset + 24
    const uint64_t below = 1 + bench.rng() % ((window - 100) * kFine);
    std::vector<PhyPrim> prims;
    uint64_t heartbeat = 0;
    bool order = false;
    bool range = false;
    switch (kind) {
      case Case::HeartbeatBelow:
        heartbeat = time_wrap(base - below);
        order = true;
        break;
      case Case::PrimitivesAbove:
        for (unsigned i = 0; i < 1 + bench.rng() % 4; ++i)
          prims.push_back({time_wrap(base + i * kFine + bench.rng() % kFine), static_cast<uint16_t>(bench.rng())});
        heartbeat = time_wrap(base - below);
        order = true;
        break;
      case Case::BelowRange:
        heartbeat = time_wrap(base - (window + 100) * kFine - bench.rng() % (1000 * kFine));
        range = true;
        break;
      case Case::AtPreset:
        if (bench.rng() % 2) prims.push_back({base, static_cast<uint16_t>(bench.rng())});
        heartbeat = base;
        break;
      case Case::UnderOldWatermark:
        prims.push_back({time_wrap(base + bench.rng() % (20 * kFine)), static_cast<uint16_t>(bench.rng())});
        heartbeat = time_wrap(base + 20 * kFine);
        break;
    }
    std::vector<uint32_t> words = bench.frame(seq, prims, heartbeat);
    if (order || range) {
      // The trailer of an aborted frame is dropped while hunting, so it is kept from looking like a header.
      if ((words.back() >> 28) == 0x1) words.back() ^= 0x80000000u;
      orders += order ? 1 : 0;
      ranges += range ? 1 : 0;
    } else {
      ++seq;
      ++commits;
      committed_prims += prims.size();
    }
    bench.queue_frame(words);
    bench.run(80);
  }
  bench.drain(200);

  bench.expect_count(LinkErr::Order, orders);
  bench.expect_count(LinkErr::Range, ranges);
  for (LinkErr code : {LinkErr::Crc, LinkErr::Malformed, LinkErr::Overflow, LinkErr::Sequence, LinkErr::Down})
    bench.expect_count(code, 0);
  if (bench.model.committed_prims != committed_prims)
    bench.failure("stimulus intent", std::to_string(committed_prims) + " primitives committed in the model",
                  std::to_string(bench.model.committed_prims));
  std::printf("run start watermark: %" PRIu64 " commits, %" PRIu64 " order errors, %" PRIu64 " range errors\n", commits,
              orders, ranges);
  bench.pass();
}

enum class EdgeBound { Early, Late };
enum class EdgeOutcome { Commit, Range, Order };
enum class EdgeWrap { None, EarlyLimit, LateLimit, FirstFrames };  // where the coarse count wraps

struct EdgeElement {
  EdgeBound bound;
  int64_t delta;  // fine steps from the bound, negative is earlier
};

struct EdgeFrame {
  std::vector<EdgeElement> prims;
  EdgeElement heartbeat;
};

const char* edge_outcome_name(EdgeOutcome outcome) {
  switch (outcome) {
    case EdgeOutcome::Commit: return "commit";
    case EdgeOutcome::Range: return "range error";
    case EdgeOutcome::Order: return "order error";
  }
  return "?";
}

// Frames on the range limits, each checked against the outcome it was built for
class EdgeSender {
 public:
  explicit EdgeSender(Bench& bench) : bench_(bench) {}

  static constexpr uint64_t kSlot = 48;  // cycles from one header to the next

  // The preset watermark stays valid for the arrival window after a run start
  void run_start(uint64_t preset) {
    bench_.run_start(preset);
    watermark_valid_ = true;
    watermark_ = coarse_time(preset);
    seq_ = static_cast<uint16_t>(bench_.rng());
  }

  // Silence past the arrival window
  void expire_watermark() {
    bench_.run(bench_.config.arrival_window + 40);
    watermark_valid_ = false;
  }

  void send(const EdgeFrame& frame) {
    // Word positions with idle cycles, all within 32 cycles of the header
    const size_t count = frame.prims.size();
    unsigned spare = 31 - static_cast<unsigned>(2 * count + 4);
    auto idle = [&]() {
      unsigned cycles = 0;
      while (spare > 0 && bench_.rng() % 10 < 3) {
        ++cycles;
        --spare;
      }
      return cycles;
    };
    std::vector<unsigned> position_a(count);
    std::vector<unsigned> position_b(count);
    unsigned position = 0;
    for (size_t i = 0; i < count; ++i) {
      position += 1 + idle();
      position_a[i] = position;
      position += 1 + idle();
      position_b[i] = position;
    }
    const unsigned position_heartbeat = position + 1 + idle();
    const unsigned position_data = position_heartbeat + 1 + idle();
    const unsigned position_trailer = position_data + 1 + idle();

    // Times from the now of two cycles after each element's last word
    const uint64_t base = bench_.now;
    auto element_time = [&](const EdgeElement& element, unsigned last_word) {
      uint64_t start = coarse_time(base + last_word + 2);
      uint64_t bound = element.bound == EdgeBound::Early
                           ? start - static_cast<uint64_t>(bench_.config.arrival_window) * kFine
                           : start + 64 * kFine;
      return time_wrap(bound + static_cast<uint64_t>(element.delta));
    };
    std::vector<PhyPrim> prims;
    for (size_t i = 0; i < count; ++i)
      prims.push_back({element_time(frame.prims[i], position_b[i]), static_cast<uint16_t>(bench_.rng())});
    const uint64_t heartbeat = element_time(frame.heartbeat, position_data);

    // Intended outcome, element by element in link order
    EdgeOutcome outcome = EdgeOutcome::Commit;
    auto judge = [&](const EdgeElement& element, uint64_t time) {
      if (outcome != EdgeOutcome::Commit) return;
      bool beyond = element.bound == EdgeBound::Early ? element.delta < 0 : element.delta > 0;
      if (beyond)
        outcome = EdgeOutcome::Range;
      else if (watermark_valid_ && time_diff(time, watermark_) < 0)
        outcome = EdgeOutcome::Order;
    };
    for (size_t i = 0; i < count; ++i) {
      if (i > 0 && time_diff(prims[i].time, prims[i - 1].time) < 0)
        bench_.failure("stimulus", "primitives of a frame in time order", "primitive " + std::to_string(i) + " older");
      judge(frame.prims[i], prims[i].time);
    }
    judge(frame.heartbeat, heartbeat);

    std::vector<uint32_t> words = bench_.frame(seq_, prims, heartbeat);
    // The trailer of an aborted frame is dropped while hunting, so it is kept from looking like a header.
    if (outcome != EdgeOutcome::Commit && (words.back() >> 28) == 0x1) words.back() ^= 0x80000000u;

    std::vector<PhyWord> script(position_trailer + 1);
    std::vector<unsigned> positions = {0};
    for (size_t i = 0; i < count; ++i) {
      positions.push_back(position_a[i]);
      positions.push_back(position_b[i]);
    }
    positions.insert(positions.end(), {position_heartbeat, position_data, position_trailer});
    for (size_t i = 0; i < words.size(); ++i) {
      PhyWord& word = script[positions[i]];
      word.valid = true;
      word.ctrl = i == 0 || i + 3 == words.size() || i + 1 == words.size();
      word.data = words[i];
    }

    if (!bench_.script.empty()) bench_.failure("stimulus", "an empty link script before a frame", "words left");
    const size_t errors_before = bench_.model.errors.size();
    const size_t commits_before = bench_.model.commits.size();
    bench_.script.insert(bench_.script.end(), script.begin(), script.end());
    bench_.run(kSlot);

    // The model must decide the frame as it was built
    std::string decided;
    for (size_t i = errors_before; i < bench_.model.errors.size(); ++i)
      decided += std::string(decided.empty() ? "" : ", ") + link_err_name(bench_.model.errors[i].code) + " error";
    for (size_t i = commits_before; i < bench_.model.commits.size(); ++i)
      decided += std::string(decided.empty() ? "" : ", ") + "commit of " +
                 std::to_string(bench_.model.commits[i].prims);
    const std::string intended =
        outcome == EdgeOutcome::Commit ? "commit of " + std::to_string(count) : edge_outcome_name(outcome);
    if (decided != intended)
      bench_.failure("stimulus intent", "model decides the frame of cycle " + std::to_string(bench_.cycle - kSlot) +
                                            " as " + intended,
                     decided.empty() ? "nothing" : decided);

    if (outcome == EdgeOutcome::Commit) {
      uint64_t watermark = heartbeat;
      if (count > 0) watermark = time_max(watermark, prims.back().time);
      if (watermark_valid_) watermark = time_max(watermark, watermark_);
      watermark_ = watermark;
      watermark_valid_ = true;
      seq_ = static_cast<uint16_t>(seq_ + 1);
      ++commits;
      committed_prims += count;
    } else if (outcome == EdgeOutcome::Range) {
      ++range_errors;
    } else {
      ++order_errors;
    }
  }

  uint64_t commits = 0;
  uint64_t committed_prims = 0;
  uint64_t range_errors = 0;
  uint64_t order_errors = 0;

 private:
  Bench& bench_;
  uint16_t seq_ = 0;
  bool watermark_valid_ = true;
  uint64_t watermark_ = 0;
};

EdgeFrame edge_frame(std::initializer_list<EdgeElement> prims, EdgeElement heartbeat) {
  return EdgeFrame{std::vector<EdgeElement>(prims), heartbeat};
}

// Up to four primitives and the heartbeat on one limit, each on it or one step to either side
EdgeFrame edge_random(Bench& bench, EdgeBound bound) {
  const int64_t steps[4] = {0, 0, -1, 1};
  EdgeFrame frame;
  unsigned count = static_cast<unsigned>(bench.rng() % 5);
  for (unsigned i = 0; i < count; ++i) frame.prims.push_back({bound, steps[bench.rng() % 4]});
  frame.heartbeat = {bound, steps[bench.rng() % 4]};
  return frame;
}

void test_range_edge(Bench& bench) {
  const EdgeBound early = EdgeBound::Early;
  const EdgeBound late = EdgeBound::Late;
  const uint32_t kMaxWindow = 0xFFFFFF;
  constexpr unsigned kEarlyFrames = 14;
  constexpr unsigned kLateFrames = 16;
  constexpr uint64_t kPreFrames = 4;

  struct Round {
    uint32_t window;
    int64_t offset;
    EdgeWrap wrap;
  };
  std::vector<Round> rounds = {
      {1000, 0, EdgeWrap::None},
      {1001, kOffsetLimit - 1, EdgeWrap::EarlyLimit},
      {4097, -kOffsetLimit, EdgeWrap::LateLimit},
      {16384, -1, EdgeWrap::None},
      {777, kOffsetLimit, EdgeWrap::FirstFrames},
      {65535, -kOffsetLimit + 1, EdgeWrap::EarlyLimit},
      {kMaxWindow, 12345, EdgeWrap::None},
      {kMaxWindow - 1, -54321, EdgeWrap::FirstFrames},
  };
  for (int i = 0; i < 3; ++i) {
    int64_t offset = static_cast<int64_t>(bench.rng() % (2 * kOffsetLimit + 1)) - kOffsetLimit;
    if (i == 0 && offset % 2 == 0) offset += offset > 0 ? -1 : 1;  // odd, inside the limits
    rounds.push_back(
        {500 + static_cast<uint32_t>(bench.rng() % 30000), offset, static_cast<EdgeWrap>(bench.rng() % 4)});
  }

  EdgeSender sender(bench);
  bench.reset(4);
  bench.run(3);
  for (const Round& round : rounds) {
    FrontConfig config;
    config.arrival_window = round.window;
    config.offset = round.offset;
    config.link_timeout = 0xFFFFFF;  // no link-down in the silences
    config.range_margin = 0;
    bench.configure(config);
    // A window near 2^24 cycles is too long to wait out, so its early limit meets only the preset watermark.
    const bool full = round.window < kMaxWindow - 1;

    // Preset that puts a wrap of the coarse count inside the chosen phase
    const uint64_t pre = kPreFrames * EdgeSender::kSlot;
    const uint64_t early_start = pre + round.window + 40;
    const uint64_t late_start = full ? early_start + (kEarlyFrames + 1) * EdgeSender::kSlot : pre;
    const uint64_t jitter = bench.rng() % (6 * EdgeSender::kSlot);
    uint64_t preset = 20000 + bench.rng() % 1000000;
    if (round.wrap == EdgeWrap::EarlyLimit) preset = (1ULL << 40) - (full ? early_start - round.window : 0) - jitter;
    if (round.wrap == EdgeWrap::LateLimit) preset = (1ULL << 40) - late_start - 66 - jitter;
    if (round.wrap == EdgeWrap::FirstFrames) preset = (1ULL << 40) - 2 * EdgeSender::kSlot;
    sender.run_start(preset & kCoarseMask);

    // Early limit against the valid preset watermark, where a time on the limit is an order error
    sender.send(edge_frame({{early, -1}}, {early, 0}));
    sender.send(edge_frame({{early, 0}}, {early, 0}));
    sender.send(edge_frame({}, {early, -1}));
    sender.send(edge_frame({}, {early, 0}));

    if (full) {
      // Early limit with the watermark expired
      sender.expire_watermark();
      sender.send(edge_frame({{early, 0}}, {early, 0}));
      sender.send(edge_frame({{early, -1}}, {early, 0}));
      sender.send(edge_frame({{early, 0}, {early, 0}}, {early, -1}));
      sender.send(edge_frame({}, {early, 0}));
      sender.send(edge_frame({{early, 0}, {early, -1}, {early, 0}}, {early, 0}));
      sender.send(edge_frame({}, {early, -1}));
      sender.send(edge_frame({{early, 1}, {early, 0}}, {early, 1}));
      for (unsigned i = 7; i < kEarlyFrames; ++i) sender.send(edge_random(bench, early));
      sender.send(edge_frame({{early, 0}, {late, 0}}, {late, 0}));
    }

    // Late limit, and the early limit below a valid watermark
    sender.send(edge_frame({{late, 1}}, {late, 0}));
    sender.send(edge_frame({{late, 0}, {late, 0}}, {late, 0}));
    sender.send(edge_frame({{late, 0}}, {late, 1}));
    sender.send(edge_frame({}, {late, 0}));
    sender.send(edge_frame({{early, -1}}, {late, 0}));
    sender.send(edge_frame({{late, 0}, {late, 1}}, {late, 0}));
    sender.send(edge_frame({{late, -1}}, {late, -1}));
    sender.send(edge_frame({{early, 0}}, {late, 0}));
    sender.send(edge_frame({}, {late, 1}));
    for (unsigned i = 9; i < kLateFrames; ++i) sender.send(edge_random(bench, late));
    bench.run(40);
  }
  bench.drain(200);

  bench.expect_count(LinkErr::Range, sender.range_errors);
  bench.expect_count(LinkErr::Order, sender.order_errors);
  for (LinkErr code : {LinkErr::Crc, LinkErr::Malformed, LinkErr::Overflow, LinkErr::Sequence, LinkErr::Down})
    bench.expect_count(code, 0);
  if (bench.model.committed_prims != sender.committed_prims)
    bench.failure("stimulus intent", std::to_string(sender.committed_prims) + " primitives committed in the model",
                  std::to_string(bench.model.committed_prims));
  std::printf("range edge: %zu rounds, %" PRIu64 " commits, %" PRIu64 " range errors, %" PRIu64 " order errors\n",
              rounds.size(), sender.commits, sender.range_errors, sender.order_errors);
  bench.pass();
}

}  // namespace

int sgt_tb::run_test(VerilatedContext* context, const TestArgs& args) {
  uint64_t trace_from = ~0ULL;
  uint64_t trace_to = 0;
  const char* trace = context->commandArgsPlusMatch("trace=");
  if (trace[0] != '\0') {
    char* rest = nullptr;
    trace_from = std::strtoull(trace + 7, &rest, 10);
    trace_to = (rest && *rest == ':') ? std::strtoull(rest + 1, nullptr, 10) : trace_from + 200;
  }
  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"clean_random", test_clean_random},
      {"clean_burst", test_clean_burst},
      {"burst_lag", test_burst_lag},
      {"worked_example", test_worked_example},
      {"err_crc", test_err_crc},
      {"err_malformed", test_err_malformed},
      {"err_order", test_err_order},
      {"err_range", test_err_range},
      {"err_overflow", test_err_overflow},
      {"err_overflow_hold", test_err_overflow_hold},
      {"err_sequence", test_err_sequence},
      {"err_mixed", test_err_mixed},
      {"rollback", test_rollback},
      {"link_down", test_link_down},
      {"offset_limits", test_offset_limits},
      {"run_start_old", test_run_start_old},
      {"reset_midframe", test_reset_midframe},
      {"random_init", test_random_init},
      {"wm_invalid", test_wm_invalid},
      {"gap_queue", test_gap_queue},
      {"range_edge", test_range_edge},
      {"run_start_watermark", test_run_start_watermark},
  };
  const auto* test = find_test(tests, args.test);
  if (test == nullptr) return 1;
  Bench bench(context, args.test, args.seed);
  const CoverageWrite coverage_write(context);
  bench.trace_from = trace_from;
  bench.trace_to = trace_to;
  bench.seed_ = args.seed;
  bench.rng.seed(args.seed * 0x9E3779B97F4A7C15ULL + 17);
  (*test)(bench);
  return 0;
}
