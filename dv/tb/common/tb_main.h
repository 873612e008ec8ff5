#pragma once
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <string>

#include "coverage_write.h"
#include "verilated.h"

namespace sgt_tb {

struct TestArgs {
  std::string test;      // +test=
  uint64_t seed = 1;     // +seed=
  bool verbose = false;  // +verbose
};

// Each bench defines the run of one named test; the result is the exit status of the simulation.
int run_test(VerilatedContext* context, const TestArgs& args);

// The test of the given name, or null after the FAIL line of an unknown name
template <typename Table>
const typename Table::mapped_type* find_test(const Table& tests, const std::string& name) {
  const auto found = tests.find(name);
  if (found != tests.end()) return &found->second;
  std::printf("FAIL unknown test '%s'\n", name.c_str());
  return nullptr;
}

// Runs a registered test on a bench whose generator is seeded from +seed=. A failed check prints its
// FAIL line and throws the bench's Failure.
template <typename Bench, typename Failure>
int run_registered(VerilatedContext* context, const TestArgs& args,
                   const std::map<std::string, std::function<void(Bench&)>>& tests, uint64_t salt) {
  const auto* test = find_test(tests, args.test);
  if (test == nullptr) return 1;
  Bench bench(context, args.test, args.seed * 0x9E3779B97F4A7C15ULL + salt);
  const CoverageWrite coverage_write(context);
  try {
    (*test)(bench);
  } catch (const Failure&) {
    return 1;
  }
  return 0;
}

}  // namespace sgt_tb
