// Streaming bandwidth tests
#include <algorithm>
#include <cstdio>
#include <memory>
#include <vector>

#include "tests.h"

namespace tb {

namespace {

constexpr double kStreamTarget = 0.85;
constexpr int64_t kStreamWarmup = 1500;
constexpr int64_t kStreamWindow = 12000;
constexpr int kSweepDraws = 16;

// Stream single-line reads from each port's base line and judge the worst PC
PerfWindow stream_from(Env& env, const std::vector<uint64_t>& bases) {
  for (int p = 0; p < kPorts; p++)
    std::printf("perf: port %d streams from line 0x%07llx (address 0x%09llx)\n", p, (unsigned long long)bases[p],
                (unsigned long long)(bases[p] * kLineBytes));

  auto lines = std::make_shared<std::vector<uint64_t>>(bases);
  const PerfWindow result = perf_measure(
      env, [lines](int port, int64_t n) { return ((*lines)[port] + uint64_t(n)) * kLineBytes; },
      "streaming 64-byte reads", kStreamTarget, kStreamWarmup, kStreamWindow);

  // Fail a window without refresh, because the figure is only defined with refresh running
  for (int pc = 0; pc < kPcs; pc++) {
    std::printf("perf: PC %d issued %d refresh commands in the window\n", pc, result.refreshes[pc]);
    if (result.refreshes[pc] > 0) Report::get().pass_check();
    else TB_FAIL("PC %d issued no refresh command in the measurement window", pc);
  }
  return result;
}

double worst_of(const PerfWindow& window) { return *std::min_element(window.use.begin(), window.use.end()); }

double mean_of(const PerfWindow& window) {
  double sum = 0;
  for (double use : window.use) sum += use;
  return sum / double(window.use.size());
}

}  // namespace

TB_TEST(perf_stream_bases, kFullOnly, 60000,
        "column-slot use on streaming 64-byte reads from eight fixed base lines, 64 reads outstanding per port, "
        "refresh running, worst PC at least 85%") {
  const std::vector<uint64_t> bases = {0x22C61E7, 0x2EDF0C, 0x1623BB7, 0x32A180D,
                                       0x9AE15A,  0x1452314, 0xD78FB2, 0x747F49};
  perf_start(env);
  stream_from(env, std::vector<uint64_t>(bases.begin(), bases.begin() + kPorts));
}

TB_TEST(perf_stream_sweep, kFullOnly, 400000,
        "column-slot use on streaming 64-byte reads over 16 draws of the base lines, each draw measured in turn, "
        "worst PC of every draw at least 85%") {
  // Draw bases in the lower half of the capacity, so no stream reaches the top
  Rng draws(hash_string("perf_stream_sweep") ^ env.seed());
  const uint64_t lines = env.map().capacity() / kLineBytes;
  perf_start(env);

  std::vector<PerfWindow> results;
  for (int draw = 0; draw < kSweepDraws; draw++) {
    std::printf("perf: draw %d of %d\n", draw + 1, kSweepDraws);
    std::vector<uint64_t> bases;
    for (int p = 0; p < kPorts; p++) bases.push_back(uint64_t(draws.range(0, int64_t(lines / 2) - 1)));
    results.push_back(stream_from(env, bases));
    std::printf("sweep: draw %d worst %.1f%%, mean %.1f%%\n", draw + 1, 100 * worst_of(results.back()),
                100 * mean_of(results.back()));
  }

  // Summarize every draw
  int below = 0;
  int worst_draw = 0;
  for (int draw = 0; draw < kSweepDraws; draw++) {
    if (worst_of(results[draw]) < kStreamTarget) below++;
    if (worst_of(results[draw]) < worst_of(results[worst_draw])) worst_draw = draw;
  }
  std::printf("sweep: %d of %d draws below %.0f%%, worst draw %d at %.1f%% (mean %.1f%%)\n", below, kSweepDraws,
              100 * kStreamTarget, worst_draw + 1, 100 * worst_of(results[worst_draw]),
              100 * mean_of(results[worst_draw]));
}

}  // namespace tb
