// Formal harness of lk_axi_fifo
module fv_axi_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 3
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [31:0] stim_i,
    output logic [31:0] reach_o
);
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned HeadWait = 3;

  logic                         push;
  logic                         pop;
  logic [ WIDTH-1:0]            data_in;
  logic                         valid;
  logic [ WIDTH-1:0]            data_out;
  logic                         full;
  logic                         empty;

  logic [ DEPTH-1:0][WIDTH-1:0] model_q;
  logic [CountW-1:0]            count_q;
  logic [       1:0]            wait_q;

  // Push only when not full and pop only a valid head, as every user of the FIFO does
  assign push    = stim_i[0] && !full;
  assign pop     = stim_i[1] && valid;
  assign data_in = stim_i[2+:WIDTH];

  lk_axi_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (data_in),
      .pop_i  (pop),
      .valid_o(valid),
      .data_o (data_out),
      .full_o (full),
      .empty_o(empty)
  );

  // Count the shadow queue and the cycles its head waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      wait_q  <= '0;
    end else begin
      count_q <= count_q + CountW'(push) - CountW'(pop);
      wait_q  <= (count_q != '0 && !valid) ? wait_q + 1'b1 : '0;
    end
  end

  // Shift out on a pop and append behind the entries kept
  always_ff @(posedge clk_i) begin
    if (pop) begin
      for (int unsigned entry = 0; entry + 1 < DEPTH; entry++) model_q[entry] <= model_q[entry+1];
    end
    if (push) model_q[count_q-CountW'(pop)] <= data_in;
  end

  assign reach_o = {28'hfffffff, full && pop, push && pop, full, valid};

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assert (count_q <= CountW'(DEPTH));
      assert (full == (count_q == CountW'(DEPTH)));
      assert (empty == (count_q == '0));
      assert (!valid || count_q != '0);
      assert (!valid || data_out == model_q[0]);
      assert (wait_q < 2'(HeadWait));
    end
  end
`else
  CountBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(DEPTH));
  FullExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full == (count_q == CountW'(DEPTH)));
  EmptyExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty == (count_q == '0));
  NoUnderflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> count_q != '0);
  HeadInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid |-> data_out == model_q[0]);
  HeadArrives :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q != '0 |-> ##[0:2] valid);
`endif
endmodule
