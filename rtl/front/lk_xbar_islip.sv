// iSLIP matching
module lk_xbar_islip #(
    parameter int unsigned NUM_IN  = 8,
    parameter int unsigned NUM_OUT = 8,
    parameter int unsigned ITERS   = 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic [NUM_IN-1:0][NUM_OUT-1:0] req_i,
    input  logic [NUM_IN-1:0][NUM_OUT-1:0] req_late_i,
    output logic [NUM_IN-1:0][NUM_OUT-1:0] match_o,
    output logic [NUM_IN-1:0]              in_matched_o
);
  `include "lk_assert.svh"

  typedef logic [NUM_IN-1:0] in_vec_t;
  typedef logic [NUM_OUT-1:0] out_vec_t;

  // Pointers as thermometer masks: bits at or above the pointer are set
  in_vec_t  [NUM_OUT-1:0] grant_mask_q;
  out_vec_t [ NUM_IN-1:0] accept_mask_q;

  in_vec_t  [NUM_OUT-1:0] first_grant;
  out_vec_t [ NUM_IN-1:0] first_accept;
  out_vec_t               first_out_matched;

  // Keep the lowest set bit
  function automatic in_vec_t lowest_in(input in_vec_t req);
    in_vec_t below;
    below = req << 1;
    for (int unsigned shift = 1; shift < NUM_IN; shift <<= 1) below = below | (below << shift);
    return req & ~below;
  endfunction

  function automatic out_vec_t lowest_out(input out_vec_t req);
    out_vec_t below;
    below = req << 1;
    for (int unsigned shift = 1; shift < NUM_OUT; shift <<= 1) below = below | (below << shift);
    return req & ~below;
  endfunction

  // Round-robin pick of the lowest request at or above the pointer, else the lowest. Both searches
  // run beside the test for a request above the pointer, which only picks between them at the end.
  function automatic in_vec_t pick_in(input in_vec_t req, input in_vec_t mask);
    return (|(req & mask)) ? lowest_in(req & mask) : lowest_in(req);
  endfunction

  function automatic out_vec_t pick_out(input out_vec_t req, input out_vec_t mask);
    return (|(req & mask)) ? lowest_out(req & mask) : lowest_out(req);
  endfunction

  // Mask of the positions above a one-hot grant
  function automatic in_vec_t above_in(input in_vec_t onehot);
    in_vec_t mask;
    mask = onehot << 1;
    for (int unsigned shift = 1; shift < NUM_IN; shift <<= 1) mask = mask | (mask << shift);
    return mask;
  endfunction

  function automatic out_vec_t above_out(input out_vec_t onehot);
    out_vec_t mask;
    mask = onehot << 1;
    for (int unsigned shift = 1; shift < NUM_OUT; shift <<= 1) mask = mask | (mask << shift);
    return mask;
  endfunction

  // Grant and accept, repeated on the inputs and outputs still unmatched. An input that holds a
  // grant always accepts one, so the input side is marked matched from the OR of its grants
  // instead of waiting for the accept pick. The later iterations take only the requests of
  // req_late_i, which the caller limits to those that leave an output able to grant its declined
  // input again in the next cycle.
  always_comb begin
    in_vec_t  in_free;
    out_vec_t out_free;
    in_free      = '1;
    out_free     = '1;
    match_o      = '0;
    in_matched_o = '0;
    first_grant  = '0;
    first_accept = '0;
    for (int unsigned iter = 0; iter < ITERS; iter++) begin
      in_vec_t  [NUM_OUT-1:0] grant;
      out_vec_t [ NUM_IN-1:0] accept;
      in_vec_t                granted;
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        in_vec_t column;
        for (int unsigned i = 0; i < NUM_IN; i++) begin
          column[i] = (iter == 0 ? req_i[i][o] : req_late_i[i][o]) && in_free[i];
        end
        grant[o] = out_free[o] ? pick_in(column, grant_mask_q[o]) : '0;
      end
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        out_vec_t row;
        for (int unsigned o = 0; o < NUM_OUT; o++) row[o] = grant[o][i];
        granted[i] = |row;
        accept[i]  = pick_out(row, accept_mask_q[i]);
      end
      if (iter == 0) begin
        first_grant  = grant;
        first_accept = accept;
      end
      in_free      = in_free & ~granted;
      in_matched_o = in_matched_o | granted;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        out_free   = out_free & ~accept[i];
        match_o[i] = match_o[i] | accept[i];
      end
    end
  end

  // Only first-iteration matches move the pointers past the matched input and output. An output
  // whose first grant is declined moves its pointer onto the declined input, so that no input
  // nearer the old pointer takes its turn while that input is kept waiting.
  always_comb begin
    first_out_matched = '0;
    for (int unsigned i = 0; i < NUM_IN; i++)
    first_out_matched = first_out_matched | first_accept[i];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_mask_q  <= '1;
      accept_mask_q <= '1;
    end else begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        if (first_out_matched[o]) grant_mask_q[o] <= above_in(first_grant[o]);
        else if (|first_grant[o]) grant_mask_q[o] <= first_grant[o] | above_in(first_grant[o]);
      end
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        if (|first_accept[i]) accept_mask_q[i] <= above_out(first_accept[i]);
      end
    end
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_check_in
    `LK_ASSERT(LateIsRequest, (req_late_i[i] & ~req_i[i]) == '0)
    `LK_ASSERT(OneMatchPerInput, $onehot0(match_o[i]))
    `LK_ASSERT(MatchRequested, (match_o[i] & ~req_i[i]) == '0)
    `LK_ASSERT(InMatchedAgrees, in_matched_o[i] == (|match_o[i]))
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_check_out
    in_vec_t column;
    for (genvar i = 0; i < NUM_IN; i++) begin : g_bit
      assign column[i] = match_o[i][o];
    end
    `LK_ASSERT(OneMatchPerOutput, $onehot0(column))
  end
endmodule
