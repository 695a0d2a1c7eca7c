// Online migration tests
#include <unistd.h>

#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "lk_hbmc_regs.h"
#include "ols_codec.h"
#include "ols_select.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kCarve = 12;
constexpr int kRegionLines = 16384;
constexpr int kMargin = 1;  // ECC_CFG.E after reset
constexpr int kAnchorRegion = 1000;

// Line of a region by its place in the walk: row[3:0], bank, column
uint64_t walk_line(const Env& env, int pc, int region, int index) {
  return line_at(env, pc, (index >> 4) & 63, 16 * region + (index >> 10), index & 15);
}

TxnPtr read_okay(Env& env, int port, int id, uint64_t addr, int len = 0) {
  TxnPtr t = make_read(env.map(), port, id, addr, len, 6, kIncr);
  t->expect_resp.assign(size_t(len + 1), kOkay);
  env.port(port).submit(t);
  return t;
}

lk::Mask128 to_select(const ols::Rows128& mask) { return {mask.w[0], mask.w[1]}; }

ols::Rows128 random_mask(Rng& rng, int inline_rows) {
  ols::Rows128 mask = ols::profile0_mask();
  std::vector<int> rows;
  for (int r = ols::kBaseRows; r < ols::kRows; r++) rows.push_back(r);
  for (int k = 0; k < inline_rows; k++) {
    const int pick = int(rng.range(k, int64_t(rows.size()) - 1));
    std::swap(rows[k], rows[pick]);
    mask.set(rows[k], true);
  }
  return mask;
}

// Profiles, pools and migration orders through the defect window, mirrored into the stack models
// The pools take quarter regions 0 to 19 of the carve-out, 20 to 31 are left for ASSIGN, and the erasure
// lists take the top 16.
class Migrations {
 public:
  explicit Migrations(Env& env) : env_(env) {
    masks_[0] = ols::profile0_mask();
    for (int p = 1; p < 7; p++) masks_[p] = masks_[0];
    masks_[7] = ols::profile7_mask();
    env_.wait([this] { return (env_.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_BUSY_MASK) == 0; },
              4000, "ASSIGN_STATUS.BUSY to clear after reset");
    const uint32_t pools[4][2] = {{0, 0}, {0, 4}, {4, 4}, {12, 2}};
    for (int c = 1; c <= 3; c++) write(LK_DEFECT_POOL_CFG(c),
            pools[c][0] << LK_DEFECT_POOL_CFG_BASE_SHIFT | pools[c][1] << LK_DEFECT_POOL_CFG_SIZE_SHIFT, "POOL_CFG");
    write(LK_DEFECT_POOL_CTRL, 1, "POOL_CTRL");
  }

  void write(uint32_t addr, uint32_t data, const char* what) {
    bool slverr = false;
    env_.apb_write(addr, data, &slverr);
    if (slverr) TB_FAIL("cycle %lld: the write of %s returned PSLVERR", (long long)env_.cycle(), what);
  }

  // Install a mask and give the profile one region, because only a profile in use can take a migration
  void install(int profile, const ols::Rows128& mask, int anchor = kAnchorRegion, int slot = 20) {
    for (uint32_t w = 0; w < 4; w++)
      write(LK_DEFECT_PROFILE_MASK(profile, w), uint32_t(mask.w[w / 2] >> (32 * (w % 2))), "PROFILE_MASK");
    masks_[profile] = mask;
    std::printf("profile %d: %d inline rows, class %d\n", profile, ols::inline_count(mask), ols::slot_class(mask));
    assign(kPcs - 1, anchor, profile, slot);
  }

  // Assign a region to a slot outside the pools
  void assign(int pc, int region, int profile, int slot) {
    write(LK_DEFECT_ASSIGN_SLOT, uint32_t(slot), "ASSIGN_SLOT");
    write(LK_DEFECT_ASSIGN, uint32_t(region) << LK_DEFECT_ASSIGN_REGION_SHIFT | uint32_t(pc) << LK_DEFECT_ASSIGN_PC_SHIFT |
                                uint32_t(profile) << LK_DEFECT_ASSIGN_PROFILE_SHIFT,
          "ASSIGN");
    env_.pc(pc).set_region(region, masks_[profile], slot);
    env_.run(8);
  }

  // Store an empty erasure list for a region, so that a record intake finds a readable list
  void store_empty_list(int pc, int region) {
    write(LK_DEFECT_LIST_CLEAR, 1, "LIST_CLEAR");
    write(LK_DEFECT_LIST_XFER, uint32_t(region) << LK_DEFECT_LIST_XFER_REGION_SHIFT | uint32_t(pc) << LK_DEFECT_LIST_XFER_PC_SHIFT,
          "LIST_XFER");
    env_.wait([this] { return (env_.apb_read(LK_DEFECT_LIST_HOLDER) & LK_DEFECT_LIST_HOLDER_BUSY_MASK) == 0; }, 200000,
              "LIST_HOLDER.BUSY to clear after a store");
  }

  void order(int pc, int region, int profile) {
    write(LK_DEFECT_MIGRATE, uint32_t(region) << LK_DEFECT_MIGRATE_REGION_SHIFT | uint32_t(pc) << LK_DEFECT_MIGRATE_PC_SHIFT |
                                 uint32_t(profile) << LK_DEFECT_MIGRATE_PROFILE_SHIFT,
          "MIGRATE");
    begin(pc, region);
  }

  void begin(int pc, int region) {
    env_.pc(pc).set_migrating(region, true);
    pc_ = pc;
    region_ = region;
    std::printf("progress: cycle %lld: PC %d region %d migrating\n", (long long)env_.cycle(), pc, region);
    std::fflush(stdout);
  }

  bool busy() { return env_.apb_read(LK_DEFECT_MIGRATE_STATUS) & LK_DEFECT_MIGRATE_STATUS_BUSY_MASK; }

  // Walk position of the running migration
  int line() { return int(env_.apb_read(LK_RAS_MIGRATE_STATUS) & LK_RAS_MIGRATE_STATUS_LINE_MASK); }

  // Wait for the release and move the stack model to the new entry
  bool finish(int64_t limit, const std::function<void(int)>& on_line = nullptr) {
    const int64_t start = env_.cycle();
    int64_t next_report = start + 20000;
    while (busy()) {
      const int at = line();
      if (on_line) on_line(at);
      if (env_.cycle() >= next_report) {
        std::printf("progress: cycle %lld: migration at line %d\n", (long long)env_.cycle(), at);
        std::fflush(stdout);
        next_report += 20000;
      }
      if (env_.cycle() - start > limit) {
        TB_FAIL("the migration of PC %d region %d was not released within %lld cycles (line %d)", pc_, region_,
                (long long)limit, at);
        return false;
      }
      env_.run(16);
    }
    const uint32_t status = env_.apb_read(LK_DEFECT_MIGRATE_STATUS);
    const uint32_t ras = env_.apb_read(LK_RAS_MIGRATE_REGION);
    new_profile_ = int((ras & LK_RAS_MIGRATE_REGION_NEW_PROFILE_MASK) >> LK_RAS_MIGRATE_REGION_NEW_PROFILE_SHIFT);
    new_slot_ = int((status & LK_DEFECT_MIGRATE_STATUS_SLOT_MASK) >> LK_DEFECT_MIGRATE_STATUS_SLOT_SHIFT);
    cycles_ = env_.cycle() - start;
    env_.pc(pc_).set_region(region_, masks_[new_profile_], new_slot_);
    env_.pc(pc_).set_migrating(region_, false);
    std::printf("progress: cycle %lld: migration released after %lld cycles, profile %d slot %d\n",
                (long long)env_.cycle(), (long long)cycles_, new_profile_, new_slot_);
    std::fflush(stdout);
    return true;
  }

  const ols::Rows128& mask(int profile) const { return masks_[profile]; }
  void set_mask(int profile, const ols::Rows128& mask) { masks_[profile] = mask; }
  int new_profile() const { return new_profile_; }
  int64_t cycles() const { return cycles_; }

 private:
  Env& env_;
  std::array<ols::Rows128, 8> masks_;
  int pc_ = 0;
  int region_ = 0;
  int new_profile_ = 0;
  int new_slot_ = 0;
  int64_t cycles_ = 0;
};

void setup(Env& env) {
  env.set_fill(Fill::kCodeword);
  env.map_cfg.carve_k = kCarve;
  env.start();
}

// Traffic that follows the walk
struct Follow {
  int pc = 0;
  int region = 0;
  int at = 0;
  int64_t left = 0;
  std::set<uint64_t> touched;
};

void attach_follow(Env& env, const std::shared_ptr<Follow>& follow, int behind, int ahead) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, follow, rng, behind, ahead](AxiMaster& m) {
      while (follow->left > 0 && m.queued() < 4) {
        const int index = std::clamp(follow->at + int(rng->range(-behind, ahead)), 0, kRegionLines - 1);
        const uint64_t line = walk_line(env, follow->pc, follow->region, index);
        const int id = int(rng->range(0, 7));
        const int64_t kind = rng->range(0, 99);
        if (kind < 35) {
          m.submit(make_write(env.map(), *rng, m.port(), id, line, 0, 6, kIncr, Strobe::kFull));
        } else if (kind < 60) {
          m.submit(make_write(env.map(), *rng, m.port(), id, line, 0, 6, kIncr, Strobe::kPartial));
        } else {
          TxnPtr r = make_read(env.map(), m.port(), id, line, 0, 6, kIncr);
          r->expect_resp = {kOkay};
          m.submit(r);
        }
        follow->touched.insert(line);
        --follow->left;
      }
    };
  }
}

void read_back(Env& env, const std::set<uint64_t>& lines) {
  std::printf("progress: cycle %lld: reading back %zu lines\n", (long long)env.cycle(), lines.size());
  std::fflush(stdout);
  int k = 0;
  for (uint64_t line : lines) {
    read_okay(env, k % kPorts, 100 + k % 4, line);
    k++;
  }
  run_traffic(env, 40 * int64_t(lines.size()) + 20000);
}

void expect_register(Env& env, uint32_t addr, uint32_t mask, uint32_t want, const char* what) {
  const uint32_t seen = env.apb_read(addr) & mask;
  std::printf("%s: 0x%x\n", what, seen);
  if (seen != want) TB_FAIL("%s reads 0x%x, expected 0x%x", what, seen, want);
}

// Writes and reads around the walk
TB_TEST(migrate_writes, kReducedOnly, 3000000,
        "full and partial writes and reads from every port to lines just behind and ahead of a running migration "
        "of a region from profile 0 to a profile with inline rows; every read returns OKAY and no older data than "
        "an earlier write, and the lines read back after the release") {
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  const int profile = 1 + int(rng.range(0, 1));
  migrations.install(profile, random_mask(rng, profile == 1 ? int(rng.range(8, 32)) : int(rng.range(40, 64))));
  migrations.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");

  auto follow = std::make_shared<Follow>();
  follow->region = 40 + int(rng.range(0, 100));
  follow->left = 1000000;
  attach_follow(env, follow, 48, 160);
  env.run(500);
  migrations.order(0, follow->region, profile);
  migrations.finish(2000000, [&follow](int at) { follow->at = at; });
  follow->left = 0;
  detach_all(env);
  env.drain();

  expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, 1, "MIGRATE_COUNT");
  expect_register(env, LK_RAS_MIGRATE_POISON, ~0u, 0, "MIGRATE_POISON");
  check(migrations.new_profile() == profile, "MIGRATE_REGION names another profile than the order");
  std::printf("migrate_writes: %zu lines touched during the walk\n", follow->touched.size());
  read_back(env, follow->touched);
}

// Uncorrectable lines inside bursts during a migration
TB_TEST(migrate_burst_slverr, kReducedOnly, 3000000,
        "8-beat read bursts over a migrating region, each with one uncorrectable line; that beat returns SLVERR and "
        "the others their data, a second burst of the same ID completes after the first, and every uncorrectable "
        "line is written poisoned by the migration") {
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, int(rng.range(40, 64))));
  migrations.write(LK_RAS_MIGRATE_PACE, 2, "MIGRATE_PACE");
  const int region = 200 + int(rng.range(0, 100));

  // Pick bursts over the walk and their bad beats
  struct Burst {
    uint64_t addr;
    int bad;
  };
  std::vector<Burst> bursts;
  std::set<uint32_t> bad_lines;
  for (int n = 0; n < 12; n++) {
    const int index = 2048 + 1024 * n + int(rng.range(0, 500));
    const uint64_t addr = walk_line(env, 0, region, index) & ~uint64_t{511};
    TxnPtr probe = make_read(env.map(), 0, 0, addr, 7, 6, kIncr);
    std::vector<int> inside;
    for (int k = 0; k < 8; k++)
      if (probe->beats[size_t(k)].pc == 0 && int((probe->beats[size_t(k)].key >> 8) & 0x3ff) == region)
        inside.push_back(k);
    if (inside.empty()) continue;
    const int bad = inside[size_t(rng.range(0, int64_t(inside.size()) - 1))];
    const Beat& b = probe->beats[size_t(bad)];
    if (!bad_lines.insert(b.key).second) continue;
    const Column stored = env.pc(0).peek(b.key);
    env.pc(0).add_stuck(b.key, 3, !stored.data.bit(3));
    env.pc(0).add_stuck(b.key, 9, !stored.data.bit(9));
    bursts.push_back(Burst{addr, bad});
  }
  std::printf("progress: %zu bursts with one uncorrectable line each\n", bursts.size());

  migrations.order(0, region, 1);
  size_t next = 0;
  std::vector<std::pair<TxnPtr, TxnPtr>> pairs;
  auto issue = [&](int at) {
    // Read each burst twice with one ID once the walk is near it
    while (next < bursts.size()) {
      const DramAddr d = dram_of(env, bursts[next].addr);
      if (at + 64 < ((d.row & 15) << 10 | d.bank << 4 | d.col)) break;
      const int port = int(next % kPorts);
      TxnPtr first = read_okay(env, port, 5, bursts[next].addr, 7);
      first->expect_resp[size_t(bursts[next].bad)] = kSlvErr;
      TxnPtr second = read_okay(env, port, 5, bursts[next].addr, 7);
      second->expect_resp[size_t(bursts[next].bad)] = kSlvErr;
      pairs.emplace_back(first, second);
      next++;
    }
  };
  migrations.finish(2000000, issue);
  env.drain();
  check(pairs.size() == bursts.size(), "not every burst was read during the walk");
  for (const auto& [first, second] : pairs)
    check(first->done_cycle < second->done_cycle, "the second burst of ID 5 completed before the first");

  expect_register(env, LK_RAS_MIGRATE_POISON, ~0u, uint32_t(bad_lines.size()), "MIGRATE_POISON");

  // Read every burst again after the release
  progress(env, "reading the bursts after the release");
  for (size_t n = 0; n < bursts.size(); n++) {
    TxnPtr again = read_okay(env, int(n % kPorts), 6, bursts[n].addr, 7);
    again->expect_resp[size_t(bursts[n].bad)] = kSlvErr;
  }
  env.drain();
}

// Reset value of MIGRATE_PACE in the register chapter
constexpr uint32_t kResetPace = 0x10A;

// Reset during a migration, walked at the given pace up to a line drawn from [lowest, highest]
void reset_mid_walk(Env& env, uint32_t pace, int lowest, int highest) {
  setup(env);
  Rng& rng = env.rng();
  const ols::Rows128 mask = random_mask(rng, int(rng.range(8, 60)));
  auto follow = std::make_shared<Follow>();
  follow->region = 300 + int(rng.range(0, 100));

  {
    Migrations migrations(env);
    migrations.install(1, mask);
    migrations.write(LK_RAS_MIGRATE_PACE, pace, "MIGRATE_PACE");
    follow->left = 1000000;
    attach_follow(env, follow, 32, 96);
    migrations.order(0, follow->region, 1);
    const int stop = int(rng.range(lowest, highest));
    env.wait(
        [&] {
          follow->at = migrations.line();
          return follow->at >= stop;
        },
        1000000, "the walk to reach the reset point");
    std::printf("progress: cycle %lld: reset at line %d\n", (long long)env.cycle(), follow->at);
    detach_all(env);
  }

  env.apply_reset(8);

  // Present a read of a touched line in the first cycle after the reset, and let it finish before the map
  const uint64_t first_line = *follow->touched.begin();
  const int64_t presented = env.cycle();
  TxnPtr first = read_okay(env, 0, 2, first_line);
  env.wait([&env] { return !env.logic_in_reset(); }, 16, "reset release");
  env.wait([&env] { return env.init_done(); }, 4000, "init sequence of every PC");
  wait_done(env, first, 20000);
  std::printf("progress: cycle %lld: read presented at cycle %lld after the reset, handshake at %lld, done at %lld\n",
              (long long)env.cycle(), (long long)presented, (long long)first->addr_cycle, (long long)first->done_cycle);
  env.apply_map(env.map_cfg);

  // Reset puts every region back on profile 0
  for (int pc = 0; pc < kPcs; pc++) {
    env.pc(pc).set_region(follow->region, ols::profile0_mask(), 0);
    env.pc(pc).set_region(kAnchorRegion, ols::profile0_mask(), 0);
    env.pc(pc).set_migrating(follow->region, false);
  }

  Migrations again(env);
  expect_register(env, LK_RAS_MIGRATE_STATUS, LK_RAS_MIGRATE_STATUS_ACTIVE_MASK, 0, "MIGRATE_STATUS.ACTIVE");
  expect_register(env, LK_DEFECT_MIGRATE_STATUS, LK_DEFECT_MIGRATE_STATUS_BUSY_MASK, 0, "defect MIGRATE_STATUS.BUSY");
  expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, 0, "MIGRATE_COUNT");
  expect_register(env, LK_RAS_MIGRATE_STATUS, ~0u, 0, "MIGRATE_STATUS after the reset");
  expect_register(env, LK_RAS_MIGRATE_PACE, ~0u, kResetPace, "MIGRATE_PACE after the reset");
  read_back(env, follow->touched);

  progress(env, "a new migration after the reset");
  again.install(1, mask);
  again.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");
  again.order(0, follow->region, 1);
  again.finish(2000000);
  expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, 1, "MIGRATE_COUNT");
  read_back(env, follow->touched);
}

TB_TEST(migrate_reset, kReducedOnly, 3000000,
        "a reset partway through a migration under traffic and a read of the region presented in the first cycle "
        "after it; afterwards no migration is active, the region is on profile 0 with its data readable, "
        "MIGRATE_PACE is back at its reset value, and a new migration of the region completes") {
  reset_mid_walk(env, 1, 1000, 12000);
}

TB_TEST(migrate_reset_paced, kReducedOnly, 1500000,
        "as migrate_reset, with the walk paced at 300 cycles per batch under the traffic that follows it and the "
        "reset within its first 800 lines") {
  reset_mid_walk(env, 300, 200, 800);
}

// Data bit whose single erasure a mask passes or fails
int pick_position(Rng& rng, const ols::Rows128& mask, bool passes) {
  for (int tries = 0; tries < 2000; tries++) {
    const int pos = int(rng.range(0, 255));
    const lk::ErasureRecord rec{0, 1, {uint16_t(pos), 0, 0, 0}};
    if (lk::word_passes(rec, to_select(mask), kMargin) == passes) return pos;
  }
  return -1;
}

// Read a line with a stuck bit until the RAS unit finds the word persistent
bool make_persistent(Env& env, uint64_t line, int bit) {
  const DramAddr d = dram_of(env, line);
  const int64_t writes = env.pc(d.pc).writes_to(d.key());
  write_line(env, 0, 1, line, Strobe::kFull);
  env.wait([&] { return env.pc(d.pc).writes_to(d.key()) > writes; }, 20000, "the write of the line to reach DRAM");
  // Wait for the write data to land in the stack, or the stuck bit may take the value just written
  env.run(kPhyWl + 2);
  env.pc(d.pc).add_stuck(d.key(), bit, !env.pc(d.pc).peek(d.key()).data.bit(bit));
  const uint32_t before = env.apb_read(LK_RAS_PERSIST_COUNT(d.pc));
  for (int n = 0; n < 40; n++) {
    read_okay(env, n % kPorts, 2, line);
    env.drain();
    env.run(400);
    if (env.apb_read(LK_RAS_PERSIST_COUNT(d.pc)) != before) return true;
  }
  return false;
}

// Stuck bits found in operation
TB_TEST(migrate_stuck_bit, kReducedOnly, 3000000,
        "a stuck bit appears in a region whose profile tolerates it, and the region stays; another appears in a "
        "region on profile 0 that does not, and the region migrates to the profile and mask that the C++ selector "
        "chooses") {
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();

  // Draw the tolerated position and solve a mask for it, so that the installed profile passes it
  int pass_pos = -1;
  lk::SelectResult tolerant_solve{};
  for (int tries = 0; tries < 64 && pass_pos < 0; tries++) {
    const int pos = int(rng.range(0, 255));
    const std::vector<lk::ErasureRecord> list = {lk::ErasureRecord{0, 1, {uint16_t(pos), 0, 0, 0}}};
    tolerant_solve = lk::select_rows(list, false, to_select(ols::profile0_mask()), kMargin);
    if (tolerant_solve.outcome == lk::SelectOutcome::Solved && lk::word_passes(list[0], tolerant_solve.mask, kMargin))
      pass_pos = pos;
  }
  check(pass_pos >= 0, "the C++ selector solved no single data-bit erasure in 64 draws");
  if (pass_pos < 0) return;
  ols::Rows128 strong;
  strong.w[0] = tolerant_solve.mask[0];
  strong.w[1] = tolerant_solve.mask[1];
  std::printf("selector: tolerant mask for position %d, %d rows\n", pass_pos, lk::mask_rows(tolerant_solve.mask));
  migrations.install(2, strong);
  const int tolerant = 500 + int(rng.range(0, 50));
  const int weak = tolerant + 1;
  migrations.assign(0, tolerant, 2, 24);
  migrations.store_empty_list(0, tolerant);
  migrations.store_empty_list(0, weak);
  migrations.write(LK_RAS_SUSPECT_RATE, 0, "SUSPECT_RATE");
  migrations.write(LK_RAS_SUSPECT_CTRL, 1, "SUSPECT_CTRL");
  migrations.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");
  migrations.write(LK_DEFECT_INTAKE_COUNT, 0, "INTAKE_COUNT");

  // A word that the current profile passes
  const uint64_t pass_line = walk_line(env, 0, tolerant, int(rng.range(0, kRegionLines - 1)));
  std::printf("progress: stuck bit at position %d of a line in region %d (profile 2)\n", pass_pos, tolerant);
  check(make_persistent(env, pass_line, pass_pos), "the stuck bit in the tolerant region was never found persistent");
  env.wait([&] { return (env.apb_read(LK_DEFECT_INTAKE_STATUS) & LK_DEFECT_INTAKE_STATUS_BUSY_MASK) == 0; }, 100000, "the record intake to end");
  env.run(2000);
  const uint32_t counts = env.apb_read(LK_DEFECT_INTAKE_COUNT);
  const uint32_t records = (counts & LK_DEFECT_INTAKE_COUNT_RECORDS_MASK) >> LK_DEFECT_INTAKE_COUNT_RECORDS_SHIFT;
  const uint32_t failed = (counts & LK_DEFECT_INTAKE_COUNT_FAILED_MASK) >> LK_DEFECT_INTAKE_COUNT_FAILED_SHIFT;
  std::printf("INTAKE_COUNT: %u records, %u failed\n", records, failed);
  check(records >= 1 && failed == 0, "the tolerated word was not taken, or failed its profile");
  check(!migrations.busy(), "a migration was ordered for a word that the profile passes");
  expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, 0, "MIGRATE_COUNT");

  // A word that profile 0 fails
  const int fail_pos = pick_position(rng, ols::profile0_mask(), false);
  check(fail_pos >= 0, "no data bit found whose erasure profile 0 fails");
  const uint64_t fail_line = walk_line(env, 0, weak, int(rng.range(0, kRegionLines - 1)));
  std::printf("progress: stuck bit at position %d of a line in region %d (profile 0)\n", fail_pos, weak);
  check(make_persistent(env, fail_line, fail_pos), "the stuck bit in the weak region was never found persistent");

  // Expected choice of the C++ selector
  const std::vector<lk::ErasureRecord> list = {lk::ErasureRecord{0, 1, {uint16_t(fail_pos), 0, 0, 0}}};
  const lk::SelectResult result = lk::select_rows(list, false, to_select(ols::profile0_mask()), kMargin);
  std::array<lk::Mask128, 8> masks;
  std::array<bool, 8> installed{};
  for (int p = 0; p < 8; p++) masks[size_t(p)] = to_select(migrations.mask(p));
  installed[0] = installed[2] = true;
  const lk::ProfileChoice choice = lk::choose_profile(result, masks, installed, list, kMargin);
  const lk::Mask128 expected = choice.install ? result.mask : masks[size_t(choice.profile)];
  std::printf("selector: %s, profile %d%s, %d rows\n", lk::outcome_name(result.outcome), choice.profile,
              choice.install ? " installed" : "", lk::mask_rows(expected));

  env.wait([&] { return migrations.busy(); }, 200000, "a migration order after the failing word");
  check(env.apb_read(LK_DEFECT_MIGRATE_STATUS) & LK_DEFECT_MIGRATE_STATUS_FROM_RECORD_MASK, "MIGRATE_STATUS.FROM_RECORD is clear");
  migrations.begin(0, weak);
  const int profile =
      int((env.apb_read(LK_DEFECT_MIGRATE) & LK_DEFECT_MIGRATE_PROFILE_MASK) >> LK_DEFECT_MIGRATE_PROFILE_SHIFT);
  ols::Rows128 installed_mask;
  for (uint32_t w = 0; w < 4; w++)
    installed_mask.w[w / 2] |= uint64_t(env.apb_read(LK_DEFECT_PROFILE_MASK(profile, w))) << (32 * (w % 2));
  migrations.set_mask(profile, installed_mask);
  migrations.finish(2000000);
  std::printf("migration: region %d to profile %d with %d rows\n", weak, profile, ols::inline_count(installed_mask) + 32);
  check(profile == choice.profile, "the region migrated to another profile than the selector chooses");
  check(to_select(installed_mask) == expected, "the new profile's mask differs from the selector's");
  check(lk::word_passes(list[0], to_select(installed_mask), kMargin), "the new profile fails the stuck word");

  // Read both lines after the release
  read_okay(env, 0, 3, pass_line);
  read_okay(env, 1 % kPorts, 3, fail_line);
  env.drain();
}

// Random single-line reads and writes over a set of regions of every PC, at the load of the random-read
// target, with the bytes completed per PC and the worst wait inside a window. A share of the writes can be
// partial.
struct Load {
  std::vector<int> regions;
  uint64_t seed = 0;
  double partial = 0;
  // Give each PC its own IDs, so that no request waits for an older one of the same ID on another PC
  bool ids_per_pc = false;
  std::vector<TxnPtr> open;
  int64_t window_start = 0;
  std::array<int64_t, kPcs> bytes{};
  int64_t worst_wait = 0;
  int64_t waits = 0;
};

void attach_load(Env& env, const std::shared_ptr<Load>& load) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(load->seed + uint64_t(p));
    env.port(p).generator = [&env, load, rng](AxiMaster& m) {
      while (m.queued() < 8 && m.reads_outstanding() + int(m.queued_reads()) < 64) {
        const int region = load->regions[size_t(rng->range(0, int64_t(load->regions.size()) - 1))];
        const int pc = int(rng->range(0, kPcs - 1));
        const uint64_t line = walk_line(env, pc, region, int(rng->range(0, kRegionLines - 1)));
        const int ids = load->ids_per_pc ? 8 / kPcs : 8;
        const int base = load->ids_per_pc ? pc * ids : 0;
        TxnPtr t = rng->chance(0.5)
                       ? make_read(env.map(), m.port(), base + int(rng->range(0, ids - 1)), line, 0, 6, kIncr)
                       : make_write(env.map(), *rng, m.port(), base + int(rng->range(0, ids - 1)), line, 0, 6, kIncr,
                                    rng->chance(load->partial) ? Strobe::kPartial : Strobe::kFull);
        m.submit(t);
        load->open.push_back(t);
      }
    };
  }
}

// Count the transactions that completed since the last sweep
void sweep(Load& load) {
  size_t kept = 0;
  for (size_t k = 0; k < load.open.size(); k++) {
    const TxnPtr& t = load.open[k];
    if (t->done_cycle == kNever) {
      load.open[kept++] = t;
      continue;
    }
    if (t->done_cycle < load.window_start) continue;
    load.bytes[size_t(t->beats[0].pc)] += 64;
    load.worst_wait = std::max(load.worst_wait, t->done_cycle - t->addr_cycle);
    load.waits++;
  }
  load.open.resize(kept);
}

void open_window(Env& env, Load& load) {
  sweep(load);
  load.window_start = env.cycle();
  load.bytes.fill(0);
  load.worst_wait = 0;
  load.waits = 0;
}

// Reads of one column after a cycle, and how many of them were uncorrectable
struct ReadCount {
  int reads = 0;
  int ue = 0;
  bool first_ue = false;
};

ReadCount reads_since(Env& env, uint32_t key, int64_t since) {
  ReadCount count;
  if (const auto* log = env.pc(0).read_log(key))
    for (const ReadRecord& r : *log) {
      if (r.cycle <= since) continue;
      if (count.reads == 0) count.first_ue = r.ue;
      count.reads++;
      count.ue += r.ue;
    }
  return count;
}

// WR cycles of watched columns of PC 0, with the poisoned flag of each
struct WriteLog {
  std::map<uint32_t, std::vector<std::pair<int64_t, bool>>> writes;
};

std::shared_ptr<WriteLog> watch_writes(Env& env) {
  auto log = std::make_shared<WriteLog>();
  StackModel& stack = env.pc(0);
  auto earlier = stack.on_write;
  stack.on_write = [earlier, log](int pc, uint32_t key, int64_t cycle, bool poisoned) {
    if (earlier) earlier(pc, key, cycle, poisoned);
    auto it = log->writes.find(key);
    if (pc == 0 && it != log->writes.end()) it->second.emplace_back(cycle, poisoned);
  };
  return log;
}

// Retry of uncorrectable migration reads
TB_TEST(migrate_read_retry, kReducedOnly, 2000000,
        "a migration read that is uncorrectable once is read again and the line is migrated clean with its data; a "
        "line that stays uncorrectable is read twice, written poisoned and later host reads of it return SLVERR") {
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, int(rng.range(8, 64))));
  migrations.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");
  const int region = 600 + int(rng.range(0, 100));
  auto writes = watch_writes(env);

  // Write both lines, then plant the errors
  const uint64_t transient_line = walk_line(env, 0, region, int(rng.range(2000, 6000)));
  const uint64_t stuck_line = walk_line(env, 0, region, int(rng.range(9000, 14000)));
  const DramAddr transient = dram_of(env, transient_line);
  const DramAddr stuck = dram_of(env, stuck_line);
  write_line(env, 0, 1, transient_line, Strobe::kFull);
  write_line(env, 1 % kPorts, 1, stuck_line, Strobe::kFull);
  env.drain();
  env.run(2000);
  const int64_t planted = env.cycle();
  const int word = int(rng.range(0, 1));
  const int bit_a = 256 * word + int(rng.range(0, 127));
  const int bit_b = 256 * word + 128 + int(rng.range(0, 127));
  env.pc(0).add_transient(transient.key(), {bit_a, bit_b}, 1);
  const Column stored = env.pc(0).peek(stuck.key());
  env.pc(0).add_stuck(stuck.key(), bit_a, !stored.data.bit(bit_a));
  env.pc(0).add_stuck(stuck.key(), bit_b, !stored.data.bit(bit_b));
  writes->writes[transient.key()];
  writes->writes[stuck.key()];
  std::printf("progress: bits %d and %d flipped once in line 0x%06x and stuck in line 0x%06x of region %d\n", bit_a,
              bit_b, unsigned(transient.key()), unsigned(stuck.key()), region);
  const uint32_t ue_before = env.apb_read(LK_RAS_UE_COUNT(0));

  migrations.order(0, region, 1);
  migrations.finish(1500000);
  env.run(kPhyWl + 2);

  // Judge both lines at the stack
  const ReadCount t = reads_since(env, transient.key(), planted);
  const ReadCount p = reads_since(env, stuck.key(), planted);
  const auto& tw = writes->writes[transient.key()];
  const auto& pw = writes->writes[stuck.key()];
  std::printf("migrate_read_retry: transient line read %d times (%d uncorrectable), written %zu times%s\n", t.reads,
              t.ue, tw.size(), !tw.empty() && tw.back().second ? " poisoned" : "");
  std::printf("migrate_read_retry: stuck line read %d times (%d uncorrectable), written %zu times%s\n", p.reads, p.ue,
              pw.size(), !pw.empty() && pw.back().second ? " poisoned" : "");
  check(t.reads == 2 && t.first_ue && t.ue == 1, "the transient line was not read exactly twice, failing only first");
  check(tw.size() == 1 && !tw[0].second, "the migration did not write the transient line once and clean");
  check(p.reads == 2 && p.ue == 2, "the stuck line was not read exactly twice by the migration");
  check(pw.size() == 1 && pw[0].second, "the migration did not write the stuck line once and poisoned");
  expect_register(env, LK_RAS_MIGRATE_POISON, ~0u, 1, "MIGRATE_POISON");
  const uint32_t ue_after = env.apb_read(LK_RAS_UE_COUNT(0));
  std::printf("UE_COUNT(0): %u events during the migration\n", ue_after - ue_before);
  check(ue_after - ue_before == 3, "UE_COUNT(0) did not count the three uncorrectable migration reads");

  // Host reads after the release
  progress(env, "host reads of both lines after the release");
  for (int n = 0; n < 3; n++) {
    read_okay(env, n % kPorts, 4, transient_line);
    TxnPtr bad = make_read(env.map(), n % kPorts, 5, stuck_line, 0, 6, kIncr);
    bad->expect_resp = {kSlvErr};
    env.port(n % kPorts).submit(bad);
  }
  env.drain();
}

// Line index of the register chapter for a walk position
uint32_t line_index(int region, int index) { return uint32_t(region) << 14 | uint32_t(index); }

// Read-only traffic around the walk and over other regions of every PC
struct Reads {
  int region = 0;
  int at = 0;
  bool on = true;
};

void attach_reads(Env& env, const std::shared_ptr<Reads>& reads, int depth) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, reads, rng, depth](AxiMaster& m) {
      while (reads->on && m.queued() < 4 && m.reads_outstanding() + int(m.queued_reads()) < depth) {
        uint64_t line;
        if (rng->chance(0.5)) {
          const int index = std::clamp(reads->at + int(rng->range(-64, 256)), 0, kRegionLines - 1);
          line = walk_line(env, 0, reads->region, index);
        } else {
          line = walk_line(env, int(rng->range(0, kPcs - 1)), 16 * int(rng->range(0, 40)) + 5,
                           int(rng->range(0, kRegionLines - 1)));
        }
        TxnPtr r = make_read(env.map(), m.port(), int(rng->range(0, 7)), line, 0, 6, kIncr);
        r->expect_resp = {kOkay};
        m.submit(r);
      }
    };
  }
}

// Patrol scrubs of lines just ahead of the migrator
TB_TEST(dr14_scrub_ahead_of_migration, kReducedOnly, 2000000,
        "patrol scrubs correct lines of a migrating region a few lines ahead of the migrator under read-only host "
        "traffic; each line ends corrected, the migration entry of a scrubbed line reads it after the scrub's "
        "write, and every host read completes within the completion bound") {
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, int(rng.range(8, 64))));
  migrations.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");
  auto reads = std::make_shared<Reads>();
  reads->region = 700 + int(rng.range(0, 100));
  auto writes = watch_writes(env);
  attach_reads(env, reads, 32);
  env.run(2000);

  struct Case {
    uint32_t key;
    int index;
    int ahead;
    Column clean;
    int64_t scrubbed = kNever;
    bool held = false;
  };
  std::vector<Case> cases;
  migrations.order(0, reads->region, 1);
  int next = 0;
  const uint32_t scrubs_before = env.apb_read(LK_RAS_SCRUB_COUNT(0));
  const uint32_t ce_before = env.apb_read(LK_RAS_CE_COUNT(0));
  bool pending = false;
  auto place = [&](int at) {
    reads->at = at;
    if (pending) {
      // A scrub of a line that the PC already took for migration waits for the release
      if (env.apb_read(LK_RAS_SCRUB_COUNT(0)) == scrubs_before + cases.size()) {
        cases.back().scrubbed = env.cycle();
        pending = false;
      }
      return;
    }
    if (next >= 14 || at < 1000 + 1000 * next) return;

    // Flip one stored bit a few lines ahead and scrub that line
    Case c;
    c.ahead = 7 + 3 * next;
    c.index = at + c.ahead;
    c.key = dram_of(env, walk_line(env, 0, reads->region, c.index)).key();
    c.clean = env.pc(0).peek(c.key);
    Column flipped = c.clean;
    flipped.data.flip(int(rng.range(0, 511)));
    env.pc(0).poke(c.key, flipped);
    writes->writes[c.key];
    env.apb_write(LK_RAS_SCRUB_ADDR(0), line_index(reads->region, c.index));
    env.apb_write(LK_RAS_SCRUB_INTERVAL, 100);
    const int64_t start = env.cycle();
    while (env.cycle() - start < 3000 && env.apb_read(LK_RAS_SCRUB_COUNT(0)) == scrubs_before + cases.size())
      env.run(4);
    env.apb_write(LK_RAS_SCRUB_INTERVAL, 0);
    pending = env.apb_read(LK_RAS_SCRUB_COUNT(0)) == scrubs_before + cases.size();
    c.held = pending;
    if (!pending) c.scrubbed = env.cycle();
    std::printf("progress: cycle %lld: scrub of line %d, %d ahead of the walk, %s\n", (long long)env.cycle(), c.index,
                c.ahead, pending ? "held" : "returned");
    std::fflush(stdout);
    cases.push_back(c);
    next++;
  };
  migrations.finish(1500000, place);
  if (pending) {
    env.wait([&] { return env.apb_read(LK_RAS_SCRUB_COUNT(0)) != scrubs_before + cases.size() - 1; }, 20000,
             "the held scrub after the release");
    cases.back().scrubbed = env.cycle();
  }
  reads->on = false;
  env.drain();
  env.run(kPhyWl + 2);

  // A scrub that the PC took first is written first, and the migration reads the line after that write
  int waited = 0;
  for (const Case& c : cases) {
    const auto& w = writes->writes[c.key];
    const auto* log = env.pc(0).read_log(c.key);
    int reads_between = 0;
    if (log && w.size() >= 2)
      for (const ReadRecord& r : *log) reads_between += r.cycle > w[0].first && r.cycle < w[1].first;
    const bool after_scrub = w.size() == 2 && reads_between >= 1;
    waited += after_scrub;
    std::printf("dr14: line %d (%d ahead): scrub %s, %zu writes, %d reads between them\n", c.index, c.ahead,
                c.held ? "held" : "returned", w.size(), reads_between);
    check(c.scrubbed != kNever, "a scrub ahead of the walk did not return");
    if (!c.held) check(after_scrub, "the migration did not read a scrubbed line after the scrub's write");
    else check(w.size() == 1, "a line whose scrub waited for the release was not written once");
    for (const auto& [cycle, poisoned] : w) check(!poisoned, "a scrubbed line was written poisoned");
    check(env.pc(0).peek(c.key) == c.clean, "a scrubbed line does not hold its corrected data");
  }
  const uint32_t scrubs = env.apb_read(LK_RAS_SCRUB_COUNT(0)) - scrubs_before;
  const uint32_t ces = env.apb_read(LK_RAS_CE_COUNT(0)) - ce_before;
  std::printf("dr14: %zu lines, %d migrated after their scrub's write, %u scrubs, %u CE events\n", cases.size(),
              waited, scrubs, ces);
  check(cases.size() == 14, "not every scrub was placed during the walk");
  check(waited >= 1, "no scrub was taken ahead of the migration of its line");
  check(ces >= cases.size(), "CE_COUNT(0) counted fewer CE events than corrected lines");
  double worst = 0;
  for (int p = 0; p < kPorts; p++) worst = std::max(worst, env.port(p).worst_bound_use());
  std::printf("dr14: worst host wait %.1f%% of its completion bound\n", 100 * worst);
}

// Retries of uncorrectable demand reads while maintenance holds the PC's maintenance entries
TB_TEST(dr14_retry_during_march, kReducedOnly, 2000000,
        "demand reads whose first PHY read is uncorrectable, each read again from its entry and returning its data "
        "within the completion bound, first while a march of another region and the patrol scrubber hold the "
        "maintenance entries of the PC, then while a migration and the scrubber hold them") {
  constexpr int kRounds = 8;
  constexpr int kMarchBlocks = 256;
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, int(rng.range(8, 64))));
  migrations.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");
  const int migrating = 100 + 16 * int(rng.range(0, 10)) + 7;
  const int marched = migrating + 1;
  const int scrubbed = migrating + 2;
  const int demand = migrating + 3;

  // Host load over other regions of every PC
  auto load = std::make_shared<Load>();
  for (int r = 0; r < 32; r++) load->regions.push_back(16 * r + 3);
  load->seed = rng.next();
  attach_load(env, load);
  env.run(5000);

  // March C- over the first blocks of another region, raw in the stack models
  static const uint32_t elements[6][3] = {{0, 1, LK_MARCH_W0},
                                          {0, 2, LK_MARCH_R0 | LK_MARCH_W1 << 2},
                                          {0, 2, LK_MARCH_R1 | LK_MARCH_W0 << 2},
                                          {1, 2, LK_MARCH_R0 | LK_MARCH_W1 << 2},
                                          {1, 2, LK_MARCH_R1 | LK_MARCH_W0 << 2},
                                          {0, 1, LK_MARCH_R0}};
  for (uint32_t e = 0; e < 6; e++)
    migrations.write(LK_DEFECT_MARCH_ELEMENT(e),
                     (elements[e][0] ? LK_DEFECT_MARCH_ELEMENT_DOWN_MASK : 0u) |
                         elements[e][1] << LK_DEFECT_MARCH_ELEMENT_NUM_OPS_SHIFT |
                         elements[e][2] << LK_DEFECT_MARCH_ELEMENT_OP_SHIFT(0),
                     "MARCH_ELEMENT");
  migrations.write(LK_DEFECT_MARCH_CTRL,
                   6u << LK_DEFECT_MARCH_CTRL_NUM_ELEMENTS_SHIFT | uint32_t(kMarchBlocks - 1)
                                                                        << LK_DEFECT_MARCH_CTRL_LAST_BLOCK_SHIFT,
                   "MARCH_CTRL");
  migrations.write(LK_DEFECT_MARCH_REGION, uint32_t(marched) << LK_DEFECT_MARCH_REGION_REGION_SHIFT, "MARCH_REGION");
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).set_raw(true);
  migrations.write(LK_DEFECT_MARCH_START, 1, "MARCH_START");
  progress(env, "march started");

  // Patrol scrubs of a third region of the same PC
  migrations.write(LK_RAS_SCRUB_ADDR(0), line_index(scrubbed, 0), "SCRUB_ADDR");
  migrations.write(LK_RAS_SCRUB_INTERVAL, 1, "SCRUB_INTERVAL");
  env.run(2000);

  // Send one demand read with one uncorrectable PHY read, and tell whether the maintenance still ran
  auto demand_read = [&](int round, const char* phase, const std::function<bool()>& busy) {
    const uint64_t line = walk_line(env, 0, demand, int(rng.range(0, kRegionLines - 1)));
    const DramAddr d = dram_of(env, line);
    const int64_t writes = env.pc(0).writes_to(d.key());
    write_line(env, 0, 9, line, Strobe::kFull);
    env.wait([&] { return env.pc(0).writes_to(d.key()) > writes; }, 20000, "the write of the line to reach DRAM");
    env.run(kPhyWl + 1);
    const int word = int(rng.range(0, 1));
    env.pc(0).add_transient(d.key(), {256 * word + int(rng.range(0, 127)), 256 * word + 128 + int(rng.range(0, 127))}, 1);
    const bool running = busy();
    const int64_t sent = env.cycle();
    TxnPtr r = read_okay(env, round % kPorts, 10, line);
    wait_done(env, r, 20000);
    const ReadCount count = reads_since(env, d.key(), sent);
    std::printf("progress: cycle %lld: demand read %d done after %lld cycles, %d PHY reads, %s %s\n",
                (long long)env.cycle(), round, (long long)(r->done_cycle - r->addr_cycle), count.reads, phase,
                running ? "running" : "done");
    std::fflush(stdout);
    check(count.reads == 2, "a demand read with one failing PHY read was not read exactly twice");
    env.run(int(rng.range(200, 2000)));
    return running;
  };

  // Retry during the march
  auto march_busy = [&env] { return (env.apb_read(LK_DEFECT_MARCH_STATUS) & LK_DEFECT_MARCH_STATUS_BUSY_MASK) != 0; };
  int during_march = 0;
  for (int round = 0; round < kRounds; round++) during_march += demand_read(round, "march", march_busy);

  // Stop the host load while the march ends. Under that load the model runs about five times slower, and no
  // retry is checked in this part.
  detach_all(env);
  env.wait([&] { return !march_busy(); }, 1500000, "MARCH_STATUS.BUSY to clear");
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).set_raw(false);
  std::printf("dr14: march of %d blocks took %u cycles\n", kMarchBlocks, env.apb_read(LK_DEFECT_MARCH_CYCLES));
  expect_register(env, LK_DEFECT_MARCH_FAIL_WORDS, ~0u, 0, "MARCH_FAIL_WORDS");

  // Retry during a migration, which MARCH_START refuses to run beside
  migrations.order(0, migrating, 1);
  attach_load(env, load);
  env.run(2000);
  int during_migration = 0;
  for (int round = kRounds; round < 2 * kRounds; round++)
    during_migration += demand_read(round, "migration", [&migrations] { return migrations.busy(); });
  std::printf("dr14: %d of %d demand reads retried during the march, %d of %d during the migration\n", during_march,
              kRounds, during_migration, kRounds);
  check(during_march >= kRounds / 2, "fewer than half the retries of the first phase met the march running");
  check(during_migration >= kRounds / 2, "fewer than half the retries of the second phase met the migration running");

  // Walk the rest of the region without the host load, for the same reason
  detach_all(env);
  migrations.write(LK_RAS_SCRUB_INTERVAL, 0, "SCRUB_INTERVAL");
  migrations.finish(1500000);
  env.drain();
  expect_register(env, LK_RAS_MIGRATE_POISON, ~0u, 0, "MIGRATE_POISON");
  double worst = 0;
  for (int p = 0; p < kPorts; p++) worst = std::max(worst, env.port(p).worst_bound_use());
  std::printf("dr14: worst host wait %.1f%% of its completion bound\n", 100 * worst);
}

// Walk index of the first line of batch k: three batches per row, at columns 0, 6 and 12
int batch_line(int64_t k) { return int(16 * (k / 3) + 6 * (k % 3)); }

// Steady reads of other regions of PC 0, enough to keep host requests in its scheduler queue
void attach_pc0_reads(Env& env, const std::shared_ptr<bool>& on, int depth) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, on, rng, depth](AxiMaster& m) {
      while (*on && m.queued() < 8 && m.reads_outstanding() + int(m.queued_reads()) < depth) {
        const uint64_t line = walk_line(env, 0, 16 * int(rng->range(0, 40)) + 9, int(rng->range(0, kRegionLines - 1)));
        TxnPtr r = make_read(env.map(), m.port(), int(rng->range(0, 7)), line, 0, 6, kIncr);
        r->expect_resp = {kOkay};
        m.submit(r);
      }
    };
  }
}

// Cycle window of one event seen through polls: after `from` and no later than `to`
struct Seen {
  int64_t from = 0;
  int64_t to = 0;
};

// Poll MIGRATE_STATUS until ACTIVE is set, after an order written at cycle `ordered`
Seen wait_active(Env& env, int64_t ordered) {
  Seen seen{ordered, ordered};
  for (;;) {
    const int64_t start = env.cycle();
    const uint32_t status = env.apb_read(LK_RAS_MIGRATE_STATUS);
    if (status & LK_RAS_MIGRATE_STATUS_ACTIVE_MASK) {
      seen.to = env.cycle();
      return seen;
    }
    seen.from = start;
    if (env.cycle() - ordered > 2000) {
      TB_FAIL("MIGRATE_STATUS.ACTIVE was not set within 2,000 cycles of the order");
      seen.to = env.cycle();
      return seen;
    }
  }
}

// Batch starts seen through MIGRATE_STATUS.LINE. Batch k's first line was accepted after the start of the
// last poll that showed LINE at or below its index and before the end of the first poll that showed more.
class BatchWatch {
 public:
  explicit BatchWatch(Env& env) : env_(env) {}

  // Poll once and return LINE, or -1 once ACTIVE has cleared
  int poll() {
    const int64_t start = env_.cycle();
    const uint32_t status = env_.apb_read(LK_RAS_MIGRATE_STATUS);
    const int line = int(status & LK_RAS_MIGRATE_STATUS_LINE_MASK);
    while (batch_line(int64_t(starts_.size())) < line) starts_.push_back(Seen{last_below_, env_.cycle()});
    last_below_ = start;
    return (status & LK_RAS_MIGRATE_STATUS_ACTIVE_MASK) ? line : -1;
  }

  // Poll until batch k has started
  bool until_batch(int64_t k, int64_t limit) {
    const int64_t start = env_.cycle();
    while (int64_t(starts_.size()) <= k) {
      if (poll() < 0 || env_.cycle() - start > limit) {
        TB_FAIL("batch %lld was not seen starting within %lld cycles", (long long)k, (long long)limit);
        return false;
      }
    }
    return true;
  }

  const std::vector<Seen>& starts() const { return starts_; }

 private:
  Env& env_;
  std::vector<Seen> starts_;
  int64_t last_below_ = 0;
};

// Pace change during a walk under host load
TB_TEST(migrate_pace_write, kReducedOnly, 400000,
        "a region of PC 0 migrates under a steady read load of PC 0 with MIGRATE_PACE at 800, which is written to "
        "400 between two batch starts; no batch starts before its due cycle or later than half the new pace after "
        "it, the batch after the write keeps its due cycle and the due cycles after it are 400 apart") {
  constexpr uint32_t kSlow = 800;
  constexpr uint32_t kFast = 400;
  constexpr int kBefore = 12;
  constexpr int kAfter = 24;
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, int(rng.range(8, 64))));
  migrations.write(LK_RAS_MIGRATE_PACE, kSlow, "MIGRATE_PACE");
  const int region = 16 * int(rng.range(0, 40)) + 10;
  auto on = std::make_shared<bool>(true);
  attach_pc0_reads(env, on, 32);
  env.run(3000);

  // Start the walk and watch the first batches at the slow pace
  const int64_t ordered = env.cycle();
  migrations.order(0, region, 1);
  const Seen active = wait_active(env, ordered);
  BatchWatch watch(env);
  watch.until_batch(kBefore - 1, 40000);

  // Write the new pace halfway between the last slow batch and the next due cycle
  const int64_t write_at = active.to + int64_t(kBefore - 1) * kSlow + kSlow / 2;
  while (env.cycle() < write_at && int64_t(watch.starts().size()) == kBefore) watch.poll();
  const int64_t write_from = env.cycle();
  migrations.write(LK_RAS_MIGRATE_PACE, kFast, "MIGRATE_PACE");
  const int64_t write_to = env.cycle();
  std::printf("progress: cycle %lld: MIGRATE_PACE written to %u, %d batches started\n", (long long)write_to, kFast,
              int(watch.starts().size()));
  std::fflush(stdout);
  watch.until_batch(kBefore + kAfter, 40000);
  *on = false;
  const std::vector<Seen> starts = watch.starts();
  check(int64_t(starts.size()) > kBefore + kAfter, "not every watched batch started");
  if (int64_t(starts.size()) <= kBefore + kAfter) return;
  check(starts[kBefore - 1].to <= write_from && starts[kBefore].from >= write_to,
        "the pace write did not fall between the starts of the two batches around it");

  // Judge every batch against its due cycle, which the write moves from batch kBefore + 1 on
  int64_t earliest = INT64_MAX;
  int64_t latest = INT64_MIN;
  for (int64_t k = 0; k <= kBefore + kAfter; k++) {
    const int64_t offset = k <= kBefore ? k * kSlow : kBefore * int64_t(kSlow) + (k - kBefore) * kFast;
    const int64_t due_from = active.from + offset;
    const int64_t due_to = active.to + offset;
    const Seen& s = starts[size_t(k)];
    earliest = std::min(earliest, s.to - due_from);
    latest = std::max(latest, s.from - due_to);
    if (s.to <= due_from)
      TB_FAIL("batch %lld started by cycle %lld, before its due cycle %lld or later", (long long)k, (long long)s.to,
              (long long)due_from);
    else if (s.from > due_to + kFast / 2)
      TB_FAIL("batch %lld started after cycle %lld, more than %u cycles after its due cycle %lld", (long long)k,
              (long long)s.from, kFast / 2, (long long)due_to);
    else
      Report::get().pass_check();
  }
  const double slow_spacing = double(starts[kBefore].to - starts[0].to) / kBefore;
  const double fast_spacing = double(starts[kBefore + kAfter].to - starts[kBefore].to) / kAfter;
  std::printf("migrate_pace_write: batches 0 to %d %.1f cycles apart, %d to %d %.1f apart; starts seen from %lld "
              "to %lld cycles after their due cycles\n",
              kBefore, slow_spacing, kBefore, kBefore + kAfter, fast_spacing, (long long)earliest, (long long)latest);

  // End with the walk still running, because the rest of it takes longer than all of the above and checks
  // nothing more here
  detach_all(env);
  env.drain();
  check(migrations.busy(), "the walk was released early");
}

// Lines of a region that a test writes before its walk
std::set<uint64_t> write_lines(Env& env, int region, int count) {
  std::set<uint64_t> lines;
  for (int n = 0; n < count; n++) {
    const uint64_t line = walk_line(env, 0, region, int(env.rng().range(0, kRegionLines - 1)));
    if (lines.insert(line).second) write_line(env, n % kPorts, 1, line, Strobe::kFull);
  }
  env.drain();
  return lines;
}

// Second order while a walk runs
TB_TEST(migrate_second_order, kReducedOnly, 600000,
        "two more MIGRATE orders while a walk runs, one of another region and one of the same region to another "
        "profile; each returns PSLVERR and changes neither the order registers nor the walk, the first walk "
        "completes, no second one starts, and lines of both regions read back") {
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, int(rng.range(8, 64))));
  const int region = 200 + int(rng.range(0, 100));
  const int other = region + 1;
  std::set<uint64_t> lines = write_lines(env, region, 24);
  const std::set<uint64_t> other_lines = write_lines(env, other, 24);

  migrations.order(0, region, 1);
  wait_active(env, env.cycle());
  env.run(200);
  const uint32_t order = env.apb_read(LK_DEFECT_MIGRATE);
  const uint32_t status = env.apb_read(LK_DEFECT_MIGRATE_STATUS);
  const uint32_t ras_region = env.apb_read(LK_RAS_MIGRATE_REGION);
  const int line_before = migrations.line();
  check(status & LK_DEFECT_MIGRATE_STATUS_BUSY_MASK, "MIGRATE_STATUS.BUSY is clear 200 cycles into the walk");

  // Refused orders
  const uint32_t refused[2] = {
      uint32_t(other) << LK_DEFECT_MIGRATE_REGION_SHIFT | 1u << LK_DEFECT_MIGRATE_PROFILE_SHIFT,
      uint32_t(region) << LK_DEFECT_MIGRATE_REGION_SHIFT | 0u << LK_DEFECT_MIGRATE_PROFILE_SHIFT};
  for (uint32_t data : refused) {
    bool slverr = false;
    env.apb_write(LK_DEFECT_MIGRATE, data, &slverr);
    std::printf("migrate_second_order: order 0x%08x at cycle %lld %s\n", data, (long long)env.cycle(),
                slverr ? "returned PSLVERR" : "was taken");
    check(slverr, "a second MIGRATE order during a walk did not return PSLVERR");
    expect_register(env, LK_DEFECT_MIGRATE, ~0u, order, "MIGRATE after the refused order");
    expect_register(env, LK_DEFECT_MIGRATE_STATUS, ~LK_DEFECT_MIGRATE_STATUS_SWITCHED_MASK,
                    status & ~LK_DEFECT_MIGRATE_STATUS_SWITCHED_MASK, "defect MIGRATE_STATUS after the refused order");
    expect_register(env, LK_RAS_MIGRATE_REGION, ~0u, ras_region, "RAS MIGRATE_REGION after the refused order");
  }
  const int line_after = migrations.line();
  std::printf("migrate_second_order: LINE %d before the orders, %d after\n", line_before, line_after);
  check(line_after >= line_before, "MIGRATE_STATUS.LINE went back after a refused order");

  // The first walk completes and nothing follows it
  migrations.finish(500000);
  env.run(5000);
  expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, 1, "MIGRATE_COUNT");
  expect_register(env, LK_DEFECT_MIGRATE_STATUS, LK_DEFECT_MIGRATE_STATUS_BUSY_MASK, 0, "defect MIGRATE_STATUS.BUSY");
  expect_register(env, LK_RAS_MIGRATE_STATUS, LK_RAS_MIGRATE_STATUS_ACTIVE_MASK, 0, "MIGRATE_STATUS.ACTIVE");
  check(migrations.new_profile() == 1, "MIGRATE_REGION names another profile than the first order");
  lines.insert(other_lines.begin(), other_lines.end());
  read_back(env, lines);
}

// Walk a region of an idle PC to profile 1 at a pace, and return the cycles from ACTIVE set to ACTIVE clear
int64_t idle_walk(Env& env, Migrations& migrations, int region, uint32_t pace) {
  migrations.write(LK_RAS_MIGRATE_PACE, pace, "MIGRATE_PACE");
  const int64_t ordered = env.cycle();
  migrations.order(0, region, 1);
  const Seen active = wait_active(env, ordered);
  BatchWatch watch(env);
  int64_t last = env.cycle();
  int64_t next_report = last + 20000;
  while (watch.poll() >= 0) {
    last = env.cycle();
    if (last >= next_report) {
      std::printf("progress: cycle %lld: %zu batches started\n", (long long)last, watch.starts().size());
      std::fflush(stdout);
      next_report += 20000;
    }
    if (env.cycle() - active.to > 400000) {
      TB_FAIL("the walk at pace %u was not released within 400,000 cycles", pace);
      break;
    }
  }
  const int64_t cycles = env.cycle() - active.to;
  std::printf("progress: cycle %lld: walk of region %d at pace %u took %lld cycles (ACTIVE seen clear between %lld "
              "and %lld), %zu batches seen\n",
              (long long)env.cycle(), region, pace, (long long)cycles, (long long)last, (long long)env.cycle(),
              watch.starts().size());
  std::fflush(stdout);
  migrations.finish(1000);
  return cycles;
}

// Idle walk at the reset pace against the same walk unpaced
TB_TEST(migrate_idle_unpaced, kReducedOnly, 600000,
        "two regions of an idle PC 0 migrate to the same class-1 profile, the first at the reset pace and the "
        "second at pace 0; with no host request in the queue no batch waits for its due cycle, so both walks take "
        "the same time within 3%, far below the 816,886 cycles that the reset pace would give") {
  constexpr double kTolerance = 0.03;
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, int(rng.range(8, 32))));
  expect_register(env, LK_RAS_MIGRATE_PACE, ~0u, kResetPace, "MIGRATE_PACE at reset");
  const int region = 400 + int(rng.range(0, 100));
  env.run(1000);

  const int64_t paced = idle_walk(env, migrations, region, kResetPace);
  env.run(1000);
  const int64_t unpaced = idle_walk(env, migrations, region + 1, 0);
  const double ratio = double(paced) / double(unpaced);
  std::printf("migrate_idle_unpaced: %lld cycles at pace %u, %lld at pace 0 (ratio %.4f, tolerance %.0f%%); the "
              "last batch's due cycle at the reset pace is %lld\n",
              (long long)paced, kResetPace, (long long)unpaced, ratio, 100 * kTolerance,
              (long long)(3071 * int64_t(kResetPace)));
  check(std::abs(ratio - 1.0) <= kTolerance, "the idle walk at the reset pace did not take about its unpaced time");
  expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, 2, "MIGRATE_COUNT");
}

// Persistent word of a migrating region, found ahead of the walk. Both destinations are installed as profiles 1
// and 2 before either case runs.
struct MidWalkCase {
  int region = 0;
  ols::Rows128 mask;
  int position = 0;
  bool passes = false;
};

void persistent_mid_walk(Env& env, Migrations& migrations, const MidWalkCase& c, int profile) {
  Rng& rng = env.rng();
  migrations.store_empty_list(0, c.region);
  migrations.write(LK_DEFECT_INTAKE_COUNT, 0, "INTAKE_COUNT");
  const uint32_t migrations_before = env.apb_read(LK_RAS_MIGRATE_COUNT);
  const int index = int(rng.range(kRegionLines - 1200, kRegionLines - 1));
  const uint64_t line = walk_line(env, 0, c.region, index);
  std::printf("progress: cycle %lld: region %d to profile %d, stuck bit %d in line %d, which the new mask %s\n",
              (long long)env.cycle(), c.region, profile, c.position, index, c.passes ? "passes" : "fails");
  std::fflush(stdout);

  // Plant the stuck bit ahead of the walk and read the line until the RAS unit has scrubbed and verified it.
  // PERSIST_COUNT is not waited for, because the record is passed only when the defect unit takes it.
  const DramAddr d = dram_of(env, line);
  const int64_t writes = env.pc(0).writes_to(d.key());
  write_line(env, 0, 1, line, Strobe::kFull);
  env.wait([&] { return env.pc(0).writes_to(d.key()) > writes; }, 20000, "the write of the line to reach DRAM");
  env.run(kPhyWl + 2);
  migrations.order(0, c.region, profile);
  env.pc(0).add_stuck(d.key(), c.position, !env.pc(0).peek(d.key()).data.bit(c.position));
  const uint32_t persist_before = env.apb_read(LK_RAS_PERSIST_COUNT(0));
  const uint32_t ce_before = env.apb_read(LK_RAS_CE_COUNT(0));
  const uint32_t tscrub_before = env.apb_read(LK_RAS_TSCRUB_COUNT(0));
  auto reads = std::make_shared<int64_t>(0);
  StackModel& stack = env.pc(0);
  auto earlier = stack.on_data_read;
  const uint32_t key = d.key();
  stack.on_data_read = [earlier, reads, key](int pc, uint32_t at, int slot_class, int outcome) {
    if (earlier) earlier(pc, at, slot_class, outcome);
    if (at == key) ++*reads;
  };
  int host_reads = 0;
  bool verified = false;
  while (host_reads < 40 && !verified) {
    read_okay(env, host_reads % kPorts, 2, line);
    host_reads++;
    env.drain();
    env.run(400);
    verified = *reads >= host_reads + 2 && env.apb_read(LK_RAS_TSCRUB_COUNT(0)) != tscrub_before;
  }
  env.run(2000);
  stack.on_data_read = earlier;
  const int at = migrations.line();
  const bool running = migrations.busy();
  std::printf("progress: cycle %lld: %d host reads, %lld reads of the line in all, CE_COUNT(0) +%u, "
              "TSCRUB_COUNT(0) +%u, PERSIST_COUNT(0) +%u, walk at line %d%s\n",
              (long long)env.cycle(), host_reads, (long long)*reads, env.apb_read(LK_RAS_CE_COUNT(0)) - ce_before,
              env.apb_read(LK_RAS_TSCRUB_COUNT(0)) - tscrub_before,
              env.apb_read(LK_RAS_PERSIST_COUNT(0)) - persist_before, at,
              running ? "" : " (walk already released)");
  check(verified, "the RAS unit never scrubbed and verified the line with the stuck bit");
  check(running && at < index, "the word was not verified ahead of the running walk");

  // No record is taken before the release. An intake seen while MIGRATE_COUNT has not yet stepped was taken
  // before the release, because the count steps in the cycle after it.
  bool taken_early = false;
  migrations.finish(2000000, [&](int) {
    const uint32_t counts = env.apb_read(LK_DEFECT_INTAKE_COUNT);
    const bool intake = env.apb_read(LK_DEFECT_INTAKE_STATUS) & LK_DEFECT_INTAKE_STATUS_BUSY_MASK;
    const bool released = env.apb_read(LK_RAS_MIGRATE_COUNT) != migrations_before;
    if (((counts & LK_DEFECT_INTAKE_COUNT_RECORDS_MASK) || intake) && !released) taken_early = true;
  });
  check(!taken_early, "the record was taken before the walk was released");
  check(migrations.new_profile() == profile, "the walk went to another profile than the order");
  env.wait([&] { return (env.apb_read(LK_DEFECT_INTAKE_COUNT) & LK_DEFECT_INTAKE_COUNT_RECORDS_MASK) != 0; }, 100000,
           "the record intake after the release");
  env.wait([&] { return (env.apb_read(LK_DEFECT_INTAKE_STATUS) & LK_DEFECT_INTAKE_STATUS_BUSY_MASK) == 0; }, 200000,
           "the record intake to end");
  const uint32_t counts = env.apb_read(LK_DEFECT_INTAKE_COUNT);
  const uint32_t records = (counts & LK_DEFECT_INTAKE_COUNT_RECORDS_MASK) >> LK_DEFECT_INTAKE_COUNT_RECORDS_SHIFT;
  const uint32_t failed = (counts & LK_DEFECT_INTAKE_COUNT_FAILED_MASK) >> LK_DEFECT_INTAKE_COUNT_FAILED_SHIFT;
  std::printf("INTAKE_COUNT: %u records, %u failed\n", records, failed);
  check(records == 1, "the intake did not take exactly the one record");
  expect_register(env, LK_RAS_PERSIST_COUNT(0), ~0u, persist_before + 1, "PERSIST_COUNT(0)");
  check(failed == (c.passes ? 0u : 1u), "the intake did not judge the word against the new profile's mask");

  if (c.passes) {
    env.run(20000);
    check(!migrations.busy(), "a second migration started for a word that the new profile passes");
    expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, migrations_before + 1, "MIGRATE_COUNT");
  } else {
    // Expected choice of the C++ selector from the new profile's mask
    const std::vector<lk::ErasureRecord> list = {lk::ErasureRecord{0, 1, {uint16_t(c.position), 0, 0, 0}}};
    const lk::SelectResult result = lk::select_rows(list, false, to_select(c.mask), kMargin);
    std::array<lk::Mask128, 8> masks;
    std::array<bool, 8> installed{};
    for (int p = 0; p < 8; p++) masks[size_t(p)] = to_select(migrations.mask(p));
    installed[0] = installed[1] = installed[2] = true;
    const lk::ProfileChoice choice = lk::choose_profile(result, masks, installed, list, kMargin);
    const lk::Mask128 expected = choice.install ? result.mask : masks[size_t(choice.profile)];
    std::printf("selector: %s, profile %d%s, %d rows\n", lk::outcome_name(result.outcome), choice.profile,
                choice.install ? " installed" : "", lk::mask_rows(expected));

    env.wait([&] { return migrations.busy(); }, 200000, "a second migration after the failing word");
    check(env.apb_read(LK_DEFECT_MIGRATE_STATUS) & LK_DEFECT_MIGRATE_STATUS_FROM_RECORD_MASK,
          "MIGRATE_STATUS.FROM_RECORD is clear");
    migrations.begin(0, c.region);
    const int second =
        int((env.apb_read(LK_DEFECT_MIGRATE) & LK_DEFECT_MIGRATE_PROFILE_MASK) >> LK_DEFECT_MIGRATE_PROFILE_SHIFT);
    ols::Rows128 installed_mask;
    for (uint32_t w = 0; w < 4; w++)
      installed_mask.w[w / 2] |= uint64_t(env.apb_read(LK_DEFECT_PROFILE_MASK(second, w))) << (32 * (w % 2));
    migrations.set_mask(second, installed_mask);
    migrations.finish(2000000);
    std::printf("migration: region %d to profile %d with %d rows\n", c.region, second,
                ols::inline_count(installed_mask) + 32);
    check(second == choice.profile, "the second migration went to another profile than the selector chooses");
    check(to_select(installed_mask) == expected, "the second profile's mask differs from the selector's");
    check(lk::word_passes(list[0], to_select(installed_mask), kMargin), "the second profile fails the stuck word");
    expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, migrations_before + 2, "MIGRATE_COUNT");
  }
  read_okay(env, 0, 3, line);
  env.drain();
}

TB_TEST(migrate_persistent_mid_walk, kReducedOnly, 1500000,
        "a stuck bit found persistent ahead of a running walk is taken only after the release and judged against "
        "the new profile's mask: in one region the new mask passes it and no second migration starts, in another "
        "it fails and the region migrates again to the profile that the C++ selector chooses") {
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();

  // A destination that tolerates one data bit, solved by the C++ selector
  MidWalkCase pass;
  lk::SelectResult solved{};
  for (int tries = 0; tries < 64 && !pass.passes; tries++) {
    const int pos = int(rng.range(0, 255));
    const std::vector<lk::ErasureRecord> list = {lk::ErasureRecord{0, 1, {uint16_t(pos), 0, 0, 0}}};
    solved = lk::select_rows(list, false, to_select(ols::profile0_mask()), kMargin);
    if (solved.outcome == lk::SelectOutcome::Solved && lk::word_passes(list[0], solved.mask, kMargin) &&
        !lk::word_passes(list[0], to_select(ols::profile0_mask()), kMargin)) {
      pass.position = pos;
      pass.passes = true;
    }
  }
  check(pass.passes, "the C++ selector solved no single data-bit erasure in 64 draws");
  if (!pass.passes) return;
  pass.mask.w[0] = solved.mask[0];
  pass.mask.w[1] = solved.mask[1];
  pass.region = 500 + int(rng.range(0, 50));

  // A destination with a few inline rows that still fails another bit
  MidWalkCase fail;
  fail.mask = random_mask(rng, int(rng.range(4, 12)));
  fail.position = pick_position(rng, fail.mask, false);
  fail.region = pass.region + 2;
  check(fail.position >= 0, "no data bit found whose erasure the second destination fails");
  if (fail.position < 0) return;

  migrations.install(1, pass.mask);
  migrations.install(2, fail.mask, kAnchorRegion + 1, 24);
  migrations.write(LK_RAS_SUSPECT_RATE, 0, "SUSPECT_RATE");
  migrations.write(LK_RAS_SUSPECT_CTRL, 1, "SUSPECT_CTRL");
  persistent_mid_walk(env, migrations, pass, 1);
  persistent_mid_walk(env, migrations, fail, 2);
}

// Re-profiling runs. A baseline without the migration and one walk per destination class run as separate
// processes from the same warm-up. Each records its cumulative host figures at every step of the window, and
// a judge compares a walk with the baseline at the walk's release.
constexpr int64_t kReprofileWarmUp = 20000;
constexpr int64_t kReprofileLimit = 960000;
constexpr int64_t kReprofileGiveUp = kReprofileLimit + 200000;
constexpr int64_t kReprofileStep = 256;
constexpr int64_t kReprofileBound = 8192 + 256;
constexpr double kReprofileMaxCost = 0.10;
constexpr int kClass1Rows = 24;
constexpr int kClass3Rows = 80;
constexpr int kClass3Anchor = kAnchorRegion + 1;
constexpr int kClass3AnchorSlot = 24;

// Stall of the long measurement: PHY updates back to back on PC 0, each held 1,000 cycles after its
// acknowledge, from a step of the window on
constexpr int64_t kStallFrom = 782 * kReprofileStep;
constexpr int kStallUpdates = 40;
constexpr int kStallHold = 1000;

struct FigureRow {
  std::array<int64_t, kPcs> bytes{};
  std::array<int64_t, kPcs> turns{};
  int64_t worst = 0;
};

struct Spell {
  std::string name;
  int64_t from = 0;
  int64_t to = 0;
};

// Figures of one run, with row n taken n steps after the window start
struct Figures {
  uint64_t seed = 0;
  uint64_t load_seed = 0;
  int region = -1;
  int pcs = 0;
  int slot_class = 0;
  int inline_rows = 0;
  uint32_t pace = 0;
  std::vector<FigureRow> rows;
  std::vector<Spell> spells;
  int64_t cycles = -1;
  int64_t simulated = 0;
  long failures = -1;
};

// Put the figures beside the log that stdout goes to, or in the current folder
std::string figures_path(const char* name, uint64_t seed) {
  std::string folder = ".";
  char target[PATH_MAX];
  const ssize_t length = readlink("/proc/self/fd/1", target, sizeof(target) - 1);
  if (length > 4) {
    const std::string log(target, size_t(length));
    const size_t slash = log.rfind('/');
    if (log.compare(log.size() - 4, 4, ".log") == 0 && slash != std::string::npos) folder = log.substr(0, slash);
  }
  return folder + "/" + name + "-s" + std::to_string(seed) + ".figures";
}

void write_figures(const Figures& f, const char* name) {
  const std::string path = figures_path(name, f.seed);
  std::ofstream file(path);
  file << "run " << name << " seed " << f.seed << " load " << f.load_seed << " region " << f.region << " pcs " << f.pcs
       << " class " << f.slot_class << " rows " << f.inline_rows << " pace " << f.pace << "\n";
  for (size_t n = 0; n < f.rows.size(); n++) {
    file << "at " << int64_t(n) * kReprofileStep;
    for (int64_t b : f.rows[n].bytes) file << " " << b;
    for (int64_t t : f.rows[n].turns) file << " " << t;
    file << " " << f.rows[n].worst << "\n";
  }
  for (const Spell& s : f.spells) file << "spell " << s.name << " " << s.from << " " << s.to << "\n";
  file << "end " << f.cycles << " " << f.simulated << " " << f.failures << "\n";
  file.close();
  if (!file) {
    TB_FAIL("cannot write the figures file %s", path.c_str());
    return;
  }
  std::printf("reprofile: %zu steps of figures written to %s\n", f.rows.size(), path.c_str());
}

// Read a run's figures. A missing, cut or malformed file fails the judge.
bool read_figures(const char* name, uint64_t seed, Figures& f) {
  const std::string path = figures_path(name, seed);
  std::ifstream file(path);
  if (!file) {
    TB_FAIL("cannot read %s, the figures of %s seed %llu", path.c_str(), name, (unsigned long long)seed);
    return false;
  }
  std::string text;
  bool ended = false;
  while (std::getline(file, text)) {
    std::istringstream line(text);
    std::string tag;
    line >> tag;
    if (tag == "run") {
      std::string key, run_name;
      line >> run_name;
      while (line >> key) {
        if (key == "seed") line >> f.seed;
        else if (key == "load") line >> f.load_seed;
        else if (key == "region") line >> f.region;
        else if (key == "pcs") line >> f.pcs;
        else if (key == "class") line >> f.slot_class;
        else if (key == "rows") line >> f.inline_rows;
        else if (key == "pace") line >> f.pace;
      }
    } else if (tag == "at") {
      int64_t at = -1;
      FigureRow row;
      line >> at;
      for (int64_t& b : row.bytes) line >> b;
      for (int64_t& t : row.turns) line >> t;
      line >> row.worst;
      if (!line || at != int64_t(f.rows.size()) * kReprofileStep) break;
      f.rows.push_back(row);
    } else if (tag == "spell") {
      Spell s;
      line >> s.name >> s.from >> s.to;
      f.spells.push_back(s);
    } else if (tag == "end") {
      line >> f.cycles >> f.simulated >> f.failures;
      ended = bool(line);
    }
  }
  if (!ended || f.seed != seed || f.pcs != kPcs) {
    TB_FAIL("%s is cut short or was written by another seed or build", path.c_str());
    return false;
  }
  std::printf("reprofile: read %zu steps of %s\n", f.rows.size(), path.c_str());
  return true;
}

// Read-to-write turns of the column bus per PC, counted at each WR that follows a RD
struct Turns {
  std::array<int64_t, kPcs> count{};
  std::array<int64_t, kPcs> reads{};
};

std::shared_ptr<Turns> count_turns(Env& env) {
  auto turns = std::make_shared<Turns>();
  for (int pc = 0; pc < kPcs; pc++) {
    StackModel& stack = env.pc(pc);
    auto earlier = stack.on_write;
    stack.on_write = [earlier, turns, &stack](int at, uint32_t key, int64_t cycle, bool poisoned) {
      if (earlier) earlier(at, key, cycle, poisoned);
      if (stack.reads() != turns->reads[size_t(at)]) turns->count[size_t(at)]++;
      turns->reads[size_t(at)] = stack.reads();
    };
  }
  return turns;
}

int64_t total(const std::array<int64_t, kPcs>& values) {
  int64_t sum = 0;
  for (int64_t v : values) sum += v;
  return sum;
}

// Variants of the measurement outside CI
struct ReprofileOptions {
  bool heavy = false;
  bool stall = false;
};

// PHY updates of the stall, asked for one after the other from the cycle the previous one ended
struct Stall {
  int64_t window_start = 0;
  int asked = 0;
  int64_t ended = kNever;
};

// State of one re-profiling process
struct Reprofile {
  std::shared_ptr<Load> load = std::make_shared<Load>();
  std::shared_ptr<Turns> turns;
  std::array<int64_t, kPcs> turns_before{};
  std::array<ols::Rows128, 2> masks;
  int region = 0;
  std::shared_ptr<Stall> stall;
  Figures figures;
};

void record(Reprofile& run) {
  sweep(*run.load);
  FigureRow row;
  row.bytes = run.load->bytes;
  for (int pc = 0; pc < kPcs; pc++)
    row.turns[size_t(pc)] = run.turns->count[size_t(pc)] - run.turns_before[size_t(pc)];
  row.worst = run.load->worst_wait;
  run.figures.rows.push_back(row);
}

// Draw the load, the region and both destination masks from the seed alone, so that the baseline and both
// walks share them. Install both destinations in every run, so that the warm-ups are the same.
void reprofile_start(Env& env, Migrations& migrations, Reprofile& run, const ReprofileOptions& options) {
  Rng draw(hash_string("migrate_reprofile") ^ env.seed());
  for (int r = 0; r < 64; r++) run.load->regions.push_back(16 * r + 3);
  run.load->seed = draw.next();
  run.region = run.load->regions[size_t(draw.range(0, 63))];
  run.masks[0] = random_mask(draw, kClass1Rows);
  run.masks[1] = random_mask(draw, kClass3Rows);
  run.turns = count_turns(env);
  migrations.install(1, run.masks[0]);
  migrations.install(2, run.masks[1], kClass3Anchor, kClass3AnchorSlot);

  // Heaviest load: a quarter of the requests partial writes, refresh at 4x, patrol scrubs back to back
  if (options.heavy) {
    run.load->partial = 0.5;
    env.temp = 3;
    migrations.write(LK_RAS_SCRUB_INTERVAL, 1, "SCRUB_INTERVAL");
  }

  // The stall holds PC 0 for many completion bounds, and the testbench counts a request's bound from its own
  // handshake, so the stalled runs keep the IDs of the two PCs apart
  if (options.stall) run.load->ids_per_pc = true;

  attach_load(env, run.load);
  env.run(kReprofileWarmUp);
  open_window(env, *run.load);
  run.turns_before = run.turns->count;
  run.figures.seed = env.seed();
  run.figures.load_seed = run.load->seed;
  run.figures.region = run.region;
  run.figures.pcs = kPcs;
  run.figures.rows.push_back(FigureRow{});

  if (options.stall) {
    run.stall = std::make_shared<Stall>();
    run.stall->window_start = run.load->window_start;
    auto stall = run.stall;
    env.monitor = [&env, stall] {
      StackModel& stack = env.pc(0);
      if (env.cycle() - stall->window_start < kStallFrom || !stack.update_idle()) return;
      if (stall->asked < kStallUpdates) {
        stack.request_update(env.cycle() + 1, kStallHold);
        stall->asked++;
      } else if (stall->ended == kNever) {
        stall->ended = env.cycle() - stall->window_start;
      }
    };
  }
}

void reprofile_end(Env& env, Reprofile& run) {
  detach_all(env);
  env.monitor = nullptr;
  env.drain();
  run.load->open.clear();
}

// Batches of the walk whose first line the PC has accepted, from MIGRATE_STATUS.LINE
int64_t batches_started(int line) {
  const int column = line % 16;
  return 3 * int64_t(line / 16) + (column > 0) + (column > 6) + (column > 12);
}

// Walk one region to the class-1 or class-3 destination at the reset pace, and return the cycles to release
int64_t reprofile_walk(Env& env, int destination, const char* name, const ReprofileOptions& options) {
  setup(env);
  Migrations migrations(env);
  Reprofile run;
  reprofile_start(env, migrations, run, options);
  const int profile = destination == 1 ? 1 : 2;
  const ols::Rows128& mask = migrations.mask(profile);
  run.figures.slot_class = ols::slot_class(mask);
  run.figures.inline_rows = ols::inline_count(mask);
  run.figures.pace = env.apb_read(LK_RAS_MIGRATE_PACE) & LK_RAS_MIGRATE_PACE_CYCLES_MASK;
  std::printf("reprofile: class-%d destination with %d inline rows, region %d of PC 0, MIGRATE_PACE %u\n",
              run.figures.slot_class, run.figures.inline_rows, run.region, run.figures.pace);
  progress(env, "load with a migration");

  // Order the walk and note the cycle that ACTIVE is first seen in
  const int64_t start = run.load->window_start;
  migrations.order(0, run.region, profile);
  env.wait([&env] { return (env.apb_read(LK_RAS_MIGRATE_STATUS) & LK_RAS_MIGRATE_STATUS_ACTIVE_MASK) != 0; }, 2000,
           "MIGRATE_STATUS.ACTIVE after the order");
  const int64_t active = env.cycle();

  // Step the window and look for the release after each step, so that the release is counted at the step
  // boundary where the baseline's figures are taken
  int64_t steps = 0;
  int64_t next_report = 50000;
  int64_t stall_end = kNever;
  int64_t caught_up = kNever;
  bool released = false;
  for (;;) {
    released = !migrations.busy();
    if (released || steps * kReprofileStep >= kReprofileGiveUp) break;
    const int64_t at = steps * kReprofileStep;

    // After the stall, find the step at which the walk is back on its due batches
    if (run.stall && run.stall->ended != kNever && caught_up == kNever) {
      if (stall_end == kNever) stall_end = at;
      const int64_t due = run.figures.pace ? (env.cycle() - active) / run.figures.pace + 1 : 0;
      const int line = migrations.line();
      if (batches_started(line) >= due) {
        caught_up = at;
        std::printf("progress: cycle %lld: walk back on its due batches at line %d, %lld cycles after the stall\n",
                    (long long)env.cycle(), line, (long long)(at - stall_end));
      }
    }
    if (at >= next_report) {
      std::printf("progress: cycle %lld: migration at line %d, %.2f host bytes per cycle so far\n",
                  (long long)env.cycle(), migrations.line(),
                  at ? double(total(run.figures.rows.back().bytes)) / double(at) : 0.0);
      std::fflush(stdout);
      next_report += 50000;
    }
    env.run(start + (steps + 1) * kReprofileStep - env.cycle());
    steps++;
    record(run);
  }
  run.figures.cycles = steps * kReprofileStep;
  if (run.stall) {
    run.figures.spells.push_back(Spell{"stall", kStallFrom, stall_end == kNever ? run.figures.cycles : stall_end});
    if (stall_end != kNever)
      run.figures.spells.push_back(Spell{"catch-up", stall_end, caught_up == kNever ? run.figures.cycles : caught_up});
    check(stall_end != kNever, "the stall did not end before the release");
  }
  std::printf("reprofile: %s after %lld cycles, worst host wait %lld cycles\n", released ? "released" : "not released",
              (long long)run.figures.cycles, (long long)run.figures.rows.back().worst);
  reprofile_end(env, run);
  migrations.finish(100000);
  run.figures.simulated = env.cycle();
  run.figures.failures = Report::get().failures();
  write_figures(run.figures, name);
  return run.figures.cycles;
}

// The same warm-up and load without a migration, for the whole window
void reprofile_baseline(Env& env, const char* name, const ReprofileOptions& options) {
  setup(env);
  Migrations migrations(env);
  Reprofile run;
  reprofile_start(env, migrations, run, options);
  progress(env, "load without a migration");
  const int64_t start = run.load->window_start;
  for (int64_t steps = 1; steps * kReprofileStep <= kReprofileLimit; steps++) {
    env.run(start + steps * kReprofileStep - env.cycle());
    record(run);
    if (steps * kReprofileStep % 50000 < kReprofileStep) {
      std::printf("progress: cycle %lld: %.2f host bytes per cycle so far\n", (long long)env.cycle(),
                  double(total(run.figures.rows.back().bytes)) / double(steps * kReprofileStep));
      std::fflush(stdout);
    }
  }
  run.figures.cycles = kReprofileLimit;
  if (run.stall) check(run.stall->ended != kNever, "the stall did not end inside the window");
  reprofile_end(env, run);
  run.figures.simulated = env.cycle();
  run.figures.failures = Report::get().failures();
  write_figures(run.figures, name);
}

// Compare a walk with the baseline at the walk's release, over the same window and the same traffic
void reprofile_judge(Env& env, const char* walk, const char* baseline, bool stalled) {
  Figures with, without;
  const bool read_with = read_figures(walk, env.seed(), with);
  const bool read_without = read_figures(baseline, env.seed(), without);
  check(read_with && read_without, "the figures of both runs could not be read");
  if (!read_with || !read_without) return;
  check(with.failures == 0, "the run with the migration reported failures, so its figures are not used");
  check(without.failures == 0, "the run without the migration reported failures, so its figures are not used");
  check(with.load_seed == without.load_seed && with.region == without.region,
        "the two runs drew another load or region");
  check(int64_t(without.rows.size()) > kReprofileLimit / kReprofileStep,
        "the run without the migration does not cover the whole window");
  const int64_t cycles = with.cycles;
  const int64_t at = std::min(cycles, kReprofileLimit);
  const size_t n = size_t(at / kReprofileStep);
  if (cycles <= 0 || n >= with.rows.size() || n >= without.rows.size()) {
    TB_FAIL("no figures at the release (%lld cycles)", (long long)cycles);
    return;
  }
  const FigureRow& w = with.rows[n];
  const FigureRow& b = without.rows[n];
  const int64_t worst = with.rows[std::min(size_t(cycles / kReprofileStep), with.rows.size() - 1)].worst;

  // Report lines
  const double rate = double(total(w.bytes)) / double(at);
  const double base = double(total(b.bytes)) / double(at);
  const double cost = 1.0 - rate / base;
  const double pc_rate = double(w.bytes[0]) / double(at);
  const double pc_base = double(b.bytes[0]) / double(at);
  std::printf("reprofile: class-%d destination with %d inline rows, region %d of PC 0, MIGRATE_PACE %u\n",
              with.slot_class, with.inline_rows, with.region, with.pace);
  std::printf("reprofile: %lld cycles to release (limit %lld), %.1f cycles per line\n", (long long)cycles,
              (long long)kReprofileLimit, double(cycles) / kRegionLines);
  if (at != cycles)
    std::printf("reprofile: the walk ran past the window, so the bytes are compared over its first %lld cycles\n",
                (long long)at);
  std::printf("reprofile: host bytes per cycle %.2f with migration, %.2f without (same traffic seed)\n", rate, base);
  std::printf("reprofile: loss %.2f%% on the whole build (limit 10%%), %.2f%% on PC 0 (%.2f against %.2f)\n",
              100 * cost, 100 * (1.0 - pc_rate / pc_base), pc_rate, pc_base);
  for (int pc = 0; pc < kPcs; pc++)
    std::printf("reprofile: PC %d read-to-write turns %lld with migration, %lld without\n", pc,
                (long long)w.turns[size_t(pc)], (long long)b.turns[size_t(pc)]);
  std::printf("reprofile: worst host wait %lld cycles during the migration, bound %lld\n", (long long)worst,
              (long long)kReprofileBound);
  std::printf("reprofile: %lld cycles simulated with the migration, %lld without\n", (long long)with.simulated,
              (long long)without.simulated);

  // Loss inside each spell of a stalled walk
  for (const Spell& s : with.spells) {
    const size_t from = size_t(s.from / kReprofileStep);
    const size_t to = size_t(s.to / kReprofileStep);
    if (to <= from || to >= with.rows.size() || to >= without.rows.size()) {
      std::printf("reprofile: %s spell from %lld to %lld has no figures\n", s.name.c_str(), (long long)s.from,
                  (long long)s.to);
      continue;
    }
    const double length = double(s.to - s.from);
    const double spell_rate = double(total(with.rows[to].bytes) - total(with.rows[from].bytes)) / length;
    const double spell_base = double(total(without.rows[to].bytes) - total(without.rows[from].bytes)) / length;
    std::printf("reprofile: %s spell, cycles %lld to %lld of the window: %.2f host bytes per cycle with migration, "
                "%.2f without, loss %.2f%% (whole walk %.2f%%)\n",
                s.name.c_str(), (long long)s.from, (long long)s.to, spell_rate, spell_base,
                100 * (1.0 - spell_rate / spell_base), 100 * cost);
  }

  // Hold a stalled walk to the release time only. Its own process checks the completion bound with the PHY
  // updates counted, and the bandwidth limit applies to the load without a stall.
  check(cycles <= kReprofileLimit, "the migration took longer than 960,000 cycles");
  if (stalled) return;
  check(cost <= kReprofileMaxCost, "the migration cost more than 10% of the host bandwidth");
  check(worst <= kReprofileBound, "a host request waited longer than the completion bound during the migration");
}

// Re-profiling processes
TB_TEST(migrate_reprofile_baseline, kBothBuilds, 3000000,
        "random-read load over 64 regions of every PC without a migration for the whole 960,000-cycle window, with "
        "both destination profiles installed as in the walks; records the host bytes and turns at every step") {
  reprofile_baseline(env, "migrate_reprofile_baseline", ReprofileOptions{});
}

TB_TEST(migrate_reprofile_walk_class1, kBothBuilds, 3000000,
        "random-read load over 64 regions of every PC while one 1 MiB region migrates from profile 0 to a class-1 "
        "profile at the reset pace; records the host bytes and turns at every step and the cycles to release") {
  reprofile_walk(env, 1, "migrate_reprofile_walk_class1", ReprofileOptions{});
}

TB_TEST(migrate_reprofile_walk_class3, kBothBuilds, 3000000,
        "random-read load over 64 regions of every PC while one 1 MiB region migrates from profile 0 to a class-3 "
        "profile at the reset pace; records the host bytes and turns at every step and the cycles to release") {
  reprofile_walk(env, 3, "migrate_reprofile_walk_class3", ReprofileOptions{});
}

TB_TEST(migrate_reprofile_class1, kBothBuilds, 1000,
        "judges the class-1 walk against the run without a migration at the walk's release: release within "
        "960,000 cycles, at most 10% host bandwidth lost, worst host wait within 8,448 cycles") {
  reprofile_judge(env, "migrate_reprofile_walk_class1", "migrate_reprofile_baseline", false);
}

TB_TEST(migrate_reprofile_class3, kBothBuilds, 1000,
        "judges the class-3 walk against the run without a migration at the walk's release: release within "
        "960,000 cycles, at most 10% host bandwidth lost, worst host wait within 8,448 cycles") {
  reprofile_judge(env, "migrate_reprofile_walk_class3", "migrate_reprofile_baseline", false);
}

// Long measurements
TB_TEST(migrate_reprofile_heavy, kReducedOnly, 3000000,
        "the class-3 walk at the reset pace under the heaviest load: random reads, full and partial writes, "
        "refresh at the 4x rate and patrol scrubs back to back on every PC; release within 960,000 cycles and "
        "every host request within its completion bound") {
  ReprofileOptions options;
  options.heavy = true;
  const int64_t cycles = reprofile_walk(env, 3, "migrate_reprofile_heavy", options);
  std::printf("reprofile: heavy load, %u patrol scrubs of PC 0, %u of PC %d\n", env.apb_read(LK_RAS_SCRUB_COUNT(0)),
              env.apb_read(LK_RAS_SCRUB_COUNT(kPcs - 1)), kPcs - 1);
  double worst = 0;
  for (int p = 0; p < kPorts; p++) worst = std::max(worst, env.port(p).worst_bound_use());
  std::printf("reprofile: %lld cycles to release (limit %lld), worst host wait %.1f%% of its completion bound\n",
              (long long)cycles, (long long)kReprofileLimit, 100 * worst);
  check(cycles <= kReprofileLimit, "the migration under the heaviest load took longer than 960,000 cycles");
}

TB_TEST(migrate_reprofile_walk_stall, kReducedOnly, 3000000,
        "the class-3 walk at the reset pace under the random-read load, with 40 PHY updates of PC 0 held back to "
        "back partway through; records the figures, the stall and the catch-up after it") {
  ReprofileOptions options;
  options.stall = true;
  reprofile_walk(env, 3, "migrate_reprofile_walk_stall", options);
}

TB_TEST(migrate_reprofile_baseline_stall, kReducedOnly, 3000000,
        "the load of migrate_reprofile_walk_stall with the same PHY updates and no migration, for the whole "
        "window") {
  ReprofileOptions options;
  options.stall = true;
  reprofile_baseline(env, "migrate_reprofile_baseline_stall", options);
}

TB_TEST(migrate_reprofile_stall, kReducedOnly, 1000,
        "judges the stalled walk: release within 960,000 cycles, and the loss of the catch-up spell beside the "
        "loss of the whole walk") {
  reprofile_judge(env, "migrate_reprofile_walk_stall", "migrate_reprofile_baseline_stall", true);
}

}  // namespace

}  // namespace tb
