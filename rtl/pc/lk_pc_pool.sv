// Read return pool
module lk_pc_pool
  import lk_pkg::*;
(
    input  logic                       clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       wr_valid_i,
    input  logic      [    PORT_W-1:0] wr_port_i,
    input  logic      [     TAG_W-1:0] wr_tag_i,
    input  axi_resp_e                  wr_resp_i,
    input  logic      [AXI_DATA_W-1:0] wr_data_i,
    input  logic                       pop_i,
    input  logic      [    PORT_W-1:0] pop_port_i,
    output logic      [ MAX_PORTS-1:0] avail_o,
    output logic                       rsp_valid_o,
    output rd_rsp_t                    rsp_o,
    output logic                       free_o,
    output logic                       empty_o
);
  `include "lk_assert.svh"

  typedef logic [POOL_W-1:0] slot_t;
  typedef logic [POOL_W:0] count_t;

  logic      [POOL_DEPTH-1:0]             valid_d;
  logic      [POOL_DEPTH-1:0]             valid_q;
  logic      [POOL_DEPTH-1:0][PORT_W-1:0] port_q;
  logic      [POOL_DEPTH-1:0][ TAG_W-1:0] tag_q;
  axi_resp_e [POOL_DEPTH-1:0]             resp_q;
  slot_t     [POOL_DEPTH-1:0]             next_d;
  slot_t     [POOL_DEPTH-1:0]             next_q;
  slot_t     [ MAX_PORTS-1:0]             head_d;
  slot_t     [ MAX_PORTS-1:0]             head_q;
  slot_t     [ MAX_PORTS-1:0]             tail_d;
  slot_t     [ MAX_PORTS-1:0]             tail_q;
  count_t    [ MAX_PORTS-1:0]             count_d;
  count_t    [ MAX_PORTS-1:0]             count_q;
  logic      [ MAX_PORTS-1:0]             avail_q;

  slot_t                                  wr_slot;
  logic                                   slot_free;
  slot_t                                  pop_slot;

  logic                                   rsp_valid_q;
  logic      [    PORT_W-1:0]             rsp_port_q;
  logic      [     TAG_W-1:0]             rsp_tag_q;
  axi_resp_e                              rsp_resp_q;
  logic      [AXI_DATA_W-1:0]             rsp_data;

  // Find a free slot for the write
  always_comb begin
    wr_slot   = '0;
    slot_free = 1'b0;
    for (int s = POOL_DEPTH - 1; s >= 0; s--) begin
      if (!valid_q[s]) begin
        wr_slot   = slot_t'(s);
        slot_free = 1'b1;
      end
    end
  end

  assign pop_slot = head_q[pop_port_i];

  // Keep one list per port in arrival order
  always_comb begin
    next_d  = next_q;
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    for (int p = 0; p < MAX_PORTS; p++) begin
      logic   popped;
      logic   written;
      count_t left;

      popped  = pop_i && (pop_port_i == PORT_W'(p));
      written = wr_valid_i && (wr_port_i == PORT_W'(p));
      left    = count_q[p] - count_t'(popped);
      if (popped) head_d[p] = next_q[head_q[p]];
      if (written) begin
        if (left == '0) head_d[p] = wr_slot;
        else next_d[tail_q[p]] = wr_slot;
        tail_d[p] = wr_slot;
      end
      count_d[p] = left + count_t'(written);
    end
  end

  always_comb begin
    valid_d = valid_q;
    if (pop_i) valid_d[pop_slot] = 1'b0;
    if (wr_valid_i) valid_d[wr_slot] = 1'b1;
  end

  // Data array
  lk_ram_1r1w #(
      .DEPTH(POOL_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wr_valid_i),
      .waddr_i(wr_slot),
      .wdata_i(wr_data_i),
      .re_i   (pop_i),
      .raddr_i(pop_slot),
      .rdata_o(rsp_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      next_q      <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      avail_q     <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      valid_q     <= valid_d;
      next_q      <= next_d;
      head_q      <= head_d;
      tail_q      <= tail_d;
      count_q     <= count_d;
      rsp_valid_q <= pop_i;
      for (int p = 0; p < MAX_PORTS; p++) avail_q[p] <= (count_d[p] != '0);
    end
  end

  // Entry fields and the popped beat's header
  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      port_q[wr_slot] <= wr_port_i;
      tag_q[wr_slot]  <= wr_tag_i;
      resp_q[wr_slot] <= wr_resp_i;
    end
    if (pop_i) begin
      rsp_port_q <= port_q[pop_slot];
      rsp_tag_q  <= tag_q[pop_slot];
      rsp_resp_q <= resp_q[pop_slot];
    end
  end

  assign avail_o     = avail_q;
  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = '{port: rsp_port_q, tag: rsp_tag_q, resp: rsp_resp_q, data: rsp_data};
  assign free_o      = pop_i;
  assign empty_o     = !(|valid_q);

  `LK_ASSERT_KNOWN(PopKnown, pop_i)
  `LK_ASSERT_KNOWN(WriteKnown, wr_valid_i)
  `LK_ASSERT(WriteHasSlot, wr_valid_i |-> slot_free)
  `LK_ASSERT(PopHasEntry, pop_i |-> count_q[pop_port_i] != '0)
  `LK_ASSERT(PopOwnPort, pop_i |-> valid_q[pop_slot] && port_q[pop_slot] == pop_port_i)
endmodule
