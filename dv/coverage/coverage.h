// Code coverage file of one bench run
#pragma once

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <string>

#include <sys/stat.h>
#include <unistd.h>

#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace lk {

#if VM_COVERAGE
// Name of this run, unique across the runs that share a folder
inline const std::string& run_id() {
  static const std::string id =
      std::to_string(getpid()) + "." +
      std::to_string(std::chrono::duration_cast<std::chrono::microseconds>(
                         std::chrono::system_clock::now().time_since_epoch())
                         .count());
  return id;
}

// Leave a start marker in LK_COVERAGE_DIR when the process starts. The merge fails on a marker without a
// coverage file of the same run, so a run that crashed or was killed before it wrote its counts is
// reported instead of leaving a gap.
inline bool mark_run_start() {
  const char* folder = std::getenv("LK_COVERAGE_DIR");
  if (!folder || !*folder) return false;
  mkdir(folder, 0775);
  const std::string marker = std::string(folder) + "/run-" + run_id() + ".started";
  FILE* file = std::fopen(marker.c_str(), "w");
  if (!file) return false;

  // Record the command line for the merge's message
  FILE* cmdline = std::fopen("/proc/self/cmdline", "r");
  if (cmdline) {
    int c;
    while ((c = std::fgetc(cmdline)) != EOF) std::fputc(c ? c : ' ', file);
    std::fclose(cmdline);
  }
  std::fputc('\n', file);
  return std::fclose(file) == 0;
}

inline const bool kRunMarked = mark_run_start();
#endif

// Write the coverage of the current context to its own file in LK_COVERAGE_DIR, then clear it. Call it
// while the model still exists, because the counters live in the model. Clearing lets a bench build
// several models in turn on one context.
inline void write_coverage(const std::string& bench) {
#if VM_COVERAGE
  static int sequence = 0;
  const char* folder = std::getenv("LK_COVERAGE_DIR");
  if (!folder || !*folder) return;
  mkdir(folder, 0775);
  const std::string file =
      std::string(folder) + "/" + bench + "-" + run_id() + "-" + std::to_string(sequence++) + ".dat";
  VerilatedCovContext* coverage = Verilated::threadContextp()->coveragep();
  coverage->write(file);
  coverage->clear();
#else
  (void)bench;
#endif
}

}  // namespace lk
