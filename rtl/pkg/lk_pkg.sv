// Lockhart-HBMC shared definitions
package lk_pkg;

  // Build limits
  localparam int unsigned MAX_PORTS = 8;
  localparam int unsigned MAX_PCS = 8;
  localparam int unsigned PORT_W = 3;
  localparam int unsigned PC_W = 3;

  // AXI4 slave
  localparam int unsigned AXI_ADDR_W = 33;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 8;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'd0,
    BURST_INCR  = 2'd1,
    BURST_WRAP  = 2'd2,
    BURST_RSVD  = 2'd3
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // Port tables
  localparam int unsigned AR_TABLE_DEPTH = 64;
  localparam int unsigned AW_TABLE_DEPTH = 32;
  localparam int unsigned WDB_DEPTH = 64;
  localparam int unsigned ROB_DEPTH = 64;
  localparam int unsigned ROB_W = $clog2(ROB_DEPTH);
  localparam int unsigned AW_IDX_W = $clog2(AW_TABLE_DEPTH);
  localparam int unsigned WDB_W = $clog2(WDB_DEPTH);
  localparam int unsigned TAG_W = 6;

  // Line and pseudo-channel geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFFSET_W;
  localparam int unsigned NUM_SIDS = 4;
  localparam int unsigned BG_PER_SID = 4;
  localparam int unsigned BANKS_PER_BG = 4;
  localparam int unsigned NUM_GROUPS = NUM_SIDS * BG_PER_SID;
  localparam int unsigned NUM_BANKS = NUM_GROUPS * BANKS_PER_BG;
  localparam int unsigned SID_W = 2;
  localparam int unsigned BG_W = 2;
  localparam int unsigned BA_W = 2;
  localparam int unsigned GROUP_W = SID_W + BG_W;
  localparam int unsigned BANK_W = GROUP_W + BA_W;
  localparam int unsigned ROW_W = 14;
  localparam int unsigned COL_W = 4;
  localparam int unsigned PC_LINE_W = ROW_W + BANK_W + COL_W;
  localparam int unsigned REGION_W = 10;
  localparam int unsigned NUM_REGIONS = 1 << REGION_W;
  localparam int unsigned REGION_ROW_LSB = ROW_W - REGION_W;

  // PC-local line address; bank index is {sid, bg, ba}, group index {sid, bg}
  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [SID_W-1:0] sid;
    logic [BG_W-1:0]  bg;
    logic [BA_W-1:0]  ba;
    logic [COL_W-1:0] col;
  } pc_addr_t;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [REGION_W-1:0] region_t;

  // Address map configuration
  typedef enum logic [0:0] {
    MAP_GROUP_LOW  = 1'b0,
    MAP_COLUMN_LOW = 1'b1
  } map_order_e;

  typedef struct packed {
    logic [2:0]        granule;
    map_order_e        order;
    logic              xor_en;
    logic [REGION_W:0] carve_k;
  } map_cfg_t;

  localparam map_cfg_t MAP_CFG_DEFAULT = '{
      granule: 3'd0,
      order: MAP_COLUMN_LOW,
      xor_en: 1'b0,
      carve_k: '0
  };

  // Write data beat: a full line with byte strobes
  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic [AXI_DATA_W-1:0] data;
  } wdata_t;

  // Line request from a port, through lk_xbar, to a PC
  typedef struct packed {
    logic [PC_W-1:0]   pc;
    logic [PORT_W-1:0] port;
    logic              write;
    logic              full;
    logic [TAG_W-1:0]  tag;
    logic [WDB_W-1:0]  wdb_idx;
    pc_addr_t          addr;
  } host_req_t;

  // Read beat returned from a PC's return pool to a port
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [TAG_W-1:0]      tag;
    axi_resp_e             resp;
    logic [AXI_DATA_W-1:0] data;
  } rd_rsp_t;

  // Pseudo-channel queue
  localparam int unsigned SCHED_DEPTH = 64;
  localparam int unsigned ENTRY_W = $clog2(SCHED_DEPTH);
  localparam int unsigned HOST_SLOTS = 52;
  localparam int unsigned CB_SLOTS = 4;
  localparam int unsigned MAINT_SLOTS = 8;
  localparam int unsigned HOST_WR_SLOTS = 32;
  localparam int unsigned WDS_DEPTH = 32;
  localparam int unsigned WDS_W = $clog2(WDS_DEPTH);
  localparam int unsigned MERGE_DEPTH = WDS_DEPTH + MAINT_SLOTS;
  localparam int unsigned MERGE_W = $clog2(MERGE_DEPTH);
  localparam int unsigned POOL_DEPTH = 32;
  localparam int unsigned POOL_W = $clog2(POOL_DEPTH);
  localparam int unsigned HOST_IN_DEPTH = 4;

  // Command pipeline: scheduler output register to PHY slot, equal for row and column
  localparam int unsigned CMD_DELAY = 3;

  typedef enum logic [3:0] {
    REQ_HOST_RD   = 4'd0,
    REQ_HOST_WR   = 4'd1,
    REQ_HOST_RMW  = 4'd2,
    REQ_CB_FILL   = 4'd3,
    REQ_CB_WB     = 4'd4,
    REQ_SCRUB     = 4'd5,
    REQ_MIGRATE   = 4'd6,
    REQ_MAINT_RD  = 4'd7,
    REQ_MAINT_WR  = 4'd8,
    REQ_RAW_RD    = 4'd9,
    REQ_RAW_WR    = 4'd10,
    REQ_FORWARD   = 4'd11
  } req_kind_e;

  typedef logic [2:0] profile_id_t;
  localparam int unsigned NUM_PROFILES = 8;
  localparam int unsigned NUM_ROWS = 128;
  localparam int unsigned BASE_ROWS = 32;
  typedef logic [NUM_ROWS-1:0] profile_mask_t;
  typedef logic [1:0] slot_class_t;

  // Check-column line that an entry holds pinned in lk_cbcache, with its slot in the column
  localparam int unsigned CCOL_LINES = 64;
  localparam int unsigned CCOL_LINE_W = $clog2(CCOL_LINES);
  localparam int unsigned CCOL_SLOT_W = 2;

  typedef struct packed {
    logic                   pinned;
    logic [CCOL_LINE_W-1:0] line;
    logic [CCOL_SLOT_W-1:0] slot;
    slot_class_t            cls;
  } ccol_ref_t;

  // Request entering lk_sched from any source
  typedef struct packed {
    req_kind_e         kind;
    pc_addr_t          addr;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    logic [MERGE_W-1:0] buf_idx;
    profile_id_t       profile;
    profile_id_t       new_profile;
    ccol_ref_t         ccol;
  } sched_req_t;

  // Proprietary PHY command encodings
  typedef enum logic [3:0] {
    ROW_NOP   = 4'd0,
    ROW_ACT   = 4'd1,
    ROW_PRE   = 4'd2,
    ROW_PREA  = 4'd3,
    ROW_REFAB = 4'd4,
    ROW_REFPB = 4'd5,
    ROW_MRS   = 4'd6,
    ROW_PDE   = 4'd7,
    ROW_PDX   = 4'd8,
    ROW_SRE   = 4'd9,
    ROW_SRX   = 4'd10
  } row_cmd_e;

  typedef enum logic [2:0] {
    COL_NOP = 3'd0,
    COL_RD  = 3'd1,
    COL_RDA = 3'd2,
    COL_WR  = 3'd3,
    COL_WRA = 3'd4
  } col_cmd_e;

  // MRS carries the mode-register index in bank and its value in row
  typedef struct packed {
    row_cmd_e         cmd;
    bank_t            bank;
    logic [ROW_W-1:0] row;
  } row_cmd_t;

  typedef struct packed {
    col_cmd_e         cmd;
    bank_t            bank;
    logic [COL_W-1:0] col;
  } col_cmd_t;

  localparam int unsigned SIDEBAND_W = 64;

  // What travels beside a column command from lk_sched into the PC datapath
  typedef struct packed {
    req_kind_e          kind;
    logic [ENTRY_W-1:0] entry;
    logic [PORT_W-1:0]  port;
    logic [TAG_W-1:0]   tag;
    logic [MERGE_W-1:0] buf_idx;
    profile_id_t        profile;
    logic               retry;
    logic               poison;
    pc_addr_t           addr;
    ccol_ref_t          ccol;
  } col_info_t;

  // Decode result reported back to lk_sched
  typedef struct packed {
    logic [ENTRY_W-1:0] entry;
    logic               ue;
    logic               ce;
    logic               held;
  } rd_done_t;

  // Row commands requested by refresh, power and the init sequencer
  typedef struct packed {
    row_cmd_e         cmd;
    bank_t            bank;
    logic [ROW_W-1:0] row;
  } aux_row_t;

  // Timing parameter set, controller cycles
  localparam int unsigned T_W = 6;
  localparam int unsigned T_LONG_W = 9;
  localparam int unsigned T_REFI_W = 12;

  typedef struct packed {
    logic [T_W-1:0]      rcd;
    logic [T_W-1:0]      rp;
    logic [T_W-1:0]      ras;
    logic [T_W-1:0]      rc;
    logic [T_W-1:0]      rrd_s;
    logic [T_W-1:0]      rrd_l;
    logic [T_W-1:0]      faw;
    logic [T_W-1:0]      ccd_s;
    logic [T_W-1:0]      ccd_l;
    logic [T_W-1:0]      wtr_s;
    logic [T_W-1:0]      wtr_l;
    logic [T_W-1:0]      rtw;
    logic [T_W-1:0]      wr;
    logic [T_W-1:0]      rtp;
    logic [T_REFI_W-1:0] refi;
    logic [T_LONG_W-1:0] rfcab;
    logic [T_LONG_W-1:0] rfcpb;
    logic [T_W-1:0]      rrefd;
    logic [T_W-1:0]      xp;
    logic [T_LONG_W-1:0] xs;
    logic [T_W-1:0]      rl;
    logic [T_W-1:0]      wl;
  } timing_t;

  localparam timing_t TIMING_DEFAULT = '{
      rcd: 6'd7,
      rp: 6'd7,
      ras: 6'd16,
      rc: 6'd23,
      rrd_s: 6'd1,
      rrd_l: 6'd2,
      faw: 6'd8,
      ccd_s: 6'd1,
      ccd_l: 6'd2,
      wtr_s: 6'd2,
      wtr_l: 6'd4,
      rtw: 6'd3,
      wr: 6'd8,
      rtp: 6'd3,
      refi: 12'd1872,
      rfcab: 9'd168,
      rfcpb: 9'd96,
      rrefd: 6'd4,
      xp: 6'd4,
      xs: 9'd173,
      rl: 6'd10,
      wl: 6'd4
  };

  // Minimum spacing of init-sequence MRS commands, and self-refresh residency
  localparam int unsigned T_MRD = 8;
  localparam int unsigned T_CKESR = 8;

  // Longest PHY-update window: request to release after acknowledge
  localparam int unsigned PHY_UPD_MAX = 1024;

  // Scheduler settings
  typedef struct packed {
    logic [9:0] age_cap;
    logic [9:0] maint_age_cap;
    logic [5:0] wr_high;
    logic [5:0] wr_low;
  } sched_cfg_t;

  localparam sched_cfg_t SCHED_CFG_DEFAULT = '{
      age_cap: 10'd256,
      maint_age_cap: 10'd32,
      wr_high: 6'd24,
      wr_low: 6'd8
  };

  typedef enum logic [0:0] {
    REF_PER_BANK = 1'b0,
    REF_ALL_BANK = 1'b1
  } ref_mode_e;

  typedef struct packed {
    logic      enable;
    ref_mode_e mode;
  } refresh_cfg_t;

  localparam refresh_cfg_t REFRESH_CFG_DEFAULT = '{enable: 1'b1, mode: REF_PER_BANK};

  typedef struct packed {
    logic        pd_enable;
    logic        sr_enable;
    logic [15:0] pd_idle;
    logic [19:0] sr_idle;
    logic [15:0] ccol_idle;
  } power_cfg_t;

  localparam power_cfg_t POWER_CFG_DEFAULT = '{
      pd_enable: 1'b1,
      sr_enable: 1'b1,
      pd_idle: 16'd64,
      sr_idle: 20'd8192,
      ccol_idle: 16'd256
  };

  typedef enum logic [1:0] {
    PWR_ACTIVE = 2'd0,
    PWR_PDN    = 2'd1,
    PWR_SREF   = 2'd2,
    PWR_WAKE   = 2'd3
  } power_state_e;

  // Codec
  localparam int unsigned WORD_W = 256;
  localparam int unsigned WORDS_PER_LINE = 2;
  localparam int unsigned INLINE_W = NUM_ROWS - BASE_ROWS;
  localparam int unsigned CCOL_PAYLOAD_W = 256;

  typedef enum logic [1:0] {
    CODEC_DATA = 2'd0,
    CODEC_CCOL = 2'd1,
    CODEC_RAW  = 2'd2
  } codec_mode_e;

  typedef struct packed {
    logic                ue;
    logic                ce;
    logic [8:0]          data_fixed;
    logic [7:0]          check_fixed;
    logic [NUM_ROWS-1:0] syndrome;
  } dec_status_t;

  localparam profile_mask_t PROFILE0_MASK = {{INLINE_W{1'b0}}, {BASE_ROWS{1'b1}}};
  localparam profile_mask_t PROFILE7_MASK = '1;

  typedef struct packed {
    logic [2:0]                   e;
    logic [NUM_PROFILES-1:0][NUM_ROWS-1:0] masks;
  } ecc_cfg_t;

  // ECC event from a PC's read path
  typedef enum logic [1:0] {
    EVT_CE     = 2'd0,
    EVT_UE     = 2'd1,
    EVT_POISON = 2'd2
  } ecc_event_e;

  typedef struct packed {
    ecc_event_e          kind;
    req_kind_e           req;
    pc_addr_t            addr;
    logic                word;
    profile_id_t         profile;
    logic [NUM_ROWS-1:0] syndrome;
  } ecc_event_t;

  // Region table entry
  typedef struct packed {
    profile_id_t      profile;
    logic [15:0]      slot;
  } region_entry_t;


  // Bank state and timing readiness from lk_timing, valid for the next issue cycle
  typedef struct packed {
    logic [NUM_BANKS-1:0] open;
    logic [NUM_BANKS-1:0] act_ok;
    logic [NUM_BANKS-1:0] pre_ok;
    logic [NUM_BANKS-1:0] rd_ok;
    logic [NUM_BANKS-1:0] wr_ok;
    logic [NUM_BANKS-1:0] refpb_ok;
    logic                 prea_ok;
    logic                 refab_ok;
    logic                 pde_ok;
    logic                 pdx_ok;
    logic                 sre_ok;
    logic                 srx_ok;
    logic                 idle;
  } tim_status_t;

  // Online migration of one region, as seen by a PC. next_line counts the lines that the PC has
  // accepted, so it reaches 2^(PC_LINE_W-REGION_W) after the last one.
  typedef struct packed {
    logic                        active;
    region_t                     region;
    logic [PC_LINE_W-REGION_W:0] next_line;
    profile_id_t                 new_profile;
    logic [15:0]                 new_slot;
  } migr_state_t;

  // Read result returned to lk_ras or lk_defect
  typedef struct packed {
    req_kind_e                       kind;
    logic [TAG_W-1:0]                tag;
    pc_addr_t                        addr;
    logic [AXI_DATA_W-1:0]           data;
    logic [SIDEBAND_W-1:0]           sideband;
    dec_status_t [WORDS_PER_LINE-1:0] status;
  } maint_rsp_t;

  // Maintenance write data: raw column for march writes, line data otherwise
  typedef struct packed {
    logic [SIDEBAND_W-1:0] sideband;
    logic [AXI_DATA_W-1:0] data;
  } maint_wdata_t;

  // Read return latency from a pool pop to rsp_valid_o of lk_pc
  localparam int unsigned POOL_RD_LAT = 1;


  // Register sub-bus from lk_csr to lk_ras and lk_defect; response in the next cycle
  localparam int unsigned REG_ADDR_W = 12;
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0]           wdata;
  } reg_req_t;

  typedef struct packed {
    logic        error;
    logic [31:0] rdata;
  } reg_rsp_t;

  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Slot class of a profile: count of enabled rows above the base rows
  function automatic slot_class_t slot_class(input profile_mask_t mask);
    int unsigned count;
    count = 0;
    for (int unsigned row = BASE_ROWS; row < NUM_ROWS; row++) count += mask[row];
    if (count == 0) return 2'd0;
    if (count <= 32) return 2'd1;
    if (count <= 64) return 2'd2;
    return 2'd3;
  endfunction

endpackage
