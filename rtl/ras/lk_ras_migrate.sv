// Online migration of one region
module lk_ras_migrate
  import lk_pkg::*;
  import lk_ras_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic          [MIGR_PACE_W-1:0]            pace_i,
    input  logic                                       order_valid_i,
    output logic                                       order_ready_o,
    input  logic          [       PC_W-1:0]            order_pc_i,
    input  region_t                                    order_region_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The old slot matters only to the defect unit, which returns it at the release
    input  region_entry_t                              order_old_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  region_entry_t                              order_new_i,
    output logic                                       req_valid_o,
    output logic          [       PC_W-1:0]            req_pc_o,
    output sched_req_t                                 req_o,
    input  logic                                       req_ready_i,
    input  logic          [    NUM_PCS-1:0]            done_valid_i,
    input  logic          [    NUM_PCS-1:0][TAG_W-1:0] done_tag_i,
    input  logic          [    NUM_PCS-1:0]            done_poison_i,
    input  logic          [    NUM_PCS-1:0]            settled_i,
    input  logic          [    NUM_PCS-1:0]            host_empty_i,
    output migr_state_t   [    NUM_PCS-1:0]            migr_o,
    output logic                                       switch_valid_o,
    output logic          [       PC_W-1:0]            switch_pc_o,
    output region_t                                    switch_region_o,
    output logic                                       release_valid_o,
    output logic          [       PC_W-1:0]            release_pc_o,
    output region_t                                    release_region_o,
    output migr_status_t                               status_o,
    output logic                                       released_o,
    output logic                                       poisoned_o
);
  `include "lk_assert.svh"

  localparam int unsigned PC_IDX_W = (NUM_PCS > 1) ? $clog2(NUM_PCS) : 1;
  localparam logic signed [MIGR_LEAD_W-1:0] LEAD_MIN = {1'b1, {(MIGR_LEAD_W - 1) {1'b0}}};

  typedef enum logic [1:0] {
    MIGR_IDLE,
    MIGR_WALK,
    MIGR_DRAIN
  } migr_e;

  migr_e                              state_q;
  logic          [          PC_W-1:0] pc_q;
  region_t                            region_q;
  profile_id_t                        old_profile_q;
  region_entry_t                      new_q;
  migr_line_t                         next_line_q;
  logic          [MIGR_IN_FLIGHT-1:0] busy_d;
  logic          [MIGR_IN_FLIGHT-1:0] busy_q;
  logic                               batch_open_d;
  logic                               batch_open_q;
  logic          [   MIGR_SLOT_W-1:0] batch_count_d;
  logic          [   MIGR_SLOT_W-1:0] batch_count_q;
  logic signed   [   MIGR_LEAD_W-1:0] lead_d;
  logic signed   [   MIGR_LEAD_W-1:0] lead_q;
  logic signed   [   MIGR_LEAD_W-1:0] lead_step;
  logic                               first_q;
  logic                               valid_q;
  sched_req_t                         req_q;
  logic                               switch_q;
  logic                               release_q;
  logic                               poisoned_q;

  logic                               take_order;
  logic                               accept;
  logic                               last_accept;
  logic                               start;
  logic                               batch_start;
  logic                               due;
  logic                               row_end;
  logic                               batch_end;
  logic                               batch_ready;
  logic                               lines_left;
  logic                               slot_free;
  logic          [   MIGR_SLOT_W-1:0] free_slot;
  logic          [   MIGR_SLOT_W-1:0] req_slot;
  migr_line_t                         line_d;
  logic          [      PC_IDX_W-1:0] pc_idx;
  logic                               done;
  logic          [        SLOT_W-1:0] done_slot;
  logic                               drained;

  assign pc_idx = pc_q[PC_IDX_W-1:0];
  assign take_order = order_valid_i && order_ready_o;
  assign accept = valid_q && req_ready_i;
  assign req_slot = MIGR_SLOT_W'(req_q.tag[TAG_W-1-:SLOT_W]);

  // Free a slot when the PC issues the line's write
  assign done = (state_q != MIGR_IDLE) && done_valid_i[pc_idx];
  assign done_slot = done_tag_i[pc_idx][TAG_W-1-:SLOT_W];

  always_comb begin
    busy_d = busy_q;
    if (done) busy_d[MIGR_SLOT_W'(done_slot)] = 1'b0;
    if (accept) busy_d[req_slot] = 1'b1;
  end

  // Pick the lowest slot that the next cycle leaves free
  always_comb begin
    free_slot = '0;
    slot_free = 1'b0;
    for (int s = MIGR_IN_FLIGHT - 1; s >= 0; s--) begin
      if (!busy_d[s]) begin
        free_slot = MIGR_SLOT_W'(s);
        slot_free = 1'b1;
      end
    end
  end

  // Close a batch at the end of a DRAM row or when it fills every slot
  assign row_end   = (next_line_q[MIGR_COLUMN_W-1:0] == '1);
  assign batch_end = row_end || (batch_count_q == MIGR_SLOT_W'(MIGR_IN_FLIGHT - 1));

  always_comb begin
    batch_open_d  = batch_open_q;
    batch_count_d = batch_count_q;
    if (take_order) begin
      batch_open_d  = 1'b0;
      batch_count_d = '0;
    end else if (accept && batch_end) begin
      batch_open_d  = 1'b0;
      batch_count_d = '0;
    end else if (accept) begin
      batch_open_d  = 1'b1;
      batch_count_d = batch_count_q + 1'b1;
    end
  end

  // Add the pace one cycle late, in the cycle the batch's first line is presented. The next batch
  // cannot start in that cycle, because the line just presented is still in the batch.
  assign lead_step = first_q ? MIGR_LEAD_W'(pace_i) - MIGR_LEAD_W'(1) : '1;

  // Step the lead of the next batch's due cycle, holding it at its floor
  always_comb begin
    if (take_order) lead_d = '0;
    else if (!first_q && (lead_q == LEAD_MIN)) lead_d = lead_q;
    else lead_d = lead_q + lead_step;
  end

  // Start a batch once the last one has written every line and it is due or the PC has no host
  // request, then present its lines back to back
  assign line_d = accept ? next_line_q + 1'b1 : next_line_q;
  assign last_accept = accept && (next_line_q == migr_line_t'(MIGR_LINES - 1));
  assign lines_left = (line_d < migr_line_t'(MIGR_LINES));
  assign due = (lead_q <= 0) || host_empty_i[pc_idx];
  assign batch_ready = batch_open_d || ((busy_d == '0) && due);
  assign start = (state_q == MIGR_WALK) && (!valid_q || accept) && lines_left && slot_free &&
      batch_ready;
  assign batch_start = start && !batch_open_d;

  assign drained = (busy_q == '0) && settled_i[pc_idx] && !release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= MIGR_IDLE;
      pc_q          <= '0;
      region_q      <= '0;
      old_profile_q <= '0;
      new_q         <= '0;
      next_line_q   <= '0;
      busy_q        <= '0;
      batch_open_q  <= 1'b0;
      batch_count_q <= '0;
      lead_q        <= LEAD_MIN;
      first_q       <= 1'b0;
      valid_q       <= 1'b0;
      req_q         <= '0;
      switch_q      <= 1'b0;
      release_q     <= 1'b0;
      poisoned_q    <= 1'b0;
    end else begin
      busy_q        <= busy_d;
      batch_open_q  <= batch_open_d;
      batch_count_q <= batch_count_d;
      lead_q        <= lead_d;
      first_q       <= batch_start;
      next_line_q   <= line_d;
      switch_q      <= last_accept;
      release_q     <= (state_q == MIGR_DRAIN) && drained;
      poisoned_q    <= done && done_poison_i[pc_idx];

      // Take an order
      if (take_order) begin
        pc_q          <= order_pc_i;
        region_q      <= order_region_i;
        old_profile_q <= order_old_i.profile;
        new_q         <= order_new_i;
        next_line_q   <= '0;
      end

      // Advance the walk
      unique case (state_q)
        MIGR_IDLE:  if (take_order) state_q <= MIGR_WALK;
        MIGR_WALK:  if (last_accept) state_q <= MIGR_DRAIN;
        MIGR_DRAIN: if (release_q) state_q <= MIGR_IDLE;
        default:    state_q <= MIGR_IDLE;
      endcase

      // Present the next line
      if (start) begin
        valid_q <= 1'b1;
        req_q <= '{
            kind: REQ_MIGRATE,
            addr: pc_addr_t'({region_q, line_d[MIGR_LINE_W-1:0]}),
            port: '0,
            tag: {SLOT_W'(free_slot), SEQ_W'(line_d)},
            buf_idx: MERGE_W'(WDS_DEPTH) + MERGE_W'(free_slot),
            profile: old_profile_q,
            new_profile: new_q.profile,
            ccol: '0
        };
      end else if (accept) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign order_ready_o = (state_q == MIGR_IDLE);
  assign req_valid_o = valid_q;
  assign req_pc_o = pc_q;
  assign req_o = req_q;

  // Publish the pointer to the migrating PC
  always_comb begin
    migr_o = '0;
    migr_o[pc_idx] = '{
        active: (state_q != MIGR_IDLE),
        region: region_q,
        next_line: next_line_q,
        new_profile: new_q.profile,
        new_slot: new_q.slot
    };
  end

  assign switch_valid_o = switch_q;
  assign switch_pc_o = pc_q;
  assign switch_region_o = region_q;
  assign release_valid_o = release_q;
  assign release_pc_o = pc_q;
  assign release_region_o = region_q;
  assign released_o = release_q;
  assign poisoned_o = poisoned_q;

  always_comb begin
    status_o = '0;
    status_o.active = (state_q != MIGR_IDLE);
    status_o.switched = (state_q == MIGR_DRAIN);
    status_o.line = next_line_q;
    status_o.in_flight = MIGR_COUNT_W'($countones(busy_q));
    status_o.pc = pc_q;
    status_o.region = region_q;
    status_o.old_profile = old_profile_q;
    status_o.new_profile = new_q.profile;
  end

`ifndef SYNTHESIS
  // Track the due cycle apart from the lead, for the assertions
  localparam int unsigned CHECK_CYCLE_W = 64;

  logic [CHECK_CYCLE_W-1:0] check_cycle_q;
  logic [CHECK_CYCLE_W-1:0] check_due_q;
  logic                     check_due;
  logic                     check_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_cycle_q <= '0;
      check_due_q   <= '0;
    end else begin
      check_cycle_q <= check_cycle_q + 1'b1;
      if (take_order) check_due_q <= check_cycle_q + 1'b1;
      else if (first_q) check_due_q <= check_due_q + CHECK_CYCLE_W'(pace_i);
    end
  end

  // Start conditions of a batch
  assign check_due = (check_cycle_q >= check_due_q);
  assign check_ready = (state_q == MIGR_WALK) && !valid_q && !batch_open_q && (busy_d == '0) &&
      lines_left;
`endif

  `LK_ASSERT(BatchAfterDrain, batch_start |-> busy_d == '0)
  `LK_ASSERT(BatchWhenDue, batch_start |-> check_due || host_empty_i[pc_idx])
  `LK_ASSERT(BatchNotHeld, check_ready && (check_due || host_empty_i[pc_idx]) |-> batch_start)
  `LK_ASSERT(NoBatchAfterFirst, first_q |-> !batch_start)
  `LK_ASSERT(LeadMatchesDue, (state_q == MIGR_WALK) && !first_q |-> (lead_q <= 0) == check_due)
  `LK_ASSERT(OrderPcInRange, order_valid_i |-> (32'(order_pc_i) < NUM_PCS))
  `LK_ASSERT(RequestHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `LK_ASSERT(RequestInOrder,
             accept |-> req_q.addr == pc_addr_t'({region_q, next_line_q[MIGR_LINE_W-1:0]}))
  `LK_ASSERT(SlotWasFree, accept |-> !busy_q[req_slot])
  `LK_ASSERT(BatchStartsDrained, accept && !batch_open_q |-> busy_q == '0)
  `LK_ASSERT(BatchInOneRow, accept && batch_open_q |-> next_line_q[MIGR_COLUMN_W-1:0] != '0)
  `LK_ASSERT(DoneWasBusy,
             done |-> done_slot < SLOT_W'(MIGR_IN_FLIGHT) && busy_q[MIGR_SLOT_W'(done_slot)])
  `LK_ASSERT(NoDoneElsewhere,
             (state_q != MIGR_IDLE) |-> (done_valid_i & ~(NUM_PCS'(1) << pc_idx)) == '0)
  `LK_ASSERT(NoDoneWhenIdle, (state_q == MIGR_IDLE) |-> done_valid_i == '0)
  `LK_ASSERT(WalkEndsAtLast,
             state_q == MIGR_DRAIN |-> next_line_q == migr_line_t'(MIGR_LINES) && !valid_q)
  `LK_ASSERT_KNOWN(RequestValidKnown, req_valid_o)
endmodule
