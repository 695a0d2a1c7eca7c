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

}  // namespace tb
