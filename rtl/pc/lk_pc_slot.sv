// Slot accesses at read-latency depth
module lk_pc_slot
  import lk_pkg::*;
  import lk_cbcache_pkg::*;
(
    input  logic                               clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff samples the reset that clears every flop asynchronously
    input  logic                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          [           T_W-1:0] rl_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the command code, and the check-column reference of the column information
    input  col_cmd_t                           col_cmd_i,
    input  col_info_t                          col_info_i,
    input  col_info_t                          enc_user_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               enc_valid_i,
    input  cb_slot_data_t                      enc_slot_i,
    input  logic          [CB_UNPIN_PORTS-1:0] unpin_valid_i,
    input  cb_line_t      [CB_UNPIN_PORTS-1:0] unpin_line_i,
    output logic                               access_valid_o,
    output logic                               access_write_o,
    output cb_line_t                           access_line_o,
    output cb_slot_t                           access_slot_o,
    output cb_slot_data_t                      access_wdata_o,
    output logic                               access_poison_o,
    output logic          [CB_UNPIN_PORTS-1:0] unpin_valid_o,
    output cb_line_t      [CB_UNPIN_PORTS-1:0] unpin_line_o,
    output logic                               idle_o
);
  `include "lk_assert.svh"

  // RL is a 6-bit field, so every event lands within one turn of the ring
  localparam int unsigned RING_DEPTH = 1 << T_W;
  localparam int unsigned RING_W = T_W;

  typedef logic [RING_W-1:0] ring_idx_t;

  typedef struct packed {
    logic                          write;
    cb_line_t                      line;
    cb_slot_t                      slot;
    logic                          poison;
    cb_line_t [CB_UNPIN_PORTS-1:0] unpin_line;
    cb_slot_data_t                 wdata;
  } event_t;

  typedef struct packed {
    logic                          read;
    logic                          write;
    cb_line_t                      line;
    cb_slot_t                      slot;
    logic [CB_UNPIN_PORTS-1:0]     unpin_valid;
    cb_line_t [CB_UNPIN_PORTS-1:0] unpin_line;
  } early_t;

  early_t    [ CMD_DELAY-1:0]                     early_q;
  early_t                                         early_in;
  early_t                                         early_out;
  logic                                           write_now;
  logic                                           access_now;
  event_t                                         event_in;
  event_t                                         event_out;
  event_t                                         ram_rdata;
  event_t                                         bypass_q;
  logic                                           bypass_use_q;

  ring_idx_t                                      now_q;
  ring_idx_t                                      due;
  ring_idx_t                                      next_now;
  logic      [RING_DEPTH-1:0]                     access_due_q;
  logic      [RING_DEPTH-1:0][CB_UNPIN_PORTS-1:0] unpin_due_q;
  logic                                           ring_we;

  // Carry reads and releases to the PHY slot, where the encoder's slot of a write appears
  always_comb begin
    early_in = '0;
    early_in.read = col_cmd_i.cmd inside {COL_RD, COL_RDA} && col_info_i.ccol.pinned;
    early_in.write = col_cmd_i.cmd inside {COL_WR, COL_WRA} && col_info_i.ccol.pinned;
    early_in.line = col_info_i.ccol.line;
    early_in.slot = col_info_i.ccol.slot;
    early_in.unpin_valid = unpin_valid_i;
    early_in.unpin_line = unpin_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_q <= '0;
    end else begin
      early_q[0] <= early_in;
      for (int k = 1; k < CMD_DELAY; k++) early_q[k] <= early_q[k-1];
    end
  end

  assign early_out  = early_q[CMD_DELAY-1];
  assign write_now  = enc_valid_i && enc_user_i.ccol.pinned;
  assign access_now = write_now || early_out.read;

  always_comb begin
    event_in = '0;
    event_in.write = write_now;
    event_in.line = write_now ? enc_user_i.ccol.line : early_out.line;
    event_in.slot = write_now ? enc_user_i.ccol.slot : early_out.slot;
    event_in.poison = enc_user_i.poison;
    event_in.unpin_line = early_out.unpin_line;
    event_in.wdata = enc_slot_i;
  end

  // Hold each event RL cycles in a ring indexed by the cycle count
  assign due = now_q + ring_idx_t'(rl_i);
  assign next_now = now_q + 1'b1;
  assign ring_we = access_now || (|early_out.unpin_valid);

  lk_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH($bits(event_t))
  ) u_ring (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ring_we),
      .waddr_i(due),
      .wdata_i(event_in),
      .re_i   (1'b1),
      .raddr_i(next_now),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q        <= '0;
      access_due_q <= '0;
      unpin_due_q  <= '0;
      bypass_use_q <= 1'b0;
    end else begin
      now_q <= next_now;
      access_due_q[now_q] <= 1'b0;
      unpin_due_q[now_q] <= '0;
      if (ring_we) begin
        access_due_q[due] <= access_now;
        unpin_due_q[due]  <= early_out.unpin_valid;
      end
      bypass_use_q <= ring_we && due == next_now;
    end
  end

  // The RAM returns the old word when an event is due in the next cycle, so take it from a flop
  always_ff @(posedge clk_i) begin
    bypass_q <= event_in;
  end

  assign event_out = bypass_use_q ? bypass_q : ram_rdata;

  assign access_valid_o = access_due_q[now_q];
  assign access_write_o = event_out.write;
  assign access_line_o = event_out.line;
  assign access_slot_o = event_out.slot;
  assign access_wdata_o = event_out.wdata;
  assign access_poison_o = event_out.poison;
  assign unpin_valid_o = unpin_due_q[now_q];
  assign unpin_line_o = event_out.unpin_line;

  always_comb begin
    idle_o = !(|access_due_q) && !(|unpin_due_q) && !(|unpin_valid_i) && !early_in.read &&
        !early_in.write;
    for (int k = 0; k < CMD_DELAY; k++) begin
      idle_o = idle_o && !early_q[k].read && !early_q[k].write && !(|early_q[k].unpin_valid);
    end
  end

  `LK_ASSERT_KNOWN(AccessValidKnown, access_valid_o)
  `LK_ASSERT_KNOWN(UnpinValidKnown, unpin_valid_o)
  `LK_ASSERT(LatencyNotZero, ring_we |-> rl_i != '0)
  `LK_ASSERT(OneAccessPerCycle, !(write_now && early_out.read))
  `LK_ASSERT(WriteReachesSlot, early_out.write == write_now)
  `LK_ASSERT(LatencyStable, !$stable(rl_i) |-> $past(idle_o))
  `LK_ASSERT(DueSlotFree, ring_we |-> !access_due_q[due] && unpin_due_q[due] == '0)
endmodule
