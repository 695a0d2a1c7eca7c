// OLS row selector
#include "ols_select.h"

#include <stdexcept>
#include <string>

#include "ols_codec.h"

namespace lk {

namespace {

constexpr int kFullT = 4;
constexpr int kMaxFolded = 16;
constexpr int kRecordPositions = 4;
constexpr int kMaxCount = 7;
constexpr int kStoredBits = ols::kWordBits + ols::kBaseRows;

Code build_ols_code() {
  std::vector<std::vector<int>> bits_of_row(ols::kRows);
  for (int row = 0; row < ols::kRows; row++)
    for (int bit = 0; bit < ols::kWordBits; bit++)
      if (ols::h_bit(row, bit)) bits_of_row[row].push_back(bit);
  return make_code(ols::kWordBits, ols::kBaseRows, bits_of_row);
}

void check_e(int e) {
  if (e < 0) throw std::invalid_argument("row selection: e must not be negative");
}

void check_record(const ErasureRecord& rec) {
  if (rec.count < 1 || rec.count > kMaxCount)
    throw std::invalid_argument("row selection: record count " + std::to_string(rec.count) +
                                " outside 1 to 7");
  const int known = rec.count < kRecordPositions ? rec.count : kRecordPositions;
  for (int k = 0; k < known; k++) {
    if (rec.pos[k] >= kStoredBits)
      throw std::invalid_argument("row selection: position " + std::to_string(rec.pos[k]) +
                                  " outside 0 to 287");
    if (k > 0 && rec.pos[k] <= rec.pos[k - 1])
      throw std::invalid_argument("row selection: positions of word " + std::to_string(rec.word) +
                                  " not ascending");
  }
}

}  // namespace

bool mask_has(const Mask128& mask, int row) { return (mask[row >> 6] >> (row & 63)) & 1u; }

void mask_set(Mask128& mask, int row) { mask[row >> 6] |= uint64_t{1} << (row & 63); }

int mask_rows(const Mask128& mask) {
  return __builtin_popcountll(mask[0]) + __builtin_popcountll(mask[1]);
}

const char* outcome_name(SelectOutcome outcome) {
  switch (outcome) {
    case SelectOutcome::Empty:
      return "empty";
    case SelectOutcome::Solved:
      return "solved";
    case SelectOutcome::Unprotectable:
      return "unprotectable";
    case SelectOutcome::Overflowed:
      return "overflowed";
    case SelectOutcome::SolveFailed:
      return "solve failed";
  }
  return "?";
}

Mask128 profile0_mask() { return {0xffffffffull, 0}; }

Mask128 profile7_mask() { return {~0ull, ~0ull}; }

Code make_code(int data_bits, int base_rows, const std::vector<std::vector<int>>& bits_of_row) {
  Code code;
  code.data_bits = data_bits;
  code.rows = int(bits_of_row.size());
  code.base_rows = base_rows;
  code.bits_of_row = bits_of_row;
  code.rows_of_bit.assign(data_bits, {});
  code.covers.assign(code.rows, std::vector<bool>(data_bits, false));
  for (int row = 0; row < code.rows; row++)
    for (int bit : bits_of_row[row]) {
      code.rows_of_bit[bit].push_back(row);
      code.covers[row][bit] = true;
    }
  return code;
}

const Code& ols_code() {
  static const Code code = build_ols_code();
  return code;
}

WordErasures word_erasures(const ErasureRecord& rec) {
  check_record(rec);
  WordErasures word;
  const int known = rec.count < kRecordPositions ? rec.count : kRecordPositions;
  for (int k = 0; k < known; k++) {
    if (rec.pos[k] < ols::kWordBits)
      word.data.push_back(rec.pos[k]);
    else
      word.check_rows.push_back(rec.pos[k] - ols::kWordBits);
  }
  return word;
}

bool row_is_bad(const Code& code, const WordErasures& word, int row, int bit) {
  for (int erased : word.data)
    if (erased != bit && code.covers[row][erased]) return true;
  for (int erased_row : word.check_rows)
    if (erased_row == row && row < code.base_rows) return true;
  return false;
}

BitMargin bit_margin(const Code& code, const WordErasures& word, const Mask128& mask, int bit) {
  BitMargin margin{0, 0, 0};
  for (int row : code.rows_of_bit[bit]) {
    if (!mask_has(mask, row)) continue;
    margin.cover++;
    if (row_is_bad(code, word, row, bit))
      margin.bad++;
    else
      margin.good++;
  }
  return margin;
}

int enabled_check_erasures(const WordErasures& word, const Mask128& mask) {
  int count = 0;
  for (int row : word.check_rows) count += mask_has(mask, row);
  return count;
}

bool bit_deficient(const Code& code, const WordErasures& word, const Mask128& mask, int bit, int e) {
  const BitMargin margin = bit_margin(code, word, mask, bit);
  const int erased_checks = enabled_check_erasures(word, mask);
  return margin.good - margin.bad < 2 * (e + 1) || margin.cover < 2 * (erased_checks + e);
}

bool word_passes(const Code& code, const WordErasures& word, const Mask128& mask, int e) {
  for (int bit = 0; bit < code.data_bits; bit++)
    if (bit_deficient(code, word, mask, bit, e)) return false;
  return true;
}

bool word_passes(const ErasureRecord& rec, const Mask128& mask, int e) {
  check_e(e);
  return word_passes(ols_code(), word_erasures(rec), mask, e);
}

int guaranteed_correction(const Mask128& mask) {
  const Code& code = ols_code();
  int min_cover = ols::kGroups;
  for (int bit = 0; bit < code.data_bits; bit++) {
    int cover = 0;
    for (int row : code.rows_of_bit[bit]) cover += mask_has(mask, row);
    if (cover < min_cover) min_cover = cover;
  }
  return min_cover / 2;
}

bool solve(const Code& code, const std::vector<WordErasures>& folded, Mask128& mask, int e,
           std::vector<int>& added_rows) {
  std::vector<std::vector<bool>> deficient(folded.size(), std::vector<bool>(code.data_bits));
  for (;;) {
    // Find deficient bits of every folded word
    bool any = false;
    for (size_t w = 0; w < folded.size(); w++)
      for (int bit = 0; bit < code.data_bits; bit++) {
        deficient[w][bit] = bit_deficient(code, folded[w], mask, bit, e);
        any = any || deficient[w][bit];
      }
    if (!any) return true;

    // Score the rows not yet in the mask
    int best_row = -1;
    int best_score = 0;
    for (int row = code.base_rows; row < code.rows; row++) {
      if (mask_has(mask, row)) continue;
      int score = 0;
      for (size_t w = 0; w < folded.size(); w++)
        for (int bit : code.bits_of_row[row])
          if (deficient[w][bit]) score += row_is_bad(code, folded[w], row, bit) ? -1 : 1;
      if (score > best_score) {
        best_score = score;
        best_row = row;
      }
    }
    if (best_row < 0) return false;

    mask_set(mask, best_row);
    added_rows.push_back(best_row);
  }
}

SelectResult select_rows(const std::vector<ErasureRecord>& list, bool list_overflowed,
                         const Mask128& start, int e) {
  return select_rows(list, list_overflowed, start, e, kMaxFolded);
}

SelectResult select_rows(const std::vector<ErasureRecord>& list, bool list_overflowed,
                         const Mask128& start, int e, int max_folded) {
  check_e(e);
  if (max_folded < 1) throw std::invalid_argument("row selection: fold-set limit below 1");
  const Code& code = ols_code();
  SelectResult result{SelectOutcome::Empty, start, 0, {}};
  if (list.empty()) return result;

  // Reject what no mask can protect. An overflowed list is unprotectable, and Overflowed is left to the
  // fold set.
  std::vector<WordErasures> words;
  words.reserve(list.size());
  bool unprotectable = list_overflowed;
  for (const ErasureRecord& rec : list) {
    words.push_back(word_erasures(rec));
    if (rec.count > kFullT - e) unprotectable = true;
  }
  if (unprotectable) {
    result.outcome = SelectOutcome::Unprotectable;
    return result;
  }

  // Fold the word with the most erasures first
  size_t first = 0;
  for (size_t k = 1; k < list.size(); k++)
    if (list[k].count > list[first].count) first = k;
  std::vector<WordErasures> folded{words[first]};

  for (;;) {
    result.folded = int(folded.size());
    if (!solve(code, folded, result.mask, e, result.added_rows)) {
      result.outcome = SelectOutcome::SolveFailed;
      return result;
    }

    // Fold the first listed word that fails
    size_t failing = words.size();
    for (size_t k = 0; k < words.size() && failing == words.size(); k++)
      if (!word_passes(code, words[k], result.mask, e)) failing = k;
    if (failing == words.size()) {
      result.outcome = SelectOutcome::Solved;
      return result;
    }
    if (int(folded.size()) >= max_folded) {
      result.outcome = SelectOutcome::Overflowed;
      return result;
    }
    folded.push_back(words[failing]);
  }
}

ProfileChoice choose_profile(const SelectResult& result, const std::array<Mask128, 8>& masks,
                             const std::array<bool, 8>& installed,
                             const std::vector<ErasureRecord>& list, int e) {
  if (result.outcome == SelectOutcome::Empty) return {0, false};
  if (result.outcome != SelectOutcome::Solved) return {7, false};

  // Take the smallest installed profile below 7 that passes the whole list
  int best = -1;
  for (int profile = 0; profile < 7; profile++) {
    if (!installed[profile]) continue;
    bool passes = true;
    for (const ErasureRecord& rec : list)
      if (!word_passes(rec, masks[profile], e)) {
        passes = false;
        break;
      }
    if (passes && (best < 0 || mask_rows(masks[profile]) < mask_rows(masks[best]))) best = profile;
  }
  if (best >= 0) return {best, false};

  // Otherwise install the selected mask in the lowest free profile
  for (int profile = 1; profile <= 6; profile++)
    if (!installed[profile]) return {profile, true};
  return {7, false};
}

}  // namespace lk
