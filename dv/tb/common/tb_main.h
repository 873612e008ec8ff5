#pragma once
#include <cstddef>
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

// One shard of a sweep from +shard=K/N, the whole sweep (0 of 1) without it. A malformed value leaves
// valid false, and the test must fail on it.
struct Shard {
  unsigned index = 0;
  unsigned count = 1;
  bool valid = true;
  // First and one past the last of the steps 0 to steps - 1 the shard owns
  size_t first(size_t steps) const { return steps * index / count; }
  size_t last(size_t steps) const { return steps * (index + 1) / count; }
  std::string name() const { return std::to_string(index) + "/" + std::to_string(count); }
};

inline Shard shard_arg(VerilatedContext* context) {
  Shard shard;
  const std::string arg = context->commandArgsPlusMatch("shard=");
  if (arg.empty()) return shard;
  unsigned index = 0;
  unsigned count = 0;
  char rest = 0;
  if (std::sscanf(arg.c_str(), "+shard=%u/%u%c", &index, &count, &rest) != 2 || count == 0 || index >= count) {
    shard.valid = false;
    return shard;
  }
  shard.index = index;
  shard.count = count;
  return shard;
}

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
