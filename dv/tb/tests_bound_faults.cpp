// Completion-bound tests under forwarding, partial-write and check-column fill streams
#include <algorithm>
#include <cstdio>
#include <memory>
#include <vector>

#include "lk_hbmc_regs.h"
#include "ols_codec.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kCarveOut = 8;
constexpr int64_t kDrainLimit = 60000;
constexpr int64_t kLateVictimDelay = 1000;

// Forward chain
constexpr int kForwardBank = 5;
constexpr int64_t kForwardStream = 30000;
constexpr int kSlowPortGap = 16;
constexpr int kFastPortReads = 16;
constexpr int kSlowPortReads = 2;

// Partial-write chain
constexpr int kChainLines = 16;
constexpr int kChainWrites = 8;
constexpr int64_t kChainStream = 50000;

// Degraded fill
constexpr int kFillRegion = 300;
constexpr int kEvictRegion = 301;
constexpr int kFillStreamRow = 2000;
constexpr int64_t kFillStreamLimit = 30000;
constexpr int kFillLead = 4;
constexpr int kAwakeGap = 32;
constexpr int64_t kAwakeRun = 1000;

// A request whose completion the test reports against its bound
struct Victim {
  const char* name;
  TxnPtr txn;
};

// Traffic that the case needs to keep arriving
struct Stream {
  bool on = true;
  int64_t stopped = kNever;
  std::vector<TxnPtr> sent;
};

// Print a victim's completion against its bound, and when it came relative to the end of the stream
void report_victims(const std::vector<Victim>& victims, const Stream& stream) {
  int64_t worst = 0;
  double worst_use = 0;
  for (const Victim& v : victims) {
    const Txn& t = *v.txn;
    if (t.done_cycle == kNever) {
      TB_FAIL("%s (%s %llu) never completed", v.name, t.write ? "write" : "read", (unsigned long long)t.uid);
      continue;
    }
    const int64_t elapsed = t.done_cycle - t.manager_count.start;
    const bool after = stream.stopped != kNever && t.done_cycle > stream.stopped;
    std::printf("victim %s: %s %llu port %d, handshake at cycle %lld, complete at cycle %lld, %lld cycles, bound "
                "%lld, elapsed/bound %.3f, %s the stream stopped at cycle %lld\n",
                v.name, t.write ? "write" : "read", (unsigned long long)t.uid, t.port, (long long)t.addr_cycle,
                (long long)t.done_cycle, (long long)elapsed, (long long)t.bound, t.bound_use,
                after ? "after" : "before", (long long)stream.stopped);
    worst = std::max(worst, elapsed);
    worst_use = std::max(worst_use, t.bound_use);
  }
  std::printf("victims: worst %lld cycles, worst elapsed/bound %.3f\n", (long long)worst, worst_use);
}

// Rate at which the stream's requests passed their address handshake
void report_stream(const char* what, const Stream& stream) {
  int64_t first = kNever, last = kNever, count = 0;
  for (const TxnPtr& t : stream.sent) {
    if (t->addr_cycle == kNever) continue;
    first = first == kNever ? t->addr_cycle : std::min(first, t->addr_cycle);
    last = std::max(last, t->addr_cycle);
    count++;
  }
  if (count < 2) {
    TB_FAIL("%s: the stream sent %lld requests", what, (long long)count);
    return;
  }
  std::printf("%s: %lld requests from cycle %lld to %lld, one every %.2f cycles\n", what, (long long)count,
              (long long)first, (long long)last, double(last - first) / double(count - 1));
}

// Stop the stream, then let every request complete
void stop_and_drain(Env& env, Stream& stream) {
  stream.on = false;
  stream.stopped = env.cycle();
  progress(env, "stream stopped");
  env.drain(kDrainLimit);
  detach_all(env);
}

TxnPtr read_at(Env& env, int port, int id, uint64_t addr) {
  TxnPtr t = make_read(env.map(), port, id, addr, 0, 6, kIncr);
  t->expect_resp = {kOkay};
  env.port(port).submit(t);
  return t;
}


// Give a region of every PC profile 7 at a carve-out slot, in the design and in the stack models
void assign_profile7(Env& env, int region, int slot) {
  for (int pc = 0; pc < kPcs; pc++) {
    env.apb_write(LK_DEFECT_ASSIGN_SLOT, uint32_t(slot));
    env.apb_write(LK_DEFECT_ASSIGN, uint32_t(region) << LK_DEFECT_ASSIGN_REGION_SHIFT |
                                        uint32_t(pc) << LK_DEFECT_ASSIGN_PC_SHIFT |
                                        uint32_t(7) << LK_DEFECT_ASSIGN_PROFILE_SHIFT);
    env.pc(pc).set_region(region, ols::profile7_mask(), slot);
  }
  std::printf("region %d: profile 7, slot %d\n", region, slot);
}

}  // namespace

TB_TEST(bound_forward_chain, kReducedOnly, 200000,
        "a full write of a line of PC 0, then reads of that line from both ports for longer than the completion "
        "bound, while reads to other rows of the write's bank wait") {
  env.set_fill(Fill::kCodeword);
  env.start();
  const uint64_t line = line_at(env, 0, kForwardBank, 100, 3);
  const uint32_t key = dram_of(env, line).key();

  // Send the write and, just after it, a read to another row of its bank
  TxnPtr write = write_line(env, 0, 1, line, Strobe::kFull);
  write->expect_resp = {kOkay};
  env.wait([&] { return write->addr_cycle != kNever && write->w_sent == 1; }, 1000, "handshakes of the full write");
  std::vector<Victim> victims;
  victims.push_back({"early", read_at(env, 1, 2, line_at(env, 0, kForwardBank, 200, 7))});
  progress(env, "full write and first victim sent, reads of the line start");

  // Read the line as fast as port 0 can, and now and then from port 1, which carries the victims. The reads in
  // flight are capped because every beat outstanding when a victim starts adds to its bound.
  auto stream = std::make_shared<Stream>();
  env.port(0).cfg.max_reads = kFastPortReads;
  env.port(1).cfg.max_reads = kSlowPortReads + 2;
  env.port(0).generator = [&env, stream, line](AxiMaster& m) {
    while (stream->on && m.queued() < 2) {
      stream->sent.push_back(make_read(env.map(), m.port(), 4 + int(stream->sent.size() % 8), line, 0, 6, kIncr));
      m.submit(stream->sent.back());
    }
  };
  env.port(1).generator = [&env, stream, line](AxiMaster& m) {
    if (stream->on && m.queued() == 0 && m.reads_outstanding() < kSlowPortReads && env.cycle() % kSlowPortGap == 0) {
      stream->sent.push_back(make_read(env.map(), m.port(), 12, line, 0, 6, kIncr));
      m.submit(stream->sent.back());
    }
  };

  // Send a second victim once the write has passed the age cap
  env.run(kLateVictimDelay);
  victims.push_back({"late", read_at(env, 1, 3, line_at(env, 0, kForwardBank, 300, 9))});
  progress(env, "late victim sent");
  env.run(kForwardStream - kLateVictimDelay);
  const int64_t writes_during = env.pc(0).writes_to(key);
  stop_and_drain(env, *stream);

  report_stream("reads of the written line", *stream);
  const int64_t wr = env.pc(0).last_write_cycle(key);
  std::printf("full write: WR at cycle %lld, %lld WRs of the line while the reads arrived\n", (long long)wr,
              (long long)writes_during);
  report_victims(victims, *stream);
}

TB_TEST(bound_partial_write_chain, kReducedOnly, 200000,
        "a read of PC 0, then a stream of partial writes to other banks of PC 0 over 16 lines, each behind an "
        "earlier write of its own line, and a second read while they run") {
  env.set_fill(Fill::kCodeword);
  env.start();

  // Send the read first
  std::vector<Victim> victims;
  victims.push_back({"early", read_at(env, 1, 2, line_at(env, 0, 10, 500, 0))});
  env.wait([&] { return victims[0].txn->addr_cycle != kNever; }, 1000, "AR handshake of the read");
  progress(env, "read sent, partial writes start");

  // Cycle the partial writes over four columns of four banks
  std::vector<uint64_t> lines;
  for (int n = 0; n < kChainLines; n++) lines.push_back(line_at(env, 0, 20 + 4 * (n % 4), 600, n / 4));
  auto stream = std::make_shared<Stream>();
  env.port(0).cfg.max_writes = kChainWrites;
  env.port(0).generator = [&env, stream, lines](AxiMaster& m) {
    while (stream->on && m.queued() < 2) {
      const size_t n = stream->sent.size();
      TxnPtr t = make_write(env.map(), env.rng(), m.port(), 4 + int(n % 4), lines[n % lines.size()], 0, 6, kIncr,
                            Strobe::kPartial);
      stream->sent.push_back(t);
      m.submit(t);
    }
  };

  // Send a second read once the writes run
  env.run(kLateVictimDelay);
  victims.push_back({"late", read_at(env, 1, 3, line_at(env, 0, 10, 700, 5))});
  progress(env, "second read sent");
  env.run(kChainStream - kLateVictimDelay);
  stop_and_drain(env, *stream);

  report_stream("partial writes", *stream);
  report_victims(victims, *stream);
}

TB_TEST(bound_degraded_fill_stream, kReducedOnly, 200000,
        "a read of a degraded line of PC 0 whose check column is not cached, while row hits stream to the bank of "
        "that check column at the 1x refresh rate") {
  env.set_fill(Fill::kCodeword);
  env.map_cfg.carve_k = kCarveOut;
  env.start();
  env.wait([&env] { return (env.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_BUSY_MASK) == 0; }, 4000,
           "ASSIGN_STATUS.BUSY to clear after reset");
  assign_profile7(env, kFillRegion, 0);
  assign_profile7(env, kEvictRegion, 4);
  env.run(16);

  // Find the check column of the line from the model's carve-out layout
  StackModel& stack = env.pc(0);
  const TimingChecker& checker = stack.checker();
  const uint64_t line = line_at(env, 0, 5, 16 * kFillRegion + 3, 7);
  const uint32_t ccol = stack.ccol_of(dram_of(env, line).key());
  const DramAddr column = DramAddr::from_key(0, ccol);
  std::printf("read line %09llx: check column at bank %d row %d column %d, cache set %d\n", (unsigned long long)line,
              column.bank, column.row, column.col, cache_set(ccol));
  check(ccol != 0 && column.bank != dram_of(env, line).bank, "the line has no check column in another bank");

  // Write the line and let its check column be written back
  write_line(env, 0, 1, line, Strobe::kFull)->expect_resp = {kOkay};
  env.drain();
  env.wait_ccol_clean("writeback of the line's check column");

  // Evict it by full writes to lines of the other region whose check columns share its cache set
  std::vector<uint64_t> evictors;
  for (int bank = 0; bank < 64 && evictors.size() < 8; bank++)
    for (int row = 0; row < 16 && evictors.size() < 8; row++) {
      const uint64_t other = line_at(env, 0, bank, 16 * kEvictRegion + row, (bank + row) % 16);
      if (cache_set(stack.ccol_of(dram_of(env, other).key())) == cache_set(ccol)) evictors.push_back(other);
    }
  progress(env, "evicting the check column");
  for (uint64_t other : evictors) {
    write_line(env, 0, 1, other, Strobe::kFull)->expect_resp = {kOkay};
    env.drain();
  }
  env.wait_ccol_clean("writeback of the evicting lines' check columns");

  // Keep PC 0 awake with reads of another bank, so that idle-bank refresh pays what each bank owes, and start the
  // row hits just after a refresh of the check column's bank. A powered-down PC lets its banks run up a debt.
  const uint64_t awake = line_at(env, 0, column.bank ^ 32, kFillStreamRow, 0);
  env.port(1).generator = [&env, awake](AxiMaster& m) {
    if (m.idle() && env.cycle() % kAwakeGap == 0) m.submit(make_read(env.map(), m.port(), 1, awake, 0, 6, kIncr));
  };
  env.run(kAwakeRun);
  const int64_t refreshed = checker.bank_refreshed(column.bank);
  env.wait([&] { return checker.bank_refreshed(column.bank) > refreshed; }, checker.params().refi + kAwakeRun,
           "refresh of the check column's bank while PC 0 is awake");
  env.port(1).generator = nullptr;
  env.wait([&env] { return env.port(1).idle(); }, 1000, "last read that kept PC 0 awake");

  // Stream row hits as fast as port 0 can, and send the read once a few of them are in
  auto stream = std::make_shared<Stream>();
  env.port(0).generator = [&env, stream, column](AxiMaster& m) {
    while (stream->on && m.queued() < 2) {
      const int col = int(stream->sent.size() % 16);
      stream->sent.push_back(
          make_read(env.map(), m.port(), 4 + col % 4, line_at(env, 0, column.bank, kFillStreamRow, col), 0, 6, kIncr));
      m.submit(stream->sent.back());
    }
  };
  progress(env, "row hits to the check column's bank start");
  env.wait(
      [&] {
        return std::count_if(stream->sent.begin(), stream->sent.end(),
                             [](const TxnPtr& t) { return t->addr_cycle != kNever; }) >= kFillLead;
      },
      1000, "first row hits");

  // Watch for the fill and for the refreshes of its bank
  std::vector<Victim> victims;
  victims.push_back({"degraded read", read_at(env, 1, 2, line)});
  int64_t fill = kNever;
  int64_t last_refresh = checker.bank_refreshed(column.bank);
  int refreshes = 0;
  env.monitor = [&] {
    const Cmd& c = checker.last_column();
    if (fill == kNever && c.cycle == env.cycle() - 1 && (c.code == kRd || c.code == kRda) && c.bank == column.bank &&
        c.addr == column.col && checker.bank_row(column.bank) == column.row)
      fill = c.cycle;
    if (checker.bank_refreshed(column.bank) != last_refresh) {
      last_refresh = checker.bank_refreshed(column.bank);
      refreshes++;
    }
  };
  const TxnPtr& read = victims[0].txn;
  for (int64_t n = 0; n < kFillStreamLimit && read->done_cycle == kNever; n++) env.step();
  env.monitor = nullptr;
  stop_and_drain(env, *stream);

  report_stream("row hits", *stream);
  if (fill == kNever) TB_FAIL("no RD of the check column was seen after the read, so the case was not set up");
  else
    std::printf("fill: RD of the check column at cycle %lld, %lld cycles after the read's handshake, after %d "
                "refreshes of its bank\n",
                (long long)fill, (long long)(fill - read->addr_cycle), refreshes);
  report_victims(victims, *stream);
}

}  // namespace tb
