// =============================================================================
// hrm_ack_proc_loss.sv : sends packets that loss detection declared lost
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_loss
  import hrm_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // Lost packets, each with a rate event when it is the first of its ACK
    input  logic      in_valid_i,
    output logic      in_ready_o,
    input  retx_req_t in_cmd_i,
    input  logic      in_evt_i,
    output logic      idle_o,

    output logic      ref_valid_o,
    input  logic      ref_ready_i,
    output ref_msg_t  ref_o,
    output logic      retx_valid_o,
    input  logic      retx_ready_i,
    output retx_req_t retx_o,
    output logic      rue_valid_o,
    input  logic      rue_ready_i,
    output rue_evt_t  rue_o
);

  typedef enum logic [1:0] {
    L_REF = 2'd0,
    L_CMD = 2'd1,
    L_EVT = 2'd2
  } step_e;

  logic                            head_valid;
  logic                            head_pop;
  retx_req_t                       head_cmd;
  logic                            head_evt;
  logic      [$clog2(DEPTH+1)-1:0] count;
  step_e                           step_q;
  time_t                           evt_time_q;

  hrm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(retx_req_t) + 1)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  ({in_evt_i, in_cmd_i}),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o ({head_evt, head_cmd}),
      .count_o    (count)
  );

  // The send reference is taken before the command leaves
  assign ref_valid_o  = head_valid && (step_q == L_REF);
  assign ref_o        = '{desc: head_cmd.desc, kind: REF_SEND, take: 1'b1};
  assign retx_valid_o = head_valid && (step_q == L_CMD);
  assign retx_o       = head_cmd;
  assign rue_valid_o  = head_valid && (step_q == L_EVT);

  always_comb begin
    rue_o      = '0;
    rue_o.conn = head_cmd.conn;
    rue_o.kind = RUE_RETX;
    rue_o.now  = evt_time_q;
  end

  assign head_pop = (retx_valid_o && retx_ready_i && !head_evt) || (rue_valid_o && rue_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= L_REF;
    end else begin
      if (ref_valid_o && ref_ready_i) step_q <= L_CMD;
      if (retx_valid_o && retx_ready_i) step_q <= head_evt ? L_EVT : L_REF;
      if (rue_valid_o && rue_ready_i) step_q <= L_REF;
    end
  end

  // The event carries the time the packet left for the scheduler
  always_ff @(posedge clk_i) begin
    if (retx_valid_o && retx_ready_i) evt_time_q <= now_i;
  end

  assign idle_o = !head_valid;

  logic unused_count;
  assign unused_count = ^count;

  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_retx, retx_valid_o, retx_ready_i, retx_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rue_after_cmd, rue_valid_o |-> head_evt, clk_i, rst_ni)
  `HRM_ASSERT(a_lost_retx, in_valid_i |-> in_cmd_i.retx && in_cmd_i.ack_req, clk_i, rst_ni)

endmodule
