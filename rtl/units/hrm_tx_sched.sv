// =============================================================================
// hrm_tx_sched.sv : transmit scheduler, pacer and retransmission queue
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched
  import hrm_pkg::*;
  import hrm_tx_sched_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,
    input logic            init_done_i,

    // Wakes: 0 init_tl, 1 tgt_tl, 2 ack_proc. The sender already moved
    // the connection's state to SCH_RING in its own tx_ctx update.
    input  logic  [2:0] wake_valid_i,
    output logic  [2:0] wake_ready_o,
    input  conn_t [2:0] wake_conn_i,

    // Connections for the resend ring. The acknowledgment processor has
    // set their cursors and rs_ring in its own tx_ctx update.
    input  logic  rs_wake_valid_i,
    output logic  rs_wake_ready_o,
    input  conn_t rs_wake_conn_i,

    // Data-acknowledged marks, passed by resend walks
    input logic [POOL-1:0] acked_i,

    // Retransmissions and fills, strict priority
    input  logic      retx_valid_i,
    output logic      retx_ready_o,
    input  retx_req_t retx_i,

    // Rate-update results for the parameter RAM
    input  logic        rue_valid_i,
    output logic        rue_ready_o,
    input  rue_result_t rue_i,

    // Parameter RAM initialization at connection setup
    input  logic        setup_valid_i,
    output logic        setup_ready_o,
    input  rue_result_t setup_i,

    // tx_ctx client
    output logic    ctx_req_valid_o,
    input  logic    ctx_req_ready_i,
    output ctx_op_e ctx_req_op_o,
    output conn_t   ctx_req_conn_o,
    output tx_ctx_t ctx_req_wdata_o,
    input  logic    ctx_rsp_valid_i,
    input  tx_ctx_t ctx_rsp_data_i,
    output logic    ctx_wr_valid_o,
    output conn_t   ctx_wr_conn_o,
    output tx_ctx_t ctx_wr_data_o,

    // Descriptor store
    output logic       lk_rd_valid_o,
    input  logic       lk_rd_ready_i,
    output desc_t      lk_rd_desc_o,
    output logic       lk_rd_self_o,
    input  logic       lk_rsp_valid_i,
    input  desc_t      lk_rsp_next_i,
    input  desc_kind_e lk_rsp_kind_i,
    input  seq_t       lk_rsp_rsn_i,
    output logic       lk_wr_valid_o,
    input  logic       lk_wr_ready_i,
    output desc_t      lk_wr_desc_o,
    output desc_t      lk_wr_next_o,
    output logic       psn_wr_valid_o,
    output desc_t      psn_wr_desc_o,
    output desc_psn_t  psn_wr_data_o,

    // Acknowledged packets that a walk after NACK_UNSYNC sends as fills
    output logic       conv_valid_o,
    output desc_t      conv_desc_o,
    output desc_conv_t conv_o,

    // Retransmission timer at the first send of an idle connection
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,

    // Send-in-progress references
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Packets to the formatter
    output logic          cmd_valid_o,
    input  logic          cmd_ready_i,
    output tx_cmd_t       cmd_o,
    output logic    [7:0] cmd_queued_o,

    // Flow labels of the parameter RAM, copied into the formatter
    output logic        label_wr_valid_o,
    output conn_t       label_wr_conn_o,
    output flow_label_t label_wr_data_o
);

  localparam int unsigned NUM_PICKS = 16;
  localparam int unsigned PACE_SLOTS = 128;
  localparam int unsigned PACE_SHIFT = 6;
  localparam int unsigned CIW = $clog2(NUM_CONN);
  localparam int unsigned SLOT_TW = TIME_W - PACE_SHIFT;
  localparam int unsigned NUM_LOCK = NUM_PICKS + 1;  // picks, then the rue path
  localparam int unsigned LKW = $clog2(NUM_LOCK);
  localparam int unsigned PKW = $clog2(NUM_PICKS);
  localparam int unsigned RUE_LOCK = NUM_PICKS;
  localparam int unsigned NUM_RQ = 3 + NUM_PICKS + 2;
  localparam int unsigned RS_RQ = NUM_RQ - 1;
  localparam int unsigned PRM_W = $bits(rue_result_t);
  localparam int unsigned WORD_W = $bits(sched_word_t);

  time_t now;
  assign now = ts_i[TIME_W-1:0];

  // ===========================================================================
  // Ring and pacer
  // ===========================================================================

  logic [NUM_RQ-1:0] rq_valid, rq_ready, rq_pace, rq_rs;
  logic [NUM_RQ-1:0][    CIW-1:0] rq_conn;
  logic [NUM_RQ-1:0][SLOT_TW-1:0] rq_slot;
  logic [NUM_RQ-1:0]              rq_requeue;
  logic [NUM_RQ-1:0][        3:0] rq_round;
  logic pop_valid, pop_ready, pop_rs;
  logic [CIW-1:0] pop_conn;
  logic [    3:0] round;
  logic           round_hold;

  hrm_tx_sched_ring #(
      .NUM_CONN  (NUM_CONN),
      .NUM_REQ   (NUM_RQ),
      .PACE_SLOTS(PACE_SLOTS),
      .PACE_SHIFT(PACE_SHIFT)
  ) u_ring (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .now_i       (now),
      .op_valid_i  (rq_valid),
      .op_ready_o  (rq_ready),
      .op_conn_i   (rq_conn),
      .op_pace_i   (rq_pace),
      .op_rs_i     (rq_rs),
      .op_slot_i   (rq_slot),
      .op_requeue_i(rq_requeue),
      .op_round_i  (rq_round),
      .hold_i      (round_hold),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_conn_o  (pop_conn),
      .pop_rs_o    (pop_rs),
      .round_o     (round)
  );

  // Only picks requeue by round
  assign rq_requeue = {2'b00, {NUM_PICKS{1'b1}}, 3'b000};

  // Resend ring entries from the acknowledgment processor
  assign rq_valid[RS_RQ]  = rs_wake_valid_i && init_done_i;
  assign rq_conn[RS_RQ]   = rs_wake_conn_i[CIW-1:0];
  assign rq_pace[RS_RQ]   = 1'b0;
  assign rq_rs[RS_RQ]     = 1'b1;
  assign rq_slot[RS_RQ]   = '0;
  assign rq_round[RS_RQ]  = '0;
  assign rs_wake_ready_o  = rq_ready[RS_RQ];

  // Wakes
  for (genvar w = 0; w < 3; w++) begin : g_wake
    assign rq_valid[w]     = wake_valid_i[w] && init_done_i;
    assign rq_conn[w]      = wake_conn_i[w][CIW-1:0];
    assign rq_pace[w]      = 1'b0;
    assign rq_rs[w]        = 1'b0;
    assign rq_slot[w]      = '0;
    assign rq_round[w]     = '0;
    assign wake_ready_o[w] = rq_ready[w];
  end

  // ===========================================================================
  // Picks
  // ===========================================================================

  logic [NUM_PICKS-1:0] pk_start, pk_free;
  logic [NUM_PICKS-1:0][CIW-1:0] pk_conn;
  logic [NUM_PICKS-1:0] pk_lock_valid, pk_lock_ready, pk_rsp_valid;
  logic [NUM_PICKS-1:0] pk_prm_valid;
  logic [NUM_PICKS-1:0] pk_job_valid, pk_job_ready, pk_job_psn_wr, pk_job_pop, pk_job_append;
  logic [NUM_PICKS-1:0] pk_job_ref, pk_job_self, pk_job_fill;
  desc_t [NUM_PICKS-1:0] pk_job_desc, pk_job_tail;
  desc_psn_t [NUM_PICKS-1:0] pk_job_psn;
  logic [NUM_PICKS-1:0] pk_job_done, pk_lk_rsp;
  logic [NUM_PICKS-1:0] pk_cmd_valid, pk_cmd_ready;
  logic [NUM_PICKS-1:0] pk_slot_req, pk_slot_grant, pk_slot_ret;
  tx_cmd_t [NUM_PICKS-1:0] pk_cmd;
  logic [NUM_PICKS-1:0] pk_wr_valid, pk_wr_ready, pk_word_wr, pk_wr_blocked, pk_rate_new;
  tx_ctx_t [NUM_PICKS-1:0] pk_wr_data;
  logic arm_probe_q;
  time_t arm_rto_q;
  sched_word_t [NUM_PICKS-1:0] pk_word;
  logic [NUM_PICKS-1:0] pk_arm_valid, pk_arm_ready, pk_arm_walk;
  logic [NUM_PICKS-1:0][3:0] pk_arm_backoff;
  gen_t [NUM_PICKS-1:0] pk_arm_gen;
  logic [POOL-1:0] retx_queued;

  rue_result_t prm_rdata;
  logic [WORD_W-1:0] word_rdata;
  logic pop_slot_ok;

  // A popped connection goes to the lowest free pick
  logic [NUM_PICKS-1:0] free_first;
  logic [NUM_PICKS-1:0][3:0] pk_round;
  logic [NUM_PICKS-1:0] pk_rs, pk_behind;

  // A round starts only once every pick of the round before has ended
  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_behind
    assign pk_behind[p] = !pk_free[p] && !pk_rs[p] && (pk_round[p] != round);
  end

  assign round_hold = (pk_behind != '0);

  assign free_first = pk_free & (~pk_free + 1'b1);
  assign pop_ready  = init_done_i && cfg_i.enable && (pk_free != '0) && pop_slot_ok;
  assign pk_start   = (pop_valid && pop_ready) ? free_first : '0;

  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_pick
    hrm_tx_sched_pick #(
        .NUM_CONN  (NUM_CONN),
        .POOL      (POOL),
        .PACE_SHIFT(PACE_SHIFT)
    ) u_pick (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .now_i         (now),
        .start_valid_i (pk_start[p]),
        .start_ready_o (pk_free[p]),
        .start_conn_i  (pop_conn),
        .start_round_i (round),
        .start_rs_i    (pop_rs),
        .conn_o        (pk_conn[p]),
        .round_o       (pk_round[p]),
        .rs_o          (pk_rs[p]),
        .lock_valid_o  (pk_lock_valid[p]),
        .lock_ready_i  (pk_lock_ready[p]),
        .rsp_valid_i   (pk_rsp_valid[p]),
        .rsp_data_i    (ctx_rsp_data_i),
        .slot_req_o    (pk_slot_req[p]),
        .slot_grant_i  (pk_slot_grant[p]),
        .slot_ret_o    (pk_slot_ret[p]),
        .prm_valid_i   (pk_prm_valid[p]),
        .rate_new_i    (pk_rate_new[p]),
        .prm_i         (prm_rdata),
        .word_i        (sched_word_t'(word_rdata)),
        .acked_i       (acked_i),
        .queued_i      (retx_queued),
        .job_valid_o   (pk_job_valid[p]),
        .job_ready_i   (pk_job_ready[p]),
        .job_desc_o    (pk_job_desc[p]),
        .job_psn_o     (pk_job_psn[p]),
        .job_psn_wr_o  (pk_job_psn_wr[p]),
        .job_pop_o     (pk_job_pop[p]),
        .job_append_o  (pk_job_append[p]),
        .job_ref_o     (pk_job_ref[p]),
        .job_self_o    (pk_job_self[p]),
        .job_tail_o    (pk_job_tail[p]),
        .job_fill_o    (pk_job_fill[p]),
        .job_done_i    (pk_job_done[p]),
        .lk_rsp_valid_i(pk_lk_rsp[p]),
        .lk_rsp_next_i (lk_rsp_next_i),
        .lk_rsp_kind_i (lk_rsp_kind_i),
        .lk_rsp_rsn_i  (lk_rsp_rsn_i),
        .cmd_valid_o   (pk_cmd_valid[p]),
        .cmd_ready_i   (pk_cmd_ready[p]),
        .cmd_o         (pk_cmd[p]),
        .wr_valid_o    (pk_wr_valid[p]),
        .wr_ready_i    (pk_wr_ready[p]),
        .wr_data_o     (pk_wr_data[p]),
        .wr_blocked_o  (pk_wr_blocked[p]),
        .word_wr_o     (pk_word_wr[p]),
        .word_wr_data_o(pk_word[p]),
        .arm_valid_o   (pk_arm_valid[p]),
        .arm_ready_i   (pk_arm_ready[p]),
        .arm_gen_o     (pk_arm_gen[p]),
        .arm_walk_o    (pk_arm_walk[p]),
        .arm_backoff_o (pk_arm_backoff[p]),
        .arm_probe_i   (arm_probe_q),
        .rq_valid_o    (rq_valid[3+p]),
        .rq_ready_i    (rq_ready[3+p]),
        .rq_pace_o     (rq_pace[3+p]),
        .rq_rs_o       (rq_rs[3+p]),
        .rq_slot_o     (rq_slot[3+p]),
        .rq_round_o    (rq_round[3+p])
    );
    assign rq_conn[3+p] = pk_conn[p];
  end

  // ===========================================================================
  // Retransmission timer arms, one pick at a time
  // ===========================================================================

  // The chosen arm is registered before the port. Its pick is answered only
  // when the timer manager takes it, so the arm still precedes the pick's
  // write-back and every command of the acknowledgment processor that
  // follows it.
  logic [NUM_PICKS-1:0] arm_req, arm_rr, arm_own_q;
  logic  [PKW-1:0] arm_id;
  time_t           rto_tab_q [16];
  logic            arm_fire, arm_free, arm_load;
  tmr_cmd_t        arm_cmd, tmr_cmd_q;

  assign arm_req = pk_arm_valid & ~arm_own_q;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_arm_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arm_req),
      .advance_i(arm_load),
      .grant_o  (arm_rr)
  );

  always_comb begin
    arm_id = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (arm_rr[p]) arm_id = PKW'(p);
    end
  end

  assign tmr_valid_o  = (arm_own_q != '0);
  assign tmr_cmd_o    = tmr_cmd_q;
  assign arm_fire     = tmr_valid_o && tmr_ready_i;
  assign arm_free     = !tmr_valid_o || tmr_ready_i;
  assign arm_load     = arm_free && (arm_req != '0);
  assign pk_arm_ready = arm_fire ? arm_own_q : '0;

  always_comb begin
    arm_cmd        = '0;
    arm_cmd.op     = TMR_ARM;
    arm_cmd.kind   = TMR_RETX;
    arm_cmd.index  = CONN_W'(pk_conn[arm_id]);
    arm_cmd.gen    = pk_arm_gen[arm_id];
    arm_cmd.expiry = now + (pk_arm_walk[arm_id] ? rto_tab_q[pk_arm_backoff[arm_id]] :
                            arm_probe_q ? cfg_i.tlp_ns : arm_rto_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_own_q <= '0;
    end else if (arm_free) begin
      arm_own_q <= arm_rr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arm_load) tmr_cmd_q <= arm_cmd;
  end

  // RTO for each backoff, REG_RTO_MIN shifted and capped by REG_RTO_MAX

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < 16; b++) begin
      automatic logic [TIME_W+15:0] shifted;
      shifted = {16'd0, cfg_i.rto_min_ns} << b;
      rto_tab_q[b] <= ((shifted[TIME_W+15:TIME_W] != '0) || (shifted[TIME_W-1:0] > cfg_i.rto_max_ns)) ?
          cfg_i.rto_max_ns : shifted[TIME_W-1:0];
    end
  end

  // The first send from idle arms the probe when REG_TLP is set and shorter
  // than REG_RTO_MIN (capped), as the acknowledgment processor does
  always_ff @(posedge clk_i) begin
    arm_rto_q   <= (cfg_i.rto_min_ns > cfg_i.rto_max_ns) ? cfg_i.rto_max_ns : cfg_i.rto_min_ns;
    arm_probe_q <= (cfg_i.tlp_ns != '0) && (cfg_i.tlp_ns < arm_rto_q);
  end

  // ===========================================================================
  // Rate-update wake path
  // ===========================================================================

  logic rue_fire, setup_fire, word_wr_engine, mark_wr_engine;
  logic rue_in_ready, rue_lock_valid, rue_lock_ready, rue_rsp_valid;
  logic rue_wr_valid, rue_wr_ready;
  logic [CIW-1:0] rue_conn;
  tx_ctx_t rue_wr_data;

  // Setup owns the RAM write ports in its cycle
  assign setup_ready_o = init_done_i && !word_wr_engine && !mark_wr_engine;
  assign setup_fire    = setup_valid_i && setup_ready_o;
  assign rue_ready_o   = init_done_i && !setup_valid_i && rue_in_ready;
  assign rue_fire      = rue_valid_i && rue_ready_o;

  // A pick that holds the connection of a result may have read the old
  // parameters, so it requeues the connection instead of blocking it
  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_rate_new
    assign pk_rate_new[p] = rue_fire && !pk_free[p] && (pk_conn[p] == rue_i.conn[CIW-1:0]);
  end

  logic mark_we, mark_set;
  logic [CIW-1:0] mark_conn;

  hrm_tx_sched_rue #(
      .NUM_CONN(NUM_CONN)
  ) u_rue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (rue_fire),
      .in_ready_o  (rue_in_ready),
      .in_conn_i   (rue_i.conn[CIW-1:0]),
      .mark_we_i   (mark_we),
      .mark_conn_i (mark_conn),
      .mark_set_i  (mark_set),
      .lock_valid_o(rue_lock_valid),
      .conn_o      (rue_conn),
      .lock_take_i (rue_lock_ready),
      .rsp_valid_i (rue_rsp_valid),
      .rsp_data_i  (ctx_rsp_data_i),
      .wr_valid_o  (rue_wr_valid),
      .wr_ready_i  (rue_wr_ready),
      .wr_data_o   (rue_wr_data),
      .rq_valid_o  (rq_valid[RS_RQ-1]),
      .rq_ready_i  (rq_ready[RS_RQ-1])
  );

  assign rq_conn[RS_RQ-1]  = rue_conn;
  assign rq_pace[RS_RQ-1]  = 1'b0;
  assign rq_rs[RS_RQ-1]    = 1'b0;
  assign rq_slot[RS_RQ-1]  = '0;
  assign rq_round[RS_RQ-1] = '0;

  // ===========================================================================
  // tx_ctx requests and write-backs
  // ===========================================================================

  logic [NUM_LOCK-1:0] lk_req, lk_take, lk_rsp, lk_wr_req, lk_wr_grant;
  logic [NUM_LOCK-1:0][CIW-1:0] lk_conn;
  tx_ctx_t [NUM_LOCK-1:0] lk_wr_data;
  logic lk_fire, wr_any;
  logic [LKW-1:0] lk_id;

  assign lk_req     = {rue_lock_valid, pk_lock_valid};
  assign lk_conn    = {rue_conn, pk_conn};
  assign lk_wr_req  = {rue_wr_valid, pk_wr_valid};
  assign lk_wr_data = {rue_wr_data, pk_wr_data};

  hrm_tx_sched_lock #(
      .NUM_CONN(NUM_CONN),
      .NUM_REQ (NUM_LOCK)
  ) u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (lk_req),
      .conn_i         (lk_conn),
      .take_o         (lk_take),
      .rsp_o          (lk_rsp),
      .wr_req_i       (lk_wr_req),
      .wr_data_i      (lk_wr_data),
      .wr_grant_o     (lk_wr_grant),
      .take_any_o     (lk_fire),
      .take_id_o      (lk_id),
      .wr_any_o       (wr_any),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_op_o   (ctx_req_op_o),
      .ctx_req_conn_o (ctx_req_conn_o),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_wr_valid_o (ctx_wr_valid_o),
      .ctx_wr_conn_o  (ctx_wr_conn_o),
      .ctx_wr_data_o  (ctx_wr_data_o)
  );

  assign ctx_req_wdata_o = '0;
  assign pk_lock_ready   = lk_take[NUM_PICKS-1:0];
  assign pk_rsp_valid    = lk_rsp[NUM_PICKS-1:0];
  assign pk_wr_ready     = lk_wr_grant[NUM_PICKS-1:0];
  assign rue_lock_ready  = lk_take[RUE_LOCK];
  assign rue_rsp_valid   = lk_rsp[RUE_LOCK];
  assign rue_wr_ready    = lk_wr_grant[RUE_LOCK];

  // ===========================================================================
  // Parameter and pace RAMs
  // ===========================================================================

  // Both are read with a pick's LOCK. The pace word of the pick whose
  // write-back is granted is written with it.
  logic prm_we, prm_re, word_we;
  logic [CIW-1:0] prm_raddr, prm_waddr, word_waddr;
  rue_result_t prm_wdata;
  sched_word_t word_wdata, pk_word_sel;
  logic [PKW-1:0] prm_id_q;
  logic prm_pend_q;
  logic [PRM_W-1:0] prm_raw;
  logic pk_word_wr_sel, pk_blocked_sel;

  always_comb begin
    prm_raddr      = '0;
    pk_word_sel    = '0;
    pk_word_wr_sel = 1'b0;
    pk_blocked_sel = 1'b0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (lk_take[p]) prm_raddr = pk_conn[p];
      if (lk_wr_grant[p]) begin
        pk_word_sel    = pk_word[p];
        pk_word_wr_sel = pk_word_wr[p];
        pk_blocked_sel = pk_wr_blocked[p];
      end
    end
  end

  assign prm_re    = lk_fire && !lk_take[RUE_LOCK];
  assign prm_we    = setup_fire || rue_fire;
  assign prm_waddr = setup_fire ? setup_i.conn[CIW-1:0] : rue_i.conn[CIW-1:0];
  assign prm_wdata = setup_fire ? setup_i : rue_i;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(PRM_W)
  ) u_prm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (prm_re),
      .raddr_i(prm_raddr),
      .rdata_o(prm_raw),
      .we_i   (prm_we),
      .waddr_i(prm_waddr),
      .wdata_i(prm_wdata)
  );

  assign prm_rdata        = rue_result_t'(prm_raw);

  // Every label write goes to the formatter's copy as well
  assign label_wr_valid_o = prm_we;
  assign label_wr_conn_o  = conn_t'(prm_waddr);
  assign label_wr_data_o  = prm_wdata.flow_label;

  // Pace word, cleared at setup
  assign word_wr_engine   = wr_any && !lk_wr_grant[RUE_LOCK] && pk_word_wr_sel;
  assign word_we          = setup_fire || word_wr_engine;
  assign word_waddr       = setup_fire ? setup_i.conn[CIW-1:0] : ctx_wr_conn_o[CIW-1:0];
  assign word_wdata       = setup_fire ? '0 : pk_word_sel;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(WORD_W)
  ) u_pace (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (prm_re),
      .raddr_i(prm_raddr),
      .rdata_o(word_rdata),
      .we_i   (word_we),
      .waddr_i(word_waddr),
      .wdata_i(word_wdata)
  );

  // Blocked marks follow the write-backs that park a connection and those
  // of the wake path, and setup clears them
  assign mark_wr_engine = lk_wr_grant[RUE_LOCK] || pk_blocked_sel;
  assign mark_we        = setup_fire || mark_wr_engine;
  assign mark_conn      = setup_fire ? setup_i.conn[CIW-1:0] : ctx_wr_conn_o[CIW-1:0];
  assign mark_set       = !setup_fire &&
                          (!lk_wr_grant[RUE_LOCK] || (rue_wr_data.sched == SCH_BLOCKED));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_pend_q <= 1'b0;
      prm_id_q   <= '0;
    end else begin
      prm_pend_q <= prm_re;
      prm_id_q   <= lk_id[PKW-1:0];
    end
  end

  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_prm
    assign pk_prm_valid[p] = prm_pend_q && (prm_id_q == PKW'(p));
  end

  // ===========================================================================
  // Packet jobs
  // ===========================================================================

  hrm_tx_sched_job #(
      .NUM_PICKS(NUM_PICKS)
  ) u_job (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_valid_i   (pk_job_valid),
      .job_ready_o   (pk_job_ready),
      .job_desc_i    (pk_job_desc),
      .job_psn_i     (pk_job_psn),
      .job_psn_wr_i  (pk_job_psn_wr),
      .job_pop_i     (pk_job_pop),
      .job_append_i  (pk_job_append),
      .job_ref_i     (pk_job_ref),
      .job_self_i    (pk_job_self),
      .job_tail_i    (pk_job_tail),
      .job_done_o    (pk_job_done),
      .lk_rsp_o      (pk_lk_rsp),
      .lk_rd_valid_o (lk_rd_valid_o),
      .lk_rd_ready_i (lk_rd_ready_i),
      .lk_rd_desc_o  (lk_rd_desc_o),
      .lk_rd_self_o  (lk_rd_self_o),
      .lk_rsp_valid_i(lk_rsp_valid_i),
      .lk_wr_valid_o (lk_wr_valid_o),
      .lk_wr_ready_i (lk_wr_ready_i),
      .lk_wr_desc_o  (lk_wr_desc_o),
      .lk_wr_next_o  (lk_wr_next_o),
      .psn_wr_valid_o(psn_wr_valid_o),
      .psn_wr_desc_o (psn_wr_desc_o),
      .psn_wr_data_o (psn_wr_data_o),
      .ref_valid_o   (ref_valid_o),
      .ref_ready_i   (ref_ready_i),
      .ref_o         (ref_o)
  );

  // The descriptor is marked as its job is taken, so the formatter reads the
  // mark with the descriptor of the send and of every later one
  always_comb begin
    conv_valid_o = 1'b0;
    conv_desc_o  = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (pk_job_valid[p] && pk_job_ready[p] && pk_job_fill[p]) begin
        conv_valid_o = 1'b1;
        conv_desc_o  = pk_job_desc[p];
      end
    end
  end

  assign conv_o = '{fill: 1'b1, host_err: 1'b0};

  // ===========================================================================
  // Command slots, queues and output
  // ===========================================================================

  hrm_tx_sched_out #(
      .NUM_PICKS(NUM_PICKS),
      .POOL     (POOL)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .slot_req_i    (pk_slot_req),
      .slot_first_i  (pk_behind),
      .slot_grant_o  (pk_slot_grant),
      .slot_ret_i    (pk_slot_ret),
      .start_i       (pop_valid && pop_ready),
      .start_ok_o    (pop_slot_ok),
      .pk_cmd_valid_i(pk_cmd_valid),
      .pk_cmd_ready_o(pk_cmd_ready),
      .pk_cmd_i      (pk_cmd),
      .retx_valid_i  (retx_valid_i),
      .retx_ready_o  (retx_ready_o),
      .retx_i        (retx_i),
      .queued_o      (retx_queued),
      .cmd_valid_o   (cmd_valid_o),
      .cmd_ready_i   (cmd_ready_i),
      .cmd_o         (cmd_o),
      .cmd_queued_o  (cmd_queued_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_no_ctx_before_init, ctx_req_valid_o |-> init_done_i, clk_i, rst_ni)
  `HRM_ASSERT(a_one_take, $onehot0(lk_take), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_cmd_o, clk_i, rst_ni)
  `HRM_ASSERT(a_one_arm_owner, $onehot0(arm_own_q), clk_i, rst_ni)
  `HRM_ASSERT(a_wake0_range, wake_valid_i[0] |-> (int'(wake_conn_i[0]) < int'(NUM_CONN)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_wake1_range, wake_valid_i[1] |-> (int'(wake_conn_i[1]) < int'(NUM_CONN)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_wake2_range, wake_valid_i[2] |-> (int'(wake_conn_i[2]) < int'(NUM_CONN)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_rue_range, rue_valid_i |-> (int'(rue_i.conn) < int'(NUM_CONN)), clk_i, rst_ni)
  `HRM_ASSERT(a_setup_range, setup_valid_i |-> (int'(setup_i.conn) < int'(NUM_CONN)), clk_i, rst_ni)

  // Picks of the eligible ring run in the current round or the one before
  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_round_checks
    `HRM_ASSERT(a_pick_round, !pk_free[p] && !pk_rs[p] |-> (4'(round - pk_round[p]) <= 4'd1),
                clk_i, rst_ni)
  end

endmodule
