// =============================================================================
// hrm_ack_proc_check.sv : NACK validation and window tests of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_check
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Held context and job
    input tx_ctx_t   ctx_i,
    input conn_t     conn_i,
    input hdr_nack_t nack_i,

    // Examined descriptor and the slots of the connection
    input desc_static_t               st_i,
    input desc_psn_t                  psn_i,
    input slot_t        [NUM_WIN-1:0] slots_i,

    // Windows the walks are at
    input win_e               rnr_w_i,
    input win_e               rk_w_i,
    input logic [NUM_WIN-1:0] rk_set_i,
    input logic [NUM_WIN-1:0] rs_set_i,

    // Descriptor tests
    output logic desc_valid_o,
    output logic nack_match_o,
    output logic slot_keep_o,

    // Window tests
    output logic [NUM_WIN-1:0] win_busy_o,
    output logic [NUM_WIN-1:0] win_refused_o,
    output logic [NUM_WIN-1:0] win_wait_o,
    output logic [NUM_WIN-1:0] win_waiting_o,
    output logic [NUM_WIN-1:0] win_resend_o,
    output logic [NUM_WIN-1:0] win_need_o,

    // Slot and windows of the walks
    output slot_t   rnr_slot_o,
    output tx_win_t rnr_win_o,
    output tx_win_t rk_win_o,
    output win_e    rk_next_o,
    output tx_win_t rk_nwin_o,
    output win_e    rs_next_o,
    output tx_win_t rs_win_o
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic in_window(seq_t una, seq_t next, seq_t psn);
    return seq_le(una, psn) && seq_lt(psn, next);
  endfunction

  // Lowest window of a set
  function automatic win_e first_win(logic [NUM_WIN-1:0] set);
    first_win = WIN_DATA;
    for (int w = NUM_WIN - 1; w >= 0; w--) begin
      if (set[w]) first_win = win_e'(w);
    end
  endfunction

  // Window state and slot of a window, by a constant-indexed select
  function automatic tx_win_t win_of(tx_win_t [NUM_WIN-1:0] wins, win_e window);
    win_of = wins[WIN_DATA];
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (window == win_e'(w)) win_of = wins[w];
    end
  endfunction

  // One-hot bit of a window, zero for the unused code
  function automatic logic [NUM_WIN-1:0] win_bit(win_e window);
    win_bit = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (window == win_e'(w)) win_bit[w] = 1'b1;
    end
  endfunction

  function automatic slot_t slot_of(slot_t [NUM_WIN-1:0] slots, win_e window);
    slot_of = slots[WIN_DATA];
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (window == win_e'(w)) slot_of = slots[w];
    end
  endfunction

  // ===========================================================================
  // Descriptor tests
  // ===========================================================================

  // Outstanding test of the examined descriptor
  logic    psn_win_ok;
  tx_win_t psn_win;
  assign psn_win_ok   = (psn_i.window == WIN_DATA) || (psn_i.window == WIN_REQ) ||
                        (psn_i.window == WIN_PDATA);
  assign psn_win = win_of(ctx_i.win, psn_i.window);
  assign desc_valid_o = psn_win_ok && (st_i.conn == conn_i) && (st_i.gen == ctx_i.gen) && in_window(
      psn_win.una, psn_win.next, psn_i.psn
  );

  assign nack_match_o = (nack_i.dst_cid.gen == ctx_i.gen) && (psn_i.psn == nack_i.psn) &&
                        (psn_i.window == nack_i.flags.window) && (st_i.rsn == nack_i.rsn);

  // A refusal keeps the earlier packet still outstanding in its slot. A
  // kept packet acknowledged during its delay stays as well, because the
  // packets refused since it may lie below the new one, and the expiry then
  // sends the window again from its base.
  slot_t slot_w;
  assign slot_w = slot_of(slots_i, psn_i.window);
  assign slot_keep_o = (slot_w.state != SLOT_EMPTY) &&
      (seq_le(psn_win.una, slot_w.psn) ? seq_lt(slot_w.psn, psn_i.psn) : (slot_w.state == SLOT_REFUSED));

  // ===========================================================================
  // Window tests
  // ===========================================================================

  // Outstanding windows, those a refusal exempts from the RTO, and those
  // with a resend walk under way
  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      win_busy_o[w]    = (ctx_i.win[w].una != ctx_i.win[w].next);
      win_refused_o[w] = ctx_i.win[w].refused;
      win_resend_o[w]  = ctx_i.win[w].resend;
    end
  end

  // Windows with packets to resend. A refused window has those below its
  // kept packet, which waits out its delay and leaves on its own.
  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      automatic logic below;
      below = (slots_i[w].state == SLOT_REFUSED) &&
              seq_lt(ctx_i.win[w].una, slots_i[w].psn) &&
              seq_lt(slots_i[w].psn, ctx_i.win[w].next);
      win_need_o[w] = win_busy_o[w] && ctx_i.win[w].out.valid && (!win_refused_o[w] || below);
    end
  end

  // Windows whose loss search stopped at an outstanding packet. The push at
  // the push-data base counts only once a later push is data-acknowledged.
  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      automatic tx_win_t win;
      automatic logic    left;
      automatic logic    kept;
      automatic logic    base_ok;
      win = ctx_i.win[w];
      left = seq_t'(win.rack_cnt) < seq_off(win.next, win.una);
      kept = ((slots_i[w].state == SLOT_REFUSED) || (slots_i[w].state == SLOT_WAITING)) &&
             in_window(win.una, win.next, slots_i[w].psn);
      base_ok = (win_e'(w) != WIN_DATA) || (win.rack_cnt != '0) || (win.mark_acked != '0);
      win_wait_o[w] = win.rack_wait;
      win_waiting_o[w] = win_wait_o[w] && left && !win.refused && !win.resend && !kept && base_ok;
    end
  end

  // ===========================================================================
  // Walk selects
  // ===========================================================================

  assign rnr_slot_o = slot_of(slots_i, rnr_w_i);
  assign rnr_win_o  = win_of(ctx_i.win, rnr_w_i);
  assign rk_win_o   = win_of(ctx_i.win, rk_w_i);
  assign rk_next_o  = first_win(rk_set_i);
  assign rk_nwin_o  = win_of(ctx_i.win, rk_next_o);
  assign rs_next_o  = first_win(rs_set_i);
  assign rs_win_o   = win_of(ctx_i.win, rs_next_o);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_rk_next_in_set, (rk_set_i != '0) |-> ((rk_set_i & win_bit(rk_next_o)) != '0), clk_i,
              rst_ni)
  `HRM_ASSERT(a_rs_next_in_set, (rs_set_i != '0) |-> ((rs_set_i & win_bit(rs_next_o)) != '0), clk_i,
              rst_ni)

endmodule
