// Random probe of the completion bound
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <unordered_map>
#include <vector>

#include "lk_hbmc_regs.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kProbePhases = kPorts == 2 ? 12 : 6;
constexpr int64_t kPhaseShortest = 3000;
constexpr int64_t kPhaseLongest = 6000;
constexpr int64_t kProbeReport = 2000;
constexpr int64_t kProbeDrain = 200000;
constexpr int kProbeTries = 8;
constexpr int kNearHalfPrinted = 20;
constexpr int64_t kQuietLimit = 4000;
constexpr int64_t kHoldShortest = 4;
constexpr int64_t kHoldLongest = 48;
constexpr int kFloodReads = 64;
constexpr int kFloodWrites = 32;

// Terms of the completion bound, from the interface chapter
constexpr int64_t kBoundBase = 8192;
constexpr int64_t kBoundPerBeat = 256;
constexpr int64_t kBoundPerQueuedBeat = 512;
constexpr int64_t kBoundPerUpdate = kPhyUpdAckLimit + kPhyUpdMax;
constexpr int64_t kBoundPerApply = 4096;
constexpr int64_t kBoundPerMaintenance = 64;
constexpr int64_t kOtherLines = int64_t(kPorts) * kPcs - 1;

// Traffic stays below this row and the patrol scrubber starts at it, so that no scrub meets a host write of
// its line
constexpr int kTrafficRows = 8192;
constexpr int kScrubRow = 12288;

const char* const kBurstNames[3] = {"FIXED", "INCR", "WRAP"};

// Mix of one phase
struct ProbeMix {
  int64_t cycles = 0;
  std::vector<int> pcs;
  std::vector<int> banks;
  std::vector<int> rows;
  double hot = 0;
  double writes = 0;
  double partial = 0;
  double narrow = 0;
  double long_bursts = 0;
  int fixed_pct = 0;
  int wrap_pct = 0;
  int ids = 1;
  std::array<int, kPorts> read_depth{};
  std::array<int, kPorts> write_depth{};
  std::vector<int> storm_pcs;
  int64_t storm_gap = 0;
  int storm_hold = 1;
  int scrub_interval = 0;
  int temp = 0;
  double ready = 1.0;
  bool pulsed = false;
  int probes = 0;
  int64_t flood_cycles = 0;
};

// Load of a pulsed phase: wait until every port is idle, send the probes, hold a few cycles so that their
// counts start first, then flood behind them
enum class Pulse { kOff, kQuiet, kHold, kFlood };

// Host writes and reads of one line in flight. A write makes exactly one WR per line here, because its beats
// visit each line in one run and every beat has strobes, so the line's writes have all issued once the stack
// has taken that many WRs.
struct ProbeLine {
  int64_t writes = 0;
  int64_t last_full = 0;
  int reads = 0;
};

// Completion bound of a finished burst split into its terms, from the count that came closer to its bound.
// The cycles of R held by other bursts and of READY low are what remains of the manager's bound. The split is
// taken at the end of the completion cycle, after the manager judged the burst, so an update or maintenance
// request in that cycle moves its term from the remainder.
struct ProbeTerms {
  int64_t start = 0;
  int64_t elapsed = 0;
  int64_t bound = 0;
  int64_t beats = 0;
  int64_t all_beats = 0;
  int64_t own_beats = 0;
  int64_t updates = 0;
  int64_t applies = 0;
  int64_t maintenance = 0;
  int64_t held = 0;
};

// Worst burst of a phase
struct ProbeWorst {
  TxnPtr txn;
  double ratio = -1;
  ProbeTerms terms;
  int phase = 0;
};

struct ProbeState {
  ProbeMix mix;
  int phase = 0;
  bool running = true;
  Pulse pulse = Pulse::kOff;
  int64_t pulse_until = 0;
  int64_t pulses = 0;
  Rng pulse_rng;
  std::unordered_map<uint64_t, ProbeLine> lines;
  std::vector<std::pair<TxnPtr, int>> open;
  std::array<std::shared_ptr<Rng>, kPorts> rngs;
  int64_t done = 0;
  int64_t phase_done = 0;
  ProbeWorst phase_worst;
  ProbeWorst worst;
  int64_t near_half = 0;
};

uint64_t line_id(const Beat& beat) { return uint64_t(beat.pc) << 32 | beat.key; }

// Draw a subset of 0 .. count - 1 with at least one member
std::vector<int> draw_subset(Rng& rng, int count, int most) {
  std::vector<int> all(size_t(count), 0);
  for (int k = 0; k < count; k++) all[size_t(k)] = k;
  for (int k = count - 1; k > 0; k--) std::swap(all[size_t(k)], all[size_t(rng.range(0, k))]);
  all.resize(size_t(rng.range(1, std::min(count, most))));
  std::sort(all.begin(), all.end());
  return all;
}

std::string list_text(const std::vector<int>& values) {
  std::string text;
  for (int value : values) text += (text.empty() ? "" : ",") + std::to_string(value);
  return text.empty() ? "none" : text;
}

ProbeMix draw_mix(Rng& rng, bool storm, bool pulse) {
  ProbeMix mix;
  mix.cycles = rng.range(kPhaseShortest, kPhaseLongest);

  // Pick the hot PCs, banks and rows
  mix.pcs = draw_subset(rng, kPcs, kPcs);
  mix.banks = draw_subset(rng, kBanks, int(rng.range(1, 8)));
  for (int64_t k = rng.range(1, 4); k > 0; k--) mix.rows.push_back(int(rng.range(0, kTrafficRows - 1)));
  mix.hot = rng.chance(0.8) ? 0.5 + 0.5 * rng.unit() : 0.0;

  // Draw the shares of writes, partial and narrow beats, and the burst shapes
  mix.writes = rng.chance(0.15) ? 0.0 : 0.8 * rng.unit();
  mix.partial = rng.chance(0.3) ? 0.0 : 0.6 * rng.unit();
  mix.narrow = rng.chance(0.3) ? 0.0 : 0.5 * rng.unit();
  mix.long_bursts = rng.chance(0.3) ? 0.0 : 0.4 * rng.unit();
  mix.fixed_pct = int(rng.range(0, 25));
  mix.wrap_pct = int(rng.range(0, 25));

  // Use one or two IDs for same-ID order, or many for the round robin
  const int id_counts[6] = {1, 2, 4, 16, 64, 256};
  mix.ids = id_counts[rng.range(0, 5)];
  for (int p = 0; p < kPorts; p++) {
    mix.read_depth[size_t(p)] = int(rng.chance(0.3) ? rng.range(1, 4) : rng.range(1, 64));
    mix.write_depth[size_t(p)] = int(rng.chance(0.3) ? rng.range(1, 4) : rng.range(1, 32));
  }

  // Add PHY-update storms, patrol scrub, temperature and backpressure
  if (storm || rng.chance(0.4)) {
    mix.storm_pcs = draw_subset(rng, kPcs, kPcs);
    mix.storm_gap = rng.range(16, 1500);
    mix.storm_hold = int(rng.range(1, kPhyUpdMax));
  }
  if (rng.chance(0.5)) mix.scrub_interval = int(rng.range(1, 256));
  mix.temp = int(rng.range(0, 3));
  if (rng.chance(0.3)) mix.ready = 0.3 + 0.6 * rng.unit();

  // Pulse some phases: probe bursts sent into idle ports, then a flood behind them
  if (pulse || rng.chance(0.5)) {
    mix.pulsed = true;
    mix.probes = int(rng.range(1, kPorts));
    mix.flood_cycles = rng.range(200, 1500);
  }
  return mix;
}

void print_mix(const ProbeState& state, int64_t cycle) {
  const ProbeMix& mix = state.mix;
  std::string reads, writes;
  for (int p = 0; p < kPorts; p++) {
    reads += (p ? "," : "") + std::to_string(mix.read_depth[size_t(p)]);
    writes += (p ? "," : "") + std::to_string(mix.write_depth[size_t(p)]);
  }
  std::printf("phase %d: cycle %lld, %lld cycles: hot PCs %s, banks %s, rows %s (%.0f%% of bursts), writes %.0f%%, "
              "partial beats %.0f%%, narrow %.0f%%, long bursts %.0f%%, FIXED %d%%, WRAP %d%%, %d IDs, depth per port "
              "%s reads and %s writes\n",
              state.phase, (long long)cycle, (long long)mix.cycles, list_text(mix.pcs).c_str(),
              list_text(mix.banks).c_str(), list_text(mix.rows).c_str(), 100 * mix.hot, 100 * mix.writes,
              100 * mix.partial, 100 * mix.narrow, 100 * mix.long_bursts, mix.fixed_pct, mix.wrap_pct, mix.ids,
              reads.c_str(), writes.c_str());
  std::printf("phase %d: PHY-update storm on PCs %s (mean gap %lld, hold up to %d), SCRUB_INTERVAL %d, temp_i %d, "
              "RREADY and BREADY %.0f%%, ",
              state.phase, list_text(mix.storm_pcs).c_str(), (long long)mix.storm_gap, mix.storm_hold,
              mix.scrub_interval, mix.temp, 100 * mix.ready);
  if (mix.pulsed)
    std::printf("pulses of %d probes and %lld cycles of flood\n", mix.probes, (long long)mix.flood_cycles);
  else
    std::printf("steady load\n");
  std::fflush(stdout);
}

// Start the phase's storms, scrub, temperature and backpressure
void apply_mix(Env& env, const ProbeMix& mix) {
  for (int pc = 0; pc < kPcs; pc++) {
    const bool storm = std::find(mix.storm_pcs.begin(), mix.storm_pcs.end(), pc) != mix.storm_pcs.end();
    if (storm) env.pc(pc).random_updates(mix.storm_gap, 1, mix.storm_hold);
    else env.pc(pc).random_updates(0, 1, 1);
  }
  env.temp = mix.temp;
  for (int p = 0; p < kPorts; p++) {
    env.port(p).cfg.rready = mix.ready;
    env.port(p).cfg.bready = mix.ready;
  }
  env.apb_write(LK_RAS_SCRUB_INTERVAL, uint32_t(mix.scrub_interval));
}

// Each line a burst visits, with how many separate runs of beats visit it
std::unordered_map<uint64_t, int> line_runs(const Txn& t) {
  std::unordered_map<uint64_t, int> runs;
  for (int n = 0; n < t.beat_count(); n++)
    if (n == 0 || t.beats[size_t(n)].line != t.beats[size_t(n - 1)].line) runs[line_id(t.beats[size_t(n)])]++;
  return runs;
}

// Shape a burst of the phase's mix at a start line
TxnPtr shape_burst(Env& env, Rng& rng, const ProbeMix& mix, int port, bool write, uint64_t line) {
  const int64_t kind = rng.range(0, 99);
  const int burst = kind < mix.fixed_pct ? kFixed : kind < mix.fixed_pct + mix.wrap_pct ? kWrap : kIncr;
  int size = rng.chance(mix.narrow) ? int(rng.range(0, 5)) : 6;
  int beats;
  uint64_t addr = line;
  if (burst == kFixed) {
    // Keep FIXED writes narrow, so that their beats merge into one line write
    if (write) size = int(rng.range(0, 5));
    beats = int(rng.range(1, 16));
    addr += uint64_t(rng.range(0, 63)) & ~((uint64_t{1} << size) - 1);
  } else if (burst == kWrap) {
    const int wraps[4] = {2, 4, 8, 16};
    beats = wraps[rng.range(0, 3)];
    addr += uint64_t(rng.range(0, 63)) & ~((uint64_t{1} << size) - 1);
  } else if (rng.chance(mix.long_bursts)) {
    // Fit a long burst into its 4 KB block, narrowing it as far as its length needs
    beats = int(rng.range(17, 256));
    while ((int64_t{1} << size) * beats > 4096) size--;
    const int64_t span = (int64_t{1} << size) * beats;
    addr = (line & ~uint64_t{4095}) + (uint64_t(rng.range(0, 4096 - span)) & ~((uint64_t{1} << size) - 1));
  } else {
    beats = int(rng.range(1, 16));
    addr += uint64_t(rng.range(0, 63));
    const uint64_t aligned = addr & ~((uint64_t{1} << size) - 1);
    const int room = int((4096 - (aligned & 4095)) >> size);
    beats = std::min(beats, room);
  }

  TxnPtr t = write ? make_write(env.map(), rng, port, 0, addr, beats - 1, size, burst, Strobe::kFull)
                   : make_read(env.map(), port, 0, addr, beats - 1, size, burst);

  // Start a wrapping burst at a line edge when it would visit a line twice
  if (burst == kWrap && write) {
    for (const auto& [id, runs] : line_runs(*t))
      if (runs > 1) {
        t = make_write(env.map(), rng, port, 0, addr & ~uint64_t{63}, beats - 1, size, burst, Strobe::kFull);
        break;
      }
  }
  if (!write) return t;

  // Make some beats partial
  for (int n = 0; n < t->beat_count(); n++) {
    if (!rng.chance(mix.partial)) continue;
    const uint64_t lanes = t->beats[size_t(n)].lanes();
    uint64_t strobe = lanes & rng.next();
    if (strobe == lanes) strobe &= ~(uint64_t{1} << t->beats[size_t(n)].lane_lo);
    if (strobe == 0) strobe = uint64_t{1} << t->beats[size_t(n)].lane_hi;
    t->wstrb[size_t(n)] = strobe;
  }
  return t;
}

// Start line of a burst: a hot bank and row, or anywhere below the scrubber on a hot PC
uint64_t pick_start(Env& env, Rng& rng, const ProbeMix& mix) {
  const int pc = mix.pcs[size_t(rng.range(0, int64_t(mix.pcs.size()) - 1))];
  if (rng.chance(mix.hot)) {
    const int bank = mix.banks[size_t(rng.range(0, int64_t(mix.banks.size()) - 1))];
    const int row = mix.rows[size_t(rng.range(0, int64_t(mix.rows.size()) - 1))];
    return line_at(env, pc, bank, row, int(rng.range(0, 15)));
  }
  return line_at(env, pc, int(rng.range(0, kBanks - 1)), int(rng.range(0, kTrafficRows - 1)), int(rng.range(0, 15)));
}

// The interface chapter lists four cases in which the bound does not hold. Two are traffic that the probe
// must not send: reads of one line streaming in while a full write of it is queued, and partial writes that
// each queue behind an earlier write of their own line. A read therefore goes to a line whose last full write
// has not issued its WR only as the one open read of the line, with one beat on it, and a partial write goes
// only to a line whose writes have all issued. The probe uses no degraded region, so no check-column fill
// arises, and the credit pattern of the fourth case cannot be steered from the ports.
bool may_send(Env& env, ProbeState& state, const Txn& t) {
  std::unordered_map<uint64_t, uint64_t> strobes;
  std::unordered_map<uint64_t, int> beats;
  for (int n = 0; n < t.beat_count(); n++) {
    const uint64_t id = line_id(t.beats[size_t(n)]);
    beats[id]++;
    if (t.write) strobes[id] |= t.wstrb[size_t(n)];
  }
  for (const auto& [id, count] : beats) {
    auto it = state.lines.find(id);
    if (it == state.lines.end()) continue;
    const ProbeLine& line = it->second;
    const int64_t issued = env.pc(int(id >> 32)).writes_to(uint32_t(id));
    if (!t.write && issued < line.last_full && (line.reads > 0 || count > 1)) return false;
    if (t.write && issued < line.writes && strobes[id] != ~uint64_t{0}) return false;
  }
  for (const Beat& beat : t.beats)
    if (!beat.inside) return false;
  return true;
}

void note_sent(ProbeState& state, const Txn& t) {
  std::unordered_map<uint64_t, uint64_t> strobes;
  for (int n = 0; n < t.beat_count(); n++) {
    const uint64_t id = line_id(t.beats[size_t(n)]);
    if (t.write) strobes[id] |= t.wstrb[size_t(n)];
    else strobes[id] = 0;
  }
  for (const auto& [id, strobe] : strobes) {
    ProbeLine& line = state.lines[id];
    if (!t.write) {
      line.reads++;
      continue;
    }
    line.writes++;
    if (strobe == ~uint64_t{0}) line.last_full = line.writes;
  }
}

void note_done(ProbeState& state, const Txn& t) {
  if (t.write) return;
  std::unordered_map<uint64_t, bool> seen;
  for (const Beat& beat : t.beats) {
    if (seen[line_id(beat)]) continue;
    seen[line_id(beat)] = true;
    state.lines[line_id(beat)].reads--;
  }
}

void attach_probe(Env& env, const std::shared_ptr<ProbeState>& state) {
  for (int p = 0; p < kPorts; p++) {
    state->rngs[size_t(p)] = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, state](AxiMaster& m) {
      if (!state->running || state->pulse == Pulse::kQuiet || state->pulse == Pulse::kHold) return;
      const ProbeMix& mix = state->mix;
      Rng& rng = *state->rngs[size_t(m.port())];

      // Top up reads and writes to the phase's depth, or to the port's limits in a flood, skipping a draw that
      // meets a line in flight
      const bool flood = state->pulse == Pulse::kFlood;
      const int read_depth = flood ? kFloodReads : mix.read_depth[size_t(m.port())];
      const int write_depth = flood ? kFloodWrites : mix.write_depth[size_t(m.port())];
      for (int tries = 0; tries < kProbeTries; tries++) {
        const bool reads_short = m.reads_outstanding() + int(m.queued_reads()) < read_depth && mix.writes < 1.0;
        const bool writes_short = m.writes_outstanding() + int(m.queued_writes()) < write_depth && mix.writes > 0;
        if (!reads_short && !writes_short) return;
        const bool write = writes_short && (!reads_short || rng.chance(mix.writes));
        TxnPtr t = shape_burst(env, rng, mix, m.port(), write, pick_start(env, rng, mix));
        if (!may_send(env, *state, *t)) continue;
        t->id = int(rng.range(0, mix.ids - 1));
        note_sent(*state, *t);
        m.submit(t);
        state->open.push_back({t, state->phase});
      }
    };
  }
}

std::string burst_text(const Txn& t) {
  uint32_t pcs = 0;
  for (const Beat& beat : t.beats) pcs |= 1u << beat.pc;
  std::string pc_list;
  for (int pc = 0; pc < kPcs; pc++)
    if ((pcs >> pc) & 1) pc_list += (pc_list.empty() ? "" : ",") + std::to_string(pc);
  char text[256];
  std::snprintf(text, sizeof(text), "port %d id %d %s %s of %d beats of %d bytes at %09llx on PCs %s, handshake %lld, "
                "done %lld", t.port, t.id, t.write ? "write" : "read", kBurstNames[std::min(t.burst, 2)],
                t.beat_count(), 1 << std::min(t.size, 6), (unsigned long long)t.addr, pc_list.c_str(),
                (long long)t.addr_cycle, (long long)t.done_cycle);
  return text;
}

ProbeTerms terms_of(Env& env, const Txn& t) {
  ProbeTerms terms;
  terms.bound = t.bound;
  terms.elapsed = int64_t(std::llround(t.bound_use * double(t.bound)));
  const BoundCount& count =
      t.done_cycle - t.chapter_count.start == terms.elapsed ? t.chapter_count : t.manager_count;
  terms.start = count.start;
  terms.beats = kBoundPerBeat * t.beat_count();
  terms.all_beats = count.all_beats;
  terms.own_beats = count.own_beats;
  AxiMaster& manager = env.port(t.port);
  for (int pc = 0; pc < kPcs; pc++) {
    if (!((count.pcs >> pc) & 1)) continue;
    terms.updates += kBoundPerUpdate * (manager.requests_of(pc) - count.requests[size_t(pc)]);
    terms.maintenance += kBoundPerMaintenance * (manager.maint_of(pc) - count.maint[size_t(pc)]);
  }
  terms.applies = kBoundPerApply * (manager.applies_of() - count.applies);
  terms.held = terms.bound - kBoundBase - terms.beats -
               kBoundPerQueuedBeat * (terms.all_beats + kOtherLines * terms.own_beats) - terms.updates -
               terms.applies - terms.maintenance;
  return terms;
}

void print_worst(const char* what, const ProbeWorst& worst) {
  if (!worst.txn) {
    std::printf("%s: no burst completed\n", what);
    return;
  }
  const ProbeTerms& terms = worst.terms;
  std::printf("%s: worst elapsed/bound %.3f (%lld of %lld cycles from cycle %lld), %s, from phase %d\n", what,
              worst.ratio, (long long)terms.elapsed, (long long)terms.bound, (long long)terms.start,
              burst_text(*worst.txn).c_str(), worst.phase);
  std::printf("%s: bound terms: base %lld, beats %lld, outstanding beats %lld (%lld of every port, %lld of its own), "
              "update requests %lld, timing applies %lld, maintenance %lld, R held by other bursts and READY low "
              "%lld\n",
              what, (long long)kBoundBase, (long long)terms.beats,
              (long long)(kBoundPerQueuedBeat * (terms.all_beats + kOtherLines * terms.own_beats)),
              (long long)terms.all_beats, (long long)terms.own_beats, (long long)terms.updates,
              (long long)terms.applies, (long long)terms.maintenance, (long long)terms.held);
  std::fflush(stdout);
}

// Take the completed bursts off the open list and keep the worst elapsed/bound
void sweep_probe(Env& env, ProbeState& state) {
  size_t kept = 0;
  for (auto& entry : state.open) {
    const TxnPtr& t = entry.first;
    if (t->done_cycle == kNever) {
      state.open[kept++] = entry;
      continue;
    }
    note_done(state, *t);
    state.done++;
    state.phase_done++;
    if (t->bound_use < state.phase_worst.ratio && t->bound_use < state.worst.ratio && t->bound_use < 0.5) continue;
    const ProbeWorst seen{t, t->bound_use, terms_of(env, *t), entry.second};
    if (seen.ratio >= 0.5 && state.near_half++ < kNearHalfPrinted) print_worst("near half of the bound", seen);
    if (seen.ratio > state.phase_worst.ratio) state.phase_worst = seen;
    if (seen.ratio > state.worst.ratio) state.worst = seen;
  }
  state.open.resize(kept);
}

// Move a pulsed phase on, and send its probes once every port is idle or the wait runs out
void step_pulse(Env& env, ProbeState& state) {
  const ProbeMix& mix = state.mix;
  if (!state.running || state.pulse == Pulse::kOff) return;
  if (env.cycle() < state.pulse_until) {
    if (state.pulse != Pulse::kQuiet) return;
    for (int p = 0; p < kPorts; p++)
      if (!env.port(p).idle()) return;
  }
  if (state.pulse == Pulse::kHold) {
    state.pulse = Pulse::kFlood;
    state.pulse_until = env.cycle() + mix.flood_cycles;
    return;
  }
  if (state.pulse == Pulse::kFlood) {
    state.pulse = Pulse::kQuiet;
    state.pulse_until = env.cycle() + kQuietLimit;
    return;
  }

  // Send the probes from ports drawn at random
  Rng& rng = state.pulse_rng;
  for (int k = 0; k < mix.probes; k++) {
    const int port = int(rng.range(0, kPorts - 1));
    const bool write = rng.chance(mix.writes);
    for (int tries = 0; tries < kProbeTries; tries++) {
      TxnPtr t = shape_burst(env, rng, mix, port, write, pick_start(env, rng, mix));
      if (!may_send(env, state, *t)) continue;
      t->id = int(rng.range(0, mix.ids - 1));
      note_sent(state, *t);
      env.port(port).submit(t);
      state.open.push_back({t, state.phase});
      break;
    }
  }
  state.pulses++;
  state.pulse = Pulse::kHold;
  state.pulse_until = env.cycle() + rng.range(kHoldShortest, kHoldLongest);
}

}  // namespace

// Constrained-random stress toward the completion bound
TB_TEST(bound_random, kBothBuilds, 600000,
        "phases of random bursts of 1 to 256 beats over drawn hot PCs and banks, write, partial and narrow shares, "
        "ID counts and depths, with PHY-update storms, patrol scrub, temp_i up to 4x and backpressure; every burst "
        "meets the completion bound, and each phase prints its worst elapsed/bound") {
  env.set_fill(Fill::kCodeword);
  Rng& rng = env.rng();
  env.map_cfg.granule = int(rng.range(0, int64_t(LK_MAP_GRANULE_MAX)));
  std::printf("bound_random: MAP_CFG.GRANULE %d, %d phases\n", env.map_cfg.granule, kProbePhases);
  env.start();

  // Move every scrubber above the traffic rows
  for (int pc = 0; pc < kPcs; pc++) env.apb_write(LK_RAS_SCRUB_ADDR(pc), uint32_t(kScrubRow) << 10);

  auto state = std::make_shared<ProbeState>();
  std::array<uint32_t, kPcs> scrubs_before{};
  std::array<int64_t, kPcs> maintenance_before{};
  std::array<int, kPcs> acks_before{};
  state->pulse_rng.seed(rng.next());
  env.monitor = [&env, state] {
    sweep_probe(env, *state);
    step_pulse(env, *state);
  };
  attach_probe(env, state);

  // Give every run at least one storm and one pulsed phase
  const int storm_phase = int(rng.range(0, kProbePhases - 1));
  const int pulse_phase = int(rng.range(0, kProbePhases - 1));
  for (int phase = 0; phase < kProbePhases; phase++) {
    state->mix = draw_mix(rng, phase == storm_phase, phase == pulse_phase);
    state->phase = phase;
    state->phase_done = 0;
    state->phase_worst = ProbeWorst{};
    state->pulses = 0;
    state->pulse = state->mix.pulsed ? Pulse::kQuiet : Pulse::kOff;
    state->pulse_until = env.cycle() + kQuietLimit;
    print_mix(*state, env.cycle());
    for (int pc = 0; pc < kPcs; pc++) {
      scrubs_before[size_t(pc)] = env.apb_read(LK_RAS_SCRUB_COUNT(pc));
      maintenance_before[size_t(pc)] = env.port(0).maint_of(pc);
      acks_before[size_t(pc)] = env.pc(pc).checker().upd_acks();
    }
    apply_mix(env, state->mix);

    // Run the phase, reporting as it goes
    const int64_t end = env.cycle() + state->mix.cycles;
    while (env.cycle() < end) {
      env.run(std::min(kProbeReport, end - env.cycle()));
      std::printf("progress: cycle %lld: phase %d, %zu bursts open, %lld done\n", (long long)env.cycle(), phase,
                  state->open.size(), (long long)state->done);
      std::fflush(stdout);
    }

    // Print the phase's figures
    std::string per_pc;
    for (int pc = 0; pc < kPcs; pc++) {
      char text[128];
      std::snprintf(text, sizeof(text), "%sPC %d %d updates acknowledged, %u scrubs, %lld maintenance",
                    pc ? "; " : "", pc,
                    env.pc(pc).checker().upd_acks() - acks_before[size_t(pc)],
                    env.apb_read(LK_RAS_SCRUB_COUNT(pc)) - scrubs_before[size_t(pc)],
                    (long long)(env.port(0).maint_of(pc) - maintenance_before[size_t(pc)]));
      per_pc += text;
    }
    std::printf("phase %d: %lld bursts completed, %lld pulses, %s\n", phase, (long long)state->phase_done,
                (long long)state->pulses, per_pc.c_str());
    print_worst(("phase " + std::to_string(phase)).c_str(), state->phase_worst);
  }

  // Stop the load, the storms and the scrubber, then drain
  state->running = false;
  detach_all(env);
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).random_updates(0, 1, 1);
  env.temp = 0;
  for (int p = 0; p < kPorts; p++) {
    env.port(p).cfg.rready = 1.0;
    env.port(p).cfg.bready = 1.0;
  }
  env.apb_write(LK_RAS_SCRUB_INTERVAL, 0);
  progress(env, "load stopped, draining");
  env.drain(kProbeDrain);
  sweep_probe(env, *state);
  progress(env, "drained");
  for (const auto& entry : state->open)
    TB_FAIL("%s: not complete after the drain", burst_text(*entry.first).c_str());

  // Check that every host write reached the stack
  const int64_t landing_start = env.cycle();
  const bool landed = env.wait(
      [&] {
        for (const auto& [id, line] : state->lines)
          if (env.pc(int(id >> 32)).writes_to(uint32_t(id)) < line.writes) return false;
        return true;
      },
      kWritebackBound, "WR of every host write after the drain");
  if (landed)
    std::printf("bound_random: every host write reached the stack %lld cycles after the drain\n",
                (long long)(env.cycle() - landing_start));
  env.monitor = nullptr;

  std::printf("bound_random: %lld bursts completed, %lld of them at or above half of their bound\n",
              (long long)state->done, (long long)state->near_half);
  print_worst("bound_random", state->worst);
  check(state->done > 0, "no burst completed");
}

}  // namespace tb
