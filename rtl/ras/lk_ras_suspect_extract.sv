// Failing positions of one word from its syndrome
module lk_ras_suspect_extract
  import lk_pkg::*;
  import lk_ols_h_pkg::*;
  import lk_defect_pkg::*;
  import lk_ras_suspect_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  logic      [       NUM_ROWS-1:0] syndrome_i,
    input  logic      [       NUM_ROWS-1:0] mask_i,
    output logic                            busy_o,
    output logic                            done_o,
    output logic      [ERASURE_COUNT_W-1:0] count_o,
    output position_t [        REC_POS-1:0] positions_o
);
  `include "lk_assert.svh"

  localparam int unsigned VOTE_W = $clog2(OLS_GROUPS + 1);
  localparam logic [WALK_W-1:0] LAST_POSITION = WALK_W'(NUM_POSITIONS - 1);

  logic [NUM_ROWS-1:0] syndrome_q;
  logic [NUM_ROWS-1:0] mask_q;
  logic [BASE_ROWS-1:0] flip_parity_q;
  logic [WALK_W-1:0] walk_q;
  logic feeding_q;

  // Lookup stage
  logic lookup_valid_q;
  logic [WALK_W-1:0] lookup_position_q;
  logic [OLS_GROUPS-1:0][OLS_GROUP_ROW_W-1:0] lookup_rows_q;

  // Vote stage
  logic vote_valid_q;
  logic [WALK_W-1:0] vote_position_q;
  logic [OLS_GROUP_ROW_W-1:0] vote_row_low_q;
  logic [OLS_GROUP_ROW_W-1:0] vote_row_high_q;
  logic vote_flip_q;

  logic [OLS_GROUPS-1:0] failing;
  logic [OLS_GROUPS-1:0] enabled;
  logic [VOTE_W-1:0] failing_count;
  logic [VOTE_W-1:0] enabled_count;
  logic vote_data;
  logic [$clog2(BASE_ROWS)-1:0] check_row;
  logic position_fails;

  logic [ERASURE_COUNT_W-1:0] count_q;
  position_t [REC_POS-1:0] positions_q;
  logic done_q;

  // Multipliers of the Latin-square groups 2 to 7 in GF(16) under x^4 + x + 1
  localparam logic [3:0] SQUARE_FACTOR[OLS_GROUPS-2] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'h6};

  // Compute a data bit's row in one group, the arithmetic that the H-matrix table holds. A table read with
  // a variable index would be synthesized as a 14,336-bit ROM, which the flow refuses.
  function automatic logic [OLS_GROUP_ROW_W-1:0] group_row(input logic [7:0] position,
                                                           input int unsigned group);
    logic [3:0] i;
    logic [3:0] j;
    logic [3:0] power;
    logic [3:0] product;
    i = position[7:4];
    j = position[3:0];
    if (group == 0) return i;
    if (group == 1) return j;
    power = i;
    product = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      if (SQUARE_FACTOR[group-2][k]) product ^= power;
      power = {power[2:0], 1'b0} ^ (power[3] ? 4'h3 : 4'h0);
    end
    return product ^ j;
  endfunction

`ifndef SYNTHESIS
  // Check the arithmetic against the table once at the start of simulation
  initial begin
    for (int unsigned position = 0; position < WORD_W; position++) begin
      for (int unsigned group = 0; group < OLS_GROUPS; group++) begin
        assert (group_row(8'(position), group) == BIT_ROW[position][group][OLS_GROUP_ROW_W-1:0])
        else $error("group_row differs from BIT_ROW at bit %0d, group %0d", position, group);
      end
    end
  end
`endif

  // Read the rows of the data bit under the walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feeding_q <= 1'b0;
      walk_q <= '0;
      lookup_valid_q <= 1'b0;
      lookup_position_q <= '0;
      lookup_rows_q <= '0;
    end else begin
      if (start_i) begin
        feeding_q <= 1'b1;
        walk_q <= '0;
      end else if (feeding_q) begin
        walk_q <= walk_q + 1'b1;
        if (walk_q == LAST_POSITION) feeding_q <= 1'b0;
      end

      lookup_valid_q <= feeding_q && !start_i;
      lookup_position_q <= walk_q;
      for (int unsigned g = 0; g < OLS_GROUPS; g++) begin
        lookup_rows_q[g] <= group_row(walk_q[7:0], g);
      end
    end
  end

  // Vote over the enabled rows the way the decoder does
  always_comb begin
    for (int unsigned g = 0; g < OLS_GROUPS; g++) begin
      failing[g] = syndrome_q[g*OLS_GROUP_ROWS+32'(lookup_rows_q[g])];
      enabled[g] = mask_q[g*OLS_GROUP_ROWS+32'(lookup_rows_q[g])];
    end
    failing_count = '0;
    enabled_count = '0;
    for (int unsigned g = 0; g < OLS_GROUPS; g++) begin
      failing_count += VOTE_W'(failing[g]);
      enabled_count += VOTE_W'(enabled[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_valid_q <= 1'b0;
      vote_position_q <= '0;
      vote_row_low_q <= '0;
      vote_row_high_q <= '0;
      vote_flip_q <= 1'b0;
    end else begin
      vote_valid_q <= lookup_valid_q && !start_i;
      vote_position_q <= lookup_position_q;
      vote_row_low_q <= lookup_rows_q[0];
      vote_row_high_q <= lookup_rows_q[1];
      vote_flip_q <= {failing_count, 1'b0} > {1'b0, enabled_count};
    end
  end

  // Decide the position: a flipped data bit, or a sideband row left in the residual
  assign vote_data = (32'(vote_position_q) < WORD_W);
  assign check_row = vote_position_q[$clog2(BASE_ROWS)-1:0];
  assign position_fails = vote_data ? vote_flip_q :
      (syndrome_q[{2'b00, check_row}] ^ (flip_parity_q[check_row] & mask_q[{2'b00, check_row}]));

  // Collect the count and the lowest four positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q <= '0;
      mask_q <= '0;
      flip_parity_q <= '0;
      count_q <= '0;
      positions_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        syndrome_q <= syndrome_i;
        mask_q <= mask_i;
        flip_parity_q <= '0;
        count_q <= '0;
        positions_q <= '0;
      end else if (vote_valid_q) begin
        if (vote_data && vote_flip_q) begin
          flip_parity_q[{1'b0, vote_row_low_q}]  <= !flip_parity_q[{1'b0, vote_row_low_q}];
          flip_parity_q[{1'b1, vote_row_high_q}] <= !flip_parity_q[{1'b1, vote_row_high_q}];
        end
        if (position_fails) begin
          if (32'(count_q) < REC_POS) positions_q[count_q[1:0]] <= position_t'(vote_position_q);
          if (count_q != '1) count_q <= count_q + 1'b1;
        end
        done_q <= (vote_position_q == LAST_POSITION);
      end
    end
  end

  assign busy_o = feeding_q || lookup_valid_q || vote_valid_q;
  assign done_o = done_q;
  assign count_o = count_q;
  assign positions_o = positions_q;

  `LK_ASSERT(StartWhenIdle, start_i |-> !busy_o)
  `LK_ASSERT_KNOWN(DoneKnown, done_o)
endmodule
