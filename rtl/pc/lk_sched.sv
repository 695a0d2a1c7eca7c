// Pseudo-channel scheduler
module lk_sched
  import lk_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  sched_cfg_t             cfg_i,
    input  timing_t                timing_i,
    input  logic                   host_valid_i,
    input  sched_req_t             host_req_i,
    output logic                   host_ready_o,
    input  logic                   cb_valid_i,
    input  sched_req_t             cb_req_i,
    output logic                   cb_ready_o,
    input  logic                   maint_valid_i,
    input  sched_req_t             maint_req_i,
    output logic                   maint_ready_o,
    input  logic                   buf_ready_valid_i,
    input  logic [MERGE_W-1:0]     buf_ready_idx_i,
    input  logic                   rd_done_valid_i,
    input  rd_done_t               rd_done_i,
    input  logic                   pool_free_i,
    input  tim_status_t            tim_i,
    input  logic                   aux_valid_i,
    input  aux_row_t               aux_i,
    output logic                   aux_ready_o,
    input  logic [NUM_BANKS-1:0]   block_bank_i,
    input  logic                   hold_i,
    output row_cmd_t               row_cmd_o,
    output col_cmd_t               col_cmd_o,
    output col_info_t              col_info_o,
    output logic [1:0]             host_free_o,
    output logic [NUM_BANKS-1:0]   bank_pending_o,
    output logic                   empty_o,
    output logic                   inflight_o
);
endmodule
