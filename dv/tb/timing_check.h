// PHY command checker
#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <string>

#include "common.h"

namespace tb {

enum RowCmd { kRowNop, kAct, kPre, kPrea, kRefab, kRefpb, kMrs, kPde, kPdx, kSre, kSrx };
enum ColCmd { kColNop, kRd, kRda, kWr, kWra };

constexpr int kBanks = 64;
constexpr int kGroups = 16;
constexpr int kSids = 4;
constexpr int kMrdCycles = 8;
constexpr int kCkesrCycles = 8;
constexpr int kPhyUpdMax = 1024;
constexpr int kPhyUpdAckLimit = 2048;
constexpr double kDebtLimit = 9.0;

struct TimingParams {
  int rcd = 7, rp = 7, ras = 16, rc = 23, rrd_s = 1, rrd_l = 2, faw = 8, ccd_s = 1, ccd_l = 2;
  int wtr_s = 2, wtr_l = 4, rtw = 3, wr = 8, rtp = 3, refi = 1872, rfcab = 168, rfcpb = 96;
  int rrefd = 4, xp = 4, xs = 173, rl = 10, wl = 4;

  // Looser of two sets, used while a change may or may not be in force
  static TimingParams looser(const TimingParams& a, const TimingParams& b);
};

struct Cmd {
  int64_t cycle = kNever;
  bool column = false;
  int code = 0;
  int bank = 0;
  int addr = 0;

  bool valid() const { return cycle != kNever; }
  std::string text() const;
};

// One cycle of a PC's PHY interface as seen by the checker
struct PhyCycle {
  Cmd row;
  Cmd col;
  bool init_req = false;
  bool init_done = false;
  bool upd_req = false;
  bool upd_ack = false;
  int temp = 0;
  bool reads_in_flight = false;
};

class TimingChecker {
 public:
  explicit TimingChecker(int pc);

  void set_params(const TimingParams& params);
  // The new set is in force from some point before deadline; until then the looser of both is checked
  void change_params(const TimingParams& params, int64_t deadline);
  const TimingParams& params() const { return params_; }

  // Restart at reset release: bank state, init sequence and refresh debt
  void restart(int64_t cycle);
  void check_reset_cycle(int64_t cycle, const PhyCycle& in);
  void step(int64_t cycle, const PhyCycle& in);

  int64_t violations() const { return violations_; }
  int64_t burst_overlaps() const { return burst_overlaps_; }
  bool running() const { return init_state_ == kRun; }
  int upd_acks() const { return upd_acks_; }
  double max_debt() const { return max_debt_seen_; }
  double current_debt() const;
  // End the looser window of a parameter change early, once the change is known to be in force
  void confirm_params(int64_t cycle) {
    if (change_deadline_ > cycle) change_deadline_ = cycle;
  }
  int refreshes() const { return refreshes_; }
  bool bank_open(int bank) const { return banks_[bank].open; }
  int bank_row(int bank) const { return banks_[bank].row; }
  int power_state() const { return power_; }
  int64_t last_sre_cycle() const { return last_sre_.cycle; }
  // Cycle in which the last precharge of any bank took effect, auto-precharge included
  int64_t last_precharge_cycle() const { return pre_any_cycle_; }
  const Cmd& last_refpb() const { return last_refpb_; }
  // Last row and column commands, of any kind
  const Cmd& last_row() const { return last_row_; }
  const Cmd& last_column() const { return last_col_; }
  // Last refresh that reached a bank, REFAB included
  int64_t bank_refreshed(int bank) const { return std::max(banks_[bank & 63].refpb.cycle, last_refab_.cycle); }
  // Refresh commands that reached a SID, REFAB included
  int64_t sid_refreshes(int sid) const { return sid_refreshes_[sid & 3]; }

  // Column-slot use over a window
  void start_window(int64_t cycle);
  int64_t window_cycles(int64_t cycle) const { return cycle - window_start_; }
  int64_t window_columns() const { return window_columns_; }

 private:
  enum InitState { kWaitReq, kWaitDone, kMrsSeq, kRefabSeq, kRun };
  enum Power { kActive, kPowerDown, kSelfRefresh };

  struct Bank {
    bool open = false;
    int row = 0;
    Cmd act, pre, rd, wr, refpb;
    int64_t pre_cycle = kNever;  // time the last precharge took effect
    bool ap_pending = false;
    int64_t ap_cycle = 0;
    Cmd ap_cmd;
  };

  void violation(int64_t cycle, const char* rule, const Cmd& from, const Cmd& to, int64_t need);
  void state_violation(int64_t cycle, const char* rule, const Cmd& to);
  void spacing(const char* rule, const Cmd& from, const Cmd& to, int64_t need);
  void spacing_at(const char* rule, int64_t from_cycle, const Cmd& cause, const Cmd& to, int64_t need);
  const TimingParams& eff(int64_t cycle);
  void resolve_autoprecharge(int64_t cycle);
  int64_t earliest_pre(int bank, int64_t cycle);
  void any_command_rules(const Cmd& cmd);
  void row_command(const Cmd& cmd);
  void cover_row(const Cmd& cmd);
  void cover_wake(const Cmd& cmd);
  void col_command(const Cmd& cmd);
  void precharge_bank(int bank, const Cmd& cmd);
  void init_sequence(const Cmd& cmd);
  void phy_control(int64_t cycle, const PhyCycle& in);
  void refresh_debt(int64_t cycle, const PhyCycle& in);

  int pc_;
  TimingParams params_;
  TimingParams old_params_;
  TimingParams looser_;
  int64_t change_deadline_ = kNever;
  const TimingParams* t_ = &params_;

  std::array<Bank, kBanks> banks_;
  std::array<Cmd, kGroups> group_col_, group_wr_, group_act_;
  std::array<std::deque<Cmd>, kSids> faw_;
  std::array<Cmd, kSids> sid_refpb_;
  Cmd last_col_, last_wr_, last_rd_, last_refab_, last_pde_, last_pdx_, last_sre_, last_srx_, last_mrs_;
  Cmd last_pre_any_;
  Cmd last_refpb_;
  Cmd last_row_;
  std::array<int64_t, kSids> sid_refreshes_{};
  int64_t pre_any_cycle_ = kNever;
  // Earliest pending auto-precharge, or kOpen
  int64_t next_autoprecharge_ = kOpen;
  std::deque<Cmd> bus_;
  Power power_ = kActive;
  Cmd wake_;
  int temp_ = 0;

  InitState init_state_ = kWaitReq;
  int mrs_index_ = 0;
  int64_t init_done_seen_ = kNever;
  bool prev_init_req_ = false;
  bool init_refab_ = false;

  bool prev_upd_req_ = false;
  bool prev_upd_ack_ = false;
  int64_t upd_req_rise_ = kNever;
  int64_t upd_req_fall_ = kNever;
  bool upd_late_reported_ = false;
  int upd_acks_ = 0;

  double growth_ = 0;
  std::array<double, kBanks> paid_{};
  double least_paid_ = 0;
  std::array<bool, kBanks> debt_reported_{};
  double max_debt_seen_ = 0;
  int refreshes_ = 0;

  int64_t window_start_ = 0;
  int64_t window_columns_ = 0;
  int64_t violations_ = 0;
  int64_t burst_overlaps_ = 0;
};

}  // namespace tb
