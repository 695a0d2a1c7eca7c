// Row selector self-test
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "defect_map.h"
#include "ols_codec.h"
#include "ols_select.h"

using namespace lk;

namespace {

using Rng = std::mt19937_64;

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const std::string& detail = "") {
  std::printf("  %s: %s%s%s\n", ok ? "pass" : "FAIL", name.c_str(), detail.empty() ? "" : ", ",
              detail.c_str());
  (ok ? passed : failed)++;
}

ErasureRecord record(uint32_t word, std::vector<int> positions) {
  ErasureRecord rec{word, int(positions.size()), {0, 0, 0, 0}};
  std::sort(positions.begin(), positions.end());
  for (size_t k = 0; k < positions.size() && k < 4; k++) rec.pos[k] = uint16_t(positions[k]);
  return rec;
}

Mask128 rows_below(int end) {
  Mask128 mask{0, 0};
  for (int row = 0; row < end; row++) mask_set(mask, row);
  return mask;
}

ols::Rows128 to_rows(const Mask128& mask) {
  ols::Rows128 rows;
  rows.w = mask;
  return rows;
}

std::string row_list(const std::vector<int>& rows) {
  std::string text;
  for (size_t k = 0; k < rows.size(); k++) text += (k ? " " : "") + std::to_string(rows[k]);
  return text;
}

std::string hex(const Mask128& mask) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", (unsigned long long)mask[1], (unsigned long long)mask[0]);
  return text;
}

// Soundness by decoding
//
// An error position is a data bit (0 to 255) or 256 + r for the check bit of row r.
class Decoder {
 public:
  explicit Decoder(uint64_t seed) : rng_(seed) {}

  // Decode a random codeword with the given error positions flipped
  bool reads_back(const std::vector<int>& errors, const Mask128& mask) {
    ols::Word256 data;
    for (auto& limb : data.w) limb = rng_();
    ols::Rows128 checks = ols::check_bits(data);
    ols::Word256 stored = data;
    for (int position : errors) {
      if (position < ols::kWordBits)
        stored.flip(position);
      else
        checks.flip(position - ols::kWordBits);
    }
    ols::WordStatus status;
    const ols::Word256 read = ols::decode_word(stored, checks, to_rows(mask), status);
    decodes_++;
    return read == data && !status.ue;
  }

  // Positions that a random error can hit: data bits and enabled check bits, not the erasures
  static std::vector<int> free_positions(const ErasureRecord& rec, const Mask128& mask) {
    std::set<int> erased;
    for (int k = 0; k < std::min(rec.count, 4); k++) erased.insert(rec.pos[k]);
    std::vector<int> positions;
    for (int bit = 0; bit < ols::kWordBits; bit++)
      if (!erased.count(bit)) positions.push_back(bit);
    for (int row = 0; row < ols::kRows; row++)
      if (mask_has(mask, row) && !erased.count(ols::kWordBits + row)) positions.push_back(ols::kWordBits + row);
    return positions;
  }

  static std::vector<int> erased_positions(const ErasureRecord& rec) {
    std::vector<int> positions;
    for (int k = 0; k < std::min(rec.count, 4); k++) positions.push_back(rec.pos[k]);
    return positions;
  }

  // Every subset of the erasures wrong, alone and, when e is 1, with each single random error
  bool exhaustive(const ErasureRecord& rec, const Mask128& mask, int e, std::string& failure) {
    const std::vector<int> erased = erased_positions(rec);
    const std::vector<int> extra = free_positions(rec, mask);
    for (unsigned subset = 0; subset < (1u << erased.size()); subset++) {
      std::vector<int> errors;
      for (size_t k = 0; k < erased.size(); k++)
        if ((subset >> k) & 1) errors.push_back(erased[k]);
      if (!reads_back(errors, mask)) {
        failure = describe(rec, errors);
        return false;
      }
      if (e == 0) continue;
      errors.push_back(0);
      for (int position : extra) {
        errors.back() = position;
        if (!reads_back(errors, mask)) {
          failure = describe(rec, errors);
          return false;
        }
      }
    }
    return true;
  }

  // Every erasure wrong plus up to e random errors
  bool random_trials(const ErasureRecord& rec, const Mask128& mask, int e, int trials, std::string& failure) {
    const std::vector<int> erased = erased_positions(rec);
    std::vector<int> extra = free_positions(rec, mask);
    for (int trial = 0; trial < trials; trial++) {
      std::vector<int> errors = erased;
      const int flips = int(rng_() % uint64_t(e + 1));
      for (int k = 0; k < flips; k++) {
        const size_t pick = k + rng_() % (extra.size() - k);
        std::swap(extra[k], extra[pick]);
        errors.push_back(extra[k]);
      }
      if (!reads_back(errors, mask)) {
        failure = describe(rec, errors);
        return false;
      }
    }
    return true;
  }

  long decodes() const { return decodes_; }

 private:
  static std::string describe(const ErasureRecord& rec, const std::vector<int>& errors) {
    return "word " + std::to_string(rec.word) + " errors at " + row_list(errors);
  }

  Rng rng_;
  long decodes_ = 0;
};

// Slides' example
//
// Eight data bits, three H rows, line 1 erased at d1 and d5, line 2 at d3. A row is good for a bit when it
// is good in every line and bad when it is bad in any line.
void test_slides_example() {
  std::printf("slides: good and bad rows of the three-row example\n");
  const Code toy = make_code(8, 0, {{0, 4, 6, 7}, {1, 2, 4, 7}, {0, 3, 5, 6}});
  const std::vector<WordErasures> lines{{{1, 5}, {}}, {{3}, {}}};
  const std::vector<std::string> expected{"G---G-GG", "-GB-B--B", "B--B-BB-"};

  for (int row = 0; row < 3; row++) {
    std::string got;
    for (int bit = 0; bit < 8; bit++) {
      if (!toy.covers[row][bit]) {
        got += '-';
        continue;
      }
      bool bad = false;
      for (const WordErasures& line : lines) bad = bad || row_is_bad(toy, line, row, bit);
      got += bad ? 'B' : 'G';
    }
    check(got == expected[row], "H-row" + std::to_string(row + 1), "got " + got + ", slide " + expected[row]);
  }

  // Margins of line 1 with all three rows enabled, counted from the slide's rows by hand
  const Mask128 all{7, 0};
  const std::vector<std::pair<int, int>> line1{{1, 1}, {1, 0}, {0, 1}, {0, 1}, {1, 1}, {1, 0}, {1, 1}, {1, 1}};
  std::string mismatch;
  for (int bit = 0; bit < 8; bit++) {
    const BitMargin margin = bit_margin(toy, lines[0], all, bit);
    if (margin.good != line1[bit].first || margin.bad != line1[bit].second)
      mismatch += " d" + std::to_string(bit);
  }
  check(mismatch.empty(), "line 1 good and bad counts per bit", mismatch.empty() ? "" : "differ at" + mismatch);

  // Three rows give a margin of at most 1, short of the 2 that e = 0 needs
  std::string deficient;
  for (int bit = 0; bit < 8; bit++)
    if (bit_deficient(toy, lines[0], all, bit, 0)) deficient += std::to_string(bit);
  check(deficient == "01234567", "every bit of line 1 deficient at e = 0", "got " + deficient);
}

// Hand-worked words on the full code
void test_hand_words() {
  std::printf("rule: hand-worked words on the full code\n");
  const Code& code = ols_code();

  // One data erasure
  const ErasureRecord single = record(0, {0});
  check(!word_passes(single, profile0_mask(), 1), "one erasure fails profile 0 at e = 1");
  check(word_passes(single, profile7_mask(), 1), "one erasure passes profile 7 at e = 1");
  const BitMargin bit1 = bit_margin(code, word_erasures(single), profile0_mask(), 1);
  check(bit1.good == 1 && bit1.bad == 1 && bit1.cover == 2, "bit 1 beside erased bit 0 under profile 0",
        "g " + std::to_string(bit1.good) + " b " + std::to_string(bit1.bad));

  // Erasures at 1, 16 and 17 leave bit 0 three bad rows
  const ErasureRecord three = record(0, {1, 16, 17});
  const BitMargin bit0 = bit_margin(code, word_erasures(three), profile7_mask(), 0);
  check(bit0.good == 5 && bit0.bad == 3, "bit 0 under profile 7 with erasures 1, 16, 17",
        "g " + std::to_string(bit0.good) + " b " + std::to_string(bit0.bad));
  check(!word_passes(three, profile7_mask(), 1), "erasures 1, 16, 17 fail profile 7 at e = 1");
  check(word_passes(three, profile7_mask(), 0), "erasures 1, 16, 17 pass profile 7 at e = 0");

  // One sideband erasure makes row 5 bad for bits 80 to 95
  const ErasureRecord sideband = record(0, {256 + 5});
  const BitMargin bit80 = bit_margin(code, word_erasures(sideband), rows_below(80), 80);
  check(bit80.good == 4 && bit80.bad == 1, "bit 80 under rows 0 to 79 with check bit 5 erased",
        "g " + std::to_string(bit80.good) + " b " + std::to_string(bit80.bad));
  check(!word_passes(sideband, rows_below(80), 1), "check bit 5 erased fails rows 0 to 79 at e = 1");
  check(word_passes(sideband, rows_below(96), 1), "check bit 5 erased passes rows 0 to 95 at e = 1");

  // Two crossing sideband erasures meet at bit 85
  const ErasureRecord crossing = record(0, {256 + 5, 256 + 21});
  check(!word_passes(crossing, rows_below(96), 1), "check bits 5 and 21 fail rows 0 to 95 at e = 1");
  check(word_passes(crossing, profile7_mask(), 1), "check bits 5 and 21 pass profile 7 at e = 1");
  check(!word_passes(crossing, profile7_mask(), 2), "check bits 5 and 21 fail profile 7 at e = 2");

  // Three erased check bits exceed T = 2 although every margin is met
  const ErasureRecord checks = record(0, {256 + 5, 256 + 6, 256 + 7});
  const WordErasures checks_word = word_erasures(checks);
  bool margins_met = true;
  for (int bit = 0; bit < 256; bit++) {
    const BitMargin margin = bit_margin(code, checks_word, rows_below(80), bit);
    margins_met = margins_met && margin.good - margin.bad >= 2;
  }
  check(margins_met && guaranteed_correction(rows_below(80)) == 2, "three erased check bits, rows 0 to 79",
        "every margin at least 2 and T = 2");
  check(!word_passes(checks, rows_below(80), 0), "three erased check bits fail rows 0 to 79 at e = 0");
  check(word_passes(checks, rows_below(96), 0), "three erased check bits pass rows 0 to 95 at e = 0");

  // Confirm both with the codec
  Decoder decoder(11);
  std::string failure;
  check(!decoder.reads_back({256 + 5, 256 + 6, 256 + 7}, rows_below(80)),
        "codec: three wrong check bits under rows 0 to 79 are uncorrectable");
  check(decoder.exhaustive(checks, rows_below(96), 0, failure),
        "codec: three erased check bits under rows 0 to 95 read back", failure);
  // The rule is sufficient, not necessary: bit 0 sees at most 4 of 8 rows set and is left alone
  failure.clear();
  check(decoder.exhaustive(three, profile7_mask(), 1, failure),
        "codec: erasures 1, 16, 17 with any single error read back under profile 7", failure);

  // At e = 3 a single erasure leaves its neighbours a margin of 6, short of 8
  check(!word_passes(single, profile7_mask(), 3) && !word_passes(sideband, profile7_mask(), 3),
        "one data or check erasure fails profile 7 at e = 3");
  check(select_rows({single}, false, profile0_mask(), 3).outcome == SelectOutcome::SolveFailed,
        "one erasure at e = 3 fails the solve");

  // T of a few masks
  check(guaranteed_correction(profile0_mask()) == 1 && guaranteed_correction(profile7_mask()) == 4 &&
            guaranteed_correction(rows_below(127)) == 3,
        "T of profile 0, profile 7 and rows 0 to 126");
}

// The pass rule read again straight from the codec's H-matrix
bool naive_passes(const ErasureRecord& rec, const Mask128& mask, int e) {
  std::vector<int> data;
  std::vector<int> checks;
  for (int k = 0; k < std::min(rec.count, 4); k++)
    (rec.pos[k] < 256 ? data : checks).push_back(rec.pos[k] < 256 ? rec.pos[k] : rec.pos[k] - 256);
  int erased_checks = 0;
  for (int row : checks) erased_checks += mask_has(mask, row);
  for (int bit = 0; bit < 256; bit++) {
    int good = 0;
    int bad = 0;
    for (int row = 0; row < 128; row++) {
      if (!mask_has(mask, row) || !ols::h_bit(row, bit)) continue;
      bool is_bad = std::find(checks.begin(), checks.end(), row) != checks.end();
      for (int other : data) is_bad = is_bad || (other != bit && ols::h_bit(row, other));
      (is_bad ? bad : good)++;
    }
    if (good - bad < 2 * (e + 1) || good + bad < 2 * (erased_checks + e)) return false;
  }
  return true;
}

void test_naive_rule() {
  std::printf("rule: against a second reading on random masks and words\n");
  Rng rng(29);
  int agree = 0;
  int passing = 0;
  std::string failure;
  const int trials = 3000;
  for (int trial = 0; trial < trials; trial++) {
    Mask128 mask = profile0_mask();
    const int density = int(rng() % 101);
    for (int row = 32; row < 128; row++)
      if (int(rng() % 100) < density) mask_set(mask, row);
    const int e = int(rng() % 3);
    const int count = 1 + int(rng() % 4);
    std::set<int> positions;
    while (int(positions.size()) < count) positions.insert(int(rng() % (rng() % 4 ? 256 : 288)));
    const ErasureRecord rec = record(uint32_t(trial), {positions.begin(), positions.end()});
    const bool expected = naive_passes(rec, mask, e);
    passing += expected;
    if (word_passes(rec, mask, e) == expected)
      agree++;
    else if (failure.empty())
      failure = "mask " + hex(mask) + ", e = " + std::to_string(e) + ", positions " +
                row_list({positions.begin(), positions.end()});
  }
  check(agree == trials && passing > 100, "word_passes matches on every draw",
        std::to_string(passing) + " of " + std::to_string(trials) + " pass" + (failure.empty() ? "" : ", " + failure));
}

// Hand-worked solves and fold loop cases
void test_hand_solves() {
  std::printf("solve: hand-worked cases\n");

  // One erasure at bit 0, e = 0: rows 1 to 15 of groups 2 and 3, because row s = 0 scores 0 in each group
  std::vector<int> expected;
  for (int row = 33; row < 48; row++) expected.push_back(row);
  for (int row = 49; row < 64; row++) expected.push_back(row);
  const SelectResult single = select_rows({record(7, {0})}, false, profile0_mask(), 0);
  check(single.outcome == SelectOutcome::Solved && single.added_rows == expected && single.folded == 1,
        "erasure at bit 0, e = 0, from profile 0",
        std::string(outcome_name(single.outcome)) + ", rows " + row_list(single.added_rows));

  // Check bit 5 erased: every row above 31 meets line 5 once, so ties take whole groups in order
  std::vector<int> groups_2_3;
  for (int row = 32; row < 64; row++) groups_2_3.push_back(row);
  const SelectResult check_e0 = select_rows({record(1, {256 + 5})}, false, profile0_mask(), 0);
  check(check_e0.outcome == SelectOutcome::Solved && check_e0.added_rows == groups_2_3,
        "check bit 5 erased, e = 0, from profile 0", row_list(check_e0.added_rows));
  std::vector<int> groups_2_5;
  for (int row = 32; row < 96; row++) groups_2_5.push_back(row);
  const SelectResult check_e1 = select_rows({record(1, {256 + 5})}, false, profile0_mask(), 1);
  check(check_e1.outcome == SelectOutcome::Solved && check_e1.added_rows == groups_2_5,
        "check bit 5 erased, e = 1, from profile 0", std::to_string(check_e1.added_rows.size()) + " rows");

  // Erasures at 1, 16 and 17 with e = 1
  const ErasureRecord three = record(3, {1, 16, 17});
  const SelectResult failing = select_rows({record(0, {200}), three}, false, profile0_mask(), 1);
  check(failing.outcome == SelectOutcome::SolveFailed && failing.folded == 1,
        "erasures 1, 16, 17 at e = 1 fail the solve",
        std::string(outcome_name(failing.outcome)) + " after " + std::to_string(failing.added_rows.size()) +
            " rows, folded " + std::to_string(failing.folded));
  check(!word_passes(three, failing.mask, 1), "the mask reached still fails the word");
  Mask128 grown = profile0_mask();
  for (int row : failing.added_rows) mask_set(grown, row);
  check(grown == failing.mask, "mask reached is profile 0 plus the rows added");

  // Empty and rejected lists
  const Mask128 start = rows_below(64);
  const SelectResult empty = select_rows({}, false, start, 1);
  check(empty.outcome == SelectOutcome::Empty && empty.mask == start && empty.added_rows.empty(),
        "empty list keeps the start mask");
  const ErasureRecord four = record(9, {3, 40, 100, 270});
  check(select_rows({record(0, {5}), four}, false, start, 1).outcome == SelectOutcome::Unprotectable,
        "four erasures at e = 1 are unprotectable");
  const SelectResult four_e0 = select_rows({record(0, {5}), four}, false, start, 0);
  check(four_e0.outcome != SelectOutcome::Unprotectable && four_e0.folded >= 1,
        "the same list at e = 0 is solved or fails the solve", outcome_name(four_e0.outcome));
  ErasureRecord saturated = record(2, {1, 2, 3, 4});
  saturated.count = 7;
  check(select_rows({saturated}, false, start, 0).outcome == SelectOutcome::Unprotectable,
        "a saturated record is unprotectable at e = 0");
  check(select_rows({record(0, {5})}, true, start, 1).outcome == SelectOutcome::Unprotectable,
        "an overflowed list is unprotectable");

  // The first word folded is the first of the highest count
  const SelectResult order = select_rows({record(0, {9}), record(1, {20, 200}), record(2, {40, 41})}, false,
                                         profile0_mask(), 0);
  const SelectResult alone = select_rows({record(1, {20, 200})}, false, profile0_mask(), 0);
  const SelectResult other = select_rows({record(2, {40, 41})}, false, profile0_mask(), 0);
  check(alone.added_rows != other.added_rows && order.added_rows.size() >= alone.added_rows.size() &&
            std::equal(alone.added_rows.begin(), alone.added_rows.end(), order.added_rows.begin()),
        "the solve starts from the first record of the highest count", row_list(alone.added_rows));

  // A word that the first mask fails is folded
  const SelectResult folded = select_rows({record(0, {0}), record(1, {5})}, false, profile0_mask(), 0);
  check(!word_passes(record(1, {5}), single.mask, 0), "erasure at bit 5 fails the mask solved for bit 0");
  check(folded.outcome == SelectOutcome::Solved && folded.folded == 2 &&
            std::equal(expected.begin(), expected.end(), folded.added_rows.begin()),
        "bit 5 is folded after bit 0",
        std::string(outcome_name(folded.outcome)) + ", folded " + std::to_string(folded.folded));

  // Online re-solve from the current mask keeps it
  const SelectResult online = select_rows({record(0, {0}), record(1, {5})}, false, single.mask, 0);
  bool superset = (online.mask[0] & single.mask[0]) == single.mask[0] &&
                  (online.mask[1] & single.mask[1]) == single.mask[1];
  check(online.outcome == SelectOutcome::Solved && superset, "online solve extends the current mask");
}

// Fold-set overflow
void test_overflow() {
  std::printf("fold: overflow of the fold set\n");

  // Bit 5 fails the mask solved for bit 0, so a limit of one word overflows
  const std::vector<ErasureRecord> list{record(0, {0}), record(1, {5})};
  const SelectResult single = select_rows({list[0]}, false, profile0_mask(), 0);
  const SelectResult limited = select_rows(list, false, profile0_mask(), 0, 1);
  check(limited.outcome == SelectOutcome::Overflowed && limited.folded == 1 && limited.mask == single.mask,
        "limit 1: overflowed with the first solve's mask", outcome_name(limited.outcome));
  check(select_rows(list, false, profile0_mask(), 0, 2).outcome == SelectOutcome::Solved,
        "limit 2: the same list is solved");

  // Fold counts of random lists
  Rng rng(23);
  int most = 0;
  bool within = true;
  for (int attempt = 0; attempt < 20; attempt++) {
    std::vector<ErasureRecord> drawn;
    for (uint32_t word = 0; word < 64; word++) {
      std::set<int> positions;
      while (positions.size() < 2) positions.insert(int(rng() % 288));
      drawn.push_back(record(word, {positions.begin(), positions.end()}));
    }
    const SelectResult result = select_rows(drawn, false, profile0_mask(), 0);
    most = std::max(most, result.folded);
    within = within && result.folded <= 16 && (result.outcome != SelectOutcome::Overflowed || result.folded == 16);
  }
  check(within, "20 lists of 64 two-erasure words at e = 0", "at most " + std::to_string(most) + " folded");
}

// Invariants and soundness over drawn regions
struct RegionRun {
  SelectResult result;
  std::vector<ErasureRecord> list;
  bool list_overflowed;
  double seconds;
};

RegionRun run_region(uint64_t seed, double ber, uint32_t limit, int e, const Mask128& start) {
  RegionRun run;
  const DefectMap map = draw_defects(seed, ber, kRegionWords, 0.3);
  run.list = erasure_list(map, limit, run.list_overflowed);
  const auto begin = std::chrono::steady_clock::now();
  run.result = select_rows(run.list, run.list_overflowed, start, e);
  run.seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  return run;
}

bool invariants(const RegionRun& run, const Mask128& start, int e, std::string& failure) {
  const SelectResult& result = run.result;

  // Added rows are new, above 31 and make up the mask
  Mask128 grown = start;
  for (int row : result.added_rows) {
    if (row < 32 || row > 127 || mask_has(grown, row)) {
      failure = "row " + std::to_string(row) + " added twice or out of range";
      return false;
    }
    mask_set(grown, row);
  }
  if (grown != result.mask) {
    failure = "mask is not the start plus the added rows";
    return false;
  }
  if ((result.mask[0] & 0xffffffffull) != (start[0] & 0xffffffffull)) {
    failure = "rows below 32 changed";
    return false;
  }

  // Solved means every record passes
  if (result.outcome == SelectOutcome::Solved)
    for (const ErasureRecord& rec : run.list)
      if (!word_passes(rec, result.mask, e)) {
        failure = "word " + std::to_string(rec.word) + " fails the solved mask";
        return false;
      }
  if (result.outcome == SelectOutcome::Unprotectable && !result.added_rows.empty()) {
    failure = "rows added for an unprotectable region";
    return false;
  }
  if (result.folded > 16) {
    failure = "more than 16 folded words";
    return false;
  }
  return true;
}

void test_drawn_regions() {
  std::printf("regions: invariants and decoding soundness on drawn maps\n");
  Decoder decoder(5);
  struct Case {
    double ber;
    int e;
    uint32_t limit;
    int regions;
  };
  const std::vector<Case> cases{{1e-5, 1, 256, 4}, {1e-5, 0, 256, 4}, {1e-5, 2, 256, 4},
                                {1e-4, 1, 4096, 2}, {1e-4, 0, 4096, 2}};
  for (const Case& c : cases) {
    int solved = 0;
    int sound = 0;
    int records = 0;
    std::string failure;
    bool invariants_ok = true;
    for (int region = 0; region < c.regions; region++) {
      const RegionRun run = run_region(1000 + region, c.ber, c.limit, c.e, profile0_mask());
      std::string why;
      if (!invariants(run, profile0_mask(), c.e, why)) {
        invariants_ok = false;
        failure = why;
      }
      if (run.result.outcome != SelectOutcome::Solved) continue;
      solved++;

      // Decode every record under the solved mask
      bool region_sound = true;
      for (const ErasureRecord& rec : run.list) {
        std::string decode_failure;
        const bool ok = c.e <= 1 ? decoder.exhaustive(rec, run.result.mask, c.e, decode_failure)
                                 : decoder.random_trials(rec, run.result.mask, c.e, 200, decode_failure);
        records++;
        if (!ok) {
          region_sound = false;
          failure = "mask " + hex(run.result.mask) + ": " + decode_failure;
          break;
        }
      }
      sound += region_sound;
    }
    char name[96];
    std::snprintf(name, sizeof name, "ber %.0e, e = %d, limit %u", c.ber, c.e, c.limit);
    check(invariants_ok, std::string(name) + ": invariants", failure);
    check(solved > 0 && sound == solved, std::string(name) + ": solved masks read back",
          std::to_string(solved) + " of " + std::to_string(c.regions) + " solved, " + std::to_string(records) +
              " records decoded" + (failure.empty() ? "" : ", " + failure));
  }

  // Re-solve online after a word joins the list
  Rng rng(17);
  bool online_ok = true;
  std::string online_failure;
  for (int region = 0; region < 4; region++) {
    RegionRun run = run_region(1000 + region, 1e-5, 256, 1, profile0_mask());
    const Mask128 current = run.result.mask;
    run.list.push_back(record(kRegionWords - 1 - region, {int(rng() % 288)}));
    run.result = select_rows(run.list, false, current, 1);
    if (!invariants(run, current, 1, online_failure)) online_ok = false;
    if (run.result.outcome != SelectOutcome::Solved) {
      online_ok = false;
      online_failure = outcome_name(run.result.outcome);
    }
  }
  check(online_ok, "ber 1e-05, e = 1: re-solve from the current mask with one more word", online_failure);

  // Random trials as well, on random codewords
  const RegionRun run = run_region(77, 1e-5, 256, 1, profile0_mask());
  bool ok = run.result.outcome == SelectOutcome::Solved;
  std::string failure;
  for (const ErasureRecord& rec : run.list)
    if (ok) ok = decoder.random_trials(rec, run.result.mask, 1, 500, failure);
  check(ok, "ber 1e-05, e = 1: 500 random codewords per record", failure);
  std::printf("  %ld decodes\n", decoder.decodes());
}

// The rule itself on masks that the selector did not choose
void test_rule_on_random_masks() {
  std::printf("rule: soundness on random masks\n");
  Rng rng(41);
  Decoder decoder(43);
  int passing = 0;
  int tried = 0;
  std::string failure;
  for (int trial = 0; trial < 6000 && failure.empty(); trial++) {
    Mask128 mask = profile0_mask();
    const int density = 40 + int(rng() % 61);
    for (int row = 32; row < 128; row++)
      if (int(rng() % 100) < density) mask_set(mask, row);
    const int e = int(rng() % 3);
    const int count = 1 + int(rng() % (4 - e));
    std::set<int> positions;
    while (int(positions.size()) < count) positions.insert(int(rng() % 288));
    const ErasureRecord rec = record(uint32_t(trial), {positions.begin(), positions.end()});
    tried++;
    if (!word_passes(rec, mask, e)) continue;
    passing++;
    const bool ok = e <= 1 ? decoder.exhaustive(rec, mask, e, failure)
                           : decoder.random_trials(rec, mask, e, 300, failure);
    if (!ok) failure = "mask " + hex(mask) + " e = " + std::to_string(e) + ": " + failure;
  }
  check(failure.empty() && passing > 100, "every passing word reads back",
        std::to_string(passing) + " of " + std::to_string(tried) + " pass" + (failure.empty() ? "" : ", " + failure));
}

// Profile choice
void test_profile_choice() {
  std::printf("profile: choice after selection\n");
  const int e = 1;
  const std::vector<ErasureRecord> list{record(0, {0}), record(1, {260})};
  const SelectResult result = select_rows(list, false, profile0_mask(), e);
  check(result.outcome == SelectOutcome::Solved, "two-word list solves", outcome_name(result.outcome));

  std::array<Mask128, 8> masks;
  masks.fill(profile0_mask());
  masks[7] = profile7_mask();
  std::array<bool, 8> installed{true, false, false, false, false, false, false, false};

  // Free profiles take the selected mask, lowest first
  ProfileChoice choice = choose_profile(result, masks, installed, list, e);
  check(choice.profile == 1 && choice.install, "nothing installed passes: install in profile 1",
        "profile " + std::to_string(choice.profile));

  // Profile 7 passes this list but is left out, so a free profile still takes the selected mask
  std::array<bool, 8> with_full = installed;
  with_full[7] = true;
  choice = choose_profile(result, masks, with_full, list, e);
  check(choice.profile == 1 && choice.install, "profile 7 is not taken while a profile is free",
        "profile " + std::to_string(choice.profile) + " against " + std::to_string(mask_rows(result.mask)) +
            " selected rows");

  installed[1] = true;
  masks[1] = rows_below(64);
  choice = choose_profile(result, masks, installed, list, e);
  check(choice.profile == 2 && choice.install, "profile 1 fails the list: install in profile 2",
        "profile " + std::to_string(choice.profile));

  // Fewest rows among passing profiles, lowest number among equals
  masks[2] = profile7_mask();
  masks[3] = result.mask;
  masks[4] = result.mask;
  mask_set(masks[4], 127);
  masks[5] = result.mask;
  installed = {true, true, true, true, true, true, false, false};
  if (mask_has(result.mask, 127)) masks[4] = profile7_mask();
  choice = choose_profile(result, masks, installed, list, e);
  check(choice.profile == 3 && !choice.install, "fewest rows, lowest number",
        "profile " + std::to_string(choice.profile));

  // Brute force over random installed sets
  Rng rng(61);
  bool agree = true;
  for (int trial = 0; trial < 300 && agree; trial++) {
    for (int profile = 1; profile <= 6; profile++) {
      masks[profile] = result.mask;
      for (int row = 32; row < 128; row++)
        if (rng() % 6 == 0) masks[profile][row >> 6] ^= uint64_t{1} << (row & 63);
      installed[profile] = rng() % 2;
    }
    installed[0] = true;
    installed[7] = rng() % 2;
    int best = -1;
    int best_rows = 999;
    for (int profile = 0; profile < 7; profile++) {
      if (!installed[profile]) continue;
      bool all = true;
      for (const ErasureRecord& rec : list) all = all && word_passes(rec, masks[profile], e);
      const int rows = mask_rows(masks[profile]);
      if (all && rows < best_rows) {
        best = profile;
        best_rows = rows;
      }
    }
    ProfileChoice want{7, false};
    if (best >= 0) {
      want = {best, false};
    } else {
      for (int profile = 6; profile >= 1; profile--)
        if (!installed[profile]) want = {profile, true};
    }
    choice = choose_profile(result, masks, installed, list, e);
    agree = choice.profile == want.profile && choice.install == want.install;
  }
  check(agree, "300 random profile sets against a brute-force choice");

  // Outcomes other than Solved
  SelectResult other = result;
  other.outcome = SelectOutcome::Empty;
  check(choose_profile(other, masks, installed, {}, e).profile == 0, "empty list takes profile 0");
  other.outcome = SelectOutcome::SolveFailed;
  choice = choose_profile(other, masks, installed, list, e);
  check(choice.profile == 7 && !choice.install, "failed solve takes profile 7");
  other.outcome = SelectOutcome::Overflowed;
  check(choose_profile(other, masks, installed, list, e).profile == 7, "overflow takes profile 7");
  other.outcome = SelectOutcome::Unprotectable;
  check(choose_profile(other, masks, installed, list, e).profile == 7, "unprotectable takes profile 7");
}

// Defect maps and lists
void test_defect_maps() {
  std::printf("maps: drawing and erasure lists\n");
  const DefectMap map = draw_defects(99, 1e-4, kRegionWords, 0.25);
  const DefectMap again = draw_defects(99, 1e-4, kRegionWords, 0.25);
  bool same = map.cells.size() == again.cells.size();
  for (size_t k = 0; same && k < map.cells.size(); k++)
    same = map.cells[k].word == again.cells[k].word && map.cells[k].pos == again.cells[k].pos &&
           map.cells[k].stuck_value == again.cells[k].stuck_value && map.cells[k].weak == again.cells[k].weak;
  check(same, "a seed draws the same map");

  bool sorted = true;
  for (size_t k = 1; k < map.cells.size(); k++) {
    const auto& a = map.cells[k - 1];
    const auto& b = map.cells[k];
    sorted = sorted && (a.word < b.word || (a.word == b.word && a.pos < b.pos)) && b.pos < 288;
  }
  check(sorted, "cells sorted by word and position");

  // The cell count over many maps follows the bit-error rate
  double cells = 0;
  double weak = 0;
  const int maps = 40;
  for (int k = 0; k < maps; k++) {
    const DefectMap drawn = draw_defects(500 + k, 1e-4, kRegionWords, 0.25);
    cells += double(drawn.cells.size());
    for (const auto& cell : drawn.cells) weak += cell.weak;
  }
  const double expected = 1e-4 * 288.0 * kRegionWords * maps;
  char detail[96];
  std::snprintf(detail, sizeof detail, "%.0f cells, %.0f expected, weak fraction %.3f", cells, expected,
                weak / cells);
  check(std::abs(cells - expected) < 4 * std::sqrt(expected) && std::abs(weak / cells - 0.25) < 0.02,
        "cell count and weak fraction", detail);

  // Lists from a hand-made map
  DefectMap hand;
  hand.cells = {{3, 7, true, false},   {3, 260, false, true}, {8, 1, false, false}, {8, 2, true, false},
                {8, 3, true, false},   {8, 4, true, false},   {8, 5, true, false},  {8, 6, true, false},
                {8, 7, true, false},   {8, 8, true, false},   {20, 287, true, false}};
  bool overflowed = true;
  std::vector<ErasureRecord> list = erasure_list(hand, 256, overflowed);
  const bool list_ok = !overflowed && list.size() == 3 && list[0].word == 3 && list[0].count == 2 &&
                       list[0].pos[0] == 7 && list[0].pos[1] == 260 && list[1].word == 8 && list[1].count == 7 &&
                       list[1].pos == std::array<uint16_t, 4>{1, 2, 3, 4} && list[2].word == 20 &&
                       list[2].count == 1 && list[2].pos[0] == 287;
  check(list_ok, "records of a hand-made map, count saturating at 7");
  list = erasure_list(hand, 2, overflowed);
  check(overflowed && list.size() == 2 && list[1].word == 8, "a full list overflows");
  list = erasure_list(hand, 3, overflowed);
  check(!overflowed && list.size() == 3, "an exactly full list does not overflow");
}

// Figures per bit-error rate
void print_figures(int e) {
  std::printf("figures: selection on drawn 1 MiB regions, e = %d, from profile 0\n", e);
  const std::vector<double> rates{1e-5, 1e-4, 1e-3};
  const std::vector<uint32_t> limits{256, 4096};
  const int regions = 8;
  std::printf("  %-7s %-6s %-6s %-8s %-6s %-14s %-7s %-5s %s\n", "ber", "limit", "region", "records", "over",
              "outcome", "folded", "rows", "full code");
  double max_seconds = 0;
  std::string failure;
  for (double ber : rates)
    for (uint32_t limit : limits) {
      int sum = 0;
      int most = 0;
      int solved = 0;
      double seconds = 0;
      for (int region = 0; region < regions; region++) {
        const RegionRun run = run_region(0x5e1ec7 + 97 * region, ber, limit, e, profile0_mask());
        invariants(run, profile0_mask(), e, failure);
        int over = 0;
        for (const ErasureRecord& rec : run.list) over += rec.count > 4 - e;
        const bool ok = run.result.outcome == SelectOutcome::Solved;
        const int rows = ok ? mask_rows(run.result.mask) : 128;
        sum += rows;
        most = std::max(most, rows);
        solved += ok;
        seconds += run.seconds;
        max_seconds = std::max(max_seconds, run.seconds);
        std::printf("  %-7.0e %-6u %-6d %-8s %-6d %-14s %-7d %-5d 128\n", ber, limit, region,
                    (std::to_string(run.list.size()) + (run.list_overflowed ? "+" : "")).c_str(), over,
                    outcome_name(run.result.outcome), run.result.folded, rows);
      }
      std::printf("  %-7.0e %-6u mean %.1f, max %d rows, %d of %d solved, %.1f ms per selection\n", ber, limit,
                  double(sum) / regions, most, solved, regions, 1e3 * seconds / regions);
    }
  check(failure.empty(), "e = " + std::to_string(e) + ": invariants on every region above", failure);
  std::printf("  slowest selection %.1f ms\n", 1e3 * max_seconds);
}

}  // namespace

int main() {
  test_slides_example();
  test_hand_words();
  test_naive_rule();
  test_hand_solves();
  test_overflow();
  test_profile_choice();
  test_defect_maps();
  test_rule_on_random_masks();
  test_drawn_regions();
  print_figures(1);
  print_figures(0);
  std::printf("select: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
