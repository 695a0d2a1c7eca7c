// Row-selection testbench
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vtb_defect_top.h"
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
constexpr int kLastProfile = 7;
constexpr uint32_t kRegions = 1024;
constexpr uint32_t kQueueDepth = 8;
#ifdef TB_FOLD_LIMIT
constexpr int kFoldLimit = TB_FOLD_LIMIT;
#else
constexpr int kFoldLimit = 16;
#endif

struct RegionWrite {
  uint32_t pc;
  uint32_t region;
  uint32_t profile;
  uint32_t slot;
};

class Bench {
 public:
  Bench() : top_(new Vtb_defect_top) {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    top_->reg_req_i = 0;
    top_->e_i = 1;
    top_->carve_k_i = 0;
    top_->eval();
    for (int i = 0; i < 4; i++) tick();
    top_->rst_ni = 1;
    top_->eval();
  }
  ~Bench() {
    top_->final();
    delete top_;
  }

  // Settle the inputs at the low phase, let the memory model drive its side, then raise the clock
  void tick() {
    top_->clk_i = 0;
    top_->eval();
    if (memory_) {
      memory_();
      top_->eval();
    }
    Verilated::timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    Verilated::timeInc(1);
    if (top_->select_event_o) events_++;
    if (top_->slot_exhausted_o) exhausted_++;
    if (top_->map_closed_o) closed_cycles_++;
    if (top_->region_wr_valid_o) {
      region_writes_.push_back({top_->region_wr_pc_o, top_->region_wr_idx_o, top_->region_wr_profile_o,
                                top_->region_wr_slot_o});
    }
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

  Vtb_defect_top* top() { return top_; }
  void attach(std::function<void()> memory) { memory_ = std::move(memory); }
  uint64_t cycles() const { return cycles_; }
  uint64_t events() const { return events_; }
  uint64_t exhausted() const { return exhausted_; }
  uint64_t closed_cycles() const { return closed_cycles_; }
  const std::vector<RegionWrite>& region_writes() const { return region_writes_; }
  int errors() const { return errors_; }
  void error() { errors_++; }

 private:
  Vtb_defect_top* top_;
  std::function<void()> memory_;
  uint64_t cycles_ = 0;
  uint64_t events_ = 0;
  uint64_t exhausted_ = 0;
  uint64_t closed_cycles_ = 0;
  std::vector<RegionWrite> region_writes_;
  int errors_ = 0;
};

// Slot class of a mask: the count of enabled rows above the 32 base rows, in steps of 32
int mask_class(const lk::Mask128& mask) {
  const int inline_rows = lk::mask_rows(mask) - 32;
  if (inline_rows <= 0) return 0;
  return inline_rows <= 32 ? 1 : inline_rows <= 64 ? 2 : 3;
}

// A pool of class c hands out slots of 2^(c-1) quarter regions: returned slots first, then the bump
// pointer, and it keeps its last slot for migration
class PoolModel {
 public:
  void configure(int cls, uint32_t base, uint32_t size) {
    units_ = 1u << (cls - 1);
    base_ = base;
    size_ = size;
    bump_ = 0;
    queue_.clear();
  }
  uint32_t available() const { return size_ - bump_ + static_cast<uint32_t>(queue_.size()); }
  uint32_t queued() const { return static_cast<uint32_t>(queue_.size()); }
  bool take(uint32_t& slot) {
    if (available() <= 1) return false;
    if (!queue_.empty()) {
      slot = queue_.front();
      queue_.pop_front();
    } else {
      slot = base_ + bump_ * units_;
      bump_++;
    }
    return true;
  }
  void give(uint32_t slot) {
    const bool handed_out = slot >= base_ && slot < base_ + bump_ * units_ && (slot - base_) % units_ == 0;
    if (handed_out && queue_.size() < kQueueDepth) queue_.push_back(slot);
  }

 private:
  uint32_t units_ = 1;
  uint32_t base_ = 0;
  uint32_t size_ = 0;
  uint32_t bump_ = 0;
  std::deque<uint32_t> queue_;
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
  // With preloaded set, the list is already in the store and pushed is the list it should hold
  void run(const std::string& name, const std::vector<lk::ErasureRecord>& pushed, uint32_t limit,
           int e, uint32_t region, bool from_current, int stated_outcome = -1,
           bool preloaded = false) {
    std::printf("case %s: %zu records %s, limit %u, e = %d\n", name.c_str(), pushed.size(),
                preloaded ? "expected" : "pushed", limit, e);
    bool ok = true;
    auto fail = [&](const char* what) {
      std::printf("  MISMATCH %s\n", what);
      ok = false;
    };

    bench_.top()->e_i = e;
    if (!preloaded && !load_list(bench_, pushed, limit)) {
      fail("register write refused while loading the list");
    }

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
    const int old_profile = current_profile_[pc][region];
    lk::Mask128 start = lk::profile0_mask();
    if (from_current) start = masks[old_profile];
    if (old_profile == kLastProfile) {
      run_refused(name, region, from_current);
      return;
    }

    const lk::SelectResult expect = lk::select_rows(list, overflowed, start, e, kFoldLimit);
    const lk::ProfileChoice choice = lk::choose_profile(expect, masks, installed, list, e);
    const uint32_t expect_code = outcome_code(expect.outcome);
    if (stated_outcome >= 0 && expect_code != static_cast<uint32_t>(stated_outcome)) {
      std::printf("  the C++ selector gives %s where the rule gives %s\n", code_name(expect_code),
                  code_name(stated_outcome));
      ok = false;
    }

    // Slot of the new class, or the old slot when the profile stays
    const int new_class = mask_class(choice.install ? expect.mask : masks[choice.profile]);
    const int old_class = mask_class(masks[old_profile]);
    uint32_t want_slot = assign_slot_;
    bool want_no_slot = false;
    if (pools_on_) {
      if (choice.profile == old_profile) {
        want_slot = current_slot_[pc][region];
      } else {
        want_slot = 0;
        if (new_class != 0) want_no_slot = !pools_[new_class - 1].take(want_slot);
        if (!want_no_slot && old_class != 0) pools_[old_class - 1].give(current_slot_[pc][region]);
      }
    }

    // Start and wait
    const uint64_t events_before = bench_.events();
    const uint64_t exhausted_before = bench_.exhausted();
    const size_t writes_before = bench_.region_writes().size();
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
    const uint32_t moved = (old_profile == got.profile || want_no_slot) ? 0u : 1u;
    if (after_refcount != before_refcount + moved) fail("reference count of the new profile");

    // Check the region write, or its absence when the pool had no slot
    const bool no_slot = (sel_status & LK_DEFECT_SELECT_STATUS_NO_SLOT_MASK) != 0;
    const uint64_t exhausted = bench_.exhausted() - exhausted_before;
    const std::vector<RegionWrite>& writes = bench_.region_writes();
    if (no_slot != want_no_slot) fail("NO_SLOT flag");
    if (exhausted != (want_no_slot ? 1u : 0u)) fail("slot-exhausted pulse");
    if (want_no_slot) {
      if (writes.size() != writes_before) fail("region written although the pool had no slot");
    } else if (writes.size() != writes_before + 1) {
      fail("region writes");
    } else {
      const RegionWrite& w = writes.back();
      if (w.pc != pc || w.region != region || static_cast<int>(w.profile) != got.profile) {
        fail("region write target");
      }
      if (w.slot != want_slot) {
        std::printf("  slot %u, expected %u\n", w.slot, want_slot);
        fail("slot");
      }
    }
    if (!want_no_slot) {
      current_profile_[pc][region] = got.profile;
      current_slot_[pc][region] = want_slot;
    }

    std::printf("  outcome %s (C++ %s), rows %d of %d (C++ %d), folded %d (C++ %d), profile %d%s "
                "(C++ %d%s), %u cycles\n",
                code_name(got.code), code_name(expect_code), lk::mask_rows(got.mask), kRows,
                lk::mask_rows(expect.mask), got.folded, expect.folded, got.profile,
                got.install ? " installed" : "", choice.profile, choice.install ? " installed" : "",
                got.cycles);
    if (pools_on_) {
      std::printf("  class %d, %s\n", new_class,
                  want_no_slot ? "no slot, region stays" : ("slot " + std::to_string(want_slot)).c_str());
    }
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
    if (ok) {
      current_profile_[pc][region] = profile;
      current_slot_[pc][region] = assign_slot_;
    }
    return ok;
  }

  // Move a region back to profile 0 through ASSIGN, as software does to test a profile-7 region again
  bool release(uint32_t region) {
    const uint32_t pc = region % kPcs;
    const bool ok = bench_.write(LK_DEFECT_ASSIGN, region | (pc << LK_DEFECT_ASSIGN_PC_SHIFT));
    if (ok) {
      current_profile_[pc][region] = 0;
      current_slot_[pc][region] = assign_slot_;
    }
    return ok;
  }

  // Pools as software sets them, mirrored in the model
  void set_pools(bool on) { pools_on_ = on; }
  PoolModel& pool(int cls) { return pools_[cls - 1]; }
  int profile_of(uint32_t pc, uint32_t region) const { return current_profile_[pc][region]; }
  uint32_t slot_of(uint32_t pc, uint32_t region) const { return current_slot_[pc][region]; }
  void set_region(uint32_t pc, uint32_t region, int profile, uint32_t slot) {
    current_profile_[pc][region] = profile;
    current_slot_[pc][region] = slot;
  }
  void count(const std::string& name, bool ok) { finish(name, ok); }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  // A region on profile 7 is not solved again: the selection ends at once and nothing moves
  void run_refused(const std::string& name, uint32_t region, bool from_current) {
    bool ok = true;
    auto fail = [&](const char* what) {
      std::printf("  MISMATCH %s\n", what);
      ok = false;
    };
    const uint32_t pc = region % kPcs;
    lk::Mask128 mask_before{};
    for (int w = 0; w < 4; w++) {
      mask_before[w / 2] |= uint64_t{bench_.read(LK_DEFECT_SELECT_MASK(w))} << (32 * (w % 2));
    }
    const uint32_t refcount_before = bench_.read(LK_DEFECT_PROFILE_REFCOUNT(kLastProfile));
    const uint64_t events_before = bench_.events();
    const size_t writes_before = bench_.region_writes().size();
    const uint32_t select = region | (pc << LK_DEFECT_SELECT_PC_SHIFT) |
                            (from_current ? LK_DEFECT_SELECT_FROM_CURRENT_MASK : 0u);
    if (!bench_.write(LK_DEFECT_SELECT, select)) fail("SELECT write refused");
    const uint32_t status = bench_.read(LK_DEFECT_SELECT_STATUS);
    auto field = [&](uint32_t mask, uint32_t shift) { return (status & mask) >> shift; };
    if (status & LK_DEFECT_SELECT_STATUS_BUSY_MASK) fail("still busy after a refusal");
    if (field(LK_DEFECT_SELECT_STATUS_OUTCOME_MASK, LK_DEFECT_SELECT_STATUS_OUTCOME_SHIFT) !=
        LK_SELECT_REFUSED) {
      fail("outcome");
    }
    if (field(LK_DEFECT_SELECT_STATUS_PROFILE_MASK, LK_DEFECT_SELECT_STATUS_PROFILE_SHIFT) !=
        static_cast<uint32_t>(kLastProfile)) {
      fail("profile");
    }
    if (status & (LK_DEFECT_SELECT_STATUS_INSTALLED_MASK | LK_DEFECT_SELECT_STATUS_NO_SLOT_MASK |
                  LK_DEFECT_SELECT_STATUS_FOLDED_MASK)) {
      fail("installed, no-slot or folded field set");
    }
    lk::Mask128 mask_after{};
    for (int w = 0; w < 4; w++) {
      mask_after[w / 2] |= uint64_t{bench_.read(LK_DEFECT_SELECT_MASK(w))} << (32 * (w % 2));
    }
    if (mask_after != mask_before) fail("SELECT_MASK changed");
    if (bench_.read(LK_DEFECT_PROFILE_REFCOUNT(kLastProfile)) != refcount_before) fail("refcount of 7");
    if (bench_.events() != events_before) fail("event pulse");
    if (bench_.region_writes().size() != writes_before) fail("region written");
    std::printf("  region %u of PC %u is on profile 7: refused\n", region, pc);
    finish(name, ok);
  }

  void finish(const std::string& name, bool ok) {
    if (ok) {
      passed_++;
    } else {
      failed_++;
      std::printf("  FAIL %s\n", name.c_str());
    }
  }

  Bench& bench_;
  std::array<std::array<int, kRegions>, kPcs> current_profile_{};
  std::array<std::array<uint32_t, kRegions>, kPcs> current_slot_{};
  std::array<PoolModel, 3> pools_;
  bool pools_on_ = false;
  uint32_t assign_slot_ = 0;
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

  // March settings that cannot start
  expect(bench.read(LK_DEFECT_MARCH_CTRL) == LK_DEFECT_MARCH_CTRL_RESET, true, "MARCH_CTRL reset");
  expect(bench.read(LK_DEFECT_MARCH_STATUS) == LK_DEFECT_MARCH_STATUS_RESET, true, "MARCH_STATUS reset");
  expect(bench.write(LK_DEFECT_MARCH_REGION, kPcs << LK_DEFECT_MARCH_REGION_PC_SHIFT), false,
         "MARCH_REGION with a missing PC accepted");
  bench.write(LK_DEFECT_MARCH_CTRL, 1);
  expect(bench.write(LK_DEFECT_MARCH_START, 1), false, "element of no operation accepted");
  bench.write(LK_DEFECT_MARCH_ELEMENT(0), 7u << LK_DEFECT_MARCH_ELEMENT_NUM_OPS_SHIFT);
  expect(bench.write(LK_DEFECT_MARCH_START, 1), false, "element of seven operations accepted");
  bench.write(LK_DEFECT_MARCH_CTRL, 9);
  expect(bench.write(LK_DEFECT_MARCH_START, 1), false, "nine elements accepted");
  bench.write(LK_DEFECT_MARCH_ELEMENT(0), 0);
  bench.write(LK_DEFECT_MARCH_CTRL, LK_DEFECT_MARCH_CTRL_RESET);
  expect(bench.read(LK_DEFECT_MARCH_STATUS) == 0, true, "a refused start changed MARCH_STATUS");

  // Reserved bits read as zero; region 1000 of PC 0 stays on profile 0
  const uint32_t assign_fields =
      LK_DEFECT_ASSIGN_REGION_MASK | LK_DEFECT_ASSIGN_PC_MASK | LK_DEFECT_ASSIGN_PROFILE_MASK;
  const uint32_t assign_value = ~assign_fields | 1000u;
  expect(bench.write(LK_DEFECT_ASSIGN, assign_value), true, "ASSIGN with reserved bits refused");
  expect(bench.read(LK_DEFECT_ASSIGN) == (assign_value & assign_fields), true,
         "ASSIGN reserved bits read back");
  const uint32_t push_fields = LK_DEFECT_LIST_PUSH_WORD_MASK | LK_DEFECT_LIST_PUSH_COUNT_MASK;
  bench.write(LK_DEFECT_LIST_POS01, 12);
  const uint32_t push_value = ~push_fields | (1u << LK_DEFECT_LIST_PUSH_COUNT_SHIFT) | 77u;
  expect(bench.write(LK_DEFECT_LIST_PUSH, push_value), true, "LIST_PUSH with reserved bits refused");
  expect(bench.read(LK_DEFECT_LIST_PUSH) == (push_value & push_fields), true,
         "LIST_PUSH reserved bits read back");
  expect(bench.write(LK_DEFECT_LIST_CLEAR, 1), true, "clear refused");
  const uint32_t select_fields =
      LK_DEFECT_SELECT_REGION_MASK | LK_DEFECT_SELECT_PC_MASK | LK_DEFECT_SELECT_FROM_CURRENT_MASK;
  const uint32_t select_value = ~select_fields | 1000u;
  expect(bench.write(LK_DEFECT_SELECT, select_value), true, "SELECT with reserved bits refused");
  for (int i = 0; i < 100; i++) bench.tick();
  expect(bench.read(LK_DEFECT_SELECT) == (select_value & select_fields), true,
         "SELECT reserved bits read back");
  expect(bench.read(LK_DEFECT_BOOT_CTRL) == 0 && bench.read(LK_DEFECT_BOOT_STATUS) == 0, true,
         "boot registers after reset");
  expect(bench.write(LK_DEFECT_BOOT_CTRL, 0xFFFFFFFFu), true, "BOOT_CTRL write refused");
  expect(bench.read(LK_DEFECT_BOOT_CTRL) ==
             (LK_DEFECT_BOOT_CTRL_MARCH_MASK | LK_DEFECT_BOOT_CTRL_SELECT_MASK |
              LK_DEFECT_BOOT_CTRL_FILL_MASK | LK_DEFECT_BOOT_CTRL_PC_MASK_MASK),
         true, "BOOT_CTRL reserved bits read back");

  // Boot flows that cannot start
  bench.write(LK_DEFECT_BOOT_RANGE, 3u | (2u << LK_DEFECT_BOOT_RANGE_LAST_SHIFT));
  bench.write(LK_DEFECT_BOOT_CTRL, LK_DEFECT_BOOT_CTRL_FILL_MASK | (1u << LK_DEFECT_BOOT_CTRL_PC_MASK_SHIFT));
  expect(bench.write(LK_DEFECT_BOOT_START, 1), false, "descending boot range accepted");
  bench.write(LK_DEFECT_BOOT_RANGE, 3u | (3u << LK_DEFECT_BOOT_RANGE_LAST_SHIFT));
  bench.write(LK_DEFECT_BOOT_CTRL, LK_DEFECT_BOOT_CTRL_FILL_MASK | (4u << LK_DEFECT_BOOT_CTRL_PC_MASK_SHIFT));
  expect(bench.write(LK_DEFECT_BOOT_START, 1), false, "boot on a missing PC accepted");
  bench.write(LK_DEFECT_BOOT_CTRL, 1u << LK_DEFECT_BOOT_CTRL_PC_MASK_SHIFT);
  expect(bench.write(LK_DEFECT_BOOT_START, 1), false, "boot with no step accepted");
  bench.write(LK_DEFECT_BOOT_CTRL, 0);
  bench.write(LK_DEFECT_BOOT_RANGE, 0);
  expect(bench.read(LK_DEFECT_BOOT_STATUS) == 0, true, "a refused boot start changed BOOT_STATUS");

  // Pool settings need a carve-out around them and no overlap
  expect(bench.write(LK_DEFECT_POOL_CFG(1), 1u << LK_DEFECT_POOL_CFG_SIZE_SHIFT), false,
         "pool outside an empty carve-out accepted");
  expect(bench.read(LK_DEFECT_POOL_CTRL) == LK_DEFECT_POOL_CTRL_RESET, true, "POOL_CTRL reset");
  for (uint32_t c = 1; c <= 3; c++) {
    expect(bench.read(LK_DEFECT_POOL_CFG(c)) == LK_DEFECT_POOL_CFG_RESET, true, "POOL_CFG reset");
    expect(bench.read(LK_DEFECT_POOL_STATUS(c)) == LK_DEFECT_POOL_STATUS_RESET, true, "POOL_STATUS reset");
  }
}


// Raw line store behind the maintenance port, with stuck cells and responses out of order
constexpr int kRawRead = 9;
constexpr int kRawWrite = 10;
constexpr int kDefectSlot = 6;
constexpr int kBlockColumns = 16;
constexpr int kColumnBits = 14;
constexpr int kDataBits = 512;
constexpr int kWordSideband = 32;

struct MarchElement {
  bool down;
  std::vector<uint32_t> ops;
};

struct MarchCase {
  std::string name;
  std::vector<MarchElement> elements;
  uint64_t background = 0;
  uint32_t blocks = 16;
  lk::DefectMap defects;
  uint32_t region = 0;
  uint32_t limit = lk::kDefaultListRecords;
  int e = 1;
  double ready = 0.7;
  int delay_min = 4;
  int delay_span = 40;
  bool reorder = true;
  uint64_t seed = 1;
};

std::vector<MarchElement> march_c_minus() {
  return {{false, {LK_MARCH_W0}},
          {false, {LK_MARCH_R0, LK_MARCH_W1}},
          {false, {LK_MARCH_R1, LK_MARCH_W0}},
          {true, {LK_MARCH_R0, LK_MARCH_W1}},
          {true, {LK_MARCH_R1, LK_MARCH_W0}},
          {false, {LK_MARCH_R0}}};
}

struct Line {
  std::array<uint64_t, 9> lane{};
  void set(int bit, bool value) {
    const uint64_t one = uint64_t{1} << (bit % 64);
    lane[bit / 64] = value ? (lane[bit / 64] | one) : (lane[bit / 64] & ~one);
  }
};

int line_bit(uint16_t pos, uint32_t word) {
  const int half = static_cast<int>(word & 1u);
  if (pos < 256) return 256 * half + pos;
  return kDataBits + kWordSideband * half + (pos - 256);
}

class MemoryModel {
 public:
  MemoryModel(Vtb_defect_top* top, const MarchCase& test, uint32_t pc)
      : top_(top), test_(test), pc_(pc), rng_(test.seed) {
    for (const auto& cell : test.defects.cells) {
      stuck_[cell.word >> 1].push_back({line_bit(cell.pos, cell.word), cell.stuck_value});
    }
  }

  // Drive ready and one response, and carry out the request that the coming edge takes
  void cycle() {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    top_->req_ready_i = unit(rng_) < test_.ready;
    top_->rsp_valid_i = 0;
    std::vector<size_t> ready;
    std::set<uint32_t> blocked;
    for (size_t i = 0; i < pending_.size(); i++) {
      const bool free = !blocked.count(pending_[i].addr);
      blocked.insert(pending_[i].addr);
      if (free && pending_[i].time <= now_) ready.push_back(i);
      if (!test_.reorder && !ready.empty()) break;
    }
    if (!ready.empty()) {
      const size_t pick = test_.reorder ? ready[rng_() % ready.size()] : ready.front();
      const Response& rsp = pending_[pick];
      top_->rsp_valid_i = 1;
      top_->rsp_pc_i = pc_;
      top_->rsp_kind_i = kRawRead;
      top_->rsp_tag_i = rsp.tag;
      top_->rsp_addr_i = rsp.addr;
      for (int w = 0; w < 16; w++) top_->rsp_data_i[w] = uint32_t(rsp.data.lane[w / 2] >> (32 * (w % 2)));
      top_->rsp_sideband_i = rsp.data.lane[8];
      if (pick != 0) reordered++;
      pending_.erase(pending_.begin() + static_cast<long>(pick));
    }
    top_->eval();

    if (top_->req_valid_o && top_->req_ready_i) {
      const uint32_t addr = top_->req_addr_o;
      const uint32_t column = addr & ((1u << kColumnBits) - 1);
      const bool read = top_->req_kind_o == kRawRead;
      if (top_->req_pc_o != pc_ || (addr >> kColumnBits) != test_.region ||
          (top_->req_tag_o >> 3) != kDefectSlot || (!read && top_->req_kind_o != kRawWrite) ||
          column >= test_.blocks * kBlockColumns) {
        bad_requests++;
      }
      if (read) {
        Line data = lines_[column];
        for (const auto& cell : stuck_[column]) data.set(cell.first, cell.second);
        const int64_t delay = test_.delay_min + static_cast<int64_t>(rng_() % (test_.delay_span + 1));
        pending_.push_back({now_ + 1 + delay, addr, static_cast<int>(top_->req_tag_o), data});
      } else {
        Line line;
        for (int w = 0; w < 16; w++) {
          line.lane[w / 2] |= uint64_t{top_->req_data_o[w]} << (32 * (w % 2));
        }
        line.lane[8] = top_->req_sideband_o;
        lines_[column] = line;
      }
      requests++;
    }
    now_++;
  }

  bool idle() const { return pending_.empty(); }

  uint64_t requests = 0;
  uint64_t reordered = 0;
  uint64_t bad_requests = 0;

 private:
  struct Response {
    int64_t time;
    uint32_t addr;
    int tag;
    Line data;
  };

  Vtb_defect_top* top_;
  const MarchCase& test_;
  uint32_t pc_;
  std::mt19937_64 rng_;
  int64_t now_ = 0;
  std::map<uint32_t, Line> lines_;
  std::map<uint32_t, std::vector<std::pair<int, bool>>> stuck_;
  std::deque<Response> pending_;
};

// Run a march through the registers, then select the region's rows from the list it left
bool run_march(Bench& bench, Checker& checker, const MarchCase& test) {
  const uint32_t pc = test.region % kPcs;
  std::printf("case %s: march of %u blocks, %zu stuck cells, region %u of PC %u\n", test.name.c_str(),
              test.blocks, test.defects.cells.size(), test.region, pc);
  bool ok = true;
  auto fail = [&](const std::string& what) {
    std::printf("  MISMATCH %s\n", what.c_str());
    ok = false;
  };

  // Expected list and counts from the defect map
  bool overflowed = false;
  const std::vector<lk::ErasureRecord> all =
      lk::erasure_list(test.defects, lk::kRegionWords, overflowed);
  bool limited = false;
  const std::vector<lk::ErasureRecord> held = lk::erasure_list(test.defects, test.limit, limited);

  // Program the march and the list limit
  bool written = bench.write(LK_DEFECT_LIST_CLEAR, 1) && bench.write(LK_DEFECT_LIST_LIMIT, test.limit);
  written = written && bench.write(LK_DEFECT_MARCH_CTRL,
                                   static_cast<uint32_t>(test.elements.size()) |
                                       ((test.blocks - 1) << LK_DEFECT_MARCH_CTRL_LAST_BLOCK_SHIFT));
  written = written && bench.write(LK_DEFECT_MARCH_BACKGROUND_LO, static_cast<uint32_t>(test.background));
  written = written && bench.write(LK_DEFECT_MARCH_BACKGROUND_HI, static_cast<uint32_t>(test.background >> 32));
  for (size_t e = 0; e < test.elements.size(); e++) {
    uint32_t value = (test.elements[e].down ? LK_DEFECT_MARCH_ELEMENT_DOWN_MASK : 0u) |
                     (static_cast<uint32_t>(test.elements[e].ops.size()) << LK_DEFECT_MARCH_ELEMENT_NUM_OPS_SHIFT);
    for (size_t k = 0; k < test.elements[e].ops.size(); k++) {
      value |= test.elements[e].ops[k] << LK_DEFECT_MARCH_ELEMENT_OP_SHIFT(k);
    }
    written = written && bench.write(LK_DEFECT_MARCH_ELEMENT(e), value);
    if (bench.read(LK_DEFECT_MARCH_ELEMENT(e)) != value) fail("element read back");
  }
  written = written && bench.write(LK_DEFECT_MARCH_REGION, test.region | (pc << LK_DEFECT_MARCH_REGION_PC_SHIFT));
  if (!written) fail("register write refused while programming the march");

  // Start with the model attached
  MemoryModel memory(bench.top(), test, pc);
  bench.attach([&memory]() { memory.cycle(); });
  if (!bench.write(LK_DEFECT_MARCH_START, 1)) fail("MARCH_START refused");

  // Writes that the running march forbids
  if (bench.write(LK_DEFECT_SELECT, test.region | (pc << LK_DEFECT_SELECT_PC_SHIFT))) fail("SELECT accepted during the march");
  if (bench.write(LK_DEFECT_LIST_PUSH, 1u << LK_DEFECT_LIST_PUSH_COUNT_SHIFT)) fail("LIST_PUSH accepted during the march");
  if (bench.write(LK_DEFECT_LIST_CLEAR, 1)) fail("LIST_CLEAR accepted during the march");
  if (bench.write(LK_DEFECT_MARCH_CTRL, 0)) fail("MARCH_CTRL accepted during the march");
  if (bench.write(LK_DEFECT_MARCH_ELEMENT(0), 0x10)) fail("MARCH_ELEMENT accepted during the march");
  if (bench.write(LK_DEFECT_MARCH_START, 1)) fail("second MARCH_START accepted");

  // Wait for done
  uint64_t waited = 0;
  uint32_t status = bench.read(LK_DEFECT_MARCH_STATUS);
  while ((status & LK_DEFECT_MARCH_STATUS_BUSY_MASK) && waited < 40 * kWatchdogCycles) {
    for (int i = 0; i < 256; i++) bench.tick();
    waited += 258;
    status = bench.read(LK_DEFECT_MARCH_STATUS);
  }
  bench.attach(nullptr);
  if (status & LK_DEFECT_MARCH_STATUS_BUSY_MASK) {
    fail("march still busy after " + std::to_string(waited) + " cycles");
    std::printf("  FAIL %s\n", test.name.c_str());
    return false;
  }

  // March results
  uint32_t operations = 4;
  for (const auto& element : test.elements) operations += static_cast<uint32_t>(element.ops.size());
  const uint64_t want_requests = uint64_t{test.blocks} * kBlockColumns * operations;
  if (memory.requests != want_requests) {
    fail("requests " + std::to_string(memory.requests) + ", expected " + std::to_string(want_requests));
  }
  if (memory.bad_requests) fail(std::to_string(memory.bad_requests) + " requests with a wrong PC, region, kind or tag");
  if (!memory.idle()) fail("responses left undelivered");
  if (test.reorder && memory.reordered == 0) fail("no response was returned out of order");
  if (!(status & LK_DEFECT_MARCH_STATUS_DONE_MASK)) fail("MARCH_STATUS.DONE clear");
  if (status & LK_DEFECT_MARCH_STATUS_OVERFLOW_MASK) fail("MARCH_STATUS.OVERFLOW set");
  const uint32_t fail_words = bench.read(LK_DEFECT_MARCH_FAIL_WORDS);
  if (fail_words != all.size()) {
    fail("failing words " + std::to_string(fail_words) + ", expected " + std::to_string(all.size()));
  }
  const uint32_t cycles = bench.read(LK_DEFECT_MARCH_CYCLES);
  std::printf("  %llu requests, %llu responses out of order, %u failing words (model %zu), %u cycles\n",
              static_cast<unsigned long long>(memory.requests),
              static_cast<unsigned long long>(memory.reordered), fail_words, all.size(), cycles);
  if (!ok) std::printf("  FAIL %s\n", test.name.c_str());

  // Select from the list the march left, against the selector fed with the model's list
  std::vector<lk::ErasureRecord> expected = held;
  if (limited) expected.push_back(all[held.size()]);
  checker.run(test.name + ", selection", expected, test.limit, test.e, test.region, false, -1, true);
  return ok;
}

// Release every region that earlier cases moved, so that profiles 1 to 6 are free again
bool release_all(Bench& bench, Checker& checker) {
  bool ok = true;
  for (uint32_t pc = 0; pc < kPcs; pc++) {
    for (uint32_t region = 0; region < kRegions; region++) {
      if (region % kPcs != pc || checker.profile_of(pc, region) == 0) continue;
      ok = ok && checker.release(region);
    }
  }
  return ok && bench.read(LK_DEFECT_PROFILE_BUSY) == LK_DEFECT_PROFILE_BUSY_RESET;
}

// Draw lists until the selector's mask from profile 0 has the wanted slot class
std::vector<lk::ErasureRecord> list_of_class(int cls, int e, uint64_t seed) {
  std::mt19937_64 rng(seed);
  for (int attempt = 0; attempt < 20000; attempt++) {
    std::vector<lk::ErasureRecord> list;
    const int words = 1 + static_cast<int>(rng() % 4);
    for (int w = 0; w < words; w++) {
      std::vector<uint16_t> positions;
      const int erasures = 1 + static_cast<int>(rng() % 2);
      while (static_cast<int>(positions.size()) < erasures) {
        const uint16_t p = static_cast<uint16_t>(rng() % 288);
        if (std::find(positions.begin(), positions.end(), p) == positions.end()) positions.push_back(p);
      }
      std::sort(positions.begin(), positions.end());
      list.push_back(record(static_cast<uint32_t>(w * 32), positions));
    }
    const lk::SelectResult result = lk::select_rows(list, false, lk::profile0_mask(), e);
    if (result.outcome == lk::SelectOutcome::Solved && mask_class(result.mask) == cls) return list;
  }
  return {};
}

uint32_t pool_cfg(uint32_t base, uint32_t size) {
  return base | (size << LK_DEFECT_POOL_CFG_SIZE_SHIFT);
}

// Compare the pool status registers with the model
bool pools_match(Bench& bench, Checker& checker) {
  bool ok = true;
  for (int c = 1; c <= 3; c++) {
    const uint32_t status = bench.read(LK_DEFECT_POOL_STATUS(c));
    const uint32_t available = (status & LK_DEFECT_POOL_STATUS_AVAILABLE_MASK) >> LK_DEFECT_POOL_STATUS_AVAILABLE_SHIFT;
    const uint32_t queued = (status & LK_DEFECT_POOL_STATUS_QUEUED_MASK) >> LK_DEFECT_POOL_STATUS_QUEUED_SHIFT;
    if (available != checker.pool(c).available() || queued != checker.pool(c).queued()) {
      std::printf("  MISMATCH pool %d: %u available, %u queued, model %u and %u\n", c, available, queued,
                  checker.pool(c).available(), checker.pool(c).queued());
      ok = false;
    }
  }
  return ok;
}

// Slot pools through SELECT: bump, keep, exhaustion with the spare kept, return and reuse, classes 2, 3
bool run_pool_cases(Bench& bench, Checker& checker, uint32_t& region) {
  std::printf("case slot pools\n");
  bool ok = true;
  auto expect = [&](bool got, bool want, const char* what) {
    if (got != want) {
      std::printf("  MISMATCH %s\n", what);
      ok = false;
    }
  };
  expect(release_all(bench, checker), true, "releasing the regions of earlier cases");

  // Carve-out of 8 regions, 32 quarter regions
  bench.top()->carve_k_i = 8;
  expect(bench.write(LK_DEFECT_POOL_CFG(1), pool_cfg(0, 3)), true, "pool 1 at quarters 0 to 2 refused");
  expect(bench.write(LK_DEFECT_POOL_CFG(2), pool_cfg(2, 2)), false, "overlapping pool 2 accepted");
  expect(bench.write(LK_DEFECT_POOL_CFG(2), pool_cfg(4, 2)), true, "pool 2 at quarters 4 to 7 refused");
  expect(bench.write(LK_DEFECT_POOL_CFG(3), pool_cfg(8, 7)), false, "pool 3 past the carve-out accepted");
  expect(bench.write(LK_DEFECT_POOL_CFG(3), pool_cfg(4, 1)), false, "pool 3 over pool 2 accepted");
  expect(bench.write(LK_DEFECT_POOL_CFG(3), pool_cfg(8, 2)), true, "pool 3 at quarters 8 to 15 refused");
  expect(bench.read(LK_DEFECT_POOL_CFG(3)) == pool_cfg(8, 2), true, "POOL_CFG(3) read back");
  checker.pool(1).configure(1, 0, 3);
  checker.pool(2).configure(2, 4, 2);
  checker.pool(3).configure(3, 8, 2);

  // Enabling checks the carve-out again
  bench.top()->carve_k_i = 3;
  expect(bench.write(LK_DEFECT_POOL_CTRL, 1), false, "pools past a smaller carve-out enabled");
  bench.top()->carve_k_i = 8;
  expect(bench.write(LK_DEFECT_POOL_CTRL, 1), true, "pools refused");
  expect(bench.write(LK_DEFECT_POOL_CFG(1), pool_cfg(0, 2)), false, "pool change while enabled accepted");
  checker.set_pools(true);
  expect(pools_match(bench, checker), true, "pool status after enable");

  // Class 1 masks come from e = 0, because with e = 1 a single erasure already needs over 32 rows
  const std::vector<lk::ErasureRecord> class1 = list_of_class(1, 0, 5);
  const std::vector<lk::ErasureRecord> class2 = list_of_class(2, 1, 6);
  const std::vector<lk::ErasureRecord> fails = {record(42, {1, 16, 17})};
  if (class1.empty() || class2.empty()) {
    std::printf("  no list of class 1 or 2 found\n");
    ok = false;
  }
  const uint32_t a = region++, b = region++, c = region++, d = region++, f = region++, g = region++;
  const uint32_t limit = lk::kDefaultListRecords;
  const uint64_t exhausted_before = bench.exhausted();

  checker.run("pool: class 1 from the bump pointer", class1, limit, 0, a, false);
  checker.run("pool: same profile keeps its slot", class1, limit, 0, a, false);
  checker.run("pool: second class 1 slot", class1, limit, 0, b, false);
  checker.run("pool: spare kept, no slot", class1, limit, 0, c, false);
  const uint32_t events = bench.read(LK_DEFECT_POOL_EVENT);
  expect(events == 1u, true, "POOL_EVENT after the class 1 miss");
  expect(checker.profile_of(c % kPcs, c) == 0, true, "model moved the region without a slot");
  checker.run("pool: move to profile 0 returns the slot", {}, limit, 1, a, false);
  expect(pools_match(bench, checker), true, "pool status after the return");
  expect(checker.pool(1).queued() == 1, true, "model queue after the return");
  checker.run("pool: queued slot reused", class1, limit, 0, c, false);
  checker.run("pool: class 2", class2, limit, 1, d, false);
  checker.run("pool: profile 7 takes class 3", fails, limit, 1, f, false, LK_SELECT_SOLVE_FAILED);
  checker.run("pool: class 3 spare kept", fails, limit, 1, g, false, LK_SELECT_SOLVE_FAILED);
  checker.run("pool: profile 7 region refused", class1, limit, 1, f, false);
  expect(pools_match(bench, checker), true, "pool status at the end");
  expect(bench.exhausted() - exhausted_before == 2, true, "two slot-exhausted pulses");
  expect(bench.read(LK_DEFECT_POOL_EVENT) == 5u, true, "POOL_EVENT after the class 3 miss");
  expect(bench.write(LK_DEFECT_POOL_EVENT, 0x77u), true, "POOL_EVENT clear refused");
  expect(bench.read(LK_DEFECT_POOL_EVENT) == 0, true, "POOL_EVENT not cleared");
  std::printf("  slots: a %u, b %u, c %u, d %u, f %u\n", checker.slot_of(a % kPcs, a),
              checker.slot_of(b % kPcs, b), checker.slot_of(c % kPcs, c), checker.slot_of(d % kPcs, d),
              checker.slot_of(f % kPcs, f));
  checker.count("slot pool registers", ok);
  return ok;
}

// Lines of every PC behind the maintenance port, with stuck cells in the tested regions
class BootMemory {
 public:
  BootMemory(Vtb_defect_top* top, double ready, int delay, uint64_t seed)
      : top_(top), ready_(ready), delay_(delay), rng_(seed) {}

  static uint64_t key(uint32_t pc, uint32_t line) { return (uint64_t{pc} << 32) | line; }

  void add_defects(uint32_t pc, uint32_t region, const lk::DefectMap& map) {
    for (const auto& cell : map.cells) {
      const uint32_t line = (region << kColumnBits) | (cell.word >> 1);
      stuck_[key(pc, line)].push_back({line_bit(cell.pos, cell.word), cell.stuck_value});
    }
  }

  // Answer reads in order after a fixed delay, and store writes
  void cycle() {
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    top_->req_ready_i = unit(rng_) < ready_;
    top_->rsp_valid_i = 0;
    if (!pending_.empty() && pending_.front().time <= now_) {
      const Response& rsp = pending_.front();
      top_->rsp_valid_i = 1;
      top_->rsp_pc_i = rsp.pc;
      top_->rsp_kind_i = kRawRead;
      top_->rsp_tag_i = rsp.tag;
      top_->rsp_addr_i = rsp.line;
      for (int w = 0; w < 16; w++) top_->rsp_data_i[w] = uint32_t(rsp.data.lane[w / 2] >> (32 * (w % 2)));
      top_->rsp_sideband_i = rsp.data.lane[8];
      pending_.pop_front();
    }
    top_->eval();

    if (top_->req_valid_o && top_->req_ready_i) {
      const uint32_t pc = top_->req_pc_o;
      const uint32_t line = top_->req_addr_o;
      const bool read = top_->req_kind_o == kRawRead;
      if (pc >= kPcs || (top_->req_tag_o >> 3) != kDefectSlot || (!read && top_->req_kind_o != kRawWrite)) {
        bad_requests++;
      }
      if (read) {
        Line data = lines_[key(pc, line)];
        auto cells = stuck_.find(key(pc, line));
        if (cells != stuck_.end()) {
          for (const auto& cell : cells->second) data.set(cell.first, cell.second);
        }
        pending_.push_back({now_ + 1 + delay_, pc, line, static_cast<int>(top_->req_tag_o), data});
        reads++;
      } else {
        Line written;
        bool zero = true;
        for (int w = 0; w < 16; w++) {
          written.lane[w / 2] |= uint64_t{top_->req_data_o[w]} << (32 * (w % 2));
          zero = zero && top_->req_data_o[w] == 0;
        }
        written.lane[8] = top_->req_sideband_o;
        zero = zero && written.lane[8] == 0;
        lines_[key(pc, line)] = written;
        if (zero) zero_writes[key(pc, line)]++;
        writes++;
      }
    }
    now_++;
  }

  bool idle() const { return pending_.empty(); }
  bool zero(uint32_t pc, uint32_t line) const {
    auto it = lines_.find(key(pc, line));
    if (it == lines_.end()) return false;
    for (uint64_t lane : it->second.lane) {
      if (lane != 0) return false;
    }
    return true;
  }

  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t bad_requests = 0;
  std::unordered_map<uint64_t, uint32_t> zero_writes;

 private:
  struct Response {
    int64_t time;
    uint32_t pc;
    uint32_t line;
    int tag;
    Line data;
  };

  Vtb_defect_top* top_;
  double ready_;
  int delay_;
  std::mt19937_64 rng_;
  int64_t now_ = 0;
  std::unordered_map<uint64_t, Line> lines_;
  std::unordered_map<uint64_t, std::vector<std::pair<int, bool>>> stuck_;
  std::deque<Response> pending_;
};

struct BootCase {
  std::string name;
  std::vector<MarchElement> elements;
  uint64_t background = 0x0F0F0F0F0F0F0F0Full;
  uint32_t blocks = 4;
  uint32_t pc_mask = 3;
  uint32_t first = 0;
  uint32_t last = 0;
  double ber = 3e-4;
  int e = 1;
  uint64_t seed = 1;
  double ready = 0.8;
  int delay = 6;
  uint32_t carve_k = 16;
  std::array<std::array<uint32_t, 2>, 3> pools{};
};

// Run the boot flow and check every region's test, selection, slot and zero fill against the models
bool run_boot(Bench& bench, Checker& checker, const BootCase& test) {
  std::printf("case %s: regions %u to %u of PC mask 0x%x, %u blocks\n", test.name.c_str(), test.first,
              test.last, test.pc_mask, test.blocks);
  bool ok = true;
  auto fail = [&](const std::string& what) {
    std::printf("  MISMATCH %s\n", what.c_str());
    ok = false;
  };

  // Pools, the march and the boot range
  bench.top()->carve_k_i = test.carve_k;
  bench.top()->e_i = test.e;
  // Empty every pool first, so that the new places are checked against empty pools only
  bool written = bench.write(LK_DEFECT_POOL_CTRL, 0);
  for (int c = 1; c <= 3; c++) written = written && bench.write(LK_DEFECT_POOL_CFG(c), 0);
  for (int c = 1; c <= 3; c++) {
    written = written && bench.write(LK_DEFECT_POOL_CFG(c), pool_cfg(test.pools[c - 1][0], test.pools[c - 1][1]));
    checker.pool(c).configure(c, test.pools[c - 1][0], test.pools[c - 1][1]);
  }
  written = written && bench.write(LK_DEFECT_POOL_CTRL, 1);
  checker.set_pools(true);
  written = written && bench.write(LK_DEFECT_LIST_CLEAR, 1);
  written = written && bench.write(LK_DEFECT_LIST_LIMIT, lk::kDefaultListRecords);
  written = written && bench.write(LK_DEFECT_MARCH_CTRL, static_cast<uint32_t>(test.elements.size()) |
                                                            ((test.blocks - 1) << LK_DEFECT_MARCH_CTRL_LAST_BLOCK_SHIFT));
  written = written && bench.write(LK_DEFECT_MARCH_BACKGROUND_LO, static_cast<uint32_t>(test.background));
  written = written && bench.write(LK_DEFECT_MARCH_BACKGROUND_HI, static_cast<uint32_t>(test.background >> 32));
  for (size_t e = 0; e < test.elements.size(); e++) {
    uint32_t value = (test.elements[e].down ? LK_DEFECT_MARCH_ELEMENT_DOWN_MASK : 0u) |
                     (static_cast<uint32_t>(test.elements[e].ops.size()) << LK_DEFECT_MARCH_ELEMENT_NUM_OPS_SHIFT);
    for (size_t k = 0; k < test.elements[e].ops.size(); k++) {
      value |= test.elements[e].ops[k] << LK_DEFECT_MARCH_ELEMENT_OP_SHIFT(k);
    }
    written = written && bench.write(LK_DEFECT_MARCH_ELEMENT(e), value);
  }
  written = written && bench.write(LK_DEFECT_BOOT_RANGE, test.first | (test.last << LK_DEFECT_BOOT_RANGE_LAST_SHIFT));
  written = written && bench.write(LK_DEFECT_BOOT_CTRL, LK_DEFECT_BOOT_CTRL_MARCH_MASK | LK_DEFECT_BOOT_CTRL_SELECT_MASK |
                                                           LK_DEFECT_BOOT_CTRL_FILL_MASK |
                                                           (test.pc_mask << LK_DEFECT_BOOT_CTRL_PC_MASK_SHIFT));
  if (!written) fail("register write refused while programming the boot flow");

  // Profiles and references as the model sees them at the start
  std::array<lk::Mask128, kProfiles> masks;
  for (int p = 0; p < kProfiles; p++) masks[p] = read_mask(bench, p);
  std::array<int, kProfiles> refcount{};
  for (uint32_t pc = 0; pc < kPcs; pc++) {
    for (uint32_t region = 0; region < kRegions; region++) refcount[checker.profile_of(pc, region)]++;
  }

  // Expected outcome of every region in boot order
  struct Expected {
    uint32_t pc;
    uint32_t region;
    bool moves;
    int profile;
    uint32_t slot;
    int cls;
  };
  std::vector<Expected> expected;
  BootMemory memory(bench.top(), test.ready, test.delay, test.seed);
  std::vector<RegionWrite> want_writes;
  for (uint32_t pc = 0; pc < kPcs; pc++) {
    if (!((test.pc_mask >> pc) & 1u)) continue;
    for (uint32_t region = test.first; region <= test.last; region++) {
      const lk::DefectMap map = lk::draw_defects(test.seed * 7919 + pc * 1024 + region, test.ber,
                                                 test.blocks * kBlockColumns * 2, 0.0);
      memory.add_defects(pc, region, map);
      bool overflowed = false;
      const std::vector<lk::ErasureRecord> list = lk::erasure_list(map, lk::kDefaultListRecords, overflowed);
      const int old_profile = checker.profile_of(pc, region);
      Expected want{pc, region, false, old_profile, checker.slot_of(pc, region), 0};
      if (old_profile != kLastProfile) {
        std::array<bool, kProfiles> installed;
        for (int p = 0; p < kProfiles; p++) installed[p] = p == 0 || p == kLastProfile || refcount[p] > 0;
        const lk::SelectResult result = lk::select_rows(list, overflowed, lk::profile0_mask(), test.e, kFoldLimit);
        const lk::ProfileChoice choice = lk::choose_profile(result, masks, installed, list, test.e);
        if (choice.install) masks[choice.profile] = result.mask;
        const int new_class = mask_class(masks[choice.profile]);
        const int old_class = mask_class(masks[old_profile]);
        uint32_t slot = checker.slot_of(pc, region);
        bool no_slot = false;
        if (choice.profile != old_profile) {
          slot = 0;
          if (new_class != 0) no_slot = !checker.pool(new_class).take(slot);
          if (!no_slot && old_class != 0) checker.pool(old_class).give(checker.slot_of(pc, region));
        }
        if (!no_slot) {
          refcount[old_profile]--;
          refcount[choice.profile]++;
          checker.set_region(pc, region, choice.profile, slot);
          want = {pc, region, true, choice.profile, slot, 0};
          want_writes.push_back({pc, region, static_cast<uint32_t>(choice.profile), slot});
        }
        std::printf("  PC %u region %u: %zu records, %s, profile %d%s, %s\n", pc, region, list.size(),
                    lk::outcome_name(result.outcome), choice.profile, choice.install ? " installed" : "",
                    no_slot ? "no slot" : ("slot " + std::to_string(slot)).c_str());
      }
      want.cls = mask_class(masks[want.profile]);
      expected.push_back(want);
    }
  }

  // Start with the memory attached, and watch the progress
  const uint64_t closed_before = bench.closed_cycles();
  const size_t writes_before = bench.region_writes().size();
  if (bench.top()->map_closed_o) fail("map closed before the boot flow");
  bench.attach([&memory]() { memory.cycle(); });
  if (!bench.write(LK_DEFECT_BOOT_START, 1)) fail("BOOT_START refused");
  if (!bench.top()->map_closed_o) fail("map open while the boot flow runs");

  // Writes that the running boot flow forbids, and the one it allows
  if (bench.write(LK_DEFECT_SELECT, test.first)) fail("SELECT accepted during the boot flow");
  if (bench.write(LK_DEFECT_ASSIGN, test.first)) fail("ASSIGN accepted during the boot flow");
  if (bench.write(LK_DEFECT_POOL_CTRL, 0)) fail("POOL_CTRL accepted during the boot flow");
  if (bench.write(LK_DEFECT_BOOT_START, 1)) fail("second BOOT_START accepted");
  if (bench.write(LK_DEFECT_MARCH_START, 1)) fail("MARCH_START accepted during the boot flow");
  if (!bench.write(LK_DEFECT_SELECT_EVENT, 0)) fail("SELECT_EVENT refused during the boot flow");

  std::vector<std::pair<uint32_t, uint32_t>> seen;
  uint32_t steps_seen = 0;
  uint64_t waited = 0;
  uint32_t status = bench.read(LK_DEFECT_BOOT_STATUS);
  while ((status & LK_DEFECT_BOOT_STATUS_BUSY_MASK) && waited < 400 * kWatchdogCycles) {
    const uint32_t pc = (status & LK_DEFECT_BOOT_STATUS_PC_MASK) >> LK_DEFECT_BOOT_STATUS_PC_SHIFT;
    const uint32_t region = (status & LK_DEFECT_BOOT_STATUS_REGION_MASK) >> LK_DEFECT_BOOT_STATUS_REGION_SHIFT;
    steps_seen |= 1u << ((status & LK_DEFECT_BOOT_STATUS_STEP_MASK) >> LK_DEFECT_BOOT_STATUS_STEP_SHIFT);
    if (seen.empty() || seen.back() != std::make_pair(pc, region)) seen.push_back({pc, region});
    if (!bench.top()->map_closed_o) fail("map open while BOOT_STATUS.BUSY is set");
    for (int i = 0; i < 200; i++) bench.tick();
    waited += 202;
    status = bench.read(LK_DEFECT_BOOT_STATUS);
  }
  for (int i = 0; i < 64; i++) bench.tick();
  bench.attach(nullptr);
  bench.top()->rsp_valid_i = 0;
  bench.top()->req_ready_i = 0;
  if (status & LK_DEFECT_BOOT_STATUS_BUSY_MASK) {
    fail("boot flow still busy after " + std::to_string(waited) + " cycles");
    checker.count(test.name, false);
    return false;
  }

  // Status, progress and the map gate
  const uint32_t count = bench.read(LK_DEFECT_BOOT_COUNT);
  const uint32_t cycles = bench.read(LK_DEFECT_BOOT_CYCLES);
  if (!(status & LK_DEFECT_BOOT_STATUS_DONE_MASK)) fail("BOOT_STATUS.DONE clear");
  if (count != expected.size()) fail("BOOT_COUNT " + std::to_string(count));
  if (bench.top()->map_closed_o) fail("map still closed after the boot flow");
  const uint64_t closed = bench.closed_cycles() - closed_before;
  if (closed + 1 < cycles || closed > cycles + 1) {
    fail("map closed for " + std::to_string(closed) + " cycles, boot took " + std::to_string(cycles));
  }
  std::vector<std::pair<uint32_t, uint32_t>> order;
  for (const Expected& want : expected) order.push_back({want.pc, want.region});
  if (seen != order) fail("progress in BOOT_STATUS does not follow the regions in order");
  if (steps_seen != 0xEu) fail("BOOT_STATUS.STEP did not show march, select and fill");

  // Assignments, slots and installed masks
  const std::vector<RegionWrite> writes(bench.region_writes().begin() + static_cast<long>(writes_before),
                                        bench.region_writes().end());
  if (writes.size() != want_writes.size()) {
    fail("region writes " + std::to_string(writes.size()) + ", expected " + std::to_string(want_writes.size()));
  } else {
    for (size_t i = 0; i < writes.size(); i++) {
      const RegionWrite& got = writes[i];
      const RegionWrite& want = want_writes[i];
      if (got.pc != want.pc || got.region != want.region || got.profile != want.profile || got.slot != want.slot) {
        std::printf("  region write %zu: PC %u region %u profile %u slot %u, expected %u %u %u %u\n", i, got.pc,
                    got.region, got.profile, got.slot, want.pc, want.region, want.profile, want.slot);
        ok = false;
      }
    }
  }
  for (int p = 1; p < kLastProfile; p++) {
    if (refcount[p] > 0 && read_mask(bench, p) != masks[p]) fail("mask of profile " + std::to_string(p));
  }
  if (!pools_match(bench, checker)) ok = false;

  // Every data column of each region and every column of its slot written once with zeros
  uint32_t operations = 4;
  for (const auto& element : test.elements) operations += static_cast<uint32_t>(element.ops.size());
  uint64_t want_zero_writes = 0;
  uint32_t missing = 0;
  for (const Expected& want : expected) {
    const uint32_t region_lines = 1u << kColumnBits;
    for (uint32_t column = 0; column < region_lines; column++) {
      const uint32_t line = (want.region << kColumnBits) | column;
      auto it = memory.zero_writes.find(BootMemory::key(want.pc, line));
      if (it == memory.zero_writes.end() || it->second != 1 || !memory.zero(want.pc, line)) missing++;
    }
    want_zero_writes += region_lines;
    if (want.cls != 0) {
      // Slot s of the carve-out starts at row 16 (1024 - K) + 4 s and covers 4, 8 or 16 rows
      const uint32_t slot_row = 16 * (kRegions - test.carve_k) + 4 * want.slot;
      const uint32_t rows = 4u << (want.cls - 1);
      for (uint32_t row = slot_row; row < slot_row + rows; row++) {
        for (uint32_t column = 0; column < 1024; column++) {
          const uint32_t line = (row << 10) | column;
          auto it = memory.zero_writes.find(BootMemory::key(want.pc, line));
          if (it == memory.zero_writes.end() || it->second != 1 || !memory.zero(want.pc, line)) missing++;
        }
      }
      want_zero_writes += rows * 1024;
    }
  }
  uint64_t zero_writes = 0;
  for (const auto& entry : memory.zero_writes) zero_writes += entry.second;
  if (missing) fail(std::to_string(missing) + " lines not written exactly once with zeros");
  if (zero_writes != want_zero_writes) {
    fail("zero writes " + std::to_string(zero_writes) + ", expected " + std::to_string(want_zero_writes));
  }
  const uint64_t march_requests = uint64_t{test.blocks} * kBlockColumns * operations * expected.size();
  if (memory.reads + memory.writes != march_requests + want_zero_writes) {
    fail("requests " + std::to_string(memory.reads + memory.writes) + ", expected " +
         std::to_string(march_requests + want_zero_writes));
  }
  if (memory.bad_requests) fail(std::to_string(memory.bad_requests) + " requests with a wrong PC, kind or tag");
  if (!memory.idle()) fail("responses left undelivered");

  std::printf("  %u regions in %u cycles, %u per region; %llu march requests, %llu zero writes\n", count, cycles,
              count ? cycles / count : 0, static_cast<unsigned long long>(march_requests),
              static_cast<unsigned long long>(zero_writes));
  std::printf("  last region: march %u cycles, selection %u cycles\n", bench.read(LK_DEFECT_MARCH_CYCLES),
              bench.read(LK_DEFECT_SELECT_CYCLES));
  checker.count(test.name, ok);
  return ok;
}
}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  setvbuf(stdout, nullptr, _IOLBF, 0);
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

  // Split the run into parts that can run side by side: --part select (selection, march and random
  // regions), --part boot (refusal, pools and the short boot cases) and --part duration (the whole-region
  // boot). Without --part every case runs. --boot-only is the boot and duration parts together.
  bool run_select = true;
  bool run_boot_cases = true;
  bool run_duration = true;
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    const std::string part = (arg == "--part" && i + 1 < argc) ? argv[i + 1] : "";
    if (arg == "--boot-only") run_select = false;
    if (!part.empty()) {
      run_select = part == "select";
      run_boot_cases = part == "boot";
      run_duration = part == "duration";
      std::printf("part %s\n", part.c_str());
    }
  }
  int march_failures = 0;
  if (run_select) {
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

    // March and selection through the registers, on shortened regions with stuck cells
    std::printf("march cases\n");
    {
      auto stuck = [](std::vector<lk::DefectMap::Cell> cells) {
        std::sort(cells.begin(), cells.end(), [](const auto& x, const auto& y) {
          return x.word != y.word ? x.word < y.word : x.pos < y.pos;
        });
        lk::DefectMap map;
        map.cells = cells;
        return map;
      };
      std::vector<MarchCase> cases;
      MarchCase test;
      test.name = "March C-, directed stuck cells, in order";
      test.elements = march_c_minus();
      test.background = 0x0123456789ABCDEFull;
      test.defects = stuck({{0, 3, true, false},
                            {1, 287, false, false},
                            {77, 100, false, false},
                            {77, 130, true, false},
                            {300, 260, true, false},
                            {511, 255, false, false}});
      test.reorder = false;
      test.ready = 1.0;
      test.delay_span = 0;
      cases.push_back(test);

      test.name = "March C-, ber 1e-4, out of order";
      test.blocks = 64;
      test.background = 0x5A5AA5A55A5AA5A5ull;
      test.defects = lk::draw_defects(31, 1e-4, test.blocks * kBlockColumns * 2, 0.0);
      test.reorder = true;
      test.ready = 0.7;
      test.delay_span = 60;
      test.seed = 31;
      cases.push_back(test);

      test.name = "March C-, ber 3e-4, e = 0, out of order";
      test.blocks = 48;
      test.background = ~uint64_t{0};
      test.defects = lk::draw_defects(32, 3e-4, test.blocks * kBlockColumns * 2, 0.0);
      test.e = 0;
      test.seed = 32;
      cases.push_back(test);

      test.name = "scan only, list limit 16, out of order";
      test.elements.clear();
      test.blocks = 32;
      test.background = 0;
      test.defects = lk::draw_defects(33, 1e-3, test.blocks * kBlockColumns * 2, 0.0);
      test.limit = 16;
      test.e = 1;
      test.seed = 33;
      cases.push_back(test);

      for (MarchCase& c : cases) {
        c.region = region++;
        if (!run_march(bench, checker, c)) march_failures++;
      }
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

  }

  // A region on profile 7 is refused until software moves it
  if (run_boot_cases) {
    std::printf("refusal cases\n");
    {
      const uint32_t target = region++;
      checker.run("solve fails, region takes profile 7", {record(42, {1, 16, 17})}, limit, 1, target, false,
                  LK_SELECT_SOLVE_FAILED);
      checker.run("profile 7 region selected again", {record(40, {100})}, limit, 1, target, false);
      checker.run("profile 7 region selected from its current profile", {record(40, {100})}, limit, 1, target,
                  true);
      checker.count("profile 7 region released through ASSIGN", checker.release(target));
      checker.run("released region selected again", {record(40, {100})}, limit, 1, target, false,
                  LK_SELECT_SOLVED);
    }

    // Slot pools, then the boot flow with its zero fill
    std::printf("pool cases\n");
    run_pool_cases(bench, checker, region);

    std::printf("boot cases\n");
  }
  if (run_boot_cases || run_duration) {
    BootCase boot;
    boot.name = "boot flow, March C-, 2 regions of 2 PCs";
    boot.elements = march_c_minus();
    boot.first = region;
    boot.last = region + 1;
    region += 2;
    boot.pools = {{{0, 16}, {16, 8}, {32, 8}}};
    boot.e = 0;
    boot.seed = 41;
    if (run_boot_cases) run_boot(bench, checker, boot);

    boot.name = "boot flow, scan only, ber 2e-3, 2 regions of PC 1";
    boot.elements.clear();
    boot.pc_mask = 2;
    boot.first = region;
    boot.last = region + 1;
    region += 2;
    boot.ber = 2e-3;
    boot.e = 1;
    boot.blocks = 8;
    boot.carve_k = 12;
    boot.pools = {{{40, 4}, {4, 4}, {12, 7}}};
    boot.ready = 0.6;
    boot.seed = 42;
    if (run_boot_cases) run_boot(bench, checker, boot);

    boot.name = "boot duration, whole region, March C-, PC 0";
    boot.elements = march_c_minus();
    boot.pc_mask = 1;
    boot.first = region;
    boot.last = region;
    region++;
    boot.ber = 1e-5;
    boot.blocks = 1024;
    boot.carve_k = 64;
    boot.pools = {{{0, 64}, {64, 32}, {128, 32}}};
    boot.ready = 1.0;
    boot.delay = 10;
    boot.seed = 43;
    if (run_duration) run_boot(bench, checker, boot);
  }

  const int failed =
      checker.failed() + (rule_failures ? 1 : 0) + search_failures + march_failures + bench.errors();
  std::printf("defect: %d passed, %d failed, %llu cycles\n", checker.passed(), failed,
              static_cast<unsigned long long>(bench.cycles()));
  return failed == 0 ? 0 : 1;
}
