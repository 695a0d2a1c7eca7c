// Host request intake
module lk_pc_host_in
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             host_req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The destination PC and the port's buffer index end at the switch
    input  host_req_t                        host_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             host_wdata_valid_i,
    input  logic                             region_wr_valid_i,
    input  region_t                          region_wr_idx_i,
    input  region_entry_t                    region_wr_i,
    input  logic                             maint_region_re_i,
    input  region_t                          maint_region_idx_i,
    output region_entry_t                    maint_region_o,
    input  migr_state_t                      migr_i,
    input  logic                             migr_enq_i,
    output logic                             migr_hold_o,
    output logic                             migr_settled_o,
    output logic                             table_settled_o,
    input  slot_class_t   [NUM_PROFILES-1:0] slot_class_i,
    input  logic          [       ROW_W-1:0] carve_row_i,
    output logic                             slot_alloc_o,
    input  logic          [       WDS_W-1:0] slot_i,
    input  logic                             slot_ok_i,
    output logic                             wds_wr_valid_o,
    output logic          [       WDS_W-1:0] wds_wr_slot_o,
    output logic                             lookup_valid_o,
    output pc_addr_t                         lookup_addr_o,
    output slot_class_t                      lookup_class_o,
    input  logic                             lookup_fire_i,
    input  cb_line_t                         lookup_line_i,
    output logic                             sched_valid_o,
    output sched_req_t                       sched_req_o,
    input  logic                             sched_ready_i,
    input  logic          [             1:0] host_free_i,
    output logic                             host_credit_o,
    output logic                             sweep_done_o,
    output logic                             empty_o,
    output logic                             pending_o
);
  `include "lk_assert.svh"

  // Every host credit of the switch must find a place while a lookup waits
  localparam int unsigned QUEUE_DEPTH = HOST_IN_DEPTH + HOST_SLOTS;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned LINE_IN_REGION_W = PC_LINE_W - REGION_W;
  localparam int unsigned CREDIT_W = $clog2(HOST_IN_DEPTH + HOST_SLOTS + 1);
  localparam int unsigned SLOT_FIELD_W = ROW_W - 2;
  localparam int unsigned SETTLE_W = QUEUE_COUNT_W + 1;
  // Two entries let one lookup be accepted per cycle while the previous acceptance is still on its way back
  localparam int unsigned LOOK_DEPTH = 2;
  localparam int unsigned LOOK_IDX_W = $clog2(LOOK_DEPTH);
  localparam int unsigned LOOK_COUNT_W = $clog2(LOOK_DEPTH + 1);
  // Two head entries in flops cover the cycle that a read of the queue RAM takes
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  // A request with the check column that its lookup names
  typedef struct packed {
    sched_req_t req;
    pc_addr_t   column;
  } intake_t;

  typedef logic [QUEUE_PTR_W-1:0] queue_ptr_t;
  typedef logic [LOOK_IDX_W-1:0] look_idx_t;

  logic                               in_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The destination PC and the port's buffer index end at the switch
  host_req_t                          in_req_q;
  // Carve-out slots past the row range cannot lie inside the carve-out
  region_entry_t                      table_entry;
  region_entry_t                      maint_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [         WDS_W-1:0] in_slot_q;
  logic                               in_cleared_q;
  logic                               maint_cleared_q;
  profile_id_t                        bound_profile;
  slot_class_t                        bound_class;
  logic          [         ROW_W-1:0] slot_row;
  intake_t                            in_entry;

  logic          [        REGION_W:0] sweep_q;
  logic                               sweep_done;
  logic                               table_we;
  region_t                            table_waddr;
  region_entry_t                      table_wdata;

  queue_ptr_t                         queue_wptr_q;
  queue_ptr_t                         queue_rptr_q;
  logic          [ QUEUE_COUNT_W-1:0] queue_count_q;
  logic                               queue_push;
  logic                               queue_pop;
  logic                               queue_empty;

  // Queue head in flops, oldest in entry 0, and the rest of the queue in the RAM
  intake_t       [    HEAD_DEPTH-1:0] head_q;
  intake_t       [    HEAD_DEPTH-1:0] head_d;
  logic          [  HEAD_COUNT_W-1:0] head_count_q;
  logic          [  HEAD_COUNT_W-1:0] head_kept;
  logic          [  HEAD_COUNT_W-1:0] head_filled;
  logic          [ QUEUE_COUNT_W-1:0] stored_count_q;
  logic                               fetch;
  logic                               fetch_q;
  intake_t                            fetched;
  logic                               push_head;
  logic                               push_stored;

  intake_t                            next;
  logic                               next_valid;
  logic                               next_lookup;
  logic                               next_direct;
  logic                               next_taken;

  // Lookup window, entry 0 the oldest
  logic          [    LOOK_DEPTH-1:0] look_valid_q;
  logic          [    LOOK_DEPTH-1:0] look_needs_q;
  logic          [    LOOK_DEPTH-1:0] look_pinned_q;
  logic          [    LOOK_DEPTH-1:0] look_migrated_q;
  intake_t       [    LOOK_DEPTH-1:0] look_q;
  cb_line_t      [    LOOK_DEPTH-1:0] look_line_q;
  logic          [    LOOK_DEPTH-1:0] look_valid_d;
  logic          [    LOOK_DEPTH-1:0] look_needs_d;
  logic          [    LOOK_DEPTH-1:0] look_pinned_d;
  logic          [    LOOK_DEPTH-1:0] look_migrated_d;
  intake_t       [    LOOK_DEPTH-1:0] look_d;
  cb_line_t      [    LOOK_DEPTH-1:0] look_line_d;
  logic          [    LOOK_DEPTH-1:0] look_pinned_now;
  logic          [    LOOK_DEPTH-1:0] look_present;
  logic          [    LOOK_DEPTH-1:0] look_held;
  look_idx_t                          present_idx;
  look_idx_t                          present_q;
  look_idx_t                          load_idx;
  logic          [  LOOK_COUNT_W-1:0] look_count;
  logic          [  LOOK_COUNT_W-1:0] look_kept;
  logic                               look_empty;
  logic                               look_head_ok;
  logic                               look_leave;
  logic                               look_load;

  region_t                            next_region;
  logic          [LINE_IN_REGION_W:0] next_line;
  logic                               migrated;
  slot_class_t                        new_class;
  logic          [         ROW_W-1:0] new_slot_row;
  intake_t                            bound;
  logic          [    LOOK_DEPTH-1:0] look_hold;
  logic                               exit_now;
  logic          [      SETTLE_W-1:0] resident;
  logic                               settle_load;
  logic                               settle_armed_q;
  logic          [      SETTLE_W-1:0] settle_count_q;
  logic          [      SETTLE_W-1:0] stale_count_q;

  logic          [      CREDIT_W-1:0] credit_q;

  // Line of an address within its region
  function automatic logic [LINE_IN_REGION_W:0] region_line(input pc_addr_t addr);
    return {1'b0, addr.row[REGION_ROW_LSB-1:0], addr.sid, addr.bg, addr.ba, addr.col};
  endfunction

  // Clear the region table after reset. Entries not yet cleared read as profile 0.
  assign sweep_done  = sweep_q[REGION_W];
  assign table_we    = region_wr_valid_i || !sweep_done;
  assign table_waddr = region_wr_valid_i ? region_wr_idx_i : sweep_q[REGION_W-1:0];
  assign table_wdata = region_wr_valid_i ? region_wr_i : '0;

  lk_ram_1r1w #(
      .DEPTH(NUM_REGIONS),
      .WIDTH($bits(region_entry_t))
  ) u_region (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (table_we),
      .waddr_i(table_waddr),
      .wdata_i(table_wdata),
      .re_i   (host_req_valid_i),
      .raddr_i(host_req_i.addr.row[ROW_W-1:REGION_ROW_LSB]),
      .rdata_o(table_entry)
  );

  // Keep a second copy for the maintenance intake, so that neither side waits for the read port
  lk_ram_1r1w #(
      .DEPTH(NUM_REGIONS),
      .WIDTH($bits(region_entry_t))
  ) u_region_maint (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (table_we),
      .waddr_i(table_waddr),
      .wdata_i(table_wdata),
      .re_i   (maint_region_re_i),
      .raddr_i(maint_region_idx_i),
      .rdata_o(maint_entry)
  );

  always_ff @(posedge clk_i) begin
    if (maint_region_re_i)
      maint_cleared_q <= sweep_done || (maint_region_idx_i < sweep_q[REGION_W-1:0]);
  end

  assign maint_region_o = maint_cleared_q ? maint_entry : '0;

  // Take a store slot for a write as its descriptor arrives
  assign slot_alloc_o = host_req_valid_i && host_req_i.write;

  // Bind the registered request to its region's profile and check column
  assign bound_profile = in_cleared_q ? table_entry.profile : '0;
  assign bound_class = slot_class_i[bound_profile];
  assign slot_row = carve_row_i + {table_entry.slot[SLOT_FIELD_W-1:0], 2'b00};

  always_comb begin
    in_entry = '0;
    in_entry.req.kind = !in_req_q.write ? REQ_HOST_RD : in_req_q.full ? REQ_HOST_WR : REQ_HOST_RMW;
    in_entry.req.addr = in_req_q.addr;
    in_entry.req.port = in_req_q.port;
    in_entry.req.tag = in_req_q.tag;
    in_entry.req.buf_idx = in_req_q.write ? MERGE_W'(in_slot_q) : '0;
    in_entry.req.profile = bound_profile;
    in_entry.req.new_profile = bound_profile;
    if (bound_class != 2'd0) begin
      in_entry.req.ccol.slot = cb_carve_slot(in_req_q.addr.col[1:0], bound_class);
      in_entry.req.ccol.cls  = bound_class;
      in_entry.column        = cb_carve_addr(in_req_q.addr, slot_row, bound_class);
    end
  end

  // Store the write data of the registered descriptor
  assign wds_wr_valid_o = host_wdata_valid_i;
  assign wds_wr_slot_o = in_slot_q;

  // The oldest request not yet in the lookup window
  assign queue_empty = (queue_count_q == '0);
  assign next = queue_empty ? in_entry : head_q[0];
  assign next_valid = in_valid_q || !queue_empty;
  assign next_lookup = (bound.req.ccol.cls != 2'd0);

  // Mark the entry whose lookup the port accepted in the last cycle
  always_comb begin
    for (int unsigned entry = 0; entry < LOOK_DEPTH; entry++) begin
      look_pinned_now[entry] = look_pinned_q[entry] || (lookup_fire_i && present_q == look_idx_t'(entry));
      look_held[entry] = look_valid_q[entry] && (!look_needs_q[entry] || look_pinned_now[entry]);
    end
  end

  // Present the oldest entry still without its line, once every entry ahead of it is held
  always_comb begin
    automatic logic ahead_held = 1'b1;
    look_present = '0;
    present_idx  = '0;
    for (int unsigned entry = 0; entry < LOOK_DEPTH; entry++) begin
      look_present[entry] = ahead_held && look_valid_q[entry] && look_needs_q[entry] &&
          !look_pinned_now[entry];
      if (look_present[entry]) present_idx = look_idx_t'(entry);
      ahead_held &= look_held[entry];
    end
  end

  assign lookup_valid_o = |look_present;
  assign lookup_addr_o  = look_q[present_idx].column;
  assign lookup_class_o = look_q[present_idx].req.ccol.cls;

  // A degraded request waits in the window until its check column is pinned, and the requests behind it
  // follow it through the window in arrival order. A class-0 request goes straight to the scheduler only
  // when the window is empty.
  always_comb begin
    look_count = '0;
    for (int unsigned entry = 0; entry < LOOK_DEPTH; entry++) begin
      look_count += LOOK_COUNT_W'(look_valid_q[entry]);
    end
  end

  assign look_empty = !look_valid_q[0];
  assign look_head_ok = look_held[0];
  assign look_leave = look_head_ok && sched_ready_i;
  assign look_kept = look_count - LOOK_COUNT_W'(look_leave);
  assign load_idx = look_idx_t'(look_kept);
  assign next_direct = look_empty && next_valid && !next_lookup;
  assign look_load = next_valid && !next_direct && (look_kept < LOOK_COUNT_W'(LOOK_DEPTH));
  assign next_taken = look_load || (next_direct && sched_ready_i);
  assign queue_push = in_valid_q && !(queue_empty && next_taken);
  assign queue_pop = !queue_empty && next_taken;

  // Bind a request of a migrating region to the new profile and slot when the PC has taken its line's
  // migration entry, in an earlier cycle or in this one. A request leaves this point in queue order,
  // so it always meets the migration entry of its line on the right side.
  assign next_region = next.req.addr.row[ROW_W-1:REGION_ROW_LSB];
  assign next_line = region_line(next.req.addr);
  assign migrated = migr_i.active && (next_region == migr_i.region) &&
      ((next_line < migr_i.next_line) || (migr_enq_i && next_line == migr_i.next_line));
  assign new_class = slot_class_i[migr_i.new_profile];
  assign new_slot_row = carve_row_i + {migr_i.new_slot[SLOT_FIELD_W-1:0], 2'b00};

  always_comb begin
    bound = next;
    if (migrated) begin
      bound.req.profile     = migr_i.new_profile;
      bound.req.new_profile = migr_i.new_profile;
      bound.req.ccol        = '0;
      bound.column          = '0;
      if (new_class != 2'd0) begin
        bound.req.ccol.slot = cb_carve_slot(next.req.addr.col[1:0], new_class);
        bound.req.ccol.cls  = new_class;
        bound.column        = cb_carve_addr(next.req.addr, new_slot_row, new_class);
      end
    end
  end

  // Send the head with its line, from the acceptance register in the cycle after the lookup
  always_comb begin
    if (!look_empty) begin
      sched_valid_o = look_head_ok;
      sched_req_o   = look_q[0].req;
      if (look_needs_q[0]) begin
        sched_req_o.ccol.pinned = 1'b1;
        sched_req_o.ccol.line   = look_pinned_q[0] ? look_line_q[0] : lookup_line_i;
      end
    end else begin
      sched_valid_o = next_direct;
      sched_req_o   = bound.req;
    end
  end

  // Refill the head from the RAM a cycle ahead of its need, and write a request there only while the
  // RAM holds older ones or the head is full, so that entry 0 holds the oldest request whenever the
  // queue is not empty
  assign head_kept = head_count_q - HEAD_COUNT_W'(queue_pop);
  assign head_filled = head_kept + HEAD_COUNT_W'(fetch_q);
  assign push_head = queue_push && (stored_count_q == '0) && (head_filled < HEAD_COUNT_W'(HEAD_DEPTH));
  assign push_stored = queue_push && !push_head;
  assign fetch = (stored_count_q != '0) && (head_filled < HEAD_COUNT_W'(HEAD_DEPTH));

  always_comb begin
    head_d = head_q;
    if (queue_pop) begin
      for (int unsigned entry = 0; entry + 1 < HEAD_DEPTH; entry++) head_d[entry] = head_q[entry+1];
    end
    for (int unsigned entry = 0; entry < HEAD_DEPTH; entry++) begin
      if (fetch_q && head_kept == HEAD_COUNT_W'(entry)) head_d[entry] = fetched;
      if (push_head && head_filled == HEAD_COUNT_W'(entry)) head_d[entry] = in_entry;
    end
  end

  // Queue RAM. It becomes register file macros only while the queue holds more than the 4,096 bits
  // that lk_ram_1r1w keeps in flops, so an entry narrower than 74 bits would bring the flops back.
  lk_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(intake_t))
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_stored),
      .waddr_i(queue_wptr_q),
      .wdata_i(in_entry),
      .re_i   (fetch),
      .raddr_i(queue_rptr_q),
      .rdata_o(fetched)
  );

  // Update the window, shift out the head and append the next request
  always_comb begin
    look_valid_d    = look_valid_q;
    look_needs_d    = look_needs_q;
    look_pinned_d   = look_pinned_now;
    look_migrated_d = look_migrated_q;
    look_d          = look_q;
    look_line_d     = look_line_q;
    if (lookup_fire_i) look_line_d[present_q] = lookup_line_i;

    if (look_leave) begin
      for (int unsigned entry = 0; entry + 1 < LOOK_DEPTH; entry++) begin
        look_valid_d[entry]    = look_valid_d[entry+1];
        look_needs_d[entry]    = look_needs_d[entry+1];
        look_pinned_d[entry]   = look_pinned_d[entry+1];
        look_migrated_d[entry] = look_migrated_d[entry+1];
        look_d[entry]          = look_d[entry+1];
        look_line_d[entry]     = look_line_d[entry+1];
      end
      look_valid_d[LOOK_DEPTH-1] = 1'b0;
    end

    if (look_load) begin
      look_valid_d[load_idx]    = 1'b1;
      look_needs_d[load_idx]    = next_lookup;
      look_pinned_d[load_idx]   = 1'b0;
      look_migrated_d[load_idx] = migrated;
      look_d[load_idx]          = bound;
    end
  end

  // Stop the migrator at a line whose old-bound request still waits in the window
  always_comb begin
    for (int unsigned entry = 0; entry < LOOK_DEPTH; entry++) begin
      look_hold[entry] = look_valid_q[entry] && !look_migrated_q[entry] &&
          (look_q[entry].req.addr.row[ROW_W-1:REGION_ROW_LSB] == migr_i.region) &&
          (region_line(look_q[entry].req.addr) == migr_i.next_line);
    end
  end

  assign migr_hold_o = migr_i.active && (|look_hold);

  // Count the requests that read the region table up to its write at the switch, until they have
  // left for the scheduler
  assign exit_now = look_leave || (next_direct && sched_ready_i);
  assign resident = SETTLE_W'(in_valid_q) + SETTLE_W'(queue_count_q) + SETTLE_W'(look_count) +
      SETTLE_W'(host_req_valid_i);
  assign settle_load = region_wr_valid_i && migr_i.active && (region_wr_idx_i == migr_i.region) &&
      (migr_i.next_line == (LINE_IN_REGION_W + 1)'(1 << LINE_IN_REGION_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_armed_q <= 1'b0;
      settle_count_q <= '0;
    end else if (!migr_i.active) begin
      settle_armed_q <= 1'b0;
      settle_count_q <= '0;
    end else if (settle_load) begin
      settle_armed_q <= 1'b1;
      settle_count_q <= resident - SETTLE_W'(exit_now);
    end else if (settle_count_q != '0) begin
      settle_count_q <= settle_count_q - SETTLE_W'(exit_now);
    end
  end

  assign migr_settled_o = settle_armed_q && (settle_count_q == '0);

  // Return one host credit per cycle for every entry the scheduler frees
  assign host_credit_o  = (credit_q != '0);

  // Count the requests still bound under the entry that any table write has just replaced. They
  // leave in arrival order, so the count from the last write covers every earlier one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_count_q <= '0;
    end else if (region_wr_valid_i) begin
      stale_count_q <= resident - SETTLE_W'(exit_now);
    end else if (stale_count_q != '0) begin
      stale_count_q <= stale_count_q - SETTLE_W'(exit_now);
    end
  end

  assign table_settled_o = !region_wr_valid_i && (stale_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q      <= 1'b0;
      sweep_q         <= '0;
      queue_wptr_q    <= '0;
      queue_rptr_q    <= '0;
      queue_count_q   <= '0;
      head_count_q    <= '0;
      stored_count_q  <= '0;
      fetch_q         <= 1'b0;
      look_valid_q    <= '0;
      look_needs_q    <= '0;
      look_pinned_q   <= '0;
      look_migrated_q <= '0;
      present_q       <= '0;
      credit_q        <= '0;
    end else begin
      in_valid_q <= host_req_valid_i;
      if (!sweep_done && !region_wr_valid_i) sweep_q <= sweep_q + 1'b1;
      if (push_stored) begin
        queue_wptr_q <= (queue_wptr_q == queue_ptr_t'(QUEUE_DEPTH - 1)) ? '0 : queue_wptr_q + 1'b1;
      end
      if (fetch) begin
        queue_rptr_q <= (queue_rptr_q == queue_ptr_t'(QUEUE_DEPTH - 1)) ? '0 : queue_rptr_q + 1'b1;
      end
      queue_count_q   <= queue_count_q + QUEUE_COUNT_W'(queue_push) - QUEUE_COUNT_W'(queue_pop);
      head_count_q    <= head_filled + HEAD_COUNT_W'(push_head);
      stored_count_q  <= stored_count_q + QUEUE_COUNT_W'(push_stored) - QUEUE_COUNT_W'(fetch);
      fetch_q         <= fetch;
      look_valid_q    <= look_valid_d;
      look_needs_q    <= look_needs_d;
      look_pinned_q   <= look_pinned_d;
      look_migrated_q <= look_migrated_d;
      present_q       <= (look_leave && present_idx != '0) ? present_idx - 1'b1 : present_idx;
      credit_q        <= credit_q + CREDIT_W'(host_free_i) - CREDIT_W'(credit_q != '0);
    end
  end

  // Descriptor register, queue head and the lookup window
  always_ff @(posedge clk_i) begin
    if (host_req_valid_i) begin
      in_req_q <= host_req_i;
      in_slot_q <= slot_i;
      in_cleared_q <= sweep_done || (host_req_i.addr.row[ROW_W-1:REGION_ROW_LSB] < sweep_q[REGION_W-1:0]);
    end
    head_q      <= head_d;
    look_q      <= look_d;
    look_line_q <= look_line_d;
  end

  assign sweep_done_o = sweep_done;
  assign empty_o      = !in_valid_q && queue_empty && look_empty;
  assign pending_o    = host_req_valid_i || !empty_o;

  `LK_ASSERT_KNOWN(ReqValidKnown, host_req_valid_i)
  `LK_ASSERT_KNOWN(DataValidKnown, host_wdata_valid_i)
  `LK_ASSERT_KNOWN(LookValidKnown, look_valid_q)
  `LK_ASSERT(WriteHasSlot, slot_alloc_o |-> slot_ok_i)
  `LK_ASSERT(DataFollowsWrite, host_wdata_valid_i == (in_valid_q && in_req_q.write))
  `LK_ASSERT(QueueNotFull, queue_push |-> queue_count_q < QUEUE_COUNT_W'(QUEUE_DEPTH))
  `LK_ASSERT(
      QueueCountSplit,
      queue_count_q == QUEUE_COUNT_W'(head_count_q) + QUEUE_COUNT_W'(fetch_q) + stored_count_q)
  `LK_ASSERT(HeadHoldsOldest, !queue_empty |-> head_count_q != '0)
  `LK_ASSERT(HeadNotOverfilled, head_filled + HEAD_COUNT_W'(push_head) <= HEAD_COUNT_W'(HEAD_DEPTH))
  `LK_ASSERT(RegionWriteAfterSweep, region_wr_valid_i |-> sweep_done)
  `LK_ASSERT(CreditBounded, credit_q <= CREDIT_W'(HOST_IN_DEPTH + HOST_SLOTS))
  `LK_ASSERT(WindowInOrder, look_valid_q[LOOK_DEPTH-1] |-> look_valid_q[0])
  `LK_ASSERT(
      FireOnPresented,
      lookup_fire_i |-> look_valid_q[present_q] && look_needs_q[present_q] && !look_pinned_q[present_q])
  `LK_ASSERT(HeadLeavesPinned, look_leave && look_needs_q[0] |-> look_pinned_now[0])
  `LK_ASSERT(HeldLineNotMigrated, migr_hold_o |-> !migr_enq_i)
  for (genvar entry = 0; entry < LOOK_DEPTH; entry++) begin : g_look_check
    `LK_ASSERT(OldBoundAheadOfPointer,
               migr_i.active && look_valid_q[entry] && !look_migrated_q[entry] && look_q[entry].req.addr.row[ROW_W-1:REGION_ROW_LSB] == migr_i.region |-> region_line(
                   look_q[entry].req.addr
               ) >= migr_i.next_line)
  end
  `LK_ASSERT(SettleCountBounded, settle_count_q <= SETTLE_W'(QUEUE_DEPTH + 2 + LOOK_DEPTH))
  `LK_ASSERT(StaleCountBounded, stale_count_q <= SETTLE_W'(QUEUE_DEPTH + 2 + LOOK_DEPTH))
  `LK_ASSERT(StaleLeaveCounted, stale_count_q != '0 |-> !empty_o)
endmodule
