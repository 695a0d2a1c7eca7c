// FIFO with a RAM body and a registered head
module lk_axi_fifo #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [WIDTH-1:0] data_i,
    input  logic             pop_i,
    output logic             valid_o,
    output logic [WIDTH-1:0] data_o,
    output logic             full_o,
    output logic             empty_o
);
  `include "lk_assert.svh"

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned HeadDepth = 2;

  logic [HeadDepth-1:0][WIDTH-1:0] head_q;
  logic [          1:0]            head_count_q;
  logic [   CountW-1:0]            ram_count_q;
  logic [   CountW-1:0]            total_q;
  logic [     PtrW-1:0]            wr_ptr_q;
  logic [     PtrW-1:0]            rd_ptr_q;
  logic                            inflight_q;
  logic [    WIDTH-1:0]            ram_rdata;
  logic [          1:0]            kept;
  logic [          1:0]            head_next;
  logic                            direct;
  logic                            to_ram;
  logic                            ram_read;

  // Entries stay in order: straight to the head only when the RAM holds nothing older
  assign kept = head_count_q - 2'(pop_i);
  assign direct = push_i && (ram_count_q == '0) && ((kept + 2'(inflight_q)) < 2'(HeadDepth));
  assign to_ram = push_i && !direct;
  assign head_next = kept + 2'(inflight_q) + 2'(direct);
  assign ram_read = (ram_count_q != '0) && (head_next < 2'(HeadDepth));

  lk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (to_ram),
      .waddr_i(wr_ptr_q),
      .wdata_i(data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_count_q <= '0;
      ram_count_q  <= '0;
      total_q      <= '0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      inflight_q   <= 1'b0;
    end else begin
      head_count_q <= head_next;
      if (to_ram && !ram_read) ram_count_q <= ram_count_q + 1'b1;
      if (ram_read && !to_ram) ram_count_q <= ram_count_q - 1'b1;
      if (push_i && !pop_i) total_q <= total_q + 1'b1;
      if (pop_i && !push_i) total_q <= total_q - 1'b1;
      inflight_q <= ram_read;
      if (to_ram) wr_ptr_q <= (32'(wr_ptr_q) == DEPTH - 1) ? '0 : wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= (32'(rd_ptr_q) == DEPTH - 1) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  // Shift the head on a pop, then append the RAM word and the direct entry
  always_ff @(posedge clk_i) begin
    if (pop_i) head_q[0] <= head_q[1];
    if (inflight_q) head_q[kept[0]] <= ram_rdata;
    if (direct) head_q[kept[0]^inflight_q] <= data_i;
  end

  assign valid_o = (head_count_q != '0);
  assign data_o  = head_q[0];
  assign full_o  = (32'(total_q) == DEPTH);
  assign empty_o = (total_q == '0);

  `LK_ASSERT(NoPushWhenFull, push_i |-> !full_o)
  `LK_ASSERT(NoPopWhenEmpty, pop_i |-> valid_o)
  `LK_ASSERT(HeadInRange, head_count_q <= 2'(HeadDepth))
  `LK_ASSERT(CountsAgree, 32'(total_q) == 32'(head_count_q) + 32'(ram_count_q) + 32'(inflight_q))
  `LK_COVER(CoverRamPath, ram_read)
endmodule
