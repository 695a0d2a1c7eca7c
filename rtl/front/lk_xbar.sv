// Request and response switch between ports and pseudo-channels
module lk_xbar
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_PCS   = 8,
    parameter int unsigned VOQ_DEPTH = 8,
    parameter int unsigned ITERS     = 2,
    parameter int unsigned LINE_ID_W = 1 + TAG_W
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic      [NUM_PORTS-1:0]                req_valid_i,
    input  host_req_t [NUM_PORTS-1:0]                req_i,
    output logic      [NUM_PORTS-1:0]                req_ready_o,
    output logic      [NUM_PORTS-1:0]                wdb_rd_valid_o,
    output logic      [NUM_PORTS-1:0][    WDB_W-1:0] wdb_rd_idx_o,
    input  wdata_t    [NUM_PORTS-1:0]                wdb_rd_data_i,
    output logic      [NUM_PORTS-1:0]                wr_accept_valid_o,
    output logic      [NUM_PORTS-1:0][    TAG_W-1:0] wr_accept_tag_o,
    output logic      [NUM_PORTS-1:0]                rsp_valid_o,
    output rd_rsp_t   [NUM_PORTS-1:0]                rsp_o,
    output logic      [  NUM_PCS-1:0]                pc_req_valid_o,
    output host_req_t [  NUM_PCS-1:0]                pc_req_o,
    output logic      [  NUM_PCS-1:0]                pc_wdata_valid_o,
    output wdata_t    [  NUM_PCS-1:0]                pc_wdata_o,
    input  logic      [  NUM_PCS-1:0]                pc_host_credit_i,
    input  logic      [  NUM_PCS-1:0]                pc_wr_credit_i,
    input  logic      [  NUM_PCS-1:0][MAX_PORTS-1:0] pc_rsp_avail_i,
    output logic      [  NUM_PCS-1:0]                pc_rsp_pop_o,
    output logic      [  NUM_PCS-1:0][   PORT_W-1:0] pc_rsp_pop_port_o,
    input  logic      [  NUM_PCS-1:0]                pc_rsp_valid_i,
    input  rd_rsp_t   [  NUM_PCS-1:0]                pc_rsp_i
);
  `include "lk_assert.svh"

  localparam int unsigned HostCredits = HOST_IN_DEPTH + HOST_SLOTS;
  localparam int unsigned HostCreditW = $clog2(HostCredits + 1);
  localparam int unsigned WrCreditW = $clog2(HOST_WR_SLOTS + 1);
  localparam int unsigned VoqCountW = $clog2(VOQ_DEPTH + 1);

  typedef logic [NUM_PORTS-1:0][NUM_PCS-1:0] port_pc_t;
  typedef logic [NUM_PCS-1:0][NUM_PORTS-1:0] pc_port_t;
  typedef logic [NUM_PORTS-1:0][NUM_PCS-1:0][VoqCountW-1:0] voq_fill_t;

  // Request side
  logic                                       ready_q;
  logic      [NUM_PORTS-1:0]                  in_take;
  port_pc_t                                   in_dest;
  port_pc_t                                   in_direct;
  port_pc_t                                   in_append;
  port_pc_t                                   open;
  port_pc_t                                   refill;
  host_req_t [NUM_PORTS-1:0]                  refill_line;
  port_pc_t                                   voq_valid;
  port_pc_t                                   voq_full;
  voq_fill_t                                  voq_count;
  port_pc_t                                   voq_write;
  port_pc_t                                   voq_push;
  port_pc_t                                   voq_pop;
  host_req_t [NUM_PORTS-1:0][    NUM_PCS-1:0] voq_head;
  host_req_t [NUM_PORTS-1:0][    NUM_PCS-1:0] cand;
  port_pc_t                                   cand_valid;
  port_pc_t                                   eligible;
  port_pc_t                                   eligible_late;
  port_pc_t                                   line_write;
  port_pc_t                                   req_match;

  // The request side reads the matches per PC and has no use for the per-port flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [NUM_PORTS-1:0]                  port_matched;
  /* verilator lint_on UNUSEDSIGNAL */

  logic      [NUM_PORTS-1:0]                  port_load;
  logic      [  NUM_PCS-1:0]                  pc_load;

  logic      [  NUM_PCS-1:0][HostCreditW-1:0] host_credit_q;
  logic      [  NUM_PCS-1:0][  WrCreditW-1:0] wr_credit_q;
  logic      [  NUM_PCS-1:0]                  host_ok_q;
  logic      [  NUM_PCS-1:0]                  wr_ok_q;
  logic      [  NUM_PCS-1:0]                  host_spare_q;
  logic      [  NUM_PCS-1:0]                  wr_spare_q;
  pc_port_t                                   wr_waiting;
  pc_port_t                                   wr_pick;
  logic      [  NUM_PCS-1:0]                  wr_hold_q;
  pc_port_t                                   wr_hold_port_q;
  pc_port_t                                   wr_hold_mask_q;
  logic      [  NUM_PCS-1:0]                  pc_grant;
  logic      [  NUM_PCS-1:0]                  pc_grant_write;
  logic      [  NUM_PCS-1:0][     PORT_W-1:0] grant_port;
  host_req_t [  NUM_PCS-1:0]                  pc_req_d;

  logic      [  NUM_PCS-1:0]                  pc_req_valid_q;
  host_req_t [  NUM_PCS-1:0]                  pc_req_q;
  logic      [  NUM_PCS-1:0]                  wdata_pend_q;
  pc_port_t                                   wdata_sel_q;
  pc_port_t                                   wdata_take_q;
  logic      [  NUM_PCS-1:0]                  pc_wdata_valid_q;
  logic      [NUM_PORTS-1:0]                  wdb_rd_valid_d;
  logic      [NUM_PORTS-1:0][      WDB_W-1:0] wdb_rd_idx_d;
  logic      [NUM_PORTS-1:0][      TAG_W-1:0] wr_accept_tag_d;
  logic      [NUM_PORTS-1:0]                  wdb_rd_valid_q;
  logic      [NUM_PORTS-1:0][      WDB_W-1:0] wdb_rd_idx_q;
  logic      [NUM_PORTS-1:0][      TAG_W-1:0] wr_accept_tag_q;

  // Response side
  pc_port_t                                   rsp_seen_q;
  pc_port_t                                   rsp_match;
  logic      [  NUM_PCS-1:0]                  rsp_matched;
  logic      [  NUM_PCS-1:0]                  pc_idle;
  logic      [NUM_PORTS-1:0]                  port_idle;
  pc_port_t                                   fresh;
  pc_port_t                                   fresh_pick;
  pc_port_t                                   fresh_win;
  pc_port_t                                   pop_sel;
  logic      [NUM_PORTS-1:0]                  rsp_valid_d;
  rd_rsp_t   [NUM_PORTS-1:0]                  rsp_d;
  logic      [NUM_PORTS-1:0]                  rsp_valid_q;
  rd_rsp_t   [NUM_PORTS-1:0]                  rsp_q;

  // Take a request in every cycle out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign req_ready_o = {NUM_PORTS{ready_q}};

  // Route each request to its VOQ, or straight through when the VOQ is empty. A line whose VOQ is
  // full, or whose PC already has lines spilled, goes to the port's spill store instead.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_in
    for (genvar c = 0; c < NUM_PCS; c++) begin : g_dest
      assign in_dest[p][c] = (req_i[p].pc == PC_W'(c));
    end

    assign in_take[p] = req_valid_i[p] && ready_q;

    for (genvar c = 0; c < NUM_PCS; c++) begin : g_voq
      assign in_direct[p][c] = in_take[p] && in_dest[p][c] && open[p][c] && !voq_full[p][c];
      assign in_append[p][c] = in_take[p] && in_dest[p][c] && !(open[p][c] && !voq_full[p][c]);
      assign cand_valid[p][c] = voq_valid[p][c] || in_direct[p][c];
      assign cand[p][c] = voq_valid[p][c] ? voq_head[p][c] : req_i[p];

      // An empty VOQ is never full, so an open PC takes the new request through the bypass. While
      // a PC holds its write credits for one port, the writes of the other ports wait.
      assign line_write[p][c] = voq_valid[p][c] ? voq_head[p][c].write : req_i[p].write;
      assign eligible[p][c] = host_ok_q[c]
          && (!line_write[p][c] || (wr_ok_q[c] && (!wr_hold_q[c] || wr_hold_port_q[c][p])))
          && (voq_valid[p][c] || (in_take[p] && in_dest[p][c] && open[p][c]));
      assign eligible_late[p][c] = eligible[p][c] && host_spare_q[c]
          && (!line_write[p][c] || wr_spare_q[c]);
      assign voq_pop[p][c] = req_match[p][c] && voq_valid[p][c];
      assign voq_write[p][c] = in_direct[p][c] || refill[p][c];
      assign voq_push[p][c] = refill[p][c]
          || (in_direct[p][c] && !(req_match[p][c] && !voq_valid[p][c]));

      `LK_ASSERT(EligibleIsCandidate, eligible[p][c] |-> cand_valid[p][c])
      `LK_ASSERT(RefillNotDirect, refill[p][c] |-> !in_direct[p][c])

      lk_xbar_voq #(
          .DEPTH(VOQ_DEPTH)
      ) u_voq (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .write_i(voq_write[p][c]),
          .push_i (voq_push[p][c]),
          .data_i (refill[p][c] ? refill_line[p] : req_i[p]),
          .pop_i  (voq_pop[p][c]),
          .valid_o(voq_valid[p][c]),
          .full_o (voq_full[p][c]),
          .count_o(voq_count[p][c]),
          .head_o (voq_head[p][c])
      );
    end

    lk_xbar_spill #(
        .NUM_PCS  (NUM_PCS),
        .VOQ_DEPTH(VOQ_DEPTH),
        .LINE_ID_W(LINE_ID_W)
    ) u_spill (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .append_i     (in_append[p]),
        .line_i       (req_i[p]),
        .voq_count_i  (voq_count[p]),
        .open_o       (open[p]),
        .refill_o     (refill[p]),
        .refill_line_o(refill_line[p])
    );
  end

  // Match ports to PCs
  lk_xbar_islip #(
      .NUM_IN (NUM_PORTS),
      .NUM_OUT(NUM_PCS),
      .ITERS  (ITERS)
  ) u_req_islip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (eligible),
      .req_late_i  (eligible_late),
      .match_o     (req_match),
      .in_matched_o(port_matched)
  );

  // Select the granted descriptor for each PC
  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      pc_grant[c]   = 1'b0;
      pc_req_d[c]   = '0;
      grant_port[c] = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (req_match[p][c]) begin
          pc_grant[c]   = 1'b1;
          grant_port[c] = grant_port[c] | PORT_W'(p);
          pc_req_d[c]   = pc_req_d[c] | cand[p][c];
        end
      end
      pc_req_d[c].pc = PC_W'(c);
      pc_req_d[c].port = grant_port[c];
      pc_grant_write[c] = pc_grant[c] && pc_req_d[c].write;
    end
  end

  // Tell each port which write line to read and count as accepted
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      wdb_rd_valid_d[p]  = 1'b0;
      wdb_rd_idx_d[p]    = '0;
      wr_accept_tag_d[p] = '0;
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        if (req_match[p][c] && cand[p][c].write) begin
          wdb_rd_valid_d[p]  = 1'b1;
          wdb_rd_idx_d[p]    = wdb_rd_idx_d[p] | cand[p][c].wdb_idx;
          wr_accept_tag_d[p] = wr_accept_tag_d[p] | cand[p][c].tag;
        end
      end
    end
  end

  // Enable the payload registers from the requests ahead of the match, because the grant itself
  // arrives too late to fan out to them. A register loaded without a grant holds no valid data.
  always_comb begin
    port_load = '0;
    pc_load   = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_load[p] = |eligible[p];
      pc_load      = pc_load | eligible[p];
    end
  end

  // Register the line read and the accept, because the match settles too late in the cycle to
  // reach the port's write buffer. The line then reaches the PC without a register of its own.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdb_rd_valid_q <= '0;
    end else begin
      wdb_rd_valid_q <= wdb_rd_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (port_load[p]) begin
        wdb_rd_idx_q[p]    <= wdb_rd_idx_d[p];
        wr_accept_tag_q[p] <= wr_accept_tag_d[p];
      end
    end
  end

  assign wdb_rd_valid_o    = wdb_rd_valid_q;
  assign wdb_rd_idx_o      = wdb_rd_idx_q;
  assign wr_accept_valid_o = wdb_rd_valid_q;
  assign wr_accept_tag_o   = wr_accept_tag_q;

  // Credits; the late grant only selects between precomputed counts and flags
  for (genvar c = 0; c < NUM_PCS; c++) begin : g_credit
    logic [HostCreditW-1:0] host_next;
    logic [HostCreditW-1:0] host_kept;
    logic [HostCreditW-1:0] host_taken;
    logic [  WrCreditW-1:0] wr_next;
    logic [  WrCreditW-1:0] wr_kept;
    logic [  WrCreditW-1:0] wr_taken;
    logic                   host_ok_next;
    logic                   wr_ok_next;
    logic                   host_spare_next;
    logic                   wr_spare_next;

    // Count each case ahead of the grant
    assign host_kept = pc_host_credit_i[c] ? host_credit_q[c] + 1'b1 : host_credit_q[c];
    assign host_taken = pc_host_credit_i[c] ? host_credit_q[c] : host_credit_q[c] - 1'b1;
    assign wr_kept = pc_wr_credit_i[c] ? wr_credit_q[c] + 1'b1 : wr_credit_q[c];
    assign wr_taken = pc_wr_credit_i[c] ? wr_credit_q[c] : wr_credit_q[c] - 1'b1;

    // Pick with the grant
    assign host_next = pc_grant[c] ? host_taken : host_kept;
    assign wr_next = pc_grant_write[c] ? wr_taken : wr_kept;
    assign host_ok_next = pc_grant[c] ? (host_taken != '0) : (host_kept != '0);
    assign wr_ok_next = pc_grant_write[c] ? (wr_taken != '0) : (wr_kept != '0);

    // Flag two credits or more, which a match in the second iteration needs
    assign host_spare_next = pc_grant[c] ? |host_taken[HostCreditW-1:1] : |host_kept[HostCreditW-1:1];
    assign wr_spare_next = pc_grant_write[c] ? |wr_taken[WrCreditW-1:1] : |wr_kept[WrCreditW-1:1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        host_credit_q[c] <= HostCreditW'(HostCredits);
        wr_credit_q[c]   <= WrCreditW'(HOST_WR_SLOTS);
        host_ok_q[c]     <= 1'b1;
        wr_ok_q[c]       <= 1'b1;
        host_spare_q[c]  <= 1'b1;
        wr_spare_q[c]    <= 1'b1;
      end else begin
        host_credit_q[c] <= host_next;
        wr_credit_q[c]   <= wr_next;
        host_ok_q[c]     <= host_ok_next;
        wr_ok_q[c]       <= wr_ok_next;
        host_spare_q[c]  <= host_spare_next;
        wr_spare_q[c]    <= wr_spare_next;
      end
    end

    // Hold the write credits for one port's queued write once they run out, the ports in turn. Reads
    // still pass, and without the hold they could move the grant pointer past the waiting write each
    // time a credit returns to a write nearer the pointer.
    logic [NUM_PORTS-1:0] port_matched_here;
    logic [NUM_PORTS-1:0] waiting_after;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wait
      assign wr_waiting[c][p]     = voq_valid[p][c] && voq_head[p][c].write;
      assign port_matched_here[p] = req_match[p][c];
    end

    assign waiting_after = wr_waiting[c] & wr_hold_mask_q[c];
    assign wr_pick[c] = (|waiting_after) ? lowest_port(waiting_after) : lowest_port(wr_waiting[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_hold_q[c]      <= 1'b0;
        wr_hold_port_q[c] <= '0;
        wr_hold_mask_q[c] <= '1;
      end else if (wr_hold_q[c]) begin
        if (|(port_matched_here & wr_hold_port_q[c])) wr_hold_q[c] <= 1'b0;
      end else if (!wr_ok_q[c] && (|wr_waiting[c])) begin
        wr_hold_q[c]      <= 1'b1;
        wr_hold_port_q[c] <= wr_pick[c];
        wr_hold_mask_q[c] <= above_port(wr_pick[c]);
      end
    end

    `LK_ASSERT(HoldOnePort, wr_hold_q[c] |-> $onehot(wr_hold_port_q[c]))
    `LK_ASSERT(HoldWaits, wr_hold_q[c] |-> |(wr_waiting[c] & wr_hold_port_q[c]))

    `LK_ASSERT(HostCreditBound, 32'(host_credit_q[c]) <= HostCredits)
    `LK_ASSERT(WrCreditBound, 32'(wr_credit_q[c]) <= HOST_WR_SLOTS)
    `LK_ASSERT(HostCreditReturnFits,
               pc_host_credit_i[c] |-> (32'(host_credit_q[c]) + 32'(!pc_grant[c]) <= HostCredits))
    `LK_ASSERT(
        WrCreditReturnFits,
        pc_wr_credit_i[c] |-> (32'(wr_credit_q[c]) + 32'(!pc_grant_write[c]) <= HOST_WR_SLOTS))
    `LK_ASSERT(GrantHasHostCredit, pc_grant[c] |-> (host_credit_q[c] != '0))
    `LK_ASSERT(WriteGrantHasWrCredit, pc_grant_write[c] |-> (wr_credit_q[c] != '0))
  end

  // Descriptor to the PC, then the write line one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pc_req_valid_q   <= '0;
      wdata_pend_q     <= '0;
      wdata_sel_q      <= '0;
      wdata_take_q     <= '0;
      pc_wdata_valid_q <= '0;
    end else begin
      pc_req_valid_q   <= pc_grant;
      wdata_pend_q     <= pc_grant_write;
      pc_wdata_valid_q <= wdata_pend_q;
      wdata_take_q     <= wdata_sel_q;
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          wdata_sel_q[c][p] <= req_match[p][c] && pc_grant_write[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      if (pc_load[c]) pc_req_q[c] <= pc_req_d[c];
    end
  end

  // Pass on the line that the port read for the grant two cycles earlier
  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      pc_wdata_o[c] = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (wdata_take_q[c][p]) pc_wdata_o[c] = pc_wdata_o[c] | wdb_rd_data_i[p];
      end
    end
  end

  assign pc_req_valid_o   = pc_req_valid_q;
  assign pc_req_o         = pc_req_q;
  assign pc_wdata_valid_o = pc_wdata_valid_q;

  // Register the pools' avail flags, so that matching starts from flops. The view is one cycle old,
  // and the live flags below correct it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_seen_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        rsp_seen_q[c] <= pc_rsp_avail_i[c][NUM_PORTS-1:0];
      end
    end
  end

  // Match PC return pools to ports
  lk_xbar_islip #(
      .NUM_IN (NUM_PCS),
      .NUM_OUT(NUM_PORTS),
      .ITERS  (ITERS)
  ) u_rsp_islip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (rsp_seen_q),
      .req_late_i  (rsp_seen_q),
      .match_o     (rsp_match),
      .in_matched_o(rsp_matched)
  );

  // Find PCs and ports that the old view shows idle
  always_comb begin
    pc_idle   = '1;
    port_idle = '1;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      pc_idle[c] = !(|rsp_seen_q[c]);
      port_idle  = port_idle & ~rsp_seen_q[c];
    end
  end

  // Pop data that reached an idle pool for an idle port at once, so that an idle read waits no
  // longer than before. The PC is unmatched and the port free, because neither took part in the
  // match. The lowest port wins in each PC and the lowest PC in each port.
  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      fresh[c] = pc_idle[c] ? (pc_rsp_avail_i[c][NUM_PORTS-1:0] & port_idle) : '0;
      fresh_pick[c] = lowest_port(fresh[c]);
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_PCS-1:0] column;
      logic [NUM_PCS-1:0] winner;
      for (int unsigned c = 0; c < NUM_PCS; c++) column[c] = fresh_pick[c][p];
      winner = lowest_pc(column);
      for (int unsigned c = 0; c < NUM_PCS; c++) fresh_win[c][p] = winner[c];
    end
  end

  // Drop a match whose pool has run dry since the old view. The live flag only gates the late
  // match, to keep the input off the matching path.
  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      pop_sel[c] = rsp_match[c] | fresh_win[c];
      pc_rsp_pop_o[c] = |(pop_sel[c] & pc_rsp_avail_i[c][NUM_PORTS-1:0]);
      pc_rsp_pop_port_o[c] = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (pop_sel[c][p]) pc_rsp_pop_port_o[c] = pc_rsp_pop_port_o[c] | PORT_W'(p);
      end
    end
  end

  // Register each returning beat to the port it names
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      rsp_valid_d[p] = 1'b0;
      rsp_d[p] = '0;
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        if (pc_rsp_valid_i[c] && (pc_rsp_i[c].port == PORT_W'(p))) begin
          rsp_valid_d[p] = 1'b1;
          rsp_d[p] = rsp_d[p] | pc_rsp_i[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= '0;
    end else begin
      rsp_valid_q <= rsp_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (rsp_valid_d[p]) rsp_q[p] <= rsp_d[p];
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // Checks
  logic [POOL_RD_LAT-1:0][NUM_PCS-1:0]             pop_hist_q;
  logic [POOL_RD_LAT-1:0][NUM_PCS-1:0][PORT_W-1:0] pop_port_hist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_hist_q      <= '0;
      pop_port_hist_q <= '0;
    end else begin
      pop_hist_q[0]      <= pc_rsp_pop_o;
      pop_port_hist_q[0] <= pc_rsp_pop_port_o;
      for (int unsigned stage = 1; stage < POOL_RD_LAT; stage++) begin
        pop_hist_q[stage]      <= pop_hist_q[stage-1];
        pop_port_hist_q[stage] <= pop_port_hist_q[stage-1];
      end
    end
  end

  for (genvar c = 0; c < NUM_PCS; c++) begin : g_check_pc
    `LK_ASSERT(PopOnlyAvailable, pc_rsp_pop_o[c] |-> pc_rsp_avail_i[c][pc_rsp_pop_port_o[c]])
    `LK_ASSERT(FreshOnlyUnmatched, (|fresh_win[c]) |-> !rsp_matched[c])
    `LK_ASSERT(OnePopPort, $onehot0(pop_sel[c]))
    `LK_ASSERT(BeatFollowsPop, pc_rsp_valid_i[c] == pop_hist_q[POOL_RD_LAT-1][c])
    `LK_ASSERT(BeatPortMatchesPop,
               pc_rsp_valid_i[c] |-> (pc_rsp_i[c].port == pop_port_hist_q[POOL_RD_LAT-1][c]))
    `LK_ASSERT_KNOWN(PcReqValidKnown, pc_req_valid_o[c])
    `LK_ASSERT_KNOWN(PcWdataValidKnown, pc_wdata_valid_o[c])
    `LK_ASSERT_KNOWN(PopKnown, pc_rsp_pop_o[c])
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check_port
    `LK_ASSERT(OneBeatPerPort, $onehot0(rsp_match_by_port(p)))
    `LK_ASSERT(RequestPcInRange, req_valid_i[p] |-> (32'(req_i[p].pc) < NUM_PCS))
    `LK_ASSERT(RequestPortMatches, req_valid_i[p] |-> (req_i[p].port == PORT_W'(p)))
    `LK_ASSERT_KNOWN(ReadyKnown, req_ready_o[p])
    `LK_ASSERT_KNOWN(RspValidKnown, rsp_valid_o[p])
    `LK_ASSERT_KNOWN(WdbReadKnown, wdb_rd_valid_o[p])
  end

`ifndef SYNTHESIS
  // Lines held per port, with their order per PC
  localparam int unsigned NumIds = 1 << LINE_ID_W;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_shadow
    logic [   NumIds-1:0]                held_q;
    logic [   NumIds-1:0]                held_d;
    logic [   NumIds-1:0][         31:0] serial_q;
    logic [  NUM_PCS-1:0][         31:0] taken_q;
    logic [  NUM_PCS-1:0][         31:0] granted_q;
    logic [LINE_ID_W-1:0]                new_id;
    logic [  NUM_PCS-1:0][LINE_ID_W-1:0] grant_id;

    assign new_id = line_id(req_i[p].write, req_i[p].wdb_idx, req_i[p].tag);

    always_comb begin
      held_d = held_q;
      if (in_take[p]) held_d[new_id] = 1'b1;
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        grant_id[c] = line_id(cand[p][c].write, cand[p][c].wdb_idx, cand[p][c].tag);
        if (req_match[p][c]) held_d[grant_id[c]] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q    <= '0;
        taken_q   <= '0;
        granted_q <= '0;
      end else begin
        held_q <= held_d;
        for (int unsigned c = 0; c < NUM_PCS; c++) begin
          if (in_take[p] && in_dest[p][c]) taken_q[c] <= taken_q[c] + 1;
          if (req_match[p][c]) granted_q[c] <= granted_q[c] + 1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        if (in_take[p] && in_dest[p][c]) serial_q[new_id] <= taken_q[c];
      end
    end

    `LK_ASSERT(LineIdFree, in_take[p] |-> !held_q[new_id])

    for (genvar c = 0; c < NUM_PCS; c++) begin : g_pc
      `LK_ASSERT(QueuedLineHeld, voq_pop[p][c] |-> held_q[grant_id[c]])
      `LK_ASSERT(GrantInOrder,
                 (req_match[p][c] && voq_valid[p][c]) |-> (serial_q[grant_id[c]] == granted_q[c]))
      `LK_ASSERT(BypassInOrder,
                 (req_match[p][c] && !voq_valid[p][c]) |-> (taken_q[c] == granted_q[c]))
      `LK_ASSERT(GrantedNotAhead, granted_q[c] <= taken_q[c])
    end
  end

  // Name a line by the buffer entry that it holds in its port
  function automatic logic [LINE_ID_W-1:0] line_id(
      input logic write, input logic [WDB_W-1:0] wdb_idx, input logic [TAG_W-1:0] tag);
    return {write, write ? (LINE_ID_W - 1)'(wdb_idx) : (LINE_ID_W - 1)'(tag)};
  endfunction
`endif

  // Keep the lowest set bit
  function automatic logic [NUM_PORTS-1:0] lowest_port(input logic [NUM_PORTS-1:0] req);
    logic [NUM_PORTS-1:0] below;
    below = req << 1;
    for (int unsigned shift = 1; shift < NUM_PORTS; shift <<= 1) below = below | (below << shift);
    return req & ~below;
  endfunction

  function automatic logic [NUM_PCS-1:0] lowest_pc(input logic [NUM_PCS-1:0] req);
    logic [NUM_PCS-1:0] below;
    below = req << 1;
    for (int unsigned shift = 1; shift < NUM_PCS; shift <<= 1) below = below | (below << shift);
    return req & ~below;
  endfunction

  // Mask of the ports above a one-hot port
  function automatic logic [NUM_PORTS-1:0] above_port(input logic [NUM_PORTS-1:0] onehot);
    logic [NUM_PORTS-1:0] mask;
    mask = onehot << 1;
    for (int unsigned shift = 1; shift < NUM_PORTS; shift <<= 1) mask = mask | (mask << shift);
    return mask;
  endfunction

  // Beats that return to one port in one cycle
  function automatic logic [NUM_PCS-1:0] rsp_match_by_port(input int unsigned port);
    logic [NUM_PCS-1:0] hits;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      hits[c] = pc_rsp_valid_i[c] && (32'(pc_rsp_i[c].port) == port);
    end
    return hits;
  endfunction
endmodule
