// Entry of the chained bench: runs the test named by +test= with the seed of +seed=.
#include "coverage_write.h"
#include "chain_bench.h"

using namespace sgt_chain;

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  std::string test;
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 10);
  }
  const auto& tests = test_registry();
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::printf("FAIL unknown test '%s'\n", test.c_str());
    return 1;
  }
  Chain chain(context.get(), test, seed * 0x9E3779B97F4A7C15ULL + 11);
  const CoverageWrite coverage_write(context.get());
  try {
    found->second(chain);
  } catch (const Failure&) {
    return 1;
  }
  return 0;
}
