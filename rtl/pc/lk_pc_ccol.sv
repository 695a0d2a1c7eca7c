// Check-column lookup port
module lk_pc_ccol
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input  logic                                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the carve-out size of the map configuration
    input  map_cfg_t                                     map_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output slot_class_t [NUM_PROFILES-1:0]               slot_class_o,
    output logic        [       ROW_W-1:0]               carve_row_o,
    input  logic                                         host_valid_i,
    input  pc_addr_t                                     host_addr_i,
    input  slot_class_t                                  host_class_i,
    output logic                                         host_fire_o,
    input  logic                                         maint_valid_i,
    input  pc_addr_t                                     maint_addr_i,
    input  slot_class_t                                  maint_class_i,
    input  logic                                         maint_nofill_i,
    output logic                                         maint_fire_o,
    output cb_line_t                                     fire_line_o,
    output logic                                         lookup_valid_o,
    output pc_addr_t                                     lookup_addr_o,
    output slot_class_t                                  lookup_class_o,
    output logic                                         lookup_nofill_o,
    input  logic                                         lookup_ready_i,
    input  cb_line_t                                     lookup_line_i
);
  `include "lk_assert.svh"

  localparam int unsigned GROUPS_ABOVE = INLINE_W / 32;
  localparam int unsigned GROUP_COUNT_W = $clog2(32 + 1);
  localparam int unsigned COUNT_W = $clog2(INLINE_W + 1);

  logic [NUM_PROFILES-1:0][GROUPS_ABOVE-1:0][GROUP_COUNT_W-1:0] group_count_q;
  slot_class_t [NUM_PROFILES-1:0] class_q;
  logic [ROW_W-1:0] carve_row_q;
  logic maint_owner_q;
  logic maint_owner_d;
  logic source_valid;
  logic fire;
  logic host_fire;
  logic fire_q;
  logic fire_maint_q;
  cb_line_t fire_line_q;

  // Count the enabled inline rows of every profile in two stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_count_q <= '0;
      class_q       <= '0;
      carve_row_q   <= '0;
    end else begin
      for (int p = 0; p < NUM_PROFILES; p++) begin
        for (int g = 0; g < GROUPS_ABOVE; g++) begin
          group_count_q[p][g] <= GROUP_COUNT_W'($countones(profile_mask_i[p][BASE_ROWS+32*g+:32]));
        end
      end
      for (int p = 0; p < NUM_PROFILES; p++) begin
        automatic logic [COUNT_W-1:0] count = '0;
        for (int g = 0; g < GROUPS_ABOVE; g++) count += COUNT_W'(group_count_q[p][g]);
        if (count == '0) class_q[p] <= 2'd0;
        else if (count <= COUNT_W'(32)) class_q[p] <= 2'd1;
        else if (count <= COUNT_W'(64)) class_q[p] <= 2'd2;
        else class_q[p] <= 2'd3;
      end

      // First carve-out row, 16 (1024 - K)
      carve_row_q <= ROW_W'({(REGION_W + 1)'(NUM_REGIONS) - map_cfg_i.carve_k, 4'b0});
    end
  end

  assign slot_class_o = class_q;
  assign carve_row_o = carve_row_q;

  // Serve one source until its lookup is accepted, then the other if it waits
  assign source_valid = maint_owner_q ? maint_valid_i : host_valid_i;
  assign lookup_addr_o = maint_owner_q ? maint_addr_i : host_addr_i;
  assign lookup_class_o = maint_owner_q ? maint_class_i : host_class_i;
  assign lookup_nofill_o = maint_owner_q && maint_nofill_i;

  // Report an accepted lookup to its source one cycle later, so that the tag compare ends in a flop and
  // not in the scheduler's enqueue. The host intake moves on to its next lookup in that cycle, but the
  // maintenance intake still presents the accepted one, so mask it.
  assign lookup_valid_o = source_valid && !(fire_q && fire_maint_q && maint_owner_q);
  assign fire = lookup_valid_o && lookup_ready_i;
  assign host_fire = fire && !maint_owner_q;
  assign host_fire_o = fire_q && !fire_maint_q;
  assign maint_fire_o = fire_q && fire_maint_q;
  assign fire_line_o = fire_line_q;

  always_comb begin
    maint_owner_d = maint_owner_q;
    if (!lookup_valid_o || fire) begin
      if (maint_owner_q && host_valid_i) maint_owner_d = 1'b0;
      else if (!maint_owner_q && maint_valid_i) maint_owner_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_owner_q <= 1'b0;
      fire_q        <= 1'b0;
      fire_maint_q  <= 1'b0;
    end else begin
      maint_owner_q <= maint_owner_d;
      fire_q        <= fire;
      fire_maint_q  <= maint_owner_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) fire_line_q <= lookup_line_i;
  end

  `LK_ASSERT_KNOWN(OwnerKnown, maint_owner_q)
  `LK_ASSERT(HostHeld, host_valid_i && !host_fire |=> host_valid_i && $stable(host_addr_i))
  `LK_ASSERT(MaintHeld, maint_valid_i && !maint_fire_o |=> maint_valid_i && $stable(maint_addr_i))
  `LK_ASSERT(FireReported, fire |=> host_fire_o || maint_fire_o)
  `LK_ASSERT(HostClass, host_valid_i |-> host_class_i != 2'd0)
  `LK_ASSERT(MaintClass, maint_valid_i |-> maint_class_i != 2'd0)
endmodule
