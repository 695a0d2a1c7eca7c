// Auxiliary row control
module lk_pc_row
  import lk_pkg::*;
(
    input  logic                         clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  refresh_cfg_t                 refresh_cfg_i,
    input  power_cfg_t                   power_cfg_i,
    input  timing_t                      timing_shadow_i,
    input  logic                         timing_apply_req_i,
    output logic                         timing_apply_ack_o,
    output timing_t                      timing_o,
    input  logic         [          1:0] temp_i,
    input  logic                         init_started_i,
    input  logic                         init_done_i,
    input  tim_status_t                  tim_i,
    input  row_cmd_t                     issued_i,
    input  logic         [NUM_BANKS-1:0] bank_pending_i,
    input  logic                         reads_idle_i,
    input  logic                         queue_empty_i,
    input  logic                         request_i,
    input  logic                         ccol_clean_i,
    input  logic                         phy_hold_i,
    input  logic                         pull_in_i,
    output logic                         credit_ok_o,
    output logic                         quiesce_req_o,
    input  logic                         quiesce_ack_i,
    output logic                         aux_valid_o,
    output aux_row_t                     aux_o,
    input  logic                         aux_ready_i,
    output logic         [NUM_BANKS-1:0] block_bank_o,
    output logic                         hold_o,
    output power_state_e                 power_state_o
);
  `include "lk_assert.svh"

  logic                         ref_enable;
  logic         [NUM_BANKS-1:0] ref_pending;
  logic                         ref_req_valid;
  aux_row_t                     ref_req;
  logic                         ref_req_ready;
  logic         [NUM_BANKS-1:0] ref_block;
  logic                         ref_urgent;
  logic                         ref_need;
  logic                         pwr_enable;
  logic                         pwr_wake;
  logic                         pwr_req_valid;
  aux_row_t                     pwr_req;
  logic                         pwr_req_ready;
  logic                         pwr_block;
  power_state_e                 pwr_state;
  logic                         app_block_all;
  logic                         app_req_valid;
  aux_row_t                     app_req;
  logic                         app_req_ready;
  logic                         app_busy;
  logic                         sel_pwr;
  logic                         sel_ref;
  logic                         sel_app;
  logic                         sel_pwr_q;
  logic                         sel_ref_q;
  logic                         sel_app_q;
  timing_t                      timing;

  // Hold the queue while the stack is powered down, except for the cycles that lk_power requests
  assign hold_o = phy_hold_i || (pwr_block && !pwr_req_valid);
  assign block_bank_o = ref_block | {NUM_BANKS{app_block_all || (pwr_block && pwr_req_valid)}};

  // Give the row slot to power, then refresh, then the timing apply. Every request and hold_o
  // comes from flops of its unit, so nothing from the queue reaches the scheduler's input stage
  // in the same cycle.
  assign sel_pwr = pwr_req_valid;
  assign sel_ref = !pwr_req_valid && ref_req_valid;
  assign sel_app = !pwr_req_valid && !ref_req_valid && app_req_valid;
  assign aux_valid_o = (sel_pwr || sel_ref || sel_app) && !hold_o;
  assign aux_o = sel_pwr ? pwr_req : sel_ref ? ref_req : app_req;

  // Return the answer to the unit whose request was presented in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_pwr_q <= 1'b0;
      sel_ref_q <= 1'b0;
      sel_app_q <= 1'b0;
    end else begin
      sel_pwr_q <= aux_valid_o && sel_pwr;
      sel_ref_q <= aux_valid_o && sel_ref;
      sel_app_q <= aux_valid_o && sel_app;
    end
  end

  assign pwr_req_ready = aux_ready_i && sel_pwr_q;
  assign ref_req_ready = aux_ready_i && sel_ref_q;
  assign app_req_ready = aux_ready_i && sel_app_q;

  // Refresh. A timing apply waits for every timer to expire, so only urgent or pulled-in
  // refreshes go out while it runs.
  assign ref_enable = init_done_i && !pwr_block;
  assign ref_pending = bank_pending_i | {NUM_BANKS{app_busy}};

  lk_refresh u_refresh (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (refresh_cfg_i),
      .timing_i      (timing),
      .temp_i        (temp_i),
      .enable_i      (ref_enable),
      .self_refresh_i(pwr_state == PWR_SREF),
      .tim_i         (tim_i),
      .bank_pending_i(ref_pending),
      .issued_i      (issued_i),
      .pull_in_i     (pull_in_i),
      .credit_ok_o   (credit_ok_o),
      .req_valid_o   (ref_req_valid),
      .req_o         (ref_req),
      .req_ready_i   (ref_req_ready),
      .block_bank_o  (ref_block),
      .urgent_o      (ref_urgent),
      .need_o        (ref_need)
  );

  // Power
  assign pwr_enable = init_done_i && !app_busy;
  assign pwr_wake   = request_i || ref_need || ref_urgent || pull_in_i;

  lk_power u_power (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (power_cfg_i),
      .timing_i     (timing),
      .enable_i     (pwr_enable),
      .wake_i       (pwr_wake),
      .queue_empty_i(queue_empty_i),
      .ccol_clean_i (ccol_clean_i),
      .tim_i        (tim_i),
      .req_valid_o  (pwr_req_valid),
      .req_o        (pwr_req),
      .req_ready_i  (pwr_req_ready),
      .block_o      (pwr_block),
      .state_o      (pwr_state)
  );

  // Timing set
  lk_pc_apply u_apply (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .shadow_i      (timing_shadow_i),
      .apply_req_i   (timing_apply_req_i),
      .apply_ack_o   (timing_apply_ack_o),
      .timing_o      (timing),
      .init_started_i(init_started_i),
      .init_done_i   (init_done_i),
      .tim_i         (tim_i),
      .issued_i      (issued_i),
      .reads_idle_i  (reads_idle_i),
      .power_active_i(pwr_state == PWR_ACTIVE && !pwr_block),
      .quiesce_req_o (quiesce_req_o),
      .quiesce_ack_i (quiesce_ack_i),
      .block_all_o   (app_block_all),
      .req_valid_o   (app_req_valid),
      .req_o         (app_req),
      .req_ready_i   (app_req_ready),
      .busy_o        (app_busy)
  );

  assign timing_o      = timing;
  assign power_state_o = pwr_state;

  `LK_ASSERT_KNOWN(HoldKnown, hold_o)
  `LK_ASSERT_KNOWN(AuxValidKnown, aux_valid_o)
  `LK_ASSERT(AnswerAfterRequest, aux_ready_i |-> $past(aux_valid_o))
  `LK_ASSERT(OneAnswer, $onehot0({pwr_req_ready, ref_req_ready, app_req_ready}))
endmodule
