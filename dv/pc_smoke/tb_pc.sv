// lk_pc integration bench
module tb_pc;
  import lk_pkg::*;

  localparam int unsigned SEED = 32'h5eed_0004;

  // Carve-out and degraded regions: profiles 1, 2 and 3 give slot classes 1, 2 and 3
  localparam int CARVE_K = 64;
  localparam int CARVE_ROW = 16 * (1024 - CARVE_K);
  localparam int DEGRADED_REGION[3] = '{40, 41, 42};
  localparam int DEGRADED_SLOT[3] = '{6, 4, 0};
  localparam int TAGS = 64;
  localparam int HOST_CREDITS = HOST_IN_DEPTH + HOST_SLOTS;

  // Region of the paused migration and its new class-1 slot, which no other test uses
  localparam int MIGRATE_REGION = 50;
  localparam int MIGRATE_SLOT = 10;

  // Completion bound of the interface specification for a single-beat burst, without PHY updates
  localparam int COMPLETION_BOUND = 8192 + 256;
  localparam int APPLY_BOUND = 4096;
  localparam int ACK_LIMIT = 2048;
  localparam int LINE_BITS = AXI_DATA_W + SIDEBAND_W;

  typedef logic [LINE_BITS-1:0] stored_t;

  typedef struct {
    host_req_t req;
    wdata_t    wdata;
    longint    sent;
  } pending_t;

  // Ports of the PC
  logic                           clk;
  logic                           rst_n;
  timing_t                        timing_shadow;
  logic                           apply_req;
  logic                           apply_ack;
  sched_cfg_t                     sched_cfg;
  refresh_cfg_t                   refresh_cfg;
  power_cfg_t                     power_cfg;
  map_cfg_t                       map_cfg;
  ecc_cfg_t                       ecc_cfg;
  logic          [           1:0] temp;
  logic                           init_start;
  logic                           init_done;
  logic                           idle;
  power_state_e                   pstate;
  logic                           host_req_valid;
  host_req_t                      host_req;
  logic                           host_wdata_valid;
  wdata_t                         host_wdata;
  logic                           host_credit;
  logic                           wr_credit;
  logic          [ MAX_PORTS-1:0] rsp_avail;
  logic                           rsp_pop;
  logic          [    PORT_W-1:0] rsp_pop_port;
  logic                           rsp_valid;
  rd_rsp_t                        rsp;
  logic                           maint_valid;
  sched_req_t                     maint_req;
  maint_wdata_t                   maint_wdata;
  logic                           maint_ready;
  logic                           maint_rsp_valid;
  maint_rsp_t                     maint_rsp;
  logic                           region_wr_valid;
  region_t                        region_wr_idx;
  region_entry_t                  region_wr;
  migr_state_t                    migr;
  logic                           ecc_event_valid;
  ecc_event_t                     ecc_event;
  row_cmd_t                       phy_row;
  col_cmd_t                       phy_col;
  logic          [AXI_DATA_W-1:0] phy_wdata;
  logic          [SIDEBAND_W-1:0] phy_wsb;
  logic                           phy_rvalid;
  logic          [AXI_DATA_W-1:0] phy_rdata;
  logic          [SIDEBAND_W-1:0] phy_rsb;
  logic                           phy_init_req;
  logic                           phy_init_done;
  logic                           phy_upd_req;
  logic                           phy_upd_ack;

  timing_t                        tp;

  // Stack model
  stored_t                        stack_mem            [int];
  stored_t                        flip_once            [int];
  int                             open_row             [NUM_BANKS];
  longint                         ret_due              [        $];
  stored_t                        ret_line             [        $];
  int                             init_wait;

  // Reference and scoreboard
  logic          [AXI_DATA_W-1:0] ref_mem              [int];
  bit                             ref_bad              [int];
  pending_t                       pending              [        $];
  logic          [AXI_DATA_W-1:0] exp_data             [int];
  bit                             exp_slverr           [int];
  longint                         exp_sent             [int];
  bit                             tag_busy             [int];
  stored_t                        maint_exp            [int];
  maint_wdata_t                   raw_exp              [int];
  bit                             maint_busy           [int];
  int                             host_credits;
  int                             wr_credits;
  bit                             pop_q;
  logic          [    PORT_W-1:0] pop_port_q;

  // Stimulus controls
  bit                             traffic;
  int                             traffic_writes;
  int                             traffic_maint;
  int                             flip_rate;
  int                             hot_lines;
  int                             degraded_lines;
  bit                             send_wdata_q;
  wdata_t                         send_wdata_q_data;

  // Results
  int                             errors;
  bit                             verbose;
  int                             forwards_seen;
  int                             rmw_seen;
  int                             late_release_seen;
  int                             forward_wait_seen;
  bit                             probe;
  pc_addr_t                       probe_addr;
  longint                         probe_req_at;
  longint                         probe_act_at;
  longint                         probe_ret_at;
  longint                         probe_avail_at;
  int                             reads_done;
  int                             writes_sent;
  int                             maint_done;
  int                             slverr_seen;
  int                             ce_events;
  int                             ue_events;
  int                             poison_events;
  ecc_event_t                     last_event;
  longint                         latency_max;
  int                             pde_seen;
  int                             sre_seen;
  int                             wr_seen;
  int                             scrubs_sent;
  int                             scrub_rsp_seen;
  bit                             column_expected      [int];
  int                             region_profile       [int];
  int                             binding_errors;
  int                             migrate_slot_cols;
  int                             carve_cols_seen;
  int                             carve_writes_seen;
  int                             carve_strays;
  int                             fills_seen;
  int                             fills_behind_full;
  int                             fill_outstanding_max;
  int                             lookup_wait;
  int                             lookup_wait_max;
  int                             replays_seen;
  int unsigned                    rng;
  int                             passed;
  int                             failed;

  `include "tb_dram.svh"
  `include "tb_util.svh"

lk_pc u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .timing_shadow_i   (timing_shadow),
      .timing_apply_req_i(apply_req),
      .timing_apply_ack_o(apply_ack),
      .sched_cfg_i       (sched_cfg),
      .refresh_cfg_i     (refresh_cfg),
      .power_cfg_i       (power_cfg),
      .map_cfg_i         (map_cfg),
      .ecc_cfg_i         (ecc_cfg),
      .temp_i            (temp),
      .init_start_i      (init_start),
      .init_done_o       (init_done),
      .idle_o            (idle),
      .power_state_o     (pstate),
      .host_req_valid_i  (host_req_valid),
      .host_req_i        (host_req),
      .host_wdata_valid_i(host_wdata_valid),
      .host_wdata_i      (host_wdata),
      .host_credit_o     (host_credit),
      .wr_credit_o       (wr_credit),
      .rsp_avail_o       (rsp_avail),
      .rsp_pop_i         (rsp_pop),
      .rsp_pop_port_i    (rsp_pop_port),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .maint_req_valid_i (maint_valid),
      .maint_req_i       (maint_req),
      .maint_wdata_i     (maint_wdata),
      .maint_req_ready_o (maint_ready),
      .maint_rsp_valid_o (maint_rsp_valid),
      .maint_rsp_o       (maint_rsp),
      .region_wr_valid_i (region_wr_valid),
      .region_wr_idx_i   (region_wr_idx),
      .region_wr_i       (region_wr),
      .migr_i            (migr),
      .migr_done_o       (),
      .migr_done_tag_o   (),
      .migr_done_poison_o(),
      .migr_settled_o    (),
      .ccol_inval_valid_i(1'b0),
      .ccol_inval_slot_i ('0),
      .ccol_inval_class_i(slot_class_t'(1)),
      .ccol_inval_ready_o(),
      .ecc_event_valid_o (ecc_event_valid),
      .ecc_event_o       (ecc_event),
      .phy_row_o         (phy_row),
      .phy_col_o         (phy_col),
      .phy_wdata_o       (phy_wdata),
      .phy_wsb_o         (phy_wsb),
      .phy_rvalid_i      (phy_rvalid),
      .phy_rdata_i       (phy_rdata),
      .phy_rsb_i         (phy_rsb),
      .phy_init_req_o    (phy_init_req),
      .phy_init_done_i   (phy_init_done),
      .phy_upd_req_i     (phy_upd_req),
      .phy_upd_ack_o     (phy_upd_ack)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  function automatic void error(string what);
    errors++;
    if (errors <= 20) $display("  error: cycle %0d: %s", cycle_now, what);
    stop_here();
  endfunction

  // Check column of a line of a degraded region, as the carve-out layout places it
  function automatic pc_addr_t expected_column(pc_addr_t a, int cls, int slot);
    pc_addr_t c;
    int slot_row;
    slot_row = CARVE_ROW + 4 * slot;
    c = a;
    c.bg = a.bg ^ BG_W'(1);
    unique case (cls)
      1: begin
        c.row = ROW_W'(slot_row + int'(a.row[3:2]));
        c.col = {a.col[3:2], a.row[1:0]};
      end
      2: begin
        c.row = ROW_W'(slot_row + int'(a.row[3:1]));
        c.col = {a.col[3:1], a.row[0]};
      end
      default: c.row = ROW_W'(slot_row + int'(a.row[3:0]));
    endcase
    return c;
  endfunction

  // Line n of degraded region c: rows first, then banks, then columns
  function automatic pc_addr_t degraded_line(int c, int n);
    pc_addr_t a;
    a = '0;
    a.row = ROW_W'(16 * DEGRADED_REGION[c] + n % 16);
    {a.sid, a.bg, a.ba} = BANK_W'((n / 16) % 64);
    a.col = COL_W'((n / 1024) % 16);
    return a;
  endfunction

  // Line n of a region in the order of the migration walk: columns, then banks, then rows
  function automatic pc_addr_t region_line_at(int region, int n);
    pc_addr_t a;
    a = '0;
    a.row = ROW_W'(16 * region + (n / 1024) % 16);
    {a.sid, a.bg, a.ba} = BANK_W'((n / 16) % 64);
    a.col = COL_W'(n % 16);
    return a;
  endfunction

  // Profile of a host request by the binding rule: the new profile below the migration pointer,
  // else the region table entry
  function automatic int expected_profile(pc_addr_t a);
    int region;
    int line;
    region = int'(a.row) / 16;
    line   = 1024 * (int'(a.row) % 16) + 16 * int'({a.sid, a.bg, a.ba}) + int'(a.col);
    if (migr.active && region == int'(migr.region) && line < int'(migr.next_line))
      return int'(migr.new_profile);
    return region_profile.exists(region) ? region_profile[region] : 0;
  endfunction

  // Allow the check column of a line in the carve-out, if the line is degraded
  function automatic void note_line(pc_addr_t a);
    for (int c = 0; c < 3; c++) begin
      if (int'(a.row) / 16 == DEGRADED_REGION[c])
        column_expected[int'(expected_column(a, c+1, DEGRADED_SLOT[c]))] = 1;
    end
  endfunction

  // Lines: a hot set for same-line hazards and row hits, the rest spread over all banks
  function automatic pc_addr_t pick_addr();
    pc_addr_t a;
    int unsigned r;
    r = rand_next();
    a = '0;
    if (int'(rand_next() % 100) < degraded_lines) begin
      a = degraded_line(int'(r % 3), int'((r >> 2) % 64) + 1024 * int'((r >> 12) % 2));
    end else if (int'(r % 100) < hot_lines) begin
      a.row = ROW_W'(8 + (r >> 8) % 2);
      {a.sid, a.bg, a.ba} = BANK_W'((r >> 12) % 16);
      a.col = COL_W'((r >> 20) % 4);
    end else begin
      a.row = ROW_W'(8 + (r >> 8) % 8);
      {a.sid, a.bg, a.ba} = BANK_W'(r >> 12);
      a.col = COL_W'(r >> 20);
    end
    return a;
  endfunction

  function automatic int key_of(pc_addr_t a);
    return int'(a);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] ref_read(int key);
    return ref_mem.exists(key) ? ref_mem[key] : '0;
  endfunction

  function automatic stored_t stack_read(int key);
    return stack_mem.exists(key) ? stack_mem[key] : '0;
  endfunction

  // Apply a request to the reference at the point where it enters the queue
  function automatic void reference_host(host_req_t req, wdata_t wd);
    int key;
    int rkey;
    logic [AXI_DATA_W-1:0] line;
    key = key_of(req.addr);
    if (req.write) begin
      line = ref_read(key);
      for (int k = 0; k < AXI_STRB_W; k++) if (wd.strb[k]) line[8*k+:8] = wd.data[8*k+:8];
      ref_mem[key] = line;
      if (&wd.strb) ref_bad[key] = 0;
    end else begin
      rkey = int'(req.port) * TAGS + int'(req.tag);
      exp_data[rkey] = ref_read(key);
      exp_slverr[rkey] = ref_bad.exists(key) && ref_bad[key];
    end
  endfunction

  // Stack model, PHY returns, host and maintenance drivers, scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      phy_rvalid <= 0;
      phy_init_done <= 0;
      host_req_valid <= 0;
      host_wdata_valid <= 0;
      pop_q <= 0;
      maint_valid <= 0;
      send_wdata_q <= 0;
      init_wait = 0;
    end else begin
      int key;
      model_step(phy_row, phy_col);
      // Budget probe: descriptor to ACT in the PHY slot, read return to rsp_avail_o
      if (probe) begin
        if (host_req_valid && host_req.addr == probe_addr && probe_req_at == NEVER)
          probe_req_at = cycle_now;
        if (phy_row.cmd == ROW_ACT && phy_row.bank == {probe_addr.sid, probe_addr.bg, probe_addr.ba} &&
            probe_req_at != NEVER && probe_act_at == NEVER)
          probe_act_at = cycle_now;
        if (phy_rvalid && probe_act_at != NEVER && probe_ret_at == NEVER) probe_ret_at = cycle_now;
        if (rsp_avail != '0 && probe_ret_at != NEVER && probe_avail_at == NEVER)
          probe_avail_at = cycle_now;
      end
      // Count the datapath cases that the checks rely on
      if (u_dut.col_cmd.cmd == COL_NOP && u_dut.col_info.kind == REQ_FORWARD) forwards_seen++;
      if (u_dut.col_cmd.cmd inside {COL_WR, COL_WRA} && u_dut.col_info.kind == REQ_HOST_RMW)
        rmw_seen++;
      if (u_dut.u_wds.release_late) late_release_seen++;
      if (u_dut.col_cmd.cmd inside {COL_RD, COL_RDA} && u_dut.col_info.kind == REQ_CB_FILL)
        fills_seen++;
      if (u_dut.rd_done_valid && u_dut.rd_done.held) replays_seen++;
      if (u_dut.u_check.lookup_valid && !u_dut.u_check.lookup_ready) lookup_wait++;
      else lookup_wait = 0;
      if (lookup_wait > lookup_wait_max) lookup_wait_max = lookup_wait;

      // A fill that enters the scheduler while the bench holds every host entry
      if (u_dut.cb_req_valid && u_dut.sched_cb_ready && u_dut.cb_req.kind == REQ_CB_FILL) begin
        if (HOST_CREDITS - host_credits > fill_outstanding_max)
          fill_outstanding_max = HOST_CREDITS - host_credits;
        if (HOST_CREDITS - host_credits >= HOST_SLOTS) fills_behind_full++;
      end
      if (u_dut.u_wds.fwd_count_q != '0 && !u_dut.u_wds.fwd_pop) forward_wait_seen++;
      if (phy_row.cmd == ROW_PDE) pde_seen++;
      if (phy_row.cmd == ROW_SRE) sre_seen++;
      if (phy_upd_ack && (phy_row.cmd != ROW_NOP || phy_col.cmd != COL_NOP))
        error("command at the PHY slot during a PHY-update acknowledge");

      // PHY init handshake
      if (phy_init_req && !phy_init_done) begin
        init_wait++;
        if (init_wait == 40) phy_init_done <= 1;
      end

      // Stack data: ACT opens a row, WR stores, RD returns RL cycles later
      if (phy_row.cmd == ROW_ACT) open_row[phy_row.bank] = int'(phy_row.row);
      if (phy_col.cmd != COL_NOP) begin
        pc_addr_t a;
        a = '0;
        a.row = ROW_W'(open_row[phy_col.bank]);
        {a.sid, a.bg, a.ba} = phy_col.bank;
        a.col = phy_col.col;
        key = key_of(a);
        if (verbose && a.row >= 200)
          $display(
              "  trace: cycle %0d: %s row %0d bank %0d col %0d data %h sb %h",
              cycle_now,
              phy_col.cmd inside {COL_WR, COL_WRA} ? "WR" : "RD",
              a.row,
              phy_col.bank,
              phy_col.col,
              phy_wdata[31:0],
              phy_wsb[31:0]
          );
        if (int'(a.row) >= CARVE_ROW) begin
          carve_cols_seen++;
          if (int'(a.row) / 4 == (CARVE_ROW / 4) + MIGRATE_SLOT) migrate_slot_cols++;
          if (phy_col.cmd inside {COL_WR, COL_WRA}) carve_writes_seen++;
          if (!column_expected.exists(key)) begin
            carve_strays++;
            error($sformatf(
                  "column command in the carve-out at row %0d bank %0d col %0d, which no line uses",
                  a.row,
                  phy_col.bank,
                  phy_col.col
                  ));
          end
        end
        if (phy_col.cmd inside {COL_WR, COL_WRA}) begin
          stack_mem[key] = {phy_wsb, phy_wdata};
          if (int'(a.row) < CARVE_ROW) wr_seen++;
        end else begin
          stored_t line;
          line = stack_read(key);
          if (flip_once.exists(key)) begin
            line ^= flip_once[key];
            flip_once.delete(key);
          end
          ret_due.push_back(cycle_now - 1 + longint'(tp.rl));
          ret_line.push_back(line);
        end
      end
      phy_rvalid <= 0;
      if (ret_due.size() > 0 && ret_due[0] == cycle_now) begin
        stored_t line;
        void'(ret_due.pop_front());
        line = ret_line.pop_front();
        phy_rvalid <= 1;
        phy_rdata <= line[AXI_DATA_W-1:0];
        phy_rsb <= line[LINE_BITS-1:AXI_DATA_W];
      end

      // Idle only once the return pool is drained
      if (idle && rsp_avail != '0) error("idle_o high while a read response waits in the pool");

      // Credits back from the PC
      if (host_credit) host_credits++;
      if (wr_credit) wr_credits++;

      // Host requests enter the queue in arrival order
      if (u_dut.sched_host_valid && u_dut.sched_host_ready) begin
        pending_t p;
        int bound;
        int expected;
        if (pending.size() == 0) error("enqueue without a pending request");
        else begin
          p = pending.pop_front();
          if (u_dut.sched_host_req.addr != p.req.addr) error("enqueue out of arrival order");

          // Check the profile that the host intake bound, which no migration entry changes here
          bound = int'(u_dut.sched_host_req.profile);
          expected = expected_profile(p.req.addr);
          if (bound != expected) begin
            binding_errors++;
            error(
                $sformatf(
                "request of line %h bound to profile %0d, expected %0d", p.req.addr, bound, expected
                ));
          end
          reference_host(p.req, p.wdata);
        end
      end

      // Maintenance requests enter the queue at acceptance
      if (maint_valid && maint_ready) begin
        key = key_of(maint_req.addr);
        unique case (maint_req.kind)
          REQ_MAINT_WR: begin
            ref_mem[key] = maint_wdata.data;
            ref_bad[key] = 0;
          end
          REQ_MAINT_RD, REQ_SCRUB:
          maint_exp[int'(maint_req.tag)] = {{SIDEBAND_W{1'b0}}, ref_read(key)};
          REQ_RAW_RD: begin
            if (raw_exp.exists(key))
              maint_exp[int'(maint_req.tag)] = {raw_exp[key].sideband, raw_exp[key].data};
            else maint_exp[int'(maint_req.tag)] = stack_read(key);
          end
          default: ;
        endcase
        maint_valid <= 0;
      end

      // Host responses: pop a port with data, check the beat a cycle later
      if (pop_q) begin
        int rkey;
        if (!rsp_valid) error("no response after a pop");
        else begin
          rkey = int'(rsp.port) * TAGS + int'(rsp.tag);
          if (rsp.port != pop_port_q) error("response for another port");
          if (!tag_busy.exists(rkey) || !tag_busy[rkey]) error("response for no outstanding read");
          else begin
            if (exp_slverr[rkey]) begin
              if (rsp.resp != RESP_SLVERR)
                error($sformatf("expected SLVERR, port %0d tag %0d", rsp.port, rsp.tag));
              slverr_seen++;
            end else begin
              if (rsp.resp != RESP_OKAY)
                error($sformatf(
                      "unexpected response %0d, port %0d tag %0d", rsp.resp, rsp.port, rsp.tag));
              if (rsp.data != exp_data[rkey])
                error($sformatf("read data differs, port %0d tag %0d", rsp.port, rsp.tag));
            end
            if (cycle_now - exp_sent[rkey] > latency_max) latency_max = cycle_now - exp_sent[rkey];
            tag_busy[rkey] = 0;
            reads_done++;
          end
        end
      end else if (rsp_valid) error("response without a pop");
      pop_q <= rsp_pop;
      pop_port_q <= rsp_pop_port;

      // Maintenance responses
      if (maint_rsp_valid) begin
        int t;
        t = int'(maint_rsp.tag);
        if (verbose)
          $display(
              "  trace: cycle %0d: maintenance response %0d tag %0d data %h sb %h, expected %h",
              cycle_now,
              maint_rsp.kind,
              t,
              maint_rsp.data[31:0],
              maint_rsp.sideband[31:0],
              maint_exp.exists(
                  t
              ) ? maint_exp[t][31:0] : 32'h0
          );
        if (maint_rsp.kind == REQ_SCRUB) scrub_rsp_seen++;
        if (!maint_busy.exists(t) || !maint_busy[t]) error("maintenance response for nothing");
        else begin
          // A maintenance read is not retried, so an uncorrectable one carries no data to check
          if (maint_rsp.kind == REQ_RAW_RD) begin
            if ({maint_rsp.sideband, maint_rsp.data} != maint_exp[t]) error("raw read differs");
          end else if (!maint_rsp.status[0].ue && !maint_rsp.status[1].ue) begin
            if (maint_rsp.data != maint_exp[t][AXI_DATA_W-1:0]) error("maintenance read differs");
          end
          maint_busy[t] = 0;
          maint_done++;
        end
      end

      // ECC events
      if (ecc_event_valid) begin
        if (verbose)
          $display(
              "  trace: cycle %0d: ECC event %0d for %0d, row %0d bank %0d col %0d word %0d",
              cycle_now,
              ecc_event.kind,
              ecc_event.req,
              ecc_event.addr.row,
              {
                ecc_event.addr.sid, ecc_event.addr.bg, ecc_event.addr.ba
              },
              ecc_event.addr.col,
              ecc_event.word
          );
        last_event = ecc_event;
        unique case (ecc_event.kind)
          EVT_CE:  ce_events++;
          EVT_UE:  ue_events++;
          default: poison_events++;
        endcase
      end

      // Write data follows its descriptor by one cycle
      host_wdata_valid <= send_wdata_q;
      host_wdata <= send_wdata_q_data;
      send_wdata_q <= 0;

      // New host request
      host_req_valid <= 0;
      if (traffic && host_credits > 0 && (rand_next() % 4) != 0) begin
        host_req_t req;
        wdata_t wd;
        pending_t p;
        int rkey;
        bit ok;
        req = '0;
        wd = '0;
        req.addr = pick_addr();
        note_line(req.addr);
        req.port = PORT_W'(rand_next());
        ok = 1;
        rkey = 0;
        if (int'(rand_next() % 100) < traffic_writes) begin
          if (wr_credits == 0) ok = 0;
          req.write = 1;
          wd.data   = rand_line();
          if (rand_next() % 2 == 0) wd.strb = '1;
          else wd.strb = {rand_next(), rand_next() | 1};
          req.full = &wd.strb;
        end else begin
          req.tag = TAG_W'(rand_next());
          rkey = int'(req.port) * TAGS + int'(req.tag);
          if (tag_busy.exists(rkey) && tag_busy[rkey]) ok = 0;
        end
        if (ok) begin
          if (req.write) begin
            wr_credits--;
            writes_sent++;
            send_wdata_q <= 1;
            send_wdata_q_data <= wd;
          end else begin
            tag_busy[rkey] = 1;
            exp_sent[rkey] = cycle_now;

            // Flip bits on the next read of the line: one bit, sometimes a second in word 0
            if (flip_rate > 0 && int'(rand_next() % 1000) < flip_rate) begin
              stored_t flip;
              flip = '0;
              flip[rand_next()%AXI_DATA_W] = 1;
              if (rand_next() % 4 == 0) flip[rand_next()%WORD_W] = 1;
              flip_once[key_of(req.addr)] = flip;
            end
          end
          p.req   = req;
          p.wdata = wd;
          p.sent  = cycle_now;
          pending.push_back(p);
          host_req <= req;
          host_req_valid <= 1;
          host_credits--;
        end
      end

      // New maintenance read or write
      if (traffic && !maint_valid && traffic_maint > 0 && int'(rand_next() % 1000) < traffic_maint) begin
        sched_req_t m;
        int t;
        t = int'(rand_next() % TAGS);
        if (!(maint_busy.exists(t) && maint_busy[t])) begin
          m = '0;
          m.addr = pick_addr();
          note_line(m.addr);
          m.tag = TAG_W'(t);
          if (rand_next() % 2 == 0) begin
            m.kind = REQ_MAINT_RD;
            maint_busy[t] = 1;
          end else begin
            m.kind = REQ_MAINT_WR;
            maint_wdata <= '{sideband: '0, data: rand_line()};
          end
          maint_req   <= m;
          maint_valid <= 1;
        end
      end

    end
  end

  // Pop a port that holds a beat, as the response switch does, in most cycles
  always @(negedge clk) begin
    rsp_pop = 0;
    if (rst_n && rsp_avail != '0 && (rand_next() % 8) != 0) begin
      int p;
      p = int'(rand_next() % MAX_PORTS);
      while (!rsp_avail[p]) p = (p + 1) % MAX_PORTS;
      rsp_pop = 1;
      rsp_pop_port = PORT_W'(p);
    end
  end

  task automatic wait_idle(int limit);
    int n;
    n = 0;

    // Give idle_o time to see the request that was just taken
    repeat (4) @(negedge clk);
    while (!(idle && pending.size() == 0 && !host_req_valid && !maint_valid && reads_outstanding() == 0)
           && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) begin
      error($sformatf(
            "not idle after %0d cycles: queue empty %0d, reads in flight %0d, intake empty %0d, pool empty %0d, forwards empty %0d, read path empty %0d, pending %0d, reads owed %0d",
            limit,
            u_dut.sched_empty,
            u_dut.sched_inflight,
            u_dut.host_empty,
            u_dut.pool_empty,
            u_dut.wds_empty,
            u_dut.rd_empty,
            pending.size(),
            reads_outstanding()
            ));
      foreach (tag_busy[k])
      if (tag_busy[k]) $display("  owed read: port %0d tag %0d", k / TAGS, k % TAGS);
      foreach (maint_busy[k]) if (maint_busy[k]) $display("  owed maintenance read: tag %0d", k);
    end

    // Let the last commands pass the delay line into the stack
    repeat (2 * CMD_DELAY + 4) @(negedge clk);
  endtask

  function automatic int reads_outstanding();
    int n;
    n = 0;
    foreach (tag_busy[k]) if (tag_busy[k]) n++;
    foreach (maint_busy[k]) if (maint_busy[k]) n++;
    return n;
  endfunction

  // Send one host request from the initial block, between clock edges
  task automatic host_send(bit write, pc_addr_t addr, logic [AXI_DATA_W-1:0] data,
                           logic [AXI_STRB_W-1:0] strb, int port, int tag);
    pending_t p;
    host_req_t req;
    wdata_t wd;
    while (host_credits == 0 || (write && wr_credits == 0)) @(negedge clk);
    note_line(addr);
    req = '0;
    req.addr = addr;
    req.port = PORT_W'(port);
    req.tag = TAG_W'(tag);
    req.write = write;
    req.full = write && (&strb);
    wd = '{strb: strb, data: data};
    if (write) wr_credits--;
    else begin
      tag_busy[port*TAGS+tag] = 1;
      exp_sent[port*TAGS+tag] = cycle_now;
    end
    p.req   = req;
    p.wdata = wd;
    p.sent  = cycle_now;
    pending.push_back(p);
    host_credits--;
    host_req = req;
    host_req_valid = 1;
    @(negedge clk);
    host_req_valid = 0;
    if (write) begin
      host_wdata = wd;
      host_wdata_valid = 1;
    end
    @(negedge clk);
    host_wdata_valid = 0;
  endtask

  // Send a read in one cycle, so that a burst of them fills the queue faster than it drains
  task automatic host_read_quick(pc_addr_t addr, int port, int tag);
    pending_t  p;
    host_req_t req;
    while (host_credits == 0) @(negedge clk);
    note_line(addr);
    req = '0;
    req.addr = addr;
    req.port = PORT_W'(port);
    req.tag = TAG_W'(tag);
    tag_busy[port*TAGS+tag] = 1;
    exp_sent[port*TAGS+tag] = cycle_now;
    p.req = req;
    p.wdata = '0;
    p.sent = cycle_now;
    pending.push_back(p);
    host_credits--;
    host_req = req;
    host_req_valid = 1;
    @(negedge clk);
    host_req_valid = 0;
  endtask

  task automatic maint_send(req_kind_e kind, pc_addr_t addr, int tag, maint_wdata_t wd);
    sched_req_t m;
    note_line(addr);
    m = '0;
    m.kind = kind;
    m.addr = addr;
    m.tag = TAG_W'(tag);
    if (kind inside {REQ_MAINT_RD, REQ_RAW_RD, REQ_SCRUB}) maint_busy[tag] = 1;
    if (kind == REQ_SCRUB) scrubs_sent++;
    if (kind == REQ_RAW_WR) raw_exp[key_of(addr)] = wd;
    maint_req   = m;
    maint_wdata = wd;
    maint_valid = 1;
    for (int n = 0; n < 10000 && maint_valid; n++) @(negedge clk);
    if (maint_valid) begin
      error("maintenance request not accepted");
      maint_valid = 0;
    end
  endtask

  function automatic pc_addr_t line_at(int row, int bank, int col);
    pc_addr_t a;
    a = '0;
    a.row = ROW_W'(row);
    {a.sid, a.bg, a.ba} = BANK_W'(bank);
    a.col = COL_W'(col);
    return a;
  endfunction

  // Flip stored bits of one line
  function automatic void corrupt(pc_addr_t a, int bit_a, int bit_b);
    stored_t line;
    line = stack_read(key_of(a));
    line[bit_a] = ~line[bit_a];
    if (bit_b >= 0) line[bit_b] = ~line[bit_b];
    stack_mem[key_of(a)] = line;
  endfunction

  function automatic bit traffic_on();
    return !$test$plusargs("directed");
  endfunction

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  initial begin
    int ack_wait;
    int err_before;
    int ce_before;
    int ue_before;
    int wr_before;
    int rsp_before;
    int reads_before;
    int poison_before;
    pc_addr_t la;
    $assertoff;
    passed = 0;
    failed = 0;
    errors = 0;
    verbose = $test$plusargs("verbose");
    rng = SEED;
    tp = TIMING_DEFAULT;
    timing_shadow = TIMING_DEFAULT;
    apply_req = 0;
    sched_cfg = SCHED_CFG_DEFAULT;
    refresh_cfg = REFRESH_CFG_DEFAULT;
    power_cfg = '{
        pd_enable: 1'b0,
        sr_enable: 1'b0,
        pd_idle: 16'd100,
        sr_idle: 20'd3000,
        ccol_idle: 16'd256
    };
    map_cfg = MAP_CFG_DEFAULT;
    ecc_cfg = '0;
    for (int p = 0; p < NUM_PROFILES; p++) ecc_cfg.masks[p] = PROFILE0_MASK;
    map_cfg.carve_k = (REGION_W + 1)'(CARVE_K);

    // Groups 0 to 3, 0 to 5 and all 8, for a guaranteed correction of 2, 3 and 4 bits per word
    ecc_cfg.masks[1] = {{64{1'b0}}, {64{1'b1}}};
    ecc_cfg.masks[2] = {{32{1'b0}}, {96{1'b1}}};
    ecc_cfg.masks[3] = '1;
    ecc_cfg.masks[7] = '1;
    temp = 0;
    init_start = 1;
    host_req_valid = 0;
    host_wdata_valid = 0;
    maint_valid = 0;
    region_wr_valid = 0;
    region_wr_idx = '0;
    region_wr = '0;
    migr = '0;
    phy_upd_req = 0;
    traffic = 0;
    traffic_writes = 40;
    traffic_maint = 0;
    flip_rate = 0;
    hot_lines = 30;
    degraded_lines = 0;
    lookup_wait = 0;
    lookup_wait_max = 0;
    host_credits = HOST_CREDITS;
    wr_credits = HOST_WR_SLOTS;
    latency_max = 0;
    probe = 0;
    binding_errors = 0;
    migrate_slot_cols = 0;
    forwards_seen = 0;
    rmw_seen = 0;
    late_release_seen = 0;
    forward_wait_seen = 0;
    for (int b = 0; b < NUM_BANKS; b++) open_row[b] = 0;
    model_reset();
    rst_n = 0;
    $asserton;
    run(3);
    rst_n = 1;

    $display("pc: init, then the idle read budget");
    while (!init_done) @(negedge clk);
    check("init_done", init_done && model_errors == 0, $sformatf("violations %0d", model_errors));
    probe = 1;
    probe_addr = line_at(210, 21, 4);
    probe_req_at = NEVER;
    probe_act_at = NEVER;
    probe_ret_at = NEVER;
    probe_avail_at = NEVER;
    host_send(0, probe_addr, '0, '0, 5, 40);
    wait_idle(2000);
    probe = 0;
    check("idle_read_budget",
          errors == 0 && probe_act_at - probe_req_at == 2 + CMD_DELAY &&
          probe_avail_at - probe_ret_at == 4,
          $sformatf(
          "descriptor to PHY slot %0d cycles, PHY return to rsp_avail_o %0d cycles",
          probe_act_at - probe_req_at,
          probe_avail_at - probe_ret_at
          ));

    $display("pc: random host traffic with hazards on a hot set");
    traffic = !$test$plusargs("directed");
    run(20000);
    traffic = 0;
    wait_idle(20000);
    check("random_traffic",
          errors == 0 && model_errors == 0 && (reads_done > 1000 || !traffic_on()) &&
          latency_max <= COMPLETION_BOUND,
          $sformatf(
          "errors %0d, violations %0d, reads %0d, writes %0d, longest read %0d cycles",
          errors,
          model_errors,
          reads_done,
          writes_sent,
          latency_max
          ));
    check("datapath_cases",
          !traffic_on() || (forwards_seen > 0 && rmw_seen > 0 && late_release_seen > 0 &&
          forward_wait_seen > 0),
          $sformatf(
          "forwards %0d, partial writes %0d, late slot releases %0d, forward waits %0d",
          forwards_seen,
          rmw_seen,
          late_release_seen,
          forward_wait_seen
          ));
    check("credits_returned", host_credits == HOST_CREDITS && wr_credits == HOST_WR_SLOTS && idle,
          $sformatf("host %0d, write %0d, idle %0d", host_credits, wr_credits, idle));

    $display("pc: maintenance reads and writes mixed with host traffic, transient bit flips");
    traffic = traffic_on();
    traffic_maint = 50;
    flip_rate = 20;
    run(20000);
    traffic = 0;
    wait_idle(20000);
    check("mixed_traffic",
          errors == 0 && model_errors == 0 &&
          ((maint_done > 100 && ce_events > 0) || !traffic_on()),
          $sformatf(
          "errors %0d, violations %0d, maintenance reads %0d, CE %0d, UE %0d",
          errors,
          model_errors,
          maint_done,
          ce_events,
          ue_events
          ));
    traffic_maint = 0;
    flip_rate = 0;

    $display("pc: stored single-bit error is corrected and reported");
    la = line_at(200, 9, 3);
    host_send(1, la, rand_line(), '1, 0, 0);
    wait_idle(5000);
    corrupt(la, 100, -1);
    ce_before = ce_events;
    host_send(0, la, '0, '0, 1, 5);
    wait_idle(5000);
    check("stored_ce",
          errors == 0 && ce_events == ce_before + 1 && last_event.addr == la &&
          last_event.word == 1'b0 && last_event.kind == EVT_CE,
          $sformatf("errors %0d, CE events %0d", errors, ce_events - ce_before));

    $display("pc: transient double error is retried and answered OKAY");
    la = line_at(201, 17, 7);
    host_send(1, la, rand_line(), '1, 2, 0);
    wait_idle(5000);
    flip_once[key_of(la)] = '0;
    flip_once[key_of(la)][300] = 1;
    flip_once[key_of(la)][301] = 1;
    ue_before = ue_events;
    host_send(0, la, '0, '0, 2, 9);
    wait_idle(5000);
    check("transient_ue_retry",
          errors == 0 && ue_events == ue_before + 1 && last_event.word == 1'b1, $sformatf(
          "errors %0d, UE events %0d", errors, ue_events - ue_before));

    $display("pc: stored double error gives SLVERR; partial write poisons, full write repairs");
    la = line_at(202, 33, 1);
    host_send(1, la, rand_line(), '1, 3, 0);
    wait_idle(5000);
    corrupt(la, 10, 20);
    ref_bad[key_of(la)] = 1;
    err_before = slverr_seen;
    host_send(0, la, '0, '0, 3, 11);
    wait_idle(5000);
    check("stored_ue_slverr", errors == 0 && slverr_seen == err_before + 1, $sformatf(
          "errors %0d", errors));
    host_send(1, la, rand_line(), 64'h0000_0000_ffff_0000, 3, 1);
    host_send(0, la, '0, '0, 3, 12);
    wait_idle(5000);
    check("partial_write_poisons",
          errors == 0 && slverr_seen == err_before + 2 && last_event.kind == EVT_POISON, $sformatf(
          "errors %0d, last event %0d", errors, last_event.kind));
    host_send(1, la, rand_line(), '1, 3, 2);
    host_send(0, la, '0, '0, 3, 13);
    wait_idle(5000);
    check("full_write_repairs", errors == 0 && slverr_seen == err_before + 2, $sformatf(
          "errors %0d", errors));

    $display("pc: scrub corrects a stored error and writes it back");
    la = line_at(203, 40, 2);
    host_send(1, la, rand_line(), '1, 4, 0);
    wait_idle(5000);
    corrupt(la, 400, -1);
    wr_before  = wr_seen;
    rsp_before = scrub_rsp_seen;
    maint_send(REQ_SCRUB, la, 1, '0);
    wait_idle(5000);
    ce_before = ce_events;
    host_send(0, la, '0, '0, 4, 3);
    wait_idle(5000);
    check("scrub_writes_back",
          errors == 0 && wr_seen == wr_before + 1 && ce_events == ce_before &&
          scrub_rsp_seen == rsp_before + 1,
          $sformatf(
          "errors %0d, writes %0d, scrub responses %0d",
          errors,
          wr_seen - wr_before,
          scrub_rsp_seen - rsp_before
          ));

    $display("pc: clean scrubs do not write and free their buffers");
    wr_before  = wr_seen;
    rsp_before = scrub_rsp_seen;
    for (int k = 0; k < 3 * MAINT_SLOTS; k++) maint_send(REQ_SCRUB, line_at(204, k, 0), 8 + k, '0);
    wait_idle(10000);
    check("clean_scrubs",
          errors == 0 && wr_seen == wr_before && idle && scrub_rsp_seen == rsp_before + 3 * MAINT_SLOTS,
          $sformatf(
          "errors %0d, writes %0d, scrub responses %0d",
          errors,
          wr_seen - wr_before,
          scrub_rsp_seen - rsp_before
          ));

    $display("pc: raw write and raw read of a column");
    begin
      maint_wdata_t raw;
      raw = '{sideband: {rand_next(), rand_next()}, data: rand_line()};
      la  = line_at(205, 50, 9);
      maint_send(REQ_RAW_WR, la, 3, raw);
      maint_send(REQ_RAW_RD, la, 4, '0);
      wait_idle(5000);
      check("raw_column", errors == 0 && stack_read(key_of(la)) == {raw.sideband, raw.data},
            $sformatf("errors %0d", errors));
    end

    $display("pc: degraded regions of slot class 1, 2 and 3 through the check-column cache");
    for (int c = 0; c < 3; c++) begin
      @(negedge clk);
      region_wr_idx = region_t'(DEGRADED_REGION[c]);
      region_wr = '{profile: profile_id_t'(c + 1), slot: 16'(DEGRADED_SLOT[c])};
      region_wr_valid = 1;
      region_profile[DEGRADED_REGION[c]] = c + 1;
      @(negedge clk);
      region_wr_valid = 0;
    end
    $display("pc: a fill behind a full queue, with the cache empty");
    fills_behind_full = 0;
    fill_outstanding_max = 0;
    for (int k = 0; k < HOST_CREDITS; k++) host_read_quick(line_at(300 + k, 5, 0), 6, k);
    for (int k = 0; k < 4; k++) host_send(0, degraded_line(1, 9000 + 16 * k), '0, '0, 7, k);
    wait_idle(20000);
    check("degraded_fill_behind_full_queue", errors == 0 && fills_behind_full > 0, $sformatf(
          "errors %0d, fills taken with every host entry in use %0d, most host requests outstanding at a fill %0d",
          errors,
          fills_behind_full,
          fill_outstanding_max
          ));

    fills_seen = 0;
    for (int c = 0; c < 3; c++) begin
      for (int k = 0; k < 40; k++) host_send(1, degraded_line(c, 37 * k), rand_line(), '1, 0, k);
      for (int k = 0; k < 40; k++) host_send(0, degraded_line(c, 37 * k), '0, '0, 1, k);
      wait_idle(20000);
    end
    check("degraded_write_read", errors == 0 && model_errors == 0 && fills_seen > 0, $sformatf(
          "errors %0d, violations %0d, fills %0d", errors, model_errors, fills_seen));

    $display("pc: degraded lines correct more bits than profile 0");
    ce_before = ce_events;
    for (int c = 0; c < 3; c++) begin
      for (int k = 0; k < 8; k++) begin
        la = degraded_line(c, 37 * k);
        corrupt(la, 3 + k, 130 + 9 * k);
        corrupt(la, WORD_W + 17 * k, -1);
        if (c == 2) corrupt(la, 250 - k, WORD_W + 200 + k);
      end
    end
    for (int c = 0; c < 3; c++)
    for (int k = 0; k < 8; k++) host_send(0, degraded_line(c, 37 * k), '0, '0, 2, 8 * c + k);
    wait_idle(20000);
    check("degraded_correction", errors == 0 && ce_events == ce_before + 24, $sformatf(
          "errors %0d, CE events %0d of 24", errors, ce_events - ce_before));

    $display("pc: partial writes of degraded lines, written and never written");
    wr_before = rmw_seen;
    for (int c = 0; c < 3; c++) begin
      for (int k = 0; k < 12; k++) begin
        la = degraded_line(c, (k % 2 == 0) ? 37 * k : 5000 + 7 * k);
        host_send(1, la, rand_line(), {rand_next(), rand_next() | 1}, 0, k);
        host_send(0, la, '0, '0, 3, 12 * c + k);
      end
    end
    wait_idle(20000);
    check("degraded_partial_write", errors == 0 && rmw_seen >= wr_before + 36, $sformatf(
          "errors %0d, partial writes %0d", errors, rmw_seen - wr_before));

    $display("pc: check columns are written back, evicted and filled again");
    fills_seen = 0;
    wr_before  = carve_writes_seen;
    for (int k = 0; k < 200; k++) host_send(1, degraded_line(2, 3 * k + 1), rand_line(), '1, 0, k);
    wait_idle(20000);
    for (int k = 0; k < 200; k += 4) begin
      corrupt(degraded_line(2, 3 * k + 1), k, 100 + k);
      corrupt(degraded_line(2, 3 * k + 1), 200, WORD_W + k);
    end
    for (int k = 0; k < 200; k++)
    host_send(0, degraded_line(2, 3 * k + 1), '0, '0, 4 + k / TAGS, k % TAGS);
    wait_idle(20000);
    check("degraded_writeback_refill",
          errors == 0 && carve_writes_seen > wr_before && fills_seen >= 200, $sformatf(
          "errors %0d, check-column writes %0d, fills %0d",
          errors,
          carve_writes_seen - wr_before,
          fills_seen
          ));

    $display("pc: a fill whose first read is uncorrectable is repeated, and its reads replay");
    replays_seen  = 0;
    poison_before = poison_events;
    for (int k = 0; k < 4; k++) begin
      stored_t flip;
      la = degraded_line(2, 12000 + 21 * k);

      // Invert every check bit of the column once, which the full code always finds uncorrectable
      flip = '0;
      flip[CCOL_PAYLOAD_W+:INLINE_W] = '1;
      flip[AXI_DATA_W+:BASE_ROWS] = '1;
      flip_once[key_of(expected_column(la, 3, DEGRADED_SLOT[2]))] = flip;
      host_send(0, la, '0, '0, 6, k);
    end
    wait_idle(5000);
    check("degraded_fill_repeat",
          errors == 0 && replays_seen > 0 && poison_events == poison_before + 4 &&
          flip_once.size() == 0,
          $sformatf(
          "errors %0d, read replays %0d, poison events %0d",
          errors,
          replays_seen,
          poison_events - poison_before
          ));

    $display("pc: scrubs and maintenance reads of degraded lines");
    la = degraded_line(0, 37 * 20);
    corrupt(la, 77, -1);
    wr_before  = wr_seen;
    rsp_before = scrub_rsp_seen;
    maint_send(REQ_SCRUB, la, 20, '0);
    wait_idle(5000);
    ce_before = ce_events;
    maint_send(REQ_MAINT_RD, la, 21, '0);
    host_send(0, la, '0, '0, 5, 1);
    wait_idle(5000);
    check("degraded_scrub",
          errors == 0 && wr_seen == wr_before + 1 && scrub_rsp_seen == rsp_before + 1 &&
          ce_events == ce_before,
          $sformatf(
          "errors %0d, writes %0d, CE events after the scrub %0d",
          errors,
          wr_seen - wr_before,
          ce_events - ce_before
          ));

    $display("pc: a degraded line written poisoned, beside a line of the same check column");
    la = degraded_line(0, 37 * 30);
    host_send(1, la, rand_line(), '1, 0, 0);
    host_send(1, degraded_line(0, 37 * 30 + 1024), rand_line(), '1, 0, 1);
    wait_idle(5000);

    // Three failed base check bits of word 0 exceed the 2 bits that class 1 corrects, whatever the data
    corrupt(la, AXI_DATA_W + 0, AXI_DATA_W + 1);
    corrupt(la, AXI_DATA_W + 2, -1);
    ref_bad[key_of(la)] = 1;
    err_before = slverr_seen;
    host_send(1, la, rand_line(), 64'h0000_ffff_0000_0000, 0, 2);
    host_send(0, la, '0, '0, 5, 2);
    host_send(0, degraded_line(0, 37 * 30 + 1024), '0, '0, 5, 3);
    wait_idle(5000);
    check(
        "degraded_poison",
        errors == 0 && slverr_seen == err_before + 1 && last_event.kind == EVT_POISON, $sformatf(
        "errors %0d, SLVERR %0d, last event %0d", errors, slverr_seen - err_before, last_event.kind
        ));
    host_send(1, la, rand_line(), '1, 0, 3);
    host_send(0, la, '0, '0, 5, 4);
    wait_idle(5000);
    check("degraded_poison_repaired", errors == 0 && slverr_seen == err_before + 1, $sformatf(
          "errors %0d", errors));

    $display("pc: random traffic over degraded and profile-0 lines");
    degraded_lines = 40;
    reads_before = reads_done;
    lookup_wait_max = 0;
    traffic = traffic_on();
    traffic_maint = 20;
    flip_rate = 20;
    run(20000);
    traffic = 0;
    wait_idle(20000);
    check("degraded_random",
          errors == 0 && model_errors == 0 && (reads_done - reads_before > 1000 || !traffic_on()) &&
          carve_strays == 0,
          $sformatf(
          "errors %0d, violations %0d, reads %0d, fills %0d, read replays %0d, longest lookup wait %0d",
          errors,
          model_errors,
          reads_done - reads_before,
          fills_seen,
          replays_seen,
          lookup_wait_max
          ));
    traffic_maint = 0;
    flip_rate = 0;

    $display("pc: requests of a migrating region at the line that the migration has not taken");
    for (int k = 0; k < 4; k++) begin
      host_send(1, region_line_at(MIGRATE_REGION, k), rand_line(), '1, 0, k);
    end
    wait_idle(5000);

    // Open a migration to profile 1 and leave it paused before its first line, as a slow pace would
    @(negedge clk);
    migr = '{
        active: 1'b1,
        region: region_t'(MIGRATE_REGION),
        next_line: '0,
        new_profile: profile_id_t'(1),
        new_slot: 16'(MIGRATE_SLOT)
    };
    err_before = errors;
    binding_errors = 0;
    migrate_slot_cols = 0;
    for (int k = 0; k < 4; k++) host_send(0, region_line_at(MIGRATE_REGION, k), '0, '0, 7, 8 + k);
    host_send(1, region_line_at(MIGRATE_REGION, 0), rand_line(), 64'h0000_0000_0000_ff00, 7, 0);
    host_send(0, region_line_at(MIGRATE_REGION, 0), '0, '0, 7, 12);
    wait_idle(5000);
    check("migration_pointer",
          errors == err_before && binding_errors == 0 && migrate_slot_cols == 0, $sformatf(
          "errors %0d, wrong bindings %0d, column commands in the new slot %0d",
          errors - err_before,
          binding_errors,
          migrate_slot_cols
          ));

    $display("pc: PHY updates under traffic");
    traffic = 1;
    run(2000);
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      phy_upd_req = 1;
      ack_wait = 0;
      while (!phy_upd_ack && ack_wait < 4 * ACK_LIMIT) begin
        @(negedge clk);
        ack_wait++;
      end
      if (ack_wait > ACK_LIMIT)
        error($sformatf("PHY update acknowledged after %0d cycles", ack_wait));
      run(int'(rand_next() % PHY_UPD_MAX));
      phy_upd_req = 0;
      @(negedge clk);
      if (phy_upd_ack) error("acknowledge not dropped the cycle after the request");
      run(1500);
    end
    traffic = 0;
    wait_idle(20000);
    check("phy_update", errors == 0 && model_errors == 0, $sformatf(
          "errors %0d, violations %0d", errors, model_errors));

    $display("pc: timing change under traffic at 4x refresh");
    temp = 2'd2;
    traffic = 1;
    run(3000);
    timing_shadow = TIMING_DEFAULT;
    timing_shadow.rcd = 6'd9;
    timing_shadow.rp = 6'd9;
    timing_shadow.ras = 6'd18;
    timing_shadow.rc = 6'd27;
    timing_shadow.wr = 6'd10;
    timing_shadow.rfcpb = 9'd110;
    @(negedge clk);
    apply_req = 1;
    ack_wait  = 0;
    while (!apply_ack && ack_wait < 2 * APPLY_BOUND) begin
      @(negedge clk);
      ack_wait++;
    end
    tp = timing_shadow;
    apply_req = 0;
    run(10000);
    traffic = 0;
    wait_idle(20000);
    check("timing_apply", errors == 0 && model_errors == 0 && ack_wait <= APPLY_BOUND, $sformatf(
          "errors %0d, violations %0d, apply took %0d cycles", errors, model_errors, ack_wait));
    temp = 2'd0;

    $display("pc: timing change on an idle PC");
    timing_shadow = TIMING_DEFAULT;
    @(negedge clk);
    apply_req = 1;
    ack_wait  = 0;
    while (!apply_ack && ack_wait < 2 * APPLY_BOUND) begin
      @(negedge clk);
      ack_wait++;
    end
    tp = timing_shadow;
    apply_req = 0;
    traffic = 1;
    run(3000);
    traffic = 0;
    wait_idle(20000);
    check("timing_apply_idle", errors == 0 && model_errors == 0 && ack_wait < 1024, $sformatf(
          "errors %0d, violations %0d, apply took %0d cycles", errors, model_errors, ack_wait));

    $display("pc: power-down and self-refresh between bursts");
    power_cfg = '{
        pd_enable: 1'b1,
        sr_enable: 1'b1,
        pd_idle: 16'd100,
        sr_idle: 20'd3000,
        ccol_idle: 16'd256
    };
    for (int k = 0; k < 6; k++) begin
      traffic = 1;
      run(500 + int'(rand_next() % 1000));
      traffic = 0;
      run((k % 2 == 0) ? 1500 : 6000);
    end
    wait_idle(20000);
    check(
        "power_cycles", errors == 0 && model_errors == 0 && pde_seen > 0 && sre_seen > 0, $sformatf(
        "errors %0d, violations %0d, PDE %0d, SRE %0d", errors, model_errors, pde_seen, sre_seen));
    power_cfg.pd_enable = 0;
    power_cfg.sr_enable = 0;

    check("final_state",
          errors == 0 && model_errors == 0 && host_credits == HOST_CREDITS &&
          wr_credits == HOST_WR_SLOTS && idle && reads_outstanding() == 0,
          $sformatf(
          "errors %0d, violations %0d, reads %0d, peak debt %0.3f",
          errors,
          model_errors,
          reads_done,
          real'(debt_peak) / real'(tp.refi)
          ));
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endmodule
