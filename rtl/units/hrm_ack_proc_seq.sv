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

    // Timer expiries
    output logic  rto_shift_o,
    output logic  rto_cap_o,
    output logic  tlp_first_o,
    output logic  defer_o,
    output time_t defer_at_o,
    output logic  rnr_first_o,
    input  logic  rnr_arm_valid_i,

    // Descriptor reads
    output logic                    desc_fields_o,
    output logic                    desc_static_o,
    output logic                    desc_link_o,
    output logic                    st_take_o,
    output logic                    psn_take_o,
    output desc_t                   desc_o,
    input  desc_static_t            st_i,
    input  desc_psn_t               psn_i,
    input  logic                    st_wait_i,
    input  logic                    psn_wait_i,
    input  logic                    lk_wait_i,
    input  logic                    st_rsp_valid_i,
    input  logic                    psn_rsp_valid_i,
    input  logic                    lk_rsp_valid_i,
    input  desc_t                   lk_rsp_next_i,
    input  logic         [POOL-1:0] acked_i,
    input  logic         [POOL-1:0] unsent_i,
    output logic                    desc_time_o,
    input  logic                    tm_rsp_valid_i,
    input  time_t                   tm_sent_i,

    // Hand-off of the lists to the release walk
    output logic        td_start_o,
    output cpl_status_e walk_status_o,
    input  logic        td_room_i,
    input  logic        td_done_i,

    // Loads of the output registers
    output logic                cpl_load_o,
    output cpl_status_e         cpl_status_o,
    output logic          [7:0] cpl_code_o,
    output logic                ref_load_o,
    output logic                retx_load_o,
    output pkt_type_e           send_type_o,
    output win_e                send_win_o,
    output seq_t                send_psn_o,
    output logic                send_herr_o,
    output logic                wake_load_o,
    output logic                rue_load_o,
    output rue_evt_kind_e       rue_kind_o,
    output logic                tmr_arm_o,
    output tmr_kind_e           tmr_kind_o,
    output logic                tmr_cancel_o,
    output logic                ctrl_load_o,
    output ctrl_pkt_t           ctrl_o,
    input  logic                ref_busy_i,
    input  logic                retx_busy_i,
    input  logic                out_idle_i,

    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned SHORT_W = HDR_SHORT_B * 8;
  localparam int unsigned BACKOFF_MAX = 15;
  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  typedef enum logic [5:0] {
    S_IDLE      = 6'd0,
    S_LOCK      = 6'd1,
    S_CTX       = 6'd2,
    S_DISPATCH  = 6'd3,
    S_SLOT      = 6'd4,
    S_DESC_RD   = 6'd5,
    S_DESC_WAIT = 6'd6,
    S_DESC_CHK  = 6'd7,
    S_CIE_CPL   = 6'd8,
    S_SEND_REF  = 6'd9,
    S_SEND_CMD  = 6'd10,
    S_RTO_NEXT  = 6'd11,
    S_RTO1      = 6'd12,
    S_RTO2      = 6'd13,
    S_RTO3      = 6'd14,
    S_TD_START  = 6'd15,
    S_RS_RD     = 6'd16,
    S_RS_NEXT   = 6'd17,
    S_RK_SET    = 6'd18,
    S_RNR_NEXT  = 6'd19,
    S_RNR_ARM1  = 6'd20,
    S_RNR_ARM2  = 6'd21,
    S_WB        = 6'd22,
    S_EMIT      = 6'd23,
    S_TD_WAIT   = 6'd24,
    S_US_NEXT   = 6'd25,
    S_US_WAIT   = 6'd26,
    S_US_CHK    = 6'd27,
    S_US_LINK   = 6'd28,
    S_US_SEND   = 6'd29,
    S_RK_NEXT   = 6'd30,
    S_RK_LINK   = 6'd31,
    S_TP_NEXT   = 6'd32,
    S_TP_RD     = 6'd33,
    S_TP_WAIT   = 6'd34,
    S_TP_LOST   = 6'd35
  } state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic pkt_type_e pkt_of(desc_kind_e kind);
    case (kind)
      DK_PULL_REQ:  return PKT_PULL_REQ;
      DK_PULL_DATA: return PKT_PULL_DATA;
      DK_RESYNC:    return PKT_RESYNC;
      default:      return PKT_PUSH_DATA;
    endcase
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  state_e    state_q;
  state_e    ret_q;
  slow_job_t job_q;
  tx_ctx_t   ctx_q;
  hdr_nack_t nack_hdr;

  assign nack_hdr = hdr_nack_t'(job_q.hdr[HDR_W-1-:SHORT_W]);

  // Descriptor under examination and one send
  desc_t                     desc_q;
  desc_kind_e                send_kind_q;
  win_e                      send_win_q;
  seq_t                      send_psn_q;
  logic                      send_fill_q;
  logic                      send_herr_q;

  // Resend walk over a window list
  desc_t                     rs_cur_q;
  desc_t                     rs_next_q;
  desc_t                     rs_tail_q;
  logic                      rs_walk_q;

  // Reorder expiry: windows whose loss search waits at a packet
  logic        [NUM_WIN-1:0] rk_set_q;
  logic                      rk_job_q;
  logic                      rk_sent_q;
  win_e                      rk_w_q;

  // Windows still to resend
  logic        [NUM_WIN-1:0] rs_set_q;
  logic                      rto_count_q;
  logic                      probe_q;

  // Probe gate: send time of the newest packet the probe would send, and
  // whether every such packet has been sent again already
  logic                      tp_any_q;
  logic                      tp_unsent_q;
  time_t                     tp_sent_q;
  logic                      tp_marked_q;
  logic                      tp_again_q;
  logic                      tp_last_q;
  seq_t                      tp_newest_q;
  seq_t                      tp_mark_q;

  // Probe gate: heads sent again before, which the RACK rule finds lost
  // with the send time of their last copy
  win_e                      tp_w_q;
  desc_t                     tp_head_q;
  logic                      tp_check_q;
  logic                      tp_head_rd_q;
  time_t                     tp_rack_q;
  time_t                     tp_lost_at_q;
  logic        [NUM_WIN-1:0] tp_lost_q;
  win_e                      tp_lost_w;
  desc_t                     tp_lost_head;

  logic                      defer_q;
  time_t                     defer_at_q;

  // RNR slots of the connection and the window being served
  slot_t       [NUM_WIN-1:0] slot_q;
  logic                      us_seen_q;  // packets were sent again for an UNSYNC
  time_t                     us_last_q;
  time_t                     us_elapsed_q;
  logic                      us_due_q;
  logic                      slot_dirty_q;
  win_e                      rnr_w_q;
  logic                      rnr_more_q;

  // Full RESYNC: the request window is scanned first, then the push-data
  // window up to its first request packet
  win_e                      us_win_q;
  logic                      us_rsn_valid_q;
  seq_t                      us_rsn_q;

  // Lock, write-back and events
  logic                      ctx_req_q;
  logic                      wb_q;
  cpl_status_e               walk_status_q;
  logic                      err_q;
  err_evt_t                  err_evt_q;
  logic        [ ST_NUM-1:0] stat_q;

  // ===========================================================================
  // NACK validation and window tests
  // ===========================================================================

  logic                      desc_valid_d;
  logic                      nack_match;
  logic                      slot_keep;
  logic        [NUM_WIN-1:0] win_busy;
  logic        [NUM_WIN-1:0] win_refused;
  logic        [NUM_WIN-1:0] win_wait;
  logic        [NUM_WIN-1:0] win_waiting;
  logic                      us_busy;
  slot_t                     rnr_slot;
  tx_win_t                   rnr_win;
  tx_win_t                   rk_win;
  win_e                      rk_next;
  tx_win_t                   rk_nwin;
  win_e                      rs_next;
  tx_win_t                   rs_win;

  hrm_ack_proc_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx_q),
      .conn_i        (job_q.conn),
      .nack_i        (nack_hdr),
      .st_i          (st_i),
      .psn_i         (psn_i),
      .slots_i       (slot_q),
      .rnr_w_i       (rnr_w_q),
      .rk_w_i        (rk_w_q),
      .rk_set_i      (rk_set_q),
      .rs_set_i      (rs_set_q),
      .us_win_i      (us_win_q),
      .us_rsn_valid_i(us_rsn_valid_q),
      .us_rsn_i      (us_rsn_q),
      .desc_valid_o  (desc_valid_d),
      .nack_match_o  (nack_match),
      .slot_keep_o   (slot_keep),
      .win_busy_o    (win_busy),
      .win_refused_o (win_refused),
      .win_wait_o    (win_wait),
      .win_waiting_o (win_waiting),
      .us_busy_o     (us_busy),
      .rnr_slot_o    (rnr_slot),
      .rnr_win_o     (rnr_win),
      .rk_win_o      (rk_win),
      .rk_next_o     (rk_next),
      .rk_nwin_o     (rk_nwin),
      .rs_next_o     (rs_next),
      .rs_win_o      (rs_win),
      .us_ctrl_o     (ctrl_o)
  );

  // ===========================================================================
  // Requests to the submodules
  // ===========================================================================

  assign job_ready_o = (state_q == S_IDLE) && !sweep_i;
  assign act_o = (state_q != S_IDLE);
  assign slot_re_o = (state_q == S_DISPATCH);
  assign slot_we_o = (state_q == S_WB) && slot_dirty_q;
  assign rto_shift_o = (state_q == S_RTO1);
  assign rto_cap_o = (state_q == S_RTO2);
  assign tlp_first_o = (rk_job_q || probe_q) && ctx_q.tlp_armed;
  assign rnr_first_o = (state_q == S_RNR_ARM1);
  assign td_start_o = (state_q == S_TD_START);
  assign defer_o = defer_q;
  assign defer_at_o = defer_at_q;
  assign desc_time_o = (state_q == S_TP_RD);

  // Static and PSN fields for a check, the static fields alone for the
  // RESYNC scan, and links for the walks
  assign desc_fields_o = (state_q == S_DESC_RD);
  assign desc_static_o = ((state_q == S_US_NEXT) && us_busy) ||
                         ((state_q == S_US_LINK) && lk_rsp_valid_i);
  assign desc_link_o   = ((state_q == S_DESC_RD) && rs_walk_q && (rs_cur_q != rs_tail_q)) ||
                         ((state_q == S_US_CHK) && (us_win_q != WIN_REQ) &&
                          (st_i.kind == DK_PULL_DATA) && (rs_cur_q != rs_tail_q)) ||
                         ((state_q == S_RK_NEXT) && (rk_set_q != '0) && (rk_nwin.rack_cnt != '0));
  assign st_take_o = (state_q == S_DESC_WAIT) || (state_q == S_US_WAIT);
  assign psn_take_o = (state_q == S_DESC_WAIT);

  // First window with a lost head
  always_comb begin
    tp_lost_w    = WIN_DATA;
    tp_lost_head = ctx_q.win[WIN_DATA].out.head;
    for (int w = NUM_WIN - 1; w >= 0; w--) begin
      if (tp_lost_q[w]) begin
        tp_lost_w    = win_e'(w);
        tp_lost_head = ctx_q.win[w].out.head;
      end
    end
  end

  // ===========================================================================
  // Loads of the output registers
  // ===========================================================================

  logic rnr_kept;
  logic sched_wake;

  // The kept packet of an RNR expiry is still outstanding, and a wake is
  // due when the resend of its window starts instead
  assign rnr_kept = desc_valid_d && (psn_i.psn == rnr_slot.psn) && (psn_i.window == rnr_w_q);
  assign sched_wake = (ctx_q.sched == SCH_IDLE) || (ctx_q.sched == SCH_BLOCKED);
  assign wake_load_o = (state_q == S_DESC_CHK) && !rk_job_q && !rs_walk_q &&
                       (job_q.kind != J_NACK) && (job_q.kind != J_DONE) && !rnr_kept &&
                       rnr_win.out.valid && sched_wake;

  // Rate event after an RTO, and after a reorder expiry that sent a packet
  assign rue_load_o = ((state_q == S_RTO_NEXT) && (rs_set_q == '0) && rto_count_q && !probe_q) ||
                      ((state_q == S_RK_NEXT) && (rk_set_q == '0) && rk_sent_q);
  assign rue_kind_o = (state_q == S_RK_NEXT) ? RUE_RETX : RUE_TIMEOUT;

  assign cpl_load_o = (state_q == S_CIE_CPL) && (st_i.kind == DK_PUSH);
  assign cpl_status_o = (job_q.kind == J_NACK) ? CPL_CIE : CPL_HOST_ERR;
  assign cpl_code_o = (job_q.kind == J_NACK) ? nack_hdr.code : 8'd0;
  assign ref_load_o = (state_q == S_SEND_REF) && !ref_busy_i;
  assign retx_load_o = (state_q == S_SEND_CMD) && !ref_busy_i && !retx_busy_i;
  assign send_type_o = send_fill_q ? PKT_RESYNC : pkt_of(send_kind_q);
  assign send_win_o = send_win_q;
  assign send_psn_o = send_psn_q;
  assign send_herr_o = send_herr_q;
  assign tmr_arm_o = (state_q == S_RTO3) || ((state_q == S_RNR_ARM2) && rnr_arm_valid_i);
  assign tmr_kind_o = (state_q == S_RTO3) ? TMR_RETX : TMR_RNR;
  assign tmr_cancel_o = (state_q == S_TD_WAIT) && td_done_i;
  assign ctrl_load_o = (state_q == S_US_SEND);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  // Karn mark after a send
  function automatic tx_ctx_t mark_sent(tx_ctx_t c, win_e window, seq_t psn);
    tx_ctx_t n;
    n = c;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (window == win_e'(w)) begin
        if (!c.win[w].retx_valid || seq_lt(c.win[w].retx_hi, psn)) n.win[w].retx_hi = psn;
        n.win[w].retx_valid = 1'b1;
      end
    end
    return n;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= S_IDLE;
      ret_q          <= S_IDLE;
      ctx_req_q      <= 1'b0;
      wb_q           <= 1'b0;
      err_q          <= 1'b0;
      stat_q         <= '0;
      us_win_q       <= WIN_REQ;
      us_rsn_valid_q <= 1'b0;
      us_rsn_q       <= '0;
      ctx_q          <= '0;
      desc_q         <= '0;
      send_kind_q    <= DK_PUSH;
      send_win_q     <= WIN_DATA;
      send_psn_q     <= '0;
      send_fill_q    <= 1'b0;
      send_herr_q    <= 1'b0;
      rs_set_q       <= '0;
      rk_set_q       <= '0;
      rk_job_q       <= 1'b0;
      rk_sent_q      <= 1'b0;
      rk_w_q         <= WIN_DATA;
      rto_count_q    <= 1'b0;
      probe_q        <= 1'b0;
      tp_any_q       <= 1'b0;
      tp_unsent_q    <= 1'b0;
      tp_sent_q      <= '0;
      tp_marked_q    <= 1'b0;
      tp_again_q     <= 1'b0;
      tp_last_q      <= 1'b0;
      tp_newest_q    <= '0;
      tp_mark_q      <= '0;
      tp_w_q         <= WIN_DATA;
      tp_head_q      <= '0;
      tp_check_q     <= 1'b0;
      tp_head_rd_q   <= 1'b0;
      tp_rack_q      <= '0;
      tp_lost_at_q   <= '0;
      tp_lost_q      <= '0;
      defer_q        <= 1'b0;
      defer_at_q     <= '0;
      rs_cur_q       <= '0;
      rs_tail_q      <= '0;
      rs_walk_q      <= 1'b0;
      slot_q         <= '0;
      us_seen_q      <= 1'b0;
      us_last_q      <= '0;
      us_elapsed_q   <= '0;
      us_due_q       <= 1'b0;
      slot_dirty_q   <= 1'b0;
      rnr_w_q        <= WIN_DATA;
      rnr_more_q     <= 1'b0;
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
            slot_dirty_q <= 1'b0;
            rs_walk_q    <= 1'b0;
            probe_q      <= 1'b0;
            defer_q      <= 1'b0;
            rk_job_q     <= 1'b0;
            rk_sent_q    <= 1'b0;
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
              if (ctx_q.state != CONN_OPEN) begin
                state_q <= S_WB;
              end else if ((job_q.kind == J_NACK) && (nack_hdr.kind == NACK_OOS)) begin
                // The push-data and request windows go again, except a
                // refused one, whose kept packet alone leaves after its delay
                rs_set_q    <= win_busy & ~win_refused & {1'b0, 1'b1, 1'b1};
                rto_count_q <= 1'b0;
                state_q     <= S_RTO_NEXT;
              end else if ((job_q.kind == J_NACK) && (nack_hdr.kind == NACK_UNSYNC)) begin
                us_win_q       <= WIN_REQ;
                us_rsn_valid_q <= 1'b0;
                rs_cur_q       <= ctx_q.win[WIN_REQ].out.head;
                rs_tail_q      <= ctx_q.win[WIN_REQ].out.tail;
                state_q        <= S_SLOT;
              end else if (job_q.desc_ok) begin
                state_q <= S_SLOT;
              end
            end
            J_RNR: begin
              stat_q[ST_TMR_STALE] <= (ctx_q.gen != job_q.gen);
              if ((ctx_q.state == CONN_OPEN) && (ctx_q.gen == job_q.gen)) begin
                rnr_w_q    <= WIN_DATA;
                rnr_more_q <= 1'b1;
                state_q    <= S_SLOT;
              end
            end
            J_RTO: begin
              stat_q[ST_TMR_STALE] <= (ctx_q.gen != job_q.gen);
              if ((ctx_q.state != CONN_OPEN) || (ctx_q.gen != job_q.gen) || (win_busy == '0)) begin
                state_q <= S_WB;
              end else if (win_wait != '0) begin
                // Reorder window over: the packet each waiting search stopped
                // at is lost
                rk_job_q <= 1'b1;
                state_q  <= S_SLOT;
              end else if ((win_busy & ~win_refused) == '0) begin
                // Only refused windows are outstanding: re-arm, no retry
                ctx_q.tlp_armed <= 1'b0;
                ret_q           <= S_WB;
                state_q         <= S_RTO1;
              end else if (ctx_q.tlp_armed) begin
                // Tail-loss probe, once the newest packet has been out for REG_TLP
                rs_set_q    <= win_busy & ~win_refused;
                tp_any_q    <= 1'b0;
                tp_unsent_q <= 1'b0;
                tp_again_q  <= 1'b1;
                tp_lost_q   <= '0;
                state_q     <= S_TP_NEXT;
              end else if ((ctx_q.retries >= cfg_i.retry_limit) && !td_room_i) begin
                // Re-armed without a retry while the release walk has no
                // entry to spare
                ctx_q.tlp_armed <= 1'b0;
                ret_q           <= S_WB;
                state_q         <= S_RTO1;
              end else if (ctx_q.retries >= cfg_i.retry_limit) begin
                ctx_q.state   <= CONN_ERROR;
                err_q         <= 1'b1;
                err_evt_q     <= '{kind: EVT_RETRY_LIMIT, conn: job_q.conn, info: '0};
                walk_status_q <= CPL_RETRY_EXC;
                state_q       <= S_TD_START;
              end else begin
                ctx_q.retries  <= ctx_q.retries + 8'd1;
                rs_set_q       <= win_busy & ~win_refused;
                rto_count_q    <= 1'b1;
                stat_q[ST_RTO] <= 1'b1;
                state_q        <= S_RTO_NEXT;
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
          {slot_q, us_seen_q, us_last_q} <= slot_rdata_i;
          us_elapsed_q <= now_i - slot_rdata_i[TIME_W-1:0];
          state_q <= (job_q.kind == J_RNR) ? S_RNR_NEXT :
                     ((job_q.kind == J_NACK) && (nack_hdr.kind == NACK_UNSYNC)) ? S_US_NEXT :
                     rk_job_q ? S_RK_SET : S_DESC_RD;
        end

        S_RK_SET: begin
          rk_set_q <= win_waiting;
          state_q  <= S_RK_NEXT;
          for (int unsigned w = 0; w < NUM_WIN; w++) ctx_q.win[w].rack_wait <= 1'b0;
        end

        // -------------------------------------------------------------------
        // A resend walk reads the link together with the fields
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
            if (desc_valid_d && (psn_i.window == rk_w_q) &&
                (psn_i.psn == rk_win.una + seq_t'(rk_win.rack_cnt)) &&
                !acked_i[desc_q[AW-1:0]]) begin
              for (int unsigned w = 0; w < NUM_WIN; w++) begin
                if (rk_w_q == win_e'(w)) begin
                  ctx_q.win[w].rack_cnt  <= ctx_q.win[w].rack_cnt + 1'b1;
                  ctx_q.win[w].rack_desc <= desc_q;
                end
              end
              rk_sent_q <= 1'b1;
              ret_q     <= S_RK_NEXT;
              state_q   <= S_SEND_REF;
            end
          end else if (rs_walk_q) begin
            ret_q   <= S_RS_NEXT;
            state_q <= S_SEND_REF;
            // An RTO sends again what is not data-acknowledged
            if ((job_q.kind == J_RTO) && !probe_q && acked_i[desc_q[AW-1:0]]) state_q <= S_RS_NEXT;
          end else begin
            case (job_q.kind)
              J_NACK: begin
                if (desc_valid_d && nack_match) begin
                  case (nack_hdr.kind)
                    NACK_RNR, NACK_RESOURCE: begin
                      slot_dirty_q                    <= 1'b1;
                      slot_q[psn_i.window].state      <= SLOT_REFUSED;
                      slot_q[psn_i.window].expiry     <= now_i + nack_hdr.retry_ns;
                      ctx_q.win[psn_i.window].refused <= 1'b1;
                      // A resend under way ends, and starts again once the
                      // new kept packet is acknowledged
                      ctx_q.win[psn_i.window].resend  <= 1'b0;
                      if (!slot_keep) begin
                        slot_q[psn_i.window].psn  <= psn_i.psn;
                        slot_q[psn_i.window].desc <= desc_q;
                      end
                      state_q <= S_RNR_ARM1;
                    end
                    NACK_CIE: state_q <= S_CIE_CPL;
                    default:  ;
                  endcase
                end
              end
              // A timed-out pull comes here too and fills its PULL_REQ
              J_DONE: begin
                if (desc_valid_d) state_q <= S_CIE_CPL;
              end
              default: begin
                // RNR expiry: only the kept packet goes again
                slot_dirty_q               <= 1'b1;
                ctx_q.win[rnr_w_q].refused <= 1'b0;
                ret_q                      <= S_RNR_NEXT;
                state_q                    <= S_RNR_NEXT;
                if (rnr_kept) begin
                  slot_q[rnr_w_q].state <= SLOT_WAITING;
                  state_q               <= S_SEND_REF;
                end else begin
                  // Acknowledged during the delay: the rest of the window follows
                  slot_q[rnr_w_q].state <= SLOT_EMPTY;
                  if (rnr_win.out.valid) begin
                    ctx_q.win[rnr_w_q].resend      <= 1'b1;
                    ctx_q.win[rnr_w_q].resend_desc <= rnr_win.out.head;
                    ctx_q.win[rnr_w_q].retx_valid  <= 1'b1;
                    ctx_q.win[rnr_w_q].retx_hi     <= rnr_win.next - seq_t'(1);
                    if (sched_wake) ctx_q.sched <= SCH_RING;
                  end
                end
              end
            endcase
          end
        end

        // Error completion, then a filling RESYNC for the PSN. A pull
        // response that failed its read goes again as an error PULL_DATA.
        S_CIE_CPL: begin
          send_fill_q <= !((job_q.kind == J_DONE) && (st_i.kind == DK_PULL_DATA));
          send_herr_q <= (job_q.kind == J_DONE) && (st_i.kind == DK_PULL_DATA);
          ret_q       <= S_WB;
          state_q     <= S_SEND_REF;
        end

        // -------------------------------------------------------------------
        // One send: the send reference is accepted before the command leaves
        S_SEND_REF: begin
          if (!ref_busy_i) state_q <= S_SEND_CMD;
        end

        S_SEND_CMD: begin
          if (!ref_busy_i && !retx_busy_i) begin
            send_herr_q <= 1'b0;
            ctx_q       <= mark_sent(ctx_q, send_win_q, send_psn_q);
            state_q     <= ret_q;
          end
        end

        // -------------------------------------------------------------------
        // RTO and OOS: every outstanding packet of the chosen windows
        S_RTO_NEXT: begin
          if (rs_set_q != '0) begin
            for (int unsigned w = 0; w < NUM_WIN; w++) begin
              if (rs_next == win_e'(w)) rs_set_q[w] <= 1'b0;
            end
            rs_walk_q <= 1'b1;
            rs_cur_q  <= probe_q ? rs_win.out.tail : rs_win.out.head;
            rs_tail_q <= rs_win.out.tail;
            state_q   <= S_RS_RD;
          end else if (probe_q && (tp_lost_q != '0)) begin
            // Then the lost heads, each a walk of one packet
            for (int unsigned w = 0; w < NUM_WIN; w++) begin
              if (tp_lost_w == win_e'(w)) tp_lost_q[w] <= 1'b0;
            end
            rs_walk_q <= 1'b1;
            rs_cur_q  <= tp_lost_head;
            rs_tail_q <= tp_lost_head;
            state_q   <= S_RS_RD;
          end else if (!rto_count_q) begin
            state_q <= S_WB;
          end else if (probe_q) begin
            // A second probe follows the first after REG_TLP, and the RTO
            // runs on behind the second
            ctx_q.tlp_armed <= !tp_last_q;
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

        // Timer arm: shift, cap, add
        S_RTO1: state_q <= S_RTO2;

        S_RTO2: state_q <= S_RTO3;

        S_RTO3: state_q <= ret_q;

        // -------------------------------------------------------------------
        // RNR expiry: each window whose delay has passed
        S_RNR_NEXT: begin
          if (!rnr_more_q) begin
            state_q <= S_RNR_ARM1;
          end else if ((rnr_slot.state == SLOT_REFUSED) && time_le(rnr_slot.expiry, now_i)) begin
            desc_q  <= rnr_slot.desc;
            state_q <= S_DESC_RD;
          end else if (rnr_w_q == WIN_PDATA) begin
            rnr_more_q <= 1'b0;
          end else begin
            rnr_w_q <= (rnr_w_q == WIN_DATA) ? WIN_REQ : WIN_PDATA;
          end
        end

        // Earliest refused window arms the RNR timer
        S_RNR_ARM1: state_q <= S_RNR_ARM2;

        S_RNR_ARM2: state_q <= S_WB;

        // -------------------------------------------------------------------
        // Teardown and retry limit, lists handed to the release walk
        S_TD_START: begin
          state_q <= S_TD_WAIT;
        end

        S_TD_WAIT: begin
          if (td_done_i) begin
            ctx_q.push_q.valid  <= 1'b0;
            ctx_q.pull_q.valid  <= 1'b0;
            ctx_q.pdata_q.valid <= 1'b0;
            for (int unsigned w = 0; w < NUM_WIN; w++) begin
              ctx_q.win[w].out.valid <= 1'b0;
              ctx_q.win[w].refused   <= 1'b0;
              ctx_q.win[w].resend    <= 1'b0;
              slot_q[w].state        <= SLOT_EMPTY;
            end
            slot_dirty_q     <= 1'b1;
            us_seen_q        <= 1'b0;
            ctx_q.pulls_held <= '0;
            if (walk_status_q == CPL_CLOSED) begin
              ctx_q.state <= CONN_CLOSED;
              ctx_q.gen   <= ctx_q.gen + 1'b1;
            end
            state_q <= S_WB;
          end
        end

        // -------------------------------------------------------------------
        // Resend walk: static and PSN of each packet, the send, then the link
        S_RS_RD: begin
          desc_q  <= rs_cur_q;
          state_q <= S_DESC_RD;
        end

        S_RS_NEXT: begin
          if (rs_cur_q == rs_tail_q) begin
            rs_walk_q <= 1'b0;
            state_q   <= S_RTO_NEXT;
          end else if (!lk_wait_i || lk_rsp_valid_i) begin
            rs_cur_q <= lk_rsp_valid_i ? lk_rsp_next_i : rs_next_q;
            desc_q   <= lk_rsp_valid_i ? lk_rsp_next_i : rs_next_q;
            state_q  <= S_DESC_RD;
          end
        end

        // -------------------------------------------------------------------
        // NACK_UNSYNC: the oldest request RSN, the full RESYNC, then every
        // outstanding packet again. Pull responses and their fills take
        // part in no RSN choice.
        S_US_NEXT: begin
          us_due_q <= !us_seen_q || (us_elapsed_q >= cfg_i.oos_interval_ns);
          if (us_busy) begin
            desc_q  <= rs_cur_q;
            state_q <= S_US_WAIT;
          end else if (us_win_q == WIN_REQ) begin
            us_win_q  <= WIN_DATA;
            rs_cur_q  <= ctx_q.win[WIN_DATA].out.head;
            rs_tail_q <= ctx_q.win[WIN_DATA].out.tail;
          end else begin
            state_q <= S_US_SEND;
          end
        end

        S_US_WAIT: begin
          if (st_rsp_valid_i) state_q <= S_US_CHK;
        end

        S_US_CHK: begin
          if (st_i.kind != DK_PULL_DATA) begin
            if (!us_rsn_valid_q || seq_lt(st_i.rsn, us_rsn_q)) us_rsn_q <= st_i.rsn;
            us_rsn_valid_q <= 1'b1;
          end
          if (us_win_q == WIN_REQ) begin
            us_win_q  <= WIN_DATA;
            rs_cur_q  <= ctx_q.win[WIN_DATA].out.head;
            rs_tail_q <= ctx_q.win[WIN_DATA].out.tail;
            state_q   <= S_US_NEXT;
          end else if ((st_i.kind != DK_PULL_DATA) || (rs_cur_q == rs_tail_q)) begin
            state_q <= S_US_SEND;
          end else begin
            state_q <= S_US_LINK;
          end
        end

        S_US_LINK: begin
          if (lk_rsp_valid_i) begin
            rs_cur_q <= lk_rsp_next_i;
            desc_q   <= lk_rsp_next_i;
            state_q  <= S_US_WAIT;
          end
        end

        // The packets go again at most once per REG_OOS_IVL, so the
        // NACK_UNSYNC of every packet in flight cannot queue a descriptor
        // more often than its send count holds
        S_US_SEND: begin
          rto_count_q <= 1'b0;
          state_q     <= S_WB;
          if (us_due_q) begin
            rs_set_q     <= win_busy;
            us_seen_q    <= 1'b1;
            us_last_q    <= now_i;
            slot_dirty_q <= 1'b1;
            state_q      <= S_RTO_NEXT;
          end
        end

        // -------------------------------------------------------------------
        // Reorder expiry: the stopped-at packet of each waiting window, one
        // rate event for them, then the timer runs on for the probe or the RTO
        S_RK_NEXT: begin
          if (rk_set_q != '0) begin
            for (int unsigned w = 0; w < NUM_WIN; w++) begin
              if (rk_next == win_e'(w)) rk_set_q[w] <= 1'b0;
            end
            rk_w_q <= rk_next;
            if (rk_nwin.rack_cnt == '0) begin
              desc_q  <= rk_nwin.out.head;
              state_q <= S_DESC_RD;
            end else begin
              desc_q  <= rk_nwin.rack_desc;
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
        S_TP_NEXT: begin
          if (rs_set_q != '0) begin
            for (int unsigned w = 0; w < NUM_WIN; w++) begin
              if (rs_next == win_e'(w)) rs_set_q[w] <= 1'b0;
            end
            desc_q <= rs_win.out.tail;
            tp_marked_q <= rs_win.retx_valid;
            tp_mark_q <= rs_win.retx_hi;
            tp_newest_q <= rs_win.next - seq_t'(1);
            tp_w_q <= rs_next;
            tp_head_q <= rs_win.out.head;
            tp_check_q   <= rs_win.rack_valid && rs_win.retx_valid &&
                            (rs_win.retx_hi == rs_win.una) &&
                            (rs_win.out.head != rs_win.out.tail);
            tp_rack_q <= rs_win.rack_sent;
            tp_head_rd_q <= 1'b0;
            state_q <= S_TP_RD;
          end else if (tp_unsent_q || (time_sub(now_i, tp_sent_q) < cfg_i.tlp_ns)) begin
            defer_q    <= 1'b1;
            defer_at_q <= time_add(tp_unsent_q ? now_i : tp_sent_q, cfg_i.tlp_ns);
            ret_q      <= S_WB;
            state_q    <= S_RTO1;
          end else begin
            rs_set_q    <= win_busy & ~win_refused;
            rto_count_q <= 1'b1;
            probe_q     <= 1'b1;
            tp_last_q   <= tp_again_q;
            state_q     <= S_RTO_NEXT;
          end
        end

        // The newest packet was sent again when the Karn mark stands at it
        S_TP_RD: begin
          if (!tp_marked_q || (tp_mark_q != tp_newest_q)) tp_again_q <= 1'b0;
          state_q <= S_TP_WAIT;
        end

        S_TP_WAIT: begin
          if (tm_rsp_valid_i && tp_head_rd_q) begin
            tp_check_q   <= !unsent_i[desc_q[AW-1:0]];
            tp_lost_at_q <= time_add(tm_sent_i, cfg_i.reorder_ns);
            state_q      <= S_TP_LOST;
          end else if (tm_rsp_valid_i) begin
            if (!tp_any_q || time_le(tp_sent_q, tm_sent_i)) tp_sent_q <= tm_sent_i;
            tp_any_q <= 1'b1;
            if (unsent_i[desc_q[AW-1:0]]) tp_unsent_q <= 1'b1;
            state_q <= S_TP_NEXT;
            if (tp_check_q) begin
              desc_q       <= tp_head_q;
              tp_head_rd_q <= 1'b1;
              state_q      <= S_TP_RD;
            end
          end
        end

        // The loss search never returns to a packet it declared lost, so a
        // head whose copy was lost again would wait for the RTO
        S_TP_LOST: begin
          for (int unsigned w = 0; w < NUM_WIN; w++) begin
            if (tp_check_q && time_le(tp_lost_at_q, tp_rack_q) && (tp_w_q == win_e'(w))) begin
              tp_lost_q[w] <= 1'b1;
            end
          end
          state_q <= S_TP_NEXT;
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
    if (rs_walk_q && lk_rsp_valid_i) rs_next_q <= lk_rsp_next_i;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign job_o           = job_q;
  assign ctx_req_valid_o = ctx_req_q;
  assign ctx_wr_valid_o  = wb_q;
  assign ctx_o           = ctx_q;
  assign slots_o         = slot_q;
  assign us_seen_o       = us_seen_q;
  assign us_last_o       = us_last_q;
  assign desc_o          = desc_q;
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
  `HRM_ASSERT(a_tm_rsp_expected, tm_rsp_valid_i |-> (state_q == S_TP_WAIT), clk_i, rst_ni)
  `HRM_ASSERT(a_defer_probe_only, defer_q |-> !probe_q && !rk_job_q, clk_i, rst_ni)
  `HRM_ASSERT(a_lost_after_head_read, (state_q == S_TP_LOST) |-> tp_head_rd_q, clk_i, rst_ni)
  `HRM_ASSERT(a_one_load, $onehot0({cpl_load_o, ref_load_o, retx_load_o, rue_load_o, tmr_arm_o,
                                    tmr_cancel_o, ctrl_load_o}), clk_i, rst_ni)

endmodule
