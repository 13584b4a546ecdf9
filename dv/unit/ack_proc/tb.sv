// =============================================================================
// tb.sv : acknowledgment processor unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned NUM_CONN = 16;
  localparam int unsigned POOL = 64;
  localparam int unsigned DATA_WIN = 16;
  localparam int unsigned REQ_WIN = 8;
  localparam int unsigned MAX_CYCLES = 800000;
  localparam int unsigned HDR_W = HDR_EACK_B * 8;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  cfg_t            cfg;
  logic [TS_W-1:0] ts;
  logic rx_valid, rx_ready;
  rx_ctrl_t rx;
  logic done_valid, done_ready;
  tx_done_t done;
  logic td_valid, td_ready, td_done;
  conn_t td_conn;
  logic ctx_req_valid, ctx_req_ready, ctx_rsp_valid, ctx_wr_valid;
  ctx_op_e ctx_req_op;
  conn_t ctx_req_conn, ctx_wr_conn;
  tx_ctx_t ctx_req_wdata, ctx_rsp_data, ctx_wr_data;
  logic [$bits(tx_ctx_t)-1:0] ctx_rsp_bits;
  logic st_rd_valid, st_rd_ready, st_rsp_valid;
  desc_t                            st_rd_desc;
  logic  [$bits(desc_static_t)-1:0] st_rsp_bits;
  logic psn_rd_valid, psn_rd_ready, psn_rsp_valid;
  desc_t                         psn_rd_desc;
  logic  [$bits(desc_psn_t)-1:0] psn_rsp_bits;
  logic lk_rd_valid, lk_rd_ready, lk_rsp_valid;
  desc_t              lk_rd_desc;
  logic  [DESC_W+1:0] lk_rsp_bits;
  logic time_rd_valid, ack_wr_valid, ack_rd_valid, lk_wr_valid;
  desc_t time_rd_desc, ack_wr_desc, ack_rd_desc, lk_wr_desc, lk_wr_next;
  desc_ack_t ack_wr_data;
  logic cpl_valid, cpl_ready;
  cpl_evt_t cpl;
  logic retx_valid, retx_ready;
  retx_req_t retx;
  logic wake_valid, wake_ready;
  conn_t wake_conn;
  logic rue_valid, rue_ready;
  rue_evt_t rue;
  logic ctrl_valid, ctrl_ready;
  ctrl_pkt_t ctrl;
  logic tmr_valid, tmr_ready;
  tmr_cmd_t tmr;
  logic exp_valid, exp_ready;
  tmr_exp_t exp_evt;
  logic ref_valid, ref_ready;
  ref_msg_t              ref_msg;
  logic                  err_valid;
  err_evt_t              err;
  logic     [ST_NUM-1:0] stat_inc;

  assign ctx_rsp_data = tx_ctx_t'(ctx_rsp_bits);

  hrm_ack_proc #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .DATA_WIN(DATA_WIN),
      .REQ_WIN (REQ_WIN)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .ts_i            (ts),
      .rx_valid_i      (rx_valid),
      .rx_ready_o      (rx_ready),
      .rx_i            (rx),
      .done_valid_i    (done_valid),
      .done_ready_o    (done_ready),
      .done_i          (done),
      .td_valid_i      (td_valid),
      .td_ready_o      (td_ready),
      .td_conn_i       (td_conn),
      .td_done_o       (td_done),
      .ctx_req_valid_o (ctx_req_valid),
      .ctx_req_ready_i (ctx_req_ready),
      .ctx_req_op_o    (ctx_req_op),
      .ctx_req_conn_o  (ctx_req_conn),
      .ctx_req_wdata_o (ctx_req_wdata),
      .ctx_rsp_valid_i (ctx_rsp_valid),
      .ctx_rsp_data_i  (ctx_rsp_data),
      .ctx_wr_valid_o  (ctx_wr_valid),
      .ctx_wr_conn_o   (ctx_wr_conn),
      .ctx_wr_data_o   (ctx_wr_data),
      .st_rd_valid_o   (st_rd_valid),
      .st_rd_ready_i   (st_rd_ready),
      .st_rd_desc_o    (st_rd_desc),
      .st_rsp_valid_i  (st_rsp_valid),
      .st_rsp_data_i   (desc_static_t'(st_rsp_bits)),
      .psn_rd_valid_o  (psn_rd_valid),
      .psn_rd_ready_i  (psn_rd_ready),
      .psn_rd_desc_o   (psn_rd_desc),
      .psn_rsp_valid_i (psn_rsp_valid),
      .psn_rsp_data_i  (desc_psn_t'(psn_rsp_bits)),
      .time_rd_valid_o (time_rd_valid),
      .time_rd_ready_i (1'b1),
      .time_rd_desc_o  (time_rd_desc),
      .time_rsp_valid_i(1'b0),
      .time_rsp_data_i ('0),
      .ack_wr_valid_o  (ack_wr_valid),
      .ack_wr_desc_o   (ack_wr_desc),
      .ack_wr_data_o   (ack_wr_data),
      .ack_rd_valid_o  (ack_rd_valid),
      .ack_rd_ready_i  (1'b1),
      .ack_rd_desc_o   (ack_rd_desc),
      .ack_rsp_valid_i (1'b0),
      .ack_rsp_data_i  ('0),
      .lk_rd_valid_o   (lk_rd_valid),
      .lk_rd_ready_i   (lk_rd_ready),
      .lk_rd_desc_o    (lk_rd_desc),
      .lk_rsp_valid_i  (lk_rsp_valid),
      .lk_rsp_next_i   (lk_rsp_bits[DESC_W-1:0]),
      .lk_rsp_kind_i   (desc_kind_e'(lk_rsp_bits[DESC_W+:2])),
      .lk_wr_valid_o   (lk_wr_valid),
      .lk_wr_ready_i   (1'b1),
      .lk_wr_desc_o    (lk_wr_desc),
      .lk_wr_next_o    (lk_wr_next),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl),
      .retx_valid_o    (retx_valid),
      .retx_ready_i    (retx_ready),
      .retx_o          (retx),
      .wake_valid_o    (wake_valid),
      .wake_ready_i    (wake_ready),
      .wake_conn_o     (wake_conn),
      .rue_valid_o     (rue_valid),
      .rue_ready_i     (rue_ready),
      .rue_o           (rue),
      .ctrl_valid_o    (ctrl_valid),
      .ctrl_ready_i    (ctrl_ready),
      .ctrl_o          (ctrl),
      .tmr_valid_o     (tmr_valid),
      .tmr_ready_i     (tmr_ready),
      .tmr_cmd_o       (tmr),
      .exp_valid_i     (exp_valid),
      .exp_ready_o     (exp_ready),
      .exp_i           (exp_evt),
      .ref_valid_o     (ref_valid),
      .ref_ready_i     (ref_ready),
      .ref_o           (ref_msg),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .stat_inc_o      (stat_inc)
  );

  tb_ctx_model #(
      .NUM_CONN(NUM_CONN),
      .WIDTH   ($bits(tx_ctx_t))
  ) u_ctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_i(1'b1),
      .req_valid_i(ctx_req_valid),
      .req_ready_o(ctx_req_ready),
      .req_op_i   (ctx_req_op),
      .req_conn_i (ctx_req_conn),
      .req_wdata_i(ctx_req_wdata),
      .rsp_valid_o(ctx_rsp_valid),
      .rsp_data_o (ctx_rsp_bits),
      .wr_valid_i (ctx_wr_valid),
      .wr_conn_i  (ctx_wr_conn),
      .wr_data_i  (ctx_wr_data)
  );

  tb_desc_model #(
      .WIDTH($bits(desc_static_t))
  ) u_static (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_valid_i (st_rd_valid),
      .rd_ready_o (st_rd_ready),
      .rd_desc_i  (st_rd_desc),
      .rsp_valid_o(st_rsp_valid),
      .rsp_data_o (st_rsp_bits)
  );

  tb_desc_model #(
      .WIDTH($bits(desc_psn_t))
  ) u_psn (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_valid_i (psn_rd_valid),
      .rd_ready_o (psn_rd_ready),
      .rd_desc_i  (psn_rd_desc),
      .rsp_valid_o(psn_rsp_valid),
      .rsp_data_o (psn_rsp_bits)
  );

  tb_desc_model #(
      .WIDTH(DESC_W + 2)
  ) u_link (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_valid_i (lk_rd_valid),
      .rd_ready_o (lk_rd_ready),
      .rd_desc_i  (lk_rd_desc),
      .rsp_valid_o(lk_rsp_valid),
      .rsp_data_o (lk_rsp_bits)
  );

  // ===========================================================================
  // Checker basics
  // ===========================================================================

  longint cycle;
  bit     failed;
  int     bp_pct;
  int     ops;
  int     op_count[string];

  task automatic fail(string why);
    if (!failed) begin
      failed = 1;
      $display("TEST FAILED: %s", why);
      $error("%s", why);
      $finish;
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MAX_CYCLES)) fail("watchdog");
    if (u_ctx.errors != 0) fail("context store protocol");
    if (rst_n && (time_rd_valid || ack_wr_valid || ack_rd_valid || lk_wr_valid || ctrl_valid)) begin
      fail("unexpected request on an unused port");
    end
  end

  // ===========================================================================
  // Output sinks
  // ===========================================================================

  cpl_evt_t  got_cpl     [$];
  ref_msg_t  got_ref     [$];
  retx_req_t got_retx    [$];
  conn_t     got_wake    [$];
  rue_evt_t  got_rue     [$];
  tmr_cmd_t  got_tmr     [$];
  err_evt_t  got_err     [$];
  int        got_td_done;
  int        send_refs   [int];

  always @(posedge clk) begin
    cpl_ready  <= ($urandom_range(0, 99) >= bp_pct);
    ref_ready  <= ($urandom_range(0, 99) >= bp_pct);
    retx_ready <= ($urandom_range(0, 99) >= bp_pct);
    wake_ready <= ($urandom_range(0, 99) >= bp_pct);
    rue_ready  <= ($urandom_range(0, 99) >= bp_pct);
    tmr_ready  <= ($urandom_range(0, 99) >= bp_pct);
    ctrl_ready <= 1'b1;
    if (rst_n) begin
      if (cpl_valid && cpl_ready) got_cpl.push_back(cpl);
      if (ref_valid && ref_ready) begin
        got_ref.push_back(ref_msg);
        if ((ref_msg.kind == REF_SEND) && ref_msg.take) send_refs[int'(ref_msg.desc)]++;
      end
      if (retx_valid && retx_ready) begin
        got_retx.push_back(retx);
        // The send reference must already be taken
        if (send_refs[int'(retx.desc)] == 0) begin
          fail($sformatf("retransmission %p before its send reference", retx));
        end else begin
          send_refs[int'(retx.desc)]--;
        end
      end
      if (wake_valid && wake_ready) got_wake.push_back(wake_conn);
      if (rue_valid && rue_ready) got_rue.push_back(rue);
      if (tmr_valid && tmr_ready) got_tmr.push_back(tmr);
      if (err_valid) got_err.push_back(err);
      if (td_done) got_td_done++;
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    desc_kind_e kind;
    int         conn;
    gen_t       gen;
    win_e       win;
    seq_t       psn;
  } dinfo_t;

  localparam int L_PUSH = 0;
  localparam int L_PULL = 1;
  localparam int L_PDATA = 2;
  localparam int L_REQ = 3;
  localparam int L_DATA = 4;

  dinfo_t    dinfo       [    POOL];
  int        free_q      [       $];
  tx_ctx_t   mctx        [NUM_CONN];
  int        lists       [NUM_CONN] [5][$];
  // RNR slot of each connection, as the DUT keeps it: the earliest refused
  // packet of one window, untouched by setup and cleared by a list walk
  bit        s_valid     [NUM_CONN];
  win_e      s_win       [NUM_CONN];
  seq_t      s_psn       [NUM_CONN];
  int        s_desc      [NUM_CONN];

  cpl_evt_t  exp_cpl     [       $];
  ref_msg_t  exp_ref     [       $];
  retx_req_t exp_retx    [       $];
  conn_t     exp_wake    [       $];
  rue_evt_t  exp_rue     [       $];
  tmr_cmd_t  exp_tmr     [       $];
  err_evt_t  exp_err     [       $];
  int        exp_td_done;

  function automatic time_t now32();
    return ts[31:0];
  endfunction

  function automatic bit in_win(seq_t una, seq_t next, seq_t psn);
    return seq_le(una, psn) && seq_lt(psn, next);
  endfunction

  function automatic pkt_type_e pkt_for(desc_kind_e kind);
    case (kind)
      DK_PULL_REQ:  return PKT_PULL_REQ;
      DK_PULL_DATA: return PKT_PULL_DATA;
      DK_RESYNC:    return PKT_RESYNC;
      default:      return PKT_PUSH_DATA;
    endcase
  endfunction

  function automatic time_t rto_for(logic [3:0] backoff);
    longint value;
    value = longint'(cfg.rto_min_ns) << backoff;
    if (value > longint'(cfg.rto_max_ns)) value = longint'(cfg.rto_max_ns);
    return time_t'(value);
  endfunction

  // Mirror list queues into the model context
  task automatic sync_lists(int c);
    list_t l;
    for (int k = 0; k < 5; k++) begin
      case (k)
        L_PUSH:  l = mctx[c].push_q;
        L_PULL:  l = mctx[c].pull_q;
        L_PDATA: l = mctx[c].pdata_q;
        L_REQ:   l = mctx[c].win[WIN_REQ].out;
        default: l = mctx[c].win[WIN_DATA].out;
      endcase
      if (lists[c][k].size() == 0) begin
        l.valid = 1'b0;
      end else begin
        l.valid = 1'b1;
        l.head  = desc_t'(lists[c][k][0]);
        l.tail  = desc_t'(lists[c][k][$]);
      end
      case (k)
        L_PUSH:  mctx[c].push_q = l;
        L_PULL:  mctx[c].pull_q = l;
        L_PDATA: mctx[c].pdata_q = l;
        L_REQ:   mctx[c].win[WIN_REQ].out = l;
        default: mctx[c].win[WIN_DATA].out = l;
      endcase
    end
    if (lists[c][L_PUSH].size() != 0) begin
      mctx[c].push_q_head_pull = (dinfo[lists[c][L_PUSH][0]].kind == DK_PULL_REQ);
    end
  endtask

  task automatic backdoor_store(int c);
    u_ctx.mem[c] = mctx[c];
  endtask

  // Scheduler and intake stand-in: place a descriptor on a list
  task automatic append(int c, int k, desc_kind_e kind);
    int d, prev;
    desc_static_t st;
    desc_psn_t ps;
    if (free_q.size() == 0) return;
    d = free_q.pop_front();
    dinfo[d].kind = kind;
    dinfo[d].conn = c;
    dinfo[d].gen = mctx[c].gen;
    dinfo[d].win = (k == L_REQ) ? WIN_REQ : WIN_DATA;
    dinfo[d].psn = '0;
    if (k == L_DATA) begin
      dinfo[d].psn = mctx[c].win[WIN_DATA].next;
      mctx[c].win[WIN_DATA].next++;
    end else if (k == L_REQ) begin
      dinfo[d].psn = mctx[c].win[WIN_REQ].next;
      mctx[c].win[WIN_REQ].next++;
    end
    st              = '0;
    st.kind         = kind;
    st.conn         = conn_t'(c);
    st.gen          = mctx[c].gen;
    st.rsn          = seq_t'($urandom());
    u_static.mem[d] = st;
    ps.window       = dinfo[d].win;
    ps.psn          = dinfo[d].psn;
    u_psn.mem[d]    = ps;
    if (lists[c][k].size() != 0) begin
      prev = lists[c][k][$];
      u_link.mem[prev] = {2'(kind), desc_t'(d)};
    end
    u_link.mem[d] = {2'($urandom()), desc_t'($urandom())};
    lists[c][k].push_back(d);
    sync_lists(c);
  endtask

  task automatic setup_conn(int c);
    tx_ctx_t t;
    for (int k = 0; k < 5; k++) begin
      for (int i = 0; i < lists[c][k].size(); i++) free_q.push_back(lists[c][k][i]);
      lists[c][k].delete();
    end
    t            = '0;
    t.state      = CONN_OPEN;
    t.gen        = gen_t'($urandom());
    t.ordered    = 1'($urandom());
    t.remote_cid = $urandom();
    t.flow_label = flow_label_t'($urandom());
    t.req_win    = RWIN_W'(REQ_WIN);
    t.data_win   = DWIN_W'(DATA_WIN);
    t.next_rsn   = seq_t'($urandom());
    t.win[WIN_REQ].next   = ($urandom_range(0, 1) != 0) ? seq_t'($urandom()) : 24'hFFFFFC;
    t.win[WIN_REQ].una    = t.win[WIN_REQ].next;
    t.win[WIN_DATA].next  = ($urandom_range(0, 1) != 0) ? seq_t'($urandom()) : 24'hFFFFFA;
    t.win[WIN_DATA].una   = t.win[WIN_DATA].next;
    case ($urandom_range(
        0, 2
    ))
      0: t.sched = SCH_IDLE;
      1: t.sched = SCH_BLOCKED;
      default: t.sched = SCH_RING;
    endcase
    mctx[c] = t;
    sync_lists(c);
    backdoor_store(c);
  endtask

  // Send side of a window: fill up to a random count
  task automatic send_some(int c);
    int n;
    if (mctx[c].state != CONN_OPEN) return;
    n = $urandom_range(0, 6);
    for (int i = 0; i < n; i++) begin
      if ((lists[c][L_DATA].size() < int'(DATA_WIN)) && ($urandom_range(0, 2) != 0)) begin
        append(c, L_DATA, ($urandom_range(0, 3) == 0) ? DK_PULL_DATA : DK_PUSH);
      end else if (lists[c][L_REQ].size() < int'(REQ_WIN)) begin
        append(c, L_REQ, DK_PULL_REQ);
      end
    end
    if ($urandom_range(0, 3) == 0)
      append(c, L_PUSH, ($urandom_range(0, 1) != 0) ? DK_PUSH : DK_PULL_REQ);
    if ($urandom_range(0, 5) == 0) append(c, L_PULL, DK_PULL_REQ);
    if ($urandom_range(0, 5) == 0) append(c, L_PDATA, DK_PULL_DATA);
    if ($urandom_range(0, 4) == 0) mctx[c].sched = SCH_BLOCKED;
    backdoor_store(c);
  endtask

  // Expected effect of one send of descriptor d
  task automatic expect_send(int c, int d, bit fill, bit herr = 1'b0);
    retx_req_t r;
    exp_ref.push_back('{desc: desc_t'(d), kind: REF_SEND, take: 1'b1});
    r            = '0;
    r.desc       = desc_t'(d);
    r.conn       = conn_t'(c);
    r.remote_cid = mctx[c].remote_cid;
    r.flow_label = mctx[c].flow_label;
    r.pkt_type   = fill ? PKT_RESYNC : pkt_for(dinfo[d].kind);
    r.window     = dinfo[d].win;
    r.psn        = dinfo[d].psn;
    r.retx       = 1'b1;
    r.ack_req    = 1'b1;
    r.ordered    = mctx[c].ordered;
    r.host_err   = herr;
    exp_retx.push_back(r);
    if (dinfo[d].win == WIN_REQ) begin
      if (!mctx[c].win[WIN_REQ].retx_valid || seq_lt(mctx[c].win[WIN_REQ].retx_hi, dinfo[d].psn)) begin
        mctx[c].win[WIN_REQ].retx_hi = dinfo[d].psn;
      end
      mctx[c].win[WIN_REQ].retx_valid = 1'b1;
    end else begin
      if (!mctx[c].win[WIN_DATA].retx_valid || seq_lt(mctx[c].win[WIN_DATA].retx_hi, dinfo[d].psn)) begin
        mctx[c].win[WIN_DATA].retx_hi = dinfo[d].psn;
      end
      mctx[c].win[WIN_DATA].retx_valid = 1'b1;
    end
  endtask

  function automatic bit desc_live(int c, int d);
    if ((d < 0) || (d >= int'(POOL))) return 0;
    if ((dinfo[d].conn != c) || (dinfo[d].gen != mctx[c].gen)) return 0;
    if (dinfo[d].win == WIN_REQ) return in_win(mctx[c].win[WIN_REQ].una, mctx[c].win[WIN_REQ].next, dinfo[d].psn);
    return in_win(mctx[c].win[WIN_DATA].una, mctx[c].win[WIN_DATA].next, dinfo[d].psn);
  endfunction

  // Every packet of a window list from position j on goes again
  task automatic expect_resend(int c, int l, int j0);
    for (int j = j0; j < lists[c][l].size(); j++) expect_send(c, lists[c][l][j], 1'b0);
  endtask

  task automatic expect_walk(int c, cpl_status_e status);
    int order[5] = '{L_PUSH, L_PULL, L_PDATA, L_REQ, L_DATA};
    s_valid[c] = 1'b0;
    for (int i = 0; i < 5; i++) begin
      for (int j = 0; j < lists[c][order[i]].size(); j++) begin
        int d;
        d = lists[c][order[i]][j];
        exp_ref.push_back('{desc: desc_t'(d), kind: REF_LIST, take: 1'b0});
        // Teardown closes transactions in the initiator layer, not here
        if (((dinfo[d].kind == DK_PUSH) || (dinfo[d].kind == DK_PULL_REQ)) &&
            (status != CPL_CLOSED)) begin
          exp_cpl.push_back('{desc: desc_t'(d), conn: conn_t'(c), status: status, code: 8'd0});
        end
      end
    end
    for (int k = 0; k < 5; k++) begin
      for (int i = 0; i < lists[c][k].size(); i++) free_q.push_back(lists[c][k][i]);
      lists[c][k].delete();
    end
    mctx[c].push_q.valid   = 1'b0;
    mctx[c].pull_q.valid   = 1'b0;
    mctx[c].pdata_q.valid  = 1'b0;
    mctx[c].win[WIN_REQ].out.valid  = 1'b0;
    mctx[c].win[WIN_DATA].out.valid = 1'b0;
    mctx[c].pulls_held     = '0;
    exp_tmr.push_back('{op: TMR_CANCEL, kind: TMR_RETX, index: CONN_W'(c), gen: mctx[c].gen,
                      expiry: '0});
    exp_tmr.push_back('{op: TMR_CANCEL, kind: TMR_RNR, index: CONN_W'(c), gen: mctx[c].gen,
                      expiry: '0});
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive_rx(int c, logic [HDR_W-1:0] hdr);
    rx_valid   <= 1'b1;
    rx.conn    <= conn_t'(c);
    rx.arrival <= now32();
    rx.hdr     <= hdr;
    @(posedge clk);
    while (!rx_ready) @(posedge clk);
    rx_valid <= 1'b0;
  endtask

  task automatic drive_exp(tmr_kind_e kind, int c, gen_t gen);
    exp_valid     <= 1'b1;
    exp_evt.kind  <= kind;
    exp_evt.index <= CONN_W'(c);
    exp_evt.gen   <= gen;
    @(posedge clk);
    while (!exp_ready) @(posedge clk);
    exp_valid <= 1'b0;
  endtask

  task automatic drive_done(int c, int d, bit read_err);
    done_valid    <= 1'b1;
    done.conn     <= conn_t'(c);
    done.desc     <= desc_t'(d);
    done.read_err <= read_err;
    @(posedge clk);
    while (!done_ready) @(posedge clk);
    done_valid <= 1'b0;
  endtask

  task automatic drive_td(int c);
    td_valid <= 1'b1;
    td_conn  <= conn_t'(c);
    @(posedge clk);
    while (!td_ready) @(posedge clk);
    td_valid <= 1'b0;
  endtask

  // Quiet: engine idle, lock released, no output pending
  task automatic wait_quiet();
    int quiet, spins;
    quiet = 0;
    spins = 0;
    while (quiet < 4) begin
      @(posedge clk);
      spins++;
      if (spins > 5000) fail("operation never finished");
      if ((dut.state_q == 0) && !cpl_valid && !ref_valid && !retx_valid && !wake_valid &&
          !rue_valid && !tmr_valid && !ctx_req_valid && !rx_valid && !exp_valid && !td_valid &&
          !done_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic compare(string what);
    if (got_cpl != exp_cpl)
      fail($sformatf("%s: completions %p expected %p", what, got_cpl, exp_cpl));
    if (got_ref != exp_ref)
      fail($sformatf("%s: references %p expected %p", what, got_ref, exp_ref));
    if (got_retx != exp_retx) fail($sformatf("%s: sends %p expected %p", what, got_retx, exp_retx));
    if (got_wake != exp_wake) fail($sformatf("%s: wakes %p expected %p", what, got_wake, exp_wake));
    if (got_rue != exp_rue)
      fail($sformatf("%s: rate events %p expected %p", what, got_rue, exp_rue));
    if (got_tmr != exp_tmr) fail($sformatf("%s: timers %p expected %p", what, got_tmr, exp_tmr));
    if (got_err != exp_err)
      fail($sformatf("%s: error events %p expected %p", what, got_err, exp_err));
    if (got_td_done != exp_td_done) fail($sformatf("%s: teardown done count", what));
    for (int c = 0; c < NUM_CONN; c++) begin
      if (u_ctx.locked[c]) fail($sformatf("%s: connection %0d still locked", what, c));
      if (tx_ctx_t'(u_ctx.mem[c]) != mctx[c]) begin
        fail($sformatf(
             "%s: context %0d is %p expected %p", what, c, tx_ctx_t'(u_ctx.mem[c]), mctx[c]));
      end
    end
    got_cpl.delete();
    got_ref.delete();
    got_retx.delete();
    got_wake.delete();
    got_rue.delete();
    got_tmr.delete();
    got_err.delete();
    exp_cpl.delete();
    exp_ref.delete();
    exp_retx.delete();
    exp_wake.delete();
    exp_rue.delete();
    exp_tmr.delete();
    exp_err.delete();
    ops++;
    op_count[what]++;
  endtask

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  task automatic op_ack(int c);
    hdr_ack_t  h;
    hdr_eack_t e;
    int nd, nr, rd, rr, pick;
    bit progress, sample, karn, echo_new;
    time_t rtt;
    nd = lists[c][L_DATA].size();
    nr = lists[c][L_REQ].size();
    rd = $urandom_range(0, nd);
    rr = $urandom_range(0, nr);
    h = '0;
    h.dst_cid = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type = ($urandom_range(0, 1) != 0) ? PKT_BACK : PKT_EACK;
    h.data_cum = mctx[c].win[WIN_DATA].una + seq_t'(rd);
    h.req_cum = mctx[c].win[WIN_REQ].una + seq_t'(rr);
    pick = $urandom_range(0, 9);
    if (pick == 0) h.data_cum = mctx[c].win[WIN_DATA].una - seq_t'($urandom_range(1, 5));
    if (pick == 1) h.req_cum = mctx[c].win[WIN_REQ].next + seq_t'($urandom_range(1, 5));
    if (pick == 0) rd = 0;
    if (pick == 1) rr = 0;
    h.flags.window = ($urandom_range(0, 3) == 0) ? WIN_REQ : WIN_DATA;
    h.echo_psn = (h.flags.window == WIN_REQ) ? h.req_cum - 1 : h.data_cum - 1;
    if ($urandom_range(0, 3) == 0) h.echo_psn = h.echo_psn - seq_t'($urandom_range(0, 8));
    h.echo_t1 = {32'($urandom()), now32() - 32'($urandom_range(100, 20000))};
    h.hold_ns = 32'($urandom_range(0, 3000));

    if (mctx[c].state == CONN_OPEN) begin
      karn = (h.flags.window == WIN_REQ) ?
          (mctx[c].win[WIN_REQ].retx_valid && seq_le(h.echo_psn, mctx[c].win[WIN_REQ].retx_hi)) :
          (mctx[c].win[WIN_DATA].retx_valid && seq_le(h.echo_psn, mctx[c].win[WIN_DATA].retx_hi));
      // Only an echo that this ACK newly acknowledges gives a sample
      echo_new = (h.flags.window == WIN_REQ) ?
          (int'(seq_t'(h.echo_psn - mctx[c].win[WIN_REQ].una)) < rr) :
          (int'(seq_t'(h.echo_psn - mctx[c].win[WIN_DATA].una)) < rd);
      for (int i = 0; i < rd; i++) begin
        int d;
        d = lists[c][L_DATA].pop_front();
        exp_ref.push_back('{desc: desc_t'(d), kind: REF_LIST, take: 1'b0});
        if (dinfo[d].kind == DK_PUSH) begin
          exp_cpl.push_back('{desc: desc_t'(d), conn: conn_t'(c), status: CPL_OK, code: 8'd0});
        end
        free_q.push_back(d);
      end
      for (int i = 0; i < rr; i++) begin
        int d;
        d = lists[c][L_REQ].pop_front();
        exp_ref.push_back('{desc: desc_t'(d), kind: REF_LIST, take: 1'b0});
        free_q.push_back(d);
      end
      // Emptied lists keep their old head and tail
      if (lists[c][L_DATA].size() != 0) mctx[c].win[WIN_DATA].out.head = desc_t'(lists[c][L_DATA][0]);
      else mctx[c].win[WIN_DATA].out.valid = 1'b0;
      if (lists[c][L_REQ].size() != 0) mctx[c].win[WIN_REQ].out.head = desc_t'(lists[c][L_REQ][0]);
      else mctx[c].win[WIN_REQ].out.valid = 1'b0;
      mctx[c].win[WIN_DATA].una += seq_t'(rd);
      mctx[c].win[WIN_REQ].una += seq_t'(rr);
      progress = (rd + rr) > 0;
      sample   = progress && !karn && echo_new;
      if (mctx[c].win[WIN_DATA].retx_valid && seq_lt(mctx[c].win[WIN_DATA].retx_hi, mctx[c].win[WIN_DATA].una)) begin
        mctx[c].win[WIN_DATA].retx_valid = 1'b0;
      end
      if (mctx[c].win[WIN_REQ].retx_valid && seq_lt(mctx[c].win[WIN_REQ].retx_hi, mctx[c].win[WIN_REQ].una)) begin
        mctx[c].win[WIN_REQ].retx_valid = 1'b0;
      end
      if (progress) begin
        mctx[c].rto_backoff = '0;
        mctx[c].retries     = '0;
        if (mctx[c].sched == SCH_BLOCKED) begin
          mctx[c].sched = SCH_RING;
          exp_wake.push_back(conn_t'(c));
        end
        if ((mctx[c].win[WIN_DATA].una == mctx[c].win[WIN_DATA].next) && (mctx[c].win[WIN_REQ].una == mctx[c].win[WIN_REQ].next)) begin
          exp_tmr.push_back('{op: TMR_CANCEL, kind: TMR_RETX, index: CONN_W'(c),
                            gen: mctx[c].gen, expiry: '0});
        end else begin
          exp_tmr.push_back('{op: TMR_ARM, kind: TMR_RETX, index: CONN_W'(c), gen: mctx[c].gen,
                            expiry: now32() + rto_for(4'd0)});
        end
        rtt = now32() - h.echo_t1[31:0];
        exp_rue.push_back('{conn: conn_t'(c), kind: RUE_ACK, sample_valid: sample,
                          fabric_ns: (rtt > h.hold_ns) ? rtt - h.hold_ns : '0, host_ns: h.hold_ns,
                          acked: 12'(rd), now: now32()});
      end
    end
    e          = '0;
    e.ack      = h;
    e.data_ack = {$urandom(), $urandom(), $urandom(), $urandom()};
    drive_rx(c, (h.pkt_type == PKT_EACK) ? HDR_W'(e) : HDR_W'(h));
    wait_quiet();
    compare("ack");
  endtask

  task automatic op_nack(int c, nack_kind_e kind);
    hdr_nack_t h;
    int d, pick;
    bit valid;
    d = -1;
    if ((lists[c][L_DATA].size() != 0) && ($urandom_range(0, 2) != 0)) begin
      d = lists[c][L_DATA][$urandom_range(0, lists[c][L_DATA].size()-1)];
    end else if (lists[c][L_REQ].size() != 0) begin
      d = lists[c][L_REQ][$urandom_range(0, lists[c][L_REQ].size()-1)];
    end else begin
      d = $urandom_range(0, POOL - 1);
    end
    h              = '0;
    h.dst_cid      = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type     = PKT_NACK;
    h.kind         = kind;
    h.code         = 8'($urandom());
    h.psn          = dinfo[d].psn;
    h.flags.window = dinfo[d].win;
    h.retry_ns     = 32'($urandom_range(100, 50000));
    h.handle       = 32'(d);
    pick           = $urandom_range(0, 9);
    if (pick == 0) h.psn = h.psn + 1;
    if (pick == 1) h.handle = 32'(POOL + 3);
    if (pick == 2) h.flags.window = (h.flags.window == WIN_REQ) ? WIN_DATA : WIN_REQ;
    valid = (mctx[c].state == CONN_OPEN) && (pick > 2) && desc_live(c, d);
    // OOS needs no match: every outstanding packet goes again
    if ((kind == NACK_OOS) && (mctx[c].state == CONN_OPEN)) begin
      expect_resend(c, L_DATA, 0);
      expect_resend(c, L_REQ, 0);
    end
    if (valid) begin
      case (kind)
        NACK_RNR, NACK_RESOURCE: begin
          exp_tmr.push_back('{op: TMR_ARM, kind: TMR_RNR, index: CONN_W'(c), gen: mctx[c].gen,
                            expiry: now32() + h.retry_ns});
          exp_rue.push_back('{conn: conn_t'(c), kind: RUE_NACK, sample_valid: 1'b0,
                            fabric_ns: '0, host_ns: '0, acked: '0, now: now32()});
          if (!(s_valid[c] && (s_win[c] == dinfo[d].win) &&
                seq_le((s_win[c] == WIN_REQ) ? mctx[c].win[WIN_REQ].una : mctx[c].win[WIN_DATA].una, s_psn[c]) &&
                seq_lt(s_psn[c], dinfo[d].psn))) begin
            s_valid[c] = 1'b1;
            s_win[c]   = dinfo[d].win;
            s_psn[c]   = dinfo[d].psn;
            s_desc[c]  = d;
          end
        end
        NACK_CIE: begin
          if (dinfo[d].kind == DK_PUSH) begin
            exp_cpl.push_back('{desc: desc_t'(d), conn: conn_t'(c), status: CPL_CIE,
                              code: h.code});
          end
          expect_send(c, d, 1'b1);
        end
        default: ;
      endcase
    end
    drive_rx(c, HDR_W'(h));
    wait_quiet();
    compare("nack");
  endtask

  task automatic op_rnr_expiry(int c);
    gen_t gen;
    gen = ($urandom_range(0, 7) == 0) ? mctx[c].gen + 1 : mctx[c].gen;
    if ((mctx[c].state == CONN_OPEN) && (gen == mctx[c].gen) && s_valid[c]) begin
      int d, l;
      d = s_desc[c];
      s_valid[c] = 1'b0;
      if (desc_live(c, d) && (dinfo[d].psn == s_psn[c]) && (dinfo[d].win == s_win[c])) begin
        // The refused packet and every later one of its window
        l = (s_win[c] == WIN_REQ) ? L_REQ : L_DATA;
        for (int j = 0; j < lists[c][l].size(); j++) begin
          if (lists[c][l][j] == d) begin
            expect_resend(c, l, j);
            break;
          end
        end
      end
    end
    drive_exp(TMR_RNR, c, gen);
    wait_quiet();
    compare("rnr expiry");
  endtask

  task automatic op_read_error(int c);
    int d;
    if (lists[c][L_DATA].size() == 0) begin
      drive_done(c, 0, 1'b0);
      wait_quiet();
      compare("clean report");
      return;
    end
    d = lists[c][L_DATA][$urandom_range(0, lists[c][L_DATA].size()-1)];
    if ((mctx[c].state == CONN_OPEN) && desc_live(c, d)) begin
      // The formatter queues the event; a pull response goes again as
      // an error PULL_DATA, anything else is filled
      if (dinfo[d].kind == DK_PUSH) begin
        exp_cpl.push_back('{desc: desc_t'(d), conn: conn_t'(c), status: CPL_HOST_ERR, code: '0
                          });
      end
      if (dinfo[d].kind == DK_PULL_DATA) expect_send(c, d, 1'b0, 1'b1);
      else expect_send(c, d, 1'b1);
    end
    drive_done(c, d, 1'b1);
    wait_quiet();
    compare("read error");
  endtask

  task automatic op_rto(int c);
    gen_t gen;
    gen = ($urandom_range(0, 9) == 0) ? mctx[c].gen - 1 : mctx[c].gen;
    if ((mctx[c].state == CONN_OPEN) && (gen == mctx[c].gen) &&
        ((lists[c][L_DATA].size() != 0) || (lists[c][L_REQ].size() != 0))) begin
      if (mctx[c].retries >= cfg.retry_limit) begin
        exp_err.push_back('{kind: EVT_RETRY_LIMIT, conn: conn_t'(c), info: '0});
        mctx[c].state = CONN_ERROR;
        expect_walk(c, CPL_RETRY_EXC);
      end else begin
        mctx[c].retries++;
        expect_resend(c, L_DATA, 0);
        expect_resend(c, L_REQ, 0);
        if (mctx[c].rto_backoff != 4'd15) mctx[c].rto_backoff++;
        exp_rue.push_back('{conn: conn_t'(c), kind: RUE_TIMEOUT, sample_valid: 1'b0,
                          fabric_ns: '0, host_ns: '0, acked: '0, now: now32()});
        exp_tmr.push_back('{op: TMR_ARM, kind: TMR_RETX, index: CONN_W'(c), gen: mctx[c].gen,
                          expiry: now32() + rto_for(mctx[c].rto_backoff)});
      end
    end
    drive_exp(TMR_RETX, c, gen);
    wait_quiet();
    compare("rto");
  endtask

  task automatic op_teardown(int c);
    expect_walk(c, CPL_CLOSED);
    mctx[c].state = CONN_CLOSED;
    mctx[c].gen   = mctx[c].gen + 1;
    exp_td_done++;
    drive_td(c);
    wait_quiet();
    compare("teardown");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic idle_inputs();
    rx_valid   = 0;
    rx         = '0;
    done_valid = 0;
    done       = '0;
    td_valid   = 0;
    td_conn    = '0;
    exp_valid  = 0;
    exp_evt    = '0;
  endtask

  task automatic reset_model();
    free_q.delete();
    for (int c = 0; c < NUM_CONN; c++) s_valid[c] = 1'b0;
    for (int d = 0; d < POOL; d++) begin
      free_q.push_back(d);
      dinfo[d] = '{kind: DK_PUSH, conn: -1, gen: '0, win: WIN_DATA, psn: '0};
    end
    for (int c = 0; c < NUM_CONN; c++) begin
      for (int k = 0; k < 5; k++) lists[c][k].delete();
      setup_conn(c);
    end
    got_cpl.delete();
    got_ref.delete();
    got_retx.delete();
    got_wake.delete();
    got_rue.delete();
    got_tmr.delete();
    got_err.delete();
    got_td_done = 0;
    exp_td_done = 0;
  endtask

  task automatic random_ops(int count, int hot);
    int c;
    for (int n = 0; n < count; n++) begin
      c  = (hot > 0) ? $urandom_range(0, hot - 1) : $urandom_range(0, NUM_CONN - 1);
      ts = ts + 64'($urandom_range(0, 5000));
      case ($urandom_range(
          0, 19
      ))
        0, 1, 2, 3, 4: send_some(c);
        5, 6, 7, 8, 9: op_ack(c);
        10:            op_nack(c, NACK_RNR);
        11:            op_nack(c, NACK_RESOURCE);
        12:            op_nack(c, NACK_CIE);
        13:            op_nack(c, ($urandom_range(0, 1) != 0) ? NACK_OOS : NACK_UNSYNC);
        14:            op_rnr_expiry(c);
        15:            op_read_error(c);
        16, 17:        op_rto(c);
        default: begin
          if ($urandom_range(0, 3) == 0) begin
            op_teardown(c);
            setup_conn(c);
          end else begin
            send_some(c);
          end
        end
      endcase
    end
  endtask

  initial begin
    failed          = 0;
    cycle           = 0;
    ops             = 0;
    bp_pct          = 0;
    ts              = 64'h0000_0001_FFFF_0000;
    cfg             = CFG_DEFAULT;
    cfg.retry_limit = 8'd3;
    cfg.rto_min_ns  = 32'd20000;
    cfg.rto_max_ns  = 32'd200000;
    idle_inputs();
    rst_n = 0;

    #1 reset_model();
    repeat (4) @(posedge clk);
    #1 rst_n = 1;

    // An ACK in the first cycle after reset
    send_some(0);
    send_some(0);
    op_ack(0);

    // Directed: release, Karn, RNR retry, CIE fill, teardown
    for (int i = 0; i < 8; i++) send_some(1);
    op_ack(1);
    op_nack(1, NACK_RNR);
    op_rnr_expiry(1);
    op_ack(1);
    op_nack(1, NACK_CIE);
    op_ack(1);
    op_rto(1);
    op_rto(1);
    op_teardown(1);
    setup_conn(1);

    // Random, without and with backpressure
    random_ops(1500, 0);
    bp_pct = 40;
    cfg.rto_max_ns = 32'hFFFF_FFFF;
    random_ops(1500, 3);

    // Reset in mid-operation, then traffic right after it
    for (int i = 0; i < 6; i++) send_some(2);
    fork
      drive_td(2);
    join_none
    repeat (6) @(posedge clk);
    #1 rst_n = 0;
    disable fork;
    idle_inputs();
    repeat (3) @(posedge clk);
    reset_model();
    @(negedge clk);
    rst_n = 1;
    send_some(2);
    op_ack(2);
    random_ops(800, 0);

    $display("%0d operations checked", ops);
    foreach (op_count[k]) $display("  %s: %0d", k, op_count[k]);
    if (op_count["rnr expiry"] == 0 || op_count["teardown"] == 0 || op_count["rto"] == 0) begin
      fail("an operation kind was never exercised");
    end
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
