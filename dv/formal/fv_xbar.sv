// Formal harness of lk_xbar
module fv_xbar
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned NUM_PCS   = 2,
    parameter int unsigned VOQ_DEPTH = 2,
    parameter int unsigned LINE_ID_W = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] stim_i,
    output logic [31:0] reach_o
);
  localparam int unsigned HostCredits = HOST_IN_DEPTH + HOST_SLOTS;
  localparam int unsigned HostW = $clog2(HostCredits + 1);
  localparam int unsigned WrW = $clog2(HOST_WR_SLOTS + 1);
  localparam int unsigned NumIds = 1 << LINE_ID_W;
  localparam int unsigned IndexW = LINE_ID_W - 1;
  localparam int unsigned QueueDepth = NumIds;
  localparam int unsigned QueueW = $clog2(QueueDepth + 1);
  localparam int unsigned VoqCountW = $clog2(VOQ_DEPTH + 1);
  localparam int unsigned SerialW = 3;
  localparam int unsigned ProgressLimit = 10;
  localparam int unsigned ProgressW = 4;
  localparam int unsigned PoolMax = 3;
  localparam int unsigned PoolW = 2;
  localparam int unsigned StarveLimit = 6;
  localparam int unsigned StarveW = 3;

  // The proof of queues and credits bounds the lines of a port instead of holding their IDs. This
  // allows every sequence that the ID rule allows, and keeps the store's pointers out of its invariant.
`ifdef FORMAL
`ifndef FV_XBAR_SPILL
  localparam bit IdRule = 1'b0;
`else
  localparam bit IdRule = 1'b1;
`endif
`else
  localparam bit IdRule = 1'b1;
`endif

  typedef logic [SerialW-1:0] serial_t;
  typedef logic [LINE_ID_W-1:0] line_id_t;

  // A queued line as the harness recorded it
  typedef struct packed {
    line_id_t id;
    serial_t  serial;
  } record_t;

  logic      [NUM_PORTS-1:0]                                req_valid;
  host_req_t [NUM_PORTS-1:0]                                req;
  logic      [NUM_PORTS-1:0]                                req_ready;
  logic      [NUM_PORTS-1:0]                                taken;
  line_id_t  [NUM_PORTS-1:0]                                new_id;
  line_id_t  [  NUM_PCS-1:0]                                out_id;
  logic      [  NUM_PCS-1:0]                                pc_req_valid;
  host_req_t [  NUM_PCS-1:0]                                pc_req;
  logic      [  NUM_PCS-1:0]                                pc_wdata_valid;
  logic      [  NUM_PCS-1:0]                                host_credit;
  logic      [  NUM_PCS-1:0]                                wr_credit;
  logic      [  NUM_PCS-1:0][MAX_PORTS-1:0]                 avail;
  logic      [  NUM_PCS-1:0]                                pop;
  logic      [  NUM_PCS-1:0][   PORT_W-1:0]                 pop_port;
  logic      [  NUM_PCS-1:0]                                rsp_valid_q;
  logic      [  NUM_PCS-1:0][   PORT_W-1:0]                 pop_port_q;
  rd_rsp_t   [  NUM_PCS-1:0]                                rsp;
  logic      [NUM_PORTS-1:0][  NUM_PCS-1:0][ VoqCountW-1:0] voq_count;
  logic      [NUM_PORTS-1:0][  NUM_PCS-1:0]                 refill;
  logic      [NUM_PORTS-1:0][  NUM_PCS-1:0][    QueueW-1:0] spilled;

  // Shadow state
  serial_t   [NUM_PORTS-1:0]                                serial_q;
  logic      [NUM_PORTS-1:0][  NUM_PCS-1:0][    QueueW-1:0] queued_q;
  logic      [NUM_PORTS-1:0][         31:0]                 lines;
  record_t   [NUM_PORTS-1:0][  NUM_PCS-1:0][QueueDepth-1:0] order_q;
  logic                                                     active_q;
  logic      [NUM_PORTS-1:0][   NumIds-1:0]                 held_q;
  logic      [NUM_PORTS-1:0][  NUM_PCS-1:0][ ProgressW-1:0] wait_q;
  logic      [  NUM_PCS-1:0][    HostW-1:0]                 host_out_q;
  logic      [  NUM_PCS-1:0][      WrW-1:0]                 wr_out_q;
  logic      [  NUM_PCS-1:0]                                wdata_due_q;
  logic      [  NUM_PCS-1:0][NUM_PORTS-1:0][     PoolW-1:0] pool_q;
  logic      [  NUM_PCS-1:0][NUM_PORTS-1:0][   StarveW-1:0] starve_q;

  // Requests name an existing PC and their own port, as the address map and the AXI port give them.
  // A port sends a line only while it holds the buffer entry that the line's ID names (the reorder
  // buffer slot of a read, the write-data buffer entry of a write), and the entry is held until the
  // line has left the switch. The address carries a serial number per port, so that the order per
  // port and PC and the descriptor's path through the spill store can be checked.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
    logic [IndexW-1:0] index;
    logic              write;

    assign index = IndexW'({stim_i[8+p], stim_i[4*p+3]});
    assign write = stim_i[4*p+2];
    assign new_id[p] = {write, index};
    always_comb begin
      lines[p] = '0;
      for (int unsigned c = 0; c < NUM_PCS; c++) lines[p] += 32'(queued_q[p][c]);
    end
    assign req_valid[p] = stim_i[4*p] && (IdRule ? !held_q[p][new_id[p]] : lines[p] < NumIds);
    always_comb begin
      req[p] = '0;
      req[p].pc = PC_W'(stim_i[4*p+1] % NUM_PCS);
      req[p].port = PORT_W'(p);
      req[p].write = write;
      req[p].tag = write ? TAG_W'(stim_i[12+2*p+:2]) : TAG_W'(index);
      req[p].wdb_idx = write ? WDB_W'(index) : '0;
      req[p].addr = pc_addr_t'(serial_q[p]);
    end
    assign taken[p] = req_valid[p] && req_ready[p];
  end

  // Return a credit only for a descriptor that the PC holds, at most one of each kind per cycle
  for (genvar c = 0; c < NUM_PCS; c++) begin : g_credit
    assign host_credit[c] = stim_i[16+2*c] && host_out_q[c] != '0;
    assign wr_credit[c]   = stim_i[17+2*c] && wr_out_q[c] != '0;
  end

  // Return pools flag every port with a beat queued, one cycle after the write, as lk_pc_pool does
  always_comb begin
    avail = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) avail[c][p] = pool_q[c][p] != '0;
    end
  end

  // The popped beat comes back one cycle later with its port
  always_comb begin
    rsp = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) rsp[c].port = pop_port_q[c];
  end

  lk_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PCS  (NUM_PCS),
      .VOQ_DEPTH(VOQ_DEPTH),
      .ITERS    (2),
      .LINE_ID_W(LINE_ID_W)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_ready_o      (req_ready),
      .wdb_rd_valid_o   (),
      .wdb_rd_idx_o     (),
      .wdb_rd_data_i    ('0),
      .wr_accept_valid_o(),
      .wr_accept_tag_o  (),
      .rsp_valid_o      (),
      .rsp_o            (),
      .pc_req_valid_o   (pc_req_valid),
      .pc_req_o         (pc_req),
      .pc_wdata_valid_o (pc_wdata_valid),
      .pc_wdata_o       (),
      .pc_host_credit_i (host_credit),
      .pc_wr_credit_i   (wr_credit),
      .pc_rsp_avail_i   (avail),
      .pc_rsp_pop_o     (pop),
      .pc_rsp_pop_port_o(pop_port),
      .pc_rsp_valid_i   (rsp_valid_q),
      .pc_rsp_i         (rsp)
  );

  // Read the VOQ fill, the refill in flight and the spilled lines of each port and PC
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_fill
    assign voq_count[p] = u_dut.voq_count[p];
    assign refill[p]    = u_dut.refill[p];
    assign spilled[p]   = u_dut.g_port_in[p].u_spill.count_q;
  end

  // Track each port's requests per PC in the order taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      serial_q <= '0;
      queued_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (taken[p]) serial_q[p] <= serial_q[p] + 1'b1;
        for (int unsigned c = 0; c < NUM_PCS; c++) begin
          queued_q[p][c] <= queued_q[p][c] + QueueW'(taken[p] && req[p].pc == PC_W'(c))
              - QueueW'(pc_req_valid[c] && pc_req[c].port == PORT_W'(p));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        logic delivered;
        delivered = pc_req_valid[c] && pc_req[c].port == PORT_W'(p);
        if (delivered) begin
          for (int unsigned entry = 0; entry + 1 < QueueDepth; entry++) begin
            order_q[p][c][entry] <= order_q[p][c][entry+1];
          end
        end
        if (taken[p] && req[p].pc == PC_W'(c)) begin
          order_q[p][c][queued_q[p][c]-QueueW'(delivered)] <= '{
              id: new_id[p],
              serial: serial_q[p]
          };
        end
      end
    end
  end

  // The switch takes requests from the first clock edge out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Name each delivered line by its write flag and buffer entry
  for (genvar c = 0; c < NUM_PCS; c++) begin : g_out_id
    assign out_id[c] = {
      pc_req[c].write, pc_req[c].write ? IndexW'(pc_req[c].wdb_idx) : IndexW'(pc_req[c].tag)
    };
  end

  // Hold each line's ID from its request until it reaches its PC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned id = 0; id < NumIds; id++) begin
          logic freed;
          freed = 1'b0;
          for (int unsigned c = 0; c < NUM_PCS; c++) begin
            freed = freed || (pc_req_valid[c] && pc_req[c].port == PORT_W'(p) &&
                              out_id[c] == line_id_t'(id));
          end
          if (taken[p] && new_id[p] == line_id_t'(id)) held_q[p][id] <= 1'b1;
          else if (freed) held_q[p][id] <= 1'b0;
        end
      end
    end
  end

  // Count the cycles that the oldest line of each port and PC waits while the PC has both credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned c = 0; c < NUM_PCS; c++) begin
          if (queued_q[p][c] == '0 || (pc_req_valid[c] && pc_req[c].port == PORT_W'(p))) begin
            wait_q[p][c] <= '0;
          end else if (u_dut.host_ok_q[c] && u_dut.wr_ok_q[c]) begin
            wait_q[p][c] <= wait_q[p][c] + 1'b1;
          end
        end
      end
    end
  end

  // Count descriptors that each PC holds against its credits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_out_q  <= '0;
      wr_out_q    <= '0;
      wdata_due_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        host_out_q[c] <= host_out_q[c] + HostW'(pc_req_valid[c]) - HostW'(host_credit[c]);
        wr_out_q[c] <= wr_out_q[c] + WrW'(pc_req_valid[c] && pc_req[c].write) - WrW'(wr_credit[c]);
        wdata_due_q[c] <= pc_req_valid[c] && pc_req[c].write;
      end
    end
  end

  // Write beats to the pools, at most one per PC and cycle, and take the pops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_q      <= '0;
      starve_q    <= '0;
      rsp_valid_q <= '0;
      pop_port_q  <= '0;
    end else begin
      rsp_valid_q <= pop;
      pop_port_q  <= pop_port;
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          logic written;
          logic popped;
          written = stim_i[32+4*c] && (stim_i[33+4*c] % NUM_PORTS) == p && pool_q[c][p] != PoolW'(PoolMax);
          popped = pop[c] && pop_port[c] == PORT_W'(p);
          pool_q[c][p]   <= pool_q[c][p] + PoolW'(written) - PoolW'(popped);
          starve_q[c][p] <= (pool_q[c][p] != '0 && !popped) ? starve_q[c][p] + 1'b1 : '0;
        end
      end
    end
  end

  assign reach_o = {
    24'hffffff,
    pop[0] && pop[1],
    |(wdata_due_q & ~pc_req_valid),
    taken[0] && req[0].pc == PC_W'(1) && 32'(queued_q[0][0]) > VOQ_DEPTH,
    queued_q[0][0] == QueueW'(QueueDepth),
    pc_req_valid[0] && 32'(queued_q[pc_req[0].port][0]) > VOQ_DEPTH,
    host_out_q[0] == HostW'(HostCredits),
    wr_out_q[1] == WrW'(HOST_WR_SLOTS),
    pc_req_valid[0] && pc_req_valid[1]
  };


`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
`ifdef FV_XBAR_SPILL
    // Order, ID and progress of each port's lines
    if (rst_ni) begin
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        logic [PORT_W-1:0] port;
        port = pc_req[c].port;
        assert (!pc_req_valid[c] || pc_req[c].addr == pc_addr_t'(order_q[port][c][0].serial));
        assert (!pc_req_valid[c] || out_id[c] == order_q[port][c][0].id);
        assert (!pc_req_valid[c] || held_q[port][out_id[c]]);
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned c = 0; c < NUM_PCS; c++) begin
          assert (wait_q[p][c] < ProgressW'(ProgressLimit));
        end
      end
    end
`else
    // Queues, credits and responses
    if (rst_ni) begin
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        logic [PORT_W-1:0] port;
        port = pc_req[c].port;
        assert (!pc_req_valid[c] || port < PORT_W'(NUM_PORTS));
        assert (!pc_req_valid[c] || queued_q[port][c] != '0);
        assert (!pc_req_valid[c] || pc_req[c].pc == PC_W'(c));
        assert (32'(host_out_q[c]) + 32'(pc_req_valid[c]) <= HostCredits);
        assert (32'(wr_out_q[c]) + 32'(pc_req_valid[c] && pc_req[c].write) <= HOST_WR_SLOTS);
        assert (32'(u_dut.host_credit_q[c]) + 32'(host_out_q[c]) + 32'(pc_req_valid[c]) == HostCredits);
        assert (32'(u_dut.wr_credit_q[c]) + 32'(wr_out_q[c]) + 32'(pc_req_valid[c] && pc_req[c].write)
                == HOST_WR_SLOTS);
        assert (u_dut.host_ok_q[c] == (u_dut.host_credit_q[c] != '0));
        assert (u_dut.wr_ok_q[c] == (u_dut.wr_credit_q[c] != '0));
        assert (pc_wdata_valid[c] == wdata_due_q[c]);
        assert (!pop[c] || pop_port[c] < PORT_W'(NUM_PORTS));
        assert (!pop[c] || pool_q[c][pop_port[c]] != '0);
        for (int unsigned other = c + 1; other < NUM_PCS; other++) begin
          assert (!(pop[c] && pop[other] && pop_port[c] == pop_port[other]));
        end
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          assert (starve_q[c][p] < StarveW'(StarveLimit));
        end
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        assert (req_ready[p] == active_q);
        for (int unsigned c = 0; c < NUM_PCS; c++) begin
          assert (queued_q[p][c] <= QueueW'(QueueDepth));
          assert (32'(voq_count[p][c]) + 32'(refill[p][c]) <= VOQ_DEPTH);
          assert (32'(queued_q[p][c]) == 32'(voq_count[p][c]) + 32'(spilled[p][c]) + 32'(refill[p][c])
                  + 32'(pc_req_valid[c] && pc_req[c].port == PORT_W'(p)));
        end
      end
    end
`endif
  end
`else
  for (genvar c = 0; c < NUM_PCS; c++) begin : g_check_pc
    logic [PORT_W-1:0] port;
    assign port = pc_req[c].port;

    DescriptorFromPort :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pc_req_valid[c] |-> port < PORT_W'(NUM_PORTS));
    DescriptorQueued :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pc_req_valid[c] |-> queued_q[port][c] != '0);
    DescriptorInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pc_req_valid[c] |-> pc_req[c].addr == pc_addr_t'(order_q[port][c][0].serial));
    DescriptorIdInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pc_req_valid[c] |-> out_id[c] == order_q[port][c][0].id);
    DescriptorIdHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pc_req_valid[c] |-> held_q[port][out_id[c]]);
    DescriptorToOwnPc :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pc_req_valid[c] |-> pc_req[c].pc == PC_W'(c));
    HostCreditsHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(host_out_q[c]) + 32'(pc_req_valid[c]) <= HostCredits);
    WriteCreditsHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(wr_out_q[c]) + 32'(pc_req_valid[c] && pc_req[c].write) <= HOST_WR_SLOTS);
    HostCreditKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(u_dut.host_credit_q[c]) + 32'(host_out_q[c]) + 32'(pc_req_valid[c]) == HostCredits);
    WriteCreditKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(u_dut.wr_credit_q[c]) + 32'(wr_out_q[c]) + 32'(pc_req_valid[c] && pc_req[c].write)
        == HOST_WR_SLOTS);
    HostFlagExact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.host_ok_q[c] == (u_dut.host_credit_q[c] != '0));
    WriteFlagExact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.wr_ok_q[c] == (u_dut.wr_credit_q[c] != '0));
    WriteDataFollows :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pc_wdata_valid[c] == wdata_due_q[c]);
    PopInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop[c] |-> pop_port[c] < PORT_W'(NUM_PORTS));
    PopHasBeat :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pop[c] |-> pool_q[c][pop_port[c]] != '0);
    for (genvar other = c + 1; other < NUM_PCS; other++) begin : g_other
      PopPortsDiffer :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pop[c] && pop[other] |-> pop_port[c] != pop_port[other]);
    end
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      NoStarvation :
      assert property (@(posedge clk_i) disable iff (!rst_ni) starve_q[c][p] < StarveW'(StarveLimit));
      QueueBound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) queued_q[p][c] <= QueueW'(QueueDepth));
      VoqBound :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(voq_count[p][c]) + 32'(refill[p][c]) <= VOQ_DEPTH);
      LinesKept :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(queued_q[p][c]) == 32'(voq_count[p][c]) + 32'(spilled[p][c]) + 32'(refill[p][c])
          + 32'(pc_req_valid[c] && pc_req[c].port == PORT_W'(p)));
      LineProgress :
      assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[p][c] < ProgressW'(ProgressLimit));
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_check_port
    AlwaysReady :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_ready[p] == active_q);
  end
`endif
endmodule
