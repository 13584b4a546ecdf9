// =============================================================================
// hrm_ack_proc_tests.sv : context tests, scans and updates of the sequencer
// =============================================================================

module hrm_ack_proc_tests
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Job and its context
    input tx_ctx_t                    ctx_i,
    input conn_t                      conn_i,
    input hdr_nack_t                  nack_i,
    input desc_static_t               st_i,
    input desc_psn_t                  psn_i,
    input desc_t                      desc_i,
    input slot_t        [NUM_WIN-1:0] slots_i,

    // Windows chosen by the sequencer, then the tests and updates
    input win_e               rnr_w_i,
    input win_e               rk_w_i,
    input logic [NUM_WIN-1:0] rk_set_i,
    input logic [NUM_WIN-1:0] rs_set_i,
    input logic               rnr_kept_i,
    input logic [NUM_WIN-1:0] cur_set_i,
    input win_e               send_win_i,
    input seq_t               send_psn_i,
    output chk_t              chk_o,
    output upd_t              upd_o,

    // RSN scan of a NACK_UNSYNC
    input  logic      us_start_i,
    output logic      us_done_o,
    output logic      us_active_o,
    output desc_t     us_desc_o,
    output logic      us_static_o,
    output logic      us_link_o,
    output logic      us_take_o,
    input  logic      st_rsp_valid_i,
    input  logic      lk_rsp_valid_i,
    input  desc_t     lk_rsp_next_i,
    output ctrl_pkt_t us_ctrl_o,

    // Probe gate
    input  logic                clear_i,
    input  logic                tp_start_i,
    input  logic                tp_last_i,
    input  time_t               rto_i,
    output logic                tp_active_o,
    output logic                tp_done_o,
    output desc_t               tp_desc_o,
    output logic                tp_time_rd_o,
    input  logic                tm_rsp_valid_i,
    input  time_t               tm_sent_i,
    input  logic  [   POOL-1:0] unsent_i,
    output logic                defer_o,
    output time_t               defer_at_o,
    output logic                tp_again_o,
    output logic  [NUM_WIN-1:0] tp_lost_o,
    output desc_t               tp_lost_head_o,
    input  logic                tp_lost_take_i
);

  hrm_ack_proc_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_i        (ctx_i),
      .conn_i       (conn_i),
      .nack_i       (nack_i),
      .st_i         (st_i),
      .psn_i        (psn_i),
      .slots_i      (slots_i),
      .rnr_w_i      (rnr_w_i),
      .rk_w_i       (rk_w_i),
      .rk_set_i     (rk_set_i),
      .rs_set_i     (rs_set_i),
      .desc_valid_o (chk_o.desc_valid),
      .nack_match_o (chk_o.nack_match),
      .slot_keep_o  (chk_o.slot_keep),
      .win_busy_o   (chk_o.win_busy),
      .win_refused_o(chk_o.win_refused),
      .win_wait_o   (chk_o.win_wait),
      .win_waiting_o(chk_o.win_waiting),
      .win_resend_o (chk_o.win_resend),
      .win_need_o   (chk_o.win_need),
      .rnr_slot_o   (chk_o.rnr_slot),
      .rnr_win_o    (chk_o.rnr_win),
      .rk_win_o     (chk_o.rk_win),
      .rk_next_o    (chk_o.rk_next),
      .rk_nwin_o    (chk_o.rk_nwin),
      .rs_next_o    (chk_o.rs_next),
      .rs_win_o     (chk_o.rs_win)
  );

  // Oldest request RSN and the full RESYNC of a NACK_UNSYNC, whose reads
  // take the descriptor ports while the scan runs
  hrm_ack_proc_unsync u_unsync (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (us_start_i),
      .done_o        (us_done_o),
      .active_o      (us_active_o),
      .ctx_i         (ctx_i),
      .conn_i        (conn_i),
      .desc_o        (us_desc_o),
      .static_rd_o   (us_static_o),
      .link_rd_o     (us_link_o),
      .st_take_o     (us_take_o),
      .st_rsp_valid_i(st_rsp_valid_i),
      .st_i          (st_i),
      .lk_rsp_valid_i(lk_rsp_valid_i),
      .lk_rsp_next_i (lk_rsp_next_i),
      .ctrl_o        (us_ctrl_o)
  );

  // Send times of the newest packets for the probe gate, less the kept
  // packets at the tails of their windows
  logic [NUM_WIN-1:0] kept_tail;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      kept_tail[w] = ((slots_i[w].state == SLOT_REFUSED) || (slots_i[w].state == SLOT_WAITING)) &&
                     (slots_i[w].psn == ctx_i.win[w].next - seq_t'(1));
    end
  end

  hrm_ack_proc_probe #(
      .POOL(POOL)
  ) u_probe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .now_i         (now_i),
      .clear_i       (clear_i),
      .start_i       (tp_start_i),
      .set_i         (chk_o.win_busy & ~chk_o.win_refused),
      .kept_tail_i   (kept_tail),
      .last_i        (tp_last_i),
      .rto_i         (rto_i),
      .ctx_i         (ctx_i),
      .active_o      (tp_active_o),
      .done_o        (tp_done_o),
      .desc_o        (tp_desc_o),
      .time_rd_o     (tp_time_rd_o),
      .tm_rsp_valid_i(tm_rsp_valid_i),
      .tm_sent_i     (tm_sent_i),
      .unsent_i      (unsent_i),
      .defer_o       (defer_o),
      .defer_at_o    (defer_at_o),
      .again_o       (tp_again_o),
      .lost_o        (tp_lost_o),
      .lost_head_o   (tp_lost_head_o),
      .lost_take_i   (tp_lost_take_i)
  );

  hrm_ack_proc_upd u_upd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx_i         (ctx_i),
      .slots_i       (slots_i),
      .now_i         (now_i),
      .psn_i         (psn_i),
      .desc_i        (desc_i),
      .slot_keep_i   (chk_o.slot_keep),
      .retry_ns_i    (nack_i.retry_ns),
      .refuse_win_o  (upd_o.refuse_win),
      .refuse_slots_o(upd_o.refuse_slots),
      .rnr_w_i       (rnr_w_i),
      .rnr_kept_i    (rnr_kept_i),
      .expiry_win_o  (upd_o.expiry_win),
      .expiry_slots_o(upd_o.expiry_slots),
      .cur_set_i     (cur_set_i),
      .cursor_win_o  (upd_o.cursor_win),
      .send_win_i    (send_win_i),
      .send_psn_i    (send_psn_i),
      .sent_win_o    (upd_o.sent_win)
  );

endmodule
