// March engine definitions
package lk_march_pkg;
  import lk_pkg::*;

  // Region geometry: a column is one line of the region, {row[3:0], sid, bg, ba, col}
  localparam int unsigned COLUMN_W = PC_LINE_W - REGION_W;
  localparam int unsigned BLOCK_COLS = 16;
  localparam int unsigned BLOCK_POS_W = $clog2(BLOCK_COLS);
  localparam int unsigned BLOCK_W = COLUMN_W - BLOCK_POS_W;

  // Stored bits of one word and of one column
  localparam int unsigned WORD_BITS = WORD_W + BASE_ROWS;
  localparam int unsigned BACKGROUND_W = 64;

  typedef logic [COLUMN_W-1:0] column_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [BLOCK_POS_W-1:0] block_pos_t;
  typedef logic [WORDS_PER_LINE-1:0][WORD_BITS-1:0] column_fails_t;

  // Programmed march
  localparam int unsigned MAX_ELEMENTS = 8;
  localparam int unsigned MAX_OPS = 6;
  localparam int unsigned ELEMENT_IDX_W = $clog2(MAX_ELEMENTS);
  localparam int unsigned OP_IDX_W = $clog2(MAX_OPS);

  // Bit 1 selects a read, bit 0 the inverse background
  typedef enum logic [1:0] {
    OP_W0 = 2'b00,
    OP_W1 = 2'b01,
    OP_R0 = 2'b10,
    OP_R1 = 2'b11
  } march_op_e;

  typedef enum logic {
    DIR_UP   = 1'b0,
    DIR_DOWN = 1'b1
  } march_dir_e;

  typedef struct packed {
    march_dir_e              dir;
    logic [OP_IDX_W-1:0]     num_ops;
    march_op_e [MAX_OPS-1:0] ops;
  } march_element_t;

  // Configuration that the defect window drives; last_block shortens the region
  typedef struct packed {
    logic [ELEMENT_IDX_W:0]            num_elements;
    march_element_t [MAX_ELEMENTS-1:0] elements;
    logic [BACKGROUND_W-1:0]           background;
    block_t                            last_block;
  } march_cfg_t;

  // Failing-column store and results
  localparam int unsigned FAIL_DEPTH = 256;
  localparam int unsigned FAIL_IDX_W = $clog2(FAIL_DEPTH);
  localparam int unsigned FAIL_COUNT_W = COLUMN_W + 2;
  localparam int unsigned MARCH_CYCLES_W = 32;

  typedef logic [FAIL_IDX_W-1:0] fail_idx_t;
  typedef logic [FAIL_COUNT_W-1:0] fail_count_t;
  typedef logic [MARCH_CYCLES_W-1:0] march_cycles_t;

endpackage
