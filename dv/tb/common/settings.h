#pragma once
#include <array>
#include <cstdint>
#include <random>
#include <utility>
#include <vector>

#include "decision_model.h"
#include "frontend_model.h"
#include "link_phy.h"

namespace sgt_tb {

constexpr int kMaxSources = 16;
constexpr int kConditions = 16;
constexpr int64_t kSkewLimit = 1228800;  // 50 us in fine steps

uint64_t draw(std::mt19937_64& rng, uint64_t bound);

// SETTINGS

struct Condition {
  bool enable = false;
  uint32_t prescale = 1;
  std::array<uint32_t, 4> code{};
};

// Registers of the core that both builds map: sources, conditions, run timing and the decision path
struct CoreSettings {
  int sources = kMaxSources;
  uint64_t preset = 0;
  int ref_source = 0;
  uint32_t arrival_window = 16384;
  uint32_t link_timeout = 4096;
  uint32_t latency = 192;
  uint32_t spacing = 8;
  bool trigger_enable = true;
  std::array<int64_t, kMaxSources> offset{};
  std::array<bool, kMaxSources> enable{};
  std::array<uint32_t, kMaxSources> mult{};
  std::array<uint32_t, kMaxSources> half_width{};
  std::array<uint16_t, kMaxSources> thresh0{};
  std::array<uint16_t, kMaxSources> thresh1{};
  std::array<uint32_t, kMaxSources> late_timeout{};
  std::array<Condition, kConditions> cond{};

  explicit CoreSettings(int count = kMaxSources);
  void set_code(int c, unsigned flag, unsigned code);
  sgt_model::DecisionSettings decision() const;
};

using Register = std::pair<uint32_t, uint32_t>;  // address and data of one write

// PRESET, REF_SOURCE, ARRIVAL_WINDOW and LINK_TIMEOUT
std::vector<Register> static_registers(const CoreSettings& set);
// OFFSET, SOURCE_CFG, THRESHOLDS and LATE_TIMEOUT of a source
std::vector<Register> source_registers(const CoreSettings& set, int s);
// COND_CFG, PRESCALE and the four CODE words of a condition
std::vector<Register> condition_registers(const CoreSettings& set, int c);
// Receiver model of a source to the settings its registers were given
void configure_front(const CoreSettings& set, int s, sgt_model::front::FrontendModel* front);

// Every source enabled with random half-widths, thresholds and multiplicities, and conditions that mix
// presence, multiplicity, threshold and veto codes with small prescales.
void randomize(std::mt19937_64& rng, bool skew, CoreSettings* set);

sgt_model::front::PhyConfig phy_config(int s, const CoreSettings& set, unsigned arrival_delay, double rate);

}  // namespace sgt_tb
