// Scheduler smoke testbench top
module sched_smoke_tb
  import lk_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [          9:0] age_cap_i,
    input  logic [          9:0] maint_age_cap_i,
    input  logic [          5:0] wr_high_i,
    input  logic [          5:0] wr_low_i,
    input  logic                 host_valid_i,
    input  logic [         48:0] host_req_i,
    output logic                 host_ready_o,
    input  logic                 cb_valid_i,
    input  logic [         48:0] cb_req_i,
    output logic                 cb_ready_o,
    input  logic                 maint_valid_i,
    input  logic [         48:0] maint_req_i,
    output logic                 maint_ready_o,
    input  logic                 buf_ready_valid_i,
    input  logic [          5:0] buf_ready_idx_i,
    input  logic                 rd_done_valid_i,
    input  logic [          5:0] rd_done_entry_i,
    input  logic                 rd_done_ue_i,
    input  logic                 rd_done_ce_i,
    input  logic                 pool_free_i,
    input  logic                 aux_valid_i,
    input  logic [          3:0] aux_cmd_i,
    input  logic [          5:0] aux_bank_i,
    output logic                 aux_ready_o,
    input  logic [NUM_BANKS-1:0] block_bank_i,
    input  logic                 hold_i,
    input  logic                 dump_i,
    output logic [          3:0] row_cmd_o,
    output logic [          5:0] row_bank_o,
    output logic [         13:0] row_row_o,
    output logic [          2:0] col_cmd_o,
    output logic [          5:0] col_bank_o,
    output logic [          3:0] col_col_o,
    output logic [         63:0] col_info_o,
    output logic [          1:0] host_free_o,
    output logic [NUM_BANKS-1:0] bank_pending_o,
    output logic                 empty_o,
    output logic                 inflight_o,
    output logic [NUM_BANKS-1:0] tim_open_o,
    output logic [NUM_BANKS-1:0] tim_pre_ok_o,
    output logic [NUM_BANKS-1:0] tim_refpb_ok_o,
    output logic [          6:0] tim_flags_o
);
  tim_status_t tim;
  lk_sched_pkg::bank_ready_t early;
  row_cmd_t    row_cmd;
  col_cmd_t    col_cmd;
  col_info_t   col_info;
  aux_row_t    aux;
  sched_cfg_t  cfg;

  // Requests arrive packed as {new_profile, profile, buf_idx, tag, port, addr, kind}
  function automatic sched_req_t unpack(input logic [48:0] bits);
    sched_req_t req;
    req.kind        = req_kind_e'(bits[3:0]);
    req.addr        = bits[27:4];
    req.port        = bits[30:28];
    req.tag         = bits[36:31];
    req.buf_idx     = bits[42:37];
    req.profile     = bits[45:43];
    req.new_profile = bits[48:46];
    return req;
  endfunction

  assign cfg = '{
          age_cap: age_cap_i,
          maint_age_cap: maint_age_cap_i,
          wr_high: wr_high_i,
          wr_low: wr_low_i
      };
  assign aux = '{cmd: row_cmd_e'(aux_cmd_i), bank: aux_bank_i, row: '0};

  lk_sched u_sched (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .timing_i(TIMING_DEFAULT),
      .host_valid_i(host_valid_i),
      .host_req_i(unpack(host_req_i)),
      .host_ready_o(host_ready_o),
      .cb_valid_i(cb_valid_i),
      .cb_req_i(unpack(cb_req_i)),
      .cb_ready_o(cb_ready_o),
      .cb_wb_wait_i(1'b0),
      .maint_valid_i(maint_valid_i),
      .maint_req_i(unpack(maint_req_i)),
      .maint_ready_o(maint_ready_o),
      .buf_ready_valid_i(buf_ready_valid_i),
      .buf_ready_idx_i(buf_ready_idx_i),
      .rd_done_valid_i(rd_done_valid_i),
      .ccol_read_ok_i('0),
      .ccol_write_ok_i('0),
      .ccol_unpin_valid_o(),
      .ccol_unpin_line_o(),
      .rd_done_i('{entry: rd_done_entry_i, ue: rd_done_ue_i, ce: rd_done_ce_i, held: 1'b0}),
      .pool_free_i(pool_free_i),
      .tim_i(tim),
      .tim_early_i(early),
      .aux_valid_i(aux_valid_i),
      .aux_i(aux),
      .aux_ready_o(aux_ready_o),
      .block_bank_i(block_bank_i),
      .hold_i(hold_i),
      .row_cmd_o(row_cmd),
      .col_cmd_o(col_cmd),
      .col_info_o(col_info),
      .host_free_o(host_free_o),
      .bank_pending_o(bank_pending_o),
      .empty_o(empty_o),
      .inflight_o(inflight_o)
  );

  lk_timing u_timing (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .timing_i (TIMING_DEFAULT),
      .row_cmd_i(row_cmd),
      .col_cmd_i(col_cmd),
      .status_o (tim),
      .early_o  (early)
  );

  assign row_cmd_o = row_cmd.cmd;
  assign row_bank_o = row_cmd.bank;
  assign row_row_o = row_cmd.row;
  assign col_cmd_o = col_cmd.cmd;
  assign col_bank_o = col_cmd.bank;
  assign col_col_o = col_cmd.col;

  // Column info as {addr, poison, retry, profile, buf_idx, tag, port, entry, kind}
  assign col_info_o = {
    10'd0,
    col_info.addr,
    col_info.poison,
    col_info.retry,
    col_info.profile,
    col_info.buf_idx,
    col_info.tag,
    col_info.port,
    col_info.entry,
    col_info.kind
  };

  assign tim_open_o = tim.open;
  assign tim_pre_ok_o = tim.pre_ok;
  assign tim_refpb_ok_o = tim.refpb_ok;
  assign tim_flags_o = {
    tim.idle, tim.srx_ok, tim.sre_ok, tim.pdx_ok, tim.pde_ok, tim.refab_ok, tim.prea_ok
  };

  // Print the queue when the C++ side asks for it
  always @(posedge clk_i) begin
    if (dump_i) begin
      $display("    credit %0d write_mode %0b urgent %0b idx %0d bank %0d", u_sched.credit_q,
               u_sched.write_mode, u_sched.urgent, u_sched.urgent_idx, u_sched.urgent_bank);
      $display("    aux stage %0b cmd %0d bank %0d hold %0b", u_sched.u_pick.aux_valid_q,
               u_sched.u_pick.aux_q.cmd, u_sched.u_pick.aux_q.bank, u_sched.u_pick.hold_q);
      for (int i = 0; i < SCHED_DEPTH; i++) begin
        if (u_sched.entry[i].valid) begin
          $display(
              "    e%0d kind %0d line %06x ph %0d res %0b wait %0b dep %0d tail %0b blk %0b fwd %0b data %0b hit %0b rank %0d aged %0b col %0b row %0b",
              i, u_sched.entry[i].kind, u_sched.entry[i].addr, u_sched.entry[i].phase,
              u_sched.entry[i].resolved, u_sched.entry[i].waits, u_sched.entry[i].dep,
              u_sched.entry[i].tail, u_sched.entry[i].blocking, u_sched.entry[i].fwd_pending,
              u_sched.entry[i].data_ready, u_sched.entry[i].hit, u_sched.entry[i].rank,
              u_sched.entry[i].aged, u_sched.col_sel[i], u_sched.row_sel[i]);
        end
      end
    end
  end
endmodule
