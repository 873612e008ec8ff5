#include <cstdlib>
#include <cstring>
#include <memory>

#include "tb_main.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  sgt_tb::TestArgs args;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) args.test = argv[i] + 6;
    if (std::strncmp(argv[i], "+seed=", 6) == 0) args.seed = std::strtoull(argv[i] + 6, nullptr, 10);
    if (std::strcmp(argv[i], "+verbose") == 0) args.verbose = true;
  }
  return sgt_tb::run_test(context.get(), args);
}
