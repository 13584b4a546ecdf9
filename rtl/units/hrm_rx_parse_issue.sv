// =============================================================================
// hrm_rx_parse_issue.sv : context update issue of the receive parser
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse_issue
  import hrm_pkg::*;
  import hrm_rx_parse_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned DATA_WIN  = 128,
    parameter  int unsigned REQ_WIN   = 32,
    parameter  int unsigned INFL      = 8,
    parameter  int unsigned HDR_BURST = 4,
    parameter  int unsigned OUT_DEPTH = 8,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN),
    localparam int unsigned ROOM_W    = $clog2(OUT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic      pkt_valid_i,
    output logic      pkt_ready_o,
    input  rx_pinfo_t pkt_i,

    // rx_ctx requests and their responses
    output logic                   ctx_req_valid_o,
    input  logic                   ctx_req_ready_i,
    output ctx_op_e                ctx_req_op_o,
    output conn_t                  ctx_req_conn_o,
    output logic    [RX_CTX_W-1:0] ctx_req_wdata_o,
    input  logic                   ctx_rsp_valid_i,

    // Free entries of the two output queues, and stage 1 in use
    input logic [ROOM_W-1:0] disp_room_i,
    input logic [ROOM_W-1:0] ack_room_i,
    input logic              s1_valid_i,

    // Oldest packet in flight, leaving for stage 0
    output logic      pop_o,
    output rx_pinfo_t head_o
);

  localparam int unsigned CONN_IW = $clog2(NUM_CONN);
  localparam int unsigned IF_W = $clog2(INFL + 1);

  // ===========================================================================
  // Issue: one context update per packet, in packet order
  // ===========================================================================

  logic fq_valid, fq_ready, fq_push, fq_pop;
  rx_pinfo_t            fq_head;
  logic      [IF_W-1:0] fq_count;
  logic      [IF_W-1:0] noreq_q;
  logic is_req, room_ok, can_issue, issue_fire;
  logic [IF_W:0] pending;

  // Everything issued and not yet pushed out must fit the output queues
  assign pending = (IF_W + 1)'(fq_count) + (IF_W + 1)'(s1_valid_i);
  assign room_ok = (pending < (IF_W + 1)'(disp_room_i)) && (pending < (IF_W + 1)'(ack_room_i));

  // Header rate: context updates are paced at one per two cycles, with a
  // short burst after idle time. Faster admission of one-beat packets would
  // outrun the target layer's answers, which share the store, and push
  // slots would run out with the ULP ready.
  localparam int unsigned RATE_MAX = 2 * HDR_BURST;
  localparam int unsigned RATE_W = $clog2(RATE_MAX + 1);

  logic [RATE_W-1:0] rate_q;
  logic              rate_ok;

  assign rate_ok = (rate_q >= RATE_W'(2));

  assign is_req = (pkt_i.noreq == NOREQ_NONE);
  assign can_issue = pkt_valid_i && fq_ready && room_ok &&
                     (!is_req || ((noreq_q == '0) && rate_ok));

  assign ctx_req_valid_o = can_issue && is_req;
  assign ctx_req_op_o = CTX_RMW;
  assign ctx_req_conn_o = conn_t'(pkt_i.index[CONN_IW-1:0]);
  assign ctx_req_wdata_o = '0;

  assign issue_fire = can_issue && (!is_req || ctx_req_ready_i);
  assign pkt_ready_o = issue_fire;
  assign fq_push = issue_fire;

  // Packets in flight, with the head in a register so that stage 0 starts
  // from a flop rather than from the pointer's select
  hrm_fifo_head #(
      .DEPTH(INFL),
      .WIDTH($bits(rx_pinfo_t))
  ) u_inflight (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fq_push),
      .in_ready_o (fq_ready),
      .in_data_i  (pkt_i),
      .out_valid_o(fq_valid),
      .out_ready_i(fq_pop),
      .out_data_o (fq_head),
      .count_o    (fq_count)
  );

  // A packet retired without access waits for every earlier response, and
  // later requests wait for it, so it never meets a response at stage 0.
  logic noreq_head;
  assign noreq_head = fq_valid && (fq_head.noreq != NOREQ_NONE);
  assign fq_pop     = ctx_rsp_valid_i || noreq_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noreq_q <= '0;
      rate_q  <= RATE_W'(RATE_MAX);
    end else begin
      noreq_q <= noreq_q + IF_W'(issue_fire && !is_req) - IF_W'(noreq_head);
      rate_q  <= rate_q + RATE_W'(rate_q != RATE_W'(RATE_MAX)) -
                 ((issue_fire && is_req) ? RATE_W'(2) : '0);
    end
  end

  assign pop_o  = fq_pop;
  assign head_o = fq_head;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_no_underflow, fq_pop |-> fq_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_at_req_head, ctx_rsp_valid_i |-> (fq_valid && (fq_head.noreq == NOREQ_NONE)),
              clk_i, rst_ni)
  `HRM_ASSERT(a_conn_range, ctx_req_valid_o |-> (pkt_i.index < 24'(NUM_CONN)), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_op_o, ctx_req_conn_o
                        }, clk_i, rst_ni)

endmodule
