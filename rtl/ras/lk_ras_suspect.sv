// Persistent-error detection
module lk_ras_suspect
  import lk_pkg::*;
  import lk_defect_pkg::erasure_rec_t;
  import lk_ras_suspect_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          enable_i,
    input  logic         [      RATE_W-1:0]               rate_i,
    input  logic         [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    input  logic         [     NUM_PCS-1:0]               ecc_event_valid_i,
    input  ecc_event_t   [     NUM_PCS-1:0]               ecc_event_i,
    input  logic         [     NUM_PCS-1:0]               patrol_valid_i,
    input  sched_req_t   [     NUM_PCS-1:0]               patrol_req_i,
    output logic         [     NUM_PCS-1:0]               patrol_ready_o,
    output logic         [     NUM_PCS-1:0]               scrub_valid_o,
    output sched_req_t   [     NUM_PCS-1:0]               scrub_req_o,
    input  logic         [     NUM_PCS-1:0]               scrub_ready_i,
    input  logic         [     NUM_PCS-1:0]               maint_rsp_valid_i,
    input  maint_rsp_t   [     NUM_PCS-1:0]               maint_rsp_i,
    output logic                                          persist_valid_o,
    output logic         [        PC_W-1:0]               persist_pc_o,
    output region_t                                       persist_region_o,
    output erasure_rec_t                                  persist_record_o,
    input  logic                                          persist_ready_i,
    output logic         [     NUM_PCS-1:0]               scrub_issued_o,
    output logic         [     NUM_PCS-1:0]               persist_found_o
);
  `include "lk_assert.svh"

  localparam int unsigned PC_IDX_W = (NUM_PCS > 1) ? $clog2(NUM_PCS) : 1;

  logic         [ NUM_PCS-1:0]            suspect_valid;
  sched_req_t   [ NUM_PCS-1:0]            suspect_req;
  logic         [ NUM_PCS-1:0]            suspect_ready;
  logic         [ NUM_PCS-1:0]            grant_suspect;
  logic         [ NUM_PCS-1:0]            lock_q;
  logic         [ NUM_PCS-1:0]            lock_suspect_q;
  logic         [ NUM_PCS-1:0]            suspect_turn_q;
  logic         [ NUM_PCS-1:0]            scrub_fire;
  logic         [ NUM_PCS-1:0]            scrub_returned;
  logic         [ NUM_PCS-1:0]            outstanding_q;
  req_kind_e    [ NUM_PCS-1:0]            outstanding_kind_q;
  logic         [ NUM_PCS-1:0][TAG_W-1:0] outstanding_tag_q;

  logic         [ NUM_PCS-1:0]            record_valid;
  region_t      [ NUM_PCS-1:0]            record_region;
  erasure_rec_t [ NUM_PCS-1:0]            record;
  logic         [ NUM_PCS-1:0]            record_ready;
  logic                                   record_lock_q;
  logic         [PC_IDX_W-1:0]            record_pc_q;
  logic         [PC_IDX_W-1:0]            record_last_q;
  logic         [PC_IDX_W-1:0]            record_pc;
  logic                                   record_any;

  for (genvar c = 0; c < NUM_PCS; c++) begin : g_pc
    lk_ras_suspect_pc u_pc (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (enable_i),
        .rate_i          (rate_i),
        .profile_mask_i  (profile_mask_i),
        .event_valid_i   (ecc_event_valid_i[c]),
        .event_i         (ecc_event_i[c]),
        .req_valid_o     (suspect_valid[c]),
        .req_o           (suspect_req[c]),
        .req_ready_i     (suspect_ready[c]),
        .rsp_valid_i     (maint_rsp_valid_i[c]),
        .rsp_i           (maint_rsp_i[c]),
        .persist_valid_o (record_valid[c]),
        .persist_region_o(record_region[c]),
        .persist_record_o(record[c]),
        .persist_ready_i (record_ready[c]),
        .scrub_issued_o  (scrub_issued_o[c]),
        .persist_found_o (persist_found_o[c])
    );

    // Alternate patrol and targeted requests, and keep a presented request until it is taken. The scrub
    // side keeps one request outstanding until its response, so slot 7 names exactly one request.
    assign grant_suspect[c] = lock_q[c] ? lock_suspect_q[c] :
        (suspect_valid[c] && (!patrol_valid_i[c] || suspect_turn_q[c]));
    assign scrub_valid_o[c] = !outstanding_q[c] &&
        (grant_suspect[c] ? suspect_valid[c] : patrol_valid_i[c]);
    assign scrub_req_o[c] = grant_suspect[c] ? suspect_req[c] : patrol_req_i[c];
    assign scrub_fire[c] = scrub_valid_o[c] && scrub_ready_i[c];
    assign suspect_ready[c] = grant_suspect[c] && scrub_fire[c];
    assign patrol_ready_o[c] = !grant_suspect[c] && scrub_fire[c];
    assign scrub_returned[c] = outstanding_q[c] && maint_rsp_valid_i[c] &&
        (maint_rsp_i[c].kind == outstanding_kind_q[c]) && (maint_rsp_i[c].tag == outstanding_tag_q[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lock_q[c] <= 1'b0;
        lock_suspect_q[c] <= 1'b0;
        suspect_turn_q[c] <= 1'b0;
      end else if (scrub_valid_o[c] && !scrub_ready_i[c]) begin
        lock_q[c] <= 1'b1;
        lock_suspect_q[c] <= grant_suspect[c];
      end else if (scrub_valid_o[c]) begin
        lock_q[c] <= 1'b0;
        suspect_turn_q[c] <= !grant_suspect[c];
      end
    end

    // Track the request in flight by its kind and tag
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        outstanding_q[c] <= 1'b0;
        outstanding_kind_q[c] <= REQ_SCRUB;
        outstanding_tag_q[c] <= '0;
      end else if (scrub_fire[c]) begin
        outstanding_q[c] <= 1'b1;
        outstanding_kind_q[c] <= scrub_req_o[c].kind;
        outstanding_tag_q[c] <= scrub_req_o[c].tag;
      end else if (scrub_returned[c]) begin
        outstanding_q[c] <= 1'b0;
      end
    end

    `LK_ASSERT(
        ScrubHeld,
        scrub_valid_o[c] && !scrub_ready_i[c] |=> scrub_valid_o[c] && $stable(scrub_req_o[c]))
    `LK_ASSERT(PatrolHeld, patrol_valid_i[c] && !patrol_ready_o[c] |=> patrol_valid_i[c])
    `LK_ASSERT(OneScrubSideRequest, scrub_valid_o[c] |-> !outstanding_q[c])
    `LK_ASSERT(ScrubSideKinds,
               scrub_valid_o[c] |-> scrub_req_o[c].kind inside {REQ_SCRUB, REQ_MAINT_RD} &&
                   scrub_req_o[c].tag[TAG_W-1-:lk_ras_pkg::SLOT_W] == lk_ras_pkg::SLOT_W'(SUSPECT_SLOT))
  end

  // Pass records round-robin from the PC after the last one served
  always_comb begin
    logic [PC_IDX_W:0] candidate;
    record_pc  = record_pc_q;
    record_any = 1'b0;
    candidate  = '0;
    if (!record_lock_q) begin
      for (int unsigned k = NUM_PCS; k >= 1; k--) begin
        candidate = (PC_IDX_W + 1)'(record_last_q) + (PC_IDX_W + 1)'(k);
        if (32'(candidate) >= NUM_PCS) candidate = candidate - (PC_IDX_W + 1)'(NUM_PCS);
        if (record_valid[candidate[PC_IDX_W-1:0]]) begin
          record_pc  = candidate[PC_IDX_W-1:0];
          record_any = 1'b1;
        end
      end
    end else begin
      record_any = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_lock_q <= 1'b0;
      record_pc_q   <= '0;
      record_last_q <= PC_IDX_W'(NUM_PCS - 1);
    end else if (persist_valid_o && !persist_ready_i) begin
      record_lock_q <= 1'b1;
      record_pc_q   <= record_pc;
    end else if (persist_valid_o) begin
      record_lock_q <= 1'b0;
      record_last_q <= record_pc;
    end
  end

  always_comb begin
    record_ready = '0;
    record_ready[record_pc] = record_any && persist_ready_i;
  end

  assign persist_valid_o = record_any && record_valid[record_pc];
  assign persist_pc_o = PC_W'(record_pc);
  assign persist_region_o = record_region[record_pc];
  assign persist_record_o = record[record_pc];

  `LK_ASSERT(RecordLockValid, record_lock_q |-> record_valid[record_pc_q])
  `LK_ASSERT(PersistHeld, persist_valid_o && !persist_ready_i |=> persist_valid_o && $stable
                          (persist_pc_o) && $stable(persist_record_o))
endmodule
