// Patrol scrub, error log, retry accounting and online migration
module lk_ras
  import lk_pkg::*;
  import lk_ras_pkg::*;
#(
    parameter int unsigned NUM_PCS = 8
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  reg_req_t                                                     reg_req_i,
    output reg_rsp_t                                                     reg_rsp_o,
    output logic                                                         irq_o,
    input  logic                        [     NUM_PCS-1:0]               ecc_event_valid_i,
    input  ecc_event_t                  [     NUM_PCS-1:0]               ecc_event_i,
    output logic                        [     NUM_PCS-1:0]               maint_req_valid_o,
    output sched_req_t                  [     NUM_PCS-1:0]               maint_req_o,
    output maint_wdata_t                [     NUM_PCS-1:0]               maint_wdata_o,
    input  logic                        [     NUM_PCS-1:0]               maint_req_ready_i,
    input  logic                        [     NUM_PCS-1:0]               maint_rsp_valid_i,
    input  maint_rsp_t                  [     NUM_PCS-1:0]               maint_rsp_i,
    input  logic                                                         defect_req_valid_i,
    input  logic                        [        PC_W-1:0]               defect_req_pc_i,
    input  sched_req_t                                                   defect_req_i,
    input  maint_wdata_t                                                 defect_wdata_i,
    output logic                                                         defect_req_ready_o,
    output migr_state_t                 [     NUM_PCS-1:0]               migr_o,
    input  logic                        [     NUM_PCS-1:0]               migr_done_i,
    input  logic                        [     NUM_PCS-1:0][   TAG_W-1:0] migr_done_tag_i,
    input  logic                        [     NUM_PCS-1:0]               migr_done_poison_i,
    input  logic                        [     NUM_PCS-1:0]               migr_settled_i,
    input  logic                        [     NUM_PCS-1:0]               migr_host_empty_i,
    input  logic                                                         migrate_valid_i,
    output logic                                                         migrate_ready_o,
    input  logic                        [        PC_W-1:0]               migrate_pc_i,
    input  region_t                                                      migrate_region_i,
    input  region_entry_t                                                migrate_old_i,
    input  region_entry_t                                                migrate_new_i,
    output logic                                                         migrate_switch_valid_o,
    output logic                        [        PC_W-1:0]               migrate_switch_pc_o,
    output region_t                                                      migrate_switch_region_o,
    output logic                                                         migrate_release_valid_o,
    output logic                        [        PC_W-1:0]               migrate_release_pc_o,
    output region_t                                                      migrate_release_region_o,
    output logic                                                         persist_valid_o,
    output logic                        [        PC_W-1:0]               persist_pc_o,
    output region_t                                                      persist_region_o,
    output lk_defect_pkg::erasure_rec_t                                  persist_record_o,
    input  logic                                                         persist_ready_i,
    input  logic                                                         slot_exhausted_i,
    input  logic                        [NUM_PROFILES-1:0][NUM_ROWS-1:0] profile_mask_i
);
  `include "lk_assert.svh"

  localparam int unsigned REG_W = 32;
  localparam int unsigned PC_IDX_W = (NUM_PCS > 1) ? $clog2(NUM_PCS) : 1;
  typedef logic [REG_W-1:0] word_t;
  typedef logic [REG_ADDR_W-1:0] offset_t;

  // Window offsets
  localparam offset_t OFS_IRQ_RAW = 12'h000;
  localparam offset_t OFS_IRQ_STATUS = 12'h004;
  localparam offset_t OFS_IRQ_ENABLE = 12'h008;
  localparam offset_t OFS_CE_THRESHOLD = 12'h010;
  localparam offset_t OFS_SUSPECT_CTRL = 12'h030;
  localparam offset_t OFS_SUSPECT_RATE = 12'h034;
  localparam offset_t OFS_SCRUB_INTERVAL = 12'h020;
  localparam offset_t OFS_CE_COUNT = 12'h040;
  localparam offset_t OFS_UE_COUNT = 12'h060;
  localparam offset_t OFS_SCRUB_ADDR = 12'h080;
  localparam offset_t OFS_SCRUB_COUNT = 12'h0A0;
  localparam offset_t OFS_LOG_STATUS = 12'h100;
  localparam offset_t OFS_LOG_DROPPED = 12'h104;
  localparam offset_t OFS_LOG_HEAD0 = 12'h108;
  localparam offset_t OFS_LOG_HEAD1 = 12'h10C;
  localparam offset_t OFS_LOG_POP = 12'h110;
  localparam offset_t OFS_TSCRUB_COUNT = 12'h120;
  localparam offset_t OFS_PERSIST_COUNT = 12'h140;
  localparam offset_t OFS_MIGRATE_PACE = 12'h180;
  localparam offset_t OFS_MIGRATE_STATUS = 12'h184;
  localparam offset_t OFS_MIGRATE_REGION = 12'h188;
  localparam offset_t OFS_MIGRATE_COUNT = 12'h18C;
  localparam offset_t OFS_MIGRATE_POISON = 12'h190;
  localparam offset_t PER_PC_SPAN = 12'h020;

  // Interrupt sources
  localparam int unsigned IRQ_UE = 0;
  localparam int unsigned IRQ_CE_THRESHOLD = 1;
  localparam int unsigned IRQ_LOG_OVERFLOW = 2;
  localparam int unsigned IRQ_SLOT_EXHAUSTED = 3;
  localparam int unsigned NUM_IRQ = 4;

  // Register file
  logic         [                   NUM_IRQ-1:0]                irq_raw_d;
  logic         [                   NUM_IRQ-1:0]                irq_raw_q;
  logic         [                   NUM_IRQ-1:0]                irq_enable_q;
  logic                                                         irq_q;
  word_t                                                        ce_threshold_q;
  logic         [          SCRUB_INTERVAL_W-1:0]                scrub_interval_q;
  word_t        [                   NUM_PCS-1:0]                ce_count_d;
  word_t        [                   NUM_PCS-1:0]                ce_count_q;
  word_t        [                   NUM_PCS-1:0]                ue_count_d;
  word_t        [                   NUM_PCS-1:0]                ue_count_q;
  word_t        [                   NUM_PCS-1:0]                scrub_count_d;
  word_t        [                   NUM_PCS-1:0]                scrub_count_q;
  logic         [                   NUM_PCS-1:0]                ce_stepped_q;
  logic                                                         suspect_enable_q;
  logic         [lk_ras_suspect_pkg::RATE_W-1:0]                suspect_rate_q;
  word_t        [                   NUM_PCS-1:0]                tscrub_count_d;
  word_t        [                   NUM_PCS-1:0]                tscrub_count_q;
  word_t        [                   NUM_PCS-1:0]                persist_count_d;
  word_t        [                   NUM_PCS-1:0]                persist_count_q;
  word_t                                                        dropped_d;
  word_t                                                        dropped_q;
  logic         [               MIGR_PACE_W-1:0]                migrate_pace_q;
  word_t                                                        migrate_count_d;
  word_t                                                        migrate_count_q;
  word_t                                                        migrate_poison_d;
  word_t                                                        migrate_poison_q;
  reg_rsp_t                                                     rsp_q;
  logic                                                         head_read_q;
  logic                                                         head_word1_q;
  logic                                                         log_empty_q;

  // Register access decode
  offset_t                                                      offset;
  logic                                                         reg_write;
  logic         [                      PC_W-1:0]                pc_index;
  logic         [                  PC_IDX_W-1:0]                pc_slot;
  logic                                                         pc_in_range;
  logic                                                         hit;
  logic                                                         writable;
  logic                                                         head_read;
  word_t                                                        rdata;
  logic                                                         wr_irq_status;
  logic                                                         wr_irq_enable;
  logic                                                         wr_threshold;
  logic                                                         wr_interval;
  logic         [                   NUM_PCS-1:0]                wr_ce_count;
  logic         [                   NUM_PCS-1:0]                wr_ue_count;
  logic         [                   NUM_PCS-1:0]                wr_scrub_addr;
  logic         [                   NUM_PCS-1:0]                wr_scrub_count;
  logic                                                         wr_suspect_ctrl;
  logic                                                         wr_suspect_rate;
  logic         [                   NUM_PCS-1:0]                wr_tscrub_count;
  logic         [                   NUM_PCS-1:0]                wr_persist_count;
  logic                                                         wr_dropped;
  logic                                                         wr_pop;
  logic                                                         wr_migrate_pace;
  logic                                                         wr_migrate_count;
  logic                                                         wr_migrate_poison;

  // Events
  logic         [                   NUM_PCS-1:0]                ce_event;
  logic         [                   NUM_PCS-1:0]                ue_event;
  logic         [                   NUM_PCS-1:0]                threshold_hit;
  logic         [                   NUM_PCS-1:0]                scrub_done;
  logic         [               LOG_COUNT_W-1:0]                log_count;
  log_entry_t                                                   log_head;
  logic         [                        PC_W:0]                drop_count;

  // Scrubbers and arbiter
  logic         [                   NUM_PCS-1:0]                scrub_valid;
  sched_req_t   [                   NUM_PCS-1:0]                scrub_req;
  logic         [                   NUM_PCS-1:0]                scrub_ready;
  logic         [                   NUM_PCS-1:0][PC_LINE_W-1:0] scrub_addr;
  logic         [                   NUM_PCS-1:0]                scrub_rsp_valid;
  logic         [                   NUM_PCS-1:0]                defect_hit;
  logic         [                   NUM_PCS-1:0]                pick_defect;
  logic         [                   NUM_PCS-1:0]                scrub_side_valid;
  sched_req_t   [                   NUM_PCS-1:0]                scrub_side_req;
  logic         [                   NUM_PCS-1:0]                scrub_side_ready;
  logic         [                   NUM_PCS-1:0]                tscrub_step;
  logic         [                   NUM_PCS-1:0]                persist_step;

  // Migrator and port arbiter
  logic                                                         migr_valid;
  logic         [                      PC_W-1:0]                migr_pc;
  sched_req_t                                                   migr_req;
  logic                                                         migr_ready;
  migr_status_t                                                 migr_status;
  logic                                                         migr_released;
  logic                                                         migr_poisoned;
  logic         [                   NUM_PCS-1:0]                migr_hit;
  logic         [                   NUM_PCS-1:0]                scrub_blocked;
  logic         [                   NUM_PCS-1:0]                scrub_open;
  logic         [                   NUM_PCS-1:0]                pick_migrate;
  logic         [                   NUM_PCS-1:0]                pick_scrub;
  port_owner_e  [                   NUM_PCS-1:0]                owner_q;
  logic         [                   NUM_PCS-1:0]                scrub_turn_q;

  function automatic word_t saturating_step(input word_t value);
    return (value == '1) ? value : value + 1'b1;
  endfunction

  assign offset = reg_req_i.addr;
  assign reg_write = reg_req_i.valid && reg_req_i.write;
  assign pc_index = offset[2+:PC_W];
  assign pc_in_range = (32'(pc_index) < NUM_PCS);
  assign pc_slot = pc_index[PC_IDX_W-1:0];

  // Decode the window
  always_comb begin
    hit = 1'b1;
    writable = 1'b1;
    head_read = 1'b0;
    rdata = '0;
    wr_irq_status = 1'b0;
    wr_irq_enable = 1'b0;
    wr_threshold = 1'b0;
    wr_interval = 1'b0;
    wr_ce_count = '0;
    wr_ue_count = '0;
    wr_scrub_addr = '0;
    wr_scrub_count = '0;
    wr_suspect_ctrl = 1'b0;
    wr_suspect_rate = 1'b0;
    wr_tscrub_count = '0;
    wr_persist_count = '0;
    wr_dropped = 1'b0;
    wr_pop = 1'b0;
    wr_migrate_pace = 1'b0;
    wr_migrate_count = 1'b0;
    wr_migrate_poison = 1'b0;

    if (offset >= OFS_CE_COUNT && offset < OFS_SCRUB_COUNT + PER_PC_SPAN) begin
      hit = pc_in_range && (offset[1:0] == 2'b00);
      unique case (offset[REG_ADDR_W-1:5])
        OFS_CE_COUNT[REG_ADDR_W-1:5]: begin
          rdata = ce_count_q[pc_slot];
          wr_ce_count[pc_slot] = hit;
        end
        OFS_UE_COUNT[REG_ADDR_W-1:5]: begin
          rdata = ue_count_q[pc_slot];
          wr_ue_count[pc_slot] = hit;
        end
        OFS_SCRUB_ADDR[REG_ADDR_W-1:5]: begin
          rdata = REG_W'(scrub_addr[pc_slot]);
          wr_scrub_addr[pc_slot] = hit;
        end
        default: begin
          rdata = scrub_count_q[pc_slot];
          wr_scrub_count[pc_slot] = hit;
        end
      endcase
    end else if (offset >= OFS_TSCRUB_COUNT && offset < OFS_PERSIST_COUNT + PER_PC_SPAN) begin
      hit = pc_in_range && (offset[1:0] == 2'b00);
      if (offset < OFS_PERSIST_COUNT) begin
        rdata = tscrub_count_q[pc_slot];
        wr_tscrub_count[pc_slot] = hit;
      end else begin
        rdata = persist_count_q[pc_slot];
        wr_persist_count[pc_slot] = hit;
      end
    end else begin
      case (offset)
        OFS_IRQ_RAW: begin
          rdata = REG_W'(irq_raw_q);
          writable = 1'b0;
        end
        OFS_IRQ_STATUS: begin
          rdata = REG_W'(irq_raw_q & irq_enable_q);
          wr_irq_status = 1'b1;
        end
        OFS_IRQ_ENABLE: begin
          rdata = REG_W'(irq_enable_q);
          wr_irq_enable = 1'b1;
        end
        OFS_CE_THRESHOLD: begin
          rdata = ce_threshold_q;
          wr_threshold = 1'b1;
        end
        OFS_SCRUB_INTERVAL: begin
          rdata = REG_W'(scrub_interval_q);
          wr_interval = 1'b1;
        end
        OFS_SUSPECT_CTRL: begin
          rdata = REG_W'(suspect_enable_q);
          wr_suspect_ctrl = 1'b1;
        end
        OFS_SUSPECT_RATE: begin
          rdata = REG_W'(suspect_rate_q);
          wr_suspect_rate = 1'b1;
        end
        OFS_LOG_STATUS: begin
          rdata = REG_W'(log_count);
          writable = 1'b0;
        end
        OFS_LOG_DROPPED: begin
          rdata = dropped_q;
          wr_dropped = 1'b1;
        end
        OFS_LOG_HEAD0, OFS_LOG_HEAD1: begin
          head_read = 1'b1;
          writable  = 1'b0;
        end
        OFS_LOG_POP: wr_pop = 1'b1;
        OFS_MIGRATE_PACE: begin
          rdata = REG_W'(migrate_pace_q);
          wr_migrate_pace = 1'b1;
        end
        OFS_MIGRATE_STATUS: begin
          rdata = REG_W'({
            5'd0,
            migr_status.pc,
            1'b0,
            migr_status.in_flight,
            2'd0,
            migr_status.switched,
            migr_status.active,
            1'b0,
            migr_status.line
          });
          writable = 1'b0;
        end
        OFS_MIGRATE_REGION: begin
          rdata = REG_W'({
            1'b0, migr_status.new_profile, 1'b0, migr_status.old_profile, 6'd0, migr_status.region
          });
          writable = 1'b0;
        end
        OFS_MIGRATE_COUNT: begin
          rdata = migrate_count_q;
          wr_migrate_count = 1'b1;
        end
        OFS_MIGRATE_POISON: begin
          rdata = migrate_poison_q;
          wr_migrate_poison = 1'b1;
        end
        default: hit = 1'b0;
      endcase
    end
  end

  // Classify error events
  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      ce_event[c] = ecc_event_valid_i[c] && (ecc_event_i[c].kind == EVT_CE);
      ue_event[c] = ecc_event_valid_i[c] && (ecc_event_i[c].kind == EVT_UE);
      threshold_hit[c] = ce_stepped_q[c] && (ce_threshold_q != '0) &&
          (ce_count_q[c] == ce_threshold_q);
    end
  end

  lk_ras_log #(
      .NUM_PCS(NUM_PCS)
  ) u_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_valid_i(ecc_event_valid_i),
      .event_i      (ecc_event_i),
      .pop_i        (reg_write && wr_pop && reg_req_i.wdata[0]),
      .count_o      (log_count),
      .head_o       (log_head),
      .drop_count_o (drop_count)
  );

  // Step the counters, and let a register write win over an event in the same cycle
  always_comb begin
    for (int unsigned c = 0; c < NUM_PCS; c++) begin
      ce_count_d[c] = ce_event[c] ? saturating_step(ce_count_q[c]) : ce_count_q[c];
      ue_count_d[c] = ue_event[c] ? saturating_step(ue_count_q[c]) : ue_count_q[c];
      scrub_count_d[c] = scrub_done[c] ? saturating_step(scrub_count_q[c]) : scrub_count_q[c];
      tscrub_count_d[c] = tscrub_step[c] ? saturating_step(tscrub_count_q[c]) : tscrub_count_q[c];
      persist_count_d[c] = persist_step[c] ? saturating_step(persist_count_q[c]) :
          persist_count_q[c];
      if (reg_write && wr_tscrub_count[c]) tscrub_count_d[c] = reg_req_i.wdata;
      if (reg_write && wr_persist_count[c]) persist_count_d[c] = reg_req_i.wdata;
      if (reg_write && wr_ce_count[c]) ce_count_d[c] = reg_req_i.wdata;
      if (reg_write && wr_ue_count[c]) ue_count_d[c] = reg_req_i.wdata;
      if (reg_write && wr_scrub_count[c]) scrub_count_d[c] = reg_req_i.wdata;
    end

    migrate_count_d  = migr_released ? saturating_step(migrate_count_q) : migrate_count_q;
    migrate_poison_d = migr_poisoned ? saturating_step(migrate_poison_q) : migrate_poison_q;
    if (reg_write && wr_migrate_count) migrate_count_d = reg_req_i.wdata;
    if (reg_write && wr_migrate_poison) migrate_poison_d = reg_req_i.wdata;

    if (reg_write && wr_dropped) dropped_d = reg_req_i.wdata;
    else if (dropped_q > ~REG_W'(drop_count)) dropped_d = '1;
    else dropped_d = dropped_q + REG_W'(drop_count);
  end

  // Latch interrupt sources, so that an event in the cycle of its clear keeps the bit set
  always_comb begin
    logic [NUM_IRQ-1:0] set;
    set = '0;
    set[IRQ_UE] = (ue_event != '0);
    set[IRQ_CE_THRESHOLD] = (threshold_hit != '0);
    set[IRQ_LOG_OVERFLOW] = (drop_count != '0);
    set[IRQ_SLOT_EXHAUSTED] = slot_exhausted_i;
    irq_raw_d = irq_raw_q;
    if (reg_write && wr_irq_status) irq_raw_d = irq_raw_q & ~reg_req_i.wdata[NUM_IRQ-1:0];
    irq_raw_d = irq_raw_d | set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_raw_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      ce_threshold_q <= '0;
      scrub_interval_q <= '0;
      ce_count_q <= '0;
      ue_count_q <= '0;
      scrub_count_q <= '0;
      ce_stepped_q <= '0;
      suspect_enable_q <= 1'b0;
      suspect_rate_q <= lk_ras_suspect_pkg::RATE_DEFAULT;
      tscrub_count_q <= '0;
      persist_count_q <= '0;
      dropped_q <= '0;
      migrate_pace_q <= MIGR_PACE_DEFAULT;
      migrate_count_q <= '0;
      migrate_poison_q <= '0;
    end else begin
      irq_raw_q <= irq_raw_d;
      irq_q <= ((irq_raw_q & irq_enable_q) != '0);
      if (reg_write && wr_irq_enable) irq_enable_q <= reg_req_i.wdata[NUM_IRQ-1:0];
      if (reg_write && wr_threshold) ce_threshold_q <= reg_req_i.wdata;
      if (reg_write && wr_interval) scrub_interval_q <= reg_req_i.wdata[SCRUB_INTERVAL_W-1:0];
      ce_count_q <= ce_count_d;
      ue_count_q <= ue_count_d;
      scrub_count_q <= scrub_count_d;
      tscrub_count_q <= tscrub_count_d;
      persist_count_q <= persist_count_d;
      if (reg_write && wr_suspect_ctrl) suspect_enable_q <= reg_req_i.wdata[0];
      if (reg_write && wr_suspect_rate) begin
        suspect_rate_q <= reg_req_i.wdata[lk_ras_suspect_pkg::RATE_W-1:0];
      end
      for (int unsigned c = 0; c < NUM_PCS; c++) begin
        ce_stepped_q[c] <= ce_event[c] && !(reg_write && wr_ce_count[c]) && (ce_count_q[c] != '1);
      end
      dropped_q <= dropped_d;
      if (reg_write && wr_migrate_pace) migrate_pace_q <= reg_req_i.wdata[MIGR_PACE_W-1:0];
      migrate_count_q  <= migrate_count_d;
      migrate_poison_q <= migrate_poison_d;
    end
  end

  // Register the response for the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
      head_read_q <= 1'b0;
      head_word1_q <= 1'b0;
      log_empty_q <= 1'b1;
    end else begin
      rsp_q <= '0;
      head_read_q <= 1'b0;
      if (reg_req_i.valid) begin
        rsp_q.error  <= !hit || (reg_req_i.write && !writable);
        rsp_q.rdata  <= reg_req_i.write ? '0 : rdata;
        head_read_q  <= hit && head_read && !reg_req_i.write;
        head_word1_q <= (offset == OFS_LOG_HEAD1);
        log_empty_q  <= (log_count == '0);
      end
    end
  end

  // Take the log head from the RAM in the response cycle
  always_comb begin
    reg_rsp_o = rsp_q;
    if (head_read_q && !log_empty_q) begin
      if (head_word1_q) begin
        reg_rsp_o.rdata = {8'd0, log_head.req, 1'b0, log_head.profile, log_head.syndrome};
      end else begin
        reg_rsp_o.rdata = {2'd0, log_head.kind, log_head.word, log_head.pc, log_head.addr};
      end
    end
  end

  assign irq_o = irq_q;

  // Find persistent words
  lk_ras_suspect #(
      .NUM_PCS(NUM_PCS)
  ) u_suspect (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (suspect_enable_q),
      .rate_i           (suspect_rate_q),
      .profile_mask_i   (profile_mask_i),
      .ecc_event_valid_i(ecc_event_valid_i),
      .ecc_event_i      (ecc_event_i),
      .patrol_valid_i   (scrub_valid),
      .patrol_req_i     (scrub_req),
      .patrol_ready_o   (scrub_ready),
      .scrub_valid_o    (scrub_side_valid),
      .scrub_req_o      (scrub_side_req),
      .scrub_ready_i    (scrub_side_ready),
      .maint_rsp_valid_i(maint_rsp_valid_i),
      .maint_rsp_i      (maint_rsp_i),
      .persist_valid_o  (persist_valid_o),
      .persist_pc_o     (persist_pc_o),
      .persist_region_o (persist_region_o),
      .persist_record_o (persist_record_o),
      .persist_ready_i  (persist_ready_i),
      .scrub_issued_o   (tscrub_step),
      .persist_found_o  (persist_step)
  );

  // Scrub each PC and arbitrate its maintenance port
  for (genvar c = 0; c < NUM_PCS; c++) begin : g_pc
    assign scrub_rsp_valid[c] = maint_rsp_valid_i[c] && (maint_rsp_i[c].kind == REQ_SCRUB);

    lk_ras_scrub u_scrub (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .interval_i    (scrub_interval_q),
        .addr_wr_i     (reg_write && wr_scrub_addr[c]),
        .addr_wr_data_i(reg_req_i.wdata[PC_LINE_W-1:0]),
        .addr_o        (scrub_addr[c]),
        .req_valid_o   (scrub_valid[c]),
        .req_o         (scrub_req[c]),
        .req_ready_i   (scrub_ready[c]),
        .rsp_valid_i   (scrub_rsp_valid[c]),
        .rsp_tag_i     (maint_rsp_i[c].tag),
        .done_o        (scrub_done[c])
    );

    // Hold back scrub-side requests of lines that the migrator has already handed to this PC, because
    // the maintenance intake binds them to the region table, which still names the old profile
    assign scrub_blocked[c] = migr_status.active && (migr_status.pc == PC_W'(c)) &&
        (scrub_side_req[c].addr.row[ROW_W-1:REGION_ROW_LSB] == migr_status.region) &&
        (migr_line_t'(scrub_side_req[c].addr[MIGR_LINE_W-1:0]) < migr_status.line);
    assign scrub_open[c] = scrub_side_valid[c] && !scrub_blocked[c];
    assign defect_hit[c] = defect_req_valid_i && (defect_req_pc_i == PC_W'(c));
    assign migr_hit[c] = migr_valid && (migr_pc == PC_W'(c));

    // Keep a presented request, else pass the defect unit first and alternate the others
    always_comb begin
      port_owner_e owner;
      if (owner_q[c] != OWNER_NONE) owner = owner_q[c];
      else if (defect_hit[c]) owner = OWNER_DEFECT;
      else if (migr_hit[c] && (!scrub_open[c] || !scrub_turn_q[c])) owner = OWNER_MIGRATE;
      else if (scrub_open[c]) owner = OWNER_SCRUB;
      else owner = OWNER_NONE;
      pick_defect[c]  = (owner == OWNER_DEFECT);
      pick_migrate[c] = (owner == OWNER_MIGRATE);
      pick_scrub[c]   = (owner == OWNER_SCRUB);
    end

    assign scrub_side_ready[c] = maint_req_ready_i[c] && pick_scrub[c];
    assign maint_req_valid_o[c] = pick_defect[c] || pick_migrate[c] || pick_scrub[c];
    assign maint_req_o[c] = pick_defect[c] ? defect_req_i : pick_migrate[c] ? migr_req :
        scrub_side_req[c];
    assign maint_wdata_o[c] = pick_defect[c] ? defect_wdata_i : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owner_q[c] <= OWNER_NONE;
        scrub_turn_q[c] <= 1'b0;
      end else begin
        owner_q[c] <= OWNER_NONE;
        if (maint_req_valid_o[c] && !maint_req_ready_i[c]) begin
          owner_q[c] <= pick_defect[c] ? OWNER_DEFECT : pick_migrate[c] ? OWNER_MIGRATE : OWNER_SCRUB;
        end
        if (pick_migrate[c] && maint_req_ready_i[c]) scrub_turn_q[c] <= 1'b1;
        if (pick_scrub[c] && maint_req_ready_i[c]) scrub_turn_q[c] <= 1'b0;
      end
    end

    `LK_ASSERT(MaintHeld,
               maint_req_valid_o[c] && !maint_req_ready_i[c] |=> maint_req_valid_o[c] && $stable(
                   maint_req_o[c]
               ))
    `LK_ASSERT(OwnerStillValid,
               owner_q[c] != OWNER_NONE |-> (owner_q[c] == OWNER_DEFECT) ? defect_hit[c] :
                   (owner_q[c] == OWNER_MIGRATE) ? migr_hit[c] : scrub_side_valid[c])
  end

  assign defect_req_ready_o = ((pick_defect & maint_req_ready_i) != '0);

  // Walk migrating regions
  lk_ras_migrate #(
      .NUM_PCS(NUM_PCS)
  ) u_migrate (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pace_i          (migrate_pace_q),
      .order_valid_i   (migrate_valid_i),
      .order_ready_o   (migrate_ready_o),
      .order_pc_i      (migrate_pc_i),
      .order_region_i  (migrate_region_i),
      .order_old_i     (migrate_old_i),
      .order_new_i     (migrate_new_i),
      .req_valid_o     (migr_valid),
      .req_pc_o        (migr_pc),
      .req_o           (migr_req),
      .req_ready_i     (migr_ready),
      .done_valid_i    (migr_done_i),
      .done_tag_i      (migr_done_tag_i),
      .done_poison_i   (migr_done_poison_i),
      .settled_i       (migr_settled_i),
      .host_empty_i    (migr_host_empty_i),
      .migr_o          (migr_o),
      .switch_valid_o  (migrate_switch_valid_o),
      .switch_pc_o     (migrate_switch_pc_o),
      .switch_region_o (migrate_switch_region_o),
      .release_valid_o (migrate_release_valid_o),
      .release_pc_o    (migrate_release_pc_o),
      .release_region_o(migrate_release_region_o),
      .status_o        (migr_status),
      .released_o      (migr_released),
      .poisoned_o      (migr_poisoned)
  );

  assign migr_ready = ((pick_migrate & maint_req_ready_i) != '0);

  `LK_ASSERT(DefectPcInRange, defect_req_valid_i |-> (32'(defect_req_pc_i) < NUM_PCS))
  `LK_ASSERT(DefectHeld, defect_req_valid_i && !defect_req_ready_o |=> defect_req_valid_i && $stable
                         (defect_req_pc_i) && $stable(defect_req_i))
  `LK_ASSERT(DefectUsesItsSlot,
             defect_req_valid_i |-> defect_req_i.buf_idx == MERGE_W'(WDS_DEPTH + DEFECT_SLOT))
  `LK_ASSERT_KNOWN(IrqKnown, irq_o)
  `LK_ASSERT(ResponseKnown, $past(reg_req_i.valid) |-> !$isunknown(reg_rsp_o))
endmodule
