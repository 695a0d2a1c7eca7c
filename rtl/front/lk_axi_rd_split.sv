// Read address channel and burst splitter
module lk_axi_rd_split
  import lk_pkg::*;
  import lk_axi_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        active_i,
    input  logic                        hold_i,
    input  map_cfg_t                    map_cfg_i,
    input  logic                        map_closed_i,
    input  logic                        arvalid_i,
    output logic                        arready_o,
    input  logic       [  AXI_ID_W-1:0] arid_i,
    input  logic       [AXI_ADDR_W-1:0] araddr_i,
    input  logic       [ AXI_LEN_W-1:0] arlen_i,
    input  logic       [AXI_SIZE_W-1:0] arsize_i,
    input  axi_burst_e                  arburst_i,
    output logic                        new_valid_o,
    output logic       [  AR_IDX_W-1:0] new_idx_o,
    output logic       [  AXI_ID_W-1:0] new_id_o,
    input  logic                        retire_valid_i,
    input  logic       [  AR_IDX_W-1:0] retire_idx_i,
    input  logic                        slot_avail_i,
    input  logic       [     ROB_W-1:0] slot_idx_i,
    output logic                        line_valid_o,
    output host_req_t                   line_o,
    output logic       [  AR_IDX_W-1:0] line_burst_o,
    output logic       [  AXI_ID_W-1:0] line_id_o,
    output logic       [ AXI_LEN_W-1:0] line_extra_beats_o,
    output logic                        line_first_o,
    output logic                        line_last_o,
    output logic                        line_decerr_o,
    input  logic                        line_go_i,
    output logic                        idle_o
);
  `include "lk_assert.svh"

  logic      [AR_TABLE_DEPTH-1:0] unused_table_used;
  logic                           unused_region;

  logic                           table_avail;
  logic      [      AR_IDX_W-1:0] table_idx;
  logic                           ar_handshake;
  ar_entry_t                      arrival;

  logic                           queue_push;
  logic                           queue_pop;
  logic                           queue_valid;
  logic                           queue_full;
  logic                           queue_empty;
  ar_entry_t                      queue_head;

  logic                           split_active_q;
  ar_entry_t                      split_q;
  logic                           take_direct;
  logic                           source_valid;
  ar_entry_t                      source;
  logic      [       BEATS_W-1:0] line_beats;
  logic                           line_last;

  logic      [          PC_W-1:0] map_pc;
  pc_addr_t                       map_addr;
  region_t                        map_region;
  logic                           map_decerr;

  // Accept one AR per cycle while a table entry is free
  assign arready_o = active_i && !hold_i && table_avail;
  assign ar_handshake = arvalid_i && arready_o;

  lk_axi_alloc #(
      .DEPTH(AR_TABLE_DEPTH)
  ) u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .alloc_i(ar_handshake),
      .free_i (retire_valid_i ? (AR_TABLE_DEPTH'(1) << retire_idx_i) : '0),
      .avail_o(table_avail),
      .idx_o  (table_idx),
      .used_o (unused_table_used),
      .empty_o(idle_o)
  );

  assign arrival.burst = burst_start(araddr_i, arlen_i, arsize_i, arburst_i);
  assign arrival.id = arid_i;
  assign arrival.idx = table_idx;

  assign new_valid_o = ar_handshake;
  assign new_idx_o = table_idx;
  assign new_id_o = arid_i;

  // Queue bursts that arrive while the splitter is busy
  assign take_direct = !split_active_q && queue_empty && ar_handshake;
  assign queue_push = ar_handshake && !take_direct;
  assign queue_pop = !split_active_q && queue_valid;

  lk_axi_fifo #(
      .DEPTH(AR_TABLE_DEPTH),
      .WIDTH($bits(ar_entry_t))
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (arrival),
      .pop_i  (queue_pop),
      .valid_o(queue_valid),
      .data_o (queue_head),
      .full_o (queue_full),
      .empty_o(queue_empty)
  );

  // Current line: the burst in progress, else the queue head, else the AR of this cycle
  always_comb begin
    if (split_active_q) begin
      source = split_q;
    end else if (queue_valid) begin
      source = queue_head;
    end else begin
      source = arrival;
    end
  end

  assign source_valid = split_active_q || queue_valid || take_direct;
  assign line_beats = burst_line_beats(
      source.burst.offset,
      source.burst.first,
      source.burst.beats,
      source.burst.size,
      source.burst.single
  );
  assign line_last = (line_beats == source.burst.beats);

  lk_addr_map #(
      .NUM_PCS(NUM_PCS)
  ) u_map (
      .cfg_i    (map_cfg_i),
      .closed_i (map_closed_i),
      .addr_i   ({source.burst.line, LINE_OFFSET_W'(0)}),
      .pc_o     (map_pc),
      .pc_addr_o(map_addr),
      .region_o (map_region),
      .decerr_o (map_decerr)
  );

  // Line request and its reorder-buffer slot
  always_comb begin
    line_o         = '0;
    line_o.pc      = map_pc;
    line_o.port    = PORT_W'(PORT_ID);
    line_o.write   = 1'b0;
    line_o.full    = 1'b0;
    line_o.tag     = TAG_W'(slot_idx_i);
    line_o.wdb_idx = '0;
    line_o.addr    = map_addr;
  end

  assign line_valid_o       = source_valid && slot_avail_i;
  assign line_burst_o       = source.idx;
  assign line_id_o          = source.id;
  assign line_extra_beats_o = AXI_LEN_W'(line_beats - 1'b1);
  assign line_first_o       = source.burst.first;
  assign line_last_o        = line_last;
  assign line_decerr_o      = map_decerr;

  // Step to the next line, or hold a burst that could not go
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_active_q <= 1'b0;
    end else if (line_go_i) begin
      split_active_q <= !line_last;
    end else if (source_valid) begin
      split_active_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_go_i) begin
      split_q.burst <= burst_next(source.burst, line_beats);
      split_q.id    <= source.id;
      split_q.idx   <= source.idx;
    end else if (source_valid && !split_active_q) begin
      split_q <= source;
    end
  end

  assign unused_region = ^map_region;

  `LK_ASSERT(GoOnlyWhenValid, line_go_i |-> line_valid_o)
  `LK_ASSERT(QueueNeverOverflows, queue_push |-> !queue_full)
  `LK_ASSERT(BeatsInRange,
             source_valid |-> ((line_beats != '0) && (line_beats <= source.burst.beats)))
  `LK_ASSERT_KNOWN(ArreadyKnown, arready_o)
  `LK_ASSERT_KNOWN(LineValidKnown, line_valid_o)
endmodule
