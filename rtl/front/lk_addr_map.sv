// System address to pseudo-channel address
module lk_addr_map
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  map_cfg_t                  cfg_i,
    input  logic                      closed_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The byte offset takes no part in the map
    input  logic     [AXI_ADDR_W-1:0] addr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [      PC_W-1:0] pc_o,
    output pc_addr_t                  pc_addr_o,
    output region_t                   region_o,
    output logic                      decerr_o
);
  localparam int unsigned PcBits = $clog2(NUM_PCS);
  localparam int unsigned UsedLineW = PC_LINE_W + PcBits;
  localparam int unsigned RegionSumW = REGION_W + 2;
  localparam int unsigned PcFieldW = (PcBits > 0) ? PcBits : 1;

  typedef logic [LINE_ADDR_W-1:0] line_t;

  line_t                  line;
  line_t                  low_mask;
  logic  [  PcFieldW-1:0] pc_field;
  logic  [ PC_LINE_W-1:0] local_line;
  logic  [   GROUP_W-1:0] group;
  logic  [     COL_W-1:0] col;
  logic  [      BA_W-1:0] bank;
  logic  [     ROW_W-1:0] row;
  logic  [      PC_W-1:0] pc_raw;
  logic  [      PC_W-1:0] pc_swizzle;
  logic                   upper_set;
  logic  [RegionSumW-1:0] region_sum;

  assign line = addr_i[AXI_ADDR_W-1:LINE_OFFSET_W];

  // Remove the PC bits at the granule
  assign low_mask = (line_t'(1) << cfg_i.granule) - line_t'(1);
  assign local_line = PC_LINE_W'((line & low_mask) | ((line >> PcBits) & ~low_mask));
  assign pc_field = PcFieldW'(line >> cfg_i.granule);

  // Split the PC-local line
  assign row = local_line[PC_LINE_W-1-:ROW_W];
  assign bank = local_line[COL_W+GROUP_W+:BA_W];

  always_comb begin
    if (cfg_i.order == MAP_COLUMN_LOW) begin
      col   = local_line[0+:COL_W];
      group = local_line[COL_W+:GROUP_W];
    end else begin
      group = local_line[0+:GROUP_W];
      col   = local_line[GROUP_W+:COL_W];
    end
  end

  // Keep only the PC bits this build uses
  if (PcBits > 0) begin : g_pc_bits
    assign pc_raw = PC_W'(pc_field);
    assign pc_swizzle = PC_W'(row[GROUP_W+BA_W+:PcBits]);
  end else begin : g_single_pc
    logic unused_pc_field;
    assign unused_pc_field = ^pc_field;
    assign pc_raw = '0;
    assign pc_swizzle = '0;
  end

  if (UsedLineW < LINE_ADDR_W) begin : g_upper
    assign upper_set = |line[LINE_ADDR_W-1:UsedLineW];
  end else begin : g_no_upper
    assign upper_set = 1'b0;
  end

  // Swizzle with low row bits
  always_comb begin
    pc_o = pc_raw;
    pc_addr_o.row = row;
    pc_addr_o.sid = group[GROUP_W-1-:SID_W];
    pc_addr_o.bg = group[0+:BG_W];
    pc_addr_o.ba = bank;
    pc_addr_o.col = col;
    if (cfg_i.xor_en) begin
      pc_o = pc_raw ^ pc_swizzle;
      {pc_addr_o.sid, pc_addr_o.bg} = group ^ row[0+:GROUP_W];
      pc_addr_o.ba = bank ^ row[GROUP_W+:BA_W];
    end
  end

  // Region and capacity check, and every access while the boot flow holds the map closed
  assign region_o   = row[REGION_ROW_LSB+:REGION_W];
  assign region_sum = RegionSumW'(region_o) + RegionSumW'(cfg_i.carve_k);
  assign decerr_o   = closed_i || upper_set || (region_sum >= RegionSumW'(NUM_REGIONS));
endmodule
