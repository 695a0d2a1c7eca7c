// Failing bits of the failing columns
module lk_defect_march_store
  import lk_pkg::*;
  import lk_march_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          clear_i,
    input  logic          valid_i,
    input  column_t       column_i,
    input  column_fails_t fails_i,
    input  logic          emit_i,
    output logic          emit_valid_o,
    output column_t       emit_column_o,
    output column_fails_t emit_fails_o,
    output logic          overflow_o,
    output logic          busy_o
);
  `include "lk_assert.svh"

  // Column tags
  column_t       [FAIL_DEPTH-1:0] tag_q;
  logic          [FAIL_DEPTH-1:0] tag_valid_q;
  logic          [  FAIL_IDX_W:0] used_q;
  logic                           overflow_q;

  // Stage 1: tag compare
  logic                           s1_valid_q;
  column_t                        s1_column_q;
  column_fails_t                  s1_fails_q;
  logic                           s1_any_q;
  logic                           s1_emit_q;
  logic          [FAIL_DEPTH-1:0] s1_match_q;

  // Stage 2: entry read
  logic                           s2_valid_q;
  column_t                        s2_column_q;
  column_fails_t                  s2_fails_q;
  logic                           s2_emit_q;
  logic                           s2_entry_q;
  logic                           s2_new_q;
  fail_idx_t                      s2_idx_q;
  fail_idx_t                      s2_slot_q;

  // Stage 3: merged bits
  logic                           s3_valid_q;
  column_t                        s3_column_q;
  column_fails_t                  s3_fails_q;
  logic                           s3_emit_q;
  logic                           s3_entry_q;
  fail_idx_t                      s3_idx_q;

  logic          [FAIL_DEPTH-1:0] match;
  logic                           hit;
  logic                           follow_next;
  fail_idx_t                      hit_idx;
  logic                           follow;
  logic                           allocate;
  logic                           full;
  fail_idx_t                      idx;
  column_fails_t                  ram_rdata;
  column_fails_t                  old_fails;
  column_fails_t                  merged;

  // Compare the column with every tag
  for (genvar i = 0; i < FAIL_DEPTH; i++) begin : g_match
    assign match[i] = tag_valid_q[i] && (tag_q[i] == column_i);
  end

  // Encode the one-hot match
  always_comb begin
    hit_idx = '0;
    for (int unsigned i = 0; i < FAIL_DEPTH; i++) begin
      if (s1_match_q[i]) hit_idx |= FAIL_IDX_W'(i);
    end
  end

  // Follow the two columns ahead, whose new tags are not yet visible to the compare. A tag is written a
  // cycle after its allocation, so that the 256 tag enables hang off registers and not off the compare.
  assign follow = s2_valid_q && s2_entry_q && (s2_column_q == s1_column_q);
  assign follow_next = s3_valid_q && s3_entry_q && (s3_column_q == s1_column_q);
  assign hit = follow || follow_next || (s1_match_q != '0);
  assign full = (used_q == (FAIL_IDX_W + 1)'(FAIL_DEPTH));
  assign allocate = s1_valid_q && !hit && s1_any_q && !s1_emit_q && !full;
  assign idx = follow ? s2_idx_q : follow_next ? s3_idx_q :
      (s1_match_q != '0) ? hit_idx : FAIL_IDX_W'(used_q);

  // Take the column ahead's merged bits, because its write lands after this read
  assign old_fails = s2_new_q ? '0 :
      (s3_valid_q && s3_entry_q && (s3_idx_q == s2_idx_q)) ? s3_fails_q : ram_rdata;
  assign merged = s2_entry_q ? (old_fails | s2_fails_q) : s2_fails_q;

  lk_ram_1r1w #(
      .DEPTH(FAIL_DEPTH),
      .WIDTH($bits(column_fails_t))
  ) u_bits (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s2_valid_q && s2_entry_q),
      .waddr_i(s2_idx_q),
      .wdata_i(merged),
      .re_i   (s1_valid_q && hit),
      .raddr_i(idx),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
      used_q <= '0;
      overflow_q <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;

      // Allocate the next entry for a new failing column, and validate its tag a cycle later
      if (clear_i) begin
        tag_valid_q <= '0;
        used_q <= '0;
        overflow_q <= 1'b0;
      end else begin
        if (allocate) used_q <= used_q + 1'b1;
        if (s2_valid_q && s2_new_q) tag_valid_q[s2_slot_q] <= 1'b1;
        if (s1_valid_q && !hit && s1_any_q && !s1_emit_q && full) overflow_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s2_new_q) tag_q[s2_slot_q] <= s2_column_q;

    s1_column_q <= column_i;
    s1_fails_q <= fails_i;
    s1_any_q <= (fails_i != '0);
    s1_emit_q <= emit_i;
    s1_match_q <= match;

    s2_column_q <= s1_column_q;
    s2_fails_q <= s1_fails_q;
    s2_emit_q <= s1_emit_q;
    s2_entry_q <= hit || allocate;
    s2_new_q <= allocate;
    s2_idx_q <= idx;
    s2_slot_q <= FAIL_IDX_W'(used_q);

    s3_column_q <= s2_column_q;
    s3_fails_q <= merged;
    s3_emit_q <= s2_emit_q;
    s3_entry_q <= s2_entry_q;
    s3_idx_q <= s2_idx_q;
  end

  assign emit_valid_o = s3_valid_q && s3_emit_q;
  assign emit_column_o = s3_column_q;
  assign emit_fails_o = s3_fails_q;
  assign overflow_o = overflow_q;
  assign busy_o = s1_valid_q || s2_valid_q || s3_valid_q;

  `LK_ASSERT(OneTagPerColumn, s1_valid_q |-> $onehot0(s1_match_q))
  `LK_ASSERT(NoClearInFlight, clear_i |-> !valid_i && !busy_o)
  `LK_ASSERT(NewTagInFreeEntry, s2_valid_q && s2_new_q |-> !tag_valid_q[s2_slot_q])
  `LK_ASSERT(NewTagAtListIndex, s2_valid_q && s2_new_q |-> s2_slot_q == s2_idx_q)
  `LK_ASSERT(UsedInRange, used_q <= (FAIL_IDX_W + 1)'(FAIL_DEPTH))
endmodule
