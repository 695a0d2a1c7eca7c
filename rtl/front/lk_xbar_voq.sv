// Virtual output queue
module lk_xbar_voq
  import lk_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   write_i,
    input  logic                   push_i,
    input  host_req_t              data_i,
    input  logic                   pop_i,
    output logic                   valid_o,
    output logic                   full_o,
    output logic      [CountW-1:0] count_o,
    output host_req_t              head_o
);
  `include "lk_assert.svh"

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  host_req_t [DEPTH-1:0] entry_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;

  // Advance a pointer with wrap at DEPTH
  function automatic logic [PtrW-1:0] next_ptr(input logic [PtrW-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + PtrW'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) wr_ptr_q <= next_ptr(wr_ptr_q);
      if (pop_i) rd_ptr_q <= next_ptr(rd_ptr_q);
      if (push_i && !pop_i) count_q <= count_q + 1'b1;
      if (pop_i && !push_i) count_q <= count_q - 1'b1;
    end
  end

  // Store at the tail on the early write and let the late push only move the pointer. The tail
  // entry is free whenever the queue is not full, so a write without a push changes nothing.
  always_ff @(posedge clk_i) begin
    if (write_i) entry_q[wr_ptr_q] <= data_i;
  end

  assign valid_o = (count_q != '0);
  assign full_o  = (32'(count_q) == DEPTH);
  assign count_o = count_q;
  assign head_o  = entry_q[rd_ptr_q];

  `LK_ASSERT(NoWriteWhenFull, write_i |-> !full_o)
  `LK_ASSERT(PushWritten, push_i |-> write_i)
  `LK_ASSERT(NoPopWhenEmpty, pop_i |-> valid_o)
  `LK_ASSERT(CountInRange, 32'(count_q) <= DEPTH)
endmodule
