// =============================================================================
// hrm_ack_proc_seq.sv : job sequencer of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_seq
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned POOL     = 1024,
    parameter int unsigned DATA_WIN = 128,
    parameter int unsigned REQ_WIN  = 32
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Jobs, taken one at a time
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  slow_job_t job_i,
    output slow_job_t job_o,
    input  logic      sweep_i,
    output logic      act_o,

    // tx_ctx lock
    output logic    ctx_req_valid_o,
    input  logic    ctx_req_ready_i,
    input  logic    ctx_rsp_valid_i,
    input  tx_ctx_t ctx_rsp_data_i,
    output logic    ctx_wr_valid_o,
    output tx_ctx_t ctx_o,

    // RNR slots of the connection
    output logic                                   slot_re_o,
    output logic                                   slot_we_o,
    input  logic  [NUM_WIN*$bits(slot_t)+TIME_W:0] slot_rdata_i,
    output slot_t [                   NUM_WIN-1:0] slots_o,
    output logic                                   us_seen_o,
    output time_t                                  us_last_o,

    // RSN scan of a NACK_UNSYNC
    output logic                                   us_start_o,
    input  logic                                   us_done_i,

    // Timer expiries
    output logic  rto_shift_o,
    output logic  rto_cap_o,
    output logic  tlp_first_o,
    output logic  rk_job_o,
    output logic  rnr_first_o,
    input  logic  rnr_arm_valid_i,

    // Probe gate
    output logic                tp_start_o,
    output logic                tp_last_o,
    input  logic                tp_done_i,
    input  logic                tp_defer_i,
    input  logic                tp_again_i,
    input  logic  [NUM_WIN-1:0] tp_lost_i,
    input  desc_t               tp_lost_head_i,
    output logic                tp_lost_take_o,

    // Context tests and updates, and the windows they look at
    input  chk_t                   chk_i,
    input  upd_t                   upd_i,
    output win_e                   rnr_w_o,
    output logic             [1:0] rnr_defer_o,
    output win_e                   rk_w_o,
    output logic     [NUM_WIN-1:0] rk_set_o,
    output logic     [NUM_WIN-1:0] rs_set_o,
    output logic                   rnr_kept_o,
    output logic     [NUM_WIN-1:0] cur_set_o,

    // Descriptor reads
    output logic                    desc_fields_o,
    output logic                    desc_link_o,
    output logic                    st_take_o,
    output logic                    psn_take_o,
    output desc_t                   desc_o,
    input  desc_static_t            st_i,
    input  desc_psn_t               psn_i,
    input  logic                    st_wait_i,
    input  logic                    psn_wait_i,
    input  logic                    st_rsp_valid_i,
    input  logic                    psn_rsp_valid_i,
    input  logic                    lk_rsp_valid_i,
    input  desc_t                   lk_rsp_next_i,
    input  logic         [POOL-1:0] acked_i,

    // Conversion of the descriptor read into a fill or an error PULL_DATA
    output logic                    conv_valid_o,
    output desc_conv_t              conv_o,

    // Hand-off of the lists to the release walk
    output logic        td_start_o,
    output cpl_status_e walk_status_o,
    input  logic        td_room_i,
    input  logic        td_done_i,

    // Loads of the output registers
    output seq_load_t           load_o,
    input  logic                ref_busy_i,
    input  logic                retx_busy_i,
    input  logic                out_idle_i,

    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned SHORT_W = HDR_SHORT_B * 8;
  localparam int unsigned BACKOFF_MAX = 15;

  // ===========================================================================
  // Registers
  // ===========================================================================

  seq_state_e state_q;
  seq_state_e ret_q;
  slow_job_t  job_q;
  tx_ctx_t    ctx_q;
  hdr_nack_t  nack_hdr;

  assign nack_hdr = hdr_nack_t'(job_q.hdr[HDR_W-1-:SHORT_W]);

  // Descriptor under examination and one send
  desc_t                     desc_q;
  desc_kind_e                send_kind_q;
  win_e                      send_win_q;
  seq_t                      send_psn_q;
  logic                      send_fill_q;
  logic                      send_herr_q;

  // Probe sends of the window tails
  logic                      rs_walk_q;

  // Reorder expiry: windows whose loss search waits at a packet
  logic                      rk_job_q;

  // Windows still to probe

  // Whole-window resend: windows that may take a cursor
  logic                      cur_job_q;
  logic        [NUM_WIN-1:0] cur_mask_q;
  logic                      rto_count_q;
  logic                      probe_q;
  logic                      last_q;

  // Lock, write-back and events. A job of the connection whose command
  // still waits in the retransmission register locks its context only
  // once the scheduler has taken that command, so a walk the job starts
  // passes the packet and a teardown never releases it under the command.
  logic                      ctx_req_q;
  conn_t                     retx_conn_q;
  logic                      wb_q;
  cpl_status_e               walk_status_q;
  logic                      err_q;
  err_evt_t                  err_evt_q;
  logic        [ ST_NUM-1:0] stat_q;

  // A NACK of another generation is dropped and counted
  logic nack_stale;

  assign nack_stale = (job_q.kind == J_NACK) && (job_q.gen != ctx_q.gen);

  // Job windows
  logic slot_dirty, us_due, rnr_more, rnr_due, expiry_go, rk_send, rk_sent;

  // Windows that take a resend cursor in this job
  logic               us_job;
  logic [NUM_WIN-1:0] cur_set;
  logic               cur_go;
  logic               tail_walk;

  // Kept packets and fills handed to the walks
  logic                  rnr_kept;
  logic                  sched_wake;
  logic                  expiry_wake;
  logic                  hand_go;
  logic                  hand_keep;
  tx_win_t [NUM_WIN-1:0] hand_wins;

  // ===========================================================================
  // Requests to the submodules
  // ===========================================================================

  assign job_ready_o = (state_q == S_IDLE) && !sweep_i;
  assign act_o = (state_q != S_IDLE);
  assign slot_re_o = (state_q == S_DISPATCH) ||
                     ((state_q == S_TP) && tp_done_i && !tp_defer_i && last_q);
  assign slot_we_o = (state_q == S_WB) && slot_dirty;
  assign rto_shift_o = (state_q == S_RTO1) || (state_q == S_LAST1);
  assign rto_cap_o = (state_q == S_RTO2) || (state_q == S_LAST2);
  assign tlp_first_o = (rk_job_q || probe_q) && ctx_q.tlp_armed;
  assign rk_job_o = rk_job_q;
  assign rnr_first_o = (state_q == S_RNR_ARM1);
  assign td_start_o = (state_q == S_TD_START);
  assign tp_start_o = (state_q == S_TP_GO);
  assign tp_last_o = last_q;
  assign tp_lost_take_o = (state_q == S_RTO_NEXT) && (rs_set_o == '0) && (probe_q || tp_defer_i) &&
                          (tp_lost_i != '0);

  // Static and PSN fields for a check, and links for the reorder expiry
  assign desc_fields_o = (state_q == S_DESC_RD);
  assign desc_link_o   = (state_q == S_RK_NEXT) && (rk_set_o != '0) && (chk_i.rk_nwin.rack_cnt != '0);
  assign st_take_o = (state_q == S_DESC_WAIT);
  assign psn_take_o = (state_q == S_DESC_WAIT);

  // ===========================================================================
  // Windows of the job and the walks it starts
  // ===========================================================================

  hrm_ack_proc_resend #(
      .POOL(POOL)
  ) u_resend (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .now_i        (now_i),
      .state_i      (state_q),
      .job_i        (job_q),
      .nack_i       (nack_hdr),
      .start_i      (job_valid_i && job_ready_o),
      .rk_job_i     (rk_job_q),
      .rs_walk_i    (rs_walk_q),
      .cur_job_i    (cur_job_q),
      .cur_mask_i   (cur_mask_q),
      .rto_count_i  (rto_count_q),
      .last_i       (last_q),
      .tp_done_i    (tp_done_i),
      .tp_defer_i   (tp_defer_i),
      .td_done_i    (td_done_i),
      .ctx_i        (ctx_q),
      .desc_i       (desc_q),
      .st_i         (st_i),
      .psn_i        (psn_i),
      .fill_i       (conv_o.fill),
      .chk_i        (chk_i),
      .upd_i        (upd_i),
      .acked_i      (acked_i),
      .rdata_i      (slot_rdata_i),
      .slots_o      (slots_o),
      .dirty_o      (slot_dirty),
      .us_seen_o    (us_seen_o),
      .us_last_o    (us_last_o),
      .us_due_o     (us_due),
      .rnr_w_o      (rnr_w_o),
      .rnr_more_o   (rnr_more),
      .rnr_due_o    (rnr_due),
      .rnr_defer_o  (rnr_defer_o),
      .rk_send_o    (rk_send),
      .rk_set_o     (rk_set_o),
      .rk_w_o       (rk_w_o),
      .rk_sent_o    (rk_sent),
      .rs_set_o     (rs_set_o),
      .expiry_go_o  (expiry_go),
      .us_job_o     (us_job),
      .cur_set_o    (cur_set),
      .cur_go_o     (cur_go),
      .tail_walk_o  (tail_walk),
      .rnr_kept_o   (rnr_kept),
      .sched_wake_o (sched_wake),
      .expiry_wake_o(expiry_wake),
      .hand_go_o    (hand_go),
      .hand_keep_o  (hand_keep),
      .hand_wins_o  (hand_wins)
  );

  // A pull of this connection whose PSN the scheduler has not yet assigned
  logic pull_unsent;

  assign pull_unsent = (psn_i.window == WIN_UNSENT) && (st_i.kind == DK_PULL_REQ) &&
                       (st_i.conn == job_q.conn) && (st_i.gen == ctx_q.gen);

  // ===========================================================================
  // Loads of the output registers
  // ===========================================================================

  assign load_o.rs_wake = (tail_walk || (hand_go && !hand_keep)) && !ctx_q.rs_ring;

  assign load_o.wake = expiry_go && expiry_wake && sched_wake;

  // Rate event after an RTO, and after a reorder expiry that sent a packet
  assign load_o.rue = ((state_q == S_RTO_NEXT) && (rs_set_o == '0) && rto_count_q && !probe_q) ||
                      ((state_q == S_RK_NEXT) && (rk_set_o == '0) && rk_sent);
  assign load_o.rue_kind = (state_q == S_RK_NEXT) ? RUE_RETX : RUE_TIMEOUT;

  assign load_o.cpl = (state_q == S_CIE_CPL) && (st_i.kind == DK_PUSH);
  assign load_o.cpl_status = (job_q.kind == J_NACK) ? CPL_CIE : CPL_HOST_ERR;
  assign load_o.cpl_code = (job_q.kind == J_NACK) ? nack_hdr.code : 8'd0;
  assign load_o.send_ref = (state_q == S_SEND_REF) && !ref_busy_i;
  assign load_o.send_cmd = (state_q == S_SEND_CMD) && !ref_busy_i && !retx_busy_i;
  assign load_o.send_type = send_fill_q ? PKT_RESYNC : pkt_of(send_kind_q);
  assign load_o.send_win = send_win_q;
  assign load_o.send_psn = send_psn_q;
  assign load_o.send_herr = send_herr_q;
  assign load_o.tmr_arm = (state_q == S_RTO3) || ((state_q == S_RNR_ARM2) && rnr_arm_valid_i);
  assign load_o.tmr_kind = (state_q == S_RTO3) ? TMR_RETX : TMR_RNR;
  assign load_o.tmr_cancel = (state_q == S_TD_WAIT) && td_done_i;
  assign load_o.ctrl = (state_q == S_US_SEND);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= S_IDLE;
      ret_q          <= S_IDLE;
      ctx_req_q      <= 1'b0;
      wb_q           <= 1'b0;
      err_q          <= 1'b0;
      stat_q         <= '0;
      ctx_q          <= '0;
      desc_q         <= '0;
      send_kind_q    <= DK_PUSH;
      send_win_q     <= WIN_DATA;
      send_psn_q     <= '0;
      send_fill_q    <= 1'b0;
      send_herr_q    <= 1'b0;
      cur_job_q      <= 1'b0;
      cur_mask_q     <= '0;
      rk_job_q       <= 1'b0;
      rto_count_q    <= 1'b0;
      probe_q        <= 1'b0;
      last_q         <= 1'b0;
      rs_walk_q      <= 1'b0;
      err_evt_q      <= '0;
    end else begin
      wb_q      <= 1'b0;
      err_q     <= 1'b0;
      stat_q    <= '0;

      // Port handshakes
      if (ctx_req_valid_o && ctx_req_ready_i) ctx_req_q <= 1'b0;

      case (state_q)
        // -------------------------------------------------------------------
        S_IDLE: begin
          if (job_valid_i && job_ready_o) begin
            state_q      <= S_LOCK;
            ctx_req_q    <= 1'b1;
            rs_walk_q    <= 1'b0;
            probe_q      <= 1'b0;
            last_q       <= 1'b0;
            rk_job_q     <= 1'b0;
            cur_job_q    <= 1'b0;
          end
        end

        S_LOCK: begin
          if (ctx_req_valid_o && ctx_req_ready_i) state_q <= S_CTX;
        end

        S_CTX: begin
          if (ctx_rsp_valid_i) begin
            ctx_q   <= ctx_rsp_data_i;
            state_q <= S_DISPATCH;
          end
        end

        // -------------------------------------------------------------------
        S_DISPATCH: begin
          state_q <= S_WB;
          case (job_q.kind)
            J_NACK, J_DONE: begin
              desc_q <= job_q.desc;
              stat_q[ST_STALE_DROP] <= nack_stale;
              stat_q[ST_NACK_RX] <= (job_q.kind == J_NACK) && !nack_stale;
              err_q <= nack_stale && (ctx_q.state == CONN_OPEN);
              if (nack_stale) err_evt_q <= '{kind: EVT_STALE_GEN, conn: job_q.conn, info: 14'(job_q.gen)};
              if ((ctx_q.state != CONN_OPEN) || nack_stale) begin
                state_q <= S_WB;
              end else if ((job_q.kind == J_NACK) && (nack_hdr.kind == NACK_OOS)) begin
                // Go-back in the push-data and request windows
                cur_job_q   <= 1'b1;
                cur_mask_q  <= NUM_WIN'(3'b011);
                rto_count_q <= 1'b0;
                state_q     <= S_SLOT;
              end else if (((job_q.kind == J_NACK) && (nack_hdr.kind == NACK_UNSYNC)) ||
                           job_q.desc_ok) begin
                state_q <= S_SLOT;
              end
            end
            J_RNR: begin
              stat_q[ST_TMR_STALE] <= (ctx_q.gen != job_q.gen);
              if ((ctx_q.state == CONN_OPEN) && (ctx_q.gen == job_q.gen)) begin
                state_q <= S_SLOT;
              end
            end
            J_RTO: begin
              stat_q[ST_TMR_STALE] <= (ctx_q.gen != job_q.gen);
              if ((ctx_q.state != CONN_OPEN) || (ctx_q.gen != job_q.gen) || (chk_i.win_busy == '0)) begin
                state_q <= S_WB;
              end else if (chk_i.win_wait != '0) begin
                // Reorder window over: the packet each waiting search stopped
                // at is lost
                rk_job_q <= 1'b1;
                state_q  <= S_SLOT;
              end else if (chk_i.win_resend != '0) begin
                // No expiry during a resend walk: re-arm for the current RTO
                ctx_q.tlp_armed <= 1'b0;
                ret_q           <= S_WB;
                state_q         <= S_RTO1;
              end else if (ctx_q.tlp_armed && ((chk_i.win_busy & ~chk_i.win_refused) != '0)) begin
                // Tail-loss probe, once the newest packet has been out for REG_TLP
                state_q <= S_TP_GO;
              end else if (ctx_q.rs_last_valid) begin
                // The RTO after resend walks runs from the departure of their
                // last packet, which the scheduler did not see
                last_q  <= 1'b1;
                state_q <= S_LAST1;
              end else begin
                cur_job_q   <= 1'b1;
                cur_mask_q  <= '1;
                rto_count_q <= 1'b1;
                state_q     <= S_SLOT;
              end
            end
            default: begin
              walk_status_q <= CPL_CLOSED;
              state_q       <= S_TD_START;
            end
          endcase
        end

        // Slots read at dispatch
        S_SLOT: begin
          state_q <= (job_q.kind == J_RNR) ? S_RNR_NEXT :
                     ((job_q.kind == J_NACK) && (nack_hdr.kind == NACK_UNSYNC)) ? S_US_SCAN :
                     cur_job_q ? S_CURSOR : rk_job_q ? S_RK_SET : S_DESC_RD;
        end

        // -------------------------------------------------------------------
        // RTO, NACK_OOS and NACK_UNSYNC: a cursor in each window to resend,
        // and the connection onto the resend ring. A refused window resends
        // only what lies below its kept packet.
        S_CURSOR: begin
          state_q <= S_WB;
          if (rto_count_q && ((cur_set == '0) || (!cur_go && !td_room_i))) begin
            // Nothing to resend, or a retry limit while the release walk has
            // no entry to spare: re-armed without a retry
            ctx_q.tlp_armed <= 1'b0;
            ret_q           <= S_WB;
            state_q         <= S_RTO1;
          end else if (rto_count_q && !cur_go) begin
            ctx_q.state   <= CONN_ERROR;
            err_q         <= 1'b1;
            err_evt_q     <= '{kind: EVT_RETRY_LIMIT, conn: job_q.conn, info: '0};
            walk_status_q <= CPL_RETRY_EXC;
            state_q       <= S_TD_START;
          end else begin
            ctx_q.win <= upd_i.cursor_win;
            // After NACK_UNSYNC the walks send acknowledged packets as
            // fills, and so does a walk under way that takes no new cursor
            for (int unsigned w = 0; w < NUM_WIN; w++) begin
              if (cur_set[w]) begin
                ctx_q.win[w].resend_fill <= us_job;
              end else if (us_job && ctx_q.win[w].resend) begin
                ctx_q.win[w].resend_fill <= 1'b1;
              end
            end
            if (cur_go) ctx_q.rs_ring <= 1'b1;
            if (rto_count_q) begin
              ctx_q.retries  <= ctx_q.retries + 8'd1;
              stat_q[ST_RTO] <= 1'b1;
              probe_q        <= 1'b0;
              state_q        <= S_RTO_NEXT;
            end
          end
        end

        S_RK_SET: begin
          state_q  <= S_RK_NEXT;
          for (int unsigned w = 0; w < NUM_WIN; w++) ctx_q.win[w].rack_wait <= 1'b0;
        end

        // -------------------------------------------------------------------
        // Static and PSN fields of one descriptor
        S_DESC_RD: state_q <= S_DESC_WAIT;

        S_DESC_WAIT: begin
          if ((!st_wait_i || st_rsp_valid_i) && (!psn_wait_i || psn_rsp_valid_i)) begin
            state_q <= S_DESC_CHK;
          end
        end

        S_DESC_CHK: begin
          send_kind_q <= st_i.kind;
          send_win_q  <= psn_i.window;
          send_psn_q  <= psn_i.psn;
          send_fill_q <= 1'b0;
          state_q     <= S_WB;
          if (rk_job_q) begin
            state_q <= S_RK_NEXT;
            if (rk_send) begin
              for (int unsigned w = 0; w < NUM_WIN; w++) begin
                if (rk_w_o == win_e'(w)) begin
                  ctx_q.win[w].rack_cnt  <= ctx_q.win[w].rack_cnt + 1'b1;
                  ctx_q.win[w].rack_desc <= desc_q;
                end
              end
              ret_q     <= S_RK_NEXT;
              state_q   <= S_SEND_REF;
            end
          end else if (rs_walk_q) begin
            ret_q   <= S_RTO_NEXT;
            state_q <= S_SEND_REF;
          end else begin
            case (job_q.kind)
              J_NACK: begin
                if (chk_i.desc_valid && chk_i.nack_match) begin
                  case (nack_hdr.kind)
                    NACK_RNR, NACK_RESOURCE: begin
                      ctx_q.win <= upd_i.refuse_win;
                      if (!chk_i.slot_keep && (psn_i.window != WIN_PDATA)) begin
                        ctx_q.kept_rsn[psn_i.window[0]] <= st_i.rsn;
                      end
                      // A refused packet goes again after its delay, and
                      // its sends must not keep putting off the RTO
                      if (ctx_q.rs_last_desc == desc_q) ctx_q.rs_last_valid <= 1'b0;
                      state_q <= S_RNR_ARM1;
                    end
                    NACK_CIE: state_q <= S_CIE_CPL;
                    default:  ;
                  endcase
                end
              end
              // A timed-out pull comes here too and fills its PULL_REQ
              J_DONE: begin
                if (chk_i.desc_valid) begin
                  state_q <= S_CIE_CPL;
                end else if (pull_unsent) begin
                  state_q <= S_FILL_MARK;
                end
              end
              default: begin
                // RNR expiry: only the kept packet goes again
                ctx_q.win    <= upd_i.expiry_win;
                ret_q        <= S_RNR_NEXT;
                state_q      <= (rnr_kept && !hand_go) ? S_SEND_REF : S_RNR_NEXT;
                if (expiry_wake && sched_wake) ctx_q.sched <= SCH_RING;
                if (hand_go) begin
                  ctx_q.win <= hand_wins;
                  if (!hand_keep) ctx_q.rs_ring <= 1'b1;
                end
              end
            endcase
          end
        end

        // Error completion, then a filling RESYNC for the PSN. A pull
        // response that failed its read goes again as an error PULL_DATA.
        // The descriptor keeps the change for every later send.
        S_CIE_CPL: begin
          send_fill_q <= conv_o.fill;
          send_herr_q <= conv_o.host_err;
          ret_q       <= S_WB;
          state_q     <= hand_go ? S_WB : S_SEND_REF;
          if (hand_go) begin
            ctx_q.win <= hand_wins;
            if (!hand_keep) ctx_q.rs_ring <= 1'b1;
          end
        end

        // A pull that timed out before the scheduler took its PULL_REQ is
        // only marked. Its first send is then built as the fill, so nothing
        // goes to the retransmission queue.
        S_FILL_MARK: state_q <= S_WB;

        // -------------------------------------------------------------------
        // One send: the send reference is accepted before the command leaves
        S_SEND_REF: begin
          if (!ref_busy_i) state_q <= S_SEND_CMD;
        end

        S_SEND_CMD: begin
          if (!ref_busy_i && !retx_busy_i) begin
            send_herr_q <= 1'b0;
            ctx_q.win   <= upd_i.sent_win;
            state_q     <= ret_q;
          end
        end

        // -------------------------------------------------------------------
        // Probe: the tail packet of each probed window, the heads lost
        // again, then the timer. An RTO comes here after its cursors are
        // set, for its backoff, and an expiry put off by the gate for the
        // heads alone.
        S_RTO_NEXT: begin
          rs_walk_q <= 1'b0;
          if (rs_set_o != '0) begin
            rs_walk_q <= 1'b1;
            desc_q    <= chk_i.rs_win.out.tail;
            state_q   <= S_DESC_RD;
          end else if (tp_lost_take_o) begin
            // Then the heads lost again, each a walk of one packet
            rs_walk_q <= 1'b1;
            desc_q    <= tp_lost_head_i;
            state_q   <= S_DESC_RD;
          end else if (tp_defer_i) begin
            ret_q   <= S_WB;
            state_q <= S_RTO1;
          end else if (!rto_count_q) begin
            state_q <= S_WB;
          end else if (probe_q) begin
            // A second probe follows the first after REG_TLP, and the RTO
            // runs on behind the second
            ctx_q.tlp_armed <= !tp_again_i;
            stat_q[ST_TLP]  <= 1'b1;
            ret_q           <= S_WB;
            state_q         <= S_RTO1;
          end else begin
            ctx_q.rto_backoff <= (ctx_q.rto_backoff == 4'(BACKOFF_MAX)) ?
                ctx_q.rto_backoff : ctx_q.rto_backoff + 4'd1;
            ret_q <= S_WB;
            state_q <= S_RTO1;
          end
        end

        // Current RTO for the gate, then the last resend's send time
        S_LAST1: state_q <= S_LAST2;

        S_LAST2: state_q <= S_TP_GO;

        // Timer arm: shift, cap, add
        S_RTO1: state_q <= S_RTO2;

        S_RTO2: state_q <= S_RTO3;

        S_RTO3: state_q <= ret_q;

        // -------------------------------------------------------------------
        // RNR expiry: each window whose delay has passed
        S_RNR_NEXT: begin
          if (!rnr_more) begin
            state_q <= S_RNR_ARM1;
          end else if (rnr_due) begin
            desc_q  <= chk_i.rnr_slot.desc;
            state_q <= S_DESC_RD;
          end
        end

        // Earliest refused window arms the RNR timer
        S_RNR_ARM1: state_q <= S_RNR_ARM2;

        S_RNR_ARM2: state_q <= S_WB;

        // -------------------------------------------------------------------
        // Teardown and retry limit, lists handed to the release walk
        S_TD_START: state_q <= S_TD_WAIT;

        S_TD_WAIT: begin
          if (td_done_i) begin
            ctx_q.push_q.valid  <= 1'b0;
            ctx_q.pull_q.valid  <= 1'b0;
            ctx_q.pdata_q.valid <= 1'b0;
            for (int unsigned w = 0; w < NUM_WIN; w++) begin
              ctx_q.win[w].out.valid <= 1'b0;
              ctx_q.win[w].refused   <= 1'b0;
              ctx_q.win[w].resend    <= 1'b0;
              ctx_q.win[w].resend_cut <= 1'b0;
            end
            ctx_q.pulls_held <= '0;
            if (walk_status_q == CPL_CLOSED) begin
              ctx_q.state <= CONN_CLOSED;
              ctx_q.gen   <= ctx_q.gen + 1'b1;
            end
            state_q <= S_WB;
          end
        end

        // -------------------------------------------------------------------
        // NACK_UNSYNC: the oldest request RSN, the full RESYNC, then the
        // cursors of every window
        S_US_SCAN: begin
          if (us_done_i) state_q <= S_US_SEND;
        end

        // The windows are walked again at most once per REG_OOS_IVL, because
        // every packet in flight draws a NACK_UNSYNC until the full RESYNC
        // arrives
        S_US_SEND: begin
          rto_count_q <= 1'b0;
          state_q     <= S_WB;
          if (us_due) begin
            cur_mask_q <= '1;
            state_q    <= S_CURSOR;
          end
        end

        // -------------------------------------------------------------------
        // Reorder expiry: the stopped-at packet of each waiting window, one
        // rate event for them, then the timer runs on for the probe or the RTO
        S_RK_NEXT: begin
          if (rk_set_o != '0) begin
            if (chk_i.rk_nwin.rack_cnt == '0) begin
              desc_q  <= chk_i.rk_nwin.out.head;
              state_q <= S_DESC_RD;
            end else begin
              desc_q  <= chk_i.rk_nwin.rack_desc;
              state_q <= S_RK_LINK;
            end
          end else begin
            ret_q   <= S_WB;
            state_q <= S_RTO1;
          end
        end

        S_RK_LINK: begin
          if (lk_rsp_valid_i) begin
            desc_q  <= lk_rsp_next_i;
            state_q <= S_DESC_RD;
          end
        end

        // -------------------------------------------------------------------
        // Probe gate: the tail of each probed window, then the probe or a
        // re-arm for the rest of REG_TLP. The scheduler arms the probe at a
        // pick, and a packet that has not left yet waits a full REG_TLP.
        S_TP_GO: state_q <= S_TP;

        // A put-off expiry still sends the heads found lost again, since
        // a window that keeps sending within REG_TLP puts off every probe
        S_TP: begin
          if (tp_done_i && tp_defer_i) begin
            rto_count_q <= 1'b0;
            state_q     <= S_RTO_NEXT;
          end else if (tp_done_i && last_q) begin
            last_q              <= 1'b0;
            ctx_q.rs_last_valid <= 1'b0;
            cur_job_q           <= 1'b1;
            cur_mask_q          <= '1;
            rto_count_q         <= 1'b1;
            state_q             <= S_SLOT;
          end else if (tp_done_i) begin
            rto_count_q <= 1'b1;
            probe_q     <= 1'b1;
            state_q     <= S_RTO_NEXT;
          end
        end

        // -------------------------------------------------------------------
        S_WB: begin
          wb_q    <= 1'b1;
          state_q <= S_EMIT;
        end

        S_EMIT: begin
          if (out_idle_i) state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase

    end
  end

  // Payload registers without reset
  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) job_q <= job_i;
    if (load_o.send_cmd) retx_conn_q <= job_q.conn;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign job_o           = job_q;
  assign ctx_req_valid_o = ctx_req_q && !(retx_busy_i && (retx_conn_q == job_q.conn));
  assign ctx_wr_valid_o  = wb_q;
  assign ctx_o           = ctx_q;
  assign rnr_kept_o      = rnr_kept;
  assign cur_set_o       = cur_set;
  assign desc_o          = desc_q;
  assign conv_valid_o    = (state_q == S_CIE_CPL) || (state_q == S_FILL_MARK);
  assign conv_o.host_err = (job_q.kind == J_DONE) && (st_i.kind == DK_PULL_DATA);
  assign conv_o.fill     = !conv_o.host_err;
  assign us_start_o      = (state_q == S_SLOT) && (job_q.kind == J_NACK) &&
                           (nack_hdr.kind == NACK_UNSYNC);
  assign walk_status_o   = walk_status_q;
  assign err_valid_o     = err_q;
  assign err_o           = err_evt_q;
  assign stat_inc_o      = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_ctx_rsp_expected, ctx_rsp_valid_i |-> (state_q == S_CTX), clk_i, rst_ni)
  `HRM_ASSERT(a_data_window,
              (state_q == S_DISPATCH) && (ctx_q.state == CONN_OPEN) |-> (32'(seq_off(
              ctx_q.win[WIN_DATA].next, ctx_q.win[WIN_DATA].una)) <= DATA_WIN), clk_i, rst_ni)
  `HRM_ASSERT(a_req_window, (state_q == S_DISPATCH) && (ctx_q.state == CONN_OPEN) |-> (32'(seq_off(
                            ctx_q.win[WIN_REQ].next, ctx_q.win[WIN_REQ].una)) <= REQ_WIN), clk_i,
              rst_ni)
  // A teardown or retry limit leaves the lists to the release walk and
  // writes its context two cycles after the hand-off
  `HRM_ASSERT(a_handoff_bound, (state_q == S_TD_START) |=> (state_q == S_TD_WAIT) && td_done_i ##1
                               (state_q == S_WB), clk_i, rst_ni)
  `HRM_ASSERT(a_defer_probe_only, tp_defer_i |-> !probe_q && !rk_job_q, clk_i, rst_ni)
  `HRM_ASSERT(a_one_load, $onehot0({load_o.cpl, load_o.send_ref, load_o.send_cmd, load_o.rue, load_o.tmr_arm,
                                    load_o.tmr_cancel, load_o.ctrl}), clk_i, rst_ni)

endmodule
