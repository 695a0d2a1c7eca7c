// Scheduler entry allocation
module lk_sched_enq
  import lk_pkg::*;
  import lk_sched_pkg::*;
#(
    parameter int unsigned CB_LOAN_SLOTS = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [      AGE_W-1:0] maint_age_cap_i,
    input  logic                         host_valid_i,
    input  sched_req_t                   host_req_i,
    output logic                         host_ready_o,
    input  logic                         cb_valid_i,
    input  sched_req_t                   cb_req_i,
    output logic                         cb_ready_o,
    input  logic                         maint_valid_i,
    input  sched_req_t                   maint_req_i,
    output logic                         maint_ready_o,
    input  logic       [SCHED_DEPTH-1:0] valid_i,
    input  complete_t  [            1:0] complete_i,
    input  req_kind_e  [            1:0] complete_kind_i,
    output logic                         alloc_o,
    output logic       [    ENTRY_W-1:0] alloc_idx_o,
    output sched_req_t                   alloc_req_o,
    output logic       [    ENTRY_W-1:0] alloc_rank_o,
    output logic       [            1:0] host_free_o
);
  `include "lk_assert.svh"

  typedef enum logic [1:0] {
    GRANT_HOST  = 2'd0,
    GRANT_CB    = 2'd1,
    GRANT_MAINT = 2'd2
  } grant_e;

  localparam int unsigned CNT_W = ENTRY_W + 1;
  localparam int unsigned CREDIT_W = AGE_W + $clog2(MAINT_SLOTS) + 1;
  localparam int unsigned FREE_GROUP_W = 8;
  localparam int unsigned FREE_GROUPS = SCHED_DEPTH / FREE_GROUP_W;
  localparam int unsigned FREE_SUB_W = $clog2(FREE_GROUP_W);
  localparam int unsigned FREE_GROUP_SEL_W = ENTRY_W - FREE_SUB_W;

  grant_e grant_d, grant_q;
  grant_e grant_s[4];
  logic [CNT_W-1:0] host_cnt_d, host_cnt_q;
  logic [CNT_W-1:0] host_wr_cnt_d, host_wr_cnt_q;
  logic [CNT_W-1:0] cb_cnt_d, cb_cnt_q;
  logic [CNT_W-1:0] maint_cnt_d, maint_cnt_q;
  logic [CNT_W-1:0] valid_cnt_d, valid_cnt_q;
  logic [CNT_W-1:0] held_credit_d, held_credit_q;
  logic [CNT_W-1:0] lent_cnt;
  logic [3:0][CNT_W-1:0] host_cnt_s, host_wr_cnt_s, cb_cnt_s, maint_cnt_s, valid_cnt_s, held_credit_s;
  logic [CREDIT_W-1:0] maint_credit_d, maint_credit_q;
  logic [CREDIT_W-1:0] credit_step, credit_full;
  logic credit_earn;
  logic grant_aged_d, grant_aged_q;
  logic [3:0] grant_aged_s;
  logic [1:0] host_free_d, host_free_q;
  logic [3:0][1:0] host_free_s;
  logic free_any;
  logic [ENTRY_W-1:0] free_idx;
  logic [FREE_GROUPS-1:0] group_free, first_group;
  logic [FREE_SUB_W-1:0] group_idx[FREE_GROUPS];
  logic host_fire, cb_fire, maint_fire;
  logic loan_room;
  logic [1:0] done;

  // Pick the lowest free slot in each group of eight
  always_comb begin
    for (int g = 0; g < FREE_GROUPS; g++) begin
      group_free[g] = 1'b0;
      group_idx[g] = '0;
      for (int i = FREE_GROUP_W - 1; i >= 0; i--) begin
        if (!valid_i[g*FREE_GROUP_W+i]) begin
          group_free[g] = 1'b1;
          group_idx[g] = FREE_SUB_W'(i);
        end
      end
    end
  end

  // Pick the lowest group with a free slot, then select its slot
  assign free_any = |group_free;
  for (genvar g = 0; g < FREE_GROUPS; g++) begin : g_first
    assign first_group[g] = group_free[g] && (group_free & FREE_GROUPS'((1 << g) - 1)) == '0;
  end

  always_comb begin
    free_idx = '0;
    for (int g = 0; g < FREE_GROUPS; g++) begin
      free_idx |= {ENTRY_W{first_group[g]}} & {FREE_GROUP_SEL_W'(g), group_idx[g]};
    end
  end

  // Count the check-column entries held beyond the reserve
  assign lent_cnt = cb_cnt_q > CNT_W'(CB_SLOTS) ? cb_cnt_q - CNT_W'(CB_SLOTS) : '0;

  // Lend a host entry only against a withheld host credit, and only while the host share has room
  assign loan_room = held_credit_q > lent_cnt && host_cnt_q + lent_cnt < CNT_W'(HOST_SLOTS);

  // Offer the slot to the granted source only
  assign host_ready_o = grant_q == GRANT_HOST && host_cnt_q + lent_cnt < CNT_W'(HOST_SLOTS) && free_any;
  assign cb_ready_o = grant_q == GRANT_CB && (cb_cnt_q < CNT_W'(CB_SLOTS) || loan_room) && free_any;
  assign maint_ready_o = grant_q == GRANT_MAINT && maint_cnt_q < CNT_W'(MAINT_SLOTS) && free_any;

  assign host_fire = host_valid_i && host_ready_o;
  assign cb_fire = cb_valid_i && cb_ready_o;
  assign maint_fire = maint_valid_i && maint_ready_o;

  assign alloc_o = host_fire || cb_fire || maint_fire;
  assign alloc_idx_o = free_idx;
  assign alloc_rank_o = valid_cnt_q[ENTRY_W-1:0];

  always_comb begin
    alloc_req_o = host_req_i;
    if (cb_fire) alloc_req_o = cb_req_i;
    if (maint_fire) alloc_req_o = maint_req_i;
  end

  // Earn maintenance credit at one per cycle up to one cap per maintenance entry, and spend one cap on
  // each entry taken ahead of host requests. Waiting maintenance therefore enters within a cap, and
  // after a quiet spell a batch of up to MAINT_SLOTS requests enters at once.
  assign credit_step = CREDIT_W'(maint_age_cap_i);
  assign credit_full = CREDIT_W'(maint_age_cap_i) * CREDIT_W'(MAINT_SLOTS);

  // Form the spend from the earned credit and from the full credit side by side, which keeps the path
  // from the cap short. A credit at or above the full credit is held at it.
  assign credit_earn = maint_credit_q < credit_full;

  always_comb begin
    maint_credit_d = credit_earn ? maint_credit_q + 1'b1 : credit_full;
    if (maint_fire && grant_aged_q) begin
      if (credit_earn) begin
        maint_credit_d = (maint_credit_q >= credit_step) ? maint_credit_q + 1'b1 - credit_step : '0;
      end else begin
        maint_credit_d = (credit_full > credit_step) ? credit_full - credit_step : '0;
      end
    end
  end

  // Split on both completions, which arrive late from the bank status. The column issue comes straight
  // from the pick, and the read-data completion through each entry's completion, which also covers the
  // issue. Every count, credit and grant below is formed for the four values of the pair, and the pair
  // only selects.
  for (genvar late = 0; late < 4; late++) begin : g_late
    localparam bit ISSUE = late % 2 != 0;
    localparam bit READ = late / 2 != 0;
    logic issue_host, issue_host_wr, issue_cb, issue_maint;
    logic read_host, read_host_wr, read_cb, read_maint;
    logic [CNT_W-1:0] lent_next;
    logic loan_wanted, withhold, give_back, want_cb, want_maint;
    grant_e grant;
    logic grant_aged;

    // Sort the completions by class
    assign issue_host    = ISSUE && kind_host(complete_kind_i[0]);
    assign issue_host_wr = ISSUE && kind_wds(complete_kind_i[0]);
    assign issue_cb      = ISSUE && kind_cb(complete_kind_i[0]);
    assign issue_maint   = ISSUE && kind_maint(complete_kind_i[0]);
    assign read_host     = READ && kind_host(complete_kind_i[1]);
    assign read_host_wr  = READ && kind_wds(complete_kind_i[1]);
    assign read_cb       = READ && kind_cb(complete_kind_i[1]);
    assign read_maint    = READ && kind_maint(complete_kind_i[1]);

    // Update occupancy
    assign host_cnt_s[late] = host_cnt_q + CNT_W'(host_fire) - CNT_W'(issue_host) - CNT_W'(read_host);
    assign host_wr_cnt_s[late] = host_wr_cnt_q + CNT_W'(host_fire && kind_wds(host_req_i.kind)) -
        CNT_W'(issue_host_wr) - CNT_W'(read_host_wr);
    assign cb_cnt_s[late] = cb_cnt_q + CNT_W'(cb_fire) - CNT_W'(issue_cb) - CNT_W'(read_cb);
    assign maint_cnt_s[late] = maint_cnt_q + CNT_W'(maint_fire) - CNT_W'(issue_maint) -
        CNT_W'(read_maint);
    assign valid_cnt_s[late] = valid_cnt_q + CNT_W'(alloc_o) - CNT_W'(ISSUE) - CNT_W'(READ);

    assign lent_next = cb_cnt_s[late] > CNT_W'(CB_SLOTS) ? cb_cnt_s[late] - CNT_W'(CB_SLOTS) : '0;

    // Keep back one host credit at a time while a check-column request waits beyond its reserve, and
    // return the spare ones once none waits. The switch then never holds a credit for a lent entry.
    assign loan_wanted = cb_valid_i && cb_cnt_s[late] >= CNT_W'(CB_SLOTS);
    assign withhold = loan_wanted && (issue_host || read_host) && held_credit_q <= lent_next &&
        held_credit_q < CNT_W'(CB_LOAN_SLOTS);
    assign give_back = !loan_wanted && held_credit_q > lent_next && !(issue_host && read_host);

    assign held_credit_s[late] = held_credit_q + CNT_W'(withhold) - CNT_W'(give_back);
    assign host_free_s[late] = 2'(issue_host) + 2'(read_host) - 2'(withhold) + 2'(give_back);

    // Grant the next cycle: maintenance with credit, check-column traffic, host, then maintenance
    assign want_cb = cb_valid_i && !cb_fire && (cb_cnt_s[late] < CNT_W'(CB_SLOTS) ||
        (held_credit_s[late] > lent_next && host_cnt_s[late] + lent_next < CNT_W'(HOST_SLOTS)));
    assign want_maint = maint_valid_i && !maint_fire && maint_cnt_s[late] < CNT_W'(MAINT_SLOTS);

    always_comb begin
      grant = GRANT_HOST;
      grant_aged = 1'b0;
      if (want_maint && maint_credit_q >= credit_step) begin
        grant = GRANT_MAINT;
        grant_aged = 1'b1;
      end else if (want_cb) begin
        grant = GRANT_CB;
      end else if (want_maint && !host_valid_i) begin
        grant = GRANT_MAINT;
      end
    end

    assign grant_s[late] = grant;
    assign grant_aged_s[late] = grant_aged;
  end

  // Select with the completions
  assign done = {complete_i[1].valid, complete_i[0].valid};
  assign host_cnt_d = host_cnt_s[done];
  assign host_wr_cnt_d = host_wr_cnt_s[done];
  assign cb_cnt_d = cb_cnt_s[done];
  assign maint_cnt_d = maint_cnt_s[done];
  assign valid_cnt_d = valid_cnt_s[done];
  assign held_credit_d = held_credit_s[done];
  assign host_free_d = host_free_s[done];
  assign grant_d = grant_s[done];
  assign grant_aged_d = grant_aged_s[done];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q        <= GRANT_HOST;
      host_cnt_q     <= '0;
      host_wr_cnt_q  <= '0;
      cb_cnt_q       <= '0;
      held_credit_q  <= '0;
      maint_cnt_q    <= '0;
      valid_cnt_q    <= '0;
      maint_credit_q <= '0;
      grant_aged_q   <= 1'b0;
      host_free_q    <= '0;
    end else begin
      grant_q        <= grant_d;
      host_cnt_q     <= host_cnt_d;
      host_wr_cnt_q  <= host_wr_cnt_d;
      cb_cnt_q       <= cb_cnt_d;
      held_credit_q  <= held_credit_d;
      maint_cnt_q    <= maint_cnt_d;
      valid_cnt_q    <= valid_cnt_d;
      maint_credit_q <= maint_credit_d;
      grant_aged_q   <= grant_aged_d;
      host_free_q    <= host_free_d;
    end
  end

  assign host_free_o = host_free_q;

  `LK_ASSERT(HostLimit, host_cnt_q <= CNT_W'(HOST_SLOTS))
  `LK_ASSERT(HostWriteLimit, host_wr_cnt_q <= CNT_W'(HOST_WR_SLOTS))
  `LK_ASSERT(HostWriteRoom, host_fire && kind_wds(host_req_i.kind
                            ) |-> host_wr_cnt_q < CNT_W'(HOST_WR_SLOTS))
  `LK_ASSERT(CbLimit, cb_cnt_q <= CNT_W'(CB_SLOTS + CB_LOAN_SLOTS))
  `LK_ASSERT(LoanCovered, lent_cnt <= held_credit_q)
  `LK_ASSERT(HeldLimit, held_credit_q <= CNT_W'(CB_LOAN_SLOTS))
  `LK_ASSERT(SharedPool, host_cnt_q + lent_cnt <= CNT_W'(HOST_SLOTS))
  `LK_ASSERT(MaintLimit, maint_cnt_q <= CNT_W'(MAINT_SLOTS))
  `LK_ASSERT(ValidCount, valid_cnt_q == CNT_W'($countones(valid_i)))
  `LK_ASSERT(HostKind, host_fire |-> kind_host(host_req_i.kind))
  `LK_ASSERT(CbKind, cb_fire |-> kind_cb(cb_req_i.kind))
  `LK_ASSERT(MaintKind, maint_fire |-> kind_maint(maint_req_i.kind))
  `LK_ASSERT(OneAlloc, $onehot0({host_fire, cb_fire, maint_fire}))
  `LK_ASSERT_KNOWN(HostReadyKnown, host_ready_o)
  `LK_ASSERT_KNOWN(CbReadyKnown, cb_ready_o)
  `LK_ASSERT_KNOWN(MaintReadyKnown, maint_ready_o)
endmodule
