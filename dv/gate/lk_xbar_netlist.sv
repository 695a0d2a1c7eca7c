// Switch from its netlist
module lk_xbar
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_PCS   = 8,
    parameter int unsigned VOQ_DEPTH = 8,
    parameter int unsigned ITERS     = 2,
    parameter int unsigned LINE_ID_W = 1 + TAG_W
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic      [NUM_PORTS-1:0]                req_valid_i,
    input  host_req_t [NUM_PORTS-1:0]                req_i,
    output logic      [NUM_PORTS-1:0]                req_ready_o,
    output logic      [NUM_PORTS-1:0]                wdb_rd_valid_o,
    output logic      [NUM_PORTS-1:0][    WDB_W-1:0] wdb_rd_idx_o,
    input  wdata_t    [NUM_PORTS-1:0]                wdb_rd_data_i,
    output logic      [NUM_PORTS-1:0]                wr_accept_valid_o,
    output logic      [NUM_PORTS-1:0][    TAG_W-1:0] wr_accept_tag_o,
    output logic      [NUM_PORTS-1:0]                rsp_valid_o,
    output rd_rsp_t   [NUM_PORTS-1:0]                rsp_o,
    output logic      [  NUM_PCS-1:0]                pc_req_valid_o,
    output host_req_t [  NUM_PCS-1:0]                pc_req_o,
    output logic      [  NUM_PCS-1:0]                pc_wdata_valid_o,
    output wdata_t    [  NUM_PCS-1:0]                pc_wdata_o,
    input  logic      [  NUM_PCS-1:0]                pc_host_credit_i,
    input  logic      [  NUM_PCS-1:0]                pc_wr_credit_i,
    input  logic      [  NUM_PCS-1:0][MAX_PORTS-1:0] pc_rsp_avail_i,
    output logic      [  NUM_PCS-1:0]                pc_rsp_pop_o,
    output logic      [  NUM_PCS-1:0][   PORT_W-1:0] pc_rsp_pop_port_o,
    input  logic      [  NUM_PCS-1:0]                pc_rsp_valid_i,
    input  rd_rsp_t   [  NUM_PCS-1:0]                pc_rsp_i
);
  // Netlist ports
  logic [NUM_PORTS*$bits(rd_rsp_t)-1:0] rsp;
  logic [NUM_PCS*$bits(host_req_t)-1:0] pc_req;
  logic [NUM_PCS*$bits(wdata_t)-1:0] pc_wdata;

  assign rsp_o      = rsp;
  assign pc_req_o   = pc_req;
  assign pc_wdata_o = pc_wdata;

  // Take the netlist of the reduced build's size, and stop elaboration at any other
  if (NUM_PORTS == 2 && NUM_PCS == 2 && VOQ_DEPTH == 8 && ITERS == 2 && LINE_ID_W == 1 + TAG_W)
  begin : g_reduced
    lk_xbar_netlist u_netlist (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .req_valid_i      (req_valid_i),
        .req_i            (req_i),
        .req_ready_o      (req_ready_o),
        .wdb_rd_valid_o   (wdb_rd_valid_o),
        .wdb_rd_idx_o     (wdb_rd_idx_o),
        .wdb_rd_data_i    (wdb_rd_data_i),
        .wr_accept_valid_o(wr_accept_valid_o),
        .wr_accept_tag_o  (wr_accept_tag_o),
        .rsp_valid_o      (rsp_valid_o),
        .rsp_o            (rsp),
        .pc_req_valid_o   (pc_req_valid_o),
        .pc_req_o         (pc_req),
        .pc_wdata_valid_o (pc_wdata_valid_o),
        .pc_wdata_o       (pc_wdata),
        .pc_host_credit_i (pc_host_credit_i),
        .pc_wr_credit_i   (pc_wr_credit_i),
        .pc_rsp_avail_i   (pc_rsp_avail_i),
        .pc_rsp_pop_o     (pc_rsp_pop_o),
        .pc_rsp_pop_port_o(pc_rsp_pop_port_o),
        .pc_rsp_valid_i   (pc_rsp_valid_i),
        .pc_rsp_i         (pc_rsp_i)
    );
  end else begin : g_no_netlist
    $error("lk_xbar: no netlist for %0d ports and %0d PCs", NUM_PORTS, NUM_PCS);
  end
endmodule
