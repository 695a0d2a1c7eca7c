// Read and write direction, oldest entry
module lk_sched_dir
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic   [            5:0]                  wr_high_i,
    input  logic   [            5:0]                  wr_low_i,
    // Reads the rank, age, kind, state and bank fields of the entries
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t [SCHED_DEPTH-1:0]                  entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] older_i,
    input  logic   [SCHED_DEPTH-1:0]                  write_ready_i,
    input  logic   [SCHED_DEPTH-1:0]                  read_ready_i,
    input  logic   [SCHED_DEPTH-1:0]                  maint_block_i,
    input  logic                                      wb_wait_i,
    output logic                                      urgent_o,
    output logic   [    ENTRY_W-1:0]                  urgent_idx_o,
    output logic   [    ENTRY_W-1:0]                  urgent_rank_o,
    output bank_t                                     urgent_bank_o,
    output logic                                      write_mode_o
);
  `include "lk_assert.svh"

  localparam int unsigned CNT_W = ENTRY_W + 1;
  localparam int unsigned SHARE_W = 8;
  localparam int unsigned WRITE_SHARE_W = 5;

  // Form an entry's readiness as lk_sched_select does
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic write_ready_of(input entry_t entry);
    return entry.valid && entry.resolved && !entry.waits && entry.phase == PH_WRITE
        && (!kind_wds(entry.kind) || entry.data_ready) && !entry.fwd_pending && entry.ccol_write_ok;
  endfunction

  function automatic logic read_ready_of(input entry_t entry);
    return entry.valid && entry.resolved && !entry.waits && entry.phase == PH_READ
        && entry.ccol_read_ok && !kind_any_dir(entry.kind);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [SCHED_DEPTH-1:0] rank0, rank1, rank2, head;
  logic [SCHED_DEPTH-1:0] cb_open, cb_first;
  logic [ENTRY_W-1:0] cb_first_idx;
  logic head_waits;
  logic stand_valid_d, stand_valid_q;
  logic [ENTRY_W-1:0] stand_idx_d, stand_idx_q;
  // Reads the state and bank fields of the oldest entry and of the stand-in
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t oldest, stand;
  /* verilator lint_on UNUSEDSIGNAL */
  head_t head_d, head_q;
  logic [CNT_W-1:0] host_writes_d, host_writes_q;
  logic writes_d, writes_q;
  logic reads_d, reads_q;
  logic blocking_d, blocking_q;
  logic maint_write_d, maint_write_q;
  logic maint_read_d, maint_read_q;
  logic migrate_open_d, migrate_open_q;
  logic force_write, force_maint, urgent_write, urgent_read;
  logic [SHARE_W-1:0] share_d, share_q;
  logic read_share, force_turn;
  logic mode_d, mode_q;

  // Find the oldest entry; ranks lag completions by one cycle, so it holds rank 0, 1 or 2
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      rank0[i] = entry_i[i].valid && entry_i[i].rank == ENTRY_W'(0);
      rank1[i] = entry_i[i].valid && entry_i[i].rank == ENTRY_W'(1);
      rank2[i] = entry_i[i].valid && entry_i[i].rank == ENTRY_W'(2);
    end
    if (|rank0) head = rank0;
    else if (|rank1) head = rank1;
    else head = rank2;
  end

  // Note a head past its cap whose next column waits for its check column
  always_comb begin
    head_waits = 1'b0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      if (head[i]) begin
        head_waits = entry_i[i].aged
            && ((entry_i[i].phase == PH_READ && !entry_i[i].ccol_read_ok)
            || (entry_i[i].phase == PH_WRITE && !entry_i[i].ccol_write_ok));
      end
    end
  end

  // Find the oldest fill or writeback that still needs its column
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      cb_open[i] = entry_i[i].valid && kind_cb(entry_i[i].kind) && entry_i[i].resolved &&
          (entry_i[i].phase == PH_READ || entry_i[i].phase == PH_WRITE);
    end
    cb_first_idx = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      cb_first[i]  = cb_open[i] && !(|(cb_open & older_i[i]));
      cb_first_idx = cb_first_idx | (ENTRY_W'(i) & {ENTRY_W{cb_first[i]}});
    end
  end

  // A head that waits for its check column is not urgent itself, because blocking its bank would also stop
  // the fills queued there. The oldest fill or writeback stands in for it instead, and the stand-in moves
  // one step per cycle to the entry that it waits on, so that an urgent entry never waits on an entry of
  // its own bank that it holds back. A stand-in is kept until it leaves the queue.
  assign stand = entry_i[stand_idx_q];

  always_comb begin
    stand_valid_d = 1'b0;
    stand_idx_d   = cb_first_idx;
    if (head_waits && stand_valid_q && stand.valid) begin
      stand_valid_d = 1'b1;
      stand_idx_d   = stand.waits ? stand.dep : stand_idx_q;
    end else if (head_waits) begin
      stand_valid_d = |cb_first;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stand_valid_q <= 1'b0;
      stand_idx_q   <= '0;
    end else begin
      stand_valid_q <= stand_valid_d;
      stand_idx_q   <= stand_idx_d;
    end
  end

  // Pick the urgent entry. A stand-in held back by an urgent maintenance read of its bank gives up its
  // urgency, because that read is older and would otherwise wait for it. Readiness is formed from the
  // selected entry's own registers rather than selected from the ready nets, to keep load off those nets.
  always_comb begin
    head_d = '0;
    oldest = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      if (head[i]) begin
        head_d.valid = 1'b1;
        head_d.idx = ENTRY_W'(i);
        oldest = entry_i[i];
      end
    end
    if (head_d.valid) begin
      head_d.bank = bank_of(oldest.addr);
      head_d.urgent      = oldest.aged
          && ((oldest.phase == PH_READ && oldest.ccol_read_ok)
          || (oldest.phase == PH_WRITE && oldest.ccol_write_ok));
      head_d.write_ready = write_ready_of(oldest);
      head_d.read_ready = read_ready_of(oldest);
    end
    if (head_waits && stand_valid_q) begin
      head_d.valid = stand.valid;
      head_d.idx = stand_idx_q;
      head_d.bank = bank_of(stand.addr);
      head_d.urgent = stand.valid && !stand.waits && !maint_block_i[stand_idx_q]
          && ((stand.phase == PH_READ && stand.ccol_read_ok)
          || (stand.phase == PH_WRITE && stand.ccol_write_ok));
      head_d.write_ready = write_ready_of(stand);
      head_d.read_ready = read_ready_of(stand);
    end
  end

  // Count writes that could issue now, leaving out those that an urgent entry holds back from forcing.
  // While a cache lookup waits for a victim, every issuable writeback forces the turn like a write that a
  // read waits on. Maintenance writes past their cap count toward the watermarks beside host writes.
  always_comb begin
    host_writes_d = '0;
    blocking_d    = 1'b0;
    maint_write_d = 1'b0;
    maint_read_d  = 1'b0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      logic held;
      logic waited;
      logic counted;
      held = (head_q.urgent && head_q.bank == bank_of(entry_i[i].addr) &&
              entry_i[i].rank > urgent_rank_o) || maint_block_i[i];
      waited = entry_i[i].blocking || (wb_wait_i && entry_i[i].kind == REQ_CB_WB);
      counted = kind_host(entry_i[i].kind) || entry_i[i].maint_aged;
      host_writes_d = host_writes_d + CNT_W'(write_ready_i[i] && counted);
      blocking_d = blocking_d | (write_ready_i[i] && waited && !held);
      maint_write_d = maint_write_d | (write_ready_i[i] && entry_i[i].maint_aged && !held);
      maint_read_d = maint_read_d | (read_ready_i[i] && entry_i[i].maint_aged && !held);
    end
    writes_d = |write_ready_i;
    reads_d  = |read_ready_i;
  end

  // Find a migration that does not wait on a write, its own or that of an older entry of its line
  always_comb begin
    migrate_open_d = 1'b0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      logic own_read;
      logic read_ahead;
      own_read = entry_i[i].kind == REQ_MIGRATE && !entry_i[i].waits;
      read_ahead = entry_i[i].migrate_dep;
      migrate_open_d = migrate_open_d
          | (entry_i[i].valid && entry_i[i].phase != PH_WRITE && (own_read || read_ahead));
    end
  end

  // An urgent write, a write that a read waits on, or a maintenance write past its cap once every
  // migration waits on a write turns to writes. An urgent read turns back, and the watermarks decide
  // otherwise. Holding the maintenance turn until every migration waits on a write lets one turn serve
  // all of them.
  assign urgent_write = head_q.urgent && head_q.write_ready;
  assign urgent_read  = (head_q.urgent && head_q.read_ready) || maint_read_q;
  assign force_maint  = maint_write_q && !migrate_open_q;
  assign force_write  = urgent_write || blocking_q || force_maint;

  // Give forced turns the first 32 of the cycles in which they and an urgent read wait together, and the
  // read the next 224, so that forcing writes that keep arriving in other banks cannot hold it off. The
  // count holds across gaps between forcing writes and clears once no urgent read waits.
  assign share_d    = urgent_read ? share_q + SHARE_W'(force_write) : '0;
  assign read_share = urgent_read && |share_q[SHARE_W-1:WRITE_SHARE_W];
  assign force_turn = force_write && !read_share;

  always_comb begin
    mode_d = mode_q;
    if (!mode_q) begin
      if (writes_q && (force_turn || (!urgent_read && (!reads_q
          || host_writes_q >= CNT_W'(wr_high_i))))) begin
        mode_d = 1'b1;
      end
    end else begin
      if (!writes_q || (!force_turn && (urgent_read
          || (reads_q && host_writes_q <= CNT_W'(wr_low_i))))) begin
        mode_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      host_writes_q  <= '0;
      writes_q       <= 1'b0;
      reads_q        <= 1'b0;
      blocking_q     <= 1'b0;
      maint_write_q  <= 1'b0;
      maint_read_q   <= 1'b0;
      migrate_open_q <= 1'b0;
      share_q        <= '0;
      mode_q         <= 1'b0;
    end else begin
      head_q         <= head_d;
      host_writes_q  <= host_writes_d;
      writes_q       <= writes_d;
      reads_q        <= reads_d;
      blocking_q     <= blocking_d;
      maint_write_q  <= maint_write_d;
      maint_read_q   <= maint_read_d;
      migrate_open_q <= migrate_open_d;
      share_q        <= share_d;
      mode_q         <= mode_d;
    end
  end

  assign urgent_o = head_q.valid && head_q.urgent;
  assign urgent_idx_o = head_q.idx;
  // Give the urgent entry's rank, so that each entry tells by one compare whether it is younger
  assign urgent_rank_o = entry_i[head_q.idx].rank;
  assign urgent_bank_o = head_q.bank;
  assign write_mode_o = mode_d;

  `LK_ASSERT(OneHead, $onehot0(head))
  `LK_ASSERT(OneFirstRequest, $onehot0(cb_first))
  `LK_ASSERT(UrgentNeverWaits,
             urgent_o |-> !(entry_i[urgent_idx_o].valid && entry_i[urgent_idx_o].waits))
  `LK_ASSERT(ReadShareReads, read_share |-> !mode_d)
  // Check the readiness formed here against the nets of lk_sched_select, which form it the same way
  `LK_ASSERT(HeadReadyMatchesSelect,
             head_d.valid |-> head_d.write_ready == write_ready_i[head_d.idx]
             && head_d.read_ready == read_ready_i[head_d.idx])
endmodule
