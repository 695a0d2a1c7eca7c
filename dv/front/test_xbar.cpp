// Switch throughput and integrity test
#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vlk_xbar.h"
#include "bits.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

constexpr int kPorts = 8;
constexpr int kPcs = 8;
constexpr int kWdbEntries = 64;
constexpr int kRobSlots = 64;
constexpr int kHostCredits = 56;
constexpr int kWrCredits = 32;
constexpr int kPoolDepth = 32;
constexpr double kTarget = 0.90;
// Round robin on both sides bounds the wait; 2 x N^2 cycles leaves room for the queue ahead
constexpr int kWaitLimit = 2 * kPorts * kPcs;
// Lines of other ports that a PC may take ahead of the oldest line of a port, and for a write the holds
// of the PC's write credits for the other ports' writes on top
constexpr int kOvertakeLimit = kPorts * kPcs - 1;
constexpr int kWriteOvertakeLimit = kOvertakeLimit + kPorts - 1;

struct Req {
  uint64_t offered = 0;
  uint64_t taken = 0;
  uint64_t head = 0;
  uint32_t serial = 0;
  int others_taken = 0;
  int other_writes_taken = 0;
  int port = 0;
  int pc = 0;
  bool write = false;
  bool full = false;
  int tag = 0;
  int wdb = 0;
};

struct Beat {
  uint64_t serial = 0;
  int port = 0;
  int tag = 0;
  int slot = -1;
  int resp = 0;
  Line data;
};

struct CreditReturn {
  uint64_t due = 0;
  bool write = false;
};

// Cycles in which a PC may return a credit of one kind, if it owes one
using CreditSlots = std::function<bool(uint64_t)>;

// Worst count of lines taken ahead of one line, with the line it was seen on
struct Overtake {
  int count = -1;
  int port = 0;
  int pc = 0;
  uint64_t head = 0;
  uint64_t cycle = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), dut_(new Vlk_xbar) {
    for (int c = 0; c < kPcs; c++) min_wr_credits[c] = kWrCredits;
  }

  // Return a PC's credits in the given cycles only, each kind after its own delay; an empty pattern
  // leaves that kind on the delay alone
  void set_credit_pattern(int pc, CreditSlots host, CreditSlots write) {
    patterned_[pc] = true;
    host_slots_[pc] = std::move(host);
    wr_slots_[pc] = std::move(write);
  }

  void clear_credit_patterns() {
    for (int c = 0; c < kPcs; c++) {
      host_slots_[c] = nullptr;
      wr_slots_[c] = nullptr;
    }
  }

  // Longest wait of a line at the head of its port's order for one PC, the waiting heads included
  uint64_t longest_head_wait(int pc) const {
    uint64_t longest = max_head_wait_pc[pc];
    for (int p = 0; p < kPorts; p++)
      if (!expect_[p][pc].empty()) longest = std::max(longest, cycle - expect_[p][pc].front().head);
    return longest;
  }

  // Worst overtake counts, the lines still waiting included
  Overtake open_worst(bool write) const {
    Overtake worst = write ? worst_write : worst_read;
    for (int p = 0; p < kPorts; p++) {
      for (int c = 0; c < kPcs; c++) {
        if (expect_[p][c].empty() || expect_[p][c].front().write != write) continue;
        const Req& req = expect_[p][c].front();
        int count = overtake_count(req);
        if (count > worst.count) worst = {count, p, c, req.head, cycle};
      }
    }
    return worst;
  }

  bool open_within_limits() const {
    return open_worst(false).count <= kOvertakeLimit && open_worst(true).count <= write_overtake_limit();
  }

  int write_overtake_limit() const { return write_credits_plenty ? kOvertakeLimit : kWriteOvertakeLimit; }

  // Cycle in which the first line of a port for a PC reached that PC, 0 while it has not
  uint64_t first_arrival(int port, int pc) const { return first_arrival_[port][pc]; }

  // Lines taken ahead of that first line, so far if it is still waiting
  int first_taken_ahead(int port, int pc) const {
    if (first_arrival_[port][pc] || expect_[port][pc].empty()) return first_taken_ahead_[port][pc];
    return overtake_count(expect_[port][pc].front());
  }

  int queued_lines(int port, int pc) const { return int(expect_[port][pc].size()); }

  // Test state and counters
  uint64_t cycle = 0;
  int errors = 0;
  bool gen_requests = false;
  int request_percent = 100;
  bool gen_synthetic = false;
  bool hold_credits[kPcs] = {};
  uint64_t req_count[kPcs] = {};
  uint64_t pop_count[kPcs] = {};
  uint64_t delivered = 0;
  uint64_t accepted = 0;
  uint64_t max_wait = 0;
  uint64_t max_head_wait = 0;
  uint64_t max_head_wait_pc[kPcs] = {};

  // Traffic shape: share of writes, and lines a port keeps waiting for a PC at most (0 for no cap)
  int write_percent = 50;
  int pc_cap[kPcs] = {};

  // Lines of other ports taken ahead of each line, counted from the cycle it becomes the oldest of its
  // port for its PC. A write counts every line while its PC has write credits to spare, and otherwise
  // the other ports' writes alone.
  bool write_credits_plenty = false;
  Overtake worst_read;
  Overtake worst_write;
  int min_wr_credits[kPcs];

  // Lines of one port watched while one PC holds its credits
  int watch_port = -1;
  int watch_pc = -1;
  uint64_t watch_other = 0;
  uint64_t watch_held = 0;
  uint64_t watch_other_max = 0;

  void error(const std::string& what) {
    if (errors < 20) std::printf("  ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
    errors++;
  }

  // Reset, then run the first clock edge out of reset; READY must be low before it and high after
  bool reset() {
    dut_->rst_ni = 0;
    Verilated::assertOn(true);
    dut_->clk_i = 0;
    dut_->eval();
    for (int i = 0; i < 3; i++) tick_clock();
    bool low_in_reset = dut_->req_ready_o == 0;
    dut_->req_valid_i = 0;
    dut_->pc_host_credit_i = 0;
    dut_->pc_wr_credit_i = 0;
    dut_->pc_rsp_avail_i = 0;
    dut_->pc_rsp_valid_i = 0;
    dut_->rst_ni = 1;
    dut_->eval();
    bool low_at_release = dut_->req_ready_o == 0;
    tick_clock();
    bool high_after = dut_->req_ready_o == (1u << kPorts) - 1;
    return low_in_reset && low_at_release && high_after;
  }

  bool quiet() const {
    for (int p = 0; p < kPorts; p++) {
      if (cur_[p].valid || wdb_read_[p].valid || !plan_[p].empty()) return false;
      for (int c = 0; c < kPcs; c++)
        if (!expect_[p][c].empty()) return false;
      if (!deliver_[p].empty()) return false;
    }
    for (int c = 0; c < kPcs; c++) {
      if (wdata_expect_[c].valid || rsp_out_[c].valid) return false;
      for (int p = 0; p < kPorts; p++)
        if (!pool_[c][p].empty()) return false;
    }
    return true;
  }

  void step() {
    drive_inputs();
    dut_->eval();
    check_registered_outputs();
    handle_combinational_outputs();
    tick_clock();
    cycle++;
  }

  // Queue a line for a port to present once it has the buffer entry for it
  void plan(int port, int pc, bool write) { plan_[port].push_back({pc, write}); }

  bool plan_done(int port) const { return plan_[port].empty() && !cur_[port].valid; }

  // Drop the planned lines that no port has presented yet
  void clear_plans() {
    for (int p = 0; p < kPorts; p++) plan_[p].clear();
  }

  // Issue one request on an idle switch and check the bypass timing
  bool directed_latency(int port, int pc, bool write) {
    Req req = make_request(port, pc, write);
    cur_[port] = {true, req};
    drive_inputs();
    dut_->eval();
    bool ready = get_bits(uint64_t(dut_->req_ready_o), port, 1);
    bool early_read = get_bits(uint64_t(dut_->wdb_rd_valid_o), port, 1);
    check_registered_outputs();
    handle_combinational_outputs();
    tick_clock();
    cycle++;
    drive_inputs();
    dut_->eval();
    bool at_pc = get_bits(uint64_t(dut_->pc_req_valid_o), pc, 1);
    bool wdb_read = get_bits(uint64_t(dut_->wdb_rd_valid_o), port, 1);
    bool ok = ready && at_pc && !early_read && (wdb_read == write);
    check_registered_outputs();
    handle_combinational_outputs();
    tick_clock();
    cycle++;
    if (write) {
      drive_inputs();
      dut_->eval();
      ok = ok && get_bits(uint64_t(dut_->pc_wdata_valid_o), pc, 1);
      check_registered_outputs();
      handle_combinational_outputs();
      tick_clock();
      cycle++;
    }
    return ok;
  }

  // Put one read beat in a pool, as the PC's read path does
  void add_beat(int pc, int port) {
    Beat beat;
    beat.serial = next_beat_serial_++;
    beat.port = port;
    beat.tag = int(rng_.below(64));
    beat.data = rng_.line();
    pool_[pc][port].push_back(beat);
  }

  // Longest wait at the head of a port's order for a PC, counting the heads not yet granted
  uint64_t longest_head_wait() const {
    uint64_t longest = max_head_wait;
    for (int p = 0; p < kPorts; p++) {
      for (int c = 0; c < kPcs; c++) {
        if (!expect_[p][c].empty()) longest = std::max(longest, cycle - expect_[p][c].front().head);
      }
    }
    return longest;
  }

  int queued_beats(int pc) const {
    int total = 0;
    for (int p = 0; p < kPorts; p++) total += int(pool_[pc][p].size());
    return total;
  }

 private:
  struct Pending {
    bool valid = false;
    Req req;
  };
  struct WdbRead {
    bool valid = false;
    int idx = 0;
  };
  struct BeatSlot {
    bool valid = false;
    Beat beat;
  };
  struct Delivery {
    uint64_t due = 0;
    Beat beat;
  };

  Rng rng_;
  std::unique_ptr<Vlk_xbar> dut_;

  // Port side
  struct Planned {
    int pc = 0;
    bool write = false;
  };

  Pending cur_[kPorts];
  std::deque<Planned> plan_[kPorts];
  uint32_t next_serial_[kPorts] = {};
  bool slot_busy_[kPorts][kRobSlots] = {};
  bool wdb_busy_[kPorts][kWdbEntries] = {};
  Req wdb_owner_[kPorts][kWdbEntries];
  Line wdb_data_[kPorts][kWdbEntries];
  uint64_t wdb_strb_[kPorts][kWdbEntries] = {};
  WdbRead wdb_read_[kPorts];
  std::deque<Req> expect_[kPorts][kPcs];
  std::deque<Delivery> deliver_[kPorts];

  // PC side
  bool patterned_[kPcs] = {};
  CreditSlots host_slots_[kPcs];
  CreditSlots wr_slots_[kPcs];
  std::deque<uint64_t> host_due_[kPcs];
  std::deque<uint64_t> wr_due_[kPcs];
  uint64_t first_arrival_[kPorts][kPcs] = {};
  int first_taken_ahead_[kPorts][kPcs] = {};
  int host_returned_[kPcs] = {};
  int wr_returned_[kPcs] = {};
  int host_returned_prev_[kPcs] = {};
  int wr_returned_prev_[kPcs] = {};
  int host_returned_prev2_[kPcs] = {};
  int wr_returned_prev2_[kPcs] = {};
  int host_granted_[kPcs] = {};
  int wr_granted_[kPcs] = {};
  std::deque<CreditReturn> returns_[kPcs];
  Pending wdata_expect_[kPcs];
  std::deque<Beat> pool_[kPcs][kPorts];
  BeatSlot rsp_out_[kPcs];
  uint64_t next_beat_serial_ = 1;

  void tick_clock() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    if (assertion_fired()) error("assertion failed");
  }

  Req make_request(int port, int pc, bool write) {
    Req req;
    req.serial = next_serial_[port]++ & 0xffffff;
    req.port = port;
    req.pc = pc;
    req.write = write;
    req.offered = cycle;
    req.tag = int(rng_.below(64));
    if (write) {
      int idx = int(rng_.below(kWdbEntries));
      while (wdb_busy_[port][idx]) idx = (idx + 1) % kWdbEntries;
      req.wdb = idx;
      wdb_busy_[port][idx] = true;
      wdb_data_[port][idx] = rng_.line();
      wdb_strb_[port][idx] = rng_.chance(50) ? ~uint64_t(0) : rng_.next();
      req.full = (wdb_strb_[port][idx] == ~uint64_t(0));
      wdb_owner_[port][idx] = req;
    } else {
      int slot = int(rng_.below(kRobSlots));
      while (slot_busy_[port][slot]) slot = (slot + 1) % kRobSlots;
      req.tag = slot;
      slot_busy_[port][slot] = true;
      req.wdb = int(rng_.below(kWdbEntries));
    }
    return req;
  }

  // Random destination, drawn again among the PCs under their cap when it falls on a capped one
  int pick_pc(int port) {
    int pc = int(rng_.below(kPcs));
    if (pc_cap[pc] == 0 || queued_lines(port, pc) < pc_cap[pc]) return pc;
    int open[kPcs];
    int count = 0;
    for (int c = 0; c < kPcs; c++)
      if (pc_cap[c] == 0 || queued_lines(port, c) < pc_cap[c]) open[count++] = c;
    return count ? open[rng_.below(uint32_t(count))] : -1;
  }

  int overtake_count(const Req& req) const {
    return req.write && !write_credits_plenty ? req.other_writes_taken : req.others_taken;
  }

  // Count a line taken by a PC against the oldest line of every other port for it
  void count_overtakes(int pc, int port, bool write) {
    for (int p = 0; p < kPorts; p++) {
      if (p == port || expect_[p][pc].empty()) continue;
      Req& waiting = expect_[p][pc].front();
      waiting.others_taken++;
      if (write) waiting.other_writes_taken++;
    }
  }

  // Record the overtake count of a line granted now
  void close_overtakes(const Req& req) {
    int count = overtake_count(req);
    int limit = req.write ? write_overtake_limit() : kOvertakeLimit;
    Overtake& worst = req.write ? worst_write : worst_read;
    if (count > worst.count) worst = {count, req.port, req.pc, req.head, cycle};
    if (first_arrival_[req.port][req.pc] == cycle) first_taken_ahead_[req.port][req.pc] = count;
    if (count <= limit) return;
    error(std::string(req.write ? "write" : "read") + " of port " + std::to_string(req.port) + " reached PC " +
          std::to_string(req.pc) + " after " + std::to_string(count) + " lines of other ports, limit " +
          std::to_string(limit) + ", oldest from cycle " + std::to_string(req.head));
  }

  int busy_slots(int port) const {
    int total = 0;
    for (int i = 0; i < kRobSlots; i++) total += slot_busy_[port][i];
    return total;
  }

  int busy_wdb(int port) const {
    int total = 0;
    for (int i = 0; i < kWdbEntries; i++) total += wdb_busy_[port][i];
    return total;
  }

  static uint64_t encode(const Req& req) {
    uint64_t word = 0;
    word = set_bits(word, layout::kReqAddr, 24, req.serial);
    word = set_bits(word, layout::kReqWdbIdx, 6, uint64_t(req.wdb));
    word = set_bits(word, layout::kReqTag, 6, uint64_t(req.tag));
    word = set_bits(word, layout::kReqFull, 1, req.full);
    word = set_bits(word, layout::kReqWrite, 1, req.write);
    word = set_bits(word, layout::kReqPort, 3, uint64_t(req.port));
    word = set_bits(word, layout::kReqPc, 3, uint64_t(req.pc));
    return word;
  }

  void drive_inputs() {
    // Requests, new ones drawn at random destinations
    uint32_t valid = 0;
    for (int p = 0; p < kPorts; p++) {
      // A port sends a line only while it holds the buffer entry that the line names
      bool wdb_free = busy_wdb(p) < kWdbEntries - 1;
      bool slot_free = busy_slots(p) < kRobSlots;
      if (!cur_[p].valid && !plan_[p].empty()) {
        Planned next = plan_[p].front();
        if (next.write ? wdb_free : slot_free) {
          plan_[p].pop_front();
          cur_[p] = {true, make_request(p, next.pc, next.write)};
        }
      } else if (!cur_[p].valid && gen_requests && rng_.chance(uint32_t(request_percent))) {
        bool write = wdb_free && (rng_.chance(uint32_t(write_percent)) || !slot_free);
        int pc = write || slot_free ? pick_pc(p) : -1;
        if (pc >= 0) cur_[p] = {true, make_request(p, pc, write)};
      }
      uint64_t word = cur_[p].valid ? encode(cur_[p].req) : (rng_.next() & ((uint64_t(1) << 44) - 1));
      if (!cur_[p].valid) word = set_bits(word, layout::kReqPort, 3, uint64_t(p));
      set_bits(dut_->req_i.data(), layout::kHostReqW * p, layout::kHostReqW, word);
      if (cur_[p].valid) valid |= 1u << p;
    }
    dut_->req_valid_i = valid;

    // Write lines read in the previous cycle
    for (int p = 0; p < kPorts; p++) {
      Line data = rng_.line();
      uint64_t strb = rng_.next();
      if (wdb_read_[p].valid) {
        data = wdb_data_[p][wdb_read_[p].idx];
        strb = wdb_strb_[p][wdb_read_[p].idx];
      }
      set_line(dut_->wdb_rd_data_i.data(), layout::kWdataW * p, data);
      set_bits(dut_->wdb_rd_data_i.data(), layout::kWdataW * p + layout::kDataW, 64, strb);
    }

    // Credit returns, at most one of each kind per PC and cycle
    uint32_t host_ret = 0;
    uint32_t wr_ret = 0;
    for (int c = 0; c < kPcs; c++) {
      host_returned_prev2_[c] = host_returned_prev_[c];
      wr_returned_prev2_[c] = wr_returned_prev_[c];
      host_returned_prev_[c] = host_returned_[c];
      wr_returned_prev_[c] = wr_returned_[c];
      if (hold_credits[c]) continue;
      if (patterned_[c]) {
        if (!host_due_[c].empty() && host_due_[c].front() <= cycle && (!host_slots_[c] || host_slots_[c](cycle))) {
          host_due_[c].pop_front();
          host_ret |= 1u << c;
          host_returned_[c]++;
        }
        if (!wr_due_[c].empty() && wr_due_[c].front() <= cycle && (!wr_slots_[c] || wr_slots_[c](cycle))) {
          wr_due_[c].pop_front();
          wr_ret |= 1u << c;
          wr_returned_[c]++;
        }
        continue;
      }
      if (returns_[c].empty() || returns_[c].front().due > cycle) continue;
      CreditReturn ret = returns_[c].front();
      returns_[c].pop_front();
      host_ret |= 1u << c;
      host_returned_[c]++;
      if (ret.write) {
        wr_ret |= 1u << c;
        wr_returned_[c]++;
      }
    }
    dut_->pc_host_credit_i = host_ret;
    dut_->pc_wr_credit_i = wr_ret;

    // Return pools, topped up with beats for random ports under saturation
    uint64_t avail = 0;
    for (int c = 0; c < kPcs; c++) {
      while (gen_synthetic && queued_beats(c) < kPoolDepth) {
        Beat beat;
        beat.serial = next_beat_serial_++;
        beat.port = int(rng_.below(kPorts));
        beat.tag = int(rng_.below(64));
        beat.resp = rng_.chance(10) ? 2 : 0;
        beat.data = rng_.line();
        pool_[c][beat.port].push_back(beat);
      }
      for (int p = 0; p < kPorts; p++)
        if (!pool_[c][p].empty()) avail |= uint64_t(1) << (8 * c + p);
    }
    dut_->pc_rsp_avail_i = avail;

    // Pool read data, one cycle after the pop
    uint32_t rsp_valid = 0;
    for (int c = 0; c < kPcs; c++) {
      unsigned base = layout::kRspW * c;
      Beat beat;
      if (rsp_out_[c].valid) {
        beat = rsp_out_[c].beat;
        rsp_valid |= 1u << c;
      } else {
        beat.port = int(rng_.below(8));
        beat.data = rng_.line();
      }
      set_line(dut_->pc_rsp_i.data(), base, beat.data);
      set_bits(dut_->pc_rsp_i.data(), base + layout::kRspResp, 2, uint64_t(beat.resp));
      set_bits(dut_->pc_rsp_i.data(), base + layout::kRspTag, 6, uint64_t(beat.tag));
      set_bits(dut_->pc_rsp_i.data(), base + layout::kRspPort, 3, uint64_t(beat.port));
      rsp_out_[c].valid = false;
    }
    dut_->pc_rsp_valid_i = rsp_valid;
  }

  void check_registered_outputs() {
    // Write data one cycle after its descriptor
    for (int c = 0; c < kPcs; c++) {
      bool valid = get_bits(uint64_t(dut_->pc_wdata_valid_o), c, 1);
      if (valid != wdata_expect_[c].valid) {
        error("PC " + std::to_string(c) + " write data valid " + std::to_string(valid) + ", expected " +
              std::to_string(wdata_expect_[c].valid));
      } else if (valid) {
        const Req& req = wdata_expect_[c].req;
        Line data = get_line(dut_->pc_wdata_o.data(), layout::kWdataW * c);
        uint64_t strb = get_bits(dut_->pc_wdata_o.data(), layout::kWdataW * c + layout::kDataW, 64);
        if (data != wdb_data_[req.port][req.wdb] || strb != wdb_strb_[req.port][req.wdb])
          error("PC " + std::to_string(c) + " write data differs for port " + std::to_string(req.port));
        wdb_busy_[req.port][req.wdb] = false;
      }
      wdata_expect_[c].valid = false;
    }

    // Descriptors, in order per port and PC
    for (int c = 0; c < kPcs; c++) {
      if (!get_bits(uint64_t(dut_->pc_req_valid_o), c, 1)) continue;
      uint64_t word = get_bits(dut_->pc_req_o.data(), layout::kHostReqW * c, layout::kHostReqW);
      int port = int(get_bits(word, layout::kReqPort, 3));
      if (int(get_bits(word, layout::kReqPc, 3)) != c) error("descriptor carries the wrong PC");
      if (expect_[port][c].empty()) {
        error("unexpected descriptor at PC " + std::to_string(c) + " from port " + std::to_string(port));
        continue;
      }
      Req req = expect_[port][c].front();
      expect_[port][c].pop_front();
      max_wait = std::max(max_wait, cycle - req.taken);
      if (first_arrival_[port][c] == 0) first_arrival_[port][c] = cycle;

      // Granted in the previous cycle, and the next line of the order is at the head from now
      max_head_wait = std::max(max_head_wait, cycle - 1 - req.head);
      max_head_wait_pc[c] = std::max(max_head_wait_pc[c], cycle - 1 - req.head);
      close_overtakes(req);
      count_overtakes(c, port, req.write);
      if (!expect_[port][c].empty()) expect_[port][c].front().head = cycle;
      if (word != encode(req))
        error("descriptor at PC " + std::to_string(c) + " from port " + std::to_string(port) +
              " is not the oldest queued one");
      if (port == watch_port) {
        if (c == watch_pc) {
          watch_held++;
        } else {
          watch_other++;
          watch_other_max = std::max(watch_other_max, cycle - req.offered);
        }
      }
      req_count[c]++;
      host_granted_[c]++;
      if (host_granted_[c] > kHostCredits + host_returned_prev2_[c]) error("host credit overrun");
      if (req.write) {
        wr_granted_[c]++;
        if (wr_granted_[c] > kWrCredits + wr_returned_prev2_[c]) error("write credit overrun");
        min_wr_credits[c] = std::min(min_wr_credits[c], kWrCredits + wr_returned_prev2_[c] - wr_granted_[c]);
        wdata_expect_[c] = {true, req};
      } else {
        Beat beat;
        beat.serial = next_beat_serial_++;
        beat.port = port;
        beat.tag = req.tag;
        beat.slot = req.tag;
        beat.resp = rng_.chance(5) ? 2 : 0;
        beat.data = rng_.line();
        pool_[c][port].push_back(beat);
      }
      uint64_t due = cycle + 1 + rng_.below(24);
      if (patterned_[c]) {
        host_due_[c].push_back(due);
        if (req.write) wr_due_[c].push_back(due);
      } else {
        returns_[c].push_back({due, req.write});
      }
    }

    // Returned beats, two cycles after their pop
    for (int p = 0; p < kPorts; p++) {
      bool valid = get_bits(uint64_t(dut_->rsp_valid_o), p, 1);
      bool due = !deliver_[p].empty() && deliver_[p].front().due == cycle;
      if (valid != due) {
        error("port " + std::to_string(p) + " response valid " + std::to_string(valid) + ", expected " +
              std::to_string(due));
        if (due) deliver_[p].pop_front();
        continue;
      }
      if (!valid) continue;
      Beat beat = deliver_[p].front().beat;
      deliver_[p].pop_front();
      unsigned base = layout::kRspW * p;
      if (get_line(dut_->rsp_o.data(), base) != beat.data ||
          int(get_bits(dut_->rsp_o.data(), base + layout::kRspTag, 6)) != beat.tag ||
          int(get_bits(dut_->rsp_o.data(), base + layout::kRspResp, 2)) != beat.resp ||
          int(get_bits(dut_->rsp_o.data(), base + layout::kRspPort, 3)) != p)
        error("port " + std::to_string(p) + " received a different beat");
      if (beat.slot >= 0) slot_busy_[p][beat.slot] = false;
      delivered++;
    }
  }

  void handle_combinational_outputs() {
    // Requests taken this cycle
    for (int p = 0; p < kPorts; p++) {
      if (!cur_[p].valid || !get_bits(uint64_t(dut_->req_ready_o), p, 1)) continue;
      cur_[p].req.taken = cycle;
      cur_[p].req.head = cycle;
      expect_[p][cur_[p].req.pc].push_back(cur_[p].req);
      cur_[p].valid = false;
      accepted++;
    }

    // Write line reads and accept tags, registered in the switch
    for (int p = 0; p < kPorts; p++) {
      bool read = get_bits(uint64_t(dut_->wdb_rd_valid_o), p, 1);
      bool accept = get_bits(uint64_t(dut_->wr_accept_valid_o), p, 1);
      wdb_read_[p].valid = read;
      if (read != accept) error("write line read and accept differ at port " + std::to_string(p));
      if (!read) continue;
      int idx = int(get_bits(uint64_t(dut_->wdb_rd_idx_o), 6 * p, 6));
      int tag = int(get_bits(uint64_t(dut_->wr_accept_tag_o), 6 * p, 6));
      wdb_read_[p].idx = idx;
      if (!wdb_busy_[p][idx]) error("read of a free write line at port " + std::to_string(p));
      if (wdb_owner_[p][idx].tag != tag) error("accept tag differs at port " + std::to_string(p));
    }

    // Pops from the return pools
    for (int c = 0; c < kPcs; c++) {
      if (!get_bits(uint64_t(dut_->pc_rsp_pop_o), c, 1)) continue;
      int port = int(get_bits(uint64_t(dut_->pc_rsp_pop_port_o), 3 * c, 3));
      if (pool_[c][port].empty()) {
        error("pop without a beat at PC " + std::to_string(c));
        continue;
      }
      Beat beat = pool_[c][port].front();
      pool_[c][port].pop_front();
      rsp_out_[c] = {true, beat};
      deliver_[port].push_back({cycle + 2, beat});
      pop_count[c]++;
    }
  }
};

using Tally = std::function<void(const std::string&, bool)>;

void print_worst(const char* kind, const Overtake& worst, int limit) {
  if (worst.count < 0) {
    std::printf("  worst %s: no %s reached a PC\n", kind, kind);
    return;
  }
  std::printf("  worst %s: %d lines of other ports ahead, limit %d (port %d at PC %d, oldest from cycle %llu to %llu)\n",
              kind, worst.count, limit, worst.port, worst.pc, (unsigned long long)worst.head,
              (unsigned long long)worst.cycle);
}

// Run until every line has reached its PC and every beat its port, with credits on their delay alone
bool drain(Bench& bench) {
  bench.gen_requests = false;
  bench.clear_plans();
  bench.clear_credit_patterns();
  int cycles = 0;
  while (!bench.quiet() && cycles < 20000) {
    bench.step();
    cycles++;
  }
  for (int i = 0; i < 50; i++) bench.step();
  std::printf("  drained in %d cycles\n", cycles);
  return bench.quiet();
}

// Deterministic draw for credit slots, from the seed, the PC and the cycle
uint64_t mix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

// One PC returns a host credit every few cycles while every port keeps lines queued for every PC
void test_credit_interval(uint64_t seed, const Tally& tally) {
  const int pc = 0;
  const int cycles = 6000;
  for (int interval = 2; interval <= 9; interval++) {
    std::printf("test: PC %d returns a host credit every %d cycles, 8 ports loading every PC\n", pc, interval);
    Bench bench(seed + uint64_t(interval));
    bool reset_ok = bench.reset();
    bench.gen_requests = true;
    bench.write_percent = 25;
    bench.write_credits_plenty = true;
    bench.pc_cap[pc] = 4;
    bench.set_credit_pattern(pc, [interval](uint64_t n) { return n % uint64_t(interval) == 0; }, nullptr);
    for (int i = 0; i < cycles; i++) bench.step();

    // Each line ahead and the line itself take one credit, and a declined grant costs at most one
    // cycle per other PC
    uint64_t wait_limit = uint64_t(kPorts * kPcs) * uint64_t(interval + kPcs);
    uint64_t wait = bench.longest_head_wait(pc);
    Overtake read = bench.open_worst(false);
    Overtake write = bench.open_worst(true);
    int spare = kWrCredits;
    for (int c = 0; c < kPcs; c++) spare = std::min(spare, bench.min_wr_credits[c]);
    std::printf("  %llu lines reached PC %d in %d cycles\n", (unsigned long long)bench.req_count[pc], pc, cycles);
    print_worst("read", read, kOvertakeLimit);
    print_worst("write", write, kOvertakeLimit);
    std::printf("  longest wait at the head of a port's order for PC %d: %llu cycles, limit %llu\n", pc,
                (unsigned long long)wait, (unsigned long long)wait_limit);
    std::printf("  fewest write credits left at any PC: %d\n", spare);
    bool within = read.count <= kOvertakeLimit && write.count <= kOvertakeLimit && wait <= wait_limit;
    bool drained = drain(bench);
    std::string name = "PC " + std::to_string(pc) + " with a host credit every " + std::to_string(interval) +
                       " cycles takes each line within " + std::to_string(kOvertakeLimit) +
                       " lines of other ports and " + std::to_string(wait_limit) + " cycles";
    tally(name, reset_ok && within && spare > 0 && read.count >= 0 && write.count >= 0 && drained &&
                    bench.errors == 0);
  }
}

// One port's single write to PC 0 while other ports stream reads and writes to it and PC 0 returns a
// write credit every 20 cycles
void test_write_hold(uint64_t seed, const Tally& tally) {
  struct Scenario {
    int waiting;
    std::vector<int> readers;
    std::vector<int> writers;
  };
  const std::vector<Scenario> scenarios = {
      {3, {1}, {2}},
      {3, {0}, {1, 2, 4, 5, 6, 7}},
      {6, {4}, {5, 7}},
  };
  const int pc = 0;
  const int interval = 20;
  const int warmup = 800;
  const uint64_t wait_limit = uint64_t(kWriteOvertakeLimit + 1) * interval + 2 * kPcs;
  for (const Scenario& scenario : scenarios) {
    std::string readers;
    std::string writers;
    for (int port : scenario.readers) readers += (readers.empty() ? "" : ",") + std::to_string(port);
    for (int port : scenario.writers) writers += (writers.empty() ? "" : ",") + std::to_string(port);
    std::printf("test: port %d writes one line to PC %d, reads from port %s, writes from ports %s, a write credit "
                "every %d cycles\n",
                scenario.waiting, pc, readers.c_str(), writers.c_str(), interval);
    Bench bench(seed + uint64_t(scenario.waiting));
    bool reset_ok = bench.reset();
    bench.set_credit_pattern(pc, nullptr, [interval](uint64_t n) { return n % uint64_t(interval) == 0; });

    // Start the streams, then the single write once PC 0 is short of write credits
    for (int i = 0; i < 4000; i++) {
      for (int port : scenario.readers) bench.plan(port, pc, false);
      for (int port : scenario.writers) bench.plan(port, pc, true);
    }
    for (int i = 0; i < warmup; i++) bench.step();
    uint64_t start = bench.cycle;
    bench.plan(scenario.waiting, pc, true);
    while (bench.first_arrival(scenario.waiting, pc) == 0 && bench.cycle < start + 2 * wait_limit) bench.step();
    uint64_t arrival = bench.first_arrival(scenario.waiting, pc);
    int ahead = bench.first_taken_ahead(scenario.waiting, pc);
    Overtake write = bench.open_worst(true);
    Overtake read = bench.open_worst(false);
    if (arrival)
      std::printf("  write of port %d reached PC %d after %llu cycles, limit %llu, behind %d writes of other ports\n",
                  scenario.waiting, pc, (unsigned long long)(arrival - start), (unsigned long long)wait_limit, ahead);
    else
      std::printf("  write of port %d has not reached PC %d after %llu cycles, limit %llu, %d writes of other ports "
                  "taken meanwhile\n",
                  scenario.waiting, pc, (unsigned long long)(bench.cycle - start), (unsigned long long)wait_limit,
                  ahead);
    std::printf("  fewest write credits left at PC %d: %d\n", pc, bench.min_wr_credits[pc]);
    print_worst("write", write, kWriteOvertakeLimit);
    print_worst("read", read, kOvertakeLimit);
    bool within = arrival != 0 && arrival - start <= wait_limit && ahead <= kWriteOvertakeLimit &&
                  write.count <= kWriteOvertakeLimit && read.count <= kOvertakeLimit;
    bool drained = drain(bench);
    tally("port " + std::to_string(scenario.waiting) + "'s write reaches PC " + std::to_string(pc) +
              " past the writes of ports " + writers + " within " + std::to_string(kWriteOvertakeLimit) +
              " writes of other ports and " + std::to_string(wait_limit) + " cycles",
          reset_ok && within && bench.min_wr_credits[pc] == 0 && drained && bench.errors == 0);
  }
}

// Random credit patterns on a few PCs, host and write credits apart, over several seeds
void test_credit_mix(uint64_t seed, const Tally& tally) {
  const int seeds = 16;
  const int cycles = 4000;
  for (int run = 0; run < seeds; run++) {
    uint64_t run_seed = seed + 100 + uint64_t(run);
    std::printf("test: random credit patterns, seed %llu\n", (unsigned long long)run_seed);
    Bench bench(run_seed);
    Rng draw(run_seed * 31 + 5);
    bool reset_ok = bench.reset();
    bench.gen_requests = true;
    bench.write_percent = 20 + int(draw.below(50));

    // Draw one to three PCs, then a pattern for each kind of credit of each of them. A host pattern is
    // never left on the delay alone, and the other PCs keep their credits on it.
    auto pattern = [&](int pc, bool write, std::string& text) -> CreditSlots {
      uint64_t key = mix(run_seed * 64 + uint64_t(pc * 2 + write));
      switch (write ? draw.below(4) : 1 + draw.below(3)) {
        case 0:
          text = "delay";
          return nullptr;
        case 1: {
          uint64_t period = 2 + draw.below(write ? 24 : 11);
          uint64_t phase = draw.below(uint32_t(period));
          text = "every " + std::to_string(period);
          return [period, phase](uint64_t n) { return n % period == phase; };
        }
        case 2: {
          uint64_t percent = 5 + draw.below(40);
          text = std::to_string(percent) + "%";
          return [percent, key](uint64_t n) { return mix(key ^ n) % 100 < percent; };
        }
        default: {
          uint64_t on = 1 + draw.below(6);
          uint64_t off = 4 + draw.below(40);
          text = std::to_string(on) + " on " + std::to_string(off) + " off";
          return [on, off](uint64_t n) { return n % (on + off) < on; };
        }
      }
    };
    int patterned = 1 + int(draw.below(3));
    bool chosen[kPcs] = {};
    for (int i = 0; i < patterned; i++) {
      int pc = int(draw.below(kPcs));
      while (chosen[pc]) pc = (pc + 1) % kPcs;
      chosen[pc] = true;
      std::string host_text;
      std::string write_text;
      CreditSlots host = pattern(pc, false, host_text);
      CreditSlots write = pattern(pc, true, write_text);
      bench.pc_cap[pc] = 2 + int(draw.below(6));
      std::printf("  PC %d: host credits %s, write credits %s, %d lines per port at most\n", pc, host_text.c_str(),
                  write_text.c_str(), bench.pc_cap[pc]);
      bench.set_credit_pattern(pc, std::move(host), std::move(write));
    }
    for (int i = 0; i < cycles; i++) bench.step();
    Overtake read = bench.open_worst(false);
    Overtake write = bench.open_worst(true);
    print_worst("read", read, kOvertakeLimit);
    print_worst("write", write, kWriteOvertakeLimit);
    bool within = bench.open_within_limits();
    bool drained = drain(bench);
    tally("seed " + std::to_string(run_seed) + ": every line within " + std::to_string(kOvertakeLimit) +
              " lines of other ports, a write within " + std::to_string(kWriteOvertakeLimit) + " writes",
          reset_ok && within && read.count >= 0 && write.count >= 0 && drained && bench.errors == 0);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  keep_running_on_assertions();
  Verilated::assertOn(false);

  // Select the run: every check but the descriptor wait, or one named group alone
  std::string only;
  for (int arg = 1; arg < argc; arg++) {
    if (!std::strcmp(argv[arg], "--only") && arg + 1 < argc) only = argv[arg + 1];
  }
  bool wait_only = only == "wait";

  int passed = 0;
  int failed = 0;
  Tally tally = [&](const std::string& name, bool ok) {
    std::printf("%s: %s\n", ok ? "PASS" : "FAIL", name.c_str());
    (ok ? passed : failed)++;
    if (!ok) stop_here();
  };
  auto report = [&](const char* name, bool ok) {
    if (!wait_only) tally(name, ok);
  };

  // Credit patterns against the fairness of the request switch
  const std::vector<std::pair<std::string, std::function<void(uint64_t, const Tally&)>>> groups = {
      {"credit-interval", test_credit_interval},
      {"write-hold", test_write_hold},
      {"credit-mix", test_credit_mix},
  };
  for (const auto& group : groups) {
    if (only != group.first) continue;
    group.second(test_seed(7), tally);
    lk::write_coverage("front-xbar-" + only);
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
  }
  if (!only.empty() && !wait_only) {
    std::printf("unknown group %s\n", only.c_str());
    return 1;
  }

  Bench bench(test_seed(7));
  std::printf("test: reset\n");
  report("req_ready_o is low in reset and high from the first cycle out of reset", bench.reset());

  // Bypass timing on an idle switch
  std::printf("test: bypass timing\n");
  bool timing_ok = bench.directed_latency(2, 5, false) && bench.directed_latency(6, 1, true) &&
                   bench.directed_latency(0, 0, true);
  for (int i = 0; i < 20; i++) bench.step();
  report("request in cycle n reaches the PC in n+1 with its line read, write data in n+2",
         timing_ok && bench.errors == 0);

  // Pops from the one-cycle-old view of the pools
  std::printf("test: pool pop timing\n");
  int errors_before = bench.errors;
  uint64_t pops_before = bench.pop_count[3];
  bench.add_beat(3, 6);
  bench.step();
  bool idle_pop = bench.pop_count[3] == pops_before + 1;
  for (int i = 0; i < 4; i++) bench.step();
  std::printf("  beat in an idle pool popped in its first cycle: %s\n", idle_pop ? "yes" : "no");
  report("a beat that reaches an idle pool is popped in the same cycle", idle_pop && bench.errors == errors_before);

  const int stream = 200;
  pops_before = bench.pop_count[2];
  for (int i = 0; i < stream; i++) {
    bench.add_beat(2, 4);
    bench.step();
  }
  uint64_t streamed = bench.pop_count[2] - pops_before;
  for (int i = 0; i < 4; i++) bench.step();
  std::printf("  one beat per cycle into one pool for one port: %llu of %d popped on arrival\n",
              (unsigned long long)streamed, stream);
  report("a pool written every cycle is popped every cycle", streamed == uint64_t(stream));

  pops_before = bench.pop_count[5];
  uint64_t pops_other = bench.pop_count[1];
  for (int i = 0; i < stream; i++) {
    if (i % 2 == 0) bench.add_beat(5, 0);
    if (i % 3 == 0) bench.add_beat(1, 0);
    bench.step();
  }
  for (int i = 0; i < 20; i++) bench.step();
  uint64_t sparse = bench.pop_count[5] - pops_before + bench.pop_count[1] - pops_other;
  uint64_t sparse_expected = uint64_t((stream + 1) / 2 + (stream + 2) / 3);
  std::printf("  two pools that run dry and refill for one port: %llu of %llu popped\n",
              (unsigned long long)sparse, (unsigned long long)sparse_expected);
  report("a pool that ran dry since the old view is never popped",
         sparse == sparse_expected && bench.quiet() && bench.errors == errors_before);

  // Saturation with uniform random destinations
  std::printf("test: saturation, 8 ports x 8 PCs\n");
  errors_before = bench.errors;
  bench.gen_requests = true;
  bench.gen_synthetic = true;
  for (int i = 0; i < 2000; i++) bench.step();
  uint64_t req_start[kPcs];
  uint64_t pop_start[kPcs];
  for (int c = 0; c < kPcs; c++) {
    req_start[c] = bench.req_count[c];
    pop_start[c] = bench.pop_count[c];
  }
  const int window = 40000;
  for (int i = 0; i < window; i++) {
    bench.step();
    if ((i + 1) % 10000 == 0) std::printf("  %d cycles\n", i + 1);
  }
  double worst_req = 1.0;
  double worst_pop = 1.0;
  for (int c = 0; c < kPcs; c++) {
    double req_rate = double(bench.req_count[c] - req_start[c]) / window;
    double pop_rate = double(bench.pop_count[c] - pop_start[c]) / window;
    std::printf("  PC %d: requests %.3f per cycle, response beats %.3f per cycle\n", c, req_rate, pop_rate);
    worst_req = std::min(worst_req, req_rate);
    worst_pop = std::min(worst_pop, pop_rate);
  }
  std::printf("  worst PC: requests %.3f, responses %.3f, target %.2f\n", worst_req, worst_pop, kTarget);
  if (wait_only) {
    std::printf("  longest wait of a descriptor in the switch: %llu cycles, limit %d\n",
                (unsigned long long)bench.max_wait, kWaitLimit);
    tally("no descriptor starves", bench.max_wait <= uint64_t(kWaitLimit));
    lk::write_coverage("front-xbar-wait");
    std::printf("%d passed, %d failed\n", passed, failed);
    return failed == 0 ? 0 : 1;
  }
  std::printf("  longest wait at the head of a port's order for a PC: %llu cycles, limit %d\n",
              (unsigned long long)bench.longest_head_wait(), kWaitLimit);
  report("no line starves at the head of its port's order for its PC",
         bench.longest_head_wait() <= uint64_t(kWaitLimit));
  report("request switch moves at least 90% of a descriptor per cycle per PC", worst_req >= kTarget);
  report("response switch moves at least 90% of a beat per cycle per PC", worst_pop >= kTarget);

  // Credits withheld by two PCs, then released
  std::printf("test: credit starvation\n");
  bench.hold_credits[0] = true;
  bench.hold_credits[5] = true;
  for (int i = 0; i < 1500; i++) bench.step();
  bench.hold_credits[0] = false;
  bench.hold_credits[5] = false;
  for (int i = 0; i < 1500; i++) bench.step();
  report("no descriptor beyond the credits", bench.errors == errors_before);

  // Light random load
  std::printf("test: light load\n");
  bench.gen_synthetic = false;
  bench.request_percent = 20;
  for (int i = 0; i < 5000; i++) bench.step();

  // Drain and account for everything
  std::printf("test: drain\n");
  bench.gen_requests = false;
  int drain = 0;
  while (!bench.quiet() && drain < 20000) {
    bench.step();
    drain++;
  }
  for (int i = 0; i < 50; i++) bench.step();
  std::printf("  %llu requests accepted, %llu beats delivered, drained in %d cycles\n",
              (unsigned long long)bench.accepted, (unsigned long long)bench.delivered, drain);
  report("every request and beat delivered exactly once", bench.quiet() && bench.errors == errors_before);

  // One PC out of host credits, with one port sending lines to it and to the other PCs in turn
  std::printf("test: one PC out of credits, port 3 streaming to it and to the others\n");
  errors_before = bench.errors;
  const int held_pc = 6;
  const int held_port = 3;
  const int rounds = 40;
  const uint64_t other_limit = 4;
  bench.hold_credits[held_pc] = true;
  bench.watch_port = held_port;
  bench.watch_pc = held_pc;
  int held_lines = 0;
  int other_lines = 0;
  for (int i = 0; i < kHostCredits + 8; i++, held_lines++) bench.plan(held_port, held_pc, i % 2 == 1);
  for (int i = 0; i < rounds; i++) {
    bench.plan(held_port, held_pc, i % 2 == 0);
    bench.plan(held_port, held_pc, i % 2 == 1);
    bench.plan(held_port, (held_pc + 1 + i % (kPcs - 1)) % kPcs, i % 3 == 0);
    held_lines += 2;
    other_lines++;
  }
  int sent = 0;
  while (!bench.plan_done(held_port) && sent < 4000) {
    bench.step();
    sent++;
  }
  for (int i = 0; i < 20; i++) bench.step();
  std::printf("  %d lines planned in %d cycles, %llu of %d lines to other PCs reached them, slowest after %llu "
              "cycles, limit %llu\n",
              held_lines + other_lines, sent, (unsigned long long)bench.watch_other, other_lines,
              (unsigned long long)bench.watch_other_max, (unsigned long long)other_limit);
  std::printf("  %llu of %d lines to PC %d delivered while its credits are withheld\n",
              (unsigned long long)bench.watch_held, held_lines, held_pc);
  report("a PC out of credits holds no line of the port for another PC",
         bench.plan_done(held_port) && bench.watch_other == uint64_t(other_lines) &&
             bench.watch_held == uint64_t(kHostCredits) &&
             bench.watch_other_max <= other_limit && bench.errors == errors_before);

  std::printf("test: credits returned\n");
  bench.hold_credits[held_pc] = false;
  drain = 0;
  while (!bench.quiet() && drain < 20000) {
    bench.step();
    drain++;
  }
  for (int i = 0; i < 50; i++) bench.step();
  std::printf("  %llu of %d lines to PC %d delivered, drained in %d cycles\n", (unsigned long long)bench.watch_held,
              held_lines, held_pc, drain);
  report("every held line reaches its PC once, in order and intact",
         bench.quiet() && bench.watch_held == uint64_t(held_lines) && bench.errors == errors_before);
  bench.watch_port = -1;

  for (const auto& group : groups) group.second(test_seed(7), tally);

  lk::write_coverage("front-xbar");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
