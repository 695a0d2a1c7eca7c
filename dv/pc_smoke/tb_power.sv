// lk_power unit bench
module tb_power;
  import lk_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0002;
  localparam int unsigned PD_IDLE = 64;
  localparam int unsigned SR_IDLE = 3000;

  // Entry after the idle timer: settle, PREA, tRP, PDE or SRE, with margin
  localparam int ENTRY_SLACK = 40;

  // Arrival to first read out of power-down: tXP from PDE, PDX, tXP, ACT, tRCD, with margin
  localparam int PD_EXIT_BOUND = 2 * 4 + 7 + 8;

  logic               clk;
  logic               rst_n;
  timing_t            tp;
  logic         [1:0] temp;
  power_cfg_t         cfg;
  logic               enable;
  logic               wake;
  logic               queue_empty;
  logic               clean;
  tim_status_t        tim_q;
  logic               req_valid;
  aux_row_t           req;
  logic               req_ready;
  logic               block;
  power_state_e       state;
  logic               hold;
  logic               hold_q;
  logic               stage_valid;
  aux_row_t           stage;
  logic               ack_q;
  row_cmd_t           row_q;
  col_cmd_t           col_q;

  int                 work;
  int                 arrivals;
  bit                 arrive;
  bit                 arrive_on_sre;
  bit                 race_q;
  longint             idle_since;
  longint             idle_before;
  longint             entry_from;
  longint             arrive_at;
  longint             sre_race_at;
  int                 entry_late_max;
  int                 entry_early;
  int                 pd_exit_max;
  int                 sr_race_wait;
  int                 pde_count;
  int                 sre_count;
  int                 wake_cycles;
  int                 wake_expected;
  int                 wake_count;
  int                 wake_wrong;
  bit                 pd_to_sr;
  int                 pd_sr_count;
  int                 pd_sr_gaps;
  int unsigned        rng;
  int                 passed;
  int                 failed;

  `include "tb_dram.svh"
  `include "tb_util.svh"

lk_power u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .timing_i     (tp),
      .enable_i     (enable),
      .wake_i       (wake),
      .queue_empty_i(queue_empty),
      .ccol_clean_i (clean),
      .tim_i        (tim_q),
      .req_valid_o  (req_valid),
      .req_o        (req),
      .req_ready_i  (req_ready),
      .block_o      (block),
      .state_o      (state)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  // Hold the queue as lk_pc does, except in the cycles that lk_power requests a command
  assign hold = block && !req_valid;
  assign req_ready = ack_q;
  assign wake = arrive || race_q;
  assign queue_empty = (work == 0);

  // Stand in for the scheduler: stage each request and answer it a cycle later, and serve queued
  // work with ACT and RD, leaving rows open
  always @(posedge clk) begin
    row_cmd_t row_n;
    col_cmd_t col_n;
    bit take;
    bit fire;
    int b;
    if (!rst_n) begin
      row_q       <= '{cmd: ROW_NOP, bank: '0, row: '0};
      col_q       <= '{cmd: COL_NOP, bank: '0, col: '0};
      tim_q       <= '0;
      race_q      <= 0;
      hold_q      <= 1;
      stage_valid <= 0;
      stage       <= '{cmd: ROW_NOP, bank: '0, row: '0};
      ack_q       <= 0;
    end else begin
      model_step(row_q, col_q);
      // A request that arrives in the last cycles before PDE does not cancel it, so measure such an
      // entry from the idle time that the request ended
      if (row_q.cmd == ROW_PDE) begin
        entry_from = (idle_since != NEVER) ? idle_since : idle_before;
        pde_count++;
        if (int'(cycle_now - entry_from) - int'(PD_IDLE) > entry_late_max)
          entry_late_max = int'(cycle_now - entry_from) - int'(PD_IDLE);
        if (idle_since != NEVER && int'(cycle_now - idle_since) < int'(PD_IDLE) / 2) entry_early++;
      end
      if (row_q.cmd == ROW_SRE) sre_count++;

      // Follow a quiet power-down into self-refresh, which holds the queue from PDE to SRE
      if (row_q.cmd == ROW_PDE) pd_to_sr = 1;
      if (work != 0 || wake || !enable) pd_to_sr = 0;
      if (pd_to_sr && !block) pd_sr_gaps++;
      if (pd_to_sr && row_q.cmd == ROW_SRE) begin
        pd_sr_count++;
        pd_to_sr = 0;
      end

      // Measure each wake state against tXP or tXS
      if (row_q.cmd == ROW_PDX) wake_expected = int'(tp.xp);
      if (row_q.cmd == ROW_SRX) wake_expected = int'(tp.xs);
      if (state == PWR_WAKE) begin
        wake_cycles++;
      end else if (wake_cycles != 0) begin
        wake_count++;
        if (wake_cycles != wake_expected) wake_wrong++;
        wake_cycles = 0;
      end

      row_n = '{cmd: ROW_NOP, bank: '0, row: '0};
      col_n = '{cmd: COL_NOP, bank: '0, col: '0};

      // Fire the staged command, then take a new request into an empty stage
      fire  = stage_valid && !hold_q && !aux_clash(stage, row_q, col_q) && aux_ok(stage, tim_q);
      if (fire) row_n = '{cmd: stage.cmd, bank: stage.bank, row: stage.row};
      take = req_valid && !stage_valid && !aux_clash(req, row_q, col_q);
      ack_q <= take;
      if (take) stage <= req;
      stage_valid <= take || (stage_valid && !fire);
      hold_q <= hold;

      // A request arrives in the cycle that SRE sits in the command register
      race_q <= arrive_on_sre && (row_n.cmd == ROW_SRE);
      if (race_q) begin
        arrive_on_sre = 0;
        sre_race_at   = cycle_now;
        work += 4;
      end

      if (arrive) begin
        work += 1 + int'(rand_next() % 8);
        arrive_at = cycle_now;
        arrivals++;
      end

      if (!hold_q && !stage_valid && work > 0) begin
        b = int'(rand_next() % 8);
        if (!block && bank_open[b] && can_col(b, 0, cycle_now)) begin
          col_n = '{cmd: COL_RD, bank: bank_t'(b), col: '0};
          work--;
          if (arrive_at != NEVER) begin
            if (state == PWR_ACTIVE && int'(cycle_now - arrive_at) > pd_exit_max)
              pd_exit_max = int'(cycle_now - arrive_at);
            arrive_at = NEVER;
          end
          if (sre_race_at != NEVER) begin
            sr_race_wait = int'(cycle_now - sre_race_at);
            sre_race_at  = NEVER;
          end
        end else if (row_n.cmd == ROW_NOP && !block && !bank_open[b] && can_act(b, cycle_now)) begin
          row_n = '{cmd: ROW_ACT, bank: bank_t'(b), row: '0};
        end
      end
      if (work == 0 && idle_since == NEVER) idle_since = cycle_now;
      if (work != 0 && idle_since != NEVER) idle_before = idle_since;
      if (work != 0) idle_since = NEVER;

      tim_q <= status_at(cycle_now);
      row_q <= row_n;
      col_q <= col_n;
    end
  end

  task automatic restart();
    @(negedge clk);
    rst_n = 0;
    enable = 1;
    clean = 1;
    arrive = 0;
    arrive_on_sre = 0;
    work = 0;
    arrivals = 0;
    idle_since = NEVER;
    idle_before = NEVER;
    arrive_at = NEVER;
    sre_race_at = NEVER;
    entry_late_max = 0;
    entry_early = 0;
    pd_exit_max = 0;
    sr_race_wait = -1;
    pde_count = 0;
    sre_count = 0;
    wake_cycles = 0;
    wake_expected = 0;
    wake_count = 0;
    wake_wrong = 0;
    pd_to_sr = 0;
    pd_sr_count = 0;
    pd_sr_gaps = 0;
    model_reset();
    debt_frozen = 1;
    repeat (2) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic arrive_once();
    @(negedge clk);
    arrive = 1;
    @(negedge clk);
    arrive = 0;
  endtask

  initial begin
    int gap;
    $assertoff;
    passed = 0;
    failed = 0;
    rng = SEED;
    tp = TIMING_DEFAULT;
    temp = 2'd0;
    cfg = '{
        pd_enable: 1'b1,
        sr_enable: 1'b1,
        pd_idle: 16'(PD_IDLE),
        sr_idle: 20'(SR_IDLE),
        ccol_idle: 16'd256
    };
    rst_n = 0;
    $asserton;

    $display("power: bursts with gaps around the power-down timer");
    restart();
    for (int k = 0; k < 60; k++) begin
      arrive_once();
      gap = int'(rand_next() % 400);
      repeat (gap) @(negedge clk);
    end
    repeat (400) @(negedge clk);
    check("power_down_cycles",
          model_errors == 0 && pde_count > 10 && entry_late_max <= ENTRY_SLACK && entry_early == 0 &&
          pd_exit_max <= PD_EXIT_BOUND,
          $sformatf(
          "violations %0d, PDE %0d, entry late %0d, entries before PD_IDLE / 2 %0d, first read after arrival %0d",
          model_errors,
          pde_count,
          entry_late_max,
          entry_early,
          pd_exit_max
          ));

    $display("power: long gaps reach self-refresh");
    restart();
    for (int k = 0; k < 8; k++) begin
      arrive_once();
      gap = int'(SR_IDLE) + 200 + int'(rand_next() % 2000);
      repeat (gap) @(negedge clk);
    end
    arrive_once();
    repeat (500) @(negedge clk);
    check("self_refresh_cycles", model_errors == 0 && sre_count >= 8 && work == 0, $sformatf(
          "violations %0d, SRE %0d, work left %0d", model_errors, sre_count, work));
    check("wake_state_length", wake_count >= 16 && wake_wrong == 0, $sformatf(
          "%0d wake states, %0d not exactly tXP or tXS", wake_count, wake_wrong));
    check("power_down_to_self_refresh", pd_sr_count >= 8 && pd_sr_gaps == 0, $sformatf(
          "%0d entries from power-down, %0d cycles without block_o between PDE and SRE",
          pd_sr_count,
          pd_sr_gaps
          ));

    $display("power: request in the cycle that SRE issues");
    restart();
    arrive_once();
    @(negedge clk);
    arrive_on_sre = 1;
    repeat (int'(SR_IDLE) + 600) @(negedge clk);
    check("request_at_sre",
          model_errors == 0 && sre_count == 1 &&
          sr_race_wait >= int'(T_CKESR) + int'(tp.xs) && sr_race_wait <= int'(T_CKESR) + int'(tp.xs) + 40 &&
          work == 0,
          $sformatf(
          "violations %0d, SRE %0d, served after %0d cycles", model_errors, sre_count, sr_race_wait
          ));

    $display("power: self-refresh waits for clean check columns");
    restart();
    clean = 0;
    arrive_once();
    repeat (int'(SR_IDLE) + 2000) @(negedge clk);
    check("no_self_refresh_while_dirty", model_errors == 0 && sre_count == 0 && pde_count >= 1,
          $sformatf("violations %0d, SRE %0d, PDE %0d", model_errors, sre_count, pde_count));
    clean = 1;
    repeat (200) @(negedge clk);
    check("self_refresh_once_clean", model_errors == 0 && sre_count == 1 && state == PWR_SREF,
          $sformatf("violations %0d, SRE %0d, state %0d", model_errors, sre_count, state));

    $display("power: enable dropped while powered down");
    restart();
    arrive_once();
    repeat (PD_IDLE + 60) @(negedge clk);
    check("entered_before_disable", state == PWR_PDN, $sformatf("state %0d", state));
    @(negedge clk);
    enable = 0;
    repeat (40) @(negedge clk);
    check("exit_on_disable", model_errors == 0 && state == PWR_ACTIVE && !block, $sformatf(
          "violations %0d, state %0d", model_errors, state));
    repeat (4000) @(negedge clk);
    check("stay_active_while_disabled", state == PWR_ACTIVE && pde_count == 1, $sformatf(
          "PDE %0d", pde_count));

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
