// Refresh control
module lk_refresh
  import lk_pkg::*;
(
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  refresh_cfg_t                 cfg_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only tREFI, tRFCpb, the bank readiness and the issued row command's command and bank are used
    input  timing_t                      timing_i,
    input  logic         [          1:0] temp_i,
    input  logic                         enable_i,
    input  logic                         self_refresh_i,
    input  tim_status_t                  tim_i,
    input  logic         [NUM_BANKS-1:0] bank_pending_i,
    input  row_cmd_t                     issued_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         pull_in_i,
    output logic                         credit_ok_o,
    output logic                         req_valid_o,
    output aux_row_t                     req_o,
    input  logic                         req_ready_i,
    output logic         [NUM_BANKS-1:0] block_bank_o,
    output logic                         urgent_o,
    output logic                         need_o
);
  `include "lk_assert.svh"

  localparam int unsigned DEBT_W = 4;
  localparam int unsigned ACC_W = T_REFI_W + 1;
  localparam int unsigned MULT_W = T_REFI_W + 3;
  localparam int unsigned LEVEL_STEPS = 6;
  localparam int unsigned BANKS_PER_SID = NUM_BANKS / NUM_SIDS;
  localparam int unsigned MIN_REFI = 256;

  // Postponement limit, in refresh commands owed per bank
  localparam logic [DEBT_W-1:0] DEBT_LIMIT = DEBT_W'(8);

  // Window that the credit covers before a hold, the update window plus drain and resume
  localparam int unsigned COVER_CYCLES = PHY_UPD_MAX + 256;
  localparam logic [MULT_W-1:0] COVER_AT_4X = MULT_W'(4 * COVER_CYCLES);

  // Cycles with queued work in which idle-bank refresh stays off after a power-down or
  // self-refresh: tRFCpb, for the rest of a REFPB that the waking request may meet, plus a margin
  // for its service
  localparam int unsigned DEFER_W = T_LONG_W + 1;
  localparam logic [DEFER_W-1:0] DEFER_MARGIN = DEFER_W'(160);

  typedef logic [DEBT_W-1:0] debt_t;

  logic                      counting;
  logic                      started_q;
  logic                      allowed;
  logic                      per_bank;
  logic                      take;

  logic      [    ACC_W-1:0] step;
  logic      [    ACC_W-1:0] acc_sum;
  logic      [    ACC_W-1:0] acc_d;
  logic      [    ACC_W-1:0] acc_q;
  logic                      tick;
  bank_t                     event_bank_q;

  debt_t     [NUM_BANKS-1:0] debt_d;
  debt_t     [NUM_BANKS-1:0] debt_q;
  debt_t                     highest;
  debt_t                     highest_q;
  debt_t                     raise;
  ref_mode_e                 mode_q;
  logic                      to_all_bank;
  debt_t                     level_d;
  debt_t                     level_q;
  logic      [NUM_BANKS-1:0] urgent;
  logic      [NUM_BANKS-1:0] pull;
  logic      [NUM_BANKS-1:0] over_next;
  logic      [NUM_BANKS-1:0] due;
  logic      [NUM_BANKS-1:0] beyond;
  logic                      credit_ok_q;

  logic      [NUM_BANKS-1:0] force_bank;
  logic      [NUM_BANKS-1:0] want_bank;
  logic                      force_all;
  logic                      want_all;
  logic      [NUM_BANKS-1:0] active;
  logic      [NUM_BANKS-1:0] keep_now;
  logic      [NUM_BANKS-1:0] keep_last;
  logic      [NUM_BANKS-1:0] block_d;
  logic      [NUM_BANKS-1:0] block_q;
  logic      [NUM_BANKS-1:0] block_prev_q;
  logic      [NUM_BANKS-1:0] settled;

  logic                      queued;
  logic                      low_power_entry;
  logic                      defer_d;
  logic                      defer_q;
  logic                      defer_seen_d;
  logic                      defer_seen_q;
  logic      [  DEFER_W-1:0] defer_left_d;
  logic      [  DEFER_W-1:0] defer_left_q;
  logic                      deferring;
  logic                      owed;

  logic                      issued_bank_cmd;
  logic                      issued_global;
  logic      [NUM_BANKS-1:0] touched;
  logic      [NUM_BANKS-1:0] sid_refreshed;
  logic      [NUM_BANKS-1:0] cand_pre;
  logic      [NUM_BANKS-1:0] cand_ref;
  logic      [NUM_BANKS-1:0] cand;
  logic      [NUM_BANKS-1:0] cand_urgent;
  logic      [NUM_BANKS-1:0] cand_forced;
  logic      [NUM_BANKS-1:0] cand_pick;
  logic                      cand_any;
  bank_t                     pick;

  logic                      take_q;
  row_cmd_e                  take_cmd_q;
  bank_t                     take_bank_q;
  row_cmd_e                  sent_cmd_q;
  bank_t                     sent_bank_q;
  logic                      flight_q;
  row_cmd_e                  flight_cmd_q;
  bank_t                     flight_bank_q;
  logic                      issue_seen;
  logic      [NUM_BANKS-1:0] flight_banks;
  logic                      flight_global;
  logic                      req_valid_d;
  logic                      req_valid_q;
  aux_row_t                  req_d;
  aux_row_t                  req_q;
  logic                      req_global;
  logic                      req_conflict;
  logic                      req_blocked;

  // Lowest set bit of a bank vector
  function automatic bank_t first_bank(input logic [NUM_BANKS-1:0] vec);
    first_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (vec[b]) first_bank = bank_t'(b);
    end
  endfunction

  // Bank vector of one SID
  function automatic logic [NUM_BANKS-1:0] sid_banks(input logic [SID_W-1:0] sid);
    for (int b = 0; b < NUM_BANKS; b++) sid_banks[b] = (b / BANKS_PER_SID) == int'(sid);
  endfunction

  // Bank vector of a row command
  function automatic logic [NUM_BANKS-1:0] cmd_banks(input row_cmd_e cmd, input bank_t bank);
    cmd_banks = '0;
    if (cmd inside {ROW_PREA, ROW_REFAB}) cmd_banks = '1;
    else if (cmd inside {ROW_PRE, ROW_REFPB}) cmd_banks[bank] = 1'b1;
  endfunction

  // Start the debt at the end of the init sequence, whose REFAB leaves every bank refreshed. The
  // refresh enable first rises then, because power-down cannot block it before init ends.
  assign counting = cfg_i.enable && started_q && !self_refresh_i;
  assign allowed  = cfg_i.enable && enable_i;
  assign per_bank = (cfg_i.mode == REF_PER_BANK);
  // The scheduler answers a request one cycle after it was presented
  assign take     = req_ready_i;

  // Count owed refreshes: one per tREFI/(64 R) cycles, dealt to the banks in turn
  always_comb begin
    unique case (temp_i)
      2'd0:    step = ACC_W'(64);
      2'd1:    step = ACC_W'(128);
      default: step = ACC_W'(256);
    endcase
  end

  assign acc_sum = acc_q + step;
  assign tick = counting && (acc_sum >= ACC_W'(timing_i.refi));

  always_comb begin
    acc_d = acc_q;
    if (!cfg_i.enable) acc_d = '0;
    else if (tick) acc_d = acc_sum - ACC_W'(timing_i.refi);
    else if (counting) acc_d = acc_sum;
  end

  // Find the highest debt of any bank from its thermometer code
  always_comb begin
    logic [2**DEBT_W-1:1] reached;
    reached = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int k = 1; k < 2 ** DEBT_W; k++) begin
        reached[k] = reached[k] | (debt_q[b] >= debt_t'(k));
      end
    end
    highest = '0;
    for (int k = 1; k < 2 ** DEBT_W; k++) begin
      if (reached[k]) highest = debt_t'(k);
    end
  end

  // Raise every bank to the highest debt when all-bank refresh is switched on. A REFAB pays one
  // refresh of every bank, so banks left apart by per-bank refresh would never all owe together. The
  // search has its own stage, so the highest debt is one cycle old and can miss the refresh dealt
  // or paid in the cycle before the switch.
  assign to_all_bank = cfg_i.enable && !per_bank && (mode_q == REF_PER_BANK);

  // Stop the raise one below urgency. A bank that is urgent at the switch would otherwise lift
  // every bank to 8, and the next refresh dealt would pass the limit before the PREA and REFAB
  // that the urgent bank calls for could issue. That bank stays urgent, and the REFAB pays all.
  assign raise = (highest_q >= DEBT_LIMIT) ? DEBT_LIMIT - 1'b1 : highest_q;

  // Update the debt of every bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_debt
    logic  inc;
    logic  dec;
    debt_t next;

    assign inc = tick && (event_bank_q == bank_t'(b));
    assign dec = take && ((sent_cmd_q == ROW_REFAB) ||
                          (sent_cmd_q == ROW_REFPB && sent_bank_q == bank_t'(b)));

    always_comb begin
      next = debt_q[b];
      if (inc && !dec && debt_q[b] != '1) next = debt_q[b] + 1'b1;
      else if (dec && !inc && debt_q[b] != '0) next = debt_q[b] - 1'b1;

      debt_d[b] = next;
      if (!cfg_i.enable) debt_d[b] = '0;
      else if (to_all_bank && raise > next) debt_d[b] = raise;
    end

    assign urgent[b]    = (debt_q[b] >= DEBT_LIMIT);
    assign pull[b]      = (debt_q[b] >= level_q) && (debt_q[b] != '0);
    assign over_next[b] = (debt_d[b] > level_q);
    assign due[b]       = (debt_q[b] != '0);
    assign beyond[b]    = (debt_q[b] > DEBT_LIMIT);
  end

  // Derive the pull-in level from tREFI without a divide
  always_comb begin
    logic [MULT_W-1:0] refi;
    logic [LEVEL_STEPS:1][MULT_W-1:0] mult;
    int unsigned fits;

    refi = MULT_W'(timing_i.refi);
    mult[1] = refi;
    mult[2] = refi << 1;
    mult[3] = (refi << 1) + refi;
    mult[4] = refi << 2;
    mult[5] = (refi << 2) + refi;
    mult[6] = (refi << 2) + (refi << 1);
    fits = 0;
    for (int m = 1; m <= LEVEL_STEPS; m++) begin
      if (mult[m] <= COVER_AT_4X) fits++;
    end
    level_d = debt_t'(LEVEL_STEPS - fits);
  end

  // Hold idle-bank refresh back from the requests that meet the PC after a power-down or
  // self-refresh entry, until the queue drains or the window is used up. The owed refreshes
  // would otherwise take the row slot ahead of the request's ACT for one cycle each.
  assign queued = |bank_pending_i;
  assign low_power_entry = issued_i.cmd inside {ROW_PDE, ROW_SRE};

  always_comb begin
    defer_d      = defer_q;
    defer_seen_d = defer_seen_q;
    defer_left_d = defer_left_q;
    if (low_power_entry) begin
      defer_d      = 1'b1;
      defer_seen_d = 1'b0;
      defer_left_d = DEFER_W'(timing_i.rfcpb) + DEFER_MARGIN;
    end else if (defer_q && enable_i) begin
      if (queued) begin
        defer_seen_d = 1'b1;
        defer_left_d = defer_left_q - 1'b1;
        if (defer_left_q == DEFER_W'(1)) defer_d = 1'b0;
      end else if (defer_seen_q) begin
        defer_d = 1'b0;
      end
    end
    if (!cfg_i.enable) defer_d = 1'b0;
  end

  assign deferring = defer_q && queued;

  // Choose the banks to block. A pull-in goes one below the credit level, so that the credit
  // holds while new refreshes fall due.
  assign force_bank = urgent | (pull_in_i ? pull : '0);
  assign want_bank = deferring ? '0 : (due & ~bank_pending_i);
  assign force_all = (|urgent) || (pull_in_i && (|pull));
  assign want_all = (&due) && !(|bank_pending_i);
  assign active = per_bank ? (force_bank | want_bank) : {NUM_BANKS{force_all || want_all}};

  assign keep_now = take ? cmd_banks(sent_cmd_q, sent_bank_q) : '0;
  assign keep_last = take_q ? cmd_banks(take_cmd_q, take_bank_q) : '0;
  assign block_d = allowed ? (active | keep_now | keep_last) : '0;
  assign settled = block_q & block_prev_q;

  // Mask banks that a command in this cycle touches, because tim_i lags it by a cycle
  assign issued_bank_cmd = issued_i.cmd inside {ROW_ACT, ROW_PRE, ROW_REFPB};
  assign issued_global = issued_i.cmd inside {ROW_PREA, ROW_REFAB, ROW_MRS, ROW_PDE, ROW_PDX,
                                              ROW_SRE, ROW_SRX};

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_touch
    assign touched[b] = issued_bank_cmd && (issued_i.bank == bank_t'(b));
    assign sid_refreshed[b] = (issued_i.cmd == ROW_REFPB) &&
        (issued_i.bank[BANK_W-1-:SID_W] == SID_W'(b / BANKS_PER_SID));
  end

  // Per-bank candidates: precharge an open bank, then refresh it once closed
  assign cand_pre = settled & active & tim_i.open & tim_i.pre_ok & ~touched & ~flight_banks;
  assign cand_ref = settled & active & ~tim_i.open & tim_i.refpb_ok & ~touched & ~sid_refreshed &
      ~flight_banks;
  assign cand = cand_pre | cand_ref;
  // Serve urgent banks first, then pulled-in banks, then idle ones
  assign cand_urgent = cand & urgent;
  assign cand_forced = cand & force_bank;
  assign cand_pick = (|cand_urgent) ? cand_urgent : (|cand_forced) ? cand_forced : cand;
  assign cand_any = |cand;
  assign pick = first_bank(cand_pick);

  // Follow a taken command until it reaches row_cmd_o, because the stage can hold it for a cycle
  // or more and its bank still looks ready meanwhile. A staged PRE whose bank was closed by other
  // means is retired without issue.
  always_comb begin
    issue_seen = 1'b0;
    if (flight_cmd_q inside {ROW_PREA, ROW_REFAB}) issue_seen = (issued_i.cmd == flight_cmd_q);
    else
      issue_seen = (issued_i.cmd == flight_cmd_q && issued_i.bank == flight_bank_q) ||
          (flight_cmd_q == ROW_PRE && !tim_i.open[flight_bank_q]);
  end

  // Keep the next request off the banks of a command in flight, and off its whole SID for a REFPB,
  // whose tRREFD would hold the stage. A global command in flight stops every request.
  always_comb begin
    flight_banks  = '0;
    flight_global = 1'b0;
    if (take) begin
      flight_banks  = cmd_banks(sent_cmd_q, sent_bank_q);
      flight_global = sent_cmd_q inside {ROW_PREA, ROW_REFAB};
      if (sent_cmd_q == ROW_REFPB)
        flight_banks = flight_banks | sid_banks(sent_bank_q[BANK_W-1-:SID_W]);
    end
    if (flight_q && !issue_seen) begin
      flight_banks  = flight_banks | cmd_banks(flight_cmd_q, flight_bank_q);
      flight_global = flight_global || (flight_cmd_q inside {ROW_PREA, ROW_REFAB});
      if (flight_cmd_q == ROW_REFPB)
        flight_banks = flight_banks | sid_banks(flight_bank_q[BANK_W-1-:SID_W]);
    end
  end

  // Register the next request
  always_comb begin
    req_valid_d = 1'b0;
    req_d = '{cmd: ROW_NOP, bank: '0, row: '0};
    if (allowed && !flight_global && !issued_global) begin
      if (per_bank) begin
        if (cand_any) begin
          req_valid_d = 1'b1;
          req_d.cmd   = tim_i.open[pick] ? ROW_PRE : ROW_REFPB;
          req_d.bank  = pick;
        end
      end else if ((&settled) && active[0] && issued_i.cmd == ROW_NOP) begin
        if ((|tim_i.open) && tim_i.prea_ok) begin
          req_valid_d = 1'b1;
          req_d.cmd   = ROW_PREA;
        end else if (!(|tim_i.open) && tim_i.refab_ok) begin
          req_valid_d = 1'b1;
          req_d.cmd   = ROW_REFAB;
        end
      end
    end
  end

  // Present the request only while its banks stay blocked and nothing touched them
  assign req_global = req_q.cmd inside {ROW_PREA, ROW_REFAB};
  assign req_blocked = req_global ? (&block_q) : block_q[req_q.bank];
  assign req_conflict = req_global ? (issued_i.cmd != ROW_NOP) :
      (touched[req_q.bank] || issued_global ||
       (req_q.cmd == ROW_REFPB && sid_refreshed[req_q.bank]));

  assign req_valid_o = req_valid_q && allowed && req_blocked && !req_conflict;
  assign req_o = req_q;
  assign block_bank_o = block_q;
  assign credit_ok_o = credit_ok_q;
  // Keep an idle PC awake while refresh is owed, and wake a powered-down one only when the credit
  // runs out. In all-bank mode a refresh is owed once every bank owes one.
  assign owed = per_bank ? (|due) : (&due);
  assign need_o = !credit_ok_q || (cfg_i.enable && enable_i && owed);
  assign urgent_o = cfg_i.enable && (|urgent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q     <= 1'b0;
      mode_q        <= REF_PER_BANK;
      acc_q         <= '0;
      event_bank_q  <= '0;
      debt_q        <= '0;
      level_q       <= '0;
      credit_ok_q   <= 1'b1;
      block_q       <= '0;
      block_prev_q  <= '0;
      req_valid_q   <= 1'b0;
      req_q         <= '{cmd: ROW_NOP, bank: '0, row: '0};
      take_q        <= 1'b0;
      take_cmd_q    <= ROW_NOP;
      take_bank_q   <= '0;
      sent_cmd_q    <= ROW_NOP;
      sent_bank_q   <= '0;
      flight_q      <= 1'b0;
      flight_cmd_q  <= ROW_NOP;
      flight_bank_q <= '0;
      highest_q     <= '0;
      defer_q       <= 1'b0;
      defer_seen_q  <= 1'b0;
      defer_left_q  <= '0;
    end else begin
      started_q    <= started_q || enable_i;
      mode_q       <= cfg_i.mode;
      acc_q        <= acc_d;
      event_bank_q <= !cfg_i.enable ? '0 : event_bank_q + bank_t'(tick);
      debt_q       <= debt_d;
      level_q      <= level_d;
      credit_ok_q  <= !cfg_i.enable || !(|over_next);
      block_q      <= block_d;
      block_prev_q <= block_q;
      req_valid_q  <= req_valid_d;
      req_q        <= req_d;
      take_q       <= take;
      take_cmd_q   <= sent_cmd_q;
      take_bank_q  <= sent_bank_q;
      if (req_valid_o) begin
        sent_cmd_q  <= req_q.cmd;
        sent_bank_q <= req_q.bank;
      end
      flight_q <= take || (flight_q && !issue_seen);
      if (take) begin
        flight_cmd_q  <= sent_cmd_q;
        flight_bank_q <= sent_bank_q;
      end
      highest_q    <= highest;
      defer_q      <= defer_d;
      defer_seen_q <= defer_seen_d;
      defer_left_q <= defer_left_d;
    end
  end

  `LK_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `LK_ASSERT_KNOWN(BlockKnown, block_bank_o)
  `LK_ASSERT(DebtWithinLimit, !(|beyond))
  `LK_ASSERT(RefiAtLeastStep, cfg_i.enable |-> (timing_i.refi >= T_REFI_W'(MIN_REFI)))
  `LK_ASSERT(RequestOnBlockedBanks, req_valid_o |-> req_blocked)
  `LK_ASSERT(RequestKind,
             req_valid_o |-> req_o.cmd inside {ROW_PRE, ROW_REFPB, ROW_PREA, ROW_REFAB})
  `LK_ASSERT(NoRequestWhileSelfRefresh, self_refresh_i |-> !req_valid_o)
  `LK_ASSERT(HoldBackWithinWindow, defer_q |-> defer_left_q != '0)
  `LK_ASSERT(TakeAfterRequest, take |-> $past(req_valid_o))
endmodule
