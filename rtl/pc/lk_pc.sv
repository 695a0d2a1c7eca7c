// Pseudo-channel
module lk_pc
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  timing_t                        timing_shadow_i,
    input  logic                           timing_apply_req_i,
    output logic                           timing_apply_ack_o,
    input  sched_cfg_t                     sched_cfg_i,
    input  refresh_cfg_t                   refresh_cfg_i,
    input  power_cfg_t                     power_cfg_i,
    input  map_cfg_t                       map_cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The random-error count e serves row selection only
    input  ecc_cfg_t                       ecc_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [           1:0] temp_i,
    input  logic                           init_start_i,
    output logic                           init_done_o,
    output logic                           idle_o,
    output power_state_e                   power_state_o,
    input  logic                           host_req_valid_i,
    input  host_req_t                      host_req_i,
    input  logic                           host_wdata_valid_i,
    input  wdata_t                         host_wdata_i,
    output logic                           host_credit_o,
    output logic                           wr_credit_o,
    output logic          [ MAX_PORTS-1:0] rsp_avail_o,
    input  logic                           rsp_pop_i,
    input  logic          [    PORT_W-1:0] rsp_pop_port_i,
    output logic                           rsp_valid_o,
    output rd_rsp_t                        rsp_o,
    input  logic                           maint_req_valid_i,
    input  sched_req_t                     maint_req_i,
    input  maint_wdata_t                   maint_wdata_i,
    output logic                           maint_req_ready_o,
    output logic                           maint_rsp_valid_o,
    output maint_rsp_t                     maint_rsp_o,
    input  logic                           region_wr_valid_i,
    input  region_t                        region_wr_idx_i,
    input  region_entry_t                  region_wr_i,
    input  migr_state_t                    migr_i,
    output logic                           migr_done_o,
    output logic          [     TAG_W-1:0] migr_done_tag_o,
    output logic                           migr_done_poison_o,
    output logic                           migr_settled_o,
    output logic                           sched_host_empty_o,
    input  logic                           ccol_inval_valid_i,
    input  logic          [          15:0] ccol_inval_slot_i,
    input  slot_class_t                    ccol_inval_class_i,
    output logic                           ccol_inval_ready_o,
    output logic                           ecc_event_valid_o,
    output ecc_event_t                     ecc_event_o,
    output row_cmd_t                       phy_row_o,
    output col_cmd_t                       phy_col_o,
    output logic          [AXI_DATA_W-1:0] phy_wdata_o,
    output logic          [SIDEBAND_W-1:0] phy_wsb_o,
    input  logic                           phy_rvalid_i,
    input  logic          [AXI_DATA_W-1:0] phy_rdata_i,
    input  logic          [SIDEBAND_W-1:0] phy_rsb_i,
    output logic                           phy_init_req_o,
    input  logic                           phy_init_done_i,
    input  logic                           phy_upd_req_i,
    output logic                           phy_upd_ack_o
);
  /*verilator hier_block*/
  `include "lk_assert.svh"

  localparam int unsigned HOST_QUEUED_W = ENTRY_W + 1;

  // Migration binding and completion
  logic                                           migr_enq;
  logic                                           migr_hold;
  logic                                           migr_held;

  // Scheduler
  logic                                           sched_host_valid;
  sched_req_t                                     sched_host_req;
  logic                                           sched_host_ready;
  logic                                           sched_maint_valid;
  sched_req_t                                     sched_maint_req;
  logic                                           sched_maint_ready;
  logic                                           sched_cb_ready;
  logic                      [               1:0] ccol_unpin_valid;
  cb_line_t                  [               1:0] ccol_unpin_line;
  logic                                           buf_ready_valid;
  logic                      [       MERGE_W-1:0] buf_ready_idx;
  logic                                           rd_done_valid;
  rd_done_t                                       rd_done;
  logic                                           pool_free;
  logic                                           aux_valid;
  aux_row_t                                       aux;
  logic                                           aux_ready;
  logic                      [     NUM_BANKS-1:0] block_bank;
  logic                                           hold;
  row_cmd_t                                       row_cmd;
  col_cmd_t                                       col_cmd;
  col_info_t                                      col_info;
  logic                      [               1:0] host_free;
  logic                      [     NUM_BANKS-1:0] bank_pending;
  logic                                           sched_empty;
  logic                                           sched_inflight;
  tim_status_t                                    tim;
  lk_sched_pkg::bank_ready_t                      tim_early;
  timing_t                                        timing;

  // Auxiliary row control and PHY interface
  logic                                           ref_credit_ok;
  logic                                           pwr_queue_empty;
  power_state_e                                   pwr_state;
  logic                                           phy_init_done;
  logic                                           phy_rvalid;
  logic                                           phy_hold;
  logic                                           phy_pull_in;
  logic                                           quiesce_req;
  logic                                           quiesce_ack;
  logic                                           rd_valid;
  logic                      [    AXI_DATA_W-1:0] rd_data;
  logic                      [    SIDEBAND_W-1:0] rd_sb;
  logic                                           init_started_q;
  logic                                           ccol_clean;

  // Check-column side
  slot_class_t               [  NUM_PROFILES-1:0] profile_class;
  logic                      [         ROW_W-1:0] carve_row;
  logic                                           host_lookup_valid;
  pc_addr_t                                       host_lookup_addr;
  slot_class_t                                    host_lookup_class;
  logic                                           host_lookup_fire;
  logic                                           maint_lookup_valid;
  pc_addr_t                                       maint_lookup_addr;
  slot_class_t                                    maint_lookup_class;
  logic                                           maint_lookup_fire;
  logic                                           maint_lookup_nofill;
  logic                                           maint_region_re;
  region_t                                        maint_region_idx;
  region_entry_t                                  maint_region;
  cb_line_t                                       fire_line;
  ccol_ref_t                                      migr_ccol;
  col_info_t                                      col_info_write;
  logic                                           cb_wb_wait;
  logic                                           cb_req_valid;
  sched_req_t                                     cb_req;
  logic                      [      CB_LINES-1:0] cb_read_ok;
  logic                      [      CB_LINES-1:0] cb_write_ok;
  logic                                           fill_valid;
  cb_line_t                                       fill_line;
  logic                                           fill_retry;
  logic                                           fill_ue;
  logic                      [CCOL_PAYLOAD_W-1:0] fill_data;
  logic                                           access_held;
  cb_slot_data_t                                  access_rdata;
  logic                                           access_poison_out;
  logic                      [CCOL_PAYLOAD_W-1:0] wb_read_data;
  logic                                           cb_idle;
  logic                                           request;
  logic                                           slot_idle;

  // Datapath
  logic                                           slot_alloc;
  logic                      [         WDS_W-1:0] slot;
  logic                                           slot_ok;
  logic                                           wds_wr_valid;
  logic                      [         WDS_W-1:0] wds_wr_slot;
  wdata_t                                         wds_rdata;
  logic                                           host_empty;
  logic                                           host_pending;
  logic                                           host_settled;
  logic                                           maint_settled;
  /* verilator lint_off UNUSEDSIGNAL */
  // Uncleared region-table entries read as profile 0, so init does not wait for the clear
  logic                                           sweep_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                           fwd_valid;
  logic                      [        PORT_W-1:0] fwd_port;
  logic                      [         TAG_W-1:0] fwd_tag;
  logic                      [    AXI_DATA_W-1:0] fwd_data;
  logic                                           wds_empty;
  logic                      [    AXI_DATA_W-1:0] merge_rdata;
  logic                                           merge_poison;
  logic                      [    SIDEBAND_W-1:0] raw_sb;
  logic                                           merge_ready_valid;
  logic                      [       MERGE_W-1:0] merge_ready_idx;
  logic                                           pool_wr_valid;
  logic                      [        PORT_W-1:0] pool_wr_port;
  logic                      [         TAG_W-1:0] pool_wr_tag;
  axi_resp_e                                      pool_wr_resp;
  logic                      [    AXI_DATA_W-1:0] pool_wr_data;
  logic                                           dec_pool_valid;
  logic                      [        PORT_W-1:0] dec_pool_port;
  logic                      [         TAG_W-1:0] dec_pool_tag;
  axi_resp_e                                      dec_pool_resp;
  logic                      [    AXI_DATA_W-1:0] dec_pool_data;
  logic                                           pool_busy_next;
  logic                                           pool_empty;
  logic                                           dec_wr_valid;
  req_kind_e                                      dec_wr_kind;
  logic                      [       MERGE_W-1:0] dec_wr_idx;
  logic                      [    AXI_DATA_W-1:0] dec_wr_data;
  logic                                           dec_wr_ue;
  logic                                           dec_wr_ce;
  logic                                           dec_wr_final;
  logic                                           rd_empty;
  logic                                           idle_q;
  logic                      [ HOST_QUEUED_W-1:0] host_queued_d;
  logic                      [ HOST_QUEUED_W-1:0] host_queued_q;
  logic                                           sched_host_empty_q;

  // Codec
  logic                                           enc_valid_in;
  codec_mode_e                                    enc_mode;
  profile_id_t                                    enc_profile;
  logic                      [WORDS_PER_LINE-1:0] enc_poison;
  logic                      [    AXI_DATA_W-1:0] enc_data_in;
  logic                      [    SIDEBAND_W-1:0] enc_sideband_in;
  col_info_t                                      enc_user_in;
  logic                                           enc_valid_out;
  logic                      [    AXI_DATA_W-1:0] enc_data_out;
  logic                      [    SIDEBAND_W-1:0] enc_sideband_out;
  cb_slot_data_t                                  enc_slot_out;
  col_info_t                                      enc_user_out;
  logic                                           dec_valid_in;
  codec_mode_e                                    dec_mode;
  profile_id_t                                    dec_profile;
  logic                      [    AXI_DATA_W-1:0] dec_data_in;
  logic                      [    SIDEBAND_W-1:0] dec_sideband_in;
  cb_slot_data_t                                  dec_slot_in;
  col_info_t                                      dec_user_in;
  logic                                           dec_valid_out;
  logic                      [    AXI_DATA_W-1:0] dec_data_out;
  logic                      [    SIDEBAND_W-1:0] dec_sideband_out;
  dec_status_t               [WORDS_PER_LINE-1:0] dec_status_out;
  col_info_t                                      dec_user_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_started_q <= 1'b0;
      idle_q         <= 1'b0;
    end else begin
      if (init_start_i) init_started_q <= 1'b1;
      idle_q <= sched_empty && !sched_inflight && host_empty && pool_empty && wds_empty && rd_empty &&
          cb_idle && slot_idle;
    end
  end

  // Count host requests in the scheduler until their credits return
  assign host_queued_d = host_queued_q + HOST_QUEUED_W'(sched_host_valid && sched_host_ready) -
      HOST_QUEUED_W'(host_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_queued_q      <= '0;
      sched_host_empty_q <= 1'b1;
    end else begin
      host_queued_q      <= host_queued_d;
      sched_host_empty_q <= (host_queued_d == '0);
    end
  end

  assign sched_host_empty_o = sched_host_empty_q;

  // Host intake
  lk_pc_host_in u_host_in (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .host_req_valid_i  (host_req_valid_i),
      .host_req_i        (host_req_i),
      .host_wdata_valid_i(host_wdata_valid_i),
      .region_wr_valid_i (region_wr_valid_i),
      .region_wr_idx_i   (region_wr_idx_i),
      .region_wr_i       (region_wr_i),
      .maint_region_re_i (maint_region_re),
      .maint_region_idx_i(maint_region_idx),
      .maint_region_o    (maint_region),
      .migr_i            (migr_i),
      .migr_enq_i        (migr_enq),
      .migr_hold_o       (migr_hold),
      .migr_settled_o    (migr_settled_o),
      .table_settled_o   (host_settled),
      .slot_class_i      (profile_class),
      .carve_row_i       (carve_row),
      .slot_alloc_o      (slot_alloc),
      .slot_i            (slot),
      .slot_ok_i         (slot_ok),
      .wds_wr_valid_o    (wds_wr_valid),
      .wds_wr_slot_o     (wds_wr_slot),
      .lookup_valid_o    (host_lookup_valid),
      .lookup_addr_o     (host_lookup_addr),
      .lookup_class_o    (host_lookup_class),
      .lookup_fire_i     (host_lookup_fire),
      .lookup_line_i     (fire_line),
      .sched_valid_o     (sched_host_valid),
      .sched_req_o       (sched_host_req),
      .sched_ready_i     (sched_host_ready),
      .host_free_i       (host_free),
      .host_credit_o     (host_credit_o),
      .sweep_done_o      (sweep_done),
      .empty_o           (host_empty),
      .pending_o         (host_pending)
  );

  // Write-data store and forwards
  lk_pc_wds u_wds (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (slot_alloc),
      .alloc_slot_o    (slot),
      .alloc_ok_o      (slot_ok),
      .wr_valid_i      (wds_wr_valid),
      .wr_slot_i       (wds_wr_slot),
      .wr_data_i       (host_wdata_i),
      .col_cmd_i       (col_cmd),
      .col_info_i      (col_info),
      .rdata_o         (wds_rdata),
      .pool_busy_next_i(pool_busy_next),
      .fwd_valid_o     (fwd_valid),
      .fwd_port_o      (fwd_port),
      .fwd_tag_o       (fwd_tag),
      .fwd_data_o      (fwd_data),
      .wr_credit_o     (wr_credit_o),
      .empty_o         (wds_empty)
  );

  // Hold a migration line while a host request of that line waits for its check column under the
  // old profile, so that the request enters the queue ahead of the migration entry
  assign migr_held = migr_hold && (sched_maint_req.kind == REQ_MIGRATE);
  assign migr_enq = sched_maint_valid && sched_maint_ready && !migr_held &&
      (sched_maint_req.kind == REQ_MIGRATE);

  // Report each migration line as its write issues
  assign migr_done_o = (col_cmd.cmd inside {COL_WR, COL_WRA}) && (col_info.kind == REQ_MIGRATE);
  assign migr_done_tag_o = col_info.tag;
  assign migr_done_poison_o = col_info.poison;

  // Merge buffer and maintenance intake
  lk_pc_merge u_merge (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_class_i     (profile_class),
      .carve_row_i      (carve_row),
      .region_re_o      (maint_region_re),
      .region_idx_o     (maint_region_idx),
      .region_i         (maint_region),
      .region_wr_valid_i(region_wr_valid_i),
      .table_settled_o  (maint_settled),
      .lookup_valid_o   (maint_lookup_valid),
      .lookup_addr_o    (maint_lookup_addr),
      .lookup_class_o   (maint_lookup_class),
      .lookup_nofill_o  (maint_lookup_nofill),
      .lookup_fire_i    (maint_lookup_fire),
      .lookup_line_i    (fire_line),
      .write_ok_i       (cb_write_ok),
      .new_slot_i       (migr_i.new_slot),
      .maint_req_valid_i(maint_req_valid_i),
      .maint_req_i      (maint_req_i),
      .maint_wdata_i    (maint_wdata_i),
      .maint_req_ready_o(maint_req_ready_o),
      .sched_valid_o    (sched_maint_valid),
      .sched_req_o      (sched_maint_req),
      .sched_ready_i    (sched_maint_ready && !migr_held),
      .dec_wr_valid_i   (dec_wr_valid),
      .dec_wr_kind_i    (dec_wr_kind),
      .dec_wr_idx_i     (dec_wr_idx),
      .dec_wr_data_i    (dec_wr_data),
      .dec_wr_ue_i      (dec_wr_ue),
      .dec_wr_ce_i      (dec_wr_ce),
      .dec_wr_final_i   (dec_wr_final),
      .col_cmd_i        (col_cmd),
      .col_info_i       (col_info),
      .rdata_o          (merge_rdata),
      .poison_o         (merge_poison),
      .raw_sb_o         (raw_sb),
      .migr_ccol_o      (migr_ccol),
      .buf_ready_busy_i (wds_wr_valid),
      .buf_ready_valid_o(merge_ready_valid),
      .buf_ready_idx_o  (merge_ready_idx)
  );

  // Report written data. A maintenance line is taken only in a cycle without host data.
  assign buf_ready_valid = wds_wr_valid || merge_ready_valid;
  assign buf_ready_idx   = wds_wr_valid ? MERGE_W'(wds_wr_slot) : merge_ready_idx;

  // Scheduler and bank timing
  lk_sched u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (sched_cfg_i),
      .timing_i          (timing),
      .host_valid_i      (sched_host_valid),
      .host_req_i        (sched_host_req),
      .host_ready_o      (sched_host_ready),
      .cb_valid_i        (cb_req_valid),
      .cb_req_i          (cb_req),
      .cb_ready_o        (sched_cb_ready),
      .cb_wb_wait_i      (cb_wb_wait),
      .maint_valid_i     (sched_maint_valid && !migr_held),
      .maint_req_i       (sched_maint_req),
      .maint_ready_o     (sched_maint_ready),
      .ccol_read_ok_i    (cb_read_ok),
      .ccol_write_ok_i   (cb_write_ok),
      .ccol_unpin_valid_o(ccol_unpin_valid),
      .ccol_unpin_line_o (ccol_unpin_line),
      .buf_ready_valid_i (buf_ready_valid),
      .buf_ready_idx_i   (buf_ready_idx),
      .rd_done_valid_i   (rd_done_valid),
      .rd_done_i         (rd_done),
      .pool_free_i       (pool_free),
      .tim_i             (tim),
      .tim_early_i       (tim_early),
      .aux_valid_i       (aux_valid),
      .aux_i             (aux),
      .aux_ready_o       (aux_ready),
      .block_bank_i      (block_bank),
      .hold_i            (hold),
      .row_cmd_o         (row_cmd),
      .col_cmd_o         (col_cmd),
      .col_info_o        (col_info),
      .host_free_o       (host_free),
      .bank_pending_o    (bank_pending),
      .empty_o           (sched_empty),
      .inflight_o        (sched_inflight)
  );

  lk_timing u_timing (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .timing_i (timing),
      .row_cmd_i(row_cmd),
      .col_cmd_i(col_cmd),
      .status_o (tim),
      .early_o  (tim_early)
  );

  // Auxiliary row commands from refresh, power and the timing apply
  assign request = host_pending || maint_req_valid_i || cb_req_valid;
  assign pwr_queue_empty = sched_empty && !sched_inflight && host_empty && wds_empty && rd_empty &&
      cb_idle && slot_idle;

  lk_pc_row u_row (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .refresh_cfg_i     (refresh_cfg_i),
      .power_cfg_i       (power_cfg_i),
      .timing_shadow_i   (timing_shadow_i),
      .timing_apply_req_i(timing_apply_req_i),
      .timing_apply_ack_o(timing_apply_ack_o),
      .timing_o          (timing),
      .temp_i            (temp_i),
      .init_started_i    (init_started_q),
      .init_done_i       (phy_init_done),
      .tim_i             (tim),
      .issued_i          (row_cmd),
      .bank_pending_i    (bank_pending),
      .reads_idle_i      (!sched_inflight && rd_empty && slot_idle),
      .queue_empty_i     (pwr_queue_empty),
      .request_i         (request),
      .ccol_clean_i      (ccol_clean),
      .phy_hold_i        (phy_hold),
      .pull_in_i         (phy_pull_in),
      .credit_ok_o       (ref_credit_ok),
      .quiesce_req_o     (quiesce_req),
      .quiesce_ack_i     (quiesce_ack),
      .aux_valid_o       (aux_valid),
      .aux_o             (aux),
      .aux_ready_i       (aux_ready),
      .block_bank_o      (block_bank),
      .hold_o            (hold),
      .power_state_o     (pwr_state)
  );

  // Drop read returns that arrive before the init sequence ends. They belong to reads issued before
  // a reset, whose owners the reset cleared.
  assign phy_rvalid = phy_rvalid_i && phy_init_done;

  // PHY slots, init and PHY update
  lk_phy_if u_phy_if (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .timing_i       (timing),
      .init_start_i   (init_start_i),
      .init_done_o    (phy_init_done),
      .row_cmd_i      (row_cmd),
      .col_cmd_i      (col_cmd),
      .wdata_i        (enc_data_out),
      .wsb_i          (enc_sideband_out),
      .phy_row_o      (phy_row_o),
      .phy_col_o      (phy_col_o),
      .phy_wdata_o    (phy_wdata_o),
      .phy_wsb_o      (phy_wsb_o),
      .phy_rvalid_i   (phy_rvalid),
      .phy_rdata_i    (phy_rdata_i),
      .phy_rsb_i      (phy_rsb_i),
      .phy_init_req_o (phy_init_req_o),
      .phy_init_done_i(phy_init_done_i),
      .phy_upd_req_i  (phy_upd_req_i),
      .phy_upd_ack_o  (phy_upd_ack_o),
      .rd_valid_o     (rd_valid),
      .rd_data_o      (rd_data),
      .rd_sb_o        (rd_sb),
      .quiesce_req_i  (quiesce_req),
      .quiesce_ack_o  (quiesce_ack),
      .refresh_ready_i(ref_credit_ok),
      .pull_in_o      (phy_pull_in),
      .hold_o         (phy_hold)
  );

  // Merge write columns a cycle after issue and encode them into the PHY slot
  lk_pc_col u_col (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .col_cmd_i     (col_cmd),
      .col_info_i    (col_info_write),
      .wds_rdata_i   (wds_rdata),
      .merge_rdata_i (merge_rdata),
      .merge_poison_i(merge_poison),
      .raw_sb_i      (raw_sb),
      .wb_data_i     (wb_read_data),
      .enc_valid_o   (enc_valid_in),
      .enc_mode_o    (enc_mode),
      .enc_profile_o (enc_profile),
      .enc_poison_o  (enc_poison),
      .enc_data_o    (enc_data_in),
      .enc_sideband_o(enc_sideband_in),
      .enc_user_o    (enc_user_in)
  );

  // Decode and route read columns
  lk_pc_rd u_rd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .profile_mask_i   (ecc_cfg_i.masks),
      .col_cmd_i        (col_cmd),
      .col_info_i       (col_info),
      .phy_rvalid_i     (phy_rvalid),
      .rd_valid_i       (rd_valid),
      .rd_data_i        (rd_data),
      .rd_sb_i          (rd_sb),
      .dec_valid_o      (dec_valid_in),
      .dec_mode_o       (dec_mode),
      .dec_profile_o    (dec_profile),
      .dec_data_o       (dec_data_in),
      .dec_sideband_o   (dec_sideband_in),
      .dec_slot_o       (dec_slot_in),
      .dec_user_o       (dec_user_in),
      .slot_held_i      (access_held),
      .slot_rdata_i     (access_rdata),
      .slot_poison_i    (access_poison_out),
      .dec_valid_i      (dec_valid_out),
      .dec_data_i       (dec_data_out),
      .dec_sideband_i   (dec_sideband_out),
      .dec_status_i     (dec_status_out),
      .dec_user_i       (dec_user_out),
      .rd_done_valid_o  (rd_done_valid),
      .rd_done_o        (rd_done),
      .pool_wr_valid_o  (dec_pool_valid),
      .pool_wr_port_o   (dec_pool_port),
      .pool_wr_tag_o    (dec_pool_tag),
      .pool_wr_resp_o   (dec_pool_resp),
      .pool_wr_data_o   (dec_pool_data),
      .pool_busy_next_o (pool_busy_next),
      .merge_wr_valid_o (dec_wr_valid),
      .merge_wr_kind_o  (dec_wr_kind),
      .merge_wr_idx_o   (dec_wr_idx),
      .merge_wr_data_o  (dec_wr_data),
      .merge_wr_ue_o    (dec_wr_ue),
      .merge_wr_ce_o    (dec_wr_ce),
      .merge_wr_final_o (dec_wr_final),
      .fill_valid_o     (fill_valid),
      .fill_line_o      (fill_line),
      .fill_retry_o     (fill_retry),
      .fill_ue_o        (fill_ue),
      .fill_data_o      (fill_data),
      .maint_rsp_valid_o(maint_rsp_valid_o),
      .maint_rsp_o      (maint_rsp_o),
      .ecc_event_valid_o(ecc_event_valid_o),
      .ecc_event_o      (ecc_event_o),
      .empty_o          (rd_empty)
  );

  // Check-column lookup, cache, slot accesses and idle writeback
  lk_pc_check u_check (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .profile_mask_i     (ecc_cfg_i.masks),
      .map_cfg_i          (map_cfg_i),
      .ccol_idle_i        (power_cfg_i.ccol_idle),
      .rl_i               (timing.rl),
      .init_done_i        (phy_init_done),
      .pc_idle_i          (idle_q),
      .request_i          (host_req_valid_i || maint_req_valid_i),
      .slot_class_o       (profile_class),
      .carve_row_o        (carve_row),
      .host_valid_i       (host_lookup_valid),
      .host_addr_i        (host_lookup_addr),
      .host_class_i       (host_lookup_class),
      .host_fire_o        (host_lookup_fire),
      .maint_valid_i      (maint_lookup_valid),
      .maint_addr_i       (maint_lookup_addr),
      .maint_class_i      (maint_lookup_class),
      .maint_nofill_i     (maint_lookup_nofill),
      .maint_fire_o       (maint_lookup_fire),
      .fire_line_o        (fire_line),
      .cb_req_valid_o     (cb_req_valid),
      .cb_req_o           (cb_req),
      .cb_req_ready_i     (sched_cb_ready),
      .wb_wait_o          (cb_wb_wait),
      .read_ok_o          (cb_read_ok),
      .write_ok_o         (cb_write_ok),
      .inval_valid_i      (ccol_inval_valid_i),
      .table_settled_i    (host_settled && maint_settled),
      .inval_slot_i       (ccol_inval_slot_i),
      .inval_class_i      (ccol_inval_class_i),
      .inval_ready_o      (ccol_inval_ready_o),
      .col_cmd_i          (col_cmd),
      .col_info_i         (col_info),
      .migr_ccol_i        (migr_ccol),
      .col_info_write_o   (col_info_write),
      .sched_unpin_valid_i(ccol_unpin_valid),
      .sched_unpin_line_i (ccol_unpin_line),
      .enc_valid_i        (enc_valid_out),
      .enc_slot_i         (enc_slot_out),
      .enc_user_i         (enc_user_out),
      .fill_valid_i       (fill_valid),
      .fill_line_i        (fill_line),
      .fill_retry_i       (fill_retry),
      .fill_ue_i          (fill_ue),
      .fill_data_i        (fill_data),
      .access_held_o      (access_held),
      .access_rdata_o     (access_rdata),
      .access_poison_o    (access_poison_out),
      .wb_read_data_o     (wb_read_data),
      .cache_idle_o       (cb_idle),
      .slot_idle_o        (slot_idle),
      .clean_o            (ccol_clean)
  );

  lk_ols_codec #(
      .USER_W($bits(col_info_t))
  ) u_codec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .profile_mask_i(ecc_cfg_i.masks),
      .enc_valid_i   (enc_valid_in),
      .enc_mode_i    (enc_mode),
      .enc_profile_i (enc_profile),
      .enc_poison_i  (enc_poison),
      .enc_data_i    (enc_data_in),
      .enc_sideband_i(enc_sideband_in),
      .enc_user_i    (enc_user_in),
      .enc_valid_o   (enc_valid_out),
      .enc_data_o    (enc_data_out),
      .enc_sideband_o(enc_sideband_out),
      .enc_slot_o    (enc_slot_out),
      .enc_user_o    (enc_user_out),
      .dec_valid_i   (dec_valid_in),
      .dec_mode_i    (dec_mode),
      .dec_profile_i (dec_profile),
      .dec_data_i    (dec_data_in),
      .dec_sideband_i(dec_sideband_in),
      .dec_slot_i    (dec_slot_in),
      .dec_user_i    (dec_user_in),
      .dec_valid_o   (dec_valid_out),
      .dec_data_o    (dec_data_out),
      .dec_sideband_o(dec_sideband_out),
      .dec_status_o  (dec_status_out),
      .dec_user_o    (dec_user_out)
  );

  // Write the pool from decoded host reads, or from forwards in cycles the decoder leaves free
  assign pool_wr_valid = dec_pool_valid || fwd_valid;
  assign pool_wr_port  = dec_pool_valid ? dec_pool_port : fwd_port;
  assign pool_wr_tag   = dec_pool_valid ? dec_pool_tag : fwd_tag;
  assign pool_wr_resp  = dec_pool_valid ? dec_pool_resp : RESP_OKAY;
  assign pool_wr_data  = dec_pool_valid ? dec_pool_data : fwd_data;

  lk_pc_pool u_pool (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (pool_wr_valid),
      .wr_port_i  (pool_wr_port),
      .wr_tag_i   (pool_wr_tag),
      .wr_resp_i  (pool_wr_resp),
      .wr_data_i  (pool_wr_data),
      .pop_i      (rsp_pop_i),
      .pop_port_i (rsp_pop_port_i),
      .avail_o    (rsp_avail_o),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o      (rsp_o),
      .free_o     (pool_free),
      .empty_o    (pool_empty)
  );

  assign init_done_o   = phy_init_done;
  assign idle_o        = idle_q;
  assign power_state_o = pwr_state;

  `LK_ASSERT(HostCreditQueued, HOST_QUEUED_W'(host_free) <= host_queued_q)
  `LK_ASSERT(HostQueuedBounded, host_queued_q <= HOST_QUEUED_W'(SCHED_DEPTH))
  `LK_ASSERT(PoolWriteSingle, !(dec_pool_valid && fwd_valid))
  // The scheduler registers hold_i, so a hold stops the commands of the cycle after next
  `LK_ASSERT(NothingWhileHeld, $past(hold, 2) |-> row_cmd.cmd == ROW_NOP && col_cmd.cmd == COL_NOP)
  `LK_ASSERT(BlockedBankNoColumn, col_cmd.cmd != COL_NOP |-> !(|($past(block_bank)
                                  & (NUM_BANKS'(1) << col_cmd.bank))))
  `LK_ASSERT(BlockedBankNoActivate, row_cmd.cmd == ROW_ACT |-> !(|($past(block_bank)
                                    & (NUM_BANKS'(1) << row_cmd.bank))))
  `LK_ASSERT(WriteDataAligned, (phy_col_o.cmd inside {COL_WR, COL_WRA}) == enc_valid_out)
  `LK_ASSERT(
      WriteDataOwner,
      enc_valid_out |-> phy_col_o.bank == {enc_user_out.addr.sid, enc_user_out.addr.bg, enc_user_out.addr.ba} && phy_col_o.col == enc_user_out.addr.col)
endmodule
