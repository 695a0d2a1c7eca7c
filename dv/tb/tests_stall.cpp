// PHY-update stall tests
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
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
constexpr int64_t kBoundPerBankAccess = 128;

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

// PHY updates back to back on PC 0, and the column commands of every bank
struct StallState {
  bool on = false;
  int asked = 0;
  int acks_before = 0;
  int64_t first_ack = kNever;
  int64_t end = kNever;
  std::array<std::array<std::vector<int64_t>, kBanks>, kPcs> columns;
  std::array<int64_t, kPcs> last_column{};
};

// Column commands to a bank in a window
int64_t columns_in(const std::vector<int64_t>& cycles, int64_t from, int64_t to) {
  return std::upper_bound(cycles.begin(), cycles.end(), to) - std::lower_bound(cycles.begin(), cycles.end(), from);
}

int64_t elapsed_of(const Txn& t) {
  const int64_t start = t.write ? std::max(t.addr_cycle, t.last_w_cycle) : t.addr_cycle;
  return t.done_cycle - start;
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

}  // namespace

// Other PCs during a long PHY-update stall of PC 0
TB_TEST(update_stall_other_pcs, kBothBuilds, 200000,
        "single-line reads and writes from every port to every PC, 48 outstanding per port, while PC 0 takes "
        "32 PHY updates back to back, each held 1,016 cycles; bursts to the other PCs meet the completion bound "
        "without an update allowance and keep completing, and every burst completes after the load stops") {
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

  // Log the column commands of every bank, and ask for each update in the cycle after the previous one ended
  auto stall = std::make_shared<StallState>();
  stall->last_column.fill(kNever);
  env.monitor = [&env, stall] {
    for (int pc = 0; pc < kPcs; pc++) {
      const Cmd& column = env.pc(pc).checker().last_column();
      if (column.cycle == stall->last_column[size_t(pc)]) continue;
      stall->last_column[size_t(pc)] = column.cycle;
      if (column.code >= kRd && column.code <= kWra)
        stall->columns[size_t(pc)][size_t(column.bank % kBanks)].push_back(column.cycle);
    }
    if (!stall->on) return;
    StackModel& stack = env.pc(0);
    if (stall->first_ack == kNever && stack.checker().upd_acks() > stall->acks_before) stall->first_ack = env.cycle();
    if (!stack.update_idle()) return;
    if (stall->asked < kStallUpdates) {
      stack.request_update(env.cycle() + 1, kStallHold);
      stall->asked++;
    } else if (stall->end == kNever) {
      stall->end = env.cycle();
    }
  };

  attach_stall_load(env, load);
  progress(env, "load on every PC");
  env.run(kStallWarmUp);
  stall->acks_before = env.pc(0).checker().upd_acks();
  stall->on = true;
  progress(env, "PHY updates on PC 0");

  // Report the updates and the other PCs' completions as the stall runs
  int64_t next_report = env.cycle() + kStallReport;
  env.wait(
      [&] {
        if (env.cycle() >= next_report) {
          sweep(*load);
          int64_t others = 0;
          for (const TxnPtr& t : load->done)
            if (t->beats[0].pc != 0 && stall->first_ack != kNever && t->done_cycle >= stall->first_ack) others++;
          std::printf("progress: cycle %lld: %d PC 0 updates acknowledged, %lld bursts to other PCs done since the "
                      "first acknowledge\n",
                      (long long)env.cycle(), env.pc(0).checker().upd_acks() - stall->acks_before, (long long)others);
          std::fflush(stdout);
          next_report += kStallReport;
        }
        return stall->end != kNever;
      },
      int64_t(kStallUpdates) * (kPhyUpdAckLimit + kStallHold + 16), "end of the PC 0 updates");

  // Stop the load and drain
  load->running = false;
  detach_all(env);
  progress(env, "updates over, load stopped");
  env.drain(kStallDrain);
  env.monitor = nullptr;
  sweep(*load);
  progress(env, "drained");

  // Updates on PC 0 only, and no maintenance anywhere, so only PC 0's bursts had an allowance
  const int acks = env.pc(0).checker().upd_acks() - stall->acks_before;
  std::printf("stall: %d updates on PC 0 from cycle %lld to %lld\n", acks, (long long)stall->first_ack,
              (long long)stall->end);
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

  if (stall->first_ack == kNever) {
    TB_FAIL("PC 0 acknowledged no update, so no burst to another PC met the stall");
    return;
  }

  // Longest completion times, and the other PCs' bursts done in each half of the stall
  const int64_t middle = (stall->first_ack + stall->end) / 2;
  std::array<std::array<std::array<int64_t, 2>, kPcs>, kPorts> inside{};
  const TxnPtr* worst[2] = {nullptr, nullptr};
  for (const TxnPtr& t : load->done) {
    const int pc = t->beats[0].pc;
    const int group = pc == 0 ? 0 : 1;
    if (!worst[group] || elapsed_of(*t) > elapsed_of(**worst[group])) worst[group] = &t;
    if (t->done_cycle >= stall->first_ack && t->done_cycle <= stall->end)
      inside[size_t(t->port)][size_t(pc)][t->done_cycle < middle ? 0 : 1]++;
  }
  const char* const names[2] = {"PC 0", "other PCs"};
  for (int group = 0; group < 2; group++) {
    if (!worst[group]) continue;
    const Txn& t = **worst[group];
    std::printf("stall: longest completion, %s: %lld cycles (port %d id %d %s on PC %d, handshake at cycle %lld)\n",
                names[group], (long long)elapsed_of(t), t.port, t.id, t.write ? "write" : "read", t.beats[0].pc,
                (long long)t.addr_cycle);
  }
  std::printf("stall: %zu bursts completed in all\n", load->done.size());

  // Count the other PCs' bursts past the one-beat bound, and those past it also with the bank term of the
  // interface chapter. The AXI managers do not add that term, so this shows which of their failures stand.
  int64_t late = 0;
  int64_t late_with_banks = 0;
  int64_t worst_excess = 0;
  for (const TxnPtr& t : load->done) {
    const Beat& beat = t->beats[0];
    if (beat.pc == 0 || elapsed_of(*t) <= kBoundOneBeat) continue;
    late++;
    const int64_t start = t->done_cycle - elapsed_of(*t);
    const DramAddr at = DramAddr::from_key(beat.pc, beat.key);
    int64_t others = columns_in(stall->columns[size_t(beat.pc)][size_t(at.bank)], start, t->done_cycle);
    if (!t->write) others = std::max<int64_t>(others - 1, 0);
    const int64_t excess = elapsed_of(*t) - kBoundOneBeat - kBoundPerBankAccess * others;
    if (excess > 0) late_with_banks++;
    worst_excess = std::max(worst_excess, excess);
  }
  std::printf("stall: %lld bursts to other PCs past %lld cycles, %lld of them also past the bound with the bank "
              "term, by up to %lld cycles\n",
              (long long)late, (long long)kBoundOneBeat, (long long)late_with_banks, (long long)worst_excess);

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

}  // namespace tb
