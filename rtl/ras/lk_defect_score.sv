// Row scores and best-row pick
module lk_defect_score
  import lk_pkg::*;
  import lk_defect_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         valid_i,
    input  logic          [  WORD_W-1:0] deficient_i,
    input  logic          [  WORD_W-1:0] erased_i,
    input  logic          [NUM_ROWS-1:0] bad_one_i,
    input  logic          [NUM_ROWS-1:0] bad_two_i,
    input  profile_mask_t                mask_i,
    input  logic                         pick_i,
    output logic                         idle_o,
    output logic                         done_o,
    output logic                         found_o,
    output row_t                         row_o
);
  `include "lk_assert.svh"

  localparam int unsigned LANES = GROUP_ROWS;
  localparam int unsigned LEVEL1_OUT = LANES / 4;
  localparam int unsigned GROUP_IDX_W = $clog2(SCORED_GROUPS);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);

  typedef logic signed [STEP_SCORE_W-1:0] step_score_t;
  typedef logic [GROUP_IDX_W-1:0] group_idx_t;

  typedef struct packed {
    logic   valid;
    score_t score;
    row_t   row;
  } candidate_t;

  // Keep the lower row unless the higher one scores strictly more
  function automatic candidate_t better(input candidate_t low, input candidate_t high);
    if (high.valid && (!low.valid || high.score > low.score)) return high;
    return low;
  endfunction

  logic                         step_valid_q;
  step_score_t [  INLINE_W-1:0] step_q;
  score_t      [  INLINE_W-1:0] total_q;
  logic        [  INLINE_W-1:0] eligible_q;
  logic                         scan_q;
  group_idx_t                   scan_group_q;
  logic                         level1_valid_q;
  logic                         level1_last_q;
  candidate_t  [LEVEL1_OUT-1:0] level1_q;
  logic                         level2_valid_q;
  logic                         level2_last_q;
  candidate_t                   level2_q;
  logic                         found_q;
  row_t                         best_row_q;
  score_t                       best_score_q;
  logic                         done_q;

  step_score_t [  INLINE_W-1:0] step;
  candidate_t  [     LANES-1:0] lanes;
  candidate_t  [LEVEL1_OUT-1:0] level1;
  candidate_t                   level2;

  // Score every inline row against one word, good deficient bits up and bad ones down
  for (genvar j = 0; j < INLINE_W; j++) begin : g_row
    localparam int unsigned ROW = BASE_ROWS + j;
    logic [  GROUP_ROWS-1:0] deficient;
    logic [  GROUP_ROWS-1:0] bad;
    logic [LANE_COUNT_W-1:0] good_count;
    logic [LANE_COUNT_W-1:0] bad_count;

    for (genvar k = 0; k < GROUP_ROWS; k++) begin : g_bit
      assign deficient[k] = deficient_i[row_bit(row_t'(ROW), k)];
      assign bad[k] = erased_i[row_bit(row_t'(ROW), k)] ? bad_two_i[ROW] : bad_one_i[ROW];
    end

    assign good_count = LANE_COUNT_W'($countones(deficient & ~bad));
    assign bad_count = LANE_COUNT_W'($countones(deficient & bad));
    assign step[j] = step_score_t'(good_count) - step_score_t'(bad_count);
  end

  // Present one group of accumulated scores to the lanes
  always_comb begin
    for (int unsigned k = 0; k < LANES; k++) begin
      lanes[k].valid = scan_q && eligible_q[k];
      lanes[k].score = total_q[k];
      lanes[k].row   = row_t'(BASE_ROWS + k) + row_t'({scan_group_q, 4'b0000});
    end
  end

  // Reduce 16 lanes to 4, then 4 to 1, lower lanes first
  always_comb begin
    for (int unsigned q = 0; q < LEVEL1_OUT; q++) begin
      level1[q] = better(better(lanes[4*q], lanes[4*q+1]), better(lanes[4*q+2], lanes[4*q+3]));
    end
    level2 = better(better(level1_q[0], level1_q[1]), better(level1_q[2], level1_q[3]));
  end

  // Accumulate word scores, then shift the totals through the lanes one group per cycle
  always_ff @(posedge clk_i) begin
    if (valid_i) step_q <= step;

    if (clear_i) begin
      total_q <= '0;
    end else if (step_valid_q) begin
      for (int unsigned j = 0; j < INLINE_W; j++) total_q[j] <= total_q[j] + score_t'(step_q[j]);
    end else if (scan_q) begin
      for (int unsigned j = 0; j + LANES < INLINE_W; j++) total_q[j] <= total_q[j+LANES];
    end

    if (pick_i) begin
      eligible_q <= ~mask_i[NUM_ROWS-1:BASE_ROWS];
    end else if (scan_q) begin
      eligible_q <= eligible_q >> LANES;
    end

    if (scan_q) level1_q <= level1;
    if (level1_valid_q) level2_q <= level2;
  end

  // Sequence the scan and keep the running best, which must score above zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      scan_q <= 1'b0;
      scan_group_q <= '0;
      level1_valid_q <= 1'b0;
      level1_last_q <= 1'b0;
      level2_valid_q <= 1'b0;
      level2_last_q <= 1'b0;
      found_q <= 1'b0;
      best_row_q <= '0;
      best_score_q <= '0;
      done_q <= 1'b0;
    end else begin
      step_valid_q <= valid_i;

      if (pick_i) begin
        scan_q <= 1'b1;
        scan_group_q <= '0;
      end else if (scan_q) begin
        scan_group_q <= scan_group_q + 1'b1;
        if (32'(scan_group_q) == SCORED_GROUPS - 1) scan_q <= 1'b0;
      end

      level1_valid_q <= scan_q;
      level1_last_q  <= scan_q && 32'(scan_group_q) == SCORED_GROUPS - 1;
      level2_valid_q <= level1_valid_q;
      level2_last_q  <= level1_last_q;

      if (pick_i) begin
        found_q <= 1'b0;
        best_score_q <= '0;
      end else if (level2_valid_q && level2_q.valid && level2_q.score > best_score_q) begin
        found_q <= 1'b1;
        best_row_q <= level2_q.row;
        best_score_q <= level2_q.score;
      end
      done_q <= level2_valid_q && level2_last_q;
    end
  end

  assign idle_o  = !valid_i && !step_valid_q;
  assign done_o  = done_q;
  assign found_o = found_q;
  assign row_o   = best_row_q;

  `LK_ASSERT(PickWhenIdle, pick_i |-> idle_o && !scan_q && !level1_valid_q && !level2_valid_q)
  `LK_ASSERT(NoWordDuringScan, valid_i |-> !scan_q && !pick_i)
  `LK_ASSERT(ClearOutsideScan, clear_i |-> !scan_q && !step_valid_q)
  `LK_ASSERT(PickedRowIsFree, done_o && found_o |-> !mask_i[row_o] && row_o >= row_t'(BASE_ROWS))
endmodule
