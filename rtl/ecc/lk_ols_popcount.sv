// Population count
module lk_ols_popcount #(
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned COUNT_W = $clog2(WIDTH + 1)
) (
    input  logic [  WIDTH-1:0] bits_i,
    output logic [COUNT_W-1:0] count_o
);
  localparam int unsigned LEVELS = $clog2(WIDTH);
  localparam int unsigned LEAVES = 1 << LEVELS;

  // Node n adds nodes 2n + 1 and 2n + 2, and leaves start at LEAVES - 1
  logic [COUNT_W-1:0] node_sum[2*LEAVES-1];

  for (genvar leaf = 0; leaf < LEAVES; leaf++) begin : g_leaf
    if (leaf < WIDTH) begin : g_bit
      assign node_sum[LEAVES-1+leaf] = COUNT_W'(bits_i[leaf]);
    end else begin : g_pad
      assign node_sum[LEAVES-1+leaf] = '0;
    end
  end

  for (genvar node = 0; node < LEAVES - 1; node++) begin : g_node
    assign node_sum[node] = node_sum[2*node+1] + node_sum[2*node+2];
  end

  assign count_o = node_sum[0];
endmodule
