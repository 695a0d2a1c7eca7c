// Read and write direction, oldest entry
module lk_sched_dir
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic   [            5:0] wr_high_i,
    input  logic   [            5:0] wr_low_i,
    // Reads the rank, age, kind and bank fields of the entries
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t [SCHED_DEPTH-1:0] entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [SCHED_DEPTH-1:0] write_ready_i,
    input  logic   [SCHED_DEPTH-1:0] read_ready_i,
    input  logic                     wb_wait_i,
    output logic                     urgent_o,
    output logic   [    ENTRY_W-1:0] urgent_idx_o,
    output bank_t                    urgent_bank_o,
    output logic                     write_mode_o
);
  `include "lk_assert.svh"

  localparam int unsigned CNT_W = ENTRY_W + 1;

  logic [SCHED_DEPTH-1:0] rank0, rank1, rank2, head;
  head_t head_d, head_q;
  logic [CNT_W-1:0] host_writes_d, host_writes_q;
  logic writes_d, writes_q;
  logic reads_d, reads_q;
  logic blocking_d, blocking_q;
  logic force_write, urgent_write, urgent_read;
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

  // A head that waits for its check column is not urgent. Blocking its bank would also stop the fills
  // queued there, and with them the entry that its own fill needs.
  always_comb begin
    head_d = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      if (head[i]) begin
        head_d.valid = 1'b1;
        head_d.idx = ENTRY_W'(i);
        head_d.bank = bank_of(entry_i[i].addr);
        head_d.urgent      = entry_i[i].aged
            && ((entry_i[i].phase == PH_READ && entry_i[i].ccol_read_ok)
            || (entry_i[i].phase == PH_WRITE && entry_i[i].ccol_write_ok));
        head_d.write_ready = write_ready_i[i];
        head_d.read_ready = read_ready_i[i];
      end
    end
  end

  // Count writes that could issue now, leaving out those that an urgent head holds back from forcing.
  // While a cache lookup waits for a victim, every issuable writeback forces the turn like a write that a
  // read waits on.
  always_comb begin
    host_writes_d = '0;
    blocking_d    = 1'b0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      logic held;
      logic waited;
      held = head_q.urgent && head_q.bank == bank_of(entry_i[i].addr) && head_q.idx != ENTRY_W'(i);
      waited = entry_i[i].blocking || (wb_wait_i && entry_i[i].kind == REQ_CB_WB);
      host_writes_d = host_writes_d + CNT_W'(write_ready_i[i] && kind_host(entry_i[i].kind));
      blocking_d = blocking_d | (write_ready_i[i] && waited && !held);
    end
    writes_d = |write_ready_i;
    reads_d  = |read_ready_i;
  end

  // An urgent write or a write that a read waits on turns to writes, an urgent read turns back, and
  // the watermarks decide otherwise. The forced turn goes ahead of an urgent read, because the forcing
  // write lies outside the urgent bank and the urgent read is served once it has issued.
  assign urgent_write = head_q.urgent && head_q.write_ready;
  assign urgent_read  = head_q.urgent && head_q.read_ready;
  assign force_write  = urgent_write || blocking_q;

  always_comb begin
    mode_d = mode_q;
    if (!mode_q) begin
      if (writes_q && (force_write || (!urgent_read && (!reads_q
          || host_writes_q >= CNT_W'(wr_high_i))))) begin
        mode_d = 1'b1;
      end
    end else begin
      if (!writes_q || (!force_write && (urgent_read
          || (reads_q && host_writes_q <= CNT_W'(wr_low_i))))) begin
        mode_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      host_writes_q <= '0;
      writes_q      <= 1'b0;
      reads_q       <= 1'b0;
      blocking_q    <= 1'b0;
      mode_q        <= 1'b0;
    end else begin
      head_q        <= head_d;
      host_writes_q <= host_writes_d;
      writes_q      <= writes_d;
      reads_q       <= reads_d;
      blocking_q    <= blocking_d;
      mode_q        <= mode_d;
    end
  end

  assign urgent_o = head_q.valid && head_q.urgent;
  assign urgent_idx_o = head_q.idx;
  assign urgent_bank_o = head_q.bank;
  assign write_mode_o = mode_d;

  `LK_ASSERT(OneHead, $onehot0(head))
endmodule
