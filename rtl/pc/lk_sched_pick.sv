// Second pick level and command registers
module lk_sched_pick
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // Reads the column spacings, some fields of each entry and the command flags of the status
    /* verilator lint_off UNUSEDSIGNAL */
    input  timing_t                                        timing_i,
    input  entry_t      [SCHED_DEPTH-1:0]                  entry_i,
    input  tim_status_t                                    tim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] order_i,
    input  logic        [SCHED_DEPTH-1:0][  NUM_BANKS-1:0] bank_hot_i,
    input  logic        [SCHED_DEPTH-1:0]                  col_sel_i,
    input  logic        [SCHED_DEPTH-1:0]                  row_sel_i,
    input  logic        [  NUM_BANKS-1:0]                  block_bank_i,
    input  logic                                           hold_i,
    input  logic                                           aux_valid_i,
    input  aux_row_t                                       aux_i,
    output logic                                           aux_ready_o,
    input  logic                                           credit_i,
    input  logic        [  NUM_BANKS-1:0]                  open_i,
    input  logic        [  NUM_BANKS-1:0][      ROW_W-1:0] open_row_i,
    input  logic        [SCHED_DEPTH-1:0]                  shared_i,
    input  logic                                           empty_i,
    input  logic                                           alloc_i,
    input  pc_addr_t                                       alloc_addr_i,
    output row_cmd_t                                       row_cmd_o,
    output col_cmd_t                                       col_cmd_o,
    output req_kind_e                                      col_kind_o,
    output logic        [    ENTRY_W-1:0]                  col_entry_o,
    output logic        [    MERGE_W-1:0]                  col_buf_o,
    output logic                                           col_retry_o,
    output logic                                           col_poison_o,
    output logic                                           col_new_profile_o,
    output pc_addr_t                                       col_addr_o,
    output logic        [    ENTRY_W-1:0]                  payload_idx_o,
    output logic        [SCHED_DEPTH-1:0]                  issue_o,
    output logic        [SCHED_DEPTH-1:0]                  col_winner_o,
    output logic                                           col_go_o,
    output logic        [SCHED_DEPTH-1:0]                  forward_done_o,
    output logic                                           credit_take_o,
    output logic                                           read_issue_o,
    output bank_event_t                                    bank_event_o
);
  `include "lk_assert.svh"

  localparam int unsigned SPAN_W = T_W + 2;

  // Commands of this cycle and the one before
  row_cmd_t row_d, row_q;
  col_cmd_t col_d, col_q;
  logic   col_write_q;
  group_t col_group_q;
  logic prev_col_q, prev_col_write_q;
  group_t prev_group_q;
  logic   prev_stop_q;
  logic   forward_q;
  req_kind_e kind_d, kind_q;
  logic [ENTRY_W-1:0] entry_d, entry_q;
  logic [MERGE_W-1:0] buf_d, buf_q;
  logic retry_d, retry_q;
  logic poison_d, poison_q;
  logic new_profile_d, new_profile_q;
  pc_addr_t addr_d, addr_q;

  logic col_now, row_stop_now;
  logic hold_q;
  logic aux_valid_d, aux_valid_q;
  aux_row_t aux_d, aux_q;
  logic aux_ack_d, aux_ack_q;
  logic aux_take, aux_ok, aux_drop;
  logic aux_stop, aux_bank_kind, aux_conflict, aux_fire;
  logic [SCHED_DEPTH-1:0] col_live, col_win;
  logic [SCHED_DEPTH-1:0] row_live, row_win;
  logic ccd_s_1_d, ccd_s_2_d, ccd_l_2_d, wtr_s_1_d, wtr_s_2_d, wtr_l_2_d, rtw_1_d, rtw_2_d;
  logic ccd_s_1, ccd_s_2, ccd_l_2, wtr_s_1, wtr_s_2, wtr_l_2, rtw_1, rtw_2;

  // Winner of the column pick
  logic win_read, win_write, win_forward, win_retried, win_poison;
  req_kind_e               win_kind;
  pc_addr_t                win_addr;
  logic      [MERGE_W-1:0] win_buf;
  logic [ENTRY_W-1:0] win_idx, win_dep;
  bank_t win_bank;
  logic [NUM_BANKS-1:0] win_read_banks, win_write_banks, win_ready_banks;
  logic col_bank_go, col_go, auto_pre;

  // Winner of the row pick
  logic     rwin_any;
  pc_addr_t rwin_addr;
  bank_t    rwin_bank;
  logic row_pre, row_go, row_col_clash, bypass_act, bypass_pre;
  bank_t alloc_bank;
  logic [NUM_BANKS-1:0] alloc_hot;

  function automatic logic row_stop(input row_cmd_e cmd);
    return !(cmd inside {ROW_NOP, ROW_ACT, ROW_PRE, ROW_REFPB});
  endfunction

  // Tell whether an auxiliary command may not issue beside the commands in the output registers. It
  // takes whole commands and reads only their codes and banks.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic aux_clash(input aux_row_t pending, input row_cmd_t row_out,
                                     input col_cmd_t col_out);
    logic row_busy, col_busy, stop, same_sid, same_bank;
    row_busy  = row_out.cmd != ROW_NOP;
    col_busy  = col_out.cmd != COL_NOP;
    stop      = row_stop(row_out.cmd);
    same_sid  = row_out.bank[BANK_W-1-:SID_W] == pending.bank[BANK_W-1-:SID_W];
    same_bank = row_out.bank == pending.bank;
    if (!(pending.cmd inside {ROW_PRE, ROW_REFPB})) return row_busy || col_busy;
    return stop || (row_out.cmd inside {ROW_ACT, ROW_REFPB} && same_sid) || (row_busy && same_bank)
        || (col_busy && col_out.bank == pending.bank);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Spacings that still matter one or two cycles after a command
  always_comb begin
    logic [SPAN_W-1:0] wtr_s, wtr_l, rtw_gap;
    wtr_s     = SPAN_W'(timing_i.wl) + SPAN_W'(timing_i.wtr_s) + 1'b1;
    wtr_l     = SPAN_W'(timing_i.wl) + SPAN_W'(timing_i.wtr_l) + 1'b1;
    rtw_gap   = SPAN_W'(timing_i.rl) + SPAN_W'(timing_i.rtw) + 1'b1;
    ccd_s_1_d = timing_i.ccd_s > T_W'(1);
    ccd_s_2_d = timing_i.ccd_s > T_W'(2);
    ccd_l_2_d = timing_i.ccd_l > T_W'(2);
    wtr_s_1_d = wtr_s > SPAN_W'(1);
    wtr_s_2_d = wtr_s > SPAN_W'(2);
    wtr_l_2_d = wtr_l > SPAN_W'(2);
    rtw_1_d   = rtw_gap > SPAN_W'(timing_i.wl) + SPAN_W'(1);
    rtw_2_d   = rtw_gap > SPAN_W'(timing_i.wl) + SPAN_W'(2);
  end

  // Register the spacing flags. The timing set changes only at an apply, which quiesces the
  // scheduler first, so the flags are never one cycle stale while a command can issue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ccd_s_1 <= 1'b1;
      ccd_s_2 <= 1'b1;
      ccd_l_2 <= 1'b1;
      wtr_s_1 <= 1'b1;
      wtr_s_2 <= 1'b1;
      wtr_l_2 <= 1'b1;
      rtw_1   <= 1'b1;
      rtw_2   <= 1'b1;
    end else begin
      ccd_s_1 <= ccd_s_1_d;
      ccd_s_2 <= ccd_s_2_d;
      ccd_l_2 <= ccd_l_2_d;
      wtr_s_1 <= wtr_s_1_d;
      wtr_s_2 <= wtr_s_2_d;
      wtr_l_2 <= wtr_l_2_d;
      rtw_1   <= rtw_1_d;
      rtw_2   <= rtw_2_d;
    end
  end

  assign col_now = col_q.cmd != COL_NOP;
  assign row_stop_now = row_stop(row_q.cmd);

  // Take an auxiliary request into the empty stage when it does not clash with the commands of this
  // cycle, so that a request made from a status that misses them is refused as before. The handshake
  // is answered one cycle later.
  assign aux_take = aux_valid_i && !aux_valid_q && !aux_clash(aux_i, row_q, col_q);
  assign aux_ack_d = aux_take;

  always_comb begin
    aux_valid_d = aux_valid_q && !aux_fire && !aux_drop;
    aux_d       = aux_q;
    if (aux_take) begin
      aux_valid_d = 1'b1;
      aux_d       = aux_i;
    end
  end

  // Check the staged command against the commands of this cycle and against the status, which
  // holds every command up to the one before
  assign aux_bank_kind = aux_q.cmd inside {ROW_PRE, ROW_REFPB};
  assign aux_stop = aux_valid_q && !aux_bank_kind;
  assign aux_conflict = aux_clash(aux_q, row_q, col_q);

  always_comb begin
    unique case (aux_q.cmd)
      ROW_ACT:   aux_ok = tim_i.act_ok[aux_q.bank];
      ROW_PRE:   aux_ok = tim_i.pre_ok[aux_q.bank];
      ROW_REFPB: aux_ok = tim_i.refpb_ok[aux_q.bank];
      ROW_PREA:  aux_ok = tim_i.prea_ok;
      ROW_REFAB: aux_ok = tim_i.refab_ok;
      ROW_PDE:   aux_ok = tim_i.pde_ok;
      ROW_PDX:   aux_ok = tim_i.pdx_ok;
      ROW_SRE:   aux_ok = tim_i.sre_ok;
      ROW_SRX:   aux_ok = tim_i.srx_ok;
      default:   aux_ok = 1'b1;
    endcase
  end

  assign aux_fire = aux_valid_q && !hold_q && !aux_conflict && aux_ok;

  // Retire a staged PRE whose bank a command of the scheduler's own has closed meanwhile, because it
  // would otherwise wait for a precharge that is no longer allowed
  assign aux_drop = aux_valid_q && aux_q.cmd == ROW_PRE && !tim_i.open[aux_q.bank] && !hold_q
      && !aux_conflict;
  assign aux_ready_o = aux_ack_q;

  // Mask the column candidates that this cycle's commands have made illegal
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      bank_t  bank;
      group_t group;
      logic is_read, is_write, is_forward, masked;
      bank       = bank_of(entry_i[i].addr);
      group      = group_of(entry_i[i].addr);
      is_read    = entry_i[i].phase == PH_READ;
      is_write   = entry_i[i].phase == PH_WRITE && !entry_i[i].fwd_pending;
      is_forward = entry_i[i].phase == PH_FORWARD;
      if (is_forward) begin
        masked = hold_q || !credit_i;
      end else begin
        masked = hold_q || row_stop_now || prev_stop_q || aux_stop
            || (col_now && (ccd_s_1 || group == col_group_q))
            || (prev_col_q && (ccd_s_2 || (ccd_l_2 && group == prev_group_q)))
            || (is_read && col_now && col_write_q && wtr_s_1)
            || (is_read && prev_col_q && prev_col_write_q
            && (wtr_s_2 || (wtr_l_2 && group == prev_group_q)))
            || (is_write && col_now && !col_write_q && rtw_1)
            || (is_write && prev_col_q && !prev_col_write_q && rtw_2)
            || (row_q.cmd == ROW_PRE && bank == row_q.bank)
            || (aux_valid_q && aux_bank_kind && bank == aux_q.bank)
            || (is_read && entry_i[i].kind == REQ_HOST_RD && !credit_i);
      end
      col_live[i] = col_sel_i[i] && entry_i[i].valid && (is_read || is_write || is_forward) && !masked;
    end
  end

  // Pick the first live column candidate: urgent maintenance reads, then the oldest
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      col_win[i] = col_live[i] && !(|(col_live & order_i[i]));
    end
  end

  // Select the winner's fields with an AND-OR tree, which relies on the winner being one-hot and on
  // REQ_HOST_RD being zero
  always_comb begin
    win_idx     = '0;
    win_kind    = REQ_HOST_RD;
    win_addr    = '0;
    win_buf     = '0;
    win_dep     = '0;
    win_read    = 1'b0;
    win_write   = 1'b0;
    win_forward = 1'b0;
    win_retried = 1'b0;
    win_poison  = 1'b0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      win_idx     = win_idx | (col_win[i] ? ENTRY_W'(i) : '0);
      win_kind    = req_kind_e'(win_kind | (col_win[i] ? entry_i[i].kind : REQ_HOST_RD));
      win_addr    = win_addr | (col_win[i] ? entry_i[i].addr : '0);
      win_buf     = win_buf | (col_win[i] ? entry_i[i].buf_idx : '0);
      win_dep     = win_dep | (col_win[i] ? entry_i[i].dep : '0);
      win_read    = win_read | (col_win[i] && entry_i[i].phase == PH_READ);
      win_write   = win_write | (col_win[i] && entry_i[i].phase == PH_WRITE);
      win_forward = win_forward | (col_win[i] && entry_i[i].phase == PH_FORWARD);
      win_retried = win_retried | (col_win[i] && entry_i[i].retried);
      win_poison  = win_poison | (col_win[i] && entry_i[i].poison);
    end
  end

  // Collect the winner's bank by the command it needs
  always_comb begin
    win_read_banks  = '0;
    win_write_banks = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      if (col_win[i] && entry_i[i].phase == PH_READ) begin
        win_read_banks = win_read_banks | bank_hot_i[i];
      end else if (col_win[i] && entry_i[i].phase != PH_FORWARD) begin
        win_write_banks = win_write_banks | bank_hot_i[i];
      end
    end
  end

  // Recheck the winner against the current status, which includes the command of the previous cycle.
  // The bank status and block_bank_i arrive late, so they meet the winner's banks in a single AND-OR,
  // with the block last. A forward needs no bank and goes at once.
  assign win_bank = bank_of(win_addr);
  assign win_ready_banks = (win_read_banks & tim_i.rd_ok) | (win_write_banks & tim_i.wr_ok);
  assign col_bank_go = |(win_ready_banks & ~block_bank_i);
  assign col_go = win_forward || col_bank_go;

  // Close the row with the access when nothing else queued wants it
  assign auto_pre = !(|(col_win & shared_i)) && !(win_read && kind_rmw(win_kind));

  always_comb begin
    col_d = '{cmd: COL_NOP, bank: win_bank, col: win_addr.col};
    if (col_go && win_read) col_d.cmd = auto_pre ? COL_RDA : COL_RD;
    if (col_go && win_write) col_d.cmd = auto_pre ? COL_WRA : COL_WR;
  end

  assign kind_d = win_forward ? REQ_FORWARD : win_kind;
  assign entry_d = win_idx;
  assign buf_d = win_buf;
  assign retry_d = win_read && win_retried;
  assign poison_d = win_write && win_poison;
  assign new_profile_d = win_write && win_kind == REQ_MIGRATE;
  assign addr_d = win_addr;

  // Mask the row candidates that this cycle's commands have made illegal
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      bank_t bank;
      logic  masked;
      bank = bank_of(entry_i[i].addr);
      masked = hold_q || aux_valid_q || row_stop_now
          || (row_q.cmd inside {ROW_ACT, ROW_REFPB} && row_q.bank[BANK_W-1-:SID_W] == entry_i[i].addr.sid)
          || (row_q.cmd != ROW_NOP && row_q.bank == bank)
          || (col_now && col_q.bank == bank);
      row_live[i] = row_sel_i[i] && entry_i[i].valid && !entry_i[i].hit
          && (entry_i[i].phase == PH_READ || entry_i[i].phase == PH_WRITE) && !masked;
    end
  end

  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      row_win[i] = row_live[i] && !(|(row_live & order_i[i]));
    end
  end

  always_comb begin
    rwin_any  = |row_win;
    rwin_addr = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      rwin_addr = rwin_addr | (row_win[i] ? entry_i[i].addr : '0);
    end
  end

  // Precharge an open bank, activate a closed one; yield to a column command on the same bank
  assign rwin_bank = bank_of(rwin_addr);
  assign row_pre   = open_i[rwin_bank];
  assign row_col_clash = !win_forward && win_bank == rwin_bank;
  always_comb begin
    if (row_pre) row_go = tim_i.pre_ok[rwin_bank] && open_row_i[rwin_bank] != rwin_addr.row;
    else row_go = tim_i.act_ok[rwin_bank] && !block_bank_i[rwin_bank];
    row_go = row_go && rwin_any && !(col_bank_go && row_col_clash);
  end

  // Activate or precharge at once for a request that finds the queue empty
  assign alloc_bank = bank_of(alloc_addr_i);
  assign alloc_hot  = NUM_BANKS'(1) << alloc_bank;
  always_comb begin
    logic clear;
    clear = empty_i && alloc_i && !hold_q && !aux_valid_q && !row_stop_now
        && !(row_q.cmd inside {ROW_ACT, ROW_REFPB}
        && row_q.bank[BANK_W-1-:SID_W] == alloc_addr_i.sid)
        && !(row_q.cmd != ROW_NOP && row_q.bank == alloc_bank)
        && !(col_now && col_q.bank == alloc_bank);
    bypass_act = clear && !open_i[alloc_bank] && |(alloc_hot & tim_i.act_ok & ~block_bank_i);
    bypass_pre = clear && open_i[alloc_bank] && open_row_i[alloc_bank] != alloc_addr_i.row
        && tim_i.pre_ok[alloc_bank];
  end

  always_comb begin
    row_d = '{cmd: ROW_NOP, bank: '0, row: '0};
    if (aux_fire) row_d = '{cmd: aux_q.cmd, bank: aux_q.bank, row: aux_q.row};
    else if (row_go)
      row_d = '{cmd: row_pre ? ROW_PRE : ROW_ACT, bank: rwin_bank, row: rwin_addr.row};
    else if (bypass_act) row_d = '{cmd: ROW_ACT, bank: alloc_bank, row: alloc_addr_i.row};
    else if (bypass_pre) row_d = '{cmd: ROW_PRE, bank: alloc_bank, row: alloc_addr_i.row};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q           <= 1'b1;
      aux_valid_q      <= 1'b0;
      aux_q            <= '{cmd: ROW_NOP, bank: '0, row: '0};
      aux_ack_q        <= 1'b0;
      row_q            <= '{cmd: ROW_NOP, bank: '0, row: '0};
      col_q            <= '{cmd: COL_NOP, bank: '0, col: '0};
      col_write_q      <= 1'b0;
      col_group_q      <= '0;
      prev_col_q       <= 1'b0;
      prev_col_write_q <= 1'b0;
      prev_group_q     <= '0;
      prev_stop_q      <= 1'b0;
      forward_q        <= 1'b0;
      kind_q           <= REQ_HOST_RD;
      entry_q          <= '0;
      buf_q            <= '0;
      retry_q          <= 1'b0;
      poison_q         <= 1'b0;
      new_profile_q    <= 1'b0;
      addr_q           <= '0;
    end else begin
      hold_q           <= hold_i;
      aux_valid_q      <= aux_valid_d;
      aux_q            <= aux_d;
      aux_ack_q        <= aux_ack_d;
      row_q            <= row_d;
      col_q            <= col_d;
      col_write_q      <= col_d.cmd inside {COL_WR, COL_WRA};
      col_group_q      <= win_bank[BANK_W-1:BA_W];
      prev_col_q       <= col_now;
      prev_col_write_q <= col_write_q;
      prev_group_q     <= col_group_q;
      prev_stop_q      <= row_stop_now;
      forward_q        <= win_forward;
      kind_q           <= kind_d;
      entry_q          <= entry_d;
      buf_q            <= buf_d;
      retry_q          <= retry_d;
      poison_q         <= poison_d;
      new_profile_q    <= new_profile_d;
      addr_q           <= addr_d;
    end
  end

  assign row_cmd_o = row_q;
  assign col_cmd_o = col_q;
  assign col_kind_o = kind_q;
  assign col_entry_o = entry_q;
  assign col_buf_o = buf_q;
  assign col_retry_o = retry_q;
  assign col_poison_o = poison_q;
  assign col_new_profile_o = new_profile_q;
  assign col_addr_o = addr_q;
  assign payload_idx_o = win_idx;

  // Report this edge's issue to the queue. A forward winner always goes, so its reports skip the late
  // go bit.
  assign issue_o = col_go ? col_win : '0;
  assign col_winner_o = col_win;
  assign col_go_o = col_go;
  always_comb begin
    forward_done_o = '0;
    if (win_forward) forward_done_o[win_dep] = 1'b1;
  end
  assign credit_take_o = win_forward || (col_go && win_read && win_kind == REQ_HOST_RD);
  assign read_issue_o = col_go && win_read;

  // Report the bank changes of the commands issued a cycle ago, so that the entries' row compares
  // start from registers. The masks on row_q and col_q above keep the pick off those banks while
  // their state is one cycle old.
  assign bank_event_o = '{
          act: row_q.cmd == ROW_ACT,
          act_bank: row_q.bank,
          act_row: row_q.row,
          close_row: row_q.cmd == ROW_PRE,
          close_row_bank: row_q.bank,
          close_all: row_q.cmd == ROW_PREA,
          close_col: col_q.cmd inside {COL_RDA, COL_WRA},
          close_col_bank: col_q.bank
      };

`ifndef SYNTHESIS
  // Status seen when this cycle's commands were picked
  // A full copy of the status, of which the assertions read the command flags
  /* verilator lint_off UNUSEDSIGNAL */
  tim_status_t tim_past_q;
  /* verilator lint_on UNUSEDSIGNAL */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) tim_past_q <= '0;
    else tim_past_q <= tim_i;
  end
`endif

  `LK_ASSERT(OneRowSource, $onehot0({aux_fire, row_go, bypass_act || bypass_pre}))
  `LK_ASSERT(OneColWinner, $onehot0(col_win))
  `LK_ASSERT(CreditHeld, credit_take_o |-> credit_i)
  `LK_ASSERT(HoldStops, $past(hold_q)
                        |-> row_q.cmd == ROW_NOP && col_q.cmd == COL_NOP && !forward_q)
  `LK_ASSERT(ForwardNoColumn, forward_q |-> col_q.cmd == COL_NOP)
  `LK_ASSERT(RowColBank, row_q.cmd == ROW_PRE && col_now |-> row_q.bank != col_q.bank)
  `LK_ASSERT(ActReady, row_q.cmd == ROW_ACT |-> (tim_past_q.act_ok[row_q.bank]))
  `LK_ASSERT(PreReady, row_q.cmd == ROW_PRE |-> (tim_past_q.pre_ok[row_q.bank]))
  `LK_ASSERT(RefpbReady, row_q.cmd == ROW_REFPB |-> (tim_past_q.refpb_ok[row_q.bank]))
  `LK_ASSERT(PreaReady, row_q.cmd == ROW_PREA |-> (tim_past_q.prea_ok))
  `LK_ASSERT(RefabReady, row_q.cmd == ROW_REFAB |-> (tim_past_q.refab_ok))
  `LK_ASSERT(PdeReady, row_q.cmd == ROW_PDE |-> (tim_past_q.pde_ok))
  `LK_ASSERT(PdxReady, row_q.cmd == ROW_PDX |-> (tim_past_q.pdx_ok))
  `LK_ASSERT(SreReady, row_q.cmd == ROW_SRE |-> (tim_past_q.sre_ok))
  `LK_ASSERT(SrxReady, row_q.cmd == ROW_SRX |-> (tim_past_q.srx_ok))
  `LK_ASSERT(ReadReady, col_q.cmd inside {COL_RD, COL_RDA} |-> (tim_past_q.rd_ok[col_q.bank]))
  `LK_ASSERT(WriteReady, col_q.cmd inside {COL_WR, COL_WRA} |-> (tim_past_q.wr_ok[col_q.bank]))
  `LK_ASSERT_KNOWN(RowKnown, row_q)
  `LK_ASSERT_KNOWN(ColKnown, col_q)
endmodule
