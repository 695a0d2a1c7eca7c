// HBM stack and PHY model of one pseudo-channel
#include "stack.h"

#include <cmath>

#include "fcov.h"
#include "ols_codec.h"

namespace tb {

namespace {

struct BaseRows {
  uint64_t h[32][4];
  BaseRows() {
    for (int r = 0; r < 32; r++)
      for (int k = 0; k < 4; k++) h[r][k] = ols::h_row(r).w[k];
  }
};

const BaseRows& base_rows() {
  static const BaseRows rows;
  return rows;
}

uint32_t word_checks(const uint64_t* limbs) {
  const BaseRows& rows = base_rows();
  uint32_t checks = 0;
  for (int r = 0; r < 32; r++) {
    const uint64_t x = (limbs[0] & rows.h[r][0]) ^ (limbs[1] & rows.h[r][1]) ^ (limbs[2] & rows.h[r][2]) ^
                       (limbs[3] & rows.h[r][3]);
    checks |= uint32_t(__builtin_parityll(x)) << r;
  }
  return checks;
}

ols::Stored to_stored(const Column& column) {
  ols::Stored stored;
  for (int k = 0; k < 8; k++) stored.data.w[k] = column.data.w[k];
  stored.sideband.w[0] = column.sb;
  return stored;
}

// First payload bit of one word of slot position p of a check column
int slot_base(int slot_class, int position, int word) {
  if (slot_class == 1) return 64 * position + 32 * word;
  if (slot_class == 2) return 128 * position + 64 * word;
  return 96 * word;
}

bool poisoned_word(const Column& column, int word) {
  return uint32_t((sideband_of(column.data) ^ column.sb) >> (32 * word)) == 0xffffffffu;
}

int poisson(Rng& rng, double mean) {
  const double limit = std::exp(-mean);
  double product = rng.unit();
  int n = 0;
  while (product > limit) {
    n++;
    product *= rng.unit();
  }
  return n;
}

}  // namespace

uint64_t sideband_of(const Line& data) {
  return uint64_t(word_checks(&data.w[0])) | (uint64_t(word_checks(&data.w[4])) << 32);
}

StackModel::StackModel(int pc, uint64_t seed) : pc_(pc), rng_(seed * 131 + pc), checker_(pc) {}

void StackModel::set_fill(Fill fill, uint64_t seed) {
  fill_ = fill;
  fill_seed_ = seed;
}

void StackModel::add_stuck(uint32_t key, int bit, bool value) {
  directed_stuck_[key].push_back(Defect{uint16_t(bit), value ? kStuck1 : kStuck0});
}

void StackModel::add_transient(uint32_t key, const std::vector<int>& bits, int reads) {
  transients_[key] = Transient{bits, reads};
}

void StackModel::request_update(int64_t at_cycle, int hold) {
  upd_at_ = at_cycle;
  upd_hold_ = hold;
}

void StackModel::random_updates(int64_t mean_gap, int hold_lo, int hold_hi) {
  random_gap_ = mean_gap;
  random_hold_lo_ = hold_lo;
  random_hold_hi_ = hold_hi;
}

Column StackModel::fill_value(uint32_t key) const {
  Column column;
  const uint64_t base = mix64(fill_seed_ ^ (uint64_t(pc_) << 40) ^ key);
  for (int k = 0; k < 8; k++) column.data.w[k] = mix64(base + k);
  column.sb = fill_known(key) ? sideband_of(column.data) : mix64(base + 8);
  return column;
}

bool StackModel::fill_known(uint32_t key) const {
  return fill_ == Fill::kCodeword && !in_carve_out(key) && region_of(key) == nullptr;
}

void StackModel::set_region(int region, const ols::Rows128& mask, int slot) {
  if (mask == ols::profile0_mask()) {
    regions_.erase(region);
    return;
  }
  RegionProfile& r = regions_[region];
  r.mask = mask;
  r.slot_class = ols::slot_class(mask);
  r.slot = slot;
}

void StackModel::set_migrating(int region, bool migrating) {
  if (migrating) {
    migrating_.insert(region);
    return;
  }
  migrating_.erase(region);

  // Forget the region's slots, so they are learned again from the next fill or write
  for (auto it = slots_.begin(); it != slots_.end();) {
    if (int((it->first >> 8) & 0x3ff) == region) it = slots_.erase(it);
    else ++it;
  }
}

const RegionProfile* StackModel::region_of(uint32_t key) const {
  if (regions_.empty()) return nullptr;
  auto it = regions_.find(int((key >> 8) & 0x3ff));
  return it == regions_.end() ? nullptr : &it->second;
}

uint32_t StackModel::ccol_of(uint32_t key, int* position) const {
  const RegionProfile* region = region_of(key);
  if (!region || region->slot_class == 0) return 0;
  const DramAddr a = DramAddr::from_key(pc_, key);
  const int low = a.row & 15;
  DramAddr c = a;
  c.bank = a.bank ^ 4;
  c.row = 16 * (1024 - carve_k_) + 4 * region->slot;
  int p = 0;
  if (region->slot_class == 1) {
    c.row += low >> 2;
    c.col = (a.col & 12) | (low & 3);
    p = a.col & 3;
  } else if (region->slot_class == 2) {
    c.row += low >> 1;
    c.col = (a.col & 14) | (low & 1);
    p = a.col & 1;
  } else {
    c.row += low;
  }
  if (position) *position = p;
  return c.key();
}

std::vector<uint32_t> StackModel::ccol_lines(uint32_t ccol) const {
  std::vector<uint32_t> lines;
  const DramAddr c = DramAddr::from_key(pc_, ccol);
  for (const auto& [region, r] : regions_) {
    if (r.slot_class == 0) continue;
    const int first = 16 * (1024 - carve_k_) + 4 * r.slot;
    const int rows = r.slot_class == 3 ? 16 : 4 * r.slot_class;
    if (c.row < first || c.row >= first + rows) continue;
    const int q = c.row - first;
    DramAddr a = c;
    a.bank = c.bank ^ 4;
    const int positions = r.slot_class == 1 ? 4 : r.slot_class == 2 ? 2 : 1;
    for (int p = 0; p < positions; p++) {
      int low = q;
      if (r.slot_class == 1) {
        low = q << 2 | (c.col & 3);
        a.col = (c.col & 12) | p;
      } else if (r.slot_class == 2) {
        low = q << 1 | (c.col & 1);
        a.col = (c.col & 14) | p;
      }
      a.row = 16 * region + low;
      lines.push_back(a.key());
    }
    break;
  }
  return lines;
}

Column StackModel::peek(uint32_t key) const {
  auto it = mem_.find(key);
  return it == mem_.end() ? fill_value(key) : it->second;
}

bool StackModel::poisoned(uint32_t key) const {
  const Column column = peek(key);
  const uint64_t expected = sideband_of(column.data);
  return uint32_t(expected ^ column.sb) == 0xffffffffu || uint32_t((expected ^ column.sb) >> 32) == 0xffffffffu;
}

const std::deque<ReadRecord>* StackModel::read_log(uint32_t key) const {
  auto it = read_log_.find(key);
  return it == read_log_.end() ? nullptr : &it->second;
}

const std::vector<Defect>& StackModel::defects(uint32_t key) {
  auto it = defect_cache_.find(key);
  if (it != defect_cache_.end()) return it->second;
  std::vector<Defect> list;
  if (defects_.ber > 0) {
    Rng draw(defects_.seed ^ (uint64_t(pc_) << 48) ^ (uint64_t(key) << 8));
    const int count = poisson(draw, defects_.ber * kColumnBits);
    for (int n = 0; n < count; n++) {
      const uint64_t kind = draw.range(0, 99);
      list.push_back(Defect{uint16_t(draw.range(0, kColumnBits - 1)),
                            kind < 35 ? kStuck0 : kind < 70 ? kStuck1 : kWeak});
    }
  }
  return defect_cache_.emplace(key, std::move(list)).first->second;
}

void StackModel::apply_writes(int64_t cycle) {
  while (!writes_.empty() && writes_.front().cycle <= cycle) {
    mem_[writes_.front().key] = writes_.front().column;
    writes_.pop_front();
  }
}

void StackModel::drive(int64_t cycle, PhyDrive& out) {
  apply_writes(cycle);
  out.rvalid = false;
  out.init_done = init_done_;
  out.upd_req = upd_state_ != kUpdIdle;
  if (in_reset_) {
    returns_.clear();
    out.init_done = false;
    out.upd_req = false;
    return;
  }

  // Read data RL cycles after its RD
  if (!returns_.empty() && returns_.front().cycle == cycle) {
    out.rvalid = true;
    out.rdata = returns_.front().column.data;
    out.rsb = returns_.front().column.sb;
    returns_.pop_front();
  }

  // Init handshake
  if (!init_done_ && init_done_at_ != kNever && cycle >= init_done_at_) init_done_ = true;
  out.init_done = init_done_;

  // PHY update: raise, then drop after the hold that follows the acknowledge
  if (upd_state_ == kUpdIdle && upd_at_ == kNever && random_gap_ > 0 && init_done_)
    request_update(cycle + rng_.range(1, 2 * random_gap_), int(rng_.range(random_hold_lo_, random_hold_hi_)));
  if (upd_state_ == kUpdIdle && upd_at_ != kNever && cycle >= upd_at_) {
    upd_state_ = kUpdReq;
    upd_at_ = kNever;
  }
  if (upd_state_ == kUpdAcked && cycle >= upd_drop_at_) upd_state_ = kUpdIdle;
  out.upd_req = upd_state_ != kUpdIdle;
}

void StackModel::observe(int64_t cycle, const PhyObs& obs, int temp) {
  PhyCycle in;
  in.row.cycle = cycle;
  in.row.code = obs.row_cmd;
  in.row.bank = obs.row_bank;
  in.row.addr = obs.row_addr;
  in.col.cycle = cycle;
  in.col.column = true;
  in.col.code = obs.col_cmd;
  in.col.bank = obs.col_bank;
  in.col.addr = obs.col_addr;
  in.init_req = obs.init_req;
  in.init_done = init_done_;
  in.upd_req = upd_state_ != kUpdIdle;
  in.upd_ack = obs.upd_ack;
  in.temp = temp;
  in.reads_in_flight = !returns_.empty();

  if (in_reset_) {
    checker_.check_reset_cycle(cycle, in);
    return;
  }
  checker_.step(cycle, in);
  if (check_sre_clean && obs.row_cmd == kSre && !dirty_.empty()) {
    const DramAddr c = DramAddr::from_key(pc_, dirty_.begin()->first);
    TB_FAIL("PC %d cycle %lld: SRE with %zu check columns dirty in the cache (bank %d row %d column %d among them)",
            pc_, (long long)cycle, dirty_.size(), c.bank, c.row, c.col);
  }

  if (obs.init_req && init_done_at_ == kNever) init_done_at_ = cycle + rng_.range(init_delay_lo_, init_delay_hi_);
  if (upd_state_ == kUpdReq && obs.upd_ack) {
    upd_state_ = kUpdAcked;
    upd_ack_cycle_ = cycle;
    upd_drop_at_ = cycle + upd_hold_;
  }

  if (obs.col_cmd >= kRd && obs.col_cmd <= kWra) {
    DramAddr a;
    a.pc = pc_;
    a.bank = obs.col_bank & 63;
    a.row = checker_.bank_row(a.bank);
    a.col = obs.col_addr & 15;
    const bool write = obs.col_cmd >= kWr;

    // Count a turn of the data bus by the kind of its first column
    if (last_dir_ >= 0 && int(write) != last_dir_) {
      const bool ccol = !raw_ && in_carve_out(a.key());
      Fcov::get().turn(write, ccol ? (write ? "ccol_writeback" : "ccol_fill") : "data");
    }
    last_dir_ = int(write);
    if (!in_carve_out(a.key())) last_data_column_ = cycle;
    if (!write) column_read(cycle, a.key());
    else column_write(cycle, a.key(), obs);
  }
}

// Count the corrected and flagged words of one decode
static void count_words(ReadRecord& record, const ols::Result& result) {
  for (const ols::WordStatus& status : result.status) {
    record.corrected_words += status.ce;
    record.flagged_words += status.ue;
  }
}

void StackModel::column_read(int64_t cycle, uint32_t key) {
  const Column stored = peek(key);
  Column column = stored;

  // Defects from the map, directed stuck bits, then one-shot transients
  auto history = read_log_.find(key);
  const bool first_read = history == read_log_.end() || history->second.empty() ||
                          history->second.back().cycle < last_write_cycle(key);
  auto apply = [&](const Defect& d) {
    const bool current = d.bit < 512 ? column.data.bit(d.bit) : ((column.sb >> (d.bit - 512)) & 1);
    bool flip = false;
    if (d.kind == kStuck0) flip = current;
    else if (d.kind == kStuck1) flip = !current;
    else if (d.kind == kWeak) flip = rng_.chance(0.5);
    else flip = first_read && current != (d.kind == kLeak1);
    if (!flip) return;
    if (d.bit < 512) column.data.flip(d.bit);
    else column.sb ^= uint64_t{1} << (d.bit - 512);
  };
  for (const Defect& d : defects(key)) apply(d);
  auto directed = directed_stuck_.find(key);
  if (directed != directed_stuck_.end())
    for (const Defect& d : directed->second) apply(d);
  auto transient = transients_.find(key);
  if (transient != transients_.end()) {
    for (int bit : transient->second.bits) {
      if (bit < 512) column.data.flip(bit);
      else column.sb ^= uint64_t{1} << (bit - 512);
    }
    if (--transient->second.reads == 0) transients_.erase(transient);
  }

  ReadRecord record;
  record.cycle = cycle;
  record.corrupted = !(column == stored);
  record.decoded = column.data;
  if (raw_) {
    reads_++;
    read_log_[key].push_back(record);
    if (read_log_[key].size() > 16) read_log_[key].pop_front();
    returns_.push_back(PendingRead{cycle + kPhyRl, column});
    if (on_data_read) on_data_read(pc_, key, 0, -1);
    return;
  }
  const bool clean_stored = stored.sb == sideband_of(stored.data);
  const RegionProfile* region = in_carve_out(key) ? nullptr : region_of(key);
  if (in_carve_out(key)) {
    const ols::Result result = ols::decode_ccol(to_stored(column));
    record.ue = result.status[0].ue;
    ccol_read(cycle, key, result);
  } else if (region && migrating(key)) {
    degraded_reads_++;
    record.unknown = region->slot_class > 0;
  } else if (region) {
    degraded_reads_++;

    // Check the fill spacing of the line's check column
    const uint32_t ccol = ccol_of(key);
    cover_ccol_use(ccol, region->slot_class, false);
    auto fill = ccol_last_read_.find(ccol);
    if (region->slot_class > 0 && fill != ccol_last_read_.end() && cycle - fill->second < 3) {
      const DramAddr a = DramAddr::from_key(pc_, key);
      TB_FAIL("PC %d cycle %lld: RD of bank %d row %d column %d issued %lld cycles after the RD of its check column, "
              "fewer than 3",
              pc_, (long long)cycle, a.bank, a.row, a.col, (long long)(cycle - fill->second));
    }

    // Count a read that meets its column between a failed fill and the repeat
    auto streak = ccol_ue_streak_.find(ccol);
    if (region->slot_class > 0 && streak != ccol_ue_streak_.end() && streak->second == 1)
      Fcov::get().ccol("held_read");

    // Decode with the slot that the cache holds for the line
    auto state = slots_.find(key);
    const bool inline_rows = region->slot_class > 0;
    if (inline_rows && (state == slots_.end() || !state->second.known)) {
      record.unknown = true;
    } else if (inline_rows && state->second.poisoned) {
      record.ue = true;
      record.slot_poisoned = true;
    } else {
      ols::Stored read = to_stored(column);
      if (inline_rows) read.slot = state->second.bits;
      const ols::Result result = ols::decode_line(read, region->mask);
      record.ue = result.status[0].ue || result.status[1].ue;
      count_words(record, result);
      for (int k = 0; k < 8; k++) record.decoded.w[k] = result.data.w[k];
      if (!record.ue)
        for (int k = 0; k < 8; k++) record.miscorrected |= result.data.w[k] != stored.data.w[k];
    }
  } else if (record.corrupted || !clean_stored) {
    const ols::Result result = ols::decode_line(to_stored(column), ols::profile0_mask());
    record.ue = result.status[0].ue || result.status[1].ue;
    count_words(record, result);
    for (int k = 0; k < 8; k++) record.decoded.w[k] = result.data.w[k];
    if (!record.ue && clean_stored)
      for (int k = 0; k < 8; k++) record.miscorrected |= result.data.w[k] != stored.data.w[k];
  }
  if (on_data_read && in_carve_out(key) && ccol_lines(key).empty()) on_data_read(pc_, key, 0, -1);
  if (on_data_read && !in_carve_out(key)) {
    int outcome = -1;
    if (record.slot_poisoned || (!record.unknown && poisoned(key))) outcome = int(Outcome::kPoisoned);
    else if (record.ue) outcome = int(Outcome::kUncorrectable);
    else if (record.unknown) outcome = -1;
    else if (record.corrected_words > 0) outcome = int(Outcome::kCorrected);
    else outcome = int(Outcome::kClean);
    on_data_read(pc_, key, region ? region->slot_class : 0, outcome);
  }
  if (record.miscorrected) {
    miscorrected_reads_++;
    if (on_miscorrect) on_miscorrect(pc_, key, cycle);
  }
  reads_++;
  corrupted_reads_ += record.corrupted;
  ue_reads_ += record.ue;
  // A poisoned slot alone justifies a poisoned merge, repeated read or not
  if (record.ue || record.unknown) ue_since_write_[key] += record.slot_poisoned ? 2 : 1;
  auto& log = read_log_[key];
  log.push_back(record);
  if (log.size() > 16) log.pop_front();
  returns_.push_back(PendingRead{cycle + kPhyRl, column});
}

void StackModel::column_write(int64_t cycle, uint32_t key, const PhyObs& obs) {
  Column column;
  if (obs.wdata) column.data = *obs.wdata;
  column.sb = obs.wsb;
  if (raw_) {
    ue_since_write_[key] = 0;
    write_count_[key]++;
    last_write_[key] = cycle;
    writes_.push_back(PendingWrite{cycle + kPhyWl, key, column});
    if (on_write) on_write(pc_, key, cycle, false);
    return;
  }

  bool poisoned = false;
  if (!in_carve_out(key)) {
    const uint64_t expected = sideband_of(column.data);
    for (int word = 0; word < 2; word++) {
      const uint32_t diff = uint32_t((expected ^ column.sb) >> (32 * word));
      if (diff == 0) continue;
      if (diff == 0xffffffffu) {
        poisoned = true;
        continue;
      }
      const DramAddr a = DramAddr::from_key(pc_, key);
      TB_FAIL("PC %d cycle %lld: stored check bits of word %d in bank %d row %d column %d are neither the profile-0 "
              "code of the data nor its poisoned form (sideband %08x, expected %08x)",
              pc_, (long long)cycle, word, a.bank, a.row, a.col, unsigned(column.sb >> (32 * word)),
              unsigned(expected >> (32 * word)));
    }
    if (poisoned && ue_since_write_[key] < 2) {
      const DramAddr a = DramAddr::from_key(pc_, key);
      TB_FAIL("PC %d cycle %lld: poisoned WR to bank %d row %d column %d without two uncorrectable reads of the line "
              "before it (saw %d)",
              pc_, (long long)cycle, a.bank, a.row, a.col, ue_since_write_[key]);
    }
  }
  if (in_carve_out(key)) ccol_write(cycle, key, column);
  else if (migrating(key)) slots_.erase(key);
  else if (const RegionProfile* region = region_of(key)) degraded_write(cycle, key, *region, column);
  ue_since_write_[key] = 0;
  write_count_[key]++;
  last_write_[key] = cycle;
  writes_.push_back(PendingWrite{cycle + kPhyWl, key, column});
  if (poisoned) {
    const RegionProfile* region = in_carve_out(key) ? nullptr : region_of(key);
    Fcov::get().ecc_poisoned_write(region ? region->slot_class : 0);
  }
  if (on_write) on_write(pc_, key, cycle, poisoned);
}

void StackModel::ccol_read(int64_t cycle, uint32_t key, const ols::Result& result) {
  ccol_reads_++;
  ccol_last_read_[key] = cycle;
  fresh_fills_.insert(key);
  {
    const std::vector<uint32_t> covered = ccol_lines(key);
    const RegionProfile* owner = covered.empty() ? nullptr : region_of(covered[0]);
    if (owner && owner->slot_class > 0) Fcov::get().ccol(cover_name(owner->slot_class, "fill").c_str());
  }

  // A fill whose first read fails is repeated, and the lines keep their state until it lands
  int& streak = ccol_ue_streak_[key];
  bool failed = false;
  if (result.status[0].ue) {
    if (streak == 0) Fcov::get().ccol("fill_repeated");
    if (++streak < 2) return;
    failed = true;
    streak = 0;
    ccol_failed_fills_++;
  } else {
    streak = 0;
  }

  const std::vector<uint32_t> lines = ccol_lines(key);
  if (lines.empty() || migrating(lines[0])) return;
  const RegionProfile* region = region_of(lines[0]);
  const ols::Word256 payload = result.data.slice<ols::kWordBits>(0);
  int votes = int(payload.get(192)) + int(payload.get(216)) + int(payload.get(240));
  const int width = ols::slot_class_bits(region->slot_class);
  for (size_t p = 0; p < lines.size(); p++) {
    SlotState& state = slots_[lines[p]];

    // A clean fill returns what the line last wrote, as its writeback stored it
    int lost_word = -1, lost_bit = -1;
    for (int w = 0; w < ols::kWords && state.known && !failed && lost_word < 0; w++) {
      const int base = slot_base(region->slot_class, int(p), w);
      for (int k = 0; k < width && lost_word < 0; k++)
        if (payload.get(base + k) != (state.bits[w].get(k) ^ state.poisoned)) {
          lost_word = w;
          lost_bit = k;
        }
    }
    if (lost_word >= 0) {
      const DramAddr a = DramAddr::from_key(pc_, key);
      const DramAddr line = DramAddr::from_key(pc_, lines[p]);
      TB_FAIL("PC %d cycle %lld: fill of check column bank %d row %d column %d returns a slot for bank %d row %d "
              "column %d (position %zu) other than the one the line last wrote, so a slot write or a writeback "
              "was lost (first differing bit: word %d slot bit %d of %d, %d rows, read %d)",
              pc_, (long long)cycle, a.bank, a.row, a.col, line.bank, line.row, line.col, p, lost_word, lost_bit, width,
              ols::inline_count(region->mask),
              int(payload.get(slot_base(region->slot_class, int(p), lost_word) + lost_bit)));
    }
    // Keep a flagged class-3 slot inverted, so that the checks, which invert a poisoned slot, expect the column
    // as this fill read it. No writeback can store it again before a slot write replaces it.
    const bool flagged = !failed && region->slot_class == 3 && votes >= 2;
    state.known = true;
    state.poisoned = failed || flagged;
    for (int w = 0; w < ols::kWords; w++) {
      state.bits[w] = ols::Slot96{};
      const int base = slot_base(region->slot_class, int(p), w);
      for (int k = 0; k < 32 * region->slot_class; k++) state.bits[w].set(k, payload.get(base + k) != flagged);
    }
  }
}

void StackModel::ccol_write(int64_t cycle, uint32_t key, const Column& column) {
  ccol_writes_++;
  last_ccol_write_ = cycle;
  auto dirty = dirty_.find(key);
  if (dirty != dirty_.end() && dirty->second < cycle) dirty_.erase(dirty);
  const DramAddr a = DramAddr::from_key(pc_, key);
  {
    const std::vector<uint32_t> covered = ccol_lines(key);
    const RegionProfile* owner = covered.empty() ? nullptr : region_of(covered[0]);
    if (owner && owner->slot_class > 0) Fcov::get().ccol(cover_name(owner->slot_class, "writeback").c_str());
  }
  const ols::Stored stored = to_stored(column);
  const ols::Word256 payload = stored.data.slice<ols::kWordBits>(0);
  const ols::Stored expected = ols::encode_ccol(payload, false);
  if (!(expected.data == stored.data && expected.sideband == stored.sideband)) {
    TB_FAIL("PC %d cycle %lld: WR to check column bank %d row %d column %d does not hold the check-column code of its "
            "payload with good check bits",
            pc_, (long long)cycle, a.bank, a.row, a.col);
    return;
  }

  // Check every bit of each known slot word, inverted where the slot is poisoned
  // A slot write stores zeros from the row count up to the class width, so a poisoned slot is written back with
  // ones there. A filled slot keeps those bits as the fill read them.
  const std::vector<uint32_t> lines = ccol_lines(key);
  if (lines.empty() || migrating(lines[0])) return;
  const RegionProfile* region = region_of(lines[0]);
  const int width = ols::slot_class_bits(region->slot_class);
  for (size_t p = 0; p < lines.size(); p++) {
    auto holds = [&](const SlotState& state) {
      for (int w = 0; w < ols::kWords; w++) {
        const int base = slot_base(region->slot_class, int(p), w);
        for (int k = 0; k < width; k++)
          if (payload.get(base + k) != (state.bits[w].get(k) ^ state.poisoned)) return false;
      }
      if (region->slot_class == 3)
        for (int k = 192; k < 256; k++)
          if (payload.get(k) != ((k == 192 || k == 216 || k == 240) && state.poisoned)) return false;
      return true;
    };
    auto now = slots_.find(lines[p]);
    if (now == slots_.end() || !now->second.known) continue;
    if (holds(now->second)) continue;
    bool earlier = false;
    auto before = slots_before_.find(lines[p]);
    if (before != slots_before_.end())
      for (const auto& [replaced, state] : before->second)
        earlier |= cycle - replaced <= kPhyRl + 8 && state.known && holds(state);
    if (earlier) continue;
    const DramAddr line = DramAddr::from_key(pc_, lines[p]);
    int word = -1, bit = -1;
    for (int w = 0; w < ols::kWords && word < 0; w++)
      for (int k = 0; k < width && word < 0; k++)
        if (payload.get(slot_base(region->slot_class, int(p), w) + k) !=
            (now->second.bits[w].get(k) ^ now->second.poisoned)) {
          word = w;
          bit = k;
        }
    TB_FAIL("PC %d cycle %lld: writeback of check column bank %d row %d column %d stores a slot for bank %d row %d "
            "column %d (position %zu) that is not the one the line last wrote or filled%s (first differing bit: word "
            "%d slot bit %d of %d, %d rows, stored %d)",
            pc_, (long long)cycle, a.bank, a.row, a.col, line.bank, line.row, line.col, p,
            now->second.poisoned ? ", inverted for its poison" : "", word, bit, width, ols::inline_count(region->mask),
            word < 0 ? -1 : int(payload.get(slot_base(region->slot_class, int(p), word) + bit)));
  }
}

void StackModel::degraded_write(int64_t cycle, uint32_t key, const RegionProfile& region, const Column& column) {
  const uint32_t ccol = ccol_of(key);
  cover_ccol_use(ccol, region.slot_class, true);
  auto fill = ccol_last_read_.find(ccol);
  if (region.slot_class > 0 && fill != ccol_last_read_.end() && cycle - fill->second < kPhyRl + 4) {
    const DramAddr a = DramAddr::from_key(pc_, key);
    TB_FAIL("PC %d cycle %lld: WR of bank %d row %d column %d issued %lld cycles after the RD of its check column, "
            "before the fill can have landed",
            pc_, (long long)cycle, a.bank, a.row, a.col, (long long)(cycle - fill->second));
  }

  // The encoder writes the slot with the data, inverted in a poisoned word
  const std::array<bool, ols::kWords> poison = {poisoned_word(column, 0), poisoned_word(column, 1)};
  ols::Stored encoded = ols::encode_line(to_stored(column).data, region.mask, poison);

  // Clear the slot bits above the row count
  const int rows = ols::inline_count(region.mask);
  for (int w = 0; w < ols::kWords; w++)
    for (int k = rows; k < ols::kInlineBits; k++) encoded.slot[w].set(k, false);
  if (region.slot_class > 0) dirty_[ccol] = cycle + kCmdDelay + checker_.params().rl;
  SlotState& state = slots_[key];
  auto& before = slots_before_[key];
  before.push_back({cycle, state});
  if (before.size() > 4) before.pop_front();
  state.known = true;
  state.poisoned = poison[0] || poison[1];
  state.bits = encoded.slot;
}

void StackModel::forget_slots(int region) {
  for (auto it = slots_.begin(); it != slots_.end();) {
    if (int((it->first >> 8) & 0x3ff) == region) it = slots_.erase(it);
    else ++it;
  }
  for (auto it = slots_before_.begin(); it != slots_before_.end();) {
    if (int((it->first >> 8) & 0x3ff) == region) it = slots_before_.erase(it);
    else ++it;
  }
}

// Drop the cached columns of a carve-out slot, dirty ones included, as the cache's invalidate does
void StackModel::invalidate_slot(int slot, int slot_class) {
  const int first = 16 * (1024 - carve_k_) + 4 * slot;
  const int rows = slot_class == 3 ? 16 : 4 * slot_class;
  auto covered = [&](uint32_t ccol) {
    const int row = DramAddr::from_key(pc_, ccol).row;
    return row >= first && row < first + rows;
  };
  for (auto it = dirty_.begin(); it != dirty_.end();) it = covered(it->first) ? dirty_.erase(it) : std::next(it);
  for (auto it = fresh_fills_.begin(); it != fresh_fills_.end();)
    it = covered(*it) ? fresh_fills_.erase(it) : std::next(it);
}

// The zero fill invalidates the region's slot and stores all-zero data and slots, which every profile decodes
// clean
void StackModel::zero_slots(int region) {
  forget_slots(region);
  const RegionProfile* profile = regions_.count(region) ? &regions_.at(region) : nullptr;
  if (!profile || profile->slot_class == 0) return;
  invalidate_slot(profile->slot, profile->slot_class);
  for (int bank = 0; bank < kBanks; bank++)
    for (int row = 16 * region; row < 16 * region + 16; row++)
      for (int col = 0; col < 16; col++) {
        DramAddr a;
        a.pc = pc_;
        a.bank = bank;
        a.row = row;
        a.col = col;
        SlotState& state = slots_[a.key()];
        state.known = true;
        state.poisoned = false;
        state.bits = {};
      }
}

std::string StackModel::cover_name(int slot_class, const char* event) {
  return "class" + std::to_string(slot_class) + "." + event;
}

// A line of a check column is served after a fill when the column was read since the last use of any of its
// lines, and from the cache otherwise
void StackModel::cover_ccol_use(uint32_t ccol, int slot_class, bool write) {
  if (slot_class == 0) return;
  const bool filled = fresh_fills_.erase(ccol) > 0;
  const char* event = write ? (filled ? "write_after_fill" : "write_hit") : (filled ? "read_after_fill" : "read_hit");
  Fcov::get().ccol(cover_name(slot_class, event).c_str());
}

void StackModel::reset_asserted(int64_t cycle) {
  (void)cycle;
  in_reset_ = true;

  // The check-column cache loses its lines
  slots_.clear();
  slots_before_.clear();
  ccol_ue_streak_.clear();
  ccol_last_read_.clear();
  fresh_fills_.clear();
  dirty_.clear();
  last_dir_ = -1;
  returns_.clear();
  init_done_ = false;
  init_done_at_ = kNever;
  upd_state_ = kUpdIdle;
  upd_at_ = kNever;
}

void StackModel::reset_released(int64_t cycle) {
  in_reset_ = false;
  checker_.restart(cycle);
}

}  // namespace tb
