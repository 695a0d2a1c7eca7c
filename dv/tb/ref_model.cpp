// Transaction-level reference model
#include "ref_model.h"

#include <algorithm>
#include <string>

namespace tb {

namespace {

constexpr size_t kHistory = 32;
constexpr int64_t kHistoryCycles = 40000;

const char* resp_name(int resp) {
  static const char* const names[] = {"OKAY", "EXOKAY", "SLVERR", "DECERR"};
  return resp >= 0 && resp < 4 ? names[resp] : "?";
}

}  // namespace

RefModel::RefModel(const AddrMap& map, std::vector<StackModel*> stacks) : map_(map), stacks_(std::move(stacks)) {}

bool RefModel::after(const WriteEntry& later, const WriteEntry& earlier) {
  if (earlier.meta->end < later.meta->start) return true;
  if (later.meta == earlier.meta) return later.beat > earlier.beat;
  return !later.meta->poison && !earlier.meta->poison && later.meta->port == earlier.meta->port &&
         later.meta->id == earlier.meta->id && later.meta->seq > earlier.meta->seq;
}

Line RefModel::fill_of(uint64_t line) const {
  DramAddr d;
  map_.decode(line, d);
  return stacks_[d.pc]->fill_value(d.key()).data;
}

uint64_t RefModel::fill_any(uint64_t line) const {
  DramAddr d;
  map_.decode(line, d);
  return stacks_[d.pc]->fill_known(d.key()) ? 0 : ~uint64_t{0};
}

RefModel::LineState& RefModel::line_state(uint64_t line) {
  auto it = lines_.find(line);
  if (it != lines_.end()) return it->second;
  LineState& s = lines_[line];
  s.base = fill_of(line);
  s.base_any = fill_any(line);
  return s;
}

void RefModel::candidates(const LineState& s, int byte, int64_t t_ar, int64_t t_r,
                          std::vector<Candidate>& out) const {
  out.clear();
  const uint64_t bit = uint64_t{1} << byte;
  out.push_back(Candidate{nullptr, s.base.byte(byte), bool(s.base_any & bit)});
  for (const auto& e : s.entries)
    if ((e->mask & bit) && e->meta->start <= t_r) out.push_back(Candidate{e.get(), e->data.byte(byte), e->meta->poison});

  // Drop values that a write completed before the read hides
  auto hidden = [&](const Candidate& c) {
    for (const auto& e : s.entries) {
      if (!(e->mask & bit) || e->meta->end >= t_ar || e.get() == c.entry) continue;
      if (c.entry == nullptr || after(*e, *c.entry)) return true;
    }
    return false;
  };
  out.erase(std::remove_if(out.begin(), out.end(), hidden), out.end());
}

void RefModel::apply_floor(const LineState& s, int floor_key, int byte, std::vector<Candidate>& cands) const {
  auto it = s.floors.find(floor_key);
  if (it == s.floors.end()) return;
  const Floor* floor = nullptr;
  for (const Floor& f : it->second)
    if (f.byte == byte) floor = &f;
  if (!floor || floor->matches.empty()) return;

  // A candidate older than every value this ID has already seen is gone
  std::vector<const WriteEntry*> seen;
  for (uint64_t uid : floor->matches) {
    const WriteEntry* found = nullptr;
    for (const auto& e : s.entries)
      if (e->uid == uid && ((e->mask >> byte) & 1)) found = e.get();
    // A value folded into the base since then orders nothing
    if (!found) return;
    seen.push_back(found);
  }
  auto older = [&](const Candidate& c) {
    for (const WriteEntry* m : seen)
      if (m == c.entry || !(c.entry == nullptr || after(*m, *c.entry))) return false;
    return true;
  };
  cands.erase(std::remove_if(cands.begin(), cands.end(), older), cands.end());
}

bool RefModel::slverr_justified(const Beat& b, int64_t t_ar, int64_t t_r) const {
  const auto* log = stacks_[b.pc]->read_log(b.key);
  if (!log) return false;
  int ue = 0;
  for (const ReadRecord& r : *log) {
    if (r.cycle <= t_ar || r.cycle + kPhyRl >= t_r) continue;
    if (r.slot_poisoned) return true;
    if (r.ue || r.unknown) ue++;
  }
  return ue >= 2;
}

bool RefModel::slverr_required(const Beat& b, const LineState* s, int64_t t_ar, int64_t t_r) const {
  const auto* log = stacks_[b.pc]->read_log(b.key);
  if (!log) return false;
  int reads = 0;
  for (const ReadRecord& r : *log) {
    if (r.cycle <= t_ar || r.cycle + kPhyRl >= t_r) continue;
    if (!r.ue) return false;
    reads++;
  }
  if (reads == 0) return false;
  if (s)
    for (const auto& e : s->entries)
      if (!e->meta->poison && e->meta->start <= t_r && e->meta->end >= t_ar) return false;
  return true;
}

void RefModel::write_addr(Txn& t, int64_t cycle) {
  auto meta = std::make_shared<WriteMeta>();
  meta->uid = t.uid;
  meta->port = t.port;
  meta->id = t.id;
  meta->seq = t.seq;
  meta->start = cycle;
  open_writes_[t.uid] = meta;
  for (int n = 0; n < t.beat_count(); n++) {
    const Beat& b = t.beats[n];
    if (!b.inside) continue;
    const uint64_t mask = t.wstrb[n] & b.lanes();
    if (mask == 0) continue;
    auto entry = std::make_shared<WriteEntry>();
    entry->uid = next_uid_++;
    entry->meta = meta;
    entry->beat = n;
    entry->mask = mask;
    entry->data = t.wdata[n];
    line_state(b.line).entries.push_back(entry);
    busy_lines_.insert(b.line);
  }
}

void RefModel::write_resp(Txn& t, int resp, int64_t cycle) {
  int expected = t.any_outside() ? kDecErr : kOkay;
  if (!t.expect_resp.empty() && t.expect_resp[0] >= 0) expected = t.expect_resp[0];
  if (resp != expected)
    TB_FAIL("port %d id %d write %llu addr %09llx len %d: B is %s, expected %s (cycle %lld)", t.port, t.id,
            (unsigned long long)t.uid, (unsigned long long)t.addr, t.len + 1, resp_name(resp), resp_name(expected),
            (long long)cycle);
  else
    Report::get().pass_check();
  auto it = open_writes_.find(t.uid);
  if (it != open_writes_.end()) {
    it->second->end = cycle;
    open_writes_.erase(it);
  }
}

void RefModel::read_addr(Txn& t, int64_t cycle) {
  (void)t;
  outstanding_reads_.insert(cycle);
}

void RefModel::read_done(Txn& t, int64_t cycle) {
  (void)cycle;
  auto it = outstanding_reads_.find(t.addr_cycle);
  if (it != outstanding_reads_.end()) outstanding_reads_.erase(it);
}

void RefModel::read_beat(Txn& t, int n, const Line& data, int resp, int64_t cycle) {
  const Beat& b = t.beats[n];
  const int64_t t_ar = t.addr_cycle;
  const int64_t t_r = cycle;
  beats_checked_++;
  char where[160];
  std::snprintf(where, sizeof(where), "port %d id %d read %llu addr %09llx beat %d/%d (line %09llx, cycle %lld)",
                t.port, t.id, (unsigned long long)t.uid, (unsigned long long)t.addr, n, t.len + 1,
                (unsigned long long)b.line, (long long)cycle);

  if (n < int(t.expect_resp.size()) && t.expect_resp[n] >= 0 && resp != t.expect_resp[n]) {
    TB_FAIL("%s: response %s, the test expects %s", where, resp_name(resp), resp_name(t.expect_resp[n]));
    return;
  }
  if (!b.inside) {
    decerr_beats_++;
    if (resp != kDecErr) {
      TB_FAIL("%s: beat outside the capacity returned %s, expected DECERR", where, resp_name(resp));
      return;
    }
    for (int k = b.lane_lo; k <= b.lane_hi; k++)
      if (data.byte(k)) {
        TB_FAIL("%s: DECERR beat carries nonzero data in byte %d", where, k);
        return;
      }
    Report::get().pass_check();
    return;
  }
  if (resp == kDecErr || resp == kExOkay) {
    TB_FAIL("%s: response %s inside the capacity", where, resp_name(resp));
    return;
  }

  auto found = lines_.find(b.line);
  const LineState* s = found == lines_.end() ? nullptr : &found->second;
  if (resp == kSlvErr) {
    slverr_beats_++;
    if (!slverr_justified(b, t_ar, t_r))
      TB_FAIL("%s: SLVERR without two uncorrectable reads of the line at the PHY", where);
    else
      Report::get().pass_check();
    return;
  }
  if (slverr_required(b, s, t_ar, t_r)) {
    TB_FAIL("%s: OKAY, but every PHY read of the line since the AR was uncorrectable", where);
    return;
  }

  // Data of every active lane
  if (!s || s->entries.empty()) {
    const Line expected = s ? s->base : fill_of(b.line);
    const uint64_t any = s ? s->base_any : fill_any(b.line);
    for (int k = b.lane_lo; k <= b.lane_hi; k++) {
      bytes_checked_++;
      if (!((any >> k) & 1) && data.byte(k) != expected.byte(k)) {
        TB_FAIL("%s: byte %d is %02x, expected %02x", where, k, data.byte(k), expected.byte(k));
        return;
      }
    }
    Report::get().pass_check();
    return;
  }

  static thread_local std::vector<Candidate> per_byte[kLineBytes];
  const int floor_key = t.port * 256 + t.id;
  for (int k = b.lane_lo; k <= b.lane_hi; k++) {
    bytes_checked_++;
    candidates(*s, k, t_ar, t_r, per_byte[k]);
    apply_floor(*s, floor_key, k, per_byte[k]);
    bool ok = false;
    for (const Candidate& c : per_byte[k]) ok |= c.any || c.value == data.byte(k);
    if (!ok) {
      std::string allowed;
      for (const Candidate& c : per_byte[k]) {
        char v[8];
        std::snprintf(v, sizeof(v), c.any ? " any" : " %02x", c.value);
        allowed += v;
      }
      std::string writes;
      int listed = 0;
      for (const auto& e : s->entries) {
        if (!((e->mask >> k) & 1) || listed++ == 6) continue;
        char w[112];
        std::snprintf(w, sizeof(w), " [write %llu beat %d port %d id %d AW %lld B %lld value %02x]",
                      (unsigned long long)e->meta->uid, e->beat, e->meta->port, e->meta->id,
                      (long long)e->meta->start, e->meta->end == kOpen ? -1ll : (long long)e->meta->end,
                      e->data.byte(k));
        writes += w;
      }
      TB_FAIL("%s: byte %d is %02x, allowed:%s; AR %lld; writes of the byte:%s", where, k, data.byte(k),
              allowed.c_str(), (long long)t_ar, writes.c_str());
      return;
    }
  }

  // No torn write inside the beat
  const uint64_t lanes = b.lanes();
  for (const auto& e : s->entries) {
    if (e->meta->poison || __builtin_popcountll(e->mask & lanes) < 2) continue;
    bool applied = false;
    bool missing = false;
    for (int k = b.lane_lo; k <= b.lane_hi; k++) {
      if (!((e->mask >> k) & 1)) continue;
      bool all_new = true;
      bool all_old = true;
      bool any_match = false;
      for (const Candidate& c : per_byte[k]) {
        if (!(c.any || c.value == data.byte(k))) continue;
        any_match = true;
        if (!(c.entry == e.get() || (c.entry && after(*c.entry, *e)))) all_new = false;
        if (!(c.entry == nullptr || after(*e, *c.entry))) all_old = false;
      }
      if (!any_match) continue;
      applied |= all_new;
      missing |= all_old;
    }
    if (applied && missing) {
      TB_FAIL("%s: beat shows part of write %llu (port %d id %d) and not the rest", where,
              (unsigned long long)e->meta->uid, e->meta->port, e->meta->id);
      return;
    }
  }

  // Once every write of a byte had completed before the AR, the value seen is the one that stays
  LineState& state = lines_[b.line];
  auto settled = std::make_shared<WriteEntry>();
  for (int k = b.lane_lo; k <= b.lane_hi; k++) {
    if (per_byte[k].size() < 2) continue;
    bool done = true;
    for (const Candidate& c : per_byte[k]) done &= c.entry == nullptr || (c.entry->meta->end < t_ar && !c.any);
    if (!done) continue;
    settled->mask |= uint64_t{1} << k;
    settled->data.set_byte(k, data.byte(k));
  }
  if (settled->mask) {
    auto meta = std::make_shared<WriteMeta>();
    meta->start = t_ar;
    meta->end = t_ar;
    settled->uid = next_uid_++;
    settled->meta = meta;
    state.entries.push_back(settled);
  }

  // Remember what this ID has seen
  auto& floors = state.floors[floor_key];
  for (int k = b.lane_lo; k <= b.lane_hi; k++) {
    Floor f{k, {}};
    for (const Candidate& c : per_byte[k])
      if (c.any || c.value == data.byte(k)) f.matches.push_back(c.entry ? c.entry->uid : 0);
    auto it = std::find_if(floors.begin(), floors.end(), [k](const Floor& x) { return x.byte == k; });
    if (it != floors.end()) *it = std::move(f);
    else floors.push_back(std::move(f));
  }
  Report::get().pass_check();
}

void RefModel::stack_write(int pc, uint32_t key, int64_t cycle, bool poisoned) {
  if (poisoned) unknown_line(map_.encode(DramAddr::from_key(pc, key)), cycle);
}

void RefModel::stack_miscorrect(int pc, uint32_t key, int64_t cycle) {
  miscorrections_++;
  unknown_line(map_.encode(DramAddr::from_key(pc, key)), cycle);
}

void RefModel::unknown_line(uint64_t line, int64_t cycle) {
  auto meta = std::make_shared<WriteMeta>();
  meta->uid = 0;
  meta->start = cycle;
  meta->end = cycle;
  meta->poison = true;
  auto entry = std::make_shared<WriteEntry>();
  entry->uid = next_uid_++;
  entry->meta = meta;
  entry->mask = ~uint64_t{0};
  line_state(line).entries.push_back(entry);
  busy_lines_.insert(line);
}

int64_t RefModel::oldest_read() const {
  return outstanding_reads_.empty() ? kOpen : *outstanding_reads_.begin();
}

void RefModel::collect_line(LineState& s, int64_t t_min) {
  std::vector<Candidate> cands;
  std::vector<Folded> dropped;

  // Keep every value that the stack may still hold after a reset
  auto remember = [&](int k, uint8_t value) {
    const uint64_t bit = uint64_t{1} << k;
    for (Folded& f : dropped)
      if (!(f.mask & bit)) {
        f.mask |= bit;
        f.data.set_byte(k, value);
        return;
      }
    Folded f{t_min, Line{}, bit};
    f.data.set_byte(k, value);
    dropped.push_back(f);
  };

  for (int k = 0; k < kLineBytes; k++) {
    candidates(s, k, t_min, kOpen, cands);
    if (cands.size() != 1) continue;
    const Candidate& c = cands[0];
    if (c.entry && c.entry->meta->end >= t_min) continue;
    const uint64_t bit = uint64_t{1} << k;
    for (const auto& e : s.entries)
      if ((e->mask & bit) && e.get() != c.entry && !e->meta->poison) remember(k, e->data.byte(k));
    if (c.entry) {
      if (s.base.byte(k) != c.value && !(s.base_any & bit)) remember(k, s.base.byte(k));
      s.base.set_byte(k, c.value);
      s.base_any = c.any ? (s.base_any | bit) : (s.base_any & ~bit);
    }
    for (auto& e : s.entries) e->mask &= ~bit;
  }
  s.entries.erase(std::remove_if(s.entries.begin(), s.entries.end(), [](const auto& e) { return e->mask == 0; }),
                  s.entries.end());
  if (s.entries.empty()) s.floors.clear();
  for (const Folded& f : dropped) s.history.push_back(f);
  while (!s.history.empty() && (s.history.size() > kHistory || s.history.front().cycle < t_min - kHistoryCycles))
    s.history.pop_front();
}

void RefModel::collect(int64_t cycle) {
  if (cycle - last_collect_ < 256) return;
  last_collect_ = cycle;
  const int64_t t_min = std::min(oldest_read(), cycle);
  for (auto it = busy_lines_.begin(); it != busy_lines_.end();) {
    LineState& s = lines_[*it];
    collect_line(s, t_min);
    it = s.entries.empty() ? busy_lines_.erase(it) : std::next(it);
  }
}

bool RefModel::settled_line(uint64_t line, Line& data, uint64_t& unknown) const {
  auto it = lines_.find(line);
  if (it == lines_.end()) {
    data = fill_of(line);
    unknown = fill_any(line);
    return true;
  }
  if (!it->second.entries.empty()) return false;
  data = it->second.base;
  unknown = it->second.base_any;
  return true;
}

void RefModel::reset(int64_t cycle) {
  reset_cycle_ = cycle;
  outstanding_reads_.clear();
  open_writes_.clear();
}

void RefModel::reload_region(int pc, int region) {
  for (auto& [line, s] : lines_) {
    DramAddr d;
    if (!map_.decode(line, d) || d.pc != pc || d.region() != region) continue;
    s.base = stacks_[d.pc]->peek(d.key()).data;
    s.base_any = 0;
    s.history.clear();
    s.entries.clear();
    s.floors.clear();
  }
  for (auto it = busy_lines_.begin(); it != busy_lines_.end();)
    it = lines_[*it].entries.empty() ? busy_lines_.erase(it) : std::next(it);
}

void RefModel::rebase(int64_t cycle) {
  std::vector<Candidate> cands;
  for (auto& [line, s] : lines_) {
    DramAddr d;
    map_.decode(line, d);
    const Column column = stacks_[d.pc]->peek(d.key());
    const bool poisoned = stacks_[d.pc]->poisoned(d.key());
    if (!poisoned) {
      for (int k = 0; k < kLineBytes; k++) {
        bool ok = ((s.base_any >> k) & 1) || s.base.byte(k) == column.data.byte(k);
        for (const Folded& f : s.history) ok |= ((f.mask >> k) & 1) && f.data.byte(k) == column.data.byte(k);
        for (const auto& e : s.entries)
          ok |= ((e->mask >> k) & 1) && e->meta->start <= reset_cycle_ &&
                (e->meta->poison || e->data.byte(k) == column.data.byte(k));
        if (!ok) {
          std::string known;
          char v[48];
          std::snprintf(v, sizeof(v), " base %02x", s.base.byte(k));
          known += v;
          for (const auto& e : s.entries)
            if ((e->mask >> k) & 1) {
              std::snprintf(v, sizeof(v), ", write %llu %02x", (unsigned long long)e->meta->uid, e->data.byte(k));
              known += v;
            }
          for (const Folded& f : s.history)
            if ((f.mask >> k) & 1) {
              std::snprintf(v, sizeof(v), ", earlier %02x", f.data.byte(k));
              known += v;
            }
          TB_FAIL("line %09llx after reset (cycle %lld): byte %d holds %02x, which no write to it produced (known:%s)",
                  (unsigned long long)line, (long long)cycle, k, column.data.byte(k), known.c_str());
          break;
        }
      }
    }
    s.base = column.data;
    s.base_any = poisoned ? ~uint64_t{0} : stacks_[d.pc]->written(d.key()) ? 0 : fill_any(line);
    s.entries.erase(std::remove_if(s.entries.begin(), s.entries.end(),
                                   [this](const auto& e) { return e->meta->start <= reset_cycle_; }),
                    s.entries.end());
    s.floors.clear();
  }
  for (auto it = busy_lines_.begin(); it != busy_lines_.end();)
    it = lines_[*it].entries.empty() ? busy_lines_.erase(it) : std::next(it);
}

}  // namespace tb
