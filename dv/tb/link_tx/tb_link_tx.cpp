// Unit bench of sgt_link_tx: drives candidates and decision bounds, decodes the outbound link.
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "coverage_write.h"
#include "Vtb.h"
#include "link_tx_model.h"
#include "sgt_crc.h"
#include "verilated.h"

#include "../common/tb_main.h"

namespace {

constexpr uint64_t kTimeMask = (1ULL << 48) - 1;
constexpr unsigned kQueueDepth = 64;
constexpr unsigned kFrameMax = 32;
constexpr unsigned kIdleLimit = 32;
constexpr unsigned kPrimsMax = 14;
constexpr uint64_t kWatchdog = 400000;
constexpr int kOutAccepted = 2;
constexpr int kOutFull = 7;

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

int64_t diff(uint64_t a, uint64_t b) {
  uint64_t d = (a - b) & kTimeMask;
  return (d & (1ULL << 47)) ? static_cast<int64_t>(d) - (1LL << 48) : static_cast<int64_t>(d);
}

struct Prim {
  uint64_t time;
  uint16_t payload;
};

struct Ref {
  uint64_t time;
  uint16_t payload;
  bool candidate;
  uint64_t outcome_cycle;
};

struct Bench {
  std::unique_ptr<Vtb> top;
  std::string test;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  bool failed = false;

  // stimulus
  uint8_t source_id = 3;
  uint64_t preset = 0;
  uint64_t next_time = 0;  // the next reference to start, driven as the frontier
  bool frontier_zero = false;
  std::deque<Ref> in_flight;
  uint64_t last_outcome = 0;
  bool run_start = false;
  uint64_t cut_frames = 0;  // frames cut by a reset or run start

  // expectations
  std::deque<Prim> expected;  // accepted, not yet seen as word A
  unsigned level = 0;
  uint64_t offered = 0, accepted = 0, refused = 0, sent = 0, frames = 0, heartbeat_frames = 0;

  // decoder
  bool in_frame = false;
  std::vector<uint32_t> words;
  std::vector<bool> ctrls;
  uint64_t header_cycle = 0;
  unsigned idle_run = 0;
  unsigned max_idle_run = 0;
  uint16_t expect_seq = 0;
  uint64_t max_watermark = 0;  // highest heartbeat sent since reset or run start
  uint64_t max_sent = 0;       // latest primitive of a closed frame
  bool any_sent = false;
  uint64_t last_watermark = 0;
  bool any_watermark = false;
  std::vector<Prim> frame_prims;
  sgt_model::tx::TxSchedule schedule{kQueueDepth};

  Bench(VerilatedContext* context, std::string name, uint64_t seed) : top(new Vtb{context}), test(std::move(name)) {
    rng.seed(seed * 0x9E3779B97F4A7C15ULL + 5);
  }

  void fail(const std::string& stimulus, const std::string& expected_text, const std::string& observed) {
    if (failed) return;
    failed = true;
    std::printf("FAIL %s cycle %" PRIu64 ": %s; expected %s; observed %s\n", test.c_str(), cycle, stimulus.c_str(),
                expected_text.c_str(), observed.c_str());
  }

  uint64_t pending_min(bool& known) const {
    known = true;
    uint64_t low = next_time;
    for (const Ref& r : in_flight)
      if (diff(r.time, low) < 0) low = r.time;
    for (const Prim& p : expected)
      if (diff(p.time, low) < 0) low = p.time;
    return low;
  }

  void reset_expectations() {
    expected.clear();
    in_flight.clear();
    level = 0;
    in_frame = false;
    words.clear();
    ctrls.clear();
    frame_prims.clear();
    idle_run = 0;
    expect_seq = 0;
    max_watermark = preset << 8;
    any_sent = false;
    any_watermark = false;
  }

  void start_reset(unsigned cycles) {
    if (in_frame) ++cut_frames;
    top->rst_ni = 0;
    top->eval();
    if (top->tx_valid_o) fail("reset asserted", "tx_valid_o low at once", "high");
    for (unsigned i = 0; i < cycles; ++i) {
      top->clk_i = 0;
      top->eval();
      if (top->tx_valid_o) fail("in reset", "tx_valid_o low", "high");
      top->clk_i = 1;
      top->eval();
      ++cycle;
      top->contextp()->timeInc(1);
    }
    top->clk_i = 0;
    top->eval();
    preset = 0;
    reset_expectations();
    max_watermark = 0;
    schedule.restart();
    top->rst_ni = 1;
    top->eval();
  }

  void decode_frame() {
    size_t n = words.size();
    std::string where = "frame with header at cycle " + std::to_string(header_cycle);
    if (n > kFrameMax) fail(where, "at most 32 words", std::to_string(n) + " words");
    uint32_t header = words[0];
    uint16_t seq = header & 0xFFFF;
    if (((header >> 24) & 0xFF) != 0x10 || ((header >> 16) & 0xFF) != source_id)
      fail(where, "header 0x10 and source " + std::to_string(source_id), hex(header));
    if (seq != expect_seq) fail(where, "sequence " + std::to_string(expect_seq), std::to_string(seq));
    expect_seq = seq + 1;
    uint32_t crc = sgt_model::link_crc32(std::vector<uint32_t>(words.begin(), words.end() - 1));
    if (crc != words[n - 1]) fail(where, "trailer " + hex(crc), hex(words[n - 1]));
    ++frames;
    if (frame_prims.empty()) ++heartbeat_frames;
    if (!frame_prims.empty()) {
      max_sent = frame_prims.back().time;
      any_sent = true;
    }
    frame_prims.clear();
  }

  // Word on the link in this cycle, read before the clock edge.
  void observe_link() {
    bool valid = top->tx_valid_o;
    bool ctrl = top->tx_ctrl_o;
    uint32_t data = top->tx_data_o;
    if (!valid) {
      if (in_frame) fail("frame open", "contiguous words up to the trailer", "idle word");
      ++idle_run;
      if (idle_run > max_idle_run) max_idle_run = idle_run;
      if (idle_run > kIdleLimit) fail("idle link", "a header after at most 32 idle cycles", std::to_string(idle_run) + " idle cycles");
      return;
    }
    idle_run = 0;
    if (!in_frame) {
      if (!ctrl || (data >> 28) != 1) {
        fail("between frames", "a header", (ctrl ? "control " : "data ") + hex(data));
        return;
      }
      in_frame = true;
      header_cycle = cycle;
      words.assign(1, data);
      ctrls.assign(1, ctrl);
      return;
    }
    words.push_back(data);
    ctrls.push_back(ctrl);
    size_t n = words.size();
    if (cycle - header_cycle >= kFrameMax) fail("frame open", "frame closed within 32 cycles of its header", std::to_string(n) + " words");
    // Position in the frame: after the header, pairs of data words, then heartbeat, data, trailer.
    bool heartbeat_done = n >= 4 && ctrls[n - 3] && (words[n - 3] >> 28) == 2 && !ctrls[n - 2];
    if (ctrl && heartbeat_done) {
      in_frame = false;
      decode_frame();
      return;
    }
    if (ctrl) {
      if ((data >> 28) != 2 || ((data >> 16) & 0xFFF) != 0 || ((n - 2) % 2) != 0) {
        fail("frame body", "heartbeat after whole primitives", "control " + hex(data));
        in_frame = false;
        return;
      }
      if ((n - 2) / 2 > kPrimsMax) fail("frame body", "at most 14 primitives", std::to_string((n - 2) / 2));
      return;
    }
    bool after_heartbeat = n >= 3 && ctrls[n - 2] && (words[n - 2] >> 28) == 2;
    if (after_heartbeat) {
      uint64_t watermark = (static_cast<uint64_t>(words[n - 2] & 0xFFFF) << 32) | data;
      check_watermark(watermark);
      return;
    }
    if (n % 2 == 0) {
      // word A: the primitive leaves the queue in this cycle
      if (level == 0) fail("word A", "a queued primitive", "empty model queue");
      else --level;
      return;
    }
    Prim p{((static_cast<uint64_t>(words[n - 2]) << 16) | (data >> 16)) & kTimeMask, static_cast<uint16_t>(data & 0xFFFF)};
    if (expected.empty()) {
      fail("primitive " + hex(p.time), "no primitive (none accepted)", "one");
      return;
    }
    Prim e = expected.front();
    expected.pop_front();
    if (e.time != p.time || e.payload != p.payload)
      fail("primitive", hex(e.time) + "/" + hex(e.payload), hex(p.time) + "/" + hex(p.payload));
    if (any_watermark && diff(p.time, max_watermark) < 0)
      fail("primitive after heartbeat", "time >= sent watermark " + hex(max_watermark), hex(p.time));
    if (!frame_prims.empty() && diff(p.time, frame_prims.back().time) < 0)
      fail("primitive order", ">= " + hex(frame_prims.back().time), hex(p.time));
    frame_prims.push_back(p);
    ++sent;
  }

  // Word kind on the link against the framing model, read before the clock edge.
  void check_schedule() {
    using sgt_model::tx::TxWord;
    const TxWord want = schedule.word();
    const bool valid = top->tx_valid_o;
    const bool ctrl = top->tx_ctrl_o;
    const uint32_t kind = top->tx_data_o >> 28;
    bool match = valid && !ctrl;
    if (want == TxWord::Idle) match = !valid;
    else if (want == TxWord::Header) match = valid && ctrl && kind == 1;
    else if (want == TxWord::Heartbeat) match = valid && ctrl && kind == 2;
    else if (want == TxWord::Trailer) match = valid && ctrl;
    if (!match)
      fail("link word by the framing rules", sgt_model::tx::word_name(want),
           !valid ? std::string("idle") : (ctrl ? "control " : "data ") + hex(top->tx_data_o));
  }

  void check_watermark(uint64_t watermark) {
    bool known;
    uint64_t low = pending_min(known);
    if (diff(watermark, low) > 0)
      fail("heartbeat", "watermark <= oldest pending primitive or reference " + hex(low), hex(watermark));
    if (diff(watermark, max_watermark) < 0)
      fail("heartbeat", "watermark >= previous watermark or preset " + hex(max_watermark), hex(watermark));
    if (any_sent && diff(watermark, max_sent) < 0)
      fail("heartbeat", "watermark >= last primitive of a committed frame " + hex(max_sent), hex(watermark));
    max_watermark = watermark;
    last_watermark = watermark;
    any_watermark = true;
  }

  // One cycle: drive, observe, clock. offer is the candidate offered by the condition stage, if any.
  void step(bool start, uint64_t start_time, bool candidate_ref, uint64_t delay) {
    if (cycle > kWatchdog) {
      fail("watchdog", "test done within " + std::to_string(kWatchdog) + " cycles", "still running");
      return;
    }
    top->clk_i = 0;
    // references starting this cycle enter the decision pipeline
    if (start) {
      uint64_t outcome = std::max(cycle + delay, last_outcome + 1);
      last_outcome = outcome;
      in_flight.push_back({start_time, static_cast<uint16_t>(rng()), candidate_ref, outcome});
    }
    bool offer = false;
    Ref offered_ref{};
    if (!in_flight.empty() && in_flight.front().outcome_cycle <= cycle) {
      offered_ref = in_flight.front();
      offer = offered_ref.candidate;
    }
    top->run_start_i = run_start;
    top->cfg_preset_i = preset;
    top->cfg_tx_source_id_i = source_id;
    top->cond_tx_valid_i = offer;
    top->cond_tx_time_i = offered_ref.time;
    top->cond_tx_accepted_i = offered_ref.payload;
    top->merge_tx_frontier_i = frontier_zero ? 0 : next_time;
    bool track = !in_flight.empty();
    uint64_t oldest = track ? in_flight.front().time : 0;
    top->track_tx_valid_i = track;
    top->track_tx_oldest_i = oldest;
    top->eval();

    if (!run_start) {
      check_schedule();
      observe_link();
    } else if (in_frame) {
      ++cut_frames;
    }
    schedule.step(offer && !run_start);

    if (offer && !run_start) {
      ++offered;
      bool full = level >= kQueueDepth;
      int outcome = top->tx_stats_outcome_o;
      if (!top->tx_stats_valid_o) fail("candidate " + hex(offered_ref.time), "an outcome", "none");
      else if (outcome != (full ? kOutFull : kOutAccepted))
        fail("candidate " + hex(offered_ref.time) + " at queue level " + std::to_string(level),
             full ? "full" : "accepted", "outcome " + std::to_string(outcome));
      if (top->tx_stats_accepted_o != offered_ref.payload) fail("candidate", hex(offered_ref.payload), hex(top->tx_stats_accepted_o));
      if (full) {
        ++refused;
      } else {
        ++accepted;
        ++level;
        expected.push_back({offered_ref.time, offered_ref.payload});
      }
    } else if (top->tx_stats_valid_o) {
      fail(run_start ? "candidate meeting a run start" : "no candidate", "no outcome", "outcome");
    }
    if (!in_flight.empty() && in_flight.front().outcome_cycle <= cycle) in_flight.pop_front();

    top->clk_i = 1;
    top->eval();
    ++cycle;
    top->contextp()->timeInc(1);
    if (run_start) {
      run_start = false;
      reset_expectations();
      schedule.restart();
      last_outcome = cycle;
    }
  }

  // Random traffic: start probability, candidate share, time step and pipeline delay ranges.
  void traffic(uint64_t cycles, double p_start, double p_candidate, uint64_t max_step, uint64_t max_delay) {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    for (uint64_t i = 0; i < cycles && !failed; ++i) {
      bool start = unit(rng) < p_start;
      uint64_t t = next_time;
      if (start) next_time = (next_time + (rng() % (max_step + 1))) & kTimeMask;
      else if (unit(rng) < 0.3) next_time = (next_time + (rng() % (max_step + 1))) & kTimeMask;
      step(start, t, unit(rng) < p_candidate, 1 + rng() % max_delay);
    }
  }

  void idle(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !failed; ++i) step(false, 0, false, 1);
  }

  // With nothing pending the watermark must reach the frontier.
  void settle_and_check() {
    idle(4 * (kFrameMax + kIdleLimit));
    if (!failed && !expected.empty()) fail("drain", "every accepted primitive sent", std::to_string(expected.size()) + " left");
    if (!failed && last_watermark != next_time) fail("drain", "last heartbeat watermark equal to the frontier " + hex(next_time), hex(last_watermark));
  }

  void finish() {
    if (failed) return;
    std::printf("PASS %s: %" PRIu64 " cycles, %" PRIu64 " candidates, %" PRIu64 " accepted, %" PRIu64
                " full, %" PRIu64 " sent, %" PRIu64 " frames (%" PRIu64 " heartbeat only), longest idle run %u\n",
                test.c_str(), cycle, offered, accepted, refused, sent, frames, heartbeat_frames, max_idle_run);
  }
};

void begin(Bench& b, uint64_t first_time) {
  b.top->clk_i = 0;
  b.top->run_start_i = 0;
  b.top->cond_tx_valid_i = 0;
  // A falling edge of rst_ni resets the flops, whatever their power-up values.
  b.top->rst_ni = 1;
  b.top->eval();
  b.start_reset(3);
  b.next_time = first_time;
}

// Worked example of the framing section: source 3, sequence 1, one primitive.
void test_worked_example(Bench& b) {
  begin(b, 0x123456);
  // The first frame (sequence 0) is a heartbeat frame after 32 idle cycles.
  while (b.frames < 1 && !b.failed && b.cycle < 200) b.idle(1);
  std::vector<uint32_t> seen;
  b.step(true, 0x123456, true, 1);
  b.in_flight.back().payload = 0xBEEF;
  for (int i = 0; i < 80 && !b.failed; ++i) {
    if (b.top->tx_valid_o && seen.size() < 6) seen.push_back(b.top->tx_data_o);
    b.idle(1);
  }
  const std::vector<uint32_t> want = {0x10030001, 0x00000012, 0x3456BEEF, 0x20000000, 0x00123456, 0x72F81301};
  if (seen != want) {
    std::string got;
    for (uint32_t w : seen) got += hex(w) + " ";
    b.fail("one candidate at 0x123456 payload 0xBEEF, frontier 0x123456", "worked example words", got);
  }
  b.finish();
}

void test_random(Bench& b) {
  begin(b, 0x40000000ULL + (b.rng() & 0xFFFFFF));
  for (int phase = 0; phase < 8 && !b.failed; ++phase) {
    double p = 0.05 + 0.12 * phase;
    b.traffic(3000, p, 0.3 + 0.08 * phase, 600, 1 + phase);
    b.traffic(200, 0.0, 0.0, 300, 1);
  }
  b.settle_and_check();
  b.finish();
}

// Candidates every cycle: the queue fills and the rest die with cause full.
void test_full(Bench& b) {
  begin(b, 0x1000000);
  for (int burst = 0; burst < 4 && !b.failed; ++burst) {
    b.traffic(300 + 100 * burst, 1.0, 1.0, 40, 3);
    b.traffic(400, 0.0, 0.0, 10, 1);
  }
  b.traffic(6000, 0.45, 1.0, 200, 4);
  b.settle_and_check();
  if (!b.failed && b.refused == 0) b.fail("bursts of one candidate per cycle", "some candidates full", "none");
  b.finish();
}

// An old reference stays in flight while the frontier runs ahead; no heartbeat may pass it.
void test_watermark_inflight(Bench& b) {
  begin(b, 0x2000000);
  for (int round = 0; round < 20 && !b.failed; ++round) {
    uint64_t old_time = b.next_time;
    b.next_time += 100;
    b.step(true, old_time, true, 150 + b.rng() % 100);
    for (int i = 0; i < 300 && !b.failed; ++i) {
      bool start = (b.rng() % 4) == 0;
      uint64_t t = b.next_time;
      b.next_time += 50 + b.rng() % 500;
      b.step(start, t, (b.rng() % 2) == 0, 200 + b.rng() % 10);
    }
    b.traffic(500, 0.2, 0.5, 400, 2);
  }
  b.settle_and_check();
  b.finish();
}

// Reset in the middle of frames, and a candidate in the first cycle after reset.
void test_reset_midframe(Bench& b) {
  begin(b, 0x3000000);
  for (int round = 0; round < 30 && !b.failed; ++round) {
    b.traffic(200 + b.rng() % 300, 0.9, 0.9, 100, 3);
    // the frontier restarts at zero with the preset, as after a reset of the whole block
    b.start_reset(1 + b.rng() % 4);
    b.next_time = 0x3000000 + (b.rng() & 0xFFFF);
    b.last_outcome = b.cycle - 1;
    b.step(true, b.next_time, true, 0);
    b.next_time += 10;
    if (b.level != 1 && !b.failed) b.fail("candidate in the first cycle after reset", "accepted", "not taken");
  }
  b.traffic(300, 0.3, 0.5, 100, 3);
  b.settle_and_check();
  if (!b.failed && b.cut_frames == 0) b.fail("resets under load", "some resets inside a frame", "none");
  b.finish();
}

// Run start in the middle of frames: queue emptied, sequence and watermark restart at the new preset.
void test_run_start(Bench& b) {
  begin(b, 0x5000000);
  for (int round = 0; round < 30 && !b.failed; ++round) {
    b.traffic(200 + b.rng() % 400, 0.9, 0.8, 100, 3);
    b.preset = (b.preset + 0x100000 + (b.rng() & 0xFFFFF)) & 0xFFFFFFFFFFULL;
    b.run_start = true;
    b.step(false, 0, false, 1);
    b.next_time = (b.preset << 8) + (b.rng() & 0xFFF);
    b.frontier_zero = true;
    b.idle(3);
    b.frontier_zero = false;
  }
  b.traffic(300, 0.3, 0.5, 100, 3);
  b.settle_and_check();
  if (!b.failed && b.cut_frames == 0) b.fail("run starts under load", "some run starts inside a frame", "none");
  b.finish();
}

void offer_candidate(Bench& b) {
  const uint64_t time = b.next_time;
  b.step(true, time, true, 0);
  b.next_time = (time + 0x100) & kTimeMask;
}

void idle_until(Bench& b, uint64_t cycle) {
  while (b.cycle < cycle && !b.failed) b.idle(1);
}

// A candidate offered in the cycle of word A of the one before is queued in the cycle of its word B, so it
// joins that frame. After the first such case, bursts with gaps of one to four cycles start in every state
// of the framer.
void test_candidate_at_word_b(Bench& b) {
  begin(b, 0x100);
  const uint64_t first = b.cycle;
  idle_until(b, first + 100);
  b.step(true, 0x1000, true, 0);
  b.next_time = 0x1100;
  idle_until(b, first + 103);
  offer_candidate(b);
  b.idle(80);
  for (int round = 0; round < 400 && !b.failed; ++round) {
    b.idle(b.rng() % 72);
    const unsigned burst = 1 + b.rng() % 16;
    for (unsigned i = 0; i < burst && !b.failed; ++i) {
      if (i > 0) b.idle(b.rng() % 4);
      offer_candidate(b);
    }
  }
  b.settle_and_check();
  b.finish();
}

}  // namespace

int sgt_tb::run_test(VerilatedContext* context, const TestArgs& args) {
  const std::map<std::string, std::function<void(Bench&)>> tests = {
      {"worked_example", test_worked_example},
      {"random", test_random},
      {"full", test_full},
      {"watermark_inflight", test_watermark_inflight},
      {"reset_midframe", test_reset_midframe},
      {"run_start", test_run_start},
      {"candidate_at_word_b", test_candidate_at_word_b},
  };
  const auto* test = find_test(tests, args.test);
  if (test == nullptr) return 1;
  Bench bench(context, args.test, args.seed);
  const CoverageWrite coverage_write(context);
  (*test)(bench);
  bench.top->final();
  return bench.failed ? 1 : 0;
}
