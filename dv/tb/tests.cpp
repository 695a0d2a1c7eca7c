// Top-level tests
#include "tests.h"

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <numeric>
#include <set>

#include <unistd.h>

#include "lk_hbmc_regs.h"
#include "ols_codec.h"
#include "reg_spec.h"

namespace tb {

std::vector<TestInfo>& registry() {
  static std::vector<TestInfo> tests;
  return tests;
}

uint64_t line_at(const Env& env, int pc, int bank, int row, int col) {
  DramAddr d;
  d.pc = pc;
  d.bank = bank;
  d.row = row;
  d.col = col;
  return env.map().encode(d);
}

DramAddr dram_of(const Env& env, uint64_t addr) {
  DramAddr d;
  env.map().decode(addr, d);
  return d;
}

void detach_all(Env& env) {
  for (int p = 0; p < kPorts; p++) env.port(p).generator = nullptr;
}

TxnPtr write_line(Env& env, int port, int id, uint64_t addr, Strobe strobe, int len) {
  TxnPtr t = make_write(env.map(), env.rng(), port, id, addr, len, 6, kIncr, strobe);
  env.port(port).submit(t);
  return t;
}

bool wait_done(Env& env, const TxnPtr& t, int64_t limit) {
  return env.wait([&t] { return t->done_cycle != kNever; }, limit, "transaction completion");
}

void progress(Env& env, const char* what) {
  std::printf("progress: cycle %lld: %s\n", (long long)env.cycle(), what);
  std::fflush(stdout);
}

// Run the boot flow's zero fill over one region and its slot on every PC
// The stack models take the fill as raw columns, and the reference model then reloads the region's lines.
void zero_fill(Env& env, int region) {
  const uint32_t pcs = (1u << kPcs) - 1;
  bool error = false;
  env.apb_write(LK_DEFECT_BOOT_CTRL, LK_DEFECT_BOOT_CTRL_FILL_MASK | pcs << LK_DEFECT_BOOT_CTRL_PC_MASK_SHIFT, &error);
  const uint32_t range =
      uint32_t(region) << LK_DEFECT_BOOT_RANGE_FIRST_SHIFT | uint32_t(region) << LK_DEFECT_BOOT_RANGE_LAST_SHIFT;
  env.apb_write(LK_DEFECT_BOOT_RANGE, range, &error);
  if (error) TB_FAIL("cycle %lld: a write of BOOT_CTRL or BOOT_RANGE returned PSLVERR", (long long)env.cycle());
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).set_raw(true);
  const int64_t start = env.cycle();
  bool refused = false;
  env.apb_write(LK_DEFECT_BOOT_START, 1, &refused);
  if (refused) {
    TB_FAIL("cycle %lld: BOOT_START of a zero fill of region %d returned PSLVERR", (long long)env.cycle(), region);
  } else {
    std::printf("progress: cycle %lld: zero fill of region %d started\n", (long long)env.cycle(), region);
    env.wait([&env] { return (env.apb_read(LK_DEFECT_BOOT_STATUS) & LK_DEFECT_BOOT_STATUS_BUSY_MASK) == 0; },
             400000, "end of the zero fill");
    check((env.apb_read(LK_DEFECT_BOOT_STATUS) & LK_DEFECT_BOOT_STATUS_DONE_MASK) != 0,
          "BOOT_STATUS.DONE is clear after the zero fill");
  }

  // Let the last raw writes land before the models read them
  env.run(64);
  for (int pc = 0; pc < kPcs; pc++) {
    env.pc(pc).set_raw(false);
    env.pc(pc).zero_slots(region);
    env.ref().reload_region(pc, region);
  }
  std::printf("progress: cycle %lld: zero fill of region %d took %lld cycles\n", (long long)env.cycle(), region,
              (long long)(env.cycle() - start));
  std::fflush(stdout);
}

// Cache set of a check column: the XOR of the six nibbles of its row, bank and column
int cache_set(uint32_t key) {
  const DramAddr a = DramAddr::from_key(0, key);
  const uint32_t addr = uint32_t(a.row) << 10 | uint32_t(a.bank) << 4 | uint32_t(a.col);
  int set = 0;
  for (int k = 0; k < 6; k++) set ^= int(addr >> (4 * k)) & 15;
  return set;
}

// Run until every port is idle, printing progress
void run_traffic(Env& env, int64_t limit) {
  const int64_t start = env.cycle();
  int64_t next = start + 5000;
  auto busy = [&env] {
    for (int p = 0; p < kPorts; p++)
      if (!env.port(p).idle()) return true;
    return false;
  };
  env.step();
  while (busy()) {
    if (env.cycle() - start > limit) {
      TB_FAIL("traffic did not finish within %lld cycles", (long long)limit);
      return;
    }
    if (env.cycle() >= next) {
      int64_t reads = 0, writes = 0;
      for (int p = 0; p < kPorts; p++) {
        reads += env.port(p).reads_done();
        writes += env.port(p).writes_done();
      }
      std::printf("progress: cycle %lld: %lld reads, %lld writes done\n", (long long)env.cycle(), (long long)reads,
                  (long long)writes);
      std::fflush(stdout);
      next += 5000;
    }
    env.step();
  }
}

void check(bool ok, const char* what) {
  if (ok) Report::get().pass_check();
  else TB_FAIL("%s", what);
}

namespace {

constexpr int kRefi = 1872;

// Random traffic settings
struct TrafficCfg {
  double write_fraction = 0.5;
  int ids = 4;
  int max_len = 8;
  double long_burst = 0.03;
  double narrow = 0.25;
  int fixed_pct = 10;
  int wrap_pct = 10;
  int rsvd_pct = 3;
  double unaligned = 0.3;
  double lock = 0.03;
  Strobe strobe = Strobe::kMixed;
  double hot = 0.4;
  std::vector<uint64_t> hot_lines;
  uint64_t window_base = 0;
  uint64_t window_size = 0;  // 0 is the whole capacity
  std::vector<TxnPtr>* log = nullptr;
};

std::vector<uint64_t> make_hot(Env& env, int count) {
  std::vector<uint64_t> lines;
  const int banks[3] = {0, 1, 21};
  for (int k = 0; k < count; k++)
    lines.push_back(line_at(env, k % kPcs, banks[env.rng().range(0, 2)], int(env.rng().range(3, 4)),
                            int(env.rng().range(0, 15))));
  return lines;
}

uint64_t pick_line(Env& env, Rng& rng, const TrafficCfg& cfg) {
  if (!cfg.hot_lines.empty() && rng.chance(cfg.hot))
    return cfg.hot_lines[rng.range(0, int64_t(cfg.hot_lines.size()) - 1)];
  const uint64_t size = cfg.window_size ? cfg.window_size : env.map().capacity() - cfg.window_base;
  return cfg.window_base + (rng.next() % (size / 64)) * 64;
}

TxnPtr random_txn(Env& env, Rng& rng, int port, const TrafficCfg& cfg) {
  const bool write = rng.chance(cfg.write_fraction);
  const int id = int(rng.range(0, cfg.ids - 1));
  const int64_t kind = rng.range(0, 99);
  int burst = kIncr;
  if (kind < cfg.fixed_pct) burst = kFixed;
  else if (kind < cfg.fixed_pct + cfg.wrap_pct) burst = kWrap;
  else if (kind < cfg.fixed_pct + cfg.wrap_pct + cfg.rsvd_pct) burst = kBurstRsvd;
  const int size = rng.chance(cfg.narrow) ? int(rng.range(0, 5)) : 6;
  const uint64_t bytes = uint64_t{1} << size;

  int len;
  if (burst == kWrap) {
    const int wraps[4] = {1, 3, 7, 15};
    len = wraps[rng.range(0, 3)];
  } else if (burst == kFixed) {
    len = int(rng.range(0, 15));
  } else {
    len = rng.chance(cfg.long_burst) ? int(rng.range(8, 255)) : int(rng.range(0, cfg.max_len - 1));
  }

  uint64_t addr = pick_line(env, rng, cfg);
  if (burst == kWrap) {
    addr += (rng.range(0, 63) & ~int64_t(bytes - 1));
  } else if (rng.chance(cfg.unaligned)) {
    addr += rng.range(0, 63);
  } else {
    addr += rng.range(0, 63) & ~int64_t(bytes - 1);
  }

  // INCR may not cross 4 KB
  if (burst == kIncr || burst == kBurstRsvd) {
    const uint64_t aligned = addr & ~(bytes - 1);
    const int room = int((4096 - (aligned & 4095)) / bytes);
    len = std::min(len, room - 1);
  }

  bool lock = false;
  if (rng.chance(cfg.lock)) {
    lock = true;
    burst = kIncr;
    len = 0;
    addr &= ~(bytes - 1);
  }

  TxnPtr t = write ? make_write(env.map(), rng, port, id, addr, len, size, burst, cfg.strobe)
                   : make_read(env.map(), port, id, addr, len, size, burst);
  t->lock = lock;
  return t;
}

// Feed a port with random transactions until count have been submitted
void attach(Env& env, int port, const TrafficCfg& cfg, int64_t count) {
  auto left = std::make_shared<int64_t>(count);
  auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(port));
  env.port(port).generator = [&env, cfg, left, rng](AxiMaster& m) {
    while (*left > 0 && m.queued() < 6) {
      TxnPtr t = random_txn(env, *rng, m.port(), cfg);
      if (cfg.log) cfg.log->push_back(t);
      m.submit(t);
      --*left;
    }
  };
}

TxnPtr read_line(Env& env, int port, int id, uint64_t addr, int len = 0) {
  TxnPtr t = make_read(env.map(), port, id, addr, len, 6, kIncr);
  env.port(port).submit(t);
  return t;
}

void readback(Env& env, const std::vector<uint64_t>& lines) {
  std::printf("readback: %zu lines\n", lines.size());
  for (size_t k = 0; k < lines.size(); k++) read_line(env, int(k % kPorts), 200, lines[k]);
  env.drain();
}

// Wait until a column has taken its n-th write, data included
void wait_landed(Env& env, const DramAddr& d, int64_t writes) {
  env.wait([&] { return env.pc(d.pc).writes_to(d.key()) >= writes; }, 20000, "write to reach the stack");
  env.run(kPhyWl + 1);
}

// Wait until every line of a write has reached the stack
void wait_written(Env& env, const TxnPtr& t) {
  for (const Beat& b : t->beats)
    if (b.inside) wait_landed(env, DramAddr::from_key(b.pc, b.key), 1);
}

void standard_ports(Env& env, double ready) {
  for (int p = 0; p < kPorts; p++) {
    MasterCfg& c = env.port(p).cfg;
    c.rready = ready;
    c.bready = ready;
    c.wvalid = 0.9;
    c.w_ahead = 2;
    c.aw_delay = 8;
    c.addr_gap = 2;
  }
}

// Two stuck bits in word 0 that disagree with the stored column
void make_uncorrectable(Env& env, const Beat& b) {
  const Column stored = env.pc(b.pc).peek(b.key);
  env.pc(b.pc).add_stuck(b.key, 3, !stored.data.bit(3));
  env.pc(b.pc).add_stuck(b.key, 9, !stored.data.bit(9));
}

// Every port reads the 16 columns of one row of one bank over and over
void attach_streak(Env& env) {
  // Write the row first, so that the reads decode clean and are not repeated
  for (int col = 0; col < 16; col++) write_line(env, col % kPorts, 0, line_at(env, 0, 3, 77, col), Strobe::kFull);
  env.drain();
  for (int p = 0; p < kPorts; p++) {
    auto next = std::make_shared<int>(p);
    env.port(p).generator = [&env, next](AxiMaster& m) {
      while (m.queued() < 8) {
        m.submit(make_read(env.map(), m.port(), *next % 4, line_at(env, 0, 3, 77, *next % 16), 0, 6, kIncr));
        ++*next;
      }
    };
  }
}

// Random traffic
TB_TEST(random, kBothBuilds, 600000,
        "random traffic on all ports: every burst type, size and strobe pattern, W before AW, backpressure, "
        "exclusive accesses, lines shared by all ports, PHY updates at random") {
  env.set_fill(Fill::kCodeword);
  env.start();
  TrafficCfg cfg;
  cfg.hot_lines = make_hot(env, 24);
  standard_ports(env, 0.8);
  const int64_t count = kPorts == 2 ? 700 : 140;
  for (int p = 0; p < kPorts; p++) attach(env, p, cfg, count);
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).random_updates(8000, 1, kPhyUpdMax);
  run_traffic(env, 500000);
  detach_all(env);
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).random_updates(0, 1, 1);
  readback(env, cfg.hot_lines);
}

// Early traffic
TB_TEST(early_traffic, kBothBuilds, 300000,
        "random traffic presented from the first cycle after rst_ni rises, before the init sequence ends, from "
        "random initial state") {
  env.wait_for_init = false;
  env.set_fill(Fill::kCodeword);
  TrafficCfg cfg;
  cfg.hot_lines = make_hot(env, 16);
  standard_ports(env, 0.9);
  for (int p = 0; p < kPorts; p++) attach(env, p, cfg, kPorts == 2 ? 200 : 40);
  env.start();
  run_traffic(env, 200000);
  detach_all(env);
  readback(env, cfg.hot_lines);
}

// Burst types and sizes
TB_TEST(bursts, kBothBuilds, 300000,
        "write and read back every burst type (FIXED, INCR, WRAP, reserved) at every size, with lengths up to 256 "
        "and unaligned starts") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<TxnPtr> writes;
  uint64_t base = 0x200000;
  const int bursts[4] = {kFixed, kIncr, kWrap, kBurstRsvd};
  for (int burst : bursts)
    for (int size = 0; size <= 6; size++) {
      const uint64_t bytes = uint64_t{1} << size;
      std::vector<int> lens;
      if (burst == kWrap) lens = {1, 3, 7, 15};
      else if (burst == kFixed) lens = {0, 1, 3, 15};
      else lens = {0, 1, 2, 7, 15};
      if (burst == kIncr && bytes * 64 <= 4096) lens.push_back(63);
      if (burst == kIncr && bytes * 256 <= 4096) lens.push_back(255);
      for (int len : lens) {
        uint64_t addr = base;
        const uint64_t span = bytes * uint64_t(len + 1);
        if (burst == kWrap) addr += (rng.range(0, 15) * bytes) % span;
        else if (span < 4096) addr += rng.range(0, int64_t(4096 - span - 1));
        if (burst == kWrap) addr &= ~(bytes - 1);
        TxnPtr w = make_write(env.map(), rng, 0, int(rng.range(0, 7)), addr, len, size, burst, Strobe::kFull);
        env.port(0).submit(w);
        writes.push_back(w);
        base += 8192;
      }
    }
  progress(env, "writes submitted");
  env.drain();

  progress(env, "reading back with the same bursts");
  for (size_t k = 0; k < writes.size(); k++) {
    const Txn& w = *writes[k];
    TxnPtr r = make_read(env.map(), int(k % kPorts), w.id, w.addr, w.len, w.size, w.burst);
    env.port(int(k % kPorts)).submit(r);
  }
  env.drain();

  progress(env, "reading back with full-line INCR bursts");
  for (const TxnPtr& w : writes) {
    const uint64_t first = w->beats.front().line;
    uint64_t last = first;
    for (const Beat& b : w->beats) last = std::max(last, b.line);
    uint64_t low = first;
    for (const Beat& b : w->beats) low = std::min(low, b.line);
    read_line(env, 1 % kPorts, 9, low, int((last - low) / 64));
  }
  env.drain();
}

// AxSIZE above 6
TB_TEST(size_above_64, kBothBuilds, 300000,
        "writes and reads with AxSIZE 7 in every burst type are served as 64-byte beats, and a full-line read "
        "returns what they wrote") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<TxnPtr> writes;
  uint64_t base = 0x300000;
  const int bursts[4] = {kFixed, kIncr, kWrap, kBurstRsvd};
  for (int burst : bursts)
    for (int len : {0, 1, 3, 15}) {
      if (burst == kWrap && len == 0) continue;
      const uint64_t addr = base + 64 * uint64_t(burst == kWrap ? rng.range(0, len) : rng.range(0, 7));
      TxnPtr w = make_write(env.map(), rng, 0, int(rng.range(0, 3)), addr, len, 7, burst,
                            rng.chance(0.5) ? Strobe::kFull : Strobe::kPartial);
      env.port(0).submit(w);
      writes.push_back(w);
      base += 8192;
    }
  progress(env, "writes with AxSIZE 7 submitted");
  env.drain();

  progress(env, "reading back with AxSIZE 7 and with 64-byte beats");
  for (size_t k = 0; k < writes.size(); k++) {
    const Txn& w = *writes[k];
    env.port(int(k % kPorts)).submit(make_read(env.map(), int(k % kPorts), w.id, w.addr, w.len, 7, w.burst));
    env.port(int((k + 1) % kPorts)).submit(make_read(env.map(), int((k + 1) % kPorts), 5, w.addr, w.len, 6, w.burst));
  }
  env.drain();
}

// ID ordering under reordering
TB_TEST(id_order, kBothBuilds, 400000,
        "same-ID reads and writes keep AR and AW order while different IDs reorder around row conflicts; same-ID "
        "write pairs take effect in order and B order is checked through DECERR") {
  env.set_fill(Fill::kCodeword);
  env.map_cfg.carve_k = 8;
  env.start();
  Rng& rng = env.rng();

  progress(env, "reads with four IDs over a busy bank and the rest of the space");
  for (int p = 0; p < kPorts; p++) {
    for (int k = 0; k < (kPorts == 2 ? 400 : 100); k++) {
      uint64_t addr;
      if (rng.chance(0.5)) addr = line_at(env, 0, 9, int(rng.range(0, 40)), int(rng.range(0, 15)));
      else addr = (rng.next() % (env.map().capacity() / 64)) * 64;
      TxnPtr t = make_read(env.map(), p, int(rng.range(0, 3)), addr, int(rng.range(0, 3)), 6, kIncr);
      const int room = int((4096 - (addr & 4095)) / 64);
      if (t->len >= room) t = make_read(env.map(), p, t->id, addr, room - 1, 6, kIncr);
      env.port(p).submit(t);
    }
  }
  env.drain();

  progress(env, "same-ID write pairs, then reads after both B");
  std::vector<uint64_t> lines;
  const uint64_t outside = env.map().capacity() + 64 * 5;
  for (int k = 0; k < 60; k++) {
    const uint64_t line = line_at(env, k % kPcs, int(rng.range(0, 63)), int(rng.range(0, 200)), int(rng.range(0, 15)));
    lines.push_back(line);
    const int port = k % kPorts;
    const int id = 5 + k % 3;
    write_line(env, port, id, line, Strobe::kFull);
    if (k % 4 == 0) write_line(env, port, id, outside, Strobe::kFull);
    write_line(env, port, id, line, k % 2 ? Strobe::kPartial : Strobe::kFull);
  }
  env.drain();
  readback(env, lines);
}

// W data ahead of AW
TB_TEST(w_before_aw, kBothBuilds, 300000,
        "W beats presented up to 40 cycles before their AW; the port takes them and writes land") {
  env.set_fill(Fill::kCodeword);
  env.start();
  for (int p = 0; p < kPorts; p++) {
    env.port(p).cfg.w_ahead = 4;
    env.port(p).cfg.aw_delay = 40;
  }
  std::vector<TxnPtr> writes;
  TrafficCfg cfg;
  cfg.write_fraction = 1.0;
  cfg.lock = 0;
  cfg.log = &writes;
  cfg.hot_lines = make_hot(env, 16);
  for (int p = 0; p < kPorts; p++) attach(env, p, cfg, kPorts == 2 ? 150 : 40);
  run_traffic(env, 200000);
  detach_all(env);
  int early = 0;
  for (const TxnPtr& t : writes) early += t->w_before_aw > 0;
  std::printf("w_before_aw: %d of %zu writes had W beats accepted before their AW\n", early, writes.size());
  check(early > int(writes.size()) / 4, "the port took W before AW for fewer than a quarter of the writes");
  std::vector<uint64_t> lines;
  for (const TxnPtr& t : writes)
    if (t->beats.front().inside) lines.push_back(t->beats.front().line);
  lines.resize(std::min<size_t>(lines.size(), 200));
  readback(env, lines);
}

// Narrow writes merging into lines
TB_TEST(narrow_merge, kBothBuilds, 300000,
        "byte and narrow writes with partial strobes merge into lines, from one port and from several") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<uint64_t> lines;
  for (int k = 0; k < 8; k++) lines.push_back(line_at(env, k % kPcs, int(rng.range(0, 63)), 40 + k, k));

  progress(env, "byte writes in random order");
  for (uint64_t line : lines) {
    std::vector<int> order(64);
    std::iota(order.begin(), order.end(), 0);
    for (int k = 63; k > 0; k--) std::swap(order[k], order[rng.range(0, k)]);
    for (int b : order) {
      TxnPtr t = make_write(env.map(), rng, int(rng.range(0, kPorts - 1)), int(rng.range(0, 3)), line + b, 0, 0,
                            kIncr, Strobe::kFull);
      env.port(t->port).submit(t);
    }
  }
  env.drain();
  readback(env, lines);

  progress(env, "narrow INCR bursts with partial strobes");
  for (uint64_t line : lines)
    for (int size = 1; size <= 5; size++) {
      const int beats = 64 >> size;
      TxnPtr t = make_write(env.map(), rng, int(rng.range(0, kPorts - 1)), int(rng.range(0, 3)), line,
                            beats - 1, size, kIncr, Strobe::kPartial);
      env.port(t->port).submit(t);
    }
  env.drain();
  readback(env, lines);
}

// DECERR
TB_TEST(decerr, kBothBuilds, 200000,
        "DECERR beyond the capacity with a carve-out of 4 regions: reads return zero data, writes are dropped, and "
        "a burst across the edge is served beat by beat") {
  env.set_fill(Fill::kCodeword);
  env.map_cfg.carve_k = 4;
  env.start();
  const uint64_t edge = env.map().capacity();
  std::printf("decerr: capacity 0x%llx\n", (unsigned long long)edge);

  std::vector<uint64_t> outside = {edge, edge + 64 * 77, env.map().span() - 64};
  if (env.map().span() < (uint64_t{1} << 33)) {
    outside.push_back(env.map().span());
    outside.push_back((uint64_t{1} << 33) - 64);
  }
  for (uint64_t a : outside) {
    read_line(env, 0, 1, a);
    write_line(env, kPorts - 1, 2, a, Strobe::kFull);
    read_line(env, 0, 1, a, (a & 4095) <= 4096 - 128 ? 1 : 0);
  }
  env.drain();

  progress(env, "bursts across the edge, which also cross a 4 KB boundary");
  TxnPtr w = write_line(env, 0, 3, edge - 128, Strobe::kFull, 3);
  env.drain();
  TxnPtr r = read_line(env, 1 % kPorts, 4, edge - 128, 3);
  env.drain();
  check(w->bresp == kDecErr, "write across the edge did not return DECERR");
  check(r->resp_seen.size() == 4 && r->resp_seen[0] == kOkay && r->resp_seen[1] == kOkay &&
            r->resp_seen[2] == kDecErr && r->resp_seen[3] == kDecErr,
        "read across the edge did not return OKAY, OKAY, DECERR, DECERR");
  readback(env, {edge - 128, edge - 64});
}

// SLVERR on one beat of a burst
TB_TEST(slverr_burst, kBothBuilds, 200000,
        "an uncorrectable line partway through a 16-beat burst returns SLVERR on that beat only, and on the first "
        "and last beats of another") {
  env.set_fill(Fill::kCodeword);
  env.start();
  const uint64_t base = 0x3000000;
  TxnPtr w1 = write_line(env, 0, 1, base, Strobe::kFull, 15);
  TxnPtr w2 = write_line(env, 0, 1, base + 0x1000, Strobe::kFull, 15);
  env.drain();
  wait_written(env, w1);
  wait_written(env, w2);

  make_uncorrectable(env, w1->beats[5]);
  make_uncorrectable(env, w2->beats[0]);
  make_uncorrectable(env, w2->beats[15]);
  TxnPtr r1 = read_line(env, 0, 2, base, 15);
  r1->expect_resp.assign(16, kOkay);
  r1->expect_resp[5] = kSlvErr;
  TxnPtr r2 = read_line(env, kPorts - 1, 3, base + 0x1000, 15);
  r2->expect_resp.assign(16, kOkay);
  r2->expect_resp[0] = kSlvErr;
  r2->expect_resp[15] = kSlvErr;
  env.drain();
  check(r1->resp_seen.size() == 16 && r2->resp_seen.size() == 16, "bursts returned a wrong beat count");
}

// Zero strobes
TB_TEST(zero_strobe, kBothBuilds, 200000,
        "beats with no strobe set are not written; a burst of zero strobes completes with OKAY and changes nothing") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  const uint64_t base = 0x5000000;
  write_line(env, 0, 1, base, Strobe::kFull, 7);
  env.drain();
  TxnPtr t = make_write(env.map(), rng, 0, 1, base, 7, 6, kIncr, Strobe::kFull);
  for (int n = 0; n < 8; n += 2) t->wstrb[n] = 0;
  t->wstrb[3] &= rng.next();
  env.port(0).submit(t);
  TxnPtr none = make_write(env.map(), rng, kPorts - 1, 2, base + 0x1000, 3, 6, kIncr, Strobe::kZero);
  env.port(kPorts - 1).submit(none);
  env.drain();
  check(t->bresp == kOkay && none->bresp == kOkay, "zero-strobe writes did not return OKAY");
  read_line(env, 0, 4, base, 7);
  read_line(env, 1 % kPorts, 4, base + 0x1000, 3);
  env.drain();
}

// Backpressure
TB_TEST(backpressure, kBothBuilds, 600000,
        "random traffic with RREADY and BREADY low most of the time and W data trickling in") {
  env.set_fill(Fill::kCodeword);
  env.start();
  TrafficCfg cfg;
  cfg.hot_lines = make_hot(env, 16);
  for (int p = 0; p < kPorts; p++) {
    MasterCfg& c = env.port(p).cfg;
    c.rready = 0.15;
    c.bready = 0.15;
    c.wvalid = 0.4;
    c.w_ahead = 1;
    c.aw_delay = 4;
  }
  for (int p = 0; p < kPorts; p++) attach(env, p, cfg, kPorts == 2 ? 250 : 50);
  run_traffic(env, 500000);
  detach_all(env);
  for (int p = 0; p < kPorts; p++) env.port(p).cfg = MasterCfg{};
  readback(env, cfg.hot_lines);
}

// Exclusive accesses
TB_TEST(exclusive, kBothBuilds, 200000,
        "exclusive read and write pairs return OKAY, never EXOKAY, and the exclusive write is performed") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<uint64_t> lines;
  for (int k = 0; k < 40; k++) {
    const int port = k % kPorts;
    const int size = k % 3 == 0 ? int(rng.range(0, 5)) : 6;
    const uint64_t line = 0x7000000 + uint64_t(k) * 4096;
    const uint64_t addr = line + (rng.range(0, 63) & ~int64_t((1 << size) - 1));
    lines.push_back(line);
    TxnPtr r = make_read(env.map(), port, 7, addr, 0, size, kIncr);
    r->lock = true;
    r->expect_resp = {kOkay};
    env.port(port).submit(r);
    wait_done(env, r);
    TxnPtr w = make_write(env.map(), rng, port, 7, addr, 0, size, kIncr, Strobe::kFull);
    w->lock = true;
    w->expect_resp = {kOkay};
    env.port(port).submit(w);
  }
  env.drain();
  readback(env, lines);
}

// Poison
TB_TEST(poison, kBothBuilds, 200000,
        "a partial write over an uncorrectable line writes it poisoned, later reads return SLVERR until a full-line "
        "write; an error on the first read phase alone is retried and merges cleanly") {
  env.set_fill(Fill::kCodeword);
  env.start();
  const uint64_t bad = line_at(env, 0, 12, 900, 3);
  const uint64_t once = line_at(env, kPcs - 1, 13, 901, 4);
  TxnPtr first_bad = write_line(env, 0, 1, bad, Strobe::kFull);
  TxnPtr first_once = write_line(env, 0, 1, once, Strobe::kFull);
  env.drain();
  wait_written(env, first_bad);
  wait_written(env, first_once);

  const DramAddr d_bad = dram_of(env, bad);
  const DramAddr d_once = dram_of(env, once);
  const std::vector<int> two_bits = {20, 37};
  env.pc(d_bad.pc).add_transient(d_bad.key(), two_bits, 2);
  env.pc(d_once.pc).add_transient(d_once.key(), two_bits, 1);

  progress(env, "partial writes over the two lines");
  write_line(env, 0, 2, bad, Strobe::kPartial);
  write_line(env, 0, 2, once, Strobe::kPartial);
  env.drain();
  wait_landed(env, d_bad, 2);
  wait_landed(env, d_once, 2);
  check(env.pc(d_bad.pc).poisoned(d_bad.key()), "the line whose read phase failed twice is not stored poisoned");
  check(!env.pc(d_once.pc).poisoned(d_once.key()), "the line whose first read phase failed alone is poisoned");

  progress(env, "reads of the poisoned line");
  for (int k = 0; k < 3; k++) {
    TxnPtr r = read_line(env, k % kPorts, 3, bad);
    r->expect_resp = {kSlvErr};
    wait_done(env, r);
  }
  TxnPtr ok = read_line(env, 0, 3, once);
  ok->expect_resp = {kOkay};
  env.drain();

  progress(env, "full-line write replaces the poisoned line");
  write_line(env, 1 % kPorts, 4, bad, Strobe::kFull);
  env.drain();
  wait_landed(env, d_bad, 3);
  check(!env.pc(d_bad.pc).poisoned(d_bad.key()), "the full-line write left the line poisoned");
  TxnPtr after = read_line(env, 0, 3, bad);
  after->expect_resp = {kOkay};
  env.drain();
}

// Transient error on the read phase of a partial write
TB_TEST(transient_error_on_partial_write, kBothBuilds, 200000,
        "a two-bit transient error on the first read phase of a partial write is retried; the merged line is "
        "stored clean and reads back with both writes") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<uint64_t> lines;
  std::vector<TxnPtr> writes;
  for (int k = 0; k < 16; k++) {
    lines.push_back(line_at(env, k % kPcs, int(rng.range(0, 63)), 1200 + k, int(rng.range(0, 15))));
    writes.push_back(write_line(env, 0, 1, lines.back(), Strobe::kFull));
  }
  env.drain();
  for (const TxnPtr& w : writes) wait_written(env, w);

  progress(env, "partial writes with an error on their first read phase");
  for (uint64_t line : lines) {
    const DramAddr d = dram_of(env, line);
    const int first = int(rng.range(0, 255));
    env.pc(d.pc).add_transient(d.key(), {first, int((first + rng.range(1, 255)) % 256)});
    write_line(env, int(rng.range(0, kPorts - 1)), 2, line, Strobe::kPartial);
  }
  env.drain();
  int retried = 0;
  for (uint64_t line : lines) {
    const DramAddr d = dram_of(env, line);
    wait_landed(env, d, 2);
    check(!env.pc(d.pc).poisoned(d.key()), "a partial write whose first read phase alone failed stored poison");
    const auto* log = env.pc(d.pc).read_log(d.key());
    if (log && log->size() >= 2 && (*log)[log->size() - 2].ue && !log->back().ue) retried++;
  }
  std::printf("transient_error_on_partial_write: %d of %zu read phases were repeated after the error\n", retried,
              lines.size());
  check(retried == int(lines.size()), "a failed read phase was not repeated once");
  for (uint64_t line : lines) read_line(env, 0, 3, line)->expect_resp = {kOkay};
  env.drain();
}

// Address-map change while W data leads its AW
TB_TEST(map_change_with_early_w, kBothBuilds, 200000,
        "MAP_CFG is written while W beats wait for an AW that trails them; the change applies, the held AW and "
        "its write complete, and the new carve-out returns DECERR") {
  env.set_fill(Fill::kCodeword);
  env.start();
  env.port(0).cfg.w_ahead = 2;
  env.port(0).cfg.aw_delay = 1;
  const uint64_t line = 0x4000000;
  TxnPtr w = write_line(env, 0, 4, line, Strobe::kFull, 3);
  w->aw_delay = 600;
  env.wait([&] { return w->w_sent > 0; }, 2000, "W beats accepted ahead of their AW");
  check(w->addr_cycle == kNever, "the AW went out before the map change");
  for (int p = 1; p < kPorts; p++) read_line(env, p, 1, line + 0x100000);

  MapCfg carved = env.map_cfg;
  carved.carve_k = 4;
  env.apply_map(carved, 20000);
  const int64_t applied = env.cycle();
  wait_done(env, w);
  check(w->addr_cycle > applied, "the map change waited for the AW that trails its W data");
  std::printf("map_change_with_early_w: AW accepted at cycle %lld with %d W beats ahead of it\n",
              (long long)w->addr_cycle, w->w_before_aw);
  env.drain();
  read_line(env, 0, 5, line, 3);
  TxnPtr edge = read_line(env, kPorts - 1, 6, env.map().capacity());
  edge->expect_resp = {kDecErr};
  env.drain();
}

// A retried read keeps its place
TB_TEST(retry_keeps_order, kBothBuilds, 300000,
        "a read whose first PHY read fails is retried while a full write of its line from another port and a "
        "second read with the same ID follow; the second read never returns older data than the first") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<std::pair<uint64_t, TxnPtr>> firsts;
  for (int k = 0; k < 32; k++) {
    const uint64_t line = line_at(env, k % kPcs, int(rng.range(0, 63)), 1500 + k, int(rng.range(0, 15)));
    const DramAddr d = dram_of(env, line);
    const int first = int(rng.range(0, 255));
    env.pc(d.pc).add_transient(d.key(), {first, int((first + rng.range(1, 255)) % 256)});
    firsts.push_back({line, read_line(env, 0, 5, line)});
    env.run(rng.range(0, 12));
    write_line(env, kPorts - 1, 2, line, Strobe::kFull);
    env.run(rng.range(0, 12));
    read_line(env, 0, 5, line);
    env.run(rng.range(20, 60));
  }
  env.drain();
  int retried = 0;
  for (const auto& [line, r] : firsts) {
    const DramAddr d = dram_of(env, line);
    const auto* log = env.pc(d.pc).read_log(d.key());
    if (log && !log->empty() && log->front().ue) retried++;
  }
  std::printf("retry_keeps_order: %d of %zu first reads met the error and were retried\n", retried, firsts.size());
  check(retried > 0, "no first read met its injected error");
}

// Partial writes to one bank under read traffic
TB_TEST(dr2_partial_writes_one_bank, kBothBuilds, 400000,
        "32 partial writes to one bank while the other ports read, three rounds; every write and read completes "
        "within the bound and the lines read back merged") {
  env.set_fill(Fill::kCodeword);
  env.start();
  TrafficCfg reads;
  reads.write_fraction = 0;
  reads.lock = 0;
  for (int p = 1; p < kPorts; p++) attach(env, p, reads, 1000000);
  if (kPorts == 1) attach(env, 0, reads, 1000000);
  std::vector<uint64_t> lines;
  for (int round = 0; round < 3; round++) {
    std::printf("progress: cycle %lld: round %d, 32 partial writes to PC 0 bank 5\n", (long long)env.cycle(), round);
    std::vector<TxnPtr> writes;
    for (int k = 0; k < 32; k++) {
      const uint64_t line = line_at(env, 0, 5, 100 + k / 4 + 8 * round, k % 16);
      lines.push_back(line);
      TxnPtr w = make_write(env.map(), env.rng(), 0, k % 8, line, 0, 6, kIncr, Strobe::kPartial);
      env.port(0).submit(w);
      writes.push_back(w);
    }
    env.wait(
        [&] {
          for (const TxnPtr& w : writes)
            if (w->done_cycle == kNever) return false;
          return true;
        },
        20000, "32 partial writes to one bank");
  }
  detach_all(env);
  env.drain();
  readback(env, lines);
}

// Partial write and read of one line under streaming reads
TB_TEST(dr3_partial_write_under_stream, kBothBuilds, 400000,
        "a partial write and then a read of its line while every other port streams reads into the same PC; both "
        "complete within the bound and the read sees the write") {
  env.set_fill(Fill::kCodeword);
  env.start();
  for (int p = 1; p < kPorts; p++) {
    auto next = std::make_shared<int>(p * 4096);
    env.port(p).generator = [&env, next](AxiMaster& m) {
      while (m.queued() < 8) {
        m.submit(make_read(env.map(), m.port(), 1, line_at(env, 0, (*next / 16) % 64, 200 + *next / 1024, *next % 16),
                           0, 6, kIncr));
        ++*next;
      }
    };
  }
  int64_t worst = 0;
  for (int k = 0; k < 24; k++) {
    const uint64_t line = line_at(env, 0, int(env.rng().range(0, 63)), 2000 + k, int(env.rng().range(0, 15)));
    TxnPtr w = write_line(env, 0, 1, line, Strobe::kPartial);
    wait_done(env, w);
    TxnPtr r = read_line(env, 0, 2, line);
    wait_done(env, r);
    worst = std::max(worst, std::max(w->done_cycle - w->addr_cycle, r->done_cycle - r->addr_cycle));
  }
  std::printf("dr3: longest partial write or read took %lld cycles (bound %d)\n", (long long)worst, 8192 + 256);
  detach_all(env);
  env.drain();
}

// Full write, partial write, read of one line
TB_TEST(dr4_write_partial_read, kBothBuilds, 400000,
        "a full write, a partial write and a read of one line queued in that order while another port keeps the "
        "banks busy; the read returns both writes") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<uint64_t> lines;
  for (int k = 0; k < 48; k++) {
    const int pc = k % kPcs;
    const int bank = int(rng.range(0, 3));
    lines.push_back(line_at(env, pc, bank, 3000 + k, int(rng.range(0, 15))));
  }
  auto busy = std::make_shared<int>(0);
  const int helper = kPorts - 1;
  env.port(helper).generator = [&env, busy](AxiMaster& m) {
    while (m.queued() < 8) {
      m.submit(make_read(env.map(), m.port(), 3, line_at(env, *busy % kPcs, (*busy / kPcs) % 4, 50 + *busy % 7, 0), 0,
                         6, kIncr));
      ++*busy;
    }
  };
  for (uint64_t line : lines) {
    write_line(env, 0, 1, line, Strobe::kFull);
    TxnPtr partial = write_line(env, 0, 1, line, Strobe::kPartial);
    wait_done(env, partial);
    read_line(env, 0, 2, line);
  }
  env.port(helper).generator = nullptr;
  env.drain();
}

// PHY update at credit exhaustion
// A row-hit streak on one bank is the traffic for which the controller postpones refresh furthest.
TB_TEST(dr8_update_at_credit_end, kBothBuilds, 600000,
        "PHY updates held for the longest window (1,024 cycles) once a row-hit streak has run up the refresh debt, "
        "the last at the 4x rate; the refresh and timing checkers stay silent") {
  env.start();
  attach_streak(env);
  for (int round = 0; round < 3; round++) {
    const int64_t start = env.cycle();
    env.wait([&] { return env.pc(0).checker().current_debt() > 5.0 || env.cycle() - start > 10 * kRefi; },
             11 * kRefi, "refresh debt to build");

    // The last round runs at the 4x rate, where one window spans several refresh intervals
    if (round == 2) env.temp = 3;
    std::printf("progress: cycle %lld: PHY update on every PC, temp_i %d, PC 0 refresh debt %.2f\n",
                (long long)env.cycle(), env.temp, env.pc(0).checker().current_debt());
    std::vector<int> before;
    for (int pc = 0; pc < kPcs; pc++) {
      before.push_back(env.pc(pc).checker().upd_acks());
      env.pc(pc).request_update(env.cycle() + 1, kPhyUpdMax);
    }
    env.wait(
        [&] {
          for (int pc = 0; pc < kPcs; pc++)
            if (env.pc(pc).checker().upd_acks() == before[pc] || !env.pc(pc).update_idle()) return false;
          return true;
        },
        kPhyUpdAckLimit + kPhyUpdMax + 100, "PHY update acknowledge and release on every PC");
    std::printf("progress: cycle %lld: updates released, PC 0 refresh debt %.2f, highest so far %.2f\n",
                (long long)env.cycle(), env.pc(0).checker().current_debt(), env.pc(0).checker().max_debt());
    env.temp = 0;
  }
  detach_all(env);
  env.drain();
}

// Temperature rise with refreshes owed
TB_TEST(dr8_temperature_rise, kBothBuilds, 600000,
        "temp_i rises from 1x to 4x once a row-hit streak has run up the refresh debt, then falls and rises again; "
        "the refresh checker stays silent") {
  env.start();
  attach_streak(env);
  const int64_t start = env.cycle();
  env.wait([&] { return env.pc(0).checker().current_debt() > 5.0 || env.cycle() - start > 10 * kRefi; }, 11 * kRefi,
           "refresh debt to build");
  const int steps[4] = {3, 0, 2, 1};
  for (int code : steps) {
    std::printf("progress: cycle %lld: temp_i %d, PC 0 refresh debt %.2f\n", (long long)env.cycle(), code,
                env.pc(0).checker().current_debt());
    env.temp = code;
    env.run(kRefi);
  }
  std::printf("progress: cycle %lld: highest PC 0 refresh debt %.2f\n", (long long)env.cycle(),
              env.pc(0).checker().max_debt());
  detach_all(env);
  env.drain();
}

// Clean patrol scrub with a younger read
TB_TEST(dr9_clean_scrub_then_read, kBothBuilds, 300000,
        "patrol scrubs of a clean line while reads of the same line keep arriving; every read completes and the "
        "clean scrub writes nothing") {
  env.set_fill(Fill::kCodeword);
  env.start();
  const int row = 4321;
  const uint64_t line = line_at(env, 0, 0, row, 0);
  const DramAddr d = dram_of(env, line);
  TxnPtr first = write_line(env, 0, 1, line, Strobe::kFull);
  env.drain();
  wait_written(env, first);
  const int64_t writes_before = env.pc(0).writes_to(d.key());
  const int64_t reads_before = env.pc(0).reads();

  // Bank 0 and column 0 give the same PC-local line under both line layouts
  const uint32_t local = uint32_t(row) << 10;
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 48);
  std::printf("dr9: SCRUB_INTERVAL reads %u\n", env.apb_read(LK_RAS_SCRUB_INTERVAL));
  auto count = std::make_shared<int>(0);
  env.port(0).generator = [&env, line, count](AxiMaster& m) {
    if (*count < 600 && m.queued() + m.reads_outstanding() < 2 && env.rng().chance(0.3)) {
      m.submit(make_read(env.map(), m.port(), *count % 4, line, 0, 6, kIncr));
      ++*count;
    }
  };
  for (int k = 0; k < 40; k++) {
    env.apb_write(LK_RAS_SCRUB_ADDR(0), local);
    env.run(48);
  }
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 0);
  env.port(0).generator = nullptr;
  env.drain();
  const uint32_t scrubs = env.apb_read(LK_RAS_SCRUB_COUNT(0));
  std::printf("dr9: SCRUB_ADDR(0) reads 0x%06x after the last write of 0x%06x\n", env.apb_read(LK_RAS_SCRUB_ADDR(0)),
              local);
  std::printf("dr9: %u scrubs returned, %lld reads of the line done, %lld column reads in PC 0\n", scrubs,
              (long long)env.port(0).reads_done(), (long long)(env.pc(0).reads() - reads_before));
  check(scrubs >= 20, "fewer than 20 scrubs returned");
  check(env.pc(0).writes_to(d.key()) == writes_before, "a clean scrub wrote the line");
  read_line(env, 0, 1, line);
  env.drain();
}

// Refresh deadline inside a row-hit streak
TB_TEST(refresh_streak, kBothBuilds, 400000,
        "every port streams reads of one row of one bank for eleven refresh intervals; the streak is broken for "
        "refresh before the debt limit") {
  env.start();
  attach_streak(env);
  for (int k = 0; k < 11; k++) {
    env.run(kRefi);
    std::printf("progress: cycle %lld: PC 0 refresh debt %.2f, %d refreshes\n", (long long)env.cycle(),
                env.pc(0).checker().current_debt(), env.pc(0).checker().refreshes());
  }
  detach_all(env);
  env.drain();
}

// Transient errors on demand reads
TB_TEST(transient, kBothBuilds, 200000,
        "a two-bit transient error on the first read of a line is retried and returns OKAY with the data; a one-bit "
        "error is corrected in place") {
  env.set_fill(Fill::kCodeword);
  env.start();
  Rng& rng = env.rng();
  std::vector<uint64_t> lines;
  for (int k = 0; k < 24; k++) lines.push_back(line_at(env, k % kPcs, int(rng.range(0, 63)), 500 + k, k % 16));
  std::vector<TxnPtr> writes;
  for (uint64_t line : lines) writes.push_back(write_line(env, 0, 1, line, Strobe::kFull));
  env.drain();
  for (const TxnPtr& w : writes) wait_written(env, w);

  int retried = 0;
  for (size_t k = 0; k < lines.size(); k++) {
    const DramAddr d = dram_of(env, lines[k]);
    const bool double_error = k % 2 == 0;
    const int first = int(rng.range(0, 255));
    if (double_error) env.pc(d.pc).add_transient(d.key(), {first, int((first + rng.range(1, 255)) % 256)});
    else env.pc(d.pc).add_transient(d.key(), {int(rng.range(0, 575))});
    TxnPtr r = read_line(env, int(k % kPorts), 2, lines[k]);
    r->expect_resp = {kOkay};
    wait_done(env, r);
    const auto* log = env.pc(d.pc).read_log(d.key());
    int window = 0, ue = 0;
    if (log)
      for (const ReadRecord& rec : *log)
        if (rec.cycle > r->addr_cycle && rec.cycle < r->done_cycle) window++, ue += rec.ue;
    if (double_error) {
      retried += window == 2 && ue == 1;
      if (!(window == 2 && ue == 1))
        TB_FAIL("transient: read of line %09llx saw %d PHY reads (%d uncorrectable), expected one failed read and "
                "one retry",
                (unsigned long long)lines[k], window, ue);
    } else if (window != 1) {
      TB_FAIL("transient: read of line %09llx with a one-bit error saw %d PHY reads, expected 1",
              (unsigned long long)lines[k], window);
    }
  }
  std::printf("transient: %d of %zu double-error reads were retried\n", retried, lines.size() / 2);
}

// Timing register change under traffic
TB_TEST(timing_change, kBothBuilds, 400000,
        "a stricter timing set written and applied under random traffic; each PC applies it within 4,096 cycles "
        "and the checker enforces the new set from then on") {
  env.set_fill(Fill::kCodeword);
  env.start();
  TrafficCfg cfg;
  cfg.hot_lines = make_hot(env, 16);
  standard_ports(env, 1.0);
  for (int p = 0; p < kPorts; p++) attach(env, p, cfg, 1000000);
  env.run(3000);

  TimingParams slow;
  slow.rcd = 9;
  slow.rp = 9;
  slow.ras = 20;
  slow.rc = 29;
  slow.rrd_l = 3;
  slow.faw = 12;
  slow.ccd_l = 3;
  slow.wtr_l = 5;
  slow.rtw = 4;
  slow.wr = 10;
  slow.rtp = 4;
  slow.rfcpb = 100;
  slow.rrefd = 5;
  progress(env, "writing the timing shadow");
  env.timing_write(slow);
  env.apb_write(LK_CSR_TIMING_APPLY, 1);
  const int64_t applied = env.cycle();
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).checker().change_params(slow, kOpen);
  uint32_t pending = (1u << kPcs) - 1;
  while (pending) {
    const uint32_t status = env.apb_read(LK_CSR_TIMING_STATUS) & LK_CSR_TIMING_STATUS_PENDING_MASK;
    for (int pc = 0; pc < kPcs; pc++)
      if ((pending >> pc & 1) && !(status >> pc & 1)) {
        env.pc(pc).checker().confirm_params(env.cycle());
        std::printf("progress: cycle %lld: PC %d applied the new set within %lld cycles\n", (long long)env.cycle(),
                    pc, (long long)(env.cycle() - applied));
        pending &= ~(1u << pc);
      }
    if (env.cycle() - applied > 4096 + 64) {
      TB_FAIL("timing_change: PCs 0x%x did not apply the new set within 4,096 cycles", pending);
      break;
    }
  }
  env.run(6000);
  detach_all(env);
  env.drain();
  readback(env, cfg.hot_lines);
}

// Reset in mid-traffic
TB_TEST(reset_mid_traffic, kBothBuilds, 400000,
        "reset asserted twice in mid-traffic; READY stays low while the logic is in reset, an AR and an AW presented "
        "in the first cycle after rst_ni rises complete, and memory holds only written values") {
  env.set_fill(Fill::kCodeword);
  env.start();
  TrafficCfg cfg;
  cfg.hot_lines = make_hot(env, 16);
  standard_ports(env, 0.9);
  for (int round = 0; round < 2; round++) {
    for (int p = 0; p < kPorts; p++) attach(env, p, cfg, 1000000);
    env.run(2500 + 700 * round);
    detach_all(env);
    std::printf("progress: cycle %lld: reset in mid-traffic\n", (long long)env.cycle());
    env.apply_reset(5 + round);

    // Presented in the first cycle after rst_ni rises
    TxnPtr r = read_line(env, 0, 9, cfg.hot_lines[0]);
    TxnPtr w = write_line(env, kPorts - 1, 9, cfg.hot_lines[1], Strobe::kPartial);
    env.step();
    check(env.logic_in_reset(), "logic left reset before the second rising edge");
    wait_done(env, r, 20000);
    wait_done(env, w, 20000);
    std::printf("progress: cycle %lld: first AR accepted %lld cycles after rst_ni rose\n", (long long)env.cycle(),
                (long long)(r->addr_cycle - env.release_cycle()));
    check(r->addr_cycle >= env.release_cycle() + 2 && w->addr_cycle >= env.release_cycle() + 2,
          "a transfer was accepted while the logic was in reset");
    for (int p = 0; p < kPorts; p++) attach(env, p, cfg, kPorts == 2 ? 150 : 30);
    run_traffic(env, 200000);
    detach_all(env);
  }
  readback(env, cfg.hot_lines);
}

// Random traffic over a defect map
void defect_traffic(Env& env, const char* name, double ber) {
  env.set_fill(Fill::kCodeword);
  env.set_defects(DefectMap::named(name, ber));
  env.start();
  TrafficCfg cfg;
  cfg.window_base = 0x1000000;
  cfg.window_size = 256 << 10;
  cfg.hot = 0;
  cfg.lock = 0;
  standard_ports(env, 0.9);
  for (int p = 0; p < kPorts; p++) attach(env, p, cfg, kPorts == 2 ? 500 : 100);
  run_traffic(env, 400000);
  detach_all(env);
}

TB_TEST(defects_1e5, kReducedOnly, 500000,
        "random traffic over a window of 256 KiB with stuck and weak bits drawn at a bit-error rate of 1e-5") {
  defect_traffic(env, "ber1e-5", 1e-5);
}

TB_TEST(defects_1e4, kReducedOnly, 500000,
        "random traffic over a window of 256 KiB with stuck and weak bits drawn at a bit-error rate of 1e-4") {
  defect_traffic(env, "ber1e-4", 1e-4);
}

TB_TEST(defects_1e3, kReducedOnly, 500000,
        "random traffic over a window of 256 KiB with stuck and weak bits drawn at a bit-error rate of 1e-3; "
        "uncorrectable lines return SLVERR") {
  defect_traffic(env, "ber1e-3", 1e-3);
}

}  // namespace

// Column-slot use
void report_slots(Env& env, const char* what, double target) {
  const std::vector<double> use = env.slot_use();
  double low = 1, sum = 0;
  for (double u : use) {
    low = std::min(low, u);
    sum += u;
  }
  const double mean = sum / double(use.size());
  for (size_t pc = 0; pc < use.size(); pc++) std::printf("slots: PC %zu %.1f%%\n", pc, 100 * use[pc]);
  const bool met = low >= target;
  std::printf("target: column-slot use on %s over %lld cycles: min %.1f%%, mean %.1f%% (target at least %.0f%%) %s\n",
              what, (long long)env.pc(0).checker().window_cycles(env.cycle()), 100 * low, 100 * mean, 100 * target,
              met ? "MET" : "MISS");
  if (!met) TB_FAIL("target MISS: column-slot use on %s, min %.1f%% below %.0f%%", what, 100 * low, 100 * target);
  else Report::get().pass_check();
}

void perf_start(Env& env) {
  // Preload codewords, because a read of a random power-up line is uncorrectable and read twice
  env.set_fill(Fill::kCodeword);
  env.start();
}

PerfWindow perf_measure(Env& env, const std::function<uint64_t(int port, int64_t n)>& address, const char* what,
                        double target, int64_t warmup, int64_t window) {
  for (int p = 0; p < kPorts; p++) {
    env.port(p).cfg = MasterCfg{};
    auto n = std::make_shared<int64_t>(0);
    env.port(p).generator = [&env, n, address](AxiMaster& m) {
      while (m.queued() < 16) {
        m.submit(make_read(env.map(), m.port(), int(*n % 16), address(m.port(), *n), 0, 6, kIncr));
        ++*n;
      }
    };
  }
  env.run(warmup);
  progress(env, "warm-up done, measuring");
  PerfWindow result;
  for (int pc = 0; pc < kPcs; pc++) result.refreshes.push_back(-env.pc(pc).checker().refreshes());
  env.start_windows();
  env.run(window);
  result.use = env.slot_use();
  for (int pc = 0; pc < kPcs; pc++) result.refreshes[pc] += env.pc(pc).checker().refreshes();
  int64_t outstanding = 0;
  for (int p = 0; p < kPorts; p++) outstanding += env.port(p).reads_outstanding();
  std::printf("perf: %lld reads outstanding over all ports at the end of the window\n", (long long)outstanding);
  report_slots(env, what, target);
  detach_all(env);
  env.drain();
  return result;
}

namespace {

void perf_run(Env& env, const std::function<uint64_t(int port, int64_t n)>& address, const char* what,
              double target) {
  perf_start(env);
  perf_measure(env, address, what, target, 3000, 20000);
}

TB_TEST(perf_stream, kFullOnly, 200000,
        "column-slot use on streaming 64-byte reads, eight ports with 64 reads outstanding each, refresh running") {
  // Each port streams from its own random base, so the ports do not walk the banks in lock-step
  auto bases = std::make_shared<std::vector<uint64_t>>();
  const uint64_t lines = env.map().capacity() / 64;
  for (int p = 0; p < kPorts; p++) {
    bases->push_back((env.rng().next() % (lines / 2)) * 64);
    std::printf("perf: port %d streams from 0x%09llx\n", p, (unsigned long long)bases->back());
  }
  perf_run(
      env, [bases](int port, int64_t n) { return (*bases)[port] + uint64_t(n) * 64; }, "streaming 64-byte reads",
      0.85);
}

TB_TEST(perf_random, kFullOnly, 200000,
        "column-slot use on uniform random 64-byte reads over all banks, eight ports with 64 reads outstanding "
        "each, refresh running") {
  auto rng = std::make_shared<Rng>(env.seed() * 31 + 7);
  const uint64_t lines = env.map().capacity() / 64;
  perf_run(
      env, [rng, lines](int, int64_t) { return (rng->next() % lines) * 64; }, "uniform random reads", 0.65);
}

// Idle read latency
// Per-bank refresh walks the banks in turn, so a bank half a turn away from the last REFPB, in another SID, has
// no refresh in its way for the next few hundred cycles.
int quiet_bank(Env& env, int pc, int group_offset) {
  const Cmd& last = env.pc(pc).checker().last_refpb();
  const int from = last.valid() ? last.bank : 0;
  return (from + 32 + 4 * group_offset) % 64;
}

TB_TEST(latency, kBothBuilds, 200000,
        "idle read latency to a closed bank and to a bank open on another row, AR handshake to first R beat minus "
        "RL (target at most 30 cycles, samples with a refresh in their SID not counted)") {
  env.set_fill(Fill::kCodeword);
  env.start();
  env.run(200);

  // A refresh that reaches the SID while the read is under way makes it no longer an idle read
  struct Sample {
    int64_t latency;
    bool refresh;
  };
  auto measure = [&](uint64_t addr, const std::function<void()>& before) {
    const DramAddr d = dram_of(env, addr);
    if (before) before();
    const int64_t refreshes = env.pc(d.pc).checker().sid_refreshes(d.sid());
    TxnPtr r = read_line(env, 0, 3, addr);
    wait_done(env, r);
    return Sample{env.port(0).last_first_beat_latency() - kPhyRl,
                  env.pc(d.pc).checker().sid_refreshes(d.sid()) != refreshes};
  };
  auto note = [](const Sample& s) { return s.refresh ? " (refresh in its SID, not counted)" : ""; };

  int64_t closed_worst = -1;
  for (int k = 0; k < 12; k++) {
    const int idle = k < 8 ? 20 : 400;
    env.run(idle);
    const int pc = k % kPcs;
    const Sample s = measure(line_at(env, pc, quiet_bank(env, pc, k % 4), 1000 + k, k), nullptr);
    std::printf("latency: closed bank, %d idle cycles before: %lld%s\n", idle, (long long)s.latency, note(s));
    if (!s.refresh) closed_worst = std::max(closed_worst, s.latency);
  }

  // Conflict: a read of another row just after the first read's column command reaches the PHY
  int64_t conflict_worst = -1;
  for (int k = 0; k < 14; k++) {
    const int offset = k % 7;
    env.run(100);
    const int bank = quiet_bank(env, 0, k % 4);
    bool open_other = false;
    const Sample s = measure(line_at(env, 0, bank, 21, 1), [&] {
      TxnPtr first = read_line(env, 0, 2, line_at(env, 0, bank, 20, 1));
      env.wait([&] { return env.pc(0).checker().bank_open(bank); }, 2000, "first read's ACT");
      env.wait(
          [&] {
            const auto* log = env.pc(0).read_log(DramAddr{0, bank, 20, 1}.key());
            return log && !log->empty() && log->back().cycle > first->addr_cycle;
          },
          2000, "first read's column command");
      env.run(offset);
      open_other = env.pc(0).checker().bank_open(bank) && env.pc(0).checker().bank_row(bank) == 20;
    });
    std::printf("latency: row conflict, AR %d cycles after the first read's column command, bank %s: %lld%s\n",
                offset, open_other ? "open on the other row" : "already closed", (long long)s.latency, note(s));
    if (open_other && !s.refresh) conflict_worst = std::max(conflict_worst, s.latency);
  }
  env.drain();

  auto verdict = [](const char* what, int64_t worst) {
    if (worst < 0) {
      TB_FAIL("latency: no %s sample without refresh in its way, so the target was not measured", what);
      return;
    }
    const bool met = worst <= 30;
    std::printf("target: %s read latency %lld cycles (target at most 30) %s\n", what, (long long)worst,
                met ? "MET" : "MISS");
    if (!met) TB_FAIL("target MISS: %s read latency %lld cycles", what, (long long)worst);
    else Report::get().pass_check();
  };
  verdict("idle closed-bank", closed_worst);
  verdict("row-conflict", conflict_worst);
}

// Register access with the PSLVERR that the chapter asks for
void apb_expect(const Env& env, bool error, bool expect_error, uint32_t addr, const char* op, const std::string& what) {
  if (error != expect_error)
    TB_FAIL("cycle %lld: APB %s of 0x%04x (%s): PSLVERR %s, expected %s", (long long)env.cycle(), op, addr,
            what.c_str(), error ? "set" : "clear", expect_error ? "set" : "clear");
  else Report::get().pass_check();
}

uint32_t reg_read(Env& env, uint32_t addr, bool expect_error, const std::string& what) {
  bool error = false;
  const uint32_t value = env.apb_read(addr, &error);
  apb_expect(env, error, expect_error, addr, "read", what);
  return value;
}

void reg_write(Env& env, uint32_t addr, uint32_t data, bool expect_error, const std::string& what,
               uint8_t strb = 0xf) {
  bool error = false;
  env.apb_write(addr, data, &error, strb);
  apb_expect(env, error, expect_error, addr, "write", what);
}

void expect_value(const Env& env, uint32_t seen, uint32_t expected, uint32_t addr, const std::string& what) {
  if (seen != expected)
    TB_FAIL("cycle %lld: register 0x%04x (%s): read 0x%08x, expected 0x%08x", (long long)env.cycle(), addr,
            what.c_str(), seen, expected);
  else Report::get().pass_check();
}

uint32_t expect_reg(Env& env, uint32_t addr, uint32_t expected, const std::string& what) {
  const uint32_t seen = env.apb_read(addr);
  expect_value(env, seen, expected, addr, what);
  return seen;
}

std::string repo_file(const std::string& relative) {
  std::string self = __FILE__;

  // Resolve a relative source path against the build folder, which holds the executable
  // ccache with a base directory compiles the sources under relative paths from that folder.
  if (!self.empty() && self[0] != '/') {
    char exe[4096];
    const ssize_t length = readlink("/proc/self/exe", exe, sizeof(exe) - 1);
    if (length > 0) {
      const std::string path(exe, size_t(length));
      self = path.substr(0, path.rfind('/') + 1) + self;
    }
  }
  const std::string tail = "dv/tb/tests.cpp";
  const size_t at = self.rfind(tail);
  return (at == std::string::npos ? std::string("./") : self.substr(0, at)) + relative;
}

// One register of the chapter at one index
struct RegInstance {
  const RegSpec* reg;
  std::map<std::string, uint32_t> index;
  uint32_t addr;
  bool present;  // a per-PC index that the build has
  std::string label;
};

// Registers of the chapter under walk, for index ranges given once for several registers
const std::vector<RegSpec>* walk_registers = nullptr;

// Index range of a register: from its own description, else from the last register of its window before it
// that gives one for the same index, else 4 words or 8 PCs, profiles and elements
std::pair<uint32_t, uint32_t> index_range(const RegSpec& reg, const std::string& var) {
  auto own = reg.range.find(var);
  if (own != reg.range.end()) return own->second;
  std::pair<uint32_t, uint32_t> found{0, var == "w" ? 3u : 7u};
  if (!walk_registers) return found;
  for (const RegSpec& other : *walk_registers) {
    if (&other == &reg) break;
    auto it = other.range.find(var);
    if (other.window == reg.window && it != other.range.end()) found = it->second;
  }
  return found;
}

std::vector<RegInstance> instances_of(const RegSpec& reg) {
  std::vector<RegInstance> list;
  std::vector<std::map<std::string, uint32_t>> indices = {{}};
  for (const std::string& var : reg.vars) {
    const auto [low, high] = index_range(reg, var);
    std::vector<std::map<std::string, uint32_t>> next;
    for (const auto& partial : indices)
      for (uint32_t k = low; k <= high; k++) {
        auto index = partial;
        index[var] = k;
        next.push_back(index);
      }
    indices = next;
  }
  for (const auto& index : indices) {
    RegInstance inst{&reg, index, reg.offset(index), true, reg.name};
    if (!index.empty()) {
      inst.label += "(";
      bool first = true;
      for (const std::string& var : reg.vars) {
        inst.label += (first ? "" : ", ") + std::to_string(index.at(var));
        first = false;
      }
      inst.label += ")";
    }
    if (index.count("n") && index.at("n") >= uint32_t(kPcs)) inst.present = false;
    list.push_back(inst);
  }
  return list;
}

std::string access_of(const RegInstance& inst) {
  const std::string& access = inst.reg->access;
  if (access.rfind("RW (p = 1 to 6)", 0) == 0) {
    const uint32_t p = inst.index.at("p");
    return p >= 1 && p <= 6 ? "RW" : "RO";
  }
  return access;
}

uint32_t profile_mask_reset(uint32_t profile, uint32_t word) {
  return profile == 7 || word == 0 ? 0xffffffffu : 0u;
}

// Reset value from the chapter, or false where it gives none
bool reset_of(const RegInstance& inst, uint32_t& value) {
  const RegSpec& reg = *inst.reg;
  if (reg.name == "BUILD") {
    value = uint32_t(kPorts) | uint32_t(kPcs) << 8;
    return true;
  }
  if (reg.name == "PROFILE_MASK") {
    value = profile_mask_reset(inst.index.at("p"), inst.index.at("w"));
    return true;
  }
  if (reg.name == "PROFILE_REFCOUNT") {
    value = inst.index.at("p") == 0 ? uint32_t(AddrMap::kRegions * kPcs) : 0;
    return true;
  }
  if (reg.reset_known()) {
    value = reg.reset();
    return true;
  }
  return parse_number(reg.reset_text, value) && (reg.fields.empty() || reg.irq_fields);
}

void add_irq_fields(RegChapter& chapter) {
  for (RegSpec& reg : chapter.regs) {
    if (!reg.irq_fields) continue;
    const auto& sources = reg.window == "RAS" ? chapter.ras_irqs : chapter.csr_irqs;
    for (const IrqSource& s : sources) reg.fields.push_back(RegField{s.name, s.bit, 1, 0, true});
    if (sources.empty()) chapter.problems.push_back("register " + reg.name + ": no interrupt source table");
  }
}

// Header and chapter must describe the same registers, fields and resets
void cross_check(const RegChapter& chapter, const HeaderMacros& header) {
  std::set<std::string> used;
  auto value_of = [&](const std::string& name, const std::vector<uint64_t>& args, uint64_t& out) {
    used.insert(name);
    if (!header.has(name)) return false;
    if (!header.value(name, args, out)) {
      TB_FAIL("header: cannot evaluate %s", name.c_str());
      return false;
    }
    return true;
  };
  auto mismatch = [](const std::string& what, uint64_t header_value, uint64_t chapter_value) {
    TB_FAIL("header and register chapter disagree on %s: header 0x%llx, chapter 0x%llx", what.c_str(),
            (unsigned long long)header_value, (unsigned long long)chapter_value);
  };

  for (const RegSpec& reg : chapter.regs) {
    const std::string name = reg.header_name();

    // Compare offsets at every index
    if (!header.has(name)) {
      TB_FAIL("register %s (0x%04x) of the register chapter has no %s in the header", reg.name.c_str(), reg.base,
              name.c_str());
    } else {
      for (const RegInstance& inst : instances_of(reg)) {
        std::vector<uint64_t> args;
        for (const std::string& var : reg.vars) args.push_back(inst.index.at(var));
        uint64_t addr = 0;
        if (!value_of(name, args, addr)) TB_FAIL("header: %s takes %zu arguments", name.c_str(), args.size());
        else if (addr != inst.addr) mismatch("the offset of " + inst.label, addr, inst.addr);
        else Report::get().pass_check();
      }
    }

    // Compare fields
    std::string field_prefix = name;
    if (reg.irq_fields) field_prefix = "LK_" + reg.window + "_IRQ";
    if (reg.per_pc_fields) {
      for (int pc = 0; pc < 8; pc++) {
        uint64_t shift = 0, mask = 0;
        if (!value_of(name + "_PC_SHIFT", {uint64_t(pc)}, shift) || !value_of(name + "_PC_MASK", {uint64_t(pc)}, mask))
          TB_FAIL("header: %s_PC_SHIFT or _PC_MASK missing", name.c_str());
        else if (shift != uint64_t(2 * pc) || mask != (uint64_t{3} << (2 * pc)))
          mismatch(reg.name + " field of PC " + std::to_string(pc), mask, uint64_t{3} << (2 * pc));
        else Report::get().pass_check();
      }
    } else {
      for (const RegField& f : reg.fields) {
        if (f.name.empty()) continue;
        uint64_t shift = 0, mask = 0;
        const std::string base = field_prefix + "_" + f.name;
        if (!value_of(base + "_SHIFT", {}, shift) || !value_of(base + "_MASK", {}, mask)) {
          TB_FAIL("field %s.%s of the register chapter has no %s_SHIFT and _MASK in the header", reg.name.c_str(),
                  f.name.c_str(), base.c_str());
          continue;
        }
        if (shift != uint64_t(f.lsb)) mismatch("the shift of " + reg.name + "." + f.name, shift, f.lsb);
        else if (mask != f.mask()) mismatch("the mask of " + reg.name + "." + f.name, mask, f.mask());
        else Report::get().pass_check();
      }
    }

    // Compare reset values
    uint64_t header_reset = 0;
    const RegInstance first = instances_of(reg).front();
    uint32_t chapter_reset = 0;
    const bool known = reset_of(first, chapter_reset);
    if (reg.name == "PROFILE_MASK") {
      for (const RegInstance& inst : instances_of(reg)) {
        uint64_t v = 0;
        if (!value_of("LK_PROFILE_MASK_RESET", {inst.index.at("p"), inst.index.at("w")}, v))
          TB_FAIL("header: LK_PROFILE_MASK_RESET missing");
        else if (v != profile_mask_reset(inst.index.at("p"), inst.index.at("w")))
          mismatch("the reset of " + inst.label, v, profile_mask_reset(inst.index.at("p"), inst.index.at("w")));
        else Report::get().pass_check();
      }
    } else if (value_of(name + "_RESET", {}, header_reset)) {
      if (!known) TB_FAIL("header gives %s_RESET but the register chapter gives no reset", name.c_str());
      else if (header_reset != chapter_reset) mismatch("the reset of " + reg.name, header_reset, chapter_reset);
      else Report::get().pass_check();
    } else if (known && reg.name != "BUILD" && reg.name != "PROFILE_REFCOUNT") {
      std::printf("note: header has no %s_RESET; the register chapter gives 0x%08x\n", name.c_str(), chapter_reset);
    }
  }

  // Check header constants that are not registers against the chapter
  const std::map<std::string, uint64_t> constants = {
      {"LK_CSR_BASE", 0x0000},          {"LK_RAS_BASE", 0x1000},         {"LK_DEFECT_BASE", 0x2000},
      {"LK_WINDOW_SIZE", 0x1000},       {"LK_POWER_ACTIVE", 0},          {"LK_POWER_PDN", 1},
      {"LK_POWER_SREF", 2},             {"LK_POWER_WAKE", 3},            {"LK_MAP_GRANULE_MAX", 6},
      {"LK_MAP_CARVE_K_MAX", 1024},     {"LK_MAP_ORDER_GROUP_LOW", 0},   {"LK_MAP_ORDER_COLUMN_LOW", 1},
      {"LK_SCHED_WR_HIGH_MAX", 32},     {"LK_ECC_E_MAX", 3},             {"LK_RAS_LOG_DEPTH", 16},
      {"LK_RAS_LOG_TYPE_CE", 0},        {"LK_RAS_LOG_TYPE_UE", 1},       {"LK_RAS_LOG_TYPE_POISON", 2},
      {"LK_PROFILES", 8},               {"LK_PROFILE_WORDS", 4},         {"LK_REGIONS_PER_PC", 1024},
      {"LK_SELECT_NONE", 0},            {"LK_SELECT_EMPTY", 1},          {"LK_SELECT_SOLVED", 2},
      {"LK_SELECT_UNPROTECTABLE", 3},   {"LK_SELECT_OVERFLOWED", 4},     {"LK_SELECT_SOLVE_FAILED", 5},
      {"LK_MARCH_W0", 0},               {"LK_MARCH_W1", 1},              {"LK_MARCH_R0", 2},
      {"LK_MARCH_R1", 3}};
  for (const auto& [name, expected] : constants) {
    uint64_t v = 0;
    if (!value_of(name, {}, v)) TB_FAIL("header: constant %s missing", name.c_str());
    else if (v != expected) mismatch(name, v, expected);
    else Report::get().pass_check();
  }

  // Check header constants whose values the chapter gives in prose or in a table
  struct ProseConstant {
    const char* name;
    const char* pattern;
    int group;
  };
  const ProseConstant prose[] = {
      {"LK_SELECT_REFUSED", R"(Selection outcomes[\s\S]*?\* - (\d+) - refused -)", 1},
      {"LK_BOOT_IDLE", R"(Boot steps[\s\S]*?\* - (\d+) - idle -)", 1},
      {"LK_BOOT_MARCH", R"(Boot steps[\s\S]*?\* - (\d+) - march -)", 1},
      {"LK_BOOT_SELECT", R"(Boot steps[\s\S]*?\* - (\d+) - select -)", 1},
      {"LK_BOOT_FILL", R"(Boot steps[\s\S]*?\* - (\d+) - fill -)", 1},
      {"LK_RAS_LOG_REQ_HOST_RD", R"(Request kinds[\s\S]*?\* - (\d+) - host read\b)", 1},
      {"LK_RAS_LOG_REQ_HOST_WR", R"(Request kinds[\s\S]*?\* - (\d+) - host write\b)", 1},
      {"LK_RAS_LOG_REQ_HOST_RMW", R"(Request kinds[\s\S]*?\* - (\d+) - partial write\b)", 1},
      {"LK_RAS_LOG_REQ_CB_FILL", R"(Request kinds[\s\S]*?\* - (\d+) - check-column fill\b)", 1},
      {"LK_RAS_LOG_REQ_CB_WB", R"(Request kinds[\s\S]*?\* - (\d+) - check-column writeback\b)", 1},
      {"LK_RAS_LOG_REQ_SCRUB", R"(Request kinds[\s\S]*?\* - (\d+) - scrub\b)", 1},
      {"LK_RAS_LOG_REQ_MIGRATE", R"(Request kinds[\s\S]*?\* - (\d+) - migration\b)", 1},
      {"LK_RAS_LOG_REQ_MAINT_RD", R"(Request kinds[\s\S]*?\* - (\d+) - maintenance read\b)", 1},
      {"LK_RAS_LOG_REQ_MAINT_WR", R"(Request kinds[\s\S]*?\* - (\d+) - maintenance write\b)", 1},
      {"LK_RAS_LOG_REQ_RAW_RD", R"(Request kinds[\s\S]*?\* - (\d+) - raw read\b)", 1},
      {"LK_RAS_LOG_REQ_RAW_WR", R"(Request kinds[\s\S]*?\* - (\d+) - raw write\b)", 1},
      {"LK_RAS_SUSPECT_DEPTH", R"(keeps a suspect table of (\d+) words)", 1},
      {"LK_RAS_MIGRATE_LINES", R"(walks the region's ([\d,]+) lines)", 1},
      {"LK_RAS_MIGRATE_IN_FLIGHT_MAX", R"(At most (\d+) lines are in flight)", 1}};
  for (const ProseConstant& c : prose) {
    uint64_t v = 0;
    if (!value_of(c.name, {}, v)) continue;
    std::smatch m;
    const std::string text = std::regex_replace(chapter.text, std::regex(R"(\s+)"), " ");
    if (!std::regex_search(text, m, std::regex(c.pattern))) {
      TB_FAIL("header defines %s, and the register chapter gives no value for it", c.name);
      continue;
    }
    std::string digits = m[c.group];
    digits.erase(std::remove(digits.begin(), digits.end(), ','), digits.end());
    const uint64_t expected = std::strtoull(digits.c_str(), nullptr, 10);
    if (v != expected) mismatch(c.name, v, expected);
    else Report::get().pass_check();
  }

  // Check the operation slots of a march element, bits 9 + 2 k to 8 + 2 k
  if (header.has("LK_DEFECT_MARCH_ELEMENT_OP_SHIFT"))
    for (uint64_t op = 0; op < 6; op++) {
      uint64_t shift = 0;
      if (!value_of("LK_DEFECT_MARCH_ELEMENT_OP_SHIFT", {op}, shift) || shift != 8 + 2 * op)
        mismatch("the shift of march operation " + std::to_string(op), shift, 8 + 2 * op);
      else Report::get().pass_check();
    }

  // Report header definitions that the chapter lacks, once per register
  std::vector<std::string> unknown;
  for (const std::string& name : header.names()) {
    if (name.rfind("LK_", 0) != 0 || used.count(name) || name == "LK_HBMC_REGS_H") continue;
    bool known_prefix = false;
    for (const std::string& u : unknown) known_prefix |= name.rfind(u + "_", 0) == 0;
    if (known_prefix) continue;
    unknown.push_back(name);
    TB_FAIL("header defines %s, which the register chapter does not describe", name.c_str());
  }
}

// Legal values for registers whose writes have rules
uint32_t legalize(const RegSpec& reg, uint32_t value) {
  auto field = [&](const char* name) -> const RegField* {
    for (const RegField& f : reg.fields)
      if (f.name == name) return &f;
    return nullptr;
  };
  auto get = [&](const RegField* f) { return (value & f->mask()) >> f->lsb; };
  auto put = [&](const RegField* f, uint32_t v) { value = (value & ~f->mask()) | ((v << f->lsb) & f->mask()); };
  if (reg.name == "MAP_CFG") {
    if (get(field("GRANULE")) > LK_MAP_GRANULE_MAX) put(field("GRANULE"), LK_MAP_GRANULE_MAX);
    if (get(field("CARVE_K")) > LK_MAP_CARVE_K_MAX) put(field("CARVE_K"), LK_MAP_CARVE_K_MAX);
  } else if (reg.name.rfind("TIMING", 0) == 0 && reg.name.size() == 7) {
    for (const RegField& f : reg.fields) {
      if (get(&f) == 0) put(&f, 1);
      if (f.name == "CCD_L" && get(&f) < 2) put(&f, 2);
    }
  } else if (reg.name == "SCHED_CFG") {
    const RegField* high = field("WR_HIGH");
    const RegField* low = field("WR_LOW");
    if (get(field("AGE_CAP")) == 0) put(field("AGE_CAP"), 1);
    if (get(high) > LK_SCHED_WR_HIGH_MAX) put(high, LK_SCHED_WR_HIGH_MAX);
    if (get(high) == 0) put(high, 1);
    if (get(low) >= get(high)) put(low, get(high) - 1);
  } else if (reg.name == "MAINT_CFG") {
    if (get(field("AGE_CAP")) == 0) put(field("AGE_CAP"), 1);
  } else if (reg.name == "ECC_CFG") {
    if (get(field("E")) > LK_ECC_E_MAX) put(field("E"), LK_ECC_E_MAX);
  } else if (reg.name == "ASSIGN") {
    put(field("PC"), get(field("PC")) % kPcs);
    put(field("PROFILE"), 0);
  }
  return value;
}

// Registers that hardware changes while the block is idle
bool volatile_register(const std::string& name) { return name == "POWER_STATUS" || name == "IDLE_STATUS"; }

// Registers whose write effects the walk knows; others are read but not written
bool walk_may_write(const std::string& name) {
  static const std::set<std::string> known = {
      "INIT_CTRL",     "MAP_CFG",        "TIMING0",        "TIMING1",    "TIMING2",         "TIMING3",
      "TIMING4",       "TIMING5",        "TIMING6",        "TIMING_APPLY", "SCHED_CFG",     "REFRESH_CFG",
      "POWER_CFG",     "PD_IDLE",        "SR_IDLE",        "ECC_CFG",    "IRQ_STATUS",      "IRQ_ENABLE",
      "MAINT_CFG",     "CCOL_IDLE",
      "RAS_IRQ_STATUS", "RAS_IRQ_ENABLE", "CE_THRESHOLD",  "SCRUB_INTERVAL", "CE_COUNT",    "UE_COUNT",
      "SCRUB_ADDR",    "SCRUB_COUNT",    "LOG_DROPPED",    "LOG_POP",    "PROFILE_MASK",    "ASSIGN_SLOT",
      "ASSIGN"};
  return known.count(name) != 0;
}

// Register walk from the chapter and the header
TB_TEST(register_walk, kBothBuilds, 200000,
        "every register of the register chapter through APB: reset values, masks, read-only, W1C and command "
        "registers, PSLVERR for unmapped and misaligned addresses and for each rule; the header must match the "
        "chapter") {
  env.wait_for_init = false;
  RegChapter chapter = read_chapter(repo_file("doc/registers.rst"));
  HeaderMacros header;
  if (!header.load(repo_file("sw/lk_hbmc_regs.h"))) TB_FAIL("cannot read the register header");
  add_irq_fields(chapter);
  walk_registers = &chapter.regs;
  for (const std::string& problem : chapter.problems) TB_FAIL("register chapter: %s", problem.c_str());
  std::printf("register_walk: %zu registers, %zu and %zu interrupt sources in the chapter, %zu header definitions\n",
              chapter.regs.size(), chapter.csr_irqs.size(), chapter.ras_irqs.size(), header.names().size());
  check(chapter.regs.size() > 40, "fewer than 40 registers read from the register chapter");
  cross_check(chapter, header);
  progress(env, "header and chapter compared");

  std::vector<RegInstance> all;
  for (const RegSpec& reg : chapter.regs)
    for (const RegInstance& inst : instances_of(reg)) all.push_back(inst);

  // Read status registers first, before init can finish
  env.start();
  const int64_t released = env.cycle();
  std::stable_partition(all.begin(), all.end(), [](const RegInstance& inst) {
    const std::string& n = inst.reg->name;
    return n == "INIT_STATUS" || n == "POWER_STATUS" || n == "ASSIGN_STATUS" || n == "IRQ_RAW" || n == "IRQ_STATUS";
  });

  // Check reset values and reserved bits
  progress(env, "reset values");
  for (const RegInstance& inst : all) {
    const uint32_t value = reg_read(env, inst.addr, !inst.present, inst.label);
    if (!inst.present) continue;
    uint32_t expected = 0;
    if (reset_of(inst, expected)) expect_value(env, value, expected, inst.addr, inst.label + " after reset");
    const uint32_t mask = inst.reg->fields.empty() ? 0xffffffffu : inst.reg->field_mask();
    if (value & ~mask) TB_FAIL("register 0x%04x (%s): reserved bits read 0x%08x", inst.addr, inst.label.c_str(), value);
  }
  std::printf("progress: cycle %lld: reset values read within %lld cycles of reset release\n", (long long)env.cycle(),
              (long long)(env.cycle() - released));

  // Write the defect unit while it is busy after reset
  progress(env, "writes while ASSIGN_STATUS.BUSY is set");
  check(env.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_BUSY_MASK,
        "ASSIGN_STATUS.BUSY clear before 1,024 cycles after reset");
  reg_write(env, LK_DEFECT_PROFILE_MASK(1, 1), 0x5u, true, "PROFILE_MASK(1, 1) while BUSY");
  reg_write(env, LK_DEFECT_ASSIGN, 0, true, "ASSIGN while BUSY");
  expect_reg(env, LK_DEFECT_PROFILE_MASK(1, 1), 0, "PROFILE_MASK(1, 1) after a refused write");
  env.wait([&] { return (env.apb_read(LK_DEFECT_ASSIGN_STATUS) & 1) == 0; }, 2000, "ASSIGN_STATUS.BUSY to clear");
  const int64_t busy_for = env.cycle() - released;
  std::printf("progress: cycle %lld: ASSIGN_STATUS.BUSY cleared about %lld cycles after reset\n",
              (long long)env.cycle(), (long long)busy_for);
  check(busy_for >= 1024 - 8 && busy_for <= 1024 + 16, "ASSIGN_STATUS.BUSY was not set for 1,024 cycles");

  // Check init, idle, power and temperature status
  env.wait([&] { return env.apb_read(LK_CSR_INIT_STATUS) == (1u << kPcs) - 1; }, 4000, "INIT_STATUS of every PC");
  check(env.apb_read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_INIT_DONE_MASK, "IRQ_RAW.INIT_DONE not set after init");
  expect_reg(env, LK_CSR_IDLE_STATUS, ((1u << kPcs) - 1) | ((1u << kPorts) - 1) << 8, "IDLE_STATUS with no traffic");
  const uint32_t power = env.apb_read(LK_CSR_POWER_STATUS);
  check(kPcs == 8 || (power >> (2 * kPcs)) == 0, "POWER_STATUS bits of PCs that the build does not have are set");
  for (int code = 3; code >= 0; code--) {
    env.temp = code;
    env.run(4);
    expect_reg(env, LK_CSR_TEMP, uint32_t(code), "TEMP");
  }

  // Check each access type
  progress(env, "access types");
  Rng& rng = env.rng();
  for (const RegInstance& inst : all) {
    if (!inst.present) {
      reg_write(env, inst.addr, 0, true, inst.label + " of a PC that the build does not have");
      continue;
    }
    const RegSpec& reg = *inst.reg;
    const std::string access = access_of(inst);
    const uint32_t mask = reg.fields.empty() ? 0xffffffffu : reg.field_mask();
    const uint32_t before = env.apb_read(inst.addr);
    if (access != "RO" && !walk_may_write(reg.name)) {
      std::printf("note: %s (%s) not written, because the walk does not know the effect of its writes\n",
                  inst.label.c_str(), access.c_str());
      continue;
    }
    if (access == "RO") {
      reg_write(env, inst.addr, ~before, true, inst.label + " (RO)");
      if (!volatile_register(reg.name))
        expect_reg(env, inst.addr, before, inst.label + " after a write to RO");
    } else if (access == "RW" || access == "RWH" || access.rfind("RW/", 0) == 0) {
      const uint32_t patterns[3] = {0xffffffffu, uint32_t(rng.next()), 0};
      for (uint32_t pattern : patterns) {
        const uint32_t value = legalize(reg, pattern);
        reg_write(env, inst.addr, value, false, inst.label);
        expect_reg(env, inst.addr, legalize(reg, value) & mask, inst.label + " read back");
        if (reg.name == "PROFILE_MASK")
          expect_reg(env, LK_CSR_PROFILE_MASK(inst.index.at("p"), inst.index.at("w")), value,
                     inst.label + " installed");
      }
      reg_write(env, inst.addr, before, false, inst.label + " restored");
      if (reg.name == "MAP_CFG")
        env.wait([&] { return env.apb_read(LK_CSR_MAP_STATUS) == 0; }, 4000, "MAP_CFG apply after the walk");
    } else if (access == "W1C") {
      reg_write(env, inst.addr, 0, false, inst.label + " (W1C, zero)");
      expect_reg(env, inst.addr, before, inst.label + " after writing zero");
    } else if (access == "CMD") {
      expect_value(env, before, 0, inst.addr, inst.label + " (CMD) reads as zero");
      reg_write(env, inst.addr, 0, false, inst.label + " (CMD, zero)");
      reg_write(env, inst.addr, 1, false, inst.label + " (CMD)");
      expect_reg(env, inst.addr, 0, inst.label + " (CMD) reads as zero after a write");
      if (reg.name == "TIMING_APPLY")
        env.wait([&] { return env.apb_read(LK_CSR_TIMING_STATUS) == 0; }, 4096 + 64, "TIMING_APPLY of the walk");
    } else {
      TB_FAIL("register %s: access type '%s' is not one of the chapter's types", inst.label.c_str(), access.c_str());
    }
  }

  // Check the effects of the command writes
  check(env.apb_read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_TIMING_APPLIED_MASK, "IRQ_RAW.TIMING_APPLIED not set by the walk");
  check(env.apb_read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_MAP_APPLIED_MASK, "IRQ_RAW.MAP_APPLIED not set by the walk");
  expect_reg(env, LK_RAS_LOG_STATUS, 0, "LOG_STATUS after LOG_POP of an empty log");
  expect_reg(env, LK_CSR_INIT_STATUS, (1u << kPcs) - 1, "INIT_STATUS after INIT_CTRL.START was cleared");

  // Break the rule of each register
  progress(env, "writes that break a rule");
  struct Refused {
    uint32_t addr;
    uint32_t value;
    std::string what;
  };
  std::vector<Refused> refused = {
      {LK_CSR_MAP_CFG, 7u << LK_CSR_MAP_CFG_GRANULE_SHIFT, "MAP_CFG.GRANULE = 7"},
      {LK_CSR_MAP_CFG, 1025u << LK_CSR_MAP_CFG_CARVE_K_SHIFT, "MAP_CFG.CARVE_K = 1025"},
      {LK_CSR_TIMING2, (LK_CSR_TIMING2_RESET & ~LK_CSR_TIMING2_CCD_L_MASK) | 1u << LK_CSR_TIMING2_CCD_L_SHIFT,
       "TIMING2.CCD_L = 1"},
      {LK_CSR_SCHED_CFG, LK_CSR_SCHED_CFG_RESET & ~LK_CSR_SCHED_CFG_AGE_CAP_MASK, "SCHED_CFG.AGE_CAP = 0"},
      {LK_CSR_SCHED_CFG,
       (LK_CSR_SCHED_CFG_RESET & ~LK_CSR_SCHED_CFG_WR_HIGH_MASK) | 33u << LK_CSR_SCHED_CFG_WR_HIGH_SHIFT,
       "SCHED_CFG.WR_HIGH = 33"},
      {LK_CSR_SCHED_CFG,
       (LK_CSR_SCHED_CFG_RESET & ~LK_CSR_SCHED_CFG_WR_LOW_MASK) | 24u << LK_CSR_SCHED_CFG_WR_LOW_SHIFT,
       "SCHED_CFG.WR_LOW = WR_HIGH"},
      {LK_CSR_ECC_CFG, 4, "ECC_CFG.E = 4"},
  };
  for (const RegSpec& reg : chapter.regs) {
    if (!(reg.name.rfind("TIMING", 0) == 0 && reg.name.size() == 7)) continue;
    for (const RegField& f : reg.fields)
      refused.push_back({reg.base, reg.reset() & ~f.mask(), reg.name + "." + f.name + " = 0"});
  }
  if (kPcs < 8)
    refused.push_back(
        {LK_DEFECT_ASSIGN, uint32_t(kPcs) << LK_DEFECT_ASSIGN_PC_SHIFT, "ASSIGN of a PC not in the build"});
  for (const Refused& r : refused) {
    const uint32_t before = env.apb_read(r.addr);
    reg_write(env, r.addr, r.value, true, r.what);
    expect_reg(env, r.addr, before, r.what + " refused");
  }
  check(env.apb_read(LK_CSR_MAP_STATUS) == 0, "a refused MAP_CFG write left MAP_STATUS.PENDING set");

  // Write with partial strobes
  progress(env, "byte strobes");
  reg_write(env, LK_CSR_PD_IDLE, 0x1234, false, "PD_IDLE");
  reg_write(env, LK_CSR_PD_IDLE, 0xabcd, false, "PD_IDLE low byte", 0x1);
  expect_reg(env, LK_CSR_PD_IDLE, 0x12cd, "PD_IDLE after a low-byte write");
  reg_write(env, LK_CSR_PD_IDLE, 0xffff, false, "PD_IDLE without strobes", 0x0);
  expect_reg(env, LK_CSR_PD_IDLE, 0x12cd, "PD_IDLE after a write without strobes");
  reg_write(env, LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET, false, "PD_IDLE restored");
  reg_write(env, LK_CSR_SCHED_CFG, 30u << 24, true, "SCHED_CFG.WR_LOW byte above WR_HIGH", 0x8);
  reg_write(env, LK_CSR_SCHED_CFG, 20u << 24, false, "SCHED_CFG.WR_LOW byte below WR_HIGH", 0x8);
  expect_reg(env, LK_CSR_SCHED_CFG, (LK_CSR_SCHED_CFG_RESET & 0x00ffffffu) | 20u << 24,
             "SCHED_CFG after a WR_LOW byte write");
  reg_write(env, LK_CSR_SCHED_CFG, LK_CSR_SCHED_CFG_RESET, false, "SCHED_CFG restored");
  const uint32_t sub_bus[2] = {LK_RAS_CE_THRESHOLD, LK_DEFECT_ASSIGN_SLOT};
  for (uint32_t addr : sub_bus)
    for (uint8_t strb : {uint8_t(0x0), uint8_t(0x1), uint8_t(0x7), uint8_t(0xe)}) {
      reg_write(env, addr, 0x5a5a5a5au, true, "sub-bus write with strobes low", strb);
      expect_reg(env, addr, 0, "sub-bus register after a refused strobe write");
    }

  // Access unmapped and misaligned addresses
  progress(env, "unmapped and misaligned addresses");
  std::set<uint32_t> mapped;
  for (const RegInstance& inst : all)
    if (inst.present) mapped.insert(inst.addr);
  int holes = 0;
  for (uint32_t addr = 0; addr < 0x3000; addr += 4) {
    const bool hole = !mapped.count(addr);
    holes += hole;
    bool error = false;
    env.apb_read(addr, &error);
    if (error != hole) TB_FAIL("APB read of 0x%04x: PSLVERR %d, expected %d", addr, error, hole);
    else Report::get().pass_check();
  }
  for (uint32_t addr = 0x3000; addr < 0x10000; addr += 0x40 + 4 * uint32_t(rng.range(0, 3)))
    reg_read(env, addr, true, "unmapped");
  std::vector<uint32_t> hole_list;
  for (uint32_t addr = 0; addr < 0x3000; addr += 4)
    if (!mapped.count(addr)) hole_list.push_back(addr);
  for (int k = 0; k < 48 && !hole_list.empty(); k++)
    reg_write(env, hole_list[rng.range(0, int64_t(hole_list.size()) - 1)], uint32_t(rng.next()), true, "unmapped");
  for (int k = 0; k < 12; k++) reg_write(env, 0x3000 + 4 * uint32_t(rng.range(0, 0x33ff)), 0, true, "unmapped");
  for (uint32_t addr : {uint32_t(LK_CSR_ID), uint32_t(LK_CSR_PD_IDLE), uint32_t(LK_RAS_CE_THRESHOLD),
                        uint32_t(LK_DEFECT_ASSIGN_SLOT)})
    for (uint32_t low = 1; low < 4; low++) {
      reg_read(env, addr + low, true, "misaligned");
      reg_write(env, addr + low, 0x77u, true, "misaligned");
    }
  expect_reg(env, LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET, "PD_IDLE after misaligned writes");
  expect_reg(env, LK_RAS_CE_THRESHOLD, 0, "CE_THRESHOLD after misaligned writes");
  std::printf("register_walk: %d unmapped words below 0x3000 read with PSLVERR\n", holes);

  // Run traffic after the walk
  progress(env, "traffic after the walk");
  const uint64_t line = line_at(env, kPcs - 1, 9, 77, 3);
  write_line(env, 0, 1, line, Strobe::kPartial);
  env.drain();
  read_line(env, kPorts - 1, 2, line);
  env.drain();
}

// Interrupt wire after a register change
void expect_irq(Env& env, bool level, const char* what) {
  env.run(2);
  if (env.irq() != level)
    TB_FAIL("cycle %lld: irq_o is %d %s, expected %d", (long long)env.cycle(), env.irq(), what, level);
  else Report::get().pass_check();
}

// Single-bit error on the next read of a line, and the read
TxnPtr corrected_read(Env& env, uint64_t line, int bit) {
  const DramAddr d = dram_of(env, line);
  env.pc(d.pc).add_transient(d.key(), {bit});
  TxnPtr r = read_line(env, 0, 6, line);
  r->expect_resp = {kOkay};
  wait_done(env, r);
  return r;
}

uint32_t local_line(const DramAddr& d) {
  return uint32_t(d.row) << 10 | uint32_t(d.bank) << 4 | uint32_t(d.col);
}

// Check LOG_HEAD0 against an event. A wrong LINE is counted, and the caller reports it once.
void check_head0(const Env& env, uint32_t head0, const DramAddr& d, uint32_t word, uint32_t type,
                 const std::string& what, int& line_mismatches) {
  const uint32_t others = LK_RAS_LOG_HEAD0_PC_MASK | LK_RAS_LOG_HEAD0_WORD_MASK | LK_RAS_LOG_HEAD0_TYPE_MASK;
  const uint32_t expected = uint32_t(d.pc) << LK_RAS_LOG_HEAD0_PC_SHIFT | word << LK_RAS_LOG_HEAD0_WORD_SHIFT |
                            type << LK_RAS_LOG_HEAD0_TYPE_SHIFT;
  expect_value(env, head0 & others, expected, LK_RAS_LOG_HEAD0, what + " PC, WORD and TYPE");
  const uint32_t line = head0 & LK_RAS_LOG_HEAD0_LINE_MASK;
  if (line != local_line(d)) {
    if (line_mismatches++ == 0)
      std::printf("note: %s: LINE 0x%06x, expected the line index 0x%06x (row %d, bank %d, column %d)\n",
                  what.c_str(), line, local_line(d), d.row, d.bank, d.col);
  } else {
    Report::get().pass_check();
  }
}

// Syndrome rows 0 to 15 of a single data-bit error
uint32_t syndrome_low(int bit) {
  uint32_t s = 0;
  for (int r = 0; r < 16; r++) s |= uint32_t(ols::h_bit(r, bit % 256)) << r;
  return s;
}

// Interrupt sources, masks and clears
TB_TEST(interrupts, kBothBuilds, 300000,
        "each interrupt source of both windows with its enable and its clear, irq_o following IRQ_STATUS, the "
        "error log and its overflow, and the CE threshold") {
  env.set_fill(Fill::kCodeword);
  env.start();
  env.run(50);

  // Raise and clear INIT_DONE
  progress(env, "INIT_DONE");
  env.wait([&] { return env.apb_read(LK_CSR_INIT_STATUS) == (1u << kPcs) - 1; }, 4000, "INIT_STATUS of every PC");
  check(env.apb_read(LK_CSR_IRQ_RAW) == LK_CSR_IRQ_INIT_DONE_MASK, "IRQ_RAW is not INIT_DONE alone after init");
  expect_reg(env, LK_CSR_IRQ_STATUS, 0, "IRQ_STATUS with no source enabled");
  expect_irq(env, false, "with no source enabled");
  reg_write(env, LK_CSR_IRQ_ENABLE, LK_CSR_IRQ_INIT_DONE_MASK, false, "IRQ_ENABLE");
  expect_reg(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_INIT_DONE_MASK, "IRQ_STATUS");
  expect_irq(env, true, "with INIT_DONE enabled");
  reg_write(env, LK_CSR_IRQ_STATUS, 0, false, "IRQ_STATUS zero");
  expect_irq(env, true, "after writing zero to IRQ_STATUS");
  reg_write(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_INIT_DONE_MASK, false, "IRQ_STATUS clear");
  expect_reg(env, LK_CSR_IRQ_RAW, 0, "IRQ_RAW after the clear");
  expect_irq(env, false, "after the clear");

  // Clear MAP_APPLIED while it is disabled
  progress(env, "MAP_APPLIED");
  reg_write(env, LK_CSR_IRQ_ENABLE, 0, false, "IRQ_ENABLE");
  env.apply_map(env.map_cfg);
  expect_reg(env, LK_CSR_IRQ_RAW, LK_CSR_IRQ_MAP_APPLIED_MASK, "IRQ_RAW after a map apply");
  expect_reg(env, LK_CSR_IRQ_STATUS, 0, "IRQ_STATUS with MAP_APPLIED disabled");
  expect_irq(env, false, "with MAP_APPLIED disabled");
  reg_write(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_MAP_APPLIED_MASK, false, "IRQ_STATUS clear of a disabled source");
  expect_reg(env, LK_CSR_IRQ_RAW, 0, "IRQ_RAW after clearing a disabled source");

  // Enable TIMING_APPLIED before its event
  progress(env, "TIMING_APPLIED");
  reg_write(env, LK_CSR_IRQ_ENABLE, LK_CSR_IRQ_TIMING_APPLIED_MASK, false, "IRQ_ENABLE");
  reg_write(env, LK_CSR_TIMING_APPLY, 1, false, "TIMING_APPLY");
  env.wait([&] { return env.apb_read(LK_CSR_TIMING_STATUS) == 0; }, 4096 + 64, "timing apply");
  expect_reg(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_TIMING_APPLIED_MASK, "IRQ_STATUS");
  expect_irq(env, true, "after TIMING_APPLIED");
  reg_write(env, LK_CSR_IRQ_ENABLE, 0, false, "IRQ_ENABLE off");
  expect_irq(env, false, "with the source disabled again");
  reg_write(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_TIMING_APPLIED_MASK, false, "IRQ_STATUS clear");
  expect_reg(env, LK_CSR_IRQ_RAW, 0, "IRQ_RAW after the clear");

  // Raise a UE through both windows
  progress(env, "RAS UE");
  const uint64_t bad = line_at(env, 0, 6, 333, 2);
  TxnPtr w = write_line(env, 0, 1, bad, Strobe::kFull);
  env.drain();
  wait_written(env, w);
  make_uncorrectable(env, w->beats[0]);
  TxnPtr r = read_line(env, 0, 2, bad);
  r->expect_resp = {kSlvErr};
  wait_done(env, r);
  env.run(40);
  const uint32_t ue = env.apb_read(LK_RAS_UE_COUNT(0));
  std::printf("interrupts: UE_COUNT(0) %u after one read that failed twice\n", ue);
  check(ue >= 1 && ue <= 2, "UE_COUNT(0) is not 1 or 2 after one read whose two attempts failed");
  expect_reg(env, LK_RAS_IRQ_RAW, LK_RAS_IRQ_UE_MASK, "RAS_IRQ_RAW after a UE");
  expect_reg(env, LK_RAS_IRQ_STATUS, 0, "RAS_IRQ_STATUS with UE disabled");
  expect_reg(env, LK_CSR_IRQ_RAW, 0, "IRQ_RAW.RAS with UE disabled in the RAS window");
  reg_write(env, LK_CSR_IRQ_ENABLE, LK_CSR_IRQ_RAS_MASK, false, "IRQ_ENABLE.RAS");
  reg_write(env, LK_RAS_IRQ_ENABLE, LK_RAS_IRQ_UE_MASK, false, "RAS_IRQ_ENABLE.UE");
  env.run(2);
  expect_reg(env, LK_RAS_IRQ_STATUS, LK_RAS_IRQ_UE_MASK, "RAS_IRQ_STATUS");
  expect_reg(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_RAS_MASK, "IRQ_STATUS.RAS");
  expect_irq(env, true, "with a UE enabled in both windows");
  reg_write(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_RAS_MASK, false, "IRQ_STATUS.RAS write");
  expect_reg(env, LK_CSR_IRQ_RAW, LK_CSR_IRQ_RAS_MASK, "IRQ_RAW.RAS after a write to it");
  expect_irq(env, true, "after a write to IRQ_STATUS.RAS");
  reg_write(env, LK_RAS_IRQ_STATUS, LK_RAS_IRQ_UE_MASK, false, "RAS_IRQ_STATUS clear");
  env.run(2);
  expect_reg(env, LK_RAS_IRQ_RAW, 0, "RAS_IRQ_RAW after the clear");
  expect_reg(env, LK_CSR_IRQ_RAW, 0, "IRQ_RAW.RAS after the RAS clear");
  expect_irq(env, false, "after the RAS clear");

  // Find the UE in the log
  const DramAddr d_bad = dram_of(env, bad);
  int line_mismatches = 0;
  uint32_t entries = env.apb_read(LK_RAS_LOG_STATUS);
  check(entries >= 1, "the UE did not enter the error log");
  for (uint32_t k = 0; k < entries; k++) {
    const uint32_t head0 = env.apb_read(LK_RAS_LOG_HEAD0);
    const uint32_t head1 = env.apb_read(LK_RAS_LOG_HEAD1);
    std::printf("interrupts: log entry %u: HEAD0 0x%08x HEAD1 0x%08x\n", k, head0, head1);
    check_head0(env, head0 & ~LK_RAS_LOG_HEAD0_WORD_MASK, d_bad, 0, LK_RAS_LOG_TYPE_UE, "LOG_HEAD0 of the UE",
                line_mismatches);
    check(((head1 & LK_RAS_LOG_HEAD1_PROFILE_MASK) >> LK_RAS_LOG_HEAD1_PROFILE_SHIFT) == 0,
          "LOG_HEAD1.PROFILE of the UE is not 0");
    reg_write(env, LK_RAS_LOG_POP, 1, false, "LOG_POP");
  }
  expect_reg(env, LK_RAS_LOG_STATUS, 0, "LOG_STATUS after popping every entry");
  expect_reg(env, LK_RAS_LOG_HEAD0, 0, "LOG_HEAD0 of an empty log");

  // Step CE_COUNT to the threshold
  progress(env, "CE_THRESHOLD");
  std::vector<uint64_t> lines;
  std::vector<TxnPtr> writes;
  for (int k = 0; k < 24; k++) {
    lines.push_back(line_at(env, 0, 8 + k % 8, 700 + k, k % 16));
    writes.push_back(write_line(env, 0, 1, lines.back(), Strobe::kFull));
  }
  env.drain();
  for (const TxnPtr& t : writes) wait_written(env, t);
  reg_write(env, LK_RAS_CE_COUNT(0), 0, false, "CE_COUNT(0)");
  reg_write(env, LK_RAS_CE_THRESHOLD, 3, false, "CE_THRESHOLD");
  reg_write(env, LK_RAS_IRQ_ENABLE, LK_RAS_IRQ_CE_THRESHOLD_MASK | LK_RAS_IRQ_LOG_OVERFLOW_MASK, false,
            "RAS_IRQ_ENABLE");
  std::vector<int> bits;
  for (int k = 0; k < 24; k++) bits.push_back(int(env.rng().range(0, 255)) + (k % 2 ? 256 : 0));
  for (int k = 0; k < 3; k++) {
    corrected_read(env, lines[k], bits[k]);
    env.run(20);
    expect_reg(env, LK_RAS_CE_COUNT(0), uint32_t(k + 1), "CE_COUNT(0)");
    const uint32_t raw = env.apb_read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_CE_THRESHOLD_MASK;
    if (k < 2) check(raw == 0, "CE_THRESHOLD raised below the threshold");
    else check(raw != 0, "CE_THRESHOLD not raised when CE_COUNT stepped to the threshold");
  }
  expect_irq(env, true, "with CE_THRESHOLD enabled");
  reg_write(env, LK_RAS_IRQ_STATUS, LK_RAS_IRQ_CE_THRESHOLD_MASK, false, "RAS_IRQ_STATUS clear");
  reg_write(env, LK_RAS_CE_COUNT(0), 100, false, "CE_COUNT(0) preset above the threshold");
  corrected_read(env, lines[3], bits[3]);
  env.run(20);
  expect_reg(env, LK_RAS_CE_COUNT(0), 101, "CE_COUNT(0) after the preset");
  check((env.apb_read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_CE_THRESHOLD_MASK) == 0,
        "CE_THRESHOLD raised by a count preset above the threshold");
  expect_irq(env, false, "after the CE_THRESHOLD clear");

  // Fill the log past its depth
  // The log takes 16 events and a 17th waits in the stage of PC 0, so the events after it are dropped.
  progress(env, "error log overflow");
  reg_write(env, LK_RAS_CE_THRESHOLD, 0, false, "CE_THRESHOLD off");
  for (uint32_t k = env.apb_read(LK_RAS_LOG_STATUS); k > 0; k--) reg_write(env, LK_RAS_LOG_POP, 1, false, "LOG_POP");
  reg_write(env, LK_RAS_CE_COUNT(0), 0, false, "CE_COUNT(0)");
  reg_write(env, LK_RAS_LOG_DROPPED, 0, false, "LOG_DROPPED");
  const int events = 20;
  for (int k = 0; k < events; k++) corrected_read(env, lines[4 + k], bits[4 + k]);
  env.run(20);
  expect_reg(env, LK_RAS_CE_COUNT(0), events, "CE_COUNT(0) with dropped events");
  expect_reg(env, LK_RAS_LOG_STATUS, LK_RAS_LOG_DEPTH, "LOG_STATUS when full");
  expect_reg(env, LK_RAS_LOG_DROPPED, events - LK_RAS_LOG_DEPTH - 1, "LOG_DROPPED");
  check(env.apb_read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_LOG_OVERFLOW_MASK, "LOG_OVERFLOW not raised");
  expect_irq(env, true, "with LOG_OVERFLOW enabled");
  for (int k = 0; k <= int(LK_RAS_LOG_DEPTH); k++) {
    const DramAddr d = dram_of(env, lines[4 + k]);
    const uint32_t head0 = env.apb_read(LK_RAS_LOG_HEAD0);
    const uint32_t head1 = env.apb_read(LK_RAS_LOG_HEAD1);
    const uint32_t word = uint32_t(bits[4 + k] >= 256);
    const std::string what = "log entry " + std::to_string(k);
    check_head0(env, head0, d, word, LK_RAS_LOG_TYPE_CE, what, line_mismatches);
    const uint32_t low_rows = head1 & (LK_RAS_LOG_HEAD1_SYNDROME_MASK | LK_RAS_LOG_HEAD1_PROFILE_MASK);
    expect_value(env, low_rows, syndrome_low(bits[4 + k]), LK_RAS_LOG_HEAD1, what + " HEAD1 syndrome and profile");
    reg_write(env, LK_RAS_LOG_POP, 1, false, "LOG_POP");
    env.run(2);
    if (k == 0) expect_reg(env, LK_RAS_LOG_STATUS, LK_RAS_LOG_DEPTH, "LOG_STATUS after a pop with an event staged");
  }
  expect_reg(env, LK_RAS_LOG_STATUS, 0, "LOG_STATUS after popping every entry");
  reg_write(env, LK_RAS_IRQ_STATUS, LK_RAS_IRQ_LOG_OVERFLOW_MASK, false, "RAS_IRQ_STATUS clear");
  expect_irq(env, false, "after the LOG_OVERFLOW clear");
  check((env.apb_read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_SLOT_EXHAUSTED_MASK) == 0, "SLOT_EXHAUSTED raised");
  if (line_mismatches)
    TB_FAIL("LOG_HEAD0.LINE is not the PC-local line address in %d of %d log entries", line_mismatches,
            int(LK_RAS_LOG_DEPTH) + 1 + int(entries));
}

// First cycle with each AXI READY high on any port
struct ReadyTrace {
  int64_t first_aw = kNever, first_ar = kNever, first_w = kNever;
};

// Reset during traffic with partial writes and scrubs
TB_TEST(reset_scrub_partial, kBothBuilds, 400000,
        "reset asserted with writes, partial writes and patrol scrubs in flight; READY and PREADY stay low until "
        "the cycle the interface allows, an AXI and an APB access in the first cycle after reset complete, "
        "registers return to their reset values and data written after the reset reads back") {
  env.set_fill(Fill::kCodeword);
  env.start();
  TrafficCfg cfg;
  cfg.write_fraction = 0.6;
  cfg.strobe = Strobe::kMixed;
  cfg.hot_lines = make_hot(env, 16);
  standard_ports(env, 0.9);
  for (int round = 0; round < 2; round++) {
    // Start traffic and a scrub, and reset after the scrub's PHY read
    env.apb_write(LK_CSR_PD_IDLE, 500);
    for (int p = 0; p < kPorts; p++) attach(env, p, cfg, 1000000);
    env.run(2000 + 900 * round);
    const int row = 3000 + round;
    const DramAddr scrubbed{0, 0, row, 0};
    const size_t reads_before = env.pc(0).read_log(scrubbed.key()) ? env.pc(0).read_log(scrubbed.key())->size() : 0;

    // Flip one stored bit to make the scrub a read-modify-write
    Column stored = env.pc(0).peek(scrubbed.key());
    stored.data.flip(77 + round);
    env.pc(0).poke(scrubbed.key(), stored);
    for (int pc = 0; pc < kPcs; pc++) env.apb_write(LK_RAS_SCRUB_ADDR(pc), uint32_t(row) << 10);
    env.apb_write(LK_RAS_SCRUB_INTERVAL, 16);
    env.wait(
        [&] {
          const auto* log = env.pc(0).read_log(scrubbed.key());
          return log && log->size() > reads_before;
        },
        3000, "the scrub read of PC 0 before reset");
    env.run(env.rng().range(0, 6));
    detach_all(env);
    int64_t writes_out = 0, reads_out = 0;
    for (int p = 0; p < kPorts; p++) {
      writes_out += env.port(p).writes_outstanding();
      reads_out += env.port(p).reads_outstanding();
    }
    std::printf("progress: cycle %lld: reset with %lld writes and %lld reads outstanding and a scrub in PC 0\n",
                (long long)env.cycle(), (long long)writes_out, (long long)reads_out);
    check(writes_out > 0, "no write was outstanding at the reset");
    env.apply_reset(5 + round);
    const int64_t rise = env.release_cycle();

    // Record READY and access the block around the end of reset
    ReadyTrace seen;
    env.monitor = [&env, &seen] {
      const int64_t c = env.cycle() - 1;
      for (int p = 0; p < kPorts; p++) {
        const AxiOut& out = env.port_out(p);
        if (out.awready && seen.first_aw == kNever) seen.first_aw = c;
        if (out.arready && seen.first_ar == kNever) seen.first_ar = c;
        if (out.wready && seen.first_w == kNever) seen.first_w = c;
      }
    };
    for (int p = 0; p < kPorts; p++) env.port(p).cfg = MasterCfg{};
    const int64_t apb_at = round == 0 ? rise + 2 : rise + 1;
    env.run(apb_at - env.cycle());
    TxnPtr r, w;
    if (round == 0) {
      check(!env.logic_in_reset(), "logic still in reset in the first cycle after it should leave");
      r = read_line(env, 0, 9, cfg.hot_lines[0]);
      w = write_line(env, kPorts - 1, 9, cfg.hot_lines[1], Strobe::kPartial);
    }
    const int64_t setup = env.cycle();
    const uint32_t id = env.apb_read(LK_CSR_ID);
    const int64_t ready_cycle = env.cycle() - 1;
    std::printf("progress: APB setup at rst_ni rise + %lld, PREADY at + %lld\n", (long long)(setup - rise),
                (long long)(ready_cycle - rise));

    // Expect zero wait states, counted from cycle 1 (rise + 2) for a transfer set up before it
    const int64_t expected = std::max(setup, rise + 2) + 1;
    if (ready_cycle != expected)
      TB_FAIL("APB transfer with setup at rst_ni rise + %lld completed at + %lld, expected + %lld",
              (long long)(setup - rise), (long long)(ready_cycle - rise), (long long)(expected - rise));
    else Report::get().pass_check();
    expect_value(env, id, LK_CSR_ID_RESET, LK_CSR_ID, "ID in the first transfer after reset");
    if (round == 1) {
      r = read_line(env, 0, 9, cfg.hot_lines[0]);
      w = write_line(env, kPorts - 1, 9, cfg.hot_lines[1], Strobe::kPartial);
    }
    env.run(rise + 12 - env.cycle());
    env.monitor = nullptr;
    std::printf("progress: first AWREADY at rst_ni rise + %lld, ARREADY + %lld, WREADY + %lld\n",
                (long long)(seen.first_aw - rise), (long long)(seen.first_ar - rise), (long long)(seen.first_w - rise));
    // Expect READY in the second cycle after the logic leaves reset at rise + 2
    check(seen.first_aw == rise + 3 && seen.first_ar == rise + 3,
          "AWREADY or ARREADY did not rise in the second cycle after the logic left reset");
    check(seen.first_w >= rise + 3, "WREADY rose before the second cycle after the logic left reset");
    wait_done(env, r);
    wait_done(env, w);
    std::printf("progress: AR presented at rst_ni rise + %d taken at + %lld\n", round == 0 ? 2 : 4,
                (long long)(r->addr_cycle - rise));
    if (round == 0)
      check(r->addr_cycle == rise + 3, "the AR presented in the first cycle after reset was not taken when READY rose");
    standard_ports(env, 0.9);

    // Check that registers are back at reset
    expect_reg(env, LK_RAS_SCRUB_INTERVAL, 0, "SCRUB_INTERVAL after reset");
    expect_reg(env, LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET, "PD_IDLE after reset");
    for (int pc = 0; pc < kPcs; pc++) {
      expect_reg(env, LK_RAS_SCRUB_ADDR(pc), 0, "SCRUB_ADDR after reset");
      expect_reg(env, LK_RAS_SCRUB_COUNT(pc), 0, "SCRUB_COUNT after reset");
    }

    // Run traffic after the reset and read back
    for (int p = 0; p < kPorts; p++) attach(env, p, cfg, kPorts == 2 ? 150 : 30);
    run_traffic(env, 200000);
    detach_all(env);
    readback(env, cfg.hot_lines);
    read_line(env, 0, 3, line_at(env, 0, 0, row, 0))->expect_resp = {kOkay};
    env.drain();
  }
}

// Power state changes of every PC from the command stream
struct PowerLog {
  struct Change {
    int64_t cycle;
    int pc;
    int state;
    double debt;
  };
  std::vector<Change> changes;
  std::vector<int> state = std::vector<int>(kPcs, 0);

  void attach(Env& env) {
    env.monitor = [this, &env] {
      for (int pc = 0; pc < kPcs; pc++) {
        const int now = env.pc(pc).checker().power_state();
        if (now != state[pc]) {
          changes.push_back({env.cycle() - 1, pc, now, env.pc(pc).checker().current_debt()});
          state[pc] = now;
        }
      }
    };
  }
  int64_t last(int pc, int to) const {
    for (auto it = changes.rbegin(); it != changes.rend(); ++it)
      if (it->pc == pc && it->state == to) return it->cycle;
    return kNever;
  }
  int count(int to) const {
    int n = 0;
    for (const Change& c : changes) n += c.state == to;
    return n;
  }
};

const char* const kPowerNames[] = {"active", "power-down", "self-refresh"};
constexpr int kDefaultRfcpb = 96;
constexpr int kPdIdle = 40;
constexpr int kSrIdle = 600;

// Read POWER_STATUS until every PC has entered power-down and self-refresh since a change index
// A read counts only when no PC changed state from 8 cycles before it to 8 cycles after it, because the
// register and the PHY command stream may differ by a few cycles.
void expect_power_status(Env& env, PowerLog& log, size_t from) {
  std::vector<std::array<int, 3>> matched(kPcs, std::array<int, 3>{});
  auto entered = [&](int pc, int state) {
    for (size_t k = from; k < log.changes.size(); k++)
      if (log.changes[k].pc == pc && log.changes[k].state == state) return true;
    return false;
  };
  auto done = [&] {
    for (int pc = 0; pc < kPcs; pc++)
      if (!entered(pc, 1) || !entered(pc, 2) || !matched[pc][1] || !matched[pc][2]) return false;
    return true;
  };
  const int64_t start = env.cycle();
  while (!done() && env.cycle() - start < 8L * kSrIdle + 8000) {
    const size_t changes = log.changes.size();
    const int64_t read_at = env.cycle();
    const uint32_t status = env.apb_read(LK_CSR_POWER_STATUS);
    env.run(8);
    if (log.changes.size() != changes) continue;
    if (changes > 0 && log.changes.back().cycle > read_at - 8) continue;
    for (int pc = 0; pc < kPcs; pc++) {
      const uint32_t seen = (status & LK_CSR_POWER_STATUS_PC_MASK(pc)) >> LK_CSR_POWER_STATUS_PC_SHIFT(pc);
      const int state = log.state[pc];
      const uint32_t code = state == 1 ? LK_POWER_PDN : state == 2 ? LK_POWER_SREF : LK_POWER_ACTIVE;
      if (seen != code)
        TB_FAIL("cycle %lld: POWER_STATUS of PC %d reads %u while the PC is in %s, expected %u", (long long)env.cycle(),
                pc, seen, kPowerNames[state], code);
      else matched[pc][state]++;
    }
  }
  for (int pc = 0; pc < kPcs; pc++)
    for (int state = 1; state <= 2; state++) {
      if (!entered(pc, state)) TB_FAIL("PC %d did not enter %s on its idle timer", pc, kPowerNames[state]);
      else if (!matched[pc][state])
        TB_FAIL("POWER_STATUS of PC %d was never read while the PC stayed in %s", pc, kPowerNames[state]);
      else Report::get().pass_check();
    }
}

// Wake latency against the bound of the interface chapter
struct WakeCheck {
  int64_t active = -1;  // longest idle read of the line while PC 0 is active
  int64_t worst[3] = {0, 0, 0};
  int64_t worst_extra[3] = {0, 0, 0};
  int reads[3] = {0, 0, 0};
};

// Read of PC 0, checked against the wake bound of the state it found or of the state given
TxnPtr wake_read(Env& env, const PowerLog& log, WakeCheck& wake, uint64_t line, int state = -1) {
  int found = state >= 0 ? state : log.state[0];
  const int bank = dram_of(env, line).bank;
  const int refreshes = env.pc(0).checker().refreshes();
  const size_t changes = log.changes.size();
  TxnPtr r = read_line(env, 0, 4, line);
  r->expect_resp = {kOkay};
  if (!env.wait([&] { return r->done_cycle != kNever; }, 20000, "read that wakes the PC")) return r;

  // An entry decided before the request arrived reaches the PHY a few cycles later
  for (size_t k = changes; k < log.changes.size(); k++)
    if (log.changes[k].pc == 0) found = std::max(found, log.changes[k].state);
  const int64_t latency = r->done_cycle - r->addr_cycle;
  const TimingParams& t = env.pc(0).checker().params();
  int64_t allowed = wake.active;
  if (found == 1) allowed += 2 * t.xp + 2;
  if (found == 2) allowed += kCkesrCycles + t.xs + 2;

  // A request may find its bank refreshing or the PC pulling in refreshes, which three refreshes in one read show
  const bool pulled_in = env.pc(0).checker().refreshes() - refreshes >= 3;
  if (pulled_in || env.pc(0).checker().bank_refreshed(bank) >= r->addr_cycle - t.rfcpb) allowed += t.rfcpb;
  wake.reads[found]++;
  wake.worst[found] = std::max(wake.worst[found], latency);
  wake.worst_extra[found] = std::max(wake.worst_extra[found], latency - wake.active);

  // A read that found the PC active has only the completion bound, which the port checks
  if (found == 0) return r;
  if (latency > allowed)
    TB_FAIL("cycle %lld: read of PC 0 in %s took %lld cycles, bound %lld (%lld for an active PC)",
            (long long)env.cycle(), kPowerNames[found], (long long)latency, (long long)allowed,
            (long long)wake.active);
  else Report::get().pass_check();
  return r;
}

// Power-down and self-refresh on their idle timers
TB_TEST(power_states, kBothBuilds, 600000,
        "power-down and self-refresh entered on short idle timers and left on requests, with the timing checker "
        "on; requests around the self-refresh entry, a temperature change in self-refresh, a PHY update while "
        "powered down, and power-down with refreshes owed") {
  env.set_fill(Fill::kCodeword);
  env.start();
  PowerLog log;
  log.attach(env);
  reg_write(env, LK_CSR_PD_IDLE, kPdIdle, false, "PD_IDLE");
  reg_write(env, LK_CSR_SR_IDLE, kSrIdle, false, "SR_IDLE");
  reg_write(env, LK_CSR_POWER_CFG, LK_CSR_POWER_CFG_PD_EN_MASK | LK_CSR_POWER_CFG_SR_EN_MASK, false, "POWER_CFG");

  // Enter both states on the idle timers
  progress(env, "idle entry");
  expect_power_status(env, log, 0);

  const uint64_t line = line_at(env, 0, 17, 1234, 5);
  TxnPtr first = write_line(env, 0, 1, line, Strobe::kFull);
  env.wait([&] { return first->done_cycle != kNever; }, 20000, "first write");
  wait_written(env, first);
  WakeCheck wake;

  // Measure the same read on an active PC, leaving out samples that met a refresh of its bank
  const int bank = dram_of(env, line).bank;
  for (int k = 0; k < 9; k++) {
    env.run(5);
    TxnPtr r = read_line(env, 0, 4, line);
    env.wait([&] { return r->done_cycle != kNever; }, 20000, "read of an active PC");
    check(log.state[0] == 0, "PC 0 left the active state during the reads that measure it");
    const bool refreshed = env.pc(0).checker().bank_refreshed(bank) >= r->addr_cycle - kDefaultRfcpb;
    const char* note = k == 0 ? " (behind the first write, not counted)"
                       : refreshed ? " (refresh of its bank, not counted)"
                                   : "";
    std::printf("power_states: read of an active PC took %lld cycles%s\n", (long long)(r->done_cycle - r->addr_cycle),
                note);
    if (r->done_cycle != kNever && !refreshed && k > 0)
      wake.active = std::max(wake.active, r->done_cycle - r->addr_cycle);
  }
  std::printf("power_states: read of an active PC takes %lld cycles\n", (long long)wake.active);
  check(wake.active > 0, "no read of an active PC was measured without a refresh");

  // Wake from self-refresh and from power-down
  progress(env, "wake on request");
  for (int k = 0; k < 3; k++) {
    env.wait([&] { return log.state[0] == 2; }, 4L * kSrIdle + 4000, "self-refresh before a wake");
    wake_read(env, log, wake, line);
    env.wait([&] { return log.state[0] == 1; }, 4L * kPdIdle + 4000, "power-down before a wake");
    wake_read(env, log, wake, line);
  }

  // Wake from power-down at each of the first 24 cycles after PDE
  for (int k = 0; k < 24; k++) {
    env.wait([&] { return log.state[0] == 1; }, 4L * kPdIdle + 4000, "power-down before a wake");
    env.run(k);
    wake_read(env, log, wake, line);
  }

  // Aim requests around the self-refresh entry, timed from the entry of the round before
  progress(env, "requests around the self-refresh entry");
  std::map<int64_t, int> offsets;
  for (int k = 0; k < 40; k++) {
    TxnPtr calibrate = wake_read(env, log, wake, line);
    env.wait([&] { return log.state[0] == 2; }, 4L * kSrIdle + 4000, "self-refresh entry");
    const int64_t entry = log.last(0, 2) - calibrate->done_cycle;
    TxnPtr woken = wake_read(env, log, wake, line);
    const int64_t aim = woken->done_cycle + entry - 12 + (k % 19);
    if (aim > env.cycle()) env.run(aim - env.cycle());
    TxnPtr race = wake_read(env, log, wake, line, 2);
    const int64_t sre = log.last(0, 2);
    if (race->addr_cycle != kNever && sre != kNever && std::llabs(race->addr_cycle - sre) <= 40)
      offsets[race->addr_cycle - sre]++;
  }
  // Aim requests from the PDX that leads into self-refresh, which the open-loop rounds may miss when refresh
  // pull-ins move the entry
  for (int k = 0; k < 32; k++) {
    TxnPtr woken = wake_read(env, log, wake, line);
    const size_t mark = log.changes.size();
    const int64_t earliest = woken->done_cycle + kSrIdle - 64;
    bool seen = false;
    for (int64_t n = 0; n < 4L * kSrIdle + 4000 && !seen; n++) {
      env.step();
      for (size_t c = mark; c < log.changes.size(); c++)
        seen |= log.changes[c].pc == 0 && log.changes[c].state == 0 && log.changes[c].cycle >= earliest;
    }
    if (!seen) continue;
    env.run(k % 16);
    TxnPtr race = wake_read(env, log, wake, line, 2);
    const int64_t sre = log.last(0, 2);
    if (race->addr_cycle != kNever && sre != kNever && std::llabs(race->addr_cycle - sre) <= 40)
      offsets[race->addr_cycle - sre]++;
  }
  std::printf("power_states: AR handshake relative to SRE on the PHY (cycles: rounds):");
  for (const auto& [offset, n] : offsets) std::printf(" %lld:%d", (long long)offset, n);
  std::printf("\n");
  for (int64_t offset = -4; offset <= 4; offset++)
    if (!offsets.count(offset))
      TB_FAIL("no request had its AR handshake %lld cycles from a self-refresh entry", (long long)offset);
    else Report::get().pass_check();

  // Change the temperature in self-refresh
  progress(env, "temperature change in self-refresh");
  env.wait([&] { return log.state[0] == 2; }, 4L * kSrIdle + 4000, "self-refresh before the temperature step");
  env.temp = 3;
  env.run(3 * kRefi);
  wake_read(env, log, wake, line);
  env.run(kRefi);
  env.temp = 0;
  env.run(kRefi);

  // Request PHY updates while powered down and in self-refresh
  progress(env, "PHY update while powered down");
  for (int state = 1; state <= 2; state++) {
    wake_read(env, log, wake, line);
    if (!env.wait([&] { return log.state[0] == state; }, 4L * kSrIdle + 4000, kPowerNames[state])) continue;
    const int acks = env.pc(0).checker().upd_acks();
    env.pc(0).request_update(env.cycle() + 1, 300);
    env.wait([&] { return env.pc(0).checker().upd_acks() > acks && env.pc(0).update_idle(); },
             kPhyUpdAckLimit + 400, "PHY update acknowledge and release");
    std::printf("progress: cycle %lld: PHY update requested in %s acknowledged\n", (long long)env.cycle(),
                kPowerNames[state]);
    wake_read(env, log, wake, line);
  }

  // Power down with refreshes owed
  progress(env, "power-down with refreshes owed");
  const size_t changes_before = log.changes.size();
  attach_streak(env);
  const int64_t start = env.cycle();
  env.wait([&] { return env.pc(0).checker().current_debt() > 5.0 || env.cycle() - start > 10 * kRefi; },
           11 * kRefi, "refresh debt to build");
  const double owed = env.pc(0).checker().current_debt();
  detach_all(env);
  env.drain();
  env.run(4 * kRefi);
  double entry_debt = 0;
  bool entered = false;
  for (size_t k = changes_before; k < log.changes.size() && !entered; k++)
    if (log.changes[k].pc == 0 && log.changes[k].state != 0) {
      entry_debt = log.changes[k].debt;
      entered = true;
    }
  std::printf("power_states: PC 0 owed %.2f refreshes when the streak stopped, %.2f at its next power-down entry, "
              "highest debt %.2f\n",
              owed, entry_debt, env.pc(0).checker().max_debt());
  check(entered, "PC 0 did not power down after the streak");
  std::printf("power_states: %d power-down and %d self-refresh entries\n", log.count(1), log.count(2));
  for (int state = 0; state < 3; state++)
    std::printf("power_states: %d reads that found PC 0 in %s, longest %lld cycles, %lld over an active PC\n",
                wake.reads[state], kPowerNames[state], (long long)wake.worst[state],
                (long long)wake.worst_extra[state]);
  check(wake.reads[1] > 0 && wake.reads[2] > 0, "no read found PC 0 in power-down or in self-refresh");
}

// Line of PC 0 at bank 0 and column 0, where both readings of SCRUB_ADDR agree
uint32_t scrub_setup(Env& env, int row, uint64_t& line, TxnPtr& first) {
  line = line_at(env, 0, 0, row, 0);
  first = write_line(env, 0, 1, line, Strobe::kFull);
  env.drain();
  wait_written(env, first);
  return uint32_t(row) << 10;
}

// Start the scrubber on one line and wait for that scrub to return
bool scrub_once(Env& env, uint32_t local) {
  env.apb_write(LK_RAS_SCRUB_ADDR(0), local);
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 2000);
  const bool done = env.wait([&] { return env.apb_read(LK_RAS_SCRUB_COUNT(0)) >= 1; }, 20000, "scrub to return");
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 0);
  env.run(200);
  std::printf("scrub: cycle %lld: SCRUB_COUNT(0) %u, SCRUB_ADDR(0) 0x%06x after starting at 0x%06x\n",
              (long long)env.cycle(), env.apb_read(LK_RAS_SCRUB_COUNT(0)), env.apb_read(LK_RAS_SCRUB_ADDR(0)), local);
  return done;
}

// Find a log entry of one line and type
bool find_log(Env& env, uint32_t local, uint32_t type, uint32_t& head1) {
  bool found = false;
  for (uint32_t k = env.apb_read(LK_RAS_LOG_STATUS); k > 0; k--) {
    const uint32_t head0 = env.apb_read(LK_RAS_LOG_HEAD0);
    const uint32_t h1 = env.apb_read(LK_RAS_LOG_HEAD1);
    std::printf("scrub: log entry HEAD0 0x%08x HEAD1 0x%08x\n", head0, h1);
    if ((head0 & LK_RAS_LOG_HEAD0_LINE_MASK) == local && (head0 & LK_RAS_LOG_HEAD0_PC_MASK) == 0 &&
        (head0 & LK_RAS_LOG_HEAD0_TYPE_MASK) >> LK_RAS_LOG_HEAD0_TYPE_SHIFT == type && !found) {
      found = true;
      head1 = h1;
    }
    env.apb_write(LK_RAS_LOG_POP, 1);
  }
  return found;
}

// Scrub of an uncorrectable line
TB_TEST(scrub_uncorrectable, kBothBuilds, 200000,
        "a patrol scrub of a line with two stuck bits in one word reads it twice, completes without a write, "
        "counts and logs a UE, and later reads return SLVERR") {
  env.set_fill(Fill::kCodeword);
  env.start();
  uint64_t line;
  TxnPtr first;
  const uint32_t local = scrub_setup(env, 2345, line, first);
  const DramAddr d = dram_of(env, line);
  make_uncorrectable(env, first->beats[0]);
  const int64_t writes_before = env.pc(0).writes_to(d.key());
  const int64_t start = env.cycle();
  progress(env, "scrub of the uncorrectable line");
  check(scrub_once(env, local), "the scrub of the uncorrectable line did not return");
  int ue_reads = 0;
  if (const auto* reads = env.pc(0).read_log(d.key()))
    for (const ReadRecord& rec : *reads) ue_reads += rec.cycle > start && rec.ue;
  std::printf("scrub_uncorrectable: %d uncorrectable PHY reads of the line, %lld writes, UE_COUNT(0) %u\n", ue_reads,
              (long long)(env.pc(0).writes_to(d.key()) - writes_before), env.apb_read(LK_RAS_UE_COUNT(0)));
  check(ue_reads == 2, "the scrub did not read the uncorrectable line exactly twice");
  check(env.pc(0).writes_to(d.key()) == writes_before, "the scrub wrote the uncorrectable line");
  check(env.apb_read(LK_RAS_UE_COUNT(0)) >= 1, "UE_COUNT(0) did not count the scrub's UE");
  check(env.apb_read(LK_RAS_IRQ_RAW) & LK_RAS_IRQ_UE_MASK, "RAS_IRQ_RAW.UE not raised by the scrub");
  uint32_t head1 = 0;
  check(find_log(env, local, LK_RAS_LOG_TYPE_UE, head1), "no UE log entry of the scrubbed line");
  TxnPtr r = read_line(env, 0, 2, line);
  r->expect_resp = {kSlvErr};
  env.drain();
}

// Scrub of a line with one stored error
TB_TEST(scrub_corrected, kBothBuilds, 200000,
        "a patrol scrub of a line with one flipped stored bit writes back the corrected line, counts and logs a "
        "CE with its syndrome, and the stack then holds the written data") {
  env.set_fill(Fill::kCodeword);
  env.start();
  uint64_t line;
  TxnPtr first;
  const uint32_t local = scrub_setup(env, 2346, line, first);
  const DramAddr d = dram_of(env, line);
  const Column clean = env.pc(0).peek(d.key());
  Column flipped = clean;
  const int bit = 100 + int(env.rng().range(0, 100));
  flipped.data.flip(bit);
  env.pc(0).poke(d.key(), flipped);
  const int64_t writes_before = env.pc(0).writes_to(d.key());
  progress(env, "scrub of the line with one stored error");
  check(scrub_once(env, local), "the scrub of the corrected line did not return");
  env.run(kPhyWl + 2);
  std::printf("scrub_corrected: %lld writes of the line, CE_COUNT(0) %u\n",
              (long long)(env.pc(0).writes_to(d.key()) - writes_before), env.apb_read(LK_RAS_CE_COUNT(0)));
  check(env.pc(0).writes_to(d.key()) == writes_before + 1, "the scrub did not write the corrected line once");
  check(env.pc(0).peek(d.key()) == clean, "the stack does not hold the corrected line after the scrub");
  expect_reg(env, LK_RAS_CE_COUNT(0), 1, "CE_COUNT(0) after the scrub");
  uint32_t head1 = 0;
  if (find_log(env, local, LK_RAS_LOG_TYPE_CE, head1))
    expect_value(env, head1 & (LK_RAS_LOG_HEAD1_SYNDROME_MASK | LK_RAS_LOG_HEAD1_PROFILE_MASK), syndrome_low(bit),
                 LK_RAS_LOG_HEAD1, "syndrome of the scrub's CE");
  else TB_FAIL("no CE log entry of the scrubbed line");
  TxnPtr r = read_line(env, 0, 2, line);
  r->expect_resp = {kOkay};
  env.drain();
}

// Timing sets applied and refused under traffic, and a profile change under traffic
TB_TEST(timing_profile_change, kBothBuilds, 600000,
        "a stricter timing set applied under traffic and then the default set again, with writes refused while a "
        "PC has not applied; a region reassigned to a software profile and back while its lines are in flight") {
  env.set_fill(Fill::kCodeword);
  env.start();
  TrafficCfg cfg;
  cfg.hot_lines = make_hot(env, 16);
  standard_ports(env, 1.0);
  for (int p = 0; p < kPorts; p++) attach(env, p, cfg, 1000000);
  env.run(3000);
  reg_write(env, LK_CSR_IRQ_STATUS, 0xf, false, "IRQ_STATUS clear");

  TimingParams slow;
  slow.rcd = 10;
  slow.rp = 9;
  slow.ras = 21;
  slow.rc = 31;
  slow.rrd_s = 2;
  slow.rrd_l = 3;
  slow.faw = 14;
  slow.ccd_l = 3;
  slow.wtr_s = 3;
  slow.wtr_l = 6;
  slow.rtw = 5;
  slow.wr = 10;
  slow.rtp = 5;
  slow.rfcpb = 110;
  slow.rrefd = 6;
  slow.xp = 6;
  slow.xs = 180;
  const TimingParams sets[2] = {slow, TimingParams{}};
  for (int round = 0; round < 2; round++) {
    const TimingParams& p = sets[round];
    std::printf("progress: cycle %lld: applying the %s set under traffic\n", (long long)env.cycle(),
                round == 0 ? "stricter" : "default");
    env.timing_write(p);
    reg_write(env, LK_CSR_TIMING_APPLY, 1, false, "TIMING_APPLY");
    const int64_t applied = env.cycle();
    for (int pc = 0; pc < kPcs; pc++) env.pc(pc).checker().change_params(p, kOpen);

    // Try writes that must be refused while a PC still reads the shadow
    // Pending bits only clear, so a nonzero status read after a write shows that the write fell in the pending
    // window.
    const uint32_t t0 = env.apb_read(LK_CSR_TIMING0);
    bool timing_error = false, apply_error = false;
    env.apb_write(LK_CSR_TIMING0, t0, &timing_error);
    const uint32_t after_timing = env.apb_read(LK_CSR_TIMING_STATUS);
    env.apb_write(LK_CSR_TIMING_APPLY, 1, &apply_error);
    const uint32_t after_apply = env.apb_read(LK_CSR_TIMING_STATUS);
    std::printf("progress: TIMING_STATUS 0x%x after a TIMING0 write, 0x%x after a TIMING_APPLY write\n", after_timing,
                after_apply);
    if (after_timing)
      apb_expect(env, timing_error, true, LK_CSR_TIMING0, "write", "TIMING0 while TIMING_STATUS is not zero");
    if (after_apply)
      apb_expect(env, apply_error, true, LK_CSR_TIMING_APPLY, "write", "TIMING_APPLY while TIMING_STATUS is not zero");
    check(after_apply != 0, "every PC applied before the refused writes could be tried");

    uint32_t pending = (1u << kPcs) - 1;
    while (pending && env.cycle() - applied <= 4096 + 64) {
      const uint32_t now = env.apb_read(LK_CSR_TIMING_STATUS) & LK_CSR_TIMING_STATUS_PENDING_MASK;
      for (int pc = 0; pc < kPcs; pc++)
        if ((pending >> pc & 1) && !(now >> pc & 1)) {
          env.pc(pc).checker().confirm_params(env.cycle());
          std::printf("progress: cycle %lld: PC %d applied within %lld cycles\n", (long long)env.cycle(), pc,
                      (long long)(env.cycle() - applied));
          pending &= ~(1u << pc);
        }
    }
    if (pending) TB_FAIL("PCs 0x%x did not apply the timing set within 4,096 cycles", pending);
    check(env.apb_read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_TIMING_APPLIED_MASK, "IRQ_RAW.TIMING_APPLIED not set");
    reg_write(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_TIMING_APPLIED_MASK, false, "IRQ_STATUS clear");
    env.run(5000);
  }
  detach_all(env);
  env.drain();

  // Load profile 1 with the mask of profile 0 to keep the stored code valid
  progress(env, "profile change with traffic in flight");
  for (uint32_t w = 0; w < 4; w++)
    reg_write(env, LK_DEFECT_PROFILE_MASK(1, w), profile_mask_reset(0, w), false, "PROFILE_MASK(1)");
  const int region = 40;
  TrafficCfg local;
  local.window_base = line_at(env, 0, 0, region * 16, 0) & ~uint64_t(0xfffff);
  local.window_size = 1 << 20;
  local.hot = 0;
  local.lock = 0;
  std::vector<TxnPtr> logged;
  local.log = &logged;
  DramAddr probe = dram_of(env, local.window_base);
  std::printf("profile: traffic window 0x%09llx holds region %d of PC %d\n", (unsigned long long)local.window_base,
              probe.region(), probe.pc);
  for (int p = 0; p < kPorts; p++) attach(env, p, local, 1000000);
  const uint32_t total = uint32_t(AddrMap::kRegions * kPcs);
  for (int round = 0; round < 4; round++) {
    env.run(800);
    const uint32_t profile = round % 2 == 0 ? 1 : 0;
    const uint32_t assign = uint32_t(probe.region()) << LK_DEFECT_ASSIGN_REGION_SHIFT |
                            uint32_t(probe.pc) << LK_DEFECT_ASSIGN_PC_SHIFT | profile << LK_DEFECT_ASSIGN_PROFILE_SHIFT;
    reg_write(env, LK_DEFECT_ASSIGN, assign, false, "ASSIGN under traffic");
    expect_reg(env, LK_DEFECT_PROFILE_REFCOUNT(0), total - (profile == 1 ? 1 : 0), "PROFILE_REFCOUNT(0)");
    expect_reg(env, LK_DEFECT_PROFILE_REFCOUNT(1), profile, "PROFILE_REFCOUNT(1)");
    expect_reg(env, LK_DEFECT_PROFILE_BUSY, 1u | profile << 1, "PROFILE_BUSY");
    reg_write(env, LK_DEFECT_PROFILE_MASK(1, 1), 0x1, profile == 1, "PROFILE_MASK(1, 1) with the profile in use");
    expect_reg(env, LK_CSR_PROFILE_MASK(1, 1), profile == 1 ? 0 : 1, "installed PROFILE_MASK(1, 1)");
    if (profile == 0) reg_write(env, LK_DEFECT_PROFILE_MASK(1, 1), 0, false, "PROFILE_MASK(1, 1) restored");
    std::printf("progress: cycle %lld: region %d of PC %d on profile %u\n", (long long)env.cycle(), probe.region(),
                probe.pc, profile);
  }
  env.run(800);
  detach_all(env);
  env.drain();
  std::vector<uint64_t> lines;
  for (const TxnPtr& t : logged)
    if (t->write && lines.size() < 64) lines.push_back(t->beats.front().line);
  readback(env, lines);
}

}  // namespace

}  // namespace tb
