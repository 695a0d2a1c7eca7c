// March test engine
module lk_defect_march
  import lk_pkg::*;
  import lk_ras_pkg::DEFECT_SLOT;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  march_cfg_t                  cfg_i,
    input  logic          [   PC_W-1:0] pc_i,
    input  region_t                     region_i,
    input  logic                        start_i,
    output logic                        busy_o,
    output logic                        done_o,
    output logic                        overflow_o,
    output fail_count_t                 fail_words_o,
    output march_cycles_t               cycles_o,
    output logic                        maint_req_valid_o,
    output logic          [   PC_W-1:0] maint_req_pc_o,
    output sched_req_t                  maint_req_o,
    output maint_wdata_t                maint_wdata_o,
    input  logic                        maint_req_ready_i,
    input  logic          [NUM_PCS-1:0] maint_rsp_valid_i,
    input  maint_rsp_t    [NUM_PCS-1:0] maint_rsp_i,
    output logic                        rec_valid_o,
    output erasure_rec_t                rec_o
);
  `include "lk_assert.svh"

  localparam logic [MERGE_W-1:0] DEFECT_BUF = MERGE_W'(WDS_DEPTH + DEFECT_SLOT);
  localparam int unsigned TAG_SLOT_W = TAG_W - lk_ras_pkg::SEQ_W;
  localparam int unsigned READ_DEPTH = 32;
  localparam int unsigned PAIR_DEPTH = 32;
  localparam int unsigned FIRST_DEPTH = 2 * BLOCK_COLS;
  localparam int unsigned READ_IDX_W = $clog2(READ_DEPTH);
  localparam int unsigned PAIR_IDX_W = $clog2(PAIR_DEPTH);
  localparam int unsigned LANES = AXI_DATA_W / BACKGROUND_W;
  localparam int unsigned WORD_SIDEBAND_W = SIDEBAND_W / WORDS_PER_LINE;

  // Closing erasure scan
  localparam march_element_t SCAN_ELEMENT = '{
      dir: DIR_UP,
      num_ops: OP_IDX_W'(4),
      ops: {OP_W0, OP_W0, OP_R1, OP_W1, OP_R0, OP_W0}
  };

  typedef logic [READ_IDX_W:0] read_count_t;
  typedef logic [PAIR_IDX_W:0] pair_count_t;

  typedef logic [READ_IDX_W-1:0] read_idx_t;
  typedef logic [PAIR_IDX_W-1:0] pair_idx_t;

  typedef struct packed {
    column_t column;
    logic    inverse;
    logic    first;
    logic    emit;
  } read_desc_t;

  typedef struct packed {
    logic         first;
    erasure_rec_t first_rec;
    logic         second;
    erasure_rec_t second_rec;
  } rec_pair_t;

  // Test settings
  march_cfg_t                             cfg_q;
  logic           [             PC_W-1:0] pc_q;
  region_t                                region_q;
  logic                                   busy_q;
  logic                                   done_q;
  fail_count_t                            fail_words_q;
  march_cycles_t                          cycles_q;

  // Sequencer
  logic                                   running_q;
  logic                                   scan_q;
  logic           [    ELEMENT_IDX_W-1:0] element_q;
  block_t                                 block_q;
  logic           [         OP_IDX_W-1:0] op_q;
  block_pos_t                             pos_q;
  logic           [lk_ras_pkg::SEQ_W-1:0] seq_q;
  march_element_t                         element;
  march_op_e                              op;
  logic                                   op_read;
  logic                                   op_inverse;
  logic                                   last_pos;
  logic                                   last_op;
  logic                                   last_block;
  logic                                   last_element;
  logic                                   first;
  logic                                   emit;
  column_t                                column;
  logic           [     BACKGROUND_W-1:0] pattern;
  logic                                   issue;

  // Request register
  logic                                   req_valid_q;
  sched_req_t                             req_q;
  maint_wdata_t                           wdata_q;

  // Outstanding reads, one per low column index
  read_desc_t     [       READ_DEPTH-1:0] reads_q;
  logic           [       READ_DEPTH-1:0] read_open_q;
  read_count_t                            read_count_q;
  read_idx_t                              read_idx;
  logic                                   read_push;

  // Response compare
  /* verilator lint_off UNUSEDSIGNAL */
  // The tag sequence and the decode status of a raw read are not needed
  maint_rsp_t                             rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   rsp_present;
  logic                                   rsp_valid;
  logic                                   cmp_valid_q;
  pc_addr_t                               cmp_addr_q;
  column_t                                cmp_column;
  read_idx_t                              cmp_idx;
  read_desc_t                             cmp_read;
  logic           [       AXI_DATA_W-1:0] cmp_data_q;
  logic           [       SIDEBAND_W-1:0] cmp_sideband_q;
  logic           [     BACKGROUND_W-1:0] expected;
  logic           [       AXI_DATA_W-1:0] data_fails;
  logic           [       SIDEBAND_W-1:0] sideband_fails;
  column_fails_t                          fails;

  // Checked reads
  logic                                   check_valid_q;
  column_t                                check_column_q;
  column_fails_t                          check_fails_q;
  logic                                   check_first_q;
  logic                                   check_emit_q;
  column_fails_t                          first_fails;
  column_fails_t                          store_fails;

  // Store, encoders and record pairs
  logic                                   store_busy;
  logic                                   emit_valid;
  column_t                                emit_column;
  column_fails_t                          emit_fails;
  logic           [   WORDS_PER_LINE-1:0] enc_valid;
  logic           [   WORDS_PER_LINE-1:0] enc_fail;
  erasure_rec_t   [   WORDS_PER_LINE-1:0] enc_rec;
  pair_count_t                            emit_open_q;
  rec_pair_t      [       PAIR_DEPTH-1:0] pairs_q;
  logic           [       PAIR_DEPTH-1:0] pair_ready_q;
  pair_idx_t                              pair_head_q;
  logic                                   second_only_q;
  rec_pair_t                              pair_head;
  logic                                   head_ready;
  logic                                   pair_push;
  pair_idx_t                              pair_idx;
  logic                                   pair_pop;
  logic                                   pair_room;
  logic                                   rec_valid_q;
  erasure_rec_t                           rec_q;
  logic                                   finished;
  fail_count_t                            last_word_q;
  logic                                   seen_word_q;

  function automatic logic ops_in_range(input logic [ELEMENT_IDX_W:0] num_elements,
                                        input march_element_t [MAX_ELEMENTS-1:0] elements);
    logic ok;
    ok = 1'b1;
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      if (e < 32'(num_elements)) begin
        if (elements[e].num_ops == '0 || 32'(elements[e].num_ops) > MAX_OPS) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Decode the current operation
  assign element = scan_q ? SCAN_ELEMENT : cfg_q.elements[element_q];
  assign op = element.ops[op_q];
  assign op_read = op[1];
  assign op_inverse = op[0];
  assign last_pos = (pos_q == '1);
  assign last_op = (op_q == element.num_ops - 1'b1);
  assign last_block = (block_q == cfg_q.last_block);
  assign last_element = ({1'b0, element_q} + 1'b1 == cfg_q.num_elements);
  assign first = scan_q && op_read && !last_op;
  assign emit = scan_q && last_op;

  // Walk the blocks in the element's direction, and the columns of a block the same way
  always_comb begin
    column = {block_q, pos_q};
    if (element.dir == DIR_DOWN) column = {cfg_q.last_block - block_q, ~pos_q};
  end

  assign pattern = cfg_q.background ^ {BACKGROUND_W{op_inverse}};

  // Issue while the request register is free and the read slot and record buffer have room
  assign read_idx = column[READ_IDX_W-1:0];
  assign pair_room = (32'(emit_open_q) < PAIR_DEPTH);
  assign issue = running_q && (!req_valid_q || maint_req_ready_i) &&
      (!op_read || !read_open_q[read_idx]) && (!emit || pair_room);
  assign read_push = issue && op_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      pc_q <= '0;
      region_q <= '0;
      running_q <= 1'b0;
      scan_q <= 1'b0;
      element_q <= '0;
      block_q <= '0;
      op_q <= '0;
      pos_q <= '0;
      seq_q <= '0;
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      // Take the settings at start
      if (start_i && !busy_q) begin
        cfg_q <= cfg_i;
        pc_q <= pc_i;
        region_q <= region_i;
        running_q <= 1'b1;
        scan_q <= (cfg_i.num_elements == '0);
        element_q <= '0;
        block_q <= '0;
        op_q <= '0;
        pos_q <= '0;
      end

      // Step column, operation, block and element
      if (issue) begin
        pos_q <= pos_q + 1'b1;
        if (last_pos) begin
          op_q <= last_op ? '0 : op_q + 1'b1;
          if (last_op) begin
            block_q <= last_block ? '0 : block_q + 1'b1;
            if (last_block) begin
              element_q <= element_q + 1'b1;
              if (scan_q) running_q <= 1'b0;
              else if (last_element) scan_q <= 1'b1;
            end
          end
        end
      end

      // Load the request register
      if (issue) begin
        req_valid_q <= 1'b1;
        seq_q <= seq_q + 1'b1;
        req_q <= '{
            kind: op_read ? REQ_RAW_RD : REQ_RAW_WR,
            addr: pc_addr_t'({region_q, column}),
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
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) wdata_q <= '{sideband: pattern, data: {LANES{pattern}}};
  end

  assign maint_req_valid_o = req_valid_q;
  assign maint_req_pc_o = pc_q;
  assign maint_req_o = req_q;
  assign maint_wdata_o = wdata_q;

  // Keep each read's expected background under its low column bits. Responses of different lines
  // can return in any order, so a read waits while an older read holds its slot, and the response's
  // own address finds the slot.
  assign cmp_column = cmp_addr_q[COLUMN_W-1:0];
  assign cmp_idx = cmp_column[READ_IDX_W-1:0];
  assign cmp_read = reads_q[cmp_idx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q  <= '0;
      read_count_q <= '0;
    end else begin
      for (int unsigned i = 0; i < READ_DEPTH; i++) begin
        if (read_push && read_idx == READ_IDX_W'(i)) read_open_q[i] <= 1'b1;
        else if (cmp_valid_q && cmp_idx == READ_IDX_W'(i)) read_open_q[i] <= 1'b0;
      end
      read_count_q <= read_count_q + read_count_t'(read_push) - read_count_t'(cmp_valid_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_push)
      reads_q[read_idx] <= '{column: column, inverse: op_inverse, first: first, emit: emit};
  end

  // Take raw reads of the tested PC, and leave scrub responses to the scrubber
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

  assign rsp_valid = rsp_present && busy_q && (rsp.kind == REQ_RAW_RD) &&
      (rsp.tag[TAG_W-1-:TAG_SLOT_W] == TAG_SLOT_W'(DEFECT_SLOT));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cmp_valid_q <= 1'b0;
    else cmp_valid_q <= rsp_valid;
  end

  always_ff @(posedge clk_i) begin
    if (rsp_valid) begin
      cmp_addr_q <= rsp.addr;
      cmp_data_q <= rsp.data;
      cmp_sideband_q <= rsp.sideband;
    end
  end

  // Mark the bits that differ from the background
  assign expected = cfg_q.background ^ {BACKGROUND_W{cmp_read.inverse}};
  assign data_fails = cmp_data_q ^ {LANES{expected}};
  assign sideband_fails = cmp_sideband_q ^ expected;

  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_word
    assign fails[w] = {
      sideband_fails[w*WORD_SIDEBAND_W+:WORD_SIDEBAND_W], data_fails[w*WORD_W+:WORD_W]
    };

    lk_defect_march_encode u_encode (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(emit_valid),
        .word_i ({emit_column, 1'(w)}),
        .fails_i(emit_fails[w]),
        .valid_o(enc_valid[w]),
        .fail_o (enc_fail[w]),
        .rec_o  (enc_rec[w])
    );
  end

  // Hold the scan's first read of a column until its second read returns. Two blocks of entries are
  // kept because the next block's first reads can return before this block's second reads.
  lk_ram_1r1w #(
      .DEPTH(FIRST_DEPTH),
      .WIDTH($bits(column_fails_t))
  ) u_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (check_valid_q && check_first_q),
      .waddr_i(check_column_q[$clog2(FIRST_DEPTH)-1:0]),
      .wdata_i(check_fails_q),
      .re_i   (cmp_valid_q && cmp_read.emit),
      .raddr_i(cmp_column[$clog2(FIRST_DEPTH)-1:0]),
      .rdata_o(first_fails)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) check_valid_q <= 1'b0;
    else check_valid_q <= cmp_valid_q;
  end

  always_ff @(posedge clk_i) begin
    check_column_q <= cmp_column;
    check_fails_q  <= fails;
    check_first_q  <= cmp_read.first;
    check_emit_q   <= cmp_read.emit;
  end

  assign store_fails = check_emit_q ? (check_fails_q | first_fails) : check_fails_q;

  lk_defect_march_store u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (start_i && !busy_q),
      .valid_i      (check_valid_q && !check_first_q),
      .column_i     (check_column_q),
      .fails_i      (store_fails),
      .emit_i       (check_emit_q),
      .emit_valid_o (emit_valid),
      .emit_column_o(emit_column),
      .emit_fails_o (emit_fails),
      .overflow_o   (overflow_o),
      .busy_o       (store_busy)
  );

  // Place each scanned column's record pair under its low column bits, and send them in column order
  assign pair_push  = enc_valid[0];
  assign pair_idx   = enc_rec[0].word[1+:PAIR_IDX_W];
  assign pair_head  = pairs_q[pair_head_q];
  assign head_ready = pair_ready_q[pair_head_q];
  assign pair_pop   = head_ready && (second_only_q || !pair_head.first || !pair_head.second);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_open_q <= '0;
      pair_ready_q <= '0;
      pair_head_q <= '0;
      second_only_q <= 1'b0;
      rec_valid_q <= 1'b0;
      rec_q <= '0;
    end else begin
      emit_open_q <= emit_open_q + pair_count_t'(issue && emit) - pair_count_t'(pair_pop);
      for (int unsigned i = 0; i < PAIR_DEPTH; i++) begin
        if (pair_push && pair_idx == PAIR_IDX_W'(i)) pair_ready_q[i] <= 1'b1;
        else if (pair_pop && pair_head_q == PAIR_IDX_W'(i)) pair_ready_q[i] <= 1'b0;
      end
      if (start_i && !busy_q) pair_head_q <= '0;
      else if (pair_pop) pair_head_q <= pair_head_q + 1'b1;

      // Send the first word, then the second
      rec_valid_q <= head_ready && (pair_head.first || pair_head.second);
      if (head_ready) begin
        rec_q <= (pair_head.first && !second_only_q) ? pair_head.first_rec : pair_head.second_rec;
      end
      second_only_q <= head_ready && !pair_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pair_push) begin
      pairs_q[pair_idx] <= '{
          first: enc_fail[0],
          first_rec: enc_rec[0],
          second: enc_fail[1],
          second_rec: enc_rec[1]
      };
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;

  // Finish when every request has gone and every record has been sent
  assign finished = !running_q && !req_valid_q && (read_count_q == '0) && !cmp_valid_q &&
      !check_valid_q && !store_busy && (emit_open_q == '0) && !rec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      fail_words_q <= '0;
      cycles_q <= '0;
      last_word_q <= '0;
      seen_word_q <= 1'b0;
    end else begin
      done_q <= busy_q && finished;
      if (start_i && !busy_q) begin
        busy_q <= 1'b1;
        fail_words_q <= '0;
        cycles_q <= '0;
        seen_word_q <= 1'b0;
      end else if (busy_q) begin
        if (finished) busy_q <= 1'b0;
        cycles_q <= cycles_q + 1'b1;
        if (rec_valid_q) begin
          fail_words_q <= fail_words_q + 1'b1;
          last_word_q  <= FAIL_COUNT_W'(rec_q.word);
          seen_word_q  <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign fail_words_o = fail_words_q;
  assign cycles_o = cycles_q;

  // Handshakes
  `LK_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `LK_ASSERT(PcInRange, start_i |-> (32'(pc_i) < NUM_PCS))
  `LK_ASSERT(ElementsInRange, start_i |-> (32'(cfg_i.num_elements) <= MAX_ELEMENTS))
  `LK_ASSERT(OpsInRange, start_i |-> ops_in_range(cfg_i.num_elements, cfg_i.elements))
  `LK_ASSERT(RequestHeld, req_valid_q && !maint_req_ready_i |=> req_valid_q && $stable(req_q)
                          && $stable(wdata_q))
  `LK_ASSERT(RequestOnlyWhileBusy, req_valid_q |-> busy_q)

  // One response per read, found by its address
  `LK_ASSERT(ResponseExpected, cmp_valid_q |-> read_open_q[cmp_idx])
  `LK_ASSERT(ResponseMatchesRead,
             cmp_valid_q |-> (cmp_addr_q == pc_addr_t'({region_q, cmp_read.column})))
  `LK_ASSERT(ReadsCounted, read_count_q == read_count_t'($countones(read_open_q)))

  // Records
  `LK_ASSERT(PairSlotFree, pair_push |-> !pair_ready_q[pair_idx])
  `LK_ASSERT(PairsBounded, 32'(emit_open_q) <= PAIR_DEPTH)
  `LK_ASSERT(EncodersTogether, enc_valid[0] == enc_valid[1])
  `LK_ASSERT(RecordsAscending,
             rec_valid_q && seen_word_q |-> (FAIL_COUNT_W'(rec_q.word) > last_word_q))
  `LK_ASSERT(RecordWellFormed, rec_valid_q |-> record_well_formed(rec_q.count, rec_q.pos))
  `LK_ASSERT_KNOWN(RequestValidKnown, maint_req_valid_o)
  `LK_ASSERT_KNOWN(RecordValidKnown, rec_valid_o)
  `LK_ASSERT_KNOWN(DoneKnown, done_o)
endmodule
