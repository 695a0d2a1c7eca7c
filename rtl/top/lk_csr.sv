// APB4 register port
module lk_csr
  import lk_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_PCS   = 8
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          psel_i,
    input  logic                                          penable_i,
    input  logic                                          pwrite_i,
    input  logic         [  APB_ADDR_W-1:0]               paddr_i,
    input  logic         [  APB_DATA_W-1:0]               pwdata_i,
    input  logic         [APB_DATA_W/8-1:0]               pstrb_i,
    output logic                                          pready_o,
    output logic         [  APB_DATA_W-1:0]               prdata_o,
    output logic                                          pslverr_o,
    output map_cfg_t                                      map_cfg_o,
    output logic                                          map_hold_o,
    input  logic         [   NUM_PORTS-1:0]               port_idle_i,
    input  logic         [     NUM_PCS-1:0]               pc_idle_i,
    output timing_t                                       timing_shadow_o,
    output logic         [     NUM_PCS-1:0]               timing_apply_req_o,
    input  logic         [     NUM_PCS-1:0]               timing_apply_ack_i,
    output sched_cfg_t                                    sched_cfg_o,
    output refresh_cfg_t                                  refresh_cfg_o,
    output power_cfg_t                                    power_cfg_o,
    output logic         [             2:0]               ecc_e_o,
    input  logic         [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i,
    output logic                                          init_start_o,
    input  logic         [     NUM_PCS-1:0]               init_done_i,
    input  power_state_e [     NUM_PCS-1:0]               power_state_i,
    input  logic         [             1:0]               temp_i,
    output reg_req_t                                      ras_reg_req_o,
    input  reg_rsp_t                                      ras_reg_rsp_i,
    output reg_req_t                                      defect_reg_req_o,
    input  reg_rsp_t                                      defect_reg_rsp_i,
    input  logic                                          ras_irq_i,
    output logic                                          irq_o
);
  `include "lk_assert.svh"

  localparam int unsigned REG_W = APB_DATA_W;
  localparam int unsigned STRB_W = APB_DATA_W / 8;
  localparam logic [REG_W-1:0] ID_VALUE = 32'h4C4B_0100;

  // Windows, selected by paddr[15:12]
  localparam logic [3:0] WIN_CSR = 4'h0;
  localparam logic [3:0] WIN_RAS = 4'h1;
  localparam logic [3:0] WIN_DEFECT = 4'h2;

  // Controller window offsets
  typedef logic [REG_ADDR_W-1:0] offset_t;
  localparam offset_t OFS_ID = 12'h000;
  localparam offset_t OFS_BUILD = 12'h004;
  localparam offset_t OFS_INIT_CTRL = 12'h010;
  localparam offset_t OFS_INIT_STATUS = 12'h014;
  localparam offset_t OFS_IDLE_STATUS = 12'h018;
  localparam offset_t OFS_POWER_STATUS = 12'h01C;
  localparam offset_t OFS_TEMP = 12'h020;
  localparam offset_t OFS_MAP_CFG = 12'h030;
  localparam offset_t OFS_MAP_STATUS = 12'h034;
  localparam offset_t OFS_TIMING0 = 12'h040;
  localparam offset_t OFS_TIMING_APPLY = 12'h060;
  localparam offset_t OFS_TIMING_STATUS = 12'h064;
  localparam offset_t OFS_SCHED_CFG = 12'h080;
  localparam offset_t OFS_REFRESH_CFG = 12'h084;
  localparam offset_t OFS_POWER_CFG = 12'h088;
  localparam offset_t OFS_PD_IDLE = 12'h08C;
  localparam offset_t OFS_SR_IDLE = 12'h090;
  localparam offset_t OFS_ECC_CFG = 12'h094;
  localparam offset_t OFS_MAINT_CFG = 12'h098;
  localparam offset_t OFS_CCOL_IDLE = 12'h09C;
  localparam offset_t OFS_IRQ_RAW = 12'h0A0;
  localparam offset_t OFS_IRQ_STATUS = 12'h0A4;
  localparam offset_t OFS_IRQ_ENABLE = 12'h0A8;
  localparam offset_t OFS_PROFILE_BASE = 12'h100;
  localparam offset_t OFS_PROFILE_LAST = 12'h17C;

  // Read-write registers, stored as whole words
  localparam int unsigned RW_INIT_CTRL = 0;
  localparam int unsigned RW_MAP_CFG = 1;
  localparam int unsigned RW_TIMING0 = 2;
  localparam int unsigned TIMING_WORDS = 7;
  localparam int unsigned RW_SCHED_CFG = RW_TIMING0 + TIMING_WORDS;
  localparam int unsigned RW_REFRESH_CFG = RW_SCHED_CFG + 1;
  localparam int unsigned RW_POWER_CFG = RW_SCHED_CFG + 2;
  localparam int unsigned RW_PD_IDLE = RW_SCHED_CFG + 3;
  localparam int unsigned RW_SR_IDLE = RW_SCHED_CFG + 4;
  localparam int unsigned RW_ECC_CFG = RW_SCHED_CFG + 5;
  localparam int unsigned RW_IRQ_ENABLE = RW_SCHED_CFG + 6;
  localparam int unsigned RW_MAINT_CFG = RW_SCHED_CFG + 7;
  localparam int unsigned RW_CCOL_IDLE = RW_SCHED_CFG + 8;
  localparam int unsigned NUM_RW = RW_CCOL_IDLE + 1;
  localparam int unsigned RW_IDX_W = $clog2(NUM_RW);

  // Interrupt sources
  localparam int unsigned IRQ_INIT_DONE = 0;
  localparam int unsigned IRQ_MAP_APPLIED = 1;
  localparam int unsigned IRQ_TIMING_APPLIED = 2;
  localparam int unsigned IRQ_RAS = 3;
  localparam int unsigned NUM_IRQ = 4;
  localparam int unsigned NUM_LATCHED_IRQ = 3;

  // Field limits
  localparam int unsigned GRANULE_MAX = 6;
  localparam int unsigned ECC_E_MAX = 3;
  localparam int unsigned CCD_L_MIN = 2;

  typedef logic [REG_W-1:0] word_t;
  typedef word_t [TIMING_WORDS-1:0] timing_words_t;
  typedef word_t [NUM_RW-1:0] rw_words_t;

  typedef enum logic [1:0] {
    APB_IDLE    = 2'd0,
    APB_LOCAL   = 2'd1,
    APB_FORWARD = 2'd2,
    APB_REPLY   = 2'd3
  } apb_state_e;

  // Convert between timing words and timing_t
  function automatic timing_words_t pack_timing(input timing_t t);
    timing_words_t w;
    w = '0;
    w[0][5:0] = t.rcd;
    w[0][13:8] = t.rp;
    w[0][21:16] = t.ras;
    w[0][29:24] = t.rc;
    w[1][5:0] = t.rrd_s;
    w[1][13:8] = t.rrd_l;
    w[1][21:16] = t.faw;
    w[2][5:0] = t.ccd_s;
    w[2][13:8] = t.ccd_l;
    w[2][21:16] = t.wtr_s;
    w[2][29:24] = t.wtr_l;
    w[3][5:0] = t.rtw;
    w[3][13:8] = t.wr;
    w[3][21:16] = t.rtp;
    w[3][29:24] = t.rrefd;
    w[4][11:0] = t.refi;
    w[4][24:16] = t.rfcab;
    w[5][8:0] = t.rfcpb;
    w[5][24:16] = t.xs;
    w[6][5:0] = t.xp;
    w[6][13:8] = t.rl;
    w[6][21:16] = t.wl;
    return w;
  endfunction

  function automatic timing_t unpack_timing(input timing_words_t w);
    timing_t t;
    t.rcd = w[0][5:0];
    t.rp = w[0][13:8];
    t.ras = w[0][21:16];
    t.rc = w[0][29:24];
    t.rrd_s = w[1][5:0];
    t.rrd_l = w[1][13:8];
    t.faw = w[1][21:16];
    t.ccd_s = w[2][5:0];
    t.ccd_l = w[2][13:8];
    t.wtr_s = w[2][21:16];
    t.wtr_l = w[2][29:24];
    t.rtw = w[3][5:0];
    t.wr = w[3][13:8];
    t.rtp = w[3][21:16];
    t.rrefd = w[3][29:24];
    t.refi = w[4][11:0];
    t.rfcab = w[4][24:16];
    t.rfcpb = w[5][8:0];
    t.xs = w[5][24:16];
    t.xp = w[6][5:0];
    t.rl = w[6][13:8];
    t.wl = w[6][21:16];
    return t;
  endfunction

  function automatic logic timing_legal(input timing_t t);
    return (t.rcd != 0) && (t.rp != 0) && (t.ras != 0) && (t.rc != 0) && (t.rrd_s != 0) &&
        (t.rrd_l != 0) && (t.faw != 0) && (t.ccd_s != 0) && (32'(t.ccd_l) >= CCD_L_MIN) &&
        (t.wtr_s != 0) && (t.wtr_l != 0) && (t.rtw != 0) && (t.wr != 0) && (t.rtp != 0) &&
        (t.refi != 0) && (t.rfcab != 0) && (t.rfcpb != 0) && (t.rrefd != 0) && (t.xp != 0) &&
        (t.xs != 0) && (t.rl != 0) && (t.wl != 0);
  endfunction

  // Extract the fields of the other words
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of a register word carry no field
  function automatic map_cfg_t map_of(input word_t w);
    map_cfg_t m;
    m.granule = w[2:0];
    m.order   = map_order_e'(w[4]);
    m.xor_en  = w[5];
    m.carve_k = w[16+:REGION_W+1];
    return m;
  endfunction

  function automatic sched_cfg_t sched_of(input word_t w, input word_t maint);
    sched_cfg_t s;
    s.age_cap = w[9:0];
    s.maint_age_cap = maint[9:0];
    s.wr_high = w[21:16];
    s.wr_low = w[29:24];
    return s;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset values and writable bits
  // Each function assigns one result and returns once, because Verilator counts no line coverage on a
  // case arm that ends in its own return.
  function automatic word_t rw_reset(input int unsigned idx);
    timing_words_t timing_words;
    word_t value;
    timing_words = pack_timing(TIMING_DEFAULT);
    case (idx)
      RW_INIT_CTRL: value = 32'h1;
      RW_MAP_CFG:
      value = {
        5'd0,
        MAP_CFG_DEFAULT.carve_k,
        10'd0,
        MAP_CFG_DEFAULT.xor_en,
        MAP_CFG_DEFAULT.order,
        1'b0,
        MAP_CFG_DEFAULT.granule
      };
      RW_SCHED_CFG:
      value = {
        2'd0,
        SCHED_CFG_DEFAULT.wr_low,
        2'd0,
        SCHED_CFG_DEFAULT.wr_high,
        6'd0,
        SCHED_CFG_DEFAULT.age_cap
      };
      RW_REFRESH_CFG: value = {30'd0, REFRESH_CFG_DEFAULT.mode, REFRESH_CFG_DEFAULT.enable};
      RW_POWER_CFG: value = {30'd0, POWER_CFG_DEFAULT.sr_enable, POWER_CFG_DEFAULT.pd_enable};
      RW_PD_IDLE: value = {16'd0, POWER_CFG_DEFAULT.pd_idle};
      RW_SR_IDLE: value = {12'd0, POWER_CFG_DEFAULT.sr_idle};
      RW_ECC_CFG: value = 32'd1;
      RW_MAINT_CFG: value = {22'd0, SCHED_CFG_DEFAULT.maint_age_cap};
      RW_CCOL_IDLE: value = {16'd0, POWER_CFG_DEFAULT.ccol_idle};
      default: value = '0;
    endcase
    if (idx >= RW_TIMING0 && idx < RW_TIMING0 + TIMING_WORDS) value = timing_words[idx-RW_TIMING0];
    return value;
  endfunction

  function automatic word_t rw_mask(input int unsigned idx);
    timing_words_t timing_bits;
    word_t mask;
    timing_bits = pack_timing('1);
    case (idx)
      RW_INIT_CTRL: mask = 32'h0000_0001;
      RW_MAP_CFG: mask = 32'h07FF_0037;
      RW_SCHED_CFG: mask = 32'h3F3F_03FF;
      RW_REFRESH_CFG: mask = 32'h0000_0003;
      RW_POWER_CFG: mask = 32'h0000_0003;
      RW_PD_IDLE: mask = 32'h0000_FFFF;
      RW_SR_IDLE: mask = 32'h000F_FFFF;
      RW_ECC_CFG: mask = 32'h0000_0007;
      RW_MAINT_CFG: mask = 32'h0000_03FF;
      RW_CCOL_IDLE: mask = 32'h0000_FFFF;
      RW_IRQ_ENABLE: mask = 32'(2 ** NUM_IRQ - 1);
      default: mask = '0;
    endcase
    if (idx >= RW_TIMING0 && idx < RW_TIMING0 + TIMING_WORDS) mask = timing_bits[idx-RW_TIMING0];
    return mask;
  endfunction

  // State
  apb_state_e                          apb_state_d;
  apb_state_e                          apb_state_q;
  rw_words_t                           rw_d;
  rw_words_t                           rw_q;
  map_cfg_t                            map_cfg_d;
  map_cfg_t                            map_cfg_q;
  logic                                map_pending_d;
  logic                                map_pending_q;
  logic          [        NUM_PCS-1:0] apply_pending_d;
  logic          [        NUM_PCS-1:0] apply_pending_q;
  logic          [NUM_LATCHED_IRQ-1:0] irq_raw_d;
  logic          [NUM_LATCHED_IRQ-1:0] irq_raw_q;
  logic                                all_done_q;
  logic                                irq_q;

  // Transfer decoded in the setup cycle
  word_t                               rdata_d;
  word_t                               rdata_q;
  logic                                error_d;
  logic                                error_q;
  logic                                commit_d;
  logic                                commit_q;
  logic          [       RW_IDX_W-1:0] commit_idx_d;
  logic          [       RW_IDX_W-1:0] commit_idx_q;
  logic                                commit_rw_d;
  logic                                commit_rw_q;
  logic                                commit_apply_d;
  logic                                commit_apply_q;
  logic                                commit_clear_d;
  logic                                commit_clear_q;
  word_t                               commit_value_d;
  word_t                               commit_value_q;
  logic                                reply_ras_d;
  logic                                reply_ras_q;
  reg_req_t                            ras_req_d;
  reg_req_t                            ras_req_q;
  reg_req_t                            defect_req_d;
  reg_req_t                            defect_req_q;

  // Decode
  logic          [                3:0] window;
  offset_t                             offset;
  logic                                aligned;
  word_t                               byte_mask;
  logic          [        NUM_IRQ-1:0] irq_raw;
  logic          [        NUM_IRQ-1:0] irq_status;
  logic          [      2*NUM_PCS-1:0] power_bits;
  logic                                local_hit;
  logic                                local_rw;
  logic                                local_writable;
  logic          [       RW_IDX_W-1:0] local_idx;
  word_t                               local_rdata;
  logic                                local_value_ok;
  rw_words_t                           candidate;
  timing_words_t                       candidate_timing;
  logic          [                2:0] candidate_granule;
  logic          [         REGION_W:0] candidate_carve_k;
  sched_cfg_t                          candidate_sched;
  logic                                map_ok;
  logic                                sched_ok;
  logic                                ecc_ok;
  word_t                               merged;
  logic                                timing_access;
  logic                                apply_done;
  logic                                map_apply;
  logic          [NUM_LATCHED_IRQ-1:0] irq_set;
  logic          [NUM_LATCHED_IRQ-1:0] irq_clear;
  logic                                access;

  assign window  = paddr_i[APB_ADDR_W-1-:4];
  assign offset  = paddr_i[REG_ADDR_W-1:0];
  assign aligned = (paddr_i[1:0] == 2'b00);
  assign access  = psel_i && penable_i;

  always_comb begin
    for (int unsigned b = 0; b < STRB_W; b++) byte_mask[8*b+:8] = {8{pstrb_i[b]}};
  end

  always_comb begin
    irq_raw = NUM_IRQ'(irq_raw_q);
    irq_raw[IRQ_RAS] = ras_irq_i;
  end
  assign irq_status = irq_raw & rw_q[RW_IRQ_ENABLE][NUM_IRQ-1:0];

  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) power_bits[2*c+:2] = power_state_i[c];
  end

  // Decode the controller window
  always_comb begin
    local_hit = 1'b1;
    local_rw = 1'b0;
    local_writable = 1'b0;
    local_idx = '0;
    local_rdata = '0;
    timing_access = 1'b0;

    if (offset >= OFS_TIMING0 && offset < OFS_TIMING0 + offset_t'(4 * TIMING_WORDS)) begin
      local_rw = 1'b1;
      local_writable = 1'b1;
      local_idx = RW_IDX_W'(RW_TIMING0) + RW_IDX_W'(offset[4:2]);
      timing_access = 1'b1;
    end else if (offset >= OFS_PROFILE_BASE && offset <= OFS_PROFILE_LAST) begin
      local_rdata = profile_mask_i[offset[6:4]][32*offset[3:2]+:32];
    end else begin
      case (offset)
        OFS_ID: local_rdata = ID_VALUE;
        OFS_BUILD: local_rdata = {16'd0, 8'(NUM_PCS), 8'(NUM_PORTS)};
        OFS_INIT_CTRL: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_INIT_CTRL);
        end
        OFS_INIT_STATUS: local_rdata = 32'(init_done_i);
        OFS_IDLE_STATUS: local_rdata = {16'd0, 8'(port_idle_i), 8'(pc_idle_i)};
        OFS_POWER_STATUS: local_rdata = 32'(power_bits);
        OFS_TEMP: local_rdata = 32'(temp_i);
        OFS_MAP_CFG: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_MAP_CFG);
        end
        OFS_MAP_STATUS: local_rdata = 32'(map_pending_q);
        OFS_TIMING_APPLY: begin
          local_writable = 1'b1;
          timing_access  = 1'b1;
        end
        OFS_TIMING_STATUS: local_rdata = 32'(apply_pending_q);
        OFS_SCHED_CFG: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_SCHED_CFG);
        end
        OFS_REFRESH_CFG: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_REFRESH_CFG);
        end
        OFS_POWER_CFG: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_POWER_CFG);
        end
        OFS_PD_IDLE: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_PD_IDLE);
        end
        OFS_SR_IDLE: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_SR_IDLE);
        end
        OFS_ECC_CFG: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_ECC_CFG);
        end
        OFS_MAINT_CFG: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_MAINT_CFG);
        end
        OFS_CCOL_IDLE: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_CCOL_IDLE);
        end
        OFS_IRQ_RAW: local_rdata = 32'(irq_raw);
        OFS_IRQ_STATUS: begin
          local_rdata = 32'(irq_status);
          local_writable = 1'b1;
        end
        OFS_IRQ_ENABLE: begin
          local_rw  = 1'b1;
          local_idx = RW_IDX_W'(RW_IRQ_ENABLE);
        end
        default: local_hit = 1'b0;
      endcase
      local_writable = local_writable || local_rw;
    end

    if (local_rw) local_rdata = rw_q[local_idx];
  end

  // Check the write rules on the merged word
  always_comb begin
    merged = (rw_q[local_idx] & ~byte_mask) | (pwdata_i & byte_mask);
    candidate = rw_q;
    candidate[local_idx] = merged;
    candidate_timing = candidate[RW_TIMING0+:TIMING_WORDS];
    candidate_granule = map_of(candidate[RW_MAP_CFG]).granule;
    candidate_carve_k = map_of(candidate[RW_MAP_CFG]).carve_k;
    candidate_sched = sched_of(candidate[RW_SCHED_CFG], candidate[RW_MAINT_CFG]);
    map_ok = (32'(candidate_granule) <= GRANULE_MAX) && (32'(candidate_carve_k) <= NUM_REGIONS);
    sched_ok = (candidate_sched.age_cap != 0) && (candidate_sched.maint_age_cap != 0) && (32'(candidate_sched.wr_high) <= HOST_WR_SLOTS) &&
        (candidate_sched.wr_low < candidate_sched.wr_high);
    ecc_ok = (32'(candidate[RW_ECC_CFG][2:0]) <= ECC_E_MAX);
    local_value_ok = timing_legal(unpack_timing(candidate_timing)) && map_ok && sched_ok && ecc_ok;
  end

  // Decode in the setup cycle, then answer
  always_comb begin
    apb_state_d = apb_state_q;
    rdata_d = '0;
    error_d = 1'b0;
    commit_d = 1'b0;
    commit_idx_d = local_idx;
    commit_rw_d = 1'b0;
    commit_apply_d = 1'b0;
    commit_clear_d = 1'b0;
    commit_value_d = '0;
    reply_ras_d = reply_ras_q;
    ras_req_d = '0;
    defect_req_d = '0;

    unique case (apb_state_q)
      APB_IDLE: begin
        if (psel_i) begin
          apb_state_d = APB_LOCAL;
          if (window == WIN_RAS || window == WIN_DEFECT) begin
            // Refuse what the sub-bus cannot carry in the reply cycle, so that every transfer to these
            // windows takes one wait state
            apb_state_d = APB_FORWARD;
            reply_ras_d = (window == WIN_RAS);
            if (!aligned || (pwrite_i && pstrb_i != '1)) begin
              error_d = 1'b1;
            end else begin
              ras_req_d = '{
                  valid: (window == WIN_RAS),
                  write: pwrite_i,
                  addr: offset,
                  wdata: pwdata_i
              };
              defect_req_d = '{
                  valid: (window == WIN_DEFECT),
                  write: pwrite_i,
                  addr: offset,
                  wdata: pwdata_i
              };
            end
          end else if (!aligned) begin
            error_d = 1'b1;
          end else if (window != WIN_CSR || !local_hit) begin
            error_d = 1'b1;
          end else if (!pwrite_i) begin
            rdata_d = local_rdata;
          end else if (!local_writable || !local_value_ok ||
                       (timing_access && apply_pending_q != '0)) begin
            error_d = 1'b1;
          end else begin
            commit_d = (pstrb_i != '0);
            commit_rw_d = local_rw;
            commit_apply_d = (offset == OFS_TIMING_APPLY) && pwdata_i[0] && pstrb_i[0];
            commit_clear_d = (offset == OFS_IRQ_STATUS);
            commit_value_d = local_rw ? merged : (pwdata_i & byte_mask);
          end
        end
      end
      APB_LOCAL: apb_state_d = APB_IDLE;
      APB_FORWARD: apb_state_d = APB_REPLY;
      APB_REPLY: apb_state_d = APB_IDLE;
      default: apb_state_d = APB_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_state_q <= APB_IDLE;
      rdata_q <= '0;
      error_q <= 1'b0;
      commit_q <= 1'b0;
      commit_idx_q <= '0;
      commit_rw_q <= 1'b0;
      commit_apply_q <= 1'b0;
      commit_clear_q <= 1'b0;
      commit_value_q <= '0;
      reply_ras_q <= 1'b0;
      ras_req_q <= '0;
      defect_req_q <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      ras_req_q <= ras_req_d;
      defect_req_q <= defect_req_d;
      reply_ras_q <= reply_ras_d;
      if (apb_state_q == APB_IDLE) begin
        rdata_q <= rdata_d;
        error_q <= error_d;
        commit_q <= commit_d;
        commit_idx_q <= commit_idx_d;
        commit_rw_q <= commit_rw_d;
        commit_apply_q <= commit_apply_d;
        commit_clear_q <= commit_clear_d;
        commit_value_q <= commit_value_d;
      end
    end
  end

  // Update registers at the end of the access cycle
  logic write_now;
  assign write_now  = (apb_state_q == APB_LOCAL) && access && commit_q;

  assign map_apply  = map_pending_q && (&port_idle_i) && (&pc_idle_i);
  assign apply_done = (apply_pending_q != '0) && ((apply_pending_q & ~timing_apply_ack_i) == '0);

  always_comb begin
    rw_d = rw_q;
    map_cfg_d = map_cfg_q;
    map_pending_d = map_pending_q;
    apply_pending_d = apply_pending_q & ~timing_apply_ack_i;
    irq_set = '0;
    irq_clear = '0;

    // Apply a held map once everything is idle
    if (map_apply) begin
      map_cfg_d = map_of(rw_q[RW_MAP_CFG]);
      map_pending_d = 1'b0;
    end

    // Latch events
    irq_set[IRQ_MAP_APPLIED] = map_apply;
    irq_set[IRQ_TIMING_APPLIED] = apply_done;
    irq_set[IRQ_INIT_DONE] = (&init_done_i) && !all_done_q;

    // Apply software writes
    if (write_now) begin
      for (int unsigned i = 0; i < NUM_RW; i++) begin
        if (commit_rw_q && 32'(commit_idx_q) == i) rw_d[i] = commit_value_q & rw_mask(i);
      end
      if (commit_rw_q && 32'(commit_idx_q) == RW_MAP_CFG) map_pending_d = 1'b1;
      if (commit_apply_q) apply_pending_d = '1;
      if (commit_clear_q) irq_clear = commit_value_q[NUM_LATCHED_IRQ-1:0];
    end

    // An event in the cycle of its clear keeps the bit set
    irq_raw_d = (irq_raw_q & ~irq_clear) | irq_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NUM_RW; i++) rw_q[i] <= rw_reset(i);
      map_cfg_q <= MAP_CFG_DEFAULT;
      map_pending_q <= 1'b0;
      apply_pending_q <= '0;
      irq_raw_q <= '0;
      all_done_q <= 1'b0;
      irq_q <= 1'b0;
    end else begin
      rw_q <= rw_d;
      map_cfg_q <= map_cfg_d;
      map_pending_q <= map_pending_d;
      apply_pending_q <= apply_pending_d;
      irq_raw_q <= irq_raw_d;
      all_done_q <= &init_done_i;
      irq_q <= (irq_status != '0);
    end
  end

  // Drive the APB response
  assign pready_o = (apb_state_q == APB_LOCAL) || (apb_state_q == APB_REPLY);

  always_comb begin
    prdata_o  = '0;
    pslverr_o = 1'b0;
    if (apb_state_q == APB_LOCAL) begin
      prdata_o  = rdata_q;
      pslverr_o = error_q;
    end else if (apb_state_q == APB_REPLY && error_q) begin
      pslverr_o = 1'b1;
    end else if (apb_state_q == APB_REPLY) begin
      prdata_o  = reply_ras_q ? ras_reg_rsp_i.rdata : defect_reg_rsp_i.rdata;
      pslverr_o = reply_ras_q ? ras_reg_rsp_i.error : defect_reg_rsp_i.error;
    end
  end

  // Drive the configuration outputs
  assign map_cfg_o = map_cfg_q;
  assign map_hold_o = map_pending_q;
  assign timing_shadow_o = unpack_timing(rw_q[RW_TIMING0+:TIMING_WORDS]);
  assign timing_apply_req_o = apply_pending_q;
  assign sched_cfg_o = sched_of(rw_q[RW_SCHED_CFG], rw_q[RW_MAINT_CFG]);
  assign refresh_cfg_o.enable = rw_q[RW_REFRESH_CFG][0];
  assign refresh_cfg_o.mode = ref_mode_e'(rw_q[RW_REFRESH_CFG][1]);
  assign power_cfg_o.pd_enable = rw_q[RW_POWER_CFG][0];
  assign power_cfg_o.sr_enable = rw_q[RW_POWER_CFG][1];
  assign power_cfg_o.pd_idle = rw_q[RW_PD_IDLE][15:0];
  assign power_cfg_o.sr_idle = rw_q[RW_SR_IDLE][19:0];
  assign power_cfg_o.ccol_idle = rw_q[RW_CCOL_IDLE][15:0];
  assign ecc_e_o = rw_q[RW_ECC_CFG][2:0];
  assign init_start_o = rw_q[RW_INIT_CTRL][0];
  assign ras_reg_req_o = ras_req_q;
  assign defect_reg_req_o = defect_req_q;
  assign irq_o = irq_q;

  // APB protocol
  `LK_ASSERT(EnableNeedsSelect, penable_i |-> psel_i)
  `LK_ASSERT(EnableAfterSetup, $rose(penable_i) |-> $past(psel_i && !penable_i))
  `LK_ASSERT(SetupThenAccess, psel_i && !penable_i |=> psel_i && penable_i)
  `LK_ASSERT(EnableDropsAfterReady, access && pready_o |=> !penable_i)
  `LK_ASSERT(RequestStable, psel_i && !(penable_i && pready_o) |=> $stable(paddr_i) && $stable
                            (pwrite_i) && $stable(pwdata_i) && $stable(pstrb_i))
  `LK_ASSERT_KNOWN(ReadyKnown, pready_o)
  `LK_ASSERT(ErrorKnown, pready_o |-> !$isunknown(pslverr_o))
  `LK_ASSERT(ReadDataKnown, pready_o && !pwrite_i |-> !$isunknown(prdata_o))
  `LK_ASSERT(ReadyOnlyInAccess, pready_o |-> psel_i)

  // Sub-bus and safe points
  `LK_ASSERT(OneWindowAtATime, !(ras_reg_req_o.valid && defect_reg_req_o.valid))
  `LK_ASSERT(ApplyAckOnlyWhenAsked, (timing_apply_ack_i & ~timing_apply_req_o) == '0)
  `LK_ASSERT(MapChangesWhenIdle, !$stable(map_cfg_o) |-> $past(map_apply))
  `LK_ASSERT(MapHeldWhilePending, map_pending_q |-> map_hold_o)
  `LK_ASSERT_KNOWN(IrqKnown, irq_o)
endmodule
