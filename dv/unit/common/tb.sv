// =============================================================================
// tb.sv : shared context-store model testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned NUM_CONN = 8;
  localparam int unsigned WIDTH = 40;
  localparam int unsigned CLIENTS = 3;
  localparam int unsigned OPS = 400;
  localparam int unsigned CHAIN_OPS = 200;
  localparam int CHAIN_CONN = 3;
  localparam longint MAX_CYCLES = 200000;

  // ===========================================================================
  // Clock, reset and model
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic    [CLIENTS-1:0]            req_valid;
  logic    [CLIENTS-1:0]            req_ready;
  ctx_op_e [CLIENTS-1:0]            req_op;
  conn_t   [CLIENTS-1:0]            req_conn;
  logic    [CLIENTS-1:0][WIDTH-1:0] req_wdata;
  logic    [CLIENTS-1:0]            rsp_valid;
  logic    [CLIENTS-1:0][WIDTH-1:0] rsp_data;
  logic    [CLIENTS-1:0]            wr_valid;
  conn_t   [CLIENTS-1:0]            wr_conn;
  logic    [CLIENTS-1:0][WIDTH-1:0] wr_data;
  logic                             init_done;

  tb_ctx_store_model #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (WIDTH),
      .CLIENTS    (CLIENTS),
      .LAT_MIN    (2),
      .LAT_MAX    (5),
      .STALL_PCT  (20),
      .INIT_CYCLES(16),
      .LOG        (1'b1)
  ) u_store (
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

  // ===========================================================================
  // Checks
  // ===========================================================================

  longint cycle;
  bit     failed;
  int     checks;
  longint adds       [NUM_CONN];
  longint base       [NUM_CONN];
  int     done_count;
  bit     start;

  task automatic fail(string why);
    if (!failed) begin
      failed = 1;
      $display("TEST FAILED: %s", why);
      $error("%s", why);
      $finish;
    end
  endtask

  task automatic check(bit ok, string why);
    checks++;
    if (!ok) fail(why);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) fail("watchdog");
    if (u_store.errors != 0) fail("model reported a protocol error");
  end

  // ===========================================================================
  // Clients
  // ===========================================================================

  // Each client adds one to a counter per operation, through RMW or LOCK,
  // with one request in flight at a time. The model must serialize the
  // clients on each connection, so every counter ends at its base plus the
  // adds made to it.
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    // Valid is written through one process. A request that follows an
    // accepted one clears and sets valid in the same step, and Verilator
    // keeps the first of two nonblocking writes there, not the last.
    bit want_valid = 1'b0;

    always @(want_valid) req_valid[c] <= want_valid;

    task automatic request(ctx_op_e op, int conn, logic [WIDTH-1:0] data);
      want_valid   = 1'b1;
      req_op[c]    <= op;
      req_conn[c]  <= conn_t'(conn);
      req_wdata[c] <= data;
      @(posedge clk);
      while (!req_ready[c]) @(posedge clk);
      want_valid = 1'b0;
    endtask

    task automatic response(output logic [WIDTH-1:0] data);
      int waited;
      waited = 0;
      while (!rsp_valid[c]) begin
        @(posedge clk);
        waited++;
        if (waited > 200) fail($sformatf("client %0d got no response", c));
      end
      data = rsp_data[c];
    endtask

    task automatic write_back(int conn, logic [WIDTH-1:0] data);
      wr_valid[c] <= 1'b1;
      wr_conn[c]  <= conn_t'(conn);
      wr_data[c]  <= data;
      @(posedge clk);
      wr_valid[c] <= 1'b0;
    endtask

    initial begin
      logic [WIDTH-1:0] data;
      req_valid[c] = 1'b0;
      req_op[c]    = CTX_READ;
      req_conn[c]  = '0;
      req_wdata[c] = '0;
      wr_valid[c]  = 1'b0;
      wr_conn[c]   = '0;
      wr_data[c]   = '0;
      wait (start);
      @(posedge clk);
      for (int n = 0; n < OPS; n++) begin
        int conn;
        bit locked;
        conn   = $urandom_range(0, NUM_CONN - 1);
        locked = $urandom_range(0, 1);
        request(locked ? CTX_LOCK : CTX_RMW, conn, '0);
        @(posedge clk);
        response(data);
        if (locked) begin
          repeat ($urandom_range(1, 6)) @(posedge clk);
        end else begin
          // An RMW writes back exactly two cycles after its response
          @(posedge clk);
        end
        adds[conn]++;
        write_back(conn, data + 1'b1);
        repeat ($urandom_range(0, 3)) @(posedge clk);
      end
      done_count++;
    end
  end

  // ===========================================================================
  // RMW chain of one client on one connection
  // ===========================================================================

  // Edges are counted at the falling edge, so every process that resumes at a
  // rising edge reads the same number
  longint           edge_n = 0;
  bit               chain_active = 1'b0;
  longint           chain_wr_due [$];
  logic [WIDTH-1:0] chain_wr_data[$];

  always @(negedge clk) edge_n <= edge_n + 1;

  always @(posedge clk) begin
    if (chain_active) begin
      if ((chain_wr_due.size() != 0) && (chain_wr_due[0] == edge_n + 1)) begin
        wr_valid[0] <= 1'b1;
        wr_conn[0]  <= conn_t'(CHAIN_CONN);
        wr_data[0]  <= chain_wr_data[0];
        void'(chain_wr_due.pop_front());
        void'(chain_wr_data.pop_front());
      end else begin
        wr_valid[0] <= 1'b0;
      end
    end
  end

  // Client 0 issues RMWs of one connection as fast as ready allows. A response
  // at edge t holds the writes taken up to edge t-1, and the client forwards
  // its own write-backs due at t and t+1.
  task automatic rmw_chain();
    logic   [WIDTH-1:0] start_value, value, stored, data;
    longint             written_edge [$];
    logic   [WIDTH-1:0] written_value[$];
    int                 overlaps;

    start_value  = u_store.bd_read(CHAIN_CONN);
    value        = start_value;
    overlaps     = 0;
    chain_active = 1'b1;
    fork
      for (int n = 0; n < CHAIN_OPS; n++) g_client[0].request(CTX_RMW, CHAIN_CONN, '0);
      for (int n = 0; n < CHAIN_OPS; n++) begin
        @(posedge clk);
        g_client[0].response(data);
        stored = start_value;
        foreach (written_edge[i]) begin
          if (written_edge[i] <= edge_n - 1) stored = written_value[i];
          else overlaps++;
        end
        check(data == stored, $sformatf("chained RMW read %0d, store held %0d", data, stored));
        value = value + 1'b1;
        written_edge.push_back(edge_n + 2);
        written_value.push_back(value);
        chain_wr_due.push_back(edge_n + 2);
        chain_wr_data.push_back(value);
      end
    join
    repeat (4) @(posedge clk);
    chain_active = 1'b0;
    check(overlaps > 0, "no RMW of the chain overlapped the previous write-back");
    check(u_store.bd_read(CHAIN_CONN) == start_value + WIDTH'(CHAIN_OPS), $sformatf(
          "RMW chain left %0d, expected %0d", u_store.bd_read(CHAIN_CONN),
          start_value + WIDTH'(CHAIN_OPS)));
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    logic [WIDTH-1:0] data;
    failed     = 0;
    checks     = 0;
    cycle      = 0;
    done_count = 0;
    start      = 1'b0;
    for (int k = 0; k < NUM_CONN; k++) adds[k] = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    check(cycle >= 16, "init ended before its sweep");

    // Blind writes set each counter's base, and reads return them
    for (int k = 0; k < NUM_CONN; k++) begin
      base[k] = longint'($urandom_range(0, 1 << 20));
      g_client[0].request(CTX_WRITE, k, WIDTH'(base[k]));
    end
    for (int k = 0; k < NUM_CONN; k++) begin
      g_client[1].request(CTX_READ, k, '0);
      @(posedge clk);
      g_client[1].response(data);
      check(data == WIDTH'(base[k]), $sformatf("read of %0d after a write gave %0d", k, data));
    end

    // All clients at once
    start = 1'b1;
    wait (done_count == CLIENTS);
    repeat (10) @(posedge clk);
    for (int k = 0; k < NUM_CONN; k++) begin
      check(u_store.bd_read(k) == WIDTH'(base[k] + adds[k]), $sformatf(
            "connection %0d holds %0d, expected %0d", k, u_store.bd_read(k), base[k] + adds[k]));
    end
    check(
        u_store.grants[0] + u_store.grants[1] + u_store.grants[2] ==
              longint'(CLIENTS * OPS + 2 * NUM_CONN),
        "grant count");

    rmw_chain();

    // A client reads a connection it holds locked
    begin
      logic [WIDTH-1:0] locked_data;
      g_client[2].request(CTX_LOCK, 5, '0);
      @(posedge clk);
      g_client[2].response(locked_data);
      check(locked_data == u_store.bd_read(5), "LOCK returned a stale value");
      g_client[2].request(CTX_READ, 5, '0);
      @(posedge clk);
      g_client[2].response(data);
      check(data == locked_data, "read under the own lock differs");
      check(u_store.is_locked(5), "lock lost before its write");
      g_client[2].write_back(5, locked_data + 1'b1);
      @(posedge clk);
      check(u_store.bd_read(5) == locked_data + 1'b1, "write under the own lock lost");
    end

    check(u_store.waits > 0, "no request ever waited");
    for (int k = 0; k < NUM_CONN; k++)
    check(!u_store.is_locked(k), $sformatf("connection %0d left locked", k));
    check(u_store.ev_kind.size() > 0, "event log empty");

    $display("%0d checks, %0d waits", checks, u_store.waits);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
