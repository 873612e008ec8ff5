#include "apb.h"

namespace sgt_tb {

bool ApbMaster::transfer(bool write, uint32_t addr, uint32_t data, uint32_t strobe, const std::function<void()>& step,
                         ApbResult* result) {
  op_ = Op{write, addr, data, strobe};
  state_ = kSetup;
  for (unsigned cycles = 1; state_ != kIdle; ++cycles) {
    step();
    if (cycles > 64) return false;
  }
  *result = result_;
  return true;
}

void ApbMaster::drive() const {
  *pins_.psel = state_ == kSetup || state_ == kAccess;
  *pins_.penable = state_ == kAccess;
  *pins_.pwrite = op_.write;
  *pins_.paddr = static_cast<SData>(op_.addr);
  *pins_.pwdata = op_.data;
  *pins_.pstrb = static_cast<CData>(op_.strobe);
}

// A transfer cut by a reset starts again from its setup cycle.
void ApbMaster::sample(bool in_reset) {
  if (in_reset) {
    if (state_ != kIdle) state_ = kSetup;
    return;
  }
  if (state_ == kAccess && *pins_.pready) {
    result_.data = *pins_.prdata;
    result_.error = *pins_.pslverr;
    state_ = kDone;
  }
}

void ApbMaster::end_cycle() {
  if (state_ == kSetup)
    state_ = kAccess;
  else if (state_ == kDone)
    state_ = kIdle;
}

}  // namespace sgt_tb
