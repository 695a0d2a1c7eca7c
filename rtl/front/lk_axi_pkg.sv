// AXI port internal types and burst arithmetic
package lk_axi_pkg;
  import lk_pkg::*;

  localparam int unsigned BEATS_W = AXI_LEN_W + 1;
  localparam int unsigned MAX_SIZE = $clog2(AXI_STRB_W);
  localparam int unsigned WRAP_MASK_W = 4;
  localparam int unsigned AR_IDX_W = $clog2(AR_TABLE_DEPTH);

  // Walk position of a burst, one 64-byte line at a time
  typedef struct packed {
    logic [LINE_ADDR_W-1:0]   line;
    logic [LINE_OFFSET_W-1:0] offset;
    logic                     first;
    logic [BEATS_W-1:0]       beats;
    logic [AXI_SIZE_W-1:0]    size;
    logic                     single;
    logic                     wrap;
    logic [WRAP_MASK_W-1:0]   wrap_mask;
  } burst_t;

  // Accepted read burst waiting to be split
  typedef struct packed {
    burst_t              burst;
    logic [AXI_ID_W-1:0] id;
    logic [AR_IDX_W-1:0] idx;
  } ar_entry_t;

  // Accepted write burst waiting for its data
  typedef struct packed {
    burst_t              burst;
    logic [AW_IDX_W-1:0] idx;
  } aw_entry_t;

  // Write beat held in the write-data buffer before its address is known
  typedef struct packed {
    logic [WDB_W-1:0] idx;
    logic             last;
    logic             zero;
    logic             full;
  } raw_beat_t;

  // Write beat in the cycle after its handshake
  typedef struct packed {
    logic [WDB_W-1:0]      idx;
    logic                  last;
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } w_beat_t;

  // Completed write line waiting for the switch
  typedef struct packed {
    logic [PC_W-1:0]     pc;
    logic                full;
    logic [AW_IDX_W-1:0] tag;
    logic [WDB_W-1:0]    wdb_idx;
    pc_addr_t            addr;
  } wr_line_t;

  // Start a burst walk from the address channel
  function automatic burst_t burst_start(input logic [AXI_ADDR_W-1:0] addr,
                                         input logic [AXI_LEN_W-1:0] len,
                                         input logic [AXI_SIZE_W-1:0] size, input axi_burst_e kind);
    burst_t                                      burst;
    logic   [                    AXI_SIZE_W-1:0] size_used;
    logic   [              BEATS_W+MAX_SIZE-1:0] wrap_bytes;
    logic   [BEATS_W+MAX_SIZE-LINE_OFFSET_W-1:0] wrap_lines;
    logic   [                 LINE_OFFSET_W-1:0] size_mask;

    // Sizes above the bus width are treated as the bus width
    size_used = (32'(size) > MAX_SIZE) ? AXI_SIZE_W'(MAX_SIZE) : size;
    size_mask = (LINE_OFFSET_W'(1) << size_used) - LINE_OFFSET_W'(1);
    wrap_bytes = (BEATS_W + MAX_SIZE)'(BEATS_W'(len) + BEATS_W'(1)) << size_used;
    wrap_lines = wrap_bytes[BEATS_W+MAX_SIZE-1:LINE_OFFSET_W];

    burst.line = addr[AXI_ADDR_W-1:LINE_OFFSET_W];
    burst.offset = addr[LINE_OFFSET_W-1:0];
    burst.first = 1'b1;
    burst.beats = BEATS_W'(len) + BEATS_W'(1);
    burst.size = size_used;
    burst.single = 1'b0;
    burst.wrap = 1'b0;
    burst.wrap_mask = '0;
    if (kind == BURST_FIXED) begin
      burst.single = 1'b1;
    end else if (kind == BURST_WRAP) begin
      burst.offset = addr[LINE_OFFSET_W-1:0] & ~size_mask;
      if (wrap_bytes <= (BEATS_W + MAX_SIZE)'(LINE_BYTES)) begin
        burst.single = 1'b1;
      end else begin
        burst.wrap = 1'b1;
        burst.wrap_mask = WRAP_MASK_W'(wrap_lines - 1'b1);
      end
    end
    return burst;
  endfunction

  // Beats of the burst that fall in the current line
  function automatic logic [BEATS_W-1:0] burst_line_beats(
      input logic [LINE_OFFSET_W-1:0] offset, input logic first, input logic [BEATS_W-1:0] beats,
      input logic [AXI_SIZE_W-1:0] size, input logic single);
    logic [LINE_OFFSET_W:0] room_bytes;
    logic [LINE_OFFSET_W:0] aligned;
    logic [    BEATS_W-1:0] room;
    aligned = {1'b0, offset} & ~(((LINE_OFFSET_W + 1)'(1) << size) - 1'b1);
    room_bytes = (LINE_OFFSET_W + 1)'(LINE_BYTES) - (first ? aligned : '0);
    room = BEATS_W'(room_bytes >> size);
    if (single || (beats <= room)) return beats;
    return room;
  endfunction

  // Move the walk to the next line after taking the given beats
  function automatic burst_t burst_next(input burst_t burst, input logic [BEATS_W-1:0] taken);
    burst_t                   next;
    logic   [LINE_ADDR_W-1:0] step;
    next = burst;
    step = burst.line + 1'b1;
    next.first = 1'b0;
    next.beats = burst.beats - taken;
    next.line = step;
    if (burst.wrap) begin
      next.line = (burst.line & ~LINE_ADDR_W'(burst.wrap_mask))
          | (step & LINE_ADDR_W'(burst.wrap_mask));
    end
    return next;
  endfunction
endpackage
