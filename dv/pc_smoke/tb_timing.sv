// lk_timing unit bench
module tb_timing;
  import lk_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0005;
  localparam int RANDOM_SETS = 100;
  localparam int RUN_CYCLES = 6000;

  // Nothing issues while the status waits out the growth from the reset set
  localparam int SETTLE = 600;

  typedef enum int {
    MODE_TRAFFIC,
    MODE_CLOSE,
    MODE_LOW_POWER
  } mode_e;

  logic                            clk;
  logic                            rst_n;
  timing_t                         tp;
  logic                      [1:0] temp;
  row_cmd_t                        row_q;
  col_cmd_t                        col_q;
  tim_status_t                     status;
  lk_sched_pkg::bank_ready_t       early;
  lk_sched_pkg::bank_ready_t       early_past;

  longint                          check_from;
  mode_e                           mode;
  int                              mode_left;
  bit                              to_self_refresh;
  int                              exit_delay;
  int unsigned                     rng;
  int                              passed;
  int                              failed;

  int                              unsound;
  int                              incomplete;
  int                              uncovered;
  int                              compared;
  int                              issued          [ROW_SRX+1];
  int                              columns;
  int                              fast_acts;
  longint                          exit_at;

  `include "tb_dram.svh"
  `include "tb_util.svh"

lk_timing u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .timing_i (tp),
      .row_cmd_i(row_q),
      .col_cmd_i(col_q),
      .status_o (status),
      .early_o  (early)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  function automatic int rand_range(int low, int high);
    return low + int'(rand_next() % (high - low + 1));
  endfunction

  // Pick a random set bit, or -1 for none
  function automatic int pick_bank(logic [NUM_BANKS-1:0] mask);
    int start;
    if (mask == '0) return -1;
    start = int'(rand_next() % NUM_BANKS);
    for (int k = 0; k < NUM_BANKS; k++) begin
      if (mask[(start+k)%NUM_BANKS]) return (start + k) % NUM_BANKS;
    end
    return -1;
  endfunction

  function automatic void report(ref int count, input string what);
    count++;
    if (count <= 6) $display("  cycle %0d: %s", cycle_now, what);
  endfunction

  // Compare one status bit with the rules, both ways when the cycle allows it
  function automatic void compare_bit(bit seen, bit expected, bit both_ways, string name);
    if (seen && !expected)
      report(unsound, $sformatf("status allows %s, which the rules forbid", name));
    if (both_ways && expected && !seen)
      report(incomplete, $sformatf("rules allow %s, which the status withholds", name));
  endfunction

  // Status of cycle t is for a command in cycle t + 1, counting the commands up to cycle t - 1. It is
  // exact only when nothing issued in cycle t and no auto-precharge takes effect in cycle t or t + 1,
  // because the status cannot see those. REFPB also waits tRC after the bank's ACT in lk_timing, which
  // the rules do not ask for, so it is compared both ways only where tRAS + tRP covers tRC.
  function automatic void check_status(tim_status_t seen, bit quiet);
    tim_status_t expected;
    bit refpb_exact;
    expected = status_at(cycle_now + 1);
    quiet = quiet && ap_close_last < cycle_now;
    refpb_exact = quiet && t_rc <= t_ras + t_rp;
    compared += quiet;
    for (int b = 0; b < NUM_BANKS; b++) begin
      compare_bit(seen.act_ok[b], expected.act_ok[b], quiet, $sformatf("ACT b%0d", b));
      compare_bit(seen.pre_ok[b], expected.pre_ok[b], quiet, $sformatf("PRE b%0d", b));
      compare_bit(seen.rd_ok[b], expected.rd_ok[b], quiet, $sformatf("RD b%0d", b));
      compare_bit(seen.wr_ok[b], expected.wr_ok[b], quiet, $sformatf("WR b%0d", b));
      compare_bit(seen.refpb_ok[b], expected.refpb_ok[b], refpb_exact, $sformatf("REFPB b%0d", b));
    end
    compare_bit(seen.prea_ok, expected.prea_ok, quiet, "PREA");
    compare_bit(seen.refab_ok, expected.refab_ok, quiet, "REFAB");
    compare_bit(seen.pde_ok, expected.pde_ok, quiet, "PDE");
    compare_bit(seen.pdx_ok, expected.pdx_ok, quiet, "PDX");
    compare_bit(seen.sre_ok, expected.sre_ok, quiet, "SRE");
    compare_bit(seen.srx_ok, expected.srx_ok, quiet, "SRX");
  endfunction

  // The early readiness of one cycle must allow every bank command that the next status allows
  function automatic void check_early(tim_status_t seen, lk_sched_pkg::bank_ready_t prior);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (seen.act_ok[b] && !prior.act_ok[b])
        report(uncovered, $sformatf("ACT b%0d not in early", b));
      if (seen.pre_ok[b] && !prior.pre_ok[b])
        report(uncovered, $sformatf("PRE b%0d not in early", b));
      if (seen.rd_ok[b] && !prior.rd_ok[b]) report(uncovered, $sformatf("RD b%0d not in early", b));
      if (seen.wr_ok[b] && !prior.wr_ok[b]) report(uncovered, $sformatf("WR b%0d not in early", b));
    end
  endfunction

  // Choose the commands of the next cycle from the status, masked with the commands of this cycle as
  // the scheduler does
  task automatic choose(tim_status_t seen, output row_cmd_t row, output col_cmd_t col);
    tim_status_t current;
    bit slot_free;
    logic [NUM_BANKS-1:0] act_ok, pre_ok, rd_ok, wr_ok, refpb_ok;
    int b;
    int pick;
    current = status_at(cycle_now);
    act_ok = seen.act_ok & current.act_ok;
    pre_ok = seen.pre_ok & current.pre_ok;
    rd_ok = seen.rd_ok & current.rd_ok;
    wr_ok = seen.wr_ok & current.wr_ok;
    refpb_ok = seen.refpb_ok & current.refpb_ok;
    row = '{cmd: ROW_NOP, bank: '0, row: '0};
    col = '{cmd: COL_NOP, bank: '0, col: '0};
    if (cycle_now < check_from) return;

    // Take a command that needs the whole slot only after an empty cycle, as the scheduler does
    slot_free = row_q.cmd == ROW_NOP && col_q.cmd == COL_NOP;
    current.prea_ok &= slot_free;
    current.refab_ok &= slot_free;
    current.pde_ok &= slot_free;
    current.pdx_ok &= slot_free;
    current.sre_ok &= slot_free;
    current.srx_ok &= slot_free;

    mode_left--;
    unique case (mode)
      MODE_TRAFFIC: begin
        if (mode_left <= 0) begin
          mode = MODE_CLOSE;
          to_self_refresh = (rand_next() % 3) == 0;
          exit_delay = (rand_next() % 2 == 0) ? 0 : rand_range(1, 20);
        end

        // Open banks soon after an exit, to meet the end of tXP or tXS
        pick = int'(rand_next() % 16);
        if (pick < 6 || cycle_now <= exit_at + 4) begin
          b = pick_bank(act_ok);
          if (b >= 0) row = '{cmd: ROW_ACT, bank: bank_t'(b), row: '0};
        end else if (pick < 9) begin
          b = pick_bank(pre_ok);
          if (b >= 0) row = '{cmd: ROW_PRE, bank: bank_t'(b), row: '0};
        end else if (pick == 9) begin
          b = pick_bank(refpb_ok);
          if (b >= 0) row = '{cmd: ROW_REFPB, bank: bank_t'(b), row: '0};
        end else if (pick == 10 && seen.prea_ok && current.prea_ok) begin
          row = '{cmd: ROW_PREA, bank: '0, row: '0};
        end else if (pick == 11 && seen.refab_ok && current.refab_ok) begin
          row = '{cmd: ROW_REFAB, bank: '0, row: '0};
        end

        // A column command, never beside a command that needs the whole slot
        if (row.cmd inside {ROW_NOP, ROW_ACT, ROW_PRE, ROW_REFPB} && rand_next() % 3 != 0) begin
          if (row.cmd != ROW_NOP) begin
            rd_ok[row.bank] = 0;
            wr_ok[row.bank] = 0;
          end
          pick = int'(rand_next() % 4);
          b = pick_bank(pick < 2 ? rd_ok : wr_ok);
          if (b >= 0) begin
            col = '{cmd: col_cmd_e'(pick + 1), bank: bank_t'(b), col: '0};
            columns++;
          end
        end
      end

      // Close every bank, then enter power-down or self-refresh once the status allows it
      MODE_CLOSE: begin
        if (seen.open != '0) begin
          if (seen.prea_ok && current.prea_ok) begin
            row = '{cmd: ROW_PREA, bank: '0, row: '0};
          end else if (rand_next() % 4 == 0) begin
            b = pick_bank(pre_ok);
            if (b >= 0) row = '{cmd: ROW_PRE, bank: bank_t'(b), row: '0};
          end
        end else if (to_self_refresh && seen.sre_ok && current.sre_ok) begin
          row  = '{cmd: ROW_SRE, bank: '0, row: '0};
          mode = MODE_LOW_POWER;
        end else if (!to_self_refresh && seen.pde_ok && current.pde_ok) begin
          row  = '{cmd: ROW_PDE, bank: '0, row: '0};
          mode = MODE_LOW_POWER;
        end
      end

      MODE_LOW_POWER: begin
        if ((seen.pdx_ok && current.pdx_ok) || (seen.srx_ok && current.srx_ok)) begin
          if (exit_delay == 0) begin
            row = '{cmd: current.pdx_ok ? ROW_PDX : ROW_SRX, bank: '0, row: '0};
            mode = MODE_TRAFFIC;
            mode_left = rand_range(20, 400);
            exit_at = cycle_now;
          end else begin
            exit_delay--;
          end
        end
      end

      default: ;
    endcase
  endtask

  // Check the status of each cycle, apply its commands to the rules and place the next ones
  always @(posedge clk) begin
    row_cmd_t row_n;
    col_cmd_t col_n;
    if (!rst_n) begin
      row_q <= '{cmd: ROW_NOP, bank: '0, row: '0};
      col_q <= '{cmd: COL_NOP, bank: '0, col: '0};
      early_past <= '0;
    end else begin
      if (cycle_now >= check_from) begin
        check_status(status, row_q.cmd == ROW_NOP && col_q.cmd == COL_NOP);
        check_early(status, early_past);
      end
      early_past <= early;

      if (row_q.cmd == ROW_ACT && exit_at != NEVER && cycle_now <= exit_at + 3) fast_acts++;
      issued[row_q.cmd]++;
      model_step(row_q, col_q);

      choose(status, row_n, col_n);
      row_q <= row_n;
      col_q <= col_n;
    end
  end

  // Run one set from reset
  task automatic run_set(string name, timing_t values);
    @(negedge clk);
    rst_n = 0;
    tp = values;
    model_reset();
    debt_frozen = 1;
    check_from = SETTLE;
    mode = MODE_TRAFFIC;
    mode_left = rand_range(20, 400);
    exit_at = NEVER;
    unsound = 0;
    incomplete = 0;
    uncovered = 0;
    compared = 0;
    columns = 0;
    fast_acts = 0;
    foreach (issued[k]) issued[k] = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    repeat (SETTLE + RUN_CYCLES) @(negedge clk);
    check(name,
          model_errors == 0 && unsound == 0 && incomplete == 0 && uncovered == 0 &&
          issued[ROW_PDX] > 0 && issued[ROW_SRX] > 0 && issued[ROW_PREA] > 0 && columns > 0 &&
          (tp.xp > 2 || fast_acts > 0),
          $sformatf(
          "violations %0d, unsound %0d, incomplete %0d in %0d quiet cycles, early misses %0d, ACT %0d, column %0d, PREA %0d, PDE %0d, SRE %0d, ACT within 3 of an exit %0d",
          model_errors,
          unsound,
          incomplete,
          compared,
          uncovered,
          issued[ROW_ACT],
          columns,
          issued[ROW_PREA],
          issued[ROW_PDE],
          issued[ROW_SRE],
          fast_acts
          ));
  endtask

  // Draw a legal set with short spacings, and tXP and tXS often 1 or 2
  function automatic timing_t random_set();
    timing_t values;
    values = TIMING_DEFAULT;
    values.rcd = T_W'(rand_range(1, 9));
    values.rp = T_W'(rand_range(1, 9));
    values.ras = T_W'(rand_range(1, 18));
    values.rc = T_W'(rand_range(1, 27));
    values.rrd_s = T_W'(rand_range(1, 4));
    values.rrd_l = T_W'(rand_range(1, 6));
    values.faw = T_W'(rand_range(1, 16));
    values.ccd_s = T_W'(rand_range(1, 3));
    values.ccd_l = T_W'(rand_range(2, 5));
    values.wtr_s = T_W'(rand_range(1, 4));
    values.wtr_l = T_W'(rand_range(1, 6));
    values.rtw = T_W'(rand_range(1, 5));
    values.wr = T_W'(rand_range(1, 10));
    values.rtp = T_W'(rand_range(1, 5));
    values.rfcab = T_LONG_W'(rand_range(1, 40));
    values.rfcpb = T_LONG_W'(rand_range(1, 30));
    values.rrefd = T_W'(rand_range(1, 6));
    values.xp = T_W'((rand_next() % 2 == 0) ? rand_range(1, 2) : rand_range(1, 8));
    values.xs = T_LONG_W'((rand_next() % 2 == 0) ? rand_range(1, 2) : rand_range(1, 40));
    values.rl = T_W'(rand_range(1, 14));
    values.wl = T_W'(rand_range(1, 8));
    return values;
  endfunction

  initial begin
    timing_t values;
    $assertoff;
    passed = 0;
    failed = 0;
    rng = SEED;
    temp = 2'd0;
    tp = TIMING_DEFAULT;
    rst_n = 0;
    check_from = SETTLE;
    exit_at = NEVER;
    model_reset();
    $asserton;

    $display("timing: default set");
    run_set("default_set", TIMING_DEFAULT);

    // Register values of a set with tXP = 2
    $display("timing: set with tXP 2");
    values = TIMING_DEFAULT;
    {values.rc, values.ras, values.rp, values.rcd} = {6'h1C, 6'h12, 6'h0A, 6'h04};
    {values.faw, values.rrd_l, values.rrd_s} = {6'h0C, 6'h02, 6'h01};
    {values.wtr_l, values.wtr_s, values.ccd_l, values.ccd_s} = {6'h02, 6'h03, 6'h04, 6'h02};
    {values.rrefd, values.rtp, values.wr, values.rtw} = {6'h06, 6'h04, 6'h0B, 6'h02};
    {values.rfcab, values.refi} = {9'h0DF, 12'h8F6};
    {values.xs, values.rfcpb} = {9'h082, 9'h086};
    {values.wl, values.rl, values.xp} = {6'h04, 6'h0A, 6'h02};
    run_set("short_xp_set", values);

    $display("timing: smallest legal set");
    values = '{
        rcd: 1,
        rp: 1,
        ras: 1,
        rc: 1,
        rrd_s: 1,
        rrd_l: 1,
        faw: 1,
        ccd_s: 1,
        ccd_l: 2,
        wtr_s: 1,
        wtr_l: 1,
        rtw: 1,
        wr: 1,
        rtp: 1,
        refi: 1,
        rfcab: 1,
        rfcpb: 1,
        rrefd: 1,
        xp: 1,
        xs: 1,
        rl: 1,
        wl: 1
    };
    run_set("smallest_set", values);

    $display("timing: every spacing 2");
    values = '{
        rcd: 2,
        rp: 2,
        ras: 2,
        rc: 2,
        rrd_s: 2,
        rrd_l: 2,
        faw: 2,
        ccd_s: 2,
        ccd_l: 2,
        wtr_s: 2,
        wtr_l: 2,
        rtw: 2,
        wr: 2,
        rtp: 2,
        refi: 2,
        rfcab: 2,
        rfcpb: 2,
        rrefd: 2,
        xp: 2,
        xs: 2,
        rl: 2,
        wl: 2
    };
    run_set("twos_set", values);

    $display("timing: %0d random legal sets", RANDOM_SETS);
    for (int k = 0; k < RANDOM_SETS; k++) run_set($sformatf("random_set_%0d", k), random_set());

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
