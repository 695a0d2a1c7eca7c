// Formal harness of lk_pc_pool
module fv_pc_pool
  import lk_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] reach_o
);
  localparam int unsigned CountW = POOL_W + 1;

  typedef logic [POOL_DEPTH-1:0] slot_vec_t;

  logic                                  write;
  logic      [   PORT_W-1:0]             write_port;
  logic                                  pop;
  logic      [   PORT_W-1:0]             pop_port;
  logic      [MAX_PORTS-1:0]             avail;
  logic                                  rsp_valid;
  rd_rsp_t                               rsp;
  logic                                  free;
  logic                                  empty;

  slot_vec_t                             held_q;
  logic      [MAX_PORTS-1:0][CountW-1:0] queued_q;
  logic      [MAX_PORTS-1:0][ TAG_W-1:0] written_q;
  logic      [MAX_PORTS-1:0][ TAG_W-1:0] popped_q;
  logic                                  expect_q;
  logic      [   PORT_W-1:0]             expect_port_q;
  logic      [    TAG_W-1:0]             expect_tag_q;
  logic      [   CountW-1:0]             total;

  // Write only while the pool has room, because the scheduler holds a pool credit for every read in
  // flight, and pop only a port that the pool flags, as the switch does
  assign total      = CountW'($countones(held_q));
  assign write      = stim_i[0] && total < CountW'(POOL_DEPTH);
  assign write_port = stim_i[3:1];
  assign pop_port   = stim_i[6:4];
  assign pop        = stim_i[7] && avail[pop_port];

  // Each beat carries its port's serial number as the tag
  lk_pc_pool u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .wr_valid_i (write),
      .wr_port_i  (write_port),
      .wr_tag_i   (written_q[write_port]),
      .wr_resp_i  (axi_resp_e'(stim_i[9:8])),
      .wr_data_i  ('0),
      .pop_i      (pop),
      .pop_port_i (pop_port),
      .avail_o    (avail),
      .rsp_valid_o(rsp_valid),
      .rsp_o      (rsp),
      .free_o     (free),
      .empty_o    (empty)
  );

  // Mark each slot from its write to its pop, and count the beats of each port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      queued_q      <= '0;
      written_q     <= '0;
      popped_q      <= '0;
      expect_q      <= 1'b0;
      expect_port_q <= '0;
      expect_tag_q  <= '0;
    end else begin
      held_q        <= (held_q & ~(pop ? slot_vec_t'(1) << u_dut.pop_slot : '0))
          | (write ? slot_vec_t'(1) << u_dut.wr_slot : '0);
      expect_q <= pop;
      expect_port_q <= pop_port;
      expect_tag_q <= popped_q[pop_port];
      for (int unsigned p = 0; p < MAX_PORTS; p++) begin
        logic written;
        logic popped;
        written = write && write_port == PORT_W'(p);
        popped  = pop && pop_port == PORT_W'(p);
        queued_q[p] <= queued_q[p] + CountW'(written) - CountW'(popped);
        if (written) written_q[p] <= written_q[p] + 1'b1;
        if (popped) popped_q[p] <= popped_q[p] + 1'b1;
      end
    end
  end

  assign reach_o = {
    26'h3ffffff,
    queued_q[5] > CountW'(3),
    write && pop,
    total == CountW'(POOL_DEPTH),
    rsp_valid,
    pop,
    write
  };

  // Internal state that closes the induction: every held slot sits in its port's list at the place
  // that its serial number gives, and each list runs from the oldest beat at the head to the newest at
  // the tail through consecutive serial numbers, none of them twice
  logic [POOL_DEPTH-1:0] slot_ok;
  logic [ MAX_PORTS-1:0] list_ok;
  logic                  tags_unique;

  always_comb begin
    for (int unsigned slot = 0; slot < POOL_DEPTH; slot++) begin
      logic [PORT_W-1:0] port;
      logic [POOL_W-1:0] next;
      port = u_dut.port_q[slot];
      next = u_dut.next_q[slot];
      slot_ok[slot] = !held_q[slot] || (
          CountW'(TAG_W'(u_dut.tag_q[slot] - popped_q[port])) < queued_q[port] &&
          (POOL_W'(slot) == u_dut.tail_q[port] ||
           (held_q[next] && u_dut.port_q[next] == port && u_dut.tag_q[next] == u_dut.tag_q[slot] + 1'b1)));
    end
    tags_unique = 1'b1;
    for (int unsigned first = 0; first < POOL_DEPTH; first++) begin
      for (int unsigned second = first + 1; second < POOL_DEPTH; second++) begin
        if (held_q[first] && held_q[second] && u_dut.port_q[first] == u_dut.port_q[second] &&
            u_dut.tag_q[first] == u_dut.tag_q[second]) begin
          tags_unique = 1'b0;
        end
      end
    end
    for (int unsigned p = 0; p < MAX_PORTS; p++) begin
      logic [POOL_W-1:0] head;
      logic [POOL_W-1:0] tail;
      head = u_dut.head_q[p];
      tail = u_dut.tail_q[p];
      list_ok[p] = u_dut.count_q[p] == queued_q[p] &&
          TAG_W'(written_q[p] - popped_q[p]) == TAG_W'(queued_q[p]) &&
          (queued_q[p] == '0 || (
          held_q[head] && u_dut.port_q[head] == PORT_W'(p) && u_dut.tag_q[head] == popped_q[p] &&
          held_q[tail] && u_dut.port_q[tail] == PORT_W'(p) && u_dut.tag_q[tail] == written_q[p] - 1'b1));
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assert (!write || !held_q[u_dut.wr_slot]);
      assert (!pop || held_q[u_dut.pop_slot]);
      assert (u_dut.valid_q == held_q);
`ifdef FV_INVARIANTS
      assert (slot_ok == '1);
      assert (list_ok == '1);
      assert (tags_unique);
      assert (total <= CountW'(POOL_DEPTH));
`endif
      assert (free == pop);
      assert (empty == (held_q == '0));
      assert (rsp_valid == expect_q);
      assert (!rsp_valid || (rsp.port == expect_port_q && rsp.tag == expect_tag_q));
      for (int unsigned p = 0; p < MAX_PORTS; p++) begin
        assert (avail[p] == (queued_q[p] != '0));
      end
    end
  end
`else
  WriteToFreeSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !held_q[u_dut.wr_slot]);
  PopOfHeldSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> held_q[u_dut.pop_slot]);
  SlotsKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.valid_q == held_q);
  SlotsInLists :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok == '1);
  ListsKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) list_ok == '1);
  TagsUnique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_unique);
  TotalBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) total <= CountW'(POOL_DEPTH));
  FreeOnPop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free == pop);
  EmptyExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (held_q == '0));
  BeatFollowsPop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid == expect_q);
  BeatInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid |-> rsp.port == expect_port_q && rsp.tag == expect_tag_q);
  for (genvar p = 0; p < MAX_PORTS; p++) begin : g_port
    AvailExact :
    assert property (@(posedge clk_i) disable iff (!rst_ni) avail[p] == (queued_q[p] != '0));
  end
`endif
endmodule
