// AXI4 manager of one port
#include "axi_master.h"

#include <algorithm>

#include "fcov.h"

namespace tb {

namespace {

constexpr int64_t kBoundBase = 8192;
constexpr int64_t kBoundPerBeat = 256;
constexpr int64_t kBoundPerQueuedBeat = 512;
constexpr int64_t kBoundPerUpdate = kPhyUpdAckLimit + kPhyUpdMax;
constexpr int64_t kBoundPerApply = 4096;
constexpr int64_t kBoundPerMaintenance = 64;
constexpr int kAwWaitLimit = 256;

uint64_t txn_counter = 0;

}  // namespace

uint64_t next_txn_uid() { return ++txn_counter; }

TxnPtr make_read(const AddrMap& map, int port, int id, uint64_t addr, int len, int size, int burst) {
  auto t = std::make_shared<Txn>();
  t->uid = next_txn_uid();
  t->port = port;
  t->id = id;
  t->addr = addr;
  t->len = len;
  t->size = size;
  t->burst = burst;
  plan_beats(*t, map);
  return t;
}

TxnPtr make_write(const AddrMap& map, Rng& rng, int port, int id, uint64_t addr, int len, int size, int burst,
                  Strobe strobe) {
  TxnPtr t = make_read(map, port, id, addr, len, size, burst);
  t->write = true;
  t->wdata.resize(t->beat_count());
  t->wstrb.resize(t->beat_count());
  for (int n = 0; n < t->beat_count(); n++) {
    for (auto& word : t->wdata[n].w) word = rng.next();
    const uint64_t lanes = t->beats[n].lanes();
    Strobe mode = strobe;
    if (mode == Strobe::kMixed) {
      const int64_t pick = rng.range(0, 9);
      mode = pick < 6 ? Strobe::kFull : pick < 9 ? Strobe::kPartial : Strobe::kZero;
    }
    if (mode == Strobe::kFull) t->wstrb[n] = lanes;
    else if (mode == Strobe::kZero) t->wstrb[n] = 0;
    else {
      t->wstrb[n] = lanes & rng.next();
      if (t->wstrb[n] == lanes) t->wstrb[n] &= ~(uint64_t{1} << t->beats[n].lane_lo);
      if (t->wstrb[n] == 0) t->wstrb[n] = uint64_t{1} << t->beats[n].lane_hi;
    }
  }
  return t;
}

AxiMaster::AxiMaster(int port, RefModel& ref, uint64_t seed) : port_(port), ref_(ref), rng_(seed * 977 + port) {}

void AxiMaster::submit(const TxnPtr& t) {
  t->port = port_;
  if (t->write && cfg.w_ahead > 0) t->aw_delay = int(rng_.range(0, cfg.aw_delay));
  if (t->write) {
    writes_.push_back(t);
    wdata_.push_back(t);
  } else {
    reads_.push_back(t);
  }
}

void AxiMaster::reset() {
  reads_.clear();
  writes_.clear();
  wdata_.clear();
  read_ids_.clear();
  write_ids_.clear();
  unstarted_.clear();
  beats_out_.fill(0);
  r_held_now_ = false;
  ar_txn_ = aw_txn_ = w_txn_ = r_txn_ = nullptr;
  wvalid_ = false;
  ar_gap_ = aw_gap_ = 0;
  reads_out_ = writes_out_ = 0;
}

void AxiMaster::drop_queued() {
  reads_.clear();
  std::deque<TxnPtr> kept;
  for (const TxnPtr& t : writes_)
    if (t->w_sent > 0) kept.push_back(t);
  writes_ = kept;
  wdata_.erase(std::remove_if(wdata_.begin(), wdata_.end(),
                              [this](const TxnPtr& t) {
                                return t->addr_cycle == kNever && t->w_sent == 0 && t != aw_txn_ && t != w_txn_;
                              }),
               wdata_.end());
}

TxnPtr AxiMaster::next_w_txn() {
  if (wdata_.empty()) return nullptr;
  const TxnPtr& t = wdata_.front();
  if (t->addr_cycle != kNever) return t;

  // W may lead its AW by a bounded number of bursts
  int leading = 0;
  for (const TxnPtr& w : wdata_)
    if (w->addr_cycle == kNever && w->w_sent > 0) leading++;
  if (t->w_sent > 0 || leading < cfg.w_ahead) return t;
  return nullptr;
}

void AxiMaster::drive(int64_t cycle, AxiIn& in) {
  (void)cycle;
  if (generator) generator(*this);

  // AR
  if (!ar_txn_ && !reads_.empty() && reads_out_ < cfg.max_reads) {
    if (ar_gap_ > 0) ar_gap_--;
    else {
      ar_txn_ = reads_.front();
      reads_.pop_front();
    }
  }
  in.arvalid = bool(ar_txn_);
  if (ar_txn_) {
    in.arid = ar_txn_->id;
    in.araddr = ar_txn_->addr;
    in.arlen = ar_txn_->len;
    in.arsize = ar_txn_->size;
    in.arburst = ar_txn_->burst;
    in.arlock = ar_txn_->lock;
  }

  // AW, possibly trailing its W data
  if (!aw_txn_ && !writes_.empty() && writes_out_ < cfg.max_writes) {
    const TxnPtr& t = writes_.front();
    if (aw_gap_ > 0) {
      aw_gap_--;
    } else if (t->aw_delay > 0) {
      // Count down once W has started; give up waiting if the port never takes W first
      if (t->w_sent > 0 || ++t->aw_wait > kAwWaitLimit) t->aw_delay--;
    } else {
      aw_txn_ = t;
      writes_.pop_front();
    }
  }
  in.awvalid = bool(aw_txn_);
  if (aw_txn_) {
    in.awid = aw_txn_->id;
    in.awaddr = aw_txn_->addr;
    in.awlen = aw_txn_->len;
    in.awsize = aw_txn_->size;
    in.awburst = aw_txn_->burst;
    in.awlock = aw_txn_->lock;
  }

  // W, held once valid
  if (!wvalid_) {
    w_txn_ = next_w_txn();
    wvalid_ = w_txn_ && rng_.chance(cfg.wvalid);
  }
  in.wvalid = wvalid_;
  if (wvalid_) {
    in.wdata = &w_txn_->wdata[w_txn_->w_sent];
    in.wstrb = w_txn_->wstrb[w_txn_->w_sent];
    in.wlast = w_txn_->w_sent == w_txn_->len;
  }

  bready_ = rng_.chance(cfg.bready);
  rready_ = rng_.chance(cfg.rready);
  in.bready = bready_;
  in.rready = rready_;
}

AxiMaster::BoundTerms AxiMaster::terms(const Txn& t, const BoundCount& count) const {
  BoundTerms terms;
  terms.beats = t.beat_count();
  terms.all_beats = count.all_beats;
  terms.own_beats = count.own_beats;
  for (int pc = 0; pc < 8; pc++) {
    if (!((count.pcs >> pc) & 1)) continue;
    if (requests_of) terms.requests += requests_of(pc) - count.requests[size_t(pc)];
    if (maint_of) terms.maintenance += maint_of(pc) - count.maint[size_t(pc)];
  }
  if (applies_of) terms.applies = applies_of() - count.applies;
  if (!t.write) terms.r_held = (t.r_held_at_first != kNever ? t.r_held_at_first : r_held_) - count.r_held;
  terms.stall = (t.write ? b_stall_ : r_stall_) - count.stall;

  // Each own beat counts again for every line of another port that can pass it at a PC
  const int64_t other_lines = int64_t(num_ports) * num_pcs - 1;
  terms.total = kBoundBase + kBoundPerBeat * terms.beats +
                kBoundPerQueuedBeat * (terms.all_beats + other_lines * terms.own_beats) +
                kBoundPerUpdate * terms.requests + kBoundPerApply * terms.applies +
                kBoundPerMaintenance * terms.maintenance + terms.r_held + terms.stall;
  return terms;
}

// The chapter's count starts once the older bursts of the ID on this port have completed and, for a write,
// its last W beat has passed. The manager's own count starts a read at its AR handshake and a write at the
// earlier of its last W beat and the completion of those older bursts.
bool AxiMaster::bound_start(const Txn& t, bool chapter) const {
  const auto& ids = t.write ? write_ids_ : read_ids_;
  auto it = ids.find(t.id);
  const bool oldest = it != ids.end() && !it->second.empty() && it->second.front().get() == &t;
  const bool data_in = !t.write || t.w_sent == t.beat_count();
  return chapter ? oldest && data_in : oldest || data_in;
}

// Take the terms fixed at the start: the burst's PCs widened by the port's other bursts in its direction, the
// beats outstanding on them, and the counters of the terms that grow
void AxiMaster::start_bound(const Txn& t, BoundCount& count, int64_t cycle) {
  count.start = cycle;
  count.pcs = t.pcs;
  for (const auto& [id, list] : t.write ? write_ids_ : read_ids_)
    for (const TxnPtr& other : list) count.pcs |= other->pcs;
  for (int pc = 0; pc < 8; pc++) {
    if ((count.pcs >> pc) & 1) {
      count.all_beats += beats_of ? beats_of(pc) : beats_out_[size_t(pc)];
      count.own_beats += beats_out_[size_t(pc)];
    }
    if (requests_of) count.requests[size_t(pc)] = requests_of(pc);
    if (maint_of) count.maint[size_t(pc)] = maint_of(pc);
  }
  if (applies_of) count.applies = applies_of();
  count.stall = t.write ? b_stall_ : r_stall_;

  // Count the start cycle too when another burst held R in it
  count.r_held = r_held_ - (r_held_now_ ? 1 : 0);
}

void AxiMaster::start_counts(int64_t cycle) {
  size_t kept = 0;
  for (const TxnPtr& t : unstarted_) {
    if (t->done_cycle != kNever) continue;
    if (!t->manager_count.started() && bound_start(*t, false)) start_bound(*t, t->manager_count, cycle);
    if (!t->chapter_count.started() && bound_start(*t, true)) start_bound(*t, t->chapter_count, cycle);
    if (!t->manager_count.started() || !t->chapter_count.started()) unstarted_[kept++] = t;
  }
  unstarted_.resize(kept);
}

const char* AxiMaster::start_name(const Txn& t, const BoundCount& count) const {
  if (count.start == t.addr_cycle) return t.write ? "its AW handshake" : "its AR handshake";
  if (t.write && count.start == t.last_w_cycle) return "its last W beat";
  return "the completion of the older burst of its ID";
}

void AxiMaster::report_late(const Txn& t, const BoundCount& count, const BoundTerms& terms, int64_t cycle,
                            bool done) {
  char what[160];
  if (done)
    std::snprintf(what, sizeof(what), "completed %lld cycles after %s at cycle %lld", (long long)(cycle - count.start),
                  start_name(t, count), (long long)count.start);
  else
    std::snprintf(what, sizeof(what), "not complete %lld cycles after %s at cycle %lld (%d W beats sent, %d R beats "
                  "returned)", (long long)(cycle - count.start), start_name(t, count), (long long)count.start,
                  t.w_sent, t.r_received);
  TB_FAIL("port %d id %d %s %llu addr %09llx len %d: %s, past the completion bound of %lld (PCs %02x with %lld "
          "beats of every port and %lld of its own outstanding, %lld PHY update requests, %lld TIMING_APPLY "
          "writes, %lld maintenance requests, %lld cycles of R held by other bursts, %lld cycles of %s low)",
          port_, t.id, t.write ? "write" : "read", (unsigned long long)t.uid, (unsigned long long)t.addr, t.len + 1,
          what, (long long)terms.total, count.pcs, (long long)terms.all_beats, (long long)terms.own_beats,
          (long long)terms.requests, (long long)terms.applies, (long long)terms.maintenance, (long long)terms.r_held,
          (long long)terms.stall, t.write ? "BREADY" : "RREADY");
}

void AxiMaster::complete(const TxnPtr& t, int64_t cycle) {
  t->done_cycle = cycle;

  // A response in the cycle that starts a count leaves it unstarted; start it here
  if (!t->manager_count.started()) start_bound(*t, t->manager_count, cycle);
  if (!t->chapter_count.started()) start_bound(*t, t->chapter_count, cycle);

  // Judge both counts, and keep the one closer to its bound
  bool late = false;
  for (const BoundCount* count : {&t->manager_count, &t->chapter_count}) {
    const BoundTerms bound = terms(*t, *count);
    const double use = double(cycle - count->start) / double(bound.total);
    if (use >= t->bound_use) {
      t->bound_use = use;
      t->bound = bound.total;
    }
    if (!late && !t->bound_reported && cycle - count->start > bound.total) report_late(*t, *count, bound, cycle, true);
    late = late || cycle - count->start > bound.total;
  }
  if (!late) Report::get().pass_check();
  worst_elapsed_ = std::max(worst_elapsed_, cycle - t->addr_cycle);
  worst_bound_use_ = std::max(worst_bound_use_, t->bound_use);
  if (t->write) writes_done_++;
  else reads_done_++;
}

void AxiMaster::check_bound(int64_t cycle) {
  for (const auto* ids : {&read_ids_, &write_ids_})
    for (const auto& [id, list] : *ids)
      for (const TxnPtr& t : list) {
        if (t->bound_reported) continue;
        for (const BoundCount* count : {&t->manager_count, &t->chapter_count}) {
          if (!count->started()) continue;
          const BoundTerms bound = terms(*t, *count);
          if (cycle - count->start <= bound.total) continue;
          t->bound_reported = true;
          report_late(*t, *count, bound, cycle, false);
          break;
        }
      }
}

void AxiMaster::count_beats(const Txn& t, int from, int to, int delta) {
  for (int n = from; n < to; n++) {
    const Beat& b = t.beats[size_t(n)];
    if (b.inside) beats_out_[size_t(b.pc)] += delta;
  }
}

void AxiMaster::print_outstanding(int limit) const {
  int printed = 0;
  for (const auto* ids : {&read_ids_, &write_ids_})
    for (const auto& [id, list] : *ids)
      for (const TxnPtr& t : list) {
        if (printed++ == limit) return;
        const Beat& b = t->beats.front();
        DramAddr d = DramAddr::from_key(b.pc, b.key);
        std::printf("outstanding: port %d id %d %s %llu addr %09llx len %d burst %d size %d, handshake %lld, "
                    "%d beats %s, first line PC %d bank %d row %d column %d\n",
                    port_, id, t->write ? "write" : "read", (unsigned long long)t->uid, (unsigned long long)t->addr,
                    t->len + 1, t->burst, t->size, (long long)t->addr_cycle, t->write ? t->w_sent : t->r_received,
                    t->write ? "sent" : "returned", d.pc, d.bank, d.row, d.col);
      }
}

namespace {

BeatPosition position_of(int beat, int len) {
  return beat == 0 ? BeatPosition::kFirst : beat == len ? BeatPosition::kLast : BeatPosition::kMiddle;
}

}  // namespace

void AxiMaster::sample(int64_t cycle, const AxiIn& in, const AxiOut& out) {
  if (!in.rready && reads_out_ > 0) r_stall_++;
  if (!in.bready && writes_out_ > 0) b_stall_++;

  // Count the cycles in which a channel holds VALID without READY
  Fcov& fcov = Fcov::get();
  if (in.awvalid && !out.awready) fcov.axi_backpressure("AW");
  if (in.wvalid && !out.wready) fcov.axi_backpressure("W");
  if (out.bvalid && !in.bready) fcov.axi_backpressure("B");
  if (in.arvalid && !out.arready) fcov.axi_backpressure("AR");
  if (out.rvalid && !in.rready) fcov.axi_backpressure("R");

  // AR handshake
  if (in.arvalid && out.arready) {
    const TxnPtr t = ar_txn_;
    t->addr_cycle = cycle;
    fcov.axi_burst(false, t->burst, t->size, t->len);
    fcov.axi_id(false, read_ids_.count(t->id) != 0);
    if (on_addr) on_addr(*t);
    read_ids_[t->id].push_back(t);
    unstarted_.push_back(t);
    count_beats(*t, 0, t->beat_count(), 1);
    reads_out_++;
    ref_.read_addr(*t, cycle);
    ar_txn_ = nullptr;
    ar_gap_ = int(rng_.range(0, cfg.addr_gap));
  }

  // AW handshake
  if (in.awvalid && out.awready) {
    const TxnPtr t = aw_txn_;
    t->addr_cycle = cycle;
    t->w_before_aw = t->w_sent;
    t->seq = aw_seq_++;
    fcov.axi_burst(true, t->burst, t->size, t->len);
    fcov.axi_id(true, write_ids_.count(t->id) != 0);
    if (on_addr) on_addr(*t);
    write_ids_[t->id].push_back(t);
    unstarted_.push_back(t);
    count_beats(*t, 0, t->beat_count(), 1);
    writes_out_++;
    ref_.write_addr(*t, cycle);
    aw_txn_ = nullptr;
    aw_gap_ = int(rng_.range(0, cfg.addr_gap));
  }

  // W handshake
  if (in.wvalid && out.wready) {
    const TxnPtr t = w_txn_;
    fcov.axi_strobe(t->wstrb[t->w_sent], t->beats[t->w_sent].lanes());
    if (on_w_beat) on_w_beat(*t, t->w_sent);
    t->w_sent++;
    if (t->w_sent == t->beat_count()) {
      t->last_w_cycle = cycle;
      wdata_.pop_front();
      w_txn_ = nullptr;
    }
    wvalid_ = false;
  }

  // B
  if (out.bvalid && in.bready) {
    auto it = write_ids_.find(out.bid);
    if (it == write_ids_.end() || it->second.empty()) {
      TB_FAIL("port %d cycle %lld: B with ID %d, which has no outstanding write", port_, (long long)cycle, out.bid);
    } else {
      const TxnPtr t = it->second.front();
      it->second.pop_front();
      if (it->second.empty()) write_ids_.erase(it);
      writes_out_--;
      count_beats(*t, 0, t->beat_count(), -1);
      if (t->w_sent != t->beat_count())
        TB_FAIL("port %d id %d write %llu: B at cycle %lld before its last W beat (%d of %d sent)", port_, t->id,
                (unsigned long long)t->uid, (long long)cycle, t->w_sent, t->beat_count());
      t->bresp = out.bresp;
      if (out.bresp == kDecErr)
        for (int n = 0; n <= t->len; n++)
          if (!t->beats[n].inside) fcov.axi_error(true, kDecErr, position_of(n, t->len));
      ref_.write_resp(*t, out.bresp, cycle);
      complete(t, cycle);
    }
  }

  // Count the cycles in which a burst that has started holds R, from its first beat to its last. Cycles with
  // RREADY low are left to the stall count.
  const bool r_beat = out.rvalid && in.rready;
  const int64_t r_held_before = r_held_;
  r_held_now_ = in.rready && (r_txn_ || r_beat);
  if (r_held_now_) r_held_++;

  // R
  if (r_beat) {
    TxnPtr t = r_txn_;
    if (t && t->id != out.rid) {
      TB_FAIL("port %d cycle %lld: R beat of ID %d inside the burst of ID %d (beat %d of %d)", port_,
              (long long)cycle, out.rid, t->id, t->r_received, t->beat_count());
      t = nullptr;
    }
    if (!t) {
      auto it = read_ids_.find(out.rid);
      if (it == read_ids_.end() || it->second.empty()) {
        TB_FAIL("port %d cycle %lld: R beat with ID %d, which has no outstanding read", port_, (long long)cycle,
                out.rid);
        return;
      }
      t = it->second.front();
      r_txn_ = t;
    }
    const int n = t->r_received++;
    if (n == 0) {
      last_latency_ = cycle - t->addr_cycle;
      t->r_held_at_first = r_held_before;
    }
    if (n <= t->len) count_beats(*t, n, n + 1, -1);
    beats_read_++;
    t->resp_seen.push_back(out.rresp);
    t->rdata_seen.push_back(out.rdata);
    if (out.rresp == kSlvErr || out.rresp == kDecErr) fcov.axi_error(false, out.rresp, position_of(n, t->len));
    if (on_r_beat && n <= t->len) on_r_beat(*t, n);
    ref_.read_beat(*t, n, out.rdata, out.rresp, cycle);
    const bool last = n == t->len;
    if (out.rlast != last)
      TB_FAIL("port %d id %d read %llu: RLAST %d on beat %d of %d (cycle %lld)", port_, t->id,
              (unsigned long long)t->uid, out.rlast, n, t->beat_count(), (long long)cycle);
    if (out.rlast || last) {
      auto it = read_ids_.find(t->id);
      if (it != read_ids_.end() && !it->second.empty() && it->second.front() == t) {
        it->second.pop_front();
        if (it->second.empty()) read_ids_.erase(it);
      }
      reads_out_--;
      count_beats(*t, std::min(n + 1, t->beat_count()), t->beat_count(), -1);
      r_txn_ = nullptr;
      ref_.read_done(*t, cycle);
      complete(t, cycle);
    }
  }
}

}  // namespace tb
