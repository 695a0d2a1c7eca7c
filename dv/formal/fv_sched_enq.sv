// Formal harness of lk_sched_enq
module fv_sched_enq
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] stim_i,
    output logic [31:0] reach_o
);
  localparam int unsigned CountW = ENTRY_W + 1;
  localparam int unsigned LoanSlots = 8;

  typedef enum logic [1:0] {
    CLASS_HOST_RD = 2'd0,
    CLASS_HOST_WR = 2'd1,
    CLASS_CB      = 2'd2,
    CLASS_MAINT   = 2'd3
  } class_e;

  typedef logic [SCHED_DEPTH-1:0] vec_t;

  logic                         host_valid;
  sched_req_t                   host_req;
  logic                         host_ready;
  logic                         cb_valid;
  sched_req_t                   cb_req;
  logic                         cb_ready;
  logic                         maint_valid;
  sched_req_t                   maint_req;
  logic                         maint_ready;
  complete_t  [            1:0] complete;
  req_kind_e  [            1:0] complete_kind;
  logic                         alloc;
  logic       [    ENTRY_W-1:0] alloc_idx;
  sched_req_t                   alloc_req;
  logic       [    ENTRY_W-1:0] alloc_rank;
  logic       [            1:0] host_free;

  logic                         host_fire;
  logic                         cb_fire;
  logic                         maint_fire;
  class_e                       alloc_class;

  vec_t                         held_q;
  class_e     [SCHED_DEPTH-1:0] class_q;
  logic       [     CountW-1:0] host_count;
  logic       [     CountW-1:0] host_wr_count;
  logic       [     CountW-1:0] cb_count;
  logic       [     CountW-1:0] maint_count;
  logic       [     CountW-1:0] held_count;
  logic       [     CountW-1:0] owed_q;
  logic       [     CountW-1:0] kept;
  logic       [     CountW-1:0] lent;
  logic                         return_due_q;
  logic       [     CountW-1:0] kept_before_q;

  // Each source offers only its own kinds, as the host input, the check-column cache and the
  // maintenance units do. A host write comes only while fewer than HOST_WR_SLOTS are held, because the
  // switch's write credits stop it otherwise.
  function automatic req_kind_e host_kind(input logic [1:0] pick);
    case (pick)
      2'd1: return REQ_HOST_WR;
      2'd2: return REQ_HOST_RMW;
      default: return REQ_HOST_RD;
    endcase
  endfunction

  function automatic req_kind_e maint_kind(input logic [2:0] pick);
    case (pick)
      3'd1: return REQ_MIGRATE;
      3'd2: return REQ_MAINT_RD;
      3'd3: return REQ_MAINT_WR;
      3'd4: return REQ_RAW_RD;
      3'd5: return REQ_RAW_WR;
      default: return REQ_SCRUB;
    endcase
  endfunction

  function automatic req_kind_e class_kind(input class_e cls);
    case (cls)
      CLASS_HOST_WR: return REQ_HOST_WR;
      CLASS_CB: return REQ_CB_WB;
      CLASS_MAINT: return REQ_SCRUB;
      default: return REQ_HOST_RD;
    endcase
  endfunction

  assign host_valid = stim_i[0];
  assign cb_valid = stim_i[1];
  assign maint_valid = stim_i[2];

  always_comb begin
    host_req = '0;
    cb_req = '0;
    maint_req = '0;
    host_req.kind = host_kind(host_wr_count < CountW'(HOST_WR_SLOTS) ? stim_i[4:3] : 2'd0);
    cb_req.kind = stim_i[5] ? REQ_CB_WB : REQ_CB_FILL;
    maint_req.kind = maint_kind(stim_i[8:6]);
  end

  // Complete no more entries of a class than its count holds. Every reachable state counts each held
  // entry, so this only keeps the induction from starting in a state whose counts would wrap.
  function automatic logic may_complete(input class_e cls, input logic [CountW-1:0] host,
                                        input logic [CountW-1:0] host_wr, input logic [CountW-1:0] cb,
                                        input logic [CountW-1:0] maint);
    case (cls)
      CLASS_HOST_RD: return host > host_wr;
      CLASS_HOST_WR: return host_wr != '0 && host != '0;
      CLASS_CB: return cb != '0;
      default: return maint != '0;
    endcase
  endfunction

  // Complete only entries that are held, two different ones at most, each with the kind it was given
  always_comb begin
    class_e first;
    first = class_q[stim_i[16+:ENTRY_W]];
    complete[0].idx = stim_i[16+:ENTRY_W];
    complete[1].idx = stim_i[24+:ENTRY_W];
    complete[0].valid = stim_i[9] && held_q[complete[0].idx] &&
        may_complete(first, host_count, host_wr_count, cb_count, maint_count);
    complete[1].valid = stim_i[10] && held_q[complete[1].idx] &&
        !(complete[0].valid && complete[0].idx == complete[1].idx) &&
        may_complete(class_q[complete[1].idx],
                     host_count - CountW'(complete[0].valid && first inside {CLASS_HOST_RD, CLASS_HOST_WR}),
                     host_wr_count - CountW'(complete[0].valid && first == CLASS_HOST_WR),
                     cb_count - CountW'(complete[0].valid && first == CLASS_CB),
                     maint_count - CountW'(complete[0].valid && first == CLASS_MAINT));
    complete_kind[0] = class_kind(class_q[complete[0].idx]);
    complete_kind[1] = class_kind(class_q[complete[1].idx]);
  end

  lk_sched_enq #(
      .CB_LOAN_SLOTS(LoanSlots)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .maint_age_cap_i(stim_i[32+:AGE_W]),
      .host_valid_i   (host_valid),
      .host_req_i     (host_req),
      .host_ready_o   (host_ready),
      .cb_valid_i     (cb_valid),
      .cb_req_i       (cb_req),
      .cb_ready_o     (cb_ready),
      .maint_valid_i  (maint_valid),
      .maint_req_i    (maint_req),
      .maint_ready_o  (maint_ready),
      .valid_i        (held_q),
      .complete_i     (complete),
      .complete_kind_i(complete_kind),
      .alloc_o        (alloc),
      .alloc_idx_o    (alloc_idx),
      .alloc_req_o    (alloc_req),
      .alloc_rank_o   (alloc_rank),
      .host_free_o    (host_free)
  );

  assign host_fire = host_valid && host_ready;
  assign cb_fire = cb_valid && cb_ready;
  assign maint_fire = maint_valid && maint_ready;

  always_comb begin
    alloc_class = CLASS_MAINT;
    if (host_fire) alloc_class = kind_wds(host_req.kind) ? CLASS_HOST_WR : CLASS_HOST_RD;
    else if (cb_fire) alloc_class = CLASS_CB;
  end

  // Hold each entry with its class from allocation to completion, as the entries do
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      vec_t done;
      done = '0;
      for (int unsigned k = 0; k < 2; k++) begin
        if (complete[k].valid) done[complete[k].idx] = 1'b1;
      end
      held_q <= (held_q & ~done) | (alloc ? vec_t'(1) << alloc_idx : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) class_q[alloc_idx] <= alloc_class;
  end

  // Count the host credits not yet returned, and the check-column entries beyond the reserve
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q        <= '0;
      return_due_q  <= 1'b0;
      kept_before_q <= '0;
    end else begin
      logic [1:0] host_done;
      host_done = 2'(complete[0].valid && class_q[complete[0].idx] inside {CLASS_HOST_RD, CLASS_HOST_WR})
          + 2'(complete[1].valid && class_q[complete[1].idx] inside {CLASS_HOST_RD, CLASS_HOST_WR});
      owed_q        <= owed_q + CountW'(host_done) - CountW'(host_free);
      return_due_q  <= !cb_valid && kept > lent && host_done != 2'd2;
      kept_before_q <= kept;
    end
  end

  assign kept = owed_q - CountW'(host_free);

  assign lent = cb_count > CountW'(CB_SLOTS) ? cb_count - CountW'(CB_SLOTS) : '0;

  // Count the held entries of each class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_count    <= '0;
      host_wr_count <= '0;
      cb_count      <= '0;
      maint_count   <= '0;
      held_count    <= '0;
    end else begin
      logic [3:0][CountW-1:0] done;
      done = '0;
      for (int unsigned k = 0; k < 2; k++) begin
        if (complete[k].valid) done[class_q[complete[k].idx]] += 1'b1;
      end
      host_count <= host_count + CountW'(host_fire) - done[CLASS_HOST_RD] - done[CLASS_HOST_WR];
      host_wr_count <= host_wr_count + CountW'(host_fire && alloc_class == CLASS_HOST_WR)
          - done[CLASS_HOST_WR];
      cb_count <= cb_count + CountW'(cb_fire) - done[CLASS_CB];
      maint_count <= maint_count + CountW'(maint_fire) - done[CLASS_MAINT];
      held_count <= held_count + CountW'(alloc) - CountW'(complete[0].valid) - CountW'(complete[1].valid);
    end
  end

  assign reach_o = {
    25'h1ffffff,
    host_free == 2'd2,
    complete[0].valid && complete[1].valid,
    maint_count == CountW'(MAINT_SLOTS),
    lent == CountW'(LoanSlots),
    host_wr_count == CountW'(HOST_WR_SLOTS),
    held_q == '1,
    alloc && (complete[0].valid || complete[1].valid)
  };

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assert (!alloc || !held_q[alloc_idx]);
      assert (alloc == (host_fire || cb_fire || maint_fire));
      assert (32'(host_fire) + 32'(cb_fire) + 32'(maint_fire) <= 1);
      assert (!alloc || alloc_req.kind == (host_fire ? host_req.kind : cb_fire ? cb_req.kind : maint_req.kind));
      assert (!host_fire || 32'(host_count) + 32'(lent) < HOST_SLOTS);
      assert (!cb_fire || cb_count < CountW'(CB_SLOTS) || (lent < kept && 32'(host_count) + 32'(lent) < HOST_SLOTS));
      assert (lent <= kept);
      assert (kept <= CountW'(LoanSlots));
      assert (32'(host_count) + 32'(lent) <= HOST_SLOTS);
      assert (32'(host_count) + 32'(cb_count) <= HOST_SLOTS + CB_SLOTS);
      assert (!return_due_q || 32'(kept) + 1 == 32'(kept_before_q));
      assert (!maint_fire || maint_count < CountW'(MAINT_SLOTS));
      assert (u_dut.host_cnt_q == host_count);
      assert (u_dut.host_wr_cnt_q == host_wr_count);
      assert (u_dut.cb_cnt_q == cb_count);
      assert (u_dut.maint_cnt_q == maint_count);
      assert (alloc_rank == held_count[ENTRY_W-1:0]);
      assert (kept == u_dut.held_credit_q);
    end
  end
`else
  AllocFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> !held_q[alloc_idx]);
  AllocFromFire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc == (host_fire || cb_fire || maint_fire));
  OneFire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {host_fire, cb_fire, maint_fire}
  ));
  AllocKind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc |-> alloc_req.kind == (host_fire ? host_req.kind : cb_fire ? cb_req.kind : maint_req.kind));
  HostShare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_fire |-> 32'(host_count) + 32'(lent) < HOST_SLOTS);
  CbShare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cb_fire |-> cb_count < CountW'(CB_SLOTS) || (lent < kept && 32'(host_count) + 32'(lent) < HOST_SLOTS));
  LoanBacked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lent <= kept);
  KeptLimit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept <= CountW'(LoanSlots));
  SharedPool :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(host_count) + 32'(lent) <= HOST_SLOTS);
  MaintRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(host_count) + 32'(cb_count) <= HOST_SLOTS + CB_SLOTS);
  SpareReturned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) return_due_q |-> 32'(kept) + 1 == 32'(kept_before_q));
  MaintShare :
  assert property (@(posedge clk_i) disable iff (!rst_ni) maint_fire |-> maint_count < CountW'(MAINT_SLOTS));
  HostCountKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.host_cnt_q == host_count);
  HostWriteCountKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.host_wr_cnt_q == host_wr_count);
  CbCountKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.cb_cnt_q == cb_count);
  MaintCountKept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.maint_cnt_q == maint_count);
  RankIsCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_rank == held_count[ENTRY_W-1:0]);
  KeptCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept == u_dut.held_credit_q);
`endif
endmodule
