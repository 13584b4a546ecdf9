// =============================================================================
// hrm_ack_proc_rel.sv : ACK job entries and release walks
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_rel
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned POOL     = 1024,
    parameter  int unsigned JOBS     = 8,
    localparam int unsigned JOB_W    = (JOBS > 1) ? $clog2(JOBS) : 1,
    localparam int unsigned IDX_W    = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // ACKs
    input  logic     ack_valid_i,
    output logic     ack_ready_o,
    input  ack_job_t ack_i,

    // Serial engine: the connection it works on and the one it waits for
    input  logic             slow_act_i,
    input  conn_t            slow_act_conn_i,
    input  logic             slow_want_i,
    input  conn_t            slow_want_conn_i,
    input  logic  [JOBS-1:0] slow_want_hit_i,
    output logic  [JOBS-1:0] held_o,
    output logic  [JOBS-1:0] used_o,
    output conn_t [JOBS-1:0] held_conn_o,
    output logic             idle_o,
    output logic             evt_idle_o,

    // tx_ctx locks, tagged with the job entry
    output logic                ctx_req_valid_o,
    input  logic                ctx_req_ready_i,
    output conn_t               ctx_req_conn_o,
    output logic    [JOB_W-1:0] ctx_req_tag_o,
    input  logic                ctx_rsp_valid_i,
    input  logic    [JOB_W-1:0] ctx_rsp_tag_i,
    input  logic    [ JOBS-1:0] ctx_rsp_hot_i,
    input  tx_ctx_t             ctx_rsp_data_i,
    output logic                ctx_wr_valid_o,
    input  logic                ctx_wr_ready_i,
    output conn_t               ctx_wr_conn_o,
    output tx_ctx_t             ctx_wr_data_o,

    // Kept packets, written by the serial engine with its slots
    input logic                kept_we_i,
    input logic  [  IDX_W-1:0] kept_waddr_i,
    input kept_t [NUM_WIN-1:0] kept_wdata_i,

    // Data-acknowledged marks of the descriptors, set here
    input  logic  [POOL-1:0] acked_i,
    input  logic  [POOL-1:0] passed_i,
    output logic             mark_valid_o,
    output desc_t            mark_desc_o,

    // Send times of the descriptors
    output logic       time_rd_valid_o,
    input  logic       time_rd_ready_i,
    output desc_t      time_rd_desc_o,
    input  logic       time_rsp_valid_i,
    input  desc_time_t time_rsp_data_i,

    // Packets declared lost
    output logic      loss_valid_o,
    input  logic      loss_ready_i,
    output retx_req_t loss_cmd_o,
    output logic      loss_evt_o,

    // Private link port of the descriptor store
    output logic       rl_rd_valid_o,
    output desc_t      rl_rd_desc_o,
    output logic       rl_rd_self_o,
    input  logic       rl_rsp_valid_i,
    input  desc_t      rl_rsp_next_i,
    input  desc_kind_e rl_rsp_kind_i,

    // Outputs
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_evt_t cpl_o,
    output logic     rue_valid_o,
    input  logic     rue_ready_i,
    output rue_evt_t rue_o,
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_o,
    output logic     wake_valid_o,
    input  logic     wake_ready_i,
    output conn_t    wake_o,

    // ACK of another generation, dropped
    output logic  stale_o,
    output logic  stale_open_o,
    output conn_t stale_conn_o,
    output gen_t  stale_gen_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned WALKS = JOBS * NUM_WIN;

  typedef enum logic [2:0] {
    E_FREE = 3'd0,
    E_WAIT = 3'd1,
    E_REQ  = 3'd2,
    E_READ = 3'd3,
    E_HELD = 3'd4
  } ent_e;

  // First request at or above the mask, else the first request
  function automatic logic [JOBS-1:0] rr_first(logic [JOBS-1:0] req, logic [JOBS-1:0] mask);
    automatic logic [JOBS-1:0] above = req & mask;
    return (above != '0) ? (above & (~above + 1'b1)) : (req & (~req + 1'b1));
  endfunction

  // ===========================================================================
  // Job entries
  // ===========================================================================

  ent_e state_q[JOBS];
  logic open_q[JOBS];
  conn_t conn_q[JOBS];
  logic pend_q[JOBS];
  ack_job_t [JOBS-1:0] pack_q;
  logic [JOBS-1:0] wake_q;
  kept_t [JOBS-1:0][NUM_WIN-1:0] kept_q;
  tx_ctx_t [JOBS-1:0] ctx;
  conn_t [JOBS-1:0] conns;
  logic [JOBS-1:0] held;
  logic [JOBS-1:0] load;

  logic [JOBS-1:0] active;  // holds or is locking its connection
  logic [JOBS-1:0] is_free;
  logic [JOBS-1:0] is_req;
  logic [JOBS-1:0] waiting;
  logic [JOBS-1:0] opened;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      active[e]      = (state_q[e] == E_REQ) || (state_q[e] == E_READ) || (state_q[e] == E_HELD);
      is_free[e]     = (state_q[e] == E_FREE);
      is_req[e]      = (state_q[e] == E_REQ);
      waiting[e]     = (state_q[e] == E_WAIT);
      opened[e]      = open_q[e];
      held_o[e]      = active[e];
      used_o[e]      = !is_free[e];
      held_conn_o[e] = conn_q[e];
      conns[e]       = conn_q[e];
      held[e]        = (state_q[e] == E_HELD);
      load[e]        = ctx_rsp_valid_i && ctx_rsp_hot_i[e];
    end
  end

  // ===========================================================================
  // Intake
  // ===========================================================================

  // An ACK joins the open entry of its connection, else takes a free entry
  logic [JOBS-1:0] join_hit;
  logic [JOBS-1:0] same_conn;
  logic [JOBS-1:0] free_first;
  logic            join_found;
  logic            slow_on_ack;
  logic            ack_join;
  logic            ack_alloc;
  logic [JOBS-1:0] wr_grant;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      same_conn[e] = !is_free[e] && (conn_q[e] == ack_i.conn);
      join_hit[e]  = same_conn[e] && open_q[e];
    end
  end

  assign free_first = is_free & (~is_free + 1'b1);
  assign join_found = (join_hit != '0);
  assign slow_on_ack = (slow_act_i && (slow_act_conn_i == ack_i.conn)) ||
                       (slow_want_i && (slow_want_conn_i == ack_i.conn));

  // A join waits while the entry's buffer is full or it is being written back
  logic join_ok;
  always_comb begin
    join_ok = 1'b0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (join_hit[e] && !pend_q[e] && !wr_grant[e]) join_ok = 1'b1;
    end
  end

  assign ack_join    = ack_valid_i && join_found && join_ok;
  assign ack_alloc   = ack_valid_i && !join_found && (free_first != '0);
  assign ack_ready_o = ack_join || ack_alloc;

  // ===========================================================================
  // Lock requests and kept packets
  // ===========================================================================

  logic [                 JOBS-1:0] may_lock;
  logic [                 JOBS-1:0] promote;
  logic                             req_load;
  logic                             kept_ld;
  logic [                JOB_W-1:0] kept_idx;
  logic [NUM_WIN*$bits(kept_t)-1:0] kept_rdata;
  logic [                 JOBS-1:0] wb_ready;
  tx_ctx_t [              JOBS-1:0] wb_ctx;
  logic [                 JOBS-1:0] wb_wake;
  logic                             wake_in_ready;

  hrm_ack_proc_lock #(
      .NUM_CONN(NUM_CONN),
      .JOBS    (JOBS)
  ) u_lock (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .waiting_i       (waiting),
      .active_i        (active),
      .open_i          (opened),
      .is_req_i        (is_req),
      .conn_i          (conns),
      .alloc_i         (ack_alloc ? free_first : '0),
      .same_conn_i     (same_conn),
      .slow_act_i      (slow_act_i),
      .slow_act_conn_i (slow_act_conn_i),
      .slow_want_i     (slow_want_i),
      .slow_want_hit_i (slow_want_hit_i),
      .may_lock_o      (may_lock),
      .req_load_o      (req_load),
      .promote_o       (promote),
      .ctx_req_valid_o (ctx_req_valid_o),
      .ctx_req_ready_i (ctx_req_ready_i),
      .ctx_req_conn_o  (ctx_req_conn_o),
      .ctx_req_tag_o   (ctx_req_tag_o),
      .kept_we_i       (kept_we_i),
      .kept_waddr_i    (kept_waddr_i),
      .kept_wdata_i    (kept_wdata_i),
      .kept_ld_o       (kept_ld),
      .kept_idx_o      (kept_idx),
      .kept_rdata_o    (kept_rdata),
      .wb_ready_i      (wb_ready),
      .wb_ctx_i        (wb_ctx),
      .wb_wake_i       (wb_wake),
      .wr_grant_o      (wr_grant),
      .ctx_wr_valid_o  (ctx_wr_valid_o),
      .ctx_wr_ready_i  (ctx_wr_ready_i),
      .ctx_wr_conn_o   (ctx_wr_conn_o),
      .ctx_wr_data_o   (ctx_wr_data_o),
      .wake_in_ready_o (wake_in_ready),
      .wake_valid_o    (wake_valid_o),
      .wake_ready_i    (wake_ready_i),
      .wake_o          (wake_o)
  );

  // ===========================================================================
  // ACK application: offsets, checks and new bases, then counts and events.
  // One ACK a cycle, but an entry waits a cycle after its own, because the
  // bases written by the second stage are read by the first stage.
  // ===========================================================================

  // Stages of the application
  logic                               p_valid;
  logic     [  JOB_W-1:0]             p_idx;
  seq_t     [NUM_WIN-1:0]             p_cum;
  logic     [NUM_WIN-1:0]             p_ok;
  logic     [NUM_WIN-1:0]             p_lapse;
  logic     [NUM_WIN-1:0]             p_raise;
  logic     [NUM_WIN-1:0]             p_kept_hit;
  logic                               p_progress;
  logic                               p_blocked;
  logic                               p_tlp;
  time_t                              p_retx_at;
  logic     [NUM_WIN-1:0]             p_stall;
  logic     [NUM_WIN-1:0][DWIN_W-1:0] p_mark_tgt;
  logic     [NUM_WIN-1:0][DWIN_W-1:0] p_loss_tgt;
  logic     [NUM_WIN-1:0][DWIN_W-1:0] p_behind;
  logic     [NUM_WIN-1:0][DWIN_W-1:0] p_mark_cnt;
  logic     [NUM_WIN-1:0][DWIN_W-1:0] p_rack_cnt;
  ack_bm_t                            p_bm;
  logic                               p_base_rx;
  logic                               p_rack;
  win_e                               p_echo_win;
  time_t                              p_echo_t1;
  logic                               q_valid;
  logic     [  JOB_W-1:0]             q_idx;
  seq_t     [NUM_WIN-1:0]             q_adv;

  logic     [   JOBS-1:0]             app_req;
  logic     [   JOBS-1:0]             app_grant;
  logic                               app_go;
  logic                               app_room;
  logic     [   JOBS-1:0]             scan_flight;  // a scan read of the entry is in flight
  logic                               rack_arm_valid;
  logic                               rack_arm_ready;
  tmr_cmd_t                           rack_arm;
  logic     [   JOBS-1:0]             app_hold;  // an ACK of the entry is being applied

  // The entry to apply is chosen a cycle ahead from the requests expected
  // then, so the context select comes from a register. An ACK that joins or
  // a lock that answers counts already. The entry applied now is left out,
  // and the choice is checked again when it is taken. The round-robin mask
  // moves past the entry that was applied, not past the next choice.
  logic     [   JOBS-1:0]             app_pick_q;
  logic     [   JOBS-1:0]             app_mask_q;
  logic     [  JOB_W-1:0]             app_idx_q;
  logic     [  JOB_W-1:0]             app_idx;

  // The lock answer arrives late in the cycle, so the choice is made both
  // with and without the answering entry and selected by the answer last
  logic [JOBS-1:0] app_base;
  logic [JOBS-1:0] app_plain;
  logic [JOBS-1:0] app_loaded;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      app_req[e]    = (state_q[e] == E_HELD) && pend_q[e] && !scan_flight[e];
      app_base[e]   = (pend_q[e] || (ack_valid_i && join_hit[e])) && !(app_go && app_pick_q[e]) &&
                      !scan_flight[e];
    end
  end

  assign app_go     = app_room && ((app_req & app_pick_q) != '0) &&
                      !(p_valid && (p_idx == app_idx_q));
  assign app_idx    = app_idx_q;
  assign app_plain  = rr_first(held & app_base, app_mask_q);
  assign app_loaded = rr_first((held | ctx_rsp_hot_i) & app_base, app_mask_q);
  assign app_grant  = ctx_rsp_valid_i ? app_loaded : app_plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      app_pick_q <= '0;
      app_mask_q <= '1;
      app_idx_q  <= '0;
    end else begin
      app_pick_q <= app_grant;
      if (app_go) app_mask_q <= ~((app_pick_q << 1) - 1'b1) & ~app_pick_q;
      for (int unsigned e = 0; e < JOBS; e++) begin
        if (app_grant[e]) app_idx_q <= JOB_W'(e);
      end
    end
  end

  // Resends started by an ACK under the lock, ahead of the write-back
  logic [JOBS-1:0][NUM_WIN-1:0] resend;

  hrm_ack_proc_apply #(
      .JOBS(JOBS)
  ) u_apply (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .now_i           (now_i),
      .go_i            (app_go),
      .idx_i           (app_idx),
      .ctx_i           (ctx[app_idx]),
      .ack_i           (pack_q[app_idx]),
      .kept_i          (kept_q[app_idx]),
      .resend_i        (resend[app_idx]),
      .room_o          (app_room),
      .evt_idle_o      (evt_idle_o),
      .p_valid_o       (p_valid),
      .p_idx_o         (p_idx),
      .p_cum_o         (p_cum),
      .p_ok_o          (p_ok),
      .p_lapse_o       (p_lapse),
      .p_raise_o       (p_raise),
      .p_kept_hit_o    (p_kept_hit),
      .p_progress_o    (p_progress),
      .p_blocked_o     (p_blocked),
      .p_tlp_o         (p_tlp),
      .p_retx_at_o     (p_retx_at),
      .p_stall_o       (p_stall),
      .p_mark_tgt_o    (p_mark_tgt),
      .p_loss_tgt_o    (p_loss_tgt),
      .p_behind_o      (p_behind),
      .p_mark_cnt_o    (p_mark_cnt),
      .p_rack_cnt_o    (p_rack_cnt),
      .p_bm_o          (p_bm),
      .p_base_rx_o     (p_base_rx),
      .p_rack_o        (p_rack),
      .p_echo_win_o    (p_echo_win),
      .p_echo_t1_o     (p_echo_t1),
      .q_valid_o       (q_valid),
      .q_idx_o         (q_idx),
      .q_adv_o         (q_adv),
      .stale_o         (stale_o),
      .stale_open_o    (stale_open_o),
      .stale_conn_o    (stale_conn_o),
      .stale_gen_o     (stale_gen_o),
      .rue_valid_o     (rue_valid_o),
      .rue_ready_i     (rue_ready_i),
      .rue_o           (rue_o),
      .tmr_valid_o     (tmr_valid_o),
      .tmr_ready_i     (tmr_ready_i),
      .tmr_o           (tmr_o),
      .rack_arm_valid_i(rack_arm_valid),
      .rack_arm_ready_o(rack_arm_ready),
      .rack_arm_i      (rack_arm)
  );

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      app_hold[e] = (app_go && (app_idx == JOB_W'(e))) || (p_valid && (p_idx == JOB_W'(e))) ||
                    (q_valid && (q_idx == JOB_W'(e)));
    end
  end

  // ===========================================================================
  // Held contexts and walks
  // ===========================================================================

  logic                                walk_go;
  logic       [WALKS-1:0]              walk_grant;
  logic       [WALKS-1:0]              walk_step;
  walk_mode_e [WALKS-1:0]              walk_mode;
  desc_t      [WALKS-1:0]              walk_desc;
  logic       [WALKS-1:0]              walk_flag;
  logic       [WALKS-1:0]              walk_lost;
  logic       [WALKS-1:0]              head_pass;
  logic       [WALKS-1:0]              rewind;
  logic       [WALKS-1:0]              stop_want;
  logic       [WALKS-1:0]              stop_wait;
  logic       [WALKS-1:0]              rel_step;
  desc_t                               rel_next;
  logic                                rel_tail;
  logic                                rel_flag;
  seq_t                                loss_psn;
  logic       [WALKS-1:0]              loss_stop;
  logic       [ JOBS-1:0]              rearm;
  logic       [ JOBS-1:0]              scans_idle;
  logic       [ JOBS-1:0]              walks_done;

  logic       [ JOBS-1:0][NUM_WIN-1:0] cursor;

  hrm_ack_proc_hold #(
      .JOBS(JOBS)
  ) u_hold (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .now_i           (now_i),
      .held_i          (held),
      .load_i          (load),
      .load_data_i     (ctx_rsp_data_i),
      .conn_i          (conns),
      .p_valid_i       (p_valid),
      .p_idx_i         (p_idx),
      .p_cum_i         (p_cum),
      .p_ok_i          (p_ok),
      .p_lapse_i       (p_lapse),
      .p_raise_i       (p_raise),
      .p_progress_i    (p_progress),
      .p_blocked_i     (p_blocked),
      .p_tlp_i         (p_tlp),
      .p_retx_at_i     (p_retx_at),
      .p_stall_i       (p_stall),
      .p_mark_cnt_i    (p_mark_cnt),
      .p_rack_cnt_i    (p_rack_cnt),
      .p_rack_i        (p_rack),
      .p_echo_win_i    (p_echo_win),
      .p_echo_t1_i     (p_echo_t1),
      .walk_go_i       (walk_go),
      .walk_grant_i    (walk_grant),
      .walk_step_i     (walk_step),
      .walk_mode_i     (walk_mode),
      .walk_desc_i     (walk_desc),
      .walk_flag_i     (walk_flag),
      .walk_lost_i     (walk_lost),
      .head_pass_i     (head_pass),
      .rewind_i        (rewind),
      .stop_want_i     (stop_want),
      .stop_wait_i     (stop_wait),
      .rel_step_i      (rel_step),
      .rel_next_i      (rel_next),
      .rel_tail_i      (rel_tail),
      .rel_flag_i      (rel_flag),
      .mark_valid_i    (mark_valid_o),
      .loss_psn_i      (loss_psn),
      .scans_idle_i    (scans_idle),
      .loss_stop_o     (loss_stop),
      .rearm_o         (rearm),
      .rack_arm_valid_o(rack_arm_valid),
      .rack_arm_ready_i(rack_arm_ready),
      .rack_arm_o      (rack_arm),
      .resend_i        (resend),
      .cursor_i        (cursor),
      .wake_i          (wake_q),
      .ctx_o           (ctx),
      .wb_ctx_o        (wb_ctx),
      .wb_wake_o       (wb_wake)
  );

  hrm_ack_proc_walk #(
      .POOL(POOL),
      .JOBS(JOBS)
  ) u_walk (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .held_i          (held),
      .load_i          (load),
      .app_hold_i      (app_hold),
      .conn_i          (conns),
      .ctx_i           (ctx),
      .kept_i          (kept_q),
      .p_valid_i       (p_valid),
      .p_idx_i         (p_idx),
      .p_ok_i          (p_ok),
      .p_kept_hit_i    (p_kept_hit),
      .p_mark_tgt_i    (p_mark_tgt),
      .p_loss_tgt_i    (p_loss_tgt),
      .p_behind_i      (p_behind),
      .p_bm_i          (p_bm),
      .p_base_rx_i     (p_base_rx),
      .q_valid_i       (q_valid),
      .q_idx_i         (q_idx),
      .q_adv_i         (q_adv),
      .loss_stop_i     (loss_stop),
      .rearm_i         (rearm),
      .walk_go_o       (walk_go),
      .walk_grant_o    (walk_grant),
      .walk_step_o     (walk_step),
      .walk_mode_o     (walk_mode),
      .walk_desc_o     (walk_desc),
      .walk_flag_o     (walk_flag),
      .walk_lost_o     (walk_lost),
      .head_pass_o     (head_pass),
      .rewind_o        (rewind),
      .stop_want_o     (stop_want),
      .stop_wait_o     (stop_wait),
      .rel_step_o      (rel_step),
      .rel_next_o      (rel_next),
      .rel_tail_o      (rel_tail),
      .rel_flag_o      (rel_flag),
      .loss_psn_o      (loss_psn),
      .scan_flight_o   (scan_flight),
      .scans_idle_o    (scans_idle),
      .walks_done_o    (walks_done),
      .resend_o        (resend),
      .cursor_o        (cursor),
      .acked_i         (acked_i),
      .passed_i        (passed_i),
      .mark_valid_o    (mark_valid_o),
      .mark_desc_o     (mark_desc_o),
      .time_rd_valid_o (time_rd_valid_o),
      .time_rd_ready_i (time_rd_ready_i),
      .time_rd_desc_o  (time_rd_desc_o),
      .time_rsp_valid_i(time_rsp_valid_i),
      .time_rsp_data_i (time_rsp_data_i),
      .loss_valid_o    (loss_valid_o),
      .loss_ready_i    (loss_ready_i),
      .loss_cmd_o      (loss_cmd_o),
      .loss_evt_o      (loss_evt_o),
      .rl_rd_valid_o   (rl_rd_valid_o),
      .rl_rd_desc_o    (rl_rd_desc_o),
      .rl_rd_self_o    (rl_rd_self_o),
      .rl_rsp_valid_i  (rl_rsp_valid_i),
      .rl_rsp_next_i   (rl_rsp_next_i),
      .rl_rsp_kind_i   (rl_rsp_kind_i),
      .ref_valid_o     (ref_valid_o),
      .ref_ready_i     (ref_ready_i),
      .ref_o           (ref_o),
      .cpl_valid_o     (cpl_valid_o),
      .cpl_ready_i     (cpl_ready_i),
      .cpl_o           (cpl_o)
  );

  // ===========================================================================
  // Write-back requests
  // ===========================================================================

  // An ACK that finds the event queues full gives the lock up and waits,
  // because the scheduler locks the connection to take a rate result
  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      wb_ready[e] = held[e] && (!pend_q[e] || !app_room) && walks_done[e] &&
                    !(p_valid && (p_idx == JOB_W'(e))) &&
                    !(q_valid && (q_idx == JOB_W'(e))) && (!wb_wake[e] || wake_in_ready);
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
      for (int unsigned e = 0; e < JOBS; e++) begin
        state_q[e] <= E_FREE;
        open_q[e]  <= 1'b0;
        pend_q[e]  <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < JOBS; e++) begin
        // Allocation and joins
        if (ack_alloc && free_first[e]) begin
          state_q[e] <= E_WAIT;
          open_q[e]  <= 1'b1;
          pend_q[e]  <= 1'b1;
          if (!slow_on_ack && (same_conn == '0) && req_load && (may_lock == '0)) begin
            state_q[e] <= E_REQ;
          end
        end
        if (ack_join && join_hit[e]) pend_q[e] <= 1'b1;
        if (promote[e]) state_q[e] <= E_REQ;

        // A waiting serial job closes the entry to further ACKs
        if (active[e] && slow_want_i && slow_want_hit_i[e]) open_q[e] <= 1'b0;

        if (is_req[e] && ctx_req_ready_i) state_q[e] <= E_READ;
        if (load[e]) begin
          state_q[e] <= E_HELD;
          wake_q[e]  <= 1'b0;
        end

        if (app_go && (app_idx == JOB_W'(e))) pend_q[e] <= 1'b0;

        if (wr_grant[e]) begin
          state_q[e] <= pend_q[e] ? E_WAIT : E_FREE;
          open_q[e]  <= pend_q[e] && open_q[e];
        end
      end

      if (p_valid && p_progress && p_blocked) wake_q[p_idx] <= 1'b1;
    end
  end

  // ACKs, connections and kept packets of the entries, without reset
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (ack_alloc && free_first[e]) begin
        conn_q[e] <= ack_i.conn;
        pack_q[e] <= ack_i;
      end
      if (ack_join && join_hit[e]) pack_q[e] <= ack_i;
      if (kept_ld && (kept_idx == JOB_W'(e))) kept_q[e] <= kept_rdata;
    end
  end

  assign idle_o = (is_free == '1) && !ctx_wr_valid_o && !ref_valid_o && !cpl_valid_o && !rue_valid_o &&
                  !tmr_valid_o && !wake_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_conn_o, ctx_req_tag_o
                        }, clk_i, rst_ni)
  `HRM_ASSERT(a_one_req, $onehot0(is_req), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctx_wr, ctx_wr_valid_o, ctx_wr_ready_i, {ctx_wr_conn_o, ctx_wr_data_o},
                        clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, ctx_rsp_valid_i |-> (state_q[ctx_rsp_tag_i] == E_READ), clk_i, rst_ni)
  `HRM_ASSERT(a_apply_quiet, app_go |-> !scan_flight[app_idx], clk_i, rst_ni)

  // A resend cursor written back always names a descriptor on its list
  for (genvar w = 0; w < NUM_WIN; w++) begin : g_wr_checks
    `HRM_ASSERT(a_cursor_listed,
                ctx_wr_valid_o && ctx_wr_data_o.win[w].resend |-> ctx_wr_data_o.win[w].out.valid,
                clk_i, rst_ni)
  end

  for (genvar e = 0; e < JOBS; e++) begin : g_entry_checks
    for (genvar f = 0; f < JOBS; f++) begin : g_pair
      if (e < f) begin : g_lt
        `HRM_ASSERT(a_one_lock, active[e] && active[f] |-> (conn_q[e] != conn_q[f]), clk_i, rst_ni)
      end
    end
    `HRM_ASSERT(a_no_serial_overlap, active[e] && slow_act_i |-> (conn_q[e] != slow_act_conn_i),
                clk_i, rst_ni)
  end

endmodule
