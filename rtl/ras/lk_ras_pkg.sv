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

  // Maintenance slots of each PC: 0 to 5 migration, 6 defect unit, 7 scrub
  localparam int unsigned DEFECT_SLOT = 6;
  localparam int unsigned SCRUB_SLOT = 7;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned SEQ_W = TAG_W - SLOT_W;

  // Patrol scrub
  localparam int unsigned SCRUB_INTERVAL_W = 24;

  // Region-to-profile bookkeeping
  localparam int unsigned REFCOUNT_W = $clog2(MAX_PCS * NUM_REGIONS + 1);
  localparam int unsigned SLOT_ID_W = 16;
endpackage
