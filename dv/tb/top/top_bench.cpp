// Bench cycle, monitors, model checks and traffic set-up of the sgt_central bench.
#include "top_bench.h"

#include "admission_tracker.h"

#include "../common/tb_main.h"

namespace sgt_top {

void Bench::step() {
  if (cycle >= watchdog)
    fail(stimulus, "test end within " + std::to_string(watchdog) + " cycles", "watchdog expired");
  const bool in_reset = rst_low_ || reset_tail_ > 0;
  if (!in_reset && leaving_reset_) {
    // the coarse counter restarts at 0 in the first cycle out of reset
    leaving_reset_ = false;
    now = 0;
    now_known = true;
  }

  // Run start timing: run_start_i in cycle c, now equals the preset in c + 2
  const bool pin_pulse = start_pulse_;
  const bool pulse = pin_pulse || cycle == command_start_at_;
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
    next.throttle_from.push_back({0, settings.throttle});
    next.spacing_from.push_back({0, settings.spacing});
    runs_.push_back(std::move(next));
    spill_active_ = false;
  }
  bool run_start_model = !runs_.empty() && runs_.back().start_cycle == cycle + 1;
  bool masked_now = pulse || masked || run_start_model;
  if (!runs_.empty() && runs_.back().start_cycle == cycle) {
    now = runs_.back().preset;
    now_known = true;
    runs_.back().decision.run_start(now, cycle);
    runs_.back().epochs.run_start(cycle);
  }

  // Link words
  std::array<PhyWord, kSources> words{};
  for (int s = 0; s < kSources; ++s) {
    if (!phy_active[s] || in_reset) continue;
    PhyWord word = phy[s] ? phy[s]->tick(phy_now[s]) : script[s]->tick(phy_now[s]);
    phy_now[s] = (phy_now[s] + 1) & kCoarseMask;
    if (swallow(s, word)) word = PhyWord{};
    if (!masked_now) words[s] = word;
  }

  // Detector, lock and spill inputs
  if (driver) driver(*this);
  if (cycle < spill_start_until_) spill_start_in = true;
  if (cycle == spill_start_until_) spill_start_in = false;
  if (cycle < spill_stop_until_) spill_stop_in = true;
  if (cycle == spill_stop_until_) spill_stop_in = false;
  choke_trace.resize(cycle + 1, 0);
  error_trace.resize(cycle + 1, 0);
  release_trace.resize(cycle + 1, 0);
  choke_trace[cycle] = choke_in;
  error_trace[cycle] = error_in;
  release_trace[cycle] = eb_release_in;
  spill_start_trace.resize(cycle + 1, 0);
  spill_stop_trace.resize(cycle + 1, 0);
  spill_start_trace[cycle] = spill_start_in;
  spill_stop_trace[cycle] = spill_stop_in;

  // Inputs
  top->clk_i = 0;
  top->rst_ni = rst_low_ ? 0 : 1;
  top->run_start_i = pin_pulse ? 1 : 0;
  uint32_t ctrl = 0;
  const uint32_t valid = sgt_tb::put_link_words(words.data(), kSources, top->link_data_i, &ctrl);
  top->link_valid_i = static_cast<uint16_t>(valid);
  top->link_ctrl_i = static_cast<uint16_t>(ctrl);
  top->choke_i = 0;
  top->error_i = 0;
  top->eb_release_i = 0;
  top->choke_i = choke_in;
  top->error_i = error_in;
  top->spill_start_i = spill_start_in;
  top->spill_stop_i = spill_stop_in;
  top->eb_release_i = eb_release_in;
  top->pprot_i = 0;
  apb_port_.drive();
  bool ready = ready_probability >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng) < ready_probability;
  for (const auto& stall : stalls)
    if (cycle >= stall.first && cycle < stall.second) ready = false;
  top->m_axis_tready_i = ready;
  top->eval();
  if (port_trace) write_port_trace();

  sample_outputs(in_reset);
  if (!in_reset) update_models(words, run_start_model);

  top->clk_i = 1;
  top->eval();

  apb_port_.end_cycle();
  if (!rst_low_ && reset_tail_ > 0) --reset_tail_;
  ++cycle;
  now = (now + 1) & kCoarseMask;
}

// Fields: rst_ni, run_start_i, link_valid_i, link_ctrl_i, link_data_i[0..15], choke_i, error_i, spill_start_i,
// spill_stop_i, eb_release_i, psel_i, penable_i, pwrite_i, paddr_i, pwdata_i, pstrb_i, m_axis_tready_i, pready_o
void Bench::write_port_trace() {
  std::fprintf(port_trace, "%x %x %04x %04x", top->rst_ni, top->run_start_i, top->link_valid_i, top->link_ctrl_i);
  for (int s = 0; s < kSources; ++s) std::fprintf(port_trace, " %08x", top->link_data_i[s]);
  std::fprintf(port_trace, " %04x %04x %x %x %x %x %x %x %04x %08x %x %x %x\n", top->choke_i, top->error_i,
               top->spill_start_i, top->spill_stop_i, top->eb_release_i, top->psel_i, top->penable_i, top->pwrite_i,
               top->paddr_i, top->pwdata_i, top->pstrb_i, top->m_axis_tready_i, top->pready_o);
}

void Bench::sample_outputs(bool in_reset) {
  const bool ready = top->m_axis_tready_i;
  const bool valid = top->m_axis_tvalid_o;
  const uint64_t data = top->m_axis_tdata_o;
  const bool last = top->m_axis_tlast_o;
  sent_beats_.push_back(beats_total_);

  if (in_reset) {
    if (top->pready_o || top->pslverr_o || valid || top->strobe_o || top->lane_o || top->calib_pulse_o)
      fail(stimulus + ", reset", "PREADY, PSLVERR, TVALID, strobe, lanes and calibration pulse low in reset",
           std::string("pready ") + std::to_string(top->pready_o) + " pslverr " + std::to_string(top->pslverr_o) +
               " tvalid " + std::to_string(valid) + " strobe " + std::to_string(top->strobe_o) + " lanes " +
               std::to_string(top->lane_o));
    stream_.clear();
    head_cycle_ = ~0ULL;
    lane_frame_cycle_ = -1;
    apb_port_.sample(true);
    return;
  }

  // APB completion
  apb_port_.sample(false);

  // Stream
  if (stream_.hold_broken(valid, data, last))
    fail(stimulus + ", TREADY low", "TVALID, TDATA and TLAST held", "beat changed while stalled: " + hex(data));
  if (valid && !stream_.gathering() && head_cycle_ == ~0ULL) head_cycle_ = cycle;
  if (valid && ready) ++beats_total_;
  std::vector<uint64_t> record;
  if (stream_.take(valid, ready, data, last, &record)) {
    records_.push_back(std::move(record));
    record_end_cycle_.push_back(cycle);
    record_head_cycle_.push_back(head_cycle_);
    head_cycle_ = ~0ULL;
  }

  // Strobe and lanes
  if (top->calib_pulse_o) calib_pulses.push_back(cycle);
  if (top->strobe_o) {
    if (!now_known) fail(stimulus, "no strobe in reset", "strobe");
    if (lane_frame_cycle_ >= 0) fail(stimulus, "strobes at least SPACING apart", "strobe inside a lane frame");
    // A strobe before now first equals the new preset (cycles c and c + 1 of run_start_i) was decided before
    // the run start, so it is numbered in the run that ended, or from reset before the first run.
    size_t run = runs_.empty() ? kBeforeRuns : runs_.size() - 1;
    if (run != kBeforeRuns && cycle < runs_[run].start_cycle) run = run == 0 ? kBeforeRuns : run - 1;
    if (!strobes_.empty() && strobes_.back().run == run) {
      const uint32_t spacing = run == kBeforeRuns ? settings.spacing : runs_[run].spacing_at(cycle);
      if (cycle - strobes_.back().cycle < spacing)
        fail(stimulus, "strobes at least SPACING (" + std::to_string(spacing) + ") apart",
             "strobes at now " + hex(strobes_.back().now) + " and " + hex(now));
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
      unsigned type = 0;
      uint32_t event = 0;
      sched::lane_decode(lane_bits_, &type, &event);
      if (lane_frames_.size() <= strobes_.size()) strobes_[lane_frames_.size() - 1].type = type;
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
  std::vector<DecisionModel*> decisions = {&current.decision};
  for (auto& entry : current.decision_from) decisions.push_back(&entry.second);
  for (int s = 0; s < kSources; ++s) {
    FrontendModel& model = *front_[s];
    if (words[s].valid && words[s].ctrl && (words[s].data >> 28) == 0x1) header_cycle_[s] = cycle;
    FrontInputs inputs;
    inputs.run_start = run_start_model;
    inputs.preset = current.preset;
    inputs.now = now;
    inputs.valid = words[s].valid;
    inputs.ctrl = words[s].ctrl;
    inputs.data = words[s].data;
    inputs.pops = static_cast<unsigned>(model.unpopped().size());
    inputs.hold_valid = false;
    inputs.retire = 0;
    size_t errors_before = model.errors.size();
    size_t commits_before = model.commits.size();
    const size_t gaps_before = current.decision.gaps(s).size();
    model.step(cycle, inputs);
    if (!model.ambiguities.empty())
      fail(stimulus + ", source " + std::to_string(s), "a stimulus with one expected result",
           "ambiguous: " + model.ambiguities.front());
    if (!started) continue;
    const bool was_late = current.decision.is_late(s);
    if (sgt_tb::pass_on(model, s, errors_before, commits_before, now, cycle, decisions, &current.committed[s]) > 0 &&
        follow_rejoins && was_late)
      rejoin_check_[s] = true;
    for (size_t k = commits_before; k < model.commits.size(); ++k)
      current.frames[s].push_back({cycle, current.decision.watermark(s), model.commits[k].prims > 0,
                                   current.committed[s].size(), header_cycle_[s]});
    for (size_t g = gaps_before; g < current.decision.gaps(s).size(); ++g) current.gap_cycle[s].push_back(cycle);
    const auto& gaps = current.decision.gaps(s);
    current.gap_closed_cycle[s].resize(gaps.size(), ~0ULL);
    for (size_t g = 0; g < gaps.size(); ++g)
      if (!gaps[g].open && current.gap_closed_cycle[s][g] == ~0ULL) current.gap_closed_cycle[s][g] = cycle;
  }
  if (started) {
    std::array<bool, kSources> late_before{};
    for (int s = 0; s < kSources; ++s) late_before[s] = current.decision.is_late(s);
    current.decision.tick(now, cycle);
    for (auto& entry : current.decision_from) entry.second.tick(now, cycle);
    for (int s = 0; s < kSources; ++s) {
      // Frames still on their way at a declaration count after it
      if (follow_rejoins && !late_before[s] && current.decision.is_late(s))
        for (const uint64_t commit : current.decision.commits_after_declaration(s)) rejoin_on_commit(s, commit);
      if (rejoin_check_[s]) {
        rejoin_check_[s] = false;
        rejoin_on_commit(s, cycle);
      }
      rejoin_in_cycle(s);
    }
    track_horizon();
  }
}

void Bench::track_horizon() {
  Run& current = runs_.back();
  sgt_tb::track_coverage(current.settings, current.decision, current.committed[current.settings.ref_source], cycle,
                         &current.horizon_cycle);
}

// EXPECTED RESULTS OF ONE RUN

// The records give the eights of their references, so a run is checked again when the strobes go to other
// references than those its choice was taken for. Every pass builds its own state, and the last one is kept.
void Bench::check_run(size_t index, bool final, bool expect_no_drops) {
  guess_choices(index);
  unsigned pass = 0;
  while (!check_pass(index, final, expect_no_drops, pass)) ++pass;
}

bool Bench::check_pass(size_t index, bool final, bool expect_no_drops, unsigned pass) {
  Run& run = runs_[index];
  const Settings& set = run.settings;
  const int ref = set.ref_source;
  constexpr unsigned kChoicePasses = 4;
  std::array<int32_t, kSources> no_choice;
  no_choice.fill(-1);
  sgt_model::DecisionTruncationChoice shown_choice;
  std::string unsupported;  // a case of an open choice of eight that the bench does not follow
  std::string open_epoch_match;  // the same with an open statistics epoch
  uint64_t other_eights = 0;

  sgt_model::DecisionCounts decision_counts;
  std::vector<DecisionResult> results = decide_run(run, &decision_counts);
  shown_choice.assign(results.size(), no_choice);
  std::string illegal;
  for (const DecisionResult& result : results)
    if (result.choice_illegal != 0 && illegal.empty())
      illegal = "reference " + hex(result.ref_time) + ", whose record shows on sources " + hex(result.choice_illegal) +
                " eights that leave out the reference";
  if (decision_counts.skip_unclear != 0)
    fail(stimulus, "a stimulus that decides whether each reference is skipped",
         std::to_string(decision_counts.skip_unclear) + " references within the frontier margin of the model");
  PassState& state = pass_state_.emplace(index, *this);
  state.skipped = decision_counts.skipped;
  const std::vector<uint64_t> admit_bound = admission_high(run);
  std::vector<AdmitRange>& admit_ranges = state.admit_ranges;
  admit_ranges = admission_range(run, results);
  CheckFigures& figures = state.figures;
  late_incomplete(run, results, admit_bound);
  sched::Timeline timeline;
  timeline.configure(set.spacing);
  timeline.run_start();

  // Physics strobes of the run in order, with their index among all strobes
  std::vector<StrobeSeen> strobes;
  std::vector<size_t> strobe_global;
  for (size_t k = 0; k < strobes_.size(); ++k)
    if (strobes_[k].run == index && (strobes_[k].type == sched::kTypePhysics || strobes_[k].type == 0)) {
      strobes.push_back(strobes_[k]);
      strobe_global.push_back(k);
    }
  // Latest start of each reference that the strobes allow. A strobe whose record carries the reference time
  // was admitted by S - 9, and the references before it started one per cycle at most. References at one
  // time stamp share the record's time and any one of them may own the strobe, so the cap holds only from
  // the first of them back.
  std::vector<uint64_t> start_cap(admit_ranges.size(), sched::kNoCap);
  // Latest last request of each copy that the stream allows, from the last beat of its record
  std::vector<uint64_t> end_seen(admit_ranges.size(), sched::kNoCap);
  {
    std::map<uint64_t, size_t> strobe_at;
    for (size_t k = 0; k < strobes.size(); ++k) strobe_at[strobes[k].cycle] = strobe_global[k];
    uint64_t cap = sched::kNoCap;
    for (size_t k = start_cap.size(); k-- > 0;) {
      if (cap != sched::kNoCap) --cap;
      const uint64_t t = results[k].ref_time;
      const uint64_t slot_cycle = run.cycle_of(sched::slot_of(t, run.latency_for(t)));
      auto found = strobe_at.find(slot_cycle);
      if (found != strobe_at.end() && found->second < records_.size() && records_[found->second].size() >= 2 &&
          (records_[found->second][1] & kTimeMask) == t && slot_cycle > sched::kLateGuard + 1 + kStartToAdmit) {
        if (k == 0 || results[k - 1].ref_time != t)
          cap = std::min(cap, slot_cycle - sched::kLateGuard - 1 - kStartToAdmit);
        if (found->second < record_end_cycle_.size() && record_end_cycle_[found->second] > kCopyToBuffer)
          end_seen[k] = record_end_cycle_[found->second] - kCopyToBuffer;
      }
      start_cap[k] = cap;
    }
  }
  std::vector<uint64_t> special_cycles;
  for (const StrobeSeen& strobe : strobes_)
    if (strobe.run == index && strobe.type != sched::kTypePhysics && strobe.type != 0) special_cycles.push_back(strobe.cycle);
  // A special placed (in P - 1) at or before the admission is the last slot it compares with
  auto near_special = [&](uint64_t slot_cycle, uint64_t admit_high) {
    auto found = std::lower_bound(special_cycles.begin(), special_cycles.end(), slot_cycle + 1 - run.spacing_at(slot_cycle));
    return found != special_cycles.end() && *found <= slot_cycle && *found - 1 <= admit_high;
  };
  size_t strobe_index = 0;
  size_t first_strobe_global = 0;
  while (first_strobe_global < strobes_.size() && strobes_[first_strobe_global].run != index) ++first_strobe_global;

  // Throttle state of every cycle of the run, replayed from the inputs and every strobe that went out
  ThrottleReplay replay;
  if (throttle_checks) build_replay(index, &replay, &figures.emulator_peak);
  // Two projections bound the design's. A drop corrects the projection from the cycle after its release
  // cycle S - 1, so an admission in that cycle or earlier does not see it. The correction comes before the
  // update of a candidate admitted in S - 1, so that candidate is not a later reservation of the drop. The upper
  // bound leaves out every drop that may come at or after the admission of the candidate (leaving a drop out
  // never lowers the projection), and takes a drop in only once every candidate that may have been admitted
  // before it is reserved, as the larger of the drop after all of them and the drop before any one of them.
  // Both bounds carry F_res beside F_proj and combine the two alike.
  throttle::EmulatorBank projection;
  throttle::EmulatorBank projection_high;
  projection.clear(static_cast<int64_t>(run.start_cycle));
  projection_high.clear(static_cast<int64_t>(run.start_cycle));
  std::vector<uint64_t> admitted_slots;
  auto raise_to = [](throttle::EmulatorBank& bank, const throttle::EmulatorBank& other) {
    for (int e = 0; e < throttle::kEmulators; ++e) {
      throttle::Emulator& emulator = bank.emulator[e];
      emulator.set_projection(std::max(emulator.projection(), other.emulator[e].projection()));
      emulator.set_reservations(std::max(emulator.reservations(), other.emulator[e].reservations()));
    }
  };
  auto lower_to = [](throttle::EmulatorBank& bank, const throttle::EmulatorBank& other) {
    for (int e = 0; e < throttle::kEmulators; ++e) {
      throttle::Emulator& emulator = bank.emulator[e];
      emulator.set_projection(std::min(emulator.projection(), other.emulator[e].projection()));
      emulator.set_reservations(std::min(emulator.reservations(), other.emulator[e].reservations()));
    }
  };

  // Specials of the run. A placed special is the last slot from its placement cycle P - 1, and a claimed
  // calibration slot C (calib_pulse_o at C - CALIB_OFFSET) keeps candidates SPACING away on either side. A
  // calibration without a strobe at C was dropped in C - 1 and keeps them away from admissions up to C - 1 only.
  std::set<uint64_t> special_slots;
  std::set<uint64_t> claimed_slots;
  std::set<uint64_t> dropped_claims;
  for (const StrobeSeen& strobe : strobes_)
    if (strobe.run == index && special::is_special(strobe.type) && strobe.type != special::kCalibration)
      special_slots.insert(strobe.cycle);
  for (uint64_t pulse : calib_pulses)
    if (pulse >= run.start_cycle && pulse < run.end_cycle)
      claimed_slots.insert(pulse + run.throttle_at(pulse).special.calib_offset);
  std::set<uint64_t> strobe_cycles_all;
  for (const StrobeSeen& strobe : strobes_) strobe_cycles_all.insert(strobe.cycle);
  for (uint64_t c : claimed_slots)
    if (!strobe_cycles_all.count(c)) {
      state.log_drops[c - 1] = kLogCalibration;
      dropped_claims.insert(c);
    }
  // Claims within SPACING of a slot: 1 when every admission between the bounds sees one, 2 when one is seen
  // only by part of them, 0 when none is seen
  auto claim_near = [&](uint64_t slot_cycle, uint32_t spacing, uint64_t admit_low, uint64_t admit_high) {
    int near = 0;
    for (auto c = claimed_slots.lower_bound(slot_cycle > spacing ? slot_cycle - spacing + 1 : 0);
         c != claimed_slots.end() && *c < slot_cycle + spacing; ++c) {
      const bool dropped = dropped_claims.count(*c) != 0;
      if (sched::claim_seen(*c, dropped, admit_high)) return 1;
      if (sched::claim_seen(*c, dropped, admit_low)) near = 2;
    }
    return near;
  };

  // Projection events in cycle order: a special strobe at P adds R in P - 1 ahead of that cycle's admission,
  // a drop at release corrects it in S - 1 after that cycle's admission check and before its update.
  struct ProjectionEvent {
    bool drop;
    uint64_t slot;
    bool before_some = false;              // may come before a reservation already made
    throttle::EmulatorBank drop_first;     // upper bound with the drop before one of those reservations
    bool maybe = false;                    // the slot may never have been reserved
    bool low_done = false;                 // already in the settled projection
  };
  std::multimap<uint64_t, ProjectionEvent> events;
  if (throttle_checks) {
    for (uint64_t p : special_slots) events.insert({p - 1, {false, p}});
    for (uint64_t c : claimed_slots)
      if (strobe_cycles_all.count(c)) events.insert({c - 1, {false, c}});
  }
  // Slots of candidates that either died at admission or were dropped at release (the lost cause does not tell)
  std::set<uint64_t> maybe_slots;
  std::pair<uint64_t, uint32_t> maybe_spacing{0, 0};  // latest such slot and the SPACING it keeps
  auto apply_event = [&](throttle::EmulatorBank& bank, uint64_t at, const ProjectionEvent& event, bool lower) {
    configure_bank(bank, run.throttle_at(at));
    if (!event.drop) {
      for (throttle::Emulator& e : bank.emulator) e.special(static_cast<int64_t>(event.slot));
      return;
    }
    // The settled projection is the lower one, so it takes those slots as never reserved
    auto newest = admitted_slots.rbegin();
    if (lower)
      while (newest != admitted_slots.rend() && maybe_slots.count(*newest)) ++newest;
    const bool later = newest != admitted_slots.rend() && *newest > event.slot;
    for (int e = 0; e < throttle::kEmulators; ++e) bank.emulator[e].set_exact(replay.exact(e, at));
    bank.drop(later, static_cast<int64_t>(at));
  };
  // A drop in the settled (lower) projection. For a slot that may never have been reserved this takes the lower of
  // the projection without it and the same projection corrected as if it had been reserved and dropped.
  auto lower_drop = [&](throttle::EmulatorBank& bank, uint64_t at, const ProjectionEvent& event) {
    if (!event.maybe) {
      apply_event(bank, at, event, true);
      return;
    }
    throttle::EmulatorBank dropped = bank;
    apply_event(dropped, at, event, false);
    lower_to(bank, dropped);
  };
  // Events certainly before an admission in cycle admit_low are applied for good. A drop in that cycle is not
  // seen by the check but comes before the update, so with reserving set (after the check) it goes into the
  // settled projection alone. The upper bound takes it as a drop that may come before the reservation.
  auto settle_events = [&](uint64_t admit_low, bool reserving) {
    if (reserving)
      for (auto found = events.lower_bound(admit_low); found != events.end() && found->first == admit_low; ++found)
        if (found->second.drop && !found->second.low_done) {
          lower_drop(projection, found->first, found->second);
          found->second.low_done = true;
        }
    while (!events.empty()) {
      auto first = events.begin();
      const bool before = first->second.drop ? first->first < admit_low : first->first <= admit_low;
      if (!before) break;
      ProjectionEvent& event = first->second;
      if (event.drop) {
        if (!event.low_done) lower_drop(projection, first->first, event);
      } else {
        apply_event(projection, first->first, event, true);
      }
      // A slot that may never have been reserved keeps the upper bound uncorrected. The reservation only
      // raises the projection, so the bound covers the candidate dead at admission as well as reserved and
      // dropped.
      const throttle::EmulatorBank uncorrected = projection_high;
      apply_event(projection_high, first->first, event, false);
      if (event.maybe) raise_to(projection_high, uncorrected);
      if (event.drop && event.before_some) raise_to(projection_high, event.drop_first);
      for (auto& other : events) {
        if (&other.second == &event || !other.second.drop) continue;
        if (!event.drop && other.second.before_some) apply_event(other.second.drop_first, first->first, event, false);
      }
      events.erase(first);
    }
  };

  // Upper bound at an admission between admit_low and admit_high: specials inside the window are added, and it
  // never lies below the settled projection.
  // A drop in the window with nothing pending after it sets the projection to F_rel, which may lie above it, so
  // the exact state of such a drop, with the specials after it, is taken in as well.
  auto upper_bound = [&](uint64_t admit_low, uint64_t admit_high) {
    throttle::EmulatorBank pessimistic = projection_high;
    throttle::EmulatorBank settled = projection;
    std::vector<throttle::EmulatorBank> after_drop;
    for (const auto& event : events) {
      if (event.first > admit_high) break;
      if (event.second.drop) {
        if (event.first >= admit_high) continue;
        throttle::EmulatorBank reset;
        configure_bank(reset, run.throttle_at(event.first));
        for (int e = 0; e < throttle::kEmulators; ++e) {
          reset.emulator[e].set_projection(replay.exact(e, event.first));
          reset.emulator[e].set_exact(replay.exact(e, event.first));
          reset.emulator[e].set_reservations(static_cast<int64_t>(event.first));
        }
        after_drop.push_back(reset);
        continue;
      }
      apply_event(pessimistic, event.first, event.second, false);
      apply_event(settled, event.first, event.second, true);
      for (throttle::EmulatorBank& reset : after_drop) apply_event(reset, event.first, event.second, false);
    }
    for (const throttle::EmulatorBank& reset : after_drop) raise_to(pessimistic, reset);
    raise_to(pessimistic, settled);
    configure_bank(pessimistic, run.throttle_at(admit_low));
    return pessimistic;
  };
  // A reservation in an upper bound. An admitted candidate found F_proj - S <= (D - 1) x R on every enabled
  // emulator, so it leaves F_proj at most S + D x R (under the settings of either end of the admission
  // window), and F_res, which never exceeds F_proj, at most the same. For a slot that may never have been
  // reserved the bound before it stays as well.
  auto reserve_capped = [&](throttle::EmulatorBank& bank, uint64_t slot_cycle, uint64_t admit_low, uint64_t admit_high,
                            bool certain) {
    const throttle::EmulatorBank before = bank;
    bank.reserve(static_cast<int64_t>(slot_cycle));
    for (int e = 0; e < throttle::kEmulators; ++e) {
      int64_t cap = 0;
      for (uint64_t at : {admit_low, admit_high + 2}) {
        const throttle::EmuSettings& emu = run.throttle_at(at).emu[e];
        if (!emu.enabled()) {
          cap = std::numeric_limits<int64_t>::max();
          break;
        }
        cap = std::max(cap, static_cast<int64_t>(slot_cycle) + static_cast<int64_t>(emu.depth) * emu.readout);
      }
      int64_t projection = std::min(bank.emulator[e].projection(), cap);
      int64_t reservations = std::min(bank.emulator[e].reservations(), cap);
      if (!certain) {
        projection = std::max(projection, before.emulator[e].projection());
        reservations = std::max(reservations, before.emulator[e].reservations());
      }
      bank.emulator[e].set_projection(projection);
      bank.emulator[e].set_reservations(reservations);
    }
  };
  // A reservation in the upper bound; call before the slot joins admitted_slots. Every drop not yet taken in
  // whose correction may come before the update of this admission (in its cycle or earlier) gets the
  // alternative of coming just before it.
  auto reserve_high = [&](uint64_t slot_cycle, uint64_t admit_low, uint64_t admit_high, bool certain) {
    configure_bank(projection_high, run.throttle_at(admit_low));
    for (auto& entry : events) {
      ProjectionEvent& event = entry.second;
      if (!event.drop) continue;
      throttle::EmulatorBank alternative;
      const bool drop_before = entry.first <= admit_high;
      if (drop_before) {
        alternative = projection_high;
        apply_event(alternative, entry.first, event, false);
        configure_bank(alternative, run.throttle_at(admit_low));
        reserve_capped(alternative, slot_cycle, admit_low, admit_high, certain);
      }
      if (event.before_some) {
        configure_bank(event.drop_first, run.throttle_at(admit_low));
        reserve_capped(event.drop_first, slot_cycle, admit_low, admit_high, certain);
        if (drop_before) raise_to(event.drop_first, alternative);
      } else if (drop_before) {
        event.drop_first = alternative;
        event.before_some = true;
      }
    }
    reserve_capped(projection_high, slot_cycle, admit_low, admit_high, certain);
  };
  // Cause of a drop at release for a reservation without a strobe at its slot, -1 when every check passes
  auto drop_cause = [&](uint64_t slot_cycle) {
    int release = -1;
    if (throttle_checks) release = throttle::release_cause(release_view(replay, run, slot_cycle));
    if (release < 0 && (choke_possible(slot_cycle, set) || log_full_possible(state.log_drops, slot_cycle - 1)))
      release = sched::kBackpressure;
    return release;
  };
  std::set<uint64_t> release_cycles;  // S - 1 of every trigger that may be reserved
  bool maybe_kept = false;            // the candidate being judged may have been reserved
  // A slot that may have been reserved and dropped at release. The upper projection holds the reservation
  // without its drop, the settled one neither, and the timeline keeps the slot out. Unless told to keep the
  // earlier one, the slot also becomes the one later candidates are spaced from.
  auto keep_maybe_slot = [&](uint64_t slot_cycle, uint64_t admit_low, uint64_t admit_high, uint32_t spacing,
                             bool space_from) {
    if (throttle_checks) {
      ProjectionEvent release_drop{true, slot_cycle};
      release_drop.maybe = true;
      reserve_high(slot_cycle, admit_low, admit_high, false);
      events.insert({slot_cycle - 1, release_drop});
    }
    admitted_slots.push_back(slot_cycle);
    maybe_slots.insert(slot_cycle);
    release_cycles.insert(slot_cycle - 1);
    maybe_kept = true;
    state.log_drops.emplace(slot_cycle - 1, kLogPhysics);
    if (space_from) maybe_spacing = {slot_cycle, spacing};
  };

  sched::RecordMarks marks(set.mark_high, set.mark_low, kMarkTolerance);
  uint64_t& released_beats = state.released_beats;
  std::set<uint64_t> strobe_cycles;
  for (const StrobeSeen& strobe : strobes) strobe_cycles.insert(strobe.cycle);
  uint64_t last_admitted_slot = 0;
  sched::RecordSpace space;

  // Latest start of every reference reached so far, and per source the latest window edge of those
  // references, so that the entries up to it had left the FIFO for the merge by that start
  std::vector<uint64_t> start_high_of;
  std::array<std::vector<uint64_t>, kSources> edge_upto;

  // Earliest start of each reference from the frames, raised to that of the reference before it, and per
  // source the latest window edge up to each reference
  std::vector<uint64_t> start_low_upto(admit_ranges.size());
  std::array<std::vector<uint64_t>, kSources> edge_reach;
  for (size_t k = 0; k < admit_ranges.size(); ++k) {
    const uint64_t low = admit_ranges[k].low - kStartToAdmit;
    start_low_upto[k] = k == 0 ? low : std::max(low, start_low_upto[k - 1]);
    const DecisionSettings& deciding = deciding_settings(run, results[k].ref_time);
    for (int s = 0; s < kSources; ++s) {
      const uint64_t edge = sgt_model::decision_time_add(results[k].ref_time, deciding.half_width[s]);
      edge_reach[s].push_back(k == 0 ? edge : std::max(edge, edge_reach[s].back()));
    }
  }
  auto entries_upto = [&](int s, uint64_t time) {
    const auto& prims = run.committed[s];
    return static_cast<uint64_t>(
        std::upper_bound(prims.begin(), prims.end(), time,
                         [](uint64_t at, const record::Prim& prim) { return at < prim.time; }) -
        prims.begin());
  };
  auto frame_after = [&](int s, uint64_t at) {
    const auto& frames = run.frames[s];
    return std::lower_bound(frames.begin(), frames.end(), at,
                            [](const FrameCommit& frame, uint64_t cycle) { return frame.cycle < cycle; });
  };
  auto frame_prims = [&](int s, std::vector<FrameCommit>::const_iterator frame) {
    return frame->total - (frame == run.frames[s].begin() ? 0 : std::prev(frame)->total);
  };

  // Row writes of a source in span cycles from a cycle a, at most, for the a that gives the most between the
  // two bounds. A frame writes its primitives in rows of two anywhere from its header to kRowWriteLag cycles
  // after its commit, and an aborted frame kFrameRows rows up to kRowWriteLead cycles before its error. The
  // count grows only where a frame enters the span, so only those a are tried, unless the bounds lie more
  // than kStartsTried cycles apart and the whole range is counted as one span.
  auto writes_most = [&](int s, uint64_t a_low, uint64_t a_high, uint64_t span) {
    auto writes_in = [&](uint64_t a, uint64_t length) {
      uint64_t rows = 0;
      for (auto frame = frame_after(s, a > kRowWriteLag ? a - kRowWriteLag : 0);
           frame != run.frames[s].end() && frame->header < a + length; ++frame)
        rows += (frame_prims(s, frame) + 1) / 2;
      return rows;
    };
    uint64_t most = 0;
    if (a_high - a_low > kStartsTried) {
      most = writes_in(a_low, a_high - a_low + span);
    } else {
      most = std::max(writes_in(a_low, span), writes_in(a_high, span));
      for (auto frame = frame_after(s, a_low); frame != run.frames[s].end() && frame->header < a_high + span; ++frame)
        if (frame->header + 1 >= a_low + span) most = std::max(most, writes_in(frame->header + 1 - span, span));
    }
    const uint64_t first = a_low > kRowWriteLag ? a_low - kRowWriteLag : 0;
    for (const auto& error : front_[s]->errors)
      if (error.cycle >= first && error.cycle < a_high + span + kRowWriteLead) most += kFrameRows;
    return most;
  };

  // Merge reads of a source in span cycles from a cycle a, at most, for the a that gives the most between
  // the two bounds. Every entry committed by the end of the span may be read in it unless the merge had
  // passed it before a, because a reference whose window reaches it had started. Past the windows of the
  // references that may have started, a source loads at most kWindowAhead entries. The entries are read
  // in rows of two, with one more row for the alignment, and those of the reference source twice, because
  // they are also read as references.
  auto readable_by = [&](int s, uint64_t at) {
    const auto& frames = run.frames[s];
    auto end = std::upper_bound(frames.begin(), frames.end(), at,
                                [](uint64_t cycle, const FrameCommit& frame) { return cycle < frame.cycle; });
    uint64_t readable = end == frames.begin() ? 0 : std::prev(end)->total;
    const size_t may_start = static_cast<size_t>(
        std::upper_bound(start_low_upto.begin(), start_low_upto.end(), at) - start_low_upto.begin());
    if (may_start < start_low_upto.size())
      readable =
          std::min(readable, (may_start == 0 ? 0 : entries_upto(s, edge_reach[s][may_start - 1])) + kWindowAhead);
    return readable;
  };
  auto passed_before = [&](int s, uint64_t at) {
    const size_t started = static_cast<size_t>(
        std::lower_bound(start_high_of.begin(), start_high_of.end(), at) - start_high_of.begin());
    return started == 0 ? uint64_t{0} : entries_upto(s, edge_upto[s][started - 1]);
  };
  auto reads_most = [&](int s, uint64_t a_low, uint64_t a_high, uint64_t span) {
    auto reads_at = [&](uint64_t a) {
      const uint64_t readable = readable_by(s, a + span - 1);
      const uint64_t passed = passed_before(s, a);
      return readable > passed ? readable - passed : 0;
    };
    uint64_t most = 0;
    if (a_high - a_low > kStartsTried) {
      const uint64_t readable = readable_by(s, a_high + span - 1);
      const uint64_t passed = passed_before(s, a_low);
      most = readable > passed ? readable - passed : 0;
    } else {
      most = std::max(reads_at(a_low), reads_at(a_high));
      for (auto frame = frame_after(s, a_low + span - 1);
           frame != run.frames[s].end() && frame->cycle < a_high + span; ++frame)
        most = std::max(most, reads_at(frame->cycle + 1 - span));
      for (auto it = std::lower_bound(start_low_upto.begin(), start_low_upto.end(), a_low + span - 1);
           it != start_low_upto.end() && *it < a_high + span; ++it)
        most = std::max(most, reads_at(*it + 1 - span));
    }
    const uint64_t rows = most == 0 ? 0 : most / 2 + 1;
    return s == ref ? 2 * rows : rows;
  };

  // Beats the output stage may read from the buffer between two cycles: those sent in them and those it
  // holds read but not yet sent
  auto output_reads = [&](uint64_t from, uint64_t to) {
    auto sent_before = [&](uint64_t at) {
      if (sent_beats_.empty()) return uint64_t{0};
      return sent_beats_[std::min<uint64_t>(at, sent_beats_.size() - 1)];
    };
    return sent_before(to + 1) - std::min(sent_before(to + 1), sent_before(from)) + kOutputHeld;
  };

  // Latest last request of a copy that starts between two cycles. The sources are read in record order, and
  // while one is read its requests may be refused in every cycle of a row write or merge read of that
  // source. Every beat may also wait once for a read of the output stage. The bound holds for every start in
  // the range, so a copy that starts earlier ends no later than the bound.
  auto copy_end_bound = [&](const sched::CopyParts& parts, uint64_t start_low, uint64_t start_high) {
    uint64_t from_low = start_low + sched::kCopyHeader + 1;
    uint64_t from_high = start_high + sched::kCopyHeader + 1;
    uint64_t beats = sched::kCopyHeader;
    for (const auto& part : parts) {
      uint64_t span = part.second;
      for (int step = 0; step < 64 && span < kCopySpanMost; ++step) {
        const uint64_t next = part.second + writes_most(part.first, from_low, from_high, span) +
                              reads_most(part.first, from_low, from_high, span);
        if (next <= span) break;
        span = next;
      }
      from_low += part.second;
      from_high += span;
      beats += part.second;
    }
    const uint64_t end = from_high - 1;
    return end + std::min(beats, output_reads(start_low, end + beats));
  };

  // Capture queue, record copies and pins, each cycle as two bounds
  sched::CaptureQueue capture(copy_end_bound);
  sched::PinQueue pins;
  sched::Bounds pin_hold{0, 0};  // q of the reference started last
  bool pin_pending = false;
  // Copy and death bounds behind each held pin, so that a copy found to end earlier lowers its release
  struct PinSource {
    uint64_t copy;
    uint64_t death_high;
  };
  std::deque<PinSource> pin_sources;
  PinSource pin_source{sched::kNoCap, 0};
  uint64_t start_low = 0;
  uint64_t start_latest = 0;
  uint64_t report_low = 0;   // last report of a certain death at admission
  uint64_t report_high = 0;  // last report of a possible one
  for (uint64_t p : special_slots) release_cycles.insert(p - 1);
  for (uint64_t c : claimed_slots) release_cycles.insert(c - 1);
  // Outside the tests that follow the copies, only a capture queue that is certainly full decides
  auto queue_at = [&](uint64_t admit_low, uint64_t admit_high) {
    const sched::CaptureQueue::Answer queue = capture.check(admit_low, admit_high);
    return !follow_copies_ && queue == sched::CaptureQueue::kEither ? sched::CaptureQueue::kFits : queue;
  };
  auto room_at = [&](uint32_t beats, uint64_t admit_low, uint64_t admit_high) {
    const sched::RecordSpace::Answer buffer = space.check(beats, admit_low, admit_high);
    const sched::CaptureQueue::Answer queue = queue_at(admit_low, admit_high);
    if (buffer == sched::RecordSpace::kFull || queue == sched::CaptureQueue::kFull) return sched::RecordSpace::kFull;
    if (buffer == sched::RecordSpace::kEither || queue == sched::CaptureQueue::kEither) return sched::RecordSpace::kEither;
    return sched::RecordSpace::kFits;
  };
  auto queue_text = [&](uint64_t admit_low, uint64_t admit_high) {
    uint32_t certain = 0;
    uint32_t possible = 0;
    capture.count(admit_low, admit_high, &certain, &possible);
    return "capture queue holding " + std::to_string(certain) + " to " + std::to_string(possible) + " of " +
           std::to_string(sched::kCaptureDepth) + " entries, with copies losing at most " +
           std::to_string(capture.loss_most()) + " cycles so far and pins released by E + " +
           std::to_string(kPinAfterCopyMost) + " in the model";
  };
  // Pin hold of a death at admission. Deaths are reported one per cycle in order, never in S - 1 of a
  // reserved trigger, and the pin goes in the cycle after the report.
  auto death_hold = [&](uint64_t admit_low, uint64_t admit_high, bool certain) {
    const uint64_t low = std::max(admit_low + 1, report_low + 1);
    uint64_t high = std::max(admit_high + 1, report_high + 1);
    while (release_cycles.count(high)) ++high;
    if (certain) report_low = low;
    report_high = high;
    return sched::Bounds{low + 1, high + 1};
  };
  // Latest release of a pin that the starts allow, from the reference kPins starts later
  auto release_cap = [&](size_t index) {
    const size_t later = index + sched::kPins;
    if (later >= start_cap.size() || start_cap[later] == sched::kNoCap) return sched::kNoCap;
    return start_cap[later] - sched::kPinRestart;
  };
  // Pin hold of an admitted record, from the last request of its copy
  auto copy_hold = [&](size_t index, uint32_t beats, uint64_t admit_low, uint64_t admit_high, bool certain) {
    const uint32_t prims = beats - record::kHeaderBeats;
    const uint64_t after = prims == 0 ? kPinAfterHeader : kPinAfterCopy;
    const uint64_t release = release_cap(index);
    uint64_t end_cap = release != sched::kNoCap && release >= after ? release - after : sched::kNoCap;
    end_cap = std::min(end_cap, end_seen[index]);
    const DecisionResult& result = results[index];
    sched::CopyParts parts;
    for (int s = 0; s < kSources; ++s)
      if (set.enable[s] && !((result.late >> s) & 1u) && result.range_count[s] != 0)
        parts.push_back({s, result.range_count[s]});
    const sched::Bounds end = capture.admit(parts, admit_low, admit_high, certain, end_cap);
    figures.copy_loss_most = std::max(figures.copy_loss_most, capture.loss_most());
    pin_source.copy = capture.last_copy();
    return sched::Bounds{end.low + (prims == 0 ? kPinAfterHeader : kPinAfterCopy), end.high + kPinAfterCopyMost};
  };
  // A candidate that was admitted or died at admission
  auto either_hold = [&](size_t index, uint32_t beats, uint64_t admit_low, uint64_t admit_high) {
    const AdmitRange& range = admit_ranges[index];
    if (admit_high < admit_low) return death_hold(range.low, range.high, true);
    const sched::Bounds died = death_hold(range.low, range.high, false);
    const sched::Bounds copied = copy_hold(index, beats, admit_low, admit_high, false);
    pin_source.death_high = died.high;
    return sched::Bounds{std::min(died.low, copied.low), std::max(died.high, copied.high)};
  };
  auto open_hold = [&](size_t index, uint64_t slot_cycle, uint32_t beats) {
    const AdmitRange& range = admit_ranges[index];
    if (slot_cycle <= range.low + sched::kLateGuard) return death_hold(range.low, range.high, true);
    return either_hold(index, beats, range.low, std::min(range.high, slot_cycle - sched::kLateGuard - 1));
  };
  auto record_beats = [&](const DecisionResult& result) {
    uint32_t beats = record::kHeaderBeats;
    for (int s = 0; s < kSources; ++s)
      if (set.enable[s] && !((result.late >> s) & 1u)) beats += result.range_count[s];
    return beats;
  };

  // Alternatives of the emulator projection, one per admission history the ports allow
  std::unique_ptr<AdmissionTracker> tracker;
  if (throttle_checks) {
    std::vector<uint64_t> placed(special_slots.begin(), special_slots.end());
    for (uint64_t c : claimed_slots)
      if (strobe_cycles_all.count(c)) placed.push_back(c);
    tracker = std::make_unique<AdmissionTracker>(run, replay, placed, strobe_cycles,
                                                 [this, &run](uint64_t low, uint64_t high) {
                                                   return lost_causes_between(low, high, run.end_cycle);
                                                 });
  }
  // A reference that reserves nothing in any alternative
  auto track_pass = [&](size_t i, bool dead) {
    if (!tracker) return;
    if (i >= admit_ranges.size()) {
      tracker->invalidate();
      return;
    }
    if (!tracker->valid()) return;
    unsigned after = 0;
    tracker->admit({dead ? AdmissionTracker::kDead : AdmissionTracker::kPass, 0, admit_ranges[i].low,
                    admit_ranges[i].high, 0, false, -1},
                   &after);
    if (!tracker->valid()) ++figures.tracker_lost;
  };

  RunTally tally;
  const std::vector<uint64_t> ends = spill_ends(index);
  const uint64_t last_epoch_time = ends.empty() ? 0 : ((run.preset + (ends.back() - run.start_cycle)) & kCoarseMask) << 8;
  if (final && !ends.empty()) {
    state.live_epoch = true;
    state.live_from_cycle = ends.back();
    state.live_from_time = last_epoch_time;
  }
  sgt_model::stats::Epochs epochs;
  epochs.run_start(run.start_cycle);
  for (uint64_t end : ends) epochs.spill_end(end, (run.preset + (end - run.start_cycle)) & kCoarseMask);
  uint64_t stage_latest = 0;

  for (size_t i = 0; i < results.size(); ++i) {
    // Start range with the pins. The windows go on loading while every pin is held, so a reference waiting
    // for a pin starts 2 cycles after the release at the latest, or one cycle after the reference before it.
    // A reference that reaches no admission releases its pin at m + 4, and the candidate paths below set the
    // hold of the others.
    if (i < admit_ranges.size()) {
      if (pin_pending) {
        pins.release(pin_hold.low, pin_hold.high, release_cap(i - 1));
        pin_sources.push_back(pin_source);
        if (pin_sources.size() > pins.held()) pin_sources.pop_front();
        for (size_t back = 0; back < pin_sources.size(); ++back) {
          const PinSource& source = pin_sources[pin_sources.size() - 1 - back];
          if (source.copy == sched::kNoCap) continue;
          const uint64_t end = capture.end_of(source.copy).high;
          if (end != sched::kNoCap) pins.lower(back, std::max(source.death_high, end + kPinAfterCopyMost));
        }
      }
      pin_source = {sched::kNoCap, 0};
      AdmitRange& range = admit_ranges[i];
      const sched::Bounds allowed = pins.next_start();
      uint64_t low = std::max(range.low - kStartToAdmit, allowed.low);
      uint64_t latest = range.high - kStartToAdmit;
      if (follow_copies_) latest = std::max(latest, allowed.high);
      if (i > 0) {
        low = std::max(low, start_low + 1);
        if (follow_copies_) latest = std::max(latest, start_latest + 1);
      }
      // Latest start with every pin stall counted, for the epoch of the reference
      const uint64_t chained = i > 0 ? std::min(stage_latest, sched::kNoCap - 1) + 1 : 0;
      stage_latest = std::max({latest, allowed.high, chained, low});
      stage_latest = std::max(std::min(stage_latest, start_cap[i]), low);
      latest = std::max(latest, low);
      latest = std::min(latest, start_cap[i]);
      if (latest < low) {
        if (start_cap[i] >= range.low - kStartToAdmit)
          fail(stimulus + ", reference " + hex(results[i].ref_time) + " (earliest start " +
                   std::to_string(range.low - kStartToAdmit) + " from the frames)",
               "no start before cycle " + std::to_string(low) + ", which the pins held by the references before it allow",
               "a strobe at or after it that needs a start by cycle " + std::to_string(start_cap[i]));
        latest = low;
      }
      if (low > range.low - kStartToAdmit) ++figures.pin_raised_low;
      if (latest > range.high - kStartToAdmit) ++figures.pin_raised_high;
      start_low = low;
      start_latest = latest;
      start_high_of.push_back(latest);
      const DecisionSettings& deciding = deciding_settings(run, results[i].ref_time);
      for (int s = 0; s < kSources; ++s) {
        uint64_t edge = edge_upto[s].empty() ? 0 : edge_upto[s].back();
        if (set.enable[s] && !((results[i].late >> s) & 1u))
          edge = std::max(edge, sgt_model::decision_time_add(results[i].ref_time, deciding.half_width[s]));
        edge_upto[s].push_back(edge);
      }
      range.low = low + kStartToAdmit;
      range.high = latest + kStartToAdmit;
      eight_in_range(run, state, results[i], i);
      pin_hold = {range.low, range.high};
      pin_pending = true;
    }
    const DecisionResult& result = results[i];
    const uint64_t t = result.ref_time;
    // Outcomes of references of an earlier epoch than the last went into the bank of that epoch. At a run start
    // that bank's collection ends, so a flush of such a reference is counted nowhere. The condition-stage outcome
    // comes one cycle before the admission, and a reference whose range of that cycle holds the last spill end
    // may belong to either epoch.
    const bool staged = i < admit_ranges.size();
    const sgt_model::stats::EpochSpan span =
        epochs.of_reference(t, staged ? admit_ranges[i].low - 1 : 0,
                            staged ? std::min(stage_latest, sched::kNoCap - kStartToAdmit) + kStartToAdmit - 1
                                   : sched::kNoCap);
    const bool live = span.first == ends.size();
    const bool epoch_open = !live && span.last == ends.size();
    if (epoch_open && !result.alternatives.empty() && open_epoch_match.empty())
      open_epoch_match = "reference " + hex(t) + " with an open match";
    const auto saved_outcomes = state.outcome_counts;
    const auto saved_dead = state.dead;
    const auto saved_conditions = state.cond_counts;
    const uint64_t saved_references = state.references;
    const uint64_t saved_accepted = state.accepted;
    const uint32_t latency = run.latency_for(t);
    const uint64_t slot = sched::slot_of(t, latency);
    const uint64_t slot_cycle = run.cycle_of(slot);
    const bool decided = i < run.horizon_cycle.size();
    if (!final && slot_cycle > run.end_cycle + 1) {
      // Only references whose slot passed before the run ended are judged. Candidates covered before the run
      // start and reserved after its end are flushed; those certainly admitted bound the flush count from below.
      // A trigger released in the run-start cycle goes out with its strobe in the next cycle, so its slot is
      // judged with the run.
      if (!decided || run.horizon_cycle[i] >= run.end_cycle) break;
      if (!result.alternatives.empty() && unsupported.empty())
        unsupported = "reference " + hex(t) + " with an open match, judged before a run start";
      const bool candidate = result.outcome != DecisionOutcome::kNoMatch &&
                             result.outcome != DecisionOutcome::kPrescaled && !run.inhibited(t);
      if (tracker) tracker->invalidate();
      // Outcomes of the bank latched at the run start, each decided when it comes well before the run start
      const bool reached = i < admit_ranges.size() && admit_ranges[i].high + kNearEnd < run.end_cycle;
      auto log_tail = [&](int kind, int cause, bool known) {
        const uint64_t stage_high = i < admit_ranges.size() ? admit_ranges[i].high : run.end_cycle;
        const OutcomeEntry entry{t, kind, cause, result.matched, result.accepted, 0, run.end_cycle, run.end_cycle,
                                 !known, run.horizon_cycle[i], stage_high, span};
        (live || epoch_open ? state.outcome_log : state.tail_lost_log).push_back(entry);
      };
      if (live || epoch_open)
        for (int c = 0; c < kConditions; ++c) tally.tail_matched[c] += (result.matched >> c) & 1u;
      if (!candidate) {
        if (result.outcome == DecisionOutcome::kNoMatch)
          log_tail(0, -1, reached);
        else if (result.outcome == DecisionOutcome::kPrescaled)
          log_tail(1, -1, reached);
        else
          log_tail(3, sched::kInhibit, reached);
        continue;
      }
      const uint16_t sharing = static_cast<uint16_t>(result.matched & result.accepted);
      if (live || epoch_open) tally.flush.possible(sharing);
      if (live) {
        if (i < admit_ranges.size() && admit_ranges[i].high < run.end_cycle) tally.flush.reached(sharing);
        if (run.horizon_cycle[i] + kNearEnd >= run.end_cycle) ++tally.covered_near_end;
      }
      // One not certainly admitted may have died at admission before the run ended, counted in a record of
      // this run, or been flushed
      Loss open_loss{run.horizon_cycle[i], run.end_cycle, sched::kSpacing};
      open_loss.alternatives = static_cast<uint16_t>((1u << sched::kEmulator) | (1u << sched::kFull));
      const uint32_t spacing = run.spacing_at(run.horizon_cycle[i]);
      timeline.configure(spacing);
      auto special_after = special_slots.lower_bound(slot_cycle > spacing ? slot_cycle - spacing + 1 : 0);
      const uint32_t beats = record_beats(result);
      const uint64_t admit_low = admit_ranges[i].low;
      const uint64_t admit_high = std::min(admit_ranges[i].high, slot_cycle - sched::kLateGuard - 1);

      // An open candidate that the timeline and the record space leave room for may hold its slot, so it
      // raises the upper projection, takes its record space and keeps later slots within SPACING open, as
      // a judged one does. Otherwise a later candidate could count as certain while this one took its
      // emulator room.
      auto open_reservation = [&]() {
        log_tail(3, sched::kFlush, false);
        state.losses.push_back(open_loss);
        pin_hold = open_hold(i, slot_cycle, beats);
        if (slot_cycle <= admit_low + sched::kLateGuard) return;
        if (room_at(beats, admit_low, admit_high) == sched::RecordSpace::kFull) return;
        if (throttle_checks) {
          settle_events(admit_low, false);
          reserve_high(slot_cycle, admit_low, admit_high, false);
        }
        space.admit(beats, slot_cycle, false);
        space.set_return(slot_cycle, slot_cycle + kDropSlack, kSkipCycles);
        maybe_spacing = {slot_cycle, spacing};
      };
      const bool had_last = timeline.have_last();
      const uint64_t previous_last = timeline.last_slot();
      if (!timeline.admit(t, latency).admitted) {
        // The last slot is a certain reservation, so the candidate died with cause spacing unless it was late
        log_tail(3, sched::kSpacing, reached && slot_cycle > admit_ranges[i].high + sched::kLateGuard);
        state.losses.push_back(open_loss);
        pin_hold = open_hold(i, slot_cycle, beats);
        continue;
      }
      const bool maybe_near = maybe_spacing.first != 0 && static_cast<int64_t>(slot_cycle - maybe_spacing.first) <
                                                             static_cast<int64_t>(maybe_spacing.second);
      if (maybe_near || (special_after != special_slots.end() && *special_after < slot_cycle) ||
          claim_near(slot_cycle, spacing, run.horizon_cycle[i], slot_cycle) != 0) {
        timeline.restore(had_last, previous_last);
        open_reservation();
        continue;
      }
      bool fits = room_at(beats, admit_low, admit_high) == sched::RecordSpace::kFits;
      if (throttle_checks) {
        settle_events(admit_low, false);
        configure_bank(projection, run.throttle_at(admit_low));
        throttle::EmulatorBank pessimistic = upper_bound(admit_low, admit_high);
        bound_bank(pessimistic, replay, admit_low, admit_high, true);
        fits = fits && pessimistic.projection_admits(static_cast<int64_t>(slot_cycle));
        settle_events(admit_low, true);
      }
      if (!fits || admit_high + 2 >= run.end_cycle) {
        timeline.restore(had_last, previous_last);
        open_reservation();
        continue;
      }
      projection.reserve(static_cast<int64_t>(slot_cycle));
      if (throttle_checks) reserve_high(slot_cycle, admit_low, admit_high, true);
      admitted_slots.push_back(slot_cycle);
      release_cycles.insert(slot_cycle - 1);
      space.admit(beats, slot_cycle);
      space.set_return(slot_cycle, slot_cycle + kDropSlack, kSkipCycles);
      pin_hold = copy_hold(i, beats, admit_low, admit_high, true);
      if (live) tally.flush.certain(sharing);
      log_tail(3, sched::kFlush, true);
      continue;
    }
    if (final && !decided) {
      fail(stimulus, "every reference covered by the horizon after drain",
           "reference " + hex(t) + " never covered in the model");
    }
    ++state.references;
    if (decided) figures.worst_coverage = std::max(figures.worst_coverage, run.horizon_cycle[i] - run.cycle_of(t >> 8));
    int cause = -1;
    bool strobe = false;
    bool admitted = false;
    uint16_t causes = 0;

    // Another legal choice of eight that no record shows may change the match, and with it the candidacy
    const bool inhibited = run.inhibited(t);
    auto admits = [&](DecisionOutcome outcome) {
      return outcome != DecisionOutcome::kNoMatch && outcome != DecisionOutcome::kPrescaled && !inhibited;
    };
    bool candidacy_open = false;
    for (const auto& alternative : result.alternatives)
      candidacy_open = candidacy_open || admits(alternative.outcome) != admits(result.outcome);
    if (result.prescaler_open != 0 && unsupported.empty())
      unsupported = "reference " + hex(t) + " with an open match on the prescaled conditions " +
                    hex(result.prescaler_open);
    if (candidacy_open && !decided && unsupported.empty())
      unsupported = "reference " + hex(t) + " with an open candidacy, never covered";
    if (candidacy_open && tracker) tracker->invalidate();
    const size_t losses_before = state.losses.size();
    const size_t open_causes_before = state.open_causes.size();
    // Pin hold of a death that another legal choice of eight may leave without a candidacy
    auto open_death_hold = [&](const sched::Bounds& died) {
      if (!candidacy_open || i >= admit_ranges.size()) return died;
      return sched::Bounds{std::min(died.low, admit_ranges[i].low), std::max(died.high, admit_ranges[i].high)};
    };
    if (result.outcome == DecisionOutcome::kNoMatch) {
      state.outcome_counts[0]++;
      track_pass(i, false);
    } else if (result.outcome == DecisionOutcome::kPrescaled) {
      state.outcome_counts[1]++;
      track_pass(i, false);
    } else if (run.inhibited(t)) {
      cause = sched::kInhibit;
      state.dead[cause]++;
      track_pass(i, false);
    } else if (predict_late && decided &&
               (causes = open_admission(run, results, i, slot_cycle, admit_bound[i],
                                        strobe_index < strobes.size() && strobes[strobe_index].cycle == slot_cycle,
                                        near_special(slot_cycle, admit_bound[i]) ||
                                  (timeline.have_last() && sched::coarse_diff(slot, timeline.last_slot()) <
                                                               static_cast<int64_t>(set.spacing)))) != 0) {
      cause = __builtin_ctz(causes);
      state.dead[cause]++;
      track_pass(i, true);
      Loss loss{run.horizon_cycle[i] > kDeclareSlack ? run.horizon_cycle[i] - kDeclareSlack : 0, admit_bound[i], cause};
      loss.alternatives = static_cast<uint16_t>(causes & ~(1u << cause));
      if (loss.alternatives != 0)
        state.open_causes.push_back({causes, cause, static_cast<uint16_t>(result.matched & result.accepted)});
      state.losses.push_back(loss);
      pin_hold = open_death_hold(
          death_hold(admit_ranges[i].low, std::max(admit_ranges[i].high, admit_bound[i]), !candidacy_open));
    } else {
      maybe_kept = false;
      const bool had_last = timeline.have_last();
      const uint64_t previous_last = timeline.last_slot();
      const uint64_t spacing_cycle = decided ? run.horizon_cycle[i] : slot_cycle;
      const uint32_t spacing = run.spacing_at(spacing_cycle);
      timeline.configure(spacing);

      // Record space and projection: the admission cycle lies in the reference's admission range and before
      // the slot less the late guard
      const uint64_t admit_low = decided ? admit_ranges[i].low : slot_cycle;
      const uint64_t admit_high =
          std::min(decided ? admit_ranges[i].high : slot_cycle, slot_cycle - sched::kLateGuard - 1);
      const bool late_certain = decided && slot_cycle <= admit_low + sched::kLateGuard;
      const bool late_open = decided && !late_certain && slot_cycle <= admit_ranges[i].high + sched::kLateGuard;
      if (late_open) ++figures.late_open;

      // A special placed in P - 1 with its slot P less than SPACING before the candidate's keeps SPACING from
      // every reservation then pending, so the slot was never reserved. Placed at or before the admission it
      // was seen and the candidate died with cause spacing. Placed after it, the candidate died at admission
      // of its own, since a dead candidate holds no slot. Placed within the admission window, either.
      // A candidate on either side of a claimed calibration slot was admitted after the claim, so it saw it
      // unless the calibration was dropped before the admission.
      bool special_near = false;
      bool special_open = false;
      bool unreserved = false;
      auto special_after = special_slots.lower_bound(slot_cycle > spacing ? slot_cycle - spacing + 1 : 0);
      if (special_after != special_slots.end() && *special_after < slot_cycle) {
        const uint64_t placed = *special_after - 1;
        if (placed <= admit_low)
          special_near = true;
        else if (placed <= admit_high)
          special_open = true;
        else
          unreserved = true;
      }
      const int claim = claim_near(slot_cycle, spacing, admit_low, admit_high);
      if (claim == 1) special_near = true;
      const bool claim_open = claim == 2;
      if (!late_certain && (special_open || claim_open)) ++figures.spacing_open;
      // A slot that may have been reserved before: a candidate less than SPACING after it (the same slot
      // included) that sends no strobe died with cause spacing; one that strobes shows the slot was never
      // reserved.
      const bool strobe_here = strobe_index < strobes.size() && strobes[strobe_index].cycle == slot_cycle;
      bool maybe_near = false;
      if (maybe_spacing.first != 0) {
        if (static_cast<int64_t>(slot_cycle - maybe_spacing.first) < static_cast<int64_t>(maybe_spacing.second))
          maybe_near = !strobe_here;
        else
          maybe_spacing = {0, 0};
      }
      // A candidate that may have come late and sends no strobe may have died late
      const bool late_maybe = late_open && !strobe_here;
      sched::Admission admission;
      if (late_certain) {
        if (strobe_here)
          fail(stimulus + ", reference " + hex(t) + " (carrying and covering frames allow the merge start from cycle " +
                   std::to_string(admit_low - kStartToAdmit) + ")",
               "admission from cycle " + std::to_string(admit_low) + " and a death with cause late",
               "strobe at now " + hex(slot) + " (cycle " + std::to_string(slot_cycle) + ")");
        admission.slot = slot;
        admission.cause = sched::kLate;
      } else if (special_near || maybe_near) {
        admission.slot = slot;
        admission.cause = sched::kSpacing;
      } else {
        admission = timeline.admit(t, latency);
      }

      const uint32_t beats = record_beats(result);
      const sched::RecordSpace::Answer room = room_at(beats, admit_low, admit_high);
      const bool never_reserved = unreserved || special_open;
      int maybe_cause = -1;
      uint16_t causes_left_open = 0;  // other causes of an admission death the stimulus leaves open

      // The alternatives, before and after this candidate's own strobe and records
      unsigned tracked = 0;
      unsigned tracked_after = 0;
      if (tracker && !decided) tracker->invalidate();
      if (tracker && tracker->valid()) {
        AdmissionTracker::Kind kind = AdmissionTracker::kNormal;
        if (late_certain || special_near || room == sched::RecordSpace::kFull)
          kind = AdmissionTracker::kDead;
        else if (never_reserved)
          kind = AdmissionTracker::kUnreserved;
        else if (claim_open || late_maybe || room == sched::RecordSpace::kEither)
          kind = AdmissionTracker::kEither;
        // A strobe at the slot is this candidate's when its record carries the reference time
        bool own_strobe = false;
        if (strobe_here) {
          const size_t global = strobe_global[strobe_index];
          own_strobe = global >= records_.size() || records_[global].size() < 2 || (records_[global][1] & kTimeMask) == t;
        }
        tracked = tracker->admit({kind, slot_cycle, admit_low, admit_high, spacing, own_strobe, drop_cause(slot_cycle)},
                                 &tracked_after);
        if (!tracker->valid()) ++figures.tracker_lost;
        figures.tracker_peak = std::max(figures.tracker_peak, tracker->size());
      }
      const unsigned kReservedOnly = AdmissionTracker::kReserved;
      const unsigned kEmulatorOnly = AdmissionTracker::kEmulator;
      std::string projection_text;  // bounds of F_proj - S at the admission, for a failure report
      if (admission.admitted) {
        const sched::RecordSpace::Answer answer = room;
        const sched::CaptureQueue::Answer queue = queue_at(admit_low, admit_high);
        if (queue == sched::CaptureQueue::kFull) {
          ++figures.capture_full;
          if (space.check(beats, admit_low, admit_high) == sched::RecordSpace::kFits) ++figures.capture_full_room;
        }
        if (queue == sched::CaptureQueue::kEither) ++figures.capture_either;
        // Evidence at the slot: a strobe whose record carries this reference time
        bool seen = false;
        if (strobe_index < strobes.size() && strobes[strobe_index].cycle == slot_cycle) {
          const size_t global = strobe_global[strobe_index];
          seen = global >= records_.size() || records_[global].size() < 2 ||
                 (records_[global][1] & kTimeMask) == t;
        }
        bool full = answer == sched::RecordSpace::kFull;
        if (answer == sched::RecordSpace::kFull && seen)
          fail(stimulus + ", reference " + hex(t) + " (" + std::to_string(beats) + " beats, admission between cycles " +
                   std::to_string(admit_low) + " and " + std::to_string(admit_high) + ")",
               "death with cause full (record beats held at least " + std::to_string(space.held_lower(admit_high)) +
                   " of " + std::to_string(sched::kRecordRingBeats) + ", " + queue_text(admit_low, admit_high) + ")",
               "strobe at now " + hex(slot) + " with its record");
        bool full_maybe = false;
        if (queue == sched::CaptureQueue::kEither && !seen && never_reserved) {
          // Never reserved, so it died at admission of its own
          full = true;
        } else if (queue == sched::CaptureQueue::kEither && !seen) {
          // The capture queue leaves the check open, and a strobe never tells it apart. Without a drop cause in
          // the record after the slot the candidate died with cause full, and without cause full in a record
          // that may count the loss it was dropped at release. With both, either stays open.
          const int release = drop_cause(slot_cycle);
          const bool dropped = release >= 0 && ((lost_causes_after(slot_cycle - 1) >> release) & 1u);
          const bool died = (lost_causes_between(admit_low, admit_high, run.end_cycle) >> sched::kFull) & 1u;
          full = died || !dropped;
          if (dropped && died) {
            full_maybe = true;
            maybe_cause = release;
          }
        } else if (answer == sched::RecordSpace::kEither && !seen && !never_reserved) {
          // Either full at admission or dropped at release; a drop needs the marks or a full release log
          if (choke_possible(slot_cycle, set) || log_full_possible(state.log_drops, slot_cycle - 1))
            fail(stimulus + ", reference " + hex(t) + " (" + std::to_string(beats) +
                     " beats, admission between cycles " + std::to_string(admit_low) + " and " +
                     std::to_string(admit_high) + ", record beats held " +
                     std::to_string(space.held_lower(admit_high)) + " to " +
                     std::to_string(space.held_upper(admit_low)) + ", " + queue_text(admit_low, admit_high) + ")",
                 "a stimulus that tells a full record buffer from a release drop", "no strobe at now " + hex(slot));
          full = true;
        }
        if (answer == sched::RecordSpace::kEither) ++figures.full_either;

        // Emulator projection: drops before the admission window are applied, those inside it may be
        if (throttle_checks) {
          settle_events(admit_low, false);
          configure_bank(projection, run.throttle_at(admit_low));
          // Events inside the admission window: drops may have lowered the projection, specials raised it
          throttle::EmulatorBank optimistic = projection;
          for (const auto& event : events) {
            if (event.first > admit_high) break;
            if (event.second.drop && !event.second.low_done) lower_drop(optimistic, event.first, event.second);
          }
          configure_bank(optimistic, run.throttle_at(admit_low));
          bound_bank(optimistic, replay, admit_low, admit_high, false);
          throttle::EmulatorBank pessimistic = upper_bound(admit_low, admit_high);
          bound_bank(pessimistic, replay, admit_low, admit_high, true);
          bool fits = pessimistic.projection_admits(static_cast<int64_t>(slot_cycle));
          const bool fits_optimistic = optimistic.projection_admits(static_cast<int64_t>(slot_cycle));
          for (int e = 0; e < throttle::kEmulators; ++e) {
            const throttle::EmuSettings& emu = pessimistic.emulator[e].settings();
            if (!emu.enabled()) continue;
            projection_text += ", emulator " + std::to_string(e) + " " + std::to_string(emu.depth) + "x" +
                               std::to_string(emu.readout) + " F_proj - S " +
                               std::to_string(optimistic.emulator[e].projection() - static_cast<int64_t>(slot_cycle)) +
                               " to " +
                               std::to_string(pessimistic.emulator[e].projection() - static_cast<int64_t>(slot_cycle)) +
                               " (allowance " + std::to_string(pessimistic.emulator[e].allowance()) + ")";
          }
          // The alternatives decide where they are followed, because the settled bound takes a drop as
          // having the newest reservation after it even when that reservation may have come later. The two
          // bounds decide the rest.
          const bool followed = tracked != 0;
          const bool tracker_decides = tracked == kReservedOnly || tracked == kEmulatorOnly;
          if (fits == fits_optimistic && tracker_decides && fits != (tracked == kReservedOnly))
            ++figures.tracker_conflicts;
          bool open = fits != fits_optimistic;
          if (followed) {
            open = !tracker_decides;
            if (tracker_decides) fits = tracked == kReservedOnly;
            if (tracker_decides && fits != fits_optimistic) ++figures.emulator_tracked;
          }
          if (open) {
            ++figures.emulator_either;
            if (followed && tracker->split_by_cycle()) ++figures.emulator_by_cycle;
            if (followed && fits == fits_optimistic) ++figures.emulator_bounds_only;
            for (const auto& event : events)
              if (event.first + 1 >= admit_low && event.first <= admit_high) {
                ++figures.emulator_in_range;
                break;
              }
            // Without a strobe the trigger died at admission or was dropped at release. The causes carried by
            // the next records tell the two apart where only one of them fits.
            if (full) {
              // Dead at admission, of the emulator if it failed, since that check comes before full. Records
              // that may count the loss without an emulator cause make it full, otherwise both stay open.
              fits = !((lost_causes_between(admit_low, admit_high, run.end_cycle) >> sched::kEmulator) & 1u);
              if (!fits) causes_left_open = static_cast<uint16_t>(1u << sched::kEmulator);
            } else if (never_reserved) {
              fits = false;
            } else if (tracked_after == kReservedOnly || tracked_after == kEmulatorOnly) {
              fits = tracked_after == kReservedOnly;
            } else if (!seen) {
              const int release = drop_cause(slot_cycle);
              const bool dropped = release >= 0 && ((lost_causes_after(slot_cycle - 1) >> release) & 1u);
              const bool died = ((lost_causes_after(admit_low) | lost_causes_after(admit_high)) >> sched::kEmulator) & 1u;
              fits = dropped || !died;
              if (dropped && died) {
                maybe_cause = release;
                fits = false;
              }
            } else {
              fits = true;
            }
          }
          settle_events(admit_low, true);
          if (causes_left_open != 0) {
            ++figures.emulator_or_full;
          } else if (maybe_cause >= 0 && !full) {
            // Both stay open until a later candidate tells the two apart
            timeline.restore(had_last, previous_last);
            keep_maybe_slot(slot_cycle, admit_low, admit_high, spacing, true);
            admission.admitted = false;
            admission.cause = sched::kEmulator;
          } else if (!fits) {
            if (seen)
              fail(stimulus + ", reference " + hex(t) + ", admission between cycles " + std::to_string(admit_low) +
                       " and " + std::to_string(admit_high),
                   "death with cause emulator (projection over the reservations overflows at slot " + hex(slot) + ")",
                   "strobe at now " + hex(slot));
            if (answer == sched::RecordSpace::kFull) ++figures.emulator_over_full;
            timeline.restore(had_last, previous_last);
            admission.admitted = false;
            admission.cause = sched::kEmulator;
          }
        }
        // Full where the emulator passed or stayed open
        if (full && admission.admitted) {
          timeline.restore(had_last, previous_last);
          admission.admitted = false;
          admission.cause = sched::kFull;
          if (full_maybe) {
            keep_maybe_slot(slot_cycle, admit_low, admit_high, spacing, true);
            space.admit(beats, slot_cycle, false);
            space.set_return(slot_cycle, slot_cycle + kDropSlack, kSkipCycles);
          }
        }
        if (admission.admitted && unreserved)
          fail(stimulus + ", reference " + hex(t) + ", admission between cycles " + std::to_string(admit_low) + " and " +
                   std::to_string(admit_high) + projection_text,
               "no special placed less than SPACING before the reserved slot " + hex(slot),
               "special at cycle " + std::to_string(*special_after) + " placed in cycle " +
                   std::to_string(*special_after - 1) + ", after the admission");
        if (admission.admitted && special_open) {
          timeline.restore(had_last, previous_last);
          admission.admitted = false;
          admission.cause = sched::kSpacing;
        }
        // Admitted before or after a dropped calibration stopped counting: a strobe at the slot shows the claim
        // was not seen. Without one the candidate saw the claim, or was reserved and dropped at release when a
        // release check may fail there.
        if (admission.admitted && claim_open && !strobe_here) {
          const int release = drop_cause(slot_cycle);
          timeline.restore(had_last, previous_last);
          admission.admitted = false;
          admission.cause = sched::kSpacing;
          if (release >= 0) {
            maybe_cause = release;
            keep_maybe_slot(slot_cycle, admit_low, admit_high, spacing, true);
          }
        }
      }
      // Admitted unless it came late. Without a strobe it died late, or it was reserved and dropped at release
      // when a release check may fail there.
      if (admission.admitted && late_maybe) {
        const int release = drop_cause(slot_cycle);
        timeline.restore(had_last, previous_last);
        admission.admitted = false;
        admission.cause = sched::kLate;
        if (release >= 0) {
          admission.cause = release;
          maybe_cause = sched::kLate;
          keep_maybe_slot(slot_cycle, admit_low, admit_high, spacing, true);
        }
      }
      // Placed within the admission window, the special was seen or the candidate died of its own. The same holds
      // for a calibration dropped within the window.
      int special_alternative = -1;
      if ((special_open || claim_open) && !admission.admitted && admission.cause != sched::kSpacing) {
        special_alternative = admission.cause;
        admission.cause = sched::kSpacing;
      }
      if (admission.admitted) {
        last_admitted_slot = admission.slot;
        if (throttle_checks) reserve_high(slot_cycle, admit_low, admit_high, true);
        projection.reserve(static_cast<int64_t>(slot_cycle));
        admitted_slots.push_back(slot_cycle);
        release_cycles.insert(slot_cycle - 1);
        state.admitted.push_back({slot_cycle, admit_high});
        space.admit(beats, slot_cycle);
        admitted = true;
      }
      if (!admission.admitted) {
        cause = admission.cause;
        Loss loss{admit_low, late_certain ? admit_ranges[i].high : slot_cycle - sched::kLateGuard - 1, cause};
        if (maybe_slots.count(slot_cycle)) {
          loss.high = slot_cycle;
          if (maybe_cause >= 0 && maybe_cause != cause) loss.alternatives = static_cast<uint16_t>(1u << maybe_cause);
        }
        if (special_alternative >= 0) loss.alternatives |= static_cast<uint16_t>(1u << special_alternative);
        loss.alternatives |= static_cast<uint16_t>(causes_left_open & ~(1u << cause));
        if (late_maybe) {
          if (cause != sched::kLate) loss.alternatives |= static_cast<uint16_t>(1u << sched::kLate);
          loss.high = std::max(loss.high, maybe_slots.count(slot_cycle) ? slot_cycle : admit_ranges[i].high);
        }
        if (maybe_near && throttle_checks) {
          // With the earlier slot never reserved this one may have been reserved and dropped at release, so the
          // upper bound takes it as a reservation that may not have been made
          settle_events(admit_low, true);
          keep_maybe_slot(slot_cycle, admit_low, admit_high, spacing, false);
        }
        if (maybe_near) {
          // With the slot never reserved it was admitted and lost at admission or at release
          for (int k : {sched::kEmulator, sched::kFull, sched::kLock, sched::kError, sched::kChoke, sched::kAutochoke,
                        sched::kBackpressure})
            loss.alternatives |= static_cast<uint16_t>(1u << k);
          loss.alternatives &= static_cast<uint16_t>(~(1u << cause));
          loss.high = slot_cycle;
        }
        if (loss.alternatives != 0)
          state.open_causes.push_back({static_cast<uint16_t>(loss.alternatives | (1u << cause)), cause,
                                       static_cast<uint16_t>(result.matched & result.accepted)});
        state.losses.push_back(loss);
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
        throttle::ReleaseView view;
        int throttle_cause = -1;
        if (throttle_checks) {
          view = release_view(replay, run, slot_cycle);
          throttle_cause = throttle::release_cause(view);
        }
        if (strobe_index < strobes.size() && strobes[strobe_index].cycle == slot_cycle) {
          // The admission came at least kLateGuard + 1 cycles before the slot
          if (decided && slot_cycle < admit_low + sched::kLateGuard + 1)
            fail(stimulus + ", reference " + hex(t) + " (carrying and covering frames allow the merge start from cycle " +
                     std::to_string(admit_low - kStartToAdmit) + ")",
                 "admission from cycle " + std::to_string(admit_low) + ", so no strobe before cycle " +
                     std::to_string(admit_low + sched::kLateGuard + 1),
                 "strobe at now " + hex(slot) + " (cycle " + std::to_string(slot_cycle) + ")");
          ++figures.early_checked;
          if (throttle_cause >= 0)
            fail(stimulus + ", reference " + hex(t) + " reserved at slot " + hex(slot) + " (cycle " +
                     std::to_string(slot_cycle) + "); " + replay_describe(replay, run, slot_cycle),
                 "drop at release with cause " + std::string(sched::cause_name(throttle_cause)) + " (" +
                     throttle::describe(view) + ")",
                 "strobe");
          figures.most_outstanding_at_strobe = std::max(figures.most_outstanding_at_strobe, outstanding);
          if (marks.certain())
            fail(stimulus, "release at " + hex(slot) + " dropped with cause backpressure (unsent beats above the high mark)",
                 "strobe");
          strobe = true;
          ++strobe_index;
        } else if (throttle_cause >= 0) {
          cause = throttle_cause;
          state.losses.push_back({slot_cycle, slot_cycle, cause});
          events.insert({slot_cycle - 1, {true, slot_cycle}});
          state.log_drops[slot_cycle - 1] = kLogPhysics;
        } else {
          if (throttle_checks) events.insert({slot_cycle - 1, {true, slot_cycle}});
          state.log_drops[slot_cycle - 1] = kLogPhysics;
          const bool log_full = log_full_possible(state.log_drops, slot_cycle - 1);
          // A drop below the beat marks needs a release log that may be full
          if (!expect_no_drops && !marks.possible())
            figures.fewest_outstanding_at_log_drop = std::min(figures.fewest_outstanding_at_log_drop, outstanding);
          if (expect_no_drops || (!marks.possible() && !log_full))
            fail(stimulus + ", reference " + hex(t) + (throttle_checks ? " (" + replay_describe(replay, run, slot_cycle) + ")" : "") +
                     " (covered by every watermark " +
                     std::to_string(static_cast<int64_t>(run.horizon_cycle[i] - run.cycle_of(t >> 8))) +
                     " cycles after its coarse time), L " + std::to_string(latency) + ", dead late counter " +
                     std::to_string(read_quiet(SGT_DEAD(sched::kLate))) + ", released records not yet sent " +
                     std::to_string(outstanding) + "; admission between cycles " + std::to_string(admit_low) +
                     " and " + std::to_string(admit_high) + projection_text + ", " +
                     queue_text(admit_low, admit_high) + "; " + outcome_summary(),
                 "strobe at now " + hex(slot) + " (cycle " + std::to_string(slot_cycle) + ")",
                 (strobe_index < strobes.size() ? "next strobe at now " + hex(strobes[strobe_index].now)
                                                : std::string("no strobe")) +
                     ", " + lost_describe(slot_cycle - 1));
          cause = sched::kBackpressure;
          state.losses.push_back({slot_cycle, slot_cycle, cause});
        }
      }
      if (strobe) {
        state.outcome_counts[2]++;
        ++state.accepted;
        const size_t shown = strobe_global[strobe_index - 1];
        if (shown < records_.size() && records_[shown].size() >= 2 && (records_[shown][1] & kTimeMask) == t) {
          bool legal = false;
          bool oldest = false;
          shown_choice[i] = record_choice(run, result, records_[shown], &legal, &oldest);
          other_eights += !oldest;
        }
        // Expected record
        Expected expected;
        expected.ref_source = ref;
        expected.run = index;
        record::Fields& fields = expected.fields;
        fields.event = static_cast<uint32_t>(strobe_global[strobe_index - 1] - first_strobe_global);
        fields.type = sched::kTypePhysics;
        fields.ref_time = t;
        fields.truncated = result.truncated;
        fields.truncated_either = result.truncated_free;
        fields.matched = result.matched;
        fields.accepted = result.accepted;
        fields.late = result.late;
        fields.incomplete = result.incomplete;
        const DecisionSettings& deciding = deciding_settings(run, t);
        for (int s = 0; s < kSources; ++s) {
          if (!set.enable[s] || ((result.late >> s) & 1u)) continue;
          expected.in_window[s] = record::window(run.committed[s], t, deciding.half_width[s]);
          std::vector<record::Prim> list = expected.in_window[s];
          if (list.size() > record::kWindowDepth) list.resize(record::kWindowDepth);
          fields.prims[s] = list;
          fields.counts[s] = static_cast<uint8_t>(list.size());
          if (fields.counts[s] != result.range_count[s])
            fail("model", "decision and record windows agree", "source " + std::to_string(s));
        }
        released_beats += fields.beats();
        marks.update(static_cast<int64_t>(released_beats) - static_cast<int64_t>(sent_beats_[std::min(slot_cycle + 1, sent_beats_.size() - 1)]));
        expected.valid = true;
        state.expected.push_back({strobe_global[strobe_index - 1], expected});
        if (fields.beats() != beats) fail("model", "record size at admission and release agree", std::to_string(beats));
      } else if (cause >= 0) {
        state.dead[cause]++;
      }

      // Return of the record space, sent or skipped in slot order
      if (admitted && strobe) {
        const size_t global = strobe_global[strobe_index - 1];
        if (global < record_end_cycle_.size())
          space.set_return(record_end_cycle_[global], record_end_cycle_[global] + kReturnSlack, 0);
        else
          space.set_return(~0ULL, ~0ULL, 0);
      } else if (admitted) {
        space.set_return(slot_cycle, slot_cycle + kDropSlack, kSkipCycles);
      }

      // Capture queue entry and pin hold
      if (decided) {
        if (admitted)
          pin_hold = copy_hold(i, beats, admit_low, admit_high, true);
        else if (maybe_kept || maybe_near)
          pin_hold = either_hold(i, beats, admit_low, admit_high);
        else
          pin_hold = open_death_hold(death_hold(admit_ranges[i].low, admit_ranges[i].high, !candidacy_open));
      }
      if (candidacy_open && ((admitted && !strobe) || maybe_kept || (maybe_near && throttle_checks)) &&
          unsupported.empty())
        unsupported = "reference " + hex(t) + " with an open candidacy that may hold its slot";
    }

    // A candidacy that only another legal choice of eight gives dies at admission, or the bench does not
    // follow it
    uint16_t open_deaths = 0;
    if (candidacy_open && !admits(result.outcome) && decided) {
      const uint64_t admit_low = admit_ranges[i].low;
      Loss loss{admit_low, slot_cycle - sched::kLateGuard - 1, sched::kSpacing};
      const bool strobe_here = strobe_index < strobes.size() && strobes[strobe_index].cycle == slot_cycle;
      if (predict_late) {
        const bool spacing_kills =
            near_special(slot_cycle, admit_bound[i]) ||
            (timeline.have_last() &&
             sched::coarse_diff(slot, timeline.last_slot()) < static_cast<int64_t>(set.spacing));
        open_deaths = open_admission(run, results, i, slot_cycle, admit_bound[i], strobe_here, spacing_kills);
        loss = {run.horizon_cycle[i] > kDeclareSlack ? run.horizon_cycle[i] - kDeclareSlack : 0, admit_bound[i], 0};
      }
      if (open_deaths == 0 && slot_cycle <= admit_low + sched::kLateGuard) {
        open_deaths = 1u << sched::kLate;
        loss.high = admit_ranges[i].high;
      }
      if (open_deaths == 0) {
        const bool had_last = timeline.have_last();
        const uint64_t previous_last = timeline.last_slot();
        timeline.configure(run.spacing_at(run.horizon_cycle[i]));
        const bool free = timeline.admit(t, latency).admitted;
        timeline.restore(had_last, previous_last);
        if (!free) {
          open_deaths = 1u << sched::kSpacing;
          if (slot_cycle <= admit_ranges[i].high + sched::kLateGuard) {
            open_deaths |= 1u << sched::kLate;
            loss.high = std::max(loss.high, admit_ranges[i].high);
          }
        }
      }
      if (open_deaths == 0) {
        if (unsupported.empty()) unsupported = "reference " + hex(t) + " with an open candidacy and its slot free";
      } else {
        loss.cause = __builtin_ctz(open_deaths);
        loss.alternatives = static_cast<uint16_t>(open_deaths & ~(1u << loss.cause));
        loss.optional = true;
        state.losses.push_back(loss);
        const sched::Bounds died =
            death_hold(admit_ranges[i].low,
                       predict_late ? std::max(admit_ranges[i].high, admit_bound[i]) : admit_ranges[i].high,
                       false);
        pin_hold.high = std::max(pin_hold.high, died.high);
      }
    }
    if (candidacy_open && admits(result.outcome))
      for (size_t k = losses_before; k < state.losses.size(); ++k) state.losses[k].optional = true;
    for (int c = 0; c < kConditions; ++c) {
      if (!((result.matched >> c) & 1u)) continue;
      state.cond_counts[c][0]++;
      if (!((result.accepted >> c) & 1u))
        state.cond_counts[c][1]++;
      else if (strobe)
        state.cond_counts[c][2]++;
      else
        state.cond_counts[c][3 + cause]++;
    }
    const uint64_t outcome_cycle = strobe || admitted ? slot_cycle : decided ? run.horizon_cycle[i] : slot_cycle;
    const int kind = result.outcome == DecisionOutcome::kNoMatch    ? 0
                     : result.outcome == DecisionOutcome::kPrescaled ? 1
                     : strobe                                        ? 2
                                                                     : 3;
    const uint64_t outcome_latest =
        strobe || admitted || !decided ? slot_cycle
                                       : std::max(admit_bound[i], i < admit_ranges.size() ? admit_ranges[i].high : 0);
    if (!result.alternatives.empty() && live) {
      // Columns as in cond_counts_ (no match in column 0), one bit each. The alternatives move a count only
      // where they leave the columns the reference may take under the model's choice.
      auto columns = [&](int kind_of, int cause_of, uint16_t open) -> uint32_t {
        if (kind_of < 3) return 1u << kind_of;
        if (open != 0) return static_cast<uint32_t>(open) << 3;
        return cause_of >= 0 ? 1u << (3 + cause_of) : 0;
      };
      OpenChoices& choices = state.open_choices;
      const uint16_t own_open = state.open_causes.size() > open_causes_before ? state.open_causes.back().causes : 0;
      const uint32_t own = columns(kind, cause, own_open);
      auto alternative_columns = [&](const sgt_model::DecisionAlternative& alternative) -> uint32_t {
        if (alternative.outcome == DecisionOutcome::kNoMatch) return 1u;
        if (alternative.outcome == DecisionOutcome::kPrescaled) return 2u;
        if (inhibited) return 1u << (3 + sched::kInhibit);
        if (admits(result.outcome)) return own;
        return static_cast<uint32_t>(open_deaths) << 3;
      };
      auto condition_columns = [](uint32_t outcome, uint16_t matched, uint16_t accepted, int c) -> uint32_t {
        if (!((matched >> c) & 1u)) return 1u;
        if (!((accepted >> c) & 1u)) return 2u;
        return outcome;
      };
      constexpr uint32_t kDeadColumns = ~7u;
      using Column = std::array<uint64_t, sched::kNumCauses + 3>;
      auto widen = [&](uint32_t mine, uint32_t other, Column& down, Column& up, uint64_t& dead_down, uint64_t& dead_up) {
        const uint32_t moved = other & ~mine;
        if (moved == 0) return;
        if (__builtin_popcount(mine) == 1) ++down[__builtin_ctz(mine)];
        for (int k = 0; k < sched::kNumCauses + 3; ++k)
          if ((moved >> k) & 1u) ++up[k];
        if ((mine & kDeadColumns) != 0 && (other & ~kDeadColumns) != 0) ++dead_down;
        if ((mine & kDeadColumns) == 0 && (other & kDeadColumns) != 0) ++dead_up;
      };
      uint32_t other = 0;
      for (const auto& alternative : result.alternatives) other |= alternative_columns(alternative);
      widen(own, other, choices.down, choices.up, choices.dead_down, choices.dead_up);

      // For a condition column 0 is the unmatched column, so a move into it lowers the raw count and a move
      // out of it raises it
      for (int c = 0; c < kConditions; ++c) {
        const uint32_t mine = condition_columns(own, result.matched, result.accepted, c);
        uint32_t others = 0;
        for (const auto& alternative : result.alternatives)
          others |= condition_columns(alternative_columns(alternative), alternative.matched, alternative.accepted, c);
        Column down{};
        Column up{};
        widen(mine, others, down, up, choices.condition_dead_down[c], choices.condition_dead_up[c]);
        const uint64_t raw_down = up[0];
        const uint64_t raw_up = down[0];
        down[0] = raw_down;
        up[0] = raw_up;
        for (int k = 0; k < sched::kNumCauses + 3; ++k) {
          choices.condition_down[c][k] += down[k];
          choices.condition_up[c][k] += up[k];
        }
      }
      ++choices.references;
    }
    const uint64_t stage_low = decided ? run.horizon_cycle[i] : outcome_cycle;
    const uint64_t stage_high =
        decided ? std::max(admit_bound[i], i < admit_ranges.size() ? admit_ranges[i].high : 0) : outcome_latest;
    const uint16_t open_causes = static_cast<uint16_t>(kind == 3 && cause >= 0 && causes & ~(1u << cause) ? causes : 0);
    state.outcome_log.push_back({t, kind, cause, result.matched, result.accepted, open_causes, outcome_cycle,
                                 outcome_latest, !result.alternatives.empty(), stage_low, stage_high, span});
    if (epoch_open)
      state.epoch_open.add(kind, open_causes ? open_causes : kind == 3 && cause >= 0 ? 1u << cause : 0,
                           result.matched, result.accepted);
    if (!live) {
      state.outcome_counts = saved_outcomes;
      state.dead = saved_dead;
      state.cond_counts = saved_conditions;
      state.references = saved_references;
      state.accepted = saved_accepted;
    }
  }
  if (shown_choice != run.choice) {
    if (pass + 1 >= kChoicePasses)
      fail(stimulus, "strobes that go to the same references in two checks in a row",
           "other references after " + std::to_string(kChoicePasses) + " checks");
    run.choice = shown_choice;
    return false;
  }
  keep_pass(run);
  records_other_eights_ += other_eights;
  if (std::getenv("TB_DEBUG"))
    std::printf("run %zu: eights settled in %u checks, %" PRIu64 " records with other eights, %" PRIu64
                " references with an open match\n",
                index, pass + 1, other_eights, open_choices_.references);
  if (!illegal.empty())
    fail(stimulus, "records of truncated references whose eights on the reference source hold the reference",
         illegal);
  if (!unsupported.empty())
    fail(stimulus, "a stimulus in which every match that another legal choice of eight changes leaves the reference "
                   "without a slot, on a condition without a prescaler",
         unsupported);
  if (!open_epoch_match.empty())
    fail(stimulus, "a stimulus in which no reference whose statistics epoch is open has an open match",
         open_epoch_match);
  if (strobe_index < strobes.size())
    fail(stimulus, "strobes only at reserved slots",
         std::to_string(strobes.size() - strobe_index) + " strobes beyond the model's reservations, first at now " +
             hex(strobes[strobe_index].now));
  check_specials(index, replay);
  tally.references = references_;
  tally.accepted = accepted_;
  tally.dead = dead_;
  tally.conditions = cond_counts_;
  tally.epoch_open = epoch_open_;
  for (const OpenCause& open : open_causes_)
    for (int k = 0; k < sched::kNumCauses; ++k) {
      if (open.tallied == k) ++tally.open_down[k];
      else if ((open.causes >> k) & 1u) ++tally.open_up[k];
    }
  if (std::getenv("TB_DEBUG")) {
    std::map<std::pair<int, int>, int> patterns;
    for (const OpenCause& open : open_causes_) patterns[{open.tallied, open.causes}]++;
    for (const auto& p : patterns) std::printf("open %s causes %x: %d\n", sched::cause_name(p.first.first), p.first.second, p.second);
  }
  if (tallies_.size() <= index) tallies_.resize(index + 1);
  tallies_[index] = tally;
  std::printf("run %zu: %" PRIu64 " references, %" PRIu64 " no match, %" PRIu64 " prescaled, %" PRIu64
              " strobes, dead spacing %" PRIu64 ", dead backpressure %" PRIu64 ", records so far %zu\n",
              index, references_, outcome_counts_[0], outcome_counts_[1], accepted_, dead_[sched::kSpacing],
              dead_[sched::kBackpressure], records_.size());
  if (std::getenv("TB_DEBUG"))
    for (int k = 0; k < sched::kNumCauses; ++k)
      std::printf("cause %s tallied %llu open down %llu up %llu\n", sched::cause_name(k), (unsigned long long)dead_[k],
                  (unsigned long long)tally.open_down[k], (unsigned long long)tally.open_up[k]);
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
  return true;
}

void Bench::keep_pass(Run& run) {
  PassState& state = *pass_state_;
  losses_.insert(losses_.end(), state.losses.begin(), state.losses.end());
  log_drops_ = std::move(state.log_drops);
  released_beats_ = state.released_beats;
  figures_ = state.figures;
  run.admit_ranges = std::move(state.admit_ranges);
  run.eight_in_range = state.eight_in_range;
  run.eight_truncated = state.eight_truncated;
  run.eight_either = state.eight_either;
  outcome_counts_ = state.outcome_counts;
  dead_ = state.dead;
  cond_counts_ = state.cond_counts;
  references_ = state.references;
  accepted_ = state.accepted;
  skipped_ = state.skipped;
  open_causes_ = std::move(state.open_causes);
  open_choices_ = state.open_choices;
  outcome_log_ = std::move(state.outcome_log);
  epoch_open_ = state.epoch_open;
  tail_lost_log_ = std::move(state.tail_lost_log);
  admitted_ = std::move(state.admitted);
  if (expected_.size() < strobes_.size()) expected_.resize(strobes_.size());
  for (auto& [strobe, expected] : state.expected) expected_[strobe] = std::move(expected);
  live_epoch_ = state.live_epoch;
  live_from_cycle_ = state.live_from_cycle;
  live_from_time_ = state.live_from_time;
  pass_state_.reset();
}

// Lanes and records against the expected list
void Bench::check_records() {
  const auto& frames = lane_frames_;
  for (size_t k = 0; k < strobes_.size() && k < frames.size(); ++k) {
    unsigned type = 0;
    uint32_t event = 0;
    bool good = sched::lane_decode(frames[k], &type, &event);
    if (k >= expected_.size() || !expected_[k].valid) break;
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
  size_t modelled = 0;
  for (const Expected& expected : expected_) modelled += expected.valid;
  if (expected_.size() != strobes_.size() || modelled != strobes_.size())
    fail(stimulus, std::to_string(modelled) + " strobes from the model",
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
        if (after_base && loss.high + kBoundarySlack < at && !loss.optional) ++certain;
        bool maybe_after_base = r == 0 || loss.high + kBoundarySlack >= base_cycle;
        if (maybe_after_base && loss.low <= at + kBoundarySlack) ++possible;
        if (loss.high + kBoundarySlack >= previous_cycle && loss.low <= at + kBoundarySlack) {
          causes_possible |= static_cast<uint16_t>(1u << loss.cause);
          causes_possible |= loss.alternatives;
        }
        if (loss.low > previous_cycle + kBoundarySlack && loss.high + kBoundarySlack < at && loss.alternatives == 0 &&
            !loss.optional)
          causes_certain |= static_cast<uint16_t>(1u << loss.cause);
      }
      if (j == base && r == 0) {
        // from run start
      }
      if ((total < certain || total > possible) && std::getenv("TB_DEBUG")) {
        for (const Loss& loss : losses_)
          if (loss.low >= runs_[r].start_cycle && loss.low < runs_[r].end_cycle)
            std::printf("loss %llu %llu %s alt %x\n", (unsigned long long)loss.low, (unsigned long long)loss.high,
                        sched::cause_name(loss.cause), loss.alternatives);
        for (size_t j2 = 0; j2 < list.size(); ++j2)
          std::printf("record %zu cycle %llu lost %u causes %x\n", list[j2], (unsigned long long)strobes_[list[j2]].cycle,
                      parsed[list[j2]].lost_count, parsed[list[j2]].lost_causes);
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
  // A count that another legal choice of eight may move lies within the open references that can move it, and
  // one that a reference of an open epoch may take lies up to that reference above
  auto expect_within = [&](const std::string& what, uint32_t addr, uint64_t want, uint64_t down, uint64_t up) {
    if (down == 0 && up == 0) return expect(what, addr, want);
    const uint32_t got = read(addr);
    if (got + down < want || got > want + up)
      fail(stimulus, what + " (" + hex(addr) + ") = " + std::to_string(want - down) + " to " + std::to_string(want + up) +
                         " (" + std::to_string(open_choices_.references) + " references whose eights no record shows, " +
                         std::to_string(epoch_open_.references) + " whose epoch is open)",
           std::to_string(got));
  };
  const OpenChoices& choices = open_choices_;
  const EpochOpen& epoch_open = epoch_open_;
  expect_within("references", SGT_REFERENCES, references_, 0, epoch_open.references);
  expect_within("no match", SGT_NOMATCH, outcome_counts_[0], choices.down[0], choices.up[0] + epoch_open.outcomes[0]);
  expect_within("prescaled", SGT_PRESCALED, outcome_counts_[1], choices.down[1], choices.up[1] + epoch_open.outcomes[1]);
  expect_within("accepted", SGT_ACCEPTED, accepted_, choices.down[2], choices.up[2] + epoch_open.outcomes[2]);
  // Causes left open: each count lies between its tally less the open ones tallied there and its tally plus
  // the open ones that may move there, and the dead counts keep their sum
  auto expect_dead = [&](const std::string& what, const std::function<uint32_t(int)>& address,
                         const std::function<uint64_t(int)>& tally, uint16_t conditions_mask,
                         const std::array<uint64_t, sched::kNumCauses + 3>& choice_down,
                         const std::array<uint64_t, sched::kNumCauses + 3>& choice_up, uint64_t sum_down,
                         uint64_t sum_up, const std::array<uint64_t, sched::kNumCauses + 3>& open_up) {
    uint64_t sum_want = 0;
    uint64_t sum_got = 0;
    std::string observed;
    bool good = true;
    std::string range;
    for (int k = 0; k < sched::kNumCauses; ++k) {
      uint64_t down = 0;
      uint64_t up = 0;
      for (const OpenCause& open : open_causes_) {
        if (conditions_mask != 0 && !(open.conditions & conditions_mask)) continue;
        if (open.tallied == k) ++down;
        else if ((open.causes >> k) & 1u) ++up;
      }
      down += choice_down[3 + k];
      up += choice_up[3 + k] + open_up[3 + k];
      const uint64_t want = tally(k);
      const uint32_t got = read(address(k));
      sum_want += want;
      sum_got += got;
      if (got + down < want || got > want + up) good = false;
      range += std::string(k ? ", " : "") + sched::cause_name(k) + " " +
               (down + up ? std::to_string(want - down) + " to " + std::to_string(want + up) : std::to_string(want));
      observed += std::string(k ? ", " : "") + sched::cause_name(k) + " " + std::to_string(got);
    }
    if (!good || sum_got + sum_down < sum_want || sum_got > sum_want + sum_up)
      fail(stimulus,
           what + "dead " + range + ", summing to " +
               (sum_down + sum_up ? std::to_string(sum_want - sum_down) + " to " + std::to_string(sum_want + sum_up)
                                  : std::to_string(sum_want)),
           "dead " + observed);
  };
  expect_dead("", [](int k) { return SGT_DEAD(k); }, [&](int k) { return dead_[k]; }, 0, choices.down, choices.up,
              choices.dead_down, choices.dead_up + epoch_open.dead, epoch_open.outcomes);
  expect("references skipped", SGT_REF_SKIPPED, skipped_);
  const uint64_t live_from = live_epoch_ ? live_from_cycle_ : runs_.back().start_cycle;
  uint64_t run_strobes = 0;
  for (const StrobeSeen& strobe : strobes_)
    if (strobe.run + 1 == runs_.size() && strobe.cycle >= live_from) ++run_strobes;
  expect("strobes", SGT_STROBES, run_strobes);
  uint64_t run_records = 0;
  for (size_t k = 0; k < records_.size(); ++k)
    if (record_end_cycle_[k] >= live_from) ++run_records;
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
    const auto& down = choices.condition_down[c];
    const auto& up = choices.condition_up[c];
    const auto& open_up = epoch_open.conditions[c];
    auto within = [&](const char* what, int column, uint32_t got) {
      const uint64_t want = cond_counts_[c][column];
      const uint64_t high = want + up[column] + open_up[column];
      if (got + down[column] < want || got > high)
        fail(stimulus,
             name + what + " " +
                 (down[column] || high != want ? std::to_string(want - down[column]) + " to " + std::to_string(high)
                                               : std::to_string(want)),
             std::to_string(got));
    };
    within("raw", 0, raw);
    expect_dead(name, [c](int k) { return SGT_COND_DEAD(c, k); }, [&](int k) { return cond_counts_[c][3 + k]; },
                static_cast<uint16_t>(1u << c), down, up, choices.condition_dead_down[c],
                choices.condition_dead_up[c] + epoch_open.condition_dead[c], open_up);
    within("prescaled", 1, prescaled);
    within("accepted", 2, accepted);
    for (int k = 0; k < sched::kNumCauses; ++k)
      if (open_causes_.empty() && choices.references == 0 && epoch_open.references == 0 &&
          dead[k] != cond_counts_[c][3 + k])
        fail(stimulus, name + "dead " + sched::cause_name(k) + " " + std::to_string(cond_counts_[c][3 + k]),
             std::to_string(dead[k]));
  }
}

// Source counters are live counters, restarted at the last spill end.
// Late declarations and rejoins are counted by the model of the run, the other source counters by the
// cycle of their link event
bool Bench::link_counter(int s, uint32_t address) {
  return address != SGT_SRC_COUNTER(s, SGT_SRC_LATE) && address != SGT_SRC_COUNTER(s, SGT_SRC_REJOIN);
}

std::vector<sgt_tb::CounterExpectation> Bench::source_counts(int s, uint64_t from, uint64_t to,
                                                             const DecisionModel& decision) const {
  std::vector<sgt_tb::CounterExpectation> counts = sgt_tb::source_counters(*front_[s], s, from, decision, true);
  const std::vector<sgt_tb::CounterExpectation> later = sgt_tb::source_counters(*front_[s], s, to, decision, true);
  for (size_t k = 0; k < counts.size(); ++k)
    if (link_counter(s, counts[k].address)) counts[k].value -= later[k].value;
  return counts;
}

void Bench::check_source_counters() {
  const Run& current = runs_.back();
  const uint64_t live_from = live_epoch_ ? live_from_cycle_ : current.start_cycle;
  // The links go on while the counters are read, so each counter is judged at its own read. Its link events
  // up to kCounterLag cycles before the read must show, and none may lie closer to it.
  for (int s = 0; s < kSources; ++s) {
    const size_t count = sgt_tb::source_counters(*front_[s], s, live_from, current.decision, true).size();
    for (size_t k = 0; k < count; ++k) {
      const uint64_t settled_from = std::max(live_from, cycle > kCounterLag ? cycle - kCounterLag : 0);
      const sgt_tb::CounterExpectation want = source_counts(s, live_from, settled_from, current.decision)[k];
      const uint32_t got = read(want.address);
      const sgt_tb::CounterExpectation near = source_counts(s, settled_from, cycle, current.decision)[k];
      if (link_counter(s, near.address) && near.value != 0)
        fail(stimulus + ", source " + std::to_string(s),
             "source counters read while their link is quiet, so that each has one expected value",
             want.name + " counted " + std::to_string(near.value) + " times in cycles " + std::to_string(settled_from) +
                 " to " + std::to_string(cycle - 1) + " around its read");
      if (got != static_cast<uint32_t>(want.value))
        fail(stimulus, "source " + std::to_string(s) + " " + want.name + " = " + std::to_string(want.value),
             std::to_string(got));
    }
  }

  // Discards in late periods, and on the reference source the skipped references
  for (int s = 0; s < kSources; ++s) {
    const uint32_t address = SGT_SRC_COUNTER(s, SGT_SRC_DISCARD);
    const uint32_t got = read(address);
    if (s == current.settings.ref_source) {
      if (got != skipped_)
        fail(stimulus, "source " + std::to_string(s) + " entries discarded = " + std::to_string(skipped_) +
                           " (the reference source's skipped references)",
             std::to_string(got));
      continue;
    }
    const DiscardRange want = late_discards(runs_.size() - 1, s, live_from, ~0ULL);
    if (want.uncertain != 0)
      fail(stimulus + ", source " + std::to_string(s),
           "a stimulus whose late-period primitives lie clear of the discard cutoff in the model",
           std::to_string(want.uncertain) + " within the frontier bounds");
    if (got < want.low || got > want.high)
      fail(stimulus, "source " + std::to_string(s) + " entries discarded in late periods = " + std::to_string(want.low) +
                         (want.high != want.low ? " to " + std::to_string(want.high) : ""),
           std::to_string(got));
  }
}

void Bench::capture_source_bank(size_t index) {
  if (source_bank_images_.size() <= index) source_bank_images_.resize(index + 1);
  std::map<uint32_t, uint32_t>& image = source_bank_images_[index];
  image.clear();
  for (int s = 0; s < kSources; ++s)
    for (uint32_t k = 0; k <= SGT_SRC_DISCARD; ++k)
      image[SGT_SRC_COUNTER(s, k)] = read(SGT_BANK(SGT_SRC_COUNTER(s, k)));
}

// The bank holds the events from the run's first cycle up to the first cycle of the next run, in which the
// live set restarts.
void Bench::check_source_banks(size_t runs) {
  std::string expected;
  std::string observed;
  for (size_t r = 0; r < runs; ++r) {
    const auto mismatches = source_bank_mismatches(r);
    if (mismatches.first.empty()) continue;
    const std::string where = "bank of run " + std::to_string(r) + ": ";
    expected += (expected.empty() ? "" : "; ") + where + mismatches.first;
    observed += (observed.empty() ? "" : "; ") + where + mismatches.second;
  }
  if (!expected.empty())
    fail(stimulus + ", source counters of the banks latched at the run starts", expected, observed);
}

// Mismatches of one bank, as the expected and the observed values
std::pair<std::string, std::string> Bench::source_bank_mismatches(size_t index) {
  const Run& run = runs_[index];
  const std::string where =
      stimulus + ", source counters of the bank latched at the run start that ended run " + std::to_string(index);
  if (index + 1 >= runs_.size() || index >= source_bank_images_.size() || source_bank_images_[index].empty())
    fail(where, "a bank image read after that run start", "none");
  if (!spill_ends(index).empty())
    fail(where, "a run without spill ends, whose bank holds the whole run", std::to_string(spill_ends(index).size()) +
                                                                             " spill ends");
  const std::map<uint32_t, uint32_t>& image = source_bank_images_[index];
  const uint64_t from = run.start_cycle;
  const uint64_t to = runs_[index + 1].start_cycle;
  sgt_model::DecisionCounts counts;
  decide_run(run, &counts);
  std::string expected;
  std::string observed;
  for (int s = 0; s < kSources; ++s) {
    std::vector<sgt_tb::CounterExpectation> want = source_counts(s, from, to, run.decision);
    if (s == run.settings.ref_source) {
      want.push_back({"entries discarded (the reference source's skipped references)",
                      SGT_SRC_COUNTER(s, SGT_SRC_DISCARD), counts.skipped});
    } else {
      const DiscardRange discards = late_discards(index, s, from, to);
      if (discards.low != discards.high)
        fail(where + ", source " + std::to_string(s), "late-period discards that the model places exactly",
             std::to_string(discards.low) + " to " + std::to_string(discards.high) + ", " +
                 std::to_string(discards.uncertain) + " uncertain");
      if (discards.uncertain == 0) {
        want.push_back({"entries discarded in late periods", SGT_SRC_COUNTER(s, SGT_SRC_DISCARD), discards.low});
      } else {
        // The bank takes every count of the run, so the model's totals of the run decide it.
        const std::vector<uint64_t> totals = run_discard_totals(index, s);
        const uint32_t address = SGT_SRC_COUNTER(s, SGT_SRC_DISCARD);
        auto found = image.find(address);
        if (found == image.end()) fail(where, "counter " + hex(address) + " in the bank image", "not read");
        if (std::find(totals.begin(), totals.end(), found->second) == totals.end()) {
          std::string values;
          for (uint64_t total : totals) values += (values.empty() ? "" : " or ") + std::to_string(total);
          expected += std::string(expected.empty() ? "" : ", ") + "source " + std::to_string(s) +
                      " entries discarded in late periods = " + values;
          observed += std::string(observed.empty() ? "" : ", ") + std::to_string(found->second);
        }
      }
    }
    for (const sgt_tb::CounterExpectation& counter : want) {
      auto found = image.find(counter.address);
      if (found == image.end()) fail(where, "counter " + hex(counter.address) + " in the bank image", "not read");
      if (found->second != static_cast<uint32_t>(counter.value)) {
        expected += std::string(expected.empty() ? "" : ", ") + "source " + std::to_string(s) + " " + counter.name +
                    " = " + std::to_string(counter.value);
        observed += std::string(observed.empty() ? "" : ", ") + std::to_string(found->second);
      }
    }
  }
  return {expected, observed};
}

// A count of a period that the run start ended is taken in the run's last cycle, since the bank latched at
// that run start takes it also when it follows the run start.
Bench::DiscardRange Bench::late_discards(size_t index, int s, uint64_t from, uint64_t to) const {
  const Run& run = runs_[index];
  const uint64_t end = std::min(run.end_cycle, cycle);
  DiscardRange range;
  for (const sgt_model::DecisionDiscard& discard : run.decision.late_discards(s, end)) {
    if (!discard.certain) {
      ++range.uncertain;
      continue;
    }
    const uint64_t first = discard.run_ended ? std::min(discard.first_cycle, run.end_cycle) : discard.first_cycle;
    const uint64_t last = discard.run_ended ? std::min(discard.last_cycle, run.end_cycle) : discard.last_cycle;
    if (first >= from && last < to) ++range.low;
    if (last >= from && first < to) ++range.high;
  }
  return range;
}

std::vector<uint64_t> Bench::run_discard_totals(size_t index, int s) const {
  const Run& run = runs_[index];
  return sgt_model::decision_discard_totals(run.decision.late_discards(s, std::min(run.end_cycle, cycle)));
}

// LINK FAULTS, REJOINS AND SPILL INPUTS

// A spill stop that ends an active spill closes a statistics epoch in the cycle it is seen inside the block.
void Bench::spill_pulse(bool start, unsigned cycles) {
  (start ? spill_start_until_ : spill_stop_until_) = cycle + cycles;
  if (!start && spill_active_ && !runs_.empty())
    runs_.back().epochs.spill_end(cycle + kSpillSeen, (now + kSpillSeen) & kCoarseMask);
  spill_active_ = start;
}

// A dropped frame leaves the link idle from its header through its trailer.
bool Bench::swallow(int s, const PhyWord& word) {
  int& state = drop_state_[s];
  if (state == 0 || !word.valid) return false;
  const uint32_t kind = word.data >> 28;
  if (state == 1) {
    if (!word.ctrl || kind != 0x1) return false;
    state = 2;
  } else if (state == 2) {
    if (word.ctrl && kind == 0x2) state = 3;
  } else if (word.ctrl) {
    state = 0;
  }
  return true;
}

// The design rejoins a late source by the rule under Watermarks and late sources, 9 or 10 cycles after the
// trailer of the frame that meets it, and the model rejoins it in that cycle with that frame as the last of
// its late period. The commit can lie up to 4 cycles before the declaration.
void Bench::rejoin_on_commit(int s, uint64_t commit) {
  DecisionModel& model = runs_.back().decision;
  const uint64_t mark = model.watermark_at(s, commit);
  const uint64_t commit_now = (now - (cycle - commit)) & kCoarseMask;
  if (!seen_after_late_[s]) {
    seen_after_late_[s] = true;
    first_after_late_[s] = mark;
  }
  if (rejoin_at_[s] != 0) return;
  uint64_t lead = 0;
  const sgt_model::DecisionRejoin due = model.rejoin_due(s, commit_now, commit, &lead);
  if (due == sgt_model::DecisionRejoin::kUnclear)
    fail(stimulus + ", source " + std::to_string(s) + " commits watermark " + hex(mark) + " while late",
         "a stimulus that decides each rejoin",
         "a commit within " + std::to_string(sgt_model::kDecisionDeclareMargin) +
             " cycles of the declaration or a watermark age within as many cycles of LATE_TIMEOUT");
  if (due != sgt_model::DecisionRejoin::kYes) return;
  rejoin_at_[s] = commit + lead;
  rejoin_commit_[s] = commit;
  rejoin_mark_[s] = mark;
}

// The references from the frontier of the rejoin cycle on wait for the source. That frontier lies at most at
// the reference source's watermark, or at the frontier bound while the reference source is late, and the
// model takes that bound as the first reference that sees the source rejoined (for the reference source its
// own watermark). Tests keep the reference source quiet around every rejoin, so the bound decides no
// reference.
void Bench::rejoin_in_cycle(int s) {
  if (rejoin_at_[s] == 0 || cycle < rejoin_at_[s]) return;
  rejoin_at_[s] = 0;
  Run& current = runs_.back();
  DecisionModel& model = current.decision;
  if (!model.is_late(s)) return;
  const int ref = current.settings.ref_source;
  uint64_t boundary = rejoin_mark_[s];
  if (s != ref && model.is_late(ref)) {
    if (!model.frontier_high(cycle, &boundary)) boundary = rejoin_mark_[s];
  } else if (s != ref) {
    boundary = model.watermark(ref);
  }
  model.rejoin(s, boundary, rejoin_commit_[s]);
  for (auto& entry : current.decision_from) entry.second.rejoin(s, boundary, rejoin_commit_[s]);
  rejoins_seen.push_back({s, first_after_late_[s], boundary});
  seen_after_late_[s] = false;
}

// The staged model starts as a copy of the first, so it has seen every input of the run.
void Bench::stage_decision(const Settings& next) {
  Run& current = runs_.back();
  std::array<uint32_t, kSources> half_width{};
  for (int s = 0; s < kSources; ++s) half_width[s] = next.half_width[s];
  current.decision.shadow_half_width(half_width, cycle);
  for (auto& entry : current.decision_from) entry.second.shadow_half_width(half_width, cycle);
  DecisionModel model = current.decision;
  model.configure(next.decision());
  current.decision_from.push_back({~0ULL, std::move(model)});
}

// The set applies at the end of the COMMIT write, so references from the time of that cycle on are decided
// by it. A test whose frontier is held below now gives the frontier's time instead, since every reference
// from there on starts after the write. Tests keep the reference source quiet around the stop. A source that
// the set disables ends its late period in that cycle.
void Bench::commit_stopped(const Settings& next, uint64_t from_time) {
  Run& current = runs_.back();
  write(SGT_CONTROL, 0);
  set_inhibit_phase(now << 8, true);
  for (int s = 0; s < kSources; ++s)
    for (const auto& [address, data] : sgt_tb::source_registers(next, s))
      if (address == SGT_SOURCE_CFG(s)) write(address, data);
  write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  const uint64_t applied = cycle - 1;
  if (from_time == ~0ULL) from_time = now << 8;
  from_time &= kTimeMask;

  std::array<uint32_t, kSources> half_width{};
  for (int s = 0; s < kSources; ++s) half_width[s] = next.half_width[s];
  DecisionModel model = current.decision;
  model.configure(next.decision());
  std::vector<DecisionModel*> models = {&current.decision, &model};
  for (auto& entry : current.decision_from) models.push_back(&entry.second);
  for (DecisionModel* each : models) {
    each->shadow_half_width(half_width, applied);
    each->force_half_width(half_width, applied);
    for (int s = 0; s < kSources; ++s)
      if (settings.enable[s] && !next.enable[s]) each->disable(s, applied);
  }
  current.decision_from.push_back({from_time, std::move(model)});
  current.stall_cycles.insert(current.stall_cycles.end(), {applied + 1, applied + 2});

  write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  set_inhibit_phase(now << 8, false);
  settings = next;
}

// The write takes effect in the cycle before PREADY.
void Bench::shadow_half_width(int s, uint32_t half_width) {
  Settings shadow = settings;
  shadow.half_width[s] = half_width;
  for (const auto& [address, data] : sgt_tb::source_registers(shadow, s))
    if (address == SGT_SOURCE_CFG(s)) write(address, data);
  const uint64_t applied = cycle - 2;
  std::array<uint32_t, kSources> widths{};
  for (int k = 0; k < kSources; ++k) widths[k] = shadow.half_width[k];
  Run& current = runs_.back();
  current.stall_cycles.insert(current.stall_cycles.end(), {applied + 1, applied + 2});
  current.decision.shadow_half_width(widths, applied);
  for (auto& entry : current.decision_from) entry.second.shadow_half_width(widths, applied);
}

// The spill start lies in the cycle whose coarse time is the boundary's, so every model learns of the
// boundary from that cycle on.
void Bench::apply_decision(uint64_t ref_time_from) {
  Run& current = runs_.back();
  current.decision_from.back().first = ref_time_from & kTimeMask;
  const uint64_t start_cycle = current.cycle_of((ref_time_from & kTimeMask) >> 8);
  current.stall_cycles.insert(current.stall_cycles.end(), {start_cycle + 1, start_cycle + 2});
  current.decision.spill_boundary(ref_time_from, start_cycle);
  for (auto& entry : current.decision_from) entry.second.spill_boundary(ref_time_from, start_cycle);

  // The staged HALF_WIDTH comes in force with the set
  std::array<uint32_t, kSources> half_width{};
  const DecisionSettings& staged = current.decision_from.back().second.settings();
  for (int s = 0; s < kSources; ++s) half_width[s] = staged.half_width[s];
  current.decision.force_half_width(half_width, start_cycle);
  for (auto& entry : current.decision_from) entry.second.force_half_width(half_width, start_cycle);
}

// Each reference is decided by the set in force at its time. Prescaler counts of a later set run from the
// run start, so tests keep PRESCALE at 1 across a switch.
std::vector<DecisionResult> Bench::decide_run(const Run& run, sgt_model::DecisionCounts* counts) {
  const sgt_model::DecisionTruncationChoice* choice = run.choice.empty() ? nullptr : &run.choice;
  std::vector<DecisionResult> results = run.decision.decide(counts, choice);
  for (const auto& entry : run.decision_from) {
    if (entry.first == ~0ULL) continue;
    std::vector<DecisionResult> later = entry.second.decide(nullptr);
    // Pairs of a reference and its decision by the later set
    auto pair_up = [&](const std::function<void(size_t, size_t)>& each) {
      size_t k = 0;
      for (size_t r = 0; r < results.size(); ++r) {
        if (tdiff(results[r].ref_time, entry.first) < 0) continue;
        while (k < later.size() && tdiff(later[k].ref_time, results[r].ref_time) < 0) ++k;
        if (k == later.size() || later[k].ref_time != results[r].ref_time)
          fail("model", "every decision set deciding the same references", "reference " + hex(results[r].ref_time));
        each(r, k++);
      }
    };
    if (choice != nullptr) {
      std::array<int32_t, kSources> none;
      none.fill(-1);
      sgt_model::DecisionTruncationChoice later_choice(later.size(), none);
      pair_up([&](size_t r, size_t k) {
        if (r < choice->size()) later_choice[k] = (*choice)[r];
      });
      later = entry.second.decide(nullptr, &later_choice);
    }
    pair_up([&](size_t r, size_t k) { results[r] = later[k]; });
  }
  return results;
}

std::array<int32_t, kSources> Bench::record_choice(const Run& run, const DecisionResult& result,
                                                   const std::vector<uint64_t>& beats, bool* legal, bool* oldest) {
  std::array<int32_t, kSources> choice;
  choice.fill(-1);
  *legal = true;
  if (oldest != nullptr) *oldest = true;
  record::Fields observed;
  if (!record::parse(beats, &observed).empty()) return choice;
  const uint64_t t = result.ref_time;
  const DecisionSettings& deciding = deciding_settings(run, t);
  const int ref = run.settings.ref_source;
  for (int s = 0; s < kSources; ++s) {
    if (observed.counts[s] != record::kWindowDepth || result.range_count[s] != record::kWindowDepth) continue;
    const auto& prims = run.committed[s];
    const int64_t hw = deciding.half_width[s];
    const size_t low = static_cast<size_t>(
        std::partition_point(prims.begin(), prims.end(),
                             [&](const record::Prim& prim) { return tdiff(prim.time, t) < -hw; }) -
        prims.begin());
    size_t high = low;
    while (high < prims.size() && tdiff(prims[high].time, t) <= hw) ++high;

    // Equal entries may give several runs, and any legal one of them stands for the record
    size_t found = high;
    bool found_legal = false;
    for (size_t k = low; k + record::kWindowDepth <= high && !found_legal; ++k) {
      if (!std::equal(observed.prims[s].begin(), observed.prims[s].end(), prims.begin() + static_cast<int64_t>(k)))
        continue;
      found_legal = s != ref || (k <= result.ref_index && k + record::kWindowDepth > result.ref_index);
      if (found == high || found_legal) found = k;
    }
    if (found == high)
      fail(stimulus + ", reference " + hex(t) + ", source " + std::to_string(s),
           "eight consecutive entries of the window in the record", record::describe(observed));
    if (!found_legal) *legal = false;
    const size_t first_legal =
        s == ref && result.ref_index + 1 > low + record::kWindowDepth ? result.ref_index + 1 - record::kWindowDepth : low;
    if (oldest != nullptr && found != first_legal) *oldest = false;
    choice[s] = static_cast<int32_t>(found % sgt_model::kDecisionSeqModulo);
  }
  return choice;
}

void Bench::guess_choices(size_t index) {
  Run& run = runs_[index];
  run.choice.clear();
  const std::vector<DecisionResult> results = decide_run(run, nullptr);
  std::array<int32_t, kSources> none;
  none.fill(-1);
  run.choice.assign(results.size(), none);
  std::vector<bool> given(results.size(), false);
  size_t from = 0;
  for (size_t k = 0; k < strobes_.size() && k < records_.size(); ++k) {
    if (strobes_[k].run != index || (strobes_[k].type != sched::kTypePhysics && strobes_[k].type != 0)) continue;
    if (records_[k].size() < record::kHeaderBeats) continue;
    const uint64_t t = records_[k][1] & kTimeMask;
    while (from < results.size() && tdiff(results[from].ref_time, t) < 0) ++from;
    for (size_t j = from; j < results.size() && results[j].ref_time == t; ++j) {
      bool candidate = results[j].outcome == DecisionOutcome::kCandidate;
      for (const auto& alternative : results[j].alternatives)
        candidate = candidate || alternative.outcome == DecisionOutcome::kCandidate;
      if (!candidate || given[j]) continue;
      bool legal = false;
      const std::array<int32_t, kSources> choice = record_choice(run, results[j], records_[k], &legal);
      if (!legal) continue;
      run.choice[j] = choice;
      given[j] = true;
      break;
    }
  }
}

// Latest cycle each reference may be admitted: its window coverage plus the pipeline, or the drain of the
// backlog ahead of it.
std::vector<uint64_t> Bench::admission_high(const Run& run) const {
  std::vector<uint64_t> high(run.horizon_cycle.size());
  for (size_t i = 0; i < high.size(); ++i) {
    high[i] = run.horizon_cycle[i] + kAdmissionSlack;
    if (i > 0) high[i] = std::max(high[i], high[i - 1] + kDrainCycles);
  }
  return high;
}

// Decision set in force at reference time t
const DecisionSettings& Bench::deciding_settings(const Run& run, uint64_t t) const {
  const DecisionSettings* deciding = &run.decision.settings();
  for (const auto& entry : run.decision_from)
    if (entry.first != ~0ULL && tdiff(t, entry.first) >= 0) deciding = &entry.second.settings();
  return *deciding;
}

// First frame of a source whose watermark passes edge, and the earliest start it allows (all ones without one)
std::vector<FrameCommit>::const_iterator Bench::covering_frame(const std::vector<FrameCommit>& frames,
                                                               uint64_t edge) {
  return std::find_if(frames.begin(), frames.end(), [&](const FrameCommit& f) { return tdiff(f.watermark, edge) > 0; });
}

uint64_t Bench::cover_start(const std::vector<FrameCommit>& frames, std::vector<FrameCommit>::const_iterator cover) {
  return cover == frames.end() ? ~0ULL : cover->cycle + (cover->prims ? kCoverEntryLead : kCoverLead);
}

// Admission cycles of each decided reference from the link frames, by the rule under Admission cycle. The
// design may see a late declaration up to kDeclareSlack cycles before the model, which only the earliest start
// takes in. The run's check adds the pins, whose releases follow the outcomes, and stalls at a spill boundary do
// not show at the ports and are not counted.
std::vector<AdmitRange> Bench::admission_range(const Run& run, const std::vector<DecisionResult>& results) const {
  const int ref = run.settings.ref_source;
  const auto& refs = run.committed[ref];
  std::vector<AdmitRange> ranges;
  uint64_t previous_low = 0;
  uint64_t previous_high = 0;
  uint64_t previous_latest = 0;
  size_t k = 0;
  for (size_t i = 0; i < results.size() && i < run.horizon_cycle.size(); ++i) {
    const uint64_t t = results[i].ref_time;
    const DecisionSettings& deciding = deciding_settings(run, t);

    // Frame carrying the reference
    size_t found = k;
    while (found < refs.size() && refs[found].time != t) ++found;
    uint64_t low = i == 0 ? 0 : previous_low + 1;
    uint64_t high = i == 0 ? 0 : previous_high + 1;
    bool known = found < refs.size();
    if (known) {
      const auto& frames = run.frames[ref];
      auto carrying =
          std::find_if(frames.begin(), frames.end(), [&](const FrameCommit& f) { return f.total > found; });
      known = carrying != frames.end();
      if (known) {
        low = std::max(low, carrying->cycle + kCarryLead);
        high = std::max(high, carrying->cycle + kCarryLead);
      }
      k = found + 1;
    }

    // Covering frames, eighth primitives in range and late declarations
    for (int s = 0; s < kSources && known; ++s) {
      if (!((deciding.enable >> s) & 1u)) continue;
      const int64_t hw = deciding.half_width[s];
      const uint64_t edge = sgt_model::decision_time_add(t, hw);
      const auto& frames = run.frames[s];
      auto cover = covering_frame(frames, edge);
      uint64_t term_low = cover_start(frames, cover);
      uint64_t term_high = term_low;
      if (((results[i].truncated | results[i].eight) >> s) & 1u) {
        const auto& prims = run.committed[s];
        const uint64_t window_low = sgt_model::decision_time_add(t, -hw);
        const size_t first = static_cast<size_t>(
            std::partition_point(prims.begin(), prims.end(),
                                 [&](const record::Prim& p) { return tdiff(p.time, window_low) < 0; }) -
            prims.begin());
        const size_t eighth = first + sgt_model::kDecisionWindowDepth - 1;
        auto bringing =
            std::find_if(frames.begin(), frames.end(), [&](const FrameCommit& f) { return f.total > eighth; });
        if (eighth < prims.size() && tdiff(prims[eighth].time, edge) <= 0 && bringing != frames.end()) {
          term_low = std::min(term_low, bringing->cycle + kCoverEntryLead);
          term_high = std::min(term_high, bringing->cycle + kCoverEntryLead);
        }
      }
      if ((results[i].late >> s) & 1u) {
        const uint64_t until = cover != frames.end() ? cover->cycle : ~0ULL;
        const sgt_model::DecisionLateEpisode* episode = nullptr;
        for (const auto& each : run.decision.late_episodes(s))
          if (each.declared_cycle <= until) episode = &each;
        if (episode) {
          const uint64_t declared = episode->declared_cycle;
          term_low = std::min(term_low, (declared > kDeclareSlack ? declared - kDeclareSlack : 0) + kLateLead);
          term_high = std::min(term_high, declared + kLateLead);
        }
      }
      if (term_high == ~0ULL) {
        known = false;
        break;
      }
      low = std::max(low, term_low);
      high = std::max(high, term_high);
    }
    if (!known) {
      low = std::max(low, run.horizon_cycle[i] + kCoverLead);
      high = std::max(high, run.horizon_cycle[i] + kAdmissionSlack);
    }

    // Latest start, one stall cycle more for each stall met on the way
    uint64_t latest = high + kStartExcess;
    for (uint64_t counted = 0;;) {
      uint64_t stalls = 0;
      for (uint64_t c : run.stall_cycles) stalls += c >= high && c <= latest;
      if (stalls == counted) break;
      latest += stalls - counted;
      counted = stalls;
    }
    if (i > 0) latest = std::max(latest, previous_latest + 1);
    ranges.push_back({low + kStartToAdmit, latest + kStartToAdmit});
    previous_low = low;
    previous_high = high;
    previous_latest = latest;
  }
  return ranges;
}

// A source with exactly eight primitives in range is truncated when the whole start range of the reference lies
// before the earliest start its covering frame allows, and clear when the range lies at or after it. Either value
// is accepted in between.
void Bench::eight_in_range(const Run& run, PassState& state, DecisionResult& result, size_t index) const {
  if (result.eight == 0) return;
  ++state.eight_in_range;
  result.truncated &= static_cast<uint16_t>(~result.eight);
  result.truncated_free = 0;
  const uint64_t t = result.ref_time;
  const DecisionSettings& deciding = deciding_settings(run, t);
  const uint64_t low = state.admit_ranges[index].low - kStartToAdmit;
  const uint64_t latest = state.admit_ranges[index].high - kStartToAdmit;
  for (int s = 0; s < kSources; ++s) {
    const uint16_t bit = static_cast<uint16_t>(1u << s);
    if (!(result.eight & bit)) continue;
    const uint64_t edge = sgt_model::decision_time_add(t, deciding.half_width[s]);
    const auto& frames = run.frames[s];
    const uint64_t allowed = cover_start(frames, covering_frame(frames, edge));
    if (latest < allowed) {
      result.truncated |= bit;
    } else if (low < allowed) {
      result.truncated_free |= bit;
    }
  }
  state.eight_truncated += (result.truncated & result.eight) != 0;
  state.eight_either += result.truncated_free != 0;
}

// A source decided as late does not hold the reference back, so a gap it opens after the decision is not
// in that reference's incomplete mask. A gap still open at the decision reaches every time from its start,
// so it counts although it closes below the window later. The decision cycle lies between the window
// coverage and the admission bound.
void Bench::late_incomplete(const Run& run, std::vector<DecisionResult>& results,
                            const std::vector<uint64_t>& admit_high) {
  for (size_t i = 0; i < results.size() && i < run.horizon_cycle.size(); ++i) {
    DecisionResult& result = results[i];
    for (int s = 0; s < kSources; ++s) {
      if (!((result.late >> s) & 1u)) continue;
      const int64_t hw = deciding_settings(run, result.ref_time).half_width[s];
      const uint64_t low = sgt_model::decision_time_add(result.ref_time, -hw);
      const uint64_t high = sgt_model::decision_time_add(result.ref_time, hw);
      const auto& gaps = run.decision.gaps(s);
      bool before = false;
      bool near = false;
      for (size_t g = 0; g < gaps.size(); ++g) {
        if (tdiff(gaps[g].start, high) > 0) continue;
        const uint64_t opened = run.gap_cycle[s][g];
        if (gaps[g].open || tdiff(gaps[g].stop, low) >= 0) {
          if (opened + kDeclareSlack < run.horizon_cycle[i])
            before = true;
          else if (opened <= admit_high[i])
            near = true;
          continue;
        }
        const uint64_t closed = run.gap_closed_cycle[s][g];
        if (opened + kDeclareSlack < run.horizon_cycle[i] && closed > admit_high[i])
          before = true;
        else if (opened <= admit_high[i] && closed + kDeclareSlack >= run.horizon_cycle[i])
          near = true;
      }
      if (near && !before)
        fail(stimulus + ", reference " + hex(result.ref_time) + ", source " + std::to_string(s),
             "a stimulus that places each gap of a late source clearly before or after the decision",
             "gap opened within the decision bounds, cycles " + std::to_string(run.horizon_cycle[i]) + " to " +
                 std::to_string(admit_high[i]));
      const uint16_t bit = static_cast<uint16_t>(1u << s);
      result.incomplete = before ? (result.incomplete | bit) : (result.incomplete & ~bit);
    }
  }
}

// Causes a candidate may die with at admission when the model cannot place the admission cycle, 0 when the
// ordinary admission applies. Late is certain when the window is covered at the late guard, and possible when
// the admission bound passes it and the slot has no strobe. The capture queue may be full when at least its
// depth of candidates were covered within the pipeline allowance before this one.
uint16_t Bench::open_admission(const Run& run, const std::vector<DecisionResult>& results, size_t index, uint64_t slot_cycle, uint64_t admit_high,
                               bool strobe_seen, bool spacing_kills) const {
  const uint64_t guard = slot_cycle - sched::kLateGuard;
  const uint64_t covered = run.horizon_cycle[index];
  if (covered + kDeclareSlack >= guard) return 1u << sched::kLate;
  if (strobe_seen) return 0;
  size_t crowd = 0;
  for (size_t k = index; k-- > 0 && run.horizon_cycle[k] + kAdmissionSlack >= covered;)
    crowd += results[k].outcome == DecisionOutcome::kCandidate;
  const bool full = crowd >= sched::kCaptureDepth;
  uint16_t causes = 0;
  if (admit_high >= guard) causes |= 1u << sched::kLate;
  if (spacing_kills) {
    causes |= 1u << sched::kSpacing;
  } else if (full) {
    causes |= 1u << sched::kFull;
  }
  if (causes == (1u << sched::kSpacing)) return 0;
  return causes;
}

// SETTINGS HELPERS

Settings traffic_settings(std::mt19937_64& rng, uint32_t latency, bool skew, uint32_t late_timeout) {
  Settings set;
  sgt_tb::randomize(rng, skew, &set);
  set.latency = latency;
  set.spacing = 8;
  set.late_timeout.fill(late_timeout);
  return set;
}

// Reset, configuration, run start and Poisson sources on the first links (all sixteen unless given).
Settings traffic_start(Bench& bench, const TrafficOptions& options) {
  uint32_t late_timeout = options.arrival_max > 0 ? options.arrival_max + 1200 : 4096;
  Settings set = traffic_settings(bench.rng, options.latency, options.skew, late_timeout);
  if (options.tweak) options.tweak(set);
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s = 0; s < options.sources; ++s)
    bench.set_phy(s, sgt_tb::make_traffic_phy(bench.rng, s, set, options.arrival_max, kRate10MHz));
  int other = -1;
  if (options.burst_probability > 0) {
    other = (set.ref_source + 1 + static_cast<int>(draw(bench.rng, kSources - 1))) % kSources;
    for (int s : {other, set.ref_source}) {
      bench.phy[s]->config().burst_probability = options.burst_probability;
      bench.phy[s]->config().burst_spread = !options.burst_equal;
      bench.phy[s]->config().burst_equal = options.burst_equal;
      bench.phy[s]->config().burst_rate = options.burst_rate;
      bench.phy[s]->config().burst_apart = options.burst_apart;
    }
  }
  std::ostringstream text;
  text << options.sources << " sources at 10 MHz, L " << options.latency << ", time-stamp skew " << (options.skew ? "+-50 us" : "0")
       << ", arrival skew up to " << options.arrival_max << " cycles, reference source " << set.ref_source
       << ", preset " << hex(set.preset);
  if (options.burst_probability > 0)
    text << ", bursts of 64 on sources " << other << " and " << set.ref_source
         << (options.burst_equal ? " at one time"
                                 : options.burst_rate < 1.0 ? " at the link's rate" : " one per cycle")
         << (options.burst_apart ? ", never two in flight on one source" : "");
  bench.stimulus = text.str();
  bench.run_start(set.preset);
  bench.start_sources();
  return set;
}

void traffic_verify(Bench& bench, bool expect_no_drops) {
  bench.check_before_runs();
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

// RANDOM SILENCES

std::vector<int> random_sources(Bench& bench, int count) {
  std::vector<int> order(kSources);
  for (int s = 0; s < kSources; ++s) order[s] = s;
  std::shuffle(order.begin(), order.end(), bench.rng);
  return std::vector<int>(order.begin(), order.begin() + count);
}

// Reset, configuration and run start, with a script on each source that arrives its lag after its times. The
// bench follows rejoins and record copies.
uint64_t silences_start(Bench& bench, const Settings& set, const std::vector<int>& sources,
                        const std::array<uint64_t, kSources>& lag) {
  bench.reset();
  bench.configure(set);
  bench.write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  for (int s : sources) {
    bench.make_script(s);
    bench.script[s]->set_lag(lag[s], set.preset);
  }
  bench.follow_rejoins = true;
  bench.follow_copies_ = true;
  bench.run_start(set.preset);
  bench.start_sources();
  return bench.now;
}

// Silences in groups from the cursor until the end of the span, the reference source's alone in one of the
// second to fourth groups and in about one of eight later ones, and one to three of the others in each other
// group. Each member starts within 400 cycles of the group's cursor, and draw_kind gives it its length and
// kind. The next group starts up to 500 cycles after 1,500 cycles and the largest lag past the group's last
// silence.
std::vector<Silence> plan_silences(Bench& bench, const Settings& set, const std::vector<int>& others, uint64_t cursor,
                                   uint64_t span_end, uint64_t lag_most,
                                   const std::function<void(Silence&)>& draw_kind) {
  const int ref = set.ref_source;
  std::vector<Silence> silences;
  const uint64_t ref_group = 1 + draw(bench.rng, 3);
  for (uint64_t group = 0; cursor < span_end; ++group) {
    std::vector<int> members = {ref};
    if (group != ref_group && (group < ref_group || draw(bench.rng, 8) != 0)) {
      members = others;
      std::shuffle(members.begin(), members.end(), bench.rng);
      members.resize(std::min<size_t>(members.size(), 1 + draw(bench.rng, 3)));
    }
    std::vector<Silence> group_silences;
    for (int s : members) {
      Silence silence;
      silence.source = s;
      silence.from = cursor + draw(bench.rng, 400);
      draw_kind(silence);
      group_silences.push_back(silence);
    }

    // The bench bounds the cutoff of a late period by the watermarks of the other sources at its rejoin, so
    // no rejoin may come while another member is silent and not yet surely late, or near another rejoin.
    // A long silence that would is lengthened past it.
    for (bool moved = true; moved;) {
      moved = false;
      for (Silence& silence : group_silences) {
        if (!silence.late) continue;
        for (const Silence& other : group_silences) {
          if (&other == &silence) continue;
          const uint64_t timeout = set.late_timeout[other.source];
          std::vector<Span> busy = {{other.from - 100, other.late ? other.from + timeout + 150 : other.until + 400}};
          if (other.late) busy.push_back({other.until - 150, other.until + 500});
          for (const Span& span : busy) {
            if (silence.until + 400 < span.from || silence.until > span.until + 100) continue;
            silence.until = span.until + 250;
            moved = true;
          }
        }
      }
    }
    uint64_t group_end = cursor;
    for (const Silence& silence : group_silences) {
      silences.push_back(silence);
      group_end = std::max(group_end, silence.until + 1500 + lag_most);
    }
    cursor = group_end + draw(bench.rng, 500);
  }
  return silences;
}

// A primitive in a coarse cycle with the given probability, at a random fine phase and with a random payload
std::vector<TimedPrim> random_prims(Bench& bench, double rate, uint64_t from, uint64_t until) {
  std::vector<TimedPrim> prims;
  for (uint64_t coarse = from; coarse < until; ++coarse)
    if (draw(bench.rng, 1000) < static_cast<uint64_t>(rate * 1000))
      prims.push_back({fine(coarse, static_cast<int64_t>(draw(bench.rng, 256))),
                       static_cast<uint16_t>(draw(bench.rng, 1u << 16))});
  return prims;
}

// Coarse time below which the primitives of a late silence are old enough to go out before its rejoin
uint64_t backlog_limit(const Silence& silence, uint64_t timeout, uint64_t clear) {
  return silence.until - std::max(timeout + kBacklogClear, clear);
}

// A held-back late period sends its oldest primitives in full frames, each with the next held-back time as
// watermark, more than LATE_TIMEOUT plus 150 cycles (and the given clearance) old. Primitives from there up to
// the first that is within LATE_TIMEOUT of the frame that carries it as watermark are left out, so exactly the
// next frame rejoins the source, and the rest of the backlog follows the rejoin below the cutoff. With fewer
// than 14 old primitives the silence sends nothing of what it held back.
void shape_silence(Silence& silence, const std::vector<TimedPrim>& prims, uint64_t lag, uint64_t timeout,
                   uint64_t clear) {
  const uint64_t old_limit = backlog_limit(silence, timeout, clear);
  std::vector<uint64_t> old;
  for (const TimedPrim& prim : prims) {
    const uint64_t sent = (prim.time >> 8) + lag;
    if (sent >= silence.from && sent < silence.until && (prim.time >> 8) < old_limit) old.push_back(prim.time);
  }
  const size_t kept = old.size() / kFramePrims * kFramePrims;
  if (!silence.held || kept == 0) {
    silence.held = false;
    silence.burst = 0;
    silence.drop_from = (silence.from - lag) << 8;
    silence.drop_until = (silence.until + (silence.late ? kFirstFrame : 0) - lag) << 8;
    silence.rejoin = silence.until + kFrameCycles;
    return;
  }
  silence.frames = kept / kFramePrims;
  silence.rejoin = silence.until + kFrameCycles * (silence.frames + 1);
  silence.drop_from = kept < old.size() ? old[kept] : old_limit << 8;
  silence.drop_until = (silence.until + kFrameCycles * silence.frames + kBacklogClear - timeout) << 8;
}

// Backlogs of the silences, with the old frames of a late one clear of the largest lag plus 350 cycles. The
// bench takes the reference source's watermark at a rejoin as the first reference that sees the source
// rejoined, so the reference source sends nothing from the largest lag plus 400 cycles before each return of
// another source to 300 cycles after its rejoin, nor in its own late silences up to 300 cycles after their
// rejoin. Returns those quiet spans of the reference source.
std::vector<Span> shape_backlogs(std::vector<Silence>& silences,
                                 const std::array<std::vector<TimedPrim>, kSources>& prims,
                                 const std::array<uint64_t, kSources>& lag, const Settings& set, uint64_t lag_most) {
  std::vector<Span> quiet;
  for (Silence& silence : silences) {
    const int s = silence.source;
    if (!silence.late) {
      if (!silence.held) {
        silence.drop_from = (silence.from - lag[s]) << 8;
        silence.drop_until = (silence.until - lag[s]) << 8;
      }
      continue;
    }
    shape_silence(silence, prims[s], lag[s], set.late_timeout[s], lag_most + 350);
    if (s == set.ref_source)
      silence.drop_until = std::max(silence.drop_until, (silence.rejoin + kReturnQuietAfter) << 8);
    else
      quiet.push_back({silence.until - lag_most - kReturnQuietBefore, silence.rejoin + kReturnQuietAfter});
  }
  return quiet;
}

// The silences go to the scripts with the primitives they keep: none in a silence's drop range, none due in
// the 40 cycles before a silence, and none of the reference source in a quiet span.
void script_silences(Bench& bench, const std::vector<int>& sources, const std::vector<Silence>& silences,
                     const std::array<std::vector<TimedPrim>, kSources>& prims,
                     const std::array<uint64_t, kSources>& lag, const std::vector<Span>& quiet) {
  const int ref = bench.settings.ref_source;
  for (const Silence& silence : silences) bench.script[silence.source]->silence(silence.from, silence.until);
  for (int s : sources) {
    for (const TimedPrim& prim : prims[s]) {
      const uint64_t sent = (prim.time >> 8) + lag[s];
      bool left_out = false;
      for (const Silence& silence : silences) {
        if (silence.source != s) continue;
        left_out = left_out || (tdiff(prim.time, silence.drop_from) >= 0 && tdiff(prim.time, silence.drop_until) < 0);
        left_out = left_out || (sent + kSilenceGuard >= silence.from && sent < silence.from);
      }
      for (const Span& span : quiet) left_out = left_out || (s == ref && span.holds(prim.time >> 8));
      if (!left_out) bench.script[s]->add(prim.time, prim.payload);
    }
  }
}

void describe_silences(std::ostringstream& text, const std::vector<Silence>& silences, uint64_t start) {
  text << ", silences";
  for (const Silence& silence : silences)
    text << " " << silence.source << ":{start + " << silence.from - start << "}+" << silence.until - silence.from
         << (silence.late ? " long" : " short")
         << (silence.held ? " held back in " + std::to_string(silence.frames) + " old frames" : "")
         << (silence.burst != 0 ? " with a burst of " + std::to_string(silence.burst) : "");
}

void expect_late_status(Bench& bench, int source, bool late, const std::string& when) {
  if (bench.runs_.back().decision.is_late(source) != late)
    bench.fail(bench.stimulus, "source " + std::to_string(source) + (late ? " late" : " not late") + " " + when +
                                   " (model)",
               late ? "not late" : "late");
  const uint32_t status = bench.read(SGT_SOURCE_STATUS(source));
  if (((status & SGT_SOURCE_STATUS_LATE) != 0) != late)
    bench.fail(bench.stimulus, "SOURCE_STATUS of source " + std::to_string(source) + " with late " +
                                   (late ? "set " : "clear ") + when,
               hex(status));
}

void LateStatusReads::note_changes(Bench& bench) {
  for (int s : sources_) {
    const bool late = bench.runs_.back().decision.is_late(s);
    if (late != late_before_[s]) reads_.push_back({bench.cycle + (late ? 16 : 2), s, late});
    late_before_[s] = late;
  }
}

void LateStatusReads::read_due(Bench& bench) {
  if (reads_.empty() || reads_.front().at > bench.cycle) return;
  const Read due = reads_.front();
  reads_.erase(reads_.begin());
  const std::string when = due.late ? "16 cycles after its declaration" : "2 cycles after its rejoin";
  expect_late_status(bench, due.source, due.late, when);
  ++count_;
}

// One late period of the source for each of its long silences, each ended by a rejoin. Each period is printed
// with the note given for it, and the count of periods returned.
uint64_t expect_late_periods(Bench& bench, int source, const std::vector<Silence>& silences, const EpisodeNote& note) {
  uint64_t long_silences = 0;
  for (const Silence& silence : silences) long_silences += silence.source == source && silence.late;
  const auto& episodes = bench.runs_.back().decision.late_episodes(source);
  bool rejoined = episodes.size() == long_silences;
  for (const sgt_model::DecisionLateEpisode& episode : episodes) {
    rejoined = rejoined && episode.rejoined;
    const std::string text = note ? note(episode) : "";
    std::printf("source %d declared late in cycle %" PRIu64 "%s, rejoining commit in cycle %" PRIu64 " (model)\n",
                source, episode.declared_cycle, text.c_str(), episode.rejoin_cycle);
  }
  if (!rejoined)
    bench.fail(bench.stimulus, "one late period of source " + std::to_string(source) + " for each of its " +
                                   std::to_string(long_silences) + " long silences, each ended by a rejoin (model)",
               std::to_string(episodes.size()) + " periods");
  return episodes.size();
}

// The model takes the reference source's watermark in the rejoin cycle, or the frontier bound while that
// source is late, as the first reference that sees the source rejoined, so no reference may lie near it.
void expect_quiet_rejoins(Bench& bench) {
  const Run& run = bench.runs_.back();
  const auto& refs = run.committed[run.settings.ref_source];
  for (const Bench::RejoinSeen& rejoin : bench.rejoins_seen) {
    const int64_t guard = static_cast<int64_t>(kRejoinQuiet * kFine);
    const uint64_t low = sgt_model::decision_time_add(rejoin.boundary, -guard);
    const uint64_t high = sgt_model::decision_time_add(rejoin.boundary, guard);
    for (const record::Prim& prim : refs)
      if (tdiff(prim.time, low) >= 0 && tdiff(prim.time, high) <= 0)
        bench.fail(bench.stimulus + ", rejoin of source " + std::to_string(rejoin.source) + " with boundary " +
                       hex(rejoin.boundary),
                   "a stimulus with no reference within " + std::to_string(kRejoinQuiet) + " cycles of the boundary",
                   "reference at " + hex(prim.time));
  }
}

// The run's checks, every source no longer late, and the skipped references
void verify_late_run(Bench& bench, const std::vector<int>& sources) {
  traffic_verify(bench, true);
  for (int s : sources) expect_late_status(bench, s, false, "at the end");
  bench.figure("reference primitives skipped (counter)", bench.read(SGT_REF_SKIPPED), "as the model");
}

// THROTTLE REPLAY AND SPECIALS

void Bench::build_replay(size_t index, ThrottleReplay* replay, std::array<uint32_t, throttle::kEmulators>* peak) {
  const Run& run = runs_[index];
  const uint64_t end = std::min<uint64_t>(run.end_cycle, cycle);
  const uint64_t count = end > run.start_cycle ? end - run.start_cycle : 0;
  replay->start = run.start_cycle;
  replay->finish.assign(count, {});
  replay->bound.assign(count, {});
  replay->emulator_full.assign(count, 0);
  replay->lock.assign(count, 0);
  replay->autochoke.assign(count, 0);
  replay->bucket.assign(count, 0);
  std::map<uint64_t, const StrobeSeen*> strobe_at;
  for (const StrobeSeen& strobe : strobes_)
    if (strobe.run == index) strobe_at[strobe.cycle] = &strobe;
  std::set<uint64_t> command_clears;
  for (uint64_t at : lock_commands) command_clears.insert(at + 1);

  throttle::EmulatorBank bank;
  throttle::Lock lock;
  throttle::Autochoke autochoke;
  bank.clear(static_cast<int64_t>(run.start_cycle));
  // Leak ticks count from the cycle before now first equals the preset
  autochoke.clear(static_cast<int64_t>(run.start_cycle) - 1);
  const ThrottleSettings* active = nullptr;
  for (uint64_t x = run.start_cycle; x < end; ++x) {
    const ThrottleSettings& set = run.throttle_at(x);
    if (&set != active) {
      configure_bank(bank, set);
      lock.configure(set.lock);
      autochoke.configure(set.autochoke_period, set.autochoke_high, set.autochoke_low);
      active = &set;
    }
    const size_t i = x - run.start_cycle;
    bank.follow(static_cast<int64_t>(x));
    bank.step_bound(static_cast<int64_t>(x));
    for (int e = 0; e < throttle::kEmulators; ++e) {
      replay->finish[i][e] = bank.emulator[e].exact();
      replay->bound[i][e] = bank.emulator[e].bound();
    }
    replay->emulator_full[i] = !bank.exact_admits(static_cast<int64_t>(x) + 1);
    const bool release_edge = seen(release_trace, x) && !seen(release_trace, x - 1);
    if (release_edge || command_clears.count(x)) lock.release();
    replay->lock[i] = lock.held();
    auto found = strobe_at.find(x);
    const bool physics = found != strobe_at.end() && found->second->type == sched::kTypePhysics;
    autochoke.advance(static_cast<int64_t>(x), physics);
    replay->autochoke[i] = autochoke.choking();
    replay->bucket[i] = static_cast<uint32_t>(autochoke.bucket());
    if (found != strobe_at.end() && i > 0) {
      // Release and placement checks are made in the cycle before the strobe
      const StrobeSeen& strobe = *found->second;
      if (replay->emulator_full[i - 1])
        fail(stimulus + ", strobe of type " + special::type_name(strobe.type) + " at now " + hex(strobe.now),
             "no strobe while an emulator is full (" + replay_describe(*replay, run, x) + ")", "strobe");
      if (replay->lock[i - 1])
        fail(stimulus + ", strobe of type " + special::type_name(strobe.type) + " at now " + hex(strobe.now),
             "no strobe while the event-builder lock is set at the check in cycle " + std::to_string(x - 1) +
                 " (release edges and LOCK_RELEASE commands up to then clear it in their own cycle)",
             "strobe in cycle " + std::to_string(x));
      bank.strobe(static_cast<int64_t>(x));
      for (int e = 0; e < throttle::kEmulators; ++e) {
        const throttle::EmuSettings& emu = bank.emulator[e].settings();
        if (!emu.enabled()) continue;
        const uint32_t occupancy = bank.emulator[e].occupancy(static_cast<int64_t>(x));
        (*peak)[e] = std::max((*peak)[e], occupancy);
        if (occupancy > emu.depth)
          fail(stimulus + ", strobe at now " + hex(strobe.now),
               "emulator " + std::to_string(e) + " occupancy at most D = " + std::to_string(emu.depth),
               std::to_string(occupancy) + " events admitted and not read out");
      }
      lock.strobe();
    }
  }
}

// Entries that may still be in the release log at cycle at. Entries leave in release order, so counting
// stops at the newest record whose first beat was on the port by then. A run of consecutive physics drops
// holds at most two entries, one at the head and one shared by the drops behind it.
bool Bench::log_full_possible(const std::map<uint64_t, LogDrop>& drops, uint64_t at) const {
  size_t k = static_cast<size_t>(
      std::upper_bound(strobes_.begin(), strobes_.end(), at, [](uint64_t c, const StrobeSeen& s) { return c < s.cycle; }) -
      strobes_.begin());
  auto drop = drops.lower_bound(at);
  uint64_t entries = 0;
  const uint64_t limit = sched::kReleaseLogEntries - sched::kReleaseLogReserve;
  while (true) {
    const uint64_t run_from = k > 0 ? strobes_[k - 1].cycle - 1 : 0;
    uint64_t physics = 0;
    uint64_t calibrations = 0;
    while (drop != drops.begin()) {
      auto before = std::prev(drop);
      if (before->first <= run_from) break;
      drop = before;
      if (drop->second == kLogPhysics)
        ++physics;
      else
        ++calibrations;
    }
    entries += std::min<uint64_t>(physics, 2) + 2 * calibrations;
    if (entries > limit || k == 0) break;
    --k;
    const uint64_t head = k < record_head_cycle_.size() ? record_head_cycle_[k] : ~0ULL;
    if (head != ~0ULL && head + kLogLag <= at) break;
    ++entries;
  }
  return entries > limit;
}

throttle::ReleaseView Bench::release_view(const ThrottleReplay& replay, const Run& run, uint64_t slot) const {
  throttle::ReleaseView view;
  const uint64_t at = slot - 1;
  if (!replay.covers(at)) return view;
  const size_t i = at - replay.start;
  const ThrottleSettings& set = run.throttle_at(at);
  view.emulator_full = replay.emulator_full[i];
  view.lock = replay.lock[i];
  view.error = throttle::any_enabled(seen(error_trace, at), set.error_enable);
  view.choke = throttle::any_enabled(seen(choke_trace, at), set.choke_enable);
  view.autochoke = replay.autochoke[i];
  return view;
}

bool Bench::release_possible(const ThrottleReplay& replay, const Run& run, uint64_t slot) const {
  return throttle::release_cause(release_view(replay, run, slot)) >= 0 || choke_possible(slot, run.settings);
}

std::string Bench::replay_describe(const ThrottleReplay& replay, const Run& run, uint64_t slot) const {
  std::ostringstream text;
  const uint64_t at = slot - 1;
  const ThrottleSettings& set = run.throttle_at(at);
  text << "release checks in cycle " << at;
  for (int e = 0; e < throttle::kEmulators; ++e)
    if (set.emu[e].enabled())
      text << ", emulator " << e << " D " << set.emu[e].depth << " R " << set.emu[e].readout << " F - now "
           << (replay.exact(e, at) - static_cast<int64_t>(at));
  if (replay.covers(at)) {
    const size_t i = at - replay.start;
    text << ", lock " << int{replay.lock[i]} << ", bucket " << replay.bucket[i] << ", autochoke "
         << int{replay.autochoke[i]};
  }
  text << ", choke seen " << hex(seen(choke_trace, at)) << " enable " << hex(set.choke_enable) << ", error seen "
       << hex(seen(error_trace, at)) << " enable " << hex(set.error_enable);
  return text.str();
}

void Bench::check_specials(size_t index, const ThrottleReplay& replay) {
  const Run& run = runs_[index];
  size_t first = 0;
  while (first < strobes_.size() && strobes_[first].run != index) ++first;
  std::vector<uint64_t> calib_strobes;
  for (size_t k = first; k < strobes_.size() && strobes_[k].run == index; ++k) {
    const StrobeSeen& strobe = strobes_[k];
    if (strobe.type == sched::kTypePhysics || strobe.type == 0) continue;
    if (!special::is_special(strobe.type))
      fail(stimulus + ", strobe at now " + hex(strobe.now), "a physics or special trigger type",
           "type " + std::to_string(strobe.type));
    ++specials_sent_[strobe.type];
    const uint32_t spacing = run.spacing_at(strobe.cycle);

    // Free slot: no reservation made before it lies within SPACING after it
    for (const auto& admitted : admitted_)
      if (admitted.first > strobe.cycle && admitted.first - strobe.cycle < spacing && admitted.second < strobe.cycle)
        fail(stimulus + ", " + special::type_name(strobe.type) + " strobe at now " + hex(strobe.now),
             "specials only in free slots (SPACING " + std::to_string(spacing) + ")",
             "a reservation at now " + hex((strobe.now + (admitted.first - strobe.cycle)) & kCoarseMask) +
                 " made before it");
    if (strobe.type == special::kCalibration) calib_strobes.push_back(strobe.cycle);

    Expected expected;
    expected.valid = true;
    expected.ref_source = run.settings.ref_source;
    expected.run = index;
    expected.fields.event = static_cast<uint32_t>(k - first);
    expected.fields.type = strobe.type;
    expected.fields.ref_time = (strobe.now << 8) & kTimeMask;
    if (expected_.size() <= k) expected_.resize(k + 1);
    expected_[k] = expected;
  }

  // Calibration pulse CALIB_OFFSET before each calibration strobe; claimed slots keep other specials away
  for (uint64_t at : calib_strobes) {
    const uint64_t offset = run.throttle_at(at).special.calib_offset;
    const uint64_t pulse = at - offset;
    if (!std::binary_search(calib_pulses.begin(), calib_pulses.end(), pulse))
      fail(stimulus + ", calibration strobe at cycle " + std::to_string(at),
           "calib_pulse_o at cycle " + std::to_string(pulse) + " (CALIB_OFFSET " + std::to_string(offset) + ")",
           "no pulse there");
    const uint32_t spacing = run.spacing_at(at);
    for (size_t k = first; k < strobes_.size() && strobes_[k].run == index; ++k) {
      const StrobeSeen& other = strobes_[k];
      if (other.cycle >= pulse && other.cycle < at && at - other.cycle < spacing && other.type != sched::kTypePhysics)
        fail(stimulus + ", calibration slot at cycle " + std::to_string(at) + " claimed before cycle " +
                 std::to_string(pulse),
             "no special within SPACING before a claimed slot",
             std::string(special::type_name(other.type)) + " strobe at cycle " + std::to_string(other.cycle));
    }
  }
  for (uint64_t pulse : calib_pulses) {
    if (pulse < run.start_cycle || pulse >= run.end_cycle) continue;
    const uint64_t offset = run.throttle_at(pulse).special.calib_offset;
    const bool strobe_follows = std::binary_search(calib_strobes.begin(), calib_strobes.end(), pulse + offset);
    if (!strobe_follows && pulse + offset < cycle && !release_possible(replay, run, pulse + offset))
      fail(stimulus + ", calib_pulse_o at cycle " + std::to_string(pulse),
           "a calibration strobe CALIB_OFFSET (" + std::to_string(offset) + ") later", "none");
  }
}

std::vector<uint64_t> Bench::spill_ends(size_t index) const {
  const Run& run = runs_[index];
  const uint64_t end = std::min<uint64_t>(run.end_cycle, cycle);
  const special::Settings& sp = run.throttle_at(run.start_cycle).special;
  std::vector<uint64_t> ends;
  if (sp.spill_internal) {
    // p is 0 in the first cycle of the run; the stop at p = SPILL_LENGTH is seen one cycle later
    if (sp.spill_period == 0 || sp.spill_length == 0 || sp.spill_length >= sp.spill_period) return ends;
    for (uint64_t at = run.start_cycle + sp.spill_length + 1; at < end; at += sp.spill_period) ends.push_back(at);
    return ends;
  }
  // Rising edges are seen three cycles later; an edge that would not change the state is ignored
  bool active = false;
  for (uint64_t edge = run.start_cycle > 3 ? run.start_cycle - 3 : 1; edge + 3 < end; ++edge) {
    if (edge >= spill_start_trace.size()) break;
    const bool start = spill_start_trace[edge] && !spill_start_trace[edge - 1];
    const bool stop = spill_stop_trace[edge] && !spill_stop_trace[edge - 1];
    if (start && !active) {
      active = true;
    } else if (stop && active) {
      active = false;
      ends.push_back(edge + 3);
    }
  }
  return ends;
}

void Bench::capture_bank(size_t index) {
  if (bank_images_.size() <= index) bank_images_.resize(index + 1);
  std::map<uint32_t, uint32_t>& image = bank_images_[index];
  image.clear();
  image[SGT_ACCEPTED] = read(SGT_BANK(SGT_ACCEPTED));
  for (int k = 0; k < sched::kNumCauses; ++k) image[SGT_DEAD(k)] = read(SGT_BANK(SGT_DEAD(k)));
  for (int c = 0; c < kConditions; ++c) {
    for (uint32_t addr : {SGT_COND_RAW(c), SGT_COND_PRESCALED(c), SGT_COND_ACCEPTED(c)})
      image[addr] = read(SGT_BANK(addr));
    for (int k = 0; k < sched::kNumCauses; ++k) image[SGT_COND_DEAD(c, k)] = read(SGT_BANK(SGT_COND_DEAD(c, k)));
  }
}

void Bench::check_flush_bank(size_t index) {
  const RunTally& tally = tallies_[index];
  const sgt_model::stats::FlushBounds& bounds = tally.flush;
  const std::string where = stimulus + ", statistics bank latched at the run start that ended run " +
                            std::to_string(index);
  const std::map<uint32_t, uint32_t>* image = index < bank_images_.size() && !bank_images_[index].empty()
                                                  ? &bank_images_[index]
                                                  : nullptr;
  auto bank = [&](uint32_t addr) {
    if (!image) return read(SGT_BANK(addr));
    auto found = image->find(addr);
    if (found == image->end()) fail(where, "counter " + hex(addr) + " in the captured bank", "not captured");
    return found->second;
  };
  // A reference whose epoch is open may add its outcome, and a candidate of it its flush, to the bank
  const EpochOpen& open = tally.epoch_open;
  const uint32_t flush = bank(SGT_DEAD(sched::kFlush));
  const uint32_t accepted = bank(SGT_ACCEPTED);
  if (accepted < tally.accepted || accepted > tally.accepted + open.outcomes[2])
    fail(where,
         "accepted " + std::to_string(tally.accepted) +
             (open.outcomes[2] ? " to " + std::to_string(tally.accepted + open.outcomes[2]) : std::string()) +
             " (strobes of the run)",
         std::to_string(accepted));
  if (flush < bounds.low() || flush > bounds.high())
    fail(where,
         "flush between " + std::to_string(bounds.low()) + " (candidates admitted well before the run start "
         "with their slot after it) and " + std::to_string(bounds.high()) +
             " (candidates covered before the run start with their slot after it)",
         std::to_string(flush));
  // Release causes are final before the run start; admission causes may add candidates decided near it. A
  // death whose cause the stimulus leaves open may sit under any of its causes.
  uint64_t judged = 0;
  uint64_t counted = 0;
  for (int k = 0; k < sched::kFlush; ++k) {
    const uint32_t dead = bank(SGT_DEAD(k));
    const bool release = k >= sched::kLock;
    const uint64_t low = tally.dead[k] - tally.open_down[k];
    const uint64_t high = tally.dead[k] + tally.open_up[k] + open.outcomes[3 + k];
    if (dead < low || (release && dead > high))
      fail(where, std::string("dead ") + sched::cause_name(k) + " " + std::to_string(low) +
                      (release ? " to " + std::to_string(high) : std::string(" or more")),
           std::to_string(dead));
    judged += tally.dead[k];
    counted += dead;
  }
  if (counted < judged)
    fail(where, "dead counts summing to at least " + std::to_string(judged) + " (the judged deaths)",
         std::to_string(counted));
  const uint64_t extra = flush + counted - judged;
  if (extra > bounds.high() + open.dead || extra < bounds.reached())
    fail(where,
         "flush plus admission deaths beyond the judged ones between " + std::to_string(bounds.reached()) +
             " (candidates whose latest admission came before the run start) and " +
             std::to_string(bounds.high() + open.dead),
         std::to_string(extra));

  // Per condition the same bounds hold over the candidates that share the condition's outcome. Open causes
  // only move deaths between causes, so the sum of the judged deaths is exact.
  for (int c = 0; c < kConditions; ++c) {
    const std::string name = "condition " + std::to_string(c) + " ";
    const auto& want = tally.conditions[c];
    uint64_t sum = uint64_t{bank(SGT_COND_PRESCALED(c))} + bank(SGT_COND_ACCEPTED(c));
    uint64_t condition_counted = 0;
    uint64_t condition_judged = 0;
    for (int k = 0; k < sched::kNumCauses; ++k) {
      const uint32_t dead = bank(SGT_COND_DEAD(c, k));
      sum += dead;
      if (k == sched::kFlush) continue;
      condition_counted += dead;
      condition_judged += want[3 + k];
    }
    const uint32_t raw = bank(SGT_COND_RAW(c));
    if (sum != raw)
      fail(where, name + "raw = prescaled + accepted + dead",
           "raw " + std::to_string(raw) + ", sum " + std::to_string(sum));
    const uint32_t condition_flush = bank(SGT_COND_DEAD(c, sched::kFlush));
    if (condition_flush < bounds.low(c) || condition_flush > bounds.high(c))
      fail(where,
           name + "flush between " + std::to_string(bounds.low(c)) + " and " + std::to_string(bounds.high(c)) +
               " (the candidates of the total's bounds that share its outcome)",
           std::to_string(condition_flush));
    const auto& open_columns = open.conditions[c];
    const uint32_t condition_accepted = bank(SGT_COND_ACCEPTED(c));
    if (condition_accepted < want[2] || condition_accepted > want[2] + open_columns[2])
      fail(where,
           name + "accepted " + std::to_string(want[2]) +
               (open_columns[2] ? " to " + std::to_string(want[2] + open_columns[2]) : std::string()),
           std::to_string(condition_accepted));
    const uint64_t raw_high = want[0] + tally.tail_matched[c] + open_columns[0];
    if (raw < want[0] + bounds.low(c) || raw > raw_high)
      fail(where,
           name + "raw between " + std::to_string(want[0] + bounds.low(c)) + " and " + std::to_string(raw_high) +
               " (judged matches plus the certain flushes, or plus every match covered before the run start and "
               "every match whose epoch is open)",
           std::to_string(raw));
    if (condition_counted < condition_judged)
      fail(where, name + "dead counts summing to at least " + std::to_string(condition_judged),
           std::to_string(condition_counted));
    const uint64_t condition_extra = condition_flush + condition_counted - condition_judged;
    const uint64_t condition_extra_high = bounds.high(c) + open.condition_dead[c];
    if (condition_extra > condition_extra_high || condition_extra < bounds.reached(c))
      fail(where,
           name + "flush plus deaths beyond the judged ones between " + std::to_string(bounds.reached(c)) + " and " +
               std::to_string(condition_extra_high),
           std::to_string(condition_extra));
  }
}

std::string Bench::lost_describe(uint64_t at) const {
  for (size_t k = 0; k < strobes_.size(); ++k)
    if (strobes_[k].cycle > at) {
      if (k >= records_.size() || records_[k].empty()) return "its record not received";
      const uint64_t header = records_[k][0];
      std::string causes;
      for (int c = 0; c < sched::kNumCauses; ++c)
        if ((header >> (16 + c)) & 1u) causes += std::string(causes.empty() ? "" : " ") + sched::cause_name(c);
      const uint64_t previous = k > 0 ? strobes_[k - 1].cycle : 0;
      return "whose record counts " + std::to_string(header & 0xFFFF) + " candidates lost since the strobe in cycle " +
             std::to_string(previous) + " with causes {" + causes + "}";
    }
  return "no later strobe";
}

uint16_t Bench::lost_causes_between(uint64_t low, uint64_t high, uint64_t end) const {
  auto first = std::lower_bound(strobes_.begin(), strobes_.end(), low,
                                [](const StrobeSeen& s, uint64_t c) { return s.cycle + kBoundarySlack < c; });
  auto k = static_cast<size_t>(first - strobes_.begin());
  uint16_t causes = 0;
  for (; k < strobes_.size(); ++k) {
    if (k > 0 && strobes_[k - 1].cycle > high + kBoundarySlack) return causes;
    if (k >= records_.size() || records_[k].empty() || strobes_[k].cycle + kBoundarySlack >= end) return 0x7FF;
    causes |= static_cast<uint16_t>((records_[k][0] >> 16) & 0x7FF);
  }
  return 0x7FF;
}

uint16_t Bench::lost_causes_after(uint64_t at) const {
  for (size_t k = 0; k < strobes_.size(); ++k)
    if (strobes_[k].cycle > at) {
      if (k >= records_.size() || records_[k].empty()) return 0x7FF;
      return static_cast<uint16_t>((records_[k][0] >> 16) & 0x7FF);
    }
  return 0x7FF;
}

// Specials may go out once RUN and TRIGGER_ENABLE are set, before the first run start; their event numbers count
// from reset and their records carry the coarse time since reset.
void Bench::check_before_runs() {
  for (size_t k = 0; k < strobes_.size() && strobes_[k].run == kBeforeRuns; ++k) {
    const StrobeSeen& strobe = strobes_[k];
    if (!special::is_special(strobe.type))
      fail(stimulus + ", strobe at cycle " + std::to_string(strobe.cycle) + " before the first run start",
           "a special trigger only", "type " + std::to_string(strobe.type));
    Expected expected;
    expected.valid = true;
    expected.ref_source = settings.ref_source;
    expected.run = kBeforeRuns;
    expected.fields.event = static_cast<uint32_t>(k);
    expected.fields.type = strobe.type;
    expected.fields.ref_time = (strobe.now << 8) & kTimeMask;
    if (expected_.size() <= k) expected_.resize(k + 1);
    expected_[k] = expected;
  }
}

void Bench::configure_throttle(const ThrottleSettings& next) {
  write(SGT_CHOKE_ENABLE, next.choke_enable);
  write(SGT_ERROR_ENABLE, next.error_enable);
  write(SGT_AUTOCHOKE_PERIOD, next.autochoke_period);
  write(SGT_AUTOCHOKE_MARKS, (next.autochoke_high & 0xFFu) | ((next.autochoke_low & 0xFFu) << 8));
  write(SGT_LOCK, next.lock ? 1u : 0u);
  for (int e = 0; e < throttle::kEmulators; ++e) {
    write(SGT_EMU_DEPTH(e), next.emu[e].depth);
    write(SGT_EMU_READOUT(e), next.emu[e].readout);
  }
  const special::Settings& sp = next.special;
  write(SGT_PERIODIC_A_PERIOD, sp.periodic[0].period);
  write(SGT_PERIODIC_A_START, sp.periodic[0].start);
  write(SGT_PERIODIC_A_STOP, sp.periodic[0].stop);
  write(SGT_PERIODIC_B_PERIOD, sp.periodic[1].period);
  write(SGT_PERIODIC_B_START, sp.periodic[1].start);
  write(SGT_PERIODIC_B_STOP, sp.periodic[1].stop);
  write(SGT_RANDOM_THRESHOLD, sp.random_threshold);
  write(SGT_CALIB_OFFSET, sp.calib_offset);
  write(SGT_CALIB_PERIOD, sp.calib_period);
  write(SGT_SPILL_MODE, sp.spill_internal ? 1u : 0u);
  write(SGT_SPILL_PERIOD, sp.spill_period);
  write(SGT_SPILL_LENGTH, sp.spill_length);
  write(SGT_SCALER_PERIOD, sp.scaler_period);
}

// The reference source pauses around the stop, so that every reference is decided wholly before or after it.
void Bench::commit_throttle(const ThrottleSettings& next, uint32_t spacing) {
  const int ref = settings.ref_source;
  const double rate = phy[ref] ? phy[ref]->config().rate : 0;
  if (phy[ref]) phy[ref]->config().rate = 0;
  run(600);
  write(SGT_CONTROL, 0);
  set_inhibit_phase(now << 8, true);
  configure_throttle(next);
  write(SGT_SPACING, spacing);
  write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  runs_.back().throttle_from.push_back({cycle, next});
  runs_.back().spacing_from.push_back({cycle, spacing});
  write(SGT_CONTROL, SGT_CONTROL_RUN | SGT_CONTROL_TRIGGER_EN);
  set_inhibit_phase(now << 8, false);
  if (phy[ref]) phy[ref]->config().rate = rate;
  settings.throttle = next;
  settings.spacing = spacing;
}

std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> registry;
  return registry;
}

}  // namespace sgt_top

int sgt_tb::run_test(VerilatedContext* context, const TestArgs& args) {
  return run_registered<sgt_top::Bench, sgt_top::Failure>(context, args, sgt_top::test_registry(), 5);
}
