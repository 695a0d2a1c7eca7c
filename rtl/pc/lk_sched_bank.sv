// Open rows and queued work per bank
module lk_sched_bank
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  bank_event_t                            bank_event_i,
    input  logic                                   alloc_i,
    input  pc_addr_t                               alloc_addr_i,
    output logic                                   alloc_hit_o,
    input  logic                                   forward_i,
    input  bank_t                                  forward_bank_i,
    input  logic        [          1:0]            leave_i,
    input  bank_t       [          1:0]            leave_bank_i,
    output logic        [NUM_BANKS-1:0]            open_o,
    output logic        [NUM_BANKS-1:0][ROW_W-1:0] open_row_o,
    output logic        [NUM_BANKS-1:0]            pending_o
);
  `include "lk_assert.svh"

  localparam int unsigned CNT_W = ENTRY_W + 1;

  logic [NUM_BANKS-1:0] open_d, open_q;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_d, row_q;
  logic [NUM_BANKS-1:0][CNT_W-1:0] count_d, count_q;
  bank_t alloc_bank;

  // Apply the commands issued at this edge
  always_comb begin
    open_d = open_q;
    row_d  = row_q;
    if (bank_event_i.close_all) open_d = '0;
    if (bank_event_i.close_row) open_d[bank_event_i.close_row_bank] = 1'b0;
    if (bank_event_i.close_col) open_d[bank_event_i.close_col_bank] = 1'b0;
    if (bank_event_i.act) begin
      open_d[bank_event_i.act_bank] = 1'b1;
      row_d[bank_event_i.act_bank]  = bank_event_i.act_row;
    end
  end

  // Hit state of a new entry, including a same-edge ACT or close
  assign alloc_bank  = bank_of(alloc_addr_i);
  assign alloc_hit_o = open_d[alloc_bank] && row_d[alloc_bank] == alloc_addr_i.row;

  // Count entries that still need the bank; a forwarded read stops counting when it is resolved
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic up;
      logic [1:0] down;
      up = alloc_i && alloc_bank == bank_t'(b);
      down = 2'(forward_i && forward_bank_i == bank_t'(b))
          + 2'(leave_i[0] && leave_bank_i[0] == bank_t'(b))
          + 2'(leave_i[1] && leave_bank_i[1] == bank_t'(b));
      count_d[b] = count_q[b] + CNT_W'(up) - CNT_W'(down);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= '0;
      row_q   <= '0;
      count_q <= '0;
    end else begin
      open_q  <= open_d;
      row_q   <= row_d;
      count_q <= count_d;
    end
  end

  assign open_o = open_q;
  assign open_row_o = row_q;
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) pending_o[b] = count_q[b] != '0;
  end

  `LK_ASSERT(CountRange, count_q[alloc_bank] <= CNT_W'(SCHED_DEPTH))
endmodule
