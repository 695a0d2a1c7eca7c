// Simple dual-port RAM
module lk_ram_1r1w #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the assertions and the macro row register read rst_ni, so a synthesized flop array leaves it unused
    input  logic              rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);
  `include "lk_assert.svh"

`ifdef SYNTHESIS
  // Synthesis refuses arrays above this size, so they go to register file macros
  localparam int unsigned MAX_FLOP_BITS = 4096;
  localparam bit USE_MACROS = DEPTH * WIDTH > MAX_FLOP_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // Flop array
  if (!USE_MACROS) begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    // Write port, then registered read; a read of the address written in the same cycle returns the old word
    always_ff @(posedge clk_i) begin
      if (we_i) mem_q[waddr_i] <= wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) rdata_q <= mem_q[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

`ifdef SYNTHESIS
  // Macro grid
  if (USE_MACROS) begin : g_macro
    localparam int unsigned MACRO_DEPTH = 64;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDR_W = 6;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned GRID_ADDR_W = ROW_W + MACRO_ADDR_W;
    localparam int unsigned GRID_WIDTH = COLS * MACRO_WIDTH;

    logic [GRID_ADDR_W-1:0] waddr_grid;
    logic [GRID_ADDR_W-1:0] raddr_grid;
    logic [GRID_WIDTH-1:0] wdata_grid;
    logic [ROWS-1:0][WIDTH-1:0] rdata_rows;
    logic [ROW_W-1:0] read_row_q;

    // Split addresses into macro row and word
    assign waddr_grid = GRID_ADDR_W'(waddr_i);
    assign raddr_grid = GRID_ADDR_W'(raddr_i);
    assign wdata_grid = GRID_WIDTH'(wdata_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic write_enable;
      logic read_enable;
      /* verilator lint_off UNUSEDSIGNAL */
      // The last column is partly used when WIDTH is not a multiple of the macro width
      logic [GRID_WIDTH-1:0] rdata_row;
      /* verilator lint_on UNUSEDSIGNAL */

      assign write_enable = we_i && (waddr_grid[GRID_ADDR_W-1-:ROW_W] == ROW_W'(row));
      assign read_enable  = re_i && (raddr_grid[GRID_ADDR_W-1-:ROW_W] == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeregfile_64x64 u_macro (
            .wclk     (clk_i),
            .wen_in   (write_enable),
            .waddr_in (waddr_grid[MACRO_ADDR_W-1:0]),
            .wdata_in (wdata_grid[col*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (clk_i),
            .ren_in   (read_enable),
            .raddr_in (raddr_grid[MACRO_ADDR_W-1:0]),
            .rdata_out(rdata_row[col*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end

      assign rdata_rows[row] = rdata_row[WIDTH-1:0];
    end

    // Hold the row of the last read, as a macro holds its output between reads
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) read_row_q <= '0;
      else if (re_i) read_row_q <= raddr_grid[GRID_ADDR_W-1-:ROW_W];
    end

    assign rdata_o = rdata_rows[read_row_q];
  end
`endif

  `LK_ASSERT(WriteAddrInRange, we_i |-> (32'(waddr_i) < DEPTH))
  `LK_ASSERT(ReadAddrInRange, re_i |-> (32'(raddr_i) < DEPTH))
endmodule
