// March engine testbench top
module tb_march_top
  import lk_pkg::*;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
#(
    parameter int unsigned NUM_PCS = 2
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic [                  PC_W-1:0] pc_i,
    input  logic [              REGION_W-1:0] region_i,
    input  logic [           ELEMENT_IDX_W:0] num_elements_i,
    input  logic [          MAX_ELEMENTS-1:0] element_down_i,
    input  logic [ MAX_ELEMENTS*OP_IDX_W-1:0] element_num_ops_i,
    input  logic [MAX_ELEMENTS*MAX_OPS*2-1:0] element_ops_i,
    input  logic [          BACKGROUND_W-1:0] background_i,
    input  logic [               BLOCK_W-1:0] last_block_i,
    output logic                              busy_o,
    output logic                              done_o,
    output logic                              overflow_o,
    output logic [          FAIL_COUNT_W-1:0] fail_words_o,
    output logic [        MARCH_CYCLES_W-1:0] cycles_o,
    output logic                              req_valid_o,
    output logic [                  PC_W-1:0] req_pc_o,
    output logic [                       3:0] req_kind_o,
    output logic [             PC_LINE_W-1:0] req_addr_o,
    output logic [                 TAG_W-1:0] req_tag_o,
    output logic [               MERGE_W-1:0] req_buf_idx_o,
    output logic [            AXI_DATA_W-1:0] req_data_o,
    output logic [            SIDEBAND_W-1:0] req_sideband_o,
    input  logic                              req_ready_i,
    input  logic                              rsp_valid_i,
    input  logic [                  PC_W-1:0] rsp_pc_i,
    input  logic [                       3:0] rsp_kind_i,
    input  logic [                 TAG_W-1:0] rsp_tag_i,
    input  logic [             PC_LINE_W-1:0] rsp_addr_i,
    input  logic [            AXI_DATA_W-1:0] rsp_data_i,
    input  logic [            SIDEBAND_W-1:0] rsp_sideband_i,
    output logic                              rec_valid_o,
    output logic [            WORD_OFS_W-1:0] rec_word_o,
    output logic [       ERASURE_COUNT_W-1:0] rec_count_o,
    output logic [         REC_POS*POS_W-1:0] rec_pos_o,
    input  logic                              fill_start_i,
    input  logic [                       1:0] fill_class_i,
    input  logic [                      15:0] fill_slot_i,
    input  logic [                REGION_W:0] carve_k_i,
    output logic                              fill_busy_o,
    output logic                              fill_inval_valid_o,
    input  logic                              fill_inval_ready_i,
    output logic [                  PC_W-1:0] fill_inval_pc_o,
    output logic [                      15:0] fill_inval_slot_o,
    output logic [                       1:0] fill_inval_class_o,
    input  logic                              fill_inval_busy_i,
    output logic                              fill_req_valid_o,
    output logic [                  PC_W-1:0] fill_req_pc_o,
    output logic [                       3:0] fill_req_kind_o,
    output logic [             PC_LINE_W-1:0] fill_req_addr_o,
    output logic [                 TAG_W-1:0] fill_req_tag_o,
    output logic [               MERGE_W-1:0] fill_req_buf_idx_o,
    output logic                              fill_req_nonzero_o,
    input  logic                              fill_req_ready_i
);
  march_cfg_t                 cfg;
  sched_req_t                 req;
  maint_wdata_t               wdata;
  logic         [NUM_PCS-1:0] rsp_valid;
  maint_rsp_t   [NUM_PCS-1:0] rsp;
  erasure_rec_t               rec;

  // Pack the settings
  always_comb begin
    cfg = '0;
    cfg.num_elements = num_elements_i;
    cfg.background = background_i;
    cfg.last_block = last_block_i;
    for (int unsigned e = 0; e < MAX_ELEMENTS; e++) begin
      cfg.elements[e].dir = element_down_i[e] ? DIR_DOWN : DIR_UP;
      cfg.elements[e].num_ops = element_num_ops_i[e*OP_IDX_W+:OP_IDX_W];
      for (int unsigned k = 0; k < MAX_OPS; k++) begin
        cfg.elements[e].ops[k] = march_op_e'(element_ops_i[(e*MAX_OPS+k)*2+:2]);
      end
    end
  end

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

  lk_defect_march #(
      .NUM_PCS(NUM_PCS)
  ) u_march (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .pc_i             (pc_i),
      .region_i         (region_i),
      .start_i          (start_i),
      .busy_o           (busy_o),
      .done_o           (done_o),
      .overflow_o       (overflow_o),
      .fail_words_o     (fail_words_o),
      .cycles_o         (cycles_o),
      .maint_req_valid_o(req_valid_o),
      .maint_req_pc_o   (req_pc_o),
      .maint_req_o      (req),
      .maint_wdata_o    (wdata),
      .maint_req_ready_i(req_ready_i),
      .maint_rsp_valid_i(rsp_valid),
      .maint_rsp_i      (rsp),
      .rec_valid_o      (rec_valid_o),
      .rec_o            (rec)
  );

  // Zero fill beside the engine, on its own port
  sched_req_t   fill_req;
  maint_wdata_t fill_wdata;

  lk_defect_fill u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (fill_start_i),
      .pc_i             (pc_i),
      .region_i         (region_i),
      .slot_class_i     (fill_class_i),
      .slot_i           (fill_slot_i),
      .carve_k_i        (carve_k_i),
      .busy_o           (fill_busy_o),
      .inval_valid_o    (fill_inval_valid_o),
      .inval_ready_i    (fill_inval_ready_i),
      .inval_pc_o       (fill_inval_pc_o),
      .inval_slot_o     (fill_inval_slot_o),
      .inval_class_o    (fill_inval_class_o),
      .inval_busy_i     (fill_inval_busy_i),
      .maint_req_valid_o(fill_req_valid_o),
      .maint_req_pc_o   (fill_req_pc_o),
      .maint_req_o      (fill_req),
      .maint_wdata_o    (fill_wdata),
      .maint_req_ready_i(fill_req_ready_i)
  );

  assign fill_req_kind_o = fill_req.kind;
  assign fill_req_addr_o = fill_req.addr;
  assign fill_req_tag_o = fill_req.tag;
  assign fill_req_buf_idx_o = fill_req.buf_idx;
  assign fill_req_nonzero_o = |{fill_wdata.data, fill_wdata.sideband};

  // Unpack the request and the record
  assign req_kind_o = req.kind;
  assign req_addr_o = req.addr;
  assign req_tag_o = req.tag;
  assign req_buf_idx_o = req.buf_idx;
  assign req_data_o = wdata.data;
  assign req_sideband_o = wdata.sideband;
  assign rec_word_o = rec.word;
  assign rec_count_o = rec.count;
  assign rec_pos_o = rec.pos;
endmodule
