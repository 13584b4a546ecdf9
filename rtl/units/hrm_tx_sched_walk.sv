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

    // Steps: look up the cursor, then resend or pass it
    input  logic            look_i,
    input  logic [POOL-1:0] acked_i,
    input  logic [POOL-1:0] queued_i,
    output logic            skip_o,
    output logic            last_o,
    input  logic            step_i
);

  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  // ===========================================================================
  // Cursor of each window, on the context answer
  // ===========================================================================

  // A cursor at its list head has PSN una. A cursor off the head whose PSN
  // is behind una was released, which ends the walk.
  logic [NUM_WIN-1:0][SEQ_W-1:0] cpsn_q;
  logic [NUM_WIN-1:0][SEQ_W-1:0] off_q;
  logic [NUM_WIN-1:0]            head_q;
  logic [NUM_WIN-1:0]            before_q;

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic logic head;
        head        = (rsp_i.win[w].resend_desc == rsp_i.win[w].out.head);
        head_q[w]   <= head;
        cpsn_q[w]   <= head ? rsp_i.win[w].una : rsp_i.win[w].resend_psn;
        off_q[w]    <= rsp_i.win[w].resend_psn - rsp_i.win[w].una;
        before_q[w] <= seq_lt(head ? rsp_i.win[w].una : rsp_i.win[w].resend_psn,
                              rsp_i.win[w].resend_end);
      end
    end
  end

  // ===========================================================================
  // Choice
  // ===========================================================================

  // A walk is live while its cursor is outstanding and short of its end. A
  // walk that ends at the tail waits while its window is refused.
  logic [NUM_WIN-1:0] live;
  logic [NUM_WIN-1:0] hold;
  win_e               pick_win;
  seq_t               pick_psn;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      dead_o[w] = ctx_i.win[w].resend && (!ctx_i.win[w].out.valid ||
                  !(head_q[w] || (off_q[w] < infl_i[w])) ||
                  (ctx_i.win[w].resend_cut && !before_q[w]));
      live[w]   = ctx_i.win[w].resend && !dead_o[w] &&
                  (ctx_i.win[w].resend_cut || !ctx_i.win[w].refused);
    end
  end

  // The lowest live window goes first
  always_comb begin
    pick_o   = 1'b0;
    pick_win = WIN_DATA;
    pick_psn = '0;
    for (int unsigned w = NUM_WIN; w > 0; w--) begin
      if (live[w-1]) begin
        pick_o   = serve_i;
        pick_win = win_e'(w - 1);
        pick_psn = cpsn_q[w-1];
      end
    end
  end

  // On an ordered connection the request and push-data walks hold the new
  // packets of both windows, so these leave in RSN order
  always_comb begin
    hold = live;
    if (ctx_i.ordered && (live[WIN_REQ] || live[WIN_DATA])) begin
      hold[WIN_REQ]  = 1'b1;
      hold[WIN_DATA] = 1'b1;
    end
  end

  // ===========================================================================
  // Walk of the pick
  // ===========================================================================

  win_e               win_q;
  seq_t               psn_q;
  logic [NUM_WIN-1:0] wait_q;
  logic [NUM_WIN-1:0] hold_q;
  logic               skip_q;
  logic               last_q;
  logic               cut;
  seq_t               end_psn;

  always_comb begin
    cursor_o = '0;
    out_o    = '0;
    cut      = 1'b0;
    end_psn  = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (win_q == win_e'(w)) begin
        cursor_o = ctx_i.win[w].resend_desc;
        out_o    = ctx_i.win[w].out;
        cut      = ctx_i.win[w].resend_cut;
        end_psn  = ctx_i.win[w].resend_end;
      end
    end
  end

  // The step onto the end of the walk frees the new packets it held
  always_ff @(posedge clk_i) begin
    if (dec_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        wait_q[w] <= serve_i && live[w] && (pick_win != win_e'(w));
      end
      hold_q <= hold;
      win_q  <= pick_win;
      psn_q  <= pick_psn;
    end

    if (look_i) begin
      skip_q <= acked_i[cursor_o[AW-1:0]] || queued_i[cursor_o[AW-1:0]];
      last_q <= (cursor_o == out_o.tail) || (cut && ((psn_q + 1'b1) == end_psn));
    end

    if (step_i) begin
      psn_q <= psn_q + 1'b1;
      if (last_q) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          if (win_q == win_e'(w)) hold_q[w] <= 1'b0;
        end
        if (ctx_i.ordered && !wait_q[WIN_REQ] && !wait_q[WIN_DATA]) begin
          hold_q[WIN_REQ]  <= 1'b0;
          hold_q[WIN_DATA] <= 1'b0;
        end
      end
    end
  end

  assign win_o  = win_q;
  assign psn_o  = psn_q;
  assign wait_o = wait_q;
  assign hold_o = hold_q;
  assign skip_o = skip_q;
  assign last_o = last_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_pick_live, dec_i && pick_o |-> ((live & (NUM_WIN'(1) << pick_win)) != '0), clk_i,
              rst_ni)

endmodule
