#pragma once
#include <cstdio>
#include <cstdlib>

#include "verilated.h"
#include "verilated_syms.h"

namespace sgt_tb {

// Sets every reset synchronizer to its released state before the first evaluation, so that the first fall
// of rst_ni is an edge for the flops behind it and resets them before the first clock edge. Verilator sees
// no edge at the first evaluation, and a synchronizer whose random value is already low leaves those flops
// at their random values up to the first clock edge, where silicon holds them in reset by level. The
// bench's list must hold reset_sync.vlt; a bench that finds other than the expected count stops.
inline void release_reset_syncs(VerilatedContext* context, int expected) {
  int found = 0;
  for (const auto& entry : *context->scopeNameMap()) {
    VerilatedVar* first = entry.second->varFind("release_q1");
    VerilatedVar* second = entry.second->varFind("release_q2");
    if (first == nullptr || second == nullptr || first->vltype() != VLVT_UINT8 || second->vltype() != VLVT_UINT8)
      continue;
    *static_cast<CData*>(first->datap()) = 1;
    *static_cast<CData*>(second->datap()) = 1;
    ++found;
  }
  if (found != expected) {
    std::printf("FAIL bench set-up: %d reset synchronizers found, %d expected (dv/tb/common/reset_sync.vlt)\n", found,
                expected);
    std::fflush(stdout);
    std::exit(1);
  }
}

}  // namespace sgt_tb
