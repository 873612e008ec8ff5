// Cycle, monitors, model checks and set-up of the chained bench.
#include "chain_bench.h"

#include "../common/tb_main.h"

namespace sgt_chain {

// SETTINGS

Settings random_settings(std::mt19937_64& rng, int sources, bool skew) {
  Settings set(sources);
  sgt_tb::randomize(rng, skew, &set);
  return set;
}

// SIDE

Side::Side(Chain& chain, const std::string& side_name, int count, ApbPins pins)
    : name(side_name), sources(count), settings(count), chain_(chain), pins_(pins) {
  apb_port_.connect(pins);
  phy.resize(static_cast<size_t>(count));
  phy_now.assign(static_cast<size_t>(count), 0);
  phy_active.assign(static_cast<size_t>(count), false);
  script.resize(static_cast<size_t>(count));
  for (int s = 0; s < count; ++s) front.push_back(sgt_tb::make_front(s));
}

ApbResult Side::apb(bool write, uint32_t addr, uint32_t data, uint32_t strobe) {
  ApbResult result;
  if (!apb_port_.transfer(write, addr, data, strobe, [this] { chain_.step(); }, &result))
    chain_.fail(name + " APB " + (write ? "write " : "read ") + hex(addr), "PREADY", "none in 64 cycles");
  return result;
}

uint32_t Side::read(uint32_t addr) {
  ApbResult result = apb(false, addr);
  if (result.error) chain_.fail(name + " APB read " + hex(addr), "no PSLVERR", "PSLVERR");
  return result.data;
}

void Side::write(uint32_t addr, uint32_t data) {
  ApbResult result = apb(true, addr, data);
  if (result.error) chain_.fail(name + " APB write " + hex(addr) + " = " + hex(data), "no PSLVERR", "PSLVERR");
}

void Side::configure(const Settings& next) {
  settings = next;
  for (const auto& [address, data] : sgt_tb::static_registers(settings)) write(address, data);
  if (sources == kLocalSources) {
    write(SGT_TX_SOURCE_ID, settings.tx_source_id);
  } else {
    write(SGT_LATENCY, settings.latency);
    write(SGT_SPACING, settings.spacing);
  }
  for (int s = 0; s < sources; ++s) {
    for (const auto& [address, data] : sgt_tb::source_registers(settings, s)) write(address, data);
    sgt_tb::configure_front(settings, s, front[s].get());
  }
  for (int c = 0; c < kConditions; ++c)
    for (const auto& [address, data] : sgt_tb::condition_registers(settings, c)) write(address, data);
  write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  write(SGT_CONTROL, SGT_CONTROL_RUN | (settings.trigger_enable ? SGT_CONTROL_TRIGGER_EN : 0u));
}

void Side::reset() {
  runs.clear();
  for (int s = 0; s < sources; ++s) phy_active[s] = false;
  settings = Settings(sources);
  rst_low_ = true;
  for (int i = 0; i < 4; ++i) chain_.step();
  rst_low_ = false;
  reset_tail_ = kResetCycles;
  chain_.step();
  chain_.step();
  now_known = false;
}

void Side::run_start(uint64_t preset) {
  run_start_cycle_ = chain_.cycle;
  pending_preset_ = preset & kCoarseMask;
  start_pulse_ = true;
  chain_.step();
  chain_.step();
  now = pending_preset_;
  now_known = true;
}

void Side::start_sources() {
  for (int s = 0; s < sources; ++s) {
    phy_now[s] = now;
    if (phy[s]) phy[s]->resync();
    phy_active[s] = phy[s] != nullptr;
  }
}

void Side::set_rate(double rate) {
  for (int s = 0; s < sources; ++s)
    if (phy[s]) {
      phy[s]->config().rate = rate;
      phy[s]->config().burst_probability = 0;
    }
}

void Side::begin_cycle(uint64_t cycle, std::vector<PhyWord>* words, bool* pulse, bool* masked) {
  const bool resetting = in_reset();
  *pulse = start_pulse_;
  start_pulse_ = false;
  const bool masked_start = !resetting && cycle >= run_start_cycle_ && cycle < run_start_cycle_ + 2 && !runs.empty() &&
                            runs.back().start_cycle > cycle;
  if (*pulse) {
    Run next;
    next.settings = settings;
    next.preset = pending_preset_;
    next.start_cycle = cycle + 2;
    next.decision.configure(settings.decision());
    runs.push_back(std::move(next));
  }
  *masked = *pulse || masked_start || run_start_model(cycle);
  if (!runs.empty() && runs.back().start_cycle == cycle) {
    now = runs.back().preset;
    now_known = true;
    runs.back().decision.run_start(now, cycle);
  }
  words->assign(static_cast<size_t>(sources), PhyWord{});
  for (int s = 0; s < sources; ++s) {
    if (resetting) continue;
    if (!script[s].empty()) {
      (*words)[s] = script[s].front();
      script[s].pop_front();
      continue;
    }
    if (!phy_active[s] || !phy[s]) continue;
    PhyWord word = phy[s]->tick(phy_now[s]);
    phy_now[s] = (phy_now[s] + 1) & kCoarseMask;
    if (!*masked) (*words)[s] = word;
  }
}

void Side::drive_apb() { apb_port_.drive(); }

void Side::sample_apb() {
  if (in_reset() && (*pins_.pready || *pins_.pslverr))
    chain_.fail(chain_.stimulus + ", " + name + " reset", "PREADY and PSLVERR low in reset", "high");
  apb_port_.sample(in_reset());
}

void Side::end_cycle() {
  apb_port_.end_cycle();
  if (!rst_low_ && reset_tail_ > 0) --reset_tail_;
  now = (now + 1) & kCoarseMask;
}

void Side::update_models(uint64_t cycle, const std::vector<PhyWord>& words, bool start_model) {
  const bool resetting = in_reset();
  Run* current = runs.empty() ? nullptr : &runs.back();
  const bool started = current != nullptr && cycle >= current->start_cycle;
  if (current == nullptr && !resetting) return;
  for (int s = 0; s < sources; ++s) {
    FrontendModel& model = *front[s];
    FrontInputs inputs;
    inputs.reset = resetting;
    inputs.run_start = start_model;
    inputs.preset = current != nullptr ? current->preset : 0;
    inputs.now = now;
    inputs.valid = words[s].valid;
    inputs.ctrl = words[s].ctrl;
    inputs.data = words[s].data;
    inputs.pops = static_cast<unsigned>(model.unpopped().size());
    const size_t errors_before = model.errors.size();
    const size_t commits_before = model.commits.size();
    model.step(cycle, inputs);
    if (!model.ambiguities.empty())
      chain_.fail(chain_.stimulus + ", " + name + " source " + std::to_string(s), "a stimulus with one expected result",
                  "ambiguous: " + model.ambiguities.front());
    if (!started || resetting) continue;
    sgt_tb::pass_on(model, s, errors_before, commits_before, now, cycle, {&current->decision}, &current->committed[s]);
  }
  if (started && !resetting) {
    current->decision.tick(now, cycle);
    sgt_tb::track_coverage(current->settings, current->decision, current->committed[current->settings.ref_source],
                           cycle, &current->covered_cycle);
  }
}

std::string Side::outcome_summary() {
  return name + " counters: " + sgt_tb::outcome_counters([this](uint32_t addr) { return read_quiet(addr); });
}

void Side::check_source_counters() {
  const Run& current = runs.back();
  for (int s = 0; s < sources; ++s)
    for (const sgt_tb::CounterExpectation& counter :
         sgt_tb::source_counters(*front[s], s, current.start_cycle, current.decision, false)) {
      const uint32_t got = read(counter.address);
      if (got != static_cast<uint32_t>(counter.value))
        chain_.fail(chain_.stimulus,
                    name + " source " + std::to_string(s) + " " + counter.name + " = " + std::to_string(counter.value),
                    std::to_string(got));
    }
}

// CHAIN

namespace {

ApbPins local_pins(Vtb* top) {
  return ApbPins{&top->local_psel_i,   &top->local_penable_i, &top->local_pwrite_i,
                 &top->local_paddr_i,  &top->local_pwdata_i,  &top->local_pstrb_i,
                 &top->local_prdata_o, &top->local_pready_o,  &top->local_pslverr_o};
}

ApbPins central_pins(Vtb* top) {
  return ApbPins{&top->central_psel_i,   &top->central_penable_i, &top->central_pwrite_i,
                 &top->central_paddr_i,  &top->central_pwdata_i,  &top->central_pstrb_i,
                 &top->central_prdata_o, &top->central_pready_o,  &top->central_pslverr_o};
}

}  // namespace

Chain::Chain(VerilatedContext* context, const std::string& name, uint64_t seed)
    : top(std::make_unique<Vtb>(context)),
      rng(seed),
      local(*this, "Local", kLocalSources, local_pins(top.get())),
      central(*this, "Central", kCentralSources, central_pins(top.get())),
      monitor(tx::TxConfig{}),
      name_(name) {
  sgt_tb::release_reset_syncs(context, 2);
  top->clk_i = 0;
  top->local_rst_ni = 1;
  top->central_rst_ni = 1;
  top->central_m_axis_tready_i = 1;
  top->eval();
}

void Chain::fail(const std::string& what, const std::string& expected, const std::string& observed) {
  std::printf("FAIL %s at cycle %" PRIu64 "\n  stimulus: %s\n  expected: %s\n  observed: %s\n", name_.c_str(), cycle,
              what.c_str(), expected.c_str(), observed.c_str());
  std::fflush(stdout);
  throw Failure();
}

void Chain::pass() {
  std::printf("PASS %s (%" PRIu64 " cycles)\n", name_.c_str(), cycle);
  std::fflush(stdout);
}

void Chain::figure(const std::string& what, double value, const std::string& target) {
  std::printf("FIGURE %s = %g (target %s)\n", what.c_str(), value, target.c_str());
}

void Chain::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) step();
}

void Chain::arm_monitor(uint64_t first_cycle) {
  tx::TxConfig config;
  config.source_id = local.settings.tx_source_id;
  config.queue_depth = queue_depth;
  monitor.set_config(config);
  monitor.restart(first_cycle);
  monitor_armed = true;
}

// A header sent while the write completes may carry either value, so the write is made just after a
// trailer: with the run stopped the queue is empty and the next header is 32 idle cycles away.
void Chain::set_tx_source_id(uint8_t id) {
  while (!top->local_tx_valid_o) step();
  while (top->local_tx_valid_o) step();
  local.write(SGT_TX_SOURCE_ID, id);
  local.settings.tx_source_id = id;
  tx::TxConfig config = monitor.config();
  config.source_id = id;
  monitor.set_config(config);
}

void Chain::step() {
  if (cycle >= watchdog)
    fail(stimulus, "test end within " + std::to_string(watchdog) + " cycles", "watchdog expired");

  std::vector<PhyWord> local_words;
  std::vector<PhyWord> central_words;
  bool local_pulse = false;
  bool local_masked = false;
  bool central_pulse = false;
  bool central_masked = false;
  local.begin_cycle(cycle, &local_words, &local_pulse, &local_masked);
  central.begin_cycle(cycle, &central_words, &central_pulse, &central_masked);

  // Inputs
  top->clk_i = 0;
  top->local_rst_ni = local.reset_pin();
  top->central_rst_ni = central.reset_pin();
  top->local_run_start_i = local_pulse;
  top->central_run_start_i = central_pulse;
  uint32_t ctrl = 0;
  uint32_t valid = sgt_tb::put_link_words(local_words.data(), kLocalSources, top->local_link_data_i, &ctrl);
  top->local_link_valid_i = static_cast<CData>(valid);
  top->local_link_ctrl_i = static_cast<CData>(ctrl);
  valid = sgt_tb::put_link_words(central_words.data(), kCentralSources, top->central_link_data_i, &ctrl);
  top->central_link_valid_i = static_cast<SData>(valid);
  top->central_link_ctrl_i = static_cast<SData>(ctrl);
  top->chain_source_i = static_cast<CData>(chain_source);
  top->chain_connect_i = connected;
  local.drive_apb();
  central.drive_apb();
  top->central_m_axis_tready_i =
      ready_probability >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng) < ready_probability;
  top->contextp()->timeInc(5);
  top->eval();

  // The Local's outbound word is what the Central's source takes at this edge
  PhyWord outbound;
  outbound.valid = top->local_tx_valid_o;
  outbound.ctrl = top->local_tx_ctrl_o;
  outbound.data = top->local_tx_data_o;
  if (connected) {
    if (central_masked && outbound.valid)
      fail(stimulus, "no outbound word while the Central starts its run (bench order)", "word " + hex(outbound.data));
    central_words[chain_source] = outbound;
  }

  local.sample_apb();
  central.sample_apb();
  sample_central(central.in_reset());
  sample_tx();
  if (connect_wanted && !connected && !monitor.in_frame() && !local.in_reset()) {
    connected = true;
    connect_cycle = cycle + 1;
  }

  local.update_models(cycle, local_words, local.run_start_model(cycle));
  central.update_models(cycle, central_words, central.run_start_model(cycle));

  top->clk_i = 1;
  top->contextp()->timeInc(5);
  top->eval();
  local.end_cycle();
  central.end_cycle();
  ++cycle;
}

void Chain::sample_tx() {
  const bool valid = top->local_tx_valid_o;
  if (local.in_reset()) {
    if (valid) fail(stimulus + ", Local reset", "tx_valid_o low in reset", "high");
    local_was_reset_ = true;
    return;
  }
  // A reset cuts the frame in progress and frees the sequence number
  if (local_was_reset_ && monitor_armed) arm_monitor(cycle);
  local_was_reset_ = false;
  // A run start cuts the frame in progress; the run's first cycle is its first idle cycle
  if (!local.runs.empty()) {
    const uint64_t start = local.run().start_cycle;
    if (cycle + 2 >= start && cycle < start) return;
    if (cycle == start && monitor_armed) arm_monitor(cycle);
  }
  static const char* trace = std::getenv("CHAIN_TRACE");
  if (trace != nullptr && cycle >= std::strtoull(trace, nullptr, 10) && cycle < std::strtoull(trace, nullptr, 10) + 400)
    std::printf("tx %" PRIu64 " now %s: %d %d %08x\n", cycle, hex(local.now).c_str(), valid, top->local_tx_ctrl_o,
                top->local_tx_data_o);
  if (!monitor_armed) return;
  const std::string error = monitor.word(cycle, valid, top->local_tx_ctrl_o, top->local_tx_data_o);
  if (!error.empty())
    fail(stimulus + ", Local outbound link", "frames as the link framing gives them", error);
}

void Chain::sample_central(bool in_reset) {
  const bool ready = top->central_m_axis_tready_i;
  const bool valid = top->central_m_axis_tvalid_o;
  const uint64_t data = top->central_m_axis_tdata_o;
  const bool last = top->central_m_axis_tlast_o;
  if (in_reset) {
    if (valid || top->central_strobe_o)
      fail(stimulus + ", Central reset", "TVALID and strobe low in reset", "high");
    stream_.clear();
    return;
  }
  if (stream_.hold_broken(valid, data, last))
    fail(stimulus + ", Central TREADY low", "TVALID, TDATA and TLAST held", "beat changed while stalled: " + hex(data));
  std::vector<uint64_t> record;
  if (stream_.take(valid, ready, data, last, &record)) records.push_back(std::move(record));
  if (top->central_strobe_o) {
    if (!central.now_known || central.runs.empty()) fail(stimulus, "no Central strobe before its run start", "strobe");
    strobes.push_back({cycle, central.now});
  }
}

// LOCAL CHECKS

Chain::LocalResult Chain::check_local(bool allow_full) {
  Run& run = local.run();
  DecisionCounts counts;
  const std::vector<DecisionResult> results = run.decision.decide(&counts);
  const auto& refs = run.committed[run.settings.ref_source];
  if (counts.skipped || counts.skip_unclear)
    fail(stimulus, "a stimulus without skipped Local references",
         std::to_string(counts.skipped) + " skipped and " + std::to_string(counts.skip_unclear) + " unclear in the model");
  if (run.covered_cycle.size() != refs.size())
    fail(stimulus, "every Local reference covered after the drain",
         std::to_string(refs.size() - run.covered_cycle.size()) + " never covered in the model");
  for (const DecisionResult& result : results)
    if (result.late_ambiguous)
      fail(stimulus, "a stimulus with one expected result", "Local reference " + hex(result.ref_time) +
                                                               " too close to a late declaration to call");

  const std::vector<tx::TxEntry> entries = tx::expected_entries(results);
  const std::vector<tx::TxSent> sent(monitor.sent.begin() + static_cast<long>(monitor.restart_sent), monitor.sent.end());
  const std::vector<tx::TxHeartbeat> heartbeats(monitor.heartbeats.begin() + static_cast<long>(monitor.restart_heartbeats),
                                                monitor.heartbeats.end());
  std::vector<uint64_t> decided_low;
  for (const tx::TxEntry& entry : entries) decided_low.push_back(run.covered_cycle[entry.result]);
  const tx::TxCompare compare = tx::compare_entries(entries, sent, allow_full, decided_low, queue_depth);
  if (!compare.error.empty())
    fail(stimulus, "the Local's accepted coincidences on its outbound link in reference order",
         compare.error + "; " + local.outcome_summary());
  const std::string promise = tx::check_watermarks(
      entries, compare, sent, heartbeats, [&](uint64_t at, uint64_t* high) { return run.decision.frontier_high(at, high); });
  if (!promise.empty()) fail(stimulus, "no heartbeat passes a coincidence still to be sent", promise);

  LocalResult result;
  result.candidates = entries.size();
  result.sent = compare.matched;
  result.full = compare.full;
  result.fewest_queued = compare.fewest_queued;

  // Heartbeats that fell due while a candidate covered at most eight cycles before was not yet sent,
  // so it was most likely still between merge start and its condition outcome
  {
    std::vector<std::pair<uint64_t, uint64_t>> pending;  // covered cycle, sent cycle
    size_t j = 0;
    for (size_t i = 0; i < entries.size(); ++i)
      if (compare.sent[i] && j < sent.size()) pending.push_back({decided_low[i], sent[j++].cycle});
    size_t first = 0;
    for (const tx::TxHeartbeat& heartbeat : heartbeats) {
      while (first < pending.size() && pending[first].second < heartbeat.cycle) ++first;
      for (size_t k = first; k < pending.size() && pending[k].first <= heartbeat.cycle; ++k)
        if (pending[k].first + 8 >= heartbeat.cycle) {
          ++result.heartbeats_over_pipeline;
          break;
        }
    }
  }
  for (const tx::TxHeartbeat& heartbeat : heartbeats) {
    if (heartbeat.cycle < run.start_cycle) continue;
    const uint64_t now = (run.preset + heartbeat.cycle - run.start_cycle) & kCoarseMask;
    const int64_t lag = tdiff(now << 8, heartbeat.watermark) / 256;
    if (lag > 0) result.worst_lag = std::max(result.worst_lag, static_cast<uint64_t>(lag));
  }

  // Outcome counters; the Local build maps the dead counters of causes inhibit and full only
  std::array<uint64_t, sched::kNumCauses> dead{};
  dead[sched::kFull] = compare.full;
  dead[sched::kInhibit] = counts.inhibited;
  auto mapped = [](int cause) { return cause == sched::kInhibit || cause == sched::kFull; };
  auto expect = [&](const std::string& what, uint32_t addr, uint64_t want) {
    const uint32_t got = local.read(addr);
    if (got != static_cast<uint32_t>(want))
      fail(stimulus, "Local " + what + " (" + hex(addr) + ") = " + std::to_string(want), std::to_string(got));
  };
  expect("references", SGT_REFERENCES, counts.references);
  expect("no match", SGT_NOMATCH, counts.no_match);
  expect("prescaled", SGT_PRESCALED, counts.all_prescaled);
  expect("accepted", SGT_ACCEPTED, compare.matched);
  for (int k = 0; k < sched::kNumCauses; ++k)
    if (mapped(k)) expect(std::string("dead ") + sched::cause_name(k), SGT_DEAD(k), dead[k]);
  expect("references skipped", SGT_REF_SKIPPED, 0);

  // Condition counters: a passed condition shares its reference's outcome
  std::array<std::array<uint64_t, 3 + sched::kNumCauses>, kConditions> cond{};
  size_t entry = 0;
  for (size_t i = 0; i < results.size(); ++i) {
    const DecisionResult& r = results[i];
    int cause = -1;
    bool accepted = false;
    if (r.outcome == DecisionOutcome::kInhibit) cause = sched::kInhibit;
    if (r.outcome == DecisionOutcome::kCandidate) {
      accepted = compare.sent[entry];
      if (!accepted) cause = sched::kFull;
      ++entry;
    }
    for (int c = 0; c < kConditions; ++c) {
      if (!((r.matched >> c) & 1u)) continue;
      cond[c][0]++;
      if (!((r.accepted >> c) & 1u))
        cond[c][1]++;
      else if (accepted)
        cond[c][2]++;
      else
        cond[c][3 + cause]++;
    }
  }
  for (int c = 0; c < kConditions; ++c) {
    const std::string label = "condition " + std::to_string(c) + " ";
    expect(label + "raw", SGT_COND_RAW(c), cond[c][0]);
    expect(label + "prescaled", SGT_COND_PRESCALED(c), cond[c][1]);
    expect(label + "accepted", SGT_COND_ACCEPTED(c), cond[c][2]);
    for (int k = 0; k < sched::kNumCauses; ++k)
      if (mapped(k)) expect(label + "dead " + sched::cause_name(k), SGT_COND_DEAD(c, k), cond[c][3 + k]);
  }
  local.check_source_counters();
  std::printf("Local: %" PRIu64 " references, %" PRIu64 " candidates, %" PRIu64 " sent, %" PRIu64
              " full, %zu frames (%" PRIu64 " of 32 words), worst watermark lag %" PRIu64 " cycles\n",
              counts.references, result.candidates, result.sent, result.full, monitor.frames.size(),
              monitor.full_frames, result.worst_lag);
  return result;
}

// The scheduler's counters are unmapped in the Local build. Tests make this check last, so that a
// disagreement here leaves the traffic checks judged.
void Chain::check_local_unmapped_counters() {
  std::vector<std::pair<std::string, uint32_t>> unmapped = {{"strobes", SGT_STROBES}, {"records sent", SGT_RECORDS}};
  for (int k = 0; k < sched::kNumCauses; ++k) {
    if (k == sched::kInhibit || k == sched::kFull) continue;
    unmapped.push_back({std::string("dead ") + sched::cause_name(k), SGT_DEAD(k)});
    unmapped.push_back({std::string("condition 0 dead ") + sched::cause_name(k), SGT_COND_DEAD(0, k)});
    unmapped.push_back({std::string("condition 15 dead ") + sched::cause_name(k), SGT_COND_DEAD(15, k)});
  }
  std::string seen;
  for (const auto& entry : unmapped) {
    const ApbResult result = local.apb(false, entry.second);
    if (!result.error) seen += (seen.empty() ? "" : ", ") + entry.first + " (" + hex(entry.second) + ")";
  }
  if (!seen.empty())
    fail("Local APB reads of the scheduler's counters", "PSLVERR on each (unmapped in the Local build)",
         "read without PSLVERR: " + seen);
}

// CENTRAL CHECKS

void Chain::check_central() {
  Run& run = central.run();
  const Settings& set = run.settings;
  DecisionCounts counts;
  const std::vector<DecisionResult> results = run.decision.decide(&counts);
  const auto& refs = run.committed[set.ref_source];
  if (counts.skipped || counts.skip_unclear)
    fail(stimulus, "a stimulus without skipped Central references", std::to_string(counts.skipped) + " skipped");
  if (run.covered_cycle.size() != refs.size())
    fail(stimulus, "every Central reference covered after the drain",
         std::to_string(refs.size() - run.covered_cycle.size()) + " never covered in the model");

  sched::Timeline timeline;
  timeline.configure(set.spacing);
  timeline.run_start();
  struct Slot {
    uint64_t slot;
    size_t result;
  };
  std::vector<Slot> slots;
  std::array<uint64_t, sched::kNumCauses> dead{};
  std::vector<int> fate(results.size(), -2);  // -1 accepted, else cause
  for (size_t i = 0; i < results.size(); ++i) {
    const DecisionResult& r = results[i];
    if (r.outcome == DecisionOutcome::kInhibit) {
      dead[sched::kInhibit]++;
      fate[i] = sched::kInhibit;
    }
    if (r.outcome != DecisionOutcome::kCandidate) continue;
    const sched::Admission admission = timeline.admit(r.ref_time, set.latency);
    if (!admission.admitted) {
      dead[admission.cause]++;
      fate[i] = admission.cause;
      continue;
    }
    const uint64_t slot_cycle = run.cycle_of(admission.slot);
    if (run.covered_cycle[i] + kAdmissionSlack + sched::kLateGuard >= slot_cycle)
      fail(stimulus, "a Central L that leaves no candidate near its late guard",
           "reference " + hex(r.ref_time) + " covered at cycle " + std::to_string(run.covered_cycle[i]) +
               ", slot cycle " + std::to_string(slot_cycle));
    slots.push_back({admission.slot, i});
    fate[i] = -1;
  }

  for (size_t k = 0; k < slots.size() || k < strobes.size(); ++k) {
    if (k >= strobes.size())
      fail(stimulus, "Central strobe at T + L = " + hex(slots[k].slot) + " for reference " +
                         hex(results[slots[k].result].ref_time),
           "no further strobe (" + std::to_string(strobes.size()) + " in all); " + central.outcome_summary());
    if (k >= slots.size())
      fail(stimulus, std::to_string(slots.size()) + " Central strobes", "strobe at now " + hex(strobes[k].now));
    if (strobes[k].now != slots[k].slot)
      fail(stimulus, "Central strobe " + std::to_string(k) + " at T + L = " + hex(slots[k].slot) + " (reference " +
                         hex(results[slots[k].result].ref_time) + ")",
           "strobe at now " + hex(strobes[k].now) + "; " + central.outcome_summary());
  }
  if (records.size() != strobes.size())
    fail(stimulus, std::to_string(strobes.size()) + " Central records, one per strobe", std::to_string(records.size()));
  for (size_t k = 0; k < records.size(); ++k) {
    const DecisionResult& r = results[slots[k].result];
    record::Fields want;
    want.event = static_cast<uint32_t>(k);
    want.type = sched::kTypePhysics;
    want.ref_time = r.ref_time;
    want.truncated = r.truncated;
    want.truncated_either = r.truncated_free;
    want.matched = r.matched;
    want.accepted = r.accepted;
    want.late = r.late;
    want.incomplete = r.incomplete;
    std::array<std::vector<record::Prim>, record::kSources> in_window;
    for (int s = 0; s < kCentralSources; ++s) {
      if (!set.enable[s] || ((r.late >> s) & 1u)) continue;
      in_window[s] = record::window(run.committed[s], r.ref_time, set.half_width[s]);
      std::vector<record::Prim> list = in_window[s];
      if (list.size() > record::kWindowDepth) list.resize(record::kWindowDepth);
      want.prims[s] = list;
      want.counts[s] = static_cast<uint8_t>(list.size());
    }
    record::Fields seen;
    const std::string error = record::parse(records[k], &seen);
    if (!error.empty()) fail(stimulus + ", Central record " + std::to_string(k), "a well-formed record", error);
    const std::string diff = record::compare(want, in_window, set.ref_source, seen);
    if (!diff.empty())
      fail(stimulus + ", Central record " + std::to_string(k) + " of the strobe at now " + hex(strobes[k].now),
           record::describe(want), diff + " (" + record::describe(seen) + ")");
  }

  auto expect = [&](const std::string& what, uint32_t addr, uint64_t want) {
    const uint32_t got = central.read(addr);
    if (got != static_cast<uint32_t>(want))
      fail(stimulus, "Central " + what + " (" + hex(addr) + ") = " + std::to_string(want), std::to_string(got));
  };
  expect("references", SGT_REFERENCES, counts.references);
  expect("no match", SGT_NOMATCH, counts.no_match);
  expect("prescaled", SGT_PRESCALED, counts.all_prescaled);
  expect("accepted", SGT_ACCEPTED, slots.size());
  for (int k = 0; k < sched::kNumCauses; ++k) expect(std::string("dead ") + sched::cause_name(k), SGT_DEAD(k), dead[k]);
  expect("strobes", SGT_STROBES, strobes.size());
  expect("records sent", SGT_RECORDS, records.size());
  for (int c = 0; c < kConditions; ++c) {
    uint64_t raw = 0;
    uint64_t accepted = 0;
    for (size_t i = 0; i < results.size(); ++i) {
      if (!((results[i].matched >> c) & 1u)) continue;
      ++raw;
      if (((results[i].accepted >> c) & 1u) && fate[i] == -1) ++accepted;
    }
    expect("condition " + std::to_string(c) + " raw", SGT_COND_RAW(c), raw);
    expect("condition " + std::to_string(c) + " accepted", SGT_COND_ACCEPTED(c), accepted);
  }

  // The Local's source, named for the report, then every source against its model
  const int k = chain_source;
  for (unsigned counter : {unsigned{SGT_SRC_CRC}, unsigned{SGT_SRC_ORDER}, unsigned{SGT_SRC_RANGE},
                           unsigned{SGT_SRC_MALFORMED}, unsigned{SGT_SRC_SEQUENCE}}) {
    const uint32_t got = central.read(SGT_SRC_COUNTER(k, counter));
    if (got != 0)
      fail(stimulus, "no error counted by the Central on the Local's source " + std::to_string(k),
           "counter " + hex(SGT_SRC_COUNTER(k, counter)) + " = " + std::to_string(got));
  }
  central.check_source_counters();

  // Every primitive the Local sent in its run is committed on the Central's source, in order
  const auto& arrived = run.committed[k];
  const size_t first = monitor.restart_sent;
  const size_t count = monitor.sent.size() - first;
  for (size_t i = 0; i < std::max(count, arrived.size()); ++i) {
    if (i >= arrived.size() || i >= count)
      fail(stimulus, std::to_string(count) + " Local primitives committed on Central source " + std::to_string(k),
           std::to_string(arrived.size()));
    const tx::TxSent& sent = monitor.sent[first + i];
    const uint64_t time = sgt_model::decision_time_add(sent.time, set.offset[k]);
    if (arrived[i].time != time || arrived[i].payload != sent.payload)
      fail(stimulus, "Local primitive " + std::to_string(i) + " on Central source " + std::to_string(k) + " at " +
                         hex(time) + " payload " + hex(sent.payload),
           "time " + hex(arrived[i].time) + " payload " + hex(arrived[i].payload));
  }
  uint64_t from_local = 0;
  for (const auto& commit : central.front[k]->commits)
    if (commit.cycle >= run.start_cycle) from_local += commit.prims;
  std::printf("Central: %" PRIu64 " references, %zu strobes, %" PRIu64 " primitives from the Local, dead spacing %" PRIu64
              "\n", counts.references, strobes.size(), from_local, dead[sched::kSpacing]);
}

// SET-UP

void chain_start(Chain& chain, const ChainOptions& options) {
  Settings local_set = random_settings(chain.rng, kLocalSources, options.local_skew);
  Settings central_set = random_settings(chain.rng, kCentralSources, true);
  const int k = static_cast<int>(draw(chain.rng, kCentralSources));
  chain.chain_source = k;
  if (central_set.ref_source == k) central_set.ref_source = (k + 1 + static_cast<int>(draw(chain.rng, 15))) % 16;
  local_set.tx_source_id = static_cast<uint8_t>(k);
  central_set.latency = options.central_latency;

  // The Local's time base differs from the Central's by delta cycles; the Central's run starts two cycles
  // before the Local's.
  const int64_t delta = static_cast<int64_t>(draw(chain.rng, 10001)) - 5000;
  central_set.preset = (local_set.preset + static_cast<uint64_t>(delta) - 2) & kCoarseMask;
  central_set.offset[k] = delta * static_cast<int64_t>(kFine);
  central_set.cond[8].enable = true;
  central_set.set_code(8, SGT_FLAG_PRESENCE(k), SGT_CODE_REQUIRE);
  central_set.cond[9].enable = true;
  central_set.cond[9].prescale = 2;
  central_set.set_code(9, SGT_FLAG_PRESENCE(k), SGT_CODE_REQUIRE);
  central_set.set_code(9, SGT_FLAG_PRESENCE(central_set.ref_source), SGT_CODE_REQUIRE);
  if (options.tweak_local) options.tweak_local(local_set);
  if (options.tweak_central) options.tweak_central(central_set);

  chain.monitor_armed = false;
  chain.central.reset();
  chain.local.reset();
  chain.central.configure(central_set);
  chain.local.configure(local_set);
  for (int s = 0; s < kLocalSources; ++s)
    chain.local.phy[s] = sgt_tb::make_traffic_phy(chain.rng, s, local_set, options.local_arrival_max, options.local_rate);
  for (int s = 0; s < kCentralSources; ++s)
    if (s != k) chain.central.phy[s] = sgt_tb::make_traffic_phy(chain.rng, s, central_set, 0, options.central_rate);
  std::ostringstream text;
  text << "Local: 8 sources at " << options.local_rate * 96 << " MHz, time-stamp skew "
       << (options.local_skew ? "+-50 us" : "0") << ", arrival skew up to " << options.local_arrival_max
       << " cycles, reference source " << local_set.ref_source << ", preset " << hex(local_set.preset)
       << "; Central: 15 sources at " << options.central_rate * 96 << " MHz and the Local on source " << k
       << ", reference source " << central_set.ref_source << ", L " << central_set.latency << ", Local time base "
       << delta << " cycles behind";
  chain.stimulus = text.str();

  chain.central.run_start(central_set.preset);
  chain.central.start_sources();
  chain.local.run_start(local_set.preset);
  chain.local.start_sources();
  chain.arm_monitor(chain.local.run().start_cycle);
  chain.connect_wanted = true;
}

void chain_drain(Chain& chain) {
  chain.local.set_rate(0);
  chain.central.set_rate(0);
  chain.run(chain.central.settings.latency + 3000);
  chain.ready_probability = 1.0;
  chain.run(300);
  if (chain.top->central_m_axis_tvalid_o) chain.fail(chain.stimulus + ", drain", "Central record stream idle", "TVALID high");
}

std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> registry;
  return registry;
}

}  // namespace sgt_chain

int sgt_tb::run_test(VerilatedContext* context, const TestArgs& args) {
  return run_registered<sgt_chain::Chain, sgt_chain::Failure>(context, args, sgt_chain::test_registry(), 11);
}
