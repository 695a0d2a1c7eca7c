// Patrol scrubber of one PC
module lk_ras_scrub
  import lk_pkg::*;
  import lk_ras_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic       [SCRUB_INTERVAL_W-1:0] interval_i,
    input  logic                              addr_wr_i,
    input  logic       [       PC_LINE_W-1:0] addr_wr_data_i,
    output logic       [       PC_LINE_W-1:0] addr_o,
    output logic                              req_valid_o,
    output sched_req_t                        req_o,
    input  logic                              req_ready_i,
    input  logic                              rsp_valid_i,
    input  logic       [           TAG_W-1:0] rsp_tag_i,
    output logic                              done_o
);
  `include "lk_assert.svh"

  localparam logic [MERGE_W-1:0] SCRUB_BUF = MERGE_W'(WDS_DEPTH + SCRUB_SLOT);

  logic       [SCRUB_INTERVAL_W-1:0] timer_q;
  logic       [       PC_LINE_W-1:0] addr_q;
  logic       [     SCRUB_SEQ_W-1:0] seq_q;
  logic                              valid_q;
  logic                              in_flight_q;
  sched_req_t                        req_q;
  logic                              due;
  logic                              start;
  logic                              accept;
  logic                              done;

  assign due = (interval_i != '0) && (timer_q >= interval_i);
  assign start = due && !valid_q && !in_flight_q;
  assign accept = valid_q && req_ready_i;
  assign done = in_flight_q && rsp_valid_i && (rsp_tag_i == req_q.tag);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
      addr_q <= '0;
      seq_q <= '0;
      valid_q <= 1'b0;
      in_flight_q <= 1'b0;
      req_q <= '0;
    end else begin
      // Count cycles since the last request
      if (interval_i == '0) timer_q <= '0;
      else if (accept) timer_q <= SCRUB_INTERVAL_W'(1);
      else if (!due) timer_q <= timer_q + 1'b1;

      // Build the next request and step the address
      if (start) begin
        valid_q <= 1'b1;
        seq_q <= seq_q + 1'b1;
        req_q <= '{
            kind: REQ_SCRUB,
            addr: pc_addr_t'(addr_q),
            port: '0,
            tag: {SLOT_W'(SCRUB_SLOT), SCRUB_PATROL, seq_q},
            buf_idx: SCRUB_BUF,
            profile: '0,
            new_profile: '0,
            ccol: '0
        };
      end else if (accept) begin
        valid_q <= 1'b0;
      end

      if (addr_wr_i) addr_q <= addr_wr_data_i;
      else if (start) addr_q <= addr_q + 1'b1;

      if (accept) in_flight_q <= 1'b1;
      else if (done) in_flight_q <= 1'b0;
    end
  end

  assign addr_o = addr_q;
  assign req_valid_o = valid_q;
  assign req_o = req_q;
  assign done_o = done;

  `LK_ASSERT(OneScrubAtATime, !(valid_q && in_flight_q))
  `LK_ASSERT(RequestHeld, valid_q && !req_ready_i |=> valid_q && $stable(req_q))
  `LK_ASSERT_KNOWN(ValidKnown, req_valid_o)
endmodule
