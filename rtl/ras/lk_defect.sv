// March test, erasure lists, row selection and profiles
module lk_defect
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  reg_req_t                              reg_req_i,
    output reg_rsp_t                              reg_rsp_o,
    input  logic [2:0]                            e_i,
    output logic [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_o,
    output logic [NUM_PROFILES-1:0]               profile_busy_o,
    output logic                                  maint_req_valid_o,
    output logic [PC_W-1:0]                       maint_req_pc_o,
    output sched_req_t                            maint_req_o,
    output maint_wdata_t                          maint_wdata_o,
    input  logic                                  maint_req_ready_i,
    input  logic [NUM_PCS-1:0]                    maint_rsp_valid_i,
    input  maint_rsp_t [NUM_PCS-1:0]              maint_rsp_i,
    output logic                                  region_wr_valid_o,
    output logic [PC_W-1:0]                       region_wr_pc_o,
    output region_t                               region_wr_idx_o,
    output region_entry_t                         region_wr_o,
    input  logic                                  solve_req_i,
    input  logic [PC_W-1:0]                       solve_pc_i,
    input  region_t                               solve_region_i,
    output logic                                  solve_done_o,
    output logic                                  solve_migrate_o,
    output profile_id_t                           solve_profile_o,
    output logic                                  slot_exhausted_o
);
endmodule
