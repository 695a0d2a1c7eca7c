// Self-test of the checker, stack model and reference model
#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <deque>
#include <map>
#include <set>
#include <memory>
#include <unordered_map>
#include <string>
#include <vector>

#include "addr_map.h"
#include "axi_master.h"
#include "fcov.h"
#include "ref_model.h"
#include "stack.h"
#include "timing_check.h"

using namespace tb;

namespace {

int passed = 0;
int failed = 0;

void result(const std::string& name, bool ok, const std::string& detail = "") {
  if (ok) passed++;
  else failed++;
  std::printf("%s %s%s%s\n", ok ? "ok  " : "FAIL", name.c_str(), detail.empty() ? "" : ": ", detail.c_str());
  std::fflush(stdout);
}

std::string joined(const std::vector<std::string>& messages) {
  std::string text;
  for (const auto& m : messages) text += "\n      " + m;
  return text.empty() ? " none" : text;
}

// Expect no message, or at least one message naming the rule
void expect(const std::string& name, const std::vector<std::string>& messages, const std::string& rule) {
  if (rule.empty()) {
    result(name, messages.empty(), messages.empty() ? "" : "unexpected:" + joined(messages));
    return;
  }
  bool seen = false;
  for (const auto& m : messages) seen |= m.find(rule) != std::string::npos;
  result(name, seen, seen ? "" : "expected '" + rule + "', got:" + joined(messages));
}

// Hand-made command sequence after a legal init prefix
struct Script {
  std::map<int64_t, Cmd> rows;
  std::map<int64_t, Cmd> cols;
  Script& row(int64_t cycle, int code, int bank = 0, int addr = 0) {
    rows[cycle] = Cmd{cycle, false, code, bank, addr};
    return *this;
  }
  Script& col(int64_t cycle, int code, int bank, int column = 0) {
    cols[cycle] = Cmd{cycle, true, code, bank, column};
    return *this;
  }
};

constexpr int64_t kInitDone = 5;
constexpr int64_t kT = 300;

void add_init(Script& s, const TimingParams& p) {
  const int values[4] = {p.rl, p.wl, p.wr, p.rtp};
  for (int k = 0; k < 4; k++) s.row(6 + 8 * k, kMrs, k, values[k]);
  s.row(38, kRefab);
}

using Tweak = std::function<void(int64_t, PhyCycle&)>;

std::vector<std::string> run_checker(Script s, int64_t end, const TimingParams& params = TimingParams{},
                                     bool with_init = true, const Tweak& tweak = nullptr) {
  TimingChecker checker(0);
  checker.restart(0);
  checker.set_params(params);
  if (with_init) add_init(s, params);
  Report::get().capture(true);
  for (int64_t c = 0; c <= end; c++) {
    PhyCycle in;
    in.init_req = c >= 1;
    in.init_done = c >= kInitDone;
    in.row.cycle = in.col.cycle = c;
    in.col.column = true;
    auto r = s.rows.find(c);
    if (r != s.rows.end()) in.row = r->second;
    auto k = s.cols.find(c);
    if (k != s.cols.end()) in.col = k->second;
    if (tweak) tweak(c, in);
    checker.step(c, in);
  }
  auto messages = Report::get().captured();
  Report::get().capture(false);
  return messages;
}

void timing_rules() {
  TimingParams p;
  const int64_t T = kT;

  expect("legal row and column sequence",
         run_checker(Script()
                         .row(T, kAct, 0, 1)
                         .col(T + 7, kRd, 0, 2)
                         .col(T + 9, kRda, 0, 3)
                         .row(T + 23, kAct, 0, 2)
                         .row(T + 24, kAct, 4, 9)
                         .col(T + 31, kWr, 4, 1)
                         .col(T + 33, kWra, 0, 1)
                         .row(T + 60, kPrea)
                         .row(T + 70, kRefab)
                         .row(T + 238, kRefpb, 5)
                         .row(T + 242, kRefpb, 6)
                         .row(T + 300, kPde)
                         .row(T + 304, kPdx)
                         .row(T + 308, kSre)
                         .row(T + 316, kSrx)
                         .row(T + 489, kAct, 1, 1),
                     T + 600),
         "");
  expect("tRCD", run_checker(Script().row(T, kAct, 0, 1).col(T + 6, kRd, 0), T + 40), "tRCD");
  expect("tRAS", run_checker(Script().row(T, kAct, 0, 1).row(T + 15, kPre, 0), T + 40), "tRAS");
  {
    TimingParams q = p;
    q.rc = 30;
    expect("tRC", run_checker(Script().row(T, kAct, 0, 1).row(T + 16, kPre, 0).row(T + 23, kAct, 0, 2), T + 40, q),
           "tRC");
    q = p;
    q.rc = 16;
    expect("tRP after PRE",
           run_checker(Script().row(T, kAct, 0, 1).row(T + 16, kPre, 0).row(T + 22, kAct, 0, 2), T + 40, q),
           "tRP (PRE to ACT");
    expect("tRP after auto-precharge",
           run_checker(Script().row(T, kAct, 0, 1).col(T + 7, kRda, 0).row(T + 22, kAct, 0, 2), T + 40, q),
           "tRP (PRE to ACT");
    expect("auto-precharge waits for tRAS",
           run_checker(Script().row(T, kAct, 0, 1).col(T + 7, kRda, 0).row(T + 23, kAct, 0, 2), T + 40, q), "");
  }
  expect("tRRD_L", run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 1, 1), T + 40), "tRRD_L");
  {
    TimingParams q = p;
    q.rrd_s = 2;
    expect("tRRD_S", run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 4, 1), T + 40, q), "tRRD_S");
  }
  expect("other SID is free of tRRD",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 16, 1).row(T + 2, kAct, 1, 1), T + 40), "");
  expect("tFAW",
         run_checker(Script()
                         .row(T, kAct, 0, 1)
                         .row(T + 1, kAct, 4, 1)
                         .row(T + 2, kAct, 8, 1)
                         .row(T + 3, kAct, 12, 1)
                         .row(T + 4, kAct, 1, 1),
                     T + 40),
         "tFAW");
  expect("tRP to REFAB",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 16, kPre, 0).row(T + 20, kRefab), T + 40), "tRP (PRE to REFAB");
  expect("tRP to REFPB",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 16, kPre, 0).row(T + 20, kRefpb, 0), T + 40),
         "tRP (PRE to REFPB");
  expect("tRTP",
         run_checker(Script().row(T, kAct, 0, 1).col(T + 14, kRd, 0).row(T + 16, kPre, 0), T + 40), "tRTP");

  // Place a PDE one cycle inside tRP and exactly at tRP after each kind of precharge
  {
    struct Precharge {
      const char* name;
      Script script;
      int64_t closes;
    };
    const Precharge precharges[] = {
        {"PRE", Script().row(T, kAct, 0, 1).row(T + 16, kPre, 0), T + 16},
        {"PREA", Script().row(T, kAct, 0, 1).row(T + 4, kAct, 20, 1).row(T + 20, kPrea), T + 20},
        {"RDA", Script().row(T, kAct, 0, 1).col(T + 7, kRda, 0), std::max(T + p.ras, T + 7 + p.rtp)},
        {"WRA", Script().row(T, kAct, 0, 1).col(T + 7, kWra, 0), std::max(T + p.ras, T + 7 + p.wl + 1 + p.wr)},
    };
    for (const Precharge& pre : precharges) {
      const std::string name = std::string("tRP ") + pre.name + " to PDE";
      Script early = pre.script;
      expect(name + " one cycle short", run_checker(early.row(pre.closes + p.rp - 1, kPde), T + 60),
             "tRP (PRE to PDE");
      const int64_t hits = Fcov::get().count("timing_at_bound.tRP.PRE_to_PDE");
      Script exact = pre.script;
      expect(name + " at the bound", run_checker(exact.row(pre.closes + p.rp, kPde), T + 60), "");
      const int64_t counted = Fcov::get().count("timing_at_bound.tRP.PRE_to_PDE") - hits;
      result(name + " at the bound hits its coverage bin", counted == 1, std::to_string(counted) + " hits");
    }
  }

  expect("WL+1+tWR", run_checker(Script().row(T, kAct, 0, 1).col(T + 7, kWr, 0).row(T + 19, kPre, 0), T + 40),
         "WL+1+tWR");
  expect("tCCD_L",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 2, kAct, 1, 1).col(T + 9, kRd, 0).col(T + 10, kRd, 1),
                     T + 40),
         "tCCD_L");
  {
    TimingParams q = p;
    q.ccd_s = 2;
    expect("tCCD_S",
           run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 4, 1).col(T + 8, kRd, 0).col(T + 9, kRd, 4),
                       T + 40, q),
           "tCCD_S");
  }
  expect("WL+1+tWTR_L",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 2, kAct, 1, 1).col(T + 9, kWr, 0).col(T + 17, kRd, 1),
                     T + 40),
         "WL+1+tWTR_L");
  expect("WL+1+tWTR_S",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 4, 1).col(T + 8, kWr, 0).col(T + 14, kRd, 4),
                     T + 40),
         "WL+1+tWTR_S");
  expect("RL+1+tRTW-WL",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 4, 1).col(T + 8, kRd, 0).col(T + 10, kWr, 4),
                     T + 40),
         "RL+1+tRTW-WL");
  expect("RD and WR bursts in one cycle",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 4, 1).col(T + 8, kRd, 0).col(T + 14, kWr, 4),
                     T + 40),
         "rule data bus");
  expect("RL+1+tRTW-WL one short",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 4, 1).col(T + 8, kRd, 0).col(T + 17, kWr, 4),
                     T + 40),
         "RL+1+tRTW-WL");
  expect("WR at RL+1+tRTW-WL after RD",
         run_checker(Script().row(T, kAct, 0, 1).row(T + 1, kAct, 4, 1).col(T + 8, kRd, 0).col(T + 18, kWr, 4),
                     T + 40),
         "");
  expect("tRFCab", run_checker(Script().row(T, kRefab).row(T + 100, kAct, 0, 1), T + 200), "tRFCab");
  expect("tRFCpb", run_checker(Script().row(T, kRefpb, 0).row(T + 50, kAct, 0, 1), T + 200), "tRFCpb");
  expect("tRREFD to REFPB", run_checker(Script().row(T, kRefpb, 0).row(T + 2, kRefpb, 1), T + 200),
         "tRREFD (REFPB to REFPB");
  expect("tRREFD to ACT", run_checker(Script().row(T, kRefpb, 0).row(T + 2, kAct, 1, 1), T + 200),
         "tRREFD (REFPB to ACT");
  expect("tXP PDE to PDX", run_checker(Script().row(T, kPde).row(T + 2, kPdx), T + 40), "tXP (PDE to PDX)");
  expect("tXP PDX to command", run_checker(Script().row(T, kPde).row(T + 4, kPdx).row(T + 6, kAct, 0, 1), T + 40),
         "tXP (PDX to any");
  expect("T_CKESR", run_checker(Script().row(T, kSre).row(T + 5, kSrx), T + 40), "T_CKESR");
  expect("tXS", run_checker(Script().row(T, kSre).row(T + 8, kSrx).row(T + 100, kAct, 0, 1), T + 200), "tXS");

  // Bank-state rules
  expect("ACT to open bank", run_checker(Script().row(T, kAct, 0, 1).row(T + 30, kAct, 0, 2), T + 40),
         "ACT needs a closed bank");
  expect("RD to closed bank", run_checker(Script().col(T, kRd, 0), T + 40), "column command needs an open bank");
  expect("PRE to closed bank", run_checker(Script().row(T, kPre, 3), T + 40), "PRE needs an open bank");
  expect("REFPB to open bank", run_checker(Script().row(T, kAct, 0, 1).row(T + 20, kRefpb, 0), T + 40),
         "REFPB needs a closed bank");
  expect("REFAB with open bank", run_checker(Script().row(T, kAct, 0, 1).row(T + 20, kRefab), T + 40),
         "REFAB needs all banks closed");
  expect("PDE with open bank", run_checker(Script().row(T, kAct, 0, 1).row(T + 20, kPde), T + 40),
         "PDE needs all banks closed");
  expect("SRE with open bank", run_checker(Script().row(T, kAct, 0, 1).row(T + 20, kSre), T + 40),
         "SRE needs all banks closed");
  expect("command in power-down", run_checker(Script().row(T, kPde).row(T + 10, kAct, 0, 1), T + 40),
         "only NOP between PDE and PDX");
  expect("command in self-refresh", run_checker(Script().row(T, kSre).row(T + 10, kRefab), T + 40),
         "only NOP between SRE and SRX");
  expect("column to bank with auto-precharge pending",
         run_checker(Script().row(T, kAct, 0, 1).col(T + 7, kRda, 0).col(T + 10, kRd, 0), T + 40),
         "auto-precharge pending");
  expect("MRS after init", run_checker(Script().row(T, kMrs, 0, 10), T + 40), "MRS outside the init sequence");
}

void init_rules() {
  expect("command before phy_init_done_i", run_checker(Script().row(3, kMrs, 0, 10), 40, TimingParams{}, false),
         "before phy_init_done_i");
  expect("MRS value", run_checker(Script().row(6, kMrs, 0, 11), 40, TimingParams{}, false), "expected MRS reg0 val10");
  expect("MRS order", run_checker(Script().row(6, kMrs, 1, 4), 40, TimingParams{}, false), "expected MRS reg0");
  expect("T_MRD", run_checker(Script().row(6, kMrs, 0, 10).row(10, kMrs, 1, 4), 40, TimingParams{}, false),
         "T_MRD");
  expect("ACT before MRS", run_checker(Script().row(6, kAct, 0, 1), 40, TimingParams{}, false),
         "MRS 0 to 3 come first");
  {
    Script s;
    const int values[4] = {10, 4, 8, 3};
    for (int k = 0; k < 4; k++) s.row(6 + 8 * k, kMrs, k, values[k]);
    s.row(300, kAct, 0, 1);
    expect("REFAB after MRS", run_checker(s, 400, TimingParams{}, false), "REFAB follows the MRS sequence");
  }
  expect("tRFCab before the first ACT", run_checker(Script().row(100, kAct, 0, 1), 300), "tRFCab");
  expect("phy_init_req_o dropped early",
         run_checker(Script(), 40, TimingParams{}, false,
                     [](int64_t c, PhyCycle& in) {
                       in.init_done = false;
                       in.init_req = c >= 1 && c < 3;
                     }),
         "dropped before phy_init_done_i");
}

void refresh_rules() {
  // Per-bank refresh in turn keeps the debt bounded at every rate
  for (int temp = 0; temp < 4; temp++) {
    const int rate = temp == 0 ? 1 : temp == 1 ? 2 : 4;
    const int gap = 1872 / (64 * rate);
    Script s;
    int bank = 0;
    for (int64_t c = 250; c < 40000; c += gap) s.row(c, kRefpb, (bank++) % 64);
    expect("per-bank refresh in turn at temp " + std::to_string(temp),
           run_checker(s, 40000, TimingParams{}, true, [temp](int64_t, PhyCycle& in) { in.temp = temp; }), "");
  }
  expect("no refresh for ten intervals", run_checker(Script(), 10 * 1872 + 400), "refresh deadline");
  {
    Script s;
    for (int k = 0; k < 4; k++) s.row(250 + 200 * k, kRefab);
    expect("all-bank refresh credit at 1x holds", run_checker(s, 12 * 1872 - 2000), "");
    expect("all-bank refresh credit fails at 4x",
           run_checker(s, 12 * 1872 - 2000, TimingParams{}, true,
                       [](int64_t c, PhyCycle& in) { in.temp = c > 3000 ? 3 : 0; }),
           "refresh deadline");
  }
  {
    Script s;
    s.row(250, kSre);
    s.row(20 * 1872, kSrx);
    expect("self-refresh freezes the debt", run_checker(s, 20 * 1872 + 10), "");
  }
}

void phy_update_rules() {
  auto upd = [](int64_t req_on, int64_t req_off, int64_t ack_on, int64_t ack_off, int64_t reads_until) {
    return [=](int64_t c, PhyCycle& in) {
      in.upd_req = c >= req_on && c < req_off;
      in.upd_ack = c >= ack_on && c < ack_off;
      in.reads_in_flight = c < reads_until;
    };
  };
  expect("PHY update legal", run_checker(Script(), 2000, TimingParams{}, true, upd(300, 900, 400, 901, 0)), "");
  expect("PHY update late ack",
         run_checker(Script(), 3000, TimingParams{}, true, upd(300, 2900, 2400, 2901, 0)), "within 2,048 cycles");
  expect("PHY update ack held",
         run_checker(Script(), 2000, TimingParams{}, true, upd(300, 900, 400, 903, 0)), "still high a cycle after");
  expect("PHY update ack with reads in flight",
         run_checker(Script(), 2000, TimingParams{}, true, upd(300, 900, 400, 901, 401)), "reads in flight");
  expect("PHY update command under ack",
         run_checker(Script().row(500, kAct, 0, 1), 2000, TimingParams{}, true, upd(300, 900, 400, 901, 0)),
         "command while phy_upd_ack_o");
  expect("PHY update ack without request",
         run_checker(Script(), 2000, TimingParams{}, true, upd(0, 0, 400, 401, 0)), "without phy_upd_req_i");
}

void param_change_rules() {
  TimingParams slow;
  slow.rcd = 12;
  Script s;
  s.row(kT, kAct, 0, 1).col(kT + 8, kRd, 0);
  s.row(kT + 100, kAct, 1, 1).col(kT + 108, kRd, 1);
  TimingChecker checker(0);
  checker.restart(0);
  add_init(s, TimingParams{});
  Report::get().capture(true);
  for (int64_t c = 0; c <= kT + 200; c++) {
    if (c == kT - 10) checker.change_params(slow, kT + 50);
    PhyCycle in;
    in.init_req = c >= 1;
    in.init_done = c >= kInitDone;
    in.row.cycle = in.col.cycle = c;
    in.col.column = true;
    if (s.rows.count(c)) in.row = s.rows[c];
    if (s.cols.count(c)) in.col = s.cols[c];
    checker.step(c, in);
  }
  auto messages = Report::get().captured();
  Report::get().capture(false);
  bool ok = messages.size() == 1 && messages[0].find("tRCD") != std::string::npos &&
            messages[0].find("@408") != std::string::npos;
  result("timing change: looser set before the deadline, new set after", ok, ok ? "" : joined(messages));
}

// Run a stack model through init, then a script; returns the read data seen
struct StackRun {
  std::vector<std::pair<int64_t, Column>> returned;
  std::vector<std::string> messages;
};

StackRun run_stack(StackModel& stack, Script s, int64_t end, const std::function<void(int64_t, PhyObs&)>& tweak = {},
                   const std::map<int64_t, Column>& write_data = {}) {
  add_init(s, TimingParams{});
  StackRun run;
  Report::get().capture(true);
  stack.set_init_delay(1, 1);
  stack.reset_released(0);
  for (int64_t c = 0; c <= end; c++) {
    PhyDrive drive;
    stack.drive(c, drive);
    if (drive.rvalid) run.returned.push_back({c, Column{drive.rdata, drive.rsb}});
    PhyObs obs;
    obs.init_req = c >= 1;
    auto r = s.rows.find(c);
    if (r != s.rows.end()) {
      obs.row_cmd = r->second.code;
      obs.row_bank = r->second.bank;
      obs.row_addr = r->second.addr;
    }
    auto k = s.cols.find(c);
    if (k != s.cols.end()) {
      obs.col_cmd = k->second.code;
      obs.col_bank = k->second.bank;
      obs.col_addr = k->second.addr;
      auto w = write_data.find(c);
      if (w != write_data.end()) {
        obs.wdata = &w->second.data;
        obs.wsb = w->second.sb;
      }
    }
    if (tweak) tweak(c, obs);
    stack.observe(c, obs, 0);
  }
  run.messages = Report::get().captured();
  Report::get().capture(false);
  return run;
}

Column random_column(Rng& rng) {
  Column column;
  for (auto& w : column.data.w) w = rng.next();
  column.sb = sideband_of(column.data);
  return column;
}

void stack_model() {
  Rng rng(7);
  const int64_t T = kT;
  DramAddr a;
  a.bank = 3;
  a.row = 77;
  a.col = 5;
  const uint32_t key = a.key();

  {
    StackModel stack(0, 1);
    const Column data = random_column(rng);
    auto run = run_stack(stack, Script().row(T, kAct, 3, 77).col(T + 7, kWr, 3, 5).col(T + 20, kRda, 3, 5), T + 60,
                         nullptr, {{T + 7, data}});
    const bool ok = run.messages.empty() && run.returned.size() == 1 && run.returned[0].first == T + 20 + kPhyRl &&
                    run.returned[0].second == data;
    result("stack: write then read after RL", ok, joined(run.messages));
    result("stack: stored column", stack.peek(key) == data && !stack.poisoned(key));
  }
  {
    StackModel stack(0, 1);
    stack.set_fill(Fill::kCodeword, 99);
    const Column fill = stack.fill_value(key);
    auto run = run_stack(stack, Script().row(T, kAct, 3, 77).col(T + 7, kRda, 3, 5), T + 60);
    result("stack: unwritten column reads its fill codeword",
           run.returned.size() == 1 && run.returned[0].second == fill && fill.sb == sideband_of(fill.data) &&
               fill.data != Line{});
  }
  {
    StackModel stack(0, 1);
    Column bad = random_column(rng);
    bad.sb ^= 1;
    auto run = run_stack(stack, Script().row(T, kAct, 3, 77).col(T + 7, kWra, 3, 5), T + 60, nullptr, {{T + 7, bad}});
    expect("stack: WR with wrong check bits", run.messages, "neither the profile-0 code");
  }
  {
    StackModel stack(0, 1);
    Column poisoned = random_column(rng);
    poisoned.sb ^= 0xffffffffull;
    auto run =
        run_stack(stack, Script().row(T, kAct, 3, 77).col(T + 7, kWra, 3, 5), T + 60, nullptr, {{T + 7, poisoned}});
    expect("stack: poisoned WR without uncorrectable reads", run.messages, "without two uncorrectable reads");
  }
  {
    StackModel stack(0, 1);
    const Column data = random_column(rng);
    stack.poke(key, data);
    stack.add_stuck(key, 3, !data.data.bit(3));
    stack.add_stuck(key, 9, !data.data.bit(9));
    auto run = run_stack(stack, Script().row(T, kAct, 3, 77).col(T + 7, kRd, 3, 5).col(T + 9, kRda, 3, 5), T + 60);
    const auto* log = stack.read_log(key);
    const bool ok = log && log->size() == 2 && (*log)[0].ue && (*log)[1].ue && (*log)[0].corrupted &&
                    run.returned.size() == 2 && run.returned[0].second.data.bit(3) != data.data.bit(3);
    result("stack: two stuck bits in one word read uncorrectable", ok, joined(run.messages));
  }
  {
    StackModel stack(0, 1);
    const Column data = random_column(rng);
    stack.poke(key, data);
    stack.add_stuck(key, 300, !data.data.bit(300));
    run_stack(stack, Script().row(T, kAct, 3, 77).col(T + 7, kRda, 3, 5), T + 60);
    const auto* log = stack.read_log(key);
    result("stack: one stuck bit is correctable", log && log->size() == 1 && !(*log)[0].ue && (*log)[0].corrupted);
  }
  {
    StackModel stack(0, 1);
    const Column data = random_column(rng);
    stack.poke(key, data);
    stack.add_transient(key, {512 + 2, 512 + 40, 7, 200});
    auto run = run_stack(stack, Script().row(T, kAct, 3, 77).col(T + 7, kRd, 3, 5).col(T + 9, kRda, 3, 5), T + 60);
    const auto* log = stack.read_log(key);
    const bool ok = log && log->size() == 2 && (*log)[0].corrupted && (*log)[0].ue && !(*log)[1].corrupted &&
                    run.returned.size() == 2 && run.returned[1].second == data;
    result("stack: transient flips hit one read only", ok);
  }
  {
    StackModel stack(0, 1);
    stack.set_carve_k(8);
    bool ok = true;
    for (int cls = 1; cls <= 3; cls++) {
      ols::Rows128 mask = ols::profile0_mask();
      for (int r = 32; r < 32 + 30 * cls; r++) mask.set(r, true);
      stack.set_region(10 + cls, mask, 4 * cls);
      for (int n = 0; n < 200; n++) {
        DramAddr d;
        d.bank = int(rng.range(0, 63));
        d.row = 16 * (10 + cls) + int(rng.range(0, 15));
        d.col = int(rng.range(0, 15));
        int position = -1;
        const uint32_t ccol = stack.ccol_of(d.key(), &position);
        const std::vector<uint32_t> lines = stack.ccol_lines(ccol);
        const DramAddr c = DramAddr::from_key(0, ccol);
        ok &= stack.in_carve_out(ccol) && c.bank == (d.bank ^ 4) && position >= 0 &&
              size_t(position) < lines.size() && lines[size_t(position)] == d.key() &&
              lines.size() == size_t(cls == 1 ? 4 : cls == 2 ? 2 : 1);
      }
    }
    result("stack: a check column and the lines it holds map both ways", ok);
  }
  {
    // Class-2 region 5 in slot 0 of a carve-out of 8 regions: line bank 3 row 84 column 6 has its check column in
    // bank 7 row 16258 column 6, position 0
    ols::Rows128 mask = ols::profile0_mask();
    for (int r = 40; r < 80; r++) mask.set(r, true);
    const Column data = random_column(rng);
    const Column zero_ccol{Line{}, 0};
    DramAddr d;
    d.bank = 3;
    d.row = 84;
    d.col = 6;
    {
      StackModel stack(0, 1);
      stack.set_carve_k(8);
      stack.set_region(5, mask, 0);
      result("stack: check column of a class-2 line", stack.ccol_of(d.key()) == DramAddr{0, 7, 16258, 6}.key());
      auto run = run_stack(stack,
                           Script()
                               .row(T, kAct, 3, 84)
                               .row(T + 2, kAct, 7, 16258)
                               .col(T + 8, kWr, 3, 6)
                               .col(T + 30, kRd, 3, 6)
                               .col(T + 40, kWr, 7, 6),
                           T + 80, nullptr, {{T + 8, data}, {T + 40, zero_ccol}});
      const auto* log = stack.read_log(d.key());
      const SlotState* state = stack.slot_state(d.key());
      result("stack: degraded read decodes clean with the slot of its write",
             log && log->size() == 1 && !(*log)[0].ue && !(*log)[0].unknown && state && state->known);
      expect("stack: writeback that drops a line's slot", run.messages, "not the one the line last wrote");
    }
    {
      StackModel stack(0, 1);
      stack.set_carve_k(8);
      stack.set_region(5, mask, 0);
      stack.poke(d.key(), data);
      Column bad{Line{}, 1};
      auto run = run_stack(
          stack, Script().row(T, kAct, 3, 84).row(T + 2, kAct, 7, 16258).col(T + 8, kRd, 3, 6).col(T + 20, kWr, 7, 6),
          T + 60, nullptr, {{T + 20, bad}});
      const auto* log = stack.read_log(d.key());
      result("stack: degraded read before any fill or write is unknown", log && log->size() == 1 && (*log)[0].unknown);
      expect("stack: check-column WR with wrong check bits", run.messages, "check-column code");
    }
  }
  {
    const double rates[3] = {1e-5, 1e-4, 1e-3};
    for (double ber : rates) {
      StackModel stack(2, 1);
      char name[32];
      std::snprintf(name, sizeof(name), "ber%.0e", ber);
      stack.set_defects(DefectMap::named(name, ber));
      const int columns = ber < 1e-4 ? 400000 : ber < 1e-3 ? 100000 : 40000;
      int64_t count = 0;
      for (int k = 0; k < columns; k++) count += stack.defects(uint32_t(mix64(k) & 0xffffff)).size();
      const double measured = double(count) / (double(columns) * kColumnBits);
      char detail[96];
      std::snprintf(detail, sizeof(detail), "measured %.3g over %d columns", measured, columns);
      result(std::string("stack: defect map ") + name + " density", measured > 0.85 * ber && measured < 1.15 * ber,
             detail);
    }
    StackModel first(2, 1), second(2, 5);
    first.set_defects(DefectMap::named("ber1e-3", 1e-3));
    second.set_defects(DefectMap::named("ber1e-3", 1e-3));
    bool same = true;
    for (int k = 0; k < 2000; k++) {
      const auto& x = first.defects(k * 7919);
      const auto& y = second.defects(k * 7919);
      same &= x.size() == y.size();
      for (size_t n = 0; same && n < x.size(); n++) same &= x[n].bit == y[n].bit && x[n].kind == y[n].kind;
    }
    result("stack: defect map depends on its name only", same);
  }
  {
    StackModel stack(0, 1);
    stack.request_update(400, 10);
    auto run = run_stack(stack, Script(), 1000, [](int64_t c, PhyObs& obs) { obs.upd_ack = c >= 405 && c <= 415; });
    result("stack: PHY update handshake", run.messages.empty() && stack.last_ack_cycle() == 405 && stack.update_idle(),
           joined(run.messages));
  }
}

// Reference model scripted transactions
struct RefBench {
  AddrMap map{2, MapCfg{}};
  StackModel s0{0, 1}, s1{1, 1};
  RefModel ref{map, {&s0, &s1}};
  Rng rng{3};

  TxnPtr write(int port, int id, uint64_t addr, int64_t aw, Strobe strobe = Strobe::kFull) {
    TxnPtr t = make_write(map, rng, port, id, addr, 0, 6, kIncr, strobe);
    t->seq = uint64_t(aw);
    t->addr_cycle = aw;
    ref.write_addr(*t, aw);
    return t;
  }
  TxnPtr read(int port, int id, uint64_t addr, int64_t ar, int len = 0) {
    TxnPtr t = make_read(map, port, id, addr, len, 6, kIncr);
    t->addr_cycle = ar;
    ref.read_addr(*t, ar);
    return t;
  }
  std::vector<std::string> beat(TxnPtr t, int n, const Line& data, int resp, int64_t cycle) {
    Report::get().capture(true);
    ref.read_beat(*t, n, data, resp, cycle);
    auto messages = Report::get().captured();
    Report::get().capture(false);
    return messages;
  }
};

Line mix_lines(const Line& low, const Line& high) {
  Line r;
  for (int k = 0; k < 64; k++) r.set_byte(k, k < 32 ? low.byte(k) : high.byte(k));
  return r;
}

void reference_model() {
  RefBench b;
  const uint64_t a = 0x1000;

  TxnPtr w1 = b.write(0, 1, a, 10);
  b.ref.write_resp(*w1, kOkay, 20);
  TxnPtr r1 = b.read(1, 4, a, 25);
  expect("ref: read after B returns the write", b.beat(r1, 0, w1->wdata[0], kOkay, 40), "");
  TxnPtr r1b = b.read(1, 4, a, 26);
  expect("ref: read after B rejects the old value", b.beat(r1b, 0, Line{}, kOkay, 41), "is 00");

  TxnPtr w2 = b.write(0, 2, a, 50);
  TxnPtr r2 = b.read(1, 5, a, 52);
  expect("ref: overlapping read may see the old value", b.beat(r2, 0, w1->wdata[0], kOkay, 60), "");
  TxnPtr r3 = b.read(1, 6, a, 53);
  expect("ref: overlapping read may see the new value", b.beat(r3, 0, w2->wdata[0], kOkay, 61), "");
  TxnPtr r4 = b.read(1, 7, a, 54);
  expect("ref: torn write is rejected", b.beat(r4, 0, mix_lines(w1->wdata[0], w2->wdata[0]), kOkay, 62),
         "part of write");
  TxnPtr r5 = b.read(2, 9, a, 55);
  TxnPtr r6 = b.read(2, 9, a, 56);
  expect("ref: same-ID read sees the new value", b.beat(r5, 0, w2->wdata[0], kOkay, 63), "");
  expect("ref: later same-ID read may not go back", b.beat(r6, 0, w1->wdata[0], kOkay, 64), "allowed");
  b.ref.write_resp(*w2, kOkay, 70);
  TxnPtr r7 = b.read(1, 4, a, 71);
  expect("ref: after the second B only its value", b.beat(r7, 0, w1->wdata[0], kOkay, 80), "allowed");

  // Two overlapping writes from different ports settle on one value
  TxnPtr w7 = b.write(0, 1, a + 192, 90);
  TxnPtr w8 = b.write(1, 1, a + 192, 91);
  b.ref.write_resp(*w7, kOkay, 95);
  b.ref.write_resp(*w8, kOkay, 96);
  TxnPtr r16 = b.read(2, 1, a + 192, 97);
  TxnPtr r17 = b.read(3, 2, a + 192, 98);
  TxnPtr r18 = b.read(3, 3, a + 192, 99);
  expect("ref: concurrent writes, first read sees one", b.beat(r16, 0, w8->wdata[0], kOkay, 105), "");
  expect("ref: concurrent writes, a later read sees the same", b.beat(r18, 0, w8->wdata[0], kOkay, 107), "");
  expect("ref: concurrent writes, a later read may not see the other", b.beat(r17, 0, w7->wdata[0], kOkay, 106),
         "allowed");

  // Writes with one ID from one port take effect in AW order
  TxnPtr w3 = b.write(3, 1, a + 64, 100);
  TxnPtr w4 = b.write(3, 1, a + 64, 101);
  b.ref.write_resp(*w3, kOkay, 110);
  TxnPtr r8 = b.read(1, 1, a + 64, 111);
  expect("ref: same-ID writes may still show the first", b.beat(r8, 0, w3->wdata[0], kOkay, 115), "");
  b.ref.write_resp(*w4, kOkay, 112);
  TxnPtr r9 = b.read(1, 1, a + 64, 113);
  expect("ref: same-ID writes end on the second", b.beat(r9, 0, w3->wdata[0], kOkay, 120), "allowed");

  // Partial strobes merge over the earlier value
  TxnPtr w5 = b.write(0, 1, a + 128, 130);
  b.ref.write_resp(*w5, kOkay, 131);
  TxnPtr w6 = b.write(0, 1, a + 128, 132, Strobe::kPartial);
  b.ref.write_resp(*w6, kOkay, 133);
  Line merged = w5->wdata[0];
  for (int k = 0; k < 64; k++)
    if ((w6->wstrb[0] >> k) & 1) merged.set_byte(k, w6->wdata[0].byte(k));
  TxnPtr r10 = b.read(0, 3, a + 128, 134);
  expect("ref: partial write merges", b.beat(r10, 0, merged, kOkay, 140), "");

  // Fill value of untouched lines and DECERR above the capacity
  TxnPtr r11 = b.read(0, 3, 0x40000000, 150);
  expect("ref: untouched line reads the fill", b.beat(r11, 0, Line{}, kOkay, 160), "");
  TxnPtr r12 = b.read(0, 3, uint64_t{1} << 31, 150);
  expect("ref: DECERR above the capacity", b.beat(r12, 0, Line{}, kDecErr, 160), "");
  TxnPtr r13 = b.read(0, 3, uint64_t{1} << 31, 150);
  expect("ref: OKAY above the capacity is wrong", b.beat(r13, 0, Line{}, kOkay, 160), "expected DECERR");
  TxnPtr r14 = b.read(0, 3, 0x40000000, 150);
  expect("ref: DECERR inside the capacity is wrong", b.beat(r14, 0, Line{}, kDecErr, 160), "inside the capacity");
  {
    TxnPtr w = b.write(0, 1, uint64_t{1} << 32, 170);
    Report::get().capture(true);
    b.ref.write_resp(*w, kOkay, 175);
    expect("ref: write above the capacity needs DECERR", Report::get().captured(), "expected DECERR");
    Report::get().capture(false);
  }
  TxnPtr r15 = b.read(0, 3, 0x40000000, 180);
  expect("ref: SLVERR needs uncorrectable reads", b.beat(r15, 0, Line{}, kSlvErr, 190), "SLVERR without");

  // Bursts, narrow and wrapping beats
  {
    TxnPtr t = make_read(b.map, 0, 0, 0x2038, 3, 3, kWrap);
    const bool ok = t->beats[0].addr == 0x2038 && t->beats[1].addr == 0x2020 && t->beats[3].addr == 0x2030 &&
                    t->beats[1].lane_lo == 32 && t->beats[1].lane_hi == 39;
    result("burst: WRAP addresses and lanes", ok);
    TxnPtr u = make_read(b.map, 0, 0, 0x3003, 2, 2, kIncr);
    const bool ok2 = u->beats[0].lane_lo == 3 && u->beats[0].lane_hi == 3 && u->beats[1].addr == 0x3004 &&
                     u->beats[2].lane_lo == 8 && u->beats[2].lane_hi == 11;
    result("burst: unaligned INCR lanes", ok2);
    TxnPtr v = make_read(b.map, 0, 0, 0x3005, 2, 3, kFixed);
    result("burst: FIXED repeats the address",
           v->beats[2].addr == 0x3005 && v->beats[2].lane_lo == 5 && v->beats[2].lane_hi == 7);
  }

  // Collection folds completed writes into the base
  b.ref.read_done(*r1, 40);
  for (auto& t : {r1b, r2, r3, r4, r5, r6, r7, r8, r9, r10, r11, r12, r13, r14, r15, r16, r17, r18})
    b.ref.read_done(*t, 200);
  b.ref.collect(1000);
  Line settled;
  uint64_t unknown = 1;
  result("ref: collection settles the line",
         b.ref.settled_line(a, settled, unknown) && settled == w2->wdata[0] && unknown == 0);
}

// SLVERR rules use the stack's read log
void reference_slverr() {
  RefBench b;
  DramAddr d;
  const uint64_t addr = 0x40000;
  b.map.decode(addr, d);
  StackModel& stack = d.pc == 0 ? b.s0 : b.s1;
  Rng rng(11);
  const Column data = random_column(rng);
  stack.poke(d.key(), data);
  stack.add_stuck(d.key(), 3, !data.data.bit(3));
  stack.add_stuck(d.key(), 9, !data.data.bit(9));
  Script s;
  s.row(kT, kAct, d.bank, d.row).col(kT + 7, kRd, d.bank, d.col).col(kT + 9, kRda, d.bank, d.col);
  run_stack(stack, s, kT + 60);

  TxnPtr r = b.read(0, 1, addr, kT - 10);
  expect("ref: SLVERR after two uncorrectable reads", b.beat(r, 0, Line{}, kSlvErr, kT + 40), "");
  TxnPtr q = b.read(0, 1, addr, kT - 10);
  expect("ref: OKAY after only uncorrectable reads", b.beat(q, 0, data.data, kOkay, kT + 40), "every PHY read");
  TxnPtr p = b.read(0, 1, addr, kT + 8);
  expect("ref: one uncorrectable read is not enough", b.beat(p, 0, Line{}, kSlvErr, kT + 40), "SLVERR without");
}

void address_map() {
  Rng rng(5);
  bool ok = true;
  for (int pcs : {1, 2, 4, 8})
    for (int granule = 0; granule <= 6; granule++)
      for (int order = 0; order < 2; order++)
        for (int x = 0; x < 2; x++) {
          MapCfg cfg;
          cfg.granule = granule;
          cfg.column_low = order;
          cfg.xor_en = x;
          AddrMap map(pcs, cfg);
          for (int n = 0; n < 2000; n++) {
            const uint64_t addr = rng.next() % map.span() & ~uint64_t{63};
            DramAddr d;
            ok &= map.decode(addr, d);
            ok &= map.encode(d) == addr;
          }
        }
  result("address map: every mode is a bijection", ok);

  AddrMap full(8, MapCfg{});
  DramAddr d;
  result("address map: full build uses all 33 bits",
         full.decode((uint64_t{1} << 33) - 64, d) && full.span() == uint64_t{1} << 33);
  AddrMap reduced(2, MapCfg{});
  result("address map: reduced build decodes bit 31 as DECERR",
         !reduced.decode(uint64_t{1} << 31, d) && reduced.decode((uint64_t{1} << 31) - 64, d));
  reduced.decode(0x40 * 3, d);
  result("address map: default order puts the column low", d.pc == 1 && d.bank == 0 && d.col == 1 && d.row == 0);
  MapCfg carve;
  carve.carve_k = 4;
  AddrMap cut(8, carve);
  const uint64_t edge = uint64_t(1020) << 23;
  result("address map: carve-out regions are DECERR",
         cut.decode(edge - 64, d) && !cut.decode(edge, d) && cut.capacity() == uint64_t(8) * 1020 << 20);
}


// Slave of one port: WREADY low until a set cycle, each B and R beat at a set cycle
struct BoundSlave {
  int64_t wready_from = 0;
  std::map<int64_t, int> b_at;
  std::map<int64_t, std::pair<int, bool>> r_at;

  // R beats of one burst, RLAST on the last
  void reads(int id, const std::vector<int64_t>& cycles) {
    for (size_t k = 0; k < cycles.size(); k++) r_at[cycles[k]] = {id, k + 1 == cycles.size()};
  }
};

// PHY update request of a PC, high from one cycle up to another
struct UpdateSpan {
  int pc;
  int64_t from;
  int64_t to;
};

// Managers of one or more ports with their slaves, the PCs' update requests and maintenance requests, and the
// writes of TIMING_APPLY
struct BoundRun {
  int num_ports = 2;
  int num_pcs = 2;
  std::vector<BoundSlave> slaves;
  std::vector<std::vector<TxnPtr>> bursts;
  std::vector<UpdateSpan> updates;
  std::multimap<int64_t, int> maint_at;
  std::multiset<int64_t> applies_at;
  int64_t end = 0;
};

std::vector<std::string> run_bound(const BoundRun& run) {
  AddrMap map(2, MapCfg{});
  StackModel s0(0, 1), s1(1, 1);
  RefModel ref(map, {&s0, &s1});
  UpdateRequests requests;
  std::array<int64_t, 8> maint{};
  int64_t applies = 0;
  std::vector<std::unique_ptr<AxiMaster>> masters;
  for (size_t p = 0; p < run.slaves.size(); p++) {
    masters.emplace_back(new AxiMaster(int(p), ref, 1));
    AxiMaster& m = *masters.back();
    m.num_ports = run.num_ports;
    m.num_pcs = run.num_pcs;
    m.requests_of = [&requests](int pc) { return requests.count(pc); };
    m.applies_of = [&applies] { return applies; };
    m.maint_of = [&maint](int pc) { return maint[size_t(pc)]; };
    m.beats_of = [&masters](int pc) {
      int64_t beats = 0;
      for (const auto& other : masters) beats += other->beats_outstanding(pc);
      return beats;
    };
    for (const TxnPtr& t : run.bursts[p]) m.submit(t);
  }

  Report::get().capture(true);
  for (int64_t cycle = 0; cycle <= run.end; cycle++) {
    for (size_t p = 0; p < masters.size(); p++) {
      const BoundSlave& slave = run.slaves[p];
      AxiIn in;
      AxiOut out;
      masters[p]->drive(cycle, in);
      out.awready = out.arready = true;
      out.wready = cycle >= slave.wready_from;
      if (auto b = slave.b_at.find(cycle); b != slave.b_at.end()) {
        out.bvalid = true;
        out.bid = b->second;
      }
      if (auto r = slave.r_at.find(cycle); r != slave.r_at.end()) {
        out.rvalid = true;
        out.rid = r->second.first;
        out.rlast = r->second.second;
      }
      masters[p]->sample(cycle, in, out);
    }
    for (auto& m : masters) m->start_counts(cycle);

    // Count this cycle's requests and TIMING_APPLY writes after the starts, as the environment does
    for (int pc = 0; pc < 8; pc++) {
      bool high = false;
      for (const UpdateSpan& span : run.updates) high |= span.pc == pc && cycle >= span.from && cycle < span.to;
      requests.sample(pc, high);
    }
    for (auto [at, last] = run.maint_at.equal_range(cycle); at != last; ++at) maint[size_t(at->second)]++;
    applies += int64_t(run.applies_at.count(cycle));
    for (auto& m : masters) m->check_bound(cycle);
    ref.collect(cycle);
  }
  auto messages = Report::get().captured();
  Report::get().capture(false);
  for (auto& m : masters)
    if (!m->idle()) messages.push_back("bursts still outstanding at the end");
  return messages;
}

// One port's bursts against one slave
BoundRun one_port(int num_ports, const std::vector<TxnPtr>& bursts, const BoundSlave& slave, int64_t end) {
  BoundRun run;
  run.num_ports = num_ports;
  run.slaves = {slave};
  run.bursts = {bursts};
  run.end = end;
  return run;
}

std::string at_cycle(const char* what, int64_t cycle) { return std::string(what) + " " + std::to_string(cycle); }

// Each case works the bound out from the interface chapter (Completion bound) for the cycles at which the
// manager's handshakes fall: one AR and one AW per cycle from cycle 0, and W from the cycle after its AW. The
// default map sends even lines to PC 0 and odd lines to PC 1. With 2 ports and 2 PCs an own beat counts for
// 3 lines of other ports. Each case passes at its bound and fails one cycle later.
void completion_bound() {
  AddrMap map(2, MapCfg{});
  Rng rng(9);
  DramAddr pc_check;
  result("bound: line 0 and line 2 on PC 0, line 1 on PC 1",
         map.decode(0x0, pc_check) && pc_check.pc == 0 && map.decode(0x80, pc_check) && pc_check.pc == 0 &&
             map.decode(0x40, pc_check) && pc_check.pc == 1);

  // Beats of every port on the burst's PC: port 1's 4-beat read counts once, the burst's own beat counts
  // once more for each of the 3 lines of other ports
  {
    const int64_t bound = 8192 + 256 * 1 + 512 * (1 + 4) + 512 * 3 * 1;
    for (const int64_t r : {bound, bound + 1}) {
      BoundRun run;
      run.slaves.resize(2);
      run.slaves[0].reads(1, {r});
      run.slaves[1].reads(1, {r + 10, r + 11, r + 12, r + 13});
      run.bursts = {{make_read(map, 0, 1, 0x0, 0, 6, kIncr)}, {make_read(map, 1, 1, 0x80, 3, 4, kIncr)}};
      run.end = r + 100;
      expect(at_cycle("bound: read beside another port's 4 beats on its PC, R at cycle", r), run_bound(run),
             r > bound ? at_cycle("completed", bound + 1) + " cycles after its AR handshake at cycle 0, past the "
                                                             "completion bound of " + std::to_string(bound)
                       : "");
    }
  }

  // Beats of the own port, in both directions, count once more for each of the 15 lines of other ports with
  // 8 ports and 2 PCs
  {
    const int64_t bound = 8192 + 256 * 1 + 512 * (1 + 4) + 512 * (8 * 2 - 1) * (1 + 4);
    for (const int64_t r : {bound, bound + 1}) {
      BoundSlave slave;
      slave.b_at[200] = 3;
      slave.reads(1, {r});
      const TxnPtr write = make_write(map, rng, 0, 3, 0x100, 3, 4, kIncr, Strobe::kFull);
      const TxnPtr read = make_read(map, 0, 1, 0x0, 0, 6, kIncr);
      expect(at_cycle("bound: read beside its port's 4-beat write with 8 ports, R at cycle", r),
             run_bound(one_port(8, {write, read}, slave, r + 100)),
             r > bound ? at_cycle("completed", bound + 1) + " cycles after its AR handshake" : "");
    }
  }

  // An older write of the port on PC 1 adds PC 1 to a write on PC 0, whose manager count starts at its AW
  // at cycle 1. Both beats count, and so do the update request at cycle 100 and the maintenance request at
  // 200 on PC 1 and the request held from 400 to 1,400 on PC 0. The request raised on PC 1 at cycle 0 and
  // those on PCs that no burst uses do not.
  {
    const int64_t start = 1;
    const int64_t bound = 8192 + 256 * 1 + 512 * 2 + 512 * 3 * 2 + 3072 * 2 + 64 * 1;
    for (const int64_t b : {start + bound, start + bound + 1}) {
      BoundSlave slave;
      slave.b_at[50] = 1;
      slave.b_at[b] = 2;
      BoundRun run = one_port(2, {make_write(map, rng, 0, 1, 0x40, 0, 6, kIncr, Strobe::kFull),
                                  make_write(map, rng, 0, 2, 0x0, 0, 6, kIncr, Strobe::kFull)},
                              slave, b + 100);
      run.updates = {{1, 0, 20}, {1, 100, 150}, {5, 300, 350}, {0, 400, 1400}};
      run.maint_at = {{200, 1}, {250, 6}};
      expect(at_cycle("bound: write with the port's older write on another PC, B at cycle", b), run_bound(run),
             b > start + bound ? at_cycle("completed", bound + 1) + " cycles after its AW handshake at cycle 1" : "");
    }
  }

  // A request dropped after 40 cycles is abandoned and counts like one held for 900 cycles. Each is one
  // rising edge of the request, and the request on PC 1 is not on the read's PC.
  {
    const int64_t bound = 8192 + 256 * 1 + 512 * 1 + 512 * 3 * 1 + 3072 * 2;
    for (const int64_t r : {bound, bound + 1}) {
      BoundSlave slave;
      slave.reads(1, {r});
      BoundRun run = one_port(2, {make_read(map, 0, 1, 0x0, 0, 6, kIncr)}, slave, r + 100);
      run.updates = {{0, 100, 140}, {1, 200, 300}, {0, 2000, 2900}};
      expect(at_cycle("bound: read with an abandoned and an acknowledged update request on its PC, R at cycle", r),
             run_bound(run), r > bound ? at_cycle("completed", bound + 1) + " cycles after its AR handshake" : "");
    }
  }

  // TIMING_APPLY counts on every PC, and a write in the start cycle counts as after the start
  {
    const int64_t bound = 8192 + 256 * 1 + 512 * 1 + 512 * 3 * 1 + 4096 * 2;
    for (const int64_t r : {bound, bound + 1}) {
      BoundSlave slave;
      slave.reads(1, {r});
      BoundRun run = one_port(2, {make_read(map, 0, 1, 0x40, 0, 6, kIncr)}, slave, r + 100);
      run.applies_at = {0, 3000};
      expect(at_cycle("bound: read on PC 1 with TIMING_APPLY written at cycles 0 and 3000, R at cycle", r),
             run_bound(run), r > bound ? at_cycle("completed", bound + 1) + " cycles after its AR handshake" : "");
    }
  }

  // R held by a burst of another ID from its first beat to its last, gap included, delays the read by 7 cycles
  {
    const int64_t bound = 8192 + 256 * 1 + 512 * 1 + 512 * 3 * 1 + (1006 - 1000 + 1);
    for (const int64_t r : {bound, bound + 1}) {
      BoundSlave slave;
      slave.reads(1, {1000, 1001, 1005, 1006});
      slave.reads(2, {r});
      const TxnPtr waiting = make_read(map, 0, 2, 0x0, 0, 6, kIncr);
      const TxnPtr holding = make_read(map, 0, 1, 0x80, 3, 4, kIncr);
      expect(at_cycle("bound: read behind a 4-beat read with a gap on R, R at cycle", r),
             run_bound(one_port(2, {waiting, holding}, slave, r + 100)),
             r > bound ? at_cycle("completed", bound + 1) + " cycles after its AR handshake" : "");
    }
  }

  // A same-ID read counted from the older read's last beat at cycle 100, where only its own beat is
  // outstanding, which is stricter here than the count from its AR handshake. The older beat in the start
  // cycle holds R.
  {
    const int64_t start = 100;
    const int64_t bound = 8192 + 256 * 1 + 512 * 1 + 512 * 3 * 1 + 1;
    for (const int64_t r : {start + bound, start + bound + 1}) {
      BoundSlave slave;
      slave.reads(1, {97, 98, 99, 100});
      slave.reads(1, {r});
      const TxnPtr older = make_read(map, 0, 1, 0x80, 3, 4, kIncr);
      const TxnPtr younger = make_read(map, 0, 1, 0x0, 0, 6, kIncr);
      expect(at_cycle("bound: same-ID read after a 4-beat read that ends at cycle 100, R at cycle", r),
             run_bound(one_port(2, {older, younger}, slave, r + 100)),
             r > start + bound ? at_cycle("completed", bound + 1) +
                                     " cycles after the completion of the older burst of its ID at cycle 100"
                               : "");
    }
  }

  // A same-ID read counted from its AR handshake at cycle 1, which is stricter here than the chapter's start
  // at the older read's beat at 5000. The older read on PC 0 widens the PCs and holds R for one cycle.
  {
    const int64_t start = 1;
    const int64_t bound = 8192 + 256 * 1 + 512 * 2 + 512 * 3 * 2 + 1;
    for (const int64_t r : {start + bound, start + bound + 1}) {
      BoundSlave slave;
      slave.reads(1, {5000});
      slave.reads(1, {r});
      const TxnPtr older = make_read(map, 0, 1, 0x8000, 0, 6, kIncr);
      const TxnPtr younger = make_read(map, 0, 1, 0x8040, 0, 6, kIncr);
      expect(at_cycle("bound: same-ID read returned at cycle", r) + ", the older one at 5000",
             run_bound(one_port(2, {older, younger}, slave, r + 100)),
             r > start + bound ? at_cycle("completed", bound + 1) + " cycles after its AR handshake at cycle 1" : "");
    }
  }

  // A same-ID write counted from its last W beat at cycle 2, before the older write's B at 5000
  {
    const int64_t start = 2;
    const int64_t bound = 8192 + 256 * 1 + 512 * 2 + 512 * 3 * 2;
    for (const int64_t b : {start + bound, start + bound + 1}) {
      BoundSlave slave;
      slave.b_at[5000] = 2;
      slave.b_at[b] = 2;
      const TxnPtr older = make_write(map, rng, 0, 2, 0x10000, 0, 6, kIncr, Strobe::kFull);
      const TxnPtr younger = make_write(map, rng, 0, 2, 0x10040, 0, 6, kIncr, Strobe::kFull);
      expect(at_cycle("bound: same-ID write answered at cycle", b) + ", the older one at 5000",
             run_bound(one_port(2, {older, younger}, slave, b + 100)),
             b > start + bound ? at_cycle("completed", bound + 1) + " cycles after its last W beat at cycle 2" : "");
    }
  }

  // W held back by the port does not move the manager's count of a write from its AW handshake
  const int64_t single = 8192 + 256 * 1 + 512 * 1 + 512 * 3 * 1;
  for (const int64_t b : {single, single + 1}) {
    BoundSlave slave;
    slave.wready_from = 8000;
    slave.b_at[b] = 2;
    const TxnPtr w = make_write(map, rng, 0, 2, 0x4000, 0, 6, kIncr, Strobe::kFull);
    expect(at_cycle("bound: write with W held back to cycle 8000, B at cycle", b),
           run_bound(one_port(2, {w}, slave, single + 100)),
           b > single ? at_cycle("completed", single + 1) + " cycles after its AW handshake at cycle 0" : "");
  }

  // The chapter's count of a write starts at its last W beat at cycle 2000, after port 1's 16 beats on the
  // same PC have returned, which is stricter here than the manager's count from the AW handshake
  {
    const int64_t start = 2000;
    for (const int64_t b : {start + single, start + single + 1}) {
      BoundRun run;
      run.slaves.resize(2);
      run.slaves[0].wready_from = start;
      run.slaves[0].b_at[b] = 2;
      std::vector<int64_t> beats;
      for (int64_t n = 0; n < 16; n++) beats.push_back(1000 + n);
      run.slaves[1].reads(1, beats);
      run.bursts = {{make_write(map, rng, 0, 2, 0x0, 0, 6, kIncr, Strobe::kFull)},
                    {make_read(map, 1, 1, 0x80, 15, 2, kIncr)}};
      run.end = b + 100;
      expect(at_cycle("bound: write with W held back to cycle 2000 beside another port's 16 beats, B at cycle", b),
             run_bound(run),
             b > start + single ? at_cycle("completed", single + 1) + " cycles after its last W beat at cycle 2000"
                                : "");
    }
  }

  // Report a write whose B never comes once its bound has passed
  BoundSlave silent;
  const TxnPtr lost = make_write(map, rng, 0, 3, 0xC000, 0, 6, kIncr, Strobe::kFull);
  const auto messages = run_bound(one_port(2, {lost}, silent, single + 10));
  expect("bound: write without B", messages, at_cycle("not complete", single + 1) + " cycles after its AW");
}

// Behavioural slave: a legal controller with reordering across IDs, or one with a planted fault
enum class Fault { kNone, kEarlyB, kSameIdReorder, kIgnoreStrobe };

class BehaviouralSlave {
 public:
  BehaviouralSlave(const AddrMap& map, std::unordered_map<uint64_t, Line>& memory, uint64_t seed, Fault fault)
      : map_(map), memory_(memory), rng_(seed), fault_(fault) {}

  void drive(AxiOut& out) {
    out = AxiOut{};
    out.awready = rng_.chance(0.7);
    out.wready = rng_.chance(0.7);
    out.arready = rng_.chance(0.7);

    // B in completion order
    if (!bq_.empty() && bq_.front().ready <= cycle_) {
      out.bvalid = true;
      out.bid = bq_.front().id;
      out.bresp = bq_.front().resp;
    }

    // R: whole bursts, a random ready ID first
    if (!burst_) {
      std::vector<int> ready;
      for (auto& [id, list] : reads_)
        if (!list.empty() && list.front().ready <= cycle_) ready.push_back(id);
      if (!ready.empty()) {
        const int id = ready[rng_.range(0, int64_t(ready.size()) - 1)];
        auto& list = reads_[id];
        const size_t pick = fault_ == Fault::kSameIdReorder ? size_t(rng_.range(0, int64_t(list.size()) - 1)) : 0;
        current_ = list[pick].txn;
        list.erase(list.begin() + int64_t(pick));
        burst_ = true;
        beat_ = 0;
      }
    }
    if (burst_) {
      const Beat& b = current_.beats[beat_];
      out.rvalid = true;
      out.rid = current_.id;
      out.rlast = beat_ == current_.len;
      out.rresp = b.inside ? kOkay : kDecErr;
      if (b.inside) out.rdata = memory_[b.line];
    }
  }

  void sample(const AxiIn& in, const AxiOut& out) {
    if (in.awvalid && out.awready) {
      Txn t;
      t.id = in.awid;
      t.addr = in.awaddr;
      t.len = in.awlen;
      t.size = in.awsize;
      t.burst = in.awburst;
      plan_beats(t, map_);
      aw_.push_back(t);
    }
    if (in.wvalid && out.wready) w_.push_back({*in.wdata, in.wstrb});
    if (in.arvalid && out.arready) {
      Txn t;
      t.id = in.arid;
      t.addr = in.araddr;
      t.len = in.arlen;
      t.size = in.arsize;
      t.burst = in.arburst;
      plan_beats(t, map_);
      t.done_cycle = cycle_ + rng_.range(3, 40);
      reads_[t.id].push_back(Pending{t, t.done_cycle});
    }
    if (out.bvalid && in.bready) bq_.pop_front();
    if (out.rvalid && in.rready && ++beat_ > current_.len) burst_ = false;

    // Perform a write once all its beats are in, then answer B
    while (!aw_.empty() && int(w_.size()) >= aw_.front().len + 1) {
      Txn& t = aw_.front();
      bool outside = false;
      std::vector<std::pair<Line, uint64_t>> beats(w_.begin(), w_.begin() + t.len + 1);
      w_.erase(w_.begin(), w_.begin() + t.len + 1);
      for (int n = 0; n <= t.len; n++) {
        const Beat& b = t.beats[n];
        if (!b.inside) {
          outside = true;
          continue;
        }
        const uint64_t mask = fault_ == Fault::kIgnoreStrobe ? b.lanes() : beats[n].second & b.lanes();
        if (fault_ == Fault::kEarlyB) late_.push_back({cycle_ + 200, b.line, beats[n].first, mask});
        else apply(b.line, beats[n].first, mask);
      }
      bq_.push_back(Response{t.id, outside ? kDecErr : kOkay, cycle_ + rng_.range(1, 20)});
      aw_.pop_front();
    }
    while (!late_.empty() && late_.front().cycle <= cycle_) {
      apply(late_.front().line, late_.front().data, late_.front().mask);
      late_.pop_front();
    }
    cycle_++;
  }

 private:
  struct Pending {
    Txn txn;
    int64_t ready;
  };
  struct Response {
    int id;
    int resp;
    int64_t ready;
  };
  struct Late {
    int64_t cycle;
    uint64_t line;
    Line data;
    uint64_t mask;
  };

  void apply(uint64_t line, const Line& data, uint64_t mask) {
    Line& stored = memory_[line];
    for (int k = 0; k < 64; k++)
      if ((mask >> k) & 1) stored.set_byte(k, data.byte(k));
  }

  const AddrMap& map_;
  std::unordered_map<uint64_t, Line>& memory_;
  Rng rng_;
  Fault fault_;
  int64_t cycle_ = 0;
  std::deque<Txn> aw_;
  std::deque<std::pair<Line, uint64_t>> w_;
  std::deque<Response> bq_;
  std::deque<Late> late_;
  std::map<int, std::deque<Pending>> reads_;
  Txn current_;
  bool burst_ = false;
  int beat_ = 0;
};

// Random traffic from two masters into behavioural slaves; returns the failures the model reported
long harness_run(Fault fault, uint64_t seed, int64_t* beats) {
  AddrMap map(2, MapCfg{});
  StackModel s0(0, 1), s1(1, 1);
  RefModel ref(map, {&s0, &s1});
  std::unordered_map<uint64_t, Line> memory;
  Rng rng(seed);
  std::vector<std::unique_ptr<AxiMaster>> masters;
  std::vector<std::unique_ptr<BehaviouralSlave>> slaves;
  std::vector<uint64_t> hot;
  for (int k = 0; k < 12; k++) hot.push_back(uint64_t(rng.range(0, 1 << 20)) * 64);
  for (int p = 0; p < 2; p++) {
    masters.emplace_back(new AxiMaster(p, ref, seed));
    slaves.emplace_back(new BehaviouralSlave(map, memory, seed * 3 + p, fault));
    masters[p]->num_ports = 2;
    masters[p]->num_pcs = 2;
    masters[p]->beats_of = [&masters](int pc) {
      int64_t beats = 0;
      for (const auto& other : masters) beats += other->beats_outstanding(pc);
      return beats;
    };
    MasterCfg& c = masters[p]->cfg;
    c.rready = 0.7;
    c.bready = 0.7;
    c.w_ahead = 2;
    c.aw_delay = 6;
    auto left = std::make_shared<int>(1500);
    masters[p]->generator = [&map, &rng, &hot, left](AxiMaster& m) {
      while (*left > 0 && m.queued() < 4) {
        const int burst = int(rng.range(0, 3));
        const int size = rng.chance(0.3) ? int(rng.range(0, 5)) : 6;
        const uint64_t bytes = uint64_t{1} << size;
        int len = burst == kWrap ? (2 << rng.range(0, 3)) - 1 : int(rng.range(0, 7));
        uint64_t addr = rng.chance(0.6) ? hot[rng.range(0, 11)] : uint64_t(rng.range(0, (1ll << 25) - 1)) * 64;
        if (rng.chance(0.05)) addr |= uint64_t{1} << 31;
        addr += burst == kWrap ? (rng.range(0, 63) & ~int64_t(bytes - 1)) : rng.range(0, 63);
        if (burst != kFixed && burst != kWrap) {
          const uint64_t aligned = addr & ~(bytes - 1);
          len = std::min(len, int((4096 - (aligned & 4095)) / bytes) - 1);
        }
        TxnPtr t = rng.chance(0.5) ? make_write(map, rng, m.port(), int(rng.range(0, 3)), addr, len, size, burst,
                                                Strobe::kMixed)
                                   : make_read(map, m.port(), int(rng.range(0, 3)), addr, len, size, burst);
        m.submit(t);
        --*left;
      }
    };
  }
  Report::get().capture(true);
  for (int64_t cycle = 0; cycle < 400000; cycle++) {
    bool idle = cycle > 10;
    for (int p = 0; p < 2; p++) {
      AxiIn in;
      AxiOut out;
      masters[p]->drive(cycle, in);
      slaves[p]->drive(out);
      masters[p]->sample(cycle, in, out);
      slaves[p]->sample(in, out);
      idle &= masters[p]->idle();
    }
    for (auto& m : masters) m->start_counts(cycle);
    ref.collect(cycle);
    if (idle) break;
  }
  const long failures = long(Report::get().captured().size());
  if (fault == Fault::kNone && failures)
    for (size_t k = 0; k < std::min<size_t>(5, Report::get().captured().size()); k++)
      std::printf("      %s\n", Report::get().captured()[k].c_str());
  Report::get().capture(false);
  *beats = 0;
  for (auto& m : masters) *beats += m->beats_read();
  bool idle = true;
  for (auto& m : masters) idle &= m->idle();
  return idle ? failures : failures + 1;
}

void harness_loop() {
  for (uint64_t seed = 1; seed <= 3; seed++) {
    int64_t beats = 0;
    const long failures = harness_run(Fault::kNone, seed, &beats);
    result("harness: random traffic into a legal behavioural slave, seed " + std::to_string(seed),
           failures == 0 && beats > 1000, std::to_string(beats) + " R beats, " + std::to_string(failures) + " failures");
  }
  const std::pair<Fault, const char*> faults[3] = {{Fault::kEarlyB, "answers B before the write lands"},
                                                   {Fault::kSameIdReorder, "reorders reads of one ID"},
                                                   {Fault::kIgnoreStrobe, "writes bytes without strobes"}};
  for (const auto& [fault, what] : faults) {
    int64_t beats = 0;
    const long failures = harness_run(fault, 1, &beats);
    result(std::string("harness: a slave that ") + what + " is caught", failures > 0,
           std::to_string(failures) + " failures");
  }
}

}  // namespace

int main() {
  std::printf("self-test: address map\n");
  address_map();
  std::printf("self-test: timing rules\n");
  timing_rules();
  std::printf("self-test: init sequence\n");
  init_rules();
  std::printf("self-test: refresh deadline\n");
  refresh_rules();
  std::printf("self-test: PHY update\n");
  phy_update_rules();
  std::printf("self-test: timing change\n");
  param_change_rules();
  std::printf("self-test: stack model\n");
  stack_model();
  std::printf("self-test: reference model\n");
  reference_model();
  reference_slverr();
  std::printf("self-test: completion bound\n");
  completion_bound();
  std::printf("self-test: harness loop\n");
  harness_loop();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
