// =============================================================================
// hrm_ack_proc_drain.sv : background release walk of closed connections
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_drain
  import hrm_pkg::*;
#(
    parameter  int unsigned POOL  = 1024,
    parameter  int unsigned DEPTH = 8,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lists of a connection closed by the serial engine
    input  logic                      in_valid_i,
    input  cpl_status_e               in_status_i,
    input  conn_t                     in_conn_i,
    input  list_t       [        2:0] in_queues_i,     // push, pull, pull-response queues
    input  logic                      in_head_pull_i,
    input  list_t       [NUM_WIN-1:0] in_out_i,
    output logic                      room_o,
    output logic        [  CNT_W-1:0] level_o,

    // Walk of a teardown ended, every reference dropped
    output logic td_done_o,
    output logic busy_o,

    // Descriptor reads, granted when the serial engine has none waiting
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         lk_rd_valid_o,
    input  logic         lk_rd_ready_i,
    output desc_t        lk_rd_desc_o,
    input  logic         lk_rsp_valid_i,
    input  desc_t        lk_rsp_next_i,
    input  desc_kind_e   lk_rsp_kind_i,

    // List references and error completions
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_evt_t cpl_o
);

  typedef struct packed {
    cpl_status_e         status;
    conn_t               conn;
    logic                head_pull;
    list_t [2:0]         queues;
    list_t [NUM_WIN-1:0] out;
  } entry_t;

  // ===========================================================================
  // Closed connections, walked in the order they were closed
  // ===========================================================================

  entry_t in_entry, head;
  logic head_valid, in_ready, pop;
  logic [CNT_W-1:0] count;

  always_comb begin
    in_entry.status    = in_status_i;
    in_entry.conn      = in_conn_i;
    in_entry.head_pull = in_head_pull_i;
    in_entry.queues    = in_queues_i;
    in_entry.out       = in_out_i;
  end

  hrm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(entry_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_entry),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (count)
  );

  // A retry limit may close a connection only while two entries are free,
  // so the one teardown that the register block runs at a time always finds
  // room and the serial engine never waits for a walk
  assign room_o  = (32'(count) + 2) <= DEPTH;
  assign level_o = count;

  // ===========================================================================
  // Walk of the head entry
  // ===========================================================================

  logic start, walk_done, walk_busy;
  logic running_q, ending_q, closed_q;

  assign start = head_valid && !running_q && !ending_q && !walk_busy;
  assign pop   = walk_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      ending_q  <= 1'b0;
      closed_q  <= 1'b0;
    end else begin
      if (start) running_q <= 1'b1;
      if (walk_done) begin
        running_q <= 1'b0;
        ending_q  <= 1'b1;
        closed_q  <= (head.status == CPL_CLOSED);
      end else if (ending_q && !walk_busy) begin
        ending_q <= 1'b0;
      end
    end
  end

  assign td_done_o = ending_q && !walk_busy && closed_q;
  assign busy_o    = head_valid || ending_q || walk_busy;

  hrm_ack_proc_lists #(
      .POOL(POOL)
  ) u_walk (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start),
      .status_i      (head.status),
      .conn_i        (head.conn),
      .queues_i      (head.queues),
      .head_pull_i   (head.head_pull),
      .out_i         (head.out),
      .done_o        (walk_done),
      .busy_o        (walk_busy),
      .st_rd_valid_o (st_rd_valid_o),
      .st_rd_ready_i (st_rd_ready_i),
      .st_rd_desc_o  (st_rd_desc_o),
      .st_rsp_valid_i(st_rsp_valid_i),
      .st_rsp_data_i (st_rsp_data_i),
      .lk_rd_valid_o (lk_rd_valid_o),
      .lk_rd_ready_i (lk_rd_ready_i),
      .lk_rd_desc_o  (lk_rd_desc_o),
      .lk_rsp_valid_i(lk_rsp_valid_i),
      .lk_rsp_next_i (lk_rsp_next_i),
      .lk_rsp_kind_i (lk_rsp_kind_i),
      .ref_valid_o   (ref_valid_o),
      .ref_ready_i   (ref_ready_i),
      .ref_o         (ref_o),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_o         (cpl_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The hand-off is taken in the cycle it is offered
  `HRM_ASSERT(a_handoff_taken, in_valid_i |-> in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_retry_room, in_valid_i && (in_status_i != CPL_CLOSED) |-> room_o, clk_i, rst_ni)
  `HRM_ASSERT(a_done_of_head, walk_done |-> head_valid && running_q, clk_i, rst_ni)
  `HRM_ASSERT(a_no_response_idle, st_rsp_valid_i || lk_rsp_valid_i |-> running_q, clk_i, rst_ni)

endmodule
