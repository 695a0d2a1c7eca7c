// Check-column cache
module lk_cbcache
  import lk_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     lookup_valid_i,
    input  pc_addr_t                                 lookup_addr_i,
    input  logic                                     lookup_write_i,
    output logic                                     lookup_ready_o,
    output logic [5:0]                               lookup_line_o,
    output logic                                     lookup_fill_pending_o,
    output logic                                     cb_req_valid_o,
    output sched_req_t                               cb_req_o,
    input  logic                                     cb_req_ready_i,
    input  logic                                     access_valid_i,
    input  logic                                     access_write_i,
    input  logic [5:0]                               access_line_i,
    input  logic [1:0]                               access_slot_i,
    input  slot_class_t                              access_class_i,
    input  logic [WORDS_PER_LINE-1:0][INLINE_W-1:0]  access_wdata_i,
    input  logic                                     access_poison_i,
    output logic [WORDS_PER_LINE-1:0][INLINE_W-1:0]  access_rdata_o,
    output logic                                     access_poison_o,
    input  logic                                     fill_valid_i,
    input  logic [5:0]                               fill_line_i,
    input  logic [CCOL_PAYLOAD_W-1:0]                fill_data_i,
    input  logic                                     fill_ue_i,
    input  logic                                     wb_read_valid_i,
    input  logic [5:0]                               wb_read_line_i,
    output logic [CCOL_PAYLOAD_W-1:0]                wb_read_data_o,
    input  logic                                     unpin_valid_i,
    input  logic [5:0]                               unpin_line_i,
    output logic                                     idle_o
);
endmodule
