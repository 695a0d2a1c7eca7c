// System address to pseudo-channel address
module lk_addr_map
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  map_cfg_t                cfg_i,
    input  logic [AXI_ADDR_W-1:0]   addr_i,
    output logic [PC_W-1:0]         pc_o,
    output pc_addr_t                pc_addr_o,
    output region_t                 region_o,
    output logic                    decerr_o
);
endmodule
