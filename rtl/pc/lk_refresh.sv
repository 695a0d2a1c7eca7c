// Refresh control
module lk_refresh
  import lk_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  refresh_cfg_t         cfg_i,
    input  timing_t              timing_i,
    input  logic [1:0]           temp_i,
    input  logic                 enable_i,
    input  logic                 self_refresh_i,
    input  tim_status_t          tim_i,
    input  logic [NUM_BANKS-1:0] bank_pending_i,
    input  row_cmd_t             issued_i,
    input  logic                 pull_in_i,
    output logic                 credit_ok_o,
    output logic                 req_valid_o,
    output aux_row_t             req_o,
    input  logic                 req_ready_i,
    output logic [NUM_BANKS-1:0] block_bank_o,
    output logic                 urgent_o,
    output logic                 need_o
);
endmodule
