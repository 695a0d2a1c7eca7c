// Boot flow tests
#include <algorithm>
#include <array>
#include <chrono>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <utility>
#include <vector>

#include "defect_map.h"
#include "lk_hbmc_regs.h"
#include "ols_codec.h"
#include "ols_select.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kCarveK = 16;
constexpr int kWordsPerBlock = 32;
constexpr int kLastBlock = 1023;
constexpr double kWeakShare = 0.3;
constexpr int kFullCodeRows = 128;
constexpr int64_t kPollCycles = 64;
constexpr uint64_t kBackground = 0x3c5a96f00fa5c369ull;

// Pools in quarter regions of the carve-out: class 1 at 0, class 2 at 8, class 3 at 24, all below the
// erasure-list area, which takes the top 16 quarters at the default list length
struct PoolCfg {
  int base = 0;
  int size = 0;
};
constexpr std::array<PoolCfg, 4> kPools = {{{0, 0}, {0, 8}, {8, 8}, {24, 6}}};

using RegionKey = std::pair<int, int>;

struct MarchElement {
  bool down;
  std::vector<uint32_t> ops;
};

// March C-
const std::vector<MarchElement>& march_c_minus() {
  static const std::vector<MarchElement> elements = {
      {false, {LK_MARCH_W0}},              {false, {LK_MARCH_R0, LK_MARCH_W1}}, {false, {LK_MARCH_R1, LK_MARCH_W0}},
      {true, {LK_MARCH_R0, LK_MARCH_W1}}, {true, {LK_MARCH_R1, LK_MARCH_W0}},  {false, {LK_MARCH_R0}}};
  return elements;
}

const char* outcome_text(uint32_t outcome) {
  static const char* const names[] = {"none", "empty", "solved", "unprotectable", "overflowed", "solve failed",
                                      "refused", "?"};
  return names[outcome & 7];
}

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

ols::Rows128 to_rows(const lk::Mask128& mask) {
  ols::Rows128 rows;
  rows.w[0] = mask[0];
  rows.w[1] = mask[1];
  return rows;
}

std::string mask_hex(const lk::Mask128& mask) {
  char text[40];
  std::snprintf(text, sizeof(text), "%016llx%016llx", (unsigned long long)mask[1], (unsigned long long)mask[0]);
  return text;
}

void reg_write(Env& env, uint32_t addr, uint32_t data, bool expect_error, const char* what) {
  bool error = false;
  env.apb_write(addr, data, &error);
  if (error != expect_error)
    TB_FAIL("cycle %lld: %s: write of 0x%08x to 0x%04x %s", (long long)env.cycle(), what, data, addr,
            error ? "returned PSLVERR" : "was taken, PSLVERR expected");
  else Report::get().pass_check();
}

void expect_reg(Env& env, uint32_t addr, uint32_t expected, const char* what) {
  const uint32_t seen = env.apb_read(addr);
  if (seen != expected)
    TB_FAIL("cycle %lld: %s (0x%04x) reads 0x%08x, expected 0x%08x", (long long)env.cycle(), what, addr, seen,
            expected);
  else Report::get().pass_check();
}

uint32_t field(uint32_t value, uint32_t mask, uint32_t shift) { return (value & mask) >> shift; }

// Column and bit of one cell of a region's defect map
uint32_t cell_key(int region, uint32_t word) {
  DramAddr d;
  d.bank = int(word >> 5) & 63;
  d.row = 16 * region + int(word >> 11);
  d.col = int(word >> 1) & 15;
  return d.key();
}

int cell_bit(uint32_t word, int pos) {
  const int half = int(word & 1);
  return pos < 256 ? 256 * half + pos : 512 + 32 * half + (pos - 256);
}

// Region outcome as the selector predicts it and as the unit reports it
struct RegionResult {
  int pc = 0;
  int region = 0;
  double ber = 0;
  size_t cells = 0;
  size_t words = 0;
  bool overflowed = false;
  uint32_t outcome = 0;
  int profile = 0;
  int rows = 32;
  bool no_slot = false;
};

// Predicted state of the defect unit and of the regions under test
class BootBench {
 public:
  explicit BootBench(Env& env) : env_(env) {
    masks_[0] = lk::profile0_mask();
    for (int p = 1; p < 7; p++) masks_[p] = masks_[0];
    masks_[7] = lk::profile7_mask();
    refcount_[0] = 1024 * kPcs;
  }

  // Wait out the table clear after reset, then place the carve-out pools
  void setup(const std::array<PoolCfg, 4>& pools = kPools) {
    env_.wait([this] { return (env_.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_BUSY_MASK) == 0; },
              4000, "ASSIGN_STATUS.BUSY to clear after reset");
    for (int c = 1; c < 4; c++) {
      pools_[c] = pools[c];
      reg_write(env_, LK_DEFECT_POOL_CFG(c),
                uint32_t(pools[c].base) << LK_DEFECT_POOL_CFG_BASE_SHIFT |
                    uint32_t(pools[c].size) << LK_DEFECT_POOL_CFG_SIZE_SHIFT,
                false, "POOL_CFG");
    }
    reg_write(env_, LK_DEFECT_POOL_CTRL, LK_DEFECT_POOL_CTRL_ENABLE_MASK, false, "POOL_CTRL");
    e_ = int(env_.apb_read(LK_CSR_ECC_CFG) & 7);
    std::printf("boot: pools at quarter regions %d, %d and %d with %d, %d and %d slots, e = %d\n", pools[1].base,
                pools[2].base, pools[3].base, pools[1].size, pools[2].size, pools[3].size, e_);
  }

  // With scan_only the test is the closing scan alone, which every cell of the model also fails
  void program_march(int last_block, bool scan_only = false) {
    const auto& elements = march_c_minus();
    for (size_t k = 0; k < elements.size(); k++) {
      uint32_t value = elements[k].down ? LK_DEFECT_MARCH_ELEMENT_DOWN_MASK : 0u;
      value |= uint32_t(elements[k].ops.size()) << LK_DEFECT_MARCH_ELEMENT_NUM_OPS_SHIFT;
      for (size_t op = 0; op < elements[k].ops.size(); op++)
        value |= elements[k].ops[op] << LK_DEFECT_MARCH_ELEMENT_OP_SHIFT(op);
      reg_write(env_, LK_DEFECT_MARCH_ELEMENT(k), value, false, "MARCH_ELEMENT");
    }
    reg_write(env_, LK_DEFECT_MARCH_BACKGROUND_LO, uint32_t(kBackground), false, "MARCH_BACKGROUND_LO");
    reg_write(env_, LK_DEFECT_MARCH_BACKGROUND_HI, uint32_t(kBackground >> 32), false, "MARCH_BACKGROUND_HI");
    reg_write(env_, LK_DEFECT_MARCH_CTRL,
              uint32_t(scan_only ? 0 : elements.size()) << LK_DEFECT_MARCH_CTRL_NUM_ELEMENTS_SHIFT |
                  uint32_t(last_block) << LK_DEFECT_MARCH_CTRL_LAST_BLOCK_SHIFT,
              false, "MARCH_CTRL");
    last_block_ = last_block;
  }

  void set_list_limit(uint32_t limit) {
    reg_write(env_, LK_DEFECT_LIST_LIMIT, limit, false, "LIST_LIMIT");
    list_limit_ = limit;
  }

  // Draw a region's cells over the blocks that the march tests and place them in the stack
  void draw(int pc, int region, double ber) {
    const uint64_t seed = mix64(env_.seed() * 1000003 + uint64_t(pc) * 1024 + uint64_t(region));
    lk::DefectMap map = lk::draw_defects(seed, ber, uint32_t(last_block_ + 1) * kWordsPerBlock, kWeakShare);
    place(pc, region, map, ber);
  }

  void place(int pc, int region, const lk::DefectMap& map, double ber) {
    for (const lk::DefectMap::Cell& cell : map.cells) {
      const DefectKind kind =
          cell.weak ? (cell.stuck_value ? kLeak1 : kLeak0) : (cell.stuck_value ? kStuck1 : kStuck0);
      env_.pc(pc).add_defect(cell_key(region, cell.word), Defect{uint16_t(cell_bit(cell.word, cell.pos)), kind});
    }
    maps_[{pc, region}] = map;
    bers_[{pc, region}] = ber;
    size_t weak = 0;
    for (const lk::DefectMap::Cell& cell : map.cells) weak += cell.weak;
    std::printf("boot: PC %d region %d: %zu cells placed (%zu weak) at a bit-error rate of %.0e\n", pc, region,
                map.cells.size(), weak, ber);
  }

  // Erasure list that the march leaves: every cell fails a read of the closing scan
  std::vector<lk::ErasureRecord> predicted_list(int pc, int region, bool& overflowed, size_t& words) const {
    auto it = maps_.find({pc, region});
    static const lk::DefectMap empty;
    const lk::DefectMap& map = it == maps_.end() ? empty : it->second;
    std::set<uint32_t> failing;
    for (const lk::DefectMap::Cell& cell : map.cells) failing.insert(cell.word);
    words = failing.size();
    return lk::erasure_list(map, list_limit_, overflowed);
  }

  // Start a march of one region and wait for it
  void march(int pc, int region) {
    reg_write(env_, LK_DEFECT_MARCH_REGION,
              uint32_t(region) << LK_DEFECT_MARCH_REGION_REGION_SHIFT | uint32_t(pc) << LK_DEFECT_MARCH_REGION_PC_SHIFT,
              false, "MARCH_REGION");
    raw(true);
    reg_write(env_, LK_DEFECT_MARCH_START, 1, false, "MARCH_START");
    env_.wait([this] { return (env_.apb_read(LK_DEFECT_MARCH_STATUS) & LK_DEFECT_MARCH_STATUS_BUSY_MASK) == 0; },
              40L * 16 * (last_block_ + 1) * 14 + 20000, "MARCH_STATUS.BUSY to clear");
    raw(false);
    bool overflowed = false;
    size_t words = 0;
    const std::vector<lk::ErasureRecord> list = predicted_list(pc, region, overflowed, words);
    const uint32_t status = env_.apb_read(LK_DEFECT_LIST_STATUS);
    std::printf("boot: march of PC %d region %d took %u cycles, %u failing words, list of %u records%s\n", pc,
                region, env_.apb_read(LK_DEFECT_MARCH_CYCLES), env_.apb_read(LK_DEFECT_MARCH_FAIL_WORDS),
                field(status, LK_DEFECT_LIST_STATUS_COUNT_MASK, LK_DEFECT_LIST_STATUS_COUNT_SHIFT),
                (status & LK_DEFECT_LIST_STATUS_OVERFLOW_MASK) ? ", overflowed" : "");
    expect_reg(env_, LK_DEFECT_MARCH_FAIL_WORDS, uint32_t(words), "MARCH_FAIL_WORDS");
    expect_reg(env_, LK_DEFECT_LIST_STATUS,
               uint32_t(list.size()) << LK_DEFECT_LIST_STATUS_COUNT_SHIFT |
                   (overflowed ? LK_DEFECT_LIST_STATUS_OVERFLOW_MASK : 0u),
               "LIST_STATUS after the march");
  }

  // Write SELECT for a region and wait for it
  RegionResult select(int pc, int region) {
    reg_write(env_, LK_DEFECT_SELECT,
              uint32_t(region) << LK_DEFECT_SELECT_REGION_SHIFT | uint32_t(pc) << LK_DEFECT_SELECT_PC_SHIFT, false,
              "SELECT");
    env_.wait([this] { return (env_.apb_read(LK_DEFECT_SELECT_STATUS) & LK_DEFECT_SELECT_STATUS_BUSY_MASK) == 0; },
              20000, "SELECT_STATUS.BUSY to clear");
    return check_selection(pc, region);
  }

  // Compare the unit's report of the last selection with the selector's prediction, and update the prediction
  RegionResult check_selection(int pc, int region) {
    RegionResult r;
    r.pc = pc;
    r.region = region;
    r.ber = bers_.count({pc, region}) ? bers_.at({pc, region}) : 0;
    r.cells = maps_.count({pc, region}) ? maps_.at({pc, region}).cells.size() : 0;
    const int current = profile_of(pc, region);
    const uint32_t status = env_.apb_read(LK_DEFECT_SELECT_STATUS);
    lk::Mask128 select_mask{};
    for (uint32_t w = 0; w < 4; w++)
      select_mask[w / 2] |= uint64_t(env_.apb_read(LK_DEFECT_SELECT_MASK(w))) << (32 * (w % 2));

    // Predict
    uint32_t outcome = LK_SELECT_REFUSED;
    int profile = current;
    bool install = false;
    bool no_slot = false;
    int folded = -1;
    lk::Mask128 mask = last_select_mask_;
    const std::vector<lk::ErasureRecord> list = predicted_list(pc, region, r.overflowed, r.words);
    if (current != 7) {
      const lk::SelectResult result = lk::select_rows(list, r.overflowed, lk::profile0_mask(), e_);
      std::array<bool, 8> installed{};
      for (int p = 0; p < 8; p++) installed[p] = p == 0 || p == 7 || refcount_[p] > 0;
      const lk::ProfileChoice choice = lk::choose_profile(result, masks_, installed, list, e_);
      outcome = outcome_code(result.outcome);
      install = choice.install;
      if (install) masks_[choice.profile] = result.mask;
      mask = result.mask;
      folded = result.folded;
      profile = choice.profile;
      if (profile != current) {
        const int cls = ols::slot_class(to_rows(masks_[profile]));
        int slot = 0;
        if (cls > 0 && !take_slot(cls, slot)) {
          no_slot = true;
          pool_exhausted_ |= 1u << (cls - 1);
          profile = current;
        } else {
          give_back(pc, region);
          slots_[{pc, region}] = slot;
          refcount_[current]--;
          refcount_[profile]++;
          profiles_[{pc, region}] = profile;
        }
      }
      if (outcome == LK_SELECT_UNPROTECTABLE) select_events_ |= LK_DEFECT_SELECT_EVENT_UNPROTECTABLE_MASK;
      if (outcome == LK_SELECT_OVERFLOWED) select_events_ |= LK_DEFECT_SELECT_EVENT_OVERFLOWED_MASK;
      if (outcome == LK_SELECT_SOLVE_FAILED) select_events_ |= LK_DEFECT_SELECT_EVENT_SOLVE_FAILED_MASK;
      last_select_mask_ = mask;
    }
    r.outcome = outcome;
    r.profile = profile;
    r.rows = lk::mask_rows(masks_[profile]);
    r.no_slot = no_slot;

    // Compare
    const uint32_t seen_outcome =
        field(status, LK_DEFECT_SELECT_STATUS_OUTCOME_MASK, LK_DEFECT_SELECT_STATUS_OUTCOME_SHIFT);
    const int seen_profile =
        int(field(status, LK_DEFECT_SELECT_STATUS_PROFILE_MASK, LK_DEFECT_SELECT_STATUS_PROFILE_SHIFT));
    const bool seen_install = status & LK_DEFECT_SELECT_STATUS_INSTALLED_MASK;
    const bool seen_no_slot = status & LK_DEFECT_SELECT_STATUS_NO_SLOT_MASK;
    const int seen_folded =
        int(field(status, LK_DEFECT_SELECT_STATUS_FOLDED_MASK, LK_DEFECT_SELECT_STATUS_FOLDED_SHIFT));
    bool ok = seen_outcome == outcome && seen_profile == profile && select_mask == mask;
    if (outcome != LK_SELECT_REFUSED)
      ok = ok && seen_install == install && seen_no_slot == no_slot && seen_folded == folded;
    if (!ok)
      TB_FAIL("PC %d region %d: SELECT_STATUS 0x%08x (outcome %s, profile %d, installed %d, no slot %d, folded %d) "
              "and SELECT_MASK %s, the selector predicts outcome %s, profile %d, installed %d, no slot %d, folded %d "
              "and mask %s",
              pc, region, status, outcome_text(seen_outcome), seen_profile, seen_install, seen_no_slot, seen_folded,
              mask_hex(select_mask).c_str(), outcome_text(outcome), profile, install, no_slot, folded,
              mask_hex(mask).c_str());
    else Report::get().pass_check();

    // The installed mask of the region's profile, bit for bit
    const lk::Mask128 installed_mask = read_profile(profile);
    if (installed_mask != masks_[profile])
      TB_FAIL("PC %d region %d: PROFILE_MASK(%d) reads %s, the selector predicts %s", pc, region, profile,
              mask_hex(installed_mask).c_str(), mask_hex(masks_[profile]).c_str());
    else Report::get().pass_check();
    std::printf("boot: PC %d region %d: %zu cells in %zu words, outcome %s, profile %d, %d check bits per word "
                "(full code %d)%s\n",
                pc, region, r.cells, r.words, outcome_text(outcome), profile, r.rows, kFullCodeRows,
                no_slot ? ", no slot" : "");
    std::fflush(stdout);
    return r;
  }

  lk::Mask128 read_profile(int profile) {
    lk::Mask128 mask{};
    for (uint32_t w = 0; w < 4; w++)
      mask[w / 2] |= uint64_t(env_.apb_read(LK_DEFECT_PROFILE_MASK(profile, w))) << (32 * (w % 2));
    return mask;
  }

  // Run the boot flow over a range of regions in the PCs of a mask, checking each selection as it ends
  std::vector<RegionResult> boot(uint32_t pc_mask, int first, int last, uint32_t steps) {
    std::vector<RegionKey> order;
    for (int pc = 0; pc < kPcs; pc++)
      if ((pc_mask >> pc) & 1)
        for (int region = first; region <= last; region++) order.push_back({pc, region});
    reg_write(env_, LK_DEFECT_BOOT_CTRL, steps | pc_mask << LK_DEFECT_BOOT_CTRL_PC_MASK_SHIFT, false, "BOOT_CTRL");
    reg_write(env_, LK_DEFECT_BOOT_RANGE,
              uint32_t(first) << LK_DEFECT_BOOT_RANGE_FIRST_SHIFT | uint32_t(last) << LK_DEFECT_BOOT_RANGE_LAST_SHIFT,
              false, "BOOT_RANGE");
    const int64_t start = env_.cycle();
    const auto wall = std::chrono::steady_clock::now();
    std::printf("progress: cycle %lld: boot flow over %zu regions started\n", (long long)start, order.size());
    std::fflush(stdout);
    raw(true);
    reg_write(env_, LK_DEFECT_BOOT_START, 1, false, "BOOT_START");

    const bool fills = steps & LK_DEFECT_BOOT_CTRL_FILL_MASK;
    std::vector<RegionResult> results;
    size_t next = 0;
    bool marched = false;
    int64_t report = start + 16384;
    const int64_t limit = int64_t(order.size()) * 400000 + 100000;
    while (true) {
      const uint32_t status = env_.apb_read(LK_DEFECT_BOOT_STATUS);
      if (!(status & LK_DEFECT_BOOT_STATUS_BUSY_MASK)) break;
      const uint32_t step = field(status, LK_DEFECT_BOOT_STATUS_STEP_MASK, LK_DEFECT_BOOT_STATUS_STEP_SHIFT);
      const RegionKey at = {int(field(status, LK_DEFECT_BOOT_STATUS_PC_MASK, LK_DEFECT_BOOT_STATUS_PC_SHIFT)),
                            int(field(status, LK_DEFECT_BOOT_STATUS_REGION_MASK, LK_DEFECT_BOOT_STATUS_REGION_SHIFT))};
      marched |= step == LK_BOOT_MARCH;

      // Without a fill, check a selection once the next region's march has started
      if (!fills && next + 1 < order.size() && at == order[next + 1] && step == LK_BOOT_MARCH) {
        if (steps & LK_DEFECT_BOOT_CTRL_SELECT_MASK)
          results.push_back(check_selection(order[next].first, order[next].second));
        next++;
      }

      // Check a selection once its region reaches the fill
      if (next < order.size() && at != order[next] &&
          std::find(order.begin() + long(next), order.end(), at) != order.end()) {
        TB_FAIL("boot: BOOT_STATUS moved to PC %d region %d before the fill of PC %d region %d was seen", at.first,
                at.second, order[next].first, order[next].second);
        next = size_t(std::find(order.begin(), order.end(), at) - order.begin());
      }
      if (next < order.size() && at == order[next] && step == LK_BOOT_FILL) {
        if (steps & LK_DEFECT_BOOT_CTRL_SELECT_MASK) results.push_back(check_selection(at.first, at.second));
        const double seconds =
            std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
        std::printf("progress: cycle %lld: PC %d region %d filling, %lld cycles and %.0f s since the start\n",
                    (long long)env_.cycle(), at.first, at.second, (long long)(env_.cycle() - start), seconds);
        std::fflush(stdout);
        next++;
      }
      if (env_.cycle() >= report) {
        const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
        std::printf("progress: cycle %lld: step %u on PC %d region %d, %.0f s since the start\n",
                    (long long)env_.cycle(), step, at.first, at.second, seconds);
        std::fflush(stdout);
        report += 16384;
      }
      if (env_.cycle() - start > limit) {
        TB_FAIL("boot: flow still busy after %lld cycles", (long long)limit);
        break;
      }
      env_.run(kPollCycles);
    }
    raw(false);
    if (!fills && next + 1 == order.size()) {
      if (steps & LK_DEFECT_BOOT_CTRL_SELECT_MASK)
        results.push_back(check_selection(order[next].first, order[next].second));
      next++;
    }
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall).count();
    const uint32_t cycles = env_.apb_read(LK_DEFECT_BOOT_CYCLES);
    std::printf("boot: flow over %zu regions took %u cycles (%.0f cycles per region), %.0f s of simulation\n",
                order.size(), cycles, double(cycles) / double(order.size()), seconds);
    check(next == order.size(), "boot: the flow did not report every region");
    check(marched || !(steps & LK_DEFECT_BOOT_CTRL_MARCH_MASK), "boot: BOOT_STATUS never showed the march step");
    expect_reg(env_, LK_DEFECT_BOOT_COUNT, uint32_t(order.size()), "BOOT_COUNT");
    const uint32_t status = env_.apb_read(LK_DEFECT_BOOT_STATUS);
    check((status & LK_DEFECT_BOOT_STATUS_DONE_MASK) != 0, "boot: BOOT_STATUS.DONE is clear after the flow");
    env_.run(16);
    return results;
  }

  // Reference counts, busy bits, pools and events against the prediction
  void check_totals() {
    uint32_t busy = 0;
    for (int p = 0; p < 8; p++) {
      char what[48];
      std::snprintf(what, sizeof(what), "PROFILE_REFCOUNT(%d)", p);
      expect_reg(env_, LK_DEFECT_PROFILE_REFCOUNT(p), uint32_t(refcount_[p]), what);
      if (refcount_[p] > 0) busy |= 1u << p;
      const lk::Mask128 mask = read_profile(p);
      if (mask != masks_[p])
        TB_FAIL("PROFILE_MASK(%d) reads %s, the selector predicts %s", p, mask_hex(mask).c_str(),
                mask_hex(masks_[p]).c_str());
      else Report::get().pass_check();
    }
    expect_reg(env_, LK_DEFECT_PROFILE_BUSY, busy, "PROFILE_BUSY");
    for (int c = 1; c < 4; c++) {
      char what[48];
      std::snprintf(what, sizeof(what), "POOL_STATUS(%d)", c);
      expect_reg(env_, LK_DEFECT_POOL_STATUS(c),
                 uint32_t(available(c)) << LK_DEFECT_POOL_STATUS_AVAILABLE_SHIFT |
                     uint32_t(queues_[c].size()) << LK_DEFECT_POOL_STATUS_QUEUED_SHIFT,
                 what);
    }
    expect_reg(env_, LK_DEFECT_POOL_EVENT, pool_exhausted_ << LK_DEFECT_POOL_EVENT_EXHAUSTED_SHIFT, "POOL_EVENT");
    expect_reg(env_, LK_DEFECT_SELECT_EVENT, select_events_, "SELECT_EVENT");
  }

  // Give the stack models the profile and slot of every region that left profile 0
  void mirror() {
    for (const auto& [key, profile] : profiles_) {
      env_.pc(key.first).set_region(key.second, to_rows(masks_[profile]), slots_[key]);
      std::printf("boot: PC %d region %d on profile %d, class %d slot %d\n", key.first, key.second, profile,
                  ols::slot_class(to_rows(masks_[profile])), slots_[key]);
    }
  }

  int profile_of(int pc, int region) const {
    auto it = profiles_.find({pc, region});
    return it == profiles_.end() ? 0 : it->second;
  }
  int refcount(int profile) const { return refcount_[profile]; }
  int available(int cls) const { return pools_[cls].size - bumped_[cls] + int(queues_[cls].size()); }
  uint32_t pool_exhausted() const { return pool_exhausted_; }
  uint32_t select_events() const { return select_events_; }
  void clear_select_events() { select_events_ = 0; }
  int e() const { return e_; }
  const lk::DefectMap* map_of(int pc, int region) const {
    auto it = maps_.find({pc, region});
    return it == maps_.end() ? nullptr : &it->second;
  }

  void raw(bool on) {
    for (int pc = 0; pc < kPcs; pc++) env_.pc(pc).set_raw(on);
  }

 private:
  // A pool keeps its last slot for migration, so it is exhausted with one slot left
  bool take_slot(int cls, int& slot) {
    if (available(cls) <= 1) return false;
    if (!queues_[cls].empty()) {
      slot = queues_[cls].front();
      queues_[cls].pop_front();
      return true;
    }
    slot = pools_[cls].base + (1 << (cls - 1)) * bumped_[cls];
    bumped_[cls]++;
    return true;
  }

  void give_back(int pc, int region) {
    const int old = profile_of(pc, region);
    const int cls = ols::slot_class(to_rows(masks_[old]));
    if (old == 0 || cls == 0) return;
    if (queues_[cls].size() < 8) queues_[cls].push_back(slots_[{pc, region}]);
  }

  Env& env_;
  int e_ = 1;
  int last_block_ = kLastBlock;
  uint32_t list_limit_ = lk::kDefaultListRecords;
  std::array<lk::Mask128, 8> masks_{};
  std::array<int, 8> refcount_{};
  std::array<PoolCfg, 4> pools_{};
  std::array<int, 4> bumped_{};
  std::array<std::deque<int>, 4> queues_{};
  uint32_t pool_exhausted_ = 0;
  uint32_t select_events_ = 0;
  lk::Mask128 last_select_mask_ = lk::profile0_mask();
  std::map<RegionKey, int> profiles_;
  std::map<RegionKey, int> slots_;
  std::map<RegionKey, lk::DefectMap> maps_;
  std::map<RegionKey, double> bers_;
};

void boot_env(Env& env) {
  env.map_cfg.carve_k = kCarveK;
  env.start();
}

// Lines of the regions under test: those that hold cells first, then others of the region
std::vector<uint64_t> region_lines(Env& env, const BootBench& bench, const std::vector<RegionKey>& regions,
                                   size_t per_region) {
  std::vector<uint64_t> lines;
  for (const RegionKey& key : regions) {
    std::set<uint32_t> keys;
    if (const lk::DefectMap* map = bench.map_of(key.first, key.second))
      for (const lk::DefectMap::Cell& cell : map->cells) {
        if (keys.size() >= per_region / 2) break;
        keys.insert(cell_key(key.second, cell.word));
      }
    while (keys.size() < per_region) {
      DramAddr d;
      d.bank = int(env.rng().range(0, 63));
      d.row = 16 * key.second + int(env.rng().range(0, 15));
      d.col = int(env.rng().range(0, 15));
      keys.insert(d.key());
    }
    for (uint32_t k : keys) lines.push_back(env.map().encode(DramAddr::from_key(key.first, k)));
  }
  return lines;
}

// Write every line, run mixed traffic over them, then read them all back
void traffic(Env& env, const std::vector<uint64_t>& lines, int64_t count) {
  std::printf("progress: cycle %lld: writing %zu lines of the booted regions\n", (long long)env.cycle(),
              lines.size());
  for (size_t k = 0; k < lines.size(); k++) {
    TxnPtr t = write_line(env, int(k % kPorts), int(k % 4), lines[k], Strobe::kFull);
    t->expect_resp = {kOkay};
  }
  run_traffic(env, 60 * int64_t(lines.size()) + 20000);

  progress(env, "mixed traffic on the booted regions");
  for (int p = 0; p < kPorts; p++) {
    auto left = std::make_shared<int64_t>(count);
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, lines, left, rng](AxiMaster& m) {
      while (*left > 0 && m.queued() < 6) {
        const uint64_t line = lines[rng->range(0, int64_t(lines.size()) - 1)];
        const int id = int(rng->range(0, 3));
        TxnPtr t = rng->chance(0.5) ? make_write(env.map(), *rng, m.port(), id, line, 0, 6, kIncr,
                                                 rng->chance(0.5) ? Strobe::kPartial : Strobe::kFull)
                                    : make_read(env.map(), m.port(), id, line, 0, 6, kIncr);
        t->expect_resp = {kOkay};
        m.submit(t);
        --*left;
      }
    };
  }
  run_traffic(env, 200 * count + 20000);
  detach_all(env);

  std::printf("progress: cycle %lld: reading back %zu lines\n", (long long)env.cycle(), lines.size());
  for (size_t k = 0; k < lines.size(); k++) {
    TxnPtr t = make_read(env.map(), int(k % kPorts), 200, lines[k], 0, 6, kIncr);
    t->expect_resp = {kOkay};
    env.port(int(k % kPorts)).submit(t);
  }
  run_traffic(env, 60 * int64_t(lines.size()) + 20000);
  for (int pc = 0; pc < kPcs; pc++)
    std::printf("stats: PC %d: %lld reads of degraded lines, %lld check-column reads and %lld writes\n", pc,
                (long long)env.pc(pc).degraded_reads(), (long long)env.pc(pc).ccol_reads(),
                (long long)env.pc(pc).ccol_writes());
}

void print_counts(const std::vector<RegionResult>& results) {
  std::printf("counts: %-4s %-7s %-6s %-6s %-14s %-8s %s\n", "PC", "region", "BER", "cells", "outcome", "profile",
              "check bits (full code 128)");
  for (const RegionResult& r : results)
    std::printf("counts: %-4d %-7d %-6.0e %-6zu %-14s %-8d %d%s\n", r.pc, r.region, r.ber, r.cells,
                outcome_text(r.outcome), r.profile, r.rows, r.no_slot ? " (no slot, stays on profile 0)" : "");
}

// Boot a range of regions of every PC, each at its own rate, then carry traffic on them
void boot_and_traffic(Env& env, const std::vector<double>& rates, uint32_t pc_mask, int first, int last,
                      int last_block, bool scan_only, bool fill, size_t lines_per_region, int64_t mixed) {
  boot_env(env);
  BootBench bench(env);
  bench.setup();
  bench.program_march(last_block, scan_only);
  std::vector<RegionKey> regions;
  size_t n = 0;
  for (int pc = 0; pc < kPcs; pc++)
    for (int region = first; region <= last && ((pc_mask >> pc) & 1); region++, n++) {
      bench.draw(pc, region, rates[n % rates.size()]);
      regions.push_back({pc, region});
    }
  const std::vector<RegionResult> results =
      bench.boot(pc_mask, first, last,
                 LK_DEFECT_BOOT_CTRL_MARCH_MASK | LK_DEFECT_BOOT_CTRL_SELECT_MASK |
                     (fill ? LK_DEFECT_BOOT_CTRL_FILL_MASK : 0u));
  bench.check_totals();
  print_counts(results);
  bench.mirror();
  traffic(env, region_lines(env, bench, regions, lines_per_region), mixed);
}

// One word with cells at data bits, placed in a region as stuck cells
lk::DefectMap word_cells(uint32_t word, const std::vector<int>& bits) {
  lk::DefectMap map;
  for (size_t k = 0; k < bits.size(); k++)
    map.cells.push_back({word, uint16_t(bits[k]), (k & 1) != 0, false});
  return map;
}

// RAS interrupt of an exhausted pool, through both interrupt levels
void check_slot_exhausted_irq(Env& env, bool expected) {
  const uint32_t raw = env.apb_read(LK_RAS_IRQ_RAW);
  check(((raw & LK_RAS_IRQ_SLOT_EXHAUSTED_MASK) != 0) == expected,
        expected ? "RAS IRQ_RAW.SLOT_EXHAUSTED is clear after a selection found its pool exhausted"
                 : "RAS IRQ_RAW.SLOT_EXHAUSTED is set without an exhausted pool");
  if (!expected) return;

  // Masked at the RAS window
  expect_reg(env, LK_RAS_IRQ_STATUS, 0, "RAS IRQ_STATUS with SLOT_EXHAUSTED disabled");
  check((env.apb_read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_RAS_MASK) == 0,
        "IRQ_RAW.RAS is set with SLOT_EXHAUSTED disabled in the RAS window");
  check(!env.irq(), "irq_o is high with SLOT_EXHAUSTED disabled");

  // Enabled at both levels
  reg_write(env, LK_RAS_IRQ_ENABLE, LK_RAS_IRQ_SLOT_EXHAUSTED_MASK, false, "RAS IRQ_ENABLE");
  reg_write(env, LK_CSR_IRQ_ENABLE, LK_CSR_IRQ_RAS_MASK, false, "IRQ_ENABLE");
  env.run(4);
  check((env.apb_read(LK_CSR_IRQ_STATUS) & LK_CSR_IRQ_RAS_MASK) != 0, "IRQ_STATUS.RAS is clear with SLOT_EXHAUSTED");
  env.run(2);
  check(env.irq(), "irq_o is low with SLOT_EXHAUSTED enabled");
  reg_write(env, LK_RAS_IRQ_STATUS, LK_RAS_IRQ_SLOT_EXHAUSTED_MASK, false, "RAS IRQ_STATUS clear");
  env.run(4);
  check((env.apb_read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_SLOT_EXHAUSTED_MASK) == 0,
        "RAS IRQ_RAW.SLOT_EXHAUSTED stays set after its clear");
  env.run(2);
  check(!env.irq(), "irq_o stays high after SLOT_EXHAUSTED was cleared");
}

}  // namespace

// The zero fill alone takes 16,384 cycles or more per region, so the CI case leaves it to the rate runs and
// writes every line of its traffic in full first.
TB_TEST(boot_flow, kReducedOnly, 200000,
        "boot flow (March C- over the first 8 blocks and selection from the pools) on one region of each PC with "
        "cells drawn at 1e-4 and 1e-3; every selection, installed mask, reference count and pool matches the C++ "
        "selector, and traffic on the regions reads back as written") {
  boot_and_traffic(env, {1e-4, 1e-3}, (1u << kPcs) - 1, 100, 100, 7, false, false, 24, 200);
}

// Whole regions at the three rates, outside CI. The march is the closing scan alone (65,536 columns instead of
// 229,376 for March C-), because every stuck and weak cell of the model fails the scan and the run is then a
// third as long.
TB_TEST(boot_rate_1e5, kReducedOnly, 0, "boot flow over a whole region with cells drawn at 1e-5, and traffic on it") {
  boot_and_traffic(env, {1e-5}, 1u, 200, 200, kLastBlock, true, true, 64, 600);
}

TB_TEST(boot_rate_1e4, kReducedOnly, 0, "boot flow over a whole region with cells drawn at 1e-4, and traffic on it") {
  boot_and_traffic(env, {1e-4}, 1u, 200, 200, kLastBlock, true, true, 64, 600);
}

TB_TEST(boot_rate_1e3, kReducedOnly, 0, "boot flow over a whole region with cells drawn at 1e-3, and traffic on it") {
  boot_and_traffic(env, {1e-3}, 1u, 200, 200, kLastBlock, true, true, 64, 600);
}

TB_TEST(boot_three_erasures, kReducedOnly, 300000,
        "a word with erasures at data bits 1, 16 and 17 under e = 1: the selection ends as the selector predicts, "
        "the region takes profile 7 and its event, and a second SELECT of the region is refused") {
  boot_env(env);
  BootBench bench(env);
  bench.setup();
  bench.program_march(0);
  const int pc = kPcs - 1;
  const int region = 300;
  bench.place(pc, region, word_cells(5, {1, 16, 17}), 0);
  bench.march(pc, region);
  const RegionResult first = bench.select(pc, region);
  check(first.profile == 7, "the three-erasure region did not take profile 7");
  expect_reg(env, LK_DEFECT_SELECT_EVENT, bench.select_events(), "SELECT_EVENT after the selection");
  check(bench.select_events() != 0, "the three-erasure selection raised no event");
  const uint32_t cycles = env.apb_read(LK_DEFECT_SELECT_CYCLES);

  // Second selection
  reg_write(env, LK_DEFECT_SELECT_EVENT, 7, false, "SELECT_EVENT clear");
  bench.clear_select_events();
  const RegionResult second = bench.select(pc, region);
  check(second.outcome == LK_SELECT_REFUSED, "a second selection of a profile-7 region was not refused");
  expect_reg(env, LK_DEFECT_SELECT_EVENT, 0, "SELECT_EVENT after the refused selection");
  expect_reg(env, LK_DEFECT_SELECT_CYCLES, cycles, "SELECT_CYCLES after the refused selection");
  bench.check_totals();
}

TB_TEST(boot_list_overflow, kReducedOnly, 300000,
        "a march at 1e-4 over 16 blocks with LIST_LIMIT at 8: the list overflows, MARCH_FAIL_WORDS counts every "
        "failing word, and the selection makes the region unprotectable on profile 7") {
  boot_env(env);
  BootBench bench(env);
  bench.setup();
  bench.program_march(15);
  bench.set_list_limit(8);
  const int region = 310;
  bench.draw(0, region, 1e-4);
  bench.march(0, region);
  const RegionResult r = bench.select(0, region);
  check(r.overflowed, "the drawn map did not overflow a list of 8 records");
  check(r.profile == 7, "the overflowed region did not take profile 7");
  reg_write(env, LK_DEFECT_LIST_CLEAR, 1, false, "LIST_CLEAR");
  expect_reg(env, LK_DEFECT_LIST_STATUS, 0, "LIST_STATUS after LIST_CLEAR");
  bench.check_totals();
}

TB_TEST(boot_shared_profile, kReducedOnly, 200000,
        "two regions with the same cells marched and selected in one boot flow share one installed profile, whose "
        "reference count is 2, each with its own pool slot") {
  boot_env(env);
  BootBench bench(env);
  bench.setup();
  bench.program_march(0);
  const int region = 320;
  for (int k = 0; k < 2; k++) bench.place(0, region + k, word_cells(9, {3, 40}), 0);
  const std::vector<RegionResult> results =
      bench.boot(1u, region, region + 1, LK_DEFECT_BOOT_CTRL_MARCH_MASK | LK_DEFECT_BOOT_CTRL_SELECT_MASK);
  check(results.size() == 2, "the flow did not report both regions");
  if (results.size() == 2) {
    check(results[0].profile != 0 && results[0].profile == results[1].profile,
          "the two regions did not end on one shared profile");
    check(bench.refcount(results[0].profile) == 2, "the shared profile's predicted reference count is not 2");
  }
  bench.check_totals();
  print_counts(results);
}

TB_TEST(boot_pool_exhausted, kReducedOnly, 400000,
        "selections that find their pool with only the spare left: NO_SLOT and POOL_EVENT.EXHAUSTED are set, the "
        "RAS window raises SLOT_EXHAUSTED through IRQ_STATUS to irq_o, and the region stays on profile 0") {
  boot_env(env);

  // Find the class that the cells need, then give that pool two slots
  const lk::DefectMap cells = word_cells(17, {2, 70});
  bool overflowed = false;
  const std::vector<lk::ErasureRecord> list = lk::erasure_list(cells, lk::kDefaultListRecords, overflowed);
  const lk::SelectResult result = lk::select_rows(list, overflowed, lk::profile0_mask(), 1);
  const int cls = ols::slot_class(to_rows(result.mask));
  std::printf("boot: the cells need a class-%d slot\n", cls);
  check(cls > 0, "the directed cells need no inline rows");
  std::array<PoolCfg, 4> pools = kPools;
  if (cls > 0) pools[cls].size = 2;

  BootBench bench(env);
  bench.setup(pools);
  bench.program_march(0);
  const int region = 330;
  for (int k = 0; k < 3; k++) bench.place(0, region + k, cells, 0);
  check_slot_exhausted_irq(env, false);
  for (int k = 0; k < 3; k++) {
    bench.march(0, region + k);
    const RegionResult r = bench.select(0, region + k);
    check(k == 0 ? !r.no_slot : r.no_slot, k == 0 ? "the first region found no slot" : "a pool with only its spare "
                                                                                       "left handed out a slot");
    if (k == 1) {
      check(bench.profile_of(0, region + k) == 0, "the region without a slot left profile 0");
      bench.check_totals();
      check_slot_exhausted_irq(env, true);
    }
  }
  bench.check_totals();
  reg_write(env, LK_DEFECT_POOL_EVENT, LK_DEFECT_POOL_EVENT_EXHAUSTED_MASK, false, "POOL_EVENT clear");
  expect_reg(env, LK_DEFECT_POOL_EVENT, 0, "POOL_EVENT after its clear");
}

}  // namespace tb
