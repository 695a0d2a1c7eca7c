// OLS codec reference model
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace ols {

constexpr int kM = 16;
constexpr int kWordBits = 256;
constexpr int kRows = 128;
constexpr int kBaseRows = 32;
constexpr int kInlineBits = kRows - kBaseRows;
constexpr int kGroups = 8;
constexpr int kWords = 2;
constexpr int kLineBits = kWordBits * kWords;
constexpr int kSidebandBits = kBaseRows * kWords;

// Fixed-width bit vector, bit k in word k / 64
template <int N>
struct Bits {
  static constexpr int kWidth = N;
  static constexpr int kLimbs = (N + 63) / 64;
  std::array<uint64_t, kLimbs> w{};

  bool get(int k) const { return (w[k >> 6] >> (k & 63)) & 1u; }
  void set(int k, bool v) {
    const uint64_t bit = uint64_t{1} << (k & 63);
    w[k >> 6] = v ? (w[k >> 6] | bit) : (w[k >> 6] & ~bit);
  }
  void flip(int k) { w[k >> 6] ^= uint64_t{1} << (k & 63); }
  int popcount() const {
    int n = 0;
    for (uint64_t x : w) n += __builtin_popcountll(x);
    return n;
  }
  bool any() const {
    for (uint64_t x : w)
      if (x) return true;
    return false;
  }
  Bits& operator^=(const Bits& o) {
    for (int i = 0; i < kLimbs; i++) w[i] ^= o.w[i];
    return *this;
  }
  Bits operator^(const Bits& o) const {
    Bits r = *this;
    r ^= o;
    return r;
  }
  Bits operator&(const Bits& o) const {
    Bits r;
    for (int i = 0; i < kLimbs; i++) r.w[i] = w[i] & o.w[i];
    return r;
  }
  bool operator==(const Bits& o) const { return w == o.w; }
  bool operator!=(const Bits& o) const { return w != o.w; }

  // Copy M bits starting at lsb out of or into this vector
  template <int M>
  Bits<M> slice(int lsb) const {
    Bits<M> r;
    for (int k = 0; k < M; k++) r.set(k, get(lsb + k));
    return r;
  }
  template <int M>
  void place(int lsb, const Bits<M>& v) {
    for (int k = 0; k < M; k++) set(lsb + k, v.get(k));
  }

  // Hex, most significant digit first
  std::string hex() const {
    static const char* digits = "0123456789abcdef";
    std::string s;
    for (int k = ((N + 3) / 4) - 1; k >= 0; k--) {
      int d = 0;
      for (int b = 0; b < 4; b++)
        if (4 * k + b < N && get(4 * k + b)) d |= 1 << b;
      s.push_back(digits[d]);
    }
    return s;
  }
};

using Word256 = Bits<kWordBits>;
using Rows128 = Bits<kRows>;
using Slot96 = Bits<kInlineBits>;
using Data512 = Bits<kLineBits>;
using Sideband64 = Bits<kSidebandBits>;

enum class Mode { kData = 0, kCcol = 1, kRaw = 2 };

// One 64-byte column as it sits in the stack, with both inline slots
struct Stored {
  Data512 data;
  Sideband64 sideband;
  std::array<Slot96, kWords> slot;
  bool operator==(const Stored& o) const {
    return data == o.data && sideband == o.sideband && slot == o.slot;
  }
};

struct WordStatus {
  bool ue = false;
  bool ce = false;
  int data_fixed = 0;
  int check_fixed = 0;
  Rows128 syndrome;
  bool operator==(const WordStatus& o) const {
    return ue == o.ue && ce == o.ce && data_fixed == o.data_fixed &&
           check_fixed == o.check_fixed && syndrome == o.syndrome;
  }
};

struct Result {
  Data512 data;
  Sideband64 sideband;
  std::array<WordStatus, kWords> status;
};

// GF(16) under x^4 + x + 1
uint8_t gf_mul(uint8_t a, uint8_t b);
uint8_t gf_pow_x(int k);

// H-matrix: row r covers data bit 16 i + j
const Word256& h_row(int row);
bool h_bit(int row, int bit);
// Row of group g that covers data bit `bit`
int row_of(int group, int bit);

// Profile properties
Rows128 profile0_mask();
Rows128 profile7_mask();
int inline_count(const Rows128& mask);
int slot_class(const Rows128& mask);
int slot_class_bits(int slot_class);
int cover_count(const Rows128& mask, int bit);
int guaranteed_correction(const Rows128& mask);
// Row held in slot bit k, or -1 when k is not below the inline count
int slot_row(const Rows128& mask, int k);

// Word level
Rows128 check_bits(const Word256& data);
Word256 decode_word(const Word256& data, const Rows128& stored_checks,
                    const Rows128& mask, WordStatus& status);

// Stored check bits of word w of a data column: sideband rows and compacted slot
Rows128 gather_checks(const Stored& column, int word, const Rows128& mask);

// Column level, one function per codec mode
Stored encode_line(const Data512& data, const Rows128& mask,
                   const std::array<bool, kWords>& poison);
Result decode_line(const Stored& column, const Rows128& mask);
Stored encode_ccol(const Word256& payload, bool poison);
Result decode_ccol(const Stored& column);
Stored encode_raw(const Data512& data, const Sideband64& sideband);
Result decode_raw(const Stored& column);

// Dispatch on the codec mode the way the hardware does
Stored encode(Mode mode, const Data512& data, const Sideband64& sideband,
              const Rows128& mask, const std::array<bool, kWords>& poison);
Result decode(Mode mode, const Stored& column, const Rows128& mask);

}  // namespace ols
