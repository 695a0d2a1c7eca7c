// Scheduler unit testbench top
module tb_sched_top
  import lk_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [9:0]           age_cap_i,
    input  logic [9:0]           maint_age_cap_i,
    input  logic [5:0]           wr_high_i,
    input  logic [5:0]           wr_low_i,

    input  logic                 host_valid_i,
    input  logic [3:0]           host_kind_i,
    input  logic [PC_LINE_W-1:0] host_addr_i,
    input  logic [PORT_W-1:0]    host_port_i,
    input  logic [TAG_W-1:0]     host_tag_i,
    input  logic [MERGE_W-1:0]   host_buf_i,
    input  logic [2:0]           host_profile_i,
    input  logic [2:0]           host_new_profile_i,
    input  logic [10:0]          host_ccol_i,
    output logic                 host_ready_o,

    input  logic                 cb_valid_i,
    input  logic [3:0]           cb_kind_i,
    input  logic [PC_LINE_W-1:0] cb_addr_i,
    input  logic [PORT_W-1:0]    cb_port_i,
    input  logic [TAG_W-1:0]     cb_tag_i,
    input  logic [MERGE_W-1:0]   cb_buf_i,
    input  logic [2:0]           cb_profile_i,
    input  logic [2:0]           cb_new_profile_i,
    output logic                 cb_ready_o,
    input  logic                 cb_wb_wait_i,

    input  logic                 maint_valid_i,
    input  logic [3:0]           maint_kind_i,
    input  logic [PC_LINE_W-1:0] maint_addr_i,
    input  logic [PORT_W-1:0]    maint_port_i,
    input  logic [TAG_W-1:0]     maint_tag_i,
    input  logic [MERGE_W-1:0]   maint_buf_i,
    input  logic [2:0]           maint_profile_i,
    input  logic [2:0]           maint_new_profile_i,
    input  logic [10:0]          maint_ccol_i,
    output logic                 maint_ready_o,

    input  logic                 buf_ready_valid_i,
    input  logic [MERGE_W-1:0]   buf_ready_idx_i,
    input  logic                 rd_done_valid_i,
    input  logic [ENTRY_W-1:0]   rd_done_entry_i,
    input  logic                 rd_done_ue_i,
    input  logic                 rd_done_ce_i,
    input  logic                 rd_done_held_i,
    input  logic                 pool_free_i,
    input  logic [CCOL_LINES-1:0] ccol_read_ok_i,
    input  logic [CCOL_LINES-1:0] ccol_write_ok_i,
    output logic [1:0]           unpin_valid_o,
    output logic [CCOL_LINE_W-1:0] unpin_line0_o,
    output logic [CCOL_LINE_W-1:0] unpin_line1_o,

    input  logic                 aux_valid_i,
    input  logic [3:0]           aux_cmd_i,
    input  logic [BANK_W-1:0]    aux_bank_i,
    input  logic [ROW_W-1:0]     aux_row_i,
    output logic                 aux_ready_o,
    input  logic [NUM_BANKS-1:0] block_bank_i,
    input  logic                 hold_i,

    output logic [3:0]           row_cmd_o,
    output logic [BANK_W-1:0]    row_bank_o,
    output logic [ROW_W-1:0]     row_row_o,
    output logic [2:0]           col_cmd_o,
    output logic [BANK_W-1:0]    col_bank_o,
    output logic [COL_W-1:0]     col_col_o,
    output logic [3:0]           info_kind_o,
    output logic [ENTRY_W-1:0]   info_entry_o,
    output logic [PORT_W-1:0]    info_port_o,
    output logic [TAG_W-1:0]     info_tag_o,
    output logic [MERGE_W-1:0]   info_buf_o,
    output logic [2:0]           info_profile_o,
    output logic                 info_retry_o,
    output logic                 info_poison_o,
    output logic [PC_LINE_W-1:0] info_addr_o,
    output logic [10:0]          info_ccol_o,
    output logic [1:0]           host_free_o,
    output logic [NUM_BANKS-1:0] bank_pending_o,
    output logic                 empty_o,
    output logic                 inflight_o,

    output logic [NUM_BANKS-1:0] tim_open_o,
    output logic [NUM_BANKS-1:0] tim_act_ok_o,
    output logic [NUM_BANKS-1:0] tim_pre_ok_o,
    output logic [NUM_BANKS-1:0] tim_rd_ok_o,
    output logic [NUM_BANKS-1:0] tim_wr_ok_o,
    output logic [NUM_BANKS-1:0] tim_refpb_ok_o,
    output logic                 tim_prea_ok_o,
    output logic                 tim_refab_ok_o,
    output logic                 tim_pde_ok_o,
    output logic                 tim_pdx_ok_o,
    output logic                 tim_sre_ok_o,
    output logic                 tim_srx_ok_o,
    output logic                 tim_idle_o
);
  sched_cfg_t  cfg;
  sched_req_t  host_req, cb_req, maint_req;
  rd_done_t    rd_done;
  aux_row_t    aux;
  row_cmd_t    row_cmd;
  col_cmd_t    col_cmd;
  col_info_t   col_info;
  tim_status_t status;
  lk_sched_pkg::bank_ready_t early;

  // Pack the flat inputs
  assign cfg = '{age_cap: age_cap_i, maint_age_cap: maint_age_cap_i, wr_high: wr_high_i, wr_low: wr_low_i};

  assign host_req = '{
          kind: req_kind_e'(host_kind_i),
          addr: pc_addr_t'(host_addr_i),
          port: host_port_i,
          tag: host_tag_i,
          buf_idx: host_buf_i,
          profile: host_profile_i,
          new_profile: host_new_profile_i,
          ccol: ccol_ref_t'(host_ccol_i)
      };

  assign cb_req = '{
          kind: req_kind_e'(cb_kind_i),
          addr: pc_addr_t'(cb_addr_i),
          port: cb_port_i,
          tag: cb_tag_i,
          buf_idx: cb_buf_i,
          profile: cb_profile_i,
          new_profile: cb_new_profile_i,
          ccol: '0
      };

  assign maint_req = '{
          kind: req_kind_e'(maint_kind_i),
          addr: pc_addr_t'(maint_addr_i),
          port: maint_port_i,
          tag: maint_tag_i,
          buf_idx: maint_buf_i,
          profile: maint_profile_i,
          new_profile: maint_new_profile_i,
          ccol: ccol_ref_t'(maint_ccol_i)
      };

  assign rd_done = '{entry: rd_done_entry_i, ue: rd_done_ue_i, ce: rd_done_ce_i, held: rd_done_held_i};
  assign aux = '{cmd: row_cmd_e'(aux_cmd_i), bank: aux_bank_i, row: aux_row_i};

  lk_sched u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .timing_i         (TIMING_DEFAULT),
      .host_valid_i     (host_valid_i),
      .host_req_i       (host_req),
      .host_ready_o     (host_ready_o),
      .cb_valid_i       (cb_valid_i),
      .cb_req_i         (cb_req),
      .cb_ready_o       (cb_ready_o),
      .cb_wb_wait_i     (cb_wb_wait_i),
      .maint_valid_i    (maint_valid_i),
      .maint_req_i      (maint_req),
      .maint_ready_o    (maint_ready_o),
      .ccol_read_ok_i   (ccol_read_ok_i),
      .ccol_write_ok_i  (ccol_write_ok_i),
      .ccol_unpin_valid_o(unpin_valid_o),
      .ccol_unpin_line_o({unpin_line1_o, unpin_line0_o}),
      .buf_ready_valid_i(buf_ready_valid_i),
      .buf_ready_idx_i  (buf_ready_idx_i),
      .rd_done_valid_i  (rd_done_valid_i),
      .rd_done_i        (rd_done),
      .pool_free_i      (pool_free_i),
      .tim_i            (status),
      .tim_early_i      (early),
      .aux_valid_i      (aux_valid_i),
      .aux_i            (aux),
      .aux_ready_o      (aux_ready_o),
      .block_bank_i     (block_bank_i),
      .hold_i           (hold_i),
      .row_cmd_o        (row_cmd),
      .col_cmd_o        (col_cmd),
      .col_info_o       (col_info),
      .host_free_o      (host_free_o),
      .bank_pending_o   (bank_pending_o),
      .empty_o          (empty_o),
      .inflight_o       (inflight_o)
  );

  lk_timing u_timing (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .timing_i (TIMING_DEFAULT),
      .row_cmd_i(row_cmd),
      .col_cmd_i(col_cmd),
      .status_o (status),
      .early_o  (early)
  );

  // Unpack the outputs
  assign row_cmd_o      = row_cmd.cmd;
  assign row_bank_o     = row_cmd.bank;
  assign row_row_o      = row_cmd.row;
  assign col_cmd_o      = col_cmd.cmd;
  assign col_bank_o     = col_cmd.bank;
  assign col_col_o      = col_cmd.col;
  assign info_kind_o    = col_info.kind;
  assign info_entry_o   = col_info.entry;
  assign info_port_o    = col_info.port;
  assign info_tag_o     = col_info.tag;
  assign info_buf_o     = col_info.buf_idx;
  assign info_profile_o = col_info.profile;
  assign info_retry_o   = col_info.retry;
  assign info_poison_o  = col_info.poison;
  assign info_addr_o    = col_info.addr;
  assign info_ccol_o    = col_info.ccol;

  assign tim_open_o     = status.open;
  assign tim_act_ok_o   = status.act_ok;
  assign tim_pre_ok_o   = status.pre_ok;
  assign tim_rd_ok_o    = status.rd_ok;
  assign tim_wr_ok_o    = status.wr_ok;
  assign tim_refpb_ok_o = status.refpb_ok;
  assign tim_prea_ok_o  = status.prea_ok;
  assign tim_refab_ok_o = status.refab_ok;
  assign tim_pde_ok_o   = status.pde_ok;
  assign tim_pdx_ok_o   = status.pdx_ok;
  assign tim_sre_ok_o   = status.sre_ok;
  assign tim_srx_ok_o   = status.srx_ok;
  assign tim_idle_o     = status.idle;
endmodule
