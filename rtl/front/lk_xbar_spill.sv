// Spill store of one switch port
module lk_xbar_spill
  import lk_pkg::*;
#(
    parameter  int unsigned NUM_PCS   = 8,
    parameter  int unsigned VOQ_DEPTH = 8,
    parameter  int unsigned LINE_ID_W = 1 + TAG_W,
    localparam int unsigned VoqCountW = $clog2(VOQ_DEPTH + 1)
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic      [NUM_PCS-1:0]                append_i,
    input  host_req_t                              line_i,
    input  logic      [NUM_PCS-1:0][VoqCountW-1:0] voq_count_i,
    output logic      [NUM_PCS-1:0]                open_o,
    output logic      [NUM_PCS-1:0]                refill_o,
    output host_req_t                              refill_line_o
);
  `include "lk_assert.svh"

  localparam int unsigned NumIds = 1 << LINE_ID_W;
  localparam int unsigned IndexW = LINE_ID_W - 1;
  localparam int unsigned ListCountW = $clog2(NumIds + 1);

  typedef logic [LINE_ID_W-1:0] line_id_t;
  typedef logic [ListCountW-1:0] list_count_t;

  line_id_t                  new_id;
  logic                      append_any;
  logic        [NUM_PCS-1:0] nonempty;
  logic        [NUM_PCS-1:0] room;
  logic        [NUM_PCS-1:0] pick;
  logic                      pop;
  line_id_t    [NUM_PCS-1:0] head;
  line_id_t                  pop_id;
  line_id_t                  append_tail;
  line_id_t                  next_found;
  list_count_t [NUM_PCS-1:0] kept;
  logic        [NUM_PCS-1:0] remains;

  line_id_t    [NUM_PCS-1:0] head_q;
  line_id_t    [NUM_PCS-1:0] tail_q;
  list_count_t [NUM_PCS-1:0] count_q;
  line_id_t    [ NumIds-1:0] next_q;
  logic                      stale_q;
  logic        [NUM_PCS-1:0] stale_pc_q;
  line_id_t                  stale_id_q;
  logic        [NUM_PCS-1:0] refill_q;

  // Name the line by the buffer entry that it holds in the port
  assign new_id = line_id_t'({
    line_i.write, line_i.write ? IndexW'(line_i.wdb_idx) : IndexW'(line_i.tag)
  });
  assign append_any = |append_i;

  // Pick a list to refill from, by registered state only
  for (genvar c = 0; c < NUM_PCS; c++) begin : g_room
    assign nonempty[c] = (count_q[c] != '0);
    assign room[c] = (32'(voq_count_i[c]) + 32'(refill_q[c]) < VOQ_DEPTH);
  end

  lk_rr_arb #(
      .N(NUM_PCS)
  ) u_refill_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (nonempty & room),
      .advance_i(1'b1),
      .gnt_o    (pick)
  );

  assign pop = |pick;

  // Resolve the head of the list popped last cycle, whose successor was not known then. The read
  // index is a register, so that the pointer array stays off the request and match paths.
  assign next_found = next_q[stale_id_q];

  always_comb begin
    pop_id      = '0;
    append_tail = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      head[c] = (stale_q && stale_pc_q[c]) ? next_found : head_q[c];
      if (pick[c]) pop_id = pop_id | head[c];
      if (append_i[c]) append_tail = append_tail | tail_q[c];
      kept[c] = count_q[c] - list_count_t'(pick[c]);
      remains[c] = (kept[c] != '0) || append_i[c];
    end
  end

  // Lists
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      stale_q    <= 1'b0;
      stale_pc_q <= '0;
      stale_id_q <= '0;
      refill_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        head_q[c]  <= head[c];
        count_q[c] <= kept[c] + list_count_t'(append_i[c]);
        if (append_i[c]) begin
          tail_q[c] <= new_id;
          if (count_q[c] == '0) head_q[c] <= new_id;
        end
      end
      stale_q    <= |(pick & remains);
      stale_pc_q <= pick;
      if (pop) stale_id_q <= pop_id;
      refill_q <= pick;
    end
  end

  // Link a line behind the tail. A list that loses its only line in the same cycle still links it,
  // and the popped line's successor then names the new line.
  always_ff @(posedge clk_i) begin
    if (|(append_i & nonempty)) next_q[append_tail] <= new_id;
  end

  // Descriptors by line
  lk_ram_1r1w #(
      .DEPTH(NumIds),
      .WIDTH($bits(host_req_t))
  ) u_store (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (append_any),
      .waddr_i(new_id),
      .wdata_i(line_i),
      .re_i   (pop),
      .raddr_i(pop_id),
      .rdata_o(refill_line_o)
  );

  assign refill_o = refill_q;
  assign open_o   = ~nonempty & ~refill_q;

  // Checks
  `LK_ASSERT(OneAppend, $onehot0(append_i))
  `LK_ASSERT(PickHasLine, (pick & ~nonempty) == '0)
  `LK_ASSERT(PickHasRoom, (pick & ~room) == '0)
  `LK_ASSERT(StaleOnNonempty, stale_q |-> (|(stale_pc_q & nonempty)))

  for (genvar c = 0; c < NUM_PCS; c++) begin : g_check_list
    `LK_ASSERT(ListCountInRange, 32'(count_q[c]) <= NumIds)
    `LK_ASSERT(SingleLineAtHead, (count_q[c] == list_count_t'(1)) |-> (head[c] == tail_q[c]))
    `LK_ASSERT(RefillHasRoom, refill_q[c] |-> (32'(voq_count_i[c]) < VOQ_DEPTH))
  end
endmodule
