#include "settings.h"

#include "sgt_regs.h"

namespace sgt_tb {

uint64_t draw(std::mt19937_64& rng, uint64_t bound) { return bound ? rng() % bound : 0; }

CoreSettings::CoreSettings(int count) : sources(count) {
  enable.fill(false);
  mult.fill(1);
  late_timeout.fill(4096);
}

void CoreSettings::set_code(int c, unsigned flag, unsigned code) {
  cond[c].code[flag / 16] &= ~(3u << (2 * (flag % 16)));
  cond[c].code[flag / 16] |= (code & 3u) << (2 * (flag % 16));
}

sgt_model::DecisionSettings CoreSettings::decision() const {
  sgt_model::DecisionSettings d;
  d.num_sources = sources;
  d.ref_source = ref_source;
  d.enable = 0;
  for (int s = 0; s < sources; ++s) {
    if (enable[s]) d.enable |= 1u << s;
    d.half_width[s] = half_width[s];
    d.mult[s] = mult[s];
    d.thresh0[s] = thresh0[s];
    d.thresh1[s] = thresh1[s];
    d.late_timeout[s] = late_timeout[s];
  }
  d.arrival_window = arrival_window;
  d.trigger_enable = trigger_enable;
  d.cond_enable = 0;
  for (int c = 0; c < kConditions; ++c) {
    if (cond[c].enable) d.cond_enable |= 1u << c;
    d.prescale[c] = cond[c].prescale;
    d.codes[c][0] = uint64_t{cond[c].code[0]} | (uint64_t{cond[c].code[1]} << 32);
    d.codes[c][1] = uint64_t{cond[c].code[2]} | (uint64_t{cond[c].code[3]} << 32);
  }
  return d;
}

std::vector<Register> static_registers(const CoreSettings& set) {
  return {{SGT_PRESET_LO, static_cast<uint32_t>(set.preset)},
          {SGT_PRESET_HI, static_cast<uint32_t>(set.preset >> 32) & 0xFFu},
          {SGT_REF_SOURCE, static_cast<uint32_t>(set.ref_source)},
          {SGT_ARRIVAL_WINDOW, set.arrival_window},
          {SGT_LINK_TIMEOUT, set.link_timeout}};
}

std::vector<Register> source_registers(const CoreSettings& set, int s) {
  const uint32_t config = (set.enable[s] ? SGT_SOURCE_CFG_ENABLE : 0u) | SGT_SOURCE_CFG_MULT(set.mult[s]) |
                          SGT_SOURCE_CFG_HW(set.half_width[s]);
  return {{SGT_OFFSET(s), static_cast<uint32_t>(set.offset[s]) & 0xFFFFFFu},
          {SGT_SOURCE_CFG(s), config},
          {SGT_THRESHOLDS(s), set.thresh0[s] | (uint32_t{set.thresh1[s]} << 16)},
          {SGT_LATE_TIMEOUT(s), set.late_timeout[s]}};
}

std::vector<Register> condition_registers(const CoreSettings& set, int c) {
  std::vector<Register> writes = {{SGT_COND_CFG(c), set.cond[c].enable ? SGT_COND_CFG_ENABLE : 0u},
                                  {SGT_PRESCALE(c), set.cond[c].prescale}};
  for (int k = 0; k < 4; ++k) writes.push_back({SGT_CODE(c, k), set.cond[c].code[k]});
  return writes;
}

void configure_front(const CoreSettings& set, int s, sgt_model::front::FrontendModel* front) {
  sgt_model::front::FrontConfig config = front->config();
  config.offset = set.offset[s];
  config.arrival_window = set.arrival_window;
  config.link_timeout = set.link_timeout;
  front->set_config(config);
}

void randomize(std::mt19937_64& rng, bool skew, CoreSettings* set) {
  const uint64_t sources = static_cast<uint64_t>(set->sources);
  set->preset = (draw(rng, 1u << 20) << 12) | 0x5A0;
  set->ref_source = static_cast<int>(draw(rng, sources));
  set->link_timeout = 16000;
  for (int s = 0; s < set->sources; ++s) {
    set->enable[s] = true;
    set->half_width[s] = 64 + static_cast<uint32_t>(draw(rng, 449));
    set->mult[s] = 1 + static_cast<uint32_t>(draw(rng, 3));
    set->thresh0[s] = static_cast<uint16_t>(draw(rng, 0x8000));
    set->thresh1[s] = static_cast<uint16_t>(0x8000 + draw(rng, 0x8000));
    set->offset[s] = skew ? static_cast<int64_t>(draw(rng, 2 * kSkewLimit + 1)) - kSkewLimit : 0;
  }
  for (int c = 0; c < 6; ++c) {
    set->cond[c].enable = true;
    set->cond[c].prescale = 1 + static_cast<uint32_t>(draw(rng, 3));
    const unsigned first = static_cast<unsigned>(draw(rng, sources));
    const unsigned second = static_cast<unsigned>(draw(rng, sources));
    set->set_code(c, SGT_FLAG_PRESENCE(first), SGT_CODE_REQUIRE);
    switch (c % 3) {
      case 0: set->set_code(c, SGT_FLAG_THRESH0(second), SGT_CODE_REQUIRE); break;
      case 1: set->set_code(c, SGT_FLAG_THRESH1(second), SGT_CODE_VETO); break;
      default: set->set_code(c, SGT_FLAG_MULT(set->ref_source), SGT_CODE_REQUIRE); break;
    }
  }

  // the reference's own payload keeps a share of references as candidates
  set->cond[6].enable = true;
  set->cond[6].prescale = 2;
  set->set_code(6, SGT_FLAG_THRESH0(set->ref_source), SGT_CODE_REQUIRE);
  set->cond[7].enable = true;
  set->cond[7].prescale = 0;  // acts as 1
  set->set_code(7, SGT_FLAG_THRESH1(set->ref_source), SGT_CODE_REQUIRE);
}

sgt_model::front::PhyConfig phy_config(int s, const CoreSettings& set, unsigned arrival_delay, double rate) {
  sgt_model::front::PhyConfig config;
  config.source_id = static_cast<uint8_t>(s);
  config.offset = set.offset[s];
  config.arrival_delay = arrival_delay;
  config.rate = rate;
  config.arrival_window = set.arrival_window;
  config.first_seq = static_cast<uint16_t>(s * 1000);
  return config;
}

}  // namespace sgt_tb
