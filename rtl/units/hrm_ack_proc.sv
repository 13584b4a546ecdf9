// =============================================================================
// hrm_ack_proc.sv : acknowledgment processor and retransmission engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024,
    parameter int unsigned DATA_WIN = 128,
    parameter  int unsigned REQ_WIN  = 32,
    parameter  int unsigned JOBS     = 16,
    localparam int unsigned RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // ACK and NACK class from the parser
    input  logic     rx_valid_i,
    output logic     rx_ready_o,
    input  rx_ctrl_t rx_i,

    // Formatter reports
    input  logic     done_valid_i,
    output logic     done_ready_o,
    input  tx_done_t done_i,

    // Teardown commands from the register block
    input  logic  td_valid_i,
    output logic  td_ready_o,
    input  conn_t td_conn_i,
    output logic  td_done_o,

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

    // rx_ctx client, for the receive side of a retry limit
    output logic                rctx_req_valid_o,
    input  logic                rctx_req_ready_i,
    output ctx_op_e             rctx_req_op_o,
    output conn_t               rctx_req_conn_o,
    output logic [RX_CTX_W-1:0] rctx_req_wdata_o,
    input  logic                rctx_rsp_valid_i,
    input  logic [RX_CTX_W-1:0] rctx_rsp_data_i,
    output logic                rctx_wr_valid_o,
    output conn_t               rctx_wr_conn_o,
    output logic [RX_CTX_W-1:0] rctx_wr_data_o,

    // Descriptor store
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         conv_valid_o,
    output desc_t        conv_desc_o,
    output desc_conv_t   conv_o,
    output logic         psn_rd_valid_o,
    input  logic         psn_rd_ready_i,
    output desc_t        psn_rd_desc_o,
    input  logic         psn_rsp_valid_i,
    input  desc_psn_t    psn_rsp_data_i,
    output logic         time_rd_valid_o,
    input  logic         time_rd_ready_i,
    output desc_t        time_rd_desc_o,
    input  logic         time_rsp_valid_i,
    input  desc_time_t   time_rsp_data_i,
    input  logic         pick_valid_i,
    input  desc_t        pick_desc_i,
    input  logic         sent_valid_i,
    input  desc_t        sent_desc_i,
    output logic         lk_rd_valid_o,
    input  logic         lk_rd_ready_i,
    output desc_t        lk_rd_desc_o,
    input  logic         lk_rsp_valid_i,
    input  desc_t        lk_rsp_next_i,
    input  desc_kind_e   lk_rsp_kind_i,
    output logic         rl_rd_valid_o,
    output desc_t        rl_rd_desc_o,
    output logic         rl_rd_self_o,
    input  logic         rl_rsp_valid_i,
    input  desc_t        rl_rsp_next_i,
    input  desc_kind_e   rl_rsp_kind_i,

    // Completions for the initiator layer
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_evt_t cpl_o,

    // Retransmissions, fills and wakes for the scheduler
    output logic      retx_valid_o,
    input  logic      retx_ready_i,
    output retx_req_t retx_o,
    output logic      wake_valid_o,
    input  logic      wake_ready_i,
    output conn_t     wake_conn_o,

    // Connections for the resend ring, and the marks its walks pass
    output logic            rs_wake_valid_o,
    input  logic            rs_wake_ready_i,
    output conn_t           rs_wake_conn_o,
    input  logic [POOL-1:0] filled_i,
    output logic [POOL-1:0] acked_o,

    // Rate-update events
    output logic     rue_valid_o,
    input  logic     rue_ready_i,
    output rue_evt_t rue_o,

    // Full RESYNC to the formatter
    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_pkt_t ctrl_o,

    // Retransmission and RNR timers
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,
    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o,

    // ACKs of another generation
    output logic                  ack_err_valid_o,
    output err_evt_t              ack_err_o,
    output logic     [ST_NUM-1:0] ack_stat_inc_o,

    // RNR slots in use
    output logic [15:0] rnr_used_o
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1;
  localparam int unsigned IDX_W = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1;
  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  // The time is registered where it enters, so the expiry sums of both
  // engines start at a flop. Their timers and stamps run a cycle late.
  time_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= ts_i[TIME_W-1:0];
    end
  end

  // Configuration is registered once here, so a register write reaches the
  // release path and the serial engine one cycle later
  cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CFG_DEFAULT;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ===========================================================================
  // ACK class decode and serial job choice
  // ===========================================================================

  logic                 sweep;
  logic                 slow_ready;
  logic                 slow_act;
  conn_t                slow_act_conn;
  logic                 slow_idle;
  logic                 job_valid;
  slow_job_t            job;
  logic                 want_valid;
  logic      [JOBS-1:0] want_hit;
  logic                 ack_valid;
  ack_job_t             ack_job;
  logic                 rel_ack_ready;
  logic                 rel_idle;
  logic                 rel_evt_idle;
  logic                 loss_idle;
  logic      [JOBS-1:0] rel_held;
  logic      [JOBS-1:0] rel_used;
  conn_t     [JOBS-1:0] rel_held_conn;

  hrm_ack_proc_intake #(
      .POOL(POOL),
      .JOBS(JOBS)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rx_valid_i     (rx_valid_i),
      .rx_ready_o     (rx_ready_o),
      .rx_i           (rx_i),
      .done_valid_i   (done_valid_i),
      .done_ready_o   (done_ready_o),
      .done_i         (done_i),
      .td_valid_i     (td_valid_i),
      .td_ready_o     (td_ready_o),
      .td_conn_i      (td_conn_i),
      .exp_valid_i    (exp_valid_i),
      .exp_ready_o    (exp_ready_o),
      .exp_i          (exp_i),
      .ack_valid_o    (ack_valid),
      .ack_ready_i    (rel_ack_ready),
      .ack_o          (ack_job),
      .want_valid_o   (want_valid),
      .want_hit_o     (want_hit),
      .rel_held_i     (rel_held),
      .rel_used_i     (rel_used),
      .rel_held_conn_i(rel_held_conn),
      .rel_evt_idle_i (rel_evt_idle),
      .loss_idle_i    (loss_idle),
      .sweep_i        (sweep),
      .job_valid_o    (job_valid),
      .job_ready_i    (slow_ready),
      .job_o          (job)
  );

  // ===========================================================================
  // tx_ctx client shared by both engines
  // ===========================================================================

  logic                 s_req_valid;
  logic                 s_req_ready;
  conn_t                s_req_conn;
  logic                 s_rsp_valid;
  logic                 r_req_valid;
  logic                 r_req_ready;
  conn_t                r_req_conn;
  logic     [JOB_W-1:0] r_req_tag;
  logic                 r_rsp_valid;
  logic     [JOB_W-1:0] r_rsp_tag;
  logic     [ JOBS-1:0] r_rsp_hot;
  logic                 s_wr_valid;
  conn_t                s_wr_conn;
  tx_ctx_t              s_wr_data;
  logic                 r_wr_valid;
  conn_t                r_wr_conn;
  tx_ctx_t              r_wr_data;

  hrm_ack_proc_client #(
      .JOBS(JOBS)
  ) u_client (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_req_valid_i  (s_req_valid),
      .s_req_ready_o  (s_req_ready),
      .s_req_conn_i   (s_req_conn),
      .s_rsp_valid_o  (s_rsp_valid),
      .s_wr_valid_i   (s_wr_valid),
      .s_wr_conn_i    (s_wr_conn),
      .s_wr_data_i    (s_wr_data),
      .r_req_valid_i  (r_req_valid),
      .r_req_ready_o  (r_req_ready),
      .r_req_conn_i   (r_req_conn),
      .r_req_tag_i    (r_req_tag),
      .r_rsp_valid_o  (r_rsp_valid),
      .r_rsp_tag_o    (r_rsp_tag),
      .r_rsp_hot_o    (r_rsp_hot),
      .r_wr_valid_i   (r_wr_valid),
      .r_wr_conn_i    (r_wr_conn),
      .r_wr_data_i    (r_wr_data),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_op_o   (ctx_req_op_o),
      .ctx_req_conn_o (ctx_req_conn_o),
      .ctx_req_wdata_o(ctx_req_wdata_o),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_wr_valid_o (ctx_wr_valid_o),
      .ctx_wr_conn_o  (ctx_wr_conn_o),
      .ctx_wr_data_o  (ctx_wr_data_o)
  );

  // ===========================================================================
  // Release path
  // ===========================================================================

  // Sources of the merged outputs
  logic s_ref_valid, s_ref_ready, r_ref_valid, r_ref_ready;
  ref_msg_t s_ref, r_ref;
  logic s_cpl_valid, s_cpl_ready, r_cpl_valid, r_cpl_ready;
  cpl_evt_t s_cpl, r_cpl;
  logic s_rue_valid, s_rue_ready, r_rue_valid, r_rue_ready;
  rue_evt_t s_rue, r_rue;
  logic s_tmr_valid, s_tmr_ready, r_tmr_valid, r_tmr_ready;
  tmr_cmd_t s_tmr, r_tmr;
  logic s_wake_valid, s_wake_ready, r_wake_valid, r_wake_ready;
  conn_t s_wake, r_wake;

  // Acknowledged marks, one per descriptor: data-acknowledged packets, and
  // requests of unordered connections reported received. A bitmap sets a mark, and
  // the list reference drop of the descriptor clears it, so a descriptor
  // is unmarked when it is next sent.
  logic  [POOL-1:0] acked_q;
  logic             mark_valid;
  desc_t            mark_desc;
  logic             unmark;

  assign unmark = ref_valid_o && ref_ready_i && (ref_o.kind == REF_LIST) && !ref_o.take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q <= '0;
    end else begin
      if (mark_valid) acked_q[mark_desc[AW-1:0]] <= 1'b1;
      if (unmark) acked_q[ref_o.desc[AW-1:0]] <= 1'b0;
    end
  end

  // A fill keeps its mark for the completion rule but is sent again by
  // walks and the loss search until the base passes it, because the
  // receiver has applied nothing while the fill itself may be lost
  logic [POOL-1:0] passed;

  assign passed  = acked_q & ~filled_i;
  assign acked_o = passed;

  // Packets picked for their first send that have not left yet. The PSN
  // write of the pick sets the flag, and the send time write clears it.
  logic [POOL-1:0] unsent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsent_q <= '0;
    end else begin
      if (sent_valid_i) unsent_q[sent_desc_i[AW-1:0]] <= 1'b0;
      if (pick_valid_i) unsent_q[pick_desc_i[AW-1:0]] <= 1'b1;
    end
  end

  // Send time reads: the release path first, the probe gate behind it
  logic r_time_valid, r_time_ready, s_time_valid, s_time_ready;
  desc_t r_time_desc, s_time_desc;
  logic s_time_q;

  assign time_rd_valid_o = r_time_valid || s_time_valid;
  assign time_rd_desc_o  = r_time_valid ? r_time_desc : s_time_desc;
  assign r_time_ready    = time_rd_ready_i;
  assign s_time_ready    = time_rd_ready_i && !r_time_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) s_time_q <= 1'b0;
    else s_time_q <= s_time_valid && s_time_ready;
  end

  // Lost packets found by the release path
  logic      loss_valid;
  logic      loss_ready;
  retx_req_t loss_cmd;
  logic      loss_evt;
  logic r_stale, r_stale_open;
  conn_t r_stale_conn;
  gen_t r_stale_gen;
  logic l_ref_valid, l_ref_ready, l_retx_valid, l_retx_ready, l_rue_valid, l_rue_ready;
  ref_msg_t  l_ref;
  retx_req_t l_retx;
  rue_evt_t  l_rue;
  logic s_retx_valid, s_retx_ready;
  retx_req_t s_retx;

  hrm_ack_proc_loss u_loss (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .now_i       (now_q),
      .in_valid_i  (loss_valid),
      .in_ready_o  (loss_ready),
      .in_cmd_i    (loss_cmd),
      .in_evt_i    (loss_evt),
      .idle_o      (loss_idle),
      .ref_valid_o (l_ref_valid),
      .ref_ready_i (l_ref_ready),
      .ref_o       (l_ref),
      .retx_valid_o(l_retx_valid),
      .retx_ready_i(l_retx_ready),
      .retx_o      (l_retx),
      .rue_valid_o (l_rue_valid),
      .rue_ready_i (l_rue_ready),
      .rue_o       (l_rue)
  );

  logic                kept_we;
  logic  [  IDX_W-1:0] kept_waddr;
  kept_t [NUM_WIN-1:0] kept_wdata;

  hrm_ack_proc_rel #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .JOBS    (JOBS)
  ) u_rel (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_q),
      .now_i           (now_q),
      .ack_valid_i     (ack_valid),
      .ack_ready_o     (rel_ack_ready),
      .ack_i           (ack_job),
      .slow_act_i      (slow_act),
      .slow_act_conn_i (slow_act_conn),
      .slow_want_i     (want_valid),
      .slow_want_conn_i(job.conn),
      .slow_want_hit_i (want_hit),
      .held_o          (rel_held),
      .used_o          (rel_used),
      .held_conn_o     (rel_held_conn),
      .idle_o          (rel_idle),
      .evt_idle_o      (rel_evt_idle),
      .ctx_req_valid_o (r_req_valid),
      .ctx_req_ready_i (r_req_ready),
      .ctx_req_conn_o  (r_req_conn),
      .ctx_req_tag_o   (r_req_tag),
      .ctx_rsp_valid_i (r_rsp_valid),
      .ctx_rsp_tag_i   (r_rsp_tag),
      .ctx_rsp_hot_i   (r_rsp_hot),
      .ctx_rsp_data_i  (ctx_rsp_data_i),
      .ctx_wr_valid_o  (r_wr_valid),
      .ctx_wr_ready_i  (!s_wr_valid),
      .ctx_wr_conn_o   (r_wr_conn),
      .ctx_wr_data_o   (r_wr_data),
      .kept_we_i       (kept_we),
      .kept_waddr_i    (kept_waddr),
      .kept_wdata_i    (kept_wdata),
      .acked_i         (acked_q),
      .passed_i        (passed),
      .mark_valid_o    (mark_valid),
      .mark_desc_o     (mark_desc),
      .time_rd_valid_o (r_time_valid),
      .time_rd_ready_i (r_time_ready),
      .time_rd_desc_o  (r_time_desc),
      .time_rsp_valid_i(time_rsp_valid_i && !s_time_q),
      .time_rsp_data_i (time_rsp_data_i),
      .loss_valid_o    (loss_valid),
      .loss_ready_i    (loss_ready),
      .loss_cmd_o      (loss_cmd),
      .loss_evt_o      (loss_evt),
      .rl_rd_valid_o   (rl_rd_valid_o),
      .rl_rd_desc_o    (rl_rd_desc_o),
      .rl_rd_self_o    (rl_rd_self_o),
      .rl_rsp_valid_i  (rl_rsp_valid_i),
      .rl_rsp_next_i   (rl_rsp_next_i),
      .rl_rsp_kind_i   (rl_rsp_kind_i),
      .ref_valid_o     (r_ref_valid),
      .ref_ready_i     (r_ref_ready),
      .ref_o           (r_ref),
      .cpl_valid_o     (r_cpl_valid),
      .cpl_ready_i     (r_cpl_ready),
      .cpl_o           (r_cpl),
      .rue_valid_o     (r_rue_valid),
      .rue_ready_i     (r_rue_ready),
      .rue_o           (r_rue),
      .tmr_valid_o     (r_tmr_valid),
      .tmr_ready_i     (r_tmr_ready),
      .tmr_o           (r_tmr),
      .wake_valid_o    (r_wake_valid),
      .wake_ready_i    (r_wake_ready),
      .wake_o          (r_wake),
      .stale_o         (r_stale),
      .stale_open_o    (r_stale_open),
      .stale_conn_o    (r_stale_conn),
      .stale_gen_o     (r_stale_gen)
  );

  // ===========================================================================
  // Serial engine
  // ===========================================================================

  logic d_ref_valid, d_ref_ready, d_cpl_valid, d_cpl_ready;
  ref_msg_t d_ref;
  cpl_evt_t d_cpl;

  hrm_ack_proc_serial #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .DATA_WIN(DATA_WIN),
      .REQ_WIN (REQ_WIN)
  ) u_serial (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_q),
      .now_i           (now_q),
      .job_valid_i     (job_valid),
      .job_ready_o     (slow_ready),
      .job_i           (job),
      .sweep_o         (sweep),
      .act_o           (slow_act),
      .act_conn_o      (slow_act_conn),
      .idle_o          (slow_idle),
      .ctx_req_valid_o (s_req_valid),
      .ctx_req_ready_i (s_req_ready),
      .ctx_req_conn_o  (s_req_conn),
      .ctx_rsp_valid_i (s_rsp_valid),
      .ctx_rsp_data_i  (ctx_rsp_data_i),
      .ctx_wr_valid_o  (s_wr_valid),
      .ctx_wr_conn_o   (s_wr_conn),
      .ctx_wr_data_o   (s_wr_data),
      .st_rd_valid_o   (st_rd_valid_o),
      .st_rd_ready_i   (st_rd_ready_i),
      .st_rd_desc_o    (st_rd_desc_o),
      .st_rsp_valid_i  (st_rsp_valid_i),
      .st_rsp_data_i   (st_rsp_data_i),
      .psn_rd_valid_o  (psn_rd_valid_o),
      .psn_rd_ready_i  (psn_rd_ready_i),
      .psn_rd_desc_o   (psn_rd_desc_o),
      .psn_rsp_valid_i (psn_rsp_valid_i),
      .psn_rsp_data_i  (psn_rsp_data_i),
      .lk_rd_valid_o   (lk_rd_valid_o),
      .lk_rd_ready_i   (lk_rd_ready_i),
      .lk_rd_desc_o    (lk_rd_desc_o),
      .lk_rsp_valid_i  (lk_rsp_valid_i),
      .lk_rsp_next_i   (lk_rsp_next_i),
      .lk_rsp_kind_i   (lk_rsp_kind_i),
      .time_rd_valid_o (s_time_valid),
      .time_rd_ready_i (s_time_ready),
      .time_rd_desc_o  (s_time_desc),
      .time_rsp_valid_i(time_rsp_valid_i && s_time_q),
      .time_rsp_data_i (time_rsp_data_i),
      .kept_we_o       (kept_we),
      .kept_waddr_o    (kept_waddr),
      .kept_wdata_o    (kept_wdata),
      .acked_i         (acked_q),
      .unsent_i        (unsent_q),
      .conv_valid_o    (conv_valid_o),
      .conv_desc_o     (conv_desc_o),
      .conv_o          (conv_o),
      .cpl_valid_o     (s_cpl_valid),
      .cpl_ready_i     (s_cpl_ready),
      .cpl_o           (s_cpl),
      .ref_valid_o     (s_ref_valid),
      .ref_ready_i     (s_ref_ready),
      .ref_o           (s_ref),
      .retx_valid_o    (s_retx_valid),
      .retx_ready_i    (s_retx_ready),
      .retx_o          (s_retx),
      .wake_valid_o    (s_wake_valid),
      .wake_ready_i    (s_wake_ready),
      .wake_o          (s_wake),
      .rs_wake_valid_o (rs_wake_valid_o),
      .rs_wake_ready_i (rs_wake_ready_i),
      .rs_wake_o       (rs_wake_conn_o),
      .rue_valid_o     (s_rue_valid),
      .rue_ready_i     (s_rue_ready),
      .rue_o           (s_rue),
      .tmr_valid_o     (s_tmr_valid),
      .tmr_ready_i     (s_tmr_ready),
      .tmr_o           (s_tmr),
      .ctrl_valid_o    (ctrl_valid_o),
      .ctrl_ready_i    (ctrl_ready_i),
      .ctrl_o          (ctrl_o),
      .td_ref_valid_o  (d_ref_valid),
      .td_ref_ready_i  (d_ref_ready),
      .td_ref_o        (d_ref),
      .td_cpl_valid_o  (d_cpl_valid),
      .td_cpl_ready_i  (d_cpl_ready),
      .td_cpl_o        (d_cpl),
      .td_done_o       (td_done_o),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .stat_inc_o      (stat_inc_o),
      .rnr_used_o      (rnr_used_o)
  );

  // ===========================================================================
  // Receive side of a retry limit
  // ===========================================================================

  hrm_ack_proc_rx_error #(
      .RX_CTX_W(RX_CTX_W)
  ) u_rx_error (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .evt_i          (err_valid_o && (err_o.kind == EVT_RETRY_LIMIT)),
      .wr_valid_i     (s_wr_valid),
      .wr_conn_i      (s_wr_conn),
      .wr_gen_i       (s_wr_data.gen),
      .ctx_req_valid_o(rctx_req_valid_o),
      .ctx_req_ready_i(rctx_req_ready_i),
      .ctx_req_op_o   (rctx_req_op_o),
      .ctx_req_conn_o (rctx_req_conn_o),
      .ctx_req_wdata_o(rctx_req_wdata_o),
      .ctx_rsp_valid_i(rctx_rsp_valid_i),
      .ctx_rsp_data_i (rctx_rsp_data_i),
      .ctx_wr_valid_o (rctx_wr_valid_o),
      .ctx_wr_conn_o  (rctx_wr_conn_o),
      .ctx_wr_data_o  (rctx_wr_data_o)
  );

  // Drops of the release path count apart from those of the serial engine
  always_comb begin
    ack_stat_inc_o                = '0;
    ack_stat_inc_o[ST_STALE_DROP] = r_stale;
    ack_err_valid_o               = r_stale && r_stale_open;
    ack_err_o                     = '{kind: EVT_STALE_GEN, conn: r_stale_conn, info: 14'(r_stale_gen)};
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  hrm_ack_proc_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s_ref_valid_i (s_ref_valid),
      .s_ref_ready_o (s_ref_ready),
      .s_ref_i       (s_ref),
      .s_cpl_valid_i (s_cpl_valid),
      .s_cpl_ready_o (s_cpl_ready),
      .s_cpl_i       (s_cpl),
      .s_rue_valid_i (s_rue_valid),
      .s_rue_ready_o (s_rue_ready),
      .s_rue_i       (s_rue),
      .s_retx_valid_i(s_retx_valid),
      .s_retx_ready_o(s_retx_ready),
      .s_retx_i      (s_retx),
      .s_tmr_valid_i (s_tmr_valid),
      .s_tmr_ready_o (s_tmr_ready),
      .s_tmr_i       (s_tmr),
      .s_wake_valid_i(s_wake_valid),
      .s_wake_ready_o(s_wake_ready),
      .s_wake_i      (s_wake),
      .r_ref_valid_i (r_ref_valid),
      .r_ref_ready_o (r_ref_ready),
      .r_ref_i       (r_ref),
      .r_cpl_valid_i (r_cpl_valid),
      .r_cpl_ready_o (r_cpl_ready),
      .r_cpl_i       (r_cpl),
      .r_rue_valid_i (r_rue_valid),
      .r_rue_ready_o (r_rue_ready),
      .r_rue_i       (r_rue),
      .r_tmr_valid_i (r_tmr_valid),
      .r_tmr_ready_o (r_tmr_ready),
      .r_tmr_i       (r_tmr),
      .r_wake_valid_i(r_wake_valid),
      .r_wake_ready_o(r_wake_ready),
      .r_wake_i      (r_wake),
      .l_ref_valid_i (l_ref_valid),
      .l_ref_ready_o (l_ref_ready),
      .l_ref_i       (l_ref),
      .l_rue_valid_i (l_rue_valid),
      .l_rue_ready_o (l_rue_ready),
      .l_rue_i       (l_rue),
      .l_retx_valid_i(l_retx_valid),
      .l_retx_ready_o(l_retx_ready),
      .l_retx_i      (l_retx),
      .d_ref_valid_i (d_ref_valid),
      .d_ref_ready_o (d_ref_ready),
      .d_ref_i       (d_ref),
      .d_cpl_valid_i (d_cpl_valid),
      .d_cpl_ready_o (d_cpl_ready),
      .d_cpl_i       (d_cpl),
      .ref_valid_o   (ref_valid_o),
      .ref_ready_i   (ref_ready_i),
      .ref_o         (ref_o),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_o         (cpl_o),
      .rue_valid_o   (rue_valid_o),
      .rue_ready_i   (rue_ready_i),
      .rue_o         (rue_o),
      .retx_valid_o  (retx_valid_o),
      .retx_ready_i  (retx_ready_i),
      .retx_o        (retx_o),
      .tmr_valid_o   (tmr_valid_o),
      .tmr_ready_i   (tmr_ready_i),
      .tmr_o         (tmr_cmd_o),
      .wake_valid_o  (wake_valid_o),
      .wake_ready_i  (wake_ready_i),
      .wake_o        (wake_conn_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{slow_idle, rel_idle};

endmodule
