#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "decision_model.h"
#include "frontend_model.h"
#include "link_phy.h"
#include "record_model.h"
#include "settings.h"

namespace sgt_tb {

// Receiver and FIFO model of one source, with room for every primitive of a test
std::unique_ptr<sgt_model::front::FrontendModel> make_front(int s);

// Poisson source of one link, with an arrival delay drawn up to arrival_max cycles
std::unique_ptr<sgt_model::front::LinkPhy> make_traffic_phy(std::mt19937_64& rng, int s, const CoreSettings& set,
                                                            unsigned arrival_max, double rate);

// The errors and commits a front end model took since the given counts, passed to every decision model
// of the run. Committed primitives are appended to committed. Returns the number of commits.
size_t pass_on(const sgt_model::front::FrontendModel& model, int s, size_t errors_before, size_t commits_before,
               uint64_t now, uint64_t cycle, const std::vector<sgt_model::DecisionModel*>& decisions,
               std::vector<sgt_model::record::Prim>* committed);

// Appends the cycle in which every enabled source that is not late has covered the window of each
// further reference, up to the first reference still waiting.
void track_coverage(const CoreSettings& set, const sgt_model::DecisionModel& decision,
                    const std::vector<sgt_model::record::Prim>& refs, uint64_t cycle, std::vector<uint64_t>* covered);

// SOURCE COUNTERS
// Address, name and expected value of each source counter from a cycle on: primitives, the seven
// error kinds and the late declarations, and the rejoins when asked.
struct CounterExpectation {
  std::string name;
  uint32_t address;
  uint64_t value;
};
std::vector<CounterExpectation> source_counters(const sgt_model::front::FrontendModel& model, int s, uint64_t from,
                                                const sgt_model::DecisionModel& decision, bool rejoins);

// Each link word's data on its pin. Returns the valid flags and gives the control flags, one bit a source.
template <typename DataPins>
uint32_t put_link_words(const sgt_model::front::PhyWord* words, int count, DataPins& data, uint32_t* ctrl) {
  uint32_t valid = 0;
  *ctrl = 0;
  for (int s = 0; s < count; ++s) {
    if (words[s].valid) valid |= 1u << s;
    if (words[s].ctrl) *ctrl |= 1u << s;
    data[s] = words[s].data;
  }
  return valid;
}

// Design counters of the outcomes, for a failure report
std::string outcome_counters(const std::function<uint32_t(uint32_t)>& read);

}  // namespace sgt_tb
