// Erasure-list store
module lk_defect_list
  import lk_pkg::*;
  import lk_defect_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  list_count_t  limit_i,
    input  logic         push_i,
    input  erasure_rec_t push_rec_i,
    input  logic         re_i,
    input  list_idx_t    raddr_i,
    output erasure_rec_t rdata_o,
    output list_count_t  count_o,
    output logic         overflow_o
);
  `include "lk_assert.svh"

  list_count_t count_q;
  logic        overflow_q;
  logic        write;

  assign write = push_i && !clear_i && count_q < limit_i;

  lk_ram_1r1w #(
      .DEPTH(LIST_DEPTH),
      .WIDTH($bits(erasure_rec_t))
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (write),
      .waddr_i(list_idx_t'(count_q)),
      .wdata_i(push_rec_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );

  // Append below the limit, flag a record that arrives past it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (clear_i) begin
      count_q <= '0;
      overflow_q <= 1'b0;
    end else if (push_i) begin
      if (write) count_q <= count_q + 1'b1;
      else overflow_q <= 1'b1;
    end
  end

  assign count_o = count_q;
  assign overflow_o = overflow_q;

  `LK_ASSERT(LimitInRange, limit_i != '0 && 32'(limit_i) <= LIST_DEPTH)
  `LK_ASSERT(CountWithinLimit, count_q <= limit_i)
  `LK_ASSERT(ReadHoldsRecord, re_i |-> list_count_t'(raddr_i) < count_q)
  `LK_ASSERT(NoReadWhileWriting, re_i |-> !push_i && !clear_i)
  `LK_ASSERT(PushedRecordWellFormed, push_i |-> record_well_formed(push_rec_i.count, push_rec_i.pos
                                     ))
endmodule
