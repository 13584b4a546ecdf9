// =============================================================================
// tb.sv : context store unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  parameter int unsigned NUM_CONN = 128;
`ifdef HRM_CTX_LOCK_SLOTS
  parameter int unsigned LOCK_SLOTS = `HRM_CTX_LOCK_SLOTS;
`else
  parameter int unsigned LOCK_SLOTS = 4;
`endif
  localparam int unsigned WIDTH = 64;
  localparam int unsigned NCLI = 5;
  localparam int unsigned LAST = NCLI - 1;
  localparam int unsigned DEPTH = NUM_CONN / 2;
  // Cycles from the grant to the response, and from acceptance when the
  // request is granted at once
  localparam int unsigned LATENCY = 3;
  localparam int unsigned MIN_LATENCY = 4;
  localparam int unsigned QUEUE = 2;
  localparam int unsigned MAX_WAIT = 2000;
  localparam longint MAX_CYCLES = 400000;
  localparam logic [WIDTH-1:0] CLOSED = 64'h0000_0000_C105_ED00;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                          clk;
  logic                          rst_n;
  logic    [NCLI-1:0]            req_valid;
  logic    [NCLI-1:0]            req_ready;
  ctx_op_e [NCLI-1:0]            req_op;
  conn_t   [NCLI-1:0]            req_conn;
  logic    [NCLI-1:0][WIDTH-1:0] req_wdata;
  logic    [NCLI-1:0]            rsp_valid;
  logic    [NCLI-1:0][WIDTH-1:0] rsp_data;
  logic    [NCLI-1:0]            wr_valid;
  conn_t   [NCLI-1:0]            wr_conn;
  logic    [NCLI-1:0][WIDTH-1:0] wr_data;
  logic                          init_done;

  hrm_ctx_store #(
      .NUM_CONN    (NUM_CONN),
      .WIDTH       (WIDTH),
      .NUM_CLIENTS (NCLI),
      .CACHE_SIZE  (64),
      .CLOSED_VALUE(CLOSED),
      .LOCK_SLOTS  (LOCK_SLOTS)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(req_valid),
      .req_ready_o(req_ready),
      .req_op_i   (req_op),
      .req_conn_i (req_conn),
      .req_wdata_i(req_wdata),
      .rsp_valid_o(rsp_valid),
      .rsp_data_o (rsp_data),
      .wr_valid_i (wr_valid),
      .wr_conn_i  (wr_conn),
      .wr_data_i  (wr_data),
      .init_done_o(init_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model: one version chain per connection
  // ===========================================================================

  // Every WRITE, RMW and LOCK takes the next version of its connection when
  // it is granted. A response must show the newest version granted before
  // it, once the client has patched in its own writes not yet made. The
  // grant is observed inside the store (one strobe per client), and only its
  // cycle is taken from there.
  logic [WIDTH-1:0] ver_val[longint];
  int               ver_cnt[NUM_CONN];

  function automatic longint vkey(int conn, int ver);
    return (longint'(conn) << 32) + longint'(ver);
  endfunction

  // ===========================================================================
  // Client state
  // ===========================================================================

  typedef enum int {
    MODE_IDLE,
    MODE_RANDOM,
    MODE_DIRECTED
  } mode_e;

  typedef struct {
    ctx_op_e op;
    int      conn;
    int      ver;
    longint  acc;
    longint  accepted;
    int      hold;
  } expect_t;

  typedef struct {
    ctx_op_e          op;
    int               conn;
    logic [WIDTH-1:0] data;
    int               hold;
    longint           accepted;
  } queued_t;

  typedef struct {
    int               conn;
    logic [WIDTH-1:0] data;
    longint           cyc;
  } write_t;

  typedef struct {
    int               conn;
    logic [WIDTH-1:0] data;
    longint           due;
  } lock_t;

  typedef struct {
    ctx_op_e          op;
    int               conn;
    logic [WIDTH-1:0] data;
    int               hold;
  } dreq_t;

  mode_e   mode            [    NCLI];
  int      pct_read        [    NCLI];
  int      pct_rmw         [    NCLI];
  int      pct_lock        [    NCLI];
  int      pct_idle        [    NCLI];
  int      pct_skip        [    NCLI];
  int      pct_hot         [    NCLI];
  int      parity          [    NCLI];
  int      hot_base;
  int      hot_size;
  int      hold_max;

  dreq_t   dq              [    NCLI] [       $];
  expect_t expq            [    NCLI] [       $];
  queued_t aq              [    NCLI] [       $];
  write_t  wq              [    NCLI] [       $];
  lock_t   lq              [    NCLI] [       $];
  bit      self_lock       [    NCLI] [NUM_CONN];
  int      n_locks         [    NCLI];
  int      req_hold        [    NCLI];
  longint  wait_start      [    NCLI];
  int      unlock_conn     [    NCLI] [       $];
  longint  unlock_cyc      [    NCLI] [       $];

  // Measurements
  longint  cyc;
  longint  acc_rmw         [    NCLI];
  longint  acc_total       [    NCLI];
  longint  rsp_total;
  int      max_wait        [    NCLI];
  longint  last_release    [NUM_CONN];
  longint  lock_grant      [NUM_CONN];
  longint  last_grant      [    NCLI];
  longint  fast_rsp;
  longint  full_waits;
  longint  src_count       [       6];

  // Directed checks
  bit      bubble_armed;
  int      bubble_client;
  int      bubble_conn;
  bit      bubble_done;
  bit      burst_armed;
  int      burst_conn;
  longint  burst_first;
  longint  burst_last;
  int      burst_count;
  longint  burst_acc_first;
  longint  burst_acc_last;
  int      burst_acc_count;
  bit      first_armed;
  bit      first_done;
  longint  reset_release;
  bit      failed;
  bit      init_seen;

  task automatic fail(string msg);
    if (!failed) begin
      failed = 1'b1;
      $display("TEST FAILED: %s (cycle %0d)", msg, cyc);
      $fatal(1, "%s", msg);
    end
  endtask

  function automatic int pick_conn(int c);
    int conn;
    if (int'($urandom_range(99)) < pct_hot[c]) begin
      conn = hot_base + int'($urandom_range(hot_size - 1));
    end else begin
      conn = int'($urandom_range(NUM_CONN - 1));
    end
    if (parity[c] >= 0) begin
      conn = (conn & ~1) | parity[c];
    end
    return conn % NUM_CONN;
  endfunction

  function automatic logic [WIDTH-1:0] rand_word();
    return {$urandom, $urandom};
  endfunction

  // ===========================================================================
  // Per-cycle client behaviour and checks
  // ===========================================================================

  task automatic model_reset();
    ver_val.delete();
    for (int x = 0; x < NUM_CONN; x++) begin
      ver_cnt[x] = 0;
      last_release[x] = -100;
    end
    for (int c = 0; c < NCLI; c++) begin
      expq[c].delete();
      aq[c].delete();
      last_grant[c] = -100;
      wq[c].delete();
      lq[c].delete();
      unlock_conn[c].delete();
      unlock_cyc[c].delete();
      n_locks[c] = 0;
      for (int x = 0; x < NUM_CONN; x++) begin
        self_lock[c][x] = 1'b0;
      end
    end
  endtask

  function automatic logic [WIDTH-1:0] expected_value(int conn, int ver, output bit known);
    known = 1'b1;
    if (ver == 0) begin
      return CLOSED;
    end
    if (!ver_val.exists(vkey(conn, ver))) begin
      known = 1'b0;
      return '0;
    end
    return ver_val[vkey(conn, ver)];
  endfunction

  // Client side: the request enters the store's queue
  task automatic on_accept(int c, longint n);
    int      conn;
    ctx_op_e op;
    conn = int'(req_conn[c]);
    op   = req_op[c];
    acc_total[c]++;
    if (self_lock[c][conn]) begin
      fail($sformatf("tb client %0d accessed its own locked connection", c));
    end
    if (op == CTX_LOCK) begin
      self_lock[c][conn] = 1'b1;
      n_locks[c]++;
    end
    aq[c].push_back('{op: op, conn: conn, data: req_wdata[c], hold: req_hold[c], accepted: n});

    if (burst_armed && (c == 0) && (conn == burst_conn) && (op == CTX_RMW)) begin
      if (burst_acc_count == 0) begin
        burst_acc_first = n;
      end
      burst_acc_last = n;
      burst_acc_count++;
    end

    if (first_armed) begin
      first_armed = 1'b0;
      first_done  = 1'b1;
    end
  endtask

  // Store side: the oldest queued request of the client takes effect
  task automatic on_grant(int c, longint n);
    queued_t q;
    longint  waited;
    if (aq[c].size() == 0) begin
      fail($sformatf("client %0d: grant without a queued request", c));
      return;
    end
    q = aq[c].pop_front();
    if (q.accepted >= n) begin
      fail($sformatf("client %0d: granted in the cycle of its acceptance", c));
    end

    // Wait at the head of the queue
    waited = n - ((q.accepted > last_grant[c]) ? q.accepted : last_grant[c]) - 1;
    last_grant[c] = n;
    if (waited > longint'(max_wait[c])) begin
      max_wait[c] = int'(waited);
    end
    if (q.op == CTX_RMW) begin
      acc_rmw[c]++;
    end
    if (q.op == CTX_LOCK) begin
      lock_grant[q.conn] = n;
    end

    unique case (q.op)
      CTX_WRITE: begin
        ver_cnt[q.conn]++;
        ver_val[vkey(q.conn, ver_cnt[q.conn])] = q.data;
      end
      CTX_READ: begin
        expq[c].push_back('{op: q.op, conn: q.conn, ver: ver_cnt[q.conn], acc: n,
                          accepted: q.accepted, hold: 0});
      end
      default: begin
        expq[c].push_back('{op: q.op, conn: q.conn, ver: ver_cnt[q.conn], acc: n,
                          accepted: q.accepted, hold: q.hold});
        ver_cnt[q.conn]++;
      end
    endcase

    // A read waiting on a lock goes in the cycle after the release
    if (bubble_armed && (c == bubble_client) && (q.conn == bubble_conn)) begin
      if (n != last_release[q.conn] + 1) begin
        fail($sformatf(
             "read of a released lock granted at %0d, release at %0d", n, last_release[q.conn]));
      end
      bubble_armed = 1'b0;
      bubble_done  = 1'b1;
    end

    if (burst_armed && (c == 0) && (q.conn == burst_conn) && (q.op == CTX_RMW)) begin
      if (burst_count == 0) begin
        burst_first = n;
      end
      burst_last = n;
      burst_count++;
    end
  endtask

  task automatic on_response(int c, longint n);
    expect_t e;
    logic [WIDTH-1:0] view, exp_value, new_value;
    bit known, skip;
    if (expq[c].size() == 0) begin
      fail($sformatf("client %0d: response without request", c));
      return;
    end
    e = expq[c].pop_front();
    rsp_total++;
    if (n - e.acc != longint'(LATENCY)) begin
      fail($sformatf("client %0d: response %0d cycles after the grant", c, n - e.acc));
    end
    if (n - e.accepted < longint'(MIN_LATENCY)) begin
      fail($sformatf("client %0d: response %0d cycles after acceptance", c, n - e.accepted));
    end
    if (n - e.accepted == longint'(MIN_LATENCY)) begin
      fast_rsp++;
    end

    // Client forwarding: its own writes not made before this cycle
    view = rsp_data[c];
    for (int i = 0; i < wq[c].size(); i++) begin
      if ((wq[c][i].conn == e.conn) && (wq[c][i].cyc >= n)) begin
        view = wq[c][i].data;
      end
    end

    exp_value = expected_value(e.conn, e.ver, known);
    if (!known) begin
      fail($sformatf("client %0d: version %0d of conn %0d never decided", c, e.ver, e.conn));
    end else if (view !== exp_value) begin
      fail($sformatf(
           "client %0d %s conn %0d: got %h (raw %h), model %h",
           c,
           e.op.name(),
           e.conn,
           view,
           rsp_data[c],
           exp_value
           ));
    end

    if (e.op == CTX_RMW) begin
      skip                           = (int'($urandom_range(99)) < pct_skip[c]);
      new_value                      = view + (64'h1 << (12 * c));
      ver_val[vkey(e.conn, e.ver+1)] = skip ? view : new_value;
      if (!skip) begin
        wq[c].push_back('{conn: e.conn, data: new_value, cyc: n + longint'(CTX_RMW_GAP)});
      end
    end else if (e.op == CTX_LOCK) begin
      new_value = rand_word();
      ver_val[vkey(e.conn, e.ver+1)] = new_value;
      lq[c].push_back('{conn: e.conn, data: new_value, due: n + 1 + longint'(e.hold)});
    end
  endtask

  // Where each read found its newest data: a client write in the select
  // cycle, a released value, the two writes before the RAM, cache or RAM
  localparam string SRC_NAME[6] = '{
      "client write",
      "release",
      "last write",
      "prior write",
      "cache",
      "RAM"
  };

  task automatic count_source(logic valid, ctx_op_e op, logic fwd, logic pend, logic last,
                              logic prior, logic cache, logic ram);
    if (valid && (op != CTX_WRITE)) begin
      if (fwd) src_count[0]++;
      else if (pend) src_count[1]++;
      else if (last) src_count[2]++;
      else if (prior) src_count[3]++;
      else if (cache) src_count[4]++;
      else if (ram) src_count[5]++;
    end
  endtask

  task automatic count_sources();
    count_source(dut.g_bank[0].u_bank.s2_q.valid, dut.g_bank[0].u_bank.s2_q.op,
                 |dut.g_bank[0].u_bank.fwd_wr, |dut.g_bank[0].u_bank.s2_source_q.pend,
                 dut.g_bank[0].u_bank.s2_source_q.last, dut.g_bank[0].u_bank.s2_source_q.prior,
                 dut.g_bank[0].u_bank.s2_source_q.cache, dut.g_bank[0].u_bank.s2_source_q.ram);
    count_source(dut.g_bank[1].u_bank.s2_q.valid, dut.g_bank[1].u_bank.s2_q.op,
                 |dut.g_bank[1].u_bank.fwd_wr, |dut.g_bank[1].u_bank.s2_source_q.pend,
                 dut.g_bank[1].u_bank.s2_source_q.last, dut.g_bank[1].u_bank.s2_source_q.prior,
                 dut.g_bank[1].u_bank.s2_source_q.cache, dut.g_bank[1].u_bank.s2_source_q.ram);
  endtask

  task automatic drive_write(int c, longint n);
    bit done;
    done = 1'b0;
    // RMW write-back in its slot
    for (int i = 0; i < wq[c].size(); i++) begin
      if (wq[c][i].cyc == n + 1) begin
        wr_valid[c] <= 1'b1;
        wr_conn[c]  <= conn_t'(wq[c][i].conn);
        wr_data[c]  <= wq[c][i].data;
        done = 1'b1;
      end
    end
    // Otherwise a due lock release
    if (!done) begin
      for (int i = 0; i < lq[c].size(); i++) begin
        if (lq[c][i].due <= n + 1) begin
          wr_valid[c] <= 1'b1;
          wr_conn[c]  <= conn_t'(lq[c][i].conn);
          wr_data[c]  <= lq[c][i].data;
          last_release[lq[c][i].conn] = n + 1;
          unlock_conn[c].push_back(lq[c][i].conn);
          unlock_cyc[c].push_back(n + 1);
          lq[c].delete(i);
          done = 1'b1;
          break;
        end
      end
    end
    if (!done) begin
      wr_valid[c] <= 1'b0;
      wr_conn[c]  <= '0;
      wr_data[c]  <= '0;
    end
    while ((wq[c].size() > 0) && (wq[c][0].cyc < n - 4)) begin
      void'(wq[c].pop_front());
    end
  endtask

  task automatic drive_request(int c, longint n);
    ctx_op_e op;
    int conn, r, tries;
    bit have;
    have = 1'b0;
    op   = CTX_READ;
    conn = 0;
    if (mode[c] == MODE_DIRECTED) begin
      // A directed request waits while its client holds the connection
      if ((dq[c].size() > 0) && !self_lock[c][dq[c][0].conn]) begin
        dreq_t d;
        d           = dq[c].pop_front();
        op          = d.op;
        conn        = d.conn;
        req_hold[c] = d.hold;
        req_wdata[c] <= d.data;
        have = 1'b1;
      end
    end else if ((mode[c] == MODE_RANDOM) && (int'($urandom_range(99)) >= pct_idle[c])) begin
      r = int'($urandom_range(99));
      op = (r < pct_read[c]) ? CTX_READ :
           (r < pct_read[c] + pct_rmw[c]) ? CTX_RMW :
           (r < pct_read[c] + pct_rmw[c] + pct_lock[c]) ? CTX_LOCK : CTX_WRITE;
      if ((op == CTX_LOCK) && (n_locks[c] >= int'(LOCK_SLOTS / 2))) begin
        op = CTX_READ;
      end
      for (tries = 0; tries < 8; tries++) begin
        conn = pick_conn(c);
        if (!self_lock[c][conn]) begin
          have = 1'b1;
          break;
        end
      end
      req_hold[c] = (hold_max > 0) ? int'($urandom_range(hold_max)) : 0;
      req_wdata[c] <= rand_word();
    end
    req_valid[c] <= have;
    req_op[c]    <= op;
    req_conn[c]  <= conn_t'(conn);
    wait_start[c] = n + 1;
  endtask

  always @(posedge clk) begin
    longint n;
    n = cyc;

    if (!rst_n) begin
      if (req_ready != '0) begin
        fail("request accepted during reset");
      end
      model_reset();
      for (int c = 0; c < NCLI; c++) begin
        wr_valid[c] <= 1'b0;
        if (!req_valid[c]) begin
          drive_request(c, n);
        end
      end
    end else begin
      // Locks released in an earlier cycle are free for new requests
      for (int c = 0; c < NCLI; c++) begin
        while ((unlock_cyc[c].size() > 0) && (unlock_cyc[c][0] <= n)) begin
          self_lock[c][unlock_conn[c][0]] = 1'b0;
          n_locks[c]--;
          void'(unlock_conn[c].pop_front());
          void'(unlock_cyc[c].pop_front());
        end
      end

      if ((req_ready != '0) && !init_done) begin
        fail("request accepted before init done");
      end
      if (init_done && !init_seen) begin
        if (n - reset_release != longint'(DEPTH)) begin
          fail($sformatf("init sweep took %0d cycles", n - reset_release));
        end
        // An access in the first cycle after init
        if ((req_valid != '0) && (req_ready == '0)) begin
          fail("no request accepted in the first cycle after init");
        end
      end

      for (int c = 0; c < NCLI; c++) begin
        if (rsp_valid[c]) begin
          on_response(c, n);
        end else if ((expq[c].size() > 0) && (expq[c][0].acc + longint'(LATENCY) <= n)) begin
          fail($sformatf("client %0d: response missing", c));
        end
      end

      // Ready comes from a register: it follows the queue left by the last
      // cycle and never this cycle's requests or grants
      for (int c = 0; c < NCLI; c++) begin
        if (req_ready[c] !== (init_done && (aq[c].size() < QUEUE))) begin
          fail($sformatf("client %0d: ready %b with %0d queued", c, req_ready[c], aq[c].size()));
        end
        if (init_done && req_valid[c] && !req_ready[c]) begin
          full_waits++;
        end
      end

      for (int c = 0; c < NCLI; c++) begin
        if (dut.grant[c]) begin
          on_grant(c, n);
        end
        if ((aq[c].size() > 0) && (n - aq[c][0].accepted > longint'(MAX_WAIT))) begin
          fail($sformatf("client %0d: queued over %0d cycles", c, MAX_WAIT));
        end
      end

      for (int c = 0; c < NCLI; c++) begin
        if (req_valid[c] && req_ready[c]) begin
          on_accept(c, n);
        end else if (req_valid[c] && (n - wait_start[c] > longint'(MAX_WAIT))) begin
          fail($sformatf("client %0d waited over %0d cycles", c, MAX_WAIT));
        end
      end

      count_sources();

      for (int c = 0; c < NCLI; c++) begin
        drive_write(c, n);
        if (!req_valid[c] || req_ready[c]) begin
          drive_request(c, n);
        end
      end
    end

    init_seen = rst_n && init_done;
    if (n > MAX_CYCLES) begin
      fail("watchdog: cycle limit");
    end
    cyc = cyc + 1;
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_random(int c, int rd, int rmw, int lock, int idle, int skip, int hot, int par);
    pct_read[c] = rd;
    pct_rmw[c]  = rmw;
    pct_lock[c] = lock;
    pct_idle[c] = idle;
    pct_skip[c] = skip;
    pct_hot[c]  = hot;
    parity[c]   = par;
    mode[c]     = MODE_RANDOM;
  endtask

  task automatic all_idle();
    for (int c = 0; c < NCLI; c++) begin
      mode[c] = MODE_IDLE;
    end
  endtask

  function automatic bit quiet();
    for (int c = 0; c < NCLI; c++) begin
      if (req_valid[c] || (expq[c].size() > 0) || (aq[c].size() > 0) || (lq[c].size() > 0)
          || (dq[c].size() > 0)
          || wr_valid[c] || (wq[c].size() > 0 && wq[c][$].cyc >= cyc)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic drain();
    all_idle();
    for (int c = 0; c < NCLI; c++) begin
      mode[c] = MODE_DIRECTED;
    end
    while (!quiet()) begin
      cycles(1);
    end
    cycles(8);
  endtask

  task automatic push(int c, ctx_op_e op, int conn, logic [WIDTH-1:0] data, int hold);
    dq[c].push_back('{op: op, conn: conn, data: data, hold: hold});
  endtask

  // Updates per cycle while the given clients hammer RMWs
  task automatic measure(string name, int clients, bit by_bank, output real rate);
    longint start_acc, stop_acc, start_cyc;
    for (int c = 0; c < NCLI; c++) begin
      if (c < clients) begin
        set_random(c, 0, 100, 0, 0, 0, 0, by_bank ? c % 2 : -1);
      end else begin
        mode[c] = MODE_IDLE;
      end
    end
    cycles(50);
    start_acc = 0;
    for (int c = 0; c < NCLI; c++) start_acc += acc_rmw[c];
    start_cyc = cyc;
    cycles(4000);
    stop_acc = 0;
    for (int c = 0; c < NCLI; c++) stop_acc += acc_rmw[c];
    rate = real'(stop_acc - start_acc) / real'(cyc - start_cyc);
    $display("throughput, %s: %0.3f updates per cycle", name, rate);
    drain();
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(hold);
    rst_n = 1'b1;
    reset_release = cyc;
  endtask

  initial begin
    real    rate;
    int     x;
    longint mark;

    failed = 1'b0;
    cyc    = 0;
    // Power-on reset: an edge before the first clock, from any start state
    rst_n  = 1'b1;
    #1 rst_n = 1'b0;
    hot_base   = 0;
    hot_size   = 8;
    hold_max   = 12;
    rsp_total  = 0;
    fast_rsp   = 0;
    full_waits = 0;
    for (int i = 0; i < 6; i++) src_count[i] = 0;
    bubble_armed = 1'b0;
    burst_armed  = 1'b0;
    first_armed  = 1'b0;
    first_done   = 1'b0;
    for (int c = 0; c < NCLI; c++) begin
      mode[c]       = MODE_IDLE;
      acc_rmw[c]    = 0;
      acc_total[c]  = 0;
      max_wait[c]   = 0;
      req_hold[c]   = 0;
      parity[c]     = -1;
      wait_start[c] = 0;
    end
    req_valid = '0;
    for (int c = 0; c < NCLI; c++) begin
      req_op[c]   = CTX_READ;
      pct_read[c] = 0;
      pct_rmw[c]  = 0;
      pct_lock[c] = 0;
      pct_idle[c] = 0;
      pct_skip[c] = 0;
      pct_hot[c]  = 0;
    end
    init_seen = 1'b0;
    req_conn  = '0;
    req_wdata = '0;
    wr_valid  = '0;
    wr_conn   = '0;
    wr_data   = '0;
    model_reset();

    // -------------------------------------------------------------------------
    // Reset, init sweep, and a read waiting from the first cycle
    // -------------------------------------------------------------------------
    mode[0] = MODE_DIRECTED;
    push(0, CTX_READ, 5, '0, 0);
    mode[1] = MODE_DIRECTED;
    push(1, CTX_RMW, 6, '0, 0);
    cycles(3);
    first_armed = 1'b1;
    rst_n = 1'b1;
    reset_release = cyc;
    wait (first_done);
    drain();

    // -------------------------------------------------------------------------
    // WRITE then READ of one connection in back-to-back cycles
    // -------------------------------------------------------------------------
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    for (int i = 0; i < 8; i++) begin
      x = 10 + 2 * i;
      push(2, CTX_WRITE, x, rand_word(), 0);
      push(3, CTX_READ, x, '0, 0);
      push(0, CTX_WRITE, x + 1, rand_word(), 0);
      push(1, CTX_RMW, x + 1, '0, 0);
    end
    drain();

    // -------------------------------------------------------------------------
    // Queue: one cycle more on an idle store, two requests held behind a lock
    // -------------------------------------------------------------------------
    mark = fast_rsp;
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    push(2, CTX_READ, 33, '0, 0);
    drain();
    if (fast_rsp != mark + 1) begin
      fail("read on an idle store not answered four cycles after acceptance");
    end
    mark = full_waits;
    push(0, CTX_LOCK, 34, '0, 30);
    wait (self_lock[0][34]);
    cycles(1);
    push(1, CTX_READ, 34, '0, 0);
    push(1, CTX_RMW, 35, '0, 0);
    push(1, CTX_READ, 36, '0, 0);
    push(1, CTX_WRITE, 37, rand_word(), 0);
    cycles(20);
    if ((aq[1].size() != QUEUE) || !req_valid[1] || (full_waits - mark < 15)) begin
      fail($sformatf(
           "queue behind a lock holds %0d with %0d full cycles", aq[1].size(), full_waits - mark));
    end
    drain();

    // -------------------------------------------------------------------------
    // Read waiting on a lock goes in the cycle after the release
    // -------------------------------------------------------------------------
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    for (int i = 0; i < 6; i++) begin
      x = 40 + i;
      push(0, CTX_LOCK, x, '0, 6 + i);
      wait (self_lock[0][x]);
      cycles(1);
      bubble_client = 1;
      bubble_conn   = x;
      bubble_done   = 1'b0;
      bubble_armed  = 1'b1;
      push(1, CTX_READ, x, '0, 0);
      push(2, CTX_RMW, x, '0, 0);
      push(3, CTX_LOCK, x, '0, 2);
      wait (bubble_done);
      drain();
    end

    // Lock handed from client to client with readers and writers queued
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    for (int i = 0; i < 4; i++) begin
      push(3, CTX_LOCK, 50, '0, 4);
      push(2, CTX_LOCK, 50, '0, 1);
      push(1, CTX_LOCK, 50, '0, 0);
      push(0, CTX_READ, 50, '0, 0);
      push(0, CTX_WRITE, 51, rand_word(), 0);
      push(1, CTX_RMW, 51, '0, 0);
    end
    drain();

    // -------------------------------------------------------------------------
    // Lock table: every slot of bank 0 held by one client, a further lock
    // there waits for a release while bank 1 still takes one
    // -------------------------------------------------------------------------
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    for (int i = 0; i < LOCK_SLOTS; i++) push(0, CTX_LOCK, 2 * i, '0, 60);
    wait (aq[0].size() == 0 && dq[0].size() == 0);
    cycles(4);
    push(1, CTX_LOCK, 2 * LOCK_SLOTS, '0, 0);
    push(2, CTX_LOCK, 1, '0, 0);
    drain();
    begin
      longint first_release, last_taken;
      first_release = last_release[0];
      last_taken    = lock_grant[0];
      for (int i = 1; i < LOCK_SLOTS; i++) begin
        if (last_release[2*i] < first_release) first_release = last_release[2*i];
        if (lock_grant[2*i] > last_taken) last_taken = lock_grant[2*i];
      end
      if (last_taken >= first_release) begin
        fail($sformatf("%0d locks of one bank not held at once", LOCK_SLOTS));
      end
      if (lock_grant[2*LOCK_SLOTS] <= first_release) begin
        fail($sformatf("lock %0d of one bank granted before a release", LOCK_SLOTS + 1));
      end
      if (lock_grant[1] >= first_release) begin
        fail("a lock of bank 1 waited for bank 0 to release");
      end
    end

    // -------------------------------------------------------------------------
    // Same-connection RMW burst at full rate with client forwarding
    // -------------------------------------------------------------------------
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    pct_skip[0] = 0;
    burst_conn = 60;
    burst_count = 0;
    burst_armed = 1'b1;
    burst_acc_count = 0;
    for (int i = 0; i < 40; i++) push(0, CTX_RMW, 60, '0, 0);
    drain();
    burst_armed = 1'b0;
    if ((burst_count != 40) || (burst_last - burst_first != 39)) begin
      fail($sformatf(
           "same-connection burst granted in %0d cycles for %0d RMWs",
           burst_last - burst_first + 1,
           burst_count
           ));
    end
    if ((burst_acc_count != 40) || (burst_acc_last - burst_acc_first != 39)) begin
      fail($sformatf(
           "same-connection burst accepted in %0d cycles for %0d RMWs",
           burst_acc_last - burst_acc_first + 1,
           burst_acc_count
           ));
    end
    push(2, CTX_READ, 60, '0, 0);
    drain();

    // Two clients bursting on one connection, with skipped write-backs
    pct_skip[0] = 20;
    pct_skip[1] = 20;
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    for (int i = 0; i < 30; i++) begin
      push(0, CTX_RMW, 62, '0, 0);
      push(1, CTX_RMW, 62, '0, 0);
      push(3, CTX_READ, 62, '0, 0);
    end
    drain();

    // -------------------------------------------------------------------------
    // Starvation: three clients hammer bank 0, the last one still gets through
    // -------------------------------------------------------------------------
    for (int c = 0; c < 3; c++) set_random(c, 0, 100, 0, 0, 0, 0, 0);
    set_random(LAST, 100, 0, 0, 0, 0, 0, 0);
    for (int c = 0; c < NCLI; c++) max_wait[c] = 0;
    cycles(3000);
    drain();
    $display("starvation: longest wait of client %0d on a busy bank %0d cycles", LAST,
             max_wait[LAST]);
    if (max_wait[LAST] > 24) begin
      fail($sformatf("client %0d waited %0d cycles on a busy bank", LAST, max_wait[LAST]));
    end

    // Locks streaming through bank 0 while the last client waits with RMWs
    hold_max = 0;
    for (int c = 0; c < 3; c++) set_random(c, 0, 0, 100, 0, 0, 0, 0);
    set_random(LAST, 0, 100, 0, 0, 0, 0, 0);
    for (int c = 0; c < NCLI; c++) max_wait[c] = 0;
    cycles(3000);
    drain();
    $display("starvation: longest wait of client %0d behind streaming locks %0d cycles", LAST,
             max_wait[LAST]);
    // Up to three lock holders may queue ahead of it on one connection
    if (max_wait[LAST] > 48) begin
      fail($sformatf("client %0d waited %0d cycles behind streaming locks", LAST, max_wait[LAST]));
    end

    // Same connection hammered by client 0 while the last client reads it
    hot_base = 70;
    hot_size = 1;
    set_random(0, 0, 100, 0, 0, 0, 100, -1);
    set_random(LAST, 50, 50, 0, 0, 10, 100, -1);
    for (int c = 0; c < NCLI; c++) max_wait[c] = 0;
    cycles(2000);
    drain();
    $display("starvation: longest wait of client %0d on a hammered connection %0d cycles", LAST,
             max_wait[LAST]);
    if (max_wait[LAST] > 24) begin
      fail($sformatf("client %0d waited %0d cycles on a hammered connection", LAST, max_wait[LAST]
           ));
    end

    // -------------------------------------------------------------------------
    // Random mix with a reset in mid-operation
    // -------------------------------------------------------------------------
    hot_base = 0;
    hot_size = 8;
    hold_max = 12;
    for (int c = 0; c < NCLI; c++) set_random(c, 30, 40, 12, 20, 15, 30, -1);
    pct_read[LAST] = 20;
    pct_rmw[LAST]  = 30;
    pct_lock[LAST] = 10;  // the rest are WRITEs
    cycles(8000);
    do_reset(3);
    cycles(8000);
    hold_max = 40;
    cycles(4000);
    hold_max = 12;
    do_reset(1);
    cycles(4000);
    drain();

    // -------------------------------------------------------------------------
    // Throughput with random connection IDs
    // -------------------------------------------------------------------------
    measure("2 clients, one per bank", 2, 1'b1, rate);
    if (rate < 1.8) fail($sformatf("two clients on both banks reach %0.3f per cycle", rate));
    measure("2 clients, uniform IDs", 2, 1'b0, rate);
    if (rate < 1.42) fail($sformatf("two clients with uniform IDs reach %0.3f per cycle", rate));
    measure("4 clients, uniform IDs", 4, 1'b0, rate);
    if (rate < 1.65) fail($sformatf("four clients with uniform IDs reach %0.3f per cycle", rate));

    // Both clients hammering a hot set of two connections
    hot_base = 80;
    hot_size = 2;
    set_random(0, 0, 100, 0, 0, 5, 100, -1);
    set_random(1, 0, 100, 0, 0, 5, 100, -1);
    cycles(3000);
    drain();

    // -------------------------------------------------------------------------
    // Read back every connection
    // -------------------------------------------------------------------------
    for (int c = 0; c < NCLI; c++) mode[c] = MODE_DIRECTED;
    for (int i = 0; i < NUM_CONN; i++) push(i % NCLI, CTX_READ, i, '0, 0);
    drain();

    // Every source of the newest data was exercised
    for (int i = 0; i < 6; i++) begin
      $display("reads served from %s: %0d", SRC_NAME[i], src_count[i]);
      if (src_count[i] == 0) begin
        fail($sformatf("no read served from %s", SRC_NAME[i]));
      end
    end

    if (!failed) begin
      $display("responses checked: %0d", rsp_total);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
