// =============================================================================
// hrm_tx_sched_walk.sv : resend walk choice and steps of one pick
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_walk
  import hrm_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Context answer, and the context the pick holds
    input logic                          load_i,
    input tx_ctx_t                       rsp_i,
    input tx_ctx_t                       ctx_i,
    input logic [NUM_WIN-1:0][SEQ_W-1:0] infl_i,

    // Choice at the decision stage. A pick serves the walks when taken from
    // the resend ring, or when the connection is not on it.
    input  logic               dec_i,
    input  logic               serve_i,
    output logic               pick_o,
    output logic [NUM_WIN-1:0] dead_o,
    output win_e               win_o,
    output seq_t               psn_o,
    output logic [NUM_WIN-1:0] wait_o,
    output logic [NUM_WIN-1:0] hold_o,
    output desc_t              cursor_o,
    output list_t              out_o,

    // Merged walks of an ordered connection: the next step is chosen by
    // RSN, after a self read of a cursor whose RSN is not known
    output logic  turn_o,
    input  logic  turn_i,
    output logic  need_o,
    output win_e  need_win_o,
    output desc_t need_desc_o,
    input  logic  rsn_load_i,
    output logic  stop_o,

    // Steps: look up the cursor, then resend or pass it
    input  logic            look_i,
    input  logic [POOL-1:0] acked_i,
    input  logic [POOL-1:0] queued_i,
    output logic            skip_o,
    output logic            last_o,
    output logic            more_o,
    input  logic            step_i,

    // The cursor is acknowledged, and a walk after NACK_UNSYNC sends it as
    // a fill
    output logic            fill_o,

    // Parked walks: taken up again at the decision, parked at a stop, and
    // left parked at the end of the pick. The step that sends a window's
    // kept packet as the last of its walk leaves the window waiting.
    output logic [NUM_WIN-1:0] revive_o,
    output logic [NUM_WIN-1:0] park_o,
    output logic               parked_o,
    output logic               mark_o
);

  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  // ===========================================================================
  // Cursor of each window, on the context answer
  // ===========================================================================

  // A cursor at its list head has PSN una. A cursor off the head whose PSN
  // is behind una was released, which ends the walk. A cursor whose RSN is
  // not known has it read before a merged step.
  logic [NUM_WIN-1:0][SEQ_W-1:0] cpsn_q;
  logic [NUM_WIN-1:0][SEQ_W-1:0] off_q;
  logic [NUM_WIN-1:0]            head_q;
  logic [NUM_WIN-1:0]            before_q;
  logic [NUM_WIN-1:0]            rsn_ok_q;
  logic [NUM_WIN-1:0]            left_q;
  logic [NUM_WIN-1:0]            revive_q;

  // ===========================================================================
  // Choice
  // ===========================================================================

  // A parked walk has resend clear and resend_cut set. It waits with its
  // cursor's RSN known, and one whose cursor stands at its end only marks
  // its window's rest as waiting for the kept packet's acknowledgment. A
  // parked walk with packets left goes on once the other window walks, is
  // refused or has nothing outstanding.
  logic [NUM_WIN-1:0] act;
  logic [NUM_WIN-1:0] parked;

  always_comb begin
    parked = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      act[w] = ctx_i.win[w].resend || (dec_i && revive_q[w]);
    end
    for (int unsigned w = 0; w < 2; w++) begin
      parked[w] = !act[w] && ctx_i.win[w].resend_cut && ctx_i.win[w].resend_rsn_ok;
    end
  end

  // On an ordered connection a push-data or request walk waits at a packet
  // after the kept packet of the other window while that window is refused
  // or, with no walk, still holds its kept packet. It also waits at a packet
  // after the cursor of the other window's parked walk. The two windows'
  // resends so leave in RSN order. The RSN of a cursor at the head is read
  // before the test, and so is the RSN at the head of the other window's
  // list, which shows whether that window's kept packet is outstanding.
  logic [NUM_WIN-1:0] gate;
  logic [NUM_WIN-1:0] after_kept;
  logic [NUM_WIN-1:0] blocked;
  logic [NUM_WIN-1:0] head_need;

  always_comb begin
    gate       = '0;
    after_kept = '0;
    head_need  = '0;
    for (int unsigned w = 0; w < 2; w++) begin
      automatic tx_win_t other;
      automatic logic    idle;
      automatic logic    head_known;
      automatic logic    kept_out;
      automatic seq_t    stop_rsn;
      other      = ctx_i.win[1-w];
      idle       = !act[1-w] && !other.resend_cut && !other.refused && other.out.valid;
      head_known = (other.resend_desc == other.out.head) && other.resend_rsn_ok;
      kept_out   = other.retx_valid && !seq_lt(ctx_i.kept_rsn[1-w], other.resend_rsn) &&
                   seq_lt(ctx_i.kept_rsn[1-w], ctx_i.next_rsn);
      stop_rsn   = parked[1-w] ? other.resend_rsn : ctx_i.kept_rsn[1-w];
      gate[w]       = ctx_i.ordered && (other.refused || parked[1-w] ||
                                        (idle && (!head_known || kept_out)));
      head_need[w]  = ctx_i.ordered && idle && !head_known;
      after_kept[w] = !seq_lt(ctx_i.win[w].resend_rsn, stop_rsn);
    end
  end

  // A walk is live while its cursor is outstanding and short of its end. A
  // walk that ends at the tail waits while its window is refused.
  logic [NUM_WIN-1:0] live;
  logic [NUM_WIN-1:0] hold;
  logic [NUM_WIN-1:0] served;
  logic               merge_dec;
  logic               gate_dec;
  win_e               pick_win;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      dead_o[w]  = act[w] && (!ctx_i.win[w].out.valid ||
                   !(head_q[w] || (off_q[w] < infl_i[w])) ||
                   (ctx_i.win[w].resend_cut && !before_q[w]));
      blocked[w] = act[w] && !dead_o[w] && gate[w] && rsn_ok_q[w] && !head_need[w] &&
                   after_kept[w];
      live[w]    = act[w] && !dead_o[w] && !blocked[w] &&
                   (ctx_i.win[w].resend_cut || !ctx_i.win[w].refused);
    end
  end

  // The lowest live window goes first. On an ordered connection the
  // request and push-data walks are served together and merged by RSN.
  assign merge_dec = serve_i && ctx_i.ordered && live[WIN_DATA] && live[WIN_REQ];

  always_comb begin
    pick_o   = 1'b0;
    pick_win = WIN_DATA;
    for (int unsigned w = NUM_WIN; w > 0; w--) begin
      if (live[w-1]) begin
        pick_o   = serve_i;
        pick_win = win_e'(w - 1);
      end
    end
    served = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      served[w] = pick_o && live[w] && ((pick_win == win_e'(w)) ||
                  (merge_dec && (win_e'(w) != WIN_PDATA)));
    end
  end

  // On an ordered connection the request and push-data walks hold the new
  // packets of both windows, so these leave in RSN order
  always_comb begin
    hold = live | blocked | (left_q & ~revive_q);
    if (ctx_i.ordered && (hold[WIN_REQ] || hold[WIN_DATA])) begin
      hold[WIN_REQ]  = 1'b1;
      hold[WIN_DATA] = 1'b1;
    end
  end

  // ===========================================================================
  // Turn of the merged walks
  // ===========================================================================

  win_e               win_q;
  logic [NUM_WIN-1:0] served_q;
  logic               merge_q;
  logic               gate_q;
  win_e               rsn_win;
  win_e               turn_win;

  // A walk served alone takes turns too while the other window may hold it
  assign gate_dec = pick_o && !merge_dec && (pick_win != WIN_PDATA) && gate[pick_win] &&
                    (!rsn_ok_q[pick_win] || head_need[pick_win]);
  assign merge_q  = ctx_i.ordered && served_q[WIN_DATA] && served_q[WIN_REQ];
  assign gate_q   = (win_q != WIN_PDATA) && gate[win_q];
  assign turn_o   = dec_i ? (merge_dec || gate_dec) : (merge_q || gate_q);

  // A cursor at its head has its RSN read first, the push-data one first.
  // A walk served alone reads its own RSN, then that at the head of the
  // other window's list, which becomes the idle window's cursor.
  logic need_head;

  always_comb begin
    need_head = 1'b0;
    if (merge_q) begin
      need_o      = !(rsn_ok_q[WIN_DATA] && rsn_ok_q[WIN_REQ]);
      need_win_o  = rsn_ok_q[WIN_DATA] ? WIN_REQ : WIN_DATA;
    end else begin
      need_head   = (win_q != WIN_PDATA) && rsn_ok_q[win_q] && head_need[win_q];
      need_o      = gate_q && (!rsn_ok_q[win_q] || head_need[win_q]);
      need_win_o  = !need_head ? win_q : (win_q == WIN_DATA) ? WIN_REQ : WIN_DATA;
    end
    if (need_head) begin
      need_desc_o = ctx_i.win[need_win_o].out.head;
    end else begin
      need_desc_o = (need_win_o == WIN_REQ) ? ctx_i.win[WIN_REQ].resend_desc :
                                              ctx_i.win[WIN_DATA].resend_desc;
    end
  end

  // The lower RSN goes; no two packets of these windows share one
  assign rsn_win  = seq_lt(ctx_i.win[WIN_REQ].resend_rsn, ctx_i.win[WIN_DATA].resend_rsn) ?
                    WIN_REQ : WIN_DATA;
  assign turn_win = merge_q ? rsn_win : win_q;
  assign stop_o   = !need_o && (turn_win != WIN_PDATA) && gate[turn_win] && after_kept[turn_win];

  // ===========================================================================
  // Parking
  // ===========================================================================

  // A walk that stops at the other window's parked walk is parked in turn.
  // It then no longer counts as under way, so the RTO is not put off while
  // the other window waits for its kept packet's acknowledgment. A walk
  // that stops at a refused window stays under way until the refusal's
  // delay ends.
  logic [NUM_WIN-1:0] park_stop;
  logic [NUM_WIN-1:0] left_now_q;

  always_comb begin
    park_stop = '0;
    for (int unsigned w = 0; w < 2; w++) begin
      park_stop[w] = !ctx_i.win[1-w].refused &&
                     (dec_i ? blocked[w] : (turn_i && stop_o && (turn_win == win_e'(w))));
    end
    parked_o = 1'b0;
    for (int unsigned w = 0; w < 2; w++) begin
      if (left_now_q[w] && !ctx_i.win[w].resend && ctx_i.win[w].resend_cut) parked_o = 1'b1;
    end
  end

  assign park_o   = park_stop;
  assign revive_o = dec_i ? revive_q : '0;

  // ===========================================================================
  // Walk of the pick
  // ===========================================================================

  logic [NUM_WIN-1:0] wait_q;
  logic [NUM_WIN-1:0] hold_q;
  logic               skip_q;
  logic               fill_q;
  logic               last_q;
  logic               cut;
  logic               fill_walk;
  seq_t               psn;
  seq_t               end_psn;
  logic [NUM_WIN-1:0] win_bit;
  logic [NUM_WIN-1:0] served_next;
  logic               order_busy;
  logic               mark_q;
  logic               kept_cursor;

  // The cursor is its window's kept packet
  assign kept_cursor = (win_q == WIN_REQ) ?
      (ctx_i.win[WIN_REQ].resend_rsn_ok && (ctx_i.win[WIN_REQ].resend_rsn == ctx_i.kept_rsn[1])) :
      (ctx_i.win[WIN_DATA].resend_rsn_ok && (ctx_i.win[WIN_DATA].resend_rsn == ctx_i.kept_rsn[0]));

  always_comb begin
    cursor_o  = '0;
    out_o     = '0;
    cut       = 1'b0;
    fill_walk = 1'b0;
    psn       = '0;
    end_psn   = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (win_q == win_e'(w)) begin
        cursor_o  = ctx_i.win[w].resend_desc;
        out_o     = ctx_i.win[w].out;
        cut       = ctx_i.win[w].resend_cut;
        fill_walk = ctx_i.win[w].resend_fill;
        psn       = cpsn_q[w];
        end_psn  = ctx_i.win[w].resend_end;
      end
    end
  end

  assign win_bit     = NUM_WIN'(1) << win_q;
  assign served_next = served_q & ~win_bit;
  assign more_o      = (served_next != '0);
  assign order_busy  = served_next[WIN_DATA] || served_next[WIN_REQ] || wait_q[WIN_DATA] ||
                       wait_q[WIN_REQ];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= '0;
      rsn_ok_q <= '0;
    end else begin
      if (load_i) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          rsn_ok_q[w] <= rsp_i.win[w].resend_rsn_ok;
        end
      end
      if (dec_i) served_q <= served;
      if (rsn_load_i) rsn_ok_q <= rsn_ok_q | (NUM_WIN'(1) << need_win_o);

      // A step leaves the cursor off the head, with the RSN its link read
      // brings
      if (step_i) begin
        rsn_ok_q <= rsn_ok_q | win_bit;
        if (last_q) served_q <= served_next;
      end
    end
  end

  // The step onto the end of the walk frees the new packets it held. On an
  // ordered connection that waits for both the request and push-data walks.
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      left_q   <= '0;
      revive_q <= '0;
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic logic head;
        head        = (rsp_i.win[w].resend_desc == rsp_i.win[w].out.head);
        head_q[w]   <= head;
        cpsn_q[w]   <= head ? rsp_i.win[w].una : rsp_i.win[w].resend_psn;
        off_q[w]    <= rsp_i.win[w].resend_psn - rsp_i.win[w].una;
        before_q[w] <= seq_lt(head ? rsp_i.win[w].una : rsp_i.win[w].resend_psn,
                              rsp_i.win[w].resend_end);
      end
      for (int unsigned w = 0; w < 2; w++) begin
        automatic seq_t cursor;
        automatic logic left;
        cursor = (rsp_i.win[w].resend_desc == rsp_i.win[w].out.head) ? rsp_i.win[w].una :
                                                                         rsp_i.win[w].resend_psn;
        left   = rsp_i.ordered && !rsp_i.win[w].resend && rsp_i.win[w].resend_cut &&
                 rsp_i.win[w].out.valid && seq_lt(cursor, rsp_i.win[w].resend_end);
        left_q[w]     <= left;
        left_now_q[w] <= left;
        revive_q[w]   <= left && (rsp_i.win[1-w].resend || rsp_i.win[1-w].refused ||
                                  (rsp_i.win[1-w].una == rsp_i.win[1-w].next));
      end
      left_now_q[WIN_PDATA] <= 1'b0;
    end else begin
      left_now_q <= left_now_q | park_stop;
    end

    if (dec_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        wait_q[w] <= serve_i && live[w] && !served[w];
      end
      hold_q <= hold;
      win_q  <= pick_win;
    end

    if (turn_i && !need_o) win_q <= turn_win;

    if (look_i) begin
      // A request of an unordered connection is marked once received. It is
      // still sent again, except as a fill after NACK_UNSYNC.
      skip_q <= (acked_i[cursor_o[AW-1:0]] && !fill_walk && (win_q != WIN_REQ)) ||
                queued_i[cursor_o[AW-1:0]];
      fill_q <= acked_i[cursor_o[AW-1:0]] && fill_walk;
      last_q <= (cursor_o == out_o.tail) || (cut && ((psn + 1'b1) == end_psn));
      mark_q <= ctx_i.ordered && (win_q != WIN_PDATA) && cut && ((psn + 1'b1) == end_psn) &&
                (cursor_o != out_o.tail) && kept_cursor;
    end

    // A walk that ends hands the pick to the other one it serves
    if (step_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (win_q == win_e'(w)) cpsn_q[w] <= cpsn_q[w] + 1'b1;
      end
      if (last_q && more_o) win_q <= served_next[WIN_DATA] ? WIN_DATA : WIN_REQ;
      if (last_q) begin
        if (!ctx_i.ordered || (win_q == WIN_PDATA)) begin
          hold_q <= hold_q & ~win_bit;
        end else if (!order_busy) begin
          hold_q[WIN_REQ]  <= 1'b0;
          hold_q[WIN_DATA] <= 1'b0;
        end
      end
    end
  end

  assign win_o  = win_q;
  assign psn_o  = psn;
  assign wait_o = wait_q;
  assign hold_o = hold_q;
  assign skip_o = skip_q;
  assign fill_o = fill_q;
  assign last_o = last_q;
  assign mark_o = mark_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // RSN of the last merged step, for the order check. Merged steps are of
  // the push-data or the request window.
  logic last_rsn_valid_q;
  seq_t last_rsn_q;
  seq_t step_rsn;

  assign step_rsn = (win_q == WIN_REQ) ? ctx_i.win[WIN_REQ].resend_rsn :
                                         ctx_i.win[WIN_DATA].resend_rsn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_rsn_valid_q <= 1'b0;
      last_rsn_q       <= '0;
    end else if (dec_i) begin
      last_rsn_valid_q <= 1'b0;
    end else if (step_i && merge_q) begin
      last_rsn_valid_q <= 1'b1;
      last_rsn_q       <= step_rsn;
    end
  end

  `HRM_ASSERT(a_pick_live, dec_i && pick_o |-> ((live & (NUM_WIN'(1) << pick_win)) != '0), clk_i,
              rst_ni)
  `HRM_ASSERT(a_step_served, step_i |-> ((served_q & win_bit) != '0), clk_i, rst_ni)
  // A turn follows a self read, whose RSN may have lifted the gate
  logic self_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      self_read_q <= 1'b0;
    end else if (rsn_load_i) begin
      self_read_q <= 1'b1;
    end else if (dec_i || step_i) begin
      self_read_q <= 1'b0;
    end
  end

  `HRM_ASSERT(a_turn_merged, turn_i |-> merge_q || gate_q || self_read_q, clk_i, rst_ni)
  `HRM_ASSERT(a_more_merged, step_i && last_q && more_o |-> merge_q, clk_i, rst_ni)
  `HRM_ASSERT(a_park_ordered, (park_o != '0) |-> ctx_i.ordered, clk_i, rst_ni)
  `HRM_ASSERT(a_park_not_live, dec_i |-> ((park_o & live) == '0), clk_i, rst_ni)
  `HRM_ASSERT(a_mark_last, step_i && mark_q |-> last_q, clk_i, rst_ni)
  `HRM_ASSERT(a_merged_step_known, step_i && merge_q |-> ((rsn_ok_q & win_bit) != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_merged_rsn_order,
              step_i && merge_q && last_rsn_valid_q |-> seq_lt(last_rsn_q, step_rsn),
              clk_i, rst_ni)

endmodule
