// PHY command checker
#include "timing_check.h"

#include <algorithm>

#include "fcov.h"

namespace tb {

namespace {

const char* const kRowNames[] = {"NOP", "ACT", "PRE", "PREA", "REFAB", "REFPB", "MRS", "PDE", "PDX", "SRE", "SRX"};
const char* const kColNames[] = {"NOP", "RD", "RDA", "WR", "WRA"};

int rate_of(int temp) { return temp == 0 ? 1 : temp == 1 ? 2 : 4; }

}  // namespace

TimingParams TimingParams::looser(const TimingParams& a, const TimingParams& b) {
  TimingParams r;
  r.rcd = std::min(a.rcd, b.rcd);
  r.rp = std::min(a.rp, b.rp);
  r.ras = std::min(a.ras, b.ras);
  r.rc = std::min(a.rc, b.rc);
  r.rrd_s = std::min(a.rrd_s, b.rrd_s);
  r.rrd_l = std::min(a.rrd_l, b.rrd_l);
  r.faw = std::min(a.faw, b.faw);
  r.ccd_s = std::min(a.ccd_s, b.ccd_s);
  r.ccd_l = std::min(a.ccd_l, b.ccd_l);
  r.wtr_s = std::min(a.wtr_s, b.wtr_s);
  r.wtr_l = std::min(a.wtr_l, b.wtr_l);
  r.rtw = std::min(a.rtw, b.rtw);
  r.wr = std::min(a.wr, b.wr);
  r.rtp = std::min(a.rtp, b.rtp);
  r.refi = std::max(a.refi, b.refi);
  r.rfcab = std::min(a.rfcab, b.rfcab);
  r.rfcpb = std::min(a.rfcpb, b.rfcpb);
  r.rrefd = std::min(a.rrefd, b.rrefd);
  r.xp = std::min(a.xp, b.xp);
  r.xs = std::min(a.xs, b.xs);
  r.rl = a.rl;
  r.wl = a.wl;
  return r;
}

std::string Cmd::text() const {
  char buf[96];
  if (!valid()) return "none";
  if (column && (code < 0 || code > kWra))
    std::snprintf(buf, sizeof(buf), "column code %d @%lld", code, (long long)cycle);
  else if (column)
    std::snprintf(buf, sizeof(buf), "%s b%d c%d @%lld", kColNames[code], bank, addr, (long long)cycle);
  else if (code == kAct)
    std::snprintf(buf, sizeof(buf), "ACT b%d r%d @%lld", bank, addr, (long long)cycle);
  else if (code == kPre || code == kRefpb)
    std::snprintf(buf, sizeof(buf), "%s b%d @%lld", kRowNames[code], bank, (long long)cycle);
  else if (code == kMrs)
    std::snprintf(buf, sizeof(buf), "MRS reg%d val%d @%lld", bank, addr, (long long)cycle);
  else if (code >= 0 && code <= kSrx)
    std::snprintf(buf, sizeof(buf), "%s @%lld", kRowNames[code], (long long)cycle);
  else
    std::snprintf(buf, sizeof(buf), "code %d @%lld", code, (long long)cycle);
  return buf;
}

TimingChecker::TimingChecker(int pc) : pc_(pc) { restart(0); }

void TimingChecker::set_params(const TimingParams& params) {
  params_ = params;
  change_deadline_ = kNever;
}

void TimingChecker::change_params(const TimingParams& params, int64_t deadline) {
  old_params_ = params_;
  params_ = params;
  looser_ = TimingParams::looser(old_params_, params_);
  change_deadline_ = deadline;
}

const TimingParams& TimingChecker::eff(int64_t cycle) {
  t_ = cycle < change_deadline_ ? &looser_ : &params_;
  return *t_;
}

void TimingChecker::restart(int64_t cycle) {
  params_ = TimingParams{};
  change_deadline_ = kNever;
  banks_ = {};
  group_col_ = {};
  group_wr_ = {};
  group_act_ = {};
  for (auto& history : faw_) history.clear();
  sid_refpb_ = {};
  last_col_ = last_wr_ = last_rd_ = last_refab_ = last_pde_ = last_pdx_ = last_sre_ = last_srx_ = last_mrs_ = Cmd{};
  last_pre_any_ = Cmd{};
  last_refpb_ = Cmd{};
  last_row_ = Cmd{};
  wake_ = Cmd{};
  pre_any_cycle_ = kNever;
  bus_.clear();
  power_ = kActive;
  init_state_ = kWaitReq;
  mrs_index_ = 0;
  prev_init_req_ = false;
  prev_upd_req_ = prev_upd_ack_ = false;
  upd_req_rise_ = upd_req_fall_ = kNever;
  upd_late_reported_ = false;
  init_refab_ = false;
  growth_ = 0;
  paid_.fill(0);
  least_paid_ = 0;
  debt_reported_.fill(false);
  next_autoprecharge_ = kOpen;
  window_start_ = cycle;
  window_columns_ = 0;
}

void TimingChecker::violation(int64_t cycle, const char* rule, const Cmd& from, const Cmd& to, int64_t need) {
  violations_++;
  TB_FAIL("PC %d cycle %lld: timing rule %s: %s -> %s, spacing %lld, needs %lld", pc_, (long long)cycle, rule,
          from.text().c_str(), to.text().c_str(), (long long)(to.cycle - from.cycle), (long long)need);
}

void TimingChecker::state_violation(int64_t cycle, const char* rule, const Cmd& to) {
  violations_++;
  TB_FAIL("PC %d cycle %lld: rule %s: %s", pc_, (long long)cycle, rule, to.text().c_str());
}

void TimingChecker::spacing(const char* rule, const Cmd& from, const Cmd& to, int64_t need) {
  if (!from.valid()) return;
  if (to.cycle - from.cycle < need) violation(to.cycle, rule, from, to, need);
  else Fcov::get().rule_spacing(rule, to.cycle - from.cycle - need);
}

void TimingChecker::spacing_at(const char* rule, int64_t from_cycle, const Cmd& cause, const Cmd& to, int64_t need) {
  if (from_cycle != kNever && to.cycle - from_cycle >= need)
    Fcov::get().rule_spacing(rule, to.cycle - from_cycle - need);
  if (from_cycle != kNever && to.cycle - from_cycle < need) {
    violations_++;
    TB_FAIL("PC %d cycle %lld: timing rule %s: precharge at %lld by %s -> %s, spacing %lld, needs %lld", pc_,
            (long long)to.cycle, rule, (long long)from_cycle, cause.text().c_str(), to.text().c_str(),
            (long long)(to.cycle - from_cycle), (long long)need);
  }
}

int64_t TimingChecker::earliest_pre(int bank, int64_t cycle) {
  const TimingParams& t = eff(cycle);
  const Bank& k = banks_[bank];
  int64_t at = k.act.cycle + t.ras;
  if (k.rd.valid()) at = std::max(at, k.rd.cycle + t.rtp);
  if (k.wr.valid()) at = std::max(at, k.wr.cycle + t.wl + 1 + t.wr);
  return at;
}

void TimingChecker::resolve_autoprecharge(int64_t cycle) {
  if (cycle < next_autoprecharge_) return;
  next_autoprecharge_ = kOpen;
  for (auto& k : banks_) {
    if (!k.ap_pending) continue;
    if (k.ap_cycle > cycle) {
      next_autoprecharge_ = std::min(next_autoprecharge_, k.ap_cycle);
      continue;
    }
    k.open = false;
    k.ap_pending = false;
    k.pre = k.ap_cmd;
    k.pre_cycle = k.ap_cycle;
    if (k.ap_cycle > pre_any_cycle_) {
      pre_any_cycle_ = k.ap_cycle;
      last_pre_any_ = k.ap_cmd;
    }
  }
}

void TimingChecker::any_command_rules(const Cmd& cmd) {
  const TimingParams& t = *t_;
  const bool exit_cmd = !cmd.column && (cmd.code == kPdx || cmd.code == kSrx);
  if (power_ == kPowerDown && !(exit_cmd && cmd.code == kPdx))
    state_violation(cmd.cycle, "only NOP between PDE and PDX", cmd);
  if (power_ == kSelfRefresh && !(exit_cmd && cmd.code == kSrx))
    state_violation(cmd.cycle, "only NOP between SRE and SRX", cmd);
  spacing("tRFCab (REFAB to any command)", last_refab_, cmd, t.rfcab);
  if (!exit_cmd) {
    spacing("tXP (PDX to any command)", last_pdx_, cmd, t.xp);
    spacing("tXS (SRX to any command)", last_srx_, cmd, t.xs);
  }
}

void TimingChecker::init_sequence(const Cmd& cmd) {
  const TimingParams& t = *t_;
  switch (init_state_) {
    case kWaitReq:
    case kWaitDone:
      state_violation(cmd.cycle, "init: command before phy_init_done_i", cmd);
      return;
    case kMrsSeq: {
      const int expected[4] = {t.rl, t.wl, t.wr, t.rtp};
      if (cmd.column || cmd.code != kMrs) {
        state_violation(cmd.cycle, "init: MRS 0 to 3 come first", cmd);
        return;
      }
      if (cmd.bank != mrs_index_ || cmd.addr != expected[mrs_index_]) {
        violations_++;
        TB_FAIL("PC %d cycle %lld: rule init: expected MRS reg%d val%d, saw %s", pc_, (long long)cmd.cycle,
                mrs_index_, expected[mrs_index_], cmd.text().c_str());
      }
      spacing("T_MRD (MRS to MRS)", last_mrs_, cmd, kMrdCycles);
      last_mrs_ = cmd;
      if (++mrs_index_ == 4) init_state_ = kRefabSeq;
      return;
    }
    case kRefabSeq:
      if (cmd.column || cmd.code != kRefab) state_violation(cmd.cycle, "init: REFAB follows the MRS sequence", cmd);
      else {
        init_state_ = kRun;
        init_refab_ = true;
      }
      return;
    case kRun:
      if (!cmd.column && cmd.code == kMrs) state_violation(cmd.cycle, "MRS outside the init sequence", cmd);
      return;
  }
}

void TimingChecker::precharge_bank(int bank, const Cmd& cmd) {
  const TimingParams& t = *t_;
  Bank& k = banks_[bank];
  spacing("tRAS (ACT to PRE, same bank)", k.act, cmd, t.ras);
  spacing("tRTP (RD to PRE, same bank)", k.rd, cmd, t.rtp);
  spacing("WL+1+tWR (WR to PRE, same bank)", k.wr, cmd, t.wl + 1 + t.wr);
  k.open = false;
  k.ap_pending = false;
  k.pre = cmd;
  k.pre_cycle = cmd.cycle;
  pre_any_cycle_ = cmd.cycle;
  last_pre_any_ = cmd;
}

// Classify the wake of the last PDX or SRX by the first command after it
void TimingChecker::cover_wake(const Cmd& cmd) {
  if (!wake_.valid() || cmd.code == kPdx || cmd.code == kSrx) return;
  const bool pdx = wake_.code == kPdx;
  const char* cause;
  if (cmd.column || cmd.code == kAct || cmd.code == kPre) cause = pdx ? "PDX.wake_request" : "SRX.wake_request";
  else if (pdx && (cmd.code == kRefpb || cmd.code == kRefab)) cause = "PDX.wake_refresh";
  else if (pdx && cmd.code == kSre) cause = "PDX.wake_self_refresh";
  else cause = pdx ? "PDX.wake_no_command" : "SRX.wake_no_command";
  Fcov::get().power(cause);
  wake_ = Cmd{};
}

// Count a row command against the state of its bank and of the PC
void TimingChecker::cover_row(const Cmd& cmd) {
  if (cmd.cycle == kNever) return;
  cover_wake(cmd);
  int open = 0;
  for (const Bank& bank : banks_) open += bank.open;
  const bool target_open = banks_[cmd.bank & 63].open;
  const int others = open - target_open;
  Fcov& fcov = Fcov::get();
  switch (cmd.code) {
    case kAct:
    case kRefpb:
      if (!target_open) fcov.phy_row(kRowNames[cmd.code], others ? "closed.others_open" : "closed.others_closed");
      break;
    case kPre:
      if (target_open) fcov.phy_row("PRE", "open");
      break;
    case kPrea:
      if (open) fcov.phy_row("PREA", open == 1 ? "one_open" : "several_open");
      break;
    case kRefab:
    case kPde:
      if (!open) fcov.phy_row(kRowNames[cmd.code], "all_closed");
      if (cmd.code == kPde) fcov.power("PDE");
      break;
    case kSre:
      if (!open) fcov.phy_row("SRE", "all_closed");
      fcov.power(last_pdx_.valid() && (!last_pde_.valid() || last_pdx_.cycle > last_pde_.cycle) &&
                         cmd.cycle - last_pdx_.cycle <= 2 * t_->xp
                     ? "SRE.from_power_down"
                     : "SRE.from_active");
      break;
    case kMrs:
      if (init_state_ == kMrsSeq || init_state_ == kRefabSeq) fcov.phy_row("MRS", "init");
      break;
    case kPdx:
      if (power_ == kPowerDown) fcov.phy_row("PDX", "power_down");
      wake_ = cmd;
      break;
    case kSrx:
      if (power_ == kSelfRefresh) fcov.phy_row("SRX", "self_refresh");
      wake_ = cmd;
      break;
    default:
      break;
  }
}

void TimingChecker::row_command(const Cmd& cmd) {
  const TimingParams& t = *t_;
  const int b = cmd.bank & 63;
  Bank& k = banks_[b];
  const int g = b >> 2;
  const int s = b >> 4;

  any_command_rules(cmd);
  cover_row(cmd);
  switch (cmd.code) {
    case kAct: {
      if (k.open) state_violation(cmd.cycle, "ACT needs a closed bank", cmd);
      spacing("tRC (ACT to ACT, same bank)", k.act, cmd, t.rc);
      spacing_at("tRP (PRE to ACT, same bank)", k.pre_cycle, k.pre, cmd, t.rp);
      spacing("tRFCpb (REFPB to ACT, same bank)", k.refpb, cmd, t.rfcpb);
      if (sid_refpb_[s].valid() && sid_refpb_[s].bank != b)
        spacing("tRREFD (REFPB to ACT, other bank of the SID)", sid_refpb_[s], cmd, t.rrefd);
      for (int g2 = s * 4; g2 < s * 4 + 4; g2++) {
        if (g2 == g) spacing("tRRD_L (ACT to ACT, same group)", group_act_[g2], cmd, t.rrd_l);
        else spacing("tRRD_S (ACT to ACT, other group of the SID)", group_act_[g2], cmd, t.rrd_s);
      }
      auto& history = faw_[s];
      if (history.size() == 4) spacing("tFAW (fifth ACT in the SID)", history.front(), cmd, t.faw);
      history.push_back(cmd);
      if (history.size() > 4) history.pop_front();
      k.open = true;
      k.row = cmd.addr;
      k.act = cmd;
      k.rd = k.wr = Cmd{};
      group_act_[g] = cmd;
      break;
    }
    case kPre:
      if (!k.open) state_violation(cmd.cycle, "PRE needs an open bank", cmd);
      else if (k.ap_pending) state_violation(cmd.cycle, "PRE to a bank with auto-precharge pending", cmd);
      else precharge_bank(b, cmd);
      break;
    case kPrea:
      for (int bank = 0; bank < kBanks; bank++)
        if (banks_[bank].open) precharge_bank(bank, cmd);
      pre_any_cycle_ = cmd.cycle;
      last_pre_any_ = cmd;
      break;
    case kRefab:
      for (int bank = 0; bank < kBanks; bank++)
        if (banks_[bank].open) {
          state_violation(cmd.cycle, "REFAB needs all banks closed", cmd);
          break;
        }
      spacing_at("tRP (PRE to REFAB, any bank)", pre_any_cycle_, last_pre_any_, cmd, t.rp);
      Fcov::get().refresh(true, growth_ - *std::min_element(paid_.begin(), paid_.end()), temp_);

      // Start every debt at zero with the REFAB that ends the init sequence. Paying it on top of the growth
      // since reset would leave each bank almost one refresh in credit.
      if (init_refab_) {
        growth_ = 0;
        paid_.fill(0);
        init_refab_ = false;
      } else {
        for (auto& paid : paid_) paid += 1;
      }
      least_paid_ = *std::min_element(paid_.begin(), paid_.end());
      last_refab_ = cmd;
      refreshes_++;
      for (auto& count : sid_refreshes_) count++;
      break;
    case kRefpb:
      if (k.open) state_violation(cmd.cycle, "REFPB needs a closed bank", cmd);
      spacing_at("tRP (PRE to REFPB, same bank)", k.pre_cycle, k.pre, cmd, t.rp);
      spacing("tRFCpb (REFPB to REFPB, same bank)", k.refpb, cmd, t.rfcpb);
      if (sid_refpb_[s].valid() && sid_refpb_[s].bank != b)
        spacing("tRREFD (REFPB to REFPB, other bank of the SID)", sid_refpb_[s], cmd, t.rrefd);
      Fcov::get().refresh(false, growth_ - paid_[b], temp_);
      k.refpb = cmd;
      sid_refpb_[s] = cmd;
      last_refpb_ = cmd;
      sid_refreshes_[s]++;
      paid_[b] += 1;
      least_paid_ = *std::min_element(paid_.begin(), paid_.end());
      refreshes_++;
      break;
    case kMrs:
      break;
    case kPde:
      for (int bank = 0; bank < kBanks; bank++)
        if (banks_[bank].open) {
          state_violation(cmd.cycle, "PDE needs all banks closed", cmd);
          break;
        }
      spacing_at("tRP (PRE to PDE, any bank)", pre_any_cycle_, last_pre_any_, cmd, t.rp);
      if (power_ == kActive) power_ = kPowerDown;
      last_pde_ = cmd;
      break;
    case kPdx:
      if (power_ != kPowerDown) state_violation(cmd.cycle, "PDX outside power-down", cmd);
      spacing("tXP (PDE to PDX)", last_pde_, cmd, t.xp);
      power_ = kActive;
      last_pdx_ = cmd;
      break;
    case kSre:
      for (int bank = 0; bank < kBanks; bank++)
        if (banks_[bank].open) {
          state_violation(cmd.cycle, "SRE needs all banks closed", cmd);
          break;
        }
      spacing_at("tRP (PRE to SRE, any bank)", pre_any_cycle_, last_pre_any_, cmd, t.rp);
      if (power_ == kActive) power_ = kSelfRefresh;
      last_sre_ = cmd;
      break;
    case kSrx:
      if (power_ != kSelfRefresh) state_violation(cmd.cycle, "SRX outside self-refresh", cmd);
      spacing("T_CKESR (SRE to SRX)", last_sre_, cmd, kCkesrCycles);
      power_ = kActive;
      last_srx_ = cmd;
      break;
    default:
      state_violation(cmd.cycle, "undefined row command code", cmd);
      break;
  }
}

void TimingChecker::col_command(const Cmd& cmd) {
  const TimingParams& t = *t_;
  const int b = cmd.bank & 63;
  Bank& k = banks_[b];
  const int g = b >> 2;
  const bool read = cmd.code == kRd || cmd.code == kRda;

  if (cmd.code > kWra) {
    state_violation(cmd.cycle, "undefined column command code", cmd);
    return;
  }
  any_command_rules(cmd);
  cover_wake(cmd);
  Fcov::get().phy_col(kColNames[cmd.code], k.rd.valid() || k.wr.valid() ? "row_hit" : "first_after_act");
  if (!k.open) state_violation(cmd.cycle, "column command needs an open bank", cmd);
  else if (k.ap_pending) state_violation(cmd.cycle, "column command to a bank with auto-precharge pending", cmd);
  spacing("tRCD (ACT to column, same bank)", k.act, cmd, t.rcd);
  for (int g2 = 0; g2 < kGroups; g2++) {
    if (g2 == g) spacing("tCCD_L (column to column, same group)", group_col_[g2], cmd, t.ccd_l);
    else spacing("tCCD_S (column to column, other group)", group_col_[g2], cmd, t.ccd_s);
  }
  if (read) {
    for (int g2 = 0; g2 < kGroups; g2++) {
      if (g2 == g) spacing("WL+1+tWTR_L (WR to RD, same group)", group_wr_[g2], cmd, t.wl + 1 + t.wtr_l);
      else spacing("WL+1+tWTR_S (WR to RD, other group)", group_wr_[g2], cmd, t.wl + 1 + t.wtr_s);
    }
  } else {
    spacing("RL+1+tRTW-WL (RD to WR, any bank)", last_rd_, cmd, t.rl + 1 + t.rtw - t.wl);
  }

  // Check the shared data bus
  const int64_t burst = cmd.cycle + (read ? t.rl : t.wl);
  while (!bus_.empty() && bus_.front().cycle + t.rl < cmd.cycle) bus_.pop_front();
  for (const Cmd& other : bus_) {
    const bool other_read = other.code == kRd || other.code == kRda;
    if (other.cycle + (other_read ? t.rl : t.wl) == burst) {
      burst_overlaps_++;
      violations_++;
      TB_FAIL("PC %d cycle %lld: rule data bus: %s and %s both put their data burst in cycle %lld", pc_,
              (long long)cmd.cycle, other.text().c_str(), cmd.text().c_str(), (long long)burst);
    }
  }
  bus_.push_back(cmd);

  group_col_[g] = cmd;
  last_col_ = cmd;
  if (read) {
    k.rd = cmd;
    last_rd_ = cmd;
  } else {
    k.wr = cmd;
    group_wr_[g] = cmd;
    last_wr_ = cmd;
  }
  if ((cmd.code == kRda || cmd.code == kWra) && k.open && !k.ap_pending) {
    k.ap_pending = true;
    k.ap_cycle = earliest_pre(b, cmd.cycle);
    k.ap_cmd = cmd;
    next_autoprecharge_ = std::min(next_autoprecharge_, k.ap_cycle);
  }
}

void TimingChecker::phy_control(int64_t cycle, const PhyCycle& in) {
  // Init handshake
  if (init_state_ == kWaitReq && in.init_req) init_state_ = kWaitDone;
  if (init_state_ == kWaitDone) {
    if (!in.init_req && prev_init_req_ && !in.init_done) {
      violations_++;
      TB_FAIL("PC %d cycle %lld: rule init: phy_init_req_o dropped before phy_init_done_i", pc_, (long long)cycle);
    }
    if (in.init_done) init_state_ = kMrsSeq;
  }
  prev_init_req_ = in.init_req;

  // PHY-update handshake
  if (in.upd_req && !prev_upd_req_) {
    upd_req_rise_ = cycle;
    upd_late_reported_ = false;
  }
  if (!in.upd_req && prev_upd_req_) upd_req_fall_ = cycle;
  if (in.upd_req && !in.upd_ack && !prev_upd_ack_ && cycle - upd_req_rise_ > kPhyUpdAckLimit &&
      !upd_late_reported_) {
    upd_late_reported_ = true;
    violations_++;
    TB_FAIL("PC %d cycle %lld: rule PHY update: no phy_upd_ack_o within 2,048 cycles of the request at %lld", pc_,
            (long long)cycle, (long long)upd_req_rise_);
  }
  if (in.upd_ack && !prev_upd_ack_) {
    upd_acks_++;
    Fcov::get().phy_update(power_);
    if (!in.upd_req) {
      violations_++;
      TB_FAIL("PC %d cycle %lld: rule PHY update: phy_upd_ack_o rose without phy_upd_req_i", pc_, (long long)cycle);
    }
    if (in.reads_in_flight) {
      violations_++;
      TB_FAIL("PC %d cycle %lld: rule PHY update: phy_upd_ack_o rose with reads in flight", pc_, (long long)cycle);
    }
  }
  if (in.upd_ack && !in.upd_req && prev_upd_ack_ && upd_req_fall_ < cycle) {
    violations_++;
    TB_FAIL("PC %d cycle %lld: rule PHY update: phy_upd_ack_o still high a cycle after phy_upd_req_i fell at %lld",
            pc_, (long long)cycle, (long long)upd_req_fall_);
  }
  prev_upd_req_ = in.upd_req;
  prev_upd_ack_ = in.upd_ack;
}

void TimingChecker::refresh_debt(int64_t cycle, const PhyCycle& in) {
  if (power_ != kSelfRefresh) growth_ += double(rate_of(in.temp)) / double(t_->refi);

  // Look at single banks only while the bank owed most is past the limit
  const double worst = growth_ - least_paid_;
  if (worst > max_debt_seen_) max_debt_seen_ = worst;
  if (worst <= kDebtLimit + 1e-9) {
    debt_reported_.fill(false);
    return;
  }
  for (int b = 0; b < kBanks; b++) {
    const double debt = growth_ - paid_[b];
    if (debt > max_debt_seen_) max_debt_seen_ = debt;
    if (debt > kDebtLimit + 1e-9) {
      if (!debt_reported_[b]) {
        debt_reported_[b] = true;
        violations_++;
        TB_FAIL("PC %d cycle %lld: rule refresh deadline: bank %d debt %.3f exceeds 9 (last REFPB %s, last REFAB %s)",
                pc_, (long long)cycle, b, debt, banks_[b].refpb.text().c_str(), last_refab_.text().c_str());
      }
    } else {
      debt_reported_[b] = false;
    }
  }
}

void TimingChecker::check_reset_cycle(int64_t cycle, const PhyCycle& in) {
  if (in.row.code != kRowNop || in.col.code != kColNop) {
    violations_++;
    TB_FAIL("PC %d cycle %lld: rule reset: command issued while in reset (row %s, column %s)", pc_, (long long)cycle,
            in.row.text().c_str(), in.col.text().c_str());
  }
  if (in.init_req || in.upd_ack) {
    violations_++;
    TB_FAIL("PC %d cycle %lld: rule reset: phy_init_req_o or phy_upd_ack_o high while in reset", pc_,
            (long long)cycle);
  }
}

void TimingChecker::step(int64_t cycle, const PhyCycle& in) {
  temp_ = in.temp;
  eff(cycle);
  resolve_autoprecharge(cycle);
  phy_control(cycle, in);

  const bool row_cmd = in.row.code != kRowNop;
  const bool col_cmd = in.col.code != kColNop;
  if ((row_cmd || col_cmd) && in.upd_ack) {
    violations_++;
    TB_FAIL("PC %d cycle %lld: rule PHY update: command while phy_upd_ack_o is high (row %s, column %s)", pc_,
            (long long)cycle, in.row.text().c_str(), in.col.text().c_str());
  }
  if (row_cmd) {
    init_sequence(in.row);
    row_command(in.row);
    last_row_ = in.row;
  }
  if (col_cmd) {
    init_sequence(in.col);
    col_command(in.col);
    window_columns_++;
  }
  refresh_debt(cycle, in);
}

double TimingChecker::current_debt() const {
  double worst = -1e9;
  for (double paid : paid_) worst = std::max(worst, growth_ - paid);
  return worst;
}

void TimingChecker::start_window(int64_t cycle) {
  window_start_ = cycle;
  window_columns_ = 0;
}

}  // namespace tb
