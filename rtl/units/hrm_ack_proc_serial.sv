// =============================================================================
// hrm_ack_proc_serial.sv : NACK, timer, read-error and teardown engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_serial
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned POOL     = 1024,
    parameter  int unsigned DATA_WIN = 128,
    parameter  int unsigned REQ_WIN  = 32,
    localparam int unsigned IDX_W    = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // Jobs, taken one at a time
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  slow_job_t job_i,
    output logic      sweep_o,
    output logic      act_o,
    output conn_t     act_conn_o,
    output logic      idle_o,

    // tx_ctx lock
    output logic    ctx_req_valid_o,
    input  logic    ctx_req_ready_i,
    output conn_t   ctx_req_conn_o,
    input  logic    ctx_rsp_valid_i,
    input  tx_ctx_t ctx_rsp_data_i,
    output logic    ctx_wr_valid_o,
    output conn_t   ctx_wr_conn_o,
    output tx_ctx_t ctx_wr_data_o,

    // Descriptor store
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         psn_rd_valid_o,
    input  logic         psn_rd_ready_i,
    output desc_t        psn_rd_desc_o,
    input  logic         psn_rsp_valid_i,
    input  desc_psn_t    psn_rsp_data_i,
    output logic         lk_rd_valid_o,
    input  logic         lk_rd_ready_i,
    output desc_t        lk_rd_desc_o,
    input  logic         lk_rsp_valid_i,
    input  desc_t        lk_rsp_next_i,
    input  desc_kind_e   lk_rsp_kind_i,
    output logic         time_rd_valid_o,
    input  logic         time_rd_ready_i,
    output desc_t        time_rd_desc_o,
    input  logic         time_rsp_valid_i,
    input  desc_time_t   time_rsp_data_i,

    // Kept packets for the release path
    output logic                kept_we_o,
    output logic  [  IDX_W-1:0] kept_waddr_o,
    output kept_t [NUM_WIN-1:0] kept_wdata_o,

    // Data-acknowledged marks, which the RTO skips
    input logic [POOL-1:0] acked_i,

    // Packets picked that have not left, which the probe waits for
    input logic [POOL-1:0] unsent_i,

    // Descriptors turned into a fill or an error PULL_DATA
    output logic       conv_valid_o,
    output desc_t      conv_desc_o,
    output desc_conv_t conv_o,

    // Outputs
    output logic      cpl_valid_o,
    input  logic      cpl_ready_i,
    output cpl_evt_t  cpl_o,
    output logic      ref_valid_o,
    input  logic      ref_ready_i,
    output ref_msg_t  ref_o,
    output logic      retx_valid_o,
    input  logic      retx_ready_i,
    output retx_req_t retx_o,
    output logic      wake_valid_o,
    input  logic      wake_ready_i,
    output conn_t     wake_o,
    output logic      rs_wake_valid_o,
    input  logic      rs_wake_ready_i,
    output conn_t     rs_wake_o,
    output logic      rue_valid_o,
    input  logic      rue_ready_i,
    output rue_evt_t  rue_o,
    output logic      tmr_valid_o,
    input  logic      tmr_ready_i,
    output tmr_cmd_t  tmr_o,
    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_pkt_t ctrl_o,

    // Release walk of closed connections, behind the other sources
    output logic     td_ref_valid_o,
    input  logic     td_ref_ready_i,
    output ref_msg_t td_ref_o,
    output logic     td_cpl_valid_o,
    input  logic     td_cpl_ready_i,
    output cpl_evt_t td_cpl_o,

    output logic                  td_done_o,
    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o,

    // RNR slots that are not empty, over all connections
    output logic [15:0] rnr_used_o
);

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  slow_job_t                                      job;
  tx_ctx_t                                        ctx;
  logic                                           sweep;
  logic                                           slot_re;
  logic                                           slot_we;
  logic          [NUM_WIN*$bits(slot_t)+TIME_W:0] slot_rdata;
  slot_t         [                   NUM_WIN-1:0] slots;
  logic                                           us_seen;
  time_t                                          us_last;
  logic                                           rto_shift;
  logic                                           rto_cap;
  logic                                           tlp_first;
  logic                                           rk_job;
  logic                                           defer;
  time_t                                          defer_at;
  logic                                           desc_time;
  logic                                           tm_rsp_valid;
  time_t                                          tm_sent;
  logic                                           rnr_first;
  logic          [                           1:0] rnr_defer;
  logic                                           rnr_arm_valid;
  time_t                                          rnr_arm_expiry;
  time_t                                          rto_expiry;
  time_t                                          rto_now;
  logic                                           desc_fields;
  logic                                           desc_static;
  logic                                           desc_link;
  logic                                           st_take;
  logic                                           psn_take;
  desc_t                                          desc;
  desc_static_t                                   st_data;
  desc_psn_t                                      psn_data;
  logic                                           st_wait;
  logic                                           psn_wait;
  logic                                           td_start;
  cpl_status_e                                    walk_status;
  logic                                           td_taken_q;
  logic                                           td_room;
  logic                                           td_busy;
  logic                                           st_rsp_valid;
  logic                                           lk_rsp_valid;
  ctrl_pkt_t                                      us_ctrl;
  logic                                           ref_busy;
  logic                                           retx_busy;
  logic                                           emit_idle;
  logic                                           out_idle;
  chk_t                                           chk;
  upd_t                                           upd;
  win_e                                           rnr_w;
  win_e                                           rk_w;
  logic          [                   NUM_WIN-1:0] rk_set;
  logic          [                   NUM_WIN-1:0] rs_set;
  logic                                           rnr_kept;
  logic          [                   NUM_WIN-1:0] cur_set;
  hdr_nack_t                                      nack_hdr;
  seq_load_t                                      load;
  desc_t                                          seq_desc;
  logic                                           seq_link;
  logic                                           seq_take;
  logic                                           us_start;
  logic                                           us_done;
  logic                                           us_active;
  desc_t                                          us_desc;
  logic                                           us_link;
  logic                                           us_take;
  logic                                           tp_start;
  logic                                           tp_last;
  logic                                           tp_done;
  logic                                           tp_active;
  desc_t                                          tp_desc;
  logic                                           tp_again;
  logic          [                   NUM_WIN-1:0] tp_lost;
  desc_t                                          tp_lost_head;
  logic                                           tp_lost_take;

  assign conv_desc_o = seq_desc;

  hrm_ack_proc_seq #(
      .POOL    (POOL),
      .DATA_WIN(DATA_WIN),
      .REQ_WIN (REQ_WIN)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .now_i          (now_i),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .job_i          (job_i),
      .job_o          (job),
      .sweep_i        (sweep),
      .act_o          (act_o),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_rsp_data_i (ctx_rsp_data_i),
      .ctx_wr_valid_o (ctx_wr_valid_o),
      .ctx_o          (ctx),
      .slot_re_o      (slot_re),
      .slot_we_o      (slot_we),
      .slot_rdata_i   (slot_rdata),
      .slots_o        (slots),
      .us_seen_o      (us_seen),
      .us_last_o      (us_last),
      .us_start_o     (us_start),
      .us_done_i      (us_done),
      .rto_shift_o    (rto_shift),
      .rto_cap_o      (rto_cap),
      .tlp_first_o    (tlp_first),
      .rk_job_o       (rk_job),
      .rnr_defer_o    (rnr_defer),
      .rnr_first_o    (rnr_first),
      .rnr_arm_valid_i(rnr_arm_valid),
      .tp_start_o     (tp_start),
      .tp_last_o      (tp_last),
      .tp_done_i      (tp_done),
      .tp_defer_i     (defer),
      .tp_again_i     (tp_again),
      .tp_lost_i      (tp_lost),
      .tp_lost_head_i (tp_lost_head),
      .tp_lost_take_o (tp_lost_take),
      .chk_i          (chk),
      .upd_i          (upd),
      .rnr_w_o        (rnr_w),
      .rk_w_o         (rk_w),
      .rk_set_o       (rk_set),
      .rs_set_o       (rs_set),
      .rnr_kept_o     (rnr_kept),
      .cur_set_o      (cur_set),
      .desc_fields_o  (desc_fields),
      .desc_link_o    (seq_link),
      .st_take_o      (seq_take),
      .psn_take_o     (psn_take),
      .desc_o         (seq_desc),
      .st_i           (st_data),
      .psn_i          (psn_data),
      .st_wait_i      (st_wait),
      .psn_wait_i     (psn_wait),
      .st_rsp_valid_i (st_rsp_valid),
      .psn_rsp_valid_i(psn_rsp_valid_i),
      .lk_rsp_valid_i (lk_rsp_valid),
      .lk_rsp_next_i  (lk_rsp_next_i),
      .acked_i        (acked_i),
      .conv_valid_o   (conv_valid_o),
      .conv_o         (conv_o),
      .td_start_o     (td_start),
      .walk_status_o  (walk_status),
      .td_room_i      (td_room),
      .td_done_i      (td_taken_q),
      .load_o         (load),
      .ref_busy_i     (ref_busy),
      .retx_busy_i    (retx_busy),
      .out_idle_i     (out_idle),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o),
      .stat_inc_o     (stat_inc_o)
  );

  // ===========================================================================
  // Context tests and updates of the sequencer
  // ===========================================================================

  assign nack_hdr = hdr_nack_t'(job.hdr[HDR_W-1-:HDR_SHORT_B*8]);

  hrm_ack_proc_tests #(
      .POOL(POOL)
  ) u_tests (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .now_i         (now_i),
      .ctx_i         (ctx),
      .conn_i        (job.conn),
      .nack_i        (nack_hdr),
      .st_i          (st_data),
      .psn_i         (psn_data),
      .desc_i        (seq_desc),
      .slots_i       (slots),
      .rnr_w_i       (rnr_w),
      .rk_w_i        (rk_w),
      .rk_set_i      (rk_set),
      .rs_set_i      (rs_set),
      .rnr_kept_i    (rnr_kept),
      .cur_set_i     (cur_set),
      .send_win_i    (load.send_win),
      .send_psn_i    (load.send_psn),
      .chk_o         (chk),
      .upd_o         (upd),
      .us_start_i    (us_start),
      .us_done_o     (us_done),
      .us_active_o   (us_active),
      .us_desc_o     (us_desc),
      .us_static_o   (desc_static),
      .us_link_o     (us_link),
      .us_take_o     (us_take),
      .st_rsp_valid_i(st_rsp_valid),
      .lk_rsp_valid_i(lk_rsp_valid),
      .lk_rsp_next_i (lk_rsp_next_i),
      .us_ctrl_o     (us_ctrl),
      .clear_i       (job_valid_i && job_ready_o),
      .tp_start_i    (tp_start),
      .tp_last_i     (tp_last),
      .rto_i         (rto_now),
      .tp_active_o   (tp_active),
      .tp_done_o     (tp_done),
      .tp_desc_o     (tp_desc),
      .tp_time_rd_o  (desc_time),
      .tm_rsp_valid_i(tm_rsp_valid),
      .tm_sent_i     (tm_sent),
      .unsent_i      (unsent_i),
      .defer_o       (defer),
      .defer_at_o    (defer_at),
      .tp_again_o    (tp_again),
      .tp_lost_o     (tp_lost),
      .tp_lost_head_o(tp_lost_head),
      .tp_lost_take_i(tp_lost_take)
  );

  assign desc      = us_active ? us_desc : tp_active ? tp_desc : seq_desc;
  assign desc_link = seq_link || us_link;
  assign st_take   = seq_take || us_take;

  assign act_conn_o     = job.conn;
  assign ctx_req_conn_o = job.conn;
  assign ctx_wr_conn_o  = job.conn;

  assign sweep_o        = sweep;
  assign out_idle       = emit_idle;
  assign idle_o         = !act_o && out_idle && !td_busy && !retx_busy;

  // ===========================================================================
  // RNR slots, cleared after reset before any job is taken
  // ===========================================================================

  hrm_ack_proc_slots #(
      .NUM_CONN(NUM_CONN)
  ) u_slots (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .re_i        (slot_re),
      .we_i        (slot_we),
      .conn_i      (IDX_W'(job.conn)),
      .slots_i     (slots),
      .us_seen_i   (us_seen),
      .us_last_i   (us_last),
      .rdata_o     (slot_rdata),
      .sweep_o     (sweep),
      .kept_we_o   (kept_we_o),
      .kept_waddr_o(kept_waddr_o),
      .kept_wdata_o(kept_wdata_o),
      .rnr_used_o  (rnr_used_o)
  );

  // ===========================================================================
  // Timer expiries
  // ===========================================================================

  hrm_ack_proc_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .now_i       (now_i),
      .ctx_i       (ctx),
      .shift_i     (rto_shift),
      .cap_i       (rto_cap),
      .tlp_first_i (tlp_first),
      .reorder_i   (rk_job),
      .defer_i     (defer),
      .defer_at_i  (defer_at),
      .rto_o       (rto_now),
      .rto_expiry_o(rto_expiry),
      .start_i     (job_valid_i && job_ready_o),
      .arm_i       (load.tmr_arm && (load.tmr_kind == TMR_RETX)),
      .wb_ctx_o    (ctx_wr_data_o),
      .rnr_first_i (rnr_first),
      .rnr_defer_i (rnr_defer),
      .slots_i     (slots),
      .rnr_valid_o (rnr_arm_valid),
      .rnr_expiry_o(rnr_arm_expiry)
  );

  // ===========================================================================
  // Release walk of closed connections
  // ===========================================================================

  // The sequencer hands the lists over in one cycle and clears them in the
  // context the next, so no walk holds the serial engine
  logic         td_st_valid;
  logic         td_st_ready;
  desc_t        td_st_desc;
  logic         td_st_rsp;
  logic         td_lk_valid;
  logic         td_lk_ready;
  desc_t        td_lk_desc;
  logic         td_lk_rsp;
  logic [3:0]   unused_td_level;
  list_t [NUM_WIN-1:0] td_out;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WIN; w++) td_out[w] = ctx.win[w].out;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_taken_q <= 1'b0;
    end else begin
      td_taken_q <= td_start;
    end
  end

  hrm_ack_proc_drain #(
      .POOL (POOL),
      .DEPTH(8)
  ) u_drain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .in_valid_i    (td_start),
      .in_status_i   (walk_status),
      .in_conn_i     (job.conn),
      .in_queues_i   ({ctx.pdata_q, ctx.pull_q, ctx.push_q}),
      .in_head_pull_i(ctx.push_q_head_pull),
      .in_out_i      (td_out),
      .room_o        (td_room),
      .level_o       (unused_td_level),
      .td_done_o     (td_done_o),
      .busy_o        (td_busy),
      .st_rd_valid_o (td_st_valid),
      .st_rd_ready_i (td_st_ready),
      .st_rd_desc_o  (td_st_desc),
      .st_rsp_valid_i(td_st_rsp),
      .st_rsp_data_i (st_rsp_data_i),
      .lk_rd_valid_o (td_lk_valid),
      .lk_rd_ready_i (td_lk_ready),
      .lk_rd_desc_o  (td_lk_desc),
      .lk_rsp_valid_i(td_lk_rsp),
      .lk_rsp_next_i (lk_rsp_next_i),
      .lk_rsp_kind_i (lk_rsp_kind_i),
      .ref_valid_o   (td_ref_valid_o),
      .ref_ready_i   (td_ref_ready_i),
      .ref_o         (td_ref_o),
      .cpl_valid_o   (td_cpl_valid_o),
      .cpl_ready_i   (td_cpl_ready_i),
      .cpl_o         (td_cpl_o)
  );

  // ===========================================================================
  // Descriptor reads
  // ===========================================================================

  hrm_ack_proc_rd #(
      .POOL(POOL)
  ) u_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .fields_i        (desc_fields),
      .static_i        (desc_static),
      .link_i          (desc_link),
      .time_i          (desc_time),
      .desc_i          (desc),
      .st_take_i       (st_take),
      .psn_take_i      (psn_take),
      .st_o            (st_data),
      .psn_o           (psn_data),
      .st_wait_o       (st_wait),
      .psn_wait_o      (psn_wait),
      .tm_rsp_valid_o  (tm_rsp_valid),
      .tm_sent_o       (tm_sent),
      .td_st_valid_i   (td_st_valid),
      .td_st_ready_o   (td_st_ready),
      .td_st_desc_i    (td_st_desc),
      .td_st_rsp_o     (td_st_rsp),
      .td_lk_valid_i   (td_lk_valid),
      .td_lk_ready_o   (td_lk_ready),
      .td_lk_desc_i    (td_lk_desc),
      .td_lk_rsp_o     (td_lk_rsp),
      .st_rsp_valid_o  (st_rsp_valid),
      .lk_rsp_valid_o  (lk_rsp_valid),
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
      .time_rd_valid_o (time_rd_valid_o),
      .time_rd_ready_i (time_rd_ready_i),
      .time_rd_desc_o  (time_rd_desc_o),
      .time_rsp_valid_i(time_rsp_valid_i),
      .time_rsp_data_i (time_rsp_data_i)
  );

  // ===========================================================================
  // Output registers
  // ===========================================================================

  hrm_ack_proc_emit u_emit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .conn_i        (job.conn),
      .ctx_i         (ctx),
      .cpl_load_i    (load.cpl),
      .cpl_desc_i    (job.desc),
      .cpl_status_i  (load.cpl_status),
      .cpl_code_i    (load.cpl_code),
      .ref_load_i    (load.send_ref),
      .retx_load_i   (load.send_cmd),
      .desc_i        (desc),
      .pkt_type_i    (load.send_type),
      .window_i      (load.send_win),
      .psn_i         (load.send_psn),
      .host_err_i    (load.send_herr),
      .wake_load_i   (load.wake),
      .rs_wake_load_i(load.rs_wake),
      .rue_load_i    (load.rue),
      .rue_kind_i    (load.rue_kind),
      .tmr_arm_i     (load.tmr_arm),
      .tmr_kind_i    (load.tmr_kind),
      .tmr_expiry_i  ((load.tmr_kind == TMR_RETX) ? rto_expiry : rnr_arm_expiry),
      .tmr_cancel_i  (load.tmr_cancel),
      .ctrl_load_i   (load.ctrl),
      .ctrl_i        (us_ctrl),
      .td_busy_i     (1'b0),
      .td_ref_valid_i(1'b0),
      .td_ref_i      ('0),
      .td_cpl_valid_i(1'b0),
      .td_cpl_i      ('0),
      .ref_busy_o    (ref_busy),
      .retx_busy_o   (retx_busy),
      .idle_o        (emit_idle),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_o         (cpl_o),
      .ref_valid_o   (ref_valid_o),
      .ref_ready_i   (ref_ready_i),
      .ref_o         (ref_o),
      .retx_valid_o  (retx_valid_o),
      .retx_ready_i  (retx_ready_i),
      .retx_o        (retx_o),
      .wake_valid_o  (wake_valid_o),
      .wake_ready_i  (wake_ready_i),
      .wake_o        (wake_o),
      .rs_wake_valid_o(rs_wake_valid_o),
      .rs_wake_ready_i(rs_wake_ready_i),
      .rs_wake_o     (rs_wake_o),
      .rue_valid_o   (rue_valid_o),
      .rue_ready_i   (rue_ready_i),
      .rue_o         (rue_o),
      .tmr_valid_o   (tmr_valid_o),
      .tmr_ready_i   (tmr_ready_i),
      .tmr_o         (tmr_o),
      .ctrl_valid_o  (ctrl_valid_o),
      .ctrl_ready_i  (ctrl_ready_i),
      .ctrl_o        (ctrl_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, ctx_req_conn_o, clk_i, rst_ni)

  `HRM_ASSERT(a_ref_range, ref_valid_o |-> (32'(ref_o.desc) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_conn_range, ctx_req_valid_o |-> (32'(ctx_req_conn_o) < NUM_CONN), clk_i, rst_ni)
  `HRM_ASSERT(a_idle_quiet, idle_o |-> !ref_valid_o && !retx_valid_o && !tmr_valid_o, clk_i, rst_ni)

`ifdef HRM_ASSERTIONS
  // Job bound: an RTO expiry, NACK_OOS, NACK_UNSYNC, teardown or retry limit
  // takes at most JOB_BOUND cycles from its context answer to its write-back,
  // and the count loaded at dispatch covers the answer and dispatch cycles.
  // The cycles of the RSN scan of a NACK_UNSYNC and of the check of the last
  // resend's send time are not counted, because their reads wait for the
  // descriptor store. An expiry that ends a
  // reorder window or sends a probe is a job of another kind.
  localparam int unsigned JOB_BOUND = 16;

  logic       dispatch_q;
  logic       bounded;
  logic       bound_q;
  logic [5:0] job_cycles_q;
  logic       expiry_other;
  logic       kind_rto_q;
  logic       kind_oos_q;
  logic       kind_unsync_q;
  logic       kind_td_q;
  logic       handoff_q;

  assign expiry_other = (ctx.state == CONN_OPEN) && (ctx.gen == job.gen) && (chk.win_busy != '0) &&
                        ((chk.win_wait != '0) || ((chk.win_resend == '0) && ctx.tlp_armed &&
                         ((chk.win_busy & ~chk.win_refused) != '0)));

  assign bounded = ((job.kind == J_RTO) && !expiry_other) || (job.kind == J_TD) ||
                   ((job.kind == J_NACK) && ((nack_hdr.kind == NACK_OOS) ||
                                             (nack_hdr.kind == NACK_UNSYNC)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_q    <= 1'b0;
      bound_q       <= 1'b0;
      job_cycles_q  <= '0;
      kind_rto_q    <= 1'b0;
      kind_oos_q    <= 1'b0;
      kind_unsync_q <= 1'b0;
      kind_td_q     <= 1'b0;
      handoff_q     <= 1'b0;
    end else begin
      dispatch_q <= ctx_rsp_valid_i;

      if (dispatch_q) begin
        bound_q       <= bounded;
        job_cycles_q  <= 6'd2;
        kind_rto_q    <= bounded && (job.kind == J_RTO);
        kind_oos_q    <= bounded && (job.kind == J_NACK) && (nack_hdr.kind == NACK_OOS);
        kind_unsync_q <= bounded && (job.kind == J_NACK) && (nack_hdr.kind == NACK_UNSYNC);
        kind_td_q     <= bounded && (job.kind == J_TD);
        handoff_q     <= 1'b0;
      end else if (ctx_wr_valid_o) begin
        bound_q <= 1'b0;
      end else if (bound_q && !us_active && !tp_active && (job_cycles_q != '1)) begin
        job_cycles_q <= job_cycles_q + 1'b1;
      end

      if (td_start) handoff_q <= 1'b1;
    end
  end

  `HRM_ASSERT(a_job_bound, ctx_wr_valid_o && bound_q |-> (32'(job_cycles_q) <= JOB_BOUND), clk_i,
              rst_ni)
  `HRM_ASSERT(a_job_dispatch, dispatch_q |-> act_o && !ctx_wr_valid_o, clk_i, rst_ni)

  `HRM_COVER(c_job_rto, ctx_wr_valid_o && kind_rto_q && !handoff_q, clk_i, rst_ni)
  `HRM_COVER(c_job_retry_limit, ctx_wr_valid_o && kind_rto_q && handoff_q, clk_i, rst_ni)
  `HRM_COVER(c_job_oos, ctx_wr_valid_o && kind_oos_q, clk_i, rst_ni)
  `HRM_COVER(c_job_unsync, ctx_wr_valid_o && kind_unsync_q, clk_i, rst_ni)
  `HRM_COVER(c_job_teardown, ctx_wr_valid_o && kind_td_q, clk_i, rst_ni)
`endif

endmodule
