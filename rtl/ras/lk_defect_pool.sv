// Carve-out slot pool of one class
module lk_defect_pool
  import lk_pkg::*;
  import lk_defect_pkg::*;
#(
    parameter int unsigned CLASS_INDEX = 0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  pool_cfg_t        cfg_i,
    input  logic             take_i,
    input  logic             spare_i,
    output logic             ok_o,
    output quarter_t         slot_o,
    input  logic             give_i,
    input  quarter_t         give_slot_i,
    output pool_size_t       available_o,
    output logic       [3:0] queued_o,
    output logic             lost_o
);
  `include "lk_assert.svh"

  localparam int unsigned QUEUE_IDX_W = $clog2(FREE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_IDX_W + 1;
  localparam int unsigned SPAN_W = POOL_SIZE_W + CLASS_INDEX + 1;

  typedef logic [QUEUE_IDX_W-1:0] queue_idx_t;
  typedef logic [QUEUE_COUNT_W-1:0] queue_count_t;
  typedef logic [SPAN_W-1:0] span_t;

  quarter_t     [FREE_DEPTH-1:0] queue_q;
  queue_idx_t                    head_q;
  queue_idx_t                    tail_q;
  queue_count_t                  queued_q;
  pool_size_t                    bump_q;
  logic                          take;
  logic                          pop;
  logic                          in_pool;
  logic                          push;
  span_t                         offset;

  // Count every slot not yet given, the spare included
  assign available_o = cfg_i.size - bump_q + pool_size_t'(queued_q);
  assign ok_o = spare_i ? (available_o != '0) : (available_o > pool_size_t'(1));

  // Reuse a returned slot first, else bump
  assign slot_o = (queued_q != '0) ? queue_q[head_q] :
                                     cfg_i.base + quarter_t'(span_t'(bump_q) << CLASS_INDEX);
  assign take = take_i && ok_o;
  assign pop = take && (queued_q != '0);

  // Queue only a slot that this pool handed out, on its own alignment
  assign offset = span_t'(give_slot_i) - span_t'(cfg_i.base);
  assign in_pool = (give_slot_i >= cfg_i.base) &&
      ((offset >> CLASS_INDEX) < span_t'(bump_q)) &&
      ((CLASS_INDEX == 0) || (offset & span_t'((1 << CLASS_INDEX) - 1)) == '0);
  assign push = give_i && in_pool && (32'(queued_q) < FREE_DEPTH || pop);
  assign lost_o = give_i && in_pool && !push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      queued_q <= '0;
      bump_q   <= '0;
    end else if (clear_i) begin
      head_q   <= '0;
      tail_q   <= '0;
      queued_q <= '0;
      bump_q   <= '0;
    end else begin
      if (take && !pop) bump_q <= bump_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      if (push) tail_q <= tail_q + 1'b1;
      queued_q <= queued_q + queue_count_t'(push) - queue_count_t'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) queue_q[tail_q] <= give_slot_i;
  end

  assign queued_o = 4'(queued_q);

  `LK_ASSERT(BumpWithinSize, bump_q <= cfg_i.size)
  `LK_ASSERT(QueueBounded, 32'(queued_q) <= FREE_DEPTH)
  `LK_ASSERT(QueueHoldsGivenSlots, 32'(queued_q) <= 32'(bump_q))
  `LK_ASSERT_KNOWN(OkKnown, ok_o)
endmodule
