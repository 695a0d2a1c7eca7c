// Erasure-list store and load
module lk_defect_xfer
  import lk_pkg::*;
  import lk_ras_pkg::DEFECT_SLOT;
  import lk_ras_pkg::SEQ_W;
  import lk_defect_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       store_i,
    input  logic                       load_i,
    input  logic         [   PC_W-1:0] pc_i,
    input  region_t                    region_i,
    input  list_count_t                limit_i,
    input  logic         [ REGION_W:0] carve_k_i,
    input  list_count_t                list_count_i,
    input  logic                       list_overflow_i,
    output logic                       col_re_o,
    output list_col_t                  col_raddr_o,
    input  list_column_t               col_rdata_i,
    output logic                       col_we_o,
    output list_col_t                  col_waddr_o,
    output list_column_t               col_wdata_o,
    output logic                       set_o,
    output list_count_t                set_count_o,
    output logic                       set_overflow_o,
    output logic                       busy_o,
    output logic                       done_o,
    output logic                       load_error_o,
    output logic                       maint_req_valid_o,
    output logic         [   PC_W-1:0] maint_req_pc_o,
    output sched_req_t                 maint_req_o,
    output maint_wdata_t               maint_wdata_o,
    input  logic                       maint_req_ready_i,
    input  logic         [NUM_PCS-1:0] maint_rsp_valid_i,
    input  maint_rsp_t   [NUM_PCS-1:0] maint_rsp_i
);
  `include "lk_assert.svh"

  localparam logic [MERGE_W-1:0] DEFECT_BUF = MERGE_W'(WDS_DEPTH + DEFECT_SLOT);
  localparam int unsigned TAG_SLOT_W = TAG_W - SEQ_W;
  localparam int unsigned QUARTER_LINES_W = $clog2(QUARTER_ROWS) + PC_LINE_W - ROW_W;
  localparam int unsigned RECS_W = COLUMN_RECS * REC_W;
  localparam int unsigned HEADER_W = CCOL_PAYLOAD_W - RECS_W;

  // Header of column 0
  localparam int unsigned HEADER_LSB = COLUMN_RECS * REC_W;
  localparam int unsigned HEADER_OVERFLOW_BIT = HEADER_LSB + LIST_COUNT_W;
  localparam int unsigned HEADER_REGION_LSB = HEADER_OVERFLOW_BIT + 1;
  localparam int unsigned HEADER_VALID_BIT = HEADER_REGION_LSB + REGION_W;

  typedef logic [PC_LINE_W-1:0] line_t;
  typedef logic [LIST_COL_W:0] col_count_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_READ,
    ST_ENCODE,
    ST_SEND,
    ST_ISSUE,
    ST_COLLECT,
    ST_FINISH
  } state_e;

  state_e                                            state_q;
  logic                                              loading_q;
  logic           [          PC_W-1:0]               pc_q;
  line_t                                             first_line_q;
  list_col_t                                         col_q;
  list_col_t                                         last_col_q;
  col_count_t                                        returned_q;
  col_count_t                                        columns_q;
  list_count_t                                       count_q;
  logic                                              overflow_q;
  region_t                                           region_q;
  logic                                              header_ok_q;
  list_count_t                                       header_count_q;
  logic                                              header_overflow_q;
  logic                                              req_valid_q;
  sched_req_t                                        req_q;
  maint_wdata_t                                      wdata_q;
  logic           [         SEQ_W-1:0]               seq_q;
  logic                                              error_q;
  logic                                              done_q;

  columns_log_t                                      columns_log;
  area_quarters_t                                    area;
  logic                                              has_area;
  line_t                                             area_line;
  line_t                                             first_line;
  logic                                              req_free;
  logic           [CCOL_PAYLOAD_W-1:0]               payload;
  logic                                              enc_valid;
  logic                                              enc_done;
  logic           [    AXI_DATA_W-1:0]               enc_data;
  logic           [    SIDEBAND_W-1:0]               enc_sideband;
  /* verilator lint_off UNUSEDSIGNAL */
  // A check column has no inline slot, and its column index comes back on the address
  logic           [WORDS_PER_LINE-1:0][INLINE_W-1:0] enc_slot;
  logic           [    LIST_COL_W-1:0]               enc_user;
  maint_rsp_t                                        rsp;
  logic           [    AXI_DATA_W-1:0]               dec_data;
  logic           [    SIDEBAND_W-1:0]               dec_sideband;
  dec_status_t    [WORDS_PER_LINE-1:0]               dec_status;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              rsp_present;
  logic                                              rsp_valid;
  list_col_t                                         rsp_col;
  logic                                              dec_valid;
  list_col_t                                         dec_col;
  logic           [      HEADER_W-1:0]               header;
  logic                                              header_ok;

  // Place the region's list in the area at the top of the PC
  assign columns_log = list_columns_log(limit_i);
  assign area = list_area_quarters(limit_i);
  assign has_area = 32'(carve_k_i) * QUARTERS_PER_REGION >= 32'(area);
  assign area_line = line_t'(0) - (line_t'(area) << QUARTER_LINES_W);
  assign first_line = area_line + (line_t'(region_i) << columns_log);

  assign req_free = !req_valid_q || maint_req_ready_i;

  // Form the stored column: four records, and the header in column 0
  always_comb begin
    payload = '0;
    for (int unsigned k = 0; k < COLUMN_RECS; k++) begin
      if (32'(col_q) * COLUMN_RECS + k < 32'(count_q)) payload[k*REC_W+:REC_W] = col_rdata_i[k];
    end
    if (col_q == '0) begin
      payload[HEADER_LSB+:LIST_COUNT_W] = count_q;
      payload[HEADER_OVERFLOW_BIT] = overflow_q;
      payload[HEADER_REGION_LSB+:REGION_W] = region_q;
      payload[HEADER_VALID_BIT] = 1'b1;
    end
  end

  assign enc_valid = (state_q == ST_ENCODE);

  // Encode and decode under the full code, as every carve-out column is stored
  lk_ols_enc #(
      .USER_W(LIST_COL_W)
  ) u_enc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .route_i   ('0),
      .count_i   ('0),
      .valid_i   (enc_valid),
      .mode_i    (CODEC_CCOL),
      .profile_i (profile_id_t'(NUM_PROFILES - 1)),
      .poison_i  ('0),
      .data_i    (AXI_DATA_W'(payload)),
      .sideband_i('0),
      .user_i    (col_q),
      .valid_o   (enc_done),
      .data_o    (enc_data),
      .sideband_o(enc_sideband),
      .slot_o    (enc_slot),
      .user_o    (enc_user)
  );

  // Take the raw reads of the loaded PC
  always_comb begin
    rsp = '0;
    rsp_present = 1'b0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      if (pc_q == PC_W'(c)) begin
        rsp = maint_rsp_i[c];
        rsp_present = maint_rsp_valid_i[c];
      end
    end
  end

  assign rsp_valid = rsp_present && loading_q && (state_q == ST_ISSUE || state_q == ST_COLLECT) &&
      (rsp.kind == REQ_RAW_RD) && (rsp.tag[TAG_W-1-:TAG_SLOT_W] == TAG_SLOT_W'(DEFECT_SLOT));
  assign rsp_col = list_col_t'(line_t'(rsp.addr) - first_line_q);

  lk_ols_dec #(
      .USER_W(LIST_COL_W)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .profile_mask_i('1),
      .route_i       ('0),
      .valid_i       (rsp_valid),
      .mode_i        (CODEC_CCOL),
      .profile_i     (profile_id_t'(NUM_PROFILES - 1)),
      .data_i        (rsp.data),
      .sideband_i    (rsp.sideband),
      .slot_i        ('0),
      .user_i        (rsp_col),
      .valid_o       (dec_valid),
      .data_o        (dec_data),
      .sideband_o    (dec_sideband),
      .status_o      (dec_status),
      .user_o        (dec_col)
  );

  // Check the header of column 0
  assign header = dec_data[CCOL_PAYLOAD_W-1:RECS_W];
  assign header_ok = !dec_status[0].ue && header[HEADER_VALID_BIT-HEADER_LSB] &&
      (header[HEADER_REGION_LSB-HEADER_LSB+:REGION_W] == region_q) &&
      (header[0+:LIST_COUNT_W] <= limit_i);

  assign col_we_o = dec_valid;
  assign col_waddr_o = dec_col;
  assign col_wdata_o = list_column_t'(dec_data[RECS_W-1:0]);

  assign col_re_o = (state_q == ST_READ);
  assign col_raddr_o = col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      loading_q <= 1'b0;
      pc_q <= '0;
      region_q <= '0;
      first_line_q <= '0;
      col_q <= '0;
      last_col_q <= '0;
      returned_q <= '0;
      columns_q <= '0;
      count_q <= '0;
      overflow_q <= 1'b0;
      header_ok_q <= 1'b0;
      header_count_q <= '0;
      header_overflow_q <= 1'b0;
      req_valid_q <= 1'b0;
      req_q <= '0;
      wdata_q <= '0;
      seq_q <= '0;
      error_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (req_valid_q && maint_req_ready_i) req_valid_q <= 1'b0;

      unique case (state_q)
        ST_IDLE: begin
          if (store_i || load_i) begin
            loading_q <= load_i;
            pc_q <= pc_i;
            region_q <= region_i;
            first_line_q <= first_line;
            col_q <= '0;
            returned_q <= '0;
            columns_q <= col_count_t'(1) << columns_log;
            count_q <= list_count_i;
            overflow_q <= list_overflow_i;
            last_col_q <= (list_count_i == '0) ? '0 : list_col_t'((list_count_i - 1'b1) >> 2);
            header_ok_q <= 1'b0;
            if (!has_area) state_q <= ST_FINISH;
            else state_q <= store_i ? ST_READ : ST_ISSUE;
          end
        end

        // Store: read a column of the list, encode it and write it raw
        ST_READ: state_q <= ST_ENCODE;

        ST_ENCODE: state_q <= ST_SEND;

        ST_SEND: begin
          if (enc_done) begin
            req_valid_q <= 1'b1;
            seq_q <= seq_q + 1'b1;
            req_q <= '{
                kind: REQ_RAW_WR,
                addr: pc_addr_t'(first_line_q + line_t'(col_q)),
                port: '0,
                tag: {TAG_SLOT_W'(DEFECT_SLOT), seq_q},
                buf_idx: DEFECT_BUF,
                profile: '0,
                new_profile: '0,
                ccol: '0
            };
            wdata_q <= '{sideband: enc_sideband, data: enc_data};
          end
          if (req_valid_q && maint_req_ready_i) begin
            col_q   <= col_q + 1'b1;
            state_q <= (col_q == last_col_q) ? ST_FINISH : ST_READ;
          end
        end

        // Load: read every column of the list raw, and decode and place each one as it returns
        ST_ISSUE: begin
          if (req_free) begin
            req_valid_q <= 1'b1;
            seq_q <= seq_q + 1'b1;
            req_q <= '{
                kind: REQ_RAW_RD,
                addr: pc_addr_t'(first_line_q + line_t'(col_q)),
                port: '0,
                tag: {TAG_SLOT_W'(DEFECT_SLOT), seq_q},
                buf_idx: DEFECT_BUF,
                profile: '0,
                new_profile: '0,
                ccol: '0
            };
            wdata_q <= '0;
            col_q <= col_q + 1'b1;
            if (col_count_t'(col_q) + 1'b1 == columns_q) state_q <= ST_COLLECT;
          end
        end

        ST_COLLECT: begin
          if (returned_q == columns_q && !req_valid_q) state_q <= ST_FINISH;
        end

        // Take the loaded count, or an empty overflowed list when the header is unusable
        ST_FINISH: begin
          state_q <= ST_IDLE;
          done_q  <= 1'b1;
          if (loading_q) error_q <= !header_ok_q;
        end

        default: state_q <= ST_IDLE;
      endcase

      if (dec_valid) begin
        returned_q <= returned_q + 1'b1;
        if (dec_col == '0) begin
          header_ok_q <= header_ok;
          header_count_q <= header[0+:LIST_COUNT_W];
          header_overflow_q <= header[HEADER_OVERFLOW_BIT-HEADER_LSB];
        end
      end
    end
  end

  assign set_o = (state_q == ST_FINISH) && loading_q;
  assign set_count_o = header_ok_q ? header_count_q : '0;
  assign set_overflow_o = header_ok_q ? header_overflow_q : 1'b1;

  assign busy_o = (state_q != ST_IDLE) || done_q;
  assign done_o = done_q;
  assign load_error_o = error_q;
  assign maint_req_valid_o = req_valid_q;
  assign maint_req_pc_o = pc_q;
  assign maint_req_o = req_q;
  assign maint_wdata_o = wdata_q;

  `LK_ASSERT(StartWhenIdle, store_i || load_i |-> state_q == ST_IDLE)
  `LK_ASSERT(OneStart, !(store_i && load_i))
  `LK_ASSERT(PcInRange, store_i || load_i |-> 32'(pc_i) < NUM_PCS)
  `LK_ASSERT(RequestHeld, req_valid_q && !maint_req_ready_i |=> req_valid_q && $stable(req_q)
                          && $stable(wdata_q))
  `LK_ASSERT(RequestOnlyWhileBusy, req_valid_q |-> state_q != ST_IDLE)
  `LK_ASSERT(ResponseInList, rsp_valid |-> col_count_t'(rsp_col) < columns_q)
  `LK_ASSERT(ResponsesBounded, returned_q <= columns_q)
  `LK_ASSERT_KNOWN(RequestValidKnown, maint_req_valid_o)
endmodule
