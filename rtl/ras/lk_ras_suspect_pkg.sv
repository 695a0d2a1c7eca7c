// Persistent-error detection definitions
package lk_ras_suspect_pkg;
  import lk_pkg::*;

  // Suspect table, persistent words and region history of each PC
  localparam int unsigned SUSPECT_DEPTH = 8;
  localparam int unsigned SUSPECT_IDX_W = $clog2(SUSPECT_DEPTH);
  localparam int unsigned KNOWN_DEPTH = 8;
  localparam int unsigned KNOWN_IDX_W = $clog2(KNOWN_DEPTH);
  localparam int unsigned HISTORY_DEPTH = 4;
  localparam int unsigned RATE_W = 24;
  localparam logic [RATE_W-1:0] RATE_DEFAULT = RATE_W'(65536);

  // Cycles that a verify read waits for its ECC event after its response
  localparam int unsigned EVENT_WAIT = 16;
  localparam int unsigned EVENT_WAIT_W = $clog2(EVENT_WAIT + 1);

  // Targeted scrubs and verify reads share the scrub side's slot and set tag bit 2
  localparam int unsigned SUSPECT_SLOT = lk_ras_pkg::SCRUB_SLOT;

  // Position walk: data bits, then the sideband check bits
  localparam int unsigned WALK_W = $clog2(WORD_W + BASE_ROWS);
  localparam int unsigned OLS_GROUP_ROWS = NUM_ROWS / lk_ols_h_pkg::OLS_GROUPS;
  localparam int unsigned OLS_GROUP_ROW_W = $clog2(OLS_GROUP_ROWS);

  typedef struct packed {
    pc_addr_t addr;
    logic     word;
  } suspect_key_t;

  typedef enum logic [2:0] {
    SUSPECT_IDLE,
    SUSPECT_SCRUB,
    SUSPECT_SCRUB_WAIT,
    SUSPECT_VERIFY,
    SUSPECT_VERIFY_WAIT,
    SUSPECT_PROFILE,
    SUSPECT_EXTRACT,
    SUSPECT_REPORT
  } suspect_state_e;

  // Word offset inside the region: {row[3:0], sid, bg, ba, col, word}
  function automatic logic [lk_defect_pkg::WORD_OFS_W-1:0] word_offset(input suspect_key_t key);
    return {
      key.addr.row[REGION_ROW_LSB-1:0],
      key.addr.sid,
      key.addr.bg,
      key.addr.ba,
      key.addr.col,
      key.word
    };
  endfunction

endpackage
