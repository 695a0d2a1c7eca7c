// Row-selection testbench
#include <algorithm>
#include <array>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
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
#include "ols_codec.h"
#include "ols_select.h"
#include "sw/lk_hbmc_regs.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

// Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
void stop_here() {
  const char* stop = std::getenv("LK_STOP_ON_FAIL");
  if (stop == nullptr || std::strcmp(stop, "1") != 0) return;
  std::printf("defect: stopped at the first failure\n");
  std::fflush(stdout);
  std::exit(1);
}

void print_failure(const char* format, ...) __attribute__((format(printf, 1, 2)));
void print_failure(const char* format, ...) {
  std::va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  stop_here();
}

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
  uint64_t cycle;
};

// Check-column invalidate as the PC takes it
struct Invalidate {
  uint32_t pc;
  uint32_t slot;
  uint32_t cls;
  uint64_t raised;
  uint64_t accepted;
};

constexpr uint32_t kPcMask = (1u << kPcs) - 1;

class Bench {
 public:
  Bench() : top_(new Vtb_defect_top) {
    Verilated::assertOn(false);
    top_->clk_i = 0;
    top_->rst_ni = 0;
    Verilated::assertOn(true);
    top_->reg_req_i = 0;
    top_->e_i = 1;
    top_->carve_k_i = 0;
    top_->persist_valid_i = 0;
    top_->migrate_ready_i = 0;
    top_->switch_valid_i = 0;
    top_->release_valid_i = 0;
    top_->inval_ready_i = 0;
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
    const uint32_t ready = drive_invalidate();
    Verilated::timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    Verilated::timeInc(1);
    watch_reuse();
    if (inval_pending_) {
      if ((inval_valid_ & ready) != 0) {
        inval_.accepted = cycles_;
        invalidates_.push_back(inval_);
        inval_pending_ = false;
      } else {
        inval_waited_++;
      }
    }
    if (top_->select_event_o) events_++;
    if (top_->slot_exhausted_o) exhausted_++;
    if (top_->map_closed_o) closed_cycles_++;
    if (top_->region_wr_valid_o) {
      region_writes_.push_back({top_->region_wr_pc_o, top_->region_wr_idx_o, top_->region_wr_profile_o,
                                top_->region_wr_slot_o, cycles_});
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

    // Leave the cycle that the APB bridge spends between a reply and the next setup phase, because the
    // unit never sees requests closer together than every third cycle
    tick();
    return rsp;
  }
  bool write(uint32_t addr, uint32_t data) {
    return ((transfer(true, addr, data) >> kRspErrorBit) & 1u) == 0;
  }
  uint32_t read(uint32_t addr) {
    const uint64_t rsp = transfer(false, addr, 0);
    if ((rsp >> kRspErrorBit) & 1u) {
      print_failure("  read of 0x%04x returned an error\n", addr);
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

  // Invalidates: ready stays low for stall cycles after a request appears, and the other PCs' ready is
  // high meanwhile, so that only the named PC can take it
  void set_stall(uint64_t cycles) { inval_stall_ = cycles; }
  bool inval_pending() const { return inval_pending_; }
  const Invalidate& pending_invalidate() const { return inval_; }
  const std::vector<Invalidate>& invalidates() const { return invalidates_; }
  int inval_errors() const { return inval_errors_; }

 private:
  // Track the request before the edge, check that it is held, and drive ready
  uint32_t drive_invalidate() {
    if (!top_->rst_ni) {
      inval_pending_ = false;
      top_->inval_ready_i = 0;
      return 0;
    }
    const uint32_t valid = top_->inval_valid_o;
    if (valid & (valid - 1)) inval_error("invalidate raised on more than one PC");
    if (valid != 0) {
      uint32_t pc = 0;
      while (!((valid >> pc) & 1u)) pc++;
      if (!inval_pending_) {
        inval_ = {pc, top_->inval_slot_o, top_->inval_class_o, cycles_, 0};
        inval_valid_ = valid;
        inval_pending_ = true;
        inval_waited_ = 0;
      } else if (valid != inval_valid_ || top_->inval_slot_o != inval_.slot || top_->inval_class_o != inval_.cls) {
        inval_error("invalidate changed before ready");
      }
    } else if (inval_pending_) {
      inval_error("invalidate dropped before ready");
      inval_pending_ = false;
    }
    const uint32_t ready = (inval_pending_ && inval_waited_ >= inval_stall_) ? valid : (~valid & kPcMask);
    top_->inval_ready_i = ready;
    top_->eval();
    return ready;
  }

  // A slot that waits for its invalidate must not reach a region or a migration order
  void watch_reuse() {
    if (!inval_pending_ || inval_.slot == 0) return;
    if (top_->region_wr_valid_o && top_->region_wr_slot_o == inval_.slot) {
      inval_error("slot written to a region while its invalidate waits");
    }
    if (top_->migrate_valid_o && top_->migrate_new_slot_o == inval_.slot) {
      inval_error("slot ordered for a migration while its invalidate waits");
    }
  }

  void inval_error(const char* what) {
    std::printf("  INVALIDATE %s (cycle %llu, PC %u, slot %u)\n", what, static_cast<unsigned long long>(cycles_),
                inval_.pc, inval_.slot);
    inval_errors_++;

    // Stop only where the run counts these errors, which the short fold-limit run does not
    if (kFoldLimit >= 16) stop_here();
  }

  Vtb_defect_top* top_;
  std::function<void()> memory_;
  uint64_t cycles_ = 0;
  uint64_t events_ = 0;
  uint64_t exhausted_ = 0;
  uint64_t closed_cycles_ = 0;
  std::vector<RegionWrite> region_writes_;
  int errors_ = 0;
  uint64_t inval_stall_ = 0;
  uint64_t inval_waited_ = 0;
  bool inval_pending_ = false;
  uint32_t inval_valid_ = 0;
  Invalidate inval_{};
  std::vector<Invalidate> invalidates_;
  int inval_errors_ = 0;
};

// Slot class of a mask: the count of enabled rows above the 32 base rows, in steps of 32
int mask_class(const lk::Mask128& mask) {
  const int inline_rows = lk::mask_rows(mask) - 32;
  if (inline_rows <= 0) return 0;
  return inline_rows <= 32 ? 1 : inline_rows <= 64 ? 2 : 3;
}

// A pool of class c hands out slots of 2^(c-1) quarter regions: returned slots first, then the bump
// pointer, and it keeps its last slot for migration. Its free queue holds every slot it handed out.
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
  bool take(uint32_t& slot, bool spare = false) {
    if (available() <= (spare ? 0u : 1u)) return false;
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
    if (handed_out && queue_.size() < bump_) queue_.push_back(slot);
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
      print_failure("  MISMATCH %s\n", what);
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
        if (!want_no_slot && old_class != 0) returned(pc, current_slot_[pc][region], old_class);
      }
    } else if (old_class != 0 && (new_class != old_class || want_slot != current_slot_[pc][region])) {
      returned(pc, current_slot_[pc][region], old_class);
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
    // With no slot the region keeps its profile, and the status shows the kept one
    if (got.profile != (want_no_slot ? old_profile : choice.profile)) fail("profile");
    if (got.install != choice.install) fail("install flag");
    if (stated_outcome >= 0 && got.code != static_cast<uint32_t>(stated_outcome)) {
      fail("outcome against the rule");
    }

    // Check the event, the installed mask and the region's new reference
    const bool event = bench_.events() > events_before;
    if (event != failed_outcome(got.code)) fail("event pulse");
    if (got.install && read_mask(bench_, choice.profile) != got.mask) fail("installed mask");
    const uint32_t after_refcount = bench_.read(LK_DEFECT_PROFILE_REFCOUNT(choice.profile));
    const uint32_t moved = (old_profile == choice.profile || want_no_slot) ? 0u : 1u;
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
    const int old_class = mask_class(read_mask(bench_, current_profile_[pc][region]));
    ok = ok && bench_.write(LK_DEFECT_ASSIGN, region | (pc << LK_DEFECT_ASSIGN_PC_SHIFT) |
                                                  (static_cast<uint32_t>(profile)
                                                   << LK_DEFECT_ASSIGN_PROFILE_SHIFT));
    if (ok) {
      assign_returns(pc, region, old_class, mask_class(mask));
      current_profile_[pc][region] = profile;
      current_slot_[pc][region] = assign_slot_;
    }
    return ok;
  }

  // Move a region to an installed profile through ASSIGN, with the slot in ASSIGN_SLOT
  bool assign_to(uint32_t region, int profile) {
    const uint32_t pc = region % kPcs;
    const int old_class = mask_class(read_mask(bench_, current_profile_[pc][region]));
    const int new_class = mask_class(read_mask(bench_, profile));
    const bool ok = bench_.write(LK_DEFECT_ASSIGN, region | (pc << LK_DEFECT_ASSIGN_PC_SHIFT) |
                                                       (static_cast<uint32_t>(profile) << LK_DEFECT_ASSIGN_PROFILE_SHIFT));
    if (ok) {
      assign_returns(pc, region, old_class, new_class);
      current_profile_[pc][region] = profile;
      current_slot_[pc][region] = assign_slot_;
    }
    return ok;
  }

  bool set_assign_slot(uint32_t slot) {
    const bool ok = bench_.write(LK_DEFECT_ASSIGN_SLOT, slot);
    if (ok) assign_slot_ = slot;
    return ok;
  }

  // Move a region back to profile 0 through ASSIGN, as software does to test a profile-7 region again
  bool release(uint32_t region) {
    const uint32_t pc = region % kPcs;
    const int old_class = mask_class(read_mask(bench_, current_profile_[pc][region]));
    const bool ok = bench_.write(LK_DEFECT_ASSIGN, region | (pc << LK_DEFECT_ASSIGN_PC_SHIFT));
    if (ok) {
      assign_returns(pc, region, old_class, 0);
      current_profile_[pc][region] = 0;
      current_slot_[pc][region] = assign_slot_;
    }
    return ok;
  }

  // ASSIGN returns the old slot when the class or the slot changes, with the pools on or off
  void assign_returns(uint32_t pc, uint32_t region, int old_class, int new_class) {
    if (old_class != 0 && (new_class != old_class || current_slot_[pc][region] != assign_slot_)) {
      returned(pc, current_slot_[pc][region], old_class);
    }
  }

  // A slot leaves its region: the PC must invalidate it before the pool queues it
  void returned(uint32_t pc, uint32_t slot, int cls) {
    if (pools_on_) pools_[cls - 1].give(slot);
    expected_inval_.push_back({pc, slot, static_cast<uint32_t>(cls), 0, 0});
  }

  // The zero fill invalidates the slot that it is about to write, which stays with its region
  void filled(uint32_t pc, uint32_t slot, int cls) {
    if (cls != 0) expected_inval_.push_back({pc, slot, static_cast<uint32_t>(cls), 0, 0});
  }

  // Every invalidate taken so far matches a returned slot in order; the last one may still wait
  bool invalidates_match(bool allow_waiting) {
    bool ok = true;
    const std::vector<Invalidate>& seen = bench_.invalidates();
    for (; inval_checked_ < seen.size(); inval_checked_++) {
      const Invalidate& got = seen[inval_checked_];
      if (inval_checked_ >= expected_inval_.size()) {
        print_failure("  MISMATCH unexpected invalidate: PC %u, slot %u, class %u\n", got.pc, got.slot, got.cls);
        ok = false;
        continue;
      }
      const Invalidate& want = expected_inval_[inval_checked_];
      if (got.pc != want.pc || got.slot != want.slot || got.cls != want.cls) {
        print_failure("  MISMATCH invalidate: PC %u, slot %u, class %u, expected PC %u, slot %u, class %u\n", got.pc,
                      got.slot, got.cls, want.pc, want.slot, want.cls);
        ok = false;
      }
    }
    if (expected_inval_.size() > seen.size()) {
      const Invalidate& want = expected_inval_[seen.size()];
      const Invalidate& waiting = bench_.pending_invalidate();
      const bool held = allow_waiting && expected_inval_.size() == seen.size() + 1 && bench_.inval_pending() &&
                        waiting.pc == want.pc && waiting.slot == want.slot && waiting.cls == want.cls;
      if (!held) {
        print_failure("  MISMATCH %zu invalidates missing, first PC %u, slot %u, class %u\n",
                      expected_inval_.size() - seen.size(), want.pc, want.slot, want.cls);
        ok = false;
      }
    }
    return ok;
  }
  size_t invalidates_expected() const { return expected_inval_.size(); }

  // Pools as software sets them, mirrored in the model
  void set_pools(bool on) { pools_on_ = on; }
  bool pools_on() const { return pools_on_; }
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
      print_failure("  MISMATCH %s\n", what);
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
    ok = invalidates_match(true) && ok;
    if (ok) {
      passed_++;
    } else {
      failed_++;
      print_failure("  FAIL %s\n", name.c_str());
    }
  }

  Bench& bench_;
  std::array<std::array<int, kRegions>, kPcs> current_profile_{};
  std::array<std::array<uint32_t, kRegions>, kPcs> current_slot_{};
  std::array<PoolModel, 3> pools_;
  bool pools_on_ = false;
  uint32_t assign_slot_ = 0;
  std::vector<Invalidate> expected_inval_;
  size_t inval_checked_ = 0;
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
      print_failure("  MISMATCH %s\n", what);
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

// Stored form of a list in the carve-out: 4 records of 54 bits per check column, the header in column 0
constexpr int kRecordBits = 54;
constexpr uint32_t kPcRows = 16384;
constexpr uint32_t kRowLines = 1024;

uint32_t list_columns(uint32_t limit) {
  uint32_t columns = 1;
  while (columns * 4 < limit) columns *= 2;
  return columns;
}

uint32_t list_quarters(uint32_t limit) { return std::max(1u, list_columns(limit) / 4); }

uint32_t list_line(uint32_t limit, uint32_t region, uint32_t column) {
  return (kPcRows - 4 * list_quarters(limit)) * kRowLines + region * list_columns(limit) + column;
}

uint32_t stored_columns(size_t records) { return records == 0 ? 1u : static_cast<uint32_t>((records + 3) / 4); }

ols::Word256 list_payload(const std::vector<lk::ErasureRecord>& list, bool overflow, uint32_t region,
                          uint32_t column) {
  ols::Word256 payload;
  auto put = [&payload](int lsb, uint64_t value, int bits) {
    for (int b = 0; b < bits; b++) payload.set(lsb + b, (value >> b) & 1u);
  };
  for (uint32_t k = 0; k < 4; k++) {
    const size_t index = column * 4 + k;
    if (index >= list.size()) break;
    const lk::ErasureRecord& rec = list[index];
    const int lsb = kRecordBits * static_cast<int>(k);
    put(lsb, rec.word, 15);
    put(lsb + 15, static_cast<uint64_t>(rec.count), 3);
    for (int p = 0; p < 4; p++) put(lsb + 18 + 9 * p, p < rec.count ? rec.pos[p] : 0u, 9);
  }
  if (column == 0) {
    put(216, list.size(), 9);
    put(225, overflow, 1);
    put(226, region, 10);
    put(236, 1, 1);
  }
  return payload;
}

Line stored_line(const ols::Word256& payload) {
  const ols::Stored stored = ols::encode_ccol(payload, false);
  Line line;
  for (int l = 0; l < 8; l++) line.lane[l] = stored.data.w[l];
  line.lane[8] = stored.sideband.w[0];
  return line;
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
    print_failure("  MISMATCH %s\n", what.c_str());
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
    print_failure("  FAIL %s\n", test.name.c_str());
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
  if (!ok) print_failure("  FAIL %s\n", test.name.c_str());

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

// Compare the pool status registers with the model, once a returned slot has reached its free queue
bool pools_match(Bench& bench, Checker& checker) {
  bool ok = true;
  for (int i = 0; i < 10000 && (bench.read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_INVALIDATE_MASK); i++) {
    bench.tick();
  }
  for (int c = 1; c <= 3; c++) {
    const uint32_t status = bench.read(LK_DEFECT_POOL_STATUS(c));
    const uint32_t available = (status & LK_DEFECT_POOL_STATUS_AVAILABLE_MASK) >> LK_DEFECT_POOL_STATUS_AVAILABLE_SHIFT;
    const uint32_t queued = (status & LK_DEFECT_POOL_STATUS_QUEUED_MASK) >> LK_DEFECT_POOL_STATUS_QUEUED_SHIFT;
    if (available != checker.pool(c).available() || queued != checker.pool(c).queued()) {
      print_failure("  MISMATCH pool %d: %u available, %u queued, model %u and %u\n", c, available, queued,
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
      print_failure("  MISMATCH %s\n", what);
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
        if (zero && invalidating && invalidating()) zeros_while_invalidating++;
        write_log.push_back(key(pc, line));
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

  const Line* find(uint32_t pc, uint32_t line) const {
    auto it = lines_.find(key(pc, line));
    return it == lines_.end() ? nullptr : &it->second;
  }
  void put(uint32_t pc, uint32_t line, const Line& data) { lines_[key(pc, line)] = data; }

  // Compare the stored columns of a list with the expected check-column codewords
  bool list_stored(uint32_t pc, uint32_t limit, uint32_t region, const std::vector<lk::ErasureRecord>& list,
                   bool overflow) const {
    bool ok = true;
    for (uint32_t column = 0; column < stored_columns(list.size()); column++) {
      const Line want = stored_line(list_payload(list, overflow, region, column));
      const Line* got = find(pc, list_line(limit, region, column));
      if (!got || got->lane != want.lane) {
        print_failure("  MISMATCH list of PC %u region %u, column %u %s\n", pc, region, column,
                      got ? "differs" : "not written");
        ok = false;
      }
    }
    return ok;
  }

  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t bad_requests = 0;
  std::unordered_map<uint64_t, uint32_t> zero_writes;
  // Whether a check-column invalidate waits for its PC, and the zero writes taken meanwhile
  std::function<bool()> invalidating;
  uint64_t zeros_while_invalidating = 0;
  std::vector<uint64_t> write_log;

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
    print_failure("  MISMATCH %s\n", what.c_str());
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
    std::vector<lk::ErasureRecord> list;
    bool overflowed;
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
      Expected want{pc, region, false, old_profile, checker.slot_of(pc, region), 0, list, overflowed};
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
          if (!no_slot && old_class != 0) checker.returned(pc, checker.slot_of(pc, region), old_class);
        }
        if (!no_slot) {
          refcount[old_profile]--;
          refcount[choice.profile]++;
          checker.set_region(pc, region, choice.profile, slot);
          want = {pc, region, true, choice.profile, slot, 0, list, overflowed};
          want_writes.push_back({pc, region, static_cast<uint32_t>(choice.profile), slot});
        }
        std::printf("  PC %u region %u: %zu records, %s, profile %d%s, %s\n", pc, region, list.size(),
                    lk::outcome_name(result.outcome), choice.profile, choice.install ? " installed" : "",
                    no_slot ? "no slot" : ("slot " + std::to_string(slot)).c_str());
      }
      want.cls = mask_class(masks[want.profile]);
      checker.filled(pc, want.slot, want.cls);
      expected.push_back(want);
    }
  }

  // Start with the memory attached, and watch the progress
  const uint64_t closed_before = bench.closed_cycles();
  const size_t writes_before = bench.region_writes().size();
  if (bench.top()->map_closed_o) fail("map closed before the boot flow");
  // Take every invalidate late, so that a fill that wrote before its invalidate was taken is seen
  constexpr uint64_t kBootInvalStall = 150;
  memory.invalidating = [&bench]() { return bench.inval_pending(); };
  bench.set_stall(kBootInvalStall);
  const size_t invalidates_before = bench.invalidates().size();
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

  // Allow each region kWatchdogCycles and 1,000 cycles per march block, five times what the whole-region
  // case needs, so that a hung flow fails well inside the wall-clock limit of a mutant run
  const uint64_t regions = uint64_t(test.last - test.first + 1) * __builtin_popcount(test.pc_mask);
  const uint64_t boot_limit = regions * (kWatchdogCycles + 1000ull * test.blocks);
  while ((status & LK_DEFECT_BOOT_STATUS_BUSY_MASK) && waited < boot_limit) {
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
  bench.set_stall(0);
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
  // Every region's list stored in check-column format after its march
  uint64_t list_writes = 0;
  for (const Expected& want : expected) {
    list_writes += stored_columns(want.list.size());
    if (!memory.list_stored(want.pc, lk::kDefaultListRecords, want.region, want.list, want.overflowed)) ok = false;
  }
  const uint64_t march_requests = uint64_t{test.blocks} * kBlockColumns * operations * expected.size();
  if (memory.reads + memory.writes != march_requests + want_zero_writes + list_writes) {
    fail("requests " + std::to_string(memory.reads + memory.writes) + ", expected " +
         std::to_string(march_requests + want_zero_writes + list_writes));
  }
  if (memory.bad_requests) fail(std::to_string(memory.bad_requests) + " requests with a wrong PC, kind or tag");
  if (memory.zeros_while_invalidating) {
    fail(std::to_string(memory.zeros_while_invalidating) + " zero writes while an invalidate waited");
  }
  size_t fill_invalidates = 0;
  for (const Expected& want : expected) fill_invalidates += want.cls != 0;
  if (bench.invalidates().size() - invalidates_before < fill_invalidates) {
    fail(std::to_string(bench.invalidates().size() - invalidates_before) + " invalidates for " +
         std::to_string(fill_invalidates) + " filled slots");
  }
  if (!memory.idle()) fail("responses left undelivered");

  std::printf("  %u regions in %u cycles, %u per region; %llu march requests, %llu zero writes\n", count, cycles,
              count ? cycles / count : 0, static_cast<unsigned long long>(march_requests),
              static_cast<unsigned long long>(zero_writes));
  std::printf("  last region: march %u cycles, selection %u cycles\n", bench.read(LK_DEFECT_MARCH_CYCLES),
              bench.read(LK_DEFECT_SELECT_CYCLES));
  checker.count(test.name, ok);
  return ok;
}

// Poll a status register until a busy bit clears, and report a time-out
bool wait_clear(Bench& bench, uint32_t addr, uint32_t busy_mask, const char* what) {
  uint64_t waited = 0;
  while ((bench.read(addr) & busy_mask) && waited < kWatchdogCycles) {
    for (int i = 0; i < 16; i++) bench.tick();
    waited += 18;
  }
  if (bench.read(addr) & busy_mask) {
    std::printf("  WATCHDOG: %s still busy\n", what);
    return false;
  }
  return true;
}

uint32_t xfer_value(uint32_t pc, uint32_t region, bool load) {
  return region | (pc << LK_DEFECT_LIST_XFER_PC_SHIFT) | (load ? LK_DEFECT_LIST_XFER_LOAD_MASK : 0u);
}

// A list of distinct words with one to three ascending positions each
std::vector<lk::ErasureRecord> random_list(size_t records, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::vector<lk::ErasureRecord> list;
  std::set<uint32_t> words;
  while (list.size() < records) {
    const uint32_t word = static_cast<uint32_t>(rng() % 32768);
    if (!words.insert(word).second) continue;
    std::set<uint16_t> positions;
    const size_t count = 1 + rng() % 3;
    while (positions.size() < count) positions.insert(static_cast<uint16_t>(rng() % 288));
    list.push_back(record(word, std::vector<uint16_t>(positions.begin(), positions.end())));
  }
  return list;
}

// Store a list to the carve-out, load it back and store it again elsewhere: every column must match the
// check-column codeword of the list as the layout gives it
bool run_list_cases(Bench& bench, Checker& checker) {
  std::printf("case erasure lists in the carve-out\n");
  bool ok = true;
  auto expect = [&](bool got, const std::string& what) {
    if (!got) {
      print_failure("  MISMATCH %s\n", what.c_str());
      ok = false;
    }
  };
  BootMemory memory(bench.top(), 0.7, 5, 77);
  bench.attach([&memory]() { memory.cycle(); });
  const uint32_t limit = lk::kDefaultListRecords;
  bench.top()->carve_k_i = 8;
  expect(bench.write(LK_DEFECT_LIST_CLEAR, 1) && bench.write(LK_DEFECT_LIST_LIMIT, limit), "LIST_LIMIT refused");
  expect(bench.read(LK_DEFECT_LIST_AREA) == LK_DEFECT_LIST_AREA_RESET, "LIST_AREA at the default limit");

  // Store region 700 of PC 1
  const std::vector<lk::ErasureRecord> list = random_list(37, 5);
  expect(load_list(bench, list, limit), "list pushed");
  expect((bench.read(LK_DEFECT_LIST_HOLDER) & LK_DEFECT_LIST_HOLDER_HELD_MASK) == 0, "pushed list has no holder");
  const size_t writes_before = memory.write_log.size();
  expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(1, 700, false)), "LIST_XFER store refused");
  expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(1, 701, false)) == false, "second LIST_XFER accepted");
  expect(bench.write(LK_DEFECT_SELECT, 700 | (1u << LK_DEFECT_SELECT_PC_SHIFT)) == false,
         "SELECT accepted during a store");
  expect(wait_clear(bench, LK_DEFECT_LIST_HOLDER, LK_DEFECT_LIST_HOLDER_BUSY_MASK, "store"), "store ended");
  expect(memory.list_stored(1, limit, 700, list, false), "stored columns of region 700");
  expect(memory.write_log.size() - writes_before == stored_columns(list.size()), "one write per column");
  const uint32_t holder = bench.read(LK_DEFECT_LIST_HOLDER);
  expect(holder == (700u | (1u << LK_DEFECT_LIST_HOLDER_PC_SHIFT) | LK_DEFECT_LIST_HOLDER_HELD_MASK),
         "LIST_HOLDER after the store");

  // Load it back with a correctable error in column 1, then store the loaded list as region 702
  Line column1 = *memory.find(1, list_line(limit, 700, 1));
  column1.set(17, !((column1.lane[0] >> 17) & 1u));
  column1.set(300, !((column1.lane[4] >> 44) & 1u));
  memory.put(1, list_line(limit, 700, 1), column1);
  expect(bench.write(LK_DEFECT_LIST_CLEAR, 1), "LIST_CLEAR refused");
  const uint64_t reads_before = memory.reads;
  expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(1, 700, true)), "LIST_XFER load refused");
  expect(wait_clear(bench, LK_DEFECT_LIST_HOLDER, LK_DEFECT_LIST_HOLDER_BUSY_MASK, "load"), "load ended");
  expect(memory.reads - reads_before == list_columns(limit), "a load reads every column of the list");
  uint32_t status = bench.read(LK_DEFECT_LIST_STATUS);
  expect((status & LK_DEFECT_LIST_STATUS_COUNT_MASK) == list.size(), "loaded count");
  expect((status & LK_DEFECT_LIST_STATUS_OVERFLOW_MASK) == 0, "loaded overflow flag");
  expect((bench.read(LK_DEFECT_LIST_HOLDER) & LK_DEFECT_LIST_HOLDER_LOAD_ERROR_MASK) == 0, "LOAD_ERROR after a load");
  expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(1, 702, false)), "second store refused");
  expect(wait_clear(bench, LK_DEFECT_LIST_HOLDER, LK_DEFECT_LIST_HOLDER_BUSY_MASK, "store"), "store ended");
  expect(memory.list_stored(1, limit, 702, list, false), "loaded list stored again equal");

  // A column 0 that names another region, and a list that was never stored, load as overflowed
  memory.put(1, list_line(limit, 703, 0), *memory.find(1, list_line(limit, 700, 0)));
  for (uint32_t region : {703u, 704u}) {
    expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(1, region, true)), "load refused");
    expect(wait_clear(bench, LK_DEFECT_LIST_HOLDER, LK_DEFECT_LIST_HOLDER_BUSY_MASK, "load"), "load ended");
    status = bench.read(LK_DEFECT_LIST_STATUS);
    expect((status & LK_DEFECT_LIST_STATUS_COUNT_MASK) == 0 && (status & LK_DEFECT_LIST_STATUS_OVERFLOW_MASK),
           "unreadable list " + std::to_string(region) + " loaded empty and overflowed");
    expect((bench.read(LK_DEFECT_LIST_HOLDER) & LK_DEFECT_LIST_HOLDER_LOAD_ERROR_MASK) != 0,
           "LOAD_ERROR for region " + std::to_string(region));
  }

  // A carve-out below the area stores nothing
  bench.top()->carve_k_i = 3;
  const size_t requests_before = memory.write_log.size() + memory.reads;
  expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(0, 5, false)), "store refused");
  expect(wait_clear(bench, LK_DEFECT_LIST_HOLDER, LK_DEFECT_LIST_HOLDER_BUSY_MASK, "store"), "store ended");
  expect(memory.write_log.size() + memory.reads == requests_before, "no request without a list area");

  // A shorter limit packs the area: 16 records take 4 columns in one quarter region
  bench.top()->carve_k_i = 8;
  expect(bench.write(LK_DEFECT_LIST_CLEAR, 1), "LIST_CLEAR refused");
  expect(bench.write(LK_DEFECT_LIST_LIMIT, 16), "LIST_LIMIT 16 refused");
  expect(bench.read(LK_DEFECT_LIST_AREA) == (1u | (4u << LK_DEFECT_LIST_AREA_COLUMNS_SHIFT)), "LIST_AREA at limit 16");
  const std::vector<lk::ErasureRecord> short_list = random_list(14, 6);
  expect(load_list(bench, short_list, 16), "short list pushed");
  expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(0, 1023, false)), "store refused");
  expect(wait_clear(bench, LK_DEFECT_LIST_HOLDER, LK_DEFECT_LIST_HOLDER_BUSY_MASK, "store"), "store ended");
  expect(memory.list_stored(0, 16, 1023, short_list, false), "short list of region 1023");
  expect(list_line(16, 1023, 3) == kPcRows * kRowLines - 1, "region 1023 ends at the last line of the PC");
  expect(bench.write(LK_DEFECT_LIST_CLEAR, 1), "LIST_CLEAR refused");
  expect(bench.write(LK_DEFECT_LIST_LIMIT, limit), "LIST_LIMIT refused");
  if (memory.bad_requests) expect(false, std::to_string(memory.bad_requests) + " bad requests");

  for (int i = 0; i < 64; i++) bench.tick();
  bench.attach(nullptr);
  bench.set_stall(0);
  bench.top()->rsp_valid_i = 0;
  bench.top()->req_ready_i = 0;
  expect(memory.idle(), "responses left undelivered");
  checker.count("erasure lists in the carve-out", ok);
  return ok;
}

// Present one persistent record and wait for its handshake
bool send_record(Bench& bench, uint32_t pc, uint32_t region, const lk::ErasureRecord& rec) {
  Vtb_defect_top* top = bench.top();
  uint64_t rec_bits = rec.word | (uint64_t(rec.count) << 15);
  for (int p = 0; p < 4; p++) rec_bits |= uint64_t(p < rec.count ? rec.pos[p] : 0u) << (18 + 9 * p);
  top->persist_pc_i = pc;
  top->persist_region_i = region;
  top->persist_record_i = rec_bits;
  top->persist_valid_i = 1;
  for (uint64_t waited = 0; waited < kWatchdogCycles; waited++) {
    top->eval();
    const bool fire = top->persist_ready_o;
    bench.tick();
    if (fire) {
      top->persist_valid_i = 0;
      return true;
    }
  }
  top->persist_valid_i = 0;
  std::printf("  WATCHDOG: record not taken\n");
  return false;
}

struct Order {
  bool seen = false;
  uint32_t pc = 0;
  uint32_t region = 0;
  uint32_t old_profile = 0;
  uint32_t old_slot = 0;
  uint32_t new_profile = 0;
  uint32_t new_slot = 0;
};

// Wait for a migration order, hold it for a few cycles, then take it
Order take_order(Bench& bench, uint64_t limit) {
  Vtb_defect_top* top = bench.top();
  Order order;
  for (uint64_t waited = 0; waited < limit && !top->migrate_valid_o; waited++) bench.tick();
  if (!top->migrate_valid_o) return order;
  for (int i = 0; i < 3; i++) bench.tick();
  order = {true, top->migrate_pc_o, top->migrate_region_o, top->migrate_old_profile_o, top->migrate_old_slot_o,
           top->migrate_new_profile_o, top->migrate_new_slot_o};
  top->migrate_ready_i = 1;
  bench.tick();
  top->migrate_ready_i = 0;
  return order;
}

void pulse_switch(Bench& bench, uint32_t pc, uint32_t region) {
  bench.top()->switch_pc_i = pc;
  bench.top()->switch_region_i = region;
  bench.top()->switch_valid_i = 1;
  bench.tick();
  bench.top()->switch_valid_i = 0;
}

void pulse_release(Bench& bench, uint32_t pc, uint32_t region) {
  bench.top()->release_pc_i = pc;
  bench.top()->release_region_i = region;
  bench.top()->release_valid_i = 1;
  bench.tick();
  bench.top()->release_valid_i = 0;
}

// Online intake: a tolerated word stores the list and stops, a repeated word merges, a failing word is
// solved again from the current mask and migrated; then a software order of another region
bool run_online_cases(Bench& bench, Checker& checker, uint32_t& next_region) {
  std::printf("case online intake and migration\n");
  bool ok = true;
  auto expect = [&](bool got, const std::string& what) {
    if (!got) {
      print_failure("  MISMATCH %s\n", what.c_str());
      ok = false;
    }
  };
  expect(release_all(bench, checker), "releasing the regions of earlier cases");
  BootMemory memory(bench.top(), 0.8, 4, 78);
  bench.attach([&memory]() { memory.cycle(); });
  const uint32_t limit = lk::kDefaultListRecords;
  const int e = 0;
  bench.top()->e_i = e;

  // Pools below the list area of a 16-region carve-out
  bench.top()->carve_k_i = 16;
  bool written = bench.write(LK_DEFECT_POOL_CTRL, 0);
  for (int c = 1; c <= 3; c++) written = written && bench.write(LK_DEFECT_POOL_CFG(c), 0);
  written = written && bench.write(LK_DEFECT_POOL_CFG(1), pool_cfg(0, 6));
  written = written && bench.write(LK_DEFECT_POOL_CFG(2), pool_cfg(8, 4));
  written = written && bench.write(LK_DEFECT_POOL_CFG(3), pool_cfg(16, 8));
  expect(bench.write(LK_DEFECT_POOL_CFG(3), pool_cfg(16, 9)) == false, "pool 3 over the list area accepted");
  written = written && bench.write(LK_DEFECT_POOL_CTRL, 1);
  expect(written, "pool setup refused");
  checker.pool(1).configure(1, 0, 6);
  checker.pool(2).configure(2, 8, 4);
  checker.pool(3).configure(3, 16, 8);
  checker.set_pools(true);
  expect(bench.write(LK_DEFECT_LIST_LIMIT, 512) == false, "LIST_LIMIT above 256 accepted");

  // Region r of PC 0 on a class-1 profile, its list stored, and the working list released
  const uint32_t r = next_region++;
  const uint32_t pc = r % kPcs;
  std::vector<lk::ErasureRecord> list = list_of_class(1, e, 5);
  checker.run("online: region selected from its list", list, limit, e, r, false);
  expect(bench.write(LK_DEFECT_LIST_XFER, xfer_value(pc, r, false)), "store refused");
  expect(wait_clear(bench, LK_DEFECT_LIST_HOLDER, LK_DEFECT_LIST_HOLDER_BUSY_MASK, "store"), "store ended");
  expect(bench.write(LK_DEFECT_LIST_CLEAR, 1), "LIST_CLEAR refused");
  expect(bench.write(LK_DEFECT_INTAKE_COUNT, 0), "INTAKE_COUNT clear refused");
  const int profile = checker.profile_of(pc, r);
  std::array<lk::Mask128, kProfiles> masks;
  for (int p = 0; p < kProfiles; p++) masks[p] = read_mask(bench, p);
  std::printf("  region %u on profile %d, class %d, slot %u\n", r, profile, mask_class(masks[profile]),
              checker.slot_of(pc, r));

  // Find a new word that the current mask tolerates and one that it does not, with a new profile
  std::mt19937_64 rng(91);
  lk::ErasureRecord pass{};
  lk::ErasureRecord fail{};
  bool have_pass = false;
  bool have_fail = false;
  lk::SelectResult fail_result{};
  lk::ProfileChoice fail_choice{};
  for (int attempt = 0; attempt < 5000 && !(have_pass && have_fail); attempt++) {
    std::set<uint16_t> positions;
    const size_t count = 1 + rng() % 2;
    while (positions.size() < count) positions.insert(static_cast<uint16_t>(rng() % 256));
    const lk::ErasureRecord rec = record(20000 + static_cast<uint32_t>(attempt),
                                         std::vector<uint16_t>(positions.begin(), positions.end()));
    if (lk::word_passes(rec, masks[profile], e)) {
      if (!have_pass) pass = rec, have_pass = true;
      continue;
    }
    if (have_fail) continue;
    std::vector<lk::ErasureRecord> grown = list;
    grown.push_back(pass);
    grown.push_back(rec);
    if (!have_pass) continue;
    std::array<bool, kProfiles> installed{};
    for (int p = 0; p < kProfiles; p++) installed[p] = p == 0 || p == kLastProfile || p == profile;
    const lk::SelectResult result = lk::select_rows(grown, false, masks[profile], e, kFoldLimit);
    const lk::ProfileChoice choice = lk::choose_profile(result, masks, installed, grown, e);
    if (result.outcome == lk::SelectOutcome::Solved && choice.profile != profile && choice.profile != kLastProfile) {
      fail = rec;
      fail_result = result;
      fail_choice = choice;
      have_fail = true;
    }
  }
  expect(have_pass && have_fail, "no tolerated or failing word found");
  if (!(have_pass && have_fail)) {
    bench.attach(nullptr);
    checker.count("online intake and migration", false);
    return false;
  }

  // A tolerated word: loaded, appended, stored, no order
  size_t writes_before = memory.write_log.size();
  uint64_t reads_before = memory.reads;
  expect(send_record(bench, pc, r, pass), "tolerated record taken");
  expect(wait_clear(bench, LK_DEFECT_INTAKE_STATUS, LK_DEFECT_INTAKE_STATUS_BUSY_MASK, "intake"), "intake ended");
  expect(!bench.top()->migrate_valid_o, "order for a tolerated word");
  list.push_back(pass);
  expect(memory.reads - reads_before == list_columns(limit), "list loaded for the record");
  expect(memory.list_stored(pc, limit, r, list, false), "list stored with the tolerated word");
  expect(memory.write_log.size() - writes_before == stored_columns(list.size()), "store writes");
  uint32_t intake = bench.read(LK_DEFECT_INTAKE_STATUS);
  expect(intake == 0, "INTAKE_STATUS after a tolerated word");

  // The same word again: merged without a change, nothing stored, the list kept in the unit
  writes_before = memory.write_log.size();
  reads_before = memory.reads;
  expect(send_record(bench, pc, r, pass), "repeated record taken");
  expect(wait_clear(bench, LK_DEFECT_INTAKE_STATUS, LK_DEFECT_INTAKE_STATUS_BUSY_MASK, "intake"), "intake ended");
  expect(memory.write_log.size() == writes_before && memory.reads == reads_before, "requests for a repeated word");
  intake = bench.read(LK_DEFECT_INTAKE_STATUS);
  expect(intake == LK_DEFECT_INTAKE_STATUS_MERGED_MASK, "INTAKE_STATUS after a repeated word");
  expect((bench.read(LK_DEFECT_LIST_STATUS) & LK_DEFECT_LIST_STATUS_COUNT_MASK) == list.size(), "list count");

  // A failing word: solved again from the current mask and ordered to migrate
  const uint32_t old_slot = checker.slot_of(pc, r);
  const lk::Mask128 new_mask = fail_choice.install ? fail_result.mask : masks[fail_choice.profile];
  const int new_class = mask_class(new_mask);
  const int old_class = mask_class(masks[profile]);
  uint32_t want_slot = 0;
  const bool slot_ok = new_class == 0 || checker.pool(new_class).take(want_slot, true);
  expect(slot_ok, "model pool had no slot");
  const uint32_t refcount_old = bench.read(LK_DEFECT_PROFILE_REFCOUNT(profile));
  const uint32_t refcount_new = bench.read(LK_DEFECT_PROFILE_REFCOUNT(fail_choice.profile));
  const size_t region_writes = bench.region_writes().size();
  list.push_back(fail);
  expect(send_record(bench, pc, r, fail), "failing record taken");
  const Order order = take_order(bench, kWatchdogCycles);
  expect(order.seen, "no migration order");
  std::printf("  order: region %u, profile %u slot %u to profile %u slot %u (C++ profile %d%s, slot %u)\n",
              order.region, order.old_profile, order.old_slot, order.new_profile, order.new_slot,
              fail_choice.profile, fail_choice.install ? " installed" : "", want_slot);
  expect(order.pc == pc && order.region == r, "order names the region");
  expect(order.old_profile == static_cast<uint32_t>(profile) && order.old_slot == old_slot, "old entry");
  expect(order.new_profile == static_cast<uint32_t>(fail_choice.profile) && order.new_slot == want_slot,
         "new entry");
  expect(read_mask(bench, fail_choice.profile) == new_mask, "mask of the new profile");
  uint32_t selected[4];
  for (int w = 0; w < 4; w++) selected[w] = bench.read(LK_DEFECT_SELECT_MASK(w));
  expect((uint64_t{selected[1]} << 32 | selected[0]) == fail_result.mask[0] &&
             (uint64_t{selected[3]} << 32 | selected[2]) == fail_result.mask[1],
         "re-solved mask against the C++ selector");
  expect(memory.list_stored(pc, limit, r, list, false), "list stored with the failing word");
  uint32_t migrate = bench.read(LK_DEFECT_MIGRATE_STATUS);
  expect((migrate & LK_DEFECT_MIGRATE_STATUS_BUSY_MASK) && (migrate & LK_DEFECT_MIGRATE_STATUS_FROM_RECORD_MASK) &&
             !(migrate & LK_DEFECT_MIGRATE_STATUS_SWITCHED_MASK),
         "MIGRATE_STATUS after the order");
  expect(bench.read(LK_DEFECT_INTAKE_STATUS) ==
             (LK_DEFECT_INTAKE_STATUS_FAILED_MASK | LK_DEFECT_INTAKE_STATUS_ORDERED_MASK),
         "INTAKE_STATUS after the order");
  expect((bench.read(LK_DEFECT_PROFILE_BUSY) >> fail_choice.profile) & 1u, "new profile held while migrating");
  expect(!bench.top()->persist_ready_o, "record taken while a migration is in flight");
  expect(bench.write(LK_DEFECT_ASSIGN, r) == false, "ASSIGN accepted while migrating");
  expect(bench.write(LK_DEFECT_MIGRATE, r) == false, "second MIGRATE accepted");
  expect(bench.region_writes().size() == region_writes, "table written before the switch");

  // Switch, then release
  for (int i = 0; i < 20; i++) bench.tick();
  pulse_switch(bench, pc, r);
  for (int i = 0; i < 4; i++) bench.tick();
  expect(bench.region_writes().size() == region_writes + 1, "one region write at the switch");
  if (bench.region_writes().size() == region_writes + 1) {
    const RegionWrite& w = bench.region_writes().back();
    expect(w.pc == pc && w.region == r && w.profile == static_cast<uint32_t>(fail_choice.profile) &&
               w.slot == want_slot,
           "region write at the switch");
  }
  expect(bench.read(LK_DEFECT_PROFILE_REFCOUNT(profile)) == refcount_old, "old count kept until the release");
  migrate = bench.read(LK_DEFECT_MIGRATE_STATUS);
  expect((migrate & LK_DEFECT_MIGRATE_STATUS_BUSY_MASK) && (migrate & LK_DEFECT_MIGRATE_STATUS_SWITCHED_MASK),
         "MIGRATE_STATUS after the switch");
  for (int i = 0; i < 30; i++) bench.tick();
  pulse_release(bench, pc, r);
  for (int i = 0; i < 4; i++) bench.tick();
  if (old_class != 0) checker.returned(pc, old_slot, old_class);
  checker.set_region(pc, r, fail_choice.profile, want_slot);
  expect(bench.read(LK_DEFECT_PROFILE_REFCOUNT(profile)) == refcount_old - 1, "old count after the release");
  expect(bench.read(LK_DEFECT_PROFILE_REFCOUNT(fail_choice.profile)) == refcount_new + 1,
         "new count after the release");
  migrate = bench.read(LK_DEFECT_MIGRATE_STATUS);
  expect(!(migrate & LK_DEFECT_MIGRATE_STATUS_BUSY_MASK), "MIGRATE_STATUS.BUSY after the release");
  expect(((migrate & LK_DEFECT_MIGRATE_STATUS_OLD_PROFILE_MASK) >> LK_DEFECT_MIGRATE_STATUS_OLD_PROFILE_SHIFT) ==
                 static_cast<uint32_t>(profile) &&
             ((migrate & LK_DEFECT_MIGRATE_STATUS_SLOT_MASK) >> LK_DEFECT_MIGRATE_STATUS_SLOT_SHIFT) == want_slot,
         "MIGRATE_STATUS fields");
  expect(pools_match(bench, checker), "pools after the release");
  const uint32_t counts = bench.read(LK_DEFECT_INTAKE_COUNT);
  expect(counts == (3u | (1u << LK_DEFECT_INTAKE_COUNT_FAILED_SHIFT)), "INTAKE_COUNT");

  // Software orders: refused for a free profile, then region r2 moved to the region's new profile
  const uint32_t r2 = next_region++;
  const uint32_t pc2 = r2 % kPcs;
  const uint32_t busy = bench.read(LK_DEFECT_PROFILE_BUSY);
  int free_profile = -1;
  for (int p = 1; p < kLastProfile && free_profile < 0; p++) {
    if (!((busy >> p) & 1u)) free_profile = p;
  }
  if (free_profile > 0) {
    expect(bench.write(LK_DEFECT_MIGRATE, r2 | (pc2 << LK_DEFECT_MIGRATE_PC_SHIFT) |
                                              (uint32_t(free_profile) << LK_DEFECT_MIGRATE_PROFILE_SHIFT)) == false,
           "MIGRATE to a free profile accepted");
  }
  expect(bench.write(LK_DEFECT_MIGRATE, r2 | (7u << LK_DEFECT_MIGRATE_PC_SHIFT)) == false,
         "MIGRATE to a missing PC accepted");
  const int target = fail_choice.profile;
  uint32_t want_slot2 = 0;
  if (new_class != 0) expect(checker.pool(new_class).take(want_slot2, true), "model pool had no slot for r2");
  const uint32_t order_value = r2 | (pc2 << LK_DEFECT_MIGRATE_PC_SHIFT) |
                               (uint32_t(target) << LK_DEFECT_MIGRATE_PROFILE_SHIFT);
  expect(bench.write(LK_DEFECT_MIGRATE, order_value), "MIGRATE refused");
  const Order order2 = take_order(bench, 1000);
  expect(order2.seen && order2.pc == pc2 && order2.region == r2 && order2.old_profile == 0 &&
             order2.new_profile == uint32_t(target) && order2.new_slot == want_slot2,
         "software order");
  expect(bench.read(LK_DEFECT_MIGRATE) == order_value, "MIGRATE read back");
  expect(!(bench.read(LK_DEFECT_MIGRATE_STATUS) & LK_DEFECT_MIGRATE_STATUS_FROM_RECORD_MASK),
         "FROM_RECORD of a software order");
  pulse_switch(bench, pc2, r2);
  pulse_release(bench, pc2, r2);
  for (int i = 0; i < 4; i++) bench.tick();
  checker.set_region(pc2, r2, target, want_slot2);
  expect(bench.read(LK_DEFECT_PROFILE_REFCOUNT(target)) == refcount_new + 2, "count after the software order");
  expect(!(bench.read(LK_DEFECT_MIGRATE_STATUS) & LK_DEFECT_MIGRATE_STATUS_BUSY_MASK), "software order released");
  expect(pools_match(bench, checker), "pools after the software order");

  // An order to the region's own profile sends nothing
  expect(bench.write(LK_DEFECT_MIGRATE, order_value), "MIGRATE to the same profile refused");
  for (int i = 0; i < 12; i++) bench.tick();
  expect(!bench.top()->migrate_valid_o, "order sent for the same profile");
  expect((bench.read(LK_DEFECT_MIGRATE_STATUS) & LK_DEFECT_MIGRATE_STATUS_SAME_MASK) != 0, "MIGRATE_STATUS.SAME");

  // Move fresh regions to the new profile until the model's pool of its class is empty, spare included
  if (new_class != 0) {
    uint32_t refcount = refcount_new + 2;
    while (checker.pool(new_class).available() > 0) {
      const uint32_t fill_region = next_region++;
      const uint32_t fill_pc = fill_region % kPcs;
      uint32_t fill_slot = 0;
      checker.pool(new_class).take(fill_slot, true);
      expect(bench.write(LK_DEFECT_MIGRATE, fill_region | (fill_pc << LK_DEFECT_MIGRATE_PC_SHIFT) |
                                                (uint32_t(target) << LK_DEFECT_MIGRATE_PROFILE_SHIFT)),
             "MIGRATE refused while the pool has slots");
      const Order fill_order = take_order(bench, 1000);
      expect(fill_order.seen && fill_order.region == fill_region && fill_order.new_slot == fill_slot,
             "order while the pool has slots");
      pulse_switch(bench, fill_pc, fill_region);
      pulse_release(bench, fill_pc, fill_region);
      for (int i = 0; i < 4; i++) bench.tick();
      checker.set_region(fill_pc, fill_region, target, fill_slot);
      refcount++;
    }
    std::printf("  pool of class %d emptied at region %u\n", new_class, next_region);

    // Order one more region with the pool empty: nothing is sent and the region stays on profile 0
    const uint32_t stay_region = next_region++;
    const uint32_t stay_pc = stay_region % kPcs;
    const size_t writes_before_stay = bench.region_writes().size();
    expect(bench.write(LK_DEFECT_MIGRATE, stay_region | (stay_pc << LK_DEFECT_MIGRATE_PC_SHIFT) |
                                              (uint32_t(target) << LK_DEFECT_MIGRATE_PROFILE_SHIFT)),
           "MIGRATE refused with an empty pool");
    for (int i = 0; i < 12; i++) bench.tick();
    expect(!bench.top()->migrate_valid_o, "order sent with an empty pool");
    expect(wait_clear(bench, LK_DEFECT_MIGRATE_STATUS, LK_DEFECT_MIGRATE_STATUS_BUSY_MASK, "empty-pool order"),
           "empty-pool order ended");
    const uint32_t stay_status = bench.read(LK_DEFECT_MIGRATE_STATUS);
    expect((stay_status & LK_DEFECT_MIGRATE_STATUS_NO_SLOT_MASK) != 0, "MIGRATE_STATUS.NO_SLOT with an empty pool");
    expect(!(stay_status & LK_DEFECT_MIGRATE_STATUS_SAME_MASK), "MIGRATE_STATUS.SAME with an empty pool");
    expect(bench.region_writes().size() == writes_before_stay, "region table written with an empty pool");
    expect(bench.read(LK_DEFECT_PROFILE_REFCOUNT(target)) == refcount, "count after an order with an empty pool");
  }
  if (memory.bad_requests) expect(false, std::to_string(memory.bad_requests) + " bad requests");

  for (int i = 0; i < 64; i++) bench.tick();
  bench.attach(nullptr);
  bench.set_stall(0);
  bench.top()->rsp_valid_i = 0;
  bench.top()->req_ready_i = 0;
  checker.count("online intake and migration", ok);
  return ok;
}

// Return more slots than the old 8-entry queue held and take them again in order
bool run_queue_case(Bench& bench, Checker& checker, uint32_t& next_region) {
  std::printf("case free queue beyond 8 slots\n");
  bool ok = release_all(bench, checker);
  bench.top()->carve_k_i = 16;
  bool written = bench.write(LK_DEFECT_POOL_CTRL, 0);
  for (int c = 1; c <= 3; c++) written = written && bench.write(LK_DEFECT_POOL_CFG(c), 0);
  written = written && bench.write(LK_DEFECT_POOL_CFG(1), pool_cfg(0, 40));
  written = written && bench.write(LK_DEFECT_POOL_CTRL, 1);
  checker.pool(1).configure(1, 0, 40);
  checker.pool(2).configure(2, 0, 0);
  checker.pool(3).configure(3, 0, 0);
  checker.set_pools(true);
  if (!written) ok = false;
  const std::vector<lk::ErasureRecord> class1 = list_of_class(1, 0, 5);
  std::vector<uint32_t> regions;
  for (int i = 0; i < 12; i++) regions.push_back(next_region++);
  for (uint32_t region : regions) checker.run("queue: class 1 slot", class1, lk::kDefaultListRecords, 0, region, false);
  for (uint32_t region : regions) ok = checker.release(region) && ok;
  ok = pools_match(bench, checker) && ok;
  ok = ((bench.read(LK_DEFECT_POOL_EVENT) & LK_DEFECT_POOL_EVENT_LOST_MASK) == 0) && ok;
  for (uint32_t region : regions) checker.run("queue: returned slot reused", class1, lk::kDefaultListRecords, 0, region, false);
  ok = pools_match(bench, checker) && ok;
  checker.count("free queue beyond 8 slots", ok);
  return ok;
}

// Wait until the invalidate that the unit raised is taken
bool wait_invalidate(Bench& bench, uint64_t limit) {
  for (uint64_t waited = 0; waited < limit && bench.inval_pending(); waited++) bench.tick();
  return !bench.inval_pending();
}

// The three points where a slot leaves its region, each with ready held low: a selection that moves the
// region, an ASSIGN that changes its class, and the release of a migration. The slot must not reach its
// pool's free queue, another region or a migration order before the PC takes the invalidate.
bool run_invalidate_cases(Bench& bench, Checker& checker, uint32_t& next_region) {
  std::printf("case check-column invalidate\n");
  bool ok = true;
  auto expect = [&](bool got, const std::string& what) {
    if (!got) {
      print_failure("  MISMATCH %s\n", what.c_str());
      ok = false;
    }
  };
  constexpr uint64_t kStall = 3000;
  const uint32_t limit = lk::kDefaultListRecords;
  expect(release_all(bench, checker), "releasing the regions of earlier cases");
  expect(wait_invalidate(bench, 1000), "invalidates of the released regions taken");

  // Class 1 pool from quarter 4, so that no slot handed out is 0
  bench.top()->carve_k_i = 16;
  bool written = bench.write(LK_DEFECT_POOL_CTRL, 0);
  for (int c = 1; c <= 3; c++) written = written && bench.write(LK_DEFECT_POOL_CFG(c), 0);
  written = written && bench.write(LK_DEFECT_POOL_CFG(1), pool_cfg(4, 6));
  written = written && bench.write(LK_DEFECT_POOL_CTRL, 1);
  expect(written, "pool setup refused");
  checker.pool(1).configure(1, 4, 6);
  checker.pool(2).configure(2, 0, 0);
  checker.pool(3).configure(3, 0, 0);
  checker.set_pools(true);
  const std::vector<lk::ErasureRecord> class1 = list_of_class(1, 0, 5);
  expect(!class1.empty(), "no list of class 1 found");
  const uint32_t inval_status = LK_DEFECT_ASSIGN_STATUS_INVALIDATE_MASK;

  // Check one waiting invalidate
  auto check_held = [&](const char* point, uint32_t pc, uint32_t slot) {
    const uint32_t queued = checker.pool(1).queued() - 1;
    expect(bench.inval_pending(), std::string(point) + ": no invalidate raised");
    const Invalidate& waiting = bench.pending_invalidate();
    std::printf("  %s: PC %u, slot %u, class %u raised at cycle %llu\n", point, waiting.pc, waiting.slot,
                waiting.cls, static_cast<unsigned long long>(waiting.raised));
    expect(waiting.pc == pc && waiting.slot == slot && waiting.cls == 1, std::string(point) + ": invalidate fields");
    expect((bench.read(LK_DEFECT_ASSIGN_STATUS) & inval_status) != 0, std::string(point) + ": ASSIGN_STATUS.INVALIDATE");
    const uint32_t status = bench.read(LK_DEFECT_POOL_STATUS(1));
    expect(((status & LK_DEFECT_POOL_STATUS_QUEUED_MASK) >> LK_DEFECT_POOL_STATUS_QUEUED_SHIFT) == queued,
           std::string(point) + ": slot queued before the invalidate");
    expect(!bench.write(LK_DEFECT_POOL_CTRL, 1), std::string(point) + ": POOL_CTRL accepted while waiting");
    expect(!bench.write(LK_DEFECT_MIGRATE, 0), std::string(point) + ": MIGRATE accepted while waiting");
    expect(!bench.top()->persist_ready_o, std::string(point) + ": record taken while waiting");
  };

  // Let the PC take it
  auto check_taken = [&](const char* point, size_t before) {
    expect(wait_invalidate(bench, 2 * kStall), std::string(point) + ": invalidate never taken");
    expect(bench.invalidates().size() == before + 1, std::string(point) + ": invalidates taken");
    const Invalidate& taken = bench.invalidates().back();
    expect(taken.accepted - taken.raised >= kStall, std::string(point) + ": taken before ready");
    for (int i = 0; i < 4; i++) bench.tick();
    expect((bench.read(LK_DEFECT_ASSIGN_STATUS) & inval_status) == 0, std::string(point) + ": INVALIDATE after");
    expect(pools_match(bench, checker), std::string(point) + ": pools after the invalidate");
    return taken.accepted;
  };
  auto check_waiting = [&](const char* point, uint32_t pc, uint32_t slot) {
    const size_t before = bench.invalidates().size();
    check_held(point, pc, slot);
    return check_taken(point, before);
  };

  // A selection that moves a region to profile 0 returns its slot
  const uint32_t a = next_region++, c = next_region++, d = next_region++;
  checker.run("invalidate: class 1 slot from the bump pointer", class1, limit, 0, a, false);
  const uint32_t slot_a = checker.slot_of(a % kPcs, a);
  expect(slot_a != 0 && !bench.inval_pending(), "region a on a class 1 slot without an invalidate");
  bench.set_stall(kStall);
  checker.run("invalidate: selection moves the region", {}, limit, 1, a, false);
  const size_t before_a = bench.invalidates().size();
  check_held("selection", a % kPcs, slot_a);

  // A selection started while the invalidate waits would take the freed slot, so it finishes after it
  const uint64_t start_c = bench.cycles();
  checker.run("invalidate: freed slot taken after the invalidate", class1, limit, 0, c, false);
  const uint64_t taken_a = check_taken("selection", before_a);
  expect(checker.slot_of(c % kPcs, c) == slot_a, "freed slot reused first");
  const uint32_t cycles = bench.read(LK_DEFECT_SELECT_CYCLES);
  expect(start_c + cycles + 400 < taken_a, "selection not held by the invalidate");
  expect(bench.region_writes().back().cycle > taken_a, "region written before the invalidate");
  std::printf("  selection took %u cycles, invalidate taken at cycle %llu, region c written at cycle %llu\n",
              cycles, static_cast<unsigned long long>(taken_a),
              static_cast<unsigned long long>(bench.region_writes().back().cycle));

  // An ASSIGN that changes the class returns the slot; a second ASSIGN waits for the invalidate
  const uint32_t slot_c = checker.slot_of(c % kPcs, c);
  expect(checker.release(c), "ASSIGN of region c refused");
  for (int i = 0; i < 4; i++) bench.tick();
  expect(bench.read(LK_DEFECT_ASSIGN_STATUS) == inval_status, "ASSIGN_STATUS while the invalidate waits");
  const size_t writes = bench.region_writes().size();
  expect(checker.release(d), "ASSIGN beside a waiting invalidate refused");
  expect(bench.read(LK_DEFECT_ASSIGN_STATUS) == (inval_status | LK_DEFECT_ASSIGN_STATUS_BUSY_MASK),
         "ASSIGN_STATUS of an ASSIGN held by the invalidate");
  expect(!bench.write(LK_DEFECT_ASSIGN, d | ((d % kPcs) << LK_DEFECT_ASSIGN_PC_SHIFT)), "third ASSIGN accepted");
  expect(bench.region_writes().size() == writes, "held ASSIGN wrote the table");
  const uint64_t taken_c = check_waiting("ASSIGN", c % kPcs, slot_c);
  expect(bench.region_writes().size() == writes + 1 && bench.region_writes().back().cycle > taken_c,
         "held ASSIGN written after the invalidate");

  // The release of a migration returns the old slot
  bench.set_stall(0);
  checker.run("invalidate: region for the migration", class1, limit, 0, d, false);
  const uint32_t pc_d = d % kPcs;
  const uint32_t slot_d = checker.slot_of(pc_d, d);
  const int profile_d = checker.profile_of(pc_d, d);
  expect(bench.write(LK_DEFECT_MIGRATE, d | (pc_d << LK_DEFECT_MIGRATE_PC_SHIFT)), "MIGRATE to profile 0 refused");
  const Order order = take_order(bench, 1000);
  expect(order.seen && order.old_profile == static_cast<uint32_t>(profile_d) && order.old_slot == slot_d &&
             order.new_profile == 0 && order.new_slot == 0,
         "migration order to profile 0");
  pulse_switch(bench, pc_d, d);
  for (int i = 0; i < 8; i++) bench.tick();
  expect(!bench.inval_pending(), "invalidate raised at the switch");
  bench.set_stall(kStall);
  pulse_release(bench, pc_d, d);
  checker.returned(pc_d, slot_d, 1);
  checker.set_region(pc_d, d, 0, 0);
  bench.tick();
  expect(!(bench.read(LK_DEFECT_MIGRATE_STATUS) & LK_DEFECT_MIGRATE_STATUS_BUSY_MASK), "migration released");
  check_waiting("release", pc_d, slot_d);
  bench.set_stall(0);

  // With the pools off every slot change still invalidates the old slot, which then goes to no pool
  expect(bench.write(LK_DEFECT_POOL_CTRL, 0), "POOL_CTRL off refused");
  checker.set_pools(false);
  const size_t before_off = bench.invalidates().size();
  const uint32_t e = next_region++, f = next_region++;
  const uint32_t pc_e = e % kPcs, pc_f = f % kPcs;
  expect(checker.set_assign_slot(9), "ASSIGN_SLOT 9 refused");
  checker.run("invalidate, pools off: region onto slot 9", class1, limit, 0, e, false);
  const int profile_e = checker.profile_of(pc_e, e);
  expect(checker.slot_of(pc_e, e) == 9 && profile_e != 0 && !bench.inval_pending(),
         "pools off: region e on a class 1 profile and slot 9 without an invalidate");

  // A selection that moves the region to slot 11 invalidates slot 9
  expect(checker.set_assign_slot(11), "ASSIGN_SLOT 11 refused");
  bench.set_stall(kStall);
  checker.run("invalidate, pools off: selection moves the slot", class1, limit, 0, e, false);
  expect(checker.slot_of(pc_e, e) == 11, "pools off: region e on slot 11");
  auto check_held_off = [&](const char* point, uint32_t pc, uint32_t slot) {
    expect(bench.inval_pending(), std::string(point) + ": no invalidate raised");
    const Invalidate& waiting = bench.pending_invalidate();
    std::printf("  %s: PC %u, slot %u, class %u raised at cycle %llu\n", point, waiting.pc, waiting.slot,
                waiting.cls, static_cast<unsigned long long>(waiting.raised));
    expect(waiting.pc == pc && waiting.slot == slot && waiting.cls == 1, std::string(point) + ": invalidate fields");
    expect((bench.read(LK_DEFECT_ASSIGN_STATUS) & inval_status) != 0, std::string(point) + ": ASSIGN_STATUS.INVALIDATE");
    expect(!bench.write(LK_DEFECT_MIGRATE, 0), std::string(point) + ": MIGRATE accepted while waiting");
  };
  check_held_off("pools-off selection", pc_e, 9);

  // Slot 9 given to another region waits for the invalidate, and no pool queues it
  expect(checker.set_assign_slot(9), "ASSIGN_SLOT 9 refused");
  const size_t writes_off = bench.region_writes().size();
  const size_t before_e = bench.invalidates().size();
  expect(checker.assign_to(f, profile_e), "pools off: ASSIGN of slot 9 to region f refused");
  for (int i = 0; i < 8; i++) bench.tick();
  expect(bench.region_writes().size() == writes_off, "pools off: slot 9 written to region f before its invalidate");
  const uint64_t taken_e = check_taken("pools-off selection", before_e);
  expect(bench.region_writes().size() == writes_off + 1 && bench.region_writes().back().cycle > taken_e &&
             bench.region_writes().back().slot == 9,
         "pools off: region f written with slot 9 after the invalidate");

  // An ASSIGN that changes the class invalidates the slot
  const size_t before_f = bench.invalidates().size();
  expect(checker.release(f), "pools off: ASSIGN of region f to profile 0 refused");
  for (int i = 0; i < 4; i++) bench.tick();
  check_held_off("pools-off ASSIGN", pc_f, 9);
  check_taken("pools-off ASSIGN", before_f);

  // The release of a migration to profile 0 invalidates the old slot
  bench.set_stall(0);
  expect(bench.write(LK_DEFECT_MIGRATE, e | (pc_e << LK_DEFECT_MIGRATE_PC_SHIFT)),
         "pools off: MIGRATE to profile 0 refused");
  const Order order_e = take_order(bench, 1000);
  expect(order_e.seen && order_e.old_slot == 11 && order_e.new_profile == 0, "pools off: migration order");
  pulse_switch(bench, pc_e, e);
  for (int i = 0; i < 8; i++) bench.tick();
  bench.set_stall(kStall);
  pulse_release(bench, pc_e, e);
  checker.returned(pc_e, 11, 1);
  checker.set_region(pc_e, e, 0, 0);
  for (int i = 0; i < 4; i++) bench.tick();
  check_held_off("pools-off release", pc_e, 11);
  check_taken("pools-off release", bench.invalidates().size());
  bench.set_stall(0);
  expect(bench.invalidates().size() == before_off + 3, "pools off: three invalidates");
  expect(pools_match(bench, checker), "pools off: no returned slot queued");

  expect(checker.invalidates_match(false), "invalidates against the returned slots");
  expect(bench.invalidates().size() >= 3, "three invalidates");
  checker.count("check-column invalidate", ok);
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
    lk::write_coverage("defect");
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
        print_failure("case %s: no list found\n  FAIL %s\n", name.c_str(), name.c_str());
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
        print_failure("case 17 words: the start profile could not be installed\n  FAIL 17 words\n");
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
      // The release raises the invalidate of the profile-7 slot two cycles after the write
      const bool released = checker.release(target);
      for (int i = 0; i < 4; i++) bench.tick();
      checker.count("profile 7 region released through ASSIGN", released);
      checker.run("released region selected again", {record(40, {100})}, limit, 1, target, false,
                  LK_SELECT_SOLVED);
    }

    // Slot pools, then the boot flow with its zero fill
    std::printf("pool cases\n");
    run_pool_cases(bench, checker, region);

    std::printf("carve-out list cases\n");
    run_list_cases(bench, checker);
    std::printf("online cases\n");
    run_online_cases(bench, checker, region);
    run_queue_case(bench, checker, region);
    run_invalidate_cases(bench, checker, region);

    std::printf("boot cases\n");
  }
  if (run_boot_cases || run_duration) {
    BootCase boot;
    boot.name = "boot flow, March C-, 2 regions of 2 PCs";
    boot.elements = march_c_minus();
    boot.first = region;
    boot.last = region + 1;
    region += 2;
    boot.pools = {{{0, 16}, {16, 8}, {32, 4}}};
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
    boot.carve_k = 16;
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
    boot.carve_k = 68;
    boot.pools = {{{0, 64}, {64, 32}, {128, 32}}};
    boot.ready = 1.0;
    boot.delay = 10;
    boot.seed = 43;
    if (run_duration) run_boot(bench, checker, boot);
  }

  if (!checker.invalidates_match(false)) print_failure("  FAIL invalidates at the end\n");
  const int failed = checker.failed() + (rule_failures ? 1 : 0) + search_failures + march_failures +
                     bench.errors() + bench.inval_errors() + (checker.invalidates_match(false) ? 0 : 1);
  lk::write_coverage("defect");
  std::printf("defect: %d passed, %d failed, %llu cycles\n", checker.passed(), failed,
              static_cast<unsigned long long>(bench.cycles()));
  return failed == 0 ? 0 : 1;
}
