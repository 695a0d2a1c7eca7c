// Persistent-error detection testbench
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vlk_ras_suspect.h"
#include "common.h"
#include "ols_codec.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

constexpr int kPcs = 2;
constexpr int kTableDepth = 8;
constexpr int kKnownDepth = 8;
// Tag bits 5 to 2: slot 7 with bit 2 set for targeted scrubs and verify reads, clear for patrol scrubs
constexpr int kSuspectSource = (7 << 1) | 1;
constexpr int kPatrolSource = 7 << 1;
constexpr int kMaxCount = 7;
constexpr int kRecordPositions = 4;
// Cycles that a verify read's response waits for its event before the suspect is dropped
constexpr int kEventWait = 16;

// Request kinds and event kinds as the package numbers them
constexpr int kReqHostRd = 0;
constexpr int kReqHostRmw = 2;
constexpr int kReqScrub = 5;
constexpr int kReqMaintRd = 7;
constexpr int kEvtCe = 0;
constexpr int kEvtUe = 1;

// Packed field widths
constexpr int kEventBits = 2 + 4 + 24 + 1 + 3 + 128;
constexpr int kReqBits = 4 + 24 + 3 + 6 + 6 + 3 + 3 + 11;
constexpr int kStatusBits = 1 + 1 + 9 + 8 + 128;
constexpr int kRspBits = 4 + 6 + 24 + 512 + 64 + 2 * kStatusBits;

int failures = 0;
int checks = 0;

void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));
void fail(const char* format, ...) {
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  if (failures < 40) std::printf("FAIL: %s\n", text);
  failures++;

  // Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
  const char* stop = std::getenv("LK_STOP_ON_FAIL");
  if (stop != nullptr && std::strcmp(stop, "1") == 0) {
    std::printf("ras-suspect: stopped at the first failure\n");
    std::fflush(stdout);
    std::exit(1);
  }
}

void expect(bool condition, const char* what) {
  checks++;
  if (!condition) fail("%s", what);
}

// Bit access into Verilator's word arrays
void put(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const int bit = lsb + k;
    const uint32_t mask = 1u << (bit & 31);
    if (k < 64 && ((value >> k) & 1u)) words[bit >> 5] |= mask;
    else words[bit >> 5] &= ~mask;
  }
}

uint64_t take(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int k = 0; k < width; k++) {
    const int bit = lsb + k;
    value |= uint64_t{(words[bit >> 5] >> (bit & 31)) & 1u} << k;
  }
  return value;
}

void put_rows(uint32_t* words, int lsb, const ols::Rows128& rows) {
  for (int r = 0; r < ols::kRows; r++) put(words, lsb + r, 1, rows.get(r));
}

ols::Rows128 take_rows(const uint32_t* words, int lsb) {
  ols::Rows128 rows;
  for (int r = 0; r < ols::kRows; r++) rows.set(r, take(words, lsb + r, 1));
  return rows;
}

// Line index {row, sid, bg, ba, col}; region is row[13:4]
int region_of(uint32_t line) { return static_cast<int>(line >> 14); }
uint32_t line_in(int region, int low) { return (static_cast<uint32_t>(region) << 14) | (low & 0x3fff); }
int word_offset(uint32_t line, int word) { return static_cast<int>(((line & 0x3fff) << 1) | word); }

struct Key {
  int pc;
  uint32_t line;
  int word;
  bool operator<(const Key& o) const {
    return std::tie(pc, line, word) < std::tie(o.pc, o.line, o.word);
  }
  bool operator==(const Key& o) const { return pc == o.pc && line == o.line && word == o.word; }
};

// Stored positions: 0 to 255 data, 256 + r check bit of row r
struct Fault {
  std::set<int> stuck;
  std::set<int> transient;
  std::set<int> verify_extra;
};

struct Record {
  Key key;
  int pc;
  int region;
  int word;
  int count;
  int positions[kRecordPositions];
};

struct Decoded {
  ols::WordStatus status;
  std::vector<int> positions;
};

struct Pending {
  int64_t due;
  int kind;
  int tag;
  uint32_t line;
};

// Suspect table as the specification describes it
class TableModel {
 public:
  struct Entry {
    Key key;
    bool in_service;
    int64_t age;
  };

  bool contains(const Key& key) const {
    const std::deque<Key>& known = known_[key.pc];
    return find(key) != nullptr || std::find(known.begin(), known.end(), key) != known.end();
  }

  void insert(const Key& key) {
    if (contains(key)) return;
    int count = 0;
    for (const Entry& e : entries_) count += e.key.pc == key.pc;
    if (count >= kTableDepth) {
      Entry* victim = oldest(key.pc);
      if (victim == nullptr) {
        fail("model: no victim for a full table");
        return;
      }
      const Key gone = victim->key;
      evicted_.push_back(gone);
      entries_.erase(std::remove_if(entries_.begin(), entries_.end(),
                                    [&](const Entry& e) { return e.key == gone; }),
                     entries_.end());
    }
    entries_.push_back({key, false, next_age_++});
  }

  // Oldest entry not in service
  Entry* oldest(int pc) {
    Entry* best = nullptr;
    for (Entry& e : entries_) {
      if (e.key.pc != pc || e.in_service) continue;
      if (best == nullptr || e.age < best->age) best = &e;
    }
    return best;
  }

  Entry* waiting_on_line(int pc, uint32_t line, int* matches) {
    Entry* found = nullptr;
    *matches = 0;
    for (Entry& e : entries_) {
      if (e.key.pc == pc && e.key.line == line && !e.in_service) {
        found = &e;
        (*matches)++;
      }
    }
    return found;
  }

  void drop(const Key& key) {
    entries_.erase(std::remove_if(entries_.begin(), entries_.end(),
                                  [&](const Entry& e) { return e.key == key; }),
                   entries_.end());
  }

  // A persistent word leaves the table for the list of known words
  void confirm(const Key& key) {
    drop(key);
    known_[key.pc].push_back(key);
    if (known_[key.pc].size() > kKnownDepth) known_[key.pc].pop_front();
  }

  void clear() {
    entries_.clear();
    evicted_.clear();
    for (auto& known : known_) known.clear();
  }

  bool any_waiting() const { return !entries_.empty(); }

 private:
  Entry* find(const Key& key) {
    for (Entry& e : entries_)
      if (e.key == key) return &e;
    return nullptr;
  }
  const Entry* find(const Key& key) const {
    for (const Entry& e : entries_)
      if (e.key == key) return &e;
    return nullptr;
  }

  std::vector<Entry> entries_;
  std::deque<Key> known_[kPcs];

 public:
  std::vector<Key> evicted_;

 private:
  int64_t next_age_ = 0;
};

class Bench {
 public:
  Bench() : top_(new Vlk_ras_suspect), rng_(7) {
    Verilated::assertOn(false);
    masks_[0] = ols::profile0_mask();
    masks_[1] = ols::profile0_mask();
    for (int r = 32; r < 64; r++) masks_[1].set(r, true);
    masks_[7] = ols::profile7_mask();
    for (int p = 2; p < 7; p++) masks_[p] = ols::profile0_mask();
  }

  ~Bench() { top_->final(); }

  // Decode the error pattern of a word as the PC's codec would
  Decoded decode(const std::set<int>& stored, int profile) const {
    ols::Word256 data;
    ols::Rows128 checks;
    for (int position : stored) {
      if (position < ols::kWordBits) data.set(position, true);
      else checks.set(position - ols::kWordBits, true);
    }
    Decoded result;
    const ols::Word256 fixed = ols::decode_word(data, checks, masks_[profile], result.status);
    const ols::Word256 flips = fixed ^ data;
    ols::Rows128 residual = result.status.syndrome ^ (ols::check_bits(flips) & masks_[profile]);
    for (int b = 0; b < ols::kWordBits; b++)
      if (flips.get(b)) result.positions.push_back(b);
    for (int r = 0; r < ols::kBaseRows; r++)
      if (residual.get(r)) result.positions.push_back(ols::kWordBits + r);
    return result;
  }

  int profile_of(uint32_t line) const {
    auto it = region_profile_.find(region_of(line));
    return it == region_profile_.end() ? 0 : it->second;
  }

  std::set<int> pattern(const Key& key, bool verify) const {
    std::set<int> stored;
    auto it = faults_.find(key);
    if (it == faults_.end()) return stored;
    stored = it->second.stuck;
    stored.insert(it->second.transient.begin(), it->second.transient.end());
    if (verify) stored.insert(it->second.verify_extra.begin(), it->second.verify_extra.end());
    return stored;
  }

  void queue_event(int pc, int kind, int req, uint32_t line, int word, const ols::Rows128& syndrome) {
    events_[pc].push_back({kind, req, line, word, profile_of(line), syndrome});
  }

  // A host read of one word as the PC would report it
  void host_read(int pc, uint32_t line, int word, int req = kReqHostRd) {
    const Decoded d = decode(pattern({pc, line, word}, false), profile_of(line));
    if (d.status.ue) queue_event(pc, kEvtUe, req, line, word, d.status.syndrome);
    else if (d.status.ce) queue_event(pc, kEvtCe, req, line, word, d.status.syndrome);
    if (enable_ && d.status.ce && !d.status.ue && (req == kReqHostRd || req == kReqScrub))
      model_.insert({pc, line, word});
  }

  // Drive inputs, evaluate both clock edges, and run the PC side
  void step() {
    for (int pc = 0; pc < kPcs; pc++) drive_pc(pc);
    top_->persist_ready_i = rng_.chance(record_ready_chance_);
    top_->clk_i = 0;
    top_->eval();
    for (int pc = 0; pc < kPcs; pc++) observe_pc(pc);
    observe_records();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  bool presenting() const { return top_->scrub_valid_o != 0 && !patrol_only(); }
  bool patrol_only() const {
    for (int pc = 0; pc < kPcs; pc++) {
      if (((top_->scrub_valid_o >> pc) & 1u) &&
          (take(top_->scrub_req_o.data(), pc * kReqBits + 23, 6) >> 2) == kSuspectSource)
        return false;
    }
    return true;
  }
  bool record_presented() const { return top_->persist_valid_o; }
  int record_pc() const { return top_->persist_pc_o; }

  void run(int cycles) {
    for (int k = 0; k < cycles; k++) step();
  }

  // Run until the PC side is quiet and the unit presents nothing
  void settle(int limit = 200000) {
    int quiet = 0;
    for (int k = 0; k < limit && quiet < 400; k++) {
      step();
      bool busy = top_->persist_valid_o;
      for (int pc = 0; pc < kPcs; pc++) {
        for (const Pending& r : rsp_[pc]) busy = busy || (r.tag >> 2) == kSuspectSource;
        busy = busy || !events_[pc].empty() || outstanding_[pc] || service_[pc];
      }
      busy = busy || presenting() || (enable_ && model_.any_waiting());
      quiet = busy ? 0 : quiet + 1;
    }
    if (quiet < 400) {
      fail("unit did not settle by cycle %lld", (long long)cycle_);
      for (int pc = 0; pc < kPcs; pc++) {
        std::printf("  pc %d: %zu responses, %zu events, outstanding %d, in service %d\n", pc, rsp_[pc].size(),
                    events_[pc].size(), outstanding_[pc], service_[pc]);
      }
      std::printf("  targeted request presented %d, record presented %d\n", presenting(), top_->persist_valid_o);
    }
  }

  void reset(bool clear_model) {
    top_->rst_ni = 0;
    Verilated::assertOn(true);
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    top_->rst_ni = 1;
    for (int pc = 0; pc < kPcs; pc++) {
      rsp_[pc].clear();
      events_[pc].clear();
      outstanding_[pc] = false;
      patrol_valid_[pc] = false;
      patrol_outstanding_[pc] = false;
    }
    expected_.clear();
    last_scrub_.clear();
    for (int pc = 0; pc < kPcs; pc++) lost_at_[pc] = -1;
    model_.clear();
    for (int pc = 0; pc < kPcs; pc++) service_[pc] = false;
    if (clear_model) {
      faults_.clear();
      served_.clear();
      records_.clear();
      for (int pc = 0; pc < kPcs; pc++) {
        targeted_scrubs_[pc] = 0;
        issued_pulses_[pc] = 0;
        found_pulses_[pc] = 0;
      }
    }
  }

  void configure(bool enable, uint32_t rate) {
    enable_ = enable;
    top_->enable_i = enable;
    top_->rate_i = rate;
    rate_ = rate;
    for (int p = 0; p < ols::kGroups; p++) put_rows(top_->profile_mask_i.data(), p * ols::kRows, masks_[p]);
  }

  // Fault and profile setup
  std::map<Key, Fault> faults_;
  std::map<int, int> region_profile_;
  ols::Rows128 masks_[8];

  // Observations
  std::vector<Key> served_;
  std::vector<Record> records_;
  std::deque<Record> expected_;
  bool patrol_enable_ = true;
  double patrol_chance_ = 0.05;
  double ready_chance_ = 0.6;
  double record_ready_chance_ = 0.5;
  bool stall_targeted_ = false;
  int lose_verify_events_ = 0;
  int64_t lost_at_[kPcs] = {-1, -1};
  std::vector<int64_t> lost_gaps_;
  int64_t cycle_ = 0;
  int targeted_scrubs_[kPcs] = {};
  int issued_pulses_[kPcs] = {};
  int found_pulses_[kPcs] = {};
  int patrol_served_[kPcs] = {};

 private:
  struct EventIn {
    int kind;
    int req;
    uint32_t line;
    int word;
    int profile;
    ols::Rows128 syndrome;
  };

  struct Outstanding {
    int kind;
    int tag;
    Key key;
  };

  void drive_pc(int pc) {
    uint32_t* ev = top_->ecc_event_i.data();
    const int ev_lsb = pc * kEventBits;
    if (!events_[pc].empty()) {
      const EventIn& e = events_[pc].front();
      put_rows(ev, ev_lsb, e.syndrome);
      put(ev, ev_lsb + 128, 3, e.profile);
      put(ev, ev_lsb + 131, 1, e.word);
      put(ev, ev_lsb + 132, 24, e.line);
      put(ev, ev_lsb + 156, 4, e.req);
      put(ev, ev_lsb + 160, 2, e.kind);
      set_bit(top_->ecc_event_valid_i, pc, true);
      events_[pc].pop_front();
    } else {
      set_bit(top_->ecc_event_valid_i, pc, false);
    }

    // Present the patrol scrub
    if (patrol_enable_ && !patrol_valid_[pc] && !patrol_outstanding_[pc] && rng_.chance(patrol_chance_)) {
      patrol_valid_[pc] = true;
      patrol_tag_[pc] = (kPatrolSource << 2) | (patrol_seq_[pc]++ & 3);
      patrol_line_[pc] = static_cast<uint32_t>(rng_.range(0, (1 << 24) - 1));
    }
    uint32_t* pr = top_->patrol_req_i.data();
    const int pr_lsb = pc * kReqBits;
    put(pr, pr_lsb, kReqBits, 0);
    put(pr, pr_lsb + 56, 4, kReqScrub);
    put(pr, pr_lsb + 32, 24, patrol_line_[pc]);
    put(pr, pr_lsb + 23, 6, patrol_tag_[pc]);
    put(pr, pr_lsb + 17, 6, 39);
    set_bit(top_->patrol_valid_i, pc, patrol_valid_[pc]);

    // Ready for the merged scrub port, held low for targeted requests when stalled
    bool ready = rng_.chance(ready_chance_);
    if (stall_targeted_ && ((top_->scrub_valid_o >> pc) & 1u)) ready = false;
    set_bit(top_->scrub_ready_i, pc, ready);

    // Return responses in order of their due cycle
    uint32_t* rsp = top_->maint_rsp_i.data();
    const int rsp_lsb = pc * kRspBits;
    set_bit(top_->maint_rsp_valid_i, pc, false);
    if (!rsp_[pc].empty() && rsp_[pc].front().due <= cycle_) {
      const Pending p = rsp_[pc].front();
      rsp_[pc].pop_front();
      for (int w = 0; w < kRspBits; w += 64) put(rsp, rsp_lsb + w, std::min(64, kRspBits - w), 0);
      put(rsp, rsp_lsb + kRspBits - 4, 4, p.kind);
      put(rsp, rsp_lsb + kRspBits - 10, 6, p.tag);
      put(rsp, rsp_lsb + kRspBits - 34, 24, p.line);
      if ((p.tag >> 2) == kSuspectSource) respond_targeted(pc, p, rsp, rsp_lsb);
      else patrol_outstanding_[pc] = false;
      set_bit(top_->maint_rsp_valid_i, pc, true);
    }
  }

  // Status of both words for a targeted request, the event a cycle later, and the scrub write-back
  void respond_targeted(int pc, const Pending& p, uint32_t* rsp, int rsp_lsb) {
    const bool verify = (p.kind == kReqMaintRd);
    const int profile = profile_of(p.line);
    Decoded words[2];
    for (int w = 0; w < 2; w++) {
      words[w] = decode(pattern({pc, p.line, w}, verify), profile);
      const int lsb = rsp_lsb + w * kStatusBits;
      put_rows(rsp, lsb, words[w].status.syndrome);
      put(rsp, lsb + 128, 8, words[w].status.check_fixed);
      put(rsp, lsb + 136, 9, words[w].status.data_fixed);
      put(rsp, lsb + 145, 1, words[w].status.ce);
      put(rsp, lsb + 146, 1, words[w].status.ue);
    }
    const int worse = words[0].status.ue ? 0 : words[1].status.ue ? 1 : words[0].status.ce ? 0 : 1;
    const bool lose = verify && lose_verify_events_ > 0;
    if (lose) {
      lose_verify_events_--;
      lost_at_[pc] = cycle_;
    }
    if ((words[worse].status.ue || words[worse].status.ce) && !lose) {
      EventIn e{words[worse].status.ue ? kEvtUe : kEvtCe, p.kind, p.line, worse, profile,
                words[worse].status.syndrome};
      events_[pc].push_front(e);
    }

    // Apply the spec's rules to predict the outcome of the suspect in service
    const Key key = active_[pc].key;
    const Decoded& mine = words[key.word];
    if (!verify) {
      outstanding_[pc] = false;
      scrub_syndrome_[pc] = mine.status.syndrome;
      for (int w = 0; w < 2; w++) {
        auto it = faults_.find({pc, p.line, w});
        if (it != faults_.end() && words[w].status.ce) it->second.transient.clear();
      }
      if (mine.status.ue || !mine.status.ce) {
        service_[pc] = false;
        model_.drop(key);
      }
    } else {
      outstanding_[pc] = false;
      auto it = faults_.find(key);
      if (it != faults_.end()) it->second.verify_extra.clear();
      const bool persistent = mine.status.ce && !mine.status.ue && mine.status.syndrome == scrub_syndrome_[pc] &&
                              !mine.positions.empty() && !lose;
      if (persistent) {
        Record r{key, pc, region_of(key.line), word_offset(key.line, key.word),
                 std::min<int>(kMaxCount, static_cast<int>(mine.positions.size())), {0, 0, 0, 0}};
        for (int k = 0; k < kRecordPositions && k < static_cast<int>(mine.positions.size()); k++)
          r.positions[k] = mine.positions[k];
        expected_.push_back(r);
      } else {
        model_.drop(key);
      }
      service_[pc] = false;
    }

    // The scrub's own corrected event is a new suspect unless it names the word in service
    if (!verify && words[worse].status.ce && !words[worse].status.ue && enable_) {
      model_.insert({pc, p.line, worse});
    }
  }

  void observe_pc(int pc) {
    const bool valid = (top_->scrub_valid_o >> pc) & 1u;
    const bool ready = (top_->scrub_ready_i >> pc) & 1u;
    const bool patrol_ready = (top_->patrol_ready_o >> pc) & 1u;
    const uint32_t* req = top_->scrub_req_o.data();
    const int lsb = pc * kReqBits;
    const int kind = static_cast<int>(take(req, lsb + 56, 4));
    const uint32_t line = static_cast<uint32_t>(take(req, lsb + 32, 24));
    const int tag = static_cast<int>(take(req, lsb + 23, 6));

    if (((top_->scrub_issued_o >> pc) & 1u)) issued_pulses_[pc]++;
    if (((top_->persist_found_o >> pc) & 1u)) found_pulses_[pc]++;

    // Patrol share: a waiting patrol scrub never sees two targeted requests taken in a row
    if (valid && ready) {
      const bool targeted = (tag >> 2) == kSuspectSource;
      if (targeted && patrol_valid_[pc]) {
        patrol_skipped_[pc]++;
        if (patrol_skipped_[pc] > 1) fail("pc %d: patrol scrub passed over twice at cycle %lld", pc,
                                          (long long)cycle_);
      }
      if (!targeted) patrol_skipped_[pc] = 0;
    }

    // Find the suspect when its targeted scrub is first presented
    if (valid && (tag >> 2) == kSuspectSource && kind == kReqScrub && !service_[pc]) {
      int matches = 0;
      TableModel::Entry* entry = model_.waiting_on_line(pc, line, &matches);
      if (entry == nullptr || matches != 1) {
        fail("pc %d: targeted scrub of line 0x%06x, which holds %d waiting suspects", pc, line, matches);
      } else {
        if (rate_ == 0) {
          TableModel::Entry* oldest = model_.oldest(pc);
          if (oldest != entry) fail("pc %d: served line 0x%06x before an older suspect", pc, line);
          checks++;
        }
        entry->in_service = true;
        active_[pc].key = entry->key;
        served_.push_back(entry->key);
      }
      service_[pc] = true;
    }

    // The scrub side presents nothing while a patrol or targeted request awaits its response
    if (valid) {
      checks++;
      if (patrol_outstanding_[pc] || outstanding_[pc])
        fail("pc %d: scrub-side request presented at cycle %lld while %s request is outstanding", pc,
             (long long)cycle_, outstanding_[pc] ? "a targeted" : "a patrol");
    }

    // A suspect whose verify event was lost holds the service for the bound and no longer
    if (valid && (tag >> 2) == kSuspectSource && kind == kReqScrub && lost_at_[pc] >= 0) {
      const int64_t gap = cycle_ - lost_at_[pc];
      checks++;
      if (gap < kEventWait || gap > kEventWait + 6)
        fail("pc %d: next targeted scrub %lld cycles after a verify response without event, want %d to %d", pc,
             (long long)gap, kEventWait, kEventWait + 6);
      lost_gaps_.push_back(gap);
      lost_at_[pc] = -1;
    }

    if (!(valid && ready)) return;
    const bool targeted = (tag >> 2) == kSuspectSource;
    if (!targeted) {
      expect(patrol_valid_[pc] && patrol_ready && kind == kReqScrub && tag == patrol_tag_[pc] &&
                 line == patrol_line_[pc],
             "patrol request passes unchanged");
      patrol_valid_[pc] = false;
      patrol_outstanding_[pc] = true;
      patrol_served_[pc]++;
      rsp_[pc].push_back({cycle_ + rng_.range(patrol_chance_ > 0.2 ? 1 : 8, 30), kReqScrub, tag, line});
      sort_responses(pc);
      return;
    }

    // Targeted scrub or verify read of the suspect in service
    if (kind == kReqScrub) {
      if (outstanding_[pc]) fail("pc %d: targeted scrub while another is outstanding", pc);
      const int region = region_of(line);
      auto it = last_scrub_.find({pc, region});
      if (rate_ != 0 && it != last_scrub_.end() && cycle_ - it->second < rate_) {
        fail("pc %d region %d: targeted scrubs %lld cycles apart, limit %u", pc, region,
             (long long)(cycle_ - it->second), rate_);
      }
      checks++;
      last_scrub_[{pc, region}] = cycle_;
      outstanding_[pc] = true;
      targeted_scrubs_[pc]++;
      active_[pc].kind = kind;
      active_[pc].tag = tag;
    } else if (kind == kReqMaintRd) {
      expect(!outstanding_[pc] && active_[pc].kind == kReqScrub && line == active_[pc].key.line,
             "verify read follows its own targeted scrub");
      outstanding_[pc] = true;
      active_[pc].kind = kind;
    } else {
      fail("pc %d: unexpected targeted request kind %d", pc, kind);
    }
    rsp_[pc].push_back({cycle_ + rng_.range(12, 40), kind, tag, line});
    sort_responses(pc);
  }

  void sort_responses(int pc) {
    std::stable_sort(rsp_[pc].begin(), rsp_[pc].end(),
                     [](const Pending& a, const Pending& b) { return a.due < b.due; });
  }

  void observe_records() {
    if (!(top_->persist_valid_o && top_->persist_ready_i)) return;
    const uint64_t raw = top_->persist_record_o;
    Record got{{}, static_cast<int>(top_->persist_pc_o), static_cast<int>(top_->persist_region_o),
               static_cast<int>(raw & 0x7fff), static_cast<int>((raw >> 15) & 7), {0, 0, 0, 0}};
    for (int k = 0; k < kRecordPositions; k++) got.positions[k] = static_cast<int>((raw >> (18 + 9 * k)) & 0x1ff);
    records_.push_back(got);
    checks++;
    auto it = std::find_if(expected_.begin(), expected_.end(), [&](const Record& r) {
      return r.pc == got.pc && r.word == got.word && r.region == got.region;
    });
    if (it == expected_.end()) {
      fail("unexpected record pc %d region %d word 0x%04x count %d", got.pc, got.region, got.word,
           got.count);
      return;
    }
    bool same = it->count == got.count;
    for (int k = 0; k < kRecordPositions; k++) same = same && it->positions[k] == got.positions[k];
    if (!same) {
      fail("record pc %d word 0x%04x: count %d positions %d %d %d %d, expected count %d positions %d %d %d %d",
           got.pc, got.word, got.count, got.positions[0], got.positions[1], got.positions[2],
           got.positions[3], it->count, it->positions[0], it->positions[1], it->positions[2],
           it->positions[3]);
    }
    model_.confirm(it->key);
    expected_.erase(it);
  }

  template <typename T>
  static void set_bit(T& port, int bit, bool value) {
    if (value) port |= (1u << bit);
    else port &= ~(1u << bit);
  }

  std::unique_ptr<Vlk_ras_suspect> top_;
  tb::Rng rng_;
  uint32_t rate_ = 0;
  std::deque<EventIn> events_[kPcs];
  std::deque<Pending> rsp_[kPcs];
  bool outstanding_[kPcs] = {};
  bool service_[kPcs] = {};
  bool enable_ = false;
  Outstanding active_[kPcs] = {};
  ols::Rows128 scrub_syndrome_[kPcs];
  std::map<std::pair<int, int>, int64_t> last_scrub_;
  bool patrol_valid_[kPcs] = {};
  bool patrol_outstanding_[kPcs] = {};
  int patrol_tag_[kPcs] = {};
  int patrol_seq_[kPcs] = {};
  uint32_t patrol_line_[kPcs] = {};
  int patrol_skipped_[kPcs] = {};

 public:
  TableModel model_;
};

}  // namespace

namespace {

void add_fault(Bench& b, int pc, uint32_t line, int word, std::set<int> stuck, std::set<int> transient = {},
               std::set<int> verify_extra = {}) {
  b.faults_[{pc, line, word}] = {stuck, transient, verify_extra};
}

int served_count(const Bench& b, const Key& key) {
  return static_cast<int>(std::count(b.served_.begin(), b.served_.end(), key));
}

int records_for(const Bench& b, int pc, uint32_t line, int word) {
  int n = 0;
  for (const Record& r : b.records_) n += r.pc == pc && r.word == word_offset(line, word) && r.region == region_of(line);
  return n;
}

void check_expected_drained(Bench& b, const char* scenario) {
  char what[160];
  std::snprintf(what, sizeof(what), "%s: every predicted record was emitted (%zu left)", scenario,
                b.expected_.size());
  expect(b.expected_.empty(), what);
}

void check_pulses(Bench& b, const char* scenario) {
  for (int pc = 0; pc < kPcs; pc++) {
    char what[160];
    std::snprintf(what, sizeof(what), "%s: pc %d counts %d targeted scrubs, bench saw %d", scenario, pc,
                  b.issued_pulses_[pc], b.targeted_scrubs_[pc]);
    expect(b.issued_pulses_[pc] == b.targeted_scrubs_[pc], what);
    int records = 0;
    for (const Record& r : b.records_) records += r.pc == pc;
    std::snprintf(what, sizeof(what), "%s: pc %d counts %d persistent words, bench took %d", scenario, pc,
                  b.found_pulses_[pc], records);
    expect(b.found_pulses_[pc] == records, what);
  }
}

// Repeated corrected errors become one record each, and inline-only failures none
void scenario_persistent(Bench& b) {
  std::printf("ras-suspect: persistent words\n");
  b.reset(true);
  b.configure(true, 0);
  b.region_profile_ = {{3, 0}, {5, 7}, {6, 1}};
  const uint32_t a = line_in(3, 0x0123);
  const uint32_t c = line_in(3, 0x2a51);
  const uint32_t d = line_in(5, 0x0777);
  const uint32_t e = line_in(5, 0x1001);
  const uint32_t f = line_in(6, 0x3ffe);
  add_fault(b, 0, a, 0, {77});
  add_fault(b, 0, c, 1, {256 + 9});
  add_fault(b, 1, d, 1, {0, 100, 200, 256 + 30, 256 + 31});
  add_fault(b, 1, e, 0, {256 + 40});
  add_fault(b, 0, f, 1, {5, 6});

  // The five-position word must decode to exactly its faults, or the count case tests nothing
  const Decoded five = b.decode({0, 100, 200, 256 + 30, 256 + 31}, 7);
  expect(five.status.ce && five.positions.size() == 5, "bench: five-position word decodes to its faults");

  b.host_read(0, a, 0);
  b.host_read(0, c, 1);
  b.host_read(1, d, 1);
  b.host_read(1, e, 0);
  b.host_read(0, f, 1);
  b.settle();
  check_expected_drained(b, "persistent");
  expect(records_for(b, 0, a, 0) == 1, "persistent: single data bit gives one record");
  expect(records_for(b, 0, c, 1) == 1, "persistent: sideband bit gives one record");
  expect(records_for(b, 1, d, 1) == 1, "persistent: five positions give one record");
  expect(records_for(b, 1, e, 0) == 0, "persistent: inline check row gives no record");
  expect(records_for(b, 0, f, 1) == 1, "persistent: two bits under a four-row profile give one record");
  for (const Record& r : b.records_) {
    if (r.pc == 1 && r.word == word_offset(d, 1))
      expect(r.count == 5 && r.positions[3] == 256 + 30, "persistent: count 5 keeps the lowest four");
  }

  // Repeat the errors on words the table already knows
  const int before = static_cast<int>(b.served_.size());
  b.host_read(0, a, 0);
  b.host_read(1, d, 1);
  b.host_read(0, f, 1);
  b.settle();
  expect(static_cast<int>(b.served_.size()) == before, "persistent: known persistent words are not scrubbed again");
  expect(records_for(b, 0, a, 0) == 1 && records_for(b, 1, d, 1) == 1, "persistent: no second record");
  check_pulses(b, "persistent");
}

// Transient errors, sources that are not host reads or scrubs, and UE events
void scenario_transient(Bench& b) {
  std::printf("ras-suspect: transient errors and event sources\n");
  b.reset(true);
  b.configure(true, 0);
  b.region_profile_ = {{12, 0}};
  const uint32_t d = line_in(12, 0x0040);
  const uint32_t e = line_in(12, 0x0041);
  const uint32_t f = line_in(12, 0x0042);
  const uint32_t g = line_in(12, 0x0043);
  add_fault(b, 0, d, 0, {}, {19});
  add_fault(b, 0, e, 0, {}, {20});
  add_fault(b, 1, f, 1, {256 + 1, 256 + 2});
  add_fault(b, 1, g, 0, {}, {256 + 3});
  b.host_read(0, d, 0, kReqScrub);
  b.host_read(0, e, 0, kReqHostRmw);
  b.host_read(1, f, 1);
  b.host_read(1, g, 0);
  b.settle();
  check_expected_drained(b, "transient");
  expect(b.records_.empty(), "transient: no record");
  expect(served_count(b, {0, d, 0}) == 1, "transient: a patrol-scrub CE is served");
  expect(served_count(b, {0, e, 0}) == 0, "transient: a partial-write CE is not a suspect");
  expect(served_count(b, {1, f, 1}) == 0, "transient: a UE event is not a suspect");
  expect(served_count(b, {1, g, 0}) == 1, "transient: a sideband transient is served");

  // A dropped transient is a new suspect when it fails again
  b.faults_[{0, d, 0}].transient = {19};
  b.host_read(0, d, 0);
  b.settle();
  expect(served_count(b, {0, d, 0}) == 2, "transient: a dropped word can be a suspect again");
  expect(b.records_.empty(), "transient: still no record");
  check_pulses(b, "transient");
}

// A verify read that is uncorrectable drops the suspect, and a changed pattern is not persistent
void scenario_verify_outcomes(Bench& b) {
  std::printf("ras-suspect: uncorrectable and changed verify reads\n");
  b.reset(true);
  b.configure(true, 0);
  b.region_profile_ = {{20, 0}, {21, 7}};
  const uint32_t u = line_in(20, 0x0100);
  const uint32_t m = line_in(21, 0x0200);
  add_fault(b, 0, u, 1, {256 + 3}, {}, {256 + 7});
  add_fault(b, 1, m, 0, {30}, {140});
  expect(b.decode({256 + 3, 256 + 7}, 0).status.ue, "bench: two check bits under profile 0 are uncorrectable");
  b.host_read(0, u, 1);
  b.host_read(1, m, 0);
  b.settle();
  check_expected_drained(b, "verify");
  expect(b.records_.empty(), "verify: UE and changed patterns give no record");
  expect(served_count(b, {0, u, 1}) == 1 && served_count(b, {1, m, 0}) == 1, "verify: both served once");

  // Both words fail the same way again and are now persistent
  b.host_read(0, u, 1);
  b.host_read(1, m, 0);
  b.settle();
  check_expected_drained(b, "verify");
  expect(records_for(b, 0, u, 1) == 1 && records_for(b, 1, m, 0) == 1, "verify: second round records both");
  check_pulses(b, "verify");
}

// A verify read whose event never comes drops its suspect after the bound, and the next suspect follows
void scenario_lost_event(Bench& b) {
  std::printf("ras-suspect: verify read without its event\n");
  b.reset(true);
  b.configure(true, 0);
  b.patrol_enable_ = false;
  b.region_profile_ = {};
  const Key first{0, line_in(30, 0x040), 0};
  const Key second{0, line_in(31, 0x080), 1};
  add_fault(b, 0, first.line, first.word, {17});
  add_fault(b, 0, second.line, second.word, {200});
  b.lose_verify_events_ = 1;
  b.host_read(0, first.line, first.word);
  b.host_read(0, second.line, second.word);
  b.settle();
  check_expected_drained(b, "lost event");
  expect(b.lose_verify_events_ == 0, "lost event: the first verify read lost its event");
  expect(records_for(b, 0, first.line, first.word) == 0, "lost event: no record without the verify event");
  expect(records_for(b, 0, second.line, second.word) == 1, "lost event: the next suspect is recorded");
  expect(b.lost_gaps_.size() == 1, "lost event: the next targeted scrub was seen after the bound");
  for (int64_t gap : b.lost_gaps_) std::printf("ras-suspect: next targeted scrub %lld cycles after the lost event\n", (long long)gap);

  // The dropped word is a new suspect on its next error and is recorded then
  b.host_read(0, first.line, first.word);
  b.settle();
  check_expected_drained(b, "lost event");
  expect(records_for(b, 0, first.line, first.word) == 1, "lost event: the word is recorded on its next error");
  check_pulses(b, "lost event");
  b.patrol_enable_ = true;
}

// Targeted scrubs of one region keep the programmed spacing
void scenario_rate(Bench& b) {
  std::printf("ras-suspect: rate limit per region\n");
  b.reset(true);
  const uint32_t rate = 3000;
  b.configure(true, rate);
  b.region_profile_ = {};
  std::vector<Key> keys;
  for (int k = 0; k < 4; k++) keys.push_back({0, line_in(9, 0x100 + 3 * k), 0});
  for (int k = 0; k < 2; k++) keys.push_back({0, line_in(10, 0x200 + k), 1});
  for (int k = 0; k < 2; k++) keys.push_back({1, line_in(9, 0x300 + k), 0});
  for (const Key& key : keys) add_fault(b, key.pc, key.line, key.word, {static_cast<int>(key.line & 0xff)});
  const int64_t start = b.cycle_;
  for (const Key& key : keys) b.host_read(key.pc, key.line, key.word);
  b.settle();
  check_expected_drained(b, "rate");
  expect(b.records_.size() == keys.size(), "rate: every word is recorded in the end");
  std::printf("ras-suspect: %zu records over %lld cycles at a rate of %u\n", b.records_.size(),
              (long long)(b.cycle_ - start), rate);
  expect(b.cycle_ - start >= 3 * static_cast<int64_t>(rate), "rate: four scrubs of one region span three intervals");
  check_pulses(b, "rate");
}

// A full table replaces its oldest waiting entry and keeps persistent words and the one in service
void scenario_replacement(Bench& b) {
  std::printf("ras-suspect: table replacement\n");
  b.reset(true);
  b.configure(true, 0);
  b.patrol_enable_ = false;
  b.region_profile_ = {};
  const Key persistent{0, line_in(40, 0x10), 0};
  add_fault(b, 0, persistent.line, 0, {44});
  b.host_read(0, persistent.line, 0);
  b.settle();
  expect(records_for(b, 0, persistent.line, 0) == 1, "replacement: the persistent word is recorded");

  // Hold the first suspect in service, then overfill the table
  b.stall_targeted_ = true;
  std::vector<Key> keys;
  for (int k = 0; k <= 10; k++) {
    keys.push_back({0, line_in(50 + k, 0x20 + k), k & 1});
    add_fault(b, 0, keys.back().line, keys.back().word, {}, {k + 1});
  }
  const size_t first = b.served_.size();
  b.host_read(0, keys[0].line, keys[0].word);
  for (int k = 0; k < 2000 && !b.presenting(); k++) b.step();
  expect(b.presenting(), "replacement: the first suspect is presented");
  for (int k = 1; k <= 10; k++) {
    b.host_read(0, keys[k].line, keys[k].word);
    b.run(3);
  }
  b.host_read(0, persistent.line, 0);
  b.run(20);
  b.stall_targeted_ = false;
  b.settle();

  // Entries 1 to 3 were the oldest waiting ones when entries 8 to 10 arrived
  std::vector<Key> want = {keys[0], keys[4], keys[5], keys[6], keys[7], keys[8], keys[9], keys[10]};
  std::vector<Key> got(b.served_.begin() + static_cast<long>(first), b.served_.end());
  expect(got == want, "replacement: service order after replacement");
  expect(served_count(b, persistent) == 1, "replacement: the persistent word stays known");

  // Nine newer persistent words push the first one out, so it is found again
  for (int k = 0; k < 9; k++) {
    const Key key{0, line_in(80 + k, 0x30), 0};
    add_fault(b, 0, key.line, 0, {100 + k});
    b.host_read(0, key.line, 0);
    b.settle();
  }
  b.host_read(0, persistent.line, 0);
  b.settle();
  expect(served_count(b, persistent) == 2 && records_for(b, 0, persistent.line, 0) == 2,
         "replacement: a word pushed out of the known list is recorded again");
  check_expected_drained(b, "replacement");
  b.patrol_enable_ = true;
}

// Reset with suspects in flight leaves an empty table
void scenario_reset(Bench& b) {
  std::printf("ras-suspect: reset in the middle\n");
  b.reset(true);
  b.configure(true, 0);
  b.region_profile_ = {{30, 7}};
  std::vector<Key> keys = {{0, line_in(30, 1), 0}, {0, line_in(30, 2), 1}, {1, line_in(30, 3), 0}};
  for (const Key& key : keys) add_fault(b, key.pc, key.line, key.word, {static_cast<int>(key.line & 0xff), 130});
  for (const Key& key : keys) b.host_read(key.pc, key.line, key.word);
  b.run(60);
  b.reset(false);
  b.configure(true, 0);
  const size_t served = b.served_.size();
  const size_t records = b.records_.size();
  bool quiet = true;
  for (int k = 0; k < 500; k++) {
    b.step();
    quiet = quiet && !b.presenting() && !b.record_presented();
  }
  expect(quiet, "reset: no targeted request or record after reset");
  expect(b.served_.size() == served && b.records_.size() == records, "reset: nothing served after reset");
  for (const Key& key : keys) b.host_read(key.pc, key.line, key.word);
  b.settle();
  check_expected_drained(b, "reset");
  for (const Key& key : keys) expect(records_for(b, key.pc, key.line, key.word) >= 1, "reset: recorded after reset");
}

// A disabled unit takes no suspects
void scenario_disabled(Bench& b) {
  std::printf("ras-suspect: disabled\n");
  b.reset(true);
  b.configure(false, 0);
  b.region_profile_ = {};
  add_fault(b, 0, line_in(70, 5), 0, {9});
  b.host_read(0, line_in(70, 5), 0);
  const size_t served = b.served_.size();
  b.run(2000);
  expect(b.served_.size() == served, "disabled: no targeted scrub");
  b.configure(true, 0);
  b.run(2000);
  expect(b.served_.size() == served, "disabled: an event seen while disabled is not kept");
}

// Busy patrol scrubbers and a slow port, with records of both PCs waiting at once
void scenario_stress(Bench& b) {
  std::printf("ras-suspect: busy maintenance port\n");
  b.reset(true);
  b.configure(true, 0);
  b.patrol_chance_ = 0.7;
  b.ready_chance_ = 0.3;
  b.record_ready_chance_ = 0.01;
  b.region_profile_ = {};
  tb::Rng rng(11);
  int persistent = 0;
  std::vector<Key> keys;
  for (int k = 0; k < 48; k++) {
    const Key key{k & 1, line_in(100 + k / 2, 0x40 + k), static_cast<int>(rng.range(0, 1))};
    const int position = static_cast<int>(rng.range(0, 287));
    if (rng.chance(0.6)) {
      add_fault(b, key.pc, key.line, key.word, {position});
      persistent++;
    } else {
      add_fault(b, key.pc, key.line, key.word, {}, {position});
    }
    keys.push_back(key);
  }
  for (size_t k = 0; k < keys.size(); k += 2) {
    b.host_read(keys[k].pc, keys[k].line, keys[k].word);
    b.host_read(keys[k + 1].pc, keys[k + 1].line, keys[k + 1].word);
    b.run(static_cast<int>(rng.range(100, 200)));
  }
  b.settle();
  check_expected_drained(b, "stress");
  // Every persistent word is recorded once unless the full table replaced it first
  const std::vector<Key>& evicted = b.model_.evicted_;
  int replaced = 0;
  for (const Key& key : keys) {
    const bool gone = std::find(evicted.begin(), evicted.end(), key) != evicted.end();
    replaced += gone;
    const int records = records_for(b, key.pc, key.line, key.word);
    const bool stuck = !b.faults_[key].stuck.empty();
    if (records != ((stuck && !gone) ? 1 : 0))
      fail("stress: pc %d line 0x%06x word %d has %d records (persistent %d, replaced %d)", key.pc, key.line,
           key.word, records, stuck, gone);
    checks++;
  }
  std::printf("ras-suspect: %zu records for %d persistent words, %d words replaced in a full table\n",
              b.records_.size(), persistent, replaced);
  check_pulses(b, "stress");
  b.patrol_chance_ = 0.05;
  b.ready_chance_ = 0.6;
  b.record_ready_chance_ = 0.5;
}

// A presented record stays on the port while another PC finds one
void scenario_record_hold(Bench& b) {
  std::printf("ras-suspect: records of two PCs\n");
  b.reset(true);
  b.configure(true, 0);
  b.region_profile_ = {};
  const Key first{0, line_in(200, 1), 0};
  const Key second{0, line_in(201, 2), 1};
  const Key third{1, line_in(202, 3), 0};
  add_fault(b, 0, first.line, first.word, {10});
  add_fault(b, 0, second.line, second.word, {20});
  add_fault(b, 1, third.line, third.word, {30});
  b.record_ready_chance_ = 1.0;
  b.host_read(0, first.line, first.word);
  b.settle();

  b.record_ready_chance_ = 0.0;
  b.host_read(0, second.line, second.word);
  for (int k = 0; k < 5000 && !b.record_presented(); k++) b.step();
  expect(b.record_presented() && b.record_pc() == 0, "hold: the second record of PC 0 is presented");
  b.host_read(1, third.line, third.word);
  bool held = true;
  for (int k = 0; k < 3000; k++) {
    b.step();
    held = held && b.record_presented() && b.record_pc() == 0;
  }
  expect(held, "hold: the record of PC 0 stays while PC 1 waits");
  b.record_ready_chance_ = 0.5;
  b.settle();
  check_expected_drained(b, "hold");
  expect(b.records_.size() == 3 && b.records_[1].pc == 0 && b.records_[2].pc == 1, "hold: records in order");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  bench.configure(false, 0);
  scenario_persistent(bench);
  scenario_transient(bench);
  scenario_verify_outcomes(bench);
  scenario_lost_event(bench);
  scenario_rate(bench);
  scenario_replacement(bench);
  scenario_reset(bench);
  scenario_disabled(bench);
  scenario_record_hold(bench);
  scenario_stress(bench);
  for (int pc = 0; pc < kPcs; pc++) {
    char what[96];
    std::snprintf(what, sizeof(what), "patrol scrubs of pc %d kept flowing (%d taken)", pc, bench.patrol_served_[pc]);
    expect(bench.patrol_served_[pc] > 20, what);
  }
  lk::write_coverage("ras-suspect");
  std::printf("ras-suspect: %d checks, %d failures, %lld cycles\n", checks, failures, (long long)bench.cycle_);
  std::printf("ras-suspect: %s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
