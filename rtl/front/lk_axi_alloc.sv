// Free-list allocator
module lk_axi_alloc #(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned IdxW  = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             alloc_i,
    input  logic [DEPTH-1:0] free_i,
    output logic             avail_o,
    output logic [ IdxW-1:0] idx_o,
    output logic [DEPTH-1:0] used_o,
    output logic             empty_o
);
  `include "lk_assert.svh"

  typedef logic [DEPTH-1:0] vec_t;

  vec_t            free_q;
  vec_t            returned_q;
  vec_t            offer_q;
  vec_t            pool_keep;
  vec_t            pool_take;
  vec_t            next_keep;
  vec_t            next_take;
  logic [IdxW-1:0] idx_keep;
  logic [IdxW-1:0] idx_take;
  logic            avail_q;
  logic [IdxW-1:0] idx_q;
  logic            empty_q;

  // Lowest set bit, with a log-depth prefix OR
  function automatic vec_t lowest(input vec_t bits);
    vec_t below;
    below = bits << 1;
    for (int unsigned shift = 1; shift < DEPTH; shift <<= 1) below = below | (below << shift);
    return bits & ~below;
  endfunction

  function automatic logic [IdxW-1:0] encode(input vec_t onehot);
    logic [IdxW-1:0] idx;
    idx = '0;
    for (int unsigned entry = 0; entry < DEPTH; entry++) begin
      if (onehot[entry]) idx = idx | IdxW'(entry);
    end
    return idx;
  endfunction

  // Returned entries join the pool one cycle late, so the free path stays off the allocation path
  assign pool_keep = free_q | returned_q;
  assign pool_take = (free_q & ~offer_q) | returned_q;
  assign next_keep = lowest(pool_keep);
  assign next_take = lowest(pool_take);
  assign idx_keep  = encode(next_keep);
  assign idx_take  = encode(next_take);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q     <= '1;
      returned_q <= '0;
      offer_q    <= vec_t'(1);
      idx_q      <= '0;
      avail_q    <= 1'b1;
      empty_q    <= 1'b1;
    end else begin
      returned_q <= free_i;
      if (alloc_i) begin
        free_q  <= pool_take;
        offer_q <= next_take;
        idx_q   <= idx_take;
        avail_q <= |pool_take;
        empty_q <= 1'b0;
      end else begin
        free_q  <= pool_keep;
        offer_q <= next_keep;
        idx_q   <= idx_keep;
        avail_q <= |pool_keep;
        empty_q <= &pool_keep;
      end
    end
  end

  assign avail_o = avail_q;
  assign idx_o   = idx_q;
  assign used_o  = ~(free_q | returned_q);
  assign empty_o = empty_q;

  `LK_ASSERT(AllocOnlyWhenAvailable, alloc_i |-> avail_o)
  `LK_ASSERT(OfferIsLowestFree, avail_o |-> (offer_q == lowest(free_q)))
  `LK_ASSERT(NoDoubleFree, (free_i & (free_q | returned_q)) == '0)
  `LK_ASSERT(NoFreeOfNewEntry, (free_i & (alloc_i ? offer_q : '0)) == '0)
endmodule
