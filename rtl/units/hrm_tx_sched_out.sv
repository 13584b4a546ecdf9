// =============================================================================
// hrm_tx_sched_out.sv : scheduler command slots, queues and output
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_out
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_PICKS   = 8,
    parameter  int unsigned POOL        = 1024,
    parameter  int unsigned CMDQ_DEPTH  = 8,
    parameter  int unsigned RETXQ_DEPTH = 2,
    localparam int unsigned PKW         = $clog2(NUM_PICKS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Slots of the command queue: running picks ask, a new pick brings one
    input  logic [NUM_PICKS-1:0] slot_req_i,
    input  logic [NUM_PICKS-1:0] slot_first_i,
    output logic [NUM_PICKS-1:0] slot_grant_o,
    input  logic [NUM_PICKS-1:0] slot_ret_i,
    input  logic                 start_i,
    output logic                 start_ok_o,

    // Commands of the picks
    input  logic    [NUM_PICKS-1:0] pk_cmd_valid_i,
    output logic    [NUM_PICKS-1:0] pk_cmd_ready_o,
    input  tx_cmd_t [NUM_PICKS-1:0] pk_cmd_i,

    // Retransmissions and fills, strict priority
    input  logic      retx_valid_i,
    output logic      retx_ready_o,
    input  retx_req_t retx_i,

    // Descriptors waiting in the retransmission queue
    output logic [POOL-1:0] queued_o,

    // Packets to the formatter
    output logic          cmd_valid_o,
    input  logic          cmd_ready_i,
    output tx_cmd_t       cmd_o,
    output logic    [7:0] cmd_queued_o
);

  localparam int unsigned CQ_W = $clog2(CMDQ_DEPTH + 1);

  // ===========================================================================
  // Command slots
  // ===========================================================================

  // A pick runs only with a slot of the command queue reserved for its next
  // packet, so it never holds its tx_ctx lock while the formatter is busy.
  // Slots go to running picks first, and a new pick starts in the same cycle
  // when a second slot is free. Picks of the earlier round are served
  // first, because the ring waits for them before it starts a new round.
  logic [NUM_PICKS-1:0] slot_rr, slot_ask, slot_early;
  logic [CQ_W-1:0] resv_q, cmdq_count, slot_rets;
  logic [CQ_W:0] slot_used;
  logic slot_avail, slot_give, cmd_take;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_slot_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (slot_ask),
      .advance_i(slot_give),
      .grant_o  (slot_rr)
  );

  assign slot_early   = slot_req_i & slot_first_i;
  assign slot_ask     = (slot_early != '0) ? slot_early : slot_req_i;

  // While retransmissions wait, here or at the port, no new slot is given,
  // so the command queue drains to them rather than filling again ahead of
  // them, and each waits for at most the commands queued before the first
  logic retx_wait_q;

  assign slot_used    = (CQ_W + 1)'(cmdq_count) + (CQ_W + 1)'(resv_q);
  assign slot_avail   = (slot_used < (CQ_W + 1)'(CMDQ_DEPTH)) && !retx_wait_q;
  assign slot_give    = slot_avail && (slot_req_i != '0);
  assign slot_grant_o = slot_give ? slot_rr : '0;
  assign start_ok_o   = !retx_wait_q &&
                        ((slot_used + (CQ_W + 1)'(slot_give)) < (CQ_W + 1)'(CMDQ_DEPTH));

  always_comb begin
    slot_rets = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      slot_rets = slot_rets + CQ_W'(slot_ret_i[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_q + CQ_W'(slot_give) + CQ_W'(start_i) - CQ_W'(cmd_take) - slot_rets;
    end
  end

  // ===========================================================================
  // Queues: retransmissions first
  // ===========================================================================

  logic [NUM_PICKS-1:0] cmd_grant;
  logic [PKW-1:0] cmd_gid;
  logic cmdq_in_ready, cmdq_valid, cmdq_ready;
  logic [$bits(tx_cmd_t)-1:0] cmdq_out, retxq_out;
  logic retxq_in_ready, retxq_valid, retxq_ready;
  logic [CQ_W:0] cmd_in_cnt_q, cmd_out_cnt_q, retxq_snap;
  logic retx_turn;
  logic [$clog2(RETXQ_DEPTH+1)-1:0] retxq_count;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_cmd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pk_cmd_valid_i),
      .advance_i(cmd_take),
      .grant_o  (cmd_grant)
  );

  always_comb begin
    cmd_gid = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (cmd_grant[p]) cmd_gid = PKW'(p);
    end
  end

  assign cmd_take       = cmdq_in_ready && (pk_cmd_valid_i != '0);
  assign pk_cmd_ready_o = cmd_take ? cmd_grant : '0;

  hrm_fifo #(
      .DEPTH(CMDQ_DEPTH),
      .WIDTH($bits(tx_cmd_t))
  ) u_cmd_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_take),
      .in_ready_o (cmdq_in_ready),
      .in_data_i  (pk_cmd_i[cmd_gid]),
      .out_valid_o(cmdq_valid),
      .out_ready_i(cmdq_ready),
      .out_data_o (cmdq_out),
      .count_o    (cmdq_count)
  );

  assign retx_ready_o = init_done_i && retxq_in_ready;

  // A retransmission keeps the count of first transmissions queued ahead
  // of it, and leaves only after them: the scheduler writes a packet to the
  // window list before its command leaves, so the acknowledgment processor
  // can resend a packet whose first transmission still waits here.
  hrm_fifo #(
      .DEPTH(RETXQ_DEPTH),
      .WIDTH(CQ_W + 1 + $bits(tx_cmd_t))
  ) u_retx_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retx_valid_i && retx_ready_o),
      .in_ready_o (retxq_in_ready),
      .in_data_i  ({cmd_in_cnt_q, retx_i}),
      .out_valid_o(retxq_valid),
      .out_ready_i(retxq_ready),
      .out_data_o ({retxq_snap, retxq_out}),
      .count_o    (retxq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) retx_wait_q <= 1'b0;
    else         retx_wait_q <= retxq_valid || (retx_valid_i && !retx_ready_o);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_in_cnt_q  <= '0;
      cmd_out_cnt_q <= '0;
    end else begin
      if (cmd_take) cmd_in_cnt_q <= cmd_in_cnt_q + 1'b1;
      if (cmdq_valid && cmdq_ready) cmd_out_cnt_q <= cmd_out_cnt_q + 1'b1;
    end
  end

  assign retx_turn = retxq_valid && (retxq_snap == cmd_out_cnt_q);

  // Queued marks, which resend walks pass. An entry that leaves as the same
  // descriptor enters again stays marked.
  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  logic [POOL-1:0] queued_q;
  tx_cmd_t retxq_head;

  assign retxq_head = tx_cmd_t'(retxq_out);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (retxq_valid && retxq_ready) queued_q[retxq_head.desc[AW-1:0]] <= 1'b0;
      if (retx_valid_i && retx_ready_o) queued_q[retx_i.desc[AW-1:0]] <= 1'b1;
    end
  end

  assign queued_o = queued_q;

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic out_take, out_valid_q;
  tx_cmd_t out_head, out_cmd_q;

  assign out_head    = tx_cmd_t'(retx_turn ? retxq_out : cmdq_out);
  assign out_take    = (retx_turn || cmdq_valid) && (!out_valid_q || cmd_ready_i);
  assign retxq_ready = out_take && retx_turn;
  assign cmdq_ready  = out_take && !retx_turn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_take) begin
      out_valid_q <= 1'b1;
    end else if (cmd_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_take) out_cmd_q <= out_head;
  end

  assign cmd_valid_o  = out_valid_q;
  assign cmd_o        = out_cmd_q;

  // Commands still here, for the teardown fence
  assign cmd_queued_o = 8'(cmdq_count) + 8'(retxq_count) + 8'(out_valid_q);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `HRM_ASSERT(a_cmdq_bound, slot_used <= (CQ_W + 1)'(CMDQ_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_reserved, cmd_take |-> (resv_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_retxq_bound, retxq_count <= $bits(retxq_count)'(RETXQ_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_retx_order,
              retxq_valid |-> ((retxq_snap - cmd_out_cnt_q) <= (CQ_W + 1)'(cmdq_count)), clk_i,
              rst_ni)

endmodule
