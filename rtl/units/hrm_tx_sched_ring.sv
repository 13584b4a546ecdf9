// =============================================================================
// hrm_tx_sched_ring.sv : eligible ring and timing-wheel pacer
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_ring
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN   = 1024,
    parameter  int unsigned NUM_REQ    = 8,
    parameter  int unsigned PACE_SLOTS = 128,
    parameter  int unsigned PACE_SHIFT = 6,
    localparam int unsigned CIW        = $clog2(NUM_CONN),
    localparam int unsigned SLOT_TW    = TIME_W - PACE_SHIFT,
    localparam int unsigned RND_W      = 4
) (
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // Appends to the ring or inserts into a pacer slot
    input  logic [NUM_REQ-1:0]              op_valid_i,
    output logic [NUM_REQ-1:0]              op_ready_o,
    input  logic [NUM_REQ-1:0][    CIW-1:0] op_conn_i,
    input  logic [NUM_REQ-1:0]              op_pace_i,
    input  logic [NUM_REQ-1:0]              op_rs_i,
    input  logic [NUM_REQ-1:0][SLOT_TW-1:0] op_slot_i,
    // A pick's requeue names the round it was popped in
    input  logic [NUM_REQ-1:0]              op_requeue_i,
    input  logic [NUM_REQ-1:0][  RND_W-1:0] op_round_i,
    // A pick of an earlier round is still running
    input  logic                            hold_i,

    // Ring head to a free pick, the resend ring first
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [  CIW-1:0] pop_conn_o,
    output logic             pop_rs_o,
    output logic [RND_W-1:0] round_o
);

  localparam int unsigned SIW = $clog2(PACE_SLOTS);

  // ===========================================================================
  // State
  // ===========================================================================

  // Two rounds: picks pop the current one, every append goes to the next
  logic [           1:0] ring_valid_q;
  logic [       CIW-1:0] ring_head_q  [         2];
  logic [       CIW-1:0] ring_tail_q  [         2];
  logic                  cur_q;
  logic [     RND_W-1:0] round_q;
  logic                  head_pend_q;

  logic [PACE_SLOTS-1:0] slot_valid_q;
  logic [       CIW-1:0] slot_head_q  [PACE_SLOTS];
  logic [       CIW-1:0] slot_tail_q  [PACE_SLOTS];
  logic [   SLOT_TW-1:0] sweep_q;

  logic lk_re, lk_we;
  logic [CIW-1:0] lk_raddr, lk_waddr, lk_wdata, lk_rdata;

  // Resend ring, with a link RAM of its own
  logic           rs_valid_q;
  logic           rs_pend_q;
  logic [CIW-1:0] rs_head_q;
  logic [CIW-1:0] rs_tail_q;

  logic rs_re, rs_we;
  logic [CIW-1:0] rs_rdata, rs_wdata;

  // ===========================================================================
  // Link RAM, one next pointer per connection
  // ===========================================================================

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(CIW)
  ) u_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (lk_re),
      .raddr_i(lk_raddr),
      .rdata_o(lk_rdata),
      .we_i   (lk_we),
      .waddr_i(lk_waddr),
      .wdata_i(lk_wdata)
  );

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(CIW)
  ) u_rs_link (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rs_re),
      .raddr_i(rs_head_q),
      .rdata_o(rs_rdata),
      .we_i   (rs_we),
      .waddr_i(rs_tail_q),
      .wdata_i(rs_wdata)
  );

  // ===========================================================================
  // Pop
  // ===========================================================================

  // The eligible ring waits while the resend ring has members, including
  // the cycle its next head is read
  logic pop, pop_last, nxt, swap;
  logic rs_pop, rs_pop_last;

  assign nxt         = !cur_q;
  assign pop_rs_o    = rs_valid_q;
  assign pop_valid_o = rs_valid_q ? !rs_pend_q : (ring_valid_q[cur_q] && !head_pend_q);
  assign pop_conn_o  = rs_valid_q ? rs_head_q : ring_head_q[cur_q];
  assign round_o     = round_q;
  assign rs_pop      = pop_valid_o && pop_ready_i && rs_valid_q;
  assign rs_pop_last = rs_pop && (rs_head_q == rs_tail_q);
  assign pop         = pop_valid_o && pop_ready_i && !rs_valid_q;
  assign pop_last    = pop && (ring_head_q[cur_q] == ring_tail_q[cur_q]);
  assign rs_re       = rs_pop && !rs_pop_last;

  // Read the next head; it lands one cycle later
  assign lk_re       = pop && !pop_last;
  assign lk_raddr    = ring_head_q[cur_q];

  // ===========================================================================
  // Wheel sweep
  // ===========================================================================

  logic [SLOT_TW-1:0] now_slot_q, sweep_lag;
  logic [SIW-1:0] cur_idx;
  logic sweep_due, cur_valid, wheel_empty;

  // The sweep runs one cycle behind the time input, which keeps that input
  // off the ready outputs. A due slot is spliced one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_slot_q <= '0;
    end else begin
      now_slot_q <= now_i[TIME_W-1:PACE_SHIFT];
    end
  end

  assign sweep_lag   = now_slot_q - sweep_q;
  assign sweep_due   = !sweep_lag[SLOT_TW-1];
  assign cur_idx     = sweep_q[SIW-1:0];
  assign cur_valid   = slot_valid_q[cur_idx];
  assign wheel_empty = (slot_valid_q == '0);

  // ===========================================================================
  // Operation select, registered; a due slot splices first
  // ===========================================================================

  logic               splice;
  logic [NUM_REQ-1:0] grant;
  logic op_take, op_fire;
  logic opq_valid_q, opq_pace_q, opq_requeue_q, opq_rs_q;
  logic [    CIW-1:0] opq_conn_q;
  logic [SLOT_TW-1:0] opq_slot_q;
  logic [  RND_W-1:0] opq_round_q;

  assign splice = sweep_due && cur_valid;

  hrm_rr_arb #(
      .N(NUM_REQ)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (op_valid_i),
      .advance_i(op_take),
      .grant_o  (grant)
  );

  assign op_fire    = opq_valid_q && !splice;
  assign op_take    = (grant != '0) && (!opq_valid_q || op_fire);
  assign op_ready_o = op_take ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opq_valid_q <= 1'b0;
    end else if (op_take) begin
      opq_valid_q <= 1'b1;
    end else if (op_fire) begin
      opq_valid_q <= 1'b0;
    end
  end

  // One-hot select of the granted operation
  logic [    CIW-1:0] sel_conn;
  logic               sel_pace, sel_requeue, sel_rs;
  logic [SLOT_TW-1:0] sel_slot;
  logic [  RND_W-1:0] sel_round;

  always_comb begin
    sel_conn    = '0;
    sel_pace    = 1'b0;
    sel_rs      = 1'b0;
    sel_slot    = '0;
    sel_requeue = 1'b0;
    sel_round   = '0;
    for (int unsigned i = 0; i < NUM_REQ; i++) begin
      if (grant[i]) begin
        sel_conn    = sel_conn | op_conn_i[i];
        sel_pace    = sel_pace | op_pace_i[i];
        sel_rs      = sel_rs | op_rs_i[i];
        sel_slot    = sel_slot | op_slot_i[i];
        sel_requeue = sel_requeue | op_requeue_i[i];
        sel_round   = sel_round | op_round_i[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_take) begin
      opq_conn_q    <= sel_conn;
      opq_pace_q    <= sel_pace;
      opq_rs_q      <= sel_rs;
      opq_slot_q    <= sel_slot;
      opq_requeue_q <= sel_requeue;
      opq_round_q   <= sel_round;
    end
  end

  // Pacer slot of an insert, kept within one lap of the sweep
  logic [    CIW-1:0] op_conn;
  logic [SLOT_TW-1:0] op_off;
  logic [    SIW-1:0] ins_idx;

  assign op_conn = opq_conn_q;
  assign op_off  = opq_slot_q - sweep_q;

  always_comb begin
    if (op_off[SLOT_TW-1]) begin
      ins_idx = cur_idx;
    end else if (op_off >= SLOT_TW'(PACE_SLOTS)) begin
      ins_idx = cur_idx - 1'b1;
    end else begin
      ins_idx = opq_slot_q[SIW-1:0];
    end
  end

  logic do_append, do_insert, ins_cur;
  logic tgt;

  logic rs_append, rs_live;

  assign rs_append = op_fire && opq_rs_q;
  assign do_append = op_fire && !opq_rs_q && !opq_pace_q;
  assign do_insert = op_fire && !opq_rs_q && opq_pace_q;

  // Resend ring: an append links behind the tail, unless the ring is
  // empty or its only member leaves in this cycle
  assign rs_live   = rs_valid_q && !rs_pop_last;
  assign rs_we     = rs_append && rs_live;
  assign rs_wdata  = opq_conn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rs_valid_q <= 1'b0;
      rs_pend_q  <= 1'b0;
    end else begin
      rs_pend_q <= rs_re;
      if (rs_append) begin
        rs_valid_q <= 1'b1;
      end else if (rs_pop_last) begin
        rs_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rs_pend_q) rs_head_q <= rs_rdata;
    if (rs_append) begin
      rs_tail_q <= opq_conn_q;
      if (!rs_live) rs_head_q <= opq_conn_q;
    end
  end
  assign ins_cur = do_insert && (ins_idx == cur_idx);

  // Wakes and due slots join the next round. A requeue joins the round
  // after its own pick's, which is the current one once the rounds moved
  // on, so a long pick never skips a round.
  assign tgt = (do_append && opq_requeue_q && (opq_round_q != round_q)) ? cur_q : nxt;

  // The next round starts once the current one is empty and the picks of
  // the round before have ended, with their requeues applied. Picks of two
  // rounds share the command slots in turn, so a round started earlier
  // would let a light connection take a second turn while a heavy one still
  // sends, and the slots, not the weights, would set the shares.
  logic late_requeue;

  assign late_requeue = opq_valid_q && opq_requeue_q && !opq_pace_q && !opq_rs_q &&
                        (opq_round_q != round_q);
  assign swap = !ring_valid_q[cur_q] && ring_valid_q[nxt] && !(do_append && (tgt == cur_q)) &&
                !hold_i && !late_requeue;

  // ===========================================================================
  // Link writes and list updates
  // ===========================================================================

  logic ring_live;

  // Popping the only member empties the ring before any append
  assign ring_live = ring_valid_q[tgt] && !(pop_last && (tgt == cur_q));

  always_comb begin
    lk_we    = 1'b0;
    lk_waddr = ring_tail_q[tgt];
    lk_wdata = op_conn;
    if (splice) begin
      lk_we    = ring_live;
      lk_wdata = slot_head_q[cur_idx];
    end else if (do_append) begin
      lk_we = ring_live;
    end else if (do_insert) begin
      lk_we    = slot_valid_q[ins_idx];
      lk_waddr = slot_tail_q[ins_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_valid_q <= '0;
      cur_q        <= 1'b0;
      round_q      <= '0;
      head_pend_q  <= 1'b0;
      slot_valid_q <= '0;
      sweep_q      <= '0;
    end else begin
      head_pend_q <= lk_re;
      if (pop_last) begin
        ring_valid_q[cur_q] <= 1'b0;
      end
      if (swap) begin
        cur_q   <= nxt;
        round_q <= round_q + 1'b1;
      end

      if (splice || do_append) begin
        ring_valid_q[tgt] <= 1'b1;
      end

      // Sweep: splice a due slot, step over an empty one, or catch up
      if (splice) begin
        slot_valid_q[cur_idx] <= 1'b0;
        sweep_q               <= sweep_q + 1'b1;
      end else if (do_insert) begin
        slot_valid_q[ins_idx] <= 1'b1;
        if (sweep_due && !cur_valid && !ins_cur) begin
          sweep_q <= sweep_q + 1'b1;
        end
      end else if (wheel_empty) begin
        sweep_q <= now_slot_q;
      end else if (sweep_due && !cur_valid) begin
        sweep_q <= sweep_q + 1'b1;
      end
    end
  end

  // Ring and slot heads and tails carry no reset; valid bits guard them
  always_ff @(posedge clk_i) begin
    // Head follows the link read
    if (head_pend_q) begin
      ring_head_q[cur_q] <= lk_rdata;
    end
    if (splice) begin
      ring_tail_q[tgt] <= slot_tail_q[cur_idx];
      if (!ring_live) ring_head_q[tgt] <= slot_head_q[cur_idx];
    end else if (do_append) begin
      ring_tail_q[tgt] <= op_conn;
      if (!ring_live) ring_head_q[tgt] <= op_conn;
    end

    if (do_insert) begin
      slot_tail_q[ins_idx] <= op_conn;
      if (!slot_valid_q[ins_idx]) begin
        slot_head_q[ins_idx] <= op_conn;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_pop_member, pop |-> ring_valid_q[cur_q], clk_i, rst_ni)
  `HRM_ASSERT(a_no_swap_pending, swap |-> !head_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_one_grant, $onehot0(op_ready_o), clk_i, rst_ni)
  `HRM_ASSERT(a_slot_in_range, opq_valid_q |-> (int'(opq_conn_q) < int'(NUM_CONN)), clk_i, rst_ni)

`ifdef HRM_ASSERTIONS
  // Shadow membership: a connection sits on the ring or one slot at most once
  logic member_q[NUM_CONN];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_CONN; c++) member_q[c] <= 1'b0;
    end else begin
      if (pop) begin
        member_q[pop_conn_o] <= 1'b0;
      end
      if (op_fire && !opq_rs_q) begin
        member_q[op_conn] <= 1'b1;
      end
    end
  end

  `HRM_ASSERT(a_no_double_queue, op_fire && !opq_rs_q |-> !member_q[op_conn], clk_i, rst_ni)
  `HRM_ASSERT(a_pop_is_member, pop |-> member_q[pop_conn_o], clk_i, rst_ni)

  // The resend ring holds a connection once at most
  logic rs_member_q[NUM_CONN];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_CONN; c++) rs_member_q[c] <= 1'b0;
    end else begin
      if (rs_pop) rs_member_q[pop_conn_o] <= 1'b0;
      if (rs_append) rs_member_q[op_conn] <= 1'b1;
    end
  end

  `HRM_ASSERT(a_rs_no_double_queue, rs_append |-> !rs_member_q[op_conn], clk_i, rst_ni)
  `HRM_ASSERT(a_rs_pop_is_member, rs_pop |-> rs_member_q[pop_conn_o], clk_i, rst_ni)
`endif
  `HRM_ASSERT(a_rs_pend_member, rs_pend_q |-> rs_valid_q, clk_i, rst_ni)

endmodule
