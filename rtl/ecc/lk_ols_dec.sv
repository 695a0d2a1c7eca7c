// OLS decoder
module lk_ols_dec
  import lk_pkg::*;
  import lk_ols_h_pkg::*;
#(
    parameter  int unsigned USER_W = 8,
    localparam int unsigned STAGES = $clog2(INLINE_W)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic        [  NUM_PROFILES-1:0][NUM_ROWS-1:0]               profile_mask_i,
    input  logic        [  NUM_PROFILES-1:0][  STAGES-1:0][INLINE_W-1:0] route_i,
    input  logic                                                         valid_i,
    input  codec_mode_e                                                  mode_i,
    input  profile_id_t                                                  profile_i,
    input  logic        [    AXI_DATA_W-1:0]                             data_i,
    input  logic        [    SIDEBAND_W-1:0]                             sideband_i,
    input  logic        [WORDS_PER_LINE-1:0][INLINE_W-1:0]               slot_i,
    input  logic        [        USER_W-1:0]                             user_i,
    output logic                                                         valid_o,
    output logic        [    AXI_DATA_W-1:0]                             data_o,
    output logic        [    SIDEBAND_W-1:0]                             sideband_o,
    output dec_status_t [WORDS_PER_LINE-1:0]                             status_o,
    output logic        [        USER_W-1:0]                             user_o
);
  `include "lk_assert.svh"

  localparam int unsigned WORD_SIDEBAND_W = SIDEBAND_W / WORDS_PER_LINE;
  localparam int unsigned VOTE_W = $clog2(OLS_GROUPS + 1);
  localparam int unsigned LIMIT_W = $clog2(OLS_GROUPS / 2 + 1);
  localparam int unsigned DATA_FIXED_W = $clog2(WORD_W + 1);
  localparam int unsigned CHECK_FIXED_W = $clog2(NUM_ROWS + 1);

  logic [NUM_ROWS-1:0] mask;
  logic [WORDS_PER_LINE-1:0] word_active;
  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] word_data;
  logic [WORDS_PER_LINE-1:0][INLINE_W-1:0] expanded;
  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] stored;
  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] parity;
  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] syndrome_d;
  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] flip_d;
  logic [WORD_W-1:0][VOTE_W-1:0] row_count;
  logic [OLS_GROUPS/2:1][WORD_W-1:0] level_met;
  logic [LIMIT_W-1:0] limit_d;

  logic valid_q;
  logic [USER_W-1:0] user_q;
  logic [SIDEBAND_W-1:0] sideband_q;
  logic [NUM_ROWS-1:0] mask_q;
  logic [LIMIT_W-1:0] limit_q;
  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] corrected_q;
  logic [WORDS_PER_LINE-1:0][WORD_W-1:0] flip_q;
  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] syndrome_q;

  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] flip_parity;
  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] residual;
  dec_status_t [WORDS_PER_LINE-1:0] status_d;

  logic valid_out_q;
  logic [AXI_DATA_W-1:0] data_out_q;
  logic [SIDEBAND_W-1:0] sideband_out_q;
  dec_status_t [WORDS_PER_LINE-1:0] status_out_q;
  logic [USER_W-1:0] user_out_q;

  // Expand the slots into rows 32 to 127
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_expand
    lk_ols_switch #(
        .EXPAND(1'b1)
    ) u_expand (
        .route_i(route_i[profile_i]),
        .data_i (slot_i[word]),
        .data_o (expanded[word])
    );
  end

  // Take the rows of a check column from its data bits and leave word 1 empty. Raw mode enables no row,
  // so its data passes unchanged with a zero status.
  always_comb begin
    mask = '0;
    word_active = '1;
    for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
      word_data[word] = data_i[word*WORD_W+:WORD_W];
      stored[word] = {expanded[word], sideband_i[word*WORD_SIDEBAND_W+:WORD_SIDEBAND_W]};
    end
    case (mode_i)
      CODEC_DATA: mask = profile_mask_i[profile_i];
      CODEC_CCOL: begin
        mask = PROFILE7_MASK;
        word_active[1] = 1'b0;
        word_data[1] = '0;
        stored[0][NUM_ROWS-1:BASE_ROWS] = data_i[CCOL_PAYLOAD_W+:INLINE_W];
      end
      default: ;
    endcase
  end

  // Form the syndromes of the enabled rows
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_syndrome
    lk_ols_parity u_parity (
        .data_i  (word_data[word]),
        .parity_o(parity[word])
    );

    assign syndrome_d[word] = (stored[word] ^ parity[word]) & mask & {NUM_ROWS{word_active[word]}};
  end

  // Vote on each data bit over its enabled rows
  for (genvar bit_index = 0; bit_index < WORD_W; bit_index++) begin : g_bit
    logic [OLS_GROUPS-1:0] enabled;

    for (genvar group = 0; group < OLS_GROUPS; group++) begin : g_group
      assign enabled[group] = mask[BIT_ROW[bit_index][group]];
    end

    lk_ols_popcount #(
        .WIDTH(OLS_GROUPS)
    ) u_row_count (
        .bits_i (enabled),
        .count_o(row_count[bit_index])
    );

    for (genvar level = 1; level <= OLS_GROUPS / 2; level++) begin : g_level
      assign level_met[level][bit_index] = row_count[bit_index] >= VOTE_W'(2 * level);
    end

    for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_word
      logic [OLS_GROUPS-1:0] failing;
      logic [VOTE_W-1:0] votes;

      for (genvar group = 0; group < OLS_GROUPS; group++) begin : g_group
        assign failing[group] = syndrome_d[word][BIT_ROW[bit_index][group]];
      end

      lk_ols_popcount #(
          .WIDTH(OLS_GROUPS)
      ) u_votes (
          .bits_i (failing),
          .count_o(votes)
      );

      assign flip_d[word][bit_index] = {votes, 1'b0} > {1'b0, row_count[bit_index]};
    end
  end

  // Find the guaranteed correction from the fewest enabled rows of any bit
  always_comb begin
    limit_d = '0;
    for (int unsigned level = 1; level <= OLS_GROUPS / 2; level++) begin
      if (&level_met[level]) limit_d = LIMIT_W'(level);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    user_q      <= user_i;
    sideband_q  <= sideband_i;
    mask_q      <= mask;
    limit_q     <= limit_d;
    corrected_q <= word_data ^ flip_d;
    flip_q      <= flip_d;
    syndrome_q  <= syndrome_d;
  end

  // Recompute the residual syndrome and count the fixes
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_status
    logic [DATA_FIXED_W-1:0] data_fixed;
    logic [CHECK_FIXED_W-1:0] check_fixed;
    logic uncorrectable;

    lk_ols_parity u_flip_parity (
        .data_i  (flip_q[word]),
        .parity_o(flip_parity[word])
    );

    assign residual[word] = syndrome_q[word] ^ (flip_parity[word] & mask_q);

    lk_ols_popcount #(
        .WIDTH(WORD_W)
    ) u_data_fixed (
        .bits_i (flip_q[word]),
        .count_o(data_fixed)
    );

    lk_ols_popcount #(
        .WIDTH(NUM_ROWS)
    ) u_check_fixed (
        .bits_i (residual[word]),
        .count_o(check_fixed)
    );

    assign uncorrectable = check_fixed > CHECK_FIXED_W'(limit_q);

    assign status_d[word] = '{
            ue: uncorrectable,
            ce: !uncorrectable && (|flip_q[word] || |residual[word]),
            data_fixed: data_fixed,
            check_fixed: check_fixed,
            syndrome: syndrome_q[word]
        };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_out_q <= 1'b0;
    else valid_out_q <= valid_q;
  end

  always_ff @(posedge clk_i) begin
    data_out_q     <= corrected_q;
    sideband_out_q <= sideband_q;
    status_out_q   <= status_d;
    user_out_q     <= user_q;
  end

  assign valid_o    = valid_out_q;
  assign data_o     = data_out_q;
  assign sideband_o = sideband_out_q;
  assign status_o   = status_out_q;
  assign user_o     = user_out_q;

  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_check
    `LK_ASSERT(StatusExclusive, valid_out_q |-> !(status_out_q[word].ue && status_out_q[word].ce))
  end
endmodule
