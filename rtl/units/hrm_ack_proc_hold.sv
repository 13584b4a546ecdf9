// =============================================================================
// hrm_ack_proc_hold.sv : held contexts of the job entries and timer re-arm
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_hold
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1,
    localparam int unsigned WALKS = JOBS * NUM_WIN
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Lock answers
    input logic    [JOBS-1:0] held_i,
    input logic    [JOBS-1:0] load_i,
    input tx_ctx_t            load_data_i,
    input conn_t   [JOBS-1:0] conn_i,

    // Applied ACK
    input logic                            p_valid_i,
    input logic  [  JOB_W-1:0]             p_idx_i,
    input seq_t  [NUM_WIN-1:0]             p_cum_i,
    input logic  [NUM_WIN-1:0]             p_ok_i,
    input logic  [NUM_WIN-1:0]             p_lapse_i,
    input logic  [NUM_WIN-1:0]             p_raise_i,
    input logic                            p_progress_i,
    input logic                            p_blocked_i,
    input logic                            p_tlp_i,
    input time_t                           p_retx_at_i,
    input logic  [NUM_WIN-1:0]             p_stall_i,
    input logic  [NUM_WIN-1:0][DWIN_W-1:0] p_mark_cnt_i,
    input logic  [NUM_WIN-1:0][DWIN_W-1:0] p_rack_cnt_i,
    input logic                            p_rack_i,
    input win_e                            p_echo_win_i,
    input time_t                           p_echo_t1_i,

    // Walk steps
    input logic                   walk_go_i,
    input logic       [WALKS-1:0] walk_grant_i,
    input logic       [WALKS-1:0] walk_step_i,
    input walk_mode_e [WALKS-1:0] walk_mode_i,
    input desc_t      [WALKS-1:0] walk_desc_i,
    input logic       [WALKS-1:0] walk_flag_i,
    input logic       [WALKS-1:0] walk_lost_i,
    input logic       [WALKS-1:0] head_pass_i,
    input logic       [WALKS-1:0] rewind_i,
    input logic       [WALKS-1:0] stop_want_i,
    input logic       [WALKS-1:0] stop_wait_i,
    input logic       [WALKS-1:0] rel_step_i,
    input desc_t                  rel_next_i,
    input logic                   rel_tail_i,
    input logic                   rel_flag_i,
    input logic                   mark_valid_i,
    input seq_t                   loss_psn_i,
    input logic       [ JOBS-1:0] scans_idle_i,

    // Reorder timer and re-arm
    output logic     [WALKS-1:0] loss_stop_o,
    output logic     [ JOBS-1:0] rearm_o,
    output logic                 rack_arm_valid_o,
    input  logic                 rack_arm_ready_i,
    output tmr_cmd_t             rack_arm_o,

    // Contexts, and the images written back
    input  logic    [JOBS-1:0][NUM_WIN-1:0] resend_i,
    input  logic    [JOBS-1:0][NUM_WIN-1:0] cursor_i,
    input  logic    [JOBS-1:0]              wake_i,
    output tx_ctx_t [JOBS-1:0]              ctx_o,
    output tx_ctx_t [JOBS-1:0]              wb_ctx_o,
    output logic    [JOBS-1:0]              wb_wake_o
);

  tx_ctx_t [JOBS-1:0] ctx_q;
  logic [WALKS-1:0] arm_need;
  logic [WALKS-1:0] arm_first;
  logic [JOB_W-1:0] arm_e;
  logic [JOBS-1:0] rearm_q;
  logic [JOBS-1:0] rearm_want;
  logic [JOBS-1:0] rearm_fire;
  time_t           rearm_at;

  assign ctx_o            = ctx_q;
  assign rearm_o          = rearm_q;
  assign rack_arm_valid_o = (arm_need != '0) || (rearm_want != '0);

  // ===========================================================================
  // Held contexts
  // ===========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      if (load_i[e]) ctx_q[e] <= load_data_i;
      if (rearm_fire[e]) ctx_q[e].retx_at <= rearm_at;

      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        // Release of the head, at its link answer
        if (rel_step_i[k]) begin
          if (rel_tail_i) ctx_q[e].win[w].out.valid <= 1'b0;
          else ctx_q[e].win[w].out.head <= rel_next_i;
          if (rel_flag_i && (ctx_q[e].win[w].mark_acked != '0)) begin
            ctx_q[e].win[w].mark_acked <= ctx_q[e].win[w].mark_acked - 1'b1;
          end
        end
        if (head_pass_i[k]) begin
          ctx_q[e].win[w].mark_cnt  <= DWIN_W'(1);
          ctx_q[e].win[w].mark_desc <= ctx_q[e].win[w].out.head;
        end
        if (rewind_i[k]) ctx_q[e].win[w].mark_cnt <= '0;
        if (loss_stop_o[k] && stop_wait_i[k]) ctx_q[e].win[w].rack_wait <= 1'b1;
        if (walk_go_i && walk_grant_i[k] && walk_step_i[k]) begin
          case (walk_mode_i[k])
            M_MARK: begin
              ctx_q[e].win[w].mark_cnt  <= ctx_q[e].win[w].mark_cnt + 1'b1;
              ctx_q[e].win[w].mark_desc <= walk_desc_i[k];
              // A new mark ends the backoff, as a base that moves does
              if (mark_valid_i && !walk_flag_i[k]) begin
                ctx_q[e].win[w].mark_acked <= ctx_q[e].win[w].mark_acked + 1'b1;
                ctx_q[e].rto_backoff       <= '0;
                ctx_q[e].retries           <= '0;
              end
            end
            M_LOSS: begin
              ctx_q[e].win[w].rack_cnt  <= ctx_q[e].win[w].rack_cnt + 1'b1;
              ctx_q[e].win[w].rack_desc <= walk_desc_i[k];
              ctx_q[e].win[w].rack_wait <= 1'b0;
              if (!walk_lost_i[k] && !walk_flag_i[k]) begin
                ctx_q[e].rto_backoff <= '0;
                ctx_q[e].retries     <= '0;
              end
              // A packet sent again raises the Karn mark of its window
              if (walk_lost_i[k]) begin
                ctx_q[e].win[w].retx_valid <= 1'b1;
                if (!ctx_q[e].win[w].retx_valid || seq_lt(
                        ctx_q[e].win[w].retx_hi, loss_psn_i
                    )) begin
                  ctx_q[e].win[w].retx_hi <= loss_psn_i;
                end
              end
            end
            default: ;
          endcase
        end
      end
    end

    // Applied ACK
    if (p_valid_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (p_ok_i[w]) begin
          // The cursors, moved back by the advance in the first stage, hold
          // still until here because the scans of the entry wait
          ctx_q[p_idx_i].win[w].una      <= p_cum_i[w];
          ctx_q[p_idx_i].win[w].mark_cnt <= p_mark_cnt_i[w];
          ctx_q[p_idx_i].win[w].rack_cnt <= p_rack_cnt_i[w];
          // A cut walk whose end the base reaches is over for the later
          // ACKs under this lock. The cut stays, so the write-back still
          // ends a walk that a released cursor would move to the head.
          if (ctx_q[p_idx_i].win[w].resend_cut &&
              !seq_lt(p_cum_i[w], ctx_q[p_idx_i].win[w].resend_end)) begin
            ctx_q[p_idx_i].win[w].resend <= 1'b0;
          end
        end
        if (p_lapse_i[w]) ctx_q[p_idx_i].win[w].retx_valid <= 1'b0;
        // A resend to come raises the Karn mark at once, for the later ACKs
        // applied under this lock as for those after it. A walk to the tail
        // under way starts no resend and keeps the mark it set.
        if (p_raise_i[w] &&
            !(ctx_q[p_idx_i].win[w].resend && !ctx_q[p_idx_i].win[w].resend_cut)) begin
          ctx_q[p_idx_i].win[w].retx_valid <= 1'b1;
          ctx_q[p_idx_i].win[w].retx_hi    <= ctx_q[p_idx_i].win[w].next - seq_t'(1);
        end
        ctx_q[p_idx_i].win[w].stalled <= p_stall_i[w];
        if (p_rack_i && (p_echo_win_i == win_e'(w))) begin
          ctx_q[p_idx_i].win[w].rack_valid <= 1'b1;
          ctx_q[p_idx_i].win[w].rack_sent  <= p_echo_t1_i;
        end
      end
      if (p_progress_i) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) ctx_q[p_idx_i].win[w].rack_wait <= 1'b0;
        ctx_q[p_idx_i].rto_backoff <= '0;
        ctx_q[p_idx_i].tlp_armed   <= p_tlp_i;
        ctx_q[p_idx_i].retx_at     <= p_retx_at_i;
        // The timer is armed again from this ACK, not from the last resend
        ctx_q[p_idx_i].rs_last_valid <= 1'b0;
        ctx_q[p_idx_i].retries     <= '0;
        if (p_blocked_i) ctx_q[p_idx_i].sched <= SCH_RING;
      end
    end
  end

  // ===========================================================================
  // Reorder timer and re-arm
  // ===========================================================================

  // A search that stops arms the reorder timer of its connection, unless it
  // runs already; the packet is lost if nothing reports it in time

  always_comb begin
    for (int unsigned k = 0; k < WALKS; k++) begin
      automatic logic waiting;
      waiting = 1'b0;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (ctx_q[k/NUM_WIN].win[w].rack_wait) waiting = 1'b1;
      end
      arm_need[k] = stop_wait_i[k] && !waiting;
    end
  end

  assign arm_first = arm_need & (~arm_need + 1'b1);

  // A search that passes the packet it waited at leaves the reorder timer
  // armed, and an expiry that finds no wait counts as an RTO. Once its scans
  // are done, the entry re-arms the timer for the probe or the RTO, unless a
  // later stop armed the reorder timer again.
  logic  [ JOBS-1:0] rearm_idle_q;
  logic  [ JOBS-1:0] rearm_first;
  logic  [ JOBS-1:0] wait_end;
  logic  [ JOBS-1:0] stop_armed;
  time_t [ JOBS-1:0] rearm_dur_q;
  logic  [JOB_W-1:0] rearm_e;
  logic              rearm_capped;
  time_t             rearm_ahead;

  // Window whose wait ended. Its own search moved on, so only the other
  // stalled windows hold the re-arm back.
  logic  [ JOBS-1:0][NUM_WIN-1:0] wait_win;
  logic  [ JOBS-1:0][NUM_WIN-1:0] rearm_win_q;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      wait_end[e] = 1'b0;
      wait_win[e] = '0;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        automatic logic others;
        others = 1'b0;
        for (int unsigned v = 0; v < NUM_WIN; v++) begin
          if ((v != w) && ctx_q[e].win[v].rack_wait) others = 1'b1;
        end
        if (walk_go_i && walk_grant_i[k] && walk_step_i[k] && (walk_mode_i[k] == M_LOSS) &&
            ctx_q[e].win[w].rack_wait && !others) begin
          wait_end[e]    = 1'b1;
          wait_win[e][w] = 1'b1;
        end
      end
      rearm_want[e] = rearm_q[e] && rearm_idle_q[e] && scans_idle_i[e];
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
    rack_arm_o        = '0;
    rack_arm_o.op     = TMR_ARM;
    rack_arm_o.kind   = TMR_RETX;
    rack_arm_o.index  = CONN_W'(conn_i[arm_e]);
    rack_arm_o.gen    = ctx_q[arm_e].gen;
    rack_arm_o.expiry = time_add(now_i, cfg_i.reorder_ns);
    // A stalled window keeps the expiry it was given, as for an ACK
    rearm_capped = 1'b0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (ctx_q[rearm_e].win[w].stalled && !rearm_win_q[rearm_e][w]) rearm_capped = 1'b1;
    end
    rearm_ahead = time_sub(ctx_q[rearm_e].retx_at, now_i);
    rearm_at    = time_add(now_i, rearm_dur_q[rearm_e]);
    if (rearm_capped && (rearm_ahead[TIME_W-1] || (rearm_ahead <= rearm_dur_q[rearm_e]))) begin
      rearm_at = ctx_q[rearm_e].retx_at;
    end
    if (arm_need == '0) begin
      rack_arm_o.index  = CONN_W'(conn_i[rearm_e]);
      rack_arm_o.gen    = ctx_q[rearm_e].gen;
      rack_arm_o.expiry = rearm_at;
    end
    for (int unsigned k = 0; k < WALKS; k++) begin
      loss_stop_o[k] = stop_want_i[k] && (!arm_need[k] || (arm_first[k] && rack_arm_ready_i));
    end
    for (int unsigned e = 0; e < JOBS; e++) begin
      stop_armed[e] = (arm_need != '0) && rack_arm_ready_i && (arm_e == JOB_W'(e));
      rearm_fire[e] = (arm_need == '0) && rearm_first[e] && rack_arm_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rearm_q      <= '0;
      rearm_win_q  <= '0;
      rearm_idle_q <= '0;
    end else begin
      for (int unsigned e = 0; e < JOBS; e++) begin
        rearm_idle_q[e] <= rearm_q[e] && scans_idle_i[e];
        if (rearm_fire[e] || stop_armed[e] || (p_valid_i && p_progress_i && (p_idx_i == JOB_W'(e)))) begin
          rearm_q[e] <= 1'b0;
        end
        if (wait_end[e]) begin
          rearm_q[e]     <= 1'b1;
          rearm_win_q[e] <= wait_win[e];
        end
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

  // ===========================================================================
  // Write-back images
  // ===========================================================================

  // A kept packet acknowledged starts the resend of the rest of its window.
  // A resend cursor that the walk released moves to the new head. A cursor
  // at the head stands for PSN una, so resend_psn is left alone.
  // The loss search moves past the outstanding packets as the resend
  // starts. A walk that ends by passing an acknowledged tail would
  // otherwise leave the search in front of copies still in the transmit
  // path, and RACK would declare them lost.
  // A walk to the tail that is already under way sends the rest itself.
  // Starting again at the head would send its packets twice, and on an
  // ordered connection a merged walk would then repeat lower RSNs after
  // higher ones.
  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      automatic logic resend_any;
      automatic logic rest;
      wb_ctx_o[e] = ctx_q[e];
      resend_any  = 1'b0;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        rest = resend_i[e][w] && ctx_q[e].win[w].out.valid &&
               !(ctx_q[e].win[w].resend && !ctx_q[e].win[w].resend_cut);
        if (rest) begin
          wb_ctx_o[e].win[w].resend      = 1'b1;
          wb_ctx_o[e].win[w].resend_fill = 1'b0;
          wb_ctx_o[e].win[w].resend_cut  = 1'b0;
          wb_ctx_o[e].win[w].resend_desc = ctx_q[e].win[w].out.head;
          wb_ctx_o[e].win[w].resend_rsn_ok = 1'b0;
          wb_ctx_o[e].win[w].retx_valid  = 1'b1;
          wb_ctx_o[e].win[w].retx_hi     = ctx_q[e].win[w].next - seq_t'(1);
          wb_ctx_o[e].win[w].rack_cnt    = DWIN_W'(ctx_q[e].win[w].next - ctx_q[e].win[w].una);
          wb_ctx_o[e].win[w].rack_desc   = ctx_q[e].win[w].out.tail;
          wb_ctx_o[e].win[w].rack_wait   = 1'b0;
          resend_any                     = 1'b1;
        end else begin
          if (cursor_i[e][w]) begin
            wb_ctx_o[e].win[w].resend = ctx_q[e].win[w].out.valid;
            if (ctx_q[e].win[w].out.valid) begin
              wb_ctx_o[e].win[w].resend_desc   = ctx_q[e].win[w].out.head;
              wb_ctx_o[e].win[w].resend_rsn_ok = 1'b0;
            end
          end
          // A cut walk ends once the base reaches its end
          if (ctx_q[e].win[w].resend_cut && !seq_lt(
                  ctx_q[e].win[w].una, ctx_q[e].win[w].resend_end
              )) begin
            wb_ctx_o[e].win[w].resend     = 1'b0;
            wb_ctx_o[e].win[w].resend_cut = 1'b0;
          end
        end
      end
      wb_wake_o[e] = wake_i[e];
      if (resend_any && ((ctx_q[e].sched == SCH_IDLE) || (ctx_q[e].sched == SCH_BLOCKED))) begin
        wb_ctx_o[e].sched = SCH_RING;
        wb_wake_o[e]      = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  for (genvar w = 0; w < NUM_WIN; w++) begin : g_cursor_checks
    seq_t adv;
    assign adv = p_cum_i[w] - ctx_q[p_idx_i].win[w].una;
    `HRM_ASSERT(a_mark_cut,
                p_valid_i && p_ok_i[w] |-> (p_mark_cnt_i[w] == ((adv >= seq_t'(ctx_q[p_idx_i].win[w].mark_cnt)) ? '0 : ctx_q[p_idx_i].win[w].mark_cnt - DWIN_W'(adv))),
                clk_i, rst_ni)
    `HRM_ASSERT(a_rack_cut,
                p_valid_i && p_ok_i[w] |-> (p_rack_cnt_i[w] == ((adv >= seq_t'(ctx_q[p_idx_i].win[w].rack_cnt)) ? '0 : ctx_q[p_idx_i].win[w].rack_cnt - DWIN_W'(adv))),
                clk_i, rst_ni)
  end

  for (genvar e = 0; e < JOBS; e++) begin : g_entry_checks
    for (genvar w = 0; w < NUM_WIN; w++) begin : g_win
      `HRM_ASSERT(a_cursors_in_window,
                  held_i[e] |-> (seq_t'(ctx_q[e].win[w].mark_cnt) <= seq_off(
                      ctx_q[e].win[w].next, ctx_q[e].win[w].una
                  )) && (seq_t'(ctx_q[e].win[w].rack_cnt) <= seq_off(
                      ctx_q[e].win[w].next, ctx_q[e].win[w].una
                  )),
                  clk_i, rst_ni)
    end
  end

endmodule
