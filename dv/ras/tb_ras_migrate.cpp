// Online migration testbench
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vlk_ras.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

constexpr int kPcs = 2;
constexpr int kLines = 1 << 14;
constexpr int kInFlight = 6;
constexpr int kPaceReset = 266;
constexpr int kBatches = kLines / 16 * 3;

// Request and event kinds as the package numbers them
constexpr int kReqMaintRd = 7;
constexpr int kReqMigrate = 6;
constexpr int kReqScrub = 5;
constexpr int kEvtCe = 0;
constexpr int kEvtUe = 1;

// Register offsets in the RAS window
constexpr int kScrubInterval = 0x020;
constexpr int kCeCount = 0x040;
constexpr int kUeCount = 0x060;
constexpr int kScrubAddr = 0x080;
constexpr int kLogStatus = 0x100;
constexpr int kLogHead1 = 0x10C;
constexpr int kLogPop = 0x110;
constexpr int kMigratePace = 0x180;
constexpr int kMigrateStatus = 0x184;
constexpr int kMigrateRegion = 0x188;
constexpr int kMigrateCount = 0x18C;
constexpr int kMigratePoison = 0x190;

// Packed widths and field positions, least significant first
constexpr int kReqBits = 60;
constexpr int kReqTag = 23;
constexpr int kReqBuf = 17;
constexpr int kReqProfile = 14;
constexpr int kReqNewProfile = 11;
constexpr int kReqAddr = 32;
constexpr int kReqKind = 56;
constexpr int kMigrBits = 45;
constexpr int kEventBits = 162;
constexpr int kStatusBits = 147;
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
    std::printf("ras-migrate: stopped at the first failure\n");
    std::fflush(stdout);
    std::exit(1);
  }
}

void check(bool condition, const char* format, ...) __attribute__((format(printf, 2, 3)));
void check(bool condition, const char* format, ...) {
  checks++;
  if (condition) return;
  char text[512];
  va_list args;
  va_start(args, format);
  std::vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  fail("%s", text);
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

uint64_t bits(uint64_t value, int lsb, int width) { return (value >> lsb) & ((uint64_t{1} << width) - 1); }

struct Entry {
  int profile;
  int slot;
};

struct Order {
  int pc;
  int region;
  Entry old_entry;
  Entry new_entry;
};

// Fault plan of one migration line, as a PC would see it on its reads
enum class ReadFault { kNone, kCorrected, kTransient, kPersistent };

struct Line {
  int64_t accepted = -1;
  int64_t done_due = -1;
  int slot = -1;
  ReadFault fault = ReadFault::kNone;
};

struct Settings {
  int pace = 0;
  double ready_chance = 1.0;
  int done_min = 2;
  int done_max = 4;
  double fault_chance = 0.0;
  double defect_chance = 0.0;
  bool scrub = false;
  int scrub_interval = 2;
  int scrub_line = 40;
  bool scrub_at_pointer = false;
  int settle_delay = 5;
  int64_t reset_at_line = -1;
  bool exact_pace = false;
  bool second_order = false;
  // Host-empty report of the migrating PC: held high, or toggled at random with this chance a cycle
  bool host_empty = false;
  double host_toggle = 0.0;
  // A write of pace_new to MIGRATE_PACE once this many lines are accepted
  int pace_write_at_line = -1;
  int pace_new = 0;
  // Keep the pace register at its reset value instead of writing pace
  bool pace_at_reset = false;
  // Check that the last batch is presented in the cycle after its due cycle
  bool check_last_due = false;
};

class Bench {
 public:
  Bench() : top_(new Vlk_ras), rng_(11) { Verilated::assertOn(false); }
  ~Bench() { top_->final(); }

  int64_t cycle_ = 0;
  int max_in_flight_ = 0;
  int scrubs_taken_ = 0;
  int defects_taken_ = 0;

  void reset() {
    top_->rst_ni = 0;
    Verilated::assertOn(true);
    clear_inputs();
    for (int k = 0; k < 4; k++) tick();
    top_->rst_ni = 1;
    tick();
  }

  // Register access; the response comes in the next cycle
  uint32_t access(bool write, int offset, uint32_t data) {
    quiet();
    top_->reg_req_i = (uint64_t{1} << 45) | (uint64_t{write} << 44) | (uint64_t(offset & 0xfff) << 32) | data;
    tick();
    top_->reg_req_i = 0;
    const uint64_t rsp = top_->reg_rsp_o;
    check(!bits(rsp, 32, 1), "register 0x%03x %s answered with an error", offset, write ? "write" : "read");
    tick();
    return static_cast<uint32_t>(rsp);
  }
  uint32_t read(int offset) { return access(false, offset, 0); }
  void write(int offset, uint32_t data) { access(true, offset, data); }

  // Run one migration and check it against the rules
  bool migrate(const Order& order, const Settings& set) {
    std::printf("ras-migrate: pc %d region 0x%03x profile %d slot %d -> profile %d slot %d, pace %d\n", order.pc,
                order.region, order.old_entry.profile, order.old_entry.slot, order.new_entry.profile,
                order.new_entry.slot, set.pace);
    settings_ = set;
    order_ = order;
    lines_.assign(kLines, Line());
    accepted_ = 0;
    done_count_ = 0;
    in_flight_.clear();
    slots_held_.clear();
    poisoned_expected_ = 0;
    ce_expected_ = 0;
    ue_expected_ = 0;
    events_.clear();
    switch_seen_ = -1;
    release_seen_ = -1;
    settled_ = false;
    last_accept_ = -1;
    batch_accept_ = -1;
    drained_at_ = -1;
    presented_line_ = -1;
    active_from_ = -1;
    drained_since_ = -1;
    scrubs_after_release_ = 0;
    scrub_line_taken_ = -1;
    expected_slot_ = -1;
    const uint32_t count_before = read(kMigrateCount);
    const uint32_t poison_before = read(kMigratePoison);
    const uint32_t ue_before = read(kUeCount + 4 * order.pc);
    const uint32_t ce_before = read(kCeCount + 4 * order.pc);
    due_ = -1;
    start_at_ = -1;
    pace_now_ = set.pace;
    pace_next_ = -1;
    pace_written_ = false;
    last_batch_at_ = -1;
    host_empty_now_ = set.host_empty;
    top_->migr_host_empty_i = 0;
    if (set.pace_at_reset) {
      pace_now_ = static_cast<int>(read(kMigratePace));
      check(pace_now_ == kPaceReset, "MIGRATE_PACE %d before a walk at the reset value", pace_now_);
    } else {
      write(kMigratePace, static_cast<uint32_t>(set.pace));
    }
    if (set.scrub) {
      write(kScrubAddr + 4 * order.pc, (static_cast<uint32_t>(order.region) << 14) + set.scrub_line);
      write(kScrubInterval, static_cast<uint32_t>(set.scrub_interval));
    }

    // Offer the order until it is taken
    top_->migrate_valid_i = 1;
    top_->migrate_pc_i = order.pc;
    top_->migrate_region_i = order.region;
    top_->migrate_old_i = (order.old_entry.profile << 16) | order.old_entry.slot;
    top_->migrate_new_i = (order.new_entry.profile << 16) | order.new_entry.slot;
    check(top_->migrate_ready_o, "order not taken while no migration runs");
    order_cycle_ = cycle_;
    step();
    top_->migrate_valid_i = 0;

    const int64_t limit = cycle_ + int64_t{kLines} * (set.pace + 8) * 4 + 20000;
    while (cycle_ < limit) {
      if (set.reset_at_line >= 0 && accepted_ >= set.reset_at_line) return reset_in_walk();
      if (release_seen_ >= 0 && cycle_ > release_seen_ + 2) break;
      step();
    }
    check(release_seen_ >= 0, "migration not released within %lld cycles", (long long)(limit - order_cycle_));
    if (release_seen_ < 0) return false;

    // Counters and status after the release
    drain_responses();
    if (set.scrub) {
      write(kScrubInterval, 0);
      check(scrubs_after_release_ > 0, "no scrub of the region was taken after the release");
    }
    const uint32_t status = read(kMigrateStatus);
    check(!bits(status, 16, 1) && !bits(status, 17, 1), "status 0x%08x still active after the release", status);
    check(bits(status, 0, 15) == kLines, "status line %u after the walk", (unsigned)bits(status, 0, 15));
    check(bits(status, 24, 3) == static_cast<uint64_t>(order.pc), "status pc %u", (unsigned)bits(status, 24, 3));
    const uint32_t region = read(kMigrateRegion);
    check(bits(region, 0, 10) == static_cast<uint64_t>(order.region) &&
              bits(region, 16, 3) == static_cast<uint64_t>(order.old_entry.profile) &&
              bits(region, 20, 3) == static_cast<uint64_t>(order.new_entry.profile),
          "MIGRATE_REGION 0x%08x", region);
    check(read(kMigrateCount) == count_before + 1, "MIGRATE_COUNT did not step once");
    const uint32_t poisoned = read(kMigratePoison) - poison_before;
    check(poisoned == poisoned_expected_, "MIGRATE_POISON stepped %u, %u lines were written poisoned", poisoned,
          poisoned_expected_);
    const uint32_t ue = read(kUeCount + 4 * order.pc) - ue_before;
    const uint32_t ce = read(kCeCount + 4 * order.pc) - ce_before;
    check(ue == ue_expected_ && ce == ce_expected_, "event counts CE %u UE %u, want %u and %u", ce, ue,
          ce_expected_, ue_expected_);
    check_log();
    if (set.check_last_due) {
      const int64_t due_last = active_from_ + int64_t{kBatches - 1} * pace_now_;
      check(last_batch_at_ == due_last + 1, "last batch presented at +%lld, due at +%lld",
            (long long)(last_batch_at_ - active_from_), (long long)(due_last - active_from_));
      std::printf("ras-migrate: last batch presented %lld cycles after ACTIVE, %d x %d + 1 expected\n",
                  (long long)(last_batch_at_ - active_from_), kBatches - 1, pace_now_);
    }
    std::printf("ras-migrate: released %lld cycles after the order (%.2f cycles per line), switch at +%lld, most "
                "in flight %d\n",
                (long long)(release_seen_ - order_cycle_), double(release_seen_ - order_cycle_) / kLines,
                (long long)(switch_seen_ - order_cycle_), max_in_flight_);
    return true;
  }

 private:
  void clear_inputs() {
    top_->reg_req_i = 0;
    top_->ecc_event_valid_i = 0;
    top_->maint_req_ready_i = 0;
    top_->maint_rsp_valid_i = 0;
    top_->defect_req_valid_i = 0;
    top_->migr_done_i = 0;
    top_->migr_done_tag_i = 0;
    top_->migr_done_poison_i = 0;
    top_->migr_settled_i = 0;
    top_->migr_host_empty_i = 0;
    top_->migrate_valid_i = 0;
    top_->persist_ready_i = 1;
    top_->slot_exhausted_i = 0;
  }

  // Hold the PC models still while the register port is used
  void quiet() {
    top_->maint_req_ready_i = 0;
    top_->migr_done_i = 0;
    top_->ecc_event_valid_i = 0;
    top_->maint_rsp_valid_i = 0;
  }

  void tick_only() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
    cycle_++;
  }

  void tick() {
    top_->eval();
    tick_only();
  }

  uint64_t migr_field(int pc, int lsb, int width) {
    return take(top_->migr_o.data(), pc * kMigrBits + lsb, width);
  }

  // One cycle of the PC and defect-unit models
  void step() {
    const int pc = order_.pc;

    // Completions and events due in this cycle
    top_->migr_done_i = 0;
    top_->migr_done_poison_i = 0;
    top_->migr_done_tag_i = 0;
    for (auto it = in_flight_.begin(); it != in_flight_.end(); ++it) {
      Line& line = lines_[*it];
      if (line.done_due <= cycle_) {
        top_->migr_done_i = 1 << pc;
        top_->migr_done_tag_i = ((line.slot << 3) | (*it & 7)) << (6 * pc);
        top_->migr_done_poison_i = (line.fault == ReadFault::kPersistent) << pc;
        done_now_ = *it;
        break;
      }
    }
    top_->ecc_event_valid_i = 0;
    if (!events_.empty() && events_.front().first <= cycle_) {
      top_->ecc_event_valid_i = 1 << pc;
      uint32_t* words = top_->ecc_event_i.data();
      const int lsb = pc * kEventBits;
      put(words, lsb, 128, 0x5);
      put(words, lsb + 128, 3, order_.old_entry.profile);
      put(words, lsb + 131, 1, 0);
      put(words, lsb + 132, 24, (static_cast<uint64_t>(order_.region) << 14) | events_.front().second.line);
      put(words, lsb + 156, 4, kReqMigrate);
      put(words, lsb + 160, 2, events_.front().second.kind);
      logged_.push_back(events_.front().second);
      events_.pop_front();
    }

    // Ready, defect requests and scrub responses
    top_->maint_req_ready_i = 0;
    for (int c = 0; c < kPcs; c++) {
      if (coin(settings_.ready_chance)) top_->maint_req_ready_i |= 1 << c;
    }
    if (defect_accepted_) {
      top_->defect_req_valid_i = 0;
      defect_accepted_ = false;
    }
    if (!top_->defect_req_valid_i && coin(settings_.defect_chance)) {
      top_->defect_req_valid_i = 1;
      top_->defect_req_pc_i = pc;
      top_->defect_req_i = (uint64_t{kReqMaintRd} << kReqKind) | (static_cast<uint64_t>((6 << 3) | (defect_seq_++ & 7)) << kReqTag) |
                           (uint64_t{32 + 6} << kReqBuf);
    }
    top_->maint_rsp_valid_i = 0;
    if (!scrub_rsp_.empty() && scrub_rsp_.front().first <= cycle_) {
      top_->maint_rsp_valid_i = 1 << pc;
      uint32_t* words = top_->maint_rsp_i.data();
      const int lsb = pc * kRspBits;
      for (int k = 0; k < kRspBits; k += 32) put(words, lsb + k, std::min(32, kRspBits - k), 0);
      put(words, lsb + kRspBits - 4, 4, kReqScrub);
      put(words, lsb + kRspBits - 10, 6, scrub_rsp_.front().second);
      scrub_rsp_.pop_front();
    }
    top_->migr_settled_i = settled_ ? (1 << pc) : 0;

    // Host-empty report of both PCs
    if (coin(settings_.host_toggle)) host_empty_now_ = !host_empty_now_;
    top_->migr_host_empty_i = (host_empty_now_ ? (1 << pc) : 0) | (coin(0.5) ? (1 << (1 - pc)) : 0);

    // Write the pace during the walk; the register holds the new value from the next cycle
    if (pace_next_ >= 0) {
      pace_now_ = pace_next_;
      pace_next_ = -1;
      check(!bits(top_->reg_rsp_o, 32, 1), "MIGRATE_PACE write during the walk answered with an error");
    }
    top_->reg_req_i = 0;
    if (settings_.pace_write_at_line >= 0 && !pace_written_ && accepted_ >= settings_.pace_write_at_line) {
      top_->reg_req_i = (uint64_t{1} << 45) | (uint64_t{1} << 44) | (uint64_t{kMigratePace} << 32) |
                        static_cast<uint32_t>(settings_.pace_new);
      pace_next_ = settings_.pace_new;
      pace_written_ = true;
    }

    // Offer another order while the migration runs; it must wait
    if (settings_.second_order && cycle_ > order_cycle_) {
      top_->migrate_valid_i = release_seen_ < 0;
      top_->migrate_pc_i = 1 - pc;
      top_->migrate_region_i = 7;
      top_->migrate_old_i = 0;
      top_->migrate_new_i = (1 << 16) | 2;
    }
    top_->eval();

    observe();
    tick_only();
  }

  void observe() {
    const int pc = order_.pc;
    const int64_t now = cycle_;

    // Migration state seen by the PCs
    const bool active_expected = now > order_cycle_ && (release_seen_ < 0 || now <= release_seen_);
    if (active_expected && active_from_ < 0) {
      active_from_ = now;
      due_ = now;
    }
    check(top_->migrate_ready_o == !active_expected, "cycle %lld: order ready %d while active %d", (long long)now,
          top_->migrate_ready_o, active_expected);
    for (int c = 0; c < kPcs; c++) {
      const bool active = migr_field(c, 44, 1);
      if (c != pc) {
        check(!active, "cycle %lld: pc %d sees a migration of pc %d", (long long)now, c, pc);
        continue;
      }
      check(active == active_expected, "cycle %lld: migr active %d, want %d", (long long)now, active, active_expected);
      if (!active) continue;
      const uint64_t pointer = migr_field(c, 19, 15);
      check(pointer == static_cast<uint64_t>(accepted_), "cycle %lld: pointer %llu, %d lines accepted",
            (long long)now, (unsigned long long)pointer, accepted_);
      check(migr_field(c, 34, 10) == static_cast<uint64_t>(order_.region) &&
                migr_field(c, 16, 3) == static_cast<uint64_t>(order_.new_entry.profile) &&
                migr_field(c, 0, 16) == static_cast<uint64_t>(order_.new_entry.slot),
            "cycle %lld: migr region, profile or slot wrong", (long long)now);
    }

    // Switch and release pulses
    if (top_->migrate_switch_valid_o) {
      check(switch_seen_ < 0, "cycle %lld: second switch", (long long)now);
      check(last_accept_ >= 0 && accepted_ == kLines && now == last_accept_ + 1,
            "cycle %lld: switch, last line accepted at %lld", (long long)now, (long long)last_accept_);
      check(top_->migrate_switch_pc_o == pc && top_->migrate_switch_region_o == order_.region,
            "switch names the wrong region");
      switch_seen_ = now;
      settle_at_ = now + settings_.settle_delay;
    }
    if (switch_seen_ >= 0 && now >= settle_at_) settled_ = true;
    const bool release_due = switch_seen_ >= 0 && drained_since_ >= 0 && now == drained_since_ + 1;
    if (top_->migrate_release_valid_o) {
      check(release_seen_ < 0, "cycle %lld: second release", (long long)now);
      check(release_due, "cycle %lld: release, drained since %lld", (long long)now, (long long)drained_since_);
      check(top_->migrate_release_pc_o == pc && top_->migrate_release_region_o == order_.region,
            "release names the wrong region");
      release_seen_ = now;
    } else {
      check(!release_due || release_seen_ >= 0, "cycle %lld: release missing", (long long)now);
    }
    const bool settled_in = (top_->migr_settled_i >> pc) & 1;
    if (switch_seen_ >= 0 && drained_since_ < 0 && in_flight_.empty() && settled_in && release_seen_ < 0)
      drained_since_ = now;

    // Port hold rule on every PC
    for (int c = 0; c < kPcs; c++) {
      const bool valid = (top_->maint_req_valid_o >> c) & 1;
      const uint64_t req = take(top_->maint_req_o.data(), c * kReqBits, kReqBits);
      if (held_[c]) {
        check(valid && req == held_req_[c], "cycle %lld: pc %d dropped or changed a presented request",
              (long long)now, c);
      }
      held_[c] = valid && !((top_->maint_req_ready_i >> c) & 1);
      held_req_[c] = req;
    }

    if (active_expected && release_seen_ < 0 && switch_seen_ < 0) choose_slot(now);

    // Requests that the PC takes in this cycle
    const bool valid = (top_->maint_req_valid_o >> pc) & 1;
    const bool ready = (top_->maint_req_ready_i >> pc) & 1;
    const uint64_t req = take(top_->maint_req_o.data(), pc * kReqBits, kReqBits);
    const int kind = static_cast<int>(bits(req, kReqKind, 4));
    const uint32_t addr = static_cast<uint32_t>(bits(req, kReqAddr, 24));
    const int tag = static_cast<int>(bits(req, kReqTag, 6));
    if (valid && kind == kReqMigrate) {
      const int line = static_cast<int>(addr & (kLines - 1));
      if (presented_line_ != line) {
        presented_line_ = line;
        check_presentation(line, tag, now);
      }
      check(static_cast<int>(addr >> 14) == order_.region, "cycle %lld: migration line outside the region",
            (long long)now);
      check(bits(req, kReqProfile, 3) == static_cast<uint64_t>(order_.old_entry.profile) &&
                bits(req, kReqNewProfile, 3) == static_cast<uint64_t>(order_.new_entry.profile),
            "cycle %lld: line %d carries profiles %llu and %llu", (long long)now, line,
            (unsigned long long)bits(req, kReqProfile, 3), (unsigned long long)bits(req, kReqNewProfile, 3));
      check(bits(req, kReqBuf, 6) == static_cast<uint64_t>(32 + (tag >> 3)) && (tag & 7) == (line & 7),
            "cycle %lld: line %d tag 0x%02x buffer %llu", (long long)now, line, tag,
            (unsigned long long)bits(req, kReqBuf, 6));
    }
    if (valid && ready) accept(kind, addr, tag, now);
    if (done_now_ >= 0) {
      finish(done_now_);
      done_now_ = -1;
    }
    find_start(now);
    max_in_flight_ = std::max(max_in_flight_, static_cast<int>(in_flight_.size()));
    check(static_cast<int>(in_flight_.size()) <= kInFlight, "cycle %lld: %zu lines in flight", (long long)now,
          in_flight_.size());
  }

  bool scrub_blocked(uint32_t addr) const {
    const int region = static_cast<int>(addr >> 14);
    const int line = static_cast<int>(addr & (kLines - 1));
    return region == order_.region && line < accepted_ && release_seen_ < 0;
  }

  // Lines go in batches that share a DRAM row: columns 0 to 5, 6 to 11 and 12 to 15 of each row
  static bool batch_start(int line) {
    const int column = line & 15;
    return column == 0 || column == 6 || column == 12;
  }

  // Earliest presentation of the next line, or -1 while its batch may not start yet
  int64_t earliest_next() const {
    if (accepted_ > 0 && !batch_start(accepted_)) return last_accept_ + 1;
    return start_at_ < 0 ? -1 : start_at_ + 1;
  }

  // The first cycle in which the next batch has drained its predecessor and is due or sees no host
  // request; its first line is presented in the cycle after
  void find_start(int64_t now) {
    if (start_at_ >= 0 || active_from_ < 0 || accepted_ >= kLines || !batch_start(accepted_)) return;
    if (accepted_ > 0 && (!in_flight_.empty() || drained_at_ < last_accept_)) return;
    if (now >= due_ || host_empty_now_) start_at_ = now;
  }

  // The walk rules that apply when a line is first presented
  void check_presentation(int line, int tag, int64_t now) {
    check(line == accepted_, "cycle %lld: line %d presented, %d lines accepted", (long long)now, line, accepted_);
    if (settings_.scrub_at_pointer && line == settings_.scrub_line)
      check(scrub_line_taken_ >= 0, "cycle %lld: line %d presented, but the scrub of it, which waited at the pointer, "
            "was held back", (long long)now, line);
    const int64_t earliest = earliest_next();
    check(earliest >= 0, "cycle %lld: line %d starts a batch while %zu lines of the last one are in flight",
          (long long)now, line, in_flight_.size());
    check(now >= earliest, "cycle %lld: line %d presented, earliest %lld", (long long)now, line, (long long)earliest);
    if (batch_start(line)) {
      if (line == kLines - 4) last_batch_at_ = now;
      due_ += pace_now_;
    }
    if (settings_.exact_pace)
      check(now == earliest, "cycle %lld: line %d presented late, earliest %lld", (long long)now, line,
            (long long)earliest);
    check((tag >> 3) == expected_slot_, "cycle %lld: line %d took slot %d, want %d", (long long)now, line, tag >> 3,
          expected_slot_);
  }

  // The next line takes the lowest free slot of the first cycle in which its batch allows it, and keeps it
  // while the port serves other requests
  void choose_slot(int64_t now) {
    if (expected_slot_ >= 0 || accepted_ >= kLines || active_from_ < 0) return;
    const int64_t earliest = earliest_next();
    if (earliest < 0 || now < earliest) return;
    for (int s = 0; s < kInFlight && expected_slot_ < 0; s++)
      if (!slots_held_.count(s)) expected_slot_ = s;
  }

  void accept(int kind, uint32_t addr, int tag, int64_t now) {
    if (kind == kReqScrub) {
      check(!scrub_blocked(addr), "cycle %lld: scrub of line 0x%06x taken behind the migration pointer",
            (long long)now, addr);
      scrubs_taken_++;
      if (release_seen_ >= 0 && static_cast<int>(addr >> 14) == order_.region) scrubs_after_release_++;
      if (static_cast<int>(addr >> 14) == order_.region &&
          static_cast<int>(addr & (kLines - 1)) == settings_.scrub_line && scrub_line_taken_ < 0)
        scrub_line_taken_ = now;
      scrub_rsp_.push_back({now + 6, tag});
      return;
    }
    if (kind == kReqMaintRd && (tag >> 3) == 6) {
      defects_taken_++;
      defect_accepted_ = true;
      return;
    }
    check(kind == kReqMigrate, "cycle %lld: unexpected request kind %d", (long long)now, kind);
    if (kind != kReqMigrate) return;
    const int line = static_cast<int>(addr & (kLines - 1));
    check(line == accepted_ && lines_[line].accepted < 0, "cycle %lld: line %d accepted out of order",
          (long long)now, line);
    Line& entry = lines_[line];
    entry.accepted = now;
    entry.slot = tag >> 3;
    entry.done_due = now + range(settings_.done_min, settings_.done_max);
    if (coin(settings_.fault_chance)) entry.fault = static_cast<ReadFault>(range(1, 3));
    plan_events(line, entry);
    in_flight_.insert(line);
    slots_held_.insert(entry.slot);
    if (batch_start(line)) {
      start_at_ = -1;
      check(in_flight_.size() == 1, "cycle %lld: batch of line %d starts beside %zu lines", (long long)now, line,
            in_flight_.size() - 1);
      batch_accept_ = now;
    }
    accepted_++;
    last_accept_ = now;
    expected_slot_ = -1;
  }

  // The PC reads an uncorrectable line a second time before it writes the line poisoned
  void plan_events(int line, Line& entry) {
    const int64_t first = entry.accepted + 1;
    switch (entry.fault) {
      case ReadFault::kCorrected:
        events_.push_back({first, {line, kEvtCe}});
        ce_expected_++;
        break;
      case ReadFault::kTransient:
        events_.push_back({first, {line, kEvtUe}});
        ue_expected_++;
        break;
      case ReadFault::kPersistent:
        events_.push_back({first, {line, kEvtUe}});
        events_.push_back({first + 1, {line, kEvtUe}});
        ue_expected_ += 2;
        poisoned_expected_++;
        break;
      default:
        break;
    }
    if (entry.fault != ReadFault::kNone) entry.done_due = std::max(entry.done_due, first + 3);
  }

  void finish(int line) {
    in_flight_.erase(line);
    slots_held_.erase(lines_[line].slot);
    done_count_++;
    if (in_flight_.empty()) drained_at_ = cycle_;
  }

  // A reset during the walk leaves every output idle, and a later order starts afresh
  bool reset_in_walk() {
    std::printf("ras-migrate: reset after %d lines\n", accepted_);
    top_->rst_ni = 0;
    clear_inputs();
    for (int k = 0; k < 3; k++) {
      tick();
      check(!top_->maint_req_valid_o && !top_->migrate_switch_valid_o && !top_->migrate_release_valid_o,
            "requests or pulses during reset");
      for (int c = 0; c < kPcs; c++) check(!migr_field(c, 44, 1), "migration still active in reset");
    }
    top_->rst_ni = 1;
    tick();
    check(top_->migrate_ready_o, "order not accepted after reset");
    const uint32_t status = read(kMigrateStatus);
    check(status == 0, "MIGRATE_STATUS 0x%08x after reset", status);
    check(read(kMigratePace) == kPaceReset, "MIGRATE_PACE lost its reset value");
    check(read(kMigrateCount) == 0, "MIGRATE_COUNT not cleared by reset");
    in_flight_.clear();
    slots_held_.clear();
    events_.clear();
    scrub_rsp_.clear();
    logged_.clear();
    for (int c = 0; c < kPcs; c++) held_[c] = false;
    return true;
  }

  void drain_responses() {
    for (int k = 0; k < 20; k++) step();
  }

  // Every event of a migration read enters the log, which keeps the oldest 16 and one staged event
  void check_log() {
    size_t popped = 0;
    for (int k = 0; k < 40 && read(kLogStatus) != 0; k++) {
      const uint32_t head1 = read(kLogHead1);
      check(bits(head1, 20, 4) == kReqMigrate, "log entry %zu has request kind %u", popped,
            (unsigned)bits(head1, 20, 4));
      write(kLogPop, 1);
      popped++;
    }
    const size_t least = std::min<size_t>(logged_.size(), 16);
    check(popped >= least && popped <= std::min<size_t>(logged_.size(), 17), "log gave %zu entries for %zu events",
          popped, logged_.size());
    logged_.clear();
  }

  bool coin(double chance) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < chance; }
  int range(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }

  struct Event {
    int line;
    int kind;
  };

  std::unique_ptr<Vlk_ras> top_;
  std::mt19937 rng_;
  Settings settings_;
  Order order_{};
  std::vector<Line> lines_;
  std::set<int> in_flight_;
  std::set<int> slots_held_;
  std::deque<std::pair<int64_t, Event>> events_;
  std::vector<Event> logged_;
  std::deque<std::pair<int64_t, int>> scrub_rsp_;
  int accepted_ = 0;
  int done_count_ = 0;
  int done_now_ = -1;
  uint32_t poisoned_expected_ = 0;
  uint32_t ce_expected_ = 0;
  uint32_t ue_expected_ = 0;
  int64_t order_cycle_ = 0;
  int64_t active_from_ = -1;
  int64_t switch_seen_ = -1;
  int64_t release_seen_ = -1;
  int64_t settle_at_ = 0;
  int64_t drained_since_ = -1;
  int64_t last_accept_ = -1;
  int presented_line_ = -1;
  int expected_slot_ = -1;
  bool settled_ = false;
  int64_t batch_accept_ = -1;
  int64_t due_ = -1;
  int64_t start_at_ = -1;
  int pace_now_ = 0;
  int pace_next_ = -1;
  bool pace_written_ = false;
  bool host_empty_now_ = false;
  int64_t last_batch_at_ = -1;
  int64_t drained_at_ = -1;
  bool held_[kPcs] = {};
  uint64_t held_req_[kPcs] = {};
  int defect_seq_ = 0;
  bool defect_accepted_ = false;
  int scrubs_after_release_ = 0;
  int64_t scrub_line_taken_ = -1;
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench bench;
  bench.reset();

  // Reset values
  std::printf("ras-migrate: checking reset values\n");
  check(bench.read(kMigratePace) == kPaceReset, "MIGRATE_PACE reset value");
  check(bench.read(kMigrateStatus) == 0, "MIGRATE_STATUS reset value");
  check(bench.read(kMigrateRegion) == 0, "MIGRATE_REGION reset value");
  check(bench.read(kMigrateCount) == 0 && bench.read(kMigratePoison) == 0, "migration counters reset value");

  // Scrub the line at the pointer while the walk waits on its pace; only lines below the pointer are held
  Settings pointer_scrub;
  pointer_scrub.pace = 400;
  pointer_scrub.scrub = true;
  pointer_scrub.scrub_interval = 150;
  pointer_scrub.scrub_line = 6;
  pointer_scrub.scrub_at_pointer = true;
  pointer_scrub.reset_at_line = 12;
  bench.migrate({0, 0x100, {0, 0}, {2, 9}}, pointer_scrub);

  // Walk a region at the reset pace, which the reset above restored, with a host request always queued; the last batch is due after
  // 3,071 paces
  Settings reset_pace;
  reset_pace.pace = kPaceReset;
  reset_pace.pace_at_reset = true;
  reset_pace.exact_pace = true;
  reset_pace.check_last_due = true;
  reset_pace.done_min = 3;
  reset_pace.done_max = 12;
  bench.migrate({0, 0x301, {0, 0}, {3, 0x60}}, reset_pace);

  // Run a fast PC, where each batch waits only for the last one to drain
  Settings fast;
  fast.pace = 0;
  fast.exact_pace = true;
  bench.migrate({1, 0x2A5, {0, 0}, {3, 0x15}}, fast);

  // A slow PC with faults, defect requests and patrol scrubs into the region
  Settings slow;
  slow.pace = 3;
  slow.ready_chance = 0.6;
  slow.done_min = 10;
  slow.done_max = 70;
  slow.fault_chance = 0.01;
  slow.defect_chance = 0.002;
  slow.scrub = true;
  // Scrub slower than the walk, so that the walk overtakes the scrubber and holds it until the release
  slow.scrub_interval = 20;
  slow.settle_delay = 200;
  slow.second_order = true;
  bench.migrate({0, 0x013, {2, 7}, {5, 0x101}}, slow);
  check(bench.max_in_flight_ == kInFlight, "the slow PC never had %d lines in flight (%d)", kInFlight,
        bench.max_in_flight_);
  check(bench.scrubs_taken_ > 0, "no scrub was taken during the slow migration");
  check(bench.defects_taken_ > 0, "no defect request passed during the migration");

  // Run a short pace behind slow writes, with the settle before the last write
  Settings paced;
  paced.pace = 7;
  paced.exact_pace = true;
  paced.settle_delay = 0;
  paced.done_min = 30;
  paced.done_max = 40;
  bench.migrate({1, 0x3FF, {1, 3}, {0, 0}}, paced);

  // Run a pace longer than a batch, so that the pace alone spaces the batches
  Settings spaced;
  spaced.pace = 40;
  spaced.exact_pace = true;
  spaced.done_min = 2;
  spaced.done_max = 6;
  bench.migrate({0, 0x0C4, {4, 0x20}, {6, 0x41}}, spaced);

  // Start every batch at once on a PC without host requests, though the pace is long
  Settings idle;
  idle.pace = 500;
  idle.exact_pace = true;
  idle.host_empty = true;
  idle.done_min = 4;
  idle.done_max = 9;
  bench.migrate({1, 0x155, {3, 0x44}, {1, 0x2}}, idle);

  // Host requests come and go while slow writes delay some batches past their due cycles, which the
  // later batches make up
  Settings bursty;
  bursty.pace = 30;
  bursty.exact_pace = true;
  bursty.host_toggle = 0.03;
  bursty.ready_chance = 0.7;
  bursty.done_min = 5;
  bursty.done_max = 60;
  bursty.fault_chance = 0.002;
  bench.migrate({0, 0x2E1, {1, 0x9}, {2, 0x31}}, bursty);

  // Change the pace in the middle of a walk
  Settings retimed;
  retimed.pace = 50;
  retimed.exact_pace = true;
  retimed.host_toggle = 0.01;
  retimed.done_min = 3;
  retimed.done_max = 40;
  retimed.pace_write_at_line = 3000;
  retimed.pace_new = 20;
  bench.migrate({1, 0x0A7, {2, 0x12}, {4, 0x7}}, retimed);

  // Reset in the middle of a walk, then a full migration afterwards
  Settings cut;
  cut.pace = 1;
  cut.ready_chance = 0.8;
  cut.done_min = 3;
  cut.done_max = 20;
  cut.reset_at_line = 5000;
  bench.migrate({0, 0x100, {0, 0}, {2, 9}}, cut);
  Settings after;
  after.pace = 2;
  after.done_min = 3;
  after.done_max = 12;
  bench.migrate({0, 0x100, {0, 0}, {2, 9}}, after);

  lk::write_coverage("ras-migrate");
  std::printf("ras-migrate: %d checks, %d failures, %lld cycles\n", checks, failures, (long long)bench.cycle_);
  std::printf("ras-migrate: %s\n", failures == 0 ? "PASS" : "FAIL");
  return failures == 0 ? 0 : 1;
}
