// Erasure lists and row selection
package lk_defect_pkg;
  import lk_pkg::*;

  // Erasure record
  localparam int unsigned WORD_OFS_W = 15;
  localparam int unsigned POS_W = 9;
  localparam int unsigned REC_POS = 4;
  localparam int unsigned NUM_POSITIONS = WORD_W + BASE_ROWS;
  localparam int unsigned ERASURE_COUNT_W = 3;
  localparam int unsigned MAX_ERASURES = 4;

  typedef logic [POS_W-1:0] position_t;

  typedef struct packed {
    position_t [REC_POS-1:0]    pos;
    logic [ERASURE_COUNT_W-1:0] count;
    logic [WORD_OFS_W-1:0]      word;
  } erasure_rec_t;

  // List store and fold set
  localparam int unsigned LIST_DEPTH = 256;
  localparam int unsigned LIST_IDX_W = $clog2(LIST_DEPTH);
  localparam int unsigned LIST_COUNT_W = LIST_IDX_W + 1;
  localparam int unsigned FOLD_DEPTH = 16;
  localparam int unsigned FOLD_IDX_W = $clog2(FOLD_DEPTH);
  localparam int unsigned FOLD_COUNT_W = FOLD_IDX_W + 1;

  typedef logic [LIST_IDX_W-1:0] list_idx_t;
  typedef logic [LIST_COUNT_W-1:0] list_count_t;
  typedef logic [FOLD_COUNT_W-1:0] fold_count_t;

  // Scoring of rows 32 to 127, one group of 16 per scan cycle
  localparam int unsigned GROUP_ROWS = 16;
  localparam int unsigned SCORED_GROUPS = INLINE_W / GROUP_ROWS;
  localparam int unsigned STEP_SCORE_W = 6;
  localparam int unsigned SCORE_W = 10;
  localparam int unsigned RANK_W = $clog2(NUM_ROWS + 1);
  localparam int unsigned CYCLE_COUNT_W = 32;

  typedef logic signed [SCORE_W-1:0] score_t;
  typedef logic [6:0] row_t;

  typedef enum logic [2:0] {
    SELECT_NONE          = 3'd0,
    SELECT_EMPTY         = 3'd1,
    SELECT_SOLVED        = 3'd2,
    SELECT_UNPROTECTABLE = 3'd3,
    SELECT_OVERFLOWED    = 3'd4,
    SELECT_SOLVE_FAILED  = 3'd5
  } select_outcome_e;

  // Data bit k (ascending) of row r, from the H-matrix constant
  function automatic int unsigned row_bit(input row_t row, input int unsigned k);
    int unsigned seen;
    seen = 0;
    for (int unsigned b = 0; b < WORD_W; b++) begin
      if (lk_ols_h_pkg::H_ROW[row][b]) begin
        if (seen == k) return b;
        seen++;
      end
    end
    return 0;
  endfunction

  // Check the count and that the recorded positions are in range and ascend
  function automatic logic record_well_formed(input logic [ERASURE_COUNT_W-1:0] count,
                                              input position_t [REC_POS-1:0] pos);
    logic ok;
    ok = (count != '0);
    for (int unsigned k = 0; k < REC_POS; k++) begin
      if (32'(count) > k) begin
        if (32'(pos[k]) >= NUM_POSITIONS) ok = 1'b0;
        if (k > 0 && pos[k] <= pos[k-1]) ok = 1'b0;
      end
    end
    return ok;
  endfunction

endpackage
