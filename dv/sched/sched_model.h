// Scheduler testbench queue model
#pragma once

#include <cstdint>
#include <string>

namespace sched {

enum Kind : int {
  kHostRd,
  kHostWr,
  kHostRmw,
  kCbFill,
  kCbWb,
  kScrub,
  kMigrate,
  kMaintRd,
  kMaintWr,
  kRawRd,
  kRawWr,
  kForward,
  kKinds
};

enum Source : int { kSrcCb, kSrcHost, kSrcMaint, kSources };

enum RowCode { kRowNop, kRowAct, kRowPre, kRowPrea, kRowRefab, kRowRefpb, kRowMrs, kRowPde, kRowPdx, kRowSre, kRowSrx };
enum ColCode { kColNop, kColRd, kColRda, kColWr, kColWra };

constexpr int kQueueDepth = 64;
constexpr int kHostSlots = 52;
constexpr int kCbSlots = 4;
constexpr int kCbLoanSlots = 8;
constexpr int kMaintSlots = 8;
constexpr int kHostWriteSlots = 32;
constexpr int kWdsSlots = 32;
constexpr int kMergeSlots = 40;
constexpr int kPoolDepth = 32;
constexpr int kBanks = 64;
constexpr int kIds = 512;

// Default parameter set
constexpr int kWr = 8, kRtp = 3;
constexpr int kRfcab = 168, kRfcpb = 96, kXp = 4, kXs = 173, kRl = 10, kWl = 4;
constexpr int kRdDoneDelay = kRl + 6;

const char* const kKindNames[] = {"HOST_RD", "HOST_WR", "HOST_RMW", "CB_FILL", "CB_WB",  "SCRUB",
                                  "MIGRATE", "MAINT_RD", "MAINT_WR", "RAW_RD", "RAW_WR", "FORWARD"};
const char* const kRowNames[] = {"NOP", "ACT", "PRE", "PREA", "REFAB", "REFPB", "MRS", "PDE", "PDX", "SRE", "SRX"};
const char* const kColNames[] = {"NOP", "RD", "RDA", "WR", "WRA"};

inline const char* kind_name(int kind) { return kind >= 0 && kind < kKinds ? kKindNames[kind] : "?"; }
inline const char* row_name(int code) { return code >= 0 && code <= kRowSrx ? kRowNames[code] : "?"; }
inline const char* col_name(int code) { return code >= 0 && code <= kColWra ? kColNames[code] : "?"; }

inline bool is_host(int k) { return k == kHostRd || k == kHostWr || k == kHostRmw; }
inline bool is_host_write(int k) { return k == kHostWr || k == kHostRmw; }
inline bool read_then_write(int k) { return k == kHostRmw || k == kScrub || k == kMigrate; }
inline bool plain_write(int k) { return k == kHostWr || k == kCbWb || k == kMaintWr || k == kRawWr; }
inline bool read_only(int k) { return k == kHostRd || k == kCbFill || k == kMaintRd || k == kRawRd; }
inline bool writes_new_data(int k) { return k == kHostWr || k == kHostRmw || k == kCbWb || k == kMaintWr || k == kRawWr; }
// Writes that wait for buf_ready, since maintenance data is in the merge buffer from acceptance
inline bool needs_buffer(int k) { return k == kHostWr || k == kHostRmw; }
// Writes whose data the datapath still reports through buf_ready
inline bool reports_buffer(int k) { return needs_buffer(k) || k == kMaintWr || k == kRawWr; }
// Reads that may issue in either direction
inline bool either_direction_read(int k) { return k == kHostRmw || k == kScrub || k == kMigrate || k == kCbFill; }
inline bool writes_at_all(int k) { return plain_write(k) || read_then_write(k); }
inline bool is_maint(int k) {
  return k == kScrub || k == kMigrate || k == kMaintRd || k == kMaintWr || k == kRawRd || k == kRawWr;
}

inline int bank_of(uint32_t addr) { return (addr >> 4) & 63; }
inline int row_of(uint32_t addr) { return addr >> 10; }
inline int col_of(uint32_t addr) { return addr & 15; }
inline uint32_t make_addr(int row, int bank, int col) {
  return (uint32_t(row) << 10) | (uint32_t(bank) << 4) | uint32_t(col);
}

struct Request {
  int kind = kHostRd;
  uint32_t addr = 0;
  int port = 0;
  int tag = 0;
  int buf = 0;
  int profile = 0;
  int new_profile = 0;
  int source = kSrcHost;
  int64_t created = 0;
  bool pinned = false;
  int line = -1;      // check-column line that the entry pins, or that a fill or writeback serves
  uint32_t ccol = 0;  // {pinned, line, slot, class} as the request carries it
  int id() const { return port * 64 + tag; }
};

enum class Need { kNone, kRead, kWrite, kForward };
enum class Forward { kNo, kMay, kMust };

struct Entry {
  int64_t seq = 0;
  Request req;
  int64_t enq = 0;
  int64_t target_near = -1;  // youngest older entry still valid in the enqueue cycle
  int64_t target_far = -1;   // the same, leaving out entries that complete in that cycle
  Forward forward = Forward::kNo;
  int64_t forward_from = -1;  // full write that a forward would copy
  int64_t expect_version = 0;
  int64_t new_version = 0;
  int64_t observed = -1;
  int dut_index = -1;

  int64_t data_ready = INT64_MAX;
  int reads_issued = 0;
  int reads_done = 0;
  int ue_count = 0;
  bool last_ue = false;
  bool last_ce = false;
  int64_t last_read_issue = -1;
  int64_t last_read_done = -1;
  bool write_needed = false;
  bool write_issued = false;
  bool complete = false;
  int64_t complete_cycle = INT64_MAX;

  // Per-cycle pick state
  int ready_run = 0;
  int ready_run_prev = 0;
  int64_t stall_free = 0;  // cycles counted against the directed bounds
  int64_t waited = 0;
  int older_at_enq = 0;
  bool bound_reported = false;
  bool turn_reported = false;
  int64_t turn_count = 0;
  int64_t read_wait = 0;  // cycles counted against the maintenance read bound
  int64_t first_read = -1;
  int64_t murg_since = -1;  // first cycle of the current run as an urgent maintenance read

  int bank() const { return bank_of(req.addr); }
  int row() const { return row_of(req.addr); }
  bool valid_at(int64_t cycle) const { return !complete || complete_cycle >= cycle; }

  Need need() const {
    if (complete) return Need::kNone;
    const int k = req.kind;
    if (k == kHostRd) {
      if (forward == Forward::kMust) return Need::kForward;
      if (reads_issued == 0) return Need::kRead;
      if (reads_issued == 1 && reads_done == 1 && last_ue) return Need::kRead;
      return Need::kNone;
    }
    if (plain_write(k)) return write_issued ? Need::kNone : Need::kWrite;
    if (k == kCbFill) {
      if (reads_issued == 0) return Need::kRead;
      if (reads_issued == 1 && reads_done == 1 && last_ue) return Need::kRead;
      return Need::kNone;
    }
    if (read_then_write(k)) {
      if (reads_issued == 0) return Need::kRead;
      if (reads_issued > reads_done) return Need::kNone;
      if (reads_done == 1 && last_ue) return Need::kRead;
      return write_needed && !write_issued ? Need::kWrite : Need::kNone;
    }
    return reads_issued == 0 ? Need::kRead : Need::kNone;
  }
};

// kCcolBanks keeps one row open in each bank that holds a check column of the lines in use
enum class AddrMode { kHot, kWide, kUniform, kStream, kMixed, kCcolBanks };
enum class Pattern {
  kRandom,
  kDr2,
  kDr3,
  kPerfRandom,
  kPerfStream,
  kMaintAge,
  kFillFull,
  kFillHits,
  kFreedEntry,
  kMaintRead,
  kMigrateBatch,
  kUrgentTurn,
  kPartialChain,
  kForwardChain
};

struct StreamConfig {
  std::string name;
  uint64_t seed = 1;
  int64_t cycles = 20000;
  int age_cap = 256;
  int maint_age_cap = 32;
  int wr_high = 24;
  int wr_low = 8;
  Pattern pattern = Pattern::kRandom;
  AddrMode mode = AddrMode::kHot;
  int hot_banks = 3;
  int hot_rows = 2;
  int hot_cols = 2;

  double host_rate = 0.6;
  double cb_rate = 0.05;
  double maint_rate = 0.05;
  int w_host_rd = 5, w_host_wr = 3, w_host_rmw = 2;
  int w_fill = 1, w_wb = 1;
  int w_scrub = 2, w_migrate = 1, w_maint_rd = 1, w_maint_wr = 1, w_raw_rd = 1, w_raw_wr = 1;

  // Check-column lines: share of host and maintenance requests that pin one, lines in use, and the chance
  // per cycle that an unpinned line is evicted
  double pin_rate = 0;
  int ccol_lines = 8;
  double evict_rate = 0.05;
  double fill_ue = 0.05;  // first read of a line's fill

  // Chance per cycle that a cache lookup starts to wait for a queued writeback, which it then does until that
  // writeback issues
  double wb_wait_rate = 0;

  double ue_first = 0.05;
  double ue_second = 0.3;
  double ce = 0.2;
  int data_delay_max = 12;
  int pool_delay_max = 20;

  bool refresh = true;
  int refpb_interval = 29;
  int64_t refab_interval = 0;
  double power_rate = 0;
  double hold_rate = 0;
  double bare_pre_rate = 0;
  double block_rate = 0;
  int64_t measure_from = -1;
  int64_t trace_from = -1;
  int64_t trace_to = -1;
};

}  // namespace sched
