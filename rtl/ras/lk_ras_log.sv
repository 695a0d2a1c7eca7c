// Error log
module lk_ras_log
  import lk_pkg::*;
  import lk_ras_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic       [    NUM_PCS-1:0] event_valid_i,
    input  ecc_event_t [    NUM_PCS-1:0] event_i,
    input  logic                         pop_i,
    output logic       [LOG_COUNT_W-1:0] count_o,
    output log_entry_t                   head_o,
    output logic       [         PC_W:0] drop_count_o
);
  `include "lk_assert.svh"

  localparam int unsigned IDX_W = (NUM_PCS > 1) ? $clog2(NUM_PCS) : 1;
  localparam int unsigned ENTRY_BITS = $bits(log_entry_t);

  logic       [    NUM_PCS-1:0] stage_valid_d;
  logic       [    NUM_PCS-1:0] stage_valid_q;
  log_entry_t [    NUM_PCS-1:0] stage_d;
  log_entry_t [    NUM_PCS-1:0] stage_q;
  logic       [      IDX_W-1:0] last_d;
  logic       [      IDX_W-1:0] last_q;
  logic       [  LOG_PTR_W-1:0] head_q;
  logic       [  LOG_PTR_W-1:0] tail_q;
  logic       [LOG_COUNT_W-1:0] count_q;
  logic       [    NUM_PCS-1:0] take;
  logic       [    NUM_PCS-1:0] drop;
  logic                         push;
  logic                         pop;
  log_entry_t                   push_entry;
  logic       [ ENTRY_BITS-1:0] head_bits;
  logic       [      IDX_W-1:0] candidate;

  // Pick one staged event, round robin after the last one taken
  always_comb begin
    take = '0;
    last_d = last_q;
    candidate = '0;
    for (int unsigned k = 1; k <= NUM_PCS; k++) begin
      candidate = IDX_W'((32'(last_q) + k) & (NUM_PCS - 1));
      if (32'(count_q) < LOG_DEPTH && stage_valid_q[candidate] && take == '0) begin
        take[candidate] = 1'b1;
        last_d = candidate;
      end
    end
  end

  always_comb begin
    push_entry = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      if (take[c]) push_entry = stage_q[c];
    end
  end

  assign push = (take != '0);
  assign pop  = pop_i && (count_q != '0);

  // Stage new events, dropping one that finds its stage full
  always_comb begin
    stage_valid_d = stage_valid_q & ~take;
    stage_d = stage_q;
    drop = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      if (event_valid_i[c]) begin
        if (stage_valid_d[c]) begin
          drop[c] = 1'b1;
        end else begin
          stage_valid_d[c] = 1'b1;
          stage_d[c] = '{
              req: event_i[c].req,
              profile: event_i[c].profile,
              syndrome: event_i[c].syndrome[LOG_SYNDROME_W-1:0],
              kind: event_i[c].kind,
              word: event_i[c].word,
              pc: PC_W'(c),
              addr: event_i[c].addr
          };
        end
      end
    end
  end

  always_comb begin
    drop_count_o = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) drop_count_o += (PC_W + 1)'(drop[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_q <= '0;
      last_q <= IDX_W'(NUM_PCS - 1);
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      stage_valid_q <= stage_valid_d;
      stage_q <= stage_d;
      last_q <= last_d;
      if (push) tail_q <= tail_q + 1'b1;
      if (pop) head_q <= head_q + 1'b1;
      count_q <= count_q + LOG_COUNT_W'(push) - LOG_COUNT_W'(pop);
    end
  end

  // Store entries and read the head every cycle, so it lands one cycle later
  lk_ram_1r1w #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(ENTRY_BITS)
  ) u_entries (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(tail_q),
      .wdata_i(push_entry),
      .re_i   (1'b1),
      .raddr_i(head_q),
      .rdata_o(head_bits)
  );

  assign head_o  = log_entry_t'(head_bits);
  assign count_o = count_q;

  `LK_ASSERT(CountInRange, 32'(count_q) <= LOG_DEPTH)
  `LK_ASSERT(PushOnlyWithRoom, push |-> 32'(count_q) < LOG_DEPTH)
  `LK_ASSERT(OneTakePerCycle, $onehot0(take))
  `LK_ASSERT(TakeFromStage, (take & ~stage_valid_q) == '0)
  `LK_ASSERT(PointersAgree, (count_q == '0 || 32'(count_q) == LOG_DEPTH) == (head_q == tail_q))
endmodule
