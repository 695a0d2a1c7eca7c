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
    output logic            [     NUM_PROFILES-1:0][  NUM_ROWS-1:0] profile_mask_o,
    output logic            [     NUM_PROFILES-1:0]                 profile_busy_o,
    output logic            [     NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_o,
    output logic                                                    assign_busy_o,
    output logic                                                    select_busy_o,
    output logic                                                    march_busy_o,
    output logic                                                    fill_busy_o,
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
    output logic            [        NUM_POOLS-1:0][           3:0] pool_queued_o,
    output logic            [        NUM_POOLS-1:0]                 pool_miss_o,
    output logic            [        NUM_POOLS-1:0]                 pool_lost_o,
    output logic                                                    maint_req_valid_o,
    output logic            [             PC_W-1:0]                 maint_req_pc_o,
    output sched_req_t                                              maint_req_o,
    output maint_wdata_t                                            maint_wdata_o,
    input  logic                                                    maint_req_ready_i,
    input  logic            [          NUM_PCS-1:0]                 maint_rsp_valid_i,
    input  maint_rsp_t      [          NUM_PCS-1:0]                 maint_rsp_i,
    output logic                                                    region_wr_valid_o,
    output logic            [             PC_W-1:0]                 region_wr_pc_o,
    output region_t                                                 region_wr_idx_o,
    output region_entry_t                                           region_wr_o,
    output logic                                                    slot_exhausted_o,
    output logic                                                    select_event_o
);
  `include "lk_assert.svh"

  localparam int unsigned FIRST_FREE = 1;
  localparam int unsigned LAST_FREE = NUM_PROFILES - 2;
  localparam int unsigned NUM_FREE = LAST_FREE - FIRST_FREE + 1;
  localparam profile_id_t LAST_PROFILE = profile_id_t'(NUM_PROFILES - 1);

  // Installable masks and slot classes
  profile_mask_t   [     NUM_FREE-1:0] mask_q;
  slot_class_t     [ NUM_PROFILES-1:0] profile_class_q;
  slot_class_t                         engine_class_q;
  slot_class_t                         select_class;
  logic                                select_pending;
  profile_id_t                         current_profile;
  logic            [    SLOT_ID_W-1:0] current_slot;

  // Selection launch
  logic                                launch_q;
  logic            [         PC_W-1:0] select_pc_q;
  region_t                             select_region_q;
  logic                                select_current_q;
  logic                                refused_q;
  logic                                no_slot_q;
  logic                                select_event_q;
  logic                                refuse;
  logic                                select_start;
  logic            [         PC_W-1:0] select_pc;
  region_t                             select_region;

  // Pools
  logic            [    NUM_POOLS-1:0] pool_take;
  logic            [    NUM_POOLS-1:0] pool_ok;
  quarter_t        [    NUM_POOLS-1:0] pool_slot;
  logic            [    NUM_POOLS-1:0] pool_give;
  quarter_t                            pool_give_slot;
  logic                                slot_exhausted_q;

  // List store and selection engine
  erasure_rec_t                        list_rec;
  logic                                list_push;
  logic                                list_clear;
  logic                                list_overflow;
  logic                                list_re;
  list_idx_t                           list_raddr;
  erasure_rec_t                        list_rdata;
  profile_mask_t                       start_mask;
  logic            [ NUM_PROFILES-1:0] profile_installed;
  logic            [ NUM_PROFILES-1:0] profile_free;
  logic                                engine_busy;
  logic                                engine_done;
  select_outcome_e                     engine_outcome;
  profile_mask_t                       engine_mask;
  fold_count_t                         engine_folded;
  profile_id_t                         engine_profile;
  logic                                engine_install;
  logic            [CYCLE_COUNT_W-1:0] engine_cycles;

  // March engine
  logic                                march_start_q;
  logic                                march_done_q;
  logic                                march_overflow_q;
  logic            [         PC_W-1:0] march_pc;
  region_t                             march_region;
  logic                                march_engine_busy;
  logic                                march_engine_done;
  logic                                march_engine_overflow;
  logic                                march_rec_valid;
  erasure_rec_t                        march_rec;
  logic                                march_req_valid;
  logic            [         PC_W-1:0] march_req_pc;
  sched_req_t                          march_req;
  maint_wdata_t                        march_wdata;

  // Boot flow and zero fill
  logic                                boot_busy;
  logic            [         PC_W-1:0] boot_pc;
  region_t                             boot_region;
  logic                                boot_march_start;
  logic                                boot_select_start;
  logic                                boot_lookup;
  logic                                fill_start;
  slot_class_t                         fill_class;
  logic            [    SLOT_ID_W-1:0] fill_slot;
  logic                                fill_busy;
  logic                                fill_req_valid;
  logic            [         PC_W-1:0] fill_req_pc;
  sched_req_t                          fill_req;
  maint_wdata_t                        fill_wdata;

  assign select_busy_o = launch_q || engine_busy || select_pending;
  assign march_busy_o  = march_start_q || march_engine_busy;

  // Drive the installed masks and busy flags
  always_comb begin
    profile_mask_o[0] = PROFILE0_MASK;
    profile_mask_o[NUM_PROFILES-1] = PROFILE7_MASK;
    for (int unsigned p = FIRST_FREE; p <= LAST_FREE; p++) profile_mask_o[p] = mask_q[p-FIRST_FREE];
    for (int unsigned p = 0; p < NUM_PROFILES; p++) profile_busy_o[p] = (refcount_o[p] != '0);
  end

  // Treat profiles 0 and 7 as always installed, and 1 to 6 while a region uses them
  always_comb begin
    for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
      profile_free[p] = (p >= FIRST_FREE) && (p <= LAST_FREE) && !profile_busy_o[p];
      profile_installed[p] = !profile_free[p];
    end
  end

  // Keep the slot class of every profile, and of the mask the engine selected
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      profile_class_q <= '0;
      engine_class_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
        profile_class_q[p] <= slot_class(profile_mask_o[p]);
      end
      engine_class_q <= slot_class(engine_mask);
    end
  end

  assign select_class = engine_install ? engine_class_q : profile_class_q[engine_profile];

  // Start a selection from SELECT or from the boot flow
  assign select_start = select_i || boot_select_start;
  assign select_pc = boot_select_start ? boot_pc : select_pc_i;
  assign select_region = boot_select_start ? boot_region : select_region_i;

  // Refuse a region on profile 7, which keeps its profile until software reassigns it
  assign refuse = launch_q && (current_profile == LAST_PROFILE);

  lk_defect_assign #(
      .NUM_PCS(NUM_PCS)
  ) u_assign (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sw_valid_i       (assign_i),
      .sw_pc_i          (assign_pc_i),
      .sw_region_i      (assign_region_i),
      .sw_profile_i     (assign_profile_i),
      .sw_slot_i        (assign_slot_i),
      .sel_valid_i      (engine_done),
      .sel_pc_i         (select_pc_q),
      .sel_region_i     (select_region_q),
      .sel_profile_i    (engine_profile),
      .sel_class_i      (select_class),
      .pools_enable_i   (pools_enable_i),
      .profile_class_i  (profile_class_q),
      .lookup_i         (select_start || boot_lookup),
      .lookup_pc_i      (select_start ? select_pc : boot_pc),
      .lookup_region_i  (select_start ? select_region : boot_region),
      .lookup_profile_o (current_profile),
      .lookup_slot_o    (current_slot),
      .take_o           (pool_take),
      .take_ok_i        (pool_ok),
      .take_slot_i      (pool_slot),
      .give_o           (pool_give),
      .give_slot_o      (pool_give_slot),
      .refcount_o       (refcount_o),
      .busy_o           (assign_busy_o),
      .select_pending_o (select_pending),
      .region_wr_valid_o(region_wr_valid_o),
      .region_wr_pc_o   (region_wr_pc_o),
      .region_wr_idx_o  (region_wr_idx_o),
      .region_wr_o      (region_wr_o)
  );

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
        .spare_i    (1'b0),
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

  // Feed the list from the march while it runs, and from LIST_PUSH otherwise
  assign list_clear = list_clear_i || march_start_q;
  assign list_push = list_push_i || march_rec_valid;
  assign list_rec = march_busy_o ? march_rec : push_rec_i;
  assign list_overflow_o = list_overflow || march_overflow_q;

  lk_defect_list u_list (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (list_clear),
      .limit_i   (list_limit_i),
      .push_i    (list_push),
      .push_rec_i(list_rec),
      .re_i      (list_re),
      .raddr_i   (list_raddr),
      .rdata_o   (list_rdata),
      .count_o   (list_count_o),
      .overflow_o(list_overflow)
  );

  // Start from profile 0, or from the mask of the region's current profile
  assign start_mask = select_current_q ? profile_mask_o[current_profile] : PROFILE0_MASK;

  lk_defect_select #(
      .FOLD_LIMIT(FOLD_LIMIT)
  ) u_select (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (launch_q && !refuse),
      .start_mask_i       (start_mask),
      .e_i                (e_i),
      .list_count_i       (list_count_o),
      .list_overflow_i    (list_overflow_o),
      .list_re_o          (list_re),
      .list_raddr_o       (list_raddr),
      .list_rdata_i       (list_rdata),
      .profile_mask_i     (profile_mask_o),
      .profile_installed_i(profile_installed),
      .profile_free_i     (profile_free),
      .busy_o             (engine_busy),
      .done_o             (engine_done),
      .outcome_o          (engine_outcome),
      .mask_o             (engine_mask),
      .folded_o           (engine_folded),
      .profile_o          (engine_profile),
      .install_o          (engine_install),
      .cycles_o           (engine_cycles)
  );

  // Report the last selection, or its refusal
  always_comb begin
    select_outcome_o = engine_outcome;
    select_profile_o = engine_profile;
    select_install_o = engine_install;
    select_no_slot_o = no_slot_q;
    select_folded_o  = engine_folded;
    if (refused_q) begin
      select_outcome_o = SELECT_REFUSED;
      select_profile_o = LAST_PROFILE;
      select_install_o = 1'b0;
      select_no_slot_o = 1'b0;
      select_folded_o  = '0;
    end
  end

  assign select_cycles_o = engine_cycles;
  assign select_mask_o = engine_mask;
  assign select_pc_o = select_pc_q;
  assign select_region_o = select_region_q;
  assign select_current_o = select_current_q;

  // Flag the failed outcomes when the selection ends
  always_comb begin
    select_events_o = '0;
    if (engine_done) begin
      select_events_o[EVENT_UNPROTECTABLE] = engine_outcome == SELECT_UNPROTECTABLE;
      select_events_o[EVENT_OVERFLOWED] = engine_outcome == SELECT_OVERFLOWED;
      select_events_o[EVENT_SOLVE_FAILED] = engine_outcome == SELECT_SOLVE_FAILED;
    end
  end

  // The boot flow names the region under test while it runs
  assign march_pc = boot_busy ? boot_pc : march_pc_i;
  assign march_region = boot_busy ? boot_region : march_region_i;

  lk_defect_march #(
      .NUM_PCS(NUM_PCS)
  ) u_march (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (march_cfg_i),
      .pc_i             (march_pc),
      .region_i         (march_region),
      .start_i          (march_start_q),
      .busy_o           (march_engine_busy),
      .done_o           (march_engine_done),
      .overflow_o       (march_engine_overflow),
      .fail_words_o     (march_fail_words_o),
      .cycles_o         (march_cycles_o),
      .maint_req_valid_o(march_req_valid),
      .maint_req_pc_o   (march_req_pc),
      .maint_req_o      (march_req),
      .maint_wdata_o    (march_wdata),
      .maint_req_ready_i(maint_req_ready_i),
      .maint_rsp_valid_i(maint_rsp_valid_i),
      .maint_rsp_i      (maint_rsp_i),
      .rec_valid_o      (march_rec_valid),
      .rec_o            (march_rec)
  );

  assign march_done_o = march_done_q;
  assign march_overflow_o = march_engine_overflow;

  lk_defect_fill u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (fill_start),
      .pc_i             (boot_pc),
      .region_i         (boot_region),
      .slot_class_i     (fill_class),
      .slot_i           (fill_slot),
      .carve_k_i        (carve_k_i),
      .busy_o           (fill_busy),
      .maint_req_valid_o(fill_req_valid),
      .maint_req_pc_o   (fill_req_pc),
      .maint_req_o      (fill_req),
      .maint_wdata_o    (fill_wdata),
      .maint_req_ready_i(maint_req_ready_i)
  );

  assign fill_busy_o = fill_busy;

  // Share the maintenance port, which the march and the fill never use at once
  assign maint_req_valid_o = march_req_valid || fill_req_valid;
  assign maint_req_pc_o = fill_req_valid ? fill_req_pc : march_req_pc;
  assign maint_req_o = fill_req_valid ? fill_req : march_req;
  assign maint_wdata_o = fill_req_valid ? fill_wdata : march_wdata;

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
      .select_start_o  (boot_select_start),
      .select_busy_i   (select_busy_o),
      .lookup_o        (boot_lookup),
      .lookup_profile_i(current_profile),
      .lookup_slot_i   (current_slot),
      .profile_class_i (profile_class_q),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_FREE; p++) mask_q[p] <= PROFILE0_MASK;
      launch_q <= 1'b0;
      select_pc_q <= '0;
      select_region_q <= '0;
      select_current_q <= 1'b0;
      refused_q <= 1'b0;
      no_slot_q <= 1'b0;
      select_event_q <= 1'b0;
      slot_exhausted_q <= 1'b0;
      march_start_q <= 1'b0;
      march_done_q <= 1'b0;
      march_overflow_q <= 1'b0;
    end else begin
      // Write a mask from the registers, or install the selected one in a free profile
      if (mask_we_i) begin
        mask_q[32'(mask_profile_i)-FIRST_FREE][32*mask_word_i+:32] <= mask_wdata_i;
      end
      if (engine_done && engine_install) begin
        mask_q[32'(engine_profile)-FIRST_FREE] <= engine_mask;
      end

      // Launch a selection once the region's table row is read
      launch_q <= select_start;
      if (select_start) begin
        select_pc_q <= select_pc;
        select_region_q <= select_region;
        select_current_q <= select_i && select_current_i;
      end
      if (launch_q) begin
        refused_q <= refuse;
        no_slot_q <= 1'b0;
      end
      if (pool_miss_o != '0) no_slot_q <= 1'b1;
      select_event_q <= (select_events_o != '0);
      slot_exhausted_q <= (pool_miss_o != '0);

      // Start the march, and keep its result until the next start
      march_start_q <= march_start_i || boot_march_start;
      if (march_start_q) march_done_q <= 1'b0;
      else if (march_engine_done) march_done_q <= 1'b1;

      // Count a store overflow of the march as a list overflow until the list is cleared
      if (list_clear) march_overflow_q <= 1'b0;
      else if (march_engine_overflow) march_overflow_q <= 1'b1;
    end
  end

  assign slot_exhausted_o = slot_exhausted_q;
  assign select_event_o   = select_event_q;

  `LK_ASSERT(NoWriteToUsedProfile, mask_we_i |-> !profile_busy_o[mask_profile_i])
  `LK_ASSERT(FixedProfilesNeverWritten, mask_we_i |-> mask_profile_i != '0 && mask_profile_i != '1)
  `LK_ASSERT(InstallOnlyUnused, engine_done && engine_install |-> profile_free[engine_profile])
  `LK_ASSERT(InstalledMaskHoldsBaseRows,
             engine_done && engine_install |-> engine_mask[BASE_ROWS-1:0] == '1)
  `LK_ASSERT(SelectionStartsIdle, launch_q |-> !assign_busy_o)
  `LK_ASSERT(NoPushDuringSelection, list_push |-> !select_busy_o)
  `LK_ASSERT(OnePushSource, !(list_push_i && march_rec_valid))
  `LK_ASSERT(MarchRecordsWhileBusy, march_rec_valid |-> march_busy_o)
  `LK_ASSERT(MarchAndSelectionExclusive, !(march_busy_o && select_busy_o))
  `LK_ASSERT(AssignmentsDoNotOverlap, engine_done |-> !assign_i && !assign_busy_o)
  `LK_ASSERT(OneSelectionSource, !(select_i && boot_select_start))
  `LK_ASSERT(OneMaintenanceSource, !(march_req_valid && fill_req_valid))
  `LK_ASSERT(FillOnlyInBoot, fill_busy |-> boot_busy)
  `LK_ASSERT(PoolsFixedWhileEnabled, $past(pools_enable_i) |-> $stable(pool_cfg_i))
endmodule
