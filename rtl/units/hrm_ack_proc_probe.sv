// =============================================================================
// hrm_ack_proc_probe.sv : probe gate of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_probe
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // A new job clears the verdict, a start reads the windows given. With
    // last set it reads the last packet of the resend walks instead, and
    // times it against the current RTO.
    input  logic                  clear_i,
    input  logic                  start_i,
    input  logic    [NUM_WIN-1:0] set_i,
    input  logic    [NUM_WIN-1:0] kept_tail_i,
    input  logic                  last_i,
    input  time_t                 rto_i,
    input  tx_ctx_t               ctx_i,
    output logic                  active_o,
    output logic                  done_o,

    // Send times of each window's newest packet and of a head sent again
    output desc_t            desc_o,
    output logic             time_rd_o,
    input  logic             tm_rsp_valid_i,
    input  time_t            tm_sent_i,
    input  logic  [POOL-1:0] unsent_i,

    // Put off: the timer is armed again for REG_TLP after the newest send,
    // or for the RTO after the last resend
    output logic  defer_o,
    output time_t defer_at_o,

    // Every newest packet was sent again already, so this probe is the last
    output logic again_o,

    // Heads found lost again, taken one at a time by the probe
    output logic  [NUM_WIN-1:0] lost_o,
    output desc_t               lost_head_o,
    input  logic                lost_take_i
);

  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  typedef enum logic [2:0] {
    G_IDLE,
    G_NEXT,
    G_RD,
    G_WAIT,
    G_LOST,
    G_LAST
  } gate_state_e;

  gate_state_e               state_q;
  logic        [NUM_WIN-1:0] set_q;
  logic                      any_q;
  logic                      timed_q;
  logic                      unsent_q;
  time_t                     sent_q;
  logic                      done_q;
  logic                      defer_q;
  time_t                     defer_at_q;
  desc_t                     desc_q;

  // Karn mark of the window read, against its newest PSN
  logic                      again_q;
  logic                      marked_q;
  seq_t                      mark_q;
  seq_t                      newest_q;

  // Head of the window read, and whether it may be lost again
  logic        [NUM_WIN-1:0] win_q;
  desc_t                     head_q;
  logic                      check_q;
  logic                      head_rd_q;
  time_t                     rack_q;
  time_t                     head_at_q;
  logic        [NUM_WIN-1:0] lost_q;

  // Last resend of the walks, still outstanding
  logic                      last_q;
  tx_win_t                   last_win;
  seq_t                      last_off;
  seq_t                      last_infl;

  // ===========================================================================
  // Lowest window left, and lowest lost head
  // ===========================================================================

  logic        [NUM_WIN-1:0] first;
  tx_win_t                   win;
  logic        [NUM_WIN-1:0] lost_first;

  assign first      = set_q & (~set_q + 1'b1);
  assign lost_first = lost_q & (~lost_q + 1'b1);

  always_comb begin
    win         = '0;
    lost_head_o = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (first[w]) win = ctx_i.win[w];
      if (lost_first[w]) lost_head_o = ctx_i.win[w].out.head;
    end
  end

  always_comb begin
    last_win = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (ctx_i.rs_last_win == win_e'(w)) last_win = ctx_i.win[w];
    end
  end

  assign last_off  = ctx_i.rs_last_psn - last_win.una;
  assign last_infl = last_win.next - last_win.una;

  time_t span;

  assign span = last_q ? rto_i : cfg_i.tlp_ns;

  // A first send waits to leave while its flop is set. A resend still
  // waits while the send time in the store is older than its pick.
  logic waiting;

  assign waiting = last_q ? !time_le(ctx_i.rs_last_at, tm_sent_i) : unsent_i[desc_q[AW-1:0]];

  // ===========================================================================
  // Gate
  // ===========================================================================

  // While windows are stalled the gate times their newest packets alone,
  // because the newest packet of a window that is still acknowledged can
  // be fresh at every expiry and would put the probe off for good
  logic [NUM_WIN-1:0] stalled;
  logic [NUM_WIN-1:0] gate_set;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) stalled[w] = ctx_i.win[w].stalled;
    gate_set = ((set_i & stalled) != '0) ? (set_i & stalled) : set_i;
  end

  // A packet picked for its first send that has not left waits a full
  // REG_TLP from now
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= G_IDLE;
      set_q      <= '0;
      any_q      <= 1'b0;
      timed_q    <= 1'b0;
      unsent_q   <= 1'b0;
      sent_q     <= '0;
      done_q     <= 1'b0;
      defer_q    <= 1'b0;
      defer_at_q <= '0;
      again_q    <= 1'b0;
      marked_q   <= 1'b0;
      mark_q     <= '0;
      newest_q   <= '0;
      win_q      <= '0;
      check_q    <= 1'b0;
      head_rd_q  <= 1'b0;
      rack_q     <= '0;
      head_at_q  <= '0;
      lost_q     <= '0;
      last_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (clear_i) defer_q <= 1'b0;
      if (lost_take_i) lost_q <= lost_q & ~lost_first;

      case (state_q)
        G_IDLE: begin
          if (start_i) begin
            set_q    <= last_i ? '0 : gate_set;
            any_q    <= 1'b0;
            unsent_q <= 1'b0;
            again_q  <= 1'b1;
            lost_q   <= '0;
            last_q   <= last_i;
            check_q  <= 1'b0;
            head_rd_q <= 1'b0;
            state_q  <= last_i ? G_LAST : G_NEXT;
          end
        end

        // A last resend already acknowledged gives no reason to wait
        G_LAST: begin
          state_q <= (last_off < last_infl) ? G_RD : G_NEXT;
        end

        G_NEXT: begin
          if (set_q != '0) begin
            set_q <= set_q & ~first;
            marked_q <= win.retx_valid;
            mark_q <= win.retx_hi;
            newest_q <= win.next - seq_t'(1);
            timed_q <= ((first & kept_tail_i) == '0);
            win_q <= first;
            check_q   <= win.rack_valid && win.retx_valid && (win.retx_hi == win.una) &&
                         (win.out.head != win.out.tail);
            rack_q <= win.rack_sent;
            head_rd_q <= 1'b0;
            state_q <= G_RD;
          end else begin
            defer_q    <= any_q && (unsent_q || (time_sub(now_i, sent_q) < span));
            defer_at_q <= time_add(unsent_q ? now_i : sent_q, span);
            done_q     <= 1'b1;
            state_q    <= G_IDLE;
          end
        end

        // The newest packet was sent again when the Karn mark stands at it
        G_RD: begin
          if (!head_rd_q && (!marked_q || (mark_q != newest_q))) again_q <= 1'b0;
          state_q <= G_WAIT;
        end

        G_WAIT: begin
          if (tm_rsp_valid_i && head_rd_q) begin
            check_q   <= check_q && !unsent_i[desc_q[AW-1:0]];
            head_at_q <= tm_sent_i;
            state_q   <= G_LOST;
          end else if (tm_rsp_valid_i) begin
            // A kept packet at the tail of its window leaves again after
            // each refusal delay, so its send time would put off every
            // probe, and the RTO behind them, while the window is refused
            // at each resend
            if (timed_q || last_q) begin
              if (!any_q || time_le(sent_q, tm_sent_i)) sent_q <= tm_sent_i;
              any_q <= 1'b1;
              if (waiting) unsent_q <= 1'b1;
            end
            head_rd_q <= check_q;
            state_q   <= check_q ? G_RD : G_NEXT;
          end
        end

        // The loss search never returns to a packet it declared lost, so a
        // head whose copy was lost again would wait for the RTO. Any packet
        // reported received that left after the copy makes it lost, because
        // the context keeps no time of that report to run REG_REORDER from.
        G_LOST: begin
          if (check_q && !time_le(rack_q, head_at_q)) lost_q <= lost_q | win_q;
          state_q <= G_NEXT;
        end

        default: state_q <= G_IDLE;
      endcase
    end
  end

  // Payload registers without reset
  always_ff @(posedge clk_i) begin
    if ((state_q == G_IDLE) && start_i && last_i) begin
      desc_q <= ctx_i.rs_last_desc;
    end else if ((state_q == G_NEXT) && (set_q != '0)) begin
      desc_q <= win.out.tail;
      head_q <= win.out.head;
    end else if ((state_q == G_WAIT) && tm_rsp_valid_i && !head_rd_q && check_q) begin
      desc_q <= head_q;
    end
  end

  assign active_o   = (state_q != G_IDLE);
  assign done_o     = done_q;
  assign desc_o     = desc_q;
  assign time_rd_o  = (state_q == G_RD);
  assign defer_o    = defer_q;
  assign defer_at_o = defer_at_q;
  assign again_o    = again_q;
  assign lost_o     = lost_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_start_idle, start_i |-> (state_q == G_IDLE), clk_i, rst_ni)
  `HRM_ASSERT(a_tm_rsp_expected, tm_rsp_valid_i |-> (state_q == G_WAIT), clk_i, rst_ni)
  `HRM_ASSERT(a_some_window, start_i && !last_i |-> (set_i != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_lost_after_head_read, (state_q == G_LOST) |-> head_rd_q, clk_i, rst_ni)
  `HRM_ASSERT(a_take_lost, lost_take_i |-> (lost_q != '0) && !active_o, clk_i, rst_ni)
  `HRM_ASSERT(a_lost_one_window, $onehot0(win_q), clk_i, rst_ni)
  `HRM_ASSERT(a_last_known, start_i && last_i |-> ctx_i.rs_last_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_last_no_lost, last_q |-> (lost_q == '0), clk_i, rst_ni)

endmodule
