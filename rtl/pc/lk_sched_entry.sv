// Scheduler queue entry
module lk_sched_entry
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic        [      AGE_W-1:0] age_cap_i,
    input  logic        [      AGE_W-1:0] maint_age_cap_i,
    input  logic                          alloc_i,
    input  req_kind_e                     alloc_kind_i,
    input  pc_addr_t                      alloc_addr_i,
    input  logic        [    MERGE_W-1:0] alloc_buf_i,
    input  logic                          alloc_hit_i,
    input  logic                          alloc_data_i,
    input  logic        [    ENTRY_W-1:0] alloc_rank_i,
    input  logic                          alloc_pinned_i,
    input  logic        [CCOL_LINE_W-1:0] alloc_line_i,
    input  logic                          resolve_i,
    input  logic                          target_i,
    input  resolve_t                      resolve_info_i,
    input  logic                          issue_i,
    input  logic                          forward_done_i,
    input  logic                          rd_done_i,
    input  logic                          rd_ue_i,
    input  logic                          rd_ce_i,
    input  logic                          rd_held_i,
    input  complete_t   [            1:0] complete_i,
    input  rank_drop_t  [            1:0] rank_drop_i,
    input  logic                          buf_valid_i,
    input  logic        [    MERGE_W-1:0] buf_idx_i,
    input  bank_event_t                   bank_event_i,
    input  logic        [ CCOL_LINES-1:0] ccol_read_ok_i,
    input  logic        [ CCOL_LINES-1:0] ccol_write_ok_i,
    output entry_t                        entry_o,
    output logic                          complete_o,
    output logic                          issue_complete_o,
    output logic                          read_complete_o
);
  `include "lk_assert.svh"

  logic valid_d, valid_q;
  req_kind_e kind_d, kind_q;
  pc_addr_t addr_d, addr_q;
  logic [MERGE_W-1:0] buf_d, buf_q;
  phase_e phase_d, phase_q;
  logic resolved_d, resolved_q;
  logic waits_d, waits_q;
  logic [ENTRY_W-1:0] dep_d, dep_q;
  logic tail_d, tail_q;
  logic blocking_d, blocking_q;
  logic migrate_dep_d, migrate_dep_q;
  logic [FWD_CNT_W-1:0] fwd_cnt_d, fwd_cnt_q;
  logic retried_d, retried_q;
  logic poison_d, poison_q;
  logic data_d, data_q;
  logic hit_d, hit_q;
  logic [ENTRY_W-1:0] rank_d, rank_q;
  logic [AGE_W-1:0] age_d, age_q;
  logic pinned_d, pinned_q;
  logic [CCOL_LINE_W-1:0] line_d, line_q;
  logic line_read_ok_d, line_read_ok_q;
  logic line_write_ok_d, line_write_ok_q;
  logic                complete;
  logic                read_complete;
  logic                read_again;
  logic                read_retry;
  logic                read_write;
  bank_t               bank;
  logic  [ENTRY_W-1:0] rank_drop;

  assign bank = bank_of(addr_q);

  // Decide the step after decoded read data, and completion. A scrub writes back only a line that it
  // corrected, and a scrub that fails twice ends without a write, so that a transient fault never becomes
  // a stored poison. A read whose check column was not held is repeated without using the retry. This
  // block reads no other entry's completion, so that the completions of the queue form no loop.
  always_comb begin
    read_again = rd_held_i;
    read_retry = !rd_held_i && rd_ue_i && !retried_q && kind_retry(kind_q);
    read_write = !rd_held_i && !read_retry && kind_rmw(kind_q) &&
        !(kind_q == REQ_SCRUB && (rd_ue_i || !rd_ce_i));
    read_complete = rd_done_i && !read_again && !read_retry && !read_write;
    complete = (issue_i && phase_q != PH_READ) || read_complete;
  end

  // Count older entries that left last cycle
  always_comb begin
    rank_drop = '0;
    for (int k = 0; k < 2; k++) begin
      if (rank_drop_i[k].valid && rank_drop_i[k].rank < rank_q) rank_drop = rank_drop + 1'b1;
    end
  end

  always_comb begin
    valid_d       = valid_q;
    kind_d        = kind_q;
    addr_d        = addr_q;
    buf_d         = buf_q;
    phase_d       = phase_q;
    resolved_d    = resolved_q;
    waits_d       = waits_q;
    dep_d         = dep_q;
    tail_d        = tail_q;
    blocking_d    = blocking_q;
    migrate_dep_d = migrate_dep_q;
    retried_d     = retried_q;
    poison_d      = poison_q;
    data_d        = data_q;
    hit_d         = hit_q;
    rank_d        = rank_q - rank_drop;
    age_d         = (age_q == '1) ? age_q : age_q + 1'b1;
    pinned_d      = pinned_q;
    line_d        = line_q;

    // Track the open row of the bank
    if (bank_event_i.close_all
        || (bank_event_i.close_row && bank_event_i.close_row_bank == bank)
        || (bank_event_i.close_col && bank_event_i.close_col_bank == bank)) begin
      hit_d = 1'b0;
    end
    if (bank_event_i.act && bank_event_i.act_bank == bank)
      hit_d = (bank_event_i.act_row == addr_q.row);

    // Note write data arrival
    if (buf_valid_i && buf_idx_i == buf_q && (kind_wds(kind_q) || phase_q == PH_FORWARD)) begin
      data_d = 1'b1;
    end

    // Release when the entry waited on completes
    for (int k = 0; k < 2; k++) begin
      if (complete_i[k].valid && complete_i[k].idx == dep_q) waits_d = 1'b0;
    end

    // Take the hazard outcome
    if (resolve_i) begin
      resolved_d = 1'b1;
      waits_d    = resolve_info_i.waits;
      dep_d      = resolve_info_i.dep;
      tail_d     = !resolve_info_i.forward;
      if (resolve_info_i.forward) begin
        phase_d = PH_FORWARD;
        buf_d   = resolve_info_i.buf_idx;
        data_d  = resolve_info_i.data_ready;
      end
    end

    // Hand the line tail to a younger entry and note a read that waits on this one
    if (target_i) begin
      if (!resolve_info_i.forward) tail_d = 1'b0;
      if (resolve_info_i.read_waits) blocking_d = 1'b1;
      if (resolve_info_i.migrate_waits) migrate_dep_d = 1'b1;
    end

    // Advance on column issue
    if (issue_i && phase_q == PH_READ) phase_d = PH_READ_WAIT;

    // Advance on decoded read data
    if (rd_done_i) begin
      if (read_again) begin
        phase_d = PH_READ;
      end else if (read_retry) begin
        phase_d   = PH_READ;
        retried_d = 1'b1;
      end else if (read_write) begin
        phase_d  = PH_WRITE;
        poison_d = rd_ue_i;
      end
    end

    if (complete) valid_d = 1'b0;

    // Load a new request
    if (alloc_i) begin
      valid_d       = 1'b1;
      kind_d        = alloc_kind_i;
      addr_d        = alloc_addr_i;
      buf_d         = alloc_buf_i;
      phase_d       = kind_write_only(alloc_kind_i) ? PH_WRITE : PH_READ;
      resolved_d    = 1'b0;
      waits_d       = 1'b0;
      dep_d         = '0;
      tail_d        = 1'b0;
      blocking_d    = 1'b0;
      migrate_dep_d = 1'b0;
      retried_d     = 1'b0;
      poison_d      = 1'b0;
      data_d        = alloc_data_i;
      hit_d         = alloc_hit_i;
      rank_d        = alloc_rank_i;
      age_d         = '0;
      pinned_d      = alloc_pinned_i;
      line_d        = alloc_line_i;
    end
  end

  // Sample the flags of the pinned line a cycle late, which only delays an issue, because write_ok
  // stays high while the line is pinned and a read that issues after read_ok fell is repeated
  always_comb begin
    line_read_ok_d  = !pinned_q || ccol_read_ok_i[line_q];
    line_write_ok_d = !pinned_q || ccol_write_ok_i[line_q];
    if (alloc_i) begin
      line_read_ok_d  = 1'b0;
      line_write_ok_d = 1'b0;
    end
  end

  // Count forwards still to come from this write
  always_comb begin
    fwd_cnt_d = fwd_cnt_q;
    if (target_i && resolve_info_i.forward) fwd_cnt_d = fwd_cnt_d + 1'b1;
    if (forward_done_i) fwd_cnt_d = fwd_cnt_d - 1'b1;
    if (alloc_i) fwd_cnt_d = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= 1'b0;
      kind_q          <= REQ_HOST_RD;
      addr_q          <= '0;
      buf_q           <= '0;
      phase_q         <= PH_READ;
      resolved_q      <= 1'b0;
      waits_q         <= 1'b0;
      dep_q           <= '0;
      tail_q          <= 1'b0;
      blocking_q      <= 1'b0;
      migrate_dep_q   <= 1'b0;
      fwd_cnt_q       <= '0;
      retried_q       <= 1'b0;
      poison_q        <= 1'b0;
      data_q          <= 1'b0;
      hit_q           <= 1'b0;
      rank_q          <= '0;
      age_q           <= '0;
      pinned_q        <= 1'b0;
      line_q          <= '0;
      line_read_ok_q  <= 1'b0;
      line_write_ok_q <= 1'b0;
    end else begin
      valid_q         <= valid_d;
      kind_q          <= kind_d;
      addr_q          <= addr_d;
      buf_q           <= buf_d;
      phase_q         <= phase_d;
      resolved_q      <= resolved_d;
      waits_q         <= waits_d;
      dep_q           <= dep_d;
      tail_q          <= tail_d;
      blocking_q      <= blocking_d;
      migrate_dep_q   <= migrate_dep_d;
      fwd_cnt_q       <= fwd_cnt_d;
      retried_q       <= retried_d;
      poison_q        <= poison_d;
      data_q          <= data_d;
      hit_q           <= hit_d;
      rank_q          <= rank_d;
      age_q           <= age_d;
      pinned_q        <= pinned_d;
      line_q          <= line_d;
      line_read_ok_q  <= line_read_ok_d;
      line_write_ok_q <= line_write_ok_d;
    end
  end

  assign entry_o = '{
          valid: valid_q,
          kind: kind_q,
          addr: addr_q,
          buf_idx: buf_q,
          phase: phase_q,
          resolved: resolved_q,
          waits: waits_q,
          dep: dep_q,
          tail: tail_q,
          blocking: blocking_q,
          fwd_pending: fwd_cnt_q != '0,
          retried: retried_q,
          poison: poison_q,
          data_ready: data_q,
          hit: hit_q,
          rank: rank_q,
          aged: age_q >= age_cap_i,
          maint_aged: kind_maint(kind_q) && age_q >= maint_age_cap_i,
          migrate_dep: migrate_dep_q,
          ccol_pinned: pinned_q,
          ccol_line: line_q,
          ccol_read_ok: line_read_ok_q,
          ccol_write_ok: line_write_ok_q
      };

  assign complete_o = valid_q && complete;

  // Completion with and without a column issue, which the queue selects by the late go bit
  assign issue_complete_o = valid_q && (phase_q != PH_READ || read_complete);
  assign read_complete_o = valid_q && read_complete;

  `LK_ASSERT(AllocFree, alloc_i |-> !valid_q)
  `LK_ASSERT(IssueReady, issue_i |-> valid_q && resolved_q && !waits_q && phase_q != PH_READ_WAIT)
  `LK_ASSERT(IssueHit, issue_i && phase_q != PH_FORWARD |-> hit_q)
  `LK_ASSERT(WriteData, issue_i && phase_q == PH_WRITE |-> (data_q || !kind_wds(kind_q
                        )) && fwd_cnt_q == '0)
  `LK_ASSERT(ForwardData, issue_i && phase_q == PH_FORWARD |-> data_q)
  `LK_ASSERT(RdDoneInFlight, rd_done_i |-> valid_q && phase_q == PH_READ_WAIT)
  `LK_ASSERT(ResolveOnce, resolve_i |-> valid_q && !resolved_q)
  `LK_ASSERT(ForwardCount, forward_done_i |-> fwd_cnt_q != '0)
  `LK_ASSERT(HeldPinned, rd_done_i && rd_held_i |-> pinned_q)
  `LK_ASSERT(ReadLineOk, issue_i && phase_q == PH_READ && pinned_q |-> $past(line_read_ok_q))
  `LK_ASSERT(WriteLineOk, issue_i && phase_q == PH_WRITE && pinned_q |-> $past(line_write_ok_q))
endmodule
