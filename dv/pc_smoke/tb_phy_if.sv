// lk_phy_if unit bench
module tb_phy_if;
  import lk_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0003;
  localparam int ACK_LIMIT = 2048;
  localparam longint NEVER_CYCLE = -1;

  logic                         clk;
  logic                         rst_n;
  timing_t                      tp;
  logic                         init_start;
  logic                         init_done;
  row_cmd_t                     row_q;
  col_cmd_t                     col_q;
  logic        [AXI_DATA_W-1:0] wdata;
  logic        [SIDEBAND_W-1:0] wsb;
  row_cmd_t                     phy_row;
  col_cmd_t                     phy_col;
  logic        [AXI_DATA_W-1:0] phy_wdata;
  logic        [SIDEBAND_W-1:0] phy_wsb;
  logic                         phy_rvalid;
  logic        [AXI_DATA_W-1:0] phy_rdata;
  logic        [SIDEBAND_W-1:0] phy_rsb;
  logic                         phy_init_req;
  logic                         phy_init_done;
  logic                         upd_req;
  logic                         upd_ack;
  logic                         rd_valid;
  logic        [AXI_DATA_W-1:0] rd_data;
  logic        [SIDEBAND_W-1:0] rd_sb;
  logic                         quiesce_req;
  logic                         quiesce_ack;
  logic                         refresh_ready;
  logic                         pull_in;
  logic                         hold;

  bit                           traffic;
  int unsigned                  rng;
  longint                       cycle;
  row_cmd_t                     sent_row      [$];
  col_cmd_t                     sent_col      [$];
  longint                       read_due      [$];
  logic        [AXI_DATA_W-1:0] read_data     [$];
  logic        [AXI_DATA_W-1:0] expect_data   [$];
  int                           outstanding;
  int                           errors;
  int                           passed;
  int                           failed;

  // Init observations
  int                           mrs_seen;
  longint                       mrs_at;
  longint                       refab_at;
  longint                       init_done_at;
  longint                       first_cmd_at;

  lk_phy_if u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .timing_i       (tp),
      .init_start_i   (init_start),
      .init_done_o    (init_done),
      .row_cmd_i      (row_q),
      .col_cmd_i      (col_q),
      .wdata_i        (wdata),
      .wsb_i          (wsb),
      .phy_row_o      (phy_row),
      .phy_col_o      (phy_col),
      .phy_wdata_o    (phy_wdata),
      .phy_wsb_o      (phy_wsb),
      .phy_rvalid_i   (phy_rvalid),
      .phy_rdata_i    (phy_rdata),
      .phy_rsb_i      (phy_rsb),
      .phy_init_req_o (phy_init_req),
      .phy_init_done_i(phy_init_done),
      .phy_upd_req_i  (upd_req),
      .phy_upd_ack_o  (upd_ack),
      .rd_valid_o     (rd_valid),
      .rd_data_o      (rd_data),
      .rd_sb_o        (rd_sb),
      .quiesce_req_i  (quiesce_req),
      .quiesce_ack_o  (quiesce_ack),
      .refresh_ready_i(refresh_ready),
      .pull_in_o      (pull_in),
      .hold_o         (hold)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  // Fail a run that waits forever on a handshake
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog (no finish after %0d cycles)", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_phy_if: watchdog");
  end

  `include "tb_util.svh"

  function automatic void error(string what);
    errors++;
    if (errors <= 10) $display("  error: cycle %0d: %s", cycle, what);
    stop_here();
  endfunction

  // Stop at the first failure under +stop_on_fail, which mutant runs pass
  function automatic void stop_here();
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  // Stand in for the scheduler, the PHY and the refresh credit
  always @(posedge clk) begin
    row_cmd_t row_n;
    col_cmd_t col_n;
    if (!rst_n) begin
      row_q      <= '{cmd: ROW_NOP, bank: '0, row: '0};
      col_q      <= '{cmd: COL_NOP, bank: '0, col: '0};
      phy_rvalid <= 0;
      cycle      <= 0;
    end else begin
      cycle <= cycle + 1;

      // Commands reach the slot exactly three cycles after the scheduler's register
      sent_row.push_back(row_q);
      sent_col.push_back(col_q);
      if (sent_row.size() > 3) begin
        row_cmd_t er;
        col_cmd_t ec;
        er = sent_row.pop_front();
        ec = sent_col.pop_front();
        if (init_done && (phy_row != er || phy_col != ec))
          error("command not delayed by three cycles");
      end
      if (phy_wdata != wdata || phy_wsb != wsb) error("write data not passed through");

      // Init sequence at the slot
      if (!init_done && phy_col.cmd != COL_NOP) error("column command during init");
      if (phy_row.cmd == ROW_MRS) begin
        logic [ROW_W-1:0] value;
        unique case (mrs_seen)
          0: value = ROW_W'(tp.rl);
          1: value = ROW_W'(tp.wl);
          2: value = ROW_W'(tp.wr);
          default: value = ROW_W'(tp.rtp);
        endcase
        if (init_done || mrs_seen > 3) error("MRS outside the init sequence");
        if (int'(phy_row.bank) != mrs_seen || phy_row.row != value) error("MRS register or value");
        if (mrs_at != NEVER_CYCLE && cycle - mrs_at < T_MRD) error("MRS spacing below T_MRD");
        if (phy_init_req || !phy_init_done) error("MRS before the PHY init handshake");
        mrs_seen++;
        mrs_at = cycle;
      end else if (phy_row.cmd == ROW_REFAB && refab_at == NEVER_CYCLE) begin
        if (mrs_seen != 4) error("REFAB before the MRS sequence ended");
        if (cycle - mrs_at < T_MRD) error("REFAB too soon after the last MRS");
        refab_at = cycle;
      end else if (phy_row.cmd != ROW_NOP && !init_done) begin
        error("unexpected command during init");
      end
      if (init_done && init_done_at == NEVER_CYCLE) init_done_at = cycle;
      if (!init_done && !hold) error("hold low before init done");
      if ((phy_row.cmd != ROW_NOP || phy_col.cmd != COL_NOP) && init_done && first_cmd_at == NEVER_CYCLE)
        first_cmd_at = cycle;

      // No update acknowledge before the init sequence has ended
      if (!init_done && upd_ack) error("update acknowledge before the init sequence ended");

      // No command at the slot while an acknowledge is up
      if ((upd_ack || quiesce_ack) && (phy_row.cmd != ROW_NOP || phy_col.cmd != COL_NOP))
        error("command at the PHY slot during an acknowledge");
      if ((upd_ack || quiesce_ack) && outstanding != 0) error("acknowledge with reads in flight");

      // The PHY returns read data RL cycles after the slot
      if (phy_col.cmd inside {COL_RD, COL_RDA}) begin
        read_due.push_back(cycle + longint'(tp.rl));
        outstanding++;
      end
      phy_rvalid <= 0;
      if (read_due.size() > 0 && read_due[0] == cycle + 1) begin
        logic [AXI_DATA_W-1:0] line;
        void'(read_due.pop_front());
        line = rand_line();
        phy_rvalid <= 1;
        phy_rdata <= line;
        phy_rsb <= line[SIDEBAND_W-1:0];
        expect_data.push_back(line);
        outstanding--;
      end
      if (rd_valid) begin
        if (expect_data.size() == 0) error("capture without return");
        else if (rd_data != expect_data.pop_front()) error("captured data differs");
      end

      // Issue random traffic while not held, as the scheduler would
      row_n = '{cmd: ROW_NOP, bank: '0, row: '0};
      col_n = '{cmd: COL_NOP, bank: '0, col: '0};
      if (traffic && !hold) begin
        if (rand_next() % 3 != 0) col_n = '{cmd: COL_RD, bank: bank_t'(rand_next()), col: '0};
        if (rand_next() % 4 == 0)
          row_n = '{cmd: ROW_ACT, bank: bank_t'(rand_next()), row: ROW_W'(rand_next())};
      end
      row_q <= row_n;
      col_q <= col_n;
      wdata <= rand_line();
      wsb   <= SIDEBAND_W'(rand_next());
    end
  end

  // Run one hold handshake through the PHY-update or the quiesce port
  task automatic hold_round(bit use_upd, output int ack_after);
    int credit_delay;
    int window;
    credit_delay = int'(rand_next() % 600);
    window = int'(rand_next() % PHY_UPD_MAX);
    @(negedge clk);
    if (use_upd) upd_req = 1;
    else quiesce_req = 1;
    ack_after = 0;
    while (!(use_upd ? upd_ack : quiesce_ack) && ack_after < 4 * ACK_LIMIT) begin
      @(negedge clk);
      ack_after++;
      if (pull_in && ack_after >= credit_delay) refresh_ready = 1;
      if (hold && !refresh_ready) error("hold before the refresh credit");
    end
    repeat (window) begin
      @(negedge clk);
      if (!hold) error("hold dropped during the acknowledge");
    end
    if (use_upd) upd_req = 0;
    else quiesce_req = 0;
    @(negedge clk);
    if (upd_ack || quiesce_ack) error("acknowledge not dropped the cycle after the request");
    if (hold) error("hold not released with the acknowledge");
    refresh_ready = 0;
  endtask

  initial begin
    int ack_after;
    int ack_max;
    $assertoff;
    passed = 0;
    failed = 0;
    errors = 0;
    rng = SEED;
    tp = TIMING_DEFAULT;
    tp.rl = 6'd12;
    traffic = 0;
    init_start = 0;
    phy_init_done = 0;
    upd_req = 0;
    quiesce_req = 0;
    refresh_ready = 0;
    mrs_seen = 0;
    mrs_at = NEVER_CYCLE;
    refab_at = NEVER_CYCLE;
    init_done_at = NEVER_CYCLE;
    first_cmd_at = NEVER_CYCLE;
    outstanding = 0;
    rst_n = 0;
    $asserton;
    repeat (3) @(negedge clk);
    rst_n = 1;

    $display("phy_if: init handshake, MRS sequence and first refresh");
    repeat (5) @(negedge clk);
    check("init_req_waits_for_start", !phy_init_req && hold, "no request before init_start");
    init_start = 1;
    repeat (3) @(negedge clk);
    check("init_req_raised", phy_init_req, "");
    repeat (37) @(negedge clk);
    phy_init_done = 1;
    traffic = 1;
    while (!init_done) @(negedge clk);
    repeat (50) @(negedge clk);
    check("init_sequence",
          errors == 0 && mrs_seen == 4 && refab_at != NEVER_CYCLE &&
          first_cmd_at - refab_at >= longint'(tp.rfcab) && !phy_init_req,
          $sformatf(
          "errors %0d, MRS %0d, REFAB to first command %0d cycles",
          errors,
          mrs_seen,
          first_cmd_at - refab_at
          ));

    // Check that init ends exactly tRFCab after the REFAB at the row slot
    check("init_end_cycle",
          refab_at != NEVER_CYCLE && init_done_at - refab_at == longint'(tp.rfcab), $sformatf(
          "REFAB at cycle %0d, init done at cycle %0d, expected %0d",
          refab_at,
          init_done_at,
          refab_at + longint'(tp.rfcab)
          ));

    $display("phy_if: delay line, write data and read capture under traffic");
    repeat (2000) @(negedge clk);
    check("delay_and_capture", errors == 0 && outstanding >= 0, $sformatf("errors %0d", errors));

    $display("phy_if: PHY updates with reads in flight");
    ack_max = 0;
    for (int round = 0; round < 20; round++) begin
      hold_round(1, ack_after);
      if (ack_after > ack_max) ack_max = ack_after;
      repeat (int'(rand_next() % 300)) @(negedge clk);
    end
    check("phy_update", errors == 0 && ack_max <= ACK_LIMIT, $sformatf(
          "errors %0d, longest request to acknowledge %0d cycles", errors, ack_max));

    $display("phy_if: quiesce for a timing change through the same hold");
    ack_max = 0;
    for (int round = 0; round < 10; round++) begin
      hold_round(0, ack_after);
      if (ack_after > ack_max) ack_max = ack_after;
      repeat (int'(rand_next() % 300)) @(negedge clk);
    end
    check("quiesce", errors == 0 && ack_max <= ACK_LIMIT, $sformatf(
          "errors %0d, longest request to acknowledge %0d cycles", errors, ack_max));

    $display("phy_if: PHY update raised while a quiesce is acknowledged");
    @(negedge clk);
    quiesce_req   = 1;
    refresh_ready = 1;
    while (!quiesce_ack) @(negedge clk);
    upd_req = 1;
    repeat (2) @(negedge clk);
    check("upd_during_quiesce", upd_ack && quiesce_ack && hold, "both acknowledged under one hold");
    quiesce_req = 0;
    repeat (2) @(negedge clk);
    check("quiesce_drops_first", upd_ack && !quiesce_ack && hold, "update still held");
    upd_req = 0;
    @(negedge clk);
    check("both_released", !upd_ack && !hold && errors == 0, $sformatf("errors %0d", errors));
    refresh_ready = 0;

    repeat (200) @(negedge clk);
    check("no_errors_overall", errors == 0, $sformatf("errors %0d", errors));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
