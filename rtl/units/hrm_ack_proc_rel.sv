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
    output conn_t    wake_o
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int unsigned REM_W = DWIN_W + 1;
  localparam int unsigned WALKS = JOBS * NUM_WIN;
  localparam int unsigned WALK_W = (WALKS > 1) ? $clog2(WALKS) : 1;
  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  // What a walk does with the link port: release the head, apply the
  // bitmaps (mark) or look for lost packets (loss)
  typedef enum logic [1:0] {
    M_REL  = 2'd0,
    M_MARK = 2'd1,
    M_LOSS = 2'd2
  } walk_mode_e;

  typedef enum logic [2:0] {
    E_FREE = 3'd0,
    E_WAIT = 3'd1,
    E_REQ  = 3'd2,
    E_READ = 3'd3,
    E_HELD = 3'd4
  } ent_e;

  // ===========================================================================
  // Job entries
  // ===========================================================================

  ent_e state_q[JOBS];
  logic open_q[JOBS];
  conn_t conn_q[JOBS];
  tx_ctx_t [JOBS-1:0] ctx_q;
  logic pend_q[JOBS];
  ack_job_t [JOBS-1:0] pack_q;
  logic wake_q[JOBS];
  logic [NUM_WIN-1:0][REM_W-1:0] remain_q[JOBS];
  logic [NUM_WIN-1:0] busy_q[JOBS];
  logic [NUM_WIN-1:0] kind_ok_q[JOBS];
  desc_kind_e [NUM_WIN-1:0] kind_q[JOBS];
  kept_t [NUM_WIN-1:0] kept_q[JOBS];
  logic [NUM_WIN-1:0] resend_q[JOBS];
  logic [NUM_WIN-1:0] cursor_q[JOBS];  // walk passed the resend cursor

  logic [JOBS-1:0] active;  // holds or is locking its connection
  logic [JOBS-1:0] is_free;
  logic [JOBS-1:0] is_req;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      active[e]      = (state_q[e] == E_REQ) || (state_q[e] == E_READ) || (state_q[e] == E_HELD);
      is_free[e]     = (state_q[e] == E_FREE);
      is_req[e]      = (state_q[e] == E_REQ);
      held_o[e]      = active[e];
      used_o[e]      = !is_free[e];
      held_conn_o[e] = conn_q[e];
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
  // Lock requests
  // ===========================================================================

  // An entry may lock once no other entry and not the serial engine works on
  // its connection
  logic [JOBS-1:0] may_lock;
  logic [JOBS-1:0] promote;
  logic            req_any;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      may_lock[e] = (state_q[e] == E_WAIT) &&
                    !(slow_act_i && (slow_act_conn_i == conn_q[e])) &&
                    !(slow_want_i && (slow_want_conn_i == conn_q[e]));
      // An entry that gave its lock up with an ACK still to apply goes ahead
      // of the newer entry of its connection
      for (int unsigned f = 0; f < JOBS; f++) begin
        if ((f != e) && (conn_q[f] == conn_q[e]) &&
            (active[f] || ((state_q[f] == E_WAIT) && !open_q[f] && open_q[e]))) begin
          may_lock[e] = 1'b0;
        end
      end
    end
  end

  // One entry presents its request. The next one is chosen round robin in
  // the cycle the store takes it, so a lock can be requested every cycle.
  logic            req_load;
  logic [JOBS-1:0] lock_grant;

  assign req_any  = (is_req != '0);
  assign req_load = !req_any || ctx_req_ready_i;
  assign promote  = req_load ? lock_grant : '0;

  hrm_rr_arb #(
      .N(JOBS)
  ) u_lock_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (may_lock),
      .advance_i(req_load),
      .grant_o  (lock_grant)
  );

  logic [JOB_W-1:0] req_idx;
  always_comb begin
    req_idx = '0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (is_req[e]) req_idx = JOB_W'(e);
    end
  end

  assign ctx_req_valid_o = req_any;
  assign ctx_req_conn_o  = conn_q[req_idx];
  assign ctx_req_tag_o   = req_idx;

  // ===========================================================================
  // Kept packets of each connection
  // ===========================================================================

  logic                             kept_re;
  logic [NUM_WIN*$bits(kept_t)-1:0] kept_rdata;
  logic                             kept_ld_q;
  logic [                JOB_W-1:0] kept_idx_q;

  assign kept_re = ctx_req_valid_o && ctx_req_ready_i;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(NUM_WIN * $bits(kept_t))
  ) u_kept (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (kept_re),
      .raddr_i(IDX_W'(ctx_req_conn_o)),
      .rdata_o(kept_rdata),
      .we_i   (kept_we_i),
      .waddr_i(kept_waddr_i),
      .wdata_i(kept_wdata_i)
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
  logic     [  WALKS-1:0]             arm_need;
  logic     [  WALKS-1:0]             arm_first;
  logic     [  JOB_W-1:0]             arm_e;
  logic                               rack_arm_ready;
  tmr_cmd_t                           rack_arm;
  logic     [   JOBS-1:0]             rearm_q;  // a search ended the reorder wait
  logic     [   JOBS-1:0]             rearm_want;
  logic     [   JOBS-1:0]             app_hold;  // an ACK of the entry is being applied

  // The entry to apply is chosen a cycle ahead from the requests expected
  // then, so the context select comes from a register. An ACK that joins or
  // a lock that answers counts already. The entry applied now is left out,
  // and the choice is checked again when it is taken. The round-robin mask
  // moves past the entry that was applied, not past the next choice.
  logic [JOBS-1:0] app_want;
  logic [JOBS-1:0] app_pick_q;
  logic [JOBS-1:0] app_mask_q;
  logic [JOBS-1:0] app_above;
  logic [JOB_W-1:0] app_idx_q;
  logic [JOB_W-1:0] app_idx;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      app_req[e]  = (state_q[e] == E_HELD) && pend_q[e] && !scan_flight[e];
      app_want[e] = ((state_q[e] == E_HELD) || (ctx_rsp_valid_i && (ctx_rsp_tag_i == JOB_W'(e)))) &&
                    (pend_q[e] || (ack_valid_i && join_hit[e])) &&
                    !(app_go && app_pick_q[e]) && !scan_flight[e];
    end
  end

  assign app_go    = app_room && ((app_req & app_pick_q) != '0) && !(p_valid && (p_idx == app_idx_q));
  assign app_idx   = app_idx_q;
  assign app_above = app_want & app_mask_q;
  assign app_grant = (app_above != '0) ? (app_above & (~app_above + 1'b1)) :
                                         (app_want & (~app_want + 1'b1));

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

  hrm_ack_proc_apply #(
      .JOBS(JOBS)
  ) u_apply (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .now_i           (now_i),
      .go_i            (app_go),
      .idx_i           (app_idx),
      .ctx_i           (ctx_q[app_idx]),
      .ack_i           (pack_q[app_idx]),
      .kept_i          (kept_q[app_idx]),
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
      .rue_valid_o     (rue_valid_o),
      .rue_ready_i     (rue_ready_i),
      .rue_o           (rue_o),
      .tmr_valid_o     (tmr_valid_o),
      .tmr_ready_i     (tmr_ready_i),
      .tmr_o           (tmr_o),
      .rack_arm_valid_i((arm_need != '0) || (rearm_want != '0)),
      .rack_arm_ready_o(rack_arm_ready),
      .rack_arm_i      (rack_arm)
  );

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      app_hold[e] = (app_go && (app_idx == JOB_W'(e))) || (p_valid && (p_idx == JOB_W'(e))) ||
                    (q_valid && (q_idx == JOB_W'(e)));
    end
  end

  logic [1:0] wake_count;
  logic [2:0] ref_count;
  logic [2:0] cpl_count;

  // ===========================================================================
  // Walks: one per entry and window, one step granted per cycle. A walk
  // releases the advance first, then applies the bitmaps from its mark
  // cursor, then looks for lost packets from its loss cursor.
  // ===========================================================================

  // Bitmaps and reach of the last ACK applied, per entry
  ack_bm_t bm_q[JOBS];
  logic [JOBS-1:0] base_rx_q;
  logic [NUM_WIN-1:0][DWIN_W-1:0] mtgt_q[JOBS];
  logic [NUM_WIN-1:0][DWIN_W-1:0] ltgt_q[JOBS];
  logic [NUM_WIN-1:0] lstop_q[JOBS];  // loss search stopped
  logic [NUM_WIN-1:0][DWIN_W-1:0] behind_q[JOBS];
  logic [NUM_WIN-1:0] rewind_ok_q[JOBS];  // compare behind_q once
  logic evt_sent_q[JOBS];  // a lost packet had its event

  // Marks of the head and of the scan candidates, taken with their link
  // answers. Only the walk of a window marks its descriptors, and never the
  // head, so a mark taken this way stays current until the step.
  logic [NUM_WIN-1:0] hd_flag_q[JOBS];
  logic [NUM_WIN-1:0] mk_flag_q[JOBS];
  logic [NUM_WIN-1:0] ls_flag_q[JOBS];
  logic ans_flag;
  logic [WALKS-1:0] walk_flag;

  // Next descriptor of a scan, read and waiting for its step
  logic [NUM_WIN-1:0] mk_ok_q[JOBS];
  desc_t [NUM_WIN-1:0] mk_desc_q[JOBS];
  desc_kind_e [NUM_WIN-1:0] mk_kind_q[JOBS];
  logic [NUM_WIN-1:0] ls_ok_q[JOBS];
  desc_t [NUM_WIN-1:0] ls_desc_q[JOBS];
  desc_kind_e [NUM_WIN-1:0] ls_kind_q[JOBS];
  logic [NUM_WIN-1:0] ls_tm_q[JOBS];  // send time read in flight
  logic [NUM_WIN-1:0] ls_sent_ok_q[JOBS];
  time_t [NUM_WIN-1:0] ls_sent_q[JOBS];
  logic [NUM_WIN-1:0] ls_late_q[JOBS];  // sent REG_REORDER before the RACK time

  // Link answers come two cycles after the read
  logic rl_v1_q;
  logic rl_v2_q;
  logic [JOB_W-1:0] rl_e1_q;
  logic [JOB_W-1:0] rl_e2_q;
  win_e rl_w1_q;
  win_e rl_w2_q;
  logic rl_s1_q;
  logic rl_s2_q;
  walk_mode_e rl_m1_q;
  walk_mode_e rl_m2_q;
  desc_t rl_d1_q;
  desc_t rl_d2_q;

  logic ref_in_ready;
  logic cpl_in_ready;

  logic [WALKS-1:0] walk_req;
  logic [WALKS-1:0] walk_grant;
  logic walk_go;
  walk_mode_e walk_mode[WALKS];
  logic [WALKS-1:0] walk_step;  // releases, marks or passes a descriptor
  logic [WALKS-1:0] walk_rd;  // reads a link
  logic [WALKS-1:0] walk_self;  // reads the kind of the descriptor itself
  desc_t walk_desc[WALKS];  // descriptor stepped over or read
  desc_kind_e walk_kind[WALKS];
  logic [WALKS-1:0] walk_tail;
  logic [WALKS-1:0] walk_cpl;
  logic [WALKS-1:0] walk_lost;
  logic [WALKS-1:0] head_pass;  // a scan passes the head, which no bit reports
  logic [WALKS-1:0] rewind;  // the mark walk starts again from the head
  logic [WALKS-1:0] loss_stop;
  logic [WALKS-1:0] stop_want;  // the search stops at a packet not yet lost
  logic [WALKS-1:0] stop_wait;  // and waits for the reorder window
  logic [WALKS-1:0] tm_req;
  logic [WALKS-1:0] scan_left;  // bitmaps to apply or packets to examine
  logic [WALKS-1:0] scan_on_k;

  function automatic logic bit_at(logic [EACK_DATA_BM-1:0] bits, logic [DWIN_W-1:0] count);
    // Bit of the packet count places after the base, which is bit count - 1
    automatic logic [DWIN_W-1:0] i;
    i = count - 1'b1;
    return (count != '0) && (i < DWIN_W'(EACK_DATA_BM)) && bits[i[BM_IDX_W-1:0]];
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        automatic tx_win_t win;
        automatic logic answer, ans_rel, ans_mark, ans_loss;
        automatic logic held, scan_on, free_port, exempt;
        automatic logic rel_on, rel_step;
        automatic desc_t rel_head;
        automatic logic mark_on, mark_have, mark_bit, mark_cpl_d, mark_flag;
        automatic desc_t mark_desc;
        automatic desc_kind_e mark_kind;
        automatic logic loss_on, loss_have, loss_bit, loss_seen, loss_lost, loss_flag;
        automatic desc_t loss_desc;
        automatic desc_kind_e loss_kind;
        automatic logic [DWIN_W-1:0] mtgt;
        automatic logic [DWIN_W-1:0] ltgt;

        win = ctx_q[e].win[w];
        mtgt = mtgt_q[e][w];
        ltgt = ltgt_q[e][w];
        // The store answers exactly two cycles after the read, so the
        // registered read valid stands for the answer valid
        answer = rl_v2_q && (rl_e2_q == JOB_W'(e)) && (rl_w2_q == win_e'(w));
        ans_rel = answer && (rl_m2_q == M_REL);
        ans_mark = answer && (rl_m2_q == M_MARK);
        ans_loss = answer && (rl_m2_q == M_LOSS);
        held = (state_q[e] == E_HELD);
        free_port = answer || !busy_q[e][w];

        // Release
        rel_on = held && (remain_q[e][w] != '0);
        rel_head = (ans_rel && !rl_s2_q) ? rl_rsp_next_i : win.out.head;
        rel_step = ans_rel || kind_ok_q[e][w];

        // Scans wait for the release and for the application of an ACK
        scan_on = held && !rel_on && !app_hold[e];
        scan_on_k[k] = scan_on;
        exempt = win.refused || win.resend || resend_q[e][w] ||
            (kept_q[e][w].waiting && seq_le(win.una, kept_q[e][w].psn) &&
             seq_lt(kept_q[e][w].psn, win.next));

        mark_on = scan_on && !rewind_ok_q[e][w] && (win.mark_cnt < mtgt);
        rewind[k] = scan_on && rewind_ok_q[e][w] && !busy_q[e][w] &&
                    (behind_q[e][w] > win.mark_acked);
        mark_have = ans_mark || mk_ok_q[e][w];
        mark_desc = ans_mark ? rl_rsp_next_i : mk_desc_q[e][w];
        mark_kind = ans_mark ? rl_rsp_kind_i : mk_kind_q[e][w];
        mark_flag = ans_mark ? ans_flag : mk_flag_q[e][w];
        mark_bit = bit_at(bm_bits(bm_q[e], win_e'(w), 1'b0), win.mark_cnt);
        mark_cpl_d = mark_bit && !mark_flag;

        loss_on   = scan_on && !mark_on && !rewind_ok_q[e][w] && !exempt && !lstop_q[e][w] && (win.rack_cnt < ltgt);
        // A link answer steps on at once only past a packet the bitmaps
        // report, and otherwise waits a cycle, so that no request depends on
        // the answer's mark
        loss_bit  = bit_at(bm_bits(bm_q[e], win_e'(w), 1'b1), win.rack_cnt);
        loss_have = (ans_loss && loss_bit) || ls_ok_q[e][w];
        loss_desc = ans_loss ? (rl_s2_q ? win.out.head : rl_rsp_next_i) : ls_desc_q[e][w];
        loss_kind = ans_loss ? rl_rsp_kind_i : ls_kind_q[e][w];
        loss_flag = ans_loss ? ans_flag : ls_flag_q[e][w];
        loss_seen = loss_bit || (ls_ok_q[e][w] && ls_flag_q[e][w]) ||
            ((win_e'(w) == WIN_DATA) && (win.rack_cnt == '0) && base_rx_q[e]);
        loss_lost = ls_sent_ok_q[e][w] && win.rack_valid && ls_late_q[e][w];

        walk_mode[k] = M_REL;
        walk_req[k] = 1'b0;
        walk_step[k] = 1'b0;
        walk_rd[k] = 1'b0;
        walk_self[k] = 1'b0;
        walk_desc[k] = rel_head;
        walk_kind[k] = ans_rel ? rl_rsp_kind_i : kind_q[e][w];
        walk_cpl[k] = 1'b0;
        walk_lost[k] = 1'b0;
        walk_flag[k] = 1'b0;
        head_pass[k] = 1'b0;
        stop_want[k] = 1'b0;
        stop_wait[k] = 1'b0;
        tm_req[k] = 1'b0;
        scan_left[k] = (win.mark_cnt < mtgt) || rewind_ok_q[e][w] ||
                       (!exempt && !lstop_q[e][w] && (win.rack_cnt < ltgt));

        if (rel_on) begin
          // A step drops the list reference and completes a push not yet
          // completed by a bitmap; a walk without the head's kind reads it
          walk_step[k] = rel_step;
          walk_flag[k] = ans_rel ? ans_flag : hd_flag_q[e][w];
          walk_cpl[k]  = rel_step && (walk_kind[k] == DK_PUSH) && !walk_flag[k];
          walk_rd[k]   = !(rel_step && (rel_head == win.out.tail));
          walk_self[k] = !rel_step;
          walk_req[k]  = free_port && (!rel_step || (ref_in_ready && cpl_in_ready));
        end else if (mark_on) begin
          walk_mode[k] = M_MARK;
          if (win.mark_cnt == '0) begin
            head_pass[k] = !busy_q[e][w];
          end else if (mark_have) begin
            walk_step[k] = 1'b1;
            walk_flag[k] = mark_flag;
            walk_desc[k] = mark_desc;
            walk_kind[k] = mark_kind;
            walk_cpl[k]  = mark_cpl_d && (mark_kind == DK_PUSH);
            walk_rd[k]   = (win.mark_cnt + 1'b1) < mtgt;
            // Room for a completion whenever the bit is set, so that the
            // request does not wait for the answer's mark and kind
            walk_req[k]  = !mark_bit || cpl_in_ready;
          end else begin
            walk_desc[k] = win.mark_desc;
            walk_rd[k]   = 1'b1;
            walk_req[k]  = !busy_q[e][w];
          end
        end else if (loss_on) begin
          walk_mode[k] = M_LOSS;
          if (loss_have) begin
            walk_flag[k] = loss_flag;
            walk_desc[k] = loss_desc;
            walk_kind[k] = loss_kind;
            if (loss_seen || loss_lost) begin
              walk_step[k] = 1'b1;
              walk_lost[k] = !loss_seen;
              walk_rd[k]   = (win.rack_cnt + 1'b1) < ltgt;
              walk_req[k]  = loss_seen || loss_ready_i;
            end else if (ls_sent_ok_q[e][w]) begin
              stop_want[k] = 1'b1;
              // The reorder window runs only once a packet sent after the
              // last send of this one is reported received
              stop_wait[k] = win.rack_valid && !time_le(win.rack_sent, ls_sent_q[e][w]);
            end else begin
              tm_req[k] = !ls_tm_q[e][w];
            end
          end else begin
            walk_desc[k] = (win.rack_cnt == '0) ? win.out.head : win.rack_desc;
            walk_self[k] = (win.rack_cnt == '0);
            walk_rd[k]   = 1'b1;
            walk_req[k]  = !busy_q[e][w];
          end
        end
        walk_tail[k] = (walk_desc[k] == win.out.tail);
      end
    end
  end

  // A search that stops arms the reorder timer of its connection, unless it
  // runs already; the packet is lost if nothing reports it in time

  always_comb begin
    for (int unsigned k = 0; k < WALKS; k++) begin
      automatic logic waiting;
      waiting = 1'b0;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (ctx_q[k/NUM_WIN].win[w].rack_wait) waiting = 1'b1;
      end
      arm_need[k] = stop_wait[k] && !waiting;
    end
  end

  assign arm_first = arm_need & (~arm_need + 1'b1);

  // A search that passes the packet it waited at leaves the reorder timer
  // armed, and an expiry that finds no wait counts as an RTO. Once its scans
  // are done, the entry re-arms the timer for the probe or the RTO, unless a
  // later stop armed the reorder timer again.
  logic  [JOBS-1:0] tm_flight;
  logic  [JOBS-1:0] rearm_idle_q;
  logic  [JOBS-1:0] scans_idle;
  logic  [JOBS-1:0] rearm_first;
  logic  [JOBS-1:0] rearm_fire;
  logic  [JOBS-1:0] wait_end;
  logic  [JOBS-1:0] stop_armed;
  time_t [JOBS-1:0] rearm_dur_q;
  logic  [JOB_W-1:0] rearm_e;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      scans_idle[e] = !tm_flight[e];
      wait_end[e]   = 1'b0;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        automatic logic others;
        others = 1'b0;
        for (int unsigned v = 0; v < NUM_WIN; v++) begin
          if ((v != w) && ctx_q[e].win[v].rack_wait) others = 1'b1;
        end
        if (busy_q[e][w] || scan_left[k]) scans_idle[e] = 1'b0;
        if (walk_go && walk_grant[k] && walk_step[k] && (walk_mode[k] == M_LOSS) &&
            ctx_q[e].win[w].rack_wait && !others) begin
          wait_end[e] = 1'b1;
        end
      end
      rearm_want[e] = rearm_q[e] && rearm_idle_q[e] && scans_idle[e];
    end
  end

  assign rearm_first = rearm_want & (~rearm_want + 1'b1);

  always_comb begin
    arm_e   = '0;
    rearm_e = '0;
    for (int unsigned k = 0; k < WALKS; k++) begin
      if (arm_first[k]) arm_e = JOB_W'(k / NUM_WIN);
    end
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (rearm_first[e]) rearm_e = JOB_W'(e);
    end
    rack_arm       = '0;
    rack_arm.op    = TMR_ARM;
    rack_arm.kind  = TMR_RETX;
    rack_arm.index = CONN_W'(conn_q[arm_e]);
    rack_arm.gen   = ctx_q[arm_e].gen;
    rack_arm.expiry = time_add(now_i, cfg_i.reorder_ns);
    if (arm_need == '0) begin
      rack_arm.index  = CONN_W'(conn_q[rearm_e]);
      rack_arm.gen    = ctx_q[rearm_e].gen;
      rack_arm.expiry = time_add(now_i, rearm_dur_q[rearm_e]);
    end
    for (int unsigned k = 0; k < WALKS; k++) begin
      loss_stop[k] = stop_want[k] && (!arm_need[k] || (arm_first[k] && rack_arm_ready));
    end
    for (int unsigned e = 0; e < JOBS; e++) begin
      stop_armed[e] = (arm_need != '0) && rack_arm_ready && (arm_e == JOB_W'(e));
      rearm_fire[e] = (arm_need == '0) && rearm_first[e] && rack_arm_ready;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rearm_q      <= '0;
      rearm_idle_q <= '0;
    end else begin
      for (int unsigned e = 0; e < JOBS; e++) begin
        rearm_idle_q[e] <= rearm_q[e] && scans_idle[e];
        if (rearm_fire[e] || stop_armed[e] || (p_valid && p_progress && (p_idx == JOB_W'(e)))) begin
          rearm_q[e] <= 1'b0;
        end
        if (wait_end[e]) rearm_q[e] <= 1'b1;
      end
    end
  end

  // Probe when one is armed and due first, else the RTO of the backoff. The
  // time is registered, and a re-arm waits a cycle after the last step.
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      automatic logic [2*TIME_W-1:0] shifted;
      automatic time_t rto;
      shifted = {{TIME_W{1'b0}}, cfg_i.rto_min_ns} << ctx_q[e].rto_backoff;
      rto = ((shifted[2*TIME_W-1:TIME_W] != '0) || (shifted[TIME_W-1:0] > cfg_i.rto_max_ns)) ?
          cfg_i.rto_max_ns : shifted[TIME_W-1:0];
      rearm_dur_q[e] <= (ctx_q[e].tlp_armed && (cfg_i.tlp_ns < rto)) ? cfg_i.tlp_ns : rto;
    end
  end

  // Scan reads in flight hold back the next ACK of their entry
  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      tm_flight[e] = (ls_tm_q[e] != '0);
      scan_flight[e] = tm_flight[e] || rearm_q[e] ||
                       (rl_v1_q && (rl_e1_q == JOB_W'(e)) && (rl_m1_q != M_REL)) ||
                       (rl_v2_q && (rl_e2_q == JOB_W'(e)) && (rl_m2_q != M_REL));
    end
  end

  assign walk_go = (walk_req != '0);

  hrm_rr_arb #(
      .N(WALKS)
  ) u_walk_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (walk_req),
      .advance_i(walk_go),
      .grant_o  (walk_grant)
  );

  logic       [JOB_W-1:0] g_e;
  win_e                   g_w;
  walk_mode_e             g_mode;
  desc_t                  g_desc;
  desc_kind_e             g_kind;
  logic                   g_step;
  logic                   g_rd;
  logic                   g_self;
  logic                   g_cpl;
  logic                   g_lost;
  logic                   g_ack_bit;  // the step's data-acknowledged bit
  seq_t                   g_lost_psn;

  always_comb begin
    g_e    = '0;
    g_w    = WIN_DATA;
    g_mode = M_REL;
    g_desc = '0;
    g_kind = DK_PUSH;
    g_step = 1'b0;
    g_rd   = 1'b0;
    g_self = 1'b0;
    g_cpl  = 1'b0;
    g_lost = 1'b0;
    g_ack_bit  = 1'b0;
    g_lost_psn = '0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (walk_grant[e*NUM_WIN+w]) begin
          g_e    = JOB_W'(e);
          g_w    = win_e'(w);
          g_mode = walk_mode[e*NUM_WIN+w];
          g_desc = walk_desc[e*NUM_WIN+w];
          g_kind = walk_kind[e*NUM_WIN+w];
          g_step = walk_step[e*NUM_WIN+w];
          g_rd   = walk_rd[e*NUM_WIN+w];
          g_self = walk_self[e*NUM_WIN+w];
          g_cpl  = walk_cpl[e*NUM_WIN+w];
          g_lost = walk_lost[e*NUM_WIN+w];
          g_ack_bit = bit_at(bm_bits(bm_q[e], win_e'(w), 1'b0), ctx_q[e].win[w].mark_cnt);
          g_lost_psn = ctx_q[e].win[w].una + seq_t'(ctx_q[e].win[w].rack_cnt);
        end
      end
    end
  end

  logic     ref_push;
  logic     cpl_push;
  ref_msg_t ref_in;
  cpl_evt_t cpl_in;

  always_comb begin
    ref_in        = '0;
    ref_in.desc   = g_desc;
    ref_in.kind   = REF_LIST;
    ref_in.take   = 1'b0;
    cpl_in        = '0;
    cpl_in.desc   = g_desc;
    cpl_in.conn   = conn_q[g_e];
    cpl_in.status = CPL_OK;
  end

  assign ref_push      = walk_go && g_step && (g_mode == M_REL);
  assign cpl_push      = walk_go && g_cpl;
  assign rl_rd_valid_o = walk_go && g_rd;
  assign rl_rd_desc_o  = g_desc;
  assign rl_rd_self_o  = g_self;

  // A bitmap marks a descriptor data-acknowledged once
  assign mark_valid_o  = walk_go && (g_mode == M_MARK) && g_step && g_ack_bit;
  assign mark_desc_o   = g_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rl_v1_q <= 1'b0;
      rl_v2_q <= 1'b0;
    end else begin
      rl_v1_q <= rl_rd_valid_o;
      rl_v2_q <= rl_v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rl_e1_q <= g_e;
    rl_w1_q <= g_w;
    rl_s1_q <= rl_rd_self_o;
    rl_m1_q <= g_mode;
    rl_d1_q <= g_desc;
    rl_d2_q <= rl_d1_q;
    rl_e2_q <= rl_e1_q;
    rl_w2_q <= rl_w1_q;
    rl_s2_q <= rl_s1_q;
    rl_m2_q <= rl_m1_q;
  end

  hrm_fifo #(
      .DEPTH(4),
      .WIDTH($bits(ref_msg_t))
  ) u_ref_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ref_push),
      .in_ready_o (ref_in_ready),
      .in_data_i  (ref_in),
      .out_valid_o(ref_valid_o),
      .out_ready_i(ref_ready_i),
      .out_data_o (ref_o),
      .count_o    (ref_count)
  );

  hrm_fifo #(
      .DEPTH(4),
      .WIDTH($bits(cpl_evt_t))
  ) u_cpl_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_push),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (cpl_count)
  );

  assign ans_flag = acked_i[(rl_s2_q?rl_d2_q[AW-1:0] : rl_rsp_next_i[AW-1:0])];

  // ===========================================================================
  // Send times for the loss search, one read a cycle
  // ===========================================================================

  logic [ WALKS-1:0] tm_grant;
  logic              tm_fire;
  logic [WALK_W-1:0] tm_idx;
  logic              tm_v_q;
  logic [WALK_W-1:0] tm_idx_q;
  logic              tm_v2_q;
  logic [WALK_W-1:0] tm_idx2_q;

  hrm_rr_arb #(
      .N(WALKS)
  ) u_time_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (tm_req),
      .advance_i(tm_fire),
      .grant_o  (tm_grant)
  );

  always_comb begin
    tm_idx         = '0;
    time_rd_desc_o = '0;
    for (int unsigned k = 0; k < WALKS; k++) begin
      if (tm_grant[k]) begin
        tm_idx         = WALK_W'(k);
        time_rd_desc_o = ls_desc_q[k/NUM_WIN][k%NUM_WIN];
      end
    end
  end

  assign time_rd_valid_o = (tm_req != '0);
  assign tm_fire         = time_rd_valid_o && time_rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tm_v_q  <= 1'b0;
      tm_v2_q <= 1'b0;
    end else begin
      tm_v_q  <= tm_fire;
      tm_v2_q <= tm_v_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tm_fire) tm_idx_q <= tm_idx;
    tm_idx2_q <= tm_idx_q;
  end

  // ===========================================================================
  // Lost packets: sent again with retx and ack_req, first one with a rate
  // event
  // ===========================================================================

  logic loss_push;
  assign loss_push    = walk_go && g_lost;
  assign loss_valid_o = loss_push;
  assign loss_evt_o   = !evt_sent_q[g_e];

  always_comb begin
    loss_cmd_o            = '0;
    loss_cmd_o.desc       = g_desc;
    loss_cmd_o.conn       = conn_q[g_e];
    loss_cmd_o.remote_cid = ctx_q[g_e].remote_cid;
    loss_cmd_o.flow_label = ctx_q[g_e].flow_label;
    loss_cmd_o.window     = g_w;
    loss_cmd_o.psn        = g_lost_psn;
    loss_cmd_o.retx       = 1'b1;
    loss_cmd_o.ack_req    = 1'b1;
    loss_cmd_o.ordered    = ctx_q[g_e].ordered;
    case (g_kind)
      DK_PULL_REQ:  loss_cmd_o.pkt_type = PKT_PULL_REQ;
      DK_PULL_DATA: loss_cmd_o.pkt_type = PKT_PULL_DATA;
      DK_RESYNC:    loss_cmd_o.pkt_type = PKT_RESYNC;
      default:      loss_cmd_o.pkt_type = PKT_PUSH_DATA;
    endcase
  end

  // ===========================================================================
  // Write-back: lists walked, ACKs applied; a kept packet acknowledged
  // starts the resend of the rest of its window
  // ===========================================================================

  logic    [JOBS-1:0] wb_ready;
  logic               wake_in_ready;
  tx_ctx_t [JOBS-1:0] wb_ctx;
  logic    [JOBS-1:0] wb_wake;
  logic    [JOBS-1:0] walks_done;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      walks_done[e] = !tm_flight[e] && !rearm_q[e];
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        if ((remain_q[e][w] != '0) || busy_q[e][w] || scan_left[k]) begin
          walks_done[e] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      automatic logic resend_any;
      wb_ctx[e]  = ctx_q[e];
      resend_any = 1'b0;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (resend_q[e][w] && ctx_q[e].win[w].out.valid) begin
          wb_ctx[e].win[w].resend      = 1'b1;
          wb_ctx[e].win[w].resend_desc = ctx_q[e].win[w].out.head;
          wb_ctx[e].win[w].retx_valid  = 1'b1;
          wb_ctx[e].win[w].retx_hi     = ctx_q[e].win[w].next - seq_t'(1);
          resend_any                   = 1'b1;
        end else if (cursor_q[e][w]) begin
          // The cursor was released: the resend goes on from the new head
          wb_ctx[e].win[w].resend = ctx_q[e].win[w].out.valid;
          if (ctx_q[e].win[w].out.valid) wb_ctx[e].win[w].resend_desc = ctx_q[e].win[w].out.head;
        end
      end
      wb_wake[e] = wake_q[e];
      if (resend_any && ((ctx_q[e].sched == SCH_IDLE) || (ctx_q[e].sched == SCH_BLOCKED))) begin
        wb_ctx[e].sched = SCH_RING;
        wb_wake[e]      = 1'b1;
      end
      // An ACK that finds the event queues full gives the lock up and waits,
      // because the scheduler locks the connection to take a rate result
      wb_ready[e] = (state_q[e] == E_HELD) && (!pend_q[e] || !app_room) && walks_done[e] &&
                    !(p_valid && (p_idx == JOB_W'(e))) &&
                    !(q_valid && (q_idx == JOB_W'(e))) && (!wb_wake[e] || wake_in_ready);
    end
  end

  // The write leaves from a register. An entry is free once its write is
  // taken, and a new lock of the connection waits in the store until the
  // write has reached it.
  logic    wr_take;
  logic    wr_valid_q;
  conn_t   wr_conn_q;
  tx_ctx_t wr_data_q;

  logic [JOBS-1:0] wb_grant;
  logic [JOB_W-1:0] wb_idx;

  assign wr_take  = !wr_valid_q || ctx_wr_ready_i;
  assign wr_grant = wr_take ? wb_grant : '0;

  hrm_rr_arb #(
      .N(JOBS)
  ) u_wb_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wb_ready),
      .advance_i(wr_take),
      .grant_o  (wb_grant)
  );

  always_comb begin
    wb_idx = '0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (wb_grant[e]) wb_idx = JOB_W'(e);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (wr_take) begin
      wr_valid_q <= (wb_ready != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take && (wb_ready != '0)) begin
      wr_conn_q <= conn_q[wb_idx];
      wr_data_q <= wb_ctx[wb_idx];
    end
  end

  assign ctx_wr_valid_o = wr_valid_q;
  assign ctx_wr_conn_o  = wr_conn_q;
  assign ctx_wr_data_o  = wr_data_q;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(conn_t))
  ) u_wake_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i ((wr_grant != '0) && wb_wake[wb_idx]),
      .in_ready_o (wake_in_ready),
      .in_data_i  (conn_q[wb_idx]),
      .out_valid_o(wake_valid_o),
      .out_ready_i(wake_ready_i),
      .out_data_o (wake_o),
      .count_o    (wake_count)
  );

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_ld_q <= 1'b0;
      for (int unsigned e = 0; e < JOBS; e++) begin
        state_q[e]      <= E_FREE;
        open_q[e]       <= 1'b0;
        pend_q[e]       <= 1'b0;
        wake_q[e]       <= 1'b0;
        remain_q[e]     <= '0;
        busy_q[e]       <= '0;
        kind_ok_q[e]    <= '0;
        resend_q[e]     <= '0;
        cursor_q[e]     <= '0;
        mtgt_q[e]       <= '0;
        ltgt_q[e]       <= '0;
        lstop_q[e]      <= '0;
        rewind_ok_q[e]  <= '0;
        evt_sent_q[e]   <= 1'b0;
        mk_ok_q[e]      <= '0;
        ls_ok_q[e]      <= '0;
        ls_tm_q[e]      <= '0;
        ls_sent_ok_q[e] <= '0;
      end
    end else begin
      kept_ld_q <= kept_re;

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
        if (active[e] && slow_want_i && (slow_want_conn_i == conn_q[e])) open_q[e] <= 1'b0;

        if (is_req[e] && ctx_req_ready_i) state_q[e] <= E_READ;
        if (ctx_rsp_valid_i && (ctx_rsp_tag_i == JOB_W'(e))) begin
          state_q[e]      <= E_HELD;
          remain_q[e]     <= '0;
          busy_q[e]       <= '0;
          kind_ok_q[e]    <= '0;
          resend_q[e]     <= '0;
          cursor_q[e]     <= '0;
          wake_q[e]       <= 1'b0;
          mtgt_q[e]       <= '0;
          ltgt_q[e]       <= '0;
          lstop_q[e]      <= '0;
          rewind_ok_q[e]  <= '0;
          mk_ok_q[e]      <= '0;
          ls_ok_q[e]      <= '0;
          ls_sent_ok_q[e] <= '0;
        end

        if (app_go && (app_idx == JOB_W'(e))) pend_q[e] <= 1'b0;

        if (wr_grant[e]) begin
          state_q[e] <= pend_q[e] ? E_WAIT : E_FREE;
          open_q[e]  <= pend_q[e] && open_q[e];
        end
      end

      // Applied ACK: new reach, and the scans start again from their cursors
      if (p_valid) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          if (p_kept_hit[w]) resend_q[p_idx][w] <= 1'b1;
          if (p_ok[w]) begin
            mtgt_q[p_idx][w]      <= p_mark_tgt[w];
            ltgt_q[p_idx][w]      <= p_loss_tgt[w];
            behind_q[p_idx][w]    <= p_behind[w];
            rewind_ok_q[p_idx][w] <= (p_behind[w] != '0);
          end
        end
        if (p_progress && p_blocked) wake_q[p_idx] <= 1'b1;
        lstop_q[p_idx]      <= '0;
        evt_sent_q[p_idx]   <= 1'b0;
        mk_ok_q[p_idx]      <= '0;
        ls_ok_q[p_idx]      <= '0;
        ls_sent_ok_q[p_idx] <= '0;
      end
      if (loss_push) evt_sent_q[g_e] <= 1'b1;

      // Link answers, steps and send times
      for (int unsigned e = 0; e < JOBS; e++) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          automatic int unsigned k = e * NUM_WIN + w;
          automatic logic [REM_W-1:0] left;
          automatic logic answer;
          left   = remain_q[e][w];
          answer = rl_rsp_valid_i && (rl_e2_q == JOB_W'(e)) && (rl_w2_q == win_e'(w));
          if (answer) begin
            busy_q[e][w] <= 1'b0;
            case (rl_m2_q)
              M_MARK:  mk_ok_q[e][w] <= 1'b1;
              M_LOSS:  ls_ok_q[e][w] <= 1'b1;
              default: kind_ok_q[e][w] <= 1'b1;
            endcase
          end
          if (walk_go && walk_grant[k]) begin
            if (walk_step[k]) begin
              case (walk_mode[k])
                M_MARK: mk_ok_q[e][w] <= 1'b0;
                M_LOSS: begin
                  ls_ok_q[e][w]      <= 1'b0;
                  ls_sent_ok_q[e][w] <= 1'b0;
                end
                default: begin
                  left = left - 1'b1;
                  if (ctx_q[e].win[w].resend && (walk_desc[k] == ctx_q[e].win[w].resend_desc)) begin
                    cursor_q[e][w] <= 1'b1;
                  end
                  kind_ok_q[e][w] <= 1'b0;
                end
              endcase
            end
            busy_q[e][w] <= walk_rd[k];
          end
          if (scan_on_k[k] && rewind_ok_q[e][w] && !busy_q[e][w]) rewind_ok_q[e][w] <= 1'b0;
          if (loss_stop[k]) begin
            lstop_q[e][w]      <= 1'b1;
            ls_ok_q[e][w]      <= 1'b0;
            ls_sent_ok_q[e][w] <= 1'b0;
          end
          if (tm_fire && (tm_idx == WALK_W'(k))) ls_tm_q[e][w] <= 1'b1;
          if (tm_v2_q && (tm_idx2_q == WALK_W'(k))) begin
            ls_tm_q[e][w]      <= 1'b0;
            ls_sent_ok_q[e][w] <= 1'b1;
          end
          if (q_valid && (q_idx == JOB_W'(e))) left = left + REM_W'(q_adv[w]);
          remain_q[e][w] <= left;
        end
      end
    end
  end

  // Held contexts, kinds and scan candidates, without reset
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (ack_alloc && free_first[e]) begin
        conn_q[e] <= ack_i.conn;
        pack_q[e] <= ack_i;
      end
      if (ack_join && join_hit[e]) pack_q[e] <= ack_i;
      if (ctx_rsp_valid_i && (ctx_rsp_tag_i == JOB_W'(e))) ctx_q[e] <= ctx_rsp_data_i;
      if (kept_ld_q && (kept_idx_q == JOB_W'(e))) kept_q[e] <= kept_rdata;

      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        if (rl_rsp_valid_i && (rl_e2_q == JOB_W'(e)) && (rl_w2_q == win_e'(w))) begin
          case (rl_m2_q)
            M_MARK: begin
              mk_desc_q[e][w] <= rl_rsp_next_i;
              mk_kind_q[e][w] <= rl_rsp_kind_i;
              mk_flag_q[e][w] <= ans_flag;
            end
            M_LOSS: begin
              ls_desc_q[e][w] <= rl_s2_q ? ctx_q[e].win[w].out.head : rl_rsp_next_i;
              ls_kind_q[e][w] <= rl_rsp_kind_i;
              ls_flag_q[e][w] <= ans_flag;
            end
            default: begin
              kind_q[e][w]    <= rl_rsp_kind_i;
              hd_flag_q[e][w] <= ans_flag;
              if (!rl_s2_q) ctx_q[e].win[w].out.head <= rl_rsp_next_i;
            end
          endcase
        end
        if (tm_v_q && (tm_idx_q == WALK_W'(k))) ls_sent_q[e][w] <= time_rsp_data_i.sent;
        // The RACK time holds while the send time is kept, because applying
        // an ACK clears it, so the loss test is made once, a cycle after the
        // send time arrives
        if (tm_v2_q && (tm_idx2_q == WALK_W'(k))) begin
          ls_late_q[e][w] <= time_le(time_add(ls_sent_q[e][w], cfg_i.reorder_ns),
                                     ctx_q[e].win[w].rack_sent);
        end

        if (head_pass[k]) begin
          ctx_q[e].win[w].mark_cnt  <= DWIN_W'(1);
          ctx_q[e].win[w].mark_desc <= ctx_q[e].win[w].out.head;
        end
        if (rewind[k]) ctx_q[e].win[w].mark_cnt <= '0;
        if (loss_stop[k] && stop_wait[k]) ctx_q[e].win[w].rack_wait <= 1'b1;
        if (walk_go && walk_grant[k] && walk_step[k]) begin
          case (walk_mode[k])
            M_MARK: begin
              ctx_q[e].win[w].mark_cnt  <= ctx_q[e].win[w].mark_cnt + 1'b1;
              ctx_q[e].win[w].mark_desc <= walk_desc[k];
              // A new mark ends the backoff, as a base that moves does
              if (mark_valid_o && !walk_flag[k]) begin
                ctx_q[e].win[w].mark_acked <= ctx_q[e].win[w].mark_acked + 1'b1;
                ctx_q[e].rto_backoff       <= '0;
                ctx_q[e].retries           <= '0;
              end
            end
            M_LOSS: begin
              ctx_q[e].win[w].rack_cnt  <= ctx_q[e].win[w].rack_cnt + 1'b1;
              ctx_q[e].win[w].rack_desc <= walk_desc[k];
              ctx_q[e].win[w].rack_wait <= 1'b0;
              if (!walk_lost[k] && !walk_flag[k]) begin
                ctx_q[e].rto_backoff <= '0;
                ctx_q[e].retries     <= '0;
              end
              // A packet sent again raises the Karn mark of its window
              if (walk_lost[k]) begin
                ctx_q[e].win[w].retx_valid <= 1'b1;
                if (!ctx_q[e].win[w].retx_valid || seq_lt(
                        ctx_q[e].win[w].retx_hi, loss_cmd_o.psn
                    )) begin
                  ctx_q[e].win[w].retx_hi <= loss_cmd_o.psn;
                end
              end
            end
            default: begin
              ctx_q[e].win[w].out.head <= walk_desc[k];
              if (walk_tail[k]) ctx_q[e].win[w].out.valid <= 1'b0;
              if (walk_flag[k] && (ctx_q[e].win[w].mark_acked != '0)) begin
                ctx_q[e].win[w].mark_acked <= ctx_q[e].win[w].mark_acked - 1'b1;
              end
            end
          endcase
        end
      end
    end

    // Applied ACK
    if (p_valid) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (p_ok[w]) begin
          // The cursors, moved back by the advance in the first stage, hold
          // still until here because the scans of the entry wait
          ctx_q[p_idx].win[w].una      <= p_cum[w];
          ctx_q[p_idx].win[w].mark_cnt <= p_mark_cnt[w];
          ctx_q[p_idx].win[w].rack_cnt <= p_rack_cnt[w];
        end
        if (p_lapse[w]) ctx_q[p_idx].win[w].retx_valid <= 1'b0;
        // A resend to come raises the Karn mark at once, for the later ACKs
        // applied under this lock as for those after it
        if (p_raise[w]) begin
          ctx_q[p_idx].win[w].retx_valid <= 1'b1;
          ctx_q[p_idx].win[w].retx_hi    <= ctx_q[p_idx].win[w].next - seq_t'(1);
        end
        if (p_rack && (p_echo_win == win_e'(w))) begin
          ctx_q[p_idx].win[w].rack_valid <= 1'b1;
          ctx_q[p_idx].win[w].rack_sent  <= p_echo_t1;
        end
      end
      if (p_progress) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) ctx_q[p_idx].win[w].rack_wait <= 1'b0;
        ctx_q[p_idx].rto_backoff <= '0;
        ctx_q[p_idx].tlp_armed   <= p_tlp;
        ctx_q[p_idx].retries     <= '0;
        if (p_blocked) ctx_q[p_idx].sched <= SCH_RING;
      end
    end
    if (p_valid) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (p_ok[w]) begin
          if (win_e'(w) == WIN_REQ) begin
            bm_q[p_idx].req_rx <= p_bm.req_rx;
          end else if (win_e'(w) == WIN_PDATA) begin
            bm_q[p_idx].pdata_ack <= p_bm.pdata_ack;
          end else begin
            bm_q[p_idx].data_ack <= p_bm.data_ack;
            bm_q[p_idx].data_rx  <= p_bm.data_rx;
            base_rx_q[p_idx]     <= p_base_rx;
          end
        end
      end
    end
    if (kept_re) kept_idx_q <= req_idx;
  end

  logic unused_counts;
  assign unused_counts = ^{ref_count, cpl_count, wake_count, walk_kind[0]};

  assign idle_o = (is_free == '1) && !wr_valid_q && !ref_valid_o && !cpl_valid_o && !rue_valid_o &&
                  !tmr_valid_o && !wake_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_conn_o, ctx_req_tag_o
                        }, clk_i, rst_ni)
  `HRM_ASSERT(a_one_req, $onehot0(is_req), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctx_wr, ctx_wr_valid_o, ctx_wr_ready_i, {ctx_wr_conn_o, ctx_wr_data_o},
                        clk_i, rst_ni)
  `HRM_ASSERT(a_rl_answer, rl_rsp_valid_i == rl_v2_q, clk_i, rst_ni)
  `HRM_ASSERT(a_rl_range, rl_rd_valid_o |-> (32'(rl_rd_desc_o) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_time_answer, time_rsp_valid_i == tm_v_q, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, ctx_rsp_valid_i |-> (state_q[ctx_rsp_tag_i] == E_READ), clk_i, rst_ni)
  `HRM_ASSERT(
      a_tail_last,
      walk_go && g_step && (g_mode == M_REL) && walk_tail[WALK_W'(g_e)*WALK_W'(NUM_WIN)+WALK_W'(g_w)] |-> (remain_q[g_e][g_w] == REM_W'(1)),
      clk_i, rst_ni)
  `HRM_ASSERT(a_step_listed, walk_go && g_step |-> ctx_q[g_e].win[g_w].out.valid, clk_i, rst_ni)
  `HRM_ASSERT(a_ref_room, ref_push |-> ref_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_cpl_room, cpl_push |-> cpl_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_loss_room, loss_push |-> loss_ready_i, clk_i, rst_ni)
  `HRM_ASSERT(a_scan_after_release, walk_go && (g_mode != M_REL) |-> (remain_q[g_e][g_w] == '0),
              clk_i, rst_ni)
  `HRM_ASSERT(a_apply_quiet, app_go |-> !scan_flight[app_idx], clk_i, rst_ni)
  `HRM_ASSERT(a_time_read_held, time_rd_valid_o |-> ls_ok_q[32'(tm_idx)/NUM_WIN][32'(tm_idx)%NUM_WIN], clk_i,
              rst_ni)

  for (genvar w = 0; w < NUM_WIN; w++) begin : g_cursor_checks
    seq_t adv;
    assign adv = p_cum[w] - ctx_q[p_idx].win[w].una;
    `HRM_ASSERT(a_mark_cut, p_valid && p_ok[w] |-> (p_mark_cnt[w] == ((adv >= seq_t'(ctx_q[p_idx].win[w].mark_cnt)) ? '0 : ctx_q[p_idx].win[w].mark_cnt - DWIN_W'(adv))),
                clk_i, rst_ni)
    `HRM_ASSERT(a_rack_cut, p_valid && p_ok[w] |-> (p_rack_cnt[w] == ((adv >= seq_t'(ctx_q[p_idx].win[w].rack_cnt)) ? '0 : ctx_q[p_idx].win[w].rack_cnt - DWIN_W'(adv))),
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
    for (genvar w = 0; w < NUM_WIN; w++) begin : g_win
      `HRM_ASSERT(a_rack_held, ls_sent_ok_q[e][w] |-> $stable(ctx_q[e].win[w].rack_sent), clk_i,
                  rst_ni)
      `HRM_ASSERT(a_cursors_in_window,
                  (state_q[e] == E_HELD) |-> (seq_t'(ctx_q[e].win[w].mark_cnt) <= seq_off(
                      ctx_q[e].win[w].next, ctx_q[e].win[w].una
                  )) && (seq_t'(ctx_q[e].win[w].rack_cnt) <= seq_off(
                      ctx_q[e].win[w].next, ctx_q[e].win[w].una
                  )),
                  clk_i, rst_ni)
    end
  end

endmodule
