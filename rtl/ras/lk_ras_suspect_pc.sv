// Suspect table and targeted scrub of one PC
module lk_ras_suspect_pc
  import lk_pkg::*;
  import lk_ras_pkg::SLOT_W;
  import lk_ras_pkg::SCRUB_SEQ_W;
  import lk_ras_pkg::SCRUB_SUSPECT;
  import lk_defect_pkg::*;
  import lk_ras_suspect_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          enable_i,
    input  logic         [      RATE_W-1:0]               rate_i,
    input  logic         [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    input  logic                                          event_valid_i,
    input  ecc_event_t                                    event_i,
    output logic                                          req_valid_o,
    output sched_req_t                                    req_o,
    input  logic                                          req_ready_i,
    input  logic                                          rsp_valid_i,
    input  maint_rsp_t                                    rsp_i,
    output logic                                          persist_valid_o,
    output region_t                                       persist_region_o,
    output erasure_rec_t                                  persist_record_o,
    input  logic                                          persist_ready_i,
    output logic                                          scrub_issued_o,
    output logic                                          persist_found_o
);
  `include "lk_assert.svh"

  localparam logic [MERGE_W-1:0] SUSPECT_BUF = MERGE_W'(WDS_DEPTH + SUSPECT_SLOT);
  localparam int unsigned HISTORY_IDX_W = $clog2(HISTORY_DEPTH);

  typedef logic [SUSPECT_DEPTH-1:0] entry_set_t;

  // Registered event
  logic event_valid_q;
  ecc_event_t event_q;

  // Table
  entry_set_t valid_q;
  logic [KNOWN_DEPTH-1:0] known_valid_q;
  suspect_key_t [KNOWN_DEPTH-1:0] known_key_q;
  logic [KNOWN_IDX_W-1:0] known_next_q;
  suspect_key_t [SUSPECT_DEPTH-1:0] key_q;
  logic [SUSPECT_DEPTH-1:0][SUSPECT_DEPTH-1:0] older_q;

  // Region history
  region_t [HISTORY_DEPTH-1:0] history_region_q;
  logic [HISTORY_DEPTH-1:0][RATE_W-1:0] history_left_q;

  // Service
  suspect_state_e state_q;
  logic [SUSPECT_IDX_W-1:0] service_q;
  suspect_key_t service_key;
  sched_req_t req_q;
  logic [SCRUB_SEQ_W-1:0] seq_q;
  logic [NUM_ROWS-1:0] scrub_syndrome_q;
  profile_id_t profile_q;
  logic profile_seen_q;
  logic [EVENT_WAIT_W-1:0] event_wait_q;
  erasure_rec_t record_q;

  // Registered pick
  logic pick_valid_q;
  logic [SUSPECT_IDX_W-1:0] pick_q;
  logic insert_q;
  logic [SUSPECT_IDX_W-1:0] victim_q;

  logic insert;
  logic hit;
  entry_set_t key_match;
  logic [KNOWN_DEPTH-1:0] known_match;
  entry_set_t in_service;
  entry_set_t waiting;
  entry_set_t eligible;
  entry_set_t blocked;
  region_t [SUSPECT_DEPTH-1:0] entry_region;
  logic [SUSPECT_IDX_W-1:0] victim;
  logic [SUSPECT_IDX_W-1:0] pick;
  logic pick_any;
  logic start;
  logic history_free_any;
  logic [HISTORY_IDX_W-1:0] history_free;
  logic req_accept;
  logic scrub_match;
  logic verify_match;
  logic profile_event;
  logic event_lost;
  logic drop;
  dec_status_t word_status;
  logic extract_start;
  logic extract_busy;
  logic extract_done;
  logic [ERASURE_COUNT_W-1:0] extract_count;
  position_t [REC_POS-1:0] extract_positions;

  // Pick the member of a set that no other member is older than
  function automatic logic [SUSPECT_IDX_W-1:0] oldest_of(
      input entry_set_t set, input logic [SUSPECT_DEPTH-1:0][SUSPECT_DEPTH-1:0] older);
    logic [SUSPECT_IDX_W-1:0] index;
    logic has_older;
    index = '0;
    for (int unsigned i = 0; i < SUSPECT_DEPTH; i++) begin
      has_older = 1'b0;
      for (int unsigned j = 0; j < SUSPECT_DEPTH; j++) begin
        if (set[j] && older[j][i]) has_older = 1'b1;
      end
      if (set[i] && !has_older) index = SUSPECT_IDX_W'(i);
    end
    return index;
  endfunction

  function automatic logic [SUSPECT_IDX_W-1:0] lowest_of(input entry_set_t set);
    logic [SUSPECT_IDX_W-1:0] index;
    index = '0;
    for (int i = SUSPECT_DEPTH - 1; i >= 0; i--) begin
      if (set[i]) index = SUSPECT_IDX_W'(i);
    end
    return index;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_q <= 1'b0;
      event_q <= '0;
    end else begin
      event_valid_q <= event_valid_i;
      if (event_valid_i) event_q <= event_i;
    end
  end

  assign service_key = key_q[service_q];
  assign word_status = rsp_i.status[service_key.word];

  // Match a new corrected error against the table
  always_comb begin
    for (int unsigned i = 0; i < SUSPECT_DEPTH; i++) begin
      key_match[i] = valid_q[i] && (key_q[i].addr == event_q.addr) && (key_q[i].word == event_q.word);
    end
    for (int unsigned i = 0; i < KNOWN_DEPTH; i++) begin
      known_match[i] = known_valid_q[i] && (known_key_q[i].addr == event_q.addr) &&
          (known_key_q[i].word == event_q.word);
    end
    hit = (key_match != '0) || (known_match != '0);
    insert = event_valid_q && enable_i && (event_q.kind == EVT_CE) &&
        (event_q.req inside {REQ_HOST_RD, REQ_SCRUB}) && !hit;
  end

  // Find the regions still inside their rate interval
  always_comb begin
    history_free_any = 1'b0;
    history_free = '0;
    for (int i = HISTORY_DEPTH - 1; i >= 0; i--) begin
      if (history_left_q[i] == '0) begin
        history_free_any = 1'b1;
        history_free = HISTORY_IDX_W'(i);
      end
    end
    for (int unsigned i = 0; i < SUSPECT_DEPTH; i++) begin
      entry_region[i] = key_q[i].addr.row[ROW_W-1:REGION_ROW_LSB];
      blocked[i] = 1'b0;
      for (int unsigned h = 0; h < HISTORY_DEPTH; h++) begin
        if (history_left_q[h] != '0 && history_region_q[h] == entry_region[i]) blocked[i] = 1'b1;
      end
    end
  end

  // Pick the oldest waiting suspect whose region is free to scrub, and start it in the next cycle if it
  // is still eligible and was not replaced in the meantime. The pick ends in a flop, so the replacement
  // search below sees only flops.
  always_comb begin
    eligible = valid_q & ~blocked;
    if (rate_i != '0 && !history_free_any) eligible = '0;
    pick_any = (eligible != '0);
    pick = oldest_of(eligible, older_q);
    start = (state_q == SUSPECT_IDLE) && enable_i && pick_valid_q && eligible[pick_q] &&
        !(insert_q && (victim_q == pick_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_q <= '0;
      insert_q <= 1'b0;
      victim_q <= '0;
    end else begin
      pick_valid_q <= pick_any && (state_q == SUSPECT_IDLE) && !start;
      pick_q <= pick;
      insert_q <= insert;
      victim_q <= victim;
    end
  end

  // Choose the entry a new suspect takes, sparing the one in service and the one about to start
  always_comb begin
    in_service = '0;
    if (state_q != SUSPECT_IDLE) in_service[service_q] = 1'b1;
    else if (pick_valid_q) in_service[pick_q] = 1'b1;
    waiting = valid_q & ~in_service;
    if (valid_q != '1) victim = lowest_of(~valid_q);
    else victim = oldest_of(waiting, older_q);
  end

  // Match the responses of the request in flight
  assign req_accept = req_valid_o && req_ready_i;
  assign scrub_match = (state_q == SUSPECT_SCRUB_WAIT) && rsp_valid_i && (rsp_i.kind == REQ_SCRUB) &&
      (rsp_i.tag == req_q.tag);
  assign verify_match = (state_q == SUSPECT_VERIFY_WAIT) && rsp_valid_i &&
      (rsp_i.kind == REQ_MAINT_RD) && (rsp_i.tag == req_q.tag);
  assign profile_event = event_valid_q && (event_q.req == REQ_MAINT_RD) &&
      (event_q.addr == service_key.addr);
  assign extract_start = (state_q == SUSPECT_PROFILE) && (profile_seen_q || profile_event) &&
      !extract_busy;

  // Give up on a verify read whose event has not come, because its profile is unknown without it
  assign event_lost = (state_q == SUSPECT_PROFILE) && !profile_seen_q && !profile_event &&
      (event_wait_q == EVENT_WAIT_W'(EVENT_WAIT));

  always_comb begin
    drop = 1'b0;
    if (scrub_match) drop = word_status.ue || !word_status.ce;
    if (verify_match) begin
      drop = word_status.ue || !word_status.ce || (word_status.syndrome != scrub_syndrome_q);
    end
    if (state_q == SUSPECT_EXTRACT && extract_done) drop = (extract_count == '0);
    if (event_lost) drop = 1'b1;
  end

  lk_ras_suspect_extract u_extract (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (extract_start),
      .syndrome_i (scrub_syndrome_q),
      .mask_i     (profile_mask_i[profile_event?event_q.profile : profile_q]),
      .busy_o     (extract_busy),
      .done_o     (extract_done),
      .count_o    (extract_count),
      .positions_o(extract_positions)
  );

  // Update the table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      key_q   <= '0;
      older_q <= '0;
    end else begin
      if (insert) begin
        valid_q[victim] <= 1'b1;
        key_q[victim]   <= '{addr: event_q.addr, word: event_q.word};
        for (int unsigned j = 0; j < SUSPECT_DEPTH; j++) begin
          older_q[victim][j] <= 1'b0;
          if (j != 32'(victim)) older_q[j][victim] <= 1'b1;
        end
      end

      // Retire the suspect in service
      if (drop) valid_q[service_q] <= 1'b0;
      if (persist_valid_o && persist_ready_i) valid_q[service_q] <= 1'b0;
    end
  end

  // Remember recent persistent words, overwriting the oldest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_valid_q <= '0;
      known_key_q   <= '0;
      known_next_q  <= '0;
    end else if (persist_valid_o && persist_ready_i) begin
      known_valid_q[known_next_q] <= 1'b1;
      known_key_q[known_next_q] <= service_key;
      known_next_q <= known_next_q + 1'b1;
    end
  end

  // Age the region history
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_region_q <= '0;
      history_left_q   <= '0;
    end else begin
      for (int unsigned h = 0; h < HISTORY_DEPTH; h++) begin
        if (history_left_q[h] != '0) history_left_q[h] <= history_left_q[h] - 1'b1;
      end
      if (req_accept && state_q == SUSPECT_SCRUB && rate_i != '0) begin
        history_region_q[history_free] <= req_q.addr.row[ROW_W-1:REGION_ROW_LSB];
        history_left_q[history_free]   <= rate_i;
      end
    end
  end

  // Step the service
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SUSPECT_IDLE;
      service_q <= '0;
      req_q <= '0;
      seq_q <= '0;
      scrub_syndrome_q <= '0;
      profile_q <= '0;
      profile_seen_q <= 1'b0;
      event_wait_q <= '0;
      record_q <= '0;
    end else begin
      unique case (state_q)
        SUSPECT_IDLE: begin
          if (start) begin
            state_q <= SUSPECT_SCRUB;
            service_q <= pick_q;
            seq_q <= seq_q + 1'b1;
            req_q <= '{
                kind: REQ_SCRUB,
                addr: key_q[pick_q].addr,
                port: '0,
                tag: {SLOT_W'(SUSPECT_SLOT), SCRUB_SUSPECT, seq_q},
                buf_idx: SUSPECT_BUF,
                profile: '0,
                new_profile: '0,
                ccol: '0
            };
          end
        end

        SUSPECT_SCRUB: if (req_ready_i) state_q <= SUSPECT_SCRUB_WAIT;

        SUSPECT_SCRUB_WAIT: begin
          if (scrub_match && drop) begin
            state_q <= SUSPECT_IDLE;
          end else if (scrub_match) begin
            state_q <= SUSPECT_VERIFY;
            scrub_syndrome_q <= word_status.syndrome;
            seq_q <= seq_q + 1'b1;
            req_q.kind <= REQ_MAINT_RD;
            req_q.tag <= {SLOT_W'(SUSPECT_SLOT), SCRUB_SUSPECT, seq_q};
          end
        end

        SUSPECT_VERIFY: begin
          profile_seen_q <= 1'b0;
          if (req_ready_i) state_q <= SUSPECT_VERIFY_WAIT;
        end

        SUSPECT_VERIFY_WAIT: begin
          event_wait_q <= '0;
          if (verify_match) state_q <= drop ? SUSPECT_IDLE : SUSPECT_PROFILE;
        end

        SUSPECT_PROFILE: begin
          event_wait_q <= event_wait_q + 1'b1;
          if (event_lost) state_q <= SUSPECT_IDLE;
          else if (extract_start) state_q <= SUSPECT_EXTRACT;
        end

        SUSPECT_EXTRACT: begin
          // Drop a word whose only failures sit in inline rows, because it has no position to record
          if (extract_done && drop) begin
            state_q <= SUSPECT_IDLE;
          end else if (extract_done) begin
            state_q <= SUSPECT_REPORT;
            record_q <= '{
                pos: extract_positions,
                count: extract_count,
                word: word_offset(service_key)
            };
          end
        end

        SUSPECT_REPORT: if (persist_ready_i) state_q <= SUSPECT_IDLE;

        default: state_q <= SUSPECT_IDLE;
      endcase

      // Take the profile from the event of the verify read
      if ((state_q == SUSPECT_VERIFY_WAIT || state_q == SUSPECT_PROFILE) && profile_event) begin
        profile_q <= event_q.profile;
        profile_seen_q <= 1'b1;
      end
    end
  end

  assign req_valid_o = (state_q == SUSPECT_SCRUB) || (state_q == SUSPECT_VERIFY);
  assign req_o = req_q;
  assign persist_valid_o = (state_q == SUSPECT_REPORT);
  assign persist_region_o = service_key.addr.row[ROW_W-1:REGION_ROW_LSB];
  assign persist_record_o = record_q;
  assign scrub_issued_o = req_accept && (state_q == SUSPECT_SCRUB);
  assign persist_found_o = persist_valid_o && persist_ready_i;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the status of the suspect word and the event's key and profile are used
  logic unused_inputs;
  assign unused_inputs = ^{rsp_i.addr, rsp_i.data, rsp_i.sideband, word_status.data_fixed,
                           word_status.check_fixed, event_q.syndrome};
  /* verilator lint_on UNUSEDSIGNAL */

  `LK_ASSERT(RequestHeld, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `LK_ASSERT(RecordHeld, persist_valid_o && !persist_ready_i |=> persist_valid_o && $stable
                         (persist_record_o) && $stable(persist_region_o))
  `LK_ASSERT(ServiceEntryKept, state_q != SUSPECT_IDLE |-> valid_q[service_q])
  `LK_ASSERT(RecordWellFormed, persist_valid_o |-> record_well_formed(record_q.count, record_q.pos))
  `LK_ASSERT(FullTableHasVictim, insert && (valid_q == '1) |-> (waiting != '0))
  `LK_ASSERT(StartedEntryKept, start |-> valid_q[pick_q] && !(insert && victim == pick_q))
  `LK_ASSERT(EventWaitBounded,
             state_q == SUSPECT_PROFILE |-> event_wait_q <= EVENT_WAIT_W'(EVENT_WAIT))
  `LK_ASSERT_KNOWN(RequestValidKnown, req_valid_o)
  `LK_ASSERT_KNOWN(PersistValidKnown, persist_valid_o)
endmodule
