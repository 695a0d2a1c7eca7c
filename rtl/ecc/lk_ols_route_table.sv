// Switch routes of the profiles
module lk_ols_route_table
  import lk_pkg::*;
#(
    localparam int unsigned STAGES  = $clog2(INLINE_W),
    localparam int unsigned COUNT_W = $clog2(INLINE_W + 1)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic [NUM_PROFILES-1:0][INLINE_W-1:0]               inline_mask_i,
    output logic [NUM_PROFILES-1:0][  STAGES-1:0][INLINE_W-1:0] route_o,
    output logic [NUM_PROFILES-1:0][ COUNT_W-1:0]               count_o
);
  `include "lk_assert.svh"

  localparam int unsigned BLOCK = 8;
  localparam int unsigned BLOCKS = INLINE_W / BLOCK;
  localparam int unsigned LANE_W = $clog2(BLOCK);

  if (NUM_PROFILES != (1 << $bits(profile_id_t))) begin : g_scan_width_check
    $error("the profile scan wraps at 2^$bits(profile_id_t)");
  end

  if (BLOCKS * BLOCK != INLINE_W) begin : g_block_check
    $error("INLINE_W must be a multiple of BLOCK");
  end

  profile_id_t scan_q;
  profile_id_t target_q;
  logic load_q;

  logic [INLINE_W-1:0] live_d;
  logic [INLINE_W-1:0] live_q;
  logic [BLOCKS-1:0][BLOCK-1:0][LANE_W-1:0] lane_offset_d;
  logic [BLOCKS-1:0][BLOCK-1:0][LANE_W-1:0] lane_offset_q;
  logic [BLOCKS-1:0][COUNT_W-1:0] block_base_d;
  logic [BLOCKS-1:0][COUNT_W-1:0] block_base_q;
  logic [INLINE_W-1:0][COUNT_W-1:0] shift;
  logic [COUNT_W-1:0] enabled;

  logic [INLINE_W-1:0] token_live;
  logic [INLINE_W-1:0] next_live;
  logic [INLINE_W-1:0][COUNT_W-1:0] token_shift;
  logic [INLINE_W-1:0][COUNT_W-1:0] next_shift;
  logic [STAGES-1:0][INLINE_W-1:0] route_d;

  logic [NUM_PROFILES-1:0][STAGES-1:0][INLINE_W-1:0] route_q;
  logic [NUM_PROFILES-1:0][COUNT_W-1:0] count_q;

  // Derive one profile per cycle in turn. Every profile is derived again every 8 cycles, so its
  // routes follow a mask change within 9 cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q   <= '0;
      target_q <= '0;
      load_q   <= 1'b0;
    end else begin
      scan_q   <= scan_q + 1'b1;
      target_q <= scan_q;
      load_q   <= 1'b1;
    end
  end

  // Count disabled rows below each row within its block
  always_comb begin
    live_d = inline_mask_i[scan_q];
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      lane_offset_d[block][0] = '0;
      for (int unsigned lane = 1; lane < BLOCK; lane++) begin
        lane_offset_d[block][lane] = lane_offset_d[block][lane-1] +
            LANE_W'(!live_d[block*BLOCK+lane-1]);
      end
    end
  end

  // Sum the block totals below each block in a log-depth prefix
  always_comb begin
    block_base_d[0] = '0;
    for (int unsigned block = 1; block < BLOCKS; block++) begin
      block_base_d[block] = COUNT_W'(lane_offset_d[block-1][BLOCK-1]) +
          COUNT_W'(!live_d[block*BLOCK-1]);
    end
    for (int unsigned span = 1; span < BLOCKS; span = span * 2) begin
      for (int block = BLOCKS - 1; block >= int'(span); block--) begin
        block_base_d[block] = block_base_d[block] + block_base_d[block-int'(span)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    live_q        <= live_d;
    lane_offset_q <= lane_offset_d;
    block_base_q  <= block_base_d;
  end

  // Add the block and lane counts
  always_comb begin
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      for (int unsigned lane = 0; lane < BLOCK; lane++) begin
        shift[block*BLOCK+lane] = block_base_q[block] + COUNT_W'(lane_offset_q[block][lane]);
      end
    end
    enabled = COUNT_W'(INLINE_W) - shift[INLINE_W-1] - COUNT_W'(!live_q[INLINE_W-1]);
  end

  // Move each enabled row down by its shift, one shift bit per stage
  always_comb begin
    token_live = live_q;
    token_shift = shift;
    route_d = '0;
    next_live = '0;
    next_shift = '0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      for (int unsigned position = 0; position < INLINE_W; position++) begin
        next_live[position]  = token_live[position] && !token_shift[position][stage];
        next_shift[position] = token_shift[position];
        if (position + (1 << stage) < INLINE_W) begin
          if (token_live[position+(1<<stage)] && token_shift[position+(1<<stage)][stage]) begin
            route_d[stage][position] = 1'b1;
            next_live[position] = 1'b1;
            next_shift[position] = token_shift[position+(1<<stage)];
          end
        end
      end
      token_live  = next_live;
      token_shift = next_shift;
    end
  end

  // Store the routes of the profile just derived. The store has no reset, so a reset keeps the routes
  // of unchanged masks and a column may follow it at once. After power-up the routes are valid
  // 9 cycles after the first reset release.
  for (genvar profile = 0; profile < NUM_PROFILES; profile++) begin : g_profile
    always_ff @(posedge clk_i) begin
      if (load_q && target_q == profile_id_t'(profile)) begin
        route_q[profile] <= route_d;
        count_q[profile] <= enabled;
      end
    end
  end

  assign route_o = route_q;
  assign count_o = count_q;

  `LK_ASSERT_KNOWN(InlineMaskKnown, inline_mask_i)
endmodule
