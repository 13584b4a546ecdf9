// =============================================================================
// tb.sv : transmit scheduler unit testbench
// =============================================================================

module tb;
  // The drive steps of 0.1 and 0.3 need a finer precision than Verilator's
  // default, which rounds them to zero and so onto the clock edge
  timeunit 1ns;
  timeprecision 1ps;

  import hrm_pkg::*;

  localparam int NC = 64;
  localparam int POOL = 1024;
  localparam int WATCHDOG = 400000;
  localparam int SLOT_NS = 64;  // pacer slot of the design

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
  // DUT
  // ===========================================================================

  cfg_t cfg;
  logic init_done;
  logic [2:0] wake_valid, wake_ready;
  conn_t [2:0] wake_conn;
  logic retx_valid, retx_ready;
  retx_req_t retx;
  logic rue_valid, rue_ready;
  rue_result_t rue;
  logic setup_valid, setup_ready;
  rue_result_t setup;
  logic ctx_req_valid, ctx_req_ready, ctx_rsp_valid, ctx_wr_valid;
  ctx_op_e ctx_req_op;
  conn_t ctx_req_conn, ctx_wr_conn;
  tx_ctx_t ctx_req_wdata, ctx_rsp_data, ctx_wr_data;
  logic lk_rd_valid, lk_rd_ready, lk_rd_self, lk_rsp_valid;
  desc_t lk_rd_desc, lk_rsp_next;
  desc_kind_e lk_rsp_kind;
  seq_t lk_rsp_rsn;
  logic lk_wr_valid, lk_wr_ready;
  desc_t lk_wr_desc, lk_wr_next;
  logic      psn_wr_valid;
  logic      conv_valid;
  desc_t     conv_desc;
  desc_conv_t conv;
  logic [1023:0] acked_tb;
  desc_t     psn_wr_desc;
  desc_psn_t psn_wr_data;
  logic ref_valid, ref_ready;
  ref_msg_t ref_msg;
  logic cmd_valid, cmd_ready;
  tx_cmd_t              cmd;

  // Retransmission timer arms: an armed connection holds a packet in flight
  // and the command carries its generation. The time is the probe's when
  // REG_TLP is set and shorter than REG_RTO_MIN capped at REG_RTO_MAX, and
  // the write-back that follows carries the same tlp_armed. The end of a
  // resend walk arms the current RTO, REG_RTO_MIN shifted by the backoff and
  // capped, and clears tlp_armed, unless the walk ended with a kept packet.
  logic     tmr_valid, tmr_ready;
  tmr_cmd_t tmr_cmd;
  int       n_arm, n_arm_probe, n_arm_walk;
  bit       arm_wait[NC];
  bit       arm_probe[NC];
  bit       walk_armed[NC];
  bit       rs_on[NC];

  always @(posedge clk) begin
    if (!rst_n) begin
      tmr_ready <= 1'b0;
      arm_wait  <= '{default: 1'b0};
    end else begin
      tmr_ready <= ($urandom_range(0, 99) < 70);
      if (tmr_valid && tmr_ready) begin
        tx_ctx_t m;
        longint rto, dur, left;
        bit probe;
        rto   = (cfg.rto_min_ns > cfg.rto_max_ns) ? cfg.rto_max_ns : cfg.rto_min_ns;
        probe = (cfg.tlp_ns != 0) && (cfg.tlp_ns < rto);
        dur   = probe ? cfg.tlp_ns : rto;
        left  = longint'(time_t'(tmr_cmd.expiry - ts[31:0]));
        m = u_ctx.mem[int'(tmr_cmd.index)];
        if ((int'(tmr_cmd.index) < NC) && rs_on[int'(tmr_cmd.index)]) begin
          longint shifted;
          shifted = longint'(cfg.rto_min_ns) << m.rto_backoff;
          probe = 1'b0;
          dur   = (shifted > longint'(cfg.rto_max_ns)) ? cfg.rto_max_ns : shifted;
          walk_armed[int'(tmr_cmd.index)] = 1'b1;
          n_arm_walk++;
        end
        n_arm++;
        if (probe) n_arm_probe++;
        if ((tmr_cmd.op != TMR_ARM) || (tmr_cmd.kind != TMR_RETX) || (int'(tmr_cmd.index) >= NC) ||
            (tmr_cmd.gen != m.gen) || (left > dur) || (left < dur - 400))
          fail($sformatf("retransmission timer command %p, %0d ns left, %0d expected", tmr_cmd,
                         left, dur));
        if (int'(tmr_cmd.index) < NC) begin
          arm_wait[int'(tmr_cmd.index)]  <= 1'b1;
          arm_probe[int'(tmr_cmd.index)] <= probe;
        end
      end
      if (ctx_wr_valid && arm_wait[int'(ctx_wr_conn)]) begin
        arm_wait[int'(ctx_wr_conn)] <= 1'b0;
        if (ctx_wr_data.tlp_armed != arm_probe[int'(ctx_wr_conn)]) begin
          fail($sformatf("conn %0d written back with tlp_armed %0b after its arm", ctx_wr_conn,
                         ctx_wr_data.tlp_armed));
        end
      end
    end
  end
  logic                 label_wr_valid;
  conn_t                label_wr_conn;
  flow_label_t          label_wr_data;

  hrm_tx_sched #(
      .NUM_CONN(NC),
      .POOL    (POOL)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ts_i           (ts),
      .init_done_i    (init_done),
      .wake_valid_i   (wake_valid),
      .wake_ready_o   (wake_ready),
      .wake_conn_i    (wake_conn),
      .rs_wake_valid_i(1'b0),
      .rs_wake_ready_o(),
      .rs_wake_conn_i ('0),
      .acked_i        (acked_tb),
      .retx_valid_i   (retx_valid),
      .retx_ready_o   (retx_ready),
      .retx_i         (retx),
      .rue_valid_i    (rue_valid),
      .rue_ready_o    (rue_ready),
      .rue_i          (rue),
      .setup_valid_i  (setup_valid),
      .setup_ready_o  (setup_ready),
      .setup_i        (setup),
      .ctx_req_valid_o(ctx_req_valid),
      .ctx_req_ready_i(ctx_req_ready),
      .ctx_req_op_o   (ctx_req_op),
      .ctx_req_conn_o (ctx_req_conn),
      .ctx_req_wdata_o(ctx_req_wdata),
      .ctx_rsp_valid_i(ctx_rsp_valid),
      .ctx_rsp_data_i (ctx_rsp_data),
      .ctx_wr_valid_o (ctx_wr_valid),
      .ctx_wr_conn_o  (ctx_wr_conn),
      .ctx_wr_data_o  (ctx_wr_data),
      .lk_rd_valid_o  (lk_rd_valid),
      .lk_rd_ready_i  (lk_rd_ready),
      .lk_rd_desc_o   (lk_rd_desc),
      .lk_rd_self_o   (lk_rd_self),
      .lk_rsp_valid_i (lk_rsp_valid),
      .lk_rsp_next_i  (lk_rsp_next),
      .lk_rsp_kind_i  (lk_rsp_kind),
      .lk_rsp_rsn_i   (lk_rsp_rsn),
      .lk_wr_valid_o  (lk_wr_valid),
      .lk_wr_ready_i  (lk_wr_ready),
      .lk_wr_desc_o   (lk_wr_desc),
      .lk_wr_next_o   (lk_wr_next),
      .psn_wr_valid_o (psn_wr_valid),
      .psn_wr_desc_o  (psn_wr_desc),
      .psn_wr_data_o  (psn_wr_data),
      .conv_valid_o   (conv_valid),
      .conv_desc_o    (conv_desc),
      .conv_o         (conv),
      .tmr_valid_o    (tmr_valid),
      .tmr_ready_i    (tmr_ready),
      .tmr_cmd_o      (tmr_cmd),
      .ref_valid_o    (ref_valid),
      .ref_ready_i    (ref_ready),
      .ref_o          (ref_msg),
      .cmd_valid_o    (cmd_valid),
      .cmd_ready_i    (cmd_ready),
      .cmd_o          (cmd),
      .cmd_queued_o    (),
      .label_wr_valid_o(label_wr_valid),
      .label_wr_conn_o (label_wr_conn),
      .label_wr_data_o (label_wr_data)
  );

  // Response data is unknown outside a response, so a read of it shows up
  logic [$bits(tx_ctx_t)-1:0] ctx_rsp_bits;
  assign ctx_rsp_data = ctx_rsp_valid ? tx_ctx_t'(ctx_rsp_bits) : 'x;

  tb_ctx_store_model #(
      .NUM_CONN   (NC),
      .WIDTH      ($bits(tx_ctx_t)),
      .CLIENTS    (1),
      .LAT_MIN    (2),
      .LAT_MAX    (4),
      .READY_PCT  (80),
      .STALL_PCT  (10),
      .INIT_CYCLES(40),
      .LOG        (1'b0)
  ) u_ctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(ctx_req_valid),
      .req_ready_o(ctx_req_ready),
      .req_op_i   (ctx_req_op),
      .req_conn_i (ctx_req_conn),
      .req_wdata_i(ctx_req_wdata),
      .rsp_valid_o(ctx_rsp_valid),
      .rsp_data_o (ctx_rsp_bits),
      .wr_valid_i (ctx_wr_valid),
      .wr_conn_i  (ctx_wr_conn),
      .wr_data_i  (ctx_wr_data),
      .init_done_o(init_done)
  );

  // ===========================================================================
  // Test state
  // ===========================================================================

  int errors;
  string first_error;

  function automatic void fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 20) $error("t=%0d %s", cyc, msg);
  endfunction

  // Per-connection configuration
  bit c_active [NC];
  bit c_ordered[NC];
  int c_dwin[NC], c_rwin[NC], c_weight[NC];
  wire_cid_t c_rcid[NC];
  int c_cwnd[NC], c_cwnd_prev[NC], c_cwnd_t[NC];
  int c_gap[NC];
  flow_label_t c_fl[NC], c_fl_prev[NC];
  int c_rue_t[NC];

  // Model of the pending queues and of what has left, per connection
  int pdq    [NC] [$];
  int pushq  [NC] [$];
  bit pushk  [NC] [$];  // a pull on an ordered connection's push queue
  int pullq  [NC] [$];
  // Outstanding lists, next PSN and base of each window
  int wout   [NC] [NUM_WIN] [$];
  int exp_psn[NC] [NUM_WIN];
  int una_w  [NC] [NUM_WIN];
  int sent_cnt[NC];
  int pkt_cnt[NC];
  longint last_send_ts[NC];
  int pace_min[NC], pace_max[NC], pace_n[NC];
  int         free_pool[   $];

  // Descriptor store model
  int         link_m   [POOL];
  desc_kind_e kind_m   [POOL];
  desc_psn_t  psn_m    [POOL];
  bit         psn_set  [POOL];
  int         send_refs[POOL];
  int         rsn_m    [POOL];
  int         next_rsn_m[NC];
  int         n_self_rd;

  // Agent controls
  bit run_produce, run_ack, run_rue, run_retx, ack_all, fair_mode;
  int prod_pct, ack_pct, rue_pct, retx_pct, cmd_pct, lk_pct, ref_pct;
  int prod_kinds;  // bit 0 push, 1 pull, 2 pull data
  int fill_lo, fill_hi;
  int      hold_max;
  int      ack_delay;
  int      cwnd_policy;  // 0 fixed, 1 random changes
  int      measure;
  int      n_active;

  // Wakes
  int      wq                                        [3] [$];
  int      wakes_sent;

  // Retransmissions
  tx_cmd_t retx_exp                                  [$];
  int      retx_wait_cnt;
  int retx_sent, retx_seen;

  // Coverage of interesting events
  int cov_blocked, cov_pacer, cov_req_closed_data, cov_ack_req, cov_lock_wait;
  int cov_pdata_past_push, cov_walks, cov_stale_walk, cov_behind_walk, cov_merged;
  int cov_kept_walk[2];
  int cov_parked;
  int cov_rate_requeue, cov_rate_wake;

  function automatic int cwnd_lim(int c, int cw);
    int pk;
    pk = cw >> 10;
    if (pk == 0) pk = 1;
    if (pk > c_dwin[c]) pk = c_dwin[c];
    return pk;
  endfunction

  function automatic int seqdiff(int a, int b);
    return (a - b) & 32'hFFFFFF;
  endfunction

  // ===========================================================================
  // Model reset
  // ===========================================================================

  function automatic void clear_models();
    for (int c = 0; c < NC; c++) begin
      pdq[c].delete();
      pushq[c].delete();
      pushk[c].delete();
      pullq[c].delete();
      for (int w = 0; w < NUM_WIN; w++) wout[c][w].delete();
      c_active[c]     = 1'b0;
      sent_cnt[c]     = 0;
      pkt_cnt[c]      = 0;
      last_send_ts[c] = -1;
      pace_min[c]     = 1 << 30;
      pace_max[c]     = 0;
      pace_n[c]       = 0;
      c_rue_t[c]      = -1000;
    end
    free_pool.delete();
    for (int d = 0; d < POOL; d++) begin
      free_pool.push_back(d);
      psn_set[d]   = 1'b0;
      send_refs[d] = 0;
    end
    for (int i = 0; i < 3; i++) wq[i].delete();
    retx_exp.delete();
    retx_wait_cnt = 0;
  endfunction

  // ===========================================================================
  // Descriptor store and reference sink
  // ===========================================================================

  typedef struct {
    int         t;
    int         next;
    desc_kind_e kind;
    int         rsn;
  } lk_rsp_s;

  lk_rsp_s lk_rsps[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_rsps.delete();
      lk_rd_ready  <= 1'b0;
      lk_wr_ready  <= 1'b0;
      ref_ready    <= 1'b0;
      lk_rsp_valid <= 1'b0;
      lk_rsp_next  <= '0;
      lk_rsp_kind  <= DK_PUSH;
      lk_rsp_rsn   <= '0;
    end else begin
      if (lk_rd_valid && lk_rd_ready) begin
        lk_rsp_s r;
        int d;
        d      = int'(lk_rd_desc);
        r.t    = cyc + ($urandom % 2);
        r.next = link_m[d];
        r.kind = lk_rd_self ? kind_m[d] : kind_m[link_m[d]];
        r.rsn  = lk_rd_self ? rsn_m[d] : rsn_m[link_m[d]];
        if (lk_rd_self) n_self_rd++;
        if ((lk_rsps.size() > 0) && (r.t <= lk_rsps[$].t)) r.t = lk_rsps[$].t + 1;
        lk_rsps.push_back(r);
      end
      if (lk_wr_valid && lk_wr_ready) begin
        link_m[int'(lk_wr_desc)] = int'(lk_wr_next);
      end
      if (psn_wr_valid) begin
        psn_m[int'(psn_wr_desc)]   = psn_wr_data;
        psn_set[int'(psn_wr_desc)] = 1'b1;
      end
      if (ref_valid && ref_ready) begin
        if ((ref_msg.kind != REF_SEND) || !ref_msg.take) begin
          fail($sformatf("unexpected reference message %p", ref_msg));
        end
        send_refs[int'(ref_msg.desc)]++;
      end
      if ((lk_rsps.size() > 0) && (lk_rsps[0].t == cyc)) begin
        lk_rsp_s r;
        r = lk_rsps.pop_front();
        lk_rsp_valid <= 1'b1;
        lk_rsp_next  <= desc_t'(r.next);
        lk_rsp_kind  <= r.kind;
        lk_rsp_rsn   <= seq_t'(r.rsn);
      end else begin
        lk_rsp_valid <= 1'b0;
      end
      lk_rd_ready <= ($urandom % 100) < lk_pct;
      lk_wr_ready <= ($urandom % 100) < lk_pct;
      ref_ready   <= ($urandom % 100) < ref_pct;
    end
  end

  // ===========================================================================
  // Producer: appends work under a testbench lock, wakes idle connections
  // ===========================================================================

  int hold_until[NC];

  function automatic int pending(int c);
    return pdq[c].size() + pushq[c].size() + pullq[c].size();
  endfunction

  function automatic list_t append(list_t l, int d);
    list_t n;
    n = l;
    if (l.valid) begin
      link_m[int'(l.tail)] = d;
      n.tail = desc_t'(d);
    end else begin
      n.valid = 1'b1;
      n.head  = desc_t'(d);
      n.tail  = desc_t'(d);
    end
    return n;
  endfunction

  function automatic void wake_if_idle(int c, int port);
    tx_ctx_t m;
    m = u_ctx.mem[c];
    if ((m.sched == SCH_IDLE) || (m.sched == SCH_BLOCKED)) begin
      m.sched = SCH_RING;
      u_ctx.bd_write(c, m);
      wq[port].push_back(c);
      wakes_sent++;
    end
  endfunction

  function automatic void produce_one(int c);
    int n, k, d, port;
    tx_ctx_t m;
    m = u_ctx.mem[c];
    n = 1 + ($urandom % 3);
    port = 0;
    for (int i = 0; i < n; i++) begin
      if (free_pool.size() == 0) break;
      do k = $urandom % 3; while (((prod_kinds >> k) & 1) == 0);
      d = free_pool.pop_front();
      psn_set[d] = 1'b0;
      if (k == 2) begin
        kind_m[d] = DK_PULL_DATA;
        m.pdata_q = append(m.pdata_q, d);
        pdq[c].push_back(d);
        port = 1;
      end else if ((k == 0) || c_ordered[c]) begin
        kind_m[d] = (k == 0) ? DK_PUSH : DK_PULL_REQ;
        rsn_m[d] = next_rsn_m[c];
        next_rsn_m[c] = (next_rsn_m[c] + 1) & 32'hFFFFFF;
        if (!m.push_q.valid) m.push_q_head_pull = (k == 1);
        m.push_q = append(m.push_q, d);
        pushq[c].push_back(d);
        pushk[c].push_back(k == 1);
      end else begin
        kind_m[d] = DK_PULL_REQ;
        rsn_m[d] = next_rsn_m[c];
        next_rsn_m[c] = (next_rsn_m[c] + 1) & 32'hFFFFFF;
        m.pull_q = append(m.pull_q, d);
        pullq[c].push_back(d);
      end
    end
    u_ctx.bd_write(c, m);
    wake_if_idle(c, port);
  endfunction

  always @(posedge clk) begin
    if (rst_n && init_done && run_produce && (($urandom % 100) < prod_pct)) begin
      int c;
      c = $urandom % n_active;
      if (c_active[c] && (pending(c) < fill_lo) && u_ctx.tb_lock(c)) begin
        while ((pending(c) < fill_hi) && (free_pool.size() > 0)) produce_one(c);
        hold_until[c] = cyc + ($urandom % (hold_max + 1));
      end
    end
  end

  // ===========================================================================
  // Acknowledgments: release from the window lists, wake blocked connections
  // ===========================================================================

  function automatic list_t pop_out(list_t l);
    list_t n;
    n = l;
    if (l.head == l.tail) n.valid = 1'b0;
    else n.head = desc_t'(link_m[int'(l.head)]);
    return n;
  endfunction

  function automatic int outstanding(int c);
    return wout[c][WIN_DATA].size() + wout[c][WIN_REQ].size() + wout[c][WIN_PDATA].size();
  endfunction

  function automatic void ack_conn(int c);
    int k, d, acked;
    tx_ctx_t m;
    m = u_ctx.mem[c];
    acked = 0;
    for (int w = 0; w < NUM_WIN; w++) begin
      // Everything the store shows sent must have left already or be queued
      if (seqdiff(int'(m.win[w].next), int'(m.win[w].una)) < wout[c][w].size()) begin
        fail($sformatf("conn %0d window %0d list shorter than the packets seen", c, w));
      end
      k = ack_all ? wout[c][w].size() : $urandom % (wout[c][w].size() + 1);
      for (int i = 0; i < k; i++) begin
        if (!m.win[w].out.valid) begin
          fail($sformatf("conn %0d window %0d list empty with packets outstanding", c, w));
          break;
        end
        d = int'(m.win[w].out.head);
        m.win[w].out = pop_out(m.win[w].out);
        if (d != wout[c][w][0])
          fail($sformatf("conn %0d window %0d head %0d, expected %0d", c, w, d, wout[c][w][0]));
        void'(wout[c][w].pop_front());
        m.win[w].una = m.win[w].una + 1'b1;
        una_w[c][w] = int'(m.win[w].una);
        free_pool.push_back(d);
        acked++;
      end
      // The base passing the Karn mark lapses it
      if (m.win[w].retx_valid && seq_lt(m.win[w].retx_hi, m.win[w].una)) begin
        m.win[w].retx_valid = 1'b0;
      end
    end
    if ((acked > 0) && (m.sched == SCH_BLOCKED)) begin
      m.sched = SCH_RING;
      wq[2].push_back(c);
      wakes_sent++;
    end
    u_ctx.bd_write(c, m);
  endfunction

  int ack_ptr;
  int sent_t  [NC][$];  // cycle each outstanding data packet left

  always @(posedge clk) begin
    if (rst_n && init_done && run_ack && (($urandom % 100) < ack_pct)) begin
      int c;
      c = fair_mode ? ack_ptr : ($urandom % n_active);
      ack_ptr = (ack_ptr + 1) % n_active;
      if (c_active[c] && (outstanding(c) > 0) &&
          ((wout[c][WIN_DATA].size() == 0) || (cyc - sent_t[c][0] >= ack_delay)) &&
          u_ctx.tb_lock(c)) begin
        ack_conn(c);
        while (sent_t[c].size() > wout[c][WIN_DATA].size()) void'(sent_t[c].pop_front());
        hold_until[c] = cyc + ($urandom % (hold_max + 1));
      end
    end
  end

  // Testbench locks end after their hold
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NC; c++) begin
        if (u_ctx.tb_held.exists(c) && (cyc >= hold_until[c])) u_ctx.tb_unlock(c);
      end
    end
  end

  // ===========================================================================
  // Wake, rate-update, setup and retransmission drivers
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_valid <= '0;
      wake_conn  <= '0;
    end else begin
      for (int i = 0; i < 3; i++) begin
        if (wake_valid[i] && wake_ready[i]) begin
          void'(wq[i].pop_front());
          wake_valid[i] <= 1'b0;
        end else if (!wake_valid[i] && (wq[i].size() > 0) && (($urandom % 4) != 0)) begin
          wake_valid[i] <= 1'b1;
          wake_conn[i]  <= conn_t'(wq[i][0]);
        end
      end
    end
  end

  int rue_conn_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rue_valid <= 1'b0;
      rue       <= '0;
    end else begin
      if (rue_valid && rue_ready) begin
        int c;
        c              = int'(rue.conn);
        // A pick may still send under any window set in the last 200 cycles
        if ((cyc - c_cwnd_t[c] >= 200) || (c_cwnd[c] > c_cwnd_prev[c])) c_cwnd_prev[c] = c_cwnd[c];
        c_cwnd[c]      = int'(rue.cwnd);
        c_cwnd_t[c]    = cyc;
        c_gap[c]       = int'(rue.pace_gap_ns);
        c_fl_prev[c]   = c_fl[c];
        c_fl[c]        = rue.flow_label;
        c_rue_t[c]     = cyc;
        rue_valid <= 1'b0;
      end else if (!rue_valid && run_rue && init_done && (($urandom % 1000) < rue_pct)) begin
        int c;
        c = $urandom % NC;
        if (c_active[c] && (c_gap[c] == 0)) begin
          rue_valid       <= 1'b1;
          rue.conn        <= conn_t'(c);
          rue.cwnd        <= 22'((1 + ($urandom % (2 * c_dwin[c]))) << 9);
          rue.pace_gap_ns <= '0;
          rue.flow_label  <= ($urandom % 4 == 0) ? flow_label_t'($urandom) : c_fl[c];
          rue.repath      <= 1'b0;
        end
      end
    end
  end

  // Retransmissions, with a check that they overtake new picks. They are
  // made for connections set up and pass through unchanged.
  int retx_pick;
  always @(posedge clk) retx_pick = $urandom % NC;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retx_valid <= 1'b0;
      retx       <= '0;
    end else begin
      if (retx_valid && retx_ready) begin
        retx_exp.push_back(retx);
        retx_sent++;
        retx_valid <= 1'b0;
        retx_wait_cnt = 0;
      end else if (!retx_valid && run_retx && (($urandom % 1000) < retx_pct) &&
                   c_active[retx_pick]) begin
        tx_cmd_t r;
        r            = '0;
        r.desc       = desc_t'($urandom % POOL);
        r.conn       = conn_t'(retx_pick);
        r.pkt_type   = PKT_RESYNC;
        r.psn        = seq_t'($urandom);
        r.retx       = 1'b1;
        r.flow_label = flow_label_t'($urandom);
        retx_valid <= 1'b1;
        retx       <= r;
      end
    end
  end

  task automatic do_setup(int c);
    setup.conn        = conn_t'(c);
    setup.cwnd        = 22'(c_cwnd[c]);
    setup.pace_gap_ns = c_gap[c];
    setup.flow_label  = c_fl[c];
    setup.repath      = 1'b0;
    setup_valid       = 1'b1;
    do @(posedge clk); while (!setup_ready);
    #0.1;
    setup_valid = 1'b0;
  endtask

  // ===========================================================================
  // Command monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n && cmd_valid && cmd_ready) begin
      if (cmd.retx && (cmd.pkt_type != PKT_RESYNC)) begin
        check_resend();
      end else if (cmd.retx) begin
        tx_cmd_t e;
        retx_seen++;
        if (retx_exp.size() == 0) begin
          fail("retransmission from nowhere");
        end else begin
          e = retx_exp.pop_front();
          if (e != cmd) fail($sformatf("retransmission %p, expected %p", cmd, e));
        end
      end else begin
        check_cmd();
      end
    end
    // A waiting retransmission overtakes all but what the output queue holds
    if (rst_n && retx_valid && cmd_valid && cmd_ready && (cmd.pkt_type != PKT_RESYNC)) begin
      retx_wait_cnt++;
      if (retx_wait_cnt > 3) fail("new packets keep leaving ahead of a retransmission");
    end
  end

  // Every label the parameter RAM takes is copied out in the same cycle
  int n_label;

  always @(posedge clk) begin
    if (rst_n) begin
      bit          sf, rf;
      conn_t       wc;
      flow_label_t wl;
      sf = setup_valid && setup_ready;
      rf = rue_valid && rue_ready;
      wc = sf ? setup.conn : rue.conn;
      wl = sf ? setup.flow_label : rue.flow_label;
      if (label_wr_valid != (sf || rf)) fail("label copy out of step with the parameter RAM");
      if (label_wr_valid && ((label_wr_conn != wc) || (label_wr_data != wl))) begin
        fail($sformatf("label copy conn %0d label %h, expected %0d %h", label_wr_conn,
                       label_wr_data, wc, wl));
      end
      if (label_wr_valid) n_label++;
    end
  end

  task automatic check_cmd();
    int c, d, win_lim, cw;
    bit found, is_req;
    desc_kind_e k;
    win_e w;
    c = int'(cmd.conn);
    d = int'(cmd.desc);
    found = 1'b0;
    k = DK_PUSH;
    if (c >= NC || !c_active[c]) begin
      fail($sformatf("packet for inactive connection %0d", c));
      return;
    end
    if ((pdq[c].size() > 0) && (pdq[c][0] == d)) begin
      void'(pdq[c].pop_front());
      k = DK_PULL_DATA;
      found = 1'b1;
    end else if ((pushq[c].size() > 0) && (pushq[c][0] == d)) begin
      void'(pushq[c].pop_front());
      k = pushk[c].pop_front() ? DK_PULL_REQ : DK_PUSH;
      found = 1'b1;
    end else if ((pullq[c].size() > 0) && (pullq[c][0] == d)) begin
      void'(pullq[c].pop_front());
      k = DK_PULL_REQ;
      found = 1'b1;
    end
    if (!found) begin
      fail($sformatf("conn %0d sent descriptor %0d that heads no pending queue", c, d));
      return;
    end

    // Type and window follow the kind: pull data has a window of its own
    w = (k == DK_PULL_REQ) ? WIN_REQ : (k == DK_PULL_DATA) ? WIN_PDATA : WIN_DATA;
    is_req = (w == WIN_REQ);
    case (k)
      DK_PUSH:     if (cmd.pkt_type != PKT_PUSH_DATA) fail("push sent with wrong type");
      DK_PULL_REQ: if (cmd.pkt_type != PKT_PULL_REQ) fail("pull sent with wrong type");
      default:     if (cmd.pkt_type != PKT_PULL_DATA) fail("pull data sent with wrong type");
    endcase
    if (cmd.window != w) fail($sformatf("packet of kind %s in window %0d", k.name(), cmd.window));
    if (cmd.retx) fail("first transmission flagged as sent again");

    // PSN order and the PSN RAM
    if (int'(cmd.psn) != exp_psn[c][w]) begin
      fail($sformatf("conn %0d window %0d PSN %0h, expected %0h", c, w, cmd.psn, exp_psn[c][w]));
    end
    exp_psn[c][w] = (exp_psn[c][w] + 1) & 32'hFFFFFF;
    if (!psn_set[d] || (psn_m[d].psn != cmd.psn) || (psn_m[d].window != cmd.window)) begin
      fail($sformatf("PSN RAM of descriptor %0d not written before its packet", d));
    end
    if (send_refs[d] == 0) begin
      fail($sformatf("descriptor %0d sent without its send reference", d));
    end else begin
      send_refs[d]--;
    end

    // Windows are never exceeded, and cwnd bounds each data window alone
    if (is_req) begin
      win_lim = c_rwin[c];
    end else begin
      cw = c_cwnd[c];
      if ((cyc - c_cwnd_t[c] < 200) && (c_cwnd_prev[c] > cw)) cw = c_cwnd_prev[c];
      win_lim = cwnd_lim(c, cw);
    end
    if (seqdiff(int'(cmd.psn), una_w[c][w]) >= win_lim) begin
      fail($sformatf("conn %0d window %0d PSN %0h beyond its limit (una %0h limit %0d)", c, w,
                     cmd.psn, una_w[c][w], win_lim));
    end
    if (!is_req && (seqdiff(exp_psn[c][WIN_REQ], una_w[c][WIN_REQ]) >= c_rwin[c]))
      cov_req_closed_data++;
    if ((w == WIN_PDATA) && (seqdiff(exp_psn[c][WIN_DATA], una_w[c][WIN_DATA]) >= cwnd_lim(
            c, c_cwnd[c]
        )))
      cov_pdata_past_push++;

    // Header fields
    if (cmd.remote_cid != c_rcid[c]) fail("wrong remote connection ID");
    if (cmd.ordered != c_ordered[c]) fail("wrong ordered flag");
    if (cmd.ack_req) cov_ack_req++;

    // Bookkeeping
    wout[c][w].push_back(d);
    if (w == WIN_DATA) sent_t[c].push_back(cyc);
    sent_cnt[c]++;
    if (measure != 0) pkt_cnt[c]++;
    if (!is_req) pace_note(c);
  endtask

  // Pacing spaces every data packet, new or sent again
  function automatic void pace_note(int c);
    if (c_gap[c] != 0) begin
      if (last_send_ts[c] >= 0) begin
        int sp;
        sp = int'(ts - last_send_ts[c]);
        if (sp < pace_min[c]) pace_min[c] = sp;
        if (sp > pace_max[c]) pace_max[c] = sp;
        pace_n[c]++;
      end
      last_send_ts[c] = ts;
    end
  endfunction

  // ===========================================================================
  // Resend walks: the model keeps the list a walk started from
  // ===========================================================================

  win_e rs_w   [NC];
  int   rs_list[NC] [$];
  win_e rs_wl  [NC] [$];  // window and PSN of each entry, in sending order
  int   rs_pl  [NC] [$];
  int   rs_psn0[NC];
  int   rs_seen[NC];
  int   rs_cut [NC];  // entries before a cursor the testbench released, or -1

  // Descriptors a walk after NACK_UNSYNC must mark as fills, and the marks
  // seen. A mark comes before the command of its send.
  bit fill_exp [int];
  int fill_seen[int];
  int cov_fills;

  always @(posedge clk) begin
    if (rst_n && conv_valid) begin
      if (!fill_exp.exists(int'(conv_desc))) begin
        fail($sformatf("descriptor %0d marked as a fill", conv_desc));
      end else begin
        fill_seen[int'(conv_desc)]++;
        cov_fills++;
      end
      if (conv != '{fill: 1'b1, host_err: 1'b0}) fail($sformatf("conversion %p from a walk", conv));
    end
  end

  task automatic check_resend();
    int c, d, i;
    c = int'(cmd.conn);
    d = int'(cmd.desc);
    if (fill_exp.exists(d) && (fill_seen[d] == 0)) begin
      fail($sformatf("descriptor %0d sent before its fill mark", d));
    end
    if ((c >= NC) || !rs_on[c]) begin
      fail($sformatf("resend on conn %0d with no walk", c));
      return;
    end
    i = rs_seen[c];
    if (i >= rs_list[c].size()) begin
      fail($sformatf("conn %0d resend past the list tail", c));
      return;
    end
    if ((rs_cut[c] >= 0) && (i >= rs_cut[c])) begin
      fail($sformatf("conn %0d resend of entry %0d after its cursor was released", c, i));
    end
    if ((d != rs_list[c][i]) || (int'(cmd.psn) != rs_pl[c][i]) || (cmd.window != rs_wl[c][i]) ||
        !cmd.ack_req) begin
      fail($sformatf("conn %0d resend %0d: desc %0d PSN %0h window %0d ack_req %0b, expected %0d %0h %0d 1",
                     c, i, d, cmd.psn, cmd.window, cmd.ack_req, rs_list[c][i], rs_pl[c][i],
                     rs_wl[c][i]));
    end
    case (rs_wl[c][i])
      WIN_DATA: if (cmd.pkt_type != PKT_PUSH_DATA) fail("push resent with wrong type");
      WIN_REQ:  if (cmd.pkt_type != PKT_PULL_REQ) fail("pull resent with wrong type");
      default:  if (cmd.pkt_type != PKT_PULL_DATA) fail("pull data resent with wrong type");
    endcase
    if ((psn_m[d].psn != cmd.psn) || (psn_m[d].window != cmd.window)) begin
      fail($sformatf("PSN RAM of resent descriptor %0d changed", d));
    end
    if (send_refs[d] == 0) fail($sformatf("descriptor %0d resent without its send reference", d));
    else send_refs[d]--;
    if (cmd.remote_cid != c_rcid[c]) fail("wrong remote connection ID on a resend");
    if (rs_wl[c][i] != WIN_REQ) pace_note(c);
    rs_seen[c]++;
  endtask

  // ===========================================================================
  // Rate-update results met during a pick, and wakes of marked connections
  // ===========================================================================

  // A pick that would park its connection requeues it when a result came
  // during the pick, and the wake path moves a blocked connection to the ring
  for (genvar p = 0; p < 16; p++) begin : g_rate_cov
    always @(posedge clk) begin
      if (rst_n && dut.g_pick[p].u_pick.wr_valid_o && dut.g_pick[p].u_pick.wr_ready_i &&
          dut.g_pick[p].u_pick.rate_new_q && !dut.g_pick[p].u_pick.yield_q &&
          !dut.g_pick[p].u_pick.rs_pick_q && !dut.g_pick[p].u_pick.any_cand &&
          !dut.g_pick[p].u_pick.u_end.rs_other && dut.g_pick[p].u_pick.u_ctx.open_q &&
          !(dut.g_pick[p].u_pick.u_ctx.paced_q && dut.g_pick[p].u_pick.sent_data_q) &&
          !dut.g_pick[p].u_pick.data_held && dut.g_pick[p].u_pick.u_end.more_work) begin
        cov_rate_requeue++;
        if (ctx_wr_data.sched != SCH_RING) begin
          fail($sformatf("pick %0d parked its connection in %s after a rate result", p,
                         ctx_wr_data.sched.name()));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.u_rue.wr_valid_o && dut.u_rue.wr_ready_i && dut.u_rue.wake) cov_rate_wake++;
  end

  // ===========================================================================
  // Scheduler state checks on the store's LOCK hook
  // ===========================================================================

  always @(negedge clk) begin
    if (rst_n && u_ctx.lock_granted) begin
      int c;
      tx_ctx_t m;
      c = u_ctx.last_lock_conn;
      m = u_ctx.last_lock_data;
      cov_lock_wait = u_ctx.waits;
      // The rate-update path locks a blocked connection to wake it, and its
      // queue of four can hold a result back for a few hundred cycles
      if ((m.sched != SCH_RING) && (m.sched != SCH_PACER) && (cyc - c_rue_t[c] > 300)) begin
        fail($sformatf("conn %0d locked by the scheduler in state %s", c, m.sched.name()));
      end
    end
    if (rst_n && ctx_wr_valid) begin
      if (ctx_wr_data.sched == SCH_BLOCKED) cov_blocked++;
      if (ctx_wr_data.sched == SCH_PACER) cov_pacer++;
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    setup_valid = 1'b0;
    wait_cycles(3);
    clear_models();
    #0.3;
    rst_n = 1'b1;
  endtask

  // Connection contexts and parameter words for a phase
  task automatic configure(int n, int ordered_pct, int dwin_max, int rwin_max, int wmax,
                           int gap_mode);
    for (int c = 0; c < n; c++) begin
      tx_ctx_t m;
      c_ordered[c]   = ($urandom % 100) < ordered_pct;
      c_dwin[c]      = 1 << ($clog2(dwin_max) - ($urandom % 2));
      c_rwin[c]      = 1 << ($clog2(rwin_max) - ($urandom % 2));
      c_weight[c]    = $urandom % (wmax + 1);
      c_rcid[c]      = wire_cid_t'($urandom);
      c_fl[c]        = flow_label_t'($urandom);
      c_fl_prev[c]   = c_fl[c];
      c_cwnd[c]      = c_dwin[c] << 10;
      c_cwnd_prev[c] = c_cwnd[c];
      c_cwnd_t[c]    = -1000;
      c_gap[c]       = 0;
      m              = '0;
      m.state        = CONN_OPEN;
      m.gen          = gen_t'($urandom);
      m.ordered      = c_ordered[c];
      m.remote_cid   = c_rcid[c];
      m.flow_label   = c_fl[c];
      m.weight       = 4'(c_weight[c]);
      m.req_win      = RWIN_W'(c_rwin[c]);
      m.data_win     = DWIN_W'(c_dwin[c]);
      m.next_rsn     = seq_t'($urandom);
      m.win[WIN_REQ].next     = seq_t'(32'hFFFFFF - ($urandom % 40));
      m.win[WIN_REQ].una      = m.win[WIN_REQ].next;
      m.win[WIN_DATA].next    = seq_t'(32'hFFFFFF - ($urandom % 80));
      m.win[WIN_DATA].una     = m.win[WIN_DATA].next;
      m.win[WIN_PDATA].next   = seq_t'($urandom);
      m.win[WIN_PDATA].una    = m.win[WIN_PDATA].next;
      m.sched        = SCH_IDLE;
      for (int w = 0; w < NUM_WIN; w++) begin
        exp_psn[c][w] = int'(m.win[w].next);
        una_w[c][w]   = int'(m.win[w].una);
      end
      u_ctx.mem[c]   = m;
      if ((gap_mode != 0) && (c < 4)) begin
        c_cwnd[c] = 512;
        c_gap[c]  = (c == 0) ? 400 : (c == 1) ? 1000 : (c == 2) ? 3000 : 20000;
      end
    end
    // Work may arrive only once the parameter words are written
    for (int c = 0; c < n; c++) do_setup(c);
    for (int c = 0; c < n; c++) c_active[c] = 1'b1;
    n_active = n;
    ack_ptr  = 0;
  endtask

  // Rate-update results offered back to back to idle connections are taken
  // one a cycle, because a connection that is not marked blocked costs no
  // tx_ctx request
  int burst_offered;
  int burst_taken;
  int burst_locks;
  bit burst_on;

  always @(posedge clk) begin
    if (burst_on) begin
      if (rue_valid) burst_offered++;
      if (rue_valid && rue_ready) burst_taken++;
      if (dut.u_rue.lock_valid_o && dut.u_rue.lock_take_i) burst_locks++;
    end
  end

  task automatic rue_burst();
    int keep_pct;
    keep_pct        = rue_pct;
    burst_offered   = 0;
    burst_taken     = 0;
    burst_locks     = 0;
    rue_pct         = 1000;
    run_rue         = 1'b1;
    burst_on        = 1'b1;
    wait_cycles(2000);
    burst_on = 1'b0;
    run_rue  = 1'b0;
    rue_pct  = keep_pct;
    wait_cycles(50);
    $display("MEASURED %0d rate-update results taken in %0d offered cycles, %0d wake LOCKs",
             burst_taken, burst_offered, burst_locks);
    if (burst_taken < 200) fail("rate-update burst too short to measure");
    if (burst_offered > burst_taken + burst_taken / 8 + 20) begin
      fail("rate-update results taken slower than offered");
    end
  endtask

  // Stop producing, let every connection drain, then check the end state
  task automatic drain(string name);
    int t0;
    bit busy;
    run_produce = 1'b0;
    run_rue     = 1'b0;
    run_retx    = 1'b0;
    ack_all     = 1'b1;
    ack_delay   = 0;
    t0          = cyc;
    do begin
      wait_cycles(50);
      busy = (retx_valid || (retx_exp.size() > 0) || rue_valid);
      for (int i = 0; i < 3; i++) if (wq[i].size() > 0) busy = 1'b1;
      for (int c = 0; c < NC; c++) begin
        tx_ctx_t m;
        m = u_ctx.mem[c];
        if (pending(c) + outstanding(c) > 0) busy = 1'b1;
        if (c_active[c] && !u_ctx.tb_held.exists(c) && (m.sched != SCH_IDLE)) busy = 1'b1;
      end
    end while (busy && (cyc - t0 < 60000));
    if (busy) begin
      for (int c = 0; c < NC; c++) begin
        tx_ctx_t m;
        m = u_ctx.mem[c];
        if (c_active[c] && (pending(c) + outstanding(c) > 0 || m.sched != SCH_IDLE)) begin
          $display("  conn %0d pending %0d out %0d/%0d/%0d sched %s", c, pending(c),
                   wout[c][WIN_DATA].size(), wout[c][WIN_REQ].size(), wout[c][WIN_PDATA].size(),
                   m.sched.name());
        end
      end
      fail($sformatf("%s: connections did not drain", name));
    end
    for (int c = 0; c < NC; c++) begin
      if (c_active[c]) begin
        tx_ctx_t m;
        m = u_ctx.mem[c];
        if (m.push_q.valid || m.pull_q.valid || m.pdata_q.valid || m.win[WIN_DATA].out.valid ||
            m.win[WIN_REQ].out.valid || m.win[WIN_PDATA].out.valid) begin
          fail($sformatf("%s: conn %0d lists not empty after drain", name, c));
        end
        if ((int'(m.win[WIN_DATA].next) != exp_psn[c][WIN_DATA]) ||
            (int'(m.win[WIN_REQ].next) != exp_psn[c][WIN_REQ]) ||
            (int'(m.win[WIN_PDATA].next) != exp_psn[c][WIN_PDATA])) begin
          fail($sformatf("%s: conn %0d next PSNs disagree with the packets seen", name, c));
        end
      end
    end
    ack_all = 1'b0;
    $display("%s: drained at cycle %0d", name, cyc);
  endtask

  // Two connections filled behind a held port, then served: the first
  // packets after the port opens must follow the weights
  int share_cases;

  task automatic share_case(int weight_a, int weight_b, int port_pct);
    int weights[2], fill[2], total;
    real share, want;
    cfg.tlp_ns = '0;
    do_reset();
    while (!init_done) @(posedge clk);
    configure(2, 0, 64, 8, 1, 0);
    weights[0] = weight_a;
    weights[1] = weight_b;
    for (int c = 0; c < 2; c++) begin
      tx_ctx_t m;
      c_weight[c] = weights[c];
      m = u_ctx.mem[c];
      m.weight = 4'(weights[c]);
      u_ctx.bd_write(c, m);
      fill[c] = 45 + ($urandom % 16);
    end
    prod_kinds = 1;
    hold_max   = 0;
    ack_pct    = 100;
    ack_delay  = 0;
    lk_pct     = 100;
    ref_pct    = 100;
    fair_mode  = 1;
    ack_all    = 1;
    run_ack    = 1;
    cmd_pct    = 0;

    // Queue pushes alternately while the port is held
    for (int i = 0; (pending(0) < fill[0]) || (pending(1) < fill[1]); i++) begin
      int c;
      c = i % 2;
      if (pending(c) < fill[c]) begin
        while (!u_ctx.tb_lock(c)) wait_cycles(1);
        produce_one(c);
        hold_until[c] = cyc;
        wait_cycles(1);
      end
    end
    wait_cycles(300);

    // Count the first 40 packets once the port opens
    pkt_cnt[0] = 0;
    pkt_cnt[1] = 0;
    measure    = 1;
    cmd_pct    = port_pct;
    while (pkt_cnt[0] + pkt_cnt[1] < 40) wait_cycles(1);
    measure = 0;
    total   = pkt_cnt[0] + pkt_cnt[1];
    share   = real'(pkt_cnt[0]) / real'(total);
    // A weight of 0 counts as 1
    want    = real'(weights[0] == 0 ? 1 : weights[0]) /
              real'((weights[0] == 0 ? 1 : weights[0]) + (weights[1] == 0 ? 1 : weights[1]));
    $display("share: weights %0d and %0d, port %0d%%, %0d of the first %0d packets, target %0.3f",
             weight_a, weight_b, port_pct, pkt_cnt[0], total, want);
    if ((share > want + 0.1) || (share < want - 0.1)) begin
      fail($sformatf("share: %0.3f of the port for weight %0d against %0d", share, weight_a,
                     weight_b));
    end
    share_cases++;
    cmd_pct   = 100;
    fair_mode = 0;
    drain("share");
  endtask

  // Directed: all three queues filled before one wake
  task automatic priority_case();
    int c;
    tx_ctx_t m;
    int order[$];
    c = 0;
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    for (int i = 0; i < 3; i++) begin
      int d;
      d = free_pool.pop_front();
      kind_m[d] = DK_PULL_REQ;
      m.pull_q = append(m.pull_q, d);
      pullq[c].push_back(d);
      d = free_pool.pop_front();
      kind_m[d] = DK_PUSH;
      m.push_q = append(m.push_q, d);
      pushq[c].push_back(d);
      pushk[c].push_back(1'b0);
      d = free_pool.pop_front();
      kind_m[d] = DK_PULL_DATA;
      m.pdata_q = append(m.pdata_q, d);
      pdq[c].push_back(d);
    end
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    wake_if_idle(c, 0);
    for (int i = 0; i < 9; i++) begin
      do @(posedge clk); while (!(cmd_valid && cmd_ready));
      order.push_back(int'(cmd.pkt_type));
    end
    for (int i = 0; i < 9; i++) begin
      pkt_type_e want;
      want = (i < 3) ? PKT_PULL_DATA : (i < 6) ? PKT_PUSH_DATA : PKT_PULL_REQ;
      if (order[i] != int'(want)) fail($sformatf("priority: packet %0d has type %0d", i, order[i]));
    end
  endtask

  // Directed: a closed request window leaves data flowing
  task automatic req_window_case();
    int c, d, n0;
    tx_ctx_t m;
    c = 1;
    // Fill the request window with pulls that are never acknowledged
    run_ack = 1'b0;
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    for (int i = 0; i < c_rwin[c] + 2; i++) begin
      d = free_pool.pop_front();
      kind_m[d] = DK_PULL_REQ;
      m.pull_q = append(m.pull_q, d);
      pullq[c].push_back(d);
    end
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    wake_if_idle(c, 0);
    wait_cycles(300);
    if (wout[c][WIN_REQ].size() != c_rwin[c]) fail("request window did not fill exactly");
    // Pushes still leave while pulls wait
    n0 = wout[c][WIN_DATA].size();
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    for (int i = 0; i < 4; i++) begin
      d = free_pool.pop_front();
      kind_m[d] = DK_PUSH;
      m.push_q = append(m.push_q, d);
      pushq[c].push_back(d);
      pushk[c].push_back(1'b0);
    end
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    wake_if_idle(c, 0);
    wait_cycles(300);
    if (wout[c][WIN_DATA].size() != n0 + 4) fail("pushes held back by a closed request window");
    if (pullq[c].size() != 2) fail("pulls sent beyond the request window");
    m = u_ctx.mem[c];
    if (m.sched != SCH_BLOCKED) fail("connection not blocked on its request window");
    run_ack = 1'b1;
  endtask

  // Directed: a full push-data window leaves pull data flowing, and a full
  // pull-data window leaves pushes flowing
  task automatic pdata_window_case();
    int c, d, lim, n0;
    tx_ctx_t m;
    c = 2;
    run_ack = 1'b0;
    lim = cwnd_lim(c, c_cwnd[c]);
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    for (int i = 0; i < lim + 2; i++) begin
      d = free_pool.pop_front();
      kind_m[d] = DK_PUSH;
      m.push_q = append(m.push_q, d);
      pushq[c].push_back(d);
      pushk[c].push_back(1'b0);
    end
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    wake_if_idle(c, 0);
    wait_cycles(1500);
    if (wout[c][WIN_DATA].size() != lim) begin
      fail($sformatf("push-data window holds %0d of %0d", wout[c][WIN_DATA].size(), lim));
    end
    n0 = wout[c][WIN_PDATA].size();
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    for (int i = 0; i < lim + 3; i++) begin
      d = free_pool.pop_front();
      kind_m[d] = DK_PULL_DATA;
      m.pdata_q = append(m.pdata_q, d);
      pdq[c].push_back(d);
    end
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    wake_if_idle(c, 1);
    wait_cycles(1500);
    if (wout[c][WIN_PDATA].size() != n0 + lim) fail("pull data held back by a full push-data window");
    if (pushq[c].size() != 2) fail("pushes sent beyond the push-data window");
    if (pdq[c].size() != 3) fail("pull data sent beyond the pull-data window");
    m = u_ctx.mem[c];
    if (m.sched != SCH_BLOCKED) fail("connection not blocked on its data windows");

    // Release the pushes alone: the pushes left go, pull data still waits
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    for (int i = 0; i < lim; i++) begin
      d = int'(m.win[WIN_DATA].out.head);
      m.win[WIN_DATA].out = pop_out(m.win[WIN_DATA].out);
      void'(wout[c][WIN_DATA].pop_front());
      m.win[WIN_DATA].una = m.win[WIN_DATA].una + 1'b1;
      una_w[c][WIN_DATA] = int'(m.win[WIN_DATA].una);
      free_pool.push_back(d);
    end
    while (sent_t[c].size() > wout[c][WIN_DATA].size()) void'(sent_t[c].pop_front());
    if (m.sched == SCH_BLOCKED) begin
      m.sched = SCH_RING;
      wq[2].push_back(c);
      wakes_sent++;
    end
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    wait_cycles(1500);
    if (pushq[c].size() != 0) fail("pushes held back by a full pull-data window");
    if (pdq[c].size() != 3) fail("pull data sent beyond the pull-data window");
    run_ack = 1'b1;
  endtask

  // Directed: a resend walk over an outstanding list built through the
  // backdoor. Halfway, mode RS_CUT releases the packets up to and including
  // the walk's cursor, which ends the walk, and mode RS_BEHIND releases all
  // but the last before the cursor, and the walk goes on from the cursor. Mode RS_REFUSED starts
  // with the window refused: nothing may leave until the refusal ends.
  localparam int RS_PLAIN = 0;
  localparam int RS_CUT = 1;
  localparam int RS_BEHIND = 2;
  localparam int RS_REFUSED = 3;
  // Mode RS_FILL is a walk after NACK_UNSYNC over a window in which every
  // other packet is acknowledged: all are sent, the acknowledged ones marked
  // as fills. Mode RS_MARKED is a plain walk of a request window whose
  // packets are marked as received: all are sent, none marked.
  localparam int RS_FILL = 4;
  localparam int RS_MARKED = 5;

  task automatic resend_case(int c, win_e w, int n, int weight, int mode);
    int d, base, ci, expect_n, t0;
    tx_ctx_t m;
    desc_kind_e k;
    k = (w == WIN_REQ) ? DK_PULL_REQ : (w == WIN_PDATA) ? DK_PULL_DATA : DK_PUSH;
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    if (wout[c][w].size() != 0) fail("resend case needs an empty list");
    base = int'(m.win[w].next);
    rs_list[c].delete();
    rs_wl[c].delete();
    rs_pl[c].delete();
    for (int i = 0; i < n; i++) begin
      d = free_pool.pop_front();
      kind_m[d] = k;
      rsn_m[d] = i;
      rs_wl[c].push_back(w);
      rs_pl[c].push_back((base + i) & 32'hFFFFFF);
      psn_m[d] = '{window: w, psn: seq_t'(base + i)};
      psn_set[d] = 1'b1;
      m.win[w].out = append(m.win[w].out, d);
      rs_list[c].push_back(d);
      wout[c][w].push_back(d);
    end
    m.win[w].una         = seq_t'(base);
    m.win[w].next        = seq_t'(base + n);
    m.win[w].resend      = 1'b1;
    m.win[w].resend_fill = (mode == RS_FILL);
    m.win[w].resend_desc = desc_t'(rs_list[c][0]);
    m.win[w].retx_valid  = 1'b0;
    m.win[w].refused     = (mode == RS_REFUSED);
    for (int i = 0; i < n; i++) begin
      if ((mode == RS_MARKED) || ((mode == RS_FILL) && (i % 2 == 1))) begin
        acked_tb[rs_list[c][i]] = 1'b1;
        if (mode == RS_FILL) begin
          fill_exp[rs_list[c][i]]  = 1'b1;
          fill_seen[rs_list[c][i]] = 0;
        end
      end
    end
    m.win[w].rack_cnt    = '0;
    m.win[w].rack_wait   = 1'b1;
    m.weight             = 4'(weight);
    c_weight[c]          = weight;
    exp_psn[c][w]        = (base + n) & 32'hFFFFFF;
    una_w[c][w]          = base;
    rs_on[c]             = 1'b1;
    walk_armed[c]        = 1'b0;
    rs_w[c]              = w;
    rs_psn0[c]           = base;
    rs_seen[c]           = 0;
    rs_cut[c]            = -1;
    last_send_ts[c]      = -1;
    pace_min[c]          = 1 << 30;
    pace_n[c]            = 0;
    u_ctx.bd_write(c, m);
    hold_until[c]        = cyc;
    wake_if_idle(c, 2);
    expect_n = n;

    if (mode == RS_REFUSED) begin
      wait_cycles(600);
      if (rs_seen[c] != 0) fail($sformatf("conn %0d resent a refused window", c));
      while (!u_ctx.tb_lock(c)) wait_cycles(1);
      m = u_ctx.mem[c];
      m.win[w].refused = 1'b0;
      u_ctx.bd_write(c, m);
      hold_until[c] = cyc;
      wake_if_idle(c, 2);
    end

    if ((mode == RS_CUT) || (mode == RS_BEHIND)) begin
      while (rs_seen[c] < n / 2) wait_cycles(1);
      while (!u_ctx.tb_lock(c)) wait_cycles(1);
      m = u_ctx.mem[c];
      // The cursor the scheduler wrote back names the next entry to go
      ci = n;
      if (m.win[w].resend) begin
        for (int i = 0; i < n; i++) begin
          if (rs_list[c][i] == int'(m.win[w].resend_desc)) ci = i;
        end
      end
      // One packet is left ahead of the cursor, so the cursor stays off
      // the list head while the base moves
      if ((mode == RS_BEHIND) && (ci > 1) && (ci < n)) begin
        for (int i = 0; i < ci - 1; i++) begin
          d = int'(m.win[w].out.head);
          m.win[w].out = pop_out(m.win[w].out);
          void'(wout[c][w].pop_front());
          m.win[w].una = m.win[w].una + 1'b1;
          una_w[c][w] = int'(m.win[w].una);
          if (d != rs_list[c][i]) fail("resend case list out of step");
        end
        cov_behind_walk++;
      end
      if ((mode == RS_CUT) && (ci < n - 1)) begin
        for (int i = 0; i <= ci; i++) begin
          d = int'(m.win[w].out.head);
          m.win[w].out = pop_out(m.win[w].out);
          void'(wout[c][w].pop_front());
          m.win[w].una = m.win[w].una + 1'b1;
          una_w[c][w] = int'(m.win[w].una);
          if (d != rs_list[c][i]) fail("resend case list out of step");
        end
        rs_cut[c] = ci + 1;
        expect_n  = ci;
        cov_stale_walk++;
      end
      u_ctx.bd_write(c, m);
      hold_until[c] = cyc;
    end

    t0 = cyc;
    while ((rs_seen[c] < expect_n) && (cyc - t0 < 20000)) wait_cycles(1);
    wait_cycles(300);
    if (rs_seen[c] != expect_n) begin
      fail($sformatf("conn %0d window %0d: %0d resends, expected %0d", c, w, rs_seen[c], expect_n));
    end
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    if (m.win[w].resend) fail($sformatf("conn %0d window %0d resend not cleared", c, w));
    if ((mode != RS_CUT) && (!m.win[w].retx_valid ||
                   (int'(m.win[w].retx_hi) != ((base + n - 1) & 32'hFFFFFF)))) begin
      fail($sformatf("conn %0d window %0d Karn mark does not cover the resends", c, w));
    end
    // A finished resend leaves the loss search after every outstanding packet
    if ((mode != RS_CUT) && ((int'(m.win[w].rack_cnt) != wout[c][w].size()) ||
                             (int'(m.win[w].rack_desc) != wout[c][w][$]) || m.win[w].rack_wait)) begin
      fail($sformatf("conn %0d window %0d loss cursor %0d at %0d after the resend, %0d outstanding",
                     c, w, m.win[w].rack_cnt, m.win[w].rack_desc, wout[c][w].size()));
    end
    if ((w != WIN_REQ) && (c_gap[c] != 0)) begin
      $display("resend pace: conn %0d gap %0d ns spacing at least %0d over %0d", c, c_gap[c],
               pace_min[c], pace_n[c]);
      if ((pace_n[c] == 0) || (pace_min[c] < c_gap[c] - 20)) begin
        fail($sformatf("conn %0d resends not paced by gap %0d", c, c_gap[c]));
      end
    end
    // A walk that reached its end re-arms the timer for the RTO. One ended
    // by a release leaves the timer to the ACK that released its cursor.
    if ((mode != RS_CUT) && !walk_armed[c]) begin
      fail($sformatf("conn %0d window %0d: no timer arm at the end of the walk", c, w));
    end
    foreach (fill_exp[x]) begin
      if (fill_seen[x] != 1) fail($sformatf("descriptor %0d marked %0d times as a fill", x, fill_seen[x]));
    end
    fill_exp.delete();
    fill_seen.delete();
    foreach (rs_list[c][i]) acked_tb[rs_list[c][i]] = 1'b0;
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    rs_on[c] = 1'b0;
    cov_walks++;
  endtask

  // Directed: merged walks of the push-data and request windows of an
  // ordered connection. The lists are built with RSNs dealt at random to
  // the two windows, starting near the top of the RSN space, and the
  // expected sending order is the testbench's own merge of the two lists by
  // serial RSN comparison.
  // Write the walk context of connection c, reset its walk records and wake it
  task automatic start_walks(int c, tx_ctx_t m);
    rs_on[c]        = 1'b1;
    walk_armed[c]   = 1'b0;
    rs_seen[c]      = 0;
    rs_cut[c]       = -1;
    last_send_ts[c] = -1;
    pace_min[c]     = 1 << 30;
    pace_n[c]       = 0;
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    wake_if_idle(c, 2);
  endtask

  task automatic merged_case(int c, int nd, int nr, int weight);
    int d, t0, rsn, cd, cr, n;
    int dl[$], rl[$], dp[$], rp[$];
    int base[NUM_WIN];
    tx_ctx_t m;
    bit was_ordered;
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    if ((wout[c][WIN_DATA].size() != 0) || (wout[c][WIN_REQ].size() != 0)) begin
      fail("merged case needs empty lists");
    end
    was_ordered  = c_ordered[c];
    c_ordered[c] = 1'b1;
    m.ordered    = 1'b1;
    base[WIN_DATA] = int'(m.win[WIN_DATA].next);
    base[WIN_REQ]  = int'(m.win[WIN_REQ].next);
    rsn = 24'hFFFFFF - ($urandom % 8);
    m.kept_rsn = '{seq_t'(rsn - 1), seq_t'(rsn - 1)};
    cd = 0;
    cr = 0;
    while ((cd < nd) || (cr < nr)) begin
      bit to_req;
      to_req = (cd == nd) || ((cr < nr) && (($urandom % 2) == 1));
      d = free_pool.pop_front();
      rsn_m[d] = rsn;
      rsn = (rsn + 1 + ($urandom % 2)) & 32'hFFFFFF;
      if (to_req) begin
        kind_m[d] = DK_PULL_REQ;
        psn_m[d]  = '{window: WIN_REQ, psn: seq_t'(base[WIN_REQ] + cr)};
        m.win[WIN_REQ].out = append(m.win[WIN_REQ].out, d);
        wout[c][WIN_REQ].push_back(d);
        rl.push_back(d);
        rp.push_back((base[WIN_REQ] + cr) & 32'hFFFFFF);
        cr++;
      end else begin
        kind_m[d] = DK_PUSH;
        psn_m[d]  = '{window: WIN_DATA, psn: seq_t'(base[WIN_DATA] + cd)};
        m.win[WIN_DATA].out = append(m.win[WIN_DATA].out, d);
        wout[c][WIN_DATA].push_back(d);
        dl.push_back(d);
        dp.push_back((base[WIN_DATA] + cd) & 32'hFFFFFF);
        cd++;
      end
      psn_set[d] = 1'b1;
    end

    m.next_rsn = seq_t'(rsn);

    // Expected order: the lower serial RSN of the two list heads goes first
    rs_list[c].delete();
    rs_wl[c].delete();
    rs_pl[c].delete();
    while ((dl.size() > 0) || (rl.size() > 0)) begin
      if ((dl.size() == 0) || ((rl.size() > 0) && (seqdiff(rsn_m[rl[0]], rsn_m[dl[0]]) >= 32'h800000))) begin
        rs_list[c].push_back(rl.pop_front());
        rs_wl[c].push_back(WIN_REQ);
        rs_pl[c].push_back(rp.pop_front());
      end else begin
        rs_list[c].push_back(dl.pop_front());
        rs_wl[c].push_back(WIN_DATA);
        rs_pl[c].push_back(dp.pop_front());
      end
    end

    foreach (base[w]) begin
      if (win_e'(w) == WIN_PDATA) continue;
      n = (win_e'(w) == WIN_REQ) ? nr : nd;
      m.win[w].una         = seq_t'(base[w]);
      m.win[w].next        = seq_t'(base[w] + n);
      m.win[w].resend      = 1'b1;
      m.win[w].resend_desc = m.win[w].out.head;
      m.win[w].resend_rsn  = '0;
      m.win[w].resend_rsn_ok = 1'b0;
      m.win[w].resend_cut  = 1'b0;
      m.win[w].retx_valid  = 1'b0;
      m.win[w].refused     = 1'b0;
      m.win[w].rack_cnt    = '0;
      m.win[w].rack_wait   = 1'b0;
      exp_psn[c][w]        = (base[w] + n) & 32'hFFFFFF;
      una_w[c][w]          = base[w];
    end
    m.weight        = 4'(weight);
    c_weight[c]     = weight;
    start_walks(c, m);

    t0 = cyc;
    while ((rs_seen[c] < nd + nr) && (cyc - t0 < 200000)) wait_cycles(1);
    wait_cycles(300);
    if (rs_seen[c] != nd + nr) begin
      fail($sformatf("conn %0d merged walks: %0d resends, expected %0d", c, rs_seen[c], nd + nr));
    end
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    foreach (base[w]) begin
      if (win_e'(w) == WIN_PDATA) continue;
      n = (win_e'(w) == WIN_REQ) ? nr : nd;
      if (m.win[w].resend) fail($sformatf("conn %0d window %0d merged walk not cleared", c, w));
      if (!m.win[w].retx_valid || (int'(m.win[w].retx_hi) != ((base[w] + n - 1) & 32'hFFFFFF))) begin
        fail($sformatf("conn %0d window %0d Karn mark does not cover the merged resends", c, w));
      end
    end
    if (!walk_armed[c]) fail($sformatf("conn %0d: no timer arm at the end of the merged walks", c));
    m.ordered    = was_ordered;
    c_ordered[c] = was_ordered;
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    rs_on[c] = 1'b0;
    cov_merged++;
  endtask

  // Directed: a walk of one packet in the push-data or request window of an
  // ordered connection, as a kept packet takes after its refusal delay. A
  // walk that ends with the kept packet of its window arms no timer, since
  // a refusal of that copy must leave the RTO where it stood. The same walk
  // of a packet that is not the kept one arms the RTO.
  task automatic kept_case(int c, win_e w, int n, bit kept);
    int d, k, base, t0;
    int lst[$];
    tx_ctx_t m;
    bit was_ordered;
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    if (wout[c][w].size() != 0) fail("kept case needs an empty list");
    was_ordered  = c_ordered[c];
    c_ordered[c] = 1'b1;
    m.ordered    = 1'b1;
    base = int'(m.win[w].next);
    for (int i = 0; i < n; i++) begin
      d = free_pool.pop_front();
      kind_m[d]  = (w == WIN_REQ) ? DK_PULL_REQ : DK_PUSH;
      rsn_m[d]   = 24'h000100 + 2 * i;
      psn_m[d]   = '{window: w, psn: seq_t'(base + i)};
      psn_set[d] = 1'b1;
      m.win[w].out = append(m.win[w].out, d);
      wout[c][w].push_back(d);
      lst.push_back(d);
    end
    k = n / 2;
    rs_list[c].delete();
    rs_wl[c].delete();
    rs_pl[c].delete();
    rs_list[c].push_back(lst[k]);
    rs_wl[c].push_back(w);
    rs_pl[c].push_back((base + k) & 32'hFFFFFF);
    m.win[w].una           = seq_t'(base);
    m.win[w].next          = seq_t'(base + n);
    m.win[w].resend        = 1'b1;
    m.win[w].resend_fill   = 1'b0;
    m.win[w].resend_desc   = desc_t'(lst[k]);
    m.win[w].resend_psn    = seq_t'(base + k);
    m.win[w].resend_rsn    = seq_t'(rsn_m[lst[k]]);
    m.win[w].resend_rsn_ok = 1'b1;
    m.win[w].resend_cut    = 1'b1;
    m.win[w].resend_end    = seq_t'(base + k + 1);
    m.win[w].retx_valid    = 1'b0;
    m.win[w].refused       = 1'b0;
    m.win[w].rack_cnt      = '0;
    m.win[w].rack_wait     = 1'b0;
    m.kept_rsn[w]          = seq_t'(kept ? rsn_m[lst[k]] : rsn_m[lst[k]] + 1);
    m.next_rsn             = seq_t'(24'h000100 + 2 * n);
    m.kept_rsn[1-w]        = m.next_rsn;
    exp_psn[c][w]   = (base + n) & 32'hFFFFFF;
    una_w[c][w]     = base;
    start_walks(c, m);

    t0 = cyc;
    while ((rs_seen[c] < 1) && (cyc - t0 < 20000)) wait_cycles(1);
    wait_cycles(300);
    if (rs_seen[c] != 1) begin
      fail($sformatf("conn %0d window %0d: %0d resends by the walk of one packet", c, w, rs_seen[c]));
    end
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    if (m.win[w].resend) fail($sformatf("conn %0d window %0d walk of one packet not cleared", c, w));
    if (walk_armed[c] == kept) begin
      fail($sformatf("conn %0d window %0d: timer %0s at the end of a walk of %0s packet", c, w,
                     kept ? "armed" : "not armed", kept ? "the kept" : "another"));
    end
    // The kept packet below the rest of its window leaves the walk parked
    // at its end, on the rest's first packet and its RSN
    if (kept && (!m.win[w].resend_cut || (int'(m.win[w].resend_end) != ((base + k + 1) & 32'hFFFFFF)) ||
                 (int'(m.win[w].resend_desc) != lst[k+1]) || !m.win[w].resend_rsn_ok ||
                 (m.win[w].resend_rsn != seq_t'(rsn_m[lst[k+1]])))) begin
      fail($sformatf("conn %0d window %0d: the walk of the kept packet left no parked walk on the rest", c, w));
    end
    if (!kept && m.win[w].resend_cut) begin
      fail($sformatf("conn %0d window %0d: a walk of another packet left a parked walk", c, w));
    end
    m.win[w].resend_cut = 1'b0;
    m.ordered    = was_ordered;
    c_ordered[c] = was_ordered;
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    rs_on[c] = 1'b0;
    cov_kept_walk[kept]++;
  endtask

  // Directed: on an ordered connection the window mw waits for its kept
  // packet's acknowledgment, its walk parked at the rest's first packet, or
  // with no walk (marked 0) as when the kept packet left through the
  // retransmission queue. A walk of the other window sends the packets with
  // lower RSNs than the rest's first packet, or than the kept packet, then
  // parks and leaves the connection blocked. The rest's walk, once written
  // as the kept packet's acknowledgment starts it, goes on merged with the
  // parked walk by RSN.
  task automatic park_case(int c, win_e mw, int nd, int nr, bit marked);
    int d, t0, rsn, k, n1, rest_rsn, stop_rsn;
    int lst[NUM_WIN][$];
    int base[NUM_WIN];
    int ol[$], ml[$], op[$], mp[$];
    win_e ow;
    tx_ctx_t m;
    bit was_ordered;
    ow = (mw == WIN_DATA) ? WIN_REQ : WIN_DATA;
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    ack_conn(c);
    m = u_ctx.mem[c];
    if ((wout[c][WIN_DATA].size() != 0) || (wout[c][WIN_REQ].size() != 0)) begin
      fail("park case needs empty lists");
    end
    was_ordered  = c_ordered[c];
    c_ordered[c] = 1'b1;
    m.ordered    = 1'b1;
    base[WIN_DATA] = int'(m.win[WIN_DATA].next);
    base[WIN_REQ]  = int'(m.win[WIN_REQ].next);

    // RSNs dealt to the two windows in turn, across the top of the space
    rsn = 24'hFFFFFF - ($urandom % 4);
    m.kept_rsn[ow] = seq_t'(rsn - 1);
    for (int i = 0; i < nd + nr; i++) begin
      win_e w;
      w = ((i % 2 == 0) && (lst[WIN_DATA].size() < nd)) || (lst[WIN_REQ].size() == nr) ?
          WIN_DATA : WIN_REQ;
      d = free_pool.pop_front();
      rsn_m[d]   = rsn;
      rsn        = (rsn + 1) & 32'hFFFFFF;
      kind_m[d]  = (w == WIN_REQ) ? DK_PULL_REQ : DK_PUSH;
      psn_m[d]   = '{window: w, psn: seq_t'(base[w] + lst[w].size())};
      psn_set[d] = 1'b1;
      m.win[w].out = append(m.win[w].out, d);
      wout[c][w].push_back(d);
      lst[w].push_back(d);
    end

    // The kept packet is the second of mw; the other window's walk sends
    // what lies below the rest's first packet and parks at the next one
    k        = 1;
    rest_rsn = rsn_m[lst[mw][k+1]];
    stop_rsn = marked ? rest_rsn : rsn_m[lst[mw][k]];
    n1       = 0;
    foreach (lst[ow][i]) if (seqdiff(rsn_m[lst[ow][i]], stop_rsn) >= 32'h800000) n1++;
    rs_list[c].delete();
    rs_wl[c].delete();
    rs_pl[c].delete();
    for (int i = 0; i < n1; i++) begin
      rs_list[c].push_back(lst[ow][i]);
      rs_wl[c].push_back(ow);
      rs_pl[c].push_back((base[ow] + i) & 32'hFFFFFF);
    end
    foreach (base[w]) begin
      if (win_e'(w) == WIN_PDATA) continue;
      m.win[w].una         = seq_t'(base[w]);
      m.win[w].next        = seq_t'(base[w] + lst[w].size());
      m.win[w].retx_valid  = 1'b0;
      m.win[w].refused     = 1'b0;
      m.win[w].resend_fill = 1'b0;
      m.win[w].rack_cnt    = '0;
      m.win[w].rack_wait   = 1'b0;
      exp_psn[c][w]        = (base[w] + lst[w].size()) & 32'hFFFFFF;
      una_w[c][w]          = base[w];
    end
    m.win[ow].resend        = 1'b1;
    m.win[ow].resend_desc   = m.win[ow].out.head;
    m.win[ow].resend_rsn_ok = 1'b0;
    m.win[ow].resend_cut    = 1'b0;
    m.win[mw].resend        = 1'b0;
    m.win[mw].resend_cut    = marked;
    m.win[mw].resend_end    = seq_t'(base[mw] + k + 1);
    m.win[mw].resend_psn    = seq_t'(base[mw] + k + 1);
    m.win[mw].resend_desc   = desc_t'(lst[mw][k+1]);
    m.win[mw].resend_rsn    = seq_t'(rest_rsn);
    m.win[mw].resend_rsn_ok = 1'b1;
    m.win[mw].retx_valid    = 1'b1;
    m.win[mw].retx_hi       = seq_t'(base[mw] + k);
    m.kept_rsn[mw]          = seq_t'(rsn_m[lst[mw][k]]);
    m.next_rsn              = seq_t'(rsn);
    start_walks(c, m);

    t0 = cyc;
    while ((rs_seen[c] < n1) && (cyc - t0 < 20000)) wait_cycles(1);
    wait_cycles(600);
    if (rs_seen[c] != n1) begin
      fail($sformatf("conn %0d: %0d resends before the parked walk, expected %0d", c, rs_seen[c], n1));
    end
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    if (m.win[ow].resend || !m.win[ow].resend_cut || (int'(m.win[ow].resend_desc) != lst[ow][n1]) ||
        (m.win[ow].resend_end != m.win[ow].next)) begin
      fail($sformatf("conn %0d window %0d: walk not parked at entry %0d", c, ow, n1));
    end
    if (m.sched != SCH_BLOCKED) begin
      fail($sformatf("conn %0d left in %s by a parked walk", c, m.sched.name()));
    end
    if (m.win[mw].resend || (m.win[mw].resend_cut != marked)) begin
      fail($sformatf("conn %0d: waiting window changed", c));
    end
    if (!marked && ((int'(m.win[mw].resend_desc) != lst[mw][0]) || !m.win[mw].resend_rsn_ok ||
                    (m.win[mw].resend_rsn != seq_t'(rsn_m[lst[mw][0]])))) begin
      fail($sformatf("conn %0d: RSN at the head of the waiting window not read", c));
    end

    // The rest's walk starts at its first packet, RSN still to be read
    rs_list[c].delete();
    rs_wl[c].delete();
    rs_pl[c].delete();
    begin
      int oi, mi;
      oi = n1;
      mi = k + 1;
      while ((oi < lst[ow].size()) || (mi < lst[mw].size())) begin
        if ((mi == lst[mw].size()) || ((oi < lst[ow].size()) &&
            (seqdiff(rsn_m[lst[ow][oi]], rsn_m[lst[mw][mi]]) >= 32'h800000))) begin
          rs_list[c].push_back(lst[ow][oi]);
          rs_wl[c].push_back(ow);
          rs_pl[c].push_back((base[ow] + oi) & 32'hFFFFFF);
          oi++;
        end else begin
          rs_list[c].push_back(lst[mw][mi]);
          rs_wl[c].push_back(mw);
          rs_pl[c].push_back((base[mw] + mi) & 32'hFFFFFF);
          mi++;
        end
      end
    end
    // The kept packet's acknowledgment takes it and those below it off the
    // list, and the rest's walk starts at the new head
    for (int i = 0; i <= k; i++) begin
      d = wout[c][mw].pop_front();
      m.win[mw].out = pop_out(m.win[mw].out);
      free_pool.push_back(d);
    end
    m.win[mw].una           = seq_t'(base[mw] + k + 1);
    una_w[c][mw]            = base[mw] + k + 1;
    m.win[mw].resend        = 1'b1;
    m.win[mw].resend_cut    = 1'b0;
    m.win[mw].resend_desc   = m.win[mw].out.head;
    m.win[mw].resend_rsn_ok = 1'b0;
    start_walks(c, m);

    t0 = cyc;
    while ((rs_seen[c] < rs_list[c].size()) && (cyc - t0 < 20000)) wait_cycles(1);
    wait_cycles(300);
    if (rs_seen[c] != rs_list[c].size()) begin
      fail($sformatf("conn %0d: %0d resends after the rest's walk started, expected %0d", c,
                     rs_seen[c], rs_list[c].size()));
    end
    while (!u_ctx.tb_lock(c)) wait_cycles(1);
    m = u_ctx.mem[c];
    foreach (base[w]) begin
      if (win_e'(w) == WIN_PDATA) continue;
      if (m.win[w].resend || m.win[w].resend_cut) begin
        fail($sformatf("conn %0d window %0d walk not cleared after the merge", c, w));
      end
    end
    if (!walk_armed[c]) fail($sformatf("conn %0d: no timer arm at the end of the merged walks", c));
    m.ordered    = was_ordered;
    c_ordered[c] = was_ordered;
    u_ctx.bd_write(c, m);
    hold_until[c] = cyc;
    rs_on[c] = 1'b0;
    cov_parked++;
  endtask

  // ===========================================================================
  // Main sequence
  // ===========================================================================

  initial begin
    int total, wsum;
    cfg         = CFG_DEFAULT;
    errors      = 0;
    acked_tb    = '0;
    cov_fills   = 0;
    cyc         = 0;
    ts          = 64'h0000_0000_FFFF_0000;
    rst_n       = 1'b0;
    setup_valid = 1'b0;
    setup       = '0;
    run_produce = 0;
    run_ack     = 0;
    run_rue     = 0;
    run_retx    = 0;
    ack_all     = 0;
    fair_mode   = 0;
    prod_pct    = 50;
    ack_pct     = 50;
    rue_pct     = 0;
    retx_pct    = 0;
    cmd_pct     = 80;
    lk_pct      = 80;
    ref_pct     = 80;
    prod_kinds  = 7;
    fill_lo     = 4;
    fill_hi     = 8;
    hold_max    = 3;
    ack_delay   = 0;
    measure     = 0;
    ack_ptr     = 0;
    n_active    = 1;
    clear_models();
    wait_cycles(4);
    #0.3;
    rst_n = 1'b1;

    // First cycle after reset: setup and a retransmission wait for init
    @(negedge clk);
    setup_valid = 1'b1;
    setup       = '{conn: '0, cwnd: 22'h400, pace_gap_ns: '0, flow_label: '0, repath: 1'b0};
    run_retx    = 1'b0;
    while (!init_done) begin
      @(posedge clk);
      if (setup_ready && !init_done) fail("setup accepted before init");
      if (wake_ready != '0) fail("wake accepted before init");
    end
    do @(posedge clk); while (!setup_ready);
    #0.1;
    setup_valid = 1'b0;

    // 1: directed priority and request-window cases
    configure(4, 0, 64, 8, 8, 0);
    begin
      tx_ctx_t m;
      c_weight[0] = 15;
      m = u_ctx.mem[0];
      m.weight = 4'd15;
      u_ctx.bd_write(0, m);
      c_weight[1] = 8;
      m = u_ctx.mem[1];
      m.weight = 4'd8;
      u_ctx.bd_write(1, m);
    end
    cmd_pct = 100;
    run_ack = 1'b1;
    priority_case();
    req_window_case();
    pdata_window_case();
    cmd_pct = 80;
    drain("directed");

    // 2: random traffic with small windows, changing cwnd, retransmissions
    //    and a reset in the middle
    for (int round = 0; round < 2; round++) begin
      do_reset();
      wait_cycles(1);
      while (!init_done) @(posedge clk);
      configure(24, 40, 8, 4, 4, 0);
      prod_kinds = 7;
      fill_lo = 3;
      fill_hi = 6;
      hold_max = 4;
      ack_pct = 20;
      prod_pct = 30;
      rue_pct = 30;
      retx_pct = 20;
      cmd_pct = 60;
      lk_pct = 70;
      ref_pct = 70;
      ack_delay = 20;
      run_produce = 1;
      run_ack = 1;
      run_rue = 1;
      run_retx = 1;
      wait_cycles(round == 0 ? 6000 : 15000);
      if (round == 0) begin
        $display("mid-traffic reset at cycle %0d", cyc);
        continue;
      end
      drain("random");
      rue_burst();
    end

    // 3: fair share by weight, with no probe
    cfg.tlp_ns = '0;
    do_reset();
    while (!init_done) @(posedge clk);
    configure(16, 0, 256, 32, 8, 0);
    for (int c = 0; c < 16; c++) begin
      tx_ctx_t m;
      c_weight[c] = 1 + (c % 8);
      m = u_ctx.mem[c];
      m.weight = 4'(c_weight[c]);
      u_ctx.bd_write(c, m);
    end
    prod_kinds = 1;
    fill_lo = 24;
    fill_hi = 40;
    hold_max = 0;
    prod_pct = 100;
    ack_pct = 100;
    ack_delay = 0;
    cmd_pct = 90;
    lk_pct = 95;
    ref_pct = 95;
    fair_mode = 1;
    ack_all = 1;
    run_produce = 1;
    run_ack = 1;
    wait_cycles(3000);
    measure = 1;
    wait_cycles(30000);
    measure = 0;
    total = 0;
    wsum = 0;
    for (int c = 0; c < 16; c++) begin
      total += pkt_cnt[c];
      wsum += c_weight[c];
    end
    for (int c = 0; c < 16; c++) begin
      real share, want;
      share = real'(pkt_cnt[c]) / real'(total);
      want  = real'(c_weight[c]) / real'(wsum);
      $display("fair: conn %0d weight %0d packets %0d share %0.4f target %0.4f", c, c_weight[c],
               pkt_cnt[c], share, want);
      if ((share > want * 1.1) || (share < want * 0.9)) begin
        fail($sformatf("conn %0d share %0.4f outside 10%% of %0.4f", c, share, want));
      end
    end
    $display("fair: %0d packets in 30000 cycles", total);
    if (total < 15000) fail("fair: scheduler throughput below half a packet per cycle");
    fair_mode = 0;
    drain("fair");

    // 4: shares of two backlogged connections with the port as the limit
    share_case(9, 1, 30);
    share_case(9, 1, 100);
    share_case(1, 12, 30);
    share_case(0, 6, 100);

    // 5: pacing accuracy, with unpaced load alongside, and a probe longer
    //    than the RTO
    cfg.tlp_ns = cfg.rto_min_ns + 1;
    do_reset();
    while (!init_done) @(posedge clk);
    configure(8, 0, 64, 8, 4, 1);
    prod_kinds = 1;
    fill_lo = 2;
    fill_hi = 3;
    hold_max = 1;
    prod_pct = 100;
    ack_pct = 100;
    ack_delay = 10;
    cmd_pct = 100;
    lk_pct = 100;
    ref_pct = 100;
    ack_all = 1;
    fair_mode = 1;
    run_produce = 1;
    run_ack = 1;
    wait_cycles(60000);
    for (int c = 0; c < 8; c++) begin
      if (c_gap[c] != 0) begin
        $display("pace: conn %0d gap %0d ns spacing %0d..%0d over %0d", c, c_gap[c], pace_min[c],
                 pace_max[c], pace_n[c]);
        if (pace_n[c] < 2) fail($sformatf("pace: conn %0d sent too little", c));
        if (pace_min[c] < c_gap[c] - 20) fail($sformatf("pace: conn %0d spacing below its gap", c));
        if (pace_max[c] > c_gap[c] + SLOT_NS + 200) begin
          fail($sformatf("pace: conn %0d spacing %0d above gap %0d", c, pace_max[c], c_gap[c]));
        end
      end
    end
    fair_mode = 0;
    drain("pace");

    // 6: resend walks, paced and not, across picks, and one cut short
    cfg = CFG_DEFAULT;
    do_reset();
    while (!init_done) @(posedge clk);
    configure(8, 0, 64, 8, 4, 1);
    cmd_pct = 80;
    lk_pct = 80;
    ref_pct = 80;
    ack_all = 1;
    run_ack = 0;
    resend_case(1, WIN_DATA, 5, 1, RS_PLAIN);
    resend_case(2, WIN_PDATA, 3, 3, RS_PLAIN);
    resend_case(4, WIN_REQ, c_rwin[4], 1, RS_PLAIN);
    resend_case(5, WIN_PDATA, 12, 2, RS_REFUSED);
    resend_case(6, WIN_DATA, 16, 1, RS_CUT);
    resend_case(7, WIN_PDATA, 20, 3, RS_CUT);
    resend_case(0, WIN_DATA, 10, 1, RS_BEHIND);
    resend_case(5, WIN_REQ, c_rwin[5], 2, RS_BEHIND);
    resend_case(4, WIN_DATA, 9, 1, RS_FILL);
    resend_case(0, WIN_REQ, c_rwin[0], 2, RS_FILL);
    resend_case(6, WIN_PDATA, 7, 1, RS_FILL);
    resend_case(1, WIN_REQ, c_rwin[1], 1, RS_MARKED);
    if (cov_fills == 0) fail("no walk marked a fill");
    merged_case(7, 10, c_rwin[7], 1);
    merged_case(2, 6, c_rwin[2], 3);
    kept_case(3, WIN_DATA, 4, 1'b1);
    kept_case(3, WIN_REQ, 3, 1'b1);
    kept_case(5, WIN_DATA, 4, 1'b0);
    park_case(6, WIN_DATA, 4, 4, 1'b1);
    park_case(4, WIN_REQ, 5, c_rwin[4], 1'b1);
    park_case(6, WIN_REQ, 5, 4, 1'b0);
    park_case(4, WIN_DATA, 4, c_rwin[4], 1'b0);
    run_ack = 1;
    drain("resend");

    $display("retx %0d/%0d blocked %0d pacer %0d ack_req %0d lock waits %0d wakes %0d", retx_seen,
             retx_sent, cov_blocked, cov_pacer, cov_ack_req, cov_lock_wait, wakes_sent);
    $display("retransmission timer arms %0d, %0d of them for the probe, %0d at walk ends", n_arm,
             n_arm_probe, n_arm_walk);
    $display("pull data past a full push-data window %0d, label copies %0d", cov_pdata_past_push,
             n_label);
    $display("resend walks %0d, %0d cut short, %0d with the base moved under the cursor", cov_walks,
             cov_stale_walk, cov_behind_walk);
    $display("walks of one packet: %0d of a kept packet, %0d of another", cov_kept_walk[1],
             cov_kept_walk[0]);
    $display("merged walks %0d, %0d RSN reads, %0d fills marked by walks", cov_merged, n_self_rd,
             cov_fills);
    $display("walks parked beside a window that waits for its kept packet %0d", cov_parked);
    $display("ring order: %0d pops checked, %0d wakes during a round", ring_pops_checked,
             ring_wakes_mid_round);
    $display("rate results during a pick that would park %0d, blocked connections woken %0d",
             cov_rate_requeue, cov_rate_wake);
    if (cov_blocked == 0 || cov_pacer == 0 || retx_seen == 0 || cov_ack_req == 0 || n_arm_probe == 0 ||
        n_arm == n_arm_probe ||
        ring_pops_checked == 0 || ring_wakes_mid_round == 0 ||
        cov_pdata_past_push == 0 || cov_walks != 12 || cov_stale_walk == 0 || cov_behind_walk == 0 ||
        cov_merged != 2 || cov_parked != 4 || n_self_rd == 0 || share_cases != 4 ||
        cov_kept_walk[0] == 0 || cov_kept_walk[1] == 0 ||
        n_label == 0 || cov_rate_requeue == 0 || cov_rate_wake == 0) begin
      fail("a scenario was not reached");
    end
    if (u_ctx.errors != 0) fail("context model reported errors");
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED: %s", first_error);
      $fatal(1);
    end
    $finish;
  end

  // No port takes a transfer before init ends, after every reset
  always @(posedge clk) begin
    if (rst_n && !init_done &&
        (setup_ready || retx_ready || rue_ready || (wake_ready != '0) || ctx_req_valid)) begin
      fail("transfer before init");
    end
  end

  // Output backpressure
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_ready <= 1'b0;
    else cmd_ready <= ($urandom % 100) < cmd_pct;
  end

  // ===========================================================================
  // Ring order model
  // ===========================================================================

  // Pops are checked against two round lists kept from the ring's appends.
  // A wake or a wake by a rate-update result joins the next round, and a
  // pick's requeue joins the current round only when the rounds moved on
  // since its pop. A round starts only when no pick of an earlier round is
  // still running. A pacer insert ends the check until the next reset. The
  // ring's requesters are the three wakes, the picks and the rate-update path.
  localparam int RQ_PICK_LO = 3;

  int  ring_cur     [$];
  int  ring_next    [$];
  int  ring_round;
  int  ring_pop_round[NC];
  bit  ring_live;
  bit  ring_op_pend;
  int  ring_op_src;
  int  ring_op_conn;
  bit  ring_op_pace;
  int  ring_pops_checked;
  int  ring_wakes_mid_round;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_cur.delete();
      ring_next.delete();
      ring_round   = 0;
      ring_live    = 1'b1;
      ring_op_pend = 1'b0;
    end else if (ring_live) begin
      bit cur_empty, next_full, to_cur, round_hold;
      cur_empty = (ring_cur.size() == 0);
      next_full = (ring_next.size() != 0);
      to_cur    = 1'b0;

      // Pop of the ring head
      if (dut.u_ring.pop) begin
        int c;
        c = int'(dut.u_ring.pop_conn_o);
        if (ring_cur.size() == 0) begin
          fail($sformatf("ring: conn %0d popped from an empty round", c));
        end else begin
          if (ring_cur[0] != c) begin
            fail($sformatf("ring: conn %0d popped, conn %0d expected", c, ring_cur[0]));
          end
          void'(ring_cur.pop_front());
        end
        ring_pop_round[c] = ring_round;
        ring_pops_checked++;
      end

      // Append of the operation taken in an earlier cycle
      if (dut.u_ring.op_fire) begin
        if (!ring_op_pend) fail("ring: an operation applied that was never taken");
        ring_op_pend = 1'b0;
        if (ring_op_pace) begin
          ring_live = 1'b0;
        end else if ((ring_op_src >= RQ_PICK_LO) && (ring_op_src < $bits(dut.u_ring.grant) - 2)) begin
          to_cur = (ring_pop_round[ring_op_conn] != ring_round);
        end else if ((ring_cur.size() != 0) && (ring_round != 0)) begin
          ring_wakes_mid_round++;
        end
        if (ring_live) begin
          if (to_cur) ring_cur.push_back(ring_op_conn);
          else ring_next.push_back(ring_op_conn);
        end
      end

      // A pick of an earlier round, or its requeue not yet applied, holds
      // the next round back
      round_hold = ring_op_pend && !ring_op_pace && (ring_op_src >= RQ_PICK_LO) &&
                   (ring_op_src < $bits(dut.u_ring.grant) - 2) &&
                   (ring_pop_round[ring_op_conn] != ring_round);
      for (int p = 0; p < $bits(dut.pk_free); p++) begin
        if (!dut.pk_free[p] && !dut.pk_rs[p] && (int'(dut.pk_round[p]) != ring_round)) begin
          round_hold = 1'b1;
        end
      end

      // Operation taken at the ring's input
      if (dut.u_ring.op_take) begin
        if (ring_op_pend && !dut.u_ring.op_fire) fail("ring: two operations taken at once");
        ring_op_pend = 1'b1;
        for (int i = 0; i < $bits(dut.u_ring.grant); i++) begin
          if (dut.u_ring.grant[i]) begin
            ring_op_src  = i;
            ring_op_conn = int'(dut.u_ring.op_conn_i[i]);
            ring_op_pace = dut.u_ring.op_pace_i[i];
          end
        end
      end

      // The next round starts once the current one was empty
      if (ring_live && cur_empty && next_full && !to_cur && !round_hold) begin
        ring_cur   = ring_next;
        ring_next.delete();
        ring_round = (ring_round + 1) % 16;
      end
    end
  end

  // Watchdog
  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog at cycle %0d", cyc);
    $fatal(1);
  end

endmodule
