// Code coverage file of one bench run
#pragma once

#include <cstdlib>
#include <string>

#include <sys/stat.h>
#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace lk {

// Write the coverage of the current context to its own file in LK_COVERAGE_DIR, then clear it. Call it
// while the model still exists, because the counters live in the model. Clearing lets a bench build
// several models in turn on one context.
inline void write_coverage(const std::string& bench) {
#if VM_COVERAGE
  static int sequence = 0;
  const char* folder = std::getenv("LK_COVERAGE_DIR");
  if (!folder || !*folder) return;
  mkdir(folder, 0775);
  const std::string file = std::string(folder) + "/" + bench + "-" + std::to_string(getpid()) + "-" +
                           std::to_string(sequence++) + ".dat";
  VerilatedCovContext* coverage = Verilated::threadContextp()->coveragep();
  coverage->write(file);
  coverage->clear();
#else
  (void)bench;
#endif
}

}  // namespace lk
