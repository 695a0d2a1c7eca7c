// OLS encoder and decoder
module lk_ols_codec
  import lk_pkg::*;
#(
    parameter int unsigned USER_W = 8
) (
    input  logic                                           clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The disable iff of each assertion reads rst_ni synchronously in lint, beside its use as async reset
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        [  NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    input  logic                                           enc_valid_i,
    input  codec_mode_e                                    enc_mode_i,
    input  profile_id_t                                    enc_profile_i,
    input  logic        [WORDS_PER_LINE-1:0]               enc_poison_i,
    input  logic        [    AXI_DATA_W-1:0]               enc_data_i,
    input  logic        [    SIDEBAND_W-1:0]               enc_sideband_i,
    input  logic        [        USER_W-1:0]               enc_user_i,
    output logic                                           enc_valid_o,
    output logic        [    AXI_DATA_W-1:0]               enc_data_o,
    output logic        [    SIDEBAND_W-1:0]               enc_sideband_o,
    output logic        [WORDS_PER_LINE-1:0][INLINE_W-1:0] enc_slot_o,
    output logic        [        USER_W-1:0]               enc_user_o,
    input  logic                                           dec_valid_i,
    input  codec_mode_e                                    dec_mode_i,
    input  profile_id_t                                    dec_profile_i,
    input  logic        [    AXI_DATA_W-1:0]               dec_data_i,
    input  logic        [    SIDEBAND_W-1:0]               dec_sideband_i,
    input  logic        [WORDS_PER_LINE-1:0][INLINE_W-1:0] dec_slot_i,
    input  logic        [        USER_W-1:0]               dec_user_i,
    output logic                                           dec_valid_o,
    output logic        [    AXI_DATA_W-1:0]               dec_data_o,
    output logic        [    SIDEBAND_W-1:0]               dec_sideband_o,
    output dec_status_t [WORDS_PER_LINE-1:0]               dec_status_o,
    output logic        [        USER_W-1:0]               dec_user_o
);
  `include "lk_assert.svh"

  localparam int unsigned STAGES = $clog2(INLINE_W);
  localparam int unsigned COUNT_W = $clog2(INLINE_W + 1);

  logic [NUM_PROFILES-1:0][INLINE_W-1:0] inline_mask;
  logic [NUM_PROFILES-1:0][STAGES-1:0][INLINE_W-1:0] route;
  logic [NUM_PROFILES-1:0][COUNT_W-1:0] count;

  for (genvar profile = 0; profile < NUM_PROFILES; profile++) begin : g_inline_mask
    assign inline_mask[profile] = profile_mask_i[profile][NUM_ROWS-1:BASE_ROWS];
  end

  lk_ols_route_table u_route_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .inline_mask_i(inline_mask),
      .route_o      (route),
      .count_o      (count)
  );

  lk_ols_enc #(
      .USER_W(USER_W)
  ) u_enc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .route_i   (route),
      .count_i   (count),
      .valid_i   (enc_valid_i),
      .mode_i    (enc_mode_i),
      .profile_i (enc_profile_i),
      .poison_i  (enc_poison_i),
      .data_i    (enc_data_i),
      .sideband_i(enc_sideband_i),
      .user_i    (enc_user_i),
      .valid_o   (enc_valid_o),
      .data_o    (enc_data_o),
      .sideband_o(enc_sideband_o),
      .slot_o    (enc_slot_o),
      .user_o    (enc_user_o)
  );

  lk_ols_dec #(
      .USER_W(USER_W)
  ) u_dec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .profile_mask_i(profile_mask_i),
      .route_i       (route),
      .valid_i       (dec_valid_i),
      .mode_i        (dec_mode_i),
      .profile_i     (dec_profile_i),
      .data_i        (dec_data_i),
      .sideband_i    (dec_sideband_i),
      .slot_i        (dec_slot_i),
      .user_i        (dec_user_i),
      .valid_o       (dec_valid_o),
      .data_o        (dec_data_o),
      .sideband_o    (dec_sideband_o),
      .status_o      (dec_status_o),
      .user_o        (dec_user_o)
  );

  `LK_ASSERT_KNOWN(EncValidKnown, enc_valid_i)
  `LK_ASSERT_KNOWN(DecValidKnown, dec_valid_i)
  `LK_ASSERT(EncControlKnown, enc_valid_i |-> !$isunknown({enc_mode_i, enc_profile_i, enc_poison_i}
                                                             ))
  `LK_ASSERT(DecControlKnown, dec_valid_i |-> !$isunknown({dec_mode_i, dec_profile_i}))
  `LK_ASSERT(EncModeLegal, enc_valid_i |-> enc_mode_i inside {CODEC_DATA, CODEC_CCOL, CODEC_RAW})
  `LK_ASSERT(DecModeLegal, dec_valid_i |-> dec_mode_i inside {CODEC_DATA, CODEC_CCOL, CODEC_RAW})
endmodule
