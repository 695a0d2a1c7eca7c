// Bank relations of queue entries
module lk_sched_rel
  import lk_pkg::*;
  import lk_sched_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        alloc_i,
    input  logic     [    ENTRY_W-1:0]                  alloc_idx_i,
    // Read only for their bank fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  pc_addr_t                                    alloc_addr_i,
    input  entry_t   [SCHED_DEPTH-1:0]                  entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [SCHED_DEPTH-1:0]                  alloc_bank_eq_o,
    output logic     [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] same_sid_o,
    output logic     [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] same_group_o,
    output logic     [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] same_bank_o
);
  `include "lk_assert.svh"

  // Only pairs i < j are kept
  rel_e [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] rel_d, rel_q;
  rel_e [SCHED_DEPTH-1:0] rel_new;
  logic [SCHED_DEPTH-1:0] alloc_at;

  // Compare the new entry with every entry
  always_comb begin
    for (int j = 0; j < SCHED_DEPTH; j++) begin
      logic sid_eq, group_eq, bank_eq;
      sid_eq             = entry_i[j].addr.sid == alloc_addr_i.sid;
      group_eq           = sid_eq && entry_i[j].addr.bg == alloc_addr_i.bg;
      bank_eq            = group_eq && entry_i[j].addr.ba == alloc_addr_i.ba;
      alloc_bank_eq_o[j] = bank_eq;
      if (bank_eq) rel_new[j] = REL_BANK;
      else if (group_eq) rel_new[j] = REL_GROUP;
      else if (sid_eq) rel_new[j] = REL_SID;
      else rel_new[j] = REL_NONE;
      alloc_at[j] = alloc_i && alloc_idx_i == ENTRY_W'(j);
    end
  end

  // Write the row and column of the new entry
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_pair
    always_comb begin
      rel_d[i] = rel_q[i];
      for (int j = 0; j < SCHED_DEPTH; j++) begin
        if (i >= j) rel_d[i][j] = REL_NONE;
        else if (alloc_at[i]) rel_d[i][j] = rel_new[j];
        else if (alloc_at[j]) rel_d[i][j] = rel_new[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rel_q <= '0;
    else rel_q <= rel_d;
  end

  // Expand to the full matrices, without the diagonal
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_out
    for (genvar j = 0; j < SCHED_DEPTH; j++) begin : g_with
      rel_e rel;
      if (i < j) begin : g_upper
        assign rel = rel_q[i][j];
      end else if (i > j) begin : g_lower
        assign rel = rel_q[j][i];
      end else begin : g_self
        assign rel = REL_NONE;
      end
      assign same_sid_o[i][j]   = rel != REL_NONE;
      assign same_group_o[i][j] = rel inside {REL_GROUP, REL_BANK};
      assign same_bank_o[i][j]  = rel == REL_BANK;
    end
  end

`ifndef SYNTHESIS
  // Check the row and column written by the previous allocation against the addresses
  logic               check_q;
  logic [ENTRY_W-1:0] check_idx_q;
  logic               rel_match;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_q     <= 1'b0;
      check_idx_q <= '0;
    end else begin
      check_q     <= alloc_i;
      check_idx_q <= alloc_idx_i;
    end
  end

  always_comb begin
    pc_addr_t addr;
    addr = entry_i[check_idx_q].addr;
    rel_match = 1'b1;
    for (int j = 0; j < SCHED_DEPTH; j++) begin
      logic sid_eq, group_eq, bank_eq, both;
      both = check_q && entry_i[j].valid && ENTRY_W'(j) != check_idx_q;
      sid_eq = entry_i[j].addr.sid == addr.sid;
      group_eq = group_of(entry_i[j].addr) == group_of(addr);
      bank_eq = bank_of(entry_i[j].addr) == bank_of(addr);
      if (both && (same_sid_o[check_idx_q][j] != sid_eq || same_group_o[check_idx_q][j] != group_eq
          || same_bank_o[check_idx_q][j] != bank_eq || same_bank_o[j][check_idx_q] != bank_eq)) begin
        rel_match = 1'b0;
      end
    end
  end
`endif

  `LK_ASSERT(OneAlloc, $onehot0(alloc_at))
  `LK_ASSERT(RelMatch, rel_match)
endmodule
