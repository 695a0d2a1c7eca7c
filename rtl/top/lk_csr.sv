// APB4 register port
module lk_csr
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_PCS   = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic [APB_ADDR_W-1:0]                 paddr_i,
    input  logic [APB_DATA_W-1:0]                 pwdata_i,
    input  logic [APB_DATA_W/8-1:0]               pstrb_i,
    output logic                                  pready_o,
    output logic [APB_DATA_W-1:0]                 prdata_o,
    output logic                                  pslverr_o,
    output map_cfg_t                              map_cfg_o,
    output logic                                  map_hold_o,
    input  logic [NUM_PORTS-1:0]                  port_idle_i,
    input  logic [NUM_PCS-1:0]                    pc_idle_i,
    output timing_t                               timing_shadow_o,
    output logic [NUM_PCS-1:0]                    timing_apply_req_o,
    input  logic [NUM_PCS-1:0]                    timing_apply_ack_i,
    output sched_cfg_t                            sched_cfg_o,
    output refresh_cfg_t                          refresh_cfg_o,
    output power_cfg_t                            power_cfg_o,
    output logic [2:0]                            ecc_e_o,
    input  logic [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    output logic                                  init_start_o,
    input  logic [NUM_PCS-1:0]                    init_done_i,
    input  power_state_e [NUM_PCS-1:0]            power_state_i,
    input  logic [1:0]                            temp_i,
    output reg_req_t                              ras_reg_req_o,
    input  reg_rsp_t                              ras_reg_rsp_i,
    output reg_req_t                              defect_reg_req_o,
    input  reg_rsp_t                              defect_reg_rsp_i,
    input  logic                                  ras_irq_i,
    output logic                                  irq_o
);
endmodule
