// RAS and defect-map definitions
package lk_ras_pkg;
  import lk_pkg::*;

  // Error log
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_PTR_W = $clog2(LOG_DEPTH);
  localparam int unsigned LOG_COUNT_W = LOG_PTR_W + 1;
  localparam int unsigned LOG_SYNDROME_W = 16;

  typedef struct packed {
    req_kind_e                 req;
    profile_id_t               profile;
    logic [LOG_SYNDROME_W-1:0] syndrome;
    ecc_event_e                kind;
    logic                      word;
    logic [PC_W-1:0]           pc;
    pc_addr_t                  addr;
  } log_entry_t;

  // Maintenance slots of each PC, in tag bits 5 to 3: 0 to 5 migration lines, 6 defect unit, 7 the
  // scrub side. Tag bit 2 tells patrol scrubs (0) from targeted scrubs and verify reads (1).
  localparam int unsigned DEFECT_SLOT = 6;
  localparam int unsigned SCRUB_SLOT = 7;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned SEQ_W = TAG_W - SLOT_W;
  localparam int unsigned SCRUB_SEQ_W = SEQ_W - 1;
  localparam logic SCRUB_PATROL = 1'b0;
  localparam logic SCRUB_SUSPECT = 1'b1;

  // Owner of a PC's maintenance port
  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_DEFECT,
    OWNER_MIGRATE,
    OWNER_SCRUB
  } port_owner_e;

  // Online migration
  localparam int unsigned MIGR_IN_FLIGHT = 6;
  localparam int unsigned MIGR_SLOT_W = $clog2(MIGR_IN_FLIGHT);
  localparam int unsigned MIGR_COUNT_W = $clog2(MIGR_IN_FLIGHT + 1);
  localparam int unsigned MIGR_LINE_W = PC_LINE_W - REGION_W;
  localparam int unsigned MIGR_LINES = 1 << MIGR_LINE_W;
  localparam int unsigned MIGR_COLUMN_W = COL_W;
  localparam int unsigned MIGR_ROW_BATCHES = ((1 << MIGR_COLUMN_W) + MIGR_IN_FLIGHT - 1) / MIGR_IN_FLIGHT;
  localparam int unsigned MIGR_BATCHES = (MIGR_LINES >> MIGR_COLUMN_W) * MIGR_ROW_BATCHES;
  localparam int unsigned MIGR_PACE_W = 16;
  localparam int unsigned MIGR_LEAD_W = MIGR_PACE_W + $clog2(MIGR_BATCHES) + 1;

  // Due spacing of the batches. 266 puts the last of 3,072 batches at 85% of the specification's
  // 960,000-cycle re-profiling limit.
  localparam logic [MIGR_PACE_W-1:0] MIGR_PACE_DEFAULT = MIGR_PACE_W'(266);

  typedef logic [MIGR_LINE_W:0] migr_line_t;

  typedef struct packed {
    logic                    active;
    logic                    switched;
    migr_line_t              line;
    logic [MIGR_COUNT_W-1:0] in_flight;
    logic [PC_W-1:0]         pc;
    region_t                 region;
    profile_id_t             old_profile;
    profile_id_t             new_profile;
  } migr_status_t;

  // Patrol scrub
  localparam int unsigned SCRUB_INTERVAL_W = 24;

  // Region-to-profile bookkeeping
  localparam int unsigned REFCOUNT_W = $clog2(MAX_PCS * NUM_REGIONS + 1);
  localparam int unsigned SLOT_ID_W = 16;
endpackage
