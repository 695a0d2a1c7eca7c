// Clock gate
module lk_icg (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);
`ifdef SYNTHESIS
  ICGx1_ASAP7_75t_R u_cell (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic enable_latch;

  // Latch the enable while the clock is low
  always_latch begin
    if (!clk_i) enable_latch = en_i | test_en_i;
  end

  assign clk_o = clk_i & enable_latch;
`endif
endmodule
