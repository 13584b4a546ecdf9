// =============================================================================
// hrm_ack_proc_upd.sv : window and slot updates of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_upd
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Held context and RNR slots
    input tx_ctx_t               ctx_i,
    input slot_t   [NUM_WIN-1:0] slots_i,
    input time_t                 now_i,

    // Refusal of the examined packet
    input  desc_psn_t               psn_i,
    input  desc_t                   desc_i,
    input  logic                    slot_keep_i,
    input  time_t                   retry_ns_i,
    output tx_win_t [NUM_WIN-1:0]   refuse_win_o,
    output slot_t   [NUM_WIN-1:0]   refuse_slots_o,

    // RNR expiry of one window
    input  win_e                    rnr_w_i,
    input  logic                    rnr_kept_i,
    output tx_win_t [NUM_WIN-1:0]   expiry_win_o,
    output slot_t   [NUM_WIN-1:0]   expiry_slots_o,

    // Whole-window resend: cursors of the windows given
    input  logic    [NUM_WIN-1:0]   cur_set_i,
    output tx_win_t [NUM_WIN-1:0]   cursor_win_o,

    // Karn mark after a send
    input  win_e                    send_win_i,
    input  seq_t                    send_psn_i,
    output tx_win_t [NUM_WIN-1:0]   sent_win_o
);

  // ===========================================================================
  // Refusal
  // ===========================================================================

  // The slot keeps the earlier packet. A walk under way is cut at the kept
  // packet, so it still resends what lies below it.
  always_comb begin
    refuse_win_o   = ctx_i.win;
    refuse_slots_o = slots_i;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (psn_i.window == win_e'(w)) begin
        automatic seq_t kept;
        kept = slot_keep_i ? slots_i[w].psn : psn_i.psn;
        refuse_slots_o[w].state  = SLOT_REFUSED;
        refuse_slots_o[w].expiry = now_i + retry_ns_i;
        refuse_slots_o[w].psn    = kept;
        if (!slot_keep_i) refuse_slots_o[w].desc = desc_i;
        refuse_win_o[w].refused = 1'b1;
        if (!ctx_i.win[w].resend) begin
          refuse_win_o[w].resend_cut = 1'b0;
        end else if (!ctx_i.win[w].resend_cut || seq_lt(kept, ctx_i.win[w].resend_end)) begin
          refuse_win_o[w].resend_cut = 1'b1;
          refuse_win_o[w].resend_end = kept;
        end
      end
    end
  end

  // ===========================================================================
  // RNR expiry
  // ===========================================================================

  // The kept packet goes again alone, or, acknowledged during the delay,
  // the rest of the window follows through the connection's own picks
  always_comb begin
    expiry_win_o   = ctx_i.win;
    expiry_slots_o = slots_i;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (rnr_w_i == win_e'(w)) begin
        expiry_win_o[w].refused = 1'b0;
        if (rnr_kept_i) begin
          expiry_slots_o[w].state = SLOT_WAITING;
        end else begin
          expiry_slots_o[w].state = SLOT_EMPTY;
          if (ctx_i.win[w].out.valid) begin
            expiry_win_o[w].resend      = 1'b1;
            expiry_win_o[w].resend_fill = 1'b0;
            expiry_win_o[w].resend_desc = ctx_i.win[w].out.head;
            expiry_win_o[w].resend_rsn_ok = 1'b0;
            expiry_win_o[w].resend_psn  = ctx_i.win[w].una;
            expiry_win_o[w].resend_cut  = 1'b0;
            expiry_win_o[w].retx_valid  = 1'b1;
            expiry_win_o[w].retx_hi     = ctx_i.win[w].next - seq_t'(1);
            expiry_win_o[w].rack_cnt    = DWIN_W'(ctx_i.win[w].next - ctx_i.win[w].una);
            expiry_win_o[w].rack_desc   = ctx_i.win[w].out.tail;
            expiry_win_o[w].rack_wait   = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Resend cursors
  // ===========================================================================

  // A cursor starts at the list head. A refused window's walk ends below
  // its kept packet, which waits out its delay. A walk to the tail moves
  // the loss search past every outstanding packet as it starts, as the
  // resend after a refusal does.
  always_comb begin
    cursor_win_o = ctx_i.win;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (cur_set_i[w]) begin
        automatic seq_t last;
        last = ctx_i.win[w].refused ? slots_i[w].psn : ctx_i.win[w].next;
        cursor_win_o[w].resend      = 1'b1;
        cursor_win_o[w].resend_desc = ctx_i.win[w].out.head;
        cursor_win_o[w].resend_rsn_ok = 1'b0;
        cursor_win_o[w].resend_psn  = ctx_i.win[w].una;
        cursor_win_o[w].resend_cut  = ctx_i.win[w].refused;
        cursor_win_o[w].resend_end  = last;
        cursor_win_o[w].retx_valid  = 1'b1;
        cursor_win_o[w].retx_hi     = last - seq_t'(1);
        if (!ctx_i.win[w].refused) begin
          cursor_win_o[w].rack_cnt  = DWIN_W'(ctx_i.win[w].next - ctx_i.win[w].una);
          cursor_win_o[w].rack_desc = ctx_i.win[w].out.tail;
          cursor_win_o[w].rack_wait = 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Karn mark
  // ===========================================================================

  always_comb begin
    sent_win_o = ctx_i.win;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (send_win_i == win_e'(w)) begin
        if (!ctx_i.win[w].retx_valid || seq_lt(ctx_i.win[w].retx_hi, send_psn_i)) begin
          sent_win_o[w].retx_hi = send_psn_i;
        end
        sent_win_o[w].retx_valid = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A cursor is set only on a list that holds packets
  `HRM_ASSERT(a_cursor_on_list, (cur_set_i != '0) |-> ((cur_set_i & ~{ctx_i.win[2].out.valid,
              ctx_i.win[1].out.valid, ctx_i.win[0].out.valid}) == '0), clk_i, rst_ni)

endmodule
