// Defect window registers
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
  logic            [        SLOT_ID_W-1:0]                 assign_slot_q;
  word_t                                                   assign_q;
  word_t                                                   xfer_q;
  list_count_t                                             list_limit_q;
  position_t       [          REC_POS-1:0]                 list_pos_q;
  word_t                                                   list_push_q;
  logic            [NUM_SELECT_EVENTS-1:0]                 events_q;
  logic            [      ELEMENT_IDX_W:0]                 march_num_elements_q;
  block_t                                                  march_last_block_q;
  logic            [     BACKGROUND_W-1:0]                 march_background_q;
  march_element_t  [     MAX_ELEMENTS-1:0]                 march_elements_q;
  logic            [             PC_W-1:0]                 march_pc_q;
  region_t                                                 march_region_q;
  logic                                                    pool_enable_q;
  pool_cfg_t       [        NUM_POOLS-1:0]                 pool_cfg_q;
  logic            [        NUM_POOLS-1:0]                 pool_exhausted_q;
  logic            [        NUM_POOLS-1:0]                 pool_lost_q;
  boot_steps_t                                             boot_steps_q;
  logic            [          MAX_PCS-1:0]                 boot_pc_mask_q;
  region_t                                                 boot_first_q;
  region_t                                                 boot_last_q;
  reg_rsp_t                                                rsp_q;

  // Decode
  offset_t                                                 offset;
  logic                                                    reg_write;
  logic                                                    busy;
  logic                                                    hit;
  logic                                                    writable;
  logic                                                    write_ok;
  logic                                                    accept;
  word_t                                                   rdata;
  logic                                                    wr_mask;
  logic                                                    wr_slot;
  logic                                                    wr_assign;
  logic                                                    wr_limit;
  logic                                                    wr_clear;
  logic                                                    wr_pos01;
  logic                                                    wr_pos23;
  logic                                                    wr_push;
  logic                                                    wr_select;
  logic                                                    wr_event;
  logic                                                    wr_march_ctrl;
  logic                                                    wr_march_background_lo;
  logic                                                    wr_march_background_hi;
  logic                                                    wr_march_region;
  logic                                                    wr_march_start;
  logic                                                    wr_march_element;
  logic                                                    wr_pool_ctrl;
  logic                                                    wr_pool_cfg;
  logic                                                    wr_pool_event;
  logic                                                    wr_boot_ctrl;
  logic                                                    wr_boot_range;
  logic                                                    wr_boot_start;
  logic            [    ELEMENT_IDX_W-1:0]                 march_element_idx;
  profile_id_t                                             mask_profile;
  logic            [                  1:0]                 mask_word;
  logic            [                  1:0]                 pool_index;
  pool_cfg_t       [        NUM_POOLS-1:0]                 pool_candidate;
  logic            [        NUM_POOLS-1:0]                 pool_clear;
  erasure_rec_t                                            push_rec;
  march_cfg_t                                              march_cfg;
  logic                                                    march_cfg_ok;
  logic                                                    boot_start_ok;
  logic                                                    wr_xfer;
  logic                                                    wr_migrate;
  logic                                                    wr_intake_count;
  logic                                                    online_busy;
  logic                                                    inval_busy;
  logic                                                    list_free;
  profile_id_t                                             migrate_profile;
  area_quarters_t                                          area_quarters;
  logic            [        COUNTER_W-1:0]                 intake_records_q;
  logic            [        COUNTER_W-1:0]                 intake_failed_q;

  // State of the datapath
  logic            [     NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount;
  logic                                                    assign_busy;
  logic                                                    select_busy;
  logic                                                    march_busy;
  logic                                                    fill_busy;
  list_count_t                                             list_count;
  logic                                                    list_overflow;
  logic            [             PC_W-1:0]                 select_pc;
  region_t                                                 select_region;
  logic                                                    select_current;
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
  slot_class_t     [     NUM_PROFILES-1:0]                 profile_class;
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
  logic            [             PC_W-1:0]                 order_pc;
  region_t                                                 order_region;
  profile_id_t                                             order_old;
  profile_id_t                                             order_new;
  logic            [        SLOT_ID_W-1:0]                 order_slot;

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
  assign busy = assign_busy || select_busy;
  assign online_busy = intake_busy || migrate_busy;
  assign list_free = !select_busy && !march_busy && !xfer_busy && !online_busy;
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
      (!boot_steps_q.march || march_cfg_ok) && !busy && !march_busy && !fill_busy && !xfer_busy &&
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
      rdata = profile_mask_o[mask_profile][REG_W*mask_word+:REG_W];
      writable = (32'(mask_profile) >= FIRST_FREE) && (32'(mask_profile) <= LAST_FREE);
      write_ok = !profile_busy_o[mask_profile] && !busy;
      wr_mask = 1'b1;
    end else if (offset >= OFS_REFCOUNT && offset <= OFS_REFCOUNT_LAST) begin
      rdata = REG_W'(refcount[offset[4:2]]);
    end else if (offset >= OFS_POOL_CTRL && offset <= OFS_POOL_CFG_LAST) begin
      writable = 1'b1;
      if (pool_index == '0) begin
        rdata[0] = pool_enable_q;
        write_ok = !busy && !online_busy && !inval_busy &&
            (!reg_req_i.wdata[0] || pools_fit(pool_cfg_q, carve_k_i, area_quarters));
        wr_pool_ctrl = 1'b1;
      end else begin
        rdata[QUARTER_W-1:0] = pool_cfg_q[pool_index-1].base;
        rdata[POOL_SIZE_LSB+:POOL_SIZE_W] = pool_cfg_q[pool_index-1].size;
        write_ok = !busy && !online_busy && !inval_busy && !pool_enable_q &&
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
        rdata[POOL_SIZE_W-1:0] = pool_available[pool_index-1];
        rdata[POOL_QUEUED_LSB+:POOL_SIZE_W] = pool_queued[pool_index-1];
      end
    end else if (offset >= OFS_SELECT_MASK && offset <= OFS_SELECT_MASK_LAST) begin
      rdata = select_mask[REG_W*offset[3:2]+:REG_W];
    end else if (offset >= OFS_MARCH_ELEMENT && offset <= OFS_MARCH_ELEMENT_LAST) begin
      rdata[0] = march_elements_q[march_element_idx].dir;
      rdata[ELEMENT_NUM_OPS_LSB+:OP_IDX_W] = march_elements_q[march_element_idx].num_ops;
      rdata[ELEMENT_OPS_LSB+:2*MAX_OPS] = march_elements_q[march_element_idx].ops;
      writable = 1'b1;
      write_ok = !march_busy;
      wr_march_element = 1'b1;
    end else begin
      case (offset)
        OFS_BUSY: rdata = REG_W'(profile_busy_o);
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
          rdata[ASSIGN_INVALIDATE_BIT] = inval_busy;
        end
        OFS_LIST_LIMIT: begin
          rdata = REG_W'(list_limit_q);
          writable = 1'b1;
          write_ok = list_free && list_count == '0 && reg_req_i.wdata != '0 &&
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
          rdata = REG_W'(list_count);
          rdata[LIST_OVERFLOW_BIT] = list_overflow;
        end
        OFS_LIST_XFER: begin
          rdata = xfer_q;
          writable = 1'b1;
          write_ok = list_free && !busy && (32'(reg_req_i.wdata[XFER_PC_LSB+:PC_W]) < NUM_PCS);
          wr_xfer = 1'b1;
        end
        OFS_LIST_HOLDER: begin
          rdata[REGION_W-1:0] = holder_region;
          rdata[XFER_PC_LSB+:PC_W] = holder_pc;
          rdata[XFER_LOAD_BIT] = holder_valid;
          rdata[HOLDER_BUSY_BIT] = xfer_busy;
          rdata[HOLDER_ERROR_BIT] = load_error;
        end
        OFS_LIST_AREA: begin
          rdata[AREA_QUARTERS_W-1:0] = area_quarters;
          rdata[AREA_COLUMNS_LSB+:LIST_COL_W+1] = (LIST_COL_W + 1)'(1) <<
              list_columns_log(list_limit_q);
        end
        OFS_MIGRATE: begin
          rdata[REGION_W-1:0] = order_region;
          rdata[MIGRATE_PC_LSB+:PC_W] = order_pc;
          rdata[MIGRATE_PROFILE_LSB+:$bits(profile_id_t)] = order_new;
          writable = 1'b1;
          write_ok = list_free && !busy && !inval_busy &&
              (32'(reg_req_i.wdata[MIGRATE_PC_LSB+:PC_W]) < NUM_PCS) &&
              profile_busy_o[migrate_profile] && (pool_enable_q || profile_class[migrate_profile] == '0);
          wr_migrate = 1'b1;
        end
        OFS_MIGRATE_STATUS: begin
          rdata[0] = migrate_busy;
          rdata[MIGRATE_SWITCHED_BIT] = migrate_switched;
          rdata[MIGRATE_NO_SLOT_BIT] = migrate_no_slot;
          rdata[MIGRATE_SAME_BIT] = migrate_same;
          rdata[MIGRATE_RECORD_BIT] = migrate_from_record;
          rdata[MIGRATE_OLD_LSB+:$bits(profile_id_t)] = order_old;
          rdata[MIGRATE_SLOT_LSB+:SLOT_ID_W] = order_slot;
        end
        OFS_INTAKE_STATUS: begin
          rdata[0] = intake_busy;
          rdata[1] = intake_merged;
          rdata[2] = intake_failed;
          rdata[3] = intake_ordered;
        end
        OFS_INTAKE_COUNT: begin
          rdata[COUNTER_W-1:0] = intake_records_q;
          rdata[INTAKE_FAILED_LSB+:COUNTER_W] = intake_failed_q;
          writable = 1'b1;
          wr_intake_count = 1'b1;
        end
        OFS_SELECT: begin
          rdata[REGION_W-1:0] = select_region;
          rdata[SELECT_PC_LSB+:PC_W] = select_pc;
          rdata[SELECT_CURRENT_BIT] = select_current;
          writable = 1'b1;
          write_ok = !busy && list_free && (32'(reg_req_i.wdata[SELECT_PC_LSB+:PC_W]) < NUM_PCS);
          wr_select = 1'b1;
        end
        OFS_SELECT_STATUS: begin
          rdata[0] = select_busy;
          rdata[STATUS_OUTCOME_LSB+:$bits(select_outcome_e)] = select_outcome;
          rdata[STATUS_PROFILE_LSB+:$bits(profile_id_t)] = select_profile;
          rdata[STATUS_INSTALLED_BIT] = select_install;
          rdata[STATUS_NO_SLOT_BIT] = select_no_slot;
          rdata[STATUS_FOLDED_LSB+:FOLD_COUNT_W] = select_folded;
        end
        OFS_SELECT_EVENT: begin
          rdata = REG_W'(events_q);
          writable = 1'b1;
          wr_event = 1'b1;
        end
        OFS_SELECT_CYCLES: rdata = select_cycles;
        OFS_MARCH_CTRL: begin
          rdata[ELEMENT_IDX_W:0] = march_num_elements_q;
          rdata[LAST_BLOCK_LSB+:BLOCK_W] = march_last_block_q;
          writable = 1'b1;
          write_ok = !march_busy;
          wr_march_ctrl = 1'b1;
        end
        OFS_MARCH_BACKGROUND_LO: begin
          rdata = march_background_q[REG_W-1:0];
          writable = 1'b1;
          write_ok = !march_busy;
          wr_march_background_lo = 1'b1;
        end
        OFS_MARCH_BACKGROUND_HI: begin
          rdata = march_background_q[BACKGROUND_W-1:REG_W];
          writable = 1'b1;
          write_ok = !march_busy;
          wr_march_background_hi = 1'b1;
        end
        OFS_MARCH_REGION: begin
          rdata[REGION_W-1:0] = march_region_q;
          rdata[MARCH_PC_LSB+:PC_W] = march_pc_q;
          writable = 1'b1;
          write_ok = !march_busy && (32'(reg_req_i.wdata[MARCH_PC_LSB+:PC_W]) < NUM_PCS);
          wr_march_region = 1'b1;
        end
        OFS_MARCH_START: begin
          writable = 1'b1;
          write_ok = list_free && march_cfg_ok;
          wr_march_start = reg_req_i.wdata[0];
        end
        OFS_MARCH_STATUS: begin
          rdata[0] = march_busy;
          rdata[MARCH_DONE_BIT] = march_done;
          rdata[MARCH_OVERFLOW_BIT] = march_overflow;
        end
        OFS_MARCH_FAIL_WORDS: rdata = REG_W'(march_fail_words);
        OFS_MARCH_CYCLES: rdata = march_cycles;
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
          rdata[0] = boot_busy;
          rdata[BOOT_DONE_BIT] = boot_done;
          rdata[BOOT_STEP_LSB+:$bits(boot_step_e)] = boot_step;
          rdata[BOOT_PC_LSB+:PC_W] = boot_pc;
          rdata[BOOT_REGION_LSB+:REGION_W] = boot_region;
        end
        OFS_BOOT_COUNT: rdata = REG_W'(boot_count);
        OFS_BOOT_CYCLES: rdata = boot_cycles;
        default: hit = 1'b0;
      endcase
    end

    // Only the event registers take writes while the boot flow runs
    if (boot_busy) write_ok = write_ok && (wr_event || wr_pool_event);
  end

  assign accept = reg_write && hit && writable && write_ok;

  for (genvar c = 0; c < NUM_POOLS; c++) begin : g_pool_clear
    assign pool_clear[c] = accept && wr_pool_cfg && (pool_index == 2'(c + 1));
  end

  lk_defect_core #(
      .NUM_PCS   (NUM_PCS),
      .FOLD_LIMIT(FOLD_LIMIT)
  ) u_core (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .e_i                     (e_i),
      .carve_k_i               (carve_k_i),
      .mask_we_i               (accept && wr_mask),
      .mask_profile_i          (mask_profile),
      .mask_word_i             (mask_word),
      .mask_wdata_i            (reg_req_i.wdata),
      .assign_i                (accept && wr_assign),
      .assign_pc_i             (reg_req_i.wdata[ASSIGN_PC_LSB+:PC_W]),
      .assign_region_i         (reg_req_i.wdata[REGION_W-1:0]),
      .assign_profile_i        (reg_req_i.wdata[ASSIGN_PROFILE_LSB+:$bits(profile_id_t)]),
      .assign_slot_i           (assign_slot_q),
      .list_clear_i            (accept && wr_clear),
      .list_push_i             (accept && wr_push),
      .push_rec_i              (push_rec),
      .list_limit_i            (list_limit_q),
      .select_i                (accept && wr_select),
      .select_pc_i             (reg_req_i.wdata[SELECT_PC_LSB+:PC_W]),
      .select_region_i         (reg_req_i.wdata[REGION_W-1:0]),
      .select_current_i        (reg_req_i.wdata[SELECT_CURRENT_BIT]),
      .march_start_i           (accept && wr_march_start),
      .march_cfg_i             (march_cfg),
      .march_pc_i              (march_pc_q),
      .march_region_i          (march_region_q),
      .boot_start_i            (accept && wr_boot_start),
      .boot_steps_i            (boot_steps_q),
      .boot_pc_mask_i          (boot_pc_mask_q),
      .boot_first_i            (boot_first_q),
      .boot_last_i             (boot_last_q),
      .pools_enable_i          (pool_enable_q),
      .pool_cfg_i              (pool_cfg_q),
      .pool_clear_i            (pool_clear),
      .reg_write_i             (reg_write),
      .xfer_i                  (accept && wr_xfer),
      .xfer_load_i             (reg_req_i.wdata[XFER_LOAD_BIT]),
      .xfer_pc_i               (reg_req_i.wdata[XFER_PC_LSB+:PC_W]),
      .xfer_region_i           (reg_req_i.wdata[REGION_W-1:0]),
      .order_i                 (accept && wr_migrate),
      .order_pc_i              (reg_req_i.wdata[MIGRATE_PC_LSB+:PC_W]),
      .order_region_i          (reg_req_i.wdata[REGION_W-1:0]),
      .order_profile_i         (migrate_profile),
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
      .order_pc_o              (order_pc),
      .order_region_o          (order_region),
      .order_old_o             (order_old),
      .order_new_o             (order_new),
      .order_slot_o            (order_slot),
      .list_count_o            (list_count),
      .list_overflow_o         (list_overflow),
      .select_pc_o             (select_pc),
      .select_region_o         (select_region),
      .select_current_o        (select_current),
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
        if (record_taken && intake_records_q != '1) intake_records_q <= intake_records_q + 1'b1;
        if (record_failed && intake_failed_q != '1) intake_failed_q <= intake_failed_q + 1'b1;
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
      if (select_events != '0) events_q <= events_q | select_events;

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
      if (pool_miss != '0) pool_exhausted_q <= pool_exhausted_q | pool_miss;
      if (pool_lost != '0) pool_lost_q <= pool_lost_q | pool_lost;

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
  assign map_closed_o = boot_busy;

  `LK_ASSERT(NoPushDuringMarch, accept && wr_push |-> !march_busy)
  `LK_ASSERT(PoolsFixedWhileEnabled, $past(pool_enable_q) |-> $stable(pool_cfg_q))
  `LK_ASSERT(BootStartsIdle, accept && wr_boot_start |-> !boot_busy && !busy && !march_busy)
  `LK_ASSERT(OrderStartsIdle, accept && wr_migrate |-> !online_busy && !xfer_busy && !busy)
  `LK_ASSERT(ResponseKnown, $past(reg_req_i.valid) |-> !$isunknown(reg_rsp_o))
endmodule
