// Scheduler smoke test
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vsched_smoke_tb.h"
#include "verilated.h"
#include "../coverage/coverage.h"

namespace {

// Stop at the first failure when LK_STOP_ON_FAIL=1, as mutant runs set it
bool StopOnFail() {
  static const bool stop = [] {
    const char* value = std::getenv("LK_STOP_ON_FAIL");
    return value != nullptr && std::strcmp(value, "1") == 0;
  }();
  return stop;
}

void StopHere() {
  if (!StopOnFail()) return;
  std::printf("sched_smoke: stopped at the first failure\n");
  std::fflush(stdout);
  std::exit(1);
}

// Default parameter set, controller cycles
constexpr int64_t kRcd = 7, kRp = 7, kRas = 16, kRc = 23, kRrdS = 1, kRrdL = 2, kFaw = 8;
constexpr int64_t kCcdS = 1, kCcdL = 2, kWtrS = 2, kWtrL = 4, kRtw = 3, kWr = 8, kRtp = 3;
constexpr int64_t kRfcab = 168, kRfcpb = 96, kRrefd = 4, kXp = 4, kXs = 173, kRl = 10, kWl = 4;
constexpr int64_t kCkesr = 8;
constexpr int64_t kNever = -1000000;
constexpr int kPoolDepth = 32;
constexpr int kWdsSlots = 32;
constexpr int kMaintSlots = 8;

enum RowCmd { ROW_NOP, ROW_ACT, ROW_PRE, ROW_PREA, ROW_REFAB, ROW_REFPB, ROW_MRS, ROW_PDE, ROW_PDX,
              ROW_SRE, ROW_SRX };
enum ColCmd { COL_NOP, COL_RD, COL_RDA, COL_WR, COL_WRA };
enum Kind { HOST_RD, HOST_WR, HOST_RMW, CB_FILL, CB_WB, SCRUB, MIGRATE, MAINT_RD, MAINT_WR, RAW_RD,
            RAW_WR, FORWARD };

const char* kRowName[] = {"NOP", "ACT", "PRE", "PREA", "REFAB", "REFPB", "MRS", "PDE", "PDX", "SRE", "SRX"};
const char* kColName[] = {"NOP", "RD", "RDA", "WR", "WRA"};

bool IsWriteKind(int k) { return k == HOST_WR || k == HOST_RMW || k == CB_WB || k == MAINT_WR || k == RAW_WR; }
bool IsRmwKind(int k) { return k == HOST_RMW || k == SCRUB || k == MIGRATE; }

// Timing checker written from the interface timing table
class TimingChecker {
 public:
  explicit TimingChecker(bool quiet = false) : quiet_(quiet) {
    for (int b = 0; b < 64; b++) bank_[b] = Bank{};
    for (int g = 0; g < 16; g++) last_col_[g] = last_wr_[g] = kNever;
  }

  void Cycle(int64_t t, int row, int row_bank, int col, int col_bank) {
    CloseAutoPrecharged(t);
    if (row != ROW_NOP) CheckAny(t, row == ROW_PDX, row == ROW_SRX, "row");
    if (col != COL_NOP) CheckAny(t, false, false, "column");
    if (row != ROW_NOP && col != COL_NOP) {
      if (row == ROW_PREA || row == ROW_REFAB || row == ROW_PDE || row == ROW_SRE || row == ROW_PDX ||
          row == ROW_SRX || row_bank == col_bank) {
        Fail(t, "row %s and column %s on bank %d in one cycle", kRowName[row], kColName[col], col_bank);
      }
    }
    switch (row) {
      case ROW_ACT: Act(t, row_bank); break;
      case ROW_PRE: Pre(t, row_bank); break;
      case ROW_PREA: Prea(t); break;
      case ROW_REFAB: Refab(t); break;
      case ROW_REFPB: Refpb(t, row_bank); break;
      case ROW_PDE: Need(t, AllClosed(), "PDE with a bank open"); pd_ = true; last_pde_ = t; break;
      case ROW_PDX: Need(t, pd_ && t - last_pde_ >= kXp, "PDX early"); pd_ = false; last_pdx_ = t; break;
      case ROW_SRE:
        Need(t, AllClosed() && t - last_pre_any_ >= kRp, "SRE early or with a bank open");
        sr_ = true; last_sre_ = t; break;
      case ROW_SRX: Need(t, sr_ && t - last_sre_ >= kCkesr, "SRX early"); sr_ = false; last_srx_ = t; break;
      default: break;
    }
    if (col == COL_RD || col == COL_RDA) Read(t, col_bank, col == COL_RDA);
    if (col == COL_WR || col == COL_WRA) Write(t, col_bank, col == COL_WRA);
    if (row != ROW_NOP) commands_++;
    if (col != COL_NOP) commands_++;
  }

  bool AllClosed() const {
    for (const Bank& b : bank_) if (b.open) return false;
    return true;
  }
  bool Open(int b) const { return bank_[b].open; }
  int OpenRow(int b) const { return bank_[b].row; }
  int violations() const { return violations_; }
  int64_t commands() const { return commands_; }

 private:
  struct Bank {
    bool open = false;
    int row = 0;
    bool ap = false;
    int64_t ap_close = 0;
    int64_t act = kNever, pre = kNever, rd = kNever, wr = kNever, refpb = kNever;
  };

  template <typename... A>
  void Fail(int64_t t, const char* fmt, A... a) {
    violations_++;
    if (!quiet_ && violations_ <= 10) {
      std::printf("  timing violation at cycle %lld: ", static_cast<long long>(t));
      std::printf(fmt, a...);
      std::printf("\n");
    }
    if (!quiet_) StopHere();
  }
  void Need(int64_t t, bool ok, const char* what) {
    if (!ok) Fail(t, "%s", what);
  }

  void CloseAutoPrecharged(int64_t t) {
    for (Bank& b : bank_) {
      if (b.ap && b.ap_close <= t) {
        b.ap = false;
        b.open = false;
        b.pre = b.ap_close;
        last_pre_any_ = std::max(last_pre_any_, b.ap_close);
      }
    }
  }

  void CheckAny(int64_t t, bool pdx, bool srx, const char* slot) {
    if (pd_ && !pdx) Fail(t, "%s command in power-down", slot);
    if (sr_ && !srx) Fail(t, "%s command in self-refresh", slot);
    if (t - last_refab_ < kRfcab) Fail(t, "%s command within tRFCab", slot);
    if (t - last_pdx_ < kXp) Fail(t, "%s command within tXP of PDX", slot);
    if (t - last_srx_ < kXs) Fail(t, "%s command within tXS of SRX", slot);
  }

  void Act(int64_t t, int b) {
    Bank& k = bank_[b];
    int sid = b >> 4, group = b >> 2;
    if (k.open) Fail(t, "ACT to open bank %d", b);
    if (t - k.act < kRc) Fail(t, "ACT bank %d within tRC", b);
    if (t - k.pre < kRp) Fail(t, "ACT bank %d within tRP", b);
    if (t - k.refpb < kRfcpb) Fail(t, "ACT bank %d within tRFCpb", b);
    for (int o = 0; o < 64; o++) {
      if (o == b || (o >> 4) != sid) continue;
      int64_t spacing = (o >> 2) == group ? kRrdL : kRrdS;
      if (t - bank_[o].act < spacing) Fail(t, "ACT bank %d within tRRD of bank %d", b, o);
      if (t - bank_[o].refpb < kRrefd) Fail(t, "ACT bank %d within tRREFD of bank %d", b, o);
    }
    std::deque<int64_t>& acts = acts_[sid];
    if (acts.size() >= 4 && t - acts[acts.size() - 4] < kFaw) Fail(t, "fifth ACT in tFAW on SID %d", sid);
    acts.push_back(t);
    if (acts.size() > 4) acts.pop_front();
    k.open = true;
    k.act = t;
  }

  void PreCheck(int64_t t, int b) {
    Bank& k = bank_[b];
    if (k.ap) Fail(t, "PRE to bank %d with auto-precharge pending", b);
    if (t - k.act < kRas) Fail(t, "PRE bank %d within tRAS", b);
    if (t - k.rd < kRtp) Fail(t, "PRE bank %d within tRTP", b);
    if (t - k.wr < kWl + 1 + kWr) Fail(t, "PRE bank %d within write recovery", b);
  }

  void Pre(int64_t t, int b) {
    if (!bank_[b].open) Fail(t, "PRE to closed bank %d", b);
    PreCheck(t, b);
    bank_[b].open = false;
    bank_[b].pre = t;
    last_pre_any_ = t;
  }

  void Prea(int64_t t) {
    for (int b = 0; b < 64; b++) {
      if (bank_[b].open) PreCheck(t, b);
      bank_[b].open = false;
      bank_[b].pre = t;
    }
    last_pre_any_ = t;
  }

  void Refab(int64_t t) {
    Need(t, AllClosed(), "REFAB with a bank open");
    if (t - last_pre_any_ < kRp) Fail(t, "REFAB within tRP of a precharge");
    last_refab_ = t;
  }

  void Refpb(int64_t t, int b) {
    Bank& k = bank_[b];
    if (k.open) Fail(t, "REFPB to open bank %d", b);
    if (t - k.pre < kRp) Fail(t, "REFPB bank %d within tRP", b);
    if (t - k.refpb < kRfcpb) Fail(t, "REFPB bank %d within tRFCpb", b);
    for (int o = 0; o < 64; o++) {
      if (o != b && (o >> 4) == (b >> 4) && t - bank_[o].refpb < kRrefd) {
        Fail(t, "REFPB bank %d within tRREFD of bank %d", b, o);
      }
    }
    k.refpb = t;
  }

  void ColumnCheck(int64_t t, int b, bool write) {
    Bank& k = bank_[b];
    int group = b >> 2;
    if (!k.open) Fail(t, "%s to closed bank %d", write ? "WR" : "RD", b);
    if (k.ap) Fail(t, "column to bank %d with auto-precharge pending", b);
    if (t - k.act < kRcd) Fail(t, "column to bank %d within tRCD", b);
    for (int g = 0; g < 16; g++) {
      int64_t ccd = g == group ? kCcdL : kCcdS;
      if (t - last_col_[g] < ccd) Fail(t, "column to bank %d within tCCD of group %d", b, g);
      if (!write) {
        int64_t wtr = kWl + 1 + (g == group ? kWtrL : kWtrS);
        if (t - last_wr_[g] < wtr) Fail(t, "RD to bank %d within tWTR of group %d", b, g);
      }
    }
    if (write && t - last_rd_any_ < kRtw) Fail(t, "WR to bank %d within tRTW", b);
  }

  void Read(int64_t t, int b, bool ap) {
    ColumnCheck(t, b, false);
    Bank& k = bank_[b];
    k.rd = t;
    last_col_[b >> 2] = t;
    last_rd_any_ = t;
    if (ap) {
      k.ap = true;
      k.ap_close = std::max({t + kRtp, k.act + kRas, k.wr + kWl + 1 + kWr});
    }
  }

  void Write(int64_t t, int b, bool ap) {
    ColumnCheck(t, b, true);
    Bank& k = bank_[b];
    k.wr = t;
    last_col_[b >> 2] = t;
    last_wr_[b >> 2] = t;
    if (ap) {
      k.ap = true;
      k.ap_close = std::max({t + kWl + 1 + kWr, k.act + kRas, k.rd + kRtp});
    }
  }

  Bank bank_[64];
  std::deque<int64_t> acts_[4];
  int64_t last_col_[16], last_wr_[16];
  int64_t last_rd_any_ = kNever, last_refab_ = kNever, last_pre_any_ = kNever;
  int64_t last_pde_ = kNever, last_pdx_ = kNever, last_sre_ = kNever, last_srx_ = kNever;
  bool pd_ = false, sr_ = false;
  bool quiet_;
  int violations_ = 0;
  int64_t commands_ = 0;
};

enum class AddrMode { kRandom, kStream, kHot, kOneBank };

struct Scenario {
  std::string name;
  uint32_t seed;
  int64_t cycles;
  double host_rate;
  double p_write;
  double p_rmw;
  AddrMode mode;
  double cb_rate;
  double maint_rate;
  double ue_rate;
  double ce_rate;
  bool refresh;
  bool power;
  bool hold;
  int age_cap;
  int directed;
  int pool_delay;
  int64_t reset_at;
};

struct Request {
  int kind = HOST_RD;
  uint32_t line = 0;
  int id = 0;
  int buf = 0;
  int64_t prev = 0;
  int64_t version = 0;
  int64_t data_at = -1;
  bool accepted = false;
  bool done = false;
  bool expect_poison = false;
  int reads = 0;
  int64_t t_valid = 0;
};

uint32_t Line(int row, int bank, int col) { return (uint32_t(row) << 10) | (uint32_t(bank) << 4) | uint32_t(col); }

// Trivial model of the datapath around the scheduler
class Bench {
 public:
  explicit Bench(const Scenario& s) : s_(s), rng_(s.seed) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->fatalOnError(StopOnFail());
    ctx_->errorLimit(StopOnFail() ? 1 : 1000000);
    ctx_->assertOn(false);
    ctx_->randReset(2);
    ctx_->randSeed(static_cast<int>(s.seed));
    top_ = std::make_unique<Vsched_smoke_tb>(ctx_.get());
    for (int i = 0; i < kWdsSlots; i++) wds_free_.push_back(i);
    for (int i = 0; i < kMaintSlots; i++) merge_free_.push_back(32 + i);
    for (int i = 0; i < 6 * 64; i++) host_ids_.push_back(i);
    for (int i = 0; i < 64; i++) cb_ids_.push_back(6 * 64 + i);
    for (int i = 0; i < 64; i++) maint_ids_.push_back(7 * 64 + i);
    reqs_.resize(512);
  }

  bool Run() {
    Reset();
    int64_t end_traffic = s_.cycles;
    int64_t limit = s_.cycles + 20000;
    int64_t last_print = 0;
    while (now_ < limit) {
      bool traffic = now_ < end_traffic;
      if (s_.reset_at != 0 && now_ == s_.reset_at) ResetInTraffic();
      Step(traffic);
      if (!traffic && Outstanding() == 0 && top_->empty_o && pool_out_ == 0 && rd_pipe_.empty()) break;
      if (now_ - last_print >= 20000) {
        std::printf("  %s: cycle %lld, %lld accepted, %lld completed\n", s_.name.c_str(),
                    static_cast<long long>(now_), static_cast<long long>(accepted_),
                    static_cast<long long>(completed_));
        last_print = now_;
      }
    }
    return Report();
  }

 private:
  uint32_t Rand(uint32_t n) { return std::uniform_int_distribution<uint32_t>(0, n - 1)(rng_); }
  bool Chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  template <typename... A>
  void Error(const char* fmt, A... a) {
    errors_++;
    if (errors_ <= 10) {
      std::printf("  error at cycle %lld: ", static_cast<long long>(now_));
      std::printf(fmt, a...);
      std::printf("\n");
    }
    StopHere();
  }

  void Reset() {
    top_->rst_ni = 0;
    ctx_->assertOn(true);
    Drive();
    for (int i = 0; i < 4; i++) Tick();
    top_->rst_ni = 1;
    Tick();
  }

  // Reset in mid-traffic: every queued request is lost, the stack keeps what was written, and a
  // new request is presented in the first cycle after the reset ends
  void ResetInTraffic() {
    std::printf("  %s: reset at cycle %lld with %lld requests outstanding\n", s_.name.c_str(),
                static_cast<long long>(now_), static_cast<long long>(Outstanding()));
    top_->rst_ni = 0;
    for (int i = 0; i < 3; i++) Tick();
    top_->rst_ni = 1;
    for (Request& r : reqs_) {
      if (r.accepted && !r.done) lost_++;
      r = Request{};
    }
    wds_free_.clear();
    merge_free_.clear();
    host_ids_.clear();
    cb_ids_.clear();
    maint_ids_.clear();
    for (int i = 0; i < kWdsSlots; i++) wds_free_.push_back(i);
    for (int i = 0; i < kMaintSlots; i++) merge_free_.push_back(32 + i);
    for (int i = 0; i < 6 * 64; i++) host_ids_.push_back(i);
    for (int i = 0; i < 64; i++) cb_ids_.push_back(6 * 64 + i);
    for (int i = 0; i < 64; i++) maint_ids_.push_back(7 * 64 + i);
    data_pulses_.clear();
    data_at_.clear();
    wds_owner_.clear();
    rmw_ready_.clear();
    last_write_ = dram_;
    rd_pipe_.clear();
    pool_frees_.clear();
    pool_out_ = 0;
    host_pending_ = cb_pending_ = maint_pending_ = -1;
    accepted_ = completed_ = host_completed_ = host_freed_ = 0;
    checker_ = TimingChecker();
    ref_state_ = 0;
    pd_ = false;
    hold_left_ = 0;
    first_after_reset_ = true;
  }

  void Tick() {
    top_->clk_i = 0;
    top_->eval();
    top_->clk_i = 1;
    top_->eval();
  }

  uint32_t NextAddress() {
    switch (s_.mode) {
      case AddrMode::kStream: {
        uint32_t n = stream_++;
        int group = n & 15, col = (n >> 4) & 15, ba = (n >> 8) & 3, row = (n >> 10) & 1023;
        return Line(row, (group << 2) | ba, col);
      }
      case AddrMode::kHot: return Line(Rand(2), Rand(4) * 5, Rand(2));
      case AddrMode::kOneBank: return Line(Rand(3), 9, Rand(16));
      default: return Line(Rand(1024), Rand(64), Rand(16));
    }
  }

  uint64_t Pack(const Request& r) {
    int port = r.id >> 6, tag = r.id & 63;
    return uint64_t(r.kind) | (uint64_t(r.line) << 4) | (uint64_t(port) << 28) | (uint64_t(tag) << 31) |
           (uint64_t(r.buf) << 37) | (uint64_t(r.id & 7) << 43) | (uint64_t((r.id + 1) & 7) << 46);
  }

  // Directed requests: one idle read, or a clean scrub that leaves its row open and then an idle
  // read of another row in that bank
  void GenerateDirected() {
    if (now_ == 20 && s_.directed == 2) {
      Request r;
      r.kind = SCRUB;
      r.line = Line(5, 9, 0);
      r.buf = merge_free_.front();
      merge_free_.pop_front();
      r.id = maint_ids_.front();
      maint_ids_.pop_front();
      reqs_[r.id] = r;
      maint_pending_ = r.id;
    }
    if (now_ == (s_.directed == 2 ? 300 : 20)) {
      Request r;
      r.kind = HOST_RD;
      r.line = s_.directed == 2 ? Line(6, 9, 0) : Line(3, 12, 0);
      r.id = host_ids_.front();
      host_ids_.pop_front();
      r.t_valid = now_;
      reqs_[r.id] = r;
      host_pending_ = r.id;
      probe_line_ = r.line;
      probe_valid_ = now_;
    }
  }

  // Make new requests for the three sources
  void Generate() {
    if (s_.directed != 0) {
      GenerateDirected();
      return;
    }
    bool force = first_after_reset_;
    first_after_reset_ = false;
    if (host_pending_ < 0 && !host_ids_.empty() && (force || Chance(s_.host_rate))) {
      Request r;
      double p = std::uniform_real_distribution<double>(0.0, 1.0)(rng_);
      r.kind = HOST_RD;
      if (p < s_.p_write) r.kind = HOST_WR;
      else if (p < s_.p_write + s_.p_rmw) r.kind = HOST_RMW;
      if (r.kind != HOST_RD && wds_free_.empty()) r.kind = HOST_RD;
      r.line = NextAddress();
      if (r.kind != HOST_RD) {
        r.buf = wds_free_.front();
        wds_free_.pop_front();
        data_pulses_.push_back({now_ + Rand(10), r.buf});
      }
      r.id = host_ids_.front();
      host_ids_.pop_front();
      r.t_valid = now_;
      reqs_[r.id] = r;
      host_pending_ = r.id;
    }
    if (cb_pending_ < 0 && !cb_ids_.empty() && Chance(s_.cb_rate)) {
      Request r;
      r.kind = Chance(0.5) ? CB_FILL : CB_WB;
      r.line = Line(1020 + Rand(4), Rand(64), Rand(4));
      r.id = cb_ids_.front();
      cb_ids_.pop_front();
      reqs_[r.id] = r;
      cb_pending_ = r.id;
    }
    if (maint_pending_ < 0 && !maint_ids_.empty() && !merge_free_.empty() && Chance(s_.maint_rate)) {
      static const int kMaintKinds[] = {SCRUB, SCRUB, MIGRATE, MAINT_RD, MAINT_WR, RAW_RD, RAW_WR};
      Request r;
      r.kind = kMaintKinds[Rand(7)];
      r.line = NextAddress();
      r.buf = merge_free_.front();
      merge_free_.pop_front();
      r.id = maint_ids_.front();
      maint_ids_.pop_front();
      reqs_[r.id] = r;
      maint_pending_ = r.id;
    }
  }

  // Number the write versions of each line in queue order
  void Accept(int id) {
    Request& r = reqs_[id];
    r.accepted = true;
    r.prev = last_write_[r.line];
    if (IsWriteKind(r.kind)) {
      r.version = ++versions_;
      last_write_[r.line] = r.version;
    } else {
      r.version = r.prev;
    }
    if (r.kind == HOST_WR) wds_owner_[r.buf] = id;
    accepted_++;
  }

  void Complete(int id) {
    Request& r = reqs_[id];
    if (r.done) Error("request %d completed twice", id);
    r.done = true;
    completed_++;
    if (r.kind == HOST_RD || r.kind == HOST_WR || r.kind == HOST_RMW) host_completed_++;
    if (r.kind == HOST_WR || r.kind == HOST_RMW) {
      wds_free_.push_back(r.buf);
      if (wds_owner_[r.buf] == id) wds_owner_.erase(r.buf);
    }
    if (r.kind >= SCRUB && r.kind <= RAW_WR) merge_free_.push_back(r.buf);
    int port = id >> 6;
    if (port < 6) host_ids_.push_back(id);
    else if (port == 6) cb_ids_.push_back(id);
    else maint_ids_.push_back(id);
  }

  int64_t Outstanding() const { return accepted_ - completed_; }

  // Refresh, power-down and hold stimulus from the status. The scheduler answers a request one cycle
  // later, so take the answer for the last request before choosing the next one.
  void DriveAux() {
    if (top_->rst_ni && top_->aux_ready_o) {
      if (!aux_sent_) Error("aux_ready_o without a request in the cycle before");
      AuxAccepted(aux_sent_cmd_);
    }
    top_->aux_valid_i = 0;
    top_->aux_cmd_i = 0;
    top_->aux_bank_i = 0;
    uint8_t flags = top_->tim_flags_o;
    bool prea_ok = flags & 1, refab_ok = flags & 2, pde_ok = flags & 4, pdx_ok = flags & 8;
    if (s_.refresh) {
      if (ref_state_ == 0 && now_ >= next_ref_) {
        ref_all_ = Chance(0.2);
        ref_bank_ = Rand(64);
        ref_state_ = 1;
        ref_start_ = now_;
      }
      if (ref_state_ == 1) {
        if (ref_all_) {
          if (top_->tim_open_o == 0) {
            if (refab_ok) { top_->aux_valid_i = 1; top_->aux_cmd_i = ROW_REFAB; }
          } else if (prea_ok) {
            top_->aux_valid_i = 1;
            top_->aux_cmd_i = ROW_PREA;
          }
        } else {
          bool open = (top_->tim_open_o >> ref_bank_) & 1;
          bool pre_ok = (top_->tim_pre_ok_o >> ref_bank_) & 1;
          bool refpb_ok = (top_->tim_refpb_ok_o >> ref_bank_) & 1;
          top_->aux_bank_i = ref_bank_;
          if (open && pre_ok) { top_->aux_valid_i = 1; top_->aux_cmd_i = ROW_PRE; }
          if (!open && refpb_ok) { top_->aux_valid_i = 1; top_->aux_cmd_i = ROW_REFPB; }
        }
      }
    }
    if (s_.power && !top_->aux_valid_i) {
      if (!pd_ && idle_run_ > 40 && pde_ok && ref_state_ == 0) {
        top_->aux_valid_i = 1;
        top_->aux_cmd_i = ROW_PDE;
      } else if (pd_ && now_ - pd_since_ > 30 && pdx_ok) {
        top_->aux_valid_i = 1;
        top_->aux_cmd_i = ROW_PDX;
      }
    }
    uint64_t block = 0;
    if (ref_state_ == 1) block = ref_all_ ? ~uint64_t(0) : (uint64_t(1) << ref_bank_);
    top_->block_bank_i = block;
    aux_sent_ = top_->aux_valid_i;
    aux_sent_cmd_ = top_->aux_cmd_i;
  }

  void AuxAccepted(int cmd) {
    if (cmd == ROW_REFAB || cmd == ROW_REFPB) {
      ref_state_ = 0;
      next_ref_ = now_ + 200 + Rand(200);
      refreshes_++;
    }
    if (cmd == ROW_PDE) { pd_ = true; pd_since_ = now_; power_downs_++; }
    if (cmd == ROW_PDX) { pd_ = false; idle_run_ = 0; }
  }

  void Drive() {
    top_->age_cap_i = s_.age_cap;
    top_->maint_age_cap_i = 32;
    top_->wr_high_i = 24;
    top_->wr_low_i = 8;
    top_->host_valid_i = host_pending_ >= 0;
    top_->host_req_i = host_pending_ >= 0 ? Pack(reqs_[host_pending_]) : 0;
    top_->cb_valid_i = cb_pending_ >= 0;
    top_->cb_req_i = cb_pending_ >= 0 ? Pack(reqs_[cb_pending_]) : 0;
    top_->maint_valid_i = maint_pending_ >= 0;
    top_->maint_req_i = maint_pending_ >= 0 ? Pack(reqs_[maint_pending_]) : 0;

    top_->buf_ready_valid_i = 0;
    std::sort(data_pulses_.begin(), data_pulses_.end());
    if (!data_pulses_.empty() && data_pulses_.front().first <= now_) {
      top_->buf_ready_valid_i = 1;
      top_->buf_ready_idx_i = data_pulses_.front().second;
      data_at_[data_pulses_.front().second] = now_;
      data_pulses_.erase(data_pulses_.begin());
    }

    top_->rd_done_valid_i = 0;
    rd_done_now_ = false;
    if (!rd_pipe_.empty() && rd_pipe_.front().at <= now_) {
      PipeRead p = rd_pipe_.front();
      rd_pipe_.pop_front();
      Request& r = reqs_[p.id];
      bool first = r.reads == 1;
      bool ue = Chance(s_.ue_rate);
      bool ce = !ue && Chance(s_.ce_rate);
      top_->rd_done_valid_i = 1;
      top_->rd_done_entry_i = p.entry;
      top_->rd_done_ue_i = ue;
      top_->rd_done_ce_i = ce;
      rd_done_now_ = true;
      ReadDone(p.id, ue, ce, first);
    }

    top_->pool_free_i = 0;
    if (!pool_frees_.empty() && pool_frees_.front() <= now_) {
      pool_frees_.pop_front();
      top_->pool_free_i = 1;
      pool_out_--;
    }

    top_->dump_i = 0;
    top_->hold_i = 0;
    if (s_.hold) {
      if (hold_left_ == 0 && Chance(0.002)) hold_left_ = 1 + Rand(40);
      if (hold_left_ > 0) { top_->hold_i = 1; hold_left_--; hold_cycles_++; }
    }
    DriveAux();
  }

  // Outcome of one decoded read, as the datapath reports it
  void ReadDone(int id, bool ue, bool ce, bool first) {
    Request& r = reqs_[id];
    if (r.kind == HOST_RD) {
      if (ue && first) {
        pool_out_--;
      } else {
        pool_frees_.push_back(now_ + 1 + Rand(s_.pool_delay));
        Complete(id);
      }
    } else if (r.kind == CB_FILL) {
      if (!(ue && first)) Complete(id);
    } else if (IsRmwKind(r.kind)) {
      if (ue && first) return;
      if (r.kind == SCRUB && (ue || !ce)) {
        Complete(id);
        return;
      }
      r.expect_poison = ue;
      r.data_at = std::max<int64_t>(r.data_at, 0);
      rmw_ready_[id] = true;
    } else {
      Complete(id);
    }
  }

  void Observe() {
    int64_t t = now_;
    int row = top_->row_cmd_o, col = top_->col_cmd_o;
    checker_.Cycle(t, row, top_->row_bank_o, col, top_->col_bank_o);
    acts_ += row == ROW_ACT;
    auto_pre_ += col == COL_RDA || col == COL_WRA;
    if (row != ROW_NOP || col != COL_NOP) {
      char text[96];
      std::snprintf(text, sizeof(text), "%lld %s %d/%d %s %d", static_cast<long long>(t), kRowName[row],
                    int(top_->row_bank_o), int(top_->row_row_o), kColName[col], int(top_->col_bank_o));
      recent_.push_back(text);
      if (recent_.size() > 24) recent_.pop_front();
    }
    if (probe_valid_ >= 0) {
      int bank = (probe_line_ >> 4) & 63;
      if (row == ROW_PRE && int(top_->row_bank_o) == bank && probe_pre_ < 0) probe_pre_ = t - probe_valid_;
      if (row == ROW_ACT && int(top_->row_bank_o) == bank && probe_act_ < 0) probe_act_ = t - probe_valid_;
      if ((col == COL_RD || col == COL_RDA) && int(top_->col_bank_o) == bank && probe_rd_ < 0) {
        probe_rd_ = t - probe_valid_;
      }
    }

    uint64_t info = top_->col_info_o;
    int kind = info & 15, entry = (info >> 4) & 63, port = (info >> 10) & 7, tag = (info >> 13) & 63;
    int buf = (info >> 19) & 63;
    bool retry = (info >> 28) & 1, poison = (info >> 29) & 1;
    uint32_t addr = (info >> 30) & 0xffffff;
    int id = port * 64 + tag;
    if (col != COL_NOP) {
      Request& r = reqs_[id];
      if (!r.accepted || r.done) Error("column %s for request %d that is not outstanding", kColName[col], id);
      if (addr != r.line || top_->col_bank_o != int((r.line >> 4) & 63) || top_->col_col_o != int(r.line & 15)) {
        Error("column for request %d carries the wrong address", id);
      }
      if (col == COL_RD || col == COL_RDA) {
        if (IsWriteKind(r.kind) && r.kind != HOST_RMW) Error("read issued for write request %d", id);
        r.reads++;
        if (retry != (r.reads > 1)) Error("retry flag %d on read %d of request %d", retry, r.reads, id);
        if (dram_[r.line] != r.prev) {
          Error("read of request %d sees version %lld, expected %lld", id,
                static_cast<long long>(dram_[r.line]), static_cast<long long>(r.prev));
        }
        rd_pipe_.push_back({t + kRl + 6, entry, id});
        if (r.kind == HOST_RD) pool_out_++;
        reads_++;
      } else {
        if (!IsWriteKind(r.kind) && !IsRmwKind(r.kind)) Error("write issued for read request %d", id);
        if (IsRmwKind(r.kind) && !rmw_ready_[id]) Error("write of request %d before its read returned", id);
        if ((r.kind == HOST_WR || r.kind == HOST_RMW) && (data_at_.count(r.buf) == 0 || data_at_[r.buf] < r.t_valid ||
                                                          data_at_[r.buf] >= t)) {
          Error("write of request %d before its data", id);
        }
        if (poison != r.expect_poison) Error("poison %d on write of request %d", poison, id);
        if (dram_[r.line] != r.prev) {
          Error("write of request %d lands on version %lld, expected %lld", id,
                static_cast<long long>(dram_[r.line]), static_cast<long long>(r.prev));
        }
        dram_[r.line] = r.version;
        rmw_ready_.erase(id);
        writes_++;
        Complete(id);
      }
      col_used_++;
    } else if (kind == FORWARD) {
      Request& r = reqs_[id];
      if (!r.accepted || r.done || r.kind != HOST_RD) Error("forward for request %d", id);
      auto owner = wds_owner_.find(buf);
      if (owner == wds_owner_.end()) {
        Error("forward of request %d from free slot %d", id, buf);
      } else {
        Request& w = reqs_[owner->second];
        if (w.version != r.prev) Error("forward of request %d returns version %lld, expected %lld", id,
                                       static_cast<long long>(w.version), static_cast<long long>(r.prev));
        if (data_at_.count(buf) == 0 || data_at_[buf] < w.t_valid || data_at_[buf] >= t) {
          Error("forward of request %d before the write data", id);
        }
      }
      pool_out_++;
      pool_frees_.push_back(t + 1 + Rand(s_.pool_delay));
      forwards_++;
      Complete(id);
    }
    if (pool_out_ > kPoolDepth) Error("%d return-pool slots in use", pool_out_);
    if (pool_out_ < 0) Error("return-pool count below zero");
    host_freed_ += top_->host_free_o;
    if (top_->empty_o) idle_run_++;
    else idle_run_ = 0;
  }

  void Step(bool traffic) {
    if (traffic) Generate();
    Drive();
    top_->clk_i = 0;
    top_->eval();
    Observe();

    // Sample the handshakes at the edge
    bool host_fire = top_->host_valid_i && top_->host_ready_o;
    bool cb_fire = top_->cb_valid_i && top_->cb_ready_o;
    bool maint_fire = top_->maint_valid_i && top_->maint_ready_o;
    if (host_fire) { Accept(host_pending_); host_pending_ = -1; }
    if (cb_fire) { Accept(cb_pending_); cb_pending_ = -1; }
    if (maint_fire) { Accept(maint_pending_); maint_pending_ = -1; }
    top_->clk_i = 1;
    top_->eval();
    now_++;
  }

  bool Report() {
    int assertion_errors = ctx_->errorCount();
    int64_t pending = 0;
    for (const Request& r : reqs_) pending += r.accepted && !r.done;
    if (pending != 0 || !top_->empty_o) {
      Error("%lld requests never completed", static_cast<long long>(pending));
      for (const std::string& line : recent_) std::printf("    %s\n", line.c_str());
      top_->dump_i = 1;
      Tick();
      top_->dump_i = 0;
      std::printf("    pool %d, mode flags %x\n", pool_out_, unsigned(top_->tim_flags_o));
      int shown = 0;
      for (size_t i = 0; i < reqs_.size() && shown < 8; i++) {
        const Request& r = reqs_[i];
        if (!r.accepted || r.done) continue;
        shown++;
        std::printf("    request %zu: kind %d line %06x reads %d prev %lld dram %lld\n", i, r.kind, r.line, r.reads,
                    static_cast<long long>(r.prev), static_cast<long long>(dram_[r.line]));
      }
    }
    if (host_freed_ != host_completed_) {
      Error("host_free_o counted %lld, %lld host entries completed", static_cast<long long>(host_freed_),
            static_cast<long long>(host_completed_));
    }
    // Expect one cycle to the first row command and each later step in the first cycle its spacing allows
    if (s_.directed != 0) {
      int64_t first = s_.directed == 2 ? probe_pre_ : probe_act_;
      bool ok = first >= 0 && first <= 1 && probe_rd_ == probe_act_ + kRcd;
      if (s_.directed == 2) ok = ok && probe_act_ == probe_pre_ + kRp;
      std::printf("  %s: idle read PRE at %lld, ACT at %lld, RD at %lld cycles after valid\n", s_.name.c_str(),
                  static_cast<long long>(probe_pre_), static_cast<long long>(probe_act_),
                  static_cast<long long>(probe_rd_));
      if (!ok) Error("idle read latency outside its budget");
    }
    double slots = now_ > 0 ? 100.0 * double(col_used_) / double(now_) : 0.0;
    std::printf("  %s: %lld cycles, %lld commands, %lld accepted, %lld completed, %lld reads, %lld writes, "
                "%lld forwards, %d refreshes, column slots used %.1f%%\n",
                s_.name.c_str(), static_cast<long long>(now_), static_cast<long long>(checker_.commands()),
                static_cast<long long>(accepted_), static_cast<long long>(completed_), static_cast<long long>(reads_),
                static_cast<long long>(writes_), static_cast<long long>(forwards_), refreshes_, slots);
    std::printf("  %s: %lld ACT, %lld columns with auto-precharge\n", s_.name.c_str(), static_cast<long long>(acts_),
                static_cast<long long>(auto_pre_));
    if (s_.reset_at != 0) {
      std::printf("  %s: %lld requests lost to the reset, %lld accepted after it\n", s_.name.c_str(),
                  static_cast<long long>(lost_), static_cast<long long>(accepted_));
    }
    if (s_.power || s_.hold) {
      std::printf("  %s: %d power-downs, %lld cycles of hold\n", s_.name.c_str(), power_downs_,
                  static_cast<long long>(hold_cycles_));
    }
    if (s_.directed != 0) {
      std::printf("  %s: from host_valid_i: PRE %lld, ACT %lld, RD %lld cycles (-1: none)\n", s_.name.c_str(),
                  static_cast<long long>(probe_pre_), static_cast<long long>(probe_act_),
                  static_cast<long long>(probe_rd_));
    }
    std::printf("  %s: %d timing violations, %d assertion errors, %d check errors\n", s_.name.c_str(),
                checker_.violations(), assertion_errors, errors_);
    return checker_.violations() == 0 && assertion_errors == 0 && errors_ == 0;
  }

  struct PipeRead {
    int64_t at;
    int entry;
    int id;
  };

  Scenario s_;
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vsched_smoke_tb> top_;
  TimingChecker checker_;
  std::vector<Request> reqs_;
  std::deque<int> wds_free_, merge_free_, host_ids_, cb_ids_, maint_ids_;
  std::vector<std::pair<int64_t, int>> data_pulses_;
  std::map<int, int64_t> data_at_;
  std::map<int, int> wds_owner_;
  std::map<int, bool> rmw_ready_;
  std::map<uint32_t, int64_t> last_write_, dram_;
  std::deque<PipeRead> rd_pipe_;
  std::deque<int64_t> pool_frees_;
  std::deque<std::string> recent_;
  int host_pending_ = -1, cb_pending_ = -1, maint_pending_ = -1;
  int64_t now_ = 0, versions_ = 0, accepted_ = 0, completed_ = 0, host_completed_ = 0, host_freed_ = 0;
  int64_t reads_ = 0, writes_ = 0, forwards_ = 0, col_used_ = 0, acts_ = 0, auto_pre_ = 0;
  int pool_out_ = 0, errors_ = 0, refreshes_ = 0;
  uint32_t stream_ = 0;
  uint32_t probe_line_ = 0;
  int64_t probe_valid_ = -1, probe_pre_ = -1, probe_act_ = -1, probe_rd_ = -1;
  bool rd_done_now_ = false;
  int ref_state_ = 0, ref_bank_ = 0;
  bool aux_sent_ = false;
  int aux_sent_cmd_ = 0;
  bool ref_all_ = false;
  int64_t next_ref_ = 300, ref_start_ = 0;
  bool pd_ = false;
  int64_t pd_since_ = 0, idle_run_ = 0;
  int hold_left_ = 0;
  int power_downs_ = 0;
  int64_t lost_ = 0;
  bool first_after_reset_ = false;
  int64_t hold_cycles_ = 0;
};

// Feed the checker known sequences: it must pass the legal one and flag each illegal one
bool CheckerSelfTest() {
  struct Cmd {
    int64_t t;
    int row, row_bank, col, col_bank;
  };
  struct Case {
    const char* name;
    std::vector<Cmd> cmds;
    bool legal;
  };
  const std::vector<Case> cases = {
      {"ACT, RD after tRCD, RDA closes, ACT after tRP", {{0, ROW_ACT, 0, COL_NOP, 0}, {7, ROW_NOP, 0, COL_RDA, 0},
                                                         {23, ROW_ACT, 0, COL_NOP, 0}}, true},
      {"RD within tRCD", {{0, ROW_ACT, 1, COL_NOP, 0}, {3, ROW_NOP, 0, COL_RD, 1}}, false},
      {"PRE within tRAS", {{0, ROW_ACT, 1, COL_NOP, 0}, {10, ROW_PRE, 1, COL_NOP, 0}}, false},
      {"fifth ACT in tFAW", {{0, ROW_ACT, 16, COL_NOP, 0}, {1, ROW_ACT, 20, COL_NOP, 0}, {2, ROW_ACT, 24, COL_NOP, 0},
                             {3, ROW_ACT, 28, COL_NOP, 0}, {4, ROW_ACT, 17, COL_NOP, 0}}, false},
      {"RD within tWTR", {{0, ROW_ACT, 0, COL_NOP, 0}, {1, ROW_ACT, 4, COL_NOP, 0}, {10, ROW_NOP, 0, COL_WR, 0},
                          {12, ROW_NOP, 0, COL_RD, 4}}, false},
      {"column to a bank closing by auto-precharge", {{0, ROW_ACT, 2, COL_NOP, 0}, {20, ROW_NOP, 0, COL_RDA, 2},
                                                      {22, ROW_NOP, 0, COL_RD, 2}}, false},
      {"ACT within tRFCab", {{0, ROW_REFAB, 0, COL_NOP, 0}, {100, ROW_ACT, 3, COL_NOP, 0}}, false},
  };
  bool ok = true;
  for (const Case& c : cases) {
    TimingChecker checker(true);
    for (const Cmd& cmd : c.cmds) checker.Cycle(cmd.t + 1000, cmd.row, cmd.row_bank, cmd.col, cmd.col_bank);
    bool flagged = checker.violations() != 0;
    bool good = flagged != c.legal;
    std::printf("  checker: %s: %s\n", c.name, good ? "as expected" : "WRONG");
    ok = ok && good;
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const std::vector<Scenario> scenarios = {
      // name, seed, cycles, host, write, rmw, mode, cb, maint, ue, ce, refresh, power, hold, age cap, directed,
      // pool delay, reset cycle
      {"idle_conflict", 10, 400, 0.0, 0.0, 0.0, AddrMode::kRandom, 0.0, 0.0, 0.0, 0.0, false, false, false, 256, 2, 30, 0},
      {"idle_read", 11, 200, 1.0, 0.0, 0.0, AddrMode::kRandom, 0.0, 0.0, 0.0, 0.0, false, false, false, 256, 1, 30, 0},
      {"random_reads", 12, 20000, 1.0, 0.0, 0.0, AddrMode::kRandom, 0.0, 0.0, 0.0, 0.0, true, false, false, 256, 0, 30, 0},
      {"stream_reads", 13, 20000, 1.0, 0.0, 0.0, AddrMode::kStream, 0.0, 0.0, 0.0, 0.0, true, false, false, 256, 0, 30, 0},
      {"stream_fast_pool", 18, 20000, 1.0, 0.0, 0.0, AddrMode::kStream, 0.0, 0.0, 0.0, 0.0, true, false, false, 256, 0, 1, 0},
      {"random_fast_pool", 19, 20000, 1.0, 0.0, 0.0, AddrMode::kRandom, 0.0, 0.0, 0.0, 0.0, true, false, false, 256, 0, 1, 0},
      {"random_mix", 14, 30000, 0.9, 0.3, 0.1, AddrMode::kRandom, 0.02, 0.02, 0.03, 0.05, true, false, false, 256, 0, 30, 0},
      {"hot_lines", 15, 20000, 0.8, 0.3, 0.15, AddrMode::kHot, 0.01, 0.03, 0.05, 0.1, true, false, false, 128, 0, 30, 0},
      {"one_bank", 16, 20000, 0.8, 0.3, 0.2, AddrMode::kOneBank, 0.0, 0.02, 0.02, 0.05, true, false, false, 64, 0, 30, 0},
      {"reset_mid", 20, 20000, 0.9, 0.3, 0.1, AddrMode::kRandom, 0.02, 0.02, 0.03, 0.05, true, false, false, 256, 0, 30, 9000},
      {"hold_power", 17, 30000, 0.05, 0.3, 0.1, AddrMode::kRandom, 0.01, 0.01, 0.02, 0.05, true, true, true, 256, 0, 30, 0},
  };
  int passed = 0, failed = 0;
  if (argc <= 1) {
    std::printf("sched_smoke: timing checker self-test\n");
    bool ok = CheckerSelfTest();
    std::printf("sched_smoke: timing checker self-test %s\n", ok ? "passed" : "FAILED");
    if (!ok) StopHere();
    (ok ? passed : failed)++;
  }
  for (const Scenario& s : scenarios) {
    if (argc > 1 && s.name != argv[argc - 1]) continue;
    std::printf("sched_smoke: %s (seed %u)\n", s.name.c_str(), s.seed);
    Bench bench(s);
    bool ok = bench.Run();
    lk::write_coverage("sched-smoke");
    std::printf("sched_smoke: %s %s\n", s.name.c_str(), ok ? "passed" : "FAILED");
    if (!ok) StopHere();
    (ok ? passed : failed)++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
