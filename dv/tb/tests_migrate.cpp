// Online migration tests
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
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
  void install(int profile, const ols::Rows128& mask) {
    for (uint32_t w = 0; w < 4; w++)
      write(LK_DEFECT_PROFILE_MASK(profile, w), uint32_t(mask.w[w / 2] >> (32 * (w % 2))), "PROFILE_MASK");
    masks_[profile] = mask;
    std::printf("profile %d: %d inline rows, class %d\n", profile, ols::inline_count(mask), ols::slot_class(mask));
    assign(kPcs - 1, kAnchorRegion, profile, 20);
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

// Reset during a migration
TB_TEST(migrate_reset, kReducedOnly, 3000000,
        "a reset partway through a migration under traffic and a read of the region presented in the first cycle "
        "after it; afterwards no migration is active, the region is on profile 0 with its data readable, and a new "
        "migration of the region completes") {
  setup(env);
  Rng& rng = env.rng();
  const ols::Rows128 mask = random_mask(rng, int(rng.range(8, 60)));
  auto follow = std::make_shared<Follow>();
  follow->region = 300 + int(rng.range(0, 100));

  {
    Migrations migrations(env);
    migrations.install(1, mask);
    migrations.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");
    follow->left = 1000000;
    attach_follow(env, follow, 32, 96);
    migrations.order(0, follow->region, 1);
    const int stop = int(rng.range(1000, 12000));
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
  read_back(env, follow->touched);

  progress(env, "a new migration after the reset");
  again.install(1, mask);
  again.write(LK_RAS_MIGRATE_PACE, 1, "MIGRATE_PACE");
  again.order(0, follow->region, 1);
  again.finish(2000000);
  expect_register(env, LK_RAS_MIGRATE_COUNT, ~0u, 1, "MIGRATE_COUNT");
  read_back(env, follow->touched);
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

// Random single-line reads and full writes over a set of regions of every PC, at the load of the random-read
// target, with the bytes completed per PC and the worst wait inside a window
struct Load {
  std::vector<int> regions;
  uint64_t seed = 0;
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
        TxnPtr t = rng->chance(0.5) ? make_read(env.map(), m.port(), int(rng->range(0, 7)), line, 0, 6, kIncr)
                                    : make_write(env.map(), *rng, m.port(), int(rng->range(0, 7)), line, 0, 6, kIncr,
                                                 Strobe::kFull);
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
    const int64_t start = t->write ? std::max(t->addr_cycle, t->last_w_cycle) : t->addr_cycle;
    load.worst_wait = std::max(load.worst_wait, t->done_cycle - start);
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

// Reset in mid-run and bring the map back, with every region on profile 0 again
void restart(Env& env, const std::vector<int>& regions) {
  env.apply_reset(8);
  env.wait([&env] { return !env.logic_in_reset(); }, 16, "reset release");
  env.wait([&env] { return env.init_done(); }, 4000, "init sequence of every PC");
  env.apply_map(env.map_cfg);
  for (int pc = 0; pc < kPcs; pc++)
    for (int region : regions) {
      env.pc(pc).set_region(region, ols::profile0_mask(), 0);
      env.pc(pc).set_migrating(region, false);
    }
}

// Re-profiling of one region under the random-read load, against the same traffic without a migration
void reprofile(Env& env, int inline_rows) {
  constexpr int64_t kWarmUp = 20000;
  constexpr int64_t kLimit = 960000;
  constexpr int64_t kGiveUp = kLimit + 200000;
  constexpr double kMaxCost = 0.10;
  constexpr int64_t kBound = 8192 + 256;
  setup(env);
  Rng& rng = env.rng();
  const ols::Rows128 mask = random_mask(rng, inline_rows);
  auto load = std::make_shared<Load>();
  for (int r = 0; r < 64; r++) load->regions.push_back(16 * r + 3);
  load->seed = rng.next();
  const int region = load->regions[size_t(rng.range(0, 63))];
  auto turns = count_turns(env);
  const int64_t started = env.cycle();

  // Run with the migration
  std::array<int64_t, kPcs> with_bytes{}, with_turns{};
  int64_t cycles = 0;
  int64_t worst = 0;
  {
    Migrations migrations(env);
    migrations.install(1, mask);
    attach_load(env, load);
    env.run(kWarmUp);
    progress(env, "random-read load with a migration");
    open_window(env, *load);
    const std::array<int64_t, kPcs> turns_before = turns->count;
    migrations.order(0, region, 1);
    int64_t next_report = env.cycle() + 50000;
    while (migrations.busy() && env.cycle() - load->window_start < kGiveUp) {
      env.run(256);
      sweep(*load);
      if (env.cycle() >= next_report) {
        std::printf("progress: cycle %lld: migration at line %d\n", (long long)env.cycle(), migrations.line());
        std::fflush(stdout);
        next_report += 50000;
      }
    }
    cycles = env.cycle() - load->window_start;
    sweep(*load);
    with_bytes = load->bytes;
    worst = load->worst_wait;
    for (int pc = 0; pc < kPcs; pc++) with_turns[size_t(pc)] = turns->count[size_t(pc)] - turns_before[size_t(pc)];
    detach_all(env);
    env.drain();
    migrations.finish(100000);
    load->open.clear();
  }

  // Run the same traffic without it
  progress(env, "reset, then the same load without a migration");
  restart(env, {region, kAnchorRegion});
  std::array<int64_t, kPcs> without_bytes{}, without_turns{};
  {
    Migrations migrations(env);
    migrations.install(1, mask);
    attach_load(env, load);
    env.run(kWarmUp);
    open_window(env, *load);
    const std::array<int64_t, kPcs> turns_before = turns->count;
    while (env.cycle() - load->window_start < cycles) {
      env.run(std::min<int64_t>(256, cycles - (env.cycle() - load->window_start)));
      sweep(*load);
    }
    sweep(*load);
    without_bytes = load->bytes;
    for (int pc = 0; pc < kPcs; pc++)
      without_turns[size_t(pc)] = turns->count[size_t(pc)] - turns_before[size_t(pc)];
    detach_all(env);
    env.drain();
    load->open.clear();
  }

  // Report and judge
  const double rate = double(total(with_bytes)) / double(cycles);
  const double base = double(total(without_bytes)) / double(cycles);
  const double cost = 1.0 - rate / base;
  const double pc_rate = double(with_bytes[0]) / double(cycles);
  const double pc_base = double(without_bytes[0]) / double(cycles);
  std::printf("reprofile: class-%d destination with %d inline rows, region %d of PC 0\n", ols::slot_class(mask),
              ols::inline_count(mask), region);
  std::printf("reprofile: %lld cycles to release (limit %lld), %.1f cycles per line\n", (long long)cycles,
              (long long)kLimit, double(cycles) / kRegionLines);
  std::printf("reprofile: host bytes per cycle %.2f with migration, %.2f without (same traffic seed)\n", rate, base);
  std::printf("reprofile: loss %.2f%% on the whole build (limit 10%%), %.2f%% on PC 0 (%.2f against %.2f)\n",
              100 * cost, 100 * (1.0 - pc_rate / pc_base), pc_rate, pc_base);
  for (int pc = 0; pc < kPcs; pc++)
    std::printf("reprofile: PC %d read-to-write turns %lld with migration, %lld without\n", pc,
                (long long)with_turns[size_t(pc)], (long long)without_turns[size_t(pc)]);
  std::printf("reprofile: worst host wait %lld cycles during the migration, bound %lld\n", (long long)worst,
              (long long)kBound);
  std::printf("reprofile: %lld cycles simulated in all\n", (long long)(env.cycle() - started));
  check(cycles <= kLimit, "the migration took longer than 960,000 cycles");
  check(cost <= kMaxCost, "the migration cost more than 10% of the host bandwidth");
  check(worst <= kBound, "a host request waited longer than the completion bound during the migration");
}

// Re-profiling targets
TB_TEST(migrate_reprofile_class1, kBothBuilds, 3000000,
        "random-read load over 64 regions of every PC while one 1 MiB region migrates from profile 0 to a class-1 "
        "profile, then the same traffic without the migration; release within 960,000 cycles and at most 10% "
        "host bandwidth lost") {
  reprofile(env, 24);
}

TB_TEST(migrate_reprofile_class3, kBothBuilds, 3000000,
        "random-read load over 64 regions of every PC while one 1 MiB region migrates from profile 0 to a class-3 "
        "profile, then the same traffic without the migration; release within 960,000 cycles and at most 10% "
        "host bandwidth lost") {
  reprofile(env, 80);
}

}  // namespace

}  // namespace tb
