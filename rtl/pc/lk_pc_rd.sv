// Read return and decode routing
module lk_pc_rd
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
#(
    parameter int unsigned RETURN_DEPTH = 128
) (
    input  logic                                             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [  NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the command code marks a read, and the poison flag has no use on the read side
    input  col_cmd_t                                         col_cmd_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  col_info_t                                        col_info_i,
    input  logic                                             phy_rvalid_i,
    input  logic                                             rd_valid_i,
    input  logic          [    AXI_DATA_W-1:0]               rd_data_i,
    input  logic          [    SIDEBAND_W-1:0]               rd_sb_i,
    output logic                                             dec_valid_o,
    output codec_mode_e                                      dec_mode_o,
    output profile_id_t                                      dec_profile_o,
    output logic          [    AXI_DATA_W-1:0]               dec_data_o,
    output logic          [    SIDEBAND_W-1:0]               dec_sideband_o,
    output cb_slot_data_t                                    dec_slot_o,
    output col_info_t                                        dec_user_o,
    input  logic                                             slot_held_i,
    input  cb_slot_data_t                                    slot_rdata_i,
    input  logic                                             slot_poison_i,
    input  logic                                             dec_valid_i,
    input  logic          [    AXI_DATA_W-1:0]               dec_data_i,
    input  logic          [    SIDEBAND_W-1:0]               dec_sideband_i,
    input  dec_status_t   [WORDS_PER_LINE-1:0]               dec_status_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  col_info_t                                        dec_user_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                             rd_done_valid_o,
    output rd_done_t                                         rd_done_o,
    output logic                                             pool_wr_valid_o,
    output logic          [        PORT_W-1:0]               pool_wr_port_o,
    output logic          [         TAG_W-1:0]               pool_wr_tag_o,
    output axi_resp_e                                        pool_wr_resp_o,
    output logic          [    AXI_DATA_W-1:0]               pool_wr_data_o,
    output logic                                             pool_busy_next_o,
    output logic                                             merge_wr_valid_o,
    output req_kind_e                                        merge_wr_kind_o,
    output logic          [       MERGE_W-1:0]               merge_wr_idx_o,
    output logic          [    AXI_DATA_W-1:0]               merge_wr_data_o,
    output logic                                             merge_wr_ue_o,
    output logic                                             merge_wr_ce_o,
    output logic                                             merge_wr_final_o,
    output logic                                             fill_valid_o,
    output cb_line_t                                         fill_line_o,
    output logic                                             fill_retry_o,
    output logic                                             fill_ue_o,
    output logic          [CCOL_PAYLOAD_W-1:0]               fill_data_o,
    output logic                                             maint_rsp_valid_o,
    output maint_rsp_t                                       maint_rsp_o,
    output logic                                             ecc_event_valid_o,
    output ecc_event_t                                       ecc_event_o,
    output logic                                             empty_o
);
  `include "lk_assert.svh"

  localparam int unsigned PTR_W = $clog2(RETURN_DEPTH);
  localparam int unsigned INFO_W = $bits(col_info_t);

  logic          [         PTR_W-1:0] wptr_q;
  logic          [         PTR_W-1:0] rptr_q;
  logic          [           PTR_W:0] count_q;
  logic                               push;
  col_info_t                          head;

  logic                               pool_stage_q;
  logic          [               1:0] dec_stage_q;
  logic          [               1:0] held_stage_q;
  logic          [               1:0] poison_stage_q;

  logic                               pinned;
  logic                               replay;
  logic                               slot_bad;
  logic                               line_bad;
  logic                               line_ue;
  logic                               line_ce;
  dec_status_t   [WORDS_PER_LINE-1:0] rsp_status;

  logic                               host_read;
  logic                               scrub_final;
  logic                               word_sel;
  logic                               word_err;
  logic                               poison_sig;
  profile_mask_t                      event_mask;
  logic                               ecc_event_valid_q;
  ecc_event_t                         ecc_event_q;

  // Queue the owner of each read at issue, since the PHY returns in command order
  assign push = col_cmd_i.cmd inside {COL_RD, COL_RDA};

  lk_ram_1r1w #(
      .DEPTH(RETURN_DEPTH),
      .WIDTH(INFO_W)
  ) u_owner (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(wptr_q),
      .wdata_i(col_info_i),
      .re_i   (phy_rvalid_i),
      .raddr_i(rptr_q),
      .rdata_o(head)
  );

  // Decode the captured column with its owner's profile
  assign dec_valid_o    = rd_valid_i;
  assign dec_profile_o  = head.profile;
  assign dec_data_o     = rd_data_i;
  assign dec_sideband_o = rd_sb_i;
  assign dec_user_o     = head;

  // The slot read of a pinned column returns in the cycle its data enters the decoder
  assign dec_slot_o     = head.ccol.pinned ? slot_rdata_i : '0;

  always_comb begin
    unique case (head.kind)
      REQ_RAW_RD:  dec_mode_o = CODEC_RAW;
      REQ_CB_FILL: dec_mode_o = CODEC_CCOL;
      default:     dec_mode_o = CODEC_DATA;
    endcase
  end

  // Tell the forward path which cycles the decoder will write the pool in
  assign pool_busy_next_o = pool_stage_q;

  // A pinned read whose check column was not yet held decoded against no slot, so it goes nowhere and
  // the scheduler replays it. A poisoned slot makes the line uncorrectable.
  assign pinned = dec_user_i.ccol.pinned;
  assign replay = pinned && !held_stage_q[1];
  assign slot_bad = pinned && poison_stage_q[1];

  // Route the decoded column
  assign line_ue = dec_status_i[0].ue || dec_status_i[1].ue;
  assign line_ce = dec_status_i[0].ce || dec_status_i[1].ce;
  assign line_bad = line_ue || slot_bad;
  assign host_read = (dec_user_i.kind == REQ_HOST_RD);

  assign rd_done_valid_o = dec_valid_i;
  assign rd_done_o = '{
          entry: dec_user_i.entry,
          ue: line_bad && !replay,
          ce: line_ce && !replay,
          held: replay
      };

  assign pool_wr_valid_o = dec_valid_i && !replay && host_read && (!line_bad || dec_user_i.retry);
  assign pool_wr_port_o = dec_user_i.port;
  assign pool_wr_tag_o = dec_user_i.tag;
  assign pool_wr_resp_o = line_bad ? RESP_SLVERR : RESP_OKAY;
  assign pool_wr_data_o = dec_data_i;

  assign merge_wr_valid_o = dec_valid_i && !replay &&
      (dec_user_i.kind inside {REQ_HOST_RMW, REQ_SCRUB, REQ_MIGRATE});
  assign merge_wr_kind_o = dec_user_i.kind;
  assign merge_wr_idx_o = dec_user_i.buf_idx;
  assign merge_wr_data_o = dec_data_i;
  assign merge_wr_ue_o = line_bad;
  assign merge_wr_ce_o = line_ce;
  assign merge_wr_final_o = !line_bad || dec_user_i.retry;

  // Give a fill's payload to the check-column cache with its outcome
  assign fill_valid_o = dec_valid_i && (dec_user_i.kind == REQ_CB_FILL);
  assign fill_line_o = cb_line_t'(dec_user_i.tag);
  assign fill_retry_o = dec_user_i.retry;
  assign fill_ue_o = dec_status_i[0].ue;
  assign fill_data_o = dec_data_i[CCOL_PAYLOAD_W-1:0];

  // Answer a scrub once it will not read again, so that lk_ras can count it and send the next
  always_comb begin
    rsp_status = dec_status_i;
    for (int w = 0; w < WORDS_PER_LINE; w++) rsp_status[w].ue = dec_status_i[w].ue || slot_bad;
  end

  assign scrub_final = (dec_user_i.kind == REQ_SCRUB) && merge_wr_final_o;
  assign maint_rsp_valid_o = dec_valid_i && !replay &&
      (dec_user_i.kind inside {REQ_MAINT_RD, REQ_RAW_RD} || scrub_final);
  assign maint_rsp_o = '{
          kind: dec_user_i.kind,
          tag: dec_user_i.tag,
          addr: dec_user_i.addr,
          data: dec_data_i,
          sideband: dec_sideband_i,
          status: rsp_status
      };

  // Report the worse word of the column, word 0 on a tie
  assign word_sel = dec_status_i[0].ue ? 1'b0 : dec_status_i[1].ue ? 1'b1 : !dec_status_i[0].ce;
  assign word_err = dec_status_i[word_sel].ue || dec_status_i[word_sel].ce || slot_bad;
  assign event_mask = (dec_user_i.kind == REQ_CB_FILL) ? PROFILE7_MASK :
      profile_mask_i[dec_user_i.profile];

  // A poisoned word has its syndrome set on exactly the enabled rows
  assign poison_sig = (dec_status_i[word_sel].syndrome == event_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q            <= '0;
      rptr_q            <= '0;
      count_q           <= '0;
      pool_stage_q      <= 1'b0;
      dec_stage_q       <= '0;
      held_stage_q      <= '0;
      poison_stage_q    <= '0;
      ecc_event_valid_q <= 1'b0;
    end else begin
      wptr_q            <= wptr_q + PTR_W'(push);
      rptr_q            <= rptr_q + PTR_W'(phy_rvalid_i);
      count_q           <= count_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(phy_rvalid_i);
      pool_stage_q      <= rd_valid_i && head.kind == REQ_HOST_RD;
      dec_stage_q       <= {dec_stage_q[0], rd_valid_i};
      held_stage_q      <= {held_stage_q[0], slot_held_i};
      poison_stage_q    <= {poison_stage_q[0], slot_poison_i};
      ecc_event_valid_q <= dec_valid_i && !replay && word_err;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_valid_i && word_err) begin
      ecc_event_q.kind <= (slot_bad || (dec_status_i[word_sel].ue && poison_sig)) ? EVT_POISON :
          dec_status_i[word_sel].ue ? EVT_UE : EVT_CE;
      ecc_event_q.req <= dec_user_i.kind;
      ecc_event_q.addr <= dec_user_i.addr;
      ecc_event_q.word <= word_sel;
      ecc_event_q.profile <= dec_user_i.profile;
      ecc_event_q.syndrome <= dec_status_i[word_sel].syndrome;
    end
  end

  assign ecc_event_valid_o = ecc_event_valid_q;
  assign ecc_event_o       = ecc_event_q;
  assign empty_o           = (count_q == '0) && !rd_valid_i && !(|dec_stage_q);

  `LK_ASSERT_KNOWN(ReturnValidKnown, phy_rvalid_i)
  `LK_ASSERT(OwnerQueueNotFull, push |-> count_q < (PTR_W + 1)'(RETURN_DEPTH))
  `LK_ASSERT(ReturnHasOwner, phy_rvalid_i |-> count_q != '0)
  `LK_ASSERT(DecodeLatency, dec_valid_i == dec_stage_q[1])
  `LK_ASSERT(FillNotPinned, rd_valid_i && head.kind == REQ_CB_FILL |-> !head.ccol.pinned)
endmodule
