// =============================================================================
// hrm_ack_proc_resend.sv : windows a job resends and the walks it starts
// =============================================================================

module hrm_ack_proc_resend
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Sequencer state and the job
    input seq_state_e         state_i,
    input slow_job_t          job_i,
    input hdr_nack_t          nack_i,
    input logic               start_i,
    input logic               rk_job_i,
    input logic               rs_walk_i,
    input logic               cur_job_i,
    input logic [NUM_WIN-1:0] cur_mask_i,
    input logic               rto_count_i,
    input logic               last_i,
    input logic               tp_done_i,
    input logic               tp_defer_i,
    input logic               td_done_i,

    // Held context, the descriptor under examination and its tests
    input tx_ctx_t                               ctx_i,
    input desc_t                                 desc_i,
    input desc_static_t                          st_i,
    input desc_psn_t                             psn_i,
    input logic                                  fill_i,
    input chk_t                                  chk_i,
    input upd_t                                  upd_i,
    input logic [                      POOL-1:0] acked_i,
    input logic [NUM_WIN*$bits(slot_t)+TIME_W:0] rdata_i,

    // Job windows
    output slot_t [NUM_WIN-1:0] slots_o,
    output logic                dirty_o,
    output logic                us_seen_o,
    output time_t               us_last_o,
    output logic                us_due_o,
    output win_e                rnr_w_o,
    output logic                rnr_more_o,
    output logic                rnr_due_o,
    output logic  [        1:0] rnr_defer_o,
    output logic                rk_send_o,
    output logic  [NUM_WIN-1:0] rk_set_o,
    output win_e                rk_w_o,
    output logic                rk_sent_o,
    output logic  [NUM_WIN-1:0] rs_set_o,
    output logic                expiry_go_o,

    // Resend cursors and the hand-over to the walks
    output logic                  us_job_o,
    output logic    [NUM_WIN-1:0] cur_set_o,
    output logic                  cur_go_o,
    output logic                  tail_walk_o,
    output logic                  rnr_kept_o,
    output logic                  sched_wake_o,
    output logic                  expiry_wake_o,
    output logic                  hand_go_o,
    output logic                  hand_keep_o,
    output tx_win_t [NUM_WIN-1:0] hand_wins_o
);

  // Push-data and request windows, the two compared by RSN
  localparam int unsigned RSN_WINS = 2;

  logic refuse_go, expiry_go, timed;

  // ===========================================================================
  // Windows of the job: RNR slots, UNSYNC time, windows left to serve
  // ===========================================================================

  // A checked descriptor of a NACK refusal or an RNR expiry updates the slots
  assign refuse_go = (state_i == S_DESC_CHK) && !rk_job_i && !rs_walk_i && (job_i.kind == J_NACK) &&
                     chk_i.desc_valid && chk_i.nack_match &&
                     ((nack_i.kind == NACK_RNR) || (nack_i.kind == NACK_RESOURCE));
  assign expiry_go = (state_i == S_DESC_CHK) && !rk_job_i && !rs_walk_i &&
                     (job_i.kind != J_NACK) && (job_i.kind != J_DONE);

  // The job bound leaves out the RSN scan, the send-time read of the last
  // resend and teardown
  assign timed = !(state_i inside {S_US_SCAN, S_TD_START, S_TD_WAIT, S_EMIT, S_LAST1, S_LAST2,
                                   S_TP_GO, S_TP});

  logic [NUM_WIN-1:0] cur_set;
  logic               tail_walk;

  hrm_ack_proc_job_wins #(
      .POOL(POOL)
  ) u_wins (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .now_i         (now_i),
      .chk_i         (chk_i),
      .psn_i         (psn_i),
      .desc_i        (desc_i),
      .acked_i       (acked_i),
      .start_i       (start_i),
      .load_i        (state_i == S_SLOT),
      .rdata_i       (rdata_i),
      .refuse_i      (refuse_go),
      .refuse_slots_i(upd_i.refuse_slots),
      .expiry_i      (expiry_go),
      .expiry_slots_i(upd_i.expiry_slots),
      .clear_i       ((state_i == S_TD_WAIT) && td_done_i),
      .tail_walk_i   (tail_walk),
      .tail_wins_i   (cur_set & ~chk_i.win_refused),
      .us_check_i    (state_i == S_US_SCAN),
      .us_send_i     ((state_i == S_US_SEND) && us_due_o),
      .us_due_o      (us_due_o),
      .rnr_start_i   ((state_i == S_DISPATCH) && (job_i.kind == J_RNR) &&
                      (ctx_i.state == CONN_OPEN) && (ctx_i.gen == job_i.gen)),
      .rnr_step_i    ((state_i == S_RNR_NEXT) && rnr_more_o && !rnr_due_o),
      .rnr_defer_i   (rnr_defer_o),
      .rnr_w_o       (rnr_w_o),
      .rnr_more_o    (rnr_more_o),
      .rnr_due_o     (rnr_due_o),
      .rk_load_i     (state_i == S_RK_SET),
      .rk_waiting_i  (chk_i.win_waiting),
      .rk_take_i     ((state_i == S_RK_NEXT) && (rk_set_o != '0)),
      .rk_next_i     (chk_i.rk_next),
      .rk_check_i    ((state_i == S_DESC_CHK) && rk_job_i),
      .rk_send_o     (rk_send_o),
      .rk_set_o      (rk_set_o),
      .rk_w_o        (rk_w_o),
      .rk_sent_o     (rk_sent_o),
      .rs_load_i     ((state_i == S_TP) && tp_done_i && !tp_defer_i && !last_i),
      .rs_busy_i     (chk_i.win_busy & ~chk_i.win_refused),
      .rs_take_i     ((state_i == S_RTO_NEXT) && (rs_set_o != '0)),
      .rs_next_i     (chk_i.rs_next),
      .rs_set_o      (rs_set_o),
      .len_clear_i   ((state_i == S_IDLE) || (state_i == S_LOCK) || (state_i == S_CTX)),
      .len_count_i   (timed),
      .len_check_i   ((state_i == S_WB) && (cur_job_i || ((job_i.kind == J_NACK) &&
                                                          (nack_i.kind == NACK_UNSYNC)))),
      .slots_o       (slots_o),
      .us_seen_o     (us_seen_o),
      .us_last_o     (us_last_o),
      .dirty_o       (dirty_o)
  );

  // ===========================================================================
  // Kept packets and resend cursors
  // ===========================================================================

  // On an ordered connection the kept packet with the later RSN of the
  // push-data and request windows waits while the other window is refused,
  // so the two leave in RSN order
  always_comb begin
    for (int unsigned w = 0; w < 2; w++) begin
      rnr_defer_o[w] = ctx_i.ordered && (slots_o[w].state == SLOT_REFUSED) &&
                       (slots_o[1-w].state == SLOT_REFUSED) &&
                       seq_lt(ctx_i.kept_rsn[1-w], ctx_i.kept_rsn[w]);
    end
  end

  logic us_job;
  logic cur_go;
  logic rnr_kept;
  logic sched_wake;
  logic expiry_wake;
  logic other_walk;

  // Windows that take a cursor now. A walk under way keeps its own cursor,
  // so an RTO or NACK_OOS never sends a packet twice for it. NACK_UNSYNC
  // restarts such a walk at the base instead, because the packets it has
  // already passed may be acknowledged ones that must now go as fills.
  assign us_job  = (job_i.kind == J_NACK) && (nack_i.kind == NACK_UNSYNC);
  assign cur_set = cur_mask_i & chk_i.win_need & (~chk_i.win_resend | {NUM_WIN{us_job}});
  assign cur_go  = (cur_set != '0) && (!rto_count_i || (ctx_i.retries < cfg_i.retry_limit));
  assign tail_walk = (state_i == S_CURSOR) && cur_go;

  // The kept packet of an RNR expiry is still outstanding, and a wake is
  // due when the resend of its window starts instead
  assign rnr_kept = chk_i.desc_valid && (psn_i.psn == chk_i.rnr_slot.psn) && (psn_i.window == rnr_w_o);
  assign sched_wake = (ctx_i.sched == SCH_IDLE) || (ctx_i.sched == SCH_BLOCKED);

  // On an ordered connection a walk of the other window may wait for this
  // kept packet, and is woken as the packet leaves
  assign other_walk  = ctx_i.ordered && (rnr_w_o != WIN_PDATA) &&
                       ctx_i.win[(rnr_w_o == WIN_DATA) ? WIN_REQ : WIN_DATA].resend;
  assign expiry_wake = (!rnr_kept && chk_i.rnr_win.out.valid) || other_walk;

  // ===========================================================================
  // Hand-over to the walks
  // ===========================================================================

  // On an ordered connection a kept packet or a fill of the push-data or
  // request window is sent by the walks while one is under way or the other
  // window is refused, so it leaves in RSN order. The walk of its window
  // sends it when its cursor has not passed it, extended past it when cut
  // below it, and otherwise it takes a walk of one packet. A fill in a
  // window that is still refused extends no walk and takes none of its own.
  // Pull responses take part in no RSN comparison.
  tx_win_t hand_own;
  tx_win_t hand_other;
  seq_t    hand_cursor;
  logic    hand_ahead;
  logic    hand_covered;
  logic    hand_refused;
  logic    hand_keep;
  logic    hand_extend;
  logic    hand_new;
  logic    hand_go;

  always_comb begin
    hand_own     = ctx_i.win[WIN_DATA];
    hand_other   = ctx_i.win[WIN_REQ];
    if (psn_i.window == WIN_REQ) begin
      hand_own   = ctx_i.win[WIN_REQ];
      hand_other = ctx_i.win[WIN_DATA];
    end
    hand_cursor  = (hand_own.resend_desc == hand_own.out.head) ? hand_own.una : hand_own.resend_psn;
    hand_ahead   = !seq_lt(psn_i.psn, hand_cursor);
    hand_covered = !hand_own.resend_cut || seq_lt(psn_i.psn, hand_own.resend_end);
    hand_refused = (state_i == S_CIE_CPL) && hand_own.refused;
    hand_keep    = hand_own.resend && hand_ahead && hand_covered;
    hand_extend  = hand_own.resend && hand_ahead && !hand_covered && !hand_refused;
    hand_new     = !hand_own.resend && (hand_other.resend || hand_other.refused) && !hand_refused;
    hand_go      = ctx_i.ordered && (psn_i.window != WIN_PDATA) && (st_i.kind != DK_PULL_DATA) &&
                   (hand_keep || hand_extend || hand_new) &&
                   (((state_i == S_CIE_CPL) && fill_i) ||
                    ((state_i == S_DESC_CHK) && expiry_go && rnr_kept));
  end

  // Windows with the packet handed to a walk, on top of the RNR expiry's
  // update for a kept packet. The Karn mark is raised at once.
  tx_win_t [NUM_WIN-1:0] hand_wins;

  always_comb begin
    hand_wins = (state_i == S_CIE_CPL) ? ctx_i.win : upd_i.expiry_win;
    for (int unsigned w = 0; w < RSN_WINS; w++) begin
      if (psn_i.window == win_e'(w)) begin
        if (hand_new) begin
          hand_wins[w].resend        = 1'b1;
          hand_wins[w].resend_fill   = 1'b0;
          hand_wins[w].resend_desc   = desc_i;
          hand_wins[w].resend_psn    = psn_i.psn;
          hand_wins[w].resend_rsn    = st_i.rsn;
          hand_wins[w].resend_rsn_ok = 1'b1;
          hand_wins[w].resend_cut    = 1'b1;
          hand_wins[w].resend_end    = psn_i.psn + seq_t'(1);
        end else if (hand_extend) begin
          hand_wins[w].resend_end    = psn_i.psn + seq_t'(1);
        end
        if (!hand_wins[w].retx_valid || seq_lt(hand_wins[w].retx_hi, psn_i.psn)) begin
          hand_wins[w].retx_hi = psn_i.psn;
        end
        hand_wins[w].retx_valid = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign expiry_go_o   = expiry_go;
  assign us_job_o      = us_job;
  assign cur_set_o     = cur_set;
  assign cur_go_o      = cur_go;
  assign tail_walk_o   = tail_walk;
  assign rnr_kept_o    = rnr_kept;
  assign sched_wake_o  = sched_wake;
  assign expiry_wake_o = expiry_wake;
  assign hand_go_o     = hand_go;
  assign hand_keep_o   = hand_keep;
  assign hand_wins_o   = hand_wins;

endmodule
