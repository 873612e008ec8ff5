#include "front_feed.h"

#include <sstream>

#include "model_names.h"
#include "sgt_regs.h"

namespace sgt_tb {

using namespace model_names;

std::unique_ptr<FrontendModel> make_front(int s) {
  FrontConfig config;
  config.source_id = static_cast<uint8_t>(s);
  config.capacity = 1u << 30;
  return std::make_unique<FrontendModel>(config);
}

std::unique_ptr<LinkPhy> make_traffic_phy(std::mt19937_64& rng, int s, const CoreSettings& set, unsigned arrival_max,
                                          double rate) {
  const unsigned delay = arrival_max ? static_cast<unsigned>(draw(rng, arrival_max + 1)) : 0;
  return std::make_unique<LinkPhy>(phy_config(s, set, delay, rate), rng());
}

size_t pass_on(const FrontendModel& model, int s, size_t errors_before, size_t commits_before, uint64_t now,
               uint64_t cycle, const std::vector<DecisionModel*>& decisions,
               std::vector<sgt_model::record::Prim>* committed) {
  for (size_t e = errors_before; e < model.errors.size(); ++e) {
    const LinkErr code = model.errors[e].code;
    for (DecisionModel* decision : decisions) {
      if (code == LinkErr::Down)
        decision->link_down(s, now, cycle);
      else if (code != LinkErr::Sequence)
        decision->abort(s, now, cycle);
    }
  }
  for (size_t k = commits_before; k < model.commits.size(); ++k) {
    const auto& event = model.commits[k];
    std::vector<DecisionPrim> prims;
    const auto& queue = model.unpopped();
    for (size_t i = queue.size() - event.prims; i < queue.size(); ++i) {
      prims.push_back({queue[i].time, queue[i].payload});
      committed->push_back({queue[i].time, queue[i].payload});
    }
    for (DecisionModel* decision : decisions)
      decision->commit(s, prims, event.watermark, event.seq_gap, now, cycle);
  }
  return model.commits.size() - commits_before;
}

void track_coverage(const CoreSettings& set, const DecisionModel& decision,
                    const std::vector<sgt_model::record::Prim>& refs, uint64_t cycle, std::vector<uint64_t>* covered) {
  while (covered->size() < refs.size()) {
    const uint64_t t = refs[covered->size()].time;
    bool all = true;
    for (int s = 0; s < set.sources && all; ++s) {
      if (!decision.enabled(s) || decision.is_late(s)) continue;
      const uint64_t edge = sgt_model::decision_time_add(t, set.half_width[s]);
      all = sgt_model::decision_time_diff(decision.watermark(s), edge) > 0;
    }
    if (!all) break;
    covered->push_back(cycle);
  }
}

std::vector<CounterExpectation> source_counters(const FrontendModel& model, int s, uint64_t from,
                                                const DecisionModel& decision, bool rejoins) {
  const unsigned order[] = {SGT_SRC_CRC, SGT_SRC_MALFORMED, SGT_SRC_ORDER, SGT_SRC_RANGE,
                            SGT_SRC_OVERFLOW, SGT_SRC_SEQUENCE, SGT_SRC_LINK_DOWN};
  const LinkErr codes[] = {LinkErr::Crc, LinkErr::Malformed, LinkErr::Order, LinkErr::Range,
                           LinkErr::Overflow, LinkErr::Sequence, LinkErr::Down};
  const auto errors = model.errors_since(from);
  std::vector<CounterExpectation> list;
  list.push_back({"primitives committed", SGT_SRC_COUNTER(s, SGT_SRC_PRIMITIVES), model.primitives_since(from)});
  for (int k = 0; k < 7; ++k)
    list.push_back({sgt_model::front::link_err_name(codes[k]), SGT_SRC_COUNTER(s, order[k]),
                    errors[static_cast<unsigned>(codes[k])]});
  list.push_back({"late declarations", SGT_SRC_COUNTER(s, SGT_SRC_LATE), decision.late_episodes(s).size()});
  if (rejoins) {
    uint64_t rejoined = 0;
    for (const auto& episode : decision.late_episodes(s)) rejoined += episode.rejoined;
    list.push_back({"rejoins", SGT_SRC_COUNTER(s, SGT_SRC_REJOIN), rejoined});
  }
  return list;
}

std::string outcome_counters(const std::function<uint32_t(uint32_t)>& read) {
  std::ostringstream text;
  text << "references " << read(SGT_REFERENCES) << ", no match " << read(SGT_NOMATCH) << ", prescaled "
       << read(SGT_PRESCALED) << ", accepted " << read(SGT_ACCEPTED);
  for (int k = 0; k < sched::kNumCauses; ++k) {
    const uint32_t dead = read(SGT_DEAD(k));
    if (dead) text << ", dead " << sched::cause_name(k) << " " << dead;
  }
  return text.str();
}

}  // namespace sgt_tb
