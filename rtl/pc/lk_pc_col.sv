// Write column merge
module lk_pc_col
  import lk_pkg::*;
(
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the command code marks a write
    input  col_cmd_t                         col_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  col_info_t                        col_info_i,
    input  wdata_t                           wds_rdata_i,
    input  logic        [    AXI_DATA_W-1:0] merge_rdata_i,
    input  logic                             merge_poison_i,
    input  logic        [    SIDEBAND_W-1:0] raw_sb_i,
    input  logic        [CCOL_PAYLOAD_W-1:0] wb_data_i,
    output logic                             enc_valid_o,
    output codec_mode_e                      enc_mode_o,
    output profile_id_t                      enc_profile_o,
    output logic        [WORDS_PER_LINE-1:0] enc_poison_o,
    output logic        [    AXI_DATA_W-1:0] enc_data_o,
    output logic        [    SIDEBAND_W-1:0] enc_sideband_o,
    output col_info_t                        enc_user_o
);
  `include "lk_assert.svh"

  logic      write_q;
  col_info_t info_q;
  logic      from_store;
  logic      writeback;
  logic      merged_poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_q <= 1'b0;
    else write_q <= col_cmd_i.cmd inside {COL_WR, COL_WRA};
  end

  always_ff @(posedge clk_i) begin
    info_q <= col_info_i;
  end

  // Lay the stored host bytes over the merge-buffer line by their strobes
  assign from_store = info_q.kind inside {REQ_HOST_WR, REQ_HOST_RMW};
  assign writeback  = (info_q.kind == REQ_CB_WB);

  always_comb begin
    for (int k = 0; k < AXI_STRB_W; k++) begin
      enc_data_o[8*k+:8] = (from_store && wds_rdata_i.strb[k]) ? wds_rdata_i.data[8*k+:8] :
          merge_rdata_i[8*k+:8];
    end
    if (writeback) enc_data_o = AXI_DATA_W'(wb_data_i);
  end

  // Poison the line when its old data was uncorrectable. A writeback always stores good check bits.
  assign merged_poison = !writeback && (info_q.poison ||
      ((info_q.kind inside {REQ_HOST_RMW, REQ_SCRUB, REQ_MIGRATE}) && merge_poison_i));

  assign enc_valid_o = write_q;
  assign enc_profile_o = info_q.profile;
  assign enc_poison_o = {WORDS_PER_LINE{merged_poison}};
  assign enc_sideband_o = raw_sb_i;
  always_comb begin
    enc_user_o = info_q;
    enc_user_o.poison = merged_poison;
  end

  always_comb begin
    unique case (info_q.kind)
      REQ_RAW_WR: enc_mode_o = CODEC_RAW;
      REQ_CB_WB:  enc_mode_o = CODEC_CCOL;
      default:    enc_mode_o = CODEC_DATA;
    endcase
  end

  `LK_ASSERT_KNOWN(WriteKnown, write_q)
  `LK_ASSERT(FullWriteStrobes, write_q && info_q.kind == REQ_HOST_WR |-> &wds_rdata_i.strb)
endmodule
