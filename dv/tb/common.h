// Testbench common types
#pragma once

#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>
#include <vector>

namespace tb {

constexpr int64_t kNever = INT64_MIN / 4;
constexpr int64_t kOpen = INT64_MAX / 4;
constexpr int kLineBytes = 64;

// 512-bit line, byte k in bits 8k+7..8k
struct Line {
  uint64_t w[8] = {};

  uint8_t byte(int k) const { return static_cast<uint8_t>(w[k >> 3] >> (8 * (k & 7))); }
  void set_byte(int k, uint8_t v) {
    const int shift = 8 * (k & 7);
    w[k >> 3] = (w[k >> 3] & ~(uint64_t{0xff} << shift)) | (uint64_t{v} << shift);
  }
  bool bit(int k) const { return (w[k >> 6] >> (k & 63)) & 1u; }
  void flip(int k) { w[k >> 6] ^= uint64_t{1} << (k & 63); }
  bool operator==(const Line& o) const { return std::memcmp(w, o.w, sizeof(w)) == 0; }
  bool operator!=(const Line& o) const { return !(*this == o); }
  std::string hex() const {
    char buf[8 * 17 + 1];
    for (int k = 0; k < 8; k++) std::snprintf(buf + 16 * k, 17, "%016llx", (unsigned long long)w[7 - k]);
    return std::string(buf);
  }
};

inline uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

inline uint64_t hash_string(const std::string& s) {
  uint64_t h = 0xcbf29ce484222325ull;
  for (unsigned char c : s) h = (h ^ c) * 0x100000001b3ull;
  return mix64(h);
}

class Rng {
 public:
  explicit Rng(uint64_t seed = 1) : engine_(mix64(seed)) {}
  uint64_t next() { return engine_(); }
  // Uniform in [lo, hi]
  int64_t range(int64_t lo, int64_t hi) {
    if (hi <= lo) return lo;
    return lo + static_cast<int64_t>(engine_() % static_cast<uint64_t>(hi - lo + 1));
  }
  bool chance(double p) { return p > 0 && (p >= 1 || unit() < p); }
  double unit() { return (engine_() >> 11) * (1.0 / 9007199254740992.0); }
  void seed(uint64_t s) { engine_.seed(mix64(s)); }

 private:
  std::mt19937_64 engine_;
};

// Failure collector shared by every checker of one run
class Report {
 public:
  static Report& get() {
    static Report report;
    return report;
  }

  void fail(const char* format, ...) __attribute__((format(printf, 2, 3))) {
    char text[1024];
    std::va_list args;
    va_start(args, format);
    std::vsnprintf(text, sizeof(text), format, args);
    va_end(args);
    if (capture_) {
      captured_.push_back(text);
      return;
    }
    failures_++;
    if (failures_ <= kPrintLimit) {
      std::printf("FAIL: %s\n", text);
      std::fflush(stdout);
    } else if (failures_ == kPrintLimit + 1) {
      std::printf("FAIL: further failures not printed\n");
    }
  }

  // Self-tests collect failures instead of counting them
  void capture(bool on) {
    capture_ = on;
    captured_.clear();
  }
  const std::vector<std::string>& captured() const { return captured_; }

  void pass_check() { checks_++; }
  long failures() const { return failures_; }
  long checks() const { return checks_; }
  bool stop_requested() const { return failures_ >= (stop_at_first_ ? 1 : kStopLimit); }
  void stop_at_first(bool on) { stop_at_first_ = on; }
  void clear() { failures_ = checks_ = 0; }

 private:
  static constexpr long kPrintLimit = 20;
  static constexpr long kStopLimit = 50;
  long failures_ = 0;
  long checks_ = 0;
  bool capture_ = false;
  bool stop_at_first_ = false;
  std::vector<std::string> captured_;
};

#define TB_FAIL(...) ::tb::Report::get().fail(__VA_ARGS__)

}  // namespace tb
