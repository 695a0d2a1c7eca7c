// Bank state and timing counters
module lk_timing
  import lk_pkg::*;
  import lk_sched_pkg::bank_ready_t;
(
    input  logic        clk_i,
    // The assertion macros sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // tREFI, the row address and the column carry no spacing rule
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t     timing_i,
    input  row_cmd_t    row_cmd_i,
    input  col_cmd_t    col_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output tim_status_t status_o,
    output bank_ready_t early_o
);
  `include "lk_assert.svh"

  // Every counter holds the cycles left until its command is allowed, so zero means legal now
  localparam int unsigned WAIT_W = 10;
  localparam int unsigned ACT_W = T_LONG_W;
  localparam int unsigned PRE_W = T_W + 1;
  localparam int unsigned RCD_W = T_W;
  localparam int unsigned WTR_W = T_W + 1;
  localparam int unsigned ALL_W = T_LONG_W;
  localparam int unsigned FAW_SLOTS = 4;
  localparam int unsigned RULES = 19;

  typedef logic [WAIT_W-1:0] wait_t;
  typedef wait_t [RULES-1:0] spacing_t;

  logic [NUM_BANKS-1:0] open_d, open_q;
  logic [NUM_BANKS-1:0] ap_d, ap_q;
  logic [NUM_BANKS-1:0][ACT_W-1:0] act_d, act_q;
  logic [NUM_BANKS-1:0][PRE_W-1:0] pre_d, pre_q;
  logic [NUM_BANKS-1:0][RCD_W-1:0] rcd_d, rcd_q;
  logic [NUM_GROUPS-1:0][T_W-1:0] ccd_l_d, ccd_l_q;
  logic [NUM_GROUPS-1:0][WTR_W-1:0] wtr_l_d, wtr_l_q;
  logic [NUM_GROUPS-1:0][T_W-1:0] rrd_l_d, rrd_l_q;
  logic [NUM_SIDS-1:0][T_W-1:0] rrd_s_d, rrd_s_q;
  logic [NUM_SIDS-1:0][T_W-1:0] rrefd_d, rrefd_q;
  logic [NUM_SIDS-1:0][FAW_SLOTS-1:0][T_W-1:0] faw_d, faw_q;
  logic [T_W-1:0] ccd_s_d, ccd_s_q;
  logic [WTR_W-1:0] wtr_s_d, wtr_s_q;
  logic [WTR_W-1:0] rtw_d, rtw_q;
  logic [ALL_W-1:0] all_d, all_q;
  logic [T_W-1:0] prechg_d, prechg_q;
  logic [T_W-1:0] pdx_d, pdx_q;
  logic [T_W-1:0] srx_d, srx_q;
  logic pd_d, pd_q;
  logic sr_d, sr_q;
  tim_status_t status_d, status_q;
  bank_ready_t early_d, early_q;
  localparam int unsigned GROW_LEVELS = $clog2(RULES);
  timing_t set_q;
  spacing_t rule_q, prior_q;
  logic change, change_q, later_q;
  wait_t grow_d, grow_q;
  wait_t grace_d, grace_q;
  logic settled, settled_early;

  logic [T_W-1:0] t_rcd, t_rp, t_ras, t_rc, t_rrd_s, t_rrd_l, t_faw, t_ccd_s, t_ccd_l;
  logic [T_W-1:0] t_rtp, t_rrefd, t_xp;
  logic [WTR_W-1:0] t_wtr_s, t_wtr_l, t_wr, t_rtw;
  logic [T_LONG_W-1:0] t_rfcab, t_rfcpb, t_xs;

  // Commands of this cycle
  logic col_read, col_write, col_any, prechg_any;
  logic [NUM_BANKS-1:0] act_here, refpb_here, close, ap_close, col_hit;
  logic [NUM_GROUPS-1:0] act_group, col_in_group, write_group;
  logic [NUM_SIDS-1:0] act_sid, refpb_sid;

  // Bit k of a flag is set when its value is at most k
  localparam int unsigned NEAR = 3;
  typedef logic [NEAR-1:0] near_t;

  near_t rcd_near, rp_near, ras_near, rc_near, rrd_s_near, rrd_l_near, ccd_s_near, ccd_l_near;
  near_t wtr_s_near, wtr_l_near, wr_near, rtp_near, rtw_near, rfcab_near, rfcpb_near, rrefd_near;
  near_t xp_near, xs_near, ckesr_near;
  near_t [NUM_BANKS-1:0] act_next, pre_next, rcd_next;
  near_t [NUM_GROUPS-1:0] ccd_l_next, wtr_l_next, rrd_l_next;
  near_t [NUM_SIDS-1:0] rrd_s_next, rrefd_next, faw_next;
  // Not every compare of the pseudo-channel's counters takes part in the readiness
  /* verilator lint_off UNUSEDSIGNAL */
  near_t ccd_s_next, wtr_s_next, rtw_next, prechg_next, all_next, pdx_next, srx_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // Failing terms of a reduction, and the place of a single one
  typedef struct packed {
    logic  seen;
    logic  more;
    bank_t where;
  } miss_t;

  // Terms of the registered state alone, for the reductions across banks
  logic [NUM_BANKS-1:0] kept_open, ap_kept, act_free, act_idle, pre_free, rcd_free, prea_pass;
  logic [NUM_GROUPS-1:0] ccd_l_free, wtr_l_free, rrd_l_free;
  logic [NUM_SIDS-1:0] rrd_s_free, faw_free, rrefd_free;
  miss_t shut_miss, act_miss, prea_miss, ccd_l_miss, col_l_miss, rrefd_miss;

  // Count down towards zero
  function automatic wait_t count_down(input wait_t current);
    return (current != '0) ? current - 1'b1 : '0;
  endfunction

  // Compare a value with 0, 1 and 2
  function automatic near_t at_most(input wait_t value);
    near_t near;
    for (int k = 0; k < NEAR; k++) near[k] = value <= wait_t'(k);
    return near;
  endfunction

  // The same for the next value of a counter that counts down
  function automatic near_t next_at_most(input wait_t current);
    near_t near;
    for (int k = 0; k < NEAR; k++) near[k] = current <= wait_t'(k + 1);
    return near;
  endfunction

  // Check that the next value of a counter is at most 1
  function automatic logic free_next(input wait_t current);
    return current <= wait_t'(2);
  endfunction

  // Load one less than the spacing, so that zero means the command is allowed
  function automatic wait_t load(input wait_t spacing);
    return (spacing != '0) ? spacing - 1'b1 : '0;
  endfunction

  // Find the failing terms through a tree, so that no chain runs across the banks
  function automatic miss_t find_miss(input logic [NUM_BANKS-1:0] pass);
    logic [NUM_BANKS-1:0] seen, more;
    miss_t miss;
    seen = ~pass;
    more = '0;
    miss.where = '0;
    for (int b = 0; b < NUM_BANKS; b++) if (!pass[b]) miss.where |= bank_t'(b);
    for (int level = BANK_W - 1; level >= 0; level--) begin
      for (int i = 0; i < 2 ** level; i++) begin
        more[i] = more[2*i] || more[2*i+1] || (seen[2*i] && seen[2*i+1]);
        seen[i] = seen[2*i] || seen[2*i+1];
      end
    end
    miss.seen = seen[0];
    miss.more = more[0];
    return miss;
  endfunction

  // Check that every term passes except perhaps the one at skip
  function automatic logic pass_but(input miss_t miss, input bank_t skip);
    return !miss.seen || (!miss.more && miss.where == skip);
  endfunction

  // Spacing of every rule, in the units of its counter. tREFI carries no rule.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic spacing_t spacings(input timing_t set);
    /* verilator lint_on UNUSEDSIGNAL */
    spacing_t rule;
    wait_t read_end;
    rule[0]  = wait_t'(set.rcd);
    rule[1]  = wait_t'(set.rp);
    rule[2]  = wait_t'(set.ras);
    rule[3]  = wait_t'(set.rc);
    rule[4]  = wait_t'(set.rrd_s);
    rule[5]  = wait_t'(set.rrd_l);
    rule[6]  = wait_t'(set.faw);
    rule[7]  = wait_t'(set.ccd_s);
    rule[8]  = wait_t'(set.ccd_l);
    rule[9]  = wait_t'(set.wl) + wait_t'(set.wtr_s);
    rule[10] = wait_t'(set.wl) + wait_t'(set.wtr_l);
    rule[11] = wait_t'(set.wl) + wait_t'(set.wr);
    rule[12] = wait_t'(set.rtp);
    rule[13] = wait_t'(set.rfcab);
    rule[14] = wait_t'(set.rfcpb);
    rule[15] = wait_t'(set.rrefd);
    rule[16] = wait_t'(set.xp);
    rule[17] = wait_t'(set.xs);
    read_end = wait_t'(set.rl) + wait_t'(set.rtw);
    rule[18] = (read_end > wait_t'(set.wl)) ? read_end - wait_t'(set.wl) : '0;
    return rule;
  endfunction

  // Spacings from command to command, as loads. They are taken from the registered set, which is
  // the new one from the cycle after a change on, because nothing issues in the cycle of a change.
  assign t_rcd   = T_W'(load(wait_t'(set_q.rcd)));
  assign t_rp    = T_W'(load(wait_t'(set_q.rp)));
  assign t_ras   = T_W'(load(wait_t'(set_q.ras)));
  assign t_rc    = T_W'(load(wait_t'(set_q.rc)));
  assign t_rrd_s = T_W'(load(wait_t'(set_q.rrd_s)));
  assign t_rrd_l = T_W'(load(wait_t'(set_q.rrd_l)));
  assign t_faw   = T_W'(load(wait_t'(set_q.faw)));
  assign t_ccd_s = T_W'(load(wait_t'(set_q.ccd_s)));
  assign t_ccd_l = T_W'(load(wait_t'(set_q.ccd_l)));
  assign t_wtr_s = WTR_W'(set_q.wl) + WTR_W'(set_q.wtr_s);
  assign t_wtr_l = WTR_W'(set_q.wl) + WTR_W'(set_q.wtr_l);
  assign t_wr    = WTR_W'(set_q.wl) + WTR_W'(set_q.wr);
  assign t_rtp   = T_W'(load(wait_t'(set_q.rtp)));
  assign t_rfcab = T_LONG_W'(load(wait_t'(set_q.rfcab)));
  assign t_rfcpb = T_LONG_W'(load(wait_t'(set_q.rfcpb)));
  assign t_rrefd = T_W'(load(wait_t'(set_q.rrefd)));
  assign t_xp    = T_W'(load(wait_t'(set_q.xp)));
  assign t_xs    = T_LONG_W'(load(wait_t'(set_q.xs)));

  // Load the RD to WR spacing RL + 1 + tRTW - WL, which keeps the two bursts tRTW apart on the
  // data bus, and clamp it at zero for a WL above RL + tRTW
  always_comb begin
    logic [WTR_W-1:0] read_end;
    read_end = WTR_W'(set_q.rl) + WTR_W'(set_q.rtw);
    t_rtw = (read_end > WTR_W'(set_q.wl)) ? read_end - WTR_W'(set_q.wl) : '0;
  end

  // A new set finds every counter at zero, but an expired counter does not tell how long ago its
  // command issued. Hold every command until the largest growth of a spacing has passed since the
  // set arrived, so that the commands before the change also keep the new spacings. The growth is
  // registered twice on its way, and the status blocks the three cycles before it is known.
  // The change itself reaches the status only through change_q, which blocks the outputs in the
  // cycle after the change, so that no path runs from timing_i through the compare to the status.
  assign change = timing_i != set_q;

  // Take the largest growth through a tree of compares
  always_comb begin
    wait_t [2**GROW_LEVELS-1:0] grow;
    grow = '0;
    for (int r = 0; r < RULES; r++) begin
      grow[r] = (rule_q[r] > prior_q[r]) ? rule_q[r] - prior_q[r] : '0;
    end
    for (int level = GROW_LEVELS - 1; level >= 0; level--) begin
      for (int r = 0; r < 2 ** level; r++) begin
        grow[r] = (grow[2*r+1] > grow[2*r]) ? grow[2*r+1] : grow[2*r];
      end
    end
    grow_d = grow[0];
  end

  always_comb begin
    grace_d = count_down(grace_q);
    if (later_q && grow_q > wait_t'(3) && grow_q - wait_t'(3) > grace_d)
      grace_d = grow_q - wait_t'(3);
  end

  assign settled = !change_q && !later_q && grace_d <= wait_t'(1);
  assign settled_early = !change_q && grace_d <= wait_t'(2);

  // Decode the commands of this cycle
  always_comb begin
    logic row_hit;
    group_t row_group, col_group;
    logic [SID_W-1:0] row_sid;
    row_group = row_cmd_i.bank[BANK_W-1:BA_W];
    row_sid   = row_cmd_i.bank[BANK_W-1-:SID_W];
    col_group = col_cmd_i.bank[BANK_W-1:BA_W];
    col_read  = col_cmd_i.cmd inside {COL_RD, COL_RDA};
    col_write = col_cmd_i.cmd inside {COL_WR, COL_WRA};
    col_any   = col_read || col_write;

    for (int b = 0; b < NUM_BANKS; b++) begin
      row_hit = row_cmd_i.bank == bank_t'(b);
      act_here[b] = row_cmd_i.cmd == ROW_ACT && row_hit;
      refpb_here[b] = row_cmd_i.cmd == ROW_REFPB && row_hit;
      ap_close[b] = ap_q[b] && pre_q[b] == '0;
      close[b] = ap_close[b] || (row_cmd_i.cmd == ROW_PRE && row_hit) || row_cmd_i.cmd == ROW_PREA;
      col_hit[b] = col_any && col_cmd_i.bank == bank_t'(b);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      act_group[g] = row_cmd_i.cmd == ROW_ACT && row_group == group_t'(g);
      col_in_group[g] = col_any && col_group == group_t'(g);
      write_group[g] = col_write && col_group == group_t'(g);
    end
    for (int s = 0; s < NUM_SIDS; s++) begin
      act_sid[s]   = row_cmd_i.cmd == ROW_ACT && row_sid == SID_W'(s);
      refpb_sid[s] = row_cmd_i.cmd == ROW_REFPB && row_sid == SID_W'(s);
    end
    prechg_any = row_cmd_i.cmd inside {ROW_PRE, ROW_PREA} || (|ap_close);
  end

  // A legal command finds its own counters at zero, and a later command of one kind always ends
  // its window last, so most counters are loaded rather than compared. Only a precharge against
  // tRC and a column command against tRAS need the larger of the two.
  always_comb begin
    logic [ACT_W-1:0] act_left, close_end;
    logic [PRE_W-1:0] pre_left, read_end, write_end;

    // Per bank; an auto-precharge closes the bank in the first cycle in which a PRE would be legal
    for (int b = 0; b < NUM_BANKS; b++) begin
      act_left = (act_q[b] != '0) ? act_q[b] - 1'b1 : '0;
      pre_left = (pre_q[b] != '0) ? pre_q[b] - 1'b1 : '0;

      // Take the larger waits before the command is known
      close_end = (ACT_W'(t_rp) > act_left) ? ACT_W'(t_rp) : act_left;
      read_end = (PRE_W'(t_rtp) > pre_left) ? PRE_W'(t_rtp) : pre_left;
      write_end = (PRE_W'(t_wr) > pre_left) ? PRE_W'(t_wr) : pre_left;

      open_d[b] = (open_q[b] && !close[b]) || act_here[b];
      ap_d[b]   = (ap_q[b] && !ap_close[b]) || (col_hit[b] && col_cmd_i.cmd inside {COL_RDA, COL_WRA});

      if (act_here[b]) act_d[b] = ACT_W'(t_rc);
      else if (refpb_here[b]) act_d[b] = ACT_W'(t_rfcpb);
      else if (close[b]) act_d[b] = close_end;
      else act_d[b] = act_left;

      if (act_here[b]) pre_d[b] = PRE_W'(t_ras);
      else if (col_hit[b] && col_write) pre_d[b] = write_end;
      else if (col_hit[b]) pre_d[b] = read_end;
      else pre_d[b] = pre_left;

      rcd_d[b] = act_here[b] ? RCD_W'(t_rcd) : ((rcd_q[b] != '0) ? rcd_q[b] - 1'b1 : '0);
    end

    // Per group
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ccd_l_d[g] = col_in_group[g] ? T_W'(t_ccd_l) : T_W'(count_down(wait_t'(ccd_l_q[g])));
      wtr_l_d[g] = write_group[g] ? WTR_W'(t_wtr_l) : WTR_W'(count_down(wait_t'(wtr_l_q[g])));
      rrd_l_d[g] = act_group[g] ? T_W'(t_rrd_l) : T_W'(count_down(wait_t'(rrd_l_q[g])));
    end

    // Per SID, with the last four ACTs for the four-activate window
    for (int s = 0; s < NUM_SIDS; s++) begin
      rrd_s_d[s] = T_W'(count_down(wait_t'(rrd_s_q[s])));
      rrefd_d[s] = T_W'(count_down(wait_t'(rrefd_q[s])));
      for (int k = 0; k < FAW_SLOTS; k++) faw_d[s][k] = T_W'(count_down(wait_t'(faw_q[s][k])));
      if (refpb_sid[s]) rrefd_d[s] = T_W'(t_rrefd);
      if (act_sid[s]) begin
        rrd_s_d[s] = T_W'(t_rrd_s);
        for (int k = FAW_SLOTS - 1; k > 0; k--) faw_d[s][k] = faw_d[s][k-1];
        faw_d[s][0] = T_W'(t_faw);
      end
    end

    // Across the pseudo-channel
    ccd_s_d  = T_W'(count_down(wait_t'(ccd_s_q)));
    wtr_s_d  = WTR_W'(count_down(wait_t'(wtr_s_q)));
    rtw_d    = WTR_W'(count_down(wait_t'(rtw_q)));
    prechg_d = T_W'(count_down(wait_t'(prechg_q)));
    all_d    = ALL_W'(count_down(wait_t'(all_q)));
    pdx_d    = T_W'(count_down(wait_t'(pdx_q)));
    srx_d    = T_W'(count_down(wait_t'(srx_q)));
    if (col_any) ccd_s_d = T_W'(t_ccd_s);
    if (col_write) wtr_s_d = WTR_W'(t_wtr_s);
    if (col_read) rtw_d = t_rtw;
    if (prechg_any) prechg_d = T_W'(t_rp);
    if (row_cmd_i.cmd == ROW_REFAB) all_d = ALL_W'(t_rfcab);
    if (row_cmd_i.cmd == ROW_PDX) all_d = ALL_W'(t_xp);
    if (row_cmd_i.cmd == ROW_SRX) all_d = ALL_W'(t_xs);
    if (row_cmd_i.cmd == ROW_PDE) pdx_d = T_W'(t_xp);
    if (row_cmd_i.cmd == ROW_SRE) srx_d = T_W'(load(wait_t'(T_CKESR)));
    pd_d = (pd_q || row_cmd_i.cmd == ROW_PDE) && row_cmd_i.cmd != ROW_PDX;
    sr_d = (sr_q || row_cmd_i.cmd == ROW_SRE) && row_cmd_i.cmd != ROW_SRX;
  end

  // Compare the next value of every counter with 0, 1 and 2 for the readiness. The compares work on
  // the registered counts and on the spacings, and the command only selects among their results, so
  // that the path from row_cmd_i and col_cmd_i to the status registers stays short.
  assign rcd_near   = at_most(wait_t'(t_rcd));
  assign rp_near    = at_most(wait_t'(t_rp));
  assign ras_near   = at_most(wait_t'(t_ras));
  assign rc_near    = at_most(wait_t'(t_rc));
  assign rrd_s_near = at_most(wait_t'(t_rrd_s));
  assign rrd_l_near = at_most(wait_t'(t_rrd_l));
  assign ccd_s_near = at_most(wait_t'(t_ccd_s));
  assign ccd_l_near = at_most(wait_t'(t_ccd_l));
  assign wtr_s_near = at_most(wait_t'(t_wtr_s));
  assign wtr_l_near = at_most(wait_t'(t_wtr_l));
  assign wr_near    = at_most(wait_t'(t_wr));
  assign rtp_near   = at_most(wait_t'(t_rtp));
  assign rtw_near   = at_most(wait_t'(t_rtw));
  assign rfcab_near = at_most(wait_t'(t_rfcab));
  assign rfcpb_near = at_most(wait_t'(t_rfcpb));
  assign rrefd_near = at_most(wait_t'(t_rrefd));
  assign xp_near    = at_most(wait_t'(t_xp));
  assign xs_near    = at_most(wait_t'(t_xs));
  assign ckesr_near = at_most(load(wait_t'(T_CKESR)));

  always_comb begin
    near_t col_need_near;
    col_need_near = col_write ? wr_near : rtp_near;

    for (int b = 0; b < NUM_BANKS; b++) begin
      act_next[b] = next_at_most(wait_t'(act_q[b]));
      if (act_here[b]) act_next[b] = rc_near;
      else if (refpb_here[b]) act_next[b] = rfcpb_near;
      else if (close[b]) act_next[b] = act_next[b] & rp_near;

      pre_next[b] = next_at_most(wait_t'(pre_q[b]));
      if (act_here[b]) pre_next[b] = ras_near;
      else if (col_hit[b]) pre_next[b] = pre_next[b] & col_need_near;

      rcd_next[b] = act_here[b] ? rcd_near : next_at_most(wait_t'(rcd_q[b]));
    end

    for (int g = 0; g < NUM_GROUPS; g++) begin
      ccd_l_next[g] = col_in_group[g] ? ccd_l_near : next_at_most(wait_t'(ccd_l_q[g]));
      wtr_l_next[g] = write_group[g] ? wtr_l_near : next_at_most(wait_t'(wtr_l_q[g]));
      rrd_l_next[g] = act_group[g] ? rrd_l_near : next_at_most(wait_t'(rrd_l_q[g]));
    end

    // An ACT moves the third newest slot of the window to the oldest
    for (int s = 0; s < NUM_SIDS; s++) begin
      rrd_s_next[s] = act_sid[s] ? rrd_s_near : next_at_most(wait_t'(rrd_s_q[s]));
      rrefd_next[s] = refpb_sid[s] ? rrefd_near : next_at_most(wait_t'(rrefd_q[s]));
      faw_next[s] = act_sid[s] ? next_at_most(wait_t'(faw_q[s][FAW_SLOTS-2])) :
          next_at_most(wait_t'(faw_q[s][FAW_SLOTS-1]));
    end

    ccd_s_next  = col_any ? ccd_s_near : next_at_most(wait_t'(ccd_s_q));
    wtr_s_next  = col_write ? wtr_s_near : next_at_most(wait_t'(wtr_s_q));
    rtw_next    = col_read ? rtw_near : next_at_most(wait_t'(rtw_q));
    prechg_next = prechg_any ? rp_near : next_at_most(wait_t'(prechg_q));
    pdx_next    = row_cmd_i.cmd == ROW_PDE ? xp_near : next_at_most(wait_t'(pdx_q));
    srx_next    = row_cmd_i.cmd == ROW_SRE ? ckesr_near : next_at_most(wait_t'(srx_q));
    unique case (row_cmd_i.cmd)
      ROW_REFAB: all_next = rfcab_near;
      ROW_PDX:   all_next = xp_near;
      ROW_SRX:   all_next = xs_near;
      default:   all_next = next_at_most(wait_t'(all_q));
    endcase
  end

  // Reduce the registered state across banks, groups and SIDs for every command that can follow.
  // A command changes the term of at most one bank, group or SID, so each reduction keeps the one
  // failing term and its place, and the command's own bank is compared with that place last.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      kept_open[b] = open_q[b] && !ap_close[b];
      ap_kept[b]   = ap_q[b] && !ap_close[b];
      act_free[b]  = free_next(wait_t'(act_q[b]));
      act_idle[b]  = act_free[b] && (!ap_close[b] || rp_near[1]);
      pre_free[b]  = free_next(wait_t'(pre_q[b]));
      rcd_free[b]  = free_next(wait_t'(rcd_q[b]));
      prea_pass[b] = !kept_open[b] || pre_free[b];
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      ccd_l_free[g] = free_next(wait_t'(ccd_l_q[g]));
      wtr_l_free[g] = free_next(wait_t'(wtr_l_q[g]));
      rrd_l_free[g] = free_next(wait_t'(rrd_l_q[g]));
    end
    for (int s = 0; s < NUM_SIDS; s++) begin
      rrd_s_free[s] = free_next(wait_t'(rrd_s_q[s]));
      faw_free[s]   = free_next(wait_t'(faw_q[s][FAW_SLOTS-1]));
      rrefd_free[s] = free_next(wait_t'(rrefd_q[s]));
    end

    shut_miss  = find_miss(~kept_open);
    act_miss   = find_miss(act_idle);
    prea_miss  = find_miss(prea_pass);
    ccd_l_miss = find_miss({{(NUM_BANKS - NUM_GROUPS) {1'b1}}, ccd_l_free});
    col_l_miss = find_miss({{(NUM_BANKS - NUM_GROUPS) {1'b1}}, ccd_l_free & wtr_l_free});
    rrefd_miss = find_miss({{(NUM_BANKS - NUM_SIDS) {1'b1}}, rrefd_free});
  end

  // Status for a command placed in the cycle after next, from the state of the next cycle
  always_comb begin
    logic free, all_closed, idle, banks_idle, col_idle, col_early, col_late, col_apart, prea_rows;
    logic read_rest, write_rest;
    bank_t row_bank, col_bank;
    group_t col_group;
    logic [SID_W-1:0] row_sid;
    row_bank  = row_cmd_i.bank;
    row_sid   = row_cmd_i.bank[BANK_W-1-:SID_W];
    col_bank  = col_cmd_i.bank;
    col_group = col_cmd_i.bank[BANK_W-1:BA_W];
    free      = settled && !pd_d && !sr_d && all_next[1];

    // Close or open the banks of the row command
    unique case (row_cmd_i.cmd)
      ROW_ACT:  all_closed = 1'b0;
      ROW_PRE:  all_closed = pass_but(shut_miss, row_bank);
      ROW_PREA: all_closed = 1'b1;
      default:  all_closed = !shut_miss.seen;
    endcase

    // Bank and SID terms of idle after the row command. An ACT leaves a bank open, so it never
    // reaches idle.
    unique case (row_cmd_i.cmd)
      ROW_ACT: banks_idle = 1'b0;
      ROW_PRE, ROW_PREA: banks_idle = rp_near[1] && (&act_free) && (&rrefd_free);
      ROW_REFPB:
      banks_idle = rfcpb_near[1] && pass_but(act_miss, row_bank) && rrefd_near[1] &&
          pass_but(rrefd_miss, bank_t'(row_sid));
      default: banks_idle = !act_miss.seen && (&rrefd_free);
    endcase

    // Group terms of idle after the column command, which also ends the wait of its bank
    col_early  = col_write ? wr_near[1] : rtp_near[1];
    write_rest = pass_but(col_l_miss, bank_t'(col_group));
    read_rest  = pass_but(ccd_l_miss, bank_t'(col_group));
    if (col_write) col_idle = ccd_l_near[1] && wtr_l_near[1] && (&rrd_l_free) && write_rest;
    else if (col_read) col_idle = ccd_l_near[1] && (&(wtr_l_free & rrd_l_free)) && read_rest;
    else col_idle = &(ccd_l_free & wtr_l_free & rrd_l_free);

    idle = free && all_closed && prechg_next[1] && ccd_s_next[1] && wtr_s_next[1]
        && rtw_next[1] && pdx_next[1] && srx_next[1];

    for (int b = 0; b < NUM_BANKS; b++) begin
      group_t group;
      logic [SID_W-1:0] sid;
      logic act_wait, col_wait;
      group = group_t'(b / BANKS_PER_BG);
      sid = SID_W'(b / (BANKS_PER_BG * BG_PER_SID));
      act_wait = !act_next[b][1] || !rrd_l_next[group][1] || !rrd_s_next[sid][1]
          || !faw_next[sid][1] || !rrefd_next[sid][1];
      col_wait = !rcd_next[b][1] || !ccd_l_next[group][1] || !ccd_s_next[1];

      status_d.open[b] = open_d[b];
      status_d.act_ok[b] = free && !open_d[b] && !act_wait;
      status_d.refpb_ok[b] = free && !open_d[b] && act_next[b][1] && rrefd_next[sid][1];
      status_d.pre_ok[b] = free && open_d[b] && !ap_d[b] && pre_next[b][1];
      status_d.rd_ok[b]    = free && open_d[b] && !ap_d[b] && !col_wait && wtr_l_next[group][1]
          && wtr_s_next[1];
      status_d.wr_ok[b] = free && open_d[b] && !ap_d[b] && !col_wait && rtw_next[1];
    end

    status_d.idle = idle && banks_idle && col_idle && (&rcd_free) && (&pre_free)
        && (!col_any || col_early) && (&rrd_s_free) && (&faw_free);

    // Check the bank that stays open against a column command with a late end
    col_late = col_any && !col_early && kept_open[col_bank];
    col_apart = col_bank != row_bank;
    unique case (row_cmd_i.cmd)
      ROW_ACT: prea_rows = ras_near[1] && pass_but(prea_miss, row_bank) && !(col_late && col_apart);
      ROW_PRE: prea_rows = pass_but(prea_miss, row_bank) && !(col_late && col_apart);
      ROW_PREA: prea_rows = 1'b1;
      default: prea_rows = !prea_miss.seen && !col_late;
    endcase
    status_d.prea_ok = free && prea_rows && !(|ap_kept)
        && !(col_cmd_i.cmd inside {COL_RDA, COL_WRA});
    status_d.refab_ok = free && all_closed && prechg_next[1];
    status_d.pde_ok = free && all_closed && prechg_next[1];
    status_d.pdx_ok = settled && pd_d && pdx_next[1];
    status_d.sre_ok = free && all_closed && prechg_next[1];
    status_d.srx_ok = settled && sr_d && srx_next[1];
  end

  // Readiness one cycle further ahead, for the registered first pick level. It must cover the status
  // after whatever command issues next cycle. Most commands only add waits, which the pick's masks and
  // recheck of status_o handle, but PDX, SRX, ACT, a precharge and an auto-precharge free commands in
  // the cycle after them when tXP, tXS, tRCD, tRAS or tRP is 1 or 2. Assume each of those whenever it
  // could issue next cycle.
  always_comb begin
    logic active, free, wake;
    active = !pd_d && !sr_d && all_next[2];
    wake   = (pd_d && pdx_next[0] && xp_near[1]) || (sr_d && srx_next[0] && xs_near[1]);
    free   = settled_early && (active || wake);
    for (int b = 0; b < NUM_BANKS; b++) begin
      group_t group;
      logic [SID_W-1:0] sid;
      logic act_wait, col_wait, may_close, may_open, usable;
      group = group_t'(b / BANKS_PER_BG);
      sid = SID_W'(b / (BANKS_PER_BG * BG_PER_SID));
      act_wait = !act_next[b][2] || !rrd_l_next[group][2] || !rrd_s_next[sid][2]
          || !faw_next[sid][2] || !rrefd_next[sid][2];
      col_wait = !rcd_next[b][2] || !ccd_l_next[group][2] || !ccd_s_next[2];

      // Bank states that a command or an auto-precharge of the next cycle can reach
      may_close = open_d[b] && rp_near[1] && pre_next[b][0];
      may_open = !open_d[b] && act_next[b][0];
      usable = (open_d[b] && !ap_d[b]) || (may_open && rcd_near[1]);

      early_d.act_ok[b] = free && (!open_d[b] || may_close) && !act_wait;
      early_d.pre_ok[b] = free
          && ((open_d[b] && !ap_d[b] && pre_next[b][2]) || (may_open && ras_near[1]));
      early_d.rd_ok[b] = free && usable && !col_wait && wtr_l_next[group][2] && wtr_s_next[2];
      early_d.wr_ok[b] = free && usable && !col_wait && rtw_next[2];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      ap_q     <= '0;
      act_q    <= '0;
      pre_q    <= '0;
      rcd_q    <= '0;
      ccd_l_q  <= '0;
      wtr_l_q  <= '0;
      rrd_l_q  <= '0;
      rrd_s_q  <= '0;
      rrefd_q  <= '0;
      faw_q    <= '0;
      ccd_s_q  <= '0;
      wtr_s_q  <= '0;
      rtw_q    <= '0;
      all_q    <= '0;
      prechg_q <= '0;
      pdx_q    <= '0;
      srx_q    <= '0;
      pd_q     <= 1'b0;
      sr_q     <= 1'b0;
      status_q <= '0;
      early_q  <= '0;
      set_q    <= TIMING_DEFAULT;
      rule_q   <= spacings(TIMING_DEFAULT);
      prior_q  <= spacings(TIMING_DEFAULT);
      change_q <= 1'b0;
      later_q  <= 1'b0;
      grow_q   <= '0;
      grace_q  <= '0;
    end else begin
      open_q   <= open_d;
      ap_q     <= ap_d;
      act_q    <= act_d;
      pre_q    <= pre_d;
      rcd_q    <= rcd_d;
      ccd_l_q  <= ccd_l_d;
      wtr_l_q  <= wtr_l_d;
      rrd_l_q  <= rrd_l_d;
      rrd_s_q  <= rrd_s_d;
      rrefd_q  <= rrefd_d;
      faw_q    <= faw_d;
      ccd_s_q  <= ccd_s_d;
      wtr_s_q  <= wtr_s_d;
      rtw_q    <= rtw_d;
      all_q    <= all_d;
      prechg_q <= prechg_d;
      pdx_q    <= pdx_d;
      srx_q    <= srx_d;
      pd_q     <= pd_d;
      sr_q     <= sr_d;
      status_q <= status_d;
      early_q  <= early_d;
      set_q    <= timing_i;
      rule_q   <= spacings(timing_i);
      prior_q  <= rule_q;
      change_q <= change;
      later_q  <= change_q;
      grow_q   <= grow_d;
      grace_q  <= grace_d;
    end
  end

  // Block a status and an early readiness that were computed in the cycle of a change
  always_comb begin
    status_o = status_q;
    early_o  = early_q;
    if (change_q) begin
      status_o      = '0;
      status_o.open = status_q.open;
      early_o       = '0;
    end
  end

`ifndef SYNTHESIS
  // Check every command against the exact state of its own cycle
  logic free_now;
  logic [NUM_BANKS-1:0] act_legal, pre_legal, rd_legal, wr_legal, refpb_legal, closing;
  always_comb begin
    free_now = !pd_q && !sr_q && all_q == '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      group_t group;
      logic [SID_W-1:0] sid;
      group = group_t'(b / BANKS_PER_BG);
      sid = SID_W'(b / (BANKS_PER_BG * BG_PER_SID));
      closing[b] = ap_q[b] && pre_q[b] == '0;
      act_legal[b]   = free_now && !open_q[b] && act_q[b] == '0 && rrd_l_q[group] == '0
          && rrd_s_q[sid] == '0 && faw_q[sid][FAW_SLOTS-1] == '0 && rrefd_q[sid] == '0;
      refpb_legal[b] = free_now && !open_q[b] && act_q[b] == '0 && rrefd_q[sid] == '0;
      pre_legal[b] = free_now && open_q[b] && !ap_q[b] && pre_q[b] == '0;
      rd_legal[b]    = free_now && open_q[b] && !ap_q[b] && rcd_q[b] == '0 && ccd_l_q[group] == '0
          && ccd_s_q == '0 && wtr_l_q[group] == '0 && wtr_s_q == '0;
      wr_legal[b]    = free_now && open_q[b] && !ap_q[b] && rcd_q[b] == '0 && ccd_l_q[group] == '0
          && ccd_s_q == '0 && rtw_q == '0;
    end
  end

  `LK_ASSERT(ActLegal, row_cmd_i.cmd == ROW_ACT |-> act_legal[row_cmd_i.bank])
  `LK_ASSERT(PreLegal,
             row_cmd_i.cmd == ROW_PRE |-> pre_legal[row_cmd_i.bank] && !closing[row_cmd_i.bank])
  `LK_ASSERT(RefpbLegal, row_cmd_i.cmd == ROW_REFPB |-> refpb_legal[row_cmd_i.bank])
  `LK_ASSERT(PreaLegal,
             row_cmd_i.cmd == ROW_PREA |-> free_now && (ap_q | (open_q & ~pre_legal)) == '0)
  `LK_ASSERT(RefabLegal, row_cmd_i.cmd == ROW_REFAB |-> free_now && open_q == '0 && prechg_q == '0)
  `LK_ASSERT(PdeLegal, row_cmd_i.cmd == ROW_PDE |-> free_now && open_q == '0 && prechg_q == '0)
  `LK_ASSERT(PdxLegal, row_cmd_i.cmd == ROW_PDX |-> pd_q && pdx_q == '0)
  `LK_ASSERT(SreLegal, row_cmd_i.cmd == ROW_SRE |-> free_now && open_q == '0 && prechg_q == '0)
  `LK_ASSERT(SrxLegal, row_cmd_i.cmd == ROW_SRX |-> sr_q && srx_q == '0)
  `LK_ASSERT(ReadLegal, col_cmd_i.cmd inside {COL_RD, COL_RDA} |-> rd_legal[col_cmd_i.bank])
  `LK_ASSERT(WriteLegal, col_cmd_i.cmd inside {COL_WR, COL_WRA} |-> wr_legal[col_cmd_i.bank])

  // Check that a new set arrives with every counter expired and nothing issuing in the two cycles
  // that the status cannot block, and that nothing issues while the growth is waited out
  logic timers_clear;
  assign timers_clear = act_q == '0 && pre_q == '0 && rcd_q == '0 && ccd_l_q == '0 && wtr_l_q == '0
      && rrd_l_q == '0 && rrd_s_q == '0 && rrefd_q == '0 && faw_q == '0 && ccd_s_q == '0
      && wtr_s_q == '0 && rtw_q == '0 && all_q == '0 && prechg_q == '0 && pdx_q == '0 && srx_q == '0;

  `LK_ASSERT(SetChangeExpired, change |-> timers_clear && !(|ap_q))
  `LK_ASSERT(SetChangeQuiet,
             change || change_q |-> row_cmd_i.cmd == ROW_NOP && col_cmd_i.cmd == COL_NOP)
  `LK_ASSERT(GraceQuiet, grace_q != '0 |-> row_cmd_i.cmd == ROW_NOP && col_cmd_i.cmd == COL_NOP)

  // Keep the early readiness for one cycle to check the status against it
  bank_ready_t early_past_q;
  logic [NUM_BANKS-1:0] early_missed;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) early_past_q <= '0;
    else early_past_q <= early_o;
  end
  assign early_missed = (status_o.act_ok & ~early_past_q.act_ok) | (status_o.pre_ok & ~early_past_q.pre_ok)
      | (status_o.rd_ok & ~early_past_q.rd_ok) | (status_o.wr_ok & ~early_past_q.wr_ok);

  // Check the status against the early readiness, except the first status after reset
  `LK_ASSERT(EarlyCovers, $past(rst_ni, 2) |-> early_missed == '0)
  `LK_ASSERT(
      PowerQuiet,
      (pd_q || sr_q) && row_cmd_i.cmd != ROW_PDX && row_cmd_i.cmd != ROW_SRX |-> row_cmd_i.cmd == ROW_NOP && col_cmd_i.cmd == COL_NOP)
`endif
  `LK_ASSERT_KNOWN(StatusKnown, status_o)
  `LK_ASSERT_KNOWN(EarlyKnown, early_o)
endmodule
