// Lockhart-HBMC top level
module lk_hbmc
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_PCS   = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic [   NUM_PORTS-1:0]                 s_awvalid_i,
    output logic [   NUM_PORTS-1:0]                 s_awready_o,
    input  logic [   NUM_PORTS-1:0][  AXI_ID_W-1:0] s_awid_i,
    input  logic [   NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_awaddr_i,
    input  logic [   NUM_PORTS-1:0][ AXI_LEN_W-1:0] s_awlen_i,
    input  logic [   NUM_PORTS-1:0][AXI_SIZE_W-1:0] s_awsize_i,
    input  logic [   NUM_PORTS-1:0][           1:0] s_awburst_i,
    input  logic [   NUM_PORTS-1:0]                 s_awlock_i,
    input  logic [   NUM_PORTS-1:0]                 s_wvalid_i,
    output logic [   NUM_PORTS-1:0]                 s_wready_o,
    input  logic [   NUM_PORTS-1:0][AXI_DATA_W-1:0] s_wdata_i,
    input  logic [   NUM_PORTS-1:0][AXI_STRB_W-1:0] s_wstrb_i,
    input  logic [   NUM_PORTS-1:0]                 s_wlast_i,
    output logic [   NUM_PORTS-1:0]                 s_bvalid_o,
    input  logic [   NUM_PORTS-1:0]                 s_bready_i,
    output logic [   NUM_PORTS-1:0][  AXI_ID_W-1:0] s_bid_o,
    output logic [   NUM_PORTS-1:0][           1:0] s_bresp_o,
    input  logic [   NUM_PORTS-1:0]                 s_arvalid_i,
    output logic [   NUM_PORTS-1:0]                 s_arready_o,
    input  logic [   NUM_PORTS-1:0][  AXI_ID_W-1:0] s_arid_i,
    input  logic [   NUM_PORTS-1:0][AXI_ADDR_W-1:0] s_araddr_i,
    input  logic [   NUM_PORTS-1:0][ AXI_LEN_W-1:0] s_arlen_i,
    input  logic [   NUM_PORTS-1:0][AXI_SIZE_W-1:0] s_arsize_i,
    input  logic [   NUM_PORTS-1:0][           1:0] s_arburst_i,
    input  logic [   NUM_PORTS-1:0]                 s_arlock_i,
    output logic [   NUM_PORTS-1:0]                 s_rvalid_o,
    input  logic [   NUM_PORTS-1:0]                 s_rready_i,
    output logic [   NUM_PORTS-1:0][  AXI_ID_W-1:0] s_rid_o,
    output logic [   NUM_PORTS-1:0][AXI_DATA_W-1:0] s_rdata_o,
    output logic [   NUM_PORTS-1:0][           1:0] s_rresp_o,
    output logic [   NUM_PORTS-1:0]                 s_rlast_o,
    input  logic                                    apb_psel_i,
    input  logic                                    apb_penable_i,
    input  logic                                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0]                 apb_paddr_i,
    input  logic [  APB_DATA_W-1:0]                 apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0]                 apb_pstrb_i,
    output logic                                    apb_pready_o,
    output logic [  APB_DATA_W-1:0]                 apb_prdata_o,
    output logic                                    apb_pslverr_o,
    output logic [     NUM_PCS-1:0][           3:0] phy_row_cmd_o,
    output logic [     NUM_PCS-1:0][    BANK_W-1:0] phy_row_bank_o,
    output logic [     NUM_PCS-1:0][     ROW_W-1:0] phy_row_addr_o,
    output logic [     NUM_PCS-1:0][           2:0] phy_col_cmd_o,
    output logic [     NUM_PCS-1:0][    BANK_W-1:0] phy_col_bank_o,
    output logic [     NUM_PCS-1:0][     COL_W-1:0] phy_col_addr_o,
    output logic [     NUM_PCS-1:0][AXI_DATA_W-1:0] phy_wdata_o,
    output logic [     NUM_PCS-1:0][SIDEBAND_W-1:0] phy_wsb_o,
    input  logic [     NUM_PCS-1:0]                 phy_rvalid_i,
    input  logic [     NUM_PCS-1:0][AXI_DATA_W-1:0] phy_rdata_i,
    input  logic [     NUM_PCS-1:0][SIDEBAND_W-1:0] phy_rsb_i,
    output logic [     NUM_PCS-1:0]                 phy_init_req_o,
    input  logic [     NUM_PCS-1:0]                 phy_init_done_i,
    input  logic [     NUM_PCS-1:0]                 phy_upd_req_i,
    output logic [     NUM_PCS-1:0]                 phy_upd_ack_o,
    input  logic [             1:0]                 temp_i,
    output logic                                    irq_o
);
  `include "lk_assert.svh"

  logic rst_n;

  // Reset synchronizer
  lk_sync_reset u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Configuration from the register port
  map_cfg_t                                      map_cfg;
  logic                                          map_hold;
  timing_t                                       timing_shadow;
  logic         [     NUM_PCS-1:0]               timing_apply_req;
  logic         [     NUM_PCS-1:0]               timing_apply_ack;
  sched_cfg_t                                    sched_cfg;
  refresh_cfg_t                                  refresh_cfg;
  power_cfg_t                                    power_cfg;
  logic         [             2:0]               ecc_e;
  logic         [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  // lk_defect refuses writes to busy profiles itself, so the top only carries the flags
  logic         [NUM_PROFILES-1:0]               profile_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  ecc_cfg_t                                      ecc_cfg;
  logic                                          init_start;
  logic         [     NUM_PCS-1:0]               init_done;
  logic         [     NUM_PCS-1:0]               pc_idle;
  logic         [   NUM_PORTS-1:0]               port_idle;
  power_state_e [     NUM_PCS-1:0]               power_state;
  reg_req_t                                      ras_reg_req;
  reg_rsp_t                                      ras_reg_rsp;
  reg_req_t                                      defect_reg_req;
  reg_rsp_t                                      defect_reg_rsp;
  logic                                          ras_irq;

  assign ecc_cfg.e     = ecc_e;
  assign ecc_cfg.masks = profile_mask;

  // Port to switch
  logic          [NUM_PORTS-1:0]                req_valid;
  host_req_t     [NUM_PORTS-1:0]                req;
  logic          [NUM_PORTS-1:0]                req_ready;
  logic          [NUM_PORTS-1:0]                wdb_rd_valid;
  logic          [NUM_PORTS-1:0][    WDB_W-1:0] wdb_rd_idx;
  wdata_t        [NUM_PORTS-1:0]                wdb_rd_data;
  logic          [NUM_PORTS-1:0]                wr_accept_valid;
  logic          [NUM_PORTS-1:0][    TAG_W-1:0] wr_accept_tag;
  logic          [NUM_PORTS-1:0]                rsp_valid;
  rd_rsp_t       [NUM_PORTS-1:0]                rsp;

  // Switch to pseudo-channels
  logic          [  NUM_PCS-1:0]                pc_req_valid;
  host_req_t     [  NUM_PCS-1:0]                pc_req;
  logic          [  NUM_PCS-1:0]                pc_wdata_valid;
  wdata_t        [  NUM_PCS-1:0]                pc_wdata;
  logic          [  NUM_PCS-1:0]                pc_host_credit;
  logic          [  NUM_PCS-1:0]                pc_wr_credit;
  logic          [  NUM_PCS-1:0][MAX_PORTS-1:0] pc_rsp_avail;
  logic          [  NUM_PCS-1:0]                pc_rsp_pop;
  logic          [  NUM_PCS-1:0][   PORT_W-1:0] pc_rsp_pop_port;
  logic          [  NUM_PCS-1:0]                pc_rsp_valid;
  rd_rsp_t       [  NUM_PCS-1:0]                pc_rsp;

  // Maintenance, events and region tables
  logic          [  NUM_PCS-1:0]                maint_req_valid;
  sched_req_t    [  NUM_PCS-1:0]                maint_req;
  maint_wdata_t  [  NUM_PCS-1:0]                maint_wdata;
  logic          [  NUM_PCS-1:0]                maint_req_ready;
  logic          [  NUM_PCS-1:0]                maint_rsp_valid;
  maint_rsp_t    [  NUM_PCS-1:0]                maint_rsp;
  logic          [  NUM_PCS-1:0]                ecc_event_valid;
  ecc_event_t    [  NUM_PCS-1:0]                ecc_event;
  migr_state_t   [  NUM_PCS-1:0]                migr;
  logic          [  NUM_PCS-1:0]                migr_done;
  logic          [  NUM_PCS-1:0][    TAG_W-1:0] migr_done_tag;
  logic          [  NUM_PCS-1:0]                migr_done_poison;
  logic          [  NUM_PCS-1:0]                migr_settled;
  logic          [  NUM_PCS-1:0]                sched_host_empty;

  // Defect unit and RAS unit: persistent records, migration orders, switch and release
  logic                                         persist_valid;
  logic          [     PC_W-1:0]                persist_pc;
  region_t                                      persist_region;
  lk_defect_pkg::erasure_rec_t                  persist_record;
  logic                                         persist_ready;
  logic                                         migrate_valid;
  logic                                         migrate_ready;
  logic          [     PC_W-1:0]                migrate_pc;
  region_t                                      migrate_region;
  region_entry_t                                migrate_old;
  region_entry_t                                migrate_new;
  logic                                         migrate_switch_valid;
  logic          [     PC_W-1:0]                migrate_switch_pc;
  region_t                                      migrate_switch_region;
  logic                                         migrate_release_valid;
  logic          [     PC_W-1:0]                migrate_release_pc;
  region_t                                      migrate_release_region;
  logic                                         region_wr_valid;
  logic          [     PC_W-1:0]                region_wr_pc;
  region_t                                      region_wr_idx;
  region_entry_t                                region_wr;
  logic          [  NUM_PCS-1:0]                ccol_inval_valid;
  logic          [         15:0]                ccol_inval_slot;
  slot_class_t                                  ccol_inval_class;
  logic          [  NUM_PCS-1:0]                ccol_inval_ready;
  logic                                         defect_req_valid;
  logic          [     PC_W-1:0]                defect_req_pc;
  sched_req_t                                   defect_req;
  maint_wdata_t                                 defect_wdata;
  logic                                         defect_req_ready;
  logic                                         slot_exhausted;
  // Selection events reach software through the defect window only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                         select_event;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         map_closed;

  // Register port
  lk_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PCS  (NUM_PCS)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .psel_i            (apb_psel_i),
      .penable_i         (apb_penable_i),
      .pwrite_i          (apb_pwrite_i),
      .paddr_i           (apb_paddr_i),
      .pwdata_i          (apb_pwdata_i),
      .pstrb_i           (apb_pstrb_i),
      .pready_o          (apb_pready_o),
      .prdata_o          (apb_prdata_o),
      .pslverr_o         (apb_pslverr_o),
      .map_cfg_o         (map_cfg),
      .map_hold_o        (map_hold),
      .port_idle_i       (port_idle),
      .pc_idle_i         (pc_idle),
      .timing_shadow_o   (timing_shadow),
      .timing_apply_req_o(timing_apply_req),
      .timing_apply_ack_i(timing_apply_ack),
      .sched_cfg_o       (sched_cfg),
      .refresh_cfg_o     (refresh_cfg),
      .power_cfg_o       (power_cfg),
      .ecc_e_o           (ecc_e),
      .profile_mask_i    (profile_mask),
      .init_start_o      (init_start),
      .init_done_i       (init_done),
      .power_state_i     (power_state),
      .temp_i            (temp_i),
      .ras_reg_req_o     (ras_reg_req),
      .ras_reg_rsp_i     (ras_reg_rsp),
      .defect_reg_req_o  (defect_reg_req),
      .defect_reg_rsp_i  (defect_reg_rsp),
      .ras_irq_i         (ras_irq),
      .irq_o             (irq_o)
  );

  // Host ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    lk_axi_port #(
        .PORT_ID(p),
        .NUM_PCS(NUM_PCS)
    ) u_port (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .map_cfg_i        (map_cfg),
        .map_closed_i     (map_closed),
        .hold_i           (map_hold),
        .idle_o           (port_idle[p]),
        .awvalid_i        (s_awvalid_i[p]),
        .awready_o        (s_awready_o[p]),
        .awid_i           (s_awid_i[p]),
        .awaddr_i         (s_awaddr_i[p]),
        .awlen_i          (s_awlen_i[p]),
        .awsize_i         (s_awsize_i[p]),
        .awburst_i        (axi_burst_e'(s_awburst_i[p])),
        .awlock_i         (s_awlock_i[p]),
        .wvalid_i         (s_wvalid_i[p]),
        .wready_o         (s_wready_o[p]),
        .wdata_i          (s_wdata_i[p]),
        .wstrb_i          (s_wstrb_i[p]),
        .wlast_i          (s_wlast_i[p]),
        .bvalid_o         (s_bvalid_o[p]),
        .bready_i         (s_bready_i[p]),
        .bid_o            (s_bid_o[p]),
        .bresp_o          (s_bresp_o[p]),
        .arvalid_i        (s_arvalid_i[p]),
        .arready_o        (s_arready_o[p]),
        .arid_i           (s_arid_i[p]),
        .araddr_i         (s_araddr_i[p]),
        .arlen_i          (s_arlen_i[p]),
        .arsize_i         (s_arsize_i[p]),
        .arburst_i        (axi_burst_e'(s_arburst_i[p])),
        .arlock_i         (s_arlock_i[p]),
        .rvalid_o         (s_rvalid_o[p]),
        .rready_i         (s_rready_i[p]),
        .rid_o            (s_rid_o[p]),
        .rdata_o          (s_rdata_o[p]),
        .rresp_o          (s_rresp_o[p]),
        .rlast_o          (s_rlast_o[p]),
        .req_valid_o      (req_valid[p]),
        .req_o            (req[p]),
        .req_ready_i      (req_ready[p]),
        .wdb_rd_valid_i   (wdb_rd_valid[p]),
        .wdb_rd_idx_i     (wdb_rd_idx[p]),
        .wdb_rd_data_o    (wdb_rd_data[p]),
        .wr_accept_valid_i(wr_accept_valid[p]),
        .wr_accept_tag_i  (wr_accept_tag[p]),
        .rsp_valid_i      (rsp_valid[p]),
        .rsp_i            (rsp[p])
    );
  end

  // Switch
  lk_xbar #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PCS  (NUM_PCS)
  ) u_xbar (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_ready_o      (req_ready),
      .wdb_rd_valid_o   (wdb_rd_valid),
      .wdb_rd_idx_o     (wdb_rd_idx),
      .wdb_rd_data_i    (wdb_rd_data),
      .wr_accept_valid_o(wr_accept_valid),
      .wr_accept_tag_o  (wr_accept_tag),
      .rsp_valid_o      (rsp_valid),
      .rsp_o            (rsp),
      .pc_req_valid_o   (pc_req_valid),
      .pc_req_o         (pc_req),
      .pc_wdata_valid_o (pc_wdata_valid),
      .pc_wdata_o       (pc_wdata),
      .pc_host_credit_i (pc_host_credit),
      .pc_wr_credit_i   (pc_wr_credit),
      .pc_rsp_avail_i   (pc_rsp_avail),
      .pc_rsp_pop_o     (pc_rsp_pop),
      .pc_rsp_pop_port_o(pc_rsp_pop_port),
      .pc_rsp_valid_i   (pc_rsp_valid),
      .pc_rsp_i         (pc_rsp)
  );

  // Pseudo-channels
  for (genvar c = 0; c < NUM_PCS; c++) begin : g_pc
    row_cmd_t phy_row;
    col_cmd_t phy_col;

    // Every PC is the same module, so simulators and synthesis build it once
    lk_pc u_pc (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .timing_shadow_i   (timing_shadow),
        .timing_apply_req_i(timing_apply_req[c]),
        .timing_apply_ack_o(timing_apply_ack[c]),
        .sched_cfg_i       (sched_cfg),
        .refresh_cfg_i     (refresh_cfg),
        .power_cfg_i       (power_cfg),
        .map_cfg_i         (map_cfg),
        .ecc_cfg_i         (ecc_cfg),
        .temp_i            (temp_i),
        .init_start_i      (init_start),
        .init_done_o       (init_done[c]),
        .idle_o            (pc_idle[c]),
        .power_state_o     (power_state[c]),
        .host_req_valid_i  (pc_req_valid[c]),
        .host_req_i        (pc_req[c]),
        .host_wdata_valid_i(pc_wdata_valid[c]),
        .host_wdata_i      (pc_wdata[c]),
        .host_credit_o     (pc_host_credit[c]),
        .wr_credit_o       (pc_wr_credit[c]),
        .rsp_avail_o       (pc_rsp_avail[c]),
        .rsp_pop_i         (pc_rsp_pop[c]),
        .rsp_pop_port_i    (pc_rsp_pop_port[c]),
        .rsp_valid_o       (pc_rsp_valid[c]),
        .rsp_o             (pc_rsp[c]),
        .maint_req_valid_i (maint_req_valid[c]),
        .maint_req_i       (maint_req[c]),
        .maint_wdata_i     (maint_wdata[c]),
        .maint_req_ready_o (maint_req_ready[c]),
        .maint_rsp_valid_o (maint_rsp_valid[c]),
        .maint_rsp_o       (maint_rsp[c]),
        .region_wr_valid_i (region_wr_valid && (region_wr_pc == PC_W'(c))),
        .region_wr_idx_i   (region_wr_idx),
        .region_wr_i       (region_wr),
        .migr_i            (migr[c]),
        .migr_done_o       (migr_done[c]),
        .migr_done_tag_o   (migr_done_tag[c]),
        .migr_done_poison_o(migr_done_poison[c]),
        .migr_settled_o    (migr_settled[c]),
        .sched_host_empty_o(sched_host_empty[c]),
        .ccol_inval_valid_i(ccol_inval_valid[c]),
        .ccol_inval_slot_i (ccol_inval_slot),
        .ccol_inval_class_i(ccol_inval_class),
        .ccol_inval_ready_o(ccol_inval_ready[c]),
        .ecc_event_valid_o (ecc_event_valid[c]),
        .ecc_event_o       (ecc_event[c]),
        .phy_row_o         (phy_row),
        .phy_col_o         (phy_col),
        .phy_wdata_o       (phy_wdata_o[c]),
        .phy_wsb_o         (phy_wsb_o[c]),
        .phy_rvalid_i      (phy_rvalid_i[c]),
        .phy_rdata_i       (phy_rdata_i[c]),
        .phy_rsb_i         (phy_rsb_i[c]),
        .phy_init_req_o    (phy_init_req_o[c]),
        .phy_init_done_i   (phy_init_done_i[c]),
        .phy_upd_req_i     (phy_upd_req_i[c]),
        .phy_upd_ack_o     (phy_upd_ack_o[c])
    );

    assign phy_row_cmd_o[c]  = phy_row.cmd;
    assign phy_row_bank_o[c] = phy_row.bank;
    assign phy_row_addr_o[c] = phy_row.row;
    assign phy_col_cmd_o[c]  = phy_col.cmd;
    assign phy_col_bank_o[c] = phy_col.bank;
    assign phy_col_addr_o[c] = phy_col.col;
  end

  // Reliability units
  lk_ras #(
      .NUM_PCS(NUM_PCS)
  ) u_ras (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .reg_req_i         (ras_reg_req),
      .reg_rsp_o         (ras_reg_rsp),
      .irq_o             (ras_irq),
      .ecc_event_valid_i (ecc_event_valid),
      .ecc_event_i       (ecc_event),
      .maint_req_valid_o (maint_req_valid),
      .maint_req_o       (maint_req),
      .maint_wdata_o     (maint_wdata),
      .maint_req_ready_i (maint_req_ready),
      .maint_rsp_valid_i (maint_rsp_valid),
      .maint_rsp_i       (maint_rsp),
      .defect_req_valid_i(defect_req_valid),
      .defect_req_pc_i   (defect_req_pc),
      .defect_req_i      (defect_req),
      .defect_wdata_i    (defect_wdata),
      .defect_req_ready_o(defect_req_ready),
      .migr_o            (migr),
      .migr_done_i       (migr_done),
      .migr_done_tag_i   (migr_done_tag),
      .migr_done_poison_i(migr_done_poison),
      .migr_settled_i    (migr_settled),
      .migr_host_empty_i (sched_host_empty),
      .migrate_valid_i   (migrate_valid),
      .migrate_ready_o   (migrate_ready),
      .migrate_pc_i      (migrate_pc),
      .migrate_region_i  (migrate_region),
      .migrate_old_i     (migrate_old),
      .migrate_new_i     (migrate_new),
      .migrate_switch_valid_o(migrate_switch_valid),
      .migrate_switch_pc_o(migrate_switch_pc),
      .migrate_switch_region_o(migrate_switch_region),
      .migrate_release_valid_o(migrate_release_valid),
      .migrate_release_pc_o(migrate_release_pc),
      .migrate_release_region_o(migrate_release_region),
      .persist_valid_o   (persist_valid),
      .persist_pc_o      (persist_pc),
      .persist_region_o  (persist_region),
      .persist_record_o  (persist_record),
      .persist_ready_i   (persist_ready),
      .slot_exhausted_i  (slot_exhausted),
      .profile_mask_i    (profile_mask)
  );

  lk_defect #(
      .NUM_PCS(NUM_PCS)
  ) u_defect (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .reg_req_i        (defect_reg_req),
      .reg_rsp_o        (defect_reg_rsp),
      .e_i              (ecc_e),
      .carve_k_i        (map_cfg.carve_k),
      .profile_mask_o   (profile_mask),
      .profile_busy_o   (profile_busy),
      .maint_req_valid_o(defect_req_valid),
      .maint_req_pc_o   (defect_req_pc),
      .maint_req_o      (defect_req),
      .maint_wdata_o    (defect_wdata),
      .maint_req_ready_i(defect_req_ready),
      .maint_rsp_valid_i(maint_rsp_valid),
      .maint_rsp_i      (maint_rsp),
      .ccol_inval_valid_o(ccol_inval_valid),
      .ccol_inval_slot_o(ccol_inval_slot),
      .ccol_inval_class_o(ccol_inval_class),
      .ccol_inval_ready_i(ccol_inval_ready),
      .region_wr_valid_o(region_wr_valid),
      .region_wr_pc_o   (region_wr_pc),
      .region_wr_idx_o  (region_wr_idx),
      .region_wr_o      (region_wr),
      .persist_valid_i  (persist_valid),
      .persist_ready_o  (persist_ready),
      .persist_pc_i     (persist_pc),
      .persist_region_i (persist_region),
      .persist_record_i (persist_record),
      .migrate_valid_o  (migrate_valid),
      .migrate_ready_i  (migrate_ready),
      .migrate_pc_o     (migrate_pc),
      .migrate_region_o (migrate_region),
      .migrate_old_o    (migrate_old),
      .migrate_new_o    (migrate_new),
      .migrate_switch_valid_i(migrate_switch_valid),
      .migrate_switch_pc_i(migrate_switch_pc),
      .migrate_switch_region_i(migrate_switch_region),
      .migrate_release_valid_i(migrate_release_valid),
      .migrate_release_pc_i(migrate_release_pc),
      .migrate_release_region_i(migrate_release_region),
      .slot_exhausted_o (slot_exhausted),
      .select_event_o   (select_event),
      .map_closed_o     (map_closed)
  );

  `LK_ASSERT_KNOWN(IrqKnown, irq_o)
endmodule
