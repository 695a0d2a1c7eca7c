// Same-line hazard tracking
module lk_sched_hazard
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        alloc_i,
    input  logic      [    ENTRY_W-1:0] alloc_idx_i,
    input  req_kind_e                   alloc_kind_i,
    input  pc_addr_t                    alloc_addr_i,
    // Reads the line, chain and write fields of the entries
    /* verilator lint_off UNUSEDSIGNAL */
    input  entry_t    [SCHED_DEPTH-1:0] entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  complete_t [            1:0] complete_i,
    input  logic                        buf_valid_i,
    input  logic      [    MERGE_W-1:0] buf_idx_i,
    input  logic                        urgent_i,
    input  logic      [    ENTRY_W-1:0] urgent_idx_i,
    output logic                        resolve_o,
    output logic      [    ENTRY_W-1:0] resolve_idx_o,
    output bank_t                       resolve_bank_o,
    output logic      [SCHED_DEPTH-1:0] target_o,
    output resolve_t                    resolve_info_o
);
  `include "lk_assert.svh"

  logic pend_d, pend_q;
  logic [ENTRY_W-1:0] idx_d, idx_q;
  req_kind_e kind_d, kind_q;
  bank_t bank_q;
  logic [SCHED_DEPTH-1:0] match_d, match_q;
  logic [SCHED_DEPTH-1:0] source_d, source_q;
  logic [SCHED_DEPTH-1:0] dep;
  logic                   dep_any;
  logic                   dep_done;
  logic                   dep_source;
  logic                   dep_data;
  logic [    ENTRY_W-1:0] dep_idx;
  logic [    MERGE_W-1:0] dep_buf;
  logic                   forward;

  // Compare the new line with every entry
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      match_d[i] = entry_i[i].valid && entry_i[i].addr == alloc_addr_i;
    end
  end

  // Note the full writes that the new entry may forward from. The urgent head is left out, because its WR
  // waits for every forward that it owes, and reads of its line arriving faster than they forward would
  // hold its bank for good.
  always_comb begin
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      source_d[i] = entry_i[i].kind == REQ_HOST_WR && !(urgent_i && urgent_idx_i == ENTRY_W'(i));
    end
  end

  assign pend_d = alloc_i;
  assign idx_d  = alloc_idx_i;
  assign kind_d = alloc_kind_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q   <= 1'b0;
      idx_q    <= '0;
      bank_q   <= '0;
      kind_q   <= REQ_HOST_RD;
      match_q  <= '0;
      source_q <= '0;
    end else begin
      pend_q   <= pend_d;
      idx_q    <= idx_d;
      bank_q   <= bank_of(alloc_addr_i);
      kind_q   <= kind_d;
      match_q  <= match_d;
      source_q <= source_d;
    end
  end

  // Find the youngest older entry of the line: the tail of its chain
  always_comb begin
    dep = '0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      dep[i] = match_q[i] && entry_i[i].valid && entry_i[i].tail;
    end
  end

  always_comb begin
    dep_any    = 1'b0;
    dep_idx    = '0;
    dep_buf    = '0;
    dep_source = 1'b0;
    dep_data   = 1'b0;
    for (int i = 0; i < SCHED_DEPTH; i++) begin
      dep_any    = dep_any | dep[i];
      dep_idx    = dep_idx | ({ENTRY_W{dep[i]}} & ENTRY_W'(i));
      dep_buf    = dep_buf | ({MERGE_W{dep[i]}} & entry_i[i].buf_idx);
      dep_source = dep_source | (dep[i] && source_q[i]);
      dep_data   = dep_data | (dep[i] && entry_i[i].data_ready);
    end
  end

  // An entry that completes now no longer holds the new one back
  always_comb begin
    dep_done = 1'b0;
    for (int k = 0; k < 2; k++) begin
      dep_done = dep_done | (complete_i[k].valid && dep[complete_i[k].idx]);
    end
  end

  // Forward a host read from a full-line host write, wait for anything else
  assign forward = dep_any && !dep_done && kind_q == REQ_HOST_RD && dep_source;

  assign resolve_o = pend_q;
  assign resolve_idx_o = idx_q;
  assign resolve_bank_o = bank_q;
  assign target_o = pend_q ? dep : '0;
  assign resolve_info_o = '{
          forward: forward,
          waits: dep_any && !dep_done && !forward,
          read_waits: dep_any && !dep_done && !forward && !kind_write_only(kind_q),
          migrate_waits: dep_any && !dep_done && kind_q == REQ_MIGRATE,
          dep: dep_idx,
          buf_idx: dep_buf,
          data_ready: dep_data || (buf_valid_i && buf_idx_i == dep_buf)
      };

  `LK_ASSERT(OneTail, pend_q |-> $onehot0(dep))
  `LK_ASSERT(NotSelf, pend_q |-> !match_q[idx_q])
endmodule
