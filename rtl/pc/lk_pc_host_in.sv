// Host request intake
module lk_pc_host_in
  import lk_pkg::*;
(
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             host_req_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The destination PC and the port's buffer index end at the switch
    input  host_req_t                        host_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             host_wdata_valid_i,
    input  logic                             region_wr_valid_i,
    input  region_t                          region_wr_idx_i,
    input  region_entry_t                    region_wr_i,
    input  migr_state_t                      migr_i,
    input  logic          [NUM_PROFILES-1:0] inline_any_i,
    output logic                             slot_alloc_o,
    input  logic          [       WDS_W-1:0] slot_i,
    input  logic                             slot_ok_i,
    output logic                             wds_wr_valid_o,
    output logic          [       WDS_W-1:0] wds_wr_slot_o,
    output logic                             sched_valid_o,
    output sched_req_t                       sched_req_o,
    input  logic                             sched_ready_i,
    input  logic          [             1:0] host_free_i,
    output logic                             host_credit_o,
    output logic                             sweep_done_o,
    output logic                             empty_o,
    output logic                             pending_o
);
  `include "lk_assert.svh"

  localparam int unsigned FIFO_PTR_W = $clog2(HOST_IN_DEPTH);
  localparam int unsigned LINE_IN_REGION_W = PC_LINE_W - REGION_W;
  localparam int unsigned CREDIT_W = $clog2(HOST_IN_DEPTH + HOST_SLOTS + 1);

  logic                                 in_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The destination PC and the port's buffer index end at the switch
  host_req_t                            in_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [           WDS_W-1:0] in_slot_q;
  logic                                 in_cleared_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The inline slot of a region is read once the check-column cache exists
  region_entry_t                        table_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  profile_id_t                          table_profile;
  profile_id_t                          bound_profile;
  sched_req_t                           in_sched;

  logic          [          REGION_W:0] sweep_q;
  logic                                 sweep_done;
  logic                                 table_we;
  region_t                              table_waddr;
  region_entry_t                        table_wdata;

  sched_req_t    [   HOST_IN_DEPTH-1:0] fifo_q;
  logic          [      FIFO_PTR_W-1:0] fifo_wptr_q;
  logic          [      FIFO_PTR_W-1:0] fifo_rptr_q;
  logic          [        FIFO_PTR_W:0] fifo_count_q;
  logic                                 fifo_push;
  logic                                 fifo_pop;
  logic                                 fifo_empty;

  sched_req_t                           head;
  region_t                              head_region;
  logic          [LINE_IN_REGION_W-1:0] head_line;
  logic                                 migrated;

  logic          [        CREDIT_W-1:0] credit_q;

  // Clear the region table after reset. Entries not yet cleared read as profile 0.
  assign sweep_done  = sweep_q[REGION_W];
  assign table_we    = region_wr_valid_i || !sweep_done;
  assign table_waddr = region_wr_valid_i ? region_wr_idx_i : sweep_q[REGION_W-1:0];
  assign table_wdata = region_wr_valid_i ? region_wr_i : '0;

  lk_ram_1r1w #(
      .DEPTH(NUM_REGIONS),
      .WIDTH($bits(region_entry_t))
  ) u_region (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (table_we),
      .waddr_i(table_waddr),
      .wdata_i(table_wdata),
      .re_i   (host_req_valid_i),
      .raddr_i(host_req_i.addr.row[ROW_W-1:REGION_ROW_LSB]),
      .rdata_o(table_entry)
  );

  assign table_profile = table_entry.profile;

  // Take a store slot for a write as its descriptor arrives
  assign slot_alloc_o  = host_req_valid_i && host_req_i.write;

  // Bind the registered request, with profile 0 for profiles that need inline slots
  assign bound_profile = (in_cleared_q && !inline_any_i[table_profile]) ? table_profile : '0;

  always_comb begin
    in_sched = '0;
    in_sched.kind = !in_req_q.write ? REQ_HOST_RD : in_req_q.full ? REQ_HOST_WR : REQ_HOST_RMW;
    in_sched.addr = in_req_q.addr;
    in_sched.port = in_req_q.port;
    in_sched.tag = in_req_q.tag;
    in_sched.buf_idx = in_req_q.write ? MERGE_W'(in_slot_q) : '0;
    in_sched.profile = bound_profile;
    in_sched.new_profile = bound_profile;
  end

  // Store the write data of the registered descriptor
  assign wds_wr_valid_o = host_wdata_valid_i;
  assign wds_wr_slot_o = in_slot_q;

  // Queue behind older requests or when the scheduler takes another source
  assign fifo_empty = (fifo_count_q == '0);
  assign head = fifo_empty ? in_sched : fifo_q[fifo_rptr_q];
  assign fifo_push = in_valid_q && (!fifo_empty || !sched_ready_i);
  assign fifo_pop = !fifo_empty && sched_ready_i;

  // Lines of a migrating region below the migration point use the new profile
  assign head_region = head.addr.row[ROW_W-1:REGION_ROW_LSB];
  assign head_line = {
    head.addr.row[REGION_ROW_LSB-1:0], head.addr.sid, head.addr.bg, head.addr.ba, head.addr.col
  };
  assign migrated = migr_i.active && (head_region == migr_i.region) && (head_line < migr_i.next_line);

  always_comb begin
    sched_req_o = head;
    if (migrated && !inline_any_i[migr_i.new_profile]) begin
      sched_req_o.profile     = migr_i.new_profile;
      sched_req_o.new_profile = migr_i.new_profile;
    end
  end

  assign sched_valid_o = in_valid_q || !fifo_empty;

  // Return one host credit per cycle for every entry the scheduler frees
  assign host_credit_o = (credit_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q   <= 1'b0;
      sweep_q      <= '0;
      fifo_wptr_q  <= '0;
      fifo_rptr_q  <= '0;
      fifo_count_q <= '0;
      credit_q     <= '0;
    end else begin
      in_valid_q <= host_req_valid_i;
      if (!sweep_done && !region_wr_valid_i) sweep_q <= sweep_q + 1'b1;
      fifo_wptr_q  <= fifo_wptr_q + FIFO_PTR_W'(fifo_push);
      fifo_rptr_q  <= fifo_rptr_q + FIFO_PTR_W'(fifo_pop);
      fifo_count_q <= fifo_count_q + (FIFO_PTR_W + 1)'(fifo_push) - (FIFO_PTR_W + 1)'(fifo_pop);
      credit_q     <= credit_q + CREDIT_W'(host_free_i) - CREDIT_W'(credit_q != '0);
    end
  end

  // Descriptor register and queue entries
  always_ff @(posedge clk_i) begin
    if (host_req_valid_i) begin
      in_req_q <= host_req_i;
      in_slot_q <= slot_i;
      in_cleared_q <= sweep_done || (host_req_i.addr.row[ROW_W-1:REGION_ROW_LSB] < sweep_q[REGION_W-1:0]);
    end
    if (fifo_push) fifo_q[fifo_wptr_q] <= in_sched;
  end

  assign sweep_done_o = sweep_done;
  assign empty_o      = !in_valid_q && fifo_empty;
  assign pending_o    = host_req_valid_i || !empty_o;

  `LK_ASSERT_KNOWN(ReqValidKnown, host_req_valid_i)
  `LK_ASSERT_KNOWN(DataValidKnown, host_wdata_valid_i)
  `LK_ASSERT(WriteHasSlot, slot_alloc_o |-> slot_ok_i)
  `LK_ASSERT(DataFollowsWrite, host_wdata_valid_i == (in_valid_q && in_req_q.write))
  `LK_ASSERT(FifoNotFull, fifo_push |-> fifo_count_q < (FIFO_PTR_W + 1)'(HOST_IN_DEPTH))
  `LK_ASSERT(RegionWriteAfterSweep, region_wr_valid_i |-> sweep_done)
  `LK_ASSERT(CreditBounded, credit_q <= CREDIT_W'(HOST_IN_DEPTH + HOST_SLOTS))
  `LK_ASSERT(InlineProfileUnsupported, in_valid_q && in_cleared_q |-> !inline_any_i[table_profile])
endmodule
