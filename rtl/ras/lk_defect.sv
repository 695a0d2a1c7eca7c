// Defect unit
module lk_defect
  import lk_pkg::*;
  import lk_ras_pkg::*;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8,
    parameter int unsigned FOLD_LIMIT = FOLD_DEPTH
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  reg_req_t                                       reg_req_i,
    output reg_rsp_t                                       reg_rsp_o,
    input  logic          [             2:0]               e_i,
    input  logic          [      REGION_W:0]               carve_k_i,
    output logic          [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_o,
    output logic          [NUM_PROFILES-1:0]               profile_busy_o,
    output logic                                           maint_req_valid_o,
    output logic          [        PC_W-1:0]               maint_req_pc_o,
    output sched_req_t                                     maint_req_o,
    output maint_wdata_t                                   maint_wdata_o,
    input  logic                                           maint_req_ready_i,
    input  logic          [     NUM_PCS-1:0]               maint_rsp_valid_i,
    input  maint_rsp_t    [     NUM_PCS-1:0]               maint_rsp_i,
    output logic          [     NUM_PCS-1:0]               ccol_inval_valid_o,
    output logic          [   SLOT_ID_W-1:0]               ccol_inval_slot_o,
    output slot_class_t                                    ccol_inval_class_o,
    input  logic          [     NUM_PCS-1:0]               ccol_inval_ready_i,
    output logic                                           region_wr_valid_o,
    output logic          [        PC_W-1:0]               region_wr_pc_o,
    output region_t                                        region_wr_idx_o,
    output region_entry_t                                  region_wr_o,
    input  logic                                           persist_valid_i,
    output logic                                           persist_ready_o,
    input  logic          [        PC_W-1:0]               persist_pc_i,
    input  region_t                                        persist_region_i,
    input  erasure_rec_t                                   persist_record_i,
    output logic                                           migrate_valid_o,
    input  logic                                           migrate_ready_i,
    output logic          [        PC_W-1:0]               migrate_pc_o,
    output region_t                                        migrate_region_o,
    output region_entry_t                                  migrate_old_o,
    output region_entry_t                                  migrate_new_o,
    input  logic                                           migrate_switch_valid_i,
    input  logic          [        PC_W-1:0]               migrate_switch_pc_i,
    input  region_t                                        migrate_switch_region_i,
    input  logic                                           migrate_release_valid_i,
    input  logic          [        PC_W-1:0]               migrate_release_pc_i,
    input  region_t                                        migrate_release_region_i,
    output logic                                           slot_exhausted_o,
    output logic                                           select_event_o,
    output logic                                           map_closed_o
);
  `include "lk_assert.svh"

  // Commands and settings from the registers
  logic                                                    mask_we;
  profile_id_t                                             mask_profile;
  logic            [                  1:0]                 mask_word;
  logic            [                 31:0]                 mask_wdata;
  logic                                                    assign_write;
  logic            [             PC_W-1:0]                 assign_pc;
  region_t                                                 assign_region;
  profile_id_t                                             assign_profile;
  logic            [        SLOT_ID_W-1:0]                 assign_slot;
  logic                                                    list_clear;
  logic                                                    list_push;
  erasure_rec_t                                            push_rec;
  list_count_t                                             list_limit;
  logic                                                    select;
  logic            [             PC_W-1:0]                 select_pc;
  region_t                                                 select_region;
  logic                                                    select_current;
  logic                                                    march_start;
  march_cfg_t                                              march_cfg;
  logic            [             PC_W-1:0]                 march_pc;
  region_t                                                 march_region;
  logic                                                    boot_start;
  boot_steps_t                                             boot_steps;
  logic            [          MAX_PCS-1:0]                 boot_pc_mask;
  region_t                                                 boot_first;
  region_t                                                 boot_last;
  logic                                                    pools_enable;
  pool_cfg_t       [        NUM_POOLS-1:0]                 pool_cfg;
  logic            [        NUM_POOLS-1:0]                 pool_clear;
  logic                                                    reg_write;
  logic                                                    xfer;
  logic                                                    xfer_load;
  logic            [             PC_W-1:0]                 xfer_pc;
  region_t                                                 xfer_region;
  logic                                                    order;
  logic            [             PC_W-1:0]                 order_pc;
  region_t                                                 order_region;
  profile_id_t                                             order_profile;

  // State of the datapath
  logic            [     NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount;
  slot_class_t     [     NUM_PROFILES-1:0]                 profile_class;
  logic                                                    assign_busy;
  logic                                                    select_busy;
  logic                                                    march_busy;
  logic                                                    fill_busy;
  logic                                                    xfer_busy;
  logic                                                    load_error;
  logic                                                    holder_valid;
  logic            [             PC_W-1:0]                 holder_pc;
  region_t                                                 holder_region;
  logic                                                    intake_busy;
  logic                                                    intake_merged;
  logic                                                    intake_failed;
  logic                                                    intake_ordered;
  logic                                                    record_taken;
  logic                                                    record_failed;
  logic                                                    migrate_busy;
  logic                                                    migrate_switched;
  logic                                                    migrate_no_slot;
  logic                                                    migrate_same;
  logic                                                    migrate_from_record;
  logic            [             PC_W-1:0]                 last_order_pc;
  region_t                                                 last_order_region;
  profile_id_t                                             order_old;
  profile_id_t                                             order_new;
  logic            [        SLOT_ID_W-1:0]                 order_slot;
  list_count_t                                             list_count;
  logic                                                    list_overflow;
  logic            [             PC_W-1:0]                 last_select_pc;
  region_t                                                 last_select_region;
  logic                                                    last_select_current;
  select_outcome_e                                         select_outcome;
  profile_id_t                                             select_profile;
  logic                                                    select_install;
  logic                                                    select_no_slot;
  fold_count_t                                             select_folded;
  logic            [    CYCLE_COUNT_W-1:0]                 select_cycles;
  profile_mask_t                                           select_mask;
  logic            [NUM_SELECT_EVENTS-1:0]                 select_events;
  logic                                                    march_done;
  logic                                                    march_overflow;
  fail_count_t                                             march_fail_words;
  march_cycles_t                                           march_cycles;
  logic                                                    boot_busy;
  logic                                                    boot_done;
  boot_step_e                                              boot_step;
  logic            [             PC_W-1:0]                 boot_pc;
  region_t                                                 boot_region;
  logic            [                 15:0]                 boot_count;
  logic            [                 31:0]                 boot_cycles;
  pool_size_t      [        NUM_POOLS-1:0]                 pool_available;
  pool_size_t      [        NUM_POOLS-1:0]                 pool_queued;
  logic            [        NUM_POOLS-1:0]                 pool_miss;
  logic            [        NUM_POOLS-1:0]                 pool_lost;
  logic                                                    inval_busy;

  lk_defect_regs #(
      .NUM_PCS(NUM_PCS)
  ) u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .reg_req_i            (reg_req_i),
      .reg_rsp_o            (reg_rsp_o),
      .carve_k_i            (carve_k_i),
      .profile_mask_i       (profile_mask_o),
      .profile_busy_i       (profile_busy_o),
      .mask_we_o            (mask_we),
      .mask_profile_o       (mask_profile),
      .mask_word_o          (mask_word),
      .mask_wdata_o         (mask_wdata),
      .assign_o             (assign_write),
      .assign_pc_o          (assign_pc),
      .assign_region_o      (assign_region),
      .assign_profile_o     (assign_profile),
      .assign_slot_o        (assign_slot),
      .list_clear_o         (list_clear),
      .list_push_o          (list_push),
      .push_rec_o           (push_rec),
      .list_limit_o         (list_limit),
      .select_o             (select),
      .select_pc_o          (select_pc),
      .select_region_o      (select_region),
      .select_current_o     (select_current),
      .march_start_o        (march_start),
      .march_cfg_o          (march_cfg),
      .march_pc_o           (march_pc),
      .march_region_o       (march_region),
      .boot_start_o         (boot_start),
      .boot_steps_o         (boot_steps),
      .boot_pc_mask_o       (boot_pc_mask),
      .boot_first_o         (boot_first),
      .boot_last_o          (boot_last),
      .pools_enable_o       (pools_enable),
      .pool_cfg_o           (pool_cfg),
      .pool_clear_o         (pool_clear),
      .reg_write_o          (reg_write),
      .xfer_o               (xfer),
      .xfer_load_o          (xfer_load),
      .xfer_pc_o            (xfer_pc),
      .xfer_region_o        (xfer_region),
      .order_o              (order),
      .order_pc_o           (order_pc),
      .order_region_o       (order_region),
      .order_profile_o      (order_profile),
      .refcount_i           (refcount),
      .profile_class_i      (profile_class),
      .assign_busy_i        (assign_busy),
      .select_busy_i        (select_busy),
      .march_busy_i         (march_busy),
      .fill_busy_i          (fill_busy),
      .xfer_busy_i          (xfer_busy),
      .load_error_i         (load_error),
      .holder_valid_i       (holder_valid),
      .holder_pc_i          (holder_pc),
      .holder_region_i      (holder_region),
      .intake_busy_i        (intake_busy),
      .intake_merged_i      (intake_merged),
      .intake_failed_i      (intake_failed),
      .intake_ordered_i     (intake_ordered),
      .record_taken_i       (record_taken),
      .record_failed_i      (record_failed),
      .migrate_busy_i       (migrate_busy),
      .migrate_switched_i   (migrate_switched),
      .migrate_no_slot_i    (migrate_no_slot),
      .migrate_same_i       (migrate_same),
      .migrate_from_record_i(migrate_from_record),
      .order_pc_i           (last_order_pc),
      .order_region_i       (last_order_region),
      .order_old_i          (order_old),
      .order_new_i          (order_new),
      .order_slot_i         (order_slot),
      .list_count_i         (list_count),
      .list_overflow_i      (list_overflow),
      .select_pc_i          (last_select_pc),
      .select_region_i      (last_select_region),
      .select_current_i     (last_select_current),
      .select_outcome_i     (select_outcome),
      .select_profile_i     (select_profile),
      .select_install_i     (select_install),
      .select_no_slot_i     (select_no_slot),
      .select_folded_i      (select_folded),
      .select_cycles_i      (select_cycles),
      .select_mask_i        (select_mask),
      .select_events_i      (select_events),
      .march_done_i         (march_done),
      .march_overflow_i     (march_overflow),
      .march_fail_words_i   (march_fail_words),
      .march_cycles_i       (march_cycles),
      .boot_busy_i          (boot_busy),
      .boot_done_i          (boot_done),
      .boot_step_i          (boot_step),
      .boot_pc_i            (boot_pc),
      .boot_region_i        (boot_region),
      .boot_count_i         (boot_count),
      .boot_cycles_i        (boot_cycles),
      .pool_available_i     (pool_available),
      .pool_queued_i        (pool_queued),
      .pool_miss_i          (pool_miss),
      .pool_lost_i          (pool_lost),
      .inval_busy_i         (inval_busy)
  );

  lk_defect_core #(
      .NUM_PCS   (NUM_PCS),
      .FOLD_LIMIT(FOLD_LIMIT)
  ) u_core (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .e_i                     (e_i),
      .carve_k_i               (carve_k_i),
      .mask_we_i               (mask_we),
      .mask_profile_i          (mask_profile),
      .mask_word_i             (mask_word),
      .mask_wdata_i            (mask_wdata),
      .assign_i                (assign_write),
      .assign_pc_i             (assign_pc),
      .assign_region_i         (assign_region),
      .assign_profile_i        (assign_profile),
      .assign_slot_i           (assign_slot),
      .list_clear_i            (list_clear),
      .list_push_i             (list_push),
      .push_rec_i              (push_rec),
      .list_limit_i            (list_limit),
      .select_i                (select),
      .select_pc_i             (select_pc),
      .select_region_i         (select_region),
      .select_current_i        (select_current),
      .march_start_i           (march_start),
      .march_cfg_i             (march_cfg),
      .march_pc_i              (march_pc),
      .march_region_i          (march_region),
      .boot_start_i            (boot_start),
      .boot_steps_i            (boot_steps),
      .boot_pc_mask_i          (boot_pc_mask),
      .boot_first_i            (boot_first),
      .boot_last_i             (boot_last),
      .pools_enable_i          (pools_enable),
      .pool_cfg_i              (pool_cfg),
      .pool_clear_i            (pool_clear),
      .reg_write_i             (reg_write),
      .xfer_i                  (xfer),
      .xfer_load_i             (xfer_load),
      .xfer_pc_i               (xfer_pc),
      .xfer_region_i           (xfer_region),
      .order_i                 (order),
      .order_pc_i              (order_pc),
      .order_region_i          (order_region),
      .order_profile_i         (order_profile),
      .persist_valid_i         (persist_valid_i),
      .persist_ready_o         (persist_ready_o),
      .persist_pc_i            (persist_pc_i),
      .persist_region_i        (persist_region_i),
      .persist_record_i        (persist_record_i),
      .migrate_valid_o         (migrate_valid_o),
      .migrate_ready_i         (migrate_ready_i),
      .migrate_pc_o            (migrate_pc_o),
      .migrate_region_o        (migrate_region_o),
      .migrate_old_o           (migrate_old_o),
      .migrate_new_o           (migrate_new_o),
      .migrate_switch_valid_i  (migrate_switch_valid_i),
      .migrate_switch_pc_i     (migrate_switch_pc_i),
      .migrate_switch_region_i (migrate_switch_region_i),
      .migrate_release_valid_i (migrate_release_valid_i),
      .migrate_release_pc_i    (migrate_release_pc_i),
      .migrate_release_region_i(migrate_release_region_i),
      .profile_mask_o          (profile_mask_o),
      .profile_busy_o          (profile_busy_o),
      .refcount_o              (refcount),
      .profile_class_o         (profile_class),
      .assign_busy_o           (assign_busy),
      .select_busy_o           (select_busy),
      .march_busy_o            (march_busy),
      .fill_busy_o             (fill_busy),
      .xfer_busy_o             (xfer_busy),
      .load_error_o            (load_error),
      .holder_valid_o          (holder_valid),
      .holder_pc_o             (holder_pc),
      .holder_region_o         (holder_region),
      .intake_busy_o           (intake_busy),
      .intake_merged_o         (intake_merged),
      .intake_failed_o         (intake_failed),
      .intake_ordered_o        (intake_ordered),
      .record_taken_o          (record_taken),
      .record_failed_o         (record_failed),
      .migrate_busy_o          (migrate_busy),
      .migrate_switched_o      (migrate_switched),
      .migrate_no_slot_o       (migrate_no_slot),
      .migrate_same_o          (migrate_same),
      .migrate_from_record_o   (migrate_from_record),
      .order_pc_o              (last_order_pc),
      .order_region_o          (last_order_region),
      .order_old_o             (order_old),
      .order_new_o             (order_new),
      .order_slot_o            (order_slot),
      .list_count_o            (list_count),
      .list_overflow_o         (list_overflow),
      .select_pc_o             (last_select_pc),
      .select_region_o         (last_select_region),
      .select_current_o        (last_select_current),
      .select_outcome_o        (select_outcome),
      .select_profile_o        (select_profile),
      .select_install_o        (select_install),
      .select_no_slot_o        (select_no_slot),
      .select_folded_o         (select_folded),
      .select_cycles_o         (select_cycles),
      .select_mask_o           (select_mask),
      .select_events_o         (select_events),
      .march_done_o            (march_done),
      .march_overflow_o        (march_overflow),
      .march_fail_words_o      (march_fail_words),
      .march_cycles_o          (march_cycles),
      .boot_busy_o             (boot_busy),
      .boot_done_o             (boot_done),
      .boot_step_o             (boot_step),
      .boot_pc_o               (boot_pc),
      .boot_region_o           (boot_region),
      .boot_count_o            (boot_count),
      .boot_cycles_o           (boot_cycles),
      .pool_available_o        (pool_available),
      .pool_queued_o           (pool_queued),
      .pool_miss_o             (pool_miss),
      .pool_lost_o             (pool_lost),
      .maint_req_valid_o       (maint_req_valid_o),
      .maint_req_pc_o          (maint_req_pc_o),
      .maint_req_o             (maint_req_o),
      .maint_wdata_o           (maint_wdata_o),
      .maint_req_ready_i       (maint_req_ready_i),
      .maint_rsp_valid_i       (maint_rsp_valid_i),
      .maint_rsp_i             (maint_rsp_i),
      .ccol_inval_valid_o      (ccol_inval_valid_o),
      .ccol_inval_slot_o       (ccol_inval_slot_o),
      .ccol_inval_class_o      (ccol_inval_class_o),
      .ccol_inval_ready_i      (ccol_inval_ready_i),
      .inval_busy_o            (inval_busy),
      .region_wr_valid_o       (region_wr_valid_o),
      .region_wr_pc_o          (region_wr_pc_o),
      .region_wr_idx_o         (region_wr_idx_o),
      .region_wr_o             (region_wr_o),
      .slot_exhausted_o        (slot_exhausted_o),
      .select_event_o          (select_event_o)
  );

  assign map_closed_o = boot_busy;
endmodule
