// Word check pipeline
module lk_defect_check
  import lk_pkg::*;
  import lk_defect_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  erasure_rec_t                 rec_i,
    input  profile_mask_t                mask_i,
    input  logic          [         2:0] e_i,
    output logic                         valid_o,
    output erasure_rec_t                 rec_o,
    output logic                         pass_o,
    output logic          [  WORD_W-1:0] deficient_o,
    output logic          [  WORD_W-1:0] erased_o,
    output logic          [NUM_ROWS-1:0] bad_one_o,
    output logic          [NUM_ROWS-1:0] bad_two_o
);
  `include "lk_assert.svh"

  localparam int unsigned THRESHOLD_W = 6;
  localparam int unsigned COVER_W = 4;
  localparam int unsigned GROUPS = lk_ols_h_pkg::OLS_GROUPS;

  typedef logic [THRESHOLD_W-1:0] threshold_t;

  // Decode stage
  logic                         decode_valid_q;
  erasure_rec_t                 decode_rec_q;
  logic         [   WORD_W-1:0] decode_erased_q;
  logic         [BASE_ROWS-1:0] decode_sideband_q;

  // Row stage
  logic                         rows_valid_q;
  erasure_rec_t                 rows_rec_q;
  logic         [   WORD_W-1:0] rows_erased_q;
  logic         [ NUM_ROWS-1:0] rows_bad_one_q;
  logic         [ NUM_ROWS-1:0] rows_bad_two_q;
  threshold_t                   rows_cover_min_q;

  // Flag stage
  logic                         flags_valid_q;
  erasure_rec_t                 flags_rec_q;
  logic         [   WORD_W-1:0] flags_erased_q;
  logic         [ NUM_ROWS-1:0] flags_bad_one_q;
  logic         [ NUM_ROWS-1:0] flags_bad_two_q;
  logic         [   WORD_W-1:0] flags_deficient_q;

  logic         [   WORD_W-1:0] erased;
  logic         [BASE_ROWS-1:0] sideband;
  logic         [ NUM_ROWS-1:0] bad_one;
  logic         [ NUM_ROWS-1:0] bad_two;
  threshold_t                   cover_min;
  threshold_t                   margin_min;
  logic         [   WORD_W-1:0] deficient;

  // Decode the recorded positions
  always_comb begin
    erased   = '0;
    sideband = '0;
    for (int unsigned k = 0; k < REC_POS; k++) begin
      if (32'(rec_i.count) > k) begin
        if (32'(rec_i.pos[k]) < WORD_W) erased[rec_i.pos[k][7:0]] = 1'b1;
        else sideband[rec_i.pos[k][4:0]] = 1'b1;
      end
    end
  end

  // Mark rows that cover one and two erasures, and erased sideband rows in both
  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    logic [GROUP_ROWS-1:0] on_row;
    for (genvar k = 0; k < GROUP_ROWS; k++) begin : g_bit
      assign on_row[k] = decode_erased_q[row_bit(row_t'(r), k)];
    end
    if (r < BASE_ROWS) begin : g_base
      assign bad_one[r] = (|on_row) || decode_sideband_q[r];
      assign bad_two[r] = (|(on_row & (on_row - 1'b1))) || decode_sideband_q[r];
    end else begin : g_inline
      assign bad_one[r] = |on_row;
      assign bad_two[r] = |(on_row & (on_row - 1'b1));
    end
  end

  // Form the bound 2(c + e) from the enabled erased sideband rows
  always_comb begin
    cover_min = '0;
    for (int unsigned r = 0; r < BASE_ROWS; r++) begin
      cover_min += threshold_t'(decode_sideband_q[r] && mask_i[r]);
    end
    cover_min = (cover_min + threshold_t'(e_i)) << 1;
  end

  assign margin_min = (threshold_t'(e_i) + 1'b1) << 1;

  // Count enabled and enabled bad rows of every data bit
  for (genvar i = 0; i < WORD_W; i++) begin : g_data
    logic [COVER_W-1:0] enabled;
    logic [COVER_W-1:0] bad;
    always_comb begin
      enabled = '0;
      bad = '0;
      for (int unsigned g = 0; g < GROUPS; g++) begin
        enabled += COVER_W'(mask_i[lk_ols_h_pkg::BIT_ROW[i][g]]);
        bad += COVER_W'(mask_i[lk_ols_h_pkg::BIT_ROW[i][g]] &&
                        (rows_erased_q[i] ? rows_bad_two_q[lk_ols_h_pkg::BIT_ROW[i][g]]
                                          : rows_bad_one_q[lk_ols_h_pkg::BIT_ROW[i][g]]));
      end
    end
    assign deficient[i] = (threshold_t'(enabled) < threshold_t'(bad) * 2 + margin_min) ||
        (threshold_t'(enabled) < rows_cover_min_q);
  end

  // Advance the valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decode_valid_q <= 1'b0;
      rows_valid_q   <= 1'b0;
      flags_valid_q  <= 1'b0;
    end else begin
      decode_valid_q <= valid_i;
      rows_valid_q   <= decode_valid_q;
      flags_valid_q  <= rows_valid_q;
    end
  end

  // Advance the data with its valid bit only, so that an idle engine holds every stage still
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      decode_rec_q <= rec_i;
      decode_erased_q <= erased;
      decode_sideband_q <= sideband;
    end

    if (decode_valid_q) begin
      rows_rec_q <= decode_rec_q;
      rows_erased_q <= decode_erased_q;
      rows_bad_one_q <= bad_one;
      rows_bad_two_q <= bad_two;
      rows_cover_min_q <= cover_min;
    end

    if (rows_valid_q) begin
      flags_rec_q <= rows_rec_q;
      flags_erased_q <= rows_erased_q;
      flags_bad_one_q <= rows_bad_one_q;
      flags_bad_two_q <= rows_bad_two_q;
      flags_deficient_q <= deficient;
    end
  end

  assign valid_o = flags_valid_q;
  assign rec_o = flags_rec_q;
  assign pass_o = !(|flags_deficient_q);
  assign deficient_o = flags_deficient_q;
  assign erased_o = flags_erased_q;
  assign bad_one_o = flags_bad_one_q;
  assign bad_two_o = flags_bad_two_q;

  `LK_ASSERT(RecordWellFormed, valid_i |-> record_well_formed(rec_i.count, rec_i.pos))
  `LK_ASSERT(MaskStableInFlight, decode_valid_q || rows_valid_q |-> $stable(mask_i) && $stable(e_i))
  `LK_ASSERT(ErrorBudgetInRange, valid_i |-> e_i <= 3'd3)
endmodule
