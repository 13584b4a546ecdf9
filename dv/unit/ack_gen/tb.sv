// =============================================================================
// tb.sv : acknowledgment generator unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  parameter int NUM_CONN = 64;
  parameter int DATA_WIN = 128;
  parameter int REQ_WIN = 32;
  parameter int CYCLES = 80000;
  parameter int LAT_MAX = 4;
  parameter int SWEEP_GAP = 16;

  localparam int RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN);
  localparam longint TS0 = 64'h0000_0002_0000_0000;
  localparam int SEQ_MASK = 24'hFFFFFF;
  // Response latency of the design's context store, counted from the grant
  localparam int STORE_LAT = 3;
  // A store request is granted no earlier than the cycle after its acceptance
  localparam int STORE_QUEUE = 1;
  // Cycles from a threshold request's acceptance to its packet: store
  // request and response, then the output queue
  localparam int ACK_BOUND = 1 + STORE_QUEUE + LAT_MAX;
  // Longest gap between two sweep visits: a late visit waits for the store
  // and for room in the output queue
  localparam int SWEEP_BOUND = 2 * SWEEP_GAP + 64;
  localparam longint HALF_RANGE = 64'h8000_0000;

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;
  logic [63:0] ts;
  cfg_t cfg;
  int errors = 0;

  // Time runs at 2 ns a cycle plus jumps, which the sequence makes at a
  // falling edge. The time of every cycle is kept for the model.
  longint warp = 0;
  longint ts_hist[longint];

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign ts = TS0 + 64'(cycle) * 2 + 64'(warp);
  always @(posedge clk) ts_hist[cycle] = longint'(ts);

  task automatic fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  initial begin
    cfg                  = CFG_DEFAULT;
    cfg.ack_delay_ns     = 32'd777;
    cfg.oos_interval_ns  = 32'd400;
    cfg.nack_interval_ns = 32'd150;
  end

  // ===========================================================================
  // DUT and store
  // ===========================================================================

  logic [1:0] req_valid = '0, req_ready;
  ack_req_t [1:0] req = '0;
  logic tmr_valid, tmr_ready = 0;
  tmr_cmd_t tmr_cmd;
  logic exp_valid = 0, exp_ready;
  tmr_exp_t exp_in = '0;
  logic pkt_valid, pkt_ready = 0;
  ctrl_pkt_t              pkt;
  logic      [ST_NUM-1:0] stat_inc;

  logic [0:0] cs_req_valid, cs_req_ready, cs_rsp_valid, cs_wr_valid;
  ctx_op_e [0:0] cs_req_op;
  conn_t [0:0] cs_req_conn, cs_wr_conn;
  logic [0:0][RX_CTX_W-1:0] cs_req_wdata, cs_rsp_data, cs_wr_data;
  logic init_done;

  hrm_ack_gen #(
      .NUM_CONN (NUM_CONN),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .SWEEP_GAP(SWEEP_GAP)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .ts_i           (ts),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .ctx_req_valid_o(cs_req_valid[0]),
      .ctx_req_ready_i(cs_req_ready[0]),
      .ctx_req_op_o   (cs_req_op[0]),
      .ctx_req_conn_o (cs_req_conn[0]),
      .ctx_req_wdata_o(cs_req_wdata[0]),
      .ctx_rsp_valid_i(cs_rsp_valid[0]),
      .ctx_rsp_data_i (cs_rsp_data[0]),
      .ctx_wr_valid_o (cs_wr_valid[0]),
      .ctx_wr_conn_o  (cs_wr_conn[0]),
      .ctx_wr_data_o  (cs_wr_data[0]),
      .tmr_valid_o    (tmr_valid),
      .tmr_ready_i    (tmr_ready),
      .tmr_cmd_o      (tmr_cmd),
      .exp_valid_i    (exp_valid),
      .exp_ready_o    (exp_ready),
      .exp_i          (exp_in),
      .pkt_valid_o    (pkt_valid),
      .pkt_ready_i    (pkt_ready),
      .pkt_o          (pkt),
      .stat_inc_o     (stat_inc)
  );

  // Two store models share the port, one with random latency and one at the
  // design's latency. The testbench switches between them only when idle and
  // loads both with the same contents.
  bit                       fixed_lat = 1'b0;
  logic [0:0]               rs_req_ready, rs_rsp_valid, fs_req_ready, fs_rsp_valid;
  logic [0:0][RX_CTX_W-1:0] rs_rsp_data, fs_rsp_data;
  logic                     fixed_init_done;

  assign cs_req_ready = fixed_lat ? fs_req_ready : rs_req_ready;
  assign cs_rsp_valid = fixed_lat ? fs_rsp_valid : rs_rsp_valid;
  assign cs_rsp_data  = fixed_lat ? fs_rsp_data : rs_rsp_data;

  tb_ctx_store_model #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (RX_CTX_W),
      .CLIENTS    (1),
      .LAT_MIN    (1),
      .LAT_MAX    (LAT_MAX),
      .READY_PCT  (80),
      .STALL_PCT  (20),
      .INIT_CYCLES(24),
      .LOG        (1'b1)
  ) u_store (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(cs_req_valid & {1{!fixed_lat}}),
      .req_ready_o(rs_req_ready),
      .req_op_i   (cs_req_op),
      .req_conn_i (cs_req_conn),
      .req_wdata_i(cs_req_wdata),
      .rsp_valid_o(rs_rsp_valid),
      .rsp_data_o (rs_rsp_data),
      .wr_valid_i (cs_wr_valid & {1{!fixed_lat}}),
      .wr_conn_i  (cs_wr_conn),
      .wr_data_i  (cs_wr_data),
      .init_done_o(init_done)
  );

  tb_ctx_store_model #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (RX_CTX_W),
      .CLIENTS    (1),
      .LAT_MIN    (STORE_LAT),
      .LAT_MAX    (STORE_LAT),
      .READY_PCT  (100),
      .STALL_PCT  (0),
      .INIT_CYCLES(24),
      .LOG        (1'b1)
  ) u_store_fixed (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(cs_req_valid & {1{fixed_lat}}),
      .req_ready_o(fs_req_ready),
      .req_op_i   (cs_req_op),
      .req_conn_i (cs_req_conn),
      .req_wdata_i(cs_req_wdata),
      .rsp_valid_o(fs_rsp_valid),
      .rsp_data_o (fs_rsp_data),
      .wr_valid_i (cs_wr_valid & {1{fixed_lat}}),
      .wr_conn_i  (cs_wr_conn),
      .wr_data_i  (cs_wr_data),
      .init_done_o(fixed_init_done)
  );

  // The stores count edges from reset. This offset turns their event times
  // into the testbench's cycle numbers, and it is sampled at the falling edge,
  // where both counts are stable.
  longint store_base = 0;
  always @(negedge clk) if (rst_n) store_base = cycle - u_store.edge_count;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    int       src;      // 0 parser, 1 target layer, 2 timer, 3 sweep
    ack_req_t r;
    longint   acc_cyc;
  } op_t;

  typedef struct {
    ctrl_pkt_t p;
    longint    acc_cyc;
    bit        thr;
  } exp_pkt_t;

  word_t    mdl    [NUM_CONN];
  ctrl_pkt_t got_pkt[$];
  longint   got_cyc[$];
  op_t      op_q   [       $];
  longint   rsp_q  [       $];
  exp_pkt_t exp_pkt[       $];
  tmr_cmd_t exp_tmr[       $];
  longint n_ack, n_nack, n_back, n_eack, n_supp, max_lat, n_thr;
  longint n_base_rx[2];  // BACKs and EACKs with base_rx
  longint got_ack_stat, got_nack_stat;

  // NACK times of the model, in full, and whether each is held
  bit     ref_oos_v [NUM_CONN];
  longint ref_oos   [NUM_CONN];
  bit     ref_nack_v[NUM_CONN] [NUM_WIN];
  longint ref_nack  [NUM_CONN] [NUM_WIN];
  longint n_sweep, n_cleared;

  function automatic ctrl_pkt_t build_ack(word_t w, int conn);
    ctrl_pkt_t c;
    hdr_ack_t h;
    hdr_eack_t e;
    bit gap;
    gap = 0;
    for (int i = 1; i < DATA_WIN; i++) if (w.rx[(int'(w.c.data_base)+i)%DATA_WIN]) gap = 1;
    for (int i = 0; i < REQ_WIN; i++) if (w.req[i]) gap = 1;
    for (int i = 0; i < DATA_WIN; i++) if (w.pdata[i]) gap = 1;
    h              = '0;
    h.dst_cid      = w.c.remote_cid;
    h.pkt_type     = gap ? PKT_EACK : PKT_BACK;
    h.flags.window = w.c.echo_win;
    // The push at the base has arrived and is not yet data-acknowledged
    h.flags.base_rx = w.rx[int'(w.c.data_base)%DATA_WIN] && !w.ack[int'(w.c.data_base)%DATA_WIN];
    h.pdata_cum    = w.c.pdata_base;
    h.data_cum     = w.c.data_base;
    // An ordered pull request that waits for the pushes ahead of it holds
    // req_cum, and no request above it is reported (interface section 6.3)
    h.req_cum  = w.c.preq_wait ? w.c.preq_psn : w.c.req_base;
    h.echo_t1  = w.c.echo_t1;
    h.echo_psn = w.c.echo_psn;
    e          = '0;
    e.ack      = h;
    // Bit i stands for cum + 1 + i, within the window
    for (int i = 0; i < EACK_DATA_BM; i++) begin
      int psn;
      psn = (int'(w.c.data_base) + 1 + i) & SEQ_MASK;
      if (((psn - int'(w.c.data_base)) & SEQ_MASK) < DATA_WIN) begin
        e.data_ack[i] = w.ack[psn%DATA_WIN];
        e.data_rx[i]  = w.rx[psn%DATA_WIN];
      end
      psn = (int'(w.c.pdata_base) + 1 + i) & SEQ_MASK;
      if (((psn - int'(w.c.pdata_base)) & SEQ_MASK) < DATA_WIN) e.pdata_ack[i] = w.pdata[psn%DATA_WIN];
    end
    for (int i = 0; i < EACK_REQ_BM; i++) begin
      int psn;
      psn = (int'(w.c.req_base) + 1 + i) & SEQ_MASK;
      if (((psn - int'(w.c.req_base)) & SEQ_MASK) < REQ_WIN && !w.c.preq_wait)
        e.req_rx[i] = w.req[psn%REQ_WIN];
    end
    c          = '0;
    c.conn     = conn_t'(conn);
    c.pkt_type = h.pkt_type;
    c.hdr      = gap ? e : {512'b0, h};
    c.hold_fix = 1;
    c.arrival  = w.c.echo_arrival;
    if (gap) n_eack++;
    else n_back++;
    if (h.flags.base_rx) n_base_rx[gap]++;
    return c;
  endfunction

  function automatic ctrl_pkt_t build_nack(word_t w, ack_req_t r);
    ctrl_pkt_t c;
    hdr_nack_t n;
    n              = '0;
    n.dst_cid      = w.c.remote_cid;
    n.pkt_type     = PKT_NACK;
    n.flags.window = r.window;
    n.kind         = r.nack_kind;
    n.code         = r.code;
    n.psn          = r.psn;
    n.rsn          = r.rsn;
    n.retry_ns     = r.retry_ns;
    n.handle       = r.handle;
    c              = '0;
    c.conn         = r.conn;
    c.pkt_type     = PKT_NACK;
    c.hdr          = {512'b0, n};
    return c;
  endfunction

  task automatic model_op(op_t o, longint rsp_cyc, bit wrote, logic [RX_CTX_W-1:0] wd);
    word_t w, nw;
    bit send;
    ctrl_pkt_t c;
    longint now;
    int conn;
    conn = int'(o.r.conn);
    w    = mdl[conn];
    nw   = w;
    send = 0;
    // Rate limits use the time of three cycles before the response
    now  = ts_hist[rsp_cyc-3];
    if (o.src == 3) begin
      // Stamps 2^31 ns old or older are dropped; one 2^32 ns old would alias
      n_sweep++;
      if (ref_oos_v[conn] && now - ref_oos[conn] >= 2 * HALF_RANGE)
        fail($sformatf("stamp of %0d not swept before it aliased", conn));
      if (ref_oos_v[conn] && now - ref_oos[conn] >= HALF_RANGE) begin
        ref_oos_v[conn] = 0;
        nw.c.last_oos_v = 0;
        n_cleared++;
      end
      for (int k = 0; k < NUM_WIN; k++) begin
        if (ref_nack_v[conn][k] && now - ref_nack[conn][k] >= 2 * HALF_RANGE)
          fail($sformatf("stamp of %0d window %0d not swept before it aliased", conn, k));
        if (ref_nack_v[conn][k] && now - ref_nack[conn][k] >= HALF_RANGE) begin
          ref_nack_v[conn][k] = 0;
          nw.c.last_nack_v[k] = 0;
          n_cleared++;
        end
      end
    end else if (o.src == 2 || o.r.reason != AR_NACK) begin
      // A threshold request already covered by an earlier ACK sends nothing
      if (w.c.state == CONN_OPEN &&
          ((o.src != 2 && o.r.reason != AR_THRESHOLD) || w.c.ack_count != 0)) begin
        send = 1;
        c = build_ack(w, conn);
        nw.c.ack_count = 0;
        nw.c.ack_due = 0;
      end
    end else if (w.c.state != CONN_CLOSED) begin
      send = 1;
      if (o.r.nack_kind == NACK_OOS) begin
        send = !ref_oos_v[conn] || (now - ref_oos[conn] >= longint'(cfg.oos_interval_ns));
        if (send) begin
          ref_oos_v[conn] = 1;
          ref_oos[conn]   = now;
          nw.c.last_oos_v = 1;
          nw.c.last_oos   = time_t'(now);
        end
      end else if (o.src == 0 && (o.r.nack_kind == NACK_RNR || o.r.nack_kind == NACK_RESOURCE)) begin
        int k;
        // The unused window code shares the push-data stamp
        k = (o.r.window == WIN_REQ || o.r.window == WIN_PDATA) ? int'(o.r.window) : int'(WIN_DATA);
        send = !ref_nack_v[conn][k] ||
               (now - ref_nack[conn][k] >= longint'(cfg.nack_interval_ns));
        if (send) begin
          ref_nack_v[conn][k] = 1;
          ref_nack[conn][k]   = now;
          nw.c.last_nack_v[k] = 1;
          nw.c.last_nack[k]   = time_t'(now);
        end
      end
      if (!send) n_supp++;
      if (send) c = build_nack(w, o.r);
    end
    if ((nw != w) != wrote) begin
      fail($sformatf("op on %0d: write %0d expected %0d", conn, wrote, nw != w));
    end else if (wrote && word_t'(wd) != nw) begin
      fail($sformatf("op on %0d: written context differs", conn));
    end
    mdl[conn] = nw;
    if (send) begin
      exp_pkt.push_back('{c, o.acc_cyc, (o.r.reason == AR_THRESHOLD)});
      if (c.pkt_type == PKT_NACK) n_nack++;
      else n_ack++;
    end
  endtask

  task automatic store_event(int k, longint t, logic [RX_CTX_W-1:0] d);
    if (k == 1) begin
      rsp_q.push_back(t + store_base);
    end else if (k == 2 || k == 3) begin
      if (op_q.size() == 0 || rsp_q.size() == 0) begin
        fail("store access with no operation");
      end else begin
        model_op(op_q.pop_front(), rsp_q.pop_front(), k == 2, d);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      while (u_store.ev_kind.size() > 0) begin
        void'(u_store.ev_client.pop_front());
        void'(u_store.ev_conn.pop_front());
        store_event(u_store.ev_kind.pop_front(), u_store.ev_cyc.pop_front(),
                    u_store.ev_data.pop_front());
      end
      while (u_store_fixed.ev_kind.size() > 0) begin
        void'(u_store_fixed.ev_client.pop_front());
        void'(u_store_fixed.ev_conn.pop_front());
        store_event(u_store_fixed.ev_kind.pop_front(), u_store_fixed.ev_cyc.pop_front(),
                    u_store_fixed.ev_data.pop_front());
      end
    end
  end

  // ===========================================================================
  // Stimulus and monitors
  // ===========================================================================

  int conn_lo = 0, conn_n = 8;
  int valid_pct = 30;
  int pkt_ready_pct = 70;
  bit thr_only = 0;
  bit quiet = 0;
  ack_req_t dir_q[$];
  longint last_sweep_cyc = 0;
  int sweep_next = 0;
  bit ctx_wait_q = 0;

  function automatic ack_req_t rand_req(int port);
    ack_req_t r;
    int k;
    r          = '0;
    r.conn     = conn_t'(conn_lo + $urandom_range(0, conn_n - 1));
    r.window   = win_e'($urandom_range(0, 2));
    r.psn      = seq_t'($urandom);
    r.rsn      = seq_t'($urandom);
    r.handle   = $urandom;
    r.code     = $urandom;
    r.retry_ns = $urandom;
    k          = $urandom_range(0, 99);
    if (thr_only) begin
      r.reason = AR_THRESHOLD;
    end else if (k < 20) begin
      r.reason = AR_ARM;
    end else if (k < 40) begin
      r.reason = AR_THRESHOLD;
    end else if (k < 55) begin
      r.reason = AR_IMMEDIATE;
    end else begin
      r.reason = AR_NACK;
      r.nack_kind = nack_kind_e'($urandom_range(1, 5));
    end
    return r;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          if (req[p].reason == AR_ARM) begin
            tmr_cmd_t t;
            t        = '0;
            t.op     = TMR_ARM;
            t.kind   = TMR_ACK;
            t.index  = CONN_W'(req[p].conn);
            // The arm uses the time of the cycle before
            t.expiry = time_t'(ts_hist[cycle-1]) + cfg.ack_delay_ns;
            exp_tmr.push_back(t);
          end else begin
            op_q.push_back('{p, req[p], cycle});
            if (req[p].reason == AR_THRESHOLD) n_thr++;
          end
        end
        if (!req_valid[p] || req_ready[p]) begin
          if (p == 0 && dir_q.size() > 0) begin
            req_valid[p] <= 1;
            req[p]       <= dir_q.pop_front();
          end else begin
            req_valid[p] <= !quiet && ($urandom_range(0, 99) < valid_pct);
            req[p]       <= rand_req(p);
          end
        end
      end

      // A store request taken with no input taken is a sweep visit. It goes
      // ahead of a waiting request only once late.
      if (cs_req_valid[0] && cs_req_ready[0] && !exp_ready &&
          !(req_ready[0] && req[0].reason != AR_ARM) && !(req_ready[1] && req[1].reason != AR_ARM)) begin
        ack_req_t r;
        r = '0;
        r.conn = cs_req_conn[0];
        op_q.push_back('{3, r, cycle});
        if (cycle - last_sweep_cyc < SWEEP_GAP) fail("sweep visit early");
        if (cycle - last_sweep_cyc > SWEEP_BOUND)
          fail($sformatf("sweep visit after %0d cycles", cycle - last_sweep_cyc));
        if (!ctx_wait_q && cycle - last_sweep_cyc < 2 * SWEEP_GAP &&
            ((req_valid[0] && req[0].reason != AR_ARM) ||
             (req_valid[1] && req[1].reason != AR_ARM) || exp_valid)) begin
          fail("sweep visit ahead of a request before it was late");
        end
        if (int'(cs_req_conn[0]) != (sweep_next)) fail("sweep visit out of order");
        sweep_next = (sweep_next + 1) % NUM_CONN;
        last_sweep_cyc = cycle;
      end
      ctx_wait_q = cs_req_valid[0] && !cs_req_ready[0];
      if (exp_valid && exp_ready) begin
        ack_req_t r;
        r = '0;
        r.conn = conn_t'(exp_in.index);
        op_q.push_back('{2, r, cycle});
      end
      if (!exp_valid || exp_ready) begin
        exp_valid    <= !quiet && !thr_only && ($urandom_range(0, 99) < valid_pct / 2);
        exp_in       <= '0;
        exp_in.kind  <= TMR_ACK;
        exp_in.index <= CONN_W'(conn_lo + $urandom_range(0, conn_n - 1));
      end
      tmr_ready <= ($urandom_range(0, 99) < 70);
      pkt_ready <= ($urandom_range(0, 99) < pkt_ready_pct);
    end
  end

  // Output checks, in order
  always @(posedge clk) begin
    if (rst_n) begin
      if (tmr_valid && tmr_ready) begin
        if (exp_tmr.size() == 0) fail("timer command with none expected");
        else if (tmr_cmd != exp_tmr.pop_front()) fail("timer command differs");
      end
      if (pkt_valid && pkt_ready) begin
        got_pkt.push_back(pkt);
        got_cyc.push_back(cycle);
      end
      // The write-back that the model waits for comes after the packet
      while (got_pkt.size() > 0 && exp_pkt.size() > 0) begin
        exp_pkt_t e;
        ctrl_pkt_t pkt;
        longint pkt_cyc;
        pkt = got_pkt.pop_front();
        pkt_cyc = got_cyc.pop_front();
        begin
          e = exp_pkt.pop_front();
          if (pkt != e.p) begin
            fail($sformatf(
                 "packet for %0d type %0d, expected %0d type %0d",
                 pkt.conn,
                 pkt.pkt_type,
                 e.p.conn,
                 e.p.pkt_type
                 ));
          end
          if (e.thr && pkt_ready_pct == 100) begin
            longint lat;
            lat = pkt_cyc - e.acc_cyc;
            if (lat > max_lat) max_lat = lat;
            if (lat > ACK_BOUND) fail($sformatf("threshold ACK after %0d cycles", lat));
          end
        end
      end
      if (stat_inc[ST_ACK_TX]) got_ack_stat++;
      if (stat_inc[ST_NACK_TX]) got_nack_stat++;
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  function automatic word_t new_conn(int i);
    word_t w;
    w.c = '0;
    w.c.state = (i % 11 == 5) ? CONN_UNSYNC : (i % 13 == 7) ? CONN_CLOSED : CONN_OPEN;
    w.c.gen = gen_t'($urandom);
    w.c.remote_cid = $urandom;
    w.c.data_base = (i % 2 == 0) ? seq_t'(24'hFFFFFF - $urandom_range(0, 200)) : seq_t'($urandom);
    w.c.req_base = (i % 3 == 0) ? seq_t'(24'hFFFFFF - $urandom_range(0, 70)) : seq_t'($urandom);
    w.c.ack_count = ($urandom_range(0, 1) == 1) ? 8'($urandom_range(1, 9)) : 8'd0;
    w.c.echo_t1 = {$urandom, $urandom};
    w.c.echo_psn = seq_t'($urandom);
    w.c.echo_win = win_e'($urandom_range(0, 2));
    w.c.pdata_base = (i % 4 == 1) ? seq_t'(24'hFFFFFF - $urandom_range(0, 200)) : seq_t'($urandom);
    w.c.echo_arrival = $urandom;
    // A fresh connection holds no stamp; the others hold recent ones
    if (i % 4 != 0) begin
      w.c.last_oos_v = $urandom_range(0, 1);
      w.c.last_oos   = time_t'(ts) - time_t'($urandom_range(0, 1000));
      for (int k = 0; k < NUM_WIN; k++) begin
        w.c.last_nack_v[k] = $urandom_range(0, 1);
        w.c.last_nack[k]   = time_t'(ts) - time_t'($urandom_range(0, 400));
      end
    end
    if (i % 5 == 2) begin
      w.c.ordered   = 1;
      w.c.preq_wait = 1;
      w.c.preq_psn  = seq_t'(w.c.req_base - $urandom_range(1, 20));
    end
    w.req = '0;
    w.ack = '0;
    w.rx = '0;
    w.pdata = '0;
    // No gap on a third of them, random bits elsewhere
    if (i % 3 != 0) begin
      for (int k = 0; k < DATA_WIN; k++) begin
        w.rx[k]  = ($urandom_range(0, 3) == 0);
        w.ack[k] = w.rx[k] && $urandom_range(0, 1);
      end
      for (int k = 0; k < REQ_WIN; k++) w.req[k] = ($urandom_range(0, 4) == 0);
      // Pull data is marked only above its base
      if (i % 3 == 1) begin
        for (int k = 1; k < DATA_WIN; k++)
          w.pdata[(int'(w.c.pdata_base)+k)%DATA_WIN] = ($urandom_range(0, 3) == 0);
      end
      w.rx[int'(w.c.data_base)%DATA_WIN] = $urandom_range(0, 1);
    end else if ($urandom_range(0, 1)) begin
      w.rx[int'(w.c.data_base)%DATA_WIN] = 1;
    end
    return w;
  endfunction

  // A stamp's full time, from its age below 2^32 ns
  function automatic longint full_time(time_t stamp);
    return longint'(ts) - longint'(32'(time_t'(ts) - stamp));
  endfunction

  task automatic refresh(int lo, int n);
    for (int i = lo; i < lo + n; i++) begin
      mdl[i] = new_conn(i);
      ref_oos_v[i] = mdl[i].c.last_oos_v;
      ref_oos[i]   = full_time(mdl[i].c.last_oos);
      for (int k = 0; k < NUM_WIN; k++) begin
        ref_nack_v[i][k] = mdl[i].c.last_nack_v[k];
        ref_nack[i][k]   = full_time(mdl[i].c.last_nack[k]);
      end
      u_store.bd_write(i, mdl[i]);
      u_store_fixed.bd_write(i, mdl[i]);
    end
  endtask

  task automatic wait_idle();
    int n;
    n = 0;
    while ((op_q.size() > 0 || exp_pkt.size() > 0 || got_pkt.size() > 0 || exp_tmr.size() > 0 ||
            dir_q.size() > 0 || req_valid != 0 || exp_valid) && n < 5000) begin
      @(posedge clk);
      n++;
    end
    repeat (10) @(posedge clk);
    if (got_pkt.size() > 0) fail($sformatf("%0d packets with none expected", got_pkt.size()));
    if (n >= 5000)
      fail($sformatf(
           "not idle: ops %0d packets %0d timers %0d", op_q.size(), exp_pkt.size(), exp_tmr.size()
           ));
  endtask

  // Store accesses in flight, and cycles since the last one ended
  int ctx_out = 0, ctx_idle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_out  = 0;
      ctx_idle = 0;
    end else begin
      if (cs_req_valid[0] && cs_req_ready[0]) ctx_out++;
      if (cs_rsp_valid[0]) ctx_out--;
      ctx_idle = (ctx_out == 0 && !cs_wr_valid[0]) ? ctx_idle + 1 : 0;
    end
  end

  // Sweep visits go on while the inputs are quiet, so contexts are loaded
  // and the stores change places only between accesses, with no request
  // presented
  task automatic settle();
    do @(negedge clk); while (ctx_idle < 3 || cs_req_valid[0]);
  endtask

  task automatic switch_store(bit fixed);
    settle();
    fixed_lat = fixed;
  endtask

  task automatic check_store();
    for (int i = 0; i < NUM_CONN; i++) begin
      if (word_t'(fixed_lat ? u_store_fixed.mem[i] : u_store.mem[i]) != mdl[i])
        fail($sformatf("context %0d differs", i));
    end
  endtask

  task automatic do_reset();
    rst_n <= 0;
    req_valid <= '0;
    exp_valid <= 0;
    repeat (3) @(posedge clk);
    op_q.delete();
    rsp_q.delete();
    exp_pkt.delete();
    got_pkt.delete();
    got_cyc.delete();
    exp_tmr.delete();
    n_ack = 0;
    n_nack = 0;
    got_ack_stat = 0;
    got_nack_stat = 0;
    // A threshold request offered in the first cycle after reset
    req_valid[0] <= 1;
    begin
      ack_req_t r0;
      r0 = '0;
      r0.conn = conn_t'(1);
      r0.reason = AR_THRESHOLD;
      req[0] <= r0;
    end
    @(posedge clk);
    rst_n <= 1;
    last_sweep_cyc = cycle + 1;
    sweep_next = 0;
    ctx_wait_q = 0;
    wait ((u_store.init_count >= 3) && (u_store_fixed.init_count >= 3));
    @(posedge clk);
    refresh(0, NUM_CONN);
    wait (init_done);
    @(posedge clk);
  endtask

  initial begin
    #(CYCLES * 2);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

  initial begin
    rst_n = 0;
    repeat (4) @(posedge clk);
    do_reset();

    // Mixed requests with backpressure everywhere
    quiet = 0;
    repeat (3000) @(posedge clk);
    quiet = 1;
    wait_idle();
    check_store();
    settle();
    refresh(0, NUM_CONN);
    quiet  = 0;
    conn_n = 3;
    repeat (2000) @(posedge clk);
    // Reset in mid-operation
    do_reset();
    conn_n = 16;
    repeat (3000) @(posedge clk);
    quiet = 1;
    wait_idle();
    check_store();
    // The formatter counts ACKs and NACKs on the wire, so none here
    if (got_ack_stat != 0 || got_nack_stat != 0)
      fail($sformatf("statistics strobes: ACK %0d NACK %0d", got_ack_stat, got_nack_stat));
    if (n_back == 0 || n_eack == 0 || n_supp == 0 || n_nack == 0 || n_base_rx[0] == 0 ||
        n_base_rx[1] == 0) begin
      fail("a case was not reached");
    end

    // ACK bound: threshold requests only, formatter always ready
    settle();
    refresh(0, NUM_CONN);
    thr_only = 1;
    pkt_ready_pct = 100;
    valid_pct = 20;
    u_store.stall_pct = 0;
    u_store.ready_pct = 100;
    quiet = 0;
    repeat (3000) @(posedge clk);
    quiet = 1;
    wait_idle();
    check_store();
    $display(
        "BACK %0d, EACK %0d, NACK %0d, suppressed %0d, threshold ACK latency max %0d (bound %0d)",
        n_back, n_eack, n_nack, n_supp, max_lat, ACK_BOUND);
    $display("base_rx set in %0d BACKs and %0d EACKs", n_base_rx[0], n_base_rx[1]);
    if (max_lat == 0) fail("bound not measured");

    // The same at the design store's latency, no stalls
    switch_store(1'b1);
    refresh(0, NUM_CONN);
    max_lat = 0;
    quiet = 0;
    repeat (2000) @(posedge clk);
    quiet = 1;
    wait_idle();
    check_store();
    $display("threshold ACK: %0d cycles from request to ctrl_pkt valid at store latency %0d",
             max_lat, STORE_LAT);
    if (max_lat == 0 || max_lat > STORE_QUEUE + STORE_LAT + 1) begin
      fail("ACK latency at the store latency");
    end

    // Stamps across 2^32 ns. Connection 1 draws a NACK_OOS and a rate-limited
    // NACK_RNR, time then moves in steps of 2^30 ns with a sweep pass after
    // each, and the same two NACKs come again exactly 2^32 ns after the
    // later one, where a stamp left in place would suppress both.
    settle();
    refresh(0, NUM_CONN);
    thr_only = 0;
    valid_pct = 30;
    pkt_ready_pct = 70;
    conn_lo = 0;
    conn_n = NUM_CONN;
    quiet = 0;
    repeat (2000) @(posedge clk);
    quiet = 1;
    wait_idle();
    begin
      ack_req_t oos, rnr;
      longint t_last, nacks;
      oos           = '0;
      oos.conn      = conn_t'(1);
      oos.reason    = AR_NACK;
      oos.nack_kind = NACK_OOS;
      oos.window    = WIN_DATA;
      rnr           = oos;
      rnr.nack_kind = NACK_RNR;
      rnr.window    = WIN_REQ;
      dir_q.push_back(oos);
      dir_q.push_back(rnr);
      wait_idle();
      if (!ref_oos_v[1] || !ref_nack_v[1][WIN_REQ]) fail("connection 1 holds no stamps");
      t_last = (ref_oos[1] > ref_nack[1][WIN_REQ]) ? ref_oos[1] : ref_nack[1][WIN_REQ];
      for (int step = 0; step < 3; step++) begin
        @(negedge clk) warp += 64'h4000_0000;
        repeat (NUM_CONN * SWEEP_BOUND) @(posedge clk);
      end
      if (ref_oos_v[1] || ref_nack_v[1][WIN_REQ]) fail("stamps of connection 1 not swept");
      @(negedge clk) warp += t_last + 2 * HALF_RANGE - longint'(ts);
      nacks = n_nack;
      dir_q.push_back(oos);
      dir_q.push_back(rnr);
      wait_idle();
      if (n_nack != nacks + 2) fail("NACKs one wrap after their stamps not sent");
    end
    check_store();
    $display("sweep visits %0d, stamps cleared %0d", n_sweep, n_cleared);
    if (n_sweep == 0 || n_cleared == 0) fail("sweep not reached");

    if (u_store.errors != 0 || u_store_fixed.errors != 0) fail("store protocol errors");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
