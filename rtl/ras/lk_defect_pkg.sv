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

  // List area of the carve-out: 4 records per check column, one header in column 0
  localparam int unsigned COLUMN_RECS = 4;
  localparam int unsigned REC_W = $bits(erasure_rec_t);
  localparam int unsigned LIST_COLUMNS = LIST_DEPTH / COLUMN_RECS;
  localparam int unsigned LIST_COL_W = $clog2(LIST_COLUMNS);
  localparam int unsigned COLUMNS_LOG_W = $clog2(LIST_COL_W + 1);
  localparam int unsigned AREA_QUARTERS_W = $clog2(LIST_COLUMNS / 4 + 1);

  typedef logic [LIST_COL_W-1:0] list_col_t;
  typedef logic [COLUMNS_LOG_W-1:0] columns_log_t;
  typedef erasure_rec_t [COLUMN_RECS-1:0] list_column_t;
  typedef logic [AREA_QUARTERS_W-1:0] area_quarters_t;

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
    SELECT_SOLVE_FAILED  = 3'd5,
    SELECT_REFUSED       = 3'd6
  } select_outcome_e;

  // Failed outcomes that SELECT_EVENT records
  localparam int unsigned NUM_SELECT_EVENTS = 3;
  localparam int unsigned EVENT_UNPROTECTABLE = 0;
  localparam int unsigned EVENT_OVERFLOWED = 1;
  localparam int unsigned EVENT_SOLVE_FAILED = 2;

  // Carve-out slots, counted in quarter regions of 4 rows from the start of the carve-out
  localparam int unsigned QUARTERS_PER_REGION = 4;
  localparam int unsigned QUARTER_ROWS = 4;
  localparam int unsigned NUM_QUARTERS = NUM_REGIONS * QUARTERS_PER_REGION;
  localparam int unsigned QUARTER_W = $clog2(NUM_QUARTERS);
  localparam int unsigned POOL_SIZE_W = QUARTER_W + 1;
  localparam int unsigned NUM_POOLS = 3;

  typedef logic [QUARTER_W-1:0] quarter_t;
  typedef logic [POOL_SIZE_W-1:0] pool_size_t;

  // Pool of class c: SIZE slots of 2^(c-1) quarter regions from BASE
  typedef struct packed {
    quarter_t   base;
    pool_size_t size;
  } pool_cfg_t;

  // Columns of one list, as a power of two, for a list limit of 1 to 256 records
  function automatic columns_log_t list_columns_log(input list_count_t limit);
    columns_log_t log2;
    log2 = '0;
    for (int unsigned k = 1; k <= LIST_COL_W; k++) begin
      if (32'(limit) > (COLUMN_RECS << (k - 1))) log2 = columns_log_t'(k);
    end
    return log2;
  endfunction

  // Quarter regions of the list area, at least one
  function automatic area_quarters_t list_area_quarters(input list_count_t limit);
    int unsigned columns;
    columns = 1 << list_columns_log(limit);
    return (columns <= 4) ? area_quarters_t'(1) : area_quarters_t'(columns / 4);
  endfunction

  // Quarter regions of the carve-out left for the pools below the list area
  function automatic int unsigned pool_quarters(input logic [REGION_W:0] carve_k,
                                                input area_quarters_t area);
    int unsigned total;
    total = 32'(carve_k) * QUARTERS_PER_REGION;
    return (total > 32'(area)) ? total - 32'(area) : 0;
  endfunction

  // Boot flow steps, as BOOT_STATUS reports them
  typedef enum logic [2:0] {
    BOOT_IDLE   = 3'd0,
    BOOT_MARCH  = 3'd1,
    BOOT_SELECT = 3'd2,
    BOOT_FILL   = 3'd3
  } boot_step_e;

  typedef struct packed {
    logic march;
    logic select;
    logic fill;
  } boot_steps_t;

  // Quarter regions that pool `index` (class index + 1) spans, end exclusive
  function automatic int unsigned pool_end(input pool_cfg_t cfg, input int unsigned index);
    return 32'(cfg.base) + (32'(cfg.size) << index);
  endfunction

  // Pool `index` must lie below the list area of a carve-out of carve_k regions and overlap no other
  // non-empty pool
  function automatic logic pool_fits(input pool_cfg_t [NUM_POOLS-1:0] pools,
                                     input int unsigned index, input logic [REGION_W:0] carve_k,
                                     input area_quarters_t area);
    logic ok;
    logic overlap;
    ok = 1'b1;
    if (pools[index].size != '0) begin
      if (pool_end(pools[index], index) > pool_quarters(carve_k, area)) ok = 1'b0;
      for (int unsigned j = 0; j < NUM_POOLS; j++) begin
        overlap = (pool_end(pools[index], index) > 32'(pools[j].base)) &&
            (pool_end(pools[j], j) > 32'(pools[index].base));
        if (j != index && pools[j].size != '0 && overlap) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Every pool must fit
  function automatic logic pools_fit(input pool_cfg_t [NUM_POOLS-1:0] pools,
                                     input logic [REGION_W:0] carve_k, input area_quarters_t area);
    logic ok;
    ok = 1'b1;
    for (int unsigned i = 0; i < NUM_POOLS; i++) ok = ok && pool_fits(pools, i, carve_k, area);
    return ok;
  endfunction

  // Data bits of every row in ascending order, from the H-matrix constant
  typedef logic [NUM_ROWS-1:0][GROUP_ROWS-1:0][7:0] row_bits_t;

  function automatic row_bits_t row_bit_table();
    row_bits_t   table_bits;
    int unsigned seen;
    for (int unsigned r = 0; r < NUM_ROWS; r++) begin
      for (int unsigned k = 0; k < GROUP_ROWS; k++) table_bits[r][k] = '0;
      seen = 0;
      for (int unsigned b = 0; b < WORD_W; b++) begin
        if (lk_ols_h_pkg::H_ROW[r][b] && seen < GROUP_ROWS) begin
          table_bits[r][seen] = 8'(b);
          seen++;
        end
      end
    end
    return table_bits;
  endfunction

  // Keep the search in a parameter, where it runs once at elaboration instead of in every evaluation
  localparam row_bits_t ROW_BITS = row_bit_table();

  // Data bit k (ascending) of row r
  function automatic int unsigned row_bit(input row_t row, input int unsigned k);
    return 32'(ROW_BITS[row][k]);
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

  // ASSIGN fields of the defect window
  localparam int unsigned ASSIGN_PC_LSB = 16;
  localparam int unsigned ASSIGN_PROFILE_LSB = 24;
  localparam int unsigned ASSIGN_INVALIDATE_BIT = 1;

  // Pool fields
  localparam int unsigned POOL_SIZE_LSB = 16;
  localparam int unsigned POOL_LOST_LSB = 4;
  localparam int unsigned POOL_QUEUED_LSB = 16;

  // List and selection fields
  localparam int unsigned POS_HIGH_LSB = 16;
  localparam int unsigned PUSH_COUNT_LSB = 16;
  localparam int unsigned LIST_OVERFLOW_BIT = 16;
  localparam int unsigned SELECT_PC_LSB = 16;
  localparam int unsigned SELECT_CURRENT_BIT = 24;
  localparam int unsigned STATUS_OUTCOME_LSB = 4;
  localparam int unsigned STATUS_PROFILE_LSB = 8;
  localparam int unsigned STATUS_INSTALLED_BIT = 12;
  localparam int unsigned STATUS_NO_SLOT_BIT = 13;
  localparam int unsigned STATUS_FOLDED_LSB = 16;

  // March fields
  localparam int unsigned LAST_BLOCK_LSB = 16;
  localparam int unsigned MARCH_PC_LSB = 16;
  localparam int unsigned ELEMENT_NUM_OPS_LSB = 4;
  localparam int unsigned ELEMENT_OPS_LSB = 8;
  localparam int unsigned MARCH_DONE_BIT = 1;
  localparam int unsigned MARCH_OVERFLOW_BIT = 2;

  // List transfer, holder and area fields
  localparam int unsigned XFER_PC_LSB = 16;
  localparam int unsigned XFER_LOAD_BIT = 24;
  localparam int unsigned HOLDER_BUSY_BIT = 25;
  localparam int unsigned HOLDER_ERROR_BIT = 26;
  localparam int unsigned AREA_COLUMNS_LSB = 16;

  // Migration and intake fields
  localparam int unsigned MIGRATE_PC_LSB = 16;
  localparam int unsigned MIGRATE_PROFILE_LSB = 24;
  localparam int unsigned MIGRATE_SWITCHED_BIT = 1;
  localparam int unsigned MIGRATE_NO_SLOT_BIT = 2;
  localparam int unsigned MIGRATE_SAME_BIT = 3;
  localparam int unsigned MIGRATE_RECORD_BIT = 4;
  localparam int unsigned MIGRATE_OLD_LSB = 8;
  localparam int unsigned MIGRATE_SLOT_LSB = 16;
  localparam int unsigned INTAKE_FAILED_LSB = 16;
  localparam int unsigned INTAKE_COUNT_W = 16;

  // Boot fields
  localparam int unsigned BOOT_PC_MASK_LSB = 8;
  localparam int unsigned BOOT_LAST_LSB = 16;
  localparam int unsigned BOOT_DONE_BIT = 1;
  localparam int unsigned BOOT_STEP_LSB = 4;
  localparam int unsigned BOOT_PC_LSB = 8;
  localparam int unsigned BOOT_REGION_LSB = 16;

endpackage
