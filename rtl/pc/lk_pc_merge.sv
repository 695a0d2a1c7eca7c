// Merge buffer and maintenance intake
module lk_pc_merge
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  slot_class_t   [NUM_PROFILES-1:0] slot_class_i,
    input  logic          [       ROW_W-1:0] carve_row_i,
    output logic                             region_re_o,
    output region_t                          region_idx_o,
    input  region_entry_t                    region_i,
    input  logic                             region_wr_valid_i,
    output logic                             table_settled_o,
    output logic                             lookup_valid_o,
    output pc_addr_t                         lookup_addr_o,
    output slot_class_t                      lookup_class_o,
    output logic                             lookup_nofill_o,
    input  logic                             lookup_fire_i,
    input  cb_line_t                         lookup_line_i,
    input  logic          [    CB_LINES-1:0] write_ok_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Slot numbers past the row range cannot lie inside the carve-out
    input  logic          [            15:0] new_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             maint_req_valid_i,
    input  sched_req_t                       maint_req_i,
    input  maint_wdata_t                     maint_wdata_i,
    output logic                             maint_req_ready_o,
    output logic                             sched_valid_o,
    output sched_req_t                       sched_req_o,
    input  logic                             sched_ready_i,
    input  logic                             dec_wr_valid_i,
    input  req_kind_e                        dec_wr_kind_i,
    input  logic          [     MERGE_W-1:0] dec_wr_idx_i,
    input  logic          [  AXI_DATA_W-1:0] dec_wr_data_i,
    input  logic                             dec_wr_ue_i,
    input  logic                             dec_wr_ce_i,
    input  logic                             dec_wr_final_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the command code of the column slot and the buffer index of its information
    input  col_cmd_t                         col_cmd_i,
    input  col_info_t                        col_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [  AXI_DATA_W-1:0] rdata_o,
    output logic                             poison_o,
    output logic          [  SIDEBAND_W-1:0] raw_sb_o,
    output ccol_ref_t                        migr_ccol_o,
    input  logic                             buf_ready_busy_i,
    output logic                             buf_ready_valid_o,
    output logic          [     MERGE_W-1:0] buf_ready_idx_o
);
  `include "lk_assert.svh"

  localparam int unsigned MAINT_W = $clog2(MAINT_SLOTS);

  localparam int unsigned SLOT_FIELD_W = ROW_W - 2;

  typedef logic [MAINT_W-1:0] maint_idx_t;

  typedef enum logic [1:0] {
    BIND_IDLE,
    BIND_READ,
    BIND_DONE
  } bind_e;

  logic        [MAINT_SLOTS-1:0]                 idx_free_d;
  logic        [MAINT_SLOTS-1:0]                 idx_free_q;
  maint_idx_t                                    alloc_idx;
  logic        [    MERGE_W-1:0]                 alloc_buf;
  logic                                          alloc_ok;
  logic        [MERGE_DEPTH-1:0]                 poison_d;
  logic        [MERGE_DEPTH-1:0]                 poison_q;
  logic        [MAINT_SLOTS-1:0][SIDEBAND_W-1:0] raw_q;

  bind_e                                         bind_q;
  logic                                          bind_kind;
  logic                                          bound;
  profile_id_t                                   bound_profile_q;
  slot_class_t                                   bound_class;
  slot_class_t                                   bound_class_q;
  cb_slot_t                                      bound_slot_q;
  pc_addr_t                                      column_q;
  logic                                          pinned_q;
  logic                                          stale;
  logic                                          stale_q;
  cb_line_t                                      line_q;
  logic                                          column_ok;
  logic        [      ROW_W-1:0]                 slot_row;

  // Check column of a migration's write, in the slot of its new profile
  logic                                          migrate;
  logic                                          look_new;
  logic                                          old_ok;
  logic                                          new_ok;
  slot_class_t                                   new_class;
  slot_class_t                                   new_class_q;
  cb_slot_t                                      new_slot_q;
  pc_addr_t                                      new_column_q;
  logic                                          new_pinned_q;
  cb_line_t                                      new_line_q;
  logic        [      ROW_W-1:0]                 new_row;
  ccol_ref_t   [MAINT_SLOTS-1:0]                 migr_ccol_q;

  logic                                          needs_idx;
  logic                                          has_data;
  logic                                          resources_ok;
  logic                                          accept;
  logic                                          data_write;
  logic                                          write_issue;
  logic                                          maint_write_issue;
  logic                                          scrub_unwritten;
  maint_idx_t                                    issue_idx;
  maint_idx_t                                    dec_idx;

  logic                                          we;
  logic        [    MERGE_W-1:0]                 waddr;
  logic        [ AXI_DATA_W-1:0]                 wdata;
  logic                                          poison_out_q;
  logic        [ SIDEBAND_W-1:0]                 raw_out_q;

  // Allocate the lowest free maintenance index
  always_comb begin
    alloc_idx = '0;
    alloc_ok  = 1'b0;
    for (int s = MAINT_SLOTS - 1; s >= 0; s--) begin
      if (idx_free_q[s]) begin
        alloc_idx = maint_idx_t'(s);
        alloc_ok  = 1'b1;
      end
    end
  end

  assign alloc_buf = MERGE_W'(WDS_DEPTH) + MERGE_W'(alloc_idx);

  // Take a maintenance request when it has an index, and a write only in a cycle in which its line
  // can go straight into the buffer and its buffer-ready pulse has the port
  assign needs_idx = maint_req_i.kind inside {REQ_MAINT_WR, REQ_RAW_WR, REQ_SCRUB, REQ_MIGRATE};
  assign has_data = maint_req_i.kind inside {REQ_MAINT_WR, REQ_RAW_WR};
  assign resources_ok = (!needs_idx || alloc_ok) &&
      (!has_data || (!dec_wr_valid_i && !buf_ready_busy_i));

  // Scrubs, maintenance reads and writes and migrations decode under their region's profile, so they read
  // the region table and, in a degraded region, pin their check column before they enter the queue
  assign bind_kind = maint_req_i.kind inside {REQ_SCRUB, REQ_MAINT_RD, REQ_MAINT_WR, REQ_MIGRATE};
  assign bound = !bind_kind || bind_q == BIND_DONE;
  assign region_re_o = maint_req_valid_i && bind_kind && bind_q == BIND_IDLE;
  assign region_idx_o = maint_req_i.addr.row[ROW_W-1:REGION_ROW_LSB];
  assign bound_class = slot_class_i[region_i.profile];
  assign slot_row = carve_row_i + {region_i.slot[SLOT_FIELD_W-1:0], 2'b00};

  // A migration also pins the column of its new slot, after the old one. It enters the queue only once
  // that column is held, because the scheduler gates its write on the old column's flags only.
  assign migrate = maint_req_i.kind == REQ_MIGRATE;
  assign new_class = slot_class_i[maint_req_i.new_profile];
  assign new_row = carve_row_i + {new_slot_i[SLOT_FIELD_W-1:0], 2'b00};
  assign look_new = bound_class_q == 2'd0 || pinned_q;
  assign old_ok = bound_class_q == 2'd0 || pinned_q || (lookup_fire_i && !look_new);
  assign new_ok = !migrate || new_class_q == 2'd0 || (new_pinned_q && write_ok_i[new_line_q]);
  assign column_ok = old_ok && new_ok;

  assign lookup_valid_o = maint_req_valid_i && bind_kind && bind_q == BIND_DONE &&
      ((bound_class_q != 2'd0 && !pinned_q) || (migrate && look_new && new_class_q != 2'd0 && !new_pinned_q));
  assign lookup_addr_o = look_new ? new_column_q : column_q;
  assign lookup_class_o = look_new ? new_class_q : bound_class_q;
  assign lookup_nofill_o = look_new && new_slot_q == '0;

  assign sched_valid_o = maint_req_valid_i && resources_ok && bound && (!bind_kind || column_ok);
  assign maint_req_ready_o = sched_ready_i && resources_ok && bound && (!bind_kind || column_ok);
  assign accept = maint_req_valid_i && maint_req_ready_o;
  assign data_write = accept && has_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bind_q       <= BIND_IDLE;
      pinned_q     <= 1'b0;
      new_pinned_q <= 1'b0;
    end else begin
      unique case (bind_q)
        BIND_IDLE: if (region_re_o) bind_q <= BIND_READ;
        BIND_READ: bind_q <= BIND_DONE;
        BIND_DONE: if (accept) bind_q <= BIND_IDLE;
        default:   bind_q <= BIND_IDLE;
      endcase
      if (accept) begin
        pinned_q     <= 1'b0;
        new_pinned_q <= 1'b0;
      end else if (lookup_valid_o && lookup_fire_i) begin
        if (!look_new) pinned_q <= 1'b1;
        else new_pinned_q <= 1'b1;
      end
    end
  end

  // Mark a request that read the table before a table write until it enters the queue
  assign stale = region_wr_valid_i && (region_re_o || bind_q != BIND_IDLE);
  assign table_settled_o = !stale && !stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stale_q <= 1'b0;
    else if (accept) stale_q <= 1'b0;
    else if (stale) stale_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (bind_q == BIND_READ) begin
      bound_profile_q <= region_i.profile;
      bound_class_q   <= bound_class;
      bound_slot_q    <= cb_carve_slot(maint_req_i.addr.col[1:0], bound_class);
      column_q        <= cb_carve_addr(maint_req_i.addr, slot_row, bound_class);
      new_class_q     <= migrate ? new_class : 2'd0;
      new_slot_q      <= cb_carve_slot(maint_req_i.addr.col[1:0], new_class);
      new_column_q    <= cb_carve_addr(maint_req_i.addr, new_row, new_class);
    end
    if (lookup_valid_o && lookup_fire_i && !look_new) line_q <= lookup_line_i;
    if (lookup_valid_o && lookup_fire_i && look_new) new_line_q <= lookup_line_i;
  end

  // Bind the index and the profile. A request without a buffer names one past the merge buffer,
  // because the scheduler releases the named buffer when any maintenance entry completes. A migration
  // reads under its region's current profile and writes under the new one.
  always_comb begin
    sched_req_o = maint_req_i;
    sched_req_o.buf_idx = needs_idx ? alloc_buf : MERGE_W'(MERGE_DEPTH);
    sched_req_o.ccol = '0;
    if (bind_kind) begin
      sched_req_o.profile     = bound_profile_q;
      sched_req_o.new_profile = migrate ? maint_req_i.new_profile : bound_profile_q;
      if (bound_class_q != 2'd0) begin
        sched_req_o.ccol.pinned = 1'b1;
        sched_req_o.ccol.line   = pinned_q ? line_q : lookup_line_i;
        sched_req_o.ccol.slot   = bound_slot_q;
        sched_req_o.ccol.cls    = bound_class_q;
      end
    end else begin
      if (slot_class_i[maint_req_i.profile] != 2'd0) sched_req_o.profile = '0;
      if (slot_class_i[maint_req_i.new_profile] != 2'd0) sched_req_o.new_profile = '0;
    end
  end

  // Keep the new column of every migration entry by its maintenance index, for its WR
  always_ff @(posedge clk_i) begin
    if (accept && migrate) begin
      migr_ccol_q[alloc_idx] <= '{
          pinned: new_class_q != 2'd0,
          line: new_line_q,
          slot: new_slot_q,
          cls: new_class_q
      };
    end
  end

  assign migr_ccol_o = migr_ccol_q[issue_idx];

  // Release an index when its write issues, and when a scrub completes without writing after a
  // clean read or a second uncorrectable one
  assign write_issue = col_cmd_i.cmd inside {COL_WR, COL_WRA};
  assign maint_write_issue = write_issue && (col_info_i.buf_idx >= MERGE_W'(WDS_DEPTH));
  assign issue_idx = maint_idx_t'(col_info_i.buf_idx - MERGE_W'(WDS_DEPTH));
  assign dec_idx = maint_idx_t'(dec_wr_idx_i - MERGE_W'(WDS_DEPTH));
  assign scrub_unwritten = dec_wr_valid_i && (dec_wr_kind_i == REQ_SCRUB) &&
      (dec_wr_ue_i ? dec_wr_final_i : !dec_wr_ce_i);

  always_comb begin
    idx_free_d = idx_free_q;
    if (accept && needs_idx) idx_free_d[alloc_idx] = 1'b0;
    if (maint_write_issue) idx_free_d[issue_idx] = 1'b1;
    if (scrub_unwritten) idx_free_d[dec_idx] = 1'b1;
  end

  always_comb begin
    poison_d = poison_q;
    if (accept && needs_idx) poison_d[alloc_buf] = 1'b0;
    if (dec_wr_valid_i) poison_d[dec_wr_idx_i] = dec_wr_ue_i;
  end

  // Decoded read phases and accepted maintenance lines share the write port, never in one cycle
  assign we = dec_wr_valid_i || data_write;
  assign waddr = dec_wr_valid_i ? dec_wr_idx_i : alloc_buf;
  assign wdata = dec_wr_valid_i ? dec_wr_data_i : maint_wdata_i.data;

  lk_ram_1r1w #(
      .DEPTH(MERGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (write_issue),
      .raddr_i(col_info_i.buf_idx),
      .rdata_o(rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_free_q <= '1;
      poison_q   <= '0;
    end else begin
      idx_free_q <= idx_free_d;
      poison_q   <= poison_d;
    end
  end

  // Raw sideband of march writes, and the flags read beside the buffer
  always_ff @(posedge clk_i) begin
    if (data_write) raw_q[alloc_idx] <= maint_wdata_i.sideband;
    if (write_issue) begin
      poison_out_q <= poison_q[col_info_i.buf_idx];
      raw_out_q    <= raw_q[issue_idx];
    end
  end

  assign poison_o          = poison_out_q;
  assign raw_sb_o          = raw_out_q;
  assign buf_ready_valid_o = data_write;
  assign buf_ready_idx_o   = alloc_buf;

  `LK_ASSERT_KNOWN(MaintValidKnown, maint_req_valid_i)
  `LK_ASSERT_KNOWN(DecodeWriteKnown, dec_wr_valid_i)
  `LK_ASSERT(OneWriter, !(dec_wr_valid_i && data_write))
  `LK_ASSERT(MaintIndexOwned, maint_write_issue |-> !idx_free_q[issue_idx])
  `LK_ASSERT(DecodeIndexOwned,
             dec_wr_valid_i && dec_wr_idx_i >= MERGE_W'(WDS_DEPTH) |-> !idx_free_q[dec_idx])
  `LK_ASSERT(DecodeIndexInRange, dec_wr_valid_i |-> dec_wr_idx_i < MERGE_W'(MERGE_DEPTH))
  `LK_ASSERT(WriteIndexInRange, write_issue |-> col_info_i.buf_idx < MERGE_W'(MERGE_DEPTH))
  `LK_ASSERT(BoundRequestHeld, bind_q != BIND_IDLE |-> maint_req_valid_i && $stable(maint_req_i))
  `LK_ASSERT(PinnedOnlyBound, pinned_q |-> bind_q == BIND_DONE)
  `LK_ASSERT(StaleOnlyBound, stale_q |-> bind_q != BIND_IDLE)
  `LK_ASSERT(NewPinnedOnlyMigrate, new_pinned_q |-> bind_q == BIND_DONE && migrate)
  `LK_ASSERT(MigrateHasIndex, accept && migrate |-> needs_idx)
endmodule
