// Random-stimulus run of a formal harness
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>

#include "Vharness.h"
#include "verilated.h"

namespace {

constexpr int kResetCycles = 3;
constexpr int kPhaseCycles = 500;
constexpr int kReachBits = 32;

uint64_t rng_state = 0x9e3779b97f4a7c15ull;

uint64_t next_random() {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

// Each stimulus bit is set with its own probability, drawn again for every phase, so that a harness
// sees long stretches of mostly-push or mostly-free traffic as well as even mixes.
constexpr int kMaxStimBits = 1024;
const uint32_t kLevels[] = {3, 16, 32, 48, 61};
uint32_t bit_level[kMaxStimBits];

void draw_levels() {
  for (uint32_t& level : bit_level) level = kLevels[next_random() % 5];
}

uint32_t random_word(int first_bit) {
  uint32_t word = 0;
  for (int bit = 0; bit < 32; bit++) {
    if ((next_random() & 63) < bit_level[(first_bit + bit) % kMaxStimBits]) word |= 1u << bit;
  }
  return word;
}

void fill(IData& stim) { stim = random_word(0); }
void fill(QData& stim) { stim = QData(random_word(0)) | (QData(random_word(32)) << 32); }
template <std::size_t N>
void fill(VlWide<N>& stim) {
  for (std::size_t word = 0; word < N; word++) stim[word] = random_word(int(32 * word));
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  long cycles = 20000;
  for (int arg = 1; arg < argc; arg++) {
    if (!std::strncmp(argv[arg], "--cycles=", 9)) cycles = std::atol(argv[arg] + 9);
    if (!std::strncmp(argv[arg], "--seed=", 7)) rng_state ^= std::strtoull(argv[arg] + 7, nullptr, 0) * 0x2545f4914f6cdd1dull;
  }

  std::unique_ptr<Vharness> dut(new Vharness);
  long reached[kReachBits] = {};

  // Reset, then random stimulus on every cycle
  dut->clk_i = 0;
  dut->rst_ni = 0;
  draw_levels();
  fill(dut->stim_i);
  dut->eval();
  for (long cycle = 0; cycle < cycles + kResetCycles; cycle++) {
    if (cycle == kResetCycles) dut->rst_ni = 1;
    if (cycle % kPhaseCycles == 0) draw_levels();
    fill(dut->stim_i);
    dut->eval();
    if (cycle >= kResetCycles) {
      uint64_t reach = uint64_t(dut->reach_o);
      for (int bit = 0; bit < kReachBits; bit++) {
        if ((reach >> bit) & 1) reached[bit]++;
      }
    }
    dut->clk_i = 1;
    dut->eval();
    dut->clk_i = 0;
    dut->eval();
    if (Verilated::gotFinish()) {
      std::printf("FAIL: simulation stopped at cycle %ld\n", cycle);
      return 1;
    }
    if ((cycle + 1) % 10000 == 0) std::printf("  %ld cycles\n", cycle + 1);
  }
  dut->final();

  // Every corner that the harness names must have been reached; unused bits of reach_o are tied high
  int missed = 0;
  int named = 0;
  for (int bit = 0; bit < kReachBits; bit++) {
    if (reached[bit] == cycles) continue;
    named++;
    if (reached[bit] == 0) {
      std::printf("  corner %d never reached\n", bit);
      missed++;
    } else {
      std::printf("  corner %d reached in %ld cycles\n", bit, reached[bit]);
    }
  }
  std::printf("%s: %ld cycles, %d of %d corners missed\n", missed ? "FAIL" : "PASS", cycles, missed, named);
  return missed ? 1 : 0;
}
