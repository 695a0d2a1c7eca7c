// Timing set and its safe-point apply
module lk_pc_apply
  import lk_pkg::*;
(
    input  logic        clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  timing_t     shadow_i,
    input  logic        apply_req_i,
    output logic        apply_ack_o,
    output timing_t     timing_o,
    input  logic        init_started_i,
    input  logic        init_done_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only open, idle and prea_ok of the readiness, and the command code of the issued row command
    input  tim_status_t tim_i,
    input  row_cmd_t    issued_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        reads_idle_i,
    input  logic        power_active_i,
    output logic        quiesce_req_o,
    input  logic        quiesce_ack_i,
    output logic        block_all_o,
    output logic        req_valid_o,
    output aux_row_t    req_o,
    input  logic        req_ready_i,
    output logic        busy_o
);
  `include "lk_assert.svh"

  localparam int unsigned WAIT_W = 10;
  localparam int unsigned SETTLE_W = 2;

  // Cycles of natural waiting before the quiesce is forced
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = '1;

  // Cycles after blocking or after a PREA before tim_i is trusted
  localparam logic [SETTLE_W-1:0] SETTLE = SETTLE_W'(2);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT,
    ST_QUIESCE,
    ST_FORCE,
    ST_LOAD,
    ST_DONE
  } state_e;

  state_e                 state_d;
  state_e                 state_q;
  logic    [  WAIT_W-1:0] wait_d;
  logic    [  WAIT_W-1:0] wait_q;
  logic    [SETTLE_W-1:0] settle_d;
  logic    [SETTLE_W-1:0] settle_q;
  logic                   forced_d;
  logic                   forced_q;
  timing_t                timing_q;
  logic                   safe;
  logic                   take;

  // A safe point: every bank precharged and no read in flight
  assign safe = tim_i.idle && reads_idle_i;

  // The scheduler answers a request one cycle after it was presented
  assign take = req_ready_i;

  // Precharge all banks once the blocked queue has drained its reads
  assign req_valid_o = (state_q == ST_FORCE) && (settle_q == '0) && reads_idle_i && (|tim_i.open) &&
      tim_i.prea_ok && (issued_i.cmd == ROW_NOP);
  assign req_o = '{cmd: ROW_PREA, bank: '0, row: '0};

  always_comb begin
    state_d  = state_q;
    wait_d   = wait_q;
    settle_d = (settle_q == '0) ? settle_q : settle_q - 1'b1;
    forced_d = forced_q;
    unique case (state_q)
      ST_IDLE: begin
        if (apply_req_i) begin
          state_d = init_started_i ? ST_WAIT : ST_LOAD;
          wait_d  = '0;
        end
      end
      ST_WAIT: begin
        if (init_done_i) begin
          wait_d = wait_q + 1'b1;
          if (safe && power_active_i) begin
            state_d  = ST_QUIESCE;
            forced_d = 1'b0;
          end else if (wait_q == WAIT_LIMIT) begin
            state_d  = ST_FORCE;
            forced_d = 1'b1;
            settle_d = SETTLE;
          end
        end
      end
      ST_QUIESCE: begin
        // Under the hold only timers can still run. Wait for them, or leave to precharge.
        if (quiesce_ack_i) begin
          if (safe) begin
            state_d = ST_LOAD;
          end else if (!reads_idle_i || (|tim_i.open)) begin
            state_d  = ST_FORCE;
            forced_d = 1'b1;
            settle_d = SETTLE;
          end
        end
      end
      ST_FORCE: begin
        if (take) settle_d = SETTLE;
        else if (settle_q == '0 && safe) state_d = ST_QUIESCE;
      end
      ST_LOAD: state_d = ST_DONE;
      ST_DONE: if (!apply_req_i) state_d = ST_IDLE;
      default: state_d = ST_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= ST_IDLE;
      wait_q   <= '0;
      settle_q <= '0;
      forced_q <= 1'b0;
      timing_q <= TIMING_DEFAULT;
    end else begin
      state_q  <= state_d;
      wait_q   <= wait_d;
      settle_q <= settle_d;
      forced_q <= forced_d;
      if (state_q == ST_LOAD) timing_q <= shadow_i;
    end
  end

  assign timing_o      = timing_q;
  assign apply_ack_o   = (state_q == ST_LOAD);
  assign quiesce_req_o = (state_q == ST_QUIESCE);
  assign block_all_o   = forced_q && (state_q inside {ST_FORCE, ST_QUIESCE});
  assign busy_o        = (state_q inside {ST_WAIT, ST_QUIESCE, ST_FORCE, ST_LOAD});

  `LK_ASSERT_KNOWN(AckKnown, apply_ack_o)
  `LK_ASSERT(LoadHeldOrBeforeInit, apply_ack_o |-> !init_started_i || quiesce_ack_i)
  `LK_ASSERT(PrechargeWhileBlocked, req_valid_o |-> block_all_o)
  `LK_ASSERT(TakeAfterRequest, take |-> $past(req_valid_o))
endmodule
