// Write completion tracking and B channel
module lk_axi_wr_resp
  import lk_pkg::*;
  import lk_axi_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     new_valid_i,
    input  logic      [AW_IDX_W-1:0] new_idx_i,
    input  logic      [AXI_ID_W-1:0] new_id_i,
    input  logic                     line_pushed_i,
    input  logic                     burst_done_i,
    input  logic                     line_decerr_i,
    input  logic      [AW_IDX_W-1:0] burst_idx_i,
    input  logic                     accept_valid_i,
    input  logic      [   TAG_W-1:0] accept_tag_i,
    output logic                     bvalid_o,
    input  logic                     bready_i,
    output logic      [AXI_ID_W-1:0] bid_o,
    output axi_resp_e                bresp_o,
    output logic                     free_valid_o,
    output logic      [AW_IDX_W-1:0] free_idx_o
);
  `include "lk_assert.svh"

  localparam int unsigned PendingW = $clog2(WDB_DEPTH + 1);

  typedef logic [AW_TABLE_DEPTH-1:0] aw_vec_t;

  logic                                         unused_link_head;
  logic      [      AW_IDX_W-1:0]               unused_link_idx;
  logic                                         unused_retire_head;
  logic      [      AW_IDX_W-1:0]               unused_retire_succ;
  logic                                         unused_tag;

  logic      [AW_TABLE_DEPTH-1:0][PendingW-1:0] pending_q;
  aw_vec_t                                      done_q;
  aw_vec_t                                      decerr_q;
  aw_vec_t                                      taken_q;
  aw_vec_t                                      head;
  aw_vec_t                                      succ_valid;
  logic      [AW_TABLE_DEPTH-1:0][AW_IDX_W-1:0] succ;
  logic      [AW_TABLE_DEPTH-1:0][AXI_ID_W-1:0] ids;
  aw_vec_t                                      ready;
  aw_vec_t                                      line_up;
  aw_vec_t                                      line_down;
  aw_vec_t                                      pick;
  logic      [      AW_IDX_W-1:0]               pick_idx;
  logic      [      AW_IDX_W-1:0]               accept_idx;

  logic                                         b_valid_q;
  logic      [      AW_IDX_W-1:0]               b_idx_q;
  logic      [      AXI_ID_W-1:0]               b_id_q;
  axi_resp_e                                    b_resp_q;
  logic                                         b_handshake;
  logic                                         b_free;
  logic      [      AW_IDX_W-1:0]               fwd_idx;
  logic                                         fwd_ready;
  logic                                         show;
  logic      [      AW_IDX_W-1:0]               show_idx;

  assign accept_idx = accept_tag_i[AW_IDX_W-1:0];

  lk_axi_order #(
      .DEPTH(AW_TABLE_DEPTH)
  ) u_order (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .new_valid_i   (new_valid_i),
      .new_idx_i     (new_idx_i),
      .new_id_i      (new_id_i),
      .retire_valid_i(b_handshake),
      .retire_idx_i  (b_idx_q),
      .head_o        (head),
      .id_o          (ids),
      .succ_valid_o  (succ_valid),
      .succ_o        (succ),
      .link_head_o   (unused_link_head),
      .link_idx_o    (unused_link_idx),
      .retire_head_o (unused_retire_head),
      .retire_succ_o (unused_retire_succ)
  );

  // Up or down by one, chosen late from precomputed values
  function automatic logic [PendingW-1:0] step_count(input logic [PendingW-1:0] count,
                                                     input logic up, input logic down);
    if (up && !down) return count + 1'b1;
    if (down && !up) return count - 1'b1;
    return count;
  endfunction

  // Lines issued minus lines accepted, per burst
  assign line_up   = line_pushed_i ? (aw_vec_t'(1) << burst_idx_i) : '0;
  assign line_down = accept_valid_i ? (aw_vec_t'(1) << accept_idx) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      done_q    <= '0;
      decerr_q  <= '0;
      taken_q   <= '0;
    end else begin
      for (int unsigned entry = 0; entry < AW_TABLE_DEPTH; entry++) begin
        pending_q[entry] <= step_count(pending_q[entry], line_up[entry], line_down[entry]);
      end
      if (new_valid_i) begin
        done_q[new_idx_i]   <= 1'b0;
        decerr_q[new_idx_i] <= 1'b0;
        taken_q[new_idx_i]  <= 1'b0;
      end
      if (burst_done_i) done_q[burst_idx_i] <= 1'b1;
      if (line_decerr_i) decerr_q[burst_idx_i] <= 1'b1;
      if (show) taken_q[show_idx] <= 1'b1;
    end
  end

  // B goes out once every line is accepted and older same-ID bursts have answered
  always_comb begin
    for (int unsigned entry = 0; entry < AW_TABLE_DEPTH; entry++) begin
      ready[entry] = head[entry] && done_q[entry] && (pending_q[entry] == '0) && !taken_q[entry];
    end
  end

  lk_rr_arb #(
      .N(AW_TABLE_DEPTH)
  ) u_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ready),
      .advance_i(b_free),
      .gnt_o    (pick)
  );

  always_comb begin
    pick_idx = '0;
    for (int unsigned entry = 0; entry < AW_TABLE_DEPTH; entry++) begin
      if (pick[entry]) pick_idx = pick_idx | AW_IDX_W'(entry);
    end
  end

  // The same-ID successor of the burst answered now may follow without a gap
  assign b_handshake = b_valid_q && bready_i;
  assign b_free = !b_valid_q || bready_i;
  assign fwd_idx = succ[b_idx_q];
  assign fwd_ready = b_handshake && succ_valid[b_idx_q] && done_q[fwd_idx]
      && (pending_q[fwd_idx] == '0) && !taken_q[fwd_idx];
  assign show = b_free && ((|ready) || fwd_ready);
  assign show_idx = (|ready) ? pick_idx : fwd_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_idx_q   <= '0;
      b_id_q    <= '0;
      b_resp_q  <= RESP_OKAY;
    end else if (b_free) begin
      b_valid_q <= show;
      if (show) begin
        b_idx_q  <= show_idx;
        b_id_q   <= ids[show_idx];
        b_resp_q <= decerr_q[show_idx] ? RESP_DECERR : RESP_OKAY;
      end
    end
  end

  assign bvalid_o     = b_valid_q;
  assign bid_o        = b_id_q;
  assign bresp_o      = b_resp_q;
  assign free_valid_o = b_handshake;
  assign free_idx_o   = b_idx_q;

  assign unused_tag   = ^accept_tag_i[TAG_W-1:AW_IDX_W];

  `LK_ASSERT(
      AcceptHasPendingLine,
      accept_valid_i |-> (pending_q[accept_idx] != '0 || (line_pushed_i && burst_idx_i == accept_idx)))
  `LK_ASSERT(AcceptTagInRange, accept_valid_i |-> (32'(accept_tag_i) < AW_TABLE_DEPTH))
  `LK_ASSERT(BHeldUnderBackpressure, (bvalid_o && !bready_i) |=> (bvalid_o && $stable(bid_o)
                                     && $stable(bresp_o)))
  `LK_ASSERT_KNOWN(BvalidKnown, bvalid_o)
  `LK_COVER(CoverForwardB, show && !(|ready) && fwd_ready)
  `LK_COVER(CoverBWaitsForOrder, |(done_q & ~head & ~taken_q))
endmodule
