// =============================================================================
// hrm_ack_proc_apply.sv : ACK application stages and event queues
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_apply
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // ACK and held context of the entry granted
    input  logic                   go_i,
    input  logic     [  JOB_W-1:0] idx_i,
    input  tx_ctx_t                ctx_i,
    input  ack_job_t               ack_i,
    input  kept_t    [NUM_WIN-1:0] kept_i,
    input  logic     [NUM_WIN-1:0] resend_i,
    output logic                   room_o,
    output logic                   evt_idle_o,

    // Second stage: the context updates
    output logic                              p_valid_o,
    output logic    [  JOB_W-1:0]             p_idx_o,
    output seq_t    [NUM_WIN-1:0]             p_cum_o,
    output logic    [NUM_WIN-1:0]             p_ok_o,
    output logic    [NUM_WIN-1:0]             p_lapse_o,
    output logic    [NUM_WIN-1:0]             p_raise_o,
    output logic    [NUM_WIN-1:0]             p_kept_hit_o,
    output logic                              p_progress_o,
    output logic                              p_blocked_o,
    output logic                              p_tlp_o,
    output time_t                             p_retx_at_o,
    output logic    [NUM_WIN-1:0]             p_stall_o,
    output logic    [NUM_WIN-1:0][DWIN_W-1:0] p_mark_tgt_o,
    output logic    [NUM_WIN-1:0][DWIN_W-1:0] p_loss_tgt_o,
    output logic    [NUM_WIN-1:0][DWIN_W-1:0] p_behind_o,
    output logic    [NUM_WIN-1:0][DWIN_W-1:0] p_mark_cnt_o,
    output logic    [NUM_WIN-1:0][DWIN_W-1:0] p_rack_cnt_o,
    output ack_bm_t                           p_bm_o,
    output logic                              p_base_rx_o,
    output logic                              p_rack_o,
    output win_e                              p_echo_win_o,
    output time_t                             p_echo_t1_o,

    // Third stage: the counts to release
    output logic               q_valid_o,
    output logic [  JOB_W-1:0] q_idx_o,
    output seq_t [NUM_WIN-1:0] q_adv_o,

    // ACK of another generation, dropped
    output logic  stale_o,
    output logic  stale_open_o,
    output conn_t stale_conn_o,
    output gen_t  stale_gen_o,

    output logic     rue_valid_o,
    input  logic     rue_ready_i,
    output rue_evt_t rue_o,
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_o,

    // Reorder timer of a loss search that stopped, queued behind the
    // commands of the ACKs applied before it
    input  logic     rack_arm_valid_i,
    output logic     rack_arm_ready_o,
    input  tmr_cmd_t rack_arm_i
);

  localparam int unsigned EVT_DEPTH = 4;

  logic                                 p_valid_q;
  logic                                 q_valid_q;
  logic     [  JOB_W-1:0]               p_idx_q;
  ack_job_t                             p_ack_q;
  logic                                 p_open_q;
  logic                                 p_stale_q;
  logic                                 p_live_q;
  logic                                 p_blocked_q;
  gen_t                                 p_gen_q;
  seq_t     [NUM_WIN-1:0]               p_adv_q;
  seq_t     [NUM_WIN-1:0]               p_out_q;
  seq_t     [NUM_WIN-1:0]               p_kept_off_q;
  logic     [NUM_WIN-1:0]               p_in_q;
  logic     [NUM_WIN-1:0]               p_lt_cum_q;
  logic     [NUM_WIN-1:0]               p_lt_una_q;
  logic     [NUM_WIN-1:0]               p_retx_q;
  logic     [NUM_WIN-1:0]               p_kept_q;
  logic     [NUM_WIN-1:0]               p_moved_q;
  seq_t                                 p_echo_off_q;
  logic     [NUM_WIN-1:0]               p_any_q;
  logic     [NUM_WIN-1:0][BM_IDX_W-1:0] p_hi_q;
  logic     [NUM_WIN-1:0]               p_ack_any_q;
  logic     [NUM_WIN-1:0][BM_IDX_W-1:0] p_ack_hi_q;
  logic                                 p_rack_new_q;
  logic     [NUM_WIN-1:0][  DWIN_W-1:0] p_cut_q;
  logic     [NUM_WIN-1:0][  DWIN_W-1:0] p_rcut_q;
  logic                                 p_karn_q;
  logic     [NUM_WIN-1:0]               p_stalled_q;
  logic     [NUM_WIN-1:0]               p_exempt_q;
  logic                                 p_tlp_armed_q;
  time_t                                p_retx_at_q;
  logic     [        2:0]               rue_count;
  logic     [        2:0]               tmr_count;
  logic                                 rue_in_ready;
  logic                                 tmr_in_ready;

  // Room for the events of the ACKs in flight
  assign room_o = ({1'b0, rue_count} + 4'(p_valid_q) + 4'(q_valid_q) < 4'(EVT_DEPTH)) &&
                  ({1'b0, tmr_count} + 4'(p_valid_q) + 4'(q_valid_q) < 4'(EVT_DEPTH));

  // The serial engine starts a job only once these events have left, so
  // rate and timer events of one connection stay in order
  assign evt_idle_o = (rue_count == '0) && (tmr_count == '0);

  // Requests of an unordered connection are acknowledged once received
  ack_bm_t a_bm;

  always_comb begin
    a_bm         = ack_i.bm;
    a_bm.req_ack = ctx_i.ordered ? '0 : ack_i.bm.req_rx;
  end

  // Highest PSN each window's bitmaps report received, and data-acknowledged
  logic [NUM_WIN-1:0]               a_any;
  logic [NUM_WIN-1:0][BM_IDX_W-1:0] a_hi;
  logic [NUM_WIN-1:0]               a_ack_any;
  logic [NUM_WIN-1:0][BM_IDX_W-1:0] a_ack_hi;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      automatic logic [EACK_DATA_BM-1:0] rx;
      automatic logic [EACK_DATA_BM-1:0] acked;
      rx           = bm_bits(a_bm, win_e'(w), 1'b1);
      acked        = bm_bits(a_bm, win_e'(w), 1'b0);
      a_any[w]     = (rx != '0);
      a_ack_any[w] = (acked != '0);
      a_hi[w]      = bm_top(rx);
      a_ack_hi[w]  = bm_top(acked);
    end
  end

  // Offsets from the held context. A base is in range when it lies between
  // una and next, which holds for windows under half the sequence space.
  tx_ctx_t                a_ctx;
  ack_job_t               a_ack;
  tx_win_t                a_echo;
  seq_t     [NUM_WIN-1:0] a_adv;
  seq_t     [NUM_WIN-1:0] a_left;
  seq_t     [NUM_WIN-1:0] a_mark_cum;  // retx_hi - cum
  seq_t     [NUM_WIN-1:0] a_mark_una;  // retx_hi - una
  seq_t                   a_karn;
  assign a_ctx = ctx_i;
  always_comb begin
    a_ack    = ack_i;
    a_ack.bm = a_bm;
  end
  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      a_adv[w] = seq_sub(a_ack.cum[w], a_ctx.win[w].una);
      a_left[w] = seq_sub(a_ctx.win[w].next, a_ack.cum[w]);
      a_mark_cum[w] = seq_sub(a_ctx.win[w].retx_hi, a_ack.cum[w]);
      a_mark_una[w] = seq_sub(a_ctx.win[w].retx_hi, a_ctx.win[w].una);
    end
  end
  always_comb begin
    a_echo = a_ctx.win[WIN_DATA];
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (a_ack.echo_win == win_e'(w)) a_echo = a_ctx.win[w];
    end
    a_karn = seq_sub(a_ack.echo_psn, a_echo.retx_hi);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_valid_q <= 1'b0;
    end else begin
      p_valid_q <= go_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_i) begin
      p_idx_q     <= idx_i;
      p_ack_q     <= a_ack;
      p_open_q    <= (a_ctx.state == CONN_OPEN) && (a_ack.gen == a_ctx.gen);
      p_stale_q   <= (a_ack.gen != a_ctx.gen);
      p_live_q    <= (a_ctx.state == CONN_OPEN);
      p_blocked_q <= (a_ctx.sched == SCH_BLOCKED);
      p_gen_q     <= a_ctx.gen;
      p_tlp_armed_q <= a_ctx.tlp_armed;
      p_retx_at_q <= a_ctx.retx_at;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        p_adv_q[w] <= a_adv[w];
        p_out_q[w] <= seq_sub(a_ctx.win[w].next, a_ctx.win[w].una);
        p_in_q[w] <= !a_adv[w][SEQ_W-1] && !a_left[w][SEQ_W-1];
        p_kept_off_q[w] <= seq_sub(kept_i[w].psn, a_ctx.win[w].una);
        p_kept_q[w] <= kept_i[w].waiting;
        p_lt_cum_q[w] <= a_mark_cum[w][SEQ_W-1];
        p_lt_una_q[w] <= a_mark_una[w][SEQ_W-1];
        p_retx_q[w] <= a_ctx.win[w].retx_valid;
        p_stalled_q[w] <= a_ctx.win[w].stalled;
        // A resend that an earlier ACK under this lock started counts,
        // though the held context gets it only at the write-back
        p_exempt_q[w] <= a_ctx.win[w].refused || a_ctx.win[w].resend || resend_i[w];
        p_moved_q[w] <= (a_ack.cum[w] != a_ctx.win[w].una);
        // Cursors once the base has moved
        p_cut_q[w] <= (a_adv[w] >= seq_t'(a_ctx.win[w].mark_cnt)) ? '0 :
            a_ctx.win[w].mark_cnt - DWIN_W'(a_adv[w]);
        p_rcut_q[w] <= (a_adv[w] >= seq_t'(a_ctx.win[w].rack_cnt)) ? '0 :
            a_ctx.win[w].rack_cnt - DWIN_W'(a_adv[w]);
      end
      p_echo_off_q <= seq_sub(a_ack.echo_psn, a_echo.una);
      p_any_q      <= a_any;
      p_hi_q       <= a_hi;
      p_ack_any_q  <= a_ack_any;
      p_ack_hi_q   <= a_ack_hi;
      p_rack_new_q <= !a_echo.rack_valid || !time_le(a_ack.echo_t1, a_echo.rack_sent);
      p_karn_q     <= a_echo.retx_valid && ((a_ack.echo_psn == a_echo.retx_hi) || a_karn[SEQ_W-1]);
    end
  end

  // Checks: a base outside the sent range is ignored
  logic  [NUM_WIN-1:0]             c_ok;
  logic  [NUM_WIN-1:0][DWIN_W-1:0] c_mark_tgt;
  logic  [NUM_WIN-1:0][DWIN_W-1:0] c_loss_tgt;
  logic                            c_rack;
  logic  [NUM_WIN-1:0][DWIN_W-1:0] c_behind;
  logic  [NUM_WIN-1:0]             c_empty;
  logic  [NUM_WIN-1:0]             c_lapse;
  logic  [NUM_WIN-1:0]             c_kept_hit;
  logic                            c_progress;
  logic                            c_echo_out;
  time_t                           rto_first;
  time_t                           retx_first;
  logic                            tlp_first;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      c_ok[w]       = p_open_q && p_in_q[w];
      c_empty[w]    = c_ok[w] ? (p_adv_q[w] == p_out_q[w]) : (p_out_q[w] == '0);
      c_lapse[w]    = p_retx_q[w] && (c_ok[w] ? p_lt_cum_q[w] : p_lt_una_q[w]);
      c_kept_hit[w] = p_kept_q[w] && c_ok[w] && (p_kept_off_q[w] < p_adv_q[w]);
    end
    c_progress = ((c_ok & p_moved_q) != '0);
    c_echo_out = 1'b0;
    c_rack     = 1'b0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (p_ack_q.echo_win == win_e'(w)) begin
        c_echo_out = p_open_q && (p_echo_off_q < p_out_q[w]);
        c_rack     = c_ok[w] && p_rack_new_q;
      end
    end
  end

  // Packets from the new base up to the highest one data-acknowledged, for
  // the marks, and up to the highest one received, for loss detection. Bit
  // i stands for the packet i + 1 places after the base.
  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      automatic seq_t left;
      automatic seq_t reach;
      automatic seq_t ack_reach;
      left          = p_out_q[w] - p_adv_q[w];
      reach         = seq_t'(p_hi_q[w]) + seq_t'(2);
      ack_reach     = seq_t'(p_ack_hi_q[w]) + seq_t'(2);
      c_loss_tgt[w] = '0;
      c_mark_tgt[w] = '0;
      if (c_ok[w] && p_any_q[w]) c_loss_tgt[w] = DWIN_W'((reach < left) ? reach : left);
      if (c_ok[w] && p_ack_any_q[w]) begin
        c_mark_tgt[w] = DWIN_W'((ack_reach < left) ? ack_reach : left);
      end
    end
  end

  // Stalled windows: outstanding when an ACK last re-armed the timer, and
  // no base advance since. While one is left, a re-arm may bring the
  // expiry forward but never move it past retx_at, so ACKs of the other
  // windows cannot put off the probe or the RTO that the stalled one needs.
  // A push held by the target ULP at the base (base_rx) is not lost, and
  // its window does not stall. A refused or resending window does not start
  // to stall, but a later refusal or walk leaves a stall in place, because
  // the packets below a kept packet still wait for the RTO. For the same
  // reason a stalled window's RTO is never turned back into a probe, which
  // sends the newest packets alone.
  logic  [NUM_WIN-1:0] c_held;
  logic  [NUM_WIN-1:0] c_left;
  logic  [NUM_WIN-1:0] c_stuck;
  logic  [NUM_WIN-1:0] c_stall;
  logic                c_rto;
  logic                c_capped;
  time_t               c_expiry;
  time_t               c_ahead;
  time_t               c_retx_at;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      c_held[w]  = !c_empty[w] && !((win_e'(w) == WIN_DATA) && c_ok[w] && p_ack_q.base_rx);
      c_left[w]  = c_held[w] && !p_exempt_q[w];
      c_stuck[w] = p_stalled_q[w] && c_held[w] && !(c_ok[w] && p_moved_q[w]);
    end
    c_expiry  = time_add(now_i, retx_first);
    c_ahead   = time_sub(p_retx_at_q, now_i);
    c_rto     = tlp_first && !p_tlp_armed_q;
    c_capped  = (c_stuck != '0) && (c_ahead[TIME_W-1] || (c_ahead <= retx_first) || c_rto);
    c_retx_at = c_capped ? p_retx_at_q : c_expiry;
    c_stall   = (c_progress && !c_capped) ? (c_left | c_stuck) : c_stuck;
  end

  // After progress the timer runs for REG_TLP when that is set and shorter
  // than REG_RTO_MIN (capped), and for REG_RTO_MIN otherwise
  always_ff @(posedge clk_i) begin
    rto_first  <= (cfg_i.rto_min_ns > cfg_i.rto_max_ns) ? cfg_i.rto_max_ns : cfg_i.rto_min_ns;
    tlp_first  <= (cfg_i.tlp_ns != '0) && (cfg_i.tlp_ns < rto_first);
    retx_first <= tlp_first ? cfg_i.tlp_ns : rto_first;
  end

  // Third stage: counts to release and the events
  logic  [  JOB_W-1:0] q_idx_q;
  logic                q_progress_q;
  logic                q_open_q;
  logic                q_stale_q;
  logic                q_live_q;
  seq_t  [NUM_WIN-1:0] q_adv_q;
  logic                q_all_empty_q;
  logic                q_sample_q;
  time_t               q_fabric_q;
  time_t               q_expiry_q;
  time_t               q_hold_q;
  conn_t               q_conn_q;
  gen_t                q_gen_q;
  gen_t                q_pkt_gen_q;

  // Fabric delay: the round trip less the hold time, or 0
  time_t               p_rtt;
  logic  [   TIME_W:0] p_fabric_sum;
  time_t               p_fabric;

  always_comb begin
    p_rtt        = time_sub(p_ack_q.arrival, p_ack_q.echo_t1);
    p_fabric_sum = time_sum(p_rtt, ~p_ack_q.hold_ns, 1'b1);
    p_fabric     = p_fabric_sum[TIME_W] ? p_fabric_sum[TIME_W-1:0] : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_valid_q <= 1'b0;
    end else begin
      q_valid_q <= p_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (p_valid_q) begin
      q_idx_q      <= p_idx_q;
      q_progress_q <= c_progress;
      q_open_q     <= p_open_q;
      q_stale_q    <= p_stale_q;
      q_live_q     <= p_live_q;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        q_adv_q[w] <= c_ok[w] ? p_adv_q[w] : '0;
      end
      q_all_empty_q <= (c_empty == '1);
      q_sample_q    <= c_echo_out && !p_karn_q;
      q_fabric_q    <= p_fabric;
      q_expiry_q    <= c_retx_at;
      q_hold_q      <= p_ack_q.hold_ns;
      q_conn_q      <= p_ack_q.conn;
      q_gen_q       <= p_gen_q;
      q_pkt_gen_q   <= p_ack_q.gen;
    end
  end

  logic [12:0] q_acked;
  assign q_acked = 13'(q_adv_q[WIN_DATA]) + 13'(q_adv_q[WIN_PDATA]);

  logic     rue_push;
  rue_evt_t rue_in;
  logic     tmr_push;
  tmr_cmd_t tmr_in;

  // Every ACK of an open connection is a rate event, with or without a sample
  assign rue_push = q_valid_q && q_open_q;
  assign tmr_push = (q_valid_q && q_progress_q) || rack_arm_ready_o;

  // The third stage goes first and keeps room for the ACKs in flight
  assign rack_arm_ready_o = rack_arm_valid_i && !(q_valid_q && q_progress_q) &&
                            ({1'b0, tmr_count} + 4'(p_valid_q) + 4'(q_valid_q) + 4'(go_i) <
                             4'(EVT_DEPTH));

  always_comb begin
    rue_in              = '0;
    rue_in.conn         = q_conn_q;
    rue_in.kind         = RUE_ACK;
    rue_in.sample_valid = q_sample_q;
    rue_in.fabric_ns    = q_fabric_q;
    rue_in.host_ns      = q_hold_q;
    rue_in.acked        = q_acked[12] ? 12'hFFF : q_acked[11:0];
    rue_in.now          = now_i;
    tmr_in              = '0;
    tmr_in.op           = q_all_empty_q ? TMR_CANCEL : TMR_ARM;
    tmr_in.kind         = TMR_RETX;
    tmr_in.index        = CONN_W'(q_conn_q);
    tmr_in.gen          = q_gen_q;
    tmr_in.expiry       = q_all_empty_q ? '0 : q_expiry_q;
  end

  hrm_fifo #(
      .DEPTH(EVT_DEPTH),
      .WIDTH($bits(rue_evt_t))
  ) u_rue_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rue_push),
      .in_ready_o (rue_in_ready),
      .in_data_i  (rue_in),
      .out_valid_o(rue_valid_o),
      .out_ready_i(rue_ready_i),
      .out_data_o (rue_o),
      .count_o    (rue_count)
  );

  hrm_fifo #(
      .DEPTH(EVT_DEPTH),
      .WIDTH($bits(tmr_cmd_t))
  ) u_tmr_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tmr_push),
      .in_ready_o (tmr_in_ready),
      .in_data_i  ((q_valid_q && q_progress_q) ? tmr_in : rack_arm_i),
      .out_valid_o(tmr_valid_o),
      .out_ready_i(tmr_ready_i),
      .out_data_o (tmr_o),
      .count_o    (tmr_count)
  );

  // Outputs of the stages
  assign p_valid_o    = p_valid_q;
  assign p_idx_o      = p_idx_q;
  assign p_cum_o      = p_ack_q.cum;
  assign p_ok_o       = c_ok;
  assign p_lapse_o    = c_lapse;
  assign p_raise_o    = c_kept_hit & ~c_empty;
  assign p_kept_hit_o = c_kept_hit;
  assign p_progress_o = c_progress;
  assign p_blocked_o  = p_blocked_q;
  assign p_tlp_o      = c_capped ? p_tlp_armed_q : tlp_first && (c_empty != '1);
  assign p_retx_at_o  = c_retx_at;
  assign p_stall_o    = !p_open_q ? p_stalled_q : c_stall;
  // Data-acknowledged packets behind the mark cursor. More of them than are
  // marked means the cursor passed a packet before its acknowledgment.
  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      automatic logic [EACK_DATA_BM-1:0] acked;
      acked       = bm_bits(p_ack_q.bm, win_e'(w), 1'b0);
      c_behind[w] = '0;
      for (int unsigned i = 0; i < EACK_DATA_BM; i++) begin
        if ((DWIN_W'(i + 1) < p_cut_q[w]) && acked[i]) c_behind[w] = c_behind[w] + 1'b1;
      end
    end
  end

  assign p_mark_tgt_o = c_mark_tgt;
  assign p_behind_o   = c_behind;
  assign p_mark_cnt_o = p_cut_q;
  assign p_rack_cnt_o = p_rcut_q;
  assign p_loss_tgt_o = c_loss_tgt;
  assign p_bm_o       = p_ack_q.bm;
  assign p_base_rx_o  = p_ack_q.base_rx;
  assign p_rack_o     = c_rack;
  assign p_echo_win_o = p_ack_q.echo_win;
  assign p_echo_t1_o  = p_ack_q.echo_t1;
  assign q_valid_o    = q_valid_q;
  assign q_idx_o      = q_idx_q;
  assign q_adv_o      = q_adv_q;
  assign stale_o      = q_valid_q && q_stale_q;
  assign stale_open_o = q_live_q;
  assign stale_conn_o = q_conn_q;
  assign stale_gen_o  = q_pkt_gen_q;

  `HRM_ASSERT(a_rue_room, rue_push |-> rue_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_tmr_room, tmr_push |-> tmr_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_entry_two_cycles, p_valid_q && go_i |-> (idx_i != p_idx_q), clk_i, rst_ni)
  for (genvar w = 0; w < NUM_WIN; w++) begin : g_range_checks
    `HRM_ASSERT(a_in_range, p_valid_q |-> (p_in_q[w] == (p_adv_q[w] <= p_out_q[w])), clk_i, rst_ni)
  end

endmodule
