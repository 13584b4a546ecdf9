// =============================================================================
// hrm_top.sv : reliable transport engine top level
// =============================================================================

`include "hrm_assert.svh"

module hrm_top
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN      = 1024,
  parameter int unsigned POOL          = 1024,
  parameter int unsigned DATA_WIN      = 128,
  parameter int unsigned REQ_WIN       = 32,
  parameter int unsigned DATA_W        = 256,
  parameter int unsigned MTU           = 9216,
  parameter int unsigned READ_CREDIT_B = 32768,
  parameter int unsigned READ_BURSTS   = 64,
  parameter int unsigned TGT_SLOTS     = 64
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic [TS_W-1:0]        ts_i,

  // ULP initiator requests
  input  logic                   ini_push_valid_i,
  output logic                   ini_push_ready_o,
  input  ini_req_t               ini_push_i,
  input  logic                   ini_pull_valid_i,
  output logic                   ini_pull_ready_o,
  input  ini_req_t               ini_pull_i,

  // ULP initiator completions and pull payload
  output logic                   ini_cpl_valid_o,
  input  logic                   ini_cpl_ready_i,
  output ini_cpl_t               ini_cpl_o,
  output logic                   ini_pdata_valid_o,
  input  logic                   ini_pdata_ready_i,
  output logic [DATA_W-1:0]      ini_pdata_data_o,
  output logic [DATA_W/8-1:0]    ini_pdata_keep_o,
  output logic                   ini_pdata_last_o,
  output ini_pdata_meta_t        ini_pdata_meta_o,

  // ULP target requests, responses and releases
  output logic                   tgt_req_valid_o,
  input  logic                   tgt_req_ready_i,
  output logic [DATA_W-1:0]      tgt_req_data_o,
  output logic [DATA_W/8-1:0]    tgt_req_keep_o,
  output logic                   tgt_req_last_o,
  output tgt_req_meta_t          tgt_req_meta_o,
  input  logic                   tgt_rsp_valid_i,
  output logic                   tgt_rsp_ready_o,
  input  tgt_rsp_t               tgt_rsp_i,
  output logic                   tgt_rel_valid_o,
  input  logic                   tgt_rel_ready_i,
  output tgt_rel_t               tgt_rel_o,

  // AXI4 read master for payload
  output logic                   m_axi_arvalid_o,
  input  logic                   m_axi_arready_i,
  output logic                   m_axi_arid_o,
  output logic [ADDR_W-1:0]      m_axi_araddr_o,
  output logic [7:0]             m_axi_arlen_o,
  output logic [2:0]             m_axi_arsize_o,
  output logic [1:0]             m_axi_arburst_o,
  input  logic                   m_axi_rvalid_i,
  output logic                   m_axi_rready_o,
  input  logic                   m_axi_rid_i,
  input  logic [DATA_W-1:0]      m_axi_rdata_i,
  input  logic [1:0]             m_axi_rresp_i,
  input  logic                   m_axi_rlast_i,

  // AXI4-Stream to and from the security engine
  output logic                   tx_tvalid_o,
  input  logic                   tx_tready_i,
  output logic [DATA_W-1:0]      tx_tdata_o,
  output logic [DATA_W/8-1:0]    tx_tkeep_o,
  output logic                   tx_tlast_o,
  output tx_tuser_t              tx_tuser_o,
  input  logic                   rx_tvalid_i,
  output logic                   rx_tready_o,
  input  logic [DATA_W-1:0]      rx_tdata_i,
  input  logic [DATA_W/8-1:0]    rx_tkeep_i,
  input  logic                   rx_tlast_i,
  input  rx_tuser_t              rx_tuser_i,

  // AXI4-Lite registers
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [15:0]            s_axil_awaddr_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  input  logic [31:0]            s_axil_wdata_i,
  input  logic [3:0]             s_axil_wstrb_i,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  output logic [1:0]             s_axil_bresp_o,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  input  logic [15:0]            s_axil_araddr_i,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,
  output logic [31:0]            s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o,
  output logic                   irq_o
);

  localparam int unsigned TX_CTX_W  = $bits(tx_ctx_t);
  localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN);
  localparam int unsigned TX_CLI    = 5;
  localparam int unsigned TX_LOCKS  = 16;
  localparam int unsigned RX_CLI    = 5;
  localparam int unsigned STAT_SRCS = 8;
  localparam int unsigned ERR_SRCS  = 4;

  // Client numbering of the shared resources
  localparam int unsigned TC_ACK   = 0;
  localparam int unsigned TC_SCHED = 1;
  localparam int unsigned TC_TGT   = 2;
  localparam int unsigned TC_INI   = 3;
  localparam int unsigned TC_REGS  = 4;
  localparam int unsigned RC_PARSE = 0;
  localparam int unsigned RC_TGT   = 1;
  localparam int unsigned RC_ACK   = 2;
  localparam int unsigned RC_REGS  = 3;
  localparam int unsigned RC_RETRY = 4;

  // ===========================================================================
  // Reset and configuration
  // ===========================================================================

  logic rst_n;
  cfg_t cfg;

  hrm_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // The timestamp is registered once, so that no path from the port reaches
  // the sums in the units. Every unit sees the time one cycle late.
  logic [TS_W-1:0] ts_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ts_q <= '0;
    end else begin
      ts_q <= ts_i;
    end
  end

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  // tx_ctx clients
  logic    [TX_CLI-1:0]               tctx_req_valid, tctx_req_ready;
  ctx_op_e [TX_CLI-1:0]               tctx_req_op;
  conn_t   [TX_CLI-1:0]               tctx_req_conn;
  logic    [TX_CLI-1:0][TX_CTX_W-1:0] tctx_req_wdata;
  logic    [TX_CLI-1:0]               tctx_rsp_valid;
  logic    [TX_CLI-1:0][TX_CTX_W-1:0] tctx_rsp_data;
  logic    [TX_CLI-1:0]               tctx_wr_valid;
  conn_t   [TX_CLI-1:0]               tctx_wr_conn;
  logic    [TX_CLI-1:0][TX_CTX_W-1:0] tctx_wr_data;
  logic                               tctx_init_done;

  // rx_ctx clients
  logic    [RX_CLI-1:0]               rctx_req_valid, rctx_req_ready;
  ctx_op_e [RX_CLI-1:0]               rctx_req_op;
  conn_t   [RX_CLI-1:0]               rctx_req_conn;
  logic    [RX_CLI-1:0][RX_CTX_W-1:0] rctx_req_wdata;
  logic    [RX_CLI-1:0]               rctx_rsp_valid;
  logic    [RX_CLI-1:0][RX_CTX_W-1:0] rctx_rsp_data;
  logic    [RX_CLI-1:0]               rctx_wr_valid;
  conn_t   [RX_CLI-1:0]               rctx_wr_conn;
  logic    [RX_CLI-1:0][RX_CTX_W-1:0] rctx_wr_data;
  logic                               rctx_init_done;

  // Typed views of the tx_ctx client buses
  tx_ctx_t [TX_CLI-1:0] tctx_req_wdata_t, tctx_rsp_data_t, tctx_wr_data_t;

  for (genvar c = 0; c < TX_CLI; c++) begin : g_tctx_cast
    assign tctx_req_wdata[c]  = tctx_req_wdata_t[c];
    assign tctx_wr_data[c]    = tctx_wr_data_t[c];
    assign tctx_rsp_data_t[c] = tx_ctx_t'(tctx_rsp_data[c]);
  end

  // Descriptor store
  logic         [1:0] st_wr_valid, st_wr_ready;
  desc_t        [1:0] st_wr_desc;
  desc_static_t [1:0] st_wr_data;
  logic         [3:0] st_rd_valid, st_rd_ready, st_rsp_valid;
  desc_t        [3:0] st_rd_desc;
  desc_static_t [3:0] st_rsp_data;
  desc_conv_t         st_rsp_conv;
  logic    [POOL-1:0] desc_filled;
  logic         [1:0] cv_set_valid;
  desc_t        [1:0] cv_set_desc;
  desc_conv_t   [1:0] cv_set_data;
  logic               psn_wr_valid;
  desc_t              psn_wr_desc;
  desc_psn_t          psn_wr_data;
  logic         [1:0] psn_rd_valid, psn_rd_ready, psn_rsp_valid;
  desc_t        [1:0] psn_rd_desc;
  desc_psn_t    [1:0] psn_rsp_data;
  logic               time_wr_valid, time_rd_valid, time_rd_ready, time_rsp_valid;
  desc_t              time_wr_desc, time_rd_desc;
  desc_time_t         time_wr_data, time_rsp_data;
  logic         [2:0] lk_wr_valid, lk_wr_ready;
  desc_t        [2:0] lk_wr_desc, lk_wr_next;
  logic         [1:0] lk_rd_valid, lk_rd_ready, lk_rsp_valid;
  logic               lk_rd_self;
  desc_t        [1:0] lk_rd_desc, lk_rsp_next;
  desc_kind_e   [1:0] lk_rsp_kind;
  seq_t               lk_rsp_rsn;
  logic               rl_rd_valid, rl_rd_self, rl_rsp_valid;
  desc_t              rl_rd_desc, rl_rsp_next;
  desc_kind_e         rl_rsp_kind;

  // Timers, free list and references
  logic     [4:0] tmr_valid, tmr_ready;
  tmr_cmd_t [4:0] tmr_cmd;
  logic     [3:0] exp_valid, exp_ready;
  tmr_exp_t [3:0] tmr_exp;
  logic           ini_alloc_valid, ini_alloc_ready;
  desc_t          ini_alloc_desc;
  logic           tgt_alloc_valid, tgt_alloc_ready;
  desc_t          tgt_alloc_desc;
  logic           tgt_ret_req, tgt_ret_valid;
  desc_t          tgt_ret_desc;
  logic     [4:0] ref_valid, ref_ready;
  ref_msg_t [4:0] ref_msg;
  logic           freed_valid;
  desc_t          freed_desc;
  logic [DESC_W:0] free_count;
  res_level_t      res_level;
  logic [DESC_W:0] ini_alloc_spare;
  logic [DESC_W:0] tgt_alloc_spare;
  logic [DESC_W:0] free_total;
  logic           tmr_init_done;

  // Scheduler inputs
  logic  [2:0]    wake_valid, wake_ready;
  conn_t [2:0]    wake_conn;
  logic           retx_valid, retx_ready;
  retx_req_t      retx_req;
  logic           rue_res_valid, rue_res_ready;
  rue_result_t    rue_res;
  logic           sched_setup_valid, sched_setup_ready;
  rue_result_t    sched_setup;

  // Formatter inputs and reports
  logic           cmd_valid, cmd_ready;
  tx_cmd_t        tx_cmd;
  logic     [7:0] cmd_queued;
  logic           cmd_sent;
  logic     [1:0] ctrl_sent;
  logic           ack_built;
  logic           label_wr_valid;
  conn_t          label_wr_conn;
  flow_label_t    label_wr_data;
  logic      [1:0] ctrl_valid, ctrl_ready;
  ctrl_pkt_t [1:0] ctrl_pkt;
  logic           done_valid, done_ready;
  tx_done_t       tx_done;
  logic           tmo_rpt_valid, tmo_rpt_ready;
  tx_done_t       tmo_rpt;
  logic           report_valid, report_ready;
  tx_done_t       report;

  // Receive classes
  logic               tcls_valid, tcls_ready, tcls_last;
  logic [DATA_W-1:0]  tcls_data;
  logic [DATA_W/8-1:0] tcls_keep;
  rx_pkt_meta_t       tcls_meta;
  logic               tcls_ack_req;
  logic               tcls_probe;
  logic               pcls_valid, pcls_ready, pcls_last;
  logic [DATA_W-1:0]  pcls_data;
  logic [DATA_W/8-1:0] pcls_keep;
  rx_pkt_meta_t       pcls_meta;
  logic               pcls_ack_req;
  logic               rxc_valid, rxc_ready;
  rx_ctrl_t           rxc;
  logic               push_slot_ret;
  logic [7:0]         tgt_admits;

  // Acknowledgment loop
  logic     [1:0] ackq_valid, ackq_ready;
  ack_req_t [1:0] ackq;
  logic           acc_valid, acc_ready;
  logic           acc_ack_req;
  accept_t        acc;
  logic           cpl_evt_valid, cpl_evt_ready;
  cpl_evt_t       cpl_evt;
  logic           rue_evt_valid, rue_evt_ready;
  rue_evt_t       rue_evt;
  logic           rue_setup_valid, rue_setup_ready;
  rue_result_t    rue_setup;
  logic           rue_init_done;
  logic           td_valid, td_ready, td_walked, td_done;
  conn_t          td_conn;

  // Software events
  logic     [ERR_SRCS-1:0]              err_valid;
  err_evt_t [ERR_SRCS-1:0]              err_evt;
  logic     [STAT_SRCS-1:0][ST_NUM-1:0] stat_inc;

  // ===========================================================================
  // Connection context stores
  // ===========================================================================

  // The ACK jobs of a header-rate stream hold up to eight tx_ctx locks, the
  // scheduler's picks up to sixteen and the intake up to eight, and their
  // connections fall on either bank, so each bank has sixteen slots
  hrm_ctx_store #(
    .NUM_CONN    (NUM_CONN),
    .WIDTH       (TX_CTX_W),
    .NUM_CLIENTS (TX_CLI),
    .LOCK_SLOTS  (TX_LOCKS)
  ) u_tx_ctx (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .req_valid_i (tctx_req_valid),
    .req_ready_o (tctx_req_ready),
    .req_op_i    (tctx_req_op),
    .req_conn_i  (tctx_req_conn),
    .req_wdata_i (tctx_req_wdata),
    .rsp_valid_o (tctx_rsp_valid),
    .rsp_data_o  (tctx_rsp_data),
    .wr_valid_i  (tctx_wr_valid),
    .wr_conn_i   (tctx_wr_conn),
    .wr_data_i   (tctx_wr_data),
    .init_done_o (tctx_init_done)
  );

  hrm_ctx_store #(
    .NUM_CONN    (NUM_CONN),
    .WIDTH       (RX_CTX_W),
    .NUM_CLIENTS (RX_CLI)
  ) u_rx_ctx (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .req_valid_i (rctx_req_valid),
    .req_ready_o (rctx_req_ready),
    .req_op_i    (rctx_req_op),
    .req_conn_i  (rctx_req_conn),
    .req_wdata_i (rctx_req_wdata),
    .rsp_valid_o (rctx_rsp_valid),
    .rsp_data_o  (rctx_rsp_data),
    .wr_valid_i  (rctx_wr_valid),
    .wr_conn_i   (rctx_wr_conn),
    .wr_data_i   (rctx_wr_data),
    .init_done_o (rctx_init_done)
  );

  // ===========================================================================
  // Descriptor store
  // ===========================================================================

  hrm_desc_store #(
    .POOL (POOL)
  ) u_desc_store (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .st_wr_valid_i    (st_wr_valid),
    .st_wr_ready_o    (st_wr_ready),
    .st_wr_desc_i     (st_wr_desc),
    .st_wr_data_i     (st_wr_data),
    .st_rd_valid_i    (st_rd_valid),
    .st_rd_ready_o    (st_rd_ready),
    .st_rd_desc_i     (st_rd_desc),
    .st_rsp_valid_o   (st_rsp_valid),
    .st_rsp_data_o    (st_rsp_data),
    .st_rsp_conv_o    (st_rsp_conv),
    .filled_o         (desc_filled),
    .cv_set_valid_i   (cv_set_valid),
    .cv_set_desc_i    (cv_set_desc),
    .cv_set_data_i    (cv_set_data),
    .psn_wr_valid_i   (psn_wr_valid),
    .psn_wr_desc_i    (psn_wr_desc),
    .psn_wr_data_i    (psn_wr_data),
    .psn_rd_valid_i   (psn_rd_valid),
    .psn_rd_ready_o   (psn_rd_ready),
    .psn_rd_desc_i    (psn_rd_desc),
    .psn_rsp_valid_o  (psn_rsp_valid),
    .psn_rsp_data_o   (psn_rsp_data),
    .time_wr_valid_i  (time_wr_valid),
    .time_wr_desc_i   (time_wr_desc),
    .time_wr_data_i   (time_wr_data),
    .time_rd_valid_i  (time_rd_valid),
    .time_rd_ready_o  (time_rd_ready),
    .time_rd_desc_i   (time_rd_desc),
    .time_rsp_valid_o (time_rsp_valid),
    .time_rsp_data_o  (time_rsp_data),
    .lk_wr_valid_i    (lk_wr_valid),
    .lk_wr_ready_o    (lk_wr_ready),
    .lk_wr_desc_i     (lk_wr_desc),
    .lk_wr_next_i     (lk_wr_next),
    .lk_rd_valid_i    (lk_rd_valid),
    .lk_rd_ready_o    (lk_rd_ready),
    .lk_rd_desc_i     (lk_rd_desc),
    .lk_rd_self_i     (lk_rd_self),
    .lk_rsp_valid_o   (lk_rsp_valid),
    .lk_rsp_next_o    (lk_rsp_next),
    .lk_rsp_kind_o    (lk_rsp_kind),
    .lk_rsp_rsn_o     (lk_rsp_rsn),
    .rl_rd_valid_i    (rl_rd_valid),
    .rl_rd_desc_i     (rl_rd_desc),
    .rl_rd_self_i     (rl_rd_self),
    .rl_rsp_valid_o   (rl_rsp_valid),
    .rl_rsp_next_o    (rl_rsp_next),
    .rl_rsp_kind_o    (rl_rsp_kind)
  );

  // ===========================================================================
  // Timer and reclamation manager
  // ===========================================================================

  hrm_timer_mgr #(
    .NUM_CONN (NUM_CONN),
    .POOL     (POOL)
  ) u_timer_mgr (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .ts_i              (ts_q),
    .tmr_valid_i       (tmr_valid),
    .tmr_ready_o       (tmr_ready),
    .tmr_cmd_i         (tmr_cmd),
    .exp_valid_o       (exp_valid),
    .exp_ready_i       (exp_ready),
    .exp_o             (tmr_exp),
    .ini_alloc_valid_o (ini_alloc_valid),
    .ini_alloc_ready_i (ini_alloc_ready),
    .ini_alloc_desc_o  (ini_alloc_desc),
    .tgt_alloc_valid_o (tgt_alloc_valid),
    .tgt_alloc_ready_i (tgt_alloc_ready),
    .tgt_alloc_desc_o  (tgt_alloc_desc),
    .tgt_alloc_spare_i (tgt_alloc_spare),
    .tgt_ret_req_o     (tgt_ret_req),
    .tgt_ret_valid_i   (tgt_ret_valid),
    .tgt_ret_desc_i    (tgt_ret_desc),
    .ref_valid_i       (ref_valid),
    .ref_ready_o       (ref_ready),
    .ref_i             (ref_msg),
    .freed_valid_o     (freed_valid),
    .freed_desc_o      (freed_desc),
    .free_count_o      (free_count),
    .armed_count_o     (res_level.tmr_armed),
    .init_done_o       (tmr_init_done)
  );

  // ===========================================================================
  // Initiator transaction layer
  // ===========================================================================

  hrm_init_tl #(
    .NUM_CONN (NUM_CONN),
    .POOL     (POOL),
    .DATA_W   (DATA_W),
    .MTU      (MTU)
  ) u_init_tl (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .ts_i            (ts_q),
    .init_done_i     (tctx_init_done && rctx_init_done && tmr_init_done),
    .push_valid_i    (ini_push_valid_i),
    .push_ready_o    (ini_push_ready_o),
    .push_i          (ini_push_i),
    .pull_valid_i    (ini_pull_valid_i),
    .pull_ready_o    (ini_pull_ready_o),
    .pull_i          (ini_pull_i),
    .cpl_valid_o     (ini_cpl_valid_o),
    .cpl_ready_i     (ini_cpl_ready_i),
    .cpl_o           (ini_cpl_o),
    .pdata_valid_o   (ini_pdata_valid_o),
    .pdata_ready_i   (ini_pdata_ready_i),
    .pdata_data_o    (ini_pdata_data_o),
    .pdata_keep_o    (ini_pdata_keep_o),
    .pdata_last_o    (ini_pdata_last_o),
    .pdata_meta_o    (ini_pdata_meta_o),
    .alloc_valid_i   (ini_alloc_valid),
    .alloc_ready_o   (ini_alloc_ready),
    .alloc_desc_i    (ini_alloc_desc),
    .alloc_spare_o   (ini_alloc_spare),
    .freed_valid_i   (freed_valid),
    .freed_desc_i    (freed_desc),
    .st_wr_valid_o   (st_wr_valid[0]),
    .st_wr_ready_i   (st_wr_ready[0]),
    .st_wr_desc_o    (st_wr_desc[0]),
    .st_wr_data_o    (st_wr_data[0]),
    .st_rd_valid_o   (st_rd_valid[1]),
    .st_rd_ready_i   (st_rd_ready[1]),
    .st_rd_desc_o    (st_rd_desc[1]),
    .st_rsp_valid_i  (st_rsp_valid[1]),
    .st_rsp_data_i   (st_rsp_data[1]),
    .psn_rd_valid_o  (psn_rd_valid[1]),
    .psn_rd_ready_i  (psn_rd_ready[1]),
    .psn_rd_desc_o   (psn_rd_desc[1]),
    .psn_rsp_valid_i (psn_rsp_valid[1]),
    .psn_rsp_data_i  (psn_rsp_data[1]),
    .lk_wr_valid_o   (lk_wr_valid[0]),
    .lk_wr_ready_i   (lk_wr_ready[0]),
    .lk_wr_desc_o    (lk_wr_desc[0]),
    .lk_wr_next_o    (lk_wr_next[0]),
    .ctx_req_valid_o (tctx_req_valid[TC_INI]),
    .ctx_req_ready_i (tctx_req_ready[TC_INI]),
    .ctx_req_op_o    (tctx_req_op[TC_INI]),
    .ctx_req_conn_o  (tctx_req_conn[TC_INI]),
    .ctx_req_wdata_o (tctx_req_wdata_t[TC_INI]),
    .ctx_rsp_valid_i (tctx_rsp_valid[TC_INI]),
    .ctx_rsp_data_i  (tctx_rsp_data_t[TC_INI]),
    .ctx_wr_valid_o  (tctx_wr_valid[TC_INI]),
    .ctx_wr_conn_o   (tctx_wr_conn[TC_INI]),
    .ctx_wr_data_o   (tctx_wr_data_t[TC_INI]),
    .wake_valid_o    (wake_valid[0]),
    .wake_ready_i    (wake_ready[0]),
    .wake_conn_o     (wake_conn[0]),
    .rx_valid_i      (pcls_valid),
    .rx_ready_o      (pcls_ready),
    .rx_data_i       (pcls_data),
    .rx_keep_i       (pcls_keep),
    .rx_last_i       (pcls_last),
    .rx_meta_i       (pcls_meta),
    .rx_ack_req_i    (pcls_ack_req),
    .acc_valid_o     (acc_valid),
    .acc_ready_i     (acc_ready),
    .acc_o           (acc),
    .acc_ack_req_o   (acc_ack_req),
    .evt_valid_i     (cpl_evt_valid),
    .evt_ready_o     (cpl_evt_ready),
    .evt_i           (cpl_evt),
    .tmr_valid_o     (tmr_valid[2]),
    .tmr_ready_i     (tmr_ready[2]),
    .tmr_cmd_o       (tmr_cmd[2]),
    .exp_valid_i     (exp_valid[2]),
    .exp_ready_o     (exp_ready[2]),
    .exp_i           (tmr_exp[2]),
    .tmo_rpt_valid_o (tmo_rpt_valid),
    .tmo_rpt_ready_i (tmo_rpt_ready),
    .tmo_rpt_o       (tmo_rpt),
    .ref_valid_o     (ref_valid[0]),
    .ref_ready_i     (ref_ready[0]),
    .ref_o           (ref_msg[0]),
    .td_valid_i      (td_walked),
    .td_conn_i       (td_conn),
    .td_done_o       (td_done),
    .stat_inc_o      (stat_inc[0])
  );

  // ===========================================================================
  // Transmit scheduler
  // ===========================================================================

  logic            rs_wake_valid;
  logic            rs_wake_ready;
  conn_t           rs_wake_conn;
  logic [POOL-1:0] desc_acked;

  hrm_tx_sched #(
    .NUM_CONN (NUM_CONN),
    .POOL     (POOL)
  ) u_tx_sched (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .ts_i            (ts_q),
    .init_done_i     (tctx_init_done),
    .wake_valid_i    (wake_valid),
    .wake_ready_o    (wake_ready),
    .wake_conn_i     (wake_conn),
    .rs_wake_valid_i (rs_wake_valid),
    .rs_wake_ready_o (rs_wake_ready),
    .rs_wake_conn_i  (rs_wake_conn),
    .acked_i         (desc_acked),
    .retx_valid_i    (retx_valid),
    .retx_ready_o    (retx_ready),
    .retx_i          (retx_req),
    .rue_valid_i     (rue_res_valid),
    .rue_ready_o     (rue_res_ready),
    .rue_i           (rue_res),
    .setup_valid_i   (sched_setup_valid),
    .setup_ready_o   (sched_setup_ready),
    .setup_i         (sched_setup),
    .ctx_req_valid_o (tctx_req_valid[TC_SCHED]),
    .ctx_req_ready_i (tctx_req_ready[TC_SCHED]),
    .ctx_req_op_o    (tctx_req_op[TC_SCHED]),
    .ctx_req_conn_o  (tctx_req_conn[TC_SCHED]),
    .ctx_req_wdata_o (tctx_req_wdata_t[TC_SCHED]),
    .ctx_rsp_valid_i (tctx_rsp_valid[TC_SCHED]),
    .ctx_rsp_data_i  (tctx_rsp_data_t[TC_SCHED]),
    .ctx_wr_valid_o  (tctx_wr_valid[TC_SCHED]),
    .ctx_wr_conn_o   (tctx_wr_conn[TC_SCHED]),
    .ctx_wr_data_o   (tctx_wr_data_t[TC_SCHED]),
    .lk_rd_valid_o   (lk_rd_valid[0]),
    .lk_rd_ready_i   (lk_rd_ready[0]),
    .lk_rd_desc_o    (lk_rd_desc[0]),
    .lk_rd_self_o    (lk_rd_self),
    .lk_rsp_valid_i  (lk_rsp_valid[0]),
    .lk_rsp_next_i   (lk_rsp_next[0]),
    .lk_rsp_kind_i   (lk_rsp_kind[0]),
    .lk_rsp_rsn_i    (lk_rsp_rsn),
    .lk_wr_valid_o   (lk_wr_valid[2]),
    .lk_wr_ready_i   (lk_wr_ready[2]),
    .lk_wr_desc_o    (lk_wr_desc[2]),
    .lk_wr_next_o    (lk_wr_next[2]),
    .psn_wr_valid_o  (psn_wr_valid),
    .psn_wr_desc_o   (psn_wr_desc),
    .psn_wr_data_o   (psn_wr_data),
    .conv_valid_o    (cv_set_valid[1]),
    .conv_desc_o     (cv_set_desc[1]),
    .conv_o          (cv_set_data[1]),
    .tmr_valid_o     (tmr_valid[4]),
    .tmr_ready_i     (tmr_ready[4]),
    .tmr_cmd_o       (tmr_cmd[4]),
    .ref_valid_o     (ref_valid[2]),
    .ref_ready_i     (ref_ready[2]),
    .ref_o           (ref_msg[2]),
    .cmd_valid_o     (cmd_valid),
    .cmd_ready_i     (cmd_ready),
    .cmd_o           (tx_cmd),
    .cmd_queued_o    (cmd_queued),
    .label_wr_valid_o(label_wr_valid),
    .label_wr_conn_o (label_wr_conn),
    .label_wr_data_o (label_wr_data)
  );

  // ===========================================================================
  // Header builder and transmit formatter
  // ===========================================================================

  hrm_tx_fmt #(
    .NUM_CONN      (NUM_CONN),
    .POOL          (POOL),
    .DATA_W        (DATA_W),
    .MTU           (MTU),
    .READ_CREDIT_B (READ_CREDIT_B),
    .READ_BURSTS   (READ_BURSTS)
  ) u_tx_fmt (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .ts_next_i       (ts_i),
    .label_wr_valid_i(label_wr_valid),
    .label_wr_conn_i (label_wr_conn),
    .label_wr_data_i (label_wr_data),
    .cmd_valid_i     (cmd_valid),
    .cmd_ready_o     (cmd_ready),
    .cmd_i           (tx_cmd),
    .ctrl_valid_i    (ctrl_valid),
    .ctrl_ready_o    (ctrl_ready),
    .ctrl_i          (ctrl_pkt),
    .st_rd_valid_o   (st_rd_valid[0]),
    .st_rd_ready_i   (st_rd_ready[0]),
    .st_rd_desc_o    (st_rd_desc[0]),
    .st_rsp_valid_i  (st_rsp_valid[0]),
    .st_rsp_data_i   (st_rsp_data[0]),
    .st_rsp_conv_i   (st_rsp_conv),
    .time_wr_valid_o (time_wr_valid),
    .time_wr_desc_o  (time_wr_desc),
    .time_wr_data_o  (time_wr_data),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .tx_tvalid_o     (tx_tvalid_o),
    .tx_tready_i     (tx_tready_i),
    .tx_tdata_o      (tx_tdata_o),
    .tx_tkeep_o      (tx_tkeep_o),
    .tx_tlast_o      (tx_tlast_o),
    .tx_tuser_o      (tx_tuser_o),
    .cmd_sent_o      (cmd_sent),
    .ctrl_sent_o     (ctrl_sent),
    .done_valid_o    (done_valid),
    .done_ready_i    (done_ready),
    .done_o          (tx_done),
    .ref_valid_o     (ref_valid[3]),
    .ref_ready_i     (ref_ready[3]),
    .ref_o           (ref_msg[3]),
    .err_valid_o     (err_valid[0]),
    .err_o           (err_evt[0]),
    .stat_inc_o      (stat_inc[1])
  );

  // ===========================================================================
  // Receive parser and window check
  // ===========================================================================

  hrm_rx_parse #(
    .NUM_CONN  (NUM_CONN),
    .DATA_WIN  (DATA_WIN),
    .REQ_WIN   (REQ_WIN),
    .DATA_W    (DATA_W),
    .MTU       (MTU),
    .TGT_SLOTS (TGT_SLOTS)
  ) u_rx_parse (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .cfg_i             (cfg),
    .ts_i              (ts_q),
    .init_done_i       (rctx_init_done && tmr_init_done),
    .rx_tvalid_i       (rx_tvalid_i),
    .rx_tready_o       (rx_tready_o),
    .rx_tdata_i        (rx_tdata_i),
    .rx_tkeep_i        (rx_tkeep_i),
    .rx_tlast_i        (rx_tlast_i),
    .rx_tuser_i        (rx_tuser_i),
    .ctx_req_valid_o   (rctx_req_valid[RC_PARSE]),
    .ctx_req_ready_i   (rctx_req_ready[RC_PARSE]),
    .ctx_req_op_o      (rctx_req_op[RC_PARSE]),
    .ctx_req_conn_o    (rctx_req_conn[RC_PARSE]),
    .ctx_req_wdata_o   (rctx_req_wdata[RC_PARSE]),
    .ctx_rsp_valid_i   (rctx_rsp_valid[RC_PARSE]),
    .ctx_rsp_data_i    (rctx_rsp_data[RC_PARSE]),
    .ctx_wr_valid_o    (rctx_wr_valid[RC_PARSE]),
    .ctx_wr_conn_o     (rctx_wr_conn[RC_PARSE]),
    .ctx_wr_data_o     (rctx_wr_data[RC_PARSE]),
    .tgt_alloc_valid_i (tgt_alloc_valid),
    .tgt_alloc_ready_o (tgt_alloc_ready),
    .tgt_alloc_desc_i  (tgt_alloc_desc),
    .tgt_alloc_spare_o (tgt_alloc_spare),
    .tgt_ret_req_i     (tgt_ret_req),
    .tgt_ret_valid_o   (tgt_ret_valid),
    .tgt_ret_desc_o    (tgt_ret_desc),
    .push_slot_ret_i   (push_slot_ret),
    .tgt_admits_o      (tgt_admits),
    .tgt_valid_o       (tcls_valid),
    .tgt_ready_i       (tcls_ready),
    .tgt_data_o        (tcls_data),
    .tgt_keep_o        (tcls_keep),
    .tgt_last_o        (tcls_last),
    .tgt_meta_o        (tcls_meta),
    .tgt_ack_req_o     (tcls_ack_req),
    .tgt_probe_o       (tcls_probe),
    .pd_valid_o        (pcls_valid),
    .pd_ready_i        (pcls_ready),
    .pd_data_o         (pcls_data),
    .pd_keep_o         (pcls_keep),
    .pd_last_o         (pcls_last),
    .pd_meta_o         (pcls_meta),
    .pd_ack_req_o      (pcls_ack_req),
    .ctrl_valid_o      (rxc_valid),
    .ctrl_ready_i      (rxc_ready),
    .ctrl_o            (rxc),
    .ack_valid_o       (ackq_valid[0]),
    .ack_ready_i       (ackq_ready[0]),
    .ack_o             (ackq[0]),
    .err_valid_o       (err_valid[1]),
    .err_o             (err_evt[1]),
    .stat_inc_o        (stat_inc[2]),
    .tgt_beats_o       (res_level.tgt_beats),
    .tgt_pkts_o        (res_level.tgt_pkts),
    .pd_beats_o        (res_level.pd_beats),
    .pd_pkts_o         (res_level.pd_pkts),
    .push_cred_o       (res_level.tgt_credits)
  );

  // ===========================================================================
  // Target transaction layer
  // ===========================================================================

  hrm_tgt_tl #(
    .NUM_CONN  (NUM_CONN),
    .POOL      (POOL),
    .DATA_WIN  (DATA_WIN),
    .REQ_WIN   (REQ_WIN),
    .DATA_W    (DATA_W),
    .TGT_SLOTS (TGT_SLOTS)
  ) u_tgt_tl (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .ts_i             (ts_q),
    .rx_valid_i       (tcls_valid),
    .rx_ready_o       (tcls_ready),
    .rx_data_i        (tcls_data),
    .rx_keep_i        (tcls_keep),
    .rx_last_i        (tcls_last),
    .rx_meta_i        (tcls_meta),
    .rx_ack_req_i     (tcls_ack_req),
    .rx_probe_i       (tcls_probe),
    .push_slot_ret_o  (push_slot_ret),
    .rx_admits_i      (tgt_admits),
    .req_valid_o      (tgt_req_valid_o),
    .req_ready_i      (tgt_req_ready_i),
    .req_data_o       (tgt_req_data_o),
    .req_keep_o       (tgt_req_keep_o),
    .req_last_o       (tgt_req_last_o),
    .req_meta_o       (tgt_req_meta_o),
    .rsp_valid_i      (tgt_rsp_valid_i),
    .rsp_ready_o      (tgt_rsp_ready_o),
    .rsp_i            (tgt_rsp_i),
    .rel_valid_o      (tgt_rel_valid_o),
    .rel_ready_i      (tgt_rel_ready_i),
    .rel_o            (tgt_rel_o),
    .acc_valid_i      (acc_valid),
    .acc_ready_o      (acc_ready),
    .acc_i            (acc),
    .acc_ack_req_i    (acc_ack_req),
    .td_done_i        (td_done),
    .td_conn_i        (td_conn),
    .rctx_req_valid_o (rctx_req_valid[RC_TGT]),
    .rctx_req_ready_i (rctx_req_ready[RC_TGT]),
    .rctx_req_op_o    (rctx_req_op[RC_TGT]),
    .rctx_req_conn_o  (rctx_req_conn[RC_TGT]),
    .rctx_req_wdata_o (rctx_req_wdata[RC_TGT]),
    .rctx_rsp_valid_i (rctx_rsp_valid[RC_TGT]),
    .rctx_rsp_data_i  (rctx_rsp_data[RC_TGT]),
    .rctx_wr_valid_o  (rctx_wr_valid[RC_TGT]),
    .rctx_wr_conn_o   (rctx_wr_conn[RC_TGT]),
    .rctx_wr_data_o   (rctx_wr_data[RC_TGT]),
    .tctx_req_valid_o (tctx_req_valid[TC_TGT]),
    .tctx_req_ready_i (tctx_req_ready[TC_TGT]),
    .tctx_req_op_o    (tctx_req_op[TC_TGT]),
    .tctx_req_conn_o  (tctx_req_conn[TC_TGT]),
    .tctx_req_wdata_o (tctx_req_wdata_t[TC_TGT]),
    .tctx_rsp_valid_i (tctx_rsp_valid[TC_TGT]),
    .tctx_rsp_data_i  (tctx_rsp_data_t[TC_TGT]),
    .tctx_wr_valid_o  (tctx_wr_valid[TC_TGT]),
    .tctx_wr_conn_o   (tctx_wr_conn[TC_TGT]),
    .tctx_wr_data_o   (tctx_wr_data_t[TC_TGT]),
    .st_wr_valid_o    (st_wr_valid[1]),
    .st_wr_ready_i    (st_wr_ready[1]),
    .st_wr_desc_o     (st_wr_desc[1]),
    .st_wr_data_o     (st_wr_data[1]),
    .st_rd_valid_o    (st_rd_valid[2]),
    .st_rd_ready_i    (st_rd_ready[2]),
    .st_rd_desc_o     (st_rd_desc[2]),
    .st_rsp_valid_i   (st_rsp_valid[2]),
    .st_rsp_data_i    (st_rsp_data[2]),
    .lk_wr_valid_o    (lk_wr_valid[1]),
    .lk_wr_ready_i    (lk_wr_ready[1]),
    .lk_wr_desc_o     (lk_wr_desc[1]),
    .lk_wr_next_o     (lk_wr_next[1]),
    .wake_valid_o     (wake_valid[1]),
    .wake_ready_i     (wake_ready[1]),
    .wake_conn_o      (wake_conn[1]),
    .tmr_valid_o      (tmr_valid[1]),
    .tmr_ready_i      (tmr_ready[1]),
    .tmr_cmd_o        (tmr_cmd[1]),
    .exp_valid_i      (exp_valid[1]),
    .exp_ready_o      (exp_ready[1]),
    .exp_i            (tmr_exp[1]),
    .ref_valid_o      (ref_valid[1]),
    .ref_ready_i      (ref_ready[1]),
    .ref_o            (ref_msg[1]),
    .freed_valid_i    (freed_valid),
    .freed_desc_i     (freed_desc),
    .ack_valid_o      (ackq_valid[1]),
    .ack_ready_i      (ackq_ready[1]),
    .ack_o            (ackq[1]),
    .stat_inc_o       (stat_inc[3]),
    .free_slots_o     (res_level.tgt_slots),
    .records_o        (res_level.tgt_cie)
  );

  // ===========================================================================
  // Acknowledgment generator
  // ===========================================================================

  hrm_ack_gen #(
    .NUM_CONN (NUM_CONN),
    .DATA_WIN (DATA_WIN),
    .REQ_WIN  (REQ_WIN)
  ) u_ack_gen (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .ts_i            (ts_q),
    .req_valid_i     (ackq_valid),
    .req_ready_o     (ackq_ready),
    .req_i           (ackq),
    .ctx_req_valid_o (rctx_req_valid[RC_ACK]),
    .ctx_req_ready_i (rctx_req_ready[RC_ACK]),
    .ctx_req_op_o    (rctx_req_op[RC_ACK]),
    .ctx_req_conn_o  (rctx_req_conn[RC_ACK]),
    .ctx_req_wdata_o (rctx_req_wdata[RC_ACK]),
    .ctx_rsp_valid_i (rctx_rsp_valid[RC_ACK]),
    .ctx_rsp_data_i  (rctx_rsp_data[RC_ACK]),
    .ctx_wr_valid_o  (rctx_wr_valid[RC_ACK]),
    .ctx_wr_conn_o   (rctx_wr_conn[RC_ACK]),
    .ctx_wr_data_o   (rctx_wr_data[RC_ACK]),
    .tmr_valid_o     (tmr_valid[3]),
    .tmr_ready_i     (tmr_ready[3]),
    .tmr_cmd_o       (tmr_cmd[3]),
    .exp_valid_i     (exp_valid[3]),
    .exp_ready_o     (exp_ready[3]),
    .exp_i           (tmr_exp[3]),
    .pkt_valid_o     (ctrl_valid[0]),
    .pkt_ready_i     (ctrl_ready[0]),
    .pkt_o           (ctrl_pkt[0]),
    .pkt_built_o     (ack_built),
    .stat_inc_o      (stat_inc[4])
  );

  // ===========================================================================
  // Acknowledgment processor and retransmission engine
  // ===========================================================================

  // Formatter reports first; a timed-out pull reaches the acknowledgment
  // processor on the same queue, marked as an error of its PULL_REQ
  assign report_valid  = done_valid || tmo_rpt_valid;
  assign report        = done_valid ? tx_done : tmo_rpt;
  assign done_ready    = report_ready;
  assign tmo_rpt_ready = !done_valid && report_ready;

  hrm_ack_proc #(
    .NUM_CONN (NUM_CONN),
    .POOL     (POOL),
    .DATA_WIN (DATA_WIN),
    .REQ_WIN  (REQ_WIN)
  ) u_ack_proc (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .cfg_i            (cfg),
    .ts_i             (ts_q),
    .rx_valid_i       (rxc_valid),
    .rx_ready_o       (rxc_ready),
    .rx_i             (rxc),
    .done_valid_i     (report_valid),
    .done_ready_o     (report_ready),
    .done_i           (report),
    .td_valid_i       (td_valid),
    .td_ready_o       (td_ready),
    .td_conn_i        (td_conn),
    .td_done_o        (td_walked),
    .ctx_req_valid_o  (tctx_req_valid[TC_ACK]),
    .ctx_req_ready_i  (tctx_req_ready[TC_ACK]),
    .ctx_req_op_o     (tctx_req_op[TC_ACK]),
    .ctx_req_conn_o   (tctx_req_conn[TC_ACK]),
    .ctx_req_wdata_o  (tctx_req_wdata_t[TC_ACK]),
    .ctx_rsp_valid_i  (tctx_rsp_valid[TC_ACK]),
    .ctx_rsp_data_i   (tctx_rsp_data_t[TC_ACK]),
    .ctx_wr_valid_o   (tctx_wr_valid[TC_ACK]),
    .ctx_wr_conn_o    (tctx_wr_conn[TC_ACK]),
    .ctx_wr_data_o    (tctx_wr_data_t[TC_ACK]),
    .st_rd_valid_o    (st_rd_valid[3]),
    .st_rd_ready_i    (st_rd_ready[3]),
    .st_rd_desc_o     (st_rd_desc[3]),
    .st_rsp_valid_i   (st_rsp_valid[3]),
    .st_rsp_data_i    (st_rsp_data[3]),
    .conv_valid_o     (cv_set_valid[0]),
    .conv_desc_o      (cv_set_desc[0]),
    .conv_o           (cv_set_data[0]),
    .psn_rd_valid_o   (psn_rd_valid[0]),
    .psn_rd_ready_i   (psn_rd_ready[0]),
    .psn_rd_desc_o    (psn_rd_desc[0]),
    .psn_rsp_valid_i  (psn_rsp_valid[0]),
    .psn_rsp_data_i   (psn_rsp_data[0]),
    .time_rd_valid_o  (time_rd_valid),
    .time_rd_ready_i  (time_rd_ready),
    .time_rd_desc_o   (time_rd_desc),
    .time_rsp_valid_i (time_rsp_valid),
    .time_rsp_data_i  (time_rsp_data),
    .pick_valid_i     (psn_wr_valid),
    .pick_desc_i      (psn_wr_desc),
    .sent_valid_i     (time_wr_valid),
    .sent_desc_i      (time_wr_desc),
    .lk_rd_valid_o    (lk_rd_valid[1]),
    .lk_rd_ready_i    (lk_rd_ready[1]),
    .lk_rd_desc_o     (lk_rd_desc[1]),
    .lk_rsp_valid_i   (lk_rsp_valid[1]),
    .lk_rsp_next_i    (lk_rsp_next[1]),
    .lk_rsp_kind_i    (lk_rsp_kind[1]),
    .rl_rd_valid_o    (rl_rd_valid),
    .rl_rd_desc_o     (rl_rd_desc),
    .rl_rd_self_o     (rl_rd_self),
    .rl_rsp_valid_i   (rl_rsp_valid),
    .rl_rsp_next_i    (rl_rsp_next),
    .rl_rsp_kind_i    (rl_rsp_kind),
    .cpl_valid_o      (cpl_evt_valid),
    .cpl_ready_i      (cpl_evt_ready),
    .cpl_o            (cpl_evt),
    .retx_valid_o     (retx_valid),
    .retx_ready_i     (retx_ready),
    .retx_o           (retx_req),
    .wake_valid_o     (wake_valid[2]),
    .wake_ready_i     (wake_ready[2]),
    .wake_conn_o      (wake_conn[2]),
    .rs_wake_valid_o  (rs_wake_valid),
    .rs_wake_ready_i  (rs_wake_ready),
    .rs_wake_conn_o   (rs_wake_conn),
    .filled_i         (desc_filled),
    .acked_o          (desc_acked),
    .rue_valid_o      (rue_evt_valid),
    .rue_ready_i      (rue_evt_ready),
    .rue_o            (rue_evt),
    .ctrl_valid_o     (ctrl_valid[1]),
    .ctrl_ready_i     (ctrl_ready[1]),
    .ctrl_o           (ctrl_pkt[1]),
    .tmr_valid_o      (tmr_valid[0]),
    .tmr_ready_i      (tmr_ready[0]),
    .tmr_cmd_o        (tmr_cmd[0]),
    .exp_valid_i      (exp_valid[0]),
    .exp_ready_o      (exp_ready[0]),
    .exp_i            (tmr_exp[0]),
    .ref_valid_o      (ref_valid[4]),
    .ref_ready_i      (ref_ready[4]),
    .ref_o            (ref_msg[4]),
    .err_valid_o      (err_valid[2]),
    .err_o            (err_evt[2]),
    .stat_inc_o       (stat_inc[5]),
    .rctx_req_valid_o (rctx_req_valid[RC_RETRY]),
    .rctx_req_ready_i (rctx_req_ready[RC_RETRY]),
    .rctx_req_op_o    (rctx_req_op[RC_RETRY]),
    .rctx_req_conn_o  (rctx_req_conn[RC_RETRY]),
    .rctx_req_wdata_o (rctx_req_wdata[RC_RETRY]),
    .rctx_rsp_valid_i (rctx_rsp_valid[RC_RETRY]),
    .rctx_rsp_data_i  (rctx_rsp_data[RC_RETRY]),
    .rctx_wr_valid_o  (rctx_wr_valid[RC_RETRY]),
    .rctx_wr_conn_o   (rctx_wr_conn[RC_RETRY]),
    .rctx_wr_data_o   (rctx_wr_data[RC_RETRY]),
    .ack_err_valid_o  (err_valid[3]),
    .ack_err_o        (err_evt[3]),
    .ack_stat_inc_o   (stat_inc[7]),
    .rnr_used_o       (res_level.rnr_used)
  );

  // ===========================================================================
  // Rate-update engine
  // ===========================================================================

  hrm_rue #(
    .NUM_CONN (NUM_CONN)
  ) u_rue (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .cfg_i         (cfg),
    .evt_valid_i   (rue_evt_valid),
    .evt_ready_o   (rue_evt_ready),
    .evt_i         (rue_evt),
    .setup_valid_i (rue_setup_valid),
    .setup_ready_o (rue_setup_ready),
    .setup_i       (rue_setup),
    .res_valid_o   (rue_res_valid),
    .res_ready_i   (rue_res_ready),
    .res_o         (rue_res),
    .init_done_o   (rue_init_done),
    .stat_inc_o    (stat_inc[6])
  );

  // ===========================================================================
  // Register block
  // ===========================================================================

  // Descriptors prefetched by the intake and by admission are still free
  assign free_total = free_count + ini_alloc_spare + tgt_alloc_spare;

  hrm_regs #(
    .NUM_CONN  (NUM_CONN),
    .POOL      (POOL),
    .DATA_WIN  (DATA_WIN),
    .REQ_WIN   (REQ_WIN),
    .DATA_W    (DATA_W),
    .MTU       (MTU),
    .STAT_SRCS (STAT_SRCS),
    .ERR_SRCS  (ERR_SRCS)
  ) u_regs (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .s_axil_awvalid_i    (s_axil_awvalid_i),
    .s_axil_awready_o    (s_axil_awready_o),
    .s_axil_awaddr_i     (s_axil_awaddr_i),
    .s_axil_wvalid_i     (s_axil_wvalid_i),
    .s_axil_wready_o     (s_axil_wready_o),
    .s_axil_wdata_i      (s_axil_wdata_i),
    .s_axil_wstrb_i      (s_axil_wstrb_i),
    .s_axil_bvalid_o     (s_axil_bvalid_o),
    .s_axil_bready_i     (s_axil_bready_i),
    .s_axil_bresp_o      (s_axil_bresp_o),
    .s_axil_arvalid_i    (s_axil_arvalid_i),
    .s_axil_arready_o    (s_axil_arready_o),
    .s_axil_araddr_i     (s_axil_araddr_i),
    .s_axil_rvalid_o     (s_axil_rvalid_o),
    .s_axil_rready_i     (s_axil_rready_i),
    .s_axil_rdata_o      (s_axil_rdata_o),
    .s_axil_rresp_o      (s_axil_rresp_o),
    .irq_o               (irq_o),
    .cfg_o               (cfg),
    .tx_init_done_i      (tctx_init_done),
    .rx_init_done_i      (rctx_init_done),
    .tmr_init_done_i     (tmr_init_done),
    .rue_init_done_i     (rue_init_done),
    .free_count_i        (free_total),
    .tctx_req_valid_o    (tctx_req_valid[TC_REGS]),
    .tctx_req_ready_i    (tctx_req_ready[TC_REGS]),
    .tctx_req_op_o       (tctx_req_op[TC_REGS]),
    .tctx_req_conn_o     (tctx_req_conn[TC_REGS]),
    .tctx_req_wdata_o    (tctx_req_wdata_t[TC_REGS]),
    .tctx_rsp_valid_i    (tctx_rsp_valid[TC_REGS]),
    .tctx_rsp_data_i     (tctx_rsp_data_t[TC_REGS]),
    .tctx_wr_valid_o     (tctx_wr_valid[TC_REGS]),
    .tctx_wr_conn_o      (tctx_wr_conn[TC_REGS]),
    .tctx_wr_data_o      (tctx_wr_data_t[TC_REGS]),
    .rctx_req_valid_o    (rctx_req_valid[RC_REGS]),
    .rctx_req_ready_i    (rctx_req_ready[RC_REGS]),
    .rctx_req_op_o       (rctx_req_op[RC_REGS]),
    .rctx_req_conn_o     (rctx_req_conn[RC_REGS]),
    .rctx_req_wdata_o    (rctx_req_wdata[RC_REGS]),
    .rctx_rsp_valid_i    (rctx_rsp_valid[RC_REGS]),
    .rctx_rsp_data_i     (rctx_rsp_data[RC_REGS]),
    .rctx_wr_valid_o     (rctx_wr_valid[RC_REGS]),
    .rctx_wr_conn_o      (rctx_wr_conn[RC_REGS]),
    .rctx_wr_data_o      (rctx_wr_data[RC_REGS]),
    .sched_setup_valid_o (sched_setup_valid),
    .sched_setup_ready_i (sched_setup_ready),
    .sched_setup_o       (sched_setup),
    .rue_setup_valid_o   (rue_setup_valid),
    .rue_setup_ready_i   (rue_setup_ready),
    .rue_setup_o         (rue_setup),
    .td_valid_o          (td_valid),
    .td_ready_i          (td_ready),
    .td_conn_o           (td_conn),
    .td_done_i           (td_done),
    .send_queued_i       (cmd_queued),
    .send_take_i         (cmd_valid && cmd_ready),
    .send_sent_i         (cmd_sent),
    .ctrl_built_i        ({ctrl_valid[1] && ctrl_ready[1], ack_built}),
    .ctrl_waiting_i      ({ctrl_valid[1] && !ctrl_ready[1], 1'b0}),
    .ctrl_sent_i         (ctrl_sent),
    .err_valid_i         (err_valid),
    .err_i               (err_evt),
    .stat_inc_i          (stat_inc),
    .res_i               (res_level)
  );

endmodule
