// =============================================================================
// hrm_ack_proc_arm.sv : timer expiries of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_arm
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Retransmission timer: shift, cap, then the expiry
    input  tx_ctx_t ctx_i,
    input  logic    shift_i,
    input  logic    cap_i,
    input  logic    tlp_first_i,
    input  logic    reorder_i,
    input  logic    defer_i,
    input  time_t   defer_at_i,
    output time_t   rto_o,
    output time_t   rto_expiry_o,

    // Write-back, with the expiry armed by the job as retx_at
    input  logic    start_i,
    input  logic    arm_i,
    output tx_ctx_t wb_ctx_o,

    // RNR timer: earliest expiry of the refused windows
    input  logic                rnr_first_i,
    input  logic  [        1:0] rnr_defer_i,
    input  slot_t [NUM_WIN-1:0] slots_i,
    output logic                rnr_valid_o,
    output time_t               rnr_expiry_o
);

  // ===========================================================================
  // Retransmission timer
  // ===========================================================================

  logic  [63:0] rto_shift_d;
  logic  [63:0] rto_shift_q;
  time_t        rto_q;

  assign rto_shift_d = {32'd0, cfg_i.rto_min_ns} << ctx_i.rto_backoff;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rto_shift_q <= '0;
      rto_q       <= '0;
    end else begin
      if (shift_i) rto_shift_q <= rto_shift_d;
      if (cap_i) begin
        rto_q <= ((rto_shift_q[63:32] != '0) || (rto_shift_q[31:0] > cfg_i.rto_max_ns)) ?
            cfg_i.rto_max_ns : rto_shift_q[31:0];
      end
    end
  end

  assign rto_o = rto_q;

  // After a reorder expiry or a first probe, a probe still due keeps its
  // own time, and a probe put off by the gate runs to REG_TLP after the
  // newest send. A reorder expiry moves the timer no later than the
  // expiry of a stalled window that did not wait for it. The windows are
  // taken as the job starts, before it clears the waits, and the expiry
  // is compared as an offset from now, beside the sum.
  time_t span;
  time_t rto_next;
  time_t ahead;
  logic  reorder_q;
  logic  others_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reorder_q <= 1'b0;
      others_q  <= 1'b0;
    end else begin
      reorder_q <= reorder_i;
      if (reorder_i && !reorder_q) begin
        others_q <= 1'b0;
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          if (ctx_i.win[w].stalled && !ctx_i.win[w].rack_wait) others_q <= 1'b1;
        end
      end
    end
  end

  assign span = (tlp_first_i && (cfg_i.tlp_ns < rto_q)) ? cfg_i.tlp_ns : rto_q;
  assign rto_next = now_i + span;
  assign ahead = time_sub(ctx_i.retx_at, now_i);
  assign rto_expiry_o = defer_i ? defer_at_i :
      (reorder_i && others_q && (ahead[TIME_W-1] || (ahead <= span))) ? ctx_i.retx_at : rto_next;

  logic  armed_q;
  time_t armed_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q    <= 1'b0;
      armed_at_q <= '0;
    end else if (start_i) begin
      armed_q <= 1'b0;
    end else if (arm_i) begin
      armed_q    <= 1'b1;
      armed_at_q <= rto_expiry_o;
    end
  end

  always_comb begin
    wb_ctx_o = ctx_i;
    if (armed_q) wb_ctx_o.retx_at = armed_at_q;
  end

  // ===========================================================================
  // RNR timer
  // ===========================================================================

  logic  arm_valid_q;
  time_t arm_time_q;

  // Earlier of the first two windows, then the third against it. A window
  // whose kept packet waits for the other one is left out.
  logic [1:0] due;

  assign due[0] = (slots_i[0].state == SLOT_REFUSED) && !rnr_defer_i[0];
  assign due[1] = (slots_i[1].state == SLOT_REFUSED) && !rnr_defer_i[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_valid_q <= 1'b0;
      arm_time_q  <= '0;
    end else if (rnr_first_i) begin
      arm_valid_q <= due[0] || due[1];
      if (due[0] && (!due[1] || time_le(slots_i[0].expiry, slots_i[1].expiry))) begin
        arm_time_q <= slots_i[0].expiry;
      end else begin
        arm_time_q <= slots_i[1].expiry;
      end
    end
  end

  assign rnr_valid_o = (slots_i[2].state == SLOT_REFUSED) || arm_valid_q;
  assign rnr_expiry_o = ((slots_i[2].state == SLOT_REFUSED) && (!arm_valid_q || time_le(
      slots_i[2].expiry, arm_time_q
  ))) ? slots_i[2].expiry : arm_time_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_rto_capped, cap_i |=> (rto_q <= cfg_i.rto_max_ns) || $changed(cfg_i.rto_max_ns),
              clk_i, rst_ni)
  `HRM_ASSERT(a_one_step, !(shift_i && cap_i), clk_i, rst_ni)

endmodule
