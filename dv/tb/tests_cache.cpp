// Check-column cache coherence tests
#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <memory>

#include "lk_hbmc_regs.h"
#include "ols_codec.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int kCarveK = 8;
constexpr int kProfile = 1;

int quarters_of(int slot_class) { return slot_class == 3 ? 4 : slot_class; }

// Mask with a number of inline rows drawn for one class
ols::Rows128 class_mask(Rng& rng, int slot_class) {
  const int lo[4] = {0, 1, 33, 65};
  const int hi[4] = {0, 32, 64, 95};
  const int count = int(rng.range(lo[slot_class], hi[slot_class]));
  ols::Rows128 mask = ols::profile0_mask();
  std::vector<int> rows;
  for (int r = ols::kBaseRows; r < ols::kRows; r++) rows.push_back(r);
  for (int k = 0; k < count; k++) {
    const int pick = int(rng.range(k, int64_t(rows.size()) - 1));
    std::swap(rows[k], rows[pick]);
    mask.set(rows[k], true);
  }
  return mask;
}

// Profiles and region entries written through the defect window, with the pools off
class Regions {
  struct Entry {
    int slot;
    int slot_class;
  };

 public:
  explicit Regions(Env& env) : env_(env) {
    env_.wait([this] { return (env_.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_BUSY_MASK) == 0; },
              4000, "ASSIGN_STATUS.BUSY to clear after reset");
  }

  void install(int profile, const ols::Rows128& mask) {
    for (uint32_t w = 0; w < 4; w++)
      env_.apb_write(LK_DEFECT_PROFILE_MASK(profile, w), uint32_t(mask.w[w / 2] >> (32 * (w % 2))));
    masks_[profile] = mask;
    std::printf("profile %d: %d inline rows, class %d\n", profile, ols::inline_count(mask), ols::slot_class(mask));
  }

  // Point a region of every PC at a profile and slot, and the stack models with it. Software polls BUSY only,
  // because the unit holds the next assignment until the PC has taken the invalidate of a slot left behind.
  void assign(int region, int profile, int slot) {
    const int slot_class = ols::slot_class(masks_[profile]);
    for (int pc = 0; pc < kPcs; pc++) {
      env_.apb_write(LK_DEFECT_ASSIGN_SLOT, uint32_t(slot));
      env_.apb_write(LK_DEFECT_ASSIGN, uint32_t(region) << LK_DEFECT_ASSIGN_REGION_SHIFT |
                                           uint32_t(pc) << LK_DEFECT_ASSIGN_PC_SHIFT |
                                           uint32_t(profile) << LK_DEFECT_ASSIGN_PROFILE_SHIFT);
      env_.wait([this] { return (env_.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_BUSY_MASK) == 0; },
                kWritebackBound, "ASSIGN_STATUS.BUSY to clear");
      auto old = entries_.find({pc, region});
      if (old != entries_.end() && old->second.slot_class > 0 &&
          (old->second.slot != slot || old->second.slot_class != slot_class))
        pending_.push_back({pc, old->second});
      entries_[{pc, region}] = Entry{slot, slot_class};
      env_.pc(pc).set_region(region, masks_[profile], slot);
    }
    std::printf("progress: cycle %lld: region %d on profile %d, slot %d, class %d\n", (long long)env_.cycle(), region,
                profile, slot, slot_class);
    invalidated(false);
  }

  // Drop the models' cached columns of the slots left behind once INVALIDATE is clear, waiting for it if asked
  void invalidated(bool wait) {
    if (pending_.empty()) return;
    const auto clear = [this] {
      return (env_.apb_read(LK_DEFECT_ASSIGN_STATUS) & LK_DEFECT_ASSIGN_STATUS_INVALIDATE_MASK) == 0;
    };
    if (wait) env_.wait(clear, kWritebackBound, "ASSIGN_STATUS.INVALIDATE to clear");
    if (!clear()) return;
    for (const auto& [pc, entry] : pending_) env_.pc(pc).invalidate_slot(entry.slot, entry.slot_class);
    std::printf("progress: cycle %lld: %zu invalidates of slots left behind taken\n", (long long)env_.cycle(),
                pending_.size());
    pending_.clear();
  }

  const ols::Rows128& mask(int profile) const { return masks_[profile]; }

 private:
  Env& env_;
  std::array<ols::Rows128, 8> masks_;
  std::map<std::pair<int, int>, Entry> entries_;
  std::vector<std::pair<int, Entry>> pending_;
};

// Lines of one row offset of a region, every bank of one bank-in-group and every column, on every PC
std::vector<uint64_t> region_rows(const Env& env, int region, const std::vector<int>& rows, int ba) {
  std::vector<uint64_t> lines;
  for (int pc = 0; pc < kPcs; pc++)
    for (int row : rows)
      for (int group = 0; group < 16; group++)
        for (int col = 0; col < 16; col++) lines.push_back(line_at(env, pc, 4 * group + ba, 16 * region + row, col));
  return lines;
}

// Same offsets in another region
std::vector<uint64_t> moved_lines(const Env& env, const std::vector<uint64_t>& lines, int region) {
  std::vector<uint64_t> out;
  for (uint64_t line : lines) {
    DramAddr d = dram_of(env, line);
    d.row = 16 * region + (d.row & 15);
    out.push_back(env.map().encode(d));
  }
  return out;
}

// Write every line whole and keep the data for the read-back
std::map<uint64_t, Line> write_all(Env& env, const std::vector<uint64_t>& lines) {
  std::printf("progress: cycle %lld: writing %zu lines whole\n", (long long)env.cycle(), lines.size());
  std::vector<TxnPtr> writes;
  for (size_t k = 0; k < lines.size(); k++) {
    TxnPtr t = write_line(env, int(k % kPorts), int(k % 4), lines[k], Strobe::kFull);
    t->expect_resp = {kOkay};
    writes.push_back(t);
  }
  run_traffic(env, 40 * int64_t(lines.size()) + 20000);
  std::map<uint64_t, Line> data;
  for (const TxnPtr& t : writes) data[t->addr] = t->wdata[0];
  return data;
}

// Read every line, expecting OKAY and the data of the map; the reference model checks the data as well
void read_all(Env& env, const std::map<uint64_t, Line>& data, const char* what) {
  std::printf("progress: cycle %lld: reading back %zu lines (%s)\n", (long long)env.cycle(), data.size(), what);
  std::vector<std::pair<TxnPtr, const Line*>> reads;
  int k = 0;
  for (const auto& [line, value] : data) {
    TxnPtr t = make_read(env.map(), k % kPorts, 100 + k % 4, line, 0, 6, kIncr);
    t->expect_resp = {kOkay};
    env.port(k % kPorts).submit(t);
    reads.push_back({t, &value});
    k++;
  }
  run_traffic(env, 40 * int64_t(data.size()) + 20000);
  int wrong = 0;
  for (const auto& [t, value] : reads) {
    if (t->rdata_seen.size() == 1 && t->resp_seen[0] == kOkay && t->rdata_seen[0] == *value) {
      Report::get().pass_check();
      continue;
    }
    if (wrong++ < 8)
      TB_FAIL("%s: line %09llx read %s with %s, expected OKAY with %s", what, (unsigned long long)t->addr,
              t->rdata_seen.empty() ? "nothing" : t->rdata_seen[0].hex().substr(0, 16).c_str(),
              t->resp_seen.empty() ? "no response" : t->resp_seen[0] == kOkay ? "OKAY" : "an error",
              value->hex().substr(0, 16).c_str());
  }
  std::printf("progress: %d of %zu lines read back wrong (%s)\n", wrong, reads.size(), what);
}

// Write every line whole with the data of the map
void write_back(Env& env, const std::map<uint64_t, Line>& data) {
  std::printf("progress: cycle %lld: writing %zu lines back\n", (long long)env.cycle(), data.size());
  int k = 0;
  for (const auto& [line, value] : data) {
    TxnPtr t = make_write(env.map(), env.rng(), k % kPorts, 100 + k % 4, line, 0, 6, kIncr, Strobe::kFull);
    t->wdata[0] = value;
    t->expect_resp = {kOkay};
    env.port(k % kPorts).submit(t);
    k++;
  }
  run_traffic(env, 40 * int64_t(data.size()) + 20000);
}

// Random single-beat reads and writes, partial ones included, over a set of lines
void attach_lines(Env& env, const std::vector<uint64_t>& lines, int64_t count, double write_fraction) {
  for (int p = 0; p < kPorts; p++) {
    auto left = std::make_shared<int64_t>(count);
    auto rng = std::make_shared<Rng>(env.rng().next() + uint64_t(p));
    env.port(p).generator = [&env, lines, left, rng, write_fraction](AxiMaster& m) {
      while (*left > 0 && m.queued() < 8) {
        const uint64_t line = lines[size_t(rng->range(0, int64_t(lines.size()) - 1))];
        const int id = int(rng->range(0, 7));
        if (rng->chance(write_fraction))
          m.submit(make_write(env.map(), *rng, m.port(), id, line, 0, 6, kIncr, Strobe::kMixed));
        else
          m.submit(make_read(env.map(), m.port(), id, line, 0, 6, kIncr));
        --*left;
      }
    };
  }
}

void slow_ports(Env& env) {
  for (int p = 0; p < kPorts; p++) {
    MasterCfg& c = env.port(p).cfg;
    c.rready = 0.5;
    c.bready = 0.5;
    c.wvalid = 0.8;
  }
}

int64_t outstanding(Env& env) {
  int64_t count = 0;
  for (int p = 0; p < kPorts; p++)
    count += env.port(p).reads_outstanding() + env.port(p).writes_outstanding() + int64_t(env.port(p).queued());
  return count;
}

void reg_write(Env& env, uint32_t addr, uint32_t data, const char* what) {
  bool error = false;
  env.apb_write(addr, data, &error);
  if (error) TB_FAIL("cycle %lld: write of 0x%08x to %s returned PSLVERR", (long long)env.cycle(), data, what);
}


// Wait until every PC has entered self-refresh
bool wait_self_refresh(Env& env, int64_t limit) {
  return env.wait(
      [&env] {
        for (int pc = 0; pc < kPcs; pc++)
          if (env.pc(pc).checker().power_state() != 2) return false;
        return true;
      },
      limit, "self-refresh entry of every PC");
}

}  // namespace

// Slot move with the pools off
TB_TEST(slot_move_pools_off, kReducedOnly, 3000000,
        "a degraded region moves to a new slot while its traffic still runs on the old one, and another region "
        "takes the old slot; every line of the new owner reads back as written, before and after the idle "
        "writeback") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Rng& rng = env.rng();
  Regions regions(env);
  const int slot_class = int(rng.range(1, 3));
  regions.install(kProfile, class_mask(rng, slot_class));
  const int old_slot = quarters_of(slot_class);
  const int new_slot = 2 * old_slot;
  const int first = int(rng.range(100, 300));
  const int second = first + 311;
  regions.assign(first, kProfile, old_slot);

  // Traffic on the first region, with backpressure so that requests queue
  const std::vector<uint64_t> lines = region_rows(env, first, {int(rng.range(0, 15))}, int(rng.range(0, 3)));
  write_all(env, lines);
  slow_ports(env);
  attach_lines(env, lines, 1000000, 0.6);
  env.run(3000 + rng.range(0, 1000));
  detach_all(env);
  for (int p = 0; p < kPorts; p++) env.port(p).drop_queued();

  // Move the region off its slot and give the slot to the second region while requests are in flight
  std::printf("progress: cycle %lld: moving region %d from slot %d to %d with %lld transactions in flight\n",
              (long long)env.cycle(), first, old_slot, new_slot, (long long)outstanding(env));
  check(outstanding(env) > 0, "no transaction of the first region was in flight at the slot move");
  // The first region's data is not kept across the move, so its lines are no longer predicted
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).set_migrating(first, true);
  for (uint64_t line : lines) env.ref().forget_line(line, env.cycle());
  regions.assign(first, kProfile, new_slot);
  regions.assign(second, kProfile, old_slot);

  // The new owner writes the same line offsets, so its slots share columns and positions with the old traffic
  const std::vector<uint64_t> owned = moved_lines(env, lines, second);
  const std::map<uint64_t, Line> data = write_all(env, owned);
  env.drain();
  read_all(env, data, "new owner of the old slot");
  regions.invalidated(true);
  env.wait_ccol_clean("idle writeback after the new owner's writes");
  read_all(env, data, "new owner after the idle writeback");
}

// Zero fill of a region that carried traffic
TB_TEST(zero_fill_after_traffic, kReducedOnly, 3000000,
        "a degraded region carries partial and full writes, its traffic stops, the boot flow zero fills it, and "
        "every line then reads zeros with OKAY, also after partial writes and the idle writeback") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Rng& rng = env.rng();
  Regions regions(env);
  const int slot_class = int(rng.range(1, 3));
  regions.install(kProfile, class_mask(rng, slot_class));
  const int region = int(rng.range(100, 600));
  regions.assign(region, kProfile, quarters_of(slot_class));

  const std::vector<uint64_t> lines = region_rows(env, region, {int(rng.range(0, 15))}, int(rng.range(0, 3)));
  write_all(env, lines);
  attach_lines(env, lines, 2000, 0.7);
  run_traffic(env, 200000);
  detach_all(env);
  env.drain();
  int64_t dirty = 0;
  for (int pc = 0; pc < kPcs; pc++) dirty += int64_t(env.pc(pc).dirty_ccols());
  std::printf("progress: cycle %lld: traffic stopped with %lld check columns dirty\n", (long long)env.cycle(),
              (long long)dirty);

  zero_fill(env, region);
  std::map<uint64_t, Line> zeros;
  for (uint64_t line : lines) zeros[line] = Line{};
  read_all(env, zeros, "zero-filled region");

  // Partial writes decode the zeros they merge into
  std::map<uint64_t, Line> merged = zeros;
  std::vector<TxnPtr> writes;
  for (size_t k = 0; k < lines.size(); k += 3) {
    TxnPtr t = write_line(env, int(k % kPorts), 5, lines[k], Strobe::kPartial);
    t->expect_resp = {kOkay};
    writes.push_back(t);
  }
  run_traffic(env, 40 * int64_t(writes.size()) + 20000);
  for (const TxnPtr& t : writes) {
    Line& value = merged[t->addr];
    for (int b = 0; b < kLineBytes; b++)
      if ((t->wstrb[0] >> b) & 1) value.set_byte(b, t->wdata[0].byte(b));
  }
  read_all(env, merged, "zero-filled region after partial writes");
  env.wait_ccol_clean("idle writeback after the zero fill");
  read_all(env, merged, "zero-filled region after the idle writeback");
}

// Idle writeback of dirty check columns
TB_TEST(idle_writeback, kReducedOnly, 3000000,
        "degraded lines are written and the ports go idle; every dirty check column is written back within "
        "CCOL_IDLE plus the writeback bound of the last request, and no PC enters self-refresh before its last "
        "check-column write") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Rng& rng = env.rng();
  Regions regions(env);
  const int slot_class = int(rng.range(1, 3));
  regions.install(kProfile, class_mask(rng, slot_class));
  const int region = int(rng.range(100, 600));
  regions.assign(region, kProfile, quarters_of(slot_class));
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).check_sre_clean = true;
  const std::vector<uint64_t> lines = region_rows(env, region, {int(rng.range(0, 15))}, int(rng.range(0, 3)));
  write_all(env, lines);

  // Self-refresh idle time below CCOL_IDLE in some rounds, so the PC must hold off its SRE for the writeback
  const int idle_times[3] = {LK_CSR_CCOL_IDLE_RESET, int(rng.range(16, 200)), int(rng.range(600, 3000))};
  int64_t longest = 0;
  for (int round = 0; round < 3; round++) {
    const int sr_idle = int(rng.range(64, 1024));
    reg_write(env, LK_CSR_CCOL_IDLE, uint32_t(idle_times[round]), "CCOL_IDLE");
    reg_write(env, LK_CSR_SR_IDLE, uint32_t(sr_idle), "SR_IDLE");
    std::printf("progress: cycle %lld: round %d, CCOL_IDLE %d, SR_IDLE %d\n", (long long)env.cycle(), round,
                idle_times[round], sr_idle);

    // Dirty the columns with partial and full writes, then go idle
    for (size_t k = 0; k < lines.size(); k++)
      if (rng.chance(0.5))
        write_line(env, int(k % kPorts), 6, lines[k], rng.chance(0.5) ? Strobe::kFull : Strobe::kPartial);
    run_traffic(env, 40 * int64_t(lines.size()) + 20000);
    std::array<int64_t, kPcs> last_data{};
    std::array<size_t, kPcs> dirty{};
    size_t total = 0;
    for (int pc = 0; pc < kPcs; pc++) {
      last_data[pc] = env.pc(pc).last_data_column();
      dirty[pc] = env.pc(pc).dirty_ccols();
      total += dirty[pc];
    }
    check(total > 0, "no check column was dirty when the ports went idle");
    env.wait_ccol_clean("idle writeback of every dirty check column");

    // Each PC's last writeback against its last request's column command
    for (int pc = 0; pc < kPcs; pc++) {
      const int64_t elapsed = env.pc(pc).last_ccol_write() - last_data[pc];
      const int64_t bound = env.ccol_writeback_bound();
      std::printf("progress: PC %d: %zu check columns dirty at idle, last writeback %lld cycles after the last "
                  "data column (bound %lld)\n",
                  pc, dirty[pc], (long long)elapsed, (long long)bound);
      if (dirty[pc] > 0 && elapsed > bound)
        TB_FAIL("PC %d: last check-column writeback %lld cycles after the last data column, bound %lld", pc,
                (long long)elapsed, (long long)bound);
      else Report::get().pass_check();
      if (dirty[pc] > 0) longest = std::max(longest, elapsed);
    }

    // Self-refresh follows the last check-column write
    if (wait_self_refresh(env, sr_idle + env.ccol_writeback_bound() + 20000))
      for (int pc = 0; pc < kPcs; pc++) {
        const int64_t sre = env.pc(pc).checker().last_sre_cycle();
        if (sre <= env.pc(pc).last_ccol_write())
          TB_FAIL("PC %d: SRE at cycle %lld, not after its last check-column write at %lld", pc, (long long)sre,
                  (long long)env.pc(pc).last_ccol_write());
        else Report::get().pass_check();
      }
  }
  std::printf("idle_writeback: longest time from the last data column to the last writeback %lld cycles\n",
              (long long)longest);

  // Reads wake every PC and return the data
  for (size_t k = 0; k < lines.size(); k++) {
    TxnPtr t = make_read(env.map(), int(k % kPorts), 7, lines[k], 0, 6, kIncr);
    t->expect_resp = {kOkay};
    env.port(int(k % kPorts)).submit(t);
  }
  run_traffic(env, 40 * int64_t(lines.size()) + 20000);
}

// Reset while every PC is in self-refresh
TB_TEST(reset_in_self_refresh, kReducedOnly, 3000000,
        "degraded lines of two classes are written, every PC enters self-refresh with no dirty check column and "
        "the controller is reset; every line reads back as written under profile 0, and after software installs "
        "the profiles, zero fills the regions and their slots and writes the lines back, under their profiles") {
  env.map_cfg.carve_k = kCarveK;
  env.start();
  Rng& rng = env.rng();
  std::unique_ptr<Regions> regions(new Regions(env));
  const int first_class = int(rng.range(1, 3));
  const int second_class = first_class % 3 + 1;
  const ols::Rows128 first_mask = class_mask(rng, first_class);
  const ols::Rows128 second_mask = class_mask(rng, second_class);
  const int first = int(rng.range(100, 300));
  const int second = first + 257;
  const int first_slot = 0;
  const int second_slot = quarters_of(first_class);
  auto install = [&](Regions& r) {
    r.install(1, first_mask);
    r.install(2, second_mask);
    r.assign(first, 1, first_slot);
    r.assign(second, 2, second_slot);
  };
  install(*regions);
  for (int pc = 0; pc < kPcs; pc++) env.pc(pc).check_sre_clean = true;

  std::vector<uint64_t> lines = region_rows(env, first, {int(rng.range(0, 15))}, int(rng.range(0, 3)));
  const std::vector<uint64_t> more = region_rows(env, second, {int(rng.range(0, 15))}, int(rng.range(0, 3)));
  lines.insert(lines.end(), more.begin(), more.end());
  std::map<uint64_t, Line> data = write_all(env, lines);

  // Partial writes on top, merged into the expected data
  std::vector<TxnPtr> writes;
  for (size_t k = 0; k < lines.size(); k += 2) {
    TxnPtr t = write_line(env, int(k % kPorts), 5, lines[k], Strobe::kPartial);
    t->expect_resp = {kOkay};
    writes.push_back(t);
  }
  run_traffic(env, 40 * int64_t(writes.size()) + 20000);
  for (const TxnPtr& t : writes)
    for (int b = 0; b < kLineBytes; b++)
      if ((t->wstrb[0] >> b) & 1) data[t->addr].set_byte(b, t->wdata[0].byte(b));

  const int sr_idle = int(rng.range(64, 512));
  reg_write(env, LK_CSR_SR_IDLE, uint32_t(sr_idle), "SR_IDLE");
  progress(env, "waiting for self-refresh");
  if (!wait_self_refresh(env, sr_idle + env.ccol_writeback_bound() + 20000)) return;
  for (int pc = 0; pc < kPcs; pc++)
    check(env.pc(pc).dirty_ccols() == 0, "a PC entered self-refresh with a dirty check column");
  env.run(rng.range(0, 400));

  progress(env, "reset in self-refresh");
  env.apply_reset(8);
  env.wait([&env] { return !env.logic_in_reset(); }, 16, "reset release");
  env.wait([&env] { return env.init_done(); }, 4000, "init sequence of every PC");
  env.apply_map(env.map_cfg);

  // Read the lines under profile 0, which the reset gives every region
  // The stack model keeps its contents through the init sequence, as a PHY that leaves self-refresh does.
  for (int pc = 0; pc < kPcs; pc++) {
    env.pc(pc).set_region(first, ols::profile0_mask(), 0);
    env.pc(pc).set_region(second, ols::profile0_mask(), 0);
  }
  read_all(env, data, "lines under profile 0 after the reset in self-refresh");

  // Install the profiles again, zero fill, then write the data back
  // The check columns lost nothing, but a degraded profile is given again only after a zero fill.
  regions.reset(new Regions(env));
  install(*regions);
  zero_fill(env, first);
  zero_fill(env, second);
  write_back(env, data);
  read_all(env, data, "lines written back after the zero fill");
  env.wait_ccol_clean("idle writeback after the lines were written back");
  read_all(env, data, "lines after the idle writeback");
}

}  // namespace tb
