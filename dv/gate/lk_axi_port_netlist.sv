// AXI port from its netlist
module lk_axi_port
  import lk_pkg::*;
  import lk_axi_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  map_cfg_t                    map_cfg_i,
    input  logic                        map_closed_i,
    input  logic                        hold_i,
    output logic                        idle_o,
    input  logic                        awvalid_i,
    output logic                        awready_o,
    input  logic       [  AXI_ID_W-1:0] awid_i,
    input  logic       [AXI_ADDR_W-1:0] awaddr_i,
    input  logic       [ AXI_LEN_W-1:0] awlen_i,
    input  logic       [AXI_SIZE_W-1:0] awsize_i,
    input  axi_burst_e                  awburst_i,
    input  logic                        awlock_i,
    input  logic                        wvalid_i,
    output logic                        wready_o,
    input  logic       [AXI_DATA_W-1:0] wdata_i,
    input  logic       [AXI_STRB_W-1:0] wstrb_i,
    input  logic                        wlast_i,
    output logic                        bvalid_o,
    input  logic                        bready_i,
    output logic       [  AXI_ID_W-1:0] bid_o,
    output axi_resp_e                   bresp_o,
    input  logic                        arvalid_i,
    output logic                        arready_o,
    input  logic       [  AXI_ID_W-1:0] arid_i,
    input  logic       [AXI_ADDR_W-1:0] araddr_i,
    input  logic       [ AXI_LEN_W-1:0] arlen_i,
    input  logic       [AXI_SIZE_W-1:0] arsize_i,
    input  axi_burst_e                  arburst_i,
    input  logic                        arlock_i,
    output logic                        rvalid_o,
    input  logic                        rready_i,
    output logic       [  AXI_ID_W-1:0] rid_o,
    output logic       [AXI_DATA_W-1:0] rdata_o,
    output axi_resp_e                   rresp_o,
    output logic                        rlast_o,
    output logic                        req_valid_o,
    output host_req_t                   req_o,
    input  logic                        req_ready_i,
    input  logic                        wdb_rd_valid_i,
    input  logic       [     WDB_W-1:0] wdb_rd_idx_i,
    output wdata_t                      wdb_rd_data_o,
    input  logic                        wr_accept_valid_i,
    input  logic       [     TAG_W-1:0] wr_accept_tag_i,
    input  logic                        rsp_valid_i,
    input  rd_rsp_t                     rsp_i
);
  // Netlist ports
  logic [$bits(axi_resp_e)-1:0] bresp;
  logic [$bits(axi_resp_e)-1:0] rresp;
  logic [$bits(host_req_t)-1:0] req;
  logic [   $bits(wdata_t)-1:0] wdb_rd_data;

  assign bresp_o       = axi_resp_e'(bresp);
  assign rresp_o       = axi_resp_e'(rresp);
  assign req_o         = host_req_t'(req);
  assign wdb_rd_data_o = wdata_t'(wdb_rd_data);

  // Pick the netlist synthesized for this port. Only the reduced build's two ports have one, so any
  // other port stops elaboration instead of running the wrong PORT_ID.
  if (NUM_PCS == 2 && PORT_ID == 0) begin : g_port0
    lk_axi_port_netlist_port0 u_netlist (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .map_cfg_i        (map_cfg_i),
        .map_closed_i     (map_closed_i),
        .hold_i           (hold_i),
        .idle_o           (idle_o),
        .awvalid_i        (awvalid_i),
        .awready_o        (awready_o),
        .awid_i           (awid_i),
        .awaddr_i         (awaddr_i),
        .awlen_i          (awlen_i),
        .awsize_i         (awsize_i),
        .awburst_i        (awburst_i),
        .awlock_i         (awlock_i),
        .wvalid_i         (wvalid_i),
        .wready_o         (wready_o),
        .wdata_i          (wdata_i),
        .wstrb_i          (wstrb_i),
        .wlast_i          (wlast_i),
        .bvalid_o         (bvalid_o),
        .bready_i         (bready_i),
        .bid_o            (bid_o),
        .bresp_o          (bresp),
        .arvalid_i        (arvalid_i),
        .arready_o        (arready_o),
        .arid_i           (arid_i),
        .araddr_i         (araddr_i),
        .arlen_i          (arlen_i),
        .arsize_i         (arsize_i),
        .arburst_i        (arburst_i),
        .arlock_i         (arlock_i),
        .rvalid_o         (rvalid_o),
        .rready_i         (rready_i),
        .rid_o            (rid_o),
        .rdata_o          (rdata_o),
        .rresp_o          (rresp),
        .rlast_o          (rlast_o),
        .req_valid_o      (req_valid_o),
        .req_o            (req),
        .req_ready_i      (req_ready_i),
        .wdb_rd_valid_i   (wdb_rd_valid_i),
        .wdb_rd_idx_i     (wdb_rd_idx_i),
        .wdb_rd_data_o    (wdb_rd_data),
        .wr_accept_valid_i(wr_accept_valid_i),
        .wr_accept_tag_i  (wr_accept_tag_i),
        .rsp_valid_i      (rsp_valid_i),
        .rsp_i            (rsp_i)
    );
  end else if (NUM_PCS == 2 && PORT_ID == 1) begin : g_port1
    lk_axi_port_netlist_port1 u_netlist (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .map_cfg_i        (map_cfg_i),
        .map_closed_i     (map_closed_i),
        .hold_i           (hold_i),
        .idle_o           (idle_o),
        .awvalid_i        (awvalid_i),
        .awready_o        (awready_o),
        .awid_i           (awid_i),
        .awaddr_i         (awaddr_i),
        .awlen_i          (awlen_i),
        .awsize_i         (awsize_i),
        .awburst_i        (awburst_i),
        .awlock_i         (awlock_i),
        .wvalid_i         (wvalid_i),
        .wready_o         (wready_o),
        .wdata_i          (wdata_i),
        .wstrb_i          (wstrb_i),
        .wlast_i          (wlast_i),
        .bvalid_o         (bvalid_o),
        .bready_i         (bready_i),
        .bid_o            (bid_o),
        .bresp_o          (bresp),
        .arvalid_i        (arvalid_i),
        .arready_o        (arready_o),
        .arid_i           (arid_i),
        .araddr_i         (araddr_i),
        .arlen_i          (arlen_i),
        .arsize_i         (arsize_i),
        .arburst_i        (arburst_i),
        .arlock_i         (arlock_i),
        .rvalid_o         (rvalid_o),
        .rready_i         (rready_i),
        .rid_o            (rid_o),
        .rdata_o          (rdata_o),
        .rresp_o          (rresp),
        .rlast_o          (rlast_o),
        .req_valid_o      (req_valid_o),
        .req_o            (req),
        .req_ready_i      (req_ready_i),
        .wdb_rd_valid_i   (wdb_rd_valid_i),
        .wdb_rd_idx_i     (wdb_rd_idx_i),
        .wdb_rd_data_o    (wdb_rd_data),
        .wr_accept_valid_i(wr_accept_valid_i),
        .wr_accept_tag_i  (wr_accept_tag_i),
        .rsp_valid_i      (rsp_valid_i),
        .rsp_i            (rsp_i)
    );
  end else begin : g_no_netlist
    $error("lk_axi_port: no netlist for PORT_ID %0d with NUM_PCS %0d", PORT_ID, NUM_PCS);
  end
endmodule
