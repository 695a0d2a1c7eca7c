// Scheduler internal types
package lk_sched_pkg;
  import lk_pkg::*;

  localparam int unsigned AGE_W = 10;
  localparam int unsigned FWD_CNT_W = ENTRY_W;

  // Entry progress
  typedef enum logic [1:0] {
    PH_READ      = 2'd0,
    PH_READ_WAIT = 2'd1,
    PH_WRITE     = 2'd2,
    PH_FORWARD   = 2'd3
  } phase_e;

  // Entry state as seen by the rest of the scheduler
  typedef struct packed {
    logic                   valid;
    req_kind_e              kind;
    pc_addr_t               addr;
    logic [MERGE_W-1:0]     buf_idx;
    phase_e                 phase;
    logic                   resolved;
    logic                   waits;
    logic [ENTRY_W-1:0]     dep;
    logic                   tail;
    logic                   blocking;
    logic                   fwd_pending;
    logic                   retried;
    logic                   poison;
    logic                   data_ready;
    logic                   hit;
    logic [ENTRY_W-1:0]     rank;
    logic                   aged;
    logic                   maint_aged;
    logic                   migrate_dep;
    logic                   ccol_pinned;
    logic [CCOL_LINE_W-1:0] ccol_line;
    logic                   ccol_read_ok;
    logic                   ccol_write_ok;
  } entry_t;

  // Outcome of the hazard check of the newest entry
  typedef struct packed {
    logic               forward;
    logic               waits;
    logic               read_waits;
    logic               migrate_waits;
    logic [ENTRY_W-1:0] dep;
    logic [MERGE_W-1:0] buf_idx;
    logic               data_ready;
  } resolve_t;

  // An entry that left the queue
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] idx;
  } complete_t;

  // Completion seen one cycle late, with the rank it held
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] rank;
  } rank_drop_t;

  // Row and column commands that change the open rows
  typedef struct packed {
    logic             act;
    bank_t            act_bank;
    logic [ROW_W-1:0] act_row;
    logic             close_row;
    bank_t            close_row_bank;
    logic             close_all;
    logic             close_col;
    bank_t            close_col_bank;
  } bank_event_t;

  // Bank readiness for a command two cycles ahead, which the registered first pick level needs
  typedef struct packed {
    logic [NUM_BANKS-1:0] act_ok;
    logic [NUM_BANKS-1:0] pre_ok;
    logic [NUM_BANKS-1:0] rd_ok;
    logic [NUM_BANKS-1:0] wr_ok;
  } bank_ready_t;

  // Urgent entry, the oldest or the one standing in for it
  typedef struct packed {
    logic               valid;
    logic [ENTRY_W-1:0] idx;
    bank_t              bank;
    logic               urgent;
    logic               write_ready;
    logic               read_ready;
  } head_t;

  // The helpers take the whole address and read only its bank fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(input pc_addr_t addr);
    return {addr.sid, addr.bg, addr.ba};
  endfunction

  function automatic group_t group_of(input pc_addr_t addr);
    return {addr.sid, addr.bg};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic kind_host(input req_kind_e kind);
    return kind inside {REQ_HOST_RD, REQ_HOST_WR, REQ_HOST_RMW};
  endfunction

  function automatic logic kind_cb(input req_kind_e kind);
    return kind inside {REQ_CB_FILL, REQ_CB_WB};
  endfunction

  function automatic logic kind_maint(input req_kind_e kind);
    return kind inside {REQ_SCRUB, REQ_MIGRATE, REQ_MAINT_RD, REQ_MAINT_WR, REQ_RAW_RD, REQ_RAW_WR};
  endfunction

  // Entries that start with their write
  function automatic logic kind_write_only(input req_kind_e kind);
    return kind inside {REQ_HOST_WR, REQ_CB_WB, REQ_MAINT_WR, REQ_RAW_WR};
  endfunction

  // Read, then write the merged or corrected line
  function automatic logic kind_rmw(input req_kind_e kind);
    return kind inside {REQ_HOST_RMW, REQ_SCRUB, REQ_MIGRATE};
  endfunction

  // Reads repeated once after an uncorrectable decode
  function automatic logic kind_retry(input req_kind_e kind);
    return kind inside {REQ_HOST_RD, REQ_CB_FILL, REQ_HOST_RMW, REQ_SCRUB, REQ_MIGRATE};
  endfunction

  // Reads that may issue in write mode
  function automatic logic kind_any_dir(input req_kind_e kind);
    return kind inside {REQ_CB_FILL, REQ_HOST_RMW, REQ_SCRUB, REQ_MIGRATE};
  endfunction

  // Writes whose data comes from the write-data store
  function automatic logic kind_wds(input req_kind_e kind);
    return kind inside {REQ_HOST_WR, REQ_HOST_RMW};
  endfunction

  // Entries that name their own buffer slot
  function automatic logic kind_owns_buf(input req_kind_e kind);
    return kind_wds(kind) || kind_maint(kind);
  endfunction

endpackage
