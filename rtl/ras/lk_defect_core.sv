// Defect unit datapath
module lk_defect_core
  import lk_pkg::*;
  import lk_ras_pkg::*;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8,
    parameter int unsigned FOLD_LIMIT = FOLD_DEPTH
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic            [                  2:0]                 e_i,
    input  logic            [           REGION_W:0]                 carve_k_i,
    input  logic                                                    mask_we_i,
    input  profile_id_t                                             mask_profile_i,
    input  logic            [                  1:0]                 mask_word_i,
    input  logic            [                 31:0]                 mask_wdata_i,
    input  logic                                                    assign_i,
    input  logic            [             PC_W-1:0]                 assign_pc_i,
    input  region_t                                                 assign_region_i,
    input  profile_id_t                                             assign_profile_i,
    input  logic            [        SLOT_ID_W-1:0]                 assign_slot_i,
    input  logic                                                    list_clear_i,
    input  logic                                                    list_push_i,
    input  erasure_rec_t                                            push_rec_i,
    input  list_count_t                                             list_limit_i,
    input  logic                                                    select_i,
    input  logic            [             PC_W-1:0]                 select_pc_i,
    input  region_t                                                 select_region_i,
    input  logic                                                    select_current_i,
    input  logic                                                    march_start_i,
    input  march_cfg_t                                              march_cfg_i,
    input  logic            [             PC_W-1:0]                 march_pc_i,
    input  region_t                                                 march_region_i,
    input  logic                                                    boot_start_i,
    input  boot_steps_t                                             boot_steps_i,
    input  logic            [          MAX_PCS-1:0]                 boot_pc_mask_i,
    input  region_t                                                 boot_first_i,
    input  region_t                                                 boot_last_i,
    input  logic                                                    pools_enable_i,
    input  pool_cfg_t       [        NUM_POOLS-1:0]                 pool_cfg_i,
    input  logic            [        NUM_POOLS-1:0]                 pool_clear_i,
    input  logic                                                    reg_write_i,
    input  logic                                                    xfer_i,
    input  logic                                                    xfer_load_i,
    input  logic            [             PC_W-1:0]                 xfer_pc_i,
    input  region_t                                                 xfer_region_i,
    input  logic                                                    order_i,
    input  logic            [             PC_W-1:0]                 order_pc_i,
    input  region_t                                                 order_region_i,
    input  profile_id_t                                             order_profile_i,
    input  logic                                                    persist_valid_i,
    output logic                                                    persist_ready_o,
    input  logic            [             PC_W-1:0]                 persist_pc_i,
    input  region_t                                                 persist_region_i,
    input  erasure_rec_t                                            persist_record_i,
    output logic                                                    migrate_valid_o,
    input  logic                                                    migrate_ready_i,
    output logic            [             PC_W-1:0]                 migrate_pc_o,
    output region_t                                                 migrate_region_o,
    output region_entry_t                                           migrate_old_o,
    output region_entry_t                                           migrate_new_o,
    input  logic                                                    migrate_switch_valid_i,
    input  logic            [             PC_W-1:0]                 migrate_switch_pc_i,
    input  region_t                                                 migrate_switch_region_i,
    input  logic                                                    migrate_release_valid_i,
    input  logic            [             PC_W-1:0]                 migrate_release_pc_i,
    input  region_t                                                 migrate_release_region_i,
    output logic            [     NUM_PROFILES-1:0][  NUM_ROWS-1:0] profile_mask_o,
    output logic            [     NUM_PROFILES-1:0]                 profile_busy_o,
    output logic            [     NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_o,
    output slot_class_t     [     NUM_PROFILES-1:0]                 profile_class_o,
    output logic                                                    assign_busy_o,
    output logic                                                    select_busy_o,
    output logic                                                    march_busy_o,
    output logic                                                    fill_busy_o,
    output logic                                                    xfer_busy_o,
    output logic                                                    load_error_o,
    output logic                                                    holder_valid_o,
    output logic            [             PC_W-1:0]                 holder_pc_o,
    output region_t                                                 holder_region_o,
    output logic                                                    intake_busy_o,
    output logic                                                    intake_merged_o,
    output logic                                                    intake_failed_o,
    output logic                                                    intake_ordered_o,
    output logic                                                    record_taken_o,
    output logic                                                    record_failed_o,
    output logic                                                    migrate_busy_o,
    output logic                                                    migrate_switched_o,
    output logic                                                    migrate_no_slot_o,
    output logic                                                    migrate_same_o,
    output logic                                                    migrate_from_record_o,
    output logic            [             PC_W-1:0]                 order_pc_o,
    output region_t                                                 order_region_o,
    output profile_id_t                                             order_old_o,
    output profile_id_t                                             order_new_o,
    output logic            [        SLOT_ID_W-1:0]                 order_slot_o,
    output list_count_t                                             list_count_o,
    output logic                                                    list_overflow_o,
    output logic            [             PC_W-1:0]                 select_pc_o,
    output region_t                                                 select_region_o,
    output logic                                                    select_current_o,
    output select_outcome_e                                         select_outcome_o,
    output profile_id_t                                             select_profile_o,
    output logic                                                    select_install_o,
    output logic                                                    select_no_slot_o,
    output fold_count_t                                             select_folded_o,
    output logic            [    CYCLE_COUNT_W-1:0]                 select_cycles_o,
    output profile_mask_t                                           select_mask_o,
    output logic            [NUM_SELECT_EVENTS-1:0]                 select_events_o,
    output logic                                                    march_done_o,
    output logic                                                    march_overflow_o,
    output fail_count_t                                             march_fail_words_o,
    output march_cycles_t                                           march_cycles_o,
    output logic                                                    boot_busy_o,
    output logic                                                    boot_done_o,
    output boot_step_e                                              boot_step_o,
    output logic            [             PC_W-1:0]                 boot_pc_o,
    output region_t                                                 boot_region_o,
    output logic            [                 15:0]                 boot_count_o,
    output logic            [                 31:0]                 boot_cycles_o,
    output pool_size_t      [        NUM_POOLS-1:0]                 pool_available_o,
    output pool_size_t      [        NUM_POOLS-1:0]                 pool_queued_o,
    output logic            [        NUM_POOLS-1:0]                 pool_miss_o,
    output logic            [        NUM_POOLS-1:0]                 pool_lost_o,
    output logic                                                    maint_req_valid_o,
    output logic            [             PC_W-1:0]                 maint_req_pc_o,
    output sched_req_t                                              maint_req_o,
    output maint_wdata_t                                            maint_wdata_o,
    input  logic                                                    maint_req_ready_i,
    input  logic            [          NUM_PCS-1:0]                 maint_rsp_valid_i,
    input  maint_rsp_t      [          NUM_PCS-1:0]                 maint_rsp_i,
    output logic            [          NUM_PCS-1:0]                 ccol_inval_valid_o,
    output logic            [        SLOT_ID_W-1:0]                 ccol_inval_slot_o,
    output slot_class_t                                             ccol_inval_class_o,
    input  logic            [          NUM_PCS-1:0]                 ccol_inval_ready_i,
    output logic                                                    inval_busy_o,
    output logic                                                    region_wr_valid_o,
    output logic            [             PC_W-1:0]                 region_wr_pc_o,
    output region_t                                                 region_wr_idx_o,
    output region_entry_t                                           region_wr_o,
    output logic                                                    slot_exhausted_o,
    output logic                                                    select_event_o
);
  `include "lk_assert.svh"

  // Profiles and selection
  slot_class_t                   select_class;
  logic                          select_pending;
  profile_id_t                   current_profile;
  logic          [SLOT_ID_W-1:0] current_slot;
  logic                          select_start;
  logic          [     PC_W-1:0] select_pc;
  region_t                       select_region;
  logic                          engine_list_re;
  list_idx_t                     engine_list_raddr;
  logic                          engine_probe_done;
  logic                          engine_probe_pass;
  logic                          engine_busy;
  logic                          engine_done;
  logic                          engine_online;
  profile_id_t                   engine_profile;

  // Pools
  logic          [NUM_POOLS-1:0] assign_take;
  logic          [NUM_POOLS-1:0] pool_take;
  logic          [NUM_POOLS-1:0] pool_ok;
  quarter_t      [NUM_POOLS-1:0] pool_slot;
  logic          [NUM_POOLS-1:0] pool_give;
  quarter_t                      pool_give_slot;
  logic                          slot_exhausted_q;

  // List store read data
  erasure_rec_t                  list_rdata;

  // Boot flow and zero fill
  logic                          boot_busy;
  logic          [     PC_W-1:0] boot_pc;
  region_t                       boot_region;
  logic                          boot_march_start;
  logic                          boot_select_start;
  logic                          boot_lookup;
  logic                          fill_start;
  slot_class_t                   fill_class;
  logic          [SLOT_ID_W-1:0] fill_slot;
  logic                          fill_busy;
  logic                          fill_inval_valid;
  logic                          fill_inval_ready;
  logic          [     PC_W-1:0] fill_inval_pc;
  logic          [SLOT_ID_W-1:0] fill_inval_slot;
  slot_class_t                   fill_inval_class;

  // List store, transfers and the list holder
  logic                          list_re;
  list_idx_t                     list_raddr;
  logic                          holder_valid;
  logic          [     PC_W-1:0] holder_pc;
  region_t                       holder_region;
  logic                          xfer_busy;
  logic                          xfer_done;
  logic                          boot_store;
  logic                          boot_load;

  // Online intake and migration
  logic                          online_idle;
  logic                          online_lookup;
  logic          [     PC_W-1:0] online_pc;
  region_t                       online_region;
  logic                          online_load;
  logic                          online_store;
  logic                          online_list_re;
  list_idx_t                     online_list_raddr;
  logic                          online_push;
  erasure_rec_t                  online_push_rec;
  logic                          online_rec_we;
  list_idx_t                     online_rec_waddr;
  erasure_rec_t                  online_rec_wdata;
  logic                          online_probe;
  erasure_rec_t                  online_probe_rec;
  profile_id_t                   online_profile;
  logic                          online_select;
  logic          [NUM_POOLS-1:0] online_take;
  logic                          online_set;
  region_entry_t                 online_set_entry;
  logic                          online_move;
  profile_id_t                   online_move_from;
  profile_id_t                   online_move_to;
  logic          [SLOT_ID_W-1:0] online_move_slot;
  logic                          online_hold;
  profile_id_t                   online_hold_profile;

  // Installable profiles, selection launch and the selection engine
  lk_defect_profiles #(
      .FOLD_LIMIT(FOLD_LIMIT)
  ) u_profiles (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .e_i              (e_i),
      .mask_we_i        (mask_we_i),
      .mask_profile_i   (mask_profile_i),
      .mask_word_i      (mask_word_i),
      .mask_wdata_i     (mask_wdata_i),
      .refcount_i       (refcount_o),
      .hold_i           (online_hold),
      .hold_profile_i   (online_hold_profile),
      .select_i         (select_i),
      .select_pc_i      (select_pc_i),
      .select_region_i  (select_region_i),
      .select_current_i (select_current_i),
      .boot_select_i    (boot_select_start),
      .boot_pc_i        (boot_pc),
      .boot_region_i    (boot_region),
      .online_select_i  (online_select),
      .online_pc_i      (online_pc),
      .online_region_i  (online_region),
      .probe_i          (online_probe),
      .probe_rec_i      (online_probe_rec),
      .probe_profile_i  (online_profile),
      .current_profile_i(current_profile),
      .assign_take_i    (assign_take),
      .pool_ok_i        (pool_ok),
      .select_pending_i (select_pending),
      .assign_busy_i    (assign_busy_o),
      .list_count_i     (list_count_o),
      .list_overflow_i  (list_overflow_o),
      .list_re_o        (engine_list_re),
      .list_raddr_o     (engine_list_raddr),
      .list_rdata_i     (list_rdata),
      .profile_mask_o   (profile_mask_o),
      .profile_busy_o   (profile_busy_o),
      .profile_class_o  (profile_class_o),
      .start_o          (select_start),
      .start_pc_o       (select_pc),
      .start_region_o   (select_region),
      .engine_busy_o    (engine_busy),
      .done_o           (engine_done),
      .online_o         (engine_online),
      .profile_o        (engine_profile),
      .class_o          (select_class),
      .probe_done_o     (engine_probe_done),
      .probe_pass_o     (engine_probe_pass),
      .select_busy_o    (select_busy_o),
      .select_pc_o      (select_pc_o),
      .select_region_o  (select_region_o),
      .select_current_o (select_current_o),
      .select_outcome_o (select_outcome_o),
      .select_profile_o (select_profile_o),
      .select_install_o (select_install_o),
      .select_no_slot_o (select_no_slot_o),
      .select_folded_o  (select_folded_o),
      .select_cycles_o  (select_cycles_o),
      .select_mask_o    (select_mask_o),
      .select_events_o  (select_events_o),
      .select_event_o   (select_event_o)
  );

  lk_defect_assign #(
      .NUM_PCS(NUM_PCS)
  ) u_assign (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .sw_valid_i(assign_i),
      .sw_pc_i(assign_pc_i),
      .sw_region_i(assign_region_i),
      .sw_profile_i(assign_profile_i),
      .sw_slot_i(assign_slot_i),
      .sel_valid_i(engine_done && !engine_online),
      .sel_pc_i(select_pc_o),
      .sel_region_i(select_region_o),
      .sel_profile_i(engine_profile),
      .sel_class_i(select_class),
      .set_valid_i(online_set),
      .set_pc_i(online_pc),
      .set_region_i(online_region),
      .set_entry_i(online_set_entry),
      .move_valid_i(online_move),
      .move_pc_i(online_pc),
      .move_from_i(online_move_from),
      .move_to_i(online_move_to),
      .move_slot_i(online_move_slot),
      .pools_enable_i(pools_enable_i),
      .profile_class_i(profile_class_o),
      .lookup_i(select_start || boot_lookup || online_lookup),
      .lookup_pc_i(select_start ? select_pc : online_lookup ? online_pc : boot_pc),
      .lookup_region_i(select_start ? select_region : online_lookup ? online_region : boot_region),
      .lookup_profile_o(current_profile),
      .lookup_slot_o(current_slot),
      .flush_valid_i(fill_inval_valid),
      .flush_ready_o(fill_inval_ready),
      .flush_pc_i(fill_inval_pc),
      .flush_slot_i(fill_inval_slot),
      .flush_class_i(fill_inval_class),
      .take_o(assign_take),
      .take_ok_i(pool_ok),
      .take_slot_i(pool_slot),
      .give_o(pool_give),
      .give_slot_o(pool_give_slot),
      .inval_valid_o(ccol_inval_valid_o),
      .inval_slot_o(ccol_inval_slot_o),
      .inval_class_o(ccol_inval_class_o),
      .inval_ready_i(ccol_inval_ready_i),
      .inval_busy_o(inval_busy_o),
      .refcount_o(refcount_o),
      .busy_o(assign_busy_o),
      .select_pending_o(select_pending),
      .region_wr_valid_o(region_wr_valid_o),
      .region_wr_pc_o(region_wr_pc_o),
      .region_wr_idx_o(region_wr_idx_o),
      .region_wr_o(region_wr_o)
  );

  assign pool_take = assign_take | online_take;

  // Slot pools of classes 1, 2 and 3; only an online migration may take the last slot
  for (genvar c = 0; c < NUM_POOLS; c++) begin : g_pool
    lk_defect_pool #(
        .CLASS_INDEX(c)
    ) u_pool (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (pool_clear_i[c]),
        .cfg_i      (pool_cfg_i[c]),
        .take_i     (pool_take[c]),
        .spare_i    (online_take[c]),
        .ok_o       (pool_ok[c]),
        .slot_o     (pool_slot[c]),
        .give_i     (pool_give[c]),
        .give_slot_i(pool_give_slot),
        .available_o(pool_available_o[c]),
        .queued_o   (pool_queued_o[c]),
        .lost_o     (pool_lost_o[c])
    );
  end

  assign pool_miss_o = pool_take & ~pool_ok;


  // List store, list transfers, march engine and zero fill
  assign list_re = engine_list_re || online_list_re;
  assign list_raddr = online_list_re ? online_list_raddr : engine_list_raddr;

  lk_defect_store #(
      .NUM_PCS(NUM_PCS)
  ) u_store (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .carve_k_i         (carve_k_i),
      .list_limit_i      (list_limit_i),
      .list_clear_i      (list_clear_i),
      .list_push_i       (list_push_i),
      .push_rec_i        (push_rec_i),
      .list_re_i         (list_re),
      .list_raddr_i      (list_raddr),
      .list_rdata_o      (list_rdata),
      .list_count_o      (list_count_o),
      .list_overflow_o   (list_overflow_o),
      .march_start_i     (march_start_i),
      .march_cfg_i       (march_cfg_i),
      .march_pc_i        (march_pc_i),
      .march_region_i    (march_region_i),
      .march_busy_o      (march_busy_o),
      .march_done_o      (march_done_o),
      .march_overflow_o  (march_overflow_o),
      .march_fail_words_o(march_fail_words_o),
      .march_cycles_o    (march_cycles_o),
      .boot_busy_i       (boot_busy),
      .boot_pc_i         (boot_pc),
      .boot_region_i     (boot_region),
      .boot_march_start_i(boot_march_start),
      .boot_store_i      (boot_store),
      .boot_load_i       (boot_load),
      .xfer_i            (xfer_i),
      .xfer_load_i       (xfer_load_i),
      .xfer_pc_i         (xfer_pc_i),
      .xfer_region_i     (xfer_region_i),
      .online_store_i    (online_store),
      .online_load_i     (online_load),
      .online_pc_i       (online_pc),
      .online_region_i   (online_region),
      .online_push_i     (online_push),
      .online_push_rec_i (online_push_rec),
      .online_rec_we_i   (online_rec_we),
      .online_rec_waddr_i(online_rec_waddr),
      .online_rec_wdata_i(online_rec_wdata),
      .xfer_busy_o       (xfer_busy),
      .xfer_done_o       (xfer_done),
      .load_error_o      (load_error_o),
      .holder_valid_o    (holder_valid),
      .holder_pc_o       (holder_pc),
      .holder_region_o   (holder_region),
      .fill_start_i      (fill_start),
      .fill_class_i      (fill_class),
      .fill_slot_i       (fill_slot),
      .fill_busy_o       (fill_busy),
      .inval_valid_o     (fill_inval_valid),
      .inval_ready_i     (fill_inval_ready),
      .inval_pc_o        (fill_inval_pc),
      .inval_slot_o      (fill_inval_slot),
      .inval_class_o     (fill_inval_class),
      .inval_busy_i      (inval_busy_o),
      .maint_req_valid_o (maint_req_valid_o),
      .maint_req_pc_o    (maint_req_pc_o),
      .maint_req_o       (maint_req_o),
      .maint_wdata_o     (maint_wdata_o),
      .maint_req_ready_i (maint_req_ready_i),
      .maint_rsp_valid_i (maint_rsp_valid_i),
      .maint_rsp_i       (maint_rsp_i)
  );

  assign xfer_busy_o = xfer_busy;
  assign fill_busy_o = fill_busy;
  assign holder_valid_o = holder_valid;
  assign holder_pc_o = holder_pc;
  assign holder_region_o = holder_region;

  // Take records only while nothing else uses the list, the engine or the table. A register write holds
  // the intake off for its cycle, because the write may start any of them in that same cycle.
  assign online_idle = !select_busy_o && !march_busy_o && !boot_busy && !fill_busy && !xfer_busy &&
      !assign_busy_o && !inval_busy_o && !reg_write_i;

  lk_defect_online u_online (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .idle_i          (online_idle),
      .pools_enable_i  (pools_enable_i),
      .profile_class_i (profile_class_o),
      .persist_valid_i (persist_valid_i),
      .persist_ready_o (persist_ready_o),
      .persist_pc_i    (persist_pc_i),
      .persist_region_i(persist_region_i),
      .persist_record_i(persist_record_i),
      .order_i         (order_i),
      .order_pc_i      (order_pc_i),
      .order_region_i  (order_region_i),
      .order_profile_i (order_profile_i),
      .migrate_valid_o (migrate_valid_o),
      .migrate_ready_i (migrate_ready_i),
      .migrate_pc_o    (migrate_pc_o),
      .migrate_region_o(migrate_region_o),
      .migrate_old_o   (migrate_old_o),
      .migrate_new_o   (migrate_new_o),
      .switch_valid_i  (migrate_switch_valid_i),
      .switch_pc_i     (migrate_switch_pc_i),
      .switch_region_i (migrate_switch_region_i),
      .release_valid_i (migrate_release_valid_i),
      .release_pc_i    (migrate_release_pc_i),
      .release_region_i(migrate_release_region_i),
      .lookup_o        (online_lookup),
      .pc_o            (online_pc),
      .region_o        (online_region),
      .lookup_profile_i(current_profile),
      .lookup_slot_i   (current_slot),
      .holder_valid_i  (holder_valid),
      .holder_pc_i     (holder_pc),
      .holder_region_i (holder_region),
      .load_o          (online_load),
      .store_o         (online_store),
      .xfer_done_i     (xfer_done),
      .list_count_i    (list_count_o),
      .list_re_o       (online_list_re),
      .list_raddr_o    (online_list_raddr),
      .list_rdata_i    (list_rdata),
      .push_o          (online_push),
      .push_rec_o      (online_push_rec),
      .rec_we_o        (online_rec_we),
      .rec_waddr_o     (online_rec_waddr),
      .rec_wdata_o     (online_rec_wdata),
      .probe_o         (online_probe),
      .probe_rec_o     (online_probe_rec),
      .profile_o       (online_profile),
      .probe_done_i    (engine_probe_done),
      .probe_pass_i    (engine_probe_pass),
      .select_o        (online_select),
      .select_done_i   (engine_done && engine_online),
      .select_profile_i(engine_profile),
      .select_class_i  (select_class),
      .take_o          (online_take),
      .take_ok_i       (pool_ok),
      .take_slot_i     (pool_slot),
      .set_o           (online_set),
      .set_entry_o     (online_set_entry),
      .move_o          (online_move),
      .move_from_o     (online_move_from),
      .move_to_o       (online_move_to),
      .move_slot_o     (online_move_slot),
      .hold_o          (online_hold),
      .hold_profile_o  (online_hold_profile),
      .intake_busy_o   (intake_busy_o),
      .intake_merged_o (intake_merged_o),
      .intake_failed_o (intake_failed_o),
      .intake_ordered_o(intake_ordered_o),
      .migrate_busy_o  (migrate_busy_o),
      .switched_o      (migrate_switched_o),
      .no_slot_o       (migrate_no_slot_o),
      .same_o          (migrate_same_o),
      .from_record_o   (migrate_from_record_o),
      .order_pc_o      (order_pc_o),
      .order_region_o  (order_region_o),
      .old_profile_o   (order_old_o),
      .new_profile_o   (order_new_o),
      .new_slot_o      (order_slot_o),
      .record_taken_o  (record_taken_o),
      .record_failed_o (record_failed_o)
  );

  lk_defect_boot #(
      .NUM_PCS(NUM_PCS)
  ) u_boot (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (boot_start_i),
      .steps_i         (boot_steps_i),
      .pc_mask_i       (boot_pc_mask_i),
      .first_i         (boot_first_i),
      .last_i          (boot_last_i),
      .march_start_o   (boot_march_start),
      .march_busy_i    (march_busy_o),
      .store_o         (boot_store),
      .load_o          (boot_load),
      .xfer_done_i     (xfer_done),
      .select_start_o  (boot_select_start),
      .select_busy_i   (select_busy_o),
      .lookup_o        (boot_lookup),
      .lookup_profile_i(current_profile),
      .lookup_slot_i   (current_slot),
      .profile_class_i (profile_class_o),
      .fill_start_o    (fill_start),
      .fill_class_o    (fill_class),
      .fill_slot_o     (fill_slot),
      .fill_busy_i     (fill_busy),
      .pc_o            (boot_pc),
      .region_o        (boot_region),
      .busy_o          (boot_busy),
      .done_o          (boot_done_o),
      .step_o          (boot_step_o),
      .count_o         (boot_count_o),
      .cycles_o        (boot_cycles_o)
  );

  assign boot_busy_o = boot_busy;
  assign boot_pc_o = boot_pc;
  assign boot_region_o = boot_region;

  // Register the pool miss flag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_exhausted_q <= 1'b0;
    end else begin
      slot_exhausted_q <= (pool_miss_o != '0);
    end
  end

  assign slot_exhausted_o = slot_exhausted_q;

  `LK_ASSERT(NoPushDuringSelection, list_push_i || online_push |-> !select_busy_o)
  `LK_ASSERT(MarchAndSelectionExclusive, !(march_busy_o && select_busy_o))
  `LK_ASSERT(AssignmentsDoNotOverlap, engine_done |-> !assign_i && !assign_busy_o)
  `LK_ASSERT(OneSelectionSource, !(select_i && boot_select_start))
  `LK_ASSERT(TransferAlone, xfer_busy |-> !engine_busy)
  `LK_ASSERT(OneListReader, !(engine_list_re && online_list_re))
  `LK_ASSERT(OneTaker, !(assign_take != '0 && online_take != '0))
  `LK_ASSERT(OnlineSelectionsOnly, engine_online && engine_done |-> !assign_busy_o)
  `LK_ASSERT(FillOnlyInBoot, fill_busy |-> boot_busy)
  `LK_ASSERT(
      WaitingSlotNotTaken,
      inval_busy_o && pool_take[ccol_inval_class_o-1] |-> SLOT_ID_W'(pool_slot[ccol_inval_class_o-1]) != ccol_inval_slot_o)
  `LK_ASSERT(NoOrderWhileInvalidating, inval_busy_o |-> !migrate_valid_o)
  `LK_ASSERT(PoolsFixedWhileEnabled, $past(pools_enable_i) |-> $stable(pool_cfg_i))
endmodule
