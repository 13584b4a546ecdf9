// =============================================================================
// hrm_tx_sched_pick.sv : one scheduler pick, window checks and sends
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_pick
  import hrm_pkg::*;
  import hrm_tx_sched_pkg::*;
#(
    parameter  int unsigned NUM_CONN   = 1024,
    parameter  int unsigned POOL       = 1024,
    parameter  int unsigned PACE_SHIFT = 6,
    // Packets sent under one lock before the pick lets others in
    parameter  int unsigned YIELD_PKTS = 4,
    // Descriptors a resend walk visits in one pick
    parameter  int unsigned WALK_VISITS = 8,
    localparam int unsigned CIW        = $clog2(NUM_CONN),
    localparam int unsigned SLOT_TW    = TIME_W - PACE_SHIFT
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // Connection popped from the ring
    input  logic           start_valid_i,
    output logic           start_ready_o,
    input  logic [CIW-1:0] start_conn_i,
    input  logic [    3:0] start_round_i,
    input  logic           start_rs_i,
    output logic [CIW-1:0] conn_o,
    output logic [    3:0] round_o,
    output logic           rs_o,

    // tx_ctx LOCK, response routed to this pick
    output logic    lock_valid_o,
    input  logic    lock_ready_i,
    input  logic    rsp_valid_i,
    input  tx_ctx_t rsp_data_i,

    // Parameter and pace words, one cycle after the LOCK is accepted
    input logic        prm_valid_i,
    input rue_result_t prm_i,
    input sched_word_t word_i,

    // A rate-update result for the connection, written after it was read
    input logic rate_new_i,

    // Packets a resend walk passes: data-acknowledged, or in the
    // retransmission queue
    input logic [POOL-1:0] acked_i,
    input logic [POOL-1:0] queued_i,

    // Per-packet job: PSN write, pending pop, window append, send reference
    output logic       job_valid_o,
    input  logic       job_ready_i,
    output desc_t      job_desc_o,
    output desc_psn_t  job_psn_o,
    output logic       job_psn_wr_o,
    output logic       job_pop_o,
    output logic       job_append_o,
    output logic       job_ref_o,
    output logic       job_self_o,
    output desc_t      job_tail_o,
    output logic       job_fill_o,
    input  logic       job_done_i,
    input  logic       lk_rsp_valid_i,
    input  desc_t      lk_rsp_next_i,
    input  desc_kind_e lk_rsp_kind_i,
    input  seq_t       lk_rsp_rsn_i,

    // Command queue slot for the next packet. The start brings one; a
    // slot not used by the end of the pick goes back.
    output logic slot_req_o,
    input  logic slot_grant_i,
    output logic slot_ret_o,

    // Packets, each held until the next is chosen or the pick ends
    output logic    cmd_valid_o,
    input  logic    cmd_ready_i,
    output tx_cmd_t cmd_o,

    // Write-back, with the pace word when a paced packet or a resend left
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output tx_ctx_t     wr_data_o,
    output logic        wr_blocked_o,
    output logic        word_wr_o,
    output sched_word_t word_wr_data_o,

    // Retransmission timer, armed when a pick starts sending on a
    // connection with nothing outstanding, and when a resend walk ends
    output logic       arm_valid_o,
    input  logic       arm_ready_i,
    output gen_t       arm_gen_o,
    output logic       arm_walk_o,
    output logic [3:0] arm_backoff_o,
    input  logic       arm_probe_i,

    // Requeue on the ring, a pacer slot or the resend ring
    output logic               rq_valid_o,
    input  logic               rq_ready_i,
    output logic               rq_pace_o,
    output logic               rq_rs_o,
    output logic [SLOT_TW-1:0] rq_slot_o,
    output logic [        3:0] rq_round_o
);

  localparam int unsigned ROOM_W = DWIN_W + 1;
  localparam int unsigned VW = $clog2(WALK_VISITS + 1);

  pick_state_e           state_q;
  logic        [CIW-1:0] conn_q;
  logic        [    3:0] round_q;

  // Context copy and window decision
  tx_ctx_t                               ctx;
  flow_label_t                           flow_label;
  sched_word_t                           word;
  logic        [NUM_WIN-1:0][ SEQ_W-1:0] infl;
  logic        [NUM_WIN-1:0][ROOM_W-1:0] room;
  logic        [NUM_WIN-1:0]             room_ok;
  logic        [        4:0]             budget;
  logic                                  conn_open;
  logic                                  paced;
  logic                                  pace_wait;
  logic                                  idle_before;
  logic        [ TIME_W-1:0]             send_next;
  logic        [SLOT_TW-1:0]             slot_send;
  logic        [SLOT_TW-1:0]             slot_wait;

  // Resend walks: the pick came from the resend ring, a walk is under way,
  // a walk ended, and the choice and steps of the walk module
  logic rs_pick_q, rs_act_q, rs_ended_q;
  logic               walk_pick;
  logic [NUM_WIN-1:0] walk_dead;
  win_e               walk_win;
  seq_t               walk_psn;
  logic [NUM_WIN-1:0] walk_wait;
  logic [NUM_WIN-1:0] walk_hold;
  desc_t              walk_cursor;
  list_t              walk_out;
  logic               walk_skip;
  logic               walk_fill;
  logic               walk_last;
  logic               walk_more;
  logic               walk_turn;
  logic               walk_need;
  logic               walk_stop;
  logic [NUM_WIN-1:0] walk_revive;
  logic [NUM_WIN-1:0] walk_park;
  logic               walk_parked;
  logic               walk_mark;
  win_e               walk_need_win;
  desc_t              walk_need_desc;
  logic [VW-1:0] visits_q;

  // Steps of the pick
  logic pkt_fire, step_fire, cmd_fire, job_fire, wb_fire, pkt_done;

  // Packet in progress and the one held back
  logic job_acc_q, unit_done_q;
  logic sent_q, sent_data_q;
  logic lk_wait_q, lk_seen_q;
  desc_t lk_next_q, lk_next;
  desc_kind_e lk_kind_q, lk_kind;
  seq_t lk_rsn_q, lk_rsn;
  logic self_q;
  tx_cmd_t held_q;
  logic    held_valid_q;
  logic    held_ok_q;
  logic wr_done_q, rq_done_q;
  logic arm_done_q;
  logic slot_q;
  logic rate_new_q;
  logic yield_q, resume_q;
  logic [$clog2(YIELD_PKTS+1)-1:0] lock_pkts_q;

  // ===========================================================================
  // Next packet
  // ===========================================================================

  logic any_cand, want, skip, go, go_skip, data_held;
  pick_src_e pick_src;
  win_e pick_win;
  list_t pick_list, pick_out;
  logic [ROOM_W-1:0] pick_room;
  desc_t pick_desc;
  logic pick_tail;
  tx_cmd_t new_cmd;

  hrm_tx_sched_pick_cand #(
      .NUM_CONN(NUM_CONN)
  ) u_cand (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .conn_i       (conn_q),
      .ctx_i        (ctx),
      .flow_label_i (flow_label),
      .room_i       (room),
      .room_ok_i    (room_ok),
      .open_i       (conn_open),
      .budget_i     (budget != '0),
      .slot_i       (slot_q),
      .pace_wait_i  (pace_wait),
      .paced_i      (paced),
      .sent_data_i  (sent_data_q),
      .rs_pick_i    (rs_pick_q),
      .rs_act_i     (rs_act_q),
      .walk_room_i  (visits_q != VW'(WALK_VISITS)),
      .walk_win_i   (walk_win),
      .walk_psn_i   (walk_psn),
      .walk_hold_i  (walk_hold),
      .walk_cursor_i(walk_cursor),
      .walk_skip_i  (walk_skip),
      .walk_last_i  (walk_last),
      .any_cand_o   (any_cand),
      .want_o       (want),
      .skip_o       (skip),
      .go_o         (go),
      .go_skip_o    (go_skip),
      .data_held_o  (data_held),
      .src_o        (pick_src),
      .win_o        (pick_win),
      .list_o       (pick_list),
      .out_o        (pick_out),
      .room_o       (pick_room),
      .desc_o       (pick_desc),
      .tail_o       (pick_tail),
      .cmd_o        (new_cmd)
  );

  // ===========================================================================
  // Ports
  // ===========================================================================

  assign start_ready_o = (state_q == P_FREE);

  // A slot is asked for while a packet is in progress, so that the next one
  // rarely waits, in P_PKT when none is held, and before locking again
  assign slot_req_o    = !slot_q && (((state_q == P_PWAIT) && (budget != '0)) ||
                                     ((state_q == P_PKT) && want) || (state_q == P_LOCK));
  assign conn_o = conn_q;
  assign round_o = round_q;
  assign rs_o = rs_pick_q;
  assign lock_valid_o = (state_q == P_LOCK) && slot_q;

  // A resend keeps its PSN and list place, and reads its link only to step
  // the cursor. A self read brings the RSN of a merged walk's cursor.
  logic rsn_rd;

  assign rsn_rd = (state_q == P_RSN);
  assign job_valid_o = ((state_q == P_PKT) && (go || go_skip) && !job_acc_q) || rsn_rd;
  assign job_desc_o = rsn_rd ? walk_need_desc : pick_desc;
  assign job_psn_o = '{window: pick_win, psn: new_cmd.psn};
  assign job_psn_wr_o = !rsn_rd && (pick_src != Q_RESEND);
  assign job_pop_o = rsn_rd || !pick_tail || ((pick_src == Q_RESEND) && walk_mark);
  assign job_append_o = !rsn_rd && (pick_src != Q_RESEND) && pick_out.valid;
  assign job_ref_o = !rsn_rd && !skip;
  assign job_self_o = rsn_rd;
  assign job_tail_o = pick_out.tail;
  assign job_fill_o = !rsn_rd && (pick_src == Q_RESEND) && walk_fill;

  // A packet leaves once its job is done, so the formatter never sees it
  // before its send reference is taken and its PSN written
  assign cmd_valid_o = held_valid_q && held_ok_q;
  assign cmd_o       = held_q;

  assign lk_next = lk_seen_q ? lk_next_q : lk_rsp_next_i;
  assign lk_kind = lk_seen_q ? lk_kind_q : lk_rsp_kind_i;
  assign lk_rsn  = lk_seen_q ? lk_rsn_q : lk_rsp_rsn_i;

  // ===========================================================================
  // Outcome of the pick
  // ===========================================================================

  logic requeue, arm_need, kept_last;

  hrm_tx_sched_pick_end #(
      .PACE_SHIFT(PACE_SHIFT)
  ) u_end (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .wb_i          (state_q == P_WB),
      .ctx_i         (ctx),
      .word_i        (word),
      .round_i       (round_q),
      .open_i        (conn_open),
      .paced_i       (paced),
      .sent_i        (sent_q),
      .sent_data_i   (sent_data_q),
      .rate_new_i    (rate_new_q),
      .idle_before_i (idle_before),
      .yield_i       (yield_q),
      .rs_pick_i     (rs_pick_q),
      .rs_act_i      (rs_act_q),
      .rs_ended_i    (rs_ended_q),
      .kept_last_i   (kept_last),
      .walk_wait_i   (walk_wait),
      .walk_parked_i (walk_parked),
      .any_cand_i    (any_cand),
      .data_held_i   (data_held),
      .send_next_i   (send_next),
      .pace_wait_i   (pace_wait),
      .slot_send_i   (slot_send),
      .slot_wait_i   (slot_wait),
      .wr_done_i     (wr_done_q),
      .rq_done_i     (rq_done_q),
      .arm_done_i    (arm_done_q),
      .requeue_o     (requeue),
      .arm_need_o    (arm_need),
      .wr_valid_o    (wr_valid_o),
      .wr_data_o     (wr_data_o),
      .wr_blocked_o  (wr_blocked_o),
      .word_wr_o     (word_wr_o),
      .word_wr_data_o(word_wr_data_o),
      .arm_valid_o   (arm_valid_o),
      .arm_gen_o     (arm_gen_o),
      .arm_walk_o    (arm_walk_o),
      .arm_backoff_o (arm_backoff_o),
      .arm_probe_i   (arm_probe_i),
      .rq_valid_o    (rq_valid_o),
      .rq_pace_o     (rq_pace_o),
      .rq_rs_o       (rq_rs_o),
      .rq_slot_o     (rq_slot_o),
      .rq_round_o    (rq_round_o)
  );

  // Resend walks

  hrm_tx_sched_walk #(
      .POOL(POOL)
  ) u_walk (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .load_i  ((state_q == P_RSP) && rsp_valid_i),
      .rsp_i   (rsp_data_i),
      .ctx_i   (ctx),
      .infl_i  (infl),
      .dec_i   (state_q == P_DEC),
      .serve_i (rs_pick_q || !ctx.rs_ring),
      .pick_o  (walk_pick),
      .dead_o  (walk_dead),
      .win_o   (walk_win),
      .psn_o   (walk_psn),
      .wait_o  (walk_wait),
      .hold_o  (walk_hold),
      .cursor_o(walk_cursor),
      .out_o      (walk_out),
      .turn_o     (walk_turn),
      .turn_i     (state_q == P_TURN),
      .need_o     (walk_need),
      .need_win_o (walk_need_win),
      .need_desc_o(walk_need_desc),
      .rsn_load_i (pkt_done && self_q),
      .stop_o     (walk_stop),
      .look_i     (state_q == P_LOOK),
      .acked_i    (acked_i),
      .queued_i   (queued_i),
      .skip_o     (walk_skip),
      .last_o     (walk_last),
      .more_o     (walk_more),
      .step_i     (step_fire || (pkt_fire && (pick_src == Q_RESEND))),
      .fill_o     (walk_fill),
      .revive_o   (walk_revive),
      .park_o     (walk_park),
      .parked_o   (walk_parked),
      .mark_o     (walk_mark)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  assign job_fire = job_valid_o && job_ready_i;
  assign cmd_fire = cmd_valid_o && cmd_ready_i;
  assign pkt_fire = (state_q == P_PKT) && go &&
                    (job_acc_q || job_fire) &&
                    (!held_valid_q || cmd_fire);
  assign step_fire = (state_q == P_PKT) && go_skip && (job_acc_q || job_fire);
  assign pkt_done = (state_q == P_PWAIT) && (unit_done_q || job_done_i) &&
                    (!lk_wait_q || lk_seen_q || lk_rsp_valid_i);
  assign wb_fire  = (state_q == P_WB) &&
                    (wr_done_q || (wr_valid_o && wr_ready_i)) &&
                    (!arm_need || arm_done_q) &&
                    (!requeue || rq_done_q || (rq_valid_o && rq_ready_i));
  // A slot taken for a next packet that does not come goes back at once
  logic slot_spare;

  assign slot_spare = (state_q == P_PKT) && !want && slot_q;
  assign slot_ret_o = slot_spare || (wb_fire && slot_q && !yield_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= P_FREE;
      conn_q       <= '0;
      round_q      <= '0;
      held_valid_q <= 1'b0;
      held_ok_q    <= 1'b0;
      job_acc_q    <= 1'b0;
      unit_done_q  <= 1'b0;
      lk_wait_q    <= 1'b0;
      lk_seen_q    <= 1'b0;
      wr_done_q    <= 1'b0;
      rq_done_q    <= 1'b0;
      arm_done_q   <= 1'b0;
      sent_q       <= 1'b0;
      sent_data_q  <= 1'b0;
      slot_q       <= 1'b0;
      rate_new_q   <= 1'b0;
      yield_q      <= 1'b0;
      resume_q     <= 1'b0;
      lock_pkts_q  <= '0;
      rs_act_q     <= 1'b0;
      rs_pick_q    <= 1'b0;
      rs_ended_q   <= 1'b0;
      visits_q     <= '0;
      self_q       <= 1'b0;
    end else begin
      if (slot_grant_i) slot_q <= 1'b1;
      if (rate_new_i) rate_new_q <= 1'b1;

      // The job may finish, and its link read return, before P_PWAIT. The
      // held packet's job is the oldest, so any job done completes it.
      if (job_done_i) unit_done_q <= 1'b1;
      if (job_done_i) held_ok_q <= 1'b1;
      if (cmd_fire) held_valid_q <= 1'b0;
      if (lk_rsp_valid_i) lk_seen_q <= 1'b1;

      case (state_q)
        P_FREE: begin
          if (start_valid_i) begin
            conn_q       <= start_conn_i;
            round_q      <= start_round_i;
            held_valid_q <= 1'b0;
            sent_q       <= 1'b0;
            sent_data_q  <= 1'b0;
            slot_q       <= 1'b1;
            rate_new_q   <= 1'b0;
            resume_q     <= 1'b0;
            rs_pick_q    <= start_rs_i;
            rs_ended_q   <= 1'b0;
            visits_q     <= '0;
            state_q      <= P_LOCK;
          end
        end
        P_LOCK: begin
          if (lock_ready_i) state_q <= P_RSP;
        end
        P_RSP: begin
          if (rsp_valid_i) begin
            sent_q      <= 1'b0;
            lock_pkts_q <= '0;
            state_q     <= P_DEC;
          end
        end
        P_DEC: begin
          rs_act_q <= walk_pick;
          state_q  <= !walk_pick ? P_PKT : walk_turn ? P_TURN : P_LOOK;
        end
        // A walk that waits for the kept packet of the other window ends
        // its part of the pick and stays under way
        P_TURN: begin
          if (walk_need) begin
            state_q <= P_RSN;
          end else if (walk_stop) begin
            rs_act_q <= 1'b0;
            state_q  <= P_PKT;
          end else begin
            state_q <= P_LOOK;
          end
        end
        P_RSN: begin
          if (job_fire) begin
            lk_wait_q <= 1'b1;
            self_q    <= 1'b1;
            state_q   <= P_PWAIT;
          end
        end
        P_LOOK: state_q <= P_PKT;
        P_PKT: begin
          // Without a command slot the pick lets its lock go and waits
          // for one, keeping what is left of its budget
          if (step_fire) begin
            job_acc_q <= 1'b0;
            visits_q  <= visits_q + 1'b1;
            lk_wait_q <= job_pop_o;
            state_q   <= P_PWAIT;
            if (walk_last) begin
              rs_act_q   <= walk_more;
              rs_ended_q <= 1'b1;
            end
          end else if (go_skip) begin
            if (job_fire) job_acc_q <= 1'b1;
          end else if (!go) begin
            if (!want) begin
              slot_q  <= 1'b0;
              state_q <= P_FIN;
            end else if (!slot_grant_i) begin
              yield_q <= 1'b1;
              state_q <= P_FIN;
            end
          end else begin
            if (job_fire) job_acc_q <= 1'b1;
            if (pkt_fire) begin
              job_acc_q    <= 1'b0;
              held_valid_q <= 1'b1;
              held_ok_q    <= unit_done_q || job_done_i;
              sent_q       <= 1'b1;
              slot_q       <= 1'b0;
              lock_pkts_q  <= lock_pkts_q + 1'b1;
              if (pick_win != WIN_REQ) sent_data_q <= 1'b1;
              if (pick_src == Q_RESEND) begin
                visits_q <= visits_q + 1'b1;
                if (pick_tail) begin
                  rs_act_q   <= walk_more;
                  rs_ended_q <= 1'b1;
                end
              end
              lk_wait_q <= job_pop_o;
              state_q   <= P_PWAIT;
            end
          end
        end
        P_PWAIT: begin
          if (pkt_done) begin
            unit_done_q <= 1'b0;
            lk_seen_q   <= 1'b0;
            lk_wait_q   <= 1'b0;
            self_q      <= 1'b0;
            if (self_q) begin
              state_q <= P_TURN;
            end else if (budget == '0) begin
              state_q <= P_FIN;
            end else if (32'(lock_pkts_q) == YIELD_PKTS) begin
              // Write back and lock again, so a long pick never keeps the
              // acknowledgment processor waiting for the whole weight
              yield_q <= 1'b1;
              state_q <= P_FIN;
            end else begin
              state_q <= !rs_act_q ? P_PKT : walk_turn ? P_TURN : P_LOOK;
            end
          end
        end
        P_FIN: begin
          if (!held_valid_q || cmd_fire) state_q <= P_WB;
        end
        P_WB: begin
          if (wr_valid_o && wr_ready_i) wr_done_q <= 1'b1;
          if (rq_valid_o && rq_ready_i) rq_done_q <= 1'b1;
          if (arm_valid_o && arm_ready_i) arm_done_q <= 1'b1;
          if (wb_fire) begin
            wr_done_q  <= 1'b0;
            rq_done_q  <= 1'b0;
            arm_done_q <= 1'b0;
            yield_q    <= 1'b0;
            rs_act_q   <= 1'b0;
            if (yield_q) begin
              resume_q <= 1'b1;
              state_q  <= P_LOCK;
            end else begin
              slot_q  <= 1'b0;
              state_q <= P_FREE;
            end
          end
        end
        default: state_q <= P_FREE;
      endcase
    end
  end

  // ===========================================================================
  // Context and decision
  // ===========================================================================

  hrm_tx_sched_pick_ctx #(
      .PACE_SHIFT (PACE_SHIFT),
      .WALK_VISITS(WALK_VISITS)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (now_i),
      .prm_valid_i    (prm_valid_i),
      .prm_i          (prm_i),
      .word_i         (word_i),
      .load_i         ((state_q == P_RSP) && rsp_valid_i),
      .rsp_data_i     (rsp_data_i),
      .resume_i       (resume_q),
      .rs_pick_i      (rs_pick_q),
      .dec_i          (state_q == P_DEC),
      .walk_dead_i    (walk_dead),
      .walk_revive_i  (walk_revive),
      .walk_park_i    (walk_park),
      .walk_mark_i    (walk_mark),
      .walk_win_i     (walk_win),
      .walk_psn_i     (walk_psn),
      .walk_last_i    (walk_last),
      .walk_cursor_i  (walk_cursor),
      .walk_out_i     (walk_out),
      .walk_need_win_i(walk_need_win),
      .step_i         (step_fire),
      .pkt_i          (pkt_fire),
      .src_i          (pick_src),
      .win_i          (pick_win),
      .list_i         (pick_list),
      .tail_i         (pick_tail),
      .link_done_i    (pkt_done && lk_wait_q),
      .self_done_i    (pkt_done && self_q),
      .lk_next_i      (lk_next),
      .lk_kind_i      (lk_kind),
      .lk_rsn_i       (lk_rsn),
      .ctx_o          (ctx),
      .kept_last_o    (kept_last),
      .flow_label_o   (flow_label),
      .word_o         (word),
      .infl_o         (infl),
      .idle_before_o  (idle_before),
      .open_o         (conn_open),
      .room_o         (room),
      .room_ok_o      (room_ok),
      .budget_o       (budget),
      .paced_o        (paced),
      .pace_wait_o    (pace_wait),
      .send_next_o    (send_next),
      .slot_send_o    (slot_send),
      .slot_wait_o    (slot_wait)
  );

  // Packet held for the command queue, and the link read that came early
  always_ff @(posedge clk_i) begin
    if (pkt_fire) held_q <= new_cmd;
    if (lk_rsp_valid_i) begin
      lk_next_q <= lk_rsp_next_i;
      lk_kind_q <= lk_rsp_kind_i;
      lk_rsn_q  <= lk_rsp_rsn_i;
    end
  end


  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_job, job_valid_o, job_ready_i, {job_desc_o, job_psn_o, job_psn_wr_o,
                                                          job_pop_o, job_append_o, job_tail_o,
                                                          job_self_o},
                        clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rq, rq_valid_o, rq_ready_i, {rq_pace_o, rq_slot_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lock, lock_valid_o, lock_ready_i, conn_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, rsp_valid_i |-> (state_q == P_RSP), clk_i, rst_ni)
  `HRM_ASSERT(a_slot_asked, slot_grant_i |-> slot_req_o, clk_i, rst_ni)
  `HRM_ASSERT(
      a_lk_rsp_expected,
      lk_rsp_valid_i |-> !lk_seen_q && (((state_q == P_PWAIT) && lk_wait_q) || ((state_q == P_PKT) && job_acc_q)),
      clk_i, rst_ni)
  `HRM_ASSERT(
      a_done_expected,
      job_done_i |-> !unit_done_q && ((state_q == P_PWAIT) || ((state_q == P_PKT) && job_acc_q)),
      clk_i, rst_ni)
  // Only the scheduler takes a connection off the ring
  `HRM_ASSERT(
      a_picked_from_ring,
      ((state_q == P_RSP) && rsp_valid_i && !rs_pick_q) |-> ((rsp_data_i.sched == SCH_RING) || (rsp_data_i.sched == SCH_PACER)),
      clk_i, rst_ni)
  `HRM_ASSERT(a_picked_from_rs_ring, ((state_q == P_RSP) && rsp_valid_i && rs_pick_q) |-> rsp_data_i.rs_ring,
              clk_i, rst_ni)
  // A resend-ring pick sends resends alone, and a walk visits a bounded
  // number of descriptors under one pick
  `HRM_ASSERT(a_rs_pick_resends, job_valid_o && rs_pick_q && !job_self_o |-> (pick_src == Q_RESEND),
              clk_i, rst_ni)
  `HRM_ASSERT(a_walk_visits, visits_q <= VW'(WALK_VISITS), clk_i, rst_ni)
  `HRM_ASSERT(a_no_new_while_held,
              job_valid_o && job_psn_wr_o |-> !((pick_win == WIN_DATA) ? walk_hold[WIN_DATA] :
                                                (pick_win == WIN_REQ) ? walk_hold[WIN_REQ] : walk_hold[WIN_PDATA]),
              clk_i, rst_ni)
  `HRM_ASSERT(a_desc_range,
              job_valid_o |-> (int'(job_desc_o) < int'(POOL)) && (int'(job_tail_o) < int'(POOL)),
              clk_i, rst_ni)
  // A resend never leaves outside its window
  `HRM_ASSERT(a_resend_in_window,
              job_valid_o && !job_psn_wr_o && !job_self_o |-> (pick_out.valid && rs_act_q), clk_i,
              rst_ni)
  `HRM_ASSERT(a_self_read_turn, job_valid_o && job_self_o |-> rs_act_q && walk_turn, clk_i, rst_ni)
  `HRM_ASSERT(a_new_in_window, job_valid_o && job_psn_wr_o |-> (pick_room != '0), clk_i, rst_ni)
  // The room flags follow room_q once the decision has loaded both
  for (genvar w = 0; w < NUM_WIN; w++) begin : g_room_checks
    `HRM_ASSERT(a_room_ok, (state_q == P_PKT) |-> (room_ok[w] == (room[w] != '0)), clk_i, rst_ni)
  end

endmodule
