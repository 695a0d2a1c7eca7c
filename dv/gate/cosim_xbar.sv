// Switch netlist against RTL
module cosim_xbar
  import lk_pkg::*;
#(
    parameter int unsigned CYCLES = 20000
);
  localparam int unsigned NumPorts = 2;
  localparam int unsigned NumPcs = 2;
  localparam int unsigned RspW = $bits(rd_rsp_t);
  localparam int unsigned ReqW = $bits(host_req_t);
  localparam int unsigned WdataW = $bits(wdata_t);
  localparam int unsigned LineIdW = 1 + TAG_W;
  localparam int unsigned NumIds = 1 << LineIdW;

  logic                                           clk_i;
  logic                                           rst_ni;
  logic        [     NumPorts-1:0]                req_valid;
  host_req_t   [     NumPorts-1:0]                req;
  wdata_t      [     NumPorts-1:0]                wdb_rd_data;
  logic        [       NumPcs-1:0]                pc_host_credit;
  logic        [       NumPcs-1:0]                pc_wr_credit;
  logic        [       NumPcs-1:0][MAX_PORTS-1:0] pc_rsp_avail;
  logic        [       NumPcs-1:0]                pc_rsp_valid;
  rd_rsp_t     [       NumPcs-1:0]                pc_rsp;

  // RTL outputs
  logic        [     NumPorts-1:0]                rtl_req_ready;
  logic        [     NumPorts-1:0]                rtl_wdb_rd_valid;
  logic        [     NumPorts-1:0][    WDB_W-1:0] rtl_wdb_rd_idx;
  logic        [     NumPorts-1:0]                rtl_wr_accept_valid;
  logic        [     NumPorts-1:0][    TAG_W-1:0] rtl_wr_accept_tag;
  logic        [     NumPorts-1:0]                rtl_rsp_valid;
  rd_rsp_t     [     NumPorts-1:0]                rtl_rsp;
  logic        [       NumPcs-1:0]                rtl_pc_req_valid;
  host_req_t   [       NumPcs-1:0]                rtl_pc_req;
  logic        [       NumPcs-1:0]                rtl_pc_wdata_valid;
  wdata_t      [       NumPcs-1:0]                rtl_pc_wdata;
  logic        [       NumPcs-1:0]                rtl_pc_rsp_pop;
  logic        [       NumPcs-1:0][   PORT_W-1:0] rtl_pc_rsp_pop_port;

  // Netlist outputs
  logic        [     NumPorts-1:0]                gate_req_ready;
  logic        [     NumPorts-1:0]                gate_wdb_rd_valid;
  logic        [     NumPorts-1:0][    WDB_W-1:0] gate_wdb_rd_idx;
  logic        [     NumPorts-1:0]                gate_wr_accept_valid;
  logic        [     NumPorts-1:0][    TAG_W-1:0] gate_wr_accept_tag;
  logic        [     NumPorts-1:0]                gate_rsp_valid;
  logic        [NumPorts*RspW-1:0]                gate_rsp;
  logic        [       NumPcs-1:0]                gate_pc_req_valid;
  logic        [  NumPcs*ReqW-1:0]                gate_pc_req;
  logic        [       NumPcs-1:0]                gate_pc_wdata_valid;
  logic        [NumPcs*WdataW-1:0]                gate_pc_wdata;
  logic        [       NumPcs-1:0]                gate_pc_rsp_pop;
  logic        [       NumPcs-1:0][   PORT_W-1:0] gate_pc_rsp_pop_port;

  // Line IDs that each port has in the switch
  logic        [     NumPorts-1:0][   NumIds-1:0] held;

  int unsigned                                    cycle;
  int unsigned                                    mismatches;
  int unsigned                                    compared;

  lk_xbar #(
      .NUM_PORTS(NumPorts),
      .NUM_PCS  (NumPcs)
  ) u_rtl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_ready_o      (rtl_req_ready),
      .wdb_rd_valid_o   (rtl_wdb_rd_valid),
      .wdb_rd_idx_o     (rtl_wdb_rd_idx),
      .wdb_rd_data_i    (wdb_rd_data),
      .wr_accept_valid_o(rtl_wr_accept_valid),
      .wr_accept_tag_o  (rtl_wr_accept_tag),
      .rsp_valid_o      (rtl_rsp_valid),
      .rsp_o            (rtl_rsp),
      .pc_req_valid_o   (rtl_pc_req_valid),
      .pc_req_o         (rtl_pc_req),
      .pc_wdata_valid_o (rtl_pc_wdata_valid),
      .pc_wdata_o       (rtl_pc_wdata),
      .pc_host_credit_i (pc_host_credit),
      .pc_wr_credit_i   (pc_wr_credit),
      .pc_rsp_avail_i   (pc_rsp_avail),
      .pc_rsp_pop_o     (rtl_pc_rsp_pop),
      .pc_rsp_pop_port_o(rtl_pc_rsp_pop_port),
      .pc_rsp_valid_i   (pc_rsp_valid),
      .pc_rsp_i         (pc_rsp)
  );

  lk_xbar_netlist u_gate (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_ready_o      (gate_req_ready),
      .wdb_rd_valid_o   (gate_wdb_rd_valid),
      .wdb_rd_idx_o     (gate_wdb_rd_idx),
      .wdb_rd_data_i    (wdb_rd_data),
      .wr_accept_valid_o(gate_wr_accept_valid),
      .wr_accept_tag_o  (gate_wr_accept_tag),
      .rsp_valid_o      (gate_rsp_valid),
      .rsp_o            (gate_rsp),
      .pc_req_valid_o   (gate_pc_req_valid),
      .pc_req_o         (gate_pc_req),
      .pc_wdata_valid_o (gate_pc_wdata_valid),
      .pc_wdata_o       (gate_pc_wdata),
      .pc_host_credit_i (pc_host_credit),
      .pc_wr_credit_i   (pc_wr_credit),
      .pc_rsp_avail_i   (pc_rsp_avail),
      .pc_rsp_pop_o     (gate_pc_rsp_pop),
      .pc_rsp_pop_port_o(gate_pc_rsp_pop_port),
      .pc_rsp_valid_i   (pc_rsp_valid),
      .pc_rsp_i         (pc_rsp)
  );

  initial clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  task automatic compare(input string name, input logic [1023:0] rtl, input logic [1023:0] gate);
    compared++;
    if (rtl !== gate) begin
      mismatches++;
      if (mismatches <= 20)
        $display(
            "FAIL: cycle %0d: %s is %0h in RTL and %0h in the netlist", cycle, name, rtl, gate
        );
    end
  endtask

  // Compare every VALID and READY, and each payload while its VALID is high
  task automatic compare_outputs();
    compare("req_ready_o", 1024'(rtl_req_ready), 1024'(gate_req_ready));
    compare("wdb_rd_valid_o", 1024'(rtl_wdb_rd_valid), 1024'(gate_wdb_rd_valid));
    compare("wr_accept_valid_o", 1024'(rtl_wr_accept_valid), 1024'(gate_wr_accept_valid));
    compare("rsp_valid_o", 1024'(rtl_rsp_valid), 1024'(gate_rsp_valid));
    compare("pc_req_valid_o", 1024'(rtl_pc_req_valid), 1024'(gate_pc_req_valid));
    compare("pc_wdata_valid_o", 1024'(rtl_pc_wdata_valid), 1024'(gate_pc_wdata_valid));
    compare("pc_rsp_pop_o", 1024'(rtl_pc_rsp_pop), 1024'(gate_pc_rsp_pop));
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (rtl_wdb_rd_valid[p])
        compare("wdb_rd_idx_o", 1024'(rtl_wdb_rd_idx[p]), 1024'(gate_wdb_rd_idx[p]));
      if (rtl_wr_accept_valid[p]) begin
        compare("wr_accept_tag_o", 1024'(rtl_wr_accept_tag[p]), 1024'(gate_wr_accept_tag[p]));
      end
      if (rtl_rsp_valid[p]) compare("rsp_o", 1024'(rtl_rsp[p]), 1024'(gate_rsp[p*RspW+:RspW]));
    end
    for (int unsigned c = 0; c < NumPcs; c++) begin
      if (rtl_pc_req_valid[c])
        compare("pc_req_o", 1024'(rtl_pc_req[c]), 1024'(gate_pc_req[c*ReqW+:ReqW]));
      if (rtl_pc_wdata_valid[c]) begin
        compare("pc_wdata_o", 1024'(rtl_pc_wdata[c]), 1024'(gate_pc_wdata[c*WdataW+:WdataW]));
      end
      if (rtl_pc_rsp_pop[c]) begin
        compare("pc_rsp_pop_port_o", 1024'(rtl_pc_rsp_pop_port[c]), 1024'(gate_pc_rsp_pop_port[c]));
      end
    end
  endtask

  // Name a line by the buffer entry that it holds in its port
  function automatic logic [LineIdW-1:0] line_id(input host_req_t line);
    return {line.write, line.write ? line.wdb_idx : line.tag};
  endfunction

  // Free the IDs of the lines that reached their PC in this cycle
  task automatic free_delivered();
    for (int unsigned c = 0; c < NumPcs; c++) begin
      if (rtl_pc_req_valid[c] && 32'(rtl_pc_req[c].port) < NumPorts) begin
        held[rtl_pc_req[c].port][line_id(rtl_pc_req[c])] = 1'b0;
      end
    end
  endtask

  // Draw every input at random, with a request to a PC that exists. A request names a line ID that
  // its port does not have in the switch, as the reorder and write-data buffers of a port ensure.
  task automatic drive_inputs();
    for (int unsigned p = 0; p < NumPorts; p++) begin
      req_valid[p] = ($urandom % 3) == 0;
      req[p] = host_req_t'({$urandom, $urandom});
      req[p].pc = PC_W'($urandom % NumPcs);
      if (held[p][line_id(req[p])]) req_valid[p] = 1'b0;
      if (req_valid[p] && rtl_req_ready[p]) held[p][line_id(req[p])] = 1'b1;
      for (int unsigned word = 0; word < WdataW / 32; word++)
      wdb_rd_data[p][word*32+:32] = $urandom;
    end
    pc_host_credit = NumPcs'($urandom);
    pc_wr_credit   = NumPcs'($urandom);
    pc_rsp_valid   = NumPcs'($urandom);
    for (int unsigned c = 0; c < NumPcs; c++) begin
      pc_rsp_avail[c] = MAX_PORTS'($urandom);
      pc_rsp[c] = rd_rsp_t'({17{$urandom}});
    end
  endtask

  initial begin
    cycle = 0;
    mismatches = 0;
    compared = 0;
    rst_ni = 1'b0;
    req_valid = '0;
    pc_host_credit = '0;
    pc_wr_credit = '0;
    pc_rsp_avail = '0;
    pc_rsp_valid = '0;
    held = '0;
    $display("cosim: lk_xbar against its netlist for %0d cycles of random inputs", CYCLES);

    // Reset both copies
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;

    // Compare before each new set of inputs
    repeat (CYCLES) begin
      @(negedge clk_i);
      compare_outputs();
      free_delivered();
      drive_inputs();
      cycle++;
      if (cycle % 5000 == 0) $display("cosim: cycle %0d, %0d mismatches", cycle, mismatches);
    end

    $display("cosim: %0d comparisons, %0d mismatches", compared, mismatches);
    if (mismatches == 0) $display("PASS");
    else $display("FAIL: %0d mismatches", mismatches);
    $finish;
  end
endmodule
