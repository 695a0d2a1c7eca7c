// Check-column cache testbench
#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vlk_cbcache.h"
#include "common.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace cbcache {
namespace {

// Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
bool stop_on_fail() {
  static const bool stop = [] {
    const char* value = std::getenv("LK_STOP_ON_FAIL");
    return value != nullptr && std::strcmp(value, "1") == 0;
  }();
  return stop;
}

constexpr int kLines = 64;
constexpr int kWays = 4;
constexpr int kSets = 16;
constexpr int kReservedEntries = 4;
constexpr int kDepth = 10;
constexpr int kFillLag = 3;
constexpr int kDecode = 2;
constexpr int kMaxUsers = 24;
constexpr int kPoisonBits[3] = {192, 216, 240};
constexpr int64_t kWatchdog = 20000;
constexpr int64_t kInvalidateLimit = 4000;
constexpr int64_t kDrainLimit = 50000;

// 256-bit column payload and 192-bit slot, bit k in word k / 64
struct Column {
  std::array<uint64_t, 4> w{};
  bool bit(int k) const { return (w[k >> 6] >> (k & 63)) & 1u; }
  void set(int k, bool v) {
    const uint64_t mask = uint64_t{1} << (k & 63);
    w[k >> 6] = v ? (w[k >> 6] | mask) : (w[k >> 6] & ~mask);
  }
  bool operator==(const Column& o) const { return w == o.w; }
  std::string hex() const {
    char buf[4 * 17 + 1];
    for (int k = 0; k < 4; k++) std::snprintf(buf + 16 * k, 17, "%016llx", (unsigned long long)w[3 - k]);
    return buf;
  }
};

struct Slot {
  std::array<uint64_t, 3> w{};
  bool bit(int k) const { return (w[k >> 6] >> (k & 63)) & 1u; }
  void set(int k, bool v) {
    const uint64_t mask = uint64_t{1} << (k & 63);
    w[k >> 6] = v ? (w[k >> 6] | mask) : (w[k >> 6] & ~mask);
  }
  bool operator==(const Slot& o) const { return w == o.w; }
  std::string hex() const {
    char buf[3 * 17 + 1];
    for (int k = 0; k < 3; k++) std::snprintf(buf + 16 * k, 17, "%016llx", (unsigned long long)w[2 - k]);
    return buf;
  }
};

// Lay out a class-c slot as 32c bits per word in ascending slot order, word 0 in the low half
int word_bits(int cls) { return 32 * cls; }
int column_slots(int cls) { return cls == 1 ? 4 : cls == 2 ? 2 : 1; }

Slot extract(int cls, int slot, const Column& column) {
  Slot result;
  const int width = word_bits(cls);
  const int base = 2 * width * slot;
  for (int word = 0; word < 2; word++)
    for (int k = 0; k < width; k++) result.set(96 * word + k, column.bit(base + word * width + k));
  return result;
}

void place(int cls, int slot, const Slot& data, Column& column) {
  const int width = word_bits(cls);
  const int base = 2 * width * slot;
  for (int word = 0; word < 2; word++)
    for (int k = 0; k < width; k++) column.set(base + word * width + k, data.bit(96 * word + k));
}

// Logical content of one check column as the cache should hold it
struct ColumnState {
  Column data;
  std::array<bool, 4> poison{};
  bool landed = false;
  bool retry_pending = false;
  int64_t fill_issued_at = -1;
  bool waiting_reissue = false;
  bool held_poisoned = false;
  bool refilled_after_poison = false;
  int64_t dropped_at = -1;
  bool dirty = false;
};

// Encode a writeback, with poisoned slots inverted and a class-3 flag in three copies
Column encode(int cls, const ColumnState& state) {
  Column out = state.data;
  const int width = word_bits(cls);
  for (int slot = 0; slot < column_slots(cls); slot++) {
    if (!state.poison[slot]) continue;
    for (int k = 0; k < 2 * width; k++) out.set(2 * width * slot + k, !out.bit(2 * width * slot + k));
  }
  if (cls == 3) {
    for (int k = 192; k < 256; k++) out.set(k, false);
    for (int bit : kPoisonBits) out.set(bit, state.poison[0]);
  }
  return out;
}

int fold_set(uint32_t addr) {
  int set = 0;
  for (int part = 0; part < 6; part++) set ^= (addr >> (4 * part)) & 0xf;
  return set;
}

enum class Kind { kRead, kFullWrite, kPartialWrite };
enum class Phase { kLookup, kWaitRead, kWaitWrite, kInFlight, kDone };

struct User {
  int id = 0;
  Kind kind = Kind::kRead;
  uint32_t col = 0;
  int slot = 0;
  int line = -1;
  Phase phase = Phase::kLookup;
  int64_t ready_at = 0;
  bool old_poison = false;
  int replays = 0;
};

struct CbEntry {
  bool fill = true;
  uint32_t col = 0;
  int line = 0;
  int64_t ready_at = 0;
  bool retry = false;
  bool in_flight = false;
  int64_t order = 0;
};

enum class EventKind { kAccess, kReadCheck, kComplete, kFillLand, kWbCheck };

struct Event {
  EventKind kind;
  bool write = false;
  int user = -1;
  int entry = -1;
  Slot expect_data;
  bool expect_poison = false;
  bool expect_held = false;
  Column expect_column;
  Column fill_data;
  bool fill_ue = false;
  bool fill_retry = false;
  int line = 0;
  uint32_t col = 0;
};

enum Group { kSlotReads, kWritebacks, kLookups, kProgress, kPins, kInvalidate, kAssertions, kCoverage, kGroups };
const char* const kGroupNames[kGroups] = {"slot accesses", "writebacks",  "lookups and requests", "progress",
                                          "pins and idle", "invalidate",  "RTL assertions",       "coverage"};

int row_of(uint32_t addr) { return int(addr >> 10); }

class Bench {
 public:
  Bench(uint64_t seed, int64_t cycles, int argc, char** argv)
      : seed_(seed), cycles_(cycles), rng_(seed), context_(new VerilatedContext) {
    context_->commandArgs(argc, argv);
    context_->randSeed(int(seed % 1000000) + 1);
    context_->errorLimit(stop_on_fail() ? 1 : 1000000);
    context_->assertOn(false);
    top_.reset(new Vlk_cbcache(context_.get(), "top"));
  }

  ~Bench() { top_->final(); }

  void run() {
    std::printf("seed %llu: start, %lld cycles of traffic in 3 phases\n", (unsigned long long)seed_,
                (long long)cycles_);
    make_columns();
    reset();
    for (int phase = 0; phase < 3 && !stop_; phase++) {
      traffic(cycles_ / 3);
      drain_and_flush(phase);
    }
    finish();
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

 private:
  // Make a few crowded sets and some spread columns, each with its own class
  void make_columns() {
    std::vector<int> crowded = {int(rng_.range(0, kSets - 1))};
    while (crowded.size() < 3) {
      const int set = int(rng_.range(0, kSets - 1));
      if (std::find(crowded.begin(), crowded.end(), set) == crowded.end()) crowded.push_back(set);
    }
    for (int set : crowded) {
      int count = 0;
      while (count < 7) {
        const uint32_t addr = uint32_t(rng_.next() & 0xffffff);
        if (fold_set(addr) != set || class_.count(addr)) continue;
        add_column(addr);
        count++;
      }
    }
    for (int k = 0; k < 10; k++) {
      const uint32_t addr = uint32_t(rng_.next() & 0xffffff);
      if (!class_.count(addr)) add_column(addr);
    }
  }

  void add_column(uint32_t addr) {
    class_[addr] = int(rng_.range(1, 3));
    Column stored;
    for (auto& word : stored.w) word = rng_.next();
    stack_[addr] = stored;
    columns_.push_back(addr);
  }

  // Count a failure and print the first few of each group
  void fail(Group group, const char* fmt, ...) {
    char buf[512];
    va_list args;
    va_start(args, fmt);
    std::vsnprintf(buf, sizeof(buf), fmt, args);
    va_end(args);
    errors_[group]++;
    if (errors_[group] <= 5) std::printf("seed %llu: FAIL at cycle %lld (%s): %s\n", (unsigned long long)seed_,
                                         (long long)now_, kGroupNames[group], buf);
    if (errors_[group] > 200) stop_ = true;
    if (stop_on_fail()) {
      std::printf("cbcache: stopped at the first failure\n");
      std::fflush(stdout);
      std::exit(1);
    }
  }

  // Hold reset for four cycles
  void reset() {
    top_->clk_i = 0;
    top_->rst_ni = 0;
    context_->assertOn(true);
    clear_inputs();
    for (int k = 0; k < 4; k++) {
      top_->eval();
      context_->timeInc(1);
      top_->clk_i = 1;
      top_->eval();
      context_->timeInc(1);
      top_->clk_i = 0;
    }
    top_->rst_ni = 1;
    top_->eval();
  }

  void clear_inputs() {
    top_->lookup_valid_i = 0;
    top_->lookup_nofill_i = 0;
    top_->cb_req_ready_i = 0;
    top_->fill_issue_valid_i = 0;
    top_->fill_valid_i = 0;
    top_->access_valid_i = 0;
    top_->access_write_i = 0;
    top_->access_poison_i = 0;
    top_->wb_read_valid_i = 0;
    top_->unpin_valid_i = 0;
    top_->flush_i = 0;
    top_->inval_valid_i = 0;
    top_->inval_row_i = 0;
    top_->inval_class_i = 1;
  }

  // Decide and drive this cycle's inputs, then take the edge
  void step() {
    clear_inputs();
    top_->flush_i = flushing_;
    // Sample the registered outputs, and expect no idle report while work is outstanding
    const uint64_t read_ok = top_->read_ok_o;
    const uint64_t write_ok = top_->write_ok_o;
    const Column wb_data = read_column(top_->wb_read_data_o);
    const bool held = top_->access_held_o;
    const bool out_poison = top_->access_poison_o;
    const Slot out_slot = read_slot(top_->access_rdata_o);
    const bool clean = top_->flush_done_o;
    if (clean) check_clean();
    if (top_->idle_o) {
      int pinned = 0;
      for (int count : pins_) pinned += count;
      if (pinned || !entries_.empty() || !expected_fills_.empty())
        fail(kPins, "idle with %d pins and %zu requests outstanding", pinned, entries_.size() + expected_fills_.size());
    }

    // Collect the events due in this cycle
    std::vector<Event> events;
    auto due = pending_.find(now_);
    if (due != pending_.end()) {
      events = std::move(due->second);
      pending_.erase(due);
    }

    // Check results registered in the last cycle
    for (const Event& event : events) {
      if (event.kind == EventKind::kReadCheck) check_read(event, held, out_poison, out_slot);
      if (event.kind == EventKind::kWbCheck) check_writeback(event, wb_data);
    }

    // Land fills before the slot access of this cycle, which must see them
    for (const Event& event : events) {
      if (event.kind == EventKind::kFillLand) land_fill(event);
    }

    // Present the slot access of this cycle and finish decoded reads
    int unpin_mask = 0;
    int unpin_lines[2] = {0, 0};
    const Event* write_access = nullptr;
    for (const Event& event : events) {
      if (event.kind == EventKind::kAccess) {
        User& user = users_[event.user];
        top_->access_valid_i = 1;
        top_->access_line_i = user.line;
        top_->access_slot_i = user.slot;
        if (!event.write) {
          const ColumnState& state = model_[user.col];
          Event check{EventKind::kReadCheck};
          check.user = user.id;
          check.expect_held = state.landed;
          check.expect_data = extract(class_[user.col], user.slot, state.data);
          check.expect_poison = state.poison[user.slot];
          if (fill_landed_now_.count(user.col)) cover_["read in the cycle its fill lands"]++;
          if (recent_write(user.line)) cover_["read of a slot write still in the delay pipe"]++;
          pending_[now_ + 1].push_back(check);
        } else {
          write_access = &event;
        }
      }
      if (event.kind == EventKind::kComplete) {
        User& user = users_[event.user];
        if (user.kind == Kind::kRead) {
          unpin_mask |= 2;
          unpin_lines[1] = user.line;
          release(user);
        } else {
          user.phase = Phase::kWaitWrite;
        }
      }
    }
    fill_landed_now_.clear();

    // Pick this cycle's column command
    wb_line_now_ = -1;
    const int command = pick_command(read_ok, write_ok);
    if (command >= 0) issue_user(users_[command]);
    else if (command < -1) issue_entry(-command - 2);

    // Apply the slot write after any writeback read of this cycle
    if (write_access) {
      User& user = users_[write_access->user];
      ColumnState& state = model_[user.col];
      place(class_[user.col], user.slot, write_access->expect_data, state.data);
      state.poison[user.slot] = write_access->expect_poison;
      state.dirty = true;
      if (clean) cover_["clean report dropped by a slot write"]++;
      top_->access_write_i = 1;
      write_slot(top_->access_wdata_i, write_access->expect_data);
      top_->access_poison_i = write_access->expect_poison;
      recent_writes_.push_back({now_, user.line});
      unpin_mask |= 1;
      unpin_lines[0] = user.line;
      release(user);
    }
    top_->unpin_valid_i = unpin_mask;
    top_->unpin_line_i = (unpin_lines[1] << 6) | unpin_lines[0];

    // Take requests into the reserved entries
    const bool take = int(entries_.size()) < kReservedEntries && rng_.chance(0.7);
    top_->cb_req_ready_i = take;

    // Present the oldest waiting lookup, also while its column is being invalidated
    User* head = nullptr;
    if (!lookups_.empty()) {
      head = &users_[lookups_.front()];
      top_->lookup_valid_i = 1;
      top_->lookup_addr_i = head->col;
      top_->lookup_class_i = class_[head->col];
    }

    // Start an invalidate of a held column's slot now and then, and hold it until it is accepted
    if (!inval_pending_ && !flushing_ && rng_.chance(0.002)) start_invalidate();
    const bool head_in_range = head && inval_pending_ && in_range(head->col);
    if (inval_pending_) {
      top_->inval_valid_i = 1;
      top_->inval_row_i = inval_row_;
      top_->inval_class_i = inval_class_;
    }

    // Settle the handshakes, then take the edge
    top_->eval();

    // Expect wb_wait_o only in the cycle after a lookup was held on a set whose ways are all taken
    const bool wait_seen = top_->wb_wait_o;
    if (wait_seen && !(head_held_ && set_full_)) fail(kLookups, "wb_wait_o without a lookup held on a full set");
    if (wait_seen) cover_["lookup waits for a victim writeback"]++;
    if (wait_seen && wb_in_set_) cover_["lookup waits for an accepted writeback"]++;
    head_held_ = head && !top_->lookup_ready_o;
    set_full_ = head_held_ && set_full(fold_set(head->col));
    wb_in_set_ = head_held_ && writeback_in_set(fold_set(head->col));

    if (take && top_->cb_req_valid_o) accept_request(top_->cb_req_o);
    if (inval_pending_ && top_->inval_ready_o) invalidate();
    if (inval_pending_ && now_ - inval_since_ > kInvalidateLimit) {
      fail(kInvalidate, "invalidate of rows %d to %d not accepted in %lld cycles", inval_row_,
           inval_row_ + inval_rows() - 1, (long long)kInvalidateLimit);
      inval_pending_ = false;
    }
    if (head_in_range) {
      if (top_->lookup_ready_o) fail(kInvalidate, "lookup of column %06x accepted while its slot is being invalidated", head->col);
      else cover_["lookup held by a pending invalidate"]++;
    }
    if (head && flushing_ && top_->lookup_ready_o) cover_["lookup accepted during a flush"]++;
    if (head) {
      if (top_->lookup_ready_o) {
        lookup_done(*head, top_->lookup_line_o, top_->lookup_hit_o);
        lookups_.pop_front();
      } else {
        cover_["lookup held by backpressure"]++;
      }
    }
    flush_done_ = top_->flush_done_o;
    idle_ = top_->idle_o;

    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    now_++;
    while (!recent_writes_.empty() && recent_writes_.front().first < now_ - kFillLag - 1) recent_writes_.pop_front();

    if (now_ - progress_ > kWatchdog) {
      fail(kProgress, "no progress for %lld cycles (%zu lookups waiting, %zu users, %zu entries)",
           (long long)kWatchdog, lookups_.size(), active_, entries_.size());
      stop_ = true;
    }
  }

  int inval_rows() const { return inval_class_ == 1 ? 4 : inval_class_ == 2 ? 8 : 16; }

  bool in_range(uint32_t col) const {
    return ((row_of(col) - inval_row_) & 0x3fff) < inval_rows();
  }

  bool set_full(int set) const {
    for (int way = 0; way < kWays; way++)
      if (!line_col_.count(set * kWays + way)) return false;
    return true;
  }

  bool writeback_in_set(int set) const {
    for (const CbEntry& entry : entries_)
      if (!entry.fill && entry.line / kWays == set) return true;
    return false;
  }

  // Pick the slot of a held column, or of any column, with a random class
  void start_invalidate() {
    uint32_t col = columns_[rng_.range(0, int64_t(columns_.size()) - 1)];
    if (!col_line_.empty() && rng_.chance(0.8)) {
      auto it = col_line_.begin();
      std::advance(it, rng_.range(0, int64_t(col_line_.size()) - 1));
      col = it->first;
    }
    inval_class_ = int(rng_.range(1, 3));
    inval_row_ = (row_of(col) - int(rng_.range(0, inval_rows() - 1))) & 0x3fff;
    inval_pending_ = true;
    inval_since_ = now_;
  }

  // Expect no line of the slot to be in use, and forget the slot's lines and their unwritten slots
  void invalidate() {
    inval_pending_ = false;
    cover_["invalidate accepted"]++;
    std::vector<uint32_t> dropped;
    for (const auto& item : col_line_)
      if (in_range(item.first)) dropped.push_back(item.first);
    for (uint32_t col : dropped) {
      const int line = col_line_[col];
      ColumnState& state = model_[col];
      if (pins_[line] != 0) fail(kInvalidate, "line %d of column %06x dropped with %d pins", line, col, pins_[line]);
      if (!state.landed) fail(kInvalidate, "line %d of column %06x dropped before its fill landed", line, col);
      for (const CbEntry& entry : entries_)
        if (entry.line == line) fail(kInvalidate, "line %d of column %06x dropped with a request queued", line, col);
      if (state.dirty) cover_["invalidate dropped a dirty column"]++;
      state = ColumnState{};
      line_col_.erase(line);
      col_line_.erase(col);
    }
    if (!dropped.empty()) cover_["invalidate dropped a held column"]++;
  }

  bool recent_write(int line) const {
    for (const auto& write : recent_writes_)
      if (write.second == line && write.first >= now_ - kFillLag) return true;
    return false;
  }

  // Expect a clean report only with no dirty column and no writeback outstanding
  void check_clean() {
    for (const auto& item : model_)
      if (item.second.dirty) fail(kWritebacks, "flush_done_o high while column %06x is dirty", item.first);
    for (const CbEntry& entry : entries_)
      if (!entry.fill) fail(kWritebacks, "flush_done_o high with the writeback of line %d outstanding", entry.line);
    if (active_ > 0) cover_["clean report during traffic"]++;
  }

  // Pick one column command per cycle among the users and reserved entries that may issue
  int pick_command(uint64_t read_ok, uint64_t write_ok) {
    if (!rng_.chance(0.8)) return -1;
    std::vector<int> ready;
    for (int id : active_users_) {
      const User& user = users_[id];
      if (user.ready_at > now_) continue;
      if (user.phase == Phase::kWaitRead && ((read_ok >> user.line) & 1)) ready.push_back(id);
      if (user.phase == Phase::kWaitWrite && ((write_ok >> user.line) & 1)) ready.push_back(id);
    }
    for (size_t k = 0; k < entries_.size(); k++) {
      const CbEntry& entry = entries_[k];
      if (entry.in_flight || entry.ready_at > now_) continue;
      bool older = false;
      for (const CbEntry& other : entries_)
        if (other.col == entry.col && other.order < entry.order) older = true;
      if (!older) ready.push_back(-int(k) - 2);
    }
    if (ready.empty()) return -1;
    return ready[rng_.range(0, int64_t(ready.size()) - 1)];
  }

  // Issue a user, checking that the cache allowed it, and schedule its slot access
  void issue_user(User& user) {
    const int cls = class_[user.col];
    const ColumnState& state = model_[user.col];
    const bool dropped_now = state.waiting_reissue && state.dropped_at == now_;
    if (user.phase == Phase::kWaitRead && !state.landed &&
        (state.fill_issued_at < 0 || now_ < state.fill_issued_at + kFillLag ||
         (state.waiting_reissue && !dropped_now)))
      fail(kSlotReads, "read_ok let user %d (line %d, column %06x, retry %d) issue %lld cycles after its fill",
           user.id, user.line, user.col, int(state.retry_pending), (long long)(now_ - state.fill_issued_at));
    if (user.phase == Phase::kWaitWrite && !state.landed)
      fail(kSlotReads, "write_ok let user %d issue before its fill landed", user.id);
    Event access{EventKind::kAccess};
    access.user = user.id;
    if (user.phase == Phase::kWaitWrite) {
      access.write = true;
      Slot data;
      for (int word = 0; word < 2; word++)
        for (int k = 0; k < word_bits(cls); k++) data.set(96 * word + k, rng_.chance(0.5));
      access.expect_data = data;
      access.expect_poison = (user.kind == Kind::kPartialWrite && user.old_poison) || rng_.chance(0.04);
      if (access.expect_poison) cover_["slot written poisoned"]++;
      if (user.kind == Kind::kPartialWrite) cover_["partial write"]++;
    }
    user.phase = Phase::kInFlight;
    pending_[now_ + kDepth].push_back(access);
  }

  // Issue a fill with a chance of an uncorrectable read, or a writeback that reads the line now
  void issue_entry(int index) {
    CbEntry& entry = entries_[index];
    if (entry.fill) {
      top_->fill_issue_valid_i = 1;
      top_->fill_issue_line_i = entry.line;
      model_[entry.col].fill_issued_at = now_;
      model_[entry.col].waiting_reissue = false;
      entry.in_flight = true;
      Event land{EventKind::kFillLand};
      land.entry = index;
      land.line = entry.line;
      land.col = entry.col;
      land.fill_retry = entry.retry;
      land.fill_ue = rng_.chance(entry.retry ? 0.3 : 0.08);
      land.fill_data = stack_[entry.col];
      if (land.fill_ue)
        for (int k = 0; k < 6; k++) land.fill_data.set(int(rng_.range(0, 255)), rng_.chance(0.5));
      pending_[now_ + kDepth + kFillLag].push_back(land);
      return;
    }
    if (!mapped(entry.line, entry.col)) fail(kWritebacks, "writeback of line %d issues after the line left column %06x",
                                             entry.line, entry.col);
    top_->wb_read_valid_i = 1;
    top_->wb_read_line_i = entry.line;
    wb_line_now_ = entry.line;
    ColumnState& state = model_[entry.col];
    Event check{EventKind::kWbCheck};
    check.col = entry.col;
    check.line = entry.line;
    check.expect_column = encode(class_[entry.col], state);
    pending_[now_ + 1].push_back(check);
    stack_[entry.col] = check.expect_column;
    state.dirty = false;
    writebacks_++;
    progress_ = now_;
    entries_.erase(entries_.begin() + index);
  }

  // Land a fill, or drop its first uncorrectable read and repeat it
  void land_fill(const Event& event) {
    top_->fill_valid_i = 1;
    top_->fill_line_i = event.line;
    top_->fill_retry_i = event.fill_retry;
    top_->fill_ue_i = event.fill_ue;
    write_column(top_->fill_data_i, event.fill_data);
    progress_ = now_;
    int index = -1;
    for (size_t k = 0; k < entries_.size(); k++)
      if (entries_[k].fill && entries_[k].line == event.line && entries_[k].in_flight) index = int(k);
    ColumnState& state = model_[event.col];
    if (event.fill_ue && !event.fill_retry) {
      cover_["fill repeated after an uncorrectable read"]++;
      state.retry_pending = true;
      state.waiting_reissue = true;
      state.dropped_at = now_;
      entries_[index].in_flight = false;
      entries_[index].retry = true;
      entries_[index].ready_at = now_ + rng_.range(1, 20);
      return;
    }
    const int cls = class_[event.col];
    state.data = event.fill_data;
    state.poison = {};
    state.refilled_after_poison = state.held_poisoned && !event.fill_ue;
    state.held_poisoned = event.fill_ue;
    if (event.fill_ue) {
      state.poison = {true, true, true, true};
      cover_["column held poisoned"]++;
    } else if (cls == 3) {
      int votes = 0;
      for (int bit : kPoisonBits) votes += event.fill_data.bit(bit);
      state.poison[0] = votes >= 2;
      if (state.poison[0]) cover_["class-3 poison restored from its copies"]++;
    }
    state.landed = true;
    state.retry_pending = false;
    fill_landed_now_[event.col] = true;
    entries_.erase(entries_.begin() + index);
  }

  // Compare a slot read with the model, and replay it when its column is not held
  void check_read(const Event& event, bool held, bool poison, const Slot& data) {
    User& user = users_[event.user];
    slot_reads_++;
    if (held != event.expect_held) {
      fail(kSlotReads, "user %d read of column %06x slot %d: held %d, expected %d", user.id, user.col, user.slot,
           held, event.expect_held);
    }
    if (!held) {
      if (!model_[user.col].retry_pending) fail(kSlotReads, "user %d replayed without a repeated fill", user.id);
      cover_["read replayed behind a repeated fill"]++;
      if (++user.replays > 1) fail(kSlotReads, "user %d replayed %d times", user.id, user.replays);
      user.phase = Phase::kWaitRead;
      return;
    }
    if (poison != event.expect_poison)
      fail(kSlotReads, "user %d column %06x slot %d: poison %d, expected %d", user.id, user.col, user.slot, poison,
           event.expect_poison);
    if (!(data == event.expect_data))
      fail(kSlotReads, "user %d column %06x class %d slot %d: read %s, expected %s", user.id, user.col,
           class_[user.col], user.slot, data.hex().c_str(), event.expect_data.hex().c_str());
    if (poison) cover_["poisoned slot read"]++;
    if (!poison && model_[user.col].refilled_after_poison) cover_["clean slot read after a poisoned column came back"]++;
    user.old_poison = poison;
    Event complete{EventKind::kComplete};
    complete.user = user.id;
    pending_[now_ + kDecode].push_back(complete);
  }

  // Compare a writeback with the model
  void check_writeback(const Event& event, const Column& data) {
    if (!(data == event.expect_column))
      fail(kWritebacks, "writeback of column %06x from line %d: %s, expected %s", event.col, event.line,
           data.hex().c_str(), event.expect_column.hex().c_str());
  }

  bool mapped(int line, uint32_t col) const {
    auto found = line_col_.find(line);
    return found != line_col_.end() && found->second == col;
  }

  // Check a hit against the lines held, and a miss against the pins and unwritten slots of the line it takes
  void lookup_done(User& user, int line, bool hit) {
    progress_ = now_;
    user.line = line;
    if (last_lookup_at_ == now_ - 1) {
      if (line == last_lookup_line_) cover_["lookups of one line in consecutive cycles"]++;
      else if (line / kWays == last_lookup_line_ / kWays) cover_["lookups of one set in consecutive cycles"]++;
      if (hit && line == last_lookup_line_ && !last_lookup_hit_) cover_["hit on the line that the last lookup allocated"]++;
    }
    if (hit && !model_[user.col].landed) cover_["hit on a line whose fill has not landed"]++;
    last_lookup_at_ = now_;
    last_lookup_line_ = line;
    last_lookup_hit_ = hit;
    if (line < 0 || line >= kLines || line / kWays != fold_set(user.col)) {
      fail(kLookups, "column %06x got line %d outside its set %d", user.col, line, fold_set(user.col));
    }
    auto resident = col_line_.find(user.col);
    if (hit) {
      hits_++;
      if (resident == col_line_.end() || resident->second != line)
        fail(kLookups, "column %06x hit line %d but is not held there", user.col, line);
      for (const CbEntry& entry : entries_)
        if (!entry.fill && entry.line == line) cover_["lookup reclaimed a line awaiting writeback"]++;
      if (line == wb_line_now_) cover_["reclaim in the cycle of the writeback read"]++;
    } else {
      misses_++;
      if (resident != col_line_.end()) fail(kLookups, "column %06x missed while held in line %d", user.col, resident->second);
      if (pins_[line] != 0) fail(kPins, "line %d reallocated with %d pins", line, pins_[line]);
      auto old = line_col_.find(line);
      if (old != line_col_.end()) {
        if (model_[old->second].dirty)
          fail(kWritebacks, "line %d reallocated while column %06x has unwritten slots", line, old->second);
        col_line_.erase(old->second);
      }
      line_col_[line] = user.col;
      col_line_[user.col] = line;
      ColumnState& state = model_[user.col];
      state.landed = false;
      state.retry_pending = false;
      state.fill_issued_at = -1;
      expected_fills_.push_back({user.col, line});
    }
    pins_[line]++;
    user.phase = user.kind == Kind::kFullWrite ? Phase::kWaitWrite : Phase::kWaitRead;
    user.ready_at = now_ + 1;
    active_users_.push_back(user.id);
  }

  // Take a request into a reserved entry, expecting fills in lookup order and writebacks of held lines
  void accept_request(uint64_t request) {
    // sched_req_t from its low end: ccol 11, new_profile 3, profile 3, buf_idx 6, tag 6, port 3, addr 24, kind 4
    constexpr int kTagLsb = 11 + 3 + 3 + 6;
    constexpr int kAddrLsb = kTagLsb + 6 + 3;
    constexpr int kKindLsb = kAddrLsb + 24;
    const int kind = int((request >> kKindLsb) & 0xf);
    const uint32_t addr = uint32_t((request >> kAddrLsb) & 0xffffff);
    const int line = int((request >> kTagLsb) & 0x3f);
    if ((request & 0x7ff) != 0) fail(kLookups, "request carries a check-column reference");
    CbEntry entry;
    entry.col = addr;
    entry.line = line;
    entry.order = order_++;
    entry.ready_at = now_ + rng_.range(1, 40);
    if (kind == 3) {
      entry.fill = true;
      if (expected_fills_.empty() || expected_fills_.front().first != addr || expected_fills_.front().second != line) {
        fail(kLookups, "unexpected fill request for column %06x line %d", addr, line);
      } else {
        expected_fills_.pop_front();
      }
    } else if (kind == 4) {
      entry.fill = false;
      if (!mapped(line, addr)) fail(kLookups, "writeback request for column %06x names line %d", addr, line);
      for (const CbEntry& other : entries_)
        if (!other.fill && other.line == line) fail(kLookups, "second writeback queued for line %d", line);
      if (!flushing_) cover_["writeback of a dirty victim"]++;
      else cover_["writeback requested during a flush"]++;
    } else {
      fail(kLookups, "request kind %d", kind);
      return;
    }
    entries_.push_back(entry);
  }

  // Finish a user and drop its pin
  void release(User& user) {
    if (pins_[user.line] <= 0) fail(kPins, "bench unpins line %d below zero", user.line);
    pins_[user.line]--;
    user.phase = Phase::kDone;
    active_users_.erase(std::find(active_users_.begin(), active_users_.end(), user.id));
    active_--;
    completed_++;
    progress_ = now_;
  }

  // Create a read, full write or partial write of a random slot
  void new_user() {
    User user;
    user.id = int(users_.size());
    user.col = columns_[rng_.range(0, int64_t(columns_.size()) - 1)];
    // Follow the last user's column or set now and then, so that lookups of one line and of one set meet
    // in consecutive cycles
    if (!users_.empty()) {
      const uint32_t last = users_.back().col;
      const int choice = int(rng_.range(0, 99));
      if (choice < 15) {
        user.col = last;
      } else if (choice < 30) {
        std::vector<uint32_t> same_set;
        for (uint32_t col : columns_)
          if (col != last && fold_set(col) == fold_set(last)) same_set.push_back(col);
        if (!same_set.empty()) user.col = same_set[rng_.range(0, int64_t(same_set.size()) - 1)];
      }
    }
    user.slot = int(rng_.range(0, column_slots(class_[user.col]) - 1));
    const int choice = int(rng_.range(0, 99));
    user.kind = choice < 50 ? Kind::kRead : choice < 80 ? Kind::kFullWrite : Kind::kPartialWrite;
    users_.push_back(user);
    lookups_.push_back(user.id);
    active_++;
  }

  // Run random traffic and report progress
  void traffic(int64_t cycles) {
    const int64_t end = now_ + cycles;
    const int64_t report = std::max<int64_t>(cycles / 4, 1);
    while (now_ < end && !stop_) {
      if (int(active_) < kMaxUsers && rng_.chance(0.6)) new_user();
      // Open and close flush windows under traffic, as the idle writeback does when traffic pauses
      if (rng_.chance(flushing_ ? 0.01 : 0.002)) flushing_ = !flushing_;
      step();
      if ((now_ % report) == 0)
        std::printf("seed %llu: cycle %lld, %lld users done, %lld hits, %lld misses, %lld writebacks\n",
                    (unsigned long long)seed_, (long long)now_, (long long)completed_, (long long)hits_,
                    (long long)misses_, (long long)writebacks_);
    }
  }

  // Let every user finish, flush, and expect every column written back and no pin left
  void drain_and_flush(int phase) {
    const int64_t start = now_;
    while (active_ > 0 && !stop_ && now_ - start < kDrainLimit) step();
    if (active_ > 0) {
      fail(kProgress, "%zu users still active after draining", active_);
      return;
    }
    // Sample the clean report again, because the last user's slot write may follow the last sample
    flushing_ = true;
    flush_done_ = false;
    while (!flush_done_ && !stop_ && now_ - start < kDrainLimit) step();
    flushing_ = false;
    if (!flush_done_) {
      fail(kProgress, "flush not done after %lld cycles", (long long)(now_ - start));
      return;
    }
    cover_["flush"]++;
    for (const auto& item : model_)
      if (item.second.dirty) fail(kWritebacks, "column %06x still dirty after the flush", item.first);
    while (!entries_.empty() && !stop_ && now_ - start < kDrainLimit) step();
    for (int k = 0; k < 8 && !stop_; k++) step();
    if (!idle_) fail(kPins, "not idle after the flush (pins or requests left)");
    for (int line = 0; line < kLines; line++)
      if (pins_[line] != 0) fail(kPins, "bench holds %d pins on line %d", pins_[line], line);
    std::printf("seed %llu: phase %d flushed at cycle %lld after %lld cycles, idle %d\n", (unsigned long long)seed_,
                phase, (long long)now_, (long long)(now_ - start), int(idle_));
  }

  // Check assertions and coverage, and count each check group once per seed
  void finish() {
    const int assertion_errors = context_->errorCount();
    if (assertion_errors) fail(kAssertions, "%d RTL assertion failures", assertion_errors);
    const char* const required[] = {"lookup held by backpressure",
                                    "reclaim in the cycle of the writeback read",
                                    "writeback of a dirty victim",
                                    "lookup reclaimed a line awaiting writeback",
                                    "fill repeated after an uncorrectable read",
                                    "column held poisoned",
                                    "read replayed behind a repeated fill",
                                    "poisoned slot read",
                                    "slot written poisoned",
                                    "partial write",
                                    "read in the cycle its fill lands",
                                    "read of a slot write still in the delay pipe",
                                    "clean slot read after a poisoned column came back",
                                    "flush",
                                    "lookup waits for a victim writeback",
                                    "invalidate accepted",
                                    "invalidate dropped a held column",
                                    "invalidate dropped a dirty column",
                                    "lookup held by a pending invalidate",
                                    "lookups of one line in consecutive cycles",
                                    "lookups of one set in consecutive cycles",
                                    "hit on the line that the last lookup allocated",
                                    "hit on a line whose fill has not landed",
                                    "lookup accepted during a flush",
                                    "writeback requested during a flush",
                                    "clean report during traffic",
                                    "clean report dropped by a slot write"};
    for (const char* name : required) {
      std::printf("seed %llu: covered %-45s %lld\n", (unsigned long long)seed_, name, (long long)cover_[name]);
      if (cover_[name] == 0) fail(kCoverage, "%s never happened", name);
    }
    std::printf("seed %llu: %lld slot reads, %lld writebacks, %lld users done, %lld hits, %lld misses\n",
                (unsigned long long)seed_, (long long)slot_reads_, (long long)writebacks_, (long long)completed_,
                (long long)hits_, (long long)misses_);
    for (int group = 0; group < kGroups; group++) {
      const bool ok = errors_[group] == 0;
      std::printf("seed %llu: %-22s %s (%d errors)\n", (unsigned long long)seed_, kGroupNames[group],
                  ok ? "pass" : "FAIL", errors_[group]);
      if (ok) passed_++;
      else failed_++;
    }
  }

  static Column read_column(const VlWide<8>& wide) {
    Column column;
    for (int k = 0; k < 4; k++) column.w[k] = uint64_t(wide[2 * k]) | (uint64_t(wide[2 * k + 1]) << 32);
    return column;
  }

  static void write_column(VlWide<8>& wide, const Column& column) {
    for (int k = 0; k < 4; k++) {
      wide[2 * k] = uint32_t(column.w[k]);
      wide[2 * k + 1] = uint32_t(column.w[k] >> 32);
    }
  }

  static Slot read_slot(const VlWide<6>& wide) {
    Slot slot;
    for (int k = 0; k < 3; k++) slot.w[k] = uint64_t(wide[2 * k]) | (uint64_t(wide[2 * k + 1]) << 32);
    return slot;
  }

  static void write_slot(VlWide<6>& wide, const Slot& slot) {
    for (int k = 0; k < 3; k++) {
      wide[2 * k] = uint32_t(slot.w[k]);
      wide[2 * k + 1] = uint32_t(slot.w[k] >> 32);
    }
  }

  uint64_t seed_;
  int64_t cycles_;
  tb::Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vlk_cbcache> top_;

  int64_t now_ = 0;
  int64_t progress_ = 0;
  bool stop_ = false;
  bool flushing_ = false;
  bool flush_done_ = false;
  bool idle_ = false;

  std::vector<uint32_t> columns_;
  std::map<uint32_t, int> class_;
  std::map<uint32_t, Column> stack_;
  std::map<uint32_t, ColumnState> model_;
  std::map<int, uint32_t> line_col_;
  std::map<uint32_t, int> col_line_;
  std::map<uint32_t, bool> fill_landed_now_;
  std::deque<std::pair<uint32_t, int>> expected_fills_;
  std::deque<std::pair<int64_t, int>> recent_writes_;
  std::array<int, kLines> pins_{};

  std::vector<User> users_;
  std::deque<int> lookups_;
  std::vector<int> active_users_;
  size_t active_ = 0;
  std::vector<CbEntry> entries_;
  int64_t order_ = 0;
  int wb_line_now_ = -1;
  int64_t last_lookup_at_ = -2;
  int last_lookup_line_ = -1;
  bool last_lookup_hit_ = false;
  std::map<int64_t, std::vector<Event>> pending_;
  bool head_held_ = false;
  bool set_full_ = false;
  bool wb_in_set_ = false;
  bool inval_pending_ = false;
  int inval_row_ = 0;
  int inval_class_ = 1;
  int64_t inval_since_ = 0;

  std::map<std::string, int64_t> cover_;
  int64_t hits_ = 0;
  int64_t misses_ = 0;
  int64_t writebacks_ = 0;
  int64_t completed_ = 0;
  int64_t slot_reads_ = 0;
  std::array<int, kGroups> errors_{};
  int passed_ = 0;
  int failed_ = 0;
};

}  // namespace
}  // namespace cbcache

int main(int argc, char** argv) {
  std::vector<uint64_t> seeds = {1, 2, 3, 4, 5};
  int64_t cycles = 60000;
  for (int k = 1; k < argc; k++) {
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seeds = {std::strtoull(argv[++k], nullptr, 10)};
    else if (!std::strcmp(argv[k], "--cycles") && k + 1 < argc) cycles = std::strtoll(argv[++k], nullptr, 10);
  }
  int passed = 0, failed = 0;
  for (uint64_t seed : seeds) {
    cbcache::Bench bench(seed, cycles, argc, argv);
    bench.run();
    lk::write_coverage("cbcache");
    passed += bench.passed();
    failed += bench.failed();
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
