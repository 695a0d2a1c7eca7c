// Defect window decode and write rules
module lk_defect_regs_decode
  import lk_pkg::*;
  import lk_ras_pkg::*;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // Reads the address and the write data
    /* verilator lint_off UNUSEDSIGNAL */
    input  reg_req_t                                                reg_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [           REGION_W:0]                 carve_k_i,
    input  logic            [     NUM_PROFILES-1:0][  NUM_ROWS-1:0] profile_mask_i,
    input  logic            [     NUM_PROFILES-1:0]                 profile_busy_i,
    input  logic            [     NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_i,
    input  slot_class_t     [     NUM_PROFILES-1:0]                 profile_class_i,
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
    input  logic                                                    inval_busy_i,
    input  logic            [        SLOT_ID_W-1:0]                 assign_slot_i,
    input  logic            [                 31:0]                 assign_word_i,
    input  logic            [                 31:0]                 xfer_word_i,
    input  list_count_t                                             list_limit_i,
    input  position_t       [          REC_POS-1:0]                 list_pos_i,
    input  logic            [                 31:0]                 push_word_i,
    input  logic            [NUM_SELECT_EVENTS-1:0]                 event_flags_i,
    input  logic            [      ELEMENT_IDX_W:0]                 march_num_elements_i,
    input  block_t                                                  march_last_block_i,
    input  logic            [     BACKGROUND_W-1:0]                 march_background_i,
    input  march_element_t  [     MAX_ELEMENTS-1:0]                 march_elements_i,
    input  logic            [             PC_W-1:0]                 march_pc_i,
    input  region_t                                                 march_region_i,
    input  logic                                                    pools_enable_i,
    input  pool_cfg_t       [        NUM_POOLS-1:0]                 pool_cfg_i,
    input  logic            [        NUM_POOLS-1:0]                 pool_exhausted_flags_i,
    input  logic            [        NUM_POOLS-1:0]                 pool_lost_flags_i,
    input  boot_steps_t                                             boot_steps_i,
    input  logic            [          MAX_PCS-1:0]                 boot_pc_mask_i,
    input  region_t                                                 boot_first_i,
    input  region_t                                                 boot_last_i,
    input  logic            [   INTAKE_COUNT_W-1:0]                 intake_records_i,
    input  logic            [   INTAKE_COUNT_W-1:0]                 intake_failed_count_i,
    input  logic                                                    busy_i,
    input  logic                                                    online_busy_i,
    input  logic                                                    list_free_i,
    // Reads the count and the positions
    /* verilator lint_off UNUSEDSIGNAL */
    input  erasure_rec_t                                            push_rec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                    hit_o,
    output logic                                                    writable_o,
    output logic                                                    write_ok_o,
    output logic            [                 31:0]                 rdata_o,
    output logic                                                    wr_mask_o,
    output logic                                                    wr_slot_o,
    output logic                                                    wr_assign_o,
    output logic                                                    wr_limit_o,
    output logic                                                    wr_clear_o,
    output logic                                                    wr_pos01_o,
    output logic                                                    wr_pos23_o,
    output logic                                                    wr_push_o,
    output logic                                                    wr_select_o,
    output logic                                                    wr_event_o,
    output logic                                                    wr_march_ctrl_o,
    output logic                                                    wr_march_background_lo_o,
    output logic                                                    wr_march_background_hi_o,
    output logic                                                    wr_march_region_o,
    output logic                                                    wr_march_start_o,
    output logic                                                    wr_march_element_o,
    output logic                                                    wr_pool_ctrl_o,
    output logic                                                    wr_pool_cfg_o,
    output logic                                                    wr_pool_event_o,
    output logic                                                    wr_boot_ctrl_o,
    output logic                                                    wr_boot_range_o,
    output logic                                                    wr_boot_start_o,
    output logic                                                    wr_xfer_o,
    output logic                                                    wr_migrate_o,
    output logic                                                    wr_intake_count_o,
    output logic            [    ELEMENT_IDX_W-1:0]                 march_element_idx_o,
    output profile_id_t                                             mask_profile_o,
    output logic            [                  1:0]                 mask_word_o,
    output logic            [                  1:0]                 pool_index_o,
    output logic                                                    mask_write_o,
    output logic                                                    assign_write_o,
    output logic                                                    select_write_o,
    output logic                                                    migrate_write_o
);
  `include "lk_assert.svh"

  localparam int unsigned REG_W = 32;
  localparam int unsigned FIRST_FREE = 1;
  localparam int unsigned LAST_FREE = NUM_PROFILES - 2;
  typedef logic [REG_W-1:0] word_t;
  typedef logic [REG_ADDR_W-1:0] offset_t;

  // Window offsets
  localparam offset_t OFS_PROFILE_LAST = 12'h07C;
  localparam offset_t OFS_REFCOUNT = 12'h080;
  localparam offset_t OFS_REFCOUNT_LAST = 12'h09C;
  localparam offset_t OFS_BUSY = 12'h0A0;
  localparam offset_t OFS_ASSIGN_SLOT = 12'h0B0;
  localparam offset_t OFS_ASSIGN = 12'h0B4;
  localparam offset_t OFS_ASSIGN_STATUS = 12'h0B8;
  localparam offset_t OFS_POOL_CTRL = 12'h0C0;
  localparam offset_t OFS_POOL_CFG_LAST = 12'h0CC;
  localparam offset_t OFS_POOL_EVENT = 12'h0D0;
  localparam offset_t OFS_POOL_STATUS_LAST = 12'h0DC;
  localparam offset_t OFS_LIST_LIMIT = 12'h200;
  localparam offset_t OFS_LIST_CLEAR = 12'h204;
  localparam offset_t OFS_LIST_POS01 = 12'h208;
  localparam offset_t OFS_LIST_POS23 = 12'h20C;
  localparam offset_t OFS_LIST_PUSH = 12'h210;
  localparam offset_t OFS_LIST_STATUS = 12'h214;
  localparam offset_t OFS_LIST_XFER = 12'h218;
  localparam offset_t OFS_LIST_HOLDER = 12'h21C;
  localparam offset_t OFS_SELECT = 12'h220;
  localparam offset_t OFS_SELECT_STATUS = 12'h224;
  localparam offset_t OFS_SELECT_EVENT = 12'h228;
  localparam offset_t OFS_SELECT_CYCLES = 12'h22C;
  localparam offset_t OFS_SELECT_MASK = 12'h230;
  localparam offset_t OFS_SELECT_MASK_LAST = 12'h23C;
  localparam offset_t OFS_MARCH_CTRL = 12'h240;
  localparam offset_t OFS_MARCH_BACKGROUND_LO = 12'h244;
  localparam offset_t OFS_MARCH_BACKGROUND_HI = 12'h248;
  localparam offset_t OFS_MARCH_REGION = 12'h24C;
  localparam offset_t OFS_MARCH_START = 12'h250;
  localparam offset_t OFS_MARCH_STATUS = 12'h254;
  localparam offset_t OFS_MARCH_FAIL_WORDS = 12'h258;
  localparam offset_t OFS_MARCH_CYCLES = 12'h25C;
  localparam offset_t OFS_MARCH_ELEMENT = 12'h260;
  localparam offset_t OFS_MARCH_ELEMENT_LAST = 12'h27C;
  localparam offset_t OFS_BOOT_CTRL = 12'h280;
  localparam offset_t OFS_BOOT_RANGE = 12'h284;
  localparam offset_t OFS_BOOT_START = 12'h288;
  localparam offset_t OFS_BOOT_STATUS = 12'h28C;
  localparam offset_t OFS_BOOT_COUNT = 12'h290;
  localparam offset_t OFS_BOOT_CYCLES = 12'h294;
  localparam offset_t OFS_MIGRATE = 12'h2A0;
  localparam offset_t OFS_MIGRATE_STATUS = 12'h2A4;
  localparam offset_t OFS_INTAKE_STATUS = 12'h2B0;
  localparam offset_t OFS_INTAKE_COUNT = 12'h2B4;
  localparam offset_t OFS_LIST_AREA = 12'h2B8;

  // Decode
  offset_t                            offset;
  logic                               hit;
  logic                               writable;
  logic                               write_ok;
  word_t                              rdata;
  logic                               wr_mask;
  logic                               wr_slot;
  logic                               wr_assign;
  logic                               wr_limit;
  logic                               wr_clear;
  logic                               wr_pos01;
  logic                               wr_pos23;
  logic                               wr_push;
  logic                               wr_select;
  logic                               wr_event;
  logic                               wr_march_ctrl;
  logic                               wr_march_background_lo;
  logic                               wr_march_background_hi;
  logic                               wr_march_region;
  logic                               wr_march_start;
  logic                               wr_march_element;
  logic                               wr_pool_ctrl;
  logic                               wr_pool_cfg;
  logic                               wr_pool_event;
  logic                               wr_boot_ctrl;
  logic                               wr_boot_range;
  logic                               wr_boot_start;
  logic                               wr_xfer;
  logic                               wr_migrate;
  logic                               wr_intake_count;
  logic           [ELEMENT_IDX_W-1:0] march_element_idx;
  profile_id_t                        mask_profile;
  logic           [              1:0] mask_word;
  logic           [              1:0] pool_index;
  pool_cfg_t      [    NUM_POOLS-1:0] pool_candidate;
  logic                               march_cfg_ok;
  logic                               boot_start_ok;
  logic                               mask_free;
  logic                               mask_ok;
  logic                               assign_ok;
  logic                               select_ok;
  logic                               request_write;
  logic                               migrate_ok;
  profile_id_t                        migrate_profile;
  area_quarters_t                     area_quarters;

  function automatic logic march_cfg_valid(input logic [ELEMENT_IDX_W:0] num_elements,
                                           input march_element_t [MAX_ELEMENTS-1:0] elements);
    logic ok;
    ok = (32'(num_elements) <= MAX_ELEMENTS);
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      if (e < 32'(num_elements)) begin
        if (elements[e].num_ops == '0 || 32'(elements[e].num_ops) > MAX_OPS) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  assign offset = reg_req_i.addr;
  assign migrate_profile = profile_id_t'(reg_req_i.wdata[MIGRATE_PROFILE_LSB+:$bits(profile_id_t)]);
  assign area_quarters = list_area_quarters(list_limit_i);
  assign pool_index = offset[3:2];
  assign march_element_idx = offset[4:2];
  assign mask_profile = profile_id_t'(offset[6:4]);
  assign mask_word = offset[3:2];
  assign march_cfg_ok = march_cfg_valid(march_num_elements_i, march_elements_i);

  // Check a pool write against the other pools and the carve-out
  always_comb begin
    pool_candidate = pool_cfg_i;
    if (offset >= OFS_POOL_CTRL && offset <= OFS_POOL_CFG_LAST && pool_index != '0) begin
      pool_candidate[pool_index-1] = '{
          base: reg_req_i.wdata[QUARTER_W-1:0],
          size: reg_req_i.wdata[POOL_SIZE_LSB+:POOL_SIZE_W]
      };
    end
  end

  // A boot flow needs a step, PCs that the build has, an ascending range and a valid march
  assign boot_start_ok = (boot_steps_i != '0) && (boot_pc_mask_i != '0) &&
      ((32'(boot_pc_mask_i) >> NUM_PCS) == 0) && (boot_first_i <= boot_last_i) &&
      (!boot_steps_i.march || march_cfg_ok) && !busy_i && !march_busy_i && !fill_busy_i && !xfer_busy_i &&
      !online_busy_i;

  // Rules of the writes that act in their own cycle
  assign mask_free = (32'(mask_profile) >= FIRST_FREE) && (32'(mask_profile) <= LAST_FREE);
  assign mask_ok = !profile_busy_i[mask_profile] && !busy_i;
  assign assign_ok = !busy_i && !online_busy_i && (32'(reg_req_i.wdata[ASSIGN_PC_LSB+:PC_W]) < NUM_PCS);
  assign select_ok = !busy_i && list_free_i && (32'(reg_req_i.wdata[SELECT_PC_LSB+:PC_W]) < NUM_PCS);
  assign migrate_ok = list_free_i && !busy_i && !inval_busy_i &&
      (32'(reg_req_i.wdata[MIGRATE_PC_LSB+:PC_W]) < NUM_PCS) &&
      profile_busy_i[migrate_profile] && (pools_enable_i || profile_class_i[migrate_profile] == '0);

  // Decode the window and check the write rules
  always_comb begin
    hit = (offset[1:0] == 2'b00);
    writable = 1'b0;
    write_ok = 1'b1;
    rdata = '0;
    wr_mask = 1'b0;
    wr_slot = 1'b0;
    wr_assign = 1'b0;
    wr_limit = 1'b0;
    wr_clear = 1'b0;
    wr_pos01 = 1'b0;
    wr_pos23 = 1'b0;
    wr_push = 1'b0;
    wr_select = 1'b0;
    wr_event = 1'b0;
    wr_march_ctrl = 1'b0;
    wr_march_background_lo = 1'b0;
    wr_march_background_hi = 1'b0;
    wr_march_region = 1'b0;
    wr_march_start = 1'b0;
    wr_march_element = 1'b0;
    wr_pool_ctrl = 1'b0;
    wr_pool_cfg = 1'b0;
    wr_pool_event = 1'b0;
    wr_boot_ctrl = 1'b0;
    wr_boot_range = 1'b0;
    wr_boot_start = 1'b0;
    wr_xfer = 1'b0;
    wr_migrate = 1'b0;
    wr_intake_count = 1'b0;

    if (offset <= OFS_PROFILE_LAST) begin
      rdata = profile_mask_i[mask_profile][REG_W*mask_word+:REG_W];
      writable = mask_free;
      write_ok = mask_ok;
      wr_mask = 1'b1;
    end else if (offset >= OFS_REFCOUNT && offset <= OFS_REFCOUNT_LAST) begin
      rdata = REG_W'(refcount_i[offset[4:2]]);
    end else if (offset >= OFS_POOL_CTRL && offset <= OFS_POOL_CFG_LAST) begin
      writable = 1'b1;
      if (pool_index == '0) begin
        rdata[0] = pools_enable_i;
        write_ok = !busy_i && !online_busy_i && !inval_busy_i &&
            (!reg_req_i.wdata[0] || pools_fit(pool_cfg_i, carve_k_i, area_quarters));
        wr_pool_ctrl = 1'b1;
      end else begin
        rdata[QUARTER_W-1:0] = pool_cfg_i[pool_index-1].base;
        rdata[POOL_SIZE_LSB+:POOL_SIZE_W] = pool_cfg_i[pool_index-1].size;
        write_ok = !busy_i && !online_busy_i && !inval_busy_i && !pools_enable_i &&
            pool_fits(pool_candidate, 32'(pool_index) - 1, carve_k_i, area_quarters);
        wr_pool_cfg = 1'b1;
      end
    end else if (offset >= OFS_POOL_EVENT && offset <= OFS_POOL_STATUS_LAST) begin
      if (pool_index == '0) begin
        rdata[NUM_POOLS-1:0] = pool_exhausted_flags_i;
        rdata[POOL_LOST_LSB+:NUM_POOLS] = pool_lost_flags_i;
        writable = 1'b1;
        wr_pool_event = 1'b1;
      end else begin
        rdata[POOL_SIZE_W-1:0] = pool_available_i[pool_index-1];
        rdata[POOL_QUEUED_LSB+:POOL_SIZE_W] = pool_queued_i[pool_index-1];
      end
    end else if (offset >= OFS_SELECT_MASK && offset <= OFS_SELECT_MASK_LAST) begin
      rdata = select_mask_i[REG_W*offset[3:2]+:REG_W];
    end else if (offset >= OFS_MARCH_ELEMENT && offset <= OFS_MARCH_ELEMENT_LAST) begin
      rdata[0] = march_elements_i[march_element_idx].dir;
      rdata[ELEMENT_NUM_OPS_LSB+:OP_IDX_W] = march_elements_i[march_element_idx].num_ops;
      rdata[ELEMENT_OPS_LSB+:2*MAX_OPS] = march_elements_i[march_element_idx].ops;
      writable = 1'b1;
      write_ok = !march_busy_i;
      wr_march_element = 1'b1;
    end else begin
      case (offset)
        OFS_BUSY: rdata = REG_W'(profile_busy_i);
        OFS_ASSIGN_SLOT: begin
          rdata = REG_W'(assign_slot_i);
          writable = 1'b1;
          wr_slot = 1'b1;
        end
        OFS_ASSIGN: begin
          rdata = assign_word_i;
          writable = 1'b1;
          write_ok = assign_ok;
          wr_assign = 1'b1;
        end
        OFS_ASSIGN_STATUS: begin
          rdata[0] = busy_i;
          rdata[ASSIGN_INVALIDATE_BIT] = inval_busy_i;
        end
        OFS_LIST_LIMIT: begin
          rdata = REG_W'(list_limit_i);
          writable = 1'b1;
          write_ok = list_free_i && list_count_i == '0 && reg_req_i.wdata != '0 &&
              reg_req_i.wdata <= LIST_DEPTH && (!pools_enable_i ||
              pools_fit(pool_cfg_i, carve_k_i, list_area_quarters(list_count_t'(reg_req_i.wdata))));
          wr_limit = 1'b1;
        end
        OFS_LIST_CLEAR: begin
          writable = 1'b1;
          write_ok = list_free_i;
          wr_clear = reg_req_i.wdata[0];
        end
        OFS_LIST_POS01: begin
          rdata = {7'd0, list_pos_i[1], 7'd0, list_pos_i[0]};
          writable = 1'b1;
          wr_pos01 = 1'b1;
        end
        OFS_LIST_POS23: begin
          rdata = {7'd0, list_pos_i[3], 7'd0, list_pos_i[2]};
          writable = 1'b1;
          wr_pos23 = 1'b1;
        end
        OFS_LIST_PUSH: begin
          rdata = push_word_i;
          writable = 1'b1;
          write_ok = list_free_i && record_well_formed(push_rec_i.count, push_rec_i.pos);
          wr_push = 1'b1;
        end
        OFS_LIST_STATUS: begin
          rdata = REG_W'(list_count_i);
          rdata[LIST_OVERFLOW_BIT] = list_overflow_i;
        end
        OFS_LIST_XFER: begin
          rdata = xfer_word_i;
          writable = 1'b1;
          write_ok = list_free_i && !busy_i && (32'(reg_req_i.wdata[XFER_PC_LSB+:PC_W]) < NUM_PCS);
          wr_xfer = 1'b1;
        end
        OFS_LIST_HOLDER: begin
          rdata[REGION_W-1:0] = holder_region_i;
          rdata[XFER_PC_LSB+:PC_W] = holder_pc_i;
          rdata[XFER_LOAD_BIT] = holder_valid_i;
          rdata[HOLDER_BUSY_BIT] = xfer_busy_i;
          rdata[HOLDER_ERROR_BIT] = load_error_i;
        end
        OFS_LIST_AREA: begin
          rdata[AREA_QUARTERS_W-1:0] = area_quarters;
          rdata[AREA_COLUMNS_LSB+:LIST_COL_W+1] = (LIST_COL_W + 1)'(1) <<
              list_columns_log(list_limit_i);
        end
        OFS_MIGRATE: begin
          rdata[REGION_W-1:0] = order_region_i;
          rdata[MIGRATE_PC_LSB+:PC_W] = order_pc_i;
          rdata[MIGRATE_PROFILE_LSB+:$bits(profile_id_t)] = order_new_i;
          writable = 1'b1;
          write_ok = migrate_ok;
          wr_migrate = 1'b1;
        end
        OFS_MIGRATE_STATUS: begin
          rdata[0] = migrate_busy_i;
          rdata[MIGRATE_SWITCHED_BIT] = migrate_switched_i;
          rdata[MIGRATE_NO_SLOT_BIT] = migrate_no_slot_i;
          rdata[MIGRATE_SAME_BIT] = migrate_same_i;
          rdata[MIGRATE_RECORD_BIT] = migrate_from_record_i;
          rdata[MIGRATE_OLD_LSB+:$bits(profile_id_t)] = order_old_i;
          rdata[MIGRATE_SLOT_LSB+:SLOT_ID_W] = order_slot_i;
        end
        OFS_INTAKE_STATUS: begin
          rdata[0] = intake_busy_i;
          rdata[1] = intake_merged_i;
          rdata[2] = intake_failed_i;
          rdata[3] = intake_ordered_i;
        end
        OFS_INTAKE_COUNT: begin
          rdata[INTAKE_COUNT_W-1:0] = intake_records_i;
          rdata[INTAKE_FAILED_LSB+:INTAKE_COUNT_W] = intake_failed_count_i;
          writable = 1'b1;
          wr_intake_count = 1'b1;
        end
        OFS_SELECT: begin
          rdata[REGION_W-1:0] = select_region_i;
          rdata[SELECT_PC_LSB+:PC_W] = select_pc_i;
          rdata[SELECT_CURRENT_BIT] = select_current_i;
          writable = 1'b1;
          write_ok = select_ok;
          wr_select = 1'b1;
        end
        OFS_SELECT_STATUS: begin
          rdata[0] = select_busy_i;
          rdata[STATUS_OUTCOME_LSB+:$bits(select_outcome_e)] = select_outcome_i;
          rdata[STATUS_PROFILE_LSB+:$bits(profile_id_t)] = select_profile_i;
          rdata[STATUS_INSTALLED_BIT] = select_install_i;
          rdata[STATUS_NO_SLOT_BIT] = select_no_slot_i;
          rdata[STATUS_FOLDED_LSB+:FOLD_COUNT_W] = select_folded_i;
        end
        OFS_SELECT_EVENT: begin
          rdata = REG_W'(event_flags_i);
          writable = 1'b1;
          wr_event = 1'b1;
        end
        OFS_SELECT_CYCLES: rdata = select_cycles_i;
        OFS_MARCH_CTRL: begin
          rdata[ELEMENT_IDX_W:0] = march_num_elements_i;
          rdata[LAST_BLOCK_LSB+:BLOCK_W] = march_last_block_i;
          writable = 1'b1;
          write_ok = !march_busy_i;
          wr_march_ctrl = 1'b1;
        end
        OFS_MARCH_BACKGROUND_LO: begin
          rdata = march_background_i[REG_W-1:0];
          writable = 1'b1;
          write_ok = !march_busy_i;
          wr_march_background_lo = 1'b1;
        end
        OFS_MARCH_BACKGROUND_HI: begin
          rdata = march_background_i[BACKGROUND_W-1:REG_W];
          writable = 1'b1;
          write_ok = !march_busy_i;
          wr_march_background_hi = 1'b1;
        end
        OFS_MARCH_REGION: begin
          rdata[REGION_W-1:0] = march_region_i;
          rdata[MARCH_PC_LSB+:PC_W] = march_pc_i;
          writable = 1'b1;
          write_ok = !march_busy_i && (32'(reg_req_i.wdata[MARCH_PC_LSB+:PC_W]) < NUM_PCS);
          wr_march_region = 1'b1;
        end
        OFS_MARCH_START: begin
          writable = 1'b1;
          write_ok = list_free_i && march_cfg_ok;
          wr_march_start = reg_req_i.wdata[0];
        end
        OFS_MARCH_STATUS: begin
          rdata[0] = march_busy_i;
          rdata[MARCH_DONE_BIT] = march_done_i;
          rdata[MARCH_OVERFLOW_BIT] = march_overflow_i;
        end
        OFS_MARCH_FAIL_WORDS: rdata = REG_W'(march_fail_words_i);
        OFS_MARCH_CYCLES: rdata = march_cycles_i;
        OFS_BOOT_CTRL: begin
          rdata[2:0] = {boot_steps_i.fill, boot_steps_i.select, boot_steps_i.march};
          rdata[BOOT_PC_MASK_LSB+:MAX_PCS] = boot_pc_mask_i;
          writable = 1'b1;
          wr_boot_ctrl = 1'b1;
        end
        OFS_BOOT_RANGE: begin
          rdata[REGION_W-1:0] = boot_first_i;
          rdata[BOOT_LAST_LSB+:REGION_W] = boot_last_i;
          writable = 1'b1;
          wr_boot_range = 1'b1;
        end
        OFS_BOOT_START: begin
          writable = 1'b1;
          write_ok = boot_start_ok;
          wr_boot_start = reg_req_i.wdata[0];
        end
        OFS_BOOT_STATUS: begin
          rdata[0] = boot_busy_i;
          rdata[BOOT_DONE_BIT] = boot_done_i;
          rdata[BOOT_STEP_LSB+:$bits(boot_step_e)] = boot_step_i;
          rdata[BOOT_PC_LSB+:PC_W] = boot_pc_i;
          rdata[BOOT_REGION_LSB+:REGION_W] = boot_region_i;
        end
        OFS_BOOT_COUNT: rdata = REG_W'(boot_count_i);
        OFS_BOOT_CYCLES: rdata = boot_cycles_i;
        default: hit = 1'b0;
      endcase
    end

    // Only the event registers take writes while the boot flow runs
    if (boot_busy_i) write_ok = write_ok && (wr_event || wr_pool_event);
  end

  assign hit_o = hit;
  assign writable_o = writable;
  assign write_ok_o = write_ok;
  assign rdata_o = rdata;
  assign wr_mask_o = wr_mask;
  assign wr_slot_o = wr_slot;
  assign wr_assign_o = wr_assign;
  assign wr_limit_o = wr_limit;
  assign wr_clear_o = wr_clear;
  assign wr_pos01_o = wr_pos01;
  assign wr_pos23_o = wr_pos23;
  assign wr_push_o = wr_push;
  assign wr_select_o = wr_select;
  assign wr_event_o = wr_event;
  assign wr_march_ctrl_o = wr_march_ctrl;
  assign wr_march_background_lo_o = wr_march_background_lo;
  assign wr_march_background_hi_o = wr_march_background_hi;
  assign wr_march_region_o = wr_march_region;
  assign wr_march_start_o = wr_march_start;
  assign wr_march_element_o = wr_march_element;
  assign wr_pool_ctrl_o = wr_pool_ctrl;
  assign wr_pool_cfg_o = wr_pool_cfg;
  assign wr_pool_event_o = wr_pool_event;
  assign wr_boot_ctrl_o = wr_boot_ctrl;
  assign wr_boot_range_o = wr_boot_range;
  assign wr_boot_start_o = wr_boot_start;
  assign wr_xfer_o = wr_xfer;
  assign wr_migrate_o = wr_migrate;
  assign wr_intake_count_o = wr_intake_count;
  assign march_element_idx_o = march_element_idx;
  assign mask_profile_o = mask_profile;
  assign mask_word_o = mask_word;
  assign pool_index_o = pool_index;

  // Decode the writes whose commands leave in the request cycle flat, apart from the chain above. An
  // assignment, a refused selection and an order for a region already on its profile end within a few
  // cycles, so a command one cycle later would still be busy at the next transfer. A later mask write
  // could land on a profile that a region took meanwhile.
  assign request_write = reg_req_i.valid && reg_req_i.write && !boot_busy_i;
  assign mask_write_o = request_write && (offset[1:0] == 2'b00) && (offset <= OFS_PROFILE_LAST) && mask_free &&
      mask_ok;
  assign assign_write_o = request_write && (offset == OFS_ASSIGN) && assign_ok;
  assign select_write_o = request_write && (offset == OFS_SELECT) && select_ok;
  assign migrate_write_o = request_write && (offset == OFS_MIGRATE) && migrate_ok;

  `LK_ASSERT(OneWriteTarget,
             $onehot0({wr_mask, wr_slot, wr_assign, wr_limit, wr_clear, wr_pos01, wr_pos23,
                       wr_push, wr_select, wr_event, wr_march_ctrl, wr_march_background_lo,
                       wr_march_background_hi, wr_march_region, wr_march_start, wr_march_element,
                       wr_pool_ctrl, wr_pool_cfg, wr_pool_event, wr_boot_ctrl, wr_boot_range,
                       wr_boot_start, wr_xfer, wr_migrate, wr_intake_count}))
endmodule
