// =============================================================================
// hrm_tx_sched.sv : transmit scheduler, pacer and retransmission queue
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched
  import hrm_pkg::*;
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
    input  logic       lk_rsp_valid_i,
    input  desc_t      lk_rsp_next_i,
    input  desc_kind_e lk_rsp_kind_i,
    output logic       lk_wr_valid_o,
    input  logic       lk_wr_ready_i,
    output desc_t      lk_wr_desc_o,
    output desc_t      lk_wr_next_o,
    output logic       psn_wr_valid_o,
    output desc_t      psn_wr_desc_o,
    output desc_psn_t  psn_wr_data_o,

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

    output logic [ST_NUM-1:0] stat_inc_o
);

  localparam int unsigned NUM_PICKS = 8;
  localparam int unsigned PACE_SLOTS = 128;
  localparam int unsigned PACE_SHIFT = 6;
  localparam int unsigned CIW = $clog2(NUM_CONN);
  localparam int unsigned SLOT_TW = TIME_W - PACE_SHIFT;
  localparam int unsigned NUM_LOCK = NUM_PICKS + 1;  // picks, then the rue path
  localparam int unsigned LKW = $clog2(NUM_LOCK);
  localparam int unsigned PKW = $clog2(NUM_PICKS);
  localparam int unsigned RUE_LOCK = NUM_PICKS;
  localparam int unsigned NUM_RQ = 3 + NUM_PICKS + 1;
  localparam int unsigned RUE_DEPTH = 4;
  localparam int unsigned PRM_W = $bits(rue_result_t);
  localparam int unsigned PACE_W = 1 + TIME_W;
  localparam int unsigned CMDQ_DEPTH = NUM_PICKS;
  localparam int unsigned CQ_W = $clog2(CMDQ_DEPTH + 1);
  localparam int unsigned RETXQ_DEPTH = 2;

  time_t now;
  assign now = ts_i[TIME_W-1:0];

  // ===========================================================================
  // Ring and pacer
  // ===========================================================================

  logic [NUM_RQ-1:0] rq_valid, rq_ready, rq_pace;
  logic [NUM_RQ-1:0][    CIW-1:0] rq_conn;
  logic [NUM_RQ-1:0][SLOT_TW-1:0] rq_slot;
  logic [NUM_RQ-1:0]              rq_requeue;
  logic [NUM_RQ-1:0][        3:0] rq_round;
  logic pop_valid, pop_ready;
  logic [CIW-1:0] pop_conn;
  logic [    3:0] round;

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
      .op_slot_i   (rq_slot),
      .op_requeue_i(rq_requeue),
      .op_round_i  (rq_round),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_conn_o  (pop_conn),
      .round_o     (round)
  );

  // Only picks requeue by round
  assign rq_requeue = {1'b0, {NUM_PICKS{1'b1}}, 3'b000};

  // Wakes
  for (genvar w = 0; w < 3; w++) begin : g_wake
    assign rq_valid[w]     = wake_valid_i[w] && init_done_i;
    assign rq_conn[w]      = wake_conn_i[w][CIW-1:0];
    assign rq_pace[w]      = 1'b0;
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
  logic [NUM_PICKS-1:0] pk_job_valid, pk_job_ready, pk_job_pop, pk_job_append;
  desc_t [NUM_PICKS-1:0] pk_job_desc, pk_job_tail;
  desc_psn_t [NUM_PICKS-1:0] pk_job_psn;
  logic [NUM_PICKS-1:0] pk_job_done, pk_lk_rsp;
  logic [NUM_PICKS-1:0] pk_cmd_valid, pk_cmd_ready;
  logic [NUM_PICKS-1:0] pk_slot_req, pk_slot_grant, pk_slot_ret;
  tx_cmd_t [NUM_PICKS-1:0] pk_cmd;
  logic [NUM_PICKS-1:0] pk_wr_valid, pk_wr_ready, pk_pace_wr;
  tx_ctx_t [NUM_PICKS-1:0] pk_wr_data;
  time_t   [NUM_PICKS-1:0] pk_pace_next;
  logic [NUM_PICKS-1:0] pk_arm_valid, pk_arm_ready;
  gen_t        [NUM_PICKS-1:0] pk_arm_gen;

  tx_ctx_t                     rsp_data;
  rue_result_t                 prm_rdata;
  logic        [   PACE_W-1:0] pace_rdata;

  assign rsp_data = ctx_rsp_data_i;

  // A popped connection goes to the lowest free pick
  logic [NUM_PICKS-1:0] free_first;
  logic                 pop_slot_ok;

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
        .conn_o        (pk_conn[p]),
        .lock_valid_o  (pk_lock_valid[p]),
        .lock_ready_i  (pk_lock_ready[p]),
        .rsp_valid_i   (pk_rsp_valid[p]),
        .rsp_data_i    (rsp_data),
        .slot_req_o    (pk_slot_req[p]),
        .slot_grant_i  (pk_slot_grant[p]),
        .slot_ret_o    (pk_slot_ret[p]),
        .prm_valid_i   (pk_prm_valid[p]),
        .prm_i         (prm_rdata),
        .pace_valid_i  (pace_rdata[PACE_W-1]),
        .pace_next_i   (pace_rdata[TIME_W-1:0]),
        .job_valid_o   (pk_job_valid[p]),
        .job_ready_i   (pk_job_ready[p]),
        .job_desc_o    (pk_job_desc[p]),
        .job_psn_o     (pk_job_psn[p]),
        .job_pop_o     (pk_job_pop[p]),
        .job_append_o  (pk_job_append[p]),
        .job_tail_o    (pk_job_tail[p]),
        .job_done_i    (pk_job_done[p]),
        .lk_rsp_valid_i(pk_lk_rsp[p]),
        .lk_rsp_next_i (lk_rsp_next_i),
        .lk_rsp_kind_i (lk_rsp_kind_i),
        .cmd_valid_o   (pk_cmd_valid[p]),
        .cmd_ready_i   (pk_cmd_ready[p]),
        .cmd_o         (pk_cmd[p]),
        .wr_valid_o    (pk_wr_valid[p]),
        .wr_ready_i    (pk_wr_ready[p]),
        .wr_data_o     (pk_wr_data[p]),
        .pace_wr_o     (pk_pace_wr[p]),
        .pace_wr_next_o(pk_pace_next[p]),
        .arm_valid_o   (pk_arm_valid[p]),
        .arm_ready_i   (pk_arm_ready[p]),
        .arm_gen_o     (pk_arm_gen[p]),
        .rq_valid_o    (rq_valid[3+p]),
        .rq_ready_i    (rq_ready[3+p]),
        .rq_pace_o     (rq_pace[3+p]),
        .rq_slot_o     (rq_slot[3+p]),
        .rq_round_o    (rq_round[3+p])
    );
    assign rq_conn[3+p] = pk_conn[p];
  end

  // ===========================================================================
  // Retransmission timer arms, one pick at a time
  // ===========================================================================

  logic [NUM_PICKS-1:0] arm_grant, arm_rr, arm_held_q;
  logic  [PKW-1:0] arm_id;
  logic            arm_fire;
  time_t           arm_now_q;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_arm_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pk_arm_valid),
      .advance_i(arm_fire),
      .grant_o  (arm_rr)
  );

  // The presented command stays until the timer manager takes it
  assign arm_grant = (arm_held_q != '0) ? arm_held_q : arm_rr;

  always_comb begin
    arm_id = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (arm_grant[p]) arm_id = PKW'(p);
    end
  end

  assign tmr_valid_o  = (arm_grant != '0);
  assign arm_fire     = tmr_valid_o && tmr_ready_i;
  assign pk_arm_ready = tmr_ready_i ? arm_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_held_q <= '0;
    end else begin
      arm_held_q <= (tmr_valid_o && !tmr_ready_i) ? arm_grant : '0;
    end
  end

  always_comb begin
    tmr_cmd_o        = '0;
    tmr_cmd_o.op     = TMR_ARM;
    tmr_cmd_o.kind   = TMR_RETX;
    tmr_cmd_o.index  = CONN_W'(pk_conn[arm_id]);
    tmr_cmd_o.gen    = pk_arm_gen[arm_id];
    tmr_cmd_o.expiry = arm_now_q + cfg_i.rto_min_ns;
  end

  // Expiry taken when the command is first presented
  always_ff @(posedge clk_i) begin
    if (arm_held_q == '0) arm_now_q <= now;
  end

  // ===========================================================================
  // Rate-update wake path
  // ===========================================================================

  typedef enum logic [1:0] {
    R_IDLE,
    R_LOCK,
    R_RSP,
    R_WB
  } rue_state_e;

  rue_state_e           rue_state_q;
  logic       [CIW-1:0] rue_conn_q;
  tx_ctx_t              rue_ctx_q;
  logic                 rue_wake;
  logic                 rue_locked_q;
  logic rue_wr_done_q, rue_rq_done_q;
  logic rue_lock_valid, rue_lock_ready, rue_rsp_valid;
  logic rue_wr_valid, rue_wr_ready;
  tx_ctx_t rue_wr_data;
  logic rueq_in_valid, rueq_in_ready, rueq_out_valid, rueq_out_ready;
  logic [CIW-1:0] rueq_out_conn;
  logic [$clog2(RUE_DEPTH+1)-1:0] rueq_count;
  logic rue_fire, setup_fire;
  logic pace_wr_engine;

  // Setup owns both RAM write ports in its cycle
  assign setup_ready_o = init_done_i && !pace_wr_engine;
  assign setup_fire    = setup_valid_i && setup_ready_o;
  assign rue_ready_o   = init_done_i && !setup_valid_i && rueq_in_ready;
  assign rue_fire      = rue_valid_i && rue_ready_o;
  assign rueq_in_valid = rue_fire;

  hrm_fifo #(
      .DEPTH(RUE_DEPTH),
      .WIDTH(CIW)
  ) u_rue_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rueq_in_valid),
      .in_ready_o (rueq_in_ready),
      .in_data_i  (rue_i.conn[CIW-1:0]),
      .out_valid_o(rueq_out_valid),
      .out_ready_i(rueq_out_ready),
      .out_data_o (rueq_out_conn),
      .count_o    (rueq_count)
  );

  assign rueq_out_ready = (rue_state_q == R_IDLE);
  assign rue_lock_valid = (rue_state_q == R_LOCK);
  assign rue_wake       = (rue_ctx_q.sched == SCH_BLOCKED) && (rue_ctx_q.state == CONN_OPEN);
  assign rue_wr_valid   = (rue_state_q == R_WB) && !rue_wr_done_q;

  always_comb begin
    rue_wr_data = rue_ctx_q;
    if (rue_wake) rue_wr_data.sched = SCH_RING;
  end

  assign rq_valid[NUM_RQ-1] = (rue_state_q == R_WB) && rue_wake && !rue_rq_done_q;
  assign rq_conn[NUM_RQ-1]  = rue_conn_q;
  assign rq_pace[NUM_RQ-1]  = 1'b0;
  assign rq_slot[NUM_RQ-1]  = '0;
  assign rq_round[NUM_RQ-1] = '0;

  logic rue_wr_ok, rue_rq_ok;

  assign rue_wr_ok = rue_wr_done_q || (rue_wr_valid && rue_wr_ready);
  assign rue_rq_ok = !rue_wake || rue_rq_done_q || (rq_valid[NUM_RQ-1] && rq_ready[NUM_RQ-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rue_state_q   <= R_IDLE;
      rue_conn_q    <= '0;
      rue_wr_done_q <= 1'b0;
      rue_rq_done_q <= 1'b0;
      rue_locked_q  <= 1'b0;
    end else begin
      case (rue_state_q)
        R_IDLE: begin
          if (rueq_out_valid) begin
            rue_conn_q   <= rueq_out_conn;
            rue_locked_q <= 1'b0;
            rue_state_q  <= R_LOCK;
          end
        end
        R_LOCK: if (rue_lock_ready) rue_state_q <= R_RSP;
        // A READ finds most connections not blocked and takes no lock; a
        // blocked one is locked and checked again
        R_RSP: begin
          if (rue_rsp_valid) begin
            if (rue_locked_q) begin
              rue_state_q <= R_WB;
            end else if ((rsp_data.sched == SCH_BLOCKED) && (rsp_data.state == CONN_OPEN)) begin
              rue_locked_q <= 1'b1;
              rue_state_q  <= R_LOCK;
            end else begin
              rue_state_q <= R_IDLE;
            end
          end
        end
        default: begin
          if (rue_wr_valid && rue_wr_ready) rue_wr_done_q <= 1'b1;
          if (rq_valid[NUM_RQ-1] && rq_ready[NUM_RQ-1]) rue_rq_done_q <= 1'b1;
          if (rue_wr_ok && rue_rq_ok) begin
            rue_wr_done_q <= 1'b0;
            rue_rq_done_q <= 1'b0;
            rue_state_q   <= R_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((rue_state_q == R_RSP) && rue_rsp_valid) begin
      rue_ctx_q <= rsp_data;
    end
  end

  // ===========================================================================
  // tx_ctx LOCK requests
  // ===========================================================================

  // A requester never locks a connection another requester of this unit
  // holds, so the store never sees two LOCKs of ours on one connection.
  logic [NUM_LOCK-1:0] lk_req, lk_held_q, lk_conflict, lk_elig, lk_grant;
  logic [NUM_LOCK-1:0][CIW-1:0] lk_conn;
  logic                         pres_valid_q;
  logic [LKW-1:0] pres_id_q, lk_gid, lk_id;
  logic lk_fire;
  logic [NUM_LOCK-1:0] lk_wr_req, lk_wr_grant;
  logic [LKW-1:0] wr_id;
  logic           wr_any;

  assign lk_req[NUM_PICKS-1:0]  = pk_lock_valid;
  assign lk_conn[NUM_PICKS-1:0] = pk_conn;
  assign lk_req[RUE_LOCK]       = rue_lock_valid;
  assign lk_conn[RUE_LOCK]      = rue_conn_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_LOCK; r++) begin
      lk_conflict[r] = 1'b0;
      for (int unsigned o = 0; o < NUM_LOCK; o++) begin
        if ((o != r) && lk_held_q[o] && (lk_conn[o] == lk_conn[r])) lk_conflict[r] = 1'b1;
      end
    end
  end

  assign lk_elig = lk_req & ~lk_conflict;

  hrm_rr_arb #(
      .N(NUM_LOCK)
  ) u_lock_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (lk_elig),
      .advance_i(lk_fire),
      .grant_o  (lk_grant)
  );

  always_comb begin
    lk_gid = '0;
    for (int unsigned r = 0; r < NUM_LOCK; r++) begin
      if (lk_grant[r]) lk_gid = LKW'(r);
    end
  end

  // The presented request stays until the store takes it
  assign lk_id           = pres_valid_q ? pres_id_q : lk_gid;
  assign ctx_req_valid_o = pres_valid_q || (lk_elig != '0);
  assign ctx_req_op_o    = ((lk_id == LKW'(RUE_LOCK)) && !rue_locked_q) ? CTX_READ : CTX_LOCK;
  assign ctx_req_conn_o  = conn_t'(lk_conn[lk_id]);
  assign ctx_req_wdata_o = '0;
  assign lk_fire         = ctx_req_valid_o && ctx_req_ready_i;

  for (genvar r = 0; r < NUM_PICKS; r++) begin : g_lock_ready
    assign pk_lock_ready[r] = lk_fire && (lk_id == LKW'(r));
  end
  assign rue_lock_ready = lk_fire && (lk_id == LKW'(RUE_LOCK));

  // Response routing, in request order
  logic tag_out_valid, tag_in_ready;
  logic [LKW-1:0] tag_out_id;
  logic [$clog2(NUM_LOCK+1)-1:0] tag_count;

  hrm_fifo #(
      .DEPTH(NUM_LOCK),
      .WIDTH(LKW)
  ) u_lock_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_fire),
      .in_ready_o (tag_in_ready),
      .in_data_i  (lk_id),
      .out_valid_o(tag_out_valid),
      .out_ready_i(ctx_rsp_valid_i),
      .out_data_o (tag_out_id),
      .count_o    (tag_count)
  );

  for (genvar r = 0; r < NUM_PICKS; r++) begin : g_rsp
    assign pk_rsp_valid[r] = ctx_rsp_valid_i && (tag_out_id == LKW'(r));
  end
  assign rue_rsp_valid            = ctx_rsp_valid_i && (tag_out_id == LKW'(RUE_LOCK));

  // Write-back, one per cycle
  assign lk_wr_req[NUM_PICKS-1:0] = pk_wr_valid;
  assign lk_wr_req[RUE_LOCK]      = rue_wr_valid;

  hrm_rr_arb #(
      .N(NUM_LOCK)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (lk_wr_req),
      .advance_i(wr_any),
      .grant_o  (lk_wr_grant)
  );

  always_comb begin
    wr_id = '0;
    for (int unsigned r = 0; r < NUM_LOCK; r++) begin
      if (lk_wr_grant[r]) wr_id = LKW'(r);
    end
  end

  assign wr_any         = (lk_wr_grant != '0);
  assign pk_wr_ready    = lk_wr_grant[NUM_PICKS-1:0];
  assign rue_wr_ready   = lk_wr_grant[RUE_LOCK];

  assign ctx_wr_valid_o = wr_any;
  assign ctx_wr_conn_o  = conn_t'(lk_conn[wr_id]);
  assign ctx_wr_data_o  = (wr_id == LKW'(RUE_LOCK)) ? rue_wr_data : pk_wr_data[wr_id[PKW-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pres_valid_q <= 1'b0;
      pres_id_q    <= '0;
      lk_held_q    <= '0;
    end else begin
      if (ctx_req_valid_o && !ctx_req_ready_i) begin
        pres_valid_q <= 1'b1;
        pres_id_q    <= lk_id;
      end else begin
        pres_valid_q <= 1'b0;
      end
      for (int unsigned r = 0; r < NUM_LOCK; r++) begin
        if (lk_fire && (lk_id == LKW'(r)) && (ctx_req_op_o == CTX_LOCK)) begin
          lk_held_q[r] <= 1'b1;
        end else if (lk_wr_grant[r]) begin
          lk_held_q[r] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Parameter and pace RAMs
  // ===========================================================================

  logic prm_we, prm_re, pace_we;
  logic [CIW-1:0] prm_waddr, pace_waddr;
  rue_result_t              prm_wdata;
  logic        [PACE_W-1:0] pace_wdata;
  logic        [   PKW-1:0] prm_id_q;
  logic                     prm_pend_q;
  logic        [ PRM_W-1:0] prm_raw;

  assign prm_re    = lk_fire && (lk_id != LKW'(RUE_LOCK));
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
      .raddr_i(lk_conn[lk_id]),
      .rdata_o(prm_raw),
      .we_i   (prm_we),
      .waddr_i(prm_waddr),
      .wdata_i(prm_wdata)
  );

  assign prm_rdata      = rue_result_t'(prm_raw);

  // Pace word: valid bit and earliest next send, cleared at setup
  assign pace_wr_engine = wr_any && (wr_id != LKW'(RUE_LOCK)) && pk_pace_wr[wr_id[PKW-1:0]];
  assign pace_we        = setup_fire || pace_wr_engine;
  assign pace_waddr     = setup_fire ? setup_i.conn[CIW-1:0] : lk_conn[wr_id];
  assign pace_wdata     = setup_fire ? '0 : {1'b1, pk_pace_next[wr_id[PKW-1:0]]};

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(PACE_W)
  ) u_pace (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (prm_re),
      .raddr_i(lk_conn[lk_id]),
      .rdata_o(pace_rdata),
      .we_i   (pace_we),
      .waddr_i(pace_waddr),
      .wdata_i(pace_wdata)
  );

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
  // Packet jobs: PSN write, pending pop, window append, send reference
  // ===========================================================================

  logic [NUM_PICKS-1:0] job_grant;
  logic [PKW-1:0] job_gid, job_id_q;
  logic job_busy_q, job_first_q;
  logic rd_done_q, wr_done_q, ref_done_q;
  desc_t job_desc_q, job_tail_q;
  desc_psn_t job_psn_q;
  logic job_pop_q, job_append_q;
  logic rd_ok, wr_ok, ref_ok, job_finish, job_take;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_job_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pk_job_valid),
      .advance_i(job_take),
      .grant_o  (job_grant)
  );

  always_comb begin
    job_gid = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (job_grant[p]) job_gid = PKW'(p);
    end
  end

  assign rd_ok          = !job_pop_q || rd_done_q || lk_rd_ready_i;
  assign wr_ok          = !job_append_q || wr_done_q || lk_wr_ready_i;
  assign ref_ok         = ref_done_q || ref_ready_i;
  assign job_finish     = job_busy_q && rd_ok && wr_ok && ref_ok;
  assign job_take       = (pk_job_valid != '0) && (!job_busy_q || job_finish);
  assign pk_job_ready   = job_take ? job_grant : '0;

  assign psn_wr_valid_o = job_busy_q && job_first_q;
  assign psn_wr_desc_o  = job_desc_q;
  assign psn_wr_data_o  = job_psn_q;

  assign lk_rd_valid_o  = job_busy_q && job_pop_q && !rd_done_q;
  assign lk_rd_desc_o   = job_desc_q;
  assign lk_wr_valid_o  = job_busy_q && job_append_q && !wr_done_q;
  assign lk_wr_desc_o   = job_tail_q;
  assign lk_wr_next_o   = job_desc_q;
  assign ref_valid_o    = job_busy_q && !ref_done_q;
  assign ref_o          = '{desc: job_desc_q, kind: REF_SEND, take: 1'b1};

  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_done
    assign pk_job_done[p] = job_finish && (job_id_q == PKW'(p));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_busy_q  <= 1'b0;
      job_first_q <= 1'b0;
      rd_done_q   <= 1'b0;
      wr_done_q   <= 1'b0;
      ref_done_q  <= 1'b0;
      job_id_q    <= '0;
    end else begin
      job_first_q <= job_take;
      if (job_take) begin
        job_busy_q <= 1'b1;
        job_id_q   <= job_gid;
        rd_done_q  <= 1'b0;
        wr_done_q  <= 1'b0;
        ref_done_q <= 1'b0;
      end else if (job_finish) begin
        job_busy_q <= 1'b0;
      end else begin
        if (lk_rd_valid_o && lk_rd_ready_i) rd_done_q <= 1'b1;
        if (lk_wr_valid_o && lk_wr_ready_i) wr_done_q <= 1'b1;
        if (ref_valid_o && ref_ready_i) ref_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_take) begin
      job_desc_q   <= pk_job_desc[job_gid];
      job_tail_q   <= pk_job_tail[job_gid];
      job_psn_q    <= pk_job_psn[job_gid];
      job_pop_q    <= pk_job_pop[job_gid];
      job_append_q <= pk_job_append[job_gid];
    end
  end

  // Link responses return in request order
  logic lkt_out_valid, lkt_in_ready;
  logic [PKW-1:0] lkt_out_id;
  logic [    2:0] lkt_count;

  hrm_fifo #(
      .DEPTH(4),
      .WIDTH(PKW)
  ) u_lk_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_rd_valid_o && lk_rd_ready_i),
      .in_ready_o (lkt_in_ready),
      .in_data_i  (job_id_q),
      .out_valid_o(lkt_out_valid),
      .out_ready_i(lk_rsp_valid_i),
      .out_data_o (lkt_out_id),
      .count_o    (lkt_count)
  );

  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_lk_rsp
    assign pk_lk_rsp[p] = lk_rsp_valid_i && (lkt_out_id == PKW'(p));
  end

  // ===========================================================================
  // Command slots
  // ===========================================================================

  // A pick runs only with a slot of the command queue reserved for its next
  // packet, so it never holds its tx_ctx lock while the formatter is busy.
  // Slots go to running picks first, then to a new pick.
  logic [NUM_PICKS-1:0] slot_rr;
  logic [     CQ_W-1:0] resv_q;
  logic [     CQ_W-1:0] cmdq_count;
  logic [       CQ_W:0] slot_used;
  logic                 slot_avail;
  logic slot_give, pop_take, cmd_take;
  logic [CQ_W-1:0] slot_rets;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_slot_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pk_slot_req),
      .advance_i(slot_give),
      .grant_o  (slot_rr)
  );

  assign slot_used     = (CQ_W + 1)'(cmdq_count) + (CQ_W + 1)'(resv_q);
  assign slot_avail    = (slot_used < (CQ_W + 1)'(CMDQ_DEPTH));
  assign slot_give     = slot_avail && (pk_slot_req != '0);
  assign pk_slot_grant = slot_give ? slot_rr : '0;
  assign pop_slot_ok   = slot_avail && (pk_slot_req == '0);
  assign pop_take      = pop_valid && pop_ready;

  always_comb begin
    slot_rets = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      slot_rets = slot_rets + CQ_W'(pk_slot_ret[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_q <= '0;
    end else begin
      resv_q <= resv_q + CQ_W'(slot_give) + CQ_W'(pop_take) - CQ_W'(cmd_take) - slot_rets;
    end
  end

  // ===========================================================================
  // Commands: retransmissions first
  // ===========================================================================

  logic [NUM_PICKS-1:0] cmd_grant;
  logic [      PKW-1:0] cmd_gid;
  logic                 cmdq_in_ready;
  logic cmdq_valid, cmdq_ready;
  logic [$bits(tx_cmd_t)-1:0] cmdq_out;
  logic retxq_in_ready, retxq_valid, retxq_ready;
  logic [$bits(tx_cmd_t)-1:0] retxq_out;
  logic [CQ_W:0] cmd_in_cnt_q, cmd_out_cnt_q, retxq_snap;
  logic retx_turn;
  logic [$clog2(RETXQ_DEPTH+1)-1:0] retxq_count;
  logic out_retx, out_take, out_valid_q;
  tx_cmd_t out_head, out_cmd_q;
  flow_label_t out_label;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_cmd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pk_cmd_valid),
      .advance_i(cmd_take),
      .grant_o  (cmd_grant)
  );

  always_comb begin
    cmd_gid = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (cmd_grant[p]) cmd_gid = PKW'(p);
    end
  end

  assign cmd_take     = cmdq_in_ready && (pk_cmd_valid != '0);
  assign pk_cmd_ready = cmd_take ? cmd_grant : '0;

  hrm_fifo #(
      .DEPTH(CMDQ_DEPTH),
      .WIDTH($bits(tx_cmd_t))
  ) u_cmd_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_take),
      .in_ready_o (cmdq_in_ready),
      .in_data_i  (pk_cmd[cmd_gid]),
      .out_valid_o(cmdq_valid),
      .out_ready_i(cmdq_ready),
      .out_data_o (cmdq_out),
      .count_o    (cmdq_count)
  );

  assign retx_ready_o = init_done_i && retxq_in_ready;

  // A retransmission keeps the count of first transmissions queued ahead
  // of it, and leaves only after them: the scheduler writes a packet to the
  // window list before its command leaves, so the acknowledgment processor
  // can resend a packet whose first transmission still waits here.
  hrm_fifo #(
      .DEPTH(RETXQ_DEPTH),
      .WIDTH(CQ_W + 1 + $bits(tx_cmd_t))
  ) u_retx_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retx_valid_i && retx_ready_o),
      .in_ready_o (retxq_in_ready),
      .in_data_i  ({cmd_in_cnt_q, retx_i}),
      .out_valid_o(retxq_valid),
      .out_ready_i(retxq_ready),
      .out_data_o ({retxq_snap, retxq_out}),
      .count_o    (retxq_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_in_cnt_q  <= '0;
      cmd_out_cnt_q <= '0;
    end else begin
      if (cmd_take) cmd_in_cnt_q <= cmd_in_cnt_q + 1'b1;
      if (cmdq_valid && cmdq_ready) cmd_out_cnt_q <= cmd_out_cnt_q + 1'b1;
    end
  end

  assign retx_turn   = retxq_valid && (retxq_snap == cmd_out_cnt_q);

  // ===========================================================================
  // Output register with the current flow label
  // ===========================================================================

  // Every command takes its connection's flow label as it leaves, so a
  // retransmission follows a repath and labels never step back on the wire.
  // The label RAM is a copy of the parameter RAM's label field.
  assign out_retx    = retx_turn;
  assign out_head    = tx_cmd_t'(out_retx ? retxq_out : cmdq_out);
  assign out_take    = (out_retx || cmdq_valid) && (!out_valid_q || cmd_ready_i);
  assign retxq_ready = out_take && out_retx;
  assign cmdq_ready  = out_take && !out_retx;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(FLOW_LABEL_W)
  ) u_label (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (out_take),
      .raddr_i(out_head.conn[CIW-1:0]),
      .rdata_o(out_label),
      .we_i   (prm_we),
      .waddr_i(prm_waddr),
      .wdata_i(prm_wdata.flow_label)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_take) begin
      out_valid_q <= 1'b1;
    end else if (cmd_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_take) out_cmd_q <= out_head;
  end

  always_comb begin
    cmd_o            = out_cmd_q;
    cmd_o.flow_label = out_label;
  end

  assign cmd_valid_o  = out_valid_q;

  // Commands still here, for the teardown fence
  assign cmd_queued_o = 8'(cmdq_count) + 8'(retxq_count) + 8'(out_valid_q);

  assign stat_inc_o   = '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_op_o, ctx_req_conn_o
                        }, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_rd, lk_rd_valid_o, lk_rd_ready_i, lk_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_wr, lk_wr_valid_o, lk_wr_ready_i, {lk_wr_desc_o, lk_wr_next_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_tagged, ctx_rsp_valid_i |-> tag_out_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_tag_room, lk_fire |-> tag_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_lk_tag_room, (lk_rd_valid_o && lk_rd_ready_i) |-> lkt_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_tag_bound, tag_count <= $bits(tag_count)'(NUM_LOCK), clk_i, rst_ni)
  `HRM_ASSERT(a_lk_tag_bound, lkt_count <= 3'd1 + 3'(lk_rsp_valid_i), clk_i, rst_ni)
  `HRM_ASSERT(a_cmdq_bound, slot_used <= (CQ_W + 1)'(CMDQ_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_reserved, cmd_take |-> (resv_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_retxq_bound, retxq_count <= $bits(retxq_count)'(RETXQ_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_retx_order,
              retxq_valid |-> ((retxq_snap - cmd_out_cnt_q) <= (CQ_W + 1)'(cmdq_count)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_rueq_bound, rueq_count <= $bits(rueq_count)'(RUE_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_lk_rsp_tagged, lk_rsp_valid_i |-> lkt_out_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_no_ctx_before_init, ctx_req_valid_o |-> init_done_i, clk_i, rst_ni)
  `HRM_ASSERT(a_one_lock_per_conn, lk_fire |-> !lk_conflict[lk_id], clk_i, rst_ni)
  `HRM_ASSERT(a_wake0_range, wake_valid_i[0] |-> (int'(wake_conn_i[0]) < int'(NUM_CONN)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_wake1_range, wake_valid_i[1] |-> (int'(wake_conn_i[1]) < int'(NUM_CONN)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_wake2_range, wake_valid_i[2] |-> (int'(wake_conn_i[2]) < int'(NUM_CONN)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_rue_range, rue_valid_i |-> (int'(rue_i.conn) < int'(NUM_CONN)), clk_i, rst_ni)
  `HRM_ASSERT(a_setup_range, setup_valid_i |-> (int'(setup_i.conn) < int'(NUM_CONN)), clk_i, rst_ni)

endmodule
