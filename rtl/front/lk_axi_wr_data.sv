// Write address and data channels, line merge and write-data buffer
module lk_axi_wr_data
  import lk_pkg::*;
  import lk_axi_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        active_i,
    input  logic                        hold_i,
    input  map_cfg_t                    map_cfg_i,
    input  logic                        map_closed_i,
    input  logic                        awvalid_i,
    output logic                        awready_o,
    input  logic       [  AXI_ID_W-1:0] awid_i,
    input  logic       [AXI_ADDR_W-1:0] awaddr_i,
    input  logic       [ AXI_LEN_W-1:0] awlen_i,
    input  logic       [AXI_SIZE_W-1:0] awsize_i,
    input  axi_burst_e                  awburst_i,
    input  logic                        wvalid_i,
    output logic                        wready_o,
    input  logic       [AXI_DATA_W-1:0] wdata_i,
    input  logic       [AXI_STRB_W-1:0] wstrb_i,
    input  logic                        wlast_i,
    output logic                        new_valid_o,
    output logic       [  AW_IDX_W-1:0] new_idx_o,
    output logic       [  AXI_ID_W-1:0] new_id_o,
    input  logic                        free_valid_i,
    input  logic       [  AW_IDX_W-1:0] free_idx_i,
    output logic                        line_pushed_o,
    output logic                        burst_done_o,
    output logic                        line_decerr_o,
    output logic       [  AW_IDX_W-1:0] burst_idx_o,
    output logic                        line_valid_o,
    output wr_line_t                    line_o,
    input  logic                        line_go_i,
    input  logic                        wdb_rd_valid_i,
    input  logic       [     WDB_W-1:0] wdb_rd_idx_i,
    output wdata_t                      wdb_rd_data_o,
    output logic                        idle_o
);
  `include "lk_assert.svh"

  typedef logic [WDB_DEPTH-1:0] wdb_vec_t;

  logic      [AW_TABLE_DEPTH-1:0] unused_table_used;
  logic      [     WDB_DEPTH-1:0] unused_wdb_used;
  logic                           unused_wdb_empty;
  logic                           unused_lines_full;
  logic                           unused_lines_empty;
  logic                           unused_region;

  // Address channel
  logic                           table_avail;
  logic      [      AW_IDX_W-1:0] table_idx;
  logic                           aw_handshake;
  logic                           aw_stage_valid_q;
  aw_entry_t                      aw_stage_q;
  logic                           queue_push;
  logic                           queue_pop;
  logic                           queue_valid;
  logic                           queue_full;
  logic                           queue_empty;
  aw_entry_t                      queue_head;

  // Data channel
  logic                           wdb_avail;
  logic      [         WDB_W-1:0] wdb_idx;
  logic                           w_handshake;
  logic                           w_stage_valid_q;
  w_beat_t                        w_stage_q;
  logic                           raw_push;
  logic                           raw_pop;
  logic                           raw_valid;
  logic                           raw_full;
  logic                           raw_empty;
  raw_beat_t                      raw_head;
  raw_beat_t                      raw_new;

  // Burst tracker
  logic                           track_active_q;
  aw_entry_t                      track_q;
  logic      [       BEATS_W-1:0] track_left_q;
  logic                           track_line_start_q;
  logic                           fresh_valid;
  logic                           take_stage;
  aw_entry_t                      fresh;
  aw_entry_t                      current;
  logic                           have_burst;
  logic                           line_start;
  logic      [       BEATS_W-1:0] line_beats;
  logic      [       BEATS_W-1:0] beats_left;
  logic                           line_end;
  logic                           burst_end;
  logic                           take_raw;
  logic                           take_live;
  logic                           beat_done;
  logic                           beat_last;

  // Line merge
  logic                           merge_valid_q;
  logic      [         WDB_W-1:0] merge_idx_q;
  logic      [    AXI_STRB_W-1:0] merge_strb_q;
  logic      [    AXI_DATA_W-1:0] merge_data_q;
  logic      [    AXI_STRB_W-1:0] merged_strb;
  logic      [    AXI_DATA_W-1:0] merged_data;
  logic      [         WDB_W-1:0] line_idx;

  logic      [          PC_W-1:0] map_pc;
  pc_addr_t                       map_addr;
  region_t                        map_region;
  logic                           map_decerr;

  logic                           wdb_write;
  logic      [         WDB_W-1:0] wdb_write_idx;
  wdata_t                         wdb_write_data;
  logic                           line_push;
  wr_line_t                       line_new;
  wdb_vec_t                       wdb_free;
  logic                           line_full;

  // Accept one AW per cycle while a table entry is free
  assign awready_o = active_i && !hold_i && table_avail;
  assign aw_handshake = awvalid_i && awready_o;

  lk_axi_alloc #(
      .DEPTH(AW_TABLE_DEPTH)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(aw_handshake),
      .free_i (free_valid_i ? (AW_TABLE_DEPTH'(1) << free_idx_i) : '0),
      .avail_o(table_avail),
      .idx_o  (table_idx),
      .used_o (unused_table_used),
      .empty_o(idle_o)
  );

  assign new_valid_o = aw_handshake;
  assign new_idx_o = table_idx;
  assign new_id_o = awid_i;

  // Register the AW, then queue it unless the tracker takes it at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stage_valid_q <= 1'b0;
    end else begin
      aw_stage_valid_q <= aw_handshake;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_handshake) begin
      aw_stage_q.burst <= burst_start(awaddr_i, awlen_i, awsize_i, awburst_i);
      aw_stage_q.idx   <= table_idx;
    end
  end

  assign take_stage = !track_active_q && !queue_valid && queue_empty && aw_stage_valid_q;
  assign queue_push = aw_stage_valid_q && !take_stage;
  assign queue_pop  = !track_active_q && queue_valid;

  lk_axi_fifo #(
      .DEPTH(AW_TABLE_DEPTH),
      .WIDTH($bits(aw_entry_t))
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (aw_stage_q),
      .pop_i  (queue_pop),
      .valid_o(queue_valid),
      .data_o (queue_head),
      .full_o (queue_full),
      .empty_o(queue_empty)
  );

  // Accept W while a buffer entry is free, and register the beat
  assign wready_o = active_i && wdb_avail;
  assign w_handshake = wvalid_i && wready_o;

  lk_axi_alloc #(
      .DEPTH(WDB_DEPTH)
  ) u_wdb_alloc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(w_handshake),
      .free_i (wdb_free),
      .avail_o(wdb_avail),
      .idx_o  (wdb_idx),
      .used_o (unused_wdb_used),
      .empty_o(unused_wdb_empty)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_stage_valid_q <= 1'b0;
    end else begin
      w_stage_valid_q <= w_handshake;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_handshake) begin
      w_stage_q.idx  <= wdb_idx;
      w_stage_q.last <= wlast_i;
      w_stage_q.strb <= wstrb_i;
      w_stage_q.data <= wdata_i;
    end
  end

  // Burst whose beats come next
  assign fresh_valid = queue_valid || (aw_stage_valid_q && queue_empty);
  assign fresh = queue_valid ? queue_head : aw_stage_q;
  assign have_burst = track_active_q || fresh_valid;
  assign current = track_active_q ? track_q : fresh;
  assign line_start = !track_active_q || track_line_start_q;
  assign line_beats = burst_line_beats(
      current.burst.offset,
      current.burst.first,
      current.burst.beats,
      current.burst.size,
      current.burst.single
  );
  assign beats_left = line_start ? line_beats : track_left_q;
  assign line_end = (beats_left == BEATS_W'(1));
  assign burst_end = line_end && (line_beats == current.burst.beats);

  // Beats that came before their AW are drained first, one line request each
  assign take_raw = have_burst && raw_valid;
  assign take_live = have_burst && raw_empty && w_stage_valid_q;
  assign beat_done = take_raw || take_live;
  assign beat_last = take_raw ? raw_head.last : w_stage_q.last;
  assign raw_pop = take_raw;
  assign raw_push = w_stage_valid_q && !take_live;

  assign raw_new.idx = w_stage_q.idx;
  assign raw_new.last = w_stage_q.last;
  assign raw_new.zero = (w_stage_q.strb == '0);
  assign raw_new.full = (&w_stage_q.strb);

  lk_axi_fifo #(
      .DEPTH(WDB_DEPTH),
      .WIDTH($bits(raw_beat_t))
  ) u_raw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (raw_push),
      .data_i (raw_new),
      .pop_i  (raw_pop),
      .valid_o(raw_valid),
      .data_o (raw_head),
      .full_o (raw_full),
      .empty_o(raw_empty)
  );

  lk_addr_map #(
      .NUM_PCS(NUM_PCS)
  ) u_map (
      .cfg_i    (map_cfg_i),
      .closed_i (map_closed_i),
      .addr_i   ({current.burst.line, LINE_OFFSET_W'(0)}),
      .pc_o     (map_pc),
      .pc_addr_o(map_addr),
      .region_o (map_region),
      .decerr_o (map_decerr)
  );

  // Merge the live beat over the bytes gathered so far for this line
  always_comb begin
    merged_strb = (merge_valid_q ? merge_strb_q : '0) | w_stage_q.strb;
    for (int unsigned lane = 0; lane < AXI_STRB_W; lane++) begin
      merged_data[8*lane+:8] = w_stage_q.strb[lane] ? w_stage_q.data[8*lane+:8] : merge_data_q[8*lane+:8];
    end
  end

  assign line_idx = merge_valid_q ? merge_idx_q : w_stage_q.idx;

  // Buffer writes, line requests and freed entries
  always_comb begin
    wdb_write      = 1'b0;
    wdb_write_idx  = w_stage_q.idx;
    wdb_write_data = '{strb: w_stage_q.strb, data: w_stage_q.data};
    line_push      = 1'b0;
    line_full      = 1'b0;
    wdb_free       = wdb_rd_valid_i ? (wdb_vec_t'(1) << wdb_rd_idx_i) : '0;

    if (raw_push) begin
      wdb_write = 1'b1;
    end

    if (take_raw) begin
      if (map_decerr || raw_head.zero) begin
        wdb_free = wdb_free | (wdb_vec_t'(1) << raw_head.idx);
      end else begin
        line_push = 1'b1;
        line_full = raw_head.full;
      end
    end

    if (take_live) begin
      if (map_decerr) begin
        wdb_free = wdb_free | (wdb_vec_t'(1) << w_stage_q.idx);
      end else begin
        if (merge_valid_q) wdb_free = wdb_free | (wdb_vec_t'(1) << w_stage_q.idx);
        if (line_end) begin
          if (merged_strb == '0) begin
            wdb_free = wdb_free | (wdb_vec_t'(1) << line_idx);
          end else begin
            wdb_write      = 1'b1;
            wdb_write_idx  = line_idx;
            wdb_write_data = '{strb: merged_strb, data: merged_data};
            line_push      = 1'b1;
            line_full      = &merged_strb;
          end
        end
      end
    end
  end

  always_comb begin
    line_new         = '0;
    line_new.pc      = map_pc;
    line_new.full    = line_full;
    line_new.tag     = current.idx;
    line_new.wdb_idx = take_raw ? raw_head.idx : line_idx;
    line_new.addr    = map_addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else if (take_live && !map_decerr) begin
      merge_valid_q <= !line_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_live && !map_decerr && !line_end) begin
      merge_idx_q  <= line_idx;
      merge_strb_q <= merged_strb;
      merge_data_q <= merged_data;
    end
  end

  // Step the tracker by one beat, or load the next burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_active_q     <= 1'b0;
      track_left_q       <= '0;
      track_line_start_q <= 1'b1;
    end else if (beat_done) begin
      track_active_q     <= !burst_end;
      track_line_start_q <= line_end;
      track_left_q       <= beats_left - 1'b1;
    end else if (fresh_valid && !track_active_q) begin
      track_active_q     <= 1'b1;
      track_line_start_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_done && line_end) begin
      track_q.burst <= burst_next(current.burst, line_beats);
      track_q.idx   <= current.idx;
    end else if (beat_done || !track_active_q) begin
      track_q <= current;
    end
  end

  // Write-data buffer; the switch reads a line and takes it in the next cycle
  lk_ram_1r1w #(
      .DEPTH(WDB_DEPTH),
      .WIDTH($bits(wdata_t))
  ) u_wdb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (wdb_write),
      .waddr_i(wdb_write_idx),
      .wdata_i(wdb_write_data),
      .re_i   (wdb_rd_valid_i),
      .raddr_i(wdb_rd_idx_i),
      .rdata_o(wdb_rd_data_o)
  );

  lk_axi_fifo #(
      .DEPTH(WDB_DEPTH),
      .WIDTH($bits(wr_line_t))
  ) u_lines (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (line_push),
      .data_i (line_new),
      .pop_i  (line_go_i),
      .valid_o(line_valid_o),
      .data_o (line_o),
      .full_o (unused_lines_full),
      .empty_o(unused_lines_empty)
  );

  assign line_pushed_o = line_push;
  assign burst_done_o  = beat_done && burst_end;
  assign line_decerr_o = beat_done && map_decerr;
  assign burst_idx_o   = current.idx;

  assign unused_region = ^map_region;

  `LK_ASSERT(AwQueueNeverOverflows, queue_push |-> !queue_full)
  `LK_ASSERT(RawNeverOverflows, raw_push |-> !raw_full)
  `LK_ASSERT(WlastMatchesLength, beat_done |-> (beat_last == burst_end))
  `LK_ASSERT(NoRawDuringMerge, take_raw |-> !merge_valid_q)
  `LK_ASSERT(NoMergeAcrossDecerr, (take_live && map_decerr) |-> !merge_valid_q)
  `LK_ASSERT(StageAlwaysDrains, w_stage_valid_q |-> (take_live || raw_push))
  `LK_ASSERT_KNOWN(AwreadyKnown, awready_o)
  `LK_ASSERT_KNOWN(WreadyKnown, wready_o)
  `LK_COVER(CoverRawBeat, raw_push)
  `LK_COVER(CoverRawLine, take_raw && line_push)
  `LK_COVER(CoverMergeHeld, take_live && !line_end && merge_valid_q)
  `LK_COVER(CoverZeroLine, take_live && line_end && !map_decerr && (merged_strb == '0))
  `LK_COVER(CoverDecerrBeat, beat_done && map_decerr)
endmodule
