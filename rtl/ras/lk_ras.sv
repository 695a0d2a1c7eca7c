// Patrol scrub, error log, retry accounting and online migration
module lk_ras
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  reg_req_t                     reg_req_i,
    output reg_rsp_t                     reg_rsp_o,
    output logic                         irq_o,
    input  logic [NUM_PCS-1:0]           ecc_event_valid_i,
    input  ecc_event_t [NUM_PCS-1:0]     ecc_event_i,
    output logic [NUM_PCS-1:0]           maint_req_valid_o,
    output sched_req_t [NUM_PCS-1:0]     maint_req_o,
    output maint_wdata_t [NUM_PCS-1:0]   maint_wdata_o,
    input  logic [NUM_PCS-1:0]           maint_req_ready_i,
    input  logic [NUM_PCS-1:0]           maint_rsp_valid_i,
    input  maint_rsp_t [NUM_PCS-1:0]     maint_rsp_i,
    input  logic                         defect_req_valid_i,
    input  logic [PC_W-1:0]              defect_req_pc_i,
    input  sched_req_t                   defect_req_i,
    input  maint_wdata_t                 defect_wdata_i,
    output logic                         defect_req_ready_o,
    output migr_state_t [NUM_PCS-1:0]    migr_o,
    output logic                         solve_req_o,
    output logic [PC_W-1:0]              solve_pc_o,
    output region_t                      solve_region_o,
    input  logic                         solve_done_i,
    input  logic                         solve_migrate_i,
    input  profile_id_t                  solve_profile_i,
    input  logic                         slot_exhausted_i
);
endmodule
