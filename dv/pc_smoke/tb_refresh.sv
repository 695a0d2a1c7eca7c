// lk_refresh unit bench
module tb_refresh;
  import lk_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0001;

  // Single urgent bank: block to REFPB, in cycles
  localparam int URGENT_BOUND = 40;

  // Pull-in from a heavily postponed state until credit_ok_o; with the drain of reads in flight it
  // must fit the 2,048 cycles from a PHY-update request to its acknowledge
  localparam int PULL_IN_BOUND = 1800;

  // Window that a PHY update may hold the PC after credit_ok_o
  localparam int HOLD_WINDOW = PHY_UPD_MAX + 256;

  typedef enum int {
    TRAFFIC_NONE,
    TRAFFIC_RANDOM,
    TRAFFIC_STREAK
  } traffic_e;

  logic                         clk;
  logic                         rst_n;
  timing_t                      tp;
  logic         [          1:0] temp;
  refresh_cfg_t                 cfg;
  logic                         enable;
  logic                         self_refresh;
  tim_status_t                  tim_q;
  logic         [NUM_BANKS-1:0] pending;
  row_cmd_t                     row_q;
  col_cmd_t                     col_q;
  logic                         pull_in;
  logic                         credit_ok;
  logic                         req_valid;
  aux_row_t                     req;
  logic                         req_ready;
  logic                         hold_q;
  logic                         stage_valid;
  aux_row_t                     stage;
  logic                         ack_q;
  logic         [NUM_BANKS-1:0] block;
  logic                         urgent;
  logic                         need;
  logic                         hold;

  traffic_e                     traffic;
  row_cmd_e                     inject;
  logic                         block_all;
  int                           streak_bank;
  int unsigned                  rng;
  longint                       block_start        [NUM_BANKS];
  int                           urgent_latency_max;
  int                           owed_peak;
  int                           passed;
  int                           failed;

  `include "tb_dram.svh"
  `include "tb_util.svh"

lk_refresh u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .timing_i      (tp),
      .temp_i        (temp),
      .enable_i      (enable),
      .self_refresh_i(self_refresh),
      .tim_i         (tim_q),
      .bank_pending_i(pending),
      .issued_i      (row_q),
      .pull_in_i     (pull_in),
      .credit_ok_o   (credit_ok),
      .req_valid_o   (req_valid),
      .req_o         (req),
      .req_ready_i   (req_ready),
      .block_bank_o  (block),
      .urgent_o      (urgent),
      .need_o        (need)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  assign req_ready = ack_q;

  function automatic int pick_pending();
    int b;
    for (int tries = 0; tries < 8; tries++) begin
      b = int'(rand_next() % NUM_BANKS);
      if (pending[b]) return b;
    end
    return -1;
  endfunction

  // Stand in for the scheduler: aux first, then its own row and column picks
  always @(posedge clk) begin
    row_cmd_t row_n;
    col_cmd_t col_n;
    bit take;
    bit fire;
    bit drop;
    bit injected;
    int b;
    if (!rst_n) begin
      row_q       <= '{cmd: ROW_NOP, bank: '0, row: '0};
      col_q       <= '{cmd: COL_NOP, bank: '0, col: '0};
      tim_q       <= '0;
      hold_q      <= 1;
      stage_valid <= 0;
      stage       <= '{cmd: ROW_NOP, bank: '0, row: '0};
      ack_q       <= 0;
    end else begin
      model_step(row_q, col_q);

      // Track the highest owed count of any bank
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (int'(u_dut.debt_q[k]) > owed_peak) owed_peak = int'(u_dut.debt_q[k]);
      end

      // Measure the urgent refresh latency from the block
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (block[k] && u_dut.urgent[k] && block_start[k] == NEVER) block_start[k] = cycle_now;
      end

      row_n = '{cmd: ROW_NOP, bank: '0, row: '0};
      col_n = '{cmd: COL_NOP, bank: '0, col: '0};

      // Fire or retire the staged command, then take a new request into an empty stage
      fire = stage_valid && !hold_q && !aux_clash(stage, row_q, col_q) && aux_ok(stage, tim_q);
      drop = stage_valid && !hold_q && !aux_clash(stage, row_q, col_q) && stage.cmd == ROW_PRE &&
          !tim_q.open[stage.bank];
      if (fire) begin
        row_n = '{cmd: stage.cmd, bank: stage.bank, row: stage.row};
        if (stage.cmd == ROW_REFPB && block_start[stage.bank] != NEVER) begin
          if (int'(cycle_now - block_start[stage.bank]) > urgent_latency_max)
            urgent_latency_max = int'(cycle_now - block_start[stage.bank]);
          block_start[stage.bank] = NEVER;
        end
        if (stage.cmd == ROW_REFAB) begin
          for (int k = 0; k < NUM_BANKS; k++) block_start[k] = NEVER;
        end
      end

      // Issue a power or apply command once the row slot and the stage are free
      injected = 0;
      if (inject != ROW_NOP && !fire && !stage_valid && !req_valid && row_q.cmd == ROW_NOP &&
          col_q.cmd == COL_NOP && aux_ok(
              '{cmd: inject, bank: '0, row: '0}, tim_q
          )) begin
        row_n    = '{cmd: inject, bank: '0, row: '0};
        inject   = ROW_NOP;
        injected = 1;
      end
      take = req_valid && !stage_valid && !aux_clash(req, row_q, col_q);
      ack_q <= take;
      if (take) stage <= req;
      stage_valid <= take || (stage_valid && !fire && !drop);
      hold_q <= hold;

      // Keep own commands off the staged command's bank, and off every bank for a whole-slot one
      if (!hold_q && traffic != TRAFFIC_NONE && !block_all && !injected &&
          !(stage_valid && !(stage.cmd inside {ROW_PRE, ROW_REFPB}))) begin
        if (traffic == TRAFFIC_STREAK) b = streak_bank;
        else b = pick_pending();
        if (b >= 0 && !block[b] && bank_open[b] && !(stage_valid && int'(stage.bank) == b)) begin
          bit write;
          write = (traffic == TRAFFIC_RANDOM) && ((rand_next() & 1) != 0);
          if (can_col(b, write, cycle_now))
            col_n = '{cmd: write ? COL_WR : COL_RD, bank: bank_t'(b), col: '0};
        end
        if (row_n.cmd == ROW_NOP && !stage_valid) begin
          if (traffic == TRAFFIC_STREAK) b = streak_bank;
          else b = pick_pending();
          if (b >= 0 && !(col_n.cmd != COL_NOP && int'(col_n.bank) == b)) begin
            if (!block[b] && !bank_open[b] && can_act(b, cycle_now))
              row_n = '{cmd: ROW_ACT, bank: bank_t'(b), row: '0};
            else if (traffic == TRAFFIC_RANDOM && bank_open[b] && (rand_next() % 16 == 0) &&
                     can_pre(
                    b, cycle_now
                ))
              row_n = '{cmd: ROW_PRE, bank: bank_t'(b), row: '0};
          end
        end
      end

      tim_q <= status_at(cycle_now);
      row_q <= row_n;
      col_q <= col_n;
    end
  end

  task automatic restart(refresh_cfg_t new_cfg, logic [1:0] new_temp);
    @(negedge clk);
    rst_n = 0;
    cfg = new_cfg;
    temp = new_temp;
    enable = 1;
    self_refresh = 0;
    pull_in = 0;
    hold = 0;
    pending = '0;
    traffic = TRAFFIC_NONE;
    inject = ROW_NOP;
    block_all = 0;
    urgent_latency_max = 0;
    owed_peak = 0;
    for (int k = 0; k < NUM_BANKS; k++) block_start[k] = NEVER;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Wait for a command given to the stand-in to issue
  task automatic issue(row_cmd_e cmd);
    @(negedge clk);
    inject = cmd;
    while (inject != ROW_NOP) @(negedge clk);
  endtask

  // Power down idle and wake for a streak when the credit runs short. Every bank then owes as
  // much as power-down allows.
  task automatic power_down_wake(int bank);
    traffic = TRAFFIC_NONE;
    pending = '0;
    while (need) @(negedge clk);
    enable = 0;
    hold   = 1;
    if (bank_open != '0) issue(ROW_PREA);
    issue(ROW_PDE);
    while (credit_ok) @(negedge clk);
    issue(ROW_PDX);
    run(int'(tp.xp) - 2);
    enable = 1;
    hold = 0;
    streak_bank = bank;
    pending[bank] = 1'b1;
    traffic = TRAFFIC_STREAK;
  endtask

  // Mimic a timing apply that finds no safe point. Idle-bank refresh stops for the 1,024 cycles
  // of the wait, so every bank comes out of it owing more.
  task automatic timing_apply(int bank);
    logic [NUM_BANKS-1:0] kept;
    kept = pending;
    pending = '1;
    run(1024);
    block_all = 1;
    run(4);
    issue(ROW_PREA);
    while (bank_open != '0) @(negedge clk);
    pull_in = !credit_ok;
    while (!credit_ok) @(negedge clk);
    pull_in = 0;
    hold = 1;
    run(40);
    hold = 0;
    block_all = 0;
    pending = kept;
    pending[bank] = 1'b1;
  endtask

  function automatic string summary();
    return $sformatf(
        "violations %0d, REFPB %0d, REFAB %0d, peak debt %0.3f, most owed %0d",
        model_errors,
        refpb_count,
        refab_count,
        real'(debt_peak) / real'(tp.refi),
        owed_peak
    );
  endfunction

  // Expected refresh commands for a span at one rate, per bank
  function automatic int expected_refpb(int cycles, int rate);
    return (cycles * rate * NUM_BANKS) / int'(tp.refi);
  endfunction

  initial begin
    int lat;
    int lat_max;
    int exp_count;
    int owed_at_switch;
    int refabs_before;
    int switched_urgent;
    int most_owed;
    $assertoff;
    passed = 0;
    failed = 0;
    rng = SEED;
    tp = TIMING_DEFAULT;
    rst_n = 0;
    $asserton;

    $display("refresh: idle per-bank at 1x");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd0);
    run(40000);
    exp_count = expected_refpb(40000, 1);
    check("idle_per_bank",
          model_errors == 0 && refpb_count >= exp_count - 64 && refpb_count <= exp_count + 64,
          summary());

    $display("refresh: random traffic on every bank, 1x then 4x with refreshes owed");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd0);
    pending = '1;
    traffic = TRAFFIC_RANDOM;
    run(40000);
    $display("  debt peak at 1x: %0.3f", real'(debt_peak) / real'(tp.refi));
    temp = 2'd2;
    run(30000);
    check("busy_temperature_rise", model_errors == 0, summary());

    $display("refresh: row-hit streak on bank 5 at 4x");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd3);
    streak_bank = 5;
    pending = '0;
    pending[5] = 1'b1;
    traffic = TRAFFIC_STREAK;
    run(30000);
    check("streak_stopped",
          model_errors == 0 && urgent_latency_max > 0 && urgent_latency_max <= URGENT_BOUND,
          $sformatf("%s, urgent block to REFPB %0d cycles", summary(), urgent_latency_max));

    $display("refresh: all-bank mode, idle and busy at 2x");
    restart('{enable: 1'b1, mode: REF_ALL_BANK}, 2'd1);
    run(20000);
    exp_count = (20000 * 2) / int'(tp.refi);
    check("idle_all_bank", model_errors == 0 && refab_count >= exp_count - 1 && refpb_count == 0,
          summary());
    pending = '1;
    traffic = TRAFFIC_RANDOM;
    run(40000);
    check("busy_all_bank", model_errors == 0 && refpb_count == 0, summary());

    $display("refresh: pull-in before a held window, busy at 4x");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd2);
    pending = '1;
    traffic = TRAFFIC_RANDOM;
    run(20000);
    lat_max = 0;
    for (int round = 0; round < 6; round++) begin
      @(negedge clk);
      pull_in = 1;
      lat = 0;
      while (!credit_ok && lat < 4 * PULL_IN_BOUND) begin
        @(negedge clk);
        lat++;
      end
      if (lat > lat_max) lat_max = lat;
      $display("  round %0d: credit after %0d cycles", round, lat);
      pull_in = 0;
      hold = 1;
      run(HOLD_WINDOW);
      hold = 0;
      run(3000 + round * 500);
    end
    check("pull_in_cover", model_errors == 0 && lat_max <= PULL_IN_BOUND, $sformatf(
          "%s, longest pull-in %0d cycles", summary(), lat_max));

    $display("refresh: pull-in in all-bank mode at 4x");
    restart('{enable: 1'b1, mode: REF_ALL_BANK}, 2'd2);
    pending = '1;
    traffic = TRAFFIC_RANDOM;
    run(20000);
    lat_max = 0;
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      pull_in = 1;
      lat = 0;
      while (!credit_ok && lat < 4 * PULL_IN_BOUND) begin
        @(negedge clk);
        lat++;
      end
      if (lat > lat_max) lat_max = lat;
      $display("  round %0d: credit after %0d cycles", round, lat);
      pull_in = 0;
      hold = 1;
      run(HOLD_WINDOW);
      hold = 0;
      run(4000);
    end
    check("pull_in_all_bank", model_errors == 0 && lat_max <= PULL_IN_BOUND, $sformatf(
          "%s, longest pull-in %0d cycles", summary(), lat_max));

    $display("refresh: self-refresh pauses the debt");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd0);
    pending = '1;
    traffic = TRAFFIC_RANDOM;
    run(20000);
    traffic = TRAFFIC_NONE;
    run(200);
    @(negedge clk);
    enable = 0;
    self_refresh = 1;
    debt_frozen = 1;
    hold = 1;
    run(60000);
    check("self_refresh_quiet", model_errors == 0 && !req_valid && block == '0, summary());
    @(negedge clk);
    hold = 0;
    enable = 1;
    self_refresh = 0;
    debt_frozen = 0;
    traffic = TRAFFIC_RANDOM;
    run(30000);
    check("self_refresh_resume", model_errors == 0, summary());

    $display("refresh: no debt before the init sequence ends");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd3);
    @(negedge clk);
    rst_n = 0;
    enable = 0;
    debt_frozen = 1;
    run(2);
    rst_n = 1;
    run(20000);
    check("init_no_debt", u_dut.debt_q == '0 && !req_valid && !need, summary());
    enable = 1;
    debt_frozen = 0;
    run(20000);
    check("init_then_refresh", model_errors == 0 && refpb_count > 0, summary());

    $display("refresh: switch to all-bank mode with one bank far behind");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd3);
    streak_bank = 5;
    pending = '0;
    pending[5] = 1'b1;
    traffic = TRAFFIC_STREAK;
    run(20000);
    traffic = TRAFFIC_NONE;
    pending = '0;
    cfg.mode = REF_ALL_BANK;
    temp = 2'd1;
    run(4000);
    lat = 0;
    for (int k = 0; k < 2000; k++) begin
      @(negedge clk);
      if (!need) lat++;
    end
    check("all_bank_switch", model_errors == 0 && lat >= 1800, $sformatf(
          "%s, %0d of 2000 idle cycles without need", summary(), lat));

    $display("refresh: all-bank switch while the streak bank is urgent");
    switched_urgent = 0;
    for (int offset = 0; offset < 24; offset += 2) begin
      restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd3);
      streak_bank = 5;
      pending = '0;
      pending[5] = 1'b1;
      traffic = TRAFFIC_STREAK;
      while (u_dut.debt_q[5] < 4'd8) @(negedge clk);
      run(offset);
      owed_at_switch = int'(u_dut.debt_q[5]);
      if (owed_at_switch == 8) switched_urgent++;
      refabs_before = refab_count;
      cfg.mode = REF_ALL_BANK;
      lat = 0;
      while (refab_count == refabs_before && lat < 3000) begin
        @(negedge clk);
        lat++;
      end
      run(3000 - lat);
      check($sformatf("switch_at_urgency_%0d", offset),
            model_errors == 0 && owed_peak <= 8 && refab_count > refabs_before, $sformatf(
            "%s, bank 5 owed %0d at the switch, first REFAB after %0d cycles",
            summary(),
            owed_at_switch,
            lat
            ));
    end
    check("switch_at_urgency_reached", switched_urgent > 0, $sformatf(
          "%0d of 12 switches found bank 5 urgent", switched_urgent));

    $display(
        "refresh: busy banks after a power-down wake and a timing apply, then an all-bank switch");
    switched_urgent = 0;
    for (int offset = 0; offset < 24; offset += 2) begin
      restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd3);
      run(2000);
      power_down_wake(5);
      timing_apply(5);
      pending = '1;
      traffic = TRAFFIC_RANDOM;
      while (!urgent) @(negedge clk);
      run(offset);
      if (urgent) switched_urgent++;
      most_owed = 0;
      for (int k = 0; k < NUM_BANKS; k++) begin
        if (int'(u_dut.debt_q[k]) > most_owed) most_owed = int'(u_dut.debt_q[k]);
      end
      refabs_before = refab_count;
      cfg.mode = REF_ALL_BANK;
      run(3000);
      check($sformatf("wake_apply_switch_%0d", offset),
            model_errors == 0 && owed_peak <= 8 && refab_count > refabs_before, $sformatf(
            "%s, a bank owed %0d at the switch", summary(), most_owed));
    end
    check("wake_apply_switch_reached", switched_urgent > 0, $sformatf(
          "%0d of 12 switches found a bank urgent", switched_urgent));

    $display("refresh: rate changes under random traffic");
    restart('{enable: 1'b1, mode: REF_PER_BANK}, 2'd0);
    pending = '1;
    traffic = TRAFFIC_RANDOM;
    for (int step = 0; step < 12; step++) begin
      temp = 2'(rand_next() % 4);
      run(4000 + int'(rand_next() % 4000));
    end
    check("rate_changes", model_errors == 0, summary());

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
