// Zero fill of a region and its inline slot
module lk_defect_fill
  import lk_pkg::*;
  import lk_ras_pkg::DEFECT_SLOT;
  import lk_ras_pkg::SEQ_W;
  import lk_ras_pkg::SLOT_ID_W;
  import lk_defect_pkg::*;
  import lk_march_pkg::COLUMN_W;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  logic         [     PC_W-1:0] pc_i,
    input  region_t                      region_i,
    input  slot_class_t                  slot_class_i,
    input  logic         [SLOT_ID_W-1:0] slot_i,
    input  logic         [   REGION_W:0] carve_k_i,
    output logic                         busy_o,
    output logic                         inval_valid_o,
    input  logic                         inval_ready_i,
    output logic         [     PC_W-1:0] inval_pc_o,
    output logic         [SLOT_ID_W-1:0] inval_slot_o,
    output slot_class_t                  inval_class_o,
    input  logic                         inval_busy_i,
    output logic                         maint_req_valid_o,
    output logic         [     PC_W-1:0] maint_req_pc_o,
    output sched_req_t                   maint_req_o,
    output maint_wdata_t                 maint_wdata_o,
    input  logic                         maint_req_ready_i
);
  `include "lk_assert.svh"

  localparam logic [MERGE_W-1:0] DEFECT_BUF = MERGE_W'(WDS_DEPTH + DEFECT_SLOT);
  localparam int unsigned TAG_SLOT_W = TAG_W - SEQ_W;
  localparam int unsigned ROW_LINES_W = PC_LINE_W - ROW_W;
  localparam int unsigned QUARTER_ROW_W = $clog2(QUARTER_ROWS);

  typedef logic [PC_LINE_W-1:0] line_t;
  typedef logic [ROW_W-1:0] row_t;

  logic                        flush_q;
  logic                        flush_wait_q;
  logic        [SLOT_ID_W-1:0] slot_q;
  logic                        running_q;
  logic                        in_slot_q;
  logic        [     PC_W-1:0] pc_q;
  line_t                       line_q;
  line_t                       last_q;
  slot_class_t                 class_q;
  line_t                       slot_first_q;
  line_t                       slot_last_q;
  logic                        busy_q;
  logic                        req_valid_q;
  sched_req_t                  req_q;
  logic        [    SEQ_W-1:0] seq_q;
  row_t                        carve_row;
  row_t                        slot_row;
  line_t                       slot_lines;
  logic                        issue;
  logic                        range_end;

  // Slot lines from the carve-out layout: the carve-out starts at row 16 (1024 - K)
  assign carve_row = row_t'((NUM_REGIONS - 32'(carve_k_i)) << REGION_ROW_LSB);
  assign slot_row = carve_row + row_t'(32'(slot_i) << QUARTER_ROW_W);
  assign slot_lines = line_t'(QUARTER_ROWS) << (ROW_LINES_W + 32'(slot_class_i) - 1);

  assign issue = running_q && !flush_q && !flush_wait_q && (!req_valid_q || maint_req_ready_i);
  assign range_end = (line_q == last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      flush_wait_q <= 1'b0;
      slot_q <= '0;
      running_q <= 1'b0;
      in_slot_q <= 1'b0;
      pc_q <= '0;
      line_q <= '0;
      last_q <= '0;
      class_q <= '0;
      slot_first_q <= '0;
      slot_last_q <= '0;
      busy_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_q <= '0;
      seq_q <= '0;
    end else begin
      // Invalidate the slot's cached check columns first, and write once the PC has dropped them
      if (start_i && !busy_q) begin
        flush_q <= (slot_class_i != '0);
        slot_q  <= slot_i;
      end else if (flush_q && inval_ready_i) begin
        flush_q <= 1'b0;
        flush_wait_q <= 1'b1;
      end else if (flush_wait_q && !inval_busy_i) begin
        flush_wait_q <= 1'b0;
      end

      // Data columns of the region first, then every column of its slot
      if (start_i && !busy_q) begin
        running_q <= 1'b1;
        busy_q <= 1'b1;
        in_slot_q <= 1'b0;
        pc_q <= pc_i;
        line_q <= line_t'({region_i, COLUMN_W'(0)});
        last_q <= line_t'({region_i, {COLUMN_W{1'b1}}});
        class_q <= slot_class_i;
        slot_first_q <= line_t'({slot_row, ROW_LINES_W'(0)});
        slot_last_q <= line_t'({slot_row, ROW_LINES_W'(0)}) + slot_lines - 1'b1;
      end else if (issue) begin
        line_q <= line_q + 1'b1;
        if (range_end) begin
          if (!in_slot_q && class_q != '0) begin
            in_slot_q <= 1'b1;
            line_q <= slot_first_q;
            last_q <= slot_last_q;
          end else begin
            running_q <= 1'b0;
          end
        end
      end

      // Hold the request until the PC takes it
      if (issue) begin
        req_valid_q <= 1'b1;
        seq_q <= seq_q + 1'b1;
        req_q <= '{
            kind: REQ_RAW_WR,
            addr: pc_addr_t'(line_q),
            port: '0,
            tag: {TAG_SLOT_W'(DEFECT_SLOT), seq_q},
            buf_idx: DEFECT_BUF,
            profile: '0,
            new_profile: '0,
            ccol: '0
        };
      end else if (maint_req_ready_i) begin
        req_valid_q <= 1'b0;
      end

      if (busy_q && !running_q && (!req_valid_q || maint_req_ready_i)) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign busy_o = busy_q;
  assign inval_valid_o = flush_q;
  assign inval_pc_o = pc_q;
  assign inval_slot_o = slot_q;
  assign inval_class_o = class_q;
  assign maint_req_valid_o = req_valid_q;
  assign maint_req_pc_o = pc_q;
  assign maint_req_o = req_q;
  assign maint_wdata_o = '0;

  `LK_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `LK_ASSERT(RequestHeld, req_valid_q && !maint_req_ready_i |=> req_valid_q && $stable(req_q))
  `LK_ASSERT(RequestOnlyWhileBusy, req_valid_q |-> busy_q)
  `LK_ASSERT(NoWriteBeforeInvalidate, req_valid_q |-> !flush_q && !flush_wait_q)
  `LK_ASSERT(FlushSeesInvalidate, flush_wait_q && $past(flush_q) |-> inval_busy_i)
  `LK_ASSERT_KNOWN(RequestValidKnown, maint_req_valid_o)
endmodule
