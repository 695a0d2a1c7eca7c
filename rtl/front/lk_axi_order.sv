// Same-ID ordering of outstanding bursts
module lk_axi_order
  import lk_pkg::*;
#(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              new_valid_i,
    input  logic [    IdxW-1:0]               new_idx_i,
    input  logic [AXI_ID_W-1:0]               new_id_i,
    input  logic                              retire_valid_i,
    input  logic [    IdxW-1:0]               retire_idx_i,
    output logic [   DEPTH-1:0]               head_o,
    output logic [   DEPTH-1:0][AXI_ID_W-1:0] id_o,
    output logic [   DEPTH-1:0]               succ_valid_o,
    output logic [   DEPTH-1:0][    IdxW-1:0] succ_o,
    output logic                              link_head_o,
    output logic [    IdxW-1:0]               link_idx_o,
    output logic                              retire_head_o,
    output logic [    IdxW-1:0]               retire_succ_o
);
  `include "lk_assert.svh"

  logic                              link_valid_q;
  logic [    IdxW-1:0]               link_idx_q;
  logic [AXI_ID_W-1:0]               link_id_q;

  logic [   DEPTH-1:0]               valid_q;
  logic [   DEPTH-1:0]               tail_q;
  logic [   DEPTH-1:0]               head_q;
  logic [   DEPTH-1:0]               succ_valid_q;
  logic [   DEPTH-1:0][    IdxW-1:0] succ_q;
  logic [   DEPTH-1:0][AXI_ID_W-1:0] id_q;

  logic [   DEPTH-1:0]               retiring;
  logic [   DEPTH-1:0]               pred_match;
  logic                              pred_found;
  logic [    IdxW-1:0]               pred_idx;

  // Compare the new burst with the youngest of each ID in the cycle after its handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= 1'b0;
      link_idx_q   <= '0;
      link_id_q    <= '0;
    end else begin
      link_valid_q <= new_valid_i;
      if (new_valid_i) begin
        link_idx_q <= new_idx_i;
        link_id_q  <= new_id_i;
      end
    end
  end

  assign retiring = retire_valid_i ? (DEPTH'(1) << retire_idx_i) : '0;

  // A tail that retires in this cycle no longer blocks the new burst
  always_comb begin
    pred_idx = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      pred_match[entry] = valid_q[entry] && tail_q[entry] && !retiring[entry]
          && (id_q[entry] == link_id_q);
      if (pred_match[entry]) pred_idx = pred_idx | IdxW'(entry);
    end
    pred_found = link_valid_q && (|pred_match);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      tail_q       <= '0;
      head_q       <= '0;
      succ_valid_q <= '0;
    end else begin
      if (retire_valid_i) begin
        valid_q[retire_idx_i]      <= 1'b0;
        tail_q[retire_idx_i]       <= 1'b0;
        head_q[retire_idx_i]       <= 1'b0;
        succ_valid_q[retire_idx_i] <= 1'b0;
        if (succ_valid_q[retire_idx_i]) head_q[succ_q[retire_idx_i]] <= 1'b1;
      end
      if (pred_found) begin
        tail_q[pred_idx]       <= 1'b0;
        succ_valid_q[pred_idx] <= 1'b1;
      end
      if (link_valid_q) begin
        valid_q[link_idx_q]      <= 1'b1;
        tail_q[link_idx_q]       <= 1'b1;
        head_q[link_idx_q]       <= !pred_found;
        succ_valid_q[link_idx_q] <= 1'b0;
      end
    end
  end

  // Payload needs no reset
  always_ff @(posedge clk_i) begin
    if (pred_found) succ_q[pred_idx] <= link_idx_q;
    if (link_valid_q) id_q[link_idx_q] <= link_id_q;
  end

  assign head_o        = head_q;
  assign id_o          = id_q;
  assign succ_valid_o  = succ_valid_q;
  assign succ_o        = succ_q;
  assign link_head_o   = link_valid_q && !pred_found;
  assign link_idx_o    = link_idx_q;
  assign retire_head_o = retire_valid_i && succ_valid_q[retire_idx_i];
  assign retire_succ_o = succ_q[retire_idx_i];

  `LK_ASSERT(OneTailPerId, $onehot0(pred_match))
  `LK_ASSERT(RetireOnlyHead, retire_valid_i |-> (valid_q[retire_idx_i] && head_q[retire_idx_i]))
  `LK_ASSERT(LinkFreeEntry, link_valid_q |-> !valid_q[link_idx_q])
  `LK_ASSERT(HeadsAreValid, (head_q & ~valid_q) == '0)
endmodule
