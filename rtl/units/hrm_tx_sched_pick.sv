// =============================================================================
// hrm_tx_sched_pick.sv : one scheduler pick, window checks and sends
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_pick
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN   = 1024,
    parameter  int unsigned POOL       = 1024,
    parameter  int unsigned PACE_SHIFT = 6,
    // Packets sent under one lock before the pick lets others in
    parameter  int unsigned YIELD_PKTS = 4,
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
    output logic [CIW-1:0] conn_o,

    // tx_ctx LOCK, response routed to this pick
    output logic    lock_valid_o,
    input  logic    lock_ready_i,
    input  logic    rsp_valid_i,
    input  tx_ctx_t rsp_data_i,

    // Parameter and pace words, one cycle after the LOCK is accepted
    input logic        prm_valid_i,
    input rue_result_t prm_i,
    input logic        pace_valid_i,
    input time_t       pace_next_i,

    // Per-packet job: PSN write, pending pop, window append, send reference
    output logic       job_valid_o,
    input  logic       job_ready_i,
    output desc_t      job_desc_o,
    output desc_psn_t  job_psn_o,
    output logic       job_pop_o,
    output logic       job_append_o,
    output desc_t      job_tail_o,
    input  logic       job_done_i,
    input  logic       lk_rsp_valid_i,
    input  desc_t      lk_rsp_next_i,
    input  desc_kind_e lk_rsp_kind_i,

    // Command queue slot for the next packet. The start brings one; a
    // slot not used by the end of the pick goes back.
    output logic slot_req_o,
    input  logic slot_grant_i,
    output logic slot_ret_o,

    // Packets, each held until the next is chosen or the pick ends
    output logic    cmd_valid_o,
    input  logic    cmd_ready_i,
    output tx_cmd_t cmd_o,

    // Write-back, with the pace word when a paced packet left
    output logic    wr_valid_o,
    input  logic    wr_ready_i,
    output tx_ctx_t wr_data_o,
    output logic    pace_wr_o,
    output time_t   pace_wr_next_o,

    // Retransmission timer, armed when a pick starts sending on a
    // connection with nothing outstanding
    output logic arm_valid_o,
    input  logic arm_ready_i,
    output gen_t arm_gen_o,

    // Requeue on the ring or a pacer slot
    output logic               rq_valid_o,
    input  logic               rq_ready_i,
    output logic               rq_pace_o,
    output logic [SLOT_TW-1:0] rq_slot_o,
    output logic [        3:0] rq_round_o
);

  typedef enum logic [3:0] {
    P_FREE,
    P_LOCK,
    P_RSP,
    P_DEC,
    P_PKT,
    P_PWAIT,
    P_FIN,
    P_WB
  } pick_state_e;

  typedef enum logic [1:0] {
    Q_PDATA,
    Q_PUSH,
    Q_PULL
  } pend_q_e;

  pick_state_e           state_q;
  logic        [CIW-1:0] conn_q;
  logic        [    3:0] round_q;
  tx_ctx_t               ctx_q;
  rue_result_t           prm_q;
  logic                  pace_valid_q;
  time_t                 pace_next_q;

  // Decision registers
  logic [SEQ_W-1:0] data_infl_q, req_infl_q;
  logic [DWIN_W:0] data_lim_q;
  logic [TIME_W-1:0] pace_rem_q, send_next_q;
  logic [DWIN_W:0] data_room_q;
  logic [RWIN_W:0] req_room_q;
  logic [     4:0] budget_q;
  logic open_q, paced_q, pace_wait_q, sent_q, sent_data_q;
  logic [SLOT_TW-1:0] slot_send_q, slot_wait_q;

  // Packet in progress and the one held back
  logic job_acc_q, cmd_done_q, unit_done_q;
  logic lk_wait_q, lk_seen_q;
  desc_t lk_next_q, lk_next;
  desc_kind_e lk_kind_q, lk_kind;
  pend_q_e pq_q;
  tx_cmd_t held_q;
  logic    held_valid_q;
  logic wr_done_q, rq_done_q;
  logic idle_before_q, arm_done_q, arm_need;
  logic slot_q;
  logic yield_q, resume_q;
  logic [$clog2(YIELD_PKTS+1)-1:0] lock_pkts_q;

  // ===========================================================================
  // Candidate choice: target responses, then pushes, then pulls
  // ===========================================================================

  logic can_data, can_req, head_pull, data_ok;
  logic c_pdata, c_push, c_pull, any_cand, want, go;
  pend_q_e    pick_q;
  list_t      pick_list;
  desc_kind_e pick_kind;
  win_e       pick_win;
  list_t      out_list;

  // Pacing spaces data-window packets only; pull requests are not held
  assign can_data  = (data_room_q != '0);
  assign can_req   = (req_room_q != '0);
  assign data_ok   = !pace_wait_q && !(paced_q && sent_data_q);
  assign head_pull = ctx_q.push_q_head_pull;
  assign c_pdata   = ctx_q.pdata_q.valid && can_data && data_ok;
  assign c_push    = ctx_q.push_q.valid && (head_pull ? can_req : (can_data && data_ok));
  assign c_pull    = ctx_q.pull_q.valid && can_req;
  assign any_cand  = c_pdata || c_push || c_pull;
  assign want      = open_q && (budget_q != '0) && any_cand;
  assign go        = want && slot_q;

  always_comb begin
    if (c_pdata) begin
      pick_q    = Q_PDATA;
      pick_list = ctx_q.pdata_q;
      pick_kind = DK_PULL_DATA;
    end else if (c_push) begin
      pick_q    = Q_PUSH;
      pick_list = ctx_q.push_q;
      pick_kind = head_pull ? DK_PULL_REQ : DK_PUSH;
    end else begin
      pick_q    = Q_PULL;
      pick_list = ctx_q.pull_q;
      pick_kind = DK_PULL_REQ;
    end
    pick_win = (pick_kind == DK_PULL_REQ) ? WIN_REQ : WIN_DATA;
    out_list = (pick_win == WIN_REQ) ? ctx_q.win[WIN_REQ].out : ctx_q.win[WIN_DATA].out;
  end

  // ===========================================================================
  // Ports
  // ===========================================================================

  tx_cmd_t new_cmd;

  always_comb begin
    new_cmd            = '0;
    new_cmd.desc       = pick_list.head;
    new_cmd.conn       = conn_t'(conn_q);
    new_cmd.remote_cid = ctx_q.remote_cid;
    new_cmd.flow_label = prm_q.flow_label;
    new_cmd.window     = pick_win;
    new_cmd.psn        = (pick_win == WIN_REQ) ? ctx_q.win[WIN_REQ].next : ctx_q.win[WIN_DATA].next;
    new_cmd.ordered    = ctx_q.ordered;
    // The packet that takes the last place of its window asks for an
    // immediate acknowledgment, since nothing more leaves until one comes
    new_cmd.ack_req    = (pick_win == WIN_REQ) ? (req_room_q == 1) : (data_room_q == 1);
    case (pick_kind)
      DK_PUSH:     new_cmd.pkt_type = PKT_PUSH_DATA;
      DK_PULL_REQ: new_cmd.pkt_type = PKT_PULL_REQ;
      default:     new_cmd.pkt_type = PKT_PULL_DATA;
    endcase
  end

  assign start_ready_o = (state_q == P_FREE);

  // A slot is asked for while a packet is in progress, so that the next one
  // rarely waits, in P_PKT when none is held, and before locking again
  assign slot_req_o    = !slot_q && (((state_q == P_PWAIT) && (budget_q != '0)) ||
                                     ((state_q == P_PKT) && want) || (state_q == P_LOCK));
  assign conn_o = conn_q;
  assign lock_valid_o = (state_q == P_LOCK) && slot_q;

  assign job_valid_o = (state_q == P_PKT) && go && !job_acc_q;
  assign job_desc_o = pick_list.head;
  assign job_psn_o = '{window: pick_win, psn: new_cmd.psn};
  assign job_pop_o = (pick_list.head != pick_list.tail);
  assign job_append_o = out_list.valid;
  assign job_tail_o = out_list.tail;

  // The held packet leaves when the next is chosen, or at the end
  logic cmd_last;

  assign cmd_last    = (state_q == P_FIN);
  assign cmd_valid_o = held_valid_q && !cmd_done_q &&
                       (((state_q == P_PKT) && go) || cmd_last);
  assign cmd_o = held_q;

  assign lk_next = lk_seen_q ? lk_next_q : lk_rsp_next_i;
  assign lk_kind = lk_seen_q ? lk_kind_q : lk_rsp_kind_i;

  // ===========================================================================
  // Outcome of the pick
  // ===========================================================================

  logic more_work, data_pend;
  sched_state_e next_sched;
  logic requeue, rq_pace;

  assign more_work = ctx_q.pdata_q.valid || ctx_q.push_q.valid || ctx_q.pull_q.valid;
  assign data_pend = ctx_q.pdata_q.valid || (ctx_q.push_q.valid && !head_pull);

  // Data held only by pacing waits on a pacer slot; a request still
  // sendable keeps the connection on the ring
  always_comb begin
    rq_pace = 1'b0;
    if (!open_q || !more_work) begin
      next_sched = SCH_IDLE;
    end else if (any_cand && !(paced_q && sent_data_q)) begin
      next_sched = SCH_RING;
    end else if (data_pend && can_data && !data_ok) begin
      next_sched = SCH_PACER;
      rq_pace    = 1'b1;
    end else if (any_cand) begin
      next_sched = SCH_RING;
    end else begin
      next_sched = SCH_BLOCKED;
    end
  end

  // A pick that yields its lock keeps the connection and its state
  assign requeue = !yield_q && ((next_sched == SCH_RING) || (next_sched == SCH_PACER));

  always_comb begin
    wr_data_o = ctx_q;
    if (!yield_q) wr_data_o.sched = next_sched;
  end

  // The timer command is accepted before the write-back, so it is ordered
  // with the acknowledgment processor's own commands for the connection
  assign arm_need       = sent_q && idle_before_q && open_q;
  assign arm_valid_o    = (state_q == P_WB) && arm_need && !arm_done_q;
  assign arm_gen_o      = ctx_q.gen;
  assign wr_valid_o     = (state_q == P_WB) && !wr_done_q && (!arm_need || arm_done_q);
  assign pace_wr_o      = paced_q && sent_data_q;
  assign pace_wr_next_o = send_next_q;
  assign rq_valid_o     = (state_q == P_WB) && requeue && !rq_done_q;
  assign rq_pace_o      = rq_pace;
  assign rq_slot_o      = pace_wait_q ? slot_wait_q : slot_send_q;
  assign rq_round_o     = round_q;

  // ===========================================================================
  // Decision arithmetic
  // ===========================================================================

  logic [11:0] cwnd_pkts;
  logic [DWIN_W:0] cwnd_lim;
  logic [SEQ_W-1:0] data_infl_d, req_infl_d;

  // A response one cycle after the LOCK meets the parameter word in flight
  rue_result_t prm;
  time_t       pace_next;

  assign prm         = prm_valid_i ? prm_i : prm_q;
  assign pace_next   = prm_valid_i ? pace_next_i : pace_next_q;
  assign cwnd_pkts   = prm.cwnd[21:10];
  assign data_infl_d = rsp_data_i.win[WIN_DATA].next - rsp_data_i.win[WIN_DATA].una;
  assign req_infl_d  = rsp_data_i.win[WIN_REQ].next - rsp_data_i.win[WIN_REQ].una;

  // A window below one packet still lets one packet out; pacing spaces them
  always_comb begin
    if (cwnd_pkts == '0) begin
      cwnd_lim = (DWIN_W + 1)'(1);
    end else if (cwnd_pkts > 12'(rsp_data_i.data_win)) begin
      cwnd_lim = (DWIN_W + 1)'(rsp_data_i.data_win);
    end else begin
      cwnd_lim = (DWIN_W + 1)'(cwnd_pkts);
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  logic pkt_fire, cmd_fire, job_fire, wb_fire, pkt_done;

  assign job_fire = job_valid_o && job_ready_i;
  assign cmd_fire = cmd_valid_o && cmd_ready_i;
  assign pkt_fire = (state_q == P_PKT) && go &&
                    (job_acc_q || job_fire) &&
                    (!held_valid_q || cmd_done_q || cmd_fire);
  assign pkt_done = (state_q == P_PWAIT) && (unit_done_q || job_done_i) &&
                    (!lk_wait_q || lk_seen_q || lk_rsp_valid_i);
  assign wb_fire  = (state_q == P_WB) &&
                    (wr_done_q || (wr_valid_o && wr_ready_i)) &&
                    (!arm_need || arm_done_q) &&
                    (!requeue || rq_done_q || (rq_valid_o && rq_ready_i));
  assign slot_ret_o = wb_fire && slot_q && !yield_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= P_FREE;
      conn_q       <= '0;
      round_q      <= '0;
      held_valid_q <= 1'b0;
      job_acc_q    <= 1'b0;
      cmd_done_q   <= 1'b0;
      unit_done_q  <= 1'b0;
      lk_wait_q    <= 1'b0;
      lk_seen_q    <= 1'b0;
      wr_done_q    <= 1'b0;
      rq_done_q    <= 1'b0;
      arm_done_q   <= 1'b0;
      sent_q       <= 1'b0;
      sent_data_q  <= 1'b0;
      slot_q       <= 1'b0;
      yield_q      <= 1'b0;
      resume_q     <= 1'b0;
      lock_pkts_q  <= '0;
    end else begin
      if (slot_grant_i) slot_q <= 1'b1;

      // The job may finish, and its link read return, before P_PWAIT
      if (job_done_i) unit_done_q <= 1'b1;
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
            resume_q     <= 1'b0;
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
        P_DEC:   state_q <= P_PKT;
        P_PKT: begin
          // Without a command slot the pick lets its lock go and waits
          // for one, keeping what is left of its budget
          if (!go) begin
            if (!want) begin
              state_q <= P_FIN;
            end else if (!slot_grant_i) begin
              yield_q <= 1'b1;
              state_q <= P_FIN;
            end
          end else begin
            if (job_fire) job_acc_q <= 1'b1;
            if (cmd_fire) cmd_done_q <= 1'b1;
            if (pkt_fire) begin
              job_acc_q    <= 1'b0;
              cmd_done_q   <= 1'b0;
              held_valid_q <= 1'b1;
              sent_q       <= 1'b1;
              slot_q       <= 1'b0;
              lock_pkts_q  <= lock_pkts_q + 1'b1;
              if (pick_win == WIN_DATA) sent_data_q <= 1'b1;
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
            if (budget_q == '0) begin
              state_q <= P_FIN;
            end else if (32'(lock_pkts_q) == YIELD_PKTS) begin
              // Write back and lock again, so a long pick never keeps the
              // acknowledgment processor waiting for the whole weight
              yield_q <= 1'b1;
              state_q <= P_FIN;
            end else begin
              state_q <= P_PKT;
            end
          end
        end
        P_FIN: begin
          if (!held_valid_q || cmd_fire) begin
            held_valid_q <= 1'b0;
            state_q      <= P_WB;
          end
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

  // Datapath registers, meaningful only in the states that load them
  always_ff @(posedge clk_i) begin
    if (prm_valid_i) begin
      prm_q        <= prm_i;
      pace_valid_q <= pace_valid_i;
      pace_next_q  <= pace_next_i;
    end

    // Stage 1 on the response: in-flight counts, pace remainder, next send
    if ((state_q == P_RSP) && rsp_valid_i) begin
      ctx_q         <= rsp_data_i;
      open_q        <= (rsp_data_i.state == CONN_OPEN);
      data_infl_q   <= data_infl_d;
      req_infl_q    <= req_infl_d;
      idle_before_q <= (data_infl_d == '0) && (req_infl_d == '0);
      data_lim_q    <= cwnd_lim;
      paced_q       <= (prm.pace_gap_ns != '0);
      pace_rem_q    <= pace_next - now_i;
      send_next_q   <= now_i + prm.pace_gap_ns;
      if (!resume_q) budget_q <= (rsp_data_i.weight == '0) ? 5'd1 : {1'b0, rsp_data_i.weight};
    end

    // Stage 2: room in each window, pacing verdict, wheel slots
    if (state_q == P_DEC) begin
      if ((data_infl_q[SEQ_W-1:DWIN_W+1] != '0) || (data_infl_q[DWIN_W:0] >= data_lim_q)) begin
        data_room_q <= '0;
      end else begin
        data_room_q <= data_lim_q - data_infl_q[DWIN_W:0];
      end
      if ((req_infl_q[SEQ_W-1:RWIN_W+1] != '0) ||
          (req_infl_q[RWIN_W:0] >= {1'b0, ctx_q.req_win})) begin
        req_room_q <= '0;
      end else begin
        req_room_q <= {1'b0, ctx_q.req_win} - req_infl_q[RWIN_W:0];
      end
      pace_wait_q <= paced_q && pace_valid_q && (pace_rem_q != '0) &&
                     (pace_rem_q <= prm_q.pace_gap_ns);
      if (paced_q) budget_q <= 5'd1;
      slot_send_q <= send_next_q[TIME_W-1:PACE_SHIFT] + 1'b1;
      slot_wait_q <= pace_next_q[TIME_W-1:PACE_SHIFT] + 1'b1;
    end

    // Packet accepted: PSN, window list, pending head, rooms
    if (pkt_fire) begin
      held_q   <= new_cmd;
      budget_q <= budget_q - 1'b1;
      if (pick_win == WIN_REQ) begin
        ctx_q.win[WIN_REQ].next <= ctx_q.win[WIN_REQ].next + 1'b1;
        req_room_q <= req_room_q - 1'b1;
        ctx_q.win[WIN_REQ].out <= '{
            valid: 1'b1,
            head: ctx_q.win[WIN_REQ].out.valid ? ctx_q.win[WIN_REQ].out.head : pick_list.head,
            tail: pick_list.head
        };
      end else begin
        ctx_q.win[WIN_DATA].next <= ctx_q.win[WIN_DATA].next + 1'b1;
        data_room_q <= data_room_q - 1'b1;
        ctx_q.win[WIN_DATA].out <= '{
            valid: 1'b1,
            head: ctx_q.win[WIN_DATA].out.valid ? ctx_q.win[WIN_DATA].out.head : pick_list.head,
            tail: pick_list.head
        };
      end
      if (!job_pop_o) begin
        case (pick_q)
          Q_PDATA: ctx_q.pdata_q.valid <= 1'b0;
          Q_PUSH:  ctx_q.push_q.valid <= 1'b0;
          default: ctx_q.pull_q.valid <= 1'b0;
        endcase
      end
    end

    // New pending head from the link read
    if (lk_rsp_valid_i) begin
      lk_next_q <= lk_rsp_next_i;
      lk_kind_q <= lk_rsp_kind_i;
    end
    if (pkt_done && lk_wait_q) begin
      case (pq_q)
        Q_PDATA: ctx_q.pdata_q.head <= lk_next;
        Q_PUSH: begin
          ctx_q.push_q.head      <= lk_next;
          ctx_q.push_q_head_pull <= (lk_kind == DK_PULL_REQ);
        end
        default: ctx_q.pull_q.head <= lk_next;
      endcase
    end
    if (pkt_fire) begin
      pq_q <= pick_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_job, job_valid_o, job_ready_i, {job_desc_o, job_psn_o, job_pop_o,
                                                          job_append_o, job_tail_o}, clk_i, rst_ni)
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
      ((state_q == P_RSP) && rsp_valid_i) |-> ((rsp_data_i.sched == SCH_RING) || (rsp_data_i.sched == SCH_PACER)),
      clk_i, rst_ni)
  `HRM_ASSERT(a_desc_range,
              job_valid_o |-> (int'(job_desc_o) < int'(POOL)) && (int'(job_tail_o) < int'(POOL)),
              clk_i, rst_ni)

endmodule
