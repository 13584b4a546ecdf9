// =============================================================================
// hrm_tx_sched_pick_end.sv : end of a pick, write-back and requeue
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_pick_end
  import hrm_pkg::*;
  import hrm_tx_sched_pkg::*;
#(
    parameter  int unsigned PACE_SHIFT = 6,
    localparam int unsigned SLOT_TW    = TIME_W - PACE_SHIFT
) (
    input logic clk_i,
    input logic rst_ni,

    // State of the pick at its end
    input logic                      wb_i,
    input tx_ctx_t                   ctx_i,
    input sched_word_t               word_i,
    input logic        [        3:0] round_i,
    input logic                      open_i,
    input logic                      paced_i,
    input logic                      sent_i,
    input logic                      sent_data_i,
    input logic                      rate_new_i,
    input logic                      idle_before_i,
    input logic                      yield_i,
    input logic                      rs_pick_i,
    input logic                      rs_act_i,
    input logic                      rs_ended_i,
    input logic                      kept_last_i,
    input logic        [NUM_WIN-1:0] walk_wait_i,
    input logic                      walk_parked_i,
    input logic                      any_cand_i,
    input logic                      data_held_i,
    input logic        [ TIME_W-1:0] send_next_i,
    input logic                      pace_wait_i,
    input logic        [SLOT_TW-1:0] slot_send_i,
    input logic        [SLOT_TW-1:0] slot_wait_i,

    // Steps of the end already accepted
    input  logic wr_done_i,
    input  logic rq_done_i,
    input  logic arm_done_i,
    output logic requeue_o,
    output logic arm_need_o,

    // Write-back, with the pace word when a paced packet or a resend left
    output logic        wr_valid_o,
    output tx_ctx_t     wr_data_o,
    output logic        wr_blocked_o,
    output logic        word_wr_o,
    output sched_word_t word_wr_data_o,

    // Retransmission timer
    output logic       arm_valid_o,
    output gen_t       arm_gen_o,
    output logic       arm_walk_o,
    output logic [3:0] arm_backoff_o,
    input  logic       arm_probe_i,

    // Requeue on the ring, a pacer slot or the resend ring
    output logic               rq_valid_o,
    output logic               rq_pace_o,
    output logic               rq_rs_o,
    output logic [SLOT_TW-1:0] rq_slot_o,
    output logic [        3:0] rq_round_o
);

  // ===========================================================================
  // Eligible state of the connection
  // ===========================================================================

  logic more_work, new_work, rs_other, rs_left;
  sched_state_e next_sched;
  logic rq_pace;

  // A resend waiting behind the walk of another window brings the
  // connection back to the ring
  assign rs_other  = (walk_wait_i != '0);
  assign rs_left   = rs_act_i || rs_other;
  assign new_work  = ctx_i.pdata_q.valid || ctx_i.push_q.valid || ctx_i.pull_q.valid;
  assign more_work = new_work || rs_left || walk_parked_i;

  // Data held only by pacing waits on a pacer slot; a request still
  // sendable keeps the connection on the ring. Work behind a closed window
  // parks the connection only when no window has any, and not when a rate
  // result came during the pick, because the wake path skips a connection
  // that is not yet marked blocked.
  always_comb begin
    rq_pace = 1'b0;
    if (!open_i || !more_work) begin
      next_sched = SCH_IDLE;
    end else if ((any_cand_i || rs_other) && !(paced_i && sent_data_i)) begin
      next_sched = SCH_RING;
    end else if (data_held_i) begin
      next_sched = SCH_PACER;
      rq_pace    = 1'b1;
    end else if (any_cand_i || rs_other || rate_new_i) begin
      next_sched = SCH_RING;
    end else begin
      next_sched = SCH_BLOCKED;
    end
  end

  // A resend-ring pick leaves the eligible state alone, except to wake the
  // new packets its walk held back, or to hand a paced walk to the
  // connection's own picks. A parked walk leaves an idle connection
  // blocked, so that an ACK that advances a base wakes it.
  logic parked, rs_keep, rs_paced;
  sched_state_e rs_sched;

  assign parked   = (ctx_i.sched == SCH_IDLE) || (ctx_i.sched == SCH_BLOCKED);
  assign rs_paced = paced_i && (sent_data_i || data_held_i);
  assign rs_keep  = open_i && rs_left && !rs_paced;

  always_comb begin
    rs_sched = ctx_i.sched;
    if (parked && open_i && rs_left && rs_paced) begin
      rs_sched = SCH_PACER;
    end else if (parked && open_i && !rs_left && new_work) begin
      rs_sched = SCH_RING;
    end else if (parked && open_i && !rs_left && walk_parked_i) begin
      rs_sched = SCH_BLOCKED;
    end
  end

  // A pick that yields its lock keeps the connection and its state
  always_comb begin
    if (yield_i) begin
      requeue_o = 1'b0;
    end else if (rs_pick_i) begin
      requeue_o = rs_keep || ((rs_sched != ctx_i.sched) && (rs_sched != SCH_BLOCKED));
    end else begin
      requeue_o = (next_sched == SCH_RING) || (next_sched == SCH_PACER);
    end
  end

  // ===========================================================================
  // Write-back words
  // ===========================================================================

  logic arm_first, arm_walk;

  always_comb begin
    wr_data_o = ctx_i;
    if (!yield_i && rs_pick_i) begin
      wr_data_o.sched   = rs_sched;
      wr_data_o.rs_ring = rs_keep;
    end else if (!yield_i) begin
      wr_data_o.sched = next_sched;
    end
    if (arm_need_o) wr_data_o.tlp_armed = arm_first && arm_probe_i;
  end

  assign wr_blocked_o = (wr_data_o.sched == SCH_BLOCKED);

  logic pace_wr;

  assign pace_wr = paced_i && sent_data_i;

  always_comb begin
    word_wr_data_o = word_i;
    if (pace_wr) begin
      word_wr_data_o.pace_valid = 1'b1;
      word_wr_data_o.pace_next  = send_next_i;
    end
  end

  // ===========================================================================
  // Timer, write-back and requeue requests
  // ===========================================================================

  // The timer command is accepted before the write-back, so it is ordered
  // with the acknowledgment processor's own commands for the connection.
  // The end of the connection's last resend walk arms the current RTO,
  // unless the walks ended with a kept packet.
  assign arm_first     = sent_i && idle_before_i && open_i;
  assign arm_walk      = rs_ended_i && !rs_left && open_i && !yield_i && !kept_last_i;
  assign arm_need_o    = arm_first || arm_walk;
  assign arm_valid_o   = wb_i && arm_need_o && !arm_done_i;
  assign arm_gen_o     = ctx_i.gen;
  assign arm_walk_o    = !arm_first;
  assign arm_backoff_o = ctx_i.rto_backoff;
  assign wr_valid_o    = wb_i && !wr_done_i && (!arm_need_o || arm_done_i);
  assign word_wr_o     = pace_wr;
  assign rq_valid_o    = wb_i && requeue_o && !rq_done_i;
  assign rq_pace_o     = rs_pick_i ? (rs_sched == SCH_PACER) && !rs_keep : rq_pace;
  assign rq_rs_o       = rs_pick_i && rs_keep;
  assign rq_slot_o     = pace_wait_i ? slot_wait_i : slot_send_i;
  assign rq_round_o    = round_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Only a paced connection waits on a pacer slot, and a closed one is
  // neither requeued nor armed
  `HRM_ASSERT(a_pace_paced, rq_valid_o && rq_pace_o |-> paced_i, clk_i, rst_ni)
  `HRM_ASSERT(a_requeue_open, rq_valid_o |-> open_i, clk_i, rst_ni)
  `HRM_ASSERT(a_arm_open, arm_valid_o |-> open_i, clk_i, rst_ni)

endmodule
