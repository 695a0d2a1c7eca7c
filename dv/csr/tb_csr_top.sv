// Register port, RAS and defect units for the register testbench
module tb_csr_top
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned NUM_PCS   = 2
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           psel_i,
    input  logic                                           penable_i,
    input  logic                                           pwrite_i,
    input  logic         [  APB_ADDR_W-1:0]                paddr_i,
    input  logic         [  APB_DATA_W-1:0]                pwdata_i,
    input  logic         [APB_DATA_W/8-1:0]                pstrb_i,
    output logic                                           pready_o,
    output logic         [  APB_DATA_W-1:0]                prdata_o,
    output logic                                           pslverr_o,
    output logic                                           irq_o,
    output map_cfg_t                                       map_cfg_o,
    output logic                                           map_hold_o,
    input  logic         [   NUM_PORTS-1:0]                port_idle_i,
    input  logic         [     NUM_PCS-1:0]                pc_idle_i,
    output timing_t                                        timing_shadow_o,
    output logic         [     NUM_PCS-1:0]                timing_apply_req_o,
    input  logic         [     NUM_PCS-1:0]                timing_apply_ack_i,
    output sched_cfg_t                                     sched_cfg_o,
    output refresh_cfg_t                                   refresh_cfg_o,
    output power_cfg_t                                     power_cfg_o,
    output logic         [             2:0]                ecc_e_o,
    output logic                                           init_start_o,
    input  logic         [     NUM_PCS-1:0]                init_done_i,
    input  logic         [     NUM_PCS-1:0][          1:0] power_state_i,
    input  logic         [             1:0]                temp_i,
    output logic         [NUM_PROFILES-1:0][ NUM_ROWS-1:0] profile_mask_o,
    output logic         [NUM_PROFILES-1:0]                profile_busy_o,
    input  logic         [     NUM_PCS-1:0]                ev_valid_i,
    input  logic         [     NUM_PCS-1:0][          1:0] ev_kind_i,
    input  logic         [     NUM_PCS-1:0][          3:0] ev_req_i,
    input  logic         [     NUM_PCS-1:0][PC_LINE_W-1:0] ev_addr_i,
    input  logic         [     NUM_PCS-1:0]                ev_word_i,
    input  logic         [     NUM_PCS-1:0][          2:0] ev_profile_i,
    input  logic         [     NUM_PCS-1:0][ NUM_ROWS-1:0] ev_syndrome_i,
    output logic         [     NUM_PCS-1:0]                maint_valid_o,
    output logic         [     NUM_PCS-1:0][          3:0] maint_kind_o,
    output logic         [     NUM_PCS-1:0][PC_LINE_W-1:0] maint_addr_o,
    output logic         [     NUM_PCS-1:0][    TAG_W-1:0] maint_tag_o,
    output logic         [     NUM_PCS-1:0][  MERGE_W-1:0] maint_buf_o,
    output logic         [     NUM_PCS-1:0][         63:0] maint_wdata_low_o,
    input  logic         [     NUM_PCS-1:0]                maint_ready_i,
    input  logic         [     NUM_PCS-1:0]                maint_rsp_valid_i,
    input  logic         [     NUM_PCS-1:0][          3:0] maint_rsp_kind_i,
    input  logic         [     NUM_PCS-1:0][    TAG_W-1:0] maint_rsp_tag_i,
    input  logic                                           tb_defect_valid_i,
    input  logic         [        PC_W-1:0]                tb_defect_pc_i,
    input  logic         [   PC_LINE_W-1:0]                tb_defect_addr_i,
    input  logic         [       TAG_W-1:0]                tb_defect_tag_i,
    input  logic         [            63:0]                tb_defect_wdata_i,
    output logic                                           tb_defect_ready_o,
    input  logic                                           slot_exhausted_i,
    output logic                                           region_wr_valid_o,
    output logic         [        PC_W-1:0]                region_wr_pc_o,
    output logic         [    REGION_W-1:0]                region_wr_idx_o,
    output logic         [             2:0]                region_wr_profile_o,
    output logic         [            15:0]                region_wr_slot_o,
    output logic                                           idle_outputs_o
);
  `include "lk_assert.svh"

  logic          [        2:0] ecc_e;
  power_state_e  [NUM_PCS-1:0] power_state;
  reg_req_t                    ras_reg_req;
  reg_rsp_t                    ras_reg_rsp;
  reg_req_t                    defect_reg_req;
  reg_rsp_t                    defect_reg_rsp;
  logic                        ras_irq;

  logic          [NUM_PCS-1:0] ecc_event_valid;
  ecc_event_t    [NUM_PCS-1:0] ecc_event;
  logic          [NUM_PCS-1:0] maint_req_valid;
  sched_req_t    [NUM_PCS-1:0] maint_req;
  maint_wdata_t  [NUM_PCS-1:0] maint_wdata;
  maint_rsp_t    [NUM_PCS-1:0] maint_rsp;
  migr_state_t   [NUM_PCS-1:0] migr;
  region_entry_t               region_wr;
  logic                        defect_req_valid;
  logic          [   PC_W-1:0] defect_req_pc;
  sched_req_t                  defect_req;
  maint_wdata_t                defect_wdata;
  logic                        defect_req_ready;
  logic                        unit_req_valid;
  logic          [   PC_W-1:0] unit_req_pc;
  sched_req_t                  unit_req;
  maint_wdata_t                unit_wdata;
  logic                        slot_exhausted;

  // Defect unit and RAS unit
  logic                        persist_valid;
  logic                        persist_ready;
  logic          [   PC_W-1:0] persist_pc;
  region_t                     persist_region;
  lk_defect_pkg::erasure_rec_t persist_record;
  logic                        migrate_valid;
  logic                        migrate_ready;
  logic          [   PC_W-1:0] migrate_pc;
  region_t                     migrate_region;
  region_entry_t               migrate_old;
  region_entry_t               migrate_new;
  logic                        migrate_switch_valid;
  logic          [   PC_W-1:0] migrate_switch_pc;
  region_t                     migrate_switch_region;
  logic                        migrate_release_valid;
  logic          [   PC_W-1:0] migrate_release_pc;
  region_t                     migrate_release_region;

  // Pack the stimulus into the unit structs
  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      power_state[c] = power_state_e'(power_state_i[c]);
      ecc_event_valid[c] = ev_valid_i[c];
      ecc_event[c] = '{
          kind: ecc_event_e'(ev_kind_i[c]),
          req: req_kind_e'(ev_req_i[c]),
          addr: pc_addr_t'(ev_addr_i[c]),
          word: ev_word_i[c],
          profile: ev_profile_i[c],
          syndrome: ev_syndrome_i[c]
      };
      maint_rsp[c] = '0;
      maint_rsp[c].kind = req_kind_e'(maint_rsp_kind_i[c]);
      maint_rsp[c].tag = maint_rsp_tag_i[c];
      maint_valid_o[c] = maint_req_valid[c];
      maint_kind_o[c] = maint_req[c].kind;
      maint_addr_o[c] = maint_req[c].addr;
      maint_tag_o[c] = maint_req[c].tag;
      maint_buf_o[c] = maint_req[c].buf_idx;
      maint_wdata_low_o[c] = maint_wdata[c].data[63:0];
    end
  end

  // Let the testbench stand in for the defect unit's maintenance requests
  always_comb begin
    defect_req_valid = unit_req_valid;
    defect_req_pc = unit_req_pc;
    defect_req = unit_req;
    defect_wdata = unit_wdata;
    if (tb_defect_valid_i) begin
      defect_req_valid = 1'b1;
      defect_req_pc = tb_defect_pc_i;
      defect_req = '{
          kind: REQ_MAINT_RD,
          addr: pc_addr_t'(tb_defect_addr_i),
          port: '0,
          tag: tb_defect_tag_i,
          buf_idx: MERGE_W'(WDS_DEPTH + 6),
          profile: '0,
          new_profile: '0,
          ccol: '0
      };
      defect_wdata = '0;
      defect_wdata.data[63:0] = tb_defect_wdata_i;
    end
  end

  assign tb_defect_ready_o = defect_req_ready;

  lk_csr #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_PCS  (NUM_PCS)
  ) u_csr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pready_o          (pready_o),
      .prdata_o          (prdata_o),
      .pslverr_o         (pslverr_o),
      .map_cfg_o         (map_cfg_o),
      .map_hold_o        (map_hold_o),
      .port_idle_i       (port_idle_i),
      .pc_idle_i         (pc_idle_i),
      .timing_shadow_o   (timing_shadow_o),
      .timing_apply_req_o(timing_apply_req_o),
      .timing_apply_ack_i(timing_apply_ack_i),
      .sched_cfg_o       (sched_cfg_o),
      .refresh_cfg_o     (refresh_cfg_o),
      .power_cfg_o       (power_cfg_o),
      .ecc_e_o           (ecc_e),
      .profile_mask_i    (profile_mask_o),
      .init_start_o      (init_start_o),
      .init_done_i       (init_done_i),
      .power_state_i     (power_state),
      .temp_i            (temp_i),
      .ras_reg_req_o     (ras_reg_req),
      .ras_reg_rsp_i     (ras_reg_rsp),
      .defect_reg_req_o  (defect_reg_req),
      .defect_reg_rsp_i  (defect_reg_rsp),
      .ras_irq_i         (ras_irq),
      .irq_o             (irq_o)
  );

  lk_ras #(
      .NUM_PCS(NUM_PCS)
  ) u_ras (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .reg_req_i         (ras_reg_req),
      .reg_rsp_o         (ras_reg_rsp),
      .irq_o             (ras_irq),
      .ecc_event_valid_i (ecc_event_valid),
      .ecc_event_i       (ecc_event),
      .maint_req_valid_o (maint_req_valid),
      .maint_req_o       (maint_req),
      .maint_wdata_o     (maint_wdata),
      .maint_req_ready_i (maint_ready_i),
      .maint_rsp_valid_i (maint_rsp_valid_i),
      .maint_rsp_i       (maint_rsp),
      .defect_req_valid_i(defect_req_valid),
      .defect_req_pc_i   (defect_req_pc),
      .defect_req_i      (defect_req),
      .defect_wdata_i    (defect_wdata),
      .defect_req_ready_o(defect_req_ready),
      .migr_o            (migr),
      .migr_done_i       ('0),
      .migr_done_tag_i   ('0),
      .migr_done_poison_i('0),
      .migr_settled_i    ('0),
      .migr_host_empty_i ('0),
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
      .slot_exhausted_i  (slot_exhausted || slot_exhausted_i),
      .profile_mask_i    (profile_mask_o)
  );

  lk_defect #(
      .NUM_PCS(NUM_PCS)
  ) u_defect (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_req_i        (defect_reg_req),
      .reg_rsp_o        (defect_reg_rsp),
      .e_i              (ecc_e),
      .carve_k_i        (map_cfg_o.carve_k),
      .profile_mask_o   (profile_mask_o),
      .profile_busy_o   (profile_busy_o),
      .maint_req_valid_o(unit_req_valid),
      .maint_req_pc_o   (unit_req_pc),
      .maint_req_o      (unit_req),
      .maint_wdata_o    (unit_wdata),
      .maint_req_ready_i(defect_req_ready),
      .maint_rsp_valid_i(maint_rsp_valid_i),
      .maint_rsp_i      (maint_rsp),
      .ccol_inval_valid_o(),
      .ccol_inval_slot_o(),
      .ccol_inval_class_o(),
      .ccol_inval_ready_i('1),
      .region_wr_valid_o(region_wr_valid_o),
      .region_wr_pc_o   (region_wr_pc_o),
      .region_wr_idx_o  (region_wr_idx_o),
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
      .select_event_o   (),
      .map_closed_o     ()
  );

  assign region_wr_profile_o = region_wr.profile;
  assign region_wr_slot_o = region_wr.slot;
  assign ecc_e_o = ecc_e;

  // Flag migration, persistent-error and maintenance traffic, which this bench never starts
  logic migrating;
  always_comb begin
    migrating = 1'b0;
    for (int unsigned c = 0; c < NUM_PCS; c++) migrating = migrating || migr[c].active;
  end

  assign idle_outputs_o = !migrating && !migrate_valid && !migrate_switch_valid &&
      !migrate_release_valid && !persist_valid && !unit_req_valid && (unit_req_pc == '0) &&
      (unit_req == '0) && !slot_exhausted;
endmodule
