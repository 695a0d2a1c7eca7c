// Power-down and self-refresh control
module lk_power
  import lk_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  power_cfg_t   cfg_i,
    input  timing_t      timing_i,
    input  logic         enable_i,
    input  logic         wake_i,
    input  logic         queue_empty_i,
    input  tim_status_t  tim_i,
    output logic         req_valid_o,
    output aux_row_t     req_o,
    input  logic         req_ready_i,
    output logic         block_o,
    output power_state_e state_o
);
endmodule
