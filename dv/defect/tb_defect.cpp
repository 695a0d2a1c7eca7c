// Row-selection testbench
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "Vlk_defect.h"
#include "defect_map.h"
#include "ols_select.h"
#include "sw/lk_hbmc_regs.h"
#include "verilated.h"

namespace {

constexpr uint32_t kWindowMask = LK_WINDOW_SIZE - 1;
constexpr uint64_t kWatchdogCycles = 400000;
constexpr int kReqWriteBit = 44;
constexpr int kReqValidBit = 45;
constexpr int kReqAddrShift = 32;
constexpr int kRspErrorBit = 32;
constexpr int kProfiles = 8;
constexpr int kRows = 128;
constexpr uint32_t kPcs = 2;
#ifdef TB_FOLD_LIMIT
constexpr int kFoldLimit = TB_FOLD_LIMIT;
#else
constexpr int kFoldLimit = 16;
#endif

class Bench {
 public:
  Bench() : top_(new Vlk_defect) {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->reg_req_i = 0;
    top_->e_i = 1;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    top_->eval();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  // Settle the inputs at the low phase, then raise the clock
  void tick() {
    top_->clk_i = 0;
    top_->eval();
    Verilated::timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    Verilated::timeInc(1);
    if (top_->select_event_o) events_++;
    cycles_++;
  }

  // Drive one sub-bus transfer; the response comes back after the next edge
  uint64_t transfer(bool write, uint32_t addr, uint32_t data) {
    top_->reg_req_i = (uint64_t{1} << kReqValidBit) | (uint64_t{write} << kReqWriteBit) |
                      (uint64_t{addr & kWindowMask} << kReqAddrShift) | data;
    tick();
    top_->reg_req_i = 0;
    const uint64_t rsp = top_->reg_rsp_o;
    tick();
    return rsp;
  }
  bool write(uint32_t addr, uint32_t data) {
    return ((transfer(true, addr, data) >> kRspErrorBit) & 1u) == 0;
  }
  uint32_t read(uint32_t addr) {
    const uint64_t rsp = transfer(false, addr, 0);
    if ((rsp >> kRspErrorBit) & 1u) {
      std::printf("  read of 0x%04x returned an error\n", addr);
      errors_++;
    }
    return static_cast<uint32_t>(rsp);
  }

  Vlk_defect* top() { return top_; }
  uint64_t cycles() const { return cycles_; }
  uint64_t events() const { return events_; }
  int errors() const { return errors_; }
  void error() { errors_++; }

 private:
  Vlk_defect* top_;
  uint64_t cycles_ = 0;
  uint64_t events_ = 0;
  int errors_ = 0;
};

struct Outcome {
  uint32_t code;
  lk::Mask128 mask;
  int folded;
  int profile;
  bool install;
  uint32_t cycles;
};

uint32_t outcome_code(lk::SelectOutcome outcome) {
  switch (outcome) {
    case lk::SelectOutcome::Empty: return LK_SELECT_EMPTY;
    case lk::SelectOutcome::Solved: return LK_SELECT_SOLVED;
    case lk::SelectOutcome::Unprotectable: return LK_SELECT_UNPROTECTABLE;
    case lk::SelectOutcome::Overflowed: return LK_SELECT_OVERFLOWED;
    case lk::SelectOutcome::SolveFailed: return LK_SELECT_SOLVE_FAILED;
  }
  return LK_SELECT_NONE;
}

const char* code_name(uint32_t code) {
  static const char* const names[] = {"none",          "empty",      "solved",
                                      "unprotectable", "overflowed", "solve-failed"};
  return code < 6 ? names[code] : "invalid";
}

bool failed_outcome(uint32_t code) {
  return code == LK_SELECT_UNPROTECTABLE || code == LK_SELECT_OVERFLOWED ||
         code == LK_SELECT_SOLVE_FAILED;
}

std::string mask_hex(const lk::Mask128& mask) {
  char text[40];
  std::snprintf(text, sizeof text, "%016llx%016llx", static_cast<unsigned long long>(mask[1]),
                static_cast<unsigned long long>(mask[0]));
  return text;
}

lk::Mask128 read_mask(Bench& bench, int profile) {
  lk::Mask128 mask{};
  for (int w = 0; w < 4; w++) {
    const uint64_t word = bench.read(LK_DEFECT_PROFILE_MASK(profile, w));
    mask[w / 2] |= word << (32 * (w % 2));
  }
  return mask;
}

// Load a list through the register path; records past the limit only set the overflow flag
bool load_list(Bench& bench, const std::vector<lk::ErasureRecord>& records, uint32_t limit) {
  bool ok = bench.write(LK_DEFECT_LIST_CLEAR, 1);
  ok = ok && bench.write(LK_DEFECT_LIST_LIMIT, limit);
  for (const lk::ErasureRecord& rec : records) {
    ok = ok && bench.write(LK_DEFECT_LIST_POS01, rec.pos[0] | (uint32_t{rec.pos[1]} << 16));
    ok = ok && bench.write(LK_DEFECT_LIST_POS23, rec.pos[2] | (uint32_t{rec.pos[3]} << 16));
    const uint32_t count = static_cast<uint32_t>(rec.count) << LK_DEFECT_LIST_PUSH_COUNT_SHIFT;
    ok = ok && bench.write(LK_DEFECT_LIST_PUSH, (rec.word & LK_DEFECT_LIST_PUSH_WORD_MASK) | count);
  }
  return ok;
}

class Checker {
 public:
  explicit Checker(Bench& bench) : bench_(bench) {}

  // Run one selection and compare it with the C++ selector; expected < 0 skips the stated outcome
  void run(const std::string& name, const std::vector<lk::ErasureRecord>& pushed, uint32_t limit,
           int e, uint32_t region, bool from_current, int stated_outcome = -1) {
    std::printf("case %s: %zu records pushed, limit %u, e = %d\n", name.c_str(), pushed.size(),
                limit, e);
    bool ok = true;
    auto fail = [&](const char* what) {
      std::printf("  MISMATCH %s\n", what);
      ok = false;
    };

    bench_.top()->e_i = e;
    if (!load_list(bench_, pushed, limit)) fail("register write refused while loading the list");

    // Reference list as the store holds it
    std::vector<lk::ErasureRecord> list(pushed.begin(),
                                        pushed.begin() + std::min<size_t>(pushed.size(), limit));
    const bool overflowed = pushed.size() > limit;
    const uint32_t status = bench_.read(LK_DEFECT_LIST_STATUS);
    if ((status & LK_DEFECT_LIST_STATUS_COUNT_MASK) != list.size()) fail("list count");
    const bool overflow_flag = (status & LK_DEFECT_LIST_STATUS_OVERFLOW_MASK) != 0;
    if (overflow_flag != overflowed) fail("list overflow flag");

    // Snapshot the profiles the choice can see
    std::array<lk::Mask128, kProfiles> masks;
    std::array<bool, kProfiles> installed;
    const uint32_t busy = bench_.read(LK_DEFECT_PROFILE_BUSY);
    for (int p = 0; p < kProfiles; p++) {
      masks[p] = read_mask(bench_, p);
      installed[p] = p == 0 || p == kProfiles - 1 || ((busy >> p) & 1u);
    }
    const uint32_t pc = region % kPcs;
    int current = 0;
    lk::Mask128 start = lk::profile0_mask();
    if (from_current) {
      current = current_profile_[pc][region];
      start = masks[current];
    }

    const lk::SelectResult expect = lk::select_rows(list, overflowed, start, e, kFoldLimit);
    const lk::ProfileChoice choice = lk::choose_profile(expect, masks, installed, list, e);
    const uint32_t expect_code = outcome_code(expect.outcome);
    if (stated_outcome >= 0 && expect_code != static_cast<uint32_t>(stated_outcome)) {
      std::printf("  the C++ selector gives %s where the rule gives %s\n", code_name(expect_code),
                  code_name(stated_outcome));
      ok = false;
    }

    // Start and wait
    const uint64_t events_before = bench_.events();
    const uint32_t before_refcount = bench_.read(LK_DEFECT_PROFILE_REFCOUNT(choice.profile));
    const uint32_t select = (region & LK_DEFECT_SELECT_REGION_MASK) |
                            (pc << LK_DEFECT_SELECT_PC_SHIFT) |
                            (from_current ? LK_DEFECT_SELECT_FROM_CURRENT_MASK : 0u);
    if (!bench_.write(LK_DEFECT_SELECT, select)) fail("SELECT write refused");
    uint64_t waited = 0;
    uint32_t sel_status = bench_.read(LK_DEFECT_SELECT_STATUS);
    while ((sel_status & LK_DEFECT_SELECT_STATUS_BUSY_MASK) && waited < kWatchdogCycles) {
      for (int i = 0; i < 64; i++) bench_.tick();
      waited += 66;
      sel_status = bench_.read(LK_DEFECT_SELECT_STATUS);
    }
    if (sel_status & LK_DEFECT_SELECT_STATUS_BUSY_MASK) {
      std::printf("  WATCHDOG: selection still busy after %llu cycles\n",
                  static_cast<unsigned long long>(waited));
      ok = false;
      finish(name, ok);
      return;
    }

    Outcome got;
    auto field = [&](uint32_t mask, uint32_t shift) { return (sel_status & mask) >> shift; };
    got.code = field(LK_DEFECT_SELECT_STATUS_OUTCOME_MASK, LK_DEFECT_SELECT_STATUS_OUTCOME_SHIFT);
    got.profile = static_cast<int>(
        field(LK_DEFECT_SELECT_STATUS_PROFILE_MASK, LK_DEFECT_SELECT_STATUS_PROFILE_SHIFT));
    got.install = (sel_status & LK_DEFECT_SELECT_STATUS_INSTALLED_MASK) != 0;
    got.folded = static_cast<int>(
        field(LK_DEFECT_SELECT_STATUS_FOLDED_MASK, LK_DEFECT_SELECT_STATUS_FOLDED_SHIFT));
    got.cycles = bench_.read(LK_DEFECT_SELECT_CYCLES);
    got.mask = {};
    for (int w = 0; w < 4; w++) {
      got.mask[w / 2] |= uint64_t{bench_.read(LK_DEFECT_SELECT_MASK(w))} << (32 * (w % 2));
    }

    // Compare with the selector
    if (got.code != expect_code) fail("outcome");
    if (got.mask != expect.mask) fail("mask");
    if (got.folded != expect.folded) fail("folded count");
    if (got.profile != choice.profile) fail("profile");
    if (got.install != choice.install) fail("install flag");
    if (stated_outcome >= 0 && got.code != static_cast<uint32_t>(stated_outcome)) {
      fail("outcome against the rule");
    }

    // Check the event, the installed mask and the region's new reference
    const bool event = bench_.events() > events_before;
    if (event != failed_outcome(got.code)) fail("event pulse");
    if (got.install && read_mask(bench_, got.profile) != got.mask) fail("installed mask");
    const uint32_t after_refcount = bench_.read(LK_DEFECT_PROFILE_REFCOUNT(got.profile));
    const uint32_t moved = (current_profile_[pc][region] == got.profile) ? 0u : 1u;
    if (after_refcount != before_refcount + moved) fail("reference count of the new profile");
    current_profile_[pc][region] = got.profile;

    std::printf("  outcome %s (C++ %s), rows %d of %d (C++ %d), folded %d (C++ %d), profile %d%s "
                "(C++ %d%s), %u cycles\n",
                code_name(got.code), code_name(expect_code), lk::mask_rows(got.mask), kRows,
                lk::mask_rows(expect.mask), got.folded, expect.folded, got.profile,
                got.install ? " installed" : "", choice.profile, choice.install ? " installed" : "",
                got.cycles);
    if (got.mask != expect.mask) {
      std::printf("  mask %s\n  C++  %s\n", mask_hex(got.mask).c_str(),
                  mask_hex(expect.mask).c_str());
    }
    finish(name, ok);
  }

  // Install a mask in a free profile and move a region onto it through the software path
  bool assign_mask(uint32_t region, int profile, const lk::Mask128& mask) {
    bool ok = true;
    for (int w = 0; w < 4; w++) {
      ok = ok && bench_.write(LK_DEFECT_PROFILE_MASK(profile, w),
                              static_cast<uint32_t>(mask[w / 2] >> (32 * (w % 2))));
    }
    const uint32_t pc = region % kPcs;
    ok = ok && bench_.write(LK_DEFECT_ASSIGN, region | (pc << LK_DEFECT_ASSIGN_PC_SHIFT) |
                                                  (static_cast<uint32_t>(profile)
                                                   << LK_DEFECT_ASSIGN_PROFILE_SHIFT));
    if (ok) current_profile_[pc][region] = profile;
    return ok;
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  void finish(const std::string& name, bool ok) {
    if (ok) {
      passed_++;
    } else {
      failed_++;
      std::printf("  FAIL %s\n", name.c_str());
    }
  }

  Bench& bench_;
  std::array<std::array<int, 1024>, kPcs> current_profile_{};
  int passed_ = 0;
  int failed_ = 0;
};

lk::ErasureRecord record(uint32_t word, std::vector<uint16_t> positions, int count = -1) {
  lk::ErasureRecord rec{};
  rec.word = word;
  rec.count = count < 0 ? static_cast<int>(positions.size()) : count;
  for (size_t k = 0; k < positions.size() && k < 4; k++) rec.pos[k] = positions[k];
  return rec;
}

// Register rules of the list path
void check_register_rules(Bench& bench, int& rule_failures) {
  std::printf("case register rules\n");
  auto expect = [&](bool got, bool want, const char* what) {
    if (got != want) {
      std::printf("  MISMATCH %s\n", what);
      rule_failures++;
    }
  };
  expect(bench.read(LK_DEFECT_LIST_LIMIT) == LK_DEFECT_LIST_LIMIT_RESET, true, "LIST_LIMIT reset");
  expect(bench.read(LK_DEFECT_SELECT_STATUS) == LK_DEFECT_SELECT_STATUS_RESET, true,
         "SELECT_STATUS reset");
  expect(bench.write(LK_DEFECT_LIST_LIMIT, 0), false, "limit 0 accepted");
  expect(bench.write(LK_DEFECT_LIST_LIMIT, 257), false, "limit 257 accepted");
  bench.write(LK_DEFECT_LIST_POS01, 300);
  expect(bench.write(LK_DEFECT_LIST_PUSH, 1u << 16), false, "position 300 accepted");
  bench.write(LK_DEFECT_LIST_POS01, 7 | (5u << 16));
  expect(bench.write(LK_DEFECT_LIST_PUSH, 2u << 16), false, "descending positions accepted");
  expect(bench.write(LK_DEFECT_LIST_PUSH, 0), false, "count 0 accepted");
  expect(bench.write(LK_DEFECT_LIST_PUSH, 1u << 16), true, "valid push refused");
  expect(bench.write(LK_DEFECT_LIST_LIMIT, 8), false, "limit change with records held");
  expect(bench.write(LK_DEFECT_LIST_CLEAR, 1), true, "clear refused");
  expect(bench.read(LK_DEFECT_LIST_STATUS) == 0, true, "list not empty after clear");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  Checker checker(bench);
  int rule_failures = 0;
  int search_failures = 0;

  // Wait for the region table clear
  for (int i = 0; i < 2000 && bench.read(LK_DEFECT_ASSIGN_STATUS) != 0; i++) bench.tick();
  check_register_rules(bench, rule_failures);

  uint32_t region = 1;
  const uint32_t limit = lk::kDefaultListRecords;

  // With a reduced fold limit, run short random lists so that the fold-set overflow is reached
  if (kFoldLimit < 16) {
    std::printf("fold limit %d\n", kFoldLimit);
    std::mt19937_64 rng(kFoldLimit);
    int overflows = 0;
    for (int n = 0; n < 24; n++) {
      const int e = n % 2;
      std::vector<lk::ErasureRecord> list;
      const uint32_t words = 2 + static_cast<uint32_t>(n % 8);
      for (uint32_t w = 0; w < words; w++) {
        std::vector<uint16_t> positions;
        const int erasures = 1 + static_cast<int>(rng() % (3 - e));
        while (static_cast<int>(positions.size()) < erasures) {
          const uint16_t p = static_cast<uint16_t>(rng() % 288);
          if (std::find(positions.begin(), positions.end(), p) == positions.end()) {
            positions.push_back(p);
          }
        }
        std::sort(positions.begin(), positions.end());
        list.push_back(record(w * 8, positions));
      }
      const lk::SelectResult result =
          lk::select_rows(list, false, lk::profile0_mask(), e, kFoldLimit);
      if (result.outcome == lk::SelectOutcome::Overflowed) overflows++;
      checker.run("short list " + std::to_string(n), list, limit, e, region++, false);
    }
    std::printf("%d of 24 lists overflow the fold set\n", overflows);
    const int no_overflow = overflows == 0 ? 1 : 0;
    const int failed = checker.failed() + (rule_failures ? 1 : 0) + bench.errors() + no_overflow;
    std::printf("defect: %d passed, %d failed, %llu cycles\n", checker.passed(), failed,
                static_cast<unsigned long long>(bench.cycles()));
    return failed == 0 ? 0 : 1;
  }

  // Directed cases
  std::printf("directed cases\n");
  checker.run("empty list", {}, limit, 1, region++, false, LK_SELECT_EMPTY);
  checker.run("one data erasure", {record(40, {100})}, limit, 1, region++, false, LK_SELECT_SOLVED);
  checker.run("one sideband erasure", {record(41, {256 + 5})}, limit, 1, region++, false,
              LK_SELECT_SOLVED);
  checker.run("erasures at bits 1, 16 and 17", {record(42, {1, 16, 17})}, limit, 1, region++, false,
              LK_SELECT_SOLVE_FAILED);
  checker.run("word over 4 - e", {record(3, {9}), record(43, {2, 40, 99, 200})}, limit, 1, region++,
              false, LK_SELECT_UNPROTECTABLE);
  checker.run("saturated count", {record(44, {2, 40, 99, 200}, 7)}, limit, 0, region++, false,
              LK_SELECT_UNPROTECTABLE);
  {
    std::vector<lk::ErasureRecord> list;
    for (uint32_t w = 0; w < 5; w++) list.push_back(record(w, {static_cast<uint16_t>(10 * w)}));
    checker.run("overflowing list", list, 4, 1, region++, false, LK_SELECT_UNPROTECTABLE);
  }
  // Draw lists until the selector reports the wanted outcome; the draw only picks stimulus
  std::mt19937_64 rng(7);
  auto draw_word = [&](uint32_t word, int erasures) {
    std::vector<uint16_t> positions;
    while (static_cast<int>(positions.size()) < erasures) {
      const uint16_t p = static_cast<uint16_t>(rng() % 288);
      if (std::find(positions.begin(), positions.end(), p) == positions.end()) {
        positions.push_back(p);
      }
    }
    std::sort(positions.begin(), positions.end());
    return record(word, positions);
  };
  auto find_list = [&](int words, int e, int min_erasures, int max_erasures, auto wanted) {
    for (int attempt = 0; attempt < 4000; attempt++) {
      std::vector<lk::ErasureRecord> list;
      for (int w = 0; w < words; w++) {
        const int span = max_erasures - min_erasures + 1;
        list.push_back(draw_word(w * 16, min_erasures + static_cast<int>(rng() % span)));
      }
      if (wanted(list)) return list;
    }
    return std::vector<lk::ErasureRecord>{};
  };
  auto run_found = [&](const std::string& name, const std::vector<lk::ErasureRecord>& list, int e,
                       int stated) {
    if (list.empty()) {
      std::printf("case %s: no list found\n  FAIL %s\n", name.c_str(), name.c_str());
      search_failures++;
      return;
    }
    checker.run(name, list, limit, e, region++, false, stated);
  };

  // 17 words meant to need a fold each. The start mask lacks group 7 and one row of group 6, and
  // word k has three erasures on rows of a bit of the missing row k of group 7 (word 16 of the
  // group 6 row).
  // The selector decides the outcome, which with these lists stops short of the fold-set limit.
  {
    const lk::Code& code = lk::ols_code();
    constexpr int kGroup6 = 96;
    constexpr int kGroup7 = 112;
    const int spare = kGroup6 + static_cast<int>(rng() % 16);
    lk::Mask128 start = lk::profile7_mask();
    start[1] &= 0x0000FFFFFFFFFFFFull;
    start[spare / 64] &= ~(uint64_t{1} << (spare % 64));
    std::vector<lk::ErasureRecord> list;
    while (list.size() <= 16) {
      const int target_row = list.size() < 16 ? kGroup7 + static_cast<int>(list.size()) : spare;
      const std::vector<int>& candidates = code.bits_of_row[target_row];
      const int bit = candidates[rng() % candidates.size()];
      std::vector<int> rows;
      for (int r : code.rows_of_bit[bit]) {
        if (r < kGroup6) rows.push_back(r);
      }
      std::shuffle(rows.begin(), rows.end(), rng);
      std::vector<uint16_t> positions;
      for (int j = 0; j < 3; j++) {
        const std::vector<int>& on_row = code.bits_of_row[rows[j]];
        int other = bit;
        while (other == bit) other = on_row[rng() % on_row.size()];
        positions.push_back(static_cast<uint16_t>(other));
      }
      std::sort(positions.begin(), positions.end());
      if (std::adjacent_find(positions.begin(), positions.end()) != positions.end()) continue;
      list.push_back(record(static_cast<uint32_t>(list.size() * 64), positions));
    }
    // Install the start mask in a profile that no region uses, because earlier cases may hold profile 1
    const uint32_t target = region++;
    const uint32_t busy = bench.read(LK_DEFECT_PROFILE_BUSY);
    int free_profile = 1;
    while (free_profile < 6 && ((busy >> free_profile) & 1u)) free_profile++;
    if (!checker.assign_mask(target, free_profile, start)) {
      std::printf("case 17 words: the start profile could not be installed\n  FAIL 17 words\n");
      search_failures++;
    } else {
      checker.run("17 words from a reduced profile", list, limit, 0, target, true);
      checker.run("17 words from profile 0", list, limit, 0, region++, false);
    }
  }

  // Lists that profile 7 fails, so the selected mask is installed, shared, and runs out of profiles
  {
    const lk::Mask128 all_rows = lk::profile7_mask();
    std::vector<std::vector<lk::ErasureRecord>> lists;
    for (int k = 0; k < 7; k++) {
      lists.push_back(find_list(3, 0, 3, 4, [&](const std::vector<lk::ErasureRecord>& l) {
        bool seven_fails = false;
        for (const lk::ErasureRecord& rec : l) seven_fails |= !lk::word_passes(rec, all_rows, 0);
        const lk::SelectResult result = lk::select_rows(l, false, lk::profile0_mask(), 0);
        return seven_fails && result.outcome == lk::SelectOutcome::Solved;
      }));
    }
    run_found("install a profile", lists[0], 0, LK_SELECT_SOLVED);
    run_found("share the installed profile", lists[0], 0, LK_SELECT_SOLVED);
    for (int k = 1; k < 7; k++) {
      run_found("install list " + std::to_string(k), lists[k], 0, LK_SELECT_SOLVED);
    }
  }

  // Re-select a region from its current profile after a new erasure joins its list
  {
    const uint32_t target = region++;
    const std::vector<lk::ErasureRecord> first = {record(5, {60}), record(9, {200})};
    checker.run("boot selection", first, limit, 0, target, false);
    std::vector<lk::ErasureRecord> second = first;
    second.push_back(record(12, {61, 77}));
    checker.run("re-selection from the current profile", second, limit, 0, target, true);
  }

  // Random regions
  struct Rate {
    double ber;
    const char* name;
    uint32_t small_words;
  };
  const Rate rates[] = {
      {1e-5, "1e-5", lk::kRegionWords}, {1e-4, "1e-4", 2048}, {1e-3, "1e-3", 192}};
  const uint64_t seeds[] = {11, 23};
  std::printf("random regions\n");
  for (const Rate& rate : rates) {
    for (int e = 0; e <= 2; e++) {
      for (uint64_t seed : seeds) {
        for (int small = 0; small < 2; small++) {
          const uint32_t words = small ? rate.small_words : lk::kRegionWords;
          if (small && words == lk::kRegionWords) continue;
          const lk::DefectMap map = lk::draw_defects(seed * 1000 + e, rate.ber, words, 0.25);
          bool overflowed = false;
          std::vector<lk::ErasureRecord> list = lk::erasure_list(map, limit + 1, overflowed);
          const std::string name = std::string("ber ") + rate.name + ", " + std::to_string(words) +
                                   " words, seed " + std::to_string(seed) + ", e = " +
                                   std::to_string(e);
          checker.run(name, list, limit, e, region++, false);
        }
      }
    }
  }

  const int failed = checker.failed() + (rule_failures ? 1 : 0) + search_failures + bench.errors();
  std::printf("defect: %d passed, %d failed, %llu cycles\n", checker.passed(), failed,
              static_cast<unsigned long long>(bench.cycles()));
  return failed == 0 ? 0 : 1;
}
