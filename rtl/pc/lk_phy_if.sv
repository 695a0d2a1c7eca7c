// PHY command interface, read capture, init and PHY update
module lk_phy_if
  import lk_pkg::*;
(
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // The init sequence reads RL, WL, tWR, tRTP and tRFCab only
    input  timing_t                   timing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      init_start_i,
    output logic                      init_done_o,
    input  row_cmd_t                  row_cmd_i,
    input  col_cmd_t                  col_cmd_i,
    input  logic     [AXI_DATA_W-1:0] wdata_i,
    input  logic     [SIDEBAND_W-1:0] wsb_i,
    output row_cmd_t                  phy_row_o,
    output col_cmd_t                  phy_col_o,
    output logic     [AXI_DATA_W-1:0] phy_wdata_o,
    output logic     [SIDEBAND_W-1:0] phy_wsb_o,
    input  logic                      phy_rvalid_i,
    input  logic     [AXI_DATA_W-1:0] phy_rdata_i,
    input  logic     [SIDEBAND_W-1:0] phy_rsb_i,
    output logic                      phy_init_req_o,
    input  logic                      phy_init_done_i,
    input  logic                      phy_upd_req_i,
    output logic                      phy_upd_ack_o,
    output logic                      rd_valid_o,
    output logic     [AXI_DATA_W-1:0] rd_data_o,
    output logic     [SIDEBAND_W-1:0] rd_sb_o,
    input  logic                      quiesce_req_i,
    output logic                      quiesce_ack_o,
    input  logic                      refresh_ready_i,
    output logic                      pull_in_o,
    output logic                      hold_o
);
  `include "lk_assert.svh"

  localparam int unsigned WAIT_W = T_LONG_W;
  localparam int unsigned MRS_COUNT = 4;
  localparam int unsigned MRS_IDX_W = $clog2(MRS_COUNT);

  // Reads between the column slot and the PHY return, with the delay, RL up to 63 and the capture
  localparam int unsigned FLIGHT_W = 7;

  typedef enum logic [2:0] {
    INIT_START,
    INIT_PHY,
    INIT_MRS,
    INIT_REF,
    INIT_RFC,
    INIT_DONE
  } init_e;

  typedef enum logic [1:0] {
    UPD_IDLE,
    UPD_PULL,
    UPD_HOLD,
    UPD_ACK
  } upd_e;

  init_e                     init_d;
  init_e                     init_q;
  logic     [    WAIT_W-1:0] init_wait_d;
  logic     [    WAIT_W-1:0] init_wait_q;
  logic     [ MRS_IDX_W-1:0] mrs_idx_d;
  logic     [ MRS_IDX_W-1:0] mrs_idx_q;
  logic                      init_req_d;
  logic                      init_req_q;
  row_cmd_t                  init_cmd;

  row_cmd_t [ CMD_DELAY-1:0] row_pipe_q;
  col_cmd_t [ CMD_DELAY-1:0] col_pipe_q;

  logic                      rd_valid_q;
  logic     [AXI_DATA_W-1:0] rd_data_q;
  logic     [SIDEBAND_W-1:0] rd_sb_q;

  logic     [  FLIGHT_W-1:0] flight_q;
  logic                      read_issued;
  logic                      pipe_empty;

  upd_e                      upd_d;
  upd_e                      upd_q;
  logic                      held_q;
  logic                      any_req;
  logic                      upd_ack_q;
  logic                      quiesce_ack_q;
  logic                      init_done;

  assign init_done = (init_q == INIT_DONE);

  // Run the init sequence on the PHY slots
  always_comb begin
    init_d      = init_q;
    init_wait_d = (init_wait_q == '0) ? init_wait_q : init_wait_q - 1'b1;
    mrs_idx_d   = mrs_idx_q;
    init_req_d  = init_req_q;
    init_cmd    = '{cmd: ROW_NOP, bank: '0, row: '0};
    unique case (init_q)
      INIT_START: begin
        if (init_start_i) begin
          init_d     = INIT_PHY;
          init_req_d = 1'b1;
        end
      end
      INIT_PHY: begin
        if (phy_init_done_i) begin
          init_d      = INIT_MRS;
          init_req_d  = 1'b0;
          init_wait_d = '0;
        end
      end
      INIT_MRS: begin
        if (init_wait_q == '0) begin
          init_cmd.cmd  = ROW_MRS;
          init_cmd.bank = bank_t'(mrs_idx_q);
          unique case (mrs_idx_q)
            2'd0: init_cmd.row = ROW_W'(timing_i.rl);
            2'd1: init_cmd.row = ROW_W'(timing_i.wl);
            2'd2: init_cmd.row = ROW_W'(timing_i.wr);
            default: init_cmd.row = ROW_W'(timing_i.rtp);
          endcase
          init_wait_d = WAIT_W'(T_MRD - 1);
          mrs_idx_d   = mrs_idx_q + 1'b1;
          if (mrs_idx_q == MRS_IDX_W'(MRS_COUNT - 1)) init_d = INIT_REF;
        end
      end
      INIT_REF: begin
        if (init_wait_q == '0) begin
          init_cmd.cmd = ROW_REFAB;
          init_wait_d  = timing_i.rfcab - 1'b1;
          init_d       = INIT_RFC;
        end
      end
      INIT_RFC: begin
        if (init_wait_q == '0) init_d = INIT_DONE;
      end
      default: init_d = INIT_DONE;
    endcase
  end

  // Count reads from the column slot until their data returns
  assign read_issued = col_cmd_i.cmd inside {COL_RD, COL_RDA};
  always_comb begin
    pipe_empty = (row_cmd_i.cmd == ROW_NOP) && (col_cmd_i.cmd == COL_NOP) && (flight_q == '0);
    for (int k = 0; k < CMD_DELAY - 1; k++) begin
      pipe_empty = pipe_empty && (row_pipe_q[k].cmd == ROW_NOP) && (col_pipe_q[k].cmd == COL_NOP);
    end
  end

  // Hold for a PHY update or a quiesce: pull in refresh, stop issue, drain, acknowledge. With the
  // credit already in hand the pull-in is skipped, because its wake would take a PC out of
  // power-down or self-refresh for nothing.
  assign any_req = phy_upd_req_i || quiesce_req_i;

  always_comb begin
    upd_d = upd_q;
    unique case (upd_q)
      UPD_IDLE: if (init_done && any_req) upd_d = refresh_ready_i ? UPD_HOLD : UPD_PULL;
      UPD_PULL: begin
        if (!any_req) upd_d = UPD_IDLE;
        else if (refresh_ready_i) upd_d = UPD_HOLD;
      end
      // The scheduler registers the hold, so the pipe is judged from the hold's second cycle
      UPD_HOLD: if (pipe_empty && held_q) upd_d = UPD_ACK;
      UPD_ACK:  if (!any_req) upd_d = UPD_IDLE;
      default:  upd_d = UPD_IDLE;
    endcase
  end

  assign hold_o         = !init_done || (upd_q inside {UPD_HOLD, UPD_ACK});
  assign pull_in_o      = (upd_q == UPD_PULL);
  assign phy_upd_ack_o  = upd_ack_q;
  assign quiesce_ack_o  = quiesce_ack_q;
  assign init_done_o    = init_done;
  assign phy_init_req_o = init_req_q;

  // Delay commands to the PHY slot, with init commands in the last stage
  assign phy_row_o      = row_pipe_q[CMD_DELAY-1];
  assign phy_col_o      = col_pipe_q[CMD_DELAY-1];
  assign phy_wdata_o    = wdata_i;
  assign phy_wsb_o      = wsb_i;

  assign rd_valid_o     = rd_valid_q;
  assign rd_data_o      = rd_data_q;
  assign rd_sb_o        = rd_sb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q      <= INIT_START;
      init_wait_q <= '0;
      mrs_idx_q   <= '0;
      init_req_q  <= 1'b0;
      for (int k = 0; k < CMD_DELAY; k++) begin
        row_pipe_q[k] <= '{cmd: ROW_NOP, bank: '0, row: '0};
        col_pipe_q[k] <= '{cmd: COL_NOP, bank: '0, col: '0};
      end
      rd_valid_q    <= 1'b0;
      flight_q      <= '0;
      upd_q         <= UPD_IDLE;
      held_q        <= 1'b0;
      upd_ack_q     <= 1'b0;
      quiesce_ack_q <= 1'b0;
    end else begin
      init_q        <= init_d;
      init_wait_q   <= init_wait_d;
      mrs_idx_q     <= mrs_idx_d;
      init_req_q    <= init_req_d;
      row_pipe_q[0] <= row_cmd_i;
      col_pipe_q[0] <= col_cmd_i;
      for (int k = 1; k < CMD_DELAY; k++) begin
        row_pipe_q[k] <= row_pipe_q[k-1];
        col_pipe_q[k] <= col_pipe_q[k-1];
      end
      if (init_cmd.cmd != ROW_NOP) row_pipe_q[CMD_DELAY-1] <= init_cmd;
      rd_valid_q    <= phy_rvalid_i;
      flight_q      <= flight_q + FLIGHT_W'(read_issued) - FLIGHT_W'(phy_rvalid_i);
      upd_q         <= upd_d;
      held_q        <= (upd_q == UPD_HOLD);
      upd_ack_q     <= (upd_d == UPD_ACK) && phy_upd_req_i;
      quiesce_ack_q <= (upd_d == UPD_ACK) && quiesce_req_i;
    end
  end

  // Capture read data
  always_ff @(posedge clk_i) begin
    rd_data_q <= phy_rdata_i;
    rd_sb_q   <= phy_rsb_i;
  end

  `LK_ASSERT_KNOWN(RowCmdKnown, phy_row_o.cmd)
  `LK_ASSERT_KNOWN(ColCmdKnown, phy_col_o.cmd)
  `LK_ASSERT_KNOWN(ReadValidKnown, phy_rvalid_i)
  `LK_ASSERT(NoIssueDuringInit, !init_done |-> row_cmd_i.cmd == ROW_NOP && col_cmd_i.cmd == COL_NOP)
  `LK_ASSERT(
      NoIssueWhileAcked,
      (phy_upd_ack_o || quiesce_ack_o) |-> phy_row_o.cmd == ROW_NOP && phy_col_o.cmd == COL_NOP)
  `LK_ASSERT(ReadReturnExpected, phy_rvalid_i |-> flight_q != '0 || read_issued)
  `LK_ASSERT(FlightBounded, flight_q != '1)
endmodule
