// Carve-out slot pool of one class
module lk_defect_pool
  import lk_pkg::*;
  import lk_defect_pkg::*;
#(
    parameter int unsigned CLASS_INDEX = 0
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       clear_i,
    input  pool_cfg_t  cfg_i,
    input  logic       take_i,
    input  logic       spare_i,
    output logic       ok_o,
    output quarter_t   slot_o,
    input  logic       give_i,
    input  quarter_t   give_slot_i,
    output pool_size_t available_o,
    output pool_size_t queued_o,
    output logic       lost_o
);
  `include "lk_assert.svh"

  // The free queue holds every slot that the pool can hand out
  localparam int unsigned QUEUE_DEPTH = NUM_QUARTERS >> CLASS_INDEX;
  localparam int unsigned QUEUE_IDX_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned SPAN_W = POOL_SIZE_W + CLASS_INDEX + 1;

  typedef logic [QUEUE_IDX_W-1:0] queue_idx_t;
  typedef logic [SPAN_W-1:0] span_t;

  queue_idx_t head_q;
  queue_idx_t tail_q;
  pool_size_t stored_q;
  pool_size_t queued_q;
  pool_size_t bump_q;
  logic       out_valid_q;
  quarter_t   out_q;
  logic       refill_q;
  quarter_t   ram_rdata;
  logic       head_valid;
  quarter_t   head_slot;
  logic       take;
  logic       pop;
  logic       in_pool;
  logic       push;
  logic       push_out;
  logic       push_ram;
  logic       refill;
  span_t      offset;

  // Count every slot not yet given, the spare included
  assign available_o = cfg_i.size - bump_q + queued_q;
  assign ok_o = spare_i ? (available_o != '0) : (available_o > pool_size_t'(1));

  // The head of the queue sits in the output register, or on the RAM output in the cycle after a refill
  assign head_valid = out_valid_q || refill_q;
  assign head_slot = refill_q ? ram_rdata : out_q;

  // Reuse a returned slot first, else bump
  assign slot_o = head_valid ? head_slot : cfg_i.base + quarter_t'(span_t'(bump_q) << CLASS_INDEX);
  assign take = take_i && ok_o;
  assign pop = take && head_valid;

  // Queue only a slot that this pool handed out, on its own alignment, and never more than it handed out
  assign offset = span_t'(give_slot_i) - span_t'(cfg_i.base);
  assign in_pool = (give_slot_i >= cfg_i.base) &&
      ((offset >> CLASS_INDEX) < span_t'(bump_q)) &&
      ((CLASS_INDEX == 0) || (offset & span_t'((1 << CLASS_INDEX) - 1)) == '0);
  assign push = give_i && in_pool && (queued_q < bump_q || pop);
  assign lost_o = give_i && in_pool && !push;

  // Refill the output register from the RAM when the head leaves, and send a slot straight to the output
  // register when nothing is queued ahead of it
  assign refill = pop && (stored_q != '0);
  assign push_out = push && (stored_q == '0) && (pop || !head_valid);
  assign push_ram = push && !push_out;

  lk_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUARTER_W)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_ram),
      .waddr_i(tail_q),
      .wdata_i(give_slot_i),
      .re_i   (refill),
      .raddr_i(head_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      stored_q    <= '0;
      queued_q    <= '0;
      bump_q      <= '0;
      out_valid_q <= 1'b0;
      out_q       <= '0;
      refill_q    <= 1'b0;
    end else if (clear_i) begin
      head_q      <= '0;
      tail_q      <= '0;
      stored_q    <= '0;
      queued_q    <= '0;
      bump_q      <= '0;
      out_valid_q <= 1'b0;
      refill_q    <= 1'b0;
    end else begin
      if (take && !pop) bump_q <= bump_q + 1'b1;
      queued_q <= queued_q + pool_size_t'(push) - pool_size_t'(pop);

      // Move slots through the RAM
      if (push_ram) tail_q <= tail_q + 1'b1;
      if (refill) head_q <= head_q + 1'b1;
      stored_q <= stored_q + pool_size_t'(push_ram) - pool_size_t'(refill);
      refill_q <= refill;

      // Hold the head in the output register
      if (push_out) begin
        out_valid_q <= 1'b1;
        out_q <= give_slot_i;
      end else if (refill_q && !pop) begin
        out_valid_q <= 1'b1;
        out_q <= ram_rdata;
      end else if (pop) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign queued_o = queued_q;

  `LK_ASSERT(BumpWithinSize, bump_q <= cfg_i.size)
  `LK_ASSERT(QueueHoldsGivenSlots, queued_q <= bump_q)
  `LK_ASSERT(QueueCounted,
             queued_q == stored_q + pool_size_t'(out_valid_q) + pool_size_t'(refill_q))
  `LK_ASSERT(HeadReadyWhenQueued, queued_q != '0 |-> head_valid)
  `LK_ASSERT(OneHeadSource, !(out_valid_q && refill_q))
  `LK_ASSERT(StoredFitsQueue, 32'(stored_q) <= QUEUE_DEPTH)
  `LK_ASSERT_KNOWN(OkKnown, ok_o)
endmodule
