// Online migration tests
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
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
        "a reset partway through a migration under traffic; afterwards no migration is active, the region is on "
        "profile 0 with its data readable, and a new migration of the region completes") {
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
  env.wait([&env] { return !env.logic_in_reset(); }, 16, "reset release");
  env.wait([&env] { return env.init_done(); }, 4000, "init sequence of every PC");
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
  const ols::Rows128 strong = random_mask(rng, 64);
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
  const int pass_pos = pick_position(rng, strong, true);
  check(pass_pos >= 0, "no data bit found whose erasure the installed profile passes");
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

// Full random traffic over a window of regions
struct Random {
  std::vector<int> regions;
};

void attach_random(Env& env, const std::shared_ptr<Random>& traffic) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, traffic, rng](AxiMaster& m) {
      while (m.queued() < 8 && m.reads_outstanding() + int(m.queued()) < 48) {
        const int region = traffic->regions[size_t(rng->range(0, int64_t(traffic->regions.size()) - 1))];
        const int pc = int(rng->range(0, kPcs - 1));
        const uint64_t line = walk_line(env, pc, region, int(rng->range(0, kRegionLines - 1)));
        TxnPtr t = rng->chance(0.5) ? make_read(env.map(), m.port(), int(rng->range(0, 7)), line, 0, 6, kIncr)
                                    : make_write(env.map(), *rng, m.port(), int(rng->range(0, 7)), line, 0, 6, kIncr,
                                                 Strobe::kFull);
        m.submit(t);
      }
    };
  }
}

// Host bytes completed in a span of cycles
int64_t host_bytes(Env& env, int64_t cycles, const std::function<bool()>& stop = nullptr) {
  int64_t bytes = 0;
  std::vector<int64_t> done(kPorts, 0);
  for (int p = 0; p < kPorts; p++) done[size_t(p)] = env.port(p).reads_done() + env.port(p).writes_done();
  const int64_t start = env.cycle();
  while (env.cycle() - start < cycles) {
    if (stop && stop()) break;
    env.run(256);
  }
  for (int p = 0; p < kPorts; p++)
    bytes += 64 * (env.port(p).reads_done() + env.port(p).writes_done() - done[size_t(p)]);
  return bytes;
}

// Re-profiling target, outside CI
TB_TEST(migrate_reprofile, kReducedOnly, 0,
        "full random traffic over 64 regions of every PC, first alone and then while one 1 MiB region migrates from "
        "profile 0 to a class-2 profile at the reset pace; the migration must end within 960,000 cycles and cost at "
        "most 10% of the host bandwidth") {
  constexpr int64_t kBaseline = 200000;
  constexpr int64_t kLimit = 960000;
  setup(env);
  Migrations migrations(env);
  Rng& rng = env.rng();
  migrations.install(1, random_mask(rng, 48));
  auto traffic = std::make_shared<Random>();
  for (int r = 0; r < 64; r++) traffic->regions.push_back(16 * r + 3);
  const int region = traffic->regions[size_t(rng.range(0, 63))];
  attach_random(env, traffic);
  env.run(20000);

  progress(env, "baseline without migration");
  const int64_t base_bytes = host_bytes(env, kBaseline);
  const double base_rate = double(base_bytes) / double(kBaseline);
  std::printf("reprofile: baseline %.2f bytes per cycle over %lld cycles\n", base_rate, (long long)kBaseline);
  std::fflush(stdout);

  migrations.order(0, region, 1);
  const int64_t start = env.cycle();
  const int64_t bytes = host_bytes(env, kLimit + 200000, [&migrations] { return !migrations.busy(); });
  const int64_t cycles = env.cycle() - start;
  const double rate = double(bytes) / double(cycles);
  const double cost = 1.0 - rate / base_rate;
  std::printf("reprofile: migration of a 1 MiB region took %lld cycles (limit %lld)\n", (long long)cycles,
              (long long)kLimit);
  std::printf("reprofile: %.2f bytes per cycle during the migration, %.1f%% below the baseline (limit 10%%)\n", rate,
              100 * cost);
  detach_all(env);
  env.drain();
  migrations.finish(100000);
  check(cycles <= kLimit, "the migration took longer than 960,000 cycles");
  check(cost <= 0.10, "the migration cost more than 10% of the host bandwidth");
}

}  // namespace

}  // namespace tb
