// Pseudo-channel scheduler
module lk_sched
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                                          clk_i,
    // The assertion macros sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  sched_cfg_t                                    cfg_i,
    input  timing_t                                       timing_i,
    input  logic                                          host_valid_i,
    input  sched_req_t                                    host_req_i,
    output logic                                          host_ready_o,
    input  logic                                          cb_valid_i,
    input  sched_req_t                                    cb_req_i,
    output logic                                          cb_ready_o,
    input  logic                                          cb_wb_wait_i,
    input  logic                                          maint_valid_i,
    input  sched_req_t                                    maint_req_i,
    output logic                                          maint_ready_o,
    input  logic        [CCOL_LINES-1:0]                  ccol_read_ok_i,
    input  logic        [CCOL_LINES-1:0]                  ccol_write_ok_i,
    output logic        [           1:0]                  ccol_unpin_valid_o,
    output logic        [           1:0][CCOL_LINE_W-1:0] ccol_unpin_line_o,
    input  logic                                          buf_ready_valid_i,
    input  logic        [   MERGE_W-1:0]                  buf_ready_idx_i,
    input  logic                                          rd_done_valid_i,
    input  rd_done_t                                      rd_done_i,
    input  logic                                          pool_free_i,
    input  tim_status_t                                   tim_i,
    input  bank_ready_t                                   tim_early_i,
    input  logic                                          aux_valid_i,
    input  aux_row_t                                      aux_i,
    output logic                                          aux_ready_o,
    input  logic        [ NUM_BANKS-1:0]                  block_bank_i,
    input  logic                                          hold_i,
    output row_cmd_t                                      row_cmd_o,
    output col_cmd_t                                      col_cmd_o,
    output col_info_t                                     col_info_o,
    output logic        [           1:0]                  host_free_o,
    output logic        [ NUM_BANKS-1:0]                  bank_pending_o,
    output logic                                          empty_o,
    output logic                                          inflight_o
);
  `include "lk_assert.svh"

  localparam int unsigned CREDIT_W = POOL_W + 1;

  // Fields read only when a command issues
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    profile_id_t       profile;
    profile_id_t       new_profile;
    ccol_ref_t         ccol;
  } payload_t;

  localparam int unsigned PAYLOAD_W = $bits(payload_t);

  entry_t     [SCHED_DEPTH-1:0]                  entry;
  logic       [SCHED_DEPTH-1:0]                  entry_valid;
  logic       [SCHED_DEPTH-1:0]                  entry_complete;
  logic       [SCHED_DEPTH-1:0]                  issue_complete;
  logic       [SCHED_DEPTH-1:0]                  read_complete;
  bank_t      [SCHED_DEPTH-1:0]                  entry_bank;
  logic       [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] older;
  logic       [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] order;

  logic                                          alloc;
  logic       [    ENTRY_W-1:0]                  alloc_idx;
  sched_req_t                                    alloc_req;
  logic       [    ENTRY_W-1:0]                  alloc_rank;
  logic                                          alloc_hit;
  logic                                          alloc_data;

  logic                                          resolve;
  logic       [    ENTRY_W-1:0]                  resolve_idx;
  bank_t                                         resolve_bank;
  logic       [SCHED_DEPTH-1:0]                  target;
  resolve_t                                      resolve_info;

  logic [SCHED_DEPTH-1:0] col_sel, row_sel;
  logic [SCHED_DEPTH-1:0][NUM_BANKS-1:0] bank_hot;
  logic [SCHED_DEPTH-1:0] shared;
  logic [SCHED_DEPTH-1:0] write_ready, read_ready;
  logic [SCHED_DEPTH-1:0] maint_block, maint_first;
  logic  [NUM_BANKS-1:0]            bank_open;
  logic  [NUM_BANKS-1:0][ROW_W-1:0] bank_row;
  logic                             urgent;
  logic  [  ENTRY_W-1:0]            urgent_idx;
  logic  [  ENTRY_W-1:0]            urgent_rank;
  bank_t                            urgent_bank;
  logic                             write_mode;

  logic [SCHED_DEPTH-1:0] issue, forward_done, rd_hit;
  logic [SCHED_DEPTH-1:0] col_winner, depart_go;
  logic col_go, credit_take, read_issue;
  bank_event_t               bank_event;
  logic        [ENTRY_W-1:0] payload_idx;
  payload_t payload_wdata, payload_rdata;
  req_kind_e               col_kind;
  logic      [ENTRY_W-1:0] col_entry;
  logic      [MERGE_W-1:0] col_buf;
  logic col_retry, col_poison, col_new_profile;
  pc_addr_t                      col_addr;

  complete_t  [1:0]              complete;
  req_kind_e  [1:0]              complete_kind;
  logic       [1:0][MERGE_W-1:0] complete_buf;
  logic       [1:0]              leave;
  bank_t      [1:0]              leave_bank;
  complete_t  [1:0]              dropped_q;
  rank_drop_t [1:0]              rank_drop;
  logic [MERGE_DEPTH-1:0] buf_ready_d, buf_ready_q;
  logic [CREDIT_W-1:0] credit_d, credit_q;
  logic [ENTRY_W:0] inflight_d, inflight_q;
  logic ue_return;
  logic [SCHED_DEPTH-1:0] entry_pinned;
  logic [1:0] unpin_d, unpin_q, unpin_go, unpin_idle;
  logic [1:0][CCOL_LINE_W-1:0] unpin_line_d, unpin_line_q, unpin_line_go, unpin_line_idle;

  // Allocation and occupancy
  lk_sched_enq u_enq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .maint_age_cap_i(cfg_i.maint_age_cap),
      .host_valid_i   (host_valid_i),
      .host_req_i     (host_req_i),
      .host_ready_o   (host_ready_o),
      .cb_valid_i     (cb_valid_i),
      .cb_req_i       (cb_req_i),
      .cb_ready_o     (cb_ready_o),
      .maint_valid_i  (maint_valid_i),
      .maint_req_i    (maint_req_i),
      .maint_ready_o  (maint_ready_o),
      .valid_i        (entry_valid),
      .complete_i     (complete),
      .complete_kind_i(complete_kind),
      .alloc_o        (alloc),
      .alloc_idx_o    (alloc_idx),
      .alloc_req_o    (alloc_req),
      .alloc_rank_o   (alloc_rank),
      .host_free_o    (host_free_o)
  );

  // Write data already in the store when its entry arrives
  always_comb begin
    logic arriving;
    arriving   = buf_ready_valid_i && buf_ready_idx_i == alloc_req.buf_idx;
    alloc_data = !kind_wds(alloc_req.kind) || buf_ready_q[alloc_req.buf_idx] || arriving;
  end

  // Queue entries
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_entry
    lk_sched_entry u_entry (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .age_cap_i      (cfg_i.age_cap),
        .maint_age_cap_i(cfg_i.maint_age_cap),
        .alloc_i        (alloc && alloc_idx == ENTRY_W'(i)),
        .alloc_kind_i   (alloc_req.kind),
        .alloc_addr_i   (alloc_req.addr),
        .alloc_buf_i    (alloc_req.buf_idx),
        .alloc_hit_i    (alloc_hit),
        .alloc_data_i   (alloc_data),
        .alloc_rank_i   (alloc_rank),
        .alloc_pinned_i (alloc_req.ccol.pinned),
        .alloc_line_i   (alloc_req.ccol.line),
        .resolve_i      (resolve && resolve_idx == ENTRY_W'(i)),
        .target_i       (target[i]),
        .resolve_info_i (resolve_info),
        .issue_i        (issue[i]),
        .forward_done_i (forward_done[i]),
        .rd_done_i      (rd_hit[i]),
        .rd_ue_i        (rd_done_i.ue),
        .rd_ce_i        (rd_done_i.ce),
        .rd_held_i      (rd_done_i.held),
        .complete_i     (complete),
        .rank_drop_i    (rank_drop),
        .buf_valid_i    (buf_ready_valid_i),
        .buf_idx_i      (buf_ready_idx_i),
        .bank_event_i   (bank_event),
        .ccol_read_ok_i (ccol_read_ok_i),
        .ccol_write_ok_i(ccol_write_ok_i),
        .entry_o         (entry[i]),
        .complete_o      (entry_complete[i]),
        .issue_complete_o(issue_complete[i]),
        .read_complete_o (read_complete[i])
    );
    assign entry_valid[i]  = entry[i].valid;
    assign entry_bank[i]   = bank_of(entry[i].addr);
    assign entry_pinned[i] = entry[i].ccol_pinned;
    assign rd_hit[i]       = rd_done_valid_i && rd_done_i.entry == ENTRY_W'(i);
  end

  lk_sched_age u_age (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc),
      .alloc_idx_i(alloc_idx),
      .first_i    (maint_first),
      .older_o    (older),
      .order_o    (order)
  );

  lk_sched_hazard u_hazard (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_i       (alloc),
      .alloc_idx_i   (alloc_idx),
      .alloc_kind_i  (alloc_req.kind),
      .alloc_addr_i  (alloc_req.addr),
      .entry_i       (entry),
      .complete_i    (complete),
      .buf_valid_i   (buf_ready_valid_i),
      .buf_idx_i     (buf_ready_idx_i),
      .urgent_i      (urgent),
      .urgent_idx_i  (urgent_idx),
      .resolve_o     (resolve),
      .resolve_idx_o (resolve_idx),
      .resolve_bank_o(resolve_bank),
      .target_o      (target),
      .resolve_info_o(resolve_info)
  );

  lk_sched_bank u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bank_event_i  (bank_event),
      .alloc_i       (alloc),
      .alloc_addr_i  (alloc_req.addr),
      .alloc_hit_o   (alloc_hit),
      .forward_i     (resolve && resolve_info.forward),
      .forward_bank_i(resolve_bank),
      .leave_i       (leave),
      .leave_bank_i  (leave_bank),
      .open_o        (bank_open),
      .open_row_o    (bank_row),
      .pending_o     (bank_pending_o)
  );

  lk_sched_dir u_dir (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_high_i    (cfg_i.wr_high),
      .wr_low_i     (cfg_i.wr_low),
      .entry_i      (entry),
      .older_i      (older),
      .write_ready_i(write_ready),
      .read_ready_i (read_ready),
      .maint_block_i(maint_block),
      .wb_wait_i    (cb_wb_wait_i),
      .urgent_o     (urgent),
      .urgent_idx_o (urgent_idx),
      .urgent_rank_o(urgent_rank),
      .urgent_bank_o(urgent_bank),
      .write_mode_o (write_mode)
  );

  // Register the candidates on the early readiness, since they are picked a cycle later
  lk_sched_select u_select (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .entry_i      (entry),
      .older_i      (older),
      .order_i      (order),
      .act_ok_i     (tim_early_i.act_ok),
      .pre_ok_i     (tim_early_i.pre_ok),
      .rd_ok_i      (tim_early_i.rd_ok),
      .wr_ok_i      (tim_early_i.wr_ok),
      .block_bank_i (block_bank_i),
      .open_i       (bank_open),
      .write_mode_i (write_mode),
      .credit_i     (credit_q != '0),
      .urgent_i     (urgent),
      .urgent_idx_i (urgent_idx),
      .urgent_rank_i(urgent_rank),
      .urgent_bank_i(urgent_bank),
      .bank_hot_o   (bank_hot),
      .col_sel_o    (col_sel),
      .row_sel_o    (row_sel),
      .shared_o     (shared),
      .write_ready_o(write_ready),
      .read_ready_o (read_ready),
      .maint_block_o(maint_block),
      .maint_first_o(maint_first)
  );

  lk_sched_pick u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .timing_i         (timing_i),
      .entry_i          (entry),
      .order_i          (order),
      .bank_hot_i       (bank_hot),
      .col_sel_i        (col_sel),
      .row_sel_i        (row_sel),
      .tim_i            (tim_i),
      .block_bank_i     (block_bank_i),
      .hold_i           (hold_i),
      .aux_valid_i      (aux_valid_i),
      .aux_i            (aux_i),
      .aux_ready_o      (aux_ready_o),
      .credit_i         (credit_q != '0),
      .open_i           (bank_open),
      .open_row_i       (bank_row),
      .shared_i         (shared),
      .empty_i          (empty_o),
      .alloc_i          (alloc),
      .alloc_addr_i     (alloc_req.addr),
      .row_cmd_o        (row_cmd_o),
      .col_cmd_o        (col_cmd_o),
      .col_kind_o       (col_kind),
      .col_entry_o      (col_entry),
      .col_buf_o        (col_buf),
      .col_retry_o      (col_retry),
      .col_poison_o     (col_poison),
      .col_new_profile_o(col_new_profile),
      .col_addr_o       (col_addr),
      .payload_idx_o    (payload_idx),
      .issue_o          (issue),
      .col_winner_o     (col_winner),
      .col_go_o         (col_go),
      .forward_done_o   (forward_done),
      .credit_take_o    (credit_take),
      .read_issue_o     (read_issue),
      .bank_event_o     (bank_event)
  );

  // Port, tag and profiles, read in the pick cycle for the command register
  assign payload_wdata = '{
          port: alloc_req.port,
          tag: alloc_req.tag,
          profile: alloc_req.profile,
          new_profile: alloc_req.new_profile,
          ccol: alloc_req.ccol
      };

  lk_ram_1r1w #(
      .DEPTH(SCHED_DEPTH),
      .WIDTH(PAYLOAD_W)
  ) u_payload (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (alloc),
      .waddr_i(alloc_idx),
      .wdata_i(payload_wdata),
      .re_i   (1'b1),
      .raddr_i(payload_idx),
      .rdata_o(payload_rdata)
  );

  assign col_info_o = '{
          kind: col_kind,
          entry: col_entry,
          port: payload_rdata.port,
          tag: payload_rdata.tag,
          buf_idx: col_buf,
          profile: col_new_profile ? payload_rdata.new_profile : payload_rdata.profile,
          retry: col_retry,
          poison: col_poison,
          addr: col_addr,
          ccol: payload_rdata.ccol
      };

  // Split the departures on the column go bit, which arrives late from the bank status. Without it
  // no entry issues and an entry leaves only on its read data.
  assign depart_go = (col_winner & issue_complete) | (~col_winner & read_complete);

  // Entries that leave the queue this cycle: by column issue or forward, and by read data
  always_comb begin
    logic issue_leave, read_leave_go, read_leave_idle;
    issue_leave      = |(col_winner & issue_complete);
    read_leave_go    = |(depart_go & rd_hit);
    read_leave_idle  = |(read_complete & rd_hit);
    complete[0]      = '{valid: col_go && issue_leave, idx: payload_idx};
    complete[1]      = '{valid: col_go ? read_leave_go : read_leave_idle, idx: rd_done_i.entry};
    complete_kind[0] = entry[payload_idx].kind;
    complete_kind[1] = entry[rd_done_i.entry].kind;
    complete_buf[0]  = entry[payload_idx].buf_idx;
    complete_buf[1]  = entry[rd_done_i.entry].buf_idx;
  end

  // Entries that stop holding their bank; a forward stopped when it was resolved
  always_comb begin
    leave[0]      = col_go && |(col_winner & issue_complete) && entry[payload_idx].phase != PH_FORWARD;
    leave[1]      = complete[1].valid;
    leave_bank[0] = entry_bank[payload_idx];
    leave_bank[1] = entry_bank[rd_done_i.entry];
  end

  // Drop ranks of departed entries one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) dropped_q <= '0;
    else dropped_q <= complete;
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      rank_drop[k] = '{valid: dropped_q[k].valid, rank: entry[dropped_q[k].idx].rank};
    end
  end

  // Write data present per buffer slot
  always_comb begin
    buf_ready_d = buf_ready_q;
    for (int k = 0; k < 2; k++) begin
      logic release_slot;
      release_slot = complete[k].valid && kind_owns_buf(complete_kind[k]);
      if (release_slot && 32'(complete_buf[k]) < MERGE_DEPTH) buf_ready_d[complete_buf[k]] = 1'b0;
    end
    if (buf_ready_valid_i && 32'(buf_ready_idx_i) < MERGE_DEPTH) begin
      buf_ready_d[buf_ready_idx_i] = 1'b1;
    end
  end

  // Return-pool credits, given back by a host read that is read again
  assign ue_return = rd_done_valid_i && entry[rd_done_i.entry].kind == REQ_HOST_RD
      && (rd_done_i.held || (rd_done_i.ue && !entry[rd_done_i.entry].retried));

  // Take the late credit use after the sums
  always_comb begin
    logic [CREDIT_W-1:0] credit_kept;
    credit_kept = credit_q + CREDIT_W'(pool_free_i) + CREDIT_W'(ue_return);
    credit_d    = credit_take ? credit_kept - 1'b1 : credit_kept;
  end

  // Reads on the way to the PHY and back
  always_comb begin
    logic [ENTRY_W:0] inflight_kept;
    inflight_kept = inflight_q - (ENTRY_W + 1)'(rd_done_valid_i);
    inflight_d    = read_issue ? inflight_kept + 1'b1 : inflight_kept;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_ready_q <= '0;
      credit_q    <= CREDIT_W'(POOL_DEPTH);
      inflight_q  <= '0;
    end else begin
      buf_ready_q <= buf_ready_d;
      credit_q    <= credit_d;
      inflight_q  <= inflight_d;
    end
  end

  assign empty_o = !(|entry_valid);

  // Release the pins of departing entries, a column completion beside its command and a decode
  // completion one cycle after rd_done. The one-hot winner and decode vectors select the line, so the
  // release adds no decoder after the pick, and the go bit chooses between the two outcomes last.
  always_comb begin
    unpin_go        = '0;
    unpin_idle      = '0;
    unpin_line_go   = '0;
    unpin_line_idle = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      if (issue_complete[i] && entry_pinned[i] && col_winner[i]) begin
        unpin_go[0]      = 1'b1;
        unpin_line_go[0] = unpin_line_go[0] | entry[i].ccol_line;
      end
      if (depart_go[i] && entry_pinned[i] && rd_hit[i]) begin
        unpin_go[1]      = 1'b1;
        unpin_line_go[1] = unpin_line_go[1] | entry[i].ccol_line;
      end
      if (read_complete[i] && entry_pinned[i] && rd_hit[i]) begin
        unpin_idle[1]      = 1'b1;
        unpin_line_idle[1] = unpin_line_idle[1] | entry[i].ccol_line;
      end
    end
    unpin_d      = col_go ? unpin_go : unpin_idle;
    unpin_line_d = col_go ? unpin_line_go : unpin_line_idle;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpin_q      <= '0;
      unpin_line_q <= '0;
    end else begin
      unpin_q      <= unpin_d;
      unpin_line_q <= unpin_line_d;
    end
  end

  assign ccol_unpin_valid_o = unpin_q;
  assign ccol_unpin_line_o = unpin_line_q;

  assign inflight_o = inflight_q != '0;

  `LK_ASSERT(CreditRange, credit_q <= CREDIT_W'(POOL_DEPTH))
  `LK_ASSERT(PoolFreeOwed, pool_free_i |-> credit_q < CREDIT_W'(POOL_DEPTH))
  `LK_ASSERT(RdDoneOwed, rd_done_valid_i |-> inflight_q != '0)
  `LK_ASSERT(BufIndexRange, buf_ready_valid_i |-> 32'(buf_ready_idx_i) < MERGE_DEPTH)
  `LK_ASSERT(OneCompletion,
             !(complete[0].valid && complete[1].valid && complete[0].idx == complete[1].idx))
  `LK_ASSERT(TwoPinnedDepart, $countones(entry_complete & entry_pinned) <= 2)
  `LK_ASSERT(DepartCovered, $countones(entry_complete)
             == 32'(complete[0].valid) + 32'(complete[1].valid))
  `LK_ASSERT_KNOWN(HostReadyKnown, host_ready_o)
  `LK_ASSERT_KNOWN(AuxReadyKnown, aux_ready_o)
  `LK_ASSERT_KNOWN(EmptyKnown, empty_o)
  `LK_ASSERT_KNOWN(InflightKnown, inflight_o)
  `LK_ASSERT_KNOWN(HostFreeKnown, host_free_o)
  `LK_ASSERT_KNOWN(RdDoneKnown, rd_done_valid_i)
endmodule
