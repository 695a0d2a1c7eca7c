// Bit-field access for Verilator ports
#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <vector>

#include "verilated.h"

// Struct layouts from lk_pkg, least significant field first
namespace layout {
constexpr unsigned kHostReqW = 44;
constexpr unsigned kReqAddr = 0;
constexpr unsigned kReqWdbIdx = 24;
constexpr unsigned kReqTag = 30;
constexpr unsigned kReqFull = 36;
constexpr unsigned kReqWrite = 37;
constexpr unsigned kReqPort = 38;
constexpr unsigned kReqPc = 41;

constexpr unsigned kDataW = 512;
constexpr unsigned kStrbW = 64;
constexpr unsigned kWdataW = kDataW + kStrbW;

constexpr unsigned kRspW = 523;
constexpr unsigned kRspResp = 512;
constexpr unsigned kRspTag = 514;
constexpr unsigned kRspPort = 520;
}  // namespace layout

// A 512-bit line as 16 words
struct Line {
  uint32_t w[16] = {};
  bool operator==(const Line& other) const {
    for (int i = 0; i < 16; i++)
      if (w[i] != other.w[i]) return false;
    return true;
  }
  bool operator!=(const Line& other) const { return !(*this == other); }
  uint8_t byte(unsigned i) const { return (w[i / 4] >> (8 * (i % 4))) & 0xff; }
  void set_byte(unsigned i, uint8_t v) {
    w[i / 4] = (w[i / 4] & ~(0xffu << (8 * (i % 4)))) | (uint32_t(v) << (8 * (i % 4)));
  }
};

inline uint64_t get_bits(const uint32_t* words, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((words[bit / 32] >> (bit % 32)) & 1u) value |= uint64_t(1) << i;
  }
  return value;
}

inline void set_bits(uint32_t* words, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u)
      words[bit / 32] |= mask;
    else
      words[bit / 32] &= ~mask;
  }
}

inline uint64_t get_bits(uint64_t word, unsigned lsb, unsigned width) {
  uint64_t mask = (width >= 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (word >> lsb) & mask;
}

inline uint64_t set_bits(uint64_t word, unsigned lsb, unsigned width, uint64_t value) {
  uint64_t mask = (width >= 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1);
  return (word & ~(mask << lsb)) | ((value & mask) << lsb);
}

// Copy a 512-bit line in or out at any bit offset
inline Line get_line(const uint32_t* words, unsigned lsb) {
  Line line;
  if (lsb % 32 == 0) {
    for (int i = 0; i < 16; i++) line.w[i] = words[lsb / 32 + i];
  } else {
    for (int i = 0; i < 16; i++) line.w[i] = uint32_t(get_bits(words, lsb + 32 * i, 32));
  }
  return line;
}

inline void set_line(uint32_t* words, unsigned lsb, const Line& line) {
  if (lsb % 32 == 0) {
    for (int i = 0; i < 16; i++) words[lsb / 32 + i] = line.w[i];
  } else {
    for (int i = 0; i < 16; i++) set_bits(words, lsb + 32 * i, 32, line.w[i]);
  }
}

// Deterministic generator for test stimulus
class Rng {
 public:
  explicit Rng(uint64_t seed) : state_(seed * 0x9e3779b97f4a7c15ull + 1) {}
  uint64_t next() {
    state_ ^= state_ << 13;
    state_ ^= state_ >> 7;
    state_ ^= state_ << 17;
    return state_;
  }
  uint32_t below(uint32_t bound) { return bound ? uint32_t(next() % bound) : 0; }
  bool chance(uint32_t percent) { return below(100) < percent; }
  Line line() {
    Line l;
    for (auto& word : l.w) word = uint32_t(next());
    return l;
  }

 private:
  uint64_t state_;
};

// Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
inline bool stop_on_fail() {
  static const bool stop = [] {
    const char* value = std::getenv("LK_STOP_ON_FAIL");
    return value != nullptr && std::strcmp(value, "1") == 0;
  }();
  return stop;
}

inline void stop_here() {
  if (!stop_on_fail()) return;
  std::printf("front: stopped at the first failure\n");
  std::fflush(stdout);
  std::exit(1);
}

// Count assertion failures as test errors instead of stopping, so the summary is printed, except in a run
// that stops at the first failure
inline void keep_running_on_assertions() {
  Verilated::threadContextp()->fatalOnError(stop_on_fail());
  Verilated::threadContextp()->errorLimit(stop_on_fail() ? 1 : 1000000);
}

inline bool assertion_fired() {
  VerilatedContext* context = Verilated::threadContextp();
  if (!context->gotError()) return false;
  context->gotError(false);
  return true;
}

// Stimulus seed: fixed by default, +seed=N to explore
inline uint64_t test_seed(uint64_t fixed) {
  const char* match = Verilated::commandArgsPlusMatch("seed=");
  if (match && *match) return std::strtoull(match + 6, nullptr, 10);
  return fixed;
}
