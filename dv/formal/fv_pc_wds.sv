// Formal harness of lk_pc_wds
module fv_pc_wds
  import lk_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] reach_o
);
  localparam int unsigned FwdDepth = POOL_DEPTH;
  localparam int unsigned UseW = $clog2(FwdDepth + 1);
  localparam int unsigned SerialW = TAG_W;

  typedef logic [WDS_DEPTH-1:0] slot_vec_t;
  typedef logic [WDS_W-1:0] slot_t;
  typedef logic [SerialW-1:0] serial_t;

  logic                                     alloc;
  slot_t                                    alloc_slot;
  logic                                     alloc_ok;
  logic                                     write;
  slot_t                                    write_slot;
  col_cmd_t                                 col_cmd;
  col_info_t                                col_info;
  logic                                     fwd_valid;
  logic      [        PORT_W-1:0]           fwd_port;
  logic      [         TAG_W-1:0]           fwd_tag;
  logic                                     wr_credit;
  logic                                     empty;

  slot_t                                    cmd_slot;
  logic                                     cmd_legal;
  logic                                     issue;
  logic                                     forward;
  slot_t                                    fwd_slot;
  logic                                     late_release;
  logic      [          UseW-1:0]           cmd_uses;
  slot_vec_t                                owned;

  slot_vec_t                                owned_q;
  slot_vec_t                                issued_q;
  logic      [     WDS_DEPTH-1:0][UseW-1:0] uses_q;
  slot_t     [(1 << SerialW)-1:0]           serial_slot_q;
  serial_t                                  pushed_q;
  serial_t                                  popped_q;
  logic      [          UseW-1:0]           queued_q;
  logic                                     credit_due_q;

  // Slot of the forward that leaves this cycle, and whether it was the last use of an issued slot.
  // The forward left the queue a cycle before it shows, so the uses seen by a command leave it out.
  assign fwd_slot     = serial_slot_q[fwd_tag];
  assign late_release = fwd_valid && issued_q[fwd_slot] && uses_q[fwd_slot] == UseW'(1);
  assign owned        = owned_q & ~(late_release ? slot_vec_t'(1) << fwd_slot : '0);
  assign cmd_uses     = uses_q[cmd_slot] - UseW'(fwd_valid && fwd_slot == cmd_slot);

  // Allocate only while a slot is offered, and write only owned slots whose write has not issued, as
  // the host input does
  assign alloc        = stim_i[0] && alloc_ok;
  assign write_slot   = stim_i[5:1];
  assign write        = stim_i[6] && owned[write_slot] && !issued_q[write_slot];

  // Issue a host write or queue a forward only from an owned slot before its write issues, once per
  // slot for the write, and queue a forward only while it holds a pool credit
  assign cmd_slot     = stim_i[11:7];
  assign cmd_legal    = owned[cmd_slot] && !issued_q[cmd_slot];
  assign issue        = stim_i[12] && cmd_legal;
  assign forward      = !issue && stim_i[13] && cmd_legal && queued_q < UseW'(FwdDepth);

  always_comb begin
    col_cmd = '0;
    col_info = '0;
    col_info.buf_idx = MERGE_W'(cmd_slot);
    col_info.port = stim_i[16:14];
    col_info.tag = pushed_q;
    if (issue) begin
      col_cmd.cmd   = stim_i[17] ? COL_WRA : COL_WR;
      col_info.kind = stim_i[18] ? REQ_HOST_RMW : REQ_HOST_WR;
    end else if (forward) begin
      col_cmd.cmd   = COL_NOP;
      col_info.kind = REQ_FORWARD;
    end else begin
      col_cmd.cmd   = stim_i[19] ? COL_RD : COL_NOP;
      col_info.kind = REQ_HOST_RD;
    end
  end

  lk_pc_wds u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .alloc_i         (alloc),
      .alloc_slot_o    (alloc_slot),
      .alloc_ok_o      (alloc_ok),
      .wr_valid_i      (write),
      .wr_slot_i       (write_slot),
      .wr_data_i       ('0),
      .col_cmd_i       (col_cmd),
      .col_info_i      (col_info),
      .rdata_o         (),
      .pool_busy_next_i(stim_i[20]),
      .fwd_valid_o     (fwd_valid),
      .fwd_port_o      (fwd_port),
      .fwd_tag_o       (fwd_tag),
      .fwd_data_o      (),
      .wr_credit_o     (wr_credit),
      .empty_o         (empty)
  );

  // Follow each slot from allocation through its forwards and its write to its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q      <= '0;
      issued_q     <= '0;
      uses_q       <= '0;
      pushed_q     <= '0;
      popped_q     <= '0;
      queued_q     <= '0;
      credit_due_q <= 1'b0;
    end else begin
      slot_vec_t owned_next;
      slot_vec_t issued_next;
      owned_next  = owned;
      issued_next = issued_q;
      if (late_release) issued_next[fwd_slot] = 1'b0;
      if (issue) begin
        if (cmd_uses == '0) owned_next[cmd_slot] = 1'b0;
        else issued_next[cmd_slot] = 1'b1;
      end
      if (alloc) owned_next[alloc_slot] = 1'b1;
      owned_q      <= owned_next;
      issued_q     <= issued_next;
      credit_due_q <= issue && cmd_uses == '0;
      for (int unsigned slot = 0; slot < WDS_DEPTH; slot++) begin
        uses_q[slot] <= uses_q[slot] + UseW'(forward && cmd_slot == slot_t'(slot))
            - UseW'(fwd_valid && fwd_slot == slot_t'(slot));
      end
      queued_q <= queued_q + UseW'(forward) - UseW'(fwd_valid);
      if (forward) pushed_q <= pushed_q + 1'b1;
      if (fwd_valid) popped_q <= popped_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (forward) serial_slot_q[pushed_q] <= cmd_slot;
  end

  assign reach_o = {
    26'h3ffffff,
    wr_credit && fwd_valid,
    owned_q == '1,
    queued_q > UseW'(2),
    issue && cmd_uses != '0,
    fwd_valid,
    wr_credit
  };

  // Internal state that closes the induction: the store's flags, use counts and forward queue against
  // the shadow, with a forward counted out of the queue once it has been read
  slot_vec_t issued;
  logic [WDS_DEPTH-1:0][UseW-1:0] live_uses;
  logic [FwdDepth-1:0] entry_ok;
  logic [WDS_DEPTH-1:0][UseW-1:0] queued_uses;

  always_comb begin
    issued = issued_q & ~(late_release ? slot_vec_t'(1) << fwd_slot : '0);
    for (int unsigned slot = 0; slot < WDS_DEPTH; slot++) begin
      live_uses[slot] = uses_q[slot] - UseW'(fwd_valid && fwd_slot == slot_t'(slot));
    end
    for (int unsigned entry = 0; entry < FwdDepth; entry++) begin
      logic [$clog2(FwdDepth)-1:0] index;
      serial_t serial;
      index = u_dut.fwd_rptr_q + $clog2(FwdDepth)'(entry);
      serial = popped_q + serial_t'(fwd_valid) + serial_t'(entry);
      entry_ok[entry] = 32'(u_dut.fwd_count_q) <= entry ||
          (u_dut.fwd_q[index].tag == TAG_W'(serial) && u_dut.fwd_q[index].slot == serial_slot_q[serial]);
    end

    // Count the queued forwards of each slot
    queued_uses = '0;
    for (int unsigned entry = 0; entry < FwdDepth; entry++) begin
      serial_t serial;
      serial = popped_q + serial_t'(fwd_valid) + serial_t'(entry);
      if (32'(u_dut.fwd_count_q) > entry) queued_uses[serial_slot_q[serial]] += 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assert (!alloc || !owned[alloc_slot]);
      assert (alloc_ok == (owned != '1));
      assert (wr_credit == (credit_due_q || late_release));
      assert (!fwd_valid || queued_q != '0);
      assert (!fwd_valid || fwd_tag == TAG_W'(popped_q));
      assert (empty == (queued_q == UseW'(fwd_valid)));
      assert (u_dut.free_q == ~owned);
`ifdef FV_INVARIANTS
      assert (u_dut.defer_q == issued);
      assert ((issued & ~owned) == '0);
      assert (u_dut.uses_q == live_uses);
      assert (u_dut.fwd_count_q == queued_q - UseW'(fwd_valid));
      assert (u_dut.fwd_wptr_q == u_dut.fwd_rptr_q + $clog2(FwdDepth)'(u_dut.fwd_count_q));
      assert (pushed_q == popped_q + serial_t'(queued_q));
      assert (queued_q <= UseW'(FwdDepth));
      assert (entry_ok == '1);
      assert (live_uses == queued_uses);
      assert (!fwd_valid || uses_q[fwd_slot] != '0);
`endif
    end
  end
`else
  AllocFreeSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !owned[alloc_slot]);
  OfferExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ok == (owned != '1));
  CreditOnRelease :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_credit == (credit_due_q || late_release));
  ForwardQueued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid |-> queued_q != '0);
  ForwardInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid |-> fwd_tag == TAG_W'(popped_q));
  EmptyExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (queued_q == UseW'(fwd_valid)));
  SlotsKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.free_q == ~owned);
  DeferKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.defer_q == issued);
  IssuedOwned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (issued & ~owned) == '0);
  UsesKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.uses_q == live_uses);
  QueueCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.fwd_count_q == queued_q - UseW'(fwd_valid));
  QueuePointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.fwd_wptr_q == u_dut.fwd_rptr_q + $clog2(
      FwdDepth
  )'(u_dut.fwd_count_q));
  SerialCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pushed_q == popped_q + serial_t'(queued_q));
  QueueBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queued_q <= UseW'(FwdDepth));
  QueueContents :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_ok == '1);
  UsesQueued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_uses == queued_uses);
  ShownUse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_valid |-> uses_q[fwd_slot] != '0);
`endif
endmodule
