// Power-down and self-refresh control
module lk_power
  import lk_pkg::*;
(
    input  logic         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // The check-column idle time serves the PC's flush
    input  power_cfg_t   cfg_i,
    // Only tXP and tXS of the timing set, and the open banks and power readiness bits, are used
    input  timing_t      timing_i,
    input  logic         enable_i,
    input  logic         wake_i,
    input  logic         queue_empty_i,
    input  logic         ccol_clean_i,
    input  tim_status_t  tim_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         req_valid_o,
    output aux_row_t     req_o,
    input  logic         req_ready_i,
    output logic         block_o,
    output power_state_e state_o
);
  `include "lk_assert.svh"

  localparam int unsigned IDLE_W = 20;
  localparam int unsigned WAIT_W = T_LONG_W;

  // Cycles after block or after an accepted command before tim_i is trusted again
  localparam logic [WAIT_W-1:0] SETTLE = WAIT_W'(2);

  // Present an exit command a cycle before its own count ends, because the status already allows
  // it then and the scheduler's stage takes a cycle of its own
  localparam logic [WAIT_W-1:0] EXIT_LEAD = WAIT_W'(1);

  typedef enum logic [2:0] {
    ST_ACTIVE,
    ST_ENTER,
    ST_PDN,
    ST_PD_EXIT,
    ST_XP,
    ST_SREF,
    ST_SR_EXIT,
    ST_XS
  } state_e;

  state_e                state_d;
  state_e                state_q;
  logic     [IDLE_W-1:0] idle_d;
  logic     [IDLE_W-1:0] idle_q;
  logic     [WAIT_W-1:0] wait_d;
  logic     [WAIT_W-1:0] wait_q;
  logic                  to_sr_d;
  logic                  to_sr_q;
  logic                  stop_q;
  row_cmd_e              sent_q;

  logic                  quiet;
  logic                  leave;
  logic                  cancel;
  logic                  pd_due;
  logic                  sr_due;
  logic                  waited;
  logic                  woken;
  logic                  take;
  row_cmd_e              cmd;

  assign quiet  = enable_i && queue_empty_i && !wake_i;
  assign leave  = !quiet;
  assign pd_due = cfg_i.pd_enable && (idle_q >= IDLE_W'(cfg_i.pd_idle));
  assign sr_due = cfg_i.sr_enable && (idle_q >= cfg_i.sr_idle) && ccol_clean_i;
  assign waited = (wait_q == '0);

  // The scheduler answers a request one cycle after it was presented
  assign take   = req_ready_i;

  // Cancel an entry on a request, and a self-refresh entry also on a dirty check column. The
  // request sees the cancel a cycle late, so that no path runs from the queue state to the row slot.
  assign cancel = leave || (to_sr_q && !ccol_clean_i);

  // Pick the command that the current state asks for
  always_comb begin
    cmd = ROW_NOP;
    unique case (state_q)
      ST_ENTER: begin
        if (waited && !stop_q) begin
          if (|tim_i.open) cmd = tim_i.prea_ok ? ROW_PREA : ROW_NOP;
          else if (to_sr_q) cmd = tim_i.sre_ok ? ROW_SRE : ROW_NOP;
          else cmd = tim_i.pde_ok ? ROW_PDE : ROW_NOP;
        end
      end
      ST_PD_EXIT: cmd = (wait_q <= EXIT_LEAD && tim_i.pdx_ok) ? ROW_PDX : ROW_NOP;
      ST_SR_EXIT: cmd = (wait_q <= EXIT_LEAD && tim_i.srx_ok) ? ROW_SRX : ROW_NOP;
      default:    cmd = ROW_NOP;
    endcase
  end

  assign req_valid_o = (cmd != ROW_NOP);
  assign req_o = '{cmd: cmd, bank: '0, row: '0};

  // Count the cycles since the PC last held a request, saturating. Refresh does not restart the
  // count, so the PC still reaches self-refresh while refresh keeps waking it from power-down.
  always_comb begin
    idle_d = idle_q;
    if (!enable_i || !queue_empty_i) idle_d = '0;
    else if (idle_q != '1) idle_d = idle_q + 1'b1;
  end

  // Step through entry, residency and exit
  always_comb begin
    state_d = state_q;
    wait_d  = waited ? wait_q : wait_q - 1'b1;
    to_sr_d = to_sr_q;
    unique case (state_q)
      ST_ACTIVE: begin
        if (quiet && (pd_due || sr_due)) begin
          state_d = ST_ENTER;
          to_sr_d = sr_due;
          wait_d  = SETTLE;
        end
      end
      // Leave on a cancel only with no request awaiting its answer
      ST_ENTER: begin
        if (take) begin
          wait_d = SETTLE;
          if (sent_q == ROW_PDE) begin
            state_d = ST_PDN;
            wait_d  = WAIT_W'(timing_i.xp);
          end else if (sent_q == ROW_SRE) begin
            state_d = ST_SREF;
            wait_d  = WAIT_W'(T_CKESR);
          end
        end else if (cancel && !req_valid_o) begin
          state_d = ST_ACTIVE;
        end
      end
      ST_PDN: begin
        if (leave || sr_due) begin
          state_d = ST_PD_EXIT;
          to_sr_d = !leave;
        end
      end
      // Leave the wake state one cycle early, so that the status leads the end of tXP and tXS by
      // the same 3 cycles as every command. The timing unit still holds the next command for the
      // whole tXP or tXS.
      ST_PD_EXIT: begin
        if (take) begin
          state_d = ST_XP;
          wait_d  = WAIT_W'(timing_i.xp) - 1'b1;
        end
      end
      ST_XP: begin
        if (waited) begin
          if (to_sr_q && !leave) begin
            state_d = ST_ENTER;
            wait_d  = SETTLE;
          end else begin
            state_d = ST_ACTIVE;
          end
        end
      end
      ST_SREF: begin
        if (leave) state_d = ST_SR_EXIT;
      end
      ST_SR_EXIT: begin
        if (take) begin
          state_d = ST_XS;
          wait_d  = timing_i.xs - 1'b1;
        end
      end
      ST_XS: begin
        if (waited) state_d = ST_ACTIVE;
      end
      default: state_d = ST_ACTIVE;
    endcase
  end

  // Report the state seen at the ports
  always_comb begin
    unique case (state_q)
      ST_PDN, ST_PD_EXIT: state_o = PWR_PDN;
      ST_SREF, ST_SR_EXIT: state_o = PWR_SREF;
      ST_XP, ST_XS: state_o = PWR_WAKE;
      default: state_o = PWR_ACTIVE;
    endcase
  end

  // Release the queue two cycles before a wake state ends that returns to active. The scheduler
  // registers its hold and its first pick level, so its first command then follows tXP or tXS
  // directly. The timing unit still holds every command for the whole spacing.
  assign woken   = (state_q == ST_XS || (state_q == ST_XP && !to_sr_q)) && (wait_q <= WAIT_W'(1));
  assign block_o = (state_q != ST_ACTIVE) && !woken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_ACTIVE;
      idle_q  <= '0;
      wait_q  <= '0;
      to_sr_q <= 1'b0;
      stop_q  <= 1'b0;
      sent_q  <= ROW_NOP;
    end else begin
      state_q <= state_d;
      idle_q  <= idle_d;
      wait_q  <= wait_d;
      to_sr_q <= to_sr_d;
      stop_q  <= cancel;
      if (req_valid_o && !take) sent_q <= cmd;
    end
  end

  `LK_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `LK_ASSERT_KNOWN(BlockKnown, block_o)
  `LK_ASSERT(RequestOnlyWhileBlocked, req_valid_o |-> block_o)
  `LK_ASSERT(
      ExitOnlyFromLowPower,
      req_valid_o && req_o.cmd inside {ROW_PDX, ROW_SRX} |-> state_o inside {PWR_PDN, PWR_SREF})
  `LK_ASSERT(TakeAfterRequest, take |-> $past(req_valid_o))
  `LK_ASSERT(SelfRefreshClean, req_valid_o && req_o.cmd == ROW_SRE |-> $past(ccol_clean_i))
  `LK_ASSERT(EntryWithBanksClosed,
             req_valid_o && req_o.cmd inside {ROW_PDE, ROW_SRE} |-> !(|tim_i.open))
endmodule
