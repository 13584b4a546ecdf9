// =============================================================================
// hrm_ack_proc_job_wins.sv : slots and windows left to serve for a job
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_job_wins
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Window tests and the descriptor under examination
    input chk_t            chk_i,
    input desc_psn_t       psn_i,
    input desc_t           desc_i,
    input logic [POOL-1:0] acked_i,

    // Slot word of the job's connection, read at dispatch
    input logic                                  start_i,
    input logic                                  load_i,
    input logic [NUM_WIN*$bits(slot_t)+TIME_W:0] rdata_i,

    // Refusal, RNR expiry and teardown
    input logic                         refuse_i,
    input slot_t         [NUM_WIN-1:0] refuse_slots_i,
    input logic                         expiry_i,
    input slot_t         [NUM_WIN-1:0] expiry_slots_i,
    input logic                         clear_i,

    // Walks to the list tail set in windows that wait for their kept packet
    input logic                         tail_walk_i,
    input logic          [NUM_WIN-1:0] tail_wins_i,

    // NACK_UNSYNC: at most one resend per REG_OOS_IVL
    input  logic us_check_i,
    input  logic us_send_i,
    output logic us_due_o,

    // Windows taken in turn by an RNR expiry, each served once its delay
    // has passed
    input  logic       rnr_start_i,
    input  logic       rnr_step_i,
    input  logic [1:0] rnr_defer_i,
    output win_e rnr_w_o,
    output logic rnr_more_o,
    output logic rnr_due_o,

    // Reorder expiry: each waiting window's stopped-at packet goes again
    // unless it is marked, and one rate event follows if any went
    input  logic               rk_load_i,
    input  logic [NUM_WIN-1:0] rk_waiting_i,
    input  logic               rk_take_i,
    input  win_e               rk_next_i,
    input  logic               rk_check_i,
    output logic               rk_send_o,
    output logic [NUM_WIN-1:0] rk_set_o,
    output win_e               rk_w_o,
    output logic               rk_sent_o,

    // Probe: the windows whose newest packet goes
    input  logic               rs_load_i,
    input  logic [NUM_WIN-1:0] rs_busy_i,
    input  logic               rs_take_i,
    input  win_e               rs_next_i,
    output logic [NUM_WIN-1:0] rs_set_o,

    // Length of the job in the cycles it counts, checked at its write-back
    input logic len_clear_i,
    input logic len_count_i,
    input logic len_check_i,

    output slot_t [NUM_WIN-1:0] slots_o,
    output logic                us_seen_o,
    output time_t               us_last_o,
    output logic                dirty_o
);

  slot_t [NUM_WIN-1:0] slot_q;
  logic                us_seen_q;  // packets were sent again for an UNSYNC
  time_t               us_last_q;
  time_t               us_elapsed_q;
  logic                us_due_q;
  logic                dirty_q;
  win_e                rnr_w_q;
  logic                rnr_more_q;
  logic [NUM_WIN-1:0]  rk_set_q;
  win_e                rk_w_q;
  logic                rk_sent_q;
  logic [NUM_WIN-1:0]  rs_set_q;

  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  assign rnr_due_o = (chk_i.rnr_slot.state == SLOT_REFUSED) && time_le(chk_i.rnr_slot.expiry, now_i) &&
                     !((rnr_w_q != WIN_PDATA) && rnr_defer_i[rnr_w_q[0]]);
  assign rk_send_o = rk_check_i && chk_i.desc_valid && (psn_i.window == rk_w_q) &&
                     (psn_i.psn == chk_i.rk_win.una + seq_t'(chk_i.rk_win.rack_cnt)) &&
                     !acked_i[desc_i[AW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q       <= '0;
      us_seen_q    <= 1'b0;
      us_last_q    <= '0;
      us_elapsed_q <= '0;
      us_due_q     <= 1'b0;
      dirty_q      <= 1'b0;
      rnr_w_q      <= WIN_DATA;
      rnr_more_q   <= 1'b0;
      rk_set_q     <= '0;
      rk_w_q       <= WIN_DATA;
      rk_sent_q    <= 1'b0;
      rs_set_q     <= '0;
    end else begin
      if (start_i) begin
        dirty_q   <= 1'b0;
        rk_sent_q <= 1'b0;
        rs_set_q  <= '0;
      end

      if (load_i) begin
        {slot_q, us_seen_q, us_last_q} <= rdata_i;
        us_elapsed_q <= now_i - rdata_i[TIME_W-1:0];
      end

      if (refuse_i) begin
        slot_q  <= refuse_slots_i;
        dirty_q <= 1'b1;
      end

      if (expiry_i) begin
        slot_q  <= expiry_slots_i;
        dirty_q <= 1'b1;
      end

      // Such a walk sends the rest of the window, so no resend follows
      // the kept packet's acknowledgment. The slot keeps the packet, so a
      // later refusal of the window still keeps it while it is outstanding.
      if (tail_walk_i) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          if (tail_wins_i[w] && (slot_q[w].state == SLOT_WAITING)) begin
            slot_q[w].state <= SLOT_PASSED;
            dirty_q         <= 1'b1;
          end
        end
      end

      if (clear_i) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) slot_q[w].state <= SLOT_EMPTY;
        us_seen_q <= 1'b0;
        dirty_q   <= 1'b1;
      end

      if (us_check_i) us_due_q <= !us_seen_q || (us_elapsed_q >= cfg_i.oos_interval_ns);

      if (us_send_i) begin
        us_seen_q <= 1'b1;
        us_last_q <= now_i;
        dirty_q   <= 1'b1;
      end

      if (rk_load_i) rk_set_q <= rk_waiting_i;
      if (rk_take_i) begin
        rk_set_q <= rk_set_q & ~(NUM_WIN'(1) << rk_next_i);
        rk_w_q   <= rk_next_i;
      end
      if (rk_send_o) rk_sent_q <= 1'b1;

      if (rs_load_i) rs_set_q <= rs_busy_i;
      if (rs_take_i) rs_set_q <= rs_set_q & ~(NUM_WIN'(1) << rs_next_i);

      // Push-data, request, then pull-data window
      if (rnr_start_i) begin
        rnr_w_q    <= WIN_DATA;
        rnr_more_q <= 1'b1;
      end else if (rnr_step_i) begin
        if (rnr_w_q == WIN_PDATA) begin
          rnr_more_q <= 1'b0;
        end else begin
          rnr_w_q <= (rnr_w_q == WIN_DATA) ? WIN_REQ : WIN_PDATA;
        end
      end
    end
  end

  assign slots_o    = slot_q;
  assign us_seen_o  = us_seen_q;
  assign us_last_o  = us_last_q;
  assign us_due_o   = us_due_q;
  assign dirty_o    = dirty_q;
  assign rnr_w_o    = rnr_w_q;
  assign rnr_more_o = rnr_more_q;
  assign rk_set_o   = rk_set_q;
  assign rk_w_o     = rk_w_q;
  assign rk_sent_o  = rk_sent_q;
  assign rs_set_o   = rs_set_q;

  // ===========================================================================
  // Job bound
  // ===========================================================================

  // Cycles of a whole-window resend job from its context answer to its
  // write-back
  localparam int unsigned RESEND_JOB_CYCLES = 16;

  logic [4:0] job_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cycles_q <= '0;
    end else if (len_clear_i) begin
      job_cycles_q <= '0;
    end else if (len_count_i && (job_cycles_q != '1)) begin
      job_cycles_q <= job_cycles_q + 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_resend_job_bound, len_check_i |-> (32'(job_cycles_q) <= RESEND_JOB_CYCLES), clk_i,
              rst_ni)

  `HRM_ASSERT(a_one_slot_update, $onehot0({load_i, refuse_i, expiry_i, clear_i, tail_walk_i}), clk_i,
              rst_ni)
  `HRM_ASSERT(a_step_in_scan, rnr_step_i |-> rnr_more_q, clk_i, rst_ni)
  `HRM_ASSERT(a_rk_take_set, rk_take_i |-> ((rk_set_q & (NUM_WIN'(1) << rk_next_i)) != '0), clk_i,
              rst_ni)
  `HRM_ASSERT(a_rs_take_set, rs_take_i |-> ((rs_set_q & (NUM_WIN'(1) << rs_next_i)) != '0), clk_i,
              rst_ni)

endmodule
