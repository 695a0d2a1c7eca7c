// AXI transactions as the testbench sees them
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "addr_map.h"
#include "common.h"

namespace tb {

enum Burst { kFixed = 0, kIncr = 1, kWrap = 2, kBurstRsvd = 3 };
enum Resp { kOkay = 0, kExOkay = 1, kSlvErr = 2, kDecErr = 3 };

struct Beat {
  uint64_t addr = 0;
  uint64_t line = 0;
  int lane_lo = 0;
  int lane_hi = 0;
  bool inside = true;
  int pc = 0;
  uint32_t key = 0;

  uint64_t lanes() const {
    const int width = lane_hi - lane_lo + 1;
    return (width >= 64 ? ~uint64_t{0} : ((uint64_t{1} << width) - 1)) << lane_lo;
  }
};

// Completion bound terms of one burst, taken where its count starts
struct BoundCount {
  int64_t start = kNever;
  uint32_t pcs = 0;
  int64_t all_beats = 0;
  int64_t own_beats = 0;
  std::array<int64_t, 8> requests{};
  int64_t applies = 0;
  std::array<int64_t, 8> maint{};
  int64_t stall = 0;
  int64_t r_held = 0;

  bool started() const { return start != kNever; }
};

struct Txn {
  uint64_t uid = 0;
  bool write = false;
  int port = 0;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;  // beats minus one
  int size = 6;
  int burst = kIncr;
  bool lock = false;
  std::vector<Beat> beats;
  std::vector<Line> wdata;
  std::vector<uint64_t> wstrb;

  // Progress
  uint64_t seq = 0;
  int64_t addr_cycle = kNever;
  int64_t last_w_cycle = kNever;
  int64_t done_cycle = kNever;
  int w_sent = 0;
  int r_received = 0;
  int aw_delay = 0;
  int aw_wait = 0;
  int w_before_aw = 0;

  // Completion bound bookkeeping, counted from the manager's start and from the chapter's start
  uint32_t pcs = 0;
  BoundCount manager_count;
  BoundCount chapter_count;
  int64_t r_held_at_first = kNever;
  int64_t bound = 0;
  double bound_use = 0;
  bool bound_reported = false;

  // Directed expectations: -1 lets the model decide
  std::vector<int> expect_resp;
  // Responses seen, for tests that inspect them
  std::vector<int> resp_seen;
  std::vector<Line> rdata_seen;
  int bresp = -1;

  int beat_count() const { return len + 1; }
  bool any_outside() const {
    for (const Beat& b : beats)
      if (!b.inside) return true;
    return false;
  }
};

using TxnPtr = std::shared_ptr<Txn>;

// Beat addresses and byte lanes of an AXI4 burst
// An AxSIZE above 6 is served as 64 bytes
inline void plan_beats(Txn& t, const AddrMap& map) {
  const uint64_t bytes = uint64_t{1} << std::min(t.size, 6);
  const uint64_t aligned = t.addr & ~(bytes - 1);
  const uint64_t total = bytes * uint64_t(t.len + 1);
  const uint64_t boundary = (t.addr / total) * total;
  const uint64_t addr_mask = (uint64_t{1} << 33) - 1;
  t.beats.resize(t.len + 1);
  t.pcs = 0;
  for (int n = 0; n <= t.len; n++) {
    Beat& b = t.beats[n];
    uint64_t addr;
    if (t.burst == kFixed) addr = t.addr;
    else if (t.burst == kWrap) addr = boundary + ((t.addr - boundary + n * bytes) % total);
    else addr = n == 0 ? t.addr : aligned + n * bytes;
    addr &= addr_mask;
    b.addr = addr;
    b.line = addr & ~uint64_t{63};
    if (n == 0 || t.burst == kFixed) {
      b.lane_lo = int(addr & 63);
      b.lane_hi = int(aligned & 63) + int(bytes) - 1;
    } else {
      b.lane_lo = int(addr & 63);
      b.lane_hi = b.lane_lo + int(bytes) - 1;
    }
    DramAddr d;
    b.inside = map.decode(addr, d);
    b.pc = d.pc;
    b.key = d.key();
    if (b.inside) t.pcs |= 1u << d.pc;
  }
}

}  // namespace tb
