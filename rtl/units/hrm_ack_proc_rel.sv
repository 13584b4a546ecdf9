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
  // Lock requests, one entry at a time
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

  assign req_any = (is_req != '0);
  assign promote = req_any ? '0 : (may_lock & (~may_lock + 1'b1));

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
  // One ACK every two cycles, so the bases written by the second stage are
  // read by the first stage of the next ACK.
  // ===========================================================================

  // Stages of the application
  logic               p_valid;
  logic [  JOB_W-1:0] p_idx;
  seq_t [NUM_WIN-1:0] p_cum;
  logic [NUM_WIN-1:0] p_ok;
  logic [NUM_WIN-1:0] p_lapse;
  logic [NUM_WIN-1:0] p_raise;
  logic [NUM_WIN-1:0] p_kept_hit;
  logic               p_progress;
  logic               p_blocked;
  logic               p_tlp;
  logic               q_valid;
  logic [  JOB_W-1:0] q_idx;
  seq_t [NUM_WIN-1:0] q_adv;

  logic [   JOBS-1:0] app_req;
  logic [   JOBS-1:0] app_grant;
  logic               app_go;
  logic               app_room;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      app_req[e] = (state_q[e] == E_HELD) && pend_q[e];
    end
  end

  assign app_go = !p_valid && app_room && (app_req != '0);

  hrm_rr_arb #(
      .N(JOBS)
  ) u_app_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (app_req),
      .advance_i(app_go),
      .grant_o  (app_grant)
  );

  logic [JOB_W-1:0] app_idx;
  always_comb begin
    app_idx = '0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (app_grant[e]) app_idx = JOB_W'(e);
    end
  end

  hrm_ack_proc_apply #(
      .JOBS(JOBS)
  ) u_apply (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .now_i       (now_i),
      .go_i        (app_go),
      .idx_i       (app_idx),
      .ctx_i       (ctx_q[app_idx]),
      .ack_i       (pack_q[app_idx]),
      .kept_i      (kept_q[app_idx]),
      .room_o      (app_room),
      .evt_idle_o  (evt_idle_o),
      .p_valid_o   (p_valid),
      .p_idx_o     (p_idx),
      .p_cum_o     (p_cum),
      .p_ok_o      (p_ok),
      .p_lapse_o   (p_lapse),
      .p_raise_o   (p_raise),
      .p_kept_hit_o(p_kept_hit),
      .p_progress_o(p_progress),
      .p_blocked_o (p_blocked),
      .p_tlp_o     (p_tlp),
      .q_valid_o   (q_valid),
      .q_idx_o     (q_idx),
      .q_adv_o     (q_adv),
      .rue_valid_o (rue_valid_o),
      .rue_ready_i (rue_ready_i),
      .rue_o       (rue_o),
      .tmr_valid_o (tmr_valid_o),
      .tmr_ready_i (tmr_ready_i),
      .tmr_o       (tmr_o)
  );

  logic       [      1:0] wake_count;
  logic       [      2:0] ref_count;
  logic       [      2:0] cpl_count;

  // ===========================================================================
  // Release walks: one per entry and window, one step granted per cycle
  // ===========================================================================

  // Link answers come two cycles after the read
  logic                   rl_v1_q;
  logic                   rl_v2_q;
  logic       [JOB_W-1:0] rl_e1_q;
  logic       [JOB_W-1:0] rl_e2_q;
  win_e                   rl_w1_q;
  win_e                   rl_w2_q;
  logic                   rl_s1_q;
  logic                   rl_s2_q;

  logic                   ref_in_ready;
  logic                   cpl_in_ready;

  logic       [WALKS-1:0] walk_req;
  logic       [WALKS-1:0] walk_grant;
  logic                   walk_go;
  logic       [WALKS-1:0] walk_step;  // releases its head, else reads its kind
  logic       [WALKS-1:0] walk_tail;
  desc_t                  walk_head                                            [WALKS];
  desc_kind_e             walk_kind                                            [WALKS];

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        automatic logic answer;
        answer = rl_rsp_valid_i && (rl_e2_q == JOB_W'(e)) && (rl_w2_q == win_e'(w));
        walk_head[k] = (answer && !rl_s2_q) ? rl_rsp_next_i : ctx_q[e].win[w].out.head;
        walk_kind[k] = answer ? rl_rsp_kind_i : kind_q[e][w];
        walk_step[k] = answer || kind_ok_q[e][w];
        walk_tail[k] = (walk_head[k] == ctx_q[e].win[w].out.tail);
        walk_req[k]  = (state_q[e] == E_HELD) && (remain_q[e][w] != '0) &&
                       (answer || !busy_q[e][w]) &&
                       (!walk_step[k] || (ref_in_ready && cpl_in_ready));
      end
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
  desc_t                  g_head;
  desc_kind_e             g_kind;
  logic                   g_step;
  logic                   g_tail;

  always_comb begin
    g_e    = '0;
    g_w    = WIN_DATA;
    g_head = '0;
    g_kind = DK_PUSH;
    g_step = 1'b0;
    g_tail = 1'b0;
    for (int unsigned e = 0; e < JOBS; e++) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (walk_grant[e*NUM_WIN+w]) begin
          g_e    = JOB_W'(e);
          g_w    = win_e'(w);
          g_head = walk_head[e*NUM_WIN+w];
          g_kind = walk_kind[e*NUM_WIN+w];
          g_step = walk_step[e*NUM_WIN+w];
          g_tail = walk_tail[e*NUM_WIN+w];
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
    ref_in.desc   = g_head;
    ref_in.kind   = REF_LIST;
    ref_in.take   = 1'b0;
    cpl_in        = '0;
    cpl_in.desc   = g_head;
    cpl_in.conn   = conn_q[g_e];
    cpl_in.status = CPL_OK;
  end

  assign ref_push      = walk_go && g_step;
  assign cpl_push      = walk_go && g_step && (g_kind == DK_PUSH);
  assign rl_rd_valid_o = walk_go && !(g_step && g_tail);
  assign rl_rd_desc_o  = g_head;
  assign rl_rd_self_o  = !g_step;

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
    rl_e2_q <= rl_e1_q;
    rl_w2_q <= rl_w1_q;
    rl_s2_q <= rl_s1_q;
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

  // ===========================================================================
  // Write-back: lists walked, ACKs applied; a kept packet acknowledged
  // starts the resend of the rest of its window
  // ===========================================================================

  logic    [JOBS-1:0] wb_ready;
  logic               wake_in_ready;
  tx_ctx_t [JOBS-1:0] wb_ctx;
  logic    [JOBS-1:0] wb_wake;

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
      wb_ready[e] = (state_q[e] == E_HELD) && (!pend_q[e] || !app_room) &&
                    (remain_q[e] == '0) && (busy_q[e] == '0) &&
                    !(p_valid && (p_idx == JOB_W'(e))) &&
                    !(q_valid && (q_idx == JOB_W'(e))) && (!wb_wake[e] || wake_in_ready);
    end
  end

  assign wr_grant = ctx_wr_ready_i ? (wb_ready & (~wb_ready + 1'b1)) : '0;

  logic [JOB_W-1:0] wb_idx;
  always_comb begin
    wb_idx = '0;
    for (int e = JOBS - 1; e >= 0; e--) begin
      if (wb_ready[e]) wb_idx = JOB_W'(e);
    end
  end

  assign ctx_wr_valid_o = (wb_ready != '0);
  assign ctx_wr_conn_o  = conn_q[wb_idx];
  assign ctx_wr_data_o  = wb_ctx[wb_idx];

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(conn_t))
  ) u_wake_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_wr_valid_o && ctx_wr_ready_i && wb_wake[wb_idx]),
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
        state_q[e]   <= E_FREE;
        open_q[e]    <= 1'b0;
        pend_q[e]    <= 1'b0;
        wake_q[e]    <= 1'b0;
        remain_q[e]  <= '0;
        busy_q[e]    <= '0;
        kind_ok_q[e] <= '0;
        resend_q[e]  <= '0;
        cursor_q[e]  <= '0;
      end
    end else begin
      kept_ld_q <= kept_re;

      for (int unsigned e = 0; e < JOBS; e++) begin
        // Allocation and joins
        if (ack_alloc && free_first[e]) begin
          state_q[e] <= E_WAIT;
          open_q[e]  <= 1'b1;
          pend_q[e]  <= 1'b1;
          if (!slow_on_ack && (same_conn == '0) && !req_any && (may_lock == '0)) begin
            state_q[e] <= E_REQ;
          end
        end
        if (ack_join && join_hit[e]) pend_q[e] <= 1'b1;
        if (promote[e]) state_q[e] <= E_REQ;

        // A waiting serial job closes the entry to further ACKs
        if (active[e] && slow_want_i && (slow_want_conn_i == conn_q[e])) open_q[e] <= 1'b0;

        if (is_req[e] && ctx_req_ready_i) state_q[e] <= E_READ;
        if (ctx_rsp_valid_i && (ctx_rsp_tag_i == JOB_W'(e))) begin
          state_q[e]   <= E_HELD;
          remain_q[e]  <= '0;
          busy_q[e]    <= '0;
          kind_ok_q[e] <= '0;
          resend_q[e]  <= '0;
          cursor_q[e]  <= '0;
          wake_q[e]    <= 1'b0;
        end

        if (app_go && (app_idx == JOB_W'(e))) pend_q[e] <= 1'b0;

        if (wr_grant[e]) begin
          state_q[e] <= pend_q[e] ? E_WAIT : E_FREE;
          open_q[e]  <= pend_q[e] && open_q[e];
        end
      end

      // Applied ACK
      if (p_valid) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          if (p_kept_hit[w]) resend_q[p_idx][w] <= 1'b1;
        end
        if (p_progress && p_blocked) wake_q[p_idx] <= 1'b1;
      end

      // Link answers and steps
      for (int unsigned e = 0; e < JOBS; e++) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          automatic int unsigned k = e * NUM_WIN + w;
          automatic logic [REM_W-1:0] left;
          left = remain_q[e][w];
          if (rl_rsp_valid_i && (rl_e2_q == JOB_W'(e)) && (rl_w2_q == win_e'(w))) begin
            busy_q[e][w]    <= 1'b0;
            kind_ok_q[e][w] <= 1'b1;
          end
          if (walk_go && walk_grant[k]) begin
            if (walk_step[k]) begin
              left = left - 1'b1;
              if (ctx_q[e].win[w].resend && (walk_head[k] == ctx_q[e].win[w].resend_desc)) begin
                cursor_q[e][w] <= 1'b1;
              end
              kind_ok_q[e][w] <= 1'b0;
              busy_q[e][w]    <= !g_tail;
            end else begin
              busy_q[e][w] <= 1'b1;
            end
          end
          if (q_valid && (q_idx == JOB_W'(e))) left = left + REM_W'(q_adv[w]);
          remain_q[e][w] <= left;
        end
      end
    end
  end

  // Held contexts and their kinds, without reset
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
          kind_q[e][w] <= rl_rsp_kind_i;
          if (!rl_s2_q) ctx_q[e].win[w].out.head <= rl_rsp_next_i;
        end
        if (walk_go && walk_grant[k] && walk_step[k]) begin
          ctx_q[e].win[w].out.head <= walk_head[k];
          if (g_tail) ctx_q[e].win[w].out.valid <= 1'b0;
        end
      end
    end

    // Applied ACK
    if (p_valid) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (p_ok[w]) ctx_q[p_idx].win[w].una <= p_cum[w];
        if (p_lapse[w]) ctx_q[p_idx].win[w].retx_valid <= 1'b0;
        // A resend to come raises the Karn mark at once, for the later ACKs
        // applied under this lock as for those after it
        if (p_raise[w]) begin
          ctx_q[p_idx].win[w].retx_valid <= 1'b1;
          ctx_q[p_idx].win[w].retx_hi    <= ctx_q[p_idx].win[w].next - seq_t'(1);
        end
      end
      if (p_progress) begin
        ctx_q[p_idx].rto_backoff <= '0;
        ctx_q[p_idx].tlp_armed   <= p_tlp;
        ctx_q[p_idx].retries     <= '0;
        if (p_blocked) ctx_q[p_idx].sched <= SCH_RING;
      end
    end
    if (kept_re) kept_idx_q <= req_idx;
  end

  logic unused_counts;
  assign unused_counts = ^{ref_count, cpl_count, wake_count};

  assign idle_o = (is_free == '1) && !ref_valid_o && !cpl_valid_o && !rue_valid_o &&
                  !tmr_valid_o && !wake_valid_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_conn_o, ctx_req_tag_o
                        }, clk_i, rst_ni)
  `HRM_ASSERT(a_one_req, $onehot0(is_req), clk_i, rst_ni)
  `HRM_ASSERT(a_rl_answer, rl_rsp_valid_i == rl_v2_q, clk_i, rst_ni)
  `HRM_ASSERT(a_rl_range, rl_rd_valid_o |-> (32'(rl_rd_desc_o) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, ctx_rsp_valid_i |-> (state_q[ctx_rsp_tag_i] == E_READ), clk_i, rst_ni)
  `HRM_ASSERT(a_tail_last, walk_go && g_step && g_tail |-> (remain_q[g_e][g_w] == REM_W'(1)),
              clk_i, rst_ni)
  `HRM_ASSERT(a_step_listed, walk_go && g_step |-> ctx_q[g_e].win[g_w].out.valid, clk_i, rst_ni)
  `HRM_ASSERT(a_ref_room, ref_push |-> ref_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_cpl_room, cpl_push |-> cpl_in_ready, clk_i, rst_ni)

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
