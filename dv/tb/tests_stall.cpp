// PHY-update stall tests
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <unordered_map>
#include <vector>

#include "lk_hbmc_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kStallOutstanding = 48;
constexpr int kStallUpdates = 32;
constexpr int kStallHold = 1016;
constexpr int kStallLines = 256;
constexpr int64_t kStallWarmUp = 4000;
constexpr int64_t kStallReport = 2000;
constexpr int64_t kStallDrain = 100000;
constexpr int64_t kBoundOneBeat = 8192 + 256;

// Long-burst load: every port at the manager's limits, half of each kind at most on PC 0
constexpr int kLongReads = 64;
constexpr int kLongWrites = 32;
constexpr int kLongStalledReads = 32;
constexpr int kLongStalledWrites = 16;
constexpr int kLongBlocks = 64;
constexpr int kBlockLines = 64;
constexpr int64_t kLongMinDone = 8;
constexpr int64_t kLongDrain = 200000;
constexpr int64_t kBoundBase = 8192;
constexpr int64_t kBoundPerBeat = 256;

// PC 0 takes IDs 0 to 127 and the other PCs 128 to 255. A burst to another PC then never follows a stalled
// burst of the same ID, which would move the start of its bound.
constexpr int kStalledIds = 128;

// Bursts to PC 0 open at one port, at most, so that the other PCs keep a share of the 48 during the stall
constexpr int kStalledShare = 32;

// Bursts to each other PC that each port must complete in each half of the stall
constexpr int64_t kStallMinDone = 32;

// A line of the load and the writes sent to it
struct StallLine {
  uint64_t addr = 0;
  uint32_t key = 0;
  int64_t writes = 0;
};

// Single-line load and its results
struct StallLoad {
  std::array<std::vector<StallLine>, kPcs> lines;
  std::vector<TxnPtr> open;
  std::vector<TxnPtr> done;
  std::array<int, kPorts> to_pc0{};
  bool running = true;
};

// PHY updates back to back on PC 0
struct StallState {
  bool on = false;
  int asked = 0;
  int acks_before = 0;
  int64_t first_ack = kNever;
  int64_t end = kNever;
};

// Ask PC 0 for the next update as soon as the last one ends, until all have been asked
void step_stall(Env& env, StallState& stall) {
  if (!stall.on) return;
  StackModel& stack = env.pc(0);
  if (stall.first_ack == kNever && stack.checker().upd_acks() > stall.acks_before) stall.first_ack = env.cycle();
  if (!stack.update_idle()) return;
  if (stall.asked < kStallUpdates) {
    stack.request_update(env.cycle() + 1, kStallHold);
    stall.asked++;
  } else if (stall.end == kNever) {
    stall.end = env.cycle();
  }
}

// Warm the load up, then start the updates on PC 0
void start_stall(Env& env, StallState& stall) {
  env.run(kStallWarmUp);
  stall.acks_before = env.pc(0).checker().upd_acks();
  stall.on = true;
  progress(env, "PHY updates on PC 0");
}

// Wait for the last update, reporting as the stall runs
void wait_stall(Env& env, const StallState& stall, const std::function<void()>& report) {
  int64_t next_report = env.cycle() + kStallReport;
  env.wait(
      [&] {
        if (env.cycle() >= next_report) {
          report();
          std::fflush(stdout);
          next_report += kStallReport;
        }
        return stall.end != kNever;
      },
      int64_t(kStallUpdates) * (kPhyUpdAckLimit + kStallHold + 16), "end of the PC 0 updates");
}

// Check that PC 0 took every update, and that no other PC took one and no PC took a maintenance request
bool check_stall_counts(Env& env, const StallState& stall) {
  const int acks = env.pc(0).checker().upd_acks() - stall.acks_before;
  std::printf("stall: %d updates on PC 0 from cycle %lld to %lld\n", acks, (long long)stall.first_ack,
              (long long)stall.end);
  if (acks != kStallUpdates) TB_FAIL("PC 0 acknowledged %d updates, the test asked for %d", acks, kStallUpdates);
  else Report::get().pass_check();
  for (int pc = 0; pc < kPcs; pc++) {
    const int64_t maintenance = env.port(0).maint_of(pc);
    const int pc_acks = env.pc(pc).checker().upd_acks();
    std::printf("stall: PC %d: %d PHY updates and %lld maintenance requests in the run\n", pc, pc_acks,
                (long long)maintenance);
    if (maintenance != 0) TB_FAIL("PC %d: %lld maintenance requests counted", pc, (long long)maintenance);
    if (pc > 0 && pc_acks != 0) TB_FAIL("PC %d acknowledged %d PHY updates", pc, pc_acks);
    if (maintenance == 0 && (pc == 0 || pc_acks == 0)) Report::get().pass_check();
  }
  if (stall.first_ack != kNever) return true;
  TB_FAIL("PC 0 acknowledged no update, so no burst to another PC met the stall");
  return false;
}

int64_t elapsed_of(const Txn& t) { return t.done_cycle - t.addr_cycle; }

// Highest share of the completion bound used by the bursts to PC 0 and by those to other PCs
std::array<double, 2> bound_use(const std::vector<TxnPtr>& done) {
  std::array<double, 2> use{};
  for (const TxnPtr& t : done) {
    double& group = use[t->beats[0].pc == 0 ? 0 : 1];
    group = std::max(group, t->bound_use);
  }
  return use;
}

// Print the longest completion of each group and the highest bound use
void print_longest(const std::vector<TxnPtr>& done, const std::unordered_map<uint64_t, int64_t>& first_beat) {
  const Txn* worst[2] = {nullptr, nullptr};
  for (const TxnPtr& t : done) {
    const Txn*& group = worst[t->beats[0].pc == 0 ? 0 : 1];
    if (!group || elapsed_of(*t) > elapsed_of(*group)) group = t.get();
  }
  const char* const names[2] = {"PC 0", "other PCs"};
  const std::array<double, 2> use = bound_use(done);
  for (int group = 0; group < 2; group++) {
    if (!worst[group]) continue;
    const Txn& t = *worst[group];
    auto first = first_beat.find(t.uid);
    char data[40] = "";
    if (t.write) std::snprintf(data, sizeof(data), ", last W at %lld", (long long)t.last_w_cycle);
    else if (first != first_beat.end()) std::snprintf(data, sizeof(data), ", first R at %lld", (long long)first->second);
    std::printf("stall: longest completion, %s: %lld cycles from the handshake, bound %lld (port %d id %d %s of %d "
                "beats on PC %d, handshake at cycle %lld%s, done at %lld), highest bound use %.3f\n",
                names[group], (long long)elapsed_of(t), (long long)t.bound, t.port, t.id, t.write ? "write" : "read",
                t.beat_count(), t.beats[0].pc, (long long)t.addr_cycle, data, (long long)t.done_cycle,
                use[size_t(group)]);
  }
}

// Move the completed bursts to the done list
void sweep(StallLoad& load) {
  size_t kept = 0;
  for (const TxnPtr& t : load.open) {
    if (t->done_cycle == kNever) {
      load.open[kept++] = t;
      continue;
    }
    if (t->beats[0].pc == 0) load.to_pc0[size_t(t->port)]--;
    load.done.push_back(t);
  }
  load.open.resize(kept);
}

void attach_stall_load(Env& env, const std::shared_ptr<StallLoad>& load) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, load, rng](AxiMaster& m) {
      if (!load->running) return;
      sweep(*load);
      while (m.reads_outstanding() + m.writes_outstanding() + int(m.queued()) < kStallOutstanding) {
        const int pc = load->to_pc0[size_t(m.port())] < kStalledShare ? int(rng->range(0, kPcs - 1))
                                                                       : int(rng->range(1, kPcs - 1));
        StallLine& line = load->lines[size_t(pc)][size_t(rng->range(0, kStallLines - 1))];
        const int id = pc == 0 ? int(rng->range(0, kStalledIds - 1)) : int(rng->range(kStalledIds, 255));

        // Write a line only once its last write has reached the stack. The harness pairs each WR with one
        // host write of the line, and would count a second queued WR as maintenance.
        const bool write = rng->chance(0.5) && env.pc(pc).writes_to(line.key) == line.writes;
        TxnPtr t;
        if (write) {
          t = make_write(env.map(), *rng, m.port(), id, line.addr, 0, 6, kIncr, Strobe::kFull);
          line.writes++;
        } else {
          t = make_read(env.map(), m.port(), id, line.addr, 0, 6, kIncr);
          t->expect_resp = {kOkay};
        }
        m.submit(t);
        load->open.push_back(t);
        if (pc == 0) load->to_pc0[size_t(m.port())]++;
      }
    };
  }
}


// A 4 KiB block of one PC, with the writes sent to each of its lines
struct LongBlock {
  int pc = 0;
  uint64_t base = 0;
  std::array<uint32_t, kBlockLines> keys{};
  std::array<int64_t, kBlockLines> writes{};
};

// Long-burst load of every port
struct LongLoad {
  std::array<std::vector<LongBlock>, kPcs> blocks;
  std::vector<TxnPtr> open;
  std::array<int, kPorts> stalled_reads{};
  std::array<int, kPorts> stalled_writes{};
  bool running = true;
};

// Shape of one long burst inside its block
struct LongShape {
  int first = 0;
  int lines = 0;
  int size = 6;
  int len = 0;
};

LongShape long_shape(Rng& rng) {
  LongShape shape;

  // Draw a 256-beat narrow burst over the whole block now and then, as the largest burst AXI allows
  if (rng.range(0, 7) == 0) {
    shape.lines = kBlockLines;
    shape.size = 4;
    shape.len = 255;
    return shape;
  }

  shape.lines = rng.chance(0.5) ? kBlockLines : int(rng.range(2, kBlockLines));
  shape.first = int(rng.range(0, kBlockLines - shape.lines));
  shape.len = shape.lines - 1;
  return shape;
}

void attach_long_load(Env& env, const std::shared_ptr<LongLoad>& load) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, load, rng](AxiMaster& m) {
      if (!load->running) return;
      const size_t port = size_t(m.port());

      // Top up the reads
      while (m.reads_outstanding() + int(m.queued_reads()) < kLongReads) {
        const bool stalled = load->stalled_reads[port] < kLongStalledReads && rng->range(0, kPcs - 1) == 0;
        const int pc = stalled ? 0 : int(rng->range(1, kPcs - 1));
        const LongBlock& block = load->blocks[size_t(pc)][size_t(rng->range(0, kLongBlocks - 1))];
        const LongShape shape = long_shape(*rng);
        const int id = stalled ? int(rng->range(0, kStalledIds - 1)) : int(rng->range(kStalledIds, 255));
        TxnPtr t = make_read(env.map(), m.port(), id, block.base + uint64_t(shape.first) * 64, shape.len, shape.size,
                             kIncr);
        m.submit(t);
        load->open.push_back(t);
        if (stalled) load->stalled_reads[port]++;
      }

      // Top up the writes. A line takes a new write only once its last write has reached the stack, because
      // the harness pairs each WR with one host write and would count a second queued WR as maintenance.
      int tries = 0;
      while (m.writes_outstanding() + int(m.queued_writes()) < kLongWrites && tries++ < 8) {
        const bool stalled = load->stalled_writes[port] < kLongStalledWrites && rng->range(0, kPcs - 1) == 0;
        const int pc = stalled ? 0 : int(rng->range(1, kPcs - 1));
        LongBlock& block = load->blocks[size_t(pc)][size_t(rng->range(0, kLongBlocks - 1))];
        const LongShape shape = long_shape(*rng);
        bool landed = true;
        for (int n = shape.first; n < shape.first + shape.lines; n++)
          landed = landed && env.pc(pc).writes_to(block.keys[size_t(n)]) == block.writes[size_t(n)];
        if (!landed) continue;

        for (int n = shape.first; n < shape.first + shape.lines; n++) block.writes[size_t(n)]++;
        const int id = stalled ? int(rng->range(0, kStalledIds - 1)) : int(rng->range(kStalledIds, 255));
        TxnPtr t = make_write(env.map(), *rng, m.port(), id, block.base + uint64_t(shape.first) * 64, shape.len,
                              shape.size, kIncr, Strobe::kFull);
        m.submit(t);
        load->open.push_back(t);
        if (stalled) load->stalled_writes[port]++;
      }
    };
  }
}

}  // namespace

// Other PCs during a long PHY-update stall of PC 0
TB_TEST(update_stall_other_pcs, kBothBuilds, 200000,
        "single-line reads and writes from every port to every PC, 48 outstanding per port, while PC 0 takes "
        "32 PHY updates back to back, each held 1,016 cycles; every burst meets the completion bound, in which "
        "a burst to another PC has the updates only while its port has a burst to PC 0 in its direction, every "
        "port keeps completing bursts to the other PCs, and every burst completes after the load stops") {
  env.set_fill(Fill::kCodeword);
  env.start();

  // Check that patrol scrub is off
  check(env.apb_read(LK_RAS_SCRUB_INTERVAL) == 0, "SCRUB_INTERVAL is not 0 after reset");

  // Draw the lines of each PC away from the carve-out
  auto load = std::make_shared<StallLoad>();
  Rng& rng = env.rng();
  for (int pc = 0; pc < kPcs; pc++)
    for (int k = 0; k < kStallLines; k++) {
      StallLine line;
      line.addr = line_at(env, pc, int(rng.range(0, 63)), int(rng.range(0, 1023)), int(rng.range(0, 15)));
      line.key = dram_of(env, line.addr).key();
      load->lines[size_t(pc)].push_back(line);
    }

  // Ask for each update in the cycle after the previous one ended
  auto stall = std::make_shared<StallState>();
  env.monitor = [&env, stall] { step_stall(env, *stall); };

  attach_stall_load(env, load);
  progress(env, "load on every PC");
  start_stall(env, *stall);

  // Report the updates and the other PCs' completions as the stall runs
  wait_stall(env, *stall, [&] {
    sweep(*load);
    int64_t others = 0;
    for (const TxnPtr& t : load->done)
      if (t->beats[0].pc != 0 && stall->first_ack != kNever && t->done_cycle >= stall->first_ack) others++;
    const std::array<double, 2> use = bound_use(load->done);
    std::printf("progress: cycle %lld: %d PC 0 updates acknowledged, %lld bursts to other PCs done since the first "
                "acknowledge, highest bound use %.3f on PC 0 and %.3f on other PCs\n",
                (long long)env.cycle(), env.pc(0).checker().upd_acks() - stall->acks_before, (long long)others,
                use[0], use[1]);
  });

  // Stop the load and drain
  load->running = false;
  detach_all(env);
  progress(env, "updates over, load stopped");
  env.drain(kStallDrain);
  env.monitor = nullptr;
  sweep(*load);
  progress(env, "drained");

  // Updates on PC 0 only, and no maintenance anywhere
  if (!check_stall_counts(env, *stall)) return;

  // Longest completion times, and the other PCs' bursts done in each half of the stall
  const int64_t middle = (stall->first_ack + stall->end) / 2;
  std::array<std::array<std::array<int64_t, 2>, kPcs>, kPorts> inside{};
  int64_t past_one_beat = 0;
  for (const TxnPtr& t : load->done) {
    const int pc = t->beats[0].pc;
    if (pc != 0 && elapsed_of(*t) > kBoundOneBeat) past_one_beat++;
    if (t->done_cycle >= stall->first_ack && t->done_cycle <= stall->end)
      inside[size_t(t->port)][size_t(pc)][t->done_cycle < middle ? 0 : 1]++;
  }
  print_longest(load->done, {});
  std::printf("stall: %zu bursts completed in all, %lld to other PCs past 8,448 cycles from the handshake\n",
              load->done.size(), (long long)past_one_beat);

  // Check that every port kept completing bursts to every other PC
  for (int pc = 1; pc < kPcs; pc++) {
    std::array<int64_t, 2> total{};
    std::array<int64_t, 2> fewest{INT64_MAX, INT64_MAX};
    for (int p = 0; p < kPorts; p++)
      for (int half = 0; half < 2; half++) {
        const int64_t done = inside[size_t(p)][size_t(pc)][size_t(half)];
        total[size_t(half)] += done;
        fewest[size_t(half)] = std::min(fewest[size_t(half)], done);
        if (done < kStallMinDone)
          TB_FAIL("port %d completed only %lld bursts to PC %d in the %s half of the stall, at least %lld needed", p,
                  (long long)done, pc, half == 0 ? "first" : "second", (long long)kStallMinDone);
        else
          Report::get().pass_check();
      }
    std::printf("stall: PC %d: %lld and %lld bursts completed in the two halves of the stall, at least %lld and %lld "
                "from each port\n",
                pc, (long long)total[0], (long long)total[1], (long long)fewest[0], (long long)fewest[1]);
  }
}


// Shared port buffers during a long PHY-update stall of PC 0
TB_TEST(update_stall_long_bursts, kBothBuilds, 400000,
        "bursts of up to 64 lines from every port, 64 reads and 32 writes outstanding per port, up to half of "
        "them to PC 0, while PC 0 takes 32 PHY updates back to back; every burst meets the completion bound, in "
        "which a burst to another PC has the updates only while its port has a burst to PC 0 in its direction, "
        "and the other PCs keep completing bursts") {
  env.set_fill(Fill::kCodeword);

  // Keep every 4 KiB block in one PC, so a burst uses PC 0 or only other PCs
  env.map_cfg.granule = int(LK_MAP_GRANULE_MAX);
  env.start();
  check(env.apb_read(LK_RAS_SCRUB_INTERVAL) == 0, "SCRUB_INTERVAL is not 0 after reset");

  // Draw the blocks of each PC, one per region
  auto load = std::make_shared<LongLoad>();
  Rng& rng = env.rng();
  for (int pc = 0; pc < kPcs; pc++)
    for (int k = 0; k < kLongBlocks; k++) {
      LongBlock block;
      block.pc = pc;
      const int bank = int(rng.range(0, 3)) * 16 + int(rng.range(0, 3));
      block.base = line_at(env, pc, bank, k * 16 + int(rng.range(0, 15)), 0);
      for (int n = 0; n < kBlockLines; n++) {
        const DramAddr at = dram_of(env, block.base + uint64_t(n) * 64);
        check(at.pc == pc, "a block line maps to another PC");
        block.keys[size_t(n)] = at.key();
      }
      load->blocks[size_t(pc)].push_back(block);
    }

  auto stall = std::make_shared<StallState>();
  std::unordered_map<uint64_t, int64_t> first_beat;
  std::vector<TxnPtr> done;

  // Show where each port's bursts wait: R beats owed by accepted reads and the write whose W is next
  auto show_waits = [&] {
    for (int p = 0; p < kPorts; p++) {
      std::array<int64_t, 2> owed{};
      const Txn* next_w = nullptr;
      for (const TxnPtr& t : load->open) {
        if (t->port != p || t->addr_cycle == kNever) continue;
        if (!t->write) owed[t->beats[0].pc == 0 ? 0 : 1] += t->beat_count() - t->r_received;
        else if (t->w_sent < t->beat_count() && (!next_w || t->seq < next_w->seq)) next_w = t.get();
      }
      std::printf("stall: cycle %lld: port %d owes %lld R beats of accepted reads to PC 0 and %lld to other PCs",
                  (long long)env.cycle(), p, (long long)owed[0], (long long)owed[1]);
      if (next_w)
        std::printf(", next W is beat %d of %d of write id %d on PC %d, accepted at cycle %lld", next_w->w_sent,
                    next_w->beat_count(), next_w->id, next_w->beats[0].pc, (long long)next_w->addr_cycle);
      std::printf("\n");
    }
  };

  // Move completed bursts to the done list, show the waits at the first failure, and ask for each update
  // after the previous one. The managers judge every burst against the completion bound.
  bool shown = false;
  env.monitor = [&] {
    size_t kept = 0;
    for (const TxnPtr& t : load->open) {
      if (!t->write && t->r_received > 0 && !first_beat.count(t->uid)) first_beat[t->uid] = env.cycle();
      if (t->done_cycle == kNever) {
        load->open[kept++] = t;
        continue;
      }
      if (t->beats[0].pc == 0) {
        if (t->write) load->stalled_writes[size_t(t->port)]--;
        else load->stalled_reads[size_t(t->port)]--;
      }
      done.push_back(t);
    }
    load->open.resize(kept);
    if (!shown && Report::get().failures() > 0) {
      show_waits();
      shown = true;
    }

    step_stall(env, *stall);
  };

  attach_long_load(env, load);
  progress(env, "long bursts on every PC");
  start_stall(env, *stall);

  // Report the updates, the open bursts and the other PCs' completions as the stall runs
  wait_stall(env, *stall, [&] {
    int64_t others = 0;
    std::array<int64_t, 2> longest{};
    for (const TxnPtr& t : done) {
      const int group = t->beats[0].pc == 0 ? 0 : 1;
      if (group == 1 && stall->first_ack != kNever && t->done_cycle >= stall->first_ack) others++;
      longest[size_t(group)] = std::max(longest[size_t(group)], elapsed_of(*t));
    }
    int stalled = 0;
    for (int p = 0; p < kPorts; p++) stalled += load->stalled_reads[size_t(p)] + load->stalled_writes[size_t(p)];
    int64_t oldest = 0;
    for (const TxnPtr& t : load->open)
      if (t->beats[0].pc != 0 && t->addr_cycle != kNever) oldest = std::max(oldest, env.cycle() - t->addr_cycle);
    const std::array<double, 2> use = bound_use(done);
    std::printf("progress: cycle %lld: %d PC 0 updates acknowledged, %zu bursts open (%d to PC 0), %lld bursts to "
                "other PCs done since the first acknowledge, longest completion from the handshake %lld on PC 0 and "
                "%lld on other PCs, highest bound use %.3f and %.3f, oldest open burst to other PCs %lld cycles "
                "since its handshake\n",
                (long long)env.cycle(), env.pc(0).checker().upd_acks() - stall->acks_before, load->open.size(),
                stalled, (long long)others, (long long)longest[0], (long long)longest[1], use[0], use[1],
                (long long)oldest);
  });

  // Stop the load and drain
  load->running = false;
  detach_all(env);
  progress(env, "updates over, load stopped");
  env.drain(kLongDrain);
  progress(env, "drained");
  env.monitor = nullptr;
  for (const TxnPtr& t : load->open)
    if (t->done_cycle == kNever)
      TB_FAIL("port %d id %d %s addr %09llx, %d beats on PC %d: not complete after the drain", t->port, t->id,
              t->write ? "write" : "read", (unsigned long long)t->addr, t->beat_count(), t->beats[0].pc);
    else
      done.push_back(t);

  // Check the updates and that no maintenance ran
  if (!check_stall_counts(env, *stall)) return;

  // Print the longest completions, and count those past the bound of an idle system
  const int64_t middle = (stall->first_ack + stall->end) / 2;
  std::array<std::array<std::array<int64_t, 2>, kPcs>, kPorts> inside{};
  int64_t past_plain = 0;
  for (const TxnPtr& t : done) {
    const int pc = t->beats[0].pc;
    if (pc != 0 && elapsed_of(*t) > kBoundBase + kBoundPerBeat * t->beat_count()) past_plain++;
    if (t->done_cycle >= stall->first_ack && t->done_cycle <= stall->end)
      inside[size_t(t->port)][size_t(pc)][t->done_cycle < middle ? 0 : 1]++;
  }
  print_longest(done, first_beat);
  std::printf("stall: %zu bursts completed in all, %lld to other PCs past 8,192 + 256 per beat from the handshake\n",
              done.size(), (long long)past_plain);

  // Check that every port kept completing bursts to every other PC
  for (int pc = 1; pc < kPcs; pc++) {
    std::array<int64_t, 2> total{};
    for (int p = 0; p < kPorts; p++)
      for (int half = 0; half < 2; half++) {
        const int64_t count = inside[size_t(p)][size_t(pc)][size_t(half)];
        total[size_t(half)] += count;
        if (count < kLongMinDone)
          TB_FAIL("port %d completed only %lld bursts to PC %d in the %s half of the stall, at least %lld needed", p,
                  (long long)count, pc, half == 0 ? "first" : "second", (long long)kLongMinDone);
        else
          Report::get().pass_check();
      }
    std::printf("stall: PC %d: %lld and %lld bursts completed in the two halves of the stall\n", pc,
                (long long)total[0], (long long)total[1]);
  }
}

}  // namespace tb
