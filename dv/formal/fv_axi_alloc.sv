// Formal harness of lk_axi_alloc
module fv_axi_alloc #(
    parameter int unsigned DEPTH = 8
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] reach_o
);
  localparam int unsigned IdxW = $clog2(DEPTH);

  typedef logic [DEPTH-1:0] vec_t;

  logic            alloc;
  vec_t            free;
  logic            avail;
  logic [IdxW-1:0] idx;
  vec_t            used;
  logic            empty;

  vec_t            held_q;
  logic            starved_q;
  logic            idle_q;

  // Take an entry only while one is offered, and free only entries held since an earlier cycle, as
  // the AXI port's tables and buffers do
  assign alloc = stim_i[0] && avail;
  assign free  = stim_i[1] ? stim_i[2+:DEPTH] & held_q : '0;

  lk_axi_alloc #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(alloc),
      .free_i (free),
      .avail_o(avail),
      .idx_o  (idx),
      .used_o (used),
      .empty_o(empty)
  );

  // Mark each entry from its allocation to its free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q    <= '0;
      starved_q <= 1'b0;
      idle_q    <= 1'b0;
    end else begin
      held_q    <= (held_q & ~free) | (alloc ? vec_t'(1) << idx : '0);
      starved_q <= (held_q != '1) && !avail;
      idle_q    <= (held_q == '0) && !empty;
    end
  end

  assign reach_o = {
    27'h7ffffff, alloc && (free != '0), $countones(free) > 1, held_q == '1, alloc, empty
  };

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assert (!avail || !held_q[idx]);
      assert (used == held_q);
      assert (!avail || held_q != '1);
      assert (!(starved_q && (held_q != '1) && !avail));
      assert (!empty || held_q == '0);
      assert (!(idle_q && (held_q == '0) && !empty));
    end
  end
`else
  OfferIsFree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail |-> !held_q[idx]);
  UsedExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used == held_q);
  NoFalseAvail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail |-> held_q != '1);
  FreedReturns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) starved_q && (held_q != '1) |-> avail);
  EmptyExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> held_q == '0);
  IdleReturns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_q && (held_q == '0) |-> empty);
`endif
endmodule
