// First pick level: registered candidates per group and per SID
module lk_sched_select
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Reads the state, line and rank fields of the entries
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t [SCHED_DEPTH-1:0]                  entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] older_i,
    input  logic   [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] order_i,
    input  logic   [  NUM_BANKS-1:0]                  act_ok_i,
    input  logic   [  NUM_BANKS-1:0]                  pre_ok_i,
    input  logic   [  NUM_BANKS-1:0]                  rd_ok_i,
    input  logic   [  NUM_BANKS-1:0]                  wr_ok_i,
    input  logic   [  NUM_BANKS-1:0]                  block_bank_i,
    input  logic   [  NUM_BANKS-1:0]                  open_i,
    input  logic                                      write_mode_i,
    input  logic                                      credit_i,
    input  logic                                      urgent_i,
    input  logic   [    ENTRY_W-1:0]                  urgent_idx_i,
    input  logic   [    ENTRY_W-1:0]                  urgent_rank_i,
    input  bank_t                                     urgent_bank_i,
    output logic   [SCHED_DEPTH-1:0][  NUM_BANKS-1:0] bank_hot_o,
    output logic   [SCHED_DEPTH-1:0]                  col_sel_o,
    output logic   [SCHED_DEPTH-1:0]                  row_sel_o,
    output logic   [SCHED_DEPTH-1:0]                  shared_o,
    output logic   [SCHED_DEPTH-1:0]                  write_ready_o,
    output logic   [SCHED_DEPTH-1:0]                  read_ready_o,
    output logic   [SCHED_DEPTH-1:0]                  maint_block_o,
    output logic   [SCHED_DEPTH-1:0]                  maint_first_o
);
  `include "lk_assert.svh"

  logic [SCHED_DEPTH-1:0] col_ok, fwd_ok, row_need, is_fwd;
  logic [SCHED_DEPTH-1:0] eligible_hit, row_user;
  logic [SCHED_DEPTH-1:0] bank_row;
  logic [SCHED_DEPTH-1:0] col_set, row_ok;
  logic [SCHED_DEPTH-1:0] fwd_set, access_set;
  logic [SCHED_DEPTH-1:0] col_sel_d, col_sel_q;
  logic [SCHED_DEPTH-1:0] row_sel_d, row_sel_q;
  logic [SCHED_DEPTH-1:0][  NUM_BANKS-1:0] bank_hot;
  logic [  NUM_BANKS-1:0][SCHED_DEPTH-1:0] bank_member;
  logic [NUM_BANKS-1:0] eligible_d, eligible_q;
  logic [SCHED_DEPTH-1:0] shared_d, shared_q;
  logic [SCHED_DEPTH-1:0] maint_urgent;
  logic [SCHED_DEPTH-1:0] maint_block_d, maint_block_q;
  logic [SCHED_DEPTH-1:0] maint_urgent_q;
  logic [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] same_sid, same_group, same_bank;
  logic [NUM_BANKS-1:0] rd_ready, wr_ready, row_ready;

  // Combine the bank flags first, so that each entry looks up three of them. A bank is precharged
  // only while it held no eligible hit in the previous cycle.
  assign rd_ready  = rd_ok_i & ~block_bank_i;
  assign wr_ready  = wr_ok_i & ~block_bank_i;
  assign row_ready = (~open_i & act_ok_i & ~block_bank_i) | (open_i & pre_ok_i & ~eligible_q);

  // Decode the bank of every entry once. The look-ups below are AND-OR trees over the one-hot bank,
  // which map to far fewer cells than a multiplexer tree per entry.
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_hot
    assign bank_hot[i] = NUM_BANKS'(1) << bank_of(entry_i[i].addr);
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_member
      assign bank_member[b][i] = bank_hot[i][b];
    end
  end

  // Classify every entry against its bank
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      logic ready, data_ok, read_pend, write_ready, read_mode, urgent_block;
      ready = entry_i[i].valid && entry_i[i].resolved && !entry_i[i].waits;
      data_ok = !kind_wds(entry_i[i].kind) || entry_i[i].data_ready;
      read_pend = ready && entry_i[i].phase == PH_READ && entry_i[i].ccol_read_ok;
      write_ready = ready && entry_i[i].phase == PH_WRITE && data_ok && !entry_i[i].fwd_pending
          && entry_i[i].ccol_write_ok;
      read_mode = !write_mode_i || kind_any_dir(entry_i[i].kind);
      urgent_block = (urgent_i && urgent_bank_i == bank_of(entry_i[i].addr) &&
                      entry_i[i].rank > urgent_rank_i) || maint_block_q[i];
      maint_urgent[i] = read_pend && entry_i[i].maint_aged;

      // Column command ready now
      col_ok[i] = entry_i[i].hit && !urgent_block
          && ((read_pend && read_mode && (entry_i[i].kind != REQ_HOST_RD || credit_i)
          && |(bank_hot[i] & rd_ready))
          || (write_ready && write_mode_i && |(bank_hot[i] & wr_ready)));
      is_fwd[i] = entry_i[i].phase == PH_FORWARD;
      fwd_ok[i] = entry_i[i].valid && is_fwd[i] && entry_i[i].data_ready && credit_i;

      // Hits that keep their row open, and all queued users of the row
      eligible_hit[i] = entry_i[i].hit && !urgent_block
          && ((read_pend && read_mode) || (write_ready && write_mode_i));
      row_user[i] = entry_i[i].valid && entry_i[i].hit
          && (entry_i[i].phase == PH_READ || entry_i[i].phase == PH_WRITE
          || (entry_i[i].phase == PH_READ_WAIT && kind_rmw(entry_i[i].kind)));
      write_ready_o[i] = write_ready;
      read_ready_o[i] = read_pend && !kind_any_dir(entry_i[i].kind);

      // Row command needed, and the bank's row timing. Only an entry that could take the column
      // asks for its row, so that a row is never opened for an entry that still waits.
      row_need[i] = !entry_i[i].hit && !urgent_block
          && ((read_pend && read_mode) || (write_ready && write_mode_i));
      bank_row[i] = |(bank_hot[i] & row_ready);
    end
  end

  assign row_ok  = row_need & bank_row;
  assign col_set = col_ok | fwd_ok;

  // Compare the banks of every pair of entries once
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_pair
    for (genvar j = 0; j < SCHED_DEPTH; j++) begin : g_with
      if (j > i) begin : g_upper
        assign same_sid[i][j]   = entry_i[i].addr.sid == entry_i[j].addr.sid;
        assign same_group[i][j] = same_sid[i][j] && entry_i[i].addr.bg == entry_i[j].addr.bg;
        assign same_bank[i][j]  = same_group[i][j] && entry_i[i].addr.ba == entry_i[j].addr.ba;
      end else if (j < i) begin : g_lower
        assign same_sid[i][j]   = same_sid[j][i];
        assign same_group[i][j] = same_group[j][i];
        assign same_bank[i][j]  = same_bank[j][i];
      end else begin : g_self
        assign same_sid[i][j]   = 1'b0;
        assign same_group[i][j] = 1'b0;
        assign same_bank[i][j]  = 1'b0;
      end
    end
  end

  // Keep the first column candidate of each group in pick order, forwards forming a group of their own.
  // Split the candidates by kind first, so that no pair term needs a multiplexer.
  assign fwd_set    = col_set & is_fwd;
  assign access_set = col_set & ~is_fwd;

  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      logic beaten;
      if (is_fwd[i]) beaten = |(fwd_set & order_i[i]);
      else beaten = |(access_set & order_i[i] & same_group[i]);
      col_sel_d[i] = col_set[i] && !beaten;
    end
  end

  // Look for eligible hits per bank. An entry that lost its hit at the last edge finds its bank
  // closed, so its own hit never holds back its precharge.
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) eligible_d[b] = |(eligible_hit & bank_member[b]);
  end

  // Look for other users of the row in the same bank
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) shared_d[i] = |(row_user & same_bank[i]);
  end

  // Hold back younger entries of the bank of a maintenance read past its cap
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      maint_block_d[i] = |(maint_urgent & same_bank[i] & older_i[i]);
    end
  end

  // Keep the first row candidate of each SID in pick order
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      row_sel_d[i] = row_ok[i] && !(|(row_ok & order_i[i] & same_sid[i]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_sel_q      <= '0;
      row_sel_q      <= '0;
      eligible_q     <= '0;
      shared_q       <= '0;
      maint_block_q  <= '0;
      maint_urgent_q <= '0;
    end else begin
      col_sel_q      <= col_sel_d;
      row_sel_q      <= row_sel_d;
      eligible_q     <= eligible_d;
      shared_q       <= shared_d;
      maint_block_q  <= maint_block_d;
      maint_urgent_q <= maint_urgent;
    end
  end

  assign bank_hot_o = bank_hot;
  assign col_sel_o = col_sel_q;
  assign row_sel_o = row_sel_q;
  assign shared_o = shared_q;
  assign maint_block_o = maint_block_q;
  assign maint_first_o = maint_urgent_q;

  // Check the per-bank flag against the pair terms of every entry
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_check
    `LK_ASSERT(EligibleMatchesPairs,
               |(bank_hot[i] & eligible_d) == (eligible_hit[i] || |(eligible_hit & same_bank[i])))
    `LK_ASSERT(UrgentRankMatchesAge,
               urgent_i && entry_i[i].valid && entry_i[urgent_idx_i].valid && urgent_idx_i != ENTRY_W'(i)
               |-> (entry_i[i].rank > urgent_rank_i) == older_i[i][urgent_idx_i])
  end
endmodule
