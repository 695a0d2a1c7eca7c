// Defect unit testbench top
module tb_defect_top
  import lk_pkg::*;
  import lk_defect_pkg::*;
#(
    parameter int unsigned NUM_PCS = 2,
    parameter int unsigned FOLD_LIMIT = FOLD_DEPTH
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  reg_req_t                    reg_req_i,
    output reg_rsp_t                    reg_rsp_o,
    input  logic     [             2:0] e_i,
    input  logic     [      REGION_W:0] carve_k_i,
    output logic                        select_event_o,
    output logic                        slot_exhausted_o,
    output logic                        map_closed_o,
    output logic                        region_wr_valid_o,
    output logic     [        PC_W-1:0] region_wr_pc_o,
    output logic     [    REGION_W-1:0] region_wr_idx_o,
    output logic     [             2:0] region_wr_profile_o,
    output logic     [            15:0] region_wr_slot_o,
    output logic                        req_valid_o,
    output logic     [        PC_W-1:0] req_pc_o,
    output logic     [             3:0] req_kind_o,
    output logic     [   PC_LINE_W-1:0] req_addr_o,
    output logic     [       TAG_W-1:0] req_tag_o,
    output logic     [  AXI_DATA_W-1:0] req_data_o,
    output logic     [  SIDEBAND_W-1:0] req_sideband_o,
    input  logic                        req_ready_i,
    input  logic                        rsp_valid_i,
    input  logic     [        PC_W-1:0] rsp_pc_i,
    input  logic     [             3:0] rsp_kind_i,
    input  logic     [       TAG_W-1:0] rsp_tag_i,
    input  logic     [   PC_LINE_W-1:0] rsp_addr_i,
    input  logic     [  AXI_DATA_W-1:0] rsp_data_i,
    input  logic     [  SIDEBAND_W-1:0] rsp_sideband_i,
    input  logic                        persist_valid_i,
    output logic                        persist_ready_o,
    input  logic     [        PC_W-1:0] persist_pc_i,
    input  logic     [    REGION_W-1:0] persist_region_i,
    input  logic     [            53:0] persist_record_i,
    output logic                        migrate_valid_o,
    input  logic                        migrate_ready_i,
    output logic     [        PC_W-1:0] migrate_pc_o,
    output logic     [    REGION_W-1:0] migrate_region_o,
    output logic     [             2:0] migrate_old_profile_o,
    output logic     [            15:0] migrate_old_slot_o,
    output logic     [             2:0] migrate_new_profile_o,
    output logic     [            15:0] migrate_new_slot_o,
    input  logic                        switch_valid_i,
    input  logic     [        PC_W-1:0] switch_pc_i,
    input  logic     [    REGION_W-1:0] switch_region_i,
    input  logic                        release_valid_i,
    input  logic     [        PC_W-1:0] release_pc_i,
    input  logic     [    REGION_W-1:0] release_region_i,
    output logic     [NUM_PROFILES-1:0] profile_busy_o,
    output logic     [     NUM_PCS-1:0] inval_valid_o,
    output logic     [            15:0] inval_slot_o,
    output logic     [             1:0] inval_class_o,
    input  logic     [     NUM_PCS-1:0] inval_ready_i
);
  sched_req_t                                     req;
  maint_wdata_t                                   wdata;
  logic          [     NUM_PCS-1:0]               rsp_valid;
  maint_rsp_t    [     NUM_PCS-1:0]               rsp;

  /* verilator lint_off UNUSEDSIGNAL */
  // The masks are read back through the window
  logic          [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  region_entry_t                                  region_wr;
  region_entry_t                                  migrate_old;
  region_entry_t                                  migrate_new;

  // Present one response on the named PC
  always_comb begin
    rsp_valid = '0;
    rsp = '0;
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      rsp_valid[c] = rsp_valid_i && (rsp_pc_i == PC_W'(c));
      rsp[c].kind = req_kind_e'(rsp_kind_i);
      rsp[c].tag = rsp_tag_i;
      rsp[c].addr = pc_addr_t'(rsp_addr_i);
      rsp[c].data = rsp_data_i;
      rsp[c].sideband = rsp_sideband_i;
    end
  end

  lk_defect #(
      .NUM_PCS   (NUM_PCS),
      .FOLD_LIMIT(FOLD_LIMIT)
  ) u_defect (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .reg_req_i               (reg_req_i),
      .reg_rsp_o               (reg_rsp_o),
      .e_i                     (e_i),
      .carve_k_i               (carve_k_i),
      .profile_mask_o          (profile_mask),
      .profile_busy_o          (profile_busy_o),
      .maint_req_valid_o       (req_valid_o),
      .maint_req_pc_o          (req_pc_o),
      .maint_req_o             (req),
      .maint_wdata_o           (wdata),
      .maint_req_ready_i       (req_ready_i),
      .maint_rsp_valid_i       (rsp_valid),
      .maint_rsp_i             (rsp),
      .ccol_inval_valid_o      (inval_valid_o),
      .ccol_inval_slot_o       (inval_slot_o),
      .ccol_inval_class_o      (inval_class_o),
      .ccol_inval_ready_i      (inval_ready_i),
      .region_wr_valid_o       (region_wr_valid_o),
      .region_wr_pc_o          (region_wr_pc_o),
      .region_wr_idx_o         (region_wr_idx_o),
      .region_wr_o             (region_wr),
      .persist_valid_i         (persist_valid_i),
      .persist_ready_o         (persist_ready_o),
      .persist_pc_i            (persist_pc_i),
      .persist_region_i        (persist_region_i),
      .persist_record_i        (erasure_rec_t'(persist_record_i)),
      .migrate_valid_o         (migrate_valid_o),
      .migrate_ready_i         (migrate_ready_i),
      .migrate_pc_o            (migrate_pc_o),
      .migrate_region_o        (migrate_region_o),
      .migrate_old_o           (migrate_old),
      .migrate_new_o           (migrate_new),
      .migrate_switch_valid_i  (switch_valid_i),
      .migrate_switch_pc_i     (switch_pc_i),
      .migrate_switch_region_i (switch_region_i),
      .migrate_release_valid_i (release_valid_i),
      .migrate_release_pc_i    (release_pc_i),
      .migrate_release_region_i(release_region_i),
      .slot_exhausted_o        (slot_exhausted_o),
      .select_event_o          (select_event_o),
      .map_closed_o            (map_closed_o)
  );

  // Unpack the region write and the request
  assign migrate_old_profile_o = migrate_old.profile;
  assign migrate_old_slot_o = migrate_old.slot;
  assign migrate_new_profile_o = migrate_new.profile;
  assign migrate_new_slot_o = migrate_new.slot;
  assign region_wr_profile_o = region_wr.profile;
  assign region_wr_slot_o = region_wr.slot;
  assign req_kind_o = req.kind;
  assign req_addr_o = req.addr;
  assign req_tag_o = req.tag;
  assign req_data_o = wdata.data;
  assign req_sideband_o = wdata.sideband;
endmodule
