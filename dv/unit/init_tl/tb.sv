// =============================================================================
// tb.sv : initiator transaction layer unit testbench
// =============================================================================

module tb;
  // The drive steps of 0.1 and 0.3 need a finer precision than Verilator's
  // default, which rounds them to zero and so onto the clock edge
  timeunit 1ns;
  timeprecision 1ps;

  import hrm_pkg::*;

  localparam int NC = 64;
  localparam int POOL = 64;
  localparam int DATA_W = 256;
  localparam int BEAT_B = DATA_W / 8;
  localparam int MTU = 9216;
  localparam int MAX_LEN = MTU - HDR_DATA_B;
  localparam int MAXT = 16384;
  localparam int TGT_DESC = 4;  // descriptors cycled by a pretend target
  localparam int WATCHDOG = 300000;
  localparam int TX_CTX_W = $bits(tx_ctx_t);

  // ===========================================================================
  // Clock, reset, time
  // ===========================================================================

  logic        clk;
  logic        rst_n;
  logic [63:0] ts;
  int          cyc;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    ts  <= ts + 64'd2;
  end

  // ===========================================================================
  // DUT and the real stores
  // ===========================================================================

  cfg_t cfg;
  logic init_done;

  logic push_valid, push_ready, pull_valid, pull_ready;
  ini_req_t push_req, pull_req;
  logic cpl_valid, cpl_ready;
  ini_cpl_t cpl;
  logic pdata_valid, pdata_ready, pdata_last;
  logic [DATA_W-1:0] pdata_data;
  logic [DATA_W/8-1:0] pdata_keep;
  ini_pdata_meta_t pdata_meta;
  logic alloc_valid, alloc_ready, freed_valid;
  desc_t alloc_desc, freed_desc;
  logic rx_valid, rx_ready, rx_last;
  logic [DATA_W-1:0]   rx_data;
  logic [DATA_W/8-1:0] rx_keep;
  rx_pkt_meta_t    rx_meta;
  logic            rx_ack_req;
  logic acc_valid, acc_ready, acc_ack_req;
  accept_t acc;
  logic evt_valid, evt_ready;
  cpl_evt_t evt;
  logic tmr_valid, tmr_ready, exp_valid, exp_ready;
  tmr_cmd_t tmr_cmd;
  tmr_exp_t exp_msg;
  logic ref_valid, ref_ready;
  ref_msg_t ref_msg;
  logic wake_valid, wake_ready;
  conn_t                 wake_conn;
  logic     [ST_NUM-1:0] stat_inc;

  // Context store, client 0 the testbench, client 1 the DUT
  logic [1:0] cs_req_valid, cs_req_ready, cs_rsp_valid, cs_wr_valid;
  ctx_op_e [1:0] cs_req_op;
  conn_t [1:0] cs_req_conn, cs_wr_conn;
  logic [1:0][TX_CTX_W-1:0] cs_req_wdata, cs_rsp_data, cs_wr_data;
  tx_ctx_t dut_req_wdata, dut_wr_data, tb_rsp_ctx;

  // Descriptor store
  logic [1:0] ds_st_wr_valid, ds_st_wr_ready;
  desc_t        [1:0] ds_st_wr_desc;
  desc_static_t [1:0] ds_st_wr_data;
  logic [3:0] ds_st_rd_valid, ds_st_rd_ready, ds_st_rsp_valid;
  desc_t        [3:0] ds_st_rd_desc;
  desc_static_t [3:0] ds_st_rsp_data;
  logic [1:0] ds_psn_rd_valid, ds_psn_rd_ready, ds_psn_rsp_valid;
  desc_t     [1:0] ds_psn_rd_desc;
  desc_psn_t [1:0] ds_psn_rsp_data;
  logic [3:0] ds_lk_wr_valid, ds_lk_wr_ready;
  desc_t [3:0] ds_lk_wr_desc, ds_lk_wr_next;
  logic [1:0] ds_lk_rd_valid, ds_lk_rd_ready, ds_lk_rsp_valid;
  desc_t [1:0] ds_lk_rd_desc, ds_lk_rsp_next;
  desc_kind_e [1:0] ds_lk_rsp_kind;
  seq_t ds_lk_rsp_rsn;
  logic time_rd_ready, time_rsp_valid;
  desc_time_t time_rsp_data;

  assign cs_req_wdata[1] = dut_req_wdata;
  assign cs_wr_data[1]   = dut_wr_data;
  assign tb_rsp_ctx      = tx_ctx_t'(cs_rsp_data[0]);

  // Reports of timed-out pulls, with their expected order
  logic     rpt_valid;
  logic     rpt_ready = 1'b0;
  tx_done_t rpt_msg;
  int       rpt_exp_desc[$];
  int       rpt_exp_conn[$];
  int       n_rpt = 0;

  // Teardown walk
  logic  td_valid = 1'b0;
  conn_t td_conn = '0;
  logic  td_done;

  hrm_init_tl #(
      .NUM_CONN(NC),
      .POOL    (POOL),
      .DATA_W  (DATA_W),
      .MTU     (MTU)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ts_i           (ts),
      .init_done_i    (init_done),
      .push_valid_i   (push_valid),
      .push_ready_o   (push_ready),
      .push_i         (push_req),
      .pull_valid_i   (pull_valid),
      .pull_ready_o   (pull_ready),
      .pull_i         (pull_req),
      .cpl_valid_o    (cpl_valid),
      .cpl_ready_i    (cpl_ready),
      .cpl_o          (cpl),
      .pdata_valid_o  (pdata_valid),
      .pdata_ready_i  (pdata_ready),
      .pdata_data_o   (pdata_data),
      .pdata_keep_o   (pdata_keep),
      .pdata_last_o   (pdata_last),
      .pdata_meta_o   (pdata_meta),
      .alloc_valid_i  (alloc_valid),
      .alloc_ready_o  (alloc_ready),
      .alloc_desc_i   (alloc_desc),
      .alloc_spare_o  (),
      .freed_valid_i  (freed_valid),
      .freed_desc_i   (freed_desc),
      .st_wr_valid_o  (ds_st_wr_valid[0]),
      .st_wr_ready_i  (ds_st_wr_ready[0]),
      .st_wr_desc_o   (ds_st_wr_desc[0]),
      .st_wr_data_o   (ds_st_wr_data[0]),
      .st_rd_valid_o  (ds_st_rd_valid[1]),
      .st_rd_ready_i  (ds_st_rd_ready[1]),
      .st_rd_desc_o   (ds_st_rd_desc[1]),
      .st_rsp_valid_i (ds_st_rsp_valid[1]),
      .st_rsp_data_i  (ds_st_rsp_data[1]),
      .psn_rd_valid_o (ds_psn_rd_valid[1]),
      .psn_rd_ready_i (ds_psn_rd_ready[1]),
      .psn_rd_desc_o  (ds_psn_rd_desc[1]),
      .psn_rsp_valid_i(ds_psn_rsp_valid[1]),
      .psn_rsp_data_i (ds_psn_rsp_data[1]),
      .lk_wr_valid_o  (ds_lk_wr_valid[0]),
      .lk_wr_ready_i  (ds_lk_wr_ready[0]),
      .lk_wr_desc_o   (ds_lk_wr_desc[0]),
      .lk_wr_next_o   (ds_lk_wr_next[0]),
      .ctx_req_valid_o(cs_req_valid[1]),
      .ctx_req_ready_i(cs_req_ready[1]),
      .ctx_req_op_o   (cs_req_op[1]),
      .ctx_req_conn_o (cs_req_conn[1]),
      .ctx_req_wdata_o(dut_req_wdata),
      .ctx_rsp_valid_i(cs_rsp_valid[1]),
      .ctx_rsp_data_i (tx_ctx_t'(cs_rsp_data[1])),
      .ctx_wr_valid_o (cs_wr_valid[1]),
      .ctx_wr_conn_o  (cs_wr_conn[1]),
      .ctx_wr_data_o  (dut_wr_data),
      .wake_valid_o   (wake_valid),
      .wake_ready_i   (wake_ready),
      .wake_conn_o    (wake_conn),
      .rx_valid_i     (rx_valid),
      .rx_ready_o     (rx_ready),
      .rx_data_i      (rx_data),
      .rx_keep_i      (rx_keep),
      .rx_last_i      (rx_last),
      .rx_meta_i      (rx_meta),
      .rx_ack_req_i   (rx_ack_req),
      .acc_valid_o    (acc_valid),
      .acc_ready_i    (acc_ready),
      .acc_o          (acc),
      .acc_ack_req_o  (acc_ack_req),
      .evt_valid_i    (evt_valid),
      .evt_ready_o    (evt_ready),
      .evt_i          (evt),
      .tmr_valid_o    (tmr_valid),
      .tmr_ready_i    (tmr_ready),
      .tmr_cmd_o      (tmr_cmd),
      .exp_valid_i    (exp_valid),
      .exp_ready_o    (exp_ready),
      .exp_i          (exp_msg),
      .tmo_rpt_valid_o(rpt_valid),
      .tmo_rpt_ready_i(rpt_ready),
      .tmo_rpt_o      (rpt_msg),
      .ref_valid_o    (ref_valid),
      .ref_ready_i    (ref_ready),
      .ref_o          (ref_msg),
      .td_valid_i     (td_valid),
      .td_conn_i      (td_conn),
      .td_done_o      (td_done),
      .stat_inc_o     (stat_inc)
  );

  hrm_ctx_store #(
      .NUM_CONN   (NC),
      .WIDTH      (TX_CTX_W),
      .NUM_CLIENTS(2)
  ) u_ctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(cs_req_valid),
      .req_ready_o(cs_req_ready),
      .req_op_i   (cs_req_op),
      .req_conn_i (cs_req_conn),
      .req_wdata_i(cs_req_wdata),
      .rsp_valid_o(cs_rsp_valid),
      .rsp_data_o (cs_rsp_data),
      .wr_valid_i (cs_wr_valid),
      .wr_conn_i  (cs_wr_conn),
      .wr_data_i  (cs_wr_data),
      .init_done_o(init_done)
  );

  assign ds_st_wr_valid[1] = 1'b0;
  assign ds_st_wr_desc[1]  = '0;
  assign ds_st_wr_data[1]  = '0;
  assign ds_st_rd_valid[3:2] = '0;
  assign ds_st_rd_desc[3:2]  = '0;
  assign ds_psn_rd_valid[0]  = 1'b0;
  assign ds_psn_rd_desc[0]   = '0;
  assign ds_lk_wr_valid[3:1] = '0;
  assign ds_lk_wr_desc[3:1]  = '0;
  assign ds_lk_wr_next[3:1]  = '0;
  assign ds_lk_rd_valid[1]   = 1'b0;
  assign ds_lk_rd_desc[1]    = '0;

  hrm_desc_store #(
      .POOL(POOL)
  ) u_desc (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .st_wr_valid_i   (ds_st_wr_valid),
      .st_wr_ready_o   (ds_st_wr_ready),
      .st_wr_desc_i    (ds_st_wr_desc),
      .st_wr_data_i    (ds_st_wr_data),
      .st_rd_valid_i   (ds_st_rd_valid),
      .st_rd_ready_o   (ds_st_rd_ready),
      .st_rd_desc_i    (ds_st_rd_desc),
      .st_rsp_valid_o  (ds_st_rsp_valid),
      .st_rsp_data_o   (ds_st_rsp_data),
      .st_rsp_conv_o   (),
      .cv_set_valid_i  ('0),
      .cv_set_desc_i   ('0),
      .cv_set_data_i   ('0),
      .filled_o        (),
      .psn_wr_valid_i  (1'b0),
      .psn_wr_desc_i   ('0),
      .psn_wr_data_i   ('0),
      .psn_rd_valid_i  (ds_psn_rd_valid),
      .psn_rd_ready_o  (ds_psn_rd_ready),
      .psn_rd_desc_i   (ds_psn_rd_desc),
      .psn_rsp_valid_o (ds_psn_rsp_valid),
      .psn_rsp_data_o  (ds_psn_rsp_data),
      .time_wr_valid_i (1'b0),
      .time_wr_desc_i  ('0),
      .time_wr_data_i  ('0),
      .time_rd_valid_i (1'b0),
      .time_rd_ready_o (time_rd_ready),
      .time_rd_desc_i  ('0),
      .time_rsp_valid_o(time_rsp_valid),
      .time_rsp_data_o (time_rsp_data),
      .lk_wr_valid_i   (ds_lk_wr_valid),
      .lk_wr_ready_o   (ds_lk_wr_ready),
      .lk_wr_desc_i    (ds_lk_wr_desc),
      .lk_wr_next_i    (ds_lk_wr_next),
      .lk_rd_valid_i   (ds_lk_rd_valid),
      .lk_rd_ready_o   (ds_lk_rd_ready),
      .lk_rd_desc_i    (ds_lk_rd_desc),
      .lk_rd_self_i    (1'b0),
      .lk_rsp_valid_o  (ds_lk_rsp_valid),
      .lk_rsp_next_o   (ds_lk_rsp_next),
      .lk_rsp_kind_o   (ds_lk_rsp_kind),
      .lk_rsp_rsn_o    (ds_lk_rsp_rsn)
  );

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  int    errors;
  string first_error;

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 20) $error("t=%0d %s", cyc, msg);
  endfunction

  // Transactions, indexed by their unique ULP tag
  typedef enum int {
    T_NONE,
    T_BAD,   // refused, completes with BAD_REQ
    T_OPEN,  // accepted, waiting for the scheduler
    T_SENT,  // taken by the scheduler
    T_DONE   // completion seen
  } t_state_e;

  t_state_e t_state[MAXT];
  int t_conn[MAXT], t_len[MAXT], t_rsn[MAXT], t_desc[MAXT];
  bit t_pull[MAXT], t_first[MAXT], t_static[MAXT], t_armed[MAXT];
  cpl_status_e t_st[MAXT];
  int t_code[MAXT], t_clen[MAXT];
  int          t_gen    [MAXT];
  logic [63:0] t_addr   [MAXT];
  int          next_tag;

  // Connections
  bit c_open[NC], c_ordered[NC];
  int c_gen[NC], c_rsn[NC];
  int open_q  [NC][$];  // good transactions not yet completed, RSN order
  int exp_push[NC][$];  // expected content of push_q
  int exp_pull[NC][$];  // expected content of pull_q
  int n_conn;

  // Descriptors as the free list and reference manager see them
  bit d_alloc[POOL], d_list[POOL], d_txn[POOL], d_tgt[POOL], d_pull[POOL];
  int d_tag[POOL];

  // Arms of each descriptor, and the generation and arm number of each
  // tag's arm, which its expiry carries
  int d_arms[POOL];
  gen_t d_arm_gen[POOL];
  gen_t t_arm_gen[MAXT];
  int t_arm_no[MAXT];
  bit exp_old;
  int free_list[$];
  int free_q[$];
  int pulls_held;
  int pending_arm[$];

  // Agent controls
  bit run_ulp, ulp_burst, sched_pause, pd_rate;
  int bad_pct, pull_pct, same_conn_pct;
  int cpl_pct, pdata_pct, acc_pct, ref_pct, tmr_pct, alloc_pct, wake_pct;
  int fate_min, fate_span;
  int accepted, acc_cycles_t0;

  // Coverage
  int cov_cap_stall, cov_ooo_held, cov_unordered_pass, cov_dup, cov_stale, cov_timeout;
  int cov_bad[4];
  int cov_blocked_wake, cov_ring_nowake, cov_cie_data, cov_stale_exp, cov_td_closed;
  int cov_old_exp;
  int cov_backlog, n_evt_taken;

  // ===========================================================================
  // Resets of the models
  // ===========================================================================

  function automatic void clear_models();
    for (int t = 0; t < MAXT; t++) begin
      t_state[t]  = T_NONE;
      t_first[t]  = 1'b0;
      t_static[t] = 1'b0;
      t_armed[t]  = 1'b0;
      t_desc[t]   = -1;
    end
    for (int c = 0; c < NC; c++) begin
      open_q[c].delete();
      exp_push[c].delete();
      exp_pull[c].delete();
      c_open[c] = 1'b0;
    end
    free_list.delete();
    free_q.delete();
    for (int d = 0; d < POOL; d++) begin
      d_alloc[d] = 1'b0;
      d_list[d]  = 1'b0;
      d_txn[d]   = 1'b0;
      d_pull[d]  = 1'b0;
      d_tag[d]   = -1;
      d_arms[d]  = 0;
      d_tgt[d]   = (d < TGT_DESC);
      if (d >= TGT_DESC) free_list.push_back(d);
    end
    pulls_held = 0;
  endfunction

  // ===========================================================================
  // ULP request streams
  // ===========================================================================

  int last_conn;

  function automatic ini_req_t make_req(bit is_pull, output int cat);
    ini_req_t r;
    int c, x;
    r         = '0;
    x         = $urandom % 100;
    c         = ((($urandom % 100) < same_conn_pct) ? last_conn : ($urandom % n_conn));
    last_conn = c;
    cat       = 0;
    r.conn    = conn_t'(c);
    r.gen     = gen_t'(c_gen[c]);
    r.tag     = tag_t'(next_tag);
    r.ulp_hdr = {$urandom, $urandom, $urandom, $urandom};
    r.addr    = {$urandom, $urandom};
    r.len     = len_t'(1 + ($urandom % (!is_pull ? 4096 : pd_rate ? BEAT_B : 300)));
    if (x < bad_pct) begin
      cat = 1 + ($urandom % 4);
      case (cat)
        1: r.gen = gen_t'(c_gen[c] + 1);
        2: r.len = len_t'(MAX_LEN + 1 + ($urandom % 100));
        3: r.conn = conn_t'(NC + ($urandom % 100));
        default: begin
          // a closed connection
          r.conn = conn_t'(n_conn + ($urandom % (NC - n_conn)));
          r.gen  = gen_t'(c_gen[int'(r.conn)]);
        end
      endcase
    end
    next_tag++;
    return r;
  endfunction

  int push_cat, pull_cat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid <= 1'b0;
      pull_valid <= 1'b0;
    end else begin
      if (push_valid && push_ready && pull_valid && pull_ready) fail("two requests in one cycle");
      if (push_valid && push_ready) begin
        take_req(push_req, 1'b0, push_cat);
        push_valid <= 1'b0;
        if (ulp_burst && run_ulp && !pd_rate) begin
          push_req   <= make_req(1'b0, push_cat);
          push_valid <= 1'b1;
        end
      end else if (!push_valid && run_ulp && !pd_rate && (($urandom % 100) < 60) &&
                   (next_tag < MAXT - 2)) begin
        push_req   <= make_req(1'b0, push_cat);
        push_valid <= 1'b1;
      end
      if (pull_valid && pull_ready) begin
        take_req(pull_req, 1'b1, pull_cat);
        pull_valid <= 1'b0;
        if (ulp_burst && run_ulp && (($urandom % 100) < pull_pct)) begin
          pull_req   <= make_req(1'b1, pull_cat);
          pull_valid <= 1'b1;
        end
      end else if (!pull_valid && run_ulp && (($urandom % 100) < pull_pct) &&
                   (next_tag < MAXT - 2)) begin
        pull_req   <= make_req(1'b1, pull_cat);
        pull_valid <= 1'b1;
      end
      if (pull_valid && !pull_ready && (pulls_held >= cap_now())) cov_cap_stall++;
    end
  end

  function automatic int cap_now();
    return (cfg.pull_cap == 0) ? POOL / 2 : int'(cfg.pull_cap);
  endfunction

  // Accepted: a refusal, or the next RSN of its connection
  function automatic void take_req(ini_req_t r, bit is_pull, int cat);
    int t, c;
    bit bad;
    t = int'(r.tag);
    c = int'(r.conn);
    accepted++;
    t_conn[t] = c;
    t_pull[t] = is_pull;
    t_len[t] = int'(r.len);
    t_addr[t] = r.addr;
    t_gen[t] = int'(r.gen);
    bad = (c >= NC) || (int'(r.len) > MAX_LEN);
    if (!bad) bad = !c_open[c] || (int'(r.gen) != c_gen[c]);
    if (bad && (cat != 0)) cov_bad[cat-1]++;
    if (bad) begin
      t_state[t] = T_BAD;
    end else begin
      t_state[t] = T_OPEN;
      t_rsn[t]   = c_rsn[c];
      c_rsn[c]   = (c_rsn[c] + 1) & 32'hFFFFFF;
      open_q[c].push_back(t);
      if (is_pull && !c_ordered[c]) exp_pull[c].push_back(t);
      else exp_push[c].push_back(t);
    end
  endfunction

  // ===========================================================================
  // Free list, references, timers
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      alloc_desc  <= '0;
      freed_valid <= 1'b0;
      freed_desc  <= '0;
      ref_ready   <= 1'b0;
      tmr_ready   <= 1'b0;
    end else begin
      // Hand out descriptors
      if (alloc_valid && alloc_ready) begin
        int d;
        d = int'(alloc_desc);
        d_alloc[d] = 1'b1;
        d_list[d] = 1'b1;
        d_txn[d] = 1'b1;
        d_pull[d] = 1'b0;
        d_tag[d] = -1;
        alloc_valid <= 1'b0;
        if ((free_list.size() > 0) && (($urandom % 100) < alloc_pct)) begin
          alloc_desc  <= desc_t'(free_list.pop_front());
          alloc_valid <= 1'b1;
        end
      end else if (!alloc_valid && (free_list.size() > 0) && (($urandom % 100) < alloc_pct)) begin
        alloc_desc  <= desc_t'(free_list.pop_front());
        alloc_valid <= 1'b1;
      end

      // REF_TXN drops
      if (ref_valid && ref_ready) begin
        int d, t;
        d = int'(ref_msg.desc);
        if ((ref_msg.kind != REF_TXN) || ref_msg.take) fail("unexpected reference message");
        if (!d_alloc[d] || !d_txn[d])
          fail($sformatf("REF_TXN drop for descriptor %0d not held", d));
        t = d_tag[d];
        // The pull cap counts a pull until the ULP has taken its record
        if ((t < 0) || (t_state[t] != T_DONE)) begin
          fail($sformatf("REF_TXN drop for descriptor %0d before its record was taken", d));
        end
        d_txn[d] = 1'b0;
        if (!d_list[d]) free_q.push_back(d);
      end

      // Frees, one a cycle; a pretend target frees its own descriptors too
      freed_valid <= 1'b0;
      if (free_q.size() > 0) begin
        int d;
        d = free_q.pop_front();
        freed_valid <= 1'b1;
        freed_desc  <= desc_t'(d);
        if (!d_tgt[d]) begin
          if (d_pull[d]) pulls_held--;
          d_alloc[d] = 1'b0;
          d_tag[d]   = -1;
          free_list.push_back(d);
        end
      end else if (dut.init_ok && (($urandom % 50) == 0)) begin
        // Nothing is freed before the pull marks are swept
        freed_valid <= 1'b1;
        freed_desc  <= desc_t'($urandom % TGT_DESC);
      end

      // Transaction timers
      if (tmr_valid && tmr_ready) begin
        int d, t;
        d = int'(tmr_cmd.index);
        t = (d < POOL) ? d_tag[d] : -1;
        if ((tmr_cmd.op != TMR_ARM) || (tmr_cmd.kind != TMR_TXN)) fail("unexpected timer command");
        if (d < POOL) begin
          d_arms[d]++;
          d_arm_gen[d] = tmr_cmd.gen;
        end
        if (!d_alloc[d]) fail($sformatf("timer for descriptor %0d not allocated", d));
        if (t >= 0) begin
          if (!t_pull[t]) fail("transaction timer for a push");
          if (t_armed[t]) fail("transaction timer armed twice");
          t_armed[t]   = 1'b1;
          t_arm_gen[t] = tmr_cmd.gen;
          t_arm_no[t]  = d_arms[d];
        end else begin
          // The static write may still be on its way
          pending_arm.push_back(d);
        end
        if (int'(tmr_cmd.expiry - ts[31:0]) > int'(cfg.txn_timeout_ns) + 4 ||
            int'(tmr_cmd.expiry - ts[31:0]) < int'(cfg.txn_timeout_ns) - 40) begin
          fail("transaction timer expiry not one timeout ahead");
        end
      end

      ref_ready <= ($urandom % 100) < ref_pct;
      tmr_ready <= ($urandom % 100) < tmr_pct;
    end
  end

  // Static writes bind descriptors to transactions
  always @(posedge clk) begin
    if (rst_n && ds_st_wr_valid[0] && ds_st_wr_ready[0]) begin
      desc_static_t s;
      int d, t;
      s = ds_st_wr_data[0];
      d = int'(ds_st_wr_desc[0]);
      t = int'(s.tag);
      if (!d_alloc[d] || (d_tag[d] >= 0))
        fail($sformatf("static write to descriptor %0d not fresh", d));
      if ((t >= MAXT) || (t_state[t] != T_OPEN) || t_static[t]) begin
        fail($sformatf("static write for tag %0d not expected", t));
      end else begin
        int c;
        c = t_conn[t];
        t_static[t] = 1'b1;
        t_desc[t]   = d;
        d_tag[d]    = t;
        d_pull[d]   = t_pull[t];
        if (t_pull[t]) begin
          pulls_held++;
          if (pulls_held > cap_now()) fail($sformatf("pull cap exceeded: %0d", pulls_held));
        end
        if (s.kind != (t_pull[t] ? DK_PULL_REQ : DK_PUSH)) fail("static kind wrong");
        if ((int'(s.conn) != c) || (int'(s.gen) != c_gen[c]) || (s.ordered != c_ordered[c])) begin
          fail("static connection fields wrong");
        end
        if (int'(s.rsn) != t_rsn[t])
          fail($sformatf("tag %0d RSN %0h, expected %0h", t, s.rsn, t_rsn[t]));
        if (t_pull[t] && ((int'(s.pull_len) != t_len[t]) || (s.len != '0)))
          fail("pull length wrong");
        if (!t_pull[t] && ((int'(s.len) != t_len[t]) || (s.addr != t_addr[t])))
          fail("push fields wrong");
        foreach (pending_arm[i]) begin
          if (pending_arm[i] == d) begin
            t_armed[t]   = 1'b1;
            t_arm_gen[t] = d_arm_gen[d];
            t_arm_no[t]  = d_arms[d];
            pending_arm.delete(i);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Scheduler and ack model, a second context-store client
  // ===========================================================================

  typedef enum int {
    S_IDLE,
    S_LOCK,
    S_RSP,
    S_QUEUE,
    S_STRD,
    S_STRSP,
    S_LKRD,
    S_LKRSP,
    S_WB,
    S_SETUP,
    S_READ,
    S_READRSP
  } s_state_e;

  s_state_e s_state;
  int s_conn, s_q, s_cur, s_limit, s_popped;
  tx_ctx_t s_ctx;
  list_t   s_list;
  int      wakes     [ $];
  bit      queued    [NC];
  int      setup_ptr;
  bit setup_go, read_go, read_done;
  tx_ctx_t read_ctx[NC];

  // Port 0 of the stores, registered
  logic p_req_valid, p_st_valid, p_lk_valid;
  ctx_op_e p_req_op;
  conn_t   p_req_conn;
  tx_ctx_t p_req_wdata;
  desc_t   p_desc;

  assign cs_req_valid[0]   = p_req_valid;
  assign cs_req_op[0]      = p_req_op;
  assign cs_req_conn[0]    = p_req_conn;
  assign cs_req_wdata[0]   = p_req_wdata;
  assign ds_st_rd_valid[0] = p_st_valid;
  assign ds_st_rd_desc[0]  = p_desc;
  assign ds_lk_rd_valid[0] = p_lk_valid;
  assign ds_lk_rd_desc[0]  = p_desc;

  function automatic tx_ctx_t setup_ctx(int c);
    tx_ctx_t m;
    m          = '0;
    m.state    = c_open[c] ? CONN_OPEN : CONN_CLOSED;
    m.gen      = gen_t'(c_gen[c]);
    m.ordered  = c_ordered[c];
    m.weight   = 4'd1;
    m.next_rsn = seq_t'(c_rsn[c]);
    m.sched    = SCH_IDLE;
    return m;
  endfunction

  function automatic list_t cur_list();
    return (s_q == 0) ? s_ctx.push_q : s_ctx.pull_q;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_state        <= S_IDLE;
      cs_wr_valid[0] <= 1'b0;
      wake_ready     <= 1'b0;
      p_req_valid    <= 1'b0;
      p_st_valid     <= 1'b0;
      p_lk_valid     <= 1'b0;
      wakes.delete();
      for (int c = 0; c < NC; c++) queued[c] = 1'b0;
    end else begin
      cs_wr_valid[0] <= 1'b0;

      // Wakes from the DUT
      if (wake_valid && wake_ready) begin
        int c;
        c = int'(wake_conn);
        if (c >= NC) fail("wake for a connection out of range");
        else if (queued[c]) fail($sformatf("second wake for connection %0d", c));
        else begin
          queued[c] = 1'b1;
          wakes.push_back(c);
        end
      end
      wake_ready <= ($urandom % 100) < wake_pct;

      case (s_state)
        S_IDLE: begin
          if (setup_go) begin
            setup_ptr = 0;
            p_req_valid <= 1'b1;
            p_req_op    <= CTX_WRITE;
            p_req_conn  <= '0;
            p_req_wdata <= setup_ctx(0);
            s_state     <= S_SETUP;
          end else if (read_go) begin
            s_conn = 0;
            p_req_valid <= 1'b1;
            p_req_op    <= CTX_READ;
            p_req_conn  <= '0;
            s_state     <= S_READ;
          end else if ((wakes.size() > 0) && !sched_pause && (($urandom % 4) == 0)) begin
            s_conn = wakes.pop_front();
            p_req_valid <= 1'b1;
            p_req_op    <= CTX_LOCK;
            p_req_conn  <= conn_t'(s_conn);
            s_state     <= S_LOCK;
          end
        end
        S_SETUP: begin
          if (cs_req_ready[0]) begin
            if (setup_ptr == NC - 1) begin
              setup_go = 1'b0;
              p_req_valid <= 1'b0;
              s_state     <= S_IDLE;
            end else begin
              setup_ptr = setup_ptr + 1;
              p_req_conn  <= conn_t'(setup_ptr);
              p_req_wdata <= setup_ctx(setup_ptr);
            end
          end
        end
        S_READ: begin
          if (cs_req_ready[0]) begin
            p_req_valid <= 1'b0;
            s_state     <= S_READRSP;
          end
        end
        S_READRSP: begin
          if (cs_rsp_valid[0]) begin
            read_ctx[s_conn] = tb_rsp_ctx;
            if (s_conn == NC - 1) begin
              read_go   = 1'b0;
              read_done = 1'b1;
              s_state <= S_IDLE;
            end else begin
              s_conn = s_conn + 1;
              p_req_valid <= 1'b1;
              p_req_conn  <= conn_t'(s_conn);
              s_state     <= S_READ;
            end
          end
        end
        S_LOCK: begin
          if (cs_req_ready[0]) begin
            p_req_valid <= 1'b0;
            s_state     <= S_RSP;
          end
        end
        S_RSP: begin
          if (cs_rsp_valid[0]) begin
            s_ctx = tb_rsp_ctx;
            if (s_ctx.sched != SCH_RING) begin
              fail($sformatf("woken connection %0d not on the ring (%s)", s_conn, s_ctx.sched.name()
                   ));
            end
            s_q      = 0;
            s_popped = 0;
            s_limit  = (($urandom % 5) == 0) ? 1 + ($urandom % 3) : 1000;
            s_state <= S_QUEUE;
          end
        end
        S_QUEUE: begin
          s_list = cur_list();
          if (!s_list.valid || (s_popped >= s_limit)) begin
            if (s_q == 0) begin
              s_q = 1;
            end else begin
              s_state <= S_WB;
            end
          end else begin
            s_cur = int'(s_list.head);
            p_st_valid <= 1'b1;
            p_desc     <= desc_t'(s_cur);
            s_state    <= S_STRD;
          end
        end
        S_STRD: begin
          if (ds_st_rd_ready[0]) begin
            p_st_valid <= 1'b0;
            s_state    <= S_STRSP;
          end
        end
        S_STRSP: begin
          if (ds_st_rsp_valid[0]) begin
            popped_one(ds_st_rsp_data[0]);
            s_list = cur_list();
            if (s_list.head == s_list.tail) begin
              s_list.valid = 1'b0;
              set_list(s_list);
              s_state <= S_QUEUE;
            end else begin
              p_lk_valid <= 1'b1;
              s_state    <= S_LKRD;
            end
          end
        end
        S_LKRD: begin
          if (ds_lk_rd_ready[0]) begin
            p_lk_valid <= 1'b0;
            s_state    <= S_LKRSP;
          end
        end
        S_LKRSP: begin
          if (ds_lk_rsp_valid[0]) begin
            int n, nt;
            n  = int'(ds_lk_rsp_next[0]);
            nt = d_tag[n];
            if ((nt < 0) || (ds_lk_rsp_kind[0] != (t_pull[nt] ? DK_PULL_REQ : DK_PUSH))) begin
              fail($sformatf("link to descriptor %0d with kind %s", n, ds_lk_rsp_kind[0].name()));
            end
            s_list = cur_list();
            s_list.head = desc_t'(n);
            set_list(s_list);
            if (s_q == 0) s_ctx.push_q_head_pull = (ds_lk_rsp_kind[0] == DK_PULL_REQ);
            s_state <= S_QUEUE;
          end
        end
        S_WB: begin
          bit more;
          more = s_ctx.push_q.valid || s_ctx.pull_q.valid;
          if (more) begin
            s_ctx.sched = SCH_RING;
            wakes.push_back(s_conn);
            cov_ring_nowake++;
          end else begin
            s_ctx.sched = (($urandom % 4) == 0) ? SCH_BLOCKED : SCH_IDLE;
            if (s_ctx.sched == SCH_BLOCKED) cov_blocked_wake++;
            queued[s_conn] = 1'b0;
          end
          cs_wr_valid[0] <= 1'b1;
          cs_wr_conn[0] <= conn_t'(s_conn);
          cs_wr_data[0] <= s_ctx;
          s_state <= S_IDLE;
        end
        default: s_state <= S_IDLE;
      endcase
    end
  end

  function automatic void set_list(list_t l);
    if (s_q == 0) s_ctx.push_q = l;
    else s_ctx.pull_q = l;
  endfunction

  // One pending request taken by the scheduler: check it and give it a fate
  function automatic void popped_one(desc_static_t s);
    int t, want, c;
    c = s_conn;
    t = d_tag[s_cur];
    s_popped++;
    if (s_q == 0) begin
      want = (exp_push[c].size() > 0) ? exp_push[c].pop_front() : -1;
      if ((s_popped == 1) && (t >= 0) && (s_ctx.push_q_head_pull != t_pull[t])) begin
        fail($sformatf("conn %0d push_q head kind flag wrong", c));
      end
    end else begin
      want = (exp_pull[c].size() > 0) ? exp_pull[c].pop_front() : -1;
    end
    if ((t < 0) || (t != want)) begin
      fail($sformatf("conn %0d queue %0d holds tag %0d, expected %0d", c, s_q, t, want));
      return;
    end
    if ((int'(s.tag) != t) || (int'(s.rsn) != t_rsn[t]))
      fail("static content of a queued descriptor");
    t_state[t] = T_SENT;
    give_fate(t);
  endfunction

  // ===========================================================================
  // Fates: completion events, timeouts and pull data
  // ===========================================================================

  typedef enum int {
    A_EVT,    // completion event from the acknowledgment processor
    A_LIST,   // window-list reference dropped
    A_EXP,    // transaction timer expiry
    A_DATA,   // pull data
    A_BOGUS,  // pull data with a handle that matches nothing
    A_LOST    // pull data for a pull lost by a reset, indexed in the lost list
  } act_e;

  typedef struct {
    int          due;
    act_e        kind;
    int          tag;
    cpl_status_e status;
    int          code;
    bit          error;
    int          rsn_skew;
    int          follow;    // fate step after this one leaves
  } act_s;

  act_s acts[$];

  function automatic void add_act(int delay, act_e k, int t, cpl_status_e st, int code, bit err,
                                  int follow);
    act_s a;
    a.due      = cyc + delay;
    a.kind     = k;
    a.tag      = t;
    a.status   = st;
    a.code     = code;
    a.error    = err;
    a.rsn_skew = 0;
    a.follow   = follow;
    acts.push_back(a);
  endfunction

  function automatic int dly();
    return fate_min + ($urandom % fate_span);
  endfunction

  // Follow-ups: 0 none, 1 duplicate event, 2 late data, 3 stale expiry,
  // 4 duplicate data, 5 drop the list reference
  function automatic void give_fate(int t);
    int x;
    x = $urandom % 100;
    if (!t_pull[t]) begin
      if (x < 70) add_act(dly(), A_EVT, t, CPL_OK, 0, 0, (($urandom % 5) == 0) ? 1 : 5);
      else if (x < 80) add_act(dly(), A_EVT, t, CPL_CIE, 1 + ($urandom % 200), 0, 5);
      else if (x < 90) add_act(dly(), A_EVT, t, CPL_HOST_ERR, 0, 0, 5);
      else add_act(dly(), A_EVT, t, CPL_CLOSED, 0, 0, 1);
    end else if (pd_rate) begin
      add_act(dly(), A_DATA, t, CPL_OK, 0, 0, 5);
    end else begin
      if (x < 50) add_act(dly(), A_DATA, t, CPL_OK, 0, 0, (($urandom % 4) == 0) ? 4 : 5);
      else if (x < 56) add_act(dly(), A_DATA, t, CPL_CIE, 1 + ($urandom % 200), 1, 5);
      else if (x < 60) add_act(dly(), A_DATA, t, CPL_REMOTE_ERR, 1 + ($urandom % 2), 1, 5);
      else if (x < 70) add_act(dly(), A_DATA, t, CPL_OK, 0, 0, 3);
      else if (x < 85) add_act(dly(), A_EXP, t, CPL_TIMEOUT, 0, 0, 2);
      else add_act(dly(), A_EVT, t, CPL_CLOSED, 0, 0, 2);
      // A pull with a wrong RSN or wrong kind never matches
      if (($urandom % 10) == 0) begin
        add_act(dly() / 2, A_BOGUS, t, CPL_OK, 0, 0, 0);
        acts[$].rsn_skew = 1;
      end
    end
  endfunction

  // An action leaving its channel; sets the expected first completion and
  // schedules the next step
  function automatic void act_left(act_s a);
    int t;
    t = a.tag;
    if ((a.kind == A_EVT) || (a.kind == A_EXP) || (a.kind == A_DATA)) begin
      if (!t_first[t] && (t_state[t] != T_DONE)) begin
        t_first[t] = 1'b1;
        t_st[t]    = a.status;
        t_code[t]  = a.code;
        // A pull reports its payload length only with CPL_OK
        t_clen[t]  = (t_pull[t] && (a.status != CPL_OK)) ? 0 : t_len[t];
        if (a.kind == A_EXP) cov_timeout++;
        // A pull that times out first is reported for its fill
        if ((a.kind == A_EXP) && t_pull[t]) begin
          rpt_exp_desc.push_back(t_desc[t]);
          rpt_exp_conn.push_back(t_conn[t]);
        end
        if ((a.kind == A_DATA) && a.error) cov_cie_data++;
      end else begin
        cov_dup++;
      end
    end
    case (a.follow)
      1: add_act(20 + ($urandom % 40), A_EVT, t, CPL_CIE, 7, 0, 5);
      2: begin
        if (t_pull[t]) add_act(30 + ($urandom % 40), A_DATA, t, CPL_OK, 0, 0, 5);
        else add_act(1, A_LIST, t, CPL_OK, 0, 0, 0);
      end
      3: begin
        // Half the descriptors are freed ahead of their stale expiry, so a
        // later pull may arm one while the expiry is still queued
        if (($urandom % 2) == 0) begin
          add_act(30 + ($urandom % 40), A_EXP, t, CPL_TIMEOUT, 0, 0, 5);
        end else begin
          add_act(30 + ($urandom % 40), A_EXP, t, CPL_TIMEOUT, 0, 0, 0);
          add_act(1, A_LIST, t, CPL_OK, 0, 0, 0);
        end
        cov_stale_exp++;
      end
      4: add_act(30 + ($urandom % 40), A_DATA, t, CPL_OK, 0, 0, 5);
      5: add_act(1, A_LIST, t, CPL_OK, 0, 0, 0);
      default: ;
    endcase
  endfunction

  // Due actions go to their channel queues
  act_s evt_q[$];
  act_s exp_q[$];
  act_s rx_q [$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = acts.size() - 1; i >= 0; i--) begin
        if (acts[i].due <= cyc) begin
          act_s a;
          a = acts[i];
          acts.delete(i);
          case (a.kind)
            A_EVT:   evt_q.push_back(a);
            A_EXP:   exp_q.push_back(a);
            A_LIST: begin
              int d;
              d = t_desc[a.tag];
              if ((d < 0) || !d_list[d]) fail("list reference dropped twice");
              else begin
                d_list[d] = 1'b0;
                if (!d_txn[d]) free_q.push_back(d);
              end
            end
            default: rx_q.push_back(a);
          endcase
        end
      end
    end
  end

  // Completion events and expiries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
      exp_valid <= 1'b0;
      exp_old   <= 1'b0;
    end else begin
      if (evt_valid && evt_ready) begin
        act_left(evt_q.pop_front());
        evt_valid <= 1'b0;
      end else if (!evt_valid && (evt_q.size() > 0)) begin
        act_s a;
        a = evt_q[0];
        evt_valid  <= 1'b1;
        evt.desc   <= desc_t'(t_desc[a.tag]);
        evt.conn   <= conn_t'(t_conn[a.tag]);
        evt.status <= a.status;
        evt.code   <= 8'(a.code);
      end
      rpt_ready <= (($urandom % 4) != 0);
      if (rpt_valid && rpt_ready) begin
        n_rpt++;
        if (rpt_exp_desc.size() == 0) begin
          fail("timeout report with none expected");
        end else begin
          if ((int'(rpt_msg.desc) != rpt_exp_desc[0]) || (int'(rpt_msg.conn) != rpt_exp_conn[0]) ||
              !rpt_msg.read_err)
            fail($sformatf("timeout report desc %0d conn %0d, expected desc %0d conn %0d",
                           rpt_msg.desc, rpt_msg.conn, rpt_exp_desc[0], rpt_exp_conn[0]));
          void'(rpt_exp_desc.pop_front());
          void'(rpt_exp_conn.pop_front());
        end
      end
      if (exp_valid && exp_ready) begin
        if (!exp_old) act_left(exp_q.pop_front());
        exp_valid <= 1'b0;
        exp_old   <= 1'b0;
      end else if (!exp_valid && (exp_q.size() > 0) && t_first[exp_q[0].tag] &&
                   (d_tag[t_desc[exp_q[0].tag]] != exp_q[0].tag)) begin
        // An expiry can still be queued when a later pull on the descriptor
        // arms it again, and the block must drop it by its mark. After a
        // second arm the mark may match again, but the timer manager would
        // have moved the entry long before.
        act_s a;
        a = exp_q.pop_front();
        act_left(a);
        if (t_armed[a.tag] && (d_arms[t_desc[a.tag]] <= t_arm_no[a.tag] + 1)) begin
          exp_valid     <= 1'b1;
          exp_old       <= 1'b1;
          exp_msg.kind  <= TMR_TXN;
          exp_msg.index <= CONN_W'(t_desc[a.tag]);
          exp_msg.gen   <= t_arm_gen[a.tag];
          cov_old_exp++;
        end
      end else if (!exp_valid && (exp_q.size() > 0)) begin
        act_s a;
        a = exp_q[0];
        if (!t_armed[a.tag]) fail($sformatf("tag %0d timed out without a timer", a.tag));
        exp_valid     <= 1'b1;
        exp_msg.kind  <= TMR_TXN;
        exp_msg.index <= CONN_W'(t_desc[a.tag]);
        exp_msg.gen   <= t_arm_gen[a.tag];
      end
    end
  end

  // ===========================================================================
  // Pull data class and the checks on payload and acceptance
  // ===========================================================================

  typedef struct {
    int conn;
    int tag;
    int psn;
    int beats;
    bit deliver;
  } pkt_s;

  pkt_s pd_exp      [$];  // packets whose payload the ULP must see
  int   acc_exp     [$];  // PSNs to be acknowledged, in order
  int   acc_conn_exp[$];
  bit   acc_req_exp [$];
  int   rx_beat;
  int   pd_last_cyc[$];  // last beats passed to the ULP in the rate case
  act_s rx_cur;
  bit   rx_busy;
  int rx_beats, rx_len;
  int psn_ctr;

  // Pulls open at a reset, with the fields their pull data echoes
  typedef struct {
    int conn;
    int gen;
    int rsn;
    int desc;
    int len;
  } lost_s;

  lost_s lost[$];
  int    n_stale_stat;  // stale pull data counted by the layer

  function automatic logic [DATA_W-1:0] beat_data(int t, int b);
    logic [DATA_W-1:0] v;
    for (int i = 0; i < DATA_W / 32; i++) v[32*i+:32] = 32'(t * 4096 + b * 16 + i);
    return v;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_busy = 1'b0;
    end else begin
      if (rx_valid && rx_ready) begin
        rx_beat++;
        if (rx_last) begin
          rx_valid <= 1'b0;
          rx_busy = 1'b0;
          act_left(rx_cur);
          // Packets back to back in the rate case
          if (pd_rate && (rx_q.size() > 0)) start_pkt(rx_q.pop_front());
        end else begin
          rx_valid <= ($urandom % 4) != 0;
          rx_data  <= beat_data(rx_cur.tag, rx_beat);
          rx_keep  <= (rx_beat == rx_beats - 1) ? keep_last(rx_len) : '1;
          rx_last  <= (rx_beat == rx_beats - 1);
        end
      end else if (rx_busy && !rx_valid) begin
        rx_valid <= 1'b1;
      end else if (!rx_busy && (rx_q.size() > 0)) begin
        start_pkt(rx_q.pop_front());
      end
    end
  end

  function automatic logic [DATA_W/8-1:0] keep_last(int len);
    int r;
    r = len % BEAT_B;
    if (len == 0) return '0;
    if (r == 0) return '1;
    return (DATA_W / 8)'((1 << r) - 1);
  endfunction

  // First beat: the winner is known here, since nothing else for this
  // transaction is in flight
  function automatic void start_pkt(act_s a);
    rx_pkt_meta_t m;
    pkt_s p;
    int t, d;
    bit win;
    if (a.kind == A_LOST) begin
      start_lost(a);
      return;
    end
    t = a.tag;
    d = t_desc[t];
    rx_cur = a;
    rx_busy = 1'b1;
    rx_beat = 0;
    rx_len = a.error ? 0 : t_len[t];
    rx_beats = (rx_len + BEAT_B - 1) / BEAT_B;
    if (rx_beats == 0) rx_beats = 1;
    m          = '0;
    m.conn     = conn_t'(t_conn[t]);
    m.pkt_type = PKT_PULL_DATA;
    m.psn      = seq_t'(psn_ctr);
    m.rsn      = seq_t'(t_rsn[t] + a.rsn_skew);
    m.gen      = gen_t'(t_gen[t]);
    m.handle   = 32'(d);
    m.len      = len_t'(rx_len);
    m.error    = a.error;
    m.kind     = (a.error && (a.status == CPL_CIE)) ? 8'h02 : 8'h00;
    m.code     = 8'(a.code);
    if ((a.kind == A_BOGUS) && ((d < 0) || (d_tag[d] != t))) begin
      m.handle = 32'(POOL + ($urandom % 1000));
    end else if (a.kind == A_BOGUS) begin
      case ($urandom % 3)
        0: m.handle = 32'(POOL + ($urandom % 1000));
        1: m.rsn = seq_t'(t_rsn[t] + 1);
        default: m.conn = conn_t'((t_conn[t] + 1) % NC);
      endcase
    end
    psn_ctr = (psn_ctr + 1) & 32'hFFFFFF;
    win = (a.kind != A_BOGUS) && !t_first[t] && (t_state[t] != T_DONE);
    if (!win) cov_stale++;
    if (a.kind == A_BOGUS) rx_cur.kind = A_BOGUS;
    p.conn    = t_conn[t];
    p.tag     = t;
    p.psn     = int'(m.psn);
    p.beats   = rx_beats;
    p.deliver = win && !a.error && (rx_len != 0);
    if (p.deliver) pd_exp.push_back(p);
    rx_meta  <= m;
    rx_ack_req <= (($urandom % 4) == 0);
    rx_data  <= beat_data(t, 0);
    rx_keep  <= (rx_beats == 1) ? keep_last(rx_len) : '1;
    rx_last  <= (rx_beats == 1);
    rx_valid <= 1'b1;
  endfunction

  // Pull data for a pull lost by a reset: its descriptor's static fields
  // still match, but no payload, completion or reference may follow
  function automatic void start_lost(act_s a);
    rx_pkt_meta_t m;
    lost_s l;
    l        = lost[a.tag];
    rx_cur   = a;
    rx_busy  = 1'b1;
    rx_beat  = 0;
    rx_len   = l.len;
    rx_beats = (rx_len + BEAT_B - 1) / BEAT_B;
    if (rx_beats == 0) rx_beats = 1;
    m          = '0;
    m.conn     = conn_t'(l.conn);
    m.pkt_type = PKT_PULL_DATA;
    m.psn      = seq_t'(psn_ctr);
    m.rsn      = seq_t'(l.rsn);
    m.gen      = gen_t'(l.gen);
    m.handle   = 32'(l.desc);
    m.len      = len_t'(rx_len);
    psn_ctr    = (psn_ctr + 1) & 32'hFFFFFF;
    cov_stale++;
    rx_meta    <= m;
    rx_ack_req <= 1'b0;
    rx_data    <= beat_data(a.tag, 0);
    rx_keep    <= (rx_beats == 1) ? keep_last(rx_len) : '1;
    rx_last    <= (rx_beats == 1);
    rx_valid   <= 1'b1;
  endfunction

  int pd_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pdata_ready <= 1'b0;
      acc_ready   <= 1'b0;
      pd_beat = 0;
    end else begin
      if (pdata_valid && pdata_ready) begin
        if (pd_exp.size() == 0) begin
          fail("pull payload nobody expects");
        end else begin
          pkt_s p;
          p = pd_exp[0];
          if ((int'(pdata_meta.conn) != p.conn) || (int'(pdata_meta.tag) != p.tag)) begin
            fail($sformatf(
                 "payload meta conn %0d tag %0d, expected %0d/%0d",
                 pdata_meta.conn,
                 pdata_meta.tag,
                 p.conn,
                 p.tag
                 ));
          end
          if (pdata_data != beat_data(p.tag, pd_beat)) fail("payload beat corrupted");
          if (pdata_last != (pd_beat == p.beats - 1)) fail("payload last flag misplaced");
          pd_beat++;
          if (pdata_last) begin
            if (pd_rate) pd_last_cyc.push_back(cyc);
            pd_beat = 0;
            void'(pd_exp.pop_front());
          end
        end
      end
      // Pull data is acknowledged at admission, never by this layer
      if (acc_valid) fail("acceptance of pull data");
      pdata_ready <= ($urandom % 100) < pdata_pct;
      acc_ready   <= ($urandom % 100) < acc_pct;
    end
  end

  // ===========================================================================
  // Completions
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_ready <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) check_cpl();
      cpl_ready <= ($urandom % 100) < cpl_pct;
    end
  end

  task automatic check_cpl();
    int t, c;
    t = int'(cpl.tag);
    if ((t >= MAXT) || (t_state[t] == T_NONE) || (t_state[t] == T_DONE)) begin
      fail($sformatf("completion for tag %0d unexpected or repeated", t));
      return;
    end
    c = t_conn[t];
    if ((int'(cpl.conn) != c) || (cpl.is_pull != t_pull[t])) fail("completion conn or kind wrong");
    if (t_state[t] == T_BAD) begin
      if ((cpl.status != CPL_BAD_REQ) || (int'(cpl.len) != (t_pull[t] ? 0 : t_len[t]))) begin
        fail($sformatf("tag %0d refused with %s", t, cpl.status.name()));
      end
    end else begin
      if (!t_first[t]) begin
        fail($sformatf("tag %0d completed with %s before any event", t, cpl.status.name()));
      end else if ((cpl.status != t_st[t]) || (int'(cpl.code) != t_code[t]) ||
                   (int'(cpl.len) != t_clen[t])) begin
        fail($sformatf(
             "tag %0d completed %s/%0d/%0d, expected %s/%0d/%0d",
             t,
             cpl.status.name(),
             cpl.code,
             cpl.len,
             t_st[t].name(),
             t_code[t],
             t_clen[t]
             ));
      end
      // Ordered connections release in RSN order; unordered ones at once
      if ((open_q[c].size() == 0) || (c_ordered[c] && (open_q[c][0] != t))) begin
        fail($sformatf("conn %0d tag %0d out of RSN order", c, t));
      end
      for (int i = 0; i < open_q[c].size(); i++) begin
        if (open_q[c][i] == t) begin
          if (i > 0) cov_unordered_pass++;
          open_q[c].delete(i);
          break;
        end
      end
      if (c_ordered[c]) begin
        for (int i = 1; i < open_q[c].size(); i++) begin
          if (t_first[open_q[c][i]]) begin
            cov_ooo_held++;
            break;
          end
        end
      end
    end
    t_state[t] = T_DONE;
  endtask

  // Nothing is taken before init after any reset
  always @(posedge clk) begin
    if (rst_n && !dut.init_ok && (push_ready || pull_ready || alloc_ready || rx_ready ||
                                  evt_ready || exp_ready)) begin
      fail("transfer before init");
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // With keep set, generations and next RSNs stay, as in a SETUP that
  // resumes the peer's state
  task automatic configure(int n, int ordered_pct, bit keep = 1'b0);
    n_conn = n;
    for (int c = 0; c < NC; c++) begin
      c_open[c]    = (c < n);
      c_ordered[c] = ($urandom % 100) < ordered_pct;
      if (!keep) begin
        c_gen[c] = $urandom % 256;
        c_rsn[c] = 32'hFFFFFF - ($urandom % 20);
      end
    end
    setup_go = 1'b1;
    while (setup_go) @(posedge clk);
  endtask

  task automatic drain(string name);
    int t0;
    bit busy;
    run_ulp = 1'b0;
    t0 = cyc;
    do begin
      wait_cycles(100);
      busy = push_valid || pull_valid || (acts.size() > 0) || (evt_q.size() > 0) ||
             (exp_q.size() > 0) || (rx_q.size() > 0) || rx_busy || (wakes.size() > 0);
      for (int t = 0; t < next_tag; t++) begin
        if ((t_state[t] != T_NONE) && (t_state[t] != T_DONE)) busy = 1'b1;
      end
    end while (busy && (cyc - t0 < 40000));
    if (busy) begin
      int shown;
      shown = 0;
      for (int t = 0; t < next_tag; t++) begin
        if ((t_state[t] != T_NONE) && (t_state[t] != T_DONE) && (shown < 8)) begin
          $display("  tag %0d conn %0d pull %0b state %s first %0b desc %0d", t, t_conn[t],
                   t_pull[t], t_state[t].name(), t_first[t], t_desc[t]);
          shown++;
        end
      end
      fail($sformatf("%s: transactions did not complete", name));
    end
    wait_cycles(50);
    // Every descriptor back, apart from those the DUT holds in prefetch
    for (int d = TGT_DESC; d < POOL; d++) begin
      if (d_alloc[d] && (d_tag[d] >= 0)) fail($sformatf("%s: descriptor %0d never freed", name, d));
    end
    if (pulls_held != 0) fail($sformatf("%s: %0d pulls still held", name, pulls_held));
    if (pd_exp.size() != 0 || acc_exp.size() != 0)
      fail($sformatf("%s: payload or acceptance missing", name));
    if (rpt_exp_desc.size() != 0) fail($sformatf("%s: timeout reports missing", name));
    // Next RSN in the store agrees with the model
    read_done = 1'b0;
    read_go   = 1'b1;
    while (!read_done) @(posedge clk);
    for (int c = 0; c < n_conn; c++) begin
      if (int'(read_ctx[c].next_rsn) != c_rsn[c]) fail($sformatf("%s: conn %0d next RSN", name, c));
      if (read_ctx[c].push_q.valid || read_ctx[c].pull_q.valid)
        fail($sformatf("%s: conn %0d queue left", name, c));
    end
    $display("%s: drained at cycle %0d, %0d requests", name, cyc, accepted);
  endtask

  // Requests offered before setup are refused; wait for them
  task automatic quiesce();
    bit busy;
    int t0;
    t0 = cyc;
    do begin
      wait_cycles(10);
      busy = push_valid || pull_valid;
      for (int t = 0; t < next_tag; t++) begin
        if ((t_state[t] != T_NONE) && (t_state[t] != T_DONE)) busy = 1'b1;
      end
    end while (busy && (cyc - t0 < 2000));
    if (busy) fail("requests before setup were not refused");
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(3);
    clear_models();
    acts.delete();
    evt_q.delete();
    exp_q.delete();
    rpt_exp_desc.delete();
    rpt_exp_conn.delete();
    rx_q.delete();
    pd_exp.delete();
    acc_exp.delete();
    acc_conn_exp.delete();
    acc_req_exp.delete();
    pending_arm.delete();
    setup_go = 1'b0;
    read_go  = 1'b0;
    #0.3;
    rst_n = 1'b1;
  endtask

  // Pulls sent or queued and not yet completed, taken before a reset
  function automatic void keep_lost();
    lost.delete();
    for (int t = 0; t < next_tag; t++) begin
      if (t_pull[t] && !t_first[t] && (t_desc[t] >= 0) &&
          ((t_state[t] == T_OPEN) || (t_state[t] == T_SENT))) begin
        lost_s l;
        l.conn = t_conn[t];
        l.gen  = t_gen[t];
        l.rsn  = t_rsn[t];
        l.desc = t_desc[t];
        l.len  = t_len[t];
        lost.push_back(l);
      end
    end
  endfunction

  // Directed: pull data for every lost pull, twice, after the connections
  // are set up again with their old generations
  task automatic lost_case();
    int n0, t0;
    if (lost.size() == 0) begin
      fail("reset: no pull open at the reset");
      return;
    end
    n0 = n_stale_stat;
    for (int r = 0; r < 2; r++) begin
      foreach (lost[i]) begin
        act_s a;
        a.due      = cyc;
        a.kind     = A_LOST;
        a.tag      = i;
        a.status   = CPL_OK;
        a.code     = 0;
        a.error    = 1'b0;
        a.rsn_skew = 0;
        a.follow   = 0;
        rx_q.push_back(a);
      end
    end
    t0 = cyc;
    while (((rx_q.size() > 0) || rx_busy) && (cyc - t0 < 5000)) @(posedge clk);
    wait_cycles(200);
    if (n_stale_stat - n0 != 2 * lost.size()) begin
      fail($sformatf("reset: %0d of %0d lost-pull packets counted stale", n_stale_stat - n0,
                     2 * lost.size()));
    end
    $display("reset: %0d packets for %0d lost pulls discarded", n_stale_stat - n0, lost.size());
  endtask

  // Directed: ordered connection, completions given newest first
  task automatic ordered_case();
    int tags[$];
    int c;
    c = 0;
    while (!c_ordered[c]) c++;
    if (c >= n_conn) return;
    same_conn_pct = 100;
    last_conn     = c;
    bad_pct       = 0;
    pull_pct      = 0;
    fate_min      = 400;
    fate_span     = 1;
    run_ulp       = 1'b1;
    wait_cycles(20);
    run_ulp = 1'b0;
    wait_cycles(100);
    // Completion events for this connection, newest RSN first
    for (int i = acts.size() - 1; i >= 0; i--) begin
      if ((acts[i].kind == A_EVT) && (t_conn[acts[i].tag] == c)) begin
        acts[i].due = cyc + 10 + 5 * (acts.size() - i);
      end
    end
  endtask

  // Directed: teardown of a connection with transactions open, some still
  // queued and some sent with their fates far off; every one of them
  // completes with CPL_CLOSED and the later fates are stale
  int td_done_cnt;
  int td_closed[$];
  int td_chk_conn = -1;

  // A teardown ends only once the ULP has taken the CPL_CLOSED records of
  // its walk. On an ordered connection a record behind a pull whose payload
  // is still passing leaves after that pull, and is not waited for.
  always @(posedge clk) begin
    if (td_done) begin
      td_done_cnt++;
      if (td_chk_conn >= 0) begin
        foreach (td_closed[i]) begin
          int  t;
          bit  held;
          t    = td_closed[i];
          held = 1'b0;
          if (t_state[t] == T_DONE) continue;
          if (c_ordered[td_chk_conn]) begin
            for (int u = 0; u < next_tag; u++) begin
              if ((t_conn[u] == td_chk_conn) && t_first[u] && (t_state[u] != T_DONE) &&
                  !(u inside {td_closed}) && (t_rsn[u] < t_rsn[t]))
                held = 1'b1;
            end
          end
          if (!held) fail($sformatf("teardown ended before the CPL_CLOSED record of tag %0d was taken", t));
        end
        td_chk_conn = -1;
      end
    end
  end

  task automatic teardown_case();
    int t0, n0, n_closed, c, best, cnt, cpl_pct0;
    same_conn_pct = 70;
    bad_pct       = 0;
    pull_pct      = 50;
    fate_min      = 3000;
    fate_span     = 1;
    run_ulp       = 1'b1;
    wait_cycles(300);
    run_ulp = 1'b0;
    wait_cycles(300);
    // The connection with the most open transactions
    c    = 0;
    best = -1;
    for (int k = 0; k < n_conn; k++) begin
      cnt = 0;
      for (int t = 0; t < next_tag; t++) begin
        if ((t_conn[t] == k) && ((t_state[t] == T_OPEN) || (t_state[t] == T_SENT))) cnt++;
      end
      if (cnt > best) begin
        best = cnt;
        c    = k;
      end
    end
    n_closed = 0;
    td_closed.delete();
    for (int t = 0; t < next_tag; t++) begin
      if ((t_conn[t] == c) && ((t_state[t] == T_OPEN) || (t_state[t] == T_SENT)) && !t_first[t])
      begin
        t_first[t] = 1'b1;
        t_st[t]    = CPL_CLOSED;
        t_code[t]  = 0;
        t_clen[t]  = t_pull[t] ? 0 : t_len[t];
        td_closed.push_back(t);
        n_closed++;
      end
    end
    if (n_closed == 0) begin
      fail("teardown: nothing open");
    end
    // The ULP takes no record for a while after the command
    n0          = td_done_cnt;
    cpl_pct0    = cpl_pct;
    cpl_pct     = 0;
    td_chk_conn = c;
    @(negedge clk);
    td_conn  = conn_t'(c);
    td_valid = 1'b1;
    @(negedge clk);
    td_valid = 1'b0;
    t0 = cyc;
    while ((td_done_cnt == n0) && (cyc - t0 < 400)) @(posedge clk);
    cpl_pct = cpl_pct0;
    while ((td_done_cnt == n0) && (cyc - t0 < 3000)) @(posedge clk);
    if (td_done_cnt != n0 + 1) fail("teardown: walk never finished");
    cov_td_closed += n_closed;
    fate_min      = 5;
    fate_span     = 300;
    same_conn_pct = 30;
    bad_pct       = 10;
  endtask

  // Directed: the ULP takes no record for a while. The intake still takes
  // requests and every completion event due still enters, because untaken
  // records wait in the backlog and hold only their descriptors.
  task automatic held_case();
    int n0, e0;
    same_conn_pct = 30;
    bad_pct       = 0;
    pull_pct      = 0;
    fate_min      = 5;
    fate_span     = 50;
    cpl_pct       = 0;
    n0            = accepted;
    e0            = n_evt_taken;
    run_ulp       = 1'b1;
    wait_cycles(3000);
    run_ulp = 1'b0;
    wait_cycles(500);
    $display("held records: %0d requests and %0d events taken, %0d events waiting, %0d free descriptors",
             accepted - n0, n_evt_taken - e0, evt_q.size() + int'(evt_valid), free_list.size());
    if (evt_valid || (evt_q.size() != 0)) begin
      fail($sformatf("held records: %0d completion events wait while the ULP takes no record",
                     evt_q.size() + int'(evt_valid)));
    end else if (n_evt_taken - e0 < POOL / 2) begin
      fail($sformatf("held records: %0d events taken, the case proves nothing", n_evt_taken - e0));
    end
    cpl_pct = 70;
    fate_span = 300;
    bad_pct = 10;
    pull_pct = 50;
  endtask

  // REG_CTRL.enable at 0 holds both request streams' ready low
  task automatic enable_case();
    int t0, shown;
    cfg.enable = 1'b0;
    run_ulp    = 1'b1;
    shown      = 0;
    t0         = cyc;
    while (cyc - t0 < 300) begin
      @(posedge clk);
      if (push_valid && pull_valid) shown++;
      if (push_ready || pull_ready) fail("a request was taken with REG_CTRL.enable 0");
    end
    if (shown == 0) fail("enable: no push and pull presented while disabled");
    cfg.enable = 1'b1;
  endtask

  // Intake rate with every port ready and descriptors free
  task automatic rate_case(int same, string name);
    int n0, t0, n;
    real rate;
    same_conn_pct = same;
    bad_pct = 0;
    pull_pct = 50;
    fate_min = 2;
    fate_span = 20;
    cpl_pct = 100;
    pdata_pct = 100;
    acc_pct = 100;
    ref_pct = 100;
    tmr_pct = 100;
    alloc_pct = 100;
    wake_pct = 100;
    sched_pause = 1'b1;
    wait_cycles(20);
    n = free_list.size() - 8;
    ulp_burst = 1'b1;
    run_ulp = 1'b1;
    n0 = accepted;
    t0 = cyc;
    while ((accepted - n0 < n) && (cyc - t0 < 1000)) @(posedge clk);
    rate = real'(accepted - n0) / real'(cyc - t0);
    run_ulp = 1'b0;
    ulp_burst = 1'b0;
    $display("%s: %0d requests in %0d cycles, %0.3f per cycle", name, accepted - n0, cyc - t0,
             rate);
    if (rate < 0.5) fail($sformatf("%s: intake below one request every two cycles", name));
    sched_pause = 1'b0;
    drain(name);
  endtask

  // Pull data rate: one-beat packets back to back on many connections,
  // every port ready
  task automatic pdata_rate_case();
    int n0, n, t0;
    real rate;
    same_conn_pct = 0;
    bad_pct = 0;
    pull_pct = 100;
    fate_min = 100000;
    fate_span = 1;
    cpl_pct = 100;
    pdata_pct = 100;
    acc_pct = 100;
    ref_pct = 100;
    tmr_pct = 100;
    alloc_pct = 100;
    wake_pct = 100;
    pd_rate = 1'b1;
    pd_last_cyc.delete();
    cfg.pull_cap = 13'd48;
    n = cap_now() - 4;
    n0 = accepted;
    t0 = cyc;
    ulp_burst = 1'b1;
    run_ulp = 1'b1;
    while ((accepted - n0 < n) && (cyc - t0 < 2000)) @(posedge clk);
    run_ulp = 1'b0;
    ulp_burst = 1'b0;
    // Every pull sent, then all their data at once
    t0 = cyc;
    wait_cycles(4);
    n = accepted - n0;
    while ((acts.size() < n) && (cyc - t0 < 2000)) @(posedge clk);
    foreach (acts[i]) if (acts[i].kind == A_DATA) acts[i].due = cyc + 2;
    t0 = cyc;
    while ((pd_last_cyc.size() < n) && (cyc - t0 < 2000)) @(posedge clk);
    if (pd_last_cyc.size() < n) begin
      fail($sformatf("pull data rate: %0d of %0d packets taken", pd_last_cyc.size(), n));
    end else begin
      rate = real'(n - 1) / real'(pd_last_cyc[n-1] - pd_last_cyc[0]);
      $display("pull data rate: %0d one-beat packets in %0d cycles, %0.3f per cycle", n,
               pd_last_cyc[n-1] - pd_last_cyc[0], rate);
      if (rate < 0.5) fail("pull data below one packet every two cycles");
    end
    pd_rate = 1'b0;
    cfg.pull_cap = '0;
    fate_min = 5;
    fate_span = 300;
    // A pull still offered when the burst stopped gets its data now
    wait_cycles(200);
    foreach (acts[i]) if (acts[i].due > cyc + 1000) acts[i].due = cyc + 2;
    drain("pull data rate");
  endtask

  initial begin
    cfg           = CFG_DEFAULT;
    errors        = 0;
    cyc           = 0;
    ts            = 64'h0000_0000_FFFF_F000;
    rst_n         = 1'b0;
    run_ulp       = 1'b0;
    ulp_burst     = 1'b0;
    sched_pause   = 1'b0;
    pd_rate       = 1'b0;
    next_tag      = 0;
    psn_ctr       = 0;
    accepted      = 0;
    setup_go      = 0;
    read_go       = 0;
    bad_pct       = 10;
    pull_pct      = 50;
    same_conn_pct = 30;
    cpl_pct       = 70;
    pdata_pct     = 70;
    acc_pct       = 70;
    ref_pct       = 70;
    tmr_pct       = 70;
    alloc_pct     = 70;
    wake_pct      = 70;
    fate_min      = 5;
    fate_span     = 300;
    n_conn        = 1;
    cfg.pull_cap  = 13'd6;
    clear_models();
    wait_cycles(3);
    #0.3;
    rst_n = 1'b1;

    // First cycle after reset: a request waits for init
    @(negedge clk);
    run_ulp = 1'b1;
    wait_cycles(2);
    run_ulp = 1'b0;
    while (!dut.init_ok) @(posedge clk);
    quiesce();

    // 1: ordered completion order with events newest first
    configure(8, 100);
    ordered_case();
    wait_cycles(600);
    fate_min = 5;
    fate_span = 300;
    same_conn_pct = 30;
    bad_pct = 10;
    pull_pct = 50;
    drain("ordered");

    // Teardown of an ordered and of an unordered connection
    configure(8, 100);
    teardown_case();
    drain("teardown ordered");
    configure(8, 0);
    teardown_case();
    drain("teardown unordered");

    configure(8, 0);
    enable_case();
    drain("enable");

    configure(8, 50);
    held_case();
    drain("held records");

    // 2: random traffic with a small pull cap, a reset in the middle
    configure(16, 50);
    run_ulp = 1'b1;
    wait_cycles(4000);
    $display("mid-traffic reset at cycle %0d", cyc);
    do_reset();
    @(negedge clk);
    run_ulp = 1'b1;
    while (!dut.init_ok) @(posedge clk);
    run_ulp = 1'b0;
    quiesce();
    configure(16, 50);
    run_ulp = 1'b1;
    wait_cycles(20000);
    drain("random");

    // 3: default pull cap and intake rate, one connection and many
    cfg.pull_cap = '0;
    configure(60, 50);
    rate_case(100, "rate one connection");
    rate_case(0, "rate many connections");
    configure(60, 0);
    pdata_rate_case();

    // 4: a reset with pulls open, then their pull data once the connections
    // are set up again with the same generations
    same_conn_pct = 30;
    bad_pct       = 10;
    pull_pct      = 50;
    cpl_pct       = 70;
    pdata_pct     = 70;
    alloc_pct     = 70;
    wake_pct      = 70;
    configure(16, 50);
    run_ulp = 1'b1;
    wait_cycles(3000);
    run_ulp = 1'b0;
    $display("reset with pulls open at cycle %0d", cyc);
    keep_lost();
    do_reset();
    while (!dut.init_ok) @(posedge clk);
    configure(16, 50, 1'b1);
    lost_case();
    run_ulp = 1'b1;
    wait_cycles(5000);
    drain("after reset");

    $display("cover: cap stalls %0d, held out of order %0d, unordered passing %0d, duplicates %0d",
             cov_cap_stall, cov_ooo_held, cov_unordered_pass, cov_dup);
    $display(
        "cover: stale %0d, timeouts %0d, stale expiries %0d, error data %0d, bad %0d/%0d/%0d/%0d",
        cov_stale, cov_timeout, cov_stale_exp, cov_cie_data, cov_bad[0], cov_bad[1], cov_bad[2],
        cov_bad[3]);
    $display("cover: blocked then woken %0d, left on ring %0d, closed by teardown %0d, timeout reports %0d",
             cov_blocked_wake, cov_ring_nowake, cov_td_closed, n_rpt);
    $display("cover: expiries presented after their descriptor's reuse %0d, backlog peak %0d", cov_old_exp,
             cov_backlog);
    if ((cov_cap_stall == 0) || (cov_ooo_held == 0) || (cov_unordered_pass == 0) || (cov_dup == 0) ||
        (cov_stale == 0) || (cov_timeout == 0) || (cov_cie_data == 0) || (cov_bad[0] == 0) ||
        (cov_bad[1] == 0) || (cov_bad[2] == 0) || (cov_bad[3] == 0) || (cov_td_closed == 0) ||
        (n_rpt == 0) || (cov_old_exp == 0) || (cov_backlog == 0)) begin
      fail("a scenario was not reached");
    end
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1);
    end
    $finish;
  end

  always @(posedge clk) if (rst_n && stat_inc[ST_STALE_DROP]) n_stale_stat++;

  // Records held back behind a full output queue, and events taken
  always @(posedge clk) begin
    if (rst_n && (int'(dut.u_order.u_backlog.count_q) > cov_backlog)) cov_backlog = int'(dut.u_order.u_backlog.count_q);
    if (rst_n && evt_valid && evt_ready) n_evt_taken++;
  end

  // Watchdog
  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog at cycle %0d", cyc);
    $fatal(1);
  end

endmodule
