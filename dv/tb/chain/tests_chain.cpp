// Tests of the Local build alone and of a Local build feeding a Central build.
#include "chain_bench.h"

namespace sgt_chain {
namespace {

// Every reference a candidate: one enabled condition of ignore codes only.
void accept_all(Settings& set) {
  for (int c = 0; c < kConditions; ++c) set.cond[c] = Condition{};
  set.cond[0].enable = true;
  set.cond[0].prescale = 1;
}

void expect_no_late(Chain& chain, Side& side, int source) {
  const uint32_t late = side.read(SGT_SRC_COUNTER(source, SGT_SRC_LATE));
  if (late != 0 || !side.run().decision.late_episodes(source).empty())
    chain.fail(chain.stimulus, side.name + " source " + std::to_string(source) + " never late",
               std::to_string(late) + " late declarations counted, " +
                   std::to_string(side.run().decision.late_episodes(source).size()) + " in the model");
}

// Local alone: the Central is reset and left stopped, and the Local's link is not connected.
Settings local_start(Chain& chain, double rate, const std::function<void(Settings&)>& tweak) {
  Settings set = random_settings(chain.rng, kLocalSources, true);
  set.tx_source_id = static_cast<uint8_t>(draw(chain.rng, 256));
  if (tweak) tweak(set);
  chain.monitor_armed = false;
  chain.central.reset();
  chain.local.reset();
  chain.local.configure(set);
  for (int s = 0; s < kLocalSources; ++s) chain.local.phy[s] = sgt_tb::make_traffic_phy(chain.rng, s, set, 0, rate);
  chain.local.run_start(set.preset);
  chain.local.start_sources();
  chain.arm_monitor(chain.local.run().start_cycle);
  return set;
}

// Registers the Local build leaves unmapped answer with PSLVERR and change nothing; its spill and
// outbound registers are mapped.
void check_local_map(Chain& chain) {
  chain.local.write(SGT_CONTROL, 0);
  const std::vector<std::pair<const char*, uint32_t>> unmapped = {
      {"LATENCY", SGT_LATENCY},           {"SPACING", SGT_SPACING},
      {"RECORD_MARKS", SGT_RECORD_MARKS}, {"OFFSET of source 8", SGT_OFFSET(8)},
      {"SOURCE_CFG of source 15", SGT_SOURCE_CFG(15)}, {"SOURCE_STATUS of source 8", SGT_SOURCE_STATUS(8)},
      {"CHOKE_ENABLE", SGT_CHOKE_ENABLE}, {"strobes", SGT_STROBES},
      {"records sent", SGT_RECORDS}};
  std::string seen;
  for (const auto& entry : unmapped) {
    for (bool write : {false, true}) {
      const ApbResult result = chain.local.apb(write, entry.second, write ? 0x10u : 0u);
      if (!result.error)
        seen += (seen.empty() ? "" : ", ") + std::string(write ? "write of " : "read of ") + entry.first + " (" +
                hex(entry.second) + ")";
    }
  }
  if (!seen.empty())
    chain.fail("Local APB accesses to registers of the Central build only", "PSLVERR on each (unmapped in the Local build)",
               "no PSLVERR on " + seen);
  // Every header carries the TX_SOURCE_ID in force, and heartbeat frames go on while the run is stopped.
  const uint8_t in_force = chain.local.settings.tx_source_id;
  chain.set_tx_source_id(0x5A);
  const uint32_t id = chain.local.read(SGT_TX_SOURCE_ID);
  if (id != 0x5A) chain.fail("Local APB write of TX_SOURCE_ID = 0x5a", "read back 0x5a", hex(id));
  chain.run(200);
  chain.set_tx_source_id(in_force);
  chain.local.write(SGT_SPILL_LENGTH, 1234);
  const uint32_t length = chain.local.read(SGT_SPILL_LENGTH);
  chain.local.write(SGT_COMMAND, SGT_COMMAND_COMMIT);
  if (length != 1234) chain.fail("Local APB write of SPILL_LENGTH = 1234", "read back 1234", std::to_string(length));
}

void local_drain(Chain& chain) {
  chain.local.set_rate(0);
  chain.run(3000);
}

// CHAINED

// Both builds under load, the Local's inputs skewed and with a link error every 2,000 cycles on one of them,
// and the Central's record stream ready four cycles in five.
void test_chain_load(Chain& chain) {
  ChainOptions options;
  options.local_arrival_max = 300;
  chain_start(chain, options);
  chain.ready_probability = 0.8;
  chain.stimulus += "; a CRC, sequence, order or malformed frame fault on a Local input every 2,000 cycles";
  const sgt_model::front::PhyFault faults[] = {
      sgt_model::front::PhyFault::Crc, sgt_model::front::PhyFault::SeqSkip,
      sgt_model::front::PhyFault::OrderInFrame, sgt_model::front::PhyFault::HeaderInFrame,
      sgt_model::front::PhyFault::Truncated};
  for (uint64_t done = 0; done < options.cycles; done += 2000) {
    chain.run(2000);
    const int source = static_cast<int>(draw(chain.rng, kLocalSources));
    chain.local.phy[source]->inject(faults[draw(chain.rng, 5)]);
  }
  chain_drain(chain);
  const Chain::LocalResult local = chain.check_local(false);
  chain.check_central();
  expect_no_late(chain, chain.central, chain.chain_source);
  chain.figure("worst Local outbound watermark lag (cycles)", static_cast<double>(local.worst_lag),
               "below the Central's LATE_TIMEOUT");
  if (local.sent == 0 || chain.strobes.empty())
    chain.fail(chain.stimulus, "Local coincidences and Central strobes", std::to_string(local.sent) + " sent, " +
                                                                             std::to_string(chain.strobes.size()) +
                                                                             " strobes");
  chain.check_local_unmapped_counters();
  chain.pass();
}

// Every reference accepted at a high rate, with bursts on the reference source, so frames fill to 32 words
// while references wait in the decision pipeline as heartbeats fall due.
void test_chain_watermark(Chain& chain) {
  ChainOptions options;
  options.cycles = 50000;
  options.local_rate = 0.2;
  options.tweak_local = accept_all;
  chain_start(chain, options);
  const int ref = chain.local.settings.ref_source;
  chain.local.phy[ref]->config().burst_probability = 1.0 / 1500;
  chain.local.phy[ref]->config().burst_spread = true;
  chain.local.phy[ref]->config().burst_length = 24;
  chain.stimulus += "; Local: every reference accepted, reference bursts of 24 one per cycle";
  chain.run(options.cycles);
  chain_drain(chain);
  const Chain::LocalResult local = chain.check_local(false);
  chain.check_central();
  expect_no_late(chain, chain.central, chain.chain_source);
  chain.figure("Local frames of 32 words", static_cast<double>(chain.monitor.full_frames), "> 0");
  chain.figure("Local heartbeats sent within 8 cycles of a later-sent candidate's window coverage",
               static_cast<double>(local.heartbeats_over_pipeline), "> 0");
  chain.figure("worst Local outbound watermark lag (cycles)", static_cast<double>(local.worst_lag),
               "below the Central's LATE_TIMEOUT");
  if (chain.monitor.full_frames == 0 || local.heartbeats_over_pipeline == 0)
    chain.fail(chain.stimulus, "frames cut at 32 words and heartbeats due while candidates are in the pipeline",
               std::to_string(chain.monitor.full_frames) + " frames of 32 words, " +
                   std::to_string(local.heartbeats_over_pipeline) + " such heartbeats");
  chain.check_local_unmapped_counters();
  chain.pass();
}

// LOCAL ALONE

// Reset in traffic, then an APB read and a frame header on source 1 in the first cycle after it, then a
// full run.
void test_local_reset(Chain& chain) {
  local_start(chain, kRate10MHz, nullptr);
  chain.stimulus = "Local alone at 10 MHz, reset after 15,000 cycles";
  chain.run(15000);

  chain.local.script[1].clear();
  const std::vector<sgt_model::front::PhyPrim> prims = {{40 << 8, 0x1234}};
  const std::vector<uint32_t> data = LinkPhy::frame_words(1, 7, prims, 41 << 8);
  for (size_t i = 0; i < data.size(); ++i) {
    PhyWord word;
    word.valid = true;
    word.ctrl = i == 0 || i + 3 == data.size() || i + 1 == data.size();
    word.data = data[i];
    chain.local.script[1].push_back(word);
  }
  chain.local.reset();
  const ApbResult id = chain.local.apb(false, SGT_ID);
  if (id.error || id.data != SGT_ID_VALUE)
    chain.fail("Local APB read of ID in the first cycle after reset", hex(SGT_ID_VALUE),
               hex(id.data) + (id.error ? " with PSLVERR" : ""));
  chain.run(60);
  const uint32_t build = chain.local.read(SGT_BUILD);
  if (build != (SGT_BUILD_LOCAL | kLocalSources)) chain.fail("Local BUILD read", "0x108", hex(build));
  const uint32_t committed = chain.local.read(SGT_SRC_COUNTER(1, SGT_SRC_PRIMITIVES));
  if (committed != 1)
    chain.fail("frame header on Local source 1 in the first cycle after reset (one primitive at 0x2800, "
               "watermark 0x2900, sequence 7)",
               "1 primitive committed", std::to_string(committed));
  chain.stimulus = "Local stopped after a reset in traffic";
  chain.run(2000);

  // A full run after the reset
  local_start(chain, kRate10MHz, nullptr);
  chain.stimulus = "Local alone at 10 MHz after a reset in traffic";
  chain.run(30000);
  local_drain(chain);
  const Chain::LocalResult result = chain.check_local(false);
  if (result.sent == 0) chain.fail(chain.stimulus, "coincidences on the outbound link", "none");
  check_local_map(chain);
  chain.check_local_unmapped_counters();
  chain.pass();
}

// The horizon is held back by a silent source, so references pile up and drain at the decision path's
// rate, faster than the link takes them.
void test_local_queue_full(Chain& chain) {
  local_start(chain, 0.25, [](Settings& set) { accept_all(set); });
  const int ref = chain.local.settings.ref_source;
  const int held = (ref + 1) % kLocalSources;
  chain.stimulus = "Local alone, 8 sources at 24 MHz, every reference accepted, source " + std::to_string(held) +
                   " silent for 1,500 of every 4,000 cycles, queue depth " + std::to_string(chain.queue_depth);
  for (int round = 0; round < 8; ++round) {
    chain.run(2500);
    chain.local.phy[held]->silence(1500);
    chain.run(1500);
  }
  local_drain(chain);
  const Chain::LocalResult result = chain.check_local(true);
  chain.figure("Local candidates dead full", static_cast<double>(result.full), "> 0");
  chain.figure("smallest bound on the queue level at a death with cause full", static_cast<double>(result.fewest_queued),
               ">= 64");
  if (result.full == 0) chain.fail(chain.stimulus, "the outbound queue at its limit", "no candidate dead full");
  if (result.sent + result.full != result.candidates)
    chain.fail(chain.stimulus, "accepted plus full deaths equal to candidates",
               std::to_string(result.sent) + " + " + std::to_string(result.full) + " of " +
                   std::to_string(result.candidates));
  chain.check_local_unmapped_counters();
  chain.pass();
}

// A non-reference input falls silent for good: it is declared late, then link-down, and the outbound
// link goes on.
void test_local_late(Chain& chain) {
  const int silent_source_offset = 1 + static_cast<int>(draw(chain.rng, kLocalSources - 1));
  local_start(chain, kRate10MHz, [](Settings& set) {
    for (int s = 0; s < kLocalSources; ++s) set.late_timeout[s] = 1000;
    set.link_timeout = 3000;
  });
  const int silent = (chain.local.settings.ref_source + silent_source_offset) % kLocalSources;
  chain.stimulus = "Local alone at 10 MHz, LATE_TIMEOUT 1000, LINK_TIMEOUT 3000, source " + std::to_string(silent) +
                   " silent from cycle 10,000 on";
  chain.run(10000);
  chain.local.phy[silent]->silence(1u << 30);
  chain.run(20000);
  local_drain(chain);
  const Chain::LocalResult result = chain.check_local(false);
  const auto& episodes = chain.local.run().decision.late_episodes(silent);
  if (episodes.size() != 1)
    chain.fail(chain.stimulus, "one late declaration of source " + std::to_string(silent) + " in the model",
               std::to_string(episodes.size()));
  const uint32_t down = chain.local.read(SGT_SRC_COUNTER(silent, SGT_SRC_LINK_DOWN));
  if (down != 1) chain.fail(chain.stimulus, "one link-down declaration", std::to_string(down));
  const uint32_t status = chain.local.read(SGT_SOURCE_STATUS(silent));
  if (!(status & SGT_SOURCE_STATUS_LATE) || !(status & SGT_SOURCE_STATUS_DOWN))
    chain.fail(chain.stimulus, "SOURCE_STATUS of the silent source late and link-down", hex(status));
  chain.figure("worst Local outbound watermark lag with a late input (cycles)", static_cast<double>(result.worst_lag),
               "below LATE_TIMEOUT + 200");
  if (result.worst_lag > 1000 + 200)
    chain.fail(chain.stimulus, "outbound watermark within LATE_TIMEOUT + 200 cycles of now",
               std::to_string(result.worst_lag) + " cycles behind");
  chain.check_local_unmapped_counters();
  chain.pass();
}

TestRegistrar registrar({
    {"chain_load", test_chain_load},
    {"chain_watermark", test_chain_watermark},
    {"local_reset", test_local_reset},
    {"local_queue_full", test_local_queue_full},
    {"local_late", test_local_late},
});

}  // namespace
}  // namespace sgt_chain
