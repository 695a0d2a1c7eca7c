// Relative age of queue entries
module lk_sched_age
  import lk_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    alloc_i,
    input  logic [    ENTRY_W-1:0]                  alloc_idx_i,
    input  logic [SCHED_DEPTH-1:0]                  first_i,
    output logic [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] older_o,
    output logic [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] order_o
);
  // Only pairs i < j are kept: bit [i][j] is set when entry i is older than entry j
  logic [SCHED_DEPTH-1:0][SCHED_DEPTH-1:0] pair_d, pair_q;

  // Make a new entry younger than every other
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_pair
    always_comb begin
      pair_d[i] = pair_q[i];
      for (int j = 0; j < SCHED_DEPTH; j++) begin
        if (i >= j) pair_d[i][j] = 1'b0;
        else if (alloc_i && alloc_idx_i == ENTRY_W'(i)) pair_d[i][j] = 1'b0;
        else if (alloc_i && alloc_idx_i == ENTRY_W'(j)) pair_d[i][j] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pair_q <= '0;
    else pair_q <= pair_d;
  end

  // Expand to the full matrix: older_o[i][j] is set when entry j is older than entry i
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_older
    always_comb begin
      for (int j = 0; j < SCHED_DEPTH; j++) begin
        if (i < j) older_o[i][j] = !pair_q[i][j];
        else if (i > j) older_o[i][j] = pair_q[j][i];
        else older_o[i][j] = 1'b0;
      end
    end
  end

  // Order the picks by age with the flagged entries first: order_o[i][j] is set when entry j goes
  // before entry i. The flags are registered, so the order settles early in the cycle.
  for (genvar i = 0; i < SCHED_DEPTH; i++) begin : g_order
    assign order_o[i] = first_i[i] ? (first_i & older_o[i]) : (first_i | older_o[i]);
  end
endmodule
