// Round-robin arbiter
module lk_rr_arb #(
    parameter int unsigned N = 8
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] gnt_o
);
  `include "lk_assert.svh"

  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick_from;
  logic [N-1:0] below;
  logic [N-1:0] above_gnt;

  // Prefer requests at or above the pointer, then wrap
  assign masked = req_i & mask_q;
  assign pick_from = (|masked) ? masked : req_i;

  // Keep the lowest set bit; the prefix OR is log-depth
  always_comb begin
    below = pick_from << 1;
    for (int unsigned shift = 1; shift < N; shift <<= 1) begin
      below = below | (below << shift);
    end
  end

  assign gnt_o = pick_from & ~below;

  // Move the pointer past the grant
  always_comb begin
    above_gnt = gnt_o << 1;
    for (int unsigned shift = 1; shift < N; shift <<= 1) begin
      above_gnt = above_gnt | (above_gnt << shift);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (|gnt_o)) begin
      mask_q <= above_gnt;
    end
  end

  `LK_ASSERT(GrantOneHot, $onehot0(gnt_o))
  `LK_ASSERT(GrantRequested, (gnt_o & ~req_i) == '0)
  `LK_ASSERT(GrantWhenRequested, (|req_i) |-> (|gnt_o))
endmodule
