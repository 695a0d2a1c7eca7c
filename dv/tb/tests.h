// Top-level test registry
#pragma once

#include <cstdint>
#include <functional>
#include <vector>

#include "env.h"

namespace tb {

enum Builds { kReducedOnly = 1, kFullOnly = 2, kBothBuilds = 3 };

struct TestInfo {
  const char* name;
  int builds;
  int64_t watchdog;
  const char* what;
  void (*body)(Env&);
};

std::vector<TestInfo>& registry();

struct Registrar {
  explicit Registrar(const TestInfo& info) { registry().push_back(info); }
};

#define TB_TEST(name, builds, watchdog, what)                              \
  static void test_##name(Env& env);                                       \
  static Registrar registrar_##name({#name, builds, watchdog, what, test_##name}); \
  static void test_##name(Env& env)

// Helpers shared by the test files
uint64_t line_at(const Env& env, int pc, int bank, int row, int col);
DramAddr dram_of(const Env& env, uint64_t addr);
TxnPtr write_line(Env& env, int port, int id, uint64_t addr, Strobe strobe, int len = 0);
void detach_all(Env& env);
bool wait_done(Env& env, const TxnPtr& t, int64_t limit = 20000);
void progress(Env& env, const char* what);
void check(bool ok, const char* what);

// Run the boot flow's zero fill over one region and its slot on every PC, the models taking raw columns
void zero_fill(Env& env, int region);
// Cache set of a check column
int cache_set(uint32_t key);

// Run until every port is idle, printing progress
void run_traffic(Env& env, int64_t limit);

// Column-slot use of each PC over one window, and the refresh commands that issued in it
struct PerfWindow {
  std::vector<double> use;
  std::vector<int> refreshes;
};

// Print the use of every PC and judge the worst one against the target
void report_slots(Env& env, const char* what, double target);
// Start with every line preloaded with a codeword
void perf_start(Env& env);
// Read at address(port, n) for the n-th read of each port, 64 outstanding per port, measure after the
// warm-up, then drain
PerfWindow perf_measure(Env& env, const std::function<uint64_t(int port, int64_t n)>& address, const char* what,
                        double target, int64_t warmup, int64_t window);

}  // namespace tb
