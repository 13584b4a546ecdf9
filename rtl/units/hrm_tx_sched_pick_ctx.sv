// =============================================================================
// hrm_tx_sched_pick_ctx.sv : context copy and window decision of a pick
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_pick_ctx
  import hrm_pkg::*;
  import hrm_tx_sched_pkg::*;
#(
    parameter  int unsigned PACE_SHIFT  = 6,
    parameter  int unsigned WALK_VISITS = 8,
    localparam int unsigned ROOM_W      = DWIN_W + 1,
    localparam int unsigned SLOT_TW     = TIME_W - PACE_SHIFT
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // Parameter and pace words, and the locked context
    input logic        prm_valid_i,
    input rue_result_t prm_i,
    input sched_word_t word_i,
    input logic        load_i,
    input tx_ctx_t     rsp_data_i,
    input logic        resume_i,
    input logic        rs_pick_i,
    input logic        dec_i,

    // Resend walk
    input logic  [NUM_WIN-1:0] walk_dead_i,
    input logic  [NUM_WIN-1:0] walk_revive_i,
    input logic  [NUM_WIN-1:0] walk_park_i,
    input logic                walk_mark_i,
    input win_e                walk_win_i,
    input seq_t                walk_psn_i,
    input logic                walk_last_i,
    input desc_t               walk_cursor_i,
    input list_t               walk_out_i,
    input win_e                walk_need_win_i,

    // Packet accepted or passed
    input logic      step_i,
    input logic      pkt_i,
    input pick_src_e src_i,
    input win_e      win_i,
    input list_t     list_i,
    input logic      tail_i,

    // Link read done, for a packet or for a cursor's RSN
    input logic       link_done_i,
    input logic       self_done_i,
    input desc_t      lk_next_i,
    input desc_kind_e lk_kind_i,
    input seq_t       lk_rsn_i,

    // Context and decision
    output tx_ctx_t                               ctx_o,
    output logic                                  kept_last_o,
    output flow_label_t                           flow_label_o,
    output sched_word_t                           word_o,
    output logic        [NUM_WIN-1:0][ SEQ_W-1:0] infl_o,
    output logic                                  idle_before_o,
    output logic                                  open_o,
    output logic        [NUM_WIN-1:0][ROOM_W-1:0] room_o,
    output logic        [NUM_WIN-1:0]             room_ok_o,
    output logic        [        4:0]             budget_o,
    output logic                                  paced_o,
    output logic                                  pace_wait_o,
    output logic        [ TIME_W-1:0]             send_next_o,
    output logic        [SLOT_TW-1:0]             slot_send_o,
    output logic        [SLOT_TW-1:0]             slot_wait_o
);

  tx_ctx_t                               ctx_q;
  rue_result_t                           prm_q;
  sched_word_t                           word_q;
  logic        [NUM_WIN-1:0][ SEQ_W-1:0] infl_q;
  logic        [NUM_WIN-1:0][ROOM_W-1:0] room_q;
  logic        [NUM_WIN-1:0]             room_ok_q;
  logic        [ ROOM_W-1:0]             data_lim_q;
  logic        [ TIME_W-1:0]             pace_rem_q;
  logic        [ TIME_W-1:0]             send_next_q;
  logic        [        4:0]             budget_q;
  logic                                  open_q;
  logic                                  paced_q;
  logic                                  pace_wait_q;
  logic                                  idle_before_q;
  logic        [SLOT_TW-1:0]             slot_send_q;
  logic        [SLOT_TW-1:0]             slot_wait_q;
  pick_src_e                             src_q;
  win_e                                  link_win_q;
  logic                                  kept_last_q;

  assign ctx_o         = ctx_q;
  assign kept_last_o   = kept_last_q;
  assign flow_label_o  = prm_q.flow_label;
  assign word_o        = word_q;
  assign infl_o        = infl_q;
  assign idle_before_o = idle_before_q;
  assign open_o        = open_q;
  assign room_o        = room_q;
  assign room_ok_o     = room_ok_q;
  assign budget_o      = budget_q;
  assign paced_o       = paced_q;
  assign pace_wait_o   = pace_wait_q;
  assign send_next_o   = send_next_q;
  assign slot_send_o   = slot_send_q;
  assign slot_wait_o   = slot_wait_q;

  // ===========================================================================
  // Decision arithmetic
  // ===========================================================================

  logic [11:0] cwnd_pkts;
  logic [ROOM_W-1:0] cwnd_lim;
  logic [NUM_WIN-1:0][SEQ_W-1:0] infl_d;
  logic idle_d;

  // A response one cycle after the LOCK meets the parameter word in flight
  rue_result_t prm;
  sched_word_t word;

  assign prm       = prm_valid_i ? prm_i : prm_q;
  assign word      = prm_valid_i ? word_i : word_q;
  assign cwnd_pkts = prm.cwnd[21:10];

  always_comb begin
    idle_d = 1'b1;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      infl_d[w] = rsp_data_i.win[w].next - rsp_data_i.win[w].una;
      if (infl_d[w] != '0) idle_d = 1'b0;
    end
  end

  // A window below one packet still lets one packet out; pacing spaces them
  always_comb begin
    if (cwnd_pkts == '0) begin
      cwnd_lim = ROOM_W'(1);
    end else if (cwnd_pkts > 12'(rsp_data_i.data_win)) begin
      cwnd_lim = ROOM_W'(rsp_data_i.data_win);
    end else begin
      cwnd_lim = ROOM_W'(cwnd_pkts);
    end
  end

  // Window limits: cwnd bounds each data window on its own
  logic [NUM_WIN-1:0][ROOM_W-1:0] lim;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      lim[w] = (win_e'(w) == WIN_REQ) ? ROOM_W'(ctx_q.req_win) : data_lim_q;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Datapath registers, meaningful only in the states that load them
  always_ff @(posedge clk_i) begin
    if (prm_valid_i) begin
      prm_q  <= prm_i;
      word_q <= word_i;
    end

    // Stage 1 on the response: in-flight counts, pace remainder, next send
    if (load_i) begin
      ctx_q         <= rsp_data_i;
      open_q        <= (rsp_data_i.state == CONN_OPEN);
      infl_q        <= infl_d;
      idle_before_q <= idle_d;
      data_lim_q    <= cwnd_lim;
      paced_q       <= (prm.pace_gap_ns != '0);
      pace_rem_q    <= word.pace_next - now_i;
      send_next_q   <= now_i + prm.pace_gap_ns;
      if (!resume_i) begin
        budget_q <= rs_pick_i ? 5'(WALK_VISITS) :
                    (rsp_data_i.weight == '0) ? 5'd1 : {1'b0, rsp_data_i.weight};
      end
    end

    // Stage 2: room in each window, resend walk, pacing verdict, wheel slots.
    // Whether a window has room is kept in a flop of its own, because the
    // compare on room_q was the slowest part of the next-packet choice.
    if (dec_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if ((infl_q[w][SEQ_W-1:ROOM_W] != '0) || (infl_q[w][ROOM_W-1:0] >= lim[w])) begin
          room_q[w]    <= '0;
          room_ok_q[w] <= 1'b0;
        end else begin
          room_q[w]    <= lim[w] - infl_q[w][ROOM_W-1:0];
          room_ok_q[w] <= 1'b1;
        end
        // A walk that has reached its end, or lost its list, is over
        if (walk_revive_i[w]) ctx_q.win[w].resend <= 1'b1;
        if (walk_dead_i[w]) begin
          ctx_q.win[w].resend     <= 1'b0;
          ctx_q.win[w].resend_cut <= 1'b0;
        end
      end
      pace_wait_q <= paced_q && word_q.pace_valid && (pace_rem_q != '0) &&
                     (pace_rem_q <= prm_q.pace_gap_ns);
      if (paced_q) budget_q <= 5'd1;
      slot_send_q <= send_next_q[TIME_W-1:PACE_SHIFT] + 1'b1;
      slot_wait_q <= word_q.pace_next[TIME_W-1:PACE_SHIFT] + 1'b1;
    end

    // A parked walk keeps its cursor and ends where it would have ended
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (walk_park_i[w]) begin
        ctx_q.win[w].resend     <= 1'b0;
        ctx_q.win[w].resend_cut <= 1'b1;
        if (!ctx_q.win[w].resend_cut) ctx_q.win[w].resend_end <= ctx_q.win[w].next;
      end
    end

    // Walk step: pass the packet if data-acknowledged or queued for
    // retransmission, and find whether it ends the walk
    // A passed packet steps the cursor as a resend does
    if (step_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (walk_win_i == win_e'(w)) begin
          ctx_q.win[w].resend_psn <= walk_psn_i + 1'b1;
          if (walk_last_i) begin
            ctx_q.win[w].resend     <= 1'b0;
            ctx_q.win[w].resend_cut <= 1'b0;
          end
        end
      end
      src_q      <= Q_RESEND;
      link_win_q <= walk_win_i;
    end

    // Packet accepted. A new packet takes the next PSN of its window and
    // joins the list tail; a resend raises the window's Karn mark over it
    // and steps the cursor, ending the walk at the tail.
    if (pkt_i) begin
      budget_q <= budget_q - 1'b1;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (win_i == win_e'(w)) begin
          if (src_i == Q_RESEND) begin
            ctx_q.win[w].retx_valid <= 1'b1;
            if (!ctx_q.win[w].retx_valid || seq_lt(ctx_q.win[w].retx_hi, walk_psn_i)) begin
              ctx_q.win[w].retx_hi <= walk_psn_i;
            end
            ctx_q.win[w].resend_psn <= walk_psn_i + 1'b1;
            ctx_q.rs_last_valid     <= 1'b1;
            ctx_q.rs_last_desc      <= walk_cursor_i;
            ctx_q.rs_last_win       <= walk_win_i;
            ctx_q.rs_last_psn       <= walk_psn_i;
            ctx_q.rs_last_at        <= now_i;
            // A walk that ends with its window's kept packet below the
            // rest of the window stays as a parked walk at its end, with
            // the RSN of the rest's first packet from the link read
            if (tail_i) begin
              ctx_q.win[w].resend     <= 1'b0;
              ctx_q.win[w].resend_cut <= walk_mark_i;
            end
            // A resend that reaches its tail moves the loss search past
            // every outstanding packet. The copies may still wait in the
            // transmit path with their earlier send times, and RACK would
            // declare them lost.
            if (tail_i && (walk_cursor_i == walk_out_i.tail)) begin
              ctx_q.win[w].rack_cnt  <= DWIN_W'(ctx_q.win[w].next - ctx_q.win[w].una);
              ctx_q.win[w].rack_desc <= ctx_q.win[w].out.tail;
              ctx_q.win[w].rack_wait <= 1'b0;
            end
          end else begin
            ctx_q.win[w].next <= ctx_q.win[w].next + 1'b1;
            room_q[w] <= room_q[w] - 1'b1;
            room_ok_q[w] <= (room_q[w] != ROOM_W'(1));
            ctx_q.win[w].out <= '{
                valid: 1'b1,
                head: ctx_q.win[w].out.valid ? ctx_q.win[w].out.head : list_i.head,
                tail: list_i.head
            };
          end
        end
      end
      if (tail_i) begin
        case (src_i)
          Q_PDATA: ctx_q.pdata_q.valid <= 1'b0;
          Q_PUSH:  ctx_q.push_q.valid <= 1'b0;
          Q_PULL:  ctx_q.pull_q.valid <= 1'b0;
          default: ;
        endcase
      end
      src_q      <= src_i;
      link_win_q <= walk_win_i;
    end

    // New pending head or resend cursor from the link read
    // The RSN read for a window with no walk is that of its list head
    if (self_done_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (walk_need_win_i == win_e'(w)) begin
          ctx_q.win[w].resend_rsn    <= lk_rsn_i;
          ctx_q.win[w].resend_rsn_ok <= 1'b1;
          if (!ctx_q.win[w].resend && !ctx_q.win[w].resend_cut) begin
            ctx_q.win[w].resend_desc <= ctx_q.win[w].out.head;
          end
        end
      end
    end else if (link_done_i) begin
      case (src_q)
        Q_RESEND: begin
          for (int unsigned w = 0; w < NUM_WIN; w++) begin
            if (link_win_q == win_e'(w)) begin
              ctx_q.win[w].resend_desc   <= lk_next_i;
              ctx_q.win[w].resend_rsn    <= lk_rsn_i;
              ctx_q.win[w].resend_rsn_ok <= 1'b1;
            end
          end
        end
        Q_PDATA: ctx_q.pdata_q.head <= lk_next_i;
        Q_PUSH: begin
          ctx_q.push_q.head      <= lk_next_i;
          ctx_q.push_q_head_pull <= (lk_kind_i == DK_PULL_REQ);
        end
        default: ctx_q.pull_q.head <= lk_next_i;
      endcase
    end
  end

  // Last resend of the pick was its window's kept packet. Walks that end
  // with it arm no timer, because an arm cannot be taken back when that
  // copy is refused again.
  logic kept_send;

  always_comb begin
    kept_send = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      if (win_i == win_e'(w)) begin
        kept_send = ctx_q.ordered && ctx_q.win[w].resend_rsn_ok &&
                    (ctx_q.win[w].resend_rsn == ctx_q.kept_rsn[w]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_last_q <= 1'b0;
    end else if (load_i && !resume_i) begin
      kept_last_q <= 1'b0;
    end else if (pkt_i && (src_i == Q_RESEND)) begin
      kept_last_q <= kept_send;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_step_or_packet, !(step_i && pkt_i), clk_i, rst_ni)
  `HRM_ASSERT(a_budget_left, pkt_i |-> (budget_q != '0), clk_i, rst_ni)

endmodule
