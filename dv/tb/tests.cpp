// Top-level tests
#include "tests.h"

#include <algorithm>
#include <cstdio>
#include <memory>
#include <numeric>

#include "lk_hbmc_regs.h"

namespace tb {

std::vector<TestInfo>& registry() {
  static std::vector<TestInfo> tests;
  return tests;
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

void detach_all(Env& env) {
  for (int p = 0; p < kPorts; p++) env.port(p).generator = nullptr;
}

TxnPtr read_line(Env& env, int port, int id, uint64_t addr, int len = 0) {
  TxnPtr t = make_read(env.map(), port, id, addr, len, 6, kIncr);
  env.port(port).submit(t);
  return t;
}

TxnPtr write_line(Env& env, int port, int id, uint64_t addr, Strobe strobe, int len = 0) {
  TxnPtr t = make_write(env.map(), env.rng(), port, id, addr, len, 6, kIncr, strobe);
  env.port(port).submit(t);
  return t;
}

bool wait_done(Env& env, const TxnPtr& t, int64_t limit = 20000) {
  return env.wait([&t] { return t->done_cycle != kNever; }, limit, "transaction completion");
}

void readback(Env& env, const std::vector<uint64_t>& lines) {
  std::printf("readback: %zu lines\n", lines.size());
  for (size_t k = 0; k < lines.size(); k++) read_line(env, int(k % kPorts), 200, lines[k]);
  env.drain();
}

void progress(Env& env, const char* what) {
  std::printf("progress: cycle %lld: %s\n", (long long)env.cycle(), what);
  std::fflush(stdout);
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

void check(bool ok, const char* what) {
  if (ok) Report::get().pass_check();
  else TB_FAIL("%s", what);
}

// Every port reads the 16 columns of one row of one bank over and over
void attach_streak(Env& env) {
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
    if (*count < 600 && m.queued() < 2 && env.rng().chance(0.3)) {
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

void perf_run(Env& env, const std::function<uint64_t(int port, int64_t n)>& address, const char* what,
              double target) {
  env.start();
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
  env.run(3000);
  progress(env, "warm-up done, measuring");
  env.start_windows();
  env.run(20000);
  int64_t outstanding = 0;
  for (int p = 0; p < kPorts; p++) outstanding += env.port(p).reads_outstanding();
  std::printf("perf: %lld reads outstanding over all ports at the end of the window\n", (long long)outstanding);
  report_slots(env, what, target);
  detach_all(env);
  env.drain();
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

}  // namespace

}  // namespace tb
