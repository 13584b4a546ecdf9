// =============================================================================
// hrm_ack_proc_rx_error.sv : receive side of a retry limit
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_rx_error
  import hrm_pkg::*;
#(
    parameter  int unsigned RX_CTX_W = 256,
    parameter  int unsigned DEPTH    = 8,
    localparam int unsigned CNT_W    = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Retry-limit event of the serial engine, then the job's write-back
    input logic  evt_i,
    input logic  wr_valid_i,
    input conn_t wr_conn_i,
    input gen_t  wr_gen_i,

    // rx_ctx lock
    output logic                ctx_req_valid_o,
    input  logic                ctx_req_ready_i,
    output ctx_op_e             ctx_req_op_o,
    output conn_t               ctx_req_conn_o,
    output logic [RX_CTX_W-1:0] ctx_req_wdata_o,
    input  logic                ctx_rsp_valid_i,
    input  logic [RX_CTX_W-1:0] ctx_rsp_data_i,
    output logic                ctx_wr_valid_o,
    output conn_t               ctx_wr_conn_o,
    output logic [RX_CTX_W-1:0] ctx_wr_data_o
);

  localparam int unsigned RX_W = $bits(rx_ctx_t);

  typedef struct packed {
    conn_t conn;
    gen_t  gen;
  } entry_t;

  typedef enum logic [1:0] {
    R_IDLE = 2'd0,
    R_LOCK = 2'd1,
    R_RSP  = 2'd2,
    R_WR   = 2'd3
  } state_e;

  // ===========================================================================
  // Connections to close
  // ===========================================================================

  // The event leaves ahead of the write-back, which gives the generation
  // the receive side must still have
  logic pend_q;
  logic in_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= 1'b0;
    end else if (evt_i) begin
      pend_q <= 1'b1;
    end else if (wr_valid_i) begin
      pend_q <= 1'b0;
    end
  end

  assign in_valid = pend_q && wr_valid_i;

  entry_t             head;
  logic               head_valid;
  logic               in_ready;
  logic               pop;
  logic   [CNT_W-1:0] count;

  hrm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  ({wr_conn_i, wr_gen_i}),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (count)
  );

  // ===========================================================================
  // Lock, state update, write
  // ===========================================================================

  state_e                state_q;
  logic   [RX_CTX_W-1:0] word_q;
  rx_ctx_t               rsp;

  assign rsp = rx_ctx_t'(ctx_rsp_data_i[RX_CTX_W-1-:RX_W]);
  assign pop = (state_q == R_WR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= R_IDLE;
    end else begin
      case (state_q)
        R_IDLE:  if (head_valid) state_q <= R_LOCK;
        R_LOCK:  if (ctx_req_ready_i) state_q <= R_RSP;
        R_RSP:   if (ctx_rsp_valid_i) state_q <= R_WR;
        default: state_q <= R_IDLE;
      endcase
    end
  end

  // A teardown that overtook the queue has moved the receive side to the
  // next generation, and its context is written back unchanged
  always_ff @(posedge clk_i) begin
    if (ctx_rsp_valid_i) begin
      word_q <= ctx_rsp_data_i;
      if ((rsp.gen == head.gen) && ((rsp.state == CONN_OPEN) || (rsp.state == CONN_UNSYNC))) begin
        word_q[RX_CTX_W-1-:$bits(conn_state_e)] <= CONN_ERROR;
      end
    end
  end

  assign ctx_req_valid_o = (state_q == R_LOCK);
  assign ctx_req_op_o    = CTX_LOCK;
  assign ctx_req_conn_o  = head.conn;
  assign ctx_req_wdata_o = '0;
  assign ctx_wr_valid_o  = (state_q == R_WR);
  assign ctx_wr_conn_o   = head.conn;
  assign ctx_wr_data_o   = word_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_queue_room, in_valid |-> in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_event_then_write, evt_i |-> !pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_queue_level, count <= CNT_W'(DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, ctx_rsp_valid_i |-> (state_q == R_RSP), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lock_req, ctx_req_valid_o, ctx_req_ready_i, ctx_req_conn_o, clk_i, rst_ni)

endmodule
