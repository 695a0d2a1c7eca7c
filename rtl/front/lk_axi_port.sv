// AXI4 slave port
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
    /* verilator lint_off UNUSEDSIGNAL */
    // Exclusive accesses are answered OKAY and performed as normal accesses
    input  logic                        awlock_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    /* verilator lint_off UNUSEDSIGNAL */
    // Exclusive accesses are answered OKAY and performed as normal accesses
    input  logic                        arlock_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
  `include "lk_assert.svh"

  localparam int unsigned OutDepth = 2;

  logic                      active_q;

  // Read side
  logic                      rd_new_valid;
  logic      [ AR_IDX_W-1:0] rd_new_idx;
  logic      [ AXI_ID_W-1:0] rd_new_id;
  logic                      rd_retire_valid;
  logic      [ AR_IDX_W-1:0] rd_retire_idx;
  logic                      slot_avail;
  logic      [    ROB_W-1:0] slot_idx;
  logic                      rd_line_valid;
  host_req_t                 rd_line;
  logic      [ AR_IDX_W-1:0] rd_line_burst;
  logic      [ AXI_ID_W-1:0] rd_line_id;
  logic      [AXI_LEN_W-1:0] rd_line_extra;
  logic                      rd_line_first;
  logic                      rd_line_last;
  logic                      rd_line_decerr;
  logic                      rd_go;
  logic                      rd_idle;

  // Write side
  logic                      wr_new_valid;
  logic      [ AW_IDX_W-1:0] wr_new_idx;
  logic      [ AXI_ID_W-1:0] wr_new_id;
  logic                      wr_free_valid;
  logic      [ AW_IDX_W-1:0] wr_free_idx;
  logic                      wr_line_pushed;
  logic                      wr_burst_done;
  logic                      wr_line_decerr;
  logic      [ AW_IDX_W-1:0] wr_burst_idx;
  logic                      wr_line_valid;
  wr_line_t                  wr_line;
  host_req_t                 wr_req;
  logic                      wr_go;
  logic                      wr_idle;

  // Request output
  host_req_t [ OutDepth-1:0] out_q;
  logic      [ OutDepth-1:0] out_drop_q;
  logic      [          1:0] out_count_q;
  logic                      out_space;
  logic                      out_pop;
  logic      [          1:0] out_kept;
  logic                      rd_wants;
  logic                      rd_wins;
  logic                      wr_wins;
  logic                      prefer_rd_q;

  // Hold every READY low until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  lk_axi_rd_split #(
      .PORT_ID(PORT_ID),
      .NUM_PCS(NUM_PCS)
  ) u_rd_split (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_i          (active_q),
      .hold_i            (hold_i),
      .map_cfg_i         (map_cfg_i),
      .map_closed_i      (map_closed_i),
      .arvalid_i         (arvalid_i),
      .arready_o         (arready_o),
      .arid_i            (arid_i),
      .araddr_i          (araddr_i),
      .arlen_i           (arlen_i),
      .arsize_i          (arsize_i),
      .arburst_i         (arburst_i),
      .new_valid_o       (rd_new_valid),
      .new_idx_o         (rd_new_idx),
      .new_id_o          (rd_new_id),
      .retire_valid_i    (rd_retire_valid),
      .retire_idx_i      (rd_retire_idx),
      .slot_avail_i      (slot_avail),
      .slot_idx_i        (slot_idx),
      .line_valid_o      (rd_line_valid),
      .line_o            (rd_line),
      .line_burst_o      (rd_line_burst),
      .line_id_o         (rd_line_id),
      .line_extra_beats_o(rd_line_extra),
      .line_first_o      (rd_line_first),
      .line_last_o       (rd_line_last),
      .line_decerr_o     (rd_line_decerr),
      .line_go_i         (rd_go),
      .idle_o            (rd_idle)
  );

  lk_axi_rob u_rob (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .new_valid_i        (rd_new_valid),
      .new_idx_i          (rd_new_idx),
      .new_id_i           (rd_new_id),
      .slot_avail_o       (slot_avail),
      .slot_idx_o         (slot_idx),
      .alloc_i            (rd_go),
      .alloc_burst_i      (rd_line_burst),
      .alloc_id_i         (rd_line_id),
      .alloc_extra_beats_i(rd_line_extra),
      .alloc_first_i      (rd_line_first),
      .alloc_last_i       (rd_line_last),
      .alloc_decerr_i     (rd_line_decerr),
      .rsp_valid_i        (rsp_valid_i),
      .rsp_i              (rsp_i),
      .rvalid_o           (rvalid_o),
      .rready_i           (rready_i),
      .rid_o              (rid_o),
      .rdata_o            (rdata_o),
      .rresp_o            (rresp_o),
      .rlast_o            (rlast_o),
      .retire_valid_o     (rd_retire_valid),
      .retire_idx_o       (rd_retire_idx)
  );

  lk_axi_wr_data #(
      .NUM_PCS(NUM_PCS)
  ) u_wr_data (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (active_q),
      .hold_i        (hold_i),
      .map_cfg_i     (map_cfg_i),
      .map_closed_i  (map_closed_i),
      .awvalid_i     (awvalid_i),
      .awready_o     (awready_o),
      .awid_i        (awid_i),
      .awaddr_i      (awaddr_i),
      .awlen_i       (awlen_i),
      .awsize_i      (awsize_i),
      .awburst_i     (awburst_i),
      .wvalid_i      (wvalid_i),
      .wready_o      (wready_o),
      .wdata_i       (wdata_i),
      .wstrb_i       (wstrb_i),
      .wlast_i       (wlast_i),
      .new_valid_o   (wr_new_valid),
      .new_idx_o     (wr_new_idx),
      .new_id_o      (wr_new_id),
      .free_valid_i  (wr_free_valid),
      .free_idx_i    (wr_free_idx),
      .line_pushed_o (wr_line_pushed),
      .burst_done_o  (wr_burst_done),
      .line_decerr_o (wr_line_decerr),
      .burst_idx_o   (wr_burst_idx),
      .line_valid_o  (wr_line_valid),
      .line_o        (wr_line),
      .line_go_i     (wr_go),
      .wdb_rd_valid_i(wdb_rd_valid_i),
      .wdb_rd_idx_i  (wdb_rd_idx_i),
      .wdb_rd_data_o (wdb_rd_data_o),
      .idle_o        (wr_idle)
  );

  lk_axi_wr_resp u_wr_resp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .new_valid_i   (wr_new_valid),
      .new_idx_i     (wr_new_idx),
      .new_id_i      (wr_new_id),
      .line_pushed_i (wr_line_pushed),
      .burst_done_i  (wr_burst_done),
      .line_decerr_i (wr_line_decerr),
      .burst_idx_i   (wr_burst_idx),
      .accept_valid_i(wr_accept_valid_i),
      .accept_tag_i  (wr_accept_tag_i),
      .bvalid_o      (bvalid_o),
      .bready_i      (bready_i),
      .bid_o         (bid_o),
      .bresp_o       (bresp_o),
      .free_valid_o  (wr_free_valid),
      .free_idx_o    (wr_free_idx)
  );

  assign idle_o = rd_idle && wr_idle;

  always_comb begin
    wr_req         = '0;
    wr_req.pc      = wr_line.pc;
    wr_req.port    = PORT_W'(PORT_ID);
    wr_req.write   = 1'b1;
    wr_req.full    = wr_line.full;
    wr_req.tag     = TAG_W'(wr_line.tag);
    wr_req.wdb_idx = wr_line.wdb_idx;
    wr_req.addr    = wr_line.addr;
  end

  // Share the request output between reads and writes, alternating when both wait
  assign out_space = (out_count_q < 2'(OutDepth));
  assign rd_wants  = rd_line_valid;
  assign rd_wins   = rd_wants && out_space && (!wr_line_valid || prefer_rd_q);
  assign wr_wins   = wr_line_valid && out_space && !rd_wins;
  assign rd_go     = rd_wins;
  assign wr_go     = wr_wins;

  // A DECERR line passes through the queue but never reaches the switch, which keeps the
  // capacity check off the handshake path
  assign out_pop   = (out_count_q != '0) && (req_ready_i || out_drop_q[0]);
  assign out_kept  = out_count_q - 2'(out_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      out_drop_q  <= '0;
      prefer_rd_q <= 1'b1;
    end else begin
      out_count_q <= out_kept + 2'(rd_wins || wr_wins);
      if (out_pop) out_drop_q[0] <= out_drop_q[1];
      if (rd_wins) out_drop_q[out_kept[0]] <= rd_line_decerr;
      if (wr_wins) out_drop_q[out_kept[0]] <= 1'b0;
      if (rd_wants && wr_line_valid && out_space) prefer_rd_q <= !rd_wins;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) out_q[0] <= out_q[1];
    if (rd_wins) out_q[out_kept[0]] <= rd_line;
    if (wr_wins) out_q[out_kept[0]] <= wr_req;
  end

  assign req_valid_o = (out_count_q != '0) && !out_drop_q[0];
  assign req_o       = out_q[0];

  `LK_ASSERT(ReadyLowInReset, !active_q |-> (!arready_o && !awready_o && !wready_o))
  `LK_ASSERT(RequestHeldUntilReady, (req_valid_o && !req_ready_i) |=> (req_valid_o && $stable
                                    (req_o)))
  `LK_ASSERT(OneLinePerCycle, !(rd_wins && wr_wins))
  `LK_ASSERT(OutCountInRange, out_count_q <= 2'(OutDepth))
  `LK_ASSERT(WriteReadMatchesAccept, wdb_rd_valid_i == wr_accept_valid_i)
  `LK_ASSERT_KNOWN(ReqValidKnown, req_valid_o)
  `LK_ASSERT_KNOWN(IdleKnown, idle_o)
endmodule
