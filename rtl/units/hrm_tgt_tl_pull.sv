// =============================================================================
// hrm_tgt_tl_pull.sv : target pull delivery, answers, timers and re-delivery
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_pull
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // A new pull request in the class stream; ready when its descriptor,
    // timer and state are set up. Its later beats may pass before that.
    input  logic         dlv_valid_i,
    input  logic         dlv_first_i,
    output logic         dlv_ready_o,
    input  rx_pkt_meta_t dlv_meta_i,

    // First cycle of a pull at the ULP port, and whether it is a re-delivery
    input logic show_i,
    input logic show_redlv_i,

    // ULP answers to pulls
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  tgt_rsp_t rsp_i,

    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    output logic         st_wr_valid_o,
    input  logic         st_wr_ready_i,
    output desc_t        st_wr_desc_o,
    output desc_static_t st_wr_data_o,
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         lk_wr_valid_o,
    input  logic         lk_wr_ready_i,
    output desc_t        lk_wr_desc_o,
    output desc_t        lk_wr_next_o,

    output logic    tctx_req_valid_o,
    input  logic    tctx_req_ready_i,
    output ctx_op_e tctx_req_op_o,
    output conn_t   tctx_req_conn_o,
    input  logic    tctx_rsp_valid_i,
    input  tx_ctx_t tctx_rsp_data_i,
    output logic    tctx_wr_valid_o,
    output conn_t   tctx_wr_conn_o,
    output tx_ctx_t tctx_wr_data_o,

    output logic  wake_valid_o,
    input  logic  wake_ready_i,
    output conn_t wake_conn_o,

    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,
    output logic     tmr_rel_o,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Receive context checks
    output logic     op_valid_o,
    input  logic     op_ready_i,
    output tctx_op_t op_o,
    input  logic     res_valid_i,
    input  logic     res_gen_ok_i,
    input  logic     res_stale_i,
    input  logic     res_go_i,

    // Pulls going out again
    output logic          rdlv_valid_o,
    input  logic          rdlv_ready_i,
    output tgt_req_meta_t rdlv_o,

    // A descriptor now carries a pull response
    output logic  rel_set_valid_o,
    input  logic  rel_set_ready_i,
    output desc_t rel_set_desc_o,
    output conn_t rel_set_conn_o,
    output htag_t rel_set_tag_o,

    // Target-class packets admitted and taken. A pull goes out again only
    // after every request admitted before its re-delivery was granted, and
    // the class stream holds the requests admitted later until it has.
    input  logic [7:0] admits_i,
    input  logic [7:0] taken_i,
    output logic       rdlv_hold_o,

    // Release of a stale TRSP_ACCEPT, presented at once
    output logic     srel_valid_o,
    input  logic     srel_ready_i,
    output tgt_rel_t srel_o,

    // Timer entries of an old generation that released their pull
    output logic [1:0] stale_o,

    output logic ready_o
);

  localparam int unsigned PW = $clog2(POOL);
  localparam int unsigned DW_W = $bits(dword_t);

  time_t now;
  assign now = ts_i[TIME_W-1:0];

  // ===========================================================================
  // Match words, cleared after reset
  // ===========================================================================

  logic sweep_q;
  logic [PW-1:0] sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == PW'(POOL - 1)) sweep_q <= 1'b0;
    end
  end

  assign ready_o = !sweep_q;

  // One write a cycle: the sweep, then the match stage, then the
  // re-delivery engine, then delivery. A write that puts a pull at the ULP
  // also reserves its timeout entry and takes its serial, and the entry is
  // timed from the first cycle the pull is presented.
  logic sr_re, sr_we;
  logic [PW-1:0] sr_raddr, sr_waddr;
  dword_t sr_wdata;
  logic [DW_W-1:0] sr_rdata;
  logic m_we, x_we, d_we, x_wgrant, d_wgrant, x_push;
  logic [PW-1:0] m_waddr, x_waddr, d_waddr;
  dword_t m_wdata, x_wdata, d_wdata;
  logic tq_room, tq_first_room, tq_redlv_room, tq_push;
  tser_t tq_serial;

  assign x_push   = x_we && (x_wdata.st == DS_AT_ULP);
  assign x_wgrant = !sweep_q && !m_we && x_we && (!x_push || (tq_room && tq_redlv_room));
  assign d_wgrant = !sweep_q && !m_we && !x_we && d_we && tq_room && tq_first_room;
  assign sr_we    = sweep_q || m_we || x_wgrant || d_wgrant;
  assign tq_push  = (x_wgrant && x_push) || d_wgrant;

  always_comb begin
    sr_waddr = d_waddr;
    sr_wdata = d_wdata;
    if (sweep_q) begin
      sr_waddr = sweep_addr_q;
      sr_wdata = '0;
    end else if (m_we) begin
      sr_waddr = m_waddr;
      sr_wdata = m_wdata;
    end else if (x_we) begin
      sr_waddr = x_waddr;
      sr_wdata = x_wdata;
    end
    if (tq_push) begin
      sr_wdata.serial  = tq_serial;
      sr_wdata.spilled = 1'b0;
    end
  end

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(DW_W)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sr_re),
      .raddr_i(sr_raddr),
      .rdata_o(sr_rdata),
      .we_i   (sr_we),
      .waddr_i(sr_waddr),
      .wdata_i(sr_wdata)
  );

  // ===========================================================================
  // Shared ports, the choice held while a request waits
  // ===========================================================================

  // Static writes: responses and deliveries take turns
  logic q_st_wr_valid, d_st_valid, st_wr_pick_q, st_wr_hold_q, st_wr_q_src, st_wr_turn_q;
  desc_t q_st_wr_desc;
  desc_static_t q_st_wr_data, d_st_data;
  desc_t d_st_desc;

  assign st_wr_q_src = st_wr_hold_q ? st_wr_pick_q :
                            (q_st_wr_valid && (!d_st_valid || st_wr_turn_q));
  assign st_wr_valid_o = st_wr_q_src ? q_st_wr_valid : d_st_valid;
  assign st_wr_desc_o = st_wr_q_src ? q_st_wr_desc : d_st_desc;
  assign st_wr_data_o = st_wr_q_src ? q_st_wr_data : d_st_data;

  // Static reads: responses, then the re-delivery engine
  logic q_st_rd_valid, x_st_rd_valid, st_rd_pick_q, st_rd_hold_q, st_rd_q_src;
  desc_t q_st_rd_desc, x_st_rd_desc;

  assign st_rd_q_src   = st_rd_hold_q ? st_rd_pick_q : q_st_rd_valid;
  assign st_rd_valid_o = st_rd_q_src ? q_st_rd_valid : x_st_rd_valid;
  assign st_rd_desc_o  = st_rd_q_src ? q_st_rd_desc : x_st_rd_desc;

  // Timer commands: re-delivery engine, refusals, then response cancels
  // and spilled target timers in turn
  logic x_tmr_valid, q_tmr_valid, s_tmr_valid, n_tmr_valid;
  tmr_cmd_t x_tmr_cmd, q_tmr_cmd, s_tmr_cmd, n_tmr_cmd;
  logic [3:0] tmr_req, tmr_pick;
  logic [1:0] tmr_src_q;
  logic tmr_hold_q, tmr_turn_q;

  assign tmr_req = {n_tmr_valid, s_tmr_valid, q_tmr_valid, x_tmr_valid};

  // The held choice is kept as an index, so the start state before reset
  // also picks at most one source for the unique case below
  always_comb begin
    tmr_pick = '0;
    if (tmr_hold_q) begin
      tmr_pick[tmr_src_q] = 1'b1;
    end else begin
      if (tmr_req[0]) tmr_pick = 4'b0001;
      else if (tmr_req[3]) tmr_pick = 4'b1000;
      else if (tmr_req[1] && (!tmr_req[2] || tmr_turn_q)) tmr_pick = 4'b0010;
      else if (tmr_req[2]) tmr_pick = 4'b0100;
    end
  end

  assign tmr_valid_o = |(tmr_pick & tmr_req);

  // Re-delivery timers carry a delay, and the time is added as they leave
  assign tmr_rel_o   = tmr_pick[0] || tmr_pick[3];

  always_comb begin
    unique case (1'b1)
      tmr_pick[0]: tmr_cmd_o = x_tmr_cmd;
      tmr_pick[1]: tmr_cmd_o = q_tmr_cmd;
      tmr_pick[3]: tmr_cmd_o = n_tmr_cmd;
      default:     tmr_cmd_o = s_tmr_cmd;
    endcase
  end

  // Receive context checks: re-delivery engine, then refusals. Results come
  // back in issue order to the unit that asked.
  logic x_op_valid, n_op_valid, op_pick_q, op_hold_q, op_x_src;
  tctx_op_t x_op, n_op;

  assign op_x_src   = op_hold_q ? op_pick_q : x_op_valid;
  assign op_valid_o = op_x_src ? x_op_valid : n_op_valid;
  assign op_o       = op_x_src ? x_op : n_op;

  logic reso_valid, reso_in_ready, reso_engine;
  logic [$clog2(8+1)-1:0] unused_reso_level;

  hrm_fifo #(
      .DEPTH(8),
      .WIDTH(1)
  ) u_res_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (op_valid_o && op_ready_i),
      .in_ready_o (reso_in_ready),
      .in_data_i  (op_x_src),
      .out_valid_o(reso_valid),
      .out_ready_i(res_valid_i),
      .out_data_o (reso_engine),
      .count_o    (unused_reso_level)
  );

  // References: responses, then the re-delivery engine
  logic q_ref_valid, x_ref_valid, ref_pick_q, ref_hold_q, ref_q_src;
  ref_msg_t q_ref, x_ref;

  assign ref_q_src   = ref_hold_q ? ref_pick_q : q_ref_valid;
  assign ref_valid_o = ref_q_src ? q_ref_valid : x_ref_valid;
  assign ref_o       = ref_q_src ? q_ref : x_ref;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_wr_hold_q <= 1'b0;
      st_wr_pick_q <= 1'b0;
      st_wr_turn_q <= 1'b0;
      tmr_turn_q   <= 1'b0;
      st_rd_hold_q <= 1'b0;
      st_rd_pick_q <= 1'b0;
      tmr_hold_q   <= 1'b0;
      tmr_src_q    <= '0;
      op_hold_q    <= 1'b0;
      op_pick_q    <= 1'b0;
      ref_hold_q   <= 1'b0;
      ref_pick_q   <= 1'b0;
    end else begin
      st_wr_hold_q <= st_wr_valid_o && !st_wr_ready_i;
      st_wr_pick_q <= st_wr_q_src;
      if (st_wr_valid_o && st_wr_ready_i) st_wr_turn_q <= !st_wr_q_src;
      if (tmr_valid_o && tmr_ready_i && (tmr_pick[1] || tmr_pick[2])) tmr_turn_q <= tmr_pick[2];
      st_rd_hold_q <= st_rd_valid_o && !st_rd_ready_i;
      st_rd_pick_q <= st_rd_q_src;
      tmr_hold_q   <= tmr_valid_o && !tmr_ready_i;
      tmr_src_q    <= {tmr_pick[3] || tmr_pick[2], tmr_pick[3] || tmr_pick[1]};
      op_hold_q    <= op_valid_o && !op_ready_i;
      op_pick_q    <= op_x_src;
      ref_hold_q   <= ref_valid_o && !ref_ready_i;
      ref_pick_q   <= ref_q_src;
    end
  end

  // Static responses return in read order to the unit that asked
  logic rdo_valid, rdo_in_ready, rdo_engine;
  logic [$clog2(8+1)-1:0] unused_rdo_level;

  hrm_fifo #(
      .DEPTH(8),
      .WIDTH(1)
  ) u_rd_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (st_rd_valid_o && st_rd_ready_i),
      .in_ready_o (rdo_in_ready),
      .in_data_i  (!st_rd_q_src),
      .out_valid_o(rdo_valid),
      .out_ready_i(st_rsp_valid_i),
      .out_data_o (rdo_engine),
      .count_o    (unused_rdo_level)
  );

  // ===========================================================================
  // Delivery: static image, and the match word with its timeout entry
  // ===========================================================================

  logic d_st_done_q, d_sr_done_q, d_st_ok, d_sr_ok;

  always_comb begin
    d_st_data             = '0;
    d_st_data.kind        = DK_PULL_DATA;
    d_st_data.conn        = dlv_meta_i.conn;
    d_st_data.gen         = dlv_meta_i.gen;
    d_st_data.ordered     = dlv_meta_i.ordered;
    d_st_data.rsn         = dlv_meta_i.rsn;
    d_st_data.ulp_hdr     = dlv_meta_i.ulp_hdr;
    d_st_data.pull_len    = dlv_meta_i.len;
    d_st_data.peer_handle = dlv_meta_i.handle;
  end

  assign d_st_desc = dlv_meta_i.desc;
  assign d_st_valid = dlv_valid_i && ready_o && !d_st_done_q;
  assign d_we = dlv_valid_i && ready_o && !d_sr_done_q;
  assign d_waddr = PW'(dlv_meta_i.desc);
  assign d_wdata = '{
          st: DS_AT_ULP,
          ordered: dlv_meta_i.ordered,
          conn: dlv_meta_i.conn,
          gen: dlv_meta_i.gen,
          rsn: dlv_meta_i.rsn,
          serial: '0,
          spilled: 1'b0,
          listed: 1'b0,
          due: 1'b0,
          answered: 1'b0
      };

  assign d_st_ok = d_st_done_q || (!st_wr_q_src && st_wr_ready_i);
  assign d_sr_ok = d_sr_done_q || d_wgrant;
  assign dlv_ready_o = dlv_valid_i && ready_o && d_st_ok && d_sr_ok;

  // A delivery that loses the ports on its first beat finishes on a later
  // one, so two-beat pulls keep the class stream at one packet every two
  // cycles. Answers wait while such a delivery is unfinished, because the ULP
  // may already hold its request. The match stage skips a read while a
  // first-beat state write can lose to its write, so that write finds the
  // next cycle free.
  logic rsp_hold, m_yield, m_next_q;

  assign rsp_hold = dlv_valid_i && !dlv_first_i;
  assign m_yield  = dlv_valid_i && dlv_first_i && !d_sr_done_q && m_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_next_q <= 1'b0;
    end else begin
      m_next_q <= sr_re;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_st_done_q <= 1'b0;
      d_sr_done_q <= 1'b0;
    end else if (dlv_ready_o) begin
      d_st_done_q <= 1'b0;
      d_sr_done_q <= 1'b0;
    end else begin
      if (d_st_valid && d_st_ok) d_st_done_q <= 1'b1;
      if (d_we && d_wgrant) d_sr_done_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Target timers: a queue in delivery order, the wheel only for spills
  // ===========================================================================

  logic tq_valid, tq_ready;
  tq_op_t tq_op;

  hrm_tgt_tl_tmo #(
      .POOL(POOL)
  ) u_tmo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .now_i       (now),
      .wr_valid_i  (sr_we),
      .wr_addr_i   (sr_waddr),
      .wr_data_i   (sr_wdata),
      .room_o      (tq_room),
      .first_room_o(tq_first_room),
      .redlv_room_o(tq_redlv_room),
      .serial_o    (tq_serial),
      .push_i      (tq_push),
      .redlv_i     (x_wgrant && x_push),
      .push_desc_i (sr_waddr),
      .show_i      (show_i),
      .show_redlv_i(show_redlv_i),
      .op_valid_o  (tq_valid),
      .op_ready_i  (tq_ready),
      .op_o        (tq_op)
  );

  // ===========================================================================
  // Match: ULP answers and timer expiries against the descriptor's state
  // ===========================================================================

  logic kick_valid, kick_ready, qjob_valid, qjob_ready, xjob_valid, x_done, njob_valid, njob_pop;
  desc_t kick_desc;
  rjob_t qjob;
  xjob_t xjob;
  njob_t njob;

  hrm_tgt_tl_match #(
      .POOL(POOL)
  ) u_match (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ready_i      (ready_o && !m_yield),
      .rsp_valid_i  (rsp_valid_i && !rsp_hold),
      .rsp_ready_o  (rsp_ready_o),
      .rsp_i        (rsp_i),
      .exp_valid_i  (exp_valid_i),
      .exp_ready_o  (exp_ready_o),
      .exp_i        (exp_i),
      .tq_valid_i   (tq_valid),
      .tq_ready_o   (tq_ready),
      .tq_op_i      (tq_op),
      .kick_valid_i (kick_valid),
      .kick_ready_o (kick_ready),
      .kick_desc_i  (kick_desc),
      .re_o         (sr_re),
      .raddr_o      (sr_raddr),
      .rdata_i      (sr_rdata),
      .wr_valid_i   (sr_we),
      .wr_addr_i    (sr_waddr),
      .wr_data_i    (sr_wdata),
      .we_o         (m_we),
      .waddr_o      (m_waddr),
      .wdata_o      (m_wdata),
      .qjob_valid_o (qjob_valid),
      .qjob_ready_i (qjob_ready),
      .qjob_o       (qjob),
      .xjob_valid_o (xjob_valid),
      .xjob_pop_i   (x_done),
      .xjob_o       (xjob),
      .njob_valid_o (njob_valid),
      .njob_pop_i   (njob_pop),
      .njob_o       (njob),
      .spill_valid_o(s_tmr_valid),
      .spill_ready_i(tmr_pick[2] && tmr_ready_i),
      .spill_cmd_o  (s_tmr_cmd),
      .srel_valid_o (srel_valid_o),
      .srel_ready_i (srel_ready_i),
      .srel_o       (srel_o)
  );

  // ===========================================================================
  // Response queuing
  // ===========================================================================

  logic  q_lock_valid;
  conn_t q_lock_conn;

  hrm_tgt_tl_rspq u_rspq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (qjob_valid),
      .job_ready_o     (qjob_ready),
      .job_i           (qjob),
      .st_rd_valid_o   (q_st_rd_valid),
      .st_rd_ready_i   (st_rd_q_src && st_rd_ready_i),
      .st_rd_desc_o    (q_st_rd_desc),
      .st_rsp_valid_i  (st_rsp_valid_i && !rdo_engine),
      .st_rsp_data_i   (st_rsp_data_i),
      .st_wr_valid_o   (q_st_wr_valid),
      .st_wr_ready_i   (st_wr_q_src && st_wr_ready_i),
      .st_wr_desc_o    (q_st_wr_desc),
      .st_wr_data_o    (q_st_wr_data),
      .lk_wr_valid_o   (lk_wr_valid_o),
      .lk_wr_ready_i   (lk_wr_ready_i),
      .lk_wr_desc_o    (lk_wr_desc_o),
      .lk_wr_next_o    (lk_wr_next_o),
      .tctx_req_valid_o(q_lock_valid),
      .tctx_req_ready_i(tctx_req_ready_i),
      .tctx_req_conn_o (q_lock_conn),
      .tctx_rsp_valid_i(tctx_rsp_valid_i),
      .tctx_rsp_data_i (tctx_rsp_data_i),
      .tctx_wr_valid_o (tctx_wr_valid_o),
      .tctx_wr_conn_o  (tctx_wr_conn_o),
      .tctx_wr_data_o  (tctx_wr_data_o),
      .wake_valid_o    (wake_valid_o),
      .wake_ready_i    (wake_ready_i),
      .wake_conn_o     (wake_conn_o),
      .tmr_valid_o     (q_tmr_valid),
      .tmr_ready_i     (tmr_pick[1] && tmr_ready_i),
      .tmr_cmd_o       (q_tmr_cmd),
      .rel_set_valid_o (rel_set_valid_o),
      .rel_set_ready_i (rel_set_ready_i),
      .rel_set_desc_o  (rel_set_desc_o),
      .rel_set_conn_o  (rel_set_conn_o),
      .rel_set_tag_o   (rel_set_tag_o),
      .ref_valid_o     (q_ref_valid),
      .ref_ready_i     (ref_q_src && ref_ready_i),
      .ref_o           (q_ref),
      .stale_o         (stale_o[0])
  );

  assign tctx_req_valid_o = q_lock_valid;
  assign tctx_req_op_o    = CTX_LOCK;
  assign tctx_req_conn_o  = q_lock_conn;

  // ===========================================================================
  // Refusals: re-delivery timer, RNR rewind and the lists of parked pulls
  // ===========================================================================

  logic pl_valid, pl_pop, pl_done, pl_head, pl_orphan, pl_next_valid;
  conn_t pl_conn;
  gen_t  pl_gen;
  desc_t pl_desc, pl_next;

  hrm_tgt_tl_refuse #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL)
  ) u_refuse (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .job_valid_i     (njob_valid),
      .job_pop_o       (njob_pop),
      .job_i           (njob),
      .tmr_valid_o     (n_tmr_valid),
      .tmr_grant_i     (tmr_pick[3] && tmr_ready_i),
      .tmr_cmd_o       (n_tmr_cmd),
      .op_valid_o      (n_op_valid),
      .op_grant_i      (!op_x_src && op_ready_i),
      .op_o            (n_op),
      .res_valid_i     (res_valid_i && !reso_engine),
      .res_gen_ok_i    (res_gen_ok_i),
      .eng_valid_i     (pl_valid),
      .eng_pop_i       (pl_pop),
      .eng_done_o      (pl_done),
      .eng_conn_i      (pl_conn),
      .eng_gen_i       (pl_gen),
      .eng_desc_i      (pl_desc),
      .eng_head_o      (pl_head),
      .eng_orphan_o    (pl_orphan),
      .eng_next_valid_o(pl_next_valid),
      .eng_next_o      (pl_next)
  );

  // ===========================================================================
  // Re-delivery engine
  // ===========================================================================

  hrm_tgt_tl_redlv #(
      .POOL(POOL)
  ) u_redlv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .job_valid_i    (xjob_valid),
      .job_done_o     (x_done),
      .job_i          (xjob),
      .st_rd_valid_o  (x_st_rd_valid),
      .st_rd_grant_i  (!st_rd_q_src && st_rd_ready_i),
      .st_rd_desc_o   (x_st_rd_desc),
      .st_rsp_valid_i (st_rsp_valid_i && rdo_engine),
      .st_rsp_data_i  (st_rsp_data_i),
      .op_valid_o     (x_op_valid),
      .op_grant_i     (op_x_src && op_ready_i),
      .op_o           (x_op),
      .res_valid_i    (res_valid_i && reso_engine),
      .res_gen_ok_i   (res_gen_ok_i),
      .res_stale_i    (res_stale_i),
      .res_go_i       (res_go_i),
      .sr_we_o        (x_we),
      .sr_grant_i     (x_wgrant),
      .sr_waddr_o     (x_waddr),
      .sr_wdata_o     (x_wdata),
      .tmr_valid_o    (x_tmr_valid),
      .tmr_grant_i    (tmr_pick[0] && tmr_ready_i),
      .tmr_cmd_o      (x_tmr_cmd),
      .ref_valid_o    (x_ref_valid),
      .ref_grant_i    (!ref_q_src && ref_ready_i),
      .ref_o          (x_ref),
      .pl_valid_o     (pl_valid),
      .pl_pop_o       (pl_pop),
      .pl_done_i      (pl_done),
      .pl_conn_o      (pl_conn),
      .pl_gen_o       (pl_gen),
      .pl_desc_o      (pl_desc),
      .pl_head_i      (pl_head),
      .pl_orphan_i    (pl_orphan),
      .pl_next_valid_i(pl_next_valid),
      .pl_next_i      (pl_next),
      .kick_valid_o   (kick_valid),
      .kick_ready_i   (kick_ready),
      .kick_desc_o    (kick_desc),
      .admits_i       (admits_i),
      .taken_i        (taken_i),
      .hold_o         (rdlv_hold_o),
      .rdlv_valid_o   (rdlv_valid_o),
      .rdlv_ready_i   (rdlv_ready_i),
      .rdlv_o         (rdlv_o),
      .stale_o        (stale_o[1])
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_st_wr, st_wr_valid_o, st_wr_ready_i, {st_wr_desc_o, st_wr_data_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_cmd_o.index, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_srel, srel_valid_o, srel_ready_i, srel_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rdo_room, (st_rd_valid_o && st_rd_ready_i) |-> rdo_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_answer_after_delivery, rsp_ready_o |-> !rsp_hold, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, st_rsp_valid_i |-> rdo_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_tq_push_write, tq_push |-> (sr_we && (sr_wdata.st == DS_AT_ULP)), clk_i, rst_ni)
  `HRM_ASSERT(a_res_order_room, (op_valid_o && op_ready_i) |-> reso_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_res_expected, res_valid_i |-> reso_valid, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_op, op_valid_o, op_ready_i, op_o, clk_i, rst_ni)

endmodule
