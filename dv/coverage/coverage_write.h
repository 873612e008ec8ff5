// Writes the coverage counts of a bench's context when the bench ends.
#pragma once

#include <string>
#include <utility>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

// Declared right after the bench, so that the counts are written before the model that holds them goes.
// The file name comes from +verilator+coverage+file+ on the command line. A bench that parses its
// arguments into another context passes that context's file name.
class CoverageWrite {
 public:
  explicit CoverageWrite(VerilatedContext* context)
      : context_(context), file_(context->coverageFilename()) {}
  CoverageWrite(VerilatedContext* context, std::string file) : context_(context), file_(std::move(file)) {}
  CoverageWrite(const CoverageWrite&) = delete;
  CoverageWrite& operator=(const CoverageWrite&) = delete;
  ~CoverageWrite() {
#if VM_COVERAGE
    context_->coveragep()->write(file_);
#endif
  }

 private:
  VerilatedContext* context_;
  std::string file_;
};
