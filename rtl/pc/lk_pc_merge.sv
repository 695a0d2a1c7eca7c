// Merge buffer and maintenance intake
module lk_pc_merge
  import lk_pkg::*;
(
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         [NUM_PROFILES-1:0] inline_any_i,
    input  logic                            maint_req_valid_i,
    input  sched_req_t                      maint_req_i,
    input  maint_wdata_t                    maint_wdata_i,
    output logic                            maint_req_ready_o,
    output logic                            sched_valid_o,
    output sched_req_t                      sched_req_o,
    input  logic                            sched_ready_i,
    input  logic                            dec_wr_valid_i,
    input  req_kind_e                       dec_wr_kind_i,
    input  logic         [     MERGE_W-1:0] dec_wr_idx_i,
    input  logic         [  AXI_DATA_W-1:0] dec_wr_data_i,
    input  logic                            dec_wr_ue_i,
    input  logic                            dec_wr_ce_i,
    input  logic                            dec_wr_final_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the command code of the column slot and the buffer index of its information
    input  col_cmd_t                        col_cmd_i,
    input  col_info_t                       col_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         [  AXI_DATA_W-1:0] rdata_o,
    output logic                            poison_o,
    output logic         [  SIDEBAND_W-1:0] raw_sb_o,
    input  logic                            buf_ready_busy_i,
    output logic                            buf_ready_valid_o,
    output logic         [     MERGE_W-1:0] buf_ready_idx_o
);
  `include "lk_assert.svh"

  localparam int unsigned MAINT_W = $clog2(MAINT_SLOTS);

  typedef logic [MAINT_W-1:0] maint_idx_t;

  logic       [MAINT_SLOTS-1:0]                 idx_free_d;
  logic       [MAINT_SLOTS-1:0]                 idx_free_q;
  maint_idx_t                                   alloc_idx;
  logic       [    MERGE_W-1:0]                 alloc_buf;
  logic                                         alloc_ok;
  logic       [MERGE_DEPTH-1:0]                 poison_d;
  logic       [MERGE_DEPTH-1:0]                 poison_q;
  logic       [MAINT_SLOTS-1:0][SIDEBAND_W-1:0] raw_q;

  logic                                         needs_idx;
  logic                                         has_data;
  logic                                         resources_ok;
  logic                                         accept;
  logic                                         data_write;
  logic                                         write_issue;
  logic                                         maint_write_issue;
  logic                                         scrub_unwritten;
  maint_idx_t                                   issue_idx;
  maint_idx_t                                   dec_idx;

  logic                                         we;
  logic       [    MERGE_W-1:0]                 waddr;
  logic       [ AXI_DATA_W-1:0]                 wdata;
  logic                                         poison_out_q;
  logic       [ SIDEBAND_W-1:0]                 raw_out_q;

  // Allocate the lowest free maintenance index
  always_comb begin
    alloc_idx = '0;
    alloc_ok  = 1'b0;
    for (int s = MAINT_SLOTS - 1; s >= 0; s--) begin
      if (idx_free_q[s]) begin
        alloc_idx = maint_idx_t'(s);
        alloc_ok  = 1'b1;
      end
    end
  end

  assign alloc_buf = MERGE_W'(WDS_DEPTH) + MERGE_W'(alloc_idx);

  // Take a maintenance request when it has an index, and a write only in a cycle in which its line
  // can go straight into the buffer and its buffer-ready pulse has the port
  assign needs_idx = maint_req_i.kind inside {REQ_MAINT_WR, REQ_RAW_WR, REQ_SCRUB, REQ_MIGRATE};
  assign has_data = maint_req_i.kind inside {REQ_MAINT_WR, REQ_RAW_WR};
  assign resources_ok = (!needs_idx || alloc_ok) &&
      (!has_data || (!dec_wr_valid_i && !buf_ready_busy_i));
  assign sched_valid_o = maint_req_valid_i && resources_ok;
  assign maint_req_ready_o = sched_ready_i && resources_ok;
  assign accept = maint_req_valid_i && maint_req_ready_o;
  assign data_write = accept && has_data;

  // Bind the index, and fall back to profile 0 for profiles that need inline slots. A request
  // without a buffer names one past the merge buffer, because the scheduler releases the named
  // buffer when any maintenance entry completes.
  always_comb begin
    sched_req_o = maint_req_i;
    sched_req_o.buf_idx = needs_idx ? alloc_buf : MERGE_W'(MERGE_DEPTH);
    if (inline_any_i[maint_req_i.profile]) sched_req_o.profile = '0;
    if (inline_any_i[maint_req_i.new_profile]) sched_req_o.new_profile = '0;
  end

  // Release an index when its write issues, and when a scrub completes without writing after a
  // clean read or a second uncorrectable one
  assign write_issue = col_cmd_i.cmd inside {COL_WR, COL_WRA};
  assign maint_write_issue = write_issue && (col_info_i.buf_idx >= MERGE_W'(WDS_DEPTH));
  assign issue_idx = maint_idx_t'(col_info_i.buf_idx - MERGE_W'(WDS_DEPTH));
  assign dec_idx = maint_idx_t'(dec_wr_idx_i - MERGE_W'(WDS_DEPTH));
  assign scrub_unwritten = dec_wr_valid_i && (dec_wr_kind_i == REQ_SCRUB) &&
      (dec_wr_ue_i ? dec_wr_final_i : !dec_wr_ce_i);

  always_comb begin
    idx_free_d = idx_free_q;
    if (accept && needs_idx) idx_free_d[alloc_idx] = 1'b0;
    if (maint_write_issue) idx_free_d[issue_idx] = 1'b1;
    if (scrub_unwritten) idx_free_d[dec_idx] = 1'b1;
  end

  always_comb begin
    poison_d = poison_q;
    if (accept && needs_idx) poison_d[alloc_buf] = 1'b0;
    if (dec_wr_valid_i) poison_d[dec_wr_idx_i] = dec_wr_ue_i;
  end

  // Decoded read phases and accepted maintenance lines share the write port, never in one cycle
  assign we = dec_wr_valid_i || data_write;
  assign waddr = dec_wr_valid_i ? dec_wr_idx_i : alloc_buf;
  assign wdata = dec_wr_valid_i ? dec_wr_data_i : maint_wdata_i.data;

  lk_ram_1r1w #(
      .DEPTH(MERGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (write_issue),
      .raddr_i(col_info_i.buf_idx),
      .rdata_o(rdata_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idx_free_q <= '1;
      poison_q   <= '0;
    end else begin
      idx_free_q <= idx_free_d;
      poison_q   <= poison_d;
    end
  end

  // Raw sideband of march writes, and the flags read beside the buffer
  always_ff @(posedge clk_i) begin
    if (data_write) raw_q[alloc_idx] <= maint_wdata_i.sideband;
    if (write_issue) begin
      poison_out_q <= poison_q[col_info_i.buf_idx];
      raw_out_q    <= raw_q[issue_idx];
    end
  end

  assign poison_o          = poison_out_q;
  assign raw_sb_o          = raw_out_q;
  assign buf_ready_valid_o = data_write;
  assign buf_ready_idx_o   = alloc_buf;

  `LK_ASSERT_KNOWN(MaintValidKnown, maint_req_valid_i)
  `LK_ASSERT_KNOWN(DecodeWriteKnown, dec_wr_valid_i)
  `LK_ASSERT(OneWriter, !(dec_wr_valid_i && data_write))
  `LK_ASSERT(MaintIndexOwned, maint_write_issue |-> !idx_free_q[issue_idx])
  `LK_ASSERT(DecodeIndexOwned,
             dec_wr_valid_i && dec_wr_idx_i >= MERGE_W'(WDS_DEPTH) |-> !idx_free_q[dec_idx])
  `LK_ASSERT(DecodeIndexInRange, dec_wr_valid_i |-> dec_wr_idx_i < MERGE_W'(MERGE_DEPTH))
  `LK_ASSERT(WriteIndexInRange, write_issue |-> col_info_i.buf_idx < MERGE_W'(MERGE_DEPTH))
  `LK_ASSERT(
      InlineProfileUnsupported,
      maint_req_valid_i |-> !inline_any_i[maint_req_i.profile] && !inline_any_i[maint_req_i.new_profile])
endmodule
