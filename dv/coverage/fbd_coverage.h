#pragma once

#include "verilated.h"

#if VM_COVERAGE
#include <unistd.h>

#include <atomic>
#include <cstdlib>
#include <string>

#include "verilated_cov.h"
#endif

namespace fbd {

// Call this before the model is deleted, because the counters live in the model. Each call writes a file of
// its own and clears the context, so a bench that builds one model per test loses no test.
inline void write_coverage(VerilatedContext *context) {
#if VM_COVERAGE
  static std::atomic<int> count{0};
  std::string name = context->coverageFilename();
  const char *directory = std::getenv("FBD_COVERAGE_DIR");
  if (directory != nullptr && *directory != '\0') {
    name = std::string(directory) + "/" + std::to_string(getpid()) + "_" + std::to_string(count++) + ".dat";
  }
  context->coveragep()->write(name);
  context->coveragep()->clear();
#else
  (void)context;
#endif
}

}  // namespace fbd
