// PHY command interface, read capture, init and PHY update
module lk_phy_if
  import lk_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  timing_t               timing_i,
    input  logic                  init_start_i,
    output logic                  init_done_o,
    input  row_cmd_t              row_cmd_i,
    input  col_cmd_t              col_cmd_i,
    input  logic [AXI_DATA_W-1:0] wdata_i,
    input  logic [SIDEBAND_W-1:0] wsb_i,
    output row_cmd_t              phy_row_o,
    output col_cmd_t              phy_col_o,
    output logic [AXI_DATA_W-1:0] phy_wdata_o,
    output logic [SIDEBAND_W-1:0] phy_wsb_o,
    input  logic                  phy_rvalid_i,
    input  logic [AXI_DATA_W-1:0] phy_rdata_i,
    input  logic [SIDEBAND_W-1:0] phy_rsb_i,
    output logic                  phy_init_req_o,
    input  logic                  phy_init_done_i,
    input  logic                  phy_upd_req_i,
    output logic                  phy_upd_ack_o,
    output logic                  rd_valid_o,
    output logic [AXI_DATA_W-1:0] rd_data_o,
    output logic [SIDEBAND_W-1:0] rd_sb_o,
    input  logic                  quiesce_req_i,
    output logic                  quiesce_ack_o,
    input  logic                  refresh_ready_i,
    output logic                  pull_in_o,
    output logic                  hold_o
);
endmodule
