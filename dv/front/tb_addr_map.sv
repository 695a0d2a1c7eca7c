// Address maps of every build width
module tb_addr_map
  import lk_pkg::*;
(
    input  map_cfg_t                            cfg_i,
    input  logic                                closed_i,
    input  logic     [AXI_ADDR_W-1:0]           addr_i,
    output logic     [           3:0][PC_W-1:0] pc_o,
    output pc_addr_t [           3:0]           pc_addr_o,
    output region_t  [           3:0]           region_o,
    output logic     [           3:0]           decerr_o
);
  for (genvar width = 0; width < 4; width++) begin : g_map
    lk_addr_map #(
        .NUM_PCS(1 << width)
    ) u_map (
        .cfg_i    (cfg_i),
        .closed_i (closed_i),
        .addr_i   (addr_i),
        .pc_o     (pc_o[width]),
        .pc_addr_o(pc_addr_o[width]),
        .region_o (region_o[width]),
        .decerr_o (decerr_o[width])
    );
  end
endmodule
