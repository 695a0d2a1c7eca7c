// March test, erasure lists, row selection and profiles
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
    output logic          [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_o,
    output logic          [NUM_PROFILES-1:0]               profile_busy_o,
    output logic                                           maint_req_valid_o,
    output logic          [        PC_W-1:0]               maint_req_pc_o,
    output sched_req_t                                     maint_req_o,
    output maint_wdata_t                                   maint_wdata_o,
    input  logic                                           maint_req_ready_i,
    input  logic          [     NUM_PCS-1:0]               maint_rsp_valid_i,
    input  maint_rsp_t    [     NUM_PCS-1:0]               maint_rsp_i,
    output logic                                           region_wr_valid_o,
    output logic          [        PC_W-1:0]               region_wr_pc_o,
    output region_t                                        region_wr_idx_o,
    output region_entry_t                                  region_wr_o,
    input  logic                                           solve_req_i,
    input  logic          [        PC_W-1:0]               solve_pc_i,
    input  region_t                                        solve_region_i,
    output logic                                           solve_done_o,
    output logic                                           solve_migrate_o,
    output profile_id_t                                    solve_profile_o,
    output logic                                           slot_exhausted_o,
    output logic                                           select_event_o
);
  `include "lk_assert.svh"

  localparam int unsigned REG_W = 32;
  localparam int unsigned FIRST_FREE = 1;
  localparam int unsigned LAST_FREE = NUM_PROFILES - 2;
  localparam int unsigned NUM_FREE = LAST_FREE - FIRST_FREE + 1;
  localparam int unsigned TABLE_W = NUM_PCS * $bits(profile_id_t);
  localparam logic [REFCOUNT_W-1:0] ALL_REGIONS = REFCOUNT_W'(NUM_PCS * NUM_REGIONS);
  typedef logic [REG_W-1:0] word_t;
  typedef logic [REG_ADDR_W-1:0] offset_t;
  typedef logic [TABLE_W-1:0] table_row_t;

  // Window offsets
  localparam offset_t OFS_PROFILE_LAST = 12'h07C;
  localparam offset_t OFS_REFCOUNT = 12'h080;
  localparam offset_t OFS_REFCOUNT_LAST = 12'h09C;
  localparam offset_t OFS_BUSY = 12'h0A0;
  localparam offset_t OFS_ASSIGN_SLOT = 12'h0B0;
  localparam offset_t OFS_ASSIGN = 12'h0B4;
  localparam offset_t OFS_ASSIGN_STATUS = 12'h0B8;
  localparam offset_t OFS_LIST_LIMIT = 12'h200;
  localparam offset_t OFS_LIST_CLEAR = 12'h204;
  localparam offset_t OFS_LIST_POS01 = 12'h208;
  localparam offset_t OFS_LIST_POS23 = 12'h20C;
  localparam offset_t OFS_LIST_PUSH = 12'h210;
  localparam offset_t OFS_LIST_STATUS = 12'h214;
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

  // ASSIGN fields
  localparam int unsigned ASSIGN_PC_LSB = 16;
  localparam int unsigned ASSIGN_PROFILE_LSB = 24;

  // List and selection fields
  localparam int unsigned POS_HIGH_LSB = 16;
  localparam int unsigned PUSH_COUNT_LSB = 16;
  localparam int unsigned LIST_OVERFLOW_BIT = 16;
  localparam int unsigned SELECT_PC_LSB = 16;
  localparam int unsigned SELECT_CURRENT_BIT = 24;
  localparam int unsigned STATUS_OUTCOME_LSB = 4;
  localparam int unsigned STATUS_PROFILE_LSB = 8;
  localparam int unsigned STATUS_INSTALLED_BIT = 12;
  localparam int unsigned STATUS_FOLDED_LSB = 16;
  localparam int unsigned NUM_EVENTS = 3;
  localparam int unsigned EVENT_UNPROTECTABLE = 0;
  localparam int unsigned EVENT_OVERFLOWED = 1;
  localparam int unsigned EVENT_SOLVE_FAILED = 2;

  // March fields
  localparam int unsigned LAST_BLOCK_LSB = 16;
  localparam int unsigned MARCH_PC_LSB = 16;
  localparam int unsigned ELEMENT_NUM_OPS_LSB = 4;
  localparam int unsigned ELEMENT_OPS_LSB = 8;
  localparam int unsigned MARCH_DONE_BIT = 1;
  localparam int unsigned MARCH_OVERFLOW_BIT = 2;

  // Installable masks, the shadow region table and reference counts
  profile_mask_t   [     NUM_FREE-1:0]                 mask_q;
  logic            [ NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_q;
  logic            [    SLOT_ID_W-1:0]                 assign_slot_q;
  word_t                                               assign_q;
  logic                                                clearing_q;
  region_t                                             clear_idx_q;
  logic                                                pending_q;
  logic                                                pending_select_q;
  logic            [         PC_W-1:0]                 pending_pc_q;
  region_t                                             pending_region_q;
  profile_id_t                                         pending_profile_q;
  logic            [    SLOT_ID_W-1:0]                 pending_slot_q;
  logic            [ NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_d;
  logic                                                region_wr_valid_q;
  logic            [         PC_W-1:0]                 region_wr_pc_q;
  region_t                                             region_wr_idx_q;
  region_entry_t                                       region_wr_q;
  reg_rsp_t                                            rsp_q;

  // Erasure list and selection registers
  list_count_t                                         list_limit_q;
  position_t       [      REC_POS-1:0]                 list_pos_q;
  word_t                                               list_push_q;
  word_t                                               select_q;
  logic                                                launch_q;
  logic            [   NUM_EVENTS-1:0]                 events_q;
  logic                                                select_event_q;

  // March registers
  logic            [  ELEMENT_IDX_W:0]                 march_num_elements_q;
  block_t                                              march_last_block_q;
  logic            [ BACKGROUND_W-1:0]                 march_background_q;
  march_element_t  [ MAX_ELEMENTS-1:0]                 march_elements_q;
  logic            [         PC_W-1:0]                 march_pc_q;
  region_t                                             march_region_q;
  logic                                                march_start_q;
  logic                                                march_done_q;
  logic                                                march_overflow_q;
  march_cfg_t                                          march_cfg;
  logic                                                march_busy;
  logic                                                march_cfg_ok;

  // Decode
  offset_t                                             offset;
  logic                                                reg_write;
  logic                                                busy;
  logic                                                select_busy;
  logic                                                hit;
  logic                                                writable;
  logic                                                write_ok;
  word_t                                               rdata;
  logic                                                wr_mask;
  logic                                                wr_slot;
  logic                                                wr_assign;
  logic                                                wr_limit;
  logic                                                wr_clear;
  logic                                                wr_pos01;
  logic                                                wr_pos23;
  logic                                                wr_push;
  logic                                                wr_select;
  logic                                                wr_event;
  logic                                                wr_march_ctrl;
  logic                                                wr_march_background_lo;
  logic                                                wr_march_background_hi;
  logic                                                wr_march_region;
  logic                                                wr_march_start;
  logic                                                wr_march_element;
  logic            [ELEMENT_IDX_W-1:0]                 march_element_idx;
  profile_id_t                                         mask_profile;
  logic            [              1:0]                 mask_word;
  logic            [         PC_W-1:0]                 assign_pc;
  profile_id_t                                         assign_profile;
  logic                                                table_we;
  logic                                                table_re;
  region_t                                             table_waddr;
  region_t                                             table_raddr;
  table_row_t                                          table_wdata;
  table_row_t                                          table_rdata;
  profile_id_t                                         old_profile;
  profile_id_t                                         current_profile;
  logic                                                assign_start;
  logic            [         PC_W-1:0]                 assign_start_pc;
  region_t                                             assign_start_region;
  profile_id_t                                         assign_start_profile;

  // List store and engine
  erasure_rec_t                                        push_rec;
  logic                                                push;
  erasure_rec_t                                        list_rec;
  logic                                                list_push;
  logic                                                list_clear;
  logic                                                list_overflow_store;
  list_count_t                                         list_count;
  logic                                                list_overflow;
  logic                                                list_re;
  list_idx_t                                           list_raddr;
  erasure_rec_t                                        list_rdata;
  profile_mask_t                                       start_mask;
  logic            [ NUM_PROFILES-1:0]                 profile_installed;
  logic            [ NUM_PROFILES-1:0]                 profile_free;
  logic                                                engine_busy;
  logic                                                engine_done;
  select_outcome_e                                     engine_outcome;
  profile_mask_t                                       engine_mask;
  fold_count_t                                         engine_folded;
  profile_id_t                                         engine_profile;
  logic                                                engine_install;
  logic            [CYCLE_COUNT_W-1:0]                 engine_cycles;
  logic            [   NUM_EVENTS-1:0]                 engine_events;

  // March engine
  logic                                                march_engine_busy;
  logic                                                march_engine_done;
  logic                                                march_engine_overflow;
  fail_count_t                                         march_fail_words;
  march_cycles_t                                       march_cycles;
  logic                                                march_rec_valid;
  erasure_rec_t                                        march_rec;

  function automatic logic [REFCOUNT_W-1:0] refcount_total(
      input logic [NUM_PROFILES-1:0][REFCOUNT_W-1:0] counts);
    logic [REFCOUNT_W-1:0] total;
    total = '0;
    for (int unsigned p = 0; p < NUM_PROFILES; p++) total += counts[p];
    return total;
  endfunction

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
  assign select_busy = launch_q || engine_busy || (pending_q && pending_select_q);
  assign busy = clearing_q || pending_q || select_busy;
  assign march_busy = march_start_q || march_engine_busy;
  assign march_element_idx = offset[4:2];
  assign mask_profile = profile_id_t'(offset[6:4]);
  assign mask_word = offset[3:2];
  assign assign_pc = reg_req_i.wdata[ASSIGN_PC_LSB+:PC_W];
  assign assign_profile = reg_req_i.wdata[ASSIGN_PROFILE_LSB+:$bits(profile_id_t)];

  // Form the pushed record, with positions past the count cleared
  always_comb begin
    push_rec.word  = reg_req_i.wdata[WORD_OFS_W-1:0];
    push_rec.count = reg_req_i.wdata[PUSH_COUNT_LSB+:ERASURE_COUNT_W];
    for (int unsigned k = 0; k < REC_POS; k++) begin
      push_rec.pos[k] = (32'(push_rec.count) > k) ? list_pos_q[k] : '0;
    end
  end

  // Drive the installed masks and busy flags
  always_comb begin
    profile_mask_o[0] = PROFILE0_MASK;
    profile_mask_o[NUM_PROFILES-1] = PROFILE7_MASK;
    for (int unsigned p = FIRST_FREE; p <= LAST_FREE; p++) profile_mask_o[p] = mask_q[p-FIRST_FREE];
    for (int unsigned p = 0; p < NUM_PROFILES; p++) profile_busy_o[p] = (refcount_q[p] != '0);
  end

  // Treat profiles 0 and 7 as always installed, and 1 to 6 while a region uses them
  always_comb begin
    for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
      profile_free[p] = (p >= FIRST_FREE) && (p <= LAST_FREE) && !profile_busy_o[p];
      profile_installed[p] = !profile_free[p];
    end
  end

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

    if (offset <= OFS_PROFILE_LAST) begin
      rdata = profile_mask_o[mask_profile][REG_W*mask_word+:REG_W];
      writable = (32'(mask_profile) >= FIRST_FREE) && (32'(mask_profile) <= LAST_FREE);
      write_ok = !profile_busy_o[mask_profile] && !busy;
      wr_mask = 1'b1;
    end else if (offset >= OFS_REFCOUNT && offset <= OFS_REFCOUNT_LAST) begin
      rdata = REG_W'(refcount_q[offset[4:2]]);
    end else if (offset >= OFS_SELECT_MASK && offset <= OFS_SELECT_MASK_LAST) begin
      rdata = engine_mask[REG_W*offset[3:2]+:REG_W];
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
          write_ok = !busy && (32'(assign_pc) < NUM_PCS);
          wr_assign = 1'b1;
        end
        OFS_ASSIGN_STATUS: rdata = REG_W'(busy);
        OFS_LIST_LIMIT: begin
          rdata = REG_W'(list_limit_q);
          writable = 1'b1;
          write_ok = !select_busy && !march_busy && list_count == '0 && reg_req_i.wdata != '0 &&
              reg_req_i.wdata <= LIST_DEPTH;
          wr_limit = 1'b1;
        end
        OFS_LIST_CLEAR: begin
          writable = 1'b1;
          write_ok = !select_busy && !march_busy;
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
          write_ok = !select_busy && !march_busy &&
              record_well_formed(push_rec.count, push_rec.pos);
          wr_push = 1'b1;
        end
        OFS_LIST_STATUS: begin
          rdata = REG_W'(list_count);
          rdata[LIST_OVERFLOW_BIT] = list_overflow_store;
        end
        OFS_SELECT: begin
          rdata = select_q;
          writable = 1'b1;
          write_ok = !busy && !march_busy && (32'(reg_req_i.wdata[SELECT_PC_LSB+:PC_W]) < NUM_PCS);
          wr_select = 1'b1;
        end
        OFS_SELECT_STATUS: begin
          rdata[0] = select_busy;
          rdata[STATUS_OUTCOME_LSB+:$bits(select_outcome_e)] = engine_outcome;
          rdata[STATUS_PROFILE_LSB+:$bits(profile_id_t)] = engine_profile;
          rdata[STATUS_INSTALLED_BIT] = engine_install;
          rdata[STATUS_FOLDED_LSB+:FOLD_COUNT_W] = engine_folded;
        end
        OFS_SELECT_EVENT: begin
          rdata = REG_W'(events_q);
          writable = 1'b1;
          wr_event = 1'b1;
        end
        OFS_SELECT_CYCLES: rdata = engine_cycles;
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
          write_ok = !march_busy && !select_busy && march_cfg_ok;
          wr_march_start = reg_req_i.wdata[0];
        end
        OFS_MARCH_STATUS: begin
          rdata[0] = march_busy;
          rdata[MARCH_DONE_BIT] = march_done_q;
          rdata[MARCH_OVERFLOW_BIT] = march_engine_overflow;
        end
        OFS_MARCH_FAIL_WORDS: rdata = REG_W'(march_fail_words);
        OFS_MARCH_CYCLES: rdata = march_cycles;
        default: hit = 1'b0;
      endcase
    end
  end

  logic accept;
  assign accept = reg_write && hit && writable && write_ok;
  assign push   = accept && wr_push;

  // Start an assignment from ASSIGN or from the end of a selection
  always_comb begin
    assign_start = (accept && wr_assign) || engine_done;
    assign_start_pc = assign_pc;
    assign_start_region = reg_req_i.wdata[REGION_W-1:0];
    assign_start_profile = assign_profile;
    if (engine_done) begin
      assign_start_pc = select_q[SELECT_PC_LSB+:PC_W];
      assign_start_region = select_q[REGION_W-1:0];
      assign_start_profile = engine_profile;
    end
  end

  // Keep a shadow of every PC's region table, one row per region index
  always_comb begin
    old_profile = '0;
    current_profile = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      if (pending_pc_q == PC_W'(c))
        old_profile = table_rdata[c*$bits(profile_id_t)+:$bits(profile_id_t)];
      if (select_q[SELECT_PC_LSB+:PC_W] == PC_W'(c))
        current_profile = table_rdata[c*$bits(profile_id_t)+:$bits(profile_id_t)];
    end

    table_re = assign_start || (accept && wr_select);
    table_raddr = assign_start_region;
    table_we = clearing_q || pending_q;
    table_waddr = clearing_q ? clear_idx_q : pending_region_q;
    table_wdata = '0;
    if (!clearing_q) begin
      table_wdata = table_rdata;
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        if (pending_pc_q == PC_W'(c)) begin
          table_wdata[c*$bits(profile_id_t)+:$bits(profile_id_t)] = pending_profile_q;
        end
      end
    end
  end

  // Move the region's reference from its old profile to the new one
  always_comb begin
    for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
      refcount_d[p] = refcount_q[p];
      if (pending_q && old_profile == profile_id_t'(p)) refcount_d[p] = refcount_d[p] - 1'b1;
      if (pending_q && pending_profile_q == profile_id_t'(p)) refcount_d[p] = refcount_d[p] + 1'b1;
    end
  end

  lk_ram_1r1w #(
      .DEPTH(NUM_REGIONS),
      .WIDTH(TABLE_W)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (table_we),
      .waddr_i(table_waddr),
      .wdata_i(table_wdata),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_rdata)
  );

  // Feed the list from the march while it runs, and from LIST_PUSH otherwise
  assign list_clear = (accept && wr_clear) || march_start_q;
  assign list_push = push || march_rec_valid;
  assign list_rec = march_busy ? march_rec : push_rec;
  assign list_overflow_store = list_overflow || march_overflow_q;

  lk_defect_list u_list (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (list_clear),
      .limit_i   (list_limit_q),
      .push_i    (list_push),
      .push_rec_i(list_rec),
      .re_i      (list_re),
      .raddr_i   (list_raddr),
      .rdata_o   (list_rdata),
      .count_o   (list_count),
      .overflow_o(list_overflow)
  );

  // Start from profile 0, or from the mask of the region's current profile
  assign start_mask = select_q[SELECT_CURRENT_BIT] ? profile_mask_o[current_profile]
                                                   : PROFILE0_MASK;

  lk_defect_select #(
      .FOLD_LIMIT(FOLD_LIMIT)
  ) u_select (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (launch_q),
      .start_mask_i       (start_mask),
      .e_i                (e_i),
      .list_count_i       (list_count),
      .list_overflow_i    (list_overflow_store),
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

  // Assemble the march settings
  always_comb begin
    march_cfg = '0;
    march_cfg.num_elements = march_num_elements_q;
    march_cfg.elements = march_elements_q;
    march_cfg.background = march_background_q;
    march_cfg.last_block = march_last_block_q;
  end

  assign march_cfg_ok = march_cfg_valid(march_num_elements_q, march_elements_q);

  lk_defect_march #(
      .NUM_PCS(NUM_PCS)
  ) u_march (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (march_cfg),
      .pc_i             (march_pc_q),
      .region_i         (march_region_q),
      .start_i          (march_start_q),
      .busy_o           (march_engine_busy),
      .done_o           (march_engine_done),
      .overflow_o       (march_engine_overflow),
      .fail_words_o     (march_fail_words),
      .cycles_o         (march_cycles),
      .maint_req_valid_o(maint_req_valid_o),
      .maint_req_pc_o   (maint_req_pc_o),
      .maint_req_o      (maint_req_o),
      .maint_wdata_o    (maint_wdata_o),
      .maint_req_ready_i(maint_req_ready_i),
      .maint_rsp_valid_i(maint_rsp_valid_i),
      .maint_rsp_i      (maint_rsp_i),
      .rec_valid_o      (march_rec_valid),
      .rec_o            (march_rec)
  );

  // Flag the failed outcomes
  always_comb begin
    engine_events = '0;
    engine_events[EVENT_UNPROTECTABLE] = engine_outcome == SELECT_UNPROTECTABLE;
    engine_events[EVENT_OVERFLOWED] = engine_outcome == SELECT_OVERFLOWED;
    engine_events[EVENT_SOLVE_FAILED] = engine_outcome == SELECT_SOLVE_FAILED;
  end

  // Update registers, clear the table after reset and run assignments
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_FREE; p++) mask_q[p] <= PROFILE0_MASK;
      refcount_q <= '0;
      refcount_q[0] <= ALL_REGIONS;
      assign_slot_q <= '0;
      assign_q <= '0;
      clearing_q <= 1'b1;
      clear_idx_q <= '0;
      pending_q <= 1'b0;
      pending_select_q <= 1'b0;
      pending_pc_q <= '0;
      pending_region_q <= '0;
      pending_profile_q <= '0;
      pending_slot_q <= '0;
      region_wr_valid_q <= 1'b0;
      region_wr_pc_q <= '0;
      region_wr_idx_q <= '0;
      region_wr_q <= '0;
      list_limit_q <= list_count_t'(LIST_DEPTH);
      list_pos_q <= '0;
      list_push_q <= '0;
      select_q <= '0;
      launch_q <= 1'b0;
      events_q <= '0;
      select_event_q <= 1'b0;
      march_num_elements_q <= '0;
      march_last_block_q <= '1;
      march_background_q <= '0;
      march_elements_q <= '0;
      march_pc_q <= '0;
      march_region_q <= '0;
      march_start_q <= 1'b0;
      march_done_q <= 1'b0;
      march_overflow_q <= 1'b0;
    end else begin
      refcount_q <= refcount_d;
      if (accept && wr_mask) begin
        mask_q[32'(mask_profile)-FIRST_FREE][REG_W*mask_word+:REG_W] <= reg_req_i.wdata;
      end
      if (accept && wr_slot) assign_slot_q <= reg_req_i.wdata[SLOT_ID_W-1:0];

      // Clear the shadow table once after reset
      if (clearing_q) begin
        clear_idx_q <= clear_idx_q + 1'b1;
        if (clear_idx_q == '1) clearing_q <= 1'b0;
      end

      // Read the old entry, then move the reference and write the PC's table
      region_wr_valid_q <= 1'b0;
      if (assign_start) begin
        if (!engine_done) assign_q <= reg_req_i.wdata;
        pending_q <= 1'b1;
        pending_select_q <= engine_done;
        pending_pc_q <= assign_start_pc;
        pending_region_q <= assign_start_region;
        pending_profile_q <= assign_start_profile;
        pending_slot_q <= assign_slot_q;
      end else if (pending_q) begin
        pending_q <= 1'b0;
        pending_select_q <= 1'b0;
        region_wr_valid_q <= 1'b1;
        region_wr_pc_q <= pending_pc_q;
        region_wr_idx_q <= pending_region_q;
        region_wr_q <= '{profile: pending_profile_q, slot: pending_slot_q};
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
      if (accept && wr_push) list_push_q <= reg_req_i.wdata;
      if (accept && wr_limit) list_limit_q <= list_count_t'(reg_req_i.wdata);

      // Launch a selection once the region's table row is read
      launch_q <= accept && wr_select;
      if (accept && wr_select) select_q <= reg_req_i.wdata;

      // Install the selected mask in a free profile and log failed selections
      if (engine_done && engine_install) begin
        mask_q[32'(engine_profile)-FIRST_FREE] <= engine_mask;
      end
      select_event_q <= engine_done && (engine_events != '0);
      if (accept && wr_event) events_q <= events_q & ~reg_req_i.wdata[NUM_EVENTS-1:0];
      if (engine_done) events_q <= events_q | engine_events;

      // Hold the march settings and its result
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
      march_start_q <= accept && wr_march_start;
      if (march_start_q) march_done_q <= 1'b0;
      else if (march_engine_done) march_done_q <= 1'b1;

      // Count a store overflow of the march as a list overflow until the list is cleared
      if (list_clear) march_overflow_q <= 1'b0;
      else if (march_engine_overflow) march_overflow_q <= 1'b1;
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
  assign region_wr_valid_o = region_wr_valid_q;
  assign region_wr_pc_o = region_wr_pc_q;
  assign region_wr_idx_o = region_wr_idx_q;
  assign region_wr_o = region_wr_q;
  assign select_event_o = select_event_q;

  // Hold the online re-solve and slot pool outputs idle, because they are not built
  assign solve_done_o = 1'b0;
  assign solve_migrate_o = 1'b0;
  assign solve_profile_o = '0;
  assign slot_exhausted_o = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  // These inputs serve the online re-solve, which is not built
  logic unused_inputs;
  assign unused_inputs = ^{solve_req_i, solve_pc_i, solve_region_i};
  /* verilator lint_on UNUSEDSIGNAL */

  `LK_ASSERT(NoWriteToUsedProfile, accept && wr_mask |-> !profile_busy_o[mask_profile])
  `LK_ASSERT(FixedProfilesNeverWritten,
             accept && wr_mask |-> mask_profile != '0 && mask_profile != '1)
  `LK_ASSERT(InstallOnlyUnused, engine_done && engine_install |-> profile_free[engine_profile])
  `LK_ASSERT(InstalledMaskHoldsBaseRows,
             engine_done && engine_install |-> engine_mask[BASE_ROWS-1:0] == '1)
  `LK_ASSERT(EveryRegionCounted, refcount_total(refcount_q) == ALL_REGIONS)
  `LK_ASSERT(RegionWritePcInRange, region_wr_valid_o |-> (32'(region_wr_pc_o) < NUM_PCS))
  `LK_ASSERT(SelectionStartsIdle, launch_q |-> !pending_q && !clearing_q)
  `LK_ASSERT(NoPushDuringSelection, list_push |-> !select_busy)
  `LK_ASSERT(OnePushSource, !(push && march_rec_valid))
  `LK_ASSERT(MarchRecordsWhileBusy, march_rec_valid |-> march_busy)
  `LK_ASSERT(MarchAndSelectionExclusive, !(march_busy && select_busy))
  `LK_ASSERT(AssignmentsDoNotOverlap, engine_done |-> !(accept && wr_assign) && !pending_q)
  `LK_ASSERT(ResponseKnown, $past(reg_req_i.valid) |-> !$isunknown(reg_rsp_o))
endmodule
