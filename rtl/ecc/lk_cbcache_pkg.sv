// Check-column cache definitions
package lk_cbcache_pkg;
  // A build whose top does not hold the cache leaves these constants unused
  /* verilator lint_off UNUSEDPARAM */
  import lk_pkg::*;

  // Geometry
  localparam int unsigned CB_WAYS = 4;
  localparam int unsigned CB_SETS = 16;
  localparam int unsigned CB_LINES = CB_WAYS * CB_SETS;
  localparam int unsigned CB_WAY_W = $clog2(CB_WAYS);
  localparam int unsigned CB_SET_W = $clog2(CB_SETS);
  localparam int unsigned CB_LINE_W = CB_SET_W + CB_WAY_W;
  localparam int unsigned CB_BANKS = 4;
  localparam int unsigned CB_BANK_W = CCOL_PAYLOAD_W / CB_BANKS;
  localparam int unsigned CB_COL_SLOTS = 4;
  localparam int unsigned CB_SLOT_W = $clog2(CB_COL_SLOTS);

  // Every scheduler entry may pin one line
  localparam int unsigned CB_PIN_W = $clog2(SCHED_DEPTH + 1);
  localparam int unsigned CB_PIN_MAX = (1 << CB_PIN_W) - 1;

  // Cycles from a column's own slot-access cycle to its fill write, and the slot-write delay that matches it
  localparam int unsigned CB_FILL_LAG = 3;

  localparam int unsigned CB_REQ_DEPTH = 4;
  // Two scheduler releases and the release of a migration's new column
  localparam int unsigned CB_UNPIN_PORTS = 3;

  // Voted poison copies of a class-3 column, in the bank that its slot leaves free
  localparam int unsigned CB_POISON_COPIES = 3;
  localparam int unsigned CB_POISON_BIT[CB_POISON_COPIES] = '{192, 216, 240};

  typedef logic [CB_LINE_W-1:0] cb_line_t;
  typedef logic [CB_SET_W-1:0] cb_set_t;
  typedef logic [CB_WAY_W-1:0] cb_way_t;
  typedef logic [CB_SLOT_W-1:0] cb_slot_t;
  typedef logic [CB_PIN_W-1:0] cb_pin_t;
  typedef logic [CB_BANKS-1:0] cb_banks_t;
  typedef logic [CB_COL_SLOTS-1:0] cb_flags_t;
  typedef logic [CB_BANKS-1:0][CB_BANK_W-1:0] cb_column_t;
  typedef logic [WORDS_PER_LINE-1:0][INLINE_W-1:0] cb_slot_data_t;

  typedef enum logic [1:0] {
    CB_FILL_HELD   = 2'd0,
    CB_FILL_QUEUED = 2'd1,
    CB_FILL_ISSUED = 2'd2
  } cb_fill_e;

  // Slot write on its way to the array
  typedef struct packed {
    cb_line_t   line;
    cb_slot_t   slot;
    cb_banks_t  banks;
    logic       poison;
    cb_column_t data;
  } cb_write_t;

  // Fold every address bit into the set index
  function automatic cb_set_t cb_set(input pc_addr_t addr);
    localparam int unsigned ADDR_W = $bits(pc_addr_t);
    logic [ADDR_W-1:0] bits;
    cb_set_t result;
    bits   = ADDR_W'(addr);
    result = '0;
    for (int unsigned part = 0; part < ADDR_W / CB_SET_W; part++) begin
      result ^= bits[part*CB_SET_W+:CB_SET_W];
    end
    return result;
  endfunction

  function automatic cb_line_t cb_line(input cb_set_t set, input cb_way_t way);
    return {set, way};
  endfunction

  // Give the banks of a slot, one per slot in class 1, two in class 2 and the lower three in class 3
  function automatic cb_banks_t cb_slot_banks(input slot_class_t line_class, input cb_slot_t slot);
    case (line_class)
      2'd1: return cb_banks_t'(1) << slot;
      2'd2: return slot[0] ? 4'b1100 : 4'b0011;
      2'd3: return 4'b0111;
      default: return '0;
    endcase
  endfunction

  // Place a slot in every position of its class, and let the bank enables pick its own banks
  function automatic cb_column_t cb_place(input slot_class_t line_class, input cb_slot_data_t data);
    case (line_class)
      2'd1: return {4{data[1][31:0], data[0][31:0]}};
      2'd2: return {2{data[1][63:0], data[0][63:0]}};
      2'd3: return {{CB_BANK_W{1'b0}}, data[1], data[0]};
      default: return '0;
    endcase
  endfunction

  // Take a slot out of its column, with the bits above the class zero
  function automatic cb_slot_data_t cb_extract(input slot_class_t line_class, input cb_slot_t slot,
                                               input cb_column_t data);
    cb_slot_data_t result;
    logic [2*CB_BANK_W-1:0] half;
    result = '0;
    half   = slot[0] ? {data[3], data[2]} : {data[1], data[0]};
    case (line_class)
      2'd1: begin
        result[0][31:0] = data[slot][31:0];
        result[1][31:0] = data[slot][63:32];
      end
      2'd2: begin
        result[0][63:0] = half[63:0];
        result[1][63:0] = half[127:64];
      end
      2'd3: begin
        result[0] = {data[1][31:0], data[0]};
        result[1] = {data[2], data[1][63:32]};
      end
      default: ;
    endcase
    return result;
  endfunction

  // Slots that a column of the class holds
  function automatic cb_flags_t cb_class_slots(input slot_class_t line_class);
    case (line_class)
      2'd1: return 4'b1111;
      2'd2: return 4'b0011;
      2'd3: return 4'b0001;
      default: return '0;
    endcase
  endfunction

  // Place the check column of a data line in its region's carve-out slot, which starts at slot_row
  function automatic pc_addr_t cb_carve_addr(input pc_addr_t addr, input logic [ROW_W-1:0] slot_row,
                                             input slot_class_t line_class);
    pc_addr_t column;
    column    = addr;
    column.bg = addr.bg ^ BG_W'(1);
    case (line_class)
      2'd1: begin
        column.row = slot_row + ROW_W'(addr.row[3:2]);
        column.col = {addr.col[3:2], addr.row[1:0]};
      end
      2'd2: begin
        column.row = slot_row + ROW_W'(addr.row[3:1]);
        column.col = {addr.col[3:1], addr.row[0]};
      end
      default: begin
        column.row = slot_row + ROW_W'(addr.row[3:0]);
        column.col = addr.col;
      end
    endcase
    return column;
  endfunction

  // Position of a data line's slot within its check column
  function automatic cb_slot_t cb_carve_slot(input cb_slot_t col_low,
                                             input slot_class_t line_class);
    case (line_class)
      2'd1: return col_low;
      2'd2: return {1'b0, col_low[0]};
      default: return '0;
    endcase
  endfunction

  /* verilator lint_on UNUSEDPARAM */
endpackage
