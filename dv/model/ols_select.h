// OLS row selector
#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace lk {

// Bit r of a mask is bit r % 64 of element r / 64
using Mask128 = std::array<uint64_t, 2>;

struct ErasureRecord {
  uint32_t word;                // word offset in the region
  int count;                    // failing positions found, 1 to 7, saturating
  std::array<uint16_t, 4> pos;  // lowest min(count, 4) positions, ascending, 0 to 287
};

enum class SelectOutcome { Empty, Solved, Unprotectable, Overflowed, SolveFailed };

struct SelectResult {
  SelectOutcome outcome;
  Mask128 mask;                 // see select_rows for the mask of each outcome
  int folded;                   // words in F at the end
  std::vector<int> added_rows;  // in the order added, over all solves
};

struct ProfileChoice {
  int profile;
  bool install;  // the selected mask goes into `profile`
};

// Fixed profiles
Mask128 profile0_mask();
Mask128 profile7_mask();

// A record with more than 4 positions is judged on the 4 that it holds
bool word_passes(const ErasureRecord& rec, const Mask128& mask, int e);
int guaranteed_correction(const Mask128& mask);

// The returned mask is the start mask for Empty and Unprotectable, the mask that every folded word passes
// for Solved and Overflowed, and the mask reached when the solve stopped for SolveFailed.
SelectResult select_rows(const std::vector<ErasureRecord>& list, bool list_overflowed,
                         const Mask128& start, int e);

// The same with another fold-set limit than 16, so that a test can reach the overflow with a short list
SelectResult select_rows(const std::vector<ErasureRecord>& list, bool list_overflowed,
                         const Mask128& start, int e, int max_folded);

ProfileChoice choose_profile(const SelectResult& result, const std::array<Mask128, 8>& masks,
                             const std::array<bool, 8>& installed,
                             const std::vector<ErasureRecord>& list, int e);

// Mask helpers
bool mask_has(const Mask128& mask, int row);
void mask_set(Mask128& mask, int row);
int mask_rows(const Mask128& mask);
const char* outcome_name(SelectOutcome outcome);

// The rule on any code whose rows cover data bits, so that a small example can be checked by hand.
// Rows below base_rows are never added by a solve.
struct Code {
  int data_bits = 0;
  int rows = 0;
  int base_rows = 0;
  std::vector<std::vector<int>> rows_of_bit;
  std::vector<std::vector<int>> bits_of_row;
  std::vector<std::vector<bool>> covers;  // [row][bit]
};

Code make_code(int data_bits, int base_rows, const std::vector<std::vector<int>>& bits_of_row);
const Code& ols_code();

// Erasures of one word: data bits P(w) and the rows of the erased sideband check bits S(w)
struct WordErasures {
  std::vector<int> data;
  std::vector<int> check_rows;
};

WordErasures word_erasures(const ErasureRecord& rec);

// Whether `row`, which covers `bit`, is bad for it in the word
bool row_is_bad(const Code& code, const WordErasures& word, int row, int bit);

struct BitMargin {
  int cover;  // n(i)
  int good;   // g(w, i)
  int bad;    // b(w, i)
};

BitMargin bit_margin(const Code& code, const WordErasures& word, const Mask128& mask, int bit);
int enabled_check_erasures(const WordErasures& word, const Mask128& mask);
bool bit_deficient(const Code& code, const WordErasures& word, const Mask128& mask, int bit, int e);
bool word_passes(const Code& code, const WordErasures& word, const Mask128& mask, int e);

// One solve on the folded words from `mask`, which it extends. Returns true when every folded word passes.
bool solve(const Code& code, const std::vector<WordErasures>& folded, Mask128& mask, int e,
           std::vector<int>& added_rows);

}  // namespace lk
