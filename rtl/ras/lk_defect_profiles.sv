// Installable profiles and selection launch
module lk_defect_profiles
  import lk_pkg::*;
  import lk_ras_pkg::*;
  import lk_defect_pkg::*;
#(
    parameter int unsigned FOLD_LIMIT = FOLD_DEPTH
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  logic            [                  2:0]                 e_i,
    input  logic                                                    mask_we_i,
    input  profile_id_t                                             mask_profile_i,
    input  logic            [                  1:0]                 mask_word_i,
    input  logic            [                 31:0]                 mask_wdata_i,
    input  logic            [     NUM_PROFILES-1:0][REFCOUNT_W-1:0] refcount_i,
    input  logic                                                    hold_i,
    input  profile_id_t                                             hold_profile_i,
    input  logic                                                    select_i,
    input  logic            [             PC_W-1:0]                 select_pc_i,
    input  region_t                                                 select_region_i,
    input  logic                                                    select_current_i,
    input  logic                                                    boot_select_i,
    input  logic            [             PC_W-1:0]                 boot_pc_i,
    input  region_t                                                 boot_region_i,
    input  logic                                                    online_select_i,
    input  logic            [             PC_W-1:0]                 online_pc_i,
    input  region_t                                                 online_region_i,
    input  logic                                                    probe_i,
    input  erasure_rec_t                                            probe_rec_i,
    input  profile_id_t                                             probe_profile_i,
    input  profile_id_t                                             current_profile_i,
    input  logic            [        NUM_POOLS-1:0]                 assign_take_i,
    input  logic            [        NUM_POOLS-1:0]                 pool_ok_i,
    input  logic                                                    select_pending_i,
    input  logic                                                    assign_busy_i,
    input  list_count_t                                             list_count_i,
    input  logic                                                    list_overflow_i,
    output logic                                                    list_re_o,
    output list_idx_t                                               list_raddr_o,
    input  erasure_rec_t                                            list_rdata_i,
    output logic            [     NUM_PROFILES-1:0][  NUM_ROWS-1:0] profile_mask_o,
    output logic            [     NUM_PROFILES-1:0]                 profile_busy_o,
    output slot_class_t     [     NUM_PROFILES-1:0]                 profile_class_o,
    output logic                                                    start_o,
    output logic            [             PC_W-1:0]                 start_pc_o,
    output region_t                                                 start_region_o,
    output logic                                                    engine_busy_o,
    output logic                                                    done_o,
    output logic                                                    online_o,
    output profile_id_t                                             profile_o,
    output slot_class_t                                             class_o,
    output logic                                                    probe_done_o,
    output logic                                                    probe_pass_o,
    output logic                                                    select_busy_o,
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

  // Selection launch
  logic                                read_q;
  logic                                launch_q;
  logic            [         PC_W-1:0] select_pc_q;
  region_t                             select_region_q;
  logic                                select_current_q;
  logic                                refused_q;
  logic                                no_slot_q;
  logic                                select_event_q;
  logic                                refuse;
  profile_id_t                         launch_profile_q;
  logic                                online_select_q;
  logic                                select_start;
  logic            [         PC_W-1:0] select_pc;
  region_t                             select_region;

  // Selection engine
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

  assign select_busy_o = read_q || launch_q || engine_busy || select_pending_i;

  // Drive the installed masks and busy flags. The target of a migration counts as used from the order
  // on, so that no selection installs over it before its reference arrives at the release.
  always_comb begin
    profile_mask_o[0] = PROFILE0_MASK;
    profile_mask_o[NUM_PROFILES-1] = PROFILE7_MASK;
    for (int unsigned p = FIRST_FREE; p <= LAST_FREE; p++) profile_mask_o[p] = mask_q[p-FIRST_FREE];
    for (int unsigned p = 0; p < NUM_PROFILES; p++) begin
      profile_busy_o[p] = (refcount_i[p] != '0) || (hold_i && 32'(hold_profile_i) == p);
    end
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

  assign class_o = engine_install ? engine_class_q : profile_class_q[engine_profile];
  assign profile_class_o = profile_class_q;

  // Start a selection from SELECT, from the boot flow or from a record
  assign select_start = select_i || boot_select_i || online_select_i;
  always_comb begin
    select_pc = select_pc_i;
    select_region = select_region_i;
    if (boot_select_i) begin
      select_pc = boot_pc_i;
      select_region = boot_region_i;
    end else if (online_select_i) begin
      select_pc = online_pc_i;
      select_region = online_region_i;
    end
  end

  assign start_o = select_start;
  assign start_pc_o = select_pc;
  assign start_region_o = select_region;

  // Refuse a region on profile 7, which keeps its profile until software reassigns it
  assign refuse = launch_q && (current_profile_i == LAST_PROFILE);

  // Start from profile 0, from the mask of the region's current profile, or probe a record against it
  always_comb begin
    start_mask = select_current_q ? profile_mask_o[current_profile_i] : PROFILE0_MASK;
    if (probe_i) start_mask = profile_mask_o[probe_profile_i];
  end

  lk_defect_select #(
      .FOLD_LIMIT(FOLD_LIMIT)
  ) u_select (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (launch_q && !refuse),
      .probe_i            (probe_i),
      .probe_rec_i        (probe_rec_i),
      .start_mask_i       (start_mask),
      .e_i                (e_i),
      .list_count_i       (list_count_i),
      .list_overflow_i    (list_overflow_i),
      .list_re_o          (list_re_o),
      .list_raddr_o       (list_raddr_o),
      .list_rdata_i       (list_rdata_i),
      .profile_mask_i     (profile_mask_o),
      .profile_installed_i(profile_installed),
      .profile_free_i     (profile_free),
      .busy_o             (engine_busy),
      .done_o             (engine_done),
      .probe_done_o       (probe_done_o),
      .probe_pass_o       (probe_pass_o),
      .outcome_o          (engine_outcome),
      .mask_o             (engine_mask),
      .folded_o           (engine_folded),
      .profile_o          (engine_profile),
      .install_o          (engine_install),
      .cycles_o           (engine_cycles)
  );

  assign engine_busy_o = engine_busy;
  assign done_o = engine_done;
  assign online_o = online_select_q;
  assign profile_o = engine_profile;

  // Report the last selection, or its refusal
  always_comb begin
    select_outcome_o = engine_outcome;
    select_profile_o = engine_profile;
    select_install_o = engine_install;
    select_no_slot_o = no_slot_q;
    select_folded_o  = engine_folded;
    if (no_slot_q) select_profile_o = launch_profile_q;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_FREE; p++) mask_q[p] <= PROFILE0_MASK;
      read_q <= 1'b0;
      launch_q <= 1'b0;
      select_pc_q <= '0;
      select_region_q <= '0;
      select_current_q <= 1'b0;
      refused_q <= 1'b0;
      no_slot_q <= 1'b0;
      launch_profile_q <= '0;
      select_event_q <= 1'b0;
      online_select_q <= 1'b0;
    end else begin
      // Write a mask from the registers, or install the selected one in a free profile
      if (mask_we_i) begin
        mask_q[32'(mask_profile_i)-FIRST_FREE][32*mask_word_i+:32] <= mask_wdata_i;
      end
      if (engine_done && engine_install) begin
        mask_q[32'(engine_profile)-FIRST_FREE] <= engine_mask;
      end

      // Launch a selection once the region's table row is read, two cycles after the lookup
      read_q   <= select_start;
      launch_q <= read_q;
      if (select_start) begin
        select_pc_q <= select_pc;
        select_region_q <= select_region;
        select_current_q <= (select_i && select_current_i) || online_select_i;
      end
      if (online_select_i) online_select_q <= 1'b1;
      else if (engine_done) online_select_q <= 1'b0;
      if (launch_q) begin
        refused_q <= refuse;
        no_slot_q <= 1'b0;
        launch_profile_q <= current_profile_i;
      end
      if ((assign_take_i & ~pool_ok_i) != '0) no_slot_q <= 1'b1;
      select_event_q <= (select_events_o != '0);
    end
  end

  assign select_event_o = select_event_q;

  `LK_ASSERT(NoWriteToUsedProfile, mask_we_i |-> !profile_busy_o[mask_profile_i])
  `LK_ASSERT(FixedProfilesNeverWritten, mask_we_i |-> mask_profile_i != '0 && mask_profile_i != '1)
  `LK_ASSERT(InstallOnlyUnused, engine_done && engine_install |-> profile_free[engine_profile])
  `LK_ASSERT(InstalledMaskHoldsBaseRows,
             engine_done && engine_install |-> engine_mask[BASE_ROWS-1:0] == '1)
  `LK_ASSERT(SelectionStartsIdle, launch_q |-> !assign_busy_i)
endmodule
