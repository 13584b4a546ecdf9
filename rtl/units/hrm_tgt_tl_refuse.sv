// =============================================================================
// hrm_tgt_tl_refuse.sv : target refusals of pulls, timers and lists
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_refuse
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Pull refused with RNR and parked by the match, or an ordered pull
    // answered otherwise whose answer is reported
    input  logic  job_valid_i,
    output logic  job_pop_o,
    input  njob_t job_i,

    // Re-delivery timer
    output logic     tmr_valid_o,
    input  logic     tmr_grant_i,
    output tmr_cmd_t tmr_cmd_o,

    // RNR rewind or reported answer of an ordered connection
    output logic     op_valid_o,
    input  logic     op_grant_i,
    output tctx_op_t op_o,
    input  logic     res_valid_i,
    input  logic     res_gen_ok_i,

    // Lists of parked pulls, for the re-delivery engine
    input  logic  eng_valid_i,
    input  logic  eng_pop_i,
    output logic  eng_done_o,
    input  conn_t eng_conn_i,
    input  gen_t  eng_gen_i,
    input  desc_t eng_desc_i,
    output logic  eng_head_o,
    output logic  eng_orphan_o,
    output logic  eng_next_valid_o,
    output desc_t eng_next_o
);

  // ===========================================================================
  // Rewind, append, then the timer
  // ===========================================================================

  // The descriptor was parked by the match before its re-delivery timer is
  // armed. Arming it without cancelling the target timer first keeps a live
  // timer on the descriptor throughout; a late target expiry finds it parked
  // and is ignored. The rewind and the append to the connection's list are
  // made before the timer is armed, so both are in place at its expiry.
  logic tmr_done_q, op_done_q, app_done_q, tmr_ok, op_ok, app, app_valid, app_done, app_ok;
  logic parks, res_mine, res_done_q, res_ok_q, res_owed;
  logic [3:0] owed_q;
  time_t delay_ns;

  // A timed-out ordered pull is parked as well. Its timer is armed with no
  // delay, so a pull that the settled RSN has already passed leaves its
  // list and frees its descriptor at once.
  assign parks = !job_i.answered || (job_i.timer && job_i.word.ordered);
  assign app = job_i.word.ordered && !job_i.word.listed && parks;
  assign app_valid = job_valid_i && app && op_done_q && !app_done_q;
  assign app_ok = !app || app_done_q || app_done;

  assign delay_ns = job_i.answered ? '0 : rnr_retry_ns(job_i.delay_us, cfg_i.rnr_min_ns);

  assign tmr_valid_o = job_valid_i && parks && !tmr_done_q &&
                       (!job_i.word.ordered || (op_done_q && (!app || app_done_q)));
  // The expiry is a delay, timed from when the command leaves the layer
  assign tmr_cmd_o = '{
          op: TMR_ARM,
          kind: TMR_REDELIVER,
          index: CONN_W'(job_i.desc),
          gen: job_i.word.gen,
          expiry: delay_ns
      };

  assign op_valid_o = job_valid_i && job_i.word.ordered && !op_done_q;

  always_comb begin
    op_o      = '0;
    op_o.op   = !job_i.answered ? TOP_PULL_RNR : (job_i.timer ? TOP_PULL_TMO : TOP_PULL_ANS);
    op_o.conn = job_i.word.conn;
    op_o.gen  = job_i.word.gen;
    op_o.rsn  = job_i.word.rsn;
  end

  assign tmr_ok    = !parks || tmr_done_q || tmr_grant_i;
  assign op_ok     = !job_i.word.ordered || op_done_q || op_grant_i;
  assign job_pop_o = job_valid_i && tmr_ok && op_ok && app_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_done_q <= 1'b0;
      op_done_q  <= 1'b0;
      app_done_q <= 1'b0;
    end else if (job_pop_o) begin
      tmr_done_q <= 1'b0;
      op_done_q  <= 1'b0;
      app_done_q <= 1'b0;
    end else begin
      if (tmr_valid_o && tmr_grant_i) tmr_done_q <= 1'b1;
      if (op_valid_o && op_grant_i) op_done_q <= 1'b1;
      if (app_valid && app_done) app_done_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Generation check of an append
  // ===========================================================================

  // A pull of a generation that has gone must not take over the record of
  // the connection's new list, so an append that finds a list of another
  // generation waits for the result of its own context operation. Results
  // come in issue order, and those of jobs that left before theirs came are
  // counted off first.
  assign res_mine = res_valid_i && (owed_q == '0);
  assign res_owed = job_pop_o && job_i.word.ordered && !res_done_q && !res_mine;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q     <= '0;
      res_done_q <= 1'b0;
      res_ok_q   <= 1'b0;
    end else begin
      owed_q <= owed_q + 4'(res_owed) - 4'(res_valid_i && !res_mine);
      if (job_pop_o) begin
        res_done_q <= 1'b0;
      end else if (res_mine) begin
        res_done_q <= 1'b1;
        res_ok_q   <= res_gen_ok_i;
      end
    end
  end

  // ===========================================================================
  // Parked pulls of ordered connections, in RSN order
  // ===========================================================================

  hrm_tgt_tl_plist #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL)
  ) u_plist (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .app_valid_i     (app_valid),
      .app_done_o      (app_done),
      .app_conn_i      (job_i.word.conn),
      .app_gen_i       (job_i.word.gen),
      .app_known_i     (res_done_q),
      .app_current_i   (res_ok_q),
      .app_desc_i      (job_i.desc),
      .eng_valid_i     (eng_valid_i),
      .eng_pop_i       (eng_pop_i),
      .eng_done_o      (eng_done_o),
      .eng_conn_i      (eng_conn_i),
      .eng_gen_i       (eng_gen_i),
      .eng_desc_i      (eng_desc_i),
      .eng_head_o      (eng_head_o),
      .eng_orphan_o    (eng_orphan_o),
      .eng_next_valid_o(eng_next_valid_o),
      .eng_next_o      (eng_next_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_grant_i, tmr_cmd_o.index, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_op, op_valid_o, op_grant_i, op_o, clk_i, rst_ni)
  `HRM_ASSERT(a_res_own_job, res_mine |-> (job_valid_i && op_done_q && !res_done_q), clk_i, rst_ni)
  `HRM_ASSERT(a_res_owed_room, res_owed |-> (owed_q != '1), clk_i, rst_ni)

endmodule
