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
    input  logic        shift_i,
    input  logic        cap_i,
    input  logic  [3:0] backoff_i,
    input  logic        tlp_first_i,
    input  logic        defer_i,
    input  time_t       defer_at_i,
    output time_t       rto_o,
    output time_t       rto_expiry_o,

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

  assign rto_shift_d = {32'd0, cfg_i.rto_min_ns} << backoff_i;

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
  // newest send
  assign rto_expiry_o = defer_i ? defer_at_i :
      now_i + ((tlp_first_i && (cfg_i.tlp_ns < rto_q)) ? cfg_i.tlp_ns : rto_q);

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
