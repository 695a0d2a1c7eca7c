// Degraded-region tests
#include <algorithm>
#include <array>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>

#include "lk_hbmc_regs.h"
#include "ols_codec.h"
#include "ols_select.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kCarveK = 8;
constexpr int kErasureMargin = 1;  // e of the selection that the masks stand for

TxnPtr read_line(Env& env, int port, int id, uint64_t addr) {
  TxnPtr t = make_read(env.map(), port, id, addr, 0, 6, kIncr);
  env.port(port).submit(t);
  return t;
}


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

lk::Mask128 to_select_mask(const ols::Rows128& mask) { return {mask.w[0], mask.w[1]}; }

struct Region {
  int region = 0;
  int profile = 0;
  int slot_class = 0;
  std::array<int, kPcs> slot{};
};

// Profiles and regions set up through the defect window and mirrored into the stack models
class Degraded {
 public:
  explicit Degraded(Env& env) : env_(env) {
    masks_[0] = ols::profile0_mask();
    for (int p = 1; p < 7; p++) masks_[p] = masks_[0];
    masks_[7] = ols::profile7_mask();
    next_quarter_.assign(kPcs, 0);
    regions_.reserve(16);
    env_.wait([this] { return (env_.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_BUSY_MASK) == 0; },
              4000, "ASSIGN_STATUS.BUSY to clear after reset");
  }

  void install(int profile, const ols::Rows128& mask) {
    for (uint32_t w = 0; w < 4; w++)
      env_.apb_write(LK_DEFECT_PROFILE_MASK(profile, w), uint32_t(mask.w[w / 2] >> (32 * (w % 2))));
    masks_[profile] = mask;
    std::printf("profile %d: %d inline rows, class %d, guaranteed correction %d\n", profile, ols::inline_count(mask),
                ols::slot_class(mask), ols::guaranteed_correction(mask));
  }

  // Assign one region on every PC
  Region& assign(int region, int profile) {
    Region r;
    r.region = region;
    r.profile = profile;
    r.slot_class = ols::slot_class(masks_[profile]);
    const int quarters = r.slot_class == 3 ? 4 : r.slot_class;
    for (int pc = 0; pc < kPcs; pc++) {
      r.slot[pc] = next_quarter_[pc];
      next_quarter_[pc] += quarters;
      if (next_quarter_[pc] > 4 * env_.map_cfg.carve_k)
        TB_FAIL("the test's slots do not fit in a carve-out of %d regions", env_.map_cfg.carve_k);
      env_.apb_write(LK_DEFECT_ASSIGN_SLOT, uint32_t(r.slot[pc]));
      env_.apb_write(LK_DEFECT_ASSIGN, uint32_t(region) << LK_DEFECT_ASSIGN_REGION_SHIFT |
                                           uint32_t(pc) << LK_DEFECT_ASSIGN_PC_SHIFT |
                                           uint32_t(profile) << LK_DEFECT_ASSIGN_PROFILE_SHIFT);
      env_.pc(pc).set_region(region, masks_[profile], r.slot[pc]);
    }
    std::printf("region %d: profile %d, class %d, slot %d on PC 0\n", region, profile, r.slot_class, r.slot[0]);
    regions_.push_back(r);
    return regions_.back();
  }

  // Install profiles 1 to 6 and assign a region to each profile
  void every_profile(int first_region) {
    Rng& rng = env_.rng();
    const int rows[6] = {int(rng.range(1, 31)), 32, int(rng.range(33, 63)), 64, int(rng.range(65, 95)),
                         int(rng.range(65, 95))};
    for (int p = 1; p < 7; p++) install(p, random_mask(rng, rows[p - 1]));
    for (int p = 0; p < 8; p++) assign(first_region + 37 * p, p);
    env_.run(16);
  }

  const ols::Rows128& mask(int profile) const { return masks_[profile]; }
  std::vector<Region>& regions() { return regions_; }

 private:
  Env& env_;
  std::array<ols::Rows128, 8> masks_;
  std::vector<int> next_quarter_;
  std::vector<Region> regions_;
};

// Write every line before use
void prime(Env& env, const std::vector<uint64_t>& lines) {
  std::printf("progress: cycle %lld: writing %zu lines before use\n", (long long)env.cycle(), lines.size());
  for (size_t k = 0; k < lines.size(); k++) {
    TxnPtr t = write_line(env, int(k % kPorts), int(k % 4), lines[k], Strobe::kFull);
    t->expect_resp = {kOkay};
  }
  run_traffic(env, 40 * int64_t(lines.size()) + 20000);
}

// Lines of some rows and banks of a region, on every PC
std::vector<uint64_t> region_lines(const Env& env, int region, const std::vector<int>& rows,
                                   const std::vector<int>& banks, int first_col = 0, int cols = 16) {
  std::vector<uint64_t> lines;
  for (int pc = 0; pc < kPcs; pc++)
    for (int row : rows)
      for (int bank : banks)
        for (int col = first_col; col < first_col + cols; col++)
          lines.push_back(line_at(env, pc, bank, 16 * region + row, col));
  return lines;
}

std::vector<int> all_groups(int ba) {
  std::vector<int> banks;
  for (int g = 0; g < 16; g++) banks.push_back(4 * g + ba);
  return banks;
}

// Lines whose check columns fall in one cache set
std::vector<uint64_t> set_lines(Env& env, int pc, const Region& region, int set, size_t count,
                                const std::set<uint32_t>& avoid) {
  std::vector<uint64_t> lines;
  Rng& rng = env.rng();
  for (int tries = 0; tries < 200000 && lines.size() < count; tries++) {
    DramAddr d;
    d.pc = pc;
    d.bank = int(rng.range(0, 63));
    d.row = 16 * region.region + int(rng.range(0, 15));
    d.col = int(rng.range(0, 15));
    const uint32_t ccol = env.pc(pc).ccol_of(d.key());
    if (cache_set(ccol) != set || avoid.count(ccol)) continue;
    const uint64_t line = env.map().encode(d);
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }
  return lines;
}

// Wait until the idle PCs have written back every dirty check column
void settle(Env& env) {
  env.drain();
  env.wait_ccol_clean("idle writeback of every dirty check column");
}

// Evict a check column by writes to its set
// The writes go on until the stack has seen the column written back since the count `since`, and four more then
// take the set's ways again. An early writeback may already have cleaned the column, which is why the caller can
// give the count from before its own write of the line.
bool evict(Env& env, int pc, uint32_t ccol, const Region& victim_region, std::set<uint32_t>& used,
           int64_t since = -1) {
  StackModel& stack = env.pc(pc);
  const int64_t before = since >= 0 ? since : stack.writes_to(ccol);
  used.insert(ccol);
  std::vector<uint64_t> lines = set_lines(env, pc, victim_region, cache_set(ccol), 24, used);
  for (uint64_t l : lines) used.insert(stack.ccol_of(dram_of(env, l).key()));
  size_t k = 0;
  for (; k + 4 < lines.size() && stack.writes_to(ccol) == before; k++) {
    write_line(env, int(k % kPorts), 9, lines[k], Strobe::kFull);
    env.run(6);
  }
  env.drain();

  // Writes wait in the queue for a write turn, writebacks included
  for (int n = 0; n < 8000 && stack.writes_to(ccol) == before; n++) env.step();
  env.run(64);
  const bool seen = stack.writes_to(ccol) > before;
  for (size_t n = 0; n < 4 && k + n < lines.size(); n++)
    write_line(env, int(n % kPorts), 9, lines[k + n], Strobe::kFull);
  env.drain();
  env.run(64);
  return seen;
}

// Check-column traffic of each PC
void expect_cache_use(Env& env) {
  for (int pc = 0; pc < kPcs; pc++) {
    const StackModel& s = env.pc(pc);
    std::printf("stats: PC %d: %lld reads of degraded lines, %lld check-column reads (%lld fills failed twice), "
                "%lld check-column writes\n",
                pc, (long long)s.degraded_reads(), (long long)s.ccol_reads(), (long long)s.ccol_failed_fills(),
                (long long)s.ccol_writes());
    if (s.degraded_reads() > 0 && s.ccol_reads() == 0)
      TB_FAIL("PC %d read %lld lines of degraded regions and never read a check column", pc,
              (long long)s.degraded_reads());
  }
}

// Random traffic inside windows
struct Window {
  uint64_t base;
  uint64_t size;
};

TxnPtr window_txn(Env& env, Rng& rng, int port, const std::vector<Window>& windows, double write_fraction) {
  const Window& w = windows[rng.range(0, int64_t(windows.size()) - 1)];
  const bool write = rng.chance(write_fraction);
  const int id = int(rng.range(0, 5));
  const int64_t kind = rng.range(0, 99);
  int burst = kind < 8 ? kFixed : kind < 18 ? kWrap : kIncr;
  const int size = rng.chance(0.2) ? int(rng.range(0, 5)) : 6;
  const uint64_t bytes = uint64_t{1} << size;
  int len = burst == kWrap ? int((1 << rng.range(1, 4)) - 1) : int(rng.range(0, 3));
  uint64_t addr = w.base + (rng.next() % (w.size / 64)) * 64;
  addr += rng.range(0, 63) & ~int64_t(bytes - 1);

  // Halve a wrap until its block lies inside the window
  auto wrap_inside = [&] {
    const uint64_t span = bytes * uint64_t(len + 1);
    const uint64_t start = addr & ~(span - 1);
    return start >= w.base && start + span <= w.base + w.size;
  };
  if (burst == kWrap) {
    while (len > 0 && !wrap_inside()) len /= 2;
    if (len == 0) burst = kIncr;
  }
  if (burst == kIncr) {
    const int room = int((4096 - (addr & 4095)) / bytes);
    const int inside = int((w.base + w.size - addr) / bytes);
    len = std::max(0, std::min({len, room - 1, inside - 1}));
  }
  if (write) return make_write(env.map(), rng, port, id, addr, len, size, burst, Strobe::kMixed);
  return make_read(env.map(), port, id, addr, len, size, burst);
}

// One window per run of consecutive lines
std::vector<Window> line_windows(std::vector<uint64_t> lines) {
  std::sort(lines.begin(), lines.end());
  lines.erase(std::unique(lines.begin(), lines.end()), lines.end());
  std::vector<Window> windows;
  for (uint64_t line : lines) {
    if (!windows.empty() && windows.back().base + windows.back().size == line) windows.back().size += 64;
    else windows.push_back(Window{line, 64});
  }
  return windows;
}

void attach_windows(Env& env, const std::vector<Window>& windows, int64_t count, double write_fraction) {
  for (int p = 0; p < kPorts; p++) {
    auto left = std::make_shared<int64_t>(count);
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, windows, left, rng, write_fraction](AxiMaster& m) {
      while (*left > 0 && m.queued() < 6) {
        m.submit(window_txn(env, *rng, m.port(), windows, write_fraction));
        --*left;
      }
    };
  }
}

void backpressure(Env& env) {
  for (int p = 0; p < kPorts; p++) {
    MasterCfg& c = env.port(p).cfg;
    c.rready = p % 2 ? 0.3 : 0.6;
    c.bready = p % 2 ? 0.5 : 0.3;
    c.wvalid = 0.8;
    c.w_ahead = 2;
    c.aw_delay = 6;
    c.addr_gap = 2;
  }
}

void readback(Env& env, const std::vector<uint64_t>& lines) {
  std::printf("progress: cycle %lld: reading back %zu lines\n", (long long)env.cycle(), lines.size());
  for (size_t k = 0; k < lines.size(); k++) read_line(env, int(k % kPorts), 200, lines[k]);
  run_traffic(env, 40 * int64_t(lines.size()) + 20000);
}

// Place single stuck bits
void single_stuck_bits(Env& env, const std::vector<uint64_t>& lines, double share) {
  int placed = 0;
  for (uint64_t line : lines) {
    if (!env.rng().chance(share)) continue;
    const DramAddr d = dram_of(env, line);
    const int bit = int(env.rng().range(0, 511));
    env.pc(d.pc).add_stuck(d.key(), bit, !env.pc(d.pc).peek(d.key()).data.bit(bit));
    placed++;
  }
  std::printf("progress: one stuck bit in %d lines\n", placed);
}

// Random traffic over every profile
// With spans, each region's window runs from its lowest line over as many lines as it wrote, which reaches lines
// that were never written under a column-low map.
void random_every_profile(Env& env, bool spans) {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  degraded.every_profile(100);

  std::vector<uint64_t> lines;
  std::vector<Window> windows;
  for (const Region& r : degraded.regions()) {
    const int row = int(env.rng().range(0, 15));
    const std::vector<uint64_t> own =
        region_lines(env, r.region, {row}, all_groups(int(env.rng().range(0, 3))), 8 * int(env.rng().range(0, 1)), 8);
    lines.insert(lines.end(), own.begin(), own.end());
    if (spans) windows.push_back(Window{*std::min_element(own.begin(), own.end()), uint64_t(own.size()) * 64});
  }
  if (!spans) windows = line_windows(lines);
  std::printf("progress: %zu lines in %zu windows\n", lines.size(), windows.size());
  prime(env, lines);
  single_stuck_bits(env, lines, 0.05);

  progress(env, "random traffic");
  backpressure(env);
  attach_windows(env, windows, 2000, 0.5);
  run_traffic(env, 1500000);
  detach_all(env);
  readback(env, lines);
  expect_cache_use(env);
}

TB_TEST(ecc_random, kReducedOnly, 2000000,
        "random traffic with partial writes and backpressure on regions of profiles 0 to 7 and classes 0 to 3, with "
        "single stuck bits, then every line read back") {
  random_every_profile(env, false);
}

TB_TEST(ecc_random_spans, kReducedOnly, 2000000,
        "ecc_random with one window per region from its lowest line over as many lines as it wrote, so that lines "
        "never written, poisoned merges of them included, meet the written ones in their check columns") {
  random_every_profile(env, true);
}

// Fill behind a full queue
TB_TEST(ecc_fill_full_queue, kReducedOnly, 1000000,
        "row-conflict reads fill the queue of PC 0 while reads of degraded lines whose check columns are not cached "
        "arrive, so their fills must use the reserved entries") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  degraded.every_profile(200);
  const Region& plain = degraded.regions()[0];
  const Region& deep = degraded.regions()[7];
  const Region& narrow = degraded.regions()[1];

  // Pick conflicting and degraded lines
  std::vector<uint64_t> conflict;
  for (int col = 0; col < 16; col++)
    for (int row : {2, 9}) conflict.push_back(line_at(env, 0, 5, 16 * plain.region + row, col));
  std::vector<uint64_t> lines = region_lines(env, deep.region, {4}, all_groups(1), 0, 8);
  const std::vector<uint64_t> more = region_lines(env, narrow.region, {11}, all_groups(2), 8, 8);
  lines.insert(lines.end(), more.begin(), more.end());
  std::vector<uint64_t> all = lines;
  all.insert(all.end(), conflict.begin(), conflict.end());
  prime(env, all);

  for (int round = 0; round < 4; round++) {
    std::printf("progress: cycle %lld: round %d, 128 conflicting reads then 32 degraded reads\n",
                (long long)env.cycle(), round);
    for (int k = 0; k < 128; k++) read_line(env, k % kPorts, k % 8, conflict[size_t(k) % conflict.size()]);
    env.run(40);
    for (int k = 0; k < 32; k++) {
      const uint64_t line = lines[size_t(env.rng().range(0, int64_t(lines.size()) - 1))];
      if (dram_of(env, line).pc == 0) read_line(env, k % kPorts, 8 + k % 4, line);
    }
    run_traffic(env, 200000);
  }
  expect_cache_use(env);
}

// Setup of the directed tests
struct Directed {
  Region* narrow = nullptr;
  Region* wide = nullptr;
  Region* victims = nullptr;
  std::set<uint32_t> used;
};

Directed directed_setup(Env& env, Degraded& degraded) {
  Directed d;
  Rng& rng = env.rng();
  degraded.install(1, random_mask(rng, int(rng.range(8, 32))));
  degraded.install(2, random_mask(rng, int(rng.range(65, 95))));
  d.narrow = &degraded.assign(300, 1);
  d.wide = &degraded.assign(301, 2);
  d.victims = &degraded.assign(302, 7);
  env.run(16);
  std::vector<uint64_t> lines = region_lines(env, d.narrow->region, {6}, {0, 9, 22, 51});
  const std::vector<uint64_t> wide = region_lines(env, d.wide->region, {6}, {3, 30});
  lines.insert(lines.end(), wide.begin(), wide.end());
  prime(env, lines);
  return d;
}

// Pick a class-1 line on PC 0
uint64_t pick_narrow(Env& env, const Directed& d, int n, uint32_t& ccol) {
  const int banks[4] = {0, 9, 22, 51};
  const int col = 4 * ((n / 4) % 4) + (n / 16) % 4;
  const uint64_t line = line_at(env, 0, banks[n % 4], 16 * d.narrow->region + 6, col);
  ccol = env.pc(0).ccol_of(dram_of(env, line).key());
  return line;
}

TxnPtr expect_okay(Env& env, int port, int id, uint64_t line) {
  TxnPtr r = read_line(env, port, id, line);
  r->expect_resp = {kOkay};
  return r;
}

// Reclaim sweep
TB_TEST(ecc_writeback_reclaim, kReducedOnly, 2000000,
        "a line is written, its check column evicted dirty, and reads and partial writes of the line follow the "
        "eviction at 0 to 42 cycles, so lookups hit the line while its writeback is queued") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  int seen = 0;
  for (int delay = 0; delay < 48; delay += 6) {
    uint32_t ccol;
    const uint64_t line = pick_narrow(env, d, delay / 6, ccol);
    write_line(env, 0, 1, line, Strobe::kFull);
    env.drain();
    std::vector<uint64_t> evictors = set_lines(env, 0, *d.victims, cache_set(ccol), 12, d.used);
    for (uint64_t e : evictors) d.used.insert(env.pc(0).ccol_of(dram_of(env, e).key()));
    for (size_t k = 0; k < evictors.size(); k++) {
      write_line(env, int(k % kPorts), 9, evictors[k], Strobe::kFull);
      if (k == 6) {
        env.run(delay);
        if (delay % 2) write_line(env, 1 % kPorts, 2, line, Strobe::kPartial);
        expect_okay(env, 0, 3, line);
      }
    }
    env.drain();
    seen += env.pc(0).writes_to(ccol) > 0;
    expect_okay(env, 1 % kPorts, 4, line);
    env.drain();
  }
  std::printf("ecc_writeback_reclaim: %d of 8 check columns were written back\n", seen);
  check(seen > 0, "no check column was written back, so no lookup could reclaim one");
  expect_cache_use(env);
}

// Poisoned check column
TB_TEST(ecc_poisoned_column, kReducedOnly, 1000000,
        "a check column stored poisoned: its lines read SLVERR, full-line writes make them readable, a partial write "
        "over a poisoned slot stores the line poisoned, and after a writeback and refill only that line fails") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  uint32_t ccol;
  pick_narrow(env, d, 5, ccol);
  StackModel& stack = env.pc(0);
  const std::vector<uint32_t> keys = stack.ccol_lines(ccol);
  std::vector<uint64_t> lines;
  for (uint32_t key : keys) lines.push_back(env.map().encode(DramAddr::from_key(0, key)));
  check(keys.size() == 4, "a class-1 check column does not hold four lines");

  progress(env, "evicting the column and storing it poisoned");
  const int64_t base = stack.writes_to(ccol);
  write_line(env, 0, 1, lines[0], Strobe::kFull);
  env.drain();
  check(evict(env, 0, ccol, *d.victims, d.used, base), "the check column was not written back after the write");
  ols::Word256 payload;
  const Column stored = stack.peek(ccol);
  for (int k = 0; k < 4; k++) payload.w[k] = stored.data.w[k];
  const ols::Stored poisoned = ols::encode_ccol(payload, true);
  Column bad;
  for (int k = 0; k < 8; k++) bad.data.w[k] = poisoned.data.w[k];
  bad.sb = poisoned.sideband.w[0];
  stack.poke(ccol, bad);

  progress(env, "reads of the lines of the poisoned column");
  const int64_t fills = stack.ccol_failed_fills();
  for (size_t k = 0; k < lines.size(); k++) read_line(env, int(k % kPorts), 2, lines[k])->expect_resp = {kSlvErr};
  env.drain();
  check(stack.ccol_failed_fills() > fills, "the poisoned check column was not filled, or its fill did not fail twice");

  progress(env, "full-line writes of two lines, a partial write of the third");
  const int64_t rewritten = stack.writes_to(ccol);
  write_line(env, 0, 3, lines[0], Strobe::kFull);
  write_line(env, 1 % kPorts, 3, lines[1], Strobe::kFull);
  write_line(env, 0, 4, lines[2], Strobe::kPartial);
  env.drain();
  expect_okay(env, 0, 5, lines[0]);
  expect_okay(env, 1 % kPorts, 5, lines[1]);
  read_line(env, 0, 6, lines[2])->expect_resp = {kSlvErr};
  read_line(env, 0, 6, lines[3])->expect_resp = {kSlvErr};
  env.drain();

  progress(env, "writeback and refill");
  check(evict(env, 0, ccol, *d.victims, d.used, rewritten), "the check column was not written back the second time");
  check(!stack.poisoned(ccol), "the writeback stored the check column poisoned");
  expect_okay(env, 0, 7, lines[0]);
  expect_okay(env, 1 % kPorts, 7, lines[1]);
  read_line(env, 0, 8, lines[2])->expect_resp = {kSlvErr};
  env.drain();

  progress(env, "every line rewritten and read back");
  for (size_t k = 0; k < lines.size(); k++) write_line(env, int(k % kPorts), 10, lines[k], Strobe::kFull);
  env.drain();
  for (size_t k = 0; k < lines.size(); k++) expect_okay(env, int(k % kPorts), 11, lines[k]);
  env.drain();
  expect_cache_use(env);
}

// PHY reads of every PC that the codec miscorrected
int64_t miscorrected_reads(Env& env) {
  int64_t count = 0;
  for (int pc = 0; pc < kPcs; pc++) count += env.pc(pc).miscorrected_reads();
  return count;
}

// Fail on reads that the codec miscorrected since a count, because no step of the caller injects errors
void expect_no_miscorrection(Env& env, int64_t since, const char* what) {
  const int64_t count = miscorrected_reads(env) - since;
  std::printf("progress: cycle %lld: %lld PHY reads miscorrected by the codec (%s)\n", (long long)env.cycle(),
              (long long)count, what);
  std::fflush(stdout);
  if (count > 0) TB_FAIL("%s: the codec miscorrected %lld PHY reads", what, (long long)count);
  else Report::get().pass_check();
}


// Read lines expecting OKAY and keep the data that they return; the reference model checks the data
std::map<uint64_t, Line> read_kept(Env& env, const std::vector<uint64_t>& lines) {
  std::printf("progress: cycle %lld: reading %zu lines under profile 0\n", (long long)env.cycle(), lines.size());
  std::fflush(stdout);
  std::vector<TxnPtr> reads;
  for (size_t k = 0; k < lines.size(); k++) {
    TxnPtr t = read_line(env, int(k % kPorts), int(k % 4), lines[k]);
    t->expect_resp = {kOkay};
    reads.push_back(t);
  }
  env.drain();
  std::map<uint64_t, Line> kept;
  for (const TxnPtr& t : reads)
    if (t->rdata_seen.size() == 1 && t->resp_seen.size() == 1 && t->resp_seen[0] == kOkay)
      kept[t->addr] = t->rdata_seen[0];
  check(kept.size() == lines.size(), "a line did not return its data under profile 0");
  return kept;
}

// Write lines whole with the data of a map
void write_kept(Env& env, const std::map<uint64_t, Line>& kept) {
  std::printf("progress: cycle %lld: writing %zu lines back\n", (long long)env.cycle(), kept.size());
  std::fflush(stdout);
  int k = 0;
  for (const auto& [line, value] : kept) {
    TxnPtr t = make_write(env.map(), env.rng(), k % kPorts, k % 4, line, 0, 6, kIncr, Strobe::kFull);
    t->wdata[0] = value;
    t->expect_resp = {kOkay};
    env.port(k % kPorts).submit(t);
    k++;
  }
  env.drain();
}

// Reset on degraded regions
// With spans, each region's window runs from its lowest line over as many lines as it wrote, as in
// ecc_random_spans.
void reset_every_profile(Env& env, bool spans) {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  degraded.every_profile(400);
  std::vector<uint64_t> lines;
  std::vector<Window> windows;
  for (const Region& r : degraded.regions()) {
    const std::vector<uint64_t> own = region_lines(env, r.region, {3}, all_groups(0), 0, 8);
    lines.insert(lines.end(), own.begin(), own.end());
    if (spans) windows.push_back(Window{*std::min_element(own.begin(), own.end()), uint64_t(own.size()) * 64});
  }
  if (!spans) windows = line_windows(lines);
  std::printf("progress: %zu lines in %zu windows\n", lines.size(), windows.size());
  prime(env, lines);
  for (int round = 0; round < 2; round++) {
    std::printf("progress: cycle %lld: traffic, then reset %d\n", (long long)env.cycle(), round + 1);
    std::fflush(stdout);
    int64_t since = miscorrected_reads(env);
    attach_windows(env, windows, 100000, 0.5);
    env.run(3000 + env.rng().range(0, 2000));
    detach_all(env);
    expect_no_miscorrection(env, since,
                            round == 0 ? "traffic before the first reset" : "traffic before the second reset");
    env.apply_reset(8);
    env.wait([&env] { return !env.logic_in_reset(); }, 16, "reset release");
    env.wait([&env] { return env.init_done(); }, 4000, "init sequence of every PC");

    // Read the lines under profile 0, because the reset clears the region table and the carve-out
    env.apply_map(env.map_cfg);
    for (const Region& r : degraded.regions())
      for (int pc = 0; pc < kPcs; pc++) env.pc(pc).set_region(r.region, ols::profile0_mask(), 0);
    since = miscorrected_reads(env);
    const std::map<uint64_t, Line> kept = read_kept(env, lines);

    // Give the profiles again and zero fill each degraded region and its slot before any of its lines is read
    // The reset lost the slot writes that the cache held, so the inline check bits no longer match the data.
    Degraded again(env);
    for (int p = 1; p < 7; p++) again.install(p, degraded.mask(p));
    for (const Region& r : degraded.regions()) again.assign(r.region, r.profile);
    env.run(16);
    for (const Region& r : again.regions())
      if (r.slot_class > 0) zero_fill(env, r.region);

    // Write the lines back and read them under their profiles
    write_kept(env, kept);
    readback(env, lines);
    expect_no_miscorrection(env, since, "reads after the reset");
  }
  expect_cache_use(env);
}

TB_TEST(ecc_reset_degraded, kReducedOnly, 3000000,
        "two resets in mid-traffic on regions of every profile; after each the lines are read under profile 0, the "
        "region table is written again, every degraded region and its slot is zero filled and the lines are "
        "written back; every line's contents and response are checked against the stack and the codec, and no "
        "read may be miscorrected") {
  reset_every_profile(env, false);
}

TB_TEST(ecc_reset_degraded_spans, kReducedOnly, 3000000,
        "ecc_reset_degraded with one window per region from its lowest line over as many lines as it wrote, so that "
        "the traffic before each reset also reaches lines never written") {
  reset_every_profile(env, true);
}

// Draw erasures that a mask passes
std::vector<int> draw_erasures(Rng& rng, const ols::Rows128& mask, int most) {
  for (int tries = 0; tries < 40; tries++) {
    const int count = int(rng.range(1, most));
    std::set<int> chosen;
    while (int(chosen.size()) < count) {
      const int pos = rng.chance(0.15) ? 256 + int(rng.range(0, 31)) : int(rng.range(0, 255));
      chosen.insert(pos);
    }
    lk::ErasureRecord rec{0, count, {0, 0, 0, 0}};
    int k = 0;
    for (int pos : chosen) rec.pos[size_t(k++)] = uint16_t(pos);
    if (lk::word_passes(rec, to_select_mask(mask), kErasureMargin)) return {chosen.begin(), chosen.end()};
  }
  return {};
}

// Column bit of a word position
int column_bit(int word, int pos) { return pos < 256 ? 256 * word + pos : 512 + 32 * word + (pos - 256); }

// Reads against the codec
void codec_reads(Env& env, int64_t total) {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  degraded.every_profile(500);
  Rng& rng = env.rng();

  // Place erasures
  struct Target {
    uint64_t line;
    DramAddr d;
    int profile;
    std::vector<int> erasures;  // column bits
    bool busy = false;
  };
  std::vector<Target> targets;
  std::vector<uint64_t> lines;
  for (const Region& r : degraded.regions()) {
    const std::vector<uint64_t> own = region_lines(env, r.region, {int(rng.range(0, 15))}, {3, 17, 40, 62}, 0, 8);
    for (uint64_t line : own) targets.push_back(Target{line, dram_of(env, line), r.profile, {}});
    lines.insert(lines.end(), own.begin(), own.end());
  }
  prime(env, lines);
  int erased_words = 0;
  for (Target& t : targets) {
    const ols::Rows128& mask = degraded.mask(t.profile);
    const Column stored = env.pc(t.d.pc).peek(t.d.key());
    for (int w = 0; w < 2; w++) {
      if (!rng.chance(0.6)) continue;
      const std::vector<int> positions = draw_erasures(rng, mask, 4 - kErasureMargin);
      for (int pos : positions) {
        const int bit = column_bit(w, pos);
        const bool value = bit < 512 ? stored.data.bit(bit) : ((stored.sb >> (bit - 512)) & 1);
        env.pc(t.d.pc).add_stuck(t.d.key(), bit, !value);
        t.erasures.push_back(bit);
      }
      erased_words += !positions.empty();
    }
  }
  std::printf("progress: %d of %zu words hold stuck bits that their profile passes with e = %d\n", erased_words,
              2 * targets.size(), kErasureMargin);

  struct Pending {
    TxnPtr txn;
    size_t target;
    bool read;
    bool within;
  };
  struct Tally {
    int64_t reads = 0, exact = 0, corrected_words = 0, flagged_words = 0, slverr = 0, mismatches = 0;
  };
  std::deque<Pending> pending;
  int64_t issued = 0, within = 0, beyond = 0, okay = 0, slverr = 0, rewrites = 0, compared = 0;
  std::map<int, Tally> per_profile;
  const int64_t start = env.cycle();
  int64_t next_report = 10000;

  // Print the figures of each profile
  auto print_tallies = [&](const char* label) {
    std::printf("%s: profile class   reads   exact  corrected words  flagged words  slverr  mismatches\n", label);
    for (const auto& [profile, tally] : per_profile)
      std::printf("%s: %7d %5d %7lld %7lld %16lld %14lld %7lld %11lld\n", label, profile,
                  ols::slot_class(degraded.mask(profile)), (long long)tally.reads, (long long)tally.exact,
                  (long long)tally.corrected_words, (long long)tally.flagged_words, (long long)tally.slverr,
                  (long long)tally.mismatches);
    std::fflush(stdout);
  };

  // Compare one read with the codec
  auto finish = [&](const Pending& p) {
    Target& t = targets[p.target];
    t.busy = false;
    if (!p.read) return;
    Tally& tally = per_profile[t.profile];
    const int resp = p.txn->resp_seen.empty() ? -1 : p.txn->resp_seen[0];
    okay += resp == kOkay;
    slverr += resp == kSlvErr;
    tally.slverr += resp == kSlvErr;

    // Gather the PHY reads of this request
    // A read answered from the write-data store has no PHY read of its own.
    const auto* log = env.pc(t.d.pc).read_log(t.d.key());
    const ReadRecord* last = nullptr;
    int phy_reads = 0, flagged_reads = 0;
    if (log)
      for (const ReadRecord& r : *log)
        if (r.cycle > p.txn->addr_cycle && r.cycle + kPhyRl < p.txn->done_cycle) {
          last = &r;
          phy_reads++;
          flagged_reads += r.ue || r.unknown;
          tally.corrected_words += r.corrected_words;
          tally.flagged_words += r.flagged_words;
        }

    // Check the response against the codec's flags
    if (resp == kOkay && phy_reads > 0 && flagged_reads == phy_reads) {
      tally.mismatches++;
      TB_FAIL("read of PC %d bank %d row %d column %d (profile %d) returned OKAY, and the codec flagged all %d of "
              "its PHY reads",
              t.d.pc, t.d.bank, t.d.row, t.d.col, t.profile, phy_reads);
    }
    if (resp == kSlvErr && flagged_reads < 2) {
      tally.mismatches++;
      TB_FAIL("read of PC %d bank %d row %d column %d (profile %d) returned SLVERR after %d flagged PHY reads", t.d.pc,
              t.d.bank, t.d.row, t.d.col, t.profile, flagged_reads);
    }
    if (resp != kOkay || p.txn->rdata_seen.empty()) return;
    if (!last) {
      tally.exact++;
      return;
    }
    if (last->unknown) return;

    // Compare the data word for word
    compared++;
    if (p.txn->rdata_seen[0] != last->decoded) {
      tally.mismatches++;
      TB_FAIL("read of PC %d bank %d row %d column %d (profile %d) returned %s, the codec decodes %s", t.d.pc,
              t.d.bank, t.d.row, t.d.col, t.profile, p.txn->rdata_seen[0].hex().c_str(), last->decoded.hex().c_str());
    } else if (!last->miscorrected) {
      tally.exact++;
    } else if (p.within) {
      tally.mismatches++;
      TB_FAIL("read of PC %d bank %d row %d column %d (profile %d) holds erasures and at most %d random bits, and the "
              "codec miscorrects it",
              t.d.pc, t.d.bank, t.d.row, t.d.col, t.profile, kErasureMargin);
    }
  };

  while (issued < total || !pending.empty()) {
    while (!pending.empty() && pending.front().txn->done_cycle != kNever) {
      finish(pending.front());
      pending.pop_front();
    }
    if (issued < total && pending.size() < 96) {
      Target& t = targets[size_t(rng.range(0, int64_t(targets.size()) - 1))];
      const size_t index = size_t(&t - targets.data());
      if (!t.busy) {
        const int port = int(rng.range(0, kPorts - 1));
        if (rng.chance(0.02)) {
          // Rewrite the line now and then, so that miscorrected lines become known again
          t.busy = true;
          TxnPtr w = write_line(env, port, 20, t.line, Strobe::kFull);
          pending.push_back(Pending{w, index, false, false});
          rewrites++;
        } else {
          const bool in = rng.chance(0.6);
          const int random_bits = in ? int(rng.range(0, kErasureMargin)) : int(rng.range(kErasureMargin + 1, 6));
          std::vector<int> bits;
          const int word = int(rng.range(0, 1));
          while (int(bits.size()) < random_bits) {
            const int bit = column_bit(word, int(rng.range(0, 287)));
            if (std::find(t.erasures.begin(), t.erasures.end(), bit) == t.erasures.end() &&
                std::find(bits.begin(), bits.end(), bit) == bits.end())
              bits.push_back(bit);
          }
          // A transient left by a read that was not repeated must not reach this one
          env.pc(t.d.pc).clear_transient(t.d.key());
          if (!bits.empty()) env.pc(t.d.pc).add_transient(t.d.key(), bits, in ? 1 : int(rng.range(1, 2)));
          t.busy = true;
          TxnPtr r = read_line(env, port, int(rng.range(0, 7)), t.line);
          if (in) r->expect_resp = {kOkay};
          pending.push_back(Pending{r, index, true, in});
          issued++;
          within += in;
          beyond += !in;
          per_profile[t.profile].reads++;
        }
      }
    }
    env.step();
    if (issued >= next_report) {
      std::printf("progress: cycle %lld: %lld reads issued, %lld OKAY, %lld SLVERR, %lld compared with the codec\n",
                  (long long)env.cycle(), (long long)issued, (long long)okay, (long long)slverr, (long long)compared);
      print_tallies("progress");
      next_report += 10000;
    }
    if (env.cycle() - start > 400 * total + 200000) {
      TB_FAIL("the reads did not finish within %lld cycles", (long long)(400 * total + 200000));
      break;
    }
  }
  env.drain();

  int64_t miscorrected = 0;
  for (int pc = 0; pc < kPcs; pc++) miscorrected += env.pc(pc).miscorrected_reads();
  std::printf("codec reads: %lld reads in %lld cycles, %lld with erasures and at most %d random bits (must read "
              "back exactly), %lld with more\n",
              (long long)issued, (long long)(env.cycle() - start), (long long)within, kErasureMargin,
              (long long)beyond);
  std::printf("codec reads: %lld OKAY, %lld SLVERR, %lld OKAY reads compared word for word with the codec, %lld "
              "PHY reads miscorrected by the codec, %lld rewrites\n",
              (long long)okay, (long long)slverr, (long long)compared, (long long)miscorrected, (long long)rewrites);
  print_tallies("codec reads");
  check(compared > 0, "no read was compared with the codec");
  expect_cache_use(env);
}

TB_TEST(ecc_codec_reads, kReducedOnly, 3000000,
        "10,000 reads with stuck bits and random bits over every profile, each compared with the C++ codec") {
  codec_reads(env, 10000);
}

TB_TEST(ecc_million, kReducedOnly, 0,
        "one million reads with stuck bits and random bits over every profile, each compared with the C++ codec") {
  codec_reads(env, 1000000);
}

// One of the eight parts that make tb-million-parts runs side by side, each with its own seed and so its own
// masks, lines and errors
TB_TEST(ecc_million_part, kReducedOnly, 0,
        "125,000 reads of the ecc_million kind; seeds 1 to 8 together make the million") {
  codec_reads(env, 125000);
}

// Degraded-region bandwidth
TB_TEST(ecc_bandwidth, kReducedOnly, 3000000,
        "streaming and random reads on a profile-0, a class-1, a class-2 and a class-3 region, with the column-slot "
        "use and the check-column reads of each") {
  constexpr int kWarmUp = 2000;
  constexpr int kWindow = 10000;
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Rng& rng = env.rng();
  degraded.install(1, random_mask(rng, 24));
  degraded.install(2, random_mask(rng, 56));
  degraded.install(3, random_mask(rng, 88));
  for (int p = 0; p < 4; p++) degraded.assign(600 + p, p);
  env.run(16);

  std::vector<std::vector<uint64_t>> windows;
  std::vector<uint64_t> all;
  for (const Region& r : degraded.regions()) {
    std::vector<uint64_t> own = region_lines(env, r.region, {1}, all_groups(0));
    std::sort(own.begin(), own.end());
    all.insert(all.end(), own.begin(), own.end());
    windows.push_back(own);
  }
  prime(env, all);
  for (int p = 0; p < kPorts; p++) env.port(p).cfg = MasterCfg{};

  std::printf("bandwidth: %d cycles after a warm-up of %d, 64 reads outstanding per port\n", kWindow, kWarmUp);
  std::printf("bandwidth: profile class pattern  slot use min  mean  check-column reads per 1,000 cycles\n");
  for (size_t w = 0; w < windows.size(); w++) {
    for (int pattern = 0; pattern < 2; pattern++) {
      const std::vector<uint64_t>& own = windows[w];
      for (int p = 0; p < kPorts; p++) {
        auto next = std::make_shared<size_t>(size_t(p) * own.size() / kPorts);
        auto draw = std::make_shared<Rng>(rng.next());
        env.port(p).generator = [&env, &own, next, draw, pattern](AxiMaster& m) {
          while (m.queued() < 8 && m.reads_outstanding() + int(m.queued()) < 64) {
            const size_t k = pattern == 0 ? (*next)++ % own.size() : size_t(draw->range(0, int64_t(own.size()) - 1));
            m.submit(make_read(env.map(), m.port(), int(k % 8), own[k], 0, 6, kIncr));
          }
        };
      }
      env.run(kWarmUp);
      int64_t ccol_before = 0;
      for (int pc = 0; pc < kPcs; pc++) ccol_before += env.pc(pc).ccol_reads();
      env.start_windows();
      env.run(kWindow);
      const std::vector<double> use = env.slot_use();
      int64_t ccol_after = 0;
      for (int pc = 0; pc < kPcs; pc++) ccol_after += env.pc(pc).ccol_reads();
      detach_all(env);
      env.drain();
      double low = 1, mean = 0;
      for (double u : use) {
        low = std::min(low, u);
        mean += u / double(use.size());
      }
      const Region& r = degraded.regions()[w];
      std::printf("bandwidth: %7d %5d %-9s %11.1f%% %5.1f%% %6.1f\n", r.profile, r.slot_class,
                  pattern == 0 ? "streaming" : "random", 100 * low, 100 * mean,
                  1000.0 * double(ccol_after - ccol_before) / kWindow);
      std::fflush(stdout);
    }
  }
  expect_cache_use(env);
}

// Draw an uncorrectable check-column error
std::vector<int> ccol_ue_bits(Env& env, int pc, uint32_t ccol) {
  const Column stored = env.pc(pc).peek(ccol);
  for (int count = 6; count < 40; count++) {
    std::vector<int> bits;
    Column read = stored;
    while (int(bits.size()) < count) {
      const int pick = int(env.rng().range(0, 383));
      const int bit = pick < 352 ? pick : 512 + (pick - 352);
      if (std::find(bits.begin(), bits.end(), bit) != bits.end()) continue;
      bits.push_back(bit);
      if (bit < 512) read.data.flip(bit);
      else read.sb ^= uint64_t{1} << (bit - 512);
    }
    ols::Stored column;
    for (int k = 0; k < 8; k++) column.data.w[k] = read.data.w[k];
    column.sideband.w[0] = read.sb;
    if (ols::decode_ccol(column).status[0].ue) return bits;
  }
  TB_FAIL("no error pattern found that the full code flags on the check column");
  return {};
}

// Smallest fill-to-read spacing
int64_t fill_spacing(Env& env, uint32_t line_key, uint32_t ccol, int64_t after) {
  const auto* data = env.pc(0).read_log(line_key);
  const auto* fills = env.pc(0).read_log(ccol);
  if (!data || !fills) return -1;
  int64_t spacing = -1;
  for (const ReadRecord& r : *data) {
    if (r.cycle < after) continue;
    int64_t last = kNever;
    for (const ReadRecord& f : *fills)
      if (f.cycle <= r.cycle) last = f.cycle;
    if (last != kNever && last >= after) spacing = spacing < 0 ? r.cycle - last : std::min(spacing, r.cycle - last);
  }
  return spacing;
}

// Scenario 1: a transient error on a fill is repeated, not held as poison
TB_TEST(order_fill_transient, kReducedOnly, 1000000,
        "a read of L misses its check column C, and the fill's first read of C is uncorrectable; the fill is "
        "repeated and L returns its data with OKAY") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  for (int n = 0; n < 4; n++) {
    uint32_t ccol;
    const uint64_t line = pick_narrow(env, d, 3 * n + 1, ccol);
    const int64_t base = env.pc(0).writes_to(ccol);
    write_line(env, 1 % kPorts, 1, line, Strobe::kFull);
    env.drain();
    check(evict(env, 0, ccol, *d.victims, d.used, base), "C was not written back after the write of L");
    const int64_t start = env.cycle();
    env.pc(0).add_transient(ccol, ccol_ue_bits(env, 0, ccol), 1);
    expect_okay(env, 1 % kPorts, 2, line);
    env.drain();
    const auto* fills = env.pc(0).read_log(ccol);
    int reads = 0, failed = 0;
    for (const ReadRecord& r : *fills)
      if (r.cycle >= start) {
        reads++;
        failed += r.ue;
      }
    std::printf("order_fill_transient: line %d: %d reads of C after the read of L, %d uncorrectable\n", n, reads,
                failed);
    check(reads == 2 && failed == 1, "the fill of C was not read exactly twice with one uncorrectable read");
  }
  expect_cache_use(env);
}

// Scenario 2: a read reclaims C while its writeback is queued
TB_TEST(order_reclaim_writeback, kReducedOnly, 2000000,
        "L is written so C is dirty, writes to C's set evict it, and a read of L follows at 0 to 14 cycles; L "
        "returns its data with OKAY, also after a later forced eviction of C") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  int written_back = 0;
  for (int delay = 0; delay < 16; delay += 2) {
    uint32_t ccol;
    const uint64_t line = pick_narrow(env, d, delay + 20, ccol);
    write_line(env, 1 % kPorts, 1, line, Strobe::kFull);
    env.drain();
    const int64_t before = env.pc(0).writes_to(ccol);
    std::vector<uint64_t> evictors = set_lines(env, 0, *d.victims, cache_set(ccol), 8, d.used);
    for (uint64_t e : evictors) d.used.insert(env.pc(0).ccol_of(dram_of(env, e).key()));
    for (size_t k = 0; k < evictors.size(); k++) {
      write_line(env, int(k % kPorts), 9, evictors[k], Strobe::kFull);
      env.run(2);
    }
    env.run(delay);
    expect_okay(env, 0, 3, line);
    env.drain();
    written_back += env.pc(0).writes_to(ccol) > before;
    evict(env, 0, ccol, *d.victims, d.used);
    expect_okay(env, 0, 4, line);
    env.drain();
  }
  std::printf("order_reclaim_writeback: C was written back in %d of 8 sweeps before the forced eviction\n",
              written_back);
  check(written_back > 0, "no sweep evicted C before the read of L");
  expect_cache_use(env);
}

// Scenario 3: a poisoned column is written back slot by slot
TB_TEST(order_poisoned_writeback, kReducedOnly, 1000000,
        "C is stored poisoned, L is written whole while the fill of C fails twice, C is written back and L is read "
        "again after the refill; L returns the write's data with OKAY before and after the eviction") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  uint32_t ccol;
  const uint64_t line = pick_narrow(env, d, 9, ccol);
  StackModel& stack = env.pc(0);

  // Let the setup's writebacks issue first
  // A writeback queued before the write of L reclaims C leaves C dirty and cached, so it must not be taken
  // for the eviction.
  settle(env);
  const int64_t base = stack.writes_to(ccol);
  write_line(env, 0, 1, line, Strobe::kFull);
  env.drain();
  check(evict(env, 0, ccol, *d.victims, d.used, base), "C was not written back after the write of L");

  // Poison C in the stack
  const Column stored = stack.peek(ccol);
  ols::Word256 payload;
  for (int k = 0; k < 4; k++) payload.w[k] = stored.data.w[k];
  const ols::Stored poisoned = ols::encode_ccol(payload, true);
  Column bad;
  for (int k = 0; k < 8; k++) bad.data.w[k] = poisoned.data.w[k];
  bad.sb = poisoned.sideband.w[0];
  stack.poke(ccol, bad);

  // Wait for the WR of L, because B returns once the write is accepted into its PC and the write's lookup of C
  // can still wait in the host intake behind the writes that evicted C
  const int64_t failed = stack.ccol_failed_fills();
  const int64_t written = stack.writes_to(ccol);
  const uint32_t line_key = dram_of(env, line).key();
  const int64_t line_writes = stack.writes_to(line_key);
  TxnPtr w = write_line(env, 1 % kPorts, 2, line, Strobe::kFull);
  w->expect_resp = {kOkay};
  env.drain();
  env.wait([&] { return stack.writes_to(line_key) > line_writes; }, kWritebackBound, "the WR of L to reach the stack");
  check(stack.ccol_failed_fills() > failed, "the fill of the poisoned C did not fail twice");
  expect_okay(env, 0, 3, line);
  env.drain();
  check(evict(env, 0, ccol, *d.victims, d.used, written), "C was not written back after the full write");
  check(!stack.poisoned(ccol), "C was written back poisoned");
  expect_okay(env, 0, 4, line);
  env.drain();

  // Read the other lines of C
  // Their slots went through the failed fill and back, so the codec decides their outcome.
  for (uint32_t key : stack.ccol_lines(ccol)) {
    const uint64_t other = env.map().encode(DramAddr::from_key(0, key));
    if (other != line) read_line(env, 1 % kPorts, 5, other);
  }
  env.drain();
  expect_cache_use(env);
}

// Scenario 4: a read is accepted in the cycle that C's writeback issues
TB_TEST(order_reclaim_at_writeback, kReducedOnly, 3000000,
        "L is written whole, partially and whole again, C is evicted, and a read of L is swept from 40 to 184 cycles "
        "after the eviction in steps of one cycle, around the WR of C's writeback; L returns the second full write "
        "with OKAY") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  std::map<int64_t, int> offsets;
  int twice = 0;
  int sweeps = 0;

  // Step the delay by one cycle
  // The writeback's WR moves by some tens of cycles from one line to the next, because it waits for a write
  // turn behind the evicting writes, so a coarser step can jump over the window around it.
  for (int delay = 40; delay < 185; delay++) {
    if (sweeps % 16 == 0) {
      std::printf("progress: cycle %lld: reads of L from %d cycles after the eviction\n", (long long)env.cycle(),
                  delay);
      std::fflush(stdout);
    }
    uint32_t ccol;
    const uint64_t line = pick_narrow(env, d, sweeps++ + 8, ccol);
    const int64_t before = env.pc(0).writes_to(ccol);
    write_line(env, 0, 1, line, Strobe::kFull);
    write_line(env, 0, 1, line, Strobe::kPartial);
    write_line(env, 1 % kPorts, 1, line, Strobe::kFull);
    env.drain();
    env.run(32);
    std::vector<uint64_t> evictors = set_lines(env, 0, *d.victims, cache_set(ccol), 8, d.used);
    for (uint64_t e : evictors) d.used.insert(env.pc(0).ccol_of(dram_of(env, e).key()));
    for (size_t k = 0; k < evictors.size(); k++) write_line(env, int(k % kPorts), 9, evictors[k], Strobe::kFull);
    env.run(delay);
    TxnPtr r = expect_okay(env, 0, 3, line);
    env.drain();
    if (env.pc(0).writes_to(ccol) > before) offsets[r->addr_cycle - env.pc(0).last_write_cycle(ccol)]++;
    evict(env, 0, ccol, *d.victims, d.used);
    twice += env.pc(0).writes_to(ccol) >= before + 2;
    expect_okay(env, 1 % kPorts, 4, line);
    env.drain();
  }
  int near = 0;
  std::printf("order_reclaim_at_writeback: AR of the read minus the WR of C's writeback:");
  for (const auto& [offset, count] : offsets) {
    std::printf(" %lld (%d)", (long long)offset, count);
    near += offset >= -3 && offset <= 3 ? count : 0;
  }
  std::printf("\n");
  std::printf("order_reclaim_at_writeback: C was written back twice or more in %d of %d sweeps\n", twice, sweeps);
  check(near > 0, "the sweep never placed the read within 3 cycles of the writeback's WR");
  expect_cache_use(env);
}

// Cycles of the WRs and RDs of one column
struct CommandLog {
  std::vector<int64_t> writes;
  std::vector<int64_t> reads;
};

// Record the commands of one column while a step runs
// The stack stamps each command with its PHY cycle, and the monitor sees it at the end of that cycle.
void watch_column(Env& env, int pc, uint32_t key, CommandLog& log) {
  auto writes = std::make_shared<int64_t>(env.pc(pc).writes_to(key));
  auto last_read = std::make_shared<int64_t>(kNever);
  env.monitor = [&env, pc, key, &log, writes, last_read] {
    StackModel& stack = env.pc(pc);
    if (stack.writes_to(key) != *writes) {
      *writes = stack.writes_to(key);
      log.writes.push_back(stack.last_write_cycle(key));
    }
    const auto* reads_seen = stack.read_log(key);
    if (reads_seen && !reads_seen->empty() && reads_seen->back().cycle != *last_read) {
      *last_read = reads_seen->back().cycle;
      log.reads.push_back(*last_read);
    }
  };
}

// Scenario 5: a request is accepted in the cycle that the older entry of its line completes
// The ports show only the handshakes and the PHY commands. The queue takes a request about 4 cycles after its
// handshake (one more for the check-column lookup), a write completes 3 cycles before its WR reaches the PHY
// slot, and a read completes at its decode, about 13 cycles after its RD. The critical cycle is therefore near
// an offset of -7 from the older WR and of 9 from the older RD. The test steers the arrival onto every offset of
// a window of 7 cycles around each, so that the exact cycle is met whatever the fixed delays are. Whether a
// dependence was recorded on the completing entry cannot be seen, only its effect: a request that never
// completes, a write that lands out of order, or a read that returns older data.
TB_TEST(order_enqueue_at_completion, kReducedOnly, 3000000,
        "a full write W2 is accepted around the cycle that an older full write W1 of L issues its WR, a read around "
        "the WR of an older partial write, and a read around the decode of an older read; every request completes, "
        "the writes reach DRAM in order and the reads return the newest data") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  StackModel& stack = env.pc(0);
  const char* names[3] = {"W2 minus the WR of W1", "read minus the WR of the partial write",
                          "read minus the RD of the older read"};
  const int64_t centre[3] = {-7, -7, 9};
  int n = 0;

  // One sequence with the younger request `delay` cycles after the older one, giving the offset seen
  auto run_once = [&](int variant, int delay) -> int64_t {
    uint32_t ccol;
    const uint64_t line = pick_narrow(env, d, n++ % 64, ccol);
    const uint32_t key = dram_of(env, line).key();
    const int64_t before = stack.writes_to(key);
    CommandLog log;
    watch_column(env, 0, key, log);
    TxnPtr older, younger;
    const int64_t start = env.cycle();
    if (variant == 0) {
      // W1 waits behind a read of L
      read_line(env, 0, 1, line);
      older = write_line(env, 0, 1, line, Strobe::kFull);
      env.run(delay);
      younger = write_line(env, 1 % kPorts, 2, line, Strobe::kFull);
    } else if (variant == 1) {
      older = write_line(env, 0, 1, line, Strobe::kPartial);
      env.run(delay);
      younger = expect_okay(env, 1 % kPorts, 2, line);
    } else {
      older = expect_okay(env, 0, 1, line);
      env.run(delay);
      younger = expect_okay(env, 1 % kPorts, 2, line);
    }
    const bool done = wait_done(env, younger, 20000) && wait_done(env, older, 20000);
    const int64_t writes = variant == 0 ? 2 : variant == 1 ? 1 : 0;
    const bool landed = env.wait([&] { return stack.writes_to(key) >= before + writes; }, 20000, "the WRs of L");
    env.drain();
    env.run(kPhyWl + 4);
    env.monitor = nullptr;
    if (!done || !landed) {
      TB_FAIL("%s, delay %d: a request of L did not complete or did not reach DRAM", names[variant], delay);
      return kNever;
    }

    // Check the order of the writes
    // Writes from two ports that are both outstanding may land in either order, so the order is checked only
    // when W2's AW follows W1's B.
    if (variant == 0 && older->done_cycle < younger->addr_cycle) {
      check(stack.peek(key).data == younger->wdata[0], "DRAM holds another value than W2 after both writes");
      TxnPtr after = expect_okay(env, 0, 3, line);
      env.drain();
      check(!after->rdata_seen.empty() && after->rdata_seen[0] == younger->wdata[0],
            "a read after the B of W2 did not return W2");
    }

    // Offset of the younger acceptance from the older command
    const std::vector<int64_t>& events = variant == 2 ? log.reads : log.writes;
    for (int64_t c : events)
      if (c > start) return younger->addr_cycle - c;
    return kNever;
  };

  for (int variant = 0; variant < 3; variant++) {
    std::printf("progress: cycle %lld: sweep of %s\n", (long long)env.cycle(), names[variant]);
    std::fflush(stdout);

    // Calibrate, then steer the delay onto each offset of the window
    std::map<int64_t, int> offsets;
    const int64_t first = run_once(variant, 20);
    if (first == kNever) continue;
    offsets[first]++;
    int64_t shift = first - 20;
    for (int64_t target = centre[variant] - 3; target <= centre[variant] + 3; target++) {
      for (int attempt = 0; attempt < 6 && !offsets.count(target); attempt++) {
        const int delay = int(std::clamp<int64_t>(target - shift, 0, 200));
        const int64_t offset = run_once(variant, delay);
        if (offset == kNever) break;
        offsets[offset]++;
        shift = offset - delay;
      }
    }
    std::printf("order_enqueue_at_completion: %s:", names[variant]);
    for (const auto& [offset, count] : offsets) std::printf(" %lld (%d)", (long long)offset, count);
    std::printf("\n");
    for (int64_t target = centre[variant] - 3; target <= centre[variant] + 3; target++)
      if (!offsets.count(target))
        TB_FAIL("the sweep of %s never reached the offset %lld", names[variant], (long long)target);
  }
  expect_cache_use(env);
}

// Scenario 6: C is chosen as a victim again in the cycle that its queued writeback issues
TB_TEST(order_evict_at_writeback, kReducedOnly, 3000000,
        "L is written, C evicted, a second full write of L reclaims C, and C is evicted again at swept cycles "
        "around its queued writeback; after the set's ways are reused, L returns the second write with OKAY") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  for (int delay = 0; delay < 32; delay += 3) {
    uint32_t ccol;
    const uint64_t line = pick_narrow(env, d, delay + 7, ccol);
    write_line(env, 0, 1, line, Strobe::kFull);
    env.drain();
    env.run(32);
    std::vector<uint64_t> evictors = set_lines(env, 0, *d.victims, cache_set(ccol), 16, d.used);
    for (uint64_t e : evictors) d.used.insert(env.pc(0).ccol_of(dram_of(env, e).key()));
    for (size_t k = 0; k < 8 && k < evictors.size(); k++)
      write_line(env, int(k % kPorts), 9, evictors[k], Strobe::kFull);
    env.run(delay / 2);
    write_line(env, 1 % kPorts, 2, line, Strobe::kFull);
    env.run(delay);
    for (size_t k = 8; k < evictors.size(); k++) write_line(env, int(k % kPorts), 9, evictors[k], Strobe::kFull);
    env.drain();
    evict(env, 0, ccol, *d.victims, d.used);
    expect_okay(env, 0, 3, line);
    env.drain();
  }
  expect_cache_use(env);
}

// Scenario 7: a read behind its fill issues at least 3 cycles after the fill's column command
TB_TEST(order_fill_spacing, kReducedOnly, 1000000,
        "reads of L behind the fill of C, with and without an uncorrectable first fill read; every RD of L comes at "
        "least 3 cycles after the last RD of C, and L returns its data with OKAY") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Directed d = directed_setup(env, degraded);
  for (int n = 0; n < 4; n++) {
    uint32_t ccol;
    const uint64_t line = pick_narrow(env, d, 5 * n + 2, ccol);
    const int64_t base = env.pc(0).writes_to(ccol);
    write_line(env, 0, 1, line, Strobe::kFull);
    env.drain();
    check(evict(env, 0, ccol, *d.victims, d.used, base), "C was not written back after the write of L");
    const int64_t start = env.cycle();
    if (n % 2) env.pc(0).add_transient(ccol, ccol_ue_bits(env, 0, ccol), 1);
    expect_okay(env, 1 % kPorts, 2, line);
    env.drain();
    const int64_t spacing = fill_spacing(env, dram_of(env, line).key(), ccol, start);
    std::printf("order_fill_spacing: line %d%s: smallest spacing from a fill of C to a RD of L %lld cycles\n", n,
                n % 2 ? " with the fill error" : "", (long long)spacing);
    check(spacing >= 3, "a RD of L came less than 3 cycles after a RD of C, or C was not filled");
  }
  expect_cache_use(env);
}

// Data bits of word 0 that the codec flags uncorrectable under a mask, without miscorrecting
std::vector<int> uncorrectable_bits(Rng& rng, const ols::Rows128& mask) {
  const ols::Stored clean = ols::encode_line(ols::Data512{}, mask, {false, false});
  for (int count = 2; count <= 24; count++) {
    for (int tries = 0; tries < 200; tries++) {
      std::set<int> bits;
      while (int(bits.size()) < count) bits.insert(int(rng.range(0, ols::kWordBits - 1)));
      ols::Stored flipped = clean;
      for (int bit : bits) flipped.data.flip(bit);
      const ols::Result result = ols::decode_line(flipped, mask);
      if (result.status[0].ue && !result.status[1].ue) return {bits.begin(), bits.end()};
    }
  }
  TB_FAIL("no uncorrectable pattern of up to 24 bits found for a mask with %d inline rows", ols::inline_count(mask));
  return {};
}

// Scrub one line of PC 0 and wait for its response
bool scrub_line(Env& env, uint32_t local) {
  const uint32_t before = env.apb_read(LK_RAS_SCRUB_COUNT(0));
  env.apb_write(LK_RAS_SCRUB_ADDR(0), local);
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 4000);
  const bool done =
      env.wait([&] { return env.apb_read(LK_RAS_SCRUB_COUNT(0)) > before; }, 20000, "scrub response");
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 0);
  env.run(200);
  return done;
}

// Whether the line is held poisoned: inverted check bits in a profile-0 line, or a poisoned slot
bool held_poisoned(Env& env, const DramAddr& d, int slot_class) {
  if (slot_class == 0) return env.pc(d.pc).poisoned(d.key());
  const SlotState* state = env.pc(d.pc).slot_state(d.key());
  return state && state->known && state->poisoned;
}

// Poisoned lines and uncorrectable scrubs of every slot class
TB_TEST(poison_every_class, kReducedOnly, 1000000,
        "on a line of each slot class 0 to 3, a partial write whose read phase fails twice stores the line poisoned, "
        "a second partial write over it keeps it poisoned, a scrub of it writes nothing, reads return SLVERR until a "
        "full-line write, and a scrub of a line that reads uncorrectable twice writes nothing") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Degraded degraded(env);
  Rng& rng = env.rng();
  degraded.install(1, random_mask(rng, int(rng.range(8, 32))));
  degraded.install(2, random_mask(rng, int(rng.range(33, 63))));
  degraded.install(3, random_mask(rng, int(rng.range(65, 95))));
  std::array<int, 4> regions = {330, 0, 0, 0};
  std::array<ols::Rows128, 4> masks = {ols::profile0_mask(), degraded.mask(1), degraded.mask(2), degraded.mask(3)};
  for (int profile = 1; profile < 4; profile++) {
    const Region& r = degraded.assign(330 + profile, profile);
    regions[size_t(profile)] = r.region;
    check(r.slot_class == profile, "a profile does not have the slot class that the test needs");
  }
  env.run(16);

  // Bank 0 and column 0 give the same PC-local line under both line layouts, so SCRUB_ADDR is the row
  for (int slot_class = 0; slot_class < 4; slot_class++) {
    std::printf("progress: cycle %lld: slot class %d, region %d\n", (long long)env.cycle(), slot_class,
                regions[size_t(slot_class)]);
    const int row_poison = 16 * regions[size_t(slot_class)] + 2;
    const int row_ue = row_poison + 1;
    const uint64_t poison_line = line_at(env, 0, 0, row_poison, 0);
    const uint64_t ue_line = line_at(env, 0, 0, row_ue, 0);
    const DramAddr dp = dram_of(env, poison_line);
    const DramAddr du = dram_of(env, ue_line);
    StackModel& stack = env.pc(0);
    prime(env, {poison_line, ue_line});
    env.wait([&] { return stack.writes_to(dp.key()) > 0 && stack.writes_to(du.key()) > 0; }, 20000,
             "first writes to reach the stack");
    env.run(kPhyWl + 1);
    const std::vector<int> bits = uncorrectable_bits(rng, masks[size_t(slot_class)]);
    std::printf("class %d: %zu flipped bits in word 0 decode uncorrectable\n", slot_class, bits.size());

    // Store the line poisoned through a partial write whose read phase fails twice
    stack.add_transient(dp.key(), bits, 2);
    int64_t writes = stack.writes_to(dp.key());
    write_line(env, 0, 2, poison_line, Strobe::kPartial)->expect_resp = {kOkay};
    env.drain();
    env.wait([&] { return stack.writes_to(dp.key()) > writes; }, 20000, "poisoned write to reach the stack");
    env.run(kPhyWl + 1);
    check(held_poisoned(env, dp, slot_class), "a partial write whose read phase failed twice did not poison the line");

    // A partial write over the poisoned line stores it poisoned again
    writes = stack.writes_to(dp.key());
    write_line(env, 1 % kPorts, 3, poison_line, Strobe::kPartial)->expect_resp = {kOkay};
    env.drain();
    env.wait([&] { return stack.writes_to(dp.key()) > writes; }, 20000, "merged write to reach the stack");
    env.run(kPhyWl + 1);
    check(held_poisoned(env, dp, slot_class), "a partial write over a poisoned line stored it clean");

    // A scrub of the poisoned line reads it and writes nothing
    writes = stack.writes_to(dp.key());
    check(scrub_line(env, uint32_t(row_poison) << 10), "the scrub of the poisoned line did not return");
    check(stack.writes_to(dp.key()) == writes, "the scrub wrote the poisoned line");
    read_line(env, 0, 4, poison_line)->expect_resp = {kSlvErr};
    env.drain();

    // A full-line write replaces it
    writes = stack.writes_to(dp.key());
    write_line(env, 0, 5, poison_line, Strobe::kFull)->expect_resp = {kOkay};
    env.drain();
    env.wait([&] { return stack.writes_to(dp.key()) > writes; }, 20000, "full-line write to reach the stack");
    env.run(kPhyWl + 1);
    check(!held_poisoned(env, dp, slot_class), "a full-line write left the line poisoned");
    expect_okay(env, 1 % kPorts, 6, poison_line);
    env.drain();

    // A scrub whose two reads are uncorrectable writes nothing, and the line then reads clean
    stack.add_transient(du.key(), bits, 2);
    writes = stack.writes_to(du.key());
    const uint32_t ue_before = env.apb_read(LK_RAS_UE_COUNT(0));
    const int64_t start = env.cycle();
    check(scrub_line(env, uint32_t(row_ue) << 10), "the scrub of the uncorrectable line did not return");
    int ue_reads = 0;
    if (const auto* log = stack.read_log(du.key()))
      for (const ReadRecord& rec : *log) ue_reads += rec.cycle > start && rec.ue;
    const uint32_t ue_after = env.apb_read(LK_RAS_UE_COUNT(0));
    std::printf("class %d: scrub read the uncorrectable line %d times uncorrectable, UE_COUNT(0) %u to %u\n",
                slot_class, ue_reads, ue_before, ue_after);
    check(ue_reads == 2, "the scrub did not read the uncorrectable line exactly twice");
    check(stack.writes_to(du.key()) == writes, "the scrub wrote the uncorrectable line");
    check(ue_after > ue_before, "UE_COUNT(0) did not count the scrub's UE");
    expect_okay(env, 0, 7, ue_line);
    env.drain();
  }
  expect_cache_use(env);
}

}  // namespace

}  // namespace tb
