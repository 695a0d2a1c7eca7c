// AXI4 manager of one port
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <vector>

#include "axi_txn.h"
#include "common.h"
#include "ref_model.h"

namespace tb {

// Signals driven into one slave port
struct AxiIn {
  bool awvalid = false;
  int awid = 0;
  uint64_t awaddr = 0;
  int awlen = 0, awsize = 0, awburst = 0;
  bool awlock = false;
  bool wvalid = false;
  const Line* wdata = nullptr;
  uint64_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  int arid = 0;
  uint64_t araddr = 0;
  int arlen = 0, arsize = 0, arburst = 0;
  bool arlock = false;
  bool rready = false;
};

// Signals returned by one slave port
struct AxiOut {
  bool awready = false, wready = false, bvalid = false, arready = false, rvalid = false, rlast = false;
  int bid = 0, bresp = 0, rid = 0, rresp = 0;
  Line rdata;
};

struct MasterCfg {
  double rready = 1.0;
  double bready = 1.0;
  double wvalid = 1.0;
  int max_reads = 64;
  int max_writes = 32;
  int w_ahead = 0;     // write bursts whose W may lead their AW
  int aw_delay = 0;    // most cycles an AW trails its first W beat
  int addr_gap = 0;    // most idle cycles between address handshakes
};

class AxiMaster {
 public:
  AxiMaster(int port, RefModel& ref, uint64_t seed);

  MasterCfg cfg;
  // Called once per cycle to keep the queues fed
  std::function<void(AxiMaster&)> generator;
  // Cumulative PHY update requests of a PC and writes of TIMING_APPLY, for the completion bound
  std::function<int64_t(int pc)> requests_of;
  std::function<int64_t()> applies_of;
  // Cumulative maintenance requests of a PC, for the completion bound
  std::function<int64_t(int pc)> maint_of;
  // Beats of every port outstanding on a PC, for the completion bound; without it only this port's count
  std::function<int64_t(int pc)> beats_of;
  // NUM_PORTS and NUM_PCS of the design, for the completion bound
  int num_ports = 1;
  int num_pcs = 1;
  // Monitors: address handshake, W beat handshake and R beat, each with the transaction and beat
  std::function<void(const Txn&)> on_addr;
  std::function<void(const Txn&, int beat)> on_w_beat;
  std::function<void(const Txn&, int beat)> on_r_beat;

  int port() const { return port_; }
  void submit(const TxnPtr& t);
  void drive(int64_t cycle, AxiIn& in);
  void sample(int64_t cycle, const AxiIn& in, const AxiOut& out);
  // Take the bound terms of the bursts whose count starts in this cycle, after every port has sampled it
  void start_counts(int64_t cycle);
  void reset();
  // Drop the transactions not yet presented; those on a channel and writes with W beats sent stay
  void drop_queued();

  size_t queued() const { return reads_.size() + writes_.size(); }
  size_t queued_reads() const { return reads_.size(); }
  size_t queued_writes() const { return writes_.size(); }
  int reads_outstanding() const { return reads_out_; }
  int writes_outstanding() const { return writes_out_; }
  bool idle() const { return reads_.empty() && writes_.empty() && reads_out_ == 0 && writes_out_ == 0 && !w_txn_; }
  int64_t reads_done() const { return reads_done_; }
  int64_t writes_done() const { return writes_done_; }
  int64_t beats_read() const { return beats_read_; }
  // Beats of this port outstanding on a PC, from the address handshake to their R beat or their burst's B
  int64_t beats_outstanding(int pc) const { return beats_out_[size_t(pc)]; }
  // Longest completion from the address handshake, and the highest share of its bound that a burst used
  int64_t longest_completion() const { return worst_elapsed_; }
  double worst_bound_use() const { return worst_bound_use_; }
  void check_bound(int64_t cycle);
  void print_outstanding(int limit) const;

  // Latency of the first R beat after its AR handshake, for the last read
  int64_t last_first_beat_latency() const { return last_latency_; }

 private:
  TxnPtr next_w_txn();
  // Completion bound of a burst and its terms, in cycles or counts
  struct BoundTerms {
    int64_t beats = 0;
    int64_t all_beats = 0;
    int64_t own_beats = 0;
    int64_t requests = 0;
    int64_t applies = 0;
    int64_t maintenance = 0;
    int64_t r_held = 0;
    int64_t stall = 0;
    int64_t total = 0;
  };

  void complete(const TxnPtr& t, int64_t cycle);
  BoundTerms terms(const Txn& t, const BoundCount& count) const;
  bool bound_start(const Txn& t, bool chapter) const;
  void start_bound(const Txn& t, BoundCount& count, int64_t cycle);
  const char* start_name(const Txn& t, const BoundCount& count) const;
  void report_late(const Txn& t, const BoundCount& count, const BoundTerms& terms, int64_t cycle, bool done);
  void count_beats(const Txn& t, int from, int to, int delta);

  int port_;
  RefModel& ref_;
  Rng rng_;

  std::deque<TxnPtr> reads_;   // waiting for AR
  std::deque<TxnPtr> writes_;  // waiting for AW
  std::deque<TxnPtr> wdata_;   // waiting for W beats, AW order
  std::map<int, std::deque<TxnPtr>> read_ids_;
  std::map<int, std::deque<TxnPtr>> write_ids_;
  // Accepted bursts whose counts have not both started
  std::vector<TxnPtr> unstarted_;
  std::array<int64_t, 8> beats_out_{};
  TxnPtr ar_txn_, aw_txn_, w_txn_, r_txn_;
  bool bready_ = false;
  bool rready_ = false;
  bool wvalid_ = false;
  int ar_gap_ = 0, aw_gap_ = 0;
  int reads_out_ = 0;
  int writes_out_ = 0;
  uint64_t aw_seq_ = 0;
  int64_t r_stall_ = 0;
  int64_t b_stall_ = 0;
  // Cycles in which a started read burst holds R with RREADY high, and whether this cycle was one
  int64_t r_held_ = 0;
  bool r_held_now_ = false;
  int64_t reads_done_ = 0;
  int64_t writes_done_ = 0;
  int64_t beats_read_ = 0;
  int64_t worst_elapsed_ = 0;
  double worst_bound_use_ = 0;
  int64_t last_latency_ = -1;
};

// Rising edges of each PC's phy_upd_req_i, whether the update is acknowledged or abandoned
class UpdateRequests {
 public:
  void sample(int pc, bool request) {
    if (request && !level_[size_t(pc)]) count_[size_t(pc)]++;
    level_[size_t(pc)] = request;
  }
  int64_t count(int pc) const { return count_[size_t(pc)]; }

 private:
  std::array<bool, 8> level_{};
  std::array<int64_t, 8> count_{};
};

// Transaction builders
enum class Strobe { kFull, kPartial, kZero, kMixed };
TxnPtr make_read(const AddrMap& map, int port, int id, uint64_t addr, int len, int size, int burst);
TxnPtr make_write(const AddrMap& map, Rng& rng, int port, int id, uint64_t addr, int len, int size, int burst,
                  Strobe strobe);
uint64_t next_txn_uid();

}  // namespace tb
