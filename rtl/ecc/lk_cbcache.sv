// Check-column cache
module lk_cbcache
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        lookup_valid_i,
    input  pc_addr_t    lookup_addr_i,
    input  slot_class_t lookup_class_i,
    input  logic        lookup_nofill_i,
    output logic        lookup_ready_o,
    output cb_line_t    lookup_line_o,
    output logic        lookup_hit_o,

    output logic       cb_req_valid_o,
    output sched_req_t cb_req_o,
    input  logic       cb_req_ready_i,
    output logic       wb_wait_o,

    input  logic                    inval_valid_i,
    input  logic        [ROW_W-1:0] inval_row_i,
    input  slot_class_t             inval_class_i,
    output logic                    inval_ready_o,

    output logic [CB_LINES-1:0] read_ok_o,
    output logic [CB_LINES-1:0] write_ok_o,

    input logic     fill_issue_valid_i,
    input cb_line_t fill_issue_line_i,

    input logic                          fill_valid_i,
    input cb_line_t                      fill_line_i,
    input logic                          fill_retry_i,
    input logic                          fill_ue_i,
    input logic     [CCOL_PAYLOAD_W-1:0] fill_data_i,

    input  logic          access_valid_i,
    input  logic          access_write_i,
    input  cb_line_t      access_line_i,
    input  cb_slot_t      access_slot_i,
    input  cb_slot_data_t access_wdata_i,
    input  logic          access_poison_i,
    output logic          access_held_o,
    output cb_slot_data_t access_rdata_o,
    output logic          access_poison_o,

    input  logic                          wb_read_valid_i,
    input  cb_line_t                      wb_read_line_i,
    output logic     [CCOL_PAYLOAD_W-1:0] wb_read_data_o,

    input logic     [CB_UNPIN_PORTS-1:0] unpin_valid_i,
    input cb_line_t [CB_UNPIN_PORTS-1:0] unpin_line_i,

    input  logic flush_i,
    output logic flush_done_o,
    output logic idle_o
);
  `include "lk_assert.svh"

  localparam int unsigned REQ_PTR_W = $clog2(CB_REQ_DEPTH);
  localparam int unsigned REQ_COUNT_W = $clog2(CB_REQ_DEPTH + 1);
  localparam int unsigned AGE_W = $clog2(CB_FILL_LAG);
  localparam profile_id_t CCOL_PROFILE = profile_id_t'(NUM_PROFILES - 1);

  // Line state
  pc_addr_t [CB_LINES-1:0] tag_q;
  slot_class_t [CB_LINES-1:0] class_q;
  logic [CB_LINES-1:0] valid_d, valid_q;
  logic [CB_LINES-1:0] dirty_d, dirty_q;
  logic [CB_LINES-1:0] victim_d, victim_q;
  logic [CB_LINES-1:0] wb_queued_d, wb_queued_q;
  cb_fill_e [CB_LINES-1:0] fill_d, fill_q;
  logic [CB_LINES-1:0][AGE_W-1:0] age_d, age_q;
  cb_pin_t [CB_LINES-1:0] pin_d, pin_q;
  cb_way_t [CB_SETS-1:0] next_way_q;

  // Lookup
  logic [CB_LINES-1:0] line_match;
  cb_set_t set;
  logic [CB_WAYS-1:0] way_hit;
  logic [CB_WAYS-1:0] way_free;
  logic [CB_WAYS-1:0] way_dirty;
  logic [CB_WAYS-1:0] way_victim;
  logic hit;
  logic free_any;
  logic dirty_any;
  cb_way_t hit_way;
  cb_way_t free_way;
  cb_way_t dirty_way;
  cb_line_t hit_line;
  cb_line_t alloc_line;
  cb_line_t evict_line;
  logic lookup_fire;
  logic lookup_wait;
  logic wait_q;
  logic alloc;
  logic evict;
  logic evict_push;

  // Flush
  logic [CB_LINES-1:0] flush_candidate;
  logic flush_any;
  cb_line_t flush_line;
  logic flush_mark;
  logic flush_push;

  // Early writeback of a full set
  logic clean_pending_q;
  cb_set_t clean_set_q;
  logic [CB_WAYS-1:0] clean_free;
  logic [CB_WAYS-1:0] clean_dirty;
  logic [CB_WAYS-1:0] clean_victim;
  cb_way_t clean_way;
  cb_line_t clean_line;
  logic clean_mark;
  logic clean_push;
  logic clean_drop;

  // Invalidate of a carve-out slot
  logic [ROW_W-1:0] inval_rows;
  logic [CB_LINES-1:0] inval_match;
  logic [CB_LINES-1:0] inval_busy;
  logic inval_fire;
  logic inval_hold;

  // Request queue
  sched_req_t [CB_REQ_DEPTH-1:0] req_q;
  logic [REQ_PTR_W-1:0] req_head_q;
  logic [REQ_PTR_W-1:0] req_tail_q;
  logic [REQ_COUNT_W-1:0] req_count_q;
  logic req_space;
  logic req_push;
  logic req_pop;
  sched_req_t req_new;

  // Pins and delayed unpins
  logic [CB_FILL_LAG-1:0][CB_UNPIN_PORTS-1:0] unpin_valid_q;
  cb_line_t [CB_FILL_LAG-1:0][CB_UNPIN_PORTS-1:0] unpin_line_q;
  logic [CB_UNPIN_PORTS-1:0] release_valid;
  cb_line_t [CB_UNPIN_PORTS-1:0] release_line;

  // Fill and access
  logic fill_lands;
  cb_flags_t fill_flags;
  logic [CB_POISON_COPIES-1:0] fill_copies;
  cb_banks_t write_banks;
  cb_column_t write_column;
  logic access_read;
  logic held_d, held_q;
  cb_slot_t read_slot_q;
  slot_class_t read_class_q;
  slot_class_t wb_class_q;
  cb_column_t read_column;
  cb_flags_t read_flags;
  cb_column_t wb_column;
  cb_flags_t wb_flags;
  cb_flags_t wb_slots;
  cb_banks_t wb_invert;
  cb_column_t wb_out;
  logic array_busy;

  // Compare every line with the address while the set index is still being folded, to keep the tag compare
  // off the set-select path
  always_comb begin
    for (int unsigned line = 0; line < CB_LINES; line++) begin
      line_match[line] = valid_q[line] && tag_q[line] == lookup_addr_i;
    end
  end

  // Check the ways of the set
  assign set = cb_set(lookup_addr_i);

  always_comb begin
    for (int unsigned way = 0; way < CB_WAYS; way++) begin
      automatic cb_line_t line = cb_line(set, cb_way_t'(way));
      way_hit[way] = line_match[line];
      way_free[way] = !valid_q[line] || (!dirty_q[line] && pin_q[line] == '0 && fill_q[line] == CB_FILL_HELD);
      way_dirty[way] = valid_q[line] && dirty_q[line] && pin_q[line] == '0 && fill_q[line] == CB_FILL_HELD &&
          !victim_q[line];
      way_victim[way] = valid_q[line] && victim_q[line];
    end
  end

  // Pick the hit way, and the free or dirty way from the set's round-robin pointer
  always_comb begin
    hit_way = '0;
    for (int way = CB_WAYS - 1; way >= 0; way--) begin
      if (way_hit[way]) hit_way = cb_way_t'(way);
    end
    free_way  = '0;
    dirty_way = '0;
    for (int step = CB_WAYS - 1; step >= 0; step--) begin
      automatic cb_way_t way = next_way_q[set] + cb_way_t'(step);
      if (way_free[way]) free_way = way;
      if (way_dirty[way]) dirty_way = way;
    end
  end

  assign hit = |way_hit;
  assign free_any = |way_free;
  assign dirty_any = |way_dirty;
  assign hit_line = cb_line(set, hit_way);
  assign alloc_line = cb_line(set, free_way);
  assign evict_line = cb_line(set, dirty_way);

  // A miss takes a free way, or writes back a dirty way and waits until the writeback has read it. Ready and
  // line pass through the tag compare in the same cycle, so the lookup address must come from a flop.
  assign lookup_ready_o = (hit || (free_any && req_space)) && !inval_fire && !inval_hold;
  assign lookup_fire = lookup_valid_i && lookup_ready_o;
  assign alloc = lookup_fire && !hit;
  assign evict = lookup_valid_i && !hit && !free_any && !(|way_victim) && dirty_any && req_space &&
      !inval_fire && !inval_hold;
  assign lookup_line_o = cb_line(set, hit ? hit_way : free_way);
  assign lookup_hit_o = hit;

  // Tell the scheduler that a lookup waits for a victim's writeback, so that the writeback forces a turn to
  // writes. The flag is registered to keep the tag compare off the scheduler's direction logic.
  assign lookup_wait = lookup_valid_i && !hit && !free_any && !inval_hold && ((|way_victim) || evict);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wait_q <= 1'b0;
    else wait_q <= lookup_wait;
  end

  assign wb_wait_o = wait_q;

  // Drop the lines of a returned or reassigned slot once none of them is pinned, filling or queued for a
  // writeback. Their dirty columns are dropped, because the slot no longer holds a region's check bits.
  // Lookups of the slot are held meanwhile, so that traffic still on the slot cannot keep a line pinned.
  always_comb begin
    unique case (inval_class_i)
      2'd1: inval_rows = ROW_W'(4);
      2'd2: inval_rows = ROW_W'(8);
      default: inval_rows = ROW_W'(16);
    endcase
    for (int unsigned line = 0; line < CB_LINES; line++) begin
      inval_match[line] = valid_q[line] && (tag_q[line].row - inval_row_i) < inval_rows;
      inval_busy[line]  = pin_q[line] != '0 || fill_q[line] != CB_FILL_HELD || wb_queued_q[line];
    end
  end

  assign inval_ready_o = !(|(inval_match & inval_busy));
  assign inval_fire = inval_valid_i && inval_ready_o;
  assign inval_hold = inval_valid_i && (lookup_addr_i.row - inval_row_i) < inval_rows;

  // Request a second writeback only when none is queued, or the queued one reads the line now
  assign evict_push = evict && (!wb_queued_q[evict_line] || (wb_read_valid_i && wb_read_line_i == evict_line));

  // Write back the dirty lines while the flush is requested, one per cycle, when the lookup requests
  // nothing. One queue entry stays free, so that a lookup arriving during the flush can still queue its fill.
  always_comb begin
    for (int unsigned line = 0; line < CB_LINES; line++) begin
      flush_candidate[line] = valid_q[line] && dirty_q[line] && !victim_q[line] && pin_q[line] == '0 &&
          fill_q[line] == CB_FILL_HELD;
    end
    flush_line = '0;
    for (int line = CB_LINES - 1; line >= 0; line--) begin
      if (flush_candidate[line]) flush_line = cb_line_t'(line);
    end
  end

  assign flush_any = |flush_candidate;
  assign flush_mark = flush_i && flush_any && !alloc && !evict && !inval_fire &&
      req_count_q < REQ_COUNT_W'(CB_REQ_DEPTH - 1) && !(lookup_fire && hit && hit_line == flush_line);
  assign flush_push = flush_mark &&
      (!wb_queued_q[flush_line] || (wb_read_valid_i && wb_read_line_i == flush_line));

  // Write back a dirty way of a set whose last free way was just taken, so that its next miss finds a clean
  // way. One fill entry stays free for the lookup.
  always_comb begin
    for (int unsigned way = 0; way < CB_WAYS; way++) begin
      automatic cb_line_t line = cb_line(clean_set_q, cb_way_t'(way));
      clean_free[way] = !valid_q[line] ||
          (!dirty_q[line] && pin_q[line] == '0 && fill_q[line] == CB_FILL_HELD);
      clean_dirty[way] = valid_q[line] && dirty_q[line] && pin_q[line] == '0 &&
          fill_q[line] == CB_FILL_HELD && !victim_q[line];
      clean_victim[way] = valid_q[line] && victim_q[line];
    end
    clean_way = '0;
    for (int step = CB_WAYS - 1; step >= 0; step--) begin
      automatic cb_way_t way = next_way_q[clean_set_q] + cb_way_t'(step);
      if (clean_dirty[way]) clean_way = way;
    end
  end

  assign clean_line = cb_line(clean_set_q, clean_way);
  assign clean_drop = clean_pending_q && (|clean_free || |clean_victim || !(|clean_dirty));
  assign clean_mark = clean_pending_q && !clean_drop && !alloc && !evict && !flush_mark && !inval_fire &&
      req_count_q < REQ_COUNT_W'(CB_REQ_DEPTH - 1) && !(lookup_fire && hit && hit_line == clean_line);
  assign clean_push = clean_mark &&
      (!wb_queued_q[clean_line] || (wb_read_valid_i && wb_read_line_i == clean_line));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clean_pending_q <= 1'b0;
      clean_set_q <= '0;
    end else if (alloc && (way_free & (way_free - 1'b1)) == '0) begin
      clean_pending_q <= 1'b1;
      clean_set_q <= set;
    end else if (clean_mark || clean_drop) begin
      clean_pending_q <= 1'b0;
    end
  end

  // Queue fills and writebacks for the scheduler's reserved entries
  always_comb begin
    req_new = '0;
    req_new.profile = CCOL_PROFILE;
    req_new.new_profile = CCOL_PROFILE;
    if (alloc && !lookup_nofill_i) begin
      req_new.kind = REQ_CB_FILL;
      req_new.addr = lookup_addr_i;
      req_new.tag  = TAG_W'(alloc_line);
    end else if (evict) begin
      req_new.kind = REQ_CB_WB;
      req_new.addr = tag_q[evict_line];
      req_new.tag  = TAG_W'(evict_line);
    end else if (flush_mark) begin
      req_new.kind = REQ_CB_WB;
      req_new.addr = tag_q[flush_line];
      req_new.tag  = TAG_W'(flush_line);
    end else begin
      req_new.kind = REQ_CB_WB;
      req_new.addr = tag_q[clean_line];
      req_new.tag  = TAG_W'(clean_line);
    end
  end

  assign req_space = req_count_q < REQ_COUNT_W'(CB_REQ_DEPTH);
  assign req_push = (alloc && !lookup_nofill_i) || evict_push || flush_push || clean_push;
  assign req_pop = cb_req_valid_o && cb_req_ready_i;
  assign cb_req_valid_o = req_count_q != '0;
  assign cb_req_o = req_q[req_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_head_q  <= '0;
      req_tail_q  <= '0;
      req_count_q <= '0;
    end else begin
      if (req_push) req_tail_q <= req_tail_q + 1'b1;
      if (req_pop) req_head_q <= req_head_q + 1'b1;
      req_count_q <= req_count_q + REQ_COUNT_W'(req_push) - REQ_COUNT_W'(req_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_push) req_q[req_tail_q] <= req_new;
  end

  // Delay unpins until the user's last slot write has reached the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpin_valid_q <= '0;
    end else begin
      unpin_valid_q[0] <= unpin_valid_i;
      for (int unsigned stage = 1; stage < CB_FILL_LAG; stage++) begin
        unpin_valid_q[stage] <= unpin_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    unpin_line_q[0] <= unpin_line_i;
    for (int unsigned stage = 1; stage < CB_FILL_LAG; stage++) begin
      unpin_line_q[stage] <= unpin_line_q[stage-1];
    end
  end

  assign release_valid = unpin_valid_q[CB_FILL_LAG-1];
  assign release_line = unpin_line_q[CB_FILL_LAG-1];

  // Drop a first uncorrectable fill for its repeat, and poison every slot on a second one
  assign fill_lands = fill_valid_i && !(fill_ue_i && !fill_retry_i);

  for (genvar copy = 0; copy < CB_POISON_COPIES; copy++) begin : g_copy
    assign fill_copies[copy] = fill_data_i[CB_POISON_BIT[copy]];
  end

  always_comb begin
    fill_flags = '0;
    if (fill_ue_i) fill_flags = '1;
    else if (class_q[fill_line_i] == 2'd3)
      fill_flags[0] = (fill_copies[0] && fill_copies[1]) ||
        (fill_copies[0] && fill_copies[2]) || (fill_copies[1] && fill_copies[2]);
  end

  // Update the line state
  always_comb begin
    valid_d = valid_q;
    dirty_d = dirty_q;
    victim_d = victim_q;
    wb_queued_d = wb_queued_q;
    fill_d = fill_q;
    age_d = age_q;
    pin_d = pin_q;

    for (int unsigned line = 0; line < CB_LINES; line++) begin
      if (fill_q[line] == CB_FILL_ISSUED && age_q[line] != AGE_W'(CB_FILL_LAG - 1))
        age_d[line] = age_q[line] + 1'b1;
    end

    // Clean a victim when its writeback reads it, unless a lookup reclaims it in this cycle
    if (wb_read_valid_i) begin
      wb_queued_d[wb_read_line_i] = 1'b0;
      if (victim_q[wb_read_line_i] && !(lookup_fire && hit && hit_line == wb_read_line_i)) begin
        dirty_d[wb_read_line_i]  = 1'b0;
        victim_d[wb_read_line_i] = 1'b0;
      end
    end

    if (fill_issue_valid_i) begin
      fill_d[fill_issue_line_i] = CB_FILL_ISSUED;
      age_d[fill_issue_line_i]  = '0;
    end

    if (fill_valid_i) fill_d[fill_line_i] = fill_lands ? CB_FILL_HELD : CB_FILL_QUEUED;

    if (access_valid_i && access_write_i) dirty_d[access_line_i] = 1'b1;

    if (evict) begin
      victim_d[evict_line] = 1'b1;
      if (evict_push) wb_queued_d[evict_line] = 1'b1;
    end

    if (flush_mark) begin
      victim_d[flush_line] = 1'b1;
      if (flush_push) wb_queued_d[flush_line] = 1'b1;
    end

    if (clean_mark) begin
      victim_d[clean_line] = 1'b1;
      if (clean_push) wb_queued_d[clean_line] = 1'b1;
    end

    if (lookup_fire && hit) victim_d[hit_line] = 1'b0;

    if (inval_fire) begin
      valid_d  = valid_d & ~inval_match;
      dirty_d  = dirty_d & ~inval_match;
      victim_d = victim_d & ~inval_match;
    end

    // A migration's first write to a new column allocates it without a fill, because no slot of the
    // column has been written yet. The other slots keep what the way held until their lines migrate.
    if (alloc) begin
      valid_d[alloc_line]  = 1'b1;
      dirty_d[alloc_line]  = 1'b0;
      victim_d[alloc_line] = 1'b0;
      fill_d[alloc_line]   = lookup_nofill_i ? CB_FILL_HELD : CB_FILL_QUEUED;
    end

    for (int unsigned line = 0; line < CB_LINES; line++) begin
      automatic cb_pin_t released = '0;
      for (int unsigned port = 0; port < CB_UNPIN_PORTS; port++) begin
        if (release_valid[port] && release_line[port] == cb_line_t'(line))
          released = released + 1'b1;
      end
      pin_d[line] = pin_q[line] + cb_pin_t'(lookup_fire && lookup_line_o == cb_line_t'(line)) - released;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      dirty_q <= '0;
      victim_q <= '0;
      wb_queued_q <= '0;
      fill_q <= {CB_LINES{CB_FILL_HELD}};
      age_q <= '0;
      pin_q <= '0;
      next_way_q <= '0;
    end else begin
      valid_q <= valid_d;
      dirty_q <= dirty_d;
      victim_q <= victim_d;
      wb_queued_q <= wb_queued_d;
      fill_q <= fill_d;
      age_q <= age_d;
      pin_q <= pin_d;
      if (alloc) next_way_q[set] <= free_way + 1'b1;
      else if (evict) next_way_q[set] <= dirty_way + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      tag_q[alloc_line]   <= lookup_addr_i;
      class_q[alloc_line] <= lookup_class_i;
    end
  end

  // Tell the scheduler when a line's users may issue
  always_comb begin
    for (int unsigned line = 0; line < CB_LINES; line++) begin
      write_ok_o[line] = valid_q[line] && fill_q[line] == CB_FILL_HELD;
      read_ok_o[line] = valid_q[line] && (fill_q[line] == CB_FILL_HELD ||
          (fill_q[line] == CB_FILL_ISSUED && age_q[line] == AGE_W'(CB_FILL_LAG - 1)));
    end
  end

  // Place slot writes in the line's banks
  assign write_banks  = cb_slot_banks(class_q[access_line_i], access_slot_i);
  assign write_column = cb_place(class_q[access_line_i], access_wdata_i);
  assign access_read  = access_valid_i && !access_write_i;

  lk_cbcache_array u_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .read_valid_i  (access_read),
      .read_line_i   (access_line_i),
      .read_data_o   (read_column),
      .read_flags_o  (read_flags),
      .wb_valid_i    (wb_read_valid_i),
      .wb_line_i     (wb_read_line_i),
      .wb_data_o     (wb_column),
      .wb_flags_o    (wb_flags),
      .write_valid_i (access_valid_i && access_write_i),
      .write_line_i  (access_line_i),
      .write_slot_i  (access_slot_i),
      .write_banks_i (write_banks),
      .write_poison_i(access_poison_i),
      .write_data_i  (write_column),
      .fill_valid_i  (fill_lands),
      .fill_line_i   (fill_line_i),
      .fill_flags_i  (fill_flags),
      .fill_data_i   (cb_column_t'(fill_data_i)),
      .busy_o        (array_busy)
  );

  // Return the slot a cycle after its read
  assign held_d = fill_q[access_line_i] == CB_FILL_HELD || (fill_lands && fill_line_i == access_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= 1'b0;
    else held_q <= access_read && held_d;
  end

  always_ff @(posedge clk_i) begin
    read_slot_q  <= access_slot_i;
    read_class_q <= class_q[access_line_i];
    wb_class_q   <= class_q[wb_read_line_i];
  end

  assign access_held_o = held_q;
  assign access_rdata_o = cb_extract(read_class_q, read_slot_q, read_column);
  assign access_poison_o = read_flags[read_slot_q];

  // Invert the banks of poisoned slots
  assign wb_slots = cb_class_slots(wb_class_q);

  always_comb begin
    wb_invert = '0;
    for (int unsigned slot = 0; slot < CB_COL_SLOTS; slot++) begin
      if (wb_flags[slot] && wb_slots[slot])
        wb_invert |= cb_slot_banks(wb_class_q, cb_slot_t'(slot));
    end
  end

  // Write back with good check bits, and a class-3 column's flag in voted copies
  always_comb begin
    for (int unsigned bank = 0; bank < CB_BANKS; bank++) begin
      wb_out[bank] = wb_invert[bank] ? ~wb_column[bank] : wb_column[bank];
    end
    if (wb_class_q == 2'd3) begin
      wb_out[CB_BANKS-1] = '0;
      for (int unsigned copy = 0; copy < CB_POISON_COPIES; copy++) begin
        wb_out[CB_POISON_BIT[copy]/CB_BANK_W][CB_POISON_BIT[copy]%CB_BANK_W] = wb_flags[0];
      end
    end
  end

  assign wb_read_data_o = CCOL_PAYLOAD_W'(wb_out);

  // Report the safe-point state
  always_comb begin
    idle_o = req_count_q == '0 && !array_busy && !(|unpin_valid_q);
    for (int unsigned line = 0; line < CB_LINES; line++) begin
      if (pin_q[line] != '0 || wb_queued_q[line] || fill_q[line] != CB_FILL_HELD) idle_o = 1'b0;
    end
  end

  // Report a clean cache, also outside a flush. A slot write of a pinned user can make it dirty again.
  assign flush_done_o = !(|(valid_q & dirty_q)) && !(|wb_queued_q);

`ifndef SYNTHESIS
  cb_flags_t access_slots;

  assign access_slots = cb_class_slots(class_q[access_line_i]);

  // Handshakes
  `LK_ASSERT(LookupHeld, lookup_valid_i && !lookup_ready_o |=> lookup_valid_i)
  `LK_ASSERT(LookupAddrStable, lookup_valid_i && !lookup_ready_o |=> $stable(lookup_addr_i))
  `LK_ASSERT(LookupClass, lookup_valid_i |-> lookup_class_i != 2'd0)
  `LK_ASSERT(LookupClassMatch, lookup_valid_i && hit |-> class_q[hit_line] == lookup_class_i)
  `LK_ASSERT(InvalHeld, inval_valid_i && !inval_ready_o |=> inval_valid_i && $stable(inval_row_i))
  `LK_ASSERT(ReqNoOverflow, req_push |-> req_space)
  `LK_ASSERT(ReqStable, cb_req_valid_o && !cb_req_ready_i |=> cb_req_valid_o && $stable(cb_req_o))
  `LK_ASSERT_KNOWN(LookupReadyKnown, lookup_ready_o)
  `LK_ASSERT_KNOWN(ReqValidKnown, cb_req_valid_o)

  // Pins
  `LK_ASSERT(PinNoOverflow, lookup_fire |-> pin_q[lookup_line_o] != cb_pin_t'(CB_PIN_MAX))
  `LK_ASSERT(AccessPinned, access_valid_i |-> valid_q[access_line_i] && pin_q[access_line_i] != '0)
  `LK_ASSERT(AccessSlot, access_valid_i |-> access_slots[access_slot_i])
  `LK_ASSERT(WriteHeld, access_valid_i && access_write_i |-> fill_q[access_line_i] == CB_FILL_HELD)
  for (genvar port = 0; port < CB_UNPIN_PORTS; port++) begin : g_unpin_check
    `LK_ASSERT(
        UnpinPinned,
        unpin_valid_i[port] |-> valid_q[unpin_line_i[port]] && pin_q[unpin_line_i[port]] != '0)
  end

  for (genvar line = 0; line < CB_LINES; line++) begin : g_line_check
    cb_pin_t releases;
    always_comb begin
      releases = '0;
      for (int unsigned port = 0; port < CB_UNPIN_PORTS; port++) begin
        releases = releases + cb_pin_t'(release_valid[port] && release_line[port] == cb_line_t'(line));
      end
    end
    `LK_ASSERT(PinNoUnderflow, pin_q[line] >= releases)
    `LK_ASSERT(VictimUnpinned,
               victim_q[line] |-> pin_q[line] == '0 && dirty_q[line] && valid_q[line])
    `LK_ASSERT(WritebackDirty, wb_queued_q[line] |-> dirty_q[line] && valid_q[line])
    `LK_ASSERT(VictimQueued, victim_q[line] |-> wb_queued_q[line])
    `LK_ASSERT(FillPinned, valid_q[line] && fill_q[line] != CB_FILL_HELD |-> pin_q[line] != '0)
  end

  // Fills and writebacks
  `LK_ASSERT(
      FillIssueQueued,
      fill_issue_valid_i |-> valid_q[fill_issue_line_i] && fill_q[fill_issue_line_i] == CB_FILL_QUEUED)
  `LK_ASSERT(FillExpected,
             fill_valid_i |-> valid_q[fill_line_i] && fill_q[fill_line_i] == CB_FILL_ISSUED)
  `LK_ASSERT(OneFillPerLine, alloc |-> !valid_q[alloc_line] || fill_q[alloc_line] == CB_FILL_HELD)
  `LK_ASSERT(WritebackExpected, wb_read_valid_i |-> wb_queued_q[wb_read_line_i])

  // Tags
  for (genvar set_index = 0; set_index < CB_SETS; set_index++) begin : g_set_check
    for (genvar first = 0; first < CB_WAYS; first++) begin : g_first
      for (genvar second = first + 1; second < CB_WAYS; second++) begin : g_second
        localparam int unsigned LineA = set_index * CB_WAYS + first;
        localparam int unsigned LineB = set_index * CB_WAYS + second;
        `LK_ASSERT(UniqueTag, !(valid_q[LineA] && valid_q[LineB] && tag_q[LineA] == tag_q[LineB]))
      end
    end
  end
`endif
endmodule
