// Bank state and timing counters
module lk_timing
  import lk_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  timing_t     timing_i,
    input  row_cmd_t    row_cmd_i,
    input  col_cmd_t    col_cmd_i,
    output tim_status_t status_o
);
endmodule
