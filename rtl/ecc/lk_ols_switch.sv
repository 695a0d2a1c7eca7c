// Inline slot switch network
module lk_ols_switch
  import lk_pkg::*;
#(
    parameter  bit          EXPAND = 1'b0,
    localparam int unsigned STAGES = $clog2(INLINE_W)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The top 2^stage positions of a stage have no partner, so their route bits are always zero
    input  logic [  STAGES-1:0][INLINE_W-1:0] route_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [INLINE_W-1:0]               data_i,
    output logic [INLINE_W-1:0]               data_o
);
  logic [INLINE_W-1:0] step_data[STAGES+1];

  assign step_data[0] = data_i;

  for (genvar step = 0; step < STAGES; step++) begin : g_step
    // Compact with the short shifts first and expand in the reverse order
    localparam int unsigned STAGE = EXPAND ? STAGES - 1 - step : step;
    localparam int unsigned DISTANCE = 1 << STAGE;

    for (genvar position = 0; position < INLINE_W; position++) begin : g_position
      if (EXPAND && position >= DISTANCE) begin : g_up
        assign step_data[step+1][position] = route_i[STAGE][position-DISTANCE] ?
            step_data[step][position-DISTANCE] : step_data[step][position];
      end else if (!EXPAND && position + DISTANCE < INLINE_W) begin : g_down
        assign step_data[step+1][position] = route_i[STAGE][position] ?
            step_data[step][position+DISTANCE] : step_data[step][position];
      end else begin : g_hold
        assign step_data[step+1][position] = step_data[step][position];
      end
    end
  end

  assign data_o = step_data[STAGES];
endmodule
