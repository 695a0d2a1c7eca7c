// Stack timing model and checker for the PC benches

localparam longint NEVER = -1000000;

longint cycle_now;
bit [NUM_BANKS-1:0] bank_open;
longint act_at[NUM_BANKS];
longint pre_at[NUM_BANKS];
longint rd_at[NUM_BANKS];
longint wr_at[NUM_BANKS];
longint refpb_at[NUM_BANKS];
longint ap_at[NUM_BANKS];
longint sid_refpb_at[NUM_SIDS];
longint sid_act_at[NUM_SIDS];
longint sid_faw_at[NUM_SIDS][4];
longint group_act_at[NUM_GROUPS];
longint group_col_at[NUM_GROUPS];
longint group_wr_at[NUM_GROUPS];
longint col_at;
longint wr_any_at;
longint rd_any_at;
longint refab_at;
longint pde_at;
longint pdx_at;
longint sre_at;
longint srx_at;
longint ap_close_last;
bit in_pd;
bit in_sr;
bit debt_frozen;
longint debt_scaled[NUM_BANKS];
longint debt_peak;
int model_errors;
int refpb_count;
int refab_count;

// Timing set as signed integers, so that sums with NEVER stay signed
longint t_rcd;
longint t_rp;
longint t_ras;
longint t_rc;
longint t_rrd_s;
longint t_rrd_l;
longint t_faw;
longint t_ccd_s;
longint t_ccd_l;
longint t_wtr_s;
longint t_wtr_l;
longint t_rtw;
longint t_wr;
longint t_rtp;
longint t_refi;
longint t_rfcab;
longint t_rfcpb;
longint t_rrefd;
longint t_xp;
longint t_xs;
longint t_wl;
longint t_rl;

function automatic void model_params();
  t_rcd = longint'(tp.rcd);
  t_rp = longint'(tp.rp);
  t_ras = longint'(tp.ras);
  t_rc = longint'(tp.rc);
  t_rrd_s = longint'(tp.rrd_s);
  t_rrd_l = longint'(tp.rrd_l);
  t_faw = longint'(tp.faw);
  t_ccd_s = longint'(tp.ccd_s);
  t_ccd_l = longint'(tp.ccd_l);
  t_wtr_s = longint'(tp.wtr_s);
  t_wtr_l = longint'(tp.wtr_l);
  t_rtw = longint'(tp.rtw);
  t_wr = longint'(tp.wr);
  t_rtp = longint'(tp.rtp);
  t_refi = longint'(tp.refi);
  t_rfcab = longint'(tp.rfcab);
  t_rfcpb = longint'(tp.rfcpb);
  t_rrefd = longint'(tp.rrefd);
  t_xp = longint'(tp.xp);
  t_xs = longint'(tp.xs);
  t_wl = longint'(tp.wl);
  t_rl = longint'(tp.rl);
endfunction

function automatic void model_reset();
  model_params();
  cycle_now = 0;
  bank_open = '0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    act_at[b] = NEVER;
    pre_at[b] = NEVER;
    rd_at[b] = NEVER;
    wr_at[b] = NEVER;
    refpb_at[b] = NEVER;
    ap_at[b] = NEVER;
    debt_scaled[b] = 0;
  end
  for (int s = 0; s < NUM_SIDS; s++) begin
    sid_refpb_at[s] = NEVER;
    sid_act_at[s]   = NEVER;
    for (int k = 0; k < 4; k++) sid_faw_at[s][k] = NEVER;
  end
  for (int g = 0; g < NUM_GROUPS; g++) begin
    group_act_at[g] = NEVER;
    group_col_at[g] = NEVER;
    group_wr_at[g]  = NEVER;
  end
  col_at = NEVER;
  wr_any_at = NEVER;
  rd_any_at = NEVER;
  refab_at = NEVER;
  pde_at = NEVER;
  pdx_at = NEVER;
  sre_at = NEVER;
  srx_at = NEVER;
  ap_close_last = NEVER;
  in_pd = 0;
  in_sr = 0;
  debt_frozen = 0;
  debt_peak = 0;
  model_errors = 0;
  refpb_count = 0;
  refab_count = 0;
endfunction

function automatic int sid_of(int bank);
  return bank / (NUM_BANKS / NUM_SIDS);
endfunction

function automatic int group_of(int bank);
  return bank / BANKS_PER_BG;
endfunction

function automatic longint maxl(longint a, longint b);
  return (a > b) ? a : b;
endfunction

// Earliest cycle at which any command but NOP may issue
function automatic longint any_ready();
  longint t;
  t = maxl(refab_at + t_rfcab, pdx_at + t_xp);
  t = maxl(t, srx_at + t_xs);
  return t;
endfunction

function automatic bit low_power();
  return in_pd || in_sr;
endfunction

function automatic bit can_act(int b, longint t);
  int s;
  int g;
  s = sid_of(b);
  g = group_of(b);
  if (low_power() || bank_open[b]) return 0;
  if (t < any_ready()) return 0;
  if (t < pre_at[b] + t_rp || t < act_at[b] + t_rc || t < refpb_at[b] + t_rfcpb) return 0;
  if (t < sid_refpb_at[s] + t_rrefd) return 0;
  if (t < group_act_at[g] + t_rrd_l || t < sid_act_at[s] + t_rrd_s) return 0;
  if (t < sid_faw_at[s][3] + t_faw) return 0;
  return 1;
endfunction

// Name the first rule that keeps an ACT from bank b in cycle t
function automatic string act_rule(int b, longint t);
  int s;
  int g;
  s = sid_of(b);
  g = group_of(b);
  if (low_power()) return "power-down or self-refresh";
  if (bank_open[b]) return "bank open";
  if (t < any_ready()) return "tRFCab, tXP or tXS";
  if (t < pre_at[b] + t_rp) return $sformatf("tRP after PRE at %0d", pre_at[b]);
  if (t < act_at[b] + t_rc) return $sformatf("tRC after ACT at %0d", act_at[b]);
  if (t < refpb_at[b] + t_rfcpb) return $sformatf("tRFCpb after REFPB at %0d", refpb_at[b]);
  if (t < sid_refpb_at[s] + t_rrefd) return $sformatf("tRREFD after REFPB at %0d", sid_refpb_at[s]);
  if (t < group_act_at[g] + t_rrd_l) return $sformatf("tRRD_L after ACT at %0d", group_act_at[g]);
  if (t < sid_act_at[s] + t_rrd_s) return $sformatf("tRRD_S after ACT at %0d", sid_act_at[s]);
  return $sformatf("tFAW after ACT at %0d", sid_faw_at[s][3]);
endfunction

function automatic longint earliest_pre(int b);
  longint t;
  t = maxl(act_at[b] + t_ras, rd_at[b] + t_rtp);
  return maxl(t, wr_at[b] + t_wl + 1 + t_wr);
endfunction

function automatic bit can_pre(int b, longint t);
  if (low_power() || !bank_open[b] || ap_at[b] != NEVER || t < any_ready()) return 0;
  if (t < act_at[b] + t_ras || t < rd_at[b] + t_rtp) return 0;
  if (t < wr_at[b] + t_wl + 1 + t_wr) return 0;
  return 1;
endfunction

function automatic bit can_prea(longint t);
  if (low_power() || t < any_ready()) return 0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (bank_open[b] && !can_pre(b, t)) return 0;
    if (ap_at[b] != NEVER) return 0;
  end
  return 1;
endfunction

function automatic bit closed_settled(longint t);
  if (bank_open != '0) return 0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    if (t < pre_at[b] + t_rp) return 0;
  end
  return 1;
endfunction

function automatic bit can_refpb(int b, longint t);
  if (low_power() || bank_open[b] || t < any_ready()) return 0;
  if (t < pre_at[b] + t_rp || t < refpb_at[b] + t_rfcpb) return 0;
  if (t < sid_refpb_at[sid_of(b)] + t_rrefd) return 0;
  return 1;
endfunction

function automatic bit can_refab(longint t);
  if (low_power() || t < any_ready()) return 0;
  return closed_settled(t);
endfunction

function automatic bit can_col(int b, bit write, longint t);
  int g;
  g = group_of(b);
  if (low_power() || !bank_open[b] || ap_at[b] != NEVER || t < any_ready()) return 0;
  if (t < act_at[b] + t_rcd) return 0;
  if (t < group_col_at[g] + t_ccd_l || t < col_at + t_ccd_s) return 0;
  if (!write && t < group_wr_at[g] + t_wl + 1 + t_wtr_l) return 0;
  if (!write && t < wr_any_at + t_wl + 1 + t_wtr_s) return 0;
  if (write && t < rd_any_at + t_rl + 1 + t_rtw - t_wl) return 0;
  return 1;
endfunction

function automatic bit can_pde(longint t);
  if (low_power() || t < any_ready()) return 0;
  return closed_settled(t);
endfunction

function automatic bit can_sre(longint t);
  if (low_power() || t < any_ready()) return 0;
  return closed_settled(t);
endfunction

function automatic bit can_pdx(longint t);
  return in_pd && t >= pde_at + t_xp;
endfunction

function automatic bit can_srx(longint t);
  return in_sr && t >= sre_at + T_CKESR;
endfunction

// Close the banks whose auto-precharge has taken effect by cycle t, at the first legal PRE
function automatic void resolve_ap(longint t);
  for (int k = 0; k < NUM_BANKS; k++) begin
    if (ap_at[k] != NEVER && t >= ap_at[k]) begin
      bank_open[k] = 0;
      pre_at[k] = ap_at[k];
      ap_close_last = maxl(ap_close_last, ap_at[k]);
      ap_at[k] = NEVER;
    end
  end
endfunction

// Readiness that lk_timing would present in cycle t
function automatic tim_status_t status_at(longint t);
  tim_status_t st;
  resolve_ap(t);
  st = '0;
  for (int b = 0; b < NUM_BANKS; b++) begin
    st.open[b] = bank_open[b];
    st.act_ok[b] = can_act(b, t);
    st.pre_ok[b] = can_pre(b, t);
    st.rd_ok[b] = can_col(b, 0, t);
    st.wr_ok[b] = can_col(b, 1, t);
    st.refpb_ok[b] = can_refpb(b, t);
  end
  st.prea_ok = can_prea(t);
  st.refab_ok = can_refab(t);
  st.pde_ok = can_pde(t);
  st.pdx_ok = can_pdx(t);
  st.sre_ok = can_sre(t);
  st.srx_ok = can_srx(t);
  st.idle = (bank_open == '0);
  return st;
endfunction

// Stop at the first failure under +stop_on_fail, which mutant runs pass
function automatic void stop_here();
  if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
endfunction

function automatic void model_error(string what);
  model_errors++;
  if (model_errors <= 10) $display("  model: cycle %0d: %s", cycle_now, what);
endfunction

// Check and apply the commands of the current cycle, then advance the debts
function automatic void model_step(row_cmd_t row, col_cmd_t col);
  longint t;
  int b;
  int rate;
  model_params();
  t = cycle_now;
  resolve_ap(t);
  b = row.bank;
  unique case (row.cmd)
    ROW_NOP: ;
    ROW_ACT: begin
      if (!can_act(b, t)) model_error($sformatf("illegal ACT bank %0d (%s)", b, act_rule(b, t)));
      bank_open[b] = 1;
      act_at[b] = t;
      sid_act_at[sid_of(b)] = t;
      group_act_at[group_of(b)] = t;
      for (int k = 3; k > 0; k--) sid_faw_at[sid_of(b)][k] = sid_faw_at[sid_of(b)][k-1];
      sid_faw_at[sid_of(b)][0] = t;
    end
    ROW_PRE: begin
      if (!can_pre(b, t)) model_error($sformatf("illegal PRE bank %0d", b));
      bank_open[b] = 0;
      pre_at[b] = t;
    end
    ROW_PREA: begin
      if (!can_prea(t)) model_error("illegal PREA");
      for (int k = 0; k < NUM_BANKS; k++) pre_at[k] = t;
      bank_open = '0;
    end
    ROW_REFPB: begin
      if (!can_refpb(b, t)) model_error($sformatf("illegal REFPB bank %0d", b));
      refpb_at[b] = t;
      sid_refpb_at[sid_of(b)] = t;
      debt_scaled[b] -= t_refi;
      refpb_count++;
    end
    ROW_REFAB: begin
      if (!can_refab(t)) model_error("illegal REFAB");
      refab_at = t;
      for (int k = 0; k < NUM_BANKS; k++) debt_scaled[k] -= t_refi;
      refab_count++;
    end
    ROW_PDE: begin
      if (!can_pde(t)) model_error("illegal PDE");
      in_pd  = 1;
      pde_at = t;
    end
    ROW_PDX: begin
      if (!can_pdx(t)) model_error("illegal PDX");
      in_pd  = 0;
      pdx_at = t;
    end
    ROW_SRE: begin
      if (!can_sre(t)) model_error("illegal SRE");
      in_sr  = 1;
      sre_at = t;
    end
    ROW_SRX: begin
      if (!can_srx(t)) model_error("illegal SRX");
      in_sr  = 0;
      srx_at = t;
    end
    ROW_MRS: begin
      if (bank_open != '0 || low_power()) model_error("MRS with banks open");
    end
    default: model_error($sformatf("unexpected row command %0d", row.cmd));
  endcase

  if (col.cmd != COL_NOP) begin
    b = col.bank;
    if (!can_col(b, col.cmd inside {COL_WR, COL_WRA}, t))
      model_error($sformatf("illegal column bank %0d", b));
    if (row.cmd != ROW_NOP && row.bank == col.bank && row.cmd != ROW_ACT)
      model_error($sformatf("row and column command to bank %0d in one cycle", b));
    col_at = t;
    group_col_at[group_of(b)] = t;
    if (col.cmd inside {COL_WR, COL_WRA}) begin
      wr_at[b] = t;
      wr_any_at = t;
      group_wr_at[group_of(b)] = t;
    end else begin
      rd_at[b]  = t;
      rd_any_at = t;
    end
    if (col.cmd inside {COL_RDA, COL_WRA}) ap_at[b] = maxl(earliest_pre(b), t + 1);
  end

  // Debt grows by R / tREFI per cycle outside self-refresh and may never exceed 9
  rate = (temp == 0) ? 1 : (temp == 1) ? 2 : 4;
  if (!in_sr && !debt_frozen) begin
    for (int k = 0; k < NUM_BANKS; k++) begin
      debt_scaled[k] += rate;
      if (debt_scaled[k] > debt_peak) debt_peak = debt_scaled[k];
      if (debt_scaled[k] > 9 * longint'(t_refi))
        model_error($sformatf("refresh deadline missed, bank %0d", k));
    end
  end
  cycle_now++;
endfunction

// Clash of an auxiliary command with the commands in the output registers, as in the scheduler's stage
function automatic bit aux_clash(aux_row_t a, row_cmd_t row, col_cmd_t col);
  bit same_sid;
  same_sid = sid_of(int'(row.bank)) == sid_of(int'(a.bank));
  if (!(a.cmd inside {ROW_PRE, ROW_REFPB})) return row.cmd != ROW_NOP || col.cmd != COL_NOP;
  return !(row.cmd inside {ROW_NOP, ROW_ACT, ROW_PRE, ROW_REFPB}) ||
      (row.cmd inside {ROW_ACT, ROW_REFPB} && same_sid) || (row.cmd != ROW_NOP && row.bank == a.bank) ||
      (col.cmd != COL_NOP && col.bank == a.bank);
endfunction

// Readiness of a staged auxiliary command
function automatic bit aux_ok(aux_row_t a, tim_status_t st);
  unique case (a.cmd)
    ROW_PRE:   return st.pre_ok[a.bank];
    ROW_REFPB: return st.refpb_ok[a.bank];
    ROW_PREA:  return st.prea_ok;
    ROW_REFAB: return st.refab_ok;
    ROW_PDE:   return st.pde_ok;
    ROW_PDX:   return st.pdx_ok;
    ROW_SRE:   return st.sre_ok;
    ROW_SRX:   return st.srx_ok;
    default:   return 1;
  endcase
endfunction
