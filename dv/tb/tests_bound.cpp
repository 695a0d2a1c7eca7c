// Completion-bound tests
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <tuple>
#include <utility>
#include <vector>

#include "lk_hbmc_regs.h"
#include "tests.h"

namespace tb {

namespace {

// Terms of the completion bound
constexpr int64_t kBoundBase = 8192;
constexpr int64_t kBoundPerBeat = 256;
constexpr int64_t kBoundPerQueuedBeat = 512;
constexpr int64_t kBoundPerUpdate = 2048 + kPhyUpdMax;
constexpr int64_t kBoundPerApply = 4096;

constexpr int64_t kCheckEvery = 256;
constexpr int64_t kReportEvery = 2000;
constexpr int64_t kDrainLimit = 400000;

// One burst as the interface chapter times it
struct Timed {
  TxnPtr txn;
  std::string group;
  bool accepted = false;
  int returned = 0;
  int64_t start = kNever;
  uint32_t pcs = 0;
  int64_t all_beats = 0;
  int64_t own_beats = 0;
  int64_t first_beat = kNever;
  int64_t elapsed = 0;
  int64_t bound = 0;
  int64_t updates = 0;
  int64_t applies = 0;
  int64_t held = 0;
  bool late = false;
  bool judged = false;
};

using TimedPtr = std::shared_ptr<Timed>;

struct GroupStats {
  int64_t count = 0;
  int64_t worst_elapsed = 0;
  double worst_use = 0;
  double manager_use = 0;
  TimedPtr worst;
};

const char* burst_name(int burst) { return burst == kFixed ? "FIXED" : burst == kWrap ? "WRAP" : "INCR"; }

std::string shape_of(const Txn& t) {
  return std::string(t.write ? "write " : "read ") + burst_name(t.burst) + " " + std::to_string(t.beat_count()) +
         (t.beat_count() == 1 ? " beat" : " beats");
}

// Follows every tracked burst and judges it against the bound with the terms counted as it runs. The test
// sets no maintenance source, so the maintenance term is zero. The harness's own maintenance count is only
// printed, because it counts as maintenance a second queued WR to a line that it pairs with one host write.
class BoundWatch {
 public:
  explicit BoundWatch(Env& env) : env_(env) {
    for (auto& port : r_current_) port = {nullptr, kNever};
  }

  TimedPtr submit(AxiMaster& master, const TxnPtr& t, const std::string& group) {
    auto item = std::make_shared<Timed>();
    item->txn = t;
    item->group = group;
    master.submit(t);
    open_.push_back(item);
    return item;
  }

  void step() {
    const int64_t now = env_.cycle() - 1;

    // Log the PHY-update requests, acknowledged or abandoned, and the timing applies
    for (int pc = 0; pc < kPcs; pc++)
      for (const int64_t requests = env_.port(0).requests_of(pc); requests_seen_[size_t(pc)] < requests;
           requests_seen_[size_t(pc)]++)
        request_cycles_[size_t(pc)].push_back(now);
    for (const int64_t applies = env_.port(0).applies_of(); applies_seen_ < applies; applies_seen_++)
      apply_cycles_.push_back(now);

    // Follow handshakes, R beats and completions
    std::vector<TimedPtr> completed;
    for (const TimedPtr& item : open_) {
      const Txn& t = *item->txn;
      const size_t port = size_t(t.port);
      if (!item->accepted && t.addr_cycle != kNever) {
        item->accepted = true;
        for (const Beat& beat : t.beats) queued_[port][size_t(beat.pc)]++;
        for (int pc = 0; pc < kPcs; pc++)
          if ((t.pcs >> pc) & 1) bursts_[port][t.write][size_t(pc)]++;
        same_id_[key_of(t)].push_back(item);
      }
      for (; !t.write && item->returned < t.r_received && item->returned <= t.len; item->returned++) {
        if (item->returned == 0) {
          item->first_beat = now;
          r_current_[port] = {item.get(), now};
        }
        queued_[port][size_t(t.beats[size_t(item->returned)].pc)]--;
      }
      if (t.done_cycle != kNever) completed.push_back(item);
    }
    for (const TimedPtr& item : completed) retire(*item);

    // Start the count of each burst that no older burst of its ID holds back
    for (const TimedPtr& item : open_) {
      if (!item->accepted || item->start != kNever) continue;
      const std::deque<TimedPtr>& line = same_id_[key_of(*item->txn)];
      if (!line.empty() && line.front() == item) begin(*item);
    }

    // Judge the completed bursts
    for (const TimedPtr& item : completed) judge(item);
    if (!completed.empty())
      open_.erase(std::remove_if(open_.begin(), open_.end(), [](const TimedPtr& item) { return item->judged; }),
                  open_.end());

    if (now % kCheckEvery == 0) check_open(now);
  }

  // Print the open bursts, the completions and the worst so far
  void report(const char* what) const {
    int64_t oldest = 0;
    for (const TimedPtr& item : open_)
      if (item->start != kNever) oldest = std::max(oldest, env_.cycle() - 1 - item->start);
    std::printf("progress: cycle %lld: %s, %zu bursts open, %lld completed, longest %lld cycles, worst %.1f%% of "
                "a bound, oldest open %lld cycles\n",
                (long long)env_.cycle(), what, open_.size(), (long long)completed_, (long long)worst_elapsed_,
                100.0 * worst_use_, (long long)oldest);
    std::fflush(stdout);
  }

  void print_groups(const char* test) const {
    std::printf("%s: %lld bursts judged against the completion bound\n", test, (long long)completed_);
    for (const auto& [name, stats] : groups_) {
      const Timed& worst = *stats.worst;
      const Txn& t = *worst.txn;
      std::printf("%s: %-34s %7lld bursts, longest %6lld cycles, worst elapsed/bound %.3f (port %d id %d addr "
                  "%09llx, start %lld, done %lld, bound %lld), %.3f as the manager counts it\n",
                  test, name.c_str(), (long long)stats.count, (long long)stats.worst_elapsed, stats.worst_use, t.port,
                  t.id, (unsigned long long)t.addr, (long long)worst.start, (long long)t.done_cycle,
                  (long long)worst.bound, stats.manager_use);
    }
    for (int pc = 0; pc < kPcs; pc++)
      std::printf("%s: PC %d: %d PHY updates, %lld WRs or RDs that the harness counts as maintenance\n", test, pc,
                  env_.pc(pc).checker().upd_acks(), (long long)env_.port(0).maint_of(pc));
  }

  // Fail every tracked burst left open after the drain
  void check_drained() {
    for (const TimedPtr& item : open_) {
      const Txn& t = *item->txn;
      TB_FAIL("port %d id %d %s addr %09llx: not complete after the drain (%d W beats sent, %d R beats returned)",
              t.port, t.id, shape_of(t).c_str(), (unsigned long long)t.addr, t.w_sent, t.r_received);
    }
    if (open_.empty()) Report::get().pass_check();
  }

 private:
  using IdKey = std::tuple<int, bool, int>;
  static IdKey key_of(const Txn& t) { return std::make_tuple(t.port, t.write, t.id); }

  void retire(Timed& item) {
    const Txn& t = *item.txn;
    const size_t port = size_t(t.port);
    if (t.write)
      for (const Beat& beat : t.beats) queued_[port][size_t(beat.pc)]--;
    for (int pc = 0; pc < kPcs; pc++)
      if ((t.pcs >> pc) & 1) bursts_[port][t.write][size_t(pc)]--;
    if (!t.write) {
      r_held_[port].push_back({item.first_beat, t.done_cycle});
      r_current_[port] = {nullptr, kNever};
    }
    std::deque<TimedPtr>& line = same_id_[key_of(t)];
    if (!line.empty() && line.front().get() == &item) line.pop_front();
    last_done_[key_of(t)] = t.done_cycle;
  }

  // Take the burst's PCs and the outstanding beats at the start of its count. A write starts at its AW
  // handshake, not at its last W beat as the chapter allows, because these tests send W with the AW.
  void begin(Timed& item) {
    const Txn& t = *item.txn;
    const size_t port = size_t(t.port);
    auto last = last_done_.find(key_of(t));
    item.start = last == last_done_.end() ? t.addr_cycle : std::max(t.addr_cycle, last->second);
    item.pcs = t.pcs;
    for (int pc = 0; pc < kPcs; pc++)
      if (bursts_[port][t.write][size_t(pc)] > 0) item.pcs |= 1u << pc;
    for (int pc = 0; pc < kPcs; pc++) {
      if (!((item.pcs >> pc) & 1)) continue;
      for (int p = 0; p < kPorts; p++) item.all_beats += queued_[size_t(p)][size_t(pc)];
      item.own_beats += queued_[port][size_t(pc)];
    }
  }

  // Cycles in [from, to] in which R of the port carried another burst
  int64_t held(const Timed& item, int64_t from, int64_t to) const {
    const size_t port = size_t(item.txn->port);
    int64_t cycles = 0;
    const auto& spans = r_held_[port];
    auto it = std::lower_bound(spans.begin(), spans.end(), from,
                               [](const std::pair<int64_t, int64_t>& span, int64_t at) { return span.second < at; });
    for (; it != spans.end() && it->first <= to; ++it)
      cycles += std::min(it->second, to) - std::max(it->first, from) + 1;
    const auto& current = r_current_[port];
    if (current.first && current.first != &item && current.second <= to)
      cycles += to - std::max(current.second, from) + 1;
    return std::max<int64_t>(cycles, 0);
  }

  void measure(Timed& item, int64_t to) {
    const Txn& t = *item.txn;
    item.updates = 0;
    for (int pc = 0; pc < kPcs; pc++) {
      if (!((item.pcs >> pc) & 1)) continue;
      const auto& requests = request_cycles_[size_t(pc)];
      item.updates += std::upper_bound(requests.begin(), requests.end(), to) -
                      std::lower_bound(requests.begin(), requests.end(), item.start);
    }
    item.applies = std::upper_bound(apply_cycles_.begin(), apply_cycles_.end(), to) -
                   std::lower_bound(apply_cycles_.begin(), apply_cycles_.end(), item.start);
    item.held = 0;
    if (!t.write) item.held = held(item, item.start, (item.first_beat == kNever ? to + 1 : item.first_beat) - 1);
    item.elapsed = to - item.start;
    item.bound = kBoundBase + kBoundPerBeat * t.beat_count() + kBoundPerQueuedBeat * item.all_beats +
                 kBoundPerQueuedBeat * (kPorts * kPcs - 1) * item.own_beats + kBoundPerUpdate * item.updates +
                 kBoundPerApply * item.applies + item.held;
  }

  void fail_late(const Timed& item, const char* what) {
    const Txn& t = *item.txn;
    TB_FAIL("cycle %lld: port %d id %d %s addr %09llx on PCs %02x: %s %lld cycles after its start at cycle %lld "
            "(handshake %lld, %d W beats sent, %d R beats returned), bound %lld with %lld beats outstanding at the "
            "start, %lld of them its own port's, %lld PHY update requests and %lld cycles of R held",
            (long long)(env_.cycle() - 1), t.port, t.id, shape_of(t).c_str(), (unsigned long long)t.addr, item.pcs,
            what, (long long)item.elapsed, (long long)item.start, (long long)t.addr_cycle, t.w_sent, t.r_received,
            (long long)item.bound, (long long)item.all_beats, (long long)item.own_beats, (long long)item.updates,
            (long long)item.held);
  }

  void judge(const TimedPtr& pointer) {
    Timed& item = *pointer;
    const Txn& t = *item.txn;
    item.judged = true;
    if (item.start == kNever) {
      TB_FAIL("port %d id %d %s addr %09llx: completed before the count of its bound started", t.port, t.id,
              shape_of(t).c_str(), (unsigned long long)t.addr);
      return;
    }
    measure(item, t.done_cycle);
    if (item.elapsed > item.bound) {
      if (!item.late) fail_late(item, "completed");
    } else {
      Report::get().pass_check();
    }

    completed_++;
    const double use = double(item.elapsed) / double(item.bound);
    worst_elapsed_ = std::max(worst_elapsed_, item.elapsed);
    worst_use_ = std::max(worst_use_, use);
    GroupStats& stats = groups_[item.group];
    stats.count++;
    stats.worst_elapsed = std::max(stats.worst_elapsed, item.elapsed);
    stats.manager_use = std::max(stats.manager_use, t.bound_use);
    if (!stats.worst || use > stats.worst_use) {
      stats.worst_use = use;
      stats.worst = pointer;
    }
  }

  void check_open(int64_t now) {
    for (const TimedPtr& item : open_) {
      if (item->start == kNever || item->late) continue;
      measure(*item, now);
      if (item->elapsed <= item->bound) continue;
      item->late = true;
      fail_late(*item, "open");
    }
  }

  Env& env_;
  std::vector<TimedPtr> open_;
  std::array<std::array<int64_t, 8>, kPorts> queued_{};
  std::array<std::array<std::array<int, 8>, 2>, kPorts> bursts_{};
  std::map<IdKey, std::deque<TimedPtr>> same_id_;
  std::map<IdKey, int64_t> last_done_;
  std::array<std::vector<std::pair<int64_t, int64_t>>, kPorts> r_held_;
  std::array<std::pair<const Timed*, int64_t>, kPorts> r_current_;
  std::array<std::vector<int64_t>, kPcs> request_cycles_;
  std::array<int64_t, kPcs> requests_seen_{};
  std::vector<int64_t> apply_cycles_;
  int64_t applies_seen_ = 0;
  std::map<std::string, GroupStats> groups_;
  int64_t completed_ = 0;
  int64_t worst_elapsed_ = 0;
  double worst_use_ = 0;
};

// Run the test body and print the figures even when the run stops early
template <class Body>
void run_watched(Env& env, BoundWatch& watch, const char* test, Body body) {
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

void check_no_scrub(Env& env) {
  check(env.apb_read(LK_RAS_SCRUB_INTERVAL) == 0, "SCRUB_INTERVAL is not 0 after reset");
}

int outstanding(const AxiMaster& m) { return m.reads_outstanding() + m.writes_outstanding() + int(m.queued()); }

// One or two beats of INCR or FIXED, or a WRAP, inside one line. The reset map places consecutive lines in
// different PCs, so a burst over two lines would leave PC 0.
TxnPtr line_burst(Env& env, Rng& rng, int port, bool write, int id, int bank, int row, int col) {
  const int64_t kind = rng.range(0, 99);
  int burst = kind < 15 ? kWrap : kind < 55 ? kFixed : kIncr;
  int size = rng.chance(0.3) ? int(rng.range(0, 5)) : 6;
  int len = int(rng.range(0, 1));
  uint64_t offset = uint64_t(rng.range(0, 63));

  if (burst == kWrap) {
    // Keep the WRAP window inside the line
    if (size == 6) size = int(rng.range(0, 5));
    std::vector<int> lengths;
    for (int beats = 2; beats <= std::min(16, 64 >> size); beats *= 2) lengths.push_back(beats - 1);
    len = lengths[size_t(rng.range(0, int64_t(lengths.size()) - 1))];
    offset &= ~uint64_t((1 << size) - 1);
  } else {
    if (!rng.chance(0.3)) offset &= ~uint64_t((1 << size) - 1);

    // Drop the second beat of an INCR that would leave the line
    const uint64_t aligned = offset & ~uint64_t((1 << size) - 1);
    if (burst == kIncr && aligned + uint64_t(len + 1) * (uint64_t{1} << size) > 64) len = 0;
  }

  const uint64_t addr = line_at(env, 0, bank, row, col) + offset;
  if (write) return make_write(env.map(), rng, port, id, addr, len, size, burst, Strobe::kMixed);
  return make_read(env.map(), port, id, addr, len, size, burst);
}

// PHY updates of PC 0 back to back, each released a fixed time after its acknowledge
struct UpdateChain {
  bool on = false;
  int asked = 0;
  int limit = 0;
  int hold = 0;
  int64_t end = kNever;

  void step(Env& env) {
    if (!on || end != kNever || !env.pc(0).update_idle()) return;
    if (asked == limit) {
      end = env.cycle();
      return;
    }
    env.pc(0).request_update(env.cycle() + 1, hold);
    asked++;
  }
};

// Load on one bank
constexpr int kOneBankOutstanding = 64;
constexpr int64_t kOneBankFirstSpell = 4800;
constexpr int64_t kOneBankLoad = 30000;
constexpr int kOneBankIds = 16;

// Wrapping bursts under the update chain
constexpr int kWrapOutstanding = 48;
constexpr int kWrapUpdates = 16;
constexpr int kWrapHold = 1016;
constexpr int64_t kWrapWarmUp = 2000;
constexpr int kWrapLines = 1 << 16;

// Forced turns
constexpr int64_t kAgeCap = (LK_CSR_SCHED_CFG_RESET & LK_CSR_SCHED_CFG_AGE_CAP_MASK) >> LK_CSR_SCHED_CFG_AGE_CAP_SHIFT;
constexpr int kUrgentBank = 9;
constexpr int kUrgentRow = 300;
constexpr int kBusyRow = 100;
constexpr int kBusyReads = 48;
constexpr int kStreamPairs = 32;
constexpr int64_t kStreamLead = 600;
constexpr int64_t kUrgentLimit = 200000;
constexpr int kUrgentTries = 20;
const std::array<int, 8> kStreamBanks = {0, 4, 17, 21, 34, 38, 51, 55};

// Long bursts ahead of short ones
constexpr int kLoadOutstanding = 48;
constexpr int kLongReads = 3;
constexpr int kLongWrites = 2;
constexpr int kShortBursts = 6;
constexpr int kRounds = 12;
constexpr int64_t kRoundLimit = 300000;
constexpr int kBlockLines = 64;

// Base of a 4 KiB block that lies in one PC, with MAP_CFG.GRANULE at 6
uint64_t block_at(const Env& env, int pc, int64_t n) {
  const int bank = int(n % 4) * 16 + int((n / 4) % 4);
  return line_at(env, pc, bank, int(1000 + n / 16), 0);
}

}  // namespace

TB_TEST(bound_one_bank_load, kBothBuilds, 300000,
        "every port keeps 64 bursts of one or two beats and some WRAP bursts, each inside one line, outstanding to "
        "one bank of PC 0, then to two banks with half of them on one line; every burst meets the completion bound") {
  env.set_fill(Fill::kCodeword);
  env.start();
  check_no_scrub(env);

  BoundWatch watch(env);
  bool loading = true;
  bool spread = false;
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, &watch, &loading, &spread, rng](AxiMaster& m) {
      while (loading && outstanding(m) < kOneBankOutstanding) {
        const bool write = rng->chance(0.4);
        const int id = int(rng->range(0, kOneBankIds - 1));
        const bool hot = spread && rng->chance(0.5);
        const int bank = hot || !spread || rng->chance(0.5) ? 5 : 6;
        const int row = hot ? 1 : int(rng->range(0, 15));
        const int col = hot ? 3 : int(rng->range(0, 15));
        TxnPtr t = line_burst(env, *rng, m.port(), write, id, bank, row, col);
        watch.submit(m, t, shape_of(*t));
      }
    };
  }

  run_watched(env, watch, "one bank", [&] {
    env.monitor = [&] { watch.step(); };

    // Load bank 5, then banks 5 and 6 with the hot line
    const int64_t start = env.cycle();
    progress(env, "load on bank 5 of PC 0");
    while (env.cycle() - start < kOneBankLoad) {
      if (!spread && env.cycle() - start >= kOneBankFirstSpell) {
        spread = true;
        progress(env, "load on banks 5 and 6 of PC 0, half of it on row 1 column 3 of bank 5");
      }
      env.step();
      if ((env.cycle() - start) % kReportEvery == 0) watch.report("loading");
    }

    loading = false;
    detach_all(env);
    progress(env, "load stopped");
    env.drain(kDrainLimit);
    watch.report("drained");
    watch.check_drained();
  });
}

TB_TEST(bound_wrap_update_stall, kBothBuilds, 300000,
        "every port keeps 48 bursts outstanding over every PC, mostly single beats and some WRAP bursts of up to 16 "
        "beats, while PC 0 takes PHY updates back to back; every burst meets the completion bound") {
  env.set_fill(Fill::kCodeword);
  env.start();
  check_no_scrub(env);

  BoundWatch watch(env);
  UpdateChain chain;
  chain.limit = kWrapUpdates;
  chain.hold = kWrapHold;
  bool loading = true;
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, &watch, &loading, rng](AxiMaster& m) {
      while (loading && outstanding(m) < kWrapOutstanding) {
        const bool write = rng->chance(0.3);
        const int id = int(rng->range(0, 63));
        const uint64_t addr = uint64_t(rng->range(0, kWrapLines - 1)) * 64;
        int len = 0;
        int burst = kIncr;
        if (rng->chance(0.2)) {
          burst = kWrap;
          len = int((2 << rng->range(0, 3)) - 1);
        }
        TxnPtr t = write ? make_write(env.map(), *rng, m.port(), id, addr, len, 6, burst, Strobe::kFull)
                         : make_read(env.map(), m.port(), id, addr, len, 6, burst);
        std::string group = shape_of(*t);
        if (t->beat_count() == 1) group += t->beats[0].pc == 0 ? ", PC 0" : ", other PCs";
        watch.submit(m, t, group);
      }
    };
  }

  run_watched(env, watch, "wrap stall", [&] {
    env.monitor = [&] {
      watch.step();
      chain.step(env);
    };

    progress(env, "load on every PC");
    env.run(kWrapWarmUp);
    chain.on = true;
    progress(env, "PHY updates on PC 0, each raised again as soon as the last one ends");
    int64_t next = env.cycle() + kReportEvery;
    env.wait(
        [&] {
          if (env.cycle() >= next) {
            next += kReportEvery;
            char what[64];
            std::snprintf(what, sizeof(what), "%d updates asked on PC 0", chain.asked);
            watch.report(what);
          }
          return chain.end != kNever;
        },
        int64_t(kWrapUpdates) * (kPhyUpdAckLimit + kWrapHold + 16), "end of the PC 0 updates");

    loading = false;
    detach_all(env);
    progress(env, "updates over, load stopped");
    env.drain(kDrainLimit);
    watch.report("drained");
    watch.check_drained();
    check(env.pc(0).checker().upd_acks() >= kWrapUpdates, "PC 0 acknowledged fewer updates than were asked");
  });
}

TB_TEST(bound_forced_turns, kReducedOnly, 400000,
        "a read on PC 0 whose bank is kept busy until it is urgent, while port 1 streams partial writes each "
        "followed by a read of its line to other banks of PC 0, for 10,000 and then 40,000 cycles; every burst "
        "meets the completion bound, and the urgent read's wait is printed for both lengths") {
  env.set_fill(Fill::kCodeword);
  env.start();
  check_no_scrub(env);

  BoundWatch watch(env);
  Rng& rng = env.rng();
  bool streaming = false;
  int64_t busy = 0;
  int64_t fresh = 0;
  int64_t waited = 0;
  int64_t pairs = 0;
  struct Pair {
    TxnPtr write;
    TxnPtr read;
  };
  std::vector<Pair> stream;

  // Keep row hits queued on the urgent read's bank
  env.port(0).generator = [&](AxiMaster& m) {
    while (streaming && outstanding(m) < kBusyReads) {
      TxnPtr t = make_read(env.map(), m.port(), 1, line_at(env, 0, kUrgentBank, kBusyRow, int(busy++ % 16)), 0, 6,
                           kIncr);
      watch.submit(m, t, "read, bank kept busy");
    }
  };

  // Send each partial write to a fresh line, and its read at the write's B. The B tells that the write is in
  // the PC's queue, so the read queues behind it. A read sent earlier can reach the PC first.
  env.port(1).generator = [&](AxiMaster& m) {
    for (Pair& pair : stream)
      if (!pair.read && pair.write->done_cycle != kNever) {
        pair.read = make_read(env.map(), m.port(), pair.write->id, pair.write->addr & ~uint64_t{63}, 0, 6, kIncr);
        watch.submit(m, pair.read, "read behind its partial write");
      }
    while (streaming && int(stream.size()) < kStreamPairs) {
      const int bank = kStreamBanks[size_t(fresh % int64_t(kStreamBanks.size()))];
      const int col = int((fresh / int64_t(kStreamBanks.size())) % 16);
      const int row = 2000 + int(fresh / (int64_t(kStreamBanks.size()) * 16));
      TxnPtr t = make_write(env.map(), rng, m.port(), int(fresh % 64), line_at(env, 0, bank, row, col), 0, 6, kIncr,
                            Strobe::kPartial);
      fresh++;
      watch.submit(m, t, "partial write");
      stream.push_back({t, nullptr});
    }

    // Count the reads accepted before their write's WR, which waited on the write
    size_t kept = 0;
    for (Pair& pair : stream) {
      if (!pair.read || pair.read->done_cycle == kNever) {
        stream[kept++] = pair;
        continue;
      }
      const Beat& beat = pair.write->beats.front();
      waited += env.pc(beat.pc).last_write_cycle(beat.key) > pair.read->addr_cycle;
      pairs++;
    }
    stream.resize(kept);
  };

  // Log the WRs of PC 0
  std::vector<int64_t> writes;
  int64_t last_column = kNever;
  run_watched(env, watch, "forced turns", [&] {
    env.monitor = [&] {
      watch.step();
      const Cmd& column = env.pc(0).checker().last_column();
      if (column.cycle == last_column) return;
      last_column = column.cycle;
      if (column.code == kWr || column.code == kWra) writes.push_back(column.cycle);
    };
    std::vector<std::pair<int64_t, TimedPtr>> urgent;
    for (const int64_t length : {int64_t(10000), int64_t(40000)}) {
      streaming = true;
      waited = pairs = 0;
      std::printf("progress: cycle %lld: stream of partial writes and reads for %lld cycles\n",
                  (long long)env.cycle(), (long long)length);
      env.run(kStreamLead);

      // Queue reads to another row of the busy bank until one stays queued past AGE_CAP. A read whose row
      // opens sooner, after a refresh or a turn of direction closed the busy row, is only counted.
      TxnPtr read;
      TimedPtr item;
      for (int attempt = 0; attempt < kUrgentTries; attempt++) {
        read = make_read(env.map(), 0, 7, line_at(env, 0, kUrgentBank, kUrgentRow + attempt, 5), 0, 6, kIncr);
        item = watch.submit(env.port(0), read, "read that did not turn urgent");
        env.wait(
            [&] {
              return read->addr_cycle != kNever &&
                     (read->done_cycle != kNever || env.cycle() - read->addr_cycle > kAgeCap);
            },
            kUrgentLimit, "the completion or the age cap of a read to the busy bank");
        if (read->done_cycle == kNever) break;
      }
      if (read->done_cycle != kNever) {
        TB_FAIL("none of %d reads to the busy bank stayed queued past AGE_CAP (%lld cycles)", kUrgentTries,
                (long long)kAgeCap);
        break;
      }
      Report::get().pass_check();
      item->group = "urgent read";
      urgent.push_back({length, item});
      const int64_t from = read->addr_cycle;
      while (env.cycle() - from < length) {
        env.step();
        if ((env.cycle() - from) % kReportEvery == 0)
          watch.report(read->done_cycle == kNever ? "urgent read waiting" : "urgent read done");
      }
      const bool during = read->done_cycle != kNever;

      streaming = false;
      progress(env, "stream stopped");
      wait_done(env, read, kUrgentLimit);
      env.drain(kDrainLimit);
      const int64_t aged = read->addr_cycle + kAgeCap;
      const int64_t late_writes = std::upper_bound(writes.begin(), writes.end(), read->done_cycle) -
                                  std::lower_bound(writes.begin(), writes.end(), aged);
      std::printf("forced turns: stream of %lld cycles: urgent read took %lld cycles from its AR handshake at cycle "
                  "%lld, %s the stream ended, bound %lld; PC 0 issued %lld WRs from the read's age cap to its last "
                  "beat; %lld of %lld stream reads were accepted before their write's WR\n",
                  (long long)length, (long long)(read->done_cycle - read->addr_cycle), (long long)read->addr_cycle,
                  during ? "before" : "after", (long long)item->bound, (long long)late_writes, (long long)waited,
                  (long long)pairs);
    }
    streaming = false;
    detach_all(env);
    env.drain(kDrainLimit);
    watch.report("drained");
    watch.check_drained();
    if (urgent.size() < 2) return;
    const int64_t first = urgent[0].second->elapsed;
    const int64_t second = urgent[1].second->elapsed;
    std::printf("forced turns: urgent read waited %lld cycles behind the short stream and %lld behind the long one "
                "(%.2f times)\n",
                (long long)first, (long long)second, first > 0 ? double(second) / double(first) : 0.0);
  });
}

TB_TEST(bound_behind_long_bursts, kBothBuilds, 600000,
        "port 0 sends long INCR reads and writes of 64 to 256 beats to PC 0, which the other ports load, and short "
        "bursts of other IDs to PC 1 behind them; every burst meets the completion bound") {
  env.set_fill(Fill::kCodeword);

  // Keep every 4 KiB block in one PC
  env.map_cfg.granule = int(LK_MAP_GRANULE_MAX);
  env.start();
  check_no_scrub(env);

  BoundWatch watch(env);
  constexpr int kLoaded = 0;
  constexpr int kIdle = 1;
  bool loading = true;

  // Load PC 0 from every other port, each port writing its own fresh lines
  for (int p = 1; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    auto next_write = std::make_shared<int64_t>(int64_t(p) * 8192);
    env.port(p).generator = [&env, &watch, &loading, rng, next_write](AxiMaster& m) {
      while (loading && outstanding(m) < kLoadOutstanding) {
        const bool write = rng->chance(1.0 / 3.0);
        const int lines = int(rng->range(1, 16));
        const int id = int(rng->range(0, 31));
        TxnPtr t;
        if (write) {
          const uint64_t base = block_at(env, kLoaded, (*next_write)++);
          t = make_write(env.map(), *rng, m.port(), id, base, lines - 1, 6, kIncr, Strobe::kFull);
        } else {
          const uint64_t base = block_at(env, kLoaded, rng->range(0, 4095));
          const int first = int(rng->range(0, kBlockLines - lines));
          t = make_read(env.map(), m.port(), id, base + uint64_t(first) * 64, lines - 1, 6, kIncr);
        }
        watch.submit(m, t, write ? "load write to PC 0" : "load read to PC 0");
      }
    };
  }

  run_watched(env, watch, "long bursts", [&] {
    env.monitor = [&] { watch.step(); };
    progress(env, "load on PC 0 from the other ports");
    env.run(2000);

    Rng& rng = env.rng();
    int64_t next_block = 0;
    int64_t next_line = 0;
    AxiMaster& m = env.port(0);
    for (int round = 0; round < kRounds; round++) {
      std::vector<TxnPtr> sent;

      // Queue long reads to the loaded PC, then short reads of other IDs to the idle PC
      for (int k = 0; k < kLongReads; k++) {
        const int beats = int(rng.range(64, 256));
        const int size = beats <= 64 ? 6 : beats <= 128 ? 5 : 4;
        TxnPtr t = make_read(env.map(), 0, k, block_at(env, kLoaded, rng.range(0, 4095)), beats - 1, size, kIncr);
        watch.submit(m, t, "long read to the loaded PC");
        sent.push_back(t);
      }
      for (int k = 0; k < kShortBursts; k++) {
        const uint64_t line = block_at(env, kIdle, rng.range(0, 4095)) + uint64_t(rng.range(0, kBlockLines - 2)) * 64;
        TxnPtr t = make_read(env.map(), 0, 16 + k, line, int(rng.range(0, 1)), 6, kIncr);
        watch.submit(m, t, "short read to the idle PC");
        sent.push_back(t);
      }

      // Queue long writes to the loaded PC, then short writes of other IDs to the idle PC
      for (int k = 0; k < kLongWrites; k++) {
        const int beats = int(rng.range(64, 256));
        const int size = beats <= 64 ? 6 : beats <= 128 ? 5 : 4;
        TxnPtr t = make_write(env.map(), rng, 0, k, block_at(env, kLoaded, 65536 + next_block++), beats - 1, size,
                              kIncr, Strobe::kFull);
        watch.submit(m, t, "long write to the loaded PC");
        sent.push_back(t);
      }
      for (int k = 0; k < kShortBursts; k++) {
        const uint64_t line =
            block_at(env, kIdle, 8192 + next_line / kBlockLines) + uint64_t(next_line % kBlockLines) * 64;
        next_line++;
        TxnPtr t = make_write(env.map(), rng, 0, 16 + k, line, 0, 6, kIncr, Strobe::kFull);
        watch.submit(m, t, "short write to the idle PC");
        sent.push_back(t);
      }

      char what[64];
      std::snprintf(what, sizeof(what), "round %d of long and short bursts on port 0", round + 1);
      progress(env, what);
      int64_t next = env.cycle() + kReportEvery;
      env.wait(
          [&] {
            if (env.cycle() >= next) {
              next += kReportEvery;
              watch.report(what);
            }
            for (const TxnPtr& t : sent)
              if (t->done_cycle == kNever) return false;
            return true;
          },
          kRoundLimit, "completion of the round's bursts on port 0");
    }

    loading = false;
    detach_all(env);
    progress(env, "load stopped");
    env.drain(kDrainLimit);
    watch.report("drained");
    watch.check_drained();
  });
}

}  // namespace tb
