// =============================================================================
// hrm_ack_proc_client.sv : tx_ctx client shared by both engines
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_client
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned JOBS  = 16,
    localparam int unsigned JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Serial engine
    input  logic    s_req_valid_i,
    output logic    s_req_ready_o,
    input  conn_t   s_req_conn_i,
    output logic    s_rsp_valid_o,
    input  logic    s_wr_valid_i,
    input  conn_t   s_wr_conn_i,
    input  tx_ctx_t s_wr_data_i,

    // Release path, tagged with the job entry
    input  logic             r_req_valid_i,
    output logic             r_req_ready_o,
    input  conn_t            r_req_conn_i,
    input  logic [JOB_W-1:0] r_req_tag_i,
    output logic             r_rsp_valid_o,
    output logic [JOB_W-1:0] r_rsp_tag_o,
    output logic [ JOBS-1:0] r_rsp_hot_o,
    input  logic             r_wr_valid_i,
    input  conn_t            r_wr_conn_i,
    input  tx_ctx_t          r_wr_data_i,

    // tx_ctx port
    output logic    ctx_req_valid_o,
    input  logic    ctx_req_ready_i,
    output ctx_op_e ctx_req_op_o,
    output conn_t   ctx_req_conn_o,
    output tx_ctx_t ctx_req_wdata_o,
    input  logic    ctx_rsp_valid_i,
    output logic    ctx_wr_valid_o,
    output conn_t   ctx_wr_conn_o,
    output tx_ctx_t ctx_wr_data_o
);

  // Each entry and the serial engine have at most one lock request open
  localparam int unsigned TAG_DEPTH = JOBS + 1;

  // ===========================================================================
  // Requests
  // ===========================================================================

  localparam int unsigned CNT_W = $clog2(TAG_DEPTH + 1);

  logic [JOB_W-1:0] tag_in;
  logic             req_sel;

  hrm_ack_proc_merge #(
      .WIDTH(CONN_W + JOB_W)
  ) u_req_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(s_req_valid_i),
      .a_ready_o(s_req_ready_o),
      .a_data_i ({s_req_conn_i, JOB_W'(0)}),
      .b_valid_i(r_req_valid_i),
      .b_ready_o(r_req_ready_o),
      .b_data_i ({r_req_conn_i, r_req_tag_i}),
      .valid_o  (ctx_req_valid_o),
      .ready_i  (ctx_req_ready_i),
      .sel_o    (req_sel),
      .data_o   ({ctx_req_conn_o, tag_in})
  );

  assign ctx_req_op_o    = CTX_LOCK;
  assign ctx_req_wdata_o = '0;

  // ===========================================================================
  // Responses, in request order
  // ===========================================================================

  // The tags wait oldest first in a shift queue, each with its entry
  // decoded, so the head comes from a register. Its entry bit enables the
  // load of a whole held context and picks the next ACK to apply.
  logic [TAG_DEPTH-1:0][JOBS:0] tag_q;
  logic [    CNT_W-1:0]         tag_count_q;
  logic                         tag_push;
  logic                         tag_valid;
  logic                         tag_room;

  assign tag_push  = ctx_req_valid_o && ctx_req_ready_i;
  assign tag_valid = (tag_count_q != '0);
  assign tag_room  = (tag_count_q != CNT_W'(TAG_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q       <= '0;
      tag_count_q <= '0;
    end else begin
      automatic logic [TAG_DEPTH-1:0][JOBS:0] tags;
      automatic logic [CNT_W-1:0] count;
      tags  = tag_q;
      count = tag_count_q;
      if (ctx_rsp_valid_i) begin
        tags  = tags >> (JOBS + 1);
        count = count - 1'b1;
      end
      if (tag_push) begin
        tags[count] = {req_sel, JOBS'(1) << tag_in};
        count       = count + 1'b1;
      end
      tag_q       <= tags;
      tag_count_q <= count;
    end
  end

  always_comb begin
    r_rsp_tag_o = '0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (tag_q[0][e]) r_rsp_tag_o = JOB_W'(e);
    end
  end

  assign r_rsp_valid_o = ctx_rsp_valid_i && tag_q[0][JOBS];
  assign r_rsp_hot_o   = tag_q[0][JOBS-1:0];
  assign s_rsp_valid_o = ctx_rsp_valid_i && !tag_q[0][JOBS];

  // ===========================================================================
  // Write-backs
  // ===========================================================================

  // The serial engine writes in a fixed cycle, the release path waits
  assign ctx_wr_valid_o = s_wr_valid_i || r_wr_valid_i;
  assign ctx_wr_conn_o  = s_wr_valid_i ? s_wr_conn_i : r_wr_conn_i;
  assign ctx_wr_data_o  = s_wr_valid_i ? s_wr_data_i : r_wr_data_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_rsp_tagged, ctx_rsp_valid_i |-> tag_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_tag_room, tag_push |-> tag_room, clk_i, rst_ni)
  `HRM_ASSERT(a_one_write, !(s_wr_valid_i && r_wr_valid_i && (s_wr_conn_i == r_wr_conn_i)),
              clk_i, rst_ni)

endmodule
