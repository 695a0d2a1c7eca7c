// OLS encoder
module lk_ols_enc
  import lk_pkg::*;
#(
    parameter  int unsigned USER_W  = 8,
    localparam int unsigned STAGES  = $clog2(INLINE_W),
    localparam int unsigned COUNT_W = $clog2(INLINE_W + 1)
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic        [  NUM_PROFILES-1:0][  STAGES-1:0][INLINE_W-1:0] route_i,
    input  logic        [  NUM_PROFILES-1:0][ COUNT_W-1:0]               count_i,
    input  logic                                                         valid_i,
    input  codec_mode_e                                                  mode_i,
    input  profile_id_t                                                  profile_i,
    input  logic        [WORDS_PER_LINE-1:0]                             poison_i,
    input  logic        [    AXI_DATA_W-1:0]                             data_i,
    input  logic        [    SIDEBAND_W-1:0]                             sideband_i,
    input  logic        [        USER_W-1:0]                             user_i,
    output logic                                                         valid_o,
    output logic        [    AXI_DATA_W-1:0]                             data_o,
    output logic        [    SIDEBAND_W-1:0]                             sideband_o,
    output logic        [WORDS_PER_LINE-1:0][INLINE_W-1:0]               slot_o,
    output logic        [        USER_W-1:0]                             user_o
);
  localparam int unsigned WORD_SIDEBAND_W = SIDEBAND_W / WORDS_PER_LINE;
  localparam int unsigned CCOL_PAD_W = AXI_DATA_W - CCOL_PAYLOAD_W - INLINE_W;

  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] parity_d;

  logic valid_q;
  codec_mode_e mode_q;
  profile_id_t profile_q;
  logic [WORDS_PER_LINE-1:0] poison_q;
  logic [AXI_DATA_W-1:0] data_q;
  logic [SIDEBAND_W-1:0] sideband_q;
  logic [USER_W-1:0] user_q;
  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] parity_q;

  logic [WORDS_PER_LINE-1:0][NUM_ROWS-1:0] stored;
  logic [WORDS_PER_LINE-1:0][INLINE_W-1:0] compacted;
  logic [INLINE_W-1:0] occupied;
  logic [AXI_DATA_W-1:0] data_d;
  logic [SIDEBAND_W-1:0] sideband_d;
  logic [WORDS_PER_LINE-1:0][INLINE_W-1:0] slot_d;

  logic valid_out_q;
  logic [AXI_DATA_W-1:0] data_out_q;
  logic [SIDEBAND_W-1:0] sideband_out_q;
  logic [WORDS_PER_LINE-1:0][INLINE_W-1:0] slot_out_q;
  logic [USER_W-1:0] user_out_q;

  // Compute the row parity of both words
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_parity
    lk_ols_parity u_parity (
        .data_i  (data_i[word*WORD_W+:WORD_W]),
        .parity_o(parity_d[word])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    mode_q     <= mode_i;
    profile_q  <= profile_i;
    poison_q   <= poison_i;
    data_q     <= data_i;
    sideband_q <= sideband_i;
    user_q     <= user_i;
    parity_q   <= parity_d;
  end

  // Apply poison and compact the inline rows
  for (genvar word = 0; word < WORDS_PER_LINE; word++) begin : g_word
    assign stored[word] = parity_q[word] ^ {NUM_ROWS{poison_q[word]}};

    lk_ols_switch #(
        .EXPAND(1'b0)
    ) u_compact (
        .route_i(route_i[profile_q]),
        .data_i (stored[word][NUM_ROWS-1:BASE_ROWS]),
        .data_o (compacted[word])
    );
  end

  // Zero the slot bits above the enabled row count
  for (genvar position = 0; position < INLINE_W; position++) begin : g_occupied
    assign occupied[position] = COUNT_W'(position) < count_i[profile_q];
  end

  // Format the column by mode
  always_comb begin
    data_d = data_q;
    sideband_d = sideband_q;
    slot_d = '0;
    case (mode_q)
      CODEC_DATA: begin
        for (int unsigned word = 0; word < WORDS_PER_LINE; word++) begin
          sideband_d[word*WORD_SIDEBAND_W+:WORD_SIDEBAND_W] = stored[word][BASE_ROWS-1:0];
          slot_d[word] = compacted[word] & occupied;
        end
      end
      CODEC_CCOL: begin
        data_d = {{CCOL_PAD_W{1'b0}}, stored[0][NUM_ROWS-1:BASE_ROWS], data_q[CCOL_PAYLOAD_W-1:0]};
        sideband_d = {{(SIDEBAND_W - BASE_ROWS) {1'b0}}, stored[0][BASE_ROWS-1:0]};
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_out_q <= 1'b0;
    else valid_out_q <= valid_q;
  end

  always_ff @(posedge clk_i) begin
    data_out_q     <= data_d;
    sideband_out_q <= sideband_d;
    slot_out_q     <= slot_d;
    user_out_q     <= user_q;
  end

  assign valid_o    = valid_out_q;
  assign data_o     = data_out_q;
  assign sideband_o = sideband_out_q;
  assign slot_o     = slot_out_q;
  assign user_o     = user_out_q;
endmodule
