// Check-column cache array and slot poison
module lk_cbcache_array
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic       read_valid_i,
    input  cb_line_t   read_line_i,
    output cb_column_t read_data_o,
    output cb_flags_t  read_flags_o,

    input  logic       wb_valid_i,
    input  cb_line_t   wb_line_i,
    output cb_column_t wb_data_o,
    output cb_flags_t  wb_flags_o,

    input logic       write_valid_i,
    input cb_line_t   write_line_i,
    input cb_slot_t   write_slot_i,
    input cb_banks_t  write_banks_i,
    input logic       write_poison_i,
    input cb_column_t write_data_i,

    input logic       fill_valid_i,
    input cb_line_t   fill_line_i,
    input cb_flags_t  fill_flags_i,
    input cb_column_t fill_data_i,

    output logic busy_o
);
  `include "lk_assert.svh"

  localparam int unsigned COPIES = 2;

  logic [CB_FILL_LAG-1:0] pipe_valid_q;
  cb_write_t [CB_FILL_LAG-1:0] pipe_q;
  cb_write_t land;
  logic land_valid;
  cb_flags_t [CB_LINES-1:0] flags_q;

  logic [CB_BANKS-1:0] bank_we;
  cb_line_t bank_waddr;
  cb_column_t bank_wdata;
  logic [COPIES-1:0] copy_re;
  cb_line_t [COPIES-1:0] copy_raddr;
  cb_column_t [COPIES-1:0] copy_rdata;

  cb_banks_t [COPIES-1:0] forward_banks_d;
  cb_banks_t [COPIES-1:0] forward_banks_q;
  cb_column_t [COPIES-1:0] forward_data_d;
  cb_column_t [COPIES-1:0] forward_data_q;
  cb_flags_t [COPIES-1:0] flags_d;
  cb_flags_t [COPIES-1:0] flags_out_q;

  // Delay slot writes to the fill depth
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pipe_valid_q <= '0;
    else pipe_valid_q <= {pipe_valid_q[CB_FILL_LAG-2:0], write_valid_i};
  end

  always_ff @(posedge clk_i) begin
    pipe_q[0].line   <= write_line_i;
    pipe_q[0].slot   <= write_slot_i;
    pipe_q[0].banks  <= write_banks_i;
    pipe_q[0].poison <= write_poison_i;
    pipe_q[0].data   <= write_data_i;
    for (int unsigned stage = 1; stage < CB_FILL_LAG; stage++) pipe_q[stage] <= pipe_q[stage-1];
  end

  assign land = pipe_q[CB_FILL_LAG-1];
  assign land_valid = pipe_valid_q[CB_FILL_LAG-1];

  // Drive the shared write port from the fill or the landing slot write
  always_comb begin
    bank_we = '0;
    bank_waddr = land.line;
    bank_wdata = land.data;
    if (fill_valid_i) begin
      bank_we = '1;
      bank_waddr = fill_line_i;
      bank_wdata = fill_data_i;
    end else if (land_valid) begin
      bank_we = land.banks;
    end
  end

  // Keep the poison flags beside the array
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q <= '0;
    end else begin
      if (land_valid) flags_q[land.line][land.slot] <= land.poison;
      if (fill_valid_i) flags_q[fill_line_i] <= fill_flags_i;
    end
  end

  // Read slot accesses from copy 0 and writebacks from copy 1
  assign copy_re[0] = read_valid_i;
  assign copy_raddr[0] = read_line_i;
  assign copy_re[1] = wb_valid_i;
  assign copy_raddr[1] = wb_line_i;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    for (genvar bank = 0; bank < CB_BANKS; bank++) begin : g_bank
      lk_ram_1r1w #(
          .DEPTH(CB_LINES),
          .WIDTH(CB_BANK_W)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (bank_we[bank]),
          .waddr_i(bank_waddr),
          .wdata_i(bank_wdata[bank]),
          .re_i   (copy_re[copy]),
          .raddr_i(copy_raddr[copy]),
          .rdata_o(copy_rdata[copy][bank])
      );
    end
  end

  // Forward what the array does not hold yet, which is the slot writes in the delay pipe, the one landing now
  // and a fill written now. A read then sees every write presented in an earlier cycle.
  always_comb begin
    for (int unsigned copy = 0; copy < COPIES; copy++) begin
      forward_banks_d[copy] = '0;
      forward_data_d[copy] = '0;
      flags_d[copy] = flags_q[copy_raddr[copy]];
      if (fill_valid_i && fill_line_i == copy_raddr[copy]) begin
        forward_banks_d[copy] = '1;
        forward_data_d[copy] = fill_data_i;
        flags_d[copy] = fill_flags_i;
      end
      for (int stage = CB_FILL_LAG - 1; stage >= 0; stage--) begin
        if (pipe_valid_q[stage] && pipe_q[stage].line == copy_raddr[copy]) begin
          for (int unsigned bank = 0; bank < CB_BANKS; bank++) begin
            if (pipe_q[stage].banks[bank]) begin
              forward_banks_d[copy][bank] = 1'b1;
              forward_data_d[copy][bank]  = pipe_q[stage].data[bank];
            end
          end
          flags_d[copy][pipe_q[stage].slot] = pipe_q[stage].poison;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) forward_banks_q <= '0;
    else forward_banks_q <= forward_banks_d;
  end

  always_ff @(posedge clk_i) begin
    forward_data_q <= forward_data_d;
    flags_out_q <= flags_d;
  end

  // Merge forwarded banks over the array
  always_comb begin
    for (int unsigned bank = 0; bank < CB_BANKS; bank++) begin
      read_data_o[bank] = forward_banks_q[0][bank] ? forward_data_q[0][bank] : copy_rdata[0][bank];
      wb_data_o[bank]   = forward_banks_q[1][bank] ? forward_data_q[1][bank] : copy_rdata[1][bank];
    end
  end

  assign read_flags_o = flags_out_q[0];
  assign wb_flags_o   = flags_out_q[1];

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned stage = 0; stage < CB_FILL_LAG; stage++) busy_o |= pipe_valid_q[stage];
  end

  // A fill and a landing slot write come from different column commands, so they never share a cycle
  `LK_ASSERT(OneArrayWrite, !(fill_valid_i && land_valid))
  `LK_ASSERT(SlotWriteBanks, write_valid_i |-> write_banks_i != '0)
endmodule
