// Top-level test registry
#pragma once

#include <cstdint>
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

// Run until every port is idle, printing progress
void run_traffic(Env& env, int64_t limit);

}  // namespace tb
