// Top-level testbench entry
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "../coverage/coverage.h"
#include "fcov.h"
#include "tests.h"

using namespace tb;

namespace {

int this_build() { return kPorts == 8 && kPcs == 8 ? kFullOnly : kReducedOnly; }

void usage() {
  std::printf("usage: tb --test NAME [--seed N] [--watchdog CYCLES] [--trace FROM TO] [--stop-on-fail] "
              "[+verilator+...]\n"
              "       tb --list\n");
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  int64_t watchdog = -1;
  int64_t trace_from = 0;
  int64_t trace_to = 0;
  const char* stop_env = std::getenv("LK_STOP_ON_FAIL");
  bool stop_on_fail = stop_env && !std::strcmp(stop_env, "1");
  for (int k = 1; k < argc; k++) {
    if (!std::strcmp(argv[k], "--list")) {
      for (const TestInfo& t : registry())
        if (t.builds & this_build()) std::printf("%-18s %s\n", t.name, t.what);
      return 0;
    }
    if (!std::strcmp(argv[k], "--test") && k + 1 < argc) name = argv[++k];
    else if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seed = std::strtoull(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--watchdog") && k + 1 < argc) watchdog = std::strtoll(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--stop-on-fail")) stop_on_fail = true;
    else if (!std::strcmp(argv[k], "--trace") && k + 2 < argc) {
      trace_from = std::strtoll(argv[++k], nullptr, 0);
      trace_to = std::strtoll(argv[++k], nullptr, 0);
    }
  }

  const TestInfo* test = nullptr;
  for (const TestInfo& t : registry())
    if (name == t.name) test = &t;
  if (!test) {
    usage();
    std::printf("FAIL: no test named '%s'\n0 passed, 1 failed\n", name.c_str());
    return 1;
  }
  if (!(test->builds & this_build())) {
    std::printf("FAIL: test %s does not run on the %dx%d build\n0 passed, 1 failed\n", name.c_str(), kPorts, kPcs);
    return 1;
  }

  // End the run at the first failed check, for the mutant runner
  if (stop_on_fail) {
    Report::get().stop_at_first(true);
    std::printf("env: the run stops at the first failure\n");
  }

  Env env(test->name, seed, watchdog >= 0 ? watchdog : test->watchdog, argc, argv);
  env.trace(trace_from, trace_to);
  std::printf("test %s: %s\n", test->name, test->what);
  std::fflush(stdout);
  try {
    test->body(env);
  } catch (const StopTest& stop) {
    std::printf("test %s stopped at cycle %lld: %s\n", test->name, (long long)env.cycle(), stop.reason.c_str());
  }

  // Count the fills that failed twice, from the stack models
  for (int pc = 0; pc < kPcs; pc++) Fcov::get().hit("ccol.fill_poisoned", env.pc(pc).ccol_failed_fills());

  const int status = env.finish(test->name);
  lk::write_coverage("tb-" + std::string(test->name) + "-s" + std::to_string(seed));
  return status;
}
