// Defect window settings and response
module lk_defect_regs
  import lk_pkg::*;
  import lk_ras_pkg::*;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  reg_req_t                                                reg_req_i,
    output reg_rsp_t                                                reg_rsp_o,
    input  logic            [           REGION_W:0]                 carve_k_i,
    input  logic            [     NUM_PROFILES-1:0][  NUM_ROWS-1:0] profile_mask_i,
    input  logic            [     NUM_PROFILES-1:0]                 profile_busy_i,
    output logic                                                    mask_we_o,
    output profile_id_t                                             mask_profile_o,
    output logic            [                  1:0]                 mask_word_o,
    output logic            [                 31:0]                 mask_wdata_o,
    output logic                                                    assign_o,
    output logic            [             PC_W-1:0]                 assign_pc_o,
    output region_t                                                 assign_region_o,
    output profile_id_t                                             assign_profile_o,
    output logic            [        SLOT_ID_W-1:0]                 assign_slot_o,
    output logic                                                    list_clear_o,
    output logic                                                    list_push_o,
    output erasure_rec_t                                            push_rec_o,
    output list_count_t                                             list_limit_o,
    output logic                                                    select_o,
    output logic            [             PC_W-1:0]                 select_pc_o,
    output region_t                                                 select_region_o,
    output logic                                                    select_current_o,
    output logic                                                    march_start_o,
    output march_cfg_t                                              march_cfg_o,
    output logic            [             PC_W-1:0]                 march_pc_o,
    output region_t                                                 march_region_o,
    output logic                                                    boot_start_o,
    output boot_steps_t                                             boot_steps_o,
    output logic            [          MAX_PCS-1:0]                 boot_pc_mask_o,
    output region_t                                                 boot_first_o,
    output region_t                                                 boot_last_o,
    output logic                                                    pools_enable_o,
    output pool_cfg_t       [        NUM_POOLS-1:0]                 pool_cfg_o,
    output logic            [        NUM_POOLS-1:0]                 pool_clear_o,
    output logic                                                    reg_write_o,
    output logic                                                    xfer_o,
    output logic                                                    xfer_load_o,
    output logic            [             PC_W-1:0]                 xfer_pc_o,
    output region_t                                                 xfer_region_o,
    output logic                                                    order_o,
    output logic            [             PC_W-1:0]                 order_pc_o,
    output region_t                                                 order_region_o,
    output profile_id_t                                             order_profile_o,
    input  logic            [     NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_i,
    input  slot_class_t     [     NUM_PROFILES-1:0]                 profile_class_i,
    input  logic                                                    assign_busy_i,
    input  logic                                                    select_busy_i,
    input  logic                                                    march_busy_i,
    input  logic                                                    fill_busy_i,
    input  logic                                                    xfer_busy_i,
    input  logic                                                    load_error_i,
    input  logic                                                    holder_valid_i,
    input  logic            [             PC_W-1:0]                 holder_pc_i,
    input  region_t                                                 holder_region_i,
    input  logic                                                    intake_busy_i,
    input  logic                                                    intake_merged_i,
    input  logic                                                    intake_failed_i,
    input  logic                                                    intake_ordered_i,
    input  logic                                                    record_taken_i,
    input  logic                                                    record_failed_i,
    input  logic                                                    migrate_busy_i,
    input  logic                                                    migrate_switched_i,
    input  logic                                                    migrate_no_slot_i,
    input  logic                                                    migrate_same_i,
    input  logic                                                    migrate_from_record_i,
    input  logic            [             PC_W-1:0]                 order_pc_i,
    input  region_t                                                 order_region_i,
    input  profile_id_t                                             order_old_i,
    input  profile_id_t                                             order_new_i,
    input  logic            [        SLOT_ID_W-1:0]                 order_slot_i,
    input  list_count_t                                             list_count_i,
    input  logic                                                    list_overflow_i,
    input  logic            [             PC_W-1:0]                 select_pc_i,
    input  region_t                                                 select_region_i,
    input  logic                                                    select_current_i,
    input  select_outcome_e                                         select_outcome_i,
    input  profile_id_t                                             select_profile_i,
    input  logic                                                    select_install_i,
    input  logic                                                    select_no_slot_i,
    input  fold_count_t                                             select_folded_i,
    input  logic            [    CYCLE_COUNT_W-1:0]                 select_cycles_i,
    input  profile_mask_t                                           select_mask_i,
    input  logic            [NUM_SELECT_EVENTS-1:0]                 select_events_i,
    input  logic                                                    march_done_i,
    input  logic                                                    march_overflow_i,
    input  fail_count_t                                             march_fail_words_i,
    input  march_cycles_t                                           march_cycles_i,
    input  logic                                                    boot_busy_i,
    input  logic                                                    boot_done_i,
    input  boot_step_e                                              boot_step_i,
    input  logic            [             PC_W-1:0]                 boot_pc_i,
    input  region_t                                                 boot_region_i,
    input  logic            [                 15:0]                 boot_count_i,
    input  logic            [                 31:0]                 boot_cycles_i,
    input  pool_size_t      [        NUM_POOLS-1:0]                 pool_available_i,
    input  pool_size_t      [        NUM_POOLS-1:0]                 pool_queued_i,
    input  logic            [        NUM_POOLS-1:0]                 pool_miss_i,
    input  logic            [        NUM_POOLS-1:0]                 pool_lost_i,
    input  logic                                                    inval_busy_i
);
  `include "lk_assert.svh"

  localparam int unsigned REG_W = 32;
  typedef logic [REG_W-1:0] word_t;

  // Write masks
  localparam word_t ASSIGN_FIELDS = 32'h0707_03FF;
  localparam word_t PUSH_FIELDS = 32'h0007_7FFF;
  localparam word_t XFER_FIELDS = 32'h0107_03FF;

  // Settings and event registers
  logic           [        SLOT_ID_W-1:0] assign_slot_q;
  word_t                                  assign_q;
  word_t                                  xfer_q;
  list_count_t                            list_limit_q;
  position_t      [          REC_POS-1:0] list_pos_q;
  word_t                                  list_push_q;
  logic           [NUM_SELECT_EVENTS-1:0] events_q;
  logic           [      ELEMENT_IDX_W:0] march_num_elements_q;
  block_t                                 march_last_block_q;
  logic           [     BACKGROUND_W-1:0] march_background_q;
  march_element_t [     MAX_ELEMENTS-1:0] march_elements_q;
  logic           [             PC_W-1:0] march_pc_q;
  region_t                                march_region_q;
  logic                                   pool_enable_q;
  pool_cfg_t      [        NUM_POOLS-1:0] pool_cfg_q;
  logic           [        NUM_POOLS-1:0] pool_exhausted_q;
  logic           [        NUM_POOLS-1:0] pool_lost_q;
  boot_steps_t                            boot_steps_q;
  logic           [          MAX_PCS-1:0] boot_pc_mask_q;
  region_t                                boot_first_q;
  region_t                                boot_last_q;
  reg_rsp_t                               rsp_q;

  // Decode
  logic                                   reg_write;
  logic                                   busy;
  logic                                   hit;
  logic                                   writable;
  logic                                   write_ok;
  logic                                   accept;
  word_t                                  rdata;
  logic                                   wr_mask;
  logic                                   wr_slot;
  logic                                   wr_assign;
  logic                                   wr_limit;
  logic                                   wr_clear;
  logic                                   wr_pos01;
  logic                                   wr_pos23;
  logic                                   wr_push;
  logic                                   wr_select;
  logic                                   wr_event;
  logic                                   wr_march_ctrl;
  logic                                   wr_march_background_lo;
  logic                                   wr_march_background_hi;
  logic                                   wr_march_region;
  logic                                   wr_march_start;
  logic                                   wr_march_element;
  logic                                   wr_pool_ctrl;
  logic                                   wr_pool_cfg;
  logic                                   wr_pool_event;
  logic                                   wr_boot_ctrl;
  logic                                   wr_boot_range;
  logic                                   wr_boot_start;
  logic           [    ELEMENT_IDX_W-1:0] march_element_idx;
  profile_id_t                            mask_profile;
  logic           [                  1:0] mask_word;
  logic           [                  1:0] pool_index;
  logic           [        NUM_POOLS-1:0] pool_clear;
  erasure_rec_t                           push_rec;
  march_cfg_t                             march_cfg;
  logic                                   wr_xfer;
  logic                                   wr_migrate;
  logic                                   wr_intake_count;
  logic                                   online_busy;
  logic                                   list_free;
  logic           [   INTAKE_COUNT_W-1:0] intake_records_q;
  logic           [   INTAKE_COUNT_W-1:0] intake_failed_q;
  logic                                   mask_write;
  logic                                   assign_write;
  logic                                   select_write;
  logic                                   migrate_write;

  // Commands issued in the cycle after their write
  logic                                   issue_clear_q;
  logic                                   issue_push_q;
  logic                                   issue_march_q;
  logic                                   issue_boot_q;
  logic                                   issue_xfer_q;
  logic           [        NUM_POOLS-1:0] issue_pool_clear_q;
  word_t                                  issue_data_q;
  logic                                   issue_pending;

  assign reg_write = reg_req_i.valid && reg_req_i.write;
  assign busy = assign_busy_i || select_busy_i;
  assign online_busy = intake_busy_i || migrate_busy_i;
  assign list_free = !select_busy_i && !march_busy_i && !xfer_busy_i && !online_busy;

  // Form the pushed record, with positions past the count cleared
  always_comb begin
    push_rec.word  = reg_req_i.wdata[WORD_OFS_W-1:0];
    push_rec.count = reg_req_i.wdata[PUSH_COUNT_LSB+:ERASURE_COUNT_W];
    for (int unsigned k = 0; k < REC_POS; k++) begin
      push_rec.pos[k] = (32'(push_rec.count) > k) ? list_pos_q[k] : '0;
    end
  end

  // Form the issued record again from the held word. The positions cannot change in between, because
  // the next transfer is at least two cycles away.
  always_comb begin
    push_rec_o.word  = issue_data_q[WORD_OFS_W-1:0];
    push_rec_o.count = issue_data_q[PUSH_COUNT_LSB+:ERASURE_COUNT_W];
    for (int unsigned k = 0; k < REC_POS; k++) begin
      push_rec_o.pos[k] = (32'(push_rec_o.count) > k) ? list_pos_q[k] : '0;
    end
  end

  // Assemble the march settings
  always_comb begin
    march_cfg = '0;
    march_cfg.num_elements = march_num_elements_q;
    march_cfg.elements = march_elements_q;
    march_cfg.background = march_background_q;
    march_cfg.last_block = march_last_block_q;
  end

  // Decode the window and check the write rules
  lk_defect_regs_decode #(
      .NUM_PCS(NUM_PCS)
  ) u_decode (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .reg_req_i(reg_req_i),
      .carve_k_i(carve_k_i),
      .profile_mask_i(profile_mask_i),
      .profile_busy_i(profile_busy_i),
      .refcount_i(refcount_i),
      .profile_class_i(profile_class_i),
      .select_busy_i(select_busy_i),
      .march_busy_i(march_busy_i),
      .fill_busy_i(fill_busy_i),
      .xfer_busy_i(xfer_busy_i),
      .load_error_i(load_error_i),
      .holder_valid_i(holder_valid_i),
      .holder_pc_i(holder_pc_i),
      .holder_region_i(holder_region_i),
      .intake_busy_i(intake_busy_i),
      .intake_merged_i(intake_merged_i),
      .intake_failed_i(intake_failed_i),
      .intake_ordered_i(intake_ordered_i),
      .migrate_busy_i(migrate_busy_i),
      .migrate_switched_i(migrate_switched_i),
      .migrate_no_slot_i(migrate_no_slot_i),
      .migrate_same_i(migrate_same_i),
      .migrate_from_record_i(migrate_from_record_i),
      .order_pc_i(order_pc_i),
      .order_region_i(order_region_i),
      .order_old_i(order_old_i),
      .order_new_i(order_new_i),
      .order_slot_i(order_slot_i),
      .list_count_i(list_count_i),
      .list_overflow_i(list_overflow_i),
      .select_pc_i(select_pc_i),
      .select_region_i(select_region_i),
      .select_current_i(select_current_i),
      .select_outcome_i(select_outcome_i),
      .select_profile_i(select_profile_i),
      .select_install_i(select_install_i),
      .select_no_slot_i(select_no_slot_i),
      .select_folded_i(select_folded_i),
      .select_cycles_i(select_cycles_i),
      .select_mask_i(select_mask_i),
      .march_done_i(march_done_i),
      .march_overflow_i(march_overflow_i),
      .march_fail_words_i(march_fail_words_i),
      .march_cycles_i(march_cycles_i),
      .boot_busy_i(boot_busy_i),
      .boot_done_i(boot_done_i),
      .boot_step_i(boot_step_i),
      .boot_pc_i(boot_pc_i),
      .boot_region_i(boot_region_i),
      .boot_count_i(boot_count_i),
      .boot_cycles_i(boot_cycles_i),
      .pool_available_i(pool_available_i),
      .pool_queued_i(pool_queued_i),
      .inval_busy_i(inval_busy_i),
      .assign_slot_i(assign_slot_q),
      .assign_word_i(assign_q),
      .xfer_word_i(xfer_q),
      .list_limit_i(list_limit_q),
      .list_pos_i(list_pos_q),
      .push_word_i(list_push_q),
      .event_flags_i(events_q),
      .march_num_elements_i(march_num_elements_q),
      .march_last_block_i(march_last_block_q),
      .march_background_i(march_background_q),
      .march_elements_i(march_elements_q),
      .march_pc_i(march_pc_q),
      .march_region_i(march_region_q),
      .pools_enable_i(pool_enable_q),
      .pool_cfg_i(pool_cfg_q),
      .pool_exhausted_flags_i(pool_exhausted_q),
      .pool_lost_flags_i(pool_lost_q),
      .boot_steps_i(boot_steps_q),
      .boot_pc_mask_i(boot_pc_mask_q),
      .boot_first_i(boot_first_q),
      .boot_last_i(boot_last_q),
      .intake_records_i(intake_records_q),
      .intake_failed_count_i(intake_failed_q),
      .busy_i(busy),
      .online_busy_i(online_busy),
      .list_free_i(list_free),
      .push_rec_i(push_rec),
      .hit_o(hit),
      .writable_o(writable),
      .write_ok_o(write_ok),
      .rdata_o(rdata),
      .wr_mask_o(wr_mask),
      .wr_slot_o(wr_slot),
      .wr_assign_o(wr_assign),
      .wr_limit_o(wr_limit),
      .wr_clear_o(wr_clear),
      .wr_pos01_o(wr_pos01),
      .wr_pos23_o(wr_pos23),
      .wr_push_o(wr_push),
      .wr_select_o(wr_select),
      .wr_event_o(wr_event),
      .wr_march_ctrl_o(wr_march_ctrl),
      .wr_march_background_lo_o(wr_march_background_lo),
      .wr_march_background_hi_o(wr_march_background_hi),
      .wr_march_region_o(wr_march_region),
      .wr_march_start_o(wr_march_start),
      .wr_march_element_o(wr_march_element),
      .wr_pool_ctrl_o(wr_pool_ctrl),
      .wr_pool_cfg_o(wr_pool_cfg),
      .wr_pool_event_o(wr_pool_event),
      .wr_boot_ctrl_o(wr_boot_ctrl),
      .wr_boot_range_o(wr_boot_range),
      .wr_boot_start_o(wr_boot_start),
      .wr_xfer_o(wr_xfer),
      .wr_migrate_o(wr_migrate),
      .wr_intake_count_o(wr_intake_count),
      .march_element_idx_o(march_element_idx),
      .mask_profile_o(mask_profile),
      .mask_word_o(mask_word),
      .pool_index_o(pool_index),
      .mask_write_o(mask_write),
      .assign_write_o(assign_write),
      .select_write_o(select_write),
      .migrate_write_o(migrate_write)
  );

  assign accept = reg_write && hit && writable && write_ok;

  for (genvar c = 0; c < NUM_POOLS; c++) begin : g_pool_clear
    assign pool_clear[c] = accept && wr_pool_cfg && (pool_index == 2'(c + 1));
  end

  // Issue the accepted commands one cycle later, from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_clear_q <= 1'b0;
      issue_push_q <= 1'b0;
      issue_march_q <= 1'b0;
      issue_boot_q <= 1'b0;
      issue_xfer_q <= 1'b0;
      issue_pool_clear_q <= '0;
      issue_data_q <= '0;
    end else begin
      issue_clear_q <= accept && wr_clear;
      issue_push_q <= accept && wr_push;
      issue_march_q <= accept && wr_march_start;
      issue_boot_q <= accept && wr_boot_start;
      issue_xfer_q <= accept && wr_xfer;
      issue_pool_clear_q <= pool_clear;
      if (reg_write) issue_data_q <= reg_req_i.wdata;
    end
  end

  assign issue_pending = issue_clear_q || issue_push_q || issue_march_q || issue_boot_q || issue_xfer_q ||
      (issue_pool_clear_q != '0);

  // Drive the datapath's commands and settings
  assign mask_we_o = mask_write;
  assign mask_profile_o = mask_profile;
  assign mask_word_o = mask_word;
  assign mask_wdata_o = reg_req_i.wdata;
  assign assign_o = assign_write;
  assign assign_pc_o = reg_req_i.wdata[ASSIGN_PC_LSB+:PC_W];
  assign assign_region_o = reg_req_i.wdata[REGION_W-1:0];
  assign assign_profile_o = reg_req_i.wdata[ASSIGN_PROFILE_LSB+:$bits(profile_id_t)];
  assign assign_slot_o = assign_slot_q;
  assign list_clear_o = issue_clear_q;
  assign list_push_o = issue_push_q;
  assign list_limit_o = list_limit_q;
  assign select_o = select_write;
  assign select_pc_o = reg_req_i.wdata[SELECT_PC_LSB+:PC_W];
  assign select_region_o = reg_req_i.wdata[REGION_W-1:0];
  assign select_current_o = reg_req_i.wdata[SELECT_CURRENT_BIT];
  assign march_start_o = issue_march_q;
  assign march_cfg_o = march_cfg;
  assign march_pc_o = march_pc_q;
  assign march_region_o = march_region_q;
  assign boot_start_o = issue_boot_q;
  assign boot_steps_o = boot_steps_q;
  assign boot_pc_mask_o = boot_pc_mask_q;
  assign boot_first_o = boot_first_q;
  assign boot_last_o = boot_last_q;
  assign pools_enable_o = pool_enable_q;
  assign pool_cfg_o = pool_cfg_q;
  assign pool_clear_o = issue_pool_clear_q;
  assign xfer_o = issue_xfer_q;
  assign xfer_load_o = issue_data_q[XFER_LOAD_BIT];
  assign xfer_pc_o = issue_data_q[XFER_PC_LSB+:PC_W];
  assign xfer_region_o = issue_data_q[REGION_W-1:0];
  assign order_o = migrate_write;
  assign order_pc_o = reg_req_i.wdata[MIGRATE_PC_LSB+:PC_W];
  assign order_region_o = reg_req_i.wdata[REGION_W-1:0];
  assign order_profile_o = profile_id_t'(reg_req_i.wdata[MIGRATE_PROFILE_LSB+:$bits(profile_id_t)]);

  // Hold the record intake off while a command is issued as well as in the write cycle, so that no
  // intake starts between the write rules and the command that they let through
  assign reg_write_o = reg_write || issue_pending;

  // Update the settings and the event registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      assign_slot_q <= '0;
      assign_q <= '0;
      xfer_q <= '0;
      intake_records_q <= '0;
      intake_failed_q <= '0;
      list_limit_q <= list_count_t'(LIST_DEPTH);
      list_pos_q <= '0;
      list_push_q <= '0;
      events_q <= '0;
      march_num_elements_q <= '0;
      march_last_block_q <= '1;
      march_background_q <= '0;
      march_elements_q <= '0;
      march_pc_q <= '0;
      march_region_q <= '0;
      pool_enable_q <= 1'b0;
      pool_cfg_q <= '0;
      pool_exhausted_q <= '0;
      pool_lost_q <= '0;
      boot_steps_q <= '0;
      boot_pc_mask_q <= '0;
      boot_first_q <= '0;
      boot_last_q <= '0;
    end else begin
      if (accept && wr_slot) assign_slot_q <= reg_req_i.wdata[SLOT_ID_W-1:0];
      if (assign_write) assign_q <= reg_req_i.wdata & ASSIGN_FIELDS;
      if (accept && wr_xfer) xfer_q <= reg_req_i.wdata & XFER_FIELDS;

      // Count records and failed words, saturating
      if (accept && wr_intake_count) begin
        intake_records_q <= '0;
        intake_failed_q  <= '0;
      end else begin
        if (record_taken_i && intake_records_q != '1) intake_records_q <= intake_records_q + 1'b1;
        if (record_failed_i && intake_failed_q != '1) intake_failed_q <= intake_failed_q + 1'b1;
      end

      // Stage list records
      if (accept && wr_pos01) begin
        list_pos_q[0] <= reg_req_i.wdata[POS_W-1:0];
        list_pos_q[1] <= reg_req_i.wdata[POS_HIGH_LSB+:POS_W];
      end
      if (accept && wr_pos23) begin
        list_pos_q[2] <= reg_req_i.wdata[POS_W-1:0];
        list_pos_q[3] <= reg_req_i.wdata[POS_HIGH_LSB+:POS_W];
      end
      if (accept && wr_push) list_push_q <= reg_req_i.wdata & PUSH_FIELDS;
      if (accept && wr_limit) list_limit_q <= list_count_t'(reg_req_i.wdata);

      // Record failed selections until software clears them
      if (accept && wr_event) events_q <= events_q & ~reg_req_i.wdata[NUM_SELECT_EVENTS-1:0];
      if (select_events_i != '0) events_q <= events_q | select_events_i;

      // Hold the march settings
      if (accept && wr_march_ctrl) begin
        march_num_elements_q <= reg_req_i.wdata[ELEMENT_IDX_W:0];
        march_last_block_q   <= reg_req_i.wdata[LAST_BLOCK_LSB+:BLOCK_W];
      end
      if (accept && wr_march_background_lo) march_background_q[REG_W-1:0] <= reg_req_i.wdata;
      if (accept && wr_march_background_hi)
        march_background_q[BACKGROUND_W-1:REG_W] <= reg_req_i.wdata;
      if (accept && wr_march_element) begin
        march_elements_q[march_element_idx] <= '{
            dir: march_dir_e'(reg_req_i.wdata[0]),
            num_ops: reg_req_i.wdata[ELEMENT_NUM_OPS_LSB+:OP_IDX_W],
            ops: reg_req_i.wdata[ELEMENT_OPS_LSB+:2*MAX_OPS]
        };
      end
      if (accept && wr_march_region) begin
        march_region_q <= reg_req_i.wdata[REGION_W-1:0];
        march_pc_q <= reg_req_i.wdata[MARCH_PC_LSB+:PC_W];
      end

      // Hold the pool settings and flag pool events
      if (accept && wr_pool_ctrl) pool_enable_q <= reg_req_i.wdata[0];
      if (accept && wr_pool_event) begin
        pool_exhausted_q <= pool_exhausted_q & ~reg_req_i.wdata[NUM_POOLS-1:0];
        pool_lost_q <= pool_lost_q & ~reg_req_i.wdata[POOL_LOST_LSB+:NUM_POOLS];
      end
      if (pool_miss_i != '0) pool_exhausted_q <= pool_exhausted_q | pool_miss_i;
      if (pool_lost_i != '0) pool_lost_q <= pool_lost_q | pool_lost_i;

      // Take a pool's settings with its clear, so that the pool never sees its new size beside the old
      // bump pointer
      for (int unsigned c = 0; c < NUM_POOLS; c++) begin
        if (issue_pool_clear_q[c]) begin
          pool_cfg_q[c] <= '{
              base: issue_data_q[QUARTER_W-1:0],
              size: issue_data_q[POOL_SIZE_LSB+:POOL_SIZE_W]
          };
        end
      end

      // Hold the boot settings
      if (accept && wr_boot_ctrl) begin
        boot_steps_q <= '{
            march: reg_req_i.wdata[0],
            select: reg_req_i.wdata[1],
            fill: reg_req_i.wdata[2]
        };
        boot_pc_mask_q <= reg_req_i.wdata[BOOT_PC_MASK_LSB+:MAX_PCS];
      end
      if (accept && wr_boot_range) begin
        boot_first_q <= reg_req_i.wdata[REGION_W-1:0];
        boot_last_q  <= reg_req_i.wdata[BOOT_LAST_LSB+:REGION_W];
      end
    end
  end

  // Register the response for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (reg_req_i.valid) begin
        rsp_q.error <= !hit || (reg_req_i.write && (!writable || !write_ok));
        rsp_q.rdata <= reg_req_i.write ? '0 : rdata;
      end
    end
  end

  assign reg_rsp_o = rsp_q;

  `LK_ASSERT(NoPushDuringMarch, accept && wr_push |-> !march_busy_i)
  `LK_ASSERT(PoolsFixedWhileEnabled, $past(pool_enable_q) |-> $stable(pool_cfg_q))
  `LK_ASSERT(BootStartsIdle, accept && wr_boot_start |-> !boot_busy_i && !busy && !march_busy_i)
  `LK_ASSERT(OrderStartsIdle, migrate_write |-> !online_busy && !xfer_busy_i && !busy)
  `LK_ASSERT(ResponseKnown, $past(reg_req_i.valid) |-> !$isunknown(reg_rsp_o))
  `LK_ASSERT(RequestsApart, reg_req_i.valid |=> !reg_req_i.valid)
  `LK_ASSERT(MaskWriteAsDecoded, mask_write == (accept && wr_mask))
  `LK_ASSERT(AssignAsDecoded, assign_write == (accept && wr_assign))
  `LK_ASSERT(SelectAsDecoded, select_write == (accept && wr_select))
  `LK_ASSERT(OrderAsDecoded, migrate_write == (accept && wr_migrate))
endmodule
