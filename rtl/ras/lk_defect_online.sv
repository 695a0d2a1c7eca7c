// Online record intake and migration orders
module lk_defect_online
  import lk_pkg::*;
  import lk_ras_pkg::SLOT_ID_W;
  import lk_defect_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             idle_i,
    input  logic                             pools_enable_i,
    input  slot_class_t   [NUM_PROFILES-1:0] profile_class_i,
    input  logic                             persist_valid_i,
    output logic                             persist_ready_o,
    input  logic          [        PC_W-1:0] persist_pc_i,
    input  region_t                          persist_region_i,
    input  erasure_rec_t                     persist_record_i,
    input  logic                             order_i,
    input  logic          [        PC_W-1:0] order_pc_i,
    input  region_t                          order_region_i,
    input  profile_id_t                      order_profile_i,
    output logic                             migrate_valid_o,
    input  logic                             migrate_ready_i,
    output logic          [        PC_W-1:0] migrate_pc_o,
    output region_t                          migrate_region_o,
    output region_entry_t                    migrate_old_o,
    output region_entry_t                    migrate_new_o,
    input  logic                             switch_valid_i,
    input  logic          [        PC_W-1:0] switch_pc_i,
    input  region_t                          switch_region_i,
    input  logic                             release_valid_i,
    input  logic          [        PC_W-1:0] release_pc_i,
    input  region_t                          release_region_i,
    output logic                             lookup_o,
    output logic          [        PC_W-1:0] pc_o,
    output region_t                          region_o,
    input  profile_id_t                      lookup_profile_i,
    input  logic          [   SLOT_ID_W-1:0] lookup_slot_i,
    input  logic                             holder_valid_i,
    input  logic          [        PC_W-1:0] holder_pc_i,
    input  region_t                          holder_region_i,
    output logic                             load_o,
    output logic                             store_o,
    input  logic                             xfer_done_i,
    input  list_count_t                      list_count_i,
    output logic                             list_re_o,
    output list_idx_t                        list_raddr_o,
    input  erasure_rec_t                     list_rdata_i,
    output logic                             push_o,
    output erasure_rec_t                     push_rec_o,
    output logic                             rec_we_o,
    output list_idx_t                        rec_waddr_o,
    output erasure_rec_t                     rec_wdata_o,
    output logic                             probe_o,
    output erasure_rec_t                     probe_rec_o,
    output profile_id_t                      profile_o,
    input  logic                             probe_done_i,
    input  logic                             probe_pass_i,
    output logic                             select_o,
    input  logic                             select_done_i,
    input  profile_id_t                      select_profile_i,
    input  slot_class_t                      select_class_i,
    output logic          [   NUM_POOLS-1:0] take_o,
    input  logic          [   NUM_POOLS-1:0] take_ok_i,
    input  quarter_t      [   NUM_POOLS-1:0] take_slot_i,
    output logic                             set_o,
    output region_entry_t                    set_entry_o,
    output logic                             move_o,
    output profile_id_t                      move_from_o,
    output profile_id_t                      move_to_o,
    output logic          [   SLOT_ID_W-1:0] move_slot_o,
    output logic                             hold_o,
    output profile_id_t                      hold_profile_o,
    output logic                             intake_busy_o,
    output logic                             intake_merged_o,
    output logic                             intake_failed_o,
    output logic                             intake_ordered_o,
    output logic                             migrate_busy_o,
    output logic                             switched_o,
    output logic                             no_slot_o,
    output logic                             same_o,
    output logic                             from_record_o,
    output logic          [        PC_W-1:0] order_pc_o,
    output region_t                          order_region_o,
    output profile_id_t                      old_profile_o,
    output profile_id_t                      new_profile_o,
    output logic          [   SLOT_ID_W-1:0] new_slot_o,
    output logic                             record_taken_o,
    output logic                             record_failed_o
);
  `include "lk_assert.svh"

  localparam profile_id_t LAST_PROFILE = profile_id_t'(NUM_PROFILES - 1);
  localparam int unsigned CANDIDATES = 2 * REC_POS;
  localparam int unsigned MAX_COUNT = (1 << ERASURE_COUNT_W) - 1;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LOOKUP,
    ST_LOOKUP_READ,
    ST_LOOKUP_WAIT,
    ST_LOAD,
    ST_LOAD_WAIT,
    ST_SCAN_START,
    ST_SCAN,
    ST_MERGE,
    ST_WRITE,
    ST_STORE,
    ST_STORE_WAIT,
    ST_PROBE,
    ST_PROBE_WAIT,
    ST_SOLVE,
    ST_SOLVE_WAIT,
    ST_ORDER,
    ST_SEND,
    ST_SWITCH,
    ST_RELEASE,
    ST_DONE
  } state_e;

  state_e                       state_q;
  logic                         from_record_q;
  logic         [     PC_W-1:0] pc_q;
  region_t                      region_q;
  erasure_rec_t                 record_q;
  profile_id_t                  old_profile_q;
  logic         [SLOT_ID_W-1:0] old_slot_q;
  profile_id_t                  new_profile_q;
  slot_class_t                  new_class_q;
  logic         [SLOT_ID_W-1:0] new_slot_q;
  logic                         issuing_q;
  list_idx_t                    issue_idx_q;
  logic                         read_valid_q;
  list_idx_t                    read_idx_q;
  logic                         found_q;
  list_idx_t                    found_idx_q;
  erasure_rec_t                 found_rec_q;
  erasure_rec_t                 merged_q;
  logic                         changed_q;
  logic                         merged_flag_q;
  logic                         failed_flag_q;
  logic                         ordered_flag_q;
  logic                         switched_q;
  logic                         no_slot_q;
  logic                         same_q;
  logic         [     PC_W-1:0] order_pc_q;
  region_t                      order_region_q;
  profile_id_t                  order_profile_q;
  profile_id_t                  order_old_q;
  logic                         order_from_record_q;

  logic                         start_record;
  logic                         match;
  logic                         switch_match;
  logic                         release_match;
  erasure_rec_t                 merged;

  // Merge two records of one word: union of the positions, lowest four kept, largest count
  /* verilator lint_off UNUSEDSIGNAL */
  // The fresh record names the same word as the listed one
  function automatic erasure_rec_t merge(input erasure_rec_t listed, input erasure_rec_t fresh);
    /* verilator lint_on UNUSEDSIGNAL */
    erasure_rec_t                  result;
    position_t    [CANDIDATES-1:0] value;
    logic         [CANDIDATES-1:0] used;
    logic         [CANDIDATES-1:0] first;
    int unsigned                   rank;
    int unsigned                   distinct;
    int unsigned                   count;
    result = '0;
    result.word = listed.word;
    for (int unsigned k = 0; k < REC_POS; k++) begin
      value[k] = listed.pos[k];
      used[k] = 32'(listed.count) > k;
      value[REC_POS+k] = fresh.pos[k];
      used[REC_POS+k] = 32'(fresh.count) > k;
    end

    // Keep the first copy of every position, and place it by the positions below it
    distinct = 0;
    for (int unsigned a = 0; a < CANDIDATES; a++) begin
      first[a] = used[a];
      for (int unsigned b = 0; b < a; b++) begin
        if (used[b] && value[b] == value[a]) first[a] = 1'b0;
      end
    end
    for (int unsigned a = 0; a < CANDIDATES; a++) begin
      rank = 0;
      for (int unsigned b = 0; b < CANDIDATES; b++) begin
        if (first[b] && value[b] < value[a]) rank++;
      end
      if (first[a]) begin
        distinct++;
        if (rank < REC_POS) result.pos[rank] = value[a];
      end
    end

    count = distinct;
    if (32'(listed.count) > count) count = 32'(listed.count);
    if (32'(fresh.count) > count) count = 32'(fresh.count);
    if (count > MAX_COUNT) count = MAX_COUNT;
    result.count = ERASURE_COUNT_W'(count);
    return result;
  endfunction

  assign start_record = (state_q == ST_IDLE) && !order_i && idle_i && persist_valid_i;
  assign persist_ready_o = (state_q == ST_IDLE) && !order_i && idle_i;
  assign match = read_valid_q && !found_q && (list_rdata_i.word == record_q.word);
  assign switch_match = switch_valid_i && switch_pc_i == pc_q && switch_region_i == region_q;
  assign release_match = release_valid_i && release_pc_i == pc_q && release_region_i == region_q;
  assign merged = merge(found_rec_q, record_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      from_record_q <= 1'b0;
      pc_q <= '0;
      region_q <= '0;
      record_q <= '0;
      old_profile_q <= '0;
      old_slot_q <= '0;
      new_profile_q <= '0;
      new_class_q <= '0;
      new_slot_q <= '0;
      issuing_q <= 1'b0;
      issue_idx_q <= '0;
      read_valid_q <= 1'b0;
      read_idx_q <= '0;
      found_q <= 1'b0;
      found_idx_q <= '0;
      found_rec_q <= '0;
      merged_q <= '0;
      changed_q <= 1'b0;
      merged_flag_q <= 1'b0;
      failed_flag_q <= 1'b0;
      ordered_flag_q <= 1'b0;
      switched_q <= 1'b0;
      no_slot_q <= 1'b0;
      same_q <= 1'b0;
      order_pc_q <= '0;
      order_region_q <= '0;
      order_profile_q <= '0;
      order_old_q <= '0;
      order_from_record_q <= 1'b0;
    end else begin
      read_valid_q <= issuing_q;
      read_idx_q   <= issue_idx_q;

      unique case (state_q)
        // Take a software order before a record
        ST_IDLE: begin
          if (order_i) begin
            from_record_q <= 1'b0;
            pc_q <= order_pc_i;
            region_q <= order_region_i;
            new_profile_q <= order_profile_i;
            new_class_q <= profile_class_i[order_profile_i];
            state_q <= ST_LOOKUP;
          end else if (start_record) begin
            from_record_q <= 1'b1;
            pc_q <= persist_pc_i;
            region_q <= persist_region_i;
            record_q <= persist_record_i;
            merged_flag_q <= 1'b0;
            failed_flag_q <= 1'b0;
            ordered_flag_q <= 1'b0;
            state_q <= ST_LOOKUP;
          end
        end

        // Read the region's entry
        ST_LOOKUP: state_q <= ST_LOOKUP_READ;

        ST_LOOKUP_READ: state_q <= ST_LOOKUP_WAIT;

        ST_LOOKUP_WAIT: begin
          old_profile_q <= lookup_profile_i;
          old_slot_q <= lookup_slot_i;
          if (!from_record_q) state_q <= ST_ORDER;
          else if (holder_valid_i && holder_pc_i == pc_q && holder_region_i == region_q)
            state_q <= ST_SCAN_START;
          else state_q <= ST_LOAD;
        end

        // Fetch the region's list unless the unit holds it
        ST_LOAD: state_q <= ST_LOAD_WAIT;

        ST_LOAD_WAIT: if (xfer_done_i) state_q <= ST_SCAN_START;

        // Look for the word in the list, one record per cycle
        ST_SCAN_START: begin
          found_q <= 1'b0;
          issue_idx_q <= '0;
          issuing_q <= (list_count_i != '0);
          state_q <= (list_count_i != '0) ? ST_SCAN : ST_MERGE;
        end

        ST_SCAN: begin
          if (issuing_q) begin
            issue_idx_q <= issue_idx_q + 1'b1;
            if (list_count_t'(issue_idx_q) + 1'b1 == list_count_i) issuing_q <= 1'b0;
          end
          if (match) begin
            found_q <= 1'b1;
            found_idx_q <= read_idx_q;
            found_rec_q <= list_rdata_i;
            issuing_q <= 1'b0;
            state_q <= ST_MERGE;
          end else if (!issuing_q && !read_valid_q) begin
            state_q <= ST_MERGE;
          end
        end

        // Merge into the listed record, or append
        ST_MERGE: begin
          merged_q <= found_q ? merged : record_q;
          changed_q <= !found_q || (merged != found_rec_q);
          merged_flag_q <= found_q;
          state_q <= ST_WRITE;
        end

        ST_WRITE: state_q <= changed_q ? ST_STORE : ST_PROBE;

        ST_STORE: state_q <= ST_STORE_WAIT;

        ST_STORE_WAIT: if (xfer_done_i) state_q <= ST_PROBE;

        // Check the word against the region's current mask
        ST_PROBE: state_q <= ST_PROBE_WAIT;

        ST_PROBE_WAIT: begin
          if (probe_done_i) begin
            failed_flag_q <= !probe_pass_i;
            if (probe_pass_i || old_profile_q == LAST_PROFILE) state_q <= ST_DONE;
            else state_q <= ST_SOLVE;
          end
        end

        // Solve again from the current mask
        ST_SOLVE: state_q <= ST_SOLVE_WAIT;

        ST_SOLVE_WAIT: begin
          if (select_done_i) begin
            new_profile_q <= select_profile_i;
            new_class_q <= select_class_i;
            state_q <= (select_profile_i == old_profile_q) ? ST_DONE : ST_ORDER;
          end
        end

        // Take a slot of the new class, the spare included
        ST_ORDER: begin
          switched_q <= 1'b0;
          no_slot_q <= 1'b0;
          same_q <= 1'b0;
          order_pc_q <= pc_q;
          order_region_q <= region_q;
          order_profile_q <= new_profile_q;
          order_old_q <= old_profile_q;
          order_from_record_q <= from_record_q;
          new_slot_q <= '0;
          if (new_profile_q == old_profile_q) begin
            same_q  <= 1'b1;
            state_q <= ST_DONE;
          end else if (new_class_q == '0) begin
            state_q <= ST_SEND;
          end else if (!pools_enable_i || !take_ok_i[new_class_q-1]) begin
            no_slot_q <= 1'b1;
            state_q   <= ST_DONE;
          end else begin
            new_slot_q <= SLOT_ID_W'(take_slot_i[new_class_q-1]);
            state_q <= ST_SEND;
          end
        end

        ST_SEND: begin
          if (migrate_ready_i) begin
            ordered_flag_q <= from_record_q;
            state_q <= ST_SWITCH;
          end
        end

        // Write the table when the last line is enqueued, and move the count when the old entries drain
        ST_SWITCH: begin
          if (switch_match) begin
            switched_q <= 1'b1;
            state_q <= release_match ? ST_DONE : ST_RELEASE;
          end
        end

        ST_RELEASE: if (release_match) state_q <= ST_DONE;

        ST_DONE: state_q <= ST_IDLE;

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // Region and list requests
  assign lookup_o = (state_q == ST_LOOKUP);
  assign pc_o = pc_q;
  assign region_o = region_q;
  assign load_o = (state_q == ST_LOAD);
  assign store_o = (state_q == ST_STORE);
  assign list_re_o = issuing_q;
  assign list_raddr_o = issue_idx_q;
  assign push_o = (state_q == ST_WRITE) && changed_q && !merged_flag_q;
  assign push_rec_o = merged_q;
  assign rec_we_o = (state_q == ST_WRITE) && changed_q && merged_flag_q;
  assign rec_waddr_o = found_idx_q;
  assign rec_wdata_o = merged_q;
  assign probe_o = (state_q == ST_PROBE);
  assign probe_rec_o = merged_q;
  assign profile_o = old_profile_q;
  assign select_o = (state_q == ST_SOLVE);

  // Pool, table and count requests
  always_comb begin
    take_o = '0;
    if (state_q == ST_ORDER && new_profile_q != old_profile_q && new_class_q != '0 && pools_enable_i)
    begin
      take_o[new_class_q-1] = 1'b1;
    end
  end

  assign set_o = (state_q == ST_SWITCH) && switch_match;
  assign set_entry_o = '{profile: new_profile_q, slot: new_slot_q};
  assign move_o = (state_q == ST_SWITCH || state_q == ST_RELEASE) && release_match &&
      (state_q == ST_RELEASE || switch_match);
  assign move_from_o = old_profile_q;
  assign move_to_o = new_profile_q;
  assign move_slot_o = old_slot_q;
  assign hold_o = (state_q == ST_SEND || state_q == ST_SWITCH || state_q == ST_RELEASE);
  assign hold_profile_o = new_profile_q;

  // Migration order
  assign migrate_valid_o = (state_q == ST_SEND);
  assign migrate_pc_o = pc_q;
  assign migrate_region_o = region_q;
  assign migrate_old_o = '{profile: old_profile_q, slot: old_slot_q};
  assign migrate_new_o = '{profile: new_profile_q, slot: new_slot_q};

  // Status
  assign intake_busy_o = (state_q != ST_IDLE) && from_record_q &&
      !(state_q inside {ST_SEND, ST_SWITCH, ST_RELEASE});
  assign intake_merged_o = merged_flag_q;
  assign intake_failed_o = failed_flag_q;
  assign intake_ordered_o = ordered_flag_q;
  assign migrate_busy_o = (state_q inside {ST_SEND, ST_SWITCH, ST_RELEASE}) ||
      (state_q != ST_IDLE && !from_record_q);
  assign switched_o = switched_q;
  assign no_slot_o = no_slot_q;
  assign same_o = same_q;
  assign from_record_o = order_from_record_q;
  assign order_pc_o = order_pc_q;
  assign order_region_o = order_region_q;
  assign old_profile_o = order_old_q;
  assign new_profile_o = order_profile_q;
  assign new_slot_o = new_slot_q;
  assign record_taken_o = start_record;
  assign record_failed_o = (state_q == ST_PROBE_WAIT) && probe_done_i && !probe_pass_i;

  `LK_ASSERT(OrderWhenIdle, order_i |-> state_q == ST_IDLE)
  `LK_ASSERT(OrderHeld, migrate_valid_o && !migrate_ready_i |=> migrate_valid_o && $stable
                        ({migrate_pc_o, migrate_region_o, migrate_old_o, migrate_new_o}))
  `LK_ASSERT(SwitchOnlyWhenOrdered, switch_valid_i |-> state_q == ST_SWITCH && switch_match)
  `LK_ASSERT(
      ReleaseAfterSwitch,
      release_valid_i |-> release_match && (state_q == ST_RELEASE || (state_q == ST_SWITCH && switch_match)))
  `LK_ASSERT(MergedWellFormed, state_q == ST_WRITE && changed_q |-> record_well_formed(
                               merged_q.count, merged_q.pos))
  `LK_ASSERT(NewSlotTaken, state_q == ST_ORDER && take_o != '0 |-> pools_enable_i)
endmodule
