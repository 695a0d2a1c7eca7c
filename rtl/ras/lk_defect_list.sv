// Erasure-list store
module lk_defect_list
  import lk_pkg::*;
  import lk_defect_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  list_count_t  limit_i,
    input  logic         push_i,
    input  erasure_rec_t push_rec_i,
    input  logic         rec_we_i,
    input  list_idx_t    rec_waddr_i,
    input  erasure_rec_t rec_wdata_i,
    input  logic         col_we_i,
    input  list_col_t    col_waddr_i,
    input  list_column_t col_wdata_i,
    input  logic         set_i,
    input  list_count_t  set_count_i,
    input  logic         set_overflow_i,
    input  logic         re_i,
    input  list_idx_t    raddr_i,
    output erasure_rec_t rdata_o,
    input  logic         col_re_i,
    input  list_col_t    col_raddr_i,
    output list_column_t col_rdata_o,
    output list_count_t  count_o,
    output logic         overflow_o
);
  `include "lk_assert.svh"

  localparam int unsigned RECORD_BANK_W = $clog2(COLUMN_RECS);

  list_count_t                      count_q;
  logic                             overflow_q;
  logic         [RECORD_BANK_W-1:0] read_bank_q;
  logic                             append;
  logic                             rec_write;
  list_idx_t                        rec_addr;
  erasure_rec_t                     rec_data;
  list_column_t                     bank_rdata;

  assign append = push_i && !clear_i && count_q < limit_i;
  assign rec_write = append || rec_we_i;
  assign rec_addr = append ? list_idx_t'(count_q) : rec_waddr_i;
  assign rec_data = append ? push_rec_i : rec_wdata_i;

  // Record k of column j sits in bank k at row j, so a column moves in one access
  for (genvar k = 0; k < COLUMN_RECS; k++) begin : g_bank
    logic         we;
    logic         re;
    list_col_t    waddr;
    list_col_t    raddr;
    erasure_rec_t wdata;

    assign we = col_we_i || (rec_write && rec_addr[RECORD_BANK_W-1:0] == RECORD_BANK_W'(k));
    assign waddr = col_we_i ? col_waddr_i : rec_addr[LIST_IDX_W-1:RECORD_BANK_W];
    assign wdata = col_we_i ? col_wdata_i[k] : rec_data;
    assign re = col_re_i || (re_i && raddr_i[RECORD_BANK_W-1:0] == RECORD_BANK_W'(k));
    assign raddr = col_re_i ? col_raddr_i : raddr_i[LIST_IDX_W-1:RECORD_BANK_W];

    lk_ram_1r1w #(
        .DEPTH(LIST_COLUMNS),
        .WIDTH(REC_W)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(bank_rdata[k])
    );
  end

  assign rdata_o = bank_rdata[read_bank_q];
  assign col_rdata_o = bank_rdata;

  // Append below the limit, flag a record that arrives past it, or take a loaded count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      overflow_q <= 1'b0;
      read_bank_q <= '0;
    end else begin
      if (clear_i) begin
        count_q <= '0;
        overflow_q <= 1'b0;
      end else if (set_i) begin
        count_q <= set_count_i;
        overflow_q <= set_overflow_i;
      end else if (push_i) begin
        if (append) count_q <= count_q + 1'b1;
        else overflow_q <= 1'b1;
      end
      if (re_i) read_bank_q <= raddr_i[RECORD_BANK_W-1:0];
    end
  end

  assign count_o = count_q;
  assign overflow_o = overflow_q;

  `LK_ASSERT(LimitInRange, limit_i != '0 && 32'(limit_i) <= LIST_DEPTH)
  `LK_ASSERT(CountWithinLimit, count_q <= limit_i)
  `LK_ASSERT(ReadHoldsRecord, re_i |-> list_count_t'(raddr_i) < count_q)
  `LK_ASSERT(NoReadWhileWriting, re_i |-> !push_i && !clear_i)
  `LK_ASSERT(OneReadKind, !(re_i && col_re_i))
  `LK_ASSERT(OneWriteKind, $onehot0({push_i, rec_we_i, col_we_i, set_i}))
  `LK_ASSERT(SetWithinLimit, set_i |-> set_count_i <= limit_i)
  `LK_ASSERT(RecordWriteHeld, rec_we_i |-> list_count_t'(rec_waddr_i) < count_q)
  `LK_ASSERT(PushedRecordWellFormed, push_i |-> record_well_formed(push_rec_i.count, push_rec_i.pos
                                     ))
endmodule
