// OLS row parity of one word
module lk_ols_parity
  import lk_pkg::*;
  import lk_ols_h_pkg::*;
(
    input  logic [  WORD_W-1:0] data_i,
    output logic [NUM_ROWS-1:0] parity_o
);
  for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
    assign parity_o[row] = ^(data_i & H_ROW[row]);
  end
endmodule
