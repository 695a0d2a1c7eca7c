// Defect window decode and settings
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

  // ASSIGN fields
  localparam int unsigned ASSIGN_PC_LSB = 16;
  localparam int unsigned ASSIGN_PROFILE_LSB = 24;
  localparam word_t ASSIGN_FIELDS = 32'h0707_03FF;
  localparam int unsigned ASSIGN_INVALIDATE_BIT = 1;

  // Pool fields
  localparam int unsigned POOL_SIZE_LSB = 16;
  localparam int unsigned POOL_LOST_LSB = 4;
  localparam int unsigned POOL_QUEUED_LSB = 16;

  // List and selection fields
  localparam int unsigned POS_HIGH_LSB = 16;
  localparam int unsigned PUSH_COUNT_LSB = 16;
  localparam int unsigned LIST_OVERFLOW_BIT = 16;
  localparam int unsigned SELECT_PC_LSB = 16;
  localparam int unsigned SELECT_CURRENT_BIT = 24;
  localparam int unsigned STATUS_OUTCOME_LSB = 4;
  localparam int unsigned STATUS_PROFILE_LSB = 8;
  localparam int unsigned STATUS_INSTALLED_BIT = 12;
  localparam int unsigned STATUS_NO_SLOT_BIT = 13;
  localparam int unsigned STATUS_FOLDED_LSB = 16;
  localparam word_t PUSH_FIELDS = 32'h0007_7FFF;

  // March fields
  localparam int unsigned LAST_BLOCK_LSB = 16;
  localparam int unsigned MARCH_PC_LSB = 16;
  localparam int unsigned ELEMENT_NUM_OPS_LSB = 4;
  localparam int unsigned ELEMENT_OPS_LSB = 8;
  localparam int unsigned MARCH_DONE_BIT = 1;
  localparam int unsigned MARCH_OVERFLOW_BIT = 2;

  // List transfer, holder and area fields
  localparam int unsigned XFER_PC_LSB = 16;
  localparam int unsigned XFER_LOAD_BIT = 24;
  localparam int unsigned HOLDER_BUSY_BIT = 25;
  localparam int unsigned HOLDER_ERROR_BIT = 26;
  localparam int unsigned AREA_COLUMNS_LSB = 16;
  localparam word_t XFER_FIELDS = 32'h0107_03FF;

  // Migration and intake fields
  localparam int unsigned MIGRATE_PC_LSB = 16;
  localparam int unsigned MIGRATE_PROFILE_LSB = 24;
  localparam int unsigned MIGRATE_SWITCHED_BIT = 1;
  localparam int unsigned MIGRATE_NO_SLOT_BIT = 2;
  localparam int unsigned MIGRATE_SAME_BIT = 3;
  localparam int unsigned MIGRATE_RECORD_BIT = 4;
  localparam int unsigned MIGRATE_OLD_LSB = 8;
  localparam int unsigned MIGRATE_SLOT_LSB = 16;
  localparam int unsigned INTAKE_FAILED_LSB = 16;
  localparam int unsigned COUNTER_W = 16;

  // Boot fields
  localparam int unsigned BOOT_PC_MASK_LSB = 8;
  localparam int unsigned BOOT_LAST_LSB = 16;
  localparam int unsigned BOOT_DONE_BIT = 1;
  localparam int unsigned BOOT_STEP_LSB = 4;
  localparam int unsigned BOOT_PC_LSB = 8;
  localparam int unsigned BOOT_REGION_LSB = 16;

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
  offset_t                                offset;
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
  pool_cfg_t      [        NUM_POOLS-1:0] pool_candidate;
  logic           [        NUM_POOLS-1:0] pool_clear;
  erasure_rec_t                           push_rec;
  march_cfg_t                             march_cfg;
  logic                                   march_cfg_ok;
  logic                                   boot_start_ok;
  logic                                   wr_xfer;
  logic                                   wr_migrate;
  logic                                   wr_intake_count;
  logic                                   online_busy;
  logic                                   list_free;
  profile_id_t                            migrate_profile;
  area_quarters_t                         area_quarters;
  logic           [        COUNTER_W-1:0] intake_records_q;
  logic           [        COUNTER_W-1:0] intake_failed_q;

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
  assign reg_write = reg_req_i.valid && reg_req_i.write;
  assign busy = assign_busy_i || select_busy_i;
  assign online_busy = intake_busy_i || migrate_busy_i;
  assign list_free = !select_busy_i && !march_busy_i && !xfer_busy_i && !online_busy;
  assign migrate_profile = profile_id_t'(reg_req_i.wdata[MIGRATE_PROFILE_LSB+:$bits(profile_id_t)]);
  assign area_quarters = list_area_quarters(list_limit_q);
  assign pool_index = offset[3:2];
  assign march_element_idx = offset[4:2];
  assign mask_profile = profile_id_t'(offset[6:4]);
  assign mask_word = offset[3:2];

  // Form the pushed record, with positions past the count cleared
  always_comb begin
    push_rec.word  = reg_req_i.wdata[WORD_OFS_W-1:0];
    push_rec.count = reg_req_i.wdata[PUSH_COUNT_LSB+:ERASURE_COUNT_W];
    for (int unsigned k = 0; k < REC_POS; k++) begin
      push_rec.pos[k] = (32'(push_rec.count) > k) ? list_pos_q[k] : '0;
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

  assign march_cfg_ok = march_cfg_valid(march_num_elements_q, march_elements_q);

  // Check a pool write against the other pools and the carve-out
  always_comb begin
    pool_candidate = pool_cfg_q;
    if (offset >= OFS_POOL_CTRL && offset <= OFS_POOL_CFG_LAST && pool_index != '0) begin
      pool_candidate[pool_index-1] = '{
          base: reg_req_i.wdata[QUARTER_W-1:0],
          size: reg_req_i.wdata[POOL_SIZE_LSB+:POOL_SIZE_W]
      };
    end
  end

  // A boot flow needs a step, PCs that the build has, an ascending range and a valid march
  assign boot_start_ok = (boot_steps_q != '0) && (boot_pc_mask_q != '0) &&
      ((32'(boot_pc_mask_q) >> NUM_PCS) == 0) && (boot_first_q <= boot_last_q) &&
      (!boot_steps_q.march || march_cfg_ok) && !busy && !march_busy_i && !fill_busy_i && !xfer_busy_i &&
      !online_busy;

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
      writable = (32'(mask_profile) >= FIRST_FREE) && (32'(mask_profile) <= LAST_FREE);
      write_ok = !profile_busy_i[mask_profile] && !busy;
      wr_mask = 1'b1;
    end else if (offset >= OFS_REFCOUNT && offset <= OFS_REFCOUNT_LAST) begin
      rdata = REG_W'(refcount_i[offset[4:2]]);
    end else if (offset >= OFS_POOL_CTRL && offset <= OFS_POOL_CFG_LAST) begin
      writable = 1'b1;
      if (pool_index == '0) begin
        rdata[0] = pool_enable_q;
        write_ok = !busy && !online_busy && !inval_busy_i &&
            (!reg_req_i.wdata[0] || pools_fit(pool_cfg_q, carve_k_i, area_quarters));
        wr_pool_ctrl = 1'b1;
      end else begin
        rdata[QUARTER_W-1:0] = pool_cfg_q[pool_index-1].base;
        rdata[POOL_SIZE_LSB+:POOL_SIZE_W] = pool_cfg_q[pool_index-1].size;
        write_ok = !busy && !online_busy && !inval_busy_i && !pool_enable_q &&
            pool_fits(pool_candidate, 32'(pool_index) - 1, carve_k_i, area_quarters);
        wr_pool_cfg = 1'b1;
      end
    end else if (offset >= OFS_POOL_EVENT && offset <= OFS_POOL_STATUS_LAST) begin
      if (pool_index == '0) begin
        rdata[NUM_POOLS-1:0] = pool_exhausted_q;
        rdata[POOL_LOST_LSB+:NUM_POOLS] = pool_lost_q;
        writable = 1'b1;
        wr_pool_event = 1'b1;
      end else begin
        rdata[POOL_SIZE_W-1:0] = pool_available_i[pool_index-1];
        rdata[POOL_QUEUED_LSB+:POOL_SIZE_W] = pool_queued_i[pool_index-1];
      end
    end else if (offset >= OFS_SELECT_MASK && offset <= OFS_SELECT_MASK_LAST) begin
      rdata = select_mask_i[REG_W*offset[3:2]+:REG_W];
    end else if (offset >= OFS_MARCH_ELEMENT && offset <= OFS_MARCH_ELEMENT_LAST) begin
      rdata[0] = march_elements_q[march_element_idx].dir;
      rdata[ELEMENT_NUM_OPS_LSB+:OP_IDX_W] = march_elements_q[march_element_idx].num_ops;
      rdata[ELEMENT_OPS_LSB+:2*MAX_OPS] = march_elements_q[march_element_idx].ops;
      writable = 1'b1;
      write_ok = !march_busy_i;
      wr_march_element = 1'b1;
    end else begin
      case (offset)
        OFS_BUSY: rdata = REG_W'(profile_busy_i);
        OFS_ASSIGN_SLOT: begin
          rdata = REG_W'(assign_slot_q);
          writable = 1'b1;
          wr_slot = 1'b1;
        end
        OFS_ASSIGN: begin
          rdata = assign_q;
          writable = 1'b1;
          write_ok = !busy && !online_busy && (32'(reg_req_i.wdata[ASSIGN_PC_LSB+:PC_W]) < NUM_PCS);
          wr_assign = 1'b1;
        end
        OFS_ASSIGN_STATUS: begin
          rdata[0] = busy;
          rdata[ASSIGN_INVALIDATE_BIT] = inval_busy_i;
        end
        OFS_LIST_LIMIT: begin
          rdata = REG_W'(list_limit_q);
          writable = 1'b1;
          write_ok = list_free && list_count_i == '0 && reg_req_i.wdata != '0 &&
              reg_req_i.wdata <= LIST_DEPTH && (!pool_enable_q ||
              pools_fit(pool_cfg_q, carve_k_i, list_area_quarters(list_count_t'(reg_req_i.wdata))));
          wr_limit = 1'b1;
        end
        OFS_LIST_CLEAR: begin
          writable = 1'b1;
          write_ok = list_free;
          wr_clear = reg_req_i.wdata[0];
        end
        OFS_LIST_POS01: begin
          rdata = {7'd0, list_pos_q[1], 7'd0, list_pos_q[0]};
          writable = 1'b1;
          wr_pos01 = 1'b1;
        end
        OFS_LIST_POS23: begin
          rdata = {7'd0, list_pos_q[3], 7'd0, list_pos_q[2]};
          writable = 1'b1;
          wr_pos23 = 1'b1;
        end
        OFS_LIST_PUSH: begin
          rdata = list_push_q;
          writable = 1'b1;
          write_ok = list_free && record_well_formed(push_rec.count, push_rec.pos);
          wr_push = 1'b1;
        end
        OFS_LIST_STATUS: begin
          rdata = REG_W'(list_count_i);
          rdata[LIST_OVERFLOW_BIT] = list_overflow_i;
        end
        OFS_LIST_XFER: begin
          rdata = xfer_q;
          writable = 1'b1;
          write_ok = list_free && !busy && (32'(reg_req_i.wdata[XFER_PC_LSB+:PC_W]) < NUM_PCS);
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
              list_columns_log(list_limit_q);
        end
        OFS_MIGRATE: begin
          rdata[REGION_W-1:0] = order_region_i;
          rdata[MIGRATE_PC_LSB+:PC_W] = order_pc_i;
          rdata[MIGRATE_PROFILE_LSB+:$bits(profile_id_t)] = order_new_i;
          writable = 1'b1;
          write_ok = list_free && !busy && !inval_busy_i &&
              (32'(reg_req_i.wdata[MIGRATE_PC_LSB+:PC_W]) < NUM_PCS) &&
              profile_busy_i[migrate_profile] && (pool_enable_q || profile_class_i[migrate_profile] == '0);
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
          rdata[COUNTER_W-1:0] = intake_records_q;
          rdata[INTAKE_FAILED_LSB+:COUNTER_W] = intake_failed_q;
          writable = 1'b1;
          wr_intake_count = 1'b1;
        end
        OFS_SELECT: begin
          rdata[REGION_W-1:0] = select_region_i;
          rdata[SELECT_PC_LSB+:PC_W] = select_pc_i;
          rdata[SELECT_CURRENT_BIT] = select_current_i;
          writable = 1'b1;
          write_ok = !busy && list_free && (32'(reg_req_i.wdata[SELECT_PC_LSB+:PC_W]) < NUM_PCS);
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
          rdata = REG_W'(events_q);
          writable = 1'b1;
          wr_event = 1'b1;
        end
        OFS_SELECT_CYCLES: rdata = select_cycles_i;
        OFS_MARCH_CTRL: begin
          rdata[ELEMENT_IDX_W:0] = march_num_elements_q;
          rdata[LAST_BLOCK_LSB+:BLOCK_W] = march_last_block_q;
          writable = 1'b1;
          write_ok = !march_busy_i;
          wr_march_ctrl = 1'b1;
        end
        OFS_MARCH_BACKGROUND_LO: begin
          rdata = march_background_q[REG_W-1:0];
          writable = 1'b1;
          write_ok = !march_busy_i;
          wr_march_background_lo = 1'b1;
        end
        OFS_MARCH_BACKGROUND_HI: begin
          rdata = march_background_q[BACKGROUND_W-1:REG_W];
          writable = 1'b1;
          write_ok = !march_busy_i;
          wr_march_background_hi = 1'b1;
        end
        OFS_MARCH_REGION: begin
          rdata[REGION_W-1:0] = march_region_q;
          rdata[MARCH_PC_LSB+:PC_W] = march_pc_q;
          writable = 1'b1;
          write_ok = !march_busy_i && (32'(reg_req_i.wdata[MARCH_PC_LSB+:PC_W]) < NUM_PCS);
          wr_march_region = 1'b1;
        end
        OFS_MARCH_START: begin
          writable = 1'b1;
          write_ok = list_free && march_cfg_ok;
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
          rdata[2:0] = {boot_steps_q.fill, boot_steps_q.select, boot_steps_q.march};
          rdata[BOOT_PC_MASK_LSB+:MAX_PCS] = boot_pc_mask_q;
          writable = 1'b1;
          wr_boot_ctrl = 1'b1;
        end
        OFS_BOOT_RANGE: begin
          rdata[REGION_W-1:0] = boot_first_q;
          rdata[BOOT_LAST_LSB+:REGION_W] = boot_last_q;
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

  assign accept = reg_write && hit && writable && write_ok;

  for (genvar c = 0; c < NUM_POOLS; c++) begin : g_pool_clear
    assign pool_clear[c] = accept && wr_pool_cfg && (pool_index == 2'(c + 1));
  end


  // Drive the datapath's commands and settings
  assign mask_we_o = accept && wr_mask;
  assign mask_profile_o = mask_profile;
  assign mask_word_o = mask_word;
  assign mask_wdata_o = reg_req_i.wdata;
  assign assign_o = accept && wr_assign;
  assign assign_pc_o = reg_req_i.wdata[ASSIGN_PC_LSB+:PC_W];
  assign assign_region_o = reg_req_i.wdata[REGION_W-1:0];
  assign assign_profile_o = reg_req_i.wdata[ASSIGN_PROFILE_LSB+:$bits(profile_id_t)];
  assign assign_slot_o = assign_slot_q;
  assign list_clear_o = accept && wr_clear;
  assign list_push_o = accept && wr_push;
  assign push_rec_o = push_rec;
  assign list_limit_o = list_limit_q;
  assign select_o = accept && wr_select;
  assign select_pc_o = reg_req_i.wdata[SELECT_PC_LSB+:PC_W];
  assign select_region_o = reg_req_i.wdata[REGION_W-1:0];
  assign select_current_o = reg_req_i.wdata[SELECT_CURRENT_BIT];
  assign march_start_o = accept && wr_march_start;
  assign march_cfg_o = march_cfg;
  assign march_pc_o = march_pc_q;
  assign march_region_o = march_region_q;
  assign boot_start_o = accept && wr_boot_start;
  assign boot_steps_o = boot_steps_q;
  assign boot_pc_mask_o = boot_pc_mask_q;
  assign boot_first_o = boot_first_q;
  assign boot_last_o = boot_last_q;
  assign pools_enable_o = pool_enable_q;
  assign pool_cfg_o = pool_cfg_q;
  assign pool_clear_o = pool_clear;
  assign reg_write_o = reg_write;
  assign xfer_o = accept && wr_xfer;
  assign xfer_load_o = reg_req_i.wdata[XFER_LOAD_BIT];
  assign xfer_pc_o = reg_req_i.wdata[XFER_PC_LSB+:PC_W];
  assign xfer_region_o = reg_req_i.wdata[REGION_W-1:0];
  assign order_o = accept && wr_migrate;
  assign order_pc_o = reg_req_i.wdata[MIGRATE_PC_LSB+:PC_W];
  assign order_region_o = reg_req_i.wdata[REGION_W-1:0];
  assign order_profile_o = migrate_profile;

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
      if (accept && wr_assign) assign_q <= reg_req_i.wdata & ASSIGN_FIELDS;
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
      if (accept && wr_pool_cfg) pool_cfg_q <= pool_candidate;
      if (accept && wr_pool_event) begin
        pool_exhausted_q <= pool_exhausted_q & ~reg_req_i.wdata[NUM_POOLS-1:0];
        pool_lost_q <= pool_lost_q & ~reg_req_i.wdata[POOL_LOST_LSB+:NUM_POOLS];
      end
      if (pool_miss_i != '0) pool_exhausted_q <= pool_exhausted_q | pool_miss_i;
      if (pool_lost_i != '0) pool_lost_q <= pool_lost_q | pool_lost_i;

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
  `LK_ASSERT(OrderStartsIdle, accept && wr_migrate |-> !online_busy && !xfer_busy_i && !busy)
  `LK_ASSERT(ResponseKnown, $past(reg_req_i.valid) |-> !$isunknown(reg_rsp_o))
endmodule
