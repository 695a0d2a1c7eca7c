// Request and response switch between ports and pseudo-channels
module lk_xbar
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_PCS   = 8
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [NUM_PORTS-1:0]                req_valid_i,
    input  host_req_t [NUM_PORTS-1:0]           req_i,
    output logic [NUM_PORTS-1:0]                req_ready_o,
    output logic [NUM_PORTS-1:0]                wdb_rd_valid_o,
    output logic [NUM_PORTS-1:0][WDB_W-1:0]     wdb_rd_idx_o,
    input  wdata_t [NUM_PORTS-1:0]              wdb_rd_data_i,
    output logic [NUM_PORTS-1:0]                wr_accept_valid_o,
    output logic [NUM_PORTS-1:0][TAG_W-1:0]     wr_accept_tag_o,
    output logic [NUM_PORTS-1:0]                rsp_valid_o,
    output rd_rsp_t [NUM_PORTS-1:0]             rsp_o,
    output logic [NUM_PCS-1:0]                  pc_req_valid_o,
    output host_req_t [NUM_PCS-1:0]             pc_req_o,
    output logic [NUM_PCS-1:0]                  pc_wdata_valid_o,
    output wdata_t [NUM_PCS-1:0]                pc_wdata_o,
    input  logic [NUM_PCS-1:0]                  pc_host_credit_i,
    input  logic [NUM_PCS-1:0]                  pc_wr_credit_i,
    input  logic [NUM_PCS-1:0][MAX_PORTS-1:0]   pc_rsp_avail_i,
    output logic [NUM_PCS-1:0]                  pc_rsp_pop_o,
    output logic [NUM_PCS-1:0][PORT_W-1:0]      pc_rsp_pop_port_o,
    input  logic [NUM_PCS-1:0]                  pc_rsp_valid_i,
    input  rd_rsp_t [NUM_PCS-1:0]               pc_rsp_i
);
endmodule
