// Power, wake and reset tests
#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "fcov.h"
#include "lk_hbmc_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kRefi = 1872;
constexpr int kPdIdle = 32;
constexpr int kSrIdle = 320;
constexpr int kTrfcab = 168;
constexpr int64_t kStateLimit = 4L * kSrIdle + 4 * kRefi;

// Wake bound beyond the exit spacing: the exit decision and its row slot
constexpr int kWakeMargin = 2;

// Cycles from an AR handshake until the request is queued in its PC, taken from the latest handshake
// that still met an SRE (5 cycles before it) with some margin
constexpr int kQueueDelay = 8;

const char* const kStateNames[] = {"active", "power-down", "self-refresh"};

// Helpers

TxnPtr read_line(Env& env, int port, int id, uint64_t addr) {
  TxnPtr t = make_read(env.map(), port, id, addr, 0, 6, kIncr);
  t->expect_resp = {kOkay};
  env.port(port).submit(t);
  return t;
}

void wait_written(Env& env, const TxnPtr& t) {
  for (const Beat& b : t->beats) {
    if (!b.inside) continue;
    env.wait([&] { return env.pc(b.pc).writes_to(b.key) >= 1; }, 20000, "write to reach the stack");
  }
  env.run(kPhyWl + 1);
}

void reg_write(Env& env, uint32_t addr, uint32_t data) {
  bool error = false;
  env.apb_write(addr, data, &error);
  if (error) TB_FAIL("cycle %lld: APB write of 0x%08x to 0x%04x returned PSLVERR", (long long)env.cycle(), data, addr);
}

void expect_reg(Env& env, uint32_t addr, uint32_t expected, const char* what) {
  const uint32_t seen = env.apb_read(addr);
  if (seen != expected)
    TB_FAIL("cycle %lld: %s (0x%04x) reads 0x%08x, expected 0x%08x", (long long)env.cycle(), what, addr, seen,
            expected);
  else Report::get().pass_check();
}

void power_config(Env& env, bool pd, bool sr, int pd_idle = kPdIdle, int sr_idle = kSrIdle) {
  reg_write(env, LK_CSR_PD_IDLE, uint32_t(pd_idle));
  reg_write(env, LK_CSR_SR_IDLE, uint32_t(sr_idle));
  reg_write(env, LK_CSR_POWER_CFG,
            (pd ? LK_CSR_POWER_CFG_PD_EN_MASK : 0u) | (sr ? LK_CSR_POWER_CFG_SR_EN_MASK : 0u));
}

void refresh_mode(Env& env, bool all_bank) {
  reg_write(env, LK_CSR_REFRESH_CFG,
            LK_CSR_REFRESH_CFG_ENABLE_MASK | (all_bank ? LK_CSR_REFRESH_CFG_ALL_BANK_MASK : 0u));
  std::printf("progress: cycle %lld: %s refresh\n", (long long)env.cycle(), all_bank ? "all-bank" : "per-bank");
}

// Every port reads one row of one bank of PC 0 over and over
void attach_streak(Env& env, int bank, int row) {
  for (int p = 0; p < kPorts; p++) {
    auto next = std::make_shared<int>(p);
    env.port(p).generator = [&env, next, bank, row](AxiMaster& m) {
      while (m.queued() < 8) {
        m.submit(make_read(env.map(), m.port(), *next % 4, line_at(env, 0, bank, row, *next % 16), 0, 6, kIncr));
        ++*next;
      }
    };
  }
}

// Run a row-hit streak on PC 0 until its refresh debt reaches a level
double build_debt(Env& env, double level, int bank, int row) {
  attach_streak(env, bank, row);
  const int64_t start = env.cycle();
  env.wait([&] { return env.pc(0).checker().current_debt() >= level || env.cycle() - start > 12L * kRefi; },
           13L * kRefi, "refresh debt to build");
  const double reached = env.pc(0).checker().current_debt();
  detach_all(env);
  env.drain();
  std::printf("progress: cycle %lld: streak stopped with PC 0 refresh debt %.2f (target %.2f)\n",
              (long long)env.cycle(), reached, level);
  return reached;
}

// Random reads and writes of a set of lines, full and partial strobes
void attach_mixed(Env& env, const std::vector<uint64_t>& lines, double write_fraction) {
  for (int p = 0; p < kPorts; p++) {
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, lines, write_fraction, rng](AxiMaster& m) {
      while (m.queued() < 6) {
        const uint64_t line = lines[rng->range(0, int64_t(lines.size()) - 1)];
        const int id = int(rng->range(0, 3));
        if (rng->chance(write_fraction)) {
          const Strobe strobe = rng->chance(0.5) ? Strobe::kPartial : Strobe::kFull;
          m.submit(make_write(env.map(), *rng, m.port(), id, line, 0, 6, kIncr, strobe));
        } else {
          m.submit(make_read(env.map(), m.port(), id, line, 0, 6, kIncr));
        }
      }
    };
  }
}

void readback(Env& env, const std::vector<uint64_t>& lines) {
  std::printf("progress: cycle %lld: reading back %zu lines\n", (long long)env.cycle(), lines.size());
  for (size_t k = 0; k < lines.size(); k++) read_line(env, int(k % kPorts), 200, lines[k]);
  env.drain();
}

// Power states and refresh commands of every PC, from the command stream
struct PowerTrack {
  struct Change {
    int64_t cycle;
    int pc;
    int state;
    int before;
    double debt;
  };
  struct Refresh {
    int64_t cycle;
    int pc;
    int bank;  // -1 for REFAB
  };
  std::vector<Change> changes;
  std::vector<Refresh> refreshes;
  std::vector<std::pair<int64_t, int>> update_acks;
  std::array<int, kPcs> state{};
  std::array<int, kPcs> refresh_count{};
  std::array<int, kPcs> ack_count{};
  std::array<double, kPcs> peak{};
  // Highest debt while in power-down
  std::array<double, kPcs> pd_peak{};
  int64_t attached = kNever;

  void attach(Env& env) {
    attached = env.cycle();
    for (int pc = 0; pc < kPcs; pc++) refresh_count[pc] = env.pc(pc).checker().refreshes();
    for (int pc = 0; pc < kPcs; pc++) ack_count[pc] = env.pc(pc).checker().upd_acks();
    env.monitor = [this, &env] {
      const int64_t now = env.cycle() - 1;
      for (int pc = 0; pc < kPcs; pc++) {
        const TimingChecker& checker = env.pc(pc).checker();
        const int s = checker.power_state();
        if (s != state[pc]) {
          changes.push_back({now, pc, s, state[pc], checker.current_debt()});
          state[pc] = s;
        }
        if (checker.refreshes() != refresh_count[pc]) {
          refreshes.push_back({now, pc, checker.last_refpb().cycle == now ? checker.last_refpb().bank : -1});
          refresh_count[pc] = checker.refreshes();
        }
        if (checker.upd_acks() != ack_count[pc]) {
          update_acks.push_back({now, pc});
          ack_count[pc] = checker.upd_acks();
        }
        peak[pc] = std::max(peak[pc], checker.current_debt());
        if (s == 1) pd_peak[pc] = std::max(pd_peak[pc], checker.current_debt());
      }
    };
  }

  // First entry of a PC into a state in [from, to]
  int64_t entry(int pc, int to, int64_t from, int64_t until = kOpen) const {
    for (const Change& c : changes)
      if (c.pc == pc && c.state == to && c.cycle >= from && c.cycle <= until) return c.cycle;
    return kNever;
  }
  const Change* entry_change(int pc, int to, int64_t from) const {
    for (const Change& c : changes)
      if (c.pc == pc && c.state == to && c.cycle >= from) return &c;
    return nullptr;
  }
  int entries(int pc, int to, int64_t from, int64_t until = kOpen) const {
    int n = 0;
    for (const Change& c : changes) n += c.pc == pc && c.state == to && c.cycle >= from && c.cycle <= until;
    return n;
  }
  int changes_between(int pc, int64_t from, int64_t until) const {
    int n = 0;
    for (const Change& c : changes) n += c.pc == pc && c.cycle >= from && c.cycle <= until;
    return n;
  }
  // Highest state a PC was in at from or entered up to until. A PC still inside the exit spacing of a state
  // (tXP after PDX, tXS after SRX) counts as in that state.
  int deepest(int pc, int64_t from, int64_t until, const TimingParams& t) const {
    int at = 0;
    int deep = 0;
    for (const Change& c : changes) {
      if (c.pc != pc) continue;
      if (c.cycle <= from) {
        at = c.state;
        if (c.state == 0 && c.before == 1 && from < c.cycle + t.xp) at = 1;
        if (c.state == 0 && c.before == 2 && from < c.cycle + t.xs) at = 2;
      } else if (c.cycle <= until) {
        deep = std::max(deep, c.state);
      }
    }
    return std::max(at, deep);
  }
  // POWER_STATUS code of a PC at a cycle: 3 within tXP after PDX or tXS after SRX
  int status_at(int pc, int64_t cycle, const TimingParams& t) const {
    int code = 0;
    for (const Change& c : changes) {
      if (c.pc != pc || c.cycle > cycle) continue;
      code = c.state;
      if (c.state == 0 && c.before == 1 && cycle < c.cycle + t.xp) code = 3;
      if (c.state == 0 && c.before == 2 && cycle < c.cycle + t.xs) code = 3;
    }
    return code;
  }
  // Whether the tXP or tXS after an exit of a PC ends in [from, until]
  bool wake_ends(int pc, int64_t from, int64_t until, const TimingParams& t) const {
    for (const Change& c : changes) {
      if (c.pc != pc || c.state != 0) continue;
      const int64_t end = c.cycle + (c.before == 1 ? t.xp : c.before == 2 ? t.xs : 0);
      if (end >= from && end <= until) return true;
    }
    return false;
  }
  int refreshes_between(int pc, int64_t from, int64_t until) const {
    int n = 0;
    for (const Refresh& r : refreshes) n += r.pc == pc && r.cycle >= from && r.cycle <= until;
    return n;
  }
};

bool wait_state(Env& env, const PowerTrack& track, int pc, int state, int64_t limit = kStateLimit) {
  char what[64];
  std::snprintf(what, sizeof(what), "PC %d entering %s", pc, kStateNames[state]);
  return env.wait([&] { return track.state[pc] == state; }, limit, what);
}

// Wake latency against the latency of a closed-bank read of an active PC
struct WakeCheck {
  int64_t active = -1;
  int64_t worst[3] = {0, 0, 0};
  int reads[3] = {0, 0, 0};
  int most_refreshes = 0;
  int crowded = 0;

  // Bound of a read that met its PC in a state: the exit spacing of the state and two cycles, plus the
  // refreshes and PHY updates that reached the PC from the AR handshake to the last beat
  int64_t bound(Env& env, const PowerTrack& track, const Txn& r, int found) const {
    const int pc = r.beats[0].pc;
    const int bank = DramAddr::from_key(pc, r.beats[0].key).bank;
    const TimingParams& t = env.pc(pc).checker().params();
    int64_t allowed = active;
    if (found == 1) allowed += 2 * t.xp + kWakeMargin;
    if (found == 2) allowed += kCkesrCycles + t.xs + kWakeMargin;
    for (const PowerTrack::Refresh& f : track.refreshes) {
      if (f.pc != pc || f.cycle > r.done_cycle) continue;
      if (f.cycle >= r.addr_cycle) {
        if (f.bank < 0) allowed += t.rfcab;
        else allowed += f.bank == bank ? t.rfcpb : t.rrefd;
      } else if (f.bank == bank && f.cycle > r.addr_cycle - t.rfcpb) {
        allowed += t.rfcpb;
      }
    }
    for (const auto& [ack, ack_pc] : track.update_acks)
      if (ack_pc == pc && ack >= r.addr_cycle && ack <= r.done_cycle) allowed += kPhyUpdMax;
    return allowed;
  }

  // Check one read and return the state it met
  int judge(Env& env, const PowerTrack& track, const Txn& r, const char* label) {
    if (r.done_cycle == kNever || r.addr_cycle == kNever) return -1;
    const int pc = r.beats[0].pc;
    const int found = track.deepest(pc, r.addr_cycle, r.done_cycle, env.pc(pc).checker().params());
    const int64_t latency = r.done_cycle - r.addr_cycle;
    reads[found]++;
    worst[found] = std::max(worst[found], latency);
    if (found == 0) return found;
    const int64_t allowed = bound(env, track, r, found);
    if (latency > allowed)
      TB_FAIL("cycle %lld: %s: read of PC %d that met it in %s took %lld cycles, bound %lld (A = %lld)",
              (long long)env.cycle(), label, pc, kStateNames[found], (long long)latency, (long long)allowed,
              (long long)active);
    else Report::get().pass_check();

    // Owed refreshes wait behind the queue after an entry, so at most one issues once the read is queued
    const int late = track.refreshes_between(pc, r.addr_cycle + kQueueDelay, r.done_cycle);
    most_refreshes = std::max(most_refreshes, late);
    if (late > 1 && ++crowded <= 3)
      TB_FAIL("cycle %lld: %s: %d refreshes issued on PC %d while a read that met %s was queued",
              (long long)env.cycle(), label, late, pc, kStateNames[found]);
    else if (late <= 1) Report::get().pass_check();
    return found;
  }

  void print(const char* test) const {
    for (int s = 0; s < 3; s++)
      std::printf("%s: %d reads met their PC in %s, longest %lld cycles (A = %lld)\n", test, reads[s],
                  kStateNames[s], (long long)worst[s], (long long)active);
    std::printf("%s: at most %d refreshes issued while a waking read was queued\n", test, most_refreshes);
    if (crowded > 3) TB_FAIL("%s: %d waking reads in all had more than one refresh issued while queued", test, crowded);
  }
};

// Measure A, the latency of a closed-bank read of an active idle PC with no refresh in its SID, on banks
// that nothing has opened. A first read wakes each PC, because clearing the enables does not.
void measure_active(Env& env, const PowerTrack& track, WakeCheck& wake) {
  power_config(env, false, false);
  for (int pc = 0; pc < 2; pc++) wait_done(env, read_line(env, 0, 5, line_at(env, pc, 39, 8999, 3)));
  env.run(200);
  std::vector<int64_t> samples;
  for (int k = 0; k < 16; k++) {
    const int pc = k % 2;
    const int bank = 40 + k;
    TxnPtr r = read_line(env, 0, 5, line_at(env, pc, bank, 9000 + k, 3));
    wait_done(env, r);
    bool met = track.deepest(pc, r->addr_cycle, r->done_cycle, env.pc(pc).checker().params()) != 0;
    for (const PowerTrack::Refresh& f : track.refreshes)
      if (f.pc == pc && f.cycle >= r->addr_cycle && f.cycle <= r->done_cycle &&
          (f.bank < 0 || f.bank >> 4 == bank >> 4))
        met = true;
    const int64_t latency = r->done_cycle - r->addr_cycle;
    if (!met) samples.push_back(latency);
    env.run(40);
  }
  // A refresh in another SID can still take the row slot, so the shortest sample is the idle latency
  if (!samples.empty()) wake.active = *std::min_element(samples.begin(), samples.end());
  std::printf("progress: A is %lld, measured on %zu of 16 closed-bank reads:", (long long)wake.active, samples.size());
  for (int64_t sample : samples) std::printf(" %lld", (long long)sample);
  std::printf(" cycles\n");
  check(wake.active > 0, "no closed-bank read of an active PC was measured without a refresh in its SID");
}

// Refresh owed at every PDE and SRE of a PC in a window. An active PC enters only when it owes nothing, and a
// bank may be dealt one refresh between the decision and the command. In all-bank mode the banks owe zero or
// one at the decision. A PC in power-down that goes on to self-refresh passes PDX and SRE with what it owes,
// at most 4 per bank, because it leaves power-down before a bank owes 5. A bank's debt stays below its owed
// count plus one, which gives the limits.
void check_entry_credit(const PowerTrack& track, int pc, int64_t from, int64_t until, bool all_bank,
                        const char* label) {
  const double active_limit = all_bank ? 3.0 : 2.0;
  const double carried_limit = 5.0;
  int entries = 0, carried = 0, owing = 0;
  double worst = 0, worst_carried = 0;
  const PowerTrack::Change* previous = nullptr;
  for (const PowerTrack::Change& c : track.changes) {
    if (c.pc != pc) continue;
    const PowerTrack::Change* before = previous;
    previous = &c;
    if (c.cycle < from || c.cycle > until || c.state == 0) continue;

    // Tell an SRE straight after a PDX from power-down, with no refresh between, from an entry of an active PC
    const bool from_power_down = c.state == 2 && before && before->state == 0 && before->before == 1 &&
                                 track.refreshes_between(pc, before->cycle, c.cycle) == 0;
    const double limit = from_power_down ? carried_limit : active_limit;
    entries++;
    carried += from_power_down;
    if (from_power_down) worst_carried = std::max(worst_carried, c.debt);
    else worst = std::max(worst, c.debt);
    if (c.debt >= limit && ++owing <= 3)
      TB_FAIL("%s: PC %d entered %s at cycle %lld%s with refresh debt %.2f, limit %.2f", label, pc,
              kStateNames[c.state], (long long)c.cycle, from_power_down ? " from power-down" : "", c.debt, limit);
    else if (c.debt < limit) Report::get().pass_check();
  }
  std::printf("%s: %d entries of PC %d, %d of them SREs from power-down, %d over their limit, highest debt %.2f at an "
              "entry from the active state and %.2f at an SRE from power-down\n",
              label, entries, pc, carried, owing, worst, worst_carried);
  if (owing > 3) TB_FAIL("%s: %d entries of PC %d in all were over their limit", label, owing, pc);
}

// Read POWER_STATUS back to back until a cycle and compare each read with the command stream. A read
// returns the state of its setup cycle, and the register shows each change 3 cycles before its command,
// so a read set up at s shows the PHY state at s + 3. Reads whose window holds the end of tXP or tXS are
// left out, because that change has no command.
struct StatusPoll {
  std::vector<std::pair<int64_t, uint32_t>> samples;
  int compared = 0;
  int skipped = 0;
  int mismatches = 0;

  void poll(Env& env, int64_t until) {
    while (env.cycle() + 2 < until) {
      const int64_t setup = env.cycle();
      samples.push_back({setup, env.apb_read(LK_CSR_POWER_STATUS)});
    }
    if (env.cycle() < until) env.run(until - env.cycle());
  }

  void compare(Env& env, const PowerTrack& track) {
    for (const auto& [setup, value] : samples) {
      if (setup + 3 >= env.cycle()) continue;
      for (int pc = 0; pc < kPcs; pc++) {
        const TimingParams& t = env.pc(pc).checker().params();
        if (track.wake_ends(pc, setup, setup + 4, t)) {
          skipped++;
          continue;
        }
        const uint32_t seen = (value & LK_CSR_POWER_STATUS_PC_MASK(pc)) >> LK_CSR_POWER_STATUS_PC_SHIFT(pc);
        const int expected = track.status_at(pc, setup + 3, t);
        compared++;
        if (int(seen) != expected && ++mismatches <= 5)
          TB_FAIL("POWER_STATUS read set up at cycle %lld shows %u for PC %d, expected %d from the command stream",
                  (long long)setup, seen, pc, expected);
        else if (int(seen) == expected) Report::get().pass_check();
      }
    }
    samples.clear();
  }
};

// Start a test with written lines on PC 0 and the active read latency measured
void power_setup(Env& env, PowerTrack& track, WakeCheck& wake, std::vector<uint64_t>& lines) {
  env.set_fill(Fill::kCodeword);
  env.start();
  track.attach(env);
  const int banks[4] = {3, 17, 34, 60};
  for (int k = 0; k < 8; k++) lines.push_back(line_at(env, k % 2, banks[k / 2], 1234 + k, 5 + k));
  std::vector<TxnPtr> writes;
  for (size_t k = 0; k < lines.size(); k++)
    writes.push_back(write_line(env, int(k % kPorts), 1, lines[k], Strobe::kFull));
  env.drain();
  for (const TxnPtr& w : writes) wait_written(env, w);
  measure_active(env, track, wake);
}

// Self-refresh entry racing a request
// A round starts with a read that wakes PC 0 from self-refresh. In all-bank refresh the PC then passes PDX
// and SRE at fixed distances from the end of that read, so calibration rounds give the SRE cycle of the
// next round. In per-bank refresh the PDE moves with the refreshes owed after the read, but the PDX that
// starts the self-refresh entry comes when the self-refresh idle timer expires, at a fixed distance from the
// end of the read, so the sweep is aimed at that PDX from the read and not from the PDE. A round counts only
// when the commands that came before the request fell where the calibration put them.
TB_TEST(sre_request_race, kBothBuilds, 600000,
        "a read arriving in each cycle from 10 before to 3 after the SRE of PC 0 in all-bank refresh, and from 6 "
        "before to 6 after the PDX that starts the entry and later up to the SRE in per-bank refresh; every read "
        "returns its data within the wake bound, POWER_STATUS follows the command stream, and the PC enters only "
        "with nothing owed") {
  PowerTrack track;
  WakeCheck wake;
  std::vector<uint64_t> lines;
  power_setup(env, track, wake, lines);
  const uint64_t line = lines[0];
  int max_lead = -1;
  StatusPoll status;
  auto poll_until = [&](const std::function<bool()>& done) {
    const int64_t start = env.cycle();
    while (!done() && env.cycle() - start < kStateLimit) status.poll(env, env.cycle() + 3);
    check(done(), "PC 0 did not reach the state it was waited for");
    return done();
  };
  auto in_self_refresh = [&] { return track.state[0] == 2; };

  for (int mode = 0; mode < 2; mode++) {
    const bool all_bank = mode == 0;
    const char* mode_name = all_bank ? "all-bank" : "per-bank";
    const char* target_name = all_bank ? "SRE" : "PDX";
    refresh_mode(env, all_bank);
    power_config(env, true, true);
    const int64_t mode_start = env.cycle();

    // Calibrate PDX and SRE, or PDX alone, against the end of a waking read
    std::map<std::array<int64_t, 2>, int> patterns;
    for (int k = 0; k < 6; k++) {
      TxnPtr r = read_line(env, 0, 4, line);
      wait_done(env, r);
      wake.judge(env, track, *r, "calibration");
      const int64_t end = r->done_cycle;
      if (!poll_until(in_self_refresh)) break;
      status.compare(env, track);
      const int64_t sre = track.entry(0, 2, end);
      const int64_t pde = track.entry(0, 1, end, sre);
      int64_t pdx = kNever;
      for (const PowerTrack::Change& c : track.changes)
        if (c.pc == 0 && c.state == 0 && c.cycle > pde && c.cycle < sre) pdx = c.cycle;
      const bool clean = k > 0 && pde != kNever && pdx != kNever && track.changes_between(0, end + 1, sre) == 3;
      std::printf("sre_request_race: calibration %d: PDE +%lld, PDX +%lld, SRE +%lld after the read%s\n", k,
                  (long long)(pde - end), (long long)(pdx - end), (long long)(sre - end), clean ? "" : " (not clean)");
      if (!clean) continue;
      patterns[{pdx - end, all_bank ? sre - end : 0}]++;
    }
    std::array<int64_t, 2> pattern{};
    int best = 0;
    for (const auto& [p, n] : patterns)
      if (n > best) pattern = p, best = n;
    if (best < 2) {
      TB_FAIL("sre_request_race: no entry pattern repeated in %s refresh", mode_name);
      continue;
    }
    if (all_bank)
      std::printf("sre_request_race: PDX +%lld and SRE +%lld after the waking read in %d rounds\n",
                  (long long)pattern[0], (long long)pattern[1], best);
    else
      std::printf("sre_request_race: PDX +%lld after the waking read in %d rounds\n", (long long)pattern[0], best);

    // Sweep the arrival over the entry. In per-bank refresh the SRE follows the PDX only after the refreshes
    // owed, so later arrivals in steps of 10 cycles reach it.
    const int lowest = all_bank ? -10 : -6;
    const int highest = all_bank ? 3 : 6;
    std::vector<int> offsets;
    for (int offset = lowest; offset <= highest; offset++) offsets.push_back(offset);
    if (!all_bank)
      for (int offset = 10; offset <= 120; offset += 10) offsets.push_back(offset);
    std::map<int64_t, int> covered;
    std::map<int64_t, int> from_sre;
    int entries_taken = 0, entries_cancelled = 0;
    for (int offset : offsets) {
      for (int attempt = 0; attempt < (offset > highest ? 1 : 8) && !covered.count(offset); attempt++) {
        if (!poll_until(in_self_refresh)) break;
        TxnPtr first = read_line(env, 0, 4, line);
        wait_done(env, first);
        wake.judge(env, track, *first, "round start");
        const int64_t end = first->done_cycle;

        // Predict the target from the end of the waking read
        const int64_t target = end + (all_bank ? pattern[1] : pattern[0]);
        const int64_t aim = target + offset;
        if (aim <= env.cycle()) {
          TB_FAIL("sre_request_race: the round could not aim at %s %+d", target_name, offset);
          break;
        }
        status.poll(env, aim);
        TxnPtr race = read_line(env, 0, 6, line);
        wait_done(env, race);
        env.run(4);
        status.compare(env, track);
        const int found = wake.judge(env, track, *race, "race");
        const int64_t arrival = race->addr_cycle;
        const int64_t sre = track.entry(0, 2, end, race->done_cycle);
        const int64_t pdx = track.entry(0, 0, end + 1, race->done_cycle);

        // Keep the round only if it followed the calibrated pattern up to the arrival
        bool clean = true;
        if (all_bank) {
          // A REFAB owed at the PDX issues before the SRE and moves it
          if (end + pattern[0] < arrival) clean &= pdx == end + pattern[0];
          if (end + pattern[0] < arrival) clean &= track.refreshes_between(0, end + pattern[0], arrival) == 0;
          if (sre != kNever && sre <= arrival) clean &= sre == target;
        } else if (target < arrival) {
          clean &= pdx == target;
        }
        const int64_t seen = arrival - target;
        std::printf("sre_request_race: aim %s %+d, AR at %s %+lld, %s, found %s, %lld cycles%s\n", target_name,
                    offset, target_name, (long long)seen, sre != kNever ? "SRE issued" : "entry cancelled",
                    found >= 0 ? kStateNames[found] : "-", (long long)(race->done_cycle - arrival),
                    clean ? "" : " (not clean)");
        if (!clean) continue;
        covered[seen]++;
        if (sre != kNever) {
          entries_taken++;
          from_sre[arrival - sre]++;
        } else {
          entries_cancelled++;
        }
        if (sre != kNever && arrival < sre) max_lead = std::max(max_lead, int(sre - arrival));
        if (sre != kNever && arrival >= sre) {
          const int64_t srx = track.entry(0, 0, sre + 1, race->done_cycle);
          check(srx != kNever, "a read that arrived at or after SRE was served without SRX");
        }
      }
    }
    for (int offset = lowest + (all_bank ? 2 : 0); offset <= highest; offset++)
      if (!covered.count(offset))
        TB_FAIL("sre_request_race: no clean round had its AR %d cycles from %s in %s refresh", offset, target_name,
                mode_name);
      else Report::get().pass_check();
    std::printf("sre_request_race: %s refresh: %d rounds entered self-refresh, %d cancelled the entry; AR against "
                "SRE (cycles: rounds):",
                mode_name, entries_taken, entries_cancelled);
    for (const auto& [offset, n] : from_sre) std::printf(" %lld:%d", (long long)offset, n);
    std::printf("\n");
    check(entries_taken > 0, "no raced round entered self-refresh");
    check(entries_cancelled > 0, "no raced request cancelled the self-refresh entry");
    check_entry_credit(track, 0, mode_start, env.cycle(), all_bank, "sre_request_race");
  }
  if (max_lead >= 0)
    std::printf("sre_request_race: SRE still issued after a read arrived up to %d cycles before it\n", max_lead);
  wake.print("sre_request_race");
  std::printf("sre_request_race: %d POWER_STATUS fields compared, %d left out at the end of tXP or tXS, %d wrong\n",
              status.compared, status.skipped, status.mismatches);
  if (status.mismatches > 5)
    TB_FAIL("%d POWER_STATUS fields in all differed from the command stream", status.mismatches);
  check(status.compared > 1000, "fewer than 1,000 POWER_STATUS fields compared");
  check(wake.reads[2] > 0, "no read found PC 0 in self-refresh");
  env.drain();
}

// Power states with the refresh credit full, partly owed and near urgent
// Full credit comes from an active idle PC, which refreshes every bank that owes one. Partly owed credit
// builds in power-down, where the PC postpones refresh. Near-urgent credit comes from a row-hit streak at
// the 4x rate, the traffic that postpones refresh furthest.
TB_TEST(refresh_credit_power, kBothBuilds, 900000,
        "power-down and self-refresh entered with the refresh credit full, partly owed and near urgent in per-bank "
        "refresh, full and near urgent in all-bank refresh; refresh keeps up from power-down at 1x and 4x, "
        "self-refresh holds until a request, and the refresh after exit meets the deadline under a row-hit streak") {
  PowerTrack track;
  WakeCheck wake;
  std::vector<uint64_t> lines;
  power_setup(env, track, wake, lines);
  const char* const level_names[3] = {"full", "partly owed", "near urgent"};
  const int bank = 3;
  const int row = 77;

  // Run all-bank refresh first. A switch from per-bank to all-bank refresh leaves the owed counts of the
  // banks apart, and a PC then stays awake with one bank owing about 4 for as long as it is idle.
  for (int mode = 0; mode < 2; mode++) {
    const bool all_bank = mode == 0;
    refresh_mode(env, all_bank);
    const int64_t mode_start = env.cycle();

    // Stay in power-down across refresh intervals at 1x and at 4x. The PC leaves once a bank is about to owe
    // 5, so no bank owes more than 5 in power-down and the debt there stays below 6. Clearing SR_EN does not
    // wake a PC, so a read wakes each first.
    power_config(env, true, false);
    for (int pc = 0; pc < 2; pc++) wait_done(env, read_line(env, 0, 4, lines[pc]));
    for (int code : {0, 3}) {
      env.temp = code;
      const int64_t from = env.cycle();
      track.peak.fill(0);
      track.pd_peak.fill(0);
      env.run(code == 0 ? 5L * kRefi : 2L * kRefi);
      for (int pc = 0; pc < kPcs; pc++) {
        const int pde = track.entries(pc, 1, from);
        const int refreshes = track.refreshes_between(pc, from, env.cycle());
        std::printf("refresh_credit_power: temp_i %d: PC %d entered power-down %d times, %d refreshes in %lld "
                    "cycles, highest debt %.2f, %.2f in power-down\n",
                    code, pc, pde, refreshes, (long long)(env.cycle() - from), track.peak[pc], track.pd_peak[pc]);
        if (pde == 0)
          TB_FAIL("PC %d never entered power-down in %lld idle cycles", pc, (long long)(env.cycle() - from));
        else Report::get().pass_check();
        if (track.pd_peak[pc] >= 6.0)
          TB_FAIL("PC %d reached refresh debt %.2f in power-down, more than 5 owed refreshes allow", pc, track.pd_peak[pc]);
        else Report::get().pass_check();
      }
    }
    env.temp = 0;

    // Self-refresh from each credit level
    for (int level = 0; level < 3; level++) {
      if (all_bank && level == 1) continue;
      progress(env, level_names[level]);
      if (level == 0) {
        power_config(env, false, false);
        wait_done(env, read_line(env, 0, 4, lines[0]));
        env.wait([&] { return env.pc(0).checker().current_debt() < 1.1; }, 3L * kRefi, "refresh credit to fill");
        power_config(env, true, true, kPdIdle, 256);
      } else if (level == 1) {
        power_config(env, true, false);
        wait_state(env, track, 0, 1);
        env.run(kRefi);
        power_config(env, true, true, kPdIdle, 256);
      } else {
        power_config(env, true, true, kPdIdle, 256);
        env.temp = 2;
        build_debt(env, 5.0, bank, row);
        env.temp = 0;
      }
      const int64_t from = env.cycle();
      const double debt_before = env.pc(0).checker().current_debt();
      if (!wait_state(env, track, 0, 2)) continue;
      const PowerTrack::Change* sre = track.entry_change(0, 2, from);
      std::printf("refresh_credit_power: %s: PC 0 debt %.2f when self-refresh was enabled, %.2f at SRE\n",
                  level_names[level], debt_before, sre ? sre->debt : 0.0);

      // Stay until a request
      const int64_t entered = env.cycle();
      env.run(kRefi);
      check(track.changes_between(0, entered, env.cycle()) == 0, "PC 0 left self-refresh without a request");
      check(track.refreshes_between(0, entered, env.cycle()) == 0, "PC 0 issued a refresh in self-refresh");

      // Wake on a read of the streak's bank, then run the streak again
      TxnPtr r = read_line(env, 0, 4, line_at(env, 0, bank, row, 2));
      wait_done(env, r);
      wake.judge(env, track, *r, level_names[level]);
      const int64_t srx = track.entry(0, 0, entered);
      std::printf("refresh_credit_power: %s: woken at %lld, SRX at %lld, debt %.2f, %d refreshes before the read "
                  "returned\n",
                  level_names[level], (long long)r->addr_cycle, (long long)srx, env.pc(0).checker().current_debt(),
                  track.refreshes_between(0, srx, r->done_cycle));
      attach_streak(env, bank, row);
      env.run(2L * kRefi);
      detach_all(env);
      env.drain();
      std::printf("refresh_credit_power: %s: highest PC 0 debt so far %.2f\n", level_names[level],
                  env.pc(0).checker().max_debt());
    }
    check_entry_credit(track, 0, mode_start, env.cycle(), all_bank, "refresh_credit_power");
  }
  wake.print("refresh_credit_power");
  check(wake.reads[2] > 0, "no read found PC 0 in self-refresh");
}

// Temperature changes in and after self-refresh
TB_TEST(temperature_self_refresh, kBothBuilds, 600000,
        "temp_i steps while both PCs are in self-refresh, which they keep until a request; after the exit the "
        "refresh follows the new rate under a row-hit streak; temp_i rises in power-down and at SRX") {
  PowerTrack track;
  WakeCheck wake;
  std::vector<uint64_t> lines;
  power_setup(env, track, wake, lines);
  power_config(env, true, true);
  const int bank = 3;
  const int row = 77;
  const uint64_t streak_line = line_at(env, 0, bank, row, 1);

  // Step temp_i in self-refresh, then leave at the 4x rate
  progress(env, "temperature steps in self-refresh");
  for (int pc = 0; pc < kPcs; pc++) wait_state(env, track, pc, 2);
  const int64_t entered = env.cycle();
  for (int code : {3, 1, 3}) {
    env.temp = code;
    env.run(kRefi);
    expect_reg(env, LK_CSR_TEMP, uint32_t(code), "TEMP in self-refresh");
  }
  for (int pc = 0; pc < kPcs; pc++)
    check(track.changes_between(pc, entered, env.cycle()) == 0, "a temperature step took a PC out of self-refresh");
  TxnPtr r = read_line(env, 0, 4, streak_line);
  wait_done(env, r);
  wake.judge(env, track, *r, "exit at 4x");
  const int64_t exit_cycle = env.cycle();
  attach_streak(env, bank, row);
  env.run(4L * kRefi);
  detach_all(env);
  env.drain();
  int refreshes = track.refreshes_between(0, exit_cycle, env.cycle());
  std::printf("temperature_self_refresh: %d refreshes of PC 0 in the %lld cycles after the exit at 4x, debt %.2f\n",
              refreshes, (long long)(env.cycle() - exit_cycle), env.pc(0).checker().current_debt());

  // Fall in self-refresh, then leave at 1x
  progress(env, "temperature fall in self-refresh");
  wait_state(env, track, 0, 2);
  env.temp = 0;
  env.run(kRefi);
  r = read_line(env, 0, 4, streak_line);
  wait_done(env, r);
  wake.judge(env, track, *r, "exit at 1x");
  attach_streak(env, bank, row);
  env.run(2L * kRefi);
  detach_all(env);
  env.drain();

  // Rise in the cycle of SRX
  progress(env, "temperature rise at SRX");
  wait_state(env, track, 0, 2);
  const int64_t before = env.cycle();
  r = read_line(env, 0, 4, streak_line);
  env.wait([&] { return track.state[0] != 2; }, 2000, "SRX");
  env.temp = 3;
  wait_done(env, r);
  wake.judge(env, track, *r, "rise at SRX");
  check(track.entry(0, 0, before) != kNever, "no SRX after the waking read");
  attach_streak(env, bank, row);
  env.run(3L * kRefi);
  detach_all(env);
  env.drain();

  // Rise in power-down, with self-refresh off
  progress(env, "temperature rise in power-down");
  env.temp = 0;
  power_config(env, true, false);
  wait_state(env, track, 0, 1);
  const int64_t pd_from = env.cycle();
  env.temp = 3;
  env.run(3L * kRefi);
  refreshes = track.refreshes_between(0, pd_from, env.cycle());
  std::printf("temperature_self_refresh: %d refreshes and %d power-down entries of PC 0 in three intervals at 4x\n",
              refreshes, track.entries(0, 1, pd_from));
  check(track.entries(0, 1, pd_from) > 0, "PC 0 did not return to power-down at 4x");
  env.temp = 0;
  check_entry_credit(track, 0, 0, env.cycle(), false, "temperature_self_refresh");
  wake.print("temperature_self_refresh");
  std::printf("temperature_self_refresh: highest PC 0 refresh debt %.2f\n", env.pc(0).checker().max_debt());
}

// PHY updates while powered down and in self-refresh
TB_TEST(phy_update_power, kBothBuilds, 600000,
        "PHY update requests at each of several cycles after PDE and after SRE, with refreshes owed and together "
        "with a waking read; each is acknowledged in time, nothing issues while acknowledged, self-refresh is "
        "kept until a request, and the next read returns within its bound") {
  PowerTrack track;
  WakeCheck wake;
  std::vector<uint64_t> lines;
  power_setup(env, track, wake, lines);
  power_config(env, true, true);
  const uint64_t line = lines[0];
  const int delays[] = {0, 1, 2, 3, 4, 5, 6, 8, 9, 12, 20, 60};
  int acked_in[3] = {0, 0, 0};
  int64_t last_ack = kNever;

  auto update = [&](int hold, const char* where) {
    const int acks = env.pc(0).checker().upd_acks();
    const int64_t asked = env.cycle() + 1;
    env.pc(0).request_update(asked, hold);
    const bool acked = env.wait([&] { return env.pc(0).checker().upd_acks() > acks; }, kPhyUpdAckLimit + 16,
                                "PHY update acknowledge");
    const int64_t ack = env.pc(0).last_ack_cycle();
    const int state = track.deepest(0, ack, ack, env.pc(0).checker().params());
    last_ack = ack;
    if (acked) acked_in[state]++;
    env.wait([&] { return env.pc(0).update_idle(); }, hold + 64, "PHY update release");
    std::printf("phy_update_power: %s: acknowledged %lld cycles after the request, in %s\n", where,
                (long long)(ack - asked), kStateNames[state]);
    return state;
  };

  for (int state = 1; state <= 2; state++) {
    progress(env, state == 1 ? "updates in power-down" : "updates in self-refresh");
    for (int delay : delays) {
      TxnPtr r = read_line(env, 0, 4, line);
      wait_done(env, r);
      wake.judge(env, track, *r, "before update");
      if (!wait_state(env, track, 0, state)) continue;
      const int64_t entered = env.cycle();
      env.run(delay);
      // A PC with its credit in hand stays in its state for the update
      const int acked = update(int(env.rng().range(1, 400)), state == 1 ? "after PDE" : "after SRE");
      check(acked == state, "the PHY update was not acknowledged in the state the PC was in");
      if (state == 1)
        check(track.changes_between(0, entered, last_ack) == 0, "PC 0 left power-down for a PHY update");
      else check(track.changes_between(0, entered, env.cycle()) == 0, "PC 0 left self-refresh for a PHY update");
      r = read_line(env, 0, 4, line);
      wait_done(env, r);
      wake.judge(env, track, *r, "after update");
    }
  }

  // Update and waking read in one cycle
  progress(env, "update together with a waking read");
  for (int state = 1; state <= 2; state++) {
    wait_state(env, track, 0, state);
    env.run(50);
    const int acks = env.pc(0).checker().upd_acks();
    env.pc(0).request_update(env.cycle() + 1, 200);
    TxnPtr r = read_line(env, 0, 4, line);
    wait_done(env, r, 20000);
    env.wait([&] { return env.pc(0).checker().upd_acks() > acks && env.pc(0).update_idle(); },
             kPhyUpdAckLimit + 400, "PHY update acknowledge and release");
    std::printf("phy_update_power: read woke PC 0 from %s beside an update in %lld cycles\n", kStateNames[state],
                (long long)(r->done_cycle - r->addr_cycle));
  }

  // Self-refresh entered after a streak, then an update
  progress(env, "update in self-refresh after a streak");
  env.temp = 2;
  build_debt(env, 5.0, 3, 77);
  env.temp = 0;
  const int64_t from = env.cycle();
  if (wait_state(env, track, 0, 2)) {
    const PowerTrack::Change* sre = track.entry_change(0, 2, from);
    if (sre) std::printf("phy_update_power: SRE with PC 0 refresh debt %.2f\n", sre->debt);
    const int64_t entered = env.cycle();
    update(kPhyUpdMax, "in self-refresh after a streak");
    std::printf("phy_update_power: PC 0 %s self-refresh for the update, %d refreshes meanwhile\n",
                track.changes_between(0, entered, env.cycle()) ? "left" : "stayed in",
                track.refreshes_between(0, entered, env.cycle()));
    TxnPtr r = read_line(env, 0, 4, line);
    wait_done(env, r);
    wake.judge(env, track, *r, "after update");
  }
  std::printf("phy_update_power: updates acknowledged while active %d, in power-down %d, in self-refresh %d\n",
              acked_in[0], acked_in[1], acked_in[2]);
  wake.print("phy_update_power");
}

// Completion bound of a read that wakes a PC from power-down
TB_TEST(wake_bound_power_down, kBothBuilds, 600000,
        "reads arriving at each of the first 24 cycles of power-down and later, to one or both PCs, behind a write, "
        "and after a refresh exit; each returns within the wake bound") {
  PowerTrack track;
  WakeCheck wake;
  std::vector<uint64_t> lines;
  power_setup(env, track, wake, lines);
  power_config(env, true, false);
  Rng& rng = env.rng();

  // Arrival at each cycle after PDE
  progress(env, "reads at each cycle after PDE");
  for (int round = 0; round < 2; round++) {
    for (int delay = 0; delay < 24; delay++) {
      TxnPtr r = read_line(env, 0, 4, lines[0]);
      wait_done(env, r);
      wake.judge(env, track, *r, "round start");
      if (!wait_state(env, track, 0, 1)) continue;
      env.run(delay);
      const uint64_t line = lines[2 * rng.range(0, 3)];
      TxnPtr probe = read_line(env, 0, 5, line);
      TxnPtr other;
      if (round == 1) other = read_line(env, kPorts - 1, 5, lines[1 + 2 * rng.range(0, 3)]);
      wait_done(env, probe);
      wake.judge(env, track, *probe, "PDE + delay");
      if (other) {
        wait_done(env, other);
        wake.judge(env, track, *other, "other PC");
      }
    }
  }

  // Write then read of one line
  progress(env, "write that wakes the PC, then a read");
  for (int k = 0; k < 8; k++) {
    wait_state(env, track, 0, 1);
    env.run(rng.range(0, 12));
    TxnPtr w = write_line(env, 0, 6, lines[2 * (k % 4)], k % 2 ? Strobe::kPartial : Strobe::kFull);
    TxnPtr r = read_line(env, kPorts - 1, 6, lines[2 * (k % 4)]);
    wait_done(env, w);
    wait_done(env, r);
  }

  // Arrival after a PDX that no request caused
  progress(env, "reads after a refresh exit");
  int refresh_exits = 0;
  for (int k = 0; k < 4; k++) {
    wait_state(env, track, 0, 1);
    const int64_t from = env.cycle();
    while (track.state[0] != 0 && env.cycle() - from < 9L * kRefi) env.step();
    if (track.state[0] != 0) break;
    refresh_exits++;
    env.run(k % 8);
    TxnPtr r = read_line(env, 0, 4, lines[2 * (k % 4)]);
    wait_done(env, r);
    wake.judge(env, track, *r, "after a refresh exit");
    std::printf("wake_bound_power_down: PDX %lld cycles into power-down, %d refreshes followed\n",
                (long long)(track.entry(0, 0, from) - from), track.refreshes_between(0, from, r->done_cycle));
  }
  std::printf("wake_bound_power_down: %d power-down exits without a request\n", refresh_exits);
  check_entry_credit(track, 0, 0, env.cycle(), false, "wake_bound_power_down");
  wake.print("wake_bound_power_down");
  check(wake.reads[1] > 24, "fewer than 24 reads found PC 0 in power-down");
}

// Check READY and APB timing around the end of a reset, with an AR, an AW and its W presented in the first
// cycle after rst_ni rises and an APB read set up a given number of cycles after it
void after_reset(Env& env, const std::vector<uint64_t>& lines, int apb_offset, bool ras_window) {
  const int64_t rise = env.release_cycle();
  const int aw_port = kPorts - 1;
  int64_t first_aw = kNever, first_ar = kNever;
  auto saved = env.monitor;
  env.monitor = [&] {
    if (saved) saved();
    const int64_t c = env.cycle() - 1;
    if (env.port_out(aw_port).awready && first_aw == kNever) first_aw = c;
    if (env.port_out(0).arready && first_ar == kNever) first_ar = c;
  };

  TxnPtr r = read_line(env, 0, 9, lines[0]);
  TxnPtr w = write_line(env, aw_port, 9, lines[1], Strobe::kPartial);
  env.run(apb_offset);

  // Expect the register chapter's wait states. A transfer set up before cycle 1 (rise + 2) is decoded in
  // cycle 1 as if set up there, so PREADY comes in cycle 2, or cycle 3 in the RAS window.
  const int64_t setup = env.cycle();
  const uint32_t addr = ras_window ? LK_RAS_SCRUB_INTERVAL : LK_CSR_ID;
  const uint32_t value = env.apb_read(addr);
  const int64_t ready = env.cycle() - 1;
  const int64_t expected = std::max(setup, rise + 2) + 1 + (ras_window ? 1 : 0);
  std::printf("progress: APB %s read set up at rst_ni rise + %lld, PREADY at + %lld, expected + %lld\n",
              ras_window ? "RAS window" : "controller window", (long long)(setup - rise), (long long)(ready - rise),
              (long long)(expected - rise));
  if (ready != expected)
    TB_FAIL("cycle %lld: APB read set up at rst_ni rise + %lld completed at + %lld, the interface chapter gives + %lld",
            (long long)ready, (long long)(setup - rise), (long long)(ready - rise), (long long)(expected - rise));
  else Report::get().pass_check();
  check(value == (ras_window ? 0u : LK_CSR_ID_RESET), "the first APB read after reset returned a wrong value");

  // Cycle 1 is rst_ni rise + 2; READY stays low in it and the transfer is taken when READY first rises
  wait_done(env, r);
  wait_done(env, w);
  env.monitor = saved;
  std::printf("progress: first ARREADY at rst_ni rise + %lld, AR taken at + %lld, first AWREADY at + %lld, AW taken "
              "at + %lld\n",
              (long long)(first_ar - rise), (long long)(r->addr_cycle - rise), (long long)(first_aw - rise),
              (long long)(w->addr_cycle - rise));
  check(first_ar >= rise + 3 && first_aw >= rise + 3, "AWREADY or ARREADY was high in cycle 1 after reset");
  check(r->addr_cycle == first_ar && w->addr_cycle == first_aw,
        "an AR or AW held from the first cycle after reset was not taken in the first cycle READY was high");

  // Registers are back at their reset values
  expect_reg(env, LK_CSR_POWER_CFG, LK_CSR_POWER_CFG_RESET, "POWER_CFG after reset");
  expect_reg(env, LK_CSR_PD_IDLE, LK_CSR_PD_IDLE_RESET, "PD_IDLE after reset");
  expect_reg(env, LK_CSR_SR_IDLE, LK_CSR_SR_IDLE_RESET, "SR_IDLE after reset");
  expect_reg(env, LK_CSR_REFRESH_CFG, LK_CSR_REFRESH_CFG_RESET, "REFRESH_CFG after reset");
  expect_reg(env, LK_RAS_SCRUB_INTERVAL, 0, "SCRUB_INTERVAL after reset");
}

TB_TEST(reset_power_states, kBothBuilds, 900000,
        "reset asserted with PCs in power-down, in self-refresh, waking from self-refresh, during a PHY update, "
        "during the init sequence and as a one-cycle pulse, each with writes, partial writes and a scrub in "
        "flight; READY and PREADY follow the reset rules and memory keeps only written values") {
  env.set_fill(Fill::kCodeword);
  env.start();
  PowerTrack track;
  track.attach(env);
  env.run(kTrfcab);
  expect_reg(env, LK_CSR_INIT_STATUS, (1u << kPcs) - 1, "INIT_STATUS after the first init sequence");
  std::vector<uint64_t> lines;
  for (int k = 0; k < 16; k++) lines.push_back(line_at(env, k % kPcs, (7 * k) % 64, 2000 + k, k % 16));
  std::vector<uint64_t> scrub_lines;
  for (int p = 0; p < kPorts; p++) env.port(p).cfg.rready = env.port(p).cfg.bready = 0.9;
  const char* const cases[] = {"self-refresh and power-down", "waking from self-refresh", "PHY update acknowledged",
                               "init sequence", "one-cycle pulse", "scrub write-back"};

  for (int round = 0; round < 6; round++) {
    std::printf("progress: cycle %lld: round %d, reset during %s\n", (long long)env.cycle(), round, cases[round]);

    // Traffic first, so that a reset finds data to lose
    attach_mixed(env, lines, 0.6);
    env.run(1500);
    switch (round) {
      case 0: {
        // PC 0 in self-refresh and PC 1 powered down, with writes outstanding elsewhere
        detach_all(env);
        env.drain();
        power_config(env, true, true, kPdIdle, 256);
        wait_state(env, track, 0, 2);
        if (kPcs > 1) {
          TxnPtr r = read_line(env, 0, 3, lines[1]);
          wait_done(env, r);
          wait_state(env, track, 1, 1);
        }
        write_line(env, 0, 2, lines[0], Strobe::kPartial);
        env.run(2);
        break;
      }
      case 1: {
        detach_all(env);
        env.drain();
        power_config(env, true, true, kPdIdle, 256);
        wait_state(env, track, 0, 2);
        write_line(env, 0, 2, lines[0], Strobe::kPartial);
        read_line(env, kPorts - 1, 2, lines[2]);
        env.wait([&] { return track.state[0] == 0; }, 2000, "SRX");
        env.run(env.rng().range(1, 20));
        break;
      }
      case 2: {
        env.pc(0).request_update(env.cycle() + 1, kPhyUpdMax);
        const int acks = env.pc(0).checker().upd_acks();
        env.wait([&] { return env.pc(0).checker().upd_acks() > acks; }, kPhyUpdAckLimit + 16, "PHY update acknowledge");
        env.run(env.rng().range(1, 50));
        detach_all(env);
        break;
      }
      case 3: {
        // Reset once, then again before the init sequence ends
        detach_all(env);
        env.apply_reset(4);
        env.run(env.rng().range(3, 12));
        check(!env.pc(0).checker().running(), "PC 0 finished its init sequence before the second reset");
        break;
      }
      case 4:
      case 5: {
        // Scrub a line with one flipped check bit, so that it writes back. A check bit keeps the data bytes
        // that the reference model reloads at reset. Bank 0 and column 0 give the same SCRUB_ADDR under
        // either line layout.
        const uint64_t line = line_at(env, 0, 0, 3000 + round, 0);
        TxnPtr first = write_line(env, 0, 1, line, Strobe::kFull);
        wait_done(env, first);
        wait_written(env, first);
        scrub_lines.push_back(line);
        const DramAddr d = dram_of(env, line);
        Column stored = env.pc(0).peek(d.key());
        stored.sb ^= uint64_t{1} << (10 + round);
        env.pc(0).poke(d.key(), stored);
        env.apb_write(LK_RAS_SCRUB_ADDR(0), uint32_t(d.row) << 10);
        const int64_t writes = env.pc(0).writes_to(d.key());
        const size_t reads = env.pc(0).read_log(d.key()) ? env.pc(0).read_log(d.key())->size() : 0;
        env.apb_write(LK_RAS_SCRUB_INTERVAL, 16);
        if (round == 4)
          env.wait([&] { return env.pc(0).read_log(d.key()) && env.pc(0).read_log(d.key())->size() > reads; }, 4000,
                   "scrub read");
        else
          env.wait([&] { return env.pc(0).writes_to(d.key()) > writes; }, 6000, "scrub write-back");
        env.run(env.rng().range(0, 4));
        detach_all(env);
        break;
      }
    }
    int writes_out = 0;
    for (int p = 0; p < kPorts; p++) writes_out += env.port(p).writes_outstanding();
    std::printf("progress: cycle %lld: reset with %d writes outstanding, PC 0 in %s\n", (long long)env.cycle(),
                writes_out, kStateNames[track.state[0]]);
    env.apply_reset(round == 4 ? 1 : 3 + round % 3);
    after_reset(env, lines, round % 3, round % 2 == 1);
    env.wait([&env] { return env.init_done(); }, 4000, "init sequence after reset");
    expect_reg(env, LK_CSR_INIT_STATUS, (1u << kPcs) - 1, "INIT_STATUS after the init sequence");

    // Traffic after the reset, then read everything back
    attach_mixed(env, lines, 0.5);
    env.run(2000);
    detach_all(env);
    env.drain();
    readback(env, lines);
    if (!scrub_lines.empty()) readback(env, scrub_lines);
  }
}

// Write a timing set and apply it, telling the checkers; every PC must take it within 4,096 cycles
bool apply_timing(Env& env, const TimingParams& t, const char* what) {
  env.wait([&] { return (env.apb_read(LK_CSR_TIMING_STATUS) & LK_CSR_TIMING_STATUS_PENDING_MASK) == 0; }, 8000,
           "TIMING_STATUS to clear before a timing write");
  reg_write(env, LK_CSR_IRQ_STATUS, LK_CSR_IRQ_TIMING_APPLIED_MASK);
  env.timing_write(t);
  reg_write(env, LK_CSR_TIMING_APPLY, 1);
  const int64_t start = env.cycle();
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).checker().change_params(t, kOpen);
  uint32_t pending = (1u << kPcs) - 1;
  while (pending && env.cycle() - start <= 4096 + 64) {
    const uint32_t status = env.apb_read(LK_CSR_TIMING_STATUS) & LK_CSR_TIMING_STATUS_PENDING_MASK;
    for (int pc = 0; pc < kPcs; pc++)
      if ((pending >> pc & 1) && !(status >> pc & 1)) {
        env.pc(pc).checker().confirm_params(env.cycle());
        std::printf("progress: cycle %lld: %s: PC %d applied the timing set after %lld cycles\n",
                    (long long)env.cycle(), what, pc, (long long)(env.cycle() - start));
        pending &= ~(1u << pc);
      }
  }
  if (pending) {
    TB_FAIL("%s: PCs 0x%x did not apply the timing set within 4,096 cycles", what, pending);
    return false;
  }
  Report::get().pass_check();
  check((env.apb_read(LK_CSR_IRQ_RAW) & LK_CSR_IRQ_TIMING_APPLIED_MASK) != 0,
        "IRQ_RAW.TIMING_APPLIED not set after every PC applied the timing set");
  return true;
}

// Refreshes of a PC in a window, REFAB only or REFPB only
int count_refreshes(const PowerTrack& track, int pc, int64_t from, int64_t until, bool all_bank) {
  int n = 0;
  for (const PowerTrack::Refresh& r : track.refreshes)
    n += r.pc == pc && r.cycle >= from && r.cycle <= until && (r.bank < 0) == all_bank;
  return n;
}

// Owed refresh counts of PC 0, replayed from the end of the init sequence
// A switch to all-bank refresh is not replayed. Its raise lifts the design's counts above these, and the highest
// count by at most one, because the banks are dealt in turn.
class OwedCount {
 public:
  OwedCount(const PowerTrack& track, int refi) : track_(track), refi_(refi), cycle_(track.attached) {}

  // Replay every cycle up to the current one, reporting each refresh with the count it paid from
  void advance(Env& env, const std::function<void(const PowerTrack::Refresh&, int owed)>& seen = nullptr) {
    const int64_t until = env.cycle();
    for (; cycle_ < until; cycle_++) {
      for (; change_ < track_.changes.size() && track_.changes[change_].cycle <= cycle_; change_++)
        if (track_.changes[change_].pc == 0) self_refresh_ = track_.changes[change_].state == 2;

      // Pay the refreshes of this cycle
      for (; refresh_ < track_.refreshes.size() && track_.refreshes[refresh_].cycle <= cycle_; refresh_++) {
        const PowerTrack::Refresh& r = track_.refreshes[refresh_];
        if (r.pc != 0) continue;
        if (seen) seen(r, r.bank < 0 ? highest() : owed_[size_t(r.bank)]);
        for (int b = 0; b < kBanks; b++)
          if ((r.bank < 0 || r.bank == b) && owed_[size_t(b)] > 0) owed_[size_t(b)]--;
        for (int b = 0; b < kBanks; b++) paid_[size_t(b)] += r.bank < 0 || r.bank == b;
      }

      // Deal one refresh per tREFI / (64 x R) cycles
      if (self_refresh_) continue;
      const int rate = temp_ == 0 ? 1 : temp_ == 1 ? 2 : 4;
      growth_ += double(rate) / double(refi_);
      accumulator_ += 64 * rate;
      if (accumulator_ >= refi_) {
        accumulator_ -= refi_;
        owed_[size_t(next_)]++;
        next_ = (next_ + 1) % kBanks;
      }
    }
  }

  void set_temp(Env& env, int code) {
    advance(env);
    temp_ = code;
    env.temp = code;
  }

  int owed(int bank) const { return owed_[size_t(bank)]; }
  int highest() const { return *std::max_element(owed_.begin(), owed_.end()); }
  // Debt counted from zero at the end of the init sequence
  double debt(int bank) const { return growth_ - double(paid_[size_t(bank)]); }
  double highest_debt() const { return growth_ - double(*std::min_element(paid_.begin(), paid_.end())); }

 private:
  const PowerTrack& track_;
  const int refi_;
  int64_t cycle_;
  size_t change_ = 0;
  size_t refresh_ = 0;
  bool self_refresh_ = false;
  int temp_ = 0;
  int64_t accumulator_ = 0;
  int next_ = 0;
  double growth_ = 0;
  std::array<int, kBanks> owed_{};
  std::array<int, kBanks> paid_{};
};

// Refreshes owed 6 and 8 and the REFAB rate at the 2x and 4x rates
// A row-hit streak is stopped once the streak's bank owes 6, and a second streak runs until the bank is refreshed.
// The bank never goes idle inside the streak, so that refresh must be the urgent one at 8 owed. In all-bank refresh
// the highest count decides, and it may read 7 here because the raise is not replayed.
TB_TEST(refresh_owed_rates, kBothBuilds, 300000,
        "row-hit streaks at the 4x rate in per-bank and all-bank refresh, stopped with 6 refreshes owed and run on "
        "until the bank is refreshed; that refresh comes when the bank owes 8 and the debt stays within 9; all-bank "
        "refresh at the 2x and 4x rates issues one REFAB per interval of the rate") {
  PowerTrack track;
  WakeCheck wake;
  std::vector<uint64_t> lines;
  power_setup(env, track, wake, lines);
  OwedCount counts(track, env.pc(0).checker().params().refi);
  const int bank = 3;
  const int row = 77;
  const int64_t streak_limit = 5L * kRefi / 2;

  for (int mode = 0; mode < 2; mode++) {
    const bool all_bank = mode == 1;
    const char* label = all_bank ? "all-bank" : "per-bank";
    refresh_mode(env, all_bank);
    counts.set_temp(env, 3);
    auto owed_now = [&] {
      counts.advance(env);
      return all_bank ? counts.highest() : counts.owed(bank);
    };

    // Stop at 6 owed, then let the PC pay
    attach_streak(env, bank, row);
    int64_t start = env.cycle();
    env.wait([&] { return owed_now() >= 6 || env.cycle() - start > streak_limit; }, streak_limit + 10,
             "refresh debt to build");
    const int stopped = owed_now();
    detach_all(env);
    env.drain();
    int64_t from = env.cycle();
    env.wait([&] { return env.pc(0).checker().current_debt() < 2.0; }, 2L * kRefi, "owed refreshes to be paid");
    std::printf("refresh_owed_rates: %s: streak stopped at %d owed after %lld cycles, paid down to %d owed in %lld "
                "cycles by %d refreshes\n",
                label, stopped, (long long)(from - start), owed_now(), (long long)(env.cycle() - from),
                track.refreshes_between(0, from, env.cycle()));
    check(stopped >= 6, "the first streak did not build 6 owed refreshes");

    // Run on until the streak's bank is refreshed, once its first read has returned and the bank stays busy
    int64_t reads_before = 0;
    for (int p = 0; p < kPorts; p++) reads_before += env.port(p).reads_done();
    attach_streak(env, bank, row);
    start = env.cycle();
    int64_t busy = kNever;
    int refreshed = 0;
    int early = 0;
    int owed_at = -1;
    double debt_at = 0;
    double peak = 0;
    int64_t refreshed_at = kNever;
    auto seen = [&](const PowerTrack::Refresh& r, int owed) {
      if (busy == kNever || r.cycle < busy || (!all_bank && r.bank != bank) || (all_bank && r.bank >= 0)) return;
      refreshed++;
      if (refreshed == 1) {
        owed_at = owed;
        debt_at = all_bank ? counts.highest_debt() : counts.debt(bank);
        refreshed_at = r.cycle;
      }
      const bool urgent = all_bank ? owed >= 7 && owed <= 8 : owed == 8;
      if (!urgent && ++early <= 3)
        TB_FAIL("%s: cycle %lld: the streak's %s came with %d owed, where the bank is refreshed only at 8", label,
                (long long)r.cycle, all_bank ? "REFAB" : "REFPB", owed);
    };
    env.wait(
        [&] {
          if (busy == kNever) {
            int64_t reads = 0;
            for (int p = 0; p < kPorts; p++) reads += env.port(p).reads_done();
            if (reads > reads_before) busy = env.cycle();
          }
          counts.advance(env, seen);
          peak = std::max(peak, all_bank ? counts.highest_debt() : counts.debt(bank));
          return refreshed > 0 || env.cycle() - start > streak_limit;
        },
        streak_limit + 10, "urgent refresh inside the streak");
    detach_all(env);
    env.drain();
    std::printf("refresh_owed_rates: %s: second streak refreshed %s at cycle %lld, %lld cycles after it started, "
                "with %d owed and a debt of %.2f, peak debt %.2f\n",
                label, all_bank ? "every bank" : "its bank", (long long)refreshed_at, (long long)(refreshed_at - start),
                owed_at, debt_at, peak);
    if (refreshed == 0)
      TB_FAIL("%s: the streak's bank was not refreshed within %lld cycles at the 4x rate", label,
              (long long)streak_limit);
    else if (early == 0) Report::get().pass_check();
    check(peak <= 9.0, "the streak's refresh debt passed 9");
    check(env.pc(0).checker().max_debt() <= 9.0, "the refresh debt passed 9");
  }

  // One REFAB per interval of the rate, counted after half an interval to settle
  for (int code : {1, 2}) {
    counts.set_temp(env, code);
    env.run(kRefi / 2);
    const int rate = code == 1 ? 2 : 4;
    const int intervals = code == 1 ? 3 : 2;
    const int64_t from = env.cycle();
    env.run(intervals * kRefi);
    const int refabs = count_refreshes(track, 0, from, env.cycle(), true);
    std::printf("refresh_owed_rates: temp_i %d: %d REFABs of PC 0 in %d intervals, expected %d\n", code, refabs,
                intervals, intervals * rate);
    check(std::abs(refabs - intervals * rate) <= 2, "the REFAB count does not follow the refresh rate");
  }
  env.temp = 0;
  refresh_mode(env, false);
  readback(env, lines);
}

// Exit and refresh spacings at their bounds under a stretched timing set, and wakes for a timing apply alone
TB_TEST(power_exit_bounds, kBothBuilds, 300000,
        "under a stretched timing set PRE, PREA, REFPB, PDE, PDX, SRE and SRX are followed as the timing table "
        "allows and waking reads meet the wake bound; a timing apply alone wakes a PC from power-down and "
        "self-refresh, and the PC enters again") {
  PowerTrack track;
  WakeCheck wake;
  std::vector<uint64_t> lines;
  power_setup(env, track, wake, lines);
  const int bank = 3;
  const int row = 77;

  // Stretch tRP, tRREFD, tXP and tXS past the decision latency of the refresh and power units
  TimingParams stretched;
  stretched.rp = 24;
  stretched.rc = stretched.ras + stretched.rp;
  stretched.rrefd = 12;
  stretched.xp = 20;
  stretched.xs = 200;
  apply_timing(env, stretched, "stretched set");

  // PREA to REFAB and to SRE in all-bank refresh, where an idle bank stays open
  progress(env, "all-bank refresh and self-refresh entry with a bank open");
  refresh_mode(env, true);
  env.temp = 3;
  build_debt(env, 2.5, bank, row);
  env.temp = 0;
  power_config(env, false, true, kPdIdle, 64);
  for (int k = 0; k < 4; k++) {
    wait_done(env, read_line(env, 0, 4, line_at(env, 0, bank, row + 1 + k, 2)));
    wait_state(env, track, 0, 2);
    env.run(k);
    TxnPtr r = read_line(env, 0, 4, line_at(env, 0, bank, row, 3));
    wait_done(env, r);
    wake.judge(env, track, *r, "read after SRE with a bank open");
  }

  // SRE on a short idle timer right after the auto-precharge of a read, with the timer swept
  progress(env, "self-refresh entries on idle timers of 1 to 16 cycles");
  for (int idle = 1; idle <= 16; idle++) {
    power_config(env, false, true, kPdIdle, idle);
    TxnPtr r = read_line(env, 0, 4, line_at(env, 0, bank, row + 8, idle % 16));
    wait_done(env, r);
    wake.judge(env, track, *r, "read before a short idle timer");
    wait_state(env, track, 0, 2);
  }

  // PRE to REFPB and REFPBs to one bank in per-bank refresh
  progress(env, "per-bank refresh after a streak");
  refresh_mode(env, false);
  power_config(env, false, false);
  env.temp = 3;
  build_debt(env, 4.0, bank, row);
  env.temp = 0;
  env.run(600);

  // PDX and the first command after it at tXP, and a refresh exit that pays many banks
  progress(env, "requests just after PDE");
  power_config(env, true, false);
  for (int delay = 0; delay < 8; delay++) {
    wait_done(env, read_line(env, 0, 4, lines[0]));
    wait_state(env, track, 0, 1);
    env.run(delay);
    TxnPtr r = read_line(env, 0, 4, lines[2]);
    wait_done(env, r);
    wake.judge(env, track, *r, "read after PDE");
  }
  wait_state(env, track, 0, 1);
  const int64_t pd_from = env.cycle();
  env.temp = 3;
  env.wait([&] { return track.state[0] == 0; }, 3L * kRefi, "refresh exit from power-down");
  env.run(400);
  env.temp = 0;
  std::printf("power_exit_bounds: refresh exit %lld cycles into power-down, %d refreshes followed\n",
              (long long)(env.cycle() - pd_from), track.refreshes_between(0, pd_from, env.cycle()));

  // SRX and the first command after it
  progress(env, "requests just after SRE");
  power_config(env, true, true, kPdIdle, 256);
  for (int delay = 0; delay < 8; delay++) {
    wait_done(env, read_line(env, 0, 4, lines[0]));
    wait_state(env, track, 0, 2);
    env.run(delay);
    TxnPtr r = read_line(env, 0, 4, lines[2]);
    wait_done(env, r);
    wake.judge(env, track, *r, "read after SRE");
  }

  // A timing apply alone wakes a PC, which then enters again. All-bank refresh keeps refreshes away from the
  // exit.
  progress(env, "timing apply in power-down and in self-refresh");
  refresh_mode(env, true);
  for (int state = 1; state <= 2; state++) {
    power_config(env, true, state == 2, kPdIdle, 256);
    for (int pc = 0; pc < kPcs; pc++) wait_done(env, read_line(env, 0, 4, lines[size_t(pc)]));
    for (int pc = 0; pc < kPcs; pc++) wait_state(env, track, pc, state);
    env.run(50);
    const int64_t from = env.cycle();
    apply_timing(env, state == 1 ? TimingParams{} : stretched, kStateNames[state]);
    for (int pc = 0; pc < kPcs; pc++) {
      check(track.entry(pc, 0, from) != kNever, "a timing apply did not take the PC out of its power state");
      wait_state(env, track, pc, state);
      std::printf("power_exit_bounds: timing apply in %s: PC %d left at %lld and entered again at %lld\n",
                  kStateNames[state], pc, (long long)track.entry(pc, 0, from), (long long)env.cycle());
    }
  }

  // Default set and refresh mode for the end
  power_config(env, false, false);
  wait_done(env, read_line(env, 0, 4, lines[0]));
  apply_timing(env, TimingParams{}, "default set");
  refresh_mode(env, false);
  wake.print("power_exit_bounds");
  readback(env, lines);
}

// Row commands of every PC from the checkers: each PREA followed directly by PDE, the first command after
// every PDX and SRX, and every refresh
struct CommandWatch {
  struct Exit {
    int64_t cycle = kNever;
    int code = kRowNop;
    Cmd first;
  };
  std::array<Cmd, kPcs> previous_row;
  std::array<std::vector<Exit>, kPcs> exits;
  std::array<std::vector<Cmd>, kPcs> refreshes;
  std::array<int, kPcs> prea_pde{};
  std::array<int64_t, kPcs> closest_pde{};
  // Every PDE, and the closest one to the precharge before it, in cycles past tRP
  std::array<int, kPcs> pdes{};
  std::array<int64_t, kPcs> pde_slack{};

  void attach(Env& env) {
    closest_pde.fill(kOpen);
    pde_slack.fill(kOpen);
    env.monitor = [this, &env] {
      const int64_t now = env.cycle() - 1;
      for (int pc = 0; pc < kPcs; pc++) {
        const TimingChecker& checker = env.pc(pc).checker();
        const Cmd& row = checker.last_row();
        const Cmd& column = checker.last_column();
        Exit* open = exits[pc].empty() || exits[pc].back().first.valid() ? nullptr : &exits[pc].back();
        if (open && row.cycle == now) open->first = row;
        else if (open && column.cycle == now) open->first = column;
        if (row.cycle != now) continue;

        if (row.code == kPde && checker.last_precharge_cycle() != kNever) {
          pdes[pc]++;
          pde_slack[pc] = std::min(pde_slack[pc], row.cycle - checker.last_precharge_cycle() - checker.params().rp);
        }
        if (row.code == kPde && previous_row[pc].code == kPrea) {
          prea_pde[pc]++;
          closest_pde[pc] = std::min(closest_pde[pc], row.cycle - previous_row[pc].cycle);
          if (prea_pde[pc] <= 2)
            std::printf("progress: PC %d: %s then %s, %lld cycles apart\n", pc, previous_row[pc].text().c_str(),
                        row.text().c_str(), (long long)(row.cycle - previous_row[pc].cycle));
        }
        if (row.code == kPdx || row.code == kSrx) exits[pc].push_back({row.cycle, row.code, Cmd{}});
        if (row.code == kRefab || row.code == kRefpb) refreshes[pc].push_back(row);
        previous_row[pc] = row;
      }
    };
  }

  // First exit of a PC after a cycle, or null
  const Exit* exit_after(int pc, int64_t from) const {
    for (const Exit& exit : exits[pc])
      if (exit.cycle > from) return &exit;
    return nullptr;
  }
};

int state_of(Env& env, int pc) { return env.pc(pc).checker().power_state(); }

bool wait_power_state(Env& env, int pc, int state) {
  char what[64];
  std::snprintf(what, sizeof(what), "PC %d entering %s", pc, kStateNames[state]);
  return env.wait([&] { return state_of(env, pc) == state; }, kStateLimit, what);
}

// PDE after a precharge: patrol scrubs leave a row open, the PC closes it with PREA and enters power-down.
// Lone reads and writes then end in an auto-precharge followed by PDE on short idle timers.
TB_TEST(pde_after_precharge, kBothBuilds, 200000,
        "patrol scrubs every 300 cycles with no host traffic under the default set; each PC must close a scrub's "
        "row with PREA directly before PDE at least once, and the checker holds every PDE to tRP after the PREA; "
        "then a lone read or full write per PC with PD_IDLE swept from 1 to 16, under the default set and with "
        "tRP 24, each followed by power-down") {
  env.set_fill(Fill::kCodeword);
  env.start();
  CommandWatch watch;
  watch.attach(env);
  std::array<uint32_t, kPcs> scrubs_before{};
  for (int pc = 0; pc < kPcs; pc++) scrubs_before[pc] = env.apb_read(LK_RAS_SCRUB_COUNT(pc));

  // Run the scrubber over several refresh intervals
  progress(env, "patrol scrub every 300 cycles");
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 300);
  env.run(6L * kRefi);
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 0);
  env.run(2000);

  // Count the sequences and the scrubs of each PC
  for (int pc = 0; pc < kPcs; pc++) {
    const uint32_t scrubs = env.apb_read(LK_RAS_SCRUB_COUNT(pc)) - scrubs_before[pc];
    std::printf("pde_after_precharge: PC %d: %u scrubs, %d PREA then PDE, closest %lld cycles (tRP %d)\n", pc, scrubs,
                watch.prea_pde[pc], watch.prea_pde[pc] ? (long long)watch.closest_pde[pc] : -1LL,
                env.pc(pc).checker().params().rp);
    if (scrubs == 0) TB_FAIL("pde_after_precharge: PC %d returned no patrol scrub", pc);
    else Report::get().pass_check();
    if (watch.prea_pde[pc] == 0) TB_FAIL("pde_after_precharge: PC %d never issued PDE right after a PREA", pc);
    else Report::get().pass_check();
  }

  // Sweep PD_IDLE after the auto-precharge of a lone read or write, under the default set and with tRP
  // stretched past the latency of the entry, so that some PDEs wait for tRP and others for the idle timer
  TimingParams stretched;
  stretched.rp = 24;
  stretched.rc = stretched.ras + stretched.rp;
  std::vector<uint64_t> lines;
  for (int pass = 0; pass < 2; pass++) {
    if (pass == 1) apply_timing(env, stretched, "tRP 24");
    for (int write = 0; write < 2; write++) {
      const int rp = pass ? stretched.rp : TimingParams{}.rp;
      char label[96];
      std::snprintf(label, sizeof(label), "tRP %d, %s then PDE on PD_IDLE 1 to 16", rp, write ? "WRA" : "RDA");
      progress(env, label);
      watch.pdes.fill(0);
      watch.pde_slack.fill(kOpen);
      for (int idle = 1; idle <= 16; idle++) {
        power_config(env, true, false, idle);
        std::vector<TxnPtr> bursts;
        for (int pc = 0; pc < kPcs; pc++) {
          const uint64_t line = line_at(env, pc, 5 + pc, 40 + 2 * idle + write, idle % 16);
          lines.push_back(line);
          bursts.push_back(write ? write_line(env, pc % kPorts, 6, line, Strobe::kFull)
                                 : read_line(env, pc % kPorts, 6, line));
        }
        // Wait for the WR itself, because B returns once the write is queued, which can be before the PC wakes
        for (const TxnPtr& t : bursts) {
          wait_done(env, t);
          if (write) wait_written(env, t);
        }
        for (int pc = 0; pc < kPcs; pc++) wait_power_state(env, pc, 1);
      }

      // Expect a PDE after every burst
      for (int pc = 0; pc < kPcs; pc++) {
        std::printf("pde_after_precharge: %s: PC %d: %d PDEs, closest %lld cycles past tRP after a precharge\n",
                    label, pc, watch.pdes[pc], watch.pdes[pc] ? (long long)watch.pde_slack[pc] : -1LL);
        if (watch.pdes[pc] < 16)
          TB_FAIL("pde_after_precharge: %s: PC %d entered power-down %d times after 16 bursts", label, pc,
                  watch.pdes[pc]);
        else Report::get().pass_check();
      }
    }
  }
  std::printf("pde_after_precharge: PDE at exactly tRP after a precharge %lld times\n",
              (long long)Fcov::get().count("timing_at_bound.tRP.PRE_to_PDE"));

  // Default set, then read back what the sweep wrote
  power_config(env, false, false);
  apply_timing(env, TimingParams{}, "default set");
  readback(env, lines);
}

// Timing set from its register words, by the fields of the register chapter
TimingParams params_of(const std::array<uint32_t, 7>& words) {
  auto field = [&](int reg, uint32_t mask, uint32_t shift) { return int((words[size_t(reg)] & mask) >> shift); };
  TimingParams t;
  t.rcd = field(0, LK_CSR_TIMING0_RCD_MASK, LK_CSR_TIMING0_RCD_SHIFT);
  t.rp = field(0, LK_CSR_TIMING0_RP_MASK, LK_CSR_TIMING0_RP_SHIFT);
  t.ras = field(0, LK_CSR_TIMING0_RAS_MASK, LK_CSR_TIMING0_RAS_SHIFT);
  t.rc = field(0, LK_CSR_TIMING0_RC_MASK, LK_CSR_TIMING0_RC_SHIFT);
  t.rrd_s = field(1, LK_CSR_TIMING1_RRD_S_MASK, LK_CSR_TIMING1_RRD_S_SHIFT);
  t.rrd_l = field(1, LK_CSR_TIMING1_RRD_L_MASK, LK_CSR_TIMING1_RRD_L_SHIFT);
  t.faw = field(1, LK_CSR_TIMING1_FAW_MASK, LK_CSR_TIMING1_FAW_SHIFT);
  t.ccd_s = field(2, LK_CSR_TIMING2_CCD_S_MASK, LK_CSR_TIMING2_CCD_S_SHIFT);
  t.ccd_l = field(2, LK_CSR_TIMING2_CCD_L_MASK, LK_CSR_TIMING2_CCD_L_SHIFT);
  t.wtr_s = field(2, LK_CSR_TIMING2_WTR_S_MASK, LK_CSR_TIMING2_WTR_S_SHIFT);
  t.wtr_l = field(2, LK_CSR_TIMING2_WTR_L_MASK, LK_CSR_TIMING2_WTR_L_SHIFT);
  t.rtw = field(3, LK_CSR_TIMING3_RTW_MASK, LK_CSR_TIMING3_RTW_SHIFT);
  t.wr = field(3, LK_CSR_TIMING3_WR_MASK, LK_CSR_TIMING3_WR_SHIFT);
  t.rtp = field(3, LK_CSR_TIMING3_RTP_MASK, LK_CSR_TIMING3_RTP_SHIFT);
  t.rrefd = field(3, LK_CSR_TIMING3_RREFD_MASK, LK_CSR_TIMING3_RREFD_SHIFT);
  t.refi = field(4, LK_CSR_TIMING4_REFI_MASK, LK_CSR_TIMING4_REFI_SHIFT);
  t.rfcab = field(4, LK_CSR_TIMING4_RFCAB_MASK, LK_CSR_TIMING4_RFCAB_SHIFT);
  t.rfcpb = field(5, LK_CSR_TIMING5_RFCPB_MASK, LK_CSR_TIMING5_RFCPB_SHIFT);
  t.xs = field(5, LK_CSR_TIMING5_XS_MASK, LK_CSR_TIMING5_XS_SHIFT);
  t.xp = field(6, LK_CSR_TIMING6_XP_MASK, LK_CSR_TIMING6_XP_SHIFT);
  t.rl = field(6, LK_CSR_TIMING6_RL_MASK, LK_CSR_TIMING6_RL_SHIFT);
  t.wl = field(6, LK_CSR_TIMING6_WL_MASK, LK_CSR_TIMING6_WL_SHIFT);
  return t;
}

// Apply a set from its words, then read the words back
void apply_words(Env& env, const std::array<uint32_t, 7>& words, const char* what) {
  const uint32_t registers[7] = {LK_CSR_TIMING0, LK_CSR_TIMING1, LK_CSR_TIMING2, LK_CSR_TIMING3,
                                 LK_CSR_TIMING4, LK_CSR_TIMING5, LK_CSR_TIMING6};
  apply_timing(env, params_of(words), what);
  for (int k = 0; k < 7; k++) expect_reg(env, registers[k], words[size_t(k)], "timing register");
}

// Reads that find a PC in power-down or self-refresh: the first command after the exit comes exactly when
// its timing allows it, because the read waits in the queue through the exit. With tXP or tXS of 1 the
// registered hold of the scheduler can add one cycle.
struct ExactExit {
  int judged = 0;
  int skipped = 0;
  int early = 0;
  int late = 0;
  int one_later = 0;
  int64_t earliest = 0;
  int64_t latest = 0;

  void sample(Env& env, const CommandWatch& watch, int pc, int state, uint64_t line, const char* label) {
    wait_power_state(env, pc, state);
    const int64_t entered = env.cycle();
    TxnPtr r = read_line(env, 0, 7, line);
    wait_done(env, r);
    const CommandWatch::Exit* exit = watch.exit_after(pc, entered);
    const TimingParams& t = env.pc(pc).checker().params();
    const int spacing = state == 1 ? t.xp : t.xs;

    // Judge only exits that the read caused and that its ACT followed
    const bool caused = exit && r->addr_cycle != kNever && exit->cycle >= r->addr_cycle + 2 &&
                        exit->cycle <= r->done_cycle;
    const bool request = exit && exit->first.valid() && !exit->first.column && exit->first.code == kAct;
    if (!caused || !request) {
      skipped++;
      std::printf("%s: PC %d exit not judged (%s, first command %s)\n", label, pc,
                  exit ? (caused ? "caused by the read" : "not caused by the read") : "no exit",
                  exit ? exit->first.text().c_str() : "none");
      return;
    }
    judged++;

    // Take the later of the exit spacing and the refresh rules that reach the ACT's bank
    const Cmd& act = exit->first;
    int64_t expected = exit->cycle + spacing;
    const char* rule = state == 1 ? "tXP" : "tXS";
    for (const Cmd& refresh : watch.refreshes[pc]) {
      if (refresh.cycle >= act.cycle) break;
      int64_t until = kNever;
      const char* name = "";
      if (refresh.code == kRefab) until = refresh.cycle + t.rfcab, name = "tRFCab";
      else if (refresh.bank == act.bank) until = refresh.cycle + t.rfcpb, name = "tRFCpb";
      else if (refresh.bank >> 4 == act.bank >> 4) until = refresh.cycle + t.rrefd, name = "tRREFD";
      if (until > expected) expected = until, rule = name;
    }

    // Allow the extra cycle of a one-cycle spacing, unless a refresh rule ends later anyway
    const int64_t last = std::max(expected, exit->cycle + spacing + (spacing == 1 ? 1 : 0));
    if (act.cycle < expected || act.cycle > last) {
      if (act.cycle < expected) {
        early++;
        earliest = std::min(earliest, act.cycle - expected);
      } else {
        late++;
        latest = std::max(latest, act.cycle - last);
      }
      if (early + late <= 3)
        TB_FAIL("%s: PC %d cycle %lld: first command after %s @%lld is %s, expected at cycle %lld%s (%s)", label, pc,
                (long long)act.cycle, state == 1 ? "PDX" : "SRX", (long long)exit->cycle, act.text().c_str(),
                (long long)expected, last > expected ? " or one cycle later" : "", rule);
    } else {
      one_later += act.cycle > expected;
      Report::get().pass_check();
    }
  }

  void print(const char* label, int state) const {
    std::printf("%s: %s: %d exits judged, %d not judged, %d with the first command one cycle after the spacing, %d "
                "with an early one (at most %lld cycles), %d with a late one (at most %lld cycles)\n",
                label, kStateNames[state], judged, skipped, one_later, early, (long long)-earliest, late,
                (long long)latest);
    if (judged < skipped)
      TB_FAIL("%s: %s: only %d of %d waking reads gave an exit to judge", label, kStateNames[state], judged,
              judged + skipped);
    else Report::get().pass_check();
  }
};

// Power-down and self-refresh exits under a timing set with one-cycle and two-cycle exit spacings
TB_TEST(short_power_exits, kBothBuilds, 600000,
        "a legal timing set with tXP 2 and then tXP 1 and tXS 1 applied, traffic, idle PCs woken from power-down "
        "and self-refresh by applying the set again, traffic checked against the model, and the first command "
        "after a waking read's PDX or SRX exactly at tXP or tXS, or one cycle later when the spacing is 1") {
  env.set_fill(Fill::kCodeword);
  env.start();
  CommandWatch watch;
  watch.attach(env);
  std::vector<uint64_t> lines;
  for (int k = 0; k < 8 * kPcs; k++) lines.push_back(line_at(env, k % kPcs, (k * 7) % 64, 300 + k, k % 16));

  std::array<uint32_t, 7> words = {0x1C120A04u, 0x000C0201u, 0x02030402u, 0x06040B02u,
                                   0x00DF08F6u, 0x00820086u, 0x00040A02u};
  for (int pass = 0; pass < 2; pass++) {
    // Second pass: tXP 1 and tXS 1, the least that the fields allow
    if (pass == 1) {
      words[5] = (words[5] & ~LK_CSR_TIMING5_XS_MASK) | 1u << LK_CSR_TIMING5_XS_SHIFT;
      words[6] = (words[6] & ~LK_CSR_TIMING6_XP_MASK) | 1u << LK_CSR_TIMING6_XP_SHIFT;
    }
    const TimingParams set = params_of(words);
    char label[64];
    std::snprintf(label, sizeof(label), "short_power_exits: tXP %d tXS %d", set.xp, set.xs);
    std::printf("progress: cycle %lld: %s\n", (long long)env.cycle(), label);
    power_config(env, true, false, 64);
    apply_words(env, words, label);

    // Traffic under the new set
    attach_mixed(env, lines, 0.4);
    env.run(3000);
    detach_all(env);
    env.drain();

    // Wake idle PCs by applying the same set again, from power-down and then from self-refresh
    for (int state = 1; state <= 2; state++) {
      power_config(env, true, state == 2, 64, 256);
      for (int pc = 0; pc < kPcs; pc++) wait_power_state(env, pc, state);
      env.run(20);
      std::printf("progress: cycle %lld: %s: applying the set again with every PC in %s\n", (long long)env.cycle(),
                  label, kStateNames[state]);
      const int64_t from = env.cycle();
      apply_words(env, words, kStateNames[state]);
      for (int pc = 0; pc < kPcs; pc++) {
        const CommandWatch::Exit* exit = watch.exit_after(pc, from);
        if (!exit || exit->code != (state == 1 ? kPdx : kSrx)) {
          TB_FAIL("%s: the timing apply did not take PC %d out of %s", label, pc, kStateNames[state]);
          continue;
        }
        Report::get().pass_check();
        std::printf("%s: apply woke PC %d from %s at cycle %lld, first command %s\n", label, pc, kStateNames[state],
                    (long long)exit->cycle, exit->first.text().c_str());
      }

      // Traffic after the wake, checked by the reference model
      attach_mixed(env, lines, 0.4);
      env.run(2000);
      detach_all(env);
      env.drain();
      readback(env, lines);
    }

    // Reads that wake each PC, at several delays after its entry
    for (int state = 1; state <= 2; state++) {
      ExactExit exact;
      std::printf("progress: cycle %lld: %s: reads that wake a PC from %s\n", (long long)env.cycle(), label,
                  kStateNames[state]);
      power_config(env, true, state == 2, 64, 256);
      for (int round = 0; round < 6; round++)
        for (int pc = 0; pc < kPcs; pc++) {
          wait_power_state(env, pc, state);
          env.run(round * 3);
          exact.sample(env, watch, pc, state, lines[size_t(pc + kPcs * round)], label);
        }
      exact.print(label, state);
    }
  }

  // Default set for the end
  power_config(env, false, false);
  apply_timing(env, TimingParams{}, "default set");
  readback(env, lines);
}

}  // namespace

}  // namespace tb
