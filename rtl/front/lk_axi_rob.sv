// Read reorder buffer and R channel
module lk_axi_rob
  import lk_pkg::*;
  import lk_axi_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       new_valid_i,
    input  logic      [  AR_IDX_W-1:0] new_idx_i,
    input  logic      [  AXI_ID_W-1:0] new_id_i,
    output logic                       slot_avail_o,
    output logic      [     ROB_W-1:0] slot_idx_o,
    input  logic                       alloc_i,
    input  logic      [  AR_IDX_W-1:0] alloc_burst_i,
    input  logic      [  AXI_ID_W-1:0] alloc_id_i,
    input  logic      [ AXI_LEN_W-1:0] alloc_extra_beats_i,
    input  logic                       alloc_first_i,
    input  logic                       alloc_last_i,
    input  logic                       alloc_decerr_i,
    input  logic                       rsp_valid_i,
    input  rd_rsp_t                    rsp_i,
    output logic                       rvalid_o,
    input  logic                       rready_i,
    output logic      [  AXI_ID_W-1:0] rid_o,
    output logic      [AXI_DATA_W-1:0] rdata_o,
    output axi_resp_e                  rresp_o,
    output logic                       rlast_o,
    output logic                       retire_valid_o,
    output logic      [  AR_IDX_W-1:0] retire_idx_o
);
  `include "lk_assert.svh"

  typedef logic [ROB_DEPTH-1:0] slot_vec_t;
  typedef logic [ROB_W-1:0] slot_t;

  logic                                          unused_slots_empty;
  logic      [AR_TABLE_DEPTH-1:0][ AXI_ID_W-1:0] unused_ids;
  logic      [        PORT_W-1:0]                unused_rsp_port;

  // Slot records
  logic      [     ROB_DEPTH-1:0][ AR_IDX_W-1:0] owner_q;
  logic      [     ROB_DEPTH-1:0][AXI_LEN_W-1:0] extra_q;
  logic      [     ROB_DEPTH-1:0][ AXI_ID_W-1:0] id_q;
  axi_resp_e [     ROB_DEPTH-1:0]                resp_q;
  slot_t     [     ROB_DEPTH-1:0]                next_q;
  slot_vec_t                                     last_q;
  slot_vec_t                                     valid_q;
  slot_vec_t                                     link_q;
  slot_vec_t                                     head_ok_q;
  slot_vec_t                                     slot_used;

  // First slot of each burst
  slot_t     [AR_TABLE_DEPTH-1:0]                first_slot_q;
  logic      [AR_TABLE_DEPTH-1:0]                first_alloc_q;

  // Newest slot of the burst being split
  slot_t                                         tail_q;
  logic                                          tail_held_q;

  // Ordering
  logic      [AR_TABLE_DEPTH-1:0]                burst_head;
  logic      [AR_TABLE_DEPTH-1:0]                succ_valid;
  logic      [AR_TABLE_DEPTH-1:0][ AR_IDX_W-1:0] succ;
  logic                                          link_head;
  logic      [      AR_IDX_W-1:0]                link_idx;
  logic                                          retire_head;
  logic      [      AR_IDX_W-1:0]                retire_succ;
  logic                                          alloc_is_head;

  // R channel state
  logic                                          r_valid_q;
  slot_t                                         r_slot_q;
  logic      [      AR_IDX_W-1:0]                r_burst_q;
  logic      [      AXI_ID_W-1:0]                r_id_q;
  axi_resp_e                                     r_resp_q;
  logic                                          r_last_q;
  logic      [     AXI_LEN_W-1:0]                r_left_q;
  logic                                          r_slot_last_q;
  logic                                          r_bypass_q;
  logic                                          r_busy_q;
  logic                                          pend_known_q;
  slot_t                                         pend_slot_q;
  logic      [    AXI_DATA_W-1:0]                bypass_data_q;

  logic                                          consume;
  logic                                          slot_done;
  logic                                          burst_done;
  logic                                          handover;
  axi_resp_e                                     arrival_resp;
  slot_vec_t                                     candidates;
  slot_vec_t                                     pick;
  slot_t                                         pick_slot;
  logic                                          pick_advance;
  logic      [      AR_IDX_W-1:0]                fwd_burst;
  slot_t                                         fwd_slot;
  logic                                          fwd_ready;

  // Next-state decision
  logic                                          show;
  slot_t                                         show_slot;
  logic                                          show_bypass;
  logic                                          show_start;
  logic                                          same_slot;
  logic                                          wait_slot;
  logic                                          wait_known;
  logic                                          known_next;
  slot_t                                         known_slot;
  slot_t                                         wait_for;
  logic                                          ram_read;
  slot_t                                         ram_slot;
  logic                                          ram_slot_ok;
  logic                                          fwd_linked;
  logic      [    AXI_DATA_W-1:0]                ram_rdata;

  assign unused_rsp_port = rsp_i.port;

  // Slot pool
  lk_axi_alloc #(
      .DEPTH(ROB_DEPTH)
  ) u_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(alloc_i),
      .free_i (slot_done ? (slot_vec_t'(1) << r_slot_q) : '0),
      .avail_o(slot_avail_o),
      .idx_o  (slot_idx_o),
      .used_o (slot_used),
      .empty_o(unused_slots_empty)
  );

  lk_axi_order #(
      .DEPTH(AR_TABLE_DEPTH)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .new_valid_i   (new_valid_i),
      .new_idx_i     (new_idx_i),
      .new_id_i      (new_id_i),
      .retire_valid_i(burst_done),
      .retire_idx_i  (r_burst_q),
      .head_o        (burst_head),
      .id_o          (unused_ids),
      .succ_valid_o  (succ_valid),
      .succ_o        (succ),
      .link_head_o   (link_head),
      .link_idx_o    (link_idx),
      .retire_head_o (retire_head),
      .retire_succ_o (retire_succ)
  );

  assign consume = r_valid_q && rready_i;
  assign slot_done = consume && (r_left_q == '0);
  assign burst_done = slot_done && r_slot_last_q;
  assign arrival_resp = (rsp_i.resp == RESP_SLVERR) ? RESP_SLVERR : RESP_OKAY;

  // A burst may start once it is the oldest of its ID, including in this cycle
  assign alloc_is_head = burst_head[alloc_burst_i] || (link_head && (link_idx == alloc_burst_i))
      || (retire_head && (retire_succ == alloc_burst_i));

  // A slot whose predecessor is already gone goes straight to the R channel
  assign handover = alloc_i && !alloc_first_i
      && (!tail_held_q || (slot_done && (r_slot_q == tail_q)));

  // Start candidates, and the same-ID successor of a burst that ends now
  assign candidates = head_ok_q & valid_q;

  lk_rr_arb #(
      .N(ROB_DEPTH)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (candidates),
      .advance_i(pick_advance),
      .gnt_o    (pick)
  );

  always_comb begin
    pick_slot = '0;
    for (int unsigned slot = 0; slot < ROB_DEPTH; slot++) begin
      if (pick[slot]) pick_slot = pick_slot | slot_t'(slot);
    end
  end

  assign fwd_burst = succ[r_burst_q];
  assign fwd_slot = first_slot_q[fwd_burst];
  assign fwd_linked = burst_done && succ_valid[r_burst_q] && first_alloc_q[fwd_burst];
  assign fwd_ready = fwd_linked
      && (valid_q[fwd_slot] || (rsp_valid_i && (rsp_i.tag == TAG_W'(fwd_slot))));

  // Choose what R shows next cycle
  always_comb begin
    show         = 1'b0;
    show_slot    = r_slot_q;
    show_bypass  = 1'b0;
    show_start   = 1'b0;
    same_slot    = 1'b0;
    wait_slot    = 1'b0;
    wait_known   = 1'b0;
    wait_for     = pend_slot_q;
    known_next   = 1'b0;
    known_slot   = pend_slot_q;
    pick_advance = 1'b0;

    if (r_valid_q && !rready_i) begin
      same_slot = 1'b1;
    end else if (consume && (r_left_q != '0)) begin
      same_slot = 1'b1;
    end else if ((consume && !r_slot_last_q) || (!r_valid_q && r_busy_q)) begin
      // Continue the burst with its next slot; a slot handed over now has no data yet
      wait_slot  = 1'b1;
      known_next = r_valid_q ? link_q[r_slot_q] : pend_known_q;
      known_slot = r_valid_q ? next_q[r_slot_q] : pend_slot_q;
      wait_known = known_next || handover;
      wait_for   = known_next ? known_slot : slot_idx_o;
      show_slot  = known_slot;
      if (known_next && valid_q[known_slot]) begin
        show = 1'b1;
      end else if (known_next && rsp_valid_i && (rsp_i.tag == TAG_W'(known_slot))) begin
        show        = 1'b1;
        show_bypass = 1'b1;
      end
    end else begin
      // Start a new burst
      if (|candidates) begin
        show         = 1'b1;
        show_start   = 1'b1;
        show_slot    = pick_slot;
        pick_advance = 1'b1;
      end else if (fwd_ready) begin
        show        = 1'b1;
        show_start  = 1'b1;
        show_slot   = fwd_slot;
        show_bypass = !valid_q[fwd_slot];
      end else if (rsp_valid_i && head_ok_q[rsp_i.tag[ROB_W-1:0]]) begin
        show        = 1'b1;
        show_start  = 1'b1;
        show_slot   = rsp_i.tag[ROB_W-1:0];
        show_bypass = 1'b1;
      end
    end
  end

  // Read the slot unless its data bypasses or is forced to zero. The read is decided from stored
  // state alone, because an arriving beat always bypasses the RAM.
  always_comb begin
    if (wait_slot) begin
      ram_slot    = known_slot;
      ram_slot_ok = known_next && valid_q[known_slot];
    end else if (|candidates) begin
      ram_slot    = pick_slot;
      ram_slot_ok = 1'b1;
    end else begin
      ram_slot    = fwd_slot;
      ram_slot_ok = fwd_linked && valid_q[fwd_slot];
    end
  end

  assign ram_read = !same_slot && ram_slot_ok && (resp_q[ram_slot] != RESP_DECERR);

  lk_ram_1r1w #(
      .DEPTH(ROB_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rsp_valid_i),
      .waddr_i(rsp_i.tag[ROB_W-1:0]),
      .wdata_i(rsp_i.data),
      .re_i   (ram_read),
      .raddr_i(ram_slot),
      .rdata_o(ram_rdata)
  );

  // R channel registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q     <= 1'b0;
      r_slot_q      <= '0;
      r_burst_q     <= '0;
      r_id_q        <= '0;
      r_resp_q      <= RESP_OKAY;
      r_last_q      <= 1'b0;
      r_left_q      <= '0;
      r_slot_last_q <= 1'b0;
      r_bypass_q    <= 1'b0;
      r_busy_q      <= 1'b0;
      pend_known_q  <= 1'b0;
      pend_slot_q   <= '0;
    end else begin
      if (same_slot) begin
        if (consume) begin
          r_left_q <= r_left_q - 1'b1;
          r_last_q <= r_slot_last_q && (r_left_q == AXI_LEN_W'(1));
        end
      end else if (show) begin
        r_valid_q     <= 1'b1;
        r_slot_q      <= show_slot;
        r_left_q      <= extra_q[show_slot];
        r_slot_last_q <= last_q[show_slot];
        r_last_q      <= last_q[show_slot] && (extra_q[show_slot] == '0);
        r_resp_q      <= show_bypass ? arrival_resp : resp_q[show_slot];
        r_bypass_q    <= show_bypass;
        r_busy_q      <= 1'b1;
        pend_known_q  <= 1'b0;
        if (show_start) begin
          r_burst_q <= owner_q[show_slot];
          r_id_q    <= id_q[show_slot];
        end
      end else if (wait_slot) begin
        r_valid_q    <= 1'b0;
        pend_known_q <= wait_known;
        pend_slot_q  <= wait_for;
      end else begin
        r_valid_q <= 1'b0;
        r_busy_q  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (show && show_bypass) bypass_data_q <= rsp_i.data;
  end

  assign rvalid_o = r_valid_q;
  assign rid_o    = r_id_q;
  assign rresp_o  = r_resp_q;
  assign rlast_o  = r_last_q;
  assign rdata_o  = (r_resp_q == RESP_DECERR) ? '0 : (r_bypass_q ? bypass_data_q : ram_rdata);

  assign retire_valid_o = burst_done;
  assign retire_idx_o   = r_burst_q;

  // Slot control bits; a start clears the start flag after any set in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      link_q        <= '0;
      head_ok_q     <= '0;
      last_q        <= '0;
      resp_q        <= '{default: RESP_OKAY};
      first_alloc_q <= '0;
      tail_held_q   <= 1'b0;
      tail_q        <= '0;
    end else begin
      if (rsp_valid_i) begin
        valid_q[rsp_i.tag[ROB_W-1:0]] <= 1'b1;
        resp_q[rsp_i.tag[ROB_W-1:0]]  <= arrival_resp;
      end
      if (slot_done) begin
        valid_q[r_slot_q] <= 1'b0;
        link_q[r_slot_q]  <= 1'b0;
        if (r_slot_q == tail_q) tail_held_q <= 1'b0;
      end
      if (new_valid_i) first_alloc_q[new_idx_i] <= 1'b0;
      if (link_head && first_alloc_q[link_idx]) head_ok_q[first_slot_q[link_idx]] <= 1'b1;
      if (retire_head && first_alloc_q[retire_succ]) begin
        head_ok_q[first_slot_q[retire_succ]] <= 1'b1;
      end
      if (alloc_i) begin
        valid_q[slot_idx_o]   <= alloc_decerr_i;
        resp_q[slot_idx_o]    <= alloc_decerr_i ? RESP_DECERR : RESP_OKAY;
        last_q[slot_idx_o]    <= alloc_last_i;
        link_q[slot_idx_o]    <= 1'b0;
        head_ok_q[slot_idx_o] <= alloc_first_i && alloc_is_head;
        tail_q                <= slot_idx_o;
        tail_held_q           <= 1'b1;
        if (alloc_first_i) first_alloc_q[alloc_burst_i] <= 1'b1;
        if (!alloc_first_i && !handover) link_q[tail_q] <= 1'b1;
      end
      if (show && show_start) head_ok_q[show_slot] <= 1'b0;
    end
  end

  // Slot payload
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      owner_q[slot_idx_o] <= alloc_burst_i;
      extra_q[slot_idx_o] <= alloc_extra_beats_i;
      id_q[slot_idx_o]    <= alloc_id_i;
      if (alloc_first_i) first_slot_q[alloc_burst_i] <= slot_idx_o;
      if (!alloc_first_i && !handover) next_q[tail_q] <= slot_idx_o;
    end
  end

  `LK_ASSERT(BeatLandsInReservedSlot,
             rsp_valid_i |-> (slot_used[rsp_i.tag[ROB_W-1:0]] && !valid_q[rsp_i.tag[ROB_W-1:0]]))
  `LK_ASSERT(BeatTagInRange, rsp_valid_i |-> (32'(rsp_i.tag) < ROB_DEPTH))
  `LK_ASSERT(HandoverToWaitingBurst, handover |-> (r_busy_q && (r_burst_q == alloc_burst_i)))
  `LK_ASSERT(RHeldUnderBackpressure, (rvalid_o && !rready_i) |=> (rvalid_o && $stable(rid_o)
                                     && $stable(rlast_o) && $stable(rresp_o) && $stable(rdata_o)))
  `LK_ASSERT(RetireOnlyHead, burst_done |-> burst_head[r_burst_q])
  `LK_ASSERT(ReadSlotShown, ram_read |-> (show && !show_bypass && (ram_slot == show_slot)))
  `LK_ASSERT(StartOnlyWhenIdle, (show && show_start) |-> (!r_busy_q || burst_done))
  `LK_ASSERT_KNOWN(RvalidKnown, rvalid_o)
  `LK_ASSERT_KNOWN(RlastKnown, rvalid_o ? rlast_o : 1'b0)
  `LK_COVER(CoverBypassStart, show && show_start && show_bypass)
  `LK_COVER(CoverForwardStart, show && show_start && !(|candidates) && fwd_ready)
  `LK_COVER(CoverBypassNext, show && !show_start && show_bypass)
  `LK_COVER(CoverHandover, handover)
  `LK_COVER(CoverWaitForSlot, wait_slot && !show)
  `LK_COVER(CoverDecerrSlot, alloc_i && alloc_decerr_i)
endmodule
