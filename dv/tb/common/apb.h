#pragma once
#include <cstdint>
#include <functional>

#include "verilated.h"

namespace sgt_tb {

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
};

struct ApbPins {
  CData* psel;
  CData* penable;
  CData* pwrite;
  SData* paddr;
  IData* pwdata;
  CData* pstrb;
  IData* prdata;
  CData* pready;
  CData* pslverr;
};

// Pins of a top whose APB ports carry the plain names
template <typename Top>
ApbPins apb_pins(Top* top) {
  return ApbPins{&top->psel_i,  &top->penable_i, &top->pwrite_i, &top->paddr_i,  &top->pwdata_i,
                 &top->pstrb_i, &top->prdata_o,  &top->pready_o, &top->pslverr_o};
}

// One transfer at a time, a setup cycle and then access cycles until PREADY
class ApbMaster {
 public:
  void connect(const ApbPins& pins) { pins_ = pins; }

  // Steps the bench until the transfer completes; false when PREADY has not come within 64 cycles.
  bool transfer(bool write, uint32_t addr, uint32_t data, uint32_t strobe, const std::function<void()>& step,
                ApbResult* result);

  // Pins before the clock-low evaluation, PREADY after it, state after the rising edge
  void drive() const;
  void sample(bool in_reset);
  void end_cycle();

 private:
  enum State { kIdle, kSetup, kAccess, kDone };
  struct Op {
    bool write;
    uint32_t addr;
    uint32_t data;
    uint32_t strobe;
  };

  ApbPins pins_{};
  Op op_{};
  State state_ = kIdle;
  ApbResult result_;
};

}  // namespace sgt_tb
