// Completion-bound tests of the switch
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "lk_hbmc_regs.h"
#include "tests.h"

namespace tb {

namespace {

// Terms of the completion bound
constexpr int64_t kBoundBase = 8192;
constexpr int64_t kBoundPerBeat = 256;
constexpr int64_t kBoundPerQueuedBeat = 512;
constexpr int64_t kBoundPerUpdate = kPhyUpdAckLimit + kPhyUpdMax;
constexpr int64_t kBoundPerApply = 4096;
constexpr int64_t kOtherLines = int64_t(kPorts) * kPcs - 1;

constexpr int kBusyPc = 0;
constexpr int kHostWriteSlots = 32;
constexpr int64_t kCheckEvery = 256;
constexpr int64_t kReportEvery = 5000;
constexpr int64_t kDrainLimit = 200000;
constexpr int kPipelineSamples = 4;

// Write-credit sweep
constexpr int64_t kSweepLead = 500;
constexpr int64_t kSweepMargin = 2000;
constexpr int kSweepVictimGap = 64;
const std::array<int, 2> kSweepWriteBanks = {5, 6};
constexpr int kSweepVictimBank = 40;

// Declined grants
constexpr int kLoadReadsBusy = kPorts == 2 ? 60 : 32;
constexpr int kLoadWritesBusy = 2;
constexpr int kPortReads = 64;
constexpr int64_t kDeclinePhase = 40000;
constexpr int kProbeGap = 32;
constexpr int kLoadBank = 5;
constexpr int kLoadWriteBank = 12;
constexpr int kProbeBank = 9;

// Rows that the load's reads step through, so that each read is a row miss
constexpr int kLoadRows = 16384;

int64_t bound_of(int64_t beats, int64_t all_beats, int64_t own_beats) {
  return kBoundBase + kBoundPerBeat * beats + kBoundPerQueuedBeat * (all_beats + kOtherLines * own_beats);
}

// A single-line write to the busy PC, judged at the switch
struct Probe {
  TxnPtr txn;
  std::string group;
  int64_t start = kNever;
  int64_t all_beats = 0;
  int64_t own_beats = 0;
  int64_t updates = 0;
  int64_t applies = 0;
  int64_t elapsed = 0;
  int64_t bound = 0;
  int64_t passed = 0;
  bool late = false;
  bool overtaken = false;
};

using ProbePtr = std::shared_ptr<Probe>;

struct ProbeStats {
  int64_t count = 0;
  int64_t worst_elapsed = 0;
  double worst_use = 0;
  int64_t worst_passed = 0;
  int64_t worst_passed_limit = 0;
  ProbePtr worst;
};

// Follows every write that the test sends to the busy PC. A write's B comes a fixed number of cycles after the
// switch has granted its line, because the PC's credit guarantees it a place. The Bs of other ports' writes
// that come later than that after a probe's start, and before the probe's own B, are lines that the busy PC
// took while the probe waited. At most NUM_PORTS x NUM_PCS - 1 lines of other ports may pass each line of the
// probe's port. Reads that pass are not seen, so the count is a floor.
class SwitchWatch {
 public:
  explicit SwitchWatch(Env& env) : env_(env) {}

  void write(AxiMaster& master, const TxnPtr& t) {
    master.submit(t);
    if (on_busy_pc(*t)) writes_.push_back(t);
  }

  ProbePtr probe(AxiMaster& master, const TxnPtr& t, const std::string& group) {
    if (master.writes_outstanding() > 0 || master.queued_writes() > 0)
      TB_FAIL("port %d: a probe was sent behind another write of its port", master.port());
    auto probe = std::make_shared<Probe>();
    probe->txn = t;
    probe->group = group;
    probes_.push_back(probe);
    write(master, t);
    return probe;
  }

  // Unloaded latency from the last W beat to B, which every write pays after its grant
  void set_pipeline(int64_t cycles) { pipeline_ = cycles; }
  int64_t pipeline() const { return pipeline_; }

  void step() {
    const int64_t now = env_.cycle() - 1;

    // Log the Bs of writes to the busy PC
    size_t kept = 0;
    for (const TxnPtr& t : writes_) {
      if (t->done_cycle == kNever) {
        writes_[kept++] = t;
        continue;
      }
      accepted_[size_t(t->port)].push_back(t->done_cycle);
      accepted_total_++;
    }
    writes_.resize(kept);

    // Count the busy PC's WRs
    const Cmd& column = env_.pc(kBusyPc).checker().last_column();
    if (column.cycle == now && (column.code == kWr || column.code == kWra)) issued_++;

    // Start, follow and judge the probes
    kept = 0;
    for (const ProbePtr& probe : probes_) {
      const Txn& t = *probe->txn;
      if (probe->start == kNever && t.addr_cycle != kNever && t.last_w_cycle != kNever) begin(*probe, now);
      if (t.done_cycle == kNever) {
        probes_[kept++] = probe;
        continue;
      }
      if (probe->start == kNever) begin(*probe, t.done_cycle);
      judge(probe, t.done_cycle);
    }
    probes_.resize(kept);

    if (now % kCheckEvery == 0)
      for (const ProbePtr& probe : probes_)
        if (probe->start != kNever) check_open(*probe, now);
  }

  // Writes that the busy PC has taken and not yet issued, which hold its host write slots
  int64_t slots_taken() const { return accepted_total_ - issued_; }
  int64_t accepted(int port) const { return int64_t(accepted_[size_t(port)].size()); }
  size_t open_probes() const { return probes_.size(); }

  void print_groups(const char* test) const {
    std::printf("%s: other ports' writes counted from %lld cycles after a probe's start\n", test,
                (long long)pipeline_);
    for (const auto& [name, stats] : groups_) {
      if (!stats.worst) continue;
      const Probe& worst = *stats.worst;
      const Txn& t = *worst.txn;
      std::printf("%s: %-34s %6lld probes, longest %6lld cycles, worst elapsed/bound %.3f (port %d addr %09llx, "
                  "start %lld, B %lld, bound %lld with %lld beats outstanding on PC %d, %lld of them its port's), "
                  "most writes of other ports taken ahead %lld of %lld allowed\n",
                  test, name.c_str(), (long long)stats.count, (long long)stats.worst_elapsed, stats.worst_use, t.port,
                  (unsigned long long)t.addr, (long long)worst.start, (long long)t.done_cycle, (long long)worst.bound,
                  (long long)worst.all_beats, kBusyPc, (long long)worst.own_beats, (long long)stats.worst_passed,
                  (long long)stats.worst_passed_limit);
    }
  }

  void check_drained() {
    for (const ProbePtr& probe : probes_)
      TB_FAIL("probe of port %d addr %09llx not complete after the drain", probe->txn->port,
              (unsigned long long)probe->txn->addr);
    if (probes_.empty()) Report::get().pass_check();
  }

 private:
  static bool on_busy_pc(const Txn& t) {
    for (const Beat& beat : t.beats)
      if (!beat.inside || beat.pc != kBusyPc) return false;
    return true;
  }

  // Take the beats outstanding on the busy PC when the count starts; the probe's port has no other write, so
  // the busy PC is the probe's only PC
  void begin(Probe& probe, int64_t now) {
    probe.start = now;
    probe.all_beats = env_.beats_outstanding(kBusyPc);
    probe.own_beats = env_.port(probe.txn->port).beats_outstanding(kBusyPc);
    probe.updates = env_.port(0).requests_of(kBusyPc);
    probe.applies = env_.port(0).applies_of();
  }

  int64_t passed(const Probe& probe, int64_t to) const {
    int64_t count = 0;
    const int64_t from = probe.start + pipeline_;
    for (int p = 0; p < kPorts; p++) {
      if (p == probe.txn->port) continue;
      const std::vector<int64_t>& log = accepted_[size_t(p)];
      count += std::upper_bound(log.begin(), log.end(), to) - std::upper_bound(log.begin(), log.end(), from);
    }
    return count;
  }

  void measure(Probe& probe, int64_t to) {
    probe.elapsed = to - probe.start;
    probe.bound = bound_of(probe.txn->beat_count(), probe.all_beats, probe.own_beats) +
                  kBoundPerUpdate * (env_.port(0).requests_of(kBusyPc) - probe.updates) +
                  kBoundPerApply * (env_.port(0).applies_of() - probe.applies);
    probe.passed = passed(probe, to);
  }

  void fail_late(const Probe& probe, const char* what) {
    const Txn& t = *probe.txn;
    TB_FAIL("cycle %lld: probe write of port %d addr %09llx %s %lld cycles after its start at cycle %lld, past its "
            "bound of %lld (%lld beats outstanding on PC %d at the start, %lld of them its port's)",
            (long long)(env_.cycle() - 1), t.port, (unsigned long long)t.addr, what, (long long)probe.elapsed,
            (long long)probe.start, (long long)probe.bound, (long long)probe.all_beats, kBusyPc,
            (long long)probe.own_beats);
  }

  void fail_overtaken(const Probe& probe, const char* what) {
    const Txn& t = *probe.txn;
    TB_FAIL("cycle %lld: probe write of port %d addr %09llx %s: PC %d took %lld writes of other ports after its "
            "start at cycle %lld, more than the %lld that may pass its port's %lld lines",
            (long long)(env_.cycle() - 1), t.port, (unsigned long long)t.addr, what, kBusyPc, (long long)probe.passed,
            (long long)probe.start, (long long)(kOtherLines * probe.own_beats), (long long)probe.own_beats);
  }

  void check_open(Probe& probe, int64_t now) {
    measure(probe, now);
    if (!probe.late && probe.elapsed > probe.bound) {
      probe.late = true;
      fail_late(probe, "still waiting");
    }
    if (!probe.overtaken && probe.passed > kOtherLines * probe.own_beats) {
      probe.overtaken = true;
      fail_overtaken(probe, "still waiting");
    }
  }

  void judge(const ProbePtr& pointer, int64_t done) {
    Probe& probe = *pointer;
    measure(probe, done);
    if (probe.elapsed > probe.bound) {
      if (!probe.late) fail_late(probe, "completed");
    } else {
      Report::get().pass_check();
    }
    const int64_t limit = kOtherLines * probe.own_beats;
    if (probe.passed > limit) {
      if (!probe.overtaken) fail_overtaken(probe, "completed");
    } else {
      Report::get().pass_check();
    }

    ProbeStats& stats = groups_[probe.group];
    const double use = double(probe.elapsed) / double(probe.bound);
    stats.count++;
    stats.worst_elapsed = std::max(stats.worst_elapsed, probe.elapsed);
    if (probe.passed >= stats.worst_passed) {
      stats.worst_passed = probe.passed;
      stats.worst_passed_limit = limit;
    }
    if (!stats.worst || use > stats.worst_use) {
      stats.worst_use = use;
      stats.worst = pointer;
    }
  }

  Env& env_;
  std::vector<TxnPtr> writes_;
  std::vector<ProbePtr> probes_;
  std::array<std::vector<int64_t>, kPorts> accepted_;
  int64_t accepted_total_ = 0;
  int64_t issued_ = 0;
  int64_t pipeline_ = 0;
  std::map<std::string, ProbeStats> groups_;
};

void check_no_scrub(Env& env) {
  check(env.apb_read(LK_RAS_SCRUB_INTERVAL) == 0, "SCRUB_INTERVAL is not 0 after reset");
}

// Send one write to the busy PC from each port in turn on an idle block, and take the shortest time from its
// last W beat to its B
void measure_pipeline(Env& env, SwitchWatch& watch) {
  int64_t shortest = kOpen;
  int64_t longest = 0;
  for (int sample = 0; sample < kPipelineSamples; sample++)
    for (int p = 0; p < kPorts; p++) {
      const uint64_t addr = line_at(env, kBusyPc, 60 + p % 4, 50 + sample, p);
      TxnPtr t = make_write(env.map(), env.rng(), p, 0, addr, 0, 6, kIncr, Strobe::kFull);
      watch.write(env.port(p), t);
      wait_done(env, t);
      if (t->done_cycle == kNever) return;
      const int64_t cycles = t->done_cycle - std::max(t->addr_cycle, t->last_w_cycle);
      shortest = std::min(shortest, cycles);
      longest = std::max(longest, cycles);
      env.run(16);
    }
  std::printf("pipeline: unloaded write to PC %d, B %lld to %lld cycles after the last W beat\n", kBusyPc,
              (long long)shortest, (long long)longest);
  watch.set_pipeline(shortest);
}

// Run the body and print the figures even when the run stops early
template <class Body>
void run_switch(Env& env, SwitchWatch& watch, const char* test, Body body) {
  try {
    body();
  } catch (const StopTest&) {
    env.monitor = nullptr;
    watch.print_groups(test);
    throw;
  }
  env.monitor = nullptr;
  watch.print_groups(test);
}

// Roles of one phase of the write-credit sweep, the bursts that each reader and writer keeps outstanding, and
// the banks that the writes go to
struct SweepPhase {
  const char* name;
  int victim;
  std::vector<int> readers;
  std::vector<int> writers;
  int reads;
  int writes;
  int write_banks;
};

// Write the shadow and wait until every PC has taken it
void apply_timing(Env& env, const TimingParams& params) {
  env.timing_write(params);
  env.apb_write(LK_CSR_TIMING_APPLY, 1);
  const int64_t applied = env.cycle();
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).checker().change_params(params, kOpen);
  uint32_t pending = (1u << kPcs) - 1;
  while (pending) {
    const uint32_t status = env.apb_read(LK_CSR_TIMING_STATUS) & LK_CSR_TIMING_STATUS_PENDING_MASK;
    for (int pc = 0; pc < kPcs; pc++)
      if ((pending >> pc & 1) && !(status >> pc & 1)) {
        env.pc(pc).checker().confirm_params(env.cycle());
        pending &= ~(1u << pc);
      }
    if (env.cycle() - applied > kBoundPerApply + 64) {
      TB_FAIL("PCs 0x%x did not apply the new timing set within 4,096 cycles", pending);
      return;
    }
  }
  std::printf("progress: cycle %lld: tRAS %d, tRC %d applied on every PC\n", (long long)env.cycle(), params.ras,
              params.rc);
}

// Role of one port in a declined-grant phase: a loading port or a probing port, and the other PCs that it
// reads
struct DeclineRole {
  bool load = false;
  bool writes = false;
  std::vector<int> pcs;
};

std::vector<int> pcs_from(int first, int last) {
  std::vector<int> pcs;
  for (int pc = first; pc <= last; pc++) pcs.push_back(pc);
  return pcs;
}

// Even ports load, and every port reads every other PC
std::array<DeclineRole, kPorts> mixed_roles() {
  std::array<DeclineRole, kPorts> roles;
  for (int p = 0; p < kPorts; p++) {
    roles[size_t(p)].load = p % 2 == 0;
    roles[size_t(p)].writes = p % 2 == 0;
    roles[size_t(p)].pcs = pcs_from(1, kPcs - 1);
  }
  return roles;
}

// A probing port that alone reads k other PCs accepts them in turn and comes back to PC 0 every k cycles, so
// with a credit every 24 cycles PC 0's grant can meet it at the same point of its turn each time. The ports
// that only probe follow the others, so that a line taken in the second iteration in their place is a write
// and is counted.
std::array<DeclineRole, kPorts> own_pc_roles() {
  std::array<DeclineRole, kPorts> roles;
  if (kPorts == 2) {
    roles[0].load = true;
    roles[1].pcs = {1};
    return roles;
  }
  roles[0].load = true;
  roles[1].pcs = pcs_from(1, 2);
  roles[3].load = true;
  roles[4].pcs = pcs_from(3, 5);
  roles[6].load = true;
  roles[7].pcs = pcs_from(6, 7);
  return roles;
}

}  // namespace

TB_TEST(bound_write_credit_sweep, kFullOnly, 1500000,
        "some ports stream reads and others full writes to PC 0, the writes to fresh rows of one or two banks so "
        "that the PC's host write slots stay full, while one port sends single writes to PC 0; each single write meets the "
        "completion bound and no more writes of other ports than the switch rules allow pass it, with one, four "
        "and six writers, the six to one bank") {
  env.set_fill(Fill::kCodeword);
  env.start();
  check_no_scrub(env);

  SwitchWatch watch(env);

  // Keep the reads within the 24 host credits that 32 queued writes leave, so that the writes keep every
  // write slot taken. The writers follow the readers in the switch's round robin and the victim comes last.
  // Writes to one bank return a write credit only every row cycle, so more reads are granted between two.
  const std::vector<SweepPhase> phases = {
      {"one reader, one writer", 0, {1}, {2}, 24, 16, 2},
      {"three readers, four writers", 0, {1, 2, 3}, {4, 5, 6, 7}, 8, 4, 2},
      {"one reader, six writers to one bank", 0, {1}, {2, 3, 4, 5, 6, 7}, 24, 4, 1},
  };

  run_switch(env, watch, "write credit sweep", [&] {
    env.monitor = [&] { watch.step(); };
    measure_pipeline(env, watch);

    Rng& rng = env.rng();
    int64_t stream_lines = 0;
    int64_t victim_lines = 0;
    bool streaming = false;
    for (const SweepPhase& phase : phases) {
      std::printf("progress: cycle %lld: phase %s, port %d sends single writes\n", (long long)env.cycle(),
                  phase.name, phase.victim);

      const int reads = phase.reads;
      const int writes = phase.writes;

      // Stream reads of other banks
      for (int p : phase.readers) {
        env.port(p).cfg.max_reads = reads;
        env.port(p).generator = [&env, &rng, &streaming, reads](AxiMaster& m) {
          while (streaming && int(m.queued_reads()) + m.reads_outstanding() < reads) {
            const uint64_t addr = line_at(env, kBusyPc, int(rng.range(16, 31)), int(rng.range(0, 63)),
                                          int(rng.range(0, 15)));
            m.submit(make_read(env.map(), m.port(), int(rng.range(0, 7)), addr, 0, 6, kIncr));
          }
        };
      }

      // Stream full writes to fresh rows of the phase's banks
      for (int p : phase.writers) {
        env.port(p).cfg.max_writes = writes;
        const int banks = phase.write_banks;
        env.port(p).generator = [&env, &rng, &watch, &streaming, &stream_lines, writes, banks](AxiMaster& m) {
          while (streaming && int(m.queued_writes()) + m.writes_outstanding() < writes) {
            const int64_t n = stream_lines++;
            const int bank = kSweepWriteBanks[size_t(n % banks)];
            const uint64_t addr =
                line_at(env, kBusyPc, bank, 4096 + int(n / banks % 8192), int(n / (banks * 8192) % 16));
            watch.write(m, make_write(env.map(), rng, m.port(), int(n % 8), addr, 0, 6, kIncr, Strobe::kFull));
          }
        };
      }

      // Send the victim's next write a short gap after the last one completed
      int64_t next_victim = env.cycle() + kSweepLead;
      ProbePtr last;
      env.port(phase.victim).generator = [&](AxiMaster& m) {
        if (!streaming || env.cycle() < next_victim) return;
        if (last && last->txn->done_cycle == kNever) return;
        if (last) {
          next_victim = last->txn->done_cycle + rng.range(1, kSweepVictimGap);
          last = nullptr;
          return;
        }
        const int64_t n = victim_lines++;
        const uint64_t addr = line_at(env, kBusyPc, kSweepVictimBank + int(n % 4), 200 + int(n / 64), int(n / 4 % 16));
        last = watch.probe(m, make_write(env.map(), rng, m.port(), 1, addr, 0, 6, kIncr, Strobe::kFull), phase.name);
      };

      // Run past the longest bound that a victim write can have in this phase, so that one that waits from its
      // first send to the end of the stream is late
      const int64_t most_beats =
          int64_t(phase.readers.size()) * reads + int64_t(phase.writers.size()) * writes + 1;
      const int64_t length = kSweepLead + bound_of(1, most_beats, 1) + kSweepMargin;
      std::printf("progress: cycle %lld: streams run for %lld cycles, past the bound of %lld cycles at %lld beats "
                  "outstanding on PC %d\n",
                  (long long)env.cycle(), (long long)length, (long long)bound_of(1, most_beats, 1),
                  (long long)most_beats, kBusyPc);
      streaming = true;
      const int64_t start = env.cycle();
      const int64_t writes_before = watch.accepted(phase.writers.front());
      int64_t watched = 0, full = 0, high = 0, most = 0;
      while (env.cycle() - start < length) {
        env.step();
        if (env.cycle() - start >= kSweepLead) {
          const int64_t taken = watch.slots_taken();
          watched++;
          full += taken >= kHostWriteSlots - 1;
          high += taken >= kHostWriteSlots / 2;
          most = std::max(most, taken);
        }
        if ((env.cycle() - start) % kReportEvery == 0)
          std::printf("progress: cycle %lld: %lld victim writes sent, %zu open, %lld writes of port %d taken, %lld "
                      "host write slots held\n",
                      (long long)env.cycle(), (long long)victim_lines, watch.open_probes(),
                      (long long)(watch.accepted(phase.writers.front()) - writes_before), phase.writers.front(),
                      (long long)watch.slots_taken());
      }
      streaming = false;
      detach_all(env);
      progress(env, "streams stopped");
      env.drain(kDrainLimit);
      std::printf("sweep: %s: host write slots of PC %d held by %lld writes at most, %d or more in %.1f%% and %d or "
                  "more in %.1f%% of the cycles\n",
                  phase.name, kBusyPc, (long long)most, kHostWriteSlots - 1, 100.0 * double(full) / double(watched),
                  kHostWriteSlots / 2, 100.0 * double(high) / double(watched));
      check(2 * full >= watched, "the host write slots of PC 0 were full in fewer than half of the cycles");
      for (int p = 0; p < kPorts; p++) {
        env.port(p).cfg.max_reads = MasterCfg{}.max_reads;
        env.port(p).cfg.max_writes = MasterCfg{}.max_writes;
      }
    }
    watch.check_drained();
    check(victim_lines >= int64_t(phases.size()), "a phase sent no victim write");
  });
}

TB_TEST(bound_declined_grant, kBothBuilds, 600000,
        "loading ports keep row misses to one bank of PC 0 queued, so that PC 0 takes a line only as a row miss "
        "finishes, while probing ports read other PCs and send single writes to PC 0 one at a time: first with "
        "every port reading every PC, then with tRC at 24 cycles and each probing port reading its own PCs only; "
        "every burst meets the completion bound, no probe is passed by more writes of other ports than the switch "
        "rules allow, and the probes' waits are printed against their bounds") {
  env.set_fill(Fill::kCodeword);
  env.start();
  check_no_scrub(env);

  SwitchWatch watch(env);
  run_switch(env, watch, "declined grant", [&] {
    env.monitor = [&] { watch.step(); };
    measure_pipeline(env, watch);

    Rng& rng = env.rng();
    bool loading = false;
    int64_t load_rows = 0;
    int64_t load_lines = 0;
    int64_t probe_lines = 0;
    std::array<DeclineRole, kPorts> roles;
    std::array<std::vector<TxnPtr>, kPorts> busy_reads;
    std::array<ProbePtr, kPorts> last{};
    std::array<int64_t, kPorts> next_probe{};
    std::string group;

    // Loading ports: row misses of one bank of PC 0, reads of their other PCs, and writes to PC 0
    auto load = [&](AxiMaster& m) {
      const DeclineRole& role = roles[size_t(m.port())];
      std::vector<TxnPtr>& busy = busy_reads[size_t(m.port())];
      busy.erase(std::remove_if(busy.begin(), busy.end(), [](const TxnPtr& t) { return t->done_cycle != kNever; }),
                 busy.end());
      while (loading && int(m.queued_reads()) + m.reads_outstanding() < kPortReads) {
        if (int(busy.size()) < kLoadReadsBusy) {
          const int64_t n = load_rows++;
          TxnPtr t = make_read(env.map(), m.port(), 0, line_at(env, kBusyPc, kLoadBank, int(n % kLoadRows), 0), 0, 6,
                               kIncr);
          busy.push_back(t);
          m.submit(t);
        } else if (!role.pcs.empty()) {
          const int pc = role.pcs[size_t(rng.range(0, int64_t(role.pcs.size()) - 1))];
          const uint64_t addr = line_at(env, pc, int(rng.range(0, 63)), int(rng.range(0, 1023)), int(rng.range(0, 15)));
          m.submit(make_read(env.map(), m.port(), 1 + int(rng.range(0, 6)), addr, 0, 6, kIncr));
        } else {
          break;
        }
      }
      while (loading && role.writes && int(m.queued_writes()) + m.writes_outstanding() < kLoadWritesBusy) {
        const int64_t n = load_lines++;
        const uint64_t addr = line_at(env, kBusyPc, kLoadWriteBank + int(n % 4) * 16, 100 + int(n / 64), int(n / 4 % 16));
        watch.write(m, make_write(env.map(), rng, m.port(), int(n % 4), addr, 0, 6, kIncr, Strobe::kFull));
      }
    };

    // Probing ports: reads of their PCs, and one write to PC 0 at a time
    auto probing = [&](AxiMaster& m) {
      const size_t p = size_t(m.port());
      const std::vector<int>& pcs = roles[p].pcs;
      while (loading && !pcs.empty() && int(m.queued_reads()) + m.reads_outstanding() < kPortReads) {
        const int pc = pcs[size_t(rng.range(0, int64_t(pcs.size()) - 1))];
        const uint64_t addr = line_at(env, pc, int(rng.range(0, 63)), int(rng.range(0, 1023)), int(rng.range(0, 15)));
        m.submit(make_read(env.map(), m.port(), int(rng.range(0, 7)), addr, 0, 6, kIncr));
      }
      if (!loading || env.cycle() < next_probe[p]) return;
      if (last[p] && last[p]->txn->done_cycle == kNever) return;
      if (last[p]) {
        next_probe[p] = last[p]->txn->done_cycle + rng.range(1, kProbeGap);
        last[p] = nullptr;
        return;
      }
      const int64_t n = probe_lines++;
      const uint64_t addr = line_at(env, kBusyPc, kProbeBank + int(n % 4) * 16, 300 + int(n / 64), int(n / 4 % 16));
      last[p] = watch.probe(m, make_write(env.map(), rng, m.port(), 2, addr, 0, 6, kIncr, Strobe::kFull), group);
    };

    for (int phase = 0; phase < 2; phase++) {
      if (phase == 1) {
        // Make every row miss of one bank take exactly 24 cycles, a multiple of the probing ports' turns
        TimingParams params;
        params.ras = 17;
        params.rc = 24;
        apply_timing(env, params);
      }
      roles = phase == 0 ? mixed_roles() : own_pc_roles();
      group = phase == 0 ? "every port on every PC" : "tRC 24, probing ports on their own PCs";
      std::printf("progress: cycle %lld: phase %s\n", (long long)env.cycle(), group.c_str());
      for (int p = 0; p < kPorts; p++) {
        const DeclineRole& role = roles[size_t(p)];
        std::printf("progress: port %d %s, reads of %zu other PCs%s\n", p, role.load ? "loads PC 0" : "probes PC 0",
                    role.pcs.size(), role.writes ? ", writes to PC 0" : "");
        busy_reads[size_t(p)].clear();
        next_probe[size_t(p)] = env.cycle() + 1000;
        last[size_t(p)] = nullptr;
        env.port(p).generator = role.load ? std::function<void(AxiMaster&)>(load)
                                          : std::function<void(AxiMaster&)>(probing);
      }

      loading = true;
      const int64_t start = env.cycle();
      while (env.cycle() - start < kDeclinePhase) {
        env.step();
        if ((env.cycle() - start) % kReportEvery == 0)
          std::printf("progress: cycle %lld: %lld probes sent, %zu open, %lld row misses of PC %d sent\n",
                      (long long)env.cycle(), (long long)probe_lines, watch.open_probes(), (long long)load_rows,
                      kBusyPc);
      }
      loading = false;
      detach_all(env);
      progress(env, "load stopped");
      env.drain(kDrainLimit);
    }
    watch.check_drained();
    check(probe_lines >= 2 * (kPorts / 2), "the probing ports sent too few writes");
  });
}

}  // namespace tb
