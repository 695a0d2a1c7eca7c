// OLS encoder and decoder
module lk_ols_codec
  import lk_pkg::*;
#(
    parameter int unsigned USER_W = 8
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic [NUM_PROFILES-1:0][NUM_ROWS-1:0]         profile_mask_i,
    input  logic                                          enc_valid_i,
    input  codec_mode_e                                   enc_mode_i,
    input  profile_id_t                                   enc_profile_i,
    input  logic [WORDS_PER_LINE-1:0]                     enc_poison_i,
    input  logic [AXI_DATA_W-1:0]                         enc_data_i,
    input  logic [SIDEBAND_W-1:0]                         enc_sideband_i,
    input  logic [USER_W-1:0]                             enc_user_i,
    output logic                                          enc_valid_o,
    output logic [AXI_DATA_W-1:0]                         enc_data_o,
    output logic [SIDEBAND_W-1:0]                         enc_sideband_o,
    output logic [WORDS_PER_LINE-1:0][INLINE_W-1:0]       enc_slot_o,
    output logic [USER_W-1:0]                             enc_user_o,
    input  logic                                          dec_valid_i,
    input  codec_mode_e                                   dec_mode_i,
    input  profile_id_t                                   dec_profile_i,
    input  logic [AXI_DATA_W-1:0]                         dec_data_i,
    input  logic [SIDEBAND_W-1:0]                         dec_sideband_i,
    input  logic [WORDS_PER_LINE-1:0][INLINE_W-1:0]       dec_slot_i,
    input  logic [USER_W-1:0]                             dec_user_i,
    output logic                                          dec_valid_o,
    output logic [AXI_DATA_W-1:0]                         dec_data_o,
    output logic [SIDEBAND_W-1:0]                         dec_sideband_o,
    output dec_status_t [WORDS_PER_LINE-1:0]              dec_status_o,
    output logic [USER_W-1:0]                             dec_user_o
);
endmodule
