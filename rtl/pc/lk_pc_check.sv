// Check-column side of the pseudo-channel
module lk_pc_check
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input  logic                                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [  NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    input  map_cfg_t                                         map_cfg_i,
    input  logic          [              15:0]               ccol_idle_i,
    input  logic          [           T_W-1:0]               rl_i,
    input  logic                                             init_done_i,
    input  logic                                             pc_idle_i,
    input  logic                                             request_i,
    output slot_class_t   [  NUM_PROFILES-1:0]               slot_class_o,
    output logic          [         ROW_W-1:0]               carve_row_o,
    input  logic                                             host_valid_i,
    input  pc_addr_t                                         host_addr_i,
    input  slot_class_t                                      host_class_i,
    output logic                                             host_fire_o,
    input  logic                                             maint_valid_i,
    input  pc_addr_t                                         maint_addr_i,
    input  slot_class_t                                      maint_class_i,
    input  logic                                             maint_nofill_i,
    output logic                                             maint_fire_o,
    output cb_line_t                                         fire_line_o,
    output logic                                             cb_req_valid_o,
    output sched_req_t                                       cb_req_o,
    input  logic                                             cb_req_ready_i,
    output logic                                             wb_wait_o,
    output logic          [      CB_LINES-1:0]               read_ok_o,
    output logic          [      CB_LINES-1:0]               write_ok_o,
    input  logic                                             inval_valid_i,
    input  logic                                             table_settled_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Slot numbers past the row range cannot lie inside the carve-out
    input  logic          [              15:0]               inval_slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  slot_class_t                                      inval_class_i,
    output logic                                             inval_ready_o,
    input  col_cmd_t                                         col_cmd_i,
    input  col_info_t                                        col_info_i,
    input  ccol_ref_t                                        migr_ccol_i,
    output col_info_t                                        col_info_write_o,
    input  logic          [               1:0]               sched_unpin_valid_i,
    input  cb_line_t      [               1:0]               sched_unpin_line_i,
    input  logic                                             enc_valid_i,
    input  cb_slot_data_t                                    enc_slot_i,
    input  col_info_t                                        enc_user_i,
    input  logic                                             fill_valid_i,
    input  cb_line_t                                         fill_line_i,
    input  logic                                             fill_retry_i,
    input  logic                                             fill_ue_i,
    input  logic          [CCOL_PAYLOAD_W-1:0]               fill_data_i,
    output logic                                             access_held_o,
    output cb_slot_data_t                                    access_rdata_o,
    output logic                                             access_poison_o,
    output logic          [CCOL_PAYLOAD_W-1:0]               wb_read_data_o,
    output logic                                             cache_idle_o,
    output logic                                             slot_idle_o,
    output logic                                             clean_o
);
  `include "lk_assert.svh"

  logic                               lookup_valid;
  pc_addr_t                           lookup_addr;
  slot_class_t                        lookup_class;
  logic                               lookup_nofill;
  logic                               lookup_ready;
  cb_line_t                           lookup_line;
  /* verilator lint_off UNUSEDSIGNAL */
  // Whether a lookup hit serves only the cache's own bench
  logic                               lookup_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               migr_unpin_q;
  cb_line_t                           migr_unpin_line_q;
  logic          [CB_UNPIN_PORTS-1:0] slot_unpin_valid;
  cb_line_t      [CB_UNPIN_PORTS-1:0] slot_unpin_line;
  logic          [         ROW_W-1:0] inval_row;
  logic                               inval_valid;
  logic                               inval_ready;
  logic                               inval_passed_q;
  logic                               inval_req_q;
  logic          [              15:0] inval_slot_q;
  slot_class_t                        inval_class_q;
  logic                               fill_issue_valid;
  logic                               wb_read_valid;
  logic                               access_valid;
  logic                               access_write;
  cb_line_t                           access_line;
  cb_slot_t                           access_slot;
  cb_slot_data_t                      access_wdata;
  logic                               access_poison;
  logic          [CB_UNPIN_PORTS-1:0] cb_unpin_valid;
  cb_line_t      [CB_UNPIN_PORTS-1:0] cb_unpin_line;
  logic                               flush_done;
  logic          [              15:0] flush_count_q;
  logic                               flush_q;

  // Check-column lookup for the host and maintenance intakes
  lk_pc_ccol u_ccol (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .profile_mask_i (profile_mask_i),
      .map_cfg_i      (map_cfg_i),
      .slot_class_o   (slot_class_o),
      .carve_row_o    (carve_row_o),
      .host_valid_i   (host_valid_i),
      .host_addr_i    (host_addr_i),
      .host_class_i   (host_class_i),
      .host_fire_o    (host_fire_o),
      .maint_valid_i  (maint_valid_i),
      .maint_addr_i   (maint_addr_i),
      .maint_class_i  (maint_class_i),
      .maint_nofill_i (maint_nofill_i),
      .maint_fire_o   (maint_fire_o),
      .fire_line_o    (fire_line_o),
      .lookup_valid_o (lookup_valid),
      .lookup_addr_o  (lookup_addr),
      .lookup_class_o (lookup_class),
      .lookup_nofill_o(lookup_nofill),
      .lookup_ready_i (lookup_ready),
      .lookup_line_i  (lookup_line)
  );

  // Send a migration's write to the column of its new slot
  always_comb begin
    col_info_write_o = col_info_i;
    if (col_info_i.kind == REQ_MIGRATE && col_cmd_i.cmd inside {COL_WR, COL_WRA})
      col_info_write_o.ccol = migr_ccol_i;
  end

  // Release the new column a cycle after the WR, beside the scheduler's release of the old one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) migr_unpin_q <= 1'b0;
    else
      migr_unpin_q <= col_info_write_o.kind == REQ_MIGRATE &&
          col_cmd_i.cmd inside {COL_WR, COL_WRA} && col_info_write_o.ccol.pinned;
  end

  always_ff @(posedge clk_i) begin
    migr_unpin_line_q <= col_info_write_o.ccol.line;
  end

  assign slot_unpin_valid = {migr_unpin_q, sched_unpin_valid_i};
  assign slot_unpin_line = {migr_unpin_line_q, sched_unpin_line_i};

  // Register an invalidate, which the defect unit holds until it is accepted. The cache then compares
  // the slot's rows from flops, and the acceptance depends on no input of the same cycle, which would
  // otherwise form a path from the defect unit through the compare and back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inval_req_q <= 1'b0;
    else inval_req_q <= inval_valid_i && !inval_ready_o;
  end

  always_ff @(posedge clk_i) begin
    inval_slot_q  <= inval_slot_i;
    inval_class_q <= inval_class_i;
  end

  // First row of a slot to invalidate
  assign inval_row = carve_row_o + {inval_slot_q[ROW_W-3:0], 2'b00};

  // Pass an invalidate to the cache once the intakes hold no request bound before the last table
  // write. Such a request still names the old slot, and after the invalidate its lookup would miss
  // and fill the slot's column beside the traffic of the slot's next owner.
  assign inval_valid = inval_req_q && (table_settled_i || inval_passed_q);
  assign inval_ready_o = inval_valid && inval_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) inval_passed_q <= 1'b0;
    else inval_passed_q <= inval_valid && !inval_ready;
  end

  // Report fill reads and writeback writes at their column issue
  assign fill_issue_valid = col_cmd_i.cmd inside {COL_RD, COL_RDA} && col_info_i.kind == REQ_CB_FILL;
  assign wb_read_valid = col_cmd_i.cmd inside {COL_WR, COL_WRA} && col_info_i.kind == REQ_CB_WB;

  // Write back dirty check columns once the PC has been idle for CCOL_IDLE cycles, and keep the
  // flush up through its own writebacks until a host or maintenance request arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_count_q <= '0;
      flush_q       <= 1'b0;
    end else if (!init_done_i || request_i) begin
      flush_count_q <= '0;
      flush_q       <= 1'b0;
    end else if (!flush_q) begin
      flush_count_q <= pc_idle_i ? flush_count_q + 1'b1 : '0;
      flush_q       <= pc_idle_i && (flush_count_q >= ccol_idle_i);
    end
  end

  lk_cbcache u_cbcache (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (lookup_valid),
      .lookup_addr_i     (lookup_addr),
      .lookup_class_i    (lookup_class),
      .lookup_nofill_i   (lookup_nofill),
      .lookup_ready_o    (lookup_ready),
      .lookup_line_o     (lookup_line),
      .lookup_hit_o      (lookup_hit),
      .cb_req_valid_o    (cb_req_valid_o),
      .cb_req_o          (cb_req_o),
      .cb_req_ready_i    (cb_req_ready_i),
      .wb_wait_o         (wb_wait_o),
      .inval_valid_i     (inval_valid),
      .inval_row_i       (inval_row),
      .inval_class_i     (inval_class_q),
      .inval_ready_o     (inval_ready),
      .read_ok_o         (read_ok_o),
      .write_ok_o        (write_ok_o),
      .fill_issue_valid_i(fill_issue_valid),
      .fill_issue_line_i (cb_line_t'(col_info_i.tag)),
      .fill_valid_i      (fill_valid_i),
      .fill_line_i       (fill_line_i),
      .fill_retry_i      (fill_retry_i),
      .fill_ue_i         (fill_ue_i),
      .fill_data_i       (fill_data_i),
      .access_valid_i    (access_valid),
      .access_write_i    (access_write),
      .access_line_i     (access_line),
      .access_slot_i     (access_slot),
      .access_wdata_i    (access_wdata),
      .access_poison_i   (access_poison),
      .access_held_o     (access_held_o),
      .access_rdata_o    (access_rdata_o),
      .access_poison_o   (access_poison_o),
      .wb_read_valid_i   (wb_read_valid),
      .wb_read_line_i    (cb_line_t'(col_info_i.tag)),
      .wb_read_data_o    (wb_read_data_o),
      .unpin_valid_i     (cb_unpin_valid),
      .unpin_line_i      (cb_unpin_line),
      .flush_i           (flush_q),
      .flush_done_o      (flush_done),
      .idle_o            (cache_idle_o)
  );

  // Slot reads, slot writes and pin releases at depth CMD_DELAY + RL after their column command
  lk_pc_slot u_slot (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rl_i           (rl_i),
      .col_cmd_i      (col_cmd_i),
      .col_info_i     (col_info_write_o),
      .enc_user_i     (enc_user_i),
      .enc_valid_i    (enc_valid_i),
      .enc_slot_i     (enc_slot_i),
      .unpin_valid_i  (slot_unpin_valid),
      .unpin_line_i   (slot_unpin_line),
      .access_valid_o (access_valid),
      .access_write_o (access_write),
      .access_line_o  (access_line),
      .access_slot_o  (access_slot),
      .access_wdata_o (access_wdata),
      .access_poison_o(access_poison),
      .unpin_valid_o  (cb_unpin_valid),
      .unpin_line_o   (cb_unpin_line),
      .idle_o         (slot_idle_o)
  );

  assign clean_o = flush_done && cache_idle_o;

  `LK_ASSERT(FlushOnlyIdle, $rose(flush_q) |-> $past(pc_idle_i))
  `LK_ASSERT(InvalRequestHeld, inval_req_q |-> inval_valid_i && inval_slot_i == inval_slot_q
             && inval_class_i == inval_class_q)
endmodule
