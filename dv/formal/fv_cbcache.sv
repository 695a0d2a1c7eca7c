// Formal harness of lk_cbcache
module fv_cbcache
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [95:0] stim_i,
    output logic [31:0] reach_o
);
  localparam int unsigned TotalW = $clog2(SCHED_DEPTH + 1);

  typedef logic [CB_LINES-1:0] line_vec_t;

  logic                                                 lookup_valid;
  pc_addr_t                                             lookup_addr;
  slot_class_t                                          lookup_class;
  logic                                                 lookup_nofill;
  logic                                                 lookup_ready;
  cb_line_t                                             lookup_line;
  logic                                                 lookup_hit;
  logic                                                 lookup_fire;
  logic                                                 inval_valid;
  logic        [         ROW_W-1:0]                     inval_row;
  slot_class_t                                          inval_class;
  logic                                                 inval_ready;
  logic        [      CB_LINES-1:0]                     write_ok;
  logic                                                 fill_issue_valid;
  cb_line_t                                             fill_issue_line;
  logic                                                 fill_valid;
  cb_line_t                                             fill_line;
  logic                                                 access_valid;
  logic                                                 access_write;
  cb_line_t                                             access_line;
  logic                                                 wb_read_valid;
  cb_line_t                                             wb_read_line;
  logic        [CB_UNPIN_PORTS-1:0]                     unpin_valid;
  cb_line_t    [CB_UNPIN_PORTS-1:0]                     unpin_line;

  logic                                                 lookup_wait_q;
  pc_addr_t                                             lookup_addr_q;
  slot_class_t                                          lookup_class_q;
  logic                                                 lookup_nofill_q;
  logic                                                 inval_wait_q;
  logic        [         ROW_W-1:0]                     inval_row_q;
  slot_class_t                                          inval_class_q;

  cb_pin_t     [      CB_LINES-1:0]                     held_q;
  cb_pin_t     [      CB_LINES-1:0]                     pending;
  cb_pin_t     [      CB_LINES-1:0]                     pins;
  logic        [   CB_FILL_LAG-1:0][CB_UNPIN_PORTS-1:0] unpin_valid_q;
  cb_line_t    [   CB_FILL_LAG-1:0][CB_UNPIN_PORTS-1:0] unpin_line_q;
  logic        [        TotalW-1:0]                     total_q;
  cb_pin_t     [      CB_LINES-1:0]                     left;

  // Lowest line of a set
  function automatic cb_line_t lowest_line(input line_vec_t lines);
    cb_line_t pick;
    pick = '0;
    for (int line = CB_LINES - 1; line >= 0; line--) begin
      if (lines[line]) pick = cb_line_t'(line);
    end
    return pick;
  endfunction

  // Spread lookups over eight addresses in each of two sets, so that ways run short. The class is a
  // function of the address, as a region's check columns have one class.
  function automatic pc_addr_t spread_addr(input logic [2:0] pick, input logic set_bit);
    logic [$bits(pc_addr_t)-1:0] bits;
    bits = '0;
    bits[2:0] = pick;
    bits[6:4] = pick ^ {2'b00, set_bit};
    bits[10] = pick[2];
    bits[14] = pick[2];
    return pc_addr_t'(bits);
  endfunction

  function automatic slot_class_t addr_class(input logic [2:0] pick);
    return (pick[1:0] == 2'd0) ? 2'd1 : pick[1:0];
  endfunction

  // Hold a lookup and an invalidate until they are taken, with the same address, as the scheduler
  // does. A lookup starts only while the scheduler has an entry without a pin.
  always_comb begin
    lookup_valid  = lookup_wait_q || (stim_i[0] && total_q < TotalW'(SCHED_DEPTH));
    lookup_addr   = lookup_wait_q ? lookup_addr_q : spread_addr(stim_i[3:1], stim_i[4]);
    lookup_class  = lookup_wait_q ? lookup_class_q : addr_class(stim_i[3:1]);
    lookup_nofill = lookup_wait_q ? lookup_nofill_q : (stim_i[5] && stim_i[6]);
    inval_valid   = inval_wait_q || (stim_i[7] && stim_i[8]);
    inval_row     = inval_wait_q ? inval_row_q : (stim_i[9] ? ROW_W'(17) : '0);
    inval_class   = inval_wait_q ? inval_class_q : ((stim_i[11:10] == 2'd0) ? 2'd1 : stim_i[11:10]);
  end

  // Issue and return fills only for lines that wait for them, and write back only queued lines. A fill
  // never lands with a slot write, because the two come from different column commands.
  always_comb begin
    line_vec_t fill_waits;
    line_vec_t fill_due;
    line_vec_t pinned;
    for (int unsigned line = 0; line < CB_LINES; line++) begin
      fill_waits[line] = u_dut.valid_q[line] && u_dut.fill_q[line] == CB_FILL_QUEUED;
      fill_due[line]   = u_dut.valid_q[line] && u_dut.fill_q[line] == CB_FILL_ISSUED;
      pinned[line]     = held_q[line] != '0;
    end
    fill_issue_line = stim_i[67] ? lowest_line(fill_waits) : stim_i[17:12];
    fill_issue_valid = stim_i[18] && fill_waits[fill_issue_line];
    fill_line = stim_i[68] ? lowest_line(fill_due) : stim_i[24:19];
    fill_valid = stim_i[25] && fill_due[fill_line] && !u_dut.u_array.land_valid;
    wb_read_line = stim_i[69] ? lowest_line(u_dut.wb_queued_q) : stim_i[31:26];
    wb_read_valid = stim_i[32] && u_dut.wb_queued_q[wb_read_line];

    // Access and unpin only lines that the user holds pinned, and write or unpin only lines whose fill
    // is held, because a user waits for its column's fill
    access_line = stim_i[70] ? lowest_line(pinned) : stim_i[38:33];
    access_valid = stim_i[39] && pinned[access_line];
    access_write = stim_i[40] && write_ok[access_line];
    left = held_q;
    for (int unsigned port = 0; port < CB_UNPIN_PORTS; port++) begin
      line_vec_t ready;
      for (int unsigned line = 0; line < CB_LINES; line++)
      ready[line] = left[line] != '0 && write_ok[line];
      unpin_line[port]  = stim_i[71+port] ? lowest_line(ready) : stim_i[41+7*port+:CB_LINE_W];
      unpin_valid[port] = stim_i[47+7*port] && ready[unpin_line[port]];
      if (unpin_valid[port]) left[unpin_line[port]] -= 1'b1;
    end
  end

  lk_cbcache u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lookup_valid_i    (lookup_valid),
      .lookup_addr_i     (lookup_addr),
      .lookup_class_i    (lookup_class),
      .lookup_nofill_i   (lookup_nofill),
      .lookup_ready_o    (lookup_ready),
      .lookup_line_o     (lookup_line),
      .lookup_hit_o      (lookup_hit),
      .cb_req_valid_o    (),
      .cb_req_o          (),
      .cb_req_ready_i    (stim_i[62]),
      .wb_wait_o         (),
      .inval_valid_i     (inval_valid),
      .inval_row_i       (inval_row),
      .inval_class_i     (inval_class),
      .inval_ready_o     (inval_ready),
      .read_ok_o         (),
      .write_ok_o        (write_ok),
      .fill_issue_valid_i(fill_issue_valid),
      .fill_issue_line_i (fill_issue_line),
      .fill_valid_i      (fill_valid),
      .fill_line_i       (fill_line),
      .fill_retry_i      (stim_i[64]),
      .fill_ue_i         (stim_i[65] && stim_i[66]),
      .fill_data_i       ('0),
      .access_valid_i    (access_valid),
      .access_write_i    (access_write),
      .access_line_i     (access_line),
      .access_slot_i     ('0),
      .access_wdata_i    ('0),
      .access_poison_i   (1'b0),
      .access_held_o     (),
      .access_rdata_o    (),
      .access_poison_o   (),
      .wb_read_valid_i   (wb_read_valid),
      .wb_read_line_i    (wb_read_line),
      .wb_read_data_o    (),
      .unpin_valid_i     (unpin_valid),
      .unpin_line_i      (unpin_line),
      .flush_i           (stim_i[63]),
      .flush_done_o      (),
      .idle_o            ()
  );

  assign lookup_fire = lookup_valid && lookup_ready;

  // Hold the handshakes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_wait_q <= 1'b0;
      inval_wait_q  <= 1'b0;
    end else begin
      lookup_wait_q <= lookup_valid && !lookup_ready;
      inval_wait_q  <= inval_valid && !inval_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_addr_q   <= lookup_addr;
    lookup_class_q  <= lookup_class;
    lookup_nofill_q <= lookup_nofill;
    inval_row_q     <= inval_row;
    inval_class_q   <= inval_class;
  end

  // Count the pins that the user holds, and the unpins still on their way to the line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      total_q       <= '0;
      unpin_valid_q <= '0;
      unpin_line_q  <= '0;
    end else begin
      for (int unsigned line = 0; line < CB_LINES; line++) begin
        cb_pin_t unpins;
        unpins = '0;
        for (int unsigned port = 0; port < CB_UNPIN_PORTS; port++) begin
          unpins += cb_pin_t'(unpin_valid[port] && unpin_line[port] == cb_line_t'(line));
        end
        held_q[line] <= held_q[line] + cb_pin_t'(lookup_fire && lookup_line == cb_line_t'(line)) - unpins;
      end
      total_q <= total_q + TotalW'(lookup_fire) - TotalW'($countones(unpin_valid));
      unpin_valid_q[0] <= unpin_valid;
      unpin_line_q[0] <= unpin_line;
      for (int unsigned stage = 1; stage < CB_FILL_LAG; stage++) begin
        unpin_valid_q[stage] <= unpin_valid_q[stage-1];
        unpin_line_q[stage]  <= unpin_line_q[stage-1];
      end
    end
  end

  always_comb begin
    for (int unsigned line = 0; line < CB_LINES; line++) begin
      pending[line] = '0;
      for (int unsigned stage = 0; stage < CB_FILL_LAG; stage++) begin
        for (int unsigned port = 0; port < CB_UNPIN_PORTS; port++) begin
          pending[line] += cb_pin_t'(unpin_valid_q[stage][port] && unpin_line_q[stage][port] == cb_line_t'(line));
        end
      end
      pins[line] = held_q[line] + pending[line];
    end
  end

  assign reach_o = {
    26'h3ffffff,
    u_dut.inval_fire && |u_dut.inval_match,
    |u_dut.victim_q,
    u_dut.evict,
    lookup_fire && !lookup_hit,
    lookup_fire && lookup_hit,
    |unpin_valid
  };

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assert (!(lookup_fire && !lookup_hit) || pins[lookup_line] == '0);
      for (int unsigned line = 0; line < CB_LINES; line++) begin
        assert (u_dut.pin_q[line] == pins[line]);
        assert (!u_dut.victim_q[line] || pins[line] == '0);
        assert (!(u_dut.inval_fire && u_dut.inval_match[line]) || pins[line] == '0);
        assert (held_q[line] == '0 || u_dut.valid_q[line]);
      end
    end
  end
`else
  AllocUnpinned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_fire && !lookup_hit |-> pins[lookup_line] == '0);
  for (genvar line = 0; line < CB_LINES; line++) begin : g_line
    PinsKept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.pin_q[line] == pins[line]);
    VictimUnpinned :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.victim_q[line] |-> pins[line] == '0);
    InvalUnpinned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.inval_fire && u_dut.inval_match[line] |-> pins[line] == '0);
    PinnedValid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held_q[line] != '0 |-> u_dut.valid_q[line]);
  end
`endif
endmodule
