// AXI port test against an AXI reference model and a PC model
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "Vlk_axi_port.h"
#include "addr_model.h"
#include "bits.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

constexpr int kPortId = 3;
constexpr unsigned kPcBits = 3;
constexpr int kOkay = 0;
constexpr int kSlverr = 2;
constexpr int kDecerr = 3;
constexpr int kFixed = 0;
constexpr int kIncr = 1;
constexpr int kWrap = 2;

uint64_t mix(uint64_t x) {
  x ^= x >> 31;
  x *= 0x7fb5d329728ea185ull;
  x ^= x >> 27;
  x *= 0x81dadef4bc2dd44dull;
  x ^= x >> 33;
  return x;
}

// Contents of a line that was never written
Line initial_line(uint64_t line) {
  Line l;
  for (int i = 0; i < 16; i++) l.w[i] = uint32_t(mix(line * 16 + i));
  return l;
}

// Lines answered with SLVERR by the PC model
bool poisoned(uint64_t line) { return mix(line ^ 0x5a5a) % 23 == 0; }

// Beat addresses of a burst, from the AXI rules
std::vector<uint64_t> beat_addresses(uint64_t addr, int len, int size, int burst) {
  std::vector<uint64_t> out;
  uint64_t bytes = uint64_t(1) << size;
  uint64_t aligned = addr & ~(bytes - 1);
  uint64_t total = bytes * uint64_t(len + 1);
  uint64_t wrap_base = aligned & ~(total - 1);
  const uint64_t mask33 = (uint64_t(1) << 33) - 1;
  for (int i = 0; i <= len; i++) {
    uint64_t a;
    if (burst == kFixed) {
      a = addr;
    } else if (burst == kWrap) {
      a = wrap_base + ((aligned - wrap_base + uint64_t(i) * bytes) % total);
    } else {
      a = (i == 0) ? addr : aligned + uint64_t(i) * bytes;
    }
    out.push_back(a & mask33);
  }
  return out;
}

// Byte lanes that a beat at this address carries
uint64_t beat_lanes(uint64_t addr, int size) {
  uint64_t bytes = uint64_t(1) << size;
  unsigned first = unsigned(addr & 63);
  unsigned end = unsigned((addr & ~(bytes - 1)) & 63) + unsigned(bytes);
  uint64_t lanes = 0;
  for (unsigned lane = first; lane < end; lane++) lanes |= uint64_t(1) << lane;
  return lanes;
}

struct Burst {
  uint64_t serial = 0;
  bool write = false;
  int id = 0;
  uint64_t addr = 0;
  int len = 0;
  int size = 0;
  int burst = 0;
  std::vector<uint64_t> beats;
  std::vector<Line> wdata;
  std::vector<uint64_t> wstrb;
  std::vector<Line> expect;
  std::vector<int> expect_resp;
  int bresp = kOkay;
  int next_beat = 0;
  bool addr_done = false;
  int w_sent = 0;
  uint64_t aw_after = 0;
};
using BurstPtr = std::shared_ptr<Burst>;

struct PendingRead {
  uint64_t due = 0;
  int tag = 0;
  uint64_t line = 0;
};

struct PendingWrite {
  uint64_t due = 0;
  int tag = 0;
  int wdb = 0;
  bool full = false;
  uint64_t line = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed), dut_(new Vlk_axi_port) {}

  // Knobs
  bool gen = false;
  int read_percent = 30;
  int write_percent = 30;
  bool w_lead = false;
  int rready_percent = 100;
  int bready_percent = 100;
  int req_ready_percent = 100;
  int rsp_delay_min = 1;
  int rsp_delay_max = 30;
  int w_valid_percent = 90;
  int grant_delay_max = 4;
  int max_len = 15;
  int narrow_percent = 40;
  int zero_strobe_percent = 10;
  int id_count = 4;
  int aw_delay_max = 0;
  bool hold = false;
  bool stream = false;
  int stream_len = 0;
  int stream_ids = 1;
  bool stream_reads = false;
  bool stream_writes = false;
  uint64_t r_beats = 0;
  Cfg cfg;

  uint64_t cycle = 0;
  long errors = 0;
  long reads_done = 0;
  long writes_done = 0;
  long beats_checked = 0;
  long decerr_beats = 0;
  long slverr_beats = 0;
  long line_writes = 0;

  void error(const std::string& what) {
    if (errors < 25) std::printf("  ERROR cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
    errors++;
  }

  // Reset for some cycles; a read may be held on AR from inside reset
  void reset(int cycles, bool hold_read = false, uint64_t hold_addr = 0) {
    dut_->rst_ni = 0;
    in_reset_ = true;
    drop_all();
    if (hold_read) submit(make_burst(false, 1, hold_addr, 0, 6, kIncr, nullptr));
    for (int i = 0; i < cycles; i++) step();
    dut_->rst_ni = 1;
    in_reset_ = false;
  }

  bool quiet() const {
    for (const auto& queue : pending_writes_)
      if (!queue.empty()) return false;
    return ar_queue_.empty() && aw_queue_.empty() && w_queue_.empty() && reads_out_.empty() &&
           writes_out_.empty() && pending_reads_.empty() && ready_rsp_.empty() && !grant_prev_.valid;
  }

  bool drain(int limit) {
    bool saved = gen;
    gen = false;
    int spent = 0;
    while (!quiet() && spent < limit) {
      step();
      spent++;
    }
    for (int i = 0; i < 8; i++) step();
    gen = saved;
    if (!quiet()) error("traffic did not drain within " + std::to_string(limit) + " cycles");
    return quiet();
  }

  // Stack contents match the reference after all writes completed
  void compare_memory() {
    for (auto& [line, data] : ref_mem_) {
      auto it = pc_mem_.find(line);
      Line got = it == pc_mem_.end() ? initial_line(line) : it->second;
      if (got != data) error("memory differs at line 0x" + hex(line));
    }
    for (auto& [line, data] : pc_mem_) {
      if (!ref_mem_.count(line) && data != initial_line(line)) error("unexpected write at line 0x" + hex(line));
    }
  }

  void check_merge_counts() {
    for (auto& [line, count] : expect_line_writes_) {
      int got = line_write_count_.count(line) ? line_write_count_[line] : 0;
      if (got != count)
        error("line 0x" + hex(line) + " got " + std::to_string(got) + " line writes, expected " +
              std::to_string(count));
    }
    for (auto& [line, count] : line_write_count_) {
      if (!expect_line_writes_.count(line))
        error("line 0x" + hex(line) + " written " + std::to_string(count) + " times, expected none");
    }
    expect_line_writes_.clear();
    line_write_count_.clear();
  }

  void set_cfg(const Cfg& c) {
    cfg = c;
    dut_->map_cfg_i = cfg_word(cfg);
    dut_->map_closed_i = 0;
  }

  uint64_t capacity() const { return uint64_t(8) * uint64_t(1024 - cfg.carve_k) << 20; }

  // Queue a burst built by a directed test
  BurstPtr add(bool write, int id, uint64_t addr, int len, int size, int burst,
               const std::vector<uint64_t>* strobes = nullptr) {
    BurstPtr b = make_burst(write, id, addr, len, size, burst, strobes);
    submit(b);
    return b;
  }

  bool conflicts(bool write, uint64_t addr, int len, int size, int burst) const {
    for (uint64_t a : beat_addresses(addr, len, size, burst)) {
      uint64_t line = a >> 6;
      if (write ? r_lines_.count(line) : w_lines_.count(line)) return true;
    }
    return false;
  }

  // Probes and counters for the directed checks
  bool arready() const { return dut_->arready_o; }
  bool awready() const { return dut_->awready_o; }
  bool idle() const { return dut_->idle_o; }
  uint64_t ar_handshakes = 0;
  uint64_t w_handshakes = 0;
  uint64_t last_ar_cycle = 0;
  uint64_t first_req_cycle = 0;
  uint64_t last_rsp_cycle = 0;
  uint64_t first_r_cycle = 0;
  bool fast_response = false;

  void step() {
    if (gen && !in_reset_) generate();
    drive_inputs();
    dut_->eval();
    if (!in_reset_) {
      sample();
    } else {
      check_reset_outputs();
    }
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    cycle++;
    if (assertion_fired()) error("assertion failed");
  }

  void start() {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    Verilated::assertOn(true);
    dut_->hold_i = 0;
    set_cfg(cfg);
    dut_->eval();
  }

 private:
  struct Grant {
    bool valid = false;
    PendingWrite write;
  };

  Rng rng_;
  std::unique_ptr<Vlk_axi_port> dut_;
  bool in_reset_ = false;
  uint64_t serial_ = 0;
  uint64_t stream_cursor_ = 0;

  std::unordered_map<uint64_t, Line> ref_mem_;
  std::unordered_map<uint64_t, Line> pc_mem_;
  std::multiset<uint64_t> w_lines_;
  std::multiset<uint64_t> r_lines_;
  std::map<uint64_t, int> expect_line_writes_;
  std::map<uint64_t, int> line_write_count_;

  std::deque<BurstPtr> ar_queue_;
  std::deque<BurstPtr> aw_queue_;
  std::deque<BurstPtr> w_queue_;
  std::deque<BurstPtr> reads_out_;
  std::deque<BurstPtr> writes_out_;
  BurstPtr r_current_;

  std::deque<PendingRead> pending_reads_;
  std::deque<PendingRead> ready_rsp_;
  std::set<int> tags_out_;
  std::deque<PendingWrite> pending_writes_[8];
  std::set<int> wdb_out_;
  Grant grant_now_;
  Grant grant_prev_;
  bool ready_now_ = false;
  bool rready_now_ = true;
  bool bready_now_ = true;
  bool wvalid_now_ = false;

  static std::string hex(uint64_t v) {
    char buf[32];
    std::snprintf(buf, sizeof buf, "%llx", (unsigned long long)v);
    return buf;
  }

  Line ref_line(uint64_t line) const {
    auto it = ref_mem_.find(line);
    return it == ref_mem_.end() ? initial_line(line) : it->second;
  }

  Line pc_line(uint64_t line) const {
    auto it = pc_mem_.find(line);
    return it == pc_mem_.end() ? initial_line(line) : it->second;
  }

  bool decerr(uint64_t addr) const { return model(addr, kPcBits, cfg).decerr; }

  BurstPtr make_burst(bool write, int id, uint64_t addr, int len, int size, int burst,
                      const std::vector<uint64_t>* strobes) {
    BurstPtr b = std::make_shared<Burst>();
    b->serial = serial_++;
    b->write = write;
    b->id = id;
    b->addr = addr;
    b->len = len;
    b->size = size;
    b->burst = burst;
    b->beats = beat_addresses(addr, len, size, burst == 3 ? kIncr : burst);
    if (!write) {
      for (uint64_t a : b->beats) {
        uint64_t line = a >> 6;
        b->expect.push_back(ref_line(line));
        b->expect_resp.push_back(decerr(a) ? kDecerr : poisoned(line) ? kSlverr : kOkay);
      }
      return b;
    }

    // Write data, applied to the reference in AW order
    uint64_t run_line = ~uint64_t(0);
    uint64_t run_strobe = 0;
    bool run_decerr = false;
    auto close_run = [&]() {
      if (run_line != ~uint64_t(0) && !run_decerr && run_strobe != 0) expect_line_writes_[run_line]++;
    };
    for (size_t i = 0; i < b->beats.size(); i++) {
      uint64_t a = b->beats[i];
      uint64_t lanes = beat_lanes(a, size);
      uint64_t strb;
      if (strobes) {
        strb = (*strobes)[i];
      } else if (rng_.chance(uint32_t(zero_strobe_percent))) {
        strb = 0;
      } else {
        strb = rng_.chance(50) ? lanes : (lanes & rng_.next());
      }
      Line data = rng_.line();
      b->wdata.push_back(data);
      b->wstrb.push_back(strb);
      uint64_t line = a >> 6;
      if (line != run_line) {
        close_run();
        run_line = line;
        run_strobe = 0;
        run_decerr = decerr(a);
      }
      run_strobe |= strb;
      if (decerr(a)) {
        b->bresp = kDecerr;
        continue;
      }
      Line merged = ref_line(line);
      for (unsigned lane = 0; lane < 64; lane++)
        if ((strb >> lane) & 1) merged.set_byte(lane, data.byte(lane));
      ref_mem_[line] = merged;
    }
    close_run();
    return b;
  }

  void submit(const BurstPtr& b) {
    for (uint64_t a : b->beats) (b->write ? w_lines_ : r_lines_).insert(a >> 6);
    if (b->write) {
      b->aw_after = cycle + (aw_delay_max ? rng_.below(uint32_t(aw_delay_max) + 1) : 0);
      aw_queue_.push_back(b);
      w_queue_.push_back(b);
    } else {
      ar_queue_.push_back(b);
    }
  }

  void release_lines(const BurstPtr& b) {
    auto& set = b->write ? w_lines_ : r_lines_;
    for (uint64_t a : b->beats) set.erase(set.find(a >> 6));
  }

  // Sequential full-width bursts that keep both address channels busy
  void generate_stream() {
    while (stream_reads && ar_queue_.size() < 4) {
      int id = int(stream_cursor_ % uint64_t(stream_ids));
      submit(make_burst(false, id, 0x1000000 + (stream_cursor_++ % 4096) * 64 * uint64_t(stream_len + 1),
                        stream_len, 6, kIncr, nullptr));
    }
    while (stream_writes && aw_queue_.size() < 4) {
      int id = int(stream_cursor_ % uint64_t(stream_ids));
      std::vector<uint64_t> full(size_t(stream_len + 1), ~uint64_t(0));
      submit(make_burst(true, id, 0x2000000 + (stream_cursor_++ % 4096) * 64 * uint64_t(stream_len + 1),
                        stream_len, 6, kIncr, &full));
    }
  }

  // Random bursts over a few address windows, one of them across the capacity edge
  void generate() {
    if (stream) {
      generate_stream();
      return;
    }
    for (int write = 0; write < 2; write++) {
      if (!rng_.chance(uint32_t(write ? write_percent : read_percent))) continue;
      if ((write ? aw_queue_.size() : ar_queue_.size()) > 6) continue;
      int burst = rng_.chance(60) ? kIncr : rng_.chance(50) ? kWrap : rng_.chance(75) ? kFixed : 3;
      int size = rng_.chance(uint32_t(narrow_percent)) ? int(rng_.below(6)) : 6;
      int len;
      if (burst == kWrap) {
        const int wrap_lens[] = {1, 3, 7, 15};
        len = wrap_lens[rng_.below(4)];
      } else {
        len = rng_.chance(85) ? int(rng_.below(uint32_t(std::min(max_len, 15)) + 1))
                              : int(rng_.below(uint32_t(max_len) + 1));
      }
      uint64_t base;
      uint32_t pick = rng_.below(4);
      if (pick == 0) {
        base = 0;
      } else if (pick == 1) {
        base = capacity() - 32 * 1024;
      } else if (pick == 2) {
        base = uint64_t(rng_.below(8)) << 24;
      } else {
        base = (uint64_t(1) << 33) - 64 * 1024;
      }
      uint64_t addr = base + rng_.below(64 * 1024);
      if (burst == kWrap) addr &= ~((uint64_t(1) << size) - 1);
      addr &= (uint64_t(1) << 33) - 1;
      if (conflicts(write, addr, len, size, burst)) continue;
      int id = int(rng_.below(uint32_t(id_count)));
      if (rng_.chance(3)) id = 255;
      BurstPtr b = make_burst(write, id, addr, len, size, burst, nullptr);
      submit(b);
    }
  }

  void drive_inputs() {
    dut_->hold_i = hold;

    // AR and AW, held until accepted
    bool ar_valid = !ar_queue_.empty();
    dut_->arvalid_i = ar_valid;
    if (ar_valid) {
      const Burst& b = *ar_queue_.front();
      dut_->arid_i = b.id;
      dut_->araddr_i = b.addr;
      dut_->arlen_i = b.len;
      dut_->arsize_i = b.size;
      dut_->arburst_i = b.burst;
      dut_->arlock_i = b.serial & 1;
    }
    bool aw_valid = !aw_queue_.empty() && !in_reset_ && aw_queue_.front()->aw_after <= cycle;
    dut_->awvalid_i = aw_valid;
    if (aw_valid) {
      const Burst& b = *aw_queue_.front();
      dut_->awid_i = b.id;
      dut_->awaddr_i = b.addr;
      dut_->awlen_i = b.len;
      dut_->awsize_i = b.size;
      dut_->awburst_i = b.burst;
      dut_->awlock_i = (b.serial >> 1) & 1;
    }

    // W beats in AW order, ahead of the AW only when allowed
    wvalid_now_ = false;
    if (!w_queue_.empty() && !in_reset_) {
      const Burst& b = *w_queue_.front();
      wvalid_now_ = (w_lead || b.addr_done) && rng_.chance(uint32_t(w_valid_percent));
    }
    dut_->wvalid_i = wvalid_now_;
    if (wvalid_now_) {
      const Burst& b = *w_queue_.front();
      set_line(dut_->wdata_i.data(), 0, b.wdata[b.w_sent]);
      dut_->wstrb_i = b.wstrb[b.w_sent];
      dut_->wlast_i = (b.w_sent == b.len);
    }

    rready_now_ = rng_.chance(uint32_t(rready_percent));
    bready_now_ = rng_.chance(uint32_t(bready_percent));
    dut_->rready_i = rready_now_;
    dut_->bready_i = bready_now_;

    // Switch side: take the request, grant one write line, return one read beat
    ready_now_ = rng_.chance(uint32_t(req_ready_percent));
    dut_->req_ready_i = ready_now_;
    if (!in_reset_ && dut_->req_valid_o && ready_now_) take_request();

    // One write line per cycle, in order per PC, PCs in any order
    grant_now_.valid = false;
    if (!in_reset_) {
      int first = int(rng_.below(8));
      for (int k = 0; k < 8 && !grant_now_.valid; k++) {
        auto& queue = pending_writes_[(first + k) % 8];
        if (queue.empty() || queue.front().due > cycle) continue;
        grant_now_ = {true, queue.front()};
        queue.pop_front();
      }
    }
    if (grant_now_.valid) {
      dut_->wdb_rd_valid_i = 1;
      dut_->wdb_rd_idx_i = grant_now_.write.wdb;
      dut_->wr_accept_valid_i = 1;
      dut_->wr_accept_tag_i = grant_now_.write.tag;
    } else {
      dut_->wdb_rd_valid_i = 0;
      dut_->wr_accept_valid_i = 0;
      dut_->wdb_rd_idx_i = rng_.below(64);
      dut_->wr_accept_tag_i = rng_.below(64);
    }

    while (!pending_reads_.empty() && pending_reads_.front().due <= cycle) {
      ready_rsp_.push_back(pending_reads_.front());
      pending_reads_.pop_front();
    }
    if (!in_reset_ && !ready_rsp_.empty()) {
      size_t pick = rng_.below(uint32_t(std::min<size_t>(ready_rsp_.size(), 3)));
      PendingRead r = ready_rsp_[pick];
      ready_rsp_.erase(ready_rsp_.begin() + long(pick));
      tags_out_.erase(r.tag);
      Line data = pc_line(r.line);
      set_line(dut_->rsp_i.data(), 0, data);
      set_bits(dut_->rsp_i.data(), layout::kRspResp, 2, uint64_t(poisoned(r.line) ? kSlverr : kOkay));
      set_bits(dut_->rsp_i.data(), layout::kRspTag, 6, uint64_t(r.tag));
      set_bits(dut_->rsp_i.data(), layout::kRspPort, 3, kPortId);
      dut_->rsp_valid_i = 1;
      last_rsp_cycle = cycle;
    } else {
      dut_->rsp_valid_i = 0;
      set_line(dut_->rsp_i.data(), 0, rng_.line());
    }
  }

  void take_request() {
    uint64_t word = dut_->req_o;
    int pc = int(get_bits(word, layout::kReqPc, 3));
    int port = int(get_bits(word, layout::kReqPort, 3));
    bool write = get_bits(word, layout::kReqWrite, 1);
    bool full = get_bits(word, layout::kReqFull, 1);
    int tag = int(get_bits(word, layout::kReqTag, 6));
    int wdb = int(get_bits(word, layout::kReqWdbIdx, 6));
    uint32_t pc_addr = uint32_t(get_bits(word, layout::kReqAddr, 24));
    uint64_t line = inverse(unpack(unsigned(pc), pc_addr), kPcBits, cfg);
    if (first_req_cycle == 0) first_req_cycle = cycle;
    if (port != kPortId) error("request carries port " + std::to_string(port));
    if (model(line << 6, kPcBits, cfg).decerr) error("request sent for a DECERR line 0x" + hex(line));
    if (write) {
      if (wdb_out_.count(wdb)) error("write-data entry " + std::to_string(wdb) + " sent twice");
      wdb_out_.insert(wdb);
      pending_writes_[pc].push_back({cycle + rng_.below(uint32_t(grant_delay_max) + 1), tag, wdb, full, line});
    } else {
      if (tags_out_.count(tag)) error("reorder slot " + std::to_string(tag) + " used twice");
      tags_out_.insert(tag);
      uint64_t delay = fast_response ? 1 : uint64_t(rsp_delay_min) + rng_.below(uint32_t(rsp_delay_max));
      PendingRead r{cycle + delay, tag, line};
      auto it = pending_reads_.begin();
      while (it != pending_reads_.end() && it->due <= r.due) ++it;
      pending_reads_.insert(it, r);
    }
  }

  void sample() {
    // Write line read from the buffer in the previous cycle
    if (grant_prev_.valid) {
      const PendingWrite& w = grant_prev_.write;
      Line data = get_line(dut_->wdb_rd_data_o.data(), 0);
      uint64_t strb = get_bits(dut_->wdb_rd_data_o.data(), layout::kDataW, 64);
      if (strb == 0) error("write line with no strobe sent for line 0x" + hex(w.line));
      if (w.full != (strb == ~uint64_t(0))) error("full flag wrong for line 0x" + hex(w.line));
      Line merged = pc_line(w.line);
      for (unsigned lane = 0; lane < 64; lane++)
        if ((strb >> lane) & 1) merged.set_byte(lane, data.byte(lane));
      pc_mem_[w.line] = merged;
      line_write_count_[w.line]++;
      line_writes++;
      wdb_out_.erase(w.wdb);
    }
    grant_prev_ = grant_now_;

    // Address handshakes
    if (dut_->arvalid_i && dut_->arready_o) {
      if (hold) error("AR accepted while held");
      BurstPtr b = ar_queue_.front();
      ar_queue_.pop_front();
      b->addr_done = true;
      reads_out_.push_back(b);
      ar_handshakes++;
      last_ar_cycle = cycle;
    }
    if (dut_->awvalid_i && dut_->awready_o) {
      if (hold) error("AW accepted while held");
      BurstPtr b = aw_queue_.front();
      aw_queue_.pop_front();
      b->addr_done = true;
      writes_out_.push_back(b);
    }
    if (wvalid_now_ && dut_->wready_o) {
      BurstPtr b = w_queue_.front();
      b->w_sent++;
      w_handshakes++;
      if (b->w_sent == b->len + 1) w_queue_.pop_front();
    }

    // R beats: one burst at a time, oldest of its ID first
    if (dut_->rvalid_o && rready_now_) {
      r_beats++;
      check_r_beat();
    }
    if (dut_->bvalid_o && bready_now_) check_b();
  }

  void check_r_beat() {
    int id = dut_->rid_o;
    if (!r_current_) {
      for (auto& b : reads_out_) {
        if (b->id == id) {
          r_current_ = b;
          break;
        }
      }
      if (!r_current_) {
        error("R beat with ID " + std::to_string(id) + " and no outstanding read");
        return;
      }
      if (first_r_cycle == 0) first_r_cycle = cycle;
    } else if (r_current_->id != id) {
      error("R beats of two bursts interleaved");
      return;
    }
    Burst& b = *r_current_;
    int beat = b.next_beat++;
    bool last = dut_->rlast_o;
    int resp = dut_->rresp_o;
    Line data = get_line(dut_->rdata_o.data(), 0);
    if (last != (beat == b.len)) error("RLAST wrong on beat " + std::to_string(beat) + " of a burst");
    if (resp != b.expect_resp[beat])
      error("RRESP " + std::to_string(resp) + " on beat " + std::to_string(beat) + ", expected " +
            std::to_string(b.expect_resp[beat]) + " at 0x" + hex(b.beats[beat]));
    if (resp == kDecerr) {
      decerr_beats++;
      if (data != Line()) error("DECERR beat carries data");
    } else if (resp == kSlverr) {
      slverr_beats++;
    } else if (data != b.expect[beat]) {
      error("read data differs at 0x" + hex(b.beats[beat]) + " beat " + std::to_string(beat));
    }
    beats_checked++;
    if (beat == b.len) {
      for (auto it = reads_out_.begin(); it != reads_out_.end(); ++it) {
        if (it->get() == r_current_.get()) {
          reads_out_.erase(it);
          break;
        }
      }
      release_lines(r_current_);
      r_current_.reset();
      reads_done++;
    }
  }

  void check_b() {
    int id = dut_->bid_o;
    int resp = dut_->bresp_o;
    for (auto it = writes_out_.begin(); it != writes_out_.end(); ++it) {
      if ((*it)->id != id) continue;
      BurstPtr b = *it;
      if (b->w_sent != b->len + 1) error("B before every W beat was sent");
      if (resp != b->bresp)
        error("BRESP " + std::to_string(resp) + ", expected " + std::to_string(b->bresp) + " for 0x" +
              hex(b->addr));
      writes_out_.erase(it);
      release_lines(b);
      writes_done++;
      return;
    }
    error("B with ID " + std::to_string(id) + " and no outstanding write");
  }

  void check_reset_outputs() {
    if (dut_->arready_o || dut_->awready_o || dut_->wready_o) error("READY high in reset");
    if (dut_->rvalid_o || dut_->bvalid_o || dut_->req_valid_o) error("VALID high in reset");
  }

  // Everything outstanding is lost; the stack keeps what was written
  void drop_all() {
    ar_queue_.clear();
    aw_queue_.clear();
    w_queue_.clear();
    reads_out_.clear();
    writes_out_.clear();
    r_current_.reset();
    pending_reads_.clear();
    ready_rsp_.clear();
    tags_out_.clear();
    for (auto& queue : pending_writes_) queue.clear();
    wdb_out_.clear();
    grant_now_.valid = false;
    grant_prev_.valid = false;
    w_lines_.clear();
    r_lines_.clear();
    ref_mem_ = pc_mem_;
    expect_line_writes_.clear();
    line_write_count_.clear();
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  keep_running_on_assertions();
  Verilated::assertOn(false);
  int passed = 0;
  int failed = 0;
  Bench bench(test_seed(5));
  auto report = [&](const char* name, bool ok) {
    std::printf("%s: %s\n", ok ? "PASS" : "FAIL", name);
    (ok ? passed : failed)++;
    if (!ok) stop_here();
  };

  Cfg cfg;
  cfg.carve_k = 1000;
  bench.cfg = cfg;
  bench.start();
  bench.reset(4);
  for (int i = 0; i < 4; i++) bench.step();

  // Cycle budget on an idle port
  {
    std::printf("test: cycle budget\n");
    long e0 = bench.errors;
    bench.fast_response = true;
    bench.first_req_cycle = 0;
    bench.first_r_cycle = 0;
    bench.add(false, 7, 0x1000, 0, 6, kIncr);
    bench.drain(200);
    bool req_ok = bench.first_req_cycle == bench.last_ar_cycle + 1;
    bool r_ok = bench.first_r_cycle == bench.last_rsp_cycle + 1;
    std::printf("  AR handshake in cycle %llu, request in %llu, beat returned in %llu, R in %llu\n",
                (unsigned long long)bench.last_ar_cycle, (unsigned long long)bench.first_req_cycle,
                (unsigned long long)bench.last_rsp_cycle, (unsigned long long)bench.first_r_cycle);
    bench.fast_response = false;
    report("AR to request in one cycle, returned beat to R in one cycle", req_ok && r_ok && bench.errors == e0);
  }

  // One R beat and one W beat per cycle under streaming
  {
    std::printf("test: streaming throughput\n");
    long e0 = bench.errors;
    bench.stream = true;
    bench.rsp_delay_min = 20;
    bench.rsp_delay_max = 8;
    bench.w_valid_percent = 100;
    bool ok = true;
    struct Case {
      const char* name;
      int len;
      int ids;
      bool reads;
    };
    const Case cases[] = {{"64-byte reads, one ID", 0, 1, true},
                          {"16-beat reads, four IDs", 15, 4, true},
                          {"64-byte writes, one ID", 0, 1, false},
                          {"16-beat writes, four IDs", 15, 4, false}};
    for (const Case& c : cases) {
      bench.stream_len = c.len;
      bench.stream_ids = c.ids;
      bench.stream_reads = c.reads;
      bench.stream_writes = !c.reads;
      bench.gen = true;
      for (int i = 0; i < 500; i++) bench.step();
      uint64_t r0 = bench.r_beats;
      uint64_t w0 = bench.w_handshakes;
      const int window = 4000;
      for (int i = 0; i < window; i++) bench.step();
      double rate = double(c.reads ? bench.r_beats - r0 : bench.w_handshakes - w0) / window;
      std::printf("  %s: %.3f beats per cycle\n", c.name, rate);
      ok = ok && rate >= 0.98;
      bench.gen = false;
      bench.drain(20000);
    }
    bench.stream = false;
    bench.rsp_delay_min = 1;
    bench.rsp_delay_max = 30;
    bench.w_valid_percent = 90;
    bench.compare_memory();
    report("one R beat and one W beat per cycle", ok && bench.errors == e0);
  }

  // Directed bursts: every type and size, narrow merges and zero strobes
  {
    std::printf("test: directed bursts\n");
    long e0 = bench.errors;
    for (int size = 0; size <= 6; size++) {
      for (int burst : {kFixed, kIncr, kWrap, 3}) {
        uint64_t addr = 0x20000 + uint64_t(size) * 0x1000 + (burst == kWrap ? 0 : 0x13 + size);
        if (burst == kWrap) addr += uint64_t(1) << size;
        int len = burst == kWrap ? 7 : 9;
        bench.add(true, size, addr, len, size, burst);
        bench.drain(2000);
        bench.add(false, size, addr, len, size, burst);
        bench.drain(2000);
      }
    }
    // Narrow beats that fill one line exactly, then a full line made of two halves
    std::vector<uint64_t> quarters(4, 0);
    for (int i = 0; i < 4; i++) quarters[size_t(i)] = uint64_t(0xffff) << (16 * i);
    bench.add(true, 1, 0x30000, 3, 4, kIncr, &quarters);
    std::vector<uint64_t> halves = {0xffffffffull, 0xffffffff00000000ull};
    bench.add(true, 1, 0x30040, 1, 5, kIncr, &halves);
    std::vector<uint64_t> zeros(8, 0);
    bench.add(true, 2, 0x30080, 7, 6, kIncr, &zeros);
    std::vector<uint64_t> gaps = {0xff, 0, 0, 0xffull << 48};
    bench.add(true, 2, 0x30200, 3, 4, kIncr, &gaps);
    bench.drain(2000);
    bench.add(false, 3, 0x30000, 15, 6, kIncr);
    bench.drain(2000);
    bench.check_merge_counts();
    bench.compare_memory();
    report("burst types, sizes, narrow merges and zero strobes", bench.errors == e0);
  }

  // DECERR across the capacity edge and in the upper addresses
  {
    std::printf("test: DECERR\n");
    long e0 = bench.errors;
    uint64_t edge = bench.capacity();
    bench.add(true, 4, edge - 128, 3, 6, kIncr);
    bench.add(false, 5, edge + 0x40, 0, 2, kIncr);
    bench.add(true, 5, edge + 0x80, 7, 3, kFixed);
    bench.add(false, 6, (uint64_t(1) << 33) - 64, 0, 6, kIncr);
    bench.drain(2000);
    long decerr_before = bench.decerr_beats;
    bench.add(false, 4, edge - 128, 3, 6, kIncr);
    bench.drain(2000);
    bench.check_merge_counts();
    bench.compare_memory();
    report("DECERR beats read zero, writes dropped with B DECERR", bench.errors == e0 && bench.decerr_beats > decerr_before);
  }

  // Random traffic, W never ahead of AW, merges counted exactly
  {
    std::printf("test: random traffic, W after AW\n");
    long e0 = bench.errors;
    bench.gen = true;
    for (int i = 0; i < 30000; i++) {
      bench.step();
      if ((i + 1) % 10000 == 0)
        std::printf("  %d cycles, %ld reads, %ld writes\n", i + 1, bench.reads_done, bench.writes_done);
    }
    bench.gen = false;
    bench.drain(20000);
    bench.check_merge_counts();
    bench.compare_memory();
    report("random bursts, per-ID order, merged line writes", bench.errors == e0);
  }

  // Another map: granule, order, swizzle and carve-out changed while idle
  {
    std::printf("test: random traffic, second address map\n");
    long e0 = bench.errors;
    Cfg other;
    other.granule = 2;
    other.column_low = true;
    other.xor_en = true;
    other.carve_k = 700;
    bench.set_cfg(other);
    bench.gen = true;
    for (int i = 0; i < 10000; i++) bench.step();
    bench.gen = false;
    bench.drain(20000);
    bench.check_merge_counts();
    bench.compare_memory();
    report("random bursts under a swizzled map", bench.errors == e0);
  }

  // W ahead of AW, backpressure everywhere, long bursts
  {
    std::printf("test: random traffic, W ahead, backpressure\n");
    long e0 = bench.errors;
    bench.w_lead = true;
    bench.aw_delay_max = 24;
    bench.rready_percent = 60;
    bench.bready_percent = 50;
    bench.req_ready_percent = 70;
    bench.grant_delay_max = 12;
    bench.max_len = 255;
    bench.id_count = 3;
    bench.gen = true;
    for (int i = 0; i < 40000; i++) {
      bench.step();
      if ((i + 1) % 10000 == 0)
        std::printf("  %d cycles, %ld reads, %ld writes\n", i + 1, bench.reads_done, bench.writes_done);
    }
    bench.gen = false;
    bench.drain(40000);
    bench.compare_memory();
    std::printf("  %ld beats checked, %ld DECERR, %ld SLVERR, %ld line writes\n", bench.beats_checked,
                bench.decerr_beats, bench.slverr_beats, bench.line_writes);
    report("W before AW, R/B/request backpressure, long bursts", bench.errors == e0);
  }

  // W far ahead of AW, so that early beats queue up deep in the buffer
  {
    std::printf("test: W far ahead of AW\n");
    long e0 = bench.errors;
    bench.aw_delay_max = 120;
    bench.rready_percent = 100;
    bench.bready_percent = 100;
    bench.req_ready_percent = 90;
    bench.max_len = 31;
    bench.read_percent = 10;
    bench.write_percent = 40;
    bench.gen = true;
    for (int i = 0; i < 20000; i++) {
      bench.step();
      if ((i + 1) % 10000 == 0)
        std::printf("  %d cycles, %ld reads, %ld writes\n", i + 1, bench.reads_done, bench.writes_done);
    }
    bench.gen = false;
    bench.drain(20000);
    bench.compare_memory();
    bench.read_percent = 30;
    bench.write_percent = 30;
    report("early W beats drained in order when their AW arrives", bench.errors == e0);
  }

  // Address-map hold: no new AR or AW, W still taken, idle once drained
  {
    std::printf("test: hold\n");
    long e0 = bench.errors;
    bench.w_lead = true;
    bench.aw_delay_max = 0;
    bench.rready_percent = 100;
    bench.bready_percent = 100;
    bench.req_ready_percent = 100;
    bench.max_len = 15;
    bench.add(true, 1, 0x40000, 7, 6, kIncr);
    bench.add(false, 1, 0x50000, 7, 6, kIncr);
    for (int i = 0; i < 3; i++) bench.step();
    bench.hold = true;
    bench.add(false, 2, 0x60000, 0, 6, kIncr);
    bench.add(true, 2, 0x61000, 0, 6, kIncr);
    bool stalled = true;
    bool w_taken = false;
    bool idle_seen = false;
    uint64_t w_before = bench.w_handshakes;
    for (int i = 0; i < 300; i++) {
      bench.step();
      if (bench.arready() || bench.awready()) stalled = false;
      if (bench.idle()) idle_seen = true;
    }
    w_taken = bench.w_handshakes > w_before;
    bench.hold = false;
    bench.drain(2000);
    std::printf("  address channels stalled %d, W accepted %d, idle reached %d\n", stalled, w_taken, idle_seen);
    report("hold stops AR and AW, W keeps flowing, idle reported", stalled && w_taken && idle_seen && bench.errors == e0);
  }

  // Reset in mid-traffic, then an AR held from inside reset
  {
    std::printf("test: reset under traffic\n");
    long e0 = bench.errors;
    bench.w_lead = true;
    bench.rready_percent = 80;
    bench.req_ready_percent = 80;
    bench.gen = true;
    for (int i = 0; i < 3000; i++) bench.step();
    bench.gen = false;
    uint64_t ar_before = bench.ar_handshakes;
    bench.reset(5, true, 0x70000);
    bench.step();
    bench.step();
    bool taken = bench.ar_handshakes == ar_before + 1;
    bench.drain(2000);
    bench.gen = true;
    for (int i = 0; i < 5000; i++) bench.step();
    bench.gen = false;
    bench.drain(20000);
    bench.compare_memory();
    report("reset drops traffic, READY low in reset, first access after reset served", taken && bench.errors == e0);
  }

  std::printf("%ld reads and %ld writes completed, %ld R beats checked\n", bench.reads_done, bench.writes_done,
              bench.beats_checked);
  lk::write_coverage("front-axi-port");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
