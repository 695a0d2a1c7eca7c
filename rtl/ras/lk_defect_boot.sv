// Boot flow over a range of regions
module lk_defect_boot
  import lk_pkg::*;
  import lk_defect_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    start_i,
    input  boot_steps_t                             steps_i,
    input  logic        [              MAX_PCS-1:0] pc_mask_i,
    input  region_t                                 first_i,
    input  region_t                                 last_i,
    output logic                                    march_start_o,
    input  logic                                    march_busy_i,
    output logic                                    store_o,
    output logic                                    load_o,
    input  logic                                    xfer_done_i,
    output logic                                    select_start_o,
    input  logic                                    select_busy_i,
    output logic                                    lookup_o,
    input  profile_id_t                             lookup_profile_i,
    input  logic        [lk_ras_pkg::SLOT_ID_W-1:0] lookup_slot_i,
    input  slot_class_t [         NUM_PROFILES-1:0] profile_class_i,
    output logic                                    fill_start_o,
    output slot_class_t                             fill_class_o,
    output logic        [lk_ras_pkg::SLOT_ID_W-1:0] fill_slot_o,
    input  logic                                    fill_busy_i,
    output logic        [                 PC_W-1:0] pc_o,
    output region_t                                 region_o,
    output logic                                    busy_o,
    output logic                                    done_o,
    output boot_step_e                              step_o,
    output logic        [                     15:0] count_o,
    output logic        [                     31:0] cycles_o
);
  `include "lk_assert.svh"

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_PC,
    ST_MARCH,
    ST_MARCH_WAIT,
    ST_STORE,
    ST_STORE_WAIT,
    ST_SELECT,
    ST_LOAD,
    ST_LOAD_WAIT,
    ST_SELECT_GO,
    ST_SELECT_WAIT,
    ST_LOOKUP,
    ST_LOOKUP_READ,
    ST_LOOKUP_WAIT,
    ST_FILL,
    ST_FILL_WAIT,
    ST_NEXT
  } state_e;

  state_e                                  state_q;
  boot_steps_t                             steps_q;
  logic        [              MAX_PCS-1:0] pc_mask_q;
  region_t                                 first_q;
  region_t                                 last_q;
  logic        [                 PC_W-1:0] pc_q;
  region_t                                 region_q;
  logic                                    done_q;
  boot_step_e                              step_q;
  logic        [                     15:0] count_q;
  logic        [                     31:0] cycles_q;
  slot_class_t                             fill_class_q;
  logic        [lk_ras_pkg::SLOT_ID_W-1:0] fill_slot_q;
  logic                                    last_pc;

  assign last_pc = (32'(pc_q) == NUM_PCS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      steps_q <= '0;
      pc_mask_q <= '0;
      first_q <= '0;
      last_q <= '0;
      pc_q <= '0;
      region_q <= '0;
      done_q <= 1'b0;
      step_q <= BOOT_IDLE;
      count_q <= '0;
      cycles_q <= '0;
      fill_class_q <= '0;
      fill_slot_q <= '0;
    end else begin
      if (state_q != ST_IDLE) cycles_q <= cycles_q + 1'b1;

      unique case (state_q)
        ST_IDLE: begin
          if (start_i) begin
            steps_q <= steps_i;
            pc_mask_q <= pc_mask_i;
            first_q <= first_i;
            last_q <= last_i;
            pc_q <= '0;
            region_q <= first_i;
            done_q <= 1'b0;
            count_q <= '0;
            cycles_q <= '0;
            state_q <= ST_PC;
          end
        end

        // Skip PCs outside the mask, one per cycle
        ST_PC: begin
          if (pc_mask_q[pc_q]) begin
            state_q <= ST_MARCH;
          end else if (last_pc) begin
            state_q <= ST_IDLE;
            step_q  <= BOOT_IDLE;
            done_q  <= 1'b1;
          end else begin
            pc_q <= pc_q + 1'b1;
          end
        end

        // Test the region, which leaves its erasure list
        ST_MARCH: begin
          if (steps_q.march) begin
            step_q  <= BOOT_MARCH;
            state_q <= ST_MARCH_WAIT;
          end else begin
            state_q <= ST_SELECT;
          end
        end

        ST_MARCH_WAIT: if (!march_busy_i) state_q <= ST_STORE;

        // Keep the list in the carve-out
        ST_STORE: state_q <= ST_STORE_WAIT;

        ST_STORE_WAIT: if (xfer_done_i) state_q <= ST_SELECT;

        // Select its rows, install the profile and take a slot, from the stored list without a march
        ST_SELECT: begin
          if (steps_q.select) begin
            step_q  <= BOOT_SELECT;
            state_q <= steps_q.march ? ST_SELECT_GO : ST_LOAD;
          end else begin
            state_q <= ST_LOOKUP;
          end
        end

        ST_LOAD: state_q <= ST_LOAD_WAIT;

        ST_LOAD_WAIT: if (xfer_done_i) state_q <= ST_SELECT_GO;

        ST_SELECT_GO: state_q <= ST_SELECT_WAIT;

        ST_SELECT_WAIT: if (!select_busy_i) state_q <= ST_LOOKUP;

        // Read the region's slot, then write zeros over the region and the slot
        ST_LOOKUP: begin
          if (steps_q.fill) begin
            step_q  <= BOOT_FILL;
            state_q <= ST_LOOKUP_READ;
          end else begin
            state_q <= ST_NEXT;
          end
        end

        ST_LOOKUP_READ: state_q <= ST_LOOKUP_WAIT;

        ST_LOOKUP_WAIT: begin
          fill_class_q <= profile_class_i[lookup_profile_i];
          fill_slot_q <= lookup_slot_i;
          state_q <= ST_FILL;
        end

        ST_FILL: state_q <= ST_FILL_WAIT;

        ST_FILL_WAIT: if (!fill_busy_i) state_q <= ST_NEXT;

        // Step to the next region, then to the next PC of the mask
        ST_NEXT: begin
          count_q <= count_q + 1'b1;
          if (region_q != last_q) begin
            region_q <= region_q + 1'b1;
            state_q  <= ST_MARCH;
          end else if (last_pc) begin
            state_q <= ST_IDLE;
            step_q  <= BOOT_IDLE;
            done_q  <= 1'b1;
          end else begin
            region_q <= first_q;
            pc_q <= pc_q + 1'b1;
            state_q <= ST_PC;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign march_start_o = (state_q == ST_MARCH) && steps_q.march;
  assign store_o = (state_q == ST_STORE);
  assign load_o = (state_q == ST_LOAD);
  assign select_start_o = (state_q == ST_SELECT_GO);
  assign lookup_o = (state_q == ST_LOOKUP) && steps_q.fill;
  assign fill_start_o = (state_q == ST_FILL);
  assign fill_class_o = fill_class_q;
  assign fill_slot_o = fill_slot_q;
  assign pc_o = pc_q;
  assign region_o = region_q;
  assign busy_o = (state_q != ST_IDLE);
  assign done_o = done_q;
  assign step_o = step_q;
  assign count_o = count_q;
  assign cycles_o = cycles_q;

  `LK_ASSERT(StartWhenIdle, start_i |-> state_q == ST_IDLE)
  `LK_ASSERT(PcInRange, busy_o |-> 32'(pc_q) < NUM_PCS)
  `LK_ASSERT(MarchSeenBusy, state_q == ST_MARCH_WAIT && $past(state_q) == ST_MARCH |-> march_busy_i)
  `LK_ASSERT(SelectSeenBusy, state_q == ST_SELECT_WAIT && $past(state_q)
                             == ST_SELECT_GO |-> select_busy_i)
  `LK_ASSERT(FillSeenBusy, state_q == ST_FILL_WAIT && $past(state_q) == ST_FILL |-> fill_busy_i)
endmodule
