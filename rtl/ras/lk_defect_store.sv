// List store, list transfers, march engine and zero fill
module lk_defect_store
  import lk_pkg::*;
  import lk_ras_pkg::*;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic          [   REGION_W:0] carve_k_i,
    input  list_count_t                   list_limit_i,
    input  logic                          list_clear_i,
    input  logic                          list_push_i,
    input  erasure_rec_t                  push_rec_i,
    input  logic                          list_re_i,
    input  list_idx_t                     list_raddr_i,
    output erasure_rec_t                  list_rdata_o,
    output list_count_t                   list_count_o,
    output logic                          list_overflow_o,
    input  logic                          march_start_i,
    input  march_cfg_t                    march_cfg_i,
    input  logic          [     PC_W-1:0] march_pc_i,
    input  region_t                       march_region_i,
    output logic                          march_busy_o,
    output logic                          march_done_o,
    output logic                          march_overflow_o,
    output fail_count_t                   march_fail_words_o,
    output march_cycles_t                 march_cycles_o,
    input  logic                          boot_busy_i,
    input  logic          [     PC_W-1:0] boot_pc_i,
    input  region_t                       boot_region_i,
    input  logic                          boot_march_start_i,
    input  logic                          boot_store_i,
    input  logic                          boot_load_i,
    input  logic                          xfer_i,
    input  logic                          xfer_load_i,
    input  logic          [     PC_W-1:0] xfer_pc_i,
    input  region_t                       xfer_region_i,
    input  logic                          online_store_i,
    input  logic                          online_load_i,
    input  logic          [     PC_W-1:0] online_pc_i,
    input  region_t                       online_region_i,
    input  logic                          online_push_i,
    input  erasure_rec_t                  online_push_rec_i,
    input  logic                          online_rec_we_i,
    input  list_idx_t                     online_rec_waddr_i,
    input  erasure_rec_t                  online_rec_wdata_i,
    output logic                          xfer_busy_o,
    output logic                          xfer_done_o,
    output logic                          load_error_o,
    output logic                          holder_valid_o,
    output logic          [     PC_W-1:0] holder_pc_o,
    output region_t                       holder_region_o,
    input  logic                          fill_start_i,
    input  slot_class_t                   fill_class_i,
    input  logic          [SLOT_ID_W-1:0] fill_slot_i,
    output logic                          fill_busy_o,
    output logic                          inval_valid_o,
    input  logic                          inval_ready_i,
    output logic          [     PC_W-1:0] inval_pc_o,
    output logic          [SLOT_ID_W-1:0] inval_slot_o,
    output slot_class_t                   inval_class_o,
    input  logic                          inval_busy_i,
    output logic                          maint_req_valid_o,
    output logic          [     PC_W-1:0] maint_req_pc_o,
    output sched_req_t                    maint_req_o,
    output maint_wdata_t                  maint_wdata_o,
    input  logic                          maint_req_ready_i,
    input  logic          [  NUM_PCS-1:0] maint_rsp_valid_i,
    input  maint_rsp_t    [  NUM_PCS-1:0] maint_rsp_i
);
  `include "lk_assert.svh"

  // List store
  erasure_rec_t            list_rec;
  logic                    list_push;
  logic                    list_clear;
  logic                    list_overflow;

  // March engine
  logic                    march_start_q;
  logic                    march_done_q;
  logic                    march_overflow_q;
  logic         [PC_W-1:0] march_pc;
  region_t                 march_region;
  logic                    march_engine_busy;
  logic                    march_engine_done;
  logic                    march_engine_overflow;
  logic                    march_rec_valid;
  erasure_rec_t            march_rec;
  logic                    march_req_valid;
  logic         [PC_W-1:0] march_req_pc;
  sched_req_t              march_req;
  maint_wdata_t            march_wdata;

  // Zero fill
  logic                    fill_req_valid;
  logic         [PC_W-1:0] fill_req_pc;
  sched_req_t              fill_req;
  maint_wdata_t            fill_wdata;

  // List transfers and the list holder
  logic                    xfer_store;
  logic                    xfer_load;
  logic         [PC_W-1:0] xfer_pc;
  region_t                 xfer_region;
  logic         [PC_W-1:0] xfer_pc_q;
  region_t                 xfer_region_q;
  logic                    xfer_col_re;
  list_col_t               xfer_col_raddr;
  list_column_t            list_col_rdata;
  logic                    xfer_col_we;
  list_col_t               xfer_col_waddr;
  list_column_t            xfer_col_wdata;
  logic                    xfer_set;
  list_count_t             xfer_set_count;
  logic                    xfer_set_overflow;
  logic                    xfer_req_valid;
  logic         [PC_W-1:0] xfer_req_pc;
  sched_req_t              xfer_req;
  maint_wdata_t            xfer_wdata;
  logic                    holder_valid_q;
  logic         [PC_W-1:0] holder_pc_q;
  region_t                 holder_region_q;

  assign march_busy_o = march_start_q || march_engine_busy;

  // Feed the list from the march while it runs, from a record, and from LIST_PUSH otherwise
  assign list_clear = list_clear_i || march_start_q;
  assign list_push = list_push_i || march_rec_valid || online_push_i;
  always_comb begin
    list_rec = push_rec_i;
    if (march_busy_o) list_rec = march_rec;
    else if (online_push_i) list_rec = online_push_rec_i;
  end
  assign list_overflow_o = list_overflow || march_overflow_q;

  lk_defect_list u_list (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (list_clear),
      .limit_i       (list_limit_i),
      .push_i        (list_push),
      .push_rec_i    (list_rec),
      .rec_we_i      (online_rec_we_i),
      .rec_waddr_i   (online_rec_waddr_i),
      .rec_wdata_i   (online_rec_wdata_i),
      .col_we_i      (xfer_col_we),
      .col_waddr_i   (xfer_col_waddr),
      .col_wdata_i   (xfer_col_wdata),
      .set_i         (xfer_set),
      .set_count_i   (xfer_set_count),
      .set_overflow_i(xfer_set_overflow),
      .re_i          (list_re_i),
      .raddr_i       (list_raddr_i),
      .rdata_o       (list_rdata_o),
      .col_re_i      (xfer_col_re),
      .col_raddr_i   (xfer_col_raddr),
      .col_rdata_o   (list_col_rdata),
      .count_o       (list_count_o),
      .overflow_o    (list_overflow)
  );

  // Store and load lists for the registers, the boot flow and the record intake, one at a time
  assign xfer_store = (xfer_i && !xfer_load_i) || boot_store_i || online_store_i;
  assign xfer_load  = (xfer_i && xfer_load_i) || boot_load_i || online_load_i;
  always_comb begin
    xfer_pc = xfer_pc_i;
    xfer_region = xfer_region_i;
    if (boot_store_i || boot_load_i) begin
      xfer_pc = boot_pc_i;
      xfer_region = boot_region_i;
    end else if (online_store_i || online_load_i) begin
      xfer_pc = online_pc_i;
      xfer_region = online_region_i;
    end
  end

  lk_defect_xfer #(
      .NUM_PCS(NUM_PCS)
  ) u_xfer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .store_i          (xfer_store),
      .load_i           (xfer_load),
      .pc_i             (xfer_pc),
      .region_i         (xfer_region),
      .limit_i          (list_limit_i),
      .carve_k_i        (carve_k_i),
      .list_count_i     (list_count_o),
      .list_overflow_i  (list_overflow_o),
      .col_re_o         (xfer_col_re),
      .col_raddr_o      (xfer_col_raddr),
      .col_rdata_i      (list_col_rdata),
      .col_we_o         (xfer_col_we),
      .col_waddr_o      (xfer_col_waddr),
      .col_wdata_o      (xfer_col_wdata),
      .set_o            (xfer_set),
      .set_count_o      (xfer_set_count),
      .set_overflow_o   (xfer_set_overflow),
      .busy_o           (xfer_busy_o),
      .done_o           (xfer_done_o),
      .load_error_o     (load_error_o),
      .maint_req_valid_o(xfer_req_valid),
      .maint_req_pc_o   (xfer_req_pc),
      .maint_req_o      (xfer_req),
      .maint_wdata_o    (xfer_wdata),
      .maint_req_ready_i(maint_req_ready_i),
      .maint_rsp_valid_i(maint_rsp_valid_i),
      .maint_rsp_i      (maint_rsp_i)
  );

  assign holder_valid_o = holder_valid_q;
  assign holder_pc_o = holder_pc_q;
  assign holder_region_o = holder_region_q;

  // The boot flow names the region under test while it runs
  assign march_pc = boot_busy_i ? boot_pc_i : march_pc_i;
  assign march_region = boot_busy_i ? boot_region_i : march_region_i;

  lk_defect_march #(
      .NUM_PCS(NUM_PCS)
  ) u_march (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (march_cfg_i),
      .pc_i             (march_pc),
      .region_i         (march_region),
      .start_i          (march_start_q),
      .busy_o           (march_engine_busy),
      .done_o           (march_engine_done),
      .overflow_o       (march_engine_overflow),
      .fail_words_o     (march_fail_words_o),
      .cycles_o         (march_cycles_o),
      .maint_req_valid_o(march_req_valid),
      .maint_req_pc_o   (march_req_pc),
      .maint_req_o      (march_req),
      .maint_wdata_o    (march_wdata),
      .maint_req_ready_i(maint_req_ready_i),
      .maint_rsp_valid_i(maint_rsp_valid_i),
      .maint_rsp_i      (maint_rsp_i),
      .rec_valid_o      (march_rec_valid),
      .rec_o            (march_rec)
  );

  assign march_done_o = march_done_q;
  assign march_overflow_o = march_engine_overflow;

  lk_defect_fill u_fill (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (fill_start_i),
      .pc_i             (boot_pc_i),
      .region_i         (boot_region_i),
      .slot_class_i     (fill_class_i),
      .slot_i           (fill_slot_i),
      .carve_k_i        (carve_k_i),
      .busy_o           (fill_busy_o),
      .inval_valid_o    (inval_valid_o),
      .inval_ready_i    (inval_ready_i),
      .inval_pc_o       (inval_pc_o),
      .inval_slot_o     (inval_slot_o),
      .inval_class_o    (inval_class_o),
      .inval_busy_i     (inval_busy_i),
      .maint_req_valid_o(fill_req_valid),
      .maint_req_pc_o   (fill_req_pc),
      .maint_req_o      (fill_req),
      .maint_wdata_o    (fill_wdata),
      .maint_req_ready_i(maint_req_ready_i)
  );


  // Share the maintenance port, which the march, the fill and the list transfers never use at once
  assign maint_req_valid_o = march_req_valid || fill_req_valid || xfer_req_valid;
  always_comb begin
    maint_req_pc_o = march_req_pc;
    maint_req_o = march_req;
    maint_wdata_o = march_wdata;
    if (fill_req_valid) begin
      maint_req_pc_o = fill_req_pc;
      maint_req_o = fill_req;
      maint_wdata_o = fill_wdata;
    end else if (xfer_req_valid) begin
      maint_req_pc_o = xfer_req_pc;
      maint_req_o = xfer_req;
      maint_wdata_o = xfer_wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      march_start_q <= 1'b0;
      march_done_q <= 1'b0;
      march_overflow_q <= 1'b0;
      xfer_pc_q <= '0;
      xfer_region_q <= '0;
      holder_valid_q <= 1'b0;
      holder_pc_q <= '0;
      holder_region_q <= '0;
    end else begin
      // Start the march, and keep its result until the next start
      march_start_q <= march_start_i || boot_march_start_i;
      if (march_start_q) march_done_q <= 1'b0;
      else if (march_engine_done) march_done_q <= 1'b1;

      // Count a store overflow of the march as a list overflow until the list is cleared or loaded
      if (list_clear || xfer_set) march_overflow_q <= 1'b0;
      else if (march_engine_overflow) march_overflow_q <= 1'b1;

      // Track the region whose list the unit holds
      if (xfer_store || xfer_load) begin
        xfer_pc_q <= xfer_pc;
        xfer_region_q <= xfer_region;
      end
      if (march_start_q) begin
        holder_valid_q <= 1'b1;
        holder_pc_q <= march_pc;
        holder_region_q <= march_region;
      end else if (xfer_done_o) begin
        holder_valid_q <= 1'b1;
        holder_pc_q <= xfer_pc_q;
        holder_region_q <= xfer_region_q;
      end else if (list_clear_i || list_push_i) begin
        holder_valid_q <= 1'b0;
      end
    end
  end

  `LK_ASSERT(OnePushSource, !(list_push_i && march_rec_valid))
  `LK_ASSERT(MarchRecordsWhileBusy, march_rec_valid |-> march_busy_o)
  `LK_ASSERT(OneMaintenanceSource, $onehot0({march_req_valid, fill_req_valid, xfer_req_valid}))
  `LK_ASSERT(OneTransferSource, $onehot0({xfer_i, boot_store_i || boot_load_i,
                                          online_store_i || online_load_i}))
  `LK_ASSERT(TransferAlone, xfer_busy_o |-> !march_busy_o && !fill_busy_o)
endmodule
