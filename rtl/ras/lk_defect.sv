// March test, erasure lists, row selection and profiles
module lk_defect
  import lk_pkg::*;
  import lk_ras_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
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
    output logic                                           slot_exhausted_o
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

  // ASSIGN fields
  localparam int unsigned ASSIGN_PC_LSB = 16;
  localparam int unsigned ASSIGN_PROFILE_LSB = 24;

  // Installable masks, the shadow region table and reference counts
  profile_mask_t [    NUM_FREE-1:0]                 mask_q;
  logic          [NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_q;
  logic          [   SLOT_ID_W-1:0]                 assign_slot_q;
  word_t                                            assign_q;
  logic                                             clearing_q;
  region_t                                          clear_idx_q;
  logic                                             pending_q;
  logic          [        PC_W-1:0]                 pending_pc_q;
  region_t                                          pending_region_q;
  profile_id_t                                      pending_profile_q;
  logic          [   SLOT_ID_W-1:0]                 pending_slot_q;
  logic          [NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_d;
  logic                                             region_wr_valid_q;
  logic          [        PC_W-1:0]                 region_wr_pc_q;
  region_t                                          region_wr_idx_q;
  region_entry_t                                    region_wr_q;
  reg_rsp_t                                         rsp_q;

  // Decode
  offset_t                                          offset;
  logic                                             reg_write;
  logic                                             busy;
  logic                                             hit;
  logic                                             writable;
  logic                                             write_ok;
  word_t                                            rdata;
  logic                                             wr_mask;
  logic                                             wr_slot;
  logic                                             wr_assign;
  profile_id_t                                      mask_profile;
  logic          [             1:0]                 mask_word;
  logic          [        PC_W-1:0]                 assign_pc;
  profile_id_t                                      assign_profile;
  logic                                             table_we;
  region_t                                          table_waddr;
  table_row_t                                       table_wdata;
  table_row_t                                       table_rdata;
  profile_id_t                                      old_profile;

  function automatic logic [REFCOUNT_W-1:0] refcount_total(
      input logic [NUM_PROFILES-1:0][REFCOUNT_W-1:0] counts);
    logic [REFCOUNT_W-1:0] total;
    total = '0;
    for (int unsigned p = 0; p < NUM_PROFILES; p++) total += counts[p];
    return total;
  endfunction

  assign offset = reg_req_i.addr;
  assign reg_write = reg_req_i.valid && reg_req_i.write;
  assign busy = clearing_q || pending_q;
  assign mask_profile = profile_id_t'(offset[6:4]);
  assign mask_word = offset[3:2];
  assign assign_pc = reg_req_i.wdata[ASSIGN_PC_LSB+:PC_W];
  assign assign_profile = reg_req_i.wdata[ASSIGN_PROFILE_LSB+:$bits(profile_id_t)];

  // Drive the installed masks and busy flags
  always_comb begin
    profile_mask_o[0] = PROFILE0_MASK;
    profile_mask_o[NUM_PROFILES-1] = PROFILE7_MASK;
    for (int unsigned p = FIRST_FREE; p <= LAST_FREE; p++) profile_mask_o[p] = mask_q[p-FIRST_FREE];
    for (int unsigned p = 0; p < NUM_PROFILES; p++) profile_busy_o[p] = (refcount_q[p] != '0);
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

    if (offset <= OFS_PROFILE_LAST) begin
      rdata = profile_mask_o[mask_profile][REG_W*mask_word+:REG_W];
      writable = (32'(mask_profile) >= FIRST_FREE) && (32'(mask_profile) <= LAST_FREE);
      write_ok = !profile_busy_o[mask_profile] && !busy;
      wr_mask = 1'b1;
    end else if (offset >= OFS_REFCOUNT && offset <= OFS_REFCOUNT_LAST) begin
      rdata = REG_W'(refcount_q[offset[4:2]]);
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
        default: hit = 1'b0;
      endcase
    end
  end

  logic accept;
  assign accept = reg_write && hit && writable && write_ok;

  // Keep a shadow of every PC's region table, one row per region index
  always_comb begin
    old_profile = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      if (pending_pc_q == PC_W'(c))
        old_profile = table_rdata[c*$bits(profile_id_t)+:$bits(profile_id_t)];
    end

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
      .re_i   (accept && wr_assign),
      .raddr_i(reg_req_i.wdata[REGION_W-1:0]),
      .rdata_o(table_rdata)
  );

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
      pending_pc_q <= '0;
      pending_region_q <= '0;
      pending_profile_q <= '0;
      pending_slot_q <= '0;
      region_wr_valid_q <= 1'b0;
      region_wr_pc_q <= '0;
      region_wr_idx_q <= '0;
      region_wr_q <= '0;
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
      if (accept && wr_assign) begin
        assign_q <= reg_req_i.wdata;
        pending_q <= 1'b1;
        pending_pc_q <= assign_pc;
        pending_region_q <= reg_req_i.wdata[REGION_W-1:0];
        pending_profile_q <= assign_profile;
        pending_slot_q <= assign_slot_q;
      end else if (pending_q) begin
        pending_q <= 1'b0;
        region_wr_valid_q <= 1'b1;
        region_wr_pc_q <= pending_pc_q;
        region_wr_idx_q <= pending_region_q;
        region_wr_q <= '{profile: pending_profile_q, slot: pending_slot_q};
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
  assign region_wr_valid_o = region_wr_valid_q;
  assign region_wr_pc_o = region_wr_pc_q;
  assign region_wr_idx_o = region_wr_idx_q;
  assign region_wr_o = region_wr_q;

  // Hold the march engine, selection and slot pool outputs idle, because they are not built
  assign maint_req_valid_o = 1'b0;
  assign maint_req_pc_o = '0;
  assign maint_req_o = '0;
  assign maint_wdata_o = '0;
  assign solve_done_o = 1'b0;
  assign solve_migrate_o = 1'b0;
  assign solve_profile_o = '0;
  assign slot_exhausted_o = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  // These inputs serve the march engine and the row selection, which are not built
  logic unused_inputs;
  assign unused_inputs = ^{e_i, maint_req_ready_i, maint_rsp_valid_i, maint_rsp_i, solve_req_i,
                           solve_pc_i, solve_region_i};
  /* verilator lint_on UNUSEDSIGNAL */

  `LK_ASSERT(NoWriteToUsedProfile, accept && wr_mask |-> !profile_busy_o[mask_profile])
  `LK_ASSERT(FixedProfilesNeverWritten,
             accept && wr_mask |-> mask_profile != '0 && mask_profile != '1)
  `LK_ASSERT(EveryRegionCounted, refcount_total(refcount_q) == ALL_REGIONS)
  `LK_ASSERT(RegionWritePcInRange, region_wr_valid_o |-> (32'(region_wr_pc_o) < NUM_PCS))
  `LK_ASSERT(ResponseKnown, $past(reg_req_i.valid) |-> !$isunknown(reg_rsp_o))
endmodule
