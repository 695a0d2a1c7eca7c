// Region table and slot assignment
module lk_defect_assign
  import lk_pkg::*;
  import lk_ras_pkg::*;
  import lk_defect_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  logic                                             sw_valid_i,
    input  logic          [        PC_W-1:0]                 sw_pc_i,
    input  region_t                                          sw_region_i,
    input  profile_id_t                                      sw_profile_i,
    input  logic          [   SLOT_ID_W-1:0]                 sw_slot_i,
    input  logic                                             sel_valid_i,
    input  logic          [        PC_W-1:0]                 sel_pc_i,
    input  region_t                                          sel_region_i,
    input  profile_id_t                                      sel_profile_i,
    input  slot_class_t                                      sel_class_i,
    input  logic                                             set_valid_i,
    input  logic          [        PC_W-1:0]                 set_pc_i,
    input  region_t                                          set_region_i,
    input  region_entry_t                                    set_entry_i,
    input  logic                                             move_valid_i,
    input  logic          [        PC_W-1:0]                 move_pc_i,
    input  profile_id_t                                      move_from_i,
    input  profile_id_t                                      move_to_i,
    input  logic          [   SLOT_ID_W-1:0]                 move_slot_i,
    input  logic                                             pools_enable_i,
    input  slot_class_t   [NUM_PROFILES-1:0]                 profile_class_i,
    input  logic                                             lookup_i,
    input  logic          [        PC_W-1:0]                 lookup_pc_i,
    input  region_t                                          lookup_region_i,
    output profile_id_t                                      lookup_profile_o,
    output logic          [   SLOT_ID_W-1:0]                 lookup_slot_o,
    output logic          [   NUM_POOLS-1:0]                 take_o,
    input  logic          [   NUM_POOLS-1:0]                 take_ok_i,
    input  quarter_t      [   NUM_POOLS-1:0]                 take_slot_i,
    output logic          [   NUM_POOLS-1:0]                 give_o,
    output quarter_t                                         give_slot_o,
    input  logic                                             flush_valid_i,
    output logic                                             flush_ready_o,
    input  logic          [        PC_W-1:0]                 flush_pc_i,
    input  logic          [   SLOT_ID_W-1:0]                 flush_slot_i,
    input  slot_class_t                                      flush_class_i,
    output logic          [     NUM_PCS-1:0]                 inval_valid_o,
    output logic          [   SLOT_ID_W-1:0]                 inval_slot_o,
    output slot_class_t                                      inval_class_o,
    input  logic          [     NUM_PCS-1:0]                 inval_ready_i,
    output logic          [NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_o,
    output logic                                             busy_o,
    output logic                                             inval_busy_o,
    output logic                                             select_pending_o,
    output logic                                             region_wr_valid_o,
    output logic          [        PC_W-1:0]                 region_wr_pc_o,
    output region_t                                          region_wr_idx_o,
    output region_entry_t                                    region_wr_o
);
  `include "lk_assert.svh"

  localparam int unsigned TABLE_ENTRY_W = $bits(profile_id_t) + SLOT_ID_W;
  localparam int unsigned TABLE_W = NUM_PCS * TABLE_ENTRY_W;
  localparam logic [REFCOUNT_W-1:0] ALL_REGIONS = REFCOUNT_W'(NUM_PCS * NUM_REGIONS);

  typedef struct packed {
    profile_id_t          profile;
    logic [SLOT_ID_W-1:0] slot;
  } entry_t;

  typedef logic [TABLE_W-1:0] table_row_t;

  logic          [NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_q;
  logic          [NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_d;
  logic                                             clearing_q;
  region_t                                          clear_idx_q;
  logic                                             pending_q;
  logic                                             pending_select_q;
  logic                                             pending_set_q;
  logic          [        PC_W-1:0]                 pending_pc_q;
  region_t                                          pending_region_q;
  profile_id_t                                      pending_profile_q;
  logic          [   SLOT_ID_W-1:0]                 pending_slot_q;
  slot_class_t                                      pending_class_q;
  logic          [        PC_W-1:0]                 lookup_pc_q;
  logic                                             fetch_q;
  region_t                                          fetch_region_q;
  logic                                             region_wr_valid_q;
  logic          [        PC_W-1:0]                 region_wr_pc_q;
  region_t                                          region_wr_idx_q;
  region_entry_t                                    region_wr_q;
  logic          [     NUM_PCS-1:0]                 inval_valid_q;
  logic          [   SLOT_ID_W-1:0]                 inval_slot_q;
  slot_class_t                                      inval_class_q;
  logic                                             inval_give_q;

  logic                                             start;
  logic                                             finish;
  logic                                             inval_fire;
  logic                                             returned;
  logic                                             flush;
  logic          [        PC_W-1:0]                 returned_pc;
  logic          [   SLOT_ID_W-1:0]                 returned_slot;
  slot_class_t                                      returned_class;
  logic                                             table_we;
  logic                                             table_re;
  region_t                                          table_waddr;
  region_t                                          table_raddr;
  table_row_t                                       table_wdata;
  table_row_t                                       table_rdata;
  entry_t                                           old_entry;
  entry_t                                           new_entry;
  slot_class_t                                      old_class;
  slot_class_t                                      new_class;
  slot_class_t                                      entry_class;
  slot_class_t                                      move_class;
  logic                                             use_pool;
  logic                                             same_profile;
  logic                                             need_slot;
  logic                                             move;

  function automatic entry_t entry_of(input table_row_t row, input logic [PC_W-1:0] pc);
    entry_t entry;
    entry = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      if (pc == PC_W'(c)) entry = row[c*TABLE_ENTRY_W+:TABLE_ENTRY_W];
    end
    return entry;
  endfunction

  function automatic logic [REFCOUNT_W-1:0] refcount_total(
      input logic [NUM_PROFILES-1:0][REFCOUNT_W-1:0] counts);
    logic [REFCOUNT_W-1:0] total;
    total = '0;
    for (int unsigned p = 0; p < NUM_PROFILES; p++) total += counts[p];
    return total;
  endfunction

  assign start = sw_valid_i || sel_valid_i || set_valid_i;

  // Hold a request in its last cycle while an earlier returned slot waits for its invalidate, because
  // the invalidate register holds one slot
  assign finish = pending_q && !fetch_q && (inval_valid_q == '0);

  // Read the old entry in the cycle after a start or a lookup. The address comes from a register,
  // because the requests arrive late and the read address fans out to every macro of the table.
  assign table_re    = fetch_q;
  assign table_raddr = fetch_region_q;
  assign old_entry = entry_of(table_rdata, pending_pc_q);
  assign old_class = profile_class_i[old_entry.profile];
  assign new_class = profile_class_i[pending_profile_q];
  assign entry_class = pending_select_q ? pending_class_q : new_class;
  assign move_class = profile_class_i[move_from_i];

  // Take a slot of the new class and return the old one, for selections with the pools on
  assign use_pool = pending_select_q && pools_enable_i;
  assign same_profile = (old_entry.profile == pending_profile_q);
  assign need_slot = use_pool && !same_profile && (pending_class_q != '0);

  // Find the slot that leaves its region, and take a slot of the new class for a selection
  always_comb begin
    take_o = '0;
    returned = 1'b0;
    returned_pc = pending_pc_q;
    returned_slot = old_entry.slot;
    returned_class = old_class;
    move = pending_q;
    new_entry = '{profile: pending_profile_q, slot: pending_slot_q};

    if (pending_q && use_pool) begin
      if (same_profile) begin
        new_entry.slot = old_entry.slot;
      end else begin
        new_entry.slot = '0;
        if (need_slot) begin
          take_o[pending_class_q-1] = finish;
          move = take_ok_i[pending_class_q-1];
          new_entry.slot = SLOT_ID_W'(take_slot_i[pending_class_q-1]);
        end
      end
    end

    // Return the old slot whenever the entry leaves it, with the pools on or off
    if (pending_q && !pending_set_q && move && old_class != '0 &&
        (entry_class != old_class || new_entry.slot != old_entry.slot)) begin
      returned = finish;
    end

    // Return the slot of a migrated region at its release
    if (move_valid_i && move_class != '0) begin
      returned = 1'b1;
      returned_pc = move_pc_i;
      returned_slot = move_slot_i;
      returned_class = move_class;
    end
  end

  // Invalidate the slot that the zero fill is about to write, with nothing returned to a pool
  assign flush_ready_o = (inval_valid_q == '0) && !returned;
  assign flush = flush_valid_i && flush_ready_o;

  // Give the slot to its pool only once its PC has dropped the slot's cached check columns
  assign inval_fire = (inval_valid_q & inval_ready_i) != '0;
  always_comb begin
    give_o = '0;
    if (inval_fire && inval_give_q) give_o[inval_class_q-1] = 1'b1;
  end
  assign give_slot_o   = quarter_t'(inval_slot_q);
  assign inval_valid_o = inval_valid_q;
  assign inval_slot_o  = inval_slot_q;
  assign inval_class_o = inval_class_q;

  // Write the new entry into the moving PC's column of the row
  always_comb begin
    table_we = clearing_q || (finish && move);
    table_waddr = clearing_q ? clear_idx_q : pending_region_q;
    table_wdata = '0;
    if (!clearing_q) begin
      table_wdata = table_rdata;
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        if (pending_pc_q == PC_W'(c)) table_wdata[c*TABLE_ENTRY_W+:TABLE_ENTRY_W] = new_entry;
      end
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

  // Move the region's reference from its old profile to the new one
  always_comb begin
    for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
      refcount_d[p] = refcount_q[p];
      if (finish && move && !pending_set_q && old_entry.profile == profile_id_t'(p)) begin
        refcount_d[p] = refcount_d[p] - 1'b1;
      end
      if (finish && move && !pending_set_q && pending_profile_q == profile_id_t'(p)) begin
        refcount_d[p] = refcount_d[p] + 1'b1;
      end
      if (move_valid_i && move_from_i == profile_id_t'(p)) refcount_d[p] = refcount_d[p] - 1'b1;
      if (move_valid_i && move_to_i == profile_id_t'(p)) refcount_d[p] = refcount_d[p] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refcount_q <= '0;
      refcount_q[0] <= ALL_REGIONS;
      clearing_q <= 1'b1;
      clear_idx_q <= '0;
      pending_q <= 1'b0;
      pending_select_q <= 1'b0;
      pending_set_q <= 1'b0;
      pending_pc_q <= '0;
      pending_region_q <= '0;
      pending_profile_q <= '0;
      pending_slot_q <= '0;
      pending_class_q <= '0;
      lookup_pc_q <= '0;
      fetch_q <= 1'b0;
      fetch_region_q <= '0;
      region_wr_valid_q <= 1'b0;
      region_wr_pc_q <= '0;
      region_wr_idx_q <= '0;
      region_wr_q <= '0;
      inval_valid_q <= '0;
      inval_slot_q <= '0;
      inval_class_q <= '0;
      inval_give_q <= 1'b0;
    end else begin
      refcount_q <= refcount_d;

      // Clear the table once after reset
      if (clearing_q) begin
        clear_idx_q <= clear_idx_q + 1'b1;
        if (clear_idx_q == '1) clearing_q <= 1'b0;
      end

      // Capture the request, then write the table and the PC's copy
      region_wr_valid_q <= 1'b0;
      if (start) begin
        pending_q <= 1'b1;
        pending_select_q <= sel_valid_i;
        pending_set_q <= set_valid_i;
        pending_pc_q <= sel_valid_i ? sel_pc_i : set_valid_i ? set_pc_i : sw_pc_i;
        pending_region_q <= sel_valid_i ? sel_region_i : set_valid_i ? set_region_i : sw_region_i;
        pending_profile_q <= sel_valid_i ? sel_profile_i :
            set_valid_i ? set_entry_i.profile : sw_profile_i;
        pending_slot_q <= set_valid_i ? set_entry_i.slot : sw_slot_i;
        pending_class_q <= sel_class_i;
      end else if (finish) begin
        pending_q <= 1'b0;
        pending_select_q <= 1'b0;
        pending_set_q <= 1'b0;
        region_wr_valid_q <= move;
        region_wr_pc_q <= pending_pc_q;
        region_wr_idx_q <= pending_region_q;
        region_wr_q <= '{profile: new_entry.profile, slot: new_entry.slot};
      end
      if (lookup_i) lookup_pc_q <= lookup_pc_i;

      // Register the read address
      fetch_q <= start || lookup_i;
      if (sel_valid_i) fetch_region_q <= sel_region_i;
      else if (sw_valid_i) fetch_region_q <= sw_region_i;
      else if (set_valid_i) fetch_region_q <= set_region_i;
      else if (lookup_i) fetch_region_q <= lookup_region_i;

      // Hold the invalidate of a returned or filled slot until its PC takes it. Only a slot returned
      // with the pools on goes to a pool, because software owns the slots otherwise.
      if (returned) begin
        for (int unsigned c = 0; c < NUM_PCS; c++) inval_valid_q[c] <= (returned_pc == PC_W'(c));
        inval_slot_q  <= returned_slot;
        inval_class_q <= returned_class;
        inval_give_q  <= pools_enable_i;
      end else if (flush) begin
        for (int unsigned c = 0; c < NUM_PCS; c++) inval_valid_q[c] <= (flush_pc_i == PC_W'(c));
        inval_slot_q  <= flush_slot_i;
        inval_class_q <= flush_class_i;
        inval_give_q  <= 1'b0;
      end else if (inval_fire) begin
        inval_valid_q <= '0;
      end
    end
  end

  always_comb begin
    entry_t entry;
    entry = entry_of(table_rdata, lookup_pc_q);
    lookup_profile_o = entry.profile;
    lookup_slot_o = entry.slot;
  end

  assign refcount_o = refcount_q;
  assign busy_o = clearing_q || pending_q;
  assign inval_busy_o = inval_valid_q != '0;
  assign select_pending_o = pending_q && pending_select_q;
  assign region_wr_valid_o = region_wr_valid_q;
  assign region_wr_pc_o = region_wr_pc_q;
  assign region_wr_idx_o = region_wr_idx_q;
  assign region_wr_o = region_wr_q;

  `LK_ASSERT(OneStart, $onehot0({sw_valid_i, sel_valid_i, set_valid_i}))
  `LK_ASSERT(
      MoveOnlyBesideSet,
      move_valid_i |-> !sw_valid_i && !sel_valid_i && !lookup_i && !(pending_q && !pending_set_q))
  `LK_ASSERT(MoveFromUsedProfile, move_valid_i |-> refcount_q[move_from_i] != '0)
  `LK_ASSERT(StartWhenIdle, start |-> !pending_q && !clearing_q && !fetch_q)
  `LK_ASSERT(LookupAlone, lookup_i |-> !start && !pending_q && !clearing_q && !fetch_q)
  `LK_ASSERT(EveryRegionCounted, refcount_total(refcount_q) == ALL_REGIONS)
  `LK_ASSERT(OnlyPoolMissStays, finish && !move |-> need_slot)
  `LK_ASSERT(OneReturnAtATime, returned |-> inval_valid_q == '0)
  `LK_ASSERT(InvalidateOnePc, $onehot0(inval_valid_q))
  `LK_ASSERT(InvalidateHeld, inval_valid_q != '0 && !inval_fire |=> $stable
                             ({inval_valid_q, inval_slot_q, inval_class_q}))
  `LK_ASSERT(InvalidateHasClass, inval_valid_q != '0 |-> inval_class_q != '0)
  `LK_ASSERT(OneTake, $onehot0(take_o))
  `LK_ASSERT(OneGive, $onehot0(give_o))
  `LK_ASSERT(FlushHasClass, flush_valid_i |-> flush_class_i != '0)
  `LK_ASSERT(FlushAlone, flush_valid_i |-> !pending_q && !start && !move_valid_i)
  `LK_ASSERT(RegionWritePcInRange, region_wr_valid_o |-> (32'(region_wr_pc_o) < NUM_PCS))
endmodule
