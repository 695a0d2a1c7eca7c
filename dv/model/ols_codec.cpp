// OLS codec reference model
#include "ols_codec.h"

namespace ols {

namespace {

constexpr uint8_t kPoly = 0x13;  // x^4 + x + 1

struct Tables {
  std::array<Word256, kRows> rows;
  std::array<std::array<uint8_t, kGroups>, kWordBits> row_of;

  Tables() {
    for (int bit = 0; bit < kWordBits; bit++) {
      const uint8_t i = bit >> 4;
      const uint8_t j = bit & 15;
      for (int group = 0; group < kGroups; group++) {
        uint8_t s;
        if (group == 0)
          s = i;
        else if (group == 1)
          s = j;
        else
          s = gf_mul(gf_pow_x(group - 2), i) ^ j;
        const int row = kM * group + s;
        row_of[bit][group] = row;
        rows[row].set(bit, true);
      }
    }
  }
};

const Tables& tables() {
  static const Tables t;
  return t;
}

bool parity(const Word256& a, const Word256& b) {
  uint64_t x = 0;
  for (int i = 0; i < Word256::kLimbs; i++) x ^= a.w[i] & b.w[i];
  return __builtin_parityll(x);
}

}  // namespace

uint8_t gf_mul(uint8_t a, uint8_t b) {
  unsigned product = 0;
  for (int k = 0; k < 4; k++)
    if ((b >> k) & 1) product ^= unsigned{a} << k;
  for (int k = 6; k >= 4; k--)
    if ((product >> k) & 1) product ^= unsigned{kPoly} << (k - 4);
  return product & 15;
}

uint8_t gf_pow_x(int k) {
  uint8_t value = 1;
  for (int n = 0; n < k; n++) value = gf_mul(value, 2);
  return value;
}

const Word256& h_row(int row) { return tables().rows[row]; }

bool h_bit(int row, int bit) { return tables().rows[row].get(bit); }

int row_of(int group, int bit) { return tables().row_of[bit][group]; }

Rows128 profile0_mask() {
  Rows128 mask;
  for (int r = 0; r < kBaseRows; r++) mask.set(r, true);
  return mask;
}

Rows128 profile7_mask() {
  Rows128 mask;
  for (int r = 0; r < kRows; r++) mask.set(r, true);
  return mask;
}

int inline_count(const Rows128& mask) {
  int count = 0;
  for (int r = kBaseRows; r < kRows; r++) count += mask.get(r);
  return count;
}

int slot_class(const Rows128& mask) {
  const int count = inline_count(mask);
  if (count == 0) return 0;
  if (count <= 32) return 1;
  if (count <= 64) return 2;
  return 3;
}

int slot_class_bits(int slot_class) { return 32 * slot_class; }

int cover_count(const Rows128& mask, int bit) {
  int n = 0;
  for (int group = 0; group < kGroups; group++)
    n += mask.get(row_of(group, bit));
  return n;
}

int guaranteed_correction(const Rows128& mask) {
  int min_n = kGroups;
  for (int bit = 0; bit < kWordBits; bit++) {
    const int n = cover_count(mask, bit);
    if (n < min_n) min_n = n;
  }
  return min_n / 2;
}

int slot_row(const Rows128& mask, int k) {
  int seen = 0;
  for (int r = kBaseRows; r < kRows; r++) {
    if (!mask.get(r)) continue;
    if (seen == k) return r;
    seen++;
  }
  return -1;
}

Rows128 check_bits(const Word256& data) {
  Rows128 checks;
  for (int r = 0; r < kRows; r++) checks.set(r, parity(data, h_row(r)));
  return checks;
}

Word256 decode_word(const Word256& data, const Rows128& stored_checks,
                    const Rows128& mask, WordStatus& status) {
  const Tables& t = tables();

  // Syndrome of enabled rows
  Rows128 syndrome;
  for (int r = 0; r < kRows; r++)
    if (mask.get(r))
      syndrome.set(r, stored_checks.get(r) ^ parity(data, t.rows[r]));

  // Vote per data bit
  Word256 flips;
  for (int bit = 0; bit < kWordBits; bit++) {
    int n = 0;
    int votes = 0;
    for (int group = 0; group < kGroups; group++) {
      const int row = t.row_of[bit][group];
      if (!mask.get(row)) continue;
      n++;
      votes += syndrome.get(row);
    }
    if (n > 0 && votes >= n / 2 + 1) flips.set(bit, true);
  }

  // Residual over enabled rows
  Rows128 residual = syndrome;
  for (int r = 0; r < kRows; r++)
    if (mask.get(r) && parity(flips, t.rows[r])) residual.flip(r);

  const int weight = residual.popcount();
  const int data_fixed = flips.popcount();
  status.syndrome = syndrome;
  status.data_fixed = data_fixed;
  status.check_fixed = weight;
  status.ue = weight > guaranteed_correction(mask);
  status.ce = !status.ue && (data_fixed > 0 || weight > 0);
  return data ^ flips;
}

Rows128 gather_checks(const Stored& column, int word, const Rows128& mask) {
  Rows128 checks;
  for (int r = 0; r < kBaseRows; r++)
    checks.set(r, column.sideband.get(kBaseRows * word + r));
  int k = 0;
  for (int r = kBaseRows; r < kRows; r++) {
    if (!mask.get(r)) continue;
    checks.set(r, column.slot[word].get(k));
    k++;
  }
  return checks;
}

Stored encode_line(const Data512& data, const Rows128& mask,
                   const std::array<bool, kWords>& poison) {
  Stored column;
  column.data = data;
  for (int word = 0; word < kWords; word++) {
    Rows128 checks = check_bits(data.slice<kWordBits>(kWordBits * word));
    if (poison[word]) checks ^= profile7_mask();

    // Sideband rows, whatever the mask
    for (int r = 0; r < kBaseRows; r++)
      column.sideband.set(kBaseRows * word + r, checks.get(r));

    // Compact enabled rows above the base into the slot
    int k = 0;
    for (int r = kBaseRows; r < kRows; r++) {
      if (!mask.get(r)) continue;
      column.slot[word].set(k, checks.get(r));
      k++;
    }
  }
  return column;
}

Result decode_line(const Stored& column, const Rows128& mask) {
  Result result;
  result.sideband = column.sideband;
  for (int word = 0; word < kWords; word++) {
    const Word256 data = column.data.slice<kWordBits>(kWordBits * word);
    const Word256 fixed = decode_word(data, gather_checks(column, word, mask),
                                      mask, result.status[word]);
    result.data.place(kWordBits * word, fixed);
  }
  return result;
}

Stored encode_ccol(const Word256& payload, bool poison) {
  Stored column;
  Rows128 checks = check_bits(payload);
  if (poison) checks ^= profile7_mask();
  column.data.place(0, payload);
  for (int r = 0; r < kBaseRows; r++) column.sideband.set(r, checks.get(r));
  for (int r = kBaseRows; r < kRows; r++)
    column.data.set(kWordBits - kBaseRows + r, checks.get(r));
  return column;
}

Result decode_ccol(const Stored& column) {
  Result result;
  result.sideband = column.sideband;
  Rows128 checks;
  for (int r = 0; r < kBaseRows; r++) checks.set(r, column.sideband.get(r));
  for (int r = kBaseRows; r < kRows; r++)
    checks.set(r, column.data.get(kWordBits - kBaseRows + r));
  const Word256 payload = column.data.slice<kWordBits>(0);
  const Word256 fixed =
      decode_word(payload, checks, profile7_mask(), result.status[0]);
  result.data.place(0, fixed);
  return result;
}

Stored encode_raw(const Data512& data, const Sideband64& sideband) {
  Stored column;
  column.data = data;
  column.sideband = sideband;
  return column;
}

Result decode_raw(const Stored& column) {
  Result result;
  result.data = column.data;
  result.sideband = column.sideband;
  return result;
}

Stored encode(Mode mode, const Data512& data, const Sideband64& sideband,
              const Rows128& mask, const std::array<bool, kWords>& poison) {
  switch (mode) {
    case Mode::kData:
      return encode_line(data, mask, poison);
    case Mode::kCcol:
      return encode_ccol(data.slice<kWordBits>(0), poison[0]);
    default:
      return encode_raw(data, sideband);
  }
}

Result decode(Mode mode, const Stored& column, const Rows128& mask) {
  switch (mode) {
    case Mode::kData:
      return decode_line(column, mask);
    case Mode::kCcol:
      return decode_ccol(column);
    default:
      return decode_raw(column);
  }
}

}  // namespace ols
