// Top-level test environment
#include "env.h"

#include <unistd.h>

#include <algorithm>
#include <climits>
#include <type_traits>

#include "Vlk_hbmc.h"
#include "fcov.h"
#include "lk_hbmc_regs.h"
#include "verilated.h"

namespace tb {

namespace {

constexpr int64_t kApbTimeout = 1000;
constexpr int kResetCycles = 8;

template <class T>
struct IsWide : std::false_type {};
template <std::size_t N>
struct IsWide<VlWide<N>> : std::true_type {};

template <class T>
uint64_t get_bits(const T& s, int lsb, int width) {
  if constexpr (IsWide<T>::value) {
    uint64_t v = 0;
    for (int got = 0; got < width;) {
      const int bit = lsb + got;
      const int off = bit & 31;
      const int take = std::min(32 - off, width - got);
      const uint64_t chunk = (uint64_t(s[bit >> 5]) >> off) & ((uint64_t{1} << take) - 1);
      v |= chunk << got;
      got += take;
    }
    return v;
  } else {
    const uint64_t mask = width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1;
    return (uint64_t(s) >> lsb) & mask;
  }
}

template <class T>
void set_bits(T& s, int lsb, int width, uint64_t value) {
  if constexpr (IsWide<T>::value) {
    for (int put = 0; put < width;) {
      const int bit = lsb + put;
      const int off = bit & 31;
      const int take = std::min(32 - off, width - put);
      const uint32_t mask = uint32_t(((uint64_t{1} << take) - 1) << off);
      const uint32_t chunk = uint32_t(((value >> put) << off) & mask);
      s[bit >> 5] = (s[bit >> 5] & ~mask) | chunk;
      put += take;
    }
  } else {
    const uint64_t mask = (width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1) << lsb;
    s = static_cast<T>((uint64_t(s) & ~mask) | ((value << lsb) & mask));
  }
}

template <class T>
Line get_line(const T& s, int lsb) {
  Line line;
  for (int k = 0; k < 8; k++) line.w[k] = uint64_t(s[(lsb >> 5) + 2 * k]) | (uint64_t(s[(lsb >> 5) + 2 * k + 1]) << 32);
  return line;
}

template <class T>
void set_line(T& s, int lsb, const Line& line) {
  for (int k = 0; k < 8; k++) {
    s[(lsb >> 5) + 2 * k] = uint32_t(line.w[k]);
    s[(lsb >> 5) + 2 * k + 1] = uint32_t(line.w[k] >> 32);
  }
}

Line garbage_line() {
  Line line;
  for (int k = 0; k < 8; k++) line.w[k] = 0xa5a5a5a5a5a5a5a5ull ^ uint64_t(k);
  return line;
}

}  // namespace

Env::Env(const std::string& test, uint64_t seed, int64_t watchdog, int argc, char** argv)
    : context_(new VerilatedContext),
      seed_(seed),
      watchdog_(watchdog),
      rng_(hash_string(test) ^ seed),
      map_(kPcs, MapCfg{}),
      reset_rng_(hash_string(test + "/reset") ^ seed) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);

  // Hold the RTL assertions off until rst_ni first falls, because until then they see random power-up state
  context_->assertOn(false);
  top_.reset(new Vlk_hbmc(context_.get(), "top"));

  // Hold rst_ni high until start() drives its first falling edge
  top_->rst_ni = 1;
  top_->clk_i = 0;
  top_->eval();

  std::vector<StackModel*> stacks;
  for (int pc = 0; pc < kPcs; pc++) {
    stacks_.emplace_back(new StackModel(pc, seed));
    stacks.push_back(stacks_.back().get());
  }
  ref_.reset(new RefModel(map_, stacks));
  for (auto& stack : stacks_) {
    stack->on_write = [this](int pc, uint32_t key, int64_t cycle, bool poisoned) {
      ref_->stack_write(pc, key, cycle, poisoned);
      count_maintenance_write(pc, key);
      partial_writes_.erase(line_id(pc, key));
    };
    stack->on_data_read = [this](int pc, uint32_t key, int slot_class, int outcome) {
      cover_data_read(pc, key, slot_class, outcome);
    };
    stack->on_miscorrect = [this](int pc, uint32_t key, int64_t cycle) { ref_->stack_miscorrect(pc, key, cycle); };
  }
  for (int p = 0; p < kPorts; p++) {
    masters_.emplace_back(new AxiMaster(p, *ref_, seed));
    masters_.back()->requests_of = [this](int pc) { return update_requests_.count(pc); };
    masters_.back()->applies_of = [this] { return timing_applies_; };
    masters_.back()->maint_of = [this](int pc) { return pc < kPcs ? maint_requests_[pc] : 0; };
    masters_.back()->beats_of = [this](int pc) { return beats_outstanding(pc); };
    masters_.back()->num_ports = kPorts;
    masters_.back()->num_pcs = kPcs;
    masters_.back()->on_addr = [this](const Txn& t) { cover_addr(t); };
    masters_.back()->on_w_beat = [this](const Txn& t, int beat) { cover_w_beat(t, beat); };
    masters_.back()->on_r_beat = [this](const Txn& t, int beat) {
      const Beat& b = t.beats[beat];
      auto it = host_reads_.find(line_id(b.pc, b.key));
      if (b.inside && it != host_reads_.end() && --it->second <= 0) host_reads_.erase(it);
    };
  }
  for (int k = 1; k < argc; k++)
    if (!std::strncmp(argv[k], "+fcov+", 6)) fcov_path_ = argv[k] + 6;
  axi_in_.resize(kPorts);
  outs_.resize(kPorts);
  phy_drive_.resize(kPcs);
  phy_rvalid_last_.assign(kPcs, true);
  std::printf("env: %d ports x %d PCs, test %s, seed %llu, watchdog %lld cycles\n", kPorts, kPcs, test.c_str(),
              (unsigned long long)seed, (long long)watchdog);
  set_fill(Fill::kRandom);
}

Env::~Env() { top_->final(); }

void Env::set_fill(Fill fill) {
  for (auto& stack : stacks_) stack->set_fill(fill, seed_ * 7 + 3);
  std::printf("env: unwritten columns read as %s\n",
              fill == Fill::kRandom ? "random bits (data and sideband), as at power-up"
                                    : "profile-0 codewords of random data (preload)");
}

void Env::set_defects(const DefectMap& defects) {
  for (auto& stack : stacks_) stack->set_defects(defects);
  std::printf("env: defect map '%s' at bit-error rate %.0e (stuck-at and weak bits)\n", defects.name.c_str(),
              defects.ber);
}

void Env::drive_inputs() {
  Vlk_hbmc& t = *top_;

  // PHY read data, init and update handshakes
  for (int pc = 0; pc < kPcs; pc++) {
    PhyDrive& d = phy_drive_[pc];
    stacks_[pc]->drive(cycle_, d);
    set_bits(t.phy_rvalid_i, pc, 1, d.rvalid);
    if (d.rvalid) {
      set_line(t.phy_rdata_i, 512 * pc, d.rdata);
      set_bits(t.phy_rsb_i, 64 * pc, 64, d.rsb);
    } else if (phy_rvalid_last_[pc]) {
      // Data without valid is garbage, so a capture on the wrong cycle shows up
      static const Line garbage = garbage_line();
      set_line(t.phy_rdata_i, 512 * pc, garbage);
      set_bits(t.phy_rsb_i, 64 * pc, 64, 0x5a5a5a5a5a5a5a5aull);
    }
    phy_rvalid_last_[pc] = d.rvalid;
    set_bits(t.phy_init_done_i, pc, 1, d.init_done);
    set_bits(t.phy_upd_req_i, pc, 1, d.upd_req);
  }

  // AXI
  for (int p = 0; p < kPorts; p++) {
    AxiIn& in = axi_in_[p];
    in = AxiIn{};
    if (rst_n_) masters_[p]->drive(cycle_, in);
    set_bits(t.s_awvalid_i, p, 1, in.awvalid);
    set_bits(t.s_awid_i, 8 * p, 8, in.awid);
    set_bits(t.s_awaddr_i, 33 * p, 33, in.awaddr);
    set_bits(t.s_awlen_i, 8 * p, 8, in.awlen);
    set_bits(t.s_awsize_i, 3 * p, 3, in.awsize);
    set_bits(t.s_awburst_i, 2 * p, 2, in.awburst);
    set_bits(t.s_awlock_i, p, 1, in.awlock);
    set_bits(t.s_wvalid_i, p, 1, in.wvalid);
    if (in.wvalid) {
      set_line(t.s_wdata_i, 512 * p, *in.wdata);
      set_bits(t.s_wstrb_i, 64 * p, 64, in.wstrb);
    }
    set_bits(t.s_wlast_i, p, 1, in.wlast);
    set_bits(t.s_bready_i, p, 1, in.bready);
    set_bits(t.s_arvalid_i, p, 1, in.arvalid);
    set_bits(t.s_arid_i, 8 * p, 8, in.arid);
    set_bits(t.s_araddr_i, 33 * p, 33, in.araddr);
    set_bits(t.s_arlen_i, 8 * p, 8, in.arlen);
    set_bits(t.s_arsize_i, 3 * p, 3, in.arsize);
    set_bits(t.s_arburst_i, 2 * p, 2, in.arburst);
    set_bits(t.s_arlock_i, p, 1, in.arlock);
    set_bits(t.s_rready_i, p, 1, in.rready);
  }

  // APB
  t.apb_psel_i = apb_.active && rst_n_;
  t.apb_penable_i = apb_.active && apb_.access;
  t.apb_pwrite_i = apb_.write;
  t.apb_paddr_i = apb_.addr;
  t.apb_pwdata_i = apb_.data;
  t.apb_pstrb_i = apb_.strb;

  t.temp_i = temp & 3;
  t.rst_ni = rst_pin_;
}

void Env::sample_outputs() {
  Vlk_hbmc& t = *top_;

  // Nothing is defined before the first falling edge of rst_ni
  if (!powered_) return;

  for (int p = 0; p < kPorts; p++) {
    AxiOut out;
    out.awready = get_bits(t.s_awready_o, p, 1);
    out.wready = get_bits(t.s_wready_o, p, 1);
    out.bvalid = get_bits(t.s_bvalid_o, p, 1);
    out.bid = int(get_bits(t.s_bid_o, 8 * p, 8));
    out.bresp = int(get_bits(t.s_bresp_o, 2 * p, 2));
    out.arready = get_bits(t.s_arready_o, p, 1);
    out.rvalid = get_bits(t.s_rvalid_o, p, 1);
    out.rid = int(get_bits(t.s_rid_o, 8 * p, 8));
    out.rresp = int(get_bits(t.s_rresp_o, 2 * p, 2));
    out.rlast = get_bits(t.s_rlast_o, p, 1);
    if (out.rvalid) out.rdata = get_line(t.s_rdata_o, 512 * p);
    outs_[p] = out;
    if (logic_reset_) {
      if (out.awready || out.wready || out.arready || out.bvalid || out.rvalid)
        TB_FAIL("port %d cycle %lld: READY or VALID high while the logic is in reset (aw %d w %d ar %d b %d r %d)", p,
                (long long)cycle_, out.awready, out.wready, out.arready, out.bvalid, out.rvalid);
      continue;
    }
    if (cycle_ >= trace_from_ && cycle_ < trace_to_) {
      const AxiIn& in = axi_in_[p];
      if (in.arvalid && out.arready)
        std::printf("trace %lld: port %d AR id %d addr %09llx len %d\n", (long long)cycle_, p, in.arid,
                    (unsigned long long)in.araddr, in.arlen + 1);
      if (in.awvalid && out.awready)
        std::printf("trace %lld: port %d AW id %d addr %09llx len %d\n", (long long)cycle_, p, in.awid,
                    (unsigned long long)in.awaddr, in.awlen + 1);
      if (in.wvalid && out.wready)
        std::printf("trace %lld: port %d W strb %016llx data %016llx.. last %d\n", (long long)cycle_, p,
                    (unsigned long long)in.wstrb, (unsigned long long)in.wdata->w[0], in.wlast);
      if (out.rvalid && in.rready)
        std::printf("trace %lld: port %d R id %d resp %d last %d\n", (long long)cycle_, p, out.rid, out.rresp,
                    out.rlast);
      if (out.bvalid && in.bready)
        std::printf("trace %lld: port %d B id %d resp %d\n", (long long)cycle_, p, out.bid, out.bresp);
    }
    masters_[p]->sample(cycle_, axi_in_[p], out);
  }

  // Start the completion-bound counts once every port has taken this cycle's handshakes and beats. The PCs'
  // update requests, maintenance requests and TIMING_APPLY writes of this cycle follow, so they count as after
  // the start.
  for (auto& m : masters_) m->start_counts(cycle_);
  for (int pc = 0; pc < kPcs; pc++) update_requests_.sample(pc, phy_drive_[pc].upd_req);

  for (int pc = 0; pc < kPcs; pc++) {
    PhyObs obs;
    obs.row_cmd = int(get_bits(t.phy_row_cmd_o, 4 * pc, 4));
    obs.row_bank = int(get_bits(t.phy_row_bank_o, 6 * pc, 6));
    obs.row_addr = int(get_bits(t.phy_row_addr_o, 14 * pc, 14));
    obs.col_cmd = int(get_bits(t.phy_col_cmd_o, 3 * pc, 3));
    obs.col_bank = int(get_bits(t.phy_col_bank_o, 6 * pc, 6));
    obs.col_addr = int(get_bits(t.phy_col_addr_o, 4 * pc, 4));
    Line wdata;
    if (obs.col_cmd == kWr || obs.col_cmd == kWra) {
      wdata = get_line(t.phy_wdata_o, 512 * pc);
      obs.wdata = &wdata;
      obs.wsb = get_bits(t.phy_wsb_o, 64 * pc, 64);
      last_write_cycle_ = cycle_;
    }
    obs.init_req = get_bits(t.phy_init_req_o, pc, 1);
    obs.upd_ack = get_bits(t.phy_upd_ack_o, pc, 1);
    if (cycle_ >= trace_from_ && cycle_ < trace_to_ && (obs.row_cmd || obs.col_cmd || obs.upd_ack)) {
      Cmd row{cycle_, false, obs.row_cmd, obs.row_bank, obs.row_addr};
      Cmd col{cycle_, true, obs.col_cmd, obs.col_bank, obs.col_addr};
      char data[40] = "";
      if (obs.wdata) std::snprintf(data, sizeof(data), " data %016llx..", (unsigned long long)obs.wdata->w[0]);
      std::printf("trace %lld: PC %d %s%s%s%s%s\n", (long long)cycle_, pc, obs.row_cmd ? row.text().c_str() : "",
                  obs.row_cmd && obs.col_cmd ? ", " : "", obs.col_cmd ? col.text().c_str() : "", data,
                  obs.upd_ack ? " (update ack)" : "");
    }
    stacks_[pc]->observe(cycle_, obs, temp & 3);
  }

  irq_ = t.irq_o;

  // APB completes in an access cycle with PREADY
  if (logic_reset_ && t.apb_pready_o)
    TB_FAIL("cycle %lld: apb_pready_o high while the logic is in reset", (long long)cycle_);
  if (apb_.active && rst_n_) {
    if (apb_.access && t.apb_pready_o) {
      apb_.done = true;
      apb_.rdata = t.apb_prdata_o;
      apb_.slverr = t.apb_pslverr_o;
      apb_.active = false;
      if (apb_.write && apb_.addr == LK_CSR_TIMING_APPLY) timing_applies_++;
      Fcov::get().apb(apb_.write, apb_.slverr);
    } else {
      apb_.access = true;
    }
  }
}

// The evaluation that takes rst_ni low for the first time still runs without assertions
void Env::eval_half() {
  top_->eval();
  context_->timeInc(1);
  if (!assertions_on_ && !top_->rst_ni) {
    context_->assertOn(true);
    assertions_on_ = true;
  }
}

// Enter reset at the falling edge of rst_ni: outputs are checked against the reset values from here on
void Env::enter_reset() {
  powered_ = true;
  rst_n_ = false;
  logic_reset_ = true;
  release_cycle_ = kNever;
  rebase_cycle_ = kNever;
  for (auto& stack : stacks_) stack->reset_asserted(cycle_);
  for (auto& m : masters_) m->reset();
  ref_->reset(cycle_);
  apb_ = ApbOp{};
  host_reads_.clear();
  host_writes_.clear();
  partial_writes_.clear();
  maint_reads_.clear();
  next_prune_ = 0;
  ccol_idle_ = LK_CSR_CCOL_IDLE_RESET;
  migrator_line_.clear();
}

void Env::step() {
  const ResetPhase fall = fall_phase_;
  fall_phase_ = kNoFall;

  // An early fall idles the inputs for the whole cycle, a late one lets this cycle's transfers run
  if (fall == kWithFallingEdge || fall == kLowHalf) enter_reset();
  if (fall == kWithFallingEdge) rst_pin_ = false;
  drive_inputs();
  top_->clk_i = 0;
  eval_half();
  if (fall == kLowHalf) {
    rst_pin_ = false;
    top_->rst_ni = 0;
    eval_half();
  }
  sample_outputs();
  if (fall == kWithRisingEdge) {
    rst_pin_ = false;
    top_->rst_ni = 0;
  }
  top_->clk_i = 1;
  eval_half();
  if (fall == kHighHalf) {
    rst_pin_ = false;
    top_->rst_ni = 0;
    eval_half();
  }
  cycle_++;
  if (fall == kWithRisingEdge || fall == kHighHalf) enter_reset();

  // Reset release: the logic leaves reset on the second rising edge. A WR that reached the PHY before the
  // reset still lands its data WL cycles later, so the model reloads the stack only after the last one.
  if (release_cycle_ != kNever && logic_reset_ && cycle_ >= release_cycle_ + 2) {
    logic_reset_ = false;
    for (auto& stack : stacks_) stack->reset_released(cycle_);
    rebase_cycle_ = std::max(cycle_, last_write_cycle_ + kPhyWl + 1);
  }
  if (cycle_ == rebase_cycle_ && resets_ > 1) ref_->rebase(cycle_);

  ref_->collect(cycle_);
  if (monitor) monitor();
  if ((cycle_ & 255) == 0)
    for (auto& m : masters_) m->check_bound(cycle_);

  if (context_->gotError()) {
    TB_FAIL("cycle %lld: RTL assertion failed (message above)", (long long)cycle_);
    throw StopTest{"RTL assertion"};
  }
  if (watchdog_ > 0 && cycle_ >= watchdog_) {
    TB_FAIL("watchdog: test still running at cycle %lld", (long long)cycle_);
    throw StopTest{"watchdog"};
  }
  if (Report::get().stop_requested()) throw StopTest{"too many failures"};
}

void Env::run(int64_t cycles) {
  for (int64_t n = 0; n < cycles; n++) step();
}

bool Env::wait(const std::function<bool()>& cond, int64_t limit, const char* what) {
  const int64_t start = cycle_;
  while (!cond()) {
    if (cycle_ - start >= limit) {
      TB_FAIL("cycle %lld: %s did not happen within %lld cycles", (long long)cycle_, what, (long long)limit);
      return false;
    }
    step();
  }
  return true;
}

bool Env::drain(int64_t limit) {
  return wait(
      [this] {
        for (auto& m : masters_)
          if (!m->idle()) return false;
        return true;
      },
      limit, "drain of every port");
}

void Env::apply_reset(int cycles) {
  static const char* const phases[] = {"with the falling clock edge", "in the low half of the cycle",
                                       "with the rising clock edge", "in the high half of the cycle"};
  resets_++;
  fall_phase_ = ResetPhase(reset_rng_.range(kWithFallingEdge, kHighHalf));
  std::printf("env: cycle %lld: rst_ni falls %s and stays low for %d cycles\n", (long long)cycle_,
              phases[fall_phase_], cycles);

  // A late fall leaves this cycle out of reset, so it takes one more
  const bool late = fall_phase_ == kWithRisingEdge || fall_phase_ == kHighHalf;
  run(late ? cycles + 1 : cycles);
  rst_n_ = true;
  rst_pin_ = true;
  release_cycle_ = cycle_;
}

// Clock the block with rst_ni high and nothing sampled, long enough for the reset synchronizer to fill with
// ones. Its output then falls with rst_ni and resets every flop, whatever the initial values were.
void Env::power_up() {
  const int cycles = int(reset_rng_.range(2, 4));
  std::printf("env: power-up with rst_ni high for %d cycles, outputs not checked\n", cycles);
  rst_pin_ = true;
  for (int n = 0; n < cycles; n++) {
    drive_inputs();
    top_->clk_i = 0;
    eval_half();
    top_->clk_i = 1;
    eval_half();
  }
}

void Env::start() {
  power_up();
  apply_reset(kResetCycles);
  wait([this] { return !logic_reset_; }, 8, "reset release");

  const MapCfg defaults;
  if (map_cfg.granule != defaults.granule || map_cfg.column_low != defaults.column_low ||
      map_cfg.xor_en != defaults.xor_en || map_cfg.carve_k != defaults.carve_k)
    apply_map(map_cfg);

  if (wait_for_init) {
    wait([this] { return init_done(); }, 4000, "init sequence of every PC");
    std::printf("env: every PC finished its init sequence at cycle %lld\n", (long long)cycle_);
  }
}

int64_t Env::beats_outstanding(int pc) const {
  int64_t beats = 0;
  for (const auto& m : masters_) beats += m->beats_outstanding(pc);
  return beats;
}

// Every PC's checker has seen the end of its init sequence
bool Env::init_done() const {
  for (auto& stack : stacks_)
    if (!stack->checker().running()) return false;
  return true;
}

void Env::apply_map(const MapCfg& cfg, int64_t limit) {
  const uint32_t value = (uint32_t(cfg.granule) << LK_CSR_MAP_CFG_GRANULE_SHIFT) |
                         (uint32_t(cfg.column_low) << LK_CSR_MAP_CFG_ORDER_SHIFT) |
                         (uint32_t(cfg.xor_en) << LK_CSR_MAP_CFG_XOR_EN_SHIFT) |
                         (uint32_t(cfg.carve_k) << LK_CSR_MAP_CFG_CARVE_K_SHIFT);
  std::printf("env: cycle %lld: MAP_CFG = 0x%08x\n", (long long)cycle_, value);
  apb_write(LK_CSR_MAP_CFG, value);
  wait([this] { return (apb_read(LK_CSR_MAP_STATUS) & LK_CSR_MAP_STATUS_PENDING_MASK) == 0; }, limit,
       "MAP_CFG apply");
  std::printf("env: cycle %lld: MAP_CFG applied\n", (long long)cycle_);
  map_cfg = cfg;
  map_.set_cfg(cfg);
  ref_->set_map(map_);
  for (auto& stack : stacks_) stack->set_carve_k(cfg.carve_k);
}

void Env::apb_run(ApbOp& op) {
  apb_ = op;
  apb_.active = true;
  apb_.access = false;
  apb_.done = false;
  const int64_t start = cycle_;
  while (!apb_.done) {
    if (cycle_ - start > kApbTimeout) {
      TB_FAIL("cycle %lld: APB transfer to 0x%04x got no PREADY within %lld cycles", (long long)cycle_, op.addr,
              (long long)kApbTimeout);
      apb_.active = false;
      throw StopTest{"APB timeout"};
    }
    step();
  }
  op = apb_;
}

uint32_t Env::apb_read(uint32_t addr, bool* slverr) {
  ApbOp op;
  op.addr = addr;
  op.strb = 0;
  apb_run(op);
  if (slverr) *slverr = op.slverr;
  else if (op.slverr) TB_FAIL("cycle %lld: APB read of 0x%04x returned PSLVERR", (long long)cycle_, addr);
  return op.rdata;
}

void Env::apb_write(uint32_t addr, uint32_t data, bool* slverr, uint8_t strb) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.data = data;
  op.strb = strb;
  apb_run(op);
  if (addr == LK_CSR_CCOL_IDLE && strb == 0xf && !op.slverr) ccol_idle_ = int64_t(data & LK_CSR_CCOL_IDLE_CYCLES_MASK);
  if (slverr) *slverr = op.slverr;
  else if (op.slverr)
    TB_FAIL("cycle %lld: APB write of 0x%08x to 0x%04x returned PSLVERR", (long long)cycle_, data, addr);
}

// An idle PC queues its writebacks after CCOL_IDLE cycles, and each writeback is a write that completes within
// the completion bound. The last slot write reaches the cache D cycles after its column command.
int64_t Env::ccol_writeback_bound() const {
  int64_t rl = 0;
  for (const auto& stack : stacks_) rl = std::max<int64_t>(rl, stack->checker().params().rl);
  return ccol_idle_ + kCmdDelay + rl + kWritebackBound;
}

bool Env::wait_ccol_clean(const char* what) {
  const int64_t start = cycle_;
  const bool clean = wait(
      [this] {
        for (auto& stack : stacks_)
          if (stack->dirty_ccols() > 0) return false;
        return true;
      },
      ccol_writeback_bound(), what);
  if (clean) {
    std::printf("env: cycle %lld: no check column dirty, %lld cycles after the wait started\n", (long long)cycle_,
                (long long)(cycle_ - start));
    Report::get().pass_check();
  }
  return clean;
}

void Env::timing_write(const TimingParams& p) {
  apb_write(LK_CSR_TIMING0, uint32_t(p.rcd) | uint32_t(p.rp) << 8 | uint32_t(p.ras) << 16 | uint32_t(p.rc) << 24);
  apb_write(LK_CSR_TIMING1, uint32_t(p.rrd_s) | uint32_t(p.rrd_l) << 8 | uint32_t(p.faw) << 16);
  apb_write(LK_CSR_TIMING2,
            uint32_t(p.ccd_s) | uint32_t(p.ccd_l) << 8 | uint32_t(p.wtr_s) << 16 | uint32_t(p.wtr_l) << 24);
  apb_write(LK_CSR_TIMING3, uint32_t(p.rtw) | uint32_t(p.wr) << 8 | uint32_t(p.rtp) << 16 | uint32_t(p.rrefd) << 24);
  apb_write(LK_CSR_TIMING4, uint32_t(p.refi) | uint32_t(p.rfcab) << 16);
  apb_write(LK_CSR_TIMING5, uint32_t(p.rfcpb) | uint32_t(p.xs) << 16);
  apb_write(LK_CSR_TIMING6, uint32_t(p.xp) | uint32_t(p.rl) << 8 | uint32_t(p.wl) << 16);
}

void Env::start_windows() {
  window_start_ = cycle_;
  for (auto& stack : stacks_) stack->checker().start_window(cycle_);
}

std::vector<double> Env::slot_use() const {
  std::vector<double> use;
  for (const auto& stack : stacks_)
    use.push_back(double(stack->checker().window_columns()) / double(stack->checker().window_cycles(cycle_)));
  return use;
}

// Line index in its region, which is the migrator's walk order
int Env::line_index(uint32_t key) {
  const DramAddr a = DramAddr::from_key(0, key);
  return (a.row & 15) << 10 | a.bank << 4 | a.col;
}

void Env::cover_addr(const Txn& t) {
  for (const Beat& b : t.beats) {
    if (!b.inside) continue;
    if (!t.write) host_reads_[line_id(b.pc, b.key)]++;
    if (b.pc >= kPcs || !stacks_[b.pc]->migrating(b.key)) continue;
    const int region = int((b.key >> 8) & 0x3ff);
    auto it = migrator_line_.find(b.pc * 1024 + region);
    const int index = line_index(b.key);
    const int relation = it == migrator_line_.end() || index > it->second ? 1 : index == it->second ? 0 : -1;
    Fcov::get().migrate_binding(t.write, relation);
  }
}

void Env::cover_w_beat(const Txn& t, int beat) {
  const Beat& b = t.beats[beat];
  if (!b.inside || b.pc >= kPcs || stacks_[b.pc]->in_carve_out(b.key)) return;
  const uint64_t strobe = t.wstrb[beat];
  if (strobe == ~uint64_t{0}) {
    const RegionProfile* region = stacks_[b.pc]->region_of(b.key);
    Fcov::get().ecc_full_write(region ? region->slot_class : 0);
  } else if (strobe != 0) {
    partial_writes_.insert(line_id(b.pc, b.key));
  }

  // Count one line write per beat, except a narrow beat merged into the line write of the beat before it
  const bool merged = beat > 0 && t.addr_cycle != kNever && beat - 1 >= t.w_before_aw && t.beats[beat - 1].pc == b.pc &&
                      t.beats[beat - 1].key == b.key && t.wstrb[beat - 1] != 0;
  if (strobe != 0 && !merged) host_writes_[line_id(b.pc, b.key)]++;
}

// A WR is a maintenance request of its own unless a host write or the read phase of a scrub or migration of
// its line explains it. Raw writes outside the migrating region and writes of the erasure-list area count
// whatever came before, because the march and the list store read and write a column as two requests.
void Env::count_maintenance_write(int pc, uint32_t key) {
  const uint64_t id = line_id(pc, key);
  auto host = host_writes_.find(id);
  if (host != host_writes_.end()) {
    if (--host->second == 0) host_writes_.erase(host);
    return;
  }
  StackModel& stack = *stacks_[pc];
  const bool carve_out = stack.in_carve_out(key);

  // Skip check-column writebacks
  if (carve_out && !stack.raw() && !stack.ccol_lines(key).empty()) return;

  // Pair a data line's WR with its read phase
  auto read = maint_reads_.find(id);
  if (read != maint_reads_.end()) {
    const bool paired = cycle_ - read->second.cycle < kMaintenanceWindow && !carve_out &&
                        (!stack.raw() || stack.migrating(key));
    maint_reads_.erase(read);
    if (paired) return;
  }
  maint_requests_[pc]++;
}

// A maintenance RD is one request, and its retry repeats from the same entry, so an uncorrectable or
// unpredicted read followed by another of the line before any WR counts once. Raw reads outside the
// migrating region always count.
void Env::count_maintenance_read(int pc, uint32_t key, int outcome) {
  const uint64_t id = line_id(pc, key);
  StackModel& stack = *stacks_[pc];
  if (stack.in_carve_out(key) || (stack.raw() && !stack.migrating(key))) {
    maint_requests_[pc]++;
    return;
  }

  // Recognize a retry by the earlier decode of the line
  auto read = maint_reads_.find(id);
  const bool retry = read != maint_reads_.end() && cycle_ - read->second.cycle < kMaintenanceWindow &&
                     read->second.repeatable;
  if (!retry) maint_requests_[pc]++;
  const bool repeatable = outcome < 0 || outcome == int(Outcome::kUncorrectable) || outcome == int(Outcome::kPoisoned);
  maint_reads_[id] = MaintenanceRead{cycle_, repeatable && !retry};

  // Drop reads that no write can pair with any more
  if (cycle_ < next_prune_) return;
  next_prune_ = cycle_ + kMaintenanceWindow;
  for (auto it = maint_reads_.begin(); it != maint_reads_.end();) {
    if (cycle_ - it->second.cycle >= kMaintenanceWindow) it = maint_reads_.erase(it);
    else ++it;
  }
}

// A RD is a host read while an AR of its line waits for data, the read phase of a partial write while one
// waits for its WR, and a maintenance read (scrub, migration, march) otherwise
void Env::cover_data_read(int pc, uint32_t key, int slot_class, int outcome) {
  const uint64_t id = line_id(pc, key);
  ReadKind kind = ReadKind::kMaintenance;
  if (host_reads_.count(id)) kind = ReadKind::kHost;
  else if (partial_writes_.count(id)) kind = ReadKind::kPartialWrite;
  if (kind == ReadKind::kMaintenance) count_maintenance_read(pc, key, outcome);
  if (kind == ReadKind::kMaintenance && stacks_[pc]->migrating(key)) {
    int& line = migrator_line_.emplace(pc * 1024 + int((key >> 8) & 0x3ff), -1).first->second;
    line = std::max(line, line_index(key));
  }
  if (outcome >= 0) Fcov::get().ecc_read(slot_class, kind, Outcome(outcome));
}

void Env::write_fcov(const std::string& test) {
  std::string path = fcov_path_;

  // Without a path, write beside the log that stdout goes to
  if (path.empty()) {
    char target[PATH_MAX];
    const ssize_t length = readlink("/proc/self/fd/1", target, sizeof(target) - 1);
    const std::string log = length > 0 ? std::string(target, size_t(length)) : std::string();
    if (log.size() > 4 && log.compare(log.size() - 4, 4, ".log") == 0) path = log.substr(0, log.size() - 4) + ".fcov";
  }
  const Fcov& fcov = Fcov::get();
  fcov.print_closest();
  if (path.empty()) {
    std::printf("fcov: %zu of %zu bins hit, not written because stdout is not a log file\n", fcov.bins_hit(),
                fcov.bins());
    return;
  }
  if (!fcov.write(path)) {
    TB_FAIL("test %s: cannot write the coverage file %s", test.c_str(), path.c_str());
    return;
  }
  std::printf("fcov: %zu of %zu bins hit, written to %s\n", fcov.bins_hit(), fcov.bins(), path.c_str());
}

int Env::finish(const std::string& test) {
  write_fcov(test);
  std::printf("stats: %lld cycles\n", (long long)cycle_);
  for (int pc = 0; pc < kPcs; pc++) {
    const StackModel& s = *stacks_[pc];
    std::printf("stats: PC %d: %lld reads (%lld with injected errors, %lld uncorrectable), %zu columns written, "
                "%d refreshes, highest refresh debt %.2f, %d PHY updates, %lld RD and WR bursts sharing a cycle\n",
                pc, (long long)s.reads(), (long long)s.corrupted_reads(), (long long)s.ue_reads(),
                s.columns_written(), s.checker().refreshes(), s.checker().max_debt(), s.checker().upd_acks(),
                (long long)s.checker().burst_overlaps());
  }
  double worst_use = 0;
  int worst_port = 0;
  for (int p = 0; p < kPorts; p++) {
    const AxiMaster& m = *masters_[p];
    std::printf("stats: port %d: %lld reads, %lld writes, %lld R beats, longest completion %lld cycles from the "
                "address handshake, highest use of the completion bound %.1f%%\n",
                p, (long long)m.reads_done(), (long long)m.writes_done(), (long long)m.beats_read(),
                (long long)m.longest_completion(), 100.0 * m.worst_bound_use());
    if (m.worst_bound_use() > worst_use) {
      worst_use = m.worst_bound_use();
      worst_port = p;
    }
  }
  std::printf("stats: worst completion bound ratio %.3f (elapsed / bound), port %d\n", worst_use, worst_port);
  std::printf("stats: model checked %lld R beats (%lld bytes), %lld SLVERR and %lld DECERR beats, %lld reads "
              "miscorrected by the codec, %ld checks\n",
              (long long)ref_->beats_checked(), (long long)ref_->bytes_checked(), (long long)ref_->slverr_beats(),
              (long long)ref_->decerr_beats(), (long long)ref_->miscorrections(), Report::get().checks());
  if (Report::get().failures() > 0)
    for (auto& m : masters_) m->print_outstanding(6);
  const long failures = Report::get().failures();
  if (failures == 0 && Report::get().checks() == 0) {
    TB_FAIL("test %s made no checks", test.c_str());
  }
  const bool ok = Report::get().failures() == 0;
  std::printf("%s %s (seed %llu, %lld cycles, %ld failures)\n", ok ? "PASS" : "FAIL", test.c_str(),
              (unsigned long long)seed_, (long long)cycle_, Report::get().failures());
  std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}

}  // namespace tb
