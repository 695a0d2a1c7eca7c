// Write-data store and forwards
module lk_pc_wds
  import lk_pkg::*;
(
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       alloc_i,
    output logic      [     WDS_W-1:0] alloc_slot_o,
    output logic                       alloc_ok_o,
    input  logic                       wr_valid_i,
    input  logic      [     WDS_W-1:0] wr_slot_i,
    input  wdata_t                     wr_data_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the command code of the column slot, and the slot, kind, port and tag of its information
    input  col_cmd_t                   col_cmd_i,
    input  col_info_t                  col_info_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output wdata_t                     rdata_o,
    input  logic                       pool_busy_next_i,
    output logic                       fwd_valid_o,
    output logic      [    PORT_W-1:0] fwd_port_o,
    output logic      [     TAG_W-1:0] fwd_tag_o,
    output logic      [AXI_DATA_W-1:0] fwd_data_o,
    output logic                       wr_credit_o,
    output logic                       empty_o
);
  `include "lk_assert.svh"

  // Every queued forward holds a pool credit, so the pool depth bounds the queue
  localparam int unsigned FWD_DEPTH = POOL_DEPTH;
  localparam int unsigned FWD_PTR_W = $clog2(FWD_DEPTH);
  localparam int unsigned USE_W = $clog2(FWD_DEPTH + 1);

  typedef logic [WDS_W-1:0] slot_t;

  typedef struct packed {
    slot_t             slot;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
  } fwd_t;

  logic  [WDS_DEPTH-1:0]            free_d;
  logic  [WDS_DEPTH-1:0]            free_q;
  logic  [WDS_DEPTH-1:0]            defer_d;
  logic  [WDS_DEPTH-1:0]            defer_q;
  logic  [WDS_DEPTH-1:0][USE_W-1:0] uses_d;
  logic  [WDS_DEPTH-1:0][USE_W-1:0] uses_q;
  slot_t                            alloc_slot;
  logic                             alloc_ok;

  fwd_t  [FWD_DEPTH-1:0]            fwd_q;
  logic  [FWD_PTR_W-1:0]            fwd_wptr_q;
  logic  [FWD_PTR_W-1:0]            fwd_rptr_q;
  logic  [  FWD_PTR_W:0]            fwd_count_q;
  fwd_t                             fwd_head;
  logic                             fwd_push;
  logic                             fwd_pop;
  logic                             fwd_out_q;
  logic  [   PORT_W-1:0]            fwd_port_q;
  logic  [    TAG_W-1:0]            fwd_tag_q;

  logic                             host_write;
  slot_t                            write_slot;
  logic                             release_now;
  logic                             release_late;
  logic                             credit_q;
  logic                             re;
  slot_t                            raddr;

  // Allocate the lowest free slot
  always_comb begin
    alloc_slot = '0;
    alloc_ok   = 1'b0;
    for (int s = WDS_DEPTH - 1; s >= 0; s--) begin
      if (free_q[s]) begin
        alloc_slot = slot_t'(s);
        alloc_ok   = 1'b1;
      end
    end
  end

  assign alloc_slot_o = alloc_slot;
  assign alloc_ok_o = alloc_ok;

  // Read the slot of a host write at issue, otherwise serve the oldest forward
  assign host_write = (col_cmd_i.cmd inside {COL_WR, COL_WRA}) &&
      (col_info_i.kind inside {REQ_HOST_WR, REQ_HOST_RMW});
  assign write_slot = col_info_i.buf_idx[WDS_W-1:0];
  assign fwd_push = (col_cmd_i.cmd == COL_NOP) && (col_info_i.kind == REQ_FORWARD);
  assign fwd_head = fwd_q[fwd_rptr_q];

  // A forward reads the store only when the pool write port is free in the next cycle
  assign fwd_pop = (fwd_count_q != '0) && !host_write && !pool_busy_next_i;
  assign re = host_write || fwd_pop;
  assign raddr = host_write ? write_slot : fwd_head.slot;

  lk_ram_1r1w #(
      .DEPTH(WDS_DEPTH),
      .WIDTH($bits(wdata_t))
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(wr_slot_i),
      .wdata_i(wr_data_i),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata_o)
  );

  // Release a slot once its write has issued and no queued forward still reads it
  assign release_now  = host_write && (uses_q[write_slot] == '0);
  assign release_late = fwd_pop && defer_q[fwd_head.slot] && (uses_q[fwd_head.slot] == USE_W'(1));

  always_comb begin
    free_d  = free_q;
    defer_d = defer_q;
    uses_d  = uses_q;
    if (alloc_i) free_d[alloc_slot] = 1'b0;
    for (int s = 0; s < WDS_DEPTH; s++) begin
      uses_d[s] = uses_q[s] + USE_W'(fwd_push && write_slot == slot_t'(s)) -
          USE_W'(fwd_pop && fwd_head.slot == slot_t'(s));
    end
    if (release_now) free_d[write_slot] = 1'b1;
    if (host_write && !release_now) defer_d[write_slot] = 1'b1;
    if (release_late) begin
      free_d[fwd_head.slot]  = 1'b1;
      defer_d[fwd_head.slot] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q      <= '1;
      defer_q     <= '0;
      uses_q      <= '0;
      fwd_wptr_q  <= '0;
      fwd_rptr_q  <= '0;
      fwd_count_q <= '0;
      fwd_out_q   <= 1'b0;
      credit_q    <= 1'b0;
    end else begin
      free_q      <= free_d;
      defer_q     <= defer_d;
      uses_q      <= uses_d;
      fwd_wptr_q  <= fwd_wptr_q + FWD_PTR_W'(fwd_push);
      fwd_rptr_q  <= fwd_rptr_q + FWD_PTR_W'(fwd_pop);
      fwd_count_q <= fwd_count_q + (FWD_PTR_W + 1)'(fwd_push) - (FWD_PTR_W + 1)'(fwd_pop);
      fwd_out_q   <= fwd_pop;
      credit_q    <= release_now || release_late;
    end
  end

  // Forward queue entries and the header of the forward being read
  always_ff @(posedge clk_i) begin
    if (fwd_push) begin
      fwd_q[fwd_wptr_q] <= '{slot: write_slot, port: col_info_i.port, tag: col_info_i.tag};
    end
    if (fwd_pop) begin
      fwd_port_q <= fwd_head.port;
      fwd_tag_q  <= fwd_head.tag;
    end
  end

  assign fwd_valid_o = fwd_out_q;
  assign fwd_port_o  = fwd_port_q;
  assign fwd_tag_o   = fwd_tag_q;
  assign fwd_data_o  = rdata_o.data;
  assign wr_credit_o = credit_q;
  assign empty_o     = (fwd_count_q == '0);

  `LK_ASSERT_KNOWN(AllocKnown, alloc_i)
  `LK_ASSERT_KNOWN(WriteKnown, wr_valid_i)
  `LK_ASSERT(AllocHasSlot, alloc_i |-> alloc_ok)
  `LK_ASSERT(WriteToOwnedSlot, wr_valid_i |-> !free_q[wr_slot_i])
  `LK_ASSERT(IssueFromOwnedSlot, host_write |-> !free_q[write_slot] && !defer_q[write_slot])
  `LK_ASSERT(ForwardFromOwnedSlot, fwd_push |-> !free_q[write_slot] && !defer_q[write_slot])
  `LK_ASSERT(ForwardQueueNotFull, fwd_push |-> fwd_count_q < (FWD_PTR_W + 1)'(FWD_DEPTH))
  `LK_ASSERT(ForwardSlotBuffer, fwd_push |-> col_info_i.buf_idx < MERGE_W'(WDS_DEPTH))
endmodule
