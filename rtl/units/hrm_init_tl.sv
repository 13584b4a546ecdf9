// =============================================================================
// hrm_init_tl.sv : initiator transaction layer
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024,
    parameter int unsigned DATA_W   = 256,
    parameter int unsigned MTU      = 9216
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,
    input logic            init_done_i,

    // ULP push and pull requests
    input  logic     push_valid_i,
    output logic     push_ready_o,
    input  ini_req_t push_i,
    input  logic     pull_valid_i,
    output logic     pull_ready_o,
    input  ini_req_t pull_i,

    // ULP completions, RSN order on ordered connections
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output ini_cpl_t cpl_o,

    // ULP pull payload
    output logic                           pdata_valid_o,
    input  logic                           pdata_ready_i,
    output logic            [  DATA_W-1:0] pdata_data_o,
    output logic            [DATA_W/8-1:0] pdata_keep_o,
    output logic                           pdata_last_o,
    output ini_pdata_meta_t                pdata_meta_o,

    // Free descriptors
    input  logic             alloc_valid_i,
    output logic             alloc_ready_o,
    input  desc_t            alloc_desc_i,
    output logic  [DESC_W:0] alloc_spare_o,
    input  logic             freed_valid_i,
    input  desc_t            freed_desc_i,

    // Descriptor store
    output logic         st_wr_valid_o,
    input  logic         st_wr_ready_i,
    output desc_t        st_wr_desc_o,
    output desc_static_t st_wr_data_o,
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
    output logic         lk_wr_valid_o,
    input  logic         lk_wr_ready_i,
    output desc_t        lk_wr_desc_o,
    output desc_t        lk_wr_next_o,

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

    // Connection moved from idle onto the scheduler's ring
    output logic  wake_valid_o,
    input  logic  wake_ready_i,
    output conn_t wake_conn_o,

    // Pull data class from the parser
    input  logic                        rx_valid_i,
    output logic                        rx_ready_o,
    input  logic         [  DATA_W-1:0] rx_data_i,
    input  logic         [DATA_W/8-1:0] rx_keep_i,
    input  logic                        rx_last_i,
    input  rx_pkt_meta_t                rx_meta_i,
    input  logic                        rx_ack_req_i,

    // Pull data acceptances, none: the parser acknowledges pull data
    output logic    acc_valid_o,
    input  logic    acc_ready_i,
    output accept_t acc_o,
    output logic    acc_ack_req_o,

    // Completion events from the acknowledgment processor
    input  logic     evt_valid_i,
    output logic     evt_ready_o,
    input  cpl_evt_t evt_i,

    // Transaction timers
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,
    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    // Pulls that timed out, so that an unacknowledged PULL_REQ is filled
    output logic     tmo_rpt_valid_o,
    input  logic     tmo_rpt_ready_i,
    output tx_done_t tmo_rpt_o,

    // References
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Teardown after the acknowledgment processor's walk; done when every
    // open transaction of the connection has its completion
    input  logic  td_valid_i,
    input  conn_t td_conn_i,
    output logic  td_done_o,

    output logic [ST_NUM-1:0] stat_inc_o
);

  localparam int unsigned CIW = $clog2(NUM_CONN);
  localparam int unsigned DIW = $clog2(POOL);

  time_t now;
  assign now = ts_i[TIME_W-1:0];

  // ===========================================================================
  // Init: pull marks cleared, open lists swept
  // ===========================================================================

  logic           pb_sweep_q;
  logic [DIW-1:0] pb_sweep_addr_q;
  logic order_swept, init_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pb_sweep_q      <= 1'b1;
      pb_sweep_addr_q <= '0;
    end else if (pb_sweep_q) begin
      pb_sweep_addr_q <= pb_sweep_addr_q + 1'b1;
      if (pb_sweep_addr_q == DIW'(POOL - 1)) pb_sweep_q <= 1'b0;
    end
  end

  assign init_ok = init_done_i && !pb_sweep_q && order_swept;

  // ===========================================================================
  // Pull marks: a freed pull returns its place under the pull cap
  // ===========================================================================

  logic pb_rdata, pb_rd_q, pb_clear, freed_pull;
  logic [DIW-1:0] pb_rd_desc_q;
  logic pb_valid, pb_ready;
  logic [DIW-1:0] pb_desc;
  logic pb_we, pb_wdata;
  logic [DIW-1:0] pb_waddr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pb_rd_q      <= 1'b0;
      pb_rd_desc_q <= '0;
    end else begin
      pb_rd_q      <= freed_valid_i;
      pb_rd_desc_q <= freed_desc_i[DIW-1:0];
    end
  end

  assign freed_pull = pb_rd_q && pb_rdata;
  assign pb_clear   = freed_pull;
  assign pb_ready   = !pb_clear && !pb_sweep_q;
  assign pb_we      = pb_sweep_q || pb_clear || (pb_valid && pb_ready);
  assign pb_waddr   = pb_sweep_q ? pb_sweep_addr_q : (pb_clear ? pb_rd_desc_q : pb_desc);
  assign pb_wdata   = !pb_sweep_q && !pb_clear;

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(1)
  ) u_pull_mark (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (freed_valid_i),
      .raddr_i(freed_desc_i[DIW-1:0]),
      .rdata_o(pb_rdata),
      .we_i   (pb_we),
      .waddr_i(pb_waddr),
      .wdata_i(pb_wdata)
  );

  // ===========================================================================
  // Intake
  // ===========================================================================

  logic app_valid, app_ready, app_ordered, app_pull;
  logic [DIW-1:0] app_desc;
  logic [CIW-1:0] app_conn;
  tag_t           app_tag;
  len_t           app_len;
  logic bad_valid, bad_ready;
  ini_cpl_t bad_cpl;
  tmr_cmd_t tmr_cmd;
  logic tmr_load;
  logic [DIW-1:0] tmr_load_desc;

  hrm_init_tl_intake #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .MTU     (MTU)
  ) u_intake (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .now_i          (now),
      .init_ok_i      (init_ok),
      .push_valid_i   (push_valid_i),
      .push_ready_o   (push_ready_o),
      .push_i         (push_i),
      .pull_valid_i   (pull_valid_i),
      .pull_ready_o   (pull_ready_o),
      .pull_i         (pull_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready_o),
      .alloc_desc_i   (alloc_desc_i),
      .alloc_spare_o  (alloc_spare_o),
      .freed_pull_i   (freed_pull),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_op_o   (ctx_req_op_o),
      .ctx_req_conn_o (ctx_req_conn_o),
      .ctx_req_wdata_o(ctx_req_wdata_o),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_rsp_data_i (ctx_rsp_data_i),
      .ctx_wr_valid_o (ctx_wr_valid_o),
      .ctx_wr_conn_o  (ctx_wr_conn_o),
      .ctx_wr_data_o  (ctx_wr_data_o),
      .st_wr_valid_o  (st_wr_valid_o),
      .st_wr_ready_i  (st_wr_ready_i),
      .st_wr_desc_o   (st_wr_desc_o),
      .st_wr_data_o   (st_wr_data_o),
      .lk_wr_valid_o  (lk_wr_valid_o),
      .lk_wr_ready_i  (lk_wr_ready_i),
      .lk_wr_desc_o   (lk_wr_desc_o),
      .lk_wr_next_o   (lk_wr_next_o),
      .wake_valid_o   (wake_valid_o),
      .wake_ready_i   (wake_ready_i),
      .wake_conn_o    (wake_conn_o),
      .tmr_valid_o    (tmr_valid_o),
      .tmr_ready_i    (tmr_ready_i),
      .tmr_cmd_o      (tmr_cmd),
      .tmr_load_o     (tmr_load),
      .tmr_load_desc_o(tmr_load_desc),
      .app_valid_o    (app_valid),
      .app_ready_i    (app_ready),
      .app_desc_o     (app_desc),
      .app_conn_o     (app_conn),
      .app_ordered_o  (app_ordered),
      .app_pull_o     (app_pull),
      .app_tag_o      (app_tag),
      .app_len_o      (app_len),
      .pb_valid_o     (pb_valid),
      .pb_ready_i     (pb_ready),
      .pb_desc_o      (pb_desc),
      .bad_valid_o    (bad_valid),
      .bad_ready_i    (bad_ready),
      .bad_o          (bad_cpl)
  );

  // ===========================================================================
  // Transaction timer marks
  // ===========================================================================

  // The timer manager takes a command some cycles after its port, so an
  // expiry of the previous pull on a descriptor can arrive after the next
  // pull has armed the same timer object. Each arm flips a mark of its
  // descriptor and sends it as the generation, and an expiry with the other
  // mark is dropped as stale. An expiry waits while an arm of its descriptor
  // is pending, because the record of that pull may already be appended.
  logic [POOL-1:0] tmr_mark_q;
  logic [ DIW-1:0] tmr_desc;
  logic            tmr_gen_q;
  logic            tmr_take;

  assign tmr_desc = tmr_cmd.index[DIW-1:0];
  assign tmr_take = tmr_valid_o && tmr_ready_i;

  // The mark of an arm is read as the intake loads the command, which keeps
  // the wide mark select off the path to the timer port. The command in
  // flight can flip a mark in that cycle, so its flip is forwarded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_gen_q <= 1'b0;
    end else if (tmr_load) begin
      tmr_gen_q <= !(tmr_mark_q[tmr_load_desc] ^ (tmr_take && (tmr_desc == tmr_load_desc)));
    end
  end

  always_comb begin
    tmr_cmd_o     = tmr_cmd;
    tmr_cmd_o.gen = gen_t'(tmr_gen_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tmr_mark_q <= '0;
    end else if (tmr_take) begin
      tmr_mark_q[tmr_desc] <= tmr_gen_q;
    end
  end

  // Expiries enter a two-entry queue, so that no path runs from the expiry
  // port to a ready output or into the completion pipeline
  logic     expq_valid, expq_ready, expq_in_ready;
  tmr_exp_t expq;
  logic [1:0] unused_expq_level;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(tmr_exp_t))
  ) u_expq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (exp_valid_i && init_ok),
      .in_ready_o (expq_in_ready),
      .in_data_i  (exp_i),
      .out_valid_o(expq_valid),
      .out_ready_i(expq_ready),
      .out_data_o (expq),
      .count_o    (unused_expq_level)
  );

  logic [DIW-1:0] exp_desc;
  logic           exp_hold;
  logic           exp_live;

  assign exp_desc = expq.index[DIW-1:0];
  assign exp_hold = tmr_valid_o && (tmr_desc == exp_desc);
  assign exp_live = (expq.gen[0] == tmr_mark_q[exp_desc]);

  // ===========================================================================
  // Pull data
  // ===========================================================================

  logic pd_valid, pd_ready, pd_finish, claim_done, claim_won, stale, stale_tmo;
  logic        [DIW-1:0] pd_desc;
  logic        [CIW-1:0] pd_conn;
  cpl_status_e           pd_status;
  logic        [    7:0] pd_code;
  len_t                  pd_len;

  hrm_init_tl_pdata #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .DATA_W  (DATA_W)
  ) u_pdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_ok_i     (init_ok),
      .rx_valid_i    (rx_valid_i),
      .rx_ready_o    (rx_ready_o),
      .rx_data_i     (rx_data_i),
      .rx_keep_i     (rx_keep_i),
      .rx_last_i     (rx_last_i),
      .rx_meta_i     (rx_meta_i),
      .pdata_valid_o (pdata_valid_o),
      .pdata_ready_i (pdata_ready_i),
      .pdata_data_o  (pdata_data_o),
      .pdata_keep_o  (pdata_keep_o),
      .pdata_last_o  (pdata_last_o),
      .pdata_meta_o  (pdata_meta_o),
      .st_rd_valid_o (st_rd_valid_o),
      .st_rd_ready_i (st_rd_ready_i),
      .st_rd_desc_o  (st_rd_desc_o),
      .st_rsp_valid_i(st_rsp_valid_i),
      .st_rsp_data_i (st_rsp_data_i),
      .pd_valid_o    (pd_valid),
      .pd_ready_i    (pd_ready),
      .pd_finish_o   (pd_finish),
      .pd_desc_o     (pd_desc),
      .pd_conn_o     (pd_conn),
      .pd_status_o   (pd_status),
      .pd_code_o     (pd_code),
      .pd_len_o      (pd_len),
      .claim_done_i  (claim_done),
      .claim_won_i   (claim_won),
      .stale_o       (stale)
  );

  // ===========================================================================
  // Completion records
  // ===========================================================================

  logic evt_valid, evt_ready, tmo_valid, tmo_ready, tmo_drop;

  assign evt_valid   = evt_valid_i && init_ok;
  assign evt_ready_o = evt_ready && init_ok;
  assign tmo_valid   = expq_valid && !exp_hold && exp_live;
  assign expq_ready  = tmo_ready || tmo_drop;
  assign exp_ready_o = expq_in_ready && init_ok;

  // A drop waits a cycle when the order stage counts a stale expiry
  assign tmo_drop = expq_valid && !exp_hold && !exp_live && !stale_tmo;

  logic [DIW-1:0] rpt_desc;
  logic [CIW-1:0] rpt_conn;

  assign tmo_rpt_o = '{desc: desc_t'(rpt_desc), conn: conn_t'(rpt_conn), read_err: 1'b1};

  hrm_init_tl_order #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL)
  ) u_order (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .sweep_done_o (order_swept),
      .app_valid_i  (app_valid),
      .app_ready_o  (app_ready),
      .app_desc_i   (app_desc),
      .app_conn_i   (app_conn),
      .app_ordered_i(app_ordered),
      .app_pull_i   (app_pull),
      .app_tag_i    (app_tag),
      .app_len_i    (app_len),
      .evt_valid_i  (evt_valid),
      .evt_ready_o  (evt_ready),
      .evt_i        (evt_i),
      .tmo_valid_i  (tmo_valid),
      .tmo_ready_o  (tmo_ready),
      .tmo_desc_i   (exp_desc),
      .rpt_valid_o  (tmo_rpt_valid_o),
      .rpt_ready_i  (tmo_rpt_ready_i),
      .rpt_desc_o   (rpt_desc),
      .rpt_conn_o   (rpt_conn),
      .pd_valid_i   (pd_valid),
      .pd_ready_o   (pd_ready),
      .pd_finish_i  (pd_finish),
      .pd_desc_i    (pd_desc),
      .pd_conn_i    (pd_conn),
      .pd_status_i  (pd_status),
      .pd_code_i    (pd_code),
      .pd_len_i     (pd_len),
      .claim_done_o (claim_done),
      .claim_won_o  (claim_won),
      .bad_valid_i  (bad_valid),
      .bad_ready_o  (bad_ready),
      .bad_i        (bad_cpl),
      .cpl_valid_o  (cpl_valid_o),
      .cpl_ready_i  (cpl_ready_i),
      .cpl_o        (cpl_o),
      .ref_valid_o  (ref_valid_o),
      .ref_ready_i  (ref_ready_i),
      .ref_o        (ref_o),
      .td_valid_i   (td_valid_i),
      .td_conn_i    (td_conn_i[CIW-1:0]),
      .td_done_o    (td_done_o),
      .stale_tmo_o  (stale_tmo)
  );

  // ===========================================================================
  // Unused ports, events and statistics
  // ===========================================================================

  // The pull data PSN belongs to the target's window, so the PSN RAM has
  // nothing to compare it with
  assign psn_rd_valid_o = 1'b0;
  assign psn_rd_desc_o  = '0;

  // Pull data is data-acknowledged by the parser at admission, so no
  // acceptance leaves this layer
  assign acc_valid_o    = 1'b0;
  assign acc_o          = '0;
  assign acc_ack_req_o  = 1'b0;

  // verilator lint_off UNUSEDSIGNAL
  logic unused_psn;
  assign unused_psn  = ^{psn_rd_ready_i, psn_rsp_data_i, acc_ready_i, rx_ack_req_i};
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    stat_inc_o                = '0;
    stat_inc_o[ST_CPL_ERR]    = cpl_valid_o && cpl_ready_i && (cpl_o.status != CPL_OK);
    stat_inc_o[ST_STALE_DROP] = stale;
    stat_inc_o[ST_TMR_STALE]  = stale_tmo || tmo_drop;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_exp_kind,
              exp_valid_i |-> (exp_i.kind == TMR_TXN) && (int'(exp_i.index) < int'(POOL)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_freed_range, freed_valid_i |-> (int'(freed_desc_i) < int'(POOL)), clk_i, rst_ni)
  `HRM_ASSERT(a_no_psn_rsp, !psn_rsp_valid_i, clk_i, rst_ni)
  `HRM_ASSERT(a_ready_after_init, (rx_ready_o || evt_ready_o || exp_ready_o) |-> init_ok, clk_i,
              rst_ni)

endmodule
