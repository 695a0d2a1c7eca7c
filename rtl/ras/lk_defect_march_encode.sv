// Erasure record of one word
module lk_defect_march_encode
  import lk_pkg::*;
  import lk_defect_pkg::*;
  import lk_march_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          valid_i,
    input  logic         [WORD_OFS_W-1:0] word_i,
    input  logic         [ WORD_BITS-1:0] fails_i,
    output logic                          valid_o,
    output logic                          fail_o,
    output erasure_rec_t                  rec_o
);
  `include "lk_assert.svh"

  localparam int unsigned SLICE_BITS = 16;
  localparam int unsigned NUM_SLICES = WORD_BITS / SLICE_BITS;
  localparam int unsigned NIBBLES = SLICE_BITS / 4;
  localparam int unsigned TREE_LEAVES = 1 << $clog2(NUM_SLICES);
  localparam int unsigned STAGES = REC_POS;
  localparam int unsigned MAX_COUNT = (1 << ERASURE_COUNT_W) - 1;

  typedef logic [WORD_BITS-1:0] bits_t;
  typedef logic [ERASURE_COUNT_W-1:0] count_t;
  typedef count_t [NUM_SLICES-1:0] slice_counts_t;

  typedef struct packed {
    logic found;
    position_t pos;
  } lowest_t;

  // Find the lowest set bit, first within slices of 16 bits and then across the slices
  function automatic lowest_t lowest_set(input bits_t bits);
    lowest_t result;
    logic [NUM_SLICES-1:0] slice_any;
    logic [NUM_SLICES-1:0][$clog2(SLICE_BITS)-1:0] slice_low;
    for (int unsigned g = 0; g < NUM_SLICES; g++) begin
      slice_any[g] = |bits[g*SLICE_BITS+:SLICE_BITS];
      slice_low[g] = '0;
      for (int b = SLICE_BITS - 1; b >= 0; b--) begin
        if (bits[g*SLICE_BITS+b]) slice_low[g] = $clog2(SLICE_BITS)'(b);
      end
    end
    result = '0;
    for (int g = NUM_SLICES - 1; g >= 0; g--) begin
      if (slice_any[g]) begin
        result.found = 1'b1;
        result.pos   = POS_W'(g * SLICE_BITS) | POS_W'(slice_low[g]);
      end
    end
    return result;
  endfunction

  function automatic bits_t clear_lowest(input bits_t bits, input lowest_t low);
    bits_t cleared;
    cleared = bits;
    if (low.found) cleared[low.pos] = 1'b0;
    return cleared;
  endfunction

  function automatic count_t add_saturated(input count_t a, input count_t b);
    logic [ERASURE_COUNT_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[ERASURE_COUNT_W] ? count_t'(MAX_COUNT) : sum[ERASURE_COUNT_W-1:0];
  endfunction

  // Count each slice as a tree of nibbles
  function automatic slice_counts_t count_slices(input bits_t bits);
    slice_counts_t counts;
    count_t [NIBBLES-1:0] nibble;
    for (int unsigned g = 0; g < NUM_SLICES; g++) begin
      for (int unsigned n = 0; n < NIBBLES; n++) begin
        nibble[n] = count_t'(bits[g*SLICE_BITS+4*n]) + count_t'(bits[g*SLICE_BITS+4*n+1]) +
            count_t'(bits[g*SLICE_BITS+4*n+2]) + count_t'(bits[g*SLICE_BITS+4*n+3]);
      end
      counts[g] =
          add_saturated(add_saturated(nibble[0], nibble[1]), add_saturated(nibble[2], nibble[3]));
    end
    return counts;
  endfunction

  // Sum the slices in a balanced tree
  function automatic count_t saturated_total(input slice_counts_t counts);
    count_t [2*TREE_LEAVES-1:1] node;
    for (int unsigned leaf = 0; leaf < TREE_LEAVES; leaf++) begin
      node[TREE_LEAVES+leaf] = (leaf < NUM_SLICES) ? counts[leaf] : '0;
    end
    for (int unsigned i = TREE_LEAVES - 1; i >= 1; i--) begin
      node[i] = add_saturated(node[2*i], node[2*i+1]);
    end
    return node[1];
  endfunction

  logic          [  STAGES:1]                      valid_q;
  logic          [  STAGES:1][     WORD_OFS_W-1:0] word_q;
  bits_t         [STAGES-1:1]                      bits_q;
  position_t     [  STAGES:1][        REC_POS-1:0] pos_q;
  slice_counts_t                                   counts_q;
  logic          [  STAGES:2][ERASURE_COUNT_W-1:0] count_q;
  lowest_t       [STAGES-1:0]                      lowest;

  // Peel one position per stage
  assign lowest[0] = lowest_set(fails_i);
  for (genvar s = 1; s < STAGES; s++) begin : g_lowest
    assign lowest[s] = lowest_set(bits_q[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    // Take the word and its first position
    word_q[1] <= word_i;
    bits_q[1] <= clear_lowest(fails_i, lowest[0]);
    pos_q[1] <= '0;
    pos_q[1][0] <= lowest[0].pos;
    counts_q <= count_slices(fails_i);

    // Add the count in the second stage
    count_q[2] <= saturated_total(counts_q);
    for (int unsigned s = 3; s <= STAGES; s++) count_q[s] <= count_q[s-1];

    // Carry the rest through the stages
    for (int unsigned s = 2; s <= STAGES; s++) begin
      word_q[s] <= word_q[s-1];
      pos_q[s] <= pos_q[s-1];
      pos_q[s][s-1] <= lowest[s-1].pos;
    end
    for (int unsigned s = 2; s < STAGES; s++) bits_q[s] <= clear_lowest(bits_q[s-1], lowest[s-1]);
  end

  // Clear positions past the count
  always_comb begin
    rec_o.word  = word_q[STAGES];
    rec_o.count = count_q[STAGES];
    for (int unsigned k = 0; k < REC_POS; k++) begin
      rec_o.pos[k] = (32'(count_q[STAGES]) > k) ? pos_q[STAGES][k] : '0;
    end
  end

  assign valid_o = valid_q[STAGES];
  assign fail_o  = (count_q[STAGES] != '0);

  `LK_ASSERT_KNOWN(ValidKnown, valid_o)
  `LK_ASSERT(RecordWellFormed, valid_o && fail_o |-> record_well_formed(rec_o.count, rec_o.pos))
endmodule
